// Assertions of hsr_ram_sp.
module hsr_ram_sp_chk #(
    parameter int unsigned DEPTH = 256
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     en,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] addr
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);


  // CONTROLS
  assert property (@(posedge clk) disable iff (!rst_n) en |-> !$isunknown({we, addr}))
  else $error("hsr_ram_sp: write enable or address unknown");

  if (DEPTH < (2 ** ADDR_W)) begin : g_range
    assert property (@(posedge clk) disable iff (!rst_n) en |-> addr < ADDR_W'(DEPTH))
    else $error("hsr_ram_sp: address %0d past the end", addr);
  end

endmodule

bind hsr_ram_sp hsr_ram_sp_chk #(
    .DEPTH(DEPTH)
) u_ram_chk (
    .clk(clk),
    .rst_n(rst_n),
    .en(en),
    .we(we),
    .addr(addr)
);
