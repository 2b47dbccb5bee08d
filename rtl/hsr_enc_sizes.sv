// Residual sizes, predicted sizes, element lengths and stuffing of each coded group.
module hsr_enc_sizes
  import hsr_pkg::*;
  import hsr_enc_core_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     stall,
    // loop output
    input  logic                                     in_valid,
    input  logic       [ PIXEL_CNT_W-1:0]            in_slot,
    input  logic       [    NUM_COMP-1:0][RES_W-1:0] in_error,      // residual before the shift
    input  logic       [    NUM_COMP-1:0][RES_W-2:0] in_lead,       // leading one of its magnitude
    /* verilator lint_off UNUSEDSIGNAL */
    input  enc_group_t                               in_group,
    /* verilator lint_on UNUSEDSIGNAL */
    // rate control report
    output logic                                     report_en,
    output logic       [GROUP_BITS_W-1:0]            report_con,
    input  logic       [     STUFF_W-1:0]            report_stuff,
    // coded groups
    output logic                                     grp_valid,
    output hsr_group_t                               grp
);

  localparam int unsigned DPCM_HEADER = 2;
  localparam int unsigned BP_HEADER = 7;
  localparam int unsigned ICH_ELEM_0 = 8;
  localparam int unsigned ICH_ELEM = 5;
  localparam int unsigned COARSE_ELEM = 6;
  localparam int unsigned COARSE_SIZE = 2;
  localparam int unsigned THIRD_MUL = 43;  // floor(u / 3) = (u x 43) >> 7 for u < 128
  localparam int unsigned THIRD_SHIFT = 7;
  localparam int unsigned MAG_W = RES_W - 1;
  localparam int unsigned SIZE_COUNT = 2 ** SIZE_W;  // tables indexed by a whole size field

  typedef logic signed [RES_W-1:0] res_t;

  function automatic logic [SIZE_W-1:0] max_size(input logic [SIZE_W-1:0] a,
                                                 input logic [SIZE_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  logic slot_first;
  logic slot_middle;
  logic slot_last;

  assign slot_first  = ~stall & in_valid & (in_slot == '0);
  assign slot_middle = ~stall & in_valid & (in_slot == PIXEL_CNT_W'(1));
  assign slot_last   = ~stall & in_valid & (in_slot == PIXEL_CNT_W'(2));

  // RUNNING SIZE
  res_t [NUM_COMP-1:0]             in_residual;
  logic [NUM_COMP-1:0][SIZE_W-1:0] size_run;
  logic [NUM_COMP-1:0][SIZE_W-1:0] size_pix;
  res_t [NUM_COMP-1:0][       1:0] residual_held;

  // The size is taken from the leading one of the error's magnitude less the shift, which
  // spares the size the shifter of the residual.
  always_comb begin
    for (int k = 0; k < NUM_COMP; k++) begin
      logic [SIZE_W-1:0] lead;
      in_residual[k] = res_t'(in_error[k]) >>> in_group.shift[k];
      lead = '0;
      for (int j = 0; j < RES_W - 1; j++) begin
        if (in_lead[k][j]) lead = lead | SIZE_W'(j);
      end
      if (in_lead[k] != '0 && lead >= in_group.shift[k]) begin
        size_pix[k] = lead - in_group.shift[k] + SIZE_W'(2);
      end else begin
        size_pix[k] = in_error[k][RES_W-1] ? SIZE_W'(1) : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NUM_COMP; k++) begin
      if (slot_first) begin
        size_run[k]         <= size_pix[k];
        residual_held[k][0] <= in_residual[k];
      end else if (slot_middle) begin
        size_run[k]         <= max_size(size_run[k], size_pix[k]);
        residual_held[k][1] <= in_residual[k];
      end
    end
  end

  // PREDICTED SIZE
  // Last DPCM or BP size and shift of the line, treated as zero at group 0.
  logic [NUM_COMP-1:0][ SIZE_W-1:0] last_size;
  logic [NUM_COMP-1:0][SHIFT_W-1:0] last_shift;
  logic [NUM_COMP-1:0][ SIZE_W-1:0] pred_size;
  logic [NUM_COMP-1:0][ SIZE_W-1:0] size_final;
  logic                             mode_residual;

  assign mode_residual = (in_group.mode == MODE_DPCM) | (in_group.mode == MODE_BP);

  // The predicted size depends on the last group alone, so it is registered with pixel 0.
  logic [NUM_COMP-1:0][SIZE_W-1:0] pred_size_next;

  always_comb begin
    for (int k = 0; k < NUM_COMP; k++) begin
      logic signed [6:0] pred;
      logic [SIZE_W-1:0] limit;
      pred = in_group.src.line_first ? '0 :
          7'(last_size[k]) + 7'(last_shift[k]) - 7'(in_group.shift[k]);
      limit = size_max(in_group.bits[k], in_group.shift[k]);
      if (pred < 0) pred_size_next[k] = '0;
      else if (pred > 7'(limit)) pred_size_next[k] = limit;
      else pred_size_next[k] = SIZE_W'(pred);
    end
  end

  always_ff @(posedge clk) begin
    if (slot_first) pred_size <= pred_size_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_size  <= '0;
      last_shift <= '0;
    end else if (slot_last && mode_residual) begin
      last_size  <= size_final;
      last_shift <= in_group.shift;
    end else if (slot_last && in_group.src.line_first) begin
      last_size  <= '0;
      last_shift <= '0;
    end
  end

  // CONTENT
  logic [NUM_SUBSTREAMS-1:0][ELEM_LEN_W-1:0]                 content_len;

  // The report must not wait for the shift of the last pixel. Its size is j - shift + 2 for a
  // leading one of the magnitude at bit j >= shift, else 1 below zero and 0 at or above. The
  // lengths of every size and of each j are registered with pixel 1, so the error before the
  // shift only selects.
  logic [      NUM_COMP-1:0][ELEM_LEN_W-1:0]                 header;
  logic [      NUM_COMP-1:0][SIZE_COUNT-1:0][ELEM_LEN_W-1:0] content_size;  // by size
  logic [      NUM_COMP-1:0][SIZE_COUNT-1:0][ELEM_LEN_W-1:0] content_size_q;
  logic [      NUM_COMP-1:0][ELEM_LEN_W-1:0]                 content_run;
  logic [      NUM_COMP-1:0][     MAG_W-1:0][ELEM_LEN_W-1:0] content_lead;
  logic [      NUM_COMP-1:0][ELEM_LEN_W-1:0]                 content_low;  // size 1
  logic [      NUM_COMP-1:0][     MAG_W-1:0]                 lead_beats_run;
  logic [      NUM_COMP-1:0]                                 run_zero;

  function automatic logic [ELEM_LEN_W-1:0] content_of(input logic [SIZE_W-1:0] size,
                                                       input logic [SIZE_W-1:0] pred,
                                                       input logic [ELEM_LEN_W-1:0] head_len);
    return prefix_len(size, pred) + ELEM_LEN_W'(3 * size) + head_len;
  endfunction

  always_comb begin
    for (int k = 0; k < NUM_COMP; k++) begin
      header[k] = '0;
      if (k == 0) header[k] = ELEM_LEN_W'((in_group.mode == MODE_BP) ? BP_HEADER : DPCM_HEADER);
      for (int v = 0; v < SIZE_COUNT; v++) begin
        content_size[k][v] = content_of(SIZE_W'(v), pred_size[k], header[k]);
      end
    end
  end

  // Leading ones that beat each running size: j >= shift at size 0, else j >= size + shift - 1.
  logic [NUM_COMP-1:0][SIZE_COUNT-1:0][MAG_W-1:0] beats_by_run;

  always_comb begin
    for (int k = 0; k < NUM_COMP; k++) begin
      for (int v = 0; v < SIZE_COUNT; v++) begin
        for (int j = 0; j < MAG_W; j++) begin
          beats_by_run[k][v][j] = (v == 0) ? (j >= 32'(in_group.shift[k])) :
              (j + 1 >= v + 32'(in_group.shift[k]));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NUM_COMP; k++) begin
      if (slot_middle) begin
        content_size_q[k] <= content_size[k];
        content_low[k] <= content_size[k][1];
        for (int j = 0; j < MAG_W; j++) begin
          content_lead[k][j] <= (j >= 32'(in_group.shift[k])) ?
              content_size[k][SIZE_W'(j-32'(in_group.shift[k])+2)] : content_size[k][1];
        end
        lead_beats_run[k] <= beats_by_run[k][max_size(size_run[k], size_pix[k])];
        run_zero[k] <= (max_size(size_run[k], size_pix[k]) == '0);
      end
    end
  end

  always_comb begin
    for (int k = 0; k < NUM_COMP; k++) begin
      content_run[k] = content_size_q[k][size_run[k]];
    end
  end

  always_comb begin
    for (int k = 0; k < NUM_COMP; k++) begin
      logic negative;
      logic beats_run;
      logic [ELEM_LEN_W-1:0] content_pix;
      negative = in_error[k][RES_W-1];
      beats_run = (|(in_lead[k] & lead_beats_run[k])) | (run_zero[k] & negative);
      content_pix = (in_lead[k] == '0) ? content_low[k] : '0;
      for (int j = 0; j < MAG_W; j++) begin
        content_pix = content_pix | (in_lead[k][j] ? content_lead[k][j] : '0);
      end
      size_final[k] = max_size(size_run[k], size_pix[k]);
      case (in_group.mode)
        MODE_COARSE: content_len[k] = ELEM_LEN_W'(COARSE_ELEM);
        MODE_ICH: content_len[k] = ELEM_LEN_W'((k == 0) ? ICH_ELEM_0 : ICH_ELEM);
        default: content_len[k] = beats_run ? content_pix : content_run[k];
      endcase
    end
    report_con = GROUP_BITS_W'(content_len[0]) + GROUP_BITS_W'(content_len[1]) +
        GROUP_BITS_W'(content_len[2]);
  end

  assign report_en = slot_last;

  // RECORD
  logic                                            rec_valid;
  hsr_group_t                                      rec_group;
  logic       [       STUFF_W-1:0]                 rec_stuff;
  logic       [NUM_SUBSTREAMS-1:0][ELEM_LEN_W-1:0] rec_content;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid <= 1'b0;
    end else if (!stall) begin
      rec_valid <= slot_last;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_last) begin
      rec_stuff             <= report_stuff;
      rec_content           <= content_len;
      rec_group             <= '0;
      rec_group.mode        <= in_group.mode;
      rec_group.flat_next   <= in_group.flat_next;
      rec_group.bp_offset   <= in_group.bp_offset;
      rec_group.qp          <= in_group.qp;
      rec_group.shift       <= in_group.shift;
      rec_group.ich_index   <= in_group.ich_index;
      rec_group.line_first  <= in_group.src.line_first;
      rec_group.line_last   <= in_group.src.line_last;
      rec_group.row_first   <= in_group.row_first;
      rec_group.frame_first <= in_group.src.frame_first;
      rec_group.parity      <= in_group.src.parity;
      for (int k = 0; k < NUM_COMP; k++) begin
        rec_group.residual[k][0] <= residual_held[k][0];
        rec_group.residual[k][1] <= residual_held[k][1];
        rec_group.residual[k][2] <= in_residual[k];
        if (in_group.mode == MODE_COARSE) begin
          rec_group.size[k]      <= SIZE_W'(COARSE_SIZE);
          rec_group.pred_size[k] <= '0;
        end else if (in_group.mode == MODE_ICH) begin
          rec_group.size[k]      <= '0;
          rec_group.pred_size[k] <= '0;
        end else begin
          rec_group.size[k]      <= size_final[k];
          rec_group.pred_size[k] <= pred_size[k];
        end
      end
    end
  end

  // STUFFING SHARES
  logic [STUFF_W-1:0] stuff_third;
  logic [       12:0] stuff_product;

  assign stuff_product = 13'(rec_stuff) * 13'(THIRD_MUL);
  assign stuff_third   = STUFF_W'(stuff_product >> THIRD_SHIFT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grp_valid <= 1'b0;
    end else if (!stall) begin
      grp_valid <= rec_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall && rec_valid) begin
      grp <= rec_group;
      grp.stuff[0] <= rec_stuff - {stuff_third[STUFF_W-2:0], 1'b0};
      grp.stuff[1] <= stuff_third;
      grp.stuff[2] <= stuff_third;
      grp.elem_len[0] <= rec_content[0] + ELEM_LEN_W'(rec_stuff - {stuff_third[STUFF_W-2:0], 1'b0});
      grp.elem_len[1] <= rec_content[1] + ELEM_LEN_W'(stuff_third);
      grp.elem_len[2] <= rec_content[2] + ELEM_LEN_W'(stuff_third);
    end
  end

endmodule
