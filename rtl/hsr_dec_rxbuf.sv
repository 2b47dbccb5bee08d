// Receive buffer of one decoder engine: chunk beats from the demultiplexer, read in order by the front.
module hsr_dec_rxbuf
  import hsr_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    // from the chunk demultiplexer
    input  logic                   wr_valid,
    output logic                   wr_ready,
    input  logic [CHUNK_BUS_W-1:0] wr_data,
    input  logic                   wr_chunk_first,
    input  logic [LINE_BITS_W-1:0] wr_line_bits,
    input  logic                   wr_row_first,
    input  logic                   wr_frame_first,
    input  logic                   wr_parity,
    // head chunk, to the front
    output logic                   chunk_valid,
    output logic [LINE_BITS_W-1:0] chunk_line_bits,
    output logic                   chunk_row_first,
    output logic                   chunk_frame_first,
    output logic                   chunk_parity,
    output logic [LINE_BITS_W-1:0] chunk_bits_arrived,  // bits of the head chunk held, up to B(L)
    input  logic                   chunk_done,          // front has finished the head chunk
    // beats of the head chunk, in order
    output logic                   beat_avail,
    input  logic                   beat_req,
    output logic                   beat_valid,          // one cycle after beat_req
    output logic [CHUNK_BUS_W-1:0] beat_data
);

  localparam int unsigned DEPTH_BEATS = 256;
  localparam int unsigned ADDR_W = $clog2(DEPTH_BEATS);
  localparam int unsigned PTR_W = ADDR_W + 2;  // signed distances up to twice the depth
  localparam int unsigned WFIFO_DEPTH = 2;
  localparam int unsigned DESC_DEPTH = 4;
  localparam int unsigned BEAT_CNT_W = 8;

  typedef struct packed {
    logic [PTR_W-1:0]       base;
    logic [LINE_BITS_W-1:0] line_bits;
    logic                   row_first;
    logic                   frame_first;
    logic                   parity;
  } chunk_desc_t;

  logic                                      wfifo_push;
  logic                                      wfifo_pop;
  logic                                      wfifo_full;
  logic                                      wfifo_empty;
  logic        [            CHUNK_BUS_W-1:0] wfifo_head;
  logic        [$clog2(WFIFO_DEPTH + 1)-1:0] wfifo_count;

  logic                                      desc_push;
  logic                                      desc_full;
  logic                                      desc_empty;
  chunk_desc_t                               desc_in;
  chunk_desc_t                               desc_head;
  logic        [ $clog2(DESC_DEPTH + 1)-1:0] desc_count;

  logic        [                  PTR_W-1:0] alloc_ptr;  // beats accepted
  logic        [                  PTR_W-1:0] write_ptr;  // beats written to the RAM
  logic        [                  PTR_W-1:0] release_ptr;  // beats read or skipped by the front
  logic        [             BEAT_CNT_W-1:0] read_offset;  // beats of the head chunk read
  logic signed [                  PTR_W-1:0] occupancy;
  logic signed [                  PTR_W-1:0] arrived;
  logic        [             BEAT_CNT_W-1:0] head_beats;
  logic                                      ram_write;
  logic        [                 ADDR_W-1:0] ram_addr;

  // INPUT QUEUES
  assign wr_ready = !wfifo_full && !(wr_chunk_first && desc_full);
  assign wfifo_push = wr_valid && wr_ready;
  assign desc_push = wfifo_push && wr_chunk_first;

  assign desc_in = '{
          base: alloc_ptr,
          line_bits: wr_line_bits,
          row_first: wr_row_first,
          frame_first: wr_frame_first,
          parity: wr_parity
      };

  hsr_fifo #(
      .WIDTH(CHUNK_BUS_W),
      .DEPTH(WFIFO_DEPTH)
  ) u_write_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (wfifo_push),
      .push_data(wr_data),
      .full     (wfifo_full),
      .pop      (wfifo_pop),
      .pop_data (wfifo_head),
      .empty    (wfifo_empty),
      .count    (wfifo_count)
  );

  hsr_fifo #(
      .WIDTH($bits(chunk_desc_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (desc_push),
      .push_data(desc_in),
      .full     (desc_full),
      .pop      (chunk_done),
      .pop_data (desc_head),
      .empty    (desc_empty),
      .count    (desc_count)
  );

  // POINTERS
  // The front may finish a chunk before its padding beats arrive, so
  // release_ptr can run ahead of write_ptr. Those beats are still written, into
  // slots that are already free, and the distances are kept signed.
  assign occupancy  = signed'(write_ptr - release_ptr);
  assign arrived    = signed'(write_ptr - desc_head.base);
  assign head_beats = BEAT_CNT_W'((desc_head.line_bits + LINE_BITS_W'(255)) >> 8);

  assign ram_write  = !wfifo_empty && !beat_req && (occupancy < signed'(PTR_W'(DEPTH_BEATS)));
  assign wfifo_pop  = ram_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr   <= '0;
      write_ptr   <= '0;
      release_ptr <= '0;
      read_offset <= '0;
    end else begin
      if (wfifo_push) begin
        alloc_ptr <= alloc_ptr + 1'b1;
      end
      if (ram_write) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (chunk_done) begin
        release_ptr <= desc_head.base + PTR_W'(head_beats);
        read_offset <= '0;
      end else if (beat_req) begin
        release_ptr <= release_ptr + 1'b1;
        read_offset <= read_offset + 1'b1;
      end
    end
  end

  // HEAD CHUNK
  assign chunk_valid = !desc_empty;
  assign chunk_line_bits = desc_head.line_bits;
  assign chunk_row_first = desc_head.row_first;
  assign chunk_frame_first = desc_head.frame_first;
  assign chunk_parity = desc_head.parity;

  assign beat_avail = chunk_valid && (read_offset < head_beats) &&
      (signed'(PTR_W'(read_offset)) < arrived);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_bits_arrived <= '0;
    end else if (!chunk_valid || arrived <= 0) begin
      chunk_bits_arrived <= '0;
    end else if (arrived >= signed'(PTR_W'(head_beats))) begin
      chunk_bits_arrived <= desc_head.line_bits;
    end else begin
      chunk_bits_arrived <= LINE_BITS_W'(unsigned'(arrived)) << 8;
    end
  end

  // RAM
  // A read of the front takes the port before a queued write, because the
  // front must never wait once a line has started. The write queue absorbs
  // the lost cycle.
  assign ram_addr = beat_req ? ADDR_W'(desc_head.base + PTR_W'(read_offset)) : write_ptr[ADDR_W-1:0];

  hsr_ram_sp #(
      .DEPTH(DEPTH_BEATS),
      .WIDTH(CHUNK_BUS_W)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (beat_req || ram_write),
      .we   (ram_write),
      .addr (ram_addr),
      .wdata(wfifo_head),
      .rdata(beat_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= beat_req;
    end
  end

endmodule
