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
    // decision
    input logic decide_fire,
    input logic decide_row_start,  // decided group opens a slice row
    input logic [QP_W-1:0] decide_qp,
    output logic match_ready,  // the head has been matched
    output logic match_found,  // every pixel has an entry at decide_qp
    // entries picked at decide_qp, registered in the cycle after the decision
    output logic [GROUP_PIXELS-1:0][ICH_INDEX_W-1:0] pick_index,
    output hsr_cpix_t [GROUP_PIXELS-1:0] pick_pix,
    // reconstructed pixels from the loop, in order
    input logic push_en,
    input hsr_cpix_t push_pix,
    input logic loop_last  // third pixel of a group leaves the loop
);

  localparam int unsigned DIFF_W = CHROMA_W;
  // A qualifying entry differs by at most 2^11 in luma and 2^12 in each chroma component, so
  // its distortion fits 14 bits. Other entries lose on the flag of the key, whatever their sum.
  localparam int unsigned MATCH_SAD_W = 14;
  localparam int unsigned KEY_W = MATCH_SAD_W + 1;
  localparam int unsigned MIN_QP_W = QP_W + 1;
  localparam int unsigned QUAD = 4;
  localparam int unsigned QUADS = ICH_ENTRIES / QUAD;
  localparam int unsigned OCTETS = QUADS / 2;
  localparam int unsigned OCTET_INDEX_W = $clog2(2 * QUAD);
  localparam int unsigned LAG_W = 3;

  typedef logic signed [LAG_W-1:0] lag_t;
  typedef logic [DIFF_W:0] ladder_t;  // bit 0 for x > 0, bit p + 1 for x > 2^p
  typedef logic [DIFF_W:0][MIN_QP_W-1:0] need_t;  // lowest QP by top place of the ladder

  typedef struct packed {
    logic [KEY_W-1:0]       key;    // not qualified, then the distortion
    logic [ICH_INDEX_W-1:0] index;
  } pick_t;

  // Thermometer of a difference x = |a - b| against the powers of two, bit p set when x > 2^p,
  // from w = x - 1 when a > b and w = x otherwise.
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

  // Lowest QP at which an entry qualifies, before the clamp of the shifts. With the top bit of
  // the ladder at place t, the entry needs the shift t + ICH_SHIFT, which the luma reaches at
  // QP 2s and the chroma at QP 2s - 1, so the chroma takes the odd need when its own ladder is
  // strictly the longer. The needs per place come from the group's ICH_SHIFT, so the entry
  // only selects one. An invalid entry gets the all-ones value, which no QP reaches.
  function automatic logic [MIN_QP_W-1:0] entry_min_qp(input ladder_t luma, input ladder_t chroma,
                                                       input need_t need_even,
                                                       input need_t need_odd, input logic valid);
    ladder_t ladder;
    ladder_t top;
    logic [MIN_QP_W-1:0] even;
    logic [MIN_QP_W-1:0] odd;
    ladder = luma | chroma;
    top = ladder & ~(ladder >> 1);
    even = '0;
    odd = '0;
    for (int t = 0; t <= DIFF_W; t++) begin
      if (top[t]) begin
        even = even | need_even[t];
        odd  = odd | need_odd[t];
      end
    end
    if (!valid) return '1;
    return ((chroma & ~luma) != '0) ? odd : even;
  endfunction

  function automatic pick_t pick_better(input pick_t low, input pick_t high);
    return (low.key <= high.key) ? low : high;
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
  // A group starts once the group before it is decided and group n-2 has left the loop. The
  // first groups of a slice row cannot use the history, so they are decided without waiting
  // for their start, which may then lag behind. No group starts in a decision cycle, because
  // the pick of the decided group reads the entries of stage 0 in the next cycle.
  lag_t                       start_lag;  // groups started minus groups decided
  lag_t                       start_lag_after;
  logic           [LAG_W-1:0] start_unpushed;  // decided groups still in the loop
  logic           [      1:0] start_seen;  // groups started in the slice row, saturating
  logic           [      1:0] start_busy;  // history updates still running
  logic                       start_release;
  logic                       start_source_ok;
  logic                       start_release_ok;
  /* verilator lint_off UNUSEDSIGNAL */
  enc_src_group_t             start_source;  // pixels, markers and bank only
  hsr_cfg_t                   start_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign start_source = head;
  assign start_cfg = cfg_bank[start_source.parity];

  assign start_lag_after = start_lag - lag_t'(decide_fire);
  assign start_release = (start_seen == 2'd2);

  always_comb begin
    start_source_ok = 1'b0;
    if (start_lag < 0) begin
      start_source_ok = 1'b1;
    end else if (start_lag == '0) begin
      start_source_ok = head_valid & ~(start_source.line_first & start_source.row_first);
    end
    start_release_ok = ~start_release | ((start_busy == '0) &
        ((start_lag + lag_t'(start_unpushed)) <= lag_t'(1)));
  end

  assign ich_start = ~stall & ~decide_fire & start_source_ok & start_release_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_lag      <= '0;
      start_unpushed <= '0;
      start_seen     <= '0;
      start_busy     <= '0;
    end else begin
      start_lag      <= start_lag_after + lag_t'(ich_start);
      start_unpushed <= start_unpushed + LAG_W'(decide_fire) - LAG_W'(loop_last);
      if (ich_clear) start_seen <= '0;
      else if (ich_start && !start_release) start_seen <= start_seen + 1'b1;
      if (ich_clear) start_busy <= '0;
      else if (ich_start && start_release) start_busy <= 2'd2;
      else if (start_busy != '0) start_busy <= start_busy - 1'b1;
    end
  end

  // MATCH STAGE 0
  // The history is read in the start cycle only, because the updates of group n-2 begin right
  // after. The start cycle only registers the pixels, so that its late enable reaches few flops,
  // and the differences follow in the next cycle.
  //
  // The shifts stop at the width less one. Holding QP(n) at a cap has the same effect on the
  // lowest QPs, because a luma need is even and a chroma need odd. The cap is 2b - 1 for YCoCg
  // and 2b - 2 for YCbCr, b being the luma width.
  logic                         match_age_1;
  logic                         match_age_2;
  logic      [             1:0] match_ich_shift;
  logic      [    MIN_QP_W-1:0] match_qp_cap;
  hsr_cpix_t [GROUP_PIXELS-1:0] match_source;
  hsr_cpix_t [ ICH_ENTRIES-1:0] match_entry;
  logic      [ ICH_ENTRIES-1:0] match_entry_valid;
  always_ff @(posedge clk) begin
    if (ich_start) begin
      match_ich_shift <= start_cfg.ich_shift;
      match_qp_cap <= (MIN_QP_W'(comp_bits(
          start_cfg.depth, start_cfg.ycbcr, 0
      )) << 1) - (start_cfg.ycbcr ? MIN_QP_W'(2) : MIN_QP_W'(1));
      match_source <= start_source.pix;
      match_entry <= entry_pix;
      match_entry_valid <= entry_valid;
    end
  end

  // MATCH STAGE 1
  // Per pixel and entry the L1 distortion and the lowest QP at which the entry qualifies. The
  // absolute difference is a + ~b, which is one short when a > b, so the carries go into the sum
  // as the missing ones. Stage 0 holds until the next start, so these registers load in every
  // cycle and keep the values of the matched group until then.
  logic [GROUP_PIXELS-1:0][ICH_ENTRIES-1:0][MATCH_SAD_W-1:0] match_sad;
  logic [GROUP_PIXELS-1:0][ICH_ENTRIES-1:0][MIN_QP_W-1:0] match_min_qp;
  logic [GROUP_PIXELS-1:0][ICH_ENTRIES-1:0][MATCH_SAD_W-1:0] match_sad_next;
  logic [GROUP_PIXELS-1:0][ICH_ENTRIES-1:0][MIN_QP_W-1:0] match_min_qp_next;
  need_t match_need_even;
  need_t match_need_odd;

  always_comb begin
    for (int t = 0; t <= DIFF_W; t++) begin
      logic [MIN_QP_W-1:0] shift;
      shift = MIN_QP_W'(t) + MIN_QP_W'(match_ich_shift);
      match_need_even[t] = shift << 1;
      match_need_odd[t] = (shift == '0) ? '0 : (shift << 1) - 1'b1;
    end
  end

  always_comb begin
    for (int i = 0; i < GROUP_PIXELS; i++) begin
      for (int j = 0; j < ICH_ENTRIES; j++) begin
        logic    [NUM_COMP-1:0][DIFF_W-1:0] short_diff;  // |a - b| less the carry
        logic    [NUM_COMP-1:0]             greater;
        ladder_t [NUM_COMP-1:0]             ladder;
        for (int k = 0; k < NUM_COMP; k++) begin
          logic [DIFF_W:0] sum;
          sum = {1'b0, cpix_comp(match_source[i], k)} + {1'b0, ~cpix_comp(match_entry[j], k)};
          greater[k] = sum[DIFF_W];
          short_diff[k] = greater[k] ? sum[DIFF_W-1:0] : ~sum[DIFF_W-1:0];
          ladder[k] = {above_powers(short_diff[k], greater[k]), greater[k] | (short_diff[k] != '0)};
        end
        match_sad_next[i][j] = MATCH_SAD_W'(short_diff[0]) + MATCH_SAD_W'(short_diff[1]) +
            MATCH_SAD_W'(short_diff[2]) + MATCH_SAD_W'(greater[0]) + MATCH_SAD_W'(greater[1]) +
            MATCH_SAD_W'(greater[2]);
        match_min_qp_next[i][j] = entry_min_qp(ladder[0], ladder[1] | ladder[2], match_need_even,
                                               match_need_odd, match_entry_valid[j]);
      end
    end
  end

  always_ff @(posedge clk) begin
    match_sad    <= match_sad_next;
    match_min_qp <= match_min_qp_next;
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

  // FEASIBILITY IN THE DECISION CYCLE
  // An entry qualifies when QP(n), held at the cap, reaches its lowest QP, and a pixel has an
  // entry when any of them qualifies. The compares start from flops, and QP(n) comes early
  // enough in the cycle for one compare and the OR of 32.
  logic [GROUP_PIXELS-1:0][ICH_ENTRIES-1:0] decide_qualify;
  logic [MIN_QP_W-1:0] decide_qp_capped;

  assign decide_qp_capped = (MIN_QP_W'(decide_qp) > match_qp_cap) ? match_qp_cap :
      MIN_QP_W'(decide_qp);

  always_comb begin
    match_found = 1'b1;
    for (int i = 0; i < GROUP_PIXELS; i++) begin
      for (int j = 0; j < ICH_ENTRIES; j++) begin
        decide_qualify[i][j] = (match_min_qp[i][j] <= decide_qp_capped);
      end
      if (decide_qualify[i] == '0) match_found = 1'b0;
    end
  end

  // The first three rounds of the pick are settled here and registered with the decision. The
  // order of the distortions inside each quad needs no QP, so all six compares run from the
  // flops beside the qualify compares, and the winner of a quad is the entry that beats its
  // three neighbours. Two quad winners then meet in one compare of their keys.
  logic [GROUP_PIXELS-1:0][OCTETS-1:0][OCTET_INDEX_W-1:0] decide_octet_index;
  logic [GROUP_PIXELS-1:0][OCTETS-1:0] decide_octet_qualify;

  always_comb begin
    for (int i = 0; i < GROUP_PIXELS; i++) begin
      pick_t [QUADS-1:0] quad_best;
      for (int q = 0; q < QUADS; q++) begin
        logic [QUAD-1:0][QUAD-1:0] beats;  // entry a wins against entry b
        logic [QUAD-1:0] wins;
        for (int a = 0; a < QUAD; a++) begin
          for (int b = 0; b < QUAD; b++) begin
            logic a_qualify;
            logic b_qualify;
            a_qualify = decide_qualify[i][QUAD*q+a];
            b_qualify = decide_qualify[i][QUAD*q+b];
            if (a < b) begin
              beats[a][b] = (a_qualify & ~b_qualify) | ((a_qualify == b_qualify) &
                  (match_sad[i][QUAD*q+a] <= match_sad[i][QUAD*q+b]));
            end else if (a > b) begin
              beats[a][b] = (a_qualify & ~b_qualify) | ((a_qualify == b_qualify) &
                  (match_sad[i][QUAD*q+a] < match_sad[i][QUAD*q+b]));
            end else begin
              beats[a][b] = 1'b1;
            end
          end
          wins[a] = &beats[a];
        end
        quad_best[q] = '0;
        for (int a = 0; a < QUAD; a++) begin
          if (wins[a]) begin
            quad_best[q].key = quad_best[q].key |
                {~decide_qualify[i][QUAD*q+a], match_sad[i][QUAD*q+a]};
            quad_best[q].index = quad_best[q].index | ICH_INDEX_W'(QUAD * q + a);
          end
        end
      end
      for (int o = 0; o < OCTETS; o++) begin
        pick_t octet_best;
        octet_best = pick_better(quad_best[2*o], quad_best[2*o+1]);
        decide_octet_index[i][o] = OCTET_INDEX_W'(octet_best.index);
        decide_octet_qualify[i][o] = ~octet_best.key[KEY_W-1];
      end
    end
  end

  // PICK AFTER THE DECISION
  // A 32-way minimum of (not qualified, distortion) with the lowest index on a tie picks each
  // pixel's entry. Its last two rounds run in the cycle after the decision, on the stage 1
  // registers, which still hold the decided group because no group starts in a decision cycle,
  // and carry the key and the index only. The next group may start in the pick cycle and load
  // stage 0, so the entries are copied with the pick, and the picked pixels are read from the
  // copy by the registered indices until the next pick. The loop takes pixel 0's entry a cycle
  // late (see hsr_enc_loop).
  logic                                                        pick_load;
  logic      [GROUP_PIXELS-1:0][OCTETS-1:0][OCTET_INDEX_W-1:0] pick_octet_index;
  logic      [GROUP_PIXELS-1:0][OCTETS-1:0]                    pick_octet_qualify;
  pick_t     [GROUP_PIXELS-1:0]                                pick_best;
  hsr_cpix_t [ ICH_ENTRIES-1:0]                                pick_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_load <= 1'b0;
    end else begin
      pick_load <= decide_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (decide_fire) begin
      pick_octet_index   <= decide_octet_index;
      pick_octet_qualify <= decide_octet_qualify;
    end
  end

  always_comb begin
    for (int i = 0; i < GROUP_PIXELS; i++) begin
      pick_t [OCTETS-1:0] round;
      for (int o = 0; o < OCTETS; o++) begin
        logic [ICH_INDEX_W-1:0] index;
        index = {(ICH_INDEX_W - OCTET_INDEX_W)'(o), pick_octet_index[i][o]};
        round[o].key = {~pick_octet_qualify[i][o], match_sad[i][index]};
        round[o].index = index;
      end
      for (int width = OCTETS / 2; width >= 1; width = width / 2) begin
        for (int o = 0; o < width; o++) round[o] = pick_better(round[2*o], round[2*o+1]);
      end
      pick_best[i] = round[0];
    end
  end

  always_ff @(posedge clk) begin
    if (pick_load) begin
      for (int i = 0; i < GROUP_PIXELS; i++) begin
        pick_index[i] <= pick_best[i].index;
      end
      pick_entry <= match_entry;
    end
  end

  always_comb begin
    for (int i = 0; i < GROUP_PIXELS; i++) begin
      pick_pix[i] = pick_entry[pick_index[i]];
    end
  end

endmodule
