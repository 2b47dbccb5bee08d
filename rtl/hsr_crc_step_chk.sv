// Assertion that the 256-bit chunk-CRC step equals 256 serial one-bit steps.
module hsr_crc_step_chk
  import hsr_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   crc_step_used,   // the step's result is taken this cycle
    input logic [      CRC_W-1:0] crc_step_state,
    input logic [CHUNK_BUS_W-1:0] crc_step_beat,
    input logic [      CRC_W-1:0] crc_step_next
);

  function automatic logic [CRC_W-1:0] crc_bit_step(input logic [CRC_W-1:0] state,
                                                    input logic data);
    return (state[0] ^ data) ? (state >> 1) ^ CRC_POLY_REFLECTED : state >> 1;
  endfunction

  logic [CRC_W-1:0] serial_next;

  always_comb begin
    serial_next = crc_step_state;
    for (int bit_index = 0; bit_index < CHUNK_BUS_W; bit_index++) begin
      serial_next = crc_bit_step(serial_next, crc_step_beat[bit_index]);
    end
  end

  step_equals_serial :
  assert property (@(posedge clk) disable iff (!rst_n) crc_step_used |-> crc_step_next == serial_next)
  else
    $error(
        "CRC step 0x%08x from state 0x%08x, serial steps give 0x%08x",
        crc_step_next,
        crc_step_state,
        serial_next
    );

endmodule
