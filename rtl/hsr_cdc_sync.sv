// Level synchronizer for single-bit levels and Gray codes.
module hsr_cdc_sync #(
    parameter int unsigned             WIDTH       = 1,
    parameter int unsigned             STAGES      = 2,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] level_in,  // straight from a register of the other clock
    output logic [WIDTH-1:0] level_out
);

  if (STAGES < 2) begin : g_stages_check
    $error("hsr_cdc_sync: STAGES must be at least 2");
  end

  // The first flop of each bit is the only one that may go metastable. Its input must come from
  // a flop of the source clock with no logic between, or a glitch of that logic can be captured.
  logic [WIDTH-1:0] capture_q;
  logic [WIDTH-1:0] stage_q   [STAGES-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q <= RESET_VALUE;
      for (int unsigned stage = 0; stage < STAGES - 1; stage++) begin
        stage_q[stage] <= RESET_VALUE;
      end
    end else begin
      capture_q  <= level_in;
      stage_q[0] <= capture_q;
      for (int unsigned stage = 1; stage < STAGES - 1; stage++) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  assign level_out = stage_q[STAGES-2];

endmodule
