// Records passed between the stages of the encoder coding core.
package hsr_enc_core_pkg;
  import hsr_pkg::*;

  localparam int unsigned COMP_BITS_W = 4;
  localparam int unsigned PIXEL_CNT_W = 2;
  localparam int unsigned SAMPLE_W = CHROMA_W;
  localparam int unsigned BP_HIST = BP_OFFSET_MAX;  // src(3n - 1) .. src(3n - 9)
  localparam int unsigned SAD_W = 16;  // nine differences of up to 13 bits

  // Source group from the lookahead, padding included.
  typedef struct packed {
    hsr_cpix_t [GROUP_PIXELS-1:0] pix;
    hsr_cpix_t [GROUP_PIXELS-1:0] above;  // prev(x), prev(W - 1) past the line end
    hsr_cpix_t above_left;  // prev(3n - 1), prev(0) in group 0
    logic [NUM_COMP-1:0][GROUP_PIXELS-1:0][RES_W-1:0] dpcm_error;  // estimate, before quantization
    logic [NUM_COMP-1:0][GROUP_PIXELS-1:0][RES_W-1:0] bp_error;
    logic [BP_OFFSET_W-1:0] bp_offset;
    logic [PIXEL_CNT_W-1:0] pixels;  // real pixels, 1 to 3
    logic flat;  // flatness against the last pixel of the previous group
    logic line_first;
    logic line_last;
    logic row_first;  // line 0 of a slice row
    logic row_early;  // one of the first three groups of a slice row
    logic frame_first;
    logic parity;
  } enc_src_group_t;

  // Group as decided, for the loop and the size stage.
  typedef struct packed {
    enc_src_group_t                           src;
    hsr_mode_e                                mode;
    logic [QP_W-1:0]                          qp;
    logic [NUM_COMP-1:0][SHIFT_W-1:0]         shift;
    logic [NUM_COMP-1:0][COMP_BITS_W-1:0]     bits;
    logic                                     flat_next;
    logic                                     row_first;
    logic [BP_OFFSET_W-1:0]                   bp_offset;
    logic [GROUP_PIXELS-1:0][ICH_INDEX_W-1:0] ich_index;  // set by the loop from the pick
  } enc_group_t;

  function automatic logic [SAMPLE_W-1:0] cpix_comp(input hsr_cpix_t pix, input int unsigned k);
    case (k)
      0: return SAMPLE_W'(pix.c0);
      1: return pix.c1;
      default: return pix.c2;
    endcase
  endfunction

  // Parallel-prefix adder in plain gates, for sums that synthesis would otherwise ripple or share.
  localparam int unsigned FAST_W = 16;

  function automatic logic [FAST_W-1:0] fast_add(input logic [FAST_W-1:0] a,
                                                 input logic [FAST_W-1:0] b, input logic carry_in);
    logic [FAST_W-1:0] generate_bits;
    logic [FAST_W-1:0] propagate_bits;
    logic [FAST_W-1:0] group_generate;
    logic [FAST_W-1:0] group_propagate;
    generate_bits = a & b;
    propagate_bits = a ^ b;
    group_generate = generate_bits;
    group_propagate = propagate_bits;
    group_generate[0] = generate_bits[0] | (propagate_bits[0] & carry_in);
    for (int span = 1; span < FAST_W; span = span * 2) begin
      for (int i = FAST_W - 1; i >= span; i--) begin
        group_generate[i]  = group_generate[i] | (group_propagate[i] & group_generate[i-span]);
        group_propagate[i] = group_propagate[i] & group_propagate[i-span];
      end
    end
    return propagate_bits ^ {group_generate[FAST_W-2:0], carry_in};
  endfunction

endpackage
