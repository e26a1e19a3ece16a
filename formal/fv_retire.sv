module fv_retire
  import ht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic               i_job_start,
    input logic [COUNT_W-1:0] i_job_count,

    input logic                 i_res_valid,
    input logic    [CAND_W-1:0] i_res_cand,
    input status_e              i_res_status,
    input logic    [       1:0] i_res_rnti,
    input logic    [       1:0] i_res_payload,
    input logic    [   A_W-1:0] i_res_a,
    input logic    [ CCE_W-1:0] i_res_cce,
    input logic    [ CCE_W-1:0] i_res_last_cce,

    input logic i_rec_ready
);

  // retirement share of the job bound: from the read of a record whose result is in the
  // store to its output stage, duplicate check included
  localparam int PREP_MAX = 5 * CAND_MAX;

  // first cycle in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // job tables as in the order harness, with no table refilled while retirement is on it
  logic [1:0] busy_r;
  logic [1:0][COUNT_W-1:0] count_r;
  logic [1:0][CAND_MAX-1:0] given_r;
  logic fill_r;
  logic ret_open;
  logic ret_tag;

  always_comb begin
    if (i_job_start) begin
      assume (!busy_r[fill_r] && !(ret_open && ret_tag == fill_r));
      assume (i_job_count != '0 && i_job_count <= COUNT_W'(CAND_MAX));
    end
    if (i_res_valid) begin
      assume (ret_open && busy_r[ret_tag]);
      assume (COUNT_W'(i_res_cand) < count_r[ret_tag] && !given_r[ret_tag][i_res_cand]);
      assume (i_res_status inside {ST_NOT_FOUND, ST_FOUND, ST_BUS_ERROR, ST_CONFIG_ERROR});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= '0;
      given_r <= '0;
      fill_r  <= 1'b0;
    end else begin
      if (i_res_valid) begin
        given_r[ret_tag][i_res_cand] <= 1'b1;
        if ((given_r[ret_tag] | (CAND_MAX'(1) << i_res_cand)) ==
            CAND_MAX'((1 << count_r[ret_tag]) - 1))
          busy_r[ret_tag] <= 1'b0;
      end
      if (i_job_start) begin
        busy_r[fill_r] <= 1'b1;
        given_r[fill_r] <= '0;
        count_r[fill_r] <= i_job_count;
        fill_r <= !fill_r;
      end
    end
  end

  record_t res_rec;

  always_comb begin
    res_rec = '0;
    res_rec.status = i_res_status;
    res_rec.cand = i_res_cand;
    res_rec.rnti_idx = i_res_rnti;
    if (i_res_status == ST_FOUND) res_rec.payload = A_MAX'(i_res_payload);
  end

  logic rec_valid;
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
      .o_rec_valid   (rec_valid),
      .i_rec_ready   (i_rec_ready),
      .o_rec         (rec),
      .o_rec_last    (rec_last),
      .o_rec_stats   (rec_stats)
  );

  // cycles spent on the record whose result is in the store
  localparam logic [3:0] RT_IDLE = 4'd0;
  localparam logic [3:0] RT_WAIT = 4'd1;
  localparam logic [3:0] RT_OUT = 4'd8;

  logic [3:0] state;
  logic working;
  logic [7:0] spent_r;

  assign state   = u_ret.state_r;
  assign working = state != RT_IDLE && state != RT_WAIT && state != RT_OUT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !working) spent_r <= '0;
    else spent_r <= spent_r + 1'b1;
  end

  always_comb begin
    if (i_rst_n) begin
      assert (spent_r <= 8'(PREP_MAX));
      cover (spent_r == 8'd12);
    end
  end

  // helper invariants for induction: the cycles spent and the most the record can still
  // take stay within the bound
  localparam logic [3:0] RT_READ = 4'd2;
  localparam logic [3:0] RT_DATA = 4'd3;
  localparam logic [3:0] RT_CHECK = 4'd4;
  localparam logic [3:0] RT_CREAD = 4'd5;
  localparam logic [3:0] RT_CDATA = 4'd6;
  localparam logic [3:0] RT_CCMP = 4'd7;

  logic [CAND_MAX-1:0] job_mask;
  logic [7:0] unsent;
  logic [7:0] found_before;
  logic [7:0] match_count;
  logic [7:0] rest;

  always_comb begin
    job_mask = '0;
    for (int c = 0; c < CAND_MAX; c++) job_mask[c] = COUNT_W'(c) < count_r[ret_tag];
    unsent = '0;
    found_before = '0;
    match_count = '0;
    for (int c = 0; c < CAND_MAX; c++) begin
      unsent = unsent + 8'(job_mask[c] && !given_r[ret_tag][c]);
      found_before = found_before + 8'(u_ret.earlier_r[c] && u_ret.found_r[c]);
      match_count = match_count + 8'(u_ret.match_r[c]);
    end
    unique case (state)
      RT_READ:  rest = unsent + 8'd3 + 8'd4 * found_before;
      RT_DATA:  rest = unsent + 8'd2 + 8'd4 * match_count;
      RT_CHECK: rest = unsent + 8'd1 + 8'd4 * match_count;
      RT_CREAD: rest = unsent + 8'd4 + 8'd4 * match_count;
      RT_CDATA: rest = unsent + 8'd3 + 8'd4 * match_count;
      RT_CCMP:  rest = unsent + 8'd2 + 8'd4 * match_count;
      default:  rest = '0;
    endcase
  end

  always_comb begin
    if (i_rst_n) begin
      assert (state <= RT_OUT);
      assert (ret_open == (state != RT_IDLE));
      for (int t = 0; t < 2; t++) begin
        if (busy_r[t] && !(ret_open && ret_tag == 1'(t))) assert (given_r[t] == '0);
        if (busy_r[t]) begin
          assert (count_r[t] != '0 && count_r[t] <= COUNT_W'(CAND_MAX));
          assert (given_r[t] != CAND_MAX'((1 << count_r[t]) - 1));
        end
      end
      if (ret_open) assert (busy_r[ret_tag] || given_r[ret_tag] == job_mask);
      if (!ret_open) assert (u_ret.written_r == '0);
      if (ret_open) begin
        assert (count_r[ret_tag] != '0 && count_r[ret_tag] <= COUNT_W'(CAND_MAX));
        assert (COUNT_W'(u_ret.last_idx_r) == count_r[ret_tag] - 1'b1);
        assert (u_ret.idx_r <= u_ret.last_idx_r);
        assert (u_ret.earlier_r == CAND_MAX'((1 << u_ret.idx_r) - 1));
        assert (given_r[ret_tag] == (u_ret.written_r | u_ret.earlier_r));
        assert ((given_r[ret_tag] & ~job_mask) == '0);
        assert ((u_ret.written_r & u_ret.earlier_r) == '0);
      end
      if (working || state == RT_OUT) begin
        assert (u_ret.written_r[u_ret.idx_r]);
        assert (10'(spent_r) + 10'(rest) <= 10'(PREP_MAX));
        if (state inside {RT_DATA, RT_CHECK, RT_CREAD, RT_CDATA, RT_CCMP})
          assert ((u_ret.match_r & ~(u_ret.earlier_r & u_ret.found_r)) == '0);
        if (state inside {RT_CREAD, RT_CDATA, RT_CCMP}) begin
          assert (u_ret.cmp_idx_r < u_ret.idx_r);
          assert (u_ret.earlier_r[u_ret.cmp_idx_r] && u_ret.found_r[u_ret.cmp_idx_r]);
        end
      end
    end
  end

endmodule
