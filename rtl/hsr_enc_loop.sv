// Prediction loop: predictor select, residual, quantization and reconstruction, one pixel a cycle.
module hsr_enc_loop
  import hsr_pkg::*;
  import hsr_enc_core_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic stall,
    // decided group
    input logic group_valid,
    input enc_group_t group,
    output logic loop_free,
    // colour history entries of the decided group, registered in the cycle after the decision
    input logic [GROUP_PIXELS-1:0][ICH_INDEX_W-1:0] ich_pick_index,
    input hsr_cpix_t [GROUP_PIXELS-1:0] ich_pick_pix,
    // previous line, written here and read by the lookahead
    output logic lb_wr_line_start,
    output logic lb_wr_en,
    output hsr_cpix_t lb_wr_pix,
    // colour history, every pixel of every group, a cycle after it leaves the loop
    output logic ich_push_en,
    output hsr_cpix_t ich_push_pix,
    // quantized residuals, one pixel a cycle
    output logic out_valid,
    output logic [PIXEL_CNT_W-1:0] out_slot,
    output logic [NUM_COMP-1:0][RES_W-1:0] out_error,  // residual before the shift
    output logic [NUM_COMP-1:0][RES_W-2:0] out_lead,  // leading one of its magnitude
    output enc_group_t out_group  // from slot 0 to the next slot 0
);

  localparam int unsigned HIST_DEPTH = BP_OFFSET_MAX - 1;  // rec(x - 2) .. rec(x - 9)

  typedef logic signed [RES_W-1:0] res_t;
  typedef logic [SAMPLE_W-1:0] sample_t;

  typedef enum logic [2:0] {
    PRED_LEFT  = 3'd0,
    PRED_ABOVE = 3'd1,
    PRED_MAP   = 3'd2,
    PRED_HIST  = 3'd3,
    PRED_ICH   = 3'd4
  } pred_e;

  function automatic sample_t comp_of(input hsr_cpix_t pix, input int unsigned k);
    case (k)
      0: return SAMPLE_W'(pix.c0);
      1: return pix.c1;
      default: return pix.c2;
    endcase
  endfunction

  // Slot 3 never occurs; it maps to pixel 2 so that every index is defined.
  function automatic hsr_cpix_t slot_pixel(input hsr_cpix_t [GROUP_PIXELS-1:0] pixels,
                                           input logic [PIXEL_CNT_W-1:0] slot);
    case (slot)
      2'd0: return pixels[0];
      2'd1: return pixels[1];
      default: return pixels[2];
    endcase
  endfunction

  // High parts of a fine group's result: src + half or src - half with the low bits cleared.
  // They lie one step apart, so a borrow from the first gives the second and a carry from the
  // second gives the first.
  localparam int unsigned HIGH_UP = 0;
  localparam int unsigned HIGH_DOWN = 1;
  localparam int unsigned HIGH_CASES = 2;

  // Values of one component that depend on the source pixel and the shift alone. They are
  // formed in the load stage, so the loop starts from flops.
  typedef struct packed {
    res_t src;
    res_t max_value;
    res_t mask;  // low bits below the step
    res_t step;
    res_t step_neg;
    res_t base_up;  // src + half, rounding of e >= 0
    res_t base_down;  // src + half - 1, or src at shift 0, rounding of e < 0
    res_t low_up;  // low bits of src + half
    res_t low_down;  // low bits of src - half
    res_t [HIGH_CASES-1:0] high;  // clamped high bits of each rounding case
    logic [HIGH_CASES-1:0] high_keep;  // not clamped: the low bits of pred follow
    res_t coarse_up;  // e >= this for level +1
    res_t coarse_down;  // e <= -this for level -1
    res_t max_less_step;
  } comp_const_t;

  // MAP's third prediction left + above - above_left, with src less the delta in its place.
  typedef struct packed {
    res_t delta;  // above - above_left
    res_t src;  // src - delta
    res_t base_up;
    res_t base_down;
  } comp_map_t;

  typedef struct packed {
    res_t rec;
    res_t error;  // residual before the shift
    logic [RES_W-2:0] lead;  // leading one of its magnitude
  } comp_result_t;

  function automatic logic [RES_W-2:0] lead_of(input res_t value);
    logic [RES_W-2:0] magnitude;
    logic [RES_W-2:0] lead;
    magnitude = value[RES_W-1] ? ~value[RES_W-2:0] : value[RES_W-2:0];
    for (int j = 0; j < RES_W - 1; j++) begin
      lead[j] = magnitude[j] & ~|(magnitude >> (j + 1));
    end
    return lead;
  endfunction

  function automatic res_t clamp_sample(input res_t value, input res_t max_value);
    if (value < 0) return '0;
    if (value > max_value) return max_value;
    return value;
  endfunction

  // The sums and differences of the loop use the prefix adder in plain gates, so that synthesis
  // keeps one fast adder per prediction instead of sharing a rippled one behind the late select.
  function automatic res_t sub_fast(input res_t a, input res_t b);
    return res_t'(fast_add(FAST_W'(a), ~FAST_W'(b), 1'b1));
  endfunction

  function automatic res_t add_fast(input res_t a, input res_t b);
    return res_t'(fast_add(FAST_W'(a), FAST_W'(b), 1'b0));
  endfunction

  function automatic comp_const_t comp_const(input sample_t src, input logic [SHIFT_W-1:0] shift,
                                             input logic [3:0] bits);
    comp_const_t c;
    res_t half;
    res_t trim;
    res_t up;
    res_t down;
    res_t [HIGH_CASES-1:0] high;
    half = (shift == '0) ? '0 : res_t'(1) <<< (shift - 1'b1);
    trim = (shift == '0) ? '0 : half - 1'b1;
    c.src = res_t'(src);
    c.max_value = (res_t'(1) <<< bits) - 1'b1;
    c.step = res_t'(1) <<< shift;
    c.step_neg = -c.step;
    c.mask = c.step - 1'b1;
    c.base_up = c.src + half;
    c.base_down = c.src + trim;
    up = c.src + half;
    down = c.src - half;
    c.low_up = up & c.mask;
    c.low_down = down & c.mask;
    high[HIGH_UP] = up & ~c.mask;
    high[HIGH_DOWN] = down & ~c.mask;
    // The high part is a multiple of the step, and so is max + 1, so it alone decides the clamp.
    for (int h = 0; h < HIGH_CASES; h++) begin
      c.high[h] = clamp_sample(high[h], c.max_value);
      c.high_keep[h] = (high[h] >= 0) && (high[h] <= c.max_value);
    end
    c.coarse_up = c.src - ((shift == '0) ? res_t'(1) : half);
    c.coarse_down = c.src + ((shift == '0) ? res_t'(1) : half);
    c.max_less_step = c.max_value - c.step;
    return c;
  endfunction

  function automatic comp_map_t comp_map(input sample_t src, input sample_t above,
                                         input sample_t above_left,
                                         input logic [SHIFT_W-1:0] shift);
    comp_map_t m;
    res_t half;
    res_t trim;
    half = (shift == '0) ? '0 : res_t'(1) <<< (shift - 1'b1);
    trim = (shift == '0) ? '0 : half - 1'b1;
    // The load select comes late, so each term is one sum of the picked samples rather than a
    // chain of adders through the delta.
    m.delta = res_t'(above) - res_t'(above_left);
    m.src = res_t'(src) - res_t'(above) + res_t'(above_left);
    m.base_up = res_t'(src) - res_t'(above) + res_t'(above_left) + half;
    m.base_down = res_t'(src) - res_t'(above) + res_t'(above_left) + trim;
    return m;
  endfunction

  // Reconstruction and residual before the shift of one prediction. Fine groups round src - pred
  // to the step, so the result keeps the low bits of pred and takes its high bits from
  // src +/- half less a borrow or plus a carry of the low bits. Coarse groups move pred by at
  // most one step. Both forms compare pred with values formed before the loop instead of adding
  // to it. The caller gives pred > src and the rounding bases less pred, which it may form from
  // other terms. The shift of the residual is left to the size stage, which takes the size from
  // the leading one of the unshifted value.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic comp_result_t comp_result(input res_t pred, input logic negative,
                                               input res_t up_less_pred, input res_t down_less_pred,
                                               input comp_const_t c, input logic coarse);
    comp_result_t r;
    res_t pred_low;
    int unsigned case_index;
    if (coarse) begin
      if (pred <= c.coarse_up) begin
        r.error = c.step;
        r.lead  = lead_of(c.step);
        r.rec   = (pred > c.max_less_step) ? c.max_value : add_fast(pred, c.step);
      end else if (pred >= c.coarse_down) begin
        r.error = c.step_neg;
        r.lead  = lead_of(c.step_neg);
        r.rec   = (pred < c.step) ? '0 : add_fast(pred, c.step_neg);
      end else begin
        r.error = '0;
        r.lead  = '0;
        r.rec   = clamp_sample(pred, c.max_value);
      end
      return r;
    end
    pred_low = pred & c.mask;
    if (negative) case_index = (pred_low < c.low_down) ? HIGH_UP : HIGH_DOWN;
    else case_index = (pred_low > c.low_up) ? HIGH_DOWN : HIGH_UP;
    r.rec   = c.high[case_index] | (c.high_keep[case_index] ? pred_low : '0);
    r.error = negative ? down_less_pred : up_less_pred;
    r.lead  = negative ? lead_of(down_less_pred) : lead_of(up_less_pred);
    return r;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // GROUP IN THE LOOP
  enc_group_t       loop_group;
  logic       [1:0] load_pending;  // pixels 1 and 2 still to load
  logic             load_busy;  // load_pending is not zero

  // The zero test of the count is held in a flop of its own, because it selects the source of
  // every load field and the adders of the MAP terms follow that select.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_pending <= '0;
      load_busy    <= 1'b0;
    end else if (!stall) begin
      if (group_valid) begin
        load_pending <= 2'd2;
        load_busy    <= 1'b1;
      end else if (load_busy) begin
        load_pending <= load_pending - 1'b1;
        load_busy    <= (load_pending != 2'd1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!stall && group_valid) begin
      loop_group <= group;
    end
  end

  assign loop_free = ~load_busy;

  // PIXEL LOAD
  // Pixel 0 comes from the decided group and pixels 1 and 2 from the held one. The source is
  // picked by the pending count, not by the late decision, which only enables the registers.
  // The pick is made on the few fields that the constants need, which keeps its fanout small.
  typedef struct packed {
    hsr_cpix_t                            src;
    hsr_cpix_t                            above;
    hsr_cpix_t                            above_left;
    logic [NUM_COMP-1:0][SHIFT_W-1:0]     shift;
    logic [NUM_COMP-1:0][COMP_BITS_W-1:0] bits;
  } load_raw_t;

  typedef struct packed {
    logic [PIXEL_CNT_W-1:0]        slot;
    logic [$clog2(HIST_DEPTH)-1:0] hist_index;
    logic                          real_pixel;
    logic                          x0;
    logic                          coarse;
    pred_e                         pred;
    hsr_cpix_t                     above;
    hsr_cpix_t                     above_left;
    comp_const_t [NUM_COMP-1:0]    consts;
    comp_map_t [NUM_COMP-1:0]      median;
  } load_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic load_t load_of(input enc_group_t g, input logic [PIXEL_CNT_W-1:0] slot);
    load_t l;
    hsr_cpix_t mid;
    l.slot = slot;
    l.hist_index = $clog2(HIST_DEPTH)'(g.bp_offset - BP_OFFSET_W'(2));
    l.real_pixel = (slot < g.src.pixels);
    l.x0 = g.src.line_first & (slot == '0);
    l.coarse = (g.mode == MODE_COARSE);
    mid.c0 = LUMA_W'(1) << (g.bits[0] - 1'b1);
    mid.c1 = CHROMA_W'(1) << (g.bits[1] - 1'b1);
    mid.c2 = CHROMA_W'(1) << (g.bits[2] - 1'b1);
    if (l.x0) begin
      l.above      = g.row_first ? mid : g.src.above[0];
      l.above_left = l.above;
    end else begin
      l.above = slot_pixel(g.src.above, slot);
      l.above_left = (slot == '0) ? g.src.above_left : slot_pixel(g.src.above, slot - 1'b1);
    end

    // The history is still saturated at rec(0) for pixel 1 of a line, so its history prediction
    // is the left one. Taking it as such spares the history a load from rec_out.
    if (g.mode == MODE_ICH) l.pred = PRED_ICH;
    else if (l.x0) l.pred = PRED_ABOVE;
    else if (g.mode == MODE_BP) begin
      l.pred = ((g.bp_offset == BP_OFFSET_W'(1)) ||
                (g.src.line_first && (slot == PIXEL_CNT_W'(1)))) ? PRED_LEFT : PRED_HIST;
    end else if (g.row_first) l.pred = PRED_LEFT;
    else l.pred = PRED_MAP;

    l.consts = '0;  // formed from the picked fields
    l.median = '0;
    return l;
  endfunction

  function automatic load_raw_t load_raw_of(input enc_group_t g, input load_t l);
    load_raw_t r;
    r.src = slot_pixel(g.src.pix, l.slot);
    r.above = l.above;
    r.above_left = l.above_left;
    r.shift = g.shift;
    r.bits = g.bits;
    return r;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic      load_valid;
  load_t     load_first;
  load_t     load_next;
  load_t     load;
  load_raw_t load_raw;

  assign load_valid = group_valid | load_busy;
  assign load_first = load_of(group, '0);
  assign load_next = load_of(
      loop_group, (load_pending == 2'd2) ? PIXEL_CNT_W'(1) : PIXEL_CNT_W'(2)
  );
  assign load_raw = !load_busy ? load_raw_of(
      group, load_first
  ) : load_raw_of(
      loop_group, load_next
  );

  always_comb begin
    load = !load_busy ? load_first : load_next;
    for (int k = 0; k < NUM_COMP; k++) begin
      load.consts[k] = comp_const(comp_of(load_raw.src, k), load_raw.shift[k], load_raw.bits[k]);
      load.median[k] = comp_map(
        comp_of(
          load_raw.src, k
        ),
        comp_of(
          load_raw.above, k
        ),
        comp_of(
          load_raw.above_left, k
        ),
        load_raw.shift[k]
      );
    end
  end

  logic                                 pix_valid_s0;
  logic        [       PIXEL_CNT_W-1:0] pix_slot_s0;
  logic                                 pix_real_s0;
  hsr_cpix_t                            pix_above_s0;
  hsr_cpix_t                            pix_above_left_s0;
  comp_const_t [          NUM_COMP-1:0] pix_const_s0;
  comp_map_t   [          NUM_COMP-1:0] pix_median_s0;
  logic                                 pix_coarse_s0;
  logic        [          NUM_COMP-1:0] pix_left_s0;  // one copy per component
  logic        [          NUM_COMP-1:0] pix_above_only_s0;
  logic        [          NUM_COMP-1:0] pix_map_s0;
  logic        [          NUM_COMP-1:0] pix_hist_s0;
  logic        [          NUM_COMP-1:0] pix_ich_s0;
  logic                                 pix_x0_s0;
  logic        [$clog2(HIST_DEPTH)-1:0] pix_hist_index_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pix_valid_s0 <= 1'b0;
    end else if (!stall) begin
      pix_valid_s0 <= load_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall && load_valid) begin
      pix_slot_s0       <= load.slot;
      pix_real_s0       <= load.real_pixel;
      pix_above_s0      <= load.above;
      pix_above_left_s0 <= load.above_left;
      pix_x0_s0         <= load.x0;
      pix_hist_index_s0 <= load.hist_index;
      pix_coarse_s0     <= load.coarse;
      pix_const_s0      <= load.consts;
      pix_median_s0     <= load.median;
      for (int k = 0; k < NUM_COMP; k++) begin
        pix_left_s0[k] <= (load.pred == PRED_LEFT);
        pix_above_only_s0[k] <= (load.pred == PRED_ABOVE);
        pix_map_s0[k] <= (load.pred == PRED_MAP);
        pix_hist_s0[k] <= (load.pred == PRED_HIST);
        pix_ich_s0[k] <= (load.pred == PRED_ICH);
      end
    end
  end

  // LOOP
  // Every prediction is reconstructed in parallel from values formed off the loop, and the MAP
  // compares select late, so the path from rec(x - 1) is one add, one compare and the selects.
  hsr_cpix_t rec_left;  // rec(x - 1)
  hsr_cpix_t rec_left_hist;  // copy of rec_left that feeds the history
  hsr_cpix_t [HIST_DEPTH-1:0] rec_hist;  // rec(x - 2) onwards, saturated at rec(0)
  logic rec_hist_fill;  // pixel 0 was last: fill with rec_left
  hsr_cpix_t rec_out;
  res_t [NUM_COMP-1:0] error_out;
  logic [NUM_COMP-1:0][RES_W-2:0] lead_out;

  logic [$clog2(HIST_DEPTH)-1:0] hist_index;

  assign hist_index = pix_hist_index_s0;

  always_comb begin
    for (int k = 0; k < NUM_COMP; k++) begin
      sample_t left;
      sample_t above;
      sample_t above_left;
      sample_t hist;
      comp_const_t consts;
      comp_map_t map;
      comp_result_t result_left;
      comp_result_t result_above;
      comp_result_t result_abc;
      comp_result_t result_hist;
      sample_t rec_sel;
      logic use_min;
      logic use_max;
      logic left_le_above;
      logic map_left;
      logic map_above;

      left = comp_of(rec_left, k);
      above = comp_of(pix_above_s0, k);
      above_left = comp_of(pix_above_left_s0, k);
      hist = comp_of(rec_hist[hist_index], k);
      consts = pix_const_s0[k];
      map = pix_median_s0[k];

      result_left = comp_result(
        res_t'(left),
        res_t'(left) > consts.src,
        sub_fast(
          consts.base_up, res_t'(left)
        ),
        sub_fast(
          consts.base_down, res_t'(left)
        ),
        consts,
        pix_coarse_s0
      );
      result_above = comp_result(
        res_t'(above),
        res_t'(above) > consts.src,
        sub_fast(
          consts.base_up, res_t'(above)
        ),
        sub_fast(
          consts.base_down, res_t'(above)
        ),
        consts,
        pix_coarse_s0
      );
      result_abc = comp_result(
        add_fast(
          res_t'(left), map.delta
        ),
        res_t'(left) > map.src,
        sub_fast(
          map.base_up, res_t'(left)
        ),
        sub_fast(
          map.base_down, res_t'(left)
        ),
        consts,
        pix_coarse_s0
      );
      result_hist = comp_result(
        res_t'(hist),
        res_t'(hist) > consts.src,
        sub_fast(
          consts.base_up, res_t'(hist)
        ),
        sub_fast(
          consts.base_down, res_t'(hist)
        ),
        consts,
        pix_coarse_s0
      );

      // MAP select
      left_le_above = (left <= above);
      use_min = (above_left >= left) && (above_left >= above);
      use_max = (above_left <= left) && (above_left <= above);
      map_left = (use_min && left_le_above) || (use_max && !left_le_above);
      map_above = (use_min || use_max) && !map_left;

      rec_sel = '0;
      if (pix_left_s0[k] || (pix_map_s0[k] && map_left)) rec_sel = sample_t'(result_left.rec);
      else if (pix_above_only_s0[k] || (pix_map_s0[k] && map_above))
        rec_sel = sample_t'(result_above.rec);
      else if (pix_map_s0[k]) rec_sel = sample_t'(result_abc.rec);
      else if (pix_hist_s0[k]) rec_sel = sample_t'(result_hist.rec);
      else if (pix_ich_s0[k]) begin
        rec_sel = comp_of(slot_pixel(ich_pick_pix, pix_slot_s0), k);
      end

      // Every prediction has its own error and leading one, so the late MAP select only picks.
      // The size stage needs the leading one early, so it is registered with the error.
      error_out[k] = '0;
      lead_out[k]  = '0;
      if (pix_left_s0[k] || (pix_map_s0[k] && map_left)) begin
        error_out[k] = result_left.error;
        lead_out[k]  = result_left.lead;
      end else if (pix_above_only_s0[k] || (pix_map_s0[k] && map_above)) begin
        error_out[k] = result_above.error;
        lead_out[k]  = result_above.lead;
      end else if (pix_map_s0[k]) begin
        error_out[k] = result_abc.error;
        lead_out[k]  = result_abc.lead;
      end else if (pix_hist_s0[k]) begin
        error_out[k] = result_hist.error;
        lead_out[k]  = result_hist.lead;
      end
      case (k)
        0: rec_out.c0 = LUMA_W'(rec_sel);
        1: rec_out.c1 = CHROMA_W'(rec_sel);
        default: rec_out.c2 = CHROMA_W'(rec_sel);
      endcase
    end
  end

  // LATE COLOUR HISTORY PIXEL
  // The entry of pixel 0 of an ICH group is picked in the cycle in which that pixel passes the
  // loop, so rec_left then holds a placeholder. Pixel 1 does not predict from it, and every later
  // reader of that value (previous line, history push, BP history) takes the picked entry in
  // its place.
  logic      rec_left_late;  // rec_left is pixel 0 of an ICH group
  hsr_cpix_t rec_left_final;
  hsr_cpix_t rec_left_hist_final;
  logic      row_clear;  // the decided group opens a slice row and empties the history

  assign rec_left_final      = rec_left_late ? ich_pick_pix[0] : rec_left;
  assign rec_left_hist_final = rec_left_late ? ich_pick_pix[0] : rec_left_hist;
  assign row_clear           = group_valid & group.src.line_first & group.row_first;

  // The previous line and the history are written a cycle late from rec_left, which keeps the
  // writes off the loop. A pixel that leaves the loop as the history is cleared is not pushed,
  // because the clear would have dropped it in that cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lb_wr_line_start <= 1'b0;
      lb_wr_en         <= 1'b0;
      ich_push_en      <= 1'b0;
    end else begin
      lb_wr_line_start <= ~stall & group_valid & group.src.line_first;
      lb_wr_en         <= ~stall & pix_valid_s0 & pix_real_s0;
      ich_push_en      <= ~stall & pix_valid_s0 & ~row_clear;
    end
  end

  assign lb_wr_pix    = rec_left_final;
  assign ich_push_pix = rec_left_final;

  // Pixel 0 of a line leaves the history as it was, and pixel 1 fills every entry with rec(0).
  always_ff @(posedge clk) begin
    if (!stall && pix_valid_s0) begin
      rec_left      <= rec_out;
      rec_left_hist <= rec_out;
      rec_left_late <= pix_ich_s0[0] & (pix_slot_s0 == '0);
      rec_hist_fill <= pix_x0_s0;
      for (int i = 0; i < HIST_DEPTH; i++) begin
        if (rec_hist_fill || i == 0) rec_hist[i] <= rec_left_hist_final;
        else rec_hist[i] <= rec_hist[(i+HIST_DEPTH-1)%HIST_DEPTH];
      end
    end
  end

  // OUTPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (!stall) begin
      out_valid <= pix_valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall && pix_valid_s0) begin
      out_slot  <= pix_slot_s0;
      out_error <= error_out;
      out_lead  <= lead_out;
      if (pix_slot_s0 == '0) out_group <= loop_group;
      else if (pix_slot_s0 == PIXEL_CNT_W'(1)) out_group.ich_index <= ich_pick_index;
    end
  end

endmodule
