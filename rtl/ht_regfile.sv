module ht_regfile #(
    parameter int DEPTH = 16,
    parameter int WIDTH = 128
) (
    input  logic                     i_clk,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata
);

  // the flow refuses arrays over 4,096 bits, and larger storage belongs in ht_ram_sp
  if (DEPTH < 2 || DEPTH * WIDTH > 4096) begin : g_size
    $fatal(1, "ht_regfile: %0d x %0d bits is no register file", DEPTH, WIDTH);
  end

  // flops in simulation and synthesis, read without a clock
  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_we) mem_r[i_waddr] <= i_wdata;
  end

  assign o_rdata = mem_r[i_raddr];

`ifndef SYNTHESIS
  // both addresses in range, a write read back from the next cycle, and a row kept until written
  assert property (@(posedge i_clk) i_we |-> 32'(i_waddr) < DEPTH);
  assert property (@(posedge i_clk) 32'(i_raddr) < DEPTH);
  assert property (@(posedge i_clk) i_we |=> i_raddr != $past(
      i_waddr
  ) || o_rdata == $past(
      i_wdata
  ));
  assert property (@(posedge i_clk) !(i_we && i_waddr == i_raddr) |=> i_raddr != $past(
      i_raddr
  ) || $stable(
      o_rdata
  ));
`endif

endmodule
