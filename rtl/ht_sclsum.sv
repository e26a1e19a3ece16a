module ht_sclsum
  import ht_pkg::*;
  import ht_scl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_gate_en,

    // operands of a node read, entries outside the node masked
    input logic                       i_en,
    input logic [2*PE-1:0]            i_mask,
    input logic [  PE-1:0][LLR_W-1:0] i_a,
    input logic [  PE-1:0][LLR_W-1:0] i_b,

    // magnitudes of the negative and of the positive entries, two cycles later
    output logic                  o_valid,
    output logic [NODE_SUM_W-1:0] o_neg,
    output logic [NODE_SUM_W-1:0] o_pos
);

  localparam int MAG_W = LLR_W - 1;
  localparam int GROUP = 16;
  localparam int GROUPS = 2 * PE / GROUP;
  localparam int PART_W = MAG_W + $clog2(GROUP);

  logic [2*PE-1:0][LLR_W-1:0] entry;
  logic [GROUPS-1:0][PART_W-1:0] part_neg;
  logic [GROUPS-1:0][PART_W-1:0] part_pos;
  logic [NODE_SUM_W-1:0] total_neg;
  logic [NODE_SUM_W-1:0] total_pos;
  logic part_valid_r;
  logic sum_valid_r;

  assign entry = {i_b, i_a};

  // sixteen entries a group
  always_comb begin
    for (int grp = 0; grp < GROUPS; grp++) begin
      part_neg[grp] = '0;
      part_pos[grp] = '0;
      for (int i = grp * GROUP; i < (grp + 1) * GROUP; i++) begin
        if (i_mask[i] && entry[i][LLR_W-1]) part_neg[grp] += PART_W'(entry[i][MAG_W-1:0]);
        if (i_mask[i] && !entry[i][LLR_W-1]) part_pos[grp] += PART_W'(entry[i][MAG_W-1:0]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_valid_r <= 1'b0;
      sum_valid_r  <= 1'b0;
    end else begin
      part_valid_r <= i_en;
      sum_valid_r  <= part_valid_r;
    end
  end

  logic part_gclk;
  logic [GROUPS-1:0][PART_W-1:0] part_neg_r;
  logic [GROUPS-1:0][PART_W-1:0] part_pos_r;

  ht_clkgate #(
      .FLOPS(2 * GROUPS * PART_W)
  ) u_part_gate (
      .i_clk (i_clk),
      .i_en  (i_gate_en & i_en),
      .o_gclk(part_gclk)
  );

  always_ff @(posedge part_gclk) begin
    part_neg_r <= part_neg;
    part_pos_r <= part_pos;
  end

  // group sums
  always_comb begin
    total_neg = '0;
    total_pos = '0;
    for (int grp = 0; grp < GROUPS; grp++) begin
      total_neg += NODE_SUM_W'(part_neg_r[grp]);
      total_pos += NODE_SUM_W'(part_pos_r[grp]);
    end
  end

  logic sum_gclk;
  logic [NODE_SUM_W-1:0] sum_neg_r;
  logic [NODE_SUM_W-1:0] sum_pos_r;

  ht_clkgate #(
      .FLOPS(2 * NODE_SUM_W)
  ) u_sum_gate (
      .i_clk (i_clk),
      .i_en  (i_gate_en & part_valid_r),
      .o_gclk(sum_gclk)
  );

  always_ff @(posedge sum_gclk) begin
    sum_neg_r <= total_neg;
    sum_pos_r <= total_pos;
  end

  assign o_valid = sum_valid_r;
  assign o_neg   = sum_neg_r;
  assign o_pos   = sum_pos_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |-> i_gate_en);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) part_valid_r |-> i_gate_en);
`endif

endmodule
