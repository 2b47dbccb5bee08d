// Assertions of hsr_ram_1r1w.
module hsr_ram_1r1w_chk #(
    parameter int unsigned DEPTH = 128
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic                     rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);


  // ADDRESSES
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> !$isunknown(wr_addr))
  else $error("hsr_ram_1r1w: write address unknown");

  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> !$isunknown(rd_addr))
  else $error("hsr_ram_1r1w: read address unknown");

  if (DEPTH < (2 ** ADDR_W)) begin : g_range
    assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> wr_addr < ADDR_W'(DEPTH))
    else $error("hsr_ram_1r1w: write address %0d past the end", wr_addr);

    assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> rd_addr < ADDR_W'(DEPTH))
    else $error("hsr_ram_1r1w: read address %0d past the end", rd_addr);
  end

  // COLLISION
  assert property (@(posedge clk) disable iff (!rst_n) (wr_en && rd_en) |-> wr_addr != rd_addr)
  else $error("hsr_ram_1r1w: read of address %0d while it is written", rd_addr);

endmodule

bind hsr_ram_1r1w hsr_ram_1r1w_chk #(
    .DEPTH(DEPTH)
) u_ram_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
