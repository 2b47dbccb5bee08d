// Proof harness of the encoder's colour history: distinct entries, move to front, order and lag.
module hsr_enc_ich_fv
  import hsr_pkg::*;
#(
    parameter bit ORDER = 1'b0,  // prove the pending queue instead of the history
    parameter bit LAG   = 1'b0   // compare the entries with a history of the release rule
) (
    input logic      clk,
    input logic      rst_n,
    input logic      clear,
    input logic      copy,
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
  logic settled;
  hsr_cpix_t [ICH_ENTRIES-1:0] entry_pix;
  logic [ICH_ENTRIES-1:0] entry_valid;

  hsr_enc_ich u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .copy       (copy),
      .push_en    (push_en),
      .push_pix   (push_pix),
      .settled    (settled),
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

  // The registered head and matches against their direct forms.
  logic [ICH_ENTRIES-1:0] head_match;

  always_comb begin
    for (int j = 0; j < ICH_ENTRIES; j++) begin
      head_match[j] = entry_valid_q[j] && entry_pix_q[j] == u_dut.queue_head;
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

    // INDUCTION INVARIANTS
    a_match_always :
    assert property (@(posedge clk) !rst_n || u_dut.entry_match == head_match);

    a_match_onehot :
    assert property (@(posedge clk)
        !rst_n || (u_dut.entry_match & (u_dut.entry_match - 1'b1)) == '0);

    a_head_current :
    assert property (@(posedge clk)
        !rst_n || pending == '0 || u_dut.queue_head == u_dut.queue_pix[u_dut.queue_rd_ptr]);

    a_pending_queue :
    assert property (@(posedge clk)
        !rst_n || (pending == u_dut.queue_count && pending <= COUNT_W'(QUEUE_DEPTH) &&
                   u_dut.queue_wr_ptr == u_dut.queue_rd_ptr + 3'(pending)));
  end

  // ENVIRONMENT
  // A copy waits until every released pixel is applied, and the pending queue is never overrun.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pending <= '0;
    else if (clear) pending <= '0;
    else pending <= pending + COUNT_W'(push_en) - COUNT_W'(apply_en);
  end

  always_comb begin
    if (!fv_first) begin
      assume (!(push_en && !apply_en) || pending < COUNT_W'(QUEUE_DEPTH));
      if (!LAG) assume (!copy || settled);
    end
  end

  if (LAG) begin : g_lag
    // REFERENCE HISTORY
    // The release rule with its own queue and a direct move to front: copy c after a clear
    // releases group c - 2, and a released pixel is applied once it has been pushed.
    localparam int unsigned TOTAL_W = 5;

    hsr_cpix_t [QUEUE_DEPTH-1:0] ref_queue;
    logic [2:0] ref_wr_ptr;
    logic [2:0] ref_rd_ptr;
    logic [COUNT_W-1:0] ref_pending;
    logic [TOTAL_W-1:0] ref_copies;  // copies since clear
    logic [TOTAL_W-1:0] ref_released;  // pixels released since clear
    logic [TOTAL_W-1:0] ref_applied;  // pixels applied since clear
    logic ref_apply;
    logic ref_settled;
    hsr_cpix_t ref_head;
    hsr_cpix_t [ICH_ENTRIES-1:0] ref_pix;
    logic [ICH_ENTRIES-1:0] ref_valid;
    hsr_cpix_t [ICH_ENTRIES-1:0] ref_pix_next;
    logic [ICH_ENTRIES-1:0] ref_valid_next;

    assign ref_apply = (ref_pending != '0) && (ref_applied != ref_released);
    assign ref_settled = (ref_applied + TOTAL_W'(ref_apply)) == ref_released;
    assign ref_head = ref_queue[ref_rd_ptr];

    always_comb begin
      logic found;
      found = 1'b0;
      ref_pix_next = ref_pix;
      ref_valid_next = ref_valid;
      if (clear) begin
        ref_valid_next = '0;
      end else if (ref_apply) begin
        ref_pix_next[0]   = ref_head;
        ref_valid_next[0] = 1'b1;
        for (int j = 1; j < ICH_ENTRIES; j++) begin
          found = found || (ref_valid[j-1] && ref_pix[j-1] == ref_head);
          if (!found) begin
            ref_pix_next[j]   = ref_pix[j-1];
            ref_valid_next[j] = ref_valid[j-1];
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ref_wr_ptr <= '0;
        ref_rd_ptr <= '0;
        ref_pending <= '0;
        ref_copies <= '0;
        ref_released <= '0;
        ref_applied <= '0;
        ref_valid <= '0;
      end else if (clear) begin
        ref_wr_ptr <= '0;
        ref_rd_ptr <= '0;
        ref_pending <= '0;
        ref_copies <= '0;
        ref_released <= '0;
        ref_applied <= '0;
        ref_valid <= '0;
      end else begin
        if (push_en) ref_wr_ptr <= ref_wr_ptr + 1'b1;
        if (ref_apply) ref_rd_ptr <= ref_rd_ptr + 1'b1;
        ref_pending <= ref_pending + COUNT_W'(push_en) - COUNT_W'(ref_apply);
        ref_applied <= ref_applied + TOTAL_W'(ref_apply);
        if (copy) begin
          ref_copies <= ref_copies + 1'b1;
          if (ref_copies >= TOTAL_W'(2)) ref_released <= ref_released + TOTAL_W'(GROUP_PIXELS);
        end
        ref_valid <= ref_valid_next;
      end
    end

    always_ff @(posedge clk) begin
      if (push_en) ref_queue[ref_wr_ptr] <= push_pix;
      ref_pix <= ref_pix_next;
    end

    // The user copies only once the reference has applied every released pixel. Few pixel
    // values, so that most updates find their pixel in the history.
    always_comb begin
      if (!fv_first) begin
        assume (!copy || ref_settled);
        assume (push_pix[CPIX_W-1:2] == '0);
      end
    end

    // Copy c sees exactly the groups before group c - 2, and the same entries as the reference.
    logic lookups_agree;

    always_comb begin
      lookups_agree = (entry_valid == ref_valid_next);
      for (int j = 0; j < ICH_ENTRIES; j++) begin
        if (ref_valid_next[j] && entry_pix[j] != ref_pix_next[j]) lookups_agree = 1'b0;
      end
    end

    a_lookups_agree :
    assert property (@(posedge clk) !(rst_n && copy && !clear) || lookups_agree);

    a_copy_lag :
    assert property (@(posedge clk)
        !(rst_n && copy && !clear) ||
        (ref_applied + TOTAL_W'(ref_apply)) ==
        ((ref_copies >= TOTAL_W'(2)) ? TOTAL_W'(GROUP_PIXELS) * (ref_copies - TOTAL_W'(2)) : '0));

    a_entries_agree :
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
    a_head_current :
    assert property (@(posedge clk)
        !rst_n || pending == '0 || u_dut.queue_head == u_dut.queue_pix[u_dut.queue_rd_ptr]);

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
