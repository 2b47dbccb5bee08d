// Receive buffer of one decoder engine: chunk beats from the demultiplexer, read in order by the front.
module hsr_dec_rxbuf
  import hsr_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  hsr_cfg_t                   cfg_bank         [2],
    input  logic                       flush,                 // frame abort
    input  logic                       flush_parity,          // frame to drop
    // from the chunk demultiplexer
    input  logic                       wr_valid,
    output logic                       wr_ready,
    input  logic     [CHUNK_BUS_W-1:0] wr_data,
    input  logic                       wr_chunk_first,
    input  logic     [LINE_BITS_W-1:0] wr_line_bits,
    input  logic                       wr_row_first,
    input  logic                       wr_frame_first,
    input  logic                       wr_parity,
    input  logic                       wr_damaged,            // framing error of the beat before
    // head chunk, to the front
    output logic                       chunk_valid,
    output logic     [LINE_BITS_W-1:0] chunk_end_bits,        // B(L), less the CRC field
    output logic                       chunk_row_first,
    output logic                       chunk_frame_first,
    output logic                       chunk_parity,
    output logic                       chunk_parity_q,        // chunk_parity a cycle later
    output logic                       chunk_start_ok,        // head chunk meets its start rule
    output logic                       chunk_complete,        // every bit of the chunk arrived
    output logic                       chunk_pad_any,         // a one bit below B(L) in the chunk
    output logic     [LINE_BITS_W-1:0] chunk_pad_last,        // last such bit, once all arrived
    output logic                       chunk_damaged,         // tlast or tkeep against B(L)
    output logic                       chunk_drop,            // the abort drops the head chunk
    input  logic                       chunk_done,            // front has finished the chunk
    // beats of the head chunk, in order
    output logic                       beat_avail,
    output logic                       next_beat_avail,       // first beat of the next chunk
    input  logic                       beat_req,              // with chunk_done: next chunk
    input  logic                       beat_fetch,            // RAM read of a beat of the head
    output logic                       beat_valid,            // one cycle after beat_req
    output logic     [CHUNK_BUS_W-1:0] beat_data
);

  localparam int unsigned DEPTH_BEATS = 256;
  localparam int unsigned BANK_DEPTH = DEPTH_BEATS / 2;
  localparam int unsigned ADDR_W = $clog2(DEPTH_BEATS);
  localparam int unsigned PTR_W = ADDR_W + 2;  // signed distances up to twice the depth
  localparam int unsigned WQ_DEPTH = 4;
  localparam int unsigned WQ_IDX_W = $clog2(WQ_DEPTH);
  localparam int unsigned DESC_DEPTH = 4;
  localparam int unsigned DESC_IDX_W = $clog2(DESC_DEPTH);
  localparam int unsigned BEAT_CNT_W = 8;
  localparam int unsigned START_W = FULL_W + 3;

  typedef struct packed {
    logic [PTR_W-1:0]       base;
    logic [LINE_BITS_W-1:0] line_bits;
    logic                   row_first;
    logic                   frame_first;
    logic                   parity;
    logic                   pad_any;
    logic [LINE_BITS_W-1:0] pad_last;
    logic                   damaged;
  } chunk_desc_t;

  // WRITE QUEUE AND DESCRIPTORS
  logic [CHUNK_BUS_W-1:0] wq_data[WQ_DEPTH];
  logic [DESC_IDX_W-1:0] desc_wr_index;
  logic [DESC_IDX_W-1:0] desc_rd_index;
  logic [DESC_IDX_W:0] desc_count;
  chunk_desc_t desc_entry[DESC_DEPTH];
  chunk_desc_t desc_head;  // flop copy of desc_entry[desc_rd_index]
  logic [DESC_IDX_W-1:0] damaged_index;  // newest descriptor
  chunk_desc_t desc_new;
  chunk_desc_t head_next;
  logic [DESC_IDX_W-1:0] head_index_next;
  logic [PTR_W-1:0] next_base;
  logic [LINE_BITS_W-1:0] next_line_bits;
  logic desc_full;
  logic next_valid;
  logic accept;
  logic wq_full;
  logic desc_push;
  logic desc_write;
  logic wq_write;

  // POINTERS
  logic [PTR_W-1:0] alloc_ptr;  // beats accepted
  logic [PTR_W-1:0] write_ptr;  // beats written to the RAM
  logic [PTR_W-1:0] release_ptr;  // beats read or skipped by the front
  logic [PTR_W-1:0] read_ptr;  // next beat of the head chunk to read
  logic [PTR_W-1:0] head_end;  // first beat behind the head chunk
  logic head_load;  // a chunk enters an empty buffer
  logic [BEAT_CNT_W-1:0] wr_beats;
  logic signed [PTR_W-1:0] held;  // beats accepted and not released
  logic [WQ_IDX_W:0] wq_count;  // beats accepted and not written, alloc_ptr - write_ptr
  logic signed [PTR_W-1:0] arrived;
  logic signed [PTR_W-1:0] next_arrived;
  logic [BEAT_CNT_W-1:0] head_beats;
  logic [BEAT_CNT_W-1:0] next_beats;
  logic buffer_full;

  // RAM PORTS
  logic [ADDR_W-1:0] read_addr;
  logic write_first;
  logic write_second;
  logic [1:0] bank_read;
  logic [1:0] bank_prefetch;
  logic [1:0] bank_write;
  logic [1:0] bank_en;
  logic [ADDR_W-2:0] bank_addr[2];
  logic [CHUNK_BUS_W-1:0] bank_wdata[2];
  logic [CHUNK_BUS_W-1:0] bank_rdata[2];
  logic read_bank_q;

  // PREFETCH
  logic prefetch_want;  // next chunk's first beat written, a cycle ago
  logic prefetch_bank;
  logic [ADDR_W-2:0] prefetch_addr;
  logic prefetch_issue;
  logic prefetch_pending;  // read issued in the last cycle
  logic prefetch_valid;
  logic [CHUNK_BUS_W-1:0] prefetch_data;
  logic beat_from_prefetch;

  // FRAME ABORT
  // The abandoned frame is the newest one in the buffer, so its chunks are the last ones held.
  // If the head chunk is one of them, or no chunk is held, the buffer is emptied as at reset,
  // which also drops the rest of a chunk that the front released before it had arrived.
  // Otherwise the chunks from the frame's first one on are dropped and the older ones stay.
  // Their beats were all
  // written several cycles before the abort, because the abort waits for the demux's input
  // FIFO to empty behind the new frame's first beats.
  logic tail_held;  // first chunk of the newest frame, not yet released
  logic tail_parity;
  logic [DESC_IDX_W-1:0] tail_index;
  logic [PTR_W-1:0] tail_base;
  logic drop_all;
  logic drop_tail;
  logic drop_next;  // the chunk behind the head is dropped
  logic drop_any;
  logic [DESC_IDX_W-1:0] tail_kept;  // chunks kept by drop_tail, this cycle's release included

  // INPUT
  // The write queue drains two beats in a cycle without a read and one beside a read, so it
  // does not fill while the buffer has room. Its term in the ready only guards the data.
  assign held = signed'(alloc_ptr - release_ptr);
  assign buffer_full = (held >= signed'(PTR_W'(DEPTH_BEATS)));
  assign wq_full = wq_count[WQ_IDX_W];
  assign wr_ready = !buffer_full && !wq_full && !(wr_chunk_first && desc_full);
  assign accept = wr_valid && wr_ready && !flush;
  assign desc_push = accept && wr_chunk_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_count <= '0;
    end else if (drop_any) begin
      wq_count <= '0;
    end else begin
      wq_count <= wq_count + (WQ_IDX_W + 1)'(accept) - (WQ_IDX_W + 1)'(write_first) -
          (WQ_IDX_W + 1)'(write_second);
    end
  end

  // The queue slot and the descriptor behind the last one are free whenever the queue and the
  // descriptors are not full, so the data is written without waiting for the ready. A beat that
  // is not accepted is written again in the next cycle. This keeps the wide enables off the
  // ready, which comes late from the link.
  assign wq_write   = wr_valid && !wq_full;
  assign desc_write = wr_valid && wr_chunk_first && !desc_full && !flush;

  always_ff @(posedge clk) begin
    if (wq_write) begin
      wq_data[alloc_ptr[WQ_IDX_W-1:0]] <= wr_data;
    end
  end

  // LAST ONE BIT
  // The position of the last one bit below B(L) is kept with each chunk as its beats are
  // accepted, so the front can check the padding behind its last word without reading it. The
  // search takes the two cycles after the accept: each byte lane is masked to its bits below B(L)
  // and reduced to a flag and the last bit within the lane, then the last lane with a one bit is
  // picked. The result is written with the edge that makes the beat count as arrived at the
  // earliest, and the front reads it only once the chunk is complete, a cycle later.
  localparam int unsigned LANES = CHUNK_BUS_W / 8;

  logic [ BEAT_CNT_W-1:0]      wr_beat_count;  // beats of the chunk in reception, accepted so far
  logic [ BEAT_CNT_W-1:0]      wr_beat_index;
  logic [LINE_BITS_W-1:0]      wr_beat_start;
  logic [            8:0]      wr_beat_valid;  // bits of the beat below B(L)
  logic                        pad_valid_s1;
  logic [ DESC_IDX_W-1:0]      pad_index_s1;
  logic [LINE_BITS_W-1:0]      pad_start_s1;
  logic [            8:0]      pad_bits_s1;
  logic [CHUNK_BUS_W-1:0]      pad_data_s1;
  logic [      LANES-1:0][7:0] pad_lane_bits;  // in chunk order
  logic [      LANES-1:0]      pad_lane_any;
  logic [      LANES-1:0][2:0] pad_lane_last;
  logic                        pad_valid_s2;
  logic [ DESC_IDX_W-1:0]      pad_index_s2;
  logic [LINE_BITS_W-1:0]      pad_start_s2;
  logic [      LANES-1:0]      pad_lane_any_s2;
  logic [      LANES-1:0][2:0] pad_lane_last_s2;
  logic                        pad_one_any;
  logic                        pad_write;
  logic [LINE_BITS_W-1:0]      pad_last_new;
  logic [            7:0]      pad_one_last;

  // With the CRC on, the field is neither padding nor data, so the search stops at B(L) - 32 and
  // a beat can hold none of the searched bits.
  logic [LINE_BITS_W-1:0]      wr_end_bits;

  assign wr_end_bits = cfg_bank[wr_parity].crc_en ? wr_line_bits - LINE_BITS_W'(CRC_W) :
      wr_line_bits;
  assign wr_beat_index = wr_chunk_first ? '0 : wr_beat_count;
  assign wr_beat_start = LINE_BITS_W'(wr_beat_index) << 8;
  assign wr_beat_valid = (wr_end_bits >= wr_beat_start + LINE_BITS_W'(256)) ? 9'd256 :
      (wr_end_bits <= wr_beat_start) ? 9'd0 : 9'(wr_end_bits - wr_beat_start);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_beat_count <= '0;
      pad_valid_s1  <= 1'b0;
      pad_valid_s2  <= 1'b0;
    end else if (flush) begin
      wr_beat_count <= '0;
      pad_valid_s1  <= 1'b0;
      pad_valid_s2  <= pad_valid_s1 && !drop_any;
    end else begin
      pad_valid_s1 <= accept;
      pad_valid_s2 <= pad_valid_s1;
      if (accept) begin
        wr_beat_count <= wr_beat_index + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      pad_index_s1 <= wr_chunk_first ? desc_wr_index : desc_wr_index - 1'b1;
      pad_start_s1 <= wr_beat_start;
      pad_bits_s1  <= wr_beat_valid;
      pad_data_s1  <= wr_data;
    end
  end

  // Lane masks
  // Chunk bit 8 * lane + i of the beat sits at bit 7 - i of byte lane lane.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int i = 0; i < 8; i++) begin
        pad_lane_bits[lane][i] = pad_data_s1[8*lane+7-i] && (9'(8 * lane + i) < pad_bits_s1);
      end
      pad_lane_any[lane]  = |pad_lane_bits[lane];
      pad_lane_last[lane] = '0;
      for (int i = 0; i < 8; i++) begin
        if (pad_lane_bits[lane][i]) begin
          pad_lane_last[lane] = 3'(i);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pad_valid_s1) begin
      pad_index_s2     <= pad_index_s1;
      pad_start_s2     <= pad_start_s1;
      pad_lane_any_s2  <= pad_lane_any;
      pad_lane_last_s2 <= pad_lane_last;
    end
  end

  // Last lane with a one bit
  always_comb begin
    pad_one_any  = |pad_lane_any_s2;
    pad_one_last = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (pad_lane_any_s2[lane]) begin
        pad_one_last = {5'(lane), pad_lane_last_s2[lane]};
      end
    end
  end

  assign desc_new = '{
          base: alloc_ptr,
          line_bits: wr_line_bits,
          row_first: wr_row_first,
          frame_first: wr_frame_first,
          parity: wr_parity,
          pad_any: 1'b0,
          pad_last: '0,
          damaged: 1'b0
      };
  assign pad_write = pad_valid_s2 && pad_one_any;
  assign damaged_index = desc_wr_index - 1'b1;
  assign pad_last_new = pad_start_s2 | LINE_BITS_W'(pad_one_last);

  always_ff @(posedge clk) begin
    if (desc_write) begin
      desc_entry[desc_wr_index] <= desc_new;
    end
    if (pad_write) begin
      desc_entry[pad_index_s2].pad_any  <= 1'b1;
      desc_entry[pad_index_s2].pad_last <= pad_last_new;
    end
    // The flag comes a cycle after its beat, when the beat's chunk is the newest descriptor. It
    // is stored a cycle before the chunk can count as complete, which the front's last commit
    // waits for.
    if (wr_damaged) begin
      desc_entry[damaged_index].damaged <= 1'b1;
    end
  end

  // HEAD DESCRIPTOR
  // The head entry is kept in flops as a copy of the entry that desc_rd_index will point at,
  // with this cycle's writes to it forwarded, so the front and the rate model read it without
  // the descriptor multiplexer.
  always_comb begin
    head_index_next = drop_all ? '0 : desc_rd_index + DESC_IDX_W'(chunk_done);
    head_next = desc_entry[head_index_next];
    if (desc_write && (desc_wr_index == head_index_next)) begin
      head_next = desc_new;
    end
    if (pad_write && (pad_index_s2 == head_index_next)) begin
      head_next.pad_any  = 1'b1;
      head_next.pad_last = pad_last_new;
    end
    if (wr_damaged && (damaged_index == head_index_next)) begin
      head_next.damaged = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    desc_head <= head_next;
  end

  assign desc_full = (desc_count == (DESC_IDX_W + 1)'(DESC_DEPTH));
  assign next_base = desc_entry[desc_rd_index+1'b1].base;
  assign next_line_bits = desc_entry[desc_rd_index+1'b1].line_bits;
  assign next_valid = (desc_count >= (DESC_IDX_W + 1)'(2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_wr_index <= '0;
      desc_rd_index <= '0;
      desc_count    <= '0;
    end else if (drop_all) begin
      desc_wr_index <= '0;
      desc_rd_index <= '0;
      desc_count    <= '0;
    end else if (drop_tail) begin
      desc_wr_index <= tail_index;
      desc_rd_index <= desc_rd_index + DESC_IDX_W'(chunk_done);
      desc_count    <= (DESC_IDX_W + 1)'(tail_kept);
    end else begin
      if (desc_push) begin
        desc_wr_index <= desc_wr_index + 1'b1;
      end
      if (chunk_done) begin
        desc_rd_index <= desc_rd_index + 1'b1;
      end
      desc_count <= desc_count + (DESC_IDX_W + 1)'(desc_push) - (DESC_IDX_W + 1)'(chunk_done);
    end
  end

  // POINTERS
  // The front may finish a chunk before its padding beats arrive, so
  // release_ptr can run ahead of write_ptr. Those beats are still written, into
  // slots that are already free, and the distances are kept signed.
  assign arrived = signed'(write_ptr - desc_head.base);
  assign next_arrived = signed'(write_ptr - next_base);
  assign head_beats = BEAT_CNT_W'((desc_head.line_bits + LINE_BITS_W'(255)) >> 8);
  assign next_beats = BEAT_CNT_W'((next_line_bits + LINE_BITS_W'(255)) >> 8);
  assign wr_beats = BEAT_CNT_W'((wr_line_bits + LINE_BITS_W'(255)) >> 8);
  assign head_load    = desc_push && ((desc_count == '0) ||
                                      ((desc_count == (DESC_IDX_W + 1)'(1)) && chunk_done));

  // The read pointer and the end of the head chunk are kept as flops, so the RAM read of
  // the front starts at flops rather than at the descriptor read and its adders.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr   <= '0;
      write_ptr   <= '0;
      release_ptr <= '0;
      read_ptr    <= '0;
      head_end    <= '0;
    end else if (drop_all) begin
      alloc_ptr   <= '0;
      write_ptr   <= '0;
      release_ptr <= '0;
      read_ptr    <= '0;
      head_end    <= '0;
    end else begin
      if (drop_tail) begin
        alloc_ptr <= tail_base;
        write_ptr <= tail_base;
      end else begin
        if (accept) begin
          alloc_ptr <= alloc_ptr + 1'b1;
        end
        write_ptr <= write_ptr + PTR_W'(write_first) + PTR_W'(write_second);
      end
      if (chunk_done) begin
        release_ptr <= head_end + PTR_W'(beat_req);
      end else if (beat_req) begin
        release_ptr <= release_ptr + 1'b1;
      end
      if (head_load) begin
        read_ptr <= alloc_ptr;
        head_end <= alloc_ptr + PTR_W'(wr_beats);
      end else if (chunk_done) begin
        read_ptr <= next_base + PTR_W'(beat_req);
        head_end <= next_base + PTR_W'(next_beats);
      end else if (beat_req) begin
        read_ptr <= read_ptr + 1'b1;
      end
    end
  end

  // HEAD CHUNK
  assign chunk_valid = (desc_count != '0);
  assign chunk_end_bits = cfg_bank[desc_head.parity].crc_en ?
      desc_head.line_bits - LINE_BITS_W'(CRC_W) : desc_head.line_bits;
  assign chunk_row_first = desc_head.row_first;
  assign chunk_frame_first = desc_head.frame_first;
  assign chunk_parity = desc_head.parity;
  assign chunk_pad_any = desc_head.pad_any;
  assign chunk_pad_last = desc_head.pad_last;
  assign chunk_damaged = desc_head.damaged;

  assign beat_avail = chunk_valid && (read_ptr != head_end) && (signed'(write_ptr - read_ptr) > 0);
  assign next_beat_avail = (prefetch_valid || prefetch_pending) && !drop_next;

  // The arrived bits are registered for the chunk that is the head after this cycle, so a
  // chunk released by the front shows its successor's bits in the next cycle.
  function automatic logic [LINE_BITS_W-1:0] arrived_bits(
      input logic valid, input logic signed [PTR_W-1:0] beats, input logic [BEAT_CNT_W-1:0] total,
      input logic [LINE_BITS_W-1:0] line_bits);
    if (!valid || beats <= 0) begin
      return '0;
    end else if (beats >= signed'(PTR_W'(total))) begin
      return line_bits;
    end else begin
      return LINE_BITS_W'(unsigned'(beats)) << 8;
    end
  endfunction

  // START RULE
  // The start rule of each bank is registered. A bank is loaded several cycles before the
  // first beat of its frame can count as arrived, so the registered value is always current.
  // A nonzero START_BITS replaces the release rule's need. It is raised to the six words of
  // the first commit, which must not wait on the link.
  localparam int unsigned FIRST_COMMIT_BITS = 6 * MUX_WORD_W;

  logic [1:0][START_W-1:0] start_need;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_need <= '0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        if (cfg_bank[bank].start_bits >= FULL_W'(FIRST_COMMIT_BITS)) begin
          start_need[bank] <= START_W'(cfg_bank[bank].start_bits);
        end else if (cfg_bank[bank].start_bits != '0) begin
          start_need[bank] <= START_W'(FIRST_COMMIT_BITS);
        end else begin
          start_need[bank] <= START_W'(cfg_bank[bank].model_size) -
              START_W'(cfg_bank[bank].init_offset) + START_W'(cfg_bank[bank].flush_bound) +
              START_W'(cfg_bank[bank].start_extra);
        end
      end
    end
  end

  // A line starts once min(need, B(L)) bits of its chunk have arrived. The arrived count never
  // exceeds B(L), so reaching B(L) is the whole chunk.
  function automatic logic start_rule(input logic valid, input logic [LINE_BITS_W-1:0] bits,
                                      input logic [LINE_BITS_W-1:0] line_bits,
                                      input logic [START_W-1:0] need);
    return valid && ((START_W'(bits) >= need) || (bits == line_bits));
  endfunction

  logic [LINE_BITS_W-1:0] head_bits_arrived;
  logic [LINE_BITS_W-1:0] next_bits_arrived;
  logic                   next_parity;

  assign head_bits_arrived = arrived_bits(chunk_valid, arrived, head_beats, desc_head.line_bits);
  assign next_bits_arrived = arrived_bits(next_valid, next_arrived, next_beats, next_line_bits);
  assign next_parity = desc_entry[desc_rd_index+1'b1].parity;

  // The parity is registered in the same way for the rate model's bank select, which must not
  // wait on the descriptor read. It is a cycle late only after a chunk enters an empty buffer,
  // long before its start rule can hold.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_parity_q <= 1'b0;
    end else begin
      chunk_parity_q <= chunk_done ? next_parity : desc_head.parity;
    end
  end

  // The start rule and the complete flag are decided here on the same registered view, so the
  // front's line start and last commit never wait on the descriptor read. The start rule uses
  // the bank's need of the previous cycle, which has long settled by a chunk's first beat.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_start_ok <= 1'b0;
      chunk_complete <= 1'b0;
    end else if (drop_all || (chunk_done && drop_next)) begin
      chunk_start_ok <= 1'b0;
      chunk_complete <= 1'b0;
    end else if (chunk_done) begin
      chunk_start_ok <= start_rule(
          next_valid, next_bits_arrived, next_line_bits, start_need[next_parity]
      );
      chunk_complete <= next_valid && (next_bits_arrived == next_line_bits);
    end else begin
      chunk_start_ok <= start_rule(
          chunk_valid, head_bits_arrived, desc_head.line_bits, start_need[desc_head.parity]
      );
      chunk_complete <= chunk_valid && (head_bits_arrived == desc_head.line_bits);
    end
  end

  // RAM BANKS
  // Even beats sit in bank 0 and odd beats in bank 1. A read of the front takes its bank
  // first, because the front must never wait once a line has started. The oldest queued beat
  // is written when its bank is free, and the one behind it as well in a cycle without a read.
  // The RAM only reads beats of the head chunk, so no bank enable waits on the release.
  assign read_addr = read_ptr[ADDR_W-1:0];
  assign bank_read = beat_fetch ? {read_addr[0], !read_addr[0]} : 2'b00;
  assign write_first = (wq_count != '0) && !bank_read[write_ptr[0]] && !flush;
  assign write_second = write_first && (wq_count >= (WQ_IDX_W + 1)'(2)) && !beat_fetch;

  // NEXT CHUNK PREFETCH
  // The first beat of the chunk behind the head is read ahead into a register, in a cycle
  // where its bank has neither a read nor a write. The front takes it in the release cycle. The
  // request is registered and skips the cycle after a release, so it starts at flops only.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_want <= 1'b0;
      prefetch_bank <= 1'b0;
      prefetch_addr <= '0;
    end else begin
      prefetch_want <= next_valid && (next_arrived > 0) && !chunk_done && !drop_all && !drop_next;
      prefetch_bank <= next_base[0];
      prefetch_addr <= next_base[ADDR_W-1:1];
    end
  end

  assign prefetch_issue = prefetch_want && !prefetch_valid && !prefetch_pending &&
      !bank_read[prefetch_bank] && !bank_write[prefetch_bank];
  assign bank_prefetch = prefetch_issue ? {prefetch_bank, !prefetch_bank} : 2'b00;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_pending <= 1'b0;
      prefetch_valid   <= 1'b0;
    end else if (drop_all || drop_next || chunk_done) begin
      prefetch_pending <= 1'b0;
      prefetch_valid   <= 1'b0;
    end else begin
      prefetch_pending <= prefetch_issue;
      if (prefetch_pending) begin
        prefetch_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (prefetch_pending) begin
      prefetch_data <= bank_rdata[prefetch_bank];
    end
  end

  always_comb begin
    bank_write = '0;
    if (write_first) begin
      bank_write[write_ptr[0]] = 1'b1;
    end
    if (write_second) begin
      bank_write[!write_ptr[0]] = 1'b1;
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic [ADDR_W-1:0] bank_write_addr;

    // The beat for this bank is the oldest queued one or the one behind it.
    assign bank_write_addr = (write_ptr[0] == 1'(bank)) ? write_ptr[ADDR_W-1:0] :
        write_ptr[ADDR_W-1:0] + 1'b1;
    assign bank_en[bank] = bank_read[bank] || bank_write[bank] || bank_prefetch[bank];
    assign bank_addr[bank] = bank_read[bank] ? read_addr[ADDR_W-1:1] :
        bank_prefetch[bank] ? prefetch_addr : bank_write_addr[ADDR_W-1:1];
    assign bank_wdata[bank] = wq_data[bank_write_addr[WQ_IDX_W-1:0]];

    // Four 128x64 macros side by side take less than half the area of the two 64x256 macros
    // that the wrapper's bit count would choose.
    hsr_ram_sp #(
        .DEPTH      (BANK_DEPTH),
        .WIDTH      (CHUNK_BUS_W),
        .MACRO_SHAPE(hsr_ram_pkg::SP_128X64)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (bank_en[bank]),
        .we   (bank_write[bank]),
        .addr (bank_addr[bank]),
        .wdata(bank_wdata[bank]),
        .rdata(bank_rdata[bank])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid         <= 1'b0;
      beat_from_prefetch <= 1'b0;
      read_bank_q        <= 1'b0;
    end else begin
      beat_valid         <= beat_req;
      beat_from_prefetch <= chunk_done;
      if (beat_fetch) begin
        read_bank_q <= read_addr[0];
      end
    end
  end

  assign beat_data  = beat_from_prefetch ? prefetch_data : bank_rdata[read_bank_q];

  // Newest frame
  assign drop_all   = flush && (!chunk_valid || (desc_head.parity == flush_parity));
  assign drop_tail  = flush && !drop_all && tail_held && (tail_parity == flush_parity);
  assign drop_next  = drop_tail && (tail_index == desc_rd_index + 1'b1);
  assign drop_any   = drop_all || drop_tail;
  assign tail_kept  = tail_index - desc_rd_index - DESC_IDX_W'(chunk_done);
  assign chunk_drop = drop_all;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_held   <= 1'b0;
      tail_parity <= 1'b0;
      tail_index  <= '0;
      tail_base   <= '0;
    end else if (drop_any) begin
      tail_held <= 1'b0;
    end else if (desc_push && wr_frame_first) begin
      tail_held   <= 1'b1;
      tail_parity <= wr_parity;
      tail_index  <= desc_wr_index;
      tail_base   <= alloc_ptr;
    end else if (chunk_done && (desc_rd_index == tail_index)) begin
      tail_held <= 1'b0;
    end
  end

endmodule
