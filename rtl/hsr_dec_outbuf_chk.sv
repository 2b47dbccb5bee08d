// Assertions on the decoder output buffer: no overwrite of unread words, no read of unwritten ones.
module hsr_dec_outbuf_chk #(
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
    input logic [LINE_CNT_W-1:0] line_count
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

endmodule

bind hsr_dec_outbuf hsr_dec_outbuf_chk #(
    .DEPTH     (DEPTH),
    .ADDR_W    (ADDR_W),
    .WORDS_W   (WORDS_W),
    .LINE_DEPTH(LINE_DEPTH),
    .LINE_CNT_W($clog2(LINE_DEPTH) + 1)
) u_hsr_dec_outbuf_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .word_done  (word_done),
    .rd_en      (rd_en),
    .wr_addr    (wr_addr),
    .rd_addr    (rd_addr),
    .words_ready(words_ready),
    .line_push  (line_push),
    .line_pop   (line_pop),
    .line_count (line_count)
);
