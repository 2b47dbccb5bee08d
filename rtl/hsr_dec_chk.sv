// Assertions at the decoder ports: nothing moves in reset or in the cycle after it.
module hsr_dec_chk (
    input logic clk,
    input logic port_open,
    input logic s_axis_tready,
    input logic m_axis_tvalid,
    input logic pready,
    input logic irq
);

  // port_open is low in reset and in the first cycle after it, so this is
  // checked without a disable.
  a_closed_in_reset :
  assert property (@(posedge clk)
                   !port_open |-> !s_axis_tready && !m_axis_tvalid && !pready && !irq)
  else $error("hsr_dec: a port is open in reset or in the first cycle after it");

endmodule

bind hsr_dec hsr_dec_chk u_hsr_dec_chk (
    .clk          (clk),
    .port_open    (port_open),
    .s_axis_tready(s_axis_tready),
    .m_axis_tvalid(m_axis_tvalid),
    .pready       (pready),
    .irq          (irq)
);
