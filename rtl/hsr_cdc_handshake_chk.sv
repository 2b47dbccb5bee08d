// Assertions of hsr_cdc_handshake.
module hsr_cdc_handshake_chk #(
    parameter int unsigned WIDTH       = 32,
    parameter int unsigned SYNC_STAGES = 2
) (
    input logic             src_clk,
    input logic             src_rst_n,
    input logic             src_half_rst_n,
    input logic             src_reset_request,
    input logic             src_reset_answer,
    input logic             src_valid,
    input logic             src_ready,
    input logic             src_live,
    input logic             src_clear,
    input logic             src_busy,
    input logic             src_done,
    input logic             src_req_q,
    input logic             src_ack,
    input logic [WIDTH-1:0] src_data_q,
    input logic             src_busy_q,
    input logic             src_done_q,
    input logic             dst_clk,
    input logic             dst_rst_n,
    input logic             dst_half_rst_n,
    input logic             dst_reset_request,
    input logic             dst_reset_answer,
    input logic             dst_live,
    input logic             dst_clear,
    input logic             dst_valid,
    input logic             dst_req,
    input logic             dst_ack_q,
    input logic             dst_valid_q,
    input logic [WIDTH-1:0] dst_data_q
);

  // SOURCE HALF
  assert property (@(posedge src_clk) disable iff (!src_half_rst_n) !$isunknown(src_valid))
  else $error("hsr_cdc_handshake: src_valid unknown");

  assert property (@(posedge src_clk) disable iff (!src_half_rst_n)
      src_live && src_req_q != src_ack |-> src_busy_q)
  else $error("hsr_cdc_handshake: busy flag disagrees with the open request");

  assert property (@(posedge src_clk) disable iff (!src_half_rst_n) $changed(
      src_req_q
  ) && !$past(
      src_clear
  ) |-> $past(
      src_live && !src_busy_q && src_req_q == src_ack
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
  ) && !$past(
      dst_clear
  ) |-> $past(
      dst_valid && dst_req != dst_ack_q
  ))
  else $error("hsr_cdc_handshake: acknowledge without a request");

  assert property (@(posedge dst_clk) disable iff (!dst_half_rst_n) !dst_valid_q && $past(
      dst_live
  ) |-> $stable(
      dst_data_q
  ))
  else $error("hsr_cdc_handshake: destination value changed without dst_valid");

  assert property (@(posedge dst_clk) disable iff (!dst_half_rst_n) dst_valid_q |=> !dst_valid_q)
  else $error("hsr_cdc_handshake: dst_valid held for two cycles");

  // RESETS
  hsr_cdc_reset_chk #(
      .SYNC_STAGES(SYNC_STAGES),
      .HALF       ("hsr_cdc_handshake: source")
  ) u_src_reset_chk (
      .clk          (src_clk),
      .rst_n        (src_rst_n),
      .half_rst_n   (src_half_rst_n),
      .reset_request(src_reset_request),
      .reset_answer (src_reset_answer),
      .peer_clk     (dst_clk)
  );

  hsr_cdc_reset_chk #(
      .SYNC_STAGES(SYNC_STAGES),
      .HALF       ("hsr_cdc_handshake: destination")
  ) u_dst_reset_chk (
      .clk          (dst_clk),
      .rst_n        (dst_rst_n),
      .half_rst_n   (dst_half_rst_n),
      .reset_request(dst_reset_request),
      .reset_answer (dst_reset_answer),
      .peer_clk     (src_clk)
  );

  // RESET AGREEMENT
  // Checked without disable iff, since these must hold in reset too. The last two sample the
  // other half's state on this half's clock, which only simulation can do.
  assert property (@(posedge src_clk) !src_live |-> !src_ready && !src_busy && !src_done)
  else $error("hsr_cdc_handshake: source active while it is not live");

  assert property (@(posedge dst_clk) !dst_live |-> !dst_valid)
  else $error("hsr_cdc_handshake: value delivered while the destination is not live");

  assert property (@(posedge src_clk) src_live |-> src_half_rst_n && !src_clear)
  else $error("hsr_cdc_handshake: source live in reset or while clearing");

  assert property (@(posedge dst_clk) dst_live |-> dst_half_rst_n && !dst_clear)
  else $error("hsr_cdc_handshake: destination live in reset or while clearing");

  assert property (@(posedge src_clk) src_clear && src_req_q |-> !dst_live)
  else $error("hsr_cdc_handshake: request cleared while the destination is live");

  assert property (@(posedge dst_clk) dst_clear && dst_ack_q |-> !src_live)
  else $error("hsr_cdc_handshake: acknowledge cleared while the source is live");

endmodule

bind hsr_cdc_handshake hsr_cdc_handshake_chk #(
    .WIDTH      (WIDTH),
    .SYNC_STAGES(SYNC_STAGES)
) u_cdc_handshake_chk (
    .src_clk          (src_clk),
    .src_rst_n        (src_rst_n),
    .src_half_rst_n   (src_half_rst_n),
    .src_reset_request(src_reset_request),
    .src_reset_answer (src_reset_answer),
    .src_valid        (src_valid),
    .src_ready        (src_ready),
    .src_live         (src_live),
    .src_clear        (src_clear),
    .src_busy         (src_busy),
    .src_done         (src_done),
    .src_req_q        (src_req_q),
    .src_ack          (src_ack),
    .src_data_q       (src_data_q),
    .src_busy_q       (src_busy_q),
    .src_done_q       (src_done_q),
    .dst_clk          (dst_clk),
    .dst_rst_n        (dst_rst_n),
    .dst_half_rst_n   (dst_half_rst_n),
    .dst_reset_request(dst_reset_request),
    .dst_reset_answer (dst_reset_answer),
    .dst_live         (dst_live),
    .dst_clear        (dst_clear),
    .dst_valid        (dst_valid),
    .dst_req          (dst_req),
    .dst_ack_q        (dst_ack_q),
    .dst_valid_q      (dst_valid_q),
    .dst_data_q       (dst_data_q)
);
