// Types, widths and bitstream arithmetic shared by the encoder and decoder.
package hsr_pkg;

  // BUS AND SAMPLE WIDTHS
  localparam int unsigned PIXEL_W = 36;  // bus pixel, three 12-bit fields
  localparam int unsigned FIELD_W = 12;
  localparam int unsigned LUMA_W = 12;  // coded component 0
  localparam int unsigned CHROMA_W = 13;  // coded components 1 and 2
  localparam int unsigned CPIX_W = LUMA_W + 2 * CHROMA_W;  // 38
  localparam int unsigned NUM_COMP = 3;
  localparam int unsigned GROUP_PIXELS = 3;
  localparam int unsigned CHUNK_BUS_W = 256;
  localparam int unsigned CHUNK_KEEP_W = CHUNK_BUS_W / 8;

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // BITSTREAM CONSTANTS
  localparam int unsigned MUX_WORD_W = 48;
  localparam int unsigned NUM_SUBSTREAMS = 3;
  localparam int unsigned SSM_DELAY = 120;  // groups
  localparam int unsigned COARSE_COST = 18;
  localparam int unsigned ICH_ENTRIES = 32;
  localparam int unsigned ICH_INDEX_W = 5;
  localparam int unsigned BP_OFFSET_W = 4;
  localparam int unsigned BP_OFFSET_MAX = 9;
  localparam int unsigned MIN_SLICE_WIDTH = 288;
  localparam int unsigned STUFF_MAX = 54;  // largest drain of one group
  localparam int unsigned RAMP_GROUPS = 32;
  localparam int unsigned RC_REGIONS = 16;
  localparam int unsigned PQ_LEVELS = 8;

  // CHUNK CRC
  // CRC-32C in its reflected form: the register shifts right and takes the beat's bits from
  // tdata[0] up, which is byte lane 0 first and each byte least significant bit first.
  localparam int unsigned CRC_W = 32;
  localparam logic [CRC_W-1:0] CRC_POLY_REFLECTED = 32'h82F6_3B78;

  // ARITHMETIC WIDTHS
  localparam int unsigned QP_W = 5;  // QP_MAX is 23 at 12 bits
  localparam int unsigned SHIFT_W = 4;  // q_k, 0 to 12
  localparam int unsigned SIZE_W = 4;  // residual size, 0 to 14
  localparam int unsigned RES_W = 15;  // signed quantized residual
  localparam int unsigned PREFIX_MAX = 29;  // 2 x 14 + 1
  localparam int unsigned ELEM_LEN_W = 7;  // element length, up to 73
  localparam int unsigned GROUP_BITS_W = 9;  // bits of one group, up to 215
  localparam int unsigned STUFF_W = 6;
  localparam int unsigned FULL_W = 16;  // fullness and model size, up to 32767
  localparam int unsigned LINE_BITS_W = 16;  // B(L), up to 23040
  localparam int unsigned GROUP_IDX_W = 9;  // up to 427 groups
  localparam int unsigned WIDTH_W = 11;  // slice width, up to 1280
  localparam int unsigned HEIGHT_W = 13;
  localparam int unsigned BPP_W = 9;  // bpp_x16, 128 to 288
  localparam int unsigned SLICE_CNT_W = 4;
  localparam int unsigned THR_W = 12;  // flatness and PQ thresholds
  localparam int unsigned ACT_TH_W = 10;

  localparam int unsigned BPP_X16_MIN = 128;
  localparam int unsigned BPP_X16_MAX = 288;

  // MODES AND FORMATS
  typedef enum logic [1:0] {
    MODE_DPCM   = 2'd0,
    MODE_BP     = 2'd1,
    MODE_ICH    = 2'd2,
    MODE_COARSE = 2'd3
  } hsr_mode_e;

  typedef enum logic [1:0] {
    DEPTH_8  = 2'd0,
    DEPTH_10 = 2'd1,
    DEPTH_12 = 2'd2
  } hsr_depth_e;

  // PIXELS
  typedef struct packed {
    logic [CHROMA_W-1:0] c2;
    logic [CHROMA_W-1:0] c1;
    logic [LUMA_W-1:0]   c0;
  } hsr_cpix_t;

  typedef struct packed {
    logic [FIELD_W-1:0] f2;
    logic [FIELD_W-1:0] f1;
    logic [FIELD_W-1:0] f0;
  } hsr_bus_pix_t;

  // CONFIGURATION BANK
  // Register fields as software writes them, plus values derived at bank load.
  typedef struct packed {
    // format and geometry
    hsr_depth_e                                depth;
    logic                                      ycbcr;
    logic                                      pq_en;
    logic                                      bp_en;
    logic                                      ich_en;
    logic                                      crc_en;
    logic [SLICE_CNT_W-1:0]                    slices;
    logic [WIDTH_W-1:0]                        slice_width;
    logic [HEIGHT_W-1:0]                       slice_height;
    logic [HEIGHT_W-1:0]                       frame_height;
    logic [BPP_W-1:0]                          bpp_x16;
    // rate model
    logic [FULL_W-1:0]                         model_size;
    logic [FULL_W-1:0]                         init_offset;
    logic [QP_W-1:0]                           qp_base;
    logic [3:0]                                flat_delta;
    logic [3:0]                                act_delta;
    logic [ACT_TH_W-1:0]                       act_th;
    logic [1:0]                                ich_shift;
    logic [THR_W-1:0]                          flat_th;
    logic [7:0]                                ramp_step;
    logic [FULL_W-1:0]                         start_extra;
    logic [FULL_W-1:0]                         start_bits;         // 0: start rule from M, I, f
    logic [RC_REGIONS-2:0][FULL_W-1:0]         rc_th;
    logic [RC_REGIONS-1:0][5:0]                rc_ofs;             // signed
    logic [PQ_LEVELS-1:0][THR_W-1:0]           pq_thr;
    // derived at bank load
    logic [GROUP_IDX_W-1:0]                    groups;             // G = ceil(W / 3)
    logic [1:0]                                last_group_pixels;  // 1 to 3
    logic [WIDTH_W+BPP_W-1:0]                  width_bpp;          // W x bpp_x16
    logic [NUM_COMP-1:0][3:0]                  comp_bits;          // b_k
    logic [NUM_SUBSTREAMS-1:0][ELEM_LEN_W-1:0] lmax;
    logic [GROUP_BITS_W-1:0]                   worst_group;        // X
    logic [9:0]                                flush_bound;        // f
    logic [QP_W-1:0]                           qp_max;
  } hsr_cfg_t;

  // GROUP RECORD
  // One coded group, from the encoder's loop to its substream coders, and from
  // the decoder's front to its back end.
  typedef struct packed {
    hsr_mode_e mode;
    logic flat_next;  // flag sent in the header
    logic [BP_OFFSET_W-1:0] bp_offset;  // 1 to 9
    logic [QP_W-1:0] qp;
    logic [NUM_COMP-1:0][SHIFT_W-1:0] shift;  // q_k
    logic [NUM_COMP-1:0][SIZE_W-1:0] size;  // s_k
    logic [NUM_COMP-1:0][SIZE_W-1:0] pred_size;  // ps_k
    logic [NUM_COMP-1:0][GROUP_PIXELS-1:0][RES_W-1:0] residual;  // [k][pixel], signed
    logic [GROUP_PIXELS-1:0][ICH_INDEX_W-1:0] ich_index;
    logic [NUM_SUBSTREAMS-1:0][STUFF_W-1:0] stuff;  // stuffing share
    logic [NUM_SUBSTREAMS-1:0][ELEM_LEN_W-1:0] elem_len;  // with stuffing
    logic line_first;  // group 0 of a line
    logic line_last;  // group G-1 of a line
    logic row_first;  // line 0 of a slice row
    logic frame_first;  // first group of a frame
    logic parity;  // configuration bank of the frame
    logic error;  // decoder: slice in error, output fill
  } hsr_group_t;

  // SLICE PIXEL STREAM
  // One source pixel on its way from the splitter to a slice engine.
  typedef struct packed {
    hsr_bus_pix_t pix;
    logic         frame_first;  // first pixel of the frame in this slice
    logic         line_first;   // first pixel of a slice line
    logic         line_last;    // last pixel of a slice line
    logic         parity;       // configuration bank of the frame
  } hsr_in_pix_t;

  // BITSTREAM ARITHMETIC
  // Width of coded component k for a depth and format.
  function automatic logic [3:0] comp_bits(input hsr_depth_e depth, input logic ycbcr,
                                           input int unsigned k);
    logic [3:0] bd;
    bd = (depth == DEPTH_12) ? 4'd12 : (depth == DEPTH_10) ? 4'd10 : 4'd8;
    return (k == 0 || ycbcr) ? bd : bd + 4'd1;
  endfunction

  // Quantization shift q_k of component k at a QP.
  function automatic logic [SHIFT_W-1:0] qp_shift(input logic [QP_W-1:0] qp, input logic [3:0] bits,
                                                  input int unsigned k);
    logic [SHIFT_W-1:0] raw;
    raw = (k == 0) ? SHIFT_W'(qp >> 1) : SHIFT_W'((qp + 1'b1) >> 1);
    return (raw > bits - 4'd1) ? bits - 4'd1 : raw;
  endfunction

  // Largest residual size smax_k(q).
  function automatic logic [SIZE_W-1:0] size_max(input logic [3:0] bits,
                                                 input logic [SHIFT_W-1:0] shift);
    return (shift == 0) ? bits + 4'd1 : bits - shift + 4'd2;
  endfunction

  // Prefix length z + 1 for a size and a predicted size.
  function automatic logic [ELEM_LEN_W-1:0] prefix_len(input logic [SIZE_W-1:0] size,
                                                       input logic [SIZE_W-1:0] pred_size);
    logic [ELEM_LEN_W-1:0] size_w;
    logic [ELEM_LEN_W-1:0] pred_w;
    size_w = ELEM_LEN_W'(size);
    pred_w = ELEM_LEN_W'(pred_size);
    return (size >= pred_size) ? ((size_w - pred_w) << 1) + 1'b1 : (pred_w - size_w) << 1;
  endfunction

  // Longest element of a substream for a component width.
  function automatic logic [ELEM_LEN_W-1:0] elem_len_max(input logic [3:0] bits,
                                                         input logic header);
    int unsigned len;
    len = 5 * (32'(bits) + 1) + 1 + (header ? 7 : 0);
    return ELEM_LEN_W'((len > STUFF_MAX) ? len : STUFF_MAX);
  endfunction

  // STUFFING SHARE
  // The stuffing u meets each bound as two one-hot halves (u[5:3] and u[2:0]), so that no carry
  // runs behind it. floor(u / 3) <= b holds exactly for u <= 3b + 2, and u - 2 floor(u / 3) <= b
  // exactly for u <= 3b - 2 or u = 3b.

  // u <= bound, or u = bound with equal_only
  function automatic logic stuff_total_at_most(input logic [7:0] high, input logic [7:0] low,
                                               input logic signed [15:0] bound,
                                               input logic equal_only);
    logic [7:0] high_below;
    logic [7:0] high_equal;
    logic [7:0] low_match;
    if (bound < 0) begin
      return 1'b0;
    end else if (!equal_only && (bound >= 63)) begin
      return 1'b1;
    end else if (bound > 63) begin
      return 1'b0;
    end
    for (int unsigned part = 0; part < 8; part++) begin
      high_below[part] = !equal_only && (part < 32'(bound[5:3]));
      high_equal[part] = (part == 32'(bound[5:3]));
      low_match[part]  = equal_only ? (part == 32'(bound[2:0])) : (part <= 32'(bound[2:0]));
    end
    return (|(high & high_below)) || ((|(high & high_equal)) && (|(low & low_match)));
  endfunction

  // share s <= b of substream 0 (first) or of the others, given three_bound = 3b
  function automatic logic stuff_share_within(input logic [7:0] high, input logic [7:0] low,
                                              input logic signed [15:0] three_bound,
                                              input logic first);
    if (first) begin
      return stuff_total_at_most(high, low, three_bound - 16'sd2, 1'b0) ||
          stuff_total_at_most(high, low, three_bound, 1'b1);
    end else begin
      return stuff_total_at_most(high, low, three_bound + 16'sd2, 1'b0);
    end
  endfunction

endpackage
