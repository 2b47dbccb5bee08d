// Parse and record datapath of the decoder front: element heads, suffixes and group records.
module hsr_dec_parse
  import hsr_pkg::*;
#(
    parameter int unsigned FUNNEL_W = 128
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_COMP-1:0][3:0] cfg_comp_bits,
    input logic clear,  // line start
    input logic [NUM_SUBSTREAMS-1:0][FUNNEL_W-1:0] funnel_head,
    // rate model's decision, taken with the commit
    input logic decide_en,
    input logic [QP_W-1:0] decide_qp,
    input logic decide_coarse,
    // parse cycle
    input logic parse_en,
    output logic [NUM_SUBSTREAMS-1:0] parse_error,
    output logic [NUM_SUBSTREAMS-1:0][ELEM_LEN_W-1:0] parse_len,
    output hsr_mode_e mode_s1,
    output logic flat_s1,
    output logic error_s1,
    output logic [NUM_SUBSTREAMS-1:0][ELEM_LEN_W-1:0] content_len_s1,
    output logic [NUM_SUBSTREAMS-1:0][ELEM_LEN_W-1:0] report_len_s1,
    // report cycle
    input logic report_en,
    input logic [NUM_SUBSTREAMS-1:0][STUFF_W-1:0] stuff_share,
    input logic [STUFF_W-1:0] stuff_total,  // u, before the split
    output logic pad_residue,  // a one bit behind an element
    // record of the reported group
    input logic ctx_line_first,
    input logic ctx_line_last,
    input logic ctx_row_first,
    input logic ctx_frame_first,
    input logic ctx_parity,
    input logic pad_error,
    output hsr_group_t record
);

  localparam int unsigned HEAD_W = 40;
  localparam int unsigned SUFFIX_W = 3 * 14;  // three residuals of the largest size
  localparam int unsigned LAST_W = $clog2(FUNNEL_W);

  // GROUP STATE
  logic [QP_W-1:0] group_qp;
  logic [NUM_COMP-1:0][SHIFT_W-1:0] group_shift;
  logic group_coarse;
  logic [NUM_COMP-1:0][SIZE_W-1:0] last_size;  // sl
  logic [NUM_COMP-1:0][SHIFT_W-1:0] last_shift;  // ql
  logic [NUM_COMP-1:0][SIZE_W-1:0] pred_size;
  logic [NUM_COMP-1:0][SIZE_W-1:0] size_limit;

  // PARSE RESULTS
  logic [NUM_SUBSTREAMS-1:0][4:0] parse_ones;
  logic [NUM_SUBSTREAMS-1:0][SIZE_W-1:0] parse_size;
  // Only substream 0 carries a header, so the header outputs of the other
  // two decoders are left unused.
  /* verilator lint_off UNUSEDSIGNAL */
  hsr_mode_e [NUM_SUBSTREAMS-1:0] parse_mode;
  logic [NUM_SUBSTREAMS-1:0][2:0] parse_header_len;
  logic [NUM_SUBSTREAMS-1:0] parse_flat;
  logic [NUM_SUBSTREAMS-1:0][BP_OFFSET_W-1:0] parse_bp_field;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [BP_OFFSET_W-1:0] bp_field_s1;
  logic [2:0] header_len_s1;
  logic [NUM_SUBSTREAMS-1:0][4:0] ones_s1;
  logic [NUM_COMP-1:0][SIZE_W-1:0] size_s1;
  logic [NUM_COMP-1:0][SIZE_W-1:0] pred_size_s1;

  // PADDING RESIDUE
  logic [NUM_SUBSTREAMS-1:0] residue_any_s1;
  logic [NUM_SUBSTREAMS-1:0][LAST_W-1:0] residue_last_s1;  // last one bit of the funnel, from the top

  // SUFFIXES
  logic [NUM_SUBSTREAMS-1:0][SUFFIX_W-1:0] suffix_s2;
  logic [GROUP_PIXELS-1:0][ICH_INDEX_W-1:0] ich_index_s2;
  logic [NUM_SUBSTREAMS-1:0][STUFF_W-1:0] record_stuff_s2;

  // DECISION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_qp     <= '0;
      group_coarse <= 1'b0;
      group_shift  <= '0;
    end else if (decide_en) begin
      group_qp     <= decide_qp;
      group_coarse <= decide_coarse;
      for (int k = 0; k < NUM_COMP; k++) begin
        group_shift[k] <= decide_coarse ? cfg_comp_bits[k] - 1'b1 :
            qp_shift(decide_qp, cfg_comp_bits[k], k);
      end
    end
  end

  // PREDICTED SIZES
  always_comb begin
    for (int k = 0; k < NUM_COMP; k++) begin
      logic signed [6:0] raw;
      size_limit[k] = size_max(cfg_comp_bits[k], group_shift[k]);
      raw = signed'(7'(last_size[k])) + signed'(7'(last_shift[k])) - signed'(7'(group_shift[k]));
      if (raw < 0) begin
        pred_size[k] = '0;
      end else if (raw > signed'(7'(size_limit[k]))) begin
        pred_size[k] = size_limit[k];
      end else begin
        pred_size[k] = SIZE_W'(raw);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_size  <= '0;
      last_shift <= '0;
    end else if (clear) begin
      last_size  <= '0;
      last_shift <= '0;
    end else if (parse_en && !(|parse_error) &&
                 (parse_mode[0] == MODE_DPCM || parse_mode[0] == MODE_BP)) begin
      last_size  <= parse_size;
      last_shift <= group_shift;
    end
  end

  // SUBSTREAM DECODERS
  for (genvar ss = 0; ss < NUM_SUBSTREAMS; ss++) begin : g_ssdec
    hsr_dec_ssdec #(
        .HEADER(ss == 0),
        .HEAD_W(HEAD_W)
    ) u_ssdec (
        .head       (funnel_head[ss][FUNNEL_W-1-:HEAD_W]),
        .coarse     (group_coarse),
        .mode_in    (parse_mode[0]),
        .pred_size  (pred_size[ss]),
        .size_limit (size_limit[ss]),
        .mode       (parse_mode[ss]),
        .flat_next  (parse_flat[ss]),
        .bp_field   (parse_bp_field[ss]),
        .header_len (parse_header_len[ss]),
        .prefix_ones(parse_ones[ss]),
        .size       (parse_size[ss]),
        .content_len(parse_len[ss]),
        .error      (parse_error[ss])
    );
  end

  // The rate model reads its own copy of the lengths, zero for a group in error. The funnels
  // shift by content_len_s1, so that the report's adder does not sit behind the shifters' load.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_s1        <= MODE_DPCM;
      flat_s1        <= 1'b0;
      bp_field_s1    <= '0;
      header_len_s1  <= '0;
      ones_s1        <= '0;
      size_s1        <= '0;
      pred_size_s1   <= '0;
      content_len_s1 <= '0;
      report_len_s1  <= '0;
      error_s1       <= 1'b0;
    end else if (parse_en) begin
      mode_s1        <= parse_mode[0];
      flat_s1        <= parse_flat[0];
      bp_field_s1    <= parse_bp_field[0];
      header_len_s1  <= parse_header_len[0];
      ones_s1        <= parse_ones;
      size_s1        <= parse_size;
      pred_size_s1   <= pred_size;
      content_len_s1 <= parse_len;
      report_len_s1  <= (|parse_error) ? '0 : parse_len;
      error_s1       <= |parse_error;
    end
  end

  // PADDING RESIDUE
  // The bits behind the element in each funnel must be zero in the last group of a line. The
  // position of the funnel's last one bit is taken in the parse cycle and compared in the report.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      residue_any_s1  <= '0;
      residue_last_s1 <= '0;
    end else if (parse_en) begin
      for (int ss = 0; ss < NUM_SUBSTREAMS; ss++) begin
        residue_any_s1[ss]  <= |funnel_head[ss];
        residue_last_s1[ss] <= '0;
        for (int bit_index = 0; bit_index < FUNNEL_W; bit_index++) begin
          if (funnel_head[ss][FUNNEL_W-1-bit_index]) begin
            residue_last_s1[ss] <= LAST_W'(bit_index);
          end
        end
      end
    end
  end

  // The stuffing u arrives late in the report, so the share s is never formed here. The test is
  // s <= last - content, with its bound formed before u arrives.
  logic [7:0] total_high;  // one-hot of u[5:3]
  logic [7:0] total_low;  // one-hot of u[2:0]

  assign total_high = 8'd1 << stuff_total[5:3];
  assign total_low  = 8'd1 << stuff_total[2:0];

  always_comb begin
    pad_residue = 1'b0;
    for (int ss = 0; ss < NUM_SUBSTREAMS; ss++) begin
      logic signed [10:0] three_bound;
      logic in_bound;
      three_bound = 11'sd3 * (signed'(11'(residue_last_s1[ss])) - signed'(11'(content_len_s1[ss])));
      in_bound = stuff_share_within(total_high, total_low, 16'(three_bound), ss == 0);
      if (residue_any_s1[ss] && in_bound) begin
        pad_residue = 1'b1;
      end
    end
  end

  // SUFFIXES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_stuff_s2 <= '0;
    end else if (report_en) begin
      record_stuff_s2 <= stuff_share;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      suffix_s2    <= '0;
      ich_index_s2 <= '0;
    end else if (report_en) begin
      for (int ss = 0; ss < NUM_SUBSTREAMS; ss++) begin
        logic [5:0] start;
        /* verilator lint_off UNUSEDSIGNAL */
        logic [FUNNEL_W-1:0] aligned;
        /* verilator lint_on UNUSEDSIGNAL */
        if (mode_s1 == MODE_DPCM || mode_s1 == MODE_BP) begin
          start = 6'(ss == 0 ? header_len_s1 : 3'd0) + 6'(ones_s1[ss]) + 1'b1;
        end else begin
          start = '0;
        end
        aligned = funnel_head[ss] << start;
        suffix_s2[ss] <= aligned[FUNNEL_W-1-:SUFFIX_W];
      end
      ich_index_s2[0] <= funnel_head[0][FUNNEL_W-4-:ICH_INDEX_W];
      ich_index_s2[1] <= funnel_head[1][FUNNEL_W-1-:ICH_INDEX_W];
      ich_index_s2[2] <= funnel_head[2][FUNNEL_W-1-:ICH_INDEX_W];
    end
  end

  // RECORD
  function automatic logic [RES_W-1:0] residual_field(
      input logic [SUFFIX_W-1:0] suffix, input logic [SIZE_W-1:0] size, input logic [1:0] pixel);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SUFFIX_W-1:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [13:0] field;
    logic [RES_W-1:0] value;
    shifted = suffix << (6'(pixel) * 6'(size));
    field   = shifted[SUFFIX_W-1-:14] >> (4'd14 - size);
    value   = RES_W'(field);
    // The sign is the first bit of the field.
    if (size != 0 && shifted[SUFFIX_W-1]) begin
      value = value | ({RES_W{1'b1}} << size);
    end
    return value;
  endfunction

  always_comb begin
    record           = '0;
    record.mode      = mode_s1;
    record.flat_next = (mode_s1 != MODE_COARSE) && !ctx_line_last && flat_s1;
    record.bp_offset = (mode_s1 == MODE_BP) ? bp_field_s1 + 1'b1 : '0;
    record.qp        = group_qp;
    record.shift     = group_shift;
    record.ich_index = (mode_s1 == MODE_ICH) ? ich_index_s2 : '0;
    for (int k = 0; k < NUM_COMP; k++) begin
      if (mode_s1 == MODE_DPCM || mode_s1 == MODE_BP || mode_s1 == MODE_COARSE) begin
        record.size[k] = size_s1[k];
        for (int pixel = 0; pixel < GROUP_PIXELS; pixel++) begin
          record.residual[k][pixel] = residual_field(suffix_s2[k], size_s1[k], 2'(pixel));
        end
      end
      if (mode_s1 == MODE_DPCM || mode_s1 == MODE_BP) begin
        record.pred_size[k] = pred_size_s1[k];
      end
      record.stuff[k]    = record_stuff_s2[k];
      record.elem_len[k] = content_len_s1[k] + ELEM_LEN_W'(record_stuff_s2[k]);
    end
    record.line_first  = ctx_line_first;
    record.line_last   = ctx_line_last;
    record.row_first   = ctx_row_first;
    record.frame_first = ctx_frame_first;
    record.parity      = ctx_parity;
    record.error       = error_s1 || (ctx_line_last && pad_error);
    if (record.error) begin
      record.flat_next = 1'b0;
      record.size      = '0;
      record.pred_size = '0;
      record.residual  = '0;
      record.ich_index = '0;
      record.elem_len  = '0;
    end
  end

endmodule
