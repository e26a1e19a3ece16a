module ht_bus
  import ht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // axi4-lite slave
    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic [ AXI_PROT_W-1:0] i_axil_awprot,
    input  logic                   i_axil_awvalid,
    output logic                   o_axil_awready,
    input  logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [AXIL_STRB_W-1:0] i_axil_wstrb,
    input  logic                   i_axil_wvalid,
    output logic                   o_axil_wready,
    output logic [ AXI_RESP_W-1:0] o_axil_bresp,
    output logic                   o_axil_bvalid,
    input  logic                   i_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic [ AXI_PROT_W-1:0] i_axil_arprot,
    input  logic                   i_axil_arvalid,
    output logic                   o_axil_arready,
    output logic [AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [ AXI_RESP_W-1:0] o_axil_rresp,
    output logic                   o_axil_rvalid,
    input  logic                   i_axil_rready,

    // axi4 master, read
    output logic [   AXI_ID_W-1:0] o_axi_arid,
    output logic [ AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [  AXI_LEN_W-1:0] o_axi_arlen,
    output logic [ AXI_SIZE_W-1:0] o_axi_arsize,
    output logic [AXI_BURST_W-1:0] o_axi_arburst,
    output logic [AXI_CACHE_W-1:0] o_axi_arcache,
    output logic [ AXI_PROT_W-1:0] o_axi_arprot,
    output logic                   o_axi_arvalid,
    input  logic                   i_axi_arready,
    input  logic [   AXI_ID_W-1:0] i_axi_rid,
    input  logic [ AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [ AXI_RESP_W-1:0] i_axi_rresp,
    input  logic                   i_axi_rlast,
    input  logic                   i_axi_rvalid,
    output logic                   o_axi_rready,

    // axi4 master, write
    output logic [   AXI_ID_W-1:0] o_axi_awid,
    output logic [ AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [  AXI_LEN_W-1:0] o_axi_awlen,
    output logic [ AXI_SIZE_W-1:0] o_axi_awsize,
    output logic [AXI_BURST_W-1:0] o_axi_awburst,
    output logic [AXI_CACHE_W-1:0] o_axi_awcache,
    output logic [ AXI_PROT_W-1:0] o_axi_awprot,
    output logic                   o_axi_awvalid,
    input  logic                   i_axi_awready,
    output logic [ AXI_DATA_W-1:0] o_axi_wdata,
    output logic [ AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                   o_axi_wlast,
    output logic                   o_axi_wvalid,
    input  logic                   i_axi_wready,
    input  logic [   AXI_ID_W-1:0] i_axi_bid,
    input  logic [ AXI_RESP_W-1:0] i_axi_bresp,
    input  logic                   i_axi_bvalid,
    output logic                   o_axi_bready,

    output logic o_irq,

    // job handoff
    input  logic                    i_job_req,
    output logic                    o_cand_valid,
    output logic       [CAND_W-1:0] o_cand_idx,
    output cand_word_t              o_cand_word,
    output logic                    o_job_start,
    output job_hdr_t                o_job_hdr,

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

  // ring registers
  logic [RING_BASE_W-1:0] ring_base;
  logic [RING_IDX_W-1:0] ring_size;
  logic [RING_IDX_W:0] ring_span;
  logic [RING_IDX_W-1:0] ring_rd;
  logic ring_rd_write;
  logic ring_clear;
  logic [RING_IDX_W-1:0] ring_wr;
  logic [RING_IDX_W-1:0] ring_rsv;

  // staging and doorbell
  logic queue_req;
  logic queue_doorbell;
  logic [SLOT_WORD_W-1:0] queue_word;
  logic [AXIL_DATA_W-1:0] queue_wdata;
  logic [AXIL_STRB_W-1:0] queue_wstrb;
  logic queue_done;
  logic queue_error;
  logic [SLOT_W:0] jobs;
  logic running;
  logic waiting;

  // job done
  logic job_done;
  logic job_error;
  job_stats_t job_stats;

  // slave prot and the response ids of the id-0 master are not used
  // verilator lint_off UNUSEDSIGNAL
  logic [AXI_PROT_W-1:0] unused_prot;
  logic [AXI_ID_W-1:0] unused_id;
  // verilator lint_on UNUSEDSIGNAL

  assign unused_prot = i_axil_awprot ^ i_axil_arprot;
  assign unused_id   = i_axi_rid ^ i_axi_bid;

  ht_bus_regs u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_axil_awaddr   (i_axil_awaddr),
      .i_axil_awvalid  (i_axil_awvalid),
      .o_axil_awready  (o_axil_awready),
      .i_axil_wdata    (i_axil_wdata),
      .i_axil_wstrb    (i_axil_wstrb),
      .i_axil_wvalid   (i_axil_wvalid),
      .o_axil_wready   (o_axil_wready),
      .o_axil_bresp    (o_axil_bresp),
      .o_axil_bvalid   (o_axil_bvalid),
      .i_axil_bready   (i_axil_bready),
      .i_axil_araddr   (i_axil_araddr),
      .i_axil_arvalid  (i_axil_arvalid),
      .o_axil_arready  (o_axil_arready),
      .o_axil_rdata    (o_axil_rdata),
      .o_axil_rresp    (o_axil_rresp),
      .o_axil_rvalid   (o_axil_rvalid),
      .i_axil_rready   (i_axil_rready),
      .o_irq           (o_irq),
      .o_queue_req     (queue_req),
      .o_queue_doorbell(queue_doorbell),
      .o_queue_word    (queue_word),
      .o_queue_wdata   (queue_wdata),
      .o_queue_wstrb   (queue_wstrb),
      .i_queue_done    (queue_done),
      .i_queue_error   (queue_error),
      .i_jobs          (jobs),
      .i_running       (running),
      .i_waiting       (waiting),
      .i_ring_rsv      (ring_rsv),
      .o_ring_base     (ring_base),
      .o_ring_size     (ring_size),
      .o_ring_span     (ring_span),
      .o_ring_rd       (ring_rd),
      .o_ring_rd_write (ring_rd_write),
      .o_ring_clear    (ring_clear),
      .i_ring_wr       (ring_wr),
      .i_job_done      (job_done),
      .i_job_error     (job_error),
      .i_job_stats     (job_stats)
  );

  ht_bus_queue u_queue (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_req          (queue_req),
      .i_req_doorbell (queue_doorbell),
      .i_req_word     (queue_word),
      .i_req_wdata    (queue_wdata),
      .i_req_wstrb    (queue_wstrb),
      .o_req_done     (queue_done),
      .o_req_error    (queue_error),
      .i_ring_size    (ring_size),
      .i_ring_span    (ring_span),
      .i_ring_rd      (ring_rd),
      .i_ring_rd_write(ring_rd_write),
      .i_ring_clear   (ring_clear),
      .o_ring_rsv     (ring_rsv),
      .o_jobs         (jobs),
      .o_running      (running),
      .o_waiting      (waiting),
      .i_job_done     (job_done),
      .i_job_req      (i_job_req),
      .o_cand_valid   (o_cand_valid),
      .o_cand_idx     (o_cand_idx),
      .o_cand_word    (o_cand_word),
      .o_job_start    (o_job_start),
      .o_job_hdr      (o_job_hdr)
  );

  ht_bus_rdm u_rdm (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_fetch_valid(i_fetch_valid),
      .o_fetch_ready(o_fetch_ready),
      .i_fetch_base (i_fetch_base),
      .i_fetch_cce  (i_fetch_cce),
      .i_fetch_count(i_fetch_count),
      .o_chunk_valid(o_chunk_valid),
      .i_chunk_ready(i_chunk_ready),
      .o_chunk_data (o_chunk_data),
      .o_chunk_cce  (o_chunk_cce),
      .o_chunk_idx  (o_chunk_idx),
      .o_chunk_error(o_chunk_error),
      .o_axi_arid   (o_axi_arid),
      .o_axi_araddr (o_axi_araddr),
      .o_axi_arlen  (o_axi_arlen),
      .o_axi_arsize (o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .o_axi_arcache(o_axi_arcache),
      .o_axi_arprot (o_axi_arprot),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (i_axi_rlast),
      .i_axi_rvalid (i_axi_rvalid),
      .o_axi_rready (o_axi_rready)
  );

  ht_bus_wrm u_wrm (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rec_valid  (i_rec_valid),
      .o_rec_ready  (o_rec_ready),
      .i_rec        (i_rec),
      .i_rec_last   (i_rec_last),
      .i_rec_stats  (i_rec_stats),
      .i_ring_base  (ring_base),
      .i_ring_size  (ring_size),
      .i_ring_clear (ring_clear),
      .o_ring_wr    (ring_wr),
      .o_job_done   (job_done),
      .o_job_error  (job_error),
      .o_job_stats  (job_stats),
      .o_axi_awid   (o_axi_awid),
      .o_axi_awaddr (o_axi_awaddr),
      .o_axi_awlen  (o_axi_awlen),
      .o_axi_awsize (o_axi_awsize),
      .o_axi_awburst(o_axi_awburst),
      .o_axi_awcache(o_axi_awcache),
      .o_axi_awprot (o_axi_awprot),
      .o_axi_awvalid(o_axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_wdata  (o_axi_wdata),
      .o_axi_wstrb  (o_axi_wstrb),
      .o_axi_wlast  (o_axi_wlast),
      .o_axi_wvalid (o_axi_wvalid),
      .i_axi_wready (i_axi_wready),
      .i_axi_bresp  (i_axi_bresp),
      .i_axi_bvalid (i_axi_bvalid),
      .o_axi_bready (o_axi_bready)
  );

endmodule
