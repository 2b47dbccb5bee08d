// APB4 completer with no wait states, giving register accesses to the block.
module hsr_apb_slave
  import hsr_pkg::*;
  import hsr_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // APB4
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [3:0] pstrb,
    output logic pready,
    output logic [APB_DATA_W-1:0] prdata,
    output logic pslverr,
    // register side
    output logic apb_regs_write,  // write in its access cycle, address in the map
    output logic [WORD_ADDR_W-1:0] apb_regs_word,
    output logic [APB_DATA_W-1:0] apb_regs_wdata,
    output logic [APB_DATA_W-1:0] apb_regs_wmask,  // pstrb as a bit mask
    input logic regs_apb_hit,  // apb_regs_word is in the map
    input logic [APB_DATA_W-1:0] regs_apb_rdata,
    output logic apb_regs_reset_recent  // reset or its first cycle after
);

  logic reset_recent_q;
  logic access;
  logic unused_byte_addr;

  // RESET GUARD
  // Set by reset and cleared by the first clock edge after it, so that no access
  // completes in the cycle after rst_n rises.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_recent_q <= 1'b1;
    end else if (reset_recent_q) begin
      reset_recent_q <= 1'b0;
    end
  end

  // ACCESS PHASE
  assign access = psel && penable && !reset_recent_q;

  assign pready = access;
  assign pslverr = access && !regs_apb_hit;
  assign prdata = (access && !pwrite && regs_apb_hit) ? regs_apb_rdata : '0;

  // REGISTER SIDE
  assign apb_regs_write = access && pwrite && regs_apb_hit;
  assign apb_regs_word = paddr[APB_ADDR_W-1:2];
  assign unused_byte_addr = ^paddr[1:0];  // registers are decoded by word address
  assign apb_regs_wdata = pwdata;
  assign apb_regs_reset_recent = reset_recent_q;

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      apb_regs_wmask[8*lane+:8] = {8{pstrb[lane]}};
    end
  end

endmodule
