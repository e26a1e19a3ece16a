// clock gate of the generic netlist, with the enable latch of the ICG cell
module OPENROAD_CLKGATE (
    input  CK,
    input  E,
    output GCK
);

  reg enable;

  always @(CK or E) begin
    if (!CK) enable = E;
  end

  assign GCK = CK & enable;

  // Flops behind an unknown enable still see a rising edge and take their input, which hides the
  // x they should get, so the x-check bench counts every such edge once reset has been sampled.
  always @(posedge CK) begin
    if (ht_top_xcheck_tb.checking && enable !== 1'b0 && enable !== 1'b1) begin
      ht_top_xcheck_tb.unknown_enables = ht_top_xcheck_tb.unknown_enables + 1;
      if (ht_top_xcheck_tb.unknown_enables <= 20)
        $display("cycle %0d: enable of %m is unknown", ht_top_xcheck_tb.cycle);
    end
  end

endmodule
