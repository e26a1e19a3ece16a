module ht_sclpay
  import ht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [LIST-1:0] i_lane_gate_en,

    // writes: a fork copies the parent's payload, a decision sets the bits of its roles below A
    input logic [          A_W-1:0]                    i_a,
    input logic [         LIST-1:0]                    i_we,
    input logic                                        i_copy,
    input logic [         LIST-1:0][       LIST_W-1:0] i_parent,
    input logic                                        i_bit_valid,
    input logic [       ROLE_W-1:0]                    i_role,
    input logic [         LIST-1:0]                    i_bit,
    input logic                                        i_node_done,
    input logic [NODE_BITS_MAX-1:0][       ROLE_W-1:0] i_node_roles,
    input logic [  NODE_BITS_W-1:0]                    i_node_count,
    input logic [         LIST-1:0][NODE_BITS_MAX-1:0] i_node_info,

    // payload of the final lane, zero from bit A up
    input  logic [LIST_W-1:0] i_final_lane,
    output logic [ A_MAX-1:0] o_payload
);

  logic [A_MAX-1:0][NODE_BITS_MAX-1:0] node_sel;
  logic [A_MAX-1:0] a_mask;
  logic [A_MAX-1:0] onehot;
  logic [LIST-1:0][A_MAX-1:0] payload;

  // payload index of every information bit of a rate-1 or spc node
  always_comb begin
    for (int j = 0; j < A_MAX; j++) begin
      for (int k = 0; k < NODE_BITS_MAX; k++) begin
        node_sel[j][k] = i_node_roles[k] == ROLE_W'(j) && NODE_BITS_W'(k) < i_node_count;
      end
      a_mask[j] = ROLE_W'(j) < ROLE_W'(i_a);
      onehot[j] = a_mask[j]
          && ((i_bit_valid && i_role == ROLE_W'(j)) || (i_node_done && |node_sel[j]));
    end
  end

  for (genvar l = 0; l < LIST; l++) begin : g_lane
    logic gclk;
    logic [A_MAX-1:0] from;
    logic [A_MAX-1:0] bits;
    logic [A_MAX-1:0] payload_r;

    ht_clkgate #(
        .FLOPS(A_MAX)
    ) u_gate (
        .i_clk (i_clk),
        .i_en  (i_lane_gate_en[l] & i_we[l]),
        .o_gclk(gclk)
    );

    always_comb begin
      from = i_copy ? payload[i_parent[l]] : payload_r;
      for (int j = 0; j < A_MAX; j++) begin
        bits[j] = i_node_done ? |(node_sel[j] & i_node_info[l]) : i_bit[l];
      end
    end

    always_ff @(posedge gclk) begin
      payload_r <= (from & ~onehot) | (onehot & bits);
    end

    assign payload[l] = payload_r;
  end

  assign o_payload = payload[i_final_lane] & a_mask;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_we & ~i_lane_gate_en) == '0);
`endif

endmodule
