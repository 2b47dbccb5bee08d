// Inverse YCoCg-R with the RGB clamp, or YCbCr pass-through, in two stages.
module hsr_color_inv
  import hsr_pkg::*;
#(
    parameter int unsigned SIDE_W = 1  // side-band bits delayed with the pixel
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  hsr_depth_e                depth,      // stable while pixels are in flight
    input  logic                      ycbcr,
    input  logic                      in_valid,
    input  hsr_cpix_t                 in_pix,
    input  logic         [SIDE_W-1:0] in_side,
    output logic                      out_valid,
    output hsr_bus_pix_t              out_pix,
    output logic         [SIDE_W-1:0] out_side
);

  localparam int unsigned SUM_W = 16;  // signed, holds every intermediate value

  typedef logic signed [SUM_W-1:0] sum_t;

  // DEPTH CONSTANTS
  sum_t half;  // 2^(bd-1)
  sum_t full;  // 2^bd
  sum_t sample_max;

  always_comb begin
    case (depth)
      DEPTH_10: half = sum_t'(512);
      DEPTH_12: half = sum_t'(2048);
      default:  half = sum_t'(128);
    endcase
    full = half <<< 1;
    sample_max = full - sum_t'(1);
  end

  // STAGE 1: t AND THE OFFSETS
  // The inverse is rewritten around t so that G, B and R are each one add away:
  // G = t + c2 - 2^bd, B = t - (c1 >> 1) + 2^(bd-1), R = t + ceil(c1 / 2) - 2^(bd-1).
  sum_t t_s1;
  sum_t green_ofs_s1;
  sum_t blue_ofs_s1;
  sum_t red_ofs_s1;
  hsr_cpix_t pix_s1;
  logic valid_s1;
  logic [SIDE_W-1:0] side_s1;

  sum_t c0_in;
  sum_t c1_in;
  sum_t c2_in;

  assign c0_in = sum_t'(in_pix.c0);
  assign c1_in = sum_t'(in_pix.c1);
  assign c2_in = sum_t'(in_pix.c2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      t_s1 <= c0_in - (c2_in >>> 1) + half;
      green_ofs_s1 <= c2_in - full;
      blue_ofs_s1 <= half - (c1_in >>> 1);
      red_ofs_s1 <= ((c1_in + sum_t'(1)) >>> 1) - half;
      pix_s1 <= in_pix;
      side_s1 <= in_side;
    end
  end

  // STAGE 2: SUMS AND CLAMP
  function automatic logic [FIELD_W-1:0] clamp_sample(input sum_t value, input sum_t limit);
    if (value < 0) begin
      return '0;
    end else if (value > limit) begin
      return FIELD_W'(limit);
    end
    return FIELD_W'(value);
  endfunction

  hsr_bus_pix_t rgb_s1;
  hsr_bus_pix_t pass_s1;

  always_comb begin
    rgb_s1.f0  = clamp_sample(t_s1 + red_ofs_s1, sample_max);
    rgb_s1.f1  = clamp_sample(t_s1 + green_ofs_s1, sample_max);
    rgb_s1.f2  = clamp_sample(t_s1 + blue_ofs_s1, sample_max);
    pass_s1.f0 = pix_s1.c0;
    pass_s1.f1 = pix_s1.c1[FIELD_W-1:0];
    pass_s1.f2 = pix_s1.c2[FIELD_W-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      out_pix  <= ycbcr ? pass_s1 : rgb_s1;
      out_side <= side_s1;
    end
  end

endmodule
