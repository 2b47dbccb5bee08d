// One-cycle group decision: rate-control start and select, mode choice from the estimates, shifts.
module hsr_enc_decide
  import hsr_pkg::*;
  import hsr_enc_core_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input hsr_cfg_t cfg_bank[2],
    input logic stall,
    // lookahead
    input logic head_valid,
    input enc_src_group_t head,
    input logic next_valid,
    input logic next_flat,
    output logic head_pop,
    // rate control
    output logic rc_parity,  // bank of the line in the rate model
    output logic rc_line_start,
    output logic rc_row_start,
    input logic rc_decide_ready,
    output logic rc_decide_en,
    output logic rc_decide_flat,
    input logic [QP_W-1:0] rc_decide_qp,
    input logic rc_decide_coarse,
    // colour history match of the head
    input logic match_ready,
    input logic match_found,
    output logic decide_row_start,
    // loop
    input logic loop_free,  // the loop takes pixel 0 of a group next cycle
    output logic group_valid,
    output enc_group_t group
);

  localparam int unsigned COST_W = 8;  // 7 + 3 x 42 at most
  localparam int unsigned DPCM_HEADER = 2;
  localparam int unsigned BP_HEADER = 7;
  localparam int unsigned REGION_W = $clog2(RC_REGIONS);

  typedef logic signed [RES_W-1:0] res_t;

  function automatic logic [SIZE_W-1:0] bit_length(input logic [RES_W-1:0] value);
    logic [SIZE_W-1:0] length;
    length = '0;
    for (int b = 0; b < RES_W; b++) begin
      if (value[b]) length = SIZE_W'(b + 1);
    end
    return length;
  endfunction

  // Size of quantize(e, q) from the length of the biased magnitude, without the shift, for each
  // sign of e. A negative e takes the size of |v| - 1, which is (|e| - 2^(q-1)) >> q, or |e| - 1
  // at q = 0. The add is exact because |e| stays below 2^13, so e + half never reaches the sign
  // bit.
  function automatic logic [SIZE_W-1:0] positive_size(
      input res_t e, input logic [SHIFT_W-1:0] shift, input res_t half);
    logic [SIZE_W-1:0] length;
    length = bit_length(e + half);
    return (length > shift) ? length - shift + 1'b1 : '0;
  endfunction

  function automatic logic [SIZE_W-1:0] negative_size(
      input res_t e, input logic [SHIFT_W-1:0] shift, input res_t trim);
    res_t biased;
    logic [SIZE_W-1:0] length;
    biased = ~e - trim;
    length = bit_length(biased);
    if (biased[RES_W-1]) return '0;
    return (length > shift) ? length - shift + 1'b1 : SIZE_W'(1);
  endfunction

  function automatic res_t shift_half(input logic [SHIFT_W-1:0] shift);
    return (shift == '0) ? '0 : res_t'(1) <<< (shift - 1'b1);
  endfunction

  function automatic res_t shift_trim(input logic [SHIFT_W-1:0] shift);
    return (shift == '0) ? '0 : shift_half(shift) - 1'b1;
  endfunction

  function automatic logic [SIZE_W-1:0] max_size(input logic [SIZE_W-1:0] a,
                                                 input logic [SIZE_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // QP(0) of a line: F(-2) = I, no ramp because G >= 64, no flatness, activity when ACT_TH = 0.
  // The threshold compares, the region and the QP are registered in turn, because the bank holds
  // them for a whole frame.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RC_REGIONS-2:0] first_above(input hsr_cfg_t cfg);
    logic [RC_REGIONS-2:0] above;
    for (int k = 0; k < RC_REGIONS - 1; k++) begin
      above[k] = (cfg.init_offset >= cfg.rc_th[k]);
    end
    return above;
  endfunction

  function automatic logic [REGION_W-1:0] first_region(input logic [RC_REGIONS-2:0] above);
    logic [REGION_W-1:0] region;
    region = '0;
    for (int k = 0; k < RC_REGIONS - 1; k++) begin
      if (above[k]) region = region + 1'b1;
    end
    return region;
  endfunction

  function automatic logic [QP_W-1:0] first_qp(input hsr_cfg_t cfg,
                                               input logic [REGION_W-1:0] region);
    logic signed [7:0] raw;
    raw = 8'(signed'({1'b0, cfg.qp_base})) + 8'(signed'(cfg.rc_ofs[region]));
    if (cfg.act_th == '0) raw = raw + 8'(signed'({1'b0, cfg.act_delta}));
    if (raw < 0) return '0;
    if (raw > 8'(signed'({1'b0, cfg.qp_max}))) return cfg.qp_max;
    return QP_W'(raw);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // LINE POSITION
  logic     line_open;  // rate model started on the head's line
  logic     line_parity;
  logic     prev_coarse;
  /* verilator lint_off UNUSEDSIGNAL */
  hsr_cfg_t head_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head_cfg = cfg_bank[head.parity];
  assign rc_line_start = ~stall & head_valid & head.line_first & ~line_open;
  assign rc_parity = rc_line_start ? head.parity : line_parity;
  assign rc_row_start = head.row_first;

  // ESTIMATES
  // Stage 1 quantizes with the shifts of QP(n-1), stage 2 adds the costs. Both run on the head
  // between the decision of group n-1 and that of group n.
  logic [1:0][RC_REGIONS-2:0] bank_above;
  logic [1:0][REGION_W-1:0] bank_region;
  logic [1:0][QP_W-1:0] bank_first_qp;
  logic [1:0][NUM_COMP-1:0][3:0] bank_bits;
  logic [1:0][NUM_COMP-1:0][SHIFT_W-1:0] bank_first_shift;
  res_t [1:0][NUM_COMP-1:0] bank_first_half;
  res_t [1:0][NUM_COMP-1:0] bank_first_trim;
  logic [NUM_COMP-1:0][SHIFT_W-1:0] decided_shift;  // QP(n-1) in the bank of its line
  res_t [NUM_COMP-1:0] decided_half;
  res_t [NUM_COMP-1:0] decided_trim;
  logic [NUM_COMP-1:0][SHIFT_W-1:0] est_shift;
  res_t [NUM_COMP-1:0] est_half;
  res_t [NUM_COMP-1:0] est_trim;  // half - 1, zero at shift 0
  logic est_fill_1;
  logic est_fill_2;
  logic est_ready;
  logic [NUM_COMP-1:0][GROUP_PIXELS-1:0][1:0][SIZE_W-1:0] est_dpcm_size;  // [sign of e]
  logic [NUM_COMP-1:0][GROUP_PIXELS-1:0][1:0][SIZE_W-1:0] est_bp_size;
  logic est_ich_beats_dpcm;  // 18 <= DPCM cost
  logic est_bp_beats_ich;  // BP cost < 18
  logic est_bp_beats_dpcm;  // BP cost < DPCM cost
  logic decide_fire;

  // Widths and first shifts of each bank change only with the bank, so they are registered here
  // and the shift of QP(n-1) is registered at the decision. The estimate then starts from flops,
  // with the rounding terms of each shift decoded ahead.
  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      bank_above[b]    <= first_above(cfg_bank[b]);
      bank_region[b]   <= first_region(bank_above[b]);
      bank_first_qp[b] <= first_qp(cfg_bank[b], bank_region[b]);
      for (int k = 0; k < NUM_COMP; k++) begin
        bank_bits[b][k]        <= comp_bits(cfg_bank[b].depth, cfg_bank[b].ycbcr, k);
        bank_first_shift[b][k] <= qp_shift(bank_first_qp[b], bank_bits[b][k], k);
        bank_first_half[b][k]  <= shift_half(bank_first_shift[b][k]);
        bank_first_trim[b][k]  <= shift_trim(bank_first_shift[b][k]);
      end
    end
  end

  // A head that does not start a line follows the decided group in its line, so the shift of
  // QP(n-1) is formed in the bank of the decided group alone. The estimate then picks by the
  // line start, and the parity only picks among the first shifts.
  always_ff @(posedge clk) begin
    if (decide_fire) begin
      for (int k = 0; k < NUM_COMP; k++) begin
        logic [SHIFT_W-1:0] shift;
        shift = qp_shift(rc_decide_qp, bank_bits[head.parity][k], k);
        decided_shift[k] <= shift;
        decided_half[k]  <= shift_half(shift);
        decided_trim[k]  <= shift_trim(shift);
      end
    end
  end

  always_comb begin
    for (int k = 0; k < NUM_COMP; k++) begin
      if (head.line_first) begin
        est_shift[k] = bank_first_shift[head.parity][k];
        est_half[k]  = bank_first_half[head.parity][k];
        est_trim[k]  = bank_first_trim[head.parity][k];
      end else begin
        est_shift[k] = decided_shift[k];
        est_half[k]  = decided_half[k];
        est_trim[k]  = decided_trim[k];
      end
    end
  end

  assign est_fill_1 = ~stall & head_valid & ~est_ready & ~est_fill_2 & ~decide_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_fill_2 <= 1'b0;
      est_ready  <= 1'b0;
    end else if (!stall) begin
      if (decide_fire) begin
        est_fill_2 <= 1'b0;
        est_ready  <= 1'b0;
      end else begin
        est_fill_2 <= est_fill_1;
        est_ready  <= est_ready | est_fill_2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (est_fill_1) begin
      for (int k = 0; k < NUM_COMP; k++) begin
        for (int i = 0; i < GROUP_PIXELS; i++) begin
          est_dpcm_size[k][i][0] <= positive_size(
              res_t'(head.dpcm_error[k][i]), est_shift[k], est_half[k]
          );
          est_dpcm_size[k][i][1] <= negative_size(
              res_t'(head.dpcm_error[k][i]), est_shift[k], est_trim[k]
          );
          est_bp_size[k][i][0] <= positive_size(
              res_t'(head.bp_error[k][i]), est_shift[k], est_half[k]
          );
          est_bp_size[k][i][1] <= negative_size(
              res_t'(head.bp_error[k][i]), est_shift[k], est_trim[k]
          );
        end
      end
    end
  end

  // The head stays until its decision, so its signs pick the sizes here.
  always_ff @(posedge clk) begin
    if (!stall && est_fill_2) begin
      logic [COST_W-1:0] dpcm_sum;
      logic [COST_W-1:0] bp_sum;
      logic [COST_W-1:0] dpcm_cost;
      logic [COST_W-1:0] bp_cost;
      dpcm_sum = '0;
      bp_sum   = '0;
      for (int k = 0; k < NUM_COMP; k++) begin
        logic [GROUP_PIXELS-1:0][SIZE_W-1:0] dpcm_size;
        logic [GROUP_PIXELS-1:0][SIZE_W-1:0] bp_size;
        for (int i = 0; i < GROUP_PIXELS; i++) begin
          dpcm_size[i] = est_dpcm_size[k][i][head.dpcm_error[k][i][RES_W-1]];
          bp_size[i]   = est_bp_size[k][i][head.bp_error[k][i][RES_W-1]];
        end
        dpcm_sum = dpcm_sum + COST_W'(max_size(dpcm_size[0], max_size(dpcm_size[1], dpcm_size[2])));
        bp_sum = bp_sum + COST_W'(max_size(bp_size[0], max_size(bp_size[1], bp_size[2])));
      end
      dpcm_cost = COST_W'(DPCM_HEADER) + dpcm_sum + {dpcm_sum[COST_W-2:0], 1'b0};
      bp_cost   = COST_W'(BP_HEADER) + bp_sum + {bp_sum[COST_W-2:0], 1'b0};
      est_ich_beats_dpcm <= (dpcm_cost >= COST_W'(COARSE_COST));
      est_bp_beats_ich   <= (bp_cost < COST_W'(COARSE_COST));
      est_bp_beats_dpcm  <= (bp_cost < dpcm_cost);
    end
  end

  // DECISION
  logic      ich_ok;
  hsr_mode_e free_mode;

  assign decide_fire = ~stall & head_valid & (head.line_last | next_valid) & line_open &
      rc_decide_ready & loop_free & est_ready & (head.row_early | match_ready);
  assign head_pop = decide_fire;
  assign rc_decide_en = decide_fire;
  assign rc_decide_flat = head.flat & ~head.line_first & ~prev_coarse;
  assign group_valid = decide_fire;
  assign decide_row_start = head.line_first & head.row_first;

  // The first groups of a slice row address an empty history.
  assign ich_ok = head_cfg.ich_en & ~head.row_early & match_found;

  always_comb begin
    if (ich_ok && est_ich_beats_dpcm) begin
      free_mode = (head_cfg.bp_en && est_bp_beats_ich) ? MODE_BP : MODE_ICH;
    end else begin
      free_mode = (head_cfg.bp_en && est_bp_beats_dpcm) ? MODE_BP : MODE_DPCM;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_open   <= 1'b0;
      line_parity <= 1'b0;
      prev_coarse <= 1'b0;
    end else begin
      if (rc_line_start) begin
        line_open   <= 1'b1;
        line_parity <= head.parity;
      end else if (decide_fire && head.line_last) begin
        line_open <= 1'b0;
      end
      if (decide_fire) begin
        prev_coarse <= rc_decide_coarse;
      end
    end
  end

  always_comb begin
    group           = '0;
    group.src       = head;
    group.mode      = rc_decide_coarse ? MODE_COARSE : free_mode;
    group.qp        = rc_decide_qp;
    group.flat_next = ~head.line_last & ~rc_decide_coarse & next_flat;
    group.row_first = head.row_first;
    group.bp_offset = head.bp_offset;
    for (int k = 0; k < NUM_COMP; k++) begin
      group.bits[k] = bank_bits[head.parity][k];
      group.shift[k] = rc_decide_coarse ? SHIFT_W'(group.bits[k] - 1'b1) :
          qp_shift(rc_decide_qp, group.bits[k], k);
    end
  end

endmodule
