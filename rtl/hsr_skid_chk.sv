// Assertions of hsr_skid.
module hsr_skid_chk #(
    parameter int unsigned WIDTH   = 8,
    parameter bit          OUT_REG = 1'b0
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic             hold_valid_q
);

  // BEAT COUNT
  // Beats in the buffer, from the accepted and delivered handshakes.
  logic [1:0] held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held <= '0;
    else held <= held + 2'(in_valid && in_ready) - 2'(out_valid && out_ready);
  end

  assert property (@(posedge clk) disable iff (!rst_n) !(in_ready && hold_valid_q))
  else $error("hsr_skid: ready with the skid register full");

  assert property (@(posedge clk) disable iff (!rst_n) (OUT_REG ? 2'd2 : 2'd1) >= held)
  else $error("hsr_skid: %0d beats held", held);

  assert property (@(posedge clk) disable iff (!rst_n) (held != '0) |-> out_valid)
  else $error("hsr_skid: a held beat is not offered");

  // DOWNSTREAM HOLD
  // A beat that was offered and not taken stays offered, unchanged.
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("hsr_skid: offered beat withdrawn or changed");

  // ORDER
  // An accepted beat that finds the buffer empty is the next one offered.
  if (!OUT_REG) begin : g_pass
    assert property (@(posedge clk) disable iff (!rst_n)
        !hold_valid_q && in_valid && in_ready |-> out_valid && (out_data == in_data))
    else $error("hsr_skid: accepted beat not passed on");
  end else begin : g_out_reg
    assert property (@(posedge clk) disable iff (!rst_n)
        !out_valid && in_valid && in_ready |=> out_valid && (out_data == $past(
        in_data
    )))
    else $error("hsr_skid: accepted beat not in the output register");
  end

endmodule

bind hsr_skid hsr_skid_chk #(
    .WIDTH  (WIDTH),
    .OUT_REG(OUT_REG)
) u_skid_chk (.*);
