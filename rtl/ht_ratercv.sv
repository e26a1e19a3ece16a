module ht_ratercv
  import ht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // candidate start
    input  logic  i_start_valid,
    output logic  o_start_ready,
    input  code_t i_start_code,
    input  logic  i_start_bank,

    // chunks of the candidate, 7 per cce
    input  logic               i_llr_valid,
    output logic               o_llr_ready,
    input  logic [CHUNK_W-1:0] i_llr_data,
    input  logic               i_llr_error,

    // bank written
    output logic o_done_valid,
    input  logic i_done_ready,
    output logic o_done_error,

    // decoder read port, data one cycle after the request
    input  logic                                        i_rd_en,
    input  logic                                        i_rd_bank,
    input  logic [          1:0][       BANK_ROW_W-1:0] i_rd_row,
    output logic [          1:0][BANK_ROW_LLRS-1:0][LLR_W-1:0] o_rd_data,

    input logic [1:0] i_bank_gate_en
);

endmodule
