// One-read one-write RAM with its array cut away, so that every read returns any word.
module hsr_ram_1r1w #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data
);

  // The read data is left undriven, and the proof flow turns an undriven net into a free input
  // in every cycle. This covers every content of the array, so it suits properties that hold for
  // any data.

endmodule
