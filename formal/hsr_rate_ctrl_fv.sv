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
  logic decide_ready;
  logic [QP_W-1:0] decide_qp;
  logic decide_coarse;
  logic [QP_W-1:0] prev_qp;
  logic [STUFF_W-1:0] report_stuff;

  hsr_rate_ctrl u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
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
