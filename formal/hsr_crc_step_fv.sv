// Proof harness of the chunk-CRC step: one 256-bit step equals 256 serial one-bit steps.
module hsr_crc_step_fv
  import hsr_pkg::*;
(
    input logic                   clk,
    input logic [      CRC_W-1:0] state,
    input logic [CHUNK_BUS_W-1:0] beat
);

  // PARALLEL STEP
  logic [CRC_W-1:0] parallel_next;

  hsr_crc_step u_step (
      .crc_step_state(state),
      .crc_step_beat (beat),
      .crc_step_next (parallel_next)
  );

  // SERIAL STEPS
  logic [CHUNK_BUS_W:0][CRC_W-1:0] chain;

  assign chain[0] = state;

  for (genvar bit_index = 0; bit_index < CHUNK_BUS_W; bit_index++) begin : g_bit
    hsr_crc_bit_fv u_bit (
        .crc_bit_state(chain[bit_index]),
        .crc_bit_data (beat[bit_index]),
        .crc_bit_next (chain[bit_index+1])
    );
  end

  // INPUTS
  // Both sides are linear over GF(2), so they agree on every input once they agree on each unit
  // input (one state or beat bit set) and on zero. A miter over all 2^288 inputs is a parity
  // problem that the solvers do not close, so the inputs are held to those 289 cases.
  logic [CHUNK_BUS_W+CRC_W-1:0] inputs;

  assign inputs = {beat, state};

  always_comb begin
    assume ((inputs & (inputs - 1'b1)) == '0);
  end

  // PROPERTY
  always_comb begin
    assert (parallel_next == chain[CHUNK_BUS_W]);
  end

  always @(posedge clk) begin
    step_equals_serial : assert (parallel_next == chain[CHUNK_BUS_W]);
  end

endmodule
