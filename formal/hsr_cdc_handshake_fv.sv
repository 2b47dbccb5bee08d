// Proof harness of the handshake crossing: each value delivered once, unchanged, with resets of
// either side.
module hsr_cdc_handshake_fv #(
    parameter int unsigned WIDTH = 2
) (
    input logic             src_clk,
    input logic             src_rst_n,
    input logic             src_valid,
    input logic [WIDTH-1:0] src_data,
    input logic             dst_clk,
    input logic             dst_rst_n
);

  // RESET
  logic fv_first = 1'b1;

  always_ff @(posedge src_clk) fv_first <= 1'b0;

  always_comb begin
    if (fv_first) assume (!src_rst_n);
  end

  logic either_rst_n;

  assign either_rst_n = src_rst_n && dst_rst_n;

  // UNIT
  logic             src_ready;
  logic             src_busy;
  logic             src_done;
  logic             src_peer_in_reset;
  logic             dst_valid;
  logic [WIDTH-1:0] dst_data;
  logic             dst_peer_in_reset;

  hsr_cdc_handshake #(
      .WIDTH(WIDTH)
  ) u_dut (
      .src_clk          (src_clk),
      .src_rst_n        (src_rst_n),
      .src_valid        (src_valid),
      .src_ready        (src_ready),
      .src_data         (src_data),
      .src_busy         (src_busy),
      .src_done         (src_done),
      .src_peer_in_reset(src_peer_in_reset),
      .dst_clk          (dst_clk),
      .dst_rst_n        (dst_rst_n),
      .dst_valid        (dst_valid),
      .dst_data         (dst_data),
      .dst_peer_in_reset(dst_peer_in_reset)
  );

  // COUNTS SINCE THE LAST RESET
  // A value counts as delivered at the edge that loads the destination register, which is also
  // the edge that sends the acknowledge. The consumer sees it one destination cycle later.
  logic [1:0] sent;
  logic [1:0] delivered;
  logic [WIDTH-1:0] sent_data;
  logic [WIDTH-1:0] delivered_data;
  logic src_take;
  logic dst_load;

  assign src_take = src_valid && src_ready;
  assign dst_load = u_dut.dst_new;

  always_ff @(posedge src_clk or negedge either_rst_n) begin
    if (!either_rst_n) sent <= '0;
    else if (src_take) sent <= sent + 1'b1;
  end

  always_ff @(posedge src_clk) begin
    if (src_take) sent_data <= src_data;
  end

  always_ff @(posedge dst_clk or negedge either_rst_n) begin
    if (!either_rst_n) delivered <= '0;
    else if (dst_load) delivered <= delivered + 1'b1;
  end

  always_ff @(posedge dst_clk) begin
    if (dst_load) delivered_data <= sent_data;
  end

  // DELIVERY
  a_one_open :
  assert property (@(posedge src_clk) !either_rst_n || sent - delivered <= 2'd1);

  a_deliver_once :
  assert property (@(posedge dst_clk) !(either_rst_n && dst_load) || sent - delivered == 2'd1);

  a_deliver_value :
  assert property (@(posedge dst_clk) !(either_rst_n && dst_valid) || dst_data == delivered_data);

  a_done_after_delivery :
  assert property (@(posedge src_clk) !(either_rst_n && src_done) || sent == delivered);

  a_idle_delivered :
  assert property (@(posedge src_clk) !either_rst_n || src_busy || sent == delivered);

  // The value the destination copies is the one taken, every cycle the request is open.
  a_source_still :
  assert property (@(posedge src_clk) !(either_rst_n && src_busy) || u_dut.src_data_q == sent_data);

  a_capture_still :
  assert property (@(posedge dst_clk) !(either_rst_n && dst_load) || u_dut.src_data_q == sent_data);

  // NOTHING OFFERED IN RESET
  a_take_in_reset :
  assert property (@(posedge src_clk)
      !src_ready || (u_dut.src_half_rst_n && u_dut.dst_half_rst_n && !src_peer_in_reset));

  a_deliver_in_reset :
  assert property (@(posedge dst_clk)
      !dst_valid || (u_dut.src_half_rst_n && u_dut.dst_half_rst_n && !dst_peer_in_reset));

  // REACHABILITY
  c_second_done :
  cover property (@(posedge src_clk) either_rst_n && src_done && sent == 2'd2);

endmodule
