// Previous reconstructed line, one pixel read and one written per cycle on a single-port RAM.
module hsr_linebuf
  import hsr_pkg::*;
#(
    parameter int unsigned MAX_SLICE_WIDTH = 960
) (
    input  logic      clk,
    input  logic      rst_n,
    // A read in the line_start cycle already returns prev(0) of the new line, while a write in
    // that cycle is still the last pixel of the old line.
    input  logic      line_start,
    // Restarts of one side only, for a user that reads a line ahead of its writes. A read
    // restart must follow the last read of the old line, a write restart its last write.
    input  logic      rd_line_start = 1'b0,
    input  logic      wr_line_start = 1'b0,
    // read stream: prev(x) in order
    input  logic      rd_next,               // consume rd_pix (needs rd_valid)
    output hsr_cpix_t rd_pix,
    output logic      rd_valid,
    // write stream: rec(x) in order
    input  logic      wr_en,
    input  hsr_cpix_t wr_pix
);

  localparam int unsigned WORD_PIXELS = 4;
  localparam int unsigned WORD_W = WORD_PIXELS * CPIX_W;
  localparam int unsigned DEPTH = (MAX_SLICE_WIDTH + WORD_PIXELS - 1) / WORD_PIXELS;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned IDX_W = $clog2(WORD_PIXELS);
  localparam int unsigned QUEUE_DEPTH = 2;

  typedef logic [WORD_PIXELS-1:0][CPIX_W-1:0] word_t;

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic              line_tag;  // write line parity, for the checker
    word_t             data;
  } wr_entry_t;

  // READ SIDE
  word_t              rd_word_s0;  // word holding prev(x)
  logic  [ IDX_W-1:0] rd_idx_s0;
  logic  [  ADDR_W:0] rd_fetch_addr;  // next word to fetch, stops at DEPTH
  logic               rd_started;
  logic               rd_line_tag;
  logic               rd_switch;
  logic               ram_rd_en;
  logic  [ADDR_W-1:0] ram_rd_addr;
  word_t              ram_rdata;
  word_t              head_word;  // word 0 of the last written line
  logic               rd_restart;
  logic               wr_restart;

  assign rd_restart = line_start | rd_line_start;
  assign wr_restart = line_start | wr_line_start;

  assign rd_valid = rd_started | rd_restart;
  assign rd_pix = rd_restart ? head_word[0] : rd_word_s0[rd_idx_s0];
  assign rd_switch = rd_next & ~rd_restart & (rd_idx_s0 == IDX_W'(WORD_PIXELS - 1));

  // Word 0 comes from head_word, so the first pixel of a line needs no RAM latency and only
  // word 1 is fetched at the line start.
  always_comb begin
    ram_rd_en   = rd_restart | (rd_switch & (rd_fetch_addr != (ADDR_W + 1)'(DEPTH)));
    ram_rd_addr = rd_restart ? ADDR_W'(1) : rd_fetch_addr[ADDR_W-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_started    <= 1'b0;
      rd_idx_s0     <= '0;
      rd_fetch_addr <= '0;
      rd_line_tag   <= 1'b0;
    end else if (rd_restart) begin
      rd_started    <= 1'b1;
      rd_idx_s0     <= rd_next ? IDX_W'(1) : '0;
      rd_fetch_addr <= (ADDR_W + 1)'(2);
      rd_line_tag   <= ~rd_line_tag;
    end else if (rd_next) begin
      rd_idx_s0 <= rd_idx_s0 + 1'b1;
      if (rd_switch && rd_fetch_addr != (ADDR_W + 1)'(DEPTH)) begin
        rd_fetch_addr <= rd_fetch_addr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_restart) begin
      rd_word_s0 <= head_word;
    end else if (rd_switch) begin
      rd_word_s0 <= ram_rdata;
    end
  end

  // WRITE SIDE
  word_t                  wr_acc;
  word_t                  wr_word;
  logic      [ IDX_W-1:0] wr_idx;
  logic      [ADDR_W-1:0] wr_addr;
  logic                   wr_line_tag;
  logic                   wr_full;
  logic                   wr_flush;
  logic                   queue_push;
  logic                   queue_pop;
  wr_entry_t              queue_entry      [QUEUE_DEPTH];
  logic                   queue_valid      [QUEUE_DEPTH];
  wr_entry_t              queue_push_entry;

  always_comb begin
    wr_word = wr_acc;
    if (wr_en) begin
      wr_word[wr_idx] = wr_pix;
    end
  end

  assign wr_full = wr_en & (wr_idx == IDX_W'(WORD_PIXELS - 1));
  assign wr_flush = wr_restart & ~wr_full & ((wr_idx != '0) | wr_en);
  assign queue_push = (wr_full | wr_flush) & (wr_addr != '0);
  assign queue_push_entry = '{addr: wr_addr, line_tag: wr_line_tag, data: wr_word};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_idx      <= '0;
      wr_addr     <= '0;
      wr_line_tag <= 1'b0;
    end else if (wr_restart) begin
      wr_idx      <= '0;
      wr_addr     <= '0;
      wr_line_tag <= ~wr_line_tag;
    end else if (wr_en) begin
      wr_idx <= wr_idx + 1'b1;
      if (wr_full && wr_addr != ADDR_W'(DEPTH - 1)) begin
        wr_addr <= wr_addr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_en) begin
      wr_acc <= wr_word;
    end
    if ((wr_full | wr_flush) && wr_addr == '0) begin
      head_word <= wr_word;
    end
  end

  // WRITE QUEUE
  // Reads take the port first. Reads and writes each need one cycle in four, and the line-end
  // flush adds one word, so two entries are enough.
  assign queue_pop = queue_valid[0] & ~ram_rd_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid[0] <= 1'b0;
      queue_valid[1] <= 1'b0;
    end else begin
      case ({
        queue_push, queue_pop
      })
        2'b10: begin
          if (queue_valid[0]) queue_valid[1] <= 1'b1;
          else queue_valid[0] <= 1'b1;
        end
        2'b01: begin
          queue_valid[0] <= queue_valid[1];
          queue_valid[1] <= 1'b0;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case ({
      queue_push, queue_pop
    })
      2'b10: begin
        if (queue_valid[0]) queue_entry[1] <= queue_push_entry;
        else queue_entry[0] <= queue_push_entry;
      end
      2'b01:   queue_entry[0] <= queue_entry[1];
      2'b11: begin
        if (queue_valid[1]) begin
          queue_entry[0] <= queue_entry[1];
          queue_entry[1] <= queue_push_entry;
        end else begin
          queue_entry[0] <= queue_push_entry;
        end
      end
      default: ;
    endcase
  end

  // RAM
  logic              ram_en;
  logic              ram_we;
  logic [ADDR_W-1:0] ram_addr;

  assign ram_en   = ram_rd_en | queue_valid[0];
  assign ram_we   = ~ram_rd_en;
  assign ram_addr = ram_rd_en ? ram_rd_addr : queue_entry[0].addr;

  hsr_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(queue_entry[0].data),
      .rdata(ram_rdata)
  );

endmodule
