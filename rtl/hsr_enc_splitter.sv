// Splitter: routes pixel beats to the input FIFO of their slice and marks frames and lines.
module hsr_enc_splitter
  import hsr_pkg::*;
#(
    parameter int unsigned NUM_SLICES      = 8,
    parameter int unsigned PIXELS_PER_BEAT = 8
) (
    input logic clk,
    input logic rst_n,
    input hsr_cfg_t cfg_bank[2],
    input logic ctrl_enable,
    input logic port_enable,  // low in and just after reset
    // pixel stream
    input logic s_axis_tvalid,
    output logic s_axis_tready,
    input logic [PIXEL_W*PIXELS_PER_BEAT-1:0] s_axis_tdata,
    input logic s_axis_tuser,
    input logic s_axis_tlast,
    // frame start
    output logic sof_req,
    input logic sof_ack,
    input logic sof_parity,
    input logic sof_refused,
    // input FIFOs
    output logic [NUM_SLICES-1:0] beat_push,
    output hsr_in_pix_t [PIXELS_PER_BEAT-1:0] beat_pix,
    input logic [NUM_SLICES-1:0] fifo_full,
    // status events
    output logic [5:2] status_set
);

  localparam int unsigned SLICE_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
  localparam int unsigned BEAT_SHIFT = $clog2(PIXELS_PER_BEAT);
  localparam int unsigned STATUS_SHORT_LINE = 2;
  localparam int unsigned STATUS_LONG_LINE = 3;
  localparam int unsigned STATUS_EARLY_SOF = 4;
  localparam int unsigned STATUS_EXTRA_LINES = 5;

  typedef enum logic [1:0] {
    FRAME_IDLE,
    FRAME_ACTIVE,
    FRAME_DROP
  } frame_state_e;

  // FRAME START
  // A frame-start beat waits with ready low until its bank is granted.
  frame_state_e state;
  logic         sof_granted;
  logic         sof_drop;
  logic         parity;
  logic         sof_beat;
  logic         sof_wait;
  logic         accept;

  assign sof_beat = s_axis_tvalid && s_axis_tuser;
  assign sof_wait = sof_beat && !sof_granted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sof_req     <= 1'b0;
      sof_granted <= 1'b0;
      sof_drop    <= 1'b0;
      parity      <= 1'b0;
    end else begin
      if (sof_ack) sof_req <= 1'b0;
      else if (sof_wait && port_enable && ctrl_enable) sof_req <= 1'b1;
      if (sof_ack) begin
        sof_granted <= 1'b1;
        sof_drop    <= sof_refused;
        parity      <= sof_parity;
      end else if (accept && s_axis_tuser) begin
        sof_granted <= 1'b0;
      end
    end
  end

  // POSITION
  logic [ WIDTH_W-1:0] beat_x;
  logic [ WIDTH_W-1:0] last_beat_x;
  logic [ SLICE_W-1:0] slice;
  logic [HEIGHT_W-1:0] line;
  logic [ SLICE_W-1:0] target;
  logic [ WIDTH_W-1:0] target_x;
  logic [HEIGHT_W-1:0] target_line;
  logic                target_drop;
  logic                slice_end;
  logic                line_end;
  logic                frame_end;

  assign last_beat_x = (cfg_bank[parity].slice_width >> BEAT_SHIFT) - 1'b1;

  // A granted frame-start beat restarts the position whatever came before it.
  always_comb begin
    if (s_axis_tuser) begin
      target      = '0;
      target_x    = '0;
      target_line = '0;
      target_drop = sof_drop;
    end else begin
      target      = slice;
      target_x    = beat_x;
      target_line = line;
      target_drop = state != FRAME_ACTIVE;
    end
  end

  assign slice_end = target_x == last_beat_x;
  assign line_end = slice_end && ((SLICE_CNT_W'(target) + 1'b1) == cfg_bank[parity].slices);
  assign frame_end = line_end && ((target_line + 1'b1) == cfg_bank[parity].frame_height);

  assign s_axis_tready = port_enable && ctrl_enable && !sof_wait
                      && (target_drop || !fifo_full[target]);
  assign accept = s_axis_tvalid && s_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state  <= FRAME_IDLE;
      beat_x <= '0;
      slice  <= '0;
      line   <= '0;
    end else if (accept) begin
      if (s_axis_tuser) state <= sof_drop ? FRAME_DROP : FRAME_ACTIVE;
      if (!target_drop) begin
        beat_x <= slice_end ? '0 : target_x + 1'b1;
        if (slice_end) slice <= line_end ? '0 : target + 1'b1;
        else slice <= target;
        if (frame_end) line <= '0;
        else if (line_end) line <= target_line + 1'b1;
        else line <= target_line;
        if (frame_end) state <= FRAME_IDLE;
      end
    end
  end

  // BEAT TO THE FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_push <= '0;
    else begin
      beat_push <= '0;
      if (accept && !target_drop) beat_push[target] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && !target_drop) begin
      for (int pixel = 0; pixel < PIXELS_PER_BEAT; pixel++) begin
        beat_pix[pixel].pix         <= s_axis_tdata[PIXEL_W*pixel+:PIXEL_W];
        beat_pix[pixel].frame_first <= (pixel == 0) && (target_line == '0) && (target_x == '0);
        beat_pix[pixel].line_first  <= (pixel == 0) && (target_x == '0);
        beat_pix[pixel].line_last   <= (pixel == PIXELS_PER_BEAT - 1) && slice_end;
        beat_pix[pixel].parity      <= parity;
      end
    end
  end

  // INPUT ERRORS
  // Only flagged for now: the position follows the configured geometry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) status_set <= '0;
    else begin
      status_set <= '0;
      if (accept) begin
        status_set[STATUS_SHORT_LINE]  <= !target_drop && s_axis_tlast && !line_end;
        status_set[STATUS_LONG_LINE]   <= !target_drop && !s_axis_tlast && line_end;
        status_set[STATUS_EARLY_SOF]   <= s_axis_tuser && (state == FRAME_ACTIVE);
        status_set[STATUS_EXTRA_LINES] <= !s_axis_tuser && (state == FRAME_IDLE);
      end
    end
  end

endmodule
