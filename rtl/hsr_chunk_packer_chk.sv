// Assertions of the chunk packer.
module hsr_chunk_packer_chk
  import hsr_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8,
    parameter int unsigned OUT_DEPTH  = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start,
    input logic [ LINE_BITS_W-1:0] start_bits,
    input logic [            31:0] start_beats,
    input logic [            31:0] start_last_bytes,
    input logic [            31:0] occupancy,
    input logic                    ret_valid,
    input logic                    ret_beat_valid,
    input logic [  NUM_SLICES-1:0] beat_valid,
    input logic                    m_axis_tvalid,
    input logic                    m_axis_tready,
    input logic [ CHUNK_BUS_W-1:0] m_axis_tdata,
    input logic [CHUNK_KEEP_W-1:0] m_axis_tkeep,
    input logic                    m_axis_tlast,
    input logic                    m_axis_tuser,
    input logic                    frame_cut,
    input logic                    frame_cut_bank,
    input logic [             1:0] cut_valid,
    input logic                    open,
    input logic                    start_first,
    input logic                    close,
    input logic                    busy,
    input logic [             1:0] bank_release,
    input logic                    frame_done
);

  logic [CHUNK_BUS_W-1:0] kept_bits;

  always_comb begin
    for (int lane = 0; lane < CHUNK_KEEP_W; lane++) kept_bits[8*lane+:8] = {8{m_axis_tkeep[lane]}};
  end

  // CHUNK SHAPE
  // ceil(B / 256) beats, and ceil(B / 8) bytes of which the last beat keeps the rest.
  beats_cover_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
                   start |-> (start_beats * CHUNK_BUS_W >= 32'(start_bits))
                             && ((start_beats - 1) * CHUNK_BUS_W < 32'(start_bits)));

  last_beat_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
                   start |-> (start_last_bytes + CHUNK_KEEP_W * (start_beats - 1))
                             == (32'(start_bits) + 7) / 8);

  // RETURN PATH
  output_fifo_fits :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= OUT_DEPTH);

  // A beat returns exactly when one was granted, and from the granted slice. The slice index
  // is read only with a return, because it has no reset.
  beat_returns_when_granted :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid == (|beat_valid));

  beat_returns_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid |-> ret_beat_valid);

  one_beat_returns :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(beat_valid));

  // CHUNK STREAM
  beat_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (m_axis_tvalid && !m_axis_tready)
                   |=> m_axis_tvalid
                       && $stable(
      {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser}
  ));

  keep_full_before_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (m_axis_tvalid && !m_axis_tlast) |-> &m_axis_tkeep);

  keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_tvalid |-> m_axis_tkeep[0] && ((m_axis_tkeep & (m_axis_tkeep + 1'b1)) == '0));

  unkept_lanes_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_tvalid |-> (m_axis_tdata & ~kept_bits) == '0);

  // FRAME END
  one_cut_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n) frame_cut |-> !cut_valid[frame_cut_bank]);

  frame_ends_before_next :
  assert property (@(posedge clk) disable iff (!rst_n) (start && start_first) |-> !open);

  close_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) close |-> !busy && !m_axis_tvalid);

  release_with_frame_done :
  assert property (@(posedge clk) disable iff (!rst_n) frame_done == (|bank_release));

  one_release :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_release));

endmodule

bind hsr_chunk_packer hsr_chunk_packer_chk #(
    .NUM_SLICES(NUM_SLICES),
    .OUT_DEPTH (OUT_DEPTH)
) u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .start           (start),
    .start_bits      (start_bits),
    .start_beats     (32'(start_beats)),
    .start_last_bytes(32'(start_last_bytes)),
    .occupancy       (32'(occupancy)),
    .ret_valid       (ret_valid),
    .ret_beat_valid  (beat_valid[ret_slice]),
    .beat_valid      (beat_valid),
    .m_axis_tvalid   (m_axis_tvalid),
    .m_axis_tready   (m_axis_tready),
    .m_axis_tdata    (m_axis_tdata),
    .m_axis_tkeep    (m_axis_tkeep),
    .m_axis_tlast    (m_axis_tlast),
    .m_axis_tuser    (m_axis_tuser),
    .frame_cut       (frame_cut),
    .frame_cut_bank  (frame_cut_bank),
    .cut_valid       (cut_valid),
    .open            (open),
    .start_first     (start_first),
    .close           (close),
    .busy            (busy),
    .bank_release    (bank_release),
    .frame_done      (frame_done)
);
