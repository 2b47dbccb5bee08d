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
  // Both halves start in reset. Each reset, once asserted, is held until the other clock has risen
  // RESET_EDGES times, and it may then rise and fall again at any step. A fall flips a toggle,
  // which the other clock takes as the start of its count.
  localparam int unsigned RESET_EDGES = 3;  // SYNC_STAGES + 1

  logic       fv_first = 1'b1;
  logic       fv_src_falls = 1'b0;
  logic       fv_dst_falls = 1'b0;
  logic       fv_src_falls_taken = 1'b0;
  logic       fv_dst_falls_taken = 1'b0;
  logic [2:0] fv_src_low_edges = '0;  // edges of dst_clk since src_rst_n fell
  logic [2:0] fv_dst_low_edges = '0;
  logic       fv_src_held;
  logic       fv_dst_held;

  always_ff @(posedge src_clk) fv_first <= 1'b0;

  always_ff @(negedge src_rst_n) fv_src_falls <= !fv_src_falls;
  always_ff @(negedge dst_rst_n) fv_dst_falls <= !fv_dst_falls;

  always_ff @(posedge dst_clk) begin
    fv_src_falls_taken <= fv_src_falls;
    if (fv_src_falls_taken != fv_src_falls) fv_src_low_edges <= 3'd1;
    else if (fv_src_low_edges < 3'(RESET_EDGES)) fv_src_low_edges <= fv_src_low_edges + 1'b1;
  end

  always_ff @(posedge src_clk) begin
    fv_dst_falls_taken <= fv_dst_falls;
    if (fv_dst_falls_taken != fv_dst_falls) fv_dst_low_edges <= 3'd1;
    else if (fv_dst_low_edges < 3'(RESET_EDGES)) fv_dst_low_edges <= fv_dst_low_edges + 1'b1;
  end

  assign fv_src_held = fv_first || fv_src_falls_taken != fv_src_falls
      || fv_src_low_edges < 3'(RESET_EDGES);
  assign fv_dst_held = fv_first || fv_dst_falls_taken != fv_dst_falls
      || fv_dst_low_edges < 3'(RESET_EDGES);

  always_comb begin
    if (fv_src_held) assume (!src_rst_n);
    if (fv_dst_held) assume (!dst_rst_n);
  end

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

  // COUNTS SINCE THE LAST CLEAR
  // The source counts values taken since it last cleared its request, the destination values
  // delivered on dst_valid since it last cleared its acknowledge. Each half clears only while the
  // other is idle, so a reset of either side starts both counts again, and a value from before
  // the reset that is delivered after both have cleared breaks the count.
  logic [1:0] sent;
  logic [1:0] delivered;
  logic [WIDTH-1:0] sent_data;
  logic src_take;

  assign src_take = src_valid && src_ready;

  always_ff @(posedge src_clk) begin
    if (u_dut.src_clear) sent <= '0;
    else if (src_take) sent <= sent + 1'b1;
  end

  always_ff @(posedge src_clk) begin
    if (src_take) sent_data <= src_data;
  end

  always_ff @(posedge dst_clk) begin
    if (u_dut.dst_clear) delivered <= '0;
    else if (dst_valid) delivered <= delivered + 1'b1;
  end

  // DELIVERY
  a_one_open :
  assert property (@(posedge src_clk) !u_dut.src_live || sent - delivered <= 2'd1);

  a_deliver_once :
  assert property (@(posedge dst_clk) !dst_valid || sent - delivered == 2'd1);

  a_deliver_value :
  assert property (@(posedge dst_clk) !dst_valid || dst_data == sent_data);

  a_done_after_delivery :
  assert property (@(posedge src_clk) !src_done || sent == delivered);

  a_idle_delivered :
  assert property (@(posedge src_clk) !u_dut.src_live || src_busy || sent == delivered);

  // The value the destination copies is the one taken, every cycle the request is open.
  a_source_still :
  assert property (@(posedge src_clk) !src_busy || u_dut.src_data_q == sent_data);

  a_capture_still :
  assert property (@(posedge dst_clk) !u_dut.dst_new || u_dut.src_data_q == sent_data);

  // The request and the acknowledge are cleared only while the other half is idle.
  a_request_clear_idle :
  assert property (@(posedge src_clk) !(u_dut.src_clear && u_dut.src_req_q) || !u_dut.dst_live);

  a_acknowledge_clear_idle :
  assert property (@(posedge dst_clk) !(u_dut.dst_clear && u_dut.dst_ack_q) || !u_dut.src_live);

  // NOTHING OFFERED WHILE A HALF IS NOT LIVE
  a_take_in_reset :
  assert property (@(posedge src_clk) !src_ready || (u_dut.src_half_rst_n && !src_peer_in_reset));

  a_deliver_in_reset :
  assert property (@(posedge dst_clk) !dst_valid || (u_dut.dst_half_rst_n && !dst_peer_in_reset));

  // OUTPUTS ONLY AT OWN EDGES
  // The outputs of each half are taken at the falling edge of its clock and must be the same at
  // the next rising edge unless its own reset was asserted in between. The solver may move the
  // other side's reset and clock to any point of that half period.
  logic [      3:0] src_outputs_fall;
  logic [WIDTH+1:0] dst_outputs_fall;
  logic             src_reset_since_fall;
  logic             dst_reset_since_fall;

  always_ff @(negedge src_clk)
    src_outputs_fall <= {
      src_ready, src_busy, src_done, src_peer_in_reset
    };
  always_ff @(negedge dst_clk) dst_outputs_fall <= {dst_valid, dst_data, dst_peer_in_reset};

  always_ff @(negedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) src_reset_since_fall <= 1'b1;
    else src_reset_since_fall <= 1'b0;
  end

  always_ff @(negedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) dst_reset_since_fall <= 1'b1;
    else dst_reset_since_fall <= 1'b0;
  end

  a_source_outputs_at_edges :
  assert property (@(posedge src_clk)
      src_reset_since_fall
      || {src_ready, src_busy, src_done, src_peer_in_reset} == src_outputs_fall);

  a_destination_outputs_at_edges :
  assert property (@(posedge dst_clk)
      dst_reset_since_fall || {dst_valid, dst_data, dst_peer_in_reset} == dst_outputs_fall);

  // REACHABILITY
  // A reset of the source alone while the destination was live, and a value delivered after it.
  logic src_reset_alone;

  always_ff @(posedge dst_clk) begin
    if (fv_first) src_reset_alone <= 1'b0;
    else if (!src_rst_n && dst_rst_n && u_dut.dst_live) src_reset_alone <= 1'b1;
  end

  c_second_done :
  cover property (@(posedge src_clk) src_done && sent == 2'd2);

  c_deliver_after_source_reset :
  cover property (@(posedge dst_clk) src_reset_alone && dst_valid && delivered == 2'd0);

endmodule
