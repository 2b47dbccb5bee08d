// Assertions at the ports of the encoder.
module hsr_enc_chk
  import hsr_pkg::*;
#(
    parameter int unsigned BEAT_W = 288
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    rst_n_sync,
    input logic                    port_enable,
    input logic                    s_axis_tvalid,
    input logic                    s_axis_tready,
    input logic [      BEAT_W-1:0] s_axis_tdata,
    input logic                    s_axis_tuser,
    input logic                    s_axis_tlast,
    input logic                    m_axis_tvalid,
    input logic                    m_axis_tready,
    input logic [ CHUNK_BUS_W-1:0] m_axis_tdata,
    input logic [CHUNK_KEEP_W-1:0] m_axis_tkeep,
    input logic                    m_axis_tlast,
    input logic                    m_axis_tuser
);

  // RESET
  // The properties below cover the cycles after rst_n rises, up to the port opening. The
  // cycles with rst_n low are checked here from the second edge of reset on. A flop whose
  // reset starts low in simulation sees no falling edge and clears only at the first edge,
  // where silicon has cleared it already.
  logic reset_edge_seen = 1'b0;

  always @(posedge clk) begin
    reset_edge_seen <= !rst_n;
    if (!rst_n && reset_edge_seen) begin
      closed_while_reset : assert (!s_axis_tready && !m_axis_tvalid);
    end
  end

  no_input_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!rst_n_sync || !port_enable) |-> !s_axis_tready);

  no_output_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!rst_n_sync || !port_enable) |-> !m_axis_tvalid);

  // STREAMS
  pixel_source_holds_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (s_axis_tvalid && !s_axis_tready)
                   |=> s_axis_tvalid && $stable(
      {s_axis_tdata, s_axis_tuser, s_axis_tlast}
  ));

  chunk_beat_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (m_axis_tvalid && !m_axis_tready)
                   |=> m_axis_tvalid
                       && $stable(
      {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser}
  ));

endmodule

bind hsr_enc hsr_enc_chk #(
    .BEAT_W(PIXEL_W * PIXELS_PER_BEAT)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rst_n_sync   (rst_n_sync),
    .port_enable  (port_enable),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tuser (s_axis_tuser),
    .s_axis_tlast (s_axis_tlast),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tkeep (m_axis_tkeep),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tuser (m_axis_tuser)
);
