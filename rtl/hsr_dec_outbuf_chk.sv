// Assertions on the decoder output buffer: no overwrite of unread words, no read of unwritten ones.
module hsr_dec_outbuf_chk #(
    parameter int unsigned PIXELS_PER_BEAT = 8,
    parameter int unsigned LEVEL_W = 11,
    parameter int unsigned LANE_W = 3,
    parameter int unsigned DEPTH = 128,
    parameter int unsigned ADDR_W = 7,
    parameter int unsigned WORDS_W = 8,
    parameter int unsigned LINE_DEPTH = 8,
    parameter int unsigned LINE_CNT_W = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  word_done,
    input logic                  rd_en,
    input logic [    ADDR_W-1:0] wr_addr,
    input logic [    ADDR_W-1:0] rd_addr,
    input logic [   WORDS_W-1:0] words_ready,
    input logic                  line_push,
    input logic                  line_pop,
    input logic [LINE_CNT_W-1:0] line_count,
    input logic [   LEVEL_W-1:0] level,
    input logic [    LANE_W-1:0] gather_lane,
    input logic                  frame_abort,
    input logic                  abort_parity,
    input logic                  line_first_write,
    input logic [LINE_DEPTH-1:0] line_parities,
    input logic [LINE_CNT_W-2:0] line_rd_ptr,
    input logic                  tail_open,
    input logic                  tail_parity,
    input logic [LINE_CNT_W-2:0] tail_line
);

  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) word_done |-> words_ready < WORDS_W'(DEPTH))
  else $error("hsr_dec_outbuf: word written over an unread word");

  a_no_unwritten_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> words_ready != '0)
  else $error("hsr_dec_outbuf: read of a word not yet written");

  a_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) word_done && rd_en |-> wr_addr != rd_addr)
  else $error("hsr_dec_outbuf: read and write of one address in one cycle");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({word_done, rd_en, line_pop}))
  else $error("hsr_dec_outbuf: control unknown");

  a_line_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   line_push && !line_pop |-> line_count < LINE_CNT_W'(LINE_DEPTH))
  else $error("hsr_dec_outbuf: too many line starts held");

  a_line_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) line_pop |-> line_count != '0)
  else $error("hsr_dec_outbuf: line start popped while none is held");

  // LEVEL
  // The level counts the unread words and the pixels gathered into the next one, also across
  // an abort.
  a_level :
  assert property (@(posedge clk) disable iff (!rst_n)
                   level == LEVEL_W'(words_ready) * LEVEL_W'(PIXELS_PER_BEAT) + LEVEL_W'(gather_lane))
  else $error("hsr_dec_outbuf: level disagrees with the words and the gather");

  // A line starts at a word boundary, so the abandoned frame's pixels start one.
  a_line_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) line_first_write |-> gather_lane == '0)
  else $error("hsr_dec_outbuf: line starts inside a word");

  // FRAME ABORT
  // No line start of the abandoned frame is held after the abort, and the raster output does
  // not take the frame's first line in the abort cycle.
  function automatic logic held_with(input logic [LINE_DEPTH-1:0] parities,
                                     input logic [LINE_CNT_W-2:0] head,
                                     input logic [LINE_CNT_W-1:0] count, input logic want);
    for (int i = 0; i < LINE_DEPTH; i++) begin
      logic [LINE_CNT_W-2:0] position;  // place in the queue, 0 for the head
      position = (LINE_CNT_W - 1)'(i) - head;
      if (LINE_CNT_W'(position) < count && parities[i] == want) return 1'b1;
    end
    return 1'b0;
  endfunction

  a_abort_lines :
  assert property (@(posedge clk) disable iff (!rst_n) frame_abort |=> !held_with(
      line_parities, line_rd_ptr, line_count, $past(abort_parity)
  ))
  else $error("hsr_dec_outbuf: line of the abandoned frame left after the abort");

  a_abort_no_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
                   frame_abort && tail_open && tail_parity == abort_parity |->
                   !(line_pop && line_rd_ptr == tail_line))
  else $error("hsr_dec_outbuf: first line of the abandoned frame taken in the abort cycle");

endmodule

bind hsr_dec_outbuf hsr_dec_outbuf_chk #(
    .PIXELS_PER_BEAT(PIXELS_PER_BEAT),
    .LEVEL_W        (LEVEL_W),
    .LANE_W         (LANE_W),
    .DEPTH          (DEPTH),
    .ADDR_W         (ADDR_W),
    .WORDS_W        (WORDS_W),
    .LINE_DEPTH     (LINE_DEPTH),
    .LINE_CNT_W     ($clog2(LINE_DEPTH) + 1)
) u_hsr_dec_outbuf_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .word_done       (word_done),
    .rd_en           (rd_en),
    .wr_addr         (wr_addr),
    .rd_addr         (rd_addr),
    .words_ready     (words_ready),
    .line_push       (line_push),
    .line_pop        (line_pop),
    .line_count      (line_count),
    .level           (level),
    .gather_lane     (gather_lane),
    .frame_abort     (frame_abort),
    .abort_parity    (abort_parity),
    .line_first_write(wr_keep && wr_line_first),
    .line_parities   (line_parities),
    .line_rd_ptr     (line_rd_ptr),
    .tail_open       (tail_open),
    .tail_parity     (tail_parity),
    .tail_line       (tail_line)
);
