// Register block of the encoder and decoder: APB4, status, interrupt and configuration banks.
module hsr_regs
  import hsr_pkg::*;
  import hsr_regs_pkg::*;
#(
    parameter bit          IS_DECODER      = 0,
    parameter int unsigned NUM_SLICES      = 8,
    parameter int unsigned PIXELS_PER_BEAT = 8,
    parameter int unsigned MAX_SLICE_WIDTH = 960
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // APB4
    input  logic                      psel,
    input  logic                      penable,
    input  logic                      pwrite,
    input  logic     [          11:0] paddr,
    input  logic     [          31:0] pwdata,
    input  logic     [           3:0] pstrb,
    input  logic     [           2:0] pprot,
    output logic                      pready,
    output logic     [          31:0] prdata,
    output logic                      pslverr,
    output logic                      irq,
    output logic                      ctrl_enable,
    output logic                      ctrl_enable_next,     // CTRL.ENABLE after this edge
    // frame start
    input  logic                      sof_snap,
    input  logic                      sof_req,
    output logic                      sof_ack,
    output logic                      sof_parity,
    output logic                      sof_refused,
    output hsr_cfg_t                  cfg_bank        [2],
    input  logic     [           1:0] bank_release,
    // status events
    input  logic                      frame_done,
    input  logic     [           6:2] status_set,
    input  logic     [NUM_SLICES-1:0] slice_err_set,
    input  logic     [NUM_SLICES-1:0] crc_err_set
);

  localparam logic [STATUS_W-1:0] STATUS_MASK = IS_DECODER ? STATUS_MASK_DECODER :
      STATUS_MASK_ENCODER;
  localparam logic [31:0] ID_VALUE = IS_DECODER ? ID_DECODER : ID_ENCODER;
  localparam logic [31:0] BUILD_VALUE = {
    5'd0, WIDTH_W'(MAX_SLICE_WIDTH), 8'd0, 4'(PIXELS_PER_BEAT), 4'(NUM_SLICES)
  };

  // APB ACCESS
  logic apb_regs_write;
  logic [WORD_ADDR_W-1:0] apb_regs_word;
  logic [APB_DATA_W-1:0] apb_regs_wdata;
  logic [APB_DATA_W-1:0] apb_regs_wmask;
  logic regs_apb_hit;
  logic [APB_DATA_W-1:0] regs_apb_rdata;
  logic unused_apb;

  // STAGING AND BANKS
  logic stage_regs_hit;
  logic [APB_DATA_W-1:0] stage_regs_rdata;
  hsr_cfg_t stage_bank_cfg;
  logic [1:0] bank_busy;
  logic [1:0] bank_load;
  logic [REFUSAL_W-1:0] bank_reasons;

  // CONTROL AND STATUS
  logic [1:0] ctrl_q;
  logic [1:0] ctrl_next;
  logic [STATUS_W-1:0] status_q;
  logic [STATUS_W-1:0] status_next;
  logic [STATUS_W-1:0] status_event;
  logic [STATUS_W-1:0] status_clear;
  logic [STATUS_W-1:0] irq_enable_q;
  logic [31:0] frame_count_q;
  logic [31:0] frame_count_next;
  logic [NUM_SLICES-1:0] slice_err_q;
  logic [NUM_SLICES-1:0] slice_err_next;
  logic [NUM_SLICES-1:0] slice_err_clear;
  logic [NUM_SLICES-1:0] crc_err_q;
  logic [NUM_SLICES-1:0] crc_err_next;
  logic [NUM_SLICES-1:0] crc_err_clear;
  logic [REFUSAL_W-1:0] refusal_q;
  logic [REFUSAL_W-1:0] refusal_next;
  logic irq_q;
  logic control_hit;
  logic [APB_DATA_W-1:0] control_rdata;

  logic ctrl_write;
  logic status_write;
  logic irq_enable_write;
  logic slice_err_write;
  logic crc_err_write;
  logic refused_event;

  hsr_apb_slave u_apb (
      .clk           (clk),
      .rst_n         (rst_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pready        (pready),
      .prdata        (prdata),
      .pslverr       (pslverr),
      .apb_regs_write(apb_regs_write),
      .apb_regs_word (apb_regs_word),
      .apb_regs_wdata(apb_regs_wdata),
      .apb_regs_wmask(apb_regs_wmask),
      .regs_apb_hit  (regs_apb_hit),
      .regs_apb_rdata(regs_apb_rdata)
  );

  // The block has no protected registers.
  assign unused_apb = ^pprot;

  // STAGING COPY
  hsr_cfg_stage u_stage (
      .clk             (clk),
      .rst_n           (rst_n),
      .apb_stage_write (apb_regs_write),
      .apb_stage_word  (apb_regs_word),
      .apb_stage_wdata (apb_regs_wdata),
      .apb_stage_wmask (apb_regs_wmask),
      .stage_regs_hit  (stage_regs_hit),
      .stage_regs_rdata(stage_regs_rdata),
      .stage_bank_cfg  (stage_bank_cfg)
  );

  // CONFIGURATION BANKS
  hsr_cfg_bank #(
      .NUM_SLICES     (NUM_SLICES),
      .PIXELS_PER_BEAT(PIXELS_PER_BEAT),
      .MAX_SLICE_WIDTH(MAX_SLICE_WIDTH)
  ) u_bank (
      .clk              (clk),
      .rst_n            (rst_n),
      .stage_bank_cfg   (stage_bank_cfg),
      .ctrl_bank_hold   (ctrl_q[CTRL_UPDATE_HOLD]),
      .sof_snap         (sof_snap),
      .sof_req          (sof_req),
      .sof_ack          (sof_ack),
      .sof_parity       (sof_parity),
      .sof_refused      (sof_refused),
      .cfg_bank         (cfg_bank),
      .bank_release     (bank_release),
      .bank_regs_busy   (bank_busy),
      .bank_regs_load   (bank_load),
      .bank_regs_reasons(bank_reasons)
  );

  // WRITE DECODE
  assign ctrl_write = apb_regs_write && (apb_regs_word == WORD_CTRL);
  assign status_write = apb_regs_write && (apb_regs_word == WORD_STATUS);
  assign irq_enable_write = apb_regs_write && (apb_regs_word == WORD_IRQ_ENABLE);
  assign slice_err_write = apb_regs_write && (apb_regs_word == WORD_SLICE_ERR);
  assign crc_err_write = apb_regs_write && (apb_regs_word == WORD_CRC_ERR);

  // CTRL AND IRQ_ENABLE
  assign ctrl_next = ctrl_write ?
      (ctrl_q & ~apb_regs_wmask[1:0]) | (apb_regs_wdata[1:0] & apb_regs_wmask[1:0]) : ctrl_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= '0;
    end else begin
      ctrl_q <= ctrl_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (irq_enable_write) begin
      irq_enable_q <= ((irq_enable_q & ~apb_regs_wmask[STATUS_W-1:0]) |
                       (apb_regs_wdata[STATUS_W-1:0] & apb_regs_wmask[STATUS_W-1:0])) &
          STATUS_MASK;
    end
  end

  // STATUS EVENTS
  // An event in the cycle of a write-one-to-clear of the same bit leaves the bit set.
  assign refused_event = sof_ack && sof_refused;

  if (IS_DECODER) begin : g_decoder_events
    logic [NUM_SLICES-1:0] slice_err_event;
    logic unused_status_set;

    // A CRC failure is a slice error as well, so it sets SLICE_ERR and SLICE_ERROR too.
    assign slice_err_event = slice_err_set | crc_err_set;

    always_comb begin
      status_event = {
        status_set[STATUS_UNDERRUN],
        |crc_err_set,
        status_set[4:3],
        status_set[2] || (|slice_err_event),
        2'b00
      };
      status_event[STATUS_FRAME_DONE] = frame_done;
      status_event[STATUS_CFG_REFUSED] = refused_event;
    end
    assign slice_err_clear = slice_err_write ?
        apb_regs_wdata[NUM_SLICES-1:0] & apb_regs_wmask[NUM_SLICES-1:0] : '0;
    assign crc_err_clear = crc_err_write ?
        apb_regs_wdata[NUM_SLICES-1:0] & apb_regs_wmask[NUM_SLICES-1:0] : '0;
    assign unused_status_set = status_set[5];

    assign slice_err_next = (slice_err_q & ~slice_err_clear) | slice_err_event;
    assign crc_err_next = (crc_err_q & ~crc_err_clear) | crc_err_set;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slice_err_q <= '0;
      end else begin
        slice_err_q <= slice_err_next;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        crc_err_q <= '0;
      end else begin
        crc_err_q <= crc_err_next;
      end
    end
  end else begin : g_encoder_events
    logic unused_slice_err;
    logic unused_underrun;

    always_comb begin
      status_event = {1'b0, status_set[5:2], 2'b00};
      status_event[STATUS_FRAME_DONE] = frame_done;
      status_event[STATUS_CFG_REFUSED] = refused_event;
    end
    assign slice_err_clear = '0;
    assign slice_err_q = '0;
    assign slice_err_next = '0;
    assign crc_err_clear = '0;
    assign crc_err_q = '0;
    assign crc_err_next = '0;
    assign unused_slice_err = ^{slice_err_set, slice_err_write, crc_err_set, crc_err_write};
    assign unused_underrun = status_set[STATUS_UNDERRUN];
  end

  assign status_clear = status_write ?
      apb_regs_wdata[STATUS_W-1:0] & apb_regs_wmask[STATUS_W-1:0] & STATUS_MASK : '0;

  assign status_next = (status_q & ~status_clear) | status_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else begin
      status_q <= status_next;
    end
  end

  // COUNTERS AND REFUSAL
  assign frame_count_next = frame_count_q + 32'(frame_done);
  assign refusal_next = refused_event ? bank_reasons : refusal_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_count_q <= '0;
      refusal_q     <= '0;
    end else begin
      frame_count_q <= frame_count_next;
      refusal_q     <= refusal_next;
    end
  end

  // INTERRUPT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(status_q & irq_enable_q);
    end
  end

  assign irq = irq_q;
  assign ctrl_enable = ctrl_q[CTRL_ENABLE];
  assign ctrl_enable_next = ctrl_next[CTRL_ENABLE];

  // READ DECODE
  // Read data is registered at the end of the setup cycle. Registers that events update are
  // read at their next value, so a read returns the register as it is in its access cycle. No
  // write completes in a setup cycle, so the others are read as they stand.
  always_comb begin
    control_hit   = 1'b1;
    control_rdata = '0;
    unique case (apb_regs_word)
      WORD_ID: control_rdata = ID_VALUE;
      WORD_VERSION: control_rdata = VERSION_VALUE;
      WORD_BUILD: control_rdata = BUILD_VALUE;
      WORD_CTRL: control_rdata = 32'(ctrl_q);
      WORD_STATUS: control_rdata = 32'(status_next);
      WORD_IRQ_ENABLE: control_rdata = 32'(irq_enable_q);
      WORD_IRQ_PENDING: control_rdata = 32'(status_next & irq_enable_q);
      WORD_FRAME_COUNT: control_rdata = frame_count_next;
      WORD_SLICE_ERR: control_rdata = 32'(slice_err_next);
      WORD_CFG_REFUSAL: control_rdata = 32'(refusal_next);
      WORD_CRC_ERR: control_rdata = 32'(crc_err_next);
      default: control_hit = 1'b0;
    endcase
  end

  assign regs_apb_hit   = control_hit || stage_regs_hit;
  assign regs_apb_rdata = control_hit ? control_rdata : stage_regs_rdata;

endmodule
