// Cover points of the test plan on the decoder, bound into the coverage build only.
module hsr_dec_cov #(
    parameter int unsigned NUM_SLICES = 8
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_axis_tvalid,
    input logic                  s_axis_tready,
    input logic                  s_axis_tlast,
    input logic                  s_axis_tuser,
    input logic                  stream_open,
    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic                  pready,
    input logic                  sof_refused,
    input logic                  frame_done,
    input logic                  sof_early,
    input logic                  stray_beat,
    input logic [NUM_SLICES-1:0] demux_slice_err,
    input logic [NUM_SLICES-1:0] demux_crc_fail,
    input logic [NUM_SLICES-1:0] front_slice_err,
    input logic [NUM_SLICES-1:0] back_slice_err,
    input logic                  raster_underrun
);

  localparam int unsigned MEET_WINDOW = 4096;  // two lines of the widest slice

  // FRAME AND CHUNK STATE
  logic in_frame;
  logic in_chunk;
  logic frame_open_seen = 1'b0;  // no reset, so that it outlives the reset it observes

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
      in_chunk <= 1'b0;
    end else begin
      if (s_axis_tvalid && s_axis_tready) in_frame <= 1'b1;
      else if (frame_done) in_frame <= 1'b0;
      if (s_axis_tvalid && s_axis_tready) in_chunk <= !s_axis_tlast;
    end
  end

  always_ff @(posedge clk) begin
    frame_open_seen <= rst_n && in_frame;
  end

  // COVER POINTS
  c_dec_link_stall_mid_chunk :
  cover property (@(posedge clk) disable iff (!rst_n) in_chunk && s_axis_tvalid && !s_axis_tready);

  // With the stream open, ready low on a beat that is no frame start comes only from the demux's
  // full input FIFO, so this counts the receive buffers holding off the link.
  c_dec_input_backpressure_mid_chunk :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_chunk && stream_open && s_axis_tvalid && !s_axis_tready && !s_axis_tuser);

  c_dec_output_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready);

  c_dec_register_write_mid_frame :
  cover property (@(posedge clk) disable iff (!rst_n) in_frame && psel && penable && pwrite && pready);

  c_dec_config_refused :
  cover property (@(posedge clk) disable iff (!rst_n) sof_refused);

  c_dec_error_chunk_length :
  cover property (@(posedge clk) disable iff (!rst_n) |demux_slice_err);

  c_dec_error_substream :
  cover property (@(posedge clk) disable iff (!rst_n) |front_slice_err);

  c_dec_error_back_end :
  cover property (@(posedge clk) disable iff (!rst_n) |back_slice_err);

  c_dec_error_early_sof :
  cover property (@(posedge clk) disable iff (!rst_n) sof_early);

  c_dec_error_stray_beat :
  cover property (@(posedge clk) disable iff (!rst_n) stray_beat);

  c_dec_underrun :
  cover property (@(posedge clk) disable iff (!rst_n) raster_underrun);

  c_dec_reset_mid_frame :
  cover property (@(posedge clk) frame_open_seen && !rst_n);

  // CRC FAILURE MEETING A SYNTAX ERROR
  // The front may work on a chunk before or after its CRC is checked, so the two events of one
  // slice are paired when they fall within two lines of the widest slice.
  logic [NUM_SLICES-1:0][12:0] since_crc_fail;
  logic [NUM_SLICES-1:0][12:0] since_front_err;
  logic                        crc_meets_syntax;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_crc_fail  <= '1;
      since_front_err <= '1;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (demux_crc_fail[s]) since_crc_fail[s] <= '0;
        else if (since_crc_fail[s] != '1) since_crc_fail[s] <= since_crc_fail[s] + 1'b1;
        if (front_slice_err[s]) since_front_err[s] <= '0;
        else if (since_front_err[s] != '1) since_front_err[s] <= since_front_err[s] + 1'b1;
      end
    end
  end

  always_comb begin
    crc_meets_syntax = 1'b0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if ((demux_crc_fail[s] && 32'(since_front_err[s]) < MEET_WINDOW) ||
          (front_slice_err[s] && 32'(since_crc_fail[s]) < MEET_WINDOW)) begin
        crc_meets_syntax = 1'b1;
      end
    end
  end

  c_dec_crc_fail :
  cover property (@(posedge clk) disable iff (!rst_n) |demux_crc_fail);

  c_dec_crc_fail_syntax :
  cover property (@(posedge clk) disable iff (!rst_n) crc_meets_syntax);

endmodule

bind hsr_dec hsr_dec_cov #(
    .NUM_SLICES(NUM_SLICES)
) u_hsr_dec_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axis_tvalid  (s_axis_tvalid),
    .s_axis_tready  (s_axis_tready),
    .s_axis_tlast   (s_axis_tlast),
    .s_axis_tuser   (s_axis_tuser),
    .stream_open    (stream_open),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (m_axis_tready),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .pready         (pready),
    .sof_refused    (sof_refused),
    .frame_done     (frame_done),
    .sof_early      (sof_early),
    .stray_beat     (stray_beat),
    .demux_slice_err(demux_slice_err),
    .demux_crc_fail (demux_crc_fail),
    .front_slice_err(front_slice_err),
    .back_slice_err (back_slice_err),
    .raster_underrun(raster_underrun)
);

module hsr_chunk_demux_cov
  import hsr_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    beat_accept,
    input logic                    beat_last,
    input logic                    s_axis_tlast,
    input logic [CHUNK_KEEP_W-1:0] s_axis_tkeep,
    input logic [CHUNK_KEEP_W-1:0] keep_last,
    input logic                    row_last,         // beat_last in a slice row's last line
    input logic                    beat_take_s1,
    input logic                    chunk_last_s1,
    input logic                    crc_en_s1,
    input logic                    crc_check_s1,
    input logic                    crc_mismatch_s1,
    input logic                    frame_load,
    input logic                    frame_crc_en,
    input logic                    start_early,
    input logic                    chunk_open,       // a chunk is partly accepted
    input logic                    input_full,
    input logic                    start_in_frame    // frame start held inside a frame
);

  logic [CHUNK_KEEP_W-1:0] keep_expected;

  assign keep_expected = beat_last ? keep_last : '1;

  // DAMAGED CHUNKS BY KIND
  c_dec_error_tlast_early :
  cover property (@(posedge clk) disable iff (!rst_n) beat_accept && s_axis_tlast && !beat_last);

  c_dec_error_tlast_missing :
  cover property (@(posedge clk) disable iff (!rst_n) beat_accept && !s_axis_tlast && beat_last);

  c_dec_error_tkeep_extra :
  cover property (@(posedge clk) disable iff (!rst_n) beat_accept && (|(s_axis_tkeep & ~keep_expected)));

  c_dec_error_tkeep_hole :
  cover property (@(posedge clk) disable iff (!rst_n) beat_accept && (|(~s_axis_tkeep & keep_expected)));

  // INPUT FIFO
  c_dec_demux_input_full :
  cover property (@(posedge clk) disable iff (!rst_n) input_full);

  c_dec_abort_waits_input_full :
  cover property (@(posedge clk) disable iff (!rst_n) start_in_frame && input_full);

  // CHUNK CRC
  // The row-last flag of each beat follows it through the demux's two-entry input FIFO.
  logic [1:0] row_last_q;
  logic [1:0] row_last_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_last_q     <= '0;
      row_last_count <= '0;
    end else begin
      case ({
        beat_accept, beat_take_s1
      })
        2'b10: begin
          row_last_q[row_last_count[0]] <= row_last;
          row_last_count                <= row_last_count + 1'b1;
        end
        2'b01: begin
          row_last_q[0]  <= row_last_q[1];
          row_last_count <= row_last_count - 1'b1;
        end
        2'b11: begin
          if (row_last_count == 2'd1) begin
            row_last_q[0] <= row_last;
          end else begin
            row_last_q[0] <= row_last_q[1];
            row_last_q[1] <= row_last;
          end
        end
        default: ;
      endcase
    end
  end

  c_dec_crc_pass :
  cover property (@(posedge clk) disable iff (!rst_n) beat_take_s1 && crc_check_s1 && !crc_mismatch_s1);

  c_dec_crc_fail_row_last :
  cover property (@(posedge clk) disable iff (!rst_n)
      beat_take_s1 && crc_mismatch_s1 && row_last_q[0]);

  c_dec_crc_framing_unchecked :
  cover property (@(posedge clk) disable iff (!rst_n)
      beat_take_s1 && chunk_last_s1 && crc_en_s1 && !crc_check_s1);

  c_dec_crc_cut_unchecked :
  cover property (@(posedge clk) disable iff (!rst_n) start_early && chunk_open && frame_crc_en);

  c_dec_crc_en_0 :
  cover property (@(posedge clk) disable iff (!rst_n) frame_load && !frame_crc_en);

  c_dec_crc_en_1 :
  cover property (@(posedge clk) disable iff (!rst_n) frame_load && frame_crc_en);

endmodule

bind hsr_chunk_demux hsr_chunk_demux_cov u_hsr_chunk_demux_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .beat_accept    (beat_accept),
    .beat_last      (beat_last),
    .s_axis_tlast   (s_axis_tlast),
    .s_axis_tkeep   (s_axis_tkeep),
    .keep_last      (keep_last),
    .row_last       (beat_last && line_last_of_row),
    .beat_take_s1   (beat_take_s1),
    .chunk_last_s1  (beat_s1.chunk_last),
    .crc_en_s1      (beat_s1.crc_en),
    .crc_check_s1   (crc_check_s1),
    .crc_mismatch_s1(crc_mismatch_s1),
    .frame_load     (state == ST_LOAD),
    .frame_crc_en   (cfg.crc_en),
    .start_early    (start_early),
    .chunk_open     (beat_count != '0),
    .input_full     (input_full),
    .start_in_frame (start_in_frame)
);

module hsr_dec_back_cov
  import hsr_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     issue,
    input hsr_group_t               grp_q,
    input logic       [WIDTH_W-1:0] x_q
);

  logic bp_issue;

  assign bp_issue = issue && grp_q.mode == MODE_BP && !grp_q.error;

  // BP AT THE SLICE'S LEFT EDGE
  // A pixel below x = o reads rec(0), and the pixel at x = 0 reads the line above.
  `define HSR_COVER_BP_LEFT(offset) \
  c_bp_left_offset_``offset : cover property (@(posedge clk) disable iff (!rst_n) \
    bp_issue && grp_q.bp_offset == BP_OFFSET_W'(offset) && x_q < WIDTH_W'(offset));

  `HSR_COVER_BP_LEFT(1)
  `HSR_COVER_BP_LEFT(2)
  `HSR_COVER_BP_LEFT(3)
  `HSR_COVER_BP_LEFT(4)
  `HSR_COVER_BP_LEFT(5)
  `HSR_COVER_BP_LEFT(6)
  `HSR_COVER_BP_LEFT(7)
  `HSR_COVER_BP_LEFT(8)
  `HSR_COVER_BP_LEFT(9)

endmodule

`undef HSR_COVER_BP_LEFT

bind hsr_dec_back hsr_dec_back_cov u_hsr_dec_back_cov (
    .clk  (clk),
    .rst_n(rst_n),
    .issue(issue),
    .grp_q(grp_q),
    .x_q  (x_q)
);
