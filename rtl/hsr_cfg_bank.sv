// Two configuration banks, loaded at frame start and held while their frame is in flight.
module hsr_cfg_bank
  import hsr_pkg::*;
  import hsr_regs_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8,
    parameter int unsigned PIXELS_PER_BEAT = 8,
    parameter int unsigned MAX_SLICE_WIDTH = 960
) (
    input logic clk,
    input logic rst_n,
    input hsr_cfg_t stage_bank_cfg,
    input logic ctrl_bank_hold,  // CTRL.UPDATE_HOLD
    // frame start
    input logic sof_snap,  // a frame-start beat entered the block
    input logic sof_req,
    output logic sof_ack,
    output logic sof_parity,
    output logic sof_refused,
    output hsr_cfg_t cfg_bank[2],
    input logic [1:0] bank_release,
    // status
    output logic [1:0] bank_regs_busy,
    output logic [1:0] bank_regs_load,  // bank is written from staging or the other bank
    output logic [REFUSAL_W-1:0] bank_regs_reasons  // of the frame in its sof_ack cycle
);

  localparam hsr_cfg_t CFG_RESET = cfg_reset_value();

  typedef enum logic [1:0] {
    BANK_IDLE,
    BANK_START,
    BANK_RUN,
    BANK_ACK
  } bank_state_e;

  bank_state_e state_q;
  logic parity_q;  // bank of the next frame
  logic [1:0] busy_q;
  hsr_cfg_t bank_q[2];

  logic load_go;
  logic ack_go;
  logic snap_pending_q;
  logic snap_hold_q;
  hsr_cfg_t snap_cfg_q;
  logic load_hold;
  hsr_cfg_t load_stage;
  hsr_cfg_t load_source;
  logic [1:0] load_en;
  logic [1:0] derive_en;
  logic [1:0] busy_set;

  logic ack_q;
  logic ack_parity_q;
  logic ack_refused_q;
  logic [REFUSAL_W-1:0] reasons_q;

  logic derive_bank_done;
  logic [GROUP_IDX_W-1:0] derive_bank_groups;
  logic [1:0] derive_bank_last_group_pixels;
  logic [WIDTH_W+BPP_W-1:0] derive_bank_width_bpp;
  logic [NUM_COMP-1:0][3:0] derive_bank_comp_bits;
  logic [NUM_SUBSTREAMS-1:0][ELEM_LEN_W-1:0] derive_bank_lmax;
  logic [GROUP_BITS_W-1:0] derive_bank_worst_group;
  logic [9:0] derive_bank_flush_bound;
  logic [QP_W-1:0] derive_bank_qp_max;
  logic check_bank_done;
  logic [REFUSAL_W-1:0] check_bank_reasons;

  // SEQUENCE
  // A frame start waits in BANK_IDLE while the bank of its parity is busy.
  assign load_go = (state_q == BANK_IDLE) && sof_req && !busy_q[parity_q];
  assign ack_go  = (state_q == BANK_RUN) && derive_bank_done && check_bank_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= BANK_IDLE;
    end else begin
      unique case (state_q)
        BANK_IDLE: if (load_go) state_q <= BANK_START;
        BANK_START: state_q <= BANK_RUN;
        BANK_RUN: if (ack_go) state_q <= BANK_ACK;
        default: state_q <= BANK_IDLE;
      endcase
    end
  end

  // PARITY AND BUSY FLAGS
  // A refused frame neither takes its bank nor advances the parity, so the next frame
  // loads the same bank and UPDATE_HOLD keeps copying the last accepted settings.
  always_comb begin
    busy_set = '0;
    busy_set[parity_q] = ack_go && !(|check_bank_reasons);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_q <= 1'b0;
      busy_q   <= '0;
    end else begin
      if (ack_go && !(|check_bank_reasons)) begin
        parity_q <= !parity_q;
      end
      if (ack_go || (|bank_release)) begin
        busy_q <= (busy_q & ~bank_release) | busy_set;
      end
    end
  end

  // FRAME-START SNAPSHOT
  // The frame-start beat is accepted at the port before its bank is loaded, so the staging copy
  // and UPDATE_HOLD are copied as the beat enters. A write after that reaches the next frame.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_pending_q <= 1'b0;
    end else if (sof_snap) begin
      snap_pending_q <= 1'b1;
    end else if (load_go) begin
      snap_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_hold_q <= 1'b0;
      snap_cfg_q  <= CFG_RESET;
    end else if (sof_snap) begin
      snap_hold_q <= ctrl_bank_hold;
      snap_cfg_q  <= stage_bank_cfg;
    end
  end

  // BANK LOAD
  assign load_hold   = snap_pending_q ? snap_hold_q : ctrl_bank_hold;
  assign load_stage  = snap_pending_q ? snap_cfg_q : stage_bank_cfg;
  assign load_source = load_hold ? bank_q[!parity_q] : load_stage;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign load_en[b]   = load_go && (parity_q == 1'(b));
    assign derive_en[b] = ack_go && (parity_q == 1'(b));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_q[b] <= CFG_RESET;
      end else if (load_en[b]) begin
        bank_q[b] <= load_source;
      end else if (derive_en[b]) begin
        bank_q[b].groups <= derive_bank_groups;
        bank_q[b].last_group_pixels <= derive_bank_last_group_pixels;
        bank_q[b].width_bpp <= derive_bank_width_bpp;
        bank_q[b].comp_bits <= derive_bank_comp_bits;
        bank_q[b].lmax <= derive_bank_lmax;
        bank_q[b].worst_group <= derive_bank_worst_group;
        bank_q[b].flush_bound <= derive_bank_flush_bound;
        bank_q[b].qp_max <= derive_bank_qp_max;
      end
    end
  end

  // DERIVE AND CHECK
  hsr_cfg_derive u_derive (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .bank_derive_start            (state_q == BANK_START),
      .bank_derive_width            (bank_q[parity_q].slice_width),
      .bank_derive_bpp_x16          (bank_q[parity_q].bpp_x16),
      .bank_derive_depth            (bank_q[parity_q].depth),
      .bank_derive_ycbcr            (bank_q[parity_q].ycbcr),
      .bank_derive_crc_en           (bank_q[parity_q].crc_en),
      .derive_bank_done             (derive_bank_done),
      .derive_bank_groups           (derive_bank_groups),
      .derive_bank_last_group_pixels(derive_bank_last_group_pixels),
      .derive_bank_width_bpp        (derive_bank_width_bpp),
      .derive_bank_comp_bits        (derive_bank_comp_bits),
      .derive_bank_lmax             (derive_bank_lmax),
      .derive_bank_worst_group      (derive_bank_worst_group),
      .derive_bank_flush_bound      (derive_bank_flush_bound),
      .derive_bank_qp_max           (derive_bank_qp_max)
  );

  hsr_cfg_check #(
      .NUM_SLICES     (NUM_SLICES),
      .PIXELS_PER_BEAT(PIXELS_PER_BEAT),
      .MAX_SLICE_WIDTH(MAX_SLICE_WIDTH)
  ) u_check (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .bank_check_start        (state_q == BANK_START),
      .bank_check_slices       (bank_q[parity_q].slices),
      .bank_check_width        (bank_q[parity_q].slice_width),
      .bank_check_bpp_x16      (bank_q[parity_q].bpp_x16),
      .bank_check_slice_height (bank_q[parity_q].slice_height),
      .bank_check_frame_height (bank_q[parity_q].frame_height),
      .bank_check_depth        (bank_q[parity_q].depth),
      .bank_check_model_size   (bank_q[parity_q].model_size),
      .bank_check_init_offset  (bank_q[parity_q].init_offset),
      .bank_check_crc_en       (bank_q[parity_q].crc_en),
      .derive_check_flush_bound(derive_bank_flush_bound),
      .derive_check_worst_group(derive_bank_worst_group),
      .derive_check_groups     (derive_bank_groups),
      .derive_check_width_bpp  (derive_bank_width_bpp),
      .check_bank_done         (check_bank_done),
      .check_bank_reasons      (check_bank_reasons)
  );

  // ACKNOWLEDGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q <= 1'b0;
    end else begin
      ack_q <= ack_go;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_parity_q <= 1'b0;
      ack_refused_q <= 1'b0;
      reasons_q <= '0;
    end else if (ack_go) begin
      ack_parity_q <= parity_q;
      ack_refused_q <= |check_bank_reasons;
      reasons_q <= check_bank_reasons;
    end
  end

  // OUTPUTS
  assign sof_ack = ack_q;
  assign sof_parity = ack_parity_q;
  assign sof_refused = ack_refused_q;
  assign cfg_bank = bank_q;
  assign bank_regs_busy = busy_q;
  assign bank_regs_load = load_en;
  assign bank_regs_reasons = reasons_q;

endmodule
