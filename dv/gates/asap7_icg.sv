// the integrated clock gate of the asap7 library, which its Liberty file leaves without a
// function, so the flattened netlist keeps it as a cell
module ICGx1_ASAP7_75t_R (
    input  CLK,
    input  ENA,
    input  SE,
    output GCLK
);

  logic enable;

  always_latch begin
    if (!CLK) enable = ENA | SE;
  end

  assign GCLK = CLK & enable;

endmodule
