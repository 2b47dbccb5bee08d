// Two configuration banks written field by field from the testbench.
module tb_cfg_banks
  import hsr_pkg::*;
(
    input  logic            clk,
    input  logic            cfg_we,
    input  logic            cfg_bank_sel,
    input  logic     [ 7:0] cfg_addr,
    input  logic     [31:0] cfg_data,
    output hsr_cfg_t        cfg_bank    [2]
);

  // FIELD WRITES
  always_ff @(posedge clk) begin
    if (cfg_we) begin
      case (cfg_addr) inside
        8'd0: cfg_bank[cfg_bank_sel].depth <= hsr_depth_e'(cfg_data[1:0]);
        8'd1: cfg_bank[cfg_bank_sel].ycbcr <= cfg_data[0];
        8'd2: cfg_bank[cfg_bank_sel].pq_en <= cfg_data[0];
        8'd3: cfg_bank[cfg_bank_sel].bp_en <= cfg_data[0];
        8'd4: cfg_bank[cfg_bank_sel].ich_en <= cfg_data[0];
        8'd5: cfg_bank[cfg_bank_sel].slices <= SLICE_CNT_W'(cfg_data);
        8'd6: cfg_bank[cfg_bank_sel].slice_width <= WIDTH_W'(cfg_data);
        8'd7: cfg_bank[cfg_bank_sel].slice_height <= HEIGHT_W'(cfg_data);
        8'd8: cfg_bank[cfg_bank_sel].frame_height <= HEIGHT_W'(cfg_data);
        8'd9: cfg_bank[cfg_bank_sel].bpp_x16 <= BPP_W'(cfg_data);
        8'd10: cfg_bank[cfg_bank_sel].model_size <= FULL_W'(cfg_data);
        8'd11: cfg_bank[cfg_bank_sel].init_offset <= FULL_W'(cfg_data);
        8'd12: cfg_bank[cfg_bank_sel].qp_base <= QP_W'(cfg_data);
        8'd13: cfg_bank[cfg_bank_sel].flat_delta <= 4'(cfg_data);
        8'd14: cfg_bank[cfg_bank_sel].act_delta <= 4'(cfg_data);
        8'd15: cfg_bank[cfg_bank_sel].act_th <= ACT_TH_W'(cfg_data);
        8'd16: cfg_bank[cfg_bank_sel].ich_shift <= 2'(cfg_data);
        8'd17: cfg_bank[cfg_bank_sel].flat_th <= THR_W'(cfg_data);
        8'd18: cfg_bank[cfg_bank_sel].ramp_step <= 8'(cfg_data);
        8'd19: cfg_bank[cfg_bank_sel].start_extra <= FULL_W'(cfg_data);
        [8'd20 : 8'd34]: cfg_bank[cfg_bank_sel].rc_th[cfg_addr-8'd20] <= FULL_W'(cfg_data);
        [8'd40 : 8'd55]: cfg_bank[cfg_bank_sel].rc_ofs[cfg_addr-8'd40] <= 6'(cfg_data);
        [8'd60 : 8'd67]: cfg_bank[cfg_bank_sel].pq_thr[cfg_addr-8'd60] <= THR_W'(cfg_data);
        8'd70: cfg_bank[cfg_bank_sel].groups <= GROUP_IDX_W'(cfg_data);
        8'd71: cfg_bank[cfg_bank_sel].last_group_pixels <= 2'(cfg_data);
        8'd72: cfg_bank[cfg_bank_sel].width_bpp <= (WIDTH_W + BPP_W)'(cfg_data);
        [8'd73 : 8'd75]: cfg_bank[cfg_bank_sel].comp_bits[cfg_addr-8'd73] <= 4'(cfg_data);
        [8'd76 : 8'd78]: cfg_bank[cfg_bank_sel].lmax[cfg_addr-8'd76] <= ELEM_LEN_W'(cfg_data);
        8'd79: cfg_bank[cfg_bank_sel].worst_group <= GROUP_BITS_W'(cfg_data);
        8'd80: cfg_bank[cfg_bank_sel].flush_bound <= 10'(cfg_data);
        8'd81: cfg_bank[cfg_bank_sel].qp_max <= QP_W'(cfg_data);
        default: ;
      endcase
    end
  end

endmodule
