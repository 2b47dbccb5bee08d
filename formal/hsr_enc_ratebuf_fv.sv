// Proof harness of the encoder rate buffer: lines within the RAM and no read of a line not yet written.
module hsr_enc_ratebuf_fv
  import hsr_pkg::*;
#(
    parameter int unsigned LINES = 256
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [WIDTH_W+BPP_W-1:0] width_bpp_0,
    input logic [WIDTH_W+BPP_W-1:0] width_bpp_1,
    input logic [              2:0] word_count,
    input logic                     chunk_start,
    input logic                     chunk_row_first,
    input logic                     chunk_frame_first,
    input logic                     chunk_parity,
    input logic                     chunk_end,
    input logic                     chunk_release,
    input logic                     beat_req
);

  // RESET
  logic fv_first = 1'b1;

  always_ff @(posedge clk) fv_first <= 1'b0;

  always_comb begin
    if (fv_first) assume (!rst_n);
    else assume (rst_n);
  end

  // UNIT
  // Only the line budget is read from the banks, and it may take any value in any cycle.
  hsr_cfg_t                   cfg_bank          [2];
  logic                       word_ready;
  logic                       chunk_valid;
  logic     [LINE_BITS_W-1:0] chunk_bits;
  logic                       chunk_first;
  logic                       chunk_bank;
  logic                       beat_gnt;
  logic                       beat_valid;
  logic     [CHUNK_BUS_W-1:0] beat_data;

  always_comb begin
    cfg_bank[0] = '0;
    cfg_bank[1] = '0;
    cfg_bank[0].width_bpp = width_bpp_0;
    cfg_bank[1].width_bpp = width_bpp_1;
  end

  // The stored data plays no part in the properties, so words carry zero. Releases may come in any
  // cycle, since they only hold chunks back from the packer.
  hsr_enc_ratebuf #(
      .LINES(LINES)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_bank         (cfg_bank),
      .word_count       (word_count),
      .word_data        ('0),
      .chunk_start      (chunk_start),
      .chunk_row_first  (chunk_row_first),
      .chunk_frame_first(chunk_frame_first),
      .chunk_parity     (chunk_parity),
      .chunk_end        (chunk_end),
      .chunk_release    (chunk_release),
      .word_ready       (word_ready),
      .chunk_valid      (chunk_valid),
      .chunk_bits       (chunk_bits),
      .chunk_first      (chunk_first),
      .chunk_bank       (chunk_bank),
      .beat_req         (beat_req),
      .beat_gnt         (beat_gnt),
      .beat_valid       (beat_valid),
      .beat_data        (beat_data)
  );

  // MUX MODEL
  // Words, chunk starts and chunk ends are registered from a step that word_ready allowed, so
  // each comes only in the cycle after word_ready. This is the assumption that ties the buffer to
  // the rate model: with it the buffer stalls the model instead of overflowing, and the rate
  // model's bound on the fullness is what keeps that stall from ever happening in a frame.
  // A chunk is one slice line of at least MIN_SLICE_WIDTH pixels, so it spans far more than the
  // CHUNK_MIN_CYCLES that the proof assumes between its start and its end.
  localparam int unsigned CHUNK_MIN_CYCLES = 4;
  localparam int unsigned CHUNK_MAX_WORDS = 480;  // B(L) of 23,040 bits at most

  logic ready_q;
  logic chunk_open;
  logic [2:0] chunk_age;  // cycles since the chunk start, saturating

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q    <= 1'b0;
      chunk_open <= 1'b0;
      chunk_age  <= '0;
    end else begin
      ready_q <= word_ready;
      if (chunk_end) chunk_open <= 1'b0;
      else if (chunk_start) chunk_open <= 1'b1;
      if (chunk_start) chunk_age <= 3'd1;
      else if (chunk_age != 3'd7) chunk_age <= chunk_age + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (word_count <= 3'd6);
      if (word_count != '0 || chunk_start || chunk_end) assume (ready_q);
      if (chunk_start) assume (!chunk_open);
      if (word_count != '0 || chunk_end) assume (chunk_open || chunk_start);
      if (chunk_end) assume (!chunk_start && 32'(chunk_age) >= CHUNK_MIN_CYCLES);
      assume (32'(u_dut.chunk_words) + 32'(word_count) <= CHUNK_MAX_WORDS);
    end
  end

  // PROPERTIES
  localparam int unsigned ROOM_MARGIN = 4;

  lines_bound_a :
  assert property (@(posedge clk) !rst_n || 32'(u_dut.lines_used) <= LINES);

  read_written_a :
  assert property (@(posedge clk) !rst_n || !u_dut.ram_read || 32'(u_dut.lines_used) > 32'(u_dut.queue_count));

  chunk_end_room_a :
  assert property (@(posedge clk) !rst_n || !chunk_end || 32'(u_dut.desc_count) < 2);

  // INDUCTION INVARIANTS
  // Every line of a chunk is in the RAM or the write queue until its beats are read, and the write
  // queue holds only lines of the newest chunk and of the open one.
  logic [31:0] head_left;
  logic [31:0] second_lines;
  logic [31:0] newest_left;
  logic [31:0] lines_held;

  always_comb begin
    head_left = 0;
    if (u_dut.desc_count != '0 && u_dut.head_desc.lines > u_dut.beat_index) begin
      head_left = 32'(u_dut.head_desc.lines) - 32'(u_dut.beat_index);
    end
    second_lines = 0;
    if (u_dut.desc_count == 2'd2) begin
      second_lines = 32'(u_dut.u_desc_fifo.mem_q[!u_dut.u_desc_fifo.rd_ptr_q][9:2]);  // lines field
    end
    newest_left = (u_dut.desc_count == 2'd2) ? second_lines : head_left;
    lines_held = head_left + second_lines + 32'(u_dut.chunk_lines);
  end

  lines_held_a :
  assert property (@(posedge clk) !rst_n || 32'(u_dut.lines_used) >= lines_held);

  chunk_words_a :
  assert property (@(posedge clk) !rst_n || 32'(u_dut.chunk_words) <= CHUNK_MAX_WORDS);

  // The open chunk's words fill its completed lines and the units gathered so far.
  gather_a :
  assert property (@(posedge clk)
      !rst_n || 16 * 32'(u_dut.chunk_lines) + 32'(u_dut.pos) == 3 * 32'(u_dut.chunk_words));

  queue_owned_a :
  assert property (@(posedge clk)
      !rst_n || 32'(u_dut.queue_count) <= newest_left + 32'(u_dut.chunk_lines));

  beat_index_a :
  assert property (@(posedge clk)
      !rst_n || (u_dut.desc_count == '0 ? u_dut.beat_index == '0
                 : (u_dut.beat_total == '0 || u_dut.beat_index < u_dut.beat_total)));

  queue_fits_a :
  assert property (@(posedge clk) !rst_n || 32'(u_dut.queue_base) + 32'(u_dut.lines_out) <= 4);

  queue_max_a :
  assert property (@(posedge clk) !rst_n || 32'(u_dut.queue_count) <= 4);

  ready_queue_a :
  assert property (@(posedge clk) !rst_n || !u_dut.word_ready || 32'(u_dut.queue_count) <= 2);

  desc_fifo_a :
  assert property (@(posedge clk)
      !rst_n || (u_dut.desc_count <= 2'd2
                 && u_dut.u_desc_fifo.wr_ptr_q == (u_dut.u_desc_fifo.rd_ptr_q ^ u_dut.desc_count[0])
                 && u_dut.u_desc_fifo.full_q == (u_dut.desc_count == 2'd2)
                 && u_dut.u_desc_fifo.empty_q == (u_dut.desc_count == '0)));

  ready_room_a :
  assert property (@(posedge clk)
      !rst_n || !u_dut.word_ready || 32'(u_dut.lines_used) + ROOM_MARGIN <= LINES);

endmodule
