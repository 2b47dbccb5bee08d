// Proof harness of the decoder receive buffer: occupancy, reads of written beats only, head descriptor copy.
module hsr_dec_rxbuf_fv
  import hsr_pkg::*;
#(
    parameter bit HEAD = 0,  // prove the head descriptor copy alone, with the padding search
    parameter bit FULL = 0   // reach a full buffer
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   flush,
    input logic                   flush_parity,
    input logic                   wr_valid,
    input logic [LINE_BITS_W-1:0] budget,
    input logic                   wr_row_first,
    input logic                   wr_frame_first,
    input logic                   wr_damaged,
    input logic [CHUNK_BUS_W-1:0] wr_data,
    input logic                   wr_parity,
    input logic [            1:0] crc_en,          // CRC_EN of each bank
    input logic                   chunk_done,
    input logic                   beat_req,
    input logic                   beat_fetch
);

  localparam int unsigned DEPTH_BEATS = 256;
  localparam int unsigned PTR_W = 10;
  localparam int unsigned BUDGET_MAX = 23040;

  // RESET
  logic fv_first = 1'b1;

  always_ff @(posedge clk) fv_first <= 1'b0;

  always_comb begin
    if (fv_first)
      assume (!rst_n);
      else assume (rst_n);
  end

  // UNIT
  // The configuration only sets the start rule and the chunk's end, and the data and the
  // padding search play no part in the properties. The data and every field but CRC_EN are zero,
  // and CRC_EN is free in each bank and may change at any time.
  hsr_cfg_t                   cfg_bank          [2];
  logic                       wr_ready;
  logic                       wr_chunk_first;
  logic     [LINE_BITS_W-1:0] wr_line_bits;
  logic                       chunk_valid;
  logic     [LINE_BITS_W-1:0] chunk_end_bits;
  logic                       chunk_row_first;
  logic                       chunk_frame_first;
  logic                       chunk_parity;
  logic                       chunk_parity_q;
  logic                       chunk_start_ok;
  logic                       chunk_complete;
  logic                       chunk_pad_any;
  logic     [LINE_BITS_W-1:0] chunk_pad_last;
  logic                       beat_avail;
  logic                       next_beat_avail;
  logic                       beat_valid;
  logic     [CHUNK_BUS_W-1:0] beat_data;

  always_comb begin
    cfg_bank[0]        = '0;
    cfg_bank[1]        = '0;
    cfg_bank[0].crc_en = crc_en[0];
    cfg_bank[1].crc_en = crc_en[1];
  end

  hsr_dec_rxbuf u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_bank         (cfg_bank),
      .flush            (flush),
      .flush_parity     (flush_parity),
      .wr_valid         (wr_valid),
      .wr_ready         (wr_ready),
      .wr_data          (HEAD ? wr_data : '0),
      .wr_chunk_first   (wr_chunk_first),
      .wr_line_bits     (wr_line_bits),
      .wr_row_first     (wr_row_first),
      .wr_frame_first   (wr_frame_first),
      .wr_parity        (wr_parity),
      .wr_damaged       (wr_damaged),
      .chunk_valid      (chunk_valid),
      .chunk_end_bits   (chunk_end_bits),
      .chunk_row_first  (chunk_row_first),
      .chunk_frame_first(chunk_frame_first),
      .chunk_parity     (chunk_parity),
      .chunk_parity_q   (chunk_parity_q),
      .chunk_start_ok   (chunk_start_ok),
      .chunk_complete   (chunk_complete),
      .chunk_pad_any    (chunk_pad_any),
      .chunk_pad_last   (chunk_pad_last),
      .chunk_damaged    (),
      .chunk_drop       (),
      .chunk_done       (chunk_done),
      .beat_avail       (beat_avail),
      .next_beat_avail  (next_beat_avail),
      .beat_req         (beat_req),
      .beat_fetch       (beat_fetch),
      .beat_valid       (beat_valid),
      .beat_data        (beat_data)
  );

  // DEMULTIPLEXER
  // Every chunk is one slice line of B(L) bits in ceil(B(L) / 256) beats, the first of them
  // marked, with 1 <= B(L) <= 23040, and B(L) > 32 when its bank has the CRC on. This is the
  // assumption that ties the buffer to the rate model, whose line budget B(L) bounds each chunk.
  // A frame abort drops the chunk in reception.
  logic [            7:0] beats_left;  // beats of the chunk in reception still to come
  logic [LINE_BITS_W-1:0] budget_q;
  logic [            7:0] budget_beats;

  assign budget_beats   = 8'((32'(budget) + 255) >> 8);
  assign wr_chunk_first = (beats_left == '0);
  assign wr_line_bits   = wr_chunk_first ? budget : budget_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_left <= '0;
      budget_q   <= '0;
    end else if (flush) begin
      beats_left <= '0;
    end else if (wr_valid && wr_ready) begin
      beats_left <= (wr_chunk_first ? budget_beats : beats_left) - 1'b1;
      if (wr_chunk_first) begin
        budget_q <= budget;
      end
    end
  end

  always_comb begin
    if (rst_n && wr_chunk_first) begin
      assume (budget != '0 && budget <= LINE_BITS_W'(BUDGET_MAX));
      if (crc_en[wr_parity]) begin
        assume (budget > LINE_BITS_W'(CRC_W));
      end
    end
  end

  // ABORT
  // A frame's chunks share its parity, and the abort drops the frame in reception, which is the
  // newest one. The next chunk after an abort starts a frame. Chunks of an older frame are kept
  // only if all their beats were written, because the demux takes the abandoned frame's first
  // beats after them.
  logic taken_parity;  // parity of the last chunk taken
  logic frame_due;  // an abort came, the next chunk starts a frame

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_parity <= 1'b0;
      frame_due    <= 1'b1;
    end else if (flush) begin
      frame_due <= 1'b1;
    end else if (wr_valid && wr_ready && wr_chunk_first) begin
      taken_parity <= wr_parity;
      frame_due    <= 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (wr_valid && wr_chunk_first && !wr_frame_first) begin
        assume (!frame_due && wr_parity == taken_parity);
      end
      if (flush && beats_left != '0) begin
        assume (flush_parity == taken_parity);
      end
      if (u_dut.drop_tail) begin
        assume (signed'(u_dut.write_ptr - u_dut.tail_base) >= 0);
      end
    end
  end

  // FRONT
  // The word queue reads only a beat that is offered, takes the next chunk's first beat in the
  // release cycle when it is offered, and neither reads nor releases during a frame abort. The
  // front releases only the head chunk.
  always_comb begin
    if (rst_n) begin
      if (beat_fetch) begin
        assume (beat_avail && !flush);
      end
      if (chunk_done) begin
        assume (chunk_valid && !flush && (beat_req == next_beat_avail));
      end else begin
        assume (beat_req == beat_fetch);
      end
    end
  end

  // DESCRIPTORS
  // The descriptors are copied out by constant index, because the formal front end reads no
  // array element of the unit by a variable index.
  typedef struct packed {
    logic [PTR_W-1:0]       base;
    logic [LINE_BITS_W-1:0] line_bits;
    logic                   row_first;
    logic                   frame_first;
    logic                   parity;
    logic                   pad_any;
    logic [LINE_BITS_W-1:0] pad_last;
    logic                   damaged;
  } desc_t;

  desc_t             desc                                             [4];
  desc_t             head;
  logic  [PTR_W-1:0] stream_end;  // where the chunk in reception ends
  logic  [      2:0] count;
  logic  [      1:0] head_index;

  assign desc[0] = u_dut.desc_entry[0];
  assign desc[1] = u_dut.desc_entry[1];
  assign desc[2] = u_dut.desc_entry[2];
  assign desc[3] = u_dut.desc_entry[3];
  assign head = u_dut.desc_head;
  assign stream_end = u_dut.alloc_ptr + PTR_W'(beats_left);
  assign count = u_dut.desc_count;
  assign head_index = u_dut.desc_rd_index;

  // The bound proof cuts the data away, and with it the padding search, so it compares the
  // fields that place the chunk. The head proof compares every field.
  function automatic logic same_chunk(input desc_t a, input desc_t b);
    return a.base == b.base && a.line_bits == b.line_bits && a.row_first == b.row_first &&
        a.frame_first == b.frame_first && a.parity == b.parity;
  endfunction

  function automatic logic [PTR_W-1:0] beats_of(input logic [LINE_BITS_W-1:0] line_bits);
    return PTR_W'((32'(line_bits) + 255) >> 8);
  endfunction

  // PROPERTIES
  // The first four stand as assertions in the bound checker as well: held_a, read_written_a,
  // prefetch_written_a and head_copy_a.
  logic signed [PTR_W-1:0] read_lag;  // beats written ahead of the RAM read
  logic signed [PTR_W-1:0] prefetch_lag;  // beats written ahead of the next chunk's first
  logic                    held_ok;
  logic                    read_ok;
  logic                    prefetch_ok;
  logic                    head_ok;
  logic                    place_ok;
  logic                    layout_ok;

  assign read_lag = signed'(u_dut.write_ptr - u_dut.read_ptr);
  assign prefetch_lag = signed'(u_dut.write_ptr - u_dut.next_base);
  assign held_ok = u_dut.held <= signed'(PTR_W'(DEPTH_BEATS));
  assign read_ok = !beat_fetch || (read_lag > 0 && read_lag <= signed'(PTR_W'(DEPTH_BEATS)));
  assign prefetch_ok = !u_dut.prefetch_issue || flush ||
      ({u_dut.prefetch_addr, u_dut.prefetch_bank} == u_dut.next_base[7:0] &&
       prefetch_lag > 0 && prefetch_lag <= signed'(PTR_W'(DEPTH_BEATS)));
  assign head_ok = !chunk_valid || (head == desc[head_index]);
  assign place_ok = !chunk_valid || same_chunk(head, desc[head_index]);

  logic [      3:0] entry_queued;
  logic [      3:0] entry_last;
  logic [PTR_W-1:0] entry_end    [4];

  for (genvar k = 0; k < 4; k++) begin : g_entry
    logic [2:0] position;  // place in the queue, 0 for the head

    assign position = {1'b0, 2'(k) - head_index};
    assign entry_queued[k] = position < count;
    assign entry_last[k] = (position + 3'd1 == count);
    assign entry_end[k] = desc[k].base + beats_of(desc[k].line_bits);
  end

  // Induction needs the layout of the chunks in the pointer space: the queued chunks lie back to
  // back from the head, the chunk in reception ends at stream_end, and an empty buffer has
  // released up to it. The facts that need no model of the demultiplexer are in the checker too:
  // wq_count_a, desc_ring_a, read_at_release_a, head_end_a and read_in_head_a.
  always_comb begin
    layout_ok = (PTR_W'(u_dut.wq_count) == u_dut.alloc_ptr - u_dut.write_ptr) &&
        (u_dut.wq_count <= 3'd4) && (count <= 3'd4) &&
        (u_dut.desc_wr_index == head_index + count[1:0]) &&
        (signed'(stream_end - u_dut.release_ptr) >= 0);
    if (beats_left != '0) begin
      layout_ok &= (budget_q != '0) && (budget_q <= LINE_BITS_W'(BUDGET_MAX)) &&
          (PTR_W'(beats_left) < beats_of(budget_q));
    end
    if (count == '0) begin
      layout_ok &= (u_dut.release_ptr == stream_end);
    end else begin
      layout_ok &= (u_dut.read_ptr == u_dut.release_ptr) &&
          (u_dut.head_end == head.base + beats_of(head.line_bits)) &&
          (signed'(u_dut.read_ptr - head.base) >= 0) &&
          (signed'(u_dut.head_end - u_dut.read_ptr) >= 0);
    end
    // Each entry is checked at its own place in the queue, which keeps the entry multiplexers
    // out of the induction step.
    for (int k = 0; k < 4; k++) begin
      if (entry_queued[k]) begin
        layout_ok &= (desc[k].line_bits != '0) && (desc[k].line_bits <= LINE_BITS_W'(BUDGET_MAX));
        if (entry_last[k]) begin
          layout_ok &= (stream_end == entry_end[k]);
          if (beats_left != '0) begin
            layout_ok &= (desc[k].line_bits == budget_q);
          end
        end else begin
          layout_ok &= (desc[(k+1)%4].base == entry_end[k]);
        end
      end
    end
    if (u_dut.prefetch_pending || u_dut.prefetch_valid) begin
      layout_ok &= (count >= 3'd2);
    end
    // The first chunk of the newest frame is held where it was recorded, and the chunks from it
    // on are of its frame. Without it, every chunk since the last abort is of the newest frame.
    if (beats_left != '0) begin
      layout_ok &= !frame_due;
    end
    if (u_dut.tail_held && !frame_due) begin
      layout_ok &= (u_dut.tail_parity == taken_parity);
    end
    for (int k = 0; k < 4; k++) begin
      if (u_dut.tail_held && 2'(k) == u_dut.tail_index) begin
        layout_ok &= entry_queued[k] && (desc[k].base == u_dut.tail_base) &&
            (desc[k].parity == u_dut.tail_parity);
      end
      if (entry_queued[k] && u_dut.tail_held &&
          (2'(2'(k) - head_index) >= 2'(u_dut.tail_index - head_index))) begin
        layout_ok &= (desc[k].parity == u_dut.tail_parity);
      end
      if (entry_queued[k] && !u_dut.tail_held && !frame_due) begin
        layout_ok &= (desc[k].parity == taken_parity);
      end
    end
    if (u_dut.prefetch_want) begin
      layout_ok &= (count >= 3'd2) &&
          ({u_dut.prefetch_addr, u_dut.prefetch_bank} == u_dut.next_base[7:0]) &&
          (signed'(u_dut.write_ptr - u_dut.next_base) > 0);
    end
  end

  // CHECKS
  if (FULL) begin : g_full
    // Expected to fail. The front stays idle and every chunk has the largest budget, so the trace
    // shows that a full buffer is reached under the assumptions of the proof.
    always_comb begin
      if (!fv_first) begin
        assume (wr_valid && !flush && !chunk_done && !beat_fetch);
        assume (budget == LINE_BITS_W'(BUDGET_MAX));
      end
    end

    not_full_a :
    assert property (@(posedge clk) !rst_n || fv_first || !u_dut.buffer_full);
  end else if (HEAD) begin : g_head
    head_a :
    assert property (@(posedge clk) !rst_n || fv_first || head_ok);
  end else begin : g_bound
    // One assertion of the whole conjunction, so that the prover takes the layout as part of the
    // property and need not find it for each property alone.
    bound_a :
    assert property (@(posedge clk) !rst_n || fv_first ||
                     (held_ok && read_ok && prefetch_ok && place_ok && layout_ok));
  end

endmodule
