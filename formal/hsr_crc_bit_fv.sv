// One serial step of the chunk CRC: the register takes one message bit.
module hsr_crc_bit_fv
  import hsr_pkg::*;
(
    input  logic [CRC_W-1:0] crc_bit_state,
    input  logic             crc_bit_data,
    output logic [CRC_W-1:0] crc_bit_next
);

  assign crc_bit_next = (crc_bit_state[0] ^ crc_bit_data) ?
      (crc_bit_state >> 1) ^ CRC_POLY_REFLECTED : crc_bit_state >> 1;

endmodule
