// Staging copy of the shadowed registers, written over APB.
module hsr_cfg_stage
  import hsr_pkg::*;
  import hsr_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic apb_stage_write,
    input logic [WORD_ADDR_W-1:0] apb_stage_word,
    input logic [APB_DATA_W-1:0] apb_stage_wdata,
    input logic [APB_DATA_W-1:0] apb_stage_wmask,
    output logic stage_regs_hit,  // apb_stage_word is a shadowed register
    output logic [APB_DATA_W-1:0] stage_regs_rdata,
    output hsr_cfg_t stage_bank_cfg  // register fields only, derived fields zero
);

  logic [NUM_SHADOW-1:0][31:0] word_q;
  logic [NUM_SHADOW-1:0] select;

  // STAGING WORDS
  // Each word compares the address against its own constant, so the decode is one
  // comparator deep and the read is an AND-OR of one-hot selects.
  for (genvar i = 0; i < NUM_SHADOW; i++) begin : g_word
    logic [31:0] write_mask;

    assign select[i]  = apb_stage_word == shadow_word(i);
    assign write_mask = SHADOW_MASK[i] & apb_stage_wmask;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        word_q[i] <= SHADOW_RESET[i];
      end else if (apb_stage_write && select[i]) begin
        word_q[i] <= (word_q[i] & ~write_mask) | (apb_stage_wdata & write_mask);
      end
    end
  end

  // READ AND BANK VIEW
  always_comb begin
    stage_regs_rdata = '0;
    for (int i = 0; i < NUM_SHADOW; i++) begin
      stage_regs_rdata = stage_regs_rdata | (word_q[i] & {32{select[i]}});
    end
  end

  assign stage_regs_hit = |select;
  assign stage_bank_cfg = shadow_to_cfg(word_q);

endmodule
