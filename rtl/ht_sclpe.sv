module ht_sclpe
  import ht_pkg::*;
  import ht_scl_pkg::*;
(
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

endmodule
