module ht_sclpe
  import ht_pkg::*;
  import ht_scl_pkg::*;
(
    input  logic                 i_clk,
    input  step_op_e             i_op,
    input  logic                 i_sum,
    input  logic     [LLR_W-1:0] i_a,
    input  logic     [LLR_W-1:0] i_b,
    output logic     [LLR_W-1:0] o_llr
);

  // sign and magnitude, bit 7 set when negative, magnitude at most 127
  localparam int MAG_W = LLR_W - 1;

  logic sign_a;
  logic sign_b;
  logic [MAG_W-1:0] mag_a;
  logic [MAG_W-1:0] mag_b;
  logic [MAG_W:0] b_minus_a;
  logic [MAG_W-1:0] a_minus_b;
  logic [MAG_W:0] sum;
  logic b_below_a;
  logic [MAG_W-1:0] sum_sat;
  logic [LLR_W-1:0] f_llr;
  logic [LLR_W-1:0] g_llr;

  // g flips the sign of a when the partial sum is set
  assign sign_a = i_a[LLR_W-1] ^ ((i_op == OP_G) & i_sum);
  assign sign_b = i_b[LLR_W-1];
  assign mag_a = i_a[MAG_W-1:0];
  assign mag_b = i_b[MAG_W-1:0];

  assign b_minus_a = {1'b0, mag_b} - {1'b0, mag_a};
  assign a_minus_b = mag_a - mag_b;
  assign sum = {1'b0, mag_a} + {1'b0, mag_b};
  assign b_below_a = b_minus_a[MAG_W];
  assign sum_sat = sum[MAG_W] ? '1 : sum[MAG_W-1:0];

  assign f_llr = {sign_a ^ sign_b, b_below_a ? mag_b : mag_a};
  assign g_llr = (sign_a == sign_b) ? {sign_b, sum_sat}
      : b_below_a ? {sign_a, a_minus_b} : {sign_b, b_minus_a[MAG_W-1:0]};
  assign o_llr = (i_op == OP_F) ? f_llr : g_llr;

`ifndef SYNTHESIS
  // f and g checked in two's complement, where -0 and +0 are the same value
  // the clock only samples the assertions, the module itself is combinational
  int value_a;
  int value_b;
  int value_out;
  int f_expect;
  int g_expect;

  assign value_a   = sign_a ? -int'(mag_a) : int'(mag_a);
  assign value_b   = sign_b ? -int'(mag_b) : int'(mag_b);
  assign value_out = o_llr[LLR_W-1] ? -int'(o_llr[MAG_W-1:0]) : int'(o_llr[MAG_W-1:0]);

  always_comb begin
    f_expect = (mag_a < mag_b) ? int'(mag_a) : int'(mag_b);
    if (sign_a != sign_b) f_expect = -f_expect;
    g_expect = value_a + value_b;
    if (g_expect > LLR_MAX) g_expect = LLR_MAX;
    if (g_expect < -LLR_MAX) g_expect = -LLR_MAX;
  end

  assert property (@(posedge i_clk) i_op == OP_F |-> value_out == f_expect);
  assert property (@(posedge i_clk) i_op == OP_G |-> value_out == g_expect);
`endif

endmodule
