// Decoder back end of one slice engine: group records to decoded bus pixels, one a cycle.
module hsr_dec_back
  import hsr_pkg::*;
#(
    parameter int unsigned MAX_SLICE_WIDTH = 960,
    parameter int unsigned PIXELS_PER_BEAT = 8,
    parameter int unsigned OUT_DEPTH = 128  // output buffer words
) (
    input logic clk,
    input logic rst_n,
    input hsr_cfg_t cfg_bank[2],
    input logic frame_abort,  // drops the abandoned frame
    input logic abort_parity,
    // parsed groups
    input logic grp_valid,
    input hsr_group_t grp,
    output logic grp_ready,
    // decoded pixels to the output buffer
    output logic out_valid,
    output hsr_bus_pix_t out_pix,
    output logic out_line_first,
    output logic out_frame_first,
    output logic out_parity,
    input logic out_release,  // one word of the output buffer was read
    input logic [$clog2(OUT_DEPTH*PIXELS_PER_BEAT+1)-1:0] out_level,  // pixels in the buffer
    // ICH index to an invalid entry
    output logic slice_err
);

  localparam int unsigned COMP_W = CHROMA_W;
  localparam int unsigned DQ_W = 17;
  localparam int unsigned SUM_W = DQ_W + 2;
  localparam int unsigned FAR_W = 4;
  localparam int unsigned CREDIT_MAX = OUT_DEPTH * PIXELS_PER_BEAT;
  localparam int unsigned CREDIT_W = $clog2(CREDIT_MAX + 1);
  localparam int unsigned INFLIGHT_W = 4;
  localparam int unsigned SIDE_W = 5;
  localparam int unsigned COLOR_SIDE_W = 4;

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [NUM_COMP-1:0][COMP_W-1:0] comp_t;

  function automatic logic [COMP_W-1:0] clamp_comp(input sum_t value,
                                                   input logic [COMP_W-1:0] limit);
    if (value < 0) begin
      return '0;
    end else if (value > sum_t'({1'b0, limit})) begin
      return limit;
    end
    return COMP_W'(value);
  endfunction

  function automatic comp_t split_pix(input hsr_cpix_t pix);
    comp_t comp;
    comp[0] = COMP_W'(pix.c0);
    comp[1] = pix.c1;
    comp[2] = pix.c2;
    return comp;
  endfunction

  // FRAME ABORT
  // Groups of the abandoned frame are dropped in the abort cycle and in the one after it, so
  // that a group the front still offers in that cycle is dropped as well. The pipeline holds
  // one frame at a time, because a frame's first line waits for it to empty. If it holds the
  // abandoned frame, it is cleared in the same two cycles. Older lines in the output buffer
  // stay, so the credit is then taken from the buffer's level after its own drop.
  logic abort_q;
  logic drop_parity;  // frame dropped in the two cycles
  logic abort_parity_q;
  logic line_parity_q;  // frame of the last line started
  logic flush_start;
  logic flush_q;
  logic flush;  // the pipeline holds the abandoned frame
  logic credit_reload;  // the buffer may have dropped pixels issued here
  logic grp_drop;
  logic grp_take_drop;

  assign drop_parity = frame_abort ? abort_parity : abort_parity_q;
  assign flush = flush_start || flush_q;

  // GROUP REGISTER
  // The rate and syntax fields of the record are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  hsr_group_t grp_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic grp_held;
  logic [1:0] pix_idx;
  logic issue;
  logic group_start;
  logic group_done;

  assign group_start = issue && (pix_idx == 2'd0);
  assign group_done = issue && (pix_idx == 2'(GROUP_PIXELS - 1));
  assign grp_ready = !grp_held || group_done;
  assign grp_drop = (frame_abort || abort_q) && grp_held && (grp_q.parity == drop_parity);
  assign grp_take_drop = (frame_abort || abort_q) && (grp.parity == drop_parity);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grp_held <= 1'b0;
      pix_idx  <= '0;
    end else if (flush) begin
      grp_held <= 1'b0;
      pix_idx  <= '0;
    end else begin
      if (grp_ready) begin
        grp_held <= grp_valid && !grp_take_drop;
      end else if (grp_drop) begin
        grp_held <= 1'b0;
      end
      if (group_done) begin
        pix_idx <= '0;
      end else if (issue) begin
        pix_idx <= pix_idx + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (grp_ready && grp_valid) begin
      grp_q <= grp;
    end
  end

  // LINE CONTROL
  // A line of the same frame opens behind the last group of the previous one while its pixels
  // are still in flight, so its first pixel can issue in the next cycle. The first line of a
  // frame waits for an empty pipeline instead, because it can bring a new configuration.
  logic line_run;
  logic [INFLIGHT_W-1:0] inflight;
  logic pipe_empty;
  logic line_end;
  logic lb_wr_drop;  // the line buffer completes a word of a dropped line
  logic line_open;  // from idle, group 0 held
  logic line_chain;  // behind the last group, group 0 at the input
  logic line_start;
  logic line_start_q;
  logic row_open;
  logic cfg_load;
  logic [WIDTH_W-1:0] x_q;
  logic pad;  // x_q >= width_q, registered

  assign pipe_empty = (inflight == '0);
  assign line_end = group_done && grp_q.line_last;
  assign line_open  = !line_run && grp_held && !grp_drop && !lb_wr_drop &&
      (pipe_empty || !grp_q.frame_first);
  assign line_chain = line_end && grp_valid && grp.line_first && !grp.frame_first && !grp_take_drop;
  assign line_start = line_open || line_chain;
  assign row_open = (line_open && grp_q.row_first) || (line_chain && grp.row_first);
  assign cfg_load = line_open && pipe_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_run <= 1'b0;
      line_start_q <= 1'b0;
    end else if (flush) begin
      line_run <= 1'b0;
      line_start_q <= 1'b0;
    end else begin
      if (line_start) begin
        line_run <= 1'b1;
      end else if (line_end) begin
        line_run <= 1'b0;
      end
      line_start_q <= line_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_parity_q <= 1'b0;
    end else if (line_start) begin
      line_parity_q <= line_open ? grp_q.parity : grp.parity;
    end
  end

  // Abort state
  assign flush_start = frame_abort && (line_parity_q == abort_parity) && (line_run || !pipe_empty);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
      abort_parity_q <= 1'b0;
      flush_q <= 1'b0;
      credit_reload <= 1'b0;
    end else begin
      abort_q <= frame_abort;
      abort_parity_q <= abort_parity;
      flush_q <= flush_start;
      credit_reload <= frame_abort && (line_parity_q == abort_parity);
    end
  end

  // LINE CONFIGURATION
  // The bank of a frame is latched while the pipeline is empty, so every stage behind the
  // issue sees one configuration.
  logic       [ WIDTH_W-1:0]      width_q;
  logic       [NUM_COMP-1:0][3:0] bits_q;
  comp_t                          max_q;
  comp_t                          mid_q;
  hsr_depth_e                     depth_q;
  logic                           ycbcr_q;
  logic                           parity_s0;

  assign parity_s0 = grp_q.parity;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      width_q <= '0;
      depth_q <= DEPTH_8;
      ycbcr_q <= 1'b0;
      bits_q  <= '0;
      max_q   <= '0;
      mid_q   <= '0;
    end else if (cfg_load) begin
      width_q <= cfg_bank[parity_s0].slice_width;
      depth_q <= cfg_bank[parity_s0].depth;
      ycbcr_q <= cfg_bank[parity_s0].ycbcr;
      for (int unsigned k = 0; k < NUM_COMP; k++) begin
        bits_q[k] <= cfg_bank[parity_s0].comp_bits[k];
        max_q[k]  <= COMP_W'((1 << cfg_bank[parity_s0].comp_bits[k]) - 1);
        mid_q[k]  <= COMP_W'(1 << (cfg_bank[parity_s0].comp_bits[k] - 4'd1));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_q <= '0;
    end else if (flush || line_start) begin
      x_q <= '0;
    end else if (issue) begin
      x_q <= x_q + 1'b1;
    end
  end

  // POSITION TESTS
  // The padding and left-edge tests are registered from the next position, because issue, the
  // line end, the colour history's clear at a row start and the neighbour select all follow
  // them in the same cycle. The width is loaded only at a line start, where the position
  // returns to zero.
  logic [WIDTH_W-1:0] width_next;
  logic x_zero;

  assign width_next = cfg_load ? cfg_bank[parity_s0].slice_width : width_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pad    <= 1'b1;
      x_zero <= 1'b1;
    end else if (flush || line_start) begin
      pad    <= (width_next == '0);
      x_zero <= 1'b1;
    end else if (issue) begin
      pad    <= (WIDTH_W'(x_q + 1'b1) >= width_q);
      x_zero <= (WIDTH_W'(x_q + 1'b1) == '0);
    end
  end

  // OUTPUT BUFFER CREDIT
  logic [CREDIT_W-1:0] credit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit <= CREDIT_W'(CREDIT_MAX);
    end else if (credit_reload) begin
      credit <= CREDIT_W'(CREDIT_MAX) - CREDIT_W'(out_level) - CREDIT_W'(issue && !pad) +
          (out_release ? CREDIT_W'(PIXELS_PER_BEAT) : '0);
    end else begin
      credit <= credit - CREDIT_W'(issue && !pad) + (out_release ? CREDIT_W'(PIXELS_PER_BEAT) : '0);
    end
  end

  // ISSUE
  logic      lb_rd_valid;
  hsr_cpix_t lb_rd_pix;

  assign issue = line_run && grp_held && (credit != '0) && (pad || lb_rd_valid);

  // ABOVE NEIGHBOURS
  // prev(x) saturates at W - 1, so padding pixels reuse the last one read.
  comp_t above_q;
  comp_t above_s0;
  comp_t above_left_s0;

  assign above_s0 = pad ? above_q : split_pix(lb_rd_pix);
  assign above_left_s0 = x_zero ? above_s0 : above_q;

  always_ff @(posedge clk) begin
    if (issue) begin
      above_q <= above_s0;
    end
  end

  // HISTORY LOOKUP
  hsr_cpix_t [ICH_ENTRIES-1:0] ich_entry_pix;
  logic [ICH_ENTRIES-1:0] ich_entry_valid;
  hsr_cpix_t [GROUP_PIXELS-1:0] ich_look_pix;
  hsr_cpix_t [GROUP_PIXELS-1:0] ich_hold_pix;
  logic ich_group_bad;
  logic ich_group_bad_q;
  logic row_error_q;
  logic fill_s0;

  always_comb begin
    ich_group_bad = 1'b0;
    for (int unsigned i = 0; i < GROUP_PIXELS; i++) begin
      ich_look_pix[i] = ich_entry_pix[grp_q.ich_index[i]];
      if (!ich_entry_valid[grp_q.ich_index[i]]) begin
        ich_group_bad = (grp_q.mode == MODE_ICH);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (group_start) begin
      ich_hold_pix <= ich_look_pix;
    end
  end

  // An invalid index fills the whole group and the rest of its slice row.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ich_group_bad_q <= 1'b0;
      row_error_q <= 1'b0;
      slice_err <= 1'b0;
    end else if (flush) begin
      ich_group_bad_q <= 1'b0;
      row_error_q <= 1'b0;
      slice_err <= 1'b0;
    end else begin
      if (group_start) begin
        ich_group_bad_q <= ich_group_bad;
      end
      if (row_open) begin
        row_error_q <= 1'b0;
      end else if (group_start && ich_group_bad) begin
        row_error_q <= 1'b1;
      end
      slice_err <= group_start && ich_group_bad && !grp_q.error && !row_error_q;
    end
  end

  assign fill_s0 = grp_q.error || row_error_q || (group_start ? ich_group_bad : ich_group_bad_q);

  // PIXEL SELECT
  logic      [NUM_COMP-1:0][RES_W-1:0] residual_s0;
  hsr_cpix_t                           ich_held_s0;

  always_comb begin
    for (int unsigned k = 0; k < NUM_COMP; k++) begin
      residual_s0[k] = grp_q.residual[k][0];
    end
    ich_held_s0 = ich_hold_pix[0];
    case (pix_idx)
      2'd1: begin
        for (int unsigned k = 0; k < NUM_COMP; k++) begin
          residual_s0[k] = grp_q.residual[k][1];
        end
        ich_held_s0 = ich_hold_pix[1];
      end
      2'd2: begin
        for (int unsigned k = 0; k < NUM_COMP; k++) begin
          residual_s0[k] = grp_q.residual[k][2];
        end
        ich_held_s0 = ich_hold_pix[2];
      end
      default: ;
    endcase
  end

  // PREPARATION
  logic [NUM_COMP-1:0][DQ_W-1:0] dq_s0;
  logic [NUM_COMP-1:0][DQ_W:0] bc_dq_s0;
  comp_t above_rec_s0;
  comp_t fixed_rec_s0;
  logic [NUM_COMP-1:0] c_ge_b_s0;
  logic [NUM_COMP-1:0] c_le_b_s0;
  logic [FAR_W-1:0] far_s0;
  logic [BP_OFFSET_W-1:0] offset_s0;
  logic use_ich_s0;
  logic use_fixed_s0;
  logic use_far_s0;
  logic use_map_s0;
  logic smooth_mode;

  always_comb begin
    for (int unsigned k = 0; k < NUM_COMP; k++) begin
      logic [SHIFT_W-1:0] shift;
      logic signed [DQ_W-1:0] value;
      shift = (grp_q.mode == MODE_COARSE) ? SHIFT_W'(bits_q[k] - 4'd1) : grp_q.shift[k];
      value = DQ_W'(signed'(residual_s0[k]));
      dq_s0[k] = value <<< shift;
      bc_dq_s0[k] = (DQ_W + 1)'(sum_t'(above_s0[k]) - sum_t'(above_left_s0[k])
                                 + sum_t'(signed'(dq_s0[k])));
      above_rec_s0[k] = clamp_comp(sum_t'(above_s0[k]) + sum_t'(signed'(dq_s0[k])), max_q[k]);
      fixed_rec_s0[k] = grp_q.row_first ?
          clamp_comp(sum_t'(mid_q[k]) + sum_t'(signed'(dq_s0[k])), max_q[k]) : above_rec_s0[k];
      c_ge_b_s0[k] = above_left_s0[k] >= above_s0[k];
      c_le_b_s0[k] = above_left_s0[k] <= above_s0[k];
    end
  end

  // BP reads rec(max(x - o, 0)), which for x <= o is rec(0), so the distance
  // behind rec(x - 1) is min(o, x) - 1.
  always_comb begin
    offset_s0 = (grp_q.bp_offset == '0) ? BP_OFFSET_W'(1) : grp_q.bp_offset;
    if (x_q < WIDTH_W'(offset_s0)) begin
      far_s0 = FAR_W'(x_q) - 1'b1;
    end else begin
      far_s0 = FAR_W'(offset_s0) - 1'b1;
    end
  end

  assign smooth_mode  = (grp_q.mode == MODE_DPCM) || (grp_q.mode == MODE_COARSE);
  assign use_ich_s0   = (grp_q.mode == MODE_ICH);
  assign use_fixed_s0 = !use_ich_s0 && x_zero;
  assign use_far_s0   = (grp_q.mode == MODE_BP) && !x_zero && (far_s0 != '0);
  assign use_map_s0   = smooth_mode && !x_zero && !grp_q.row_first;

  // STAGE 1 REGISTERS
  logic                               valid_s1;
  logic                               use_ich_s1;
  logic                               use_fixed_s1;
  logic                               use_far_s1;
  logic                               use_map_s1;
  logic      [NUM_COMP-1:0][DQ_W-1:0] dq_s1;
  logic      [NUM_COMP-1:0][  DQ_W:0] bc_dq_s1;
  comp_t                              above_s1;
  comp_t                              above_left_s1;
  comp_t                              above_rec_s1;
  comp_t                              fixed_rec_s1;
  logic      [NUM_COMP-1:0]           c_ge_b_s1;
  logic      [NUM_COMP-1:0]           c_le_b_s1;
  logic      [   FAR_W-1:0]           far_s1;
  hsr_cpix_t                          ich_pix_s1;
  logic      [  SIDE_W-1:0]           side_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= issue && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      use_ich_s1 <= use_ich_s0;
      use_fixed_s1 <= use_fixed_s0;
      use_far_s1 <= use_far_s0;
      use_map_s1 <= use_map_s0;
      dq_s1 <= dq_s0;
      bc_dq_s1 <= bc_dq_s0;
      above_s1 <= above_s0;
      above_left_s1 <= above_left_s0;
      above_rec_s1 <= above_rec_s0;
      fixed_rec_s1 <= fixed_rec_s0;
      c_ge_b_s1 <= c_ge_b_s0;
      c_le_b_s1 <= c_le_b_s0;
      far_s1 <= far_s0;
      ich_pix_s1 <= group_start ? ich_look_pix[0] : ich_held_s0;
      side_s1 <= {pad, fill_s0, x_zero, grp_q.frame_first && x_zero, grp_q.parity};
    end
  end

  // RECONSTRUCTION LOOP
  logic                   valid_s2;
  hsr_cpix_t              rec_s2;
  logic      [SIDE_W-1:0] side_s2;
  logic                   pad_s2;

  hsr_dec_loop #(
      .SIDE_W(SIDE_W),
      .COMP_W(COMP_W),
      .DQ_W  (DQ_W),
      .FAR_W (FAR_W)
  ) u_loop (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .comp_max     (max_q),
      .in_valid     (valid_s1),
      .in_use_map   (use_map_s1),
      .in_use_fixed (use_fixed_s1),
      .in_use_far   (use_far_s1),
      .in_use_ich   (use_ich_s1),
      .in_dq        (dq_s1),
      .in_bc_dq     (bc_dq_s1),
      .in_above     (above_s1),
      .in_above_left(above_left_s1),
      .in_above_rec (above_rec_s1),
      .in_fixed_rec (fixed_rec_s1),
      .in_c_ge_b    (c_ge_b_s1),
      .in_c_le_b    (c_le_b_s1),
      .in_far       (far_s1),
      .in_ich_pix   (ich_pix_s1),
      .in_side      (side_s1),
      .out_valid    (valid_s2),
      .out_pix      (rec_s2),
      .out_side     (side_s2)
  );

  assign pad_s2 = side_s2[4];

  // LINE BUFFER
  // The read side restarts in the first cycle of the new line, after the last read of the old
  // one. The write side restarts when the first pixel of the new line is in stage 1, where a
  // write in the same cycle is still the last pixel of the old line. An abort can drop that
  // pixel after the read side has restarted, so the write side is then restarted by the abort
  // to keep the two sides one line apart. Otherwise the write side is left inside a word of the
  // dropped line. The line buffer packs four pixels a word, and that word is completed with
  // dummy writes before the next line opens, because the restart of the next frame would push
  // the partial word behind the new reader.
  logic       lb_wr_line_start;
  logic       lb_wr_due;  // read side restarted, write side not yet
  logic       lb_wr_en;
  logic [1:0] lb_wr_lane;  // pixels written into the current word
  logic       lb_wr_pad;

  assign lb_wr_line_start = (valid_s1 && side_s1[2]) || (flush && lb_wr_due);
  assign lb_wr_pad = lb_wr_drop && !flush && (lb_wr_lane != '0);
  assign lb_wr_en = (valid_s2 && !pad_s2) || lb_wr_pad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lb_wr_due  <= 1'b0;
      lb_wr_lane <= '0;
      lb_wr_drop <= 1'b0;
    end else begin
      if (line_start_q) begin
        lb_wr_due <= 1'b1;
      end else if (lb_wr_line_start) begin
        lb_wr_due <= 1'b0;
      end
      if (lb_wr_line_start) begin
        lb_wr_lane <= '0;
      end else if (lb_wr_en) begin
        lb_wr_lane <= lb_wr_lane + 1'b1;
      end
      if (flush) begin
        lb_wr_drop <= 1'b1;
      end else if (lb_wr_lane == '0 || (lb_wr_pad && lb_wr_lane == 2'd3)) begin
        lb_wr_drop <= 1'b0;
      end
    end
  end

  hsr_linebuf #(
      .MAX_SLICE_WIDTH(MAX_SLICE_WIDTH)
  ) u_linebuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .line_start   (1'b0),
      .rd_line_start(line_start_q),
      .wr_line_start(lb_wr_line_start),
      .rd_next      (issue && !pad),
      .rd_pix       (lb_rd_pix),
      .rd_valid     (lb_rd_valid),
      .wr_en        (lb_wr_en),
      .wr_pix       (rec_s2)
  );

  // INDEXED COLOUR HISTORY
  // A slice row can open while the last two pixels of the previous row are still ahead of the
  // history, so their pushes are dropped in the two cycles after the clear.
  logic [1:0] row_open_q;
  logic ich_push_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_open_q <= '0;
    end else if (flush) begin
      row_open_q <= '0;
    end else begin
      row_open_q <= {row_open_q[0], row_open};
    end
  end

  assign ich_push_en = valid_s2 && (row_open_q == '0);

  hsr_ich u_ich (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (row_open || flush),
      .group_start(group_start),
      .push_en    (ich_push_en),
      .push_pix   (rec_s2),
      .entry_pix  (ich_entry_pix),
      .entry_valid(ich_entry_valid)
  );

  // COLOUR INVERSE AND FILL
  logic                            color_valid;
  hsr_bus_pix_t                    color_pix;
  logic         [COLOR_SIDE_W-1:0] color_side;

  hsr_color_inv #(
      .SIDE_W(COLOR_SIDE_W)
  ) u_color_inv (
      .clk      (clk),
      .rst_n    (rst_n),
      .depth    (depth_q),
      .ycbcr    (ycbcr_q),
      .in_valid (valid_s2 && !pad_s2 && !flush),
      .in_pix   (rec_s2),
      .in_side  (side_s2[COLOR_SIDE_W-1:0]),
      .out_valid(color_valid),
      .out_pix  (color_pix),
      .out_side (color_side)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= color_valid && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (color_valid) begin
      out_pix <= color_side[3] ? '0 : color_pix;
      out_line_first <= color_side[2];
      out_frame_first <= color_side[1];
      out_parity <= color_side[0];
    end
  end

  // PIXELS IN FLIGHT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight <= '0;
    end else if (flush) begin
      inflight <= '0;
    end else begin
      inflight <= inflight + INFLIGHT_W'(issue) - INFLIGHT_W'(valid_s2 && pad_s2)
          - INFLIGHT_W'(out_valid);
    end
  end

endmodule
