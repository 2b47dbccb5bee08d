// One chunk-CRC step over a whole 256-bit beat.
module hsr_crc_step
  import hsr_pkg::*;
(
    input  logic [      CRC_W-1:0] crc_step_state,
    input  logic [CHUNK_BUS_W-1:0] crc_step_beat,
    output logic [      CRC_W-1:0] crc_step_next
);

  localparam int unsigned STEP_IN_W = CRC_W + CHUNK_BUS_W;

  typedef logic [CRC_W-1:0][STEP_IN_W-1:0] step_map_t;

  // Inputs that each output bit depends on, found by running the bit-serial register over masks
  // at elaboration. State bit i is input i and beat bit j is input 32 + j.
  function automatic step_map_t step_map();
    step_map_t map;
    logic [STEP_IN_W-1:0] feedback;
    for (int out = 0; out < CRC_W; out++) begin
      map[out] = STEP_IN_W'(1) << out;
    end
    for (int bit_index = 0; bit_index < CHUNK_BUS_W; bit_index++) begin
      feedback = map[0] ^ (STEP_IN_W'(1) << (CRC_W + bit_index));
      for (int out = 0; out < CRC_W - 1; out++) begin
        map[out] = map[out+1];
      end
      map[CRC_W-1] = '0;
      for (int out = 0; out < CRC_W; out++) begin
        if (CRC_POLY_REFLECTED[out]) begin
          map[out] ^= feedback;
        end
      end
    end
    return map;
  endfunction

  localparam step_map_t STEP_MAP = step_map();

  // The serial form left synthesis a chain of 256 XOR levels, so each output bit is written as
  // one parity over its inputs, which synthesis builds as a balanced tree.
  logic [STEP_IN_W-1:0] step_in;

  assign step_in = {crc_step_beat, crc_step_state};

  for (genvar out = 0; out < CRC_W; out++) begin : g_out
    assign crc_step_next[out] = ^(step_in & STEP_MAP[out]);
  end

endmodule
