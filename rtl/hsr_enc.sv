// Hisar-DSC encoder top: splitter, slice engines, chunk packer and registers.
module hsr_enc
  import hsr_pkg::*;
#(
    parameter int unsigned NUM_SLICES      = 8,
    parameter int unsigned PIXELS_PER_BEAT = 8,
    parameter int unsigned MAX_SLICE_WIDTH = 960
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // pixel stream
    input  logic                               s_axis_tvalid,
    output logic                               s_axis_tready,
    input  logic [PIXEL_W*PIXELS_PER_BEAT-1:0] s_axis_tdata,
    input  logic                               s_axis_tuser,
    input  logic                               s_axis_tlast,
    // chunk stream
    output logic                               m_axis_tvalid,
    input  logic                               m_axis_tready,
    output logic [            CHUNK_BUS_W-1:0] m_axis_tdata,
    output logic [           CHUNK_KEEP_W-1:0] m_axis_tkeep,
    output logic                               m_axis_tlast,
    output logic                               m_axis_tuser,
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

  localparam int unsigned CONTAINER_W = 16;
  localparam int unsigned CONTAINERS = 5;
  localparam int unsigned ELEM_W = CONTAINER_W * CONTAINERS;

  // RESET
  // Ports stay closed for one cycle after the synchronized reset is released.
  logic rst_n_sync;
  logic port_enable;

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
  hsr_cfg_t       cfg_bank         [2];
  logic           ctrl_enable;
  logic           ctrl_enable_next;
  logic           sof_snap;
  logic           sof_req;
  logic           sof_ack;
  logic           sof_parity;
  logic           sof_refused;
  logic     [1:0] bank_release;
  logic           frame_done;
  logic     [5:2] status_set;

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
      .pprot           (pprot),
      .pready          (pready),
      .prdata          (prdata),
      .pslverr         (pslverr),
      .irq             (irq),
      .ctrl_enable     (ctrl_enable),
      .ctrl_enable_next(ctrl_enable_next),
      .sof_snap        (sof_snap),
      .sof_req         (sof_req),
      .sof_ack         (sof_ack),
      .sof_parity      (sof_parity),
      .sof_refused     (sof_refused),
      .cfg_bank        (cfg_bank),
      .bank_release    (bank_release),
      .frame_done      (frame_done),
      .status_set      ({1'b0, status_set}),
      .slice_err_set   ('0),
      .crc_err_set     ('0)
  );

  // INPUT SKID BUFFER
  // s_axis_tready comes from a register. The splitter sees an accepted beat in the same cycle,
  // or from the skid register while it holds the beat back.
  localparam int unsigned IN_W = PIXEL_W * PIXELS_PER_BEAT + 2;

  logic                               skid_valid;
  logic                               skid_ready;
  logic [PIXEL_W*PIXELS_PER_BEAT-1:0] skid_data;
  logic                               skid_user;
  logic                               skid_last;

  hsr_skid #(
      .WIDTH  (IN_W),
      .OUT_REG(1'b0)
  ) u_in_skid (
      .clk      (clk),
      .rst_n    (rst_n_sync),
      .open_next(ctrl_enable_next),
      .in_valid (s_axis_tvalid),
      .in_ready (s_axis_tready),
      .in_data  ({s_axis_tuser, s_axis_tlast, s_axis_tdata}),
      .out_valid(skid_valid),
      .out_ready(skid_ready),
      .out_data ({skid_user, skid_last, skid_data})
  );

  assign sof_snap = s_axis_tvalid && s_axis_tready && s_axis_tuser;

  // SPLITTER
  logic        [     NUM_SLICES-1:0] beat_push;
  hsr_in_pix_t [PIXELS_PER_BEAT-1:0] beat_pix;
  logic        [     NUM_SLICES-1:0] fifo_full;
  logic                              frame_cut;
  logic                              frame_cut_bank;
  logic        [       HEIGHT_W-1:0] frame_cut_lines;

  hsr_enc_splitter #(
      .NUM_SLICES     (NUM_SLICES),
      .PIXELS_PER_BEAT(PIXELS_PER_BEAT)
  ) u_splitter (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .cfg_bank       (cfg_bank),
      .ctrl_enable    (ctrl_enable),
      .port_enable    (port_enable),
      .s_axis_tvalid  (skid_valid),
      .s_axis_tready  (skid_ready),
      .s_axis_tdata   (skid_data),
      .s_axis_tuser   (skid_user),
      .s_axis_tlast   (skid_last),
      .sof_req        (sof_req),
      .sof_ack        (sof_ack),
      .sof_parity     (sof_parity),
      .sof_refused    (sof_refused),
      .beat_push      (beat_push),
      .beat_pix       (beat_pix),
      .fifo_full      (fifo_full),
      .frame_cut      (frame_cut),
      .frame_cut_bank (frame_cut_bank),
      .frame_cut_lines(frame_cut_lines),
      .status_set     (status_set)
  );

  // SLICE ENGINES
  logic [NUM_SLICES-1:0]                  chunk_valid;
  logic [NUM_SLICES-1:0][LINE_BITS_W-1:0] chunk_bits;
  logic [NUM_SLICES-1:0]                  chunk_first;
  logic [NUM_SLICES-1:0]                  chunk_bank;
  logic [NUM_SLICES-1:0]                  beat_req;
  logic [NUM_SLICES-1:0]                  beat_gnt;
  logic [NUM_SLICES-1:0]                  beat_valid;
  logic [NUM_SLICES-1:0][CHUNK_BUS_W-1:0] beat_data;

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    logic        in_valid;
    hsr_in_pix_t in_pix;
    logic        in_ready;
    logic        grp_valid;
    hsr_group_t  grp;
    logic        core_stall;
    logic        core_stall_next;

    hsr_enc_infifo #(
        .MAX_SLICE_WIDTH(MAX_SLICE_WIDTH),
        .PIXELS_PER_BEAT(PIXELS_PER_BEAT)
    ) u_infifo (
        .clk      (clk),
        .rst_n    (rst_n_sync),
        .beat_push(beat_push[slice]),
        .beat_pix (beat_pix),
        .beat_full(fifo_full[slice]),
        .in_valid (in_valid),
        .in_pix   (in_pix),
        .in_ready (in_ready)
    );

    hsr_enc_core #(
        .MAX_SLICE_WIDTH(MAX_SLICE_WIDTH)
    ) u_core (
        .clk       (clk),
        .rst_n     (rst_n_sync),
        .cfg_bank  (cfg_bank),
        .in_valid  (in_valid),
        .in_pix    (in_pix),
        .in_ready  (in_ready),
        .grp_valid (grp_valid),
        .grp       (grp),
        .stall_next(core_stall_next)
    );

    // SUBSTREAM CODERS AND BALANCE FIFOS
    // A group moves on only when the core is not stalled.
    logic                                                      grp_take;
    logic [NUM_SUBSTREAMS-1:0]                                 elem_valid;
    logic [NUM_SUBSTREAMS-1:0][    ELEM_W-1:0]                 elem_bits;
    logic [NUM_SUBSTREAMS-1:0][ELEM_LEN_W-1:0]                 elem_len;
    logic [NUM_SUBSTREAMS-1:0]                                 elem_line_first;
    logic [NUM_SUBSTREAMS-1:0]                                 elem_line_last;
    logic [NUM_SUBSTREAMS-1:0]                                 elem_row_first;
    logic [NUM_SUBSTREAMS-1:0]                                 elem_frame_first;
    logic [NUM_SUBSTREAMS-1:0]                                 elem_parity;
    logic [NUM_SUBSTREAMS-1:0][           1:0]                 bal_ready;
    logic [NUM_SUBSTREAMS-1:0][           1:0][MUX_WORD_W-1:0] bal_data;
    logic [NUM_SUBSTREAMS-1:0][           1:0]                 bal_pop;
    logic                                                      bal_line_done;

    assign grp_take = grp_valid && !core_stall;

    for (genvar sub = 0; sub < NUM_SUBSTREAMS; sub++) begin : g_sub
      hsr_enc_ssenc #(
          .SUBSTREAM  (sub),
          .CONTAINER_W(CONTAINER_W),
          .CONTAINERS (CONTAINERS)
      ) u_ssenc (
          .clk             (clk),
          .rst_n           (rst_n_sync),
          .grp_valid       (grp_take),
          .grp             (grp),
          .elem_valid      (elem_valid[sub]),
          .elem_bits       (elem_bits[sub]),
          .elem_len        (elem_len[sub]),
          .elem_line_first (elem_line_first[sub]),
          .elem_line_last  (elem_line_last[sub]),
          .elem_row_first  (elem_row_first[sub]),
          .elem_frame_first(elem_frame_first[sub]),
          .elem_parity     (elem_parity[sub])
      );

      hsr_enc_balance #(
          .ELEM_W(ELEM_W)
      ) u_balance (
          .clk           (clk),
          .rst_n         (rst_n_sync),
          .elem_valid    (elem_valid[sub]),
          .elem_bits     (elem_bits[sub]),
          .elem_len      (elem_len[sub]),
          .elem_line_last(elem_line_last[sub]),
          .word_ready    (bal_ready[sub]),
          .word_data     (bal_data[sub]),
          .word_pop      (bal_pop[sub]),
          .line_done     (bal_line_done)
      );
    end

    // MUX-WORD MODEL AND RATE BUFFER
    logic [                 2:0]                 word_count;
    logic [2*NUM_SUBSTREAMS-1:0][MUX_WORD_W-1:0] word_data;
    logic                                        chunk_start;
    logic                                        chunk_row_first;
    logic                                        chunk_frame_first;
    logic                                        chunk_parity;
    logic                                        chunk_end;
    logic                                        chunk_release;
    logic                                        word_ready;

    hsr_enc_muxmodel u_muxmodel (
        .clk              (clk),
        .rst_n            (rst_n_sync),
        .cfg_bank         (cfg_bank),
        .elem_valid       (elem_valid[0]),
        .elem_len         (elem_len),
        .elem_line_first  (elem_line_first[0]),
        .elem_line_last   (elem_line_last[0]),
        .elem_row_first   (elem_row_first[0]),
        .elem_frame_first (elem_frame_first[0]),
        .elem_parity      (elem_parity[0]),
        .core_stall       (core_stall),
        .core_stall_next  (core_stall_next),
        .bal_ready        (bal_ready),
        .bal_data         (bal_data),
        .bal_pop          (bal_pop),
        .bal_line_done    (bal_line_done),
        .word_count       (word_count),
        .word_data        (word_data),
        .chunk_start      (chunk_start),
        .chunk_row_first  (chunk_row_first),
        .chunk_frame_first(chunk_frame_first),
        .chunk_parity     (chunk_parity),
        .chunk_end        (chunk_end),
        .chunk_release    (chunk_release),
        .word_ready       (word_ready)
    );

    hsr_enc_ratebuf u_ratebuf (
        .clk              (clk),
        .rst_n            (rst_n_sync),
        .cfg_bank         (cfg_bank),
        .word_count       (word_count),
        .word_data        (word_data),
        .chunk_start      (chunk_start),
        .chunk_row_first  (chunk_row_first),
        .chunk_frame_first(chunk_frame_first),
        .chunk_parity     (chunk_parity),
        .chunk_end        (chunk_end),
        .chunk_release    (chunk_release),
        .word_ready       (word_ready),
        .chunk_valid      (chunk_valid[slice]),
        .chunk_bits       (chunk_bits[slice]),
        .chunk_first      (chunk_first[slice]),
        .chunk_bank       (chunk_bank[slice]),
        .beat_req         (beat_req[slice]),
        .beat_gnt         (beat_gnt[slice]),
        .beat_valid       (beat_valid[slice]),
        .beat_data        (beat_data[slice])
    );

    // Substreams 1 and 2 repeat the markers of substream 0.
    logic unused_marks;
    assign unused_marks = |{elem_valid[2:1], elem_line_first[2:1], elem_row_first[2:1],
                            elem_frame_first[2:1], elem_parity[2:1]};
  end

  // CHUNK PACKER
  hsr_chunk_packer #(
      .NUM_SLICES(NUM_SLICES)
  ) u_packer (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .cfg_bank       (cfg_bank),
      .chunk_valid    (chunk_valid),
      .chunk_bits     (chunk_bits),
      .chunk_first    (chunk_first),
      .chunk_bank     (chunk_bank),
      .beat_req       (beat_req),
      .beat_gnt       (beat_gnt),
      .beat_valid     (beat_valid),
      .beat_data      (beat_data),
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
