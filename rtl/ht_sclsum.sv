module ht_sclsum
  import ht_pkg::*;
  import ht_scl_pkg::*;
#(
    // sum of every magnitude as well, for the line feature of lane 0
    parameter bit MAG_EN = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_gate_en,

    // operands of a node read, entries outside the node masked
    input logic                       i_en,
    input logic [2*PE-1:0]            i_mask,
    input logic [  PE-1:0][LLR_W-1:0] i_a,
    input logic [  PE-1:0][LLR_W-1:0] i_b,

    // magnitudes of the negative and of the positive entries and of all entries, two cycles later
    output logic                  o_valid,
    output logic [NODE_SUM_W-1:0] o_neg,
    output logic [NODE_SUM_W-1:0] o_pos,
    output logic [NODE_SUM_W-1:0] o_mag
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

  // balanced adder trees, log2 of the term count in adder levels
  function automatic logic [PART_W-1:0] group_sum(input logic [GROUP-1:0][PART_W-1:0] terms);
    logic [GROUP-1:0][PART_W-1:0] level;
    level = terms;
    for (int span = 1; span < GROUP; span = 2 * span) begin
      for (int i = 0; i + span < GROUP; i = i + 2 * span) level[i] = level[i] + level[i+span];
    end
    return level[0];
  endfunction

  function automatic logic [NODE_SUM_W-1:0] total_sum(
      input logic [GROUPS-1:0][NODE_SUM_W-1:0] terms);
    logic [GROUPS-1:0][NODE_SUM_W-1:0] level;
    level = terms;
    for (int span = 1; span < GROUPS; span = 2 * span) begin
      for (int i = 0; i + span < GROUPS; i = i + 2 * span) level[i] = level[i] + level[i+span];
    end
    return level[0];
  endfunction

  // sixteen group sums of both signs, one adder level more than the sum of one sign
  function automatic logic [NODE_SUM_W-1:0] all_sum(
      input logic [2*GROUPS-1:0][NODE_SUM_W-1:0] terms);
    logic [2*GROUPS-1:0][NODE_SUM_W-1:0] level;
    level = terms;
    for (int span = 1; span < 2 * GROUPS; span = 2 * span) begin
      for (int i = 0; i + span < 2 * GROUPS; i = i + 2 * span) level[i] = level[i] + level[i+span];
    end
    return level[0];
  endfunction

  // sixteen entries a group
  always_comb begin
    for (int grp = 0; grp < GROUPS; grp++) begin
      logic [GROUP-1:0][PART_W-1:0] terms_neg;
      logic [GROUP-1:0][PART_W-1:0] terms_pos;
      for (int i = 0; i < GROUP; i++) begin
        logic [LLR_W-1:0] llr;
        llr = entry[grp*GROUP+i];
        terms_neg[i] = (i_mask[grp*GROUP+i] && llr[LLR_W-1]) ? PART_W'(llr[MAG_W-1:0]) : '0;
        terms_pos[i] = (i_mask[grp*GROUP+i] && !llr[LLR_W-1]) ? PART_W'(llr[MAG_W-1:0]) : '0;
      end
      part_neg[grp] = group_sum(terms_neg);
      part_pos[grp] = group_sum(terms_pos);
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
    logic [GROUPS-1:0][NODE_SUM_W-1:0] groups_neg;
    logic [GROUPS-1:0][NODE_SUM_W-1:0] groups_pos;
    for (int grp = 0; grp < GROUPS; grp++) begin
      groups_neg[grp] = NODE_SUM_W'(part_neg_r[grp]);
      groups_pos[grp] = NODE_SUM_W'(part_pos_r[grp]);
    end
    total_neg = total_sum(groups_neg);
    total_pos = total_sum(groups_pos);
  end

  logic sum_gclk;
  logic [NODE_SUM_W-1:0] sum_neg_r;
  logic [NODE_SUM_W-1:0] sum_pos_r;

  ht_clkgate #(
      .FLOPS((2 + int'(MAG_EN)) * NODE_SUM_W)
  ) u_sum_gate (
      .i_clk (i_clk),
      .i_en  ((i_gate_en & part_valid_r) | !i_rst_n),
      .o_gclk(sum_gclk)
  );

  // clocked in reset as well, so the sums start from zero
  always_ff @(posedge sum_gclk) begin
    if (!i_rst_n) begin
      sum_neg_r <= '0;
      sum_pos_r <= '0;
    end else begin
      sum_neg_r <= total_neg;
      sum_pos_r <= total_pos;
    end
  end

  if (MAG_EN) begin : g_mag
    logic [NODE_SUM_W-1:0] sum_mag_r;
    logic [2*GROUPS-1:0][NODE_SUM_W-1:0] groups_all;

    always_comb begin
      for (int grp = 0; grp < GROUPS; grp++) begin
        groups_all[grp] = NODE_SUM_W'(part_neg_r[grp]);
        groups_all[GROUPS+grp] = NODE_SUM_W'(part_pos_r[grp]);
      end
    end

    always_ff @(posedge sum_gclk) begin
      if (!i_rst_n) sum_mag_r <= '0;
      else sum_mag_r <= all_sum(groups_all);
    end

    assign o_mag = sum_mag_r;
  end else begin : g_no_mag
    assign o_mag = '0;
  end

  assign o_valid = sum_valid_r;
  assign o_neg   = sum_neg_r;
  assign o_pos   = sum_pos_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |-> i_gate_en);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) part_valid_r |-> i_gate_en);
`endif

endmodule
