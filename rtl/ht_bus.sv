module ht_bus
  import ht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // axi4-lite slave
    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic [            2:0] i_axil_awprot,
    input  logic                   i_axil_awvalid,
    output logic                   o_axil_awready,
    input  logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [            3:0] i_axil_wstrb,
    input  logic                   i_axil_wvalid,
    output logic                   o_axil_wready,
    output logic [            1:0] o_axil_bresp,
    output logic                   o_axil_bvalid,
    input  logic                   i_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic [            2:0] i_axil_arprot,
    input  logic                   i_axil_arvalid,
    output logic                   o_axil_arready,
    output logic [AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [            1:0] o_axil_rresp,
    output logic                   o_axil_rvalid,
    input  logic                   i_axil_rready,

    // axi4 master, read
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [ AXI_LEN_W-1:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic [           3:0] o_axi_arcache,
    output logic [           2:0] o_axi_arprot,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,

    // axi4 master, write
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic [           3:0] o_axi_awcache,
    output logic [           2:0] o_axi_awprot,
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,

    output logic o_irq,

    // job handoff
    input  logic                   i_job_req,
    output logic                   o_cand_valid,
    output logic      [CAND_W-1:0] o_cand_idx,
    output cand_word_t             o_cand_word,
    output logic                   o_job_start,
    output job_hdr_t               o_job_hdr,

    // fetch requests
    input  logic                     i_fetch_valid,
    output logic                     o_fetch_ready,
    input  logic [   AXI_ADDR_W-1:0] i_fetch_base,
    input  logic [        CCE_W-1:0] i_fetch_cce,
    input  logic [FETCH_COUNT_W-1:0] i_fetch_count,

    // realigned cce chunks
    output logic                   o_chunk_valid,
    input  logic                   i_chunk_ready,
    output logic [    CHUNK_W-1:0] o_chunk_data,
    output logic [      CCE_W-1:0] o_chunk_cce,
    output logic [CHUNK_IDX_W-1:0] o_chunk_idx,
    output logic                   o_chunk_error,

    // records in job order
    input  logic       i_rec_valid,
    output logic       o_rec_ready,
    input  record_t    i_rec,
    input  logic       i_rec_last,
    input  job_stats_t i_rec_stats
);

endmodule
