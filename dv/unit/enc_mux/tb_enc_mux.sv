// Harness of the mux-word model with its three balance FIFOs.
module tb_enc_mux
  import hsr_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [ELEM_LEN_W-1:0] bank0_lmax0,
    input  logic [ELEM_LEN_W-1:0] bank0_lmax1,
    input  logic [ELEM_LEN_W-1:0] bank0_lmax2,
    input  logic [ELEM_LEN_W-1:0] bank1_lmax0,
    input  logic [ELEM_LEN_W-1:0] bank1_lmax1,
    input  logic [ELEM_LEN_W-1:0] bank1_lmax2,
    input  logic                  elem_valid,
    input  logic [          79:0] elem_bits0,
    input  logic [          79:0] elem_bits1,
    input  logic [          79:0] elem_bits2,
    input  logic [ELEM_LEN_W-1:0] elem_len0,
    input  logic [ELEM_LEN_W-1:0] elem_len1,
    input  logic [ELEM_LEN_W-1:0] elem_len2,
    input  logic                  elem_line_first,
    input  logic                  elem_line_last,
    input  logic                  elem_row_first,
    input  logic                  elem_frame_first,
    input  logic                  elem_parity,
    output logic                  core_stall,
    output logic [           2:0] word_count,
    output logic [MUX_WORD_W-1:0] word_data0,
    output logic [MUX_WORD_W-1:0] word_data1,
    output logic [MUX_WORD_W-1:0] word_data2,
    output logic [MUX_WORD_W-1:0] word_data3,
    output logic [MUX_WORD_W-1:0] word_data4,
    output logic [MUX_WORD_W-1:0] word_data5,
    output logic                  chunk_start,
    output logic                  chunk_row_first,
    output logic                  chunk_frame_first,
    output logic                  chunk_parity,
    output logic                  chunk_end,
    output logic                  chunk_release,
    input  logic                  word_ready
);

  hsr_cfg_t cfg_bank[2];

  always_comb begin
    cfg_bank[0] = '0;
    cfg_bank[1] = '0;
    cfg_bank[0].lmax = {bank0_lmax2, bank0_lmax1, bank0_lmax0};
    cfg_bank[1].lmax = {bank1_lmax2, bank1_lmax1, bank1_lmax0};
  end

  logic [NUM_SUBSTREAMS-1:0][79:0] elem_bits;
  logic [NUM_SUBSTREAMS-1:0][ELEM_LEN_W-1:0] elem_len;
  logic [NUM_SUBSTREAMS-1:0][1:0] bal_ready;
  logic [NUM_SUBSTREAMS-1:0][1:0][MUX_WORD_W-1:0] bal_data;
  logic [NUM_SUBSTREAMS-1:0][1:0] bal_pop;
  logic bal_line_done;
  logic [2*NUM_SUBSTREAMS-1:0][MUX_WORD_W-1:0] word_data;

  assign elem_bits  = {elem_bits2, elem_bits1, elem_bits0};
  assign elem_len   = {elem_len2, elem_len1, elem_len0};
  assign word_data0 = word_data[0];
  assign word_data1 = word_data[1];
  assign word_data2 = word_data[2];
  assign word_data3 = word_data[3];
  assign word_data4 = word_data[4];
  assign word_data5 = word_data[5];

  for (genvar sub = 0; sub < NUM_SUBSTREAMS; sub++) begin : g_sub
    hsr_enc_balance u_balance (
        .clk           (clk),
        .rst_n         (rst_n),
        .elem_valid    (elem_valid),
        .elem_bits     (elem_bits[sub]),
        .elem_len      (elem_len[sub]),
        .elem_line_last(elem_line_last),
        .word_ready    (bal_ready[sub]),
        .word_data     (bal_data[sub]),
        .word_pop      (bal_pop[sub]),
        .line_done     (bal_line_done)
    );
  end

  hsr_enc_muxmodel u_muxmodel (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_bank         (cfg_bank),
      .elem_valid       (elem_valid),
      .elem_len         (elem_len),
      .elem_line_first  (elem_line_first),
      .elem_line_last   (elem_line_last),
      .elem_row_first   (elem_row_first),
      .elem_frame_first (elem_frame_first),
      .elem_parity      (elem_parity),
      .core_stall       (core_stall),
      .bal_ready        (bal_ready),
      .bal_data         (bal_data),
      .bal_pop          (bal_pop),
      .bal_line_done    (bal_line_done),
      .word_count       (word_count),
      .word_data        (word_data),
      .chunk_start      (chunk_start),
      .chunk_row_first  (chunk_row_first),
      .chunk_frame_first(chunk_frame_first),
      .chunk_parity     (chunk_parity),
      .chunk_end        (chunk_end),
      .chunk_release    (chunk_release),
      .word_ready       (word_ready)
  );

endmodule
