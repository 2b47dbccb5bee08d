// APB4 completer with no wait states and registered outputs, giving register accesses to the block.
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
    input logic [APB_DATA_W-1:0] regs_apb_rdata
);

  logic respond;  // setup cycle, or an access still waiting for pready
  logic pready_q;
  logic pslverr_q;
  logic [APB_DATA_W-1:0] prdata_q;
  logic unused_byte_addr;

  // RESPONSE
  // The response is decoded in the cycle before the access cycle and driven from registers.
  // They are reset with the block, so no access completes in the first cycle after reset, and
  // an access that found pready low then is answered in the next cycle.
  assign respond = psel && !(penable && pready_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= respond;
      pslverr_q <= respond && !regs_apb_hit;
      prdata_q  <= (respond && !pwrite && regs_apb_hit) ? regs_apb_rdata : '0;
    end
  end

  assign pready = pready_q;
  assign pslverr = pslverr_q;
  assign prdata = prdata_q;

  // REGISTER SIDE
  assign apb_regs_write = psel && penable && pready_q && pwrite && regs_apb_hit;
  assign apb_regs_word = paddr[APB_ADDR_W-1:2];
  assign unused_byte_addr = ^paddr[1:0];  // registers are decoded by word address
  assign apb_regs_wdata = pwdata;

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      apb_regs_wmask[8*lane+:8] = {8{pstrb[lane]}};
    end
  end

endmodule
