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
  // As in the asynchronous FIFO, each half is reset by its own reset only and learns of the
  // other's through the agreement levels. The request, the acknowledge and the source value are
  // not reset, because the peer may still be reading them, and are cleared once the peer is idle.
  logic src_half_rst_n;
  logic src_reset_pending;
  logic src_reset_request;
  logic src_reset_answer;
  logic src_live;
  logic src_clear;
  logic dst_half_rst_n;
  logic dst_reset_pending;
  logic dst_reset_request;
  logic dst_reset_answer;
  logic dst_live;
  logic dst_clear;

  hsr_cdc_half_reset #(
      .SYNC_STAGES(SYNC_STAGES)
  ) u_src_half_reset (
      .clk               (src_clk),
      .rst_n             (src_rst_n),
      .half_rst_n        (src_half_rst_n),
      .reset_pending     (src_reset_pending),
      .reset_request     (src_reset_request),
      .reset_answer      (src_reset_answer),
      .peer_reset_pending(dst_reset_pending),
      .peer_reset_request(dst_reset_request),
      .peer_reset_answer (dst_reset_answer),
      .live              (src_live),
      .clear             (src_clear)
  );

  hsr_cdc_half_reset #(
      .SYNC_STAGES(SYNC_STAGES)
  ) u_dst_half_reset (
      .clk               (dst_clk),
      .rst_n             (dst_rst_n),
      .half_rst_n        (dst_half_rst_n),
      .reset_pending     (dst_reset_pending),
      .reset_request     (dst_reset_request),
      .reset_answer      (dst_reset_answer),
      .peer_reset_pending(src_reset_pending),
      .peer_reset_request(src_reset_request),
      .peer_reset_answer (src_reset_answer),
      .live              (dst_live),
      .clear             (dst_clear)
  );

  assign src_peer_in_reset = !src_live;
  assign dst_peer_in_reset = !dst_live;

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

  assign src_ready = src_live && !src_busy_q;
  assign src_take = src_valid && src_ready;
  assign src_answered = src_live && src_busy_q && (src_ack == src_req_q);

  always_ff @(posedge src_clk) begin
    if (src_clear) begin
      src_req_q <= 1'b0;
    end else if (src_take) begin
      src_req_q <= !src_req_q;
    end
  end

  always_ff @(posedge src_clk) begin
    if (src_take) src_data_q <= src_data;
  end

  always_ff @(posedge src_clk or negedge src_half_rst_n) begin
    if (!src_half_rst_n) begin
      src_busy_q <= 1'b0;
      src_done_q <= 1'b0;
    end else if (!src_live) begin
      src_busy_q <= 1'b0;
      src_done_q <= 1'b0;
    end else begin
      src_done_q <= src_answered;
      if (src_take) src_busy_q <= 1'b1;
      else if (src_answered) src_busy_q <= 1'b0;
    end
  end

  // The flags are cleared an edge after the half stops being live, so they are gated.
  assign src_busy = src_busy_q && src_live;
  assign src_done = src_done_q && src_live;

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

  // The acknowledge toggles at the edge at which the value leaves on dst_valid, so a reset of the
  // destination before that edge drops the value and its acknowledge together.
  assign dst_new = dst_live && !dst_valid_q && (dst_req != dst_ack_q);

  always_ff @(posedge dst_clk) begin
    if (dst_clear) begin
      dst_ack_q <= 1'b0;
    end else if (dst_valid) begin
      dst_ack_q <= !dst_ack_q;
    end
  end

  // The value crosses as a bus without a synchronizer. It has been still since the request
  // toggled, and the request needs SYNC_STAGES destination edges to arrive.
  always_ff @(posedge dst_clk or negedge dst_half_rst_n) begin
    if (!dst_half_rst_n) begin
      dst_valid_q <= 1'b0;
      dst_data_q  <= '0;
    end else if (!dst_live) begin
      dst_valid_q <= 1'b0;
      dst_data_q  <= '0;
    end else begin
      dst_valid_q <= dst_new;
      if (dst_new) dst_data_q <= src_data_q;
    end
  end

  assign dst_valid = dst_valid_q && dst_live;
  assign dst_data  = dst_data_q;

endmodule
