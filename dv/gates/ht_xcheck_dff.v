// word-level flop of the x-check netlist
module ht_xcheck_dff #(
    parameter WIDTH = 1,
    parameter CLK_POLARITY = 1
) (
    input                  CLK,
    input      [WIDTH-1:0] D,
    output reg [WIDTH-1:0] Q
);

  generate
    if (CLK_POLARITY) begin : g_rise
      always @(posedge CLK) Q <= D;
    end else begin : g_fall
      always @(negedge CLK) Q <= D;
    end
  endgenerate

endmodule
