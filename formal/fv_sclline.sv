// metric line of the decode proofs: the check pipeline of the unit with its crossing left free,
// so that a pass may cross its line at any check
module ht_sclline
  import ht_pkg::*;
  import ht_scl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_load,
    input line_t            i_line,
    input logic  [PM_W-1:0] i_rerun_offset,

    input logic [MU_W-1:0] i_mu,
    input logic [PM_W-1:0] i_mag,

    input logic                      i_check,
    input logic                      i_check_abort,
    input logic [ K_W-1:0]           i_check_depth,
    input logic [LIST-1:0][PM_W-1:0] i_pm,
    input logic [LIST-1:0]           i_live,

    input logic i_enable,

    output logic            o_busy,
    output logic            o_done,
    output logic            o_in_line,
    output logic            o_cross,
    output logic            o_hit,
    output logic [PM_W-1:0] o_metric,
    output logic [ K_W-1:0] o_depth
);

  // free in every cycle, driven by cutpoint in the proof script
  logic cut_cross;
  logic [PM_W-1:0] cut_metric;

  logic unused;
  assign unused = ^{i_line, i_rerun_offset, i_mu, i_mag, i_pm, i_live};

  logic chk1_valid_r;
  logic chk2_valid_r;
  logic chk3_valid_r;
  logic chk1_abort_r;
  logic chk2_abort_r;
  logic chk3_abort_r;
  logic [K_W-1:0] chk1_depth_r;
  logic [K_W-1:0] chk2_depth_r;
  logic [K_W-1:0] chk3_depth_r;
  logic chk3_cross_r;
  logic hit_r;
  logic [PM_W-1:0] hit_metric_r;
  logic [K_W-1:0] hit_depth_r;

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
      chk2_abort_r <= 1'b0;
      chk2_depth_r <= '0;
      chk3_abort_r <= 1'b0;
      chk3_depth_r <= '0;
      chk3_cross_r <= 1'b0;
    end else begin
      if (i_check) begin
        chk1_abort_r <= i_check_abort;
        chk1_depth_r <= i_check_depth;
      end
      if (chk1_valid_r) begin
        chk2_abort_r <= chk1_abort_r;
        chk2_depth_r <= chk1_depth_r;
      end
      if (chk2_valid_r) begin
        chk3_abort_r <= chk2_abort_r;
        chk3_depth_r <= chk2_depth_r;
        chk3_cross_r <= cut_cross;
      end
    end
  end

  assign o_cross = chk3_valid_r && chk3_cross_r && !chk3_abort_r && !hit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r <= 1'b0;
      hit_metric_r <= '0;
      hit_depth_r <= '0;
    end else if (i_load) begin
      hit_r <= 1'b0;
    end else if (o_cross && i_enable) begin
      hit_r <= 1'b1;
      hit_metric_r <= cut_metric;
      hit_depth_r <= chk3_depth_r;
    end
  end

  assign o_busy = chk1_valid_r || chk2_valid_r || chk3_valid_r;
  assign o_done = chk3_valid_r;
  assign o_in_line = !chk3_cross_r;
  assign o_hit = hit_r;
  assign o_metric = hit_r ? hit_metric_r : cut_metric;
  assign o_depth = hit_r ? hit_depth_r : chk3_depth_r;

endmodule
