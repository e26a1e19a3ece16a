module ht_sclcore
  import ht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // pass and its result
    input  logic         i_pass_valid,
    output logic         o_pass_ready,
    input  pass_cfg_t    i_pass_cfg,
    output logic         o_result_valid,
    input  logic         i_result_ready,
    output pass_result_t o_result,

    // channel bank
    output logic                                        o_ch_rd_en,
    output logic                                        o_ch_rd_bank,
    output logic [          1:0][       BANK_ROW_W-1:0] o_ch_rd_row,
    input  logic [          1:0][BANK_ROW_LLRS-1:0][LLR_W-1:0] i_ch_rd_data,

    // code tables
    output logic                                  o_tab_bank,
    output logic [FRZ_ROW_W-1:0]                  o_frz_row,
    input  logic [FRZ_ROW_BITS-1:0]               i_frz_bits,
    output logic [   ROLE_W-1:0]                  o_role_idx,
    input  logic [          15:0][    ROLE_W-1:0] i_roles,
    output logic [   NODE_W-1:0]                  o_node_idx,
    input  node_class_e                           i_node_class,
    input  logic [    CRC_W-1:0]                  i_crc_init,

    // sorter
    output logic                             o_sort_start,
    output logic                             o_sort_list8,
    output logic                             o_upd_valid,
    output logic                             o_upd_fork,
    output logic [LIST-1:0][       PM_W-1:0] o_upd_pen0,
    output logic [LIST-1:0][       PM_W-1:0] o_upd_pen1,
    output logic [  ROLE_W-1:0]              o_upd_role,
    input  logic [LIST-1:0][       PM_W-1:0] i_pm,

    // crc and selection
    output logic                                  o_crc_start,
    output logic [       A_W-1:0]                 o_crc_a,
    output logic [           2:0]                 o_crc_rnti_count,
    output logic [  RNTI_MAX-1:0][    RNTI_W-1:0] o_crc_rnti,
    output logic [     CRC_W-1:0]                 o_crc_init,
    output logic                                  o_bits_valid,
    output logic [           4:0]                 o_bits_count,
    output logic [          15:0][    ROLE_W-1:0] o_bits_roles,
    output logic [      LIST-1:0][          15:0] o_bits,
    output logic                                  o_end,
    input  logic                                  i_upd_valid,
    input  logic [      LIST-1:0][    LIST_W-1:0] i_upd_parent,
    input  logic [      LIST-1:0]                 i_upd_bit,
    input  logic [      LIST-1:0]                 i_live,
    input  logic                                  i_abort,
    input  logic [       K_W-1:0]                 i_depth,
    input  logic                                  i_final_valid,
    input  logic                                  i_final_found,
    input  logic [    LIST_W-1:0]                 i_final_lane,
    input  logic [           1:0]                 i_final_rnti_idx,
    input  logic [      PM_W-1:0]                 i_final_metric,

    // clock enables
    input logic [LIST-1:0] i_lane_gate_en,
    input logic [     3:0] i_pe_gate_en
);

endmodule
