// Assertions of the splitter.
module hsr_enc_splitter_chk
  import hsr_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8,
    parameter int unsigned BEAT_W     = 288
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  port_enable,
    input logic                  ctrl_enable,
    input logic                  s_axis_tvalid,
    input logic                  s_axis_tready,
    input logic [    BEAT_W-1:0] s_axis_tdata,
    input logic                  s_axis_tuser,
    input logic                  s_axis_tlast,
    input logic                  sof_req,
    input logic                  sof_ack,
    input logic                  sof_granted,
    input logic                  frame_active,
    input logic                  fill,
    input logic                  fill_push,
    input logic                  line_end,
    input logic                  line_open,
    input logic                  frame_cut,
    input logic [  HEIGHT_W-1:0] frame_cut_lines,
    input logic [NUM_SLICES-1:0] beat_push
);

  // RESET
  // The port is closed while the reset is asserted as well, which a property disabled by
  // that reset cannot see. The check starts at the second edge of reset: a flop whose reset
  // starts low in simulation sees no falling edge and clears only at the first edge, where
  // silicon has cleared it already.
  logic reset_edge_seen = 1'b0;

  always @(posedge clk) begin
    reset_edge_seen <= !rst_n;
    if (!rst_n && reset_edge_seen) begin
      closed_while_reset : assert (!s_axis_tready && !sof_req && (beat_push == '0));
    end
  end

  // PIXEL STREAM
  source_holds_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (s_axis_tvalid && !s_axis_tready)
                   |=> s_axis_tvalid && $stable(
      {s_axis_tdata, s_axis_tuser, s_axis_tlast}
  ));

  closed_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!port_enable || !ctrl_enable) |-> !s_axis_tready);

  frame_start_waits_for_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (s_axis_tvalid && s_axis_tready && s_axis_tuser) |-> sof_granted);

  // BANK HANDSHAKE
  request_held_until_ack :
  assert property (@(posedge clk) disable iff (!rst_n) (sof_req && !sof_ack) |=> sof_req);

  ack_only_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) sof_ack |-> sof_req);

  no_request_inside_frame :
  assert property (@(posedge clk) disable iff (!rst_n) sof_req |-> !frame_active && !fill);

  // REPAIR
  input_waits_during_fill :
  assert property (@(posedge clk) disable iff (!rst_n) fill |-> !s_axis_tready);

  fill_ends_with_its_line :
  assert property (@(posedge clk) disable iff (!rst_n) (fill_push && line_end) |=> !fill);

  fill_inside_frame :
  assert property (@(posedge clk) disable iff (!rst_n) fill |-> frame_active && line_open);

  cut_keeps_a_line :
  assert property (@(posedge clk) disable iff (!rst_n) frame_cut |-> frame_cut_lines != '0);

  cut_ends_frame :
  assert property (@(posedge clk) disable iff (!rst_n) frame_cut |-> !frame_active && !fill);

  // ROUTING
  one_fifo_per_beat :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(beat_push));

endmodule

bind hsr_enc_splitter hsr_enc_splitter_chk #(
    .NUM_SLICES(NUM_SLICES),
    .BEAT_W    (PIXEL_W * PIXELS_PER_BEAT)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .port_enable    (port_enable),
    .ctrl_enable    (ctrl_enable),
    .s_axis_tvalid  (s_axis_tvalid),
    .s_axis_tready  (s_axis_tready),
    .s_axis_tdata   (s_axis_tdata),
    .s_axis_tuser   (s_axis_tuser),
    .s_axis_tlast   (s_axis_tlast),
    .sof_req        (sof_req),
    .sof_ack        (sof_ack),
    .sof_granted    (sof_granted),
    .frame_active   (state == FRAME_ACTIVE),
    .fill           (fill),
    .fill_push      (fill_push),
    .line_end       (line_end),
    .line_open      (line_open),
    .frame_cut      (frame_cut),
    .frame_cut_lines(frame_cut_lines),
    .beat_push      (beat_push)
);
