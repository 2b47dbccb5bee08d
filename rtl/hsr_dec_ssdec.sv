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

  logic        [4:0] ones_dpcm;
  logic        [4:0] ones_bp;
  logic        [4:0] ones;
  logic signed [5:0] delta;
  logic signed [5:0] size_signed;
  logic              size_bad;
  logic              coarse_bad;

  function automatic logic [4:0] leading_ones(input logic [PREFIX_WIN-1:0] bits);
    logic [4:0] count;
    logic       stop;
    count = '0;
    stop  = 1'b0;
    for (int i = PREFIX_WIN - 1; i >= 0; i--) begin
      if (!stop && bits[i]) begin
        count = count + 1'b1;
      end else begin
        stop = 1'b1;
      end
    end
    return count;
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
  // Both header lengths are counted in parallel and selected late.
  assign ones_dpcm = leading_ones(head[HEAD_W-1-(HEADER?DPCM_HEADER : 0)-:PREFIX_WIN]);
  assign ones_bp = HEADER ? leading_ones(head[HEAD_W-1-BP_HEADER-:PREFIX_WIN]) : ones_dpcm;
  assign ones = (mode == MODE_BP) ? ones_bp : ones_dpcm;

  // An odd count is a negative difference.
  assign delta = ones[0] ? -signed'(6'((ones + 1'b1) >> 1)) : signed'(6'(ones >> 1));
  assign size_signed = signed'(6'(pred_size)) + delta;
  assign size_bad = (ones == 5'(PREFIX_WIN)) || (size_signed < 0) ||
      (size_signed > signed'(6'(size_limit)));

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
        content_len = ELEM_LEN_W'(header_len) + ELEM_LEN_W'(ones) + 1'b1 +
            ELEM_LEN_W'(size_signed) * ELEM_LEN_W'(3);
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
