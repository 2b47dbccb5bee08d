// Assertions of the rate buffer.
module hsr_enc_ratebuf_chk
  import hsr_pkg::*;
#(
    parameter int unsigned LINES      = 256,
    parameter int unsigned DESC_DEPTH = 2
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [            2:0] word_count,
    input logic                   chunk_start,
    input logic                   chunk_end,
    input logic [            3:0] pos,
    input logic [            9:0] chunk_words,
    input logic [            7:0] chunk_lines,
    input logic [            1:0] lines_out,
    input logic [LINE_BITS_W-1:0] budget_q,
    input logic [            2:0] queue_base,
    input logic [            8:0] lines_used,
    input logic [            1:0] desc_count,
    input logic                   chunk_valid,
    input logic                   beat_req,
    input logic                   beat_gnt,
    input logic                   ram_read,
    input logic [            2:0] queue_count,
    input logic                   word_ready,
    input logic                   chunk_release,
    input logic                   desc_push,
    input logic [            2:0] released
);

  logic [31:0] words_at_end;
  logic [31:0] lines_at_end;

  assign words_at_end = 32'(chunk_words) + 32'(word_count);
  assign lines_at_end = 32'(chunk_lines) + 32'(lines_out);

  // CHUNKS
  chunk_starts_on_new_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chunk_start |-> (pos == 0) && (chunk_words == 0) && (chunk_lines == 0));

  // The words of a line never exceed B(L), so the zero padding is never negative.
  words_fit_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chunk_end |-> MUX_WORD_W * words_at_end <= 32'(budget_q));

  data_lines_match_words :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chunk_end |-> lines_at_end == (MUX_WORD_W * words_at_end + CHUNK_BUS_W - 1) / CHUNK_BUS_W);

  chunk_end_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_end |-> 32'(desc_count) < DESC_DEPTH);

  // OCCUPANCY
  write_queue_fits :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_base) + 32'(lines_out) <= 4);

  ram_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(lines_used) <= LINES);

  // A line is read only after it has left the write queue for the RAM.
  read_written_line :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> 32'(lines_used) > 32'(queue_count));

  at_most_two_chunks :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(desc_count) <= DESC_DEPTH);

  // RELEASE
  // At its deadline a chunk is complete, with its descriptor pushed and at most two lines still
  // queued, so the packer's first read two cycles later finds them written. This holds unless
  // the buffer has held the model back since the last release.
  logic held_since_release;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_since_release <= 1'b0;
    else if (chunk_release) held_since_release <= !word_ready;
    else if (!word_ready) held_since_release <= 1'b1;
  end

  complete_at_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (chunk_release && !held_since_release)
                   |-> (32'(desc_count) + 32'(desc_push) > 32'(released)) && (queue_count <= 2));

  // Lines arrive at under one a cycle over any run of groups, so a chunk end leaves at most three
  // lines queued.
  lines_queued_at_chunk_end :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (chunk_end && !held_since_release) |-> 32'(queue_base) + 32'(lines_out) <= 3);

  releases_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(released) <= DESC_DEPTH + 2);

  valid_only_released :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_valid |-> released != 0);

  // PACKER PORT
  grant_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) beat_gnt |-> beat_req && chunk_valid);

endmodule

bind hsr_enc_ratebuf hsr_enc_ratebuf_chk #(
    .LINES     (LINES),
    .DESC_DEPTH(DESC_DEPTH)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .word_count   (word_count),
    .chunk_start  (chunk_start),
    .chunk_end    (chunk_end),
    .pos          (4'(pos)),
    .chunk_words  (10'(chunk_words)),
    .chunk_lines  (8'(chunk_lines)),
    .lines_out    (lines_out),
    .budget_q     (budget_q),
    .queue_base   (queue_base),
    .lines_used   (9'(lines_used)),
    .desc_count   (2'(desc_count)),
    .chunk_valid  (chunk_valid),
    .beat_req     (beat_req),
    .beat_gnt     (beat_gnt),
    .ram_read     (ram_read),
    .queue_count  (queue_count),
    .word_ready   (word_ready),
    .chunk_release(chunk_release),
    .desc_push    (desc_push),
    .released     (3'(released))
);
