// Cover points of the test plan on the decoder, bound into the coverage build only.
module hsr_dec_cov #(
    parameter int unsigned NUM_SLICES = 8
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_axis_tvalid,
    input logic                  s_axis_tready,
    input logic                  s_axis_tlast,
    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic                  pready,
    input logic                  sof_refused,
    input logic                  frame_done,
    input logic                  sof_early,
    input logic                  stray_beat,
    input logic [NUM_SLICES-1:0] demux_slice_err,
    input logic [NUM_SLICES-1:0] front_slice_err,
    input logic [NUM_SLICES-1:0] back_slice_err
);

  // FRAME AND CHUNK STATE
  logic in_frame;
  logic in_chunk;
  logic traffic_seen = 1'b0;  // no reset, to see a reset that comes after traffic

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
      in_chunk <= 1'b0;
    end else begin
      if (s_axis_tvalid && s_axis_tready) in_frame <= 1'b1;
      else if (frame_done) in_frame <= 1'b0;
      if (s_axis_tvalid && s_axis_tready) in_chunk <= !s_axis_tlast;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && s_axis_tvalid && s_axis_tready) traffic_seen <= 1'b1;
  end

  // COVER POINTS
  c_dec_link_stall_mid_chunk :
  cover property (@(posedge clk) disable iff (!rst_n) in_chunk && s_axis_tvalid && !s_axis_tready);

  c_dec_output_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready);

  c_dec_register_write_mid_frame :
  cover property (@(posedge clk) disable iff (!rst_n) in_frame && psel && penable && pwrite && pready);

  c_dec_config_refused :
  cover property (@(posedge clk) disable iff (!rst_n) sof_refused);

  c_dec_error_chunk_length :
  cover property (@(posedge clk) disable iff (!rst_n) |demux_slice_err);

  c_dec_error_substream :
  cover property (@(posedge clk) disable iff (!rst_n) |front_slice_err);

  c_dec_error_back_end :
  cover property (@(posedge clk) disable iff (!rst_n) |back_slice_err);

  c_dec_error_early_sof :
  cover property (@(posedge clk) disable iff (!rst_n) sof_early);

  c_dec_error_stray_beat :
  cover property (@(posedge clk) disable iff (!rst_n) stray_beat);

  c_dec_reset_after_traffic :
  cover property (@(posedge clk) traffic_seen && !rst_n);

endmodule

bind hsr_dec hsr_dec_cov #(
    .NUM_SLICES(NUM_SLICES)
) u_hsr_dec_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axis_tvalid  (s_axis_tvalid),
    .s_axis_tready  (s_axis_tready),
    .s_axis_tlast   (s_axis_tlast),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (m_axis_tready),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .pready         (pready),
    .sof_refused    (sof_refused),
    .frame_done     (frame_done),
    .sof_early      (sof_early),
    .stray_beat     (stray_beat),
    .demux_slice_err(demux_slice_err),
    .front_slice_err(front_slice_err),
    .back_slice_err (back_slice_err)
);
