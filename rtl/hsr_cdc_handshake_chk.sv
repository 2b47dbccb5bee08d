// Assertions of hsr_cdc_handshake.
module hsr_cdc_handshake_chk #(
    parameter int unsigned WIDTH = 32
) (
    input logic             src_clk,
    input logic             src_half_rst_n,
    input logic             src_valid,
    input logic             src_ready,
    input logic             src_peer_up,
    input logic             src_req_q,
    input logic             src_ack,
    input logic [WIDTH-1:0] src_data_q,
    input logic             src_busy_q,
    input logic             src_done_q,
    input logic             dst_clk,
    input logic             dst_half_rst_n,
    input logic             dst_peer_up,
    input logic             dst_req,
    input logic             dst_ack_q,
    input logic             dst_valid_q,
    input logic [WIDTH-1:0] dst_data_q
);

  // SOURCE HALF
  assert property (@(posedge src_clk) disable iff (!src_half_rst_n) !$isunknown(src_valid))
  else $error("hsr_cdc_handshake: src_valid unknown");

  assert property (@(posedge src_clk) disable iff (!src_half_rst_n)
      src_req_q != src_ack |-> src_busy_q)
  else $error("hsr_cdc_handshake: busy flag disagrees with the open request");

  assert property (@(posedge src_clk) disable iff (!src_half_rst_n) $changed(
      src_req_q
  ) |-> $past(
      !src_busy_q && src_req_q == src_ack
  ))
  else $error("hsr_cdc_handshake: new request while one is open");

  assert property (@(posedge src_clk) disable iff (!src_half_rst_n) src_busy_q |=> $stable(
      src_data_q
  ))
  else $error("hsr_cdc_handshake: source value changed while its request is open");

  assert property (@(posedge src_clk) disable iff (!src_half_rst_n) src_done_q |-> !src_busy_q)
  else $error("hsr_cdc_handshake: done while busy");

  assert property (@(posedge src_clk) disable iff (!src_half_rst_n) src_done_q |=> !src_done_q)
  else $error("hsr_cdc_handshake: done held for two cycles");

  // DESTINATION HALF
  assert property (@(posedge dst_clk) disable iff (!dst_half_rst_n) $changed(
      dst_ack_q
  ) |-> $past(
      dst_req != dst_ack_q
  ) && dst_valid_q)
  else $error("hsr_cdc_handshake: acknowledge without a request");

  assert property (@(posedge dst_clk) disable iff (!dst_half_rst_n) !dst_valid_q |-> $stable(
      dst_data_q
  ))
  else $error("hsr_cdc_handshake: destination value changed without dst_valid");

  assert property (@(posedge dst_clk) disable iff (!dst_half_rst_n) dst_valid_q |=> !dst_valid_q)
  else $error("hsr_cdc_handshake: dst_valid held for two cycles");

  // BOTH HALVES OUT OF RESET
  // Checked without disable iff, since these must hold in reset too.
  assert property (@(posedge src_clk) src_peer_up |-> dst_half_rst_n)
  else $error("hsr_cdc_handshake: source sees the destination up while it is in reset");

  assert property (@(posedge dst_clk) dst_peer_up |-> src_half_rst_n)
  else $error("hsr_cdc_handshake: destination sees the source up while it is in reset");

  assert property (@(posedge src_clk) src_ready |-> src_half_rst_n && src_peer_up && dst_half_rst_n)
  else $error("hsr_cdc_handshake: request taken while a half is in reset");

  assert property (@(posedge dst_clk)
      dst_valid_q |-> dst_half_rst_n && dst_peer_up && src_half_rst_n)
  else $error("hsr_cdc_handshake: value delivered while a half is in reset");

endmodule

bind hsr_cdc_handshake hsr_cdc_handshake_chk #(
    .WIDTH(WIDTH)
) u_cdc_handshake_chk (
    .src_clk       (src_clk),
    .src_half_rst_n(src_half_rst_n),
    .src_valid     (src_valid),
    .src_ready     (src_ready),
    .src_peer_up   (src_peer_up),
    .src_req_q     (src_req_q),
    .src_ack       (src_ack),
    .src_data_q    (src_data_q),
    .src_busy_q    (src_busy_q),
    .src_done_q    (src_done_q),
    .dst_clk       (dst_clk),
    .dst_half_rst_n(dst_half_rst_n),
    .dst_peer_up   (dst_peer_up),
    .dst_req       (dst_req),
    .dst_ack_q     (dst_ack_q),
    .dst_valid_q   (dst_valid_q),
    .dst_data_q    (dst_data_q)
);
