// Assertions of the chunk demultiplexer, bound to every hsr_chunk_demux.
module hsr_chunk_demux_chk
  import hsr_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8,
    parameter int unsigned BEAT_W     = CHUNK_BUS_W
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    stream_open,
    input logic                    s_axis_tvalid,
    input logic                    s_axis_tready,
    input logic [ CHUNK_BUS_W-1:0] s_axis_tdata,
    input logic [CHUNK_KEEP_W-1:0] s_axis_tkeep,
    input logic                    s_axis_tlast,
    input logic                    s_axis_tuser,
    input logic                    sof_req,
    input logic                    sof_ack,
    input logic [  NUM_SLICES-1:0] rx_valid,
    input logic [  NUM_SLICES-1:0] rx_ready,
    input logic [  NUM_SLICES-1:0] slice_err,
    input logic [  NUM_SLICES-1:0] rx_damaged,
    input logic [  NUM_SLICES-1:0] crc_fail,
    input logic                    running,
    input logic                    run_state,
    input logic                    start_held,
    input logic                    beat_accept,
    input logic                    frame_abort,
    input logic                    beat_valid_s1,
    input logic [      BEAT_W-1:0] beat_s1,
    input logic                    target_ready_s1,
    input logic                    beat_take_s1,
    input logic                    chunk_first_s1,
    input logic                    chunk_last_s1,
    input logic                    damaged_s1,
    input logic                    crc_en_s1,
    input logic                    chunk_first,
    input logic                    beat_last,
    input logic                    second_last,
    input logic                    frame_crc_en,
    input logic [             8:0] crc_bits,
    input logic [             8:0] field_end,
    input logic                    crc_check_s1,
    input logic                    input_full,
    input logic [             1:0] input_count
);

  // The reset is asynchronous in the design and only disables the properties here.
  /* verilator lint_off SYNCASYNCNET */

  // CHUNK STREAM
  in_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tkeep
  ) && $stable(
      s_axis_tlast
  ) && $stable(
      s_axis_tuser
  ));

  // FRAME START
  sof_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n) sof_req && !sof_ack |=> sof_req);

  sof_ack_a :
  assert property (@(posedge clk) disable iff (!rst_n) sof_ack |-> sof_req);

  // RECEIVE BUFFERS
  rx_one_target_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rx_valid));

  // Ready is low only while the stream is closed, in the first cycle after reset, while a
  // frame-start beat waits for its bank (the bank is loaded from the staging registers when the
  // beat is accepted) or for the abort of a short frame, or while the input FIFO is full, which
  // needs a refusal by the receive buffer of its oldest beat, a full buffer by that buffer's own
  // checker.
  in_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |-> !stream_open || !running || start_held ||
      (run_state && input_full));

  // Nothing moves while CTRL.ENABLE is clear, and a held beat stays offered.
  in_closed_a :
  assert property (@(posedge clk) disable iff (!rst_n) !stream_open |-> !s_axis_tready);

  input_full_a :
  assert property (@(posedge clk) disable iff (!rst_n) input_full |-> $past(
      beat_valid_s1 && !target_ready_s1
  ));

  rx_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) (|rx_valid) == beat_valid_s1);

  rx_take_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid_s1 |-> target_ready_s1 == (|(rx_valid & rx_ready)));

  // INPUT FIFO
  in_accept_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_accept |-> s_axis_tvalid && s_axis_tready && !input_full);

  head_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid_s1 && !target_ready_s1 |=> beat_valid_s1 && $stable(
      beat_s1
  ));

  // The abort comes after every beat ahead of the early frame start has entered its buffer, so
  // the flush drops them there and no beat is withdrawn from a buffer's write port.
  abort_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n) frame_abort |-> !beat_valid_s1);

  // Beats taken from the link less those handed to a buffer. It is never negative and is
  // exactly the FIFO's count, so no beat is lost or sent twice.
  logic signed [3:0] beats_in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_in_flight <= '0;
    end else begin
      beats_in_flight <= beats_in_flight + 4'(beat_accept) - 4'(beat_valid_s1 && target_ready_s1);
    end
  end

  in_flight_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (beats_in_flight >= 0) && (beats_in_flight <= 2) && (beats_in_flight == 4'(input_count)));

  // A chunk's later damaged beats mark it again, and only its first damaged flag is counted.
  logic signed [3:0] damaged_pending;
  logic              damaged_again;  // set below, with the chunk's framing flag

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      damaged_pending <= '0;
    end else begin
      damaged_pending <= damaged_pending + 4'(|slice_err) + 4'(|crc_fail) -
          4'((|rx_damaged) && !damaged_again);
    end
  end

  slice_err_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(slice_err));

  rx_damaged_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rx_damaged));

  // Every damaged flag of a buffer follows the event of its beat, never precedes it
  damaged_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) (damaged_pending >= 0) && (damaged_pending <= 3));

  // ONE SLICE ERROR A CHUNK
  // The event of a beat comes in the cycle after the port accepts it.
  logic accept_q;
  logic accept_first_q;
  logic slice_err_seen;  // the chunk at the port has had its slice error

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q       <= 1'b0;
      accept_first_q <= 1'b0;
      slice_err_seen <= 1'b0;
    end else begin
      accept_q       <= beat_accept;
      accept_first_q <= beat_accept && chunk_first;
      if (accept_q) begin
        slice_err_seen <= (|slice_err) || (slice_err_seen && !accept_first_q);
      end
    end
  end

  slice_err_beat_a :
  assert property (@(posedge clk) disable iff (!rst_n) |slice_err |-> accept_q);

  slice_err_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      |slice_err |-> !(slice_err_seen && !accept_first_q));

  // CHUNK CRC
  crc_fail_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(crc_fail));

  crc_damaged_a :
  assert property (@(posedge clk) disable iff (!rst_n) (crc_fail & ~rx_damaged) == '0);

  // A failure belongs to the last beat of a chunk sent with the CRC on, taken in the cycle before.
  crc_fail_source_a :
  assert property (@(posedge clk) disable iff (!rst_n) |crc_fail |-> $past(
      beat_take_s1 && chunk_last_s1 && crc_en_s1
  ));

  // The message is never wider than a beat, and the field of a last beat ends inside it.
  crc_bits_a :
  assert property (@(posedge clk) disable iff (!rst_n) beat_accept |-> crc_bits <= 9'd256);

  // The registered count of message bits is that of a full beat except on the last two beats.
  crc_bits_full_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_accept && !beat_last && !second_last |-> crc_bits == 9'd256);

  crc_field_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_accept && beat_last && frame_crc_en |-> field_end >= 9'd1 && field_end <= 9'd256);

  // A chunk with a tlast or tkeep error is not checked. The flag is kept here apart from the
  // design's own.
  logic framing_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      framing_seen <= 1'b0;
    end else if (beat_take_s1) begin
      framing_seen <= (framing_seen && !chunk_first_s1) || damaged_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      damaged_again <= 1'b0;
    end else begin
      damaged_again <= beat_take_s1 && damaged_s1 && framing_seen && !chunk_first_s1;
    end
  end

  crc_framing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      crc_check_s1 |-> !damaged_s1 && !(framing_seen && !chunk_first_s1));

  crc_check_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid_s1 && chunk_last_s1 && crc_en_s1 && !damaged_s1 &&
      !(framing_seen && !chunk_first_s1) |-> crc_check_s1);

endmodule

bind hsr_chunk_demux hsr_chunk_demux_chk #(
    .NUM_SLICES(NUM_SLICES),
    .BEAT_W    ($bits(beat_s1))
) u_hsr_chunk_demux_chk (
    .clk(clk),
    .rst_n(rst_n),
    .stream_open(stream_open),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata(s_axis_tdata),
    .s_axis_tkeep(s_axis_tkeep),
    .s_axis_tlast(s_axis_tlast),
    .s_axis_tuser(s_axis_tuser),
    .sof_req(sof_req),
    .sof_ack(sof_ack),
    .rx_valid(rx_valid),
    .rx_ready(rx_ready),
    .slice_err(slice_err),
    .rx_damaged(rx_damaged),
    .crc_fail(crc_fail),
    .running(running),
    .run_state(state == ST_RUN),
    .start_held   ((state == ST_REQUEST) || (state == ST_LOAD) ||
                   (s_axis_tuser && !(state == ST_RUN && frame_first_beat))),
    .beat_accept(beat_accept),
    .frame_abort(frame_abort),
    .beat_valid_s1(beat_valid_s1),
    .beat_s1(beat_s1),
    .target_ready_s1(target_ready_s1),
    .beat_take_s1(beat_take_s1),
    .chunk_first_s1(beat_s1.chunk_first),
    .chunk_last_s1(beat_s1.chunk_last),
    .damaged_s1(beat_s1.damaged),
    .crc_en_s1(beat_s1.crc_en),
    .chunk_first(beat_count == '0),
    .beat_last(beat_last),
    .second_last(beat_count == beats_line - 8'd2),
    .frame_crc_en(cfg.crc_en),
    .crc_bits(beat_crc_bits),
    .field_end(beat_field_end),
    .crc_check_s1(crc_check_s1),
    .input_full(input_full),
    .input_count(input_count)
);
