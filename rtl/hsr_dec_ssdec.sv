// Substream decoder: header, prefix and element length of one group in one substream.
module hsr_dec_ssdec
  import hsr_pkg::*;
#(
    parameter bit          HEADER = 1'b0,  // substream 0 carries the group header
    parameter int unsigned HEAD_W = 40
) (
    input logic [HEAD_W-1:0] head,  // next bits of the substream, first at the top
    input logic coarse,  // group is forced coarse
    input hsr_mode_e mode_in,  // mode from substream 0 (HEADER = 0)
    input logic [SIZE_W-1:0] pred_size,
    input logic [SIZE_W-1:0] size_limit,  // smax at the group's shift
    output hsr_mode_e mode,
    output logic flat_next,
    output logic [BP_OFFSET_W-1:0] bp_field,  // offset minus one
    output logic [2:0] header_len,
    output logic [4:0] prefix_ones,  // z
    output logic [SIZE_W-1:0] size,
    output logic [ELEM_LEN_W-1:0] content_len,  // element without stuffing
    output logic error
);

  localparam int unsigned PREFIX_WIN = PREFIX_MAX + 1;  // a 30th one is always an error
  localparam int unsigned DPCM_HEADER = 2;
  localparam int unsigned BP_HEADER = 7;
  localparam int unsigned ICH_HEADER = 3;
  localparam int unsigned COARSE_LEN = 6;

  typedef logic [PREFIX_WIN:0][ELEM_LEN_W-1:0] len_table_t;
  // The delta table covers every value of the 5-bit count, so its read stays inside it.
  typedef logic [31:0][5:0] delta_table_t;

  // z + 3 delta(z) by prefix count, so that the element length is one add after the count
  function automatic len_table_t prefix_len_table();
    for (int z = 0; z <= PREFIX_WIN; z++) begin
      if (z[0]) begin
        prefix_len_table[z] = ELEM_LEN_W'(z - 3 * ((z + 1) >> 1));
      end else begin
        prefix_len_table[z] = ELEM_LEN_W'(z + 3 * (z >> 1));
      end
    end
  endfunction

  // An odd count is a negative difference.
  function automatic delta_table_t prefix_delta_table();
    prefix_delta_table = '0;
    for (int z = 0; z <= PREFIX_WIN; z++) begin
      prefix_delta_table[z] = z[0] ? 6'(-((z + 1) >> 1)) : 6'(z >> 1);
    end
  endfunction

  localparam len_table_t PREFIX_LEN = prefix_len_table();
  localparam delta_table_t PREFIX_DELTA = prefix_delta_table();

  typedef struct packed {
    logic [4:0]            ones;
    logic [ELEM_LEN_W-1:0] len;   // z + 3 delta(z)
  } prefix_t;

  prefix_t                      prefix_dpcm;
  prefix_t                      prefix_bp;
  logic        [           4:0] ones;
  logic signed [           5:0] delta;
  logic signed [           5:0] size_signed;
  logic                         size_bad;
  logic                         coarse_bad;
  logic        [ELEM_LEN_W-1:0] len_base;  // 1 + 3 pred_size
  logic        [ELEM_LEN_W-1:0] len_dpcm;
  logic        [ELEM_LEN_W-1:0] len_bp;

  // The first zero is found by a prefix AND and encoded as an OR of constants, so neither the
  // count nor its length term waits on a chain of increments.
  function automatic prefix_t prefix_decode(input logic [PREFIX_WIN-1:0] bits);
    logic [PREFIX_WIN-1:0] first_zero;
    prefix_t result;
    for (int i = 0; i < PREFIX_WIN; i++) begin
      first_zero[i] = !bits[i] && (&(bits | PREFIX_WIN'((64'(1) << (i + 1)) - 1)));
    end
    if (&bits) begin
      result = '{ones: 5'(PREFIX_WIN), len: PREFIX_LEN[PREFIX_WIN]};
    end else begin
      result = '0;
    end
    for (int i = 0; i < PREFIX_WIN; i++) begin
      if (first_zero[i]) begin
        result.ones = result.ones | 5'(PREFIX_WIN - 1 - i);
        result.len  = result.len | PREFIX_LEN[PREFIX_WIN-1-i];
      end
    end
    return result;
  endfunction

  // HEADER
  always_comb begin
    mode       = mode_in;
    flat_next  = 1'b0;
    bp_field   = '0;
    header_len = '0;
    if (HEADER) begin
      if (coarse) begin
        mode = MODE_COARSE;
      end else if (!head[HEAD_W-1]) begin
        mode       = MODE_DPCM;
        flat_next  = head[HEAD_W-2];
        header_len = 3'(DPCM_HEADER);
      end else if (!head[HEAD_W-2]) begin
        mode       = MODE_BP;
        bp_field   = head[HEAD_W-3-:BP_OFFSET_W];
        flat_next  = head[HEAD_W-7];
        header_len = 3'(BP_HEADER);
      end else begin
        mode       = MODE_ICH;
        flat_next  = head[HEAD_W-3];
        header_len = 3'(ICH_HEADER);
      end
    end
  end

  // PREFIX
  // Both header lengths are decoded in parallel and selected late.
  assign prefix_dpcm = prefix_decode(head[HEAD_W-1-(HEADER?DPCM_HEADER : 0)-:PREFIX_WIN]);
  assign prefix_bp = HEADER ? prefix_decode(head[HEAD_W-1-BP_HEADER-:PREFIX_WIN]) : prefix_dpcm;
  assign ones = (mode == MODE_BP) ? prefix_bp.ones : prefix_dpcm.ones;

  assign delta = signed'(PREFIX_DELTA[ones]);
  assign size_signed = signed'(6'(pred_size)) + delta;
  assign size_bad = (ones == 5'(PREFIX_WIN)) || (size_signed < 0) ||
      (size_signed > signed'(6'(size_limit)));

  assign len_base = ELEM_LEN_W'(1) + ELEM_LEN_W'(pred_size) * ELEM_LEN_W'(3);
  assign len_dpcm = len_base + ELEM_LEN_W'(HEADER ? DPCM_HEADER : 0) + prefix_dpcm.len;
  assign len_bp = len_base + ELEM_LEN_W'(BP_HEADER) + prefix_bp.len;

  assign coarse_bad = (head[HEAD_W-1-:2] == 2'b10) || (head[HEAD_W-3-:2] == 2'b10) ||
      (head[HEAD_W-5-:2] == 2'b10);

  // ELEMENT
  always_comb begin
    prefix_ones = '0;
    size        = '0;
    error       = 1'b0;
    case (mode)
      MODE_DPCM, MODE_BP: begin
        prefix_ones = ones;
        size = SIZE_W'(size_signed);
        content_len = (HEADER && mode == MODE_BP) ? len_bp : len_dpcm;
        error = size_bad || (HEADER && mode == MODE_BP && bp_field >= BP_OFFSET_W'(BP_OFFSET_MAX));
      end
      MODE_ICH: begin
        content_len = ELEM_LEN_W'(header_len) + ELEM_LEN_W'(ICH_INDEX_W);
      end
      default: begin
        size        = SIZE_W'(2);
        content_len = ELEM_LEN_W'(COARSE_LEN);
        error       = coarse_bad;
      end
    endcase
  end

endmodule
