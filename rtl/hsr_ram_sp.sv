// Single-port RAM, in flops up to 4,096 bits and in ASAP7 macro tiles above.
module hsr_ram_sp
  import hsr_ram_pkg::*;
#(
    parameter int unsigned DEPTH       = 256,
    parameter int unsigned WIDTH       = 256,
    parameter int unsigned MACRO_SHAPE = SP_SHAPES  // SP_SHAPES picks the fewest macro bits
) (
    input  logic                     clk,
    input  logic                     rst_n,  // for the bound checker only
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  // PARAMETER CHECKS
  if (DEPTH < 2) begin : g_depth_check
    $error("hsr_ram_sp: DEPTH must be at least 2");
  end
  if (WIDTH < 1) begin : g_width_check
    $error("hsr_ram_sp: WIDTH must be at least 1");
  end

  if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] read_word;

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem_q[addr] <= wdata;
      end
    end

    // An AND-OR read keeps a depth that is not a power of two defined past its end.
    always_comb begin
      read_word = '0;
      for (int unsigned word = 0; word < DEPTH; word++) begin
        read_word |= mem_q[word] & {WIDTH{addr == ADDR_W'(word)}};
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata <= read_word;
      end
    end

  end else begin : g_macros

    localparam int unsigned BEST_SHAPE = best_shape(0, DEPTH, WIDTH);
    localparam int unsigned SHAPE = (MACRO_SHAPE < SP_SHAPES) ? MACRO_SHAPE : BEST_SHAPE;
    localparam int unsigned MACRO_DEPTH = shape_depth(0, SHAPE);
    localparam int unsigned MACRO_WIDTH = shape_width(0, SHAPE);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0]               macro_addr;
    logic [       ROW_W-1:0]               addr_row;
    logic [        ROWS-1:0]               row_en;
    logic [    PADDED_W-1:0]               wdata_padded;
    logic [        ROWS-1:0][PADDED_W-1:0] row_rdata;

    // ADDRESS SPLIT
    if (ROWS > 1) begin : g_rows
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
      assign addr_row   = addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign macro_addr = MACRO_ADDR_W'(addr);
      assign addr_row   = '0;
    end

    always_comb begin
      for (int unsigned row = 0; row < ROWS; row++) begin
        row_en[row] = en && (addr_row == ROW_W'(row));
      end
    end

    assign wdata_padded = PADDED_W'(wdata);

    // TILES
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        case (SHAPE)
          SP_256X256: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en[row]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          SP_64X256: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en[row]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          SP_2048X39: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_en[row]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          SP_256X32: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_en[row]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          SP_128X64: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_en[row]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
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
        if (en && !we) begin
          read_row_s1 <= row_en;
        end
      end

      always_comb begin
        rdata = '0;
        for (int unsigned row = 0; row < ROWS; row++) begin
          rdata |= row_rdata[row][WIDTH-1:0] & {WIDTH{read_row_s1[row]}};
        end
      end
    end else begin : g_read_direct
      assign rdata = row_rdata[0][WIDTH-1:0];
    end

  end

endmodule
