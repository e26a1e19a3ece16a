module ht_frozen_class
  import ht_pkg::*;
#(
    // nodes below CLASS_SPLIT are classified one cycle after the others
    parameter int CLASS_SPLIT = 16
) (
    input logic i_clk,
    // build datapath clock of ht_frozen, which counts the split flags among its flops
    input logic i_work_clk,

    // classification of the frozen mask of the bank being built
    input logic               i_bank,
    input logic [  BANKS-1:0] i_bank_gate_en,
    input logic [N_LOG_W-1:0] i_n_log,
    input logic [   NMAX-1:0] i_frozen,
    input logic               i_class_low,
    input logic               i_class_high,

    // table read, nodes from N on are leaves that ht_frozen reads from its frozen mask
    input  logic                     i_rd_bank,
    input  logic        [LEAF_W-1:0] i_rd_node,
    output node_class_e              o_rd_class
);

  function automatic node_flags_t leaf_flags(input logic frozen);
    return '{rate0: frozen, rate1: !frozen, rep: !frozen, spc: frozen};
  endfunction

  // a repetition node needs only the rate-0 flag of its left child and an spc node only the
  // rate-1 flag of its right child
  // verilator lint_off UNUSEDSIGNAL
  function automatic node_flags_t join_flags(input node_flags_t left, input node_flags_t right);
    node_flags_t joined;
    joined.rate0 = left.rate0 & right.rate0;
    joined.rate1 = left.rate1 & right.rate1;
    joined.rep   = left.rate0 & right.rep;
    joined.spc   = left.spc & right.rate1;
    return joined;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic node_class_e flags_class(input node_flags_t flags);
    if (flags.rate0) return NODE_RATE0;
    if (flags.rate1) return NODE_RATE1;
    if (flags.rep) return NODE_REP;
    if (flags.spc) return NODE_SPC;
    return NODE_GENERAL;
  endfunction

  node_flags_t node_flags[NMAX];
  node_flags_t [CLASS_SPLIT-1:0] split_flags_r;
  node_class_e node_class[NMAX];
  node_class_e [BANKS-1:0][NMAX-1:0] bank_class;

  // node flags, bottom-up over the heap
  for (genvar v = 1; v < NMAX; v++) begin : g_node
    localparam int DEPTH = $clog2(v + 1) - 1;
    localparam int LEFT_LEAF = 2 * (v - 2 ** DEPTH);
    node_flags_t left;
    node_flags_t right;

    if (v >= NMAX / 2) begin : g_bottom
      assign left  = leaf_flags(i_frozen[LEFT_LEAF]);
      assign right = leaf_flags(i_frozen[LEFT_LEAF+1]);
    end else if (v >= CLASS_SPLIT) begin : g_low
      logic leaf_children;
      assign leaf_children = (i_n_log == N_LOG_W'(DEPTH + 1));
      assign left = leaf_children ? leaf_flags(i_frozen[LEFT_LEAF]) : node_flags[2*v];
      assign right = leaf_children ? leaf_flags(i_frozen[LEFT_LEAF+1]) : node_flags[2*v+1];
    end else if (v >= CLASS_SPLIT / 2) begin : g_split
      assign left  = split_flags_r[2*v-CLASS_SPLIT];
      assign right = split_flags_r[2*v+1-CLASS_SPLIT];
    end else begin : g_high
      assign left  = node_flags[2*v];
      assign right = node_flags[2*v+1];
    end

    assign node_flags[v] = join_flags(left, right);
    assign node_class[v] = flags_class(node_flags[v]);
  end

  assign node_flags[0] = '0;
  assign node_class[0] = NODE_GENERAL;

  always_ff @(posedge i_work_clk) begin
    if (i_class_low) begin
      for (int v = CLASS_SPLIT; v < 2 * CLASS_SPLIT; v++) begin
        split_flags_r[v-CLASS_SPLIT] <= node_flags[v];
      end
    end
  end

  // class tables in gated flops, clocked in the two classification cycles of their own builds
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic class_clk;
    node_class_e [NMAX-1:0] class_r;

    // class entry 0 is never written, and a node above two leaves is never spc, so synthesis
    // keeps neither that entry nor the spc bit of those nodes
    localparam int CLASS_CONST_BITS = $bits(node_class_e) + NMAX / 2;

    ht_clkgate #(
        .FLOPS($bits(class_r) - CLASS_CONST_BITS)
    ) u_class_gate (
        .i_clk (i_clk),
        .i_en  (i_bank_gate_en[b] & (i_bank == 1'(b)) & (i_class_low | i_class_high)),
        .o_gclk(class_clk)
    );

    // the class table is read only by the node decoders, so these loops are dead in a build
    // whose decoder walks every leaf
    // verilator lint_off UNUSEDLOOP
    always_ff @(posedge class_clk) begin
      if (i_class_low) begin
        for (int v = CLASS_SPLIT; v < NMAX; v++) class_r[v] <= node_class[v];
      end else begin
        for (int v = 1; v < CLASS_SPLIT; v++) class_r[v] <= node_class[v];
      end
    end
    // verilator lint_on UNUSEDLOOP

    assign bank_class[b] = class_r;
  end

  assign o_rd_class = bank_class[i_rd_bank][i_rd_node];

endmodule
