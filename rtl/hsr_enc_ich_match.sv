// Colour history of the encoder and the match of each group against it, ready for the decision.
module hsr_enc_ich_match
  import hsr_pkg::*;
  import hsr_enc_core_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input hsr_cfg_t cfg_bank[2],
    input logic stall,
    // groups waiting for the decision
    input logic head_valid,
    input enc_src_group_t head,
    input logic next_valid,
    input enc_src_group_t next,
    // decision
    input logic decide_fire,
    input logic decide_row_start,  // decided group opens a slice row
    input logic [QP_W-1:0] decide_qp,
    output logic match_ready,  // the head has been matched
    output logic match_found,  // every pixel has an entry at decide_qp
    output logic [GROUP_PIXELS-1:0][ICH_INDEX_W-1:0] match_index,
    output hsr_cpix_t [GROUP_PIXELS-1:0] match_pix,
    // reconstructed pixels from the loop, in order
    input logic push_en,
    input hsr_cpix_t push_pix,
    input logic push_last  // third pixel of a group
);

  localparam int unsigned PAIRS = ICH_ENTRIES * (ICH_ENTRIES - 1) / 2;
  localparam int unsigned DIFF_W = CHROMA_W;
  localparam int unsigned MATCH_SAD_W = DIFF_W + 2;
  localparam int unsigned CODE_W = $clog2(DIFF_W + 2);
  localparam int unsigned CODES = DIFF_W + 2;
  localparam int unsigned MIN_QP_W = QP_W + 1;
  localparam int unsigned LAG_W = 3;

  typedef logic signed [LAG_W-1:0] lag_t;

  // Index of the pair (i, j), i < j, in the triangle of comparisons.
  function automatic int unsigned pair_index(input int unsigned i, input int unsigned j);
    return i * ICH_ENTRIES - (i * (i + 1)) / 2 + (j - i - 1);
  endfunction

  // Thermometer of a difference x = |a - b| against the powers of two, bit p set when x > 2^p,
  // from w = x - 1 when a > b and w = x otherwise. Its count is the ceiling of log2(x), and one
  // more bit for x > 0 makes the code of the difference.
  function automatic logic [DIFF_W-1:0] above_powers(input logic [DIFF_W-1:0] w,
                                                     input logic greater);
    logic [DIFF_W-1:0] upper_any;  // w[DIFF_W-1:p] not zero
    logic [DIFF_W-1:0] lower_any;  // w[p:0] not zero
    logic [DIFF_W-1:0] above;
    upper_any[DIFF_W-1] = w[DIFF_W-1];
    for (int p = DIFF_W - 2; p >= 0; p--) upper_any[p] = upper_any[p+1] | w[p];
    lower_any[0] = w[0];
    for (int p = 1; p < DIFF_W; p++) lower_any[p] = lower_any[p-1] | w[p];
    for (int p = 0; p < DIFF_W; p++) begin
      logic higher;  // x >= 2^(p+1)
      logic between;  // 2^p < x < 2^(p+1)
      higher   = (p + 1 < DIFF_W) ? upper_any[p+1] : 1'b0;
      between  = (p > 0) ? w[p] & lower_any[p-1] : 1'b0;
      above[p] = greater ? upper_any[p] : higher | between;
    end
    return above;
  endfunction

  function automatic logic [CODE_W-1:0] count_ones(input logic [DIFF_W:0] bits);
    logic [CODE_W-1:0] total;
    total = '0;
    for (int p = 0; p <= DIFF_W; p++) total = total + CODE_W'(bits[p]);
    return total;
  endfunction

  // Lowest QP that admits a difference code in component k: the code c > 0 needs the shift
  // c - 1 + ICH_SHIFT, which is QP / 2 for luma and (QP + 1) / 2 for chroma, clamped at the
  // width less one. A code past the clamp is never admitted and gets the all-ones value.
  function automatic logic [MIN_QP_W-1:0] code_min_qp(input int unsigned code,
                                                      input logic [1:0] ich_shift,
                                                      input logic [3:0] bits, input int unsigned k);
    logic [MIN_QP_W-1:0] shift;
    if (code == 0) return '0;
    shift = MIN_QP_W'(code - 1) + MIN_QP_W'(ich_shift);
    if (shift > MIN_QP_W'(bits - 1'b1)) return '1;
    if (shift == '0) return '0;
    return (k == 0) ? {shift[MIN_QP_W-2:0], 1'b0} : {shift[MIN_QP_W-2:0], 1'b0} - 1'b1;
  endfunction

  // HISTORY
  logic                        ich_clear;
  logic                        ich_start;
  hsr_cpix_t [ICH_ENTRIES-1:0] entry_pix;
  logic      [ICH_ENTRIES-1:0] entry_valid;

  assign ich_clear = decide_fire & decide_row_start;

  hsr_ich u_ich (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (ich_clear),
      .group_start(ich_start),
      .push_en    (push_en),
      .push_pix   (push_pix),
      .entry_pix  (entry_pix),
      .entry_valid(entry_valid)
  );

  // GROUP START
  // A group starts once the group before it is decided and group n-2 is in the history's queue.
  // The first groups of a slice row cannot use the history, so they are decided without waiting
  // for their start, which may then lag behind.
  lag_t                       start_lag;  // groups started minus groups decided
  lag_t                       start_lag_after;
  logic           [LAG_W-1:0] start_unpushed;  // decided groups not yet pushed
  logic           [      1:0] start_seen;  // groups started in the slice row, saturating
  logic           [      1:0] start_busy;  // history updates still running
  logic                       start_release;
  logic                       start_source_ok;
  logic                       start_release_ok;
  logic                       start_source_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  enc_src_group_t             start_source;  // pixels, markers and bank only
  /* verilator lint_on UNUSEDSIGNAL */

  assign start_lag_after = start_lag - lag_t'(decide_fire);
  assign start_source = decide_fire ? next : head;
  assign start_source_valid = decide_fire ? next_valid : head_valid;
  assign start_release = (start_seen == 2'd2);

  always_comb begin
    start_source_ok = 1'b0;
    if (start_lag_after < 0) begin
      start_source_ok = 1'b1;
    end else if (start_lag_after == '0) begin
      start_source_ok = start_source_valid & ~(start_source.line_first & start_source.row_first);
    end
    start_release_ok = ~start_release | ((start_busy == '0) &
        ((start_lag + lag_t'(start_unpushed)) <= lag_t'(1)));
  end

  assign ich_start = ~stall & ~ich_clear & start_source_ok & start_release_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_lag      <= '0;
      start_unpushed <= '0;
      start_seen     <= '0;
      start_busy     <= '0;
    end else begin
      start_lag      <= start_lag_after + lag_t'(ich_start);
      start_unpushed <= start_unpushed + LAG_W'(decide_fire) - LAG_W'(push_last);
      if (ich_clear) start_seen <= '0;
      else if (ich_start && !start_release) start_seen <= start_seen + 1'b1;
      if (ich_clear) start_busy <= '0;
      else if (ich_start && start_release) start_busy <= 2'd2;
      else if (start_busy != '0) start_busy <= start_busy - 1'b1;
    end
  end

  // MATCH STAGE 0
  // The history is read in the start cycle only, because the updates of group n-2 begin right
  // after. The start cycle only registers the pixels, so that its late enable and source select
  // reach few flops, and the differences follow in the next cycle.
  logic                                                      match_age_1;
  logic                                                      match_age_2;
  logic                                                      match_parity;
  logic      [             1:0]                              match_ich_shift;
  hsr_cpix_t [GROUP_PIXELS-1:0]                              match_source;
  hsr_cpix_t [ ICH_ENTRIES-1:0]                              match_entry;
  logic      [ ICH_ENTRIES-1:0]                              match_entry_valid;
  logic      [GROUP_PIXELS-1:0][ICH_ENTRIES-1:0][CODE_W-1:0] match_code_luma;
  logic      [GROUP_PIXELS-1:0][ICH_ENTRIES-1:0][CODE_W-1:0] match_code_chroma;

  always_ff @(posedge clk) begin
    if (ich_start) begin
      match_parity      <= start_source.parity;
      match_ich_shift   <= cfg_bank[start_source.parity].ich_shift;
      match_source      <= start_source.pix;
      match_entry       <= entry_pix;
      match_entry_valid <= entry_valid;
    end
  end

  // MATCH STAGE 1
  // Codes of the luma difference and of the larger chroma difference of every entry, and the
  // order of every pair of entries by (sum, index), which the threshold does not change. The
  // absolute difference is a + ~b, which is one short when a > b, so the carries go into the sum
  // as the missing ones.
  logic [GROUP_PIXELS-1:0][ICH_ENTRIES-1:0][MATCH_SAD_W-1:0] match_sad;
  logic [GROUP_PIXELS-1:0][PAIRS-1:0] match_first_le;  // entry i at least as good as entry j > i
  logic [CODES-1:0][MIN_QP_W-1:0] match_min_qp_luma;
  logic [CODES-1:0][MIN_QP_W-1:0] match_min_qp_chroma;
  logic [GROUP_PIXELS-1:0][ICH_ENTRIES-1:0][CODE_W-1:0] match_code_luma_next;
  logic [GROUP_PIXELS-1:0][ICH_ENTRIES-1:0][CODE_W-1:0] match_code_chroma_next;
  /* verilator lint_off UNUSEDSIGNAL */
  hsr_cfg_t match_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign match_cfg = cfg_bank[match_parity];

  always_comb begin
    for (int i = 0; i < GROUP_PIXELS; i++) begin
      for (int j = 0; j < ICH_ENTRIES; j++) begin
        logic [NUM_COMP-1:0][DIFF_W-1:0] short_diff;  // |a - b| less the carry
        logic [NUM_COMP-1:0]             greater;
        logic [NUM_COMP-1:0][  DIFF_W:0] above;  // nonzero in bit 0
        for (int k = 0; k < NUM_COMP; k++) begin
          logic [DIFF_W:0] sum;
          sum = {1'b0, cpix_comp(match_source[i], k)} + {1'b0, ~cpix_comp(match_entry[j], k)};
          greater[k] = sum[DIFF_W];
          short_diff[k] = greater[k] ? sum[DIFF_W-1:0] : ~sum[DIFF_W-1:0];
          above[k] = {above_powers(short_diff[k], greater[k]), greater[k] | (short_diff[k] != '0)};
        end
        match_sad[i][j] = MATCH_SAD_W'(short_diff[0]) + MATCH_SAD_W'(short_diff[1]) +
            MATCH_SAD_W'(short_diff[2]) + MATCH_SAD_W'(greater[0]) + MATCH_SAD_W'(greater[1]) +
            MATCH_SAD_W'(greater[2]);
        match_code_luma_next[i][j] = count_ones(above[0]);
        match_code_chroma_next[i][j] = count_ones(above[1] | above[2]);
      end
    end
  end

  // The tables follow the bank and ICH_SHIFT of the match and load in every cycle.
  always_ff @(posedge clk) begin
    for (int c = 0; c < CODES; c++) begin
      match_min_qp_luma[c] <= code_min_qp(
          c, match_ich_shift, comp_bits(match_cfg.depth, match_cfg.ycbcr, 0), 0
      );
      match_min_qp_chroma[c] <= code_min_qp(
          c, match_ich_shift, comp_bits(match_cfg.depth, match_cfg.ycbcr, 1), 1
      );
    end
  end

  always_ff @(posedge clk) begin
    if (match_age_1) begin
      match_code_luma   <= match_code_luma_next;
      match_code_chroma <= match_code_chroma_next;
      for (int i = 0; i < GROUP_PIXELS; i++) begin
        for (int a = 0; a < ICH_ENTRIES; a++) begin
          for (int b = a + 1; b < ICH_ENTRIES; b++) begin
            match_first_le[i][pair_index(a, b)] <= (match_sad[i][a] <= match_sad[i][b]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_age_1 <= 1'b0;
      match_age_2 <= 1'b0;
    end else if (ich_start) begin
      match_age_1 <= 1'b1;
      match_age_2 <= 1'b0;
    end else if (decide_fire && start_lag == lag_t'(1)) begin
      match_age_1 <= 1'b0;
      match_age_2 <= 1'b0;
    end else if (match_age_1) begin
      match_age_1 <= 1'b0;
      match_age_2 <= 1'b1;
    end
  end

  // Only the started group that is not yet decided can be the head.
  assign match_ready = match_age_2 & (start_lag == lag_t'(1));

  // THRESHOLD IN THE DECISION CYCLE
  // An entry qualifies when QP(n) admits both of its codes. The best qualifying entry is the one
  // that no other qualifying entry precedes in the stored order.
  logic [CODES-1:0] decide_admit_luma;
  logic [CODES-1:0] decide_admit_chroma;

  always_comb begin
    for (int c = 0; c < CODES; c++) begin
      decide_admit_luma[c]   = (MIN_QP_W'(decide_qp) >= match_min_qp_luma[c]);
      decide_admit_chroma[c] = (MIN_QP_W'(decide_qp) >= match_min_qp_chroma[c]);
    end
  end

  always_comb begin
    match_found = 1'b1;
    for (int i = 0; i < GROUP_PIXELS; i++) begin
      logic [ICH_ENTRIES-1:0] qualify;
      logic [ICH_ENTRIES-1:0] best;
      for (int j = 0; j < ICH_ENTRIES; j++) begin
        qualify[j] = match_entry_valid[j] & decide_admit_luma[match_code_luma[i][j]] &
            decide_admit_chroma[match_code_chroma[i][j]];
      end
      for (int j = 0; j < ICH_ENTRIES; j++) begin
        best[j] = qualify[j];
        for (int other = 0; other < ICH_ENTRIES; other++) begin
          if (other < j && qualify[other] && match_first_le[i][pair_index(other, j)])
            best[j] = 1'b0;
          if (other > j && qualify[other] && !match_first_le[i][pair_index(j, other)]) begin
            best[j] = 1'b0;
          end
        end
      end
      match_index[i] = '0;
      match_pix[i]   = '0;
      for (int j = 0; j < ICH_ENTRIES; j++) begin
        if (best[j]) begin
          match_index[i] = match_index[i] | ICH_INDEX_W'(j);
          match_pix[i]   = match_pix[i] | match_entry[j];
        end
      end
      if (qualify == '0) match_found = 1'b0;
    end
  end

endmodule
