// Derived fields of a configuration bank, computed over several cycles at bank load.
module hsr_cfg_derive
  import hsr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic bank_derive_start,  // operands are loaded and stable
    input logic [WIDTH_W-1:0] bank_derive_width,
    input logic [BPP_W-1:0] bank_derive_bpp_x16,
    input hsr_depth_e bank_derive_depth,
    input logic bank_derive_ycbcr,
    input logic bank_derive_crc_en,
    output logic derive_bank_done,  // held until the next start
    output logic [GROUP_IDX_W-1:0] derive_bank_groups,
    output logic [1:0] derive_bank_last_group_pixels,
    output logic [WIDTH_W+BPP_W-1:0] derive_bank_width_bpp,
    output logic [NUM_COMP-1:0][3:0] derive_bank_comp_bits,
    output logic [NUM_SUBSTREAMS-1:0][ELEM_LEN_W-1:0] derive_bank_lmax,
    output logic [GROUP_BITS_W-1:0] derive_bank_worst_group,
    output logic [9:0] derive_bank_flush_bound,
    output logic [QP_W-1:0] derive_bank_qp_max
);

  localparam int unsigned PRODUCT_W = WIDTH_W + BPP_W;
  localparam int unsigned STEP_W = $clog2(BPP_W + 1);

  // ceil(W / 3) = ((W + 2) x 2731) >> 13, exact for every 11-bit W
  localparam int unsigned THIRD_MUL = 2731;
  localparam int unsigned THIRD_SHIFT = 13;
  localparam int unsigned THIRD_W = WIDTH_W + 1 + 12;

  // f adds one mux word less a bit per substream to the longest elements
  localparam logic [9:0] FLUSH_WORDS = 10'(NUM_SUBSTREAMS * (MUX_WORD_W - 1));

  // The chunk CRC field is coded as part of the flush, f' = f + 32.
  localparam logic [9:0] FLUSH_CRC = 10'(CRC_W);

  logic running_q;
  logic done_q;
  logic [STEP_W-1:0] step_q;

  logic [WIDTH_W-1:0] width_s0;
  hsr_depth_e depth_s0;
  logic ycbcr_s0;
  logic crc_en_s0;

  logic [PRODUCT_W-1:0] multiplicand_q;
  logic [BPP_W-1:0] multiplier_q;
  logic [PRODUCT_W-1:0] product_q;

  logic [THIRD_W-1:0] third_product;
  logic [GROUP_IDX_W-1:0] groups_s1;  // wraps only for widths that the check refuses
  logic [1:0] last_group_pixels;
  logic [1:0] last_group_pixels_s2;

  logic [NUM_COMP-1:0][3:0] comp_bits_comb;
  logic [NUM_SUBSTREAMS-1:0][ELEM_LEN_W-1:0] lmax_comb;
  logic [GROUP_BITS_W-1:0] element_max;  // longest element of a component
  logic [GROUP_BITS_W-1:0] worst_group_comb;
  logic [NUM_COMP-1:0][3:0] comp_bits_s1;
  logic [NUM_SUBSTREAMS-1:0][ELEM_LEN_W-1:0] lmax_s1;
  logic [GROUP_BITS_W-1:0] worst_group_s1;
  logic [QP_W-1:0] qp_max_s1;
  logic [9:0] flush_bound_s2;

  // SEQUENCE
  // The multiply takes one cycle per bit of bpp_x16 and is the longest step, so every
  // other value has settled by the time it ends.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      done_q <= 1'b0;
      step_q <= '0;
    end else if (bank_derive_start) begin
      running_q <= 1'b1;
      done_q <= 1'b0;
      step_q <= '0;
    end else if (running_q) begin
      step_q <= step_q + 1'b1;
      if (step_q == STEP_W'(BPP_W - 1)) begin
        running_q <= 1'b0;
        done_q <= 1'b1;
      end
    end
  end

  // OPERANDS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      width_s0  <= '0;
      depth_s0  <= DEPTH_8;
      ycbcr_s0  <= 1'b0;
      crc_en_s0 <= 1'b0;
    end else if (bank_derive_start) begin
      width_s0  <= bank_derive_width;
      depth_s0  <= bank_derive_depth;
      ycbcr_s0  <= bank_derive_ycbcr;
      crc_en_s0 <= bank_derive_crc_en;
    end
  end

  // WIDTH TIMES RATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      multiplicand_q <= '0;
      multiplier_q <= '0;
      product_q <= '0;
    end else if (bank_derive_start) begin
      multiplicand_q <= PRODUCT_W'(bank_derive_width);
      multiplier_q <= bank_derive_bpp_x16;
      product_q <= '0;
    end else if (running_q) begin
      multiplicand_q <= multiplicand_q << 1;
      multiplier_q   <= multiplier_q >> 1;
      if (multiplier_q[0]) begin
        product_q <= product_q + multiplicand_q;
      end
    end
  end

  // GROUPS PER LINE
  assign third_product = THIRD_W'((THIRD_W'(width_s0) + THIRD_W'(2)) * THIRD_W'(THIRD_MUL));

  // W + 3 - 3G is 1 to 3, so two bits of each operand are enough.
  assign last_group_pixels = width_s0[1:0] + 2'd3 - groups_s1[1:0] - {groups_s1[0], 1'b0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      groups_s1 <= '0;
      last_group_pixels_s2 <= '0;
    end else if (running_q) begin
      groups_s1 <= GROUP_IDX_W'(third_product >> THIRD_SHIFT);
      last_group_pixels_s2 <= last_group_pixels;
    end
  end

  // FORMAT VALUES
  always_comb begin
    worst_group_comb = GROUP_BITS_W'(7);
    for (int k = 0; k < NUM_COMP; k++) begin
      comp_bits_comb[k] = comp_bits(depth_s0, ycbcr_s0, k);
      lmax_comb[k] = elem_len_max(comp_bits_comb[k], k == 0);
      element_max = GROUP_BITS_W'(5) * (GROUP_BITS_W'(comp_bits_comb[k]) + 1'b1) + 1'b1;
      worst_group_comb = worst_group_comb + element_max;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp_bits_s1 <= '0;
      lmax_s1 <= '0;
      worst_group_s1 <= '0;
      qp_max_s1 <= '0;
      flush_bound_s2 <= '0;
    end else if (running_q) begin
      comp_bits_s1 <= comp_bits_comb;
      lmax_s1 <= lmax_comb;
      worst_group_s1 <= worst_group_comb;
      qp_max_s1 <= QP_W'({comp_bits_comb[0], 1'b0} - 5'd1);
      flush_bound_s2 <= 10'(lmax_s1[0]) + 10'(lmax_s1[1]) + 10'(lmax_s1[2]) + FLUSH_WORDS +
          (crc_en_s0 ? FLUSH_CRC : 10'd0);
    end
  end

  // OUTPUTS
  assign derive_bank_done = done_q;
  assign derive_bank_groups = groups_s1;
  assign derive_bank_last_group_pixels = last_group_pixels_s2;
  assign derive_bank_width_bpp = product_q;
  assign derive_bank_comp_bits = comp_bits_s1;
  assign derive_bank_lmax = lmax_s1;
  assign derive_bank_worst_group = worst_group_s1;
  assign derive_bank_flush_bound = flush_bound_s2;
  assign derive_bank_qp_max = qp_max_s1;

endmodule
