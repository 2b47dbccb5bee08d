// Unit testbench top: chunk demultiplexer, receive buffers and decoder fronts of two engines.
module tb_dec_front
  import hsr_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = 2
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    // register fields
    input  logic [               1:0]                         cfg_depth,
    input  logic                                              cfg_ycbcr,
    input  logic [   SLICE_CNT_W-1:0]                         cfg_slices,
    input  logic [       WIDTH_W-1:0]                         cfg_slice_width,
    input  logic [      HEIGHT_W-1:0]                         cfg_slice_height,
    input  logic [      HEIGHT_W-1:0]                         cfg_frame_height,
    input  logic [         BPP_W-1:0]                         cfg_bpp_x16,
    input  logic [        FULL_W-1:0]                         cfg_model_size,
    input  logic [        FULL_W-1:0]                         cfg_init_offset,
    input  logic [          QP_W-1:0]                         cfg_qp_base,
    input  logic [               3:0]                         cfg_flat_delta,
    input  logic [               3:0]                         cfg_act_delta,
    input  logic [      ACT_TH_W-1:0]                         cfg_act_th,
    input  logic [               7:0]                         cfg_ramp_step,
    input  logic [        FULL_W-1:0]                         cfg_start_extra,
    input  logic [    RC_REGIONS-2:0][            FULL_W-1:0] cfg_rc_th,
    input  logic [    RC_REGIONS-1:0][                   5:0] cfg_rc_ofs,
    // derived fields, computed by the testbench from the specification
    input  logic [   GROUP_IDX_W-1:0]                         cfg_groups,
    input  logic [               1:0]                         cfg_last_group_pixels,
    input  logic [ WIDTH_W+BPP_W-1:0]                         cfg_width_bpp,
    input  logic [      NUM_COMP-1:0][                   3:0] cfg_comp_bits,
    input  logic [NUM_SUBSTREAMS-1:0][        ELEM_LEN_W-1:0] cfg_lmax,
    input  logic [  GROUP_BITS_W-1:0]                         cfg_worst_group,
    input  logic [               9:0]                         cfg_flush_bound,
    input  logic [          QP_W-1:0]                         cfg_qp_max,
    input  logic                                              cfg_crc_en,
    // frame start answer
    input  logic                                              sof_refuse,
    // chunk stream
    input  logic                                              s_axis_tvalid,
    output logic                                              s_axis_tready,
    input  logic [   CHUNK_BUS_W-1:0]                         s_axis_tdata,
    input  logic [  CHUNK_KEEP_W-1:0]                         s_axis_tkeep,
    input  logic                                              s_axis_tlast,
    input  logic                                              s_axis_tuser,
    // parsed groups
    output logic [   NUM_ENGINES-1:0]                         grp_valid,
    input  logic [   NUM_ENGINES-1:0]                         grp_ready,
    output logic [   NUM_ENGINES-1:0][$bits(hsr_group_t)-1:0] grp_bits,
    output logic [              15:0]                         grp_width,
    // events
    output logic [   NUM_ENGINES-1:0]                         demux_slice_err,
    output logic [   NUM_ENGINES-1:0]                         demux_crc_fail,
    output logic [   NUM_ENGINES-1:0]                         front_slice_err,
    output logic                                              sof_early,
    output logic                                              stray_beat,
    output logic [              31:0]                         word_wait_cycles
);

  hsr_cfg_t                                      cfg;
  hsr_cfg_t                                      cfg_bank          [2];
  logic                                          sof_req;
  logic                                          sof_ack;
  logic                                          sof_parity;
  logic                                          sof_refused;

  logic       [NUM_ENGINES-1:0]                  rx_valid;
  logic       [NUM_ENGINES-1:0]                  rx_ready;
  logic       [CHUNK_BUS_W-1:0]                  rx_data;
  logic                                          rx_chunk_first;
  logic       [LINE_BITS_W-1:0]                  rx_line_bits;
  logic                                          rx_row_first;
  logic                                          rx_frame_first;
  logic                                          rx_parity;
  logic       [NUM_ENGINES-1:0]                  rx_damaged;

  logic       [NUM_ENGINES-1:0]                  chunk_valid;
  logic       [NUM_ENGINES-1:0][LINE_BITS_W-1:0] chunk_end_bits;
  logic       [NUM_ENGINES-1:0]                  chunk_row_first;
  logic       [NUM_ENGINES-1:0]                  chunk_frame_first;
  logic       [NUM_ENGINES-1:0]                  chunk_parity;
  logic       [NUM_ENGINES-1:0]                  chunk_parity_q;
  logic       [NUM_ENGINES-1:0]                  chunk_start_ok;
  logic       [NUM_ENGINES-1:0]                  chunk_complete;
  logic       [NUM_ENGINES-1:0]                  chunk_pad_any;
  logic       [NUM_ENGINES-1:0][LINE_BITS_W-1:0] chunk_pad_last;
  logic       [NUM_ENGINES-1:0]                  chunk_damaged;
  logic       [NUM_ENGINES-1:0]                  chunk_drop;
  logic       [NUM_ENGINES-1:0]                  chunk_done;
  logic       [NUM_ENGINES-1:0]                  beat_avail;
  logic       [NUM_ENGINES-1:0]                  next_beat_avail;
  logic       [NUM_ENGINES-1:0]                  beat_req;
  logic       [NUM_ENGINES-1:0]                  beat_fetch;
  logic       [NUM_ENGINES-1:0]                  beat_valid;
  logic       [NUM_ENGINES-1:0][CHUNK_BUS_W-1:0] beat_data;
  hsr_group_t [NUM_ENGINES-1:0]                  grp;
  logic       [NUM_ENGINES-1:0]                  word_wait;

  // CONFIGURATION
  always_comb begin
    cfg                   = '0;
    cfg.depth             = hsr_depth_e'(cfg_depth);
    cfg.ycbcr             = cfg_ycbcr;
    cfg.slices            = cfg_slices;
    cfg.slice_width       = cfg_slice_width;
    cfg.slice_height      = cfg_slice_height;
    cfg.frame_height      = cfg_frame_height;
    cfg.bpp_x16           = cfg_bpp_x16;
    cfg.model_size        = cfg_model_size;
    cfg.init_offset       = cfg_init_offset;
    cfg.qp_base           = cfg_qp_base;
    cfg.flat_delta        = cfg_flat_delta;
    cfg.act_delta         = cfg_act_delta;
    cfg.act_th            = cfg_act_th;
    cfg.ramp_step         = cfg_ramp_step;
    cfg.start_extra       = cfg_start_extra;
    cfg.rc_th             = cfg_rc_th;
    cfg.rc_ofs            = cfg_rc_ofs;
    cfg.groups            = cfg_groups;
    cfg.last_group_pixels = cfg_last_group_pixels;
    cfg.width_bpp         = cfg_width_bpp;
    cfg.comp_bits         = cfg_comp_bits;
    cfg.lmax              = cfg_lmax;
    cfg.worst_group       = cfg_worst_group;
    cfg.flush_bound       = cfg_flush_bound;
    cfg.qp_max            = cfg_qp_max;
    cfg.crc_en            = cfg_crc_en;
  end

  assign cfg_bank[0] = cfg;
  assign cfg_bank[1] = cfg;

  // FRAME START
  // Banks are granted one cycle after the request and alternate 0, 1, 0.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sof_ack     <= 1'b0;
      sof_parity  <= 1'b1;
      sof_refused <= 1'b0;
    end else begin
      sof_ack <= sof_req && !sof_ack;
      if (sof_req && !sof_ack) begin
        sof_parity  <= !sof_parity;
        sof_refused <= sof_refuse;
      end
    end
  end

  // FRAME ABORT
  // The back half of a decoder is not here, so the abort is answered after the two cycles that
  // the receive buffers and fronts take.
  logic       frame_abort;
  logic       abort_done;
  logic [1:0] abort_delay;
  logic       abort_parity;  // bank of the frame in the demux

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_delay  <= '0;
      abort_parity <= 1'b0;
    end else begin
      abort_delay <= {abort_delay[0], frame_abort};
      if (sof_ack) begin
        abort_parity <= sof_parity;
      end
    end
  end

  assign abort_done = abort_delay[1];

  // DEMULTIPLEXER
  hsr_chunk_demux #(
      .NUM_SLICES(NUM_ENGINES)
  ) u_demux (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_bank      (cfg_bank),
      .stream_open   (1'b1),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tkeep  (s_axis_tkeep),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tuser  (s_axis_tuser),
      .sof_req       (sof_req),
      .sof_ack       (sof_ack),
      .sof_parity    (sof_parity),
      .sof_refused   (sof_refused),
      .rx_valid      (rx_valid),
      .rx_ready      (rx_ready),
      .rx_data       (rx_data),
      .rx_chunk_first(rx_chunk_first),
      .rx_line_bits  (rx_line_bits),
      .rx_row_first  (rx_row_first),
      .rx_frame_first(rx_frame_first),
      .rx_parity     (rx_parity),
      .rx_damaged    (rx_damaged),
      .frame_abort   (frame_abort),
      .abort_done    (abort_done),
      .slice_err     (demux_slice_err),
      .crc_fail      (demux_crc_fail),
      .sof_early     (sof_early),
      .stray_beat    (stray_beat)
  );

  // ENGINES
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    hsr_dec_rxbuf u_rxbuf (
        .clk              (clk),
        .rst_n            (rst_n),
        .cfg_bank         (cfg_bank),
        .flush            (frame_abort),
        .flush_parity     (abort_parity),
        .wr_valid         (rx_valid[engine]),
        .wr_ready         (rx_ready[engine]),
        .wr_data          (rx_data),
        .wr_chunk_first   (rx_chunk_first),
        .wr_line_bits     (rx_line_bits),
        .wr_row_first     (rx_row_first),
        .wr_frame_first   (rx_frame_first),
        .wr_parity        (rx_parity),
        .wr_damaged       (rx_damaged[engine]),
        .chunk_valid      (chunk_valid[engine]),
        .chunk_end_bits   (chunk_end_bits[engine]),
        .chunk_row_first  (chunk_row_first[engine]),
        .chunk_frame_first(chunk_frame_first[engine]),
        .chunk_parity     (chunk_parity[engine]),
        .chunk_parity_q   (chunk_parity_q[engine]),
        .chunk_start_ok   (chunk_start_ok[engine]),
        .chunk_complete   (chunk_complete[engine]),
        .chunk_pad_any    (chunk_pad_any[engine]),
        .chunk_pad_last   (chunk_pad_last[engine]),
        .chunk_damaged    (chunk_damaged[engine]),
        .chunk_drop       (chunk_drop[engine]),
        .chunk_done       (chunk_done[engine]),
        .beat_avail       (beat_avail[engine]),
        .next_beat_avail  (next_beat_avail[engine]),
        .beat_req         (beat_req[engine]),
        .beat_fetch       (beat_fetch[engine]),
        .beat_valid       (beat_valid[engine]),
        .beat_data        (beat_data[engine])
    );

    hsr_dec_front u_front (
        .clk              (clk),
        .rst_n            (rst_n),
        .cfg_bank         (cfg_bank),
        .flush            (frame_abort),
        .flush_parity     (abort_parity),
        .chunk_valid      (chunk_valid[engine]),
        .chunk_end_bits   (chunk_end_bits[engine]),
        .chunk_row_first  (chunk_row_first[engine]),
        .chunk_frame_first(chunk_frame_first[engine]),
        .chunk_parity     (chunk_parity[engine]),
        .chunk_parity_q   (chunk_parity_q[engine]),
        .chunk_start_ok   (chunk_start_ok[engine]),
        .chunk_complete   (chunk_complete[engine]),
        .chunk_pad_any    (chunk_pad_any[engine]),
        .chunk_pad_last   (chunk_pad_last[engine]),
        .chunk_damaged    (chunk_damaged[engine]),
        .chunk_drop       (chunk_drop[engine]),
        .chunk_done       (chunk_done[engine]),
        .beat_avail       (beat_avail[engine]),
        .next_beat_avail  (next_beat_avail[engine]),
        .beat_req         (beat_req[engine]),
        .beat_fetch       (beat_fetch[engine]),
        .beat_valid       (beat_valid[engine]),
        .beat_data        (beat_data[engine]),
        .grp_valid        (grp_valid[engine]),
        .grp              (grp[engine]),
        .grp_ready        (grp_ready[engine]),
        .slice_err        (front_slice_err[engine])
    );

    assign grp_bits[engine]  = grp[engine];
    assign word_wait[engine] = u_front.word_wait;
  end

  assign grp_width = 16'($bits(hsr_group_t));

  // LINK WAITS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_wait_cycles <= '0;
    end else begin
      word_wait_cycles <= word_wait_cycles + 32'($countones(word_wait));
    end
  end

endmodule
