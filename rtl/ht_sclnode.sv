module ht_sclnode
  import ht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // node start
    input logic                                                 i_load,
    input node_class_e                                          i_class,
    input logic        [     2:0]                               i_size_log,
    input logic                                                 i_list8,
    input logic        [LIST-1:0]                               i_lane_on,
    input logic        [LIST-1:0][NODE_BITS_MAX-1:0][LLR_W-1:0] i_llr,

    // metric update or fork toward the sorter
    output logic                      o_upd_valid,
    output logic                      o_upd_fork,
    output logic [LIST-1:0][PM_W-1:0] o_upd_pen0,
    output logic [LIST-1:0][PM_W-1:0] o_upd_pen1,

    // answer to the outstanding fork
    input logic                        i_fork_valid,
    input logic [LIST-1:0][LIST_W-1:0] i_fork_parent,
    input logic [LIST-1:0]             i_fork_bit,
    input logic [LIST-1:0]             i_fork_live,

    // node decision
    output logic                                      o_done,
    output logic [       LIST-1:0][NODE_BITS_MAX-1:0] o_beta,
    output logic [       LIST-1:0][NODE_BITS_MAX-1:0] o_info,
    output logic [NODE_BITS_W-1:0]                    o_info_count,

    // least reliable magnitude of lane 0 as the node starts
    output logic [LLR_W-2:0] o_least_mag
);

  localparam int MAG_W = LLR_W - 1;
  localparam int POS_W = $clog2(NODE_BITS_MAX);
  localparam int RANK_FLOPS = NODE_BITS_MAX * (MAG_W + POS_W);

  // forks never reach past the eighth least reliable position
  localparam int RANKED = LIST;
  localparam int FORK_W = $clog2(RANKED);
  localparam int SMALL_LIST = 2;

  typedef logic [NODE_BITS_MAX-1:0] bits_t;
  typedef logic [RANKED-1:0][POS_W-1:0] ranked_pos_t;
  typedef logic [RANKED-1:0][MAG_W-1:0] ranked_mag_t;

  // u = beta G, bits above the node size are zero and stay zero
  function automatic bits_t polar_transform(input bits_t beta);
    bits_t x;
    x = beta;
    for (int span = 1; span < NODE_BITS_MAX; span = 2 * span) begin
      for (int i = 0; i < NODE_BITS_MAX; i++) begin
        if ((i & span) == 0) x[i] = x[i] ^ x[i+span];
      end
    end
    return x;
  endfunction

  function automatic logic [PM_W-1:0] fork_penalty(
      input ranked_mag_t mag, input logic flip, input logic [FORK_W-1:0] fork_idx, input logic spc);
    logic [MAG_W:0] own;
    logic [MAG_W:0] least;
    own   = (MAG_W + 1)'(mag[fork_idx]);
    least = (MAG_W + 1)'(mag[0]);
    if (!spc) return PM_W'(own);
    return flip ? PM_W'(own - least) : PM_W'(own + least);
  endfunction

  logic rank_clk;
  logic lane_clk;
  logic pen_clk;
  logic info_clk;

  logic load_r;
  logic cmp_r;
  logic spc_r;
  logic pending_r;
  logic waiting_r;
  logic [FORK_W-1:0] fork_idx_r;
  logic [FORK_W-1:0] last_idx_r;
  logic [NODE_BITS_W-1:0] info_count_r;
  logic upd_valid_r;
  logic upd_fork_r;
  logic done_r;
  logic [MAG_W-1:0] least_mag_r;

  logic [2:0] size_log;
  logic [NODE_BITS_W-1:0] size;
  logic [FORK_W-1:0] last_idx;
  bits_t [LIST-1:0] hard_r;

  ranked_pos_t [LIST-1:0] rank_pos;
  ranked_mag_t [LIST-1:0] rank_mag;
  bits_t [LIST-1:0] least_onehot;
  logic [LIST-1:0] odd;

  bits_t [LIST-1:0] beta_r;
  ranked_pos_t [LIST-1:0] pos_r;
  ranked_mag_t [LIST-1:0] qmag_r;
  logic [LIST-1:0] flip_r;

  logic init;
  logic answer;
  logic last_answer;
  logic issue_fork;
  logic [FORK_W-1:0] fork_idx_nxt;
  bits_t [LIST-1:0] beta_nxt;
  ranked_pos_t [LIST-1:0] pos_nxt;
  ranked_mag_t [LIST-1:0] qmag_nxt;
  logic [LIST-1:0] flip_nxt;
  logic [FORK_W-1:0] issue_idx;
  logic [LIST-1:0][LIST_W-1:0] fork_parent;
  logic [LIST-1:0] fork_bit;
  bits_t [LIST-1:0] child_beta;
  ranked_pos_t [LIST-1:0] child_pos;
  ranked_mag_t [LIST-1:0] child_mag;
  logic [LIST-1:0] child_flip;
  logic [LIST-1:0][PM_W-1:0] pen0_r;
  logic [LIST-1:0][PM_W-1:0] pen1_r;
  bits_t [LIST-1:0] info_r;

  assign init = cmp_r && !i_load;
  assign answer = i_fork_valid && waiting_r && !i_load;
  assign last_answer = answer && fork_idx_r == last_idx_r;
  assign issue_fork = (init && !spc_r) || (pending_r && !i_load) || (answer && !last_answer);
  assign fork_idx_nxt = init ? (spc_r ? FORK_W'(1) : '0) : answer ? fork_idx_r + 1'b1 : fork_idx_r;

  // datapath clocks, each running only in the cycles that load its registers
  ht_clkgate #(
      .FLOPS($bits(hard_r) + LIST * RANK_FLOPS)
  ) u_rank_gate (
      .i_clk (i_clk),
      .i_en  (i_load || load_r),
      .o_gclk(rank_clk)
  );

  ht_clkgate #(
      .FLOPS($bits({beta_r, pos_r, qmag_r, flip_r}))
  ) u_lane_gate (
      .i_clk (i_clk),
      .i_en  (init || answer),
      .o_gclk(lane_clk)
  );

  // the penalties fill 7 and 9 of their 16 bits, so synthesis keeps 16 fewer flops a lane
  ht_clkgate #(
      .FLOPS($bits({pen0_r, pen1_r}) - LIST * (2 * PM_W - 16))
  ) u_pen_gate (
      .i_clk (i_clk),
      .i_en  ((init && spc_r) || issue_fork),
      .o_gclk(pen_clk)
  );

  ht_clkgate #(
      .FLOPS($bits(info_r))
  ) u_info_gate (
      .i_clk (i_clk),
      .i_en  (last_answer),
      .o_gclk(info_clk)
  );

  // index of the last fork, F - 1 for rate-1 and F for spc
  assign size_log = (i_size_log == '0) ? 3'd1 : i_size_log;
  assign size = NODE_BITS_W'(1) << size_log;

  always_comb begin
    logic [NODE_BITS_W-1:0] limit;
    limit = i_list8 ? NODE_BITS_W'(RANKED) : NODE_BITS_W'(SMALL_LIST);
    if (i_class != NODE_SPC) limit = limit - 1'b1;
    last_idx = FORK_W'(((size < limit) ? size : limit) - 1'b1);
  end

  // control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_r <= 1'b0;
      cmp_r <= 1'b0;
      spc_r <= 1'b0;
      pending_r <= 1'b0;
      waiting_r <= 1'b0;
      fork_idx_r <= '0;
      last_idx_r <= '0;
      info_count_r <= '0;
      upd_valid_r <= 1'b0;
      upd_fork_r <= 1'b0;
      done_r <= 1'b0;
      least_mag_r <= '0;
    end else begin
      load_r <= i_load;
      cmp_r <= load_r && !i_load;
      pending_r <= init && spc_r;
      waiting_r <= !i_load && (issue_fork || (waiting_r && !answer));
      fork_idx_r <= fork_idx_nxt;
      upd_valid_r <= issue_fork || (init && spc_r);
      upd_fork_r <= issue_fork;
      done_r <= last_answer;
      if (init) least_mag_r <= rank_mag[0][0];
      if (i_load) begin
        spc_r <= i_class == NODE_SPC;
        last_idx_r <= last_idx;
        info_count_r <= (i_class == NODE_SPC) ? size - 1'b1 : size;
      end
    end
  end

  // stage 1, hard decisions
  always_ff @(posedge rank_clk) begin
    if (i_load) begin
      for (int l = 0; l < LIST; l++) begin
        for (int i = 0; i < NODE_BITS_MAX; i++) begin
          logic keep;
          keep = i_lane_on[l] && NODE_BITS_W'(i) < size;
          hard_r[l][i] <= keep && i_llr[l][i][LLR_W-1] && i_llr[l][i][MAG_W-1:0] != '0;
        end
      end
    end
  end

  // magnitudes, pair compares in stage 2, ranks in stage 3
  for (genvar l = 0; l < LIST; l++) begin : g_rank
    ht_sclrank u_rank (
        .i_clk    (rank_clk),
        .i_load   (i_load),
        .i_compare(load_r),
        .i_lane_on(i_lane_on[l]),
        .i_size   (size),
        .i_llr    (i_llr[l]),
        .o_pos    (rank_pos[l]),
        .o_mag    (rank_mag[l]),
        .o_least  (least_onehot[l])
    );

    assign odd[l] = spc_r && ^hard_r[l];
  end

  // In the cycle after an spc parity update, every lane is its own unchanged child, so that the
  // penalty of the first fork reads the same lane state as those of the answered forks.
  always_comb begin
    for (int r = 0; r < LIST; r++) begin
      fork_parent[r] = pending_r ? LIST_W'(r) : i_fork_parent[r];
      fork_bit[r] = !pending_r && i_fork_bit[r];
    end
  end

  // children: the parent's state, then the inverted positions
  always_comb begin
    for (int r = 0; r < LIST; r++) begin
      bits_t invert;
      ranked_pos_t parent_pos;
      parent_pos = pos_r[fork_parent[r]];
      invert = '0;
      invert[parent_pos[fork_idx_r]] = 1'b1;
      if (spc_r) invert[parent_pos[0]] = 1'b1;
      child_beta[r] = beta_r[fork_parent[r]] ^ (fork_bit[r] ? invert : '0);
      child_pos[r]  = parent_pos;
      child_mag[r]  = qmag_r[fork_parent[r]];
      child_flip[r] = flip_r[fork_parent[r]] ^ (spc_r && fork_bit[r]);
    end
  end

  // next lane state, the ranked node at the start
  always_comb begin
    for (int l = 0; l < LIST; l++) begin
      if (cmp_r) begin
        beta_nxt[l] = hard_r[l] ^ (odd[l] ? least_onehot[l] : '0);
        pos_nxt[l]  = rank_pos[l];
        qmag_nxt[l] = rank_mag[l];
        flip_nxt[l] = odd[l];
      end else begin
        beta_nxt[l] = child_beta[l];
        pos_nxt[l]  = child_pos[l];
        qmag_nxt[l] = child_mag[l];
        flip_nxt[l] = child_flip[l];
      end
    end
  end

  // no enable, as lane_clk runs only on init or answer, with i_load low, so init is cmp_r
  always_ff @(posedge lane_clk) begin
    beta_r <= beta_nxt;
    pos_r  <= pos_nxt;
    qmag_r <= qmag_nxt;
    flip_r <= flip_nxt;
  end

  assign issue_idx = cmp_r ? '0 : pending_r ? fork_idx_r : fork_idx_r + 1'b1;

  // penalties: the parity update of an spc node, then the inverting child of each fork
  // no enable, as pen_clk runs only on init with spc_r or on issue_fork, both with i_load low
  always_ff @(posedge pen_clk) begin
    for (int l = 0; l < LIST; l++) begin
      if (cmp_r && spc_r) begin
        pen0_r[l] <= odd[l] ? PM_W'(rank_mag[l][0]) : '0;
        pen1_r[l] <= '0;
      end else begin
        pen0_r[l] <= '0;
        pen1_r[l] <= fork_penalty(qmag_nxt[l], flip_nxt[l], issue_idx, spc_r);
      end
    end
  end

  // information bits, leaf 0 of an spc node is its parity and carries none
  // no enable, as info_clk runs only on the last answer, which takes the answered child
  always_ff @(posedge info_clk) begin
    for (int l = 0; l < LIST; l++) begin
      bits_t u;
      u = polar_transform(child_beta[l]);
      info_r[l] <= spc_r ? u >> 1 : u;
    end
  end

  assign o_upd_valid = upd_valid_r;
  assign o_upd_fork = upd_fork_r;
  assign o_upd_pen0 = pen0_r;
  assign o_upd_pen1 = pen1_r;
  assign o_done = done_r;
  assign o_beta = beta_r;
  assign o_info = info_r;
  assign o_info_count = info_count_r;
  assign o_least_mag = least_mag_r;

`ifndef SYNTHESIS
  logic [LIST-1:0] live_r;
  logic [NODE_BITS_W-1:0] size_r;
  logic [LIST-1:0] ranked_ok;
  logic [LIST-1:0] parity_ok;
  logic [LIST-1:0] beta_in_node;

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      live_r <= i_lane_on;
      size_r <= size;
    end else if (answer) begin
      live_r <= i_fork_live;
    end
  end

  always_comb begin
    for (int l = 0; l < LIST; l++) begin
      ranked_ok[l] = 1'b1;
      for (int t = 1; t < RANKED; t++) begin
        if (NODE_BITS_W'(t) < size_r) begin
          ranked_ok[l] &= qmag_r[l][t] >= qmag_r[l][t-1];
          for (int s = 0; s < t; s++) ranked_ok[l] &= pos_r[l][t] != pos_r[l][s];
        end
      end
      parity_ok[l] = !spc_r || !(^beta_r[l]);
      beta_in_node[l] = (beta_r[l] >> size_r) == '0;
    end
  end

  a_load_args :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load |-> (i_class == NODE_RATE1 || i_class == NODE_SPC) &&
      i_size_log >= 3'd1 && i_size_log <= 3'(RATE1_MAX_LOG) && i_lane_on[0]);

  a_answer_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fork_valid |-> waiting_r);

  a_one_fork :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_upd_valid && o_upd_fork |-> !pending_r);

  a_fork_in_node :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_upd_valid && o_upd_fork |-> NODE_BITS_W'(fork_idx_r) < size_r);

  a_plain_then_fork :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_upd_valid && !o_upd_fork && !i_load |=> o_upd_valid && o_upd_fork);

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);

  a_done_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> !o_upd_valid && !waiting_r && !pending_r);

  for (genvar l = 0; l < LIST; l++) begin : g_check
    a_ranked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (waiting_r || o_done) && live_r[l] |-> ranked_ok[l]);

    a_spc_parity :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (waiting_r || o_done) && live_r[l] |-> parity_ok[l]);

    a_beta_in_node :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (waiting_r || o_done) |-> beta_in_node[l]);
  end
`endif

endmodule
