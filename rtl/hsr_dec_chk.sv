// Assertions at the decoder ports: nothing moves in reset or in the cycle after it.
module hsr_dec_chk (
    input logic clk,
    input logic rst_n,
    input logic port_open,
    input logic s_axis_tready,
    input logic m_axis_tvalid,
    input logic pready,
    input logic irq,
    input logic frame_abort,
    input logic abort_parity_match  // the abort's parity is the demux's frame
);

  // Disabled while rst_n is low, because the synchronized reset can come out of an unknown
  // state only at the first edges. The cycles after the release, while port_open is still low,
  // are checked.
  a_closed_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !port_open |-> !s_axis_tready && !m_axis_tvalid && !pready && !irq)
  else $error("hsr_dec: a port is open in reset or in the first cycle after it");

  // The parity that the abort drops is the bank of the frame in the demux.
  a_abort_parity :
  assert property (@(posedge clk) disable iff (!rst_n) frame_abort |-> abort_parity_match)
  else $error("hsr_dec: frame abort with the parity of another frame");

endmodule

bind hsr_dec hsr_dec_chk u_hsr_dec_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .port_open         (port_open),
    .s_axis_tready     (s_axis_tready),
    .m_axis_tvalid     (m_axis_tvalid),
    .pready            (pready),
    .irq               (irq),
    .frame_abort       (frame_abort),
    .abort_parity_match(abort_parity == u_demux.frame_parity)
);
