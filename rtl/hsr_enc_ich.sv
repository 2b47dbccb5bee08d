// Indexed colour history of the encoder, with each group applied once the match has copied its lag.
module hsr_enc_ich
  import hsr_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear,       // slice row start, before its first group
    input  logic                        copy,        // the match takes entry_pix this cycle
    input  logic                        push_en,     // reconstructed pixel, in order
    input  hsr_cpix_t                   push_pix,
    output logic                        settled,     // entry_pix holds every released pixel
    // Next state of the entry registers, so that the pixel applied in the copy cycle is seen.
    output hsr_cpix_t [ICH_ENTRIES-1:0] entry_pix,
    output logic      [ICH_ENTRIES-1:0] entry_valid
);

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_CNT_W = QUEUE_PTR_W + 1;

  // PENDING PIXELS
  // A pixel waits here until the copy of the group two places later has been taken. When the
  // match keeps pace, that copy comes before the pixel is pushed and the pixel is applied in the
  // cycle after its push.
  hsr_cpix_t [QUEUE_DEPTH-1:0] queue_pix;
  logic [QUEUE_PTR_W-1:0] queue_wr_ptr;
  logic [QUEUE_PTR_W-1:0] queue_rd_ptr;
  logic [QUEUE_CNT_W-1:0] queue_count;
  hsr_cpix_t queue_head;  // queue_pix[queue_rd_ptr] whenever the queue holds a pixel
  hsr_cpix_t head_next;
  logic head_bypass;

  logic [1:0] copies_seen;  // copies since clear, saturating at 2
  logic [1:0] apply_left;  // released pixels not yet applied
  logic group_release;
  logic apply_en;

  assign group_release = copy && (copies_seen == 2'd2);
  assign apply_en = (queue_count != '0) && (apply_left != '0);
  assign settled = (apply_left == '0) || ((apply_left == 2'd1) && apply_en);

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
  // A pixel pushed into an empty queue goes straight to the head register, so that it can be
  // applied in the next cycle.
  assign head_bypass = push_en && !clear && (queue_count == QUEUE_CNT_W'(apply_en));

  always_comb begin
    if (head_bypass) begin
      head_next = push_pix;
    end else if (clear) begin
      head_next = queue_pix[0];
    end else if (apply_en) begin
      head_next = queue_pix[queue_rd_ptr+1'b1];
    end else begin
      head_next = queue_pix[queue_rd_ptr];
    end
  end

  always_ff @(posedge clk) begin
    queue_head <= head_next;
  end

  // RELEASE COUNT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copies_seen <= '0;
      apply_left  <= '0;
    end else if (clear) begin
      copies_seen <= '0;
      apply_left  <= '0;
    end else begin
      if (copy && (copies_seen != 2'd2)) begin
        copies_seen <= copies_seen + 1'b1;
      end
      apply_left <= apply_left - 2'(apply_en) + (group_release ? 2'(GROUP_PIXELS) : 2'd0);
    end
  end

  // MOVE TO FRONT
  // The matches against the head are registered. They are formed a cycle ahead against the next
  // head: entry j keeps its place or takes that of entry j - 1, and entry 0 takes the head.
  hsr_cpix_t [ICH_ENTRIES-1:0] entry_pix_q;
  logic [ICH_ENTRIES-1:0] entry_valid_q;

  logic [ICH_ENTRIES-1:0] entry_match;  // entry_valid_q[j] and entry_pix_q[j] equal to the head
  logic [ICH_ENTRIES-1:0] entry_match_next;
  logic [ICH_ENTRIES-1:0] next_match;  // against head_next
  logic [ICH_ENTRIES-1:1] entry_shift;  // entry j takes the place of entry j - 1
  logic match_any;

  always_comb begin
    match_any = |entry_match;
    for (int unsigned j = 1; j < ICH_ENTRIES; j++) begin
      entry_shift[j] = !match_any || (|(entry_match >> j));
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < ICH_ENTRIES; j++) begin
      next_match[j] = entry_valid_q[j] && (entry_pix_q[j] == head_next);
    end
    if (clear) begin
      entry_match_next = '0;
    end else if (apply_en) begin
      entry_match_next[0] = (queue_head == head_next);
      for (int unsigned j = 1; j < ICH_ENTRIES; j++) begin
        entry_match_next[j] = entry_shift[j] ? next_match[j-1] : next_match[j];
      end
    end else begin
      entry_match_next = next_match;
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
    if (clear) begin
      entry_valid = '0;
    end else if (apply_en) begin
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
    end else if (clear || apply_en) begin
      entry_valid_q <= entry_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (apply_en) begin
      entry_pix_q <= entry_pix;
    end
  end

endmodule
