package ht_tb_gates_pkg;

  // flops of the full design in make synth (84,308, of them 72,040 behind the gates, 80 fewer than
  // the FLOPS values of that rtl, whose two header gates still counted the unread rerun fields), and
  // the ungated flops added after that run and counted from the rtl: the 16 hard decisions sent to
  // the sorter and the 66 of the fork register of the sc path
  localparam longint SYNTH_FLOPS = 84_390;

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
