module ht_sclpath
  import ht_pkg::*;
  import ht_scl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // pass
    input logic               i_load,
    input logic               i_run,
    input logic [N_LOG_W-1:0] i_n_log,
    input logic               i_bank,
    input logic [    A_W-1:0] i_a,
    input logic [   LIST-1:0] i_active,
    input logic [   LIST-1:0] i_lane_on,
    input logic [   LIST-1:0] i_live,

    // step in the issue stage
    input logic  i_step_go,
    input step_t i_step,

    // node decoded whole
    input logic                                        i_node_busy,
    input node_class_e                                 i_node_class,
    input logic        [      STAGE_W-1:0]             i_node_log,
    input logic        [       LEAF_W-1:0]             i_node_first,
    input logic        [       LEAF_W-1:0]             i_node_last,
    input logic        [NODE_BITS_MAX-1:0][ROLE_W-1:0] i_node_roles,
    input logic        [  NODE_BITS_W-1:0]             i_node_count,

    // channel bank
    output logic                                     o_ch_rd_en,
    output logic                                     o_ch_rd_bank,
    output logic [1:0][   BANK_ROW_W-1:0]            o_ch_rd_row,
    input  logic [1:0][BANK_ROW_LLRS-1:0][LLR_W-1:0] i_ch_rd_data,

    // leaf in the compute stage
    output logic                         o_leaf_valid,
    output logic                         o_leaf_frozen,
    output logic                         o_leaf_last,
    output logic [ROLE_W-1:0]            o_leaf_role,
    output logic [  LIST-1:0][LLR_W-1:0] o_leaf_llr,

    // node read in the compute stage, then the sums of its chunks
    output logic                                                o_node_read,
    output logic [      LIST-1:0][NODE_BITS_MAX-1:0][LLR_W-1:0] o_node_llr,
    output logic                                                o_sum_valid,
    output logic                                                o_sum_first,
    output logic                                                o_sum_end,
    output logic [      LIST-1:0][   NODE_SUM_W-1:0]            o_sum_neg,
    output logic [      LIST-1:0][   NODE_SUM_W-1:0]            o_sum_pos,
    output logic [NODE_SUM_W-1:0]                               o_sum_mag,

    // fork copies and decisions
    input logic                               i_copy,
    input logic [LIST-1:0][       LIST_W-1:0] i_parent,
    input logic                               i_bit_valid,
    input logic [LIST-1:0]                    i_bit,
    input logic                               i_zero,
    input logic                               i_node_done,
    input logic [LIST-1:0][NODE_BITS_MAX-1:0] i_node_beta,
    input logic [LIST-1:0][NODE_BITS_MAX-1:0] i_node_info,

    // payload of the final lane
    input  logic [LIST_W-1:0] i_final_lane,
    output logic [ A_MAX-1:0] o_payload,

    // clock enables
    input logic [LIST-1:0] i_lane_gate_en,
    input logic [PE_GROUPS-1:0] i_pe_gate_en
);

  typedef logic [7:0] stage_base_t[2**STAGE_W];
  typedef logic [STEP_CHUNK_W-1:0] chunk_table_t[2**STAGE_W];

  function automatic stage_base_t stage_bases();
    stage_base_t bases;
    for (int k = 0; k < 2 ** STAGE_W; k++) bases[k] = 8'(chunk_base(k));
    return bases;
  endfunction

  function automatic chunk_table_t last_chunks();
    chunk_table_t table_out;
    for (int k = 0; k < 2 ** STAGE_W; k++) begin
      table_out[k] = (k >= 1 && k <= NMAX_LOG) ? STEP_CHUNK_W'(step_chunks(k) - 1) : '0;
    end
    return table_out;
  endfunction

  localparam stage_base_t CHUNK_BASE = stage_bases();
  localparam chunk_table_t LAST_CHUNK = last_chunks();

  // two's complement to sign and magnitude
  function automatic logic [LLR_W-1:0] to_sign_mag(input logic [LLR_W-1:0] x);
    logic [LLR_W-2:0] mag;
    mag = x[LLR_W-1] ? (~x[LLR_W-2:0] + 1'b1) : x[LLR_W-2:0];
    if (x[LLR_W-1] && mag == '0) mag = '1;
    return {x[LLR_W-1], mag};
  endfunction

  logic step_chan;
  logic dec_any;

  // pointer table, entry s - 1 names the copy that holds stage s
  logic [LIST-1:0][MEM_STAGES-1:0][LIST_W-1:0] ptr_r;
  logic [LIST-1:0][MEM_STAGES-1:0][LIST_W-1:0] ptr_from;
  logic [LIST-1:0][MEM_STAGES-1:0][LIST_W-1:0] ptr_nxt;
  logic [LIST-1:0][LIST_W-1:0] step_column;
  logic [LIST-1:0][LIST_W-1:0] step_copy;

  // read stage
  logic p1_valid_r;
  step_t p1_step_r;
  logic p1_chan_r;
  logic [RD_SRC_W-1:0] rd_src;
  logic [LIST-1:0][LIST_W-1:0] p1_copy_r;
  logic [PE_GROUPS-1:0] p1_groups_r;
  logic [1:0][PE-1:0][LLR_W-1:0] ch_llr;
  logic [PE-1:0][LLR_W-1:0] ch_a;
  logic [PE-1:0][LLR_W-1:0] ch_b;
  logic [LIST-1:0][PE-1:0][LLR_W-1:0] copy_a;
  logic [LIST-1:0][PE-1:0][LLR_W-1:0] copy_b;

  // compute stage
  logic p2_valid_r;
  logic p2_leaf_r;
  logic p2_node_r;
  logic p2_first_r;
  logic p2_end_r;
  logic p2_frozen_r;
  logic p2_last_r;
  logic [SUM_SRC_W-1:0] sum_src;
  logic [WR_ROWS-1:0] p2_wr_row_r;
  logic [LIST-1:0][LLR_W-1:0] leaf_llr;
  logic frozen_dec;

  // node sums, two cycles in every lane and the chunk sum here
  logic sum_en;
  logic [2*PE-1:0] sum_mask;
  logic [1:0] sum_valid_r;
  logic [1:0] sum_first_r;
  logic [1:0] sum_end_r;
  logic [LIST-1:0] lane_sum_valid;
  logic [LIST-1:0][NODE_SUM_W-1:0] sum_neg;
  logic [LIST-1:0][NODE_SUM_W-1:0] sum_pos;
  // lanes above 0 leave their sum of all magnitudes at zero
  // verilator lint_off UNUSEDSIGNAL
  logic [LIST-1:0][NODE_SUM_W-1:0] sum_mag;
  // verilator lint_on UNUSEDSIGNAL

  // decisions
  logic [LEAF_W-1:0] dec_leaf_r;
  logic [ROLE_W-1:0] dec_role_r;
  logic [LEAF_W-1:0] dec_first;
  logic [LEAF_W-1:0] dec_last;
  logic [ROLE_W-1:0] dec_role;
  logic zero_dec;
  logic [LEAF_W-1:0] sums_first;
  logic [LEAF_W-1:0] sums_last;
  logic [NMAX_LOG-1:0] sums_touch;
  logic [NMAX_LOG-1:0] sums_clear;
  logic [SUM_W-1:0] sums_mask;
  logic [LIST-1:0][SUM_W-1:0] sums;
  logic [LIST-1:0][NMAX_LOG-1:0] sums_we;
  logic [LIST-1:0][NODE_BITS_MAX-1:0] beta;
  logic [LIST-1:0] pay_we;
  logic [LIST-1:0][NODE_BITS_MAX/2-1:0][LLR_W-1:0] node_a;
  logic [LIST-1:0][NODE_BITS_MAX/2-1:0][LLR_W-1:0] node_b;

  // fork writes, one cycle after the answer
  logic fork_r;
  logic [LIST-1:0] fork_copy_r;
  logic [LIST-1:0][LIST_W-1:0] fork_parent_r;
  logic fork_bit_r;
  logic [LIST-1:0] fork_bits_r;
  logic [LEAF_W-1:0] fork_first_r;
  logic [LEAF_W-1:0] fork_last_r;
  logic [ROLE_W-1:0] fork_role_r;

  assign step_chan = (i_step.stage == STAGE_W'(i_n_log));

  // row and partial-sum selects, registered in every lane
  assign rd_src = step_chan ? '0 : RD_SRC_W'(CHUNK_BASE[i_step.stage] + 8'(i_step.chunk));
  assign sum_src = SUM_SRC_W'(CHUNK_BASE[p1_step_r.stage] + 8'(p1_step_r.chunk));

  // the copy read by the step, with the parent select last because the answer comes late
  always_comb begin
    for (int l = 0; l < LIST; l++) begin
      step_column[l] = '0;
      for (int s = 0; s < MEM_STAGES; s++) begin
        if (i_step.stage == STAGE_W'(s + 1)) step_column[l] = ptr_r[l][s];
      end
    end
    for (int l = 0; l < LIST; l++) begin
      step_copy[l] = i_copy ? step_column[i_parent[l]] : step_column[l];
    end
  end

  always_comb begin
    for (int l = 0; l < LIST; l++) begin
      ptr_from[l] = i_copy ? ptr_r[i_parent[l]] : ptr_r[l];
      for (int s = 0; s < MEM_STAGES; s++) begin
        // a step at stage k writes stage k - 1 of every lane's own copy
        ptr_nxt[l][s] = (i_step_go && !i_step.node && i_step.stage == STAGE_W'(s + 2))
            ? LIST_W'(l) : ptr_from[l][s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r <= '0;
    end else if (i_load) begin
      for (int l = 0; l < LIST; l++) begin
        for (int s = 0; s < MEM_STAGES; s++) ptr_r[l][s] <= LIST_W'(l);
      end
    end else if (i_copy || i_step_go) begin
      for (int l = 0; l < LIST; l++) begin
        if (i_active[l]) ptr_r[l] <= ptr_nxt[l];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r  <= 1'b0;
      p1_step_r   <= '0;
      p1_chan_r   <= 1'b0;
      p1_copy_r   <= '0;
      p1_groups_r <= '0;
    end else begin
      p1_valid_r <= i_step_go;
      if (i_step_go) begin
        p1_step_r <= i_step;
        p1_chan_r <= step_chan;
        for (int l = 0; l < LIST; l++) begin
          p1_copy_r[l] <= step_chan ? '0 : step_copy[l];
        end
        for (int grp = 0; grp < PE_GROUPS; grp++) begin
          p1_groups_r[grp] <= (32'd1 << (i_step.stage - STAGE_W'(1))) > 32'(PE_GROUP * grp);
        end
      end
    end
  end

  // channel bank, two rows a cycle, read only for a step that goes, so a held step does not clock
  // the read register
  assign o_ch_rd_en = i_step_go && step_chan;
  assign o_ch_rd_bank = i_bank;
  assign o_ch_rd_row[0] = BANK_ROW_W'(i_step.chunk);
  assign o_ch_rd_row[1] = (i_n_log > N_LOG_W'(PE_LOG))
      ? BANK_ROW_W'(i_step.chunk) + BANK_ROW_W'(1 << (i_n_log - N_LOG_W'(PE_LOG + 1))) : '0;

  // read stage: channel or the copy named by the pointer table
  always_comb begin
    for (int r = 0; r < 2; r++) begin
      for (int i = 0; i < PE; i++) ch_llr[r][i] = to_sign_mag(i_ch_rd_data[r][i]);
    end
    ch_a = ch_llr[0];
    ch_b = ch_llr[1];
    for (int n = N_LOG_MIN; n <= PE_LOG; n++) begin
      if (i_n_log == N_LOG_W'(n)) begin
        ch_b = '0;
        for (int i = 0; i < 2 ** (n - 1); i++) ch_b[i] = ch_llr[0][2**(n-1)+i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid_r <= 1'b0;
      p2_leaf_r <= 1'b0;
      p2_node_r <= 1'b0;
      p2_first_r <= 1'b0;
      p2_end_r <= 1'b0;
      p2_frozen_r <= 1'b0;
      p2_last_r <= 1'b0;
      p2_wr_row_r <= '0;
      dec_leaf_r <= '0;
      dec_role_r <= '0;
    end else begin
      p2_valid_r <= p1_valid_r;
      if (p1_valid_r) begin
        p2_leaf_r <= p1_step_r.stage == STAGE_W'(1) && !p1_step_r.node;
        p2_node_r <= p1_step_r.node;
        p2_first_r <= p1_step_r.chunk == '0;
        p2_end_r <= p1_step_r.chunk == LAST_CHUNK[p1_step_r.stage];
        p2_frozen_r <= p1_step_r.frozen;
        p2_last_r <= p1_step_r.last;
        p2_wr_row_r <= (p1_step_r.stage > STAGE_W'(1) && !p1_step_r.node)
            ? WR_ROWS'(1) << (CHUNK_BASE[p1_step_r.stage] - 8'd1 + 8'(p1_step_r.chunk)) : '0;
        if (p1_step_r.stage == STAGE_W'(1) && !p1_step_r.node) begin
          dec_leaf_r <= p1_step_r.leaf;
          dec_role_r <= p1_step_r.role;
        end
      end
    end
  end

  // node read: a rate-0 or repetition node sums its llrs, masked to the node's own entries
  // a read that finishes after the walk has ended sums nothing, since its lanes are being gated off
  assign sum_en = p2_valid_r && p2_node_r && i_run
      && (i_node_class == NODE_RATE0 || i_node_class == NODE_REP);

  always_comb begin
    for (int i = 0; i < PE; i++) begin
      sum_mask[i] = (32'd1 << i_node_log) > 32'(2 * i);
      sum_mask[PE+i] = sum_mask[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= '0;
      sum_first_r <= '0;
      sum_end_r   <= '0;
    end else begin
      sum_valid_r <= {sum_valid_r[0], sum_en && !i_load};
      sum_first_r <= {sum_first_r[0], p2_first_r};
      sum_end_r   <= {sum_end_r[0], p2_end_r};
    end
  end

  assign o_sum_valid = sum_valid_r[1];
  assign o_sum_first = sum_first_r[1];
  assign o_sum_end = sum_end_r[1];
  assign o_sum_neg = sum_neg;
  assign o_sum_pos = sum_pos;
  assign o_sum_mag = sum_mag[0];

  // leaf decisions, node decisions and partial-sum masks
  assign frozen_dec = p2_valid_r && p2_leaf_r && p2_frozen_r;
  assign zero_dec = frozen_dec || i_zero;
  assign dec_first = i_node_busy ? i_node_first : dec_leaf_r;
  assign dec_last = i_node_busy ? i_node_last : dec_leaf_r;
  assign dec_role = i_node_busy ? i_node_roles[0] : dec_role_r;

  // The fork is registered, and the partial sums and payloads take their parents' copies one
  // cycle after the answer, since the parent select fans out to every bit of them. The step issued
  // with the answer reads them a cycle later still. The pointer table is copied at once for that
  // step, and a node decision right after an inner fork is written on top of the copy.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fork_r <= 1'b0;
      fork_copy_r <= '0;
      fork_parent_r <= '0;
      fork_bit_r <= 1'b0;
      fork_bits_r <= '0;
      fork_first_r <= '0;
      fork_last_r <= '0;
      fork_role_r <= '0;
    end else begin
      fork_r <= i_copy;
      fork_copy_r <= i_copy ? i_live : '0;
      fork_bit_r <= i_bit_valid;
      if (i_copy) begin
        fork_parent_r <= i_parent;
        fork_bits_r   <= i_bit;
        fork_first_r  <= dec_first;
        fork_last_r   <= dec_last;
        fork_role_r   <= dec_role;
      end
    end
  end

  assign dec_any = zero_dec || fork_bit_r || i_node_done;
  assign sums_first = fork_r ? fork_first_r : dec_first;
  assign sums_last = fork_r ? fork_last_r : dec_last;

  always_comb begin
    for (int s = 0; s < NMAX_LOG; s++) begin
      sums_touch[s] = !sums_last[s];
      sums_clear[s] = (sums_first & LEAF_W'((1 << s) - 1)) == '0;
      for (int j = 0; j < 2 ** s; j++) begin
        sums_mask[2**s-1+j] = (sums_last & LEAF_W'(j)) == LEAF_W'(j);
      end
    end
  end

  always_comb begin
    for (int l = 0; l < LIST; l++) begin
      // a fork copies only into the lanes that hold a path of the new list
      pay_we[l] = fork_copy_r[l] || (i_node_done && i_lane_on[l]);

      // code bits of a node below 16 repeat across the pattern
      beta[l]   = '0;
      if (fork_bit_r) beta[l] = {NODE_BITS_MAX{fork_bits_r[l]}};
      if (i_node_done) begin
        for (int k = 0; k < NODE_BITS_MAX; k++) begin
          beta[l][k] = i_node_beta[l][k&((1<<i_node_log)-1)];
        end
      end

      for (int s = 0; s < NMAX_LOG; s++) begin
        sums_we[l][s] = sums_touch[s] && (fork_copy_r[l]
            || (zero_dec && i_lane_on[l] && sums_clear[s]) || (i_node_done && i_lane_on[l]));
      end
    end
  end

  // only lane 0 sums all magnitudes, for the line
  for (genvar l = 0; l < LIST; l++) begin : g_lane
    ht_scllane #(
        .MAG_EN(l == 0)
    ) u_lane (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_gate_en   (i_lane_gate_en[l]),
        .i_pe_gate_en(i_pe_gate_en),
        .i_rd_load   (i_step_go),
        .i_rd_src    (rd_src),
        .o_copy_a    (copy_a[l]),
        .o_copy_b    (copy_b[l]),
        .i_opd_en    (p1_valid_r && i_lane_on[l]),
        .i_opd_groups(p1_groups_r),
        .i_chan      (p1_chan_r),
        .i_ch_a      (ch_a),
        .i_ch_b      (ch_b),
        .i_copy_sel  (p1_copy_r[l]),
        .i_copies_a  (copy_a),
        .i_copies_b  (copy_b),
        .i_cmp_load  (p1_valid_r),
        .i_op        (p1_step_r.op),
        .i_sum_src   (sum_src),
        .i_wr_en     (p2_valid_r && !p2_node_r && i_lane_on[l]),
        .i_wr_row    (p2_wr_row_r),
        .o_leaf      (leaf_llr[l]),
        .i_sum_en    (sum_en && i_lane_on[l]),
        .i_sum_mask  (sum_mask),
        .o_sum_valid (lane_sum_valid[l]),
        .o_sum_neg   (sum_neg[l]),
        .o_sum_pos   (sum_pos[l]),
        .o_sum_mag   (sum_mag[l]),
        .o_node_a    (node_a[l]),
        .o_node_b    (node_b[l]),
        .i_copy      (fork_copy_r[l]),
        .i_parent    (fork_parent_r[l]),
        .i_sums_we   (sums_we[l]),
        .i_sums_all  (sums),
        .i_sums_mask (sums_mask),
        .i_sums_clear(sums_clear & {NMAX_LOG{dec_any}}),
        .i_beta      (beta[l]),
        .o_sums      (sums[l])
    );
  end

  ht_sclpay u_pay (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_lane_gate_en(i_lane_gate_en),
      .i_a           (i_a),
      .i_we          (pay_we),
      .i_copy        (fork_r),
      .i_parent      (fork_parent_r),
      .i_bit_valid   (fork_bit_r),
      .i_role        (fork_role_r),
      .i_bit         (fork_bits_r),
      .i_node_done   (i_node_done),
      .i_node_roles  (i_node_roles),
      .i_node_count  (i_node_count),
      .i_node_info   (i_node_info),
      .i_final_lane  (i_final_lane),
      .o_payload     (o_payload)
  );

  // a node of 2^t llrs has its first half in operand a and its second half in operand b
  always_comb begin
    for (int l = 0; l < LIST; l++) begin
      for (int i = 0; i < NODE_BITS_MAX; i++) begin
        o_node_llr[l][i] = '0;
        for (int t = 1; t <= RATE1_MAX_LOG; t++) begin
          if (i_node_log == STAGE_W'(t) && i < 2 ** t) begin
            o_node_llr[l][i] = (i < 2 ** (t - 1)) ? node_a[l][i] : node_b[l][i-2**(t-1)];
          end
        end
      end
    end
  end

  // leaf and node read in the compute stage
  assign o_leaf_valid = p2_valid_r && p2_leaf_r;
  assign o_leaf_frozen = p2_frozen_r;
  assign o_leaf_last = p2_last_r;
  assign o_leaf_role = dec_role_r;
  assign o_leaf_llr = leaf_llr;
  assign o_node_read = p2_valid_r && p2_node_r;

`ifndef SYNTHESIS
  // pointers of a pass name only lanes below the list size
  for (genvar l = 0; l < LIST; l++) begin : g_ptr_check
    for (genvar s = 0; s < MEM_STAGES; s++) begin : g_stage
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_active[l] |-> i_active[ptr_r[l][s]]);
    end
  end

  // a node read is never a leaf, and its sums never meet a leaf decision
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_node_read |-> !o_leaf_valid && i_node_busy);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_leaf_valid && o_sum_valid));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sum_valid |-> lane_sum_valid == i_lane_on);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {frozen_dec, i_zero, i_bit_valid, i_node_done}
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bit_valid |-> i_copy);

  // the fork writes meet no other decision but the node decision after an inner fork
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {frozen_dec, i_zero, fork_bit_r, i_node_done}
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fork_r |-> !zero_dec && !i_copy);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fork_r && i_node_done |-> fork_first_r == dec_first && fork_last_r == dec_last);

  // the new list of a fork lies inside the lanes of the pass
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_copy |-> (i_live & ~i_active) == '0);
`endif

endmodule
