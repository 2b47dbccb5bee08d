// Decoder with a stand-in for the input side's frame abort, for testbench runs of the back half.
module hsr_dec_abort_wrap
  import hsr_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8,
    parameter int unsigned PIXELS_PER_BEAT = 8,
    parameter int unsigned MAX_SLICE_WIDTH = 960
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // chunk stream
    input  logic                               s_axis_tvalid,
    output logic                               s_axis_tready,
    input  logic [            CHUNK_BUS_W-1:0] s_axis_tdata,
    input  logic [           CHUNK_KEEP_W-1:0] s_axis_tkeep,
    input  logic                               s_axis_tlast,
    input  logic                               s_axis_tuser,
    // pixel stream
    output logic                               m_axis_tvalid,
    input  logic                               m_axis_tready,
    output logic [PIXEL_W*PIXELS_PER_BEAT-1:0] m_axis_tdata,
    output logic                               m_axis_tuser,
    output logic                               m_axis_tlast,
    // APB4
    input  logic                               psel,
    input  logic                               penable,
    input  logic                               pwrite,
    input  logic [             APB_ADDR_W-1:0] paddr,
    input  logic [             APB_DATA_W-1:0] pwdata,
    input  logic [                        3:0] pstrb,
    input  logic [                        2:0] pprot,
    output logic                               pready,
    output logic [             APB_DATA_W-1:0] prdata,
    output logic                               pslverr,
    output logic                               irq
);

  localparam logic [2:0] DEMUX_RUN = 3'd3;

  // STAND-IN
  // A frame-start beat that meets the demux inside a frame is held. The cycle after, the stand-in
  // raises frame_abort and sets SHORT_FRAME, and holds the demux, the receive buffers and the
  // fronts in reset for two cycles, which drops the old frame on the input side. The beat is let
  // through after abort_done.
  logic early_sof;
  logic hold_q;
  logic abort_q;
  logic drop_q;
  logic input_rst_n;
  logic dec_tready;

  assign early_sof = s_axis_tvalid && s_axis_tuser && (u_dec.u_demux.state == DEMUX_RUN)
      && !u_dec.u_demux.frame_first_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q  <= 1'b0;
      abort_q <= 1'b0;
      drop_q  <= 1'b0;
    end else begin
      abort_q <= early_sof && !hold_q;
      drop_q  <= abort_q;
      if (early_sof) begin
        hold_q <= 1'b1;
      end else if (u_dec.abort_done) begin
        hold_q <= 1'b0;
      end
    end
  end

  assign input_rst_n = u_dec.rst_sync_n && !abort_q && !drop_q;

  initial begin
    force u_dec.frame_abort = abort_q;
    force u_dec.status_set = {
      u_dec.raster_underrun,
      1'b0,
      u_dec.stray_beat,
      u_dec.sof_early || abort_q,
      |u_dec.slice_err_set
    };
    force u_dec.u_demux.rst_n = input_rst_n;
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_engine
    initial begin
      force u_dec.g_engine[s].u_rxbuf.rst_n = input_rst_n;
      force u_dec.g_engine[s].u_front.rst_n = input_rst_n;
    end
  end

  // DECODER
  hsr_dec #(
      .NUM_SLICES     (NUM_SLICES),
      .PIXELS_PER_BEAT(PIXELS_PER_BEAT),
      .MAX_SLICE_WIDTH(MAX_SLICE_WIDTH)
  ) u_dec (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid && !early_sof && !hold_q),
      .s_axis_tready(dec_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  assign s_axis_tready = dec_tready && !early_sof && !hold_q;

endmodule
