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
    // stuffing share, loaded with the content drop or the line start
    input  logic                                  stuff_load,
    input  logic [   STUFF_W-1:0]                 stuff_next,
    // drop the stuffing share, then request words up to Lmax
    input  logic                                  refill_en,
    input  logic [   STUFF_W-1:0]                 stuff_len,
    input  logic [           1:0][MUX_WORD_W-1:0] words,        // words[0] first
    output logic [           1:0]                 word_need,
    output logic [    FILL_W-1:0]                 rest,         // fill - stuff_len
    output logic [  FUNNEL_W-1:0]                 head,
    output logic [    FILL_W-1:0]                 fill
);

  logic [FUNNEL_W-1:0] appended;
  logic [FUNNEL_W-1:0] refill_head;
  logic [  FILL_W-1:0] refill_fill;
  logic [  FILL_W-1:0] consume_fill;
  logic [  FILL_W-1:0] fill_next;
  logic [         1:0] word_need_next;
  logic [         1:0] need_clear;
  logic [         1:0] need_hold;
  logic [         1:0] need_consume;
  logic [         1:0] need_refill;
  logic [ STUFF_W-1:0] stuff_after;
  logic                pick_clear;
  logic                pick_consume;
  logic                pick_refill;
  logic                pick_hold;

  // REQUEST MODEL
  // The words that the fill after the stuffing asks for are registered with every change of fill
  // or stuffing, so that the refill starts at flops. The stuffing share arrives late, so
  // the request compares it alone against bounds formed from the fill: rest < lmax can only hold
  // without a wrap (a wrapped rest is at least 193, above any lmax), which gives s <= fill and
  // s > fill - lmax, and the second word needs s > fill + 48 - lmax as well.
  function automatic logic [1:0] words_needed(input logic [FILL_W-1:0] fill_after,
                                              input logic [STUFF_W-1:0] stuff,
                                              input logic [ELEM_LEN_W-1:0] lmax_bits);
    logic signed [FILL_W+1:0] need_one_edge;  // fill_after - lmax
    logic signed [FILL_W+1:0] need_two_edge;  // fill_after + 48 - lmax

    need_one_edge = signed'({2'b0, fill_after}) - signed'((FILL_W + 2)'(lmax_bits));
    need_two_edge = need_one_edge + signed'((FILL_W + 2)'(MUX_WORD_W));
    if ((FILL_W'(stuff) > fill_after) || (signed'((FILL_W + 2)'(stuff)) <= need_one_edge)) begin
      return 2'd0;
    end else if (signed'((FILL_W + 2)'(stuff)) > need_two_edge) begin
      return 2'd2;
    end else begin
      return 2'd1;
    end
  endfunction

  // The request is formed for each way the fill can change, and the late commit of the front only
  // picks one of them. The pick is an AND-OR, so that synthesis does not share the three
  // comparisons back behind the commit.
  assign stuff_after = stuff_load ? stuff_next : stuff_len;
  assign consume_fill = fill - FILL_W'(consume_len);
  assign need_clear = (lmax > ELEM_LEN_W'(MUX_WORD_W)) ? 2'd2 : 2'd1;
  assign need_hold = words_needed(fill, stuff_after, lmax);
  assign need_consume = words_needed(consume_fill, stuff_after, lmax);
  assign need_refill = words_needed(refill_fill, stuff_after, lmax);

  // The line start empties the funnel and drops any share of the last line's final group.
  assign pick_clear = clear;
  assign pick_consume = !clear && consume_en;
  assign pick_refill = !clear && !consume_en && refill_en;
  assign pick_hold = !clear && !consume_en && !refill_en;
  assign word_need_next = ({2{pick_clear}} & need_clear) | ({2{pick_consume}} & need_consume) |
      ({2{pick_refill}} & need_refill) | ({2{pick_hold}} & need_hold);

  always_comb begin
    if (clear) begin
      fill_next = '0;
    end else if (consume_en) begin
      fill_next = consume_fill;
    end else if (refill_en) begin
      fill_next = refill_fill;
    end else begin
      fill_next = fill;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_need <= '0;
    end else begin
      word_need <= word_need_next;
    end
  end

  assign rest = fill - FILL_W'(stuff_len);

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
    end else begin
      fill <= fill_next;
      if (clear) begin
        head <= '0;
      end else if (consume_en) begin
        head <= head << consume_len;
      end else if (refill_en) begin
        head <= refill_head;
      end
    end
  end

endmodule
