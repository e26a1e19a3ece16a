module ht_tb_cover
  import ht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic      i_pass_valid,
    input logic      i_pass_ready,
    input pass_cfg_t i_pass_cfg,

    input logic        [NODE_W-1:0] i_node_idx,
    input node_class_e              i_node_class
);

  logic pass_hs;
  logic [N_LOG_W-1:0] n_log_r;
  logic [NODE_W-1:0] node_r;
  logic node_read_r;
  int depth;
  int size_log;

  assign pass_hs = i_pass_valid && i_pass_ready;

  // the class comes back one cycle after its node index
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      n_log_r <= '0;
      node_read_r <= 1'b0;
    end else begin
      if (pass_hs) n_log_r <= i_pass_cfg.code.n_log;
      node_read_r <= i_node_idx != '0 && 32'(i_node_idx) < (32'd1 << n_log_r);
    end
    node_r <= i_node_idx;
  end

  always_comb begin
    depth = $clog2(32'(node_r) + 1) - 1;
    size_log = int'(n_log_r) - depth;
  end

  // passes at each list size
  c_pass_list2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pass_hs && !i_pass_cfg.list8);
  c_pass_list8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pass_hs && i_pass_cfg.list8);

  // an internal node read by the tree sequencer whose class and size let it be decoded whole
  c_node_rate0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      node_read_r && i_node_class == NODE_RATE0);
  c_node_rate1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      node_read_r && i_node_class == NODE_RATE1 && size_log <= RATE1_MAX_LOG);
  c_node_rep :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      node_read_r && i_node_class == NODE_REP && size_log <= REP_MAX_LOG);
  c_node_spc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      node_read_r && i_node_class == NODE_SPC && size_log <= SPC_MAX_LOG);

endmodule

// the flat netlist has none of these nets
`ifndef HT_NETLIST
bind ht_top ht_tb_cover u_tb_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_pass_valid(u_search.o_pass_valid),
    .i_pass_ready(u_search.i_pass_ready),
    .i_pass_cfg  (u_search.o_pass_cfg),
    .i_node_idx  (u_frozen.i_node_idx),
    .i_node_class(u_frozen.o_node_class)
);
`endif
