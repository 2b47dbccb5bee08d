// Testbench wrapper of hsr_enc_core with flat ports and indexed configuration writes.
module tb_enc_core
  import hsr_pkg::*;
#(
    parameter int unsigned MAX_SLICE_WIDTH = 1280
) (
    input logic clk,
    input logic rst_n,
    // configuration
    input logic cfg_we,
    input logic cfg_bank_sel,
    input logic [7:0] cfg_addr,
    input logic [31:0] cfg_data,
    // source pixels
    input logic in_valid,
    input logic [11:0] in_f0,
    input logic [11:0] in_f1,
    input logic [11:0] in_f2,
    input logic in_frame_first,
    input logic in_line_first,
    input logic in_line_last,
    input logic in_parity,
    output logic in_ready,
    // coded groups
    input logic stall_next,
    output logic stall,  // the core's registered copy
    output logic grp_valid,
    output logic [1:0] grp_mode,
    output logic [BP_OFFSET_W-1:0] grp_bp_offset,
    output logic [GROUP_PIXELS*ICH_INDEX_W-1:0] grp_ich_index,
    output logic grp_flat_next,
    output logic [QP_W-1:0] grp_qp,
    output logic [NUM_COMP*SHIFT_W-1:0] grp_shift,
    output logic [NUM_COMP*SIZE_W-1:0] grp_size,
    output logic [NUM_COMP*SIZE_W-1:0] grp_pred_size,
    output logic [NUM_COMP*GROUP_PIXELS*RES_W-1:0] grp_residual,
    output logic [NUM_SUBSTREAMS*STUFF_W-1:0] grp_stuff,
    output logic [NUM_SUBSTREAMS*ELEM_LEN_W-1:0] grp_elem_len,
    output logic [5:0] grp_flags  // line_first, line_last, row_first, frame_first, parity, error
);

  hsr_cfg_t    cfg_bank[2];
  hsr_in_pix_t in_pix;
  hsr_group_t  grp;

  tb_cfg_banks u_cfg_banks (
      .clk         (clk),
      .cfg_we      (cfg_we),
      .cfg_bank_sel(cfg_bank_sel),
      .cfg_addr    (cfg_addr),
      .cfg_data    (cfg_data),
      .cfg_bank    (cfg_bank)
  );

  assign in_pix = '{
          pix: '{f2: in_f2, f1: in_f1, f0: in_f0},
          frame_first: in_frame_first,
          line_first: in_line_first,
          line_last: in_line_last,
          parity: in_parity
      };

  hsr_enc_core #(
      .MAX_SLICE_WIDTH(MAX_SLICE_WIDTH)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg_bank  (cfg_bank),
      .in_valid  (in_valid),
      .in_pix    (in_pix),
      .in_ready  (in_ready),
      .grp_valid (grp_valid),
      .grp       (grp),
      .stall_next(stall_next)
  );

  assign stall = u_dut.stall;

  assign grp_mode = grp.mode;
  assign grp_bp_offset = grp.bp_offset;
  assign grp_ich_index = grp.ich_index;
  assign grp_flat_next = grp.flat_next;
  assign grp_qp = grp.qp;
  assign grp_shift = grp.shift;
  assign grp_size = grp.size;
  assign grp_pred_size = grp.pred_size;
  assign grp_residual = grp.residual;
  assign grp_stuff = grp.stuff;
  assign grp_elem_len = grp.elem_len;
  assign grp_flags = {
    grp.line_first, grp.line_last, grp.row_first, grp.frame_first, grp.parity, grp.error
  };

endmodule
