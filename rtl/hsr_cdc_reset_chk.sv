// Assertions on the reset of one half of a clock-crossing wrapper.
module hsr_cdc_reset_chk #(
    parameter int unsigned SYNC_STAGES = 2,
    parameter string       HALF        = "half"  // names the half in messages
) (
    input logic clk,
    input logic rst_n,
    input logic half_rst_n,
    input logic reset_request,
    input logic reset_answer,
    input logic peer_clk
);

  // RESET LENGTH
  // The reset is held until the other clock has risen SYNC_STAGES + 1 times. A fall flips a
  // toggle, which the other clock takes as the start of its count.
  localparam int unsigned RESET_EDGES = SYNC_STAGES + 1;

  bit          falls;
  bit          falls_taken;
  int unsigned reset_edges;  // peer_clk edges since rst_n fell

  always_ff @(negedge rst_n) falls <= !falls;

  always_ff @(posedge peer_clk) begin
    falls_taken <= falls;
    if (falls_taken != falls) reset_edges <= 1;
    else if (!rst_n && reset_edges < RESET_EDGES) reset_edges <= reset_edges + 1;
  end

  assert property (@(posedge rst_n) falls_taken == falls && reset_edges >= RESET_EDGES)
  else $error("%s: reset released before the other clock rose %0d times", HALF, RESET_EDGES);

  // REQUEST AND ANSWER
  assert property (@(posedge clk) !half_rst_n |-> !reset_request && !reset_answer)
  else $error("%s: request or answer up in reset", HALF);

endmodule
