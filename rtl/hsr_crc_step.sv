// One chunk-CRC step over a whole 256-bit beat.
module hsr_crc_step
  import hsr_pkg::*;
(
    input  logic [      CRC_W-1:0] crc_step_state,
    input  logic [CHUNK_BUS_W-1:0] crc_step_beat,
    output logic [      CRC_W-1:0] crc_step_next
);

  typedef logic [CRC_W-1:0][CRC_W-1:0] state_rows_t;
  typedef logic [CRC_W-1:0][CHUNK_BUS_W-1:0] beat_rows_t;

  // The step is linear over GF(2): bit k of the result is the parity of the state and beat bits
  // that row k selects. The rows are the register after 256 serial steps from each unit input,
  // so every output bit is one XOR tree of at most 288 inputs rather than a chain of 256 steps.
  function automatic logic [CRC_W-1:0] serial_step(input logic [CRC_W-1:0] state,
                                                   input logic [CHUNK_BUS_W-1:0] beat);
    logic [CRC_W-1:0] next;
    next = state;
    for (int bit_index = 0; bit_index < CHUNK_BUS_W; bit_index++) begin
      next = (next[0] ^ beat[bit_index]) ? (next >> 1) ^ CRC_POLY_REFLECTED : next >> 1;
    end
    return next;
  endfunction

  function automatic state_rows_t state_rows();
    state_rows_t rows;
    logic [CRC_W-1:0] column;
    rows = '0;
    for (int j = 0; j < CRC_W; j++) begin
      column = serial_step(CRC_W'(1) << j, '0);
      for (int k = 0; k < CRC_W; k++) rows[k][j] = column[k];
    end
    return rows;
  endfunction

  function automatic beat_rows_t beat_rows();
    beat_rows_t rows;
    logic [CRC_W-1:0] column;
    rows = '0;
    for (int j = 0; j < CHUNK_BUS_W; j++) begin
      column = serial_step('0, CHUNK_BUS_W'(1) << j);
      for (int k = 0; k < CRC_W; k++) rows[k][j] = column[k];
    end
    return rows;
  endfunction

  localparam state_rows_t STATE_ROWS = state_rows();
  localparam beat_rows_t BEAT_ROWS = beat_rows();

  always_comb begin
    for (int k = 0; k < CRC_W; k++) begin
      crc_step_next[k] = (^(crc_step_state & STATE_ROWS[k])) ^ (^(crc_step_beat & BEAT_ROWS[k]));
    end
  end

endmodule
