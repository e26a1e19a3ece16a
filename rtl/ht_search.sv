module ht_search
  import ht_pkg::*;
#(
    parameter bit ADAPTIVE_EN = ht_pkg::ADAPTIVE_EN_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    // job handoff
    output logic                   o_job_req,
    input  logic                   i_cand_valid,
    input  logic      [CAND_W-1:0] i_cand_idx,
    input  cand_word_t             i_cand_word,
    input  logic                   i_job_start,
    input  job_hdr_t               i_job_hdr,
    output logic                   o_cache_job_start,

    // candidate loads, to the cache or straight to the fetch port
    output logic                     o_load_valid,
    input  logic                     i_load_ready,
    output logic [   AXI_ADDR_W-1:0] o_load_base,
    output logic [        CCE_W-1:0] o_load_cce,
    output logic [FETCH_COUNT_W-1:0] o_load_count,

    // rate recovery
    output logic  o_rc_valid,
    input  logic  i_rc_ready,
    output code_t o_rc_code,
    output logic  o_rc_bank,
    input  logic  i_rc_done_valid,
    output logic  o_rc_done_ready,
    input  logic  i_rc_done_error,

    // table build
    output logic  o_build_valid,
    input  logic  i_build_ready,
    output code_t o_build_code,
    output logic  o_build_bank,
    input  logic  i_build_done_valid,
    output logic  o_build_done_ready,

    // decoding passes
    output logic         o_pass_valid,
    input  logic         i_pass_ready,
    output pass_cfg_t    o_pass_cfg,
    input  logic         i_result_valid,
    output logic         o_result_ready,
    input  pass_result_t i_result,

    // records in job order
    output logic       o_rec_valid,
    input  logic       i_rec_ready,
    output record_t    o_rec,
    output logic       o_rec_last,
    output job_stats_t o_rec_stats,

    // clock enables, one cycle ahead of use
    output logic [LIST-1:0] o_lane_gate_en,
    output logic [     3:0] o_pe_gate_en,
    output logic [     1:0] o_llr_bank_gate_en,
    output logic [     1:0] o_tab_bank_gate_en
);

endmodule
