// Word queue of the decoder front: receive-buffer beats in, 48-bit mux words of the chunk out.
module hsr_dec_wordq
  import hsr_pkg::*;
#(
    parameter int unsigned WORDS_OUT = 6
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   restart,          // chunk released, drop all
    input  logic                                   flush,            // frame abort, drop all
    // receive buffer
    input  logic                                   beat_avail,
    input  logic                                   next_beat_avail,
    output logic                                   beat_req,         // with restart: next chunk
    output logic                                   beat_fetch,       // RAM read of the head chunk
    input  logic                                   beat_valid,
    input  logic [CHUNK_BUS_W-1:0]                 beat_data,
    // words, next one in words[0]
    output logic [  WORDS_OUT-1:0][MUX_WORD_W-1:0] words,
    output logic [            4:0]                 words_avail,
    input  logic                                   pop,
    input  logic [            2:0]                 pop_count
);

  // Three beats hold exactly sixteen words, so beats land in one of three
  // fixed slots and words are read from one of sixteen fixed slots.
  localparam int unsigned RING_BEATS = 3;
  localparam int unsigned RING_WORDS = 16;
  localparam int unsigned RING_W = RING_BEATS * CHUNK_BUS_W;
  localparam int unsigned HALF_W = 16;
  localparam int unsigned BEAT_HALVES = CHUNK_BUS_W / HALF_W;
  localparam int unsigned WORD_HALVES = MUX_WORD_W / HALF_W;
  localparam int unsigned RING_HALVES = RING_W / HALF_W;

  logic [     RING_W-1:0]                 ring;  // first bit of the ring at the top
  logic [            1:0]                 write_slot;
  logic [            3:0]                 read_word;
  logic [            5:0]                 occupancy;  // halfwords reserved or held
  logic [CHUNK_BUS_W-1:0]                 beat_ordered;
  logic [            2:0]                 beat_words;
  logic [ RING_WORDS-1:0][MUX_WORD_W-1:0] ring_words;
  logic [            5:0]                 pop_halves;

  // BEAT ORDER
  // Chunk bits run from byte lane 0 upwards, most significant bit of each
  // byte first, so a byte swap puts the first bit at the top.
  always_comb begin
    for (int lane = 0; lane < CHUNK_KEEP_W; lane++) begin
      beat_ordered[8*(CHUNK_KEEP_W-1-lane)+:8] = beat_data[8*lane+:8];
    end
  end

  // FETCH
  // A restart drops the words of the released chunk and asks for the first beat of the next
  // one in the same cycle. The beat that arrives in that cycle belongs to the released chunk.
  // The RAM read is asked for without the restart, because the next chunk's first beat comes
  // from the receive buffer's prefetch register, and a read of the released chunk is dropped.
  assign beat_fetch = !flush && beat_avail && (occupancy <= 6'(RING_HALVES - BEAT_HALVES));
  assign beat_req   = restart ? (!flush && next_beat_avail) : beat_fetch;

  assign beat_words = (write_slot == 2'd2) ? 3'd6 : 3'd5;
  assign pop_halves = pop ? 6'(pop_count) * 6'(WORD_HALVES) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_slot  <= '0;
      read_word   <= '0;
      occupancy   <= '0;
      words_avail <= '0;
    end else if (restart || flush) begin
      write_slot  <= '0;
      read_word   <= '0;
      occupancy   <= beat_req ? 6'(BEAT_HALVES) : 6'd0;
      words_avail <= '0;
    end else begin
      occupancy <= occupancy + (beat_req ? 6'(BEAT_HALVES) : 6'd0) - pop_halves;
      if (beat_valid) begin
        write_slot <= (write_slot == 2'd2) ? 2'd0 : write_slot + 1'b1;
      end
      words_avail <= words_avail + (beat_valid ? 5'(beat_words) : 5'd0) - (pop ? 5'(pop_count) : 5'd0);
      if (pop) begin
        read_word <= read_word + 4'(pop_count);
      end
    end
  end

  // RING
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < RING_BEATS; slot++) begin
      if (beat_valid && !restart && !flush && write_slot == 2'(slot)) begin
        ring[RING_W-1-slot*CHUNK_BUS_W-:CHUNK_BUS_W] <= beat_ordered;
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < RING_WORDS; slot++) begin
      ring_words[slot] = ring[RING_W-1-slot*MUX_WORD_W-:MUX_WORD_W];
    end
    for (int index = 0; index < WORDS_OUT; index++) begin
      words[index] = ring_words[4'(read_word+4'(index))];
    end
  end

endmodule
