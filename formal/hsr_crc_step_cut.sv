// CRC step with its XOR trees cut away, for proofs whose properties do not depend on the CRC's value.
module hsr_crc_step
  import hsr_pkg::*;
(
    input  logic [      CRC_W-1:0] crc_step_state,
    input  logic [CHUNK_BUS_W-1:0] crc_step_beat,
    output logic [      CRC_W-1:0] crc_step_next
);

  assign crc_step_next = '0;

endmodule
