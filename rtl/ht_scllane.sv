module ht_scllane
  import ht_pkg::*;
  import ht_scl_pkg::*;
#(
    parameter bit MAG_EN = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_gate_en,
    input logic [PE_GROUPS-1:0] i_pe_gate_en,

    // own llr copy, read by every lane
    input  logic                           i_rd_load,
    input  logic [RD_SRC_W-1:0]            i_rd_src,
    output logic [      PE-1:0][LLR_W-1:0] o_copy_a,
    output logic [      PE-1:0][LLR_W-1:0] o_copy_b,

    // operands: the channel or the copy named by the pointer table
    input logic                                       i_opd_en,
    input logic [PE_GROUPS-1:0]                       i_opd_groups,
    input logic                                       i_chan,
    input logic [       PE-1:0][LLR_W-1:0]            i_ch_a,
    input logic [       PE-1:0][LLR_W-1:0]            i_ch_b,
    input logic [   LIST_W-1:0]                       i_copy_sel,
    input logic [     LIST-1:0][   PE-1:0][LLR_W-1:0] i_copies_a,
    input logic [     LIST-1:0][   PE-1:0][LLR_W-1:0] i_copies_b,

    // compute and write
    input  logic                     i_cmp_load,
    input  step_op_e                 i_op,
    input  logic     [SUM_SRC_W-1:0] i_sum_src,
    input  logic                     i_wr_en,
    input  logic     [  WR_ROWS-1:0] i_wr_row,
    output logic     [    LLR_W-1:0] o_leaf,

    // node read: penalty sums, and the operands that hold a rate-1 or spc node
    input  logic                                  i_sum_en,
    input  logic [           2*PE-1:0]            i_sum_mask,
    output logic                                  o_sum_valid,
    output logic [     NODE_SUM_W-1:0]            o_sum_neg,
    output logic [     NODE_SUM_W-1:0]            o_sum_pos,
    output logic [     NODE_SUM_W-1:0]            o_sum_mag,
    output logic [NODE_BITS_MAX/2-1:0][LLR_W-1:0] o_node_a,
    output logic [NODE_BITS_MAX/2-1:0][LLR_W-1:0] o_node_b,

    // partial sums, stage s at bits 2^s - 1 .. 2^(s+1) - 2, copied from the parent lane at a fork
    input  logic                                i_copy,
    input  logic [       LIST_W-1:0]            i_parent,
    input  logic [     NMAX_LOG-1:0]            i_sums_we,
    input  logic [         LIST-1:0][SUM_W-1:0] i_sums_all,
    input  logic [        SUM_W-1:0]            i_sums_mask,
    input  logic [     NMAX_LOG-1:0]            i_sums_clear,
    input  logic [NODE_BITS_MAX-1:0]            i_beta,
    output logic [        SUM_W-1:0]            o_sums
);

  logic [RD_SRC_W-1:0] rd_src_r;
  step_op_e op_r;
  logic [SUM_SRC_W-1:0] sum_src_r;
  logic [PE-1:0][LLR_W-1:0] sel_a;
  logic [PE-1:0][LLR_W-1:0] sel_b;
  logic [PE-1:0][LLR_W-1:0] opd_a;
  logic [PE-1:0][LLR_W-1:0] opd_b;
  logic [SUM_W-1:0] sums_from;
  logic [PE-1:0][LLR_W-1:0] pe_llr;
  logic [PE-1:0] pe_sum;
  logic [2**RD_SRC_W-1:0][PE-1:0][LLR_W-1:0] src_a;
  logic [2**RD_SRC_W-1:0][PE-1:0][LLR_W-1:0] src_b;
  logic [2**SUM_SRC_W-1:0][PE-1:0] src_sum;

  // row and partial-sum selects
  // every lane registers its own copy of the selects, so that no path runs from an input of the
  // lane to one of its outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_src_r <= '0;
      op_r <= OP_F;
      sum_src_r <= '0;
    end else begin
      if (i_rd_load) rd_src_r <= i_rd_src;
      if (i_cmp_load) begin
        op_r <= i_op;
        sum_src_r <= i_sum_src;
      end
    end
  end

  // llr memory, one clock gate per written row
  for (genvar s = 1; s <= MEM_STAGES; s++) begin : g_stage
    localparam int ROWS = step_chunks(s + 1);
    localparam int LLRS = row_llrs(s);
    logic [ROWS*LLRS-1:0][LLR_W-1:0] llr;

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic gclk;
      logic [LLRS-1:0][LLR_W-1:0] row_r;

      ht_clkgate #(
          .FLOPS(LLRS * LLR_W)
      ) u_gate (
          .i_clk (i_clk),
          .i_en  (i_gate_en & i_wr_en & i_wr_row[wr_index(s+1, r)]),
          .o_gclk(gclk)
      );

      always_ff @(posedge gclk) begin
        row_r <= pe_llr[LLRS-1:0];
      end

      assign llr[r*LLRS+:LLRS] = row_r;
    end
  end

  // read sources: step at stage k, chunk c takes positions c*PE + i and 2^(k-1) + c*PE + i
  for (genvar k = 1; k <= MEM_STAGES; k++) begin : g_rd
    localparam int HALF = 2 ** (k - 1);
    for (genvar c = 0; c < step_chunks(k); c++) begin : g_chunk
      if (HALF >= PE) begin : g_full
        assign src_a[rd_index(k, c)] = g_stage[k].llr[c*PE+:PE];
        assign src_b[rd_index(k, c)] = g_stage[k].llr[HALF+c*PE+:PE];
      end else begin : g_part
        assign src_a[rd_index(k, c)] = {{(PE - HALF) * LLR_W{1'b0}}, g_stage[k].llr[0+:HALF]};
        assign src_b[rd_index(k, c)] = {{(PE - HALF) * LLR_W{1'b0}}, g_stage[k].llr[HALF+:HALF]};
      end
    end
  end

  for (genvar idx = RD_SRCS; idx < 2 ** RD_SRC_W; idx++) begin : g_rd_spare
    assign src_a[idx] = '0;
    assign src_b[idx] = '0;
  end

  assign o_copy_a = src_a[rd_src_r];
  assign o_copy_b = src_b[rd_src_r];

  assign sel_a = i_chan ? i_ch_a : i_copies_a[i_copy_sel];
  assign sel_b = i_chan ? i_ch_b : i_copies_b[i_copy_sel];

  // operand registers per pe group
  for (genvar grp = 0; grp < PE_GROUPS; grp++) begin : g_opd
    logic gclk;
    logic [PE_GROUP-1:0][LLR_W-1:0] a_r;
    logic [PE_GROUP-1:0][LLR_W-1:0] b_r;

    ht_clkgate #(
        .FLOPS(2 * PE_GROUP * LLR_W)
    ) u_gate (
        .i_clk (i_clk),
        .i_en  (i_gate_en & i_opd_en & i_opd_groups[grp] & i_pe_gate_en[grp]),
        .o_gclk(gclk)
    );

    always_ff @(posedge gclk) begin
      a_r <= sel_a[grp*PE_GROUP+:PE_GROUP];
      b_r <= sel_b[grp*PE_GROUP+:PE_GROUP];
    end

    assign opd_a[grp*PE_GROUP+:PE_GROUP] = a_r;
    assign opd_b[grp*PE_GROUP+:PE_GROUP] = b_r;
  end

  // partial sums of a g step at stage k, chunk c: stage k - 1, bits c*PE + i
  for (genvar k = 1; k <= NMAX_LOG; k++) begin : g_sum
    localparam int HALF = 2 ** (k - 1);
    for (genvar c = 0; c < step_chunks(k); c++) begin : g_chunk
      if (HALF >= PE) begin : g_full
        assign src_sum[sum_index(k, c)] = o_sums[HALF-1+c*PE+:PE];
      end else begin : g_part
        assign src_sum[sum_index(k, c)] = {{(PE - HALF) {1'b0}}, o_sums[HALF-1+:HALF]};
      end
    end
  end

  for (genvar idx = SUM_SRCS; idx < 2 ** SUM_SRC_W; idx++) begin : g_sum_spare
    assign src_sum[idx] = '0;
  end

  assign pe_sum = src_sum[sum_src_r];

  for (genvar i = 0; i < PE; i++) begin : g_pe
    ht_sclpe u_pe (
        .i_clk(i_clk),
        .i_op (op_r),
        .i_sum(pe_sum[i]),
        .i_a  (opd_a[i]),
        .i_b  (opd_b[i]),
        .o_llr(pe_llr[i])
    );
  end

  assign o_leaf = pe_llr[0];

  // node sums from the operand registers of the node read
  ht_sclsum #(
      .MAG_EN(MAG_EN)
  ) u_sum (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_gate_en(i_gate_en),
      .i_en     (i_sum_en),
      .i_mask   (i_sum_mask),
      .i_a      (opd_a),
      .i_b      (opd_b),
      .o_valid  (o_sum_valid),
      .o_neg    (o_sum_neg),
      .o_pos    (o_sum_pos),
      .o_mag    (o_sum_mag)
  );

  assign o_node_a  = opd_a[NODE_BITS_MAX/2-1:0];
  assign o_node_b  = opd_b[NODE_BITS_MAX/2-1:0];

  assign sums_from = i_copy ? i_sums_all[i_parent] : o_sums;

  // partial sums, one clock gate per stage
  for (genvar s = 0; s < NMAX_LOG; s++) begin : g_sums
    localparam int BASE = 2 ** s - 1;
    localparam int SIZE = 2 ** s;
    logic gclk;
    logic [SIZE-1:0] bits_r;

    ht_clkgate #(
        .FLOPS(SIZE)
    ) u_gate (
        .i_clk (i_clk),
        .i_en  (i_gate_en & i_sums_we[s]),
        .o_gclk(gclk)
    );

    // the code bits of a node repeat every 2^s bits of a wider stage
    logic [SIZE-1:0] beta;
    for (genvar j = 0; j < SIZE; j++) begin : g_beta
      assign beta[j] = i_beta[j%NODE_BITS_MAX];
    end

    always_ff @(posedge gclk) begin
      bits_r <= (sums_from[BASE+:SIZE] & {SIZE{~i_sums_clear[s]}})
          ^ (i_sums_mask[BASE+:SIZE] & beta);
    end

    assign o_sums[BASE+:SIZE] = bits_r;
  end

`ifndef SYNTHESIS
  // writes only inside the lane's enable window
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_wr_en && |i_wr_row) |-> i_gate_en);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_opd_en |-> i_gate_en);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_sums_we |-> i_gate_en);

  // selects in range
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_opd_en |-> rd_src_r < RD_SRC_W'(RD_SRCS));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_wr_row));
`endif

endmodule
