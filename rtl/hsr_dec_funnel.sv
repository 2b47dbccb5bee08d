// Funnel shifter of one substream: holds the next bits of the substream, first bit at the top.
module hsr_dec_funnel
  import hsr_pkg::*;
#(
    parameter int unsigned FUNNEL_W  = 128,
    parameter int unsigned FILL_W    = 8,
    parameter int unsigned SUBSTREAM = 0
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  clear,        // line start
    input  logic [ELEM_LEN_W-1:0]                 lmax,
    // drop the content of the parsed element
    input  logic                                  consume_en,
    input  logic [ELEM_LEN_W-1:0]                 consume_len,
    // stuffing of the reported group, loaded with the content drop or the line start
    input  logic                                  stuff_load,
    input  logic [   STUFF_W-1:0]                 stuff_total,  // u, before the split
    // drop the stuffing share, then request words up to Lmax
    input  logic                                  refill_en,
    input  logic [   STUFF_W-1:0]                 stuff_len,
    input  logic [           1:0][MUX_WORD_W-1:0] words,        // words[0] first
    output logic [           1:0]                 word_need,
    output logic [           1:0]                 need_next,    // word_need of the next cycle
    output logic [    FILL_W-1:0]                 rest,         // fill - stuff_len
    output logic [  FUNNEL_W-1:0]                 head,
    output logic [    FILL_W-1:0]                 fill
);

  logic [FUNNEL_W-1:0] appended;
  logic [FUNNEL_W-1:0] refill_head;
  logic [  FILL_W-1:0] refill_fill;
  logic [  FILL_W-1:0] consume_fill;
  logic [  FILL_W-1:0] fill_next;
  logic [         1:0] need_clear;
  logic [         1:0] need_hold;
  logic [         1:0] need_consume;
  logic [ STUFF_W-1:0] stuff_hold;

  // REQUEST MODEL
  // The words that the fill after the stuffing asks for are registered with every change of fill
  // or stuffing, so that the refill starts at flops. Only rest < lmax asks for words, and it can
  // only hold without a wrap (a wrapped rest is at least 193, above any lmax), which gives
  // s <= fill and s > fill - lmax, and the second word needs s > fill + 48 - lmax as well.
  typedef logic signed [FILL_W+3:0] total_edge_t;

  // The rate model returns the stuffing u late in the report, so the share s is never formed
  // on this path. Each bound on s is formed before u arrives and met by u in one-hot halves.
  logic [7:0] total_high;  // one-hot of u[5:3]
  logic [7:0] total_low;  // one-hot of u[2:0]

  assign total_high = 8'd1 << stuff_total[5:3];
  assign total_low  = 8'd1 << stuff_total[2:0];

  // BOUNDS
  // The bounds are 3 (fill - c), 3 (fill - c - lmax) and 3 (fill - c + 48 - lmax) for the content
  // length c. The fill terms are registered every cycle, which holds them for the report, because
  // the fill and lmax do not change in the parse cycle before it. At a line start in the parse
  // cycle lmax changes, but that report clears the funnel. Only 3c is formed in the report.
  total_edge_t fill_three_q;  // 3 fill
  total_edge_t one_three_q;  // 3 (fill - lmax)
  total_edge_t two_three_q;  // 3 (fill + 48 - lmax)
  total_edge_t content_three;
  logic share_fits;  // s <= fill - c
  logic share_one;  // s <= fill - c - lmax
  logic share_two;  // s <= fill - c + 48 - lmax

  always_ff @(posedge clk) begin
    fill_three_q <= 3 * total_edge_t'({1'b0, fill});
    one_three_q <= 3 * (total_edge_t'({1'b0, fill}) - total_edge_t'({1'b0, lmax}));
    two_three_q  <= 3 * (total_edge_t'({1'b0, fill}) + total_edge_t'(MUX_WORD_W) -
                         total_edge_t'({1'b0, lmax}));
  end

  assign content_three = 3 * total_edge_t'({1'b0, consume_len});
  assign share_fits = stuff_share_within(
      total_high, total_low, 16'(fill_three_q - content_three), SUBSTREAM == 0
  );
  assign share_one = stuff_share_within(
      total_high, total_low, 16'(one_three_q - content_three), SUBSTREAM == 0
  );
  assign share_two = stuff_share_within(
      total_high, total_low, 16'(two_three_q - content_three), SUBSTREAM == 0
  );

  always_comb begin
    if (!share_fits || share_one) begin
      need_consume = 2'd0;
    end else if (!share_two) begin
      need_consume = 2'd2;
    end else begin
      need_consume = 2'd1;
    end
  end

  // A refill leaves at least lmax bits, so it asks for nothing. The stuffing after a load
  // without a content drop is zero, because that load is the report of a group in error. In
  // other cycles the share of the last report waits for the next refill.
  assign consume_fill = fill - FILL_W'(consume_len);
  assign need_clear   = (lmax > ELEM_LEN_W'(MUX_WORD_W)) ? 2'd2 : 2'd1;
  assign stuff_hold   = stuff_load ? '0 : stuff_len;

  // The share itself is at hand here, so it is compared directly.
  always_comb begin
    logic [FILL_W-1:0] rest_hold;
    rest_hold = fill - FILL_W'(stuff_hold);
    if ((FILL_W'(stuff_hold) > fill) || (rest_hold >= FILL_W'(lmax))) begin
      need_hold = 2'd0;
    end else if (rest_hold + FILL_W'(MUX_WORD_W) >= FILL_W'(lmax)) begin
      need_hold = 2'd1;
    end else begin
      need_hold = 2'd2;
    end
  end

  always_comb begin
    if (clear) begin
      need_next = need_clear;
    end else if (consume_en) begin
      need_next = need_consume;
    end else if (refill_en) begin
      need_next = 2'd0;
    end else begin
      need_next = need_hold;
    end
  end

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
      word_need <= need_next;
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
