module ht_crcsel
  import ht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // pass start
    input logic                               i_start,
    input logic [       A_W-1:0]              i_a,
    input logic [           2:0]              i_rnti_count,
    input logic [  RNTI_MAX-1:0][RNTI_W-1:0]  i_rnti,
    input logic [     CRC_W-1:0]              i_crc_init,

    // selection from the sorter
    input logic                           i_sel_valid,
    input logic                           i_sel_fork,
    input logic [LIST-1:0][   LIST_W-1:0] i_sel_parent,
    input logic [LIST-1:0]                i_sel_bit,
    input logic [LIST-1:0]                i_sel_live,
    input logic [  ROLE_W-1:0]            i_sel_role,
    input logic [LIST-1:0][     PM_W-1:0] i_pm,

    // information bits of a node, up to 16 a cycle
    input logic                               i_bits_valid,
    input logic [                4:0]         i_bits_count,
    input logic [               15:0][ROLE_W-1:0] i_bits_roles,
    input logic [           LIST-1:0][    15:0] i_bits,

    input logic i_end,

    // update done, survivors after the crc check
    output logic                           o_upd_valid,
    output logic [LIST-1:0][   LIST_W-1:0] o_upd_parent,
    output logic [LIST-1:0]                o_upd_bit,
    output logic [LIST-1:0]                o_live,
    output logic                           o_abort,
    output logic [     K_W-1:0]            o_depth,

    // final selection
    output logic              o_final_valid,
    output logic              o_final_found,
    output logic [LIST_W-1:0] o_final_lane,
    output logic [       1:0] o_final_rnti_idx,
    output logic [  PM_W-1:0] o_final_metric
);

endmodule
