// Rate buffer: mux words gathered into 256-bit chunk beats until the packer sends them.
module hsr_enc_ratebuf
  import hsr_pkg::*;
#(
    parameter int unsigned LINES      = 256,
    parameter int unsigned DESC_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,
    input hsr_cfg_t cfg_bank[2],
    // mux words from the model
    input logic [2:0] word_count,
    input logic [2*NUM_SUBSTREAMS-1:0][MUX_WORD_W-1:0] word_data,
    input logic chunk_start,
    input logic chunk_row_first,
    input logic chunk_frame_first,
    input logic chunk_parity,
    input logic chunk_end,
    input logic chunk_release,  // the deadline of the oldest chunk not yet released
    output logic word_ready,
    // complete chunks to the packer
    output logic chunk_valid,
    output logic [LINE_BITS_W-1:0] chunk_bits,
    output logic chunk_first,  // first chunk of a frame
    output logic chunk_bank,
    input logic beat_req,
    output logic beat_gnt,
    output logic beat_valid,  // the cycle after the grant
    output logic [CHUNK_BUS_W-1:0] beat_data
);

  localparam int unsigned UNIT_W = 16;
  localparam int unsigned LINE_UNITS = CHUNK_BUS_W / UNIT_W;
  localparam int unsigned WORD_UNITS = MUX_WORD_W / UNIT_W;
  localparam int unsigned IN_WORDS = 2 * NUM_SUBSTREAMS;
  localparam int unsigned IN_UNITS = IN_WORDS * WORD_UNITS;
  localparam int unsigned MERGED_LINES = 3;
  localparam int unsigned POS_W = $clog2(LINE_UNITS);
  localparam int unsigned END_W = $clog2(LINE_UNITS + IN_UNITS + 1);
  localparam int unsigned QUEUE_DEPTH = 4;  // lines
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned ADDR_W = $clog2(LINES);
  localparam int unsigned LINE_COUNT_W = $clog2(LINES + 1);
  localparam int unsigned CHUNK_LINES_W = 8;
  localparam int unsigned CHUNK_WORDS_W = 10;
  localparam int unsigned ROOM_MARGIN = 4;  // lines
  localparam int unsigned QUEUE_MARGIN = 2;  // lines
  localparam int unsigned FRAC_W = 4;
  localparam int unsigned RELEASE_W = 3;

  typedef struct packed {
    logic [LINE_BITS_W-1:0]   bits;
    logic [CHUNK_LINES_W-1:0] lines;
    logic                     first;
    logic                     bank;
  } desc_t;

  // CHUNK BUDGET
  // B(L) is the integer part of W x bpp_x16 / 16 plus the carry of a 4-bit
  // fraction that is cleared at the first line of each slice row.
  logic [       FRAC_W-1:0] fraction;
  logic [       FRAC_W-1:0] fraction_start;
  logic [WIDTH_W+BPP_W-1:0] width_bpp;
  logic [         FRAC_W:0] fraction_sum;
  logic [  LINE_BITS_W-1:0] budget;
  logic [  LINE_BITS_W-1:0] budget_q;
  logic                     first_q;
  logic                     bank_q;

  assign width_bpp = cfg_bank[chunk_parity].width_bpp;
  assign fraction_start = chunk_row_first ? '0 : fraction;
  assign fraction_sum = {1'b0, fraction_start} + {1'b0, width_bpp[FRAC_W-1:0]};
  assign budget = LINE_BITS_W'(width_bpp >> FRAC_W) + LINE_BITS_W'(fraction_sum[FRAC_W]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fraction <= '0;
    else if (chunk_start) fraction <= fraction_sum[FRAC_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (chunk_start) begin
      budget_q <= budget;
      first_q  <= chunk_frame_first;
      bank_q   <= chunk_parity;
    end
  end

  // GATHER
  // Words land at 16-bit unit positions of the current beat in bus order, the
  // first bit of the stream at bit 7 of byte lane 0. Six words can complete two
  // lines, and a chunk end a third.
  logic [             LINE_UNITS-1:0][UNIT_W-1:0] acc;
  logic [                  POS_W-1:0]             pos;
  logic [               IN_UNITS-1:0][UNIT_W-1:0] in_units;
  logic [                  END_W-1:0]             in_total;
  logic [                  END_W-1:0]             end_units;
  logic [MERGED_LINES*LINE_UNITS-1:0][UNIT_W-1:0] merged;
  logic [                        1:0]             lines_full;
  logic                                           line_partial_end;
  logic [                        1:0]             lines_out;
  logic [          CHUNK_LINES_W-1:0]             chunk_lines;
  logic [          CHUNK_WORDS_W-1:0]             chunk_words;

  always_comb begin
    for (int word = 0; word < IN_WORDS; word++) begin
      for (int unit = 0; unit < WORD_UNITS; unit++) begin
        in_units[word*WORD_UNITS+unit] = {
          word_data[word][MUX_WORD_W-1-UNIT_W*unit-8-:8],
          word_data[word][MUX_WORD_W-1-UNIT_W*unit-:8]
        };
      end
    end
  end

  assign in_total  = END_W'(WORD_UNITS) * END_W'(word_count);
  assign end_units = END_W'(pos) + in_total;

  always_comb begin
    merged = '0;
    for (int unit = 0; unit < LINE_UNITS; unit++) merged[unit] = acc[unit];
    for (int unit = 0; unit < LINE_UNITS + IN_UNITS; unit++) begin
      for (int in = 0; in < IN_UNITS; in++) begin
        if ((END_W'(pos) + END_W'(in) == END_W'(unit)) && (END_W'(in) < in_total)) begin
          merged[unit] = in_units[in];
        end
      end
    end
  end

  assign lines_full = 2'(end_units >> POS_W);
  assign line_partial_end = chunk_end && (end_units[POS_W-1:0] != '0);
  assign lines_out = lines_full + 2'(line_partial_end);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc         <= '0;
      pos         <= '0;
      chunk_lines <= '0;
      chunk_words <= '0;
    end else begin
      if (chunk_end) begin
        acc <= '0;
        pos <= '0;
      end else begin
        case (lines_full)
          2'd0: acc <= merged[0+:LINE_UNITS];
          2'd1: acc <= merged[LINE_UNITS+:LINE_UNITS];
          default: acc <= merged[2*LINE_UNITS+:LINE_UNITS];
        endcase
        pos <= end_units[POS_W-1:0];
      end
      if (chunk_end) begin
        chunk_lines <= '0;
        chunk_words <= '0;
      end else begin
        chunk_lines <= chunk_lines + CHUNK_LINES_W'(lines_out);
        chunk_words <= chunk_words + CHUNK_WORDS_W'(word_count);
      end
    end
  end

  // WRITE QUEUE
  // The RAM writes one line a cycle ahead of any read, so the queue drains while lines arrive
  // at under one a cycle on average, and word_ready keeps room for two more cycles of words.
  logic [QUEUE_DEPTH-1:0][CHUNK_BUS_W-1:0] queue_data;
  logic [    QUEUE_W-1:0]                  queue_count;
  logic [    QUEUE_W-1:0]                  queue_base;
  logic [    QUEUE_W-1:0]                  queue_next;
  logic                                    queue_pop;
  logic [     ADDR_W-1:0]                  wr_line;
  logic                                    desc_push;

  assign queue_pop  = queue_count != '0;
  assign queue_base = queue_count - QUEUE_W'(queue_pop);
  assign queue_next = queue_base + QUEUE_W'(lines_out);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count <= '0;
      wr_line     <= '0;
    end else begin
      queue_count <= queue_next;
      if (queue_pop) wr_line <= wr_line + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      if (queue_pop && (slot + 1 < QUEUE_DEPTH))
        queue_data[slot] <= queue_data[(slot+1)%QUEUE_DEPTH];
      for (int line = 0; line < MERGED_LINES; line++) begin
        if ((2'(line) < lines_out) && (32'(queue_base) + line == slot)) begin
          queue_data[slot] <= merged[line*LINE_UNITS+:LINE_UNITS];
        end
      end
    end
  end

  // The descriptor is pushed at the chunk end, while its last lines may still wait in the write
  // queue. The packer reads only in a cycle without a write, when the queue is empty, so no read
  // can pass a line that is still queued.
  desc_t desc_new;

  assign desc_push = chunk_end;
  assign desc_new = '{
          bits: budget_q,
          lines: chunk_lines + CHUNK_LINES_W'(lines_out),
          first: first_q,
          bank: bank_q
      };

  // DESCRIPTORS
  desc_t                            head_desc;
  logic                             desc_full;
  logic                             desc_empty;
  logic                             desc_pop;
  logic  [$clog2(DESC_DEPTH+1)-1:0] desc_count;

  hsr_fifo #(
      .WIDTH($bits(desc_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (desc_push),
      .push_data(desc_new),
      .full     (desc_full),
      .pop      (desc_pop),
      .pop_data (head_desc),
      .empty    (desc_empty),
      .count    (desc_count)
  );

  // RAM
  logic [      ADDR_W-1:0] rd_line;
  logic [LINE_COUNT_W-1:0] lines_used;  // in the RAM and the write queue
  logic                    ram_read;
  logic [ CHUNK_BUS_W-1:0] ram_rdata;

  hsr_ram_sp #(
      .DEPTH(LINES),
      .WIDTH(CHUNK_BUS_W)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (queue_pop || ram_read),
      .we   (queue_pop),
      .addr (queue_pop ? wr_line : rd_line),
      .wdata(queue_data[0]),
      .rdata(ram_rdata)
  );

  // RELEASE
  // The packer sees a complete chunk only once its deadline has passed. Releases count ahead of
  // the descriptors, so a chunk that its deadline finds incomplete goes as soon as it is.
  logic [RELEASE_W-1:0] released;  // releases of chunks not yet read

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) released <= '0;
    else released <= released + RELEASE_W'(chunk_release) - RELEASE_W'(desc_pop);
  end

  // READ SIDE
  // Beats past the chunk's data lines are the zero padding up to B(L).
  logic [CHUNK_LINES_W-1:0] beat_index;
  logic [CHUNK_LINES_W-1:0] beat_total;
  logic                     beat_zero;

  assign chunk_valid = !desc_empty && (released != '0);
  assign chunk_bits = head_desc.bits;
  assign chunk_first = head_desc.first;
  assign chunk_bank = head_desc.bank;
  assign beat_total = CHUNK_LINES_W'((32'(head_desc.bits) + CHUNK_BUS_W - 1) >> $clog2(
      CHUNK_BUS_W
  ));
  assign beat_gnt = beat_req && chunk_valid && !queue_pop;
  assign ram_read = beat_gnt && (beat_index < head_desc.lines);
  assign desc_pop = beat_gnt && (beat_index == beat_total - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_line    <= '0;
      beat_index <= '0;
      beat_valid <= 1'b0;
      beat_zero  <= 1'b0;
      lines_used <= '0;
    end else begin
      if (ram_read) rd_line <= rd_line + 1'b1;
      if (desc_pop) beat_index <= '0;
      else if (beat_gnt) beat_index <= beat_index + 1'b1;
      beat_valid <= beat_gnt;
      if (beat_gnt) beat_zero <= !ram_read;
      lines_used <= lines_used + LINE_COUNT_W'(lines_out) - LINE_COUNT_W'(ram_read);
    end
  end

  assign beat_data = beat_zero ? '0 : ram_rdata;

  // ROOM
  // Words already on their way from the model land one cycle after word_ready. Two cycles of
  // words complete at most four lines, because two whole lines leave at most one unit behind.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) word_ready <= 1'b0;
    else begin
      word_ready <= (32'(lines_used) + 32'(lines_out) + ROOM_MARGIN <= LINES)
                 && (32'(queue_next) + QUEUE_MARGIN <= QUEUE_DEPTH)
                 && (32'(desc_count) + 32'(chunk_end) < DESC_DEPTH);
    end
  end

  logic unused_desc;
  assign unused_desc = desc_full;

endmodule
