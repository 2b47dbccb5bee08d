// One chunk-CRC step over a whole 256-bit beat.
module hsr_crc_step
  import hsr_pkg::*;
(
    input  logic [      CRC_W-1:0] crc_step_state,
    input  logic [CHUNK_BUS_W-1:0] crc_step_beat,
    output logic [      CRC_W-1:0] crc_step_next
);

  // Unrolled bit-serial register: synthesis folds it into one XOR tree per output bit.
  always_comb begin
    crc_step_next = crc_step_state;
    for (int bit_index = 0; bit_index < CHUNK_BUS_W; bit_index++) begin
      if (crc_step_next[0] ^ crc_step_beat[bit_index]) begin
        crc_step_next = (crc_step_next >> 1) ^ CRC_POLY_REFLECTED;
      end else begin
        crc_step_next = crc_step_next >> 1;
      end
    end
  end

endmodule
