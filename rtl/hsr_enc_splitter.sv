// Splitter: routes pixel beats to the input FIFO of their slice, marks frames and lines and repairs input errors.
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
    // frame cut short by an early frame start
    output logic frame_cut,
    output logic frame_cut_bank,
    output logic [HEIGHT_W-1:0] frame_cut_lines,  // lines sent of the frame, at least one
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
  // A frame-start beat waits with ready low until its bank is granted. It asks for the
  // bank only once the previous frame has ended, so a frame cut short by it first
  // completes its last line with the old bank.
  frame_state_e                state;
  logic                        fill;  // completing a line while the input waits
  logic                        fill_cut;  // the frame ends after the line being completed
  logic                        tail;  // discarding the rest of a long line
  logic                        sof_granted;
  logic                        sof_drop;
  logic                        parity;
  logic                        sof_beat;
  logic                        sof_wait;
  logic                        early_sof;
  logic                        accept;
  logic         [ SLICE_W-1:0] slice;
  logic         [ WIDTH_W-1:0] beat_x;
  logic         [HEIGHT_W-1:0] line;
  logic                        line_open;  // some beat of the current line has been sent

  assign sof_beat  = s_axis_tvalid && s_axis_tuser;
  assign sof_wait  = sof_beat && !sof_granted;
  assign line_open = (slice != '0) || (beat_x != '0);

  // A frame start before the frame's last line is complete ends the frame first.
  assign early_sof = port_enable && ctrl_enable && !fill && sof_beat && (state == FRAME_ACTIVE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sof_req     <= 1'b0;
      sof_granted <= 1'b0;
      sof_drop    <= 1'b0;
      parity      <= 1'b0;
    end else begin
      if (sof_ack) sof_req <= 1'b0;
      else if (sof_wait && port_enable && ctrl_enable && !fill && (state != FRAME_ACTIVE)) begin
        sof_req <= 1'b1;
      end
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
  // A granted frame-start beat restarts the position whatever came before it. Fill beats
  // continue the position of the line they complete.
  logic [ WIDTH_W-1:0] last_beat_x;
  logic [ SLICE_W-1:0] target;
  logic [ WIDTH_W-1:0] target_x;
  logic [HEIGHT_W-1:0] target_line;
  logic                target_drop;
  logic                restart;
  logic                slice_end;
  logic                line_end;
  logic                frame_end;
  logic                input_push;
  logic                fill_push;
  logic                push;
  logic                short_line;
  logic                long_line;

  assign last_beat_x = (cfg_bank[parity].slice_width >> BEAT_SHIFT) - 1'b1;
  assign restart = s_axis_tuser && !fill;

  always_comb begin
    if (restart) begin
      target      = '0;
      target_x    = '0;
      target_line = '0;
      target_drop = sof_drop;
    end else begin
      target      = slice;
      target_x    = beat_x;
      target_line = line;
      target_drop = (state != FRAME_ACTIVE) || tail;
    end
  end

  assign slice_end = target_x == last_beat_x;
  assign line_end  = slice_end && ((SLICE_CNT_W'(target) + 1'b1) == cfg_bank[parity].slices);
  assign frame_end = line_end && ((target_line + 1'b1) == cfg_bank[parity].frame_height);

  // Beats without a frame start are discarded at once outside an accepted frame.
  always_comb begin
    s_axis_tready = 1'b0;
    if (port_enable && ctrl_enable && !fill) begin
      if (s_axis_tuser) s_axis_tready = sof_granted && (sof_drop || !fifo_full[0]);
      else s_axis_tready = target_drop || !fifo_full[target];
    end
  end

  assign accept = s_axis_tvalid && s_axis_tready;
  assign input_push = accept && !target_drop;
  assign fill_push = fill && !fifo_full[target];
  assign push = input_push || fill_push;
  assign short_line = input_push && s_axis_tlast && !line_end;
  assign long_line = input_push && !s_axis_tlast && line_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state    <= FRAME_IDLE;
      fill     <= 1'b0;
      fill_cut <= 1'b0;
      tail     <= 1'b0;
      beat_x   <= '0;
      slice    <= '0;
      line     <= '0;
    end else begin
      if (accept && s_axis_tuser) begin
        state <= sof_drop ? FRAME_DROP : FRAME_ACTIVE;
        tail  <= 1'b0;
      end else if (accept && tail && s_axis_tlast) begin
        tail <= 1'b0;
      end

      if (push) begin
        beat_x <= slice_end ? '0 : target_x + 1'b1;
        if (slice_end) slice <= line_end ? '0 : target + 1'b1;
        else slice <= target;
        if (frame_end) line <= '0;
        else if (line_end) line <= target_line + 1'b1;
        else line <= target_line;
      end

      if (short_line) fill <= 1'b1;
      else if (fill_push && line_end) fill <= 1'b0;
      if (long_line) tail <= 1'b1;

      // frame end
      if (push && frame_end) begin
        state    <= FRAME_IDLE;
        fill_cut <= 1'b0;
      end else if (fill_push && line_end && fill_cut) begin
        state    <= FRAME_IDLE;
        fill_cut <= 1'b0;
      end else if (early_sof) begin
        if (line_open) begin
          fill     <= 1'b1;
          fill_cut <= 1'b1;
        end else begin
          state <= FRAME_IDLE;
          tail  <= 1'b0;
        end
      end
    end
  end

  // FRAME CUT
  // The lines sent so far form the frame, the one completed by fill included.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_cut       <= 1'b0;
      frame_cut_bank  <= 1'b0;
      frame_cut_lines <= '0;
    end else begin
      frame_cut <= 1'b0;
      if (fill_push && line_end && fill_cut && !frame_end) begin
        frame_cut       <= 1'b1;
        frame_cut_bank  <= parity;
        frame_cut_lines <= target_line + 1'b1;
      end else if (early_sof && !line_open) begin
        frame_cut       <= 1'b1;
        frame_cut_bank  <= parity;
        frame_cut_lines <= line;
      end
    end
  end

  // BEAT TO THE FIFO
  // A line cut short is completed with copies of the last pixel sent.
  logic [PIXEL_W-1:0] last_pix;

  always_ff @(posedge clk) begin
    if (input_push) last_pix <= s_axis_tdata[PIXEL_W*(PIXELS_PER_BEAT-1)+:PIXEL_W];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_push <= '0;
    else begin
      beat_push <= '0;
      if (push) beat_push[target] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      for (int pixel = 0; pixel < PIXELS_PER_BEAT; pixel++) begin
        beat_pix[pixel].pix         <= fill ? last_pix : s_axis_tdata[PIXEL_W*pixel+:PIXEL_W];
        beat_pix[pixel].frame_first <= (pixel == 0) && (target_line == '0) && (target_x == '0);
        beat_pix[pixel].line_first  <= (pixel == 0) && (target_x == '0);
        beat_pix[pixel].line_last   <= (pixel == PIXELS_PER_BEAT - 1) && slice_end;
        beat_pix[pixel].parity      <= parity;
      end
    end
  end

  // INPUT ERRORS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) status_set <= '0;
    else begin
      status_set                     <= '0;
      status_set[STATUS_SHORT_LINE]  <= short_line;
      status_set[STATUS_LONG_LINE]   <= long_line;
      status_set[STATUS_EARLY_SOF]   <= early_sof;
      status_set[STATUS_EXTRA_LINES] <= accept && !s_axis_tuser && (state == FRAME_IDLE) && !tail;
    end
  end

endmodule
