package ht_tb_gates_pkg;

  // flops of the full design in make synth, 72,913 of them behind the gates
  localparam longint SYNTH_FLOPS = 83_934;

  // sums over every clock gate
  longint gated_flops;
  int gates;
  int gates_unsized;

  // flops clocked through enabled gates, summed over all clock edges since time zero
  longint enabled_sum;
  longint enabled_at[longint];

  function automatic void sample (longint cycle);
    enabled_at[cycle] = enabled_sum;
  endfunction

endpackage

module ht_tb_gates #(
    parameter int FLOPS = 0
) (
    input logic i_clk,
    input logic i_en
);

  initial begin
    ht_tb_gates_pkg::gated_flops += longint'(FLOPS);
    ht_tb_gates_pkg::gates++;
    if (FLOPS == 0) ht_tb_gates_pkg::gates_unsized++;
  end

  // the enable ahead of the edge is the one the gate latched for it
  always @(posedge i_clk) begin
    if (i_en === 1'b1) ht_tb_gates_pkg::enabled_sum += longint'(FLOPS);
  end

endmodule

bind ht_clkgate ht_tb_gates #(
    .FLOPS(FLOPS)
) u_tb_gates (
    .i_clk(i_clk),
    .i_en (i_en)
);
