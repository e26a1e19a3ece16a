module fv_order
  import ht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // job tables of the order unit
    input logic               i_job_start,
    input logic [COUNT_W-1:0] i_job_count,

    // results from the decoder, in any order inside a job
    input logic                 i_res_valid,
    input logic    [CAND_W-1:0] i_res_cand,
    input status_e              i_res_status,
    input logic    [       1:0] i_res_rnti,
    input logic    [ A_MAX-1:0] i_res_payload,
    input logic    [  PM_W-1:0] i_res_metric,
    input logic    [   A_W-1:0] i_res_a,
    input logic    [ CCE_W-1:0] i_res_cce,
    input logic    [ CCE_W-1:0] i_res_last_cce,

    // ring set-up, taken in reset
    input logic [AXI_ADDR_W-5:0] i_ring_base,
    input logic [RING_IDX_W-1:0] i_ring_size,

    // memory
    input logic       i_axi_awready,
    input logic       i_axi_wready,
    input logic [1:0] i_axi_bresp,
    input logic       i_axi_bvalid
);

  localparam int JOB_W = 2;
  localparam int CNT_W = 3;

  // first cycle in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // ring registers, written before the first job
  logic [AXI_ADDR_W-5:0] base_r;
  logic [RING_IDX_W-1:0] size_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r <= i_ring_base;
      size_r <= i_ring_size;
    end
  end

  always_comb begin
    if (!i_rst_n) assume (i_ring_size != '0 && i_ring_size <= RING_IDX_W'(RING_SIZE_MAX));
  end

  // job tables: filled in turn, busy until the last record of the job has retired
  logic [1:0] busy_r;
  logic [1:0][COUNT_W-1:0] count_r;
  logic [1:0][CAND_MAX-1:0] given_r;
  logic fill_r;
  logic ret_open;
  logic ret_tag;
  logic ret_retired;

  always_comb begin
    if (i_job_start) begin
      assume (!busy_r[fill_r]);
      assume (i_job_count != '0 && i_job_count <= COUNT_W'(CAND_MAX));
      assume (RING_IDX_W'(i_job_count) <= size_r);
    end
    if (i_res_valid) begin
      assume (ret_open && busy_r[ret_tag]);
      assume (COUNT_W'(i_res_cand) < count_r[ret_tag] && !given_r[ret_tag][i_res_cand]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= '0;
      given_r <= '0;
      fill_r  <= 1'b0;
    end else begin
      if (i_res_valid) given_r[ret_tag][i_res_cand] <= 1'b1;
      if (ret_retired) busy_r[ret_tag] <= 1'b0;
      if (i_job_start) begin
        busy_r[fill_r] <= 1'b1;
        given_r[fill_r] <= '0;
        count_r[fill_r] <= i_job_count;
        fill_r <= !fill_r;
      end
    end
  end

  // results as the decoder reports them
  record_t res_rec;

  always_comb begin
    res_rec = '0;
    res_rec.status = i_res_status;
    res_rec.cand = i_res_cand;
    res_rec.metric = i_res_metric;
    if (i_res_status == ST_FOUND || i_res_status == ST_NOT_FOUND || i_res_status == ST_DUPLICATE)
      res_rec.rnti_idx = i_res_rnti;
    if (i_res_status == ST_FOUND) res_rec.payload = i_res_payload;
  end

  // two payload bits are enough for equal and different payloads, and the metric is
  // only carried, so the rest is held at zero to keep the store compare small
  always_comb begin
    if (i_res_valid) begin
      assume (i_res_status inside {ST_NOT_FOUND, ST_FOUND, ST_BUS_ERROR, ST_CONFIG_ERROR});
      assume (i_res_payload[A_MAX-1:2] == '0 && i_res_metric[PM_W-1:2] == '0);
    end
  end

  logic rec_valid;
  logic rec_ready;
  record_t rec;
  logic rec_last;
  job_stats_t rec_stats;

  ht_search_ret u_ret (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tab_busy    (busy_r),
      .i_tab_count   (count_r),
      .i_res_valid   (i_res_valid),
      .i_res_tag     (ret_tag),
      .i_res_rec     (res_rec),
      .i_res_a       (i_res_a),
      .i_res_cce     (i_res_cce),
      .i_res_last_cce(i_res_last_cce),
      .i_res_passes  (2'd1),
      .i_res_rerun   (1'b0),
      .i_res_aborts  (2'd0),
      .i_res_depth   ('0),
      .o_open        (ret_open),
      .o_tag         (ret_tag),
      .o_retired     (ret_retired),
      .o_rec_valid   (rec_valid),
      .i_rec_ready   (rec_ready),
      .o_rec         (rec),
      .o_rec_last    (rec_last),
      .o_rec_stats   (rec_stats)
  );

  logic [RING_IDX_W-1:0] ring_wr;
  logic job_done;
  logic job_error;
  job_stats_t job_stats;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic bready;

  ht_bus_wrm u_wrm (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rec_valid  (rec_valid),
      .o_rec_ready  (rec_ready),
      .i_rec        (rec),
      .i_rec_last   (rec_last),
      .i_rec_stats  (rec_stats),
      .i_ring_base  (base_r),
      .i_ring_size  (size_r),
      .i_ring_clear (1'b0),
      .o_ring_wr    (ring_wr),
      .o_job_done   (job_done),
      .o_job_error  (job_error),
      .o_job_stats  (job_stats),
      .o_axi_awid   (awid),
      .o_axi_awaddr (awaddr),
      .o_axi_awlen  (awlen),
      .o_axi_awsize (awsize),
      .o_axi_awburst(awburst),
      .o_axi_awcache(awcache),
      .o_axi_awprot (awprot),
      .o_axi_awvalid(awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_wdata  (wdata),
      .o_axi_wstrb  (wstrb),
      .o_axi_wlast  (wlast),
      .o_axi_wvalid (wvalid),
      .i_axi_wready (i_axi_wready),
      .i_axi_bresp  (i_axi_bresp),
      .i_axi_bvalid (i_axi_bvalid),
      .o_axi_bready (bready)
  );

  // memory: a response only for a burst whose address and last beat were taken
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic [CNT_W-1:0] aw_count_r;
  logic [CNT_W-1:0] wl_count_r;
  logic [CNT_W-1:0] b_count_r;
  logic [(1<<CNT_W)-1:0][AXI_LEN_W-1:0] len_r;

  assign aw_fire = awvalid && i_axi_awready;
  assign w_fire  = wvalid && i_axi_wready;
  assign b_fire  = i_axi_bvalid && bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_count_r <= '0;
      wl_count_r <= '0;
      b_count_r  <= '0;
    end else begin
      if (aw_fire) aw_count_r <= aw_count_r + 1'b1;
      if (w_fire && wlast) wl_count_r <= wl_count_r + 1'b1;
      if (b_fire) b_count_r <= b_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_fire) len_r[aw_count_r] <= awlen;
  end

  always_comb begin
    if (i_rst_n && i_axi_bvalid) assume (b_count_r != aw_count_r && b_count_r != wl_count_r);
  end

  // expected records: the result of each candidate, by job
  logic [JOB_W:0] started_jobs_r;
  record_t expect_r[1<<JOB_W][CAND_MAX];
  logic [1:0][JOB_W:0] table_job_r;
  logic [JOB_W:0] ret_job_r;
  logic [JOB_W:0] res_job;

  assign res_job = table_job_r[ret_tag];

  always_ff @(posedge i_clk) begin
    if (i_res_valid) expect_r[res_job[JOB_W-1:0]][i_res_cand] <= res_rec;
    if (i_job_start) table_job_r[fill_r] <= started_jobs_r;
  end

  logic ret_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_tag_r <= 1'b0;
      ret_job_r <= '0;
    end else begin
      ret_tag_r <= ret_tag;
      if (ret_tag != ret_tag_r) ret_job_r <= ret_job_r + 1'b1;
    end
  end

  // results reach the store only for the job being retired
`ifdef FV_ONE_JOB_OPEN
  always_comb begin
    if (i_res_valid) assume (res_job == ret_job_r);
  end
`else
  always_comb begin
    if (i_rst_n && i_res_valid && ret_open) assert (res_job == ret_job_r);
  end
`endif

  // jobs in start order, with the table each one used
  logic [(1<<JOB_W)-1:0][COUNT_W-1:0] job_count_r;
  logic [JOB_W:0] w_job_r;
  logic [CAND_W-1:0] w_cand_r;
  logic [JOB_W:0] done_job_r;
  record_t w_rec;
  record_t w_expect;
  logic [COUNT_W-1:0] w_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) started_jobs_r <= '0;
    else if (i_job_start) started_jobs_r <= started_jobs_r + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (i_job_start) job_count_r[started_jobs_r[JOB_W-1:0]] <= i_job_count;
  end

  assign w_rec = record_t'(wdata[$bits(record_t)-1:0]);
  assign w_count = job_count_r[w_job_r[JOB_W-1:0]];
  assign w_expect = expect_r[w_job_r[JOB_W-1:0]][w_cand_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_job_r <= '0;
      w_cand_r <= '0;
      done_job_r <= '0;
    end else begin
      if (w_fire) begin
        if (COUNT_W'(w_cand_r) == w_count - 1'b1) begin
          w_cand_r <= '0;
          w_job_r  <= w_job_r + 1'b1;
        end else begin
          w_cand_r <= w_cand_r + 1'b1;
        end
      end
      if (job_done) done_job_r <= done_job_r + 1'b1;
    end
  end

  // every record leaves once, in job order, carrying its own result
  always_comb begin
    if (i_rst_n && wvalid) begin
      assert (w_job_r != started_jobs_r);
      assert (w_rec.cand == w_cand_r);
      if (w_expect.status == ST_FOUND) begin
        assert (w_rec.status == ST_FOUND || w_rec.status == ST_DUPLICATE);
        if (w_rec.status == ST_FOUND)
          assert (w_rec == w_expect);
          else assert (w_rec.rnti_idx == w_expect.rnti_idx && w_rec.metric == w_expect.metric);
      end else begin
        assert (w_rec == w_expect);
      end
    end
  end

  // a job is done after all its records were written, jobs in order
  always_comb begin
    if (i_rst_n && job_done) begin
      assert (done_job_r != started_jobs_r);
      assert (w_job_r != done_job_r);
    end
  end

  // the last records of a first and a second job reach the ring
  always_comb begin
    if (i_rst_n) begin
      cover (w_fire && w_job_r == 3'd0 && COUNT_W'(w_cand_r) == w_count - 1'b1);
      cover (w_fire && w_job_r == 3'd1 && COUNT_W'(w_cand_r) == w_count - 1'b1);
    end
  end

  // records placed at consecutive ring slots from the base
  logic [RING_IDX_W-1:0] pos_r;
  logic [  RING_IDX_W:0] pos_end;

  assign pos_end = (RING_IDX_W + 1)'(pos_r) + (RING_IDX_W + 1)'(awlen) + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pos_r <= '0;
    else if (aw_fire) pos_r <= (pos_end == (RING_IDX_W + 1)'(size_r)) ? '0 : RING_IDX_W'(pos_end);
  end

  always_comb begin
    if (i_rst_n && awvalid) begin
      assert (pos_end <= (RING_IDX_W + 1)'(size_r));
      assert (awaddr[AXI_ADDR_W-1:4] == base_r + (AXI_ADDR_W - 4)'(pos_r));
    end
  end

endmodule
