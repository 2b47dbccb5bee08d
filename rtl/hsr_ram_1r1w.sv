// One-read one-write RAM, in flops up to 4,096 bits and in ASAP7 register file tiles above.
module hsr_ram_1r1w #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data
);

  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam int unsigned MACRO_OVERHEAD_BITS = 8192;
  localparam int unsigned ADDR_W = $clog2(DEPTH);

  // MACRO SHAPES
  localparam int unsigned NUM_SHAPES = 3;
  localparam int unsigned SHAPE_128X64 = 0;
  localparam int unsigned SHAPE_64X64 = 1;
  localparam int unsigned SHAPE_32X46 = 2;

  function automatic int unsigned shape_depth(input int unsigned shape);
    case (shape)
      SHAPE_128X64: return 128;
      SHAPE_64X64:  return 64;
      default:      return 32;
    endcase
  endfunction

  function automatic int unsigned shape_width(input int unsigned shape);
    case (shape)
      SHAPE_128X64: return 64;
      SHAPE_64X64:  return 64;
      default:      return 46;
    endcase
  endfunction

  function automatic int unsigned shape_tiles(input int unsigned shape);
    int unsigned rows;
    int unsigned cols;
    rows = (DEPTH + shape_depth(shape) - 1) / shape_depth(shape);
    cols = (WIDTH + shape_width(shape) - 1) / shape_width(shape);
    return rows * cols;
  endfunction

  // Least macro bits for the array, each macro counted as 8,192 extra bits for its ring and
  // pins, so a few large macros beat many small ones of the same capacity.
  function automatic int unsigned best_shape();
    int unsigned best;
    int unsigned best_bits;
    int unsigned bits;
    best = 0;
    best_bits = shape_tiles(0) * (shape_depth(0) * shape_width(0) + MACRO_OVERHEAD_BITS);
    for (int unsigned shape = 1; shape < NUM_SHAPES; shape++) begin
      bits = shape_tiles(shape) * (shape_depth(shape) * shape_width(shape) + MACRO_OVERHEAD_BITS);
      if (bits < best_bits || (bits == best_bits && shape_tiles(shape) < shape_tiles(best))) begin
        best = shape;
        best_bits = bits;
      end
    end
    return best;
  endfunction

  // PARAMETER CHECKS
  if (DEPTH < 2) begin : g_depth_check
    $error("hsr_ram_1r1w: DEPTH must be at least 2");
  end
  if (WIDTH < 1) begin : g_width_check
    $error("hsr_ram_1r1w: WIDTH must be at least 1");
  end

  if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] read_word;

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem_q[wr_addr] <= wr_data;
      end
    end

    // An AND-OR read keeps a depth that is not a power of two defined past its end.
    always_comb begin
      read_word = '0;
      for (int unsigned word = 0; word < DEPTH; word++) begin
        read_word |= mem_q[word] & {WIDTH{rd_addr == ADDR_W'(word)}};
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= read_word;
      end
    end

  end else begin : g_macros

    localparam int unsigned SHAPE = best_shape();
    localparam int unsigned MACRO_DEPTH = shape_depth(SHAPE);
    localparam int unsigned MACRO_WIDTH = shape_width(SHAPE);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] wr_macro_addr;
    logic [MACRO_ADDR_W-1:0] rd_macro_addr;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row;
    logic [ROWS-1:0] wr_row_en;
    logic [ROWS-1:0] rd_row_en;
    logic [PADDED_W-1:0] wr_data_padded;
    logic [ROWS-1:0][PADDED_W-1:0] row_rd_data;

    // ADDRESS SPLIT
    if (ROWS > 1) begin : g_rows
      assign wr_macro_addr = wr_addr[MACRO_ADDR_W-1:0];
      assign rd_macro_addr = rd_addr[MACRO_ADDR_W-1:0];
      assign wr_row = wr_addr[ADDR_W-1:MACRO_ADDR_W];
      assign rd_row = rd_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign wr_macro_addr = MACRO_ADDR_W'(wr_addr);
      assign rd_macro_addr = MACRO_ADDR_W'(rd_addr);
      assign wr_row = '0;
      assign rd_row = '0;
    end

    always_comb begin
      for (int unsigned row = 0; row < ROWS; row++) begin
        wr_row_en[row] = wr_en && (wr_row == ROW_W'(row));
        rd_row_en[row] = rd_en && (rd_row == ROW_W'(row));
      end
    end

    assign wr_data_padded = PADDED_W'(wr_data);

    // TILES
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        case (SHAPE)
          SHAPE_128X64: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (rd_row_en[row]),
                .raddr_in (rd_macro_addr),
                .rdata_out(row_rd_data[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (wr_row_en[row]),
                .waddr_in (wr_macro_addr),
                .wdata_in (wr_data_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
          SHAPE_64X64: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (rd_row_en[row]),
                .raddr_in (rd_macro_addr),
                .rdata_out(row_rd_data[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (wr_row_en[row]),
                .waddr_in (wr_macro_addr),
                .wdata_in (wr_data_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
          SHAPE_32X46: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (rd_row_en[row]),
                .raddr_in (rd_macro_addr),
                .rdata_out(row_rd_data[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (wr_row_en[row]),
                .waddr_in (wr_macro_addr),
                .wdata_in (wr_data_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
          default:
          begin : g_no_shape
            $error("no macro shape %0d", SHAPE);
          end
        endcase
      end
    end

    // READ ROW SELECT
    // Only the addressed row is enabled and every macro holds its output between reads, so the
    // one-hot row of the last read picks the held word.
    if (ROWS > 1) begin : g_read_mux
      logic [ROWS-1:0] read_row_s1;

      always_ff @(posedge clk) begin
        if (rd_en) begin
          read_row_s1 <= rd_row_en;
        end
      end

      always_comb begin
        rd_data = '0;
        for (int unsigned row = 0; row < ROWS; row++) begin
          rd_data |= row_rd_data[row][WIDTH-1:0] & {WIDTH{read_row_s1[row]}};
        end
      end
    end else begin : g_read_direct
      assign rd_data = row_rd_data[0][WIDTH-1:0];
    end

  end

endmodule
