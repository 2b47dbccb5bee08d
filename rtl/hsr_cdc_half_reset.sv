// Reset agreement of one half of a clock-crossing wrapper with the half on the other clock.
module hsr_cdc_half_reset #(
    parameter int unsigned SYNC_STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic half_rst_n,
    output logic reset_pending,       // to the peer, from a reset of this half until answered
    output logic reset_request,
    output logic reset_answer,        // to the peer, follows its request
    input  logic peer_reset_pending,
    input  logic peer_reset_request,
    input  logic peer_reset_answer,
    output logic live,                // both halves out of reset and agreed
    output logic clear                // registers that the peer reads may be cleared
);

  // OWN RESET
  hsr_reset_sync #(
      .STAGES(SYNC_STAGES)
  ) u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(half_rst_n)
  );

  // PEER LEVELS
  // The request and answer levels and their synchronizers have no reset, so that no reset of
  // either half cuts a handshake short or shows a level that the other half did not drive. They
  // settle at power-up only while both resets are held and both clocks run.
  logic peer_pending_seen;
  logic peer_request_seen;
  logic peer_answer_seen;

  hsr_cdc_sync #(
      .WIDTH      (1),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b1)
  ) u_pending_sync (
      .clk      (clk),
      .rst_n    (half_rst_n),
      .level_in (peer_reset_pending),
      .level_out(peer_pending_seen)
  );

  hsr_cdc_sync #(
      .WIDTH (1),
      .STAGES(SYNC_STAGES)
  ) u_request_sync (
      .clk      (clk),
      .rst_n    (1'b1),
      .level_in (peer_reset_request),
      .level_out(peer_request_seen)
  );

  hsr_cdc_sync #(
      .WIDTH (1),
      .STAGES(SYNC_STAGES)
  ) u_answer_sync (
      .clk      (clk),
      .rst_n    (1'b1),
      .level_in (peer_reset_answer),
      .level_out(peer_answer_seen)
  );

  // AGREEMENT
  // A reset sets pending, which the peer sees at once and which stays set until the reset's
  // request has been answered. The request changes only out of reset, rises only while the answer
  // is seen low and falls once it is seen high, and the answer follows the request, so every
  // answer seen high responds to the request that is up. A half that sees the peer's pending or
  // request is idle, and it answers until the request falls. The peer's request, or its answer
  // while this half's request is up, therefore means that the peer is idle and stays idle until
  // this half's pending has fallen.
  logic pending_q;
  logic request_q;
  logic answer_q;
  logic run_q;
  logic answered;

  assign answered = request_q && peer_answer_seen;

  always_ff @(posedge clk) begin
    if (half_rst_n && answered) request_q <= 1'b0;
    else if (half_rst_n && pending_q && !peer_answer_seen) request_q <= 1'b1;
    answer_q <= peer_request_seen;
  end

  always_ff @(posedge clk or negedge half_rst_n) begin
    if (!half_rst_n) begin
      pending_q <= 1'b1;
      run_q     <= 1'b0;
    end else begin
      if (answered) pending_q <= 1'b0;
      run_q <= !pending_q && !request_q && !answer_q && !peer_pending_seen && !peer_request_seen
          && !peer_answer_seen;
    end
  end

  assign reset_pending = pending_q;
  assign reset_request = request_q;
  assign reset_answer = answer_q;

  // The peer clears its registers no later than the edge at which its request falls. A half
  // starts two edges after it sees the request fall, so a register bit seen an edge late has
  // arrived by then.
  assign live = run_q && !peer_pending_seen && !peer_request_seen;
  assign clear = peer_request_seen || answered;

endmodule
