// Proof harness of the asynchronous FIFO: entry order and occupancy, with resets of either side.
module hsr_cdc_fifo_fv #(
    parameter int unsigned WIDTH = 2,
    parameter int unsigned DEPTH = 4
) (
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             wr_valid,
    input logic [WIDTH-1:0] wr_data,
    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             rd_ready
);

  localparam int unsigned PTR_W = $clog2(DEPTH) + 1;
  localparam int unsigned POS_W = PTR_W + 1;

  // RESET
  // Both halves start in reset. After that either reset may rise or fall at any step.
  logic fv_first = 1'b1;

  always_ff @(posedge wr_clk) fv_first <= 1'b0;

  always_comb begin
    if (fv_first) assume (!wr_rst_n);
  end

  logic either_rst_n;

  assign either_rst_n = wr_rst_n && rd_rst_n;

  // UNIT
  logic             wr_ready;
  logic             wr_peer_in_reset;
  logic             rd_valid;
  logic [WIDTH-1:0] rd_data;
  logic             rd_peer_in_reset;

  hsr_cdc_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .wr_clk          (wr_clk),
      .wr_rst_n        (wr_rst_n),
      .wr_valid        (wr_valid),
      .wr_ready        (wr_ready),
      .wr_data         (wr_data),
      .wr_peer_in_reset(wr_peer_in_reset),
      .rd_clk          (rd_clk),
      .rd_rst_n        (rd_rst_n),
      .rd_valid        (rd_valid),
      .rd_ready        (rd_ready),
      .rd_data         (rd_data),
      .rd_peer_in_reset(rd_peer_in_reset)
  );

  logic wr_take;
  logic rd_take;

  assign wr_take = wr_valid && wr_ready;
  assign rd_take = rd_valid && rd_ready;

  // ENTRY ORDER
  // Positions count the entries written and read since the last reset of either side. The entry
  // written at a chosen position is read at that position, once, and nothing is read at a
  // position before it is written.
  logic [POS_W-1:0] track_pos;  // held without reset: any position
  logic [POS_W-1:0] wr_pos;
  logic [POS_W-1:0] rd_pos;
  logic             track_seen;
  logic             track_done;
  logic [WIDTH-1:0] track_data;

  always_ff @(posedge wr_clk) track_pos <= track_pos;

  always_ff @(posedge wr_clk or negedge either_rst_n) begin
    if (!either_rst_n) begin
      wr_pos     <= '0;
      track_seen <= 1'b0;
    end else if (wr_take) begin
      wr_pos <= wr_pos + 1'b1;
      if (wr_pos == track_pos) track_seen <= 1'b1;
    end
  end

  always_ff @(posedge wr_clk) begin
    if (wr_take && wr_pos == track_pos && !track_seen) track_data <= wr_data;
  end

  always_ff @(posedge rd_clk or negedge either_rst_n) begin
    if (!either_rst_n) begin
      rd_pos     <= '0;
      track_done <= 1'b0;
    end else if (rd_take) begin
      rd_pos <= rd_pos + 1'b1;
      if (rd_pos == track_pos && track_seen) track_done <= 1'b1;
    end
  end

  a_order :
  assert property (@(posedge rd_clk)
      !(either_rst_n && rd_take && rd_pos == track_pos && track_seen && !track_done)
      || rd_data == track_data);

  a_no_read_ahead :
  assert property (@(posedge rd_clk) !(either_rst_n && rd_take && rd_pos == track_pos) || track_seen);

  // Reads never pass writes, and no more than the storage and the read register hold.
  logic [POS_W-1:0] fv_held;

  assign fv_held = wr_pos - rd_pos;

  a_held :
  assert property (@(posedge rd_clk) !either_rst_n || 32'(fv_held) <= DEPTH + 1);

  a_held_write :
  assert property (@(posedge wr_clk) !either_rst_n || 32'(fv_held) <= DEPTH + 1);

  // OCCUPANCY OF THE STORAGE
  logic [PTR_W-1:0] stored;

  assign stored = u_dut.wr_ptr_q - u_dut.rd_ptr_q;

  a_no_overflow :
  assert property (@(posedge wr_clk)
      !(u_dut.wr_half_rst_n && u_dut.rd_half_rst_n) || 32'(stored) <= DEPTH);

  a_no_write_full :
  assert property (@(posedge wr_clk) !(wr_take && u_dut.rd_half_rst_n) || 32'(stored) < DEPTH);

  a_no_read_empty :
  assert property (@(posedge rd_clk) !(u_dut.rd_load && u_dut.wr_half_rst_n) || stored != '0);

  // NOTHING OFFERED IN RESET
  a_write_in_reset :
  assert property (@(posedge wr_clk)
      !wr_ready || (u_dut.wr_half_rst_n && u_dut.rd_half_rst_n && !wr_peer_in_reset));

  a_read_in_reset :
  assert property (@(posedge rd_clk)
      !rd_valid || (u_dut.wr_half_rst_n && u_dut.rd_half_rst_n && !rd_peer_in_reset));

  // REACHABILITY
  c_full :
  cover property (@(posedge wr_clk) either_rst_n && !fv_first && !wr_ready && !wr_peer_in_reset);

  c_wrap :
  cover property (@(posedge rd_clk) rd_take && u_dut.rd_ptr_q == PTR_W'(DEPTH + 1));

endmodule
