// Assertions on the encoder's colour history match: copy rule, feasibility and the late pick.
module hsr_enc_ich_match_chk
  import hsr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ich_copy,
    input logic copy_calc,
    input logic signed [2:0] copy_lag,
    /* verilator lint_off UNUSEDSIGNAL */
    input hsr_cfg_t copy_cfg,  // depth, colour space and ICH_SHIFT only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [1:0] calc_left,
    input logic calc_write,
    input hsr_cpix_t [GROUP_PIXELS-1:0] calc_source,
    input hsr_cpix_t calc_pixel_upper,
    input hsr_cpix_t [ICH_ENTRIES-1:0] copy_entry,
    input logic [ICH_ENTRIES-1:0] copy_entry_valid,
    input logic decide_fire,
    input logic match_ready,
    input logic [QP_W-1:0] decide_qp,
    input logic match_found,
    input logic pick_load,
    input logic [GROUP_PIXELS-1:0][ICH_INDEX_W-1:0] pick_next_index,
    input logic [GROUP_PIXELS-1:0][ICH_ENTRIES/8-1:0][14:0] pick_octet_key,
    input logic [GROUP_PIXELS-1:0][ICH_INDEX_W-1:0] pick_index,
    input hsr_cpix_t [GROUP_PIXELS-1:0] pick_pix
);

  function automatic int unsigned comp_value(input hsr_cpix_t pix, input int unsigned k);
    case (k)
      0: return 32'(pix.c0);
      1: return 32'(pix.c1);
      default: return 32'(pix.c2);
    endcase
  endfunction

  function automatic int unsigned distance(input hsr_cpix_t a, input hsr_cpix_t b,
                                           input int unsigned k);
    int unsigned x;
    int unsigned y;
    x = comp_value(a, k);
    y = comp_value(b, k);
    return (x > y) ? x - y : y - x;
  endfunction

  // REFERENCE COPY
  // The bank of the matched group is kept from its copy, and its pixels and entries from the
  // first result, which follows the decision of the group before. They then hold until the
  // decision of the matched group.
  logic      [    NUM_COMP-1:0][3:0] copied_bits;
  logic      [             1:0]      copied_ich_shift;
  logic      [    NUM_COMP-1:0][3:0] ref_bits;
  logic      [             1:0]      ref_ich_shift;
  hsr_cpix_t [GROUP_PIXELS-1:0]      ref_source;
  hsr_cpix_t [ ICH_ENTRIES-1:0]      ref_entry;
  logic      [ ICH_ENTRIES-1:0]      ref_entry_valid;

  always_ff @(posedge clk) begin
    if (ich_copy && copy_calc) begin
      copied_ich_shift <= copy_cfg.ich_shift;
      for (int k = 0; k < NUM_COMP; k++) begin
        copied_bits[k] <= comp_bits(copy_cfg.depth, copy_cfg.ycbcr, k);
      end
    end
    if (calc_write && calc_left == 2'(GROUP_PIXELS)) begin
      ref_bits        <= copied_bits;
      ref_ich_shift   <= copied_ich_shift;
      ref_source      <= calc_source;
      ref_entry       <= copy_entry;
      ref_entry_valid <= copy_entry_valid;
    end
  end

  // REFERENCE RULE
  logic                                     ref_found;
  logic [GROUP_PIXELS-1:0][ICH_ENTRIES-1:0] ref_qualify;

  always_comb begin
    ref_found = 1'b1;
    for (int i = 0; i < GROUP_PIXELS; i++) begin
      for (int j = 0; j < ICH_ENTRIES; j++) begin
        ref_qualify[i][j] = ref_entry_valid[j];
        for (int k = 0; k < NUM_COMP; k++) begin
          int unsigned threshold;
          threshold = (32'd1 << qp_shift(decide_qp, ref_bits[k], k)) >> ref_ich_shift;
          if (distance(ref_source[i], ref_entry[j], k) > threshold) ref_qualify[i][j] = 1'b0;
        end
      end
      if (ref_qualify[i] == '0) ref_found = 1'b0;
    end
  end

  // The pick must be the qualifying entry of least distortion, the lowest index on a tie. It is
  // formed here in the decision cycle and kept for the pick in the next.
  logic      [GROUP_PIXELS-1:0][  ICH_INDEX_W-1:0] ref_index;
  hsr_cpix_t [GROUP_PIXELS-1:0]                    ref_pix;
  logic      [GROUP_PIXELS-1:0][ICH_ENTRIES/8-1:0] ref_octet_qualify;
  logic      [GROUP_PIXELS-1:0][  ICH_INDEX_W-1:0] ref_pick_index;
  hsr_cpix_t [GROUP_PIXELS-1:0]                    ref_pick_pix;
  logic      [GROUP_PIXELS-1:0][ICH_ENTRIES/8-1:0] ref_pick_octet_qualify;

  always_comb begin
    for (int i = 0; i < GROUP_PIXELS; i++) begin
      int unsigned best_sad;
      logic        seen;
      ref_index[i] = '0;
      best_sad = 0;
      seen = 1'b0;
      for (int j = 0; j < ICH_ENTRIES; j++) begin
        int unsigned sad;
        sad = distance(ref_source[i], ref_entry[j], 0) + distance(ref_source[i], ref_entry[j], 1) +
            distance(ref_source[i], ref_entry[j], 2);
        if (ref_qualify[i][j] && (!seen || sad < best_sad)) begin
          ref_index[i] = ICH_INDEX_W'(j);
          best_sad = sad;
          seen = 1'b1;
        end
      end
      ref_pix[i] = ref_entry[ref_index[i]];
      for (int o = 0; o < ICH_ENTRIES / 8; o++) begin
        ref_octet_qualify[i][o] = (ref_qualify[i][8*o+:8] != '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (decide_fire) begin
      ref_pick_index         <= ref_index;
      ref_pick_pix           <= ref_pix;
      ref_pick_octet_qualify <= ref_octet_qualify;
    end
  end

  // COPY AND MATCH ORDER
  a_lag_range :
  assert property (@(posedge clk) disable iff (!rst_n) copy_lag >= -3'sd3 && copy_lag <= 3'sd2)
  else $error("hsr_enc_ich_match: copies and decisions apart by more than the groups in flight");

  // A copy is taken after group n-2 is decided and replaces the copy of group n-1 only once its
  // last pixel is being matched.
  a_copy_order :
  assert property (@(posedge clk) disable iff (!rst_n) ich_copy |-> copy_lag <= 3'sd1 &&
                   calc_left <= 2'd1)
  else $error("hsr_enc_ich_match: copy while the group before still reads its copy");

  // The results of a group replace those of the group before only once that one is decided.
  a_results_after_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
                   calc_write && calc_left == 2'(GROUP_PIXELS) |-> copy_lag <= 3'sd1 || decide_fire)
  else $error("hsr_enc_ich_match: results overwritten before the decision of their group");

  // Only the matched group that waits for its decision can be ready.
  a_ready_head :
  assert property (@(posedge clk) disable iff (!rst_n) match_ready |-> copy_lag >= 3'sd1)
  else $error("hsr_enc_ich_match: results ready for a group that is not the head");

  a_pixel_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
                   calc_write |-> calc_pixel_upper == calc_source[0])
  else $error("hsr_enc_ich_match: the two registers of the matched pixel differ");

  a_matched_in_three :
  assert property (@(posedge clk) disable iff (!rst_n)
                   calc_write && calc_left == 2'(GROUP_PIXELS) |=> calc_write [* 2])
  else $error("hsr_enc_ich_match: pixels 1 and 2 not matched in the two cycles after pixel 0");

  // FEASIBILITY AND PICK
  // The top bit of an octet's key is set when none of its entries qualifies.
  logic [GROUP_PIXELS-1:0][ICH_ENTRIES/8-1:0] pick_octet_qualify;

  always_comb begin
    for (int i = 0; i < GROUP_PIXELS; i++) begin
      for (int o = 0; o < ICH_ENTRIES / 8; o++) begin
        pick_octet_qualify[i][o] = ~pick_octet_key[i][o][14];
      end
    end
  end

  a_found_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
                   decide_fire && match_ready |-> match_found == ref_found)
  else $error("hsr_enc_ich_match: feasibility differs from the threshold rule");

  a_qualify_rule :
  assert property (@(posedge clk) disable iff (!rst_n) pick_load && $past(
      match_ready
  ) |-> pick_octet_qualify == ref_pick_octet_qualify)
  else $error("hsr_enc_ich_match: qualified octets differ from the threshold rule");

  for (genvar i = 0; i < GROUP_PIXELS; i++) begin : g_pixel
    a_pick_rule :
    assert property (@(posedge clk) disable iff (!rst_n) pick_load && $past(
        match_ready && match_found
    ) |-> pick_next_index[i] == ref_pick_index[i])
    else $error("hsr_enc_ich_match: pick of pixel %0d differs from the selection rule", i);

    // The picked entry is held in its register until the next pick.
    a_pick_pixel :
    assert property (@(posedge clk) disable iff (!rst_n) pick_load && $past(
        match_ready && match_found
    ) |=> pick_index[i] == $past(
        ref_pick_index[i]
    ) && pick_pix[i] == $past(
        ref_pick_pix[i]
    ))
    else $error("hsr_enc_ich_match: pixel %0d read from the history differs from its pick", i);
  end

endmodule

bind hsr_enc_ich_match hsr_enc_ich_match_chk u_hsr_enc_ich_match_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ich_copy        (ich_copy),
    .copy_calc       (copy_calc),
    .copy_lag        (copy_lag),
    .copy_cfg        (copy_cfg),
    .calc_left       (calc_left),
    .calc_write      (calc_write),
    .calc_source     (calc_source),
    .calc_pixel_upper(calc_pixel_upper),
    .copy_entry      (copy_entry),
    .copy_entry_valid(copy_entry_valid),
    .decide_fire     (decide_fire),
    .match_ready     (match_ready),
    .decide_qp       (decide_qp),
    .match_found     (match_found),
    .pick_load       (pick_load),
    .pick_next_index ({pick_best[2].index, pick_best[1].index, pick_best[0].index}),
    .pick_octet_key  (pick_octet_key),
    .pick_index      (pick_index),
    .pick_pix        (pick_pix)
);
