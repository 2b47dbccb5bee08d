// Assertions of the chunk demultiplexer, bound to every hsr_chunk_demux.
module hsr_chunk_demux_chk
  import hsr_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8
) (
    input logic                    clk,
    input logic                    rst_n,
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
    input logic                    running,
    input logic                    run_state,
    input logic                    start_held,
    input logic                    target_ready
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

  // Ready is low only in the first cycle after reset, while a frame-start beat waits for its
  // bank (the bank is loaded from the staging registers when the beat is accepted) or for the
  // abort of a short frame, or while the receive buffer of the beat's slice is full, which its
  // own checker bounds.
  in_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |-> !running || start_held || (run_state && !target_ready));

  rx_accept_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && s_axis_tready && (|rx_valid) |-> (|(rx_valid & rx_ready)));

  slice_err_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(slice_err));

endmodule

bind hsr_chunk_demux hsr_chunk_demux_chk #(
    .NUM_SLICES(NUM_SLICES)
) u_hsr_chunk_demux_chk (
    .clk(clk),
    .rst_n(rst_n),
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
    .running(running),
    .run_state(state == ST_RUN),
    .start_held   ((state == ST_REQUEST) || (state == ST_LOAD) ||
                   (s_axis_tuser && !(state == ST_RUN && frame_first_beat))),
    .target_ready(rx_ready[slice_index])
);
