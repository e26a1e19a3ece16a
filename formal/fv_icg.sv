// clock-gate cell for the proofs, a latch on the low phase as in the simulation model
module OPENROAD_CLKGATE (
    input  logic CK,
    input  logic E,
    output logic GCK
);

  logic en_latch;

  always_latch begin
    if (!CK) en_latch = E;
  end

  assign GCK = CK & en_latch;

endmodule
