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
  // No reset, so that each shows only levels that the peer drove, in the order it drove them.
  logic peer_pending_seen;
  logic peer_request_seen;
  logic peer_answer_seen;

  hsr_cdc_sync #(
      .WIDTH (1),
      .STAGES(SYNC_STAGES)
  ) u_pending_sync (
      .clk      (clk),
      .rst_n    (1'b1),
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
  // A reset raises pending and drops the request and the answer. Pending stays up, and the half
  // idle, until a request raised after the reset has been answered. The request rises only while
  // the answer is seen low and falls once it is seen high, and the answer follows the request. A
  // half that sees the peer's pending or request is idle, and it answers until the request falls.
  // An answer seen high therefore means that the peer is idle and stays idle until this half's
  // pending has fallen. A reset may drop a request or an answer before the peer has seen it, and
  // the peer's answer to such a request could then be taken for the next one. Each reset is held
  // until the other clock has risen SYNC_STAGES + 1 times to avoid that, because by then the peer
  // has seen the drop and this half's synchronizers show what it did after.
  logic pending_q;
  logic request_q;
  logic answer_q;
  logic run_q;
  logic answered;

  assign answered = request_q && peer_answer_seen;

  always_ff @(posedge clk or negedge half_rst_n) begin
    if (!half_rst_n) begin
      pending_q <= 1'b1;
      request_q <= 1'b0;
      answer_q  <= 1'b0;
      run_q     <= 1'b0;
    end else begin
      if (answered) pending_q <= 1'b0;
      if (answered) request_q <= 1'b0;
      else if (pending_q && !peer_answer_seen) request_q <= 1'b1;
      answer_q <= peer_request_seen;
      run_q <= !pending_q && !request_q && !answer_q && !peer_pending_seen && !peer_request_seen
          && !peer_answer_seen;
    end
  end

  assign reset_pending = pending_q;
  assign reset_request = request_q;
  assign reset_answer  = answer_q;

  // EDGES IN RESET
  // All ones once the peer's pending, as seen, was taken after this half's reset fell.
  logic [SYNC_STAGES-1:0] reset_edges_q;

  always_ff @(posedge clk) begin
    reset_edges_q <= {reset_edges_q[SYNC_STAGES-2:0], !half_rst_n};
  end

  // OUTPUTS
  // The peer clears its registers no later than the edge at which its pending falls. A half
  // starts two edges after it sees pending and the request low, so a register bit seen an edge
  // late has arrived by then. A half in reset also clears once it sees the peer's pending taken
  // after its reset fell. The peer cannot start again before it has answered this half's next
  // request, so the registers are known before either half leaves reset at power-up.
  assign live  = run_q && !peer_pending_seen && !peer_request_seen;
  assign clear = peer_request_seen || answered || &reset_edges_q && peer_pending_seen;

endmodule
