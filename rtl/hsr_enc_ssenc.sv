// Substream coder: the syntax element of one substream for each coded group.
module hsr_enc_ssenc
  import hsr_pkg::*;
#(
    parameter int unsigned SUBSTREAM   = 0,
    parameter int unsigned CONTAINER_W = 16,
    parameter int unsigned CONTAINERS  = 5
) (
    input logic clk,
    input logic rst_n,
    // coded groups from the engine core
    input logic grp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input hsr_group_t grp,  // one substream's fields are used
    /* verilator lint_on UNUSEDSIGNAL */
    // element, first bit in the top bit of the top container
    output logic elem_valid,
    output logic [CONTAINERS-1:0][CONTAINER_W-1:0] elem_bits,
    output logic [ELEM_LEN_W-1:0] elem_len,
    output logic elem_line_first,
    output logic elem_line_last,
    output logic elem_row_first,
    output logic elem_frame_first,
    output logic elem_parity
);

  localparam int unsigned ELEM_W = CONTAINERS * CONTAINER_W;
  localparam int unsigned HEADER_W = 7;
  localparam int unsigned HEAD_LEN_W = 3;
  localparam int unsigned PREFIX_W = PREFIX_MAX + 1;  // room for the closing zero
  localparam int unsigned SUFFIX_W = GROUP_PIXELS * (RES_W - 1);  // three 14-bit values
  localparam int unsigned SUFFIX_LEN_W = $clog2(SUFFIX_W + 1);
  localparam int unsigned BODY_LEN_W = $clog2(PREFIX_W + 1);
  localparam int unsigned SHIFT_AMT_W = $clog2(ELEM_W + 1);
  localparam int unsigned MARKS_W = 5;

  localparam logic HEAD_DPCM = 1'b0;
  localparam logic [1:0] HEAD_BP = 2'b10;
  localparam logic [1:0] HEAD_ICH = 2'b11;

  // STAGE 1: CAPTURE
  logic                                    valid_s1;
  hsr_mode_e                               mode_s1;
  logic                                    flat_next_s1;
  logic      [ BP_OFFSET_W-1:0]            bp_offset_s1;
  logic      [      SIZE_W-1:0]            size_s1;
  logic      [      SIZE_W-1:0]            pred_size_s1;
  logic      [GROUP_PIXELS-1:0][RES_W-1:0] residual_s1;
  logic      [ ICH_INDEX_W-1:0]            ich_index_s1;
  logic      [  ELEM_LEN_W-1:0]            len_s1;
  logic      [     MARKS_W-1:0]            marks_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= 1'b0;
    else valid_s1 <= grp_valid;
  end

  always_ff @(posedge clk) begin
    if (grp_valid) begin
      mode_s1      <= grp.mode;
      flat_next_s1 <= grp.flat_next;
      bp_offset_s1 <= grp.bp_offset;
      size_s1      <= grp.size[SUBSTREAM];
      pred_size_s1 <= grp.pred_size[SUBSTREAM];
      residual_s1  <= grp.residual[SUBSTREAM];
      ich_index_s1 <= grp.ich_index[SUBSTREAM];
      len_s1       <= grp.elem_len[SUBSTREAM];
      marks_s1     <= {grp.line_first, grp.line_last, grp.row_first, grp.frame_first, grp.parity};
    end
  end

  // STAGE 2: PIECES
  // Header and body are left-aligned in their fields, the suffix is right-aligned.
  logic [HEADER_W-1:0] header_bits;
  logic [HEAD_LEN_W-1:0] header_len;
  logic [PREFIX_W-1:0] body_bits;
  logic [BODY_LEN_W-1:0] body_len;
  logic [SUFFIX_W-1:0] suffix_bits;
  logic [SUFFIX_LEN_W-1:0] suffix_len;
  logic [ELEM_LEN_W-1:0] prefix_length;
  logic [ELEM_LEN_W-1:0] content_len;
  logic [RES_W-2:0] residual_mask;
  logic [GROUP_PIXELS-1:0][RES_W-2:0] residual_cut;

  assign prefix_length = prefix_len(size_s1, pred_size_s1);
  assign residual_mask = ~({(RES_W - 1) {1'b1}} << size_s1);

  always_comb begin
    for (int pixel = 0; pixel < GROUP_PIXELS; pixel++) begin
      residual_cut[pixel] = residual_s1[pixel][RES_W-2:0] & residual_mask;
    end
  end

  always_comb begin
    header_bits = '0;
    header_len  = '0;
    if (SUBSTREAM == 0) begin
      unique case (mode_s1)
        MODE_DPCM: begin
          header_bits = {HEAD_DPCM, flat_next_s1, 5'b0};
          header_len  = 3'd2;
        end
        MODE_BP: begin
          header_bits = {HEAD_BP, bp_offset_s1 - 1'b1, flat_next_s1};
          header_len  = 3'd7;
        end
        MODE_ICH: begin
          header_bits = {HEAD_ICH, flat_next_s1, 4'b0};
          header_len  = 3'd3;
        end
        MODE_COARSE: begin
          header_bits = '0;
          header_len  = '0;
        end
      endcase
    end
  end

  always_comb begin
    body_bits   = '0;
    body_len    = '0;
    suffix_bits = '0;
    suffix_len  = '0;
    unique case (mode_s1)
      MODE_ICH: begin
        body_bits = {ich_index_s1, {(PREFIX_W - ICH_INDEX_W) {1'b0}}};
        body_len  = BODY_LEN_W'(ICH_INDEX_W);
      end
      MODE_COARSE: begin
        body_bits = {
          residual_s1[0][1:0], residual_s1[1][1:0], residual_s1[2][1:0], {(PREFIX_W - 6) {1'b0}}
        };
        body_len = BODY_LEN_W'(6);
      end
      MODE_DPCM, MODE_BP: begin
        // z ones then the closing zero
        body_bits = ~({PREFIX_W{1'b1}} >> (prefix_length - 1'b1));
        body_len = BODY_LEN_W'(prefix_length);
        suffix_bits = (SUFFIX_W'(residual_cut[0]) << (2 * size_s1))
                    | (SUFFIX_W'(residual_cut[1]) << size_s1)
                    | SUFFIX_W'(residual_cut[2]);
        suffix_len = SUFFIX_LEN_W'(3 * size_s1);
      end
    endcase
  end

  assign content_len = ELEM_LEN_W'(header_len) + ELEM_LEN_W'(body_len) + ELEM_LEN_W'(suffix_len);

  logic                   valid_s2;
  logic [   HEADER_W-1:0] header_bits_s2;
  logic [   PREFIX_W-1:0] body_bits_s2;
  logic [SHIFT_AMT_W-1:0] body_shift_s2;
  logic [   SUFFIX_W-1:0] suffix_bits_s2;
  logic [SHIFT_AMT_W-1:0] suffix_shift_s2;
  logic [ ELEM_LEN_W-1:0] len_s2;
  logic [    MARKS_W-1:0] marks_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s2 <= 1'b0;
    else valid_s2 <= valid_s1;
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      header_bits_s2  <= header_bits;
      body_bits_s2    <= body_bits;
      body_shift_s2   <= SHIFT_AMT_W'(header_len);
      suffix_bits_s2  <= suffix_bits;
      suffix_shift_s2 <= SHIFT_AMT_W'(ELEM_W - 32'(content_len));
      len_s2          <= len_s1;
      marks_s2        <= marks_s1;
    end
  end

  // STAGE 3: PLACEMENT
  // Stuffing needs no bits of its own: everything below the content is zero.
  logic [ELEM_W-1:0] placed_bits;

  assign placed_bits = {header_bits_s2, {(ELEM_W - HEADER_W) {1'b0}}}
                     | ({body_bits_s2, {(ELEM_W - PREFIX_W) {1'b0}}} >> body_shift_s2)
                     | (ELEM_W'(suffix_bits_s2) << suffix_shift_s2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) elem_valid <= 1'b0;
    else elem_valid <= valid_s2;
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      elem_bits <= placed_bits;
      elem_len <= len_s2;
      {elem_line_first, elem_line_last, elem_row_first, elem_frame_first, elem_parity} <= marks_s2;
    end
  end

endmodule
