// Funnel shifter of one substream: holds the next bits of the substream, first bit at the top.
module hsr_dec_funnel
  import hsr_pkg::*;
#(
    parameter int unsigned FUNNEL_W = 128,
    parameter int unsigned FILL_W   = 8
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  clear,        // line start
    input  logic [ELEM_LEN_W-1:0]                 lmax,
    // drop the content of the parsed element
    input  logic                                  consume_en,
    input  logic [ELEM_LEN_W-1:0]                 consume_len,
    // drop the stuffing share, then request words up to Lmax
    input  logic                                  refill_en,
    input  logic [   STUFF_W-1:0]                 stuff_len,
    input  logic [           1:0][MUX_WORD_W-1:0] words,        // words[0] first
    output logic [           1:0]                 word_need,
    output logic [  FUNNEL_W-1:0]                 head,
    output logic [    FILL_W-1:0]                 fill
);

  logic [  FILL_W-1:0] rest;
  logic [FUNNEL_W-1:0] appended;
  logic [FUNNEL_W-1:0] refill_head;
  logic [  FILL_W-1:0] refill_fill;

  // REQUEST MODEL
  assign rest = fill - FILL_W'(stuff_len);

  always_comb begin
    word_need = 2'd0;
    if (rest < FILL_W'(lmax)) begin
      word_need = 2'd1;
      if (rest + FILL_W'(MUX_WORD_W) < FILL_W'(lmax)) begin
        word_need = 2'd2;
      end
    end
  end

  always_comb begin
    case (word_need)
      2'd2:    appended = {words[0], words[1], (FUNNEL_W - 2 * MUX_WORD_W)'(0)};
      2'd1:    appended = {words[0], (FUNNEL_W - MUX_WORD_W)'(0)};
      default: appended = '0;
    endcase
  end

  assign refill_head = (head << stuff_len) | (appended >> rest);
  assign refill_fill = rest + FILL_W'(word_need) * FILL_W'(MUX_WORD_W);

  // FUNNEL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head <= '0;
      fill <= '0;
    end else if (clear) begin
      head <= '0;
      fill <= '0;
    end else if (consume_en) begin
      head <= head << consume_len;
      fill <= fill - FILL_W'(consume_len);
    end else if (refill_en) begin
      head <= refill_head;
      fill <= refill_fill;
    end
  end

endmodule
