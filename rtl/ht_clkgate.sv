module ht_clkgate #(
    // flops behind the gate, read by the testbench to count enabled flops
    parameter int FLOPS = 0
) (
    input  logic i_clk,
    input  logic i_en,
    output logic o_gclk
);

`ifdef SYNTHESIS
  OPENROAD_CLKGATE u_icg (
      .CK (i_clk),
      .E  (i_en),
      .GCK(o_gclk)
  );
`else
  logic en_latch;

  // transparent while the clock is low, so the enable is stable during the high phase
  always_latch begin
    if (!i_clk) en_latch = i_en;
  end

  assign o_gclk = i_clk & en_latch;
`endif

endmodule
