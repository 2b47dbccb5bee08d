// Assertions of hsr_cdc_sync.
module hsr_cdc_sync_chk #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned STAGES = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] level_in,
    input logic [WIDTH-1:0] level_out
);

  // CYCLES OUT OF RESET
  logic [STAGES-1:0] settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled_q <= '0;
    else settled_q <= {settled_q[STAGES-2:0], 1'b1};
  end

  // LATENCY
  // Simulation has no metastability, so the output is the input of exactly STAGES edges before.
  assert property (@(posedge clk) disable iff (!rst_n) settled_q[STAGES-1] |-> level_out == $past(
      level_in, STAGES
  ))
  else $error("hsr_cdc_sync: output differs from the input of %0d edges before", STAGES);

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(level_in))
  else $error("hsr_cdc_sync: input unknown");

endmodule

bind hsr_cdc_sync hsr_cdc_sync_chk #(
    .WIDTH (WIDTH),
    .STAGES(STAGES)
) u_cdc_sync_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .level_in (level_in),
    .level_out(level_out)
);
