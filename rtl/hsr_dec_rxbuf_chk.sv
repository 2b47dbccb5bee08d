// Assertions of the decoder receive buffer, bound to every hsr_dec_rxbuf.
module hsr_dec_rxbuf_chk
  import hsr_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          wr_valid,
    input logic                          wr_ready,
    input logic        [CHUNK_BUS_W-1:0] wr_data,
    input logic                          wr_chunk_first,
    input logic                          beat_req,
    input logic                          beat_avail,
    input logic                          chunk_done,
    input logic                          chunk_valid,
    input logic signed [            9:0] occupancy,
    input logic        [            1:0] wfifo_count,
    input logic        [            2:0] desc_count,
    input logic                          wfifo_push,
    input logic                          wfifo_full,
    input logic                          desc_push,
    input logic                          desc_full,
    input logic signed [            9:0] read_lag
);

  // The reset is asynchronous in the design and only disables the properties here.
  /* verilator lint_off SYNCASYNCNET */

  // WRITE SIDE
  wr_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_data
  ) && $stable(
      wr_chunk_first
  ));

  wfifo_push_a :
  assert property (@(posedge clk) disable iff (!rst_n) wfifo_push |-> !wfifo_full);

  desc_push_a :
  assert property (@(posedge clk) disable iff (!rst_n) desc_push |-> !desc_full);

  wfifo_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) wfifo_count <= 2'd2);

  desc_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) desc_count <= 3'd4);

  // READ SIDE
  beat_req_a :
  assert property (@(posedge clk) disable iff (!rst_n) beat_req |-> beat_avail && chunk_valid);

  chunk_done_a :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_done |-> chunk_valid && !beat_req);

  // The RAM never holds more beats than it has slots.
  occupancy_a :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= 10'sd256);

  // A read finds its beat written and not yet overwritten.
  read_written_a :
  assert property (@(posedge clk) disable iff (!rst_n) beat_req |-> read_lag > 0 && read_lag <= 10'sd256);

endmodule

bind hsr_dec_rxbuf hsr_dec_rxbuf_chk u_hsr_dec_rxbuf_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .wr_valid      (wr_valid),
    .wr_ready      (wr_ready),
    .wr_data       (wr_data),
    .wr_chunk_first(wr_chunk_first),
    .beat_req      (beat_req),
    .beat_avail    (beat_avail),
    .chunk_done    (chunk_done),
    .chunk_valid   (chunk_valid),
    .occupancy     (occupancy),
    .wfifo_count   (wfifo_count),
    .desc_count    (desc_count),
    .wfifo_push    (wfifo_push),
    .wfifo_full    (wfifo_full),
    .desc_push     (desc_push),
    .desc_full     (desc_full),
    .read_lag      (signed'(write_ptr - desc_head.base - PTR_W'(read_offset)))
);
