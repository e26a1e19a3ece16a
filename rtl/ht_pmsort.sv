module ht_pmsort
  import ht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_start,
    input logic i_list8,

    // metric update or fork
    input logic                        i_upd_valid,
    input logic                        i_upd_fork,
    input logic [  LIST-1:0][PM_W-1:0] i_upd_pen0,
    input logic [  LIST-1:0][PM_W-1:0] i_upd_pen1,
    input logic [  LIST-1:0]           i_upd_hard,
    input logic [ROLE_W-1:0]           i_upd_role,
    input logic                        i_upd_info,
    input logic [  LIST-1:0]           i_live,

    // selection, survivor r on lane r
    output logic                          o_sel_valid,
    output logic                          o_sel_fork,
    output logic [  LIST-1:0][LIST_W-1:0] o_sel_parent,
    output logic [  LIST-1:0]             o_sel_bit,
    output logic [  LIST-1:0]             o_sel_live,
    output logic [ROLE_W-1:0]             o_sel_role,
    output logic                          o_sel_info,
    output logic [  LIST-1:0][  PM_W-1:0] o_pm
);

  localparam int CHILDREN = 2 * LIST;
  localparam int RANK_W = $clog2(CHILDREN);
  localparam int PAIRS = CHILDREN * (CHILDREN - 1) / 2;
  localparam int SMALL_LIST = 2;
  localparam logic [LIST-1:0] SMALL_LANES = LIST'((1 << SMALL_LIST) - 1);

  // position of the pair (i, j), i < j, in the flat vector of compare results
  function automatic int pair_index(input int i, input int j);
    return i * (2 * CHILDREN - i - 1) / 2 + j - i - 1;
  endfunction

  function automatic logic [PM_W-1:0] sat_add(input logic [PM_W-1:0] a, input logic [PM_W-1:0] b);
    logic [PM_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[PM_W] ? PM_SAT : sum[PM_W-1:0];
  endfunction

  // balanced adder tree, the flags of one child are at most CHILDREN - 1
  function automatic logic [RANK_W-1:0] count_ones(input logic [CHILDREN-1:0] flags);
    logic [CHILDREN-1:0][RANK_W:0] part;
    for (int i = 0; i < CHILDREN; i++) part[i] = (RANK_W + 1)'(flags[i]);
    for (int step = 1; step < CHILDREN; step = 2 * step) begin
      for (int i = 0; i + step < CHILDREN; i = i + 2 * step) part[i] = part[i] + part[i+step];
    end
    return part[0][RANK_W-1:0];
  endfunction

  logic list8_r;
  logic [LIST-1:0] lane_en;
  logic [LIST-1:0] live;

  logic [LIST-1:0][PM_W-1:0] pm_r;
  logic [LIST-1:0][PM_W-1:0] pm_nxt;

  logic [CHILDREN-1:0][PM_W-1:0] child_sum;
  logic [CHILDREN-1:0] child_ok;
  logic fork_summed_r;
  logic fork_compared_r;
  logic [CHILDREN-1:0][PM_W-1:0] child_pm_r;
  logic [CHILDREN-1:0] child_ok_r;
  logic [LIST-1:0] hard_r;
  logic [ROLE_W-1:0] role_r;
  logic info_r;

  logic [PAIRS-1:0] first;
  logic [PAIRS-1:0] first_r;

  logic [CHILDREN-1:0][CHILDREN-1:0] beaten_by;
  logic [CHILDREN-1:0][RANK_W-1:0] rank;
  logic [LIST-1:0][CHILDREN-1:0] hit;
  logic [LIST-1:0] placed;
  logic [LIST-1:0][LIST_W-1:0] placed_parent;
  logic [LIST-1:0] placed_bit;
  logic [LIST-1:0][PM_W-1:0] placed_pm;

  logic sel_valid_r;
  logic sel_fork_r;
  logic [LIST-1:0][LIST_W-1:0] sel_parent_r;
  logic [LIST-1:0] sel_bit_r;
  logic [LIST-1:0] sel_live_r;
  logic [ROLE_W-1:0] sel_role_r;
  logic sel_info_r;

  logic upd_plain;
  logic upd_fork;

  assign upd_plain = i_upd_valid && !i_upd_fork && !i_start;
  assign upd_fork  = i_upd_valid && i_upd_fork && !i_start;

  // list size
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) list8_r <= 1'b1;
    else if (i_start) list8_r <= i_list8;
  end

  assign lane_en = list8_r ? '1 : SMALL_LANES;
  assign live = i_live & lane_en;

  // children sums, child 2p of every lane doubles as the plain update
  always_comb begin
    for (int p = 0; p < LIST; p++) begin
      child_sum[2*p] = sat_add(pm_r[p], i_upd_pen0[p]);
      child_sum[2*p+1] = sat_add(pm_r[p], i_upd_pen1[p]);
      child_ok[2*p] = live[p];
      child_ok[2*p+1] = live[p];
    end
  end

  // stage 1, child metrics
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fork_summed_r <= 1'b0;
    else fork_summed_r <= upd_fork;
  end

  always_ff @(posedge i_clk) begin
    if (upd_fork) begin
      child_pm_r <= child_sum;
      child_ok_r <= child_ok;
      hard_r <= i_upd_hard;
      role_r <= i_upd_role;
      info_r <= i_upd_info;
    end
  end

  // stage 2, every pair of children but siblings
  // upper triangle only, child i precedes child j (i < j) when it is live and j is dead or its
  // metric is not larger, so dead children sort behind the live ones
  for (genvar i = 0; i < CHILDREN; i++) begin : g_row
    for (genvar j = i + 1; j < CHILDREN; j++) begin : g_col
      localparam int PAIR = pair_index(i, j);
      if (i % 2 == 0 && j == i + 1) begin : g_sibling
        // siblings share the parent metric, so the child with the smaller penalty precedes,
        // unless both sums saturate and the tie goes to the lower index
        assign first[PAIR] = child_ok_r[i] && (!hard_r[i/2] || child_pm_r[j] == PM_SAT);
      end else begin : g_pair
        assign first[PAIR] = child_ok_r[i] && (!child_ok_r[j] || child_pm_r[i] <= child_pm_r[j]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fork_compared_r <= 1'b0;
    else fork_compared_r <= fork_summed_r && !i_start;
  end

  always_ff @(posedge i_clk) begin
    if (fork_summed_r) first_r <= first;
  end

  // stage 3, rank by win count
  always_comb begin
    for (int c = 0; c < CHILDREN; c++) begin
      for (int other = 0; other < CHILDREN; other++) begin
        if (other < c) beaten_by[c][other] = first_r[pair_index(other, c)];
        else if (other > c) beaten_by[c][other] = !first_r[pair_index(c, other)];
        else beaten_by[c][other] = 1'b0;
      end
      rank[c] = count_ones(beaten_by[c]);
    end
  end

  // one-hot placement, ranks are unique
  always_comb begin
    for (int r = 0; r < LIST; r++) begin
      placed_parent[r] = '0;
      placed_bit[r] = 1'b0;
      placed_pm[r] = '0;
      for (int c = 0; c < CHILDREN; c++) begin
        hit[r][c] = lane_en[r] && child_ok_r[c] && rank[c] == RANK_W'(r);
        placed_parent[r] |= hit[r][c] ? LIST_W'(c / 2) : '0;
        placed_bit[r] |= hit[r][c] && c % 2 == 1;
        placed_pm[r] |= hit[r][c] ? child_pm_r[c] : '0;
      end
      placed[r] = |hit[r];
    end
  end

  // metrics
  always_comb begin
    pm_nxt = pm_r;
    if (i_start) begin
      pm_nxt = '0;
    end else if (fork_compared_r) begin
      for (int r = 0; r < LIST; r++) begin
        if (placed[r]) pm_nxt[r] = placed_pm[r];
      end
    end else if (upd_plain) begin
      for (int l = 0; l < LIST; l++) begin
        if (live[l]) pm_nxt[l] = child_sum[2*l];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pm_r <= '0;
    else pm_r <= pm_nxt;
  end

  // selection
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_valid_r <= 1'b0;
      sel_fork_r <= 1'b0;
      sel_parent_r <= '0;
      sel_bit_r <= '0;
      sel_live_r <= '0;
      sel_role_r <= '0;
      sel_info_r <= 1'b0;
    end else begin
      sel_valid_r <= !i_start && (fork_compared_r || upd_plain);
      sel_fork_r  <= !i_start && fork_compared_r;
      if (i_start) begin
        sel_live_r <= '0;
      end else if (fork_compared_r) begin
        sel_parent_r <= placed_parent;
        sel_bit_r <= placed_bit;
        sel_live_r <= placed;
        sel_role_r <= role_r;
        sel_info_r <= info_r;
      end
    end
  end

  assign o_sel_valid = sel_valid_r;
  assign o_sel_fork = sel_fork_r;
  assign o_sel_parent = sel_parent_r;
  assign o_sel_bit = sel_bit_r;
  assign o_sel_live = sel_live_r;
  assign o_sel_role = sel_role_r;
  assign o_sel_info = sel_info_r;
  assign o_pm = pm_r;

`ifndef SYNTHESIS
  logic sel_distinct;
  logic metrics_grow;
  logic hard_known;
  int   offered_r;
  int   survivors;

  always_comb begin
    sel_distinct = 1'b1;
    for (int r = 0; r < LIST; r++) begin
      for (int s = r + 1; s < LIST; s++) begin
        if (o_sel_live[r] && o_sel_live[s] && o_sel_parent[r] == o_sel_parent[s] &&
            o_sel_bit[r] == o_sel_bit[s])
          sel_distinct = 1'b0;
      end
    end

    metrics_grow = 1'b1;
    for (int r = 0; r < LIST; r++) begin
      if (placed[r] && placed_pm[r] < pm_r[placed_parent[r]]) metrics_grow = 1'b0;
    end

    hard_known = 1'b1;
    for (int l = 0; l < LIST; l++) begin
      if (live[l] && i_upd_hard[l] != (i_upd_pen1[l] < i_upd_pen0[l])) hard_known = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (upd_fork) offered_r <= 2 * $countones(live);
  end

  assign survivors = offered_r < $countones(lane_en) ? offered_r : $countones(lane_en);

  // nothing may arrive while a fork is in the compare stages
  a_fork_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (fork_summed_r || fork_compared_r) && !i_start |-> !i_upd_valid);

  a_hard_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) upd_fork |-> hard_known);

  a_sel_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    upd_fork ##1 !i_start ##1 !i_start |=> o_sel_valid && o_sel_fork);

  a_plain_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    upd_plain |=> o_sel_valid && !o_sel_fork);

  a_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sel_valid && o_sel_fork |-> sel_distinct);

  a_metrics_grow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fork_compared_r && !i_start |-> metrics_grow);

  a_survivor_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fork_compared_r && !i_start |-> $countones(
      placed
  ) == survivors);

  a_lanes_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sel_valid && o_sel_fork |-> (o_sel_live & (o_sel_live + 1'b1)) == '0);

  a_small_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !list8_r |-> (o_sel_live & ~SMALL_LANES) == '0);
`endif

endmodule
