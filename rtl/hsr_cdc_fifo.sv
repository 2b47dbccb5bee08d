// Asynchronous flop FIFO with Gray-coded pointers and a registered read port.
module hsr_cdc_fifo #(
    parameter int unsigned WIDTH       = 32,
    parameter int unsigned DEPTH       = 8,
    parameter int unsigned SYNC_STAGES = 2
) (
    // write clock
    input  logic             wr_clk,
    input  logic             wr_rst_n,
    input  logic             wr_valid,
    output logic             wr_ready,
    input  logic [WIDTH-1:0] wr_data,
    output logic             wr_peer_in_reset,
    // read clock
    input  logic             rd_clk,
    input  logic             rd_rst_n,
    output logic             rd_valid,
    input  logic             rd_ready,
    output logic [WIDTH-1:0] rd_data,
    output logic             rd_peer_in_reset
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;

  if (DEPTH < 4 || (DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("hsr_cdc_fifo: DEPTH must be a power of two of at least 4");
  end

  // RESETS
  // Either reset clears both halves at once, and each half leaves reset on its own clock. A half
  // takes part only once it has seen the other half out of reset, so no entry written before a
  // reset of either side can be read after it.
  logic either_rst_n;
  logic wr_half_rst_n;
  logic rd_half_rst_n;
  logic wr_peer_up;
  logic rd_peer_up;

  assign either_rst_n = wr_rst_n && rd_rst_n;

  hsr_reset_sync u_wr_reset_sync (
      .clk      (wr_clk),
      .rst_n_in (either_rst_n),
      .rst_n_out(wr_half_rst_n)
  );

  hsr_reset_sync u_rd_reset_sync (
      .clk      (rd_clk),
      .rst_n_in (either_rst_n),
      .rst_n_out(rd_half_rst_n)
  );

  // Each peer level is reset with the half that reads it and is low while either half is in reset.
  hsr_cdc_sync #(
      .WIDTH      (1),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_wr_peer_sync (
      .clk      (wr_clk),
      .rst_n    (wr_half_rst_n),
      .level_in (rd_half_rst_n),
      .level_out(wr_peer_up)
  );

  hsr_cdc_sync #(
      .WIDTH      (1),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_rd_peer_sync (
      .clk      (rd_clk),
      .rst_n    (rd_half_rst_n),
      .level_in (wr_half_rst_n),
      .level_out(rd_peer_up)
  );

  assign wr_peer_in_reset = !wr_peer_up;
  assign rd_peer_in_reset = !rd_peer_up;

  // STORAGE AND POINTERS
  logic [WIDTH-1:0] mem_q                                               [DEPTH];
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] wr_ptr_next;
  logic [PTR_W-1:0] wr_gray_q;
  logic [PTR_W-1:0] wr_rd_gray;  // read pointer seen on the write clock
  logic             wr_full;
  logic             wr_take;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [PTR_W-1:0] rd_ptr_next;
  logic [PTR_W-1:0] rd_gray_q;
  logic [PTR_W-1:0] rd_wr_gray;  // write pointer seen on the read clock
  logic             rd_empty;
  logic             rd_load;
  logic             out_valid_q;
  logic [WIDTH-1:0] out_data_q;

  // WRITE HALF

  hsr_cdc_sync #(
      .WIDTH (PTR_W),
      .STAGES(SYNC_STAGES)
  ) u_wr_pointer_sync (
      .clk      (wr_clk),
      .rst_n    (wr_half_rst_n),
      .level_in (rd_gray_q),
      .level_out(wr_rd_gray)
  );

  // Full when the pointers differ in the wrap bit alone, which in Gray code inverts the top two.
  assign wr_full = wr_gray_q == {~wr_rd_gray[PTR_W-1-:2], wr_rd_gray[PTR_W-3:0]};
  assign wr_ready = wr_peer_up && !wr_full;
  assign wr_take = wr_valid && wr_ready;
  assign wr_ptr_next = wr_ptr_q + PTR_W'(1);

  always_ff @(posedge wr_clk or negedge wr_half_rst_n) begin
    if (!wr_half_rst_n) begin
      wr_ptr_q  <= '0;
      wr_gray_q <= '0;
    end else if (wr_take) begin
      wr_ptr_q  <= wr_ptr_next;
      wr_gray_q <= wr_ptr_next ^ (wr_ptr_next >> 1);
    end
  end

  always_ff @(posedge wr_clk) begin
    if (wr_take) mem_q[wr_ptr_q[ADDR_W-1:0]] <= wr_data;
  end

  // READ HALF
  // The read register is loaded from the storage, so rd_data comes from a flop of the read clock.
  // An entry is read only after its write pointer has crossed, by which time it has been still
  // for SYNC_STAGES read cycles.

  hsr_cdc_sync #(
      .WIDTH (PTR_W),
      .STAGES(SYNC_STAGES)
  ) u_rd_pointer_sync (
      .clk      (rd_clk),
      .rst_n    (rd_half_rst_n),
      .level_in (wr_gray_q),
      .level_out(rd_wr_gray)
  );

  assign rd_empty = rd_gray_q == rd_wr_gray;
  assign rd_load = rd_peer_up && !rd_empty && (!out_valid_q || rd_ready);
  assign rd_ptr_next = rd_ptr_q + PTR_W'(1);

  always_ff @(posedge rd_clk or negedge rd_half_rst_n) begin
    if (!rd_half_rst_n) begin
      rd_ptr_q  <= '0;
      rd_gray_q <= '0;
    end else if (rd_load) begin
      rd_ptr_q  <= rd_ptr_next;
      rd_gray_q <= rd_ptr_next ^ (rd_ptr_next >> 1);
    end
  end

  always_ff @(posedge rd_clk or negedge rd_half_rst_n) begin
    if (!rd_half_rst_n) begin
      out_valid_q <= 1'b0;
      out_data_q  <= '0;
    end else if (rd_load) begin
      out_valid_q <= 1'b1;
      out_data_q  <= mem_q[rd_ptr_q[ADDR_W-1:0]];
    end else if (rd_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  assign rd_valid = out_valid_q;
  assign rd_data  = out_data_q;

endmodule
