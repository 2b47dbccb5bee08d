// Assertions of the decoder receive buffer, bound to every hsr_dec_rxbuf.
module hsr_dec_rxbuf_chk
  import hsr_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          wr_valid,
    input logic                          wr_ready,
    input logic        [CHUNK_BUS_W-1:0] wr_data,
    input logic                          wr_chunk_first,
    input logic                          beat_req,
    input logic                          beat_fetch,
    input logic                          beat_avail,
    input logic                          next_beat_avail,
    input logic                          chunk_done,
    input logic                          chunk_valid,
    input logic signed [            9:0] held,
    input logic                          buffer_full,
    input logic                          desc_full,
    input logic                          desc_push,
    input logic        [            2:0] desc_count,
    input logic                          wq_full,
    input logic        [            1:0] bank_read,
    input logic        [            1:0] bank_write,
    input logic        [            1:0] bank_prefetch,
    input logic        [            9:0] head_end,
    input logic        [            9:0] head_base,
    input logic        [            7:0] head_beats,
    input logic                          chunk_complete,
    input logic                          flush,
    input logic                          wq_count_match,
    input logic signed [            9:0] read_lag,
    input logic                          prefetch_issue,
    input logic                          prefetch_at_next,
    input logic signed [            9:0] prefetch_lag,
    input logic                          head_match,
    input logic        [            1:0] desc_rd_index,
    input logic        [            1:0] desc_wr_index,
    input logic        [            9:0] read_ptr,
    input logic        [            9:0] release_ptr,
    input logic                          pad_valid_s1,
    input logic        [            1:0] pad_index_s1,
    input logic                          pad_valid_s2,
    input logic        [            1:0] pad_index_s2,
    input logic                          wr_crc_en,
    input logic        [LINE_BITS_W-1:0] wr_line_bits,
    input logic        [LINE_BITS_W-1:0] wr_beat_start,
    input logic        [            8:0] wr_beat_valid,
    input logic                          pad_write,
    input logic        [LINE_BITS_W-1:0] pad_last_new,
    input logic        [LINE_BITS_W-1:0] pad_end_s2,
    input logic                          flush_parity,
    input logic                          drop_tail,
    input logic        [            3:0] desc_parity,
    input logic        [            3:0] desc_frame_first,
    input logic                          tail_held,
    input logic                          tail_parity,
    input logic        [            1:0] tail_index,
    input logic signed [            9:0] tail_written,      // beats written from the tail's base
    input logic                          tail_base_match
);

  // The reset is asynchronous in the design and only disables the properties here.
  /* verilator lint_off SYNCASYNCNET */

  // WRITE SIDE
  wr_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_data
  ) && $stable(
      wr_chunk_first
  ));

  // Ready is low only for a full buffer: 256 beats held, or a chunk's first beat while four
  // chunks are held. A read of the front never takes a write's place, because the write queue
  // drains two beats in a cycle without a read and one beside a read.
  ready_only_when_full_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !wr_ready |-> buffer_full || (wr_chunk_first && desc_full));

  wq_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) !wq_full);

  desc_push_a :
  assert property (@(posedge clk) disable iff (!rst_n) desc_push |-> !desc_full);

  desc_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) desc_count <= 3'd4);

  // READ SIDE
  // A read in the release cycle of a chunk is the first beat of the next chunk.
  beat_req_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_req |-> (chunk_done ? next_beat_avail : beat_avail && chunk_valid));

  chunk_done_a :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_done |-> chunk_valid);

  // RAM BANKS
  // One access of each bank in a cycle, and the read never waits.
  bank_access_a :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_read & bank_write) == 2'b00);

  bank_read_a :
  assert property (@(posedge clk) disable iff (!rst_n) beat_fetch |-> $onehot(bank_read));

  // Outside a release the front's beat is the RAM read.
  beat_fetch_a :
  assert property (@(posedge clk) disable iff (!rst_n) beat_req && !chunk_done |-> beat_fetch);

  // The prefetch of the next chunk's first beat takes only a bank that is idle.
  bank_prefetch_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bank_prefetch & (bank_read | bank_write)) == 2'b00 && bank_prefetch != 2'b11);

  // The registered end of the head chunk matches its descriptor.
  head_end_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      chunk_valid |-> head_end == head_base + 10'(head_beats));

  // The RAM never holds more beats than it has slots.
  held_a :
  assert property (@(posedge clk) disable iff (!rst_n) held <= 10'sd256);

  wq_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) wq_count_match);

  // A RAM read, of the head or ahead for the next chunk, finds a beat that was written and not
  // yet written over.
  read_written_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_fetch |-> read_lag > 10'sd0 && read_lag <= 10'sd256);

  prefetch_written_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      prefetch_issue && !flush |-> prefetch_at_next && prefetch_lag > 10'sd0 &&
                                   prefetch_lag <= 10'sd256);

  // The head descriptor in flops is the entry that the read index points at.
  head_copy_a :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_valid |-> head_match);

  // Layout facts that the buffer's proof carries through induction. The descriptors form a ring
  // from the read index, and the head is read from where the front last released.
  desc_ring_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_wr_index == desc_rd_index + desc_count[1:0]);

  read_at_release_a :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_valid |-> read_ptr == release_ptr);

  read_in_head_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      chunk_valid |-> signed'(read_ptr - head_base) >= 10'sd0 &&
                      signed'(head_end - read_ptr) >= 10'sd0);

  // PADDING SEARCH
  // The last one bit of a chunk is recorded before the chunk counts as complete.
  pad_before_complete_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      chunk_complete |-> !(pad_valid_s1 && pad_index_s1 == desc_rd_index) &&
                         !(pad_valid_s2 && pad_index_s2 == desc_rd_index));

  // With the CRC on, the search covers the chunk's bits below B(L) - 32 and no field bit.
  crc_budget_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && wr_chunk_first && wr_crc_en |-> wr_line_bits > LINE_BITS_W'(CRC_W));

  pad_search_end_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && wr_ready |-> wr_beat_valid <= 9'd256 &&
      (17'(wr_beat_start) + 17'(wr_beat_valid) <=
       17'(wr_line_bits) - (wr_crc_en ? 17'(CRC_W) : 17'd0) || wr_beat_valid == '0));

  pad_last_end_a :
  assert property (@(posedge clk) disable iff (!rst_n) pad_write |-> pad_last_new < pad_end_s2);

  // FRAME ABORT
  // Chunks of each parity held, counted from the head.
  function automatic logic [2:0] held_of(input logic [3:0] parity, input logic [1:0] head,
                                         input logic [2:0] count, input logic want);
    logic [2:0] total = '0;
    for (int i = 0; i < 4; i++) begin
      if (3'(2'(i - head)) < count && parity[i] == want) total = total + 1'b1;
    end
    return total;
  endfunction

  // The first chunk of the newest frame is held where it was recorded.
  tail_record_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tail_held |-> 3'(2'(tail_index - desc_rd_index)) < desc_count && desc_frame_first[tail_index] &&
                    desc_parity[tail_index] == tail_parity && tail_base_match);

  // The older chunks that an abort keeps have all their beats written.
  abort_tail_written_a :
  assert property (@(posedge clk) disable iff (!rst_n) drop_tail |-> tail_written >= 10'sd0);

  // An abort drops every chunk of the abandoned frame and keeps every other one, less the one
  // the front releases in the same cycle.
  logic [2:0] kept_count;  // chunks an abort in this cycle keeps

  always_comb begin
    kept_count = held_of(desc_parity, desc_rd_index, desc_count, !flush_parity);
    if (chunk_done && desc_parity[desc_rd_index] != flush_parity) kept_count = kept_count - 1'b1;
  end

  abort_drops_frame_a :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> held_of(
      desc_parity, desc_rd_index, desc_count, $past(flush_parity)
  ) == '0);

  abort_keeps_older_a :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> desc_count == $past(kept_count));

endmodule

bind hsr_dec_rxbuf hsr_dec_rxbuf_chk u_hsr_dec_rxbuf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .wr_data(wr_data),
    .wr_chunk_first(wr_chunk_first),
    .beat_req(beat_req),
    .beat_fetch(beat_fetch),
    .beat_avail(beat_avail),
    .next_beat_avail(next_beat_avail),
    .chunk_done(chunk_done),
    .chunk_valid(chunk_valid),
    .held(held),
    .buffer_full(buffer_full),
    .desc_full(desc_full),
    .desc_push(desc_push),
    .desc_count(desc_count),
    .wq_full(wq_full),
    .bank_read(bank_read),
    .bank_write(bank_write),
    .bank_prefetch(bank_prefetch),
    .head_end(head_end),
    .head_base(desc_head.base),
    .head_beats(head_beats),
    .chunk_complete(chunk_complete),
    .flush(flush),
    .wq_count_match(10'(wq_count) == alloc_ptr - write_ptr),
    .read_lag(signed'(write_ptr - read_ptr)),
    .prefetch_issue(prefetch_issue),
    .prefetch_at_next({prefetch_addr, prefetch_bank} == next_base[7:0]),
    .prefetch_lag(signed'(write_ptr - next_base)),
    .head_match(desc_head == desc_entry[desc_rd_index]),
    .desc_rd_index(desc_rd_index),
    .desc_wr_index(desc_wr_index),
    .read_ptr(read_ptr),
    .release_ptr(release_ptr),
    .pad_valid_s1(pad_valid_s1),
    .pad_index_s1(pad_index_s1),
    .pad_valid_s2(pad_valid_s2),
    .pad_index_s2(pad_index_s2),
    .wr_crc_en(cfg_bank[wr_parity].crc_en),
    .wr_line_bits(wr_line_bits),
    .wr_beat_start(wr_beat_start),
    .wr_beat_valid(wr_beat_valid),
    .pad_write(pad_write),
    .pad_last_new(pad_last_new),
    .pad_end_s2      (cfg_bank[desc_entry[pad_index_s2].parity].crc_en ?
                      desc_entry[pad_index_s2].line_bits - LINE_BITS_W'(CRC_W) :
                      desc_entry[pad_index_s2].line_bits),
    .flush_parity(flush_parity),
    .drop_tail(drop_tail),
    .desc_parity({
      desc_entry[3].parity, desc_entry[2].parity, desc_entry[1].parity, desc_entry[0].parity
    }),
    .desc_frame_first({
      desc_entry[3].frame_first,
      desc_entry[2].frame_first,
      desc_entry[1].frame_first,
      desc_entry[0].frame_first
    }),
    .tail_held(tail_held),
    .tail_parity(tail_parity),
    .tail_index(tail_index),
    .tail_written(signed'(write_ptr - tail_base)),
    .tail_base_match(desc_entry[tail_index].base == tail_base)
);
