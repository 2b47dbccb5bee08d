// Flop FIFO with registered full and empty flags.
module hsr_fifo #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push,
    input  logic [          WIDTH-1:0] push_data,
    output logic                       full,
    input  logic                       pop,
    output logic [          WIDTH-1:0] pop_data,
    output logic                       empty,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(DEPTH - 1);

  if (DEPTH < 1) begin : g_depth_check
    $error("hsr_fifo: DEPTH must be at least 1");
  end

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_next;
  logic full_q;
  logic empty_q;
  logic push_accept;
  logic pop_accept;

  // A push when full or a pop when empty is dropped, so the pointers stay consistent after the
  // checker has flagged it.
  assign push_accept = push && !full_q;
  assign pop_accept  = pop && !empty_q;

  // STORAGE
  always_ff @(posedge clk) begin
    if (push_accept) begin
      mem_q[wr_ptr_q] <= push_data;
    end
  end

  // An AND-OR read keeps a depth that is not a power of two defined past its end.
  always_comb begin
    pop_data = '0;
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      pop_data |= mem_q[entry] & {WIDTH{rd_ptr_q == PTR_W'(entry)}};
    end
  end

  // POINTERS AND COUNT
  always_comb begin
    count_next = count_q;
    if (push_accept && !pop_accept) begin
      count_next = count_q + COUNT_W'(1);
    end else if (pop_accept && !push_accept) begin
      count_next = count_q - COUNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
    end else if (push_accept) begin
      wr_ptr_q <= (wr_ptr_q == PTR_LAST) ? '0 : wr_ptr_q + PTR_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
    end else if (pop_accept) begin
      rd_ptr_q <= (rd_ptr_q == PTR_LAST) ? '0 : rd_ptr_q + PTR_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      full_q  <= 1'b0;
      empty_q <= 1'b1;
    end else if (push_accept != pop_accept) begin
      count_q <= count_next;
      full_q  <= (count_next == COUNT_W'(DEPTH));
      empty_q <= (count_next == '0);
    end
  end

  assign full  = full_q;
  assign empty = empty_q;
  assign count = count_q;

endmodule
