// Hisar-DSC decoder top: chunk demultiplexer, slice engines, raster output and registers.
module hsr_dec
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

  // One line of the widest slice plus eight words, so an engine can run ahead
  // into the next line while the raster output drains the current one.
  localparam int unsigned OUT_DEPTH = MAX_SLICE_WIDTH / PIXELS_PER_BEAT + 8;
  localparam int unsigned LEVEL_W = $clog2(OUT_DEPTH * PIXELS_PER_BEAT + 1);

  // RESET
  logic rst_sync_n;
  logic port_open;  // low in reset and in the first cycle after it

  hsr_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_sync_n)
  );

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      port_open <= 1'b0;
    end else begin
      port_open <= 1'b1;
    end
  end

  // REGISTERS
  hsr_cfg_t cfg_bank[2];
  logic ctrl_enable;
  logic ctrl_enable_next;
  logic sof_snap;
  logic sof_req;
  logic sof_ack;
  logic sof_parity;
  logic sof_refused;
  logic [1:0] bank_release;
  logic frame_done;
  logic [6:2] status_set;
  logic [NUM_SLICES-1:0] slice_err_set;
  logic [NUM_SLICES-1:0] crc_err_set;

  hsr_regs #(
      .IS_DECODER     (1'b1),
      .NUM_SLICES     (NUM_SLICES),
      .PIXELS_PER_BEAT(PIXELS_PER_BEAT),
      .MAX_SLICE_WIDTH(MAX_SLICE_WIDTH)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_sync_n),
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
      .status_set      (status_set),
      .slice_err_set   (slice_err_set),
      .crc_err_set     (crc_err_set)
  );

  // FRAME ABORT
  // Raised by the chunk demux for a short frame and answered by the raster output once the
  // back half has dropped the frame. Only the frame in the demux is dropped, and its bank
  // parity tells its chunks, groups and lines from those of an older frame.
  logic frame_abort;
  logic abort_done;
  logic abort_parity;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      abort_parity <= 1'b0;
    end else if (sof_ack) begin
      abort_parity <= sof_parity;
    end
  end

  // INPUT SKID BUFFER
  // s_axis_tready comes from a register. The demux sees an accepted beat in the same cycle, or
  // from the skid register while it holds the beat back.
  localparam int unsigned IN_W = CHUNK_BUS_W + CHUNK_KEEP_W + 2;

  logic                    skid_valid;
  logic                    skid_ready;
  logic [ CHUNK_BUS_W-1:0] skid_data;
  logic [CHUNK_KEEP_W-1:0] skid_keep;
  logic                    skid_user;
  logic                    skid_last;

  hsr_skid #(
      .WIDTH  (IN_W),
      .OUT_REG(1'b0)
  ) u_in_skid (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .open_next(ctrl_enable_next),
      .in_valid (s_axis_tvalid),
      .in_ready (s_axis_tready),
      .in_data  ({s_axis_tuser, s_axis_tlast, s_axis_tkeep, s_axis_tdata}),
      .out_valid(skid_valid),
      .out_ready(skid_ready),
      .out_data ({skid_user, skid_last, skid_keep, skid_data})
  );

  assign sof_snap = s_axis_tvalid && s_axis_tready && s_axis_tuser;

  // CHUNK DEMULTIPLEXER
  // The stream is held off while CTRL.ENABLE is clear.
  logic                   stream_open;
  logic                   demux_tready;
  logic [ NUM_SLICES-1:0] rx_valid;
  logic [ NUM_SLICES-1:0] rx_ready;
  logic [CHUNK_BUS_W-1:0] rx_data;
  logic                   rx_chunk_first;
  logic [LINE_BITS_W-1:0] rx_line_bits;
  logic                   rx_row_first;
  logic                   rx_frame_first;
  logic                   rx_parity;
  logic [ NUM_SLICES-1:0] demux_slice_err;
  logic [ NUM_SLICES-1:0] demux_crc_fail;
  logic [ NUM_SLICES-1:0] demux_rx_damaged;
  logic                   sof_early;
  logic                   stray_beat;

  assign stream_open = port_open && ctrl_enable;
  assign skid_ready  = demux_tready;

  hsr_chunk_demux #(
      .NUM_SLICES(NUM_SLICES)
  ) u_demux (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .cfg_bank      (cfg_bank),
      .stream_open   (stream_open),
      .s_axis_tvalid (skid_valid),
      .s_axis_tready (demux_tready),
      .s_axis_tdata  (skid_data),
      .s_axis_tkeep  (skid_keep),
      .s_axis_tlast  (skid_last),
      .s_axis_tuser  (skid_user),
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
      .rx_damaged    (demux_rx_damaged),
      .frame_abort   (frame_abort),
      .abort_done    (abort_done),
      .slice_err     (demux_slice_err),
      .crc_fail      (demux_crc_fail),
      .sof_early     (sof_early),
      .stray_beat    (stray_beat)
  );

  // SLICE ENGINES
  logic         [NUM_SLICES-1:0]                      front_slice_err;
  logic         [NUM_SLICES-1:0]                      back_slice_err;
  logic         [NUM_SLICES-1:0]                      buf_rd_en;
  hsr_bus_pix_t [NUM_SLICES-1:0][PIXELS_PER_BEAT-1:0] buf_rd_data;
  logic         [NUM_SLICES-1:0]                      buf_rd_avail;
  logic         [NUM_SLICES-1:0][        LEVEL_W-1:0] buf_level;
  logic         [NUM_SLICES-1:0]                      buf_line_valid;
  logic         [NUM_SLICES-1:0]                      buf_line_frame_first;
  logic         [NUM_SLICES-1:0]                      buf_line_parity;
  logic         [NUM_SLICES-1:0]                      buf_line_pop;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_engine
    logic                           chunk_valid;
    logic         [LINE_BITS_W-1:0] chunk_end_bits;
    logic                           chunk_row_first;
    logic                           chunk_frame_first;
    logic                           chunk_parity;
    logic                           chunk_parity_q;
    logic                           chunk_start_ok;
    logic                           chunk_complete;
    logic                           chunk_pad_any;
    logic         [LINE_BITS_W-1:0] chunk_pad_last;
    logic                           chunk_damaged;
    logic                           chunk_drop;
    logic                           chunk_done;
    logic                           beat_avail;
    logic                           next_beat_avail;
    logic                           beat_req;
    logic                           beat_fetch;
    logic                           beat_valid;
    logic         [CHUNK_BUS_W-1:0] beat_data;
    logic                           grp_valid;
    hsr_group_t                     grp;
    logic                           grp_ready;
    logic                           out_valid;
    hsr_bus_pix_t                   out_pix;
    logic                           out_line_first;
    logic                           out_frame_first;
    logic                           out_parity;

    hsr_dec_rxbuf u_rxbuf (
        .clk              (clk),
        .rst_n            (rst_sync_n),
        .cfg_bank         (cfg_bank),
        .flush            (frame_abort),
        .flush_parity     (abort_parity),
        .wr_valid         (rx_valid[s]),
        .wr_ready         (rx_ready[s]),
        .wr_data          (rx_data),
        .wr_chunk_first   (rx_chunk_first),
        .wr_line_bits     (rx_line_bits),
        .wr_row_first     (rx_row_first),
        .wr_frame_first   (rx_frame_first),
        .wr_parity        (rx_parity),
        .wr_damaged       (demux_rx_damaged[s]),
        .chunk_valid      (chunk_valid),
        .chunk_end_bits   (chunk_end_bits),
        .chunk_row_first  (chunk_row_first),
        .chunk_frame_first(chunk_frame_first),
        .chunk_parity     (chunk_parity),
        .chunk_parity_q   (chunk_parity_q),
        .chunk_start_ok   (chunk_start_ok),
        .chunk_complete   (chunk_complete),
        .chunk_pad_any    (chunk_pad_any),
        .chunk_pad_last   (chunk_pad_last),
        .chunk_damaged    (chunk_damaged),
        .chunk_drop       (chunk_drop),
        .chunk_done       (chunk_done),
        .beat_avail       (beat_avail),
        .next_beat_avail  (next_beat_avail),
        .beat_req         (beat_req),
        .beat_fetch       (beat_fetch),
        .beat_valid       (beat_valid),
        .beat_data        (beat_data)
    );

    hsr_dec_front u_front (
        .clk              (clk),
        .rst_n            (rst_sync_n),
        .cfg_bank         (cfg_bank),
        .flush            (frame_abort),
        .flush_parity     (abort_parity),
        .chunk_valid      (chunk_valid),
        .chunk_end_bits   (chunk_end_bits),
        .chunk_row_first  (chunk_row_first),
        .chunk_frame_first(chunk_frame_first),
        .chunk_parity     (chunk_parity),
        .chunk_parity_q   (chunk_parity_q),
        .chunk_start_ok   (chunk_start_ok),
        .chunk_complete   (chunk_complete),
        .chunk_pad_any    (chunk_pad_any),
        .chunk_pad_last   (chunk_pad_last),
        .chunk_damaged    (chunk_damaged),
        .chunk_drop       (chunk_drop),
        .chunk_done       (chunk_done),
        .beat_avail       (beat_avail),
        .next_beat_avail  (next_beat_avail),
        .beat_req         (beat_req),
        .beat_fetch       (beat_fetch),
        .beat_valid       (beat_valid),
        .beat_data        (beat_data),
        .grp_valid        (grp_valid),
        .grp              (grp),
        .grp_ready        (grp_ready),
        .slice_err        (front_slice_err[s])
    );

    hsr_dec_back #(
        .MAX_SLICE_WIDTH(MAX_SLICE_WIDTH),
        .PIXELS_PER_BEAT(PIXELS_PER_BEAT),
        .OUT_DEPTH      (OUT_DEPTH)
    ) u_back (
        .clk            (clk),
        .rst_n          (rst_sync_n),
        .cfg_bank       (cfg_bank),
        .frame_abort    (frame_abort),
        .abort_parity   (abort_parity),
        .grp_valid      (grp_valid),
        .grp            (grp),
        .grp_ready      (grp_ready),
        .out_valid      (out_valid),
        .out_pix        (out_pix),
        .out_line_first (out_line_first),
        .out_frame_first(out_frame_first),
        .out_parity     (out_parity),
        .out_release    (buf_rd_en[s]),
        .out_level      (buf_level[s]),
        .slice_err      (back_slice_err[s])
    );

    hsr_dec_outbuf #(
        .PIXELS_PER_BEAT(PIXELS_PER_BEAT),
        .DEPTH          (OUT_DEPTH),
        .LEVEL_W        (LEVEL_W)
    ) u_outbuf (
        .clk             (clk),
        .rst_n           (rst_sync_n),
        .frame_abort     (frame_abort),
        .abort_parity    (abort_parity),
        .wr_en           (out_valid),
        .wr_pix          (out_pix),
        .wr_line_first   (out_line_first),
        .wr_frame_first  (out_frame_first),
        .wr_parity       (out_parity),
        .rd_en           (buf_rd_en[s]),
        .rd_data         (buf_rd_data[s]),
        .rd_avail        (buf_rd_avail[s]),
        .level           (buf_level[s]),
        .line_valid      (buf_line_valid[s]),
        .line_frame_first(buf_line_frame_first[s]),
        .line_parity     (buf_line_parity[s]),
        .line_pop        (buf_line_pop[s])
    );
  end

  // RASTER OUTPUT
  logic                               raster_tvalid;
  logic                               raster_tready;
  logic [PIXEL_W*PIXELS_PER_BEAT-1:0] raster_tdata;
  logic                               raster_tuser;
  logic                               raster_tlast;
  logic                               raster_frame_end;
  logic                               raster_underrun;
  logic [                        1:0] bank_take;

  assign bank_take = {
    sof_ack && !sof_refused && sof_parity, sof_ack && !sof_refused && !sof_parity
  };

  hsr_raster_out #(
      .NUM_SLICES     (NUM_SLICES),
      .PIXELS_PER_BEAT(PIXELS_PER_BEAT),
      .MAX_SLICE_WIDTH(MAX_SLICE_WIDTH),
      .LEVEL_W        (LEVEL_W)
  ) u_raster_out (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .cfg_bank            (cfg_bank),
      .frame_abort         (frame_abort),
      .abort_parity        (abort_parity),
      .bank_take           (bank_take),
      .abort_done          (abort_done),
      .buf_rd_en           (buf_rd_en),
      .buf_rd_data         (buf_rd_data),
      .buf_rd_avail        (buf_rd_avail),
      .buf_level           (buf_level),
      .buf_line_valid      (buf_line_valid),
      .buf_line_frame_first(buf_line_frame_first),
      .buf_line_parity     (buf_line_parity),
      .buf_line_pop        (buf_line_pop),
      .m_axis_tvalid       (raster_tvalid),
      .m_axis_tready       (raster_tready),
      .m_axis_tdata        (raster_tdata),
      .m_axis_tuser        (raster_tuser),
      .m_axis_tlast        (raster_tlast),
      .m_axis_frame_end    (raster_frame_end),
      .bank_release        (bank_release),
      .underrun            (raster_underrun)
  );

  // OUTPUT STAGE
  // The pixel stream leaves from registers. The frame's last beat carries its mark through the
  // stage, so FRAME_DONE follows that beat at the port as before.
  localparam int unsigned OUT_W = PIXEL_W * PIXELS_PER_BEAT + 3;

  logic out_frame_end;

  hsr_skid #(
      .WIDTH  (OUT_W),
      .OUT_REG(1'b1)
  ) u_out_stage (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .open_next(1'b1),
      .in_valid (raster_tvalid),
      .in_ready (raster_tready),
      .in_data  ({raster_frame_end, raster_tuser, raster_tlast, raster_tdata}),
      .out_valid(m_axis_tvalid),
      .out_ready(m_axis_tready),
      .out_data ({out_frame_end, m_axis_tuser, m_axis_tlast, m_axis_tdata})
  );

  // UNDERRUN waits one more cycle, as the gap it reports does in the stage.
  logic underrun_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      frame_done <= 1'b0;
      underrun_q <= 1'b0;
    end else begin
      frame_done <= m_axis_tvalid && m_axis_tready && out_frame_end;
      underrun_q <= raster_underrun;
    end
  end

  // STATUS EVENTS
  // A CRC failure sets SLICE_ERR and SLICE_ERROR through crc_err_set in the registers.
  assign slice_err_set = demux_slice_err | front_slice_err | back_slice_err;
  assign status_set[2] = |slice_err_set;
  assign status_set[3] = sof_early;
  assign status_set[4] = stray_beat;
  assign status_set[5] = 1'b0;
  assign crc_err_set   = demux_crc_fail;
  assign status_set[6] = underrun_q;

endmodule
