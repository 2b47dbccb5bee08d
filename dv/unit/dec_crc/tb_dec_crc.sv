// Unit testbench top: the chunk demultiplexer alone, with its chunk CRC check.
module tb_dec_crc
  import hsr_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 4
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // register fields
    input  logic                     cfg_crc_en,
    input  logic [  SLICE_CNT_W-1:0] cfg_slices,
    input  logic [     HEIGHT_W-1:0] cfg_slice_height,
    input  logic [     HEIGHT_W-1:0] cfg_frame_height,
    input  logic [WIDTH_W+BPP_W-1:0] cfg_width_bpp,
    // chunk stream
    input  logic                     s_axis_tvalid,
    output logic                     s_axis_tready,
    input  logic [  CHUNK_BUS_W-1:0] s_axis_tdata,
    input  logic [ CHUNK_KEEP_W-1:0] s_axis_tkeep,
    input  logic                     s_axis_tlast,
    input  logic                     s_axis_tuser,
    // receive buffers
    output logic [   NUM_SLICES-1:0] rx_valid,
    input  logic [   NUM_SLICES-1:0] rx_ready,
    output logic                     rx_chunk_first,
    // events
    output logic [   NUM_SLICES-1:0] rx_damaged,
    output logic [   NUM_SLICES-1:0] slice_err,
    output logic [   NUM_SLICES-1:0] crc_fail,
    output logic                     frame_abort
);

  hsr_cfg_t                   cfg;
  hsr_cfg_t                   cfg_bank       [2];
  logic                       sof_req;
  logic                       sof_ack;
  logic                       sof_parity;
  logic                       abort_done;
  logic     [            1:0] abort_delay;
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [CHUNK_BUS_W-1:0] rx_data;
  logic     [LINE_BITS_W-1:0] rx_line_bits;
  logic                       rx_row_first;
  logic                       rx_frame_first;
  logic                       rx_parity;
  logic                       sof_early;
  logic                       stray_beat;
  /* verilator lint_on UNUSEDSIGNAL */

  // CONFIGURATION
  always_comb begin
    cfg              = '0;
    cfg.crc_en       = cfg_crc_en;
    cfg.slices       = cfg_slices;
    cfg.slice_height = cfg_slice_height;
    cfg.frame_height = cfg_frame_height;
    cfg.width_bpp    = cfg_width_bpp;
  end

  assign cfg_bank[0] = cfg;
  assign cfg_bank[1] = cfg;

  // FRAME START AND ABORT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sof_ack     <= 1'b0;
      sof_parity  <= 1'b1;
      abort_delay <= '0;
    end else begin
      sof_ack     <= sof_req && !sof_ack;
      abort_delay <= {abort_delay[0], frame_abort};
      if (sof_req && !sof_ack) begin
        sof_parity <= !sof_parity;
      end
    end
  end

  assign abort_done = abort_delay[1];

  hsr_chunk_demux #(
      .NUM_SLICES(NUM_SLICES)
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
      .sof_refused   (1'b0),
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
      .slice_err     (slice_err),
      .crc_fail      (crc_fail),
      .sof_early     (sof_early),
      .stray_beat    (stray_beat)
  );

endmodule
