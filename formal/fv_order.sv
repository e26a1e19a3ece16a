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

  // five jobs can be open between the decoder and the ring, so results of eight are kept
  localparam int JOB_W = 3;

  `include "fv_wrm_env.svh"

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

  // job tables against retirement, which make the gate check inductive
  logic [JOB_W:0] ret_job;
  logic [JOB_W:0] jobs_open;

  assign ret_job   = ret_job_r + (JOB_W + 1)'(ret_tag != ret_tag_r);
  assign jobs_open = started_jobs_r - ret_job;

  always_comb begin
    if (i_rst_n) begin
      assert (ret_tag_r == ret_job_r[0] && ret_tag == ret_job[0] && fill_r == started_jobs_r[0]);
      assert (jobs_open <= (JOB_W + 1)'(2));
      assert (busy_r[ret_tag] == (jobs_open != '0) && busy_r[!ret_tag] == (jobs_open == 3'd2));
      if (busy_r[ret_tag]) assert (table_job_r[ret_tag] == ret_job);
      if (busy_r[!ret_tag]) assert (table_job_r[!ret_tag] == ret_job + 1'b1);
      assert (ret_open == (u_ret.state_r != '0));
      if (ret_open) assert (busy_r[ret_tag] && ret_tag == ret_tag_r);
    end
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

`ifdef FV_ONE_JOB_OPEN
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

  `include "fv_wrm_ring.svh"
`endif

endmodule
