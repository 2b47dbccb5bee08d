// Miter of M15: the word queue with busy reset to 1 against the original.
module hsr_dec_wordq_miter
  import hsr_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   clear,
    input logic                   fetch_en,
    input logic                   beat_avail,
    input logic                   beat_valid,
    input logic [CHUNK_BUS_W-1:0] beat_data,
    input logic                   pop,
    input logic [            2:0] pop_count
);

  // RESET
  logic fv_first = 1'b1;

  always_ff @(posedge clk) fv_first <= 1'b0;

  // Both copies start from the same state, so the ring, which has no reset, starts equal.
  always_comb begin
    if (fv_first) assume (!rst_n && u_original.ring == u_mutant.ring);
  end

  // COPIES
  logic [1:0]                      beat_req;
  logic [1:0][5:0][MUX_WORD_W-1:0] words;
  logic [1:0][4:0]                 words_avail;
  logic [1:0]                      busy;

  hsr_dec_wordq u_original (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .fetch_en   (fetch_en),
      .beat_avail (beat_avail),
      .beat_req   (beat_req[0]),
      .beat_valid (beat_valid),
      .beat_data  (beat_data),
      .words      (words[0]),
      .words_avail(words_avail[0]),
      .pop        (pop),
      .pop_count  (pop_count),
      .busy       (busy[0])
  );

  hsr_dec_wordq_mutant u_mutant (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .fetch_en   (fetch_en),
      .beat_avail (beat_avail),
      .beat_req   (beat_req[1]),
      .beat_valid (beat_valid),
      .beat_data  (beat_data),
      .words      (words[1]),
      .words_avail(words_avail[1]),
      .pop        (pop),
      .pop_count  (pop_count),
      .busy       (busy[1])
  );

  // A clock edge out of reset loads busy from beat_req in both copies.
  logic settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= 1'b0;
    else settled <= 1'b1;
  end

  // PROPERTIES
  same_outputs_a :
  assert property (@(posedge clk) fv_first || (beat_req[0] == beat_req[1] &&
      words[0] == words[1] && words_avail[0] == words_avail[1]));

  same_busy_a :
  assert property (@(posedge clk) !settled || busy[0] == busy[1]);

  same_state_a :
  assert property (@(posedge clk) fv_first || (u_original.write_slot == u_mutant.write_slot &&
      u_original.read_word == u_mutant.read_word && u_original.occupancy == u_mutant.occupancy &&
      u_original.words_avail == u_mutant.words_avail && u_original.ring == u_mutant.ring));

endmodule
