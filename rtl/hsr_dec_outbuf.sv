// Decoded pixels of one slice engine, gathered into beats for the raster output.
module hsr_dec_outbuf
  import hsr_pkg::*;
#(
    parameter int unsigned PIXELS_PER_BEAT = 8,
    parameter int unsigned DEPTH = 128,  // words of PIXELS_PER_BEAT pixels
    parameter int unsigned LEVEL_W = $clog2(DEPTH * PIXELS_PER_BEAT + 1)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               frame_abort,       // drops the abandoned frame
    input  logic                               abort_parity,
    // pixels from the decoder back, one a cycle
    input  logic                               wr_en,
    input  hsr_bus_pix_t                       wr_pix,
    input  logic                               wr_line_first,
    input  logic                               wr_frame_first,
    input  logic                               wr_parity,
    // one word to the raster output, data in the next cycle
    input  logic                               rd_en,
    output hsr_bus_pix_t [PIXELS_PER_BEAT-1:0] rd_data,
    output logic                               rd_avail,          // a complete word is unread
    output logic         [        LEVEL_W-1:0] level,             // pixels written, not read
    // line starts, in order
    output logic                               line_valid,
    output logic                               line_frame_first,
    output logic                               line_parity,
    input  logic                               line_pop
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned WORD_W = PIXEL_W * PIXELS_PER_BEAT;
  localparam int unsigned LANE_W = (PIXELS_PER_BEAT > 1) ? $clog2(PIXELS_PER_BEAT) : 1;
  localparam int unsigned WORDS_W = $clog2(DEPTH + 1);
  // A narrow slice can have several line starts in the buffer at once.
  localparam int unsigned LINE_MAX = (DEPTH * PIXELS_PER_BEAT) / MIN_SLICE_WIDTH + 2;
  localparam int unsigned LINE_DEPTH = 2 ** $clog2(LINE_MAX);
  localparam int unsigned LINE_PTR_W = $clog2(LINE_DEPTH);

  // NEWEST FRAME
  logic tail_valid;  // first pixel of the newest frame written since the last abort
  logic tail_parity;
  logic tail_open;  // its first line start not yet popped
  logic [ADDR_W-1:0] tail_addr;
  logic [LINE_PTR_W-1:0] tail_line;
  logic [WORDS_W-1:0] tail_words;
  logic [LEVEL_W-1:0] tail_pixels;
  logic [LINE_PTR_W:0] tail_lines;
  logic tail_drop;
  logic drop_tail;  // the newest frame is dropped, older lines stay
  logic drop_all;  // the raster output has begun the dropped frame
  logic wr_keep;  // a pixel written, none of the abandoned frame in the abort

  // GATHER
  hsr_bus_pix_t [PIXELS_PER_BEAT-1:0] gather_pix;
  logic [LANE_W-1:0] gather_lane;
  logic word_done;
  logic [ADDR_W-1:0] wr_addr;
  logic [ADDR_W-1:0] rd_addr;
  hsr_bus_pix_t [PIXELS_PER_BEAT-1:0] word_data;

  assign wr_keep   = wr_en && !(frame_abort && (wr_parity == abort_parity));
  assign word_done = wr_keep && (gather_lane == LANE_W'(PIXELS_PER_BEAT - 1));

  always_comb begin
    word_data = gather_pix;
    word_data[gather_lane] = wr_pix;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_lane <= '0;
    end else if (drop_tail || drop_all) begin
      gather_lane <= '0;
    end else if (wr_keep) begin
      gather_lane <= word_done ? '0 : gather_lane + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_keep) begin
      gather_pix[gather_lane] <= wr_pix;
    end
  end

  // ADDRESSES AND LEVELS
  logic [WORDS_W-1:0] words_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_addr <= '0;
      rd_addr <= '0;
      words_ready <= '0;
      level <= '0;
    end else if (drop_all) begin
      wr_addr <= '0;
      rd_addr <= '0;
      words_ready <= '0;
      level <= '0;
    end else if (drop_tail) begin
      wr_addr <= tail_addr;
      if (rd_en) begin
        rd_addr <= (rd_addr == ADDR_W'(DEPTH - 1)) ? '0 : rd_addr + 1'b1;
      end
      words_ready <= words_ready - tail_words - WORDS_W'(rd_en);
      level <= level - tail_pixels - (rd_en ? LEVEL_W'(PIXELS_PER_BEAT) : '0);
    end else begin
      if (word_done) begin
        wr_addr <= (wr_addr == ADDR_W'(DEPTH - 1)) ? '0 : wr_addr + 1'b1;
      end
      if (rd_en) begin
        rd_addr <= (rd_addr == ADDR_W'(DEPTH - 1)) ? '0 : rd_addr + 1'b1;
      end
      words_ready <= words_ready + WORDS_W'(word_done) - WORDS_W'(rd_en);
      level <= level + LEVEL_W'(wr_keep) - (rd_en ? LEVEL_W'(PIXELS_PER_BEAT) : '0);
    end
  end

  assign rd_avail = (words_ready != '0);

  hsr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (word_done),
      .wr_addr(wr_addr),
      .wr_data(word_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // LINE STARTS
  logic [LINE_DEPTH-1:0][1:0] line_info;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LINE_DEPTH-1:0] line_parities;  // read by the checker
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LINE_PTR_W-1:0] line_wr_ptr;
  logic [LINE_PTR_W-1:0] line_rd_ptr;
  logic [LINE_PTR_W:0] line_count;
  logic line_push;

  assign line_push = wr_keep && wr_line_first;
  assign line_valid = (line_count != '0);
  assign line_frame_first = line_info[line_rd_ptr][1];
  assign line_parity = line_info[line_rd_ptr][0];

  always_comb begin
    for (int i = 0; i < LINE_DEPTH; i++) begin
      line_parities[i] = line_info[i][0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_wr_ptr <= '0;
      line_rd_ptr <= '0;
      line_count  <= '0;
    end else if (drop_all) begin
      line_wr_ptr <= '0;
      line_rd_ptr <= '0;
      line_count  <= '0;
    end else if (drop_tail) begin
      line_wr_ptr <= tail_line;
      if (line_pop) begin
        line_rd_ptr <= line_rd_ptr + 1'b1;
      end
      line_count <= line_count - tail_lines - ($bits(line_count))'(line_pop);
    end else begin
      if (line_push) begin
        line_wr_ptr <= line_wr_ptr + 1'b1;
      end
      if (line_pop) begin
        line_rd_ptr <= line_rd_ptr + 1'b1;
      end
      line_count <= line_count + ($bits(line_count))'(line_push) - ($bits(line_count))'(line_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (line_push) begin
      line_info[line_wr_ptr] <= {wr_frame_first, wr_parity};
    end
  end

  // FRAME ABORT
  // Frames leave in order, so the abandoned frame is the newest one and sits behind every older
  // line. Its first word starts at lane 0 because a slice line is whole words. Once the raster
  // output has popped its first line, the older frames have left and the buffer is emptied.
  // A pixel of the abandoned frame written in the abort cycle is dropped, and a first pixel of
  // an older frame written then finds the buffer empty and goes ahead.
  logic frame_push;

  assign frame_push = wr_keep && wr_line_first && wr_frame_first;
  assign tail_drop  = frame_abort && tail_valid && (tail_parity == abort_parity);
  assign drop_tail  = tail_drop && tail_open;
  assign drop_all   = tail_drop && !tail_open && !frame_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_valid  <= 1'b0;
      tail_parity <= 1'b0;
      tail_open   <= 1'b0;
      tail_addr   <= '0;
      tail_line   <= '0;
      tail_words  <= '0;
      tail_pixels <= '0;
      tail_lines  <= '0;
    end else if (drop_tail || drop_all) begin
      tail_valid <= 1'b0;
      tail_open  <= 1'b0;
    end else if (frame_push) begin
      tail_valid  <= 1'b1;
      tail_parity <= wr_parity;
      tail_open   <= 1'b1;
      tail_addr   <= wr_addr;
      tail_line   <= line_wr_ptr;
      tail_words  <= WORDS_W'(word_done);
      tail_pixels <= LEVEL_W'(1);
      tail_lines  <= (LINE_PTR_W + 1)'(1);
    end else if (tail_open) begin
      tail_words  <= tail_words + WORDS_W'(word_done);
      tail_pixels <= tail_pixels + LEVEL_W'(wr_keep);
      tail_lines  <= tail_lines + (LINE_PTR_W + 1)'(line_push);
      if (line_pop && (line_rd_ptr == tail_line)) begin
        tail_open <= 1'b0;
      end
    end
  end

endmodule
