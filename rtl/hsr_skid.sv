// Skid buffer with a registered ready, and with a registered output when OUT_REG is set.
module hsr_skid #(
    parameter int unsigned WIDTH   = 8,
    parameter bit          OUT_REG = 1'b0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             open_next,  // in_ready may be high in the next cycle
    // upstream
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    // downstream
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             ready_q;
  logic             in_take;
  logic             hold_valid_q;  // a beat waits in the skid register
  logic             hold_valid_next;
  logic [WIDTH-1:0] hold_data_q;

  assign in_ready = ready_q;
  assign in_take  = in_valid && ready_q;

  // READY
  // Ready only when the skid register is free, so every accepted beat has a place.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= open_next && !hold_valid_next;
    end
  end

  if (OUT_REG) begin : g_out_reg
    logic             main_valid_q;
    logic [WIDTH-1:0] main_data_q;
    logic             main_load;

    // OUTPUT REGISTER
    // An emptied output register reads zero, so flags in the payload are low without tvalid.
    assign main_load = !main_valid_q || out_ready;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        main_valid_q <= 1'b0;
        main_data_q  <= '0;
      end else if (main_load) begin
        main_valid_q <= hold_valid_q || in_take;
        if (hold_valid_q) main_data_q <= hold_data_q;
        else if (in_take) main_data_q <= in_data;
        else main_data_q <= '0;
      end
    end

    // SKID REGISTER
    assign hold_valid_next = main_load ? 1'b0 : (hold_valid_q || in_take);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_valid_q <= 1'b0;
        hold_data_q  <= '0;
      end else begin
        hold_valid_q <= hold_valid_next;
        if (!main_load && in_take) hold_data_q <= in_data;
      end
    end

    assign out_valid = main_valid_q;
    assign out_data  = main_data_q;
  end else begin : g_pass
    // PASS-THROUGH
    // An accepted beat goes straight on while the skid register is empty, and waits there
    // when the downstream side does not take it.
    assign hold_valid_next = hold_valid_q ? !out_ready : (in_take && !out_ready);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_valid_q <= 1'b0;
        hold_data_q  <= '0;
      end else begin
        hold_valid_q <= hold_valid_next;
        if (!hold_valid_q && in_take) hold_data_q <= in_data;
      end
    end

    assign out_valid = hold_valid_q || in_take;
    assign out_data  = hold_valid_q ? hold_data_q : in_data;
  end

endmodule
