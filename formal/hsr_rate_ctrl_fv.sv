// Proof harness of the rate model: fullness bounds and line budget from reports, drains and stuffing.
module hsr_rate_ctrl_fv
  import hsr_pkg::*;
#(
    parameter int unsigned WIDTH    = 15,   // slice width in pixels
    parameter int unsigned BPP_X16  = 288,
    parameter int unsigned MODEL    = 195,  // M
    parameter int unsigned INIT     = 40,   // I
    parameter int unsigned WORST    = 155,  // X
    parameter int unsigned FLUSH    = 20,   // f
    parameter int unsigned WAIT_MAX = 3  // cycles
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    line_start,
    input logic                    row_start,
    input logic                    decide_en,
    input logic                    decide_flat,
    input logic                    report_en,
    input logic [GROUP_BITS_W-1:0] report_con
);

  localparam int unsigned MON_W = 20;  // signed monitor arithmetic
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned GROUPS = (WIDTH + GROUP_PIXELS - 1) / GROUP_PIXELS;
  localparam int unsigned LAST_PIXELS = WIDTH - GROUP_PIXELS * (GROUPS - 1);

  typedef logic signed [MON_W-1:0] mon_t;

  // RESET
  logic fv_first = 1'b1;

  always_ff @(posedge clk) fv_first <= 1'b0;

  always_comb begin
    if (fv_first) assume (!rst_n);
    else assume (rst_n);
  end

  // CONFIGURATION
  // Every value is a parameter, so that the solver sees constant factors and bounds.

  if (BPP_X16 < BPP_X16_MIN || BPP_X16 > BPP_X16_MAX) begin : g_bpp_check
    $error("hsr_rate_ctrl_fv: BPP_X16 out of range");
  end
  if (WORST < COARSE_COST || WORST > 215) begin : g_worst_check
    $error("hsr_rate_ctrl_fv: WORST out of range");
  end
  if (COARSE_COST * GROUPS + FLUSH > WIDTH * BPP_X16 / 16) begin : g_budget_check
    $error("hsr_rate_ctrl_fv: c x G + f exceeds Bmin");
  end
  if (INIT < FLUSH + COARSE_COST || MODEL < INIT + WORST || MODEL > 32767) begin : g_model_check
    $error("hsr_rate_ctrl_fv: I or M breaks the configuration check");
  end

  logic [WIDTH_W-1:0] cfg_width;
  logic [GROUP_IDX_W-1:0] cfg_groups;
  logic [1:0] cfg_last_pixels;
  logic [BPP_W-1:0] cfg_bpp;
  logic [WIDTH_W+BPP_W-1:0] cfg_width_bpp;
  logic [FULL_W-1:0] cfg_model;
  logic [FULL_W-1:0] cfg_init;
  logic [GROUP_BITS_W-1:0] cfg_worst;
  logic [9:0] cfg_flush;

  assign cfg_width = WIDTH_W'(WIDTH);
  assign cfg_groups = GROUP_IDX_W'(GROUPS);
  assign cfg_last_pixels = 2'(LAST_PIXELS);
  assign cfg_bpp = BPP_W'(BPP_X16);
  assign cfg_width_bpp = (WIDTH_W + BPP_W)'(WIDTH * BPP_X16);
  assign cfg_model = FULL_W'(MODEL);
  assign cfg_init = FULL_W'(INIT);
  assign cfg_worst = GROUP_BITS_W'(WORST);
  assign cfg_flush = 10'(FLUSH);

  hsr_cfg_t cfg;

  always_comb begin
    cfg                   = '0;
    cfg.bpp_x16           = cfg_bpp;
    cfg.slice_width       = cfg_width;
    cfg.model_size        = cfg_model;
    cfg.init_offset       = cfg_init;
    cfg.qp_base           = QP_W'(5);
    cfg.qp_max            = QP_W'(15);
    cfg.flat_delta        = 4'd4;
    cfg.act_delta         = 4'd1;
    cfg.act_th            = ACT_TH_W'(48);
    cfg.ramp_step         = 8'd16;
    cfg.groups            = cfg_groups;
    cfg.last_group_pixels = cfg_last_pixels;
    cfg.width_bpp         = cfg_width_bpp;
    cfg.worst_group       = cfg_worst;
    cfg.flush_bound       = cfg_flush;
    for (int k = 0; k < RC_REGIONS - 1; k++) cfg.rc_th[k] = FULL_W'(512 * (k + 1));
  end

  // UNIT
  // Both banks hold the same values, so the bank select is left at 0.
  hsr_cfg_t cfg_bank[2];

  assign cfg_bank[0] = cfg;
  assign cfg_bank[1] = cfg;

  logic decide_ready;
  logic [QP_W-1:0] decide_qp;
  logic decide_coarse;
  logic [QP_W-1:0] prev_qp;
  logic [STUFF_W-1:0] report_stuff;

  hsr_rate_ctrl u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_bank     (cfg_bank),
      .cfg_parity   (1'b0),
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

  // GROUPS IN FLIGHT
  // Coarse flags of decided groups, reported in decision order.
  logic [QUEUE_DEPTH-1:0] queue_coarse;
  logic [2:0] queue_count;
  logic head_coarse;
  logic [GROUP_IDX_W-1:0] line_decided;
  logic line_open;
  logic last_coarse;

  assign head_coarse = queue_coarse[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_coarse <= '0;
      queue_count  <= '0;
      line_decided <= '0;
      line_open    <= 1'b0;
      last_coarse  <= 1'b0;
    end else begin
      if (report_en) queue_coarse <= queue_coarse >> 1;
      if (decide_en) queue_coarse[3'(queue_count)-3'(report_en)] <= decide_coarse;
      queue_count <= queue_count + 3'(decide_en) - 3'(report_en);
      if (line_start) begin
        line_decided <= '0;
        line_open    <= 1'b1;
      end else if (decide_en) begin
        line_decided <= line_decided + 1'b1;
        last_coarse  <= decide_coarse;
      end
    end
  end

  // ENVIRONMENT
  always_comb begin
    if (!fv_first) begin
      assume (!decide_en || decide_ready);
      assume (!report_en || queue_count != '0);
      assume (!line_start || (queue_count == '0 && !decide_en && !report_en));
      assume (!(decide_en && decide_flat && (line_decided == '0 || last_coarse)));
      if (report_en && head_coarse) assume (report_con == GROUP_BITS_W'(COARSE_COST));
      if (report_en && !head_coarse) assume (report_con <= cfg_worst);
    end
  end

  // FULLNESS MONITOR
  // F = I + P - D, with P the content and stuffing reported so far and D the drain.
  logic                   mon_active;
  logic [GROUP_IDX_W-1:0] mon_index;
  logic [            3:0] mon_fraction;
  logic [            3:0] mon_fraction_line;  // fraction carried into the next line
  mon_t                   mon_full;
  mon_t                   mon_emitted;  // P
  mon_t                   mon_drained;  // D
  mon_t                   mon_budget;  // B(L)

  logic [            3:0] start_fraction;
  logic [WIDTH_W+BPP_W:0] start_total;
  logic [      BPP_W+5:0] group_total;
  mon_t                   group_drain;
  mon_t                   full_next;
  mon_t                   emitted_next;
  mon_t                   drained_next;
  logic                   group_last;

  assign start_fraction = row_start ? 4'd0 : mon_fraction_line;
  assign start_total = (WIDTH_W + BPP_W + 1)'(cfg_width_bpp) + (WIDTH_W + BPP_W + 1)'(start_fraction);
  assign group_last = (mon_index == cfg_groups - 1'b1);
  assign group_total = (group_last ? (BPP_W + 6)'(cfg_bpp) * (BPP_W + 6)'(LAST_PIXELS)
                                    : (BPP_W + 6)'(cfg_bpp) * (BPP_W + 6)'(GROUP_PIXELS))
                     + (BPP_W + 6)'(mon_fraction);
  assign group_drain = mon_t'(group_total >> 4);
  assign emitted_next = mon_emitted + mon_t'(report_con) + mon_t'(report_stuff);
  assign drained_next = mon_drained + group_drain;
  assign full_next = mon_full + mon_t'(report_con) + mon_t'(report_stuff) - group_drain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_active        <= 1'b0;
      mon_index         <= '0;
      mon_fraction      <= '0;
      mon_fraction_line <= '0;
      mon_full          <= '0;
      mon_emitted       <= '0;
      mon_drained       <= '0;
      mon_budget        <= '0;
    end else if (line_start) begin
      mon_active        <= 1'b1;
      mon_index         <= '0;
      mon_fraction      <= start_fraction;
      mon_fraction_line <= start_total[3:0];
      mon_full          <= mon_t'(cfg_init);
      mon_emitted       <= '0;
      mon_drained       <= '0;
      mon_budget        <= mon_t'(start_total >> 4);
    end else if (report_en && mon_active) begin
      mon_index    <= mon_index + 1'b1;
      mon_fraction <= group_total[3:0];
      mon_full     <= full_next;
      mon_emitted  <= emitted_next;
      mon_drained  <= drained_next;
    end
  end

  // PROGRESS
  // Group n can be decided once n - 1 is decided and n - 2 is reported.
  logic                   decide_due;
  logic [            3:0] wait_cycles;
  logic [GROUP_IDX_W-1:0] line_reported;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) line_reported <= '0;
    else if (line_start) line_reported <= '0;
    else if (report_en) line_reported <= line_reported + 1'b1;
  end

  assign decide_due = line_open && !line_start && (line_decided < cfg_groups)
                    && (line_decided < 2 || line_reported + 1'b1 >= line_decided);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_cycles <= '0;
    else if (decide_due && !decide_ready) wait_cycles <= wait_cycles + 1'b1;
    else wait_cycles <= '0;
  end

  // INDUCTION INVARIANTS
  // The proof is a k-induction, so every relation that the properties rest on is stated here:
  // each registered term against its direct form, each stage against the group it holds, and
  // the fullness against the coarse rule. None of them holds in the reset cycle.
  typedef logic signed [FULL_W+2:0] term_t;

  logic [1:0] fv_age = '0;  // cycles since the first, saturating
  logic [3:0] fv_line_fraction;  // drain fraction at the line start

  always_ff @(posedge clk) begin
    if (fv_age != 2'd3) fv_age <= fv_age + 1'b1;
    if (line_start) fv_line_fraction <= start_fraction;
  end

  term_t cfg_term_mx;
  term_t cfg_term_ifx;
  term_t [1:0] cfg_term_cost;  // X, c
  logic [BPP_W+1:0] line_term_t0;
  logic [FULL_W+2:0] bound_term_t1;
  logic [FULL_W+2:0] bound_term_t2;
  logic [FULL_W+2:0] bound_term_min;
  logic [1:0][FULL_W+2:0] bound_term_limit;

  assign cfg_term_mx = term_t'(cfg_model) - term_t'(cfg_worst);
  assign cfg_term_ifx = term_t'(cfg_init) - term_t'(cfg_flush) - term_t'(cfg_worst);
  assign cfg_term_cost[0] = term_t'(cfg_worst);
  assign cfg_term_cost[1] = term_t'(COARSE_COST);
  assign line_term_t0 = (BPP_W + 2)'(3 * BPP_X16) + (BPP_W + 2)'(fv_line_fraction);

  always_comb begin
    bound_term_t1 = cfg_term_mx + term_t'(u_dut.bound_drain);
    bound_term_t2 = u_dut.line_k2 - term_t'(u_dut.bound_rest);
    bound_term_min = (signed'(bound_term_t1) < signed'(bound_term_t2)) ? bound_term_t1 :
        bound_term_t2;
    for (int x = 0; x < 2; x++) begin
      bound_term_limit[x] = bound_term_min + term_t'(u_dut.bound_drain_prev) - cfg_term_cost[x];
    end
    if (signed'(bound_term_min) < 0) bound_term_limit = '1;
  end

  // Configuration terms
  always_comb begin
    if (fv_age != 2'd0) begin
      assert (u_dut.cfg_mx_q == cfg_term_mx);
      assert (u_dut.cfg_ixm_q == term_t'(cfg_init) + term_t'(cfg_worst) - term_t'(cfg_model));
      assert (u_dut.cfg_xgf_q == term_t'(cfg_worst) + term_t'(COARSE_COST * (GROUPS - 1)) +
          term_t'(cfg_flush));
      assert (u_dut.cfg_ifx_q == cfg_term_ifx);
      assert (u_dut.cfg_mxx_q == cfg_term_mx - cfg_term_cost[0]);
      assert (u_dut.cfg_mxc_q == cfg_term_mx - cfg_term_cost[1]);
      assert (u_dut.cfg_ifxx_q == cfg_term_ifx - cfg_term_cost[0]);
      assert (u_dut.cfg_cg2_q == FULL_W'(COARSE_COST * (GROUPS - 2)));
      assert (u_dut.cfg_groups_q == cfg.groups);
      assert (u_dut.cfg_ramp_q == cfg.ramp_step);
      assert (u_dut.cfg_th_q == cfg.rc_th);
      assert (u_dut.cfg_group_bits_q == (BPP_W + 2)'(3 * BPP_X16));
      assert (u_dut.cfg_last_bits_q == (BPP_W + 2)'(LAST_PIXELS * BPP_X16));
      assert (u_dut.qp_table_q == u_dut.qp_table_d);
      for (int k = 0; k < RC_REGIONS - 1; k++) begin
        assert (u_dut.cfg_init_above_q[k] == (cfg_init >= cfg.rc_th[k]));
      end
    end
  end

  // Line terms
  always_comb begin
    if (fv_age != 2'd0) begin
      assert (u_dut.line_fr_carry == mon_fraction_line);
      assert (!u_dut.line_prep || (!u_dut.drain_valid && !u_dut.bound_valid && !u_dut.limit_valid));
    end
    if (fv_age != 2'd0 && mon_active) begin
      assert (mon_t'(u_dut.line_budget) == mon_budget);
      assert ({u_dut.line_d0, u_dut.line_fr1} == line_term_t0);
    end
    if (fv_age[1] && !u_dut.line_prep) begin
      assert (u_dut.line_k2 == term_t'(u_dut.line_budget) + cfg_term_ifx);
      assert (u_dut.line_k2_t1 == term_t'(u_dut.line_budget) + term_t'(cfg_init) -
          term_t'(cfg_flush) - term_t'(cfg_model));
      assert (u_dut.line_k2_x == u_dut.line_k2 - cfg_term_cost[0]);
      assert (u_dut.line_k2_c == u_dut.line_k2 - cfg_term_cost[1]);
    end
  end

  // Threshold stage input
  always_comb begin
    if (fv_age != 2'd0 && u_dut.bound_valid) begin
      assert (u_dut.bound_t1_low == (signed'(bound_term_t1) < signed'(bound_term_t2)));
      assert (u_dut.bound_t1_neg == (signed'(bound_term_t1) < 0));
      assert (u_dut.bound_t2_neg == (signed'(bound_term_t2) < 0));
      for (int x = 0; x < 2; x++) begin
        assert (u_dut.bound_by_t1[x] == bound_term_t1 + term_t'(u_dut.bound_drain_prev) -
            cfg_term_cost[x]);
        assert (u_dut.bound_by_t2[x] == bound_term_t2 + term_t'(u_dut.bound_drain_prev) -
            cfg_term_cost[x]);
      end
      assert (u_dut.bound_limit == bound_term_limit);
    end
  end

  // Stage contents by group
  // P(n) is 16 times the drain of groups 0 to n - 1 plus the fraction of the line start.
  localparam int unsigned GROUP_UNITS = GROUP_PIXELS * BPP_X16;
  localparam int unsigned LINE_UNITS = (GROUPS - 1) * GROUP_UNITS + LAST_PIXELS * BPP_X16;
  localparam int unsigned DRAIN_W = 7;

  function automatic logic [19:0] units_before(input logic [GROUP_IDX_W-1:0] group,
                                               input logic [3:0] fraction);
    if (group >= GROUP_IDX_W'(GROUPS)) return 20'(LINE_UNITS) + 20'(fraction);
    return 20'(group) * 20'(GROUP_UNITS) + 20'(fraction);
  endfunction

  function automatic logic [DRAIN_W-1:0] drain_of(input logic [GROUP_IDX_W-1:0] group,
                                                  input logic [3:0] fraction);
    return DRAIN_W'((units_before(group + 1'b1, fraction) >> 4) -
                    (units_before(group, fraction) >> 4));
  endfunction

  function automatic logic [FULL_W-1:0] ramp_of(input logic [GROUP_IDX_W-1:0] group);
    logic [FULL_W-1:0] ramp;
    ramp = '0;
    for (int j = 1; j < GROUPS; j++) begin
      if (GROUP_IDX_W'(j) < group) begin
        ramp = (j + RAMP_GROUPS + 2 > GROUPS) ? ramp + FULL_W'(cfg.ramp_step) : '0;
      end
    end
    return ramp;
  endfunction

  logic [GROUP_IDX_W-1:0] drain_term_group;
  logic [GROUP_IDX_W-1:0] bound_term_group;
  logic [GROUP_IDX_W-1:0] limit_term_group;
  logic [19:0] drain_term_units;

  assign drain_term_group = u_dut.drain_group;
  assign bound_term_group = u_dut.bound_group;
  assign limit_term_group = u_dut.limit_group;
  assign drain_term_units = units_before(drain_term_group, fv_line_fraction);

  always_comb begin
    if (fv_age != 2'd0 && u_dut.drain_valid) begin
      assert (drain_term_group >= 1 && drain_term_group < GROUP_IDX_W'(GROUPS));
      assert (u_dut.drain_last == (drain_term_group == GROUP_IDX_W'(GROUPS - 1)));
      assert ({u_dut.drain_sum, u_dut.drain_fraction} == drain_term_units);
      assert (u_dut.drain_prev == drain_of(drain_term_group - 1'b1, fv_line_fraction));
      assert (u_dut.drain_coarse_rest ==
          FULL_W'(COARSE_COST) * FULL_W'(GROUPS - 1 - drain_term_group));
      assert (u_dut.drain_ramp == ramp_of(drain_term_group));
    end
    if (fv_age != 2'd0 && u_dut.bound_valid) begin
      assert (bound_term_group >= 1 && bound_term_group < GROUP_IDX_W'(GROUPS));
      assert (u_dut.bound_last == (bound_term_group == GROUP_IDX_W'(GROUPS - 1)));
      assert (u_dut.bound_drain == drain_of(bound_term_group, fv_line_fraction));
      assert (u_dut.bound_drain_prev == drain_of(bound_term_group - 1'b1, fv_line_fraction));
      assert (u_dut.bound_rest == FULL_W'(COARSE_COST) * FULL_W'(GROUPS - 1 - bound_term_group) +
          FULL_W'(units_before(bound_term_group, fv_line_fraction) >> 4));
      assert (u_dut.bound_ramp == ramp_of(bound_term_group));
      assert (!u_dut.drain_valid || drain_term_group == bound_term_group + 1'b1);
    end
    if (fv_age != 2'd0 && u_dut.limit_valid) begin
      assert (limit_term_group >= 1 && limit_term_group < GROUP_IDX_W'(GROUPS));
      assert (u_dut.limit_last == (limit_term_group == GROUP_IDX_W'(GROUPS - 1)));
      assert (u_dut.limit_drain == drain_of(limit_term_group, fv_line_fraction));
      assert (!u_dut.bound_valid || bound_term_group == limit_term_group + 1'b1);
      assert (limit_term_group ==
          u_dut.dec_group + GROUP_IDX_W'(u_dut.result_valid | u_dut.region_first));
      for (int k = 0; k < RC_REGIONS - 1; k++) begin
        assert (u_dut.limit_region_th[k] ==
            term_t'(cfg.rc_th[k]) - term_t'(ramp_of(limit_term_group)));
      end
    end
  end

  // Decision rule
  // The rule is evaluated on the unit's own fullness: hist_full[0] is F(m - 1) and hist_full[1]
  // F(m - 2), m being the next group to report.
  logic [1:0][FULL_W-1:0] hist_full;
  logic [FULL_W-1:0] hist_full_two;
  logic hist_coarse;  // coarse(m - 1)

  assign hist_full[0] = (mon_index == '0) ? cfg_init : u_dut.rep_full;
  assign hist_full[1] = hist_full_two;

  always_ff @(posedge clk) begin
    if (line_start) begin
      hist_full_two <= cfg_init;
      hist_coarse   <= 1'b0;
    end else if (report_en && mon_active) begin
      hist_full_two <= hist_full[0];
      hist_coarse   <= head_coarse;
    end
  end

  function automatic logic free_rule(input logic [GROUP_IDX_W-1:0] group,
                                     input logic [FULL_W-1:0] full_two,  // F(n - 2)
                                     input logic prev_coarse, input logic [3:0] fraction);
    mon_t step;
    mon_t start;
    mon_t end_full;
    step = (group == '0) ? '0 : prev_coarse ? mon_t'(COARSE_COST) : mon_t'(WORST);
    start = mon_t'(full_two) + step;
    if (group != '0) start = start - mon_t'(drain_of(group - 1'b1, fraction));
    if (start < 0) start = '0;
    end_full = start + mon_t'(WORST) - mon_t'(drain_of(group, fraction));
    return (end_full <= mon_t'(MODEL)) &&
        (end_full + mon_t'(COARSE_COST) * (mon_t'(GROUPS - 1) - mon_t'(group)) -
         mon_t'(units_before(GROUP_IDX_W'(GROUPS), fraction) >> 4) +
         mon_t'(units_before(group + 1'b1, fraction) >> 4) <= mon_t'(INIT) - mon_t'(FLUSH));
  endfunction

  function automatic logic [1:0][FULL_W+2:0] limit_rule(input logic [GROUP_IDX_W-1:0] group,
                                                        input logic [3:0] fraction);
    term_t t1;
    term_t t2;
    term_t least;
    logic [1:0][FULL_W+2:0] limit;
    t1 = term_t'(MODEL) - term_t'(WORST) + term_t'(drain_of(group, fraction));
    t2 = term_t'(units_before(GROUP_IDX_W'(GROUPS), fraction) >> 4) + term_t'(INIT) -
        term_t'(FLUSH) - term_t'(WORST) -
        term_t'(COARSE_COST) * (term_t'(GROUPS - 1) - term_t'(group)) -
        term_t'(units_before(group, fraction) >> 4);
    least = (t1 < t2) ? t1 : t2;
    limit[0] = least + term_t'(drain_of(group - 1'b1, fraction)) - term_t'(WORST);
    limit[1] = least + term_t'(drain_of(group - 1'b1, fraction)) - term_t'(COARSE_COST);
    if (least < 0) limit = '1;
    return limit;
  endfunction

  logic [GROUP_IDX_W-1:0] mon_next;  // m + 1
  logic [GROUP_IDX_W:0] region_done;  // groups past the region stage
  logic [GROUP_IDX_W:0] report_low;  // oldest fullness still queued
  logic [GROUP_IDX_W:0] report_end;  // one past the newest
  logic [1:0] report_count;

  assign mon_next = mon_index + 1'b1;
  assign region_done = (GROUP_IDX_W + 1)'(u_dut.dec_group) + (GROUP_IDX_W + 1)'(u_dut.result_valid);
  assign report_low = (region_done >= 2) ? region_done - 2'd2 : '0;
  assign report_end = ((GROUP_IDX_W + 1)'(mon_index) < (GROUP_IDX_W + 1)'(GROUPS - 2)) ?
      (GROUP_IDX_W + 1)'(mon_index) : (GROUP_IDX_W + 1)'(GROUPS - 2);
  assign report_count = (report_end > report_low) ? 2'(report_end - report_low) : 2'd0;

  always_comb begin
    assert (fv_first == (fv_age == 2'd0));
    if (fv_age == 2'd1) begin
      assert (!(u_dut.drain_valid || u_dut.bound_valid || u_dut.limit_valid ||
          u_dut.result_valid || u_dut.line_prep || u_dut.line_active || mon_active));
    end
    if (fv_age != 2'd0) begin
      assert (u_dut.dec_group == line_decided);
      assert (u_dut.region_first == (line_decided == '0));
      assert (u_dut.region_early == (line_decided < GROUP_IDX_W'(2)));
      assert (line_decided == '0 || u_dut.dec_prev_coarse == last_coarse);
      assert (u_dut.meta_count == queue_count);
      assert (u_dut.meta_wr_ptr == u_dut.meta_rd_ptr + u_dut.meta_count[1:0]);
      assert (queue_count <= 3'd2);
      assert (line_decided <= GROUP_IDX_W'(GROUPS));
      assert (!(u_dut.line_active || u_dut.result_valid) || line_decided < GROUP_IDX_W'(GROUPS));
      assert (!u_dut.result_valid || u_dut.line_active);
      assert (mon_active || (queue_count == '0 && line_decided == '0 && !u_dut.line_active &&
          !u_dut.result_valid));
    end
    if (fv_age != 2'd0 && mon_active) begin
      assert (mon_index == line_reported);
      assert ((GROUP_IDX_W + 1)'(line_decided) == (GROUP_IDX_W + 1)'(line_reported) +
          (GROUP_IDX_W + 1)'(queue_count));
      assert (mon_index <= GROUP_IDX_W'(GROUPS));
      assert (mon_drained == mon_t'(units_before(mon_index, fv_line_fraction) >> 4));
      assert (mon_fraction == units_before(mon_index, fv_line_fraction) % 16);
      assert (mon_full == mon_t'(cfg_init) + mon_emitted - mon_drained);
      assert (mon_index != '0 || (mon_emitted == '0 && mon_drained == '0));
      assert (mon_budget == mon_t'(units_before(GROUP_IDX_W'(GROUPS), fv_line_fraction) >> 4));
      assert (mon_index == '0 || mon_full[FULL_W-1:0] == u_dut.rep_full);
      assert (line_decided == '0 ||
          last_coarse == ((queue_count == '0) ? hist_coarse :
                                                queue_coarse[2'(queue_count - 1'b1)]));
      for (int k = 0; k < 2; k++) begin
        if (3'(k) < queue_count) begin
          assert (u_dut.meta_entry[u_dut.meta_rd_ptr + 2'(k)] == {
              drain_of(mon_index + GROUP_IDX_W'(k), fv_line_fraction),
              mon_index + GROUP_IDX_W'(k) == '0,
              mon_index + GROUP_IDX_W'(k) == GROUP_IDX_W'(GROUPS - 1),
              (GROUP_IDX_W + 1)'(mon_index) + (GROUP_IDX_W + 1)'(k + 2) <
                  (GROUP_IDX_W + 1)'(GROUPS),
              u_dut.dec_line_tag
          });
        end
      end
      if (queue_count != '0) begin
        assert (u_dut.meta_head == u_dut.meta_entry[u_dut.meta_rd_ptr]);
        assert (queue_coarse[0] == !free_rule(mon_index, hist_full[1], hist_coarse,
                                               fv_line_fraction));
      end
      if (queue_count == 3'd2) begin
        assert (queue_coarse[1] == !free_rule(mon_next, hist_full[0], queue_coarse[0],
                                               fv_line_fraction));
      end
      if (u_dut.result_valid) begin
        assert (queue_count <= 3'd1);
        assert (u_dut.result_coarse == !free_rule(u_dut.dec_group,
                                                  hist_full[queue_count[0] ? 0 : 1],
                                                  u_dut.dec_prev_coarse, fv_line_fraction));
        assert (u_dut.result_drain == drain_of(u_dut.dec_group, fv_line_fraction));
        assert (u_dut.result_last == (u_dut.dec_group == GROUP_IDX_W'(GROUPS - 1)));
        assert (u_dut.result_feeds == ((GROUP_IDX_W + 1)'(u_dut.dec_group) + (GROUP_IDX_W + 1)'(2) <
            (GROUP_IDX_W + 1)'(GROUPS)));
      end
      assert (u_dut.reported_valid == ((report_count == 2'd0) ? 2'b00 :
          (report_count == 2'd1) ? 2'b01 : 2'b11));
      if (report_count != 2'd0) begin
        assert (u_dut.reported_entry[0].full ==
            hist_full[((GROUP_IDX_W + 1)'(mon_index) == report_low + 1'b1) ? 0 : 1]);
      end
      if (report_count == 2'd2) begin
        assert (u_dut.reported_entry[1].full == hist_full[0]);
      end
      if (u_dut.region_early) begin
        assert (u_dut.region_source == {cfg_init, cfg.act_th == '0});
      end else if (u_dut.reported_valid[0]) begin
        assert (u_dut.region_source == u_dut.reported_entry[0]);
      end
      if (u_dut.limit_valid) begin
        assert (u_dut.limit_full == limit_rule(limit_term_group, fv_line_fraction));
      end
    end
  end

  // Fullness invariants
  // F(m - 1) is in range, bounded by the rule's start term of group m - 1, and the line still
  // ends within I - f if every group from m on is coarse.
  mon_t full_start;  // A(m - 1) with the content bound of group m - 1

  always_comb begin
    full_start = mon_t'(hist_full_two) + (hist_coarse ? mon_t'(COARSE_COST) : mon_t'(WORST)) -
        mon_t'(drain_of(mon_index - 1'b1, fv_line_fraction));
    if (full_start < 0) full_start = '0;
    if (fv_age != 2'd0 && mon_active) begin
      assert (mon_full >= 0 && mon_full <= mon_t'(MODEL));
      assert (hist_full_two <= FULL_W'(MODEL));
      assert (mon_index == '0 || mon_full <= full_start);
      assert (mon_full + mon_t'(COARSE_COST) * (mon_t'(GROUPS) - mon_t'(mon_index)) -
          (mon_budget - mon_drained) <= mon_t'(INIT) - mon_t'(FLUSH));
    end
  end

  // Pipeline occupancy
  // Past the line start, the stages hold consecutive groups from the first one that has not
  // passed the region stage, and a waiting decision is at most three stages from ready.
  logic [GROUP_IDX_W:0] stage_limit;
  logic [GROUP_IDX_W:0] stage_bound;
  logic [GROUP_IDX_W:0] stage_drain;

  assign stage_limit = (GROUP_IDX_W + 1)'(u_dut.dec_group) +
      (GROUP_IDX_W + 1)'(u_dut.result_valid | u_dut.region_first);
  assign stage_bound = stage_limit + (GROUP_IDX_W + 1)'(u_dut.limit_valid);
  assign stage_drain = stage_bound + (GROUP_IDX_W + 1)'(u_dut.bound_valid);

  always_comb begin
    if (fv_age != 2'd0) begin
      assert (line_open == mon_active);
    end
    if (fv_age != 2'd0 && mon_active) begin
      assert (u_dut.line_active == (line_decided < GROUP_IDX_W'(GROUPS)));
      if (u_dut.line_active && !u_dut.line_prep) begin
        assert (!u_dut.limit_valid || (GROUP_IDX_W + 1)'(limit_term_group) == stage_limit);
        assert (!u_dut.bound_valid || (GROUP_IDX_W + 1)'(bound_term_group) == stage_bound);
        assert (u_dut.drain_valid ? (GROUP_IDX_W + 1)'(drain_term_group) == stage_drain :
            stage_drain == (GROUP_IDX_W + 1)'(GROUPS));
      end
      if (decide_due && !decide_ready) begin
        assert ((u_dut.region_go && wait_cycles <= 4'd2) ||
            (!u_dut.limit_valid && u_dut.bound_valid && wait_cycles <= 4'd1) ||
            (!u_dut.limit_valid && !u_dut.bound_valid && u_dut.drain_valid && wait_cycles == '0));
      end
    end
  end

  // PROPERTIES
  // Fullness stays within [0, M] after every group.
  a_full_low :
  assert property (@(posedge clk) !(rst_n && report_en && mon_active) || full_next >= 0);

  a_full_high :
  assert property (@(posedge clk) !(rst_n && report_en && mon_active) || full_next <= mon_t'(cfg_model));

  // Stuffing only ever raises the fullness to zero.
  a_stuff_least :
  assert property (@(posedge clk) !(rst_n && report_en && mon_active) || report_stuff == '0 || full_next == 0);

  // Line end: F <= I - f, and the content plus the flush fits B(L).
  a_full_line_end :
  assert property (@(posedge clk)
      !(rst_n && report_en && mon_active && group_last) || full_next <= mon_t'(cfg_init) - mon_t'(cfg_flush));

  a_budget_line_end :
  assert property (@(posedge clk)
      !(rst_n && report_en && mon_active && group_last) || emitted_next + mon_t'(cfg_flush) <= mon_budget);

  // The drains of a line add up to B(L) exactly.
  a_drain_exact :
  assert property (@(posedge clk) !(rst_n && report_en && mon_active && group_last) || drained_next == mon_budget);

  // No decision past the last group, at most four groups in flight.
  a_groups_per_line :
  assert property (@(posedge clk) !(rst_n && decide_en) || line_decided < cfg_groups);

  a_in_flight :
  assert property (@(posedge clk) !rst_n || queue_count <= 3'(QUEUE_DEPTH));

  a_decide_progress :
  assert property (@(posedge clk) !rst_n || wait_cycles <= 4'(WAIT_MAX));

endmodule
