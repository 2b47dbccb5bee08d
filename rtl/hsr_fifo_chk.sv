// Assertions of hsr_fifo.
module hsr_fifo_chk #(
    parameter int unsigned DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push,
    input logic                       full,
    input logic                       pop,
    input logic                       empty,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic push_accept;
  logic pop_accept;
  logic [COUNT_W-1:0] count_next;

  assign push_accept = push && !full;
  assign pop_accept  = pop && !empty;
  assign count_next  = count + COUNT_W'(push_accept) - COUNT_W'(pop_accept);

  // HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push, pop}))
  else $error("hsr_fifo: push or pop unknown");

  assert property (@(posedge clk) disable iff (!rst_n) !(push && full))
  else $error("hsr_fifo: push while full");

  assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty))
  else $error("hsr_fifo: pop while empty");

  // OCCUPANCY
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH)
  else $error("hsr_fifo: count %0d above depth", count);

  assert property (@(posedge clk) disable iff (!rst_n) full == (count == COUNT_W'(DEPTH)))
  else $error("hsr_fifo: full flag disagrees with count");

  assert property (@(posedge clk) disable iff (!rst_n) empty == (count == '0))
  else $error("hsr_fifo: empty flag disagrees with count");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> count == $past(count_next))
  else $error("hsr_fifo: count does not follow push and pop");

endmodule

bind hsr_fifo hsr_fifo_chk #(
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .full (full),
    .pop  (pop),
    .empty(empty),
    .count(count)
);
