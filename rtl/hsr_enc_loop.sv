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

  function automatic res_t clamp_sample(input res_t value, input sample_t max_value);
    if (value < 0) return '0;
    if (value > res_t'(max_value)) return res_t'(max_value);
    return value;
  endfunction

  // Round to nearest with ties away from zero, clamped to [-1, 1] for coarse groups.
  function automatic res_t quantize(input res_t e, input logic [SHIFT_W-1:0] shift,
                                    input logic coarse);
    res_t magnitude;
    res_t level;
    magnitude = (e < 0) ? -e : e;
    if (shift == '0) level = magnitude;
    else level = (magnitude + (res_t'(1) <<< (shift - 1'b1))) >>> shift;
    if (coarse && level > res_t'(1)) level = res_t'(1);
    return (e < 0) ? -level : level;
  endfunction

  // src - rec, taken from the low bits of e only. It stays within half a step.
  function automatic res_t quant_error(input res_t e, input logic [SHIFT_W-1:0] shift);
    res_t mask;
    res_t half;
    res_t low;
    res_t rounded;
    if (shift == '0) return '0;
    mask = (res_t'(1) <<< shift) - 1'b1;
    half = res_t'(1) <<< (shift - 1'b1);
    low  = e & mask;
    if (e < 0) begin
      rounded = (half - low) & mask;
      return half - rounded;
    end
    rounded = (low + half) & mask;
    return rounded - half;
  endfunction

  function automatic res_t reconstruct(input sample_t src, input res_t pred, input res_t e,
                                       input logic [SHIFT_W-1:0] shift, input logic coarse,
                                       input sample_t max_value);
    res_t level;
    if (coarse) begin
      level = quantize(e, shift, 1'b1);
      return clamp_sample(pred + (level <<< shift), max_value);
    end
    return clamp_sample(res_t'(src) - quant_error(e, shift), max_value);
  endfunction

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

  assign load_valid = group_valid | (load_pending != '0);
  assign load_group = group_valid ? group : loop_group;
  assign load_slot  = group_valid ? '0 : (load_pending == 2'd2) ? PIXEL_CNT_W'(1) : PIXEL_CNT_W'(2);
  assign load_real  = (load_slot < load_group.src.pixels);
  assign load_x0    = load_group.src.line_first & (load_slot == '0);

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

  logic                        pix_valid_s0;
  logic      [PIXEL_CNT_W-1:0] pix_slot_s0;
  logic                        pix_real_s0;
  hsr_cpix_t                   pix_src_s0;
  hsr_cpix_t                   pix_above_s0;
  hsr_cpix_t                   pix_above_left_s0;
  pred_e                       pix_pred_s0;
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
      pix_src_s0        <= slot_pixel(load_group.src.pix, load_slot);
      pix_above_s0      <= load_above;
      pix_above_left_s0 <= load_above_left;
      pix_x0_s0         <= load_x0;
      if (load_group.mode == MODE_ICH) pix_pred_s0 <= PRED_ICH;
      else if (load_x0) pix_pred_s0 <= PRED_ABOVE;
      else if (load_group.mode == MODE_BP) begin
        pix_pred_s0 <= (load_group.bp_offset == BP_OFFSET_W'(1)) ? PRED_LEFT : PRED_HIST;
      end else if (load_group.row_first) pix_pred_s0 <= PRED_LEFT;
      else pix_pred_s0 <= PRED_MAP;
    end
  end

  // LOOP
  // Candidates of the left neighbour are formed in parallel and selected late, so the path from
  // rec(x - 1) is one subtract, the error of the low bits, one subtract and the clamp.
  hsr_cpix_t                          rec_left;  // rec(x - 1)
  hsr_cpix_t [        HIST_DEPTH-1:0] rec_hist;  // rec(x - 2) onwards, saturated at rec(0)
  hsr_cpix_t                          rec_out;
  res_t      [          NUM_COMP-1:0] residual_out;
  logic                               loop_coarse;

  logic      [$clog2(HIST_DEPTH)-1:0] hist_index;

  assign loop_coarse = (loop_group.mode == MODE_COARSE);
  assign hist_index  = $clog2(HIST_DEPTH)'(loop_group.bp_offset - BP_OFFSET_W'(2));

  always_comb begin
    for (int k = 0; k < NUM_COMP; k++) begin
      sample_t src;
      sample_t left;
      sample_t above;
      sample_t above_left;
      sample_t hist;
      sample_t max_value;
      logic [SHIFT_W-1:0] shift;
      res_t pred_map_abc;
      res_t err_left;
      res_t err_above;
      res_t err_abc;
      res_t err_hist;
      res_t rec_left_c;
      res_t rec_above_c;
      res_t rec_abc_c;
      res_t rec_hist_c;
      res_t err_sel;
      /* verilator lint_off UNUSEDSIGNAL */
      res_t rec_sel;  // clamped, so the top bits are zero
      /* verilator lint_on UNUSEDSIGNAL */
      logic use_min;
      logic use_max;
      logic left_le_above;

      src           = comp_of(pix_src_s0, k);
      left          = comp_of(rec_left, k);
      above         = comp_of(pix_above_s0, k);
      above_left    = comp_of(pix_above_left_s0, k);
      hist          = comp_of(rec_hist[hist_index], k);
      max_value     = (sample_t'(1) << loop_group.bits[k]) - 1'b1;
      shift         = loop_group.shift[k];

      pred_map_abc  = res_t'(left) + res_t'(above) - res_t'(above_left);
      err_left      = res_t'(src) - res_t'(left);
      err_above     = res_t'(src) - res_t'(above);
      err_abc       = res_t'(src) - pred_map_abc;
      err_hist      = res_t'(src) - res_t'(hist);

      rec_left_c    = reconstruct(src, res_t'(left), err_left, shift, loop_coarse, max_value);
      rec_above_c   = reconstruct(src, res_t'(above), err_above, shift, loop_coarse, max_value);
      rec_abc_c     = reconstruct(src, pred_map_abc, err_abc, shift, loop_coarse, max_value);
      rec_hist_c    = reconstruct(src, res_t'(hist), err_hist, shift, loop_coarse, max_value);

      // MAP select
      left_le_above = (left <= above);
      use_min       = (above_left >= left) && (above_left >= above);
      use_max       = (above_left <= left) && (above_left <= above);

      case (pix_pred_s0)
        PRED_LEFT: begin
          err_sel = err_left;
          rec_sel = rec_left_c;
        end
        PRED_ABOVE: begin
          err_sel = err_above;
          rec_sel = rec_above_c;
        end
        PRED_HIST: begin
          err_sel = err_hist;
          rec_sel = rec_hist_c;
        end
        PRED_ICH: begin
          err_sel = '0;
          rec_sel = res_t'(comp_of(slot_pixel(loop_group.ich_pix, pix_slot_s0), k));
        end
        default: begin
          if ((use_min && left_le_above) || (use_max && !left_le_above)) begin
            err_sel = err_left;
            rec_sel = rec_left_c;
          end else if (use_min || use_max) begin
            err_sel = err_above;
            rec_sel = rec_above_c;
          end else begin
            err_sel = err_abc;
            rec_sel = rec_abc_c;
          end
        end
      endcase

      residual_out[k] = quantize(err_sel, shift, loop_coarse);
      case (k)
        0: rec_out.c0 = LUMA_W'(rec_sel);
        1: rec_out.c1 = CHROMA_W'(rec_sel);
        default: rec_out.c2 = CHROMA_W'(rec_sel);
      endcase
    end
  end

  assign lb_wr_en      = ~stall & pix_valid_s0 & pix_real_s0;
  assign lb_wr_pix     = rec_out;
  assign ich_push_en   = ~stall & pix_valid_s0;
  assign ich_push_pix  = rec_out;
  assign ich_push_last = ich_push_en & (pix_slot_s0 == PIXEL_CNT_W'(2));

  always_ff @(posedge clk) begin
    if (!stall && pix_valid_s0) begin
      rec_left <= rec_out;
      for (int i = 0; i < HIST_DEPTH; i++) begin
        if (pix_x0_s0) rec_hist[i] <= rec_out;
        else if (i == 0) rec_hist[i] <= rec_left;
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
