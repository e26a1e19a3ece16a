module fv_candidate
  import ht_pkg::*;
#(
    parameter bit ADAPTIVE_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                         i_cand_valid,
    input logic                         i_cand_tag,
    input logic                         i_cand_first,
    input logic        [    CAND_W-1:0] i_cand_idx,
    input logic                         i_cand_error,
    input code_t                        i_cand_code,
    input logic        [LEVEL_IDX_W-1:0] i_cand_level_idx,
    input logic        [    LEVEL_W-1:0] i_cand_level,
    input logic        [      CCE_W-1:0] i_cand_cce,
    input logic        [      CCE_W-1:0] i_cand_last_cce,
    input job_hdr_t    [           1:0] i_hdr,

    input logic i_load_ready,
    input logic i_rc_ready,
    input logic i_rc_done_valid,
    input logic i_rc_done_error,
    input logic i_build_ready,
    input logic i_build_done_valid,

    input logic         i_result_valid,
    input pass_result_t i_result,
    input logic         i_ret_open,
    input logic         i_ret_tag
);

  // handoffs of a candidate that a decoding pass does not cover, counted from the launch of its
  // first pass until its last result is taken
  localparam int HANDOFF_MAX = `FV_HANDOFF;

  // first cycle in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  logic cand_ready;
  logic load_valid;
  logic rc_valid;
  logic rc_done_ready;
  logic build_valid;
  logic build_done_ready;
  logic pass_valid;
  logic pass_ready;
  pass_cfg_t pass_cfg;
  logic result_ready;
  logic res_valid;
  logic res_tag;

  ht_search_seq #(
      .ADAPTIVE_EN(ADAPTIVE_EN)
  ) u_seq (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cand_valid      (i_cand_valid),
      .o_cand_ready      (cand_ready),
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
      .o_load_valid      (load_valid),
      .i_load_ready      (i_load_ready),
      .o_load_base       (),
      .o_load_cce        (),
      .o_load_count      (),
      .o_rc_valid        (rc_valid),
      .i_rc_ready        (i_rc_ready),
      .o_rc_code         (),
      .o_rc_bank         (),
      .i_rc_done_valid   (i_rc_done_valid),
      .o_rc_done_ready   (rc_done_ready),
      .i_rc_done_error   (i_rc_done_error),
      .o_build_valid     (build_valid),
      .i_build_ready     (i_build_ready),
      .o_build_code      (),
      .o_build_bank      (),
      .i_build_done_valid(i_build_done_valid),
      .o_build_done_ready(build_done_ready),
      .o_pass_valid      (pass_valid),
      .i_pass_ready      (pass_ready),
      .o_pass_cfg        (pass_cfg),
      .i_result_valid    (i_result_valid),
      .o_result_ready    (result_ready),
      .i_result          (i_result),
      .o_res_valid       (res_valid),
      .o_res_tag         (res_tag),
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
      .o_lane_gate_en    (),
      .o_pe_gate_en      (),
      .o_llr_bank_gate_en(),
      .o_tab_bank_gate_en()
  );

  // candidate stream held until taken
  logic cand_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cand_wait_r <= 1'b0;
    else cand_wait_r <= i_cand_valid && !cand_ready;
  end

  always_comb begin
    if (cand_wait_r) assume (i_cand_valid);
  end

  // recovery and build answer only work that was started, in order
  logic [1:0] rc_open_r;
  logic [1:0] build_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rc_open_r <= '0;
      build_open_r <= '0;
    end else begin
      rc_open_r <= rc_open_r + 2'(rc_valid && i_rc_ready) - 2'(i_rc_done_valid && rc_done_ready);
      build_open_r <= build_open_r + 2'(build_valid && i_build_ready)
          - 2'(i_build_done_valid && build_done_ready);
    end
  end

  always_comb begin
    if (rc_open_r == '0) assume (!i_rc_done_valid);
    if (build_open_r == '0) assume (!i_build_done_valid);
  end

  // the decoder: one pass at a time, ready while idle, its result held until taken and given at
  // any time after the handshake, as ht_sclcore does within the bound of its own proof
  logic core_busy_r;
  logic core_ready_r;
  logic core_list8_r;
  logic result_wait_r;
  pass_result_t result_r;

  assign pass_ready = core_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      core_busy_r <= 1'b0;
      core_ready_r <= 1'b0;
      core_list8_r <= 1'b0;
    end else begin
      if (pass_valid && pass_ready) begin
        core_busy_r  <= 1'b1;
        core_ready_r <= 1'b0;
        core_list8_r <= pass_cfg.list8;
      end else if (i_result_valid && result_ready) begin
        core_busy_r  <= 1'b0;
        core_ready_r <= 1'b1;
      end else if (!core_busy_r) begin
        core_ready_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) result_wait_r <= 1'b0;
    else result_wait_r <= i_result_valid && !result_ready;
    result_r <= i_result;
  end

  always_comb begin
    if (!core_busy_r) assume (!i_result_valid);
    if (result_wait_r) assume (i_result_valid && i_result == result_r);
    if (i_result_valid) begin
      assume (!(i_result.found && (i_result.crc_abort || i_result.line_abort)));
      assume (!(i_result.crc_abort && i_result.line_abort));
      if (i_result.line_abort) assume (!i_result.in_line);
      if (!i_result.crc_abort && !i_result.line_abort) assume (i_result.in_line);
    end
  end

  // cycles of the candidate in decoding that no pass covers and no retirement holds up
  logic open_r;
  logic [5:0] handoff_r;
  logic pass_time;
  logic steal;

  assign pass_time = core_busy_r && !i_result_valid;
  assign steal = i_result_valid && !result_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
      handoff_r <= '0;
    end else if (u_seq.first_launch) begin
      open_r <= 1'b1;
      handoff_r <= 6'd1;
    end else if (u_seq.final_take) begin
      open_r <= 1'b0;
    end else if (open_r && !pass_time && !steal && handoff_r != '1) begin
      handoff_r <= handoff_r + 1'b1;
    end
  end

  always_comb begin
    if (i_rst_n && open_r) assert (handoff_r <= 6'(HANDOFF_MAX));
  end

  logic out_of_reset_r;

  always_ff @(posedge i_clk) out_of_reset_r <= i_rst_n;

`ifdef FV_REACH
  always_comb begin
    if (i_rst_n) cover (u_seq.final_take && u_seq.rerun_r && handoff_r == 6'(HANDOFF_MAX));
  end
`endif

  // lemmas: the decoder model follows the pass state of the sequencer, and the handoffs spent
  // match the pass in progress
  always_comb begin
    if (i_rst_n && started_r) begin
      assert (core_busy_r == u_seq.pass_busy_r);
      assert (!(u_seq.pass_valid_r && u_seq.pass_busy_r));
      if (!core_busy_r && out_of_reset_r) assert (core_ready_r);
      if (core_busy_r) assert (!core_ready_r);
      assert (open_r == (u_seq.pass_valid_r || u_seq.pass_busy_r));
      if (open_r) begin
        if (u_seq.pass_valid_r) assert (handoff_r <= (u_seq.rerun_r ? 6'd3 : 6'd1));
        else if (i_result_valid || !u_seq.rerun_r) assert (handoff_r <= (u_seq.rerun_r ? 6'd4 : 6'd2));
        else assert (handoff_r <= 6'd4);
        assert (handoff_r != '0);
        assert (u_seq.pass_cfg_r.list8 == (!ADAPTIVE_EN || u_seq.rerun_r));
      end
    end
  end

endmodule
