// Proof harness of the colour history: distinct entries, move to front and pixel order.
module hsr_ich_fv
  import hsr_pkg::*;
#(
    parameter bit ORDER = 1'b0  // prove the pending queue instead of the history
) (
    input logic      clk,
    input logic      rst_n,
    input logic      clear,
    input logic      group_start,
    input logic      push_en,
    input hsr_cpix_t push_pix
);

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned COUNT_W = 4;

  // RESET
  logic fv_first = 1'b1;

  always_ff @(posedge clk) fv_first <= 1'b0;

  always_comb begin
    if (fv_first) assume (!rst_n);
    else assume (rst_n);
  end

  // UNIT
  hsr_cpix_t [ICH_ENTRIES-1:0] entry_pix;
  logic [ICH_ENTRIES-1:0] entry_valid;

  hsr_ich u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .group_start(group_start),
      .push_en    (push_en),
      .push_pix   (push_pix),
      .entry_pix  (entry_pix),
      .entry_valid(entry_valid)
  );

  logic apply_en;
  hsr_cpix_t apply_pix;

  assign apply_en  = u_dut.apply_en;
  assign apply_pix = u_dut.queue_head;

  // DISTINCT ENTRIES
  logic entries_distinct;

  always_comb begin
    entries_distinct = 1'b1;
    for (int i = 0; i < ICH_ENTRIES; i++) begin
      for (int j = i + 1; j < ICH_ENTRIES; j++) begin
        if (entry_valid[i] && entry_valid[j] && entry_pix[i] == entry_pix[j]) begin
          entries_distinct = 1'b0;
        end
      end
    end
  end

  if (!ORDER) begin : g_history
    a_distinct :
    assert property (@(posedge clk) !rst_n || entries_distinct);

    a_valid_prefix :
    assert property (@(posedge clk) !rst_n || (entry_valid & (entry_valid + 1'b1)) == '0);

    // MOVE TO FRONT
    // An applied pixel is entry 0 in the next cycle, and a clear empties the history.
    logic applied_q;
    logic cleared_q;
    hsr_cpix_t applied_pix_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        applied_q <= 1'b0;
        cleared_q <= 1'b0;
      end else begin
        applied_q <= apply_en && !clear;
        cleared_q <= clear;
      end
    end

    always_ff @(posedge clk) applied_pix_q <= apply_pix;

    a_applied_front :
    assert property (@(posedge clk) !(rst_n && applied_q) || (entry_valid[0] && entry_pix[0] == applied_pix_q));

    a_cleared_empty :
    assert property (@(posedge clk) !(rst_n && cleared_q) || entry_valid == '0);

    // At every apply the registered head and matches equal their direct forms.
    logic [ICH_ENTRIES-1:0] head_match;

    always_comb begin
      for (int j = 0; j < ICH_ENTRIES; j++) begin
        head_match[j] = entry_valid[j] && entry_pix[j] == u_dut.queue_head;
      end
    end

    a_queue_head :
    assert property (@(posedge clk)
        !(rst_n && apply_en) || u_dut.queue_head == u_dut.queue_pix[u_dut.queue_rd_ptr]);

    a_entry_match :
    assert property (@(posedge clk) !(rst_n && apply_en) || u_dut.entry_match == head_match);
  end

  // ENVIRONMENT
  // Groups start at least three cycles apart, a group is complete before the group two places
  // later starts, and the pending queue is never overrun.
  logic [COUNT_W-1:0] pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pending <= '0;
    else if (clear) pending <= '0;
    else pending <= pending + COUNT_W'(push_en) - COUNT_W'(apply_en);
  end

  always_comb begin
    if (!fv_first) begin
      assume (!(clear && group_start));
      assume (!group_start || u_dut.apply_left == '0);
      assume (!(group_start && u_dut.groups_seen == 2'd2) || pending >= COUNT_W'(GROUP_PIXELS));
      assume (!(push_en && !apply_en) || pending < COUNT_W'(QUEUE_DEPTH));
    end
  end

  // PIXEL ORDER
  // The pixel pushed at a chosen position after a clear is the one applied at that position.
  logic [COUNT_W-1:0] track_pos;  // held without reset: any position
  logic [COUNT_W-1:0] push_pos;
  logic [COUNT_W-1:0] apply_pos;
  logic track_seen;
  logic track_done;
  hsr_cpix_t track_pix;

  always_ff @(posedge clk) track_pos <= track_pos;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_pos   <= '0;
      apply_pos  <= '0;
      track_seen <= 1'b0;
      track_done <= 1'b0;
    end else if (clear) begin
      push_pos   <= '0;
      apply_pos  <= '0;
      track_seen <= 1'b0;
      track_done <= 1'b0;
    end else begin
      if (push_en) push_pos <= push_pos + 1'b1;
      if (apply_en) apply_pos <= apply_pos + 1'b1;
      if (push_en && push_pos == track_pos && !track_seen) track_seen <= 1'b1;
      if (apply_en && apply_pos == track_pos && track_seen) track_done <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!clear && push_en && push_pos == track_pos && !track_seen) track_pix <= push_pix;
  end

  if (ORDER) begin : g_order
    a_pending_max :
    assert property (@(posedge clk) !rst_n || pending <= COUNT_W'(QUEUE_DEPTH));

    a_pending_count :
    assert property (@(posedge clk) !rst_n || pending == u_dut.queue_count);

    a_order :
    assert property (@(posedge clk)
        !(rst_n && !clear && apply_en && apply_pos == track_pos && track_seen && !track_done)
        || apply_pix == track_pix);

    // Invariants that carry the order proof through induction.
    a_push_pointer :
    assert property (@(posedge clk) !rst_n || push_pos[2:0] == u_dut.queue_wr_ptr);

    a_apply_pointer :
    assert property (@(posedge clk) !rst_n || apply_pos[2:0] == u_dut.queue_rd_ptr);

    a_pending_span :
    assert property (@(posedge clk) !rst_n || COUNT_W'(push_pos - apply_pos) == pending);

    a_track_queued :
    assert property (@(posedge clk)
        !(rst_n && track_seen && !track_done)
        || (COUNT_W'(track_pos - apply_pos) < pending && u_dut.queue_pix[track_pos[2:0]] == track_pix));

    a_track_ahead :
    assert property (@(posedge clk) !(rst_n && !track_seen) || (push_pos <= track_pos && !track_done));

    a_no_early_apply :
    assert property (@(posedge clk) !(rst_n && !clear && apply_en) || pending != '0);
  end

endmodule
