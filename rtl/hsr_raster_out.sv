// Raster reassembly: reads the slices of each line in order and drives the pixel stream.
module hsr_raster_out
  import hsr_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8,
    parameter int unsigned PIXELS_PER_BEAT = 8,
    parameter int unsigned MAX_SLICE_WIDTH = 960,
    parameter int unsigned LEVEL_W = 11  // output buffer level, pixels
) (
    input  logic                                                            clk,
    input  logic                                                            rst_n,
    input  hsr_cfg_t                                                        cfg_bank            [2],
    // frame abort
    input  logic                                                            frame_abort,
    input  logic                                                            abort_parity,
    input  logic         [                        1:0]                      bank_take,
    output logic                                                            abort_done,
    // output buffers
    output logic         [             NUM_SLICES-1:0]                      buf_rd_en,
    input  hsr_bus_pix_t [             NUM_SLICES-1:0][PIXELS_PER_BEAT-1:0] buf_rd_data,
    input  logic         [             NUM_SLICES-1:0]                      buf_rd_avail,
    input  logic         [             NUM_SLICES-1:0][        LEVEL_W-1:0] buf_level,
    input  logic         [             NUM_SLICES-1:0]                      buf_line_valid,
    input  logic         [             NUM_SLICES-1:0]                      buf_line_frame_first,
    input  logic         [             NUM_SLICES-1:0]                      buf_line_parity,
    output logic         [             NUM_SLICES-1:0]                      buf_line_pop,
    // pixel stream
    output logic                                                            m_axis_tvalid,
    input  logic                                                            m_axis_tready,
    output logic         [PIXEL_W*PIXELS_PER_BEAT-1:0]                      m_axis_tdata,
    output logic                                                            m_axis_tuser,
    output logic                                                            m_axis_tlast,
    // frame end
    output logic         [                        1:0]                      bank_release,
    output logic                                                            m_axis_frame_end,
    output logic                                                            underrun
);

  localparam int unsigned BEAT_SHIFT = $clog2(PIXELS_PER_BEAT);
  localparam int unsigned BEAT_W = $clog2(MAX_SLICE_WIDTH / PIXELS_PER_BEAT + 1);
  localparam int unsigned SLICE_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
  localparam int unsigned START_W = WIDTH_W + 2;
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned DATA_W = PIXEL_W * PIXELS_PER_BEAT;
  localparam int unsigned ENTRY_W = DATA_W + 4;

  typedef enum logic [2:0] {
    RASTER_IDLE,    // waiting for the next line start in slice 0
    RASTER_CONFIG,  // bank of the line latched
    RASTER_THRESH,  // start thresholds formed
    RASTER_WAIT,    // start rule
    RASTER_SEND
  } raster_state_e;

  raster_state_e raster_state;

  // FRAME ABORT STATE
  logic abort_run_q;
  logic abort_keep_q;  // the line in progress at the port is still being completed
  logic abort_pass_q;  // the dropped frame had not reached the output
  logic abort_here;  // the dropped frame has reached the output
  logic abort_block;  // a line of the dropped frame must not start
  logic abort_drop;  // later beats leave the FIFO unsent
  logic abort_flushed;  // the dropped frame has left the output FIFO
  logic abort_finish;
  logic beat_sent;
  logic frame_end_sent;

  // LINE CONFIGURATION
  logic parity_q;
  logic frame_first_q;
  logic [SLICE_CNT_W-1:0] slices_q;
  logic [WIDTH_W-1:0] width_q;
  logic [BEAT_W-1:0] slice_beats_q;
  logic [HEIGHT_W-1:0] frame_height_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_q <= 1'b0;
      frame_first_q <= 1'b0;
      slices_q <= '0;
      width_q <= '0;
      slice_beats_q <= '0;
      frame_height_q <= '0;
    end else begin
      if (raster_state == RASTER_IDLE && buf_line_valid[0]) begin
        parity_q <= buf_line_parity[0];
        frame_first_q <= buf_line_frame_first[0];
      end
      if (raster_state == RASTER_CONFIG) begin
        slices_q <= cfg_bank[parity_q].slices;
        width_q <= cfg_bank[parity_q].slice_width;
        slice_beats_q <= BEAT_W'(cfg_bank[parity_q].slice_width >> BEAT_SHIFT);
        frame_height_q <= cfg_bank[parity_q].frame_height;
      end
    end
  end

  // START RULE
  // Slice s must hold W - (s + 1) x W / PIXELS_PER_BEAT + 1 pixels of the line before the line
  // starts. The first read comes a cycle after the check, and a word counts as written a cycle
  // after its last pixel, so an engine that writes a pixel every cycle from the check on stays
  // one pixel ahead of the reads.
  // A line of the same frame is checked in the cycle of the last beat of the one before, when
  // the level of the last slice still counts that beat, so its threshold is one beat higher.
  logic [NUM_SLICES-1:0][START_W-1:0] start_thr_q;
  logic [NUM_SLICES-1:0][START_W-1:0] chain_thr_q;
  logic [NUM_SLICES-1:0] slice_active;
  logic [NUM_SLICES-1:0] slice_ready;
  logic [NUM_SLICES-1:0] chain_ready;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_start_rule
    logic signed [START_W:0] lead;
    assign lead = signed'({2'b0, width_q}) - signed'((START_W + 1)'((s + 1) * slice_beats_q));

    always_ff @(posedge clk) begin
      if (raster_state == RASTER_THRESH) begin
        start_thr_q[s] <= ((lead < 0) ? '0 : START_W'(lead)) + START_W'(1);
        chain_thr_q[s] <= ((lead < 0) ? '0 : START_W'(lead)) + START_W'(1)
            + ((SLICE_CNT_W'(s + 1) == slices_q) ? START_W'(PIXELS_PER_BEAT) : '0);
      end
    end

    assign slice_active[s] = (SLICE_CNT_W'(s) < slices_q);
    assign slice_ready[s] = !slice_active[s]
        || (buf_line_valid[s] && (START_W'(buf_level[s]) >= start_thr_q[s]));
    assign chain_ready[s] = !slice_active[s]
        || (buf_line_valid[s] && (START_W'(buf_level[s]) >= chain_thr_q[s]));
  end

  // BEAT ISSUE
  logic [SLICE_W-1:0] slice_q;
  logic [BEAT_W-1:0] beat_q;
  logic [HEIGHT_W-1:0] line_q;
  logic frame_open_q;
  logic open_parity_q;
  logic issue;  // a beat is read, or filled during an abort
  logic read_issue;
  logic fill_issue;
  logic fifo_room;
  logic beat_first_q;
  logic slice_last_beat;
  logic line_last_beat;
  logic frame_last_line;
  logic [FIFO_CNT_W-1:0] fifo_count;
  logic read_pending_q;
  logic line_go;
  logic line_wait_go;  // from the wait state
  logic line_chain;  // in the cycle of the last beat of the line before
  logic same_frame;

  assign slice_last_beat = (beat_q == slice_beats_q - 1'b1);
  assign line_last_beat = slice_last_beat && (SLICE_CNT_W'(slice_q) == slices_q - 1'b1);
  assign frame_last_line = (line_q == frame_height_q - 1'b1);
  assign line_wait_go = (raster_state == RASTER_WAIT) && (&slice_ready) && !abort_block;
  // The next line of an open frame keeps the configuration and thresholds of the last one.
  // The frame is still open in the last beat of its last line, so a chain also checks the
  // line count.
  assign same_frame = frame_open_q && !buf_line_frame_first[0] && (buf_line_parity[0] == parity_q);
  assign line_chain = issue && line_last_beat && !frame_last_line && buf_line_valid[0]
      && same_frame && (&chain_ready) && !abort_block;
  assign line_go = line_wait_go || line_chain;
  assign fifo_room = (fifo_count + FIFO_CNT_W'(read_pending_q)) < FIFO_CNT_W'(FIFO_DEPTH);
  assign read_issue = (raster_state == RASTER_SEND) && !abort_run_q && buf_rd_avail[slice_q]
      && fifo_room;
  assign fill_issue = (raster_state == RASTER_SEND) && abort_run_q && abort_keep_q && fifo_room;
  assign issue = read_issue || fill_issue;

  // UNDERRUN
  // A started line whose next word is not yet written is held, with tvalid low once the FIFO
  // runs dry, until the word arrives. Each such cycle with room to read is reported.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      underrun <= 1'b0;
    end else begin
      underrun <= fifo_room && (raster_state == RASTER_SEND) && !abort_run_q
          && !buf_rd_avail[slice_q];
    end
  end

  always_comb begin
    buf_rd_en = '0;
    buf_rd_en[slice_q] = read_issue;
    buf_line_pop = line_go ? slice_active : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raster_state <= RASTER_IDLE;
      slice_q <= '0;
      beat_q <= '0;
      line_q <= '0;
      frame_open_q <= 1'b0;
      open_parity_q <= 1'b0;
      beat_first_q <= 1'b0;
    end else begin
      case (raster_state)
        RASTER_IDLE: begin
          if (buf_line_valid[0]) begin
            raster_state <= same_frame ? RASTER_WAIT : RASTER_CONFIG;
          end
        end
        RASTER_CONFIG: raster_state <= RASTER_THRESH;
        RASTER_THRESH: raster_state <= RASTER_WAIT;
        RASTER_WAIT: begin
          if (line_wait_go) begin
            raster_state <= RASTER_SEND;
            slice_q <= '0;
            beat_q <= '0;
            beat_first_q <= frame_first_q;
            if (frame_first_q) begin
              line_q <= '0;
              frame_open_q <= 1'b1;
              open_parity_q <= parity_q;
            end
          end
        end
        default: begin
          if (issue) begin
            beat_first_q <= 1'b0;
            if (slice_last_beat) begin
              beat_q  <= '0;
              slice_q <= slice_q + 1'b1;
            end else begin
              beat_q <= beat_q + 1'b1;
            end
            if (line_chain) begin
              slice_q <= '0;
              line_q  <= line_q + 1'b1;
            end else if (line_last_beat) begin
              raster_state <= RASTER_IDLE;
              line_q <= line_q + 1'b1;
              if (frame_last_line) begin
                frame_open_q <= 1'b0;
              end
            end
          end
        end
      endcase

      // An abort lets only a line in the middle of its read run on, with fill beats, and only
      // while the port is sending it. A line of an older frame goes on unchanged.
      if (frame_abort && raster_state != RASTER_SEND &&
          (abort_here || (buf_line_valid[0] && buf_line_parity[0] == abort_parity))) begin
        raster_state <= RASTER_IDLE;
      end
      if (abort_run_q && !abort_keep_q) begin
        raster_state <= RASTER_IDLE;
      end
      if (abort_flushed) begin
        slice_q <= '0;
        beat_q <= '0;
        line_q <= '0;
        frame_open_q <= 1'b0;
        beat_first_q <= 1'b0;
      end
    end
  end

  // READ DATA AND OUTPUT FIFO
  logic [SLICE_W-1:0] read_slice_q;
  logic [3:0] read_flags_q;  // frame end, parity, tlast, tuser
  logic read_fill_q;
  logic [DATA_W-1:0] read_data;
  logic fifo_full;
  logic fifo_empty;
  logic fifo_pop;
  logic [ENTRY_W-1:0] fifo_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= issue;
    end
  end

  // A fill beat ends no frame and starts none.
  always_ff @(posedge clk) begin
    if (issue) begin
      read_slice_q <= slice_q;
      read_fill_q <= fill_issue;
      read_flags_q <= {
        line_last_beat && frame_last_line && !fill_issue,
        parity_q,
        line_last_beat,
        beat_first_q && !fill_issue
      };
    end
  end

  assign read_data = read_fill_q ? '0 : buf_rd_data[read_slice_q];

  hsr_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (read_pending_q),
      .push_data({read_flags_q, read_data}),
      .full     (fifo_full),
      .pop      (fifo_pop),
      .pop_data (fifo_head),
      .empty    (fifo_empty),
      .count    (fifo_count)
  );

  // Beats that are dropped during an abort leave the FIFO without tvalid.
  assign m_axis_tvalid = !fifo_empty && !abort_drop;
  assign m_axis_tdata = fifo_head[DATA_W-1:0];
  // The flags are qualified by tvalid, because the FIFO storage has no reset and they must be
  // known from the first cycle after reset.
  assign m_axis_tuser = m_axis_tvalid && fifo_head[DATA_W];
  assign m_axis_tlast = m_axis_tvalid && fifo_head[DATA_W+1];
  assign m_axis_frame_end = m_axis_tvalid && fifo_head[DATA_W+3];  // last beat of its frame
  assign beat_sent = m_axis_tvalid && m_axis_tready;
  assign fifo_pop = beat_sent || (abort_drop && !fifo_empty);

  // PORT LINE
  // A line is in progress at the port from its first beat offered to its last beat taken. An
  // offered beat must be taken, so it counts as sent.
  logic port_line_q;  // a beat of the line was taken, its last one not yet
  logic port_line_next;

  assign port_line_next = beat_sent ? !m_axis_tlast : port_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_line_q <= 1'b0;
    end else begin
      port_line_q <= port_line_next;
    end
  end

  // FRAME ABORT
  // Only the abandoned frame is dropped. Once it has reached the output, the line in progress
  // at the port is completed, by beats already read and then by fill beats, and every later
  // beat is dropped. A frame that has not reached the output is dropped by the output buffers
  // alone, and the abort ends two cycles later, when the back ends have dropped it too. Either
  // way the frame's bank is then released without FRAME_DONE.
  logic [1:0] bank_held_q;
  logic [1:0] abort_bank_q;  // bank of the dropped frame

  // The dropped frame has begun at the output, or the line being set up belongs to it.
  assign abort_here = (frame_open_q && (open_parity_q == abort_parity)) ||
      ((raster_state != RASTER_IDLE) && (parity_q == abort_parity));
  assign abort_block = (frame_abort && abort_here) || abort_run_q;
  assign abort_drop = abort_run_q && !abort_keep_q;
  assign abort_flushed = abort_drop && fifo_empty && !read_pending_q;
  assign abort_finish = abort_flushed || abort_pass_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_pass_q <= 1'b0;
      abort_bank_q <= '0;
    end else begin
      abort_pass_q <= frame_abort && !abort_here;
      if (frame_abort) begin
        abort_bank_q <= {abort_parity, !abort_parity};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_run_q  <= 1'b0;
      abort_keep_q <= 1'b0;
    end else begin
      if (frame_abort && abort_here) begin
        abort_run_q  <= 1'b1;
        abort_keep_q <= port_line_next || (m_axis_tvalid && !m_axis_tready);
      end else if (abort_finish) begin
        abort_run_q  <= 1'b0;
        abort_keep_q <= 1'b0;
      end else if (abort_run_q && beat_sent && m_axis_tlast) begin
        abort_keep_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_held_q <= '0;
    end else begin
      bank_held_q <= (bank_held_q & ~bank_release) | bank_take;
    end
  end

  // FRAME END
  // A frame start that finds a frame still open abandons it and releases its bank.
  logic abandon;
  logic [1:0] bank_release_next;

  assign abandon = line_wait_go && frame_first_q && frame_open_q;
  assign frame_end_sent = beat_sent && m_axis_frame_end;

  always_comb begin
    bank_release_next = '0;
    if (frame_end_sent) begin
      bank_release_next[fifo_head[DATA_W+2]] = 1'b1;
    end
    if (abandon) begin
      bank_release_next[open_parity_q] = 1'b1;
    end
    if (abort_finish) begin
      bank_release_next = bank_release_next | (bank_held_q & abort_bank_q & ~bank_release);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_release <= '0;
      abort_done   <= 1'b0;
    end else begin
      abort_done   <= abort_finish;
      bank_release <= bank_release_next;
    end
  end

endmodule
