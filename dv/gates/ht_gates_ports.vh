// 1,739 ps period as in the constraints, so that the dumped activity has the right rate
reg clk;

always begin
  #0.870 clk = 1'b1;
  #0.869 clk = 1'b0;
end

// outputs of ht_top, declared as wires on the netlist and as registers for the rtl's values
`define HT_TOP_OUTPUTS(KIND, PREFIX) \
  KIND PREFIX``axil_awready; \
  KIND PREFIX``axil_wready; \
  KIND [1:0] PREFIX``axil_bresp; \
  KIND PREFIX``axil_bvalid; \
  KIND PREFIX``axil_arready; \
  KIND [31:0] PREFIX``axil_rdata; \
  KIND [1:0] PREFIX``axil_rresp; \
  KIND PREFIX``axil_rvalid; \
  KIND PREFIX``irq; \
  KIND [3:0] PREFIX``axi_arid; \
  KIND [39:0] PREFIX``axi_araddr; \
  KIND [7:0] PREFIX``axi_arlen; \
  KIND [2:0] PREFIX``axi_arsize; \
  KIND [1:0] PREFIX``axi_arburst; \
  KIND [3:0] PREFIX``axi_arcache; \
  KIND [2:0] PREFIX``axi_arprot; \
  KIND PREFIX``axi_arvalid; \
  KIND PREFIX``axi_rready; \
  KIND [3:0] PREFIX``axi_awid; \
  KIND [39:0] PREFIX``axi_awaddr; \
  KIND [7:0] PREFIX``axi_awlen; \
  KIND [2:0] PREFIX``axi_awsize; \
  KIND [1:0] PREFIX``axi_awburst; \
  KIND [3:0] PREFIX``axi_awcache; \
  KIND [2:0] PREFIX``axi_awprot; \
  KIND PREFIX``axi_awvalid; \
  KIND [127:0] PREFIX``axi_wdata; \
  KIND [15:0] PREFIX``axi_wstrb; \
  KIND PREFIX``axi_wlast; \
  KIND PREFIX``axi_wvalid; \
  KIND PREFIX``axi_bready;
