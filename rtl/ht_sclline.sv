module ht_sclline
  import ht_pkg::*;
  import ht_scl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_load,
    // the rerun field of the line word arrives scaled, as i_rerun_offset
    // verilator lint_off UNUSEDSIGNAL
    input line_t            i_line,
    // verilator lint_on UNUSEDSIGNAL
    input logic  [PM_W-1:0] i_rerun_offset,

    // channel magnitude of the candidate, from the cycle after the load
    input logic [MU_W-1:0] i_mu,

    // llr magnitude of lane 0 over the frozen leaves of the next leaf or node checked, set one
    // cycle ahead of its check
    input logic [PM_W-1:0] i_mag,

    // one check at the end of every leaf or node, in the cycle its metrics show
    input logic                      i_check,
    input logic                      i_check_abort,
    input logic [ K_W-1:0]           i_check_depth,
    input logic [LIST-1:0][PM_W-1:0] i_pm,
    input logic [LIST-1:0]           i_live,

    // pass state in which a crossing stops the pass, taken by the first-crossing flops only. The
    // core applies it to o_cross itself to keep every input of the unit off its outputs.
    input logic i_enable,

    output logic            o_busy,
    output logic            o_done,
    output logic            o_in_line,
    output logic            o_cross,
    output logic            o_hit,
    output logic [PM_W-1:0] o_metric,
    output logic [ K_W-1:0] o_depth
);

  localparam int TESTS = 2;
  localparam int T_LINE = 0;
  localparam int T_RERUN = 1;
  localparam int FRAC_W = 8;
  localparam int BOUND_W = FRAC_W + PM_W + 1;
  localparam int SLOPE_W = 8;
  localparam int RISE_W = SLOPE_W + PM_W;
  localparam int MIN_LEVEL1 = LIST / 2;
  localparam int MIN_LEVEL2 = LIST / 4;

  // a compare is mapped to one carry chain, which is split here in two halves that resolve side by
  // side, because the metrics arrive half a period late
  function automatic logic pm_less(input logic [PM_W-1:0] a, input logic [PM_W-1:0] b);
    return a[PM_W-1:PM_W/2] < b[PM_W-1:PM_W/2]
        || (a[PM_W-1:PM_W/2] == b[PM_W-1:PM_W/2] && a[PM_W/2-1:0] < b[PM_W/2-1:0]);
  endfunction

  function automatic logic [PM_W-1:0] pm_min(input logic [PM_W-1:0] a, input logic [PM_W-1:0] b);
    return (b < a) ? b : a;
  endfunction

  // bound at the start of a pass, offset times the channel magnitude
  function automatic logic [BOUND_W-1:0] base(input logic [PM_W-1:0] offset,
                                              input logic [MU_W-1:0] mu);
    return BOUND_W'(offset) * BOUND_W'(mu);
  endfunction

  // offsets of the line and of the rerun bound, which share the slope of the line
  logic [TESTS-1:0][PM_W-1:0] offset_r;
  logic [SLOPE_W-1:0] slope_r;
  logic open_r;
  logic base_due_r;
  logic [PM_W-1:0] mag_r;
  logic [RISE_W-1:0] rise_r;
  logic [MIN_LEVEL1-1:0] pair_second;
  logic [MIN_LEVEL1-1:0][PM_W-1:0] pair_min;

  // bounds, and their bits above the fraction for the compare
  logic [TESTS-1:0][BOUND_W-1:0] bound_r;
  logic [TESTS-1:0][PM_W-1:0] bound_pm;

  // min tree
  logic chk1_valid_r;
  logic chk1_abort_r;
  logic [K_W-1:0] chk1_depth_r;
  logic [MIN_LEVEL1-1:0][PM_W-1:0] chk1_min_r;
  logic chk2_valid_r;
  logic chk2_abort_r;
  logic [K_W-1:0] chk2_depth_r;
  logic [MIN_LEVEL2-1:0][PM_W-1:0] chk2_min_r;
  logic chk3_valid_r;
  logic chk3_abort_r;
  logic [K_W-1:0] chk3_depth_r;
  logic [PM_W-1:0] chk3_metric_r;
  logic [TESTS-1:0] chk3_cross_r;

  // first crossing
  logic hit_r;
  logic hit_in_line_r;
  logic [PM_W-1:0] hit_metric_r;
  logic [K_W-1:0] hit_depth_r;

  // pairwise minima with dead lanes read as PM_SAT, the live bits kept out of the compare
  always_comb begin
    for (int j = 0; j < MIN_LEVEL1; j++) begin
      pair_second[j] = i_live[2*j+1] && (!i_live[2*j] || pm_less(i_pm[2*j+1], i_pm[2*j]));
      pair_min[j] = pair_second[j] ? i_pm[2*j+1] : (i_live[2*j] ? i_pm[2*j] : PM_SAT);
    end
  end

  // words of the pass, the magnitude of the next check as it arrives, and its rise (slope times
  // magnitude) registered in the check cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offset_r <= '0;
      slope_r <= '0;
      open_r <= 1'b0;
      base_due_r <= 1'b0;
      mag_r <= '0;
      rise_r <= '0;
    end else begin
      base_due_r <= i_load;
      if (i_load) begin
        offset_r[T_LINE] <= i_line.offset;
        offset_r[T_RERUN] <= i_rerun_offset;
        slope_r <= i_line.slope;
        open_r <= i_line.offset == LINE_OPEN;
      end
      mag_r  <= i_mag;
      rise_r <= RISE_W'(slope_r) * RISE_W'(mag_r);
    end
  end

  // the rise of a check is added in the cycle after it, so that the bound is ready for the
  // compare two cycles after the check
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bound_r <= '0;
    end else if (base_due_r) begin
      for (int t = 0; t < TESTS; t++) bound_r[t] <= base(offset_r[t], i_mu);
    end else if (chk1_valid_r) begin
      for (int t = 0; t < TESTS; t++) bound_r[t] <= bound_r[t] + BOUND_W'(rise_r);
    end
  end

  always_comb begin
    for (int t = 0; t < TESTS; t++) bound_pm[t] = bound_r[t][BOUND_W-2:FRAC_W];
  end

  // min tree, its last level also compares both halves with the bounds
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk1_valid_r <= 1'b0;
      chk2_valid_r <= 1'b0;
      chk3_valid_r <= 1'b0;
    end else begin
      chk1_valid_r <= i_check && !i_load;
      chk2_valid_r <= chk1_valid_r && !i_load;
      chk3_valid_r <= chk2_valid_r && !i_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk1_abort_r <= 1'b0;
      chk1_depth_r <= '0;
      chk1_min_r <= '0;
      chk2_abort_r <= 1'b0;
      chk2_depth_r <= '0;
      chk2_min_r <= '0;
      chk3_abort_r <= 1'b0;
      chk3_depth_r <= '0;
      chk3_metric_r <= '0;
      chk3_cross_r <= '0;
    end else begin
      if (i_check) begin
        chk1_abort_r <= i_check_abort;
        chk1_depth_r <= i_check_depth;
        for (int j = 0; j < MIN_LEVEL1; j++) begin
          chk1_min_r[j] <= pair_min[j];
        end
      end
      if (chk1_valid_r) begin
        chk2_abort_r <= chk1_abort_r;
        chk2_depth_r <= chk1_depth_r;
        for (int j = 0; j < MIN_LEVEL2; j++) begin
          chk2_min_r[j] <= pm_min(chk1_min_r[2*j], chk1_min_r[2*j+1]);
        end
      end
      if (chk2_valid_r) begin
        chk3_abort_r  <= chk2_abort_r;
        chk3_depth_r  <= chk2_depth_r;
        chk3_metric_r <= pm_min(chk2_min_r[0], chk2_min_r[1]);
        for (int t = 0; t < TESTS; t++) begin
          chk3_cross_r[t] <= !open_r && !bound_r[t][BOUND_W-1] && chk2_min_r[0] > bound_pm[t]
              && chk2_min_r[1] > bound_pm[t];
        end
      end
    end
  end

  // a crossing at a crc abort ends nothing, because the abort takes precedence
  // o_in_line is the rerun test of the last check, or of the crossing
  assign o_cross = chk3_valid_r && chk3_cross_r[T_LINE] && !chk3_abort_r && !hit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r <= 1'b0;
      hit_in_line_r <= 1'b0;
      hit_metric_r <= '0;
      hit_depth_r <= '0;
    end else if (i_load) begin
      hit_r <= 1'b0;
    end else if (o_cross && i_enable) begin
      hit_r <= 1'b1;
      hit_in_line_r <= !chk3_cross_r[T_RERUN];
      hit_metric_r <= chk3_metric_r;
      hit_depth_r <= chk3_depth_r;
    end
  end

  assign o_busy = chk1_valid_r || chk2_valid_r || chk3_valid_r;
  assign o_done = chk3_valid_r;
  assign o_in_line = hit_r ? hit_in_line_r : !chk3_cross_r[T_RERUN];
  assign o_hit = hit_r;
  assign o_metric = hit_r ? hit_metric_r : chk3_metric_r;
  assign o_depth = hit_r ? hit_depth_r : chk3_depth_r;

`ifndef SYNTHESIS
  // a shadow of the rule in plain integers, offset times mu plus slope times the magnitudes so far
  longint unsigned mag_total_r;
  longint unsigned mu_r;
  longint unsigned shadow_offset_r[TESTS];
  longint unsigned shadow_slope_r;
  longint unsigned line_expect[TESTS];
  logic [PM_W-1:0] min_expect;
  longint unsigned line_expect_r[3][TESTS];
  logic [2:0][PM_W-1:0] min_expect_r;
  logic [PM_W-1:0] shadow_mag_r;
  logic [1:0] since_load_r;

  always_comb begin
    for (int t = 0; t < TESTS; t++) begin
      line_expect[t] = shadow_offset_r[t] * mu_r
          + (mag_total_r + longint'(shadow_mag_r)) * shadow_slope_r;
    end
    min_expect = PM_SAT;
    for (int l = 0; l < LIST; l++) if (i_live[l] && i_pm[l] < min_expect) min_expect = i_pm[l];
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      shadow_offset_r[T_LINE] <= longint'(i_line.offset);
      shadow_offset_r[T_RERUN] <= longint'(i_rerun_offset);
      shadow_slope_r <= longint'(i_line.slope);
    end
    if (base_due_r) mu_r <= longint'(i_mu);
    if (!i_rst_n || i_load) mag_total_r <= 0;
    else if (i_check) mag_total_r <= mag_total_r + longint'(shadow_mag_r);
    line_expect_r[2] <= line_expect_r[1];
    line_expect_r[1] <= line_expect_r[0];
    line_expect_r[0] <= line_expect;
    min_expect_r <= {min_expect_r[1:0], min_expect};
    shadow_mag_r <= i_mag;
    if (!i_rst_n || i_load) since_load_r <= '0;
    else if (since_load_r != '1) since_load_r <= since_load_r + 1'b1;
  end

  for (genvar t = 0; t < TESTS; t++) begin : g_shadow
    a_line_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        chk2_valid_r |-> bound_r[t] == BOUND_W'(line_expect_r[1][t]));
    a_line_cross :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        chk3_valid_r |-> chk3_cross_r[t] == (shadow_offset_r[T_LINE] != longint'(LINE_OPEN)
            && 256 * longint'(chk3_metric_r) > line_expect_r[2][t]));
  end

  // the bound stays below 2^25, so its add never carries out
  a_line_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chk2_valid_r |-> line_expect_r[1][T_LINE] < (longint'(1) << BOUND_W)
          && line_expect_r[1][T_RERUN] < (longint'(1) << BOUND_W));
  a_line_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chk3_valid_r |-> chk3_metric_r == min_expect_r[2]);
  a_line_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hit_r |-> !o_cross);
  a_load_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !i_check);
  a_base_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_check |-> since_load_r == '1);
`endif

endmodule
