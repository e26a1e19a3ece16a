module ht_search
  import ht_pkg::*;
#(
    parameter bit ADAPTIVE_EN = ht_pkg::ADAPTIVE_EN_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    // job handoff
    output logic                    o_job_req,
    input  logic                    i_cand_valid,
    input  logic       [CAND_W-1:0] i_cand_idx,
    input  cand_word_t              i_cand_word,
    input  logic                    i_job_start,
    input  job_hdr_t                i_job_hdr,
    output logic                    o_cache_job_start,

    // candidate loads, to the cache or straight to the fetch port
    output logic                     o_load_valid,
    input  logic                     i_load_ready,
    output logic [   AXI_ADDR_W-1:0] o_load_base,
    output logic [        CCE_W-1:0] o_load_cce,
    output logic [FETCH_COUNT_W-1:0] o_load_count,

    // rate recovery
    output logic o_rc_valid,
    input logic i_rc_ready,
    output code_t o_rc_code,
    output logic o_rc_bank,
    input logic i_rc_done_valid,
    output logic o_rc_done_ready,
    input logic i_rc_done_error,
    input logic [MU_W-1:0] i_rc_done_mu,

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
    output logic [     LIST-1:0] o_lane_gate_en,
    output logic [PE_GROUPS-1:0] o_pe_gate_en,
    output logic [    BANKS-1:0] o_llr_bank_gate_en,
    output logic [    BANKS-1:0] o_tab_bank_gate_en
);

  // job tables
  job_hdr_t [JOB_TABLES-1:0] hdr;
  logic [JOB_TABLES-1:0] tab_busy;
  logic [JOB_TABLES-1:0][COUNT_W-1:0] tab_count;

  // candidates in window order
  logic cand_valid;
  logic cand_ready;
  logic cand_tag;
  logic cand_first;
  logic [CAND_W-1:0] cand_idx;
  logic cand_error;
  code_t cand_code;
  logic [LEVEL_IDX_W-1:0] cand_level_idx;
  logic [LEVEL_W-1:0] cand_level;
  logic [CCE_W-1:0] cand_cce;
  logic [CCE_W-1:0] cand_last_cce;

  // results to the reorder store
  logic res_valid;
  logic res_tag;
  record_t res_rec;
  logic [A_W-1:0] res_a;
  logic [CCE_W-1:0] res_cce;
  logic [CCE_W-1:0] res_last_cce;
  logic [PASSES_W-1:0] res_passes;
  logic res_rerun;
  logic [PASSES_W-1:0] res_aborts;
  logic [K_W:0] res_depth;
  logic ret_open;
  logic ret_tag;
  logic ret_retired;

  ht_search_order u_order (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_job_req       (o_job_req),
      .i_cand_valid    (i_cand_valid),
      .i_cand_idx      (i_cand_idx),
      .i_cand_word     (i_cand_word),
      .i_job_start     (i_job_start),
      .i_job_hdr       (i_job_hdr),
      .o_hdr           (hdr),
      .o_tab_busy      (tab_busy),
      .o_tab_count     (tab_count),
      .i_res_done      (res_valid),
      .i_res_tag       (res_tag),
      .i_retired       (ret_retired),
      .i_retired_tag   (ret_tag),
      .o_cand_valid    (cand_valid),
      .i_cand_ready    (cand_ready),
      .o_cand_tag      (cand_tag),
      .o_cand_first    (cand_first),
      .o_cand_idx      (cand_idx),
      .o_cand_error    (cand_error),
      .o_cand_code     (cand_code),
      .o_cand_level_idx(cand_level_idx),
      .o_cand_level    (cand_level),
      .o_cand_cce      (cand_cce),
      .o_cand_last_cce (cand_last_cce)
  );

  ht_search_seq #(
      .ADAPTIVE_EN(ADAPTIVE_EN)
  ) u_seq (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cand_valid      (cand_valid),
      .o_cand_ready      (cand_ready),
      .i_cand_tag        (cand_tag),
      .i_cand_first      (cand_first),
      .i_cand_idx        (cand_idx),
      .i_cand_error      (cand_error),
      .i_cand_code       (cand_code),
      .i_cand_level_idx  (cand_level_idx),
      .i_cand_level      (cand_level),
      .i_cand_cce        (cand_cce),
      .i_cand_last_cce   (cand_last_cce),
      .i_hdr             (hdr),
      .o_cache_job_start (o_cache_job_start),
      .o_load_valid      (o_load_valid),
      .i_load_ready      (i_load_ready),
      .o_load_base       (o_load_base),
      .o_load_cce        (o_load_cce),
      .o_load_count      (o_load_count),
      .o_rc_valid        (o_rc_valid),
      .i_rc_ready        (i_rc_ready),
      .o_rc_code         (o_rc_code),
      .o_rc_bank         (o_rc_bank),
      .i_rc_done_valid   (i_rc_done_valid),
      .o_rc_done_ready   (o_rc_done_ready),
      .i_rc_done_error   (i_rc_done_error),
      .i_rc_done_mu      (i_rc_done_mu),
      .o_build_valid     (o_build_valid),
      .i_build_ready     (i_build_ready),
      .o_build_code      (o_build_code),
      .o_build_bank      (o_build_bank),
      .i_build_done_valid(i_build_done_valid),
      .o_build_done_ready(o_build_done_ready),
      .o_pass_valid      (o_pass_valid),
      .i_pass_ready      (i_pass_ready),
      .o_pass_cfg        (o_pass_cfg),
      .i_result_valid    (i_result_valid),
      .o_result_ready    (o_result_ready),
      .i_result          (i_result),
      .o_res_valid       (res_valid),
      .o_res_tag         (res_tag),
      .o_res_rec         (res_rec),
      .o_res_a           (res_a),
      .o_res_cce         (res_cce),
      .o_res_last_cce    (res_last_cce),
      .o_res_passes      (res_passes),
      .o_res_rerun       (res_rerun),
      .o_res_aborts      (res_aborts),
      .o_res_depth       (res_depth),
      .i_ret_open        (ret_open),
      .i_ret_tag         (ret_tag),
      .o_lane_gate_en    (o_lane_gate_en),
      .o_pe_gate_en      (o_pe_gate_en),
      .o_llr_bank_gate_en(o_llr_bank_gate_en),
      .o_tab_bank_gate_en(o_tab_bank_gate_en)
  );

  ht_search_ret u_ret (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tab_busy    (tab_busy),
      .i_tab_count   (tab_count),
      .i_res_valid   (res_valid),
      .i_res_tag     (res_tag),
      .i_res_rec     (res_rec),
      .i_res_a       (res_a),
      .i_res_cce     (res_cce),
      .i_res_last_cce(res_last_cce),
      .i_res_passes  (res_passes),
      .i_res_rerun   (res_rerun),
      .i_res_aborts  (res_aborts),
      .i_res_depth   (res_depth),
      .o_open        (ret_open),
      .o_tag         (ret_tag),
      .o_retired     (ret_retired),
      .o_rec_valid   (o_rec_valid),
      .i_rec_ready   (i_rec_ready),
      .o_rec         (o_rec),
      .o_rec_last    (o_rec_last),
      .o_rec_stats   (o_rec_stats)
  );

`ifndef SYNTHESIS
  logic [1:0] jobs_open_r;

  // jobs started and not yet closed by their last record, at most three because a table is
  // refilled only after the last record of its previous job has retired
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) jobs_open_r <= '0;
    else
      jobs_open_r <= jobs_open_r + 2'(i_job_start) - 2'(o_rec_valid && i_rec_ready && o_rec_last);
  end

  // a request only with a free table, records only for started jobs
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_start |=> !o_job_req || !tab_busy[0] || !tab_busy[1]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rec_valid |-> jobs_open_r != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_start |-> jobs_open_r != 2'd3);
`endif

endmodule
