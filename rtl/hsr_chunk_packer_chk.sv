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
    input logic                    frame_done,
    // chunk CRC
    input logic                    start_crc_en,
    input logic                    ret_first_beat,
    input logic                    ret_crc_en,
    input logic                    ret_field,
    input logic                    ret_last,
    input logic [ CHUNK_BUS_W-1:0] ret_data,
    input logic [ CHUNK_BUS_W-1:0] ret_masked,
    input logic [       CRC_W-1:0] crc_state_in,
    input logic [       CRC_W-1:0] crc_state_next,
    input logic [       CRC_W-1:0] crc_result_q,
    input logic                    crc_zero_beat_q,
    input logic [       CRC_W-1:0] crc_zero_stepped,
    input logic                    field_valid,
    input logic                    field_high,
    input logic                    field_low,
    input logic [ CHUNK_BUS_W-1:0] asm_data,
    // output buffer
    input logic                    fifo_push,
    input logic                    fifo_full,
    input logic                    fifo_empty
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

  // OUTPUT BUFFER
  fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> !fifo_full);

  fifo_behind_register :
  assert property (@(posedge clk) disable iff (!rst_n) !fifo_empty |-> m_axis_tvalid);

  flags_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (m_axis_tlast || m_axis_tuser) |-> m_axis_tvalid);

  // CHUNK CRC
  // Each chunk carries a tag from its first beat, so that the field stage can be shown to take
  // the result of its own chunk.
  logic ret_tag;
  logic field_tag;
  logic result_tag;
  logic field_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_tag    <= 1'b0;
      field_tag  <= 1'b0;
      result_tag <= 1'b0;
      field_seen <= 1'b0;
    end else begin
      if (ret_valid) field_tag <= ret_tag ^ ret_first_beat;
      if (ret_valid && ret_first_beat) ret_tag <= !ret_tag;
      if (ret_valid && ret_field) result_tag <= ret_tag ^ ret_first_beat;
      if (ret_valid) field_seen <= !ret_last && ((field_seen && !ret_first_beat) || ret_field);
    end
  end

  crc_chunk_holds_field :
  assert property (@(posedge clk) disable iff (!rst_n)
                   start && start_crc_en |-> start_bits >= LINE_BITS_W'(CRC_W));

  one_field_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ret_valid && ret_crc_en && ret_last
                   |-> (field_seen && !ret_first_beat) != ret_field);

  field_takes_own_result :
  assert property (@(posedge clk) disable iff (!rst_n)
                   field_valid && (field_high || field_low) |-> field_tag == result_tag);

  plain_beat_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ret_valid && !ret_crc_en |-> ret_masked == ret_data ##1 asm_data == $past(
      ret_data
  ));

  hsr_crc_step_chk u_step_chk (
      .clk           (clk),
      .rst_n         (rst_n),
      .crc_step_used (ret_valid && ret_crc_en),
      .crc_step_state(crc_state_in),
      .crc_step_beat (ret_masked),
      .crc_step_next (crc_state_next)
  );

  // The last beat of a straddling field is all field, so its step is taken over zeros.
  hsr_crc_step_chk u_zero_beat_chk (
      .clk           (clk),
      .rst_n         (rst_n),
      .crc_step_used (field_valid && (field_high || field_low) && crc_zero_beat_q),
      .crc_step_state(crc_result_q),
      .crc_step_beat ('0),
      .crc_step_next (crc_zero_stepped)
  );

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
    .frame_done      (frame_done),
    .start_crc_en    (start_crc_en),
    .ret_first_beat  (ret_first_beat),
    .ret_crc_en      (ret_crc_en),
    .ret_field       (ret_field),
    .ret_last        (ret_last),
    .ret_data        (ret_data),
    .ret_masked      (ret_masked),
    .crc_state_in    (crc_state_in),
    .crc_state_next  (crc_state_next),
    .crc_result_q    (crc_result_q),
    .crc_zero_beat_q (crc_zero_beat_q),
    .crc_zero_stepped(crc_zero_stepped),
    .field_valid     (field_valid),
    .field_high      (field_high),
    .field_low       (field_low),
    .asm_data        (asm_beat.data),
    .fifo_push       (fifo_push),
    .fifo_full       (fifo_full),
    .fifo_empty      (fifo_empty)
);
