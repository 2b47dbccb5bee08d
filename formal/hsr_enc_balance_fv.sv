// Proof harness of the balance FIFO: occupancy within capacity, bit order and zero padding.
module hsr_enc_balance_fv
  import hsr_pkg::*;
#(
    parameter int unsigned ELEM_W = 80,
    parameter int unsigned DEPTH  = 4,   // words
    parameter int unsigned LEN_MAX = 73,  // longest element
    parameter int unsigned QUEUE_MAX = SSM_DELAY + 4,  // elements queued for the model
    parameter bit ORDER = 1'b1  // prove the bit order, or else the occupancy by induction
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  elem_valid,
    input logic [    ELEM_W-1:0] elem_bits,
    input logic [ELEM_LEN_W-1:0] elem_len,
    input logic                  elem_line_last,
    input logic [           1:0] word_pop,
    input logic                  line_done,
    input logic                  group_step,  // the model finishes its oldest group
    input logic [ELEM_LEN_W-1:0] step_len
);

  localparam int unsigned WORD_W = MUX_WORD_W;
  localparam int unsigned BITS_W = 16;  // bit positions and occupancy
  localparam int unsigned PREFETCH = 4;

  // RESET
  logic fv_first = 1'b1;

  always_ff @(posedge clk) fv_first <= 1'b0;

  always_comb begin
    if (fv_first) assume (!rst_n);
    else assume (rst_n);
  end

  // UNIT
  logic [1:0] word_ready;
  logic [1:0][WORD_W-1:0] word_data;

  hsr_enc_balance #(
      .ELEM_W(ELEM_W),
      .DEPTH (DEPTH)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .elem_valid    (elem_valid),
      .elem_bits     (elem_bits),
      .elem_len      (elem_len),
      .elem_line_last(elem_line_last),
      .word_ready    (word_ready),
      .word_data     (word_data),
      .word_pop      (word_pop),
      .line_done     (line_done)
  );

  // OCCUPANCY
  // Bits held, counting the zero fill of a line's last word from the element that ends the line.
  logic [BITS_W-1:0] push_offset;  // bits of the current line modulo 48
  logic [BITS_W-1:0] push_fill;
  logic [BITS_W-1:0] held_bits;
  logic [BITS_W-1:0] held_next;
  logic [BITS_W-1:0] offset_sum;
  logic [BITS_W-1:0] offset_word;  // offset_sum modulo 48
  logic [       1:0] data_pop;  // popped words that carry data, not zero-mode reads
  logic [       1:0] elem_recent;  // elements in the last two cycles

  assign offset_sum = push_offset + BITS_W'(elem_len);
  assign offset_word = (offset_sum >= BITS_W'(2 * WORD_W)) ? offset_sum - BITS_W'(2 * WORD_W)
                     : (offset_sum >= BITS_W'(WORD_W)) ? offset_sum - BITS_W'(WORD_W) : offset_sum;
  assign push_fill = (elem_line_last && offset_word != '0) ? BITS_W'(WORD_W) - offset_word : '0;
  assign data_pop = u_dut.zero_mode ? 2'd0 : 2'(u_dut.prefetch_pop);
  assign held_next = held_bits + (elem_valid ? BITS_W'(elem_len) + push_fill : '0)
                   - BITS_W'(WORD_W) * BITS_W'(data_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_offset <= '0;
      held_bits   <= '0;
      elem_recent <= '0;
    end else begin
      if (elem_valid) push_offset <= elem_line_last ? '0 : offset_word;
      held_bits   <= held_next;
      elem_recent <= {elem_recent[0], elem_valid};
    end
  end

  // ENVIRONMENT
  // The coder sends one element per group and groups are at least three cycles apart. The model
  // pops only ready words and ends a line after its last word. Any pop timing is allowed, so
  // the mux-word model's step rule needs no assumption of its own here.
  always_comb begin
    if (!fv_first) begin
      assume (!elem_valid || (elem_len >= 1 && elem_len <= ELEM_LEN_W'(LEN_MAX)));
      assume (!elem_valid || elem_recent == '0);
      assume (word_pop <= word_ready);
      assume (!line_done || u_dut.zero_mode || u_dut.popped_last);
    end
  end

  // The bit order runs on a FIFO of four words, two in each bank, whose capacity the environment keeps.
  if (ORDER) begin : g_capacity
    always_comb begin
      if (!fv_first)
        assume (!elem_valid || 32'(held_bits) + 32'(elem_len) + 32'(push_fill) <= DEPTH * WORD_W);
    end
  end

  // MUX-WORD MODEL
  // For the occupancy the capacity is not assumed but follows from the model. The coders stall
  // with at most QUEUE_MAX elements queued behind the model (the stall level and one group in
  // the coders). The model pops every word of a group before it steps the group, so after a
  // step the FIFO holds only bits of queued elements and the zero fill of their line ends. A
  // line holds at least 96 groups, so at most two line ends are queued.
  logic [BITS_W-1:0] queued;
  logic [BITS_W-1:0] queued_bits;
  logic [       1:0] ends_queued;
  logic [BITS_W-1:0] queued_next;
  logic [BITS_W-1:0] queued_bits_next;
  logic [       1:0] ends_next;

  assign queued_next = queued + BITS_W'(elem_valid) - BITS_W'(group_step);
  assign queued_bits_next = queued_bits + (elem_valid ? BITS_W'(elem_len) : '0)
                          - (group_step ? BITS_W'(step_len) : '0);
  assign ends_next = ends_queued + 2'(elem_valid && elem_line_last) - 2'(line_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued      <= '0;
      queued_bits <= '0;
      ends_queued <= '0;
    end else begin
      queued      <= queued_next;
      queued_bits <= queued_bits_next;
      ends_queued <= ends_next;
    end
  end

  if (!ORDER) begin : g_model
    always_comb begin
      if (!fv_first) begin
        assume (!elem_valid || queued < BITS_W'(QUEUE_MAX) || group_step);
        assume (!group_step || queued != '0);
        assume (!group_step || (step_len >= 1 && step_len <= ELEM_LEN_W'(LEN_MAX)));
        assume (!group_step || 32'(queued_bits) >= 32'(step_len) + 32'(queued) - 1);
        assume (!group_step || 32'(queued_bits) <= 32'(step_len) + (32'(queued) - 1) * LEN_MAX);
        assume (!line_done || (group_step && ends_queued != '0));
        assume (!(elem_valid && elem_line_last) || ends_queued < 2'd2 || line_done);
        assume (!group_step
                || 32'(held_next) <= 32'(queued_bits_next) + (WORD_W - 1) * 32'(ends_next));
      end
    end
  end

  // Element bits below the length are zero.
  always_comb begin
    for (int bit_index = 0; bit_index < ELEM_W; bit_index++) begin
      if (ELEM_W - bit_index > 32'(elem_len)) assume (!elem_valid || !elem_bits[bit_index]);
    end
  end

  // CAPACITY PROPERTIES
  a_ram_room :
  assert property (@(posedge clk) !(rst_n && u_dut.wr_en) || 32'(u_dut.ram_count) < DEPTH);

  a_ram_address :
  assert property (@(posedge clk)
      !(rst_n && u_dut.wr_en)
      || ((u_dut.rd_count == '0 || u_dut.wr_ptr != u_dut.rd_ptr)
          && (u_dut.rd_count != 2'd2 || u_dut.wr_ptr != u_dut.rd_ptr_step)));

  a_ram_count :
  assert property (@(posedge clk) !rst_n || 32'(u_dut.ram_count) <= DEPTH);

  a_ram_not_empty :
  assert property (@(posedge clk) !rst_n || 32'(u_dut.rd_count) <= 32'(u_dut.ram_count));

  a_prefetch_room :
  assert property (@(posedge clk) !rst_n || 32'(u_dut.count_after_pop) + 32'(u_dut.landing) <= PREFETCH);

  a_accumulator_room :
  assert property (@(posedge clk)
      !(rst_n && elem_valid) || (32'(u_dut.bits_after_write) < WORD_W && !u_dut.flush_after_write));

  a_pop_ready :
  assert property (@(posedge clk) !rst_n || 32'(u_dut.prefetch_pop) <= 32'(u_dut.prefetch_count));

  if (!ORDER) begin : g_induction
    // Invariants that carry the occupancy proof through induction. Every held bit is in a RAM word,
    // the word being read, a prefetch word or the accumulator, and the fill of a line's last word
    // is counted while the accumulator flushes.
    logic [31:0] acc_fill;
    logic [31:0] held_words;

    assign acc_fill = (u_dut.flush_pending && 32'(u_dut.acc_bits) % WORD_W != 0)
                    ? WORD_W - 32'(u_dut.acc_bits) % WORD_W : 0;
    assign held_words = 32'(u_dut.ram_count) + 32'(u_dut.landing) + 32'(u_dut.prefetch_count);

    a_held_bits :
    assert property (@(posedge clk)
        !rst_n || (32'(held_bits) == WORD_W * held_words + 32'(u_dut.acc_bits) + acc_fill
                   && 32'(held_bits) <= DEPTH * WORD_W));

    a_line_offset :
    assert property (@(posedge clk)
        !rst_n || (u_dut.flush_pending ? push_offset == '0
                   : 32'(push_offset) == 32'(u_dut.acc_bits) % WORD_W));

    a_ram_pointers :
    assert property (@(posedge clk)
        !rst_n || (32'(u_dut.rd_ptr) < DEPTH
                   && 32'(u_dut.wr_ptr) == (32'(u_dut.rd_ptr) + 32'(u_dut.ram_count)) % DEPTH));

    a_prefetch_count :
    assert property (@(posedge clk) !rst_n || 32'(u_dut.prefetch_count) + 32'(u_dut.landing) <= PREFETCH);

    a_queue :
    assert property (@(posedge clk)
        !rst_n || (32'(queued) <= QUEUE_MAX && 32'(queued) <= 32'(queued_bits)
                   && 32'(queued_bits) <= 32'(queued) * LEN_MAX && ends_queued <= 2'd2));

    a_held_queued :
    assert property (@(posedge clk)
        !rst_n || 32'(held_bits) <= 32'(queued_bits) + (WORD_W - 1) * 32'(ends_queued));

    a_accumulator_drain :
    assert property (@(posedge clk)
        !rst_n || 32'(u_dut.acc_bits) <= (elem_recent[0] ? LEN_MAX + WORD_W - 1
                                          : elem_recent[1] ? LEN_MAX - 1 : WORD_W - 1));
  end

  // BIT ORDER
  // The bit pushed at a chosen position of line 0 or 1 is popped at that position, and
  // positions past the line's data read zero. Line counts stop at 2.
  if (ORDER) begin : g_order
    logic [BITS_W-1:0] track_pos;  // held without reset: any position and line
    logic [       1:0] track_line;
    logic [       1:0] push_line;
    logic [       1:0] pop_line;
    logic [BITS_W-1:0] push_pos;
    logic [BITS_W-1:0] pop_pos;
    logic              track_seen;
    logic              track_value;
    logic              line_pushed;  // the tracked line's last element is in
    logic              track_hit;
    logic [BITS_W-1:0] hit_offset;
    logic              pop_hit0;
    logic              pop_hit1;
    logic              pop_bit0;
    logic              pop_bit1;
    logic              expect_bit;

    always_ff @(posedge clk) begin
      track_pos  <= track_pos;
      track_line <= track_line;
    end

    always_comb assume (track_line < 2'd2);

    assign track_hit = elem_valid && push_line == track_line && !line_pushed
                     && track_pos >= push_pos && track_pos < push_pos + BITS_W'(elem_len);
    assign hit_offset = track_pos - push_pos;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        push_line   <= '0;
        push_pos    <= '0;
        track_seen  <= 1'b0;
        line_pushed <= 1'b0;
      end else if (elem_valid) begin
        push_pos <= elem_line_last ? '0 : push_pos + BITS_W'(elem_len);
        if (elem_line_last && push_line != 2'd2) push_line <= push_line + 1'b1;
        if (track_hit) track_seen <= 1'b1;
        if (elem_line_last && push_line == track_line) line_pushed <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (track_hit) track_value <= elem_bits[ELEM_W-1-hit_offset];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pop_line <= '0;
        pop_pos  <= '0;
      end else if (line_done) begin
        if (pop_line != 2'd2) pop_line <= pop_line + 1'b1;
        pop_pos  <= '0;
      end else begin
        pop_pos <= pop_pos + BITS_W'(WORD_W) * BITS_W'(word_pop);
      end
    end

    assign pop_hit0 = word_pop != '0 && pop_line == track_line
                    && track_pos >= pop_pos && track_pos < pop_pos + BITS_W'(WORD_W);
    assign pop_hit1 = word_pop == 2'd2 && pop_line == track_line
                    && track_pos >= pop_pos + BITS_W'(WORD_W) && track_pos < pop_pos + BITS_W'(2 * WORD_W);
    assign pop_bit0 = word_data[0][WORD_W-1-(track_pos-pop_pos)];
    assign pop_bit1 = word_data[1][2*WORD_W-1-(track_pos-pop_pos)];
    assign expect_bit = track_seen ? track_value : 1'b0;

    a_order_first :
    assert property (@(posedge clk) !(rst_n && pop_hit0) || (track_seen || line_pushed) && pop_bit0 == expect_bit);

    a_order_second :
    assert property (@(posedge clk) !(rst_n && pop_hit1) || (track_seen || line_pushed) && pop_bit1 == expect_bit);
  end

endmodule
