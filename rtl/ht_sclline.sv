module ht_sclline
  import ht_pkg::*;
  import ht_scl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic  i_load,
    input line_t i_line,
    input logic  i_enable,

    // the next leaf or node checked, set one cycle ahead of its check: leaves as a log, frozen
    // leaves, and the llr magnitude of lane 0 over its frozen leaves
    input logic [ STAGE_W-1:0] i_size_log,
    input logic [NMAX_LOG-1:0] i_frozen,
    input logic [    PM_W-1:0] i_mag,
    input logic [    PM_W-1:0] i_rep_least,

    // mean channel llr magnitude of the candidate
    input logic [LLR_W-2:0] i_mu,

    // one check at the end of every leaf or node, in the cycle its metrics show
    input logic                      i_check,
    input logic                      i_check_abort,
    input logic [ K_W-1:0]           i_check_depth,
    input logic [LIST-1:0][PM_W-1:0] i_pm,
    input logic [LIST-1:0]           i_live,

    output logic            o_busy,
    output logic            o_done,
    output logic            o_in_line,
    output logic            o_in_rerun,
    output logic            o_stop,
    output logic            o_hit,
    output logic [PM_W-1:0] o_metric,
    output logic [ K_W-1:0] o_depth
);

  localparam int LO_W = 16;
  localparam int HI_W = 10;
  localparam int FRAC_W = 8;
  localparam int SLOPE_W = PM_W + NMAX_LOG - 1;
  localparam int MIN_LEVEL1 = LIST / 2;
  localparam int MIN_LEVEL2 = LIST / 4;

  function automatic logic [PM_W-1:0] pm_min(input logic [PM_W-1:0] a, input logic [PM_W-1:0] b);
    return (b < a) ? b : a;
  endfunction

  logic [PM_W-1:0] slope_r;
  logic [SLOPE_W-1:0] slope_shift_r;
  logic [LIST-1:0][PM_W-1:0] check_pm;

  // bound 256 o + i s in two parts, the lower carry reaching the upper part a cycle later
  logic [LO_W-1:0] lo_r;
  logic carry_r;
  logic [SLOPE_W-LO_W-1:0] hi_add_r;
  logic [HI_W-1:0] hi_r;
  logic [LO_W:0] lo_sum;
  logic [PM_W-1:0] bound;
  logic bound_over;

  // min tree
  logic chk1_valid_r;
  logic chk1_abort_r;
  logic [K_W-1:0] chk1_depth_r;
  logic [MIN_LEVEL1-1:0][PM_W-1:0] chk1_min_r;
  logic chk2_valid_r;
  logic chk2_abort_r;
  logic [K_W-1:0] chk2_depth_r;
  logic [MIN_LEVEL2-1:0][PM_W-1:0] chk2_min_r;
  logic [LO_W-1:0] chk2_lo_r;
  logic chk3_valid_r;
  logic chk3_abort_r;
  logic [K_W-1:0] chk3_depth_r;
  logic [PM_W-1:0] chk3_metric_r;
  logic chk3_cross_r;

  // first crossing
  logic hit_r;
  logic [PM_W-1:0] hit_metric_r;
  logic [K_W-1:0] hit_depth_r;

  always_comb begin
    for (int l = 0; l < LIST; l++) check_pm[l] = i_live[l] ? i_pm[l] : PM_SAT;
  end

  // slope raised by the size of the next leaf or node
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slope_r <= '0;
      slope_shift_r <= '0;
    end else begin
      if (i_load) slope_r <= i_line.slope;
      slope_shift_r <= SLOPE_W'(slope_r) << i_size_log;
    end
  end

  assign lo_sum = {1'b0, lo_r} + {1'b0, slope_shift_r[LO_W-1:0]};
  assign bound = {hi_r[LO_W-FRAC_W-1:0], chk2_lo_r[LO_W-1:FRAC_W]};
  assign bound_over = |hi_r[HI_W-1:LO_W-FRAC_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lo_r <= '0;
      carry_r <= 1'b0;
      hi_add_r <= '0;
      hi_r <= '0;
    end else if (i_load) begin
      lo_r <= {i_line.offset[FRAC_W-1:0], FRAC_W'(0)};
      carry_r <= 1'b0;
      hi_add_r <= '0;
      hi_r <= HI_W'(i_line.offset[PM_W-1:FRAC_W]);
    end else begin
      if (i_check) lo_r <= lo_sum[LO_W-1:0];
      carry_r  <= i_check && lo_sum[LO_W];
      hi_add_r <= i_check ? slope_shift_r[SLOPE_W-1:LO_W] : '0;
      hi_r     <= hi_r + HI_W'(hi_add_r) + HI_W'(carry_r);
    end
  end

  // min tree, its last level also compares both halves with the line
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
      chk2_lo_r <= '0;
      chk3_abort_r <= 1'b0;
      chk3_depth_r <= '0;
      chk3_metric_r <= '0;
      chk3_cross_r <= 1'b0;
    end else begin
      if (i_check) begin
        chk1_abort_r <= i_check_abort;
        chk1_depth_r <= i_check_depth;
        for (int j = 0; j < MIN_LEVEL1; j++) begin
          chk1_min_r[j] <= pm_min(check_pm[2*j], check_pm[2*j+1]);
        end
      end
      if (chk1_valid_r) begin
        chk2_abort_r <= chk1_abort_r;
        chk2_depth_r <= chk1_depth_r;
        chk2_lo_r <= lo_r;
        for (int j = 0; j < MIN_LEVEL2; j++) begin
          chk2_min_r[j] <= pm_min(chk1_min_r[2*j], chk1_min_r[2*j+1]);
        end
      end
      if (chk2_valid_r) begin
        chk3_abort_r  <= chk2_abort_r;
        chk3_depth_r  <= chk2_depth_r;
        chk3_metric_r <= pm_min(chk2_min_r[0], chk2_min_r[1]);
        chk3_cross_r  <= !bound_over && chk2_min_r[0] > bound && chk2_min_r[1] > bound;
      end
    end
  end

  // a crossing at a crc abort is reported through o_in_line only, the abort takes precedence
  assign o_stop = chk3_valid_r && chk3_cross_r && !chk3_abort_r && !hit_r && i_enable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r <= 1'b0;
      hit_metric_r <= '0;
      hit_depth_r <= '0;
    end else if (i_load) begin
      hit_r <= 1'b0;
    end else if (o_stop) begin
      hit_r <= 1'b1;
      hit_metric_r <= chk3_metric_r;
      hit_depth_r <= chk3_depth_r;
    end
  end

  assign o_busy = chk1_valid_r || chk2_valid_r || chk3_valid_r;
  assign o_done = chk3_valid_r;
  assign o_in_line = !chk3_cross_r;
  assign o_in_rerun = !chk3_cross_r;
  assign o_hit = hit_r;
  assign o_metric = hit_r ? hit_metric_r : chk3_metric_r;
  assign o_depth = hit_r ? hit_depth_r : chk3_depth_r;

`ifndef SYNTHESIS
  // a shadow of the rule in plain integers, carried along the check stages
  localparam int LINE_W = HI_W + LO_W;
  int unsigned leaves_r;
  logic [PM_W-1:0] offset_r;
  logic [LINE_W-1:0] line_expect;
  logic [PM_W-1:0] min_expect;
  logic [2:0][LINE_W-1:0] line_expect_r;
  logic [2:0][PM_W-1:0] min_expect_r;
  logic [STAGE_W-1:0] size_log_r;

  always_comb begin
    line_expect = LINE_W'(offset_r) * LINE_W'(256)
        + LINE_W'(leaves_r + (1 << size_log_r)) * LINE_W'(slope_r);
    min_expect = PM_SAT;
    for (int l = 0; l < LIST; l++) if (check_pm[l] < min_expect) min_expect = check_pm[l];
  end

  always_ff @(posedge i_clk) begin
    if (i_load) offset_r <= i_line.offset;
    if (!i_rst_n || i_load) leaves_r <= 0;
    else if (i_check) leaves_r <= leaves_r + (1 << size_log_r);
    line_expect_r <= {line_expect_r[1:0], line_expect};
    min_expect_r <= {min_expect_r[1:0], min_expect};
    size_log_r <= i_size_log;
  end

  a_line_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chk2_valid_r |-> {hi_r, chk2_lo_r} == line_expect_r[1]);
  a_line_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chk3_valid_r |-> chk3_metric_r == min_expect_r[2]);
  a_line_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chk3_valid_r |-> chk3_cross_r == ({2'b00, chk3_metric_r, 8'h00} > line_expect_r[2]));
  a_line_leaves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leaves_r <= NMAX);
  a_line_default :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slope_r == '0 && offset_r == PM_SAT |-> !o_stop);
  a_line_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hit_r |-> !o_stop);
  a_load_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !i_check);
`endif

endmodule
