// Reset from unknown state of the encoder and decoder netlists, checked at every control output.
`timescale 1ns / 1ps

// A netlist has its parameters built in; the RTL takes those of the small build from here.
`ifndef HSR_GATE_PARAMS
`define HSR_GATE_PARAMS
`endif

// The output pixel bus of the netlist's build.
`ifndef HSR_GATE_PIXELS_PER_BEAT
`define HSR_GATE_PIXELS_PER_BEAT 2
`endif

module hsr_gate_reset_tb;
  import hsr_pkg::*;

  localparam int unsigned PIXELS_PER_BEAT = `HSR_GATE_PIXELS_PER_BEAT;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 64;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  // ENCODER
  logic                               enc_s_tready;
  logic                               enc_m_tvalid;
  logic [            CHUNK_BUS_W-1:0] enc_m_tdata;
  logic [           CHUNK_KEEP_W-1:0] enc_m_tkeep;
  logic                               enc_m_tlast;
  logic                               enc_m_tuser;
  logic                               enc_pready;
  logic [             APB_DATA_W-1:0] enc_prdata;
  logic                               enc_pslverr;
  logic                               enc_irq;

  hsr_enc `HSR_GATE_PARAMS u_enc (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(1'b0),
      .s_axis_tready(enc_s_tready),
      .s_axis_tdata ('0),
      .s_axis_tuser (1'b0),
      .s_axis_tlast (1'b0),
      .m_axis_tvalid(enc_m_tvalid),
      .m_axis_tready(1'b1),
      .m_axis_tdata (enc_m_tdata),
      .m_axis_tkeep (enc_m_tkeep),
      .m_axis_tlast (enc_m_tlast),
      .m_axis_tuser (enc_m_tuser),
      .psel         (1'b0),
      .penable      (1'b0),
      .pwrite       (1'b0),
      .paddr        ('0),
      .pwdata       ('0),
      .pstrb        ('0),
      .pprot        ('0),
      .pready       (enc_pready),
      .prdata       (enc_prdata),
      .pslverr      (enc_pslverr),
      .irq          (enc_irq)
  );

  // DECODER
  logic                                   dec_s_tready;
  logic                                   dec_m_tvalid;
  logic [PIXEL_W*PIXELS_PER_BEAT-1:0]     dec_m_tdata;
  logic                                   dec_m_tuser;
  logic                                   dec_m_tlast;
  logic                                   dec_pready;
  logic [APB_DATA_W-1:0]                  dec_prdata;
  logic                                   dec_pslverr;
  logic                                   dec_irq;

  hsr_dec `HSR_GATE_PARAMS u_dec (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(1'b0),
      .s_axis_tready(dec_s_tready),
      .s_axis_tdata ('0),
      .s_axis_tkeep ('0),
      .s_axis_tlast (1'b0),
      .s_axis_tuser (1'b0),
      .m_axis_tvalid(dec_m_tvalid),
      .m_axis_tready(1'b1),
      .m_axis_tdata (dec_m_tdata),
      .m_axis_tuser (dec_m_tuser),
      .m_axis_tlast (dec_m_tlast),
      .psel         (1'b0),
      .penable      (1'b0),
      .pwrite       (1'b0),
      .paddr        ('0),
      .pwdata       ('0),
      .pstrb        ('0),
      .pprot        ('0),
      .pready       (dec_pready),
      .prdata       (dec_prdata),
      .pslverr      (dec_pslverr),
      .irq          (dec_irq)
  );

  // CONTROL OUTPUTS
  logic [13:0] controls;
  localparam string CONTROL_NAMES[14] = '{
      "dec_irq", "dec_pslverr", "dec_pready", "dec_m_axis_tuser", "dec_m_axis_tlast",
      "dec_m_axis_tvalid", "dec_s_axis_tready", "enc_irq", "enc_pslverr", "enc_pready",
      "enc_m_axis_tuser", "enc_m_axis_tlast", "enc_m_axis_tvalid", "enc_s_axis_tready"
  };
  assign controls = {enc_s_tready, enc_m_tvalid, enc_m_tlast, enc_m_tuser, enc_pready, enc_pslverr,
                     enc_irq, dec_s_tready, dec_m_tvalid, dec_m_tlast, dec_m_tuser, dec_pready,
                     dec_pslverr, dec_irq};

  initial begin
    int unsigned unknown_cycles = 0;

    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.25 rst_n = 1'b1;

    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      if ($isunknown(controls)) begin
        if (unknown_cycles == 0) begin
          for (int bit_index = 0; bit_index < $bits(controls); bit_index++)
            if ($isunknown(controls[bit_index]))
              $display("unknown after reset: %s", CONTROL_NAMES[bit_index]);
        end
        unknown_cycles++;
        $error("control outputs unknown after reset: %b", controls);
      end
    end

    // Idle ports after reset
    if (enc_m_tvalid !== 1'b0 || dec_m_tvalid !== 1'b0) $error("a stream is valid while idle");
    if (enc_irq !== 1'b0 || dec_irq !== 1'b0) $error("an interrupt is raised while idle");

    if (unknown_cycles == 0) $display("PASS  every control output known for %0d cycles after reset",
                                      CHECK_CYCLES);
    $finish;
  end
endmodule
