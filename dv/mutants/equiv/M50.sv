// Miter of M50: the receive buffer whose beat limit of the padding search compares with > against the original.
module hsr_dec_rxbuf_miter
  import hsr_pkg::*;
(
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
    input logic [            1:0] crc_en,
    input logic                   chunk_done,
    input logic                   beat_req,
    input logic                   beat_fetch
);

  localparam int unsigned BUDGET_MAX = 23040;

  // RESET
  logic fv_first = 1'b1;
  logic same_state;

  always_ff @(posedge clk) fv_first <= 1'b0;

  // Both copies start from the same state, including the flops without reset.
  always_comb begin
    if (fv_first) begin
      assume (!rst_n);
      assume (same_state);
    end
  end

  // COPIES
  hsr_cfg_t                                    cfg_bank          [2];
  logic                                        wr_chunk_first;
  logic     [LINE_BITS_W-1:0]                  wr_line_bits;
  logic     [            1:0]                  wr_ready;
  logic     [            1:0]                  chunk_valid;
  logic     [            1:0][LINE_BITS_W-1:0] chunk_end_bits;
  logic     [            1:0]                  chunk_row_first;
  logic     [            1:0]                  chunk_frame_first;
  logic     [            1:0]                  chunk_parity;
  logic     [            1:0]                  chunk_parity_q;
  logic     [            1:0]                  chunk_start_ok;
  logic     [            1:0]                  chunk_complete;
  logic     [            1:0]                  chunk_pad_any;
  logic     [            1:0][LINE_BITS_W-1:0] chunk_pad_last;
  logic     [            1:0]                  chunk_damaged;
  logic     [            1:0]                  chunk_drop;
  logic     [            1:0]                  beat_avail;
  logic     [            1:0]                  next_beat_avail;
  logic     [            1:0]                  beat_valid;
  logic     [            1:0][CHUNK_BUS_W-1:0] beat_data;

  always_comb begin
    cfg_bank[0]        = '0;
    cfg_bank[1]        = '0;
    cfg_bank[0].crc_en = crc_en[0];
    cfg_bank[1].crc_en = crc_en[1];
  end

  hsr_dec_rxbuf a (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_bank         (cfg_bank),
      .flush            (flush),
      .flush_parity     (flush_parity),
      .wr_valid         (wr_valid),
      .wr_ready         (wr_ready[0]),
      .wr_data          (wr_data),
      .wr_chunk_first   (wr_chunk_first),
      .wr_line_bits     (wr_line_bits),
      .wr_row_first     (wr_row_first),
      .wr_frame_first   (wr_frame_first),
      .wr_parity        (wr_parity),
      .wr_damaged       (wr_damaged),
      .chunk_valid      (chunk_valid[0]),
      .chunk_end_bits   (chunk_end_bits[0]),
      .chunk_row_first  (chunk_row_first[0]),
      .chunk_frame_first(chunk_frame_first[0]),
      .chunk_parity     (chunk_parity[0]),
      .chunk_parity_q   (chunk_parity_q[0]),
      .chunk_start_ok   (chunk_start_ok[0]),
      .chunk_complete   (chunk_complete[0]),
      .chunk_pad_any    (chunk_pad_any[0]),
      .chunk_pad_last   (chunk_pad_last[0]),
      .chunk_damaged    (chunk_damaged[0]),
      .chunk_drop       (chunk_drop[0]),
      .chunk_done       (chunk_done),
      .beat_avail       (beat_avail[0]),
      .next_beat_avail  (next_beat_avail[0]),
      .beat_req         (beat_req),
      .beat_fetch       (beat_fetch),
      .beat_valid       (beat_valid[0]),
      .beat_data        (beat_data[0])
  );

  hsr_dec_rxbuf_mutant b (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_bank         (cfg_bank),
      .flush            (flush),
      .flush_parity     (flush_parity),
      .wr_valid         (wr_valid),
      .wr_ready         (wr_ready[1]),
      .wr_data          (wr_data),
      .wr_chunk_first   (wr_chunk_first),
      .wr_line_bits     (wr_line_bits),
      .wr_row_first     (wr_row_first),
      .wr_frame_first   (wr_frame_first),
      .wr_parity        (wr_parity),
      .wr_damaged       (wr_damaged),
      .chunk_valid      (chunk_valid[1]),
      .chunk_end_bits   (chunk_end_bits[1]),
      .chunk_row_first  (chunk_row_first[1]),
      .chunk_frame_first(chunk_frame_first[1]),
      .chunk_parity     (chunk_parity[1]),
      .chunk_parity_q   (chunk_parity_q[1]),
      .chunk_start_ok   (chunk_start_ok[1]),
      .chunk_complete   (chunk_complete[1]),
      .chunk_pad_any    (chunk_pad_any[1]),
      .chunk_pad_last   (chunk_pad_last[1]),
      .chunk_damaged    (chunk_damaged[1]),
      .chunk_drop       (chunk_drop[1]),
      .chunk_done       (chunk_done),
      .beat_avail       (beat_avail[1]),
      .next_beat_avail  (next_beat_avail[1]),
      .beat_req         (beat_req),
      .beat_fetch       (beat_fetch),
      .beat_valid       (beat_valid[1]),
      .beat_data        (beat_data[1])
  );

  // DEMULTIPLEXER
  // Every chunk is B(L) bits in ceil(B(L) / 256) beats with 1 <= B(L) <= 23040, so a chunk has at
  // most 90 beats. This is the chunk-size bound under which the two copies are equal.
  logic [            7:0] beats_left;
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
    end else if (wr_valid && wr_ready[0]) begin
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

  // FRONT
  always_comb begin
    if (rst_n) begin
      if (beat_fetch) begin
        assume (beat_avail[0] && !flush);
      end
      if (chunk_done) begin
        assume (chunk_valid[0] && !flush && (beat_req == next_beat_avail[0]));
      end else begin
        assume (beat_req == beat_fetch);
      end
    end
  end

  // PROPERTIES
  same_outputs_a :
  assert property (@(posedge clk) fv_first || (wr_ready[0] == wr_ready[1] &&
      chunk_valid[0] == chunk_valid[1] && chunk_end_bits[0] == chunk_end_bits[1] &&
      chunk_row_first[0] == chunk_row_first[1] && chunk_frame_first[0] == chunk_frame_first[1] &&
      chunk_parity[0] == chunk_parity[1] && chunk_parity_q[0] == chunk_parity_q[1] &&
      chunk_start_ok[0] == chunk_start_ok[1] && chunk_complete[0] == chunk_complete[1] &&
      chunk_pad_any[0] == chunk_pad_any[1] && chunk_pad_last[0] == chunk_pad_last[1] &&
      chunk_damaged[0] == chunk_damaged[1] && chunk_drop[0] == chunk_drop[1] &&
      beat_avail[0] == beat_avail[1] &&
      next_beat_avail[0] == next_beat_avail[1] && beat_valid[0] == beat_valid[1] &&
      beat_data[0] == beat_data[1]));

  // The RAM's array is cut away, so its ports are compared instead: equal writes and reads give
  // equal read data.
  same_ram_ports_a :
  assert property (@(posedge clk) fv_first || (a.bank_en == b.bank_en &&
      a.bank_write == b.bank_write && a.bank_addr[0] == b.bank_addr[0] &&
      a.bank_addr[1] == b.bank_addr[1] && a.bank_wdata[0] == b.bank_wdata[0] &&
      a.bank_wdata[1] == b.bank_wdata[1]));

  // Within a chunk the beat count plus the beats still to come is the chunk's beat count, at
  // most 90, so the beat start never reaches beat 255 where the two compares differ.
  beat_count_bound_a :
  assert property (@(posedge clk) fv_first || beats_left == '0 ||
      (budget_q != '0 && budget_q <= LINE_BITS_W'(BUDGET_MAX) &&
       9'(a.wr_beat_count) + 9'(beats_left) == 9'((32'(budget_q) + 255) >> 8)));

  // The arrays are copied out by constant index, because the formal front end compares no
  // memory element in an expression.
  localparam int unsigned DESC_W = 10 + 2 * LINE_BITS_W + 5;  // width of a chunk descriptor

  logic [1:0][3:0][CHUNK_BUS_W-1:0] queue_data;
  logic [1:0][3:0][     DESC_W-1:0] desc_data;

  for (genvar k = 0; k < 4; k++) begin : g_copy
    assign queue_data[0][k] = a.wq_data[k];
    assign queue_data[1][k] = b.wq_data[k];
    assign desc_data[0][k]  = a.desc_entry[k];
    assign desc_data[1][k]  = b.desc_entry[k];
  end

  assign same_state = a.wq_count == b.wq_count && queue_data[0] == queue_data[1] &&
      desc_data[0] == desc_data[1] &&
      a.wr_beat_count == b.wr_beat_count && a.pad_valid_s1 == b.pad_valid_s1 &&
      a.pad_valid_s2 == b.pad_valid_s2 && a.pad_index_s1 == b.pad_index_s1 &&
      a.pad_start_s1 == b.pad_start_s1 && a.pad_bits_s1 == b.pad_bits_s1 &&
      a.pad_data_s1 == b.pad_data_s1 && a.pad_index_s2 == b.pad_index_s2 &&
      a.pad_start_s2 == b.pad_start_s2 && a.pad_lane_any_s2 == b.pad_lane_any_s2 &&
      a.pad_lane_last_s2 == b.pad_lane_last_s2 && a.desc_head == b.desc_head &&
      a.desc_wr_index == b.desc_wr_index && a.desc_rd_index == b.desc_rd_index &&
      a.desc_count == b.desc_count && a.alloc_ptr == b.alloc_ptr &&
      a.write_ptr == b.write_ptr && a.release_ptr == b.release_ptr &&
      a.read_ptr == b.read_ptr && a.head_end == b.head_end &&
      a.start_need == b.start_need && a.chunk_parity_q == b.chunk_parity_q &&
      a.chunk_start_ok == b.chunk_start_ok && a.chunk_complete == b.chunk_complete &&
      a.prefetch_want == b.prefetch_want && a.prefetch_bank == b.prefetch_bank &&
      a.prefetch_addr == b.prefetch_addr && a.prefetch_pending == b.prefetch_pending &&
      a.prefetch_valid == b.prefetch_valid && a.prefetch_data == b.prefetch_data &&
      a.beat_valid == b.beat_valid && a.beat_from_prefetch == b.beat_from_prefetch &&
      a.read_bank_q == b.read_bank_q && a.tail_held == b.tail_held &&
      a.tail_parity == b.tail_parity && a.tail_index == b.tail_index && a.tail_base == b.tail_base;

  same_state_a :
  assert property (@(posedge clk) fv_first || same_state);

endmodule
