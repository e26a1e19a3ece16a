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
    output logic                            o_tab_bank,
    output logic         [   FRZ_ROW_W-1:0] o_frz_row,
    input  logic         [FRZ_ROW_BITS-1:0] i_frz_bits,
    output logic         [      ROLE_W-1:0] o_role_idx,
    input  role_window_t                    i_roles,
    output logic         [      NODE_W-1:0] o_node_idx,
    input  node_class_e                     i_node_class,
    input  logic         [       CRC_W-1:0] i_crc_init,

    // sorter
    output logic                        o_sort_start,
    output logic                        o_sort_list8,
    output logic                        o_upd_valid,
    output logic                        o_upd_fork,
    output logic [  LIST-1:0][PM_W-1:0] o_upd_pen0,
    output logic [  LIST-1:0][PM_W-1:0] o_upd_pen1,
    output logic [  LIST-1:0]           o_upd_hard,
    output logic [ROLE_W-1:0]           o_upd_role,
    output logic                        o_upd_info,
    input  logic [  LIST-1:0][PM_W-1:0] i_pm,

    // crc and selection
    output logic                                        o_crc_start,
    output logic [          A_W-1:0]                    o_crc_a,
    output logic [ RNTI_COUNT_W-1:0]                    o_crc_rnti_count,
    output logic [     RNTI_MAX-1:0][       RNTI_W-1:0] o_crc_rnti,
    output logic [        CRC_W-1:0]                    o_crc_init,
    output logic                                        o_bits_valid,
    output logic [  NODE_BITS_W-1:0]                    o_bits_count,
    output logic [NODE_BITS_MAX-1:0][       ROLE_W-1:0] o_bits_roles,
    output logic [         LIST-1:0][NODE_BITS_MAX-1:0] o_bits,
    output logic                                        o_end,
    input  logic                                        i_upd_valid,
    input  logic [         LIST-1:0][       LIST_W-1:0] i_upd_parent,
    input  logic [         LIST-1:0]                    i_upd_bit,
    input  logic [         LIST-1:0]                    i_live,
    input  logic                                        i_abort,
    input  logic [          K_W-1:0]                    i_depth,
    input  logic                                        i_final_valid,
    input  logic                                        i_final_found,
    input  logic [       LIST_W-1:0]                    i_final_lane,
    input  logic [   RNTI_IDX_W-1:0]                    i_final_rnti_idx,
    input  logic [         PM_W-1:0]                    i_final_metric,

    // clock enables
    input logic [LIST-1:0] i_lane_gate_en,
    input logic [PE_GROUPS-1:0] i_pe_gate_en
);

  localparam int END_DELAY = 3;
  localparam logic [LIST-1:0] LANES_L2 = LIST'(3);

  typedef enum logic [2:0] {
    S_IDLE,
    S_RUN,
    S_FINAL,
    S_ABORT,
    S_RESULT
  } state_e;

  // pass control
  state_e state_r;
  // K, E and the rate-matching mode reach the decoder only through the tables
  // verilator lint_off UNUSEDSIGNAL
  pass_cfg_t cfg_r;
  // verilator lint_on UNUSEDSIGNAL
  logic pass_ready_r;
  logic load_r;
  logic start_r;
  logic [CRC_W-1:0] crc_init_r;
  logic [LIST-1:0] active_r;
  logic [LIST-1:0] live_r;
  logic [LIST-1:0] lane_on;
  logic [N_LOG_W-1:0] n_log;
  logic pass_go;
  logic final_go;

  // answers of the crc unit
  logic answer;
  logic answer_inner;
  logic answer_unit;
  logic answer_go;
  logic abort_go;
  logic bit_go;
  logic copy_go;
  logic resume;

  // sequencer
  logic step_valid;
  logic step_wait;
  logic step_go;
  step_t step;

  // tree datapath
  logic leaf_valid;
  logic leaf_frozen;
  logic leaf_last;
  logic [ROLE_W-1:0] leaf_role;
  logic [LIST-1:0][LLR_W-1:0] leaf_llr;
  logic node_read;
  logic sum_valid;
  logic sum_first;
  logic sum_end;
  logic sum_done;
  logic [LIST-1:0][NODE_SUM_W-1:0] sum_neg;
  logic [LIST-1:0][NODE_SUM_W-1:0] sum_pos;
  logic [NODE_SUM_W-1:0] sum_mag;
  logic [A_MAX-1:0] final_payload;

  // node decoded whole, described by the sequencer from its read step on
  node_class_e node_class;
  logic [STAGE_W-1:0] node_log;
  logic [LEAF_W-1:0] node_first;
  logic [LEAF_W-1:0] node_last;
  logic node_final;
  logic [NODE_BITS_MAX-1:0][ROLE_W-1:0] node_roles;
  logic [NODE_BITS_W-1:0] node_count;
  logic node_busy_r;
  logic node_rate0;
  logic node_ranked;

  // rate-1 and spc nodes
  logic [LIST-1:0][NODE_BITS_MAX-1:0][LLR_W-1:0] node_llr;
  logic load_req;
  logic load_go;
  logic load_wait_r;
  logic inner_r;
  logic batch_r;
  logic node_upd_valid;
  logic node_upd_fork;
  logic [LIST-1:0][PM_W-1:0] node_pen0;
  logic [LIST-1:0][PM_W-1:0] node_pen1;
  logic node_done;
  logic [LIST-1:0][NODE_BITS_MAX-1:0] node_beta;
  logic [LIST-1:0][NODE_BITS_MAX-1:0] node_info;
  logic [NODE_BITS_W-1:0] node_bits_count;
  logic [LLR_W-2:0] node_least_mag;
  logic bits_valid_r;
  logic [NODE_BITS_W-1:0] bits_count_r;
  logic [LIST-1:0][NODE_BITS_MAX-1:0] bits_r;

  // sorter and crc interface
  logic upd_valid_r;
  logic upd_fork_r;
  logic upd_info_r;
  logic upd_check_r;
  logic [LIST-1:0][PM_W-1:0] pen0_r;
  logic [LIST-1:0][PM_W-1:0] pen1_r;
  logic [LIST-1:0] hard_r;
  logic [LIST-1:0] rep_hard;
  logic [ROLE_W-1:0] upd_role_r;
  logic fork_wait_r;
  logic fork_last_r;
  logic [1:0] end_cnt_r;
  logic end_r;
  logic [K_W-1:0] depth_r;
  logic result_valid_r;
  pass_result_t result_r;
  logic [PM_W-1:0] abort_metric_r;
  logic [K_W-1:0] abort_depth_r;

  // llr magnitudes of lane 0 over the frozen leaves of the next check
  logic [LLR_W-2:0] leaf_mag_r;
  logic [PM_W-1:0] node_mag_r;
  logic frozen_upd;
  logic [PM_W-1:0] check_mag;

  // metric line
  logic plain_seen_r;
  logic chk_in;
  logic line_busy;
  logic line_done_check;
  logic line_in_line;
  logic line_armed;
  logic line_cross;
  logic line_go;
  logic line_hit;
  logic [PM_W-1:0] line_metric;
  logic [K_W-1:0] line_depth;
  logic line_stop;
  logic line_done;

  assign n_log = cfg_r.code.n_log;
  assign lane_on = active_r & live_r;
  assign pass_go = i_pass_valid && pass_ready_r;
  assign final_go = (state_r == S_FINAL) && i_final_valid;

  // an answer ends a leaf fork, a repetition node or the bits of a rate-1 or spc node, or it
  // answers a fork inside such a node, which copies paths and is neither checked nor aborted
  assign answer = (state_r == S_RUN) && i_upd_valid;
  assign answer_inner = answer && inner_r;
  assign answer_unit = answer && !inner_r;
  assign answer_go = answer_unit && !i_abort && !line_stop;
  assign abort_go = answer_unit && i_abort && !line_stop;
  assign bit_go = answer_go && !batch_r;
  assign copy_go = bit_go || (answer_inner && !line_stop);

  assign node_rate0 = node_busy_r && node_class == NODE_RATE0;
  assign node_ranked = node_class == NODE_RATE1 || node_class == NODE_SPC;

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
          if (line_done) state_r <= S_RESULT;
          else if (abort_go) state_r <= S_ABORT;
          else if ((answer_go && (node_busy_r ? node_final : fork_last_r))
              || (end_cnt_r == 2'd1 && !line_stop))
            state_r <= S_FINAL;
          if (answer_go || answer_inner) live_r <= i_live;
        end
        S_FINAL: begin
          if (i_final_valid) state_r <= S_RESULT;
        end
        S_ABORT: begin
          if (line_done_check) state_r <= S_RESULT;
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
      .o_node_idx  (o_node_idx),
      .i_node_class(i_node_class),
      .o_step_valid(step_valid),
      .o_step_wait (step_wait),
      .o_step      (step),
      .i_step_go   (step_go),
      .o_node_class(node_class),
      .o_node_log  (node_log),
      .o_node_first(node_first),
      .o_node_last (node_last),
      .o_node_final(node_final),
      .o_node_roles(node_roles),
      .o_node_count(node_count)
  );

  // issue stage: a step held behind a leaf or node leaves once that is decided
  assign resume  = answer_go || (upd_valid_r && upd_check_r && node_rate0);
  assign step_go = (state_r == S_RUN) && step_valid && !line_stop && (!step_wait || resume);

  // node in progress, from its read step until it is decided
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) node_busy_r <= 1'b0;
    else if (pass_go) node_busy_r <= 1'b0;
    else if (step_go && step.node) node_busy_r <= 1'b1;
    else if (resume) node_busy_r <= 1'b0;
  end

  // a frozen leaf whose update is in flight is checked before any node
  assign frozen_upd = upd_valid_r && upd_check_r && !node_rate0;

  ht_sclpath u_path (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_load        (pass_go),
      .i_run         (state_r == S_RUN),
      .i_n_log       (n_log),
      .i_bank        (cfg_r.bank),
      .i_a           (cfg_r.code.a),
      .i_active      (active_r),
      .i_lane_on     (lane_on),
      .i_live        (i_live),
      .i_step_go     (step_go),
      .i_step        (step),
      .i_node_busy   (node_busy_r),
      .i_node_class  (node_class),
      .i_node_log    (node_log),
      .i_node_first  (node_first),
      .i_node_last   (node_last),
      .i_node_roles  (node_roles),
      .i_node_count  (node_count),
      .o_ch_rd_en    (o_ch_rd_en),
      .o_ch_rd_bank  (o_ch_rd_bank),
      .o_ch_rd_row   (o_ch_rd_row),
      .i_ch_rd_data  (i_ch_rd_data),
      .o_leaf_valid  (leaf_valid),
      .o_leaf_frozen (leaf_frozen),
      .o_leaf_last   (leaf_last),
      .o_leaf_role   (leaf_role),
      .o_leaf_llr    (leaf_llr),
      .o_node_read   (node_read),
      .o_node_llr    (node_llr),
      .o_sum_valid   (sum_valid),
      .o_sum_first   (sum_first),
      .o_sum_end     (sum_end),
      .o_sum_neg     (sum_neg),
      .o_sum_pos     (sum_pos),
      .o_sum_mag     (sum_mag),
      .i_copy        (copy_go),
      .i_parent      (i_upd_parent),
      .i_bit_valid   (bit_go),
      .i_bit         (i_upd_bit),
      .i_zero        (upd_valid_r && upd_check_r && node_rate0),
      .i_node_done   (node_done),
      .i_node_beta   (node_beta),
      .i_node_info   (node_info),
      .i_final_lane  (i_final_lane),
      .o_payload     (final_payload),
      .i_lane_gate_en(i_lane_gate_en),
      .i_pe_gate_en  (i_pe_gate_en)
  );

  assign sum_done = sum_valid && sum_end;

  // rate-1 and spc nodes start once no earlier check can still stop the pass
  assign load_req = (node_read && node_ranked) || load_wait_r;
  assign load_go = load_req && (state_r == S_RUN) && !line_stop && !line_busy && !plain_seen_r
      && !(upd_valid_r && upd_check_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_wait_r <= 1'b0;
      inner_r <= 1'b0;
      batch_r <= 1'b0;
      bits_valid_r <= 1'b0;
      bits_count_r <= '0;
      bits_r <= '0;
    end else if (pass_go) begin
      load_wait_r <= 1'b0;
      inner_r <= 1'b0;
      batch_r <= 1'b0;
      bits_valid_r <= 1'b0;
    end else begin
      load_wait_r  <= load_req && !load_go;
      bits_valid_r <= node_done;
      if (node_done) begin
        bits_count_r <= node_bits_count;
        bits_r <= node_info;
      end

      if (load_go) inner_r <= 1'b1;
      else if (node_done) inner_r <= 1'b0;

      if (node_done) batch_r <= 1'b1;
      else if (answer_unit) batch_r <= 1'b0;
    end
  end

  ht_sclnode u_node (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_load       (load_go),
      .i_class      (node_class),
      .i_size_log   (node_log[2:0]),
      .i_list8      (cfg_r.list8),
      .i_lane_on    (lane_on),
      .i_llr        (node_llr),
      .o_upd_valid  (node_upd_valid),
      .o_upd_fork   (node_upd_fork),
      .o_upd_pen0   (node_pen0),
      .o_upd_pen1   (node_pen1),
      .i_fork_valid (answer_inner),
      .i_fork_parent(i_upd_parent),
      .i_fork_bit   (i_upd_bit),
      .i_fork_live  (i_live),
      .o_done       (node_done),
      .o_beta       (node_beta),
      .o_info       (node_info),
      .o_info_count (node_bits_count),
      .o_least_mag  (node_least_mag)
  );

  // hard decision of a repetition node, child 1 pays less
  localparam bit REP_ONE_CHUNK = step_chunks(REP_MAX_LOG) == 1;

  if (REP_ONE_CHUNK) begin : g_rep_one
    always_comb begin
      for (int l = 0; l < LIST; l++) rep_hard[l] = sum_pos[l] < sum_neg[l];
    end
  end else begin : g_rep_chunks
    always_comb begin
      for (int l = 0; l < LIST; l++) begin
        rep_hard[l] = (sum_first ? '0 : pen1_r[l]) + PM_W'(sum_pos[l])
            < (sum_first ? '0 : pen0_r[l]) + PM_W'(sum_neg[l]);
      end
    end
  end

  // updates to the sorter: a leaf, an update of ht_sclnode, or a node once its last chunk is summed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_valid_r <= 1'b0;
      upd_fork_r <= 1'b0;
      upd_info_r <= 1'b0;
      upd_check_r <= 1'b0;
      pen0_r <= '0;
      pen1_r <= '0;
      hard_r <= '0;
      upd_role_r <= '0;
      fork_wait_r <= 1'b0;
      fork_last_r <= 1'b0;
      end_cnt_r <= '0;
      end_r <= 1'b0;
      depth_r <= '0;
    end else begin
      upd_valid_r <= (leaf_valid || sum_done || node_upd_valid) && (state_r == S_RUN) && !line_stop;
      if (leaf_valid) begin
        upd_fork_r  <= !leaf_frozen;
        upd_info_r  <= !leaf_frozen;
        upd_check_r <= leaf_frozen;
        upd_role_r  <= leaf_role;
        for (int l = 0; l < LIST; l++) begin
          pen0_r[l] <= (lane_on[l] && leaf_llr[l][LLR_W-1]) ? PM_W'(leaf_llr[l][LLR_W-2:0]) : '0;
          pen1_r[l] <= (lane_on[l] && !leaf_frozen && !leaf_llr[l][LLR_W-1])
              ? PM_W'(leaf_llr[l][LLR_W-2:0]) : '0;
          hard_r[l] <= lane_on[l] && leaf_llr[l][LLR_W-1] && leaf_llr[l][LLR_W-2:0] != '0;
        end
        fork_last_r <= leaf_last;
      end else if (node_upd_valid) begin
        upd_fork_r <= node_upd_fork;
        upd_info_r <= 1'b0;
        upd_check_r <= 1'b0;
        pen0_r <= node_pen0;
        pen1_r <= node_pen1;
        hard_r <= '0;
      end else if (sum_valid) begin
        upd_fork_r  <= node_class == NODE_REP;
        upd_info_r  <= node_class == NODE_REP;
        upd_check_r <= node_class == NODE_RATE0;
        upd_role_r  <= node_roles[0];
        for (int l = 0; l < LIST; l++) begin
          pen0_r[l] <= !lane_on[l] ? '0 : (sum_first ? '0 : pen0_r[l]) + PM_W'(sum_neg[l]);
          pen1_r[l] <= (!lane_on[l] || node_class != NODE_REP) ? '0
              : (sum_first ? '0 : pen1_r[l]) + PM_W'(sum_pos[l]);
          hard_r[l] <= lane_on[l] && node_class == NODE_REP && rep_hard[l];
        end
      end

      if ((upd_valid_r && upd_fork_r) || bits_valid_r) fork_wait_r <= 1'b1;
      else if (i_upd_valid) fork_wait_r <= 1'b0;

      if (((leaf_valid && leaf_frozen && leaf_last)
          || (sum_done && node_class == NODE_RATE0 && node_final))
          && (state_r == S_RUN) && !line_stop)
        end_cnt_r <= 2'(END_DELAY);
      else if (end_cnt_r != '0) end_cnt_r <= end_cnt_r - 2'd1;
      end_r <= (answer_go && (node_busy_r ? node_final : fork_last_r))
          || (end_cnt_r == 2'd1 && !line_stop);

      if (pass_go) depth_r <= '0;
      else if (answer_go) depth_r <= i_depth;
    end
  end

  // magnitudes of lane 0 before its fork, registered with the update they belong to and presented
  // to the line in the cycle before their check
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      leaf_mag_r <= '0;
      node_mag_r <= '0;
    end else begin
      if (leaf_valid) leaf_mag_r <= leaf_llr[0][LLR_W-2:0];
      if (sum_valid) node_mag_r <= (sum_first ? '0 : node_mag_r) + PM_W'(sum_mag);
    end
  end

  // a frozen leaf gives its magnitude, rate-0 and repetition nodes the sum over the node, an spc
  // node its least reliable magnitude, and information leaves and rate-1 nodes nothing
  always_comb begin
    check_mag = '0;
    if (frozen_upd) begin
      check_mag = PM_W'(leaf_mag_r);
    end else if (node_busy_r) begin
      unique case (node_class)
        NODE_RATE0, NODE_REP: check_mag = node_mag_r;
        NODE_SPC: check_mag = PM_W'(node_least_mag);
        default: ;
      endcase
    end
  end

  // metric line, one check at the end of every leaf and node once its metrics show
  assign chk_in = (state_r == S_RUN) && (plain_seen_r || answer_unit);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) plain_seen_r <= 1'b0;
    else plain_seen_r <= upd_valid_r && upd_check_r;
  end

  // states in which a crossing ends the pass
  assign line_armed = state_r == S_RUN || state_r == S_FINAL;

  ht_sclline u_line (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_load        (pass_go),
      .i_line        (i_pass_cfg.line),
      .i_rerun_offset(i_pass_cfg.rerun_offset),
      .i_enable      (line_armed),
      .i_mag         (check_mag),
      .i_mu          (cfg_r.mu),
      .i_check       (chk_in),
      .i_check_abort (!plain_seen_r && i_abort),
      .i_check_depth (plain_seen_r ? depth_r : i_depth),
      .i_pm          (i_pm),
      .i_live        (i_live),
      .o_busy        (line_busy),
      .o_done        (line_done_check),
      .o_in_line     (line_in_line),
      .o_cross       (line_cross),
      .o_hit         (line_hit),
      .o_metric      (line_metric),
      .o_depth       (line_depth)
  );

  // the first crossing stops the walk, a fork in flight still completes
  assign line_go = line_cross && line_armed;
  assign line_stop = line_go || line_hit;
  assign line_done = (state_r == S_RUN) && line_stop && !upd_valid_r
      && (!fork_wait_r || i_upd_valid);

  // result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= 1'b0;
      result_r <= '0;
      abort_metric_r <= '0;
      abort_depth_r <= '0;
    end else begin
      if (abort_go) begin
        abort_metric_r <= i_pm[0];
        abort_depth_r  <= i_depth;
      end

      if ((state_r == S_ABORT) && line_done_check) begin
        result_valid_r <= 1'b1;
        result_r <= '0;
        result_r.crc_abort <= 1'b1;
        result_r.in_line <= line_in_line;
        result_r.metric <= abort_metric_r;
        result_r.depth <= abort_depth_r;
      end else if (line_done || (final_go && line_stop)) begin
        result_valid_r <= 1'b1;
        result_r <= '0;
        result_r.line_abort <= 1'b1;
        result_r.in_line <= line_in_line;
        result_r.metric <= line_metric;
        result_r.depth <= line_depth;
      end else if (final_go) begin
        result_valid_r <= 1'b1;
        result_r <= '0;
        result_r.found <= i_final_found;
        result_r.in_line <= line_in_line;
        result_r.metric <= i_final_metric;
        result_r.depth <= depth_r;
        if (i_final_found) begin
          result_r.rnti_idx <= i_final_rnti_idx;
          result_r.payload  <= final_payload;
        end
      end else if (result_valid_r && i_result_ready) begin
        result_valid_r <= 1'b0;
      end
    end
  end

  assign o_pass_ready = pass_ready_r;
  assign o_result_valid = result_valid_r;
  assign o_result = result_r;
  assign o_tab_bank = cfg_r.bank;

  assign o_sort_start = start_r;
  assign o_sort_list8 = cfg_r.list8;
  assign o_upd_valid = upd_valid_r;
  assign o_upd_fork = upd_fork_r;
  assign o_upd_role = upd_role_r;
  assign o_upd_info = upd_info_r;
  assign o_upd_pen0 = pen0_r;
  assign o_upd_pen1 = pen1_r;
  assign o_upd_hard = hard_r;

  assign o_crc_start = start_r;
  assign o_crc_a = cfg_r.code.a;
  assign o_crc_rnti_count = cfg_r.rnti_count;
  assign o_crc_rnti = cfg_r.rnti;
  assign o_crc_init = crc_init_r;
  assign o_end = end_r;

  assign o_bits_valid = bits_valid_r;
  assign o_bits_count = bits_count_r;
  assign o_bits_roles = node_roles;
  assign o_bits = bits_r;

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
      i_upd_valid |-> !leaf_valid && !node_read && !upd_valid_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_end |-> !fork_wait_r);

  // a node holds the walk until it is decided, and its sums never meet a leaf update
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      node_busy_r && step_go |-> step.node || resume);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      node_read |-> node_busy_r && (step_wait || !step_valid));

  // a repetition node is summed in one chunk where its hard decision skips the running sums
  if (REP_ONE_CHUNK) begin : g_rep_one_check
    a_rep_one_chunk :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        sum_valid && node_class == NODE_REP |-> sum_first && sum_end);
  end

  // every check is settled before a fork answer, so a crc abort never hides an earlier crossing
  a_line_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(plain_seen_r && i_upd_valid));
  a_line_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_valid |-> !line_busy);

  // after a crossing nothing new is issued and the pass ends once the sorter is idle
  a_line_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      line_hit && state_r != S_IDLE |-> !o_upd_valid && !o_end);
  a_line_walk_stops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      line_hit && state_r == S_RUN |-> !step_valid);
  a_line_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && o_result.line_abort |-> !o_result.found && !o_result.crc_abort
          && o_result.rnti_idx == '0 && o_result.payload == '0);
  a_result_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_RESULT |-> !i_upd_valid && !o_upd_valid && !o_end);
  a_abort_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_ABORT |-> !o_upd_valid && !o_end && !step_go);

  // a rate-1 or spc node runs alone, and its bits wait for no check
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inner_r || batch_r |-> node_busy_r && node_ranked && !line_busy && !line_hit);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) node_upd_valid |-> inner_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      node_done |-> inner_r && node_bits_count == node_count);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bits_valid |-> !o_upd_valid && !fork_wait_r);

  // pass bound: cycles after each tree step until the next step or the result
  localparam int BOUND_FIRST = 4;
  localparam int BOUND_WRITE = 2;
  localparam int BOUND_INFO = 7;
  localparam int BOUND_RATE0 = 5;
  localparam int BOUND_REP = 9;
  localparam int BOUND_RANKED = 13;
  localparam int BOUND_FORK = 6;
  localparam int BOUND_FROZEN_END = 8;
  localparam int BOUND_RATE0_END = 6;
  localparam int BOUND_ANSWER_END = 4;
  localparam int BOUND_STOP = 4;

  // frozen and information leaves each stand for a share of every node that replaces them
  localparam int BOUND_FROZEN_LEAF = 3;
  localparam int BOUND_INFO_L2 = 10;
  localparam int BOUND_INFO_L8 = 13;
  localparam int BOUND_END = 13;

  typedef logic [STEP_CHUNK_W-1:0] bound_chunk_t[2**STAGE_W];

  function automatic bound_chunk_t bound_last_chunks();
    bound_chunk_t table_out;
    for (int k = 0; k < 2 ** STAGE_W; k++) begin
      table_out[k] = (k >= 1 && k <= NMAX_LOG) ? STEP_CHUNK_W'(step_chunks(k) - 1) : '0;
    end
    return table_out;
  endfunction

  // cycles of the steps above the leaves when every node is walked
  function automatic int bound_walk(int n);
    int cycles = 0;
    for (int k = 2; k <= n; k++) cycles += (2 ** (n - k + 1)) * (step_chunks(k) + 1);
    return cycles;
  endfunction

  localparam bound_chunk_t BOUND_LAST_CHUNK = bound_last_chunks();

  logic bound_spc;
  logic bound_final;
  logic [3:0] bound_forks;
  logic [7:0] bound_node;
  logic [7:0] bound_step;
  logic bound_busy_r;
  logic [7:0] bound_since_r;
  logic [7:0] bound_allow_r;
  int unsigned bound_cycles_r;
  int unsigned bound_pass;

  assign bound_spc   = node_class == NODE_SPC;
  assign bound_final = node_final;

  always_comb begin
    logic [4:0] size;
    logic [4:0] limit;
    size  = 5'd1 << node_log;
    limit = cfg_r.list8 ? 5'(LIST) : 5'd2;
    if (!bound_spc) limit = limit - 5'd1;
    bound_forks = 4'((size < limit) ? size : limit) - (bound_spc ? 4'd1 : 4'd0);
    unique case (node_class)
      NODE_RATE0: bound_node = 8'(BOUND_RATE0) + (bound_final ? 8'(BOUND_RATE0_END) : 8'd0);
      NODE_REP:   bound_node = 8'(BOUND_REP) + (bound_final ? 8'(BOUND_ANSWER_END) : 8'd0);
      default: begin
        bound_node = 8'(BOUND_RANKED) + 8'(BOUND_FORK) * 8'(bound_forks)
            + (bound_spc ? 8'd1 : 8'd0) + (bound_final ? 8'(BOUND_ANSWER_END) : 8'd0);
      end
    endcase
    if (step.chunk != BOUND_LAST_CHUNK[step.stage]) bound_step = 8'd1;
    else if (step.node) bound_step = bound_node;
    else if (step.stage == STAGE_W'(1) && step.frozen)
      bound_step = 8'd1 + (step.last ? 8'(BOUND_FROZEN_END) : 8'd0);
    else if (step.stage == STAGE_W'(1))
      bound_step = 8'(BOUND_INFO) + (step.last ? 8'(BOUND_ANSWER_END) : 8'd0);
    else bound_step = 8'(BOUND_WRITE);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bound_busy_r   <= 1'b0;
      bound_since_r  <= '0;
      bound_allow_r  <= '0;
      bound_cycles_r <= 0;
    end else begin
      if (pass_go) bound_busy_r <= 1'b1;
      else if (o_result_valid) bound_busy_r <= 1'b0;

      if (pass_go) bound_cycles_r <= 1;
      else if (bound_busy_r && !o_result_valid) bound_cycles_r <= bound_cycles_r + 1;

      if (pass_go) begin
        bound_since_r <= '0;
        bound_allow_r <= 8'(BOUND_FIRST);
      end else if (step_go) begin
        bound_since_r <= '0;
        bound_allow_r <= bound_step;
      end else if (abort_go || line_go) begin
        bound_since_r <= '0;
        bound_allow_r <= 8'(BOUND_STOP);
      end else if (bound_busy_r && bound_since_r != '1) begin
        bound_since_r <= bound_since_r + 1'b1;
      end
    end
  end

  // cycles from the pass handshake to the result, by N, K and the list size
  assign bound_pass = BOUND_FIRST + BOUND_END + bound_walk(
      int'(n_log)
  ) + BOUND_FROZEN_LEAF * ((1 << n_log) - int'(cfg_r.code.k)) +
      (cfg_r.list8 ? BOUND_INFO_L8 : BOUND_INFO_L2) * int'(cfg_r.code.k);

  a_step_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bound_busy_r && !o_result_valid |-> bound_since_r < bound_allow_r);
  a_pass_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bound_busy_r && o_result_valid |-> bound_cycles_r <= bound_pass);
`endif

endmodule
