// Assertions of hsr_cdc_fifo.
module hsr_cdc_fifo_chk #(
    parameter int unsigned WIDTH       = 32,
    parameter int unsigned DEPTH       = 8,
    parameter int unsigned SYNC_STAGES = 2
) (
    input logic                       wr_clk,
    input logic                       wr_rst_n,
    input logic                       wr_half_rst_n,
    input logic                       wr_reset_request,
    input logic                       wr_reset_answer,
    input logic                       wr_valid,
    input logic                       wr_ready,
    input logic                       wr_live,
    input logic                       wr_clear,
    input logic [$clog2(DEPTH+1)-1:0] wr_ptr_q,
    input logic [$clog2(DEPTH+1)-1:0] wr_gray_q,
    input logic [$clog2(DEPTH+1)-1:0] wr_rd_gray,
    input logic                       wr_full,
    input logic                       rd_clk,
    input logic                       rd_rst_n,
    input logic                       rd_half_rst_n,
    input logic                       rd_reset_request,
    input logic                       rd_reset_answer,
    input logic                       rd_valid,
    input logic                       rd_ready,
    input logic [          WIDTH-1:0] rd_data,
    input logic                       rd_live,
    input logic                       rd_clear,
    input logic [$clog2(DEPTH+1)-1:0] rd_ptr_q,
    input logic [$clog2(DEPTH+1)-1:0] rd_gray_q,
    input logic [$clog2(DEPTH+1)-1:0] rd_wr_gray,
    input logic                       rd_empty,
    input logic                       rd_load
);

  localparam int unsigned PTR_W = $clog2(DEPTH + 1);

  function automatic logic [PTR_W-1:0] gray_to_binary(input logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] binary;
    binary[PTR_W-1] = gray[PTR_W-1];
    for (int bit_index = PTR_W - 2; bit_index >= 0; bit_index--) begin
      binary[bit_index] = binary[bit_index+1] ^ gray[bit_index];
    end
    return binary;
  endfunction

  // OCCUPANCY AS EACH HALF SEES IT
  logic [PTR_W-1:0] wr_held;
  logic [PTR_W-1:0] rd_held;
  logic [PTR_W-1:0] true_held;  // both pointers read directly, simulation only

  assign wr_held   = wr_ptr_q - gray_to_binary(wr_rd_gray);
  assign rd_held   = gray_to_binary(rd_wr_gray) - rd_ptr_q;
  assign true_held = wr_ptr_q - rd_ptr_q;

  // GRAY POINTERS
  // A pointer changes one bit at a time, except when it is cleared.
  assert property (@(posedge wr_clk) disable iff (!wr_half_rst_n) !$past(
      wr_clear
  ) |-> $countones(
      wr_gray_q ^ $past(wr_gray_q)
  ) <= 1)
  else
    $error(
        "hsr_cdc_fifo: write pointer changed %0d bits", $countones(wr_gray_q ^ $past(wr_gray_q))
    );

  assert property (@(posedge rd_clk) disable iff (!rd_half_rst_n) !$past(
      rd_clear
  ) |-> $countones(
      rd_gray_q ^ $past(rd_gray_q)
  ) <= 1)
  else
    $error("hsr_cdc_fifo: read pointer changed %0d bits", $countones(rd_gray_q ^ $past(rd_gray_q)));

  assert property (@(posedge wr_clk) disable iff (!wr_half_rst_n) wr_live |-> gray_to_binary(
      wr_gray_q
  ) == wr_ptr_q)
  else $error("hsr_cdc_fifo: write pointer and its Gray code disagree");

  assert property (@(posedge rd_clk) disable iff (!rd_half_rst_n) rd_live |-> gray_to_binary(
      rd_gray_q
  ) == rd_ptr_q)
  else $error("hsr_cdc_fifo: read pointer and its Gray code disagree");

  // WRITE HALF
  assert property (@(posedge wr_clk) disable iff (!wr_half_rst_n) !$isunknown(wr_valid))
  else $error("hsr_cdc_fifo: wr_valid unknown");

  assert property (@(posedge wr_clk) disable iff (!wr_half_rst_n) wr_live |-> 32'(wr_held) <= DEPTH)
  else $error("hsr_cdc_fifo: %0d entries seen by the write half", wr_held);

  assert property (@(posedge wr_clk) disable iff (!wr_half_rst_n)
      wr_live |-> wr_full == (32'(wr_held) == DEPTH))
  else $error("hsr_cdc_fifo: full flag disagrees with the pointers");

  assert property (@(posedge wr_clk) disable iff (!wr_half_rst_n)
      wr_valid && wr_ready |-> !wr_full && 32'(true_held) < DEPTH)
  else $error("hsr_cdc_fifo: write while full");

  // READ HALF
  assert property (@(posedge rd_clk) disable iff (!rd_half_rst_n) !$isunknown(rd_ready))
  else $error("hsr_cdc_fifo: rd_ready unknown");

  assert property (@(posedge rd_clk) disable iff (!rd_half_rst_n) rd_live |-> 32'(rd_held) <= DEPTH)
  else $error("hsr_cdc_fifo: %0d entries seen by the read half", rd_held);

  assert property (@(posedge rd_clk) disable iff (!rd_half_rst_n)
      rd_live |-> rd_empty == (rd_held == '0))
  else $error("hsr_cdc_fifo: empty flag disagrees with the pointers");

  assert property (@(posedge rd_clk) disable iff (!rd_half_rst_n)
      rd_load |-> !rd_empty && true_held != '0)
  else $error("hsr_cdc_fifo: read while empty");

  // An offered entry stays until taken, unless the half stops being live.
  assert property (@(posedge rd_clk) disable iff (!rd_half_rst_n)
      rd_valid && !rd_ready |=> !rd_live || rd_valid && $stable(
      rd_data
  ))
  else $error("hsr_cdc_fifo: an offered entry was withdrawn or changed");

  // RESETS
  hsr_cdc_reset_chk #(
      .SYNC_STAGES(SYNC_STAGES),
      .HALF       ("hsr_cdc_fifo: write half")
  ) u_wr_reset_chk (
      .clk          (wr_clk),
      .rst_n        (wr_rst_n),
      .half_rst_n   (wr_half_rst_n),
      .reset_request(wr_reset_request),
      .reset_answer (wr_reset_answer),
      .peer_clk     (rd_clk)
  );

  hsr_cdc_reset_chk #(
      .SYNC_STAGES(SYNC_STAGES),
      .HALF       ("hsr_cdc_fifo: read half")
  ) u_rd_reset_chk (
      .clk          (rd_clk),
      .rst_n        (rd_rst_n),
      .half_rst_n   (rd_half_rst_n),
      .reset_request(rd_reset_request),
      .reset_answer (rd_reset_answer),
      .peer_clk     (wr_clk)
  );

  // RESET AGREEMENT
  // Checked without disable iff, since these must hold in reset too. The last two sample the
  // other half's state on this half's clock, which only simulation can do.
  assert property (@(posedge wr_clk) !wr_live |-> !wr_ready)
  else $error("hsr_cdc_fifo: write offered while the write half is not live");

  assert property (@(posedge rd_clk) !rd_live |-> !rd_valid)
  else $error("hsr_cdc_fifo: read offered while the read half is not live");

  assert property (@(posedge wr_clk) wr_live |-> wr_half_rst_n && !wr_clear)
  else $error("hsr_cdc_fifo: write half live in reset or while clearing");

  assert property (@(posedge rd_clk) rd_live |-> rd_half_rst_n && !rd_clear)
  else $error("hsr_cdc_fifo: read half live in reset or while clearing");

  assert property (@(posedge wr_clk) wr_clear && wr_ptr_q != '0 |-> !rd_live)
  else $error("hsr_cdc_fifo: write pointer cleared while the read half is live");

  assert property (@(posedge rd_clk) rd_clear && rd_ptr_q != '0 |-> !wr_live)
  else $error("hsr_cdc_fifo: read pointer cleared while the write half is live");

  assert property (@(posedge wr_clk) wr_live && rd_live |-> 32'(true_held) <= DEPTH)
  else $error("hsr_cdc_fifo: %0d entries held", true_held);

endmodule

bind hsr_cdc_fifo hsr_cdc_fifo_chk #(
    .WIDTH      (WIDTH),
    .DEPTH      (DEPTH),
    .SYNC_STAGES(SYNC_STAGES)
) u_cdc_fifo_chk (
    .wr_clk          (wr_clk),
    .wr_rst_n        (wr_rst_n),
    .wr_half_rst_n   (wr_half_rst_n),
    .wr_reset_request(wr_reset_request),
    .wr_reset_answer (wr_reset_answer),
    .wr_valid        (wr_valid),
    .wr_ready        (wr_ready),
    .wr_live         (wr_live),
    .wr_clear        (wr_clear),
    .wr_ptr_q        (wr_ptr_q),
    .wr_gray_q       (wr_gray_q),
    .wr_rd_gray      (wr_rd_gray),
    .wr_full         (wr_full),
    .rd_clk          (rd_clk),
    .rd_rst_n        (rd_rst_n),
    .rd_half_rst_n   (rd_half_rst_n),
    .rd_reset_request(rd_reset_request),
    .rd_reset_answer (rd_reset_answer),
    .rd_valid        (rd_valid),
    .rd_ready        (rd_ready),
    .rd_data         (rd_data),
    .rd_live         (rd_live),
    .rd_clear        (rd_clear),
    .rd_ptr_q        (rd_ptr_q),
    .rd_gray_q       (rd_gray_q),
    .rd_wr_gray      (rd_wr_gray),
    .rd_empty        (rd_empty),
    .rd_load         (rd_load)
);
