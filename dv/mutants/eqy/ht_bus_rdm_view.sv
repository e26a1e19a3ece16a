// the chunk payload is read only with o_chunk_valid, so it is compared only then
module ht_bus_rdm_view
  import ht_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_fetch_valid,
    output logic                     o_fetch_ready,
    input  logic [   AXI_ADDR_W-1:0] i_fetch_base,
    input  logic [        CCE_W-1:0] i_fetch_cce,
    input  logic [FETCH_COUNT_W-1:0] i_fetch_count,
    output logic                     o_chunk_valid,
    input  logic                     i_chunk_ready,
    output logic [      CHUNK_W-1:0] o_chunk_data,
    output logic [        CCE_W-1:0] o_chunk_cce,
    output logic [  CHUNK_IDX_W-1:0] o_chunk_idx,
    output logic                     o_chunk_error,
    output logic [     AXI_ID_W-1:0] o_axi_arid,
    output logic [   AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [    AXI_LEN_W-1:0] o_axi_arlen,
    output logic [              2:0] o_axi_arsize,
    output logic [              1:0] o_axi_arburst,
    output logic [              3:0] o_axi_arcache,
    output logic [              2:0] o_axi_arprot,
    output logic                     o_axi_arvalid,
    input  logic                     i_axi_arready,
    input  logic [   AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [              1:0] i_axi_rresp,
    input  logic                     i_axi_rlast,
    input  logic                     i_axi_rvalid,
    output logic                     o_axi_rready
);

  logic [    CHUNK_W-1:0] chunk_data_raw;
  logic [      CCE_W-1:0] chunk_cce_raw;
  logic [CHUNK_IDX_W-1:0] chunk_idx_raw;
  logic                   chunk_error_raw;

  ht_bus_rdm u_rdm (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_fetch_valid(i_fetch_valid),
      .o_fetch_ready(o_fetch_ready),
      .i_fetch_base(i_fetch_base),
      .i_fetch_cce(i_fetch_cce),
      .i_fetch_count(i_fetch_count),
      .o_chunk_valid(o_chunk_valid),
      .i_chunk_ready(i_chunk_ready),
      .o_chunk_data(chunk_data_raw),
      .o_chunk_cce(chunk_cce_raw),
      .o_chunk_idx(chunk_idx_raw),
      .o_chunk_error(chunk_error_raw),
      .o_axi_arid(o_axi_arid),
      .o_axi_araddr(o_axi_araddr),
      .o_axi_arlen(o_axi_arlen),
      .o_axi_arsize(o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .o_axi_arcache(o_axi_arcache),
      .o_axi_arprot(o_axi_arprot),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .i_axi_rdata(i_axi_rdata),
      .i_axi_rresp(i_axi_rresp),
      .i_axi_rlast(i_axi_rlast),
      .i_axi_rvalid(i_axi_rvalid),
      .o_axi_rready(o_axi_rready)
  );

  assign o_chunk_data  = o_chunk_valid ? chunk_data_raw : '0;
  assign o_chunk_cce   = o_chunk_valid ? chunk_cce_raw : '0;
  assign o_chunk_idx   = o_chunk_valid ? chunk_idx_raw : '0;
  assign o_chunk_error = o_chunk_valid ? chunk_error_raw : '0;

endmodule
