// Records passed between the stages of the encoder coding core.
package hsr_enc_core_pkg;
  import hsr_pkg::*;

  localparam int unsigned COMP_BITS_W = 4;
  localparam int unsigned PIXEL_CNT_W = 2;
  localparam int unsigned SAMPLE_W = CHROMA_W;

  // Source group from the lookahead, padding included.
  typedef struct packed {
    hsr_cpix_t [GROUP_PIXELS-1:0] pix;
    logic [PIXEL_CNT_W-1:0] pixels;  // real pixels, 1 to 3
    logic flat;  // flatness against the last pixel of the previous group
    logic line_first;
    logic line_last;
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
    hsr_cpix_t [GROUP_PIXELS-1:0]             ich_pix;
    logic [GROUP_PIXELS-1:0][ICH_INDEX_W-1:0] ich_index;
  } enc_group_t;

endpackage
