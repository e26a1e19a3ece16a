module ht_sclcore
  import ht_pkg::*;
  import ht_scl_pkg::*;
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
    output logic                                     o_ch_rd_en,
    output logic                                     o_ch_rd_bank,
    output logic [1:0][   BANK_ROW_W-1:0]            o_ch_rd_row,
    input  logic [1:0][BANK_ROW_LLRS-1:0][LLR_W-1:0] i_ch_rd_data,

    // code tables
    output logic                                       o_tab_bank,
    output logic        [   FRZ_ROW_W-1:0]             o_frz_row,
    input  logic        [FRZ_ROW_BITS-1:0]             i_frz_bits,
    output logic        [      ROLE_W-1:0]             o_role_idx,
    input  logic        [            15:0][ROLE_W-1:0] i_roles,
    output logic        [      NODE_W-1:0]             o_node_idx,
    // node decoders are not built yet, so the class is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  node_class_e                                i_node_class,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [       CRC_W-1:0]             i_crc_init,

    // sorter
    output logic                        o_sort_start,
    output logic                        o_sort_list8,
    output logic                        o_upd_valid,
    output logic                        o_upd_fork,
    output logic [  LIST-1:0][PM_W-1:0] o_upd_pen0,
    output logic [  LIST-1:0][PM_W-1:0] o_upd_pen1,
    output logic [ROLE_W-1:0]           o_upd_role,
    output logic                        o_upd_info,
    input  logic [  LIST-1:0][PM_W-1:0] i_pm,

    // crc and selection
    output logic                            o_crc_start,
    output logic [     A_W-1:0]             o_crc_a,
    output logic [         2:0]             o_crc_rnti_count,
    output logic [RNTI_MAX-1:0][RNTI_W-1:0] o_crc_rnti,
    output logic [   CRC_W-1:0]             o_crc_init,
    output logic                            o_bits_valid,
    output logic [         4:0]             o_bits_count,
    output logic [        15:0][ROLE_W-1:0] o_bits_roles,
    output logic [    LIST-1:0][      15:0] o_bits,
    output logic                            o_end,
    input  logic                            i_upd_valid,
    input  logic [    LIST-1:0][LIST_W-1:0] i_upd_parent,
    input  logic [    LIST-1:0]             i_upd_bit,
    input  logic [    LIST-1:0]             i_live,
    input  logic                            i_abort,
    input  logic [     K_W-1:0]             i_depth,
    input  logic                            i_final_valid,
    input  logic                            i_final_found,
    input  logic [  LIST_W-1:0]             i_final_lane,
    input  logic [         1:0]             i_final_rnti_idx,
    input  logic [    PM_W-1:0]             i_final_metric,

    // clock enables
    input logic [LIST-1:0] i_lane_gate_en,
    input logic [     3:0] i_pe_gate_en
);


  localparam int END_DELAY = 3;
  localparam logic [LIST-1:0] LANES_L2 = LIST'(3);
  localparam int LINE_LO_W = 16;
  localparam int LINE_HI_W = 10;
  localparam int LINE_FRAC_W = 8;
  localparam int MIN_LEVEL1 = LIST / 2;
  localparam int MIN_LEVEL2 = LIST / 4;

  typedef enum logic [1:0] {
    S_IDLE,
    S_RUN,
    S_FINAL,
    S_RESULT
  } state_e;

  typedef logic [7:0] stage_base_t[2**STAGE_W];

  function automatic stage_base_t stage_bases();
    stage_base_t bases;
    for (int k = 0; k < 2 ** STAGE_W; k++) bases[k] = 8'(chunk_base(k));
    return bases;
  endfunction

  localparam stage_base_t CHUNK_BASE = stage_bases();

  // two's complement to sign and magnitude
  function automatic logic [LLR_W-1:0] to_sign_mag(input logic [LLR_W-1:0] x);
    logic [LLR_W-2:0] mag;
    mag = x[LLR_W-1] ? (~x[LLR_W-2:0] + 1'b1) : x[LLR_W-2:0];
    if (x[LLR_W-1] && mag == '0) mag = '1;
    return {x[LLR_W-1], mag};
  endfunction

  function automatic logic [PM_W-1:0] pm_min(input logic [PM_W-1:0] a, input logic [PM_W-1:0] b);
    return (b < a) ? b : a;
  endfunction

  // pass control
  state_e state_r;
  // K, E and the rate-matching mode reach the decoder only through the tables
  /* verilator lint_off UNUSEDSIGNAL */
  pass_cfg_t cfg_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pass_ready_r;
  logic load_r;
  logic start_r;
  logic [CRC_W-1:0] crc_init_r;
  logic [LIST-1:0] active_r;
  logic [LIST-1:0] live_r;
  logic [LIST-1:0] lane_on;
  logic [N_LOG_W-1:0] n_log;
  logic pass_go;
  logic fork_go;
  logic abort_go;
  logic final_go;
  logic fork_answer;

  // sequencer
  logic step_valid;
  logic step_wait;
  logic step_go;
  step_t step;
  logic step_chan;

  // pointer table, entry s - 1 names the copy that holds stage s
  logic [LIST-1:0][MEM_STAGES-1:0][LIST_W-1:0] ptr_r;
  logic [LIST-1:0][MEM_STAGES-1:0][LIST_W-1:0] ptr_from;
  logic [LIST-1:0][MEM_STAGES-1:0][LIST_W-1:0] ptr_nxt;
  logic [LIST-1:0][LIST_W-1:0] step_copy;

  // read stage
  logic p1_valid_r;
  step_t p1_step_r;
  logic p1_chan_r;
  logic [RD_SRC_W-1:0] p1_rd_src_r;
  logic [LIST-1:0][LIST_W-1:0] p1_copy_r;
  logic [PE_GROUPS-1:0] p1_groups_r;
  logic [1:0][PE-1:0][LLR_W-1:0] ch_llr;
  logic [PE-1:0][LLR_W-1:0] ch_a;
  logic [PE-1:0][LLR_W-1:0] ch_b;
  logic [LIST-1:0][PE-1:0][LLR_W-1:0] copy_a;
  logic [LIST-1:0][PE-1:0][LLR_W-1:0] copy_b;
  logic [LIST-1:0][PE-1:0][LLR_W-1:0] opd_a;
  logic [LIST-1:0][PE-1:0][LLR_W-1:0] opd_b;

  // compute stage
  logic p2_valid_r;
  step_op_e p2_op_r;
  logic p2_leaf_r;
  logic p2_frozen_r;
  logic p2_last_r;
  logic [SUM_SRC_W-1:0] p2_sum_src_r;
  logic [WR_ROWS-1:0] p2_wr_row_r;
  logic [LIST-1:0][LLR_W-1:0] leaf_llr;
  logic leaf_p2;
  logic frozen_dec;

  // decisions
  logic [LEAF_W-1:0] dec_leaf_r;
  logic [ROLE_W-1:0] dec_role_r;
  logic [NMAX_LOG-1:0] sums_touch;
  logic [NMAX_LOG-1:0] sums_clear;
  logic [SUM_W-1:0] sums_mask;
  logic [A_MAX-1:0] pay_onehot;
  logic [A_MAX-1:0] a_mask;
  logic [LIST-1:0][SUM_W-1:0] sums;
  logic [LIST-1:0][SUM_W-1:0] sums_from;
  logic [LIST-1:0][NMAX_LOG-1:0] sums_we;
  logic [LIST-1:0][A_MAX-1:0] payload;
  logic [LIST-1:0][A_MAX-1:0] pay_from;
  logic [LIST-1:0] dec_bit;

  // sorter and crc interface
  logic upd_valid_r;
  logic upd_fork_r;
  logic [LIST-1:0][LLR_W-2:0] pen0_r;
  logic [LIST-1:0][LLR_W-2:0] pen1_r;
  logic [ROLE_W-1:0] upd_role_r;
  logic fork_wait_r;
  logic fork_last_r;
  logic [1:0] end_cnt_r;
  logic end_r;
  logic [K_W-1:0] depth_r;
  logic result_valid_r;
  pass_result_t result_r;

  // metric line check
  logic plain_seen_r;
  logic chk_in;
  logic [K_W-1:0] chk_in_depth;
  logic [LIST-1:0][PM_W-1:0] chk_in_pm;
  logic chk1_valid_r;
  logic [K_W-1:0] chk1_depth_r;
  logic [MIN_LEVEL1-1:0][PM_W-1:0] chk1_min_r;
  logic chk2_valid_r;
  logic [K_W-1:0] chk2_depth_r;
  logic [MIN_LEVEL2-1:0][PM_W-1:0] chk2_min_r;
  logic [LINE_LO_W-1:0] chk2_line_lo_r;
  logic chk3_valid_r;
  logic [K_W-1:0] chk3_depth_r;
  logic [PM_W-1:0] chk3_metric_r;
  logic chk3_cross_r;
  logic [LINE_LO_W-1:0] line_lo_r;
  logic line_carry_r;
  logic [LINE_HI_W-1:0] line_hi_r;
  logic [LINE_LO_W:0] line_lo_sum;
  logic [PM_W-1:0] line_bound;
  logic line_bound_over;
  logic line_go;
  logic line_hit_r;
  logic line_stop;
  logic line_done;
  logic [PM_W-1:0] line_metric_r;
  logic [K_W-1:0] line_depth_r;

  assign n_log = cfg_r.code.n_log;
  assign lane_on = active_r & live_r;
  assign pass_go = i_pass_valid && pass_ready_r;
  assign fork_answer = (state_r == S_RUN) && i_upd_valid;
  assign fork_go = fork_answer && !i_abort && !line_stop;
  assign abort_go = fork_answer && i_abort && !line_stop;
  assign final_go = (state_r == S_FINAL) && i_final_valid;

  // pass state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      pass_ready_r <= 1'b0;
      cfg_r <= '0;
      load_r <= 1'b0;
      start_r <= 1'b0;
      crc_init_r <= '0;
      active_r <= '0;
      live_r <= '0;
    end else begin
      load_r  <= pass_go;
      start_r <= load_r;
      if (load_r) crc_init_r <= i_crc_init;

      case (state_r)
        S_IDLE: begin
          pass_ready_r <= !pass_go;
          if (pass_go) begin
            state_r <= S_RUN;
            cfg_r <= i_pass_cfg;
            active_r <= i_pass_cfg.list8 ? '1 : LANES_L2;
            live_r <= LIST'(1);
          end
        end
        S_RUN: begin
          if (abort_go || line_done) state_r <= S_RESULT;
          else if ((fork_go && fork_last_r) || (end_cnt_r == 2'd1 && !line_stop))
            state_r <= S_FINAL;
          if (fork_go) live_r <= i_live;
        end
        S_FINAL: begin
          if (i_final_valid) state_r <= S_RESULT;
        end
        S_RESULT: begin
          if (i_result_ready) begin
            state_r <= S_IDLE;
            pass_ready_r <= 1'b1;
          end
        end
        default: state_r <= S_IDLE;
      endcase
    end
  end

  ht_sclseq u_seq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_load      (pass_go),
      .i_n_log     (n_log),
      .i_stop      (abort_go || line_go),
      .o_frz_row   (o_frz_row),
      .i_frz_bits  (i_frz_bits),
      .o_role_idx  (o_role_idx),
      .i_roles     (i_roles),
      .o_step_valid(step_valid),
      .o_step_wait (step_wait),
      .o_step      (step),
      .i_step_go   (step_go)
  );

  // issue stage: the step leaves when a fork it waits for is answered
  assign step_go   = (state_r == S_RUN) && step_valid && !line_stop && (!step_wait || fork_go);
  assign step_chan = (step.stage == STAGE_W'(n_log));

  always_comb begin
    for (int l = 0; l < LIST; l++) begin
      ptr_from[l]  = fork_go ? ptr_r[i_upd_parent[l]] : ptr_r[l];
      step_copy[l] = '0;
      for (int s = 0; s < MEM_STAGES; s++) begin
        // a step at stage k writes stage k - 1 of every lane's own copy
        ptr_nxt[l][s] = (step_go && step.stage == STAGE_W'(s + 2)) ? LIST_W'(l) : ptr_from[l][s];
        if (step.stage == STAGE_W'(s + 1)) step_copy[l] = ptr_from[l][s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r <= '0;
    end else if (pass_go) begin
      for (int l = 0; l < LIST; l++) begin
        for (int s = 0; s < MEM_STAGES; s++) ptr_r[l][s] <= LIST_W'(l);
      end
    end else if (fork_go || step_go) begin
      for (int l = 0; l < LIST; l++) begin
        if (active_r[l]) ptr_r[l] <= ptr_nxt[l];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r  <= 1'b0;
      p1_step_r   <= '0;
      p1_chan_r   <= 1'b0;
      p1_rd_src_r <= '0;
      p1_copy_r   <= '0;
      p1_groups_r <= '0;
    end else begin
      p1_valid_r <= step_go;
      if (step_go) begin
        p1_step_r   <= step;
        p1_chan_r   <= step_chan;
        p1_rd_src_r <= step_chan ? '0 : RD_SRC_W'(CHUNK_BASE[step.stage] + 8'(step.chunk));
        for (int l = 0; l < LIST; l++) begin
          p1_copy_r[l] <= step_chan ? '0 : step_copy[l];
        end
        for (int grp = 0; grp < PE_GROUPS; grp++) begin
          p1_groups_r[grp] <= (32'd1 << (step.stage - STAGE_W'(1))) > 32'(PE_GROUP * grp);
        end
      end
    end
  end

  // channel bank, two rows a cycle
  assign o_ch_rd_en = (state_r == S_RUN) && step_valid && step_chan;
  assign o_ch_rd_bank = cfg_r.bank;
  assign o_ch_rd_row[0] = BANK_ROW_W'(step.chunk);
  assign o_ch_rd_row[1] = (n_log > N_LOG_W'(PE_LOG))
      ? BANK_ROW_W'(step.chunk) + BANK_ROW_W'(1 << (n_log - N_LOG_W'(PE_LOG + 1))) : '0;

  // read stage: channel or the copy named by the pointer table
  always_comb begin
    for (int r = 0; r < 2; r++) begin
      for (int i = 0; i < PE; i++) ch_llr[r][i] = to_sign_mag(i_ch_rd_data[r][i]);
    end
    ch_a = ch_llr[0];
    ch_b = ch_llr[1];
    for (int n = N_LOG_MIN; n <= PE_LOG; n++) begin
      if (n_log == N_LOG_W'(n)) begin
        ch_b = '0;
        for (int i = 0; i < 2 ** (n - 1); i++) ch_b[i] = ch_llr[0][2**(n-1)+i];
      end
    end
  end

  always_comb begin
    for (int l = 0; l < LIST; l++) begin
      opd_a[l] = p1_chan_r ? ch_a : copy_a[p1_copy_r[l]];
      opd_b[l] = p1_chan_r ? ch_b : copy_b[p1_copy_r[l]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid_r <= 1'b0;
      p2_op_r <= OP_F;
      p2_leaf_r <= 1'b0;
      p2_frozen_r <= 1'b0;
      p2_last_r <= 1'b0;
      p2_sum_src_r <= '0;
      p2_wr_row_r <= '0;
      dec_leaf_r <= '0;
      dec_role_r <= '0;
    end else begin
      p2_valid_r <= p1_valid_r;
      if (p1_valid_r) begin
        p2_op_r <= p1_step_r.op;
        p2_leaf_r <= p1_step_r.stage == STAGE_W'(1);
        p2_frozen_r <= p1_step_r.frozen;
        p2_last_r <= p1_step_r.last;
        p2_sum_src_r <= SUM_SRC_W'(CHUNK_BASE[p1_step_r.stage] + 8'(p1_step_r.chunk));
        p2_wr_row_r <= (p1_step_r.stage > STAGE_W'(1))
            ? WR_ROWS'(1) << (CHUNK_BASE[p1_step_r.stage] - 8'd1 + 8'(p1_step_r.chunk)) : '0;
        if (p1_step_r.stage == STAGE_W'(1)) begin
          dec_leaf_r <= p1_step_r.leaf;
          dec_role_r <= p1_step_r.role;
        end
      end
    end
  end

  // leaf decisions and partial-sum masks
  assign leaf_p2 = p2_valid_r && p2_leaf_r;
  assign frozen_dec = leaf_p2 && p2_frozen_r;

  always_comb begin
    for (int s = 0; s < NMAX_LOG; s++) begin
      sums_touch[s] = !dec_leaf_r[s];
      sums_clear[s] = (dec_leaf_r & LEAF_W'((1 << s) - 1)) == '0;
      for (int j = 0; j < 2 ** s; j++) begin
        sums_mask[2**s-1+j] = (dec_leaf_r & LEAF_W'(j)) == LEAF_W'(j);
      end
    end
    for (int j = 0; j < A_MAX; j++) begin
      pay_onehot[j] = (dec_role_r == ROLE_W'(j)) && (ROLE_W'(j) < ROLE_W'(cfg_r.code.a));
    end
  end

  always_comb begin
    for (int l = 0; l < LIST; l++) begin
      sums_from[l] = fork_go ? sums[i_upd_parent[l]] : sums[l];
      pay_from[l]  = payload[i_upd_parent[l]];
      dec_bit[l]   = fork_go && i_upd_bit[l];
      for (int s = 0; s < NMAX_LOG; s++) begin
        sums_we[l][s] = sums_touch[s]
            && ((fork_go && active_r[l]) || (frozen_dec && lane_on[l] && sums_clear[s]));
      end
    end
  end

  for (genvar l = 0; l < LIST; l++) begin : g_lane
    ht_scllane u_lane (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_gate_en   (i_lane_gate_en[l]),
        .i_pe_gate_en(i_pe_gate_en),
        .i_rd_src    (p1_rd_src_r),
        .o_copy_a    (copy_a[l]),
        .o_copy_b    (copy_b[l]),
        .i_opd_en    (p1_valid_r && lane_on[l]),
        .i_opd_groups(p1_groups_r),
        .i_opd_a     (opd_a[l]),
        .i_opd_b     (opd_b[l]),
        .i_op        (p2_op_r),
        .i_sum_src   (p2_sum_src_r),
        .i_wr_en     (p2_valid_r && lane_on[l]),
        .i_wr_row    (p2_wr_row_r),
        .o_leaf      (leaf_llr[l]),
        .i_sums_we   (sums_we[l]),
        .i_sums_from (sums_from[l]),
        .i_sums_mask (sums_mask),
        .i_sums_clear(sums_clear),
        .i_bit       (dec_bit[l]),
        .o_sums      (sums[l]),
        .i_pay_we    (fork_go && active_r[l]),
        .i_pay_from  (pay_from[l]),
        .i_pay_onehot(pay_onehot),
        .o_payload   (payload[l])
    );
  end

  // leaf updates to the sorter
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_valid_r <= 1'b0;
      upd_fork_r <= 1'b0;
      pen0_r <= '0;
      pen1_r <= '0;
      upd_role_r <= '0;
      fork_wait_r <= 1'b0;
      fork_last_r <= 1'b0;
      end_cnt_r <= '0;
      end_r <= 1'b0;
      depth_r <= '0;
    end else begin
      upd_valid_r <= leaf_p2 && !line_stop;
      if (leaf_p2) begin
        upd_fork_r <= !p2_frozen_r;
        upd_role_r <= dec_role_r;
        for (int l = 0; l < LIST; l++) begin
          pen0_r[l] <= (lane_on[l] && leaf_llr[l][LLR_W-1]) ? leaf_llr[l][LLR_W-2:0] : '0;
          pen1_r[l] <= (lane_on[l] && !p2_frozen_r && !leaf_llr[l][LLR_W-1])
              ? leaf_llr[l][LLR_W-2:0] : '0;
        end
        fork_last_r <= p2_last_r;
      end

      if (upd_valid_r && upd_fork_r) fork_wait_r <= 1'b1;
      else if (i_upd_valid) fork_wait_r <= 1'b0;

      if (frozen_dec && p2_last_r && !line_stop) end_cnt_r <= 2'(END_DELAY);
      else if (end_cnt_r != '0) end_cnt_r <= end_cnt_r - 2'd1;
      end_r <= (fork_go && fork_last_r) || (end_cnt_r == 2'd1 && !line_stop);

      if (pass_go) depth_r <= '0;
      else if (fork_go) depth_r <= i_depth;
    end
  end

  // metric line, one check per leaf once its update shows on i_pm
  assign chk_in = (state_r == S_RUN) && (plain_seen_r || (fork_answer && !i_abort));
  assign chk_in_depth = plain_seen_r ? depth_r : i_depth;
  always_comb begin
    for (int l = 0; l < LIST; l++) chk_in_pm[l] = i_live[l] ? i_pm[l] : PM_SAT;
  end

  // 256 o + i s, the carry reaches the upper part one cycle after the add
  assign line_lo_sum = {1'b0, line_lo_r} + {1'b0, cfg_r.line.slope};
  assign line_bound = {
    line_hi_r[LINE_LO_W-LINE_FRAC_W-1:0], chk2_line_lo_r[LINE_LO_W-1:LINE_FRAC_W]
  };
  assign line_bound_over = |line_hi_r[LINE_HI_W-1:LINE_LO_W-LINE_FRAC_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_lo_r <= '0;
      line_carry_r <= 1'b0;
      line_hi_r <= '0;
    end else if (pass_go) begin
      line_lo_r <= {i_pass_cfg.line.offset[LINE_FRAC_W-1:0], LINE_FRAC_W'(0)};
      line_carry_r <= 1'b0;
      line_hi_r <= LINE_HI_W'(i_pass_cfg.line.offset[PM_W-1:LINE_FRAC_W]);
    end else begin
      if (chk_in) line_lo_r <= line_lo_sum[LINE_LO_W-1:0];
      line_carry_r <= chk_in && line_lo_sum[LINE_LO_W];
      line_hi_r <= line_hi_r + LINE_HI_W'(line_carry_r);
    end
  end

  // min tree, its last level also compares both halves with the line
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plain_seen_r <= 1'b0;
      chk1_valid_r <= 1'b0;
      chk2_valid_r <= 1'b0;
      chk3_valid_r <= 1'b0;
    end else begin
      plain_seen_r <= upd_valid_r && !upd_fork_r;
      chk1_valid_r <= chk_in && !pass_go;
      chk2_valid_r <= chk1_valid_r && !pass_go;
      chk3_valid_r <= chk2_valid_r && !pass_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk1_depth_r <= '0;
      chk1_min_r <= '0;
      chk2_depth_r <= '0;
      chk2_min_r <= '0;
      chk2_line_lo_r <= '0;
      chk3_depth_r <= '0;
      chk3_metric_r <= '0;
      chk3_cross_r <= 1'b0;
    end else begin
      if (chk_in) begin
        chk1_depth_r <= chk_in_depth;
        for (int j = 0; j < MIN_LEVEL1; j++) begin
          chk1_min_r[j] <= pm_min(chk_in_pm[2*j], chk_in_pm[2*j+1]);
        end
      end
      if (chk1_valid_r) begin
        chk2_depth_r   <= chk1_depth_r;
        chk2_line_lo_r <= line_lo_r;
        for (int j = 0; j < MIN_LEVEL2; j++) begin
          chk2_min_r[j] <= pm_min(chk1_min_r[2*j], chk1_min_r[2*j+1]);
        end
      end
      if (chk2_valid_r) begin
        chk3_depth_r <= chk2_depth_r;
        chk3_metric_r <= pm_min(chk2_min_r[0], chk2_min_r[1]);
        chk3_cross_r <= !line_bound_over && chk2_min_r[0] > line_bound
            && chk2_min_r[1] > line_bound;
      end
    end
  end

  // the first crossing stops the walk, a fork in flight still completes
  assign line_go = chk3_valid_r && chk3_cross_r && !line_hit_r
      && (state_r == S_RUN || state_r == S_FINAL);
  assign line_stop = line_go || line_hit_r;
  assign line_done = (state_r == S_RUN) && line_stop && !upd_valid_r
      && (!fork_wait_r || i_upd_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_hit_r <= 1'b0;
      line_metric_r <= '0;
      line_depth_r <= '0;
    end else if (pass_go) begin
      line_hit_r <= 1'b0;
    end else if (line_go) begin
      line_hit_r <= 1'b1;
      line_metric_r <= chk3_metric_r;
      line_depth_r <= chk3_depth_r;
    end
  end

  // result
  always_comb begin
    for (int j = 0; j < A_MAX; j++) a_mask[j] = ROLE_W'(j) < ROLE_W'(cfg_r.code.a);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= 1'b0;
      result_r <= '0;
    end else if (abort_go) begin
      result_valid_r <= 1'b1;
      result_r <= '0;
      result_r.crc_abort <= 1'b1;
      result_r.metric <= i_pm[0];
      result_r.depth <= i_depth;
    end else if (line_done || (final_go && line_stop)) begin
      result_valid_r <= 1'b1;
      result_r <= '0;
      result_r.line_abort <= 1'b1;
      result_r.metric <= line_hit_r ? line_metric_r : chk3_metric_r;
      result_r.depth <= line_hit_r ? line_depth_r : chk3_depth_r;
    end else if (final_go) begin
      result_valid_r <= 1'b1;
      result_r <= '0;
      result_r.found <= i_final_found;
      result_r.metric <= i_final_metric;
      result_r.depth <= depth_r;
      if (i_final_found) begin
        result_r.rnti_idx <= i_final_rnti_idx;
        result_r.payload  <= payload[i_final_lane] & a_mask;
      end
    end else if (result_valid_r && i_result_ready) begin
      result_valid_r <= 1'b0;
    end
  end

  assign o_pass_ready = pass_ready_r;
  assign o_result_valid = result_valid_r;
  assign o_result = result_r;
  assign o_tab_bank = cfg_r.bank;
  assign o_node_idx = '0;

  assign o_sort_start = start_r;
  assign o_sort_list8 = cfg_r.list8;
  assign o_upd_valid = upd_valid_r;
  assign o_upd_fork = upd_fork_r;
  assign o_upd_role = upd_role_r;
  assign o_upd_info = upd_fork_r;
  always_comb begin
    for (int l = 0; l < LIST; l++) begin
      o_upd_pen0[l] = PM_W'(pen0_r[l]);
      o_upd_pen1[l] = PM_W'(pen1_r[l]);
    end
  end

  assign o_crc_start = start_r;
  assign o_crc_a = cfg_r.code.a;
  assign o_crc_rnti_count = cfg_r.rnti_count;
  assign o_crc_rnti = cfg_r.rnti;
  assign o_crc_init = crc_init_r;
  assign o_end = end_r;

  // node decoders come later, no information bits leave here yet
  assign o_bits_valid = 1'b0;
  assign o_bits_count = '0;
  assign o_bits_roles = '0;
  assign o_bits = '0;

`ifndef SYNTHESIS
  // handshakes
  logic result_wait;
  assign result_wait = o_result_valid && !i_result_ready;
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_wait |=> o_result_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_wait |=> $stable(o_result));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pass_ready |-> !o_result_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_final_valid |-> state_r == S_FINAL);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pass_go |-> i_pass_cfg.code.n_log >= N_LOG_W'(N_LOG_MIN)
          && i_pass_cfg.code.n_log <= N_LOG_W'(NMAX_LOG));

  // start cycle carries nothing else
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sort_start |-> o_crc_start && !o_upd_valid && !o_end);

  // one fork in flight, answered only when asked
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fork_wait_r |-> !o_upd_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_valid |-> fork_wait_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_valid |-> !p1_valid_r && !p2_valid_r && !upd_valid_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_end |-> !fork_wait_r);

  // pointers of a pass name only lanes below the list size
  for (genvar l = 0; l < LIST; l++) begin : g_ptr_check
    for (genvar s = 0; s < MEM_STAGES; s++) begin : g_stage
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          active_r[l] |-> active_r[ptr_r[l][s]]);
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_bits_valid);

  // metric line: a shadow of the rule in plain integers, carried along the check stages
  localparam int LINE_W = LINE_HI_W + LINE_LO_W;
  int unsigned chk_count_r;
  logic [LINE_W-1:0] line_expect;
  logic [PM_W-1:0] min_expect;
  logic [2:0][LINE_W-1:0] line_expect_r;
  logic [2:0][PM_W-1:0] min_expect_r;

  always_comb begin
    line_expect = LINE_W'(cfg_r.line.offset) * LINE_W'(256)
        + LINE_W'(chk_count_r + 1) * LINE_W'(cfg_r.line.slope);
    min_expect = PM_SAT;
    for (int l = 0; l < LIST; l++) if (chk_in_pm[l] < min_expect) min_expect = chk_in_pm[l];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || pass_go) chk_count_r <= 0;
    else if (chk_in) chk_count_r <= chk_count_r + 1;
    line_expect_r <= {line_expect_r[1:0], line_expect};
    min_expect_r  <= {min_expect_r[1:0], min_expect};
  end

  a_line_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chk2_valid_r |-> {line_hi_r, chk2_line_lo_r} == line_expect_r[1]);
  a_line_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chk3_valid_r |-> chk3_metric_r == min_expect_r[2]);
  a_line_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chk3_valid_r |-> chk3_cross_r == ({2'b00, chk3_metric_r, 8'h00} > line_expect_r[2]));

  // one check a cycle, in order, and every leaf before a fork is settled when it answers, so a
  // crc abort never overtakes the crossing of an earlier leaf
  a_line_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(plain_seen_r && i_upd_valid));
  a_line_plain_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) plain_seen_r |-> state_r == S_RUN);
  a_line_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_valid |-> !chk1_valid_r && !chk2_valid_r && !chk3_valid_r);
  a_line_leaves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chk_in |-> chk_count_r < (32'd1 << n_log));

  // after a crossing nothing new is issued and the pass ends once the sorter is idle
  a_line_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      line_hit_r && state_r != S_IDLE |-> !o_upd_valid && !o_end);
  a_line_walk_stops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      line_hit_r && state_r == S_RUN |-> !step_valid);
  a_line_default :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cfg_r.line == line_t'(LINE_DEFAULT) |-> !line_go);
  a_line_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && o_result.line_abort |-> !o_result.found && !o_result.crc_abort
          && o_result.rnti_idx == '0 && o_result.payload == '0);
  a_result_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_RESULT |-> !i_upd_valid && !o_upd_valid && !o_end);
`endif

endmodule
