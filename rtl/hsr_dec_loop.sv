// Decoder reconstruction loop: prediction select, add and clamp in one cycle per pixel.
module hsr_dec_loop
  import hsr_pkg::*;
#(
    parameter int unsigned SIDE_W = 1,
    parameter int unsigned COMP_W = CHROMA_W,
    parameter int unsigned DQ_W = 17,  // signed dequantized residual
    parameter int unsigned FAR_W = 4,
    parameter int unsigned FAR_MAX = BP_OFFSET_MAX - 1
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 flush,          // drops the pixel in the loop
    input  logic      [NUM_COMP-1:0][COMP_W-1:0] comp_max,       // max_k, stable in a line
    // prepared pixel, registered
    input  logic                                 in_valid,
    input  logic                                 in_use_map,     // MAP(a, b, c)
    input  logic                                 in_use_fixed,   // precomputed (x = 0)
    input  logic                                 in_use_far,     // BP, rec(x - 1 - far)
    input  logic                                 in_use_ich,     // history entry
    input  logic      [NUM_COMP-1:0][  DQ_W-1:0] in_dq,
    input  logic      [NUM_COMP-1:0][    DQ_W:0] in_bc_dq,       // b - c + dq
    input  logic      [NUM_COMP-1:0][COMP_W-1:0] in_above,       // b
    input  logic      [NUM_COMP-1:0][COMP_W-1:0] in_above_left,  // c
    input  logic      [NUM_COMP-1:0][COMP_W-1:0] in_above_rec,   // clamp(b + dq)
    input  logic      [NUM_COMP-1:0][COMP_W-1:0] in_fixed_rec,
    input  logic      [NUM_COMP-1:0]             in_c_ge_b,
    input  logic      [NUM_COMP-1:0]             in_c_le_b,
    input  logic      [   FAR_W-1:0]             in_far,         // 1 to FAR_MAX
    input  hsr_cpix_t                            in_ich_pix,
    input  logic      [  SIDE_W-1:0]             in_side,
    // reconstructed pixel, registered
    output logic                                 out_valid,
    output hsr_cpix_t                            out_pix,
    output logic      [  SIDE_W-1:0]             out_side
);

  localparam int unsigned SUM_W = DQ_W + 2;

  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic logic [COMP_W-1:0] clamp_sum(input sum_t value,
                                                  input logic [COMP_W-1:0] limit);
    if (value < 0) begin
      return '0;
    end else if (value > sum_t'({1'b0, limit})) begin
      return limit;
    end
    return COMP_W'(value);
  endfunction

  // RECONSTRUCTED HISTORY
  // rec_q is rec(x - 1) and rec_far[j] is rec(x - 1 - j), advanced per pixel only.
  logic [NUM_COMP-1:0][COMP_W-1:0] rec_q;
  logic [FAR_MAX:1][NUM_COMP-1:0][COMP_W-1:0] rec_far;
  logic [NUM_COMP-1:0][COMP_W-1:0] rec_next;
  logic [NUM_COMP-1:0][COMP_W-1:0] ich_comp;
  logic [NUM_COMP-1:0][COMP_W-1:0] far_comp;

  assign ich_comp[0] = COMP_W'(in_ich_pix.c0);
  assign ich_comp[1] = in_ich_pix.c1;
  assign ich_comp[2] = in_ich_pix.c2;

  always_comb begin
    far_comp = rec_far[1];
    for (int unsigned j = 2; j <= FAR_MAX; j++) begin
      if (in_far == FAR_W'(j)) begin
        far_comp = rec_far[j];
      end
    end
  end

  // CANDIDATES AND LATE SELECT
  // Every outcome of MAP is added and clamped in parallel, and the compares
  // against the left neighbour only steer the final mux.
  always_comb begin
    for (int unsigned k = 0; k < NUM_COMP; k++) begin
      logic [COMP_W-1:0] left_rec;
      logic [COMP_W-1:0] blend_rec;
      logic [COMP_W-1:0] far_rec;
      logic [COMP_W-1:0] map_rec;
      logic c_ge_a;
      logic c_le_a;
      logic a_le_b;

      left_rec = clamp_sum(sum_t'(rec_q[k]) + sum_t'(signed'(in_dq[k])), comp_max[k]);
      blend_rec = clamp_sum(sum_t'(rec_q[k]) + sum_t'(signed'(in_bc_dq[k])), comp_max[k]);
      // Written as ~(~a - b), which equals a + b, so that synthesis keeps this add apart from
      // the one of left_rec instead of sharing it behind in_use_far.
      far_rec = clamp_sum(~(~sum_t'(far_comp[k]) - sum_t'(signed'(in_dq[k]))), comp_max[k]);

      c_ge_a = in_above_left[k] >= rec_q[k];
      c_le_a = in_above_left[k] <= rec_q[k];
      a_le_b = rec_q[k] <= in_above[k];
      if (c_ge_a && in_c_ge_b[k]) begin
        map_rec = a_le_b ? left_rec : in_above_rec[k];
      end else if (c_le_a && in_c_le_b[k]) begin
        map_rec = a_le_b ? in_above_rec[k] : left_rec;
      end else begin
        map_rec = blend_rec;
      end

      if (in_use_ich) begin
        rec_next[k] = ich_comp[k];
      end else if (in_use_fixed) begin
        rec_next[k] = in_fixed_rec[k];
      end else if (in_use_far) begin
        rec_next[k] = far_rec;
      end else if (in_use_map) begin
        rec_next[k] = map_rec;
      end else begin
        rec_next[k] = left_rec;
      end
    end
  end

  // REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      rec_q <= rec_next;
      rec_far[1] <= rec_q;
      for (int unsigned j = 2; j <= FAR_MAX; j++) begin
        rec_far[j] <= rec_far[j-1];
      end
      out_side <= in_side;
    end
  end

  assign out_pix.c0 = rec_q[0][LUMA_W-1:0];
  assign out_pix.c1 = rec_q[1];
  assign out_pix.c2 = rec_q[2];

endmodule
