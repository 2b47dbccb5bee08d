// Source pixels to groups: colour transform, group assembly, flatness and the source-pixel estimates.
module hsr_enc_lookahead
  import hsr_pkg::*;
  import hsr_enc_core_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  hsr_cfg_t       cfg_bank        [2],
    input  logic           stall,
    // source pixels
    input  logic           in_valid,
    input  hsr_in_pix_t    in_pix,
    output logic           in_ready,
    // previous line, read once here and carried with the group
    output logic           lb_rd_line_start,
    output logic           lb_rd_next,
    input  hsr_cpix_t      lb_rd_pix,
    // groups to the decision
    output logic           head_valid,
    output enc_src_group_t head,
    output logic           next_valid,
    output enc_src_group_t next,
    input  logic           head_pop
);

  localparam int unsigned QUEUE_DEPTH = 3;

  typedef logic signed [RES_W-1:0] res_t;

  // Residual of the median-adaptive prediction. The three outcomes of the median are
  // subtracted while the compares run, so that the compares only select.
  function automatic res_t map_error(input res_t src, input res_t left, input res_t above,
                                     input res_t above_left);
    res_t from_left;
    res_t from_above;
    res_t from_gradient;
    logic left_less;
    logic corner_high;
    logic corner_low;
    from_left = src - left;
    from_above = src - above;
    from_gradient = src - left - above + above_left;
    left_less = left < above;
    corner_high = (above_left >= left) && (above_left >= above);
    corner_low = (above_left <= left) && (above_left <= above);
    if (corner_high) return left_less ? from_left : from_above;
    if (corner_low) return left_less ? from_above : from_left;
    return from_gradient;
  endfunction

  // Both differences are formed at once by prefix adders and the sign of one picks.
  function automatic logic [SAMPLE_W-1:0] abs_diff(input logic [SAMPLE_W-1:0] a,
                                                   input logic [SAMPLE_W-1:0] b);
    logic [FAST_W-1:0] a_less_b;
    logic [FAST_W-1:0] b_less_a;
    a_less_b = fast_add(FAST_W'(a), ~FAST_W'(b), 1'b1);
    b_less_a = fast_add(FAST_W'(b), ~FAST_W'(a), 1'b1);
    return SAMPLE_W'(a_less_b[FAST_W-1] ? b_less_a : a_less_b);
  endfunction

  // bpsrc_o(x) for x > 0: a pixel of the group itself or of the history.
  function automatic hsr_cpix_t bp_source(input hsr_cpix_t [GROUP_PIXELS-1:0] pix,
                                          input hsr_cpix_t [BP_HIST-1:0] hist,
                                          input int unsigned offset, input int unsigned i);
    if (offset <= i) return pix[i-offset];
    return hist[offset-i-1];
  endfunction

  // BANK VALUES
  // Midpoints and flatness thresholds of each bank are registered here, because the bank holds
  // them for a whole frame and its fields reach every engine.
  logic [1:0][NUM_COMP-1:0][SAMPLE_W-1:0] bank_mid;
  logic [1:0][PQ_LEVELS-1:0][THR_W-1:0] bank_threshold;  // by level, flat_th without PQ
  logic [1:0][3:0] bank_level_shift;  // luma width less 3

  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      for (int k = 0; k < NUM_COMP; k++) begin
        bank_mid[b][k] <= SAMPLE_W'(1) <<
            (comp_bits(cfg_bank[b].depth, cfg_bank[b].ycbcr, k) - 1'b1);
      end
      for (int level = 0; level < PQ_LEVELS; level++) begin
        bank_threshold[b][level] <= cfg_bank[b].pq_en ? cfg_bank[b].pq_thr[level] :
            cfg_bank[b].flat_th;
      end
      bank_level_shift[b] <= comp_bits(cfg_bank[b].depth, cfg_bank[b].ycbcr, 0) - 4'd3;
    end
  end

  // Prediction of x = 0, common to DPCM and BP: the midpoint on line 0, else prev(0).
  function automatic logic [NUM_COMP-1:0][SAMPLE_W-1:0] edge_prediction(
      input logic [1:0][NUM_COMP-1:0][SAMPLE_W-1:0] mid, input logic parity, input logic row_first,
      input hsr_cpix_t above);
    logic [NUM_COMP-1:0][SAMPLE_W-1:0] result;
    for (int k = 0; k < NUM_COMP; k++) begin
      result[k] = row_first ? mid[parity][k] : cpix_comp(above, k);
    end
    return result;
  endfunction

  typedef struct packed {
    logic frame_first;
    logic line_first;
    logic line_last;
    logic parity;
  } marks_t;

  // BANK
  logic   frame_parity;
  logic   in_parity;
  logic   pipe_adv;
  marks_t in_marks;

  assign in_parity = in_pix.frame_first ? in_pix.parity : frame_parity;
  assign in_marks = '{
          frame_first: in_pix.frame_first,
          line_first: in_pix.line_first,
          line_last: in_pix.line_last,
          parity: in_parity
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_parity <= 1'b0;
    end else if (pipe_adv && in_valid && in_pix.frame_first) begin
      frame_parity <= in_pix.parity;
    end
  end

  // COLOUR STAGES
  logic      pix_valid_s1;
  logic      pix_valid_s2;
  marks_t    marks_s1;
  marks_t    marks_s2;
  hsr_cpix_t cpix_s2;
  logic      assembly_accept;

  assign pipe_adv = ~stall & (~pix_valid_s2 | assembly_accept);
  assign in_ready = pipe_adv;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pix_valid_s1 <= 1'b0;
      pix_valid_s2 <= 1'b0;
    end else if (pipe_adv) begin
      pix_valid_s1 <= in_valid;
      pix_valid_s2 <= pix_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_adv) begin
      marks_s1 <= in_marks;
      marks_s2 <= marks_s1;
    end
  end

  hsr_color_fwd u_color_fwd (
      .clk  (clk),
      .en   (pipe_adv),
      .depth(cfg_bank[in_parity].depth),
      .ycbcr(cfg_bank[in_parity].ycbcr),
      .pix  (in_pix.pix),
      .cpix (cpix_s2)
  );

  // GROUP ASSEMBLY
  // The last group of a line repeats its last source pixel, and its prev(x), up to three pixels.
  logic           [PIXEL_CNT_W-1:0] assembly_count;
  hsr_cpix_t      [            1:0] assembly_pix;
  hsr_cpix_t      [            1:0] assembly_above;
  logic                             assembly_line_first;
  logic                             assembly_frame_first;
  logic                             assembly_parity;
  logic                             assembly_row_first;
  logic                             assembly_row_early;
  hsr_cpix_t                        assembly_prev_last;  // last pixel of the previous group
  hsr_cpix_t                        assembly_above_last;  // its prev(x)
  hsr_cpix_t      [    BP_HIST-1:0] assembly_hist;  // src(3n - 1) onwards
  hsr_cpix_t      [    BP_HIST-1:0] assembly_hist_next;
  logic                             assembly_complete;
  logic                             assembly_take;
  enc_src_group_t                   assembly_group;
  logic                             flat_free;

  // line position
  logic           [   HEIGHT_W-1:0] row_line;  // line of the slice row being assembled
  logic           [   HEIGHT_W-1:0] row_line_next;
  logic           [            1:0] line_group_next;  // index of the next group, saturating
  logic           [            1:0] line_group_now;
  logic                             row_first_now;
  /* verilator lint_off UNUSEDSIGNAL */
  hsr_cfg_t                         s2_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign assembly_complete = (assembly_count == PIXEL_CNT_W'(2)) | marks_s2.line_last;
  assign assembly_accept = pix_valid_s2 & (~assembly_complete | flat_free);
  assign assembly_take = ~stall & assembly_accept;

  assign lb_rd_line_start = assembly_take & marks_s2.line_first;
  assign lb_rd_next = assembly_take;

  assign s2_cfg = cfg_bank[marks_s2.parity];

  always_comb begin
    if (marks_s2.frame_first) row_line_next = '0;
    else if (row_line == s2_cfg.slice_height - 1'b1) row_line_next = '0;
    else row_line_next = row_line + 1'b1;
    row_first_now  = marks_s2.line_first ? (row_line_next == '0) : (row_line == '0);
    line_group_now = marks_s2.line_first ? 2'd0 : line_group_next;
  end

  always_comb begin
    assembly_group = '0;
    assembly_group.pix[0] = (assembly_count == '0) ? cpix_s2 : assembly_pix[0];
    assembly_group.pix[1] = (assembly_count == PIXEL_CNT_W'(2)) ? assembly_pix[1] : cpix_s2;
    assembly_group.pix[2] = cpix_s2;
    assembly_group.above[0] = (assembly_count == '0) ? lb_rd_pix : assembly_above[0];
    assembly_group.above[1] = (assembly_count == PIXEL_CNT_W'(2)) ? assembly_above[1] : lb_rd_pix;
    assembly_group.above[2] = lb_rd_pix;
    assembly_group.pixels = assembly_count + 1'b1;
    assembly_group.line_first = (assembly_count == '0) ? marks_s2.line_first : assembly_line_first;
    assembly_group.frame_first = (assembly_count == '0) ? marks_s2.frame_first : assembly_frame_first;
    assembly_group.parity = (assembly_count == '0) ? marks_s2.parity : assembly_parity;
    assembly_group.row_first = (assembly_count == '0) ? row_first_now : assembly_row_first;
    assembly_group.row_early = (assembly_count == '0) ? (row_first_now & (line_group_now != 2'd3)) :
        assembly_row_early;
    assembly_group.line_last = marks_s2.line_last;
    assembly_group.above_left = assembly_group.line_first ? assembly_group.above[0] :
        assembly_above_last;
  end

  // Offsets that reach before x = 0 read src(0), so group 0 fills the history with it.
  always_comb begin
    assembly_hist_next[0] = assembly_group.pix[2];
    assembly_hist_next[1] = assembly_group.pix[1];
    assembly_hist_next[2] = assembly_group.pix[0];
    for (int j = 3; j < BP_HIST; j++) begin
      assembly_hist_next[j] = assembly_group.line_first ? assembly_group.pix[0] :
          assembly_hist[j-3];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assembly_count  <= '0;
      row_line        <= '0;
      line_group_next <= '0;
    end else if (assembly_take) begin
      assembly_count <= assembly_complete ? '0 : assembly_count + 1'b1;
      if (marks_s2.line_first) begin
        row_line <= row_line_next;
      end
      if (assembly_count == '0) begin
        line_group_next <= (line_group_now == 2'd3) ? 2'd3 : line_group_now + 1'b1;
      end
    end
  end

  // FLATNESS THRESHOLD
  // The level of the PQ table is the top three bits of the largest luma sample, which is the
  // largest of the samples' own top bits. Each pixel's top bits are formed as it arrives and
  // held with it, so the group only takes their maximum. Every group but a line's first lies in
  // one frame with the pixel before it, so the arriving pixel's bank gives its shift.
  localparam int unsigned LEVEL_W = 3;

  logic [  THR_W-1:0]              assembly_threshold;
  logic [LEVEL_W-1:0]              in_top;  // of cpix_s2
  logic [        1:0][LEVEL_W-1:0] assembly_top;  // of assembly_pix
  logic [LEVEL_W-1:0]              assembly_prev_top;  // of assembly_prev_last

  /* verilator lint_off UNUSEDSIGNAL */
  logic [ LUMA_W-1:0]              in_top_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_top_wide = cpix_s2.c0 >> bank_level_shift[marks_s2.parity];
  assign in_top = in_top_wide[LEVEL_W-1:0];

  always_comb begin
    logic [GROUP_PIXELS:0][LEVEL_W-1:0] top;
    logic [LEVEL_W-1:0] top_max_a;
    logic [LEVEL_W-1:0] top_max_b;
    logic [LEVEL_W-1:0] top_max;
    top[0] = (assembly_count == '0) ? in_top : assembly_top[0];
    top[1] = (assembly_count == PIXEL_CNT_W'(2)) ? assembly_top[1] : in_top;
    top[2] = in_top;
    top[GROUP_PIXELS] = assembly_prev_top;
    top_max_a = (top[1] > top[0]) ? top[1] : top[0];
    top_max_b = (top[3] > top[2]) ? top[3] : top[2];
    top_max = (top_max_b > top_max_a) ? top_max_b : top_max_a;
    assembly_threshold = bank_threshold[assembly_group.parity][top_max];
  end

  always_ff @(posedge clk) begin
    if (assembly_take) begin
      if (assembly_complete) begin
        assembly_prev_last  <= cpix_s2;
        assembly_prev_top   <= in_top;
        assembly_above_last <= lb_rd_pix;
        assembly_hist       <= assembly_hist_next;
      end else begin
        assembly_pix[assembly_count[0]]   <= cpix_s2;
        assembly_top[assembly_count[0]]   <= in_top;
        assembly_above[assembly_count[0]] <= lb_rd_pix;
      end
      if (assembly_count == '0) begin
        assembly_line_first  <= marks_s2.line_first;
        assembly_frame_first <= marks_s2.frame_first;
        assembly_parity      <= marks_s2.parity;
        assembly_row_first   <= row_first_now;
        assembly_row_early   <= row_first_now & (line_group_now != 2'd3);
      end
    end
  end

  // FLATNESS AND SOURCE PREDICTIONS
  logic flat_valid;
  enc_src_group_t flat_group;
  hsr_cpix_t flat_prev;
  hsr_cpix_t [BP_HIST-1:0] flat_hist;
  logic [THR_W-1:0] flat_threshold;
  logic [NUM_COMP-1:0][SAMPLE_W-1:0] flat_edge;  // prediction of x = 0
  logic flat_move;
  logic flat_result;
  logic [NUM_COMP-1:0][GROUP_PIXELS-1:0][RES_W-1:0] flat_dpcm_error;
  // carry-save sum of each pixel's three differences, offset o at o - 1
  logic [BP_OFFSET_MAX-1:0][GROUP_PIXELS-1:0][1:0][SAD_W-1:0] flat_part;
  logic sum_free;

  assign flat_free = ~flat_valid | flat_move;
  assign flat_move = flat_valid & sum_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flat_valid <= 1'b0;
    end else if (!stall) begin
      if (assembly_accept && assembly_complete) flat_valid <= 1'b1;
      else if (flat_move) flat_valid <= 1'b0;
    end
  end

  // Group 0 of a line takes src(0) for the whole history.
  always_ff @(posedge clk) begin
    if (assembly_take && assembly_complete) begin
      flat_group <= assembly_group;
      flat_prev <= assembly_prev_last;
      flat_threshold <= assembly_threshold;
      flat_edge <= edge_prediction(
          bank_mid, assembly_group.parity, assembly_group.row_first, assembly_group.above[0]
      );
      for (int j = 0; j < BP_HIST; j++) begin
        flat_hist[j] <= assembly_group.line_first ? assembly_group.pix[0] : assembly_hist[j];
      end
    end
  end

  // Every ordered pair of the four samples is compared with the threshold, which is the same as
  // max - min > threshold without the serial maximum and minimum.
  always_comb begin
    flat_result = ~flat_group.line_first;
    for (int k = 0; k < NUM_COMP; k++) begin
      logic [GROUP_PIXELS:0][SAMPLE_W-1:0] sample;
      logic [GROUP_PIXELS:0][  SAMPLE_W:0] reach;  // sample + threshold
      for (int i = 0; i < GROUP_PIXELS; i++) begin
        sample[i] = cpix_comp(flat_group.pix[i], k);
      end
      sample[GROUP_PIXELS] = cpix_comp(flat_prev, k);
      for (int j = 0; j <= GROUP_PIXELS; j++) begin
        reach[j] = (SAMPLE_W + 1)'(sample[j]) + (SAMPLE_W + 1)'(flat_threshold);
      end
      for (int i = 0; i <= GROUP_PIXELS; i++) begin
        for (int j = 0; j <= GROUP_PIXELS; j++) begin
          if (i != j && (SAMPLE_W + 1)'(sample[i]) > reach[j]) flat_result = 1'b0;
        end
      end
    end
  end

  // DPCM with source pixels on the left, and the absolute differences of every offset summed by
  // pixel
  always_comb begin
    hsr_cpix_t [BP_HIST-1:0] hist;
    logic [NUM_COMP-1:0][SAMPLE_W-1:0] edge_pred;

    edge_pred = flat_edge;
    hist = flat_hist;

    for (int i = 0; i < GROUP_PIXELS; i++) begin
      for (int k = 0; k < NUM_COMP; k++) begin
        res_t src;
        res_t left;
        res_t above;
        res_t above_left;
        src = res_t'(cpix_comp(flat_group.pix[i], k));
        left = res_t'(cpix_comp((i == 0) ? flat_prev : flat_group.pix[(i+2)%3], k));
        above = res_t'(cpix_comp(flat_group.above[i], k));
        above_left =
            res_t'(cpix_comp((i == 0) ? flat_group.above_left : flat_group.above[(i+2)%3], k));
        if (flat_group.line_first && i == 0) flat_dpcm_error[k][i] = src - res_t'(edge_pred[k]);
        else if (flat_group.row_first) flat_dpcm_error[k][i] = src - left;
        else flat_dpcm_error[k][i] = map_error(src, left, above, above_left);
      end
    end

    for (int o = 1; o <= BP_OFFSET_MAX; o++) begin
      for (int i = 0; i < GROUP_PIXELS; i++) begin
        logic [NUM_COMP-1:0][FAST_W-1:0] diff;
        logic [FAST_W-1:0] sum_bits;
        logic [FAST_W-1:0] carry_bits;
        for (int k = 0; k < NUM_COMP; k++) begin
          logic [SAMPLE_W-1:0] src;
          logic [SAMPLE_W-1:0] pred;
          src = cpix_comp(flat_group.pix[i], k);
          if (flat_group.line_first && i == 0) pred = edge_pred[k];
          else pred = cpix_comp(bp_source(flat_group.pix, hist, o, i), k);
          diff[k] = FAST_W'(abs_diff(src, pred));
        end
        // carry-save, added up in the next stage
        sum_bits = diff[0] ^ diff[1] ^ diff[2];
        carry_bits = ((diff[0] & diff[1]) | (diff[0] & diff[2]) | (diff[1] & diff[2])) << 1;
        flat_part[o-1][i][0] = SAD_W'(sum_bits);
        flat_part[o-1][i][1] = SAD_W'(carry_bits);
      end
    end
  end

  // SAD SUMS
  // The sums of each offset are added and ranked here, a stage apart from the differences.
  logic                                                                 sum_valid;
  enc_src_group_t                                                       sum_group;
  hsr_cpix_t      [      BP_HIST-1:0]                                   sum_hist;
  logic           [BP_OFFSET_MAX-1:0][GROUP_PIXELS-1:0][1:0][SAD_W-1:0] sum_part;
  logic           [BP_OFFSET_MAX-1:0][       SAD_W-1:0]                 sum_sad;
  logic           [BP_OFFSET_MAX-1:0]                                   sum_best;  // one-hot
  logic                                                                 sum_move;
  logic                                                                 offset_free;

  assign sum_free = ~sum_valid | sum_move;
  assign sum_move = sum_valid & offset_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else if (!stall) begin
      if (flat_move) sum_valid <= 1'b1;
      else if (sum_move) sum_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall && flat_move) begin
      sum_group            <= flat_group;
      sum_group.flat       <= flat_result;
      sum_group.dpcm_error <= flat_dpcm_error;
      sum_hist             <= flat_hist;
      sum_part             <= flat_part;
    end
  end

  // Least sum first, the smallest offset on a tie.
  always_comb begin
    for (int o = 0; o < BP_OFFSET_MAX; o++) begin
      sum_sad[o] = sum_part[o][0][0] + sum_part[o][0][1] + sum_part[o][1][0] + sum_part[o][1][1] +
          sum_part[o][2][0] + sum_part[o][2][1];
    end
    for (int o = 0; o < BP_OFFSET_MAX; o++) begin
      sum_best[o] = 1'b1;
      for (int other = 0; other < BP_OFFSET_MAX; other++) begin
        if (other < o && sum_sad[other] <= sum_sad[o]) sum_best[o] = 1'b0;
        if (other > o && sum_sad[other] < sum_sad[o]) sum_best[o] = 1'b0;
      end
    end
  end

  // BP OFFSET
  // The residuals of the chosen offset follow.
  logic                               offset_valid;
  enc_src_group_t                     offset_group;
  hsr_cpix_t      [      BP_HIST-1:0] offset_hist;
  logic           [BP_OFFSET_MAX-1:0] offset_best;  // one-hot
  logic                               offset_move;
  logic                               queue_room;
  enc_src_group_t                     offset_out;

  assign offset_free = ~offset_valid | offset_move;
  assign offset_move = offset_valid & queue_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_valid <= 1'b0;
    end else if (!stall) begin
      if (sum_move) offset_valid <= 1'b1;
      else if (offset_move) offset_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall && sum_move) begin
      offset_group <= sum_group;
      offset_hist  <= sum_hist;
      offset_best  <= sum_best;
    end
  end

  always_comb begin
    hsr_cpix_t [BP_HIST-1:0] hist;
    logic [NUM_COMP-1:0][SAMPLE_W-1:0] edge_pred;

    edge_pred = edge_prediction(bank_mid, offset_group.parity, offset_group.row_first,
                                offset_group.above[0]);
    hist = offset_hist;

    offset_out = offset_group;
    offset_out.bp_offset = '0;
    for (int o = 1; o <= BP_OFFSET_MAX; o++) begin
      if (offset_best[o-1]) offset_out.bp_offset = offset_out.bp_offset | BP_OFFSET_W'(o);
    end
    for (int i = 0; i < GROUP_PIXELS; i++) begin
      hsr_cpix_t source;
      source = '0;
      for (int o = 1; o <= BP_OFFSET_MAX; o++) begin
        if (offset_best[o-1]) source = source | bp_source(offset_group.pix, hist, o, i);
      end
      for (int k = 0; k < NUM_COMP; k++) begin
        logic [SAMPLE_W-1:0] pred;
        if (offset_group.line_first && i == 0) pred = edge_pred[k];
        else pred = cpix_comp(source, k);
        offset_out.bp_error[k][i] = res_t'(cpix_comp(offset_group.pix[i], k)) - res_t'(pred);
      end
    end
  end

  // GROUP QUEUE
  enc_src_group_t queue_entry[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] queue_valid;
  logic queue_pop;

  assign queue_pop  = head_pop & ~stall;
  assign queue_room = ~queue_valid[QUEUE_DEPTH-1] | queue_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid <= '0;
    end else if (!stall) begin
      case ({
        offset_move, queue_pop
      })
        2'b10:   queue_valid <= {queue_valid[QUEUE_DEPTH-2:0], 1'b1};
        2'b01:   queue_valid <= {1'b0, queue_valid[QUEUE_DEPTH-1:1]};
        default: ;
      endcase
    end
  end

  // Entries fill from index 0 and the head is entry 0.
  always_ff @(posedge clk) begin
    if (!stall) begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (queue_pop) begin
          if (offset_move && (i == QUEUE_DEPTH - 1 ? 1'b1 : !queue_valid[i+1]) && queue_valid[i]) begin
            queue_entry[i] <= offset_out;
          end else if (i < QUEUE_DEPTH - 1) begin
            queue_entry[i] <= queue_entry[(i+1)%QUEUE_DEPTH];
          end
        end else if (offset_move && !queue_valid[i] && (i == 0 || queue_valid[(i+QUEUE_DEPTH-1)%QUEUE_DEPTH])) begin
          queue_entry[i] <= offset_out;
        end
      end
    end
  end

  assign head_valid = queue_valid[0];
  assign head       = queue_entry[0];
  assign next_valid = queue_valid[1];
  assign next       = queue_entry[1];

endmodule
