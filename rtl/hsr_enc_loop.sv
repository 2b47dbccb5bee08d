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
    // previous line, written here and read by the lookahead
    output logic lb_wr_line_start,
    output logic lb_wr_en,
    output hsr_cpix_t lb_wr_pix,
    // colour history, every pixel of every group
    output logic ich_push_en,
    output hsr_cpix_t ich_push_pix,
    output logic ich_push_last,
    // quantized residuals, one pixel a cycle
    output logic out_valid,
    output logic [PIXEL_CNT_W-1:0] out_slot,
    output logic [NUM_COMP-1:0][RES_W-1:0] out_residual,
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

  // Values of one component that depend on the source pixel and the shift alone.
  typedef struct packed {
    res_t src;
    res_t max_value;
    res_t mask;  // low bits below the step
    res_t step;
    res_t half;  // rounding of e >= 0
    res_t trim;  // rounding of e < 0: half - 1, or zero at shift 0
    res_t low_up;  // low bits of src + half
    res_t low_down;  // low bits of src - half
    res_t [HIGH_CASES-1:0] high;  // clamped high bits of each rounding case
    logic [HIGH_CASES-1:0] high_keep;  // not clamped: the low bits of pred follow
    res_t coarse_up;  // e >= this for level +1
    res_t coarse_down;  // e <= -this for level -1
    res_t max_less_step;
  } comp_const_t;

  typedef struct packed {
    res_t rec;
    res_t level;
  } comp_result_t;

  function automatic res_t clamp_sample(input res_t value, input res_t max_value);
    if (value < 0) return '0;
    if (value > max_value) return max_value;
    return value;
  endfunction

  function automatic comp_const_t comp_const(input sample_t src, input logic [SHIFT_W-1:0] shift,
                                             input logic [3:0] bits);
    comp_const_t c;
    res_t up;
    res_t down;
    res_t [HIGH_CASES-1:0] high;
    c.half = (shift == '0) ? '0 : res_t'(1) <<< (shift - 1'b1);
    c.trim = (shift == '0) ? '0 : c.half - 1'b1;
    c.src = res_t'(src);
    c.max_value = (res_t'(1) <<< bits) - 1'b1;
    c.step = res_t'(1) <<< shift;
    c.mask = c.step - 1'b1;
    up = c.src + c.half;
    down = c.src - c.half;
    c.low_up = up & c.mask;
    c.low_down = down & c.mask;
    high[HIGH_UP] = up & ~c.mask;
    high[HIGH_DOWN] = down & ~c.mask;
    // The high part is a multiple of the step, and so is max + 1, so it alone decides the clamp.
    for (int h = 0; h < HIGH_CASES; h++) begin
      c.high[h] = clamp_sample(high[h], c.max_value);
      c.high_keep[h] = (high[h] >= 0) && (high[h] <= c.max_value);
    end
    c.coarse_up = c.src - ((shift == '0) ? res_t'(1) : c.half);
    c.coarse_down = c.src + ((shift == '0) ? res_t'(1) : c.half);
    c.max_less_step = c.max_value - c.step;
    return c;
  endfunction

  // Reconstruction and quantized residual of one prediction. Fine groups round src - pred to
  // the step, so the result keeps the low bits of pred and takes its high bits from src +/- half
  // less a borrow or plus a carry of the low bits. Coarse groups move pred by at most one step.
  // Both forms compare pred with values formed before the loop instead of adding to it.
  // The caller gives pred > src and the rounding bases less pred, which it may form from other
  // terms. Both levels are shifted before the select so that the compare is off their path.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic comp_result_t comp_result(
      input res_t pred, input logic negative, input res_t up_less_pred, input res_t down_less_pred,
      input comp_const_t c, input logic [SHIFT_W-1:0] shift, input logic coarse);
    comp_result_t r;
    res_t pred_low;
    res_t level_up;
    res_t level_down;
    int unsigned case_index;
    if (coarse) begin
      if (pred <= c.coarse_up) begin
        r.level = res_t'(1);
        r.rec   = (pred > c.max_less_step) ? c.max_value : pred + c.step;
      end else if (pred >= c.coarse_down) begin
        r.level = '1;
        r.rec   = (pred < c.step) ? '0 : pred - c.step;
      end else begin
        r.level = '0;
        r.rec   = clamp_sample(pred, c.max_value);
      end
      return r;
    end
    pred_low = pred & c.mask;
    if (negative) case_index = (pred_low < c.low_down) ? HIGH_UP : HIGH_DOWN;
    else case_index = (pred_low > c.low_up) ? HIGH_DOWN : HIGH_UP;
    r.rec = c.high[case_index] | (c.high_keep[case_index] ? pred_low : '0);
    level_up = up_less_pred >>> shift;
    level_down = down_less_pred >>> shift;
    r.level = negative ? level_down : level_up;
    return r;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // GROUP IN THE LOOP
  enc_group_t       loop_group;
  logic       [1:0] load_pending;  // pixels 1 and 2 still to load

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_pending <= '0;
    end else if (!stall) begin
      if (group_valid) load_pending <= 2'd2;
      else if (load_pending != '0) load_pending <= load_pending - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall && group_valid) begin
      loop_group <= group;
    end
  end

  assign loop_free = (load_pending == '0);

  // PIXEL LOAD
  logic                         load_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  enc_group_t                   load_group;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [PIXEL_CNT_W-1:0] load_slot;
  logic                         load_real;
  logic                         load_x0;
  hsr_cpix_t                    load_above;
  hsr_cpix_t                    load_above_left;
  hsr_cpix_t                    load_mid;
  hsr_cpix_t                    load_src;

  assign load_valid = group_valid | (load_pending != '0);
  assign load_group = group_valid ? group : loop_group;
  assign load_slot  = group_valid ? '0 : (load_pending == 2'd2) ? PIXEL_CNT_W'(1) : PIXEL_CNT_W'(2);
  assign load_real  = (load_slot < load_group.src.pixels);
  assign load_x0    = load_group.src.line_first & (load_slot == '0);
  assign load_src   = slot_pixel(load_group.src.pix, load_slot);

  always_comb begin
    load_mid.c0 = LUMA_W'(1) << (load_group.bits[0] - 1'b1);
    load_mid.c1 = CHROMA_W'(1) << (load_group.bits[1] - 1'b1);
    load_mid.c2 = CHROMA_W'(1) << (load_group.bits[2] - 1'b1);
    if (load_x0) begin
      load_above      = load_group.row_first ? load_mid : load_group.src.above[0];
      load_above_left = load_above;
    end else begin
      load_above = slot_pixel(load_group.src.above, load_slot);
      load_above_left = (load_slot == '0) ? load_group.src.above_left :
          slot_pixel(load_group.src.above, load_slot - 1'b1);
    end
  end

  assign lb_wr_line_start = ~stall & group_valid & group.src.line_first;

  // The history is still saturated at rec(0) for pixel 1 of a line, so its history prediction is
  // the left one. Taking it as such spares the history a load from rec_out.
  pred_e load_pred;

  always_comb begin
    if (load_group.mode == MODE_ICH) load_pred = PRED_ICH;
    else if (load_x0) load_pred = PRED_ABOVE;
    else if (load_group.mode == MODE_BP) begin
      load_pred = ((load_group.bp_offset == BP_OFFSET_W'(1)) ||
                   (load_group.src.line_first && (load_slot == PIXEL_CNT_W'(1)))) ?
          PRED_LEFT : PRED_HIST;
    end else if (load_group.row_first) load_pred = PRED_LEFT;
    else load_pred = PRED_MAP;
  end

  logic                        pix_valid_s0;
  logic      [PIXEL_CNT_W-1:0] pix_slot_s0;
  logic                        pix_real_s0;
  hsr_cpix_t                   pix_src_s0;
  hsr_cpix_t                   pix_above_s0;
  hsr_cpix_t                   pix_above_left_s0;
  res_t      [   NUM_COMP-1:0] pix_map_delta_s0;  // above - above_left
  res_t      [   NUM_COMP-1:0] pix_src_less_delta_s0;
  logic      [   NUM_COMP-1:0] pix_left_s0;  // one copy per component
  logic      [   NUM_COMP-1:0] pix_above_only_s0;
  logic      [   NUM_COMP-1:0] pix_map_s0;
  logic      [   NUM_COMP-1:0] pix_hist_s0;
  logic      [   NUM_COMP-1:0] pix_ich_s0;
  logic                        pix_x0_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pix_valid_s0 <= 1'b0;
    end else if (!stall) begin
      pix_valid_s0 <= load_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall && load_valid) begin
      pix_slot_s0       <= load_slot;
      pix_real_s0       <= load_real;
      pix_src_s0        <= load_src;
      pix_above_s0      <= load_above;
      pix_above_left_s0 <= load_above_left;
      pix_x0_s0         <= load_x0;
      for (int k = 0; k < NUM_COMP; k++) begin
        pix_map_delta_s0[k] <= res_t'(comp_of(load_above, k)) - res_t'(comp_of(load_above_left, k));
        pix_src_less_delta_s0[k] <= res_t'(comp_of(
            load_src, k
        )) - (res_t'(comp_of(
            load_above, k
        )) - res_t'(comp_of(
            load_above_left, k
        )));
        pix_left_s0[k] <= (load_pred == PRED_LEFT);
        pix_above_only_s0[k] <= (load_pred == PRED_ABOVE);
        pix_map_s0[k] <= (load_pred == PRED_MAP);
        pix_hist_s0[k] <= (load_pred == PRED_HIST);
        pix_ich_s0[k] <= (load_pred == PRED_ICH);
      end
    end
  end

  // LOOP
  // Every prediction is reconstructed in parallel from values formed off the loop, and the MAP
  // compares select late, so the path from rec(x - 1) is one add, one compare and the selects.
  hsr_cpix_t                          rec_left;  // rec(x - 1)
  hsr_cpix_t                          rec_left_hist;  // copy of rec_left that feeds the history
  hsr_cpix_t [        HIST_DEPTH-1:0] rec_hist;  // rec(x - 2) onwards, saturated at rec(0)
  logic                               rec_hist_fill;  // pixel 0 was last: fill with rec_left
  hsr_cpix_t                          rec_out;
  res_t      [          NUM_COMP-1:0] residual_out;
  logic                               loop_coarse;

  logic      [$clog2(HIST_DEPTH)-1:0] hist_index;

  assign loop_coarse = (loop_group.mode == MODE_COARSE);
  assign hist_index  = $clog2(HIST_DEPTH)'(loop_group.bp_offset - BP_OFFSET_W'(2));

  always_comb begin
    for (int k = 0; k < NUM_COMP; k++) begin
      sample_t left;
      sample_t above;
      sample_t above_left;
      sample_t hist;
      logic [SHIFT_W-1:0] shift;
      comp_const_t consts;
      comp_result_t result_left;
      comp_result_t result_above;
      comp_result_t result_abc;
      comp_result_t result_hist;
      comp_result_t result_sel;
      logic use_min;
      logic use_max;
      logic left_le_above;
      logic map_left;
      logic map_above;

      left = comp_of(rec_left, k);
      above = comp_of(pix_above_s0, k);
      above_left = comp_of(pix_above_left_s0, k);
      hist = comp_of(rec_hist[hist_index], k);
      shift = loop_group.shift[k];
      consts = comp_const(comp_of(pix_src_s0, k), shift, loop_group.bits[k]);

      // src - (above - above_left) stands in for src wherever MAP's pred meets it
      result_left = comp_result(
        res_t'(left),
        res_t'(left) > consts.src,
        consts.src + consts.half - res_t'(left),
        consts.src + consts.trim - res_t'(left),
        consts,
        shift,
        loop_coarse
      );
      result_above = comp_result(
        res_t'(above),
        res_t'(above) > consts.src,
        consts.src + consts.half - res_t'(above),
        consts.src + consts.trim - res_t'(above),
        consts,
        shift,
        loop_coarse
      );
      result_abc = comp_result(
        res_t'(left) + pix_map_delta_s0[k],
        res_t'(left) > pix_src_less_delta_s0[k],
        pix_src_less_delta_s0[k] + consts.half - res_t'(left),
        pix_src_less_delta_s0[k] + consts.trim - res_t'(left),
        consts,
        shift,
        loop_coarse
      );
      result_hist = comp_result(
        res_t'(hist),
        res_t'(hist) > consts.src,
        consts.src + consts.half - res_t'(hist),
        consts.src + consts.trim - res_t'(hist),
        consts,
        shift,
        loop_coarse
      );

      // MAP select
      left_le_above = (left <= above);
      use_min = (above_left >= left) && (above_left >= above);
      use_max = (above_left <= left) && (above_left <= above);
      map_left = (use_min && left_le_above) || (use_max && !left_le_above);
      map_above = (use_min || use_max) && !map_left;

      result_sel = '0;
      if (pix_left_s0[k] || (pix_map_s0[k] && map_left)) result_sel = result_left;
      else if (pix_above_only_s0[k] || (pix_map_s0[k] && map_above)) result_sel = result_above;
      else if (pix_map_s0[k]) result_sel = result_abc;
      else if (pix_hist_s0[k]) result_sel = result_hist;
      else if (pix_ich_s0[k]) begin
        result_sel.rec = res_t'(comp_of(slot_pixel(loop_group.ich_pix, pix_slot_s0), k));
      end

      residual_out[k] = result_sel.level;
      case (k)
        0: rec_out.c0 = LUMA_W'(result_sel.rec);
        1: rec_out.c1 = CHROMA_W'(result_sel.rec);
        default: rec_out.c2 = CHROMA_W'(result_sel.rec);
      endcase
    end
  end

  assign lb_wr_en      = ~stall & pix_valid_s0 & pix_real_s0;
  assign lb_wr_pix     = rec_out;
  assign ich_push_en   = ~stall & pix_valid_s0;
  assign ich_push_pix  = rec_out;
  assign ich_push_last = ich_push_en & (pix_slot_s0 == PIXEL_CNT_W'(2));

  // Pixel 0 of a line leaves the history as it was, and pixel 1 fills every entry with rec(0).
  always_ff @(posedge clk) begin
    if (!stall && pix_valid_s0) begin
      rec_left      <= rec_out;
      rec_left_hist <= rec_out;
      rec_hist_fill <= pix_x0_s0;
      for (int i = 0; i < HIST_DEPTH; i++) begin
        if (rec_hist_fill || i == 0) rec_hist[i] <= rec_left_hist;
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
      out_slot     <= pix_slot_s0;
      out_residual <= residual_out;
      if (pix_slot_s0 == '0) out_group <= loop_group;
    end
  end

endmodule
