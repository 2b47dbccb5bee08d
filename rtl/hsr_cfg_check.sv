// Configuration check of a loaded bank against the limits of the build.
module hsr_cfg_check
  import hsr_pkg::*;
  import hsr_regs_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8,
    parameter int unsigned PIXELS_PER_BEAT = 8,
    parameter int unsigned MAX_SLICE_WIDTH = 960
) (
    input logic clk,
    input logic rst_n,
    input logic bank_check_start,  // operands are loaded and stable
    input logic [SLICE_CNT_W-1:0] bank_check_slices,
    input logic [WIDTH_W-1:0] bank_check_width,
    input logic [BPP_W-1:0] bank_check_bpp_x16,
    input logic [HEIGHT_W-1:0] bank_check_slice_height,
    input logic [HEIGHT_W-1:0] bank_check_frame_height,
    input hsr_depth_e bank_check_depth,
    input logic [FULL_W-1:0] bank_check_model_size,
    input logic [FULL_W-1:0] bank_check_init_offset,
    input logic bank_check_crc_en,
    input logic [9:0] derive_check_flush_bound,  // f of the same bank, f + 32 with CRC_EN
    input logic [GROUP_BITS_W-1:0] derive_check_worst_group,  // X of the same bank
    input logic [GROUP_IDX_W-1:0] derive_check_groups,  // G of the same bank
    input logic [WIDTH_W+BPP_W-1:0] derive_check_width_bpp,  // W x bpp_x16 of the same bank
    output logic check_bank_done,  // held until the next start
    output logic [REFUSAL_W-1:0] check_bank_reasons  // valid with both done flags
);

  localparam int unsigned STEP_W = $clog2(HEIGHT_W + 1);
  localparam int unsigned MODEL_W = FULL_W + 1;
  localparam int unsigned MODEL_LIMIT = 32767;
  localparam int unsigned SLACK_W = WIDTH_W + BPP_W - 4 + 1;

  // BUILD LIMITS
  if (PIXELS_PER_BEAT == 0 || (PIXELS_PER_BEAT & (PIXELS_PER_BEAT - 1)) != 0) begin : g_beat_error
    $error("PIXELS_PER_BEAT must be a power of two");
  end
  if (NUM_SLICES == 0 || NUM_SLICES >= (1 << SLICE_CNT_W)) begin : g_slices_error
    $error("NUM_SLICES must fit the SLICES field");
  end
  if (MAX_SLICE_WIDTH < MIN_SLICE_WIDTH || MAX_SLICE_WIDTH >= (1 << WIDTH_W)) begin : g_width_error
    $error("MAX_SLICE_WIDTH must fit the SLICE_WIDTH field");
  end

  logic running_q;
  logic done_q;
  logic [STEP_W-1:0] step_q;

  logic [SLICE_CNT_W-1:0] slices_s0;
  logic [WIDTH_W-1:0] width_s0;
  logic [BPP_W-1:0] bpp_s0;
  logic [HEIGHT_W-1:0] slice_height_s0;
  logic [HEIGHT_W-1:0] frame_height_s0;
  hsr_depth_e depth_s0;
  logic [FULL_W-1:0] model_size_s0;
  logic [FULL_W-1:0] init_offset_s0;
  logic crc_en_s0;

  logic [HEIGHT_W-1:0] dividend_q;
  logic [HEIGHT_W-1:0] remainder_q;
  logic [HEIGHT_W:0] partial;

  logic [MODEL_W-1:0] offset_floor;
  logic [MODEL_W-1:0] model_floor;

  logic [GROUP_IDX_W-1:0] groups_after_first;
  logic [SLACK_W-1:0] first_free_cost;
  logic [SLACK_W-1:0] budget_min;
  logic first_group_coarse_q;
  logic bpp_out_of_range;

  // SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      done_q <= 1'b0;
      step_q <= '0;
    end else if (bank_check_start) begin
      running_q <= 1'b1;
      done_q <= 1'b0;
      step_q <= '0;
    end else if (running_q) begin
      step_q <= step_q + 1'b1;
      if (step_q == STEP_W'(HEIGHT_W - 1)) begin
        running_q <= 1'b0;
        done_q <= 1'b1;
      end
    end
  end

  // OPERANDS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slices_s0 <= '0;
      width_s0 <= '0;
      bpp_s0 <= '0;
      slice_height_s0 <= '0;
      frame_height_s0 <= '0;
      depth_s0 <= DEPTH_8;
      model_size_s0 <= '0;
      init_offset_s0 <= '0;
      crc_en_s0 <= 1'b0;
    end else if (bank_check_start) begin
      slices_s0 <= bank_check_slices;
      width_s0 <= bank_check_width;
      bpp_s0 <= bank_check_bpp_x16;
      slice_height_s0 <= bank_check_slice_height;
      frame_height_s0 <= bank_check_frame_height;
      depth_s0 <= bank_check_depth;
      model_size_s0 <= bank_check_model_size;
      init_offset_s0 <= bank_check_init_offset;
      crc_en_s0 <= bank_check_crc_en;
    end
  end

  // FRAME HEIGHT MODULO SLICE HEIGHT
  // Restoring division, one quotient bit a cycle, of which only the remainder is kept.
  assign partial = {remainder_q, dividend_q[HEIGHT_W-1]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dividend_q  <= '0;
      remainder_q <= '0;
    end else if (bank_check_start) begin
      dividend_q  <= bank_check_frame_height;
      remainder_q <= '0;
    end else if (running_q) begin
      dividend_q <= dividend_q << 1;
      if (partial >= {1'b0, slice_height_s0}) begin
        remainder_q <= HEIGHT_W'(partial - {1'b0, slice_height_s0});
      end else begin
        remainder_q <= HEIGHT_W'(partial);
      end
    end
  end

  // FIRST GROUP FREE
  // With CRC_EN, group 0 must be free, X + c x (G - 1) + f' <= Bmin. The derived operands settle
  // within the derive sequence, which ends before this one, so the flag is taken on every cycle of
  // the run and its last value is the one that counts. A rate out of range is reported alone.
  assign groups_after_first = derive_check_groups - 1'b1;
  assign first_free_cost = SLACK_W'(derive_check_worst_group) +
      (SLACK_W'(groups_after_first) << 4) + (SLACK_W'(groups_after_first) << 1) +
      SLACK_W'(derive_check_flush_bound);
  assign budget_min = SLACK_W'(derive_check_width_bpp >> 4);
  assign bpp_out_of_range = (bpp_s0 < BPP_W'(BPP_X16_MIN)) || (bpp_s0 > BPP_W'(BPP_X16_MAX));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_group_coarse_q <= 1'b0;
    end else if (running_q) begin
      first_group_coarse_q <= crc_en_s0 && !bpp_out_of_range && (first_free_cost > budget_min);
    end
  end

  // REASONS
  assign offset_floor = MODEL_W'(derive_check_flush_bound) + MODEL_W'(COARSE_COST);
  assign model_floor  = MODEL_W'(init_offset_s0) + MODEL_W'(derive_check_worst_group);

  always_comb begin
    check_bank_reasons = '0;
    check_bank_reasons[REFUSAL_SLICES] = (slices_s0 == '0) ||
        (slices_s0 > SLICE_CNT_W'(NUM_SLICES));
    check_bank_reasons[REFUSAL_WIDTH] = (width_s0 < WIDTH_W'(MIN_SLICE_WIDTH)) ||
        (width_s0 > WIDTH_W'(MAX_SLICE_WIDTH)) || first_group_coarse_q;
    check_bank_reasons[REFUSAL_WIDTH_BEAT] = (width_s0 & WIDTH_W'(PIXELS_PER_BEAT - 1)) != '0;
    check_bank_reasons[REFUSAL_BPP] = bpp_out_of_range;
    check_bank_reasons[REFUSAL_HEIGHT] = (slice_height_s0 == '0) || (frame_height_s0 == '0) ||
        (remainder_q != '0);
    check_bank_reasons[REFUSAL_DEPTH] = depth_s0 == hsr_depth_e'(2'd3);
    check_bank_reasons[REFUSAL_RATE_MODEL] = (MODEL_W'(init_offset_s0) < offset_floor) ||
        (MODEL_W'(model_size_s0) < model_floor) || (model_size_s0 > FULL_W'(MODEL_LIMIT));
  end

  assign check_bank_done = done_q;

endmodule
