// Request and acknowledge crossing of one multi-bit value at a time.
module hsr_cdc_handshake #(
    parameter int unsigned WIDTH       = 32,
    parameter int unsigned SYNC_STAGES = 2
) (
    // source clock
    input  logic             src_clk,
    input  logic             src_rst_n,
    input  logic             src_valid,
    output logic             src_ready,
    input  logic [WIDTH-1:0] src_data,
    output logic             src_busy,
    output logic             src_done,           // one cycle, the value was taken
    output logic             src_peer_in_reset,
    // destination clock
    input  logic             dst_clk,
    input  logic             dst_rst_n,
    output logic             dst_valid,          // one cycle per value
    output logic [WIDTH-1:0] dst_data,
    output logic             dst_peer_in_reset
);

  // RESETS
  // The same scheme as the asynchronous FIFO: either reset clears both halves, each half leaves
  // reset on its own clock and takes part once it has seen the other half out of reset.
  logic either_rst_n;
  logic src_half_rst_n;
  logic dst_half_rst_n;
  logic src_peer_up;
  logic dst_peer_up;

  assign either_rst_n = src_rst_n && dst_rst_n;

  hsr_reset_sync u_src_reset_sync (
      .clk      (src_clk),
      .rst_n_in (either_rst_n),
      .rst_n_out(src_half_rst_n)
  );

  hsr_reset_sync u_dst_reset_sync (
      .clk      (dst_clk),
      .rst_n_in (either_rst_n),
      .rst_n_out(dst_half_rst_n)
  );

  hsr_cdc_sync #(
      .WIDTH      (1),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_src_peer_sync (
      .clk      (src_clk),
      .rst_n    (src_half_rst_n),
      .level_in (dst_half_rst_n),
      .level_out(src_peer_up)
  );

  hsr_cdc_sync #(
      .WIDTH      (1),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_dst_peer_sync (
      .clk      (dst_clk),
      .rst_n    (dst_half_rst_n),
      .level_in (src_half_rst_n),
      .level_out(dst_peer_up)
  );

  assign src_peer_in_reset = !src_peer_up;
  assign dst_peer_in_reset = !dst_peer_up;

  // SOURCE HALF
  // A request is a toggle of src_req_q, answered by a toggle of dst_ack_q to the same level.
  // src_data_q is loaded only while no request is open, so it is still while the destination
  // copies it.
  logic             src_req_q;
  logic [WIDTH-1:0] src_data_q;
  logic             src_busy_q;
  logic             src_done_q;
  logic             src_ack;  // acknowledge seen on the source clock
  logic             src_take;
  logic             src_answered;
  logic             dst_req;  // request seen on the destination clock
  logic             dst_ack_q;
  logic             dst_valid_q;
  logic [WIDTH-1:0] dst_data_q;
  logic             dst_new;

  hsr_cdc_sync #(
      .WIDTH (1),
      .STAGES(SYNC_STAGES)
  ) u_src_ack_sync (
      .clk      (src_clk),
      .rst_n    (src_half_rst_n),
      .level_in (dst_ack_q),
      .level_out(src_ack)
  );

  assign src_ready = src_peer_up && !src_busy_q;
  assign src_take = src_valid && src_ready;
  assign src_answered = src_busy_q && (src_ack == src_req_q);

  always_ff @(posedge src_clk or negedge src_half_rst_n) begin
    if (!src_half_rst_n) begin
      src_req_q  <= 1'b0;
      src_busy_q <= 1'b0;
      src_done_q <= 1'b0;
    end else begin
      src_done_q <= src_answered;
      if (src_take) begin
        src_req_q  <= !src_req_q;
        src_busy_q <= 1'b1;
      end else if (src_answered) begin
        src_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge src_clk or negedge src_half_rst_n) begin
    if (!src_half_rst_n) begin
      src_data_q <= '0;
    end else if (src_take) begin
      src_data_q <= src_data;
    end
  end

  assign src_busy = src_busy_q;
  assign src_done = src_done_q;

  // DESTINATION HALF
  hsr_cdc_sync #(
      .WIDTH (1),
      .STAGES(SYNC_STAGES)
  ) u_dst_req_sync (
      .clk      (dst_clk),
      .rst_n    (dst_half_rst_n),
      .level_in (src_req_q),
      .level_out(dst_req)
  );

  assign dst_new = dst_peer_up && (dst_req != dst_ack_q);

  always_ff @(posedge dst_clk or negedge dst_half_rst_n) begin
    if (!dst_half_rst_n) begin
      dst_ack_q   <= 1'b0;
      dst_valid_q <= 1'b0;
    end else begin
      dst_valid_q <= dst_new;
      if (dst_new) dst_ack_q <= dst_req;
    end
  end

  // The value crosses as a bus without a synchronizer. It has been still since the request
  // toggled, and the request needs SYNC_STAGES destination edges to arrive.
  always_ff @(posedge dst_clk or negedge dst_half_rst_n) begin
    if (!dst_half_rst_n) begin
      dst_data_q <= '0;
    end else if (dst_new) begin
      dst_data_q <= src_data_q;
    end
  end

  assign dst_valid = dst_valid_q;
  assign dst_data  = dst_data_q;

endmodule
