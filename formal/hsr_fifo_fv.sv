// Proof harness of the flop FIFO: count, flags and entry order.
module hsr_fifo_fv #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned POS_W = 4;

  // RESET
  logic fv_first = 1'b1;

  always_ff @(posedge clk) fv_first <= 1'b0;

  always_comb begin
    if (fv_first) assume (!rst_n);
    else assume (rst_n);
  end

  // UNIT
  logic full;
  logic empty;
  logic [WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;

  hsr_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .full     (full),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .count    (count)
  );

  // ENVIRONMENT
  always_comb begin
    if (!fv_first) begin
      assume (!(push && full));
      assume (!(pop && empty));
    end
  end

  // OCCUPANCY
  logic [COUNT_W-1:0] held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held <= '0;
    else held <= held + COUNT_W'(push) - COUNT_W'(pop);
  end

  a_count :
  assert property (@(posedge clk) !rst_n || (count == held && 32'(count) <= DEPTH));

  a_full :
  assert property (@(posedge clk) !rst_n || full == (32'(count) == DEPTH));

  a_empty :
  assert property (@(posedge clk) !rst_n || empty == (count == '0));

  // ENTRY ORDER
  // The entry pushed at a chosen position is popped at that position, once.
  logic [POS_W-1:0] track_pos;  // held without reset: any position
  logic [POS_W-1:0] push_pos;
  logic [POS_W-1:0] pop_pos;
  logic             track_seen;
  logic             track_done;
  logic [WIDTH-1:0] track_data;

  always_ff @(posedge clk) track_pos <= track_pos;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_pos   <= '0;
      pop_pos    <= '0;
      track_seen <= 1'b0;
      track_done <= 1'b0;
    end else begin
      if (push) push_pos <= push_pos + 1'b1;
      if (pop) pop_pos <= pop_pos + 1'b1;
      if (push && push_pos == track_pos && !track_seen) track_seen <= 1'b1;
      if (pop && pop_pos == track_pos && track_seen) track_done <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push && push_pos == track_pos && !track_seen) track_data <= push_data;
  end

  a_order :
  assert property (@(posedge clk)
      !(rst_n && pop && pop_pos == track_pos && track_seen && !track_done) || pop_data == track_data);

  a_no_pop_ahead :
  assert property (@(posedge clk) !(rst_n && pop && pop_pos == track_pos) || track_seen || track_done);

  // Invariants that carry the order proof through induction.
  a_span :
  assert property (@(posedge clk) !rst_n || push_pos - pop_pos == POS_W'(held));

  a_pointers :
  assert property (@(posedge clk)
      !rst_n || (32'(u_dut.rd_ptr_q) < DEPTH
                 && 32'(u_dut.wr_ptr_q) == (32'(u_dut.rd_ptr_q) + 32'(held)) % DEPTH));

  a_track_ahead :
  assert property (@(posedge clk)
      !(rst_n && !track_seen) || (pop_pos <= push_pos && push_pos <= track_pos && !track_done));

  logic [POS_W-1:0] track_distance;
  logic [WIDTH-1:0] track_slot_data;

  assign track_distance = track_pos - pop_pos;
  assign track_slot_data = u_dut.mem_q[(32'(u_dut.rd_ptr_q) + 32'(track_distance)) % DEPTH];

  a_track_held :
  assert property (@(posedge clk)
      !(rst_n && track_seen && !track_done)
      || (32'(track_distance) < 32'(held) && track_slot_data == track_data));

endmodule
