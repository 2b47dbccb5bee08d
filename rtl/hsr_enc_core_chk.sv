// Assertions on the encoder core: output hold under stall, decision cadence, modes, group assembly.
module hsr_enc_core_chk
  import hsr_pkg::*;
#(
    parameter int unsigned ERRORS_W = 2 * NUM_COMP * GROUP_PIXELS * RES_W
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   stall,
    input logic                                   grp_valid,
    input hsr_group_t                             grp,
    input logic                                   group_valid,
    input logic                                   loop_free,
    input logic       [         1:0]              loop_pending,
    input logic                                   loop_busy,
    input logic                                   lb_rd_next,
    input logic                                   lb_rd_valid,
    input logic                                   rc_decide_en,
    input logic                                   rc_decide_ready,
    input logic                                   rc_line_start,
    input logic                                   rc_line_active,
    input logic                                   asm_accept,
    input logic                                   asm_line_first,
    input logic       [         1:0]              asm_count,
    input hsr_mode_e                              decide_mode,
    input logic       [         3:0]              decide_bp_offset,
    input logic                                   decide_row_early,
    input logic                                   match_ready,
    input logic                                   match_found,
    input hsr_cfg_t                               cfg_bank        [2],
    input logic                                   est_fill,
    input logic                                   est_cost,
    input logic       [ERRORS_W-1:0]              est_errors,
    input logic                                   est_line_first,
    input logic                                   est_parity,
    input logic       [         1:0][   QP_W-1:0] est_first_qp,
    input logic       [    QP_W-1:0]              est_prev_qp,
    input logic       [NUM_COMP-1:0][SHIFT_W-1:0] est_shift
);

  a_output_hold :
  assert property (@(posedge clk) disable iff (!rst_n) grp_valid && stall |=> grp_valid && $stable(
      grp
  ));

  a_group_cadence :
  assert property (@(posedge clk) disable iff (!rst_n) group_valid |=> !group_valid [* 2]);

  a_decide_with_loop :
  assert property (@(posedge clk) disable iff (!rst_n) group_valid |-> loop_free && !stall);

  a_loop_busy :
  assert property (@(posedge clk) disable iff (!rst_n) loop_busy == (loop_pending != '0));

  a_decide_rate :
  assert property (@(posedge clk) disable iff (!rst_n) rc_decide_en |-> rc_decide_ready);

  // The encoder never gives up a line, so the rate model has decided every group of it.
  a_line_complete :
  assert property (@(posedge clk) disable iff (!rst_n) rc_line_start |-> !rc_line_active);

  a_previous_line :
  assert property (@(posedge clk) disable iff (!rst_n) lb_rd_next |-> lb_rd_valid);

  // MODE DECISION
  a_match_before_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
    group_valid && !decide_row_early |-> match_ready);

  a_ich_found :
  assert property (@(posedge clk) disable iff (!rst_n)
    group_valid && decide_mode == MODE_ICH |-> match_found && !decide_row_early);

  a_bp_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
    group_valid && decide_mode == MODE_BP |-> decide_bp_offset >= 4'd1 && decide_bp_offset <= 4'd9);

  // The estimate takes the shifts registered at the decision and at bank load. They must equal
  // those of QP(n-1) from the rate model, or of QP(0) at a line start.
  for (genvar k = 0; k < NUM_COMP; k++) begin : g_est_shift
    a_est_shift :
    assert property (@(posedge clk) disable iff (!rst_n) est_fill |-> est_shift[k] == qp_shift(
        est_line_first ? est_first_qp[est_parity] : est_prev_qp,
        comp_bits(
            cfg_bank[est_parity].depth, cfg_bank[est_parity].ycbcr, k
        ),
        k
    ));
  end

  // The cost stage takes the signs from the head, which must be the group sized a cycle before.
  a_est_head_held :
  assert property (@(posedge clk) disable iff (!rst_n) est_cost && !stall |-> $stable(est_errors));

  a_group_at_line_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    asm_accept && asm_line_first |-> asm_count == '0);

endmodule

bind hsr_enc_core hsr_enc_core_chk u_hsr_enc_core_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .stall           (stall),
    .grp_valid       (grp_valid),
    .grp             (grp),
    .group_valid     (group_valid),
    .loop_free       (loop_free),
    .loop_pending    (u_loop.load_pending),
    .loop_busy       (u_loop.load_busy),
    .lb_rd_next      (lb_rd_next),
    .lb_rd_valid     (lb_rd_valid),
    .rc_decide_en    (rc_decide_en),
    .rc_decide_ready (rc_decide_ready),
    .rc_line_start   (rc_line_start),
    .rc_line_active  (u_rate_ctrl.line_active),
    .asm_accept      (u_lookahead.assembly_accept),
    .asm_line_first  (u_lookahead.marks_s2.line_first),
    .asm_count       (u_lookahead.assembly_count),
    .decide_mode     (group.mode),
    .decide_bp_offset(group.bp_offset),
    .decide_row_early(group.src.row_early),
    .match_ready     (match_ready),
    .match_found     (match_found),
    .cfg_bank        (cfg_bank),
    .est_fill        (u_decide.est_fill_1),
    .est_cost        (u_decide.est_fill_2),
    .est_errors      ({head.dpcm_error, head.bp_error}),
    .est_line_first  (head.line_first),
    .est_parity      (head.parity),
    .est_first_qp    (u_decide.bank_first_qp),
    .est_prev_qp     (rc_prev_qp),
    .est_shift       (u_decide.est_shift)
);
