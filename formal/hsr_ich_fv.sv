// Proof harness of the colour history: distinct entries, move to front, pixel order and lag.
module hsr_ich_fv
  import hsr_pkg::*;
#(
    parameter bit ORDER = 1'b0,  // prove the pending queue instead of the history
    parameter bit LAG   = 1'b0   // compare the lookups with a history updated at the group start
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

  logic [COUNT_W-1:0] pending;  // pixels pushed and not applied

  // RESET
  logic fv_first = 1'b1;

  always_ff @(posedge clk) fv_first <= 1'b0;

  always_comb begin
    if (fv_first)
      assume (!rst_n);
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
  hsr_cpix_t [ICH_ENTRIES-1:0] entry_pix_q;
  logic [ICH_ENTRIES-1:0] entry_valid_q;

  assign apply_en = u_dut.apply_en;
  assign apply_pix = u_dut.queue_head;
  assign entry_pix_q = u_dut.entry_pix_q;
  assign entry_valid_q = u_dut.entry_valid_q;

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

  if (!ORDER && !LAG) begin : g_history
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
    assert property (@(posedge clk)
        !(rst_n && applied_q) || (entry_valid_q[0] && entry_pix_q[0] == applied_pix_q));

    a_cleared_empty :
    assert property (@(posedge clk) !(rst_n && cleared_q) || entry_valid_q == '0);

    // At every apply the registered head and matches equal their direct forms.
    logic [ICH_ENTRIES-1:0] head_match;

    always_comb begin
      for (int j = 0; j < ICH_ENTRIES; j++) begin
        head_match[j] = entry_valid_q[j] && entry_pix_q[j] == u_dut.queue_head;
      end
    end

    a_queue_head :
    assert property (@(posedge clk)
        !(rst_n && apply_en) || u_dut.queue_head == u_dut.queue_pix[u_dut.queue_rd_ptr]);

    a_entry_match :
    assert property (@(posedge clk) !(rst_n && apply_en) || u_dut.entry_match == head_match);

    // INDUCTION INVARIANTS
    // The registered head reads the queue before this cycle's push, so it is stale only when the
    // last push went to the slot that is now the head. That slot then holds the only pending
    // pixel, which no release has yet claimed.
    logic head_stale_q;

    // Not reset, because the queue takes pushes during reset as well.
    always_ff @(posedge clk) begin
      head_stale_q <= push_en && (u_dut.queue_wr_ptr ==
                                  (clear ? 3'd0 : u_dut.queue_rd_ptr + 3'(apply_en)));
    end

    a_match_always :
    assert property (@(posedge clk) !rst_n || u_dut.entry_match == head_match);

    a_match_onehot :
    assert property (@(posedge clk)
        !rst_n || (u_dut.entry_match & (u_dut.entry_match - 1'b1)) == '0);

    a_head_current :
    assert property (@(posedge clk)
        !rst_n || head_stale_q || u_dut.queue_head == u_dut.queue_pix[u_dut.queue_rd_ptr]);

    a_head_stale :
    assert property (@(posedge clk)
        !(rst_n && head_stale_q) || (u_dut.queue_count <= 4'd1 && u_dut.apply_left == '0));

    a_pending_queue :
    assert property (@(posedge clk)
        !rst_n || (pending == u_dut.queue_count && pending <= COUNT_W'(QUEUE_DEPTH) &&
                   u_dut.queue_wr_ptr == u_dut.queue_rd_ptr + 3'(pending)));

    a_release_left :
    assert property (@(posedge clk)
        !rst_n || (u_dut.apply_left <= 2'(GROUP_PIXELS - 1) &&
                   COUNT_W'(u_dut.apply_left) <= u_dut.queue_count));
  end

  // ENVIRONMENT
  // Groups start at least three cycles apart once the history is released, a group is complete
  // before its updates begin, and the pending queue is never overrun.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pending <= '0;
    else if (clear) pending <= '0;
    else pending <= pending + COUNT_W'(push_en) - COUNT_W'(apply_en);
  end

  // A group may start in a clear that lasts one more cycle, as in the decoder's abort flush.
  logic clear_group_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) clear_group_q <= 1'b0;
    else clear_group_q <= clear && group_start;
  end

  always_comb begin
    if (!fv_first) begin
      assume (!clear_group_q || clear);
      assume (!u_dut.group_start_q || u_dut.apply_left == '0);
      assume (!u_dut.group_release || pending >= COUNT_W'(GROUP_PIXELS));
      assume (!(push_en && !apply_en) || pending < COUNT_W'(QUEUE_DEPTH));
    end
  end

  if (LAG) begin : g_lag
    // REFERENCE HISTORY
    // The same history with the updates of group n-2 applied from the start cycle of group n, in
    // the order of the pushes and with a direct move to front.
    hsr_cpix_t [QUEUE_DEPTH-1:0] ref_queue;
    logic [2:0] ref_wr_ptr;
    logic [2:0] ref_rd_ptr;
    logic [COUNT_W-1:0] ref_pending;
    logic [1:0] ref_seen;
    logic [1:0] ref_left;
    logic ref_release;
    logic ref_apply;
    hsr_cpix_t ref_head;
    hsr_cpix_t [ICH_ENTRIES-1:0] ref_pix;
    logic [ICH_ENTRIES-1:0] ref_valid;
    hsr_cpix_t [ICH_ENTRIES-1:0] ref_pix_next;
    logic [ICH_ENTRIES-1:0] ref_valid_next;

    assign ref_release = group_start && (ref_seen == 2'd2);
    assign ref_apply = ref_release || (ref_left != '0);
    assign ref_head = ref_queue[ref_rd_ptr];

    always_comb begin
      logic found;
      found = 1'b0;
      ref_pix_next = ref_pix;
      ref_valid_next = ref_valid;
      ref_pix_next[0] = ref_head;
      ref_valid_next[0] = 1'b1;
      for (int j = 1; j < ICH_ENTRIES; j++) begin
        found = found || (ref_valid[j-1] && ref_pix[j-1] == ref_head);
        if (!found) begin
          ref_pix_next[j]   = ref_pix[j-1];
          ref_valid_next[j] = ref_valid[j-1];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ref_wr_ptr <= '0;
        ref_rd_ptr <= '0;
        ref_pending <= '0;
        ref_seen <= '0;
        ref_left <= '0;
        ref_valid <= '0;
      end else if (clear) begin
        ref_wr_ptr <= '0;
        ref_rd_ptr <= '0;
        ref_pending <= '0;
        ref_seen <= '0;
        ref_left <= '0;
        ref_valid <= '0;
      end else begin
        if (push_en) ref_wr_ptr <= ref_wr_ptr + 1'b1;
        if (ref_apply) ref_rd_ptr <= ref_rd_ptr + 1'b1;
        ref_pending <= ref_pending + COUNT_W'(push_en) - COUNT_W'(ref_apply);
        if (group_start && ref_seen != 2'd2) ref_seen <= ref_seen + 1'b1;
        if (ref_release) ref_left <= 2'(GROUP_PIXELS - 1);
        else if (ref_apply) ref_left <= ref_left - 1'b1;
        if (ref_apply) ref_valid <= ref_valid_next;
      end
    end

    always_ff @(posedge clk) begin
      if (push_en) ref_queue[ref_wr_ptr] <= push_pix;
      if (ref_apply) ref_pix <= ref_pix_next;
    end

    // The users keep to the reference's timing: no group start while its updates run, and the
    // group released at a start is complete in that cycle. Few pixel values, so that most
    // updates find their pixel in the history.
    always_comb begin
      if (!fv_first) begin
        assume (!group_start || ref_left == '0);
        assume (!ref_release || ref_pending >= COUNT_W'(GROUP_PIXELS));
        assume (push_pix[CPIX_W-1:2] == '0);
      end
    end

    logic lookups_agree;

    always_comb begin
      lookups_agree = (entry_valid == ref_valid);
      for (int j = 0; j < ICH_ENTRIES; j++) begin
        if (ref_valid[j] && entry_pix[j] != ref_pix[j]) lookups_agree = 1'b0;
      end
    end

    a_lookups_agree :
    assert property (@(posedge clk) !rst_n || lookups_agree);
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
