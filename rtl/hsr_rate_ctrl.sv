// Rate model shared by the encoder and decoder: drain, fullness, QP, forced coarse and stuffing.
module hsr_rate_ctrl
  import hsr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input hsr_cfg_t cfg_bank[2],
    input logic cfg_parity,  // bank of the line, from the line_start cycle to the line end
    input logic line_start,
    input logic row_start,
    // decision of group n
    output logic decide_ready,
    input logic decide_en,
    input logic decide_flat,
    output logic [QP_W-1:0] decide_qp,
    output logic decide_coarse,
    output logic [QP_W-1:0] prev_qp,
    // report of group m
    input logic report_en,
    input logic [GROUP_BITS_W-1:0] report_con,
    output logic [STUFF_W-1:0] report_stuff
);

  localparam int unsigned SUM_W = FULL_W + 3;  // signed model arithmetic
  localparam int unsigned NUM_TH = RC_REGIONS - 1;
  localparam int unsigned REGION_W = $clog2(RC_REGIONS);
  localparam int unsigned FRAC_W = 4;
  localparam int unsigned DRAIN_W = 7;  // one group drains at most 54 bits
  localparam int unsigned META_DEPTH = 4;
  localparam int unsigned META_PTR_W = $clog2(META_DEPTH);
  localparam int unsigned RAMP_SPAN = RAMP_GROUPS + 1;

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [FULL_W-1:0] full_t;
  typedef logic signed [SUM_W:0] wide_t;  // exact differences of two sums

  // Group in flight between decision and report.
  typedef struct packed {
    logic [DRAIN_W-1:0] drain;
    logic               first;
    logic               last;
    logic               feeds;     // its fullness feeds group n + 2 of the same line
    logic               line_tag;
  } meta_t;

  // Fullness after a report, waiting for the decision of group m + 2.
  typedef struct packed {
    full_t full;
    logic  act;
  } report_t;

  function automatic logic [REGION_W:0] count_ones(input logic [NUM_TH-1:0] bits);
    logic [REGION_W:0] total;
    total = '0;
    for (int index = 0; index < NUM_TH; index++) begin
      total = total + (REGION_W + 1)'(bits[index]);
    end
    return total;
  endfunction

  hsr_cfg_t cfg;

  assign cfg = cfg_bank[cfg_parity];

  // CONFIGURATION CONSTANTS
  // Registered every cycle. The first use is one cycle after line_start. The sums are formed for
  // both banks and the bank of the line selects last, because the parity comes late at a line
  // start.
  typedef struct packed {
    sum_t              mx;
    sum_t              ixm;
    sum_t              xgf;
    sum_t              ifx;
    sum_t              mxx;
    sum_t              mxc;
    sum_t              ifxx;
    full_t             cg2;
    logic [NUM_TH-1:0] init_above;
    logic [BPP_W+1:0]  group_bits;
    logic [BPP_W+1:0]  last_bits;
  } consts_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic consts_t consts_of(input hsr_cfg_t bank);
    consts_t c;
    logic [GROUP_IDX_W+4:0] cg_full;
    cg_full = ({bank.groups, 4'b0} + {4'b0, bank.groups, 1'b0});
    c.mx = sum_t'(bank.model_size) - sum_t'(bank.worst_group);
    c.ixm = sum_t'(bank.init_offset) + sum_t'(bank.worst_group) - sum_t'(bank.model_size);
    c.xgf = sum_t'(bank.worst_group) + sum_t'(cg_full) - sum_t'(COARSE_COST) +
        sum_t'(bank.flush_bound);
    c.ifx = sum_t'(bank.init_offset) - sum_t'(bank.flush_bound) - sum_t'(bank.worst_group);
    c.mxx = sum_t'(bank.model_size) - sum_t'({bank.worst_group, 1'b0});
    c.mxc = sum_t'(bank.model_size) - sum_t'(bank.worst_group) - sum_t'(COARSE_COST);
    c.ifxx = sum_t'(bank.init_offset) - sum_t'(bank.flush_bound) - sum_t'({bank.worst_group, 1'b0});
    c.cg2 = full_t'(cg_full) - full_t'(2 * COARSE_COST);
    for (int k = 0; k < NUM_TH; k++) begin
      c.init_above[k] = (bank.init_offset >= bank.rc_th[k]);
    end
    c.group_bits = (BPP_W + 2)'({bank.bpp_x16, 1'b0}) + (BPP_W + 2)'(bank.bpp_x16);
    case (bank.last_group_pixels)
      2'd1: c.last_bits = (BPP_W + 2)'(bank.bpp_x16);
      2'd2: c.last_bits = (BPP_W + 2)'({bank.bpp_x16, 1'b0});
      default: c.last_bits = (BPP_W + 2)'({bank.bpp_x16, 1'b0}) + (BPP_W + 2)'(bank.bpp_x16);
    endcase
    return c;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  sum_t                                                     cfg_mx_q;  // M - X
  sum_t                                                     cfg_ixm_q;  // I + X - M
  sum_t                                                     cfg_xgf_q;  // X + c (G - 1) + f
  sum_t                                                     cfg_ifx_q;  // I - f - X
  sum_t                                                     cfg_mxx_q;  // M - 2 X
  sum_t                                                     cfg_mxc_q;  // M - X - c
  sum_t                                                     cfg_ifxx_q;  // I - f - 2 X
  full_t                                                    cfg_cg2_q;  // c (G - 2)
  logic    [GROUP_IDX_W-1:0]                                cfg_groups_q;
  logic    [            7:0]                                cfg_ramp_q;
  full_t   [     NUM_TH-1:0]                                cfg_th_q;
  logic    [            1:0][1:0][RC_REGIONS-1:0][QP_W-1:0] qp_table_q;  // [act][flat][region]
  logic    [     NUM_TH-1:0]                                cfg_init_above_q;  // I >= RC_TH[k]
  logic    [      BPP_W+1:0]                                cfg_group_bits_q;  // 3 bpp_x16
  logic    [      BPP_W+1:0]                                cfg_last_bits_q;  // p_last x bpp_x16

  consts_t [            1:0]                                bank_consts;
  consts_t                                                  line_consts;

  assign bank_consts[0] = consts_of(cfg_bank[0]);
  assign bank_consts[1] = consts_of(cfg_bank[1]);
  assign line_consts    = bank_consts[cfg_parity];

  always_ff @(posedge clk) begin
    cfg_mx_q         <= line_consts.mx;
    cfg_ixm_q        <= line_consts.ixm;
    cfg_xgf_q        <= line_consts.xgf;
    cfg_ifx_q        <= line_consts.ifx;
    cfg_mxx_q        <= line_consts.mxx;
    cfg_mxc_q        <= line_consts.mxc;
    cfg_ifxx_q       <= line_consts.ifxx;
    cfg_cg2_q        <= line_consts.cg2;
    cfg_groups_q     <= cfg.groups;
    cfg_ramp_q       <= cfg.ramp_step;
    cfg_th_q         <= cfg.rc_th;
    cfg_init_above_q <= line_consts.init_above;
    cfg_group_bits_q <= line_consts.group_bits;
    cfg_last_bits_q  <= line_consts.last_bits;
  end

  logic [1:0][1:0][RC_REGIONS-1:0][QP_W-1:0] qp_table_d;

  always_comb begin
    for (int act = 0; act < 2; act++) begin
      for (int flat = 0; flat < 2; flat++) begin
        for (int region = 0; region < RC_REGIONS; region++) begin
          logic signed [7:0] raw;
          raw = 8'(signed'({1'b0, cfg.qp_base})) + 8'(signed'(cfg.rc_ofs[region]));
          if (act != 0) raw = raw + 8'(signed'({1'b0, cfg.act_delta}));
          if (flat != 0) raw = raw - 8'(signed'({1'b0, cfg.flat_delta}));
          if (raw < 0) qp_table_d[act][flat][region] = '0;
          else if (raw > 8'(signed'({1'b0, cfg.qp_max})))
            qp_table_d[act][flat][region] = cfg.qp_max;
          else qp_table_d[act][flat][region] = QP_W'(raw);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    qp_table_q <= qp_table_d;
  end

  // LINE START
  logic [     FRAC_W-1:0] line_fr_carry;  // drain fraction after the last line
  logic [LINE_BITS_W-1:0] line_budget;  // B(L)
  sum_t                   line_k2;  // B(L) + I - f - X
  logic [    DRAIN_W-1:0] line_d0;  // d(0)
  logic                   line_active;
  logic [     FRAC_W-1:0] line_fr0;
  logic [WIDTH_W+BPP_W:0] line_total;
  logic [      BPP_W+1:0] cfg_bpp3;
  logic [      BPP_W+1:0] line_t0;
  logic                   line_prep;  // cycle after line_start
  logic [     FRAC_W-1:0] line_fr1;  // drain fraction after group 0
  sum_t                   line_k2_t1;  // B + I - f - M
  sum_t                   line_k2_x;  // line_k2 - X
  sum_t                   line_k2_c;  // line_k2 - c

  assign line_fr0   = row_start ? '0 : line_fr_carry;
  assign line_total = (WIDTH_W + BPP_W + 1)'(cfg.width_bpp) + (WIDTH_W + BPP_W + 1)'(line_fr0);
  assign cfg_bpp3   = (BPP_W + 2)'({cfg.bpp_x16, 1'b0}) + (BPP_W + 2)'(cfg.bpp_x16);
  assign line_t0    = cfg_bpp3 + (BPP_W + 2)'(line_fr0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_fr_carry <= '0;
      line_prep     <= 1'b0;
    end else begin
      if (line_start) line_fr_carry <= line_total[FRAC_W-1:0];
      line_prep <= line_start;
    end
  end

  // The line terms below settle in the cycle after line_start, from the registered
  // configuration, and the drain stage starts a cycle later to read them.
  always_ff @(posedge clk) begin
    if (line_start) begin
      line_budget <= LINE_BITS_W'(line_total >> FRAC_W);
      line_d0     <= DRAIN_W'(line_t0 >> FRAC_W);
      line_fr1    <= line_t0[FRAC_W-1:0];
    end
    line_k2    <= sum_t'(line_budget) + cfg_ifx_q;
    line_k2_t1 <= sum_t'(line_budget) + cfg_ifx_q - cfg_mx_q;
    line_k2_x  <= sum_t'(line_budget) + cfg_ifxx_q;
    line_k2_c  <= sum_t'(line_budget) + cfg_ifx_q - sum_t'(COARSE_COST);
  end

  // DRAIN STAGE
  // Runs one group ahead of the decisions: fraction, d(n), D(n - 1), c (G - 1 - n) and ramp.
  logic                    drain_valid;
  logic  [GROUP_IDX_W-1:0] drain_group;
  logic                    drain_last;
  logic  [     FRAC_W-1:0] drain_fraction;
  full_t                   drain_sum;  // D(n - 1)
  logic  [    DRAIN_W-1:0] drain_prev;  // d(n - 1)
  full_t                   drain_coarse_rest;  // c (G - 1 - n)
  full_t                   drain_ramp;
  logic  [      BPP_W+1:0] drain_total;
  logic  [    DRAIN_W-1:0] drain_group_bits;
  logic                    drain_move;

  logic  [      BPP_W+1:0] drain_pixel_bits;  // p_n x bpp_x16

  assign drain_pixel_bits = drain_last ? cfg_last_bits_q : cfg_group_bits_q;
  assign drain_total = drain_pixel_bits + (BPP_W + 2)'(drain_fraction);
  assign drain_group_bits = DRAIN_W'(drain_total >> FRAC_W);

  // THRESHOLD STAGE INPUT
  logic                    bound_valid;
  logic  [GROUP_IDX_W-1:0] bound_group;
  logic                    bound_last;
  logic  [    DRAIN_W-1:0] bound_drain;  // d(n)
  logic  [    DRAIN_W-1:0] bound_drain_prev;  // d(n - 1)
  full_t                   bound_rest;  // c (G - 1 - n) + D(n - 1)
  full_t                   bound_ramp;
  logic                    bound_move;

  // THRESHOLDS OF GROUP n
  logic                    limit_valid;
  logic  [GROUP_IDX_W-1:0] limit_group;
  logic                    limit_last;
  logic  [    DRAIN_W-1:0] limit_drain;
  sum_t  [            1:0] limit_full;  // largest F(n - 2) of a free group, by coarse(n - 1)
  sum_t  [     NUM_TH-1:0] limit_region_th;  // RC_TH[k] - ramp(n)
  logic                    limit_take;

  logic                    bound_t1_low;  // T1 < T2
  logic                    bound_t1_neg;
  logic                    bound_t2_neg;
  sum_t  [            1:0] bound_by_t1;  // limits by T1
  sum_t  [            1:0] bound_by_t2;  // limits by T2
  sum_t  [            1:0] bound_limit;
  full_t                   drain_rest;

  // A free group needs max(0, F(n-2) + Xp - d(n-1)) <= min(T1, T2) with T1 = M - X + d(n) and
  // T2 = B + I - f - X - c (G-1-n) - D(n-1), so both bounds fold into one limit on F(n-2).
  // The line terms are known when the drain stage runs, so it forms both limits and both
  // compares, and the threshold stage only selects. Neither bound can overflow SUM_W, so their
  // order is the sign of an exact difference.
  assign drain_rest = drain_coarse_rest + drain_sum;

  always_comb begin
    if (bound_t1_low ? bound_t1_neg : bound_t2_neg) begin
      bound_limit = '1;
    end else if (bound_t1_low) begin
      bound_limit = bound_by_t1;
    end else begin
      bound_limit = bound_by_t2;
    end
  end

  assign drain_move = drain_valid & (~bound_valid | bound_move);
  assign bound_move = bound_valid & (~limit_valid | limit_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_valid <= 1'b0;
      bound_valid <= 1'b0;
      limit_valid <= 1'b0;
    end else if (line_start) begin
      drain_valid <= 1'b0;
      bound_valid <= 1'b0;
      limit_valid <= 1'b0;
    end else begin
      if (line_prep) drain_valid <= (cfg_groups_q > GROUP_IDX_W'(1));
      else if (drain_move) drain_valid <= ~drain_last;
      if (drain_move) bound_valid <= 1'b1;
      else if (bound_move) bound_valid <= 1'b0;
      if (bound_move) limit_valid <= 1'b1;
      else if (limit_take) limit_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (line_prep) begin
      drain_group       <= GROUP_IDX_W'(1);
      drain_last        <= (cfg_groups_q == GROUP_IDX_W'(2));
      drain_fraction    <= line_fr1;
      drain_sum         <= full_t'(line_d0);
      drain_prev        <= line_d0;
      drain_coarse_rest <= cfg_cg2_q;
      drain_ramp        <= '0;
    end else if (drain_move) begin
      drain_group       <= drain_group + 1'b1;
      drain_last        <= (drain_group + GROUP_IDX_W'(2) == cfg_groups_q);
      drain_fraction    <= drain_total[FRAC_W-1:0];
      drain_sum         <= drain_sum + full_t'(drain_group_bits);
      drain_prev        <= drain_group_bits;
      drain_coarse_rest <= drain_coarse_rest - full_t'(COARSE_COST);
      if ((GROUP_IDX_W + 1)'(drain_group) + (GROUP_IDX_W + 1)'(RAMP_SPAN + 1) >
          (GROUP_IDX_W + 1)'(cfg_groups_q)) begin
        drain_ramp <= drain_ramp + full_t'(cfg_ramp_q);
      end else begin
        drain_ramp <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (drain_move) begin
      bound_group <= drain_group;
      bound_last <= drain_last;
      bound_drain <= drain_group_bits;
      bound_drain_prev <= drain_prev;
      bound_rest <= drain_rest;
      bound_t1_low <= wide_t'(drain_group_bits) + wide_t'(drain_rest) < wide_t'(line_k2_t1);
      bound_t1_neg <= (cfg_mx_q + sum_t'(drain_group_bits)) < 0;
      bound_t2_neg <= line_k2 < sum_t'(drain_rest);
      bound_by_t1[0] <= cfg_mxx_q + sum_t'(drain_group_bits) + sum_t'(drain_prev);
      bound_by_t1[1] <= cfg_mxc_q + sum_t'(drain_group_bits) + sum_t'(drain_prev);
      bound_by_t2[0] <= line_k2_x + sum_t'(drain_prev) - sum_t'(drain_rest);
      bound_by_t2[1] <= line_k2_c + sum_t'(drain_prev) - sum_t'(drain_rest);
      bound_ramp <= drain_ramp;
    end
    if (bound_move) begin
      limit_group <= bound_group;
      limit_last  <= bound_last;
      limit_drain <= bound_drain;
      limit_full  <= bound_limit;
      for (int k = 0; k < NUM_TH; k++) begin
        limit_region_th[k] <= sum_t'(cfg_th_q[k]) - sum_t'(bound_ramp);
      end
    end
  end

  // REPORTED FULLNESS QUEUE
  report_t       reported_entry      [2];
  logic    [1:0] reported_valid;
  logic          reported_push;
  logic          reported_pop;
  report_t       reported_push_entry;
  report_t       reported_head_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reported_valid <= '0;
    end else if (line_start) begin
      reported_valid <= '0;
    end else begin
      case ({
        reported_push, reported_pop
      })
        2'b10:   reported_valid <= {reported_valid[0], 1'b1};
        2'b01:   reported_valid <= {1'b0, reported_valid[1]};
        default: ;
      endcase
    end
  end

  // Entry 0 after this cycle, which the region stage registers as its operand.
  always_comb begin
    reported_head_next = reported_entry[0];
    case ({
      reported_push, reported_pop
    })
      2'b10:   if (!reported_valid[0]) reported_head_next = reported_push_entry;
      2'b01:   reported_head_next = reported_entry[1];
      2'b11:   reported_head_next = reported_valid[1] ? reported_entry[1] : reported_push_entry;
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    case ({
      reported_push, reported_pop
    })
      2'b10: begin
        if (reported_valid[0]) reported_entry[1] <= reported_push_entry;
        else reported_entry[0] <= reported_push_entry;
      end
      2'b01:   reported_entry[0] <= reported_entry[1];
      2'b11: begin
        if (reported_valid[1]) begin
          reported_entry[0] <= reported_entry[1];
          reported_entry[1] <= reported_push_entry;
        end else begin
          reported_entry[0] <= reported_push_entry;
        end
      end
      default: ;
    endcase
  end

  // REGION AND COARSE STAGE
  logic [GROUP_IDX_W-1:0]           dec_group;  // n
  logic                             dec_prev_coarse;
  logic [       QP_W-1:0]           dec_last_qp;
  logic                             result_valid;
  logic [            1:0][QP_W-1:0] result_qp;  // [flat]
  logic                             result_coarse;
  logic [    DRAIN_W-1:0]           result_drain;
  logic                             result_last;
  logic                             result_feeds;
  logic                             region_ready;  // region_go but for line_start
  logic                             region_go;
  logic                             region_first;  // n = 0
  logic                             region_early;  // n < 2: state of the line start
  logic                             region_later;  // n > 0
  logic                             region_late;  // n >= 2
  logic                             region_act;
  logic                             region_free;
  logic [     NUM_TH-1:0]           region_above;
  logic [   REGION_W-1:0]           region_index;

  // The threshold stage moves on region_ready, which leaves out line_start. A line start clears
  // every stage, so the late line_start stays off the stage enables.
  assign region_ready = line_active & ~result_valid & (region_first | limit_valid) &
      (region_early | reported_valid[0]);
  assign region_go = region_ready & ~line_start;
  assign limit_take = region_ready & ~region_first;
  assign reported_pop = region_go & ~region_early;

  // The region operand is I for groups 0 and 1 and the reported fullness after that. It is
  // registered from the next state of both, so the compares start at flops.
  report_t region_source;
  logic    region_early_next;

  always_comb begin
    if (line_start) begin
      region_early_next = 1'b1;
    end else if (decide_en) begin
      region_early_next = (dec_group == '1) || (dec_group == '0);
    end else begin
      region_early_next = region_early;
    end
  end

  // Both outcomes of decide_en, which arrives late, are prepared and selected last.
  report_t region_source_init;
  report_t region_source_if_decide;
  report_t region_source_if_hold;

  assign region_source_init = '{full: cfg.init_offset, act: (cfg.act_th == '0)};
  assign region_source_if_decide = ((dec_group == '1) || (dec_group == '0)) ? region_source_init :
      reported_head_next;
  assign region_source_if_hold = region_early ? region_source_init : reported_head_next;

  always_ff @(posedge clk) begin
    if (line_start) begin
      region_source <= region_source_init;
    end else if (decide_en) begin
      region_source <= region_source_if_decide;
    end else begin
      region_source <= region_source_if_hold;
    end
  end

  assign region_act = region_source.act;

  // Group 0 of a line has F(-2) = I and ramp(0) = 0, because G >= 64.
  always_comb begin
    for (int k = 0; k < NUM_TH; k++) begin
      if (region_first) begin
        region_above[k] = cfg_init_above_q[k];
      end else begin
        region_above[k] = (sum_t'(region_source.full) >= limit_region_th[k]);
      end
    end
    region_index = REGION_W'(count_ones(region_above));
    if (region_first) begin
      region_free = (sum_t'(line_d0) >= cfg_ixm_q) & (cfg_xgf_q <= sum_t'(line_budget));
    end else begin
      region_free = (sum_t'(region_source.full) <= limit_full[dec_prev_coarse]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
    end else if (line_start) begin
      result_valid <= 1'b0;
    end else if (region_go) begin
      result_valid <= 1'b1;
    end else if (decide_en) begin
      result_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (region_go) begin
      result_qp[0] <= qp_table_q[region_act][0][region_index];
      result_qp[1] <= qp_table_q[region_act][1][region_index];
      result_coarse <= ~region_free;
      result_drain <= region_first ? line_d0 : limit_drain;
      result_last <= region_first ? (cfg_groups_q == GROUP_IDX_W'(1)) : limit_last;
      result_feeds  <= (GROUP_IDX_W + 1)'(dec_group) + (GROUP_IDX_W + 1)'(2) <
          (GROUP_IDX_W + 1)'(cfg_groups_q);
    end
  end

  // DECISION
  assign decide_ready = result_valid;
  assign decide_qp = decide_flat ? result_qp[1] : result_qp[0];
  assign decide_coarse = result_coarse;
  assign prev_qp = region_first ? result_qp[0] : dec_last_qp;

  logic dec_line_tag;  // toggles with every line start

  // The group flags are held inverted, so that they reset to 0. A flop that is set by the reset
  // has the longer recovery time, and the reset arrives late at the engines.
  assign region_first = ~region_later;
  assign region_early = ~region_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_group       <= '0;
      region_later    <= 1'b0;
      region_late     <= 1'b0;
      dec_prev_coarse <= 1'b0;
      dec_last_qp     <= '0;
      dec_line_tag    <= 1'b0;
      line_active     <= 1'b0;
    end else if (line_start) begin
      dec_group       <= '0;
      region_later    <= 1'b0;
      region_late     <= 1'b0;
      dec_prev_coarse <= 1'b0;
      dec_line_tag    <= ~dec_line_tag;
      line_active     <= 1'b1;
    end else if (decide_en) begin
      dec_group       <= dec_group + 1'b1;
      region_later    <= (dec_group != '1);
      region_late     <= ~region_early_next;
      dec_prev_coarse <= result_coarse;
      dec_last_qp     <= decide_qp;
      if (result_last) line_active <= 1'b0;
    end
  end

  // GROUPS IN FLIGHT
  meta_t                  meta_entry                                        [META_DEPTH];
  logic  [META_PTR_W-1:0] meta_wr_ptr;
  logic  [META_PTR_W-1:0] meta_rd_ptr;
  logic  [  META_PTR_W:0] meta_count;
  meta_t                  meta_head;  // meta_entry[meta_rd_ptr], registered
  meta_t                  meta_new;
  logic  [META_PTR_W-1:0] meta_rd_next;

  assign meta_new = '{
          drain: result_drain,
          first: region_first,
          last: result_last,
          feeds: result_feeds,
          line_tag: dec_line_tag
      };
  assign meta_rd_next = report_en ? meta_rd_ptr + 1'b1 : meta_rd_ptr;

  // The head is held in its own register so the report starts at flops. An entry written to
  // the next head place in this cycle is taken from the bypass.
  always_ff @(posedge clk) begin
    if (decide_en && (meta_wr_ptr == meta_rd_next)) begin
      meta_head <= meta_new;
    end else begin
      meta_head <= meta_entry[meta_rd_next];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_wr_ptr <= '0;
      meta_rd_ptr <= '0;
      meta_count  <= '0;
    end else begin
      if (decide_en) meta_wr_ptr <= meta_wr_ptr + 1'b1;
      if (report_en) meta_rd_ptr <= meta_rd_ptr + 1'b1;
      case ({
        decide_en, report_en
      })
        2'b10:   meta_count <= meta_count + 1'b1;
        2'b01:   meta_count <= meta_count - 1'b1;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (decide_en) begin
      meta_entry[meta_wr_ptr] <= meta_new;
    end
  end

  // REPORT
  // The start and drain of the head group are known before report_con arrives, so only one add
  // follows it. The start is never negative and the drain is below 128, so a negative result
  // shows in a narrow sum and the wide sum is needed only for the fullness.
  localparam int unsigned NARROW_W = GROUP_BITS_W + 2;

  full_t                rep_full;  // F(m - 1)
  sum_t                 rep_base;  // F(m - 1) - d(m)
  sum_t                 rep_pre;
  logic  [NARROW_W-1:0] rep_narrow;
  logic                 rep_negative;
  full_t                rep_full_next;

  always_comb begin
    rep_base = (meta_head.first ? sum_t'(cfg.init_offset) : sum_t'(rep_full)) -
        sum_t'(meta_head.drain);
    rep_pre = rep_base + sum_t'(report_con);
    rep_narrow = NARROW_W'(rep_base) + NARROW_W'(report_con);
    rep_negative = rep_base[SUM_W-1] & rep_narrow[NARROW_W-1];
    report_stuff = rep_negative ? STUFF_W'(-rep_narrow) : '0;
    rep_full_next = rep_negative ? '0 : full_t'(rep_pre);
  end

  // A line given up before its end leaves no fullness behind for the next line.
  assign reported_push = report_en & meta_head.feeds & (meta_head.line_tag == dec_line_tag);
  assign reported_push_entry = '{
          full: rep_full_next,
          act: (SUM_W'(report_con) >= SUM_W'(cfg.act_th))
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_full <= '0;
    end else if (report_en) begin
      rep_full <= rep_full_next;
    end
  end

endmodule
