// Assertions on the line buffer: stream handshakes, write queue room and read-before-write order.
module hsr_linebuf_chk #(
    parameter int unsigned ADDR_W = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              rd_next,
    input logic              rd_valid,
    input logic              queue_push,
    input logic              queue_pop,
    input logic              queue_valid_0,
    input logic              queue_valid_1,
    input logic              ram_en,
    input logic              ram_we,
    input logic [ADDR_W-1:0] ram_addr,
    input logic              queue_head_tag,
    input logic              rd_line_tag,
    input logic [  ADDR_W:0] rd_fetch_addr
);

  logic ram_write;

  assign ram_write = ram_en & ram_we;

  a_read_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rd_next |-> rd_valid);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push && !queue_pop |-> !queue_valid_1);

  a_write_has_data :
  assert property (@(posedge clk) disable iff (!rst_n) ram_write |-> queue_valid_0);

  // A word of the current line is written only after the reader fetched the previous line's
  // word at that address, and a late word of the old line before the new reader fetches it.
  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    ram_write && queue_head_tag == rd_line_tag |-> (ADDR_W + 1)'(ram_addr) < rd_fetch_addr);

  a_old_write_before_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    ram_write && queue_head_tag != rd_line_tag |-> (ADDR_W + 1)'(ram_addr) >= rd_fetch_addr);

endmodule

bind hsr_linebuf hsr_linebuf_chk #(
    .ADDR_W(ADDR_W)
) u_hsr_linebuf_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .rd_next       (rd_next),
    .rd_valid      (rd_valid),
    .queue_push    (queue_push),
    .queue_pop     (queue_pop),
    .queue_valid_0 (queue_valid[0]),
    .queue_valid_1 (queue_valid[1]),
    .ram_en        (ram_en),
    .ram_we        (ram_we),
    .ram_addr      (ram_addr),
    .queue_head_tag(queue_entry[0].line_tag),
    .rd_line_tag   (rd_line_tag),
    .rd_fetch_addr (rd_fetch_addr)
);
