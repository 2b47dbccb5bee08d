// Indexed colour history with move-to-front updates held two groups behind the lookups.
module hsr_ich
  import hsr_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear,        // slice row start, before its first group
    input  logic                        group_start,  // a group reads entry_pix this cycle
    input  logic                        push_en,      // reconstructed pixel, in order
    input  hsr_cpix_t                   push_pix,
    // History after group n-3 in the start cycle of group n. These are the next state of the
    // entry registers, so that an update applied in the start cycle is already seen.
    output hsr_cpix_t [ICH_ENTRIES-1:0] entry_pix,
    output logic      [ICH_ENTRIES-1:0] entry_valid
);

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_CNT_W = QUEUE_PTR_W + 1;

  // PENDING PIXELS
  // Reconstructed pixels wait here until the group two places later starts, so
  // the addressed state depends only on the group count and never on idle time.
  hsr_cpix_t [QUEUE_DEPTH-1:0] queue_pix;
  logic [QUEUE_PTR_W-1:0] queue_wr_ptr;
  logic [QUEUE_PTR_W-1:0] queue_rd_ptr;
  logic [QUEUE_CNT_W-1:0] queue_count;
  hsr_cpix_t queue_head;  // queue_pix[queue_rd_ptr] at every apply, registered

  logic [1:0] groups_seen;  // groups since clear, saturating at 2
  logic [1:0] apply_left;  // released pixels not yet applied
  logic group_start_q;
  logic group_release;
  logic apply_en;

  // The updates run one cycle behind the group starts, so that the late start of the user drives
  // one flop and not the whole history. Lookups read the next state of the entries, which keeps
  // the lag of two groups exact.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_start_q <= 1'b0;
    end else begin
      group_start_q <= group_start;
    end
  end

  assign group_release = group_start_q && (groups_seen == 2'd2);
  assign apply_en = group_release || (apply_left != 2'd0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_ptr <= '0;
      queue_rd_ptr <= '0;
      queue_count  <= '0;
    end else if (clear) begin
      queue_wr_ptr <= '0;
      queue_rd_ptr <= '0;
      queue_count  <= '0;
    end else begin
      if (push_en) begin
        queue_wr_ptr <= queue_wr_ptr + 1'b1;
      end
      if (apply_en) begin
        queue_rd_ptr <= queue_rd_ptr + 1'b1;
      end
      queue_count <= queue_count + QUEUE_CNT_W'(push_en) - QUEUE_CNT_W'(apply_en);
    end
  end

  always_ff @(posedge clk) begin
    if (push_en) begin
      queue_pix[queue_wr_ptr] <= push_pix;
    end
  end

  // QUEUE HEAD
  // The head is held in its own register and read for both outcomes of apply_en, which arrives
  // late. A pixel is applied no earlier than two group starts after its push, so a place pushed
  // in this cycle is never the head of the next apply and the read needs no bypass of push_pix.
  hsr_cpix_t queue_head_stay;
  hsr_cpix_t queue_head_advance;

  assign queue_head_stay = queue_pix[queue_rd_ptr];
  assign queue_head_advance = queue_pix[queue_rd_ptr+1'b1];

  always_ff @(posedge clk) begin
    if (clear) begin
      queue_head <= queue_pix[0];
    end else if (apply_en) begin
      queue_head <= queue_head_advance;
    end else begin
      queue_head <= queue_head_stay;
    end
  end

  // RELEASE COUNT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      groups_seen <= '0;
      apply_left  <= '0;
    end else if (clear) begin
      groups_seen <= '0;
      apply_left  <= '0;
    end else begin
      if (group_start_q && (groups_seen != 2'd2)) begin
        groups_seen <= groups_seen + 1'b1;
      end
      if (group_release) begin
        apply_left <= 2'(GROUP_PIXELS - 1);
      end else if (apply_en) begin
        apply_left <= apply_left - 1'b1;
      end
    end
  end

  // MOVE TO FRONT
  // The matches against the head are registered. They are formed a cycle ahead against both
  // possible next heads: entry j keeps its place or takes that of entry j - 1, whose compare is
  // already there, and entry 0 takes the head itself.
  hsr_cpix_t [ICH_ENTRIES-1:0] entry_pix_q;
  logic [ICH_ENTRIES-1:0] entry_valid_q;

  logic [ICH_ENTRIES-1:0] entry_match;  // entry_valid_q[j] and entry_pix_q[j] equal to the head
  logic [ICH_ENTRIES-1:0] entry_match_next;
  logic [ICH_ENTRIES-1:0] stay_match;  // against queue_head_stay
  logic [ICH_ENTRIES-1:0] advance_match;  // against queue_head_advance
  logic [ICH_ENTRIES-1:0] entry_shift;
  logic match_any;

  always_comb begin
    match_any = |entry_match;
    entry_shift[0] = 1'b1;
    for (int unsigned j = 1; j < ICH_ENTRIES; j++) begin
      entry_shift[j] = !match_any || (|(entry_match >> j));
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < ICH_ENTRIES; j++) begin
      stay_match[j] = entry_valid_q[j] && (entry_pix_q[j] == queue_head_stay);
      advance_match[j] = entry_valid_q[j] && (entry_pix_q[j] == queue_head_advance);
    end
    if (clear) begin
      entry_match_next = '0;
    end else if (apply_en) begin
      entry_match_next[0] = (queue_head == queue_head_advance);
      for (int unsigned j = 1; j < ICH_ENTRIES; j++) begin
        entry_match_next[j] = entry_shift[j] ? advance_match[j-1] : advance_match[j];
      end
    end else begin
      entry_match_next = stay_match;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_match <= '0;
    end else begin
      entry_match <= entry_match_next;
    end
  end

  // ENTRIES
  always_comb begin
    entry_pix   = entry_pix_q;
    entry_valid = entry_valid_q;
    if (apply_en) begin
      entry_pix[0]   = queue_head;
      entry_valid[0] = 1'b1;
      for (int unsigned j = 1; j < ICH_ENTRIES; j++) begin
        if (entry_shift[j]) begin
          entry_pix[j]   = entry_pix_q[j-1];
          entry_valid[j] = entry_valid_q[j-1];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
    end else if (clear) begin
      entry_valid_q <= '0;
    end else if (apply_en) begin
      entry_valid_q <= entry_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (apply_en) begin
      entry_pix_q <= entry_pix;
    end
  end

endmodule
