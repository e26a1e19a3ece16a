module fv_order
  import ht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // job tables of the order unit
    input logic               i_job_start,
    input logic [COUNT_W-1:0] i_job_count,

    // candidate whose result is followed to the ring, taken in reset
    input logic [       3:0] i_follow_job,
    input logic [CAND_W-1:0] i_follow_cand,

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

  // five jobs can be open between the decoder and the ring, so the counts of eight are kept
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

  // expected record: the result of the followed candidate, by job number
  logic [JOB_W:0] started_jobs_r;
  logic [1:0][JOB_W:0] table_job_r;
  logic [JOB_W:0] ret_job_r;
  logic [JOB_W:0] res_job;
  logic [JOB_W:0] follow_job_r;
  logic [CAND_W-1:0] follow_cand_r;
  record_t follow_rec_r;

  assign res_job = table_job_r[ret_tag];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      follow_job_r  <= i_follow_job;
      follow_cand_r <= i_follow_cand;
    end
    if (i_res_valid && res_job == follow_job_r && i_res_cand == follow_cand_r)
      follow_rec_r <= res_rec;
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

  // job tables against retirement, which make the gate check inductive
  logic [JOB_W:0] ret_job;
  logic [JOB_W:0] jobs_open;

  assign ret_job   = ret_job_r + (JOB_W + 1)'(ret_tag != ret_tag_r);
  assign jobs_open = started_jobs_r - ret_job;

`ifdef FV_ONE_JOB_OPEN
  `define FV_TABLE(e) tables_ok &= (e)
`else
  `define FV_TABLE(e) assert (e)
`endif
  logic tables_ok;

  always_comb begin
    tables_ok = 1'b1;
    if (i_rst_n) begin
      `FV_TABLE(ret_tag_r == ret_job_r[0] && ret_tag == ret_job[0] && fill_r == started_jobs_r[0]);
      `FV_TABLE(jobs_open <= (JOB_W + 1)'(2));
      `FV_TABLE(busy_r[ret_tag] == (jobs_open != '0) && busy_r[!ret_tag] == (jobs_open == 3'd2));
      if (busy_r[ret_tag]) `FV_TABLE(table_job_r[ret_tag] == ret_job);
      if (busy_r[!ret_tag]) `FV_TABLE(table_job_r[!ret_tag] == ret_job + 1'b1);
      `FV_TABLE(ret_open == (u_ret.state_r != '0));
      if (ret_open) `FV_TABLE(busy_r[ret_tag] && ret_tag == ret_tag_r);
    end
  end

  // jobs in start order, with the table each one used
  logic [(1<<JOB_W)-1:0][COUNT_W-1:0] job_count_r;
  logic [JOB_W:0] w_job_r;
  logic [CAND_W-1:0] w_cand_r;
  logic [JOB_W:0] done_job_r;
  record_t w_rec;
  logic [COUNT_W-1:0] w_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) started_jobs_r <= '0;
    else if (i_job_start) started_jobs_r <= started_jobs_r + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (i_job_start) job_count_r[started_jobs_r[JOB_W-1:0]] <= i_job_count;
  end

  assign w_rec   = record_t'(wdata[$bits(record_t)-1:0]);
  assign w_count = job_count_r[w_job_r[JOB_W-1:0]];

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
`ifdef FV_PROVE_BASE
  `define FV_ORDER_LEMMAS
`elsif FV_PROVE_LINKED
  `define FV_ORDER_LEMMAS
`endif

  // every record leaves once, in job order, and the followed one carries its own result
`ifndef FV_ORDER_LEMMAS
  always_comb begin
    if (i_rst_n && wvalid) begin
      assert (w_rec.cand == w_cand_r);
      if (w_job_r == follow_job_r && w_cand_r == follow_cand_r) begin
        if (follow_rec_r.status == ST_FOUND) begin
          assert (w_rec.status == ST_FOUND || w_rec.status == ST_DUPLICATE);
          if (w_rec.status == ST_FOUND) begin
            assert (w_rec == follow_rec_r);
          end else begin
            assert (w_rec.rnti_idx == follow_rec_r.rnti_idx && w_rec.metric == follow_rec_r.metric);
          end
        end else begin
          assert (w_rec == follow_rec_r);
        end
      end
    end
  end
`endif

  // the last records of a first and a second job reach the ring
  always_comb begin
    if (i_rst_n) begin
      cover (w_fire && w_job_r == 3'd0 && COUNT_W'(w_cand_r) == w_count - 1'b1);
      cover (w_fire && w_job_r == 3'd1 && COUNT_W'(w_cand_r) == w_count - 1'b1);
    end
  end

  `include "fv_wrm_ring.svh"

  // invariants of the induction: the records follow one another in job order from retirement
  // to the write port, and the followed one carries its result
  localparam int REC_IDX_W = REC_PTR_W - 1;
  localparam logic [3:0] RT_READ = 4'd2;
  localparam logic [3:0] RT_DATA = 4'd3;
  localparam logic [3:0] RT_CHECK = 4'd4;
  localparam logic [3:0] RT_CREAD = 4'd5;
  localparam logic [3:0] RT_CCMP = 4'd7;
  localparam logic [3:0] RT_OUT = 4'd8;

  typedef struct packed {
    logic [JOB_W:0] job;
    logic [CAND_W-1:0] cand;
  } rec_id_t;

  function automatic logic is_last(rec_id_t id);
    return COUNT_W'(id.cand) == job_count_r[id.job[JOB_W-1:0]] - 1'b1;
  endfunction

  function automatic rec_id_t after(rec_id_t id, logic last);
    if (last) return '{job: id.job + 1'b1, cand: '0};
    return '{job: id.job, cand: id.cand + 1'b1};
  endfunction

  function automatic rec_id_t next_id(rec_id_t id);
    return after(id, is_last(id));
  endfunction

  // a record of a started job, at most three jobs behind retirement, and retired already when
  // it belongs to the job being retired
  function automatic logic in_flight(rec_id_t id);
    logic [JOB_W:0] behind;
    behind = ret_job - id.job;
    return COUNT_W'(id.cand) < job_count_r[id.job[JOB_W-1:0]] &&
        job_count_r[id.job[JOB_W-1:0]] <= COUNT_W'(CAND_MAX) && behind <= (JOB_W + 1)'(3) &&
        (behind != '0 || (ret_open && u_ret.earlier_r[id.cand]));
  endfunction

  // the result itself, or a found result turned into a duplicate
  function automatic logic carries(record_t got, record_t want);
    if (want.status == ST_FOUND && got.status != ST_FOUND)
      return got.status == ST_DUPLICATE && got.rnti_idx == want.rnti_idx &&
          got.metric == want.metric;
    return got == want;
  endfunction

  // candidates of the records taken into the record fifo, and the end of every burst
  rec_id_t in_id_r;
  rec_id_t [REC_DEPTH-1:0] fifo_id_r;
  logic [REC_DEPTH-1:0] fifo_last_r;
  logic [BURSTS-1:0][REC_PTR_W-1:0] burst_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) in_id_r <= '0;
    else if (rec_fire) in_id_r <= next_id(in_id_r);
  end

  always_ff @(posedge i_clk) begin
    if (rec_fire) begin
      fifo_id_r[u_wrm.rec_wr_ptr_r[REC_IDX_W-1:0]]   <= in_id_r;
      fifo_last_r[u_wrm.rec_wr_ptr_r[REC_IDX_W-1:0]] <= rec_last;
    end
    if (u_wrm.issue)
      burst_end_r[u_wrm.burst_tail_r[BURST_IDX_W-1:0]] <=
          u_wrm.rec_as_ptr_r + REC_PTR_W'(u_wrm.beats);
  end

  rec_id_t w_id;
  rec_id_t head_id;
  rec_id_t ret_id;
  rec_id_t fifo_id;
  rec_id_t prev_id;
  logic [3:0] ret_state;
  logic [CAND_MAX-1:0] job_mask;
  logic [REC_IDX_W-1:0] newest;
  logic [REC_IDX_W-1:0] fifo_slot;
  logic [REC_IDX_W-1:0] slot_age;
  logic [REC_PTR_W-1:0] age;
  logic [REC_PTR_W-1:0] end_ptr;
  logic [REC_PTR_W-1:0] start_ptr;
  logic [BURST_PTR_W-1:0] loading;
  logic [BURST_IDX_W-1:0] end_slot;
  logic [JOB_W:0] lasts_sent;
  logic [JOB_W:0] lasts_left;
  logic [1:0] stats_held;
  logic w_burst_last;
  logic ends_burst;

  assign w_id = '{job: w_job_r, cand: w_cand_r};
  assign head_id = u_wrm.wvalid_r ? next_id(w_id) : w_id;
  assign ret_id = '{job: ret_job, cand: ret_open ? u_ret.idx_r : '0};
  assign ret_state = u_ret.state_r;
  assign newest = u_wrm.rec_wr_ptr_r[REC_IDX_W-1:0] - 1'b1;
  assign loading = bursts - w_ptr_ahead;
  assign stats_held = u_wrm.stats_wr_ptr_r - u_wrm.stats_rd_ptr_r;
  assign w_burst_last = u_wrm.burst_last_r[wl_count_r[BURST_IDX_W-1:0]];

  always_comb begin
    for (int c = 0; c < CAND_MAX; c++) job_mask[c] = COUNT_W'(c) < count_r[ret_tag];
  end

  // lemmas on the order of the records. The base lemmas are proved on their own, and each linked
  // lemma in a cycle in which the base lemmas hold and all linked lemmas held in the cycle before.
  localparam int TABLES = 0;
  localparam int RETIRE = 1;
  localparam int OUTPUT = 2;
  localparam int FIFO_ORDER = 3;
  localparam int FIFO_HELD = 4;
  localparam int FIFO_LAST = 5;
  localparam int BURST_END = 6;
  localparam int BURST_LAST = 7;
  localparam int W_PORT = 8;
  localparam int LASTS = 9;
  localparam int JOB_ORDER = 10;
  localparam int LEMMAS = 11;

  localparam logic [LEMMAS-1:0] JOB_LEMMAS = LEMMAS'(2 ** TABLES + 2 ** RETIRE + 2 ** OUTPUT);
  localparam logic [LEMMAS-1:0] END_LEMMAS = LEMMAS'(2 ** BURST_END);
  localparam logic [LEMMAS-1:0] BASE_LEMMAS = JOB_LEMMAS | END_LEMMAS;
  localparam logic [LEMMAS-1:0] LINKED_LEMMAS = ~BASE_LEMMAS;

`ifdef FV_PROVE_BASE
  localparam logic [LEMMAS-1:0] PROVE = `FV_PROVE_BASE;
  localparam logic [LEMMAS-1:0] HOLD = '0;
  localparam logic [LEMMAS-1:0] PREV = '0;
`elsif FV_PROVE_LINKED
  localparam logic [LEMMAS-1:0] PROVE = LEMMAS'(2 ** `FV_PROVE_LINKED);
  localparam logic [LEMMAS-1:0] HOLD = BASE_LEMMAS;
  localparam logic [LEMMAS-1:0] PREV = LINKED_LEMMAS;
`else
  localparam logic [LEMMAS-1:0] PROVE = '0;
  localparam logic [LEMMAS-1:0] HOLD = '1;
  localparam logic [LEMMAS-1:0] PREV = '0;
`endif

  logic [LEMMAS-1:0] lemma;
  logic [LEMMAS-1:0] lemma_r;

  always_comb begin
    lemma = '1;
    fifo_slot = '0;
    fifo_id = '0;
    prev_id = '0;
    slot_age = '0;
    age = '0;
    end_ptr = '0;
    start_ptr = '0;
    end_slot = '0;
    ends_burst = 1'b0;
    lasts_sent = '0;
    lasts_left = '0;
    if (i_rst_n) begin
      lemma[TABLES] = tables_ok;

      // retirement
      lemma[RETIRE] &= ret_state <= RT_OUT;
      for (int t = 0; t < 2; t++) begin
        if (busy_r[t]) begin
          lemma[RETIRE] &= count_r[t] != '0 && count_r[t] <= COUNT_W'(CAND_MAX);
          lemma[RETIRE] &= job_count_r[table_job_r[t][JOB_W-1:0]] == count_r[t];
          if (!(ret_open && ret_tag == 1'(t))) lemma[RETIRE] &= given_r[t] == '0;
        end
      end
      if (ret_open) begin
        lemma[RETIRE] &= COUNT_W'(u_ret.last_idx_r) == count_r[ret_tag] - 1'b1;
        lemma[RETIRE] &= u_ret.idx_r <= u_ret.last_idx_r;
        lemma[RETIRE] &= u_ret.earlier_r == CAND_MAX'((1 << u_ret.idx_r) - 1);
        lemma[RETIRE] &= given_r[ret_tag] == (u_ret.written_r | u_ret.earlier_r);
        lemma[RETIRE] &= (given_r[ret_tag] & ~job_mask) == '0;
        lemma[RETIRE] &= (u_ret.written_r & u_ret.earlier_r) == '0;
      end else begin
        lemma[RETIRE] &= u_ret.written_r == '0;
      end
      if (ret_state >= RT_READ) lemma[RETIRE] &= u_ret.written_r[u_ret.idx_r];

      // output register
      if (u_ret.rec_valid_r) begin
        lemma[OUTPUT] &= in_flight(in_id_r) && next_id(in_id_r) == ret_id;
        lemma[OUTPUT] &= u_ret.rec_last_r == is_last(in_id_r);
      end else begin
        lemma[OUTPUT] &= in_id_r == ret_id;
      end

      // records in the fifo, each after the one before it
      for (int s = 0; s < REC_DEPTH; s++) begin
        fifo_slot = REC_IDX_W'(s);
        slot_age = fifo_slot - u_wrm.rec_w_ptr_r[REC_IDX_W-1:0];
        age = REC_PTR_W'(slot_age);
        fifo_id = fifo_id_r[fifo_slot];
        if (age < u_wrm.rec_count) begin
          prev_id = after(fifo_id_r[fifo_slot-1'b1], fifo_last_r[fifo_slot-1'b1]);
          lemma[FIFO_ORDER] &= fifo_id == (age == '0 ? head_id : prev_id);
          lemma[FIFO_HELD] &= in_flight(fifo_id) && fifo_last_r[fifo_slot] == is_last(fifo_id);
          if (age < to_load) begin
            // a last record assigned to a burst ends it
            ends_burst = 1'b0;
            for (int k = 0; k < BURSTS; k++) begin
              end_slot = u_wrm.burst_w_ptr_r[BURST_IDX_W-1:0] + BURST_IDX_W'(k);
              if (BURST_PTR_W'(k) < loading &&
                  burst_end_r[end_slot] == u_wrm.rec_w_ptr_r + age + 1'b1) begin
                ends_burst = 1'b1;
                lemma[BURST_LAST] &= fifo_last_r[fifo_slot] == u_wrm.burst_last_r[end_slot];
              end
            end
            if (fifo_last_r[fifo_slot]) lemma[FIFO_LAST] &= ends_burst;
          end else if (fifo_last_r[fifo_slot]) begin
            lemma[FIFO_LAST] &= u_wrm.last_pend_r && age == u_wrm.rec_count - 1'b1;
          end
        end
      end
      if (u_wrm.rec_count == '0) lemma[FIFO_ORDER] &= in_id_r == head_id;
      else lemma[FIFO_ORDER] &= after(fifo_id_r[newest], fifo_last_r[newest]) == in_id_r;
      if (u_wrm.last_pend_r) lemma[FIFO_LAST] &= u_wrm.unassigned != '0 && fifo_last_r[newest];

      // bursts with beats still to load, each ending where the next one starts
      for (int k = 0; k < BURSTS; k++) begin
        end_slot = u_wrm.burst_w_ptr_r[BURST_IDX_W-1:0] + BURST_IDX_W'(k);
        end_ptr  = burst_end_r[end_slot];
        if (BURST_PTR_W'(k) < loading) begin
          start_ptr = (k == 0) ? u_wrm.rec_w_ptr_r - REC_PTR_W'(u_wrm.w_beat_r) :
              burst_end_r[end_slot-1'b1];
          lemma[BURST_END] &= end_ptr == start_ptr + REC_PTR_W'(u_wrm.burst_len_r[end_slot]);
          if (BURST_PTR_W'(k) + 1'b1 == loading) lemma[BURST_END] &= end_ptr == u_wrm.rec_as_ptr_r;
        end
      end
      if (loading == '0) lemma[BURST_END] &= to_load == '0;

      // the record on the write port
      if (u_wrm.wvalid_r) begin
        lemma[W_PORT] &= in_flight(w_id);
        lemma[W_PORT] &= is_last(w_id) == (u_wrm.wlast_r && w_burst_last);
      end

      // last records of jobs, sent and waiting for their response or still to send
      for (int k = 0; k < BURSTS; k++) begin
        end_slot = head + BURST_IDX_W'(k);
        if (BURST_PTR_W'(k) < bursts && u_wrm.burst_last_r[end_slot]) begin
          if (BURST_PTR_W'(k) < w_burst_ahead) lasts_sent += 1'b1;
          else lasts_left += 1'b1;
        end
      end
      lemma[LASTS] &= w_job_r - done_job_r == lasts_sent + (JOB_W + 1)'(job_done);
      lemma[LASTS] &= in_id_r.job - w_job_r == lasts_left + (JOB_W + 1)'(u_wrm.last_pend_r);
      lemma[LASTS] &= (JOB_W + 1)'(stats_held) == lasts_sent + lasts_left +
                      (JOB_W + 1)'(u_wrm.last_pend_r) && stats_held <= 2'd2;

      // jobs in order at the write port and at job done
      if (wvalid) lemma[JOB_ORDER] &= w_job_r != started_jobs_r;
      if (job_done) lemma[JOB_ORDER] &= done_job_r != started_jobs_r && w_job_r != done_job_r;
    end
  end

  always_ff @(posedge i_clk) lemma_r <= lemma;

  always_comb begin
    if (i_rst_n) begin
      for (int i = 0; i < LEMMAS; i++) begin
        if (PREV[i]) assume (lemma_r[i]);
        if (PROVE[i]) begin
          assert (lemma[i]);
        end else if (HOLD[i]) begin
          assume (lemma[i]);
        end
      end
    end
  end

  // the result of the followed candidate in the store, in retirement, in the output register and
  // in the record fifo, and the candidate of every record
`ifndef FV_ORDER_LEMMAS
  rec_id_t follow_id;
  record_t [CAND_MAX-1:0] store_rec;
  record_t store_rdata;
  record_t fifo_rec;
  logic [REC_IDX_W-1:0] data_slot;
  logic [REC_IDX_W-1:0] data_age;
  logic ret_follow;

  assign follow_id   = '{job: follow_job_r, cand: follow_cand_r};
  assign ret_follow  = ret_id == follow_id;
  assign store_rdata = u_ret.u_store.g_ram_flops.rdata_r;

  always_comb begin
    for (int c = 0; c < CAND_MAX; c++) store_rec[c] = u_ret.u_store.g_ram_flops.mem[c];
  end

  always_comb begin
    fifo_rec  = '0;
    data_slot = '0;
    data_age  = '0;
    if (i_rst_n) begin
      for (int c = 0; c < CAND_MAX; c++) begin
        if (u_ret.written_r[c]) assert (store_rec[c].cand == CAND_W'(c));
      end
      if (ret_job == follow_job_r && u_ret.written_r[follow_cand_r])
        assert (store_rec[follow_cand_r] == follow_rec_r);
      if (ret_state == RT_DATA) begin
        assert (store_rdata.cand == u_ret.idx_r);
        if (ret_follow) assert (store_rdata == follow_rec_r);
      end
      if (ret_state >= RT_CHECK) assert (u_ret.rec_r.cand == u_ret.idx_r);
      if (ret_state >= RT_CREAD && ret_state <= RT_CCMP) assert (u_ret.rec_r.status == ST_FOUND);
      if (ret_follow && ret_state >= RT_CHECK && ret_state <= RT_CCMP)
        assert (u_ret.rec_r == follow_rec_r);
      if (ret_follow && ret_state == RT_OUT) assert (carries(u_ret.rec_r, follow_rec_r));
      if (u_ret.rec_valid_r) begin
        assert (u_ret.rec_out_r.cand == in_id_r.cand);
        if (in_id_r == follow_id) assert (carries(u_ret.rec_out_r, follow_rec_r));
      end
      for (int s = 0; s < REC_DEPTH; s++) begin
        data_slot = REC_IDX_W'(s);
        data_age  = data_slot - u_wrm.rec_w_ptr_r[REC_IDX_W-1:0];
        fifo_rec  = u_wrm.u_rec_mem.mem_r[data_slot];
        if (REC_PTR_W'(data_age) < u_wrm.rec_count) begin
          assert (fifo_rec.cand == fifo_id_r[data_slot].cand);
          if (fifo_id_r[data_slot] == follow_id) assert (carries(fifo_rec, follow_rec_r));
        end
      end
    end
  end
`endif
`endif

endmodule
