// the result payload is read only with o_res_valid, as ht_search_ret does, so it is compared only then
module ht_search_seq_view
  import ht_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_cand_valid,
    output logic                             o_cand_ready,
    input  logic                             i_cand_tag,
    input  logic                             i_cand_first,
    input  logic         [       CAND_W-1:0] i_cand_idx,
    input  logic                             i_cand_error,
    input  code_t                            i_cand_code,
    input  logic         [              2:0] i_cand_level_idx,
    input  logic         [      LEVEL_W-1:0] i_cand_level,
    input  logic         [        CCE_W-1:0] i_cand_cce,
    input  logic         [        CCE_W-1:0] i_cand_last_cce,
    input  job_hdr_t     [              1:0] i_hdr,
    output logic                             o_cache_job_start,
    output logic                             o_load_valid,
    input  logic                             i_load_ready,
    output logic         [   AXI_ADDR_W-1:0] o_load_base,
    output logic         [        CCE_W-1:0] o_load_cce,
    output logic         [FETCH_COUNT_W-1:0] o_load_count,
    output logic                             o_rc_valid,
    input  logic                             i_rc_ready,
    output code_t                            o_rc_code,
    output logic                             o_rc_bank,
    input  logic                             i_rc_done_valid,
    output logic                             o_rc_done_ready,
    input  logic                             i_rc_done_error,
    input  logic         [         MU_W-1:0] i_rc_done_mu,
    output logic                             o_build_valid,
    input  logic                             i_build_ready,
    output code_t                            o_build_code,
    output logic                             o_build_bank,
    input  logic                             i_build_done_valid,
    output logic                             o_build_done_ready,
    output logic                             o_pass_valid,
    input  logic                             i_pass_ready,
    output pass_cfg_t                        o_pass_cfg,
    input  logic                             i_result_valid,
    output logic                             o_result_ready,
    input  pass_result_t                     i_result,
    output logic                             o_res_valid,
    output logic                             o_res_tag,
    output record_t                          o_res_rec,
    output logic         [          A_W-1:0] o_res_a,
    output logic         [        CCE_W-1:0] o_res_cce,
    output logic         [        CCE_W-1:0] o_res_last_cce,
    output logic         [              1:0] o_res_passes,
    output logic                             o_res_rerun,
    output logic         [              1:0] o_res_aborts,
    output logic         [            K_W:0] o_res_depth,
    input  logic                             i_ret_open,
    input  logic                             i_ret_tag,
    output logic         [         LIST-1:0] o_lane_gate_en,
    output logic         [              3:0] o_pe_gate_en,
    output logic         [              1:0] o_llr_bank_gate_en,
    output logic         [              1:0] o_tab_bank_gate_en
);

  logic                o_res_tag_raw;
  record_t             o_res_rec_raw;
  logic    [  A_W-1:0] o_res_a_raw;
  logic    [CCE_W-1:0] o_res_cce_raw;
  logic    [CCE_W-1:0] o_res_last_cce_raw;
  logic    [      1:0] o_res_passes_raw;
  logic                o_res_rerun_raw;
  logic    [      1:0] o_res_aborts_raw;
  logic    [    K_W:0] o_res_depth_raw;

  ht_search_seq u_seq (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cand_valid(i_cand_valid),
      .o_cand_ready(o_cand_ready),
      .i_cand_tag(i_cand_tag),
      .i_cand_first(i_cand_first),
      .i_cand_idx(i_cand_idx),
      .i_cand_error(i_cand_error),
      .i_cand_code(i_cand_code),
      .i_cand_level_idx(i_cand_level_idx),
      .i_cand_level(i_cand_level),
      .i_cand_cce(i_cand_cce),
      .i_cand_last_cce(i_cand_last_cce),
      .i_hdr(i_hdr),
      .o_cache_job_start(o_cache_job_start),
      .o_load_valid(o_load_valid),
      .i_load_ready(i_load_ready),
      .o_load_base(o_load_base),
      .o_load_cce(o_load_cce),
      .o_load_count(o_load_count),
      .o_rc_valid(o_rc_valid),
      .i_rc_ready(i_rc_ready),
      .o_rc_code(o_rc_code),
      .o_rc_bank(o_rc_bank),
      .i_rc_done_valid(i_rc_done_valid),
      .o_rc_done_ready(o_rc_done_ready),
      .i_rc_done_error(i_rc_done_error),
      .i_rc_done_mu(i_rc_done_mu),
      .o_build_valid(o_build_valid),
      .i_build_ready(i_build_ready),
      .o_build_code(o_build_code),
      .o_build_bank(o_build_bank),
      .i_build_done_valid(i_build_done_valid),
      .o_build_done_ready(o_build_done_ready),
      .o_pass_valid(o_pass_valid),
      .i_pass_ready(i_pass_ready),
      .o_pass_cfg(o_pass_cfg),
      .i_result_valid(i_result_valid),
      .o_result_ready(o_result_ready),
      .i_result(i_result),
      .o_res_valid(o_res_valid),
      .o_res_tag(o_res_tag_raw),
      .o_res_rec(o_res_rec_raw),
      .o_res_a(o_res_a_raw),
      .o_res_cce(o_res_cce_raw),
      .o_res_last_cce(o_res_last_cce_raw),
      .o_res_passes(o_res_passes_raw),
      .o_res_rerun(o_res_rerun_raw),
      .o_res_aborts(o_res_aborts_raw),
      .o_res_depth(o_res_depth_raw),
      .i_ret_open(i_ret_open),
      .i_ret_tag(i_ret_tag),
      .o_lane_gate_en(o_lane_gate_en),
      .o_pe_gate_en(o_pe_gate_en),
      .o_llr_bank_gate_en(o_llr_bank_gate_en),
      .o_tab_bank_gate_en(o_tab_bank_gate_en)
  );

  assign o_res_tag = o_res_valid ? o_res_tag_raw : '0;
  assign o_res_rec = o_res_valid ? o_res_rec_raw : '0;
  assign o_res_a = o_res_valid ? o_res_a_raw : '0;
  assign o_res_cce = o_res_valid ? o_res_cce_raw : '0;
  assign o_res_last_cce = o_res_valid ? o_res_last_cce_raw : '0;
  assign o_res_passes = o_res_valid ? o_res_passes_raw : '0;
  assign o_res_rerun = o_res_valid ? o_res_rerun_raw : '0;
  assign o_res_aborts = o_res_valid ? o_res_aborts_raw : '0;
  assign o_res_depth = o_res_valid ? o_res_depth_raw : '0;

endmodule
