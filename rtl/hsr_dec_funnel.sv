// Funnel shifter of one substream: holds the next bits of the substream, first bit at the top.
module hsr_dec_funnel
  import hsr_pkg::*;
#(
    parameter int unsigned FUNNEL_W = 128,
    parameter int unsigned FILL_W   = 8,
    parameter bit          FIRST    = 1'b0  // substream 0, whose share is u - 2 floor(u / 3)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  clear,        // line start
    input  logic [ELEM_LEN_W-1:0]                 lmax,
    // drop the content of the parsed element
    input  logic                                  consume_en,
    input  logic [ELEM_LEN_W-1:0]                 consume_len,
    // stuffing of the group in its report, all three shares as one total u
    input  logic                                  stuff_load,   // report of the group
    input  logic                                  stuff_none,   // the group has no stuffing
    input  logic [   STUFF_W-1:0]                 stuff_total,
    // drop the stuffing share, then request words up to Lmax
    input  logic                                  refill_en,
    input  logic [   STUFF_W-1:0]                 stuff_len,
    input  logic [           1:0][MUX_WORD_W-1:0] words,        // words[0] first
    output logic [           1:0]                 word_need,
    output logic [    FILL_W-1:0]                 rest,         // fill - stuff_len
    output logic [  FUNNEL_W-1:0]                 head,
    output logic [    FILL_W-1:0]                 fill
);

  localparam int unsigned EDGE_W = FILL_W + 4;  // signed, three times a fill and a margin
  localparam int unsigned TOTAL_W = STUFF_W + 1;

  logic        [FUNNEL_W-1:0] appended;
  logic        [FUNNEL_W-1:0] refill_head;
  logic        [  FILL_W-1:0] refill_fill;
  logic        [  FILL_W-1:0] fill_next;
  logic        [         1:0] word_need_next;
  logic        [         1:0] need_held;  // request with the registered share
  logic        [         1:0] need_total;  // request with the share of the total
  logic        [         1:0] need_none;  // request without stuffing
  logic signed [  FILL_W+1:0] need_one_edge;  // fill_next - lmax
  logic signed [  FILL_W+1:0] need_two_edge;  // fill_next + 48 - lmax
  logic        [         2:0] total_above;  // share of u above each edge
  logic        [         1:0] total_mod;  // u mod 3

  // REQUEST MODEL
  // The words that the fill after the stuffing asks for are registered with every change of fill
  // or stuffing, so that the refill starts at flops. rest < lmax can only hold without a wrap
  // (a wrapped rest is at least 193, above any lmax), which gives s <= fill and s > fill - lmax,
  // and the second word needs s > fill + 48 - lmax as well.
  always_comb begin
    if (clear) begin
      fill_next = '0;
    end else if (consume_en) begin
      fill_next = fill - FILL_W'(consume_len);
    end else if (refill_en) begin
      fill_next = refill_fill;
    end else begin
      fill_next = fill;
    end
    need_one_edge = signed'({2'b0, fill_next}) - signed'((FILL_W + 2)'(lmax));
    need_two_edge = need_one_edge + signed'((FILL_W + 2)'(MUX_WORD_W));
    need_none = 2'd0;
    if (need_one_edge < 0) begin
      need_none = (need_two_edge < 0) ? 2'd2 : 2'd1;
    end
    need_held = 2'd0;
    if ((FILL_W'(stuff_len) <= fill_next) &&
        (signed'((FILL_W + 2)'(stuff_len)) > need_one_edge)) begin
      need_held = 2'd1;
      if (signed'((FILL_W + 2)'(stuff_len)) > need_two_edge) begin
        need_held = 2'd2;
      end
    end
  end

  // The total u arrives last from the rate model. Rather than split it first, each edge E is
  // turned into a bound on u: a share floor(u / 3) exceeds E when u >= 3E + 3, and the share
  // u - 2 floor(u / 3) of substream 0 when u >= 3E + 3 - 2 (u mod 3). The bounds come from the
  // fill and the content length alone, clamped to 0 .. 64, so u meets only compares and a
  // select by its residue, which is formed beside them.
  function automatic logic [TOTAL_W-1:0] total_bound(input logic signed [EDGE_W-1:0] edge_value,
                                                     input logic [1:0] residue);
    logic signed [EDGE_W-1:0] raw;
    raw = 3 * edge_value + signed'(EDGE_W'(3)) - signed'(EDGE_W'(FIRST ? 2 * residue : 0));
    if (raw < 0) begin
      return '0;
    end else if (raw > signed'(EDGE_W'(2 ** STUFF_W))) begin
      return TOTAL_W'(2 ** STUFF_W);
    end else begin
      return TOTAL_W'(raw);
    end
  endfunction

  assign total_mod = 2'(stuff_total % 3);

  always_comb begin
    logic signed [EDGE_W-1:0] edge_fill;
    logic signed [EDGE_W-1:0] edge_one;
    logic signed [EDGE_W-1:0] edge_two;
    logic [2:0][2:0] above_by_residue;  // [residue][edge]
    edge_fill = signed'(EDGE_W'(fill_next));
    edge_one  = EDGE_W'(need_one_edge);
    edge_two  = EDGE_W'(need_two_edge);
    for (int residue = 0; residue < 3; residue++) begin
      above_by_residue[residue][0] = TOTAL_W'(stuff_total) >= total_bound(edge_fill, 2'(residue));
      above_by_residue[residue][1] = TOTAL_W'(stuff_total) >= total_bound(edge_one, 2'(residue));
      above_by_residue[residue][2] = TOTAL_W'(stuff_total) >= total_bound(edge_two, 2'(residue));
    end
    case (FIRST ? total_mod : 2'd0)
      2'd1:    total_above = above_by_residue[1];
      2'd2:    total_above = above_by_residue[2];
      default: total_above = above_by_residue[0];
    endcase
    need_total = 2'd0;
    if (!total_above[0] && total_above[1]) begin
      need_total = total_above[2] ? 2'd2 : 2'd1;
    end
  end

  // The line start empties the funnel and drops any share of the last line's final group.
  always_comb begin
    if (clear) begin
      word_need_next = (lmax > ELEM_LEN_W'(MUX_WORD_W)) ? 2'd2 : 2'd1;
    end else if (stuff_load) begin
      word_need_next = stuff_none ? need_none : need_total;
    end else begin
      word_need_next = need_held;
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
