// One-cycle group decision: rate-control start and select, mode, shifts and the line position.
module hsr_enc_decide
  import hsr_pkg::*;
  import hsr_enc_core_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input hsr_cfg_t cfg_bank[2],
    input logic stall,
    // lookahead
    input logic head_valid,
    input enc_src_group_t head,
    input logic next_valid,
    input logic next_flat,
    output logic head_pop,
    // rate control
    output logic rc_parity,  // bank of the line in the rate model
    output logic rc_line_start,
    output logic rc_row_start,
    input logic rc_decide_ready,
    output logic rc_decide_en,
    output logic rc_decide_flat,
    input logic [QP_W-1:0] rc_decide_qp,
    input logic rc_decide_coarse,
    // loop
    input logic loop_free,  // the loop takes pixel 0 of a group next cycle
    output logic group_valid,
    output enc_group_t group
);

  // LINE POSITION
  logic                    line_open;  // rate model started on the head's line
  logic                    line_parity;
  logic     [HEIGHT_W-1:0] line_in_row;
  logic     [HEIGHT_W-1:0] line_in_frame;
  logic     [HEIGHT_W-1:0] next_in_row;
  logic     [HEIGHT_W-1:0] next_in_frame;
  logic                    prev_coarse;
  /* verilator lint_off UNUSEDSIGNAL */
  hsr_cfg_t                head_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head_cfg = cfg_bank[head.parity];
  assign rc_line_start = ~stall & head_valid & head.line_first & ~line_open;
  assign rc_parity = rc_line_start ? head.parity : line_parity;

  always_comb begin
    if (head.frame_first) begin
      next_in_row   = '0;
      next_in_frame = '0;
    end else begin
      next_in_row   = (line_in_row == head_cfg.slice_height - 1'b1) ? '0 : line_in_row + 1'b1;
      next_in_frame = line_in_frame + 1'b1;
    end
  end
  assign rc_row_start = (next_in_row == '0);

  // DECISION
  logic decide_fire;

  assign decide_fire = ~stall & head_valid & (head.line_last | next_valid) & line_open &
      rc_decide_ready & loop_free;
  assign head_pop = decide_fire;
  assign rc_decide_en = decide_fire;
  assign rc_decide_flat = head.flat & ~head.line_first & ~prev_coarse;
  assign group_valid = decide_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_open     <= 1'b0;
      line_parity   <= 1'b0;
      line_in_row   <= '0;
      line_in_frame <= '0;
      prev_coarse   <= 1'b0;
    end else begin
      if (rc_line_start) begin
        line_open     <= 1'b1;
        line_parity   <= head.parity;
        line_in_row   <= next_in_row;
        line_in_frame <= next_in_frame;
      end else if (decide_fire && head.line_last) begin
        line_open <= 1'b0;
      end
      if (decide_fire) begin
        prev_coarse <= rc_decide_coarse;
      end
    end
  end

  always_comb begin
    group           = '0;
    group.src       = head;
    group.mode      = rc_decide_coarse ? MODE_COARSE : MODE_DPCM;
    group.qp        = rc_decide_qp;
    group.flat_next = ~head.line_last & ~rc_decide_coarse & next_flat;
    group.row_first = (line_in_row == '0);
    group.bp_offset = BP_OFFSET_W'(1);
    for (int k = 0; k < NUM_COMP; k++) begin
      group.bits[k] = comp_bits(head_cfg.depth, head_cfg.ycbcr, k);
      group.shift[k] = rc_decide_coarse ? SHIFT_W'(group.bits[k] - 1'b1) :
          qp_shift(rc_decide_qp, group.bits[k], k);
    end
  end

endmodule
