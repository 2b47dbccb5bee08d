// Testbench wrapper of hsr_linebuf with flat pixel ports.
module tb_linebuf
  import hsr_pkg::*;
#(
    parameter int unsigned MAX_SLICE_WIDTH = 1280
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              line_start,
    input  logic              rd_next,
    output logic [CPIX_W-1:0] rd_pix,
    output logic              rd_valid,
    input  logic              wr_en,
    input  logic [CPIX_W-1:0] wr_pix
);

  hsr_linebuf #(
      .MAX_SLICE_WIDTH(MAX_SLICE_WIDTH)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .line_start(line_start),
      .rd_next   (rd_next),
      .rd_pix    (rd_pix),
      .rd_valid  (rd_valid),
      .wr_en     (wr_en),
      .wr_pix    (wr_pix)
  );

endmodule
