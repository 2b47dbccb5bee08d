// Assertions on the rate model: handshakes, groups in flight and the fullness bounds.
module hsr_rate_ctrl_chk
  import hsr_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,
    input hsr_cfg_t cfg,
    input logic line_start,
    input logic decide_ready,
    input logic decide_en,
    input logic decide_flat,
    input logic report_en,
    input logic [GROUP_IDX_W-1:0] dec_group,
    input logic dec_prev_coarse,
    input logic region_first,
    input logic limit_take,
    input logic [GROUP_IDX_W-1:0] limit_group,
    input logic drain_move,
    input logic drain_last,
    input logic [FULL_W-1:0] drain_sum,
    input logic [6:0] drain_group_bits,
    input logic [LINE_BITS_W-1:0] line_budget,
    input logic [1:0] reported_valid,
    input logic reported_push,
    input logic reported_pop,
    input logic [2:0] meta_count,
    input logic [3:0] meta_head,  // {first, last, feeds} above the line tag
    input logic signed [FULL_W+2:0] rep_pre,
    input logic [FULL_W-1:0] rep_full_next
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic [FULL_W-1:0] chk_model_size;
  logic signed [FULL_W+2:0] chk_end_bound;
  logic meta_first;
  logic meta_last;

  assign meta_first = meta_head[2];
  assign meta_last  = meta_head[1];

  // Bounds of the line being reported, taken at its first report.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_model_size <= '0;
      chk_end_bound  <= '0;
    end else if (report_en && meta_first) begin
      chk_model_size <= cfg.model_size;
      chk_end_bound  <= (FULL_W + 3)'(cfg.init_offset) - (FULL_W + 3)'(cfg.flush_bound);
    end
  end

  // HANDSHAKES
  a_decide_ready :
  assert property (@(posedge clk) disable iff (!rst_n) decide_en |-> decide_ready);

  a_report_after_decide :
  assert property (@(posedge clk) disable iff (!rst_n) report_en |-> meta_count != '0);

  a_meta_room :
  assert property (@(posedge clk) disable iff (!rst_n) decide_en && !report_en |-> meta_count < 3'd4);

  a_report_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) reported_push && !reported_pop |-> !reported_valid[1]);

  a_report_queue_pop :
  assert property (@(posedge clk) disable iff (!rst_n) reported_pop |-> reported_valid[0]);

  a_line_start_width :
  assert property (@(posedge clk) disable iff (!rst_n)
    line_start |-> cfg.groups >= GROUP_IDX_W'(RAMP_GROUPS + 2));

  a_flat_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_en && (region_first || dec_prev_coarse) |-> !decide_flat);

  a_threshold_order :
  assert property (@(posedge clk) disable iff (!rst_n) limit_take |-> limit_group == dec_group);

  // DRAIN AND FULLNESS
  a_line_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_move && drain_last |-> drain_sum + FULL_W'(drain_group_bits) == FULL_W'(line_budget));

  a_stuff_range :
  assert property (@(posedge clk) disable iff (!rst_n) report_en |-> rep_pre >= -$signed(
      (FULL_W + 3)'(STUFF_MAX)
  ));

  a_full_max :
  assert property (@(posedge clk) disable iff (!rst_n)
    report_en && !meta_first |-> rep_full_next <= chk_model_size);

  a_full_max_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    report_en && meta_first |-> rep_full_next <= cfg.model_size);

  a_full_line_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    report_en && meta_last && !meta_first |->
      $signed(
      (FULL_W + 3)'(rep_full_next)
  ) <= chk_end_bound);

endmodule

bind hsr_rate_ctrl hsr_rate_ctrl_chk u_hsr_rate_ctrl_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg             (cfg),
    .line_start      (line_start),
    .decide_ready    (decide_ready),
    .decide_en       (decide_en),
    .decide_flat     (decide_flat),
    .report_en       (report_en),
    .dec_group       (dec_group),
    .dec_prev_coarse (dec_prev_coarse),
    .region_first    (region_first),
    .limit_take      (limit_take),
    .limit_group     (limit_group),
    .drain_move      (drain_move),
    .drain_last      (drain_last),
    .drain_sum       (drain_sum),
    .drain_group_bits(drain_group_bits),
    .line_budget     (line_budget),
    .reported_valid  (reported_valid),
    .reported_push   (reported_push),
    .reported_pop    (reported_pop),
    .meta_count      (meta_count),
    .meta_head       (meta_head[4:1]),
    .rep_pre         (rep_pre),
    .rep_full_next   (rep_full_next)
);
