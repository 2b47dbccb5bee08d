// Simulation model of the ASAP7 single-port macro fakeram7_256x256.
module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  localparam int unsigned DEPTH = 256;

  logic [255:0] mem[DEPTH];

  // An unknown control or address under ce_in makes the whole array unknown, so that misuse is
  // seen in simulation. rd_out changes only after a read.
  always_ff @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      for (int unsigned word = 0; word < DEPTH; word++) begin
        mem[word] <= 'x;
      end
      rd_out <= 'x;
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
