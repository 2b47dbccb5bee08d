// Assertions on the indexed colour history.
module hsr_ich_chk
  import hsr_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        clear,
    input logic                        group_start,
    input logic                        group_start_q,
    input logic                        push_en,
    input logic                        apply_en,
    input logic                        group_release,
    input logic      [            1:0] apply_left,
    input logic      [            3:0] queue_count,
    input hsr_cpix_t [            7:0] queue_pix,
    input logic      [            2:0] queue_wr_ptr,
    input logic      [            2:0] queue_rd_ptr,
    input hsr_cpix_t                   queue_head,
    input logic      [ICH_ENTRIES-1:0] entry_match,
    input hsr_cpix_t [ICH_ENTRIES-1:0] entry_pix,
    input logic      [ICH_ENTRIES-1:0] entry_valid
);

  // DISTINCT ENTRIES
  logic entries_distinct;

  always_comb begin
    entries_distinct = 1'b1;
    for (int unsigned i = 0; i < ICH_ENTRIES; i++) begin
      for (int unsigned j = i + 1; j < ICH_ENTRIES; j++) begin
        if (entry_valid[i] && entry_valid[j] && (entry_pix[i] == entry_pix[j])) begin
          entries_distinct = 1'b0;
        end
      end
    end
  end

  a_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) entries_distinct)
  else $error("hsr_ich: two valid entries are equal");

  // Valid entries fill from entry 0 upwards.
  a_valid_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) ((entry_valid & (entry_valid + 1'b1)) == '0))
  else $error("hsr_ich: valid entries are not a prefix");

  // PENDING QUEUE
  a_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !clear && push_en && !apply_en |-> queue_count < 4'd8)
  else $error("hsr_ich: pending queue overflow");

  a_queue_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !clear && apply_en |-> queue_count != '0)
  else $error("hsr_ich: a released pixel has not been pushed");

  // The registered head must equal the entry that the read pointer addresses.
  a_queue_head :
  assert property (@(posedge clk) disable iff (!rst_n) apply_en |-> queue_head == queue_pix[queue_rd_ptr])
  else $error("hsr_ich: registered queue head differs from the queue");

  // At every apply the registered matches must equal the compares against the head.
  logic [ICH_ENTRIES-1:0] chk_match;

  always_comb begin
    for (int unsigned j = 0; j < ICH_ENTRIES; j++) begin
      chk_match[j] = entry_valid[j] && (entry_pix[j] == queue_head);
    end
  end

  a_entry_match :
  assert property (@(posedge clk) disable iff (!rst_n) apply_en |-> entry_match == chk_match)
  else $error("hsr_ich: registered matches differ from the compares");

  // The registered matches hold in every cycle, not only at an apply.
  a_match_always :
  assert property (@(posedge clk) disable iff (!rst_n) entry_match == chk_match)
  else $error("hsr_ich: registered matches differ from the compares outside an apply");

  a_match_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(entry_match))
  else $error("hsr_ich: the head matches more than one entry");

  // QUEUE INVARIANTS
  // The registered head reads the queue before this cycle's push, so it is stale only when the
  // last push went to the slot that is now the head. That slot then holds the only pending pixel,
  // which no release has yet claimed. The flag is not reset, because the queue takes pushes
  // during reset as well.
  logic head_stale_q;

  always_ff @(posedge clk) begin
    head_stale_q <= push_en && (queue_wr_ptr == (clear ? 3'd0 : queue_rd_ptr + 3'(apply_en)));
  end

  a_head_current :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !head_stale_q |-> queue_head == queue_pix[queue_rd_ptr])
  else $error("hsr_ich: registered queue head is stale");

  a_head_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
                   head_stale_q |-> queue_count <= 4'd1 && apply_left == '0)
  else $error("hsr_ich: a stale queue head has been released");

  a_queue_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_count <= 4'd8 && queue_wr_ptr == queue_rd_ptr + 3'(queue_count))
  else $error("hsr_ich: queue pointers and count disagree");

  a_release_left :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apply_left <= 2'(GROUP_PIXELS - 1) && 4'(apply_left) <= queue_count)
  else $error("hsr_ich: more pixels released than pending");

  // A released group must be complete when the group two places later starts.
  a_release_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !clear && group_release |-> queue_count >= 4'(GROUP_PIXELS))
  else $error("hsr_ich: group n-2 incomplete at the start of group n");

  // The previous group's updates are finished before the next lookup.
  a_caught_up :
  assert property (@(posedge clk) disable iff (!rst_n) group_start_q |-> apply_left == '0)
  else $error("hsr_ich: groups started closer than three cycles apart");

  // A group may start in a clear only when the clear lasts one more cycle, which drops the
  // group's count (the decoder's abort flush).
  a_clear_with_group :
  assert property (@(posedge clk) disable iff (!rst_n) clear && group_start |=> clear)
  else $error("hsr_ich: group start in a clear of one cycle");

  // MOVE TO FRONT
  // An applied pixel is entry 0 in the next cycle, and a clear empties the history.
  a_applied_front :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !clear && apply_en |=> entry_valid[0] && (entry_pix[0] == $past(
      queue_head
  )))
  else $error("hsr_ich: applied pixel is not entry 0");

  a_cleared_empty :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> entry_valid == '0)
  else $error("hsr_ich: history not empty after clear");

endmodule

bind hsr_ich hsr_ich_chk u_hsr_ich_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .group_start  (group_start),
    .group_start_q(group_start_q),
    .push_en      (push_en),
    .apply_en     (apply_en),
    .group_release(group_release),
    .apply_left   (apply_left),
    .queue_count  (queue_count),
    .queue_pix    (queue_pix),
    .queue_wr_ptr (queue_wr_ptr),
    .queue_rd_ptr (queue_rd_ptr),
    .queue_head   (queue_head),
    .entry_match  (entry_match),
    .entry_pix    (entry_pix_q),
    .entry_valid  (entry_valid_q)
);
