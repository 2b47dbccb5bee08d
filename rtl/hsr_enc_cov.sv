// Cover points of the test plan on the encoder, bound into the coverage build only.
module hsr_enc_cov
  import hsr_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       s_axis_tvalid,
    input logic       s_axis_tready,
    input logic       s_axis_tuser,
    input logic       m_axis_tvalid,
    input logic       m_axis_tready,
    input logic       m_axis_tlast,
    input logic       psel,
    input logic       penable,
    input logic       pwrite,
    input logic       pready,
    input logic       sof_refused,
    input logic       frame_done,
    input logic [5:2] status_set
);

  // FRAME AND CHUNK STATE
  logic in_frame;
  logic in_chunk;
  logic frame_open_seen = 1'b0;  // no reset, so that it outlives the reset it observes

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
      in_chunk <= 1'b0;
    end else begin
      if (s_axis_tvalid && s_axis_tready && s_axis_tuser) in_frame <= 1'b1;
      else if (frame_done) in_frame <= 1'b0;
      if (m_axis_tvalid && m_axis_tready) in_chunk <= !m_axis_tlast;
    end
  end

  always_ff @(posedge clk) begin
    frame_open_seen <= rst_n && in_frame;
  end

  // COVER POINTS
  c_enc_backpressure_mid_chunk :
  cover property (@(posedge clk) disable iff (!rst_n) in_chunk && m_axis_tvalid && !m_axis_tready);

  c_enc_register_write_mid_frame :
  cover property (@(posedge clk) disable iff (!rst_n) in_frame && psel && penable && pwrite && pready);

  c_enc_config_refused :
  cover property (@(posedge clk) disable iff (!rst_n) sof_refused);

  c_enc_error_short_line :
  cover property (@(posedge clk) disable iff (!rst_n) status_set[2]);

  c_enc_error_long_line :
  cover property (@(posedge clk) disable iff (!rst_n) status_set[3]);

  c_enc_error_early_sof :
  cover property (@(posedge clk) disable iff (!rst_n) status_set[4]);

  c_enc_error_extra_lines :
  cover property (@(posedge clk) disable iff (!rst_n) status_set[5]);

  c_enc_reset_mid_frame :
  cover property (@(posedge clk) frame_open_seen && !rst_n);

endmodule

bind hsr_enc hsr_enc_cov u_hsr_enc_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tuser (s_axis_tuser),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .pready       (pready),
    .sof_refused  (sof_refused),
    .frame_done   (frame_done),
    .status_set   (status_set)
);

module hsr_enc_core_cov
  import hsr_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       grp_valid,
    input logic       stall,
    input hsr_group_t grp,
    input hsr_cfg_t   cfg_bank [2]
);

  logic     taken;
  hsr_cfg_t cfg;

  assign taken = grp_valid && !stall;
  assign cfg   = cfg_bank[grp.parity];

  // MODES AND QP
  c_mode_dpcm :
  cover property (@(posedge clk) disable iff (!rst_n) taken && grp.mode == MODE_DPCM);

  c_mode_bp :
  cover property (@(posedge clk) disable iff (!rst_n) taken && grp.mode == MODE_BP);

  c_mode_ich :
  cover property (@(posedge clk) disable iff (!rst_n) taken && grp.mode == MODE_ICH);

  c_mode_coarse :
  cover property (@(posedge clk) disable iff (!rst_n) taken && grp.mode == MODE_COARSE);

  c_qp_zero :
  cover property (@(posedge clk) disable iff (!rst_n) taken && grp.mode != MODE_COARSE && grp.qp == '0);

  c_qp_top :
  cover property (@(posedge clk) disable iff (!rst_n) taken && grp.qp == cfg.qp_max);

  c_stuffing :
  cover property (@(posedge clk) disable iff (!rst_n) taken && (|grp.stuff));

  // BIT DEPTHS AND FORMATS
  // Coverage data merges the instances of a generate loop into one point, so each point that
  // must be reported alone has a label of its own.
  `define HSR_COVER_FORMAT(name, depth_value, ycbcr_value) \
  name : cover property (@(posedge clk) disable iff (!rst_n) \
    taken && grp.frame_first && cfg.depth == depth_value && cfg.ycbcr == ycbcr_value);

  `HSR_COVER_FORMAT(c_rgb_8, DEPTH_8, 1'b0)
  `HSR_COVER_FORMAT(c_rgb_10, DEPTH_10, 1'b0)
  `HSR_COVER_FORMAT(c_rgb_12, DEPTH_12, 1'b0)
  `HSR_COVER_FORMAT(c_ycbcr_8, DEPTH_8, 1'b1)
  `HSR_COVER_FORMAT(c_ycbcr_10, DEPTH_10, 1'b1)
  `HSR_COVER_FORMAT(c_ycbcr_12, DEPTH_12, 1'b1)

  // COLOUR HISTORY HITS
  `define HSR_COVER_ICH(index) \
  c_ich_hit_``index : cover property (@(posedge clk) disable iff (!rst_n) \
    taken && grp.mode == MODE_ICH && (grp.ich_index[0] == ICH_INDEX_W'(index) || \
    grp.ich_index[1] == ICH_INDEX_W'(index) || grp.ich_index[2] == ICH_INDEX_W'(index)));

  `HSR_COVER_ICH(0)
  `HSR_COVER_ICH(1)
  `HSR_COVER_ICH(2)
  `HSR_COVER_ICH(3)
  `HSR_COVER_ICH(4)
  `HSR_COVER_ICH(5)
  `HSR_COVER_ICH(6)
  `HSR_COVER_ICH(7)
  `HSR_COVER_ICH(8)
  `HSR_COVER_ICH(9)
  `HSR_COVER_ICH(10)
  `HSR_COVER_ICH(11)
  `HSR_COVER_ICH(12)
  `HSR_COVER_ICH(13)
  `HSR_COVER_ICH(14)
  `HSR_COVER_ICH(15)
  `HSR_COVER_ICH(16)
  `HSR_COVER_ICH(17)
  `HSR_COVER_ICH(18)
  `HSR_COVER_ICH(19)
  `HSR_COVER_ICH(20)
  `HSR_COVER_ICH(21)
  `HSR_COVER_ICH(22)
  `HSR_COVER_ICH(23)
  `HSR_COVER_ICH(24)
  `HSR_COVER_ICH(25)
  `HSR_COVER_ICH(26)
  `HSR_COVER_ICH(27)
  `HSR_COVER_ICH(28)
  `HSR_COVER_ICH(29)
  `HSR_COVER_ICH(30)
  `HSR_COVER_ICH(31)

  // BP AT THE SLICE'S LEFT EDGE
  // Offset o reaches past x = 0 in groups that start below x = o. There, offsets 3, 6 and 9 read
  // the same pixels as the next smaller offset, and the ranking takes the smallest offset on a
  // tie, so the encoder never sends them. The decoder's cover points take all nine.
  logic [1:0] group_index;  // saturates at 3
  logic [1:0] group_count;

  assign group_index = grp.line_first ? 2'd0 : group_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) group_count <= '0;
    else if (taken) group_count <= (group_index == 2'd3) ? 2'd3 : group_index + 2'd1;
  end

  `define HSR_COVER_BP_LEFT(offset) \
  c_bp_left_offset_``offset : cover property (@(posedge clk) disable iff (!rst_n) \
    taken && grp.mode == MODE_BP && grp.bp_offset == BP_OFFSET_W'(offset) && \
    6'(3 * group_index) < 6'(offset));

  `HSR_COVER_BP_LEFT(1)
  `HSR_COVER_BP_LEFT(2)
  `HSR_COVER_BP_LEFT(4)
  `HSR_COVER_BP_LEFT(5)
  `HSR_COVER_BP_LEFT(7)
  `HSR_COVER_BP_LEFT(8)

endmodule

bind hsr_enc_core hsr_enc_core_cov u_hsr_enc_core_cov (
    .clk      (clk),
    .rst_n    (rst_n),
    .grp_valid(grp_valid),
    .stall    (stall),
    .grp      (grp),
    .cfg_bank (cfg_bank)
);

module hsr_rate_ctrl_cov
  import hsr_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          region_go,
    input logic                          region_free,
    input logic [$clog2(RC_REGIONS)-1:0] region_index
);

  `define HSR_COVER_REGION(region) \
  c_fullness_region_``region : cover property (@(posedge clk) disable iff (!rst_n) \
    region_go && region_index == ($clog2(RC_REGIONS))'(region));

  `HSR_COVER_REGION(0)
  `HSR_COVER_REGION(1)
  `HSR_COVER_REGION(2)
  `HSR_COVER_REGION(3)
  `HSR_COVER_REGION(4)
  `HSR_COVER_REGION(5)
  `HSR_COVER_REGION(6)
  `HSR_COVER_REGION(7)
  `HSR_COVER_REGION(8)
  `HSR_COVER_REGION(9)
  `HSR_COVER_REGION(10)
  `HSR_COVER_REGION(11)
  `HSR_COVER_REGION(12)
  `HSR_COVER_REGION(13)
  `HSR_COVER_REGION(14)
  `HSR_COVER_REGION(15)

  c_forced_coarse :
  cover property (@(posedge clk) disable iff (!rst_n) region_go && !region_free);

endmodule

bind hsr_rate_ctrl hsr_rate_ctrl_cov u_hsr_rate_ctrl_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .region_go   (region_go),
    .region_free (region_free),
    .region_index(region_index)
);

module hsr_enc_ich_cov
  import hsr_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push_en,
    input logic [ICH_ENTRIES-1:0] entry_valid
);

  // A push into a full history evicts its oldest entry.
  c_ich_thrash :
  cover property (@(posedge clk) disable iff (!rst_n) push_en && (&entry_valid));

endmodule

module hsr_chunk_packer_cov
  import hsr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic start_crc_en,
    input logic field_valid,
    input logic field_high,
    input logic field_low,
    input logic field_last,
    input logic crc_zero_beat_q,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic m_axis_tlast
);

  // CRC FLAG OF THE CHUNK AT THE OUTPUT
  // Last beats leave in the order they pass the field stage, at most four apart.
  logic [3:0] crc_last_flags;
  logic [2:0] crc_last_count;
  logic       field_last_taken;
  logic       out_last_taken;

  assign field_last_taken = field_valid && field_last;
  assign out_last_taken   = m_axis_tvalid && m_axis_tready && m_axis_tlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_last_flags <= '0;
      crc_last_count <= '0;
    end else begin
      if (out_last_taken) begin
        crc_last_flags <= crc_last_flags >> 1;
        if (field_last_taken) crc_last_flags[crc_last_count[1:0]-2'd1] <= field_high;
      end else if (field_last_taken) begin
        crc_last_flags[crc_last_count[1:0]] <= field_high;
      end
      crc_last_count <= crc_last_count + 3'(field_last_taken) - 3'(out_last_taken);
    end
  end

  // COVER POINTS
  c_crc_off :
  cover property (@(posedge clk) disable iff (!rst_n) start && !start_crc_en);

  c_crc_on :
  cover property (@(posedge clk) disable iff (!rst_n) start && start_crc_en);

  c_crc_field_one_beat :
  cover property (@(posedge clk) disable iff (!rst_n) field_valid && field_high && !crc_zero_beat_q);

  c_crc_field_two_beats :
  cover property (@(posedge clk) disable iff (!rst_n) field_valid && field_low);

  c_crc_backpressure_last_beat :
  cover property (@(posedge clk) disable iff (!rst_n)
                  m_axis_tvalid && m_axis_tlast && !m_axis_tready && crc_last_count != '0
                  && crc_last_flags[0]);

endmodule

bind hsr_chunk_packer hsr_chunk_packer_cov u_hsr_chunk_packer_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .start          (start),
    .start_crc_en   (start_crc_en),
    .field_valid    (field_valid),
    .field_high     (field_high),
    .field_low      (field_low),
    .field_last     (field_beat.last),
    .crc_zero_beat_q(crc_zero_beat_q),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (m_axis_tready),
    .m_axis_tlast   (m_axis_tlast)
);

`undef HSR_COVER_FORMAT
`undef HSR_COVER_ICH
`undef HSR_COVER_BP_LEFT
`undef HSR_COVER_REGION

bind hsr_enc_ich hsr_enc_ich_cov u_hsr_enc_ich_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .push_en    (push_en),
    .entry_valid(entry_valid)
);
