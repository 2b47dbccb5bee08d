// Unit testbench: output buffers and raster output of two slices, with frame aborts at random times.
module tb_raster_abort;
  import hsr_pkg::*;

  localparam int unsigned NUM_SLICES = 2;
  localparam int unsigned PIXELS_PER_BEAT = 2;
  localparam int unsigned MAX_SLICE_WIDTH = 192;
  localparam int unsigned OUT_DEPTH = MAX_SLICE_WIDTH / PIXELS_PER_BEAT + 8;
  localparam int unsigned LEVEL_W = $clog2(OUT_DEPTH * PIXELS_PER_BEAT + 1);
  localparam int unsigned WIDTH = 192;
  localparam int unsigned HEIGHT = 4;
  localparam int unsigned LINE_BEATS = NUM_SLICES * WIDTH / PIXELS_PER_BEAT;
  localparam int unsigned CAPACITY = OUT_DEPTH * PIXELS_PER_BEAT;

  // Pixels carry their frame, line, slice and position, and a marker bit so that none is zero.
  function automatic hsr_bus_pix_t make_pixel(input int frame, input int line, input int slice,
                                              input int x);
    return hsr_bus_pix_t'({4'b1, 8'(frame), 8'(line), 4'(slice), 12'(x)});
  endfunction

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // CONFIGURATION
  hsr_cfg_t cfg_bank[2];

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      cfg_bank[b] = '0;
      cfg_bank[b].slices = SLICE_CNT_W'(NUM_SLICES);
      cfg_bank[b].slice_width = WIDTH_W'(WIDTH);
      cfg_bank[b].frame_height = HEIGHT_W'(HEIGHT);
    end
  end

  // UNITS
  logic                                                            frame_abort = 1'b0;
  logic                                                            abort_parity = 1'b0;
  logic         [                        1:0]                      bank_take = '0;
  logic                                                            abort_done;
  logic         [             NUM_SLICES-1:0]                      wr_en = '0;
  hsr_bus_pix_t [             NUM_SLICES-1:0]                      wr_pix;
  logic         [             NUM_SLICES-1:0]                      wr_line_first;
  logic         [             NUM_SLICES-1:0]                      wr_frame_first;
  logic         [             NUM_SLICES-1:0]                      wr_parity;
  logic         [             NUM_SLICES-1:0]                      buf_rd_en;
  hsr_bus_pix_t [             NUM_SLICES-1:0][PIXELS_PER_BEAT-1:0] buf_rd_data;
  logic         [             NUM_SLICES-1:0]                      buf_rd_avail;
  logic         [             NUM_SLICES-1:0][        LEVEL_W-1:0] buf_level;
  logic         [             NUM_SLICES-1:0]                      buf_line_valid;
  logic         [             NUM_SLICES-1:0]                      buf_line_frame_first;
  logic         [             NUM_SLICES-1:0]                      buf_line_parity;
  logic         [             NUM_SLICES-1:0]                      buf_line_pop;
  logic                                                            m_axis_tvalid;
  logic                                                            m_axis_tready = 1'b0;
  logic         [PIXEL_W*PIXELS_PER_BEAT-1:0]                      m_axis_tdata;
  logic                                                            m_axis_tuser;
  logic                                                            m_axis_tlast;
  logic         [                        1:0]                      bank_release;
  logic                                                            frame_end;
  logic                                                            underrun;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_buf
    hsr_dec_outbuf #(
        .PIXELS_PER_BEAT(PIXELS_PER_BEAT),
        .DEPTH          (OUT_DEPTH),
        .LEVEL_W        (LEVEL_W)
    ) u_outbuf (
        .clk             (clk),
        .rst_n           (rst_n),
        .frame_abort     (frame_abort),
        .abort_parity    (abort_parity),
        .wr_en           (wr_en[s]),
        .wr_pix          (wr_pix[s]),
        .wr_line_first   (wr_line_first[s]),
        .wr_frame_first  (wr_frame_first[s]),
        .wr_parity       (wr_parity[s]),
        .rd_en           (buf_rd_en[s]),
        .rd_data         (buf_rd_data[s]),
        .rd_avail        (buf_rd_avail[s]),
        .level           (buf_level[s]),
        .line_valid      (buf_line_valid[s]),
        .line_frame_first(buf_line_frame_first[s]),
        .line_parity     (buf_line_parity[s]),
        .line_pop        (buf_line_pop[s])
    );
  end

  hsr_raster_out #(
      .NUM_SLICES     (NUM_SLICES),
      .PIXELS_PER_BEAT(PIXELS_PER_BEAT),
      .MAX_SLICE_WIDTH(MAX_SLICE_WIDTH),
      .LEVEL_W        (LEVEL_W)
  ) u_raster_out (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_bank            (cfg_bank),
      .frame_abort         (frame_abort),
      .abort_parity        (abort_parity),
      .bank_take           (bank_take),
      .abort_done          (abort_done),
      .buf_rd_en           (buf_rd_en),
      .buf_rd_data         (buf_rd_data),
      .buf_rd_avail        (buf_rd_avail),
      .buf_level           (buf_level),
      .buf_line_valid      (buf_line_valid),
      .buf_line_frame_first(buf_line_frame_first),
      .buf_line_parity     (buf_line_parity),
      .buf_line_pop        (buf_line_pop),
      .m_axis_tvalid       (m_axis_tvalid),
      .m_axis_tready       (m_axis_tready),
      .m_axis_tdata        (m_axis_tdata),
      .m_axis_tuser        (m_axis_tuser),
      .m_axis_tlast        (m_axis_tlast),
      .bank_release        (bank_release),
      .m_axis_frame_end    (frame_end),
      .underrun            (underrun)
  );

  // RESULTS
  int errors = 0;
  int aborts = 0;
  int aborts_mid_line = 0;
  int aborts_behind = 0;  // aborts while an older frame was still leaving
  int fill_beats = 0;
  int frames_out = 0;
  int frames_done = 0;

  task automatic fail(input string text);
    errors++;
    if (errors <= 10) $display("ERROR %0t: %s", $time, text);
  endtask

  // ABORTS
  // An abort drops the frame being produced, which may not have reached the output yet. Older
  // frames still in the buffers come out whole. The next frame waits for abort_done.
  logic abort_pending = 1'b0;
  logic aborted[256];  // frame numbers are eight bits wide in the pixels
  int aborted_frame = -1;
  logic abort_seen = 1'b0;  // the abort of aborted_frame has reached the units
  logic line_offered = 1'b0;  // a line start of that frame was offered at the abort
  logic aborts_on = 1'b0;
  int abort_cycles = 0;  // cycles since the abort, for the watchdog

  // PRODUCER
  // Each slice writes its pixels in order, a pixel a cycle at random, within the buffer room.
  // A frame takes its bank first, and the next frame waits until its bank is free.
  int frame_next = 0;  // frames started
  logic parity_next = 1'b0;
  logic [1:0] held = '0;
  logic producing = 1'b0;
  int frame_id;
  logic frame_parity;
  int pos[NUM_SLICES];  // pixels written in the frame
  int stall_percent = 0;

  always_ff @(posedge clk) begin
    held <= (held & ~bank_release) | bank_take;
  end

  task automatic produce_cycle();
    bank_take <= '0;
    wr_en <= '0;
    if (frame_abort) begin
      producing <= 1'b0;
      return;
    end
    if (!producing) begin
      if (!held[parity_next] && !bank_release[parity_next] && !abort_pending) begin
        frame_id <= frame_next;
        aborted[8'(frame_next)] = 1'b0;
        frame_parity <= parity_next;
        bank_take[parity_next] <= 1'b1;
        parity_next <= !parity_next;
        frame_next <= frame_next + 1;
        producing <= 1'b1;
        for (int s = 0; s < NUM_SLICES; s++) pos[s] = 0;
      end
      return;
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (pos[s] < WIDTH * HEIGHT && buf_level[s] < LEVEL_W'(CAPACITY - 2) && $urandom_range(
              99
          ) >= stall_percent) begin
        wr_en[s] <= 1'b1;
        wr_pix[s] <= make_pixel(frame_id, pos[s] / WIDTH, s, pos[s] % WIDTH);
        wr_line_first[s] <= (pos[s] % WIDTH) == 0;
        wr_frame_first[s] <= pos[s] == 0;
        wr_parity[s] <= frame_parity;
        pos[s]++;
      end
    end
    if (pos[0] == WIDTH * HEIGHT && pos[NUM_SLICES-1] == WIDTH * HEIGHT) producing <= 1'b0;
  endtask

  // MONITOR
  // Every beat that is not fill is the expected pixel data. A frame ends early only if it was
  // aborted, and then only after a line completed with fill beats or at a line end. Frames come
  // out in order, skipping only aborted ones.
  int   out_frame = -1;
  int   out_line = 0;
  int   out_beat = 0;  // beats of the line taken
  logic filling = 1'b0;  // the line is being completed with fill beats
  logic frame_filled = 1'b0;  // a line of the frame was completed with fill beats
  logic frame_ended = 1'b1;  // the last frame came out whole or was cut

  task automatic take_beat();
    logic [PIXEL_W*PIXELS_PER_BEAT-1:0] want;
    logic fill;
    if (m_axis_tuser) begin
      int next;
      if (out_beat != 0) fail("frame start inside a line");
      next = int'(m_axis_tdata[31:24]);
      if (out_frame >= 0) begin
        if (!frame_ended && !aborted[8'(out_frame)]) begin
          fail($sformatf("frame %0d ended after %0d lines and was not aborted", out_frame, out_line
               ));
        end
        for (int f = out_frame + 1; 8'(f) != 8'(next); f++) begin
          if (!aborted[8'(f)]) fail($sformatf("frame %0d skipped and was not aborted", f));
          if (f > out_frame + 256) break;
        end
        if (8'(next - out_frame) >= 8'd128 || next == out_frame) fail("frame out of order");
      end
      out_frame = next;
      out_line = 0;
      frame_filled = 1'b0;
      frame_ended = 1'b0;
    end else if (frame_ended) begin
      fail("beat after the end of a frame that starts no frame");
    end
    // After its abort, the aborted frame may only finish the line it had at the port.
    if (out_frame == aborted_frame && abort_seen && out_beat == 0) begin
      if (!line_offered)
        fail($sformatf("line %0d of aborted frame %0d started after the abort", out_line, out_frame
             ));
      line_offered = 1'b0;
    end
    for (int i = 0; i < PIXELS_PER_BEAT; i++) begin
      int x = out_beat * PIXELS_PER_BEAT + i;
      want[i*PIXEL_W+:PIXEL_W] = make_pixel(out_frame, out_line, x / WIDTH, x % WIDTH);
    end
    fill = (m_axis_tdata == '0);
    if (fill) begin
      if (!aborted[8'(out_frame)])
        fail($sformatf("fill beat in frame %0d, which was not aborted", out_frame));
      filling = 1'b1;
      frame_filled = 1'b1;
      fill_beats++;
    end else begin
      if (filling) fail("data beat after a fill beat of the same line");
      if (m_axis_tdata != want) begin
        fail($sformatf(
             "beat %0d of line %0d of frame %0d: got %h expected %h",
             out_beat,
             out_line,
             out_frame,
             m_axis_tdata,
             want
             ));
      end
    end
    if (frame_end && (filling || out_line != HEIGHT - 1 || out_beat != LINE_BEATS - 1)) begin
      fail("frame end on a beat that does not end a whole frame");
    end
    if (m_axis_tlast != (out_beat == LINE_BEATS - 1))
      fail("tlast not on the last beat of the line");
    if (out_beat == LINE_BEATS - 1) begin
      out_beat = 0;
      out_line++;
      if (filling) frame_ended = 1'b1;
      filling = 1'b0;
      if (out_line == HEIGHT) begin
        if (!frame_filled) frames_out++;
        frame_ended = 1'b1;
        out_line = 0;
      end
    end else begin
      out_beat++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_axis_tvalid && m_axis_tready) take_beat();
      if (m_axis_tvalid && m_axis_tready && frame_end) frames_done++;
      if (frame_abort) begin
        aborts++;
        if (out_frame == aborted_frame && out_beat != 0) aborts_mid_line++;
        if (out_frame != aborted_frame && (out_beat != 0 || !frame_ended)) aborts_behind++;
        abort_pending = 1'b1;
        abort_seen = 1'b1;
        line_offered = m_axis_tvalid && !m_axis_tready && out_beat == 0 &&
            (m_axis_tuser ? int'(m_axis_tdata[31:24]) == aborted_frame : out_frame == aborted_frame);
      end
      abort_cycles <= abort_pending ? abort_cycles + 1 : 0;
      if (abort_cycles > 20000) begin
        fail("no abort_done within 20000 cycles of the abort");
        $display("FAIL  raster_abort: %0d errors", errors);
        $finish;
      end
      if (abort_done) begin
        if (!abort_pending) fail("abort_done without an abort");
        if (out_frame == aborted_frame && out_beat != 0) fail("abort done in the middle of a line");
        abort_pending = 1'b0;
        if (held[abort_parity] && !bank_release[abort_parity])
          fail("bank still held after abort_done");
      end
    end
  end

  // STIMULUS
  int cycle = 0;
  int abort_wait = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      produce_cycle();
      m_axis_tready <= $urandom_range(99) < 70;
      frame_abort   <= 1'b0;
      if (abort_wait > 0) begin
        abort_wait <= abort_wait - 1;
      end else if (!abort_pending && !frame_abort && aborts_on && producing) begin
        frame_abort  <= 1'b1;
        abort_parity <= frame_parity;
        aborted[8'(frame_id)] = 1'b1;
        aborted_frame = frame_id;
        abort_seen = 1'b0;
        abort_wait <= $urandom_range(3 * LINE_BEATS * HEIGHT);
      end
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    foreach (aborted[f]) aborted[f] = 1'b0;
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4000) @(posedge clk);
    if (frames_out == 0) fail("no frame came out before the aborts started");
    aborts_on  = 1'b1;
    abort_wait = 50;
    repeat (400000) @(posedge clk);
    aborts_on = 1'b0;
    wait (!abort_pending);
    repeat (4000) @(posedge clk);
    if (frames_done != frames_out) begin
      fail($sformatf("%0d frames came out whole but FRAME_DONE counted %0d", frames_out, frames_done
           ));
    end
    if (aborts < 20 || aborts_mid_line < 5 || aborts_behind < 5 || fill_beats == 0) begin
      fail($sformatf(
           "too few cases: %0d aborts, %0d in a line, %0d behind an older frame, %0d fill beats",
           aborts,
           aborts_mid_line,
           aborts_behind,
           fill_beats
           ));
    end
    if (frames_out + aborts + 2 < frame_next) begin
      fail($sformatf("%0d frames started, %0d whole and %0d aborted", frame_next, frames_out, aborts
           ));
    end
    $display(
        "%0d frames out, %0d aborts (%0d in a line, %0d behind an older frame), %0d fill beats",
        frames_out, aborts, aborts_mid_line, aborts_behind, fill_beats);
    if (errors == 0) $display("PASS  raster_abort");
    else $display("FAIL  raster_abort: %0d errors", errors);
    $finish;
  end

endmodule
