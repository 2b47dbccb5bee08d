// Assertions on the encoder's colour history.
module hsr_enc_ich_chk
  import hsr_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        clear,
    input logic                        copy,
    input logic                        settled,
    input logic                        push_en,
    input hsr_cpix_t                   push_pix,
    input logic                        apply_en,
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
  else $error("hsr_enc_ich: two valid entries are equal");

  // Valid entries fill from entry 0 upwards.
  a_valid_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) ((entry_valid & (entry_valid + 1'b1)) == '0))
  else $error("hsr_enc_ich: valid entries are not a prefix");

  // PENDING QUEUE
  a_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !clear && push_en && !apply_en |-> queue_count < 4'd8)
  else $error("hsr_enc_ich: pending queue overflow");

  a_queue_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_count <= 4'd8 && queue_wr_ptr == queue_rd_ptr + 3'(queue_count))
  else $error("hsr_enc_ich: queue pointers and count disagree");

  // The head register holds the oldest pending pixel, also one pushed in the cycle before.
  a_head_current :
  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_count != '0 |-> queue_head == queue_pix[queue_rd_ptr])
  else $error("hsr_enc_ich: registered queue head differs from the queue");

  // The registered matches hold in every cycle.
  logic [ICH_ENTRIES-1:0] chk_match;

  always_comb begin
    for (int unsigned j = 0; j < ICH_ENTRIES; j++) begin
      chk_match[j] = entry_valid[j] && (entry_pix[j] == queue_head);
    end
  end

  a_match_always :
  assert property (@(posedge clk) disable iff (!rst_n) entry_match == chk_match)
  else $error("hsr_enc_ich: registered matches differ from the compares");

  a_match_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(entry_match))
  else $error("hsr_enc_ich: the head matches more than one entry");

  // RELEASE
  // Each copy must see every pixel released before it, so that the group two places back is
  // complete in it and the group after that has no pixel in it.
  a_copy_settled :
  assert property (@(posedge clk) disable iff (!rst_n) copy && !clear |-> settled)
  else $error("hsr_enc_ich: copy taken before the group three places back is applied");

  // ORDER AND LAG
  // A model of the queue with pointers of its own gives the pixels in push order, and counts
  // since the clear give the lag: copy c of a slice row must hold exactly the pixels of groups 0
  // to c - 3, counting the pixel applied in the copy cycle.
  localparam int unsigned MODEL_DEPTH = 16;

  hsr_cpix_t   [MODEL_DEPTH-1:0] order_pix;
  int unsigned                   order_pushed;
  int unsigned                   order_applied;
  int unsigned                   copies_since_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_pushed       <= 0;
      order_applied      <= 0;
      copies_since_clear <= 0;
    end else if (clear) begin
      order_pushed       <= 0;
      order_applied      <= 0;
      copies_since_clear <= 0;
    end else begin
      if (push_en) order_pushed <= order_pushed + 1;
      if (apply_en) order_applied <= order_applied + 1;
      if (copy) copies_since_clear <= copies_since_clear + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (push_en && !clear) order_pix[order_pushed%MODEL_DEPTH] <= push_pix;
  end

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) !clear && apply_en |->
                   order_applied < order_pushed &&
                   queue_head == order_pix[order_applied%MODEL_DEPTH])
  else $error("hsr_enc_ich: applied pixel out of push order");

  a_copy_lag :
  assert property (@(posedge clk) disable iff (!rst_n) !clear && copy |->
                   order_applied + 32'(apply_en) == ((copies_since_clear >= 2) ?
                   GROUP_PIXELS * (copies_since_clear - 2) : 0))
  else
    $error(
        "hsr_enc_ich: copy %0d does not hold exactly the groups three places back",
        copies_since_clear
    );

  // MOVE TO FRONT
  // An applied pixel is entry 0 in the next cycle, and a clear empties the history.
  a_applied_front :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !clear && apply_en |=> entry_valid[0] && (entry_pix[0] == $past(
      queue_head
  )))
  else $error("hsr_enc_ich: applied pixel is not entry 0");

  a_cleared_empty :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> entry_valid == '0)
  else $error("hsr_enc_ich: history not empty after clear");

endmodule

bind hsr_enc_ich hsr_enc_ich_chk u_hsr_enc_ich_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .copy        (copy),
    .settled     (settled),
    .push_en     (push_en),
    .push_pix    (push_pix),
    .apply_en    (apply_en),
    .queue_count (queue_count),
    .queue_pix   (queue_pix),
    .queue_wr_ptr(queue_wr_ptr),
    .queue_rd_ptr(queue_rd_ptr),
    .queue_head  (queue_head),
    .entry_match (entry_match),
    .entry_pix   (entry_pix_q),
    .entry_valid (entry_valid_q)
);
