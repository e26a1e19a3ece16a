interface ht_tb_if
  import ht_pkg::*;
(
    input logic clk
);

  logic rst_n;
  longint cycle;

  logic [AXIL_ADDR_W-1:0] axil_awaddr;
  logic [2:0] axil_awprot;
  logic axil_awvalid;
  logic axil_awready;
  logic [AXIL_DATA_W-1:0] axil_wdata;
  logic [3:0] axil_wstrb;
  logic axil_wvalid;
  logic axil_wready;
  logic [1:0] axil_bresp;
  logic axil_bvalid;
  logic axil_bready;
  logic [AXIL_ADDR_W-1:0] axil_araddr;
  logic [2:0] axil_arprot;
  logic axil_arvalid;
  logic axil_arready;
  logic [AXIL_DATA_W-1:0] axil_rdata;
  logic [1:0] axil_rresp;
  logic axil_rvalid;
  logic axil_rready;
  logic irq;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

endinterface
