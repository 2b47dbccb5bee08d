// Single-port RAM with its array cut away, for proofs whose properties do not depend on the data.
module hsr_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 256,
    parameter int unsigned MACRO_SHAPE = 0
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  assign rdata = '0;

endmodule
