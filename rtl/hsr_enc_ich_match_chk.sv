// Assertions on the encoder's colour history match: start rule, feasibility and the late pick.
module hsr_enc_ich_match_chk
  import hsr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ich_start,
    /* verilator lint_off UNUSEDSIGNAL */
    input hsr_cfg_t start_cfg,  // depth, colour space and ICH_SHIFT only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic decide_fire,
    input logic match_ready,
    input logic [QP_W-1:0] decide_qp,
    input logic match_found,
    input hsr_cpix_t [GROUP_PIXELS-1:0] match_source,
    input hsr_cpix_t [ICH_ENTRIES-1:0] match_entry,
    input logic [ICH_ENTRIES-1:0] match_entry_valid,
    input logic pick_load,
    input logic [GROUP_PIXELS-1:0][ICH_INDEX_W-1:0] pick_next_index,
    input logic [GROUP_PIXELS-1:0][ICH_ENTRIES/8-1:0] pick_octet_qualify,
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

  // REFERENCE RULE
  // The bank of the matched group is kept here, and the rule of the specification is applied
  // to the registers of stage 0, which hold the group from its start until after its pick.
  logic [    NUM_COMP-1:0][            3:0] ref_bits;
  logic [             1:0]                  ref_ich_shift;
  logic                                     ref_found;
  logic [GROUP_PIXELS-1:0][ICH_ENTRIES-1:0] ref_qualify;

  always_ff @(posedge clk) begin
    if (ich_start) begin
      ref_ich_shift <= start_cfg.ich_shift;
      for (int k = 0; k < NUM_COMP; k++) begin
        ref_bits[k] <= comp_bits(start_cfg.depth, start_cfg.ycbcr, k);
      end
    end
  end

  always_comb begin
    ref_found = 1'b1;
    for (int i = 0; i < GROUP_PIXELS; i++) begin
      for (int j = 0; j < ICH_ENTRIES; j++) begin
        ref_qualify[i][j] = match_entry_valid[j];
        for (int k = 0; k < NUM_COMP; k++) begin
          int unsigned threshold;
          threshold = (32'd1 << qp_shift(decide_qp, ref_bits[k], k)) >> ref_ich_shift;
          if (distance(match_source[i], match_entry[j], k) > threshold) ref_qualify[i][j] = 1'b0;
        end
      end
      if (ref_qualify[i] == '0) ref_found = 1'b0;
    end
  end

  // The qualify bits of the decision are kept here for the pick in the next cycle.
  logic [GROUP_PIXELS-1:0][  ICH_ENTRIES-1:0] ref_pick_qualify;
  logic [GROUP_PIXELS-1:0][ICH_ENTRIES/8-1:0] ref_octet_qualify;

  always_ff @(posedge clk) begin
    if (decide_fire) ref_pick_qualify <= ref_qualify;
  end

  always_comb begin
    for (int i = 0; i < GROUP_PIXELS; i++) begin
      for (int o = 0; o < ICH_ENTRIES / 8; o++) begin
        ref_octet_qualify[i][o] = (ref_pick_qualify[i][8*o+:8] != '0);
      end
    end
  end

  // The pick must be the qualifying entry of least distortion, the lowest index on a tie.
  logic      [GROUP_PIXELS-1:0][ICH_INDEX_W-1:0] ref_index;
  hsr_cpix_t [GROUP_PIXELS-1:0]                  ref_pix;

  always_comb begin
    for (int i = 0; i < GROUP_PIXELS; i++) begin
      int unsigned best_sad;
      logic        seen;
      ref_index[i] = '0;
      best_sad = 0;
      seen = 1'b0;
      for (int j = 0; j < ICH_ENTRIES; j++) begin
        int unsigned sad;
        sad = distance(match_source[i], match_entry[j], 0) + distance(
            match_source[i], match_entry[j], 1) + distance(match_source[i], match_entry[j], 2);
        if (ref_pick_qualify[i][j] && (!seen || sad < best_sad)) begin
          ref_index[i] = ICH_INDEX_W'(j);
          best_sad = sad;
          seen = 1'b1;
        end
      end
      ref_pix[i] = match_entry[ref_index[i]];
    end
  end

  // The pick of a decided group reads stage 0 in the next cycle.
  a_no_start_at_decision :
  assert property (@(posedge clk) disable iff (!rst_n) !(ich_start && decide_fire))
  else $error("hsr_enc_ich_match: group start in a decision cycle");

  a_found_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
                   decide_fire && match_ready |-> match_found == ref_found)
  else $error("hsr_enc_ich_match: feasibility differs from the threshold rule");

  a_qualify_rule :
  assert property (@(posedge clk) disable iff (!rst_n) pick_load && $past(
      match_ready
  ) |-> pick_octet_qualify == ref_octet_qualify)
  else $error("hsr_enc_ich_match: qualified octets differ from the threshold rule");

  for (genvar i = 0; i < GROUP_PIXELS; i++) begin : g_pixel
    a_pick_rule :
    assert property (@(posedge clk) disable iff (!rst_n) pick_load && $past(
        match_ready && match_found
    ) |-> pick_next_index[i] == ref_index[i])
    else $error("hsr_enc_ich_match: pick of pixel %0d differs from the selection rule", i);

    // The picked entry is read from the copy made with the pick, until the next pick.
    a_pick_pixel :
    assert property (@(posedge clk) disable iff (!rst_n) pick_load && $past(
        match_ready && match_found
    ) |=> pick_index[i] == $past(
        ref_index[i]
    ) && pick_pix[i] == $past(
        ref_pix[i]
    ))
    else $error("hsr_enc_ich_match: pixel %0d read from the history differs from its pick", i);
  end

endmodule

bind hsr_enc_ich_match hsr_enc_ich_match_chk u_hsr_enc_ich_match_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .ich_start         (ich_start),
    .start_cfg         (start_cfg),
    .decide_fire       (decide_fire),
    .match_ready       (match_ready),
    .decide_qp         (decide_qp),
    .match_found       (match_found),
    .match_source      (match_source),
    .match_entry       (match_entry),
    .match_entry_valid (match_entry_valid),
    .pick_load         (pick_load),
    .pick_next_index   ({pick_best[2].index, pick_best[1].index, pick_best[0].index}),
    .pick_octet_qualify(pick_octet_qualify),
    .pick_index        (pick_index),
    .pick_pix          (pick_pix)
);
