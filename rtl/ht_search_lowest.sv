module ht_search_lowest #(
    parameter int WIDTH = 48,
    parameter int GROUP = 8
) (
    input  logic                     i_clk,
    input  logic [        WIDTH-1:0] i_vec,
    output logic                     o_any,
    output logic [        WIDTH-1:0] o_onehot,
    output logic [$clog2(WIDTH)-1:0] o_idx
);

  localparam int IDX_W = $clog2(WIDTH);
  localparam int GROUPS = WIDTH / GROUP;

  logic [GROUPS-1:0] group_any;
  logic [GROUPS-1:0] lower_any;
  logic [GROUPS-1:0][IDX_W-1:0] group_idx;

  // lowest bit of every group in parallel, then the lowest group
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g] = |i_vec[g*GROUP+:GROUP];
      group_idx[g] = IDX_W'(g * GROUP);
      for (int i = GROUP - 1; i >= 0; i--) begin
        if (i_vec[g*GROUP+i]) group_idx[g] = IDX_W'(g * GROUP + i);
      end
    end
  end

  always_comb begin
    o_idx = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_any[g]) o_idx = group_idx[g];
    end
  end

  assign o_any = |group_any;

  // the same choice as a one-hot vector, without going through the index
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      lower_any[g] = 1'b0;
      for (int h = 0; h < g; h++) lower_any[g] |= group_any[h];
      for (int i = 0; i < GROUP; i++) begin
        o_onehot[g*GROUP+i] = i_vec[g*GROUP+i] && !lower_any[g];
        for (int k = 0; k < i; k++) begin
          if (i_vec[g*GROUP+k]) o_onehot[g*GROUP+i] = 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (WIDTH % GROUP == 0 && GROUP >= 2)
    else $fatal(1, "ht_search_lowest width must be a multiple of the group");
  end

  // the clock only samples the assertions, the module itself is combinational
  logic [WIDTH-1:0] lowest_bit;

  assign lowest_bit = i_vec & (~i_vec + 1'b1);

  assert property (@(posedge i_clk) o_any == |i_vec);
  assert property (@(posedge i_clk) o_onehot == lowest_bit);
  assert property (@(posedge i_clk) o_any |-> o_onehot[o_idx]);
`endif

endmodule
