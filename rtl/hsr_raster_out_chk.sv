// Assertions on the raster output: pixel stream handshake, read order and the start rule.
module hsr_raster_out_chk #(
    parameter int unsigned NUM_SLICES = 8,
    parameter int unsigned DATA_W = 288
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic [    DATA_W-1:0] m_axis_tdata,
    input logic                  m_axis_tuser,
    input logic                  m_axis_tlast,
    input logic [NUM_SLICES-1:0] buf_rd_en,
    input logic [NUM_SLICES-1:0] buf_rd_avail,
    input logic                  slice_starved,         // sending, next word not yet written
    input logic                  fifo_room,
    input logic                  underrun,
    input logic                  fifo_full,
    input logic                  read_pending_q,
    input logic                  line_go,
    input logic                  line_chain,
    input logic                  line_last_beat,
    input logic                  frame_open,
    input logic [NUM_SLICES-1:0] slice_active,
    input logic [NUM_SLICES-1:0] buf_line_frame_first,
    input logic [NUM_SLICES-1:0] buf_line_parity,
    input logic [           1:0] bank_release,
    input logic                  frame_abort,
    input logic                  abort_run,
    input logic [           1:0] bank_held,
    input logic                  abort_parity,
    input logic                  abort_pass,
    input logic                  abort_finish,
    input logic                  abort_done,
    input logic [           1:0] abort_bank,
    input logic                  frame_end_sent,
    input logic                  abandon
);

  // PIXEL STREAM
  a_axis_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid
                   && $stable(
      {m_axis_tdata, m_axis_tuser, m_axis_tlast}
  ))
  else $error("hsr_raster_out: beat changed or dropped before it was taken");

  a_axis_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_axis_tvalid))
  else $error("hsr_raster_out: tvalid unknown");

  // BUFFER READS
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(buf_rd_en))
  else $error("hsr_raster_out: two slices read in one cycle");

  a_written_only :
  assert property (@(posedge clk) disable iff (!rst_n) (buf_rd_en & ~buf_rd_avail) == '0)
  else $error("hsr_raster_out: read of an unwritten word");

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending_q |-> !fifo_full)
  else $error("hsr_raster_out: read data arrived with the output FIFO full");

  // A line that has started should not wait on an engine. This is a warning
  // because the output stays correct, only with a gap, which UNDERRUN records.
  a_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) !slice_starved)
  else $warning("hsr_raster_out: start rule did not hold, the line has a gap");

  a_underrun_set :
  assert property (@(posedge clk) disable iff (!rst_n) slice_starved && fifo_room |=> underrun)
  else $error("hsr_raster_out: a wait for an unwritten word was not reported");

  a_underrun_cause :
  assert property (@(posedge clk) disable iff (!rst_n) underrun |-> $past(
      slice_starved && fifo_room
  ))
  else $error("hsr_raster_out: underrun reported without a wait");

  // LINE STARTS
  a_line_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
                   line_go |-> ((buf_line_frame_first ^ {NUM_SLICES{buf_line_frame_first[0]}})
                   & slice_active) == '0 && ((buf_line_parity ^ {NUM_SLICES{buf_line_parity[0]}})
                   & slice_active) == '0)
  else $error("hsr_raster_out: slices disagree on the frame of a line");

  // A line started behind the last beat of the one before stays in its frame.
  a_chain_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
                   line_chain |-> line_last_beat && frame_open
                   && (buf_line_frame_first & slice_active) == '0)
  else $error("hsr_raster_out: a line of a new frame started without its configuration");

  // FRAME ABORT
  a_abort_single :
  assert property (@(posedge clk) disable iff (!rst_n) frame_abort |-> !abort_run && !abort_pass)
  else $error("hsr_raster_out: frame abort while the last one is still running");

  // Between the abort and its end no line of the abandoned frame starts.
  logic abort_open;
  logic abort_open_parity;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_open <= 1'b0;
      abort_open_parity <= 1'b0;
    end else if (frame_abort) begin
      abort_open <= 1'b1;
      abort_open_parity <= abort_parity;
    end else if (abort_done) begin
      abort_open <= 1'b0;
    end
  end

  a_abort_no_line :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (frame_abort ? buf_line_parity[0] == abort_parity :
                    abort_open && buf_line_parity[0] == abort_open_parity) |-> !line_go)
  else $error("hsr_raster_out: line of the abandoned frame started during its abort");

  // The abort releases the abandoned frame's bank and no other, and an older frame keeps its
  // bank until its own end.
  a_abort_release :
  assert property (@(posedge clk) disable iff (!rst_n)
                   abort_finish |=> (bank_release & abort_bank) == (bank_held & abort_bank))
  else $error("hsr_raster_out: the abandoned frame's bank was not released");

  a_abort_keeps_older :
  assert property (@(posedge clk) disable iff (!rst_n)
                   abort_finish && !frame_end_sent && !abandon |=> (bank_release & ~abort_bank) == '0)
  else $error("hsr_raster_out: an abort released the bank of an older frame");

  a_abort_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) abort_run |-> buf_rd_en == '0)
  else $error("hsr_raster_out: output buffer read during an abort");

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_release & ~bank_held) == '0)
  else $error("hsr_raster_out: release of a bank that no frame in the decoder holds");

  a_release_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(bank_release))
  else $error("hsr_raster_out: bank_release unknown");

endmodule

bind hsr_raster_out hsr_raster_out_chk #(
    .NUM_SLICES(NUM_SLICES),
    .DATA_W    (DATA_W)
) u_hsr_raster_out_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .m_axis_tvalid       (m_axis_tvalid),
    .m_axis_tready       (m_axis_tready),
    .m_axis_tdata        (m_axis_tdata),
    .m_axis_tuser        (m_axis_tuser),
    .m_axis_tlast        (m_axis_tlast),
    .buf_rd_en           (buf_rd_en),
    .buf_rd_avail        (buf_rd_avail),
    .slice_starved       ((raster_state == RASTER_SEND) && !abort_run_q && !buf_rd_avail[slice_q]),
    .fifo_room           (fifo_room),
    .underrun            (underrun),
    .fifo_full           (fifo_full),
    .read_pending_q      (read_pending_q),
    .line_go             (line_go),
    .line_chain          (line_chain),
    .line_last_beat      (line_last_beat),
    .frame_open          (frame_open_q),
    .slice_active        (slice_active),
    .buf_line_frame_first(buf_line_frame_first),
    .buf_line_parity     (buf_line_parity),
    .bank_release        (bank_release),
    .frame_abort         (frame_abort),
    .abort_run           (abort_run_q),
    .bank_held           (bank_held_q),
    .abort_parity        (abort_parity),
    .abort_pass          (abort_pass_q),
    .abort_finish        (abort_finish),
    .abort_done          (abort_done),
    .abort_bank          (abort_bank_q),
    .frame_end_sent      (frame_end_sent),
    .abandon             (abandon)
);
