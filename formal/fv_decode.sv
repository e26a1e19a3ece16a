// the lemmas and step allowances are proved by decode.step, the lemmas of the information count
// by decode.info, and decode.pass assumes both
`ifdef FV_PASS
`define LEMMA assume
`define INFO_LEMMA assume
`elsif FV_INFO
`define LEMMA assume
`define INFO_LEMMA assert
`else
`define LEMMA assert
`endif

module fv_decode
  import ht_pkg::*;
  import ht_scl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                                    i_pass_valid,
    input pass_cfg_t                               i_pass_cfg,
    input logic                                    i_result_ready,
    input logic         [                NMAX-1:0] i_frozen,
    input role_window_t                            i_roles,
    input logic         [               CRC_W-1:0] i_crc_init,
    input logic         [1:0][BANK_ROW_LLRS-1:0][LLR_W-1:0] i_ch_rd_data
);

  // first cycle in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // core, sorter and crc unit as wired in the top level
  logic pass_ready;
  logic result_valid;
  pass_result_t result;
  logic ch_rd_en;
  logic ch_rd_bank;
  logic [1:0][BANK_ROW_W-1:0] ch_rd_row;
  logic tab_bank;
  logic [FRZ_ROW_W-1:0] frz_row;
  logic [FRZ_ROW_BITS-1:0] frz_bits;
  logic [ROLE_W-1:0] role_idx;
  role_window_t roles;
  logic [NODE_W-1:0] node_idx;
  node_class_e node_class;
  logic sort_start;
  logic sort_list8;
  logic upd_valid;
  logic upd_fork;
  logic [LIST-1:0][PM_W-1:0] upd_pen0;
  logic [LIST-1:0][PM_W-1:0] upd_pen1;
  logic [LIST-1:0] upd_hard;
  logic [ROLE_W-1:0] upd_role;
  logic upd_info;
  logic [LIST-1:0][PM_W-1:0] pm;
  logic crc_start;
  logic [A_W-1:0] crc_a;
  logic [RNTI_COUNT_W-1:0] crc_rnti_count;
  logic [RNTI_MAX-1:0][RNTI_W-1:0] crc_rnti;
  logic [CRC_W-1:0] crc_init;
  logic bits_valid;
  logic [NODE_BITS_W-1:0] bits_count;
  logic [NODE_BITS_MAX-1:0][ROLE_W-1:0] bits_roles;
  logic [LIST-1:0][NODE_BITS_MAX-1:0] bits;
  logic dec_end;
  logic crc_upd_valid;
  logic [LIST-1:0][LIST_W-1:0] crc_upd_parent;
  logic [LIST-1:0] crc_upd_bit;
  logic [LIST-1:0] live;
  logic crc_abort;
  logic [K_W-1:0] crc_depth;
  logic final_valid;
  logic final_found;
  logic [LIST_W-1:0] final_lane;
  logic [RNTI_IDX_W-1:0] final_rnti_idx;
  logic [PM_W-1:0] final_metric;
  logic sel_valid;
  logic sel_fork;
  logic [LIST-1:0][LIST_W-1:0] sel_parent;
  logic [LIST-1:0] sel_bit;
  logic [LIST-1:0] sel_live;
  logic [ROLE_W-1:0] sel_role;
  logic sel_info;

  ht_sclcore u_core (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_pass_valid    (i_pass_valid),
      .o_pass_ready    (pass_ready),
      .i_pass_cfg      (i_pass_cfg),
      .o_result_valid  (result_valid),
      .i_result_ready  (i_result_ready),
      .o_result        (result),
      .o_ch_rd_en      (ch_rd_en),
      .o_ch_rd_bank    (ch_rd_bank),
      .o_ch_rd_row     (ch_rd_row),
      .i_ch_rd_data    (i_ch_rd_data),
      .o_tab_bank      (tab_bank),
      .o_frz_row       (frz_row),
      .i_frz_bits      (frz_bits),
      .o_role_idx      (role_idx),
      .i_roles         (roles),
      .o_node_idx      (node_idx),
      .i_node_class    (node_class),
      .i_crc_init      (i_crc_init),
      .o_sort_start    (sort_start),
      .o_sort_list8    (sort_list8),
      .o_upd_valid     (upd_valid),
      .o_upd_fork      (upd_fork),
      .o_upd_pen0      (upd_pen0),
      .o_upd_pen1      (upd_pen1),
      .o_upd_hard      (upd_hard),
      .o_upd_role      (upd_role),
      .o_upd_info      (upd_info),
      .i_pm            (pm),
      .o_crc_start     (crc_start),
      .o_crc_a         (crc_a),
      .o_crc_rnti_count(crc_rnti_count),
      .o_crc_rnti      (crc_rnti),
      .o_crc_init      (crc_init),
      .o_bits_valid    (bits_valid),
      .o_bits_count    (bits_count),
      .o_bits_roles    (bits_roles),
      .o_bits          (bits),
      .o_end           (dec_end),
      .i_upd_valid     (crc_upd_valid),
      .i_upd_parent    (crc_upd_parent),
      .i_upd_bit       (crc_upd_bit),
      .i_live          (live),
      .i_abort         (crc_abort),
      .i_depth         (crc_depth),
      .i_final_valid   (final_valid),
      .i_final_found   (final_found),
      .i_final_lane    (final_lane),
      .i_final_rnti_idx(final_rnti_idx),
      .i_final_metric  (final_metric),
      .i_lane_gate_en  ('1),
      .i_pe_gate_en    ('1)
  );

  ht_pmsort u_sort (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (sort_start),
      .i_list8     (sort_list8),
      .i_upd_valid (upd_valid),
      .i_upd_fork  (upd_fork),
      .i_upd_pen0  (upd_pen0),
      .i_upd_pen1  (upd_pen1),
      .i_upd_hard  (upd_hard),
      .i_upd_role  (upd_role),
      .i_upd_info  (upd_info),
      .i_live      (live),
      .o_sel_valid (sel_valid),
      .o_sel_fork  (sel_fork),
      .o_sel_parent(sel_parent),
      .o_sel_bit   (sel_bit),
      .o_sel_live  (sel_live),
      .o_sel_role  (sel_role),
      .o_sel_info  (sel_info),
      .o_pm        (pm)
  );

  ht_crcsel u_crc (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (crc_start),
      .i_a             (crc_a),
      .i_rnti_count    (crc_rnti_count),
      .i_rnti          (crc_rnti),
      .i_crc_init      (crc_init),
      .i_sel_valid     (sel_valid),
      .i_sel_fork      (sel_fork),
      .i_sel_parent    (sel_parent),
      .i_sel_bit       (sel_bit),
      .i_sel_live      (sel_live),
      .i_sel_role      (sel_role),
      .i_sel_info      (sel_info),
      .i_pm            (pm),
      .i_bits_valid    (bits_valid),
      .i_bits_count    (bits_count),
      .i_bits_roles    (bits_roles),
      .i_bits          (bits),
      .i_end           (dec_end),
      .o_upd_valid     (crc_upd_valid),
      .o_upd_parent    (crc_upd_parent),
      .o_upd_bit       (crc_upd_bit),
      .o_live          (live),
      .o_abort         (crc_abort),
      .o_depth         (crc_depth),
      .o_final_valid   (final_valid),
      .o_final_found   (final_found),
      .o_final_lane    (final_lane),
      .o_final_rnti_idx(final_rnti_idx),
      .o_final_metric  (final_metric)
  );

  // code tables of the pass: a frozen set taken at the pass handshake, the node classes of
  // ht_frozen computed from it, and free roles
  logic pass_go;
  logic [NMAX-1:0] frozen_r;
  logic [N_LOG_W-1:0] n_log_r;
  logic [FRZ_ROW_BITS-1:0] frz_bits_r;
  node_class_e node_class_r;
  role_window_t roles_r;

  assign pass_go = i_pass_valid && pass_ready;

  // a pass comes in the cycle after a result is taken only as a rerun, which never follows a
  // line abort, as in ht_search_seq
  logic line_taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) line_taken_r <= 1'b0;
    else line_taken_r <= result_valid && i_result_ready && result.line_abort;
  end

  always_comb begin
    if (pass_go) assume (i_pass_cfg.code.n_log == N_LOG_W'(NMAX_LOG));
    if (line_taken_r) assume (!i_pass_valid);
  end

  typedef struct packed {
    logic rate0;
    logic rate1;
    logic rep;
    logic spc;
  } flags_t;

  flags_t [2*NMAX-1:1] flags;
  node_class_e [2*NMAX-1:1] classes;

  always_comb begin
    for (int v = 2 * NMAX - 1; v >= 1; v--) begin
      if (v >= NMAX) begin
        flags[v] = '{
            rate0: frozen_r[v-NMAX],
            rate1: !frozen_r[v-NMAX],
            rep: !frozen_r[v-NMAX],
            spc: frozen_r[v-NMAX]
        };
      end else begin
        flags[v].rate0 = flags[2*v].rate0 && flags[2*v+1].rate0;
        flags[v].rate1 = flags[2*v].rate1 && flags[2*v+1].rate1;
        flags[v].rep = flags[2*v].rate0 && flags[2*v+1].rep;
        flags[v].spc = flags[2*v].spc && flags[2*v+1].rate1;
      end
      classes[v] = flags[v].rate0 ? NODE_RATE0 : flags[v].rate1 ? NODE_RATE1
          : flags[v].rep ? NODE_REP : flags[v].spc ? NODE_SPC : NODE_GENERAL;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frozen_r <= '0;
      frz_bits_r <= '0;
      node_class_r <= NODE_GENERAL;
      roles_r <= '0;
    end else begin
      if (pass_go) frozen_r <= i_frozen;
      frz_bits_r <= frozen_r[frz_row*FRZ_ROW_BITS+:FRZ_ROW_BITS];
      node_class_r <= (node_idx == '0) ? NODE_GENERAL : classes[node_idx];
      roles_r <= i_roles;
    end
  end

  // frozen row of the previous cycle, for the lemmas of the table windows
  logic [FRZ_ROW_W-1:0] frz_row_past_r;
  logic pass_go_past_r;

  logic [NODE_W-1:0] node_idx_past_r;

  logic run_past_r;

  always_ff @(posedge i_clk) begin
    frz_row_past_r <= frz_row;
    node_idx_past_r <= node_idx;
    pass_go_past_r <= i_rst_n && pass_go;
    run_past_r <= i_rst_n;
  end

  // row that a reload of the frozen windows fetches: the first after the pass load, else the row
  // after the node taken
  logic [FRZ_ROW_W-1:0] reload_row;

  assign reload_row = u_core.u_seq.load_busy_r ? '0
      : FRZ_ROW_W'((u_core.u_seq.node_last_r + 1'b1) >> 4);

  assign frz_bits = frz_bits_r;
  assign node_class = node_class_r;
  assign roles = roles_r;

  // pass length
  logic list8_r;
  logic [K_W-1:0] info_count;
  logic busy_r;
  logic [11:0] cycles_r;

  always_comb begin
    info_count = '0;
    for (int i = 0; i < NMAX; i++) info_count = info_count + K_W'(!frozen_r[i]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      cycles_r <= '0;
      list8_r <= 1'b0;
    end else begin
      if (pass_go) begin
        busy_r <= 1'b1;
        cycles_r <= '0;
        list8_r <= i_pass_cfg.list8;
      end else if (result_valid) begin
        busy_r <= 1'b0;
      end else if (busy_r && cycles_r != '1) begin
        cycles_r <= cycles_r + 1'b1;
      end
    end
  end

  // cycles a pass may take after each step it issues, until the next step or its result
  localparam int FIRST_STEP = 4;
  localparam int CHUNK_STEP = 1;
  localparam int WRITE_STEP = 2;
  localparam int FROZEN_LEAF = 1;
  localparam int INFO_LEAF = 7;
  localparam int RATE0_NODE = 5;
  localparam int REP_NODE = 9;
  localparam int RANKED_NODE = 13;
  localparam int NODE_FORK = 6;
  localparam int FROZEN_END = 8;
  localparam int RATE0_END = 6;
  localparam int ANSWER_END = 4;
  localparam int STOP_END = 4;

  typedef logic [STEP_CHUNK_W-1:0] chunk_table_t[2**STAGE_W];

  function automatic chunk_table_t last_chunks();
    chunk_table_t table_out;
    for (int k = 0; k < 2 ** STAGE_W; k++) begin
      table_out[k] = (k >= 1 && k <= NMAX_LOG) ? STEP_CHUNK_W'(step_chunks(k) - 1) : '0;
    end
    return table_out;
  endfunction

  localparam chunk_table_t LAST_CHUNK = last_chunks();

  logic step_go;
  step_t step;
  logic stop_go;
  logic node_final;
  logic node_spc;
  logic [3:0] node_forks;
  logic [7:0] node_load_rest;
  logic [7:0] step_allow;
  logic [7:0] since_r;
  logic [7:0] allow_r;

  assign step_go = u_core.step_go;
  assign step = u_core.step;
  assign stop_go = u_core.abort_go || u_core.line_go;
  assign node_final = u_core.node_final;
  assign node_spc = u_core.node_class == NODE_SPC;

  // forks of a rate-1 or spc node, min(L - 1, 2^s) or min(L, 2^s) - 1, and the cycles from
  // its load to the answer of its bits
  always_comb begin
    logic [4:0] size;
    logic [4:0] limit;
    size = 5'd1 << u_core.node_log;
    limit = u_core.cfg_r.list8 ? 5'd8 : 5'd2;
    if (!node_spc) limit = limit - 5'd1;
    node_forks = 4'((size < limit) ? size : limit) - (node_spc ? 4'd1 : 4'd0);
    node_load_rest = 8'd7 + 8'(NODE_FORK) * 8'(node_forks) + (node_spc ? 8'd1 : 8'd0);
  end

  logic [7:0] node_allow;

  always_comb begin
    unique case (u_core.node_class)
      NODE_RATE0: node_allow = 8'(RATE0_NODE) + (node_final ? 8'(RATE0_END) : 8'd0);
      NODE_REP: node_allow = 8'(REP_NODE) + (node_final ? 8'(ANSWER_END) : 8'd0);
      default: begin
        node_allow = 8'(RANKED_NODE) + 8'(NODE_FORK) * 8'(node_forks) + (node_spc ? 8'd1 : 8'd0)
            + (node_final ? 8'(ANSWER_END) : 8'd0);
      end
    endcase
  end

  always_comb begin
    if (step.chunk != LAST_CHUNK[step.stage]) begin
      step_allow = 8'(CHUNK_STEP);
    end else if (step.node) begin
      step_allow = node_allow;
    end else if (step.stage == STAGE_W'(1)) begin
      if (step.frozen) step_allow = 8'(FROZEN_LEAF) + (step.last ? 8'(FROZEN_END) : 8'd0);
      else step_allow = 8'(INFO_LEAF) + (step.last ? 8'(ANSWER_END) : 8'd0);
    end else begin
      step_allow = 8'(WRITE_STEP);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_r <= '0;
      allow_r <= '0;
    end else if (pass_go) begin
      since_r <= '0;
      allow_r <= 8'(FIRST_STEP);
    end else if (step_go) begin
      since_r <= '0;
      allow_r <= step_allow;
    end else if (stop_go) begin
      since_r <= '0;
      allow_r <= 8'(STOP_END);
    end else if (busy_r && !result_valid && since_r != '1) begin
      since_r <= since_r + 1'b1;
    end
  end

  // most cycles left until the next step or the result, from the state of the pipelines; 255
  // marks a state that a pass never reaches
  localparam logic [7:0] NEVER = 8'hFF;

  logic [7:0] rest;
  logic [7:0] fork_rest;
  logic [7:0] batch_rest;
  logic [7:0] line_free;
  logic [7:0] unit_rest;
  logic [7:0] node_rest;
  logic p1_leaf;
  logic p1_node_end;
  logic p2_node_end;
  logic [7:0] inner_left;

  // the one fork or bit batch in flight, from the core register to the answer
  always_comb begin
    if (u_crc.upd_valid_r && !u_core.batch_r) fork_rest = 8'd0;
    else if (u_sort.sel_valid_r && u_sort.sel_fork_r) fork_rest = 8'd1;
    else if (u_sort.fork_compared_r) fork_rest = 8'd2;
    else if (u_sort.fork_summed_r) fork_rest = 8'd3;
    else if (u_core.upd_valid_r && u_core.upd_fork_r) fork_rest = 8'd4;
    else fork_rest = NEVER;

    if (u_crc.upd_valid_r && u_core.batch_r) batch_rest = 8'd0;
    else if (u_crc.check_valid_r) batch_rest = 8'd1;
    else if (u_crc.decode_valid_r) batch_rest = 8'd2;
    else if (u_core.bits_valid_r) batch_rest = 8'd3;
    else batch_rest = NEVER;

    // cycles until no line check is in flight
    if (u_core.upd_valid_r && u_core.upd_check_r) line_free = 8'd5;
    else if (u_core.plain_seen_r) line_free = 8'd4;
    else if (u_core.u_line.chk1_valid_r) line_free = 8'd3;
    else if (u_core.u_line.chk2_valid_r) line_free = 8'd2;
    else if (u_core.u_line.chk3_valid_r) line_free = 8'd1;
    else line_free = 8'd0;
  end

  assign p1_leaf = u_core.u_path.p1_valid_r && u_core.u_path.p1_step_r.stage == STAGE_W'(1)
      && !u_core.u_path.p1_step_r.node;
  assign p1_node_end = u_core.u_path.p1_valid_r && u_core.u_path.p1_step_r.node
      && u_core.u_path.p1_step_r.chunk == LAST_CHUNK[u_core.u_path.p1_step_r.stage];
  assign p2_node_end = u_core.u_path.p2_valid_r && u_core.u_path.p2_node_r
      && u_core.u_path.p2_end_r;
  logic p1_node_any;
  logic p2_node_any;

  assign p1_node_any = u_core.u_path.p1_valid_r && u_core.u_path.p1_step_r.node;
  assign p2_node_any = u_core.u_path.p2_valid_r && u_core.u_path.p2_node_r;
  assign inner_left = 8'(u_core.u_node.last_idx_r) - 8'(u_core.u_node.fork_idx_r);

  // a node decoded whole, until the answer that releases the step after it
  always_comb begin
    node_rest = NEVER;
    unique case (u_core.node_class)
      NODE_RATE0, NODE_REP: begin
        if (u_core.node_class == NODE_RATE0 && u_core.upd_valid_r && u_core.upd_check_r)
          node_rest = 8'd0;
        else if (u_core.u_path.sum_valid_r[1] && u_core.u_path.sum_end_r[1]) node_rest = 8'd1;
        else if (u_core.u_path.sum_valid_r[0] && u_core.u_path.sum_end_r[0]) node_rest = 8'd2;
        else if (p2_node_end) node_rest = 8'd3;
        else if (p1_node_end) node_rest = 8'd4;
        if (u_core.node_class == NODE_REP) begin
          if (fork_rest != NEVER) node_rest = fork_rest;
          else if (node_rest != NEVER) node_rest = node_rest + 8'd4;
        end
      end
      NODE_RATE1, NODE_SPC: begin
        if (batch_rest != NEVER) begin
          node_rest = batch_rest;
        end else if (u_core.u_node.done_r) begin
          node_rest = 8'd4;
        end else if (u_core.u_node.waiting_r && fork_rest != NEVER) begin
          node_rest = fork_rest + 8'd5 + 8'(NODE_FORK) * inner_left;
        end else if (u_core.u_node.waiting_r && u_core.u_node.upd_valid_r
            && u_core.u_node.upd_fork_r) begin
          node_rest = 8'd10 + 8'(NODE_FORK) * inner_left;
        end else if (u_core.u_node.pending_r) begin
          node_rest = 8'd11 + 8'(NODE_FORK) * (inner_left);
        end else if (u_core.u_node.cmp_r) begin
          node_rest = node_load_rest - 8'd2;
        end else if (u_core.u_node.load_r) begin
          node_rest = node_load_rest - 8'd1;
        end else if (p2_node_end || u_core.load_wait_r) begin
          node_rest = line_free + node_load_rest;
        end else if (p1_node_end) begin
          node_rest = ((line_free > 8'd1) ? line_free : 8'd1) + node_load_rest;
        end
      end
      default: node_rest = NEVER;
    endcase
  end

  // the leaf or node in flight that holds the walk, or the last one of the pass
  always_comb begin
    if (u_core.node_busy_r) begin
      unit_rest = node_rest;
      if (unit_rest != NEVER && node_final) begin
        unit_rest = unit_rest + ((u_core.node_class == NODE_RATE0) ? 8'(RATE0_END)
            : 8'(ANSWER_END));
      end
    end else if (fork_rest != NEVER) begin
      unit_rest = fork_rest;
      if (u_core.fork_last_r) unit_rest = unit_rest + 8'(ANSWER_END);
    end else if (u_core.leaf_valid) begin
      if (u_core.leaf_frozen) unit_rest = u_core.leaf_last ? 8'(FROZEN_END) - 8'd1 : 8'd0;
      else unit_rest = 8'd5 + (u_core.leaf_last ? 8'(ANSWER_END) : 8'd0);
    end else if (p1_leaf) begin
      if (u_core.u_path.p1_step_r.frozen) begin
        unit_rest = u_core.u_path.p1_step_r.last ? 8'(FROZEN_END) : 8'd1;
      end else begin
        unit_rest = 8'd6 + (u_core.u_path.p1_step_r.last ? 8'(ANSWER_END) : 8'd0);
      end
    end else begin
      unit_rest = NEVER;
    end
  end

  always_comb begin
    rest = NEVER;
    unique case (u_core.state_r)
      3'd1: begin
        if (stop_go) begin
          rest = 8'd0;
        end else if (u_core.line_stop) begin
          if (u_core.line_done) rest = 8'd0;
          else if (fork_rest != NEVER) rest = fork_rest;
          else if (u_core.upd_valid_r) rest = 8'd1;
        end else if (step_go) begin
          rest = 8'd0;
        end else if (u_core.u_seq.load_busy_r) begin
          rest = 8'd3 - 8'(u_core.u_seq.load_cnt_r);
        end else if (u_core.u_seq.step_valid_r && u_core.u_seq.step_gap_r) begin
          rest = 8'd1;
        end else if (u_core.end_cnt_r != '0) begin
          rest = 8'(u_core.end_cnt_r) + 8'd3;
        end else if (u_core.u_seq.step_wait_r || !u_core.u_seq.step_valid_r) begin
          rest = unit_rest;
        end
      end
      3'd2: begin
        if (u_crc.final_valid_r) rest = 8'd0;
        else if (u_crc.cand_valid_r) rest = 8'd1;
        else if (u_crc.end_r) rest = 8'd2;
        else if (u_core.end_r) rest = 8'd3;
      end
      3'd3: begin
        if (u_core.u_line.chk3_valid_r) rest = 8'd0;
        else if (u_core.u_line.chk2_valid_r) rest = 8'd1;
        else if (u_core.u_line.chk1_valid_r) rest = 8'd2;
      end
      default: rest = NEVER;
    endcase
  end

`ifdef INFO_LEMMA
  // information leaves at and after each leaf index, all of them at index 0
  logic [NMAX:0][LEAF_W:0] info_after;
  logic [LEAF_W:0] info_total;

  always_comb begin
    info_after[NMAX] = '0;
    for (int i = NMAX - 1; i >= 0; i--) begin
      info_after[i] = info_after[i+1] + (LEAF_W + 1)'(!frozen_r[i]);
    end
  end

  assign info_total = info_after[0];

  // the information count of ht_sclseq includes a node as soon as it is taken, and its walk
  // resumes after the node
  logic [LEAF_W:0] info_pos;
  logic info_leaf;

  assign info_pos = u_core.u_seq.node_read_r ? (LEAF_W + 1)'(u_core.u_seq.node_last_r) + 1'b1
      : (LEAF_W + 1)'(u_core.u_seq.leaf_r);
  assign info_leaf = u_core.step_go && u_core.u_seq.leaf_step && !u_core.u_seq.leaf_frozen;

  always_comb begin
    if (i_rst_n) begin
      `INFO_LEMMA(u_core.u_seq.node_count_r == node_info_count(
                  u_core.u_seq.node_class_r, u_core.u_seq.node_log_r));
      if (u_core.state_r != 3'd0) `INFO_LEMMA(u_core.u_seq.info_r <= K_W'(info_total));
      if (u_core.u_seq.take) begin
        `INFO_LEMMA(
            (K_W + 1)'(u_core.u_seq.info_r) + (K_W + 1)'(u_core.u_seq.take_count)
            <= (K_W + 1)'(info_total));
      end
      if (info_leaf) `INFO_LEMMA(u_core.u_seq.info_r < K_W'(info_total));

      // the step held behind a node decoded whole is the g step after the node, so no leaf step
      // is pending while the frozen windows reload behind a node
      if (u_core.node_busy_r && !u_core.u_seq.node_read_r && u_core.u_seq.step_valid_r) begin
        `INFO_LEMMA(u_core.u_seq.leaf_r == u_core.u_seq.node_last_r + 1'b1);
        `INFO_LEMMA(u_core.u_seq.op_r == OP_G && u_core.u_seq.stage_r >= STAGE_W'(2));
      end
      if (u_core.u_seq.step_valid_r && u_core.u_seq.leaf_step && !u_core.u_seq.load_busy_r)
        `INFO_LEMMA(u_core.u_seq.frz_reload_r == '0);
`ifdef FV_INFO
      if (u_core.u_seq.load_busy_r) `INFO_LEMMA(u_core.u_seq.info_r == '0);
      if (u_core.u_seq.step_valid_r) begin
        `INFO_LEMMA(
            (K_W + 1)'(u_core.u_seq.info_r) + (K_W + 1)'(info_after[info_pos])
            == (K_W + 1)'(info_total));
      end
`endif
    end
  end
`endif

`ifdef FV_PASS
  // pass bound T(N, K, L): the allowances of the steps issued so far, the current one, and the
  // budget of the steps still to come, with every frozen leaf counted as 3 cycles and every
  // information leaf as 13 at list size 8 or 10 at list size 2, plus 8 for the end of the walk
  // and 4 for a stop
  localparam int FROZEN_BUDGET = 3;
  localparam int INFO_BUDGET_L8 = 13;
  localparam int INFO_BUDGET_L2 = 10;
  localparam int END_RESERVE = 8;
  localparam int STOP_RESERVE = 4;
  localparam int PASS_EXTRA = 13;
  localparam int BW = 12;

  typedef logic [BW-1:0] budget_t;

  function automatic int walk_cycles(int s);
    int cycles = 0;
    for (int k = 2; k <= s; k++) cycles += (2 ** (s - k + 1)) * (step_chunks(k) + 1);
    return cycles;
  endfunction

  localparam int PASS_BASE = FIRST_STEP + walk_cycles(NMAX_LOG) + FROZEN_BUDGET * NMAX + PASS_EXTRA;

  budget_t elapsed_r;
  budget_t spent_r;
  budget_t remaining;
  budget_t owed;
  budget_t credit;
  budget_t reserve;
  budget_t pass_budget;

  // what information leaves cost above frozen ones, by constant multiplies
  function automatic budget_t info_extra(input budget_t count, input logic list8);
    return list8 ? count * BW'(INFO_BUDGET_L8 - FROZEN_BUDGET)
        : count * BW'(INFO_BUDGET_L2 - FROZEN_BUDGET);
  endfunction

  // steps not yet issued, counted stage by stage in walk order, and the leaves not yet decided
  // as frozen ones
  always_comb begin
    int k;
    logic [LEAF_W-1:0] leaf;
    k = int'(u_core.u_seq.stage_r);
    leaf = u_core.u_seq.leaf_r;
    remaining = '0;
    if (u_core.u_seq.load_busy_r) begin
      remaining = BW'(walk_cycles(NMAX_LOG)) + BW'(FROZEN_BUDGET * NMAX);
    end else if (u_core.u_seq.step_valid_r) begin
      for (int j = 2; j <= NMAX_LOG; j++) begin
        int issued;
        issued = int'(leaf >> (j - 1)) + ((j > k) ? 1 : 0);
        remaining = remaining + BW'((step_chunks(j) + 1) * (2 ** (NMAX_LOG - j + 1) - issued));
      end
      remaining = remaining - BW'(u_core.u_seq.chunk_r)
          + BW'(FROZEN_BUDGET) * BW'(NMAX - int'(leaf));
    end

    // information leaves are credited as the walk passes them, those of a node once its read
    // step has issued, so the budget needs no count of the frozen set from the walk position on
    credit = info_extra(BW'(u_core.u_seq.info_r), u_core.cfg_r.list8);
    owed = u_core.u_seq.node_read_r ?
        info_extra(BW'(u_core.u_seq.node_count_r), u_core.cfg_r.list8) : '0;

    reserve = (u_core.u_seq.step_valid_r || u_core.u_seq.load_busy_r ? BW'(END_RESERVE) : '0)
        + (u_core.u_line.hit_r || u_core.state_r == 3'd3 ? '0 : BW'(STOP_RESERVE));
    pass_budget = BW'(PASS_BASE) + info_extra(BW'(info_total), u_core.cfg_r.list8);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      elapsed_r <= '0;
      spent_r <= '0;
    end else if (pass_go) begin
      elapsed_r <= BW'(1);
      spent_r <= '0;
    end else begin
      if (busy_r && !result_valid && elapsed_r != '1) elapsed_r <= elapsed_r + 1'b1;
      if (step_go || stop_go) spent_r <= spent_r + BW'(allow_r);
    end
  end

  always_comb begin
    if (i_rst_n && busy_r && u_core.state_r != 3'd0) begin
      assert (elapsed_r <= pass_budget);
      assert (spent_r <= pass_budget);
      if (!result_valid) begin
        assert (elapsed_r <= spent_r + BW'(since_r) + BW'(1));
        assert (spent_r + BW'(allow_r) + remaining + owed + reserve < BW'(PASS_BASE) + credit);
      end
    end
  end

`endif

  // lemmas of the pass state and of the one fork or batch in flight
  logic [7:0] tokens;

  assign tokens = {
    u_core.upd_valid_r && u_core.upd_fork_r,
    u_sort.fork_summed_r,
    u_sort.fork_compared_r,
    u_sort.sel_valid_r && u_sort.sel_fork_r,
    u_crc.upd_valid_r,
    u_core.bits_valid_r,
    u_crc.decode_valid_r,
    u_crc.check_valid_r
  };

  always_comb begin
    if (i_rst_n) begin
      `LEMMA ((tokens & (tokens - 1'b1)) == '0);
      `LEMMA (u_core.fork_wait_r == (tokens[6:0] != '0 && !u_core.bits_valid_r));
      if (u_core.bits_valid_r || u_crc.decode_valid_r || u_crc.check_valid_r) `LEMMA (u_core.batch_r);
      if (tokens[7:3] != '0 && !u_crc.upd_valid_r) `LEMMA (!u_core.batch_r);
      if (u_core.batch_r) `LEMMA (tokens != '0);
      if (u_core.state_r != 3'd1) begin
        `LEMMA (tokens == '0);
        `LEMMA (!u_core.batch_r && !u_core.inner_r);
        if (!u_core.u_line.hit_r) `LEMMA (!u_core.load_wait_r);
        `LEMMA (!u_core.upd_valid_r);
      end
      `LEMMA (u_core.inner_r == (u_core.u_node.load_r || u_core.u_node.cmp_r
          || u_core.u_node.pending_r || u_core.u_node.waiting_r || u_core.u_node.done_r));
      if (u_core.u_node.upd_valid_r) `LEMMA (u_core.u_node.waiting_r || u_core.u_node.pending_r);
      if (u_core.node_busy_r && u_core.u_seq.step_valid_r && !u_core.u_seq.step_wait_r)
        `LEMMA (u_core.u_seq.node_read_r);
      if (u_core.load_wait_r) `LEMMA (u_core.node_busy_r && !u_core.inner_r);
      if (u_core.node_busy_r) `LEMMA (u_core.node_class inside {NODE_RATE0, NODE_REP, NODE_RATE1, NODE_SPC});
      if (u_core.node_busy_r && u_core.node_class == NODE_RATE0) `LEMMA (tokens == '0);
      if (u_core.node_busy_r && u_core.node_class inside {NODE_RATE1, NODE_SPC} && !u_core.inner_r
          && !u_core.batch_r)
        `LEMMA (tokens == '0);
      if (u_core.node_busy_r && u_core.node_class == NODE_REP && tokens != '0)
        `LEMMA (u_core.u_path.sum_valid_r == '0 && !u_core.u_path.p1_valid_r
            && !u_core.u_path.p2_valid_r);
      if (!u_core.node_busy_r && tokens != '0) begin
        `LEMMA (!u_core.u_path.p1_valid_r && !u_core.u_path.p2_valid_r);
        `LEMMA (u_core.u_seq.step_wait_r || !u_core.u_seq.step_valid_r);
      end
      if (u_core.inner_r) `LEMMA (!u_core.batch_r);
      if (u_core.u_seq.step_valid_r) begin
        `LEMMA (u_core.u_seq.stage_r >= STAGE_W'(1) && u_core.u_seq.stage_r <= STAGE_W'(NMAX_LOG));
        `LEMMA (u_core.u_seq.chunk_r <= LAST_CHUNK[u_core.u_seq.stage_r]);
        `LEMMA ((u_core.u_seq.leaf_r & ((LEAF_W'(1) << (u_core.u_seq.stage_r - 1'b1)) - 1'b1)) == '0);
        if (u_core.u_seq.node_read_r) begin
          `LEMMA (u_core.u_seq.stage_r < STAGE_W'(NMAX_LOG));
          `LEMMA ((u_core.u_seq.leaf_r & ((LEAF_W'(1) << u_core.u_seq.stage_r) - 1'b1)) == '0);
        end
      end
      if (u_core.load_wait_r) begin
        `LEMMA (u_core.node_class inside {NODE_RATE1, NODE_SPC});
        `LEMMA (!u_core.batch_r && !u_core.inner_r);
      end
      if (u_core.u_seq.step_wait_r) `LEMMA (u_core.u_seq.step_valid_r);
      if (u_core.state_r != 3'd0) `LEMMA (u_core.cfg_r.code.n_log == N_LOG_W'(NMAX_LOG));
      if (u_core.u_seq.load_busy_r) `LEMMA (u_core.u_seq.load_cnt_r <= 2'd2);

      if (u_core.end_cnt_r != '0) begin
        `LEMMA (!u_core.inner_r && !u_core.batch_r && !u_core.load_wait_r && tokens == '0);
        `LEMMA (!u_core.u_seq.step_valid_r);
        if (u_core.node_busy_r) `LEMMA (u_core.node_class == NODE_RATE0);
      end
      if (u_core.u_node.waiting_r)
        `LEMMA ((u_core.u_node.upd_valid_r && u_core.u_node.upd_fork_r) || tokens[7:3] != '0);
      if (u_core.u_node.pending_r)
        `LEMMA (u_core.u_node.upd_valid_r && !u_core.u_node.upd_fork_r && tokens == '0);
      if (u_core.u_node.upd_valid_r) `LEMMA (tokens == '0);
      if (u_core.inner_r && tokens != '0) `LEMMA (u_core.u_node.waiting_r && !u_core.upd_info_r);
      if (u_core.u_node.load_r || u_core.u_node.cmp_r) `LEMMA (tokens == '0);
      if (u_core.inner_r) begin
        `LEMMA (u_core.u_node.spc_r == node_spc);
        `LEMMA (4'(u_core.u_node.last_idx_r) == (node_spc ? node_forks : node_forks - 4'd1));
        `LEMMA (node_forks != '0);
      end
      if (u_core.u_node.waiting_r || u_core.u_node.pending_r) begin
        `LEMMA (u_core.u_node.fork_idx_r <= u_core.u_node.last_idx_r);
        if (u_core.u_node.spc_r) `LEMMA (u_core.u_node.fork_idx_r != '0);
      end
      if (u_core.inner_r || u_core.batch_r) begin
        `LEMMA (!u_core.line_busy && !u_core.u_line.hit_r && !u_core.plain_seen_r);
        `LEMMA (!(u_core.upd_valid_r && !u_core.upd_fork_r && u_core.upd_check_r));
      end

      if (u_core.leaf_valid && u_core.leaf_last) `LEMMA (!u_core.u_seq.step_valid_r);
      if (p1_leaf && u_core.u_path.p1_step_r.last) `LEMMA (!u_core.u_seq.step_valid_r);

      // node read chunks in order, none after the last one, and none after the node's update
      if (u_core.node_busy_r || u_core.state_r == 3'd1) begin
        if (u_core.u_path.sum_valid_r[1] && u_core.u_path.sum_end_r[1])
          `LEMMA (!u_core.u_path.sum_valid_r[0] && !p2_node_any && !p1_node_any);
        if (u_core.u_path.sum_valid_r[0] && u_core.u_path.sum_end_r[0])
          `LEMMA (!p2_node_any && !p1_node_any);
        if (p2_node_end) `LEMMA (!p1_node_any);
        if ((u_core.upd_valid_r && u_core.upd_check_r && u_core.node_busy_r
            && u_core.node_class == NODE_RATE0) || (tokens != '0 && u_core.node_busy_r))
          `LEMMA (u_core.u_path.sum_valid_r == '0 && !p2_node_any && !p1_node_any);
      end
      if (u_core.state_r inside {3'd2, 3'd3})
        `LEMMA (u_core.u_path.sum_valid_r == '0 && !p2_node_any && !p1_node_any);
      if (u_core.state_r == 3'd1 && !u_core.line_stop && u_core.node_busy_r
          && !u_core.u_seq.node_read_r)
        `LEMMA (allow_r == node_allow);

      // the walk after the unit that holds it: the step behind it waits, or there is none
      if (u_core.state_r == 3'd1 && !u_core.line_stop) begin
        if (u_core.node_busy_r && !u_core.u_seq.node_read_r) begin
          `LEMMA (u_core.u_seq.step_valid_r == !node_final);
          if (!node_final) `LEMMA (u_core.u_seq.step_wait_r);
        end
        if (!u_core.node_busy_r && tokens[7:3] != '0) begin
          `LEMMA (u_core.u_seq.step_valid_r == !u_core.fork_last_r);
          if (!u_core.fork_last_r) `LEMMA (u_core.u_seq.step_wait_r);
        end
        if (!u_core.node_busy_r && u_core.leaf_valid && !u_core.leaf_frozen) begin
          `LEMMA (u_core.u_seq.step_valid_r == !u_core.leaf_last);
          if (!u_core.leaf_last) `LEMMA (u_core.u_seq.step_wait_r);
        end
        if (!u_core.node_busy_r && p1_leaf && !u_core.u_path.p1_step_r.frozen) begin
          `LEMMA (u_core.u_seq.step_valid_r == !u_core.u_path.p1_step_r.last);
          if (!u_core.u_path.p1_step_r.last) `LEMMA (u_core.u_seq.step_wait_r);
        end
      end
      if (u_core.state_r == 3'd3 || (u_core.state_r == 3'd1 && u_core.u_line.hit_r))
        `LEMMA (allow_r == 8'(STOP_END));
      if (u_core.state_r != 3'd1 || u_core.u_line.hit_r) begin
        `LEMMA (!u_core.u_seq.step_valid_r && !u_core.u_seq.load_busy_r && !u_core.load_r);
        if (!u_core.u_line.hit_r) `LEMMA (u_core.end_cnt_r == '0);
      end
      if (u_core.node_busy_r) begin
        `LEMMA (u_core.node_log >= STAGE_W'(1) && u_core.node_log < STAGE_W'(NMAX_LOG));
        if (u_core.node_class inside {NODE_RATE1, NODE_SPC})
          `LEMMA (u_core.node_log <= STAGE_W'(RATE1_MAX_LOG));
      end
      if (u_core.u_seq.node_read_r) begin
        `LEMMA (u_core.u_seq.step_valid_r && !u_core.u_seq.step_wait_r && !u_core.u_seq.step_gap_r);
        `LEMMA (u_core.node_busy_r == (u_core.u_seq.chunk_r != '0));
        `LEMMA (u_core.u_seq.node_log_r == u_core.u_seq.stage_r);
      end
      // frozen windows of the sequencer hold the rows of the pass's frozen set, and the node
      // taken has the class of that set
      if (!pass_go_past_r && run_past_r) begin
        `LEMMA (frz_bits_r == frozen_r[frz_row_past_r*FRZ_ROW_BITS+:FRZ_ROW_BITS]);
        `LEMMA (node_class_r == ((node_idx_past_r == '0) ? NODE_GENERAL
            : classes[node_idx_past_r]));
      end
      if (u_core.node_busy_r || u_core.u_seq.node_read_r) begin
        `LEMMA (u_core.node_class == classes[(NODE_W'(NMAX) | NODE_W'(u_core.u_seq.node_first_r))
            >> u_core.u_seq.node_log_r]);
        `LEMMA (u_core.u_seq.node_last_r == (u_core.u_seq.node_first_r
            | ((LEAF_W'(1) << u_core.u_seq.node_log_r) - 1'b1)));
      end
      if (u_core.u_seq.node_read_r) `LEMMA (u_core.u_seq.leaf_r == u_core.u_seq.node_first_r);
      `LEMMA ((u_core.u_seq.frz_reload_r & (u_core.u_seq.frz_reload_r - 1'b1)) == '0);
      if (u_core.u_seq.frz_reload_r != '0) begin
        `LEMMA (u_core.u_seq.frz_fill_r == '0);
        `LEMMA (u_core.u_seq.frz_row_r == (u_core.u_seq.frz_reload_r[0] ? reload_row
            : FRZ_ROW_W'(reload_row + 1'b1)));
        if (u_core.u_seq.frz_reload_r[2])
          `LEMMA (u_core.u_seq.frz_cur_r == frozen_r[reload_row*FRZ_ROW_BITS+:FRZ_ROW_BITS]);
      end
      if (pass_go_past_r) `LEMMA (u_core.u_seq.load_busy_r && u_core.u_seq.load_cnt_r == '0);
      if (u_core.u_seq.frz_reload_r != '0 && !u_core.u_seq.load_busy_r)
        `LEMMA (u_core.node_busy_r || u_core.u_seq.node_read_r || u_core.u_line.hit_r
            || u_core.state_r != 3'd1);
      `LEMMA (allow_r <= 8'd60);
      if (u_core.u_seq.load_busy_r) begin
        `LEMMA (u_core.u_seq.frz_reload_r == (3'b001 << u_core.u_seq.load_cnt_r));
        `LEMMA (!u_core.u_seq.step_valid_r && u_core.u_seq.frz_fill_r == '0);
      end
      if (u_core.u_seq.step_valid_r && u_core.u_seq.frz_reload_r == '0
          && !u_core.u_seq.load_busy_r) begin
        `LEMMA (u_core.u_seq.frz_cur_r
            == frozen_r[(u_core.u_seq.leaf_r >> 4)*FRZ_ROW_BITS+:FRZ_ROW_BITS]);
        if (u_core.u_seq.frz_fill_r == '0) begin
          `LEMMA (u_core.u_seq.frz_nxt_r
              == frozen_r[FRZ_ROW_W'((u_core.u_seq.leaf_r >> 4) + 1)*FRZ_ROW_BITS+:FRZ_ROW_BITS]);
        end
        if (u_core.u_seq.frz_fill_r[1] == '0) begin
          `LEMMA (u_core.u_seq.frz_row_r == FRZ_ROW_W'((u_core.u_seq.leaf_r >> 4) + 1));
        end
      end
      if (u_core.u_seq.step_valid_r && u_core.u_seq.op_r == OP_F)
        `LEMMA ((u_core.u_seq.leaf_r & ((LEAF_W'(1) << u_core.u_seq.stage_r) - 1'b1)) == '0);
      if (u_core.u_seq.step_valid_r && u_core.u_seq.op_r == OP_G)
        `LEMMA (u_core.u_seq.leaf_r[u_core.u_seq.stage_r-1] && !u_core.u_seq.node_read_r);
      if (u_core.u_seq.step_gap_r) `LEMMA (u_core.u_seq.step_valid_r && !u_core.u_seq.step_wait_r);
      if (u_core.state_r == 3'd1 && (u_core.u_path.sum_valid_r != '0 || (u_core.u_path.p1_valid_r
          && u_core.u_path.p1_step_r.node) || (u_core.u_path.p2_valid_r && u_core.u_path.p2_node_r)))
        `LEMMA (u_core.node_busy_r);
      if (u_core.load_r || u_core.start_r || u_core.u_seq.load_busy_r) begin
        `LEMMA (tokens == '0 && !u_core.upd_valid_r && u_core.u_path.sum_valid_r == '0);
        `LEMMA (!u_core.u_path.p1_valid_r && !u_core.u_path.p2_valid_r && !u_core.node_busy_r);
        `LEMMA (u_core.end_cnt_r == '0 && !u_core.end_r && !u_core.plain_seen_r);
      end
      if (u_core.inner_r || u_core.batch_r) begin
        `LEMMA (u_core.node_busy_r);
        `LEMMA (u_core.node_class inside {NODE_RATE1, NODE_SPC});
      end
      if (u_core.pass_ready_r) `LEMMA (u_core.state_r == 3'd0);
      if (u_core.state_r inside {3'd1, 3'd2, 3'd3}) `LEMMA (busy_r);
      if (busy_r) `LEMMA (u_core.state_r != 3'd0);
      `LEMMA (result_valid == (u_core.state_r == 3'd4));
    end
  end

  always_comb begin
    if (i_rst_n && busy_r && !result_valid) begin
      `LEMMA (since_r < allow_r);
      `LEMMA (9'(since_r) + 9'(rest) < 9'(allow_r));
    end
  end

`ifdef FV_REACH
  // a pass that reaches the end of its tree, an information leaf that takes all its cycles, and
  // a rate-1 or spc node at list size 8 that forks twice or more
  always_comb begin
    if (i_rst_n) begin
      cover (busy_r && result_valid && !result.crc_abort && !result.line_abort);
      cover (!u_core.node_busy_r && u_core.fork_wait_r && allow_r == 8'(INFO_LEAF)
          && since_r == allow_r - 1'b1);
      cover (u_core.inner_r && u_core.cfg_r.list8 && node_forks >= 4'd2 && u_core.u_node.done_r);
    end
  end
`endif

endmodule
