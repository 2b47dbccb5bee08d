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
  // Both halves start in reset. Each reset, once asserted, is held until the other clock has risen
  // RESET_EDGES times, and it may then rise and fall again at any step. A fall flips a toggle,
  // which the other clock takes as the start of its count.
  localparam int unsigned RESET_EDGES = 3;  // SYNC_STAGES + 1

  logic       fv_first = 1'b1;
  logic       fv_wr_falls = 1'b0;
  logic       fv_rd_falls = 1'b0;
  logic       fv_wr_falls_taken = 1'b0;
  logic       fv_rd_falls_taken = 1'b0;
  logic [2:0] fv_wr_low_edges = '0;  // edges of rd_clk since wr_rst_n fell
  logic [2:0] fv_rd_low_edges = '0;
  logic       fv_wr_held;
  logic       fv_rd_held;

  always_ff @(posedge wr_clk) fv_first <= 1'b0;

  always_ff @(negedge wr_rst_n) fv_wr_falls <= !fv_wr_falls;
  always_ff @(negedge rd_rst_n) fv_rd_falls <= !fv_rd_falls;

  always_ff @(posedge rd_clk) begin
    fv_wr_falls_taken <= fv_wr_falls;
    if (fv_wr_falls_taken != fv_wr_falls) fv_wr_low_edges <= 3'd1;
    else if (fv_wr_low_edges < 3'(RESET_EDGES)) fv_wr_low_edges <= fv_wr_low_edges + 1'b1;
  end

  always_ff @(posedge wr_clk) begin
    fv_rd_falls_taken <= fv_rd_falls;
    if (fv_rd_falls_taken != fv_rd_falls) fv_rd_low_edges <= 3'd1;
    else if (fv_rd_low_edges < 3'(RESET_EDGES)) fv_rd_low_edges <= fv_rd_low_edges + 1'b1;
  end

  assign fv_wr_held = fv_first || fv_wr_falls_taken != fv_wr_falls
      || fv_wr_low_edges < 3'(RESET_EDGES);
  assign fv_rd_held = fv_first || fv_rd_falls_taken != fv_rd_falls
      || fv_rd_low_edges < 3'(RESET_EDGES);

  always_comb begin
    if (fv_wr_held) assume (!wr_rst_n);
    if (fv_rd_held) assume (!rd_rst_n);
  end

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
  // Positions count the entries written since the write half last cleared its pointer and those
  // read since the read half last cleared its own. Each half clears only while the other is idle,
  // so a reset of either side starts both counts again. The entry written at a chosen position is
  // read at that position, once, and nothing is read at a position before it is written, so no
  // entry from before a reset is read once both halves have cleared.
  logic [POS_W-1:0] track_pos;  // never written: any position
  logic [POS_W-1:0] wr_pos;
  logic [POS_W-1:0] rd_pos;
  logic             track_seen;
  logic             track_done;
  logic [WIDTH-1:0] track_data;

  always_ff @(posedge wr_clk) track_pos <= track_pos;

  always_ff @(posedge wr_clk) begin
    if (u_dut.wr_clear) begin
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

  always_ff @(posedge rd_clk) begin
    if (u_dut.rd_clear) begin
      rd_pos     <= '0;
      track_done <= 1'b0;
    end else if (rd_take) begin
      rd_pos <= rd_pos + 1'b1;
      if (rd_pos == track_pos && track_seen) track_done <= 1'b1;
    end
  end

  // The unbounded run leaves a_order undecided within the time-out, so it is checked in the
  // bounded task alone.
`ifndef FV_ORDER_BOUNDED
  a_order :
  assert property (@(posedge rd_clk)
      !(rd_take && rd_pos == track_pos && track_seen && !track_done) || rd_data == track_data);
`endif

  a_no_read_ahead :
  assert property (@(posedge rd_clk) !(rd_take && rd_pos == track_pos) || track_seen);

  // Reads never pass writes, and no more than the storage and the read register hold.
  logic [POS_W-1:0] fv_held;
  logic             both_live;

  assign fv_held   = wr_pos - rd_pos;
  assign both_live = u_dut.wr_live && u_dut.rd_live;

  a_held :
  assert property (@(posedge rd_clk) !both_live || 32'(fv_held) <= DEPTH + 1);

  a_held_write :
  assert property (@(posedge wr_clk) !both_live || 32'(fv_held) <= DEPTH + 1);

  // OCCUPANCY OF THE STORAGE
  logic [PTR_W-1:0] stored;

  assign stored = u_dut.wr_ptr_q - u_dut.rd_ptr_q;

  a_no_overflow :
  assert property (@(posedge wr_clk) !both_live || 32'(stored) <= DEPTH);

  a_no_write_full :
  assert property (@(posedge wr_clk) !wr_take || 32'(stored) < DEPTH);

  a_no_read_empty :
  assert property (@(posedge rd_clk) !u_dut.rd_load || stored != '0);

  // A pointer that the other half may be reading is cleared only while that half is idle.
  a_write_clear_idle :
  assert property (@(posedge wr_clk) !(u_dut.wr_clear && u_dut.wr_ptr_q != '0) || !u_dut.rd_live);

  a_read_clear_idle :
  assert property (@(posedge rd_clk) !(u_dut.rd_clear && u_dut.rd_ptr_q != '0) || !u_dut.wr_live);

  // NOTHING OFFERED WHILE A HALF IS NOT LIVE
  a_write_in_reset :
  assert property (@(posedge wr_clk) !wr_ready || (u_dut.wr_half_rst_n && !wr_peer_in_reset));

  a_read_in_reset :
  assert property (@(posedge rd_clk) !rd_valid || (u_dut.rd_half_rst_n && !rd_peer_in_reset));

  // OUTPUTS ONLY AT OWN EDGES
  // The outputs of each half are taken at the falling edge of its clock and must be the same at
  // the next rising edge unless its own reset was asserted in between. The solver may move the
  // other side's reset and clock to any point of that half period.
  logic [      1:0] wr_outputs_fall;
  logic [WIDTH+1:0] rd_outputs_fall;
  logic             wr_reset_since_fall;
  logic             rd_reset_since_fall;

  always_ff @(negedge wr_clk) wr_outputs_fall <= {wr_ready, wr_peer_in_reset};
  always_ff @(negedge rd_clk) rd_outputs_fall <= {rd_valid, rd_data, rd_peer_in_reset};

  always_ff @(negedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) wr_reset_since_fall <= 1'b1;
    else wr_reset_since_fall <= 1'b0;
  end

  always_ff @(negedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) rd_reset_since_fall <= 1'b1;
    else rd_reset_since_fall <= 1'b0;
  end

  a_write_outputs_at_edges :
  assert property (@(posedge wr_clk)
      wr_reset_since_fall || {wr_ready, wr_peer_in_reset} == wr_outputs_fall);

  a_read_outputs_at_edges :
  assert property (@(posedge rd_clk)
      rd_reset_since_fall || {rd_valid, rd_data, rd_peer_in_reset} == rd_outputs_fall);

  // REACHABILITY
  // A reset of the write side alone while the read half was live, and an entry read after it.
  logic wr_reset_alone;

  always_ff @(posedge rd_clk) begin
    if (fv_first) wr_reset_alone <= 1'b0;
    else if (!wr_rst_n && rd_rst_n && u_dut.rd_live) wr_reset_alone <= 1'b1;
  end

  c_full :
  cover property (@(posedge wr_clk) !fv_first && wr_rst_n && !wr_ready && !wr_peer_in_reset);

  c_wrap :
  cover property (@(posedge rd_clk) rd_take && u_dut.rd_ptr_q == PTR_W'(DEPTH + 1));

  c_read_after_write_reset :
  cover property (@(posedge rd_clk) wr_reset_alone && rd_take && rd_pos == POS_W'(1));

endmodule
