module ht_pmsort
  import ht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_start,
    input logic i_list8,

    // metric update or fork
    input logic                             i_upd_valid,
    input logic                             i_upd_fork,
    input logic [LIST-1:0][       PM_W-1:0] i_upd_pen0,
    input logic [LIST-1:0][       PM_W-1:0] i_upd_pen1,
    input logic [  ROLE_W-1:0]              i_upd_role,
    input logic [    LIST-1:0]              i_live,

    // selection, survivor r on lane r
    output logic                             o_sel_valid,
    output logic                             o_sel_fork,
    output logic [LIST-1:0][     LIST_W-1:0] o_sel_parent,
    output logic [LIST-1:0]                  o_sel_bit,
    output logic [LIST-1:0]                  o_sel_live,
    output logic [  ROLE_W-1:0]              o_sel_role,
    output logic [LIST-1:0][       PM_W-1:0] o_pm
);

endmodule
