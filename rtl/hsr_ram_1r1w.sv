// One-read one-write RAM, in flops up to 4,096 bits and in ASAP7 register file tiles above.
module hsr_ram_1r1w
  import hsr_ram_pkg::*;
#(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     rst_n,    // for the bound checker only
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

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

    localparam int unsigned SHAPE = best_shape(1, DEPTH, WIDTH);
    localparam int unsigned MACRO_DEPTH = shape_depth(1, SHAPE);
    localparam int unsigned MACRO_WIDTH = shape_width(1, SHAPE);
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
          RF_128X64: begin : g_128x64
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
          RF_64X64: begin : g_64x64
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
          RF_32X46: begin : g_32x46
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
