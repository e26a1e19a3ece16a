// clock gate of the proofs: a plain clock, since the proofs run on one clock and every gated
// group in their scope also carries its enable as a write enable or is a cut point
module ht_clkgate #(
    parameter int FLOPS = 0
) (
    input  logic i_clk,
    input  logic i_en,
    output logic o_gclk
);

  logic unused_en;

  assign unused_en = i_en;
  assign o_gclk = i_clk;

endmodule
