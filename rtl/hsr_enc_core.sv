// Coding core of an encoder slice engine: source pixels of one slice to coded group records.
module hsr_enc_core
  import hsr_pkg::*;
  import hsr_enc_core_pkg::*;
#(
    parameter int unsigned MAX_SLICE_WIDTH = 960
) (
    input  logic        clk,
    input  logic        rst_n,
    input  hsr_cfg_t    cfg_bank  [2],
    // source pixels of the slice
    input  logic        in_valid,
    input  hsr_in_pix_t in_pix,
    output logic        in_ready,
    // coded groups
    output logic        grp_valid,
    output hsr_group_t  grp,
    input  logic        stall_next      // stall of the next cycle, taken with grp_valid when low
);

  // STALL
  // The stall is registered here from its next value, so that the register sits beside the
  // core's loads rather than in the mux-word model.
  logic stall;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall <= 1'b0;
    end else begin
      stall <= stall_next;
    end
  end

  // LOOKAHEAD
  logic           head_valid;
  enc_src_group_t head;
  logic           next_valid;
  enc_src_group_t next;
  logic           head_pop;
  logic           lb_rd_line_start;
  logic           lb_rd_next;
  hsr_cpix_t      lb_rd_pix;
  logic           lb_rd_valid;

  hsr_enc_lookahead u_lookahead (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_bank        (cfg_bank),
      .stall           (stall),
      .in_valid        (in_valid),
      .in_pix          (in_pix),
      .in_ready        (in_ready),
      .lb_rd_line_start(lb_rd_line_start),
      .lb_rd_next      (lb_rd_next),
      .lb_rd_pix       (lb_rd_pix),
      .head_valid      (head_valid),
      .head            (head),
      .next_valid      (next_valid),
      .next            (next),
      .head_pop        (head_pop)
  );

  // COLOUR HISTORY MATCH
  logic                                          match_ready;
  logic                                          match_found;
  logic      [GROUP_PIXELS-1:0][ICH_INDEX_W-1:0] ich_pick_index;
  hsr_cpix_t [GROUP_PIXELS-1:0]                  ich_pick_pix;
  logic                                          decide_row_start;
  logic                                          ich_push_en;
  hsr_cpix_t                                     ich_push_pix;
  logic      [        QP_W-1:0]                  rc_decide_qp;
  logic                                          rc_decide_en;

  hsr_enc_ich_match u_ich_match (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_bank        (cfg_bank),
      .head_valid      (head_valid),
      .head            (head),
      .next_valid      (next_valid),
      .next            (next),
      .decide_fire     (rc_decide_en),
      .decide_row_start(decide_row_start),
      .decide_qp       (rc_decide_qp),
      .match_ready     (match_ready),
      .match_found     (match_found),
      .pick_index      (ich_pick_index),
      .pick_pix        (ich_pick_pix),
      .push_en         (ich_push_en),
      .push_pix        (ich_push_pix)
  );

  // DECISION AND RATE MODEL
  logic                          rc_parity;
  logic                          rc_line_start;
  logic                          rc_row_start;
  logic                          rc_decide_ready;
  logic                          rc_decide_flat;
  logic                          rc_decide_coarse;
  logic       [        QP_W-1:0] rc_prev_qp;
  logic                          rc_report_en;
  logic       [GROUP_BITS_W-1:0] rc_report_con;
  logic       [     STUFF_W-1:0] rc_report_stuff;
  logic                          loop_free;
  logic                          group_valid;
  enc_group_t                    group;

  hsr_enc_decide u_decide (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_bank        (cfg_bank),
      .stall           (stall),
      .head_valid      (head_valid),
      .head            (head),
      .next_valid      (next_valid),
      .next_flat       (next.flat),
      .head_pop        (head_pop),
      .rc_parity       (rc_parity),
      .rc_line_start   (rc_line_start),
      .rc_row_start    (rc_row_start),
      .rc_decide_ready (rc_decide_ready),
      .rc_decide_en    (rc_decide_en),
      .rc_decide_flat  (rc_decide_flat),
      .rc_decide_qp    (rc_decide_qp),
      .rc_decide_coarse(rc_decide_coarse),
      .match_ready     (match_ready),
      .match_found     (match_found),
      .decide_row_start(decide_row_start),
      .loop_free       (loop_free),
      .group_valid     (group_valid),
      .group           (group)
  );

  hsr_rate_ctrl u_rate_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_bank     (cfg_bank),
      .cfg_parity   (rc_parity),
      .line_start   (rc_line_start),
      .row_start    (rc_row_start),
      .decide_ready (rc_decide_ready),
      .decide_en    (rc_decide_en),
      .decide_flat  (rc_decide_flat),
      .decide_qp    (rc_decide_qp),
      .decide_coarse(rc_decide_coarse),
      .prev_qp      (rc_prev_qp),
      .report_en    (rc_report_en),
      .report_con   (rc_report_con),
      .report_stuff (rc_report_stuff)
  );

  // PREDICTION LOOP
  logic                                    lb_wr_line_start;
  logic                                    lb_wr_en;
  hsr_cpix_t                               lb_wr_pix;
  logic                                    loop_valid;
  logic       [PIXEL_CNT_W-1:0]            loop_slot;
  logic       [   NUM_COMP-1:0][RES_W-1:0] loop_error;
  logic       [   NUM_COMP-1:0][RES_W-2:0] loop_lead;
  enc_group_t                              loop_group;

  hsr_enc_loop u_loop (
      .clk             (clk),
      .rst_n           (rst_n),
      .stall           (stall),
      .group_valid     (group_valid),
      .group           (group),
      .loop_free       (loop_free),
      .ich_pick_index  (ich_pick_index),
      .ich_pick_pix    (ich_pick_pix),
      .lb_wr_line_start(lb_wr_line_start),
      .lb_wr_en        (lb_wr_en),
      .lb_wr_pix       (lb_wr_pix),
      .ich_push_en     (ich_push_en),
      .ich_push_pix    (ich_push_pix),
      .out_valid       (loop_valid),
      .out_slot        (loop_slot),
      .out_error       (loop_error),
      .out_lead        (loop_lead),
      .out_group       (loop_group)
  );

  hsr_linebuf #(
      .MAX_SLICE_WIDTH(MAX_SLICE_WIDTH)
  ) u_linebuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .line_start   (1'b0),
      .rd_line_start(lb_rd_line_start),
      .wr_line_start(lb_wr_line_start),
      .rd_next      (lb_rd_next),
      .rd_pix       (lb_rd_pix),
      .rd_valid     (lb_rd_valid),
      .wr_en        (lb_wr_en),
      .wr_pix       (lb_wr_pix)
  );

  // SIZES AND RECORD
  hsr_enc_sizes u_sizes (
      .clk         (clk),
      .rst_n       (rst_n),
      .stall       (stall),
      .in_valid    (loop_valid),
      .in_slot     (loop_slot),
      .in_error    (loop_error),
      .in_lead     (loop_lead),
      .in_group    (loop_group),
      .report_en   (rc_report_en),
      .report_con  (rc_report_con),
      .report_stuff(rc_report_stuff),
      .grp_valid   (grp_valid),
      .grp         (grp)
  );

endmodule
