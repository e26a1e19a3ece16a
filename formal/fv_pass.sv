module fv_pass
  import ht_pkg::*;
  import ht_scl_pkg::*;
#(
    parameter bit ADAPTIVE_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // sequencer inputs other than the core
    input logic                       i_cand_valid,
    input logic                       i_cand_tag,
    input logic                       i_cand_first,
    input logic     [     CAND_W-1:0] i_cand_idx,
    input logic                       i_cand_error,
    input code_t                      i_cand_code,
    input logic     [LEVEL_IDX_W-1:0] i_cand_level_idx,
    input logic     [    LEVEL_W-1:0] i_cand_level,
    input logic     [      CCE_W-1:0] i_cand_cce,
    input logic     [      CCE_W-1:0] i_cand_last_cce,
    input job_hdr_t [            1:0] i_hdr,
    input logic                       i_load_ready,
    input logic                       i_rc_ready,
    input logic                       i_rc_done_valid,
    input logic                       i_rc_done_error,
    input logic     [       MU_W-1:0] i_rc_done_mu,
    input logic                       i_build_ready,
    input logic                       i_build_done_valid,
    input logic                       i_ret_open,
    input logic                       i_ret_tag,

    // core inputs other than the sequencer
    input logic         [             1:0][BANK_ROW_LLRS-1:0][LLR_W-1:0] i_ch_rd_data,
    input logic         [FRZ_ROW_BITS-1:0]                               i_frz_bits,
    input role_window_t                                                  i_roles,
    input node_class_e                                                   i_node_class,
    input logic         [       CRC_W-1:0]                               i_crc_init,
    input logic         [        LIST-1:0][         PM_W-1:0]            i_pm,
    input logic                                                          i_upd_valid,
    input logic         [        LIST-1:0][       LIST_W-1:0]            i_upd_parent,
    input logic         [        LIST-1:0]                               i_upd_bit,
    input logic         [        LIST-1:0]                               i_live,
    input logic                                                          i_abort,
    input logic         [         K_W-1:0]                               i_depth,
    input logic                                                          i_final_valid,
    input logic                                                          i_final_found,
    input logic         [      LIST_W-1:0]                               i_final_lane,
    input logic         [  RNTI_IDX_W-1:0]                               i_final_rnti_idx,
    input logic         [        PM_W-1:0]                               i_final_metric
);

  // first cycle in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // sequencer and core as wired in the top level
  logic pass_valid;
  logic pass_ready;
  pass_cfg_t pass_cfg;
  logic result_valid;
  logic result_ready;
  pass_result_t result;
  logic [LIST-1:0] lane_gate_en;
  logic [PE_GROUPS-1:0] pe_gate_en;

  ht_search_seq #(
      .ADAPTIVE_EN(ADAPTIVE_EN)
  ) u_seq (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cand_valid      (i_cand_valid),
      .o_cand_ready      (),
      .i_cand_tag        (i_cand_tag),
      .i_cand_first      (i_cand_first),
      .i_cand_idx        (i_cand_idx),
      .i_cand_error      (i_cand_error),
      .i_cand_code       (i_cand_code),
      .i_cand_level_idx  (i_cand_level_idx),
      .i_cand_level      (i_cand_level),
      .i_cand_cce        (i_cand_cce),
      .i_cand_last_cce   (i_cand_last_cce),
      .i_hdr             (i_hdr),
      .o_cache_job_start (),
      .o_load_valid      (),
      .i_load_ready      (i_load_ready),
      .o_load_base       (),
      .o_load_cce        (),
      .o_load_count      (),
      .o_rc_valid        (),
      .i_rc_ready        (i_rc_ready),
      .o_rc_code         (),
      .o_rc_bank         (),
      .i_rc_done_valid   (i_rc_done_valid),
      .o_rc_done_ready   (),
      .i_rc_done_error   (i_rc_done_error),
      .i_rc_done_mu      (i_rc_done_mu),
      .o_build_valid     (),
      .i_build_ready     (i_build_ready),
      .o_build_code      (),
      .o_build_bank      (),
      .i_build_done_valid(i_build_done_valid),
      .o_build_done_ready(),
      .o_pass_valid      (pass_valid),
      .i_pass_ready      (pass_ready),
      .o_pass_cfg        (pass_cfg),
      .i_result_valid    (result_valid),
      .o_result_ready    (result_ready),
      .i_result          (result),
      .o_res_valid       (),
      .o_res_tag         (),
      .o_res_rec         (),
      .o_res_a           (),
      .o_res_cce         (),
      .o_res_last_cce    (),
      .o_res_passes      (),
      .o_res_rerun       (),
      .o_res_aborts      (),
      .o_res_depth       (),
      .i_ret_open        (i_ret_open),
      .i_ret_tag         (i_ret_tag),
      .o_lane_gate_en    (lane_gate_en),
      .o_pe_gate_en      (pe_gate_en),
      .o_llr_bank_gate_en(),
      .o_tab_bank_gate_en()
  );

  ht_sclcore u_core (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_pass_valid    (pass_valid),
      .o_pass_ready    (pass_ready),
      .i_pass_cfg      (pass_cfg),
      .o_result_valid  (result_valid),
      .i_result_ready  (result_ready),
      .o_result        (result),
      .o_ch_rd_en      (),
      .o_ch_rd_bank    (),
      .o_ch_rd_row     (),
      .i_ch_rd_data    (i_ch_rd_data),
      .o_tab_bank      (),
      .o_frz_row       (),
      .i_frz_bits      (i_frz_bits),
      .o_role_idx      (),
      .i_roles         (i_roles),
      .o_node_idx      (),
      .i_node_class    (i_node_class),
      .i_crc_init      (i_crc_init),
      .o_sort_start    (),
      .o_sort_list8    (),
      .o_upd_valid     (),
      .o_upd_fork      (),
      .o_upd_pen0      (),
      .o_upd_pen1      (),
      .o_upd_hard      (),
      .o_upd_role      (),
      .o_upd_info      (),
      .i_pm            (i_pm),
      .o_crc_start     (),
      .o_crc_a         (),
      .o_crc_rnti_count(),
      .o_crc_rnti      (),
      .o_crc_init      (),
      .o_bits_valid    (),
      .o_bits_count    (),
      .o_bits_roles    (),
      .o_bits          (),
      .o_end           (),
      .i_upd_valid     (i_upd_valid),
      .i_upd_parent    (i_upd_parent),
      .i_upd_bit       (i_upd_bit),
      .i_live          (i_live),
      .i_abort         (i_abort),
      .i_depth         (i_depth),
      .i_final_valid   (i_final_valid),
      .i_final_found   (i_final_found),
      .i_final_lane    (i_final_lane),
      .i_final_rnti_idx(i_final_rnti_idx),
      .i_final_metric  (i_final_metric),
      .i_lane_gate_en  (lane_gate_en),
      .i_pe_gate_en    (pe_gate_en)
  );

  // a pass is never offered to a core that is not ready, in reset cycles too
  always_comb begin
    if (started_r) assert (!(pass_valid && !pass_ready));
  end

  // lemmas: the core is idle exactly while the sequencer has no pass in it, shows its result
  // exactly in S_RESULT, and is ready in S_IDLE except in the first cycle after reset, when no
  // pass is offered
  always_comb begin
    if (started_r) begin
      assert (u_core.state_r <= 3'd4);
      assert ((u_core.state_r == 3'd0) == !u_seq.pass_busy_r);
      assert (!(u_seq.pass_valid_r && u_seq.pass_busy_r));
      assert (u_core.result_valid_r == (u_core.state_r == 3'd4));
      if (u_core.pass_ready_r) assert (u_core.state_r == 3'd0);
      if (u_core.state_r == 3'd0 && !u_core.pass_ready_r) assert (!u_seq.pass_valid_r);
    end
  end

`ifdef FV_REACH
  // a rerun offered to the core and taken
  always_comb begin
    if (i_rst_n) cover (pass_valid && pass_ready && u_seq.rerun_r);
  end
`endif

endmodule
