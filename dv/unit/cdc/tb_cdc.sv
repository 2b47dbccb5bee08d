// Unit testbench: clock-crossing FIFOs and handshakes in both directions between clk and link_clk.
`timescale 1ps / 1ps

module tb_cdc;

  localparam int unsigned WIDTH = 32;
  localparam int unsigned DEPTH = 8;
  localparam int unsigned CLK_HALF = 1040;  // ps, close to 480 MHz
  localparam int unsigned LINK_CYCLES = 60000;  // per seed, before the drain

  // CLOCKS
  // Every clk edge falls on a multiple of 4 ps and every link_clk edge one past it, so no two
  // edges meet and each sampled value is unambiguous. Resets move 2 ps past a multiple of 4.
  logic clk = 1'b0;
  logic link_clk = 1'b0;
  logic rst_n = 1'b0;
  logic link_rst_n = 1'b0;
  int unsigned link_half = CLK_HALF;
  int unsigned link_jitter = 0;
  time clk_rise = 0;  // time of the latest rising edge
  time link_rise = 0;

  // The edge times are written before the clocks move, so a process woken by the edge reads them.
  always begin
    #(CLK_HALF);
    if (!clk) clk_rise = $time;
    clk = !clk;
  end

  initial begin
    #1;
    forever begin
      int unsigned half;
      half = link_half;
      if (link_jitter != 0) half = half + 4 * $urandom_range(2 * link_jitter) - 4 * link_jitter;
      #(half);
      if (!link_clk) link_rise = $time;
      link_clk = !link_clk;
    end
  end

  // UNITS
  // fifo[0] and handshake[0] cross from clk to link_clk, fifo[1] and handshake[1] back.
  logic             fifo_wr_clk    [2];
  logic             fifo_rd_clk    [2];
  logic             fifo_wr_valid  [2];
  logic             fifo_wr_ready  [2];
  logic [WIDTH-1:0] fifo_wr_data   [2];
  logic             fifo_wr_peer   [2];
  logic             fifo_rd_valid  [2];
  logic             fifo_rd_ready  [2];
  logic [WIDTH-1:0] fifo_rd_data   [2];
  logic             fifo_rd_peer   [2];
  logic             shake_src_valid[2];
  logic             shake_src_ready[2];
  logic [WIDTH-1:0] shake_src_data [2];
  logic             shake_src_busy [2];
  logic             shake_src_done [2];
  logic             shake_src_peer [2];
  logic             shake_dst_valid[2];
  logic [WIDTH-1:0] shake_dst_data [2];
  logic             shake_dst_peer [2];

  hsr_cdc_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo_down (
      .wr_clk          (clk),
      .wr_rst_n        (rst_n),
      .wr_valid        (fifo_wr_valid[0]),
      .wr_ready        (fifo_wr_ready[0]),
      .wr_data         (fifo_wr_data[0]),
      .wr_peer_in_reset(fifo_wr_peer[0]),
      .rd_clk          (link_clk),
      .rd_rst_n        (link_rst_n),
      .rd_valid        (fifo_rd_valid[0]),
      .rd_ready        (fifo_rd_ready[0]),
      .rd_data         (fifo_rd_data[0]),
      .rd_peer_in_reset(fifo_rd_peer[0])
  );

  hsr_cdc_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo_up (
      .wr_clk          (link_clk),
      .wr_rst_n        (link_rst_n),
      .wr_valid        (fifo_wr_valid[1]),
      .wr_ready        (fifo_wr_ready[1]),
      .wr_data         (fifo_wr_data[1]),
      .wr_peer_in_reset(fifo_wr_peer[1]),
      .rd_clk          (clk),
      .rd_rst_n        (rst_n),
      .rd_valid        (fifo_rd_valid[1]),
      .rd_ready        (fifo_rd_ready[1]),
      .rd_data         (fifo_rd_data[1]),
      .rd_peer_in_reset(fifo_rd_peer[1])
  );

  hsr_cdc_handshake #(
      .WIDTH(WIDTH)
  ) u_shake_down (
      .src_clk          (clk),
      .src_rst_n        (rst_n),
      .src_valid        (shake_src_valid[0]),
      .src_ready        (shake_src_ready[0]),
      .src_data         (shake_src_data[0]),
      .src_busy         (shake_src_busy[0]),
      .src_done         (shake_src_done[0]),
      .src_peer_in_reset(shake_src_peer[0]),
      .dst_clk          (link_clk),
      .dst_rst_n        (link_rst_n),
      .dst_valid        (shake_dst_valid[0]),
      .dst_data         (shake_dst_data[0]),
      .dst_peer_in_reset(shake_dst_peer[0])
  );

  hsr_cdc_handshake #(
      .WIDTH(WIDTH)
  ) u_shake_up (
      .src_clk          (link_clk),
      .src_rst_n        (link_rst_n),
      .src_valid        (shake_src_valid[1]),
      .src_ready        (shake_src_ready[1]),
      .src_data         (shake_src_data[1]),
      .src_busy         (shake_src_busy[1]),
      .src_done         (shake_src_done[1]),
      .src_peer_in_reset(shake_src_peer[1]),
      .dst_clk          (clk),
      .dst_rst_n        (rst_n),
      .dst_valid        (shake_dst_valid[1]),
      .dst_data         (shake_dst_data[1]),
      .dst_peer_in_reset(shake_dst_peer[1])
  );

  // ERRORS
  int errors = 0;

  function automatic void fail(input string text);
    errors++;
    if (errors <= 10) $display("ERROR %0t: %s", $time, text);
  endfunction

  // SCOREBOARDS
  // A half learns of a reset when its peer-in-reset output rises. Entries written before the write
  // half learns of a reset are stale. The read half may still read them in order until it learns
  // of the reset itself, and they are dropped when it leaves the reset, so a stale entry read
  // after that is an error. A handshake value open when the source learns of a reset may still be
  // delivered once, until the destination learns of a reset or the source takes the next value.
  // A value that the destination learns of a reset after taking is never delivered.
  logic [WIDTH-1:0] expected[2][$];
  int unsigned stale[2] = '{0, 0};  // entries at the head of expected
  bit wr_learned[2] = '{1, 1};
  bit rd_learned[2] = '{1, 1};
  logic [WIDTH-1:0] shake_value[2];
  logic [WIDTH-1:0] shake_abandoned_value[2];
  bit shake_open[2] = '{0, 0};
  bit shake_delivered[2] = '{0, 0};
  bit shake_abandoned[2] = '{0, 0};
  bit shake_blocked[2] = '{0, 0};
  bit src_learned[2] = '{1, 1};
  bit dst_learned[2] = '{1, 1};
  int unsigned fifo_written[2] = '{0, 0};
  int unsigned fifo_read[2] = '{0, 0};
  int unsigned shake_sent[2] = '{0, 0};
  int unsigned shake_done_count[2] = '{0, 0};
  int unsigned dropped[2] = '{0, 0};
  int unsigned resets[2] = '{0, 0};

  // TRAFFIC
  // Each side draws its valid and ready odds per phase. The sequence numbers never repeat, so a
  // duplicate or an entry from before a reset cannot match.
  int unsigned write_odds[2] = '{100, 100};
  int unsigned read_odds[2] = '{100, 100};
  int unsigned shake_odds = 50;
  bit draining = 0;
  int unsigned sequence_number[2] = '{0, 0};
  int unsigned shake_number[2] = '{0, 0};

  function automatic logic [WIDTH-1:0] tag(input int unsigned unit, input int unsigned number);
    return {unit[0], 3'b101, number[27:0]};
  endfunction

  // One process per clock for each unit: side 0 runs on clk, side 1 on link_clk.
  task automatic write_side(input int unsigned unit);
    if (fifo_wr_peer[unit] && !wr_learned[unit]) stale[unit] = expected[unit].size();
    wr_learned[unit] = fifo_wr_peer[unit];
    if (fifo_wr_valid[unit] && fifo_wr_ready[unit]) begin
      expected[unit].push_back(fifo_wr_data[unit]);
      fifo_written[unit]++;
      sequence_number[unit]++;
      fifo_wr_valid[unit] <= 1'b0;
    end
    if (!(fifo_wr_valid[unit] && !fifo_wr_ready[unit])) begin
      fifo_wr_valid[unit] <= !draining && $urandom_range(99) < write_odds[unit];
      fifo_wr_data[unit]  <= tag(unit, sequence_number[unit]);
    end
  endtask

  task automatic read_side(input int unsigned unit);
    if (fifo_rd_peer[unit] && !rd_learned[unit]) stale[unit] = expected[unit].size();
    if (!fifo_rd_peer[unit] && rd_learned[unit]) begin
      dropped[unit] += stale[unit];
      repeat (stale[unit]) void'(expected[unit].pop_front());
      stale[unit] = 0;
    end
    rd_learned[unit] = fifo_rd_peer[unit];
    if (fifo_rd_valid[unit] && fifo_rd_ready[unit]) begin
      fifo_read[unit]++;
      if (expected[unit].size() == 0)
        fail($sformatf("fifo %0d: %h read, none expected", unit, fifo_rd_data[unit]));
      else begin
        if (fifo_rd_data[unit] != expected[unit][0]) begin
          fail($sformatf(
               "fifo %0d: %h read, %h expected", unit, fifo_rd_data[unit], expected[unit][0]));
        end
        void'(expected[unit].pop_front());
        if (stale[unit] != 0) stale[unit]--;
      end
    end
    fifo_rd_ready[unit] <= draining || $urandom_range(99) < read_odds[unit];
  endtask

  task automatic source_side(input int unsigned unit);
    if (shake_src_peer[unit] && !src_learned[unit] && shake_open[unit]) begin
      shake_abandoned[unit] = !shake_delivered[unit] && !shake_blocked[unit];
      shake_abandoned_value[unit] = shake_value[unit];
      shake_open[unit] = 0;
    end
    src_learned[unit] = shake_src_peer[unit];
    if (shake_src_done[unit]) begin
      shake_done_count[unit]++;
      if (!shake_open[unit]) fail($sformatf("handshake %0d: done without a value", unit));
      else if (!shake_delivered[unit]) fail($sformatf("handshake %0d: done before delivery", unit));
      shake_open[unit] = 0;
    end
    if (shake_src_valid[unit] && shake_src_ready[unit]) begin
      if (shake_open[unit]) fail($sformatf("handshake %0d: value taken while one is open", unit));
      shake_value[unit] = shake_src_data[unit];
      shake_open[unit] = 1;
      shake_delivered[unit] = 0;
      shake_abandoned[unit] = 0;
      shake_blocked[unit] = 0;
      shake_sent[unit]++;
      shake_number[unit]++;
    end
    if (shake_src_busy[unit] == shake_src_ready[unit] && !shake_src_peer[unit]) begin
      fail($sformatf("handshake %0d: busy and ready disagree", unit));
    end
    shake_src_valid[unit] <= !draining && $urandom_range(99) < shake_odds;
    shake_src_data[unit]  <= tag(unit, shake_number[unit]) ^ 32'h4000_0000;
  endtask

  task automatic destination_side(input int unsigned unit);
    if (shake_dst_peer[unit] && !dst_learned[unit]) begin
      shake_abandoned[unit] = 0;
      shake_blocked[unit]   = 1;
    end
    dst_learned[unit] = shake_dst_peer[unit];
    if (shake_dst_valid[unit] && shake_abandoned[unit]) begin
      if (shake_dst_data[unit] != shake_abandoned_value[unit]) begin
        fail($sformatf(
             "handshake %0d: %h delivered, %h abandoned",
             unit,
             shake_dst_data[unit],
             shake_abandoned_value[unit]
             ));
      end
      shake_abandoned[unit] = 0;
    end else if (shake_dst_valid[unit]) begin
      if (shake_blocked[unit])
        fail($sformatf("handshake %0d: %h delivered after a reset", unit, shake_dst_data[unit]));
      else if (!shake_open[unit])
        fail($sformatf("handshake %0d: %h delivered, none open", unit, shake_dst_data[unit]));
      else if (shake_delivered[unit])
        fail($sformatf("handshake %0d: %h delivered twice", unit, shake_dst_data[unit]));
      else if (shake_dst_data[unit] != shake_value[unit]) begin
        fail($sformatf(
             "handshake %0d: %h delivered, %h sent", unit, shake_dst_data[unit], shake_value[unit]
             ));
      end
      shake_delivered[unit] = 1;
    end
  endtask

  always @(posedge clk) begin
    write_side(0);
    read_side(1);
    source_side(0);
    destination_side(1);
  end

  always @(posedge link_clk) begin
    write_side(1);
    read_side(0);
    source_side(1);
    destination_side(0);
  end

  // OUTPUTS BETWEEN EDGES
  // A half's outputs may change at a rising edge of its own clock, or while its own reset is
  // asserted. Side 0 is the half on clk, side 1 the half on link_clk.
  int unsigned output_changes  [2] = '{0, 0};
  int unsigned peer_reset_falls[2] = '{0, 0};  // while the half itself is out of reset

  task automatic check_edge(input int unsigned side, input string half);
    if (side == 0 ? !rst_n : !link_rst_n) return;
    output_changes[side]++;
    if ($time != (side == 0 ? clk_rise : link_rise)) begin
      fail($sformatf("%s: output changed between edges of its clock", half));
    end
  endtask

  always @(fifo_wr_ready[0] or fifo_wr_peer[0]) check_edge(0, "fifo 0 write");
  always @(fifo_rd_valid[0] or fifo_rd_data[0] or fifo_rd_peer[0]) check_edge(1, "fifo 0 read");
  always @(fifo_wr_ready[1] or fifo_wr_peer[1]) check_edge(1, "fifo 1 write");
  always @(fifo_rd_valid[1] or fifo_rd_data[1] or fifo_rd_peer[1]) check_edge(0, "fifo 1 read");

  always @(shake_src_ready[0] or shake_src_busy[0] or shake_src_done[0] or shake_src_peer[0]) begin
    check_edge(0, "handshake 0 source");
  end

  always @(shake_dst_valid[0] or shake_dst_data[0] or shake_dst_peer[0]) begin
    check_edge(1, "handshake 0 destination");
  end

  always @(shake_src_ready[1] or shake_src_busy[1] or shake_src_done[1] or shake_src_peer[1]) begin
    check_edge(1, "handshake 1 source");
  end

  always @(shake_dst_valid[1] or shake_dst_data[1] or shake_dst_peer[1]) begin
    check_edge(0, "handshake 1 destination");
  end

  // AGREEMENT
  // A half leaves peer-in-reset only once the four-phase exchange after a reset has ended, so
  // never while the other half still answers its request. Checked at the half's own edges.
  task automatic check_agreement(input string half, input logic peer_in_reset, input logic answer);
    if (!peer_in_reset && answer)
      fail($sformatf("%s: out of reset while the other half answers", half));
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      check_agreement("fifo 0 write", fifo_wr_peer[0], u_fifo_down.u_rd_half_reset.reset_answer);
      check_agreement("fifo 1 read", fifo_rd_peer[1], u_fifo_up.u_wr_half_reset.reset_answer);
      check_agreement("handshake 0 source", shake_src_peer[0],
                      u_shake_down.u_dst_half_reset.reset_answer);
      check_agreement("handshake 1 destination", shake_dst_peer[1],
                      u_shake_up.u_src_half_reset.reset_answer);
    end
  end

  always @(posedge link_clk) begin
    if (link_rst_n) begin
      check_agreement("fifo 0 read", fifo_rd_peer[0], u_fifo_down.u_wr_half_reset.reset_answer);
      check_agreement("fifo 1 write", fifo_wr_peer[1], u_fifo_up.u_rd_half_reset.reset_answer);
      check_agreement("handshake 0 destination", shake_dst_peer[0],
                      u_shake_down.u_src_half_reset.reset_answer);
      check_agreement("handshake 1 source", shake_src_peer[1],
                      u_shake_up.u_dst_half_reset.reset_answer);
    end
  end

  // THROUGHPUT
  // Entries read per link_clk cycle while both sides stream, counted in phases of equal clocks.
  bit          streaming = 0;
  int unsigned stream_cycles = 0;
  int unsigned stream_reads      [2] = '{0, 0};

  always @(posedge link_clk) begin
    if (streaming) begin
      stream_cycles++;
      if (fifo_rd_valid[0] && fifo_rd_ready[0]) stream_reads[0]++;
    end
  end

  always @(posedge clk) begin
    if (streaming && fifo_rd_valid[1] && fifo_rd_ready[1]) stream_reads[1]++;
  end

  // RESETS
  // A reset is held until the other clock has risen three times, with one period to spare for the
  // phase and the jitter of the link clock.
  function automatic int unsigned shortest_reset();
    int unsigned slow_half;
    slow_half = link_half + 4 * link_jitter > CLK_HALF ? link_half + 4 * link_jitter : CLK_HALF;
    return 8 * slow_half;
  endfunction

  task automatic pulse_reset(input int unsigned side, input int unsigned width);
    resets[side]++;
    if (side == 0 ? link_rst_n : rst_n) peer_reset_falls[1-side]++;
    if (side == 0) rst_n = 1'b0;
    else link_rst_n = 1'b0;
    #(width) begin
      if (side == 0) rst_n = 1'b1;
      else link_rst_n = 1'b1;
    end
  endtask

  // SEQUENCE
  initial begin
    int seed;
    int unsigned link_cycles;
    int unsigned side;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int unit = 0; unit < 2; unit++) begin
      fifo_wr_valid[unit]   = 1'b0;
      fifo_wr_data[unit]    = '0;
      fifo_rd_ready[unit]   = 1'b0;
      shake_src_valid[unit] = 1'b0;
      shake_src_data[unit]  = '0;
    end

    #10002;
    rst_n = 1'b1;
    #8000;
    link_rst_n = 1'b1;

    // Streaming at equal clock rates first, with a slow phase drift, for the throughput figure.
    link_half  = CLK_HALF + 4;
    write_odds = '{100, 100};
    read_odds  = '{100, 100};
    repeat (200) @(posedge link_clk);
    streaming = 1;
    repeat (4000) @(posedge link_clk);
    streaming   = 0;

    // Random phases: a link period from one to two clk periods, odds of valid and ready, and a
    // reset of one side alone at a random point, on the side with fewer resets so far.
    link_cycles = 0;
    while (link_cycles < LINK_CYCLES) begin
      int unsigned length;
      link_half   = 4 * $urandom_range(CLK_HALF / 4, CLK_HALF / 2);
      link_jitter = $urandom_range(3);
      for (int unit = 0; unit < 2; unit++) begin
        write_odds[unit] = $urandom_range(4) == 0 ? 100 : $urandom_range(10, 100);
        read_odds[unit]  = $urandom_range(4) == 0 ? 100 : $urandom_range(10, 100);
      end
      shake_odds = $urandom_range(5, 100);
      length = $urandom_range(200, 3000);
      repeat ($urandom_range(length)) @(posedge link_clk);
      if ($urandom_range(2) != 0) begin
        #($urandom_range(4 * CLK_HALF) / 4 * 4 + 1);
        side = resets[0] == resets[1] ? $urandom_range(1) : int'(resets[1] < resets[0]);
        pulse_reset(side, 4 * $urandom_range(
                    shortest_reset() / 4, shortest_reset() / 4 + 30 * CLK_HALF / 4));
      end
      repeat (length) @(posedge link_clk);
      link_cycles += 2 * length;
    end

    // Drain: no new values, every side ready, and every entry written must arrive.
    draining = 1;
    repeat (200) @(posedge link_clk);
    for (int unit = 0; unit < 2; unit++) begin
      if (expected[unit].size() != 0) begin
        fail($sformatf("fifo %0d: %0d entries never read", unit, expected[unit].size()));
      end
      if (shake_open[unit]) fail($sformatf("handshake %0d: value never acknowledged", unit));
      if (fifo_written[unit] < 1000 || shake_done_count[unit] < 100) begin
        fail($sformatf(
             "unit %0d: only %0d entries and %0d handshakes",
             unit,
             fifo_written[unit],
             shake_done_count[unit]
             ));
      end
    end
    if (resets[0] < 2 || resets[1] < 2) fail("too few resets of each side");
    if (peer_reset_falls[0] < 2 || peer_reset_falls[1] < 2) begin
      fail("too few resets of one side while the other ran");
    end

    $display("fifo down: %0d written, %0d read, %0d dropped by resets; up: %0d, %0d, %0d",
             fifo_written[0], fifo_read[0], dropped[0], fifo_written[1], fifo_read[1], dropped[1]);
    $display("handshakes down: %0d sent, %0d done; up: %0d, %0d; resets clk %0d, link_clk %0d",
             shake_sent[0], shake_done_count[0], shake_sent[1], shake_done_count[1], resets[0],
             resets[1]);
    $display("outputs checked between edges: %0d changes on clk, %0d on link_clk",
             output_changes[0], output_changes[1]);
    $display("measure streaming reads per link_clk cycle: down %0.3f, up %0.3f",
             real'(stream_reads[0]) / stream_cycles, real'(stream_reads[1]) / stream_cycles);
    if (stream_reads[0] < stream_cycles * 98 / 100 || stream_reads[1] < stream_cycles * 98 / 100) begin
      fail("streaming below 0.98 entries per cycle at equal clocks");
    end
    if (errors == 0) $display("PASS  cdc seed %0d", seed);
    else $display("FAIL  cdc seed %0d: %0d errors", seed, errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    #(64'd2_000_000_000);
    fail("watchdog");
    $display("FAIL  cdc: watchdog");
    $finish;
  end

endmodule
