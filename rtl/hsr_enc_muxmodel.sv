// Mux-word model: the decoder's word requests, run SSM_DELAY groups behind the coders.
module hsr_enc_muxmodel
  import hsr_pkg::*;
#(
    parameter int unsigned LEN_DEPTH   = 128,
    parameter int unsigned STALL_LEVEL = SSM_DELAY + 3
) (
    input  logic                                                            clk,
    input  logic                                                            rst_n,
    input  hsr_cfg_t                                                        cfg_bank         [2],
    // element lengths of each coded group, with the group markers
    input  logic                                                            elem_valid,
    input  logic     [  NUM_SUBSTREAMS-1:0][ELEM_LEN_W-1:0]                 elem_len,
    input  logic                                                            elem_line_first,
    input  logic                                                            elem_line_last,
    input  logic                                                            elem_row_first,
    input  logic                                                            elem_frame_first,
    input  logic                                                            elem_parity,
    output logic                                                            core_stall,
    output logic                                                            core_stall_next,
    // balance FIFOs
    input  logic     [  NUM_SUBSTREAMS-1:0][           1:0]                 bal_ready,
    input  logic     [  NUM_SUBSTREAMS-1:0][           1:0][MUX_WORD_W-1:0] bal_data,
    output logic     [  NUM_SUBSTREAMS-1:0][           1:0]                 bal_pop,
    output logic                                                            bal_line_done,
    // mux words to the rate buffer, up to six a cycle
    output logic     [                 2:0]                                 word_count,
    output logic     [2*NUM_SUBSTREAMS-1:0][MUX_WORD_W-1:0]                 word_data,
    output logic                                                            chunk_start,
    output logic                                                            chunk_row_first,
    output logic                                                            chunk_frame_first,
    output logic                                                            chunk_parity,
    output logic                                                            chunk_end,
    output logic                                                            chunk_release,
    input  logic                                                            word_ready
);

  localparam int unsigned COUNT_W = $clog2(LEN_DEPTH + 2);
  localparam int unsigned FILL_W = ELEM_LEN_W + 1;
  localparam int unsigned ITEMS = 2 * NUM_SUBSTREAMS;
  localparam int unsigned ITEM_W = $clog2(ITEMS + 1);

  typedef struct packed {
    logic [NUM_SUBSTREAMS-1:0][ELEM_LEN_W-1:0] len;
    logic                                      line_first;
    logic                                      line_last;
    logic                                      row_first;
    logic                                      frame_first;
    logic                                      parity;
  } len_entry_t;

  // LENGTH FIFO
  len_entry_t                           push_entry;
  len_entry_t                           head_entry;
  logic                                 fifo_full;
  logic                                 fifo_empty;
  logic                                 fifo_pop;
  logic       [$clog2(LEN_DEPTH+1)-1:0] fifo_count;

  assign push_entry = '{
          len: elem_len,
          line_first: elem_line_first,
          line_last: elem_line_last,
          row_first: elem_row_first,
          frame_first: elem_frame_first,
          parity: elem_parity
      };

  hsr_fifo #(
      .WIDTH($bits(len_entry_t)),
      .DEPTH(LEN_DEPTH)
  ) u_len_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (elem_valid),
      .push_data(push_entry),
      .full     (fifo_full),
      .pop      (fifo_pop),
      .pop_data (head_entry),
      .empty    (fifo_empty),
      .count    (fifo_count)
  );

  // CURRENT GROUP
  // The head of the FIFO moves into a register so that the step logic starts from flops.
  len_entry_t               cur;
  logic                     cur_valid;
  logic       [COUNT_W-1:0] group_count;  // FIFO and current group
  logic       [COUNT_W-1:0] last_count;  // line ends among them
  logic                     step_allowed;
  logic                     step_done;

  assign fifo_pop = !fifo_empty && (!cur_valid || step_done);
  assign step_allowed = cur_valid && ((group_count > COUNT_W'(SSM_DELAY)) || (last_count != '0));

  // The core registers its own copy of the stall from core_stall_next, beside its loads. Both
  // compares start at flops, so only the element strobe selects late.
  assign core_stall_next = elem_valid ? (group_count >= COUNT_W'(STALL_LEVEL - 1)) :
      (group_count >= COUNT_W'(STALL_LEVEL));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid   <= 1'b0;
      group_count <= '0;
      last_count  <= '0;
      core_stall  <= 1'b0;
    end else begin
      if (fifo_pop) cur_valid <= 1'b1;
      else if (step_done) cur_valid <= 1'b0;
      group_count <= group_count + COUNT_W'(elem_valid) - COUNT_W'(step_done);
      last_count  <= last_count + COUNT_W'(elem_valid && elem_line_last)
                   - COUNT_W'(step_done && cur.line_last);
      core_stall <= core_stall_next;
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_pop) cur <= head_entry;
  end

  // REQUESTS OF THE CURRENT GROUP
  // The requests and their places in the list are registered with the group, so the emission
  // starts from flops. They are formed from the head of the FIFO with both fills that can
  // follow. A pop with a valid group is its step, so cur_valid selects.
  typedef struct packed {
    logic [NUM_SUBSTREAMS-1:0][1:0] requests;
    logic [ITEM_W-1:0]              first_item_1;
    logic [ITEM_W-1:0]              first_item_2;
    logic [ITEM_W-1:0]              item_total;
  } plan_t;

  logic  [NUM_SUBSTREAMS-1:0][    FILL_W-1:0] fill;
  logic  [NUM_SUBSTREAMS-1:0][    FILL_W-1:0] fill_stepped;
  logic  [NUM_SUBSTREAMS-1:0][ELEM_LEN_W-1:0] lmax;
  plan_t                                      plan;
  plan_t                                      plan_if_hold;
  plan_t                                      plan_if_step;
  logic  [NUM_SUBSTREAMS-1:0][           1:0] requests;
  logic  [        ITEM_W-1:0]                 item_total;
  logic  [        ITEM_W-1:0]                 first_item_1;
  logic  [        ITEM_W-1:0]                 first_item_2;

  function automatic plan_t plan_of(input logic [NUM_SUBSTREAMS-1:0][FILL_W-1:0] fill_now,
                                    input logic [NUM_SUBSTREAMS-1:0][ELEM_LEN_W-1:0] limit);
    plan_t result;
    for (int s = 0; s < NUM_SUBSTREAMS; s++) begin
      result.requests[s] = 2'(fill_now[s] < FILL_W'(limit[s]))
                         + 2'((fill_now[s] + FILL_W'(MUX_WORD_W)) < FILL_W'(limit[s]));
    end
    result.first_item_1 = ITEM_W'(result.requests[0]);
    result.first_item_2 = result.first_item_1 + ITEM_W'(result.requests[1]);
    result.item_total   = result.first_item_2 + ITEM_W'(result.requests[2]);
    return result;
  endfunction

  assign lmax = cfg_bank[cur.parity].lmax;

  always_comb begin
    for (int s = 0; s < NUM_SUBSTREAMS; s++) begin
      fill_stepped[s] = cur.line_last ? '0
                      : fill[s] + FILL_W'(requests[s]) * FILL_W'(MUX_WORD_W) - FILL_W'(cur.len[s]);
    end
  end

  // The plans are formed for the Lmax of both banks, so that the bank of the FIFO head, which
  // comes through the FIFO's read, selects last.
  plan_t [1:0] plan_if_hold_bank;
  plan_t [1:0] plan_if_step_bank;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      plan_if_hold_bank[bank] = plan_of(fill, cfg_bank[bank].lmax);
      plan_if_step_bank[bank] = plan_of(fill_stepped, cfg_bank[bank].lmax);
    end
  end

  assign plan_if_hold = plan_if_hold_bank[head_entry.parity];
  assign plan_if_step = plan_if_step_bank[head_entry.parity];

  always_ff @(posedge clk) begin
    if (fifo_pop) plan <= cur_valid ? plan_if_step : plan_if_hold;
  end

  assign requests     = plan.requests;
  assign first_item_1 = plan.first_item_1;
  assign first_item_2 = plan.first_item_2;
  assign item_total   = plan.item_total;

  // EMISSION
  // A group steps in one cycle with all of its requests, at most two words of each balance FIFO,
  // once every FIFO shows the words it asks for. The words go out in request order, and the
  // places in the list come from the registered plan.
  logic [NUM_SUBSTREAMS-1:0][1:0] pops;
  logic pops_ready;
  logic advance;
  logic [ITEMS-1:0][MUX_WORD_W-1:0] words;

  assign pops = requests;

  always_comb begin
    pops_ready = 1'b1;
    for (int s = 0; s < NUM_SUBSTREAMS; s++) begin
      if (pops[s] > bal_ready[s]) pops_ready = 1'b0;
    end
  end

  assign advance = step_allowed && pops_ready && word_ready;
  assign step_done = advance;
  assign bal_pop = advance ? pops : '0;
  assign bal_line_done = step_done && cur.line_last;

  always_comb begin
    for (int item = 0; item < ITEMS; item++) begin
      if (ITEM_W'(item) < first_item_1) words[item] = bal_data[0][item%2];
      else if (ITEM_W'(item) < first_item_2) begin
        words[item] = (ITEM_W'(item) == first_item_1) ? bal_data[1][0] : bal_data[1][1];
      end else begin
        words[item] = (ITEM_W'(item) == first_item_2) ? bal_data[2][0] : bal_data[2][1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fill <= '0;
    else if (step_done) fill <= fill_stepped;
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_count  <= '0;
      chunk_start <= 1'b0;
      chunk_end   <= 1'b0;
    end else begin
      word_count  <= advance ? 3'(item_total) : 3'd0;
      chunk_start <= advance && cur.line_first;
      chunk_end   <= step_done && cur.line_last;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      word_data         <= words;
      chunk_row_first   <= cur.row_first;
      chunk_frame_first <= cur.frame_first;
      chunk_parity      <= cur.parity;
    end
  end

  // RELEASE DEADLINE
  // Every chunk is released to the packer a fixed number of cycles after its line's last group
  // enters the length FIFO, so that its first beat leaves at the same place relative to the line
  // end whatever the content. The run steps the last min(G, SSM_DELAY + 1) groups one a cycle,
  // and the chunk end reaches the rate buffer a cycle later, with at most three lines still to
  // write. The release comes two cycles after that, so the packer's first read follows them.
  localparam int unsigned RUN_GROUPS = SSM_DELAY + 1;
  localparam int unsigned RELEASE_LAG = 3;  // cycles from the run's last step to the release
  localparam int unsigned TIME_W = GROUP_IDX_W;
  localparam int unsigned RELEASE_DEPTH = 2;

  logic [1:0][TIME_W-1:0] deadline_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deadline_q <= '0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        deadline_q[bank] <= TIME_W'(RELEASE_LAG) + ((cfg_bank[bank].groups > GROUP_IDX_W'(RUN_GROUPS)) ?
            TIME_W'(RUN_GROUPS) : TIME_W'(cfg_bank[bank].groups));
      end
    end
  end

  // Release times wait in a small queue, the next one at its head.
  logic [                 TIME_W-1:0] now;
  logic [                 TIME_W-1:0] release_head;
  logic                               release_empty;
  logic                               release_full;
  logic [$clog2(RELEASE_DEPTH+1)-1:0] release_count;
  logic                               release_push;

  // A line shorter than the frame-start check allows could fill the queue, and its oldest release
  // then goes at once rather than being lost.
  assign release_push = elem_valid && elem_line_last;
  assign chunk_release = !release_empty && ((release_head == now) || (release_push && release_full));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now <= '0;
    else now <= now + 1'b1;
  end

  hsr_fifo #(
      .WIDTH(TIME_W),
      .DEPTH(RELEASE_DEPTH)
  ) u_release_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (release_push),
      .push_data(now + deadline_q[elem_parity]),
      .full     (release_full),
      .pop      (chunk_release),
      .pop_data (release_head),
      .empty    (release_empty),
      .count    (release_count)
  );

  logic unused_fifo;
  assign unused_fifo = fifo_full | (|fifo_count) | (|release_count);

endmodule
