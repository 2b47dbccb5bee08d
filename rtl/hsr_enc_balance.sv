// Balance FIFO of one substream: element bits in, 48-bit mux words out.
module hsr_enc_balance
  import hsr_pkg::*;
#(
    parameter int unsigned ELEM_W = 80,
    parameter int unsigned DEPTH  = 192  // words, 9,216 bits
) (
    input logic clk,
    input logic rst_n,
    // elements from the substream coder
    input logic elem_valid,
    input logic [ELEM_W-1:0] elem_bits,  // left-aligned, zero below the element
    input logic [ELEM_LEN_W-1:0] elem_len,
    input logic elem_line_last,
    // words to the mux-word model, [0] first
    output logic [1:0] word_ready,  // words that can be popped now
    output logic [1:0][MUX_WORD_W-1:0] word_data,
    input logic [1:0] word_pop,
    input logic line_done  // the model finished the line
);

  localparam int unsigned WORD_W = MUX_WORD_W;
  localparam int unsigned ACC_W = ELEM_W + WORD_W;
  localparam int unsigned ACC_BITS_W = $clog2(ACC_W + 1);
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned ENTRY_W = WORD_W + 1;  // word and last-of-line tag
  localparam int unsigned PREFETCH = 4;
  localparam int unsigned PREFETCH_W = $clog2(PREFETCH + 1);
  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_W = $clog2(DEPTH / BANKS);
  localparam int unsigned READ_W = 2;

  typedef struct packed {
    logic              last;
    logic [WORD_W-1:0] data;
  } entry_t;

  // WRITE SIDE
  // The accumulator gathers elements, and a word leaves it whenever 48 bits
  // are ready. The last element of a line also flushes the partial word, tagged.
  logic   [     ACC_W-1:0] acc;
  logic   [ACC_BITS_W-1:0] acc_bits;
  logic                    flush_pending;
  logic                    wr_en;
  logic                    wr_last;
  logic   [     ACC_W-1:0] acc_shifted;
  logic   [ACC_BITS_W-1:0] bits_after_write;
  logic                    flush_after_write;
  logic   [    ADDR_W-1:0] wr_ptr;
  entry_t                  wr_entry;

  assign wr_en = (acc_bits >= ACC_BITS_W'(WORD_W)) || (flush_pending && (acc_bits != '0));
  assign wr_last = flush_pending && (acc_bits <= ACC_BITS_W'(WORD_W));
  assign acc_shifted = wr_en ? (acc << WORD_W) : acc;
  assign bits_after_write = !wr_en ? acc_bits
                          : (acc_bits >= ACC_BITS_W'(WORD_W)) ? acc_bits - ACC_BITS_W'(WORD_W)
                          : '0;
  assign flush_after_write = flush_pending && (bits_after_write != '0);
  assign wr_entry = '{last: wr_last, data: acc[ACC_W-1-:WORD_W]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc           <= '0;
      acc_bits      <= '0;
      flush_pending <= 1'b0;
      wr_ptr        <= '0;
    end else begin
      if (elem_valid) begin
        acc      <= acc_shifted | ({elem_bits, {WORD_W{1'b0}}} >> bits_after_write);
        acc_bits <= bits_after_write + ACC_BITS_W'(elem_len);
      end else begin
        acc      <= acc_shifted;
        acc_bits <= bits_after_write;
      end
      flush_pending <= flush_after_write || (elem_valid && elem_line_last);
      if (wr_en) wr_ptr <= (wr_ptr == ADDR_W'(DEPTH - 1)) ? '0 : wr_ptr + 1'b1;
    end
  end

  // RAM
  // Even and odd words sit in two banks, so that two words can be read in one cycle.
  logic [ ADDR_W-1:0]              rd_ptr;
  logic [ ADDR_W-1:0]              rd_ptr_step;
  logic [ READ_W-1:0]              rd_count;  // words read this cycle
  logic [  BANKS-1:0]              bank_wr_en;
  logic [  BANKS-1:0]              bank_rd_en;
  logic [  BANKS-1:0][ BANK_W-1:0] bank_rd_addr;
  logic [  BANKS-1:0][ENTRY_W-1:0] bank_rd_data;
  logic [COUNT_W-1:0]              ram_count;

  assign rd_ptr_step = (rd_ptr == ADDR_W'(DEPTH - 1)) ? '0 : rd_ptr + 1'b1;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_wr_en[bank] = wr_en && (wr_ptr[0] == 1'(bank));
      bank_rd_en[bank] = (rd_ptr[0] == 1'(bank)) ? (rd_count != '0) : (rd_count == READ_W'(2));
      bank_rd_addr[bank] = (rd_ptr[0] == 1'(bank)) ? BANK_W'(rd_ptr >> 1) : BANK_W'(rd_ptr_step >> 1);
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    hsr_ram_1r1w #(
        .DEPTH(DEPTH / BANKS),
        .WIDTH(ENTRY_W)
    ) u_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (bank_wr_en[bank]),
        .wr_addr(BANK_W'(wr_ptr >> 1)),
        .wr_data(wr_entry),
        .rd_en  (bank_rd_en[bank]),
        .rd_addr(bank_rd_addr[bank]),
        .rd_data(bank_rd_data[bank])
    );
  end

  // PREFETCH
  // Up to four words wait in flops so that the model can take two in every cycle. The words
  // stay in their slots: landing words take the slots after the last, and a pop moves only
  // the one-hot head, so the pop reaches a few flops and none of the data.
  typedef logic [PREFETCH-1:0] slot_t;  // one-hot

  function automatic slot_t slot_step(input slot_t slot, input logic [1:0] steps);
    case (steps)
      2'd1: return {slot[PREFETCH-2:0], slot[PREFETCH-1]};
      2'd2: return {slot[PREFETCH-3:0], slot[PREFETCH-1:PREFETCH-2]};
      default: return slot;
    endcase
  endfunction

  function automatic entry_t slot_read(input entry_t [PREFETCH-1:0] slots, input slot_t slot);
    entry_t word;
    word = '0;
    for (int index = 0; index < PREFETCH; index++) begin
      word |= slots[index] & {ENTRY_W{slot[index]}};
    end
    return word;
  endfunction

  entry_t [PREFETCH-1:0] prefetch;
  slot_t head_slot;
  slot_t land_slot;
  entry_t head_word;
  entry_t second_word;
  logic [PREFETCH_W-1:0] prefetch_count;
  logic [READ_W-1:0] landing;  // words read in the cycle before
  logic landing_bank;  // bank of the first of them
  logic zero_mode;  // tagged word gone: the rest of the line reads zero
  logic [1:0] prefetch_pop;
  logic popped_last;
  logic [PREFETCH_W-1:0] count_after_pop;
  logic [2:0][READ_W-1:0] read_after_pop;  // [p]: words read after a pop of p words

  slot_t land_second_slot;

  assign land_second_slot = slot_step(land_slot, 2'd1);
  assign head_word = slot_read(prefetch, head_slot);
  assign second_word = slot_read(prefetch, slot_step(head_slot, 2'd1));

  always_comb begin
    prefetch_pop = '0;
    if (!zero_mode) begin
      if (word_pop == 2'd1) prefetch_pop = 2'd1;
      else if (word_pop == 2'd2) prefetch_pop = head_word.last ? 2'd1 : 2'd2;
    end
  end

  // Reads for each pop are formed from flops, and the late pop picks one. So does the RAM count
  // after each of them, which keeps its adder off the pop.
  logic [2:0][PREFETCH_W:0] room;  // [p]: free slots after a pop of p words
  logic [2:0][ COUNT_W-1:0] count_after_read;  // [p]: RAM count after a pop of p words

  always_comb begin
    for (int popped = 0; popped < 3; popped++) begin
      room[popped] = (PREFETCH_W + 1)'(PREFETCH + popped) - (PREFETCH_W + 1)'(prefetch_count)
                   - (PREFETCH_W + 1)'(landing);
      if ((room[popped] >= (PREFETCH_W + 1)'(2)) && (ram_count >= COUNT_W'(2))) begin
        read_after_pop[popped] = READ_W'(2);
      end else if ((room[popped] != '0) && (ram_count != '0)) begin
        read_after_pop[popped] = READ_W'(1);
      end else begin
        read_after_pop[popped] = '0;
      end
      count_after_read[popped] = ram_count + COUNT_W'(wr_en) - COUNT_W'(read_after_pop[popped]);
    end
  end

  assign popped_last = ((prefetch_pop != '0) && head_word.last)
                     || ((prefetch_pop == 2'd2) && second_word.last);
  assign count_after_pop = prefetch_count - PREFETCH_W'(prefetch_pop);
  always_comb begin
    case (prefetch_pop)
      2'd0: rd_count = read_after_pop[0];
      2'd1: rd_count = read_after_pop[1];
      default: rd_count = read_after_pop[2];
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr         <= '0;
      ram_count      <= '0;
      landing        <= '0;
      landing_bank   <= 1'b0;
      prefetch_count <= '0;
      zero_mode      <= 1'b0;
      head_slot      <= slot_t'(1);
      land_slot      <= slot_t'(1);
    end else begin
      case (rd_count)
        READ_W'(1): rd_ptr <= rd_ptr_step;
        READ_W'(2): rd_ptr <= (rd_ptr_step == ADDR_W'(DEPTH - 1)) ? '0 : rd_ptr_step + 1'b1;
        default: rd_ptr <= rd_ptr;
      endcase
      case (prefetch_pop)
        2'd0: ram_count <= count_after_read[0];
        2'd1: ram_count <= count_after_read[1];
        default: ram_count <= count_after_read[2];
      endcase
      landing        <= rd_count;
      landing_bank   <= rd_ptr[0];
      prefetch_count <= count_after_pop + PREFETCH_W'(landing);
      zero_mode      <= !line_done && (zero_mode || popped_last);
      head_slot      <= slot_step(head_slot, prefetch_pop);
      land_slot      <= slot_step(land_slot, landing);
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < PREFETCH; slot++) begin
      if ((landing != '0) && land_slot[slot]) prefetch[slot] <= bank_rd_data[landing_bank];
      if ((landing == READ_W'(2)) && land_second_slot[slot]) begin
        prefetch[slot] <= bank_rd_data[!landing_bank];
      end
    end
  end

  // MODEL VIEW
  always_comb begin
    if (zero_mode) word_ready = 2'd2;
    else if ((prefetch_count != '0) && head_word.last) word_ready = 2'd2;
    else if (prefetch_count >= PREFETCH_W'(2)) word_ready = 2'd2;
    else word_ready = 2'(prefetch_count);
  end

  assign word_data[0] = zero_mode ? '0 : head_word.data;
  assign word_data[1] = (zero_mode || head_word.last) ? '0 : second_word.data;

endmodule
