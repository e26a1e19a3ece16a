// ht_frozen with the codes of the specification only, E = 108 L for L of 1 to 16 with the N that
// goes with it, repetition from E = N on and either puncturing or shortening below
module ht_frozen_codes
  import ht_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic        [             2:0]             i_level,
    input  logic                                       i_shorten,
    input  logic        [         A_W-1:0]             i_a,
    input  logic        [         K_W-1:0]             i_k,
    input  logic        [FRZ_ROW_BITS-1:0][LEAF_W-1:0] i_pos,
    input  logic                                       i_build_valid,
    output logic                                       o_build_ready,
    input  logic                                       i_build_bank,
    output logic                                       o_done_valid,
    input  logic                                       i_done_ready,
    input  logic                                       i_rd_bank,
    input  logic        [   FRZ_ROW_W-1:0]             i_frz_row,
    output logic        [FRZ_ROW_BITS-1:0]             o_frz_bits,
    input  logic        [      ROLE_W-1:0]             i_role_idx,
    output logic        [            15:0][ROLE_W-1:0] o_roles,
    input  logic        [      NODE_W-1:0]             i_node_idx,
    output node_class_e                                o_node_class,
    output logic        [       CRC_W-1:0]             o_crc_init,
    input  logic        [             1:0]             i_bank_gate_en
);

  code_t code;

  always_comb begin
    code.a = i_a;
    code.k = i_k;
    unique case (i_level)
      3'd0: begin
        code.e = E_W'(108);
        code.n_log = N_LOG_W'(7);
      end
      3'd1: begin
        code.e = E_W'(216);
        code.n_log = N_LOG_W'(8);
      end
      3'd2: begin
        code.e = E_W'(432);
        code.n_log = N_LOG_W'(9);
      end
      3'd3: begin
        code.e = E_W'(864);
        code.n_log = N_LOG_W'(9);
      end
      default: begin
        code.e = E_W'(1728);
        code.n_log = N_LOG_W'(9);
      end
    endcase
    if (code.e >= (E_W'(1) << code.n_log)) code.mode = RM_REPEAT;
    else if (i_shorten) code.mode = RM_SHORTEN;
    else code.mode = RM_PUNCTURE;
  end

  ht_frozen u_frozen (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_build_valid(i_build_valid),
      .o_build_ready(o_build_ready),
      .i_build_code(code),
      .i_build_bank(i_build_bank),
      .o_done_valid(o_done_valid),
      .i_done_ready(i_done_ready),
      .i_rd_bank(i_rd_bank),
      .i_frz_row(i_frz_row),
      .o_frz_bits(o_frz_bits),
      .i_role_idx(i_role_idx),
      .o_roles(o_roles),
      .i_node_idx(i_node_idx),
      .o_node_class(o_node_class),
      .o_crc_init(o_crc_init),
      .i_bank_gate_en(i_bank_gate_en)
  );

endmodule
