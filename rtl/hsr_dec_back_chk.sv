// Assertions on the decoder back end: group handshake, line framing, credit and pipeline counts.
module hsr_dec_back_chk
  import hsr_pkg::*;
#(
    parameter int unsigned CREDIT_MAX = 1024,
    parameter int unsigned CREDIT_W = 11,
    parameter int unsigned PIXELS_PER_BEAT = 8
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      grp_valid,
    input hsr_group_t                grp,
    input logic                      grp_ready,
    input logic                      grp_line_first,
    input logic                      grp_line_last,
    input logic                      line_open,
    input logic                      line_chain,
    input logic                      line_run,
    input logic                      grp_frame_first,
    input logic                      row_open,
    input logic                      group_start,
    input logic                      group_done,
    input logic                      issue,
    input logic                      pad,
    input logic                      x_zero,
    input logic                      lb_rd_valid,
    input logic       [ WIDTH_W-1:0] x_q,
    input logic       [ WIDTH_W-1:0] width_q,
    input logic       [CREDIT_W-1:0] credit,
    input logic                      out_release,
    input logic       [         3:0] inflight,
    input logic                      valid_s2,
    input logic                      pad_s2,
    input logic                      out_valid,
    input logic                      grp_held,
    input logic                      grp_parity,
    input logic                      abort_q,
    input logic                      abort_window,
    input logic                      abort_parity_q,
    input logic                      flush_q,
    input logic                      credit_reload,
    input logic       [CREDIT_W-1:0] out_level
);

  // GROUP HANDSHAKE
  // A frame abort may drop the head group on both sides of the handshake, in the abort cycle or
  // the one after it.
  a_grp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   grp_valid && !grp_ready && !abort_window |=> grp_valid && $stable(
      grp
  ))
  else $error("hsr_dec_back: group record changed or dropped before it was taken");

  a_grp_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(grp_valid))
  else $error("hsr_dec_back: grp_valid unknown");

  // POSITION TESTS
  a_pad_exact :
  assert property (@(posedge clk) disable iff (!rst_n) pad == (x_q >= width_q))
  else $error("hsr_dec_back: registered padding test differs from the position");

  a_x_zero_exact :
  assert property (@(posedge clk) disable iff (!rst_n) x_zero == (x_q == '0))
  else $error("hsr_dec_back: registered left-edge test differs from the position");

  // LINE FRAMING
  a_line_first :
  assert property (@(posedge clk) disable iff (!rst_n) line_open |-> grp_line_first)
  else $error("hsr_dec_back: a line starts with a group that is not group 0");

  a_chain_first :
  assert property (@(posedge clk) disable iff (!rst_n)
                   line_chain |-> grp_valid && grp.line_first && !grp.frame_first)
  else $error("hsr_dec_back: a line chained behind one that is not group 0 of the same frame");

  a_frame_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
                   line_open && grp_frame_first |-> inflight == '0)
  else $error("hsr_dec_back: a frame opens with pixels of the old one in flight");

  a_chain_next :
  assert property (@(posedge clk) disable iff (!rst_n) line_chain |=> line_run && x_q == '0)
  else $error("hsr_dec_back: chained line did not start in the next cycle");

  // The history drops pushes in the two cycles after a clear, which must hold only pixels of
  // the old row, so the new row issues no earlier than the cycle after the clear.
  a_row_push :
  assert property (@(posedge clk) disable iff (!rst_n) row_open |=> x_q == '0)
  else $error("hsr_dec_back: a new slice row issued in the cycle of its clear");

  a_row_no_issue :
  assert property (@(posedge clk) disable iff (!rst_n) row_open |-> !group_start)
  else $error("hsr_dec_back: history cleared in the cycle of a lookup");

  a_no_early_line :
  assert property (@(posedge clk) disable iff (!rst_n)
                   group_start && (x_q != '0) |-> !grp_line_first)
  else $error("hsr_dec_back: group 0 of a line inside a line");

  // The last group ends on W - 1 or on one of its two padding pixels.
  a_line_length :
  assert property (@(posedge clk) disable iff (!rst_n)
                   group_done && grp_line_last |->
                   (x_q + 1'b1 >= width_q) && (x_q < width_q + WIDTH_W'(2)))
  else $error("hsr_dec_back: line of %0d pixels for a width of %0d", x_q + 1, width_q);

  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> x_q < width_q + WIDTH_W'(2))
  else $error("hsr_dec_back: pixel past the last group of the line");

  a_read_valid :
  assert property (@(posedge clk) disable iff (!rst_n) issue && !pad |-> lb_rd_valid)
  else $error("hsr_dec_back: line buffer read without data");

  // OUTPUT CREDIT
  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) credit <= CREDIT_W'(CREDIT_MAX))
  else $error("hsr_dec_back: output credit %0d above the buffer size", credit);

  a_credit_return :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_release |->
                   credit <= CREDIT_W'(CREDIT_MAX - PIXELS_PER_BEAT) + CREDIT_W'(issue && !pad))
  else $error("hsr_dec_back: more output words released than written");

  a_credit_issue :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> credit != '0)
  else $error("hsr_dec_back: pixel issued without output room");

  // FRAME ABORT
  // In the cycle after an abort that finds the abandoned frame in the pipeline, the back end is
  // empty and sends nothing more of the frame.
  a_abort_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
                   flush_q |-> !grp_held && !line_run && inflight == '0 && !out_valid)
  else $error("hsr_dec_back: state of the dropped frame left after an abort");

  // No group of the abandoned frame is held after the two cycles of the abort.
  a_abort_no_group :
  assert property (@(posedge clk) disable iff (!rst_n)
                   abort_q |-> !(grp_held && grp_parity == abort_parity_q) ##1
                   !(grp_held && grp_parity == abort_parity_q))
  else $error("hsr_dec_back: group of the abandoned frame held after the abort");

  // The credit is reloaded from the output buffer's level after its drop, in a cycle without a
  // write to the buffer, and accounts for every pixel still to be written.
  a_abort_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   credit_reload |-> !out_valid ##1
                   credit + CREDIT_W'(out_level) == CREDIT_W'(CREDIT_MAX) - CREDIT_W'($past(
      issue && !pad
  )))
  else $error("hsr_dec_back: output credit after an abort disagrees with the output buffer");

  // PIXELS IN FLIGHT
  a_inflight_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (4'(valid_s2 && pad_s2) + 4'(out_valid)) <= inflight)
  else $error("hsr_dec_back: pixel count in flight underflows");

endmodule

bind hsr_dec_back hsr_dec_back_chk #(
    .CREDIT_MAX     (CREDIT_MAX),
    .CREDIT_W       (CREDIT_W),
    .PIXELS_PER_BEAT(PIXELS_PER_BEAT)
) u_hsr_dec_back_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .grp_valid      (grp_valid),
    .grp            (grp),
    .grp_ready      (grp_ready),
    .grp_line_first (grp_q.line_first),
    .grp_line_last  (grp_q.line_last),
    .line_open      (line_open),
    .line_chain     (line_chain),
    .line_run       (line_run),
    .grp_frame_first(grp_q.frame_first),
    .row_open       (row_open),
    .group_start    (group_start),
    .group_done     (group_done),
    .issue          (issue),
    .pad            (pad),
    .x_zero         (x_zero),
    .lb_rd_valid    (lb_rd_valid),
    .x_q            (x_q),
    .width_q        (width_q),
    .credit         (credit),
    .out_release    (out_release),
    .inflight       (inflight),
    .valid_s2       (valid_s2),
    .pad_s2         (pad_s2),
    .out_valid      (out_valid),
    .grp_held       (grp_held),
    .grp_parity     (grp_q.parity),
    .abort_q        (abort_q),
    .abort_window   (frame_abort || abort_q),
    .abort_parity_q (abort_parity_q),
    .flush_q        (flush_q),
    .credit_reload  (credit_reload),
    .out_level      (out_level)
);
