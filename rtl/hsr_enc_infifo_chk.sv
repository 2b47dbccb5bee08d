// Assertions of the input FIFO.
module hsr_enc_infifo_chk
  import hsr_pkg::*;
#(
    parameter int unsigned DEPTH = 120
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              beat_push,
    input logic                              rd_en,
    input logic        [  $clog2(DEPTH)-1:0] wr_ptr,
    input logic        [  $clog2(DEPTH)-1:0] rd_ptr,
    input logic        [$clog2(DEPTH+1)-1:0] ram_count,
    input logic                              in_valid,
    input logic                              in_ready,
    input hsr_in_pix_t                       in_pix
);

  push_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> 32'(ram_count) < DEPTH);

  read_never_underflows :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> ram_count != 0);

  read_not_written_address :
  assert property (@(posedge clk) disable iff (!rst_n) (beat_push && rd_en) |-> wr_ptr != rd_ptr);

  pixel_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (in_valid && !in_ready) |=> in_valid && $stable(
      in_pix
  ));

endmodule

bind hsr_enc_infifo hsr_enc_infifo_chk #(
    .DEPTH(DEPTH)
) u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .beat_push(beat_push),
    .rd_en    (rd_en),
    .wr_ptr   (wr_ptr),
    .rd_ptr   (rd_ptr),
    .ram_count(ram_count),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_pix   (in_pix)
);
