// Proof harness of the decoder receive buffer: occupancy within the RAM and no read of an unwritten or overwritten beat.
module hsr_dec_rxbuf_fv
  import hsr_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   wr_valid,
    input logic                   wr_chunk_first,
    input logic [LINE_BITS_W-1:0] wr_line_bits,
    input logic                   wr_row_first,
    input logic                   wr_frame_first,
    input logic                   wr_parity,
    input logic                   chunk_done,
    input logic                   beat_req
);

  localparam int unsigned DEPTH_BEATS = 256;
  localparam int unsigned PTR_W = 10;

  // RESET
  logic fv_first = 1'b1;

  always_ff @(posedge clk) fv_first <= 1'b0;

  always_comb begin
    if (fv_first) assume (!rst_n);
    else assume (rst_n);
  end

  // UNIT
  logic                   wr_ready;
  logic                   chunk_valid;
  logic [LINE_BITS_W-1:0] chunk_line_bits;
  logic                   chunk_row_first;
  logic                   chunk_frame_first;
  logic                   chunk_parity;
  logic [LINE_BITS_W-1:0] chunk_bits_arrived;
  logic                   beat_avail;
  logic                   beat_valid;
  logic [CHUNK_BUS_W-1:0] beat_data;

  // The stored data plays no part in the properties, so beats carry zero.
  hsr_dec_rxbuf u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .wr_valid          (wr_valid),
      .wr_ready          (wr_ready),
      .wr_data           ('0),
      .wr_chunk_first    (wr_chunk_first),
      .wr_line_bits      (wr_line_bits),
      .wr_row_first      (wr_row_first),
      .wr_frame_first    (wr_frame_first),
      .wr_parity         (wr_parity),
      .chunk_valid       (chunk_valid),
      .chunk_line_bits   (chunk_line_bits),
      .chunk_row_first   (chunk_row_first),
      .chunk_frame_first (chunk_frame_first),
      .chunk_parity      (chunk_parity),
      .chunk_bits_arrived(chunk_bits_arrived),
      .chunk_done        (chunk_done),
      .beat_avail        (beat_avail),
      .beat_req          (beat_req),
      .beat_valid        (beat_valid),
      .beat_data         (beat_data)
  );

  // DEMULTIPLEXER
  // Every chunk carries exactly ceil(B(L) / 256) beats, B(L) at most the largest budget, and the
  // first beat alone is marked. This is the assumption that ties the buffer to the rate model.
  logic [7:0] beats_left;
  logic [7:0] line_beats;

  assign line_beats = 8'((32'(wr_line_bits) + 255) >> 8);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beats_left <= '0;
    else if (wr_valid && wr_ready) beats_left <= wr_chunk_first ? line_beats - 1'b1 : beats_left - 1'b1;
  end

  always_comb begin
    if (rst_n) begin
      assume (wr_line_bits != '0 && wr_line_bits <= LINE_BITS_W'(23040));
      if (wr_valid) assume (wr_chunk_first == (beats_left == '0));
    end
  end

  // FRONT
  // The front reads only a beat that is offered and finishes only the head chunk, never in a read.
  always_comb begin
    if (rst_n) begin
      if (beat_req) assume (beat_avail);
      if (chunk_done) assume (chunk_valid && !beat_req);
    end
  end

  // PROPERTIES
  logic signed [PTR_W-1:0] read_lag;  // beats written since the one read

  assign read_lag = signed'(u_dut.write_ptr - u_dut.desc_head.base - PTR_W'(u_dut.read_offset));

  occupancy_bound_a :
  assert property (@(posedge clk) !rst_n || u_dut.occupancy <= signed'(PTR_W'(DEPTH_BEATS)));

  read_written_a :
  assert property (@(posedge clk) !rst_n || !beat_req || (read_lag > 0 && read_lag <= signed'(PTR_W'(DEPTH_BEATS))));

endmodule
