// Harness of the encoder's input side: reset, registers, splitter and chunk packer.
module tb_enc_input
  import hsr_pkg::*;
#(
    parameter int unsigned NUM_SLICES      = 2,
    parameter int unsigned PIXELS_PER_BEAT = 2,
    parameter int unsigned MAX_SLICE_WIDTH = 1280
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // APB4
    input  logic                               psel,
    input  logic                               penable,
    input  logic                               pwrite,
    input  logic [                       11:0] paddr,
    input  logic [                       31:0] pwdata,
    input  logic [                        3:0] pstrb,
    output logic                               pready,
    output logic [                       31:0] prdata,
    output logic                               pslverr,
    output logic                               irq,
    // pixel stream
    input  logic                               s_axis_tvalid,
    output logic                               s_axis_tready,
    input  logic [PIXEL_W*PIXELS_PER_BEAT-1:0] s_axis_tdata,
    input  logic                               s_axis_tuser,
    input  logic                               s_axis_tlast,
    // input FIFOs
    input  logic [             NUM_SLICES-1:0] fifo_full,
    output logic [             NUM_SLICES-1:0] push,
    output logic [PIXEL_W*PIXELS_PER_BEAT-1:0] push_pix,
    output logic                               push_frame_first,
    output logic                               push_line_first,
    output logic                               push_line_last,
    output logic                               push_parity,
    output logic                               push_marks_bad,    // a marker on a middle pixel
    // rate buffers
    input  logic [             NUM_SLICES-1:0] chunk_valid,
    input  logic [ NUM_SLICES*LINE_BITS_W-1:0] chunk_bits,
    input  logic [             NUM_SLICES-1:0] chunk_first,
    input  logic [             NUM_SLICES-1:0] chunk_bank,
    output logic [             NUM_SLICES-1:0] beat_req,
    input  logic [             NUM_SLICES-1:0] beat_gnt,
    input  logic [             NUM_SLICES-1:0] beat_valid,
    input  logic [            CHUNK_BUS_W-1:0] beat_data,
    // chunk stream
    output logic                               m_axis_tvalid,
    input  logic                               m_axis_tready,
    output logic [            CHUNK_BUS_W-1:0] m_axis_tdata,
    output logic [           CHUNK_KEEP_W-1:0] m_axis_tkeep,
    output logic                               m_axis_tlast,
    output logic                               m_axis_tuser,
    // events
    output logic [                        5:1] events,
    output logic                               frame_done,
    output logic                               frame_cut,
    output logic                               rst_n_sync,
    output logic                               port_enable
);

  // RESET
  hsr_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_sync)
  );

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) port_enable <= 1'b0;
    else port_enable <= 1'b1;
  end

  // REGISTERS
  hsr_cfg_t cfg_bank[2];
  logic ctrl_enable;
  logic sof_req;
  logic sof_ack;
  logic sof_parity;
  logic sof_refused;
  logic [1:0] bank_release;
  logic [5:2] status_set;

  hsr_regs #(
      .IS_DECODER     (1'b0),
      .NUM_SLICES     (NUM_SLICES),
      .PIXELS_PER_BEAT(PIXELS_PER_BEAT),
      .MAX_SLICE_WIDTH(MAX_SLICE_WIDTH)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (3'b000),
      .pready          (pready),
      .prdata          (prdata),
      .pslverr         (pslverr),
      .irq             (irq),
      .ctrl_enable     (ctrl_enable),
      .ctrl_enable_next(),
      .sof_snap        (1'b0),
      .sof_req         (sof_req),
      .sof_ack         (sof_ack),
      .sof_parity      (sof_parity),
      .sof_refused     (sof_refused),
      .cfg_bank        (cfg_bank),
      .bank_release    (bank_release),
      .frame_done      (frame_done),
      .status_set      ({1'b0, status_set}),
      .slice_err_set   ('0)
  );

  // SPLITTER
  hsr_in_pix_t [PIXELS_PER_BEAT-1:0] beat_pix;
  logic frame_cut_bank;
  logic [HEIGHT_W-1:0] frame_cut_lines;

  hsr_enc_splitter #(
      .NUM_SLICES     (NUM_SLICES),
      .PIXELS_PER_BEAT(PIXELS_PER_BEAT)
  ) u_splitter (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .cfg_bank       (cfg_bank),
      .ctrl_enable    (ctrl_enable),
      .port_enable    (port_enable),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tuser   (s_axis_tuser),
      .s_axis_tlast   (s_axis_tlast),
      .sof_req        (sof_req),
      .sof_ack        (sof_ack),
      .sof_parity     (sof_parity),
      .sof_refused    (sof_refused),
      .beat_push      (push),
      .beat_pix       (beat_pix),
      .fifo_full      (fifo_full),
      .frame_cut      (frame_cut),
      .frame_cut_bank (frame_cut_bank),
      .frame_cut_lines(frame_cut_lines),
      .status_set     (status_set)
  );

  always_comb begin
    push_marks_bad = 1'b0;
    for (int pixel = 0; pixel < PIXELS_PER_BEAT; pixel++) begin
      push_pix[PIXEL_W*pixel+:PIXEL_W] = beat_pix[pixel].pix;
      if (pixel != 0 && (beat_pix[pixel].frame_first || beat_pix[pixel].line_first)) begin
        push_marks_bad = 1'b1;
      end
      if (pixel != PIXELS_PER_BEAT - 1 && beat_pix[pixel].line_last) push_marks_bad = 1'b1;
      if (beat_pix[pixel].parity != beat_pix[0].parity) push_marks_bad = 1'b1;
    end
  end

  assign push_frame_first = beat_pix[0].frame_first;
  assign push_line_first = beat_pix[0].line_first;
  assign push_line_last = beat_pix[PIXELS_PER_BEAT-1].line_last;
  assign push_parity = beat_pix[0].parity;
  assign events = {status_set, sof_ack && sof_refused};

  // CHUNK PACKER
  logic [NUM_SLICES-1:0][LINE_BITS_W-1:0] chunk_bits_array;
  logic [NUM_SLICES-1:0][CHUNK_BUS_W-1:0] beat_data_array;

  assign chunk_bits_array = chunk_bits;
  assign beat_data_array  = {NUM_SLICES{beat_data}};

  hsr_chunk_packer #(
      .NUM_SLICES(NUM_SLICES)
  ) u_packer (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .cfg_bank       (cfg_bank),
      .chunk_valid    (chunk_valid),
      .chunk_bits     (chunk_bits_array),
      .chunk_first    (chunk_first),
      .chunk_bank     (chunk_bank),
      .beat_req       (beat_req),
      .beat_gnt       (beat_gnt),
      .beat_valid     (beat_valid),
      .beat_data      (beat_data_array),
      .frame_cut      (frame_cut),
      .frame_cut_bank (frame_cut_bank),
      .frame_cut_lines(frame_cut_lines),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tkeep   (m_axis_tkeep),
      .m_axis_tlast   (m_axis_tlast),
      .m_axis_tuser   (m_axis_tuser),
      .bank_release   (bank_release),
      .frame_done     (frame_done)
  );

endmodule
