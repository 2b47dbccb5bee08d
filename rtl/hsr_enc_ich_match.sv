// Colour history of the encoder and the match of each group, one pixel a cycle, ready for the decision.
module hsr_enc_ich_match
  import hsr_pkg::*;
  import hsr_enc_core_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input hsr_cfg_t cfg_bank[2],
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
    // entries picked at decide_qp, registered in the cycle after the decision
    output logic [GROUP_PIXELS-1:0][ICH_INDEX_W-1:0] pick_index,
    output hsr_cpix_t [GROUP_PIXELS-1:0] pick_pix,
    // reconstructed pixels from the loop, in order
    input logic push_en,
    input hsr_cpix_t push_pix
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

  typedef struct packed {
    logic [KEY_W-1:0]       key;
    logic [ICH_INDEX_W-1:0] index;
    hsr_cpix_t              pix;
  } pick_pix_t;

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

  function automatic pick_pix_t pick_pix_better(input pick_pix_t low, input pick_pix_t high);
    return (low.key <= high.key) ? low : high;
  endfunction

  // HISTORY
  logic                        ich_clear;
  logic                        ich_copy;
  logic                        ich_settled;
  hsr_cpix_t [ICH_ENTRIES-1:0] entry_pix;
  logic      [ICH_ENTRIES-1:0] entry_valid;

  assign ich_clear = decide_fire & decide_row_start;

  hsr_enc_ich u_ich (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (ich_clear),
      .copy       (ich_copy),
      .push_en    (push_en),
      .push_pix   (push_pix),
      .settled    (ich_settled),
      .entry_pix  (entry_pix),
      .entry_valid(entry_valid)
  );

  // COPY
  // Group n copies the history after group n-3 once group n-2 is decided, the copy of group n-1
  // is read for the last time and every released pixel has been applied. The copy releases the
  // pixels of group n-2. Group n is the next group while n-1 waits for its decision, and the head
  // after it. The first group of a slice row copies only once decided, so that every copy of the
  // row follows the clear. The first three groups of a row and any group already decided are not
  // matched.
  lag_t                 copy_lag;  // groups copied minus groups decided
  logic                 copy_source_ok;
  logic                 copy_calc;
  logic           [1:0] calc_left;  // pixels of the copied group not yet matched
  /* verilator lint_off UNUSEDSIGNAL */
  enc_src_group_t       copy_source;  // pixels, markers and bank only
  hsr_cfg_t             copy_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign copy_source = (copy_lag == lag_t'(1)) ? next : head;
  assign copy_cfg = cfg_bank[copy_source.parity];

  always_comb begin
    copy_source_ok = 1'b0;
    if (copy_lag < 0) begin
      copy_source_ok = 1'b1;
    end else if (copy_lag == '0) begin
      copy_source_ok = head_valid & ~(head.line_first & head.row_first);
    end else if (copy_lag == lag_t'(1)) begin
      copy_source_ok = next_valid & ~(next.line_first & next.row_first);
    end
  end

  assign ich_copy  = copy_source_ok & (calc_left <= 2'd1) & ich_settled;
  assign copy_calc = ~copy_lag[LAG_W-1] & ~copy_source.row_early;

  hsr_cpix_t [ICH_ENTRIES-1:0] copy_entry;
  logic      [ICH_ENTRIES-1:0] copy_entry_valid;
  hsr_cpix_t [ICH_ENTRIES-1:0] held_entry;  // the copy before, for the pick

  always_ff @(posedge clk) begin
    if (ich_copy) begin
      copy_entry       <= entry_pix;
      copy_entry_valid <= entry_valid;
      held_entry       <= copy_entry;
    end
  end

  // MATCH
  // One pixel a cycle against the copy, from flops. The results of the first pixel replace those
  // of the group before, so they wait for its decision, which may fall in the same cycle.
  //
  // The shifts stop at the width less one. Holding QP(n) at a cap has the same effect on the
  // lowest QPs, because a luma need is even and a chroma need odd. The cap is 2b - 1 for YCoCg
  // and 2b - 2 for YCbCr, b being the luma width.
  logic                                          calc_write;
  hsr_cpix_t [GROUP_PIXELS-1:0]                  calc_source;
  hsr_cpix_t                                     calc_pixel_upper;  // calc_source[0] again
  logic      [             1:0]                  calc_ich_shift;
  logic      [    MIN_QP_W-1:0]                  calc_qp_cap;
  logic      [ ICH_ENTRIES-1:0][MATCH_SAD_W-1:0] calc_sad;
  logic      [ ICH_ENTRIES-1:0][   MIN_QP_W-1:0] calc_min_qp;
  need_t                                         calc_need_even;
  need_t                                         calc_need_odd;

  assign calc_write = (calc_left != '0) &
      ((calc_left != 2'(GROUP_PIXELS)) | (copy_lag != lag_t'(2)) | decide_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_lag    <= '0;
      calc_left   <= '0;
      match_ready <= 1'b0;
    end else begin
      copy_lag <= copy_lag + lag_t'(ich_copy) - lag_t'(decide_fire);
      if (ich_copy && copy_calc) begin
        calc_left <= 2'(GROUP_PIXELS);
      end else if (calc_write) begin
        calc_left <= calc_left - 1'b1;
      end
      if (decide_fire) begin
        match_ready <= 1'b0;
      end else if (calc_write && (calc_left == 2'd1)) begin
        match_ready <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ich_copy && copy_calc) begin
      calc_source <= copy_source.pix;
      calc_pixel_upper <= copy_source.pix[0];
      calc_ich_shift <= copy_cfg.ich_shift;
      calc_qp_cap <= (MIN_QP_W'(comp_bits(
          copy_cfg.depth, copy_cfg.ycbcr, 0
      )) << 1) - (copy_cfg.ycbcr ? MIN_QP_W'(2) : MIN_QP_W'(1));
    end else if (calc_write) begin
      calc_source <= {calc_source[GROUP_PIXELS-1], calc_source[GROUP_PIXELS-1:1]};
      calc_pixel_upper <= calc_source[1];
    end
  end

  always_comb begin
    for (int t = 0; t <= DIFF_W; t++) begin
      logic [MIN_QP_W-1:0] shift;
      shift = MIN_QP_W'(t) + MIN_QP_W'(calc_ich_shift);
      calc_need_even[t] = shift << 1;
      calc_need_odd[t] = (shift == '0) ? '0 : (shift << 1) - 1'b1;
    end
  end

  // The upper half of the entries reads the matched pixel from a register of its own, which halves
  // the load on each copy at the start of the path.
  //
  // The absolute difference is a + ~b, which is one short when a > b, so the carries go into the
  // sum as the missing ones. The differences go through the prefix adder in plain gates, and so
  // does the sum of the three distances after two rows of full adders, because synthesis
  // otherwise ripples both, the sum behind the differences.
  always_comb begin
    for (int j = 0; j < ICH_ENTRIES; j++) begin
      logic    [NUM_COMP-1:0][DIFF_W-1:0] short_diff;  // |a - b| less the carry
      logic    [NUM_COMP-1:0]             greater;
      ladder_t [NUM_COMP-1:0]             ladder;
      logic    [NUM_COMP-1:0][FAST_W-1:0] term;
      logic    [  FAST_W-1:0]             row_sum;
      logic    [  FAST_W-1:0]             row_carry;
      logic    [  FAST_W-1:0]             last_sum;
      logic    [  FAST_W-1:0]             last_carry;
      logic    [  FAST_W-1:0]             extra;
      for (int k = 0; k < NUM_COMP; k++) begin
        logic [  DIFF_W:0] sum;
        logic [DIFF_W-1:0] source_comp;
        logic [DIFF_W-1:0] entry_inverse;
        source_comp = cpix_comp((j < ICH_ENTRIES / 2) ? calc_source[0] : calc_pixel_upper, k);
        entry_inverse = ~cpix_comp(copy_entry[j], k);
        sum = (DIFF_W + 1)'(fast_add(FAST_W'(source_comp), FAST_W'(entry_inverse), 1'b0));
        greater[k] = sum[DIFF_W];
        short_diff[k] = greater[k] ? sum[DIFF_W-1:0] : ~sum[DIFF_W-1:0];
        ladder[k] = {above_powers(short_diff[k], greater[k]), greater[k] | (short_diff[k] != '0)};
        term[k] = FAST_W'(short_diff[k]);
      end
      extra = FAST_W'(greater[2]);
      row_sum = term[0] ^ term[1] ^ term[2];
      row_carry = {
        (term[0][FAST_W-2:0] & term[1][FAST_W-2:0]) |
                   (term[0][FAST_W-2:0] & term[2][FAST_W-2:0]) |
                   (term[1][FAST_W-2:0] & term[2][FAST_W-2:0]),
        greater[1]
      };
      last_sum = row_sum ^ row_carry ^ extra;
      last_carry = {
        (row_sum[FAST_W-2:0] & row_carry[FAST_W-2:0]) |
                    (row_sum[FAST_W-2:0] & extra[FAST_W-2:0]) |
                    (row_carry[FAST_W-2:0] & extra[FAST_W-2:0]),
        1'b0
      };
      calc_sad[j] = MATCH_SAD_W'(fast_add(last_sum, last_carry, greater[0]));
      calc_min_qp[j] = entry_min_qp(ladder[0], ladder[1] | ladder[2], calc_need_even, calc_need_odd,
                                    copy_entry_valid[j]);
    end
  end

  // RESULTS
  // Pixel 2 of the matched group enters last, so the results shift down from it.
  logic [GROUP_PIXELS-1:0][ICH_ENTRIES-1:0][MATCH_SAD_W-1:0] match_sad;
  logic [GROUP_PIXELS-1:0][ICH_ENTRIES-1:0][MIN_QP_W-1:0] match_min_qp;
  logic [MIN_QP_W-1:0] match_qp_cap;

  always_ff @(posedge clk) begin
    if (calc_write) begin
      match_sad    <= {calc_sad, match_sad[GROUP_PIXELS-1:1]};
      match_min_qp <= {calc_min_qp, match_min_qp[GROUP_PIXELS-1:1]};
      match_qp_cap <= calc_qp_cap;
    end
  end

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

  // The first three rounds of the pick are settled here and their keys registered with the
  // decision. The order of the distortions inside each quad needs no QP, so all six compares run from the
  // flops beside the qualify compares, and the winner of a quad is the entry that beats its
  // three neighbours. Two quad winners then meet in one compare of their keys.
  logic [GROUP_PIXELS-1:0][OCTETS-1:0][OCTET_INDEX_W-1:0] decide_octet_index;
  logic [GROUP_PIXELS-1:0][OCTETS-1:0][KEY_W-1:0] decide_octet_key;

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
        decide_octet_key[i][o] = octet_best.key;
      end
    end
  end

  // PICK AFTER THE DECISION
  // A 32-way minimum of (not qualified, distortion) with the lowest index on a tie picks each
  // pixel's entry. Its last two rounds run in the cycle after the decision on the registered keys
  // and carry the entries with them, so the loop reads the picked pixels from registers until
  // the next pick. The decided group's copy is still in copy_entry unless the next group has
  // copied since, which moves it to held_entry. The loop takes pixel 0's entry a cycle late (see
  // hsr_enc_loop).
  logic                                                        pick_load;
  logic                                                        pick_from_copy;
  logic      [GROUP_PIXELS-1:0][OCTETS-1:0][OCTET_INDEX_W-1:0] pick_octet_index;
  logic      [GROUP_PIXELS-1:0][OCTETS-1:0][        KEY_W-1:0] pick_octet_key;
  pick_pix_t [GROUP_PIXELS-1:0]                                pick_best;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_load <= 1'b0;
    end else begin
      pick_load <= decide_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (decide_fire) begin
      pick_octet_index <= decide_octet_index;
      pick_octet_key   <= decide_octet_key;
    end
  end

  assign pick_from_copy = (copy_lag <= '0);

  always_comb begin
    for (int i = 0; i < GROUP_PIXELS; i++) begin
      pick_pix_t [OCTETS-1:0] round;
      for (int o = 0; o < OCTETS; o++) begin
        logic [ICH_INDEX_W-1:0] index;
        index = {(ICH_INDEX_W - OCTET_INDEX_W)'(o), pick_octet_index[i][o]};
        round[o].key = pick_octet_key[i][o];
        round[o].index = index;
        round[o].pix = pick_from_copy ? copy_entry[index] : held_entry[index];
      end
      for (int width = OCTETS / 2; width >= 1; width = width / 2) begin
        for (int o = 0; o < width; o++) round[o] = pick_pix_better(round[2*o], round[2*o+1]);
      end
      pick_best[i] = round[0];
    end
  end

  always_ff @(posedge clk) begin
    if (pick_load) begin
      for (int i = 0; i < GROUP_PIXELS; i++) begin
        pick_index[i] <= pick_best[i].index;
        pick_pix[i]   <= pick_best[i].pix;
      end
    end
  end

endmodule
