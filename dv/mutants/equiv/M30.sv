// Miter of M30: the raster output whose open-frame parity resets to 1 against the original.
module hsr_raster_out_miter
  import hsr_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8,
    parameter int unsigned PIXELS_PER_BEAT = 8,
    parameter int unsigned MAX_SLICE_WIDTH = 960,
    parameter int unsigned LEVEL_W = 11
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input hsr_cfg_t                                           cfg_0,
    input hsr_cfg_t                                           cfg_1,
    input logic                                               frame_abort,
    input logic                                               abort_parity,
    input logic         [           1:0]                      bank_take,
    input hsr_bus_pix_t [NUM_SLICES-1:0][PIXELS_PER_BEAT-1:0] buf_rd_data,
    input logic         [NUM_SLICES-1:0]                      buf_rd_avail,
    input logic         [NUM_SLICES-1:0][        LEVEL_W-1:0] buf_level,
    input logic         [NUM_SLICES-1:0]                      buf_line_valid,
    input logic         [NUM_SLICES-1:0]                      buf_line_frame_first,
    input logic         [NUM_SLICES-1:0]                      buf_line_parity,
    input logic                                               m_axis_tready
);

  localparam int unsigned DATA_W = PIXEL_W * PIXELS_PER_BEAT;

  // RESET
  logic fv_first = 1'b1;

  always_ff @(posedge clk) fv_first <= 1'b0;

  // Both copies start from the same state, including the flops without reset.
  always_comb begin
    if (fv_first) begin
      assume (!rst_n);
      assume (a.start_thr_q == b.start_thr_q && a.chain_thr_q == b.chain_thr_q &&
              a.read_slice_q == b.read_slice_q && a.read_fill_q == b.read_fill_q &&
              a.read_flags_q == b.read_flags_q && a.u_fifo.mem_q == b.u_fifo.mem_q);
    end
  end

  // COPIES
  hsr_cfg_t cfg_bank[2];

  assign cfg_bank[0] = cfg_0;
  assign cfg_bank[1] = cfg_1;

  logic [1:0]                 abort_done;
  logic [1:0][NUM_SLICES-1:0] buf_rd_en;
  logic [1:0][NUM_SLICES-1:0] buf_line_pop;
  logic [1:0]                 m_axis_tvalid;
  logic [1:0][    DATA_W-1:0] m_axis_tdata;
  logic [1:0]                 m_axis_tuser;
  logic [1:0]                 m_axis_tlast;
  logic [1:0][           1:0] bank_release;
  logic [1:0]                 frame_end;

  hsr_raster_out #(
      .NUM_SLICES     (NUM_SLICES),
      .PIXELS_PER_BEAT(PIXELS_PER_BEAT),
      .MAX_SLICE_WIDTH(MAX_SLICE_WIDTH),
      .LEVEL_W        (LEVEL_W)
  ) a (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_bank            (cfg_bank),
      .frame_abort         (frame_abort),
      .abort_parity        (abort_parity),
      .bank_take           (bank_take),
      .abort_done          (abort_done[0]),
      .buf_rd_en           (buf_rd_en[0]),
      .buf_rd_data         (buf_rd_data),
      .buf_rd_avail        (buf_rd_avail),
      .buf_level           (buf_level),
      .buf_line_valid      (buf_line_valid),
      .buf_line_frame_first(buf_line_frame_first),
      .buf_line_parity     (buf_line_parity),
      .buf_line_pop        (buf_line_pop[0]),
      .m_axis_tvalid       (m_axis_tvalid[0]),
      .m_axis_tready       (m_axis_tready),
      .m_axis_tdata        (m_axis_tdata[0]),
      .m_axis_tuser        (m_axis_tuser[0]),
      .m_axis_tlast        (m_axis_tlast[0]),
      .bank_release        (bank_release[0]),
      .m_axis_frame_end    (frame_end[0])
  );

  hsr_raster_out_mutant #(
      .NUM_SLICES     (NUM_SLICES),
      .PIXELS_PER_BEAT(PIXELS_PER_BEAT),
      .MAX_SLICE_WIDTH(MAX_SLICE_WIDTH),
      .LEVEL_W        (LEVEL_W)
  ) b (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_bank            (cfg_bank),
      .frame_abort         (frame_abort),
      .abort_parity        (abort_parity),
      .bank_take           (bank_take),
      .abort_done          (abort_done[1]),
      .buf_rd_en           (buf_rd_en[1]),
      .buf_rd_data         (buf_rd_data),
      .buf_rd_avail        (buf_rd_avail),
      .buf_level           (buf_level),
      .buf_line_valid      (buf_line_valid),
      .buf_line_frame_first(buf_line_frame_first),
      .buf_line_parity     (buf_line_parity),
      .buf_line_pop        (buf_line_pop[1]),
      .m_axis_tvalid       (m_axis_tvalid[1]),
      .m_axis_tready       (m_axis_tready),
      .m_axis_tdata        (m_axis_tdata[1]),
      .m_axis_tuser        (m_axis_tuser[1]),
      .m_axis_tlast        (m_axis_tlast[1]),
      .bank_release        (bank_release[1]),
      .m_axis_frame_end    (frame_end[1])
  );

  // PROPERTIES
  // The inputs are left free, so the proof holds for any buffer and port behaviour.
  same_outputs_a :
  assert property (@(posedge clk) fv_first || (abort_done[0] == abort_done[1] &&
      buf_rd_en[0] == buf_rd_en[1] && buf_line_pop[0] == buf_line_pop[1] &&
      m_axis_tvalid[0] == m_axis_tvalid[1] && m_axis_tdata[0] == m_axis_tdata[1] &&
      m_axis_tuser[0] == m_axis_tuser[1] && m_axis_tlast[0] == m_axis_tlast[1] &&
      bank_release[0] == bank_release[1] && frame_end[0] == frame_end[1]));

  // The parity is read only while a frame is open, and a frame opens only where the parity is
  // written, so the two copies' parities agree whenever it is read.
  same_open_parity_a :
  assert property (@(posedge clk) fv_first || !a.frame_open_q ||
      a.open_parity_q == b.open_parity_q);

  // Every other flop agrees.
  same_state_a :
  assert property (@(posedge clk) fv_first || (a.parity_q == b.parity_q &&
      a.frame_first_q == b.frame_first_q && a.slices_q == b.slices_q && a.width_q == b.width_q &&
      a.slice_beats_q == b.slice_beats_q && a.frame_height_q == b.frame_height_q &&
      a.start_thr_q == b.start_thr_q && a.chain_thr_q == b.chain_thr_q &&
      a.raster_state == b.raster_state && a.slice_q == b.slice_q && a.beat_q == b.beat_q &&
      a.line_q == b.line_q && a.frame_open_q == b.frame_open_q &&
      a.beat_first_q == b.beat_first_q && a.read_pending_q == b.read_pending_q &&
      a.read_slice_q == b.read_slice_q && a.read_fill_q == b.read_fill_q &&
      a.read_flags_q == b.read_flags_q && a.u_fifo.mem_q == b.u_fifo.mem_q &&
      a.u_fifo.wr_ptr_q == b.u_fifo.wr_ptr_q && a.u_fifo.rd_ptr_q == b.u_fifo.rd_ptr_q &&
      a.u_fifo.count_q == b.u_fifo.count_q && a.u_fifo.full_q == b.u_fifo.full_q &&
      a.u_fifo.empty_q == b.u_fifo.empty_q && a.port_line_q == b.port_line_q &&
      a.abort_run_q == b.abort_run_q && a.abort_keep_q == b.abort_keep_q &&
      a.abort_pass_q == b.abort_pass_q && a.abort_bank_q == b.abort_bank_q &&
      a.bank_held_q == b.bank_held_q));

endmodule
