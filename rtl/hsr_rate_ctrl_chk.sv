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
    input logic region_early,
    input logic region_go,
    input logic [FULL_W:0] region_source,  // {full, act}
    input logic [FULL_W:0] reported_head,
    input logic limit_take,
    input logic [GROUP_IDX_W-1:0] limit_group,
    input logic drain_move,
    input logic drain_last,
    input logic [FULL_W-1:0] drain_sum,
    input logic [6:0] drain_group_bits,
    input logic [LINE_BITS_W-1:0] line_budget,
    input logic bound_move,
    input logic [6:0] bound_drain,
    input logic [6:0] bound_drain_prev,
    input logic [FULL_W-1:0] bound_rest,
    input logic signed [FULL_W+2:0] line_k2,
    input logic signed [FULL_W+2:0] cfg_mx_q,
    input logic [1:0][FULL_W+2:0] bound_limit,
    input logic [1:0] reported_valid,
    input logic reported_push,
    input logic reported_pop,
    input logic [2:0] meta_count,
    input logic [3:0] meta_head,  // {first, last, feeds} above the line tag
    input logic meta_head_exact,
    input logic signed [FULL_W+2:0] rep_pre,
    input logic rep_negative,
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

  // REGISTERED FORMS
  // The flags, limits and sign below are restructured for timing and must equal their
  // direct forms.
  logic signed [FULL_W+2:0] chk_t1;
  logic signed [FULL_W+2:0] chk_t2;
  logic signed [FULL_W+2:0] chk_min;
  logic [1:0][FULL_W+2:0] chk_limit;

  always_comb begin
    chk_t1 = cfg_mx_q + (FULL_W + 3)'(bound_drain);
    chk_t2 = line_k2 - (FULL_W + 3)'(bound_rest);
    chk_min = (chk_t1 < chk_t2) ? chk_t1 : chk_t2;
    chk_limit[0] = chk_min + (FULL_W + 3)'(bound_drain_prev) - (FULL_W + 3)'(cfg.worst_group);
    chk_limit[1] = chk_min + (FULL_W + 3)'(bound_drain_prev) - (FULL_W + 3)'(COARSE_COST);
    if (chk_min < 0) chk_limit = '1;
  end

  a_region_first :
  assert property (@(posedge clk) disable iff (!rst_n) region_first == (dec_group == '0));

  a_region_early :
  assert property (@(posedge clk) disable iff (!rst_n)
    region_early == (dec_group < GROUP_IDX_W'(2)));

  // The limits are partly summed a stage early, so they hold while the configuration keeps its
  // value of the line start, as the interface requires.
  hsr_cfg_t chk_cfg_line;
  logic chk_cfg_changed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_cfg_changed <= 1'b1;
    end else if (line_start) begin
      chk_cfg_changed <= 1'b0;
    end else if (cfg != chk_cfg_line) begin
      chk_cfg_changed <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (line_start) chk_cfg_line <= cfg;
  end

  a_bound_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    bound_move && !chk_cfg_changed && cfg == chk_cfg_line |-> bound_limit == chk_limit);

  a_region_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    region_go && !region_first && !chk_cfg_changed && cfg == chk_cfg_line |->
      region_source == (region_early ? {cfg.init_offset, cfg.act_th == '0} : reported_head));

  a_meta_head :
  assert property (@(posedge clk) disable iff (!rst_n) report_en |-> meta_head_exact);

  a_report_sign :
  assert property (@(posedge clk) disable iff (!rst_n) report_en |-> rep_negative == (rep_pre < 0));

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
    .region_early    (region_early),
    .region_go       (region_go),
    .region_source   (region_source),
    .reported_head   (reported_entry[0]),
    .limit_take      (limit_take),
    .limit_group     (limit_group),
    .drain_move      (drain_move),
    .drain_last      (drain_last),
    .drain_sum       (drain_sum),
    .drain_group_bits(drain_group_bits),
    .line_budget     (line_budget),
    .bound_move      (bound_move),
    .bound_drain     (bound_drain),
    .bound_drain_prev(bound_drain_prev),
    .bound_rest      (bound_rest),
    .line_k2         (line_k2),
    .cfg_mx_q        (cfg_mx_q),
    .bound_limit     (bound_limit),
    .reported_valid  (reported_valid),
    .reported_push   (reported_push),
    .reported_pop    (reported_pop),
    .meta_count      (meta_count),
    .meta_head       (meta_head[4:1]),
    .meta_head_exact (meta_head == meta_entry[meta_rd_ptr]),
    .rep_pre         (rep_pre),
    .rep_negative    (rep_negative),
    .rep_full_next   (rep_full_next)
);
