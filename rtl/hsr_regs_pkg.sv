// Register map, field layout and reset values of the register block.
package hsr_regs_pkg;

  import hsr_pkg::*;

  // IDENTIFICATION
  localparam logic [31:0] ID_ENCODER = 32'h4853_4501;
  localparam logic [31:0] ID_DECODER = 32'h4853_4402;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0002;

  // WORD ADDRESSES
  localparam int unsigned WORD_ADDR_W = APB_ADDR_W - 2;

  localparam logic [WORD_ADDR_W-1:0] WORD_ID = 10'h000;
  localparam logic [WORD_ADDR_W-1:0] WORD_VERSION = 10'h001;
  localparam logic [WORD_ADDR_W-1:0] WORD_BUILD = 10'h002;
  localparam logic [WORD_ADDR_W-1:0] WORD_CTRL = 10'h004;
  localparam logic [WORD_ADDR_W-1:0] WORD_STATUS = 10'h005;
  localparam logic [WORD_ADDR_W-1:0] WORD_IRQ_ENABLE = 10'h006;
  localparam logic [WORD_ADDR_W-1:0] WORD_IRQ_PENDING = 10'h007;
  localparam logic [WORD_ADDR_W-1:0] WORD_FRAME_COUNT = 10'h008;
  localparam logic [WORD_ADDR_W-1:0] WORD_SLICE_ERR = 10'h009;
  localparam logic [WORD_ADDR_W-1:0] WORD_CFG_REFUSAL = 10'h00A;
  localparam logic [WORD_ADDR_W-1:0] WORD_CRC_ERR = 10'h00B;
  localparam logic [WORD_ADDR_W-1:0] WORD_FORMAT = 10'h010;  // first shadowed word
  localparam logic [WORD_ADDR_W-1:0] WORD_RC_TH = 10'h020;  // first table word

  // SHADOWED WORDS
  // Index 0 to 9 are FORMAT to START_LEVEL, 10 to 17 RC_TH, 18 to 21 RC_OFS, 22 to 25 PQ_THR.
  localparam int unsigned NUM_SHADOW = 26;

  localparam int unsigned SHADOW_FORMAT = 0;
  localparam int unsigned SHADOW_GEOMETRY = 1;
  localparam int unsigned SHADOW_HEIGHT = 2;
  localparam int unsigned SHADOW_RATE = 3;
  localparam int unsigned SHADOW_RC_MODEL = 4;
  localparam int unsigned SHADOW_RC_QP = 5;
  localparam int unsigned SHADOW_FLAT = 6;
  localparam int unsigned SHADOW_RAMP = 7;
  localparam int unsigned SHADOW_START_EXTRA = 8;
  localparam int unsigned SHADOW_START_LEVEL = 9;
  localparam int unsigned SHADOW_RC_TH = 10;
  localparam int unsigned SHADOW_RC_OFS = 18;
  localparam int unsigned SHADOW_PQ_THR = 22;

  localparam logic [NUM_SHADOW-1:0][31:0] SHADOW_MASK = {
    32'h0FFF_0FFF,  // PQ_THR[3]
    32'h0FFF_0FFF,
    32'h0FFF_0FFF,
    32'h0FFF_0FFF,  // PQ_THR[0]
    32'h3F3F_3F3F,  // RC_OFS[3]
    32'h3F3F_3F3F,
    32'h3F3F_3F3F,
    32'h3F3F_3F3F,  // RC_OFS[0]
    32'h0000_FFFF,  // RC_TH[7]
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,  // RC_TH[0]
    32'h0000_FFFF,  // START_LEVEL
    32'h0000_FFFF,  // START_EXTRA
    32'h0000_00FF,  // RAMP
    32'h0000_0FFF,  // FLAT
    32'h33FF_FF1F,  // RC_QP
    32'hFFFF_FFFF,  // RC_MODEL
    32'h0000_01FF,  // RATE
    32'h1FFF_1FFF,  // HEIGHT
    32'h07FF_000F,  // GEOMETRY
    32'h0000_007F  // FORMAT
  };

  // 8-bit RGB at 8 bpp, one slice of 288 pixels, eight lines
  localparam logic [NUM_SHADOW-1:0][31:0] SHADOW_RESET = {
    32'h000C_0008,  // PQ_THR[3]: 12, 8
    32'h0006_0004,
    32'h0002_0002,
    32'h0001_0001,  // PQ_THR[0]: 1, 1
    32'h0805_0503,  // RC_OFS[3]: 8, 5, 5, 3
    32'h0303_0200,
    32'h003E_3E3C,
    32'h3C3C_3A38,  // RC_OFS[0]: -4, -4, -6, -8
    32'h0000_1C20,  // RC_TH[7]: 7200
    32'h1AC0_1940,
    32'h1800_16A0,
    32'h1600_1580,
    32'h1400_1380,
    32'h1280_10C0,
    32'h0E00_0A00,
    32'h0600_0200,  // RC_TH[0]: 1536, 512
    32'h0000_0000,  // START_BITS
    32'h0000_0000,  // START_EXTRA
    32'h0000_0020,  // RAMP_STEP 32
    32'h0000_0002,  // FLAT_TH 2
    32'h1010_1505,  // ICH_SHIFT 1, ACT_TH 16, ACT_DELTA 1, FLAT_DELTA 5, QP_BASE 5
    32'h1800_2000,  // I 6144, M 8192
    32'h0000_0080,  // BPP_X16 128
    32'h0008_0008,  // FRAME_HEIGHT 8, SLICE_HEIGHT 8
    32'h0120_0001,  // SLICE_WIDTH 288, SLICES 1
    32'h0000_0070  // CRC_EN, ICH_EN, BP_EN
  };

  // STATUS BITS
  localparam int unsigned STATUS_W = 7;
  localparam int unsigned STATUS_FRAME_DONE = 0;
  localparam int unsigned STATUS_CFG_REFUSED = 1;
  localparam int unsigned STATUS_CRC_ERROR = 5;  // decoder; EXTRA_LINES in the encoder
  localparam int unsigned STATUS_UNDERRUN = 6;  // decoder only
  localparam logic [STATUS_W-1:0] STATUS_MASK_ENCODER = 7'b011_1111;
  localparam logic [STATUS_W-1:0] STATUS_MASK_DECODER = 7'b111_1111;

  // CTRL BITS
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_UPDATE_HOLD = 1;

  // CFG_REFUSAL BITS
  localparam int unsigned REFUSAL_W = 7;
  localparam int unsigned REFUSAL_SLICES = 0;
  localparam int unsigned REFUSAL_WIDTH = 1;
  localparam int unsigned REFUSAL_WIDTH_BEAT = 2;
  localparam int unsigned REFUSAL_BPP = 3;
  localparam int unsigned REFUSAL_HEIGHT = 4;
  localparam int unsigned REFUSAL_DEPTH = 5;
  localparam int unsigned REFUSAL_RATE_MODEL = 6;

  // Word address of shadowed word i.
  function automatic logic [WORD_ADDR_W-1:0] shadow_word(input int unsigned i);
    return (i < SHADOW_RC_TH) ? WORD_FORMAT + WORD_ADDR_W'(i) :
        WORD_RC_TH + WORD_ADDR_W'(i - SHADOW_RC_TH);
  endfunction

  // WORD LAYOUT
  // Register fields of a bank from the shadowed words. The derived fields are left zero.
  function automatic hsr_cfg_t shadow_to_cfg(input logic [NUM_SHADOW-1:0][31:0] word);
    hsr_cfg_t cfg;
    cfg = '0;

    cfg.depth = hsr_depth_e'(word[SHADOW_FORMAT][1:0]);
    cfg.ycbcr = word[SHADOW_FORMAT][2];
    cfg.pq_en = word[SHADOW_FORMAT][3];
    cfg.bp_en = word[SHADOW_FORMAT][4];
    cfg.ich_en = word[SHADOW_FORMAT][5];
    cfg.crc_en = word[SHADOW_FORMAT][6];
    cfg.slices = word[SHADOW_GEOMETRY][3:0];
    cfg.slice_width = word[SHADOW_GEOMETRY][26:16];
    cfg.slice_height = word[SHADOW_HEIGHT][12:0];
    cfg.frame_height = word[SHADOW_HEIGHT][28:16];
    cfg.bpp_x16 = word[SHADOW_RATE][8:0];

    cfg.model_size = word[SHADOW_RC_MODEL][15:0];
    cfg.init_offset = word[SHADOW_RC_MODEL][31:16];
    cfg.qp_base = word[SHADOW_RC_QP][4:0];
    cfg.flat_delta = word[SHADOW_RC_QP][11:8];
    cfg.act_delta = word[SHADOW_RC_QP][15:12];
    cfg.act_th = word[SHADOW_RC_QP][25:16];
    cfg.ich_shift = word[SHADOW_RC_QP][29:28];
    cfg.flat_th = word[SHADOW_FLAT][11:0];
    cfg.ramp_step = word[SHADOW_RAMP][7:0];
    cfg.start_extra = word[SHADOW_START_EXTRA][15:0];
    cfg.start_bits = word[SHADOW_START_LEVEL][15:0];

    for (int region = 0; region < RC_REGIONS - 1; region++) begin
      cfg.rc_th[region] = word[SHADOW_RC_TH+region/2][16*(region%2)+:16];
    end
    for (int region = 0; region < RC_REGIONS; region++) begin
      cfg.rc_ofs[region] = word[SHADOW_RC_OFS+region/4][8*(region%4)+:6];
    end
    for (int level = 0; level < PQ_LEVELS; level++) begin
      cfg.pq_thr[level] = word[SHADOW_PQ_THR+level/2][16*(level%2)+:THR_W];
    end
    return cfg;
  endfunction

  // Bank contents after reset, derived fields included, so that UPDATE_HOLD on the
  // first frame reuses the reset configuration.
  function automatic hsr_cfg_t cfg_reset_value();
    hsr_cfg_t cfg;
    cfg = shadow_to_cfg(SHADOW_RESET);
    cfg.groups = GROUP_IDX_W'(96);
    cfg.last_group_pixels = 2'd3;
    cfg.width_bpp = (WIDTH_W + BPP_W)'(288 * 128);
    for (int k = 0; k < NUM_COMP; k++) begin
      cfg.comp_bits[k] = comp_bits(DEPTH_8, 1'b0, k);
    end
    for (int s = 0; s < NUM_SUBSTREAMS; s++) begin
      cfg.lmax[s] = elem_len_max(cfg.comp_bits[s], s == 0);
    end
    cfg.worst_group = GROUP_BITS_W'(155);
    cfg.flush_bound = 10'd335;  // f + 32 with CRC_EN
    cfg.qp_max = QP_W'(15);
    return cfg;
  endfunction

endpackage
