// Testbench wrapper of hsr_rate_ctrl with a bank select standing in for the frame parity.
module tb_rate_ctrl
  import hsr_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    cfg_we,
    input  logic                    cfg_bank_sel,
    input  logic [             7:0] cfg_addr,
    input  logic [            31:0] cfg_data,
    input  logic                    cfg_sel,
    input  logic                    line_start,
    input  logic                    row_start,
    output logic                    decide_ready,
    input  logic                    decide_en,
    input  logic                    decide_flat,
    output logic [        QP_W-1:0] decide_qp,
    output logic                    decide_coarse,
    output logic [        QP_W-1:0] prev_qp,
    input  logic                    report_en,
    input  logic [GROUP_BITS_W-1:0] report_con,
    output logic [     STUFF_W-1:0] report_stuff
);

  hsr_cfg_t cfg_bank[2];

  tb_cfg_banks u_cfg_banks (
      .clk         (clk),
      .cfg_we      (cfg_we),
      .cfg_bank_sel(cfg_bank_sel),
      .cfg_addr    (cfg_addr),
      .cfg_data    (cfg_data),
      .cfg_bank    (cfg_bank)
  );

  hsr_rate_ctrl u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_bank     (cfg_bank),
      .cfg_parity   (cfg_sel),
      .line_start   (line_start),
      .row_start    (row_start),
      .decide_ready (decide_ready),
      .decide_en    (decide_en),
      .decide_flat  (decide_flat),
      .decide_qp    (decide_qp),
      .decide_coarse(decide_coarse),
      .prev_qp      (prev_qp),
      .report_en    (report_en),
      .report_con   (report_con),
      .report_stuff (report_stuff)
  );

endmodule
