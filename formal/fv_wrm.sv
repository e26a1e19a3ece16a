module fv_wrm
  import ht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic       i_rec_valid,
    input record_t    i_rec,
    input logic       i_rec_last,
    input job_stats_t i_rec_stats,

    // ring set-up, taken in reset
    input logic [AXI_ADDR_W-5:0] i_ring_base,
    input logic [RING_IDX_W-1:0] i_ring_size,

    input logic       i_axi_awready,
    input logic       i_axi_wready,
    input logic [1:0] i_axi_bresp,
    input logic       i_axi_bvalid
);

  `include "fv_wrm_env.svh"

  assign rec_valid = i_rec_valid;
  assign rec = i_rec;
  assign rec_last = i_rec_last;
  assign rec_stats = i_rec_stats;

  // previous cycle
  logic aw_wait_r;
  logic w_wait_r;
  logic [AXI_ADDR_W+AXI_LEN_W+AXI_ID_W+3+2+4+3-1:0] aw_past_r;
  logic [AXI_DATA_W+AXI_STRB_W:0] w_past_r;
  logic [AXI_ADDR_W+AXI_LEN_W+AXI_ID_W+3+2+4+3-1:0] aw_now;
  logic [AXI_DATA_W+AXI_STRB_W:0] w_now;

  assign aw_now = {awaddr, awlen, awid, awsize, awburst, awcache, awprot};
  assign w_now  = {wdata, wstrb, wlast};

  always_ff @(posedge i_clk) begin
    aw_wait_r <= i_rst_n && awvalid && !i_axi_awready;
    w_wait_r  <= i_rst_n && wvalid && !i_axi_wready;
    aw_past_r <= aw_now;
    w_past_r  <= w_now;
  end

  // nothing is offered or accepted in reset
  always_comb begin
    if (!i_rst_n) assert (!awvalid && !wvalid && !bready);
  end

  // address and data held with their payload until ready
  always_comb begin
    if (i_rst_n && aw_wait_r) assert (awvalid && aw_now == aw_past_r);
    if (i_rst_n && w_wait_r) assert (wvalid && w_now == w_past_r);
  end

  // INCR bursts of whole beats, 1 to 16 beats, inside one 4 KB page, all strobes
  always_comb begin
    if (i_rst_n && awvalid) begin
      assert (awburst == 2'd1 && awsize == 3'd4 && awaddr[3:0] == '0 && awid == '0);
      assert (awlen < AXI_LEN_W'(BURST_MAX));
      assert ({1'b0, awaddr[11:4]} + {1'b0, awlen} < 9'd256);
    end
    if (i_rst_n && wvalid) assert (wstrb == '1);
  end

  // each data burst has the length of its address
  always_comb begin
    if (i_rst_n && wvalid) begin
      if (wl_count_r != aw_count_r)
        assert (wlast == (w_beat_r == len_r[wl_count_r]));
        else assert (awvalid && wlast == (w_beat_r == awlen));
    end
  end

  `include "fv_wrm_ring.svh"

  // the write index advances by every record answered, whatever the response
  logic [  RING_IDX_W:0] wr_sum;
  logic [RING_IDX_W-1:0] wr_expect_r;

  assign wr_sum = {1'b0, ring_wr} + (RING_IDX_W + 1)'(len_r[b_count_r]) + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wr_expect_r <= '0;
    else if (b_fire)
      wr_expect_r <= (wr_sum >= {size_r, 1'b0}) ? RING_IDX_W'(wr_sum - {size_r, 1'b0}) :
        RING_IDX_W'(wr_sum);
  end

  always_comb begin
    if (i_rst_n) assert (ring_wr == wr_expect_r);
  end

  // a job ends with an error when one of its records was an error or lost on a response
  logic [1:0] rec_err_r;
  logic [1:0] job_in_r;
  logic [1:0] job_out_r;
  logic rec_err_acc_r;
  logic b_err_acc_r;
  logic rec_err;

  assign rec_err = i_rec.status == ST_BUS_ERROR || i_rec.status == ST_CONFIG_ERROR;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_in_r <= '0;
      job_out_r <= '0;
      rec_err_acc_r <= 1'b0;
      b_err_acc_r <= 1'b0;
    end else begin
      if (rec_fire) begin
        rec_err_acc_r <= i_rec_last ? 1'b0 : rec_err_acc_r || rec_err;
        if (i_rec_last) job_in_r <= job_in_r + 1'b1;
      end
      if (job_done) begin
        job_out_r   <= job_out_r + 1'b1;
        b_err_acc_r <= b_fire && i_axi_bresp[1];
      end else if (b_fire && i_axi_bresp[1]) begin
        b_err_acc_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rec_fire && i_rec_last) rec_err_r[job_in_r[0]] <= rec_err_acc_r || rec_err;
  end

  always_comb begin
    if (i_rst_n && job_done) begin
      assert (job_out_r != job_in_r);
      assert (job_error == (rec_err_r[job_out_r[0]] || b_err_acc_r));
    end
  end

  // invariants of the address stage, the bursts in flight and the error flags of open jobs
  logic [CNT_W-1:0] taken_ahead;
  logic [POS_W-1:0] ring_span;
  logic [POS_W-1:0] wr_next;
  logic [RING_IDX_W-1:0] wr_prev;
  logic [BURST_IDX_W-1:0] burst_slot;
  logic [BURST_PTR_W-1:0] lasts;
  logic job_parity;
  logic [1:0] jobs_open;

  assign ring_span = {size_r, 1'b0};
  assign jobs_open = u_wrm.stats_wr_ptr_r - u_wrm.stats_rd_ptr_r;

  always_comb begin
    taken_ahead = '0;
    wr_next = '0;
    wr_prev = ring_wr;
    burst_slot = '0;
    lasts = '0;
    job_parity = 1'b0;
    if (i_rst_n) begin
      if (issued_r && u_wrm.fresh_r == 2'd3) assert (w_ptr_ahead < bursts);
      if (issued_r && u_wrm.fresh_r == 2'd2 && w_ptr_ahead == bursts)
        assert (u_wrm.wvalid_r && u_wrm.wlast_r);

      for (int k = 0; k < (1 << CNT_W); k++) begin
        // a size cast of the int index keeps its sign, so the slot goes through an unsigned
        // variable before it selects a burst
        taken_ahead = CNT_W'(k) - b_count_r;
        burst_slot  = BURST_IDX_W'(k);
        if (taken_ahead < aw_count_r - b_count_r)
          assert (BEATS_W'(len_r[k]) + 1'b1 == u_wrm.burst_len_r[burst_slot] &&
                  len_r[k] < AXI_LEN_W'(BURST_MAX));
      end

      assert (u_wrm.idx_r == u_wrm.pos_r + (u_wrm.lap_r ? size_r : '0));
      assert (POS_W'(ring_wr) < ring_span);
      for (int k = 0; k < BURSTS; k++) begin
        burst_slot = head + BURST_IDX_W'(k);
        if (BURST_PTR_W'(k) < bursts) begin
          assert (RING_IDX_W'(u_wrm.burst_len_r[burst_slot]) <= size_r);
          wr_next = POS_W'(wr_prev) + POS_W'(u_wrm.burst_len_r[burst_slot]);
          if (wr_next >= ring_span) wr_next -= ring_span;
          assert (POS_W'(u_wrm.burst_wr_r[burst_slot]) == wr_next);
          wr_prev = u_wrm.burst_wr_r[burst_slot];
        end
      end
      assert (u_wrm.idx_r == wr_prev);

      assert (u_wrm.err_acc_r == rec_err_acc_r);
      assert (u_wrm.stats_wr_ptr_r == job_in_r);
      assert (u_wrm.stats_rd_ptr_r == job_out_r + 2'(u_wrm.job_done_r));
      if (u_wrm.last_pend_r) assert (u_wrm.pend_err_r == rec_err_r[!job_in_r[0]]);
      for (int k = 0; k < BURSTS; k++) begin
        burst_slot = head + BURST_IDX_W'(k);
        if (BURST_PTR_W'(k) < bursts && u_wrm.burst_last_r[burst_slot]) begin
          job_parity = u_wrm.stats_rd_ptr_r[0] ^ (lasts != '0);
          assert (u_wrm.burst_err_r[burst_slot] == rec_err_r[job_parity]);
          lasts += 1'b1;
        end
      end
      assert (lasts + BURST_PTR_W'(u_wrm.last_pend_r) == BURST_PTR_W'(jobs_open) &&
              jobs_open <= 2'd2);
      if (u_wrm.job_done_r)
        assert (!u_wrm.berr_acc_r);
        else assert (u_wrm.berr_acc_r == b_err_acc_r);
    end
  end

endmodule
