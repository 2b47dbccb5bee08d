// Miter of M11: the rate buffer that also writes its free queue slot against the original.
module hsr_enc_ratebuf_miter
  import hsr_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic [WIDTH_W+BPP_W-1:0]                 width_bpp_0,
    input logic [WIDTH_W+BPP_W-1:0]                 width_bpp_1,
    input logic [              1:0]                 word_count,
    input logic [              1:0][MUX_WORD_W-1:0] word_data,
    input logic                                     chunk_start,
    input logic                                     chunk_row_first,
    input logic                                     chunk_frame_first,
    input logic                                     chunk_parity,
    input logic                                     chunk_end,
    input logic                                     beat_req
);

  // RESET
  logic fv_first = 1'b1;

  always_ff @(posedge clk) fv_first <= 1'b0;

  // Both copies start from the same state, including the flops without reset.
  always_comb begin
    if (fv_first) begin
      assume (!rst_n);
      assume (a.queue_data == b.queue_data && a.budget_q == b.budget_q && a.first_q == b.first_q &&
              a.bank_q == b.bank_q && a.pending_desc == b.pending_desc &&
              a.u_desc_fifo.mem_q == b.u_desc_fifo.mem_q);
    end
  end

  // COPIES
  hsr_cfg_t cfg_bank[2];

  always_comb begin
    cfg_bank[0] = '0;
    cfg_bank[1] = '0;
    cfg_bank[0].width_bpp = width_bpp_0;
    cfg_bank[1].width_bpp = width_bpp_1;
  end

  logic [1:0]                  word_ready;
  logic [1:0]                  chunk_valid;
  logic [1:0][LINE_BITS_W-1:0] chunk_bits;
  logic [1:0]                  chunk_first;
  logic [1:0]                  chunk_bank;
  logic [1:0]                  beat_gnt;
  logic [1:0]                  beat_valid;
  logic [1:0][CHUNK_BUS_W-1:0] beat_data;

  hsr_enc_ratebuf a (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_bank         (cfg_bank),
      .word_count       (word_count),
      .word_data        (word_data),
      .chunk_start      (chunk_start),
      .chunk_row_first  (chunk_row_first),
      .chunk_frame_first(chunk_frame_first),
      .chunk_parity     (chunk_parity),
      .chunk_end        (chunk_end),
      .word_ready       (word_ready[0]),
      .chunk_valid      (chunk_valid[0]),
      .chunk_bits       (chunk_bits[0]),
      .chunk_first      (chunk_first[0]),
      .chunk_bank       (chunk_bank[0]),
      .beat_req         (beat_req),
      .beat_gnt         (beat_gnt[0]),
      .beat_valid       (beat_valid[0]),
      .beat_data        (beat_data[0])
  );

  hsr_enc_ratebuf_mutant b (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_bank         (cfg_bank),
      .word_count       (word_count),
      .word_data        (word_data),
      .chunk_start      (chunk_start),
      .chunk_row_first  (chunk_row_first),
      .chunk_frame_first(chunk_frame_first),
      .chunk_parity     (chunk_parity),
      .chunk_end        (chunk_end),
      .word_ready       (word_ready[1]),
      .chunk_valid      (chunk_valid[1]),
      .chunk_bits       (chunk_bits[1]),
      .chunk_first      (chunk_first[1]),
      .chunk_bank       (chunk_bank[1]),
      .beat_req         (beat_req),
      .beat_gnt         (beat_gnt[1]),
      .beat_valid       (beat_valid[1]),
      .beat_data        (beat_data[1])
  );

  // MUX MODEL
  // Words and chunk marks come only in the cycle after word_ready, as from the mux model. A line
  // holds at least 64 groups, so two chunk ends are never in adjacent cycles. Without that
  // the mutant differs: a one-cycle chunk behind a two-line chunk end overwrites the queue's
  // valid slot 0.
  logic ready_q;
  logic chunk_open;
  logic end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q    <= 1'b0;
      chunk_open <= 1'b0;
      end_q      <= 1'b0;
    end else begin
      ready_q <= word_ready[0];
      end_q   <= chunk_end;
      if (chunk_end) chunk_open <= 1'b0;
      else if (chunk_start) chunk_open <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (word_count <= 2'd2);
      if (word_count != '0 || chunk_start || chunk_end) assume (ready_q);
      if (chunk_start) assume (!chunk_open);
      if (chunk_end) assume (!end_q);
      if (word_count != '0 || chunk_end) assume (chunk_open || chunk_start);
    end
  end

  // PROPERTIES
  // The RAM's array is cut away, so its contents are compared through its port: equal writes
  // and equal reads give equal read data.
  same_outputs_a :
  assert property (@(posedge clk) fv_first || (word_ready[0] == word_ready[1] &&
      chunk_valid[0] == chunk_valid[1] && chunk_bits[0] == chunk_bits[1] &&
      chunk_first[0] == chunk_first[1] && chunk_bank[0] == chunk_bank[1] &&
      beat_gnt[0] == beat_gnt[1] && beat_valid[0] == beat_valid[1] &&
      a.beat_zero == b.beat_zero));

  same_ram_port_a :
  assert property (@(posedge clk) fv_first || (a.queue_pop == b.queue_pop &&
      a.ram_read == b.ram_read && a.wr_line == b.wr_line && a.rd_line == b.rd_line &&
      (!a.queue_pop || a.queue_data[0] == b.queue_data[0])));

  // The queue slots that hold a line agree, and so does every other flop.
  same_queue_a :
  assert property (@(posedge clk) fv_first || a.queue_count != b.queue_count ||
      ((a.queue_count < 2'd1 || a.queue_data[0] == b.queue_data[0]) &&
       (a.queue_count < 2'd2 || a.queue_data[1] == b.queue_data[1])));

  same_state_a :
  assert property (@(posedge clk) fv_first || (a.fraction == b.fraction &&
      a.budget_q == b.budget_q && a.first_q == b.first_q && a.bank_q == b.bank_q &&
      a.acc == b.acc && a.pos == b.pos && a.chunk_lines == b.chunk_lines &&
      a.chunk_words == b.chunk_words && a.queue_count == b.queue_count &&
      a.pending_valid == b.pending_valid && a.pending_lines == b.pending_lines &&
      a.pending_desc == b.pending_desc && a.u_desc_fifo.mem_q == b.u_desc_fifo.mem_q &&
      a.u_desc_fifo.wr_ptr_q == b.u_desc_fifo.wr_ptr_q &&
      a.u_desc_fifo.rd_ptr_q == b.u_desc_fifo.rd_ptr_q &&
      a.u_desc_fifo.count_q == b.u_desc_fifo.count_q &&
      a.u_desc_fifo.full_q == b.u_desc_fifo.full_q &&
      a.u_desc_fifo.empty_q == b.u_desc_fifo.empty_q && a.beat_index == b.beat_index &&
      a.lines_used == b.lines_used &&
      (a.queue_count != 2'd2 || (a.pos == '0 && end_q)) && 32'(a.queue_base) + 32'(a.lines_out) <= 2 &&
      a.word_ready == b.word_ready && a.beat_zero == b.beat_zero && a.beat_valid == b.beat_valid &&
      a.wr_line == b.wr_line && a.rd_line == b.rd_line));

endmodule
