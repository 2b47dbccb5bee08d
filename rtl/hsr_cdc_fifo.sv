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
  // Each half is reset by its own reset only and learns of the other's through the agreement
  // levels. While a half is not live it offers nothing, and it empties its read register. The
  // pointers are not reset, because the peer may still be reading them, and are cleared once the
  // peer is idle.
  logic wr_half_rst_n;
  logic wr_reset_pending;
  logic wr_reset_request;
  logic wr_reset_answer;
  logic wr_live;
  logic wr_clear;
  logic rd_half_rst_n;
  logic rd_reset_pending;
  logic rd_reset_request;
  logic rd_reset_answer;
  logic rd_live;
  logic rd_clear;

  hsr_cdc_half_reset #(
      .SYNC_STAGES(SYNC_STAGES)
  ) u_wr_half_reset (
      .clk               (wr_clk),
      .rst_n             (wr_rst_n),
      .half_rst_n        (wr_half_rst_n),
      .reset_pending     (wr_reset_pending),
      .reset_request     (wr_reset_request),
      .reset_answer      (wr_reset_answer),
      .peer_reset_pending(rd_reset_pending),
      .peer_reset_request(rd_reset_request),
      .peer_reset_answer (rd_reset_answer),
      .live              (wr_live),
      .clear             (wr_clear)
  );

  hsr_cdc_half_reset #(
      .SYNC_STAGES(SYNC_STAGES)
  ) u_rd_half_reset (
      .clk               (rd_clk),
      .rst_n             (rd_rst_n),
      .half_rst_n        (rd_half_rst_n),
      .reset_pending     (rd_reset_pending),
      .reset_request     (rd_reset_request),
      .reset_answer      (rd_reset_answer),
      .peer_reset_pending(wr_reset_pending),
      .peer_reset_request(wr_reset_request),
      .peer_reset_answer (wr_reset_answer),
      .live              (rd_live),
      .clear             (rd_clear)
  );

  assign wr_peer_in_reset = !wr_live;
  assign rd_peer_in_reset = !rd_live;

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
  assign wr_ready = wr_live && !wr_full;
  assign wr_take = wr_valid && wr_ready;
  assign wr_ptr_next = wr_ptr_q + PTR_W'(1);

  always_ff @(posedge wr_clk) begin
    if (wr_clear) begin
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
  assign rd_load = rd_live && !rd_empty && (!out_valid_q || rd_ready);
  assign rd_ptr_next = rd_ptr_q + PTR_W'(1);

  always_ff @(posedge rd_clk) begin
    if (rd_clear) begin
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
    end else if (!rd_live) begin
      out_valid_q <= 1'b0;
      out_data_q  <= '0;
    end else if (rd_load) begin
      out_valid_q <= 1'b1;
      out_data_q  <= mem_q[rd_ptr_q[ADDR_W-1:0]];
    end else if (rd_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  // The register is emptied an edge after the half stops being live, so the valid is gated.
  assign rd_valid = out_valid_q && rd_live;
  assign rd_data  = out_data_q;

endmodule
