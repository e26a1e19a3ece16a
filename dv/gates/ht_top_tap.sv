module ht_top_tap
  import ht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input logic [ AXI_PROT_W-1:0] i_axil_awprot,
    input logic                   i_axil_awvalid,
    input logic                   o_axil_awready,
    input logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input logic [AXIL_STRB_W-1:0] i_axil_wstrb,
    input logic                   i_axil_wvalid,
    input logic                   o_axil_wready,
    input logic [ AXI_RESP_W-1:0] o_axil_bresp,
    input logic                   o_axil_bvalid,
    input logic                   i_axil_bready,
    input logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input logic [ AXI_PROT_W-1:0] i_axil_arprot,
    input logic                   i_axil_arvalid,
    input logic                   o_axil_arready,
    input logic [AXIL_DATA_W-1:0] o_axil_rdata,
    input logic [ AXI_RESP_W-1:0] o_axil_rresp,
    input logic                   o_axil_rvalid,
    input logic                   i_axil_rready,

    input logic [   AXI_ID_W-1:0] o_axi_arid,
    input logic [ AXI_ADDR_W-1:0] o_axi_araddr,
    input logic [  AXI_LEN_W-1:0] o_axi_arlen,
    input logic [ AXI_SIZE_W-1:0] o_axi_arsize,
    input logic [AXI_BURST_W-1:0] o_axi_arburst,
    input logic [AXI_CACHE_W-1:0] o_axi_arcache,
    input logic [ AXI_PROT_W-1:0] o_axi_arprot,
    input logic                   o_axi_arvalid,
    input logic                   i_axi_arready,
    input logic [   AXI_ID_W-1:0] i_axi_rid,
    input logic [ AXI_DATA_W-1:0] i_axi_rdata,
    input logic [ AXI_RESP_W-1:0] i_axi_rresp,
    input logic                   i_axi_rlast,
    input logic                   i_axi_rvalid,
    input logic                   o_axi_rready,

    input logic [   AXI_ID_W-1:0] o_axi_awid,
    input logic [ AXI_ADDR_W-1:0] o_axi_awaddr,
    input logic [  AXI_LEN_W-1:0] o_axi_awlen,
    input logic [ AXI_SIZE_W-1:0] o_axi_awsize,
    input logic [AXI_BURST_W-1:0] o_axi_awburst,
    input logic [AXI_CACHE_W-1:0] o_axi_awcache,
    input logic [ AXI_PROT_W-1:0] o_axi_awprot,
    input logic                   o_axi_awvalid,
    input logic                   i_axi_awready,
    input logic [ AXI_DATA_W-1:0] o_axi_wdata,
    input logic [ AXI_STRB_W-1:0] o_axi_wstrb,
    input logic                   o_axi_wlast,
    input logic                   o_axi_wvalid,
    input logic                   i_axi_wready,
    input logic [   AXI_ID_W-1:0] i_axi_bid,
    input logic [ AXI_RESP_W-1:0] i_axi_bresp,
    input logic                   i_axi_bvalid,
    input logic                   o_axi_bready,

    input logic o_irq
);

  int file;

  initial begin
    string path;
    file = 0;
    if ($value$plusargs("TAP=%s", path)) begin
      file = $fopen(path, "w");
      if (file == 0) $fatal(1, "cannot open %s", path);
    end
  end

  // values seen at each rising edge, inputs then outputs, in the order of the ht_top ports
  always @(posedge i_clk) begin
    if (file != 0) begin
      $fwrite(file, "%h %h %h %h %h %h %h %h %h %h %h %h ", i_rst_n, i_axil_awaddr, i_axil_awprot,
              i_axil_awvalid, i_axil_wdata, i_axil_wstrb, i_axil_wvalid, i_axil_bready,
              i_axil_araddr, i_axil_arprot, i_axil_arvalid, i_axil_rready);
      $fwrite(file, "%h %h %h %h %h %h %h %h %h %h %h ", i_axi_arready, i_axi_rid, i_axi_rdata,
              i_axi_rresp, i_axi_rlast, i_axi_rvalid, i_axi_awready, i_axi_wready, i_axi_bid,
              i_axi_bresp, i_axi_bvalid);
      $fwrite(file, "%h %h %h %h %h %h %h %h %h ", o_axil_awready, o_axil_wready, o_axil_bresp,
              o_axil_bvalid, o_axil_arready, o_axil_rdata, o_axil_rresp, o_axil_rvalid, o_irq);
      $fwrite(file, "%h %h %h %h %h %h %h %h %h ", o_axi_arid, o_axi_araddr, o_axi_arlen,
              o_axi_arsize, o_axi_arburst, o_axi_arcache, o_axi_arprot, o_axi_arvalid,
              o_axi_rready);
      $fwrite(file, "%h %h %h %h %h %h %h %h %h %h %h %h %h\n", o_axi_awid, o_axi_awaddr,
              o_axi_awlen, o_axi_awsize, o_axi_awburst, o_axi_awcache, o_axi_awprot, o_axi_awvalid,
              o_axi_wdata, o_axi_wstrb, o_axi_wlast, o_axi_wvalid, o_axi_bready);
    end
  end

  final if (file != 0) $fclose(file);

endmodule

bind ht_top ht_top_tap u_top_tap (.*);
