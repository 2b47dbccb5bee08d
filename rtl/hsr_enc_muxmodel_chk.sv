// Assertions of the mux-word model.
module hsr_enc_muxmodel_chk
  import hsr_pkg::*;
#(
    parameter int unsigned LEN_DEPTH   = 128,
    parameter int unsigned STALL_LEVEL = SSM_DELAY + 3
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      elem_valid,
    input logic [NUM_SUBSTREAMS-1:0][ELEM_LEN_W-1:0] elem_len,
    input logic                                      fifo_full,
    input logic [              31:0]                 group_count,
    input logic [              31:0]                 last_count,
    input logic                                      cur_valid,
    input logic                                      cur_line_last,
    input logic [NUM_SUBSTREAMS-1:0][ELEM_LEN_W-1:0] cur_len,
    input logic [NUM_SUBSTREAMS-1:0][ELEM_LEN_W-1:0] lmax,
    input logic                                      step_allowed,
    input logic                                      advance,
    input logic                                      step_done,
    input logic [NUM_SUBSTREAMS-1:0][           1:0] pops,
    input logic [               2:0]                 word_count,
    input logic                                      chunk_start,
    input logic                                      chunk_end,
    input logic                                      word_ready,
    input logic                                      release_push,
    input logic                                      release_full
);

  // LENGTH FIFO
  length_fifo_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) elem_valid |-> !fifo_full);

  groups_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) group_count <= LEN_DEPTH + 1);

  // The stall holds the queue within one group of its level, the one in the substream coders
  // when the stall is raised. The balance FIFO proof takes this bound as its environment.
  groups_within_stall :
  assert property (@(posedge clk) disable iff (!rst_n) group_count <= STALL_LEVEL + 1);

  line_ends_counted :
  assert property (@(posedge clk) disable iff (!rst_n) last_count <= group_count);

  step_on_valid_group :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> cur_valid);

  // An element longer than Lmax would take the fill below zero.
  element_within_lmax :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cur_valid |-> (cur_len[0] <= lmax[0]) && (cur_len[1] <= lmax[1])
                                 && (cur_len[2] <= lmax[2]))
  else
    $error(
        "hsr_enc_muxmodel: element lengths %0d %0d %0d above Lmax %0d %0d %0d",
        cur_len[0],
        cur_len[1],
        cur_len[2],
        lmax[0],
        lmax[1],
        lmax[2]
    );

  // RELEASE DEADLINE
  // A line end finds at most SSM_DELAY groups ahead of its last one, so the run that the deadline
  // covers is never longer, unless the rate buffer held the model in that line. Both properties
  // need lines of the width that the frame-start check allows.
  localparam int unsigned MIN_GROUPS = MIN_SLICE_WIDTH / 3;

  logic        held_in_line;
  logic [31:0] line_groups;
  logic [ 1:0] short_lines;  // the last two lines, shorter than the check allows

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_in_line <= 1'b0;
      line_groups  <= '0;
      short_lines  <= '0;
    end else begin
      if (step_done && cur_line_last) held_in_line <= 1'b0;
      else if (cur_valid && !word_ready) held_in_line <= 1'b1;
      if (release_push) begin
        line_groups <= '0;
        short_lines <= {short_lines[0], line_groups + 1 < MIN_GROUPS};
      end else if (elem_valid) begin
        line_groups <= line_groups + 1;
      end
    end
  end

  release_queue_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (release_push && short_lines == '0 && line_groups + 1 >= MIN_GROUPS) |-> !release_full);

  run_within_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (release_push && !held_in_line && short_lines == '0 && line_groups + 1 >= MIN_GROUPS)
                   |-> (group_count <= SSM_DELAY) && (last_count == 0));

  chunk_marks_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(chunk_start && chunk_end));

  words_at_most_six :
  assert property (@(posedge clk) disable iff (!rst_n) word_count <= 6);

  // WORDS EXIST IN MID-LINE
  // Bits pushed into each balance FIFO are counted against the words the model
  // has requested for its line. Before the coders finish that line, every word
  // the model is allowed to request must already be whole, whether or not the
  // balance FIFO has it ready yet.
  logic [NUM_SUBSTREAMS-1:0][31:0] pushed_bits;
  logic [NUM_SUBSTREAMS-1:0][31:0] consumed_bits;
  logic [NUM_SUBSTREAMS-1:0][31:0] line_base;
  logic [NUM_SUBSTREAMS-1:0][31:0] line_words;
  logic                            mid_line_short;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_bits   <= '0;
      consumed_bits <= '0;
      line_base     <= '0;
      line_words    <= '0;
    end else begin
      for (int s = 0; s < NUM_SUBSTREAMS; s++) begin
        if (elem_valid) pushed_bits[s] <= pushed_bits[s] + 32'(elem_len[s]);
        if (step_done) begin
          consumed_bits[s] <= consumed_bits[s] + 32'(cur_len[s]);
          if (cur_line_last) line_base[s] <= consumed_bits[s] + 32'(cur_len[s]);
        end
        if (step_done && cur_line_last) line_words[s] <= '0;
        else if (advance) line_words[s] <= line_words[s] + 32'(pops[s]);
      end
    end
  end

  always_comb begin
    mid_line_short = 1'b0;
    for (int s = 0; s < NUM_SUBSTREAMS; s++) begin
      if (MUX_WORD_W * (line_words[s] + 32'(pops[s])) > pushed_bits[s] - line_base[s]) begin
        mid_line_short = 1'b1;
      end
    end
  end

  words_whole_in_mid_line :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (step_allowed && (last_count == 0)) |-> !mid_line_short);

endmodule

bind hsr_enc_muxmodel hsr_enc_muxmodel_chk #(
    .LEN_DEPTH  (LEN_DEPTH),
    .STALL_LEVEL(STALL_LEVEL)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .elem_valid   (elem_valid),
    .elem_len     (elem_len),
    .fifo_full    (fifo_full),
    .group_count  (32'(group_count)),
    .last_count   (32'(last_count)),
    .cur_valid    (cur_valid),
    .cur_line_last(cur.line_last),
    .cur_len      (cur.len),
    .lmax         (lmax),
    .step_allowed (step_allowed),
    .advance      (advance),
    .step_done    (step_done),
    .pops         (pops),
    .word_count   (word_count),
    .chunk_start  (chunk_start),
    .chunk_end    (chunk_end),
    .word_ready   (word_ready),
    .release_push (release_push),
    .release_full (release_full)
);
