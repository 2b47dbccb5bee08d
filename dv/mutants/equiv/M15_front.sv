// The front reads busy only in chunk_done, and in its first cycle out of reset the other terms of
// chunk_done are low, so the two busy values never reach a flop of the front.
module hsr_dec_front_m15
  import hsr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic idle_terms_low,
    input logic chunk_done,
    input logic chunk_done_busy_free
);

  logic fv_first = 1'b1;
  logic settled;

  always_ff @(posedge clk) fv_first <= 1'b0;

  always_comb begin
    if (fv_first) assume (!rst_n);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= 1'b0;
    else settled <= 1'b1;
  end

  same_expression_a :
  assert property (@(posedge clk) fv_first || chunk_done == chunk_done_busy_free);

  busy_unread_a :
  assert property (@(posedge clk) fv_first || settled || idle_terms_low);

endmodule

bind hsr_dec_front hsr_dec_front_m15 u_m15 (
    .clk(clk),
    .rst_n(rst_n),
    .idle_terms_low(!(((state == ST_END) && record_free) || (report_cycle && last_group && !fifo_full))),
    .chunk_done(chunk_done),
    .chunk_done_busy_free(!wordq_busy && !rc_drain &&
        (((state == ST_END) && record_free) || (report_cycle && last_group && !fifo_full)))
);
