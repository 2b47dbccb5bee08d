// Miter of M06: the rate model whose T1 sign check subtracts d(n) against the original.
module hsr_rate_ctrl_miter
  import hsr_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input hsr_cfg_t                    cfg,
    input logic                        line_start,
    input logic                        row_start,
    input logic                        decide_en,
    input logic                        decide_flat,
    input logic                        report_en,
    input logic     [GROUP_BITS_W-1:0] report_con
);

  // RESET
  logic fv_first = 1'b1;

  always_ff @(posedge clk) fv_first <= 1'b0;

  // Both copies start from the same state, including the flops without reset.
  always_comb begin
    if (fv_first) begin
      assume (!rst_n);
      assume (a.cfg_mx_q == b.cfg_mx_q && a.cfg_ixm_q == b.cfg_ixm_q &&
              a.cfg_xgf_q == b.cfg_xgf_q && a.cfg_ifx_q == b.cfg_ifx_q &&
              a.cfg_mxx_q == b.cfg_mxx_q && a.cfg_mxc_q == b.cfg_mxc_q &&
              a.cfg_ifxx_q == b.cfg_ifxx_q && a.cfg_cg2_q == b.cfg_cg2_q &&
              a.cfg_groups_q == b.cfg_groups_q && a.cfg_ramp_q == b.cfg_ramp_q &&
              a.cfg_th_q == b.cfg_th_q && a.qp_table_q == b.qp_table_q &&
              a.cfg_init_above_q == b.cfg_init_above_q &&
              a.cfg_group_bits_q == b.cfg_group_bits_q &&
              a.cfg_last_bits_q == b.cfg_last_bits_q);
      assume (a.line_budget == b.line_budget && a.line_d0 == b.line_d0 &&
              a.line_fr1 == b.line_fr1 && a.line_k2 == b.line_k2 &&
              a.line_k2_t1 == b.line_k2_t1 && a.line_k2_x == b.line_k2_x &&
              a.line_k2_c == b.line_k2_c);
      assume (a.drain_group == b.drain_group && a.drain_last == b.drain_last &&
              a.drain_fraction == b.drain_fraction && a.drain_sum == b.drain_sum &&
              a.drain_prev == b.drain_prev && a.drain_coarse_rest == b.drain_coarse_rest &&
              a.drain_ramp == b.drain_ramp);
      assume (a.bound_group == b.bound_group && a.bound_last == b.bound_last &&
              a.bound_drain == b.bound_drain && a.bound_drain_prev == b.bound_drain_prev &&
              a.bound_rest == b.bound_rest && a.bound_t1_low == b.bound_t1_low &&
              a.bound_t1_neg == b.bound_t1_neg && a.bound_t2_neg == b.bound_t2_neg &&
              a.bound_by_t1 == b.bound_by_t1 && a.bound_by_t2 == b.bound_by_t2 &&
              a.bound_ramp == b.bound_ramp);
      assume (a.limit_group == b.limit_group && a.limit_last == b.limit_last &&
              a.limit_drain == b.limit_drain && a.limit_full == b.limit_full &&
              a.limit_region_th == b.limit_region_th);
      assume (a.reported_entry[0] == b.reported_entry[0] &&
              a.reported_entry[1] == b.reported_entry[1] &&
              a.region_source == b.region_source && a.result_qp == b.result_qp &&
              a.result_coarse == b.result_coarse && a.result_drain == b.result_drain &&
              a.result_last == b.result_last && a.result_feeds == b.result_feeds);
      assume (a.meta_head == b.meta_head && a.meta_entry[0] == b.meta_entry[0] &&
              a.meta_entry[1] == b.meta_entry[1] && a.meta_entry[2] == b.meta_entry[2] &&
              a.meta_entry[3] == b.meta_entry[3]);
    end
  end

  // ACCEPTED CONFIGURATION
  // Held from each line start until the drain of the line's last group, the only window in
  // which the sign check is written. The check accepts M >= I + X and I >= f + c, and the
  // derived f holds at least the flush words of the three substreams. So M - X >= 159 and
  // d(n) < 128 keeps both sums positive. The sign check reads M - X from a register, so the
  // window also takes the cycle after line_start (line_prep), before the drain stage starts.
  localparam int unsigned FLUSH_FLOOR = NUM_SUBSTREAMS * (MUX_WORD_W - 1);

  always_comb begin
    if (!fv_first && (line_start || a.line_prep || a.drain_valid)) begin
      assume (32'(cfg.model_size) >= 32'(cfg.init_offset) + 32'(cfg.worst_group));
      assume (32'(cfg.init_offset) >= 32'(cfg.flush_bound) + COARSE_COST);
      assume (32'(cfg.flush_bound) >= FLUSH_FLOOR);
    end
  end

  // COPIES
  // Both banks hold the free configuration, so the bank select is left at 0.
  hsr_cfg_t cfg_bank[2];

  assign cfg_bank[0] = cfg;
  assign cfg_bank[1] = cfg;

  logic [1:0]              decide_ready;
  logic [1:0][   QP_W-1:0] decide_qp;
  logic [1:0]              decide_coarse;
  logic [1:0][   QP_W-1:0] prev_qp;
  logic [1:0][STUFF_W-1:0] report_stuff;

  hsr_rate_ctrl a (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_bank     (cfg_bank),
      .cfg_parity   (1'b0),
      .line_start   (line_start),
      .row_start    (row_start),
      .decide_ready (decide_ready[0]),
      .decide_en    (decide_en),
      .decide_flat  (decide_flat),
      .decide_qp    (decide_qp[0]),
      .decide_coarse(decide_coarse[0]),
      .prev_qp      (prev_qp[0]),
      .report_en    (report_en),
      .report_con   (report_con),
      .report_stuff (report_stuff[0])
  );

  hsr_rate_ctrl_mutant b (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_bank     (cfg_bank),
      .cfg_parity   (1'b0),
      .line_start   (line_start),
      .row_start    (row_start),
      .decide_ready (decide_ready[1]),
      .decide_en    (decide_en),
      .decide_flat  (decide_flat),
      .decide_qp    (decide_qp[1]),
      .decide_coarse(decide_coarse[1]),
      .prev_qp      (prev_qp[1]),
      .report_en    (report_en),
      .report_con   (report_con),
      .report_stuff (report_stuff[1])
  );

  // PROPERTIES
  // Decisions and reports are left free, so the proof holds for any caller.
  same_outputs_a :
  assert property (@(posedge clk) fv_first || (decide_ready[0] == decide_ready[1] &&
      decide_qp[0] == decide_qp[1] && decide_coarse[0] == decide_coarse[1] &&
      prev_qp[0] == prev_qp[1] && report_stuff[0] == report_stuff[1]));

  // The sign check is read only while the threshold stage holds a group, and then it is clear
  // in both copies.
  sign_clear_a :
  assert property (@(posedge clk) fv_first || !a.bound_valid ||
      (!a.bound_t1_neg && !b.bound_t1_neg));

  // Every other flop agrees.
  same_config_a :
  assert property (@(posedge clk) fv_first || (a.cfg_mx_q == b.cfg_mx_q &&
      a.cfg_ixm_q == b.cfg_ixm_q && a.cfg_xgf_q == b.cfg_xgf_q && a.cfg_ifx_q == b.cfg_ifx_q &&
      a.cfg_mxx_q == b.cfg_mxx_q && a.cfg_mxc_q == b.cfg_mxc_q &&
      a.cfg_ifxx_q == b.cfg_ifxx_q && a.cfg_cg2_q == b.cfg_cg2_q &&
      a.cfg_groups_q == b.cfg_groups_q && a.cfg_ramp_q == b.cfg_ramp_q &&
      a.cfg_th_q == b.cfg_th_q && a.qp_table_q == b.qp_table_q &&
      a.cfg_init_above_q == b.cfg_init_above_q && a.cfg_group_bits_q == b.cfg_group_bits_q &&
      a.cfg_last_bits_q == b.cfg_last_bits_q));

  same_state_a :
  assert property (@(posedge clk) fv_first || (a.line_fr_carry == b.line_fr_carry &&
      a.line_prep == b.line_prep && a.line_budget == b.line_budget &&
      a.line_d0 == b.line_d0 && a.line_fr1 == b.line_fr1 && a.line_k2 == b.line_k2 &&
      a.line_k2_t1 == b.line_k2_t1 && a.line_k2_x == b.line_k2_x &&
      a.line_k2_c == b.line_k2_c &&
      a.drain_valid == b.drain_valid && a.drain_group == b.drain_group &&
      a.drain_last == b.drain_last && a.drain_fraction == b.drain_fraction &&
      a.drain_sum == b.drain_sum && a.drain_prev == b.drain_prev &&
      a.drain_coarse_rest == b.drain_coarse_rest && a.drain_ramp == b.drain_ramp &&
      a.bound_valid == b.bound_valid && a.bound_group == b.bound_group &&
      a.bound_last == b.bound_last && a.bound_drain == b.bound_drain &&
      a.bound_drain_prev == b.bound_drain_prev && a.bound_rest == b.bound_rest &&
      a.bound_t1_low == b.bound_t1_low && a.bound_t2_neg == b.bound_t2_neg &&
      a.bound_by_t1 == b.bound_by_t1 && a.bound_by_t2 == b.bound_by_t2 &&
      a.bound_ramp == b.bound_ramp &&
      a.limit_valid == b.limit_valid && a.limit_group == b.limit_group &&
      a.limit_last == b.limit_last && a.limit_drain == b.limit_drain &&
      a.limit_full == b.limit_full && a.limit_region_th == b.limit_region_th));

  same_decision_state_a :
  assert property (@(posedge clk) fv_first || (a.reported_valid == b.reported_valid &&
      a.reported_entry[0] == b.reported_entry[0] && a.reported_entry[1] == b.reported_entry[1] &&
      a.region_source == b.region_source && a.result_valid == b.result_valid &&
      a.result_qp == b.result_qp && a.result_coarse == b.result_coarse &&
      a.result_drain == b.result_drain && a.result_last == b.result_last &&
      a.result_feeds == b.result_feeds && a.dec_group == b.dec_group &&
      a.region_first == b.region_first && a.region_early == b.region_early &&
      a.dec_prev_coarse == b.dec_prev_coarse && a.dec_last_qp == b.dec_last_qp &&
      a.dec_line_tag == b.dec_line_tag && a.line_active == b.line_active &&
      a.meta_head == b.meta_head && a.meta_entry[0] == b.meta_entry[0] &&
      a.meta_entry[1] == b.meta_entry[1] && a.meta_entry[2] == b.meta_entry[2] &&
      a.meta_entry[3] == b.meta_entry[3] && a.meta_wr_ptr == b.meta_wr_ptr &&
      a.meta_rd_ptr == b.meta_rd_ptr && a.meta_count == b.meta_count &&
      a.rep_full == b.rep_full));

endmodule
