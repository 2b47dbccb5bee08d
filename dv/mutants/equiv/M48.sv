// Miter of M48: the chunk demux whose CRC framing flag resets to 1 against the original.
module hsr_chunk_demux_miter
  import hsr_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8
) (
    input logic                        clk,
    input logic                        rst_n,
    input hsr_cfg_t                    cfg_0,
    input hsr_cfg_t                    cfg_1,
    input logic                        stream_open,
    input logic                        s_axis_tvalid,
    input logic     [ CHUNK_BUS_W-1:0] s_axis_tdata,
    input logic     [CHUNK_KEEP_W-1:0] s_axis_tkeep,
    input logic                        s_axis_tlast,
    input logic                        s_axis_tuser,
    input logic                        sof_ack,
    input logic                        sof_parity,
    input logic                        sof_refused,
    input logic     [  NUM_SLICES-1:0] rx_ready,
    input logic                        abort_done
);

  // RESET
  logic fv_first = 1'b1;

  always_ff @(posedge clk) fv_first <= 1'b0;

  // Both copies start from the same state, including the input FIFO's entries, which have no
  // reset.
  always_comb begin
    if (fv_first) begin
      assume (!rst_n);
      assume (a.u_input_fifo.mem_q[0] == b.u_input_fifo.mem_q[0]);
      assume (a.u_input_fifo.mem_q[1] == b.u_input_fifo.mem_q[1]);
    end
  end

  // COPIES
  hsr_cfg_t cfg_bank[2];

  assign cfg_bank[0] = cfg_0;
  assign cfg_bank[1] = cfg_1;

  logic [1:0]                  s_axis_tready;
  logic [1:0]                  sof_req;
  logic [1:0][ NUM_SLICES-1:0] rx_valid;
  logic [1:0][CHUNK_BUS_W-1:0] rx_data;
  logic [1:0]                  rx_chunk_first;
  logic [1:0][LINE_BITS_W-1:0] rx_line_bits;
  logic [1:0]                  rx_row_first;
  logic [1:0]                  rx_frame_first;
  logic [1:0]                  rx_parity;
  logic [1:0][ NUM_SLICES-1:0] rx_damaged;
  logic [1:0]                  frame_abort;
  logic [1:0][ NUM_SLICES-1:0] slice_err;
  logic [1:0][ NUM_SLICES-1:0] crc_fail;
  logic [1:0]                  sof_early;
  logic [1:0]                  stray_beat;

  hsr_chunk_demux #(
      .NUM_SLICES(NUM_SLICES)
  ) a (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_bank      (cfg_bank),
      .stream_open   (stream_open),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready[0]),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tkeep  (s_axis_tkeep),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tuser  (s_axis_tuser),
      .sof_req       (sof_req[0]),
      .sof_ack       (sof_ack),
      .sof_parity    (sof_parity),
      .sof_refused   (sof_refused),
      .rx_valid      (rx_valid[0]),
      .rx_ready      (rx_ready),
      .rx_data       (rx_data[0]),
      .rx_chunk_first(rx_chunk_first[0]),
      .rx_line_bits  (rx_line_bits[0]),
      .rx_row_first  (rx_row_first[0]),
      .rx_frame_first(rx_frame_first[0]),
      .rx_parity     (rx_parity[0]),
      .rx_damaged    (rx_damaged[0]),
      .frame_abort   (frame_abort[0]),
      .abort_done    (abort_done),
      .slice_err     (slice_err[0]),
      .crc_fail      (crc_fail[0]),
      .sof_early     (sof_early[0]),
      .stray_beat    (stray_beat[0])
  );

  hsr_chunk_demux_mutant #(
      .NUM_SLICES(NUM_SLICES)
  ) b (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_bank      (cfg_bank),
      .stream_open   (stream_open),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready[1]),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tkeep  (s_axis_tkeep),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tuser  (s_axis_tuser),
      .sof_req       (sof_req[1]),
      .sof_ack       (sof_ack),
      .sof_parity    (sof_parity),
      .sof_refused   (sof_refused),
      .rx_valid      (rx_valid[1]),
      .rx_ready      (rx_ready),
      .rx_data       (rx_data[1]),
      .rx_chunk_first(rx_chunk_first[1]),
      .rx_line_bits  (rx_line_bits[1]),
      .rx_row_first  (rx_row_first[1]),
      .rx_frame_first(rx_frame_first[1]),
      .rx_parity     (rx_parity[1]),
      .rx_damaged    (rx_damaged[1]),
      .frame_abort   (frame_abort[1]),
      .abort_done    (abort_done),
      .slice_err     (slice_err[1]),
      .crc_fail      (crc_fail[1]),
      .sof_early     (sof_early[1]),
      .stray_beat    (stray_beat[1])
  );

  // REGISTER BANKS
  // A bank is never written while its frame runs, so CRC_EN holds from the frame's load to its
  // last beat. Every other field is left free.
  localparam logic [2:0] LOAD = 3'd2;  // the demux's ST_LOAD and ST_RUN
  localparam logic [2:0] RUN = 3'd3;

  logic       running_q;
  logic       parity_q;
  logic [1:0] crc_en_q;

  always_ff @(posedge clk) begin
    running_q <= (a.state == LOAD) || (a.state == RUN);
    parity_q  <= a.frame_parity;
    crc_en_q  <= {cfg_1.crc_en, cfg_0.crc_en};
  end

  always_comb begin
    if (!fv_first && running_q && (a.state == RUN)) begin
      assume (cfg_bank[parity_q].crc_en == crc_en_q[parity_q]);
    end
  end

  // PROPERTIES
  same_outputs_a :
  assert property (@(posedge clk) fv_first || (s_axis_tready[0] == s_axis_tready[1] &&
      sof_req[0] == sof_req[1] && rx_valid[0] == rx_valid[1] && rx_data[0] == rx_data[1] &&
      rx_chunk_first[0] == rx_chunk_first[1] && rx_line_bits[0] == rx_line_bits[1] &&
      rx_row_first[0] == rx_row_first[1] && rx_frame_first[0] == rx_frame_first[1] &&
      rx_parity[0] == rx_parity[1] && rx_damaged[0] == rx_damaged[1] &&
      frame_abort[0] == frame_abort[1] && slice_err[0] == slice_err[1] &&
      crc_fail[0] == crc_fail[1] && sof_early[0] == sof_early[1] &&
      stray_beat[0] == stray_beat[1]));

  // INDUCTION INVARIANTS
  // Until the first beat with CRC_EN leaves the input FIFO, the oldest such beat in the FIFO is a
  // chunk's first, and a frame with CRC_EN that is inside a chunk still has a beat in the FIFO.
  // That beat overwrites the flag without reading it, and from then on the copies agree.
  localparam int unsigned SLICE_IDX_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;

  typedef struct packed {
    logic [CHUNK_BUS_W-1:0] data;
    logic [SLICE_IDX_W-1:0] slice;
    logic                   chunk_first;
    logic [LINE_BITS_W-1:0] line_bits;
    logic                   row_first;
    logic                   frame_first;
    logic                   parity;
    logic                   damaged;
    logic                   chunk_last;
    logic                   crc_en;
    logic [CRC_W-1:0]       crc_term;
    logic [CRC_W-1:0]       crc_diff;
  } beat_t;  // as in the demux

  logic  fresh;  // no beat with CRC_EN taken since reset
  beat_t head;
  beat_t second;
  logic  head_crc;
  logic  second_crc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh <= 1'b1;
    end else if (a.beat_take_s1 && a.beat_s1.crc_en) begin
      fresh <= 1'b0;
    end
  end

  assign head = a.u_input_fifo.rd_ptr_q ? a.u_input_fifo.mem_q[1] : a.u_input_fifo.mem_q[0];
  assign second = a.u_input_fifo.rd_ptr_q ? a.u_input_fifo.mem_q[0] : a.u_input_fifo.mem_q[1];
  assign head_crc = (a.u_input_fifo.count_q != '0) && head.crc_en;
  assign second_crc = (a.u_input_fifo.count_q == 2'd2) && second.crc_en;

  fifo_layout_a :
  assert property (@(posedge clk) fv_first || (a.u_input_fifo.count_q <= 2'd2 &&
      a.u_input_fifo.wr_ptr_q == (a.u_input_fifo.rd_ptr_q ^ a.u_input_fifo.count_q[0]) &&
      a.u_input_fifo.empty_q == (a.u_input_fifo.count_q == '0) &&
      a.u_input_fifo.full_q == (a.u_input_fifo.count_q == 2'd2)));

  run_follows_load_a :
  assert property (@(posedge clk) fv_first || !(a.state == RUN) ||
      (running_q && parity_q == a.frame_parity));

  first_crc_beat_a :
  assert property (@(posedge clk) fv_first || !fresh ||
      ((!head_crc || head.chunk_first) && (head_crc || !second_crc || second.chunk_first)));

  crc_chunk_queued_a :
  assert property (@(posedge clk) fv_first || !fresh || !(a.state == RUN) || !running_q ||
      !crc_en_q[parity_q] || (a.beat_count == '0) || head_crc || second_crc);

  same_flag_a :
  assert property (@(posedge clk) fv_first || fresh || (a.crc_framing == b.crc_framing));

  same_state_a :
  assert property (@(posedge clk) fv_first || (a.state == b.state &&
      a.frame_parity == b.frame_parity && a.drop_first == b.drop_first &&
      a.running == b.running && a.beat_crc_bits == b.beat_crc_bits &&
      a.beat_field_end == b.beat_field_end && a.beat_tail == b.beat_tail &&
      a.u_input_fifo.wr_ptr_q == b.u_input_fifo.wr_ptr_q &&
      a.u_input_fifo.rd_ptr_q == b.u_input_fifo.rd_ptr_q &&
      a.u_input_fifo.count_q == b.u_input_fifo.count_q &&
      a.u_input_fifo.full_q == b.u_input_fifo.full_q &&
      a.u_input_fifo.empty_q == b.u_input_fifo.empty_q && a.beat_count == b.beat_count &&
      a.slice_index == b.slice_index && a.row_line == b.row_line &&
      a.frame_line == b.frame_line && a.frame_first_beat == b.frame_first_beat &&
      a.frac_line == b.frac_line && a.bits_line == b.bits_line && a.frac_next == b.frac_next &&
      a.bits_next == b.bits_next && a.beats_line == b.beats_line &&
      a.keep_last == b.keep_last && a.last_crc_bits == b.last_crc_bits &&
      a.prev_crc_bits == b.prev_crc_bits && a.crc_state == b.crc_state &&
      a.framing_seen == b.framing_seen &&
      a.slice_err == b.slice_err && a.crc_fail == b.crc_fail &&
      a.rx_damaged == b.rx_damaged && a.frame_abort == b.frame_abort &&
      a.stray_beat == b.stray_beat));

  beat_t [1:0] entry_a;
  beat_t [1:0] entry_b;

  assign entry_a[0] = a.u_input_fifo.mem_q[0];
  assign entry_a[1] = a.u_input_fifo.mem_q[1];
  assign entry_b[0] = b.u_input_fifo.mem_q[0];
  assign entry_b[1] = b.u_input_fifo.mem_q[1];

  same_entries_a :
  assert property (@(posedge clk) fv_first || entry_a == entry_b);

endmodule
