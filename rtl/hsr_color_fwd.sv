// Forward colour transform, YCoCg-R for RGB and pass-through for YCbCr, in two stages.
module hsr_color_fwd
  import hsr_pkg::*;
(
    input  logic         clk,
    input  logic         en,     // advance both stages
    input  hsr_depth_e   depth,
    input  logic         ycbcr,
    input  hsr_bus_pix_t pix,
    output hsr_cpix_t    cpix    // two enabled cycles after pix
);

  localparam int unsigned DIFF_W = CHROMA_W + 1;

  typedef logic signed [DIFF_W-1:0] diff_t;

  // STAGE 1: Co and t
  logic  [FIELD_W-1:0] sample_mask;
  logic  [FIELD_W-1:0] red;
  logic  [FIELD_W-1:0] green;
  logic  [FIELD_W-1:0] blue;
  diff_t               co;
  diff_t               t;

  always_comb begin
    case (depth)
      DEPTH_8:  sample_mask = FIELD_W'(12'h0ff);
      DEPTH_10: sample_mask = FIELD_W'(12'h3ff);
      default:  sample_mask = FIELD_W'(12'hfff);
    endcase
    red   = pix.f0 & sample_mask;
    green = pix.f1 & sample_mask;
    blue  = pix.f2 & sample_mask;
    co    = diff_t'(red) - diff_t'(blue);
    t     = diff_t'(blue) + (co >>> 1);
  end

  hsr_depth_e               depth_s1;
  logic                     ycbcr_s1;
  logic       [FIELD_W-1:0] c0_s1;  // Y or R
  logic       [FIELD_W-1:0] c1_s1;  // Cb or G
  logic       [FIELD_W-1:0] c2_s1;  // Cr or B
  /* verilator lint_off UNUSEDSIGNAL */
  diff_t                    co_s1;  // |Co| < 2^12, the top bit is a sign copy
  diff_t                    t_s1;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (en) begin
      depth_s1 <= depth;
      ycbcr_s1 <= ycbcr;
      c0_s1    <= red;
      c1_s1    <= green;
      c2_s1    <= blue;
      co_s1    <= co;
      t_s1     <= t;
    end
  end

  // STAGE 2: Cg and Y, chroma offset
  diff_t                    cg;
  /* verilator lint_off UNUSEDSIGNAL */
  diff_t                    luma;  // within [0, 2^bd)
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [CHROMA_W-1:0] chroma_offset;
  hsr_cpix_t                cpix_d;

  always_comb begin
    cg   = diff_t'(c1_s1) - t_s1;
    luma = t_s1 + (cg >>> 1);
    case (depth_s1)
      DEPTH_8:  chroma_offset = CHROMA_W'(1 << 8);
      DEPTH_10: chroma_offset = CHROMA_W'(1 << 10);
      default:  chroma_offset = CHROMA_W'(1 << 12);
    endcase
    if (ycbcr_s1) begin
      cpix_d.c0 = LUMA_W'(c0_s1);
      cpix_d.c1 = CHROMA_W'(c1_s1);
      cpix_d.c2 = CHROMA_W'(c2_s1);
    end else begin
      cpix_d.c0 = LUMA_W'(luma);
      cpix_d.c1 = CHROMA_W'(co_s1) + chroma_offset;
      cpix_d.c2 = CHROMA_W'(cg) + chroma_offset;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      cpix <= cpix_d;
    end
  end

endmodule
