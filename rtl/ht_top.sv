module ht_top
  import ht_pkg::*;
#(
    parameter bit CACHE_EN = ht_pkg::CACHE_EN_DEFAULT,
    parameter bit ADAPTIVE_EN = ht_pkg::ADAPTIVE_EN_DEFAULT
) (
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

    output logic o_irq
);

  // job handoff
  logic job_req;
  logic cand_valid;
  logic [CAND_W-1:0] cand_idx;
  cand_word_t cand_word;
  logic job_start;
  job_hdr_t job_hdr;
  logic cache_job_start;

  // loads and fetches
  logic load_valid;
  logic load_ready;
  logic [AXI_ADDR_W-1:0] load_base;
  logic [CCE_W-1:0] load_cce;
  logic [FETCH_COUNT_W-1:0] load_count;
  logic fetch_valid;
  logic fetch_ready;
  logic [AXI_ADDR_W-1:0] fetch_base;
  logic [CCE_W-1:0] fetch_cce;
  logic [FETCH_COUNT_W-1:0] fetch_count;
  logic chunk_valid;
  logic chunk_ready;
  logic [CHUNK_W-1:0] chunk_data;
  logic [CCE_W-1:0] chunk_cce;
  logic [CHUNK_IDX_W-1:0] chunk_idx;
  logic chunk_error;
  logic llr_valid;
  logic llr_ready;
  logic [CHUNK_W-1:0] llr_data;
  logic llr_error;

  // rate recovery and tables
  logic rc_valid;
  logic rc_ready;
  code_t rc_code;
  logic rc_bank;
  logic rc_done_valid;
  logic rc_done_ready;
  logic rc_done_error;
  logic [MU_W-1:0] rc_done_mu;
  logic build_valid;
  logic build_ready;
  code_t build_code;
  logic build_bank;
  logic build_done_valid;
  logic build_done_ready;

  // decoding passes
  logic pass_valid;
  logic pass_ready;
  pass_cfg_t pass_cfg;
  logic result_valid;
  logic result_ready;
  pass_result_t result;

  // records
  logic rec_valid;
  logic rec_ready;
  record_t rec;
  logic rec_last;
  job_stats_t rec_stats;

  // clock enables
  logic [LIST-1:0] lane_gate_en;
  logic [PE_GROUPS-1:0] pe_gate_en;
  logic [1:0] llr_bank_gate_en;
  logic [1:0] tab_bank_gate_en;

  // decoder core
  logic ch_rd_en;
  logic ch_rd_bank;
  logic [1:0][BANK_ROW_W-1:0] ch_rd_row;
  logic [1:0][BANK_ROW_LLRS-1:0][LLR_W-1:0] ch_rd_data;
  logic tab_bank;
  logic [FRZ_ROW_W-1:0] frz_row;
  logic [FRZ_ROW_BITS-1:0] frz_bits;
  logic [ROLE_W-1:0] role_idx;
  role_window_t roles;
  logic [NODE_W-1:0] node_idx;
  node_class_e node_class;
  logic [CRC_W-1:0] tab_crc_init;
  logic sort_start;
  logic sort_list8;
  logic upd_valid;
  logic upd_fork;
  logic [LIST-1:0][PM_W-1:0] upd_pen0;
  logic [LIST-1:0][PM_W-1:0] upd_pen1;
  logic [LIST-1:0] upd_hard;
  logic [ROLE_W-1:0] upd_role;
  logic upd_info;
  logic sel_valid;
  logic sel_fork;
  logic [LIST-1:0][LIST_W-1:0] sel_parent;
  logic [LIST-1:0] sel_bit;
  logic [LIST-1:0] sel_live;
  logic [ROLE_W-1:0] sel_role;
  logic sel_info;
  logic [LIST-1:0][PM_W-1:0] pm;
  logic crc_start;
  logic [A_W-1:0] crc_a;
  logic [RNTI_COUNT_W-1:0] crc_rnti_count;
  logic [RNTI_MAX-1:0][RNTI_W-1:0] crc_rnti;
  logic [CRC_W-1:0] crc_init;
  logic bits_valid;
  logic [NODE_BITS_W-1:0] bits_count;
  logic [NODE_BITS_MAX-1:0][ROLE_W-1:0] bits_roles;
  logic [LIST-1:0][NODE_BITS_MAX-1:0] bits;
  logic dec_end;
  logic crc_upd_valid;
  logic [LIST-1:0][LIST_W-1:0] crc_upd_parent;
  logic [LIST-1:0] crc_upd_bit;
  logic [LIST-1:0] live;
  logic crc_abort;
  logic [K_W-1:0] crc_depth;
  logic final_valid;
  logic final_found;
  logic [LIST_W-1:0] final_lane;
  logic [RNTI_IDX_W-1:0] final_rnti_idx;
  logic [PM_W-1:0] final_metric;

  ht_bus u_bus (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_awprot (i_axil_awprot),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .o_axil_bresp  (o_axil_bresp),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .i_axil_araddr (i_axil_araddr),
      .i_axil_arprot (i_axil_arprot),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axi_arid    (o_axi_arid),
      .o_axi_araddr  (o_axi_araddr),
      .o_axi_arlen   (o_axi_arlen),
      .o_axi_arsize  (o_axi_arsize),
      .o_axi_arburst (o_axi_arburst),
      .o_axi_arcache (o_axi_arcache),
      .o_axi_arprot  (o_axi_arprot),
      .o_axi_arvalid (o_axi_arvalid),
      .i_axi_arready (i_axi_arready),
      .i_axi_rid     (i_axi_rid),
      .i_axi_rdata   (i_axi_rdata),
      .i_axi_rresp   (i_axi_rresp),
      .i_axi_rlast   (i_axi_rlast),
      .i_axi_rvalid  (i_axi_rvalid),
      .o_axi_rready  (o_axi_rready),
      .o_axi_awid    (o_axi_awid),
      .o_axi_awaddr  (o_axi_awaddr),
      .o_axi_awlen   (o_axi_awlen),
      .o_axi_awsize  (o_axi_awsize),
      .o_axi_awburst (o_axi_awburst),
      .o_axi_awcache (o_axi_awcache),
      .o_axi_awprot  (o_axi_awprot),
      .o_axi_awvalid (o_axi_awvalid),
      .i_axi_awready (i_axi_awready),
      .o_axi_wdata   (o_axi_wdata),
      .o_axi_wstrb   (o_axi_wstrb),
      .o_axi_wlast   (o_axi_wlast),
      .o_axi_wvalid  (o_axi_wvalid),
      .i_axi_wready  (i_axi_wready),
      .i_axi_bid     (i_axi_bid),
      .i_axi_bresp   (i_axi_bresp),
      .i_axi_bvalid  (i_axi_bvalid),
      .o_axi_bready  (o_axi_bready),
      .o_irq         (o_irq),
      .i_job_req     (job_req),
      .o_cand_valid  (cand_valid),
      .o_cand_idx    (cand_idx),
      .o_cand_word   (cand_word),
      .o_job_start   (job_start),
      .o_job_hdr     (job_hdr),
      .i_fetch_valid (fetch_valid),
      .o_fetch_ready (fetch_ready),
      .i_fetch_base  (fetch_base),
      .i_fetch_cce   (fetch_cce),
      .i_fetch_count (fetch_count),
      .o_chunk_valid (chunk_valid),
      .i_chunk_ready (chunk_ready),
      .o_chunk_data  (chunk_data),
      .o_chunk_cce   (chunk_cce),
      .o_chunk_idx   (chunk_idx),
      .o_chunk_error (chunk_error),
      .i_rec_valid   (rec_valid),
      .o_rec_ready   (rec_ready),
      .i_rec         (rec),
      .i_rec_last    (rec_last),
      .i_rec_stats   (rec_stats)
  );

  if (CACHE_EN) begin : g_cache
    ht_ccecache u_ccecache (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_job_start  (cache_job_start),
        .i_load_valid (load_valid),
        .o_load_ready (load_ready),
        .i_load_base  (load_base),
        .i_load_cce   (load_cce),
        .i_load_count (load_count),
        .o_fetch_valid(fetch_valid),
        .i_fetch_ready(fetch_ready),
        .o_fetch_base (fetch_base),
        .o_fetch_cce  (fetch_cce),
        .o_fetch_count(fetch_count),
        .i_chunk_valid(chunk_valid),
        .o_chunk_ready(chunk_ready),
        .i_chunk_data (chunk_data),
        .i_chunk_cce  (chunk_cce),
        .i_chunk_idx  (chunk_idx),
        .i_chunk_error(chunk_error),
        .o_llr_valid  (llr_valid),
        .i_llr_ready  (llr_ready),
        .o_llr_data   (llr_data),
        .o_llr_error  (llr_error)
    );
  end else begin : g_no_cache
    // every candidate fetches its own cces, in order
    assign fetch_valid = load_valid;
    assign load_ready = fetch_ready;
    assign fetch_base = load_base;
    assign fetch_cce = load_cce;
    assign fetch_count = load_count;
    assign llr_valid = chunk_valid;
    assign chunk_ready = llr_ready;
    assign llr_data = chunk_data;
    assign llr_error = chunk_error;
  end

  ht_search #(
      .ADAPTIVE_EN(ADAPTIVE_EN)
  ) u_search (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_job_req         (job_req),
      .i_cand_valid      (cand_valid),
      .i_cand_idx        (cand_idx),
      .i_cand_word       (cand_word),
      .i_job_start       (job_start),
      .i_job_hdr         (job_hdr),
      .o_cache_job_start (cache_job_start),
      .o_load_valid      (load_valid),
      .i_load_ready      (load_ready),
      .o_load_base       (load_base),
      .o_load_cce        (load_cce),
      .o_load_count      (load_count),
      .o_rc_valid        (rc_valid),
      .i_rc_ready        (rc_ready),
      .o_rc_code         (rc_code),
      .o_rc_bank         (rc_bank),
      .i_rc_done_valid   (rc_done_valid),
      .o_rc_done_ready   (rc_done_ready),
      .i_rc_done_error   (rc_done_error),
      .i_rc_done_mu      (rc_done_mu),
      .o_build_valid     (build_valid),
      .i_build_ready     (build_ready),
      .o_build_code      (build_code),
      .o_build_bank      (build_bank),
      .i_build_done_valid(build_done_valid),
      .o_build_done_ready(build_done_ready),
      .o_pass_valid      (pass_valid),
      .i_pass_ready      (pass_ready),
      .o_pass_cfg        (pass_cfg),
      .i_result_valid    (result_valid),
      .o_result_ready    (result_ready),
      .i_result          (result),
      .o_rec_valid       (rec_valid),
      .i_rec_ready       (rec_ready),
      .o_rec             (rec),
      .o_rec_last        (rec_last),
      .o_rec_stats       (rec_stats),
      .o_lane_gate_en    (lane_gate_en),
      .o_pe_gate_en      (pe_gate_en),
      .o_llr_bank_gate_en(llr_bank_gate_en),
      .o_tab_bank_gate_en(tab_bank_gate_en)
  );

  ht_ratercv u_ratercv (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start_valid (rc_valid),
      .o_start_ready (rc_ready),
      .i_start_code  (rc_code),
      .i_start_bank  (rc_bank),
      .i_llr_valid   (llr_valid),
      .o_llr_ready   (llr_ready),
      .i_llr_data    (llr_data),
      .i_llr_error   (llr_error),
      .o_done_valid  (rc_done_valid),
      .i_done_ready  (rc_done_ready),
      .o_done_error  (rc_done_error),
      .o_done_mu     (rc_done_mu),
      .i_rd_en       (ch_rd_en),
      .i_rd_bank     (ch_rd_bank),
      .i_rd_row      (ch_rd_row),
      .o_rd_data     (ch_rd_data),
      .i_bank_gate_en(llr_bank_gate_en)
  );

  ht_frozen u_frozen (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_build_valid (build_valid),
      .o_build_ready (build_ready),
      .i_build_code  (build_code),
      .i_build_bank  (build_bank),
      .o_done_valid  (build_done_valid),
      .i_done_ready  (build_done_ready),
      .i_rd_bank     (tab_bank),
      .i_frz_row     (frz_row),
      .o_frz_bits    (frz_bits),
      .i_role_idx    (role_idx),
      .o_roles       (roles),
      .i_node_idx    (node_idx),
      .o_node_class  (node_class),
      .o_crc_init    (tab_crc_init),
      .i_bank_gate_en(tab_bank_gate_en)
  );

  ht_sclcore u_sclcore (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_pass_valid    (pass_valid),
      .o_pass_ready    (pass_ready),
      .i_pass_cfg      (pass_cfg),
      .o_result_valid  (result_valid),
      .i_result_ready  (result_ready),
      .o_result        (result),
      .o_ch_rd_en      (ch_rd_en),
      .o_ch_rd_bank    (ch_rd_bank),
      .o_ch_rd_row     (ch_rd_row),
      .i_ch_rd_data    (ch_rd_data),
      .o_tab_bank      (tab_bank),
      .o_frz_row       (frz_row),
      .i_frz_bits      (frz_bits),
      .o_role_idx      (role_idx),
      .i_roles         (roles),
      .o_node_idx      (node_idx),
      .i_node_class    (node_class),
      .i_crc_init      (tab_crc_init),
      .o_sort_start    (sort_start),
      .o_sort_list8    (sort_list8),
      .o_upd_valid     (upd_valid),
      .o_upd_fork      (upd_fork),
      .o_upd_pen0      (upd_pen0),
      .o_upd_pen1      (upd_pen1),
      .o_upd_hard      (upd_hard),
      .o_upd_role      (upd_role),
      .o_upd_info      (upd_info),
      .i_pm            (pm),
      .o_crc_start     (crc_start),
      .o_crc_a         (crc_a),
      .o_crc_rnti_count(crc_rnti_count),
      .o_crc_rnti      (crc_rnti),
      .o_crc_init      (crc_init),
      .o_bits_valid    (bits_valid),
      .o_bits_count    (bits_count),
      .o_bits_roles    (bits_roles),
      .o_bits          (bits),
      .o_end           (dec_end),
      .i_upd_valid     (crc_upd_valid),
      .i_upd_parent    (crc_upd_parent),
      .i_upd_bit       (crc_upd_bit),
      .i_live          (live),
      .i_abort         (crc_abort),
      .i_depth         (crc_depth),
      .i_final_valid   (final_valid),
      .i_final_found   (final_found),
      .i_final_lane    (final_lane),
      .i_final_rnti_idx(final_rnti_idx),
      .i_final_metric  (final_metric),
      .i_lane_gate_en  (lane_gate_en),
      .i_pe_gate_en    (pe_gate_en)
  );

  ht_pmsort u_pmsort (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (sort_start),
      .i_list8     (sort_list8),
      .i_upd_valid (upd_valid),
      .i_upd_fork  (upd_fork),
      .i_upd_pen0  (upd_pen0),
      .i_upd_pen1  (upd_pen1),
      .i_upd_hard  (upd_hard),
      .i_upd_role  (upd_role),
      .i_upd_info  (upd_info),
      .i_live      (live),
      .o_sel_valid (sel_valid),
      .o_sel_fork  (sel_fork),
      .o_sel_parent(sel_parent),
      .o_sel_bit   (sel_bit),
      .o_sel_live  (sel_live),
      .o_sel_role  (sel_role),
      .o_sel_info  (sel_info),
      .o_pm        (pm)
  );

  ht_crcsel u_crcsel (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (crc_start),
      .i_a             (crc_a),
      .i_rnti_count    (crc_rnti_count),
      .i_rnti          (crc_rnti),
      .i_crc_init      (crc_init),
      .i_sel_valid     (sel_valid),
      .i_sel_fork      (sel_fork),
      .i_sel_parent    (sel_parent),
      .i_sel_bit       (sel_bit),
      .i_sel_live      (sel_live),
      .i_sel_role      (sel_role),
      .i_sel_info      (sel_info),
      .i_pm            (pm),
      .i_bits_valid    (bits_valid),
      .i_bits_count    (bits_count),
      .i_bits_roles    (bits_roles),
      .i_bits          (bits),
      .i_end           (dec_end),
      .o_upd_valid     (crc_upd_valid),
      .o_upd_parent    (crc_upd_parent),
      .o_upd_bit       (crc_upd_bit),
      .o_live          (live),
      .o_abort         (crc_abort),
      .o_depth         (crc_depth),
      .o_final_valid   (final_valid),
      .o_final_found   (final_found),
      .o_final_lane    (final_lane),
      .o_final_rnti_idx(final_rnti_idx),
      .o_final_metric  (final_metric)
  );

`ifndef SYNTHESIS
  localparam int CONTROL_OUTPUTS = 11;

  logic [CONTROL_OUTPUTS-1:0] port_control;
  logic rc_busy_r;
  logic rc_bank_r;
  logic build_busy_r;
  logic build_bank_r;

  assign port_control = {
    o_axil_awready,
    o_axil_wready,
    o_axil_bvalid,
    o_axil_arready,
    o_axil_rvalid,
    o_axi_arvalid,
    o_axi_rready,
    o_axi_awvalid,
    o_axi_wvalid,
    o_axi_bready,
    o_irq
  };

  // recovery and table build in flight, from the handshakes alone
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rc_busy_r <= 1'b0;
      build_busy_r <= 1'b0;
    end else begin
      if (rc_valid && rc_ready) rc_busy_r <= 1'b1;
      else if (rc_done_valid && rc_done_ready) rc_busy_r <= 1'b0;
      if (build_valid && build_ready) build_busy_r <= 1'b1;
      else if (build_done_valid && build_done_ready) build_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rc_valid && rc_ready) rc_bank_r <= rc_bank;
    if (build_valid && build_ready) build_bank_r <= build_bank;
  end

  // every ready, valid and interrupt output low in reset and known after it
  assert property (@(posedge i_clk) !i_rst_n |-> port_control == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(port_control));

  // a pass starts only on a bank whose llrs and tables are complete
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pass_valid && pass_ready |-> !(rc_busy_r && rc_bank_r == pass_cfg.bank)
      && !(build_busy_r && build_bank_r == pass_cfg.bank));

  // a pass is offered only to an idle core, which is ready for it
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_valid |-> pass_ready);

  // the decoder never reads the channel bank that recovery is writing
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ch_rd_en |-> !(rc_busy_r && rc_bank_r == ch_rd_bank));
`endif

endmodule
