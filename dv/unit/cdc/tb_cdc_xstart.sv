`timescale 1ns / 1ps

// One FIFO and one handshake started from unknown state, on the write (source) and read
// (destination) clocks of one case.
module tb_cdc_xstart_case #(
    parameter string       NAME         = "case",
    parameter int unsigned SALT         = 0,
    parameter realtime     WR_PERIOD    = 2.0,
    parameter realtime     RD_PERIOD    = 3.1,
    parameter int unsigned WR_RESET_LAG = 0,       // edges of the slower clock
    parameter int unsigned RD_RESET_LAG = 0,
    parameter int unsigned RESET_EDGES  = 15,
    parameter int unsigned START_EDGES  = 40,
    parameter int unsigned VALUES       = 20,
    parameter realtime     WINDOW       = 2000.0
) (
    output logic        done,
    output int unsigned failures
);
  localparam int unsigned WIDTH = 32;
  localparam realtime RESET_FALL = 0.25;
  localparam bit WR_SLOW = WR_PERIOD > RD_PERIOD;

  logic wr_clk = 1'b0;
  logic rd_clk = 1'b0;
  logic wr_rst_n;
  logic rd_rst_n;
  logic slow_clk;
  logic fast_clk;

  always #(WR_PERIOD / 2.0) wr_clk = ~wr_clk;
  always #(RD_PERIOD / 2.0) rd_clk = ~rd_clk;

  assign slow_clk = WR_SLOW ? wr_clk : rd_clk;
  assign fast_clk = WR_SLOW ? rd_clk : wr_clk;

  function automatic logic [WIDTH-1:0] value_of(input int unsigned kind, input int unsigned index);
    return WIDTH'((SALT * 4 + kind) * 32'h0101_0000 + index * 32'h9E37_79B9);
  endfunction

  // DEVICES
  logic             wr_valid = 1'b0;
  logic             wr_ready;
  logic [WIDTH-1:0] wr_data = '0;
  logic             wr_peer_in_reset;
  logic             rd_valid;
  logic             rd_ready = 1'b1;
  logic [WIDTH-1:0] rd_data;
  logic             rd_peer_in_reset;

  hsr_cdc_fifo u_fifo (
      .wr_clk          (wr_clk),
      .wr_rst_n        (wr_rst_n),
      .wr_valid        (wr_valid),
      .wr_ready        (wr_ready),
      .wr_data         (wr_data),
      .wr_peer_in_reset(wr_peer_in_reset),
      .rd_clk          (rd_clk),
      .rd_rst_n        (rd_rst_n),
      .rd_valid        (rd_valid),
      .rd_ready        (rd_ready),
      .rd_data         (rd_data),
      .rd_peer_in_reset(rd_peer_in_reset)
  );

  logic             src_valid = 1'b0;
  logic             src_ready;
  logic [WIDTH-1:0] src_data = '0;
  logic             src_busy;
  logic             src_done;
  logic             src_peer_in_reset;
  logic             dst_valid;
  logic [WIDTH-1:0] dst_data;
  logic             dst_peer_in_reset;

  hsr_cdc_handshake u_shake (
      .src_clk          (wr_clk),
      .src_rst_n        (wr_rst_n),
      .src_valid        (src_valid),
      .src_ready        (src_ready),
      .src_data         (src_data),
      .src_busy         (src_busy),
      .src_done         (src_done),
      .src_peer_in_reset(src_peer_in_reset),
      .dst_clk          (rd_clk),
      .dst_rst_n        (rd_rst_n),
      .dst_valid        (dst_valid),
      .dst_data         (dst_data),
      .dst_peer_in_reset(dst_peer_in_reset)
  );

  // Outputs are sampled just before each edge of their own clock.
  clocking wr_cb @(posedge wr_clk);
    input wr_rst_n, wr_ready, wr_peer_in_reset, src_ready, src_busy, src_done, src_peer_in_reset;
  endclocking

  clocking rd_cb @(posedge rd_clk);
    input rd_rst_n, rd_valid, rd_data, rd_peer_in_reset, dst_valid, dst_data, dst_peer_in_reset;
  endclocking

  // KNOWN OUTPUTS
  // A data port is checked only while its valid is high, because data registers carry no reset.
  localparam int unsigned OUTPUTS = 12;
  localparam string OUTPUT_NAMES[OUTPUTS] = '{
      "fifo wr_ready",
      "fifo wr_peer_in_reset",
      "handshake src_ready",
      "handshake src_busy",
      "handshake src_done",
      "handshake src_peer_in_reset",
      "fifo rd_valid",
      "fifo rd_data",
      "fifo rd_peer_in_reset",
      "handshake dst_valid",
      "handshake dst_data",
      "handshake dst_peer_in_reset"
  };
  int unsigned unknown_edges[OUTPUTS] = '{default: 0};
  realtime unknown_first[OUTPUTS];

  task automatic note_unknown(input int unsigned index, input logic unknown);
    if (unknown) begin
      if (unknown_edges[index] == 0) unknown_first[index] = $realtime;
      unknown_edges[index]++;
    end
  endtask

  always @(wr_cb) begin
    if (wr_cb.wr_rst_n === 1'b1) begin
      note_unknown(0, $isunknown(wr_cb.wr_ready));
      note_unknown(1, $isunknown(wr_cb.wr_peer_in_reset));
      note_unknown(2, $isunknown(wr_cb.src_ready));
      note_unknown(3, $isunknown(wr_cb.src_busy));
      note_unknown(4, $isunknown(wr_cb.src_done));
      note_unknown(5, $isunknown(wr_cb.src_peer_in_reset));
    end
  end

  always @(rd_cb) begin
    if (rd_cb.rd_rst_n === 1'b1) begin
      note_unknown(6, $isunknown(rd_cb.rd_valid));
      note_unknown(7, rd_cb.rd_valid === 1'b1 && $isunknown(rd_cb.rd_data));
      note_unknown(8, $isunknown(rd_cb.rd_peer_in_reset));
      note_unknown(9, $isunknown(rd_cb.dst_valid));
      note_unknown(10, rd_cb.dst_valid === 1'b1 && $isunknown(rd_cb.dst_data));
      note_unknown(11, $isunknown(rd_cb.dst_peer_in_reset));
    end
  end

  // AGREEMENT
  // Each level must settle to its open value once after reset and keep it.
  localparam int unsigned LEVELS = 6;
  localparam string LEVEL_NAMES[LEVELS] = '{
      "fifo wr_peer_in_reset never fell",
      "fifo rd_peer_in_reset never fell",
      "handshake src_peer_in_reset never fell",
      "handshake dst_peer_in_reset never fell",
      "fifo wr_ready never rose",
      "handshake src_ready never rose"
  };
  localparam string AGAIN_NAMES[LEVELS] = '{
      "fifo wr_peer_in_reset",
      "fifo rd_peer_in_reset",
      "handshake src_peer_in_reset",
      "handshake dst_peer_in_reset",
      "fifo wr_ready",
      "handshake src_ready"
  };
  realtime level_open[LEVELS];
  bit level_seen[LEVELS] = '{default: 1'b0};
  int unsigned level_closed_again[LEVELS] = '{default: 0};
  realtime release_time;

  task automatic note_level(input int unsigned index, input logic open);
    if (open === 1'b1 && !level_seen[index]) begin
      level_seen[index] = 1'b1;
      level_open[index] = $realtime - release_time;
    end
  endtask

  always @(wr_cb) begin
    if (wr_cb.wr_rst_n === 1'b1) begin
      note_level(0, !wr_cb.wr_peer_in_reset);
      note_level(2, !wr_cb.src_peer_in_reset);
      note_level(4, wr_cb.wr_ready);
      note_level(5, wr_cb.src_ready);
      if (level_seen[0] && wr_cb.wr_peer_in_reset !== 1'b0) level_closed_again[0]++;
      if (level_seen[2] && wr_cb.src_peer_in_reset !== 1'b0) level_closed_again[2]++;
    end
  end

  always @(rd_cb) begin
    if (rd_cb.rd_rst_n === 1'b1) begin
      note_level(1, !rd_cb.rd_peer_in_reset);
      note_level(3, !rd_cb.dst_peer_in_reset);
      if (level_seen[1] && rd_cb.rd_peer_in_reset !== 1'b0) level_closed_again[1]++;
      if (level_seen[3] && rd_cb.dst_peer_in_reset !== 1'b0) level_closed_again[3]++;
    end
  end

  // FIFO TRAFFIC
  bit sending = 1'b0;
  int unsigned fifo_sent = 0;
  int unsigned fifo_received = 0;
  int unsigned fifo_wrong = 0;

  always @(wr_cb) begin
    if (wr_valid && wr_cb.wr_ready === 1'b1) fifo_sent++;
    wr_valid <= sending && fifo_sent < VALUES;
    wr_data  <= value_of(0, fifo_sent);
  end

  always @(rd_cb) begin
    if (rd_cb.rd_valid === 1'b1 && rd_ready) begin
      if (fifo_received >= VALUES) begin
        fifo_wrong++;
        $error("FAIL  %s fifo: extra value %h read at %0.3f ns", NAME, rd_cb.rd_data, $realtime);
      end else if (rd_cb.rd_data !== value_of(0, fifo_received)) begin
        fifo_wrong++;
        $error("FAIL  %s fifo: value %0d read as %h, expected %h, at %0.3f ns", NAME,
               fifo_received, rd_cb.rd_data, value_of(0, fifo_received), $realtime);
      end
      fifo_received++;
    end
  end

  // HANDSHAKE TRAFFIC
  // One value is offered at a time, and the next only after the source's done.
  int unsigned shake_sent = 0;
  int unsigned shake_done = 0;
  int unsigned shake_received = 0;
  int unsigned shake_wrong = 0;
  bit shake_waiting = 1'b0;

  always @(wr_cb) begin
    if (wr_cb.src_done === 1'b1) begin
      if (!shake_waiting) begin
        shake_wrong++;
        $error("FAIL  %s handshake: src_done without a value in flight at %0.3f ns", NAME,
               $realtime);
      end
      shake_done++;
      shake_waiting = 1'b0;
    end
    if (src_valid && wr_cb.src_ready === 1'b1) begin
      shake_sent++;
      shake_waiting = 1'b1;
    end
    src_valid <= sending && !shake_waiting && shake_sent < VALUES;
    src_data  <= value_of(1, shake_sent);
  end

  always @(rd_cb) begin
    if (rd_cb.dst_valid === 1'b1) begin
      if (shake_received >= VALUES) begin
        shake_wrong++;
        $error("FAIL  %s handshake: extra value %h at %0.3f ns", NAME, rd_cb.dst_data, $realtime);
      end else if (rd_cb.dst_data !== value_of(1, shake_received)) begin
        shake_wrong++;
        $error("FAIL  %s handshake: value %0d arrived as %h, expected %h, at %0.3f ns", NAME,
               shake_received, rd_cb.dst_data, value_of(1, shake_received), $realtime);
      end
      shake_received++;
    end
  end

  // SEQUENCE
  initial begin
    done = 1'b0;
    failures = 0;

    // The resets fall from unknown after time zero, so that every asynchronous reset sees its edge
    // before the first clock edge.
    #(RESET_FALL);
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    repeat (RESET_EDGES) @(posedge slow_clk);
    @(negedge fast_clk);
    release_time = $realtime;
    fork
      begin
        repeat (WR_RESET_LAG) @(posedge slow_clk);
        if (WR_RESET_LAG != 0) @(negedge fast_clk);
        wr_rst_n = 1'b1;
      end
      begin
        repeat (RD_RESET_LAG) @(posedge slow_clk);
        if (RD_RESET_LAG != 0) @(negedge fast_clk);
        rd_rst_n = 1'b1;
      end
    join

    repeat (START_EDGES) @(posedge slow_clk);
    sending = 1'b1;
    #(WINDOW);

    // Results
    for (int unsigned index = 0; index < OUTPUTS; index++) begin
      if (unknown_edges[index] != 0) begin
        failures++;
        $error("FAIL  %s: %s unknown at %0d edges after reset, the first at %0.3f ns", NAME,
               OUTPUT_NAMES[index], unknown_edges[index], unknown_first[index]);
      end
    end
    for (int unsigned index = 0; index < LEVELS; index++) begin
      if (!level_seen[index]) begin
        failures++;
        $error("FAIL  %s: %s", NAME, LEVEL_NAMES[index]);
      end else if (level_closed_again[index] != 0) begin
        failures++;
        $error("FAIL  %s: %s rose again after the agreement, at %0d edges", NAME,
               AGAIN_NAMES[index], level_closed_again[index]);
      end
    end
    if (fifo_sent != VALUES || fifo_received != VALUES) begin
      failures++;
      $error("FAIL  %s fifo: %0d of %0d values written and %0d read in %0.0f ns", NAME, fifo_sent,
             VALUES, fifo_received, WINDOW);
    end
    if (shake_sent != VALUES || shake_received != VALUES || shake_done != VALUES) begin
      failures++;
      $error("FAIL  %s handshake: %0d of %0d values taken, %0d delivered, %0d done in %0.0f ns",
             NAME, shake_sent, VALUES, shake_received, shake_done, WINDOW);
    end
    failures += fifo_wrong + shake_wrong;

    if (failures == 0)
      $display(
          "case %s: ready %0.3f ns (fifo) and %0.3f ns (handshake) after the first release",
          NAME,
          level_open[4],
          level_open[5]
      );
    done = 1'b1;
  end
endmodule

module tb_cdc_xstart;
  logic        slow_read_done;
  logic        slow_write_done;
  logic        late_read_done;
  logic        late_write_done;
  int unsigned slow_read_failures;
  int unsigned slow_write_failures;
  int unsigned late_read_failures;
  int unsigned late_write_failures;

  // CASES
  tb_cdc_xstart_case #(
      .NAME     ("slow read"),
      .SALT     (1),
      .WR_PERIOD(2.0),
      .RD_PERIOD(3.1)
  ) u_slow_read (
      .done    (slow_read_done),
      .failures(slow_read_failures)
  );

  tb_cdc_xstart_case #(
      .NAME     ("slow write"),
      .SALT     (2),
      .WR_PERIOD(3.1),
      .RD_PERIOD(2.0)
  ) u_slow_write (
      .done    (slow_write_done),
      .failures(slow_write_failures)
  );

  // One side leaves reset 10 edges of the read clock after the other.
  tb_cdc_xstart_case #(
      .NAME        ("late read reset"),
      .SALT        (3),
      .WR_PERIOD   (2.0),
      .RD_PERIOD   (3.1),
      .RD_RESET_LAG(10)
  ) u_late_read (
      .done    (late_read_done),
      .failures(late_read_failures)
  );

  tb_cdc_xstart_case #(
      .NAME        ("late write reset"),
      .SALT        (4),
      .WR_PERIOD   (2.0),
      .RD_PERIOD   (3.1),
      .WR_RESET_LAG(10)
  ) u_late_write (
      .done    (late_write_done),
      .failures(late_write_failures)
  );

  initial begin
    wait (slow_read_done && slow_write_done && late_read_done && late_write_done);
    if (slow_read_failures + slow_write_failures + late_read_failures + late_write_failures == 0)
      $display("PASS  FIFO and handshake from unknown state, 4 cases, 20 values each way");
    $finish;
  end
endmodule
