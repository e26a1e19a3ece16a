module ht_frozen
  import ht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // table build, skipped when the bank already holds the same (K, E)
    input  logic  i_build_valid,
    output logic  o_build_ready,
    input  code_t i_build_code,
    input  logic  i_build_bank,
    output logic  o_done_valid,
    input  logic  i_done_ready,

    // decoder read ports, data one cycle after the request
    input  logic                                  i_rd_bank,
    input  logic [FRZ_ROW_W-1:0]                  i_frz_row,
    output logic [FRZ_ROW_BITS-1:0]               o_frz_bits,
    input  logic [   ROLE_W-1:0]                  i_role_idx,
    output logic [          15:0][    ROLE_W-1:0] o_roles,
    input  logic [   NODE_W-1:0]                  i_node_idx,
    output node_class_e                           o_node_class,
    output logic [    CRC_W-1:0]                  o_crc_init,

    input logic [1:0] i_bank_gate_en
);

endmodule
