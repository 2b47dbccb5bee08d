// Assertions of the substream coder.
module hsr_enc_ssenc_chk
  import hsr_pkg::*;
#(
    parameter int unsigned SUBSTREAM = 0,
    parameter int unsigned ELEM_W    = 80
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        grp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input hsr_group_t                  grp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        valid_s1,
    input logic       [ELEM_LEN_W-1:0] content_len,
    input logic       [ELEM_LEN_W-1:0] len_s1,
    input logic                        elem_valid,
    input logic       [    ELEM_W-1:0] elem_bits,
    input logic       [ELEM_LEN_W-1:0] elem_len
);

  logic [STUFF_W-1:0] stuff_s1;
  logic [ ELEM_W-1:0] below_element;

  always_ff @(posedge clk) begin
    if (grp_valid) stuff_s1 <= grp.stuff[SUBSTREAM];
  end

  assign below_element = {ELEM_W{1'b1}} >> elem_len;

  // GROUP RECORD
  one_group_per_three_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) grp_valid |=> !grp_valid [* 2]);

  length_is_content_and_stuffing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid_s1 |-> (32'(content_len) + 32'(stuff_s1)) == 32'(len_s1));

  bp_offset_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (grp_valid && grp.mode == MODE_BP) |-> (grp.bp_offset >= 1) && (grp.bp_offset <= 9));

  coarse_values_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (grp_valid && grp.mode == MODE_COARSE)
                   |-> (grp.residual[SUBSTREAM][0][1:0] != 2'b10)
                       && (grp.residual[SUBSTREAM][1][1:0] != 2'b10)
                       && (grp.residual[SUBSTREAM][2][1:0] != 2'b10));

  // ELEMENT
  element_length_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
                   elem_valid |-> (elem_len != 0) && (32'(elem_len) <= ELEM_W));

  nothing_past_element :
  assert property (@(posedge clk) disable iff (!rst_n)
                   elem_valid |-> (elem_bits & below_element) == '0);

endmodule

bind hsr_enc_ssenc hsr_enc_ssenc_chk #(
    .SUBSTREAM(SUBSTREAM),
    .ELEM_W   (ELEM_W)
) u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .grp_valid  (grp_valid),
    .grp        (grp),
    .valid_s1   (valid_s1),
    .content_len(content_len),
    .len_s1     (len_s1),
    .elem_valid (elem_valid),
    .elem_bits  (elem_bits),
    .elem_len   (elem_len)
);
