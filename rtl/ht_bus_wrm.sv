module ht_bus_wrm
  import ht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // records in job order
    input  logic       i_rec_valid,
    output logic       o_rec_ready,
    input  record_t    i_rec,
    input  logic       i_rec_last,
    input  job_stats_t i_rec_stats,

    // ring
    input  logic [RING_BASE_W-1:0] i_ring_base,
    input  logic [ RING_IDX_W-1:0] i_ring_size,
    input  logic                   i_ring_clear,
    output logic [ RING_IDX_W-1:0] o_ring_wr,

    // job done
    output logic       o_job_done,
    output logic       o_job_error,
    output job_stats_t o_job_stats,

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
    // only the error bit is read
    // verilator lint_off UNUSEDSIGNAL
    input  logic [ AXI_RESP_W-1:0] i_axi_bresp,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                   i_axi_bvalid,
    output logic                   o_axi_bready
);

  localparam int REC_DEPTH = BURST_MAX;
  localparam int REC_IDX_W = $clog2(REC_DEPTH);
  localparam int REC_PTR_W = REC_IDX_W + 1;
  localparam int BURSTS = 4;
  localparam int BURST_IDX_W = $clog2(BURSTS);
  localparam int BURST_PTR_W = BURST_IDX_W + 1;
  localparam int STATS_DEPTH = 2;
  localparam int STATS_IDX_W = $clog2(STATS_DEPTH);
  localparam int STATS_PTR_W = STATS_IDX_W + 1;
  localparam int BEATS_W = BURST_LOG + 1;
  localparam int PAGE_BEATS_W = PAGE_BEATS_LOG;
  localparam int BEAT_ADDR_W = AXI_ADDR_W - BEAT_LOG;
  localparam int LOW_W = RING_IDX_W;
  localparam int HIGH_W = BEAT_ADDR_W - LOW_W;
  localparam logic [BEATS_W-1:0] BEATS_MAX = BEATS_W'(BURST_MAX);
  localparam int FRESH_W = 2;

  // the ring base counts records and is used as a beat address
  if (RECORD_BYTES != AXI_STRB_W) begin : g_record_beat
    $fatal(1, "ht_bus_wrm: a record of %0d bytes is not one beat", RECORD_BYTES);
  end

  // record fifo
  record_t rec_rdata;
  logic [REC_PTR_W-1:0] rec_wr_ptr_r;
  logic [REC_PTR_W-1:0] rec_as_ptr_r;
  logic [REC_PTR_W-1:0] rec_w_ptr_r;
  logic [REC_PTR_W-1:0] rec_count;
  logic [REC_PTR_W-1:0] unassigned;
  logic rec_fire;
  logic rec_error;
  logic last_pend_r;
  logic err_acc_r;
  logic pend_err_r;

  // job statistics fifo
  job_stats_t stats_rdata;
  logic [STATS_PTR_W-1:0] stats_wr_ptr_r;
  logic [STATS_PTR_W-1:0] stats_rd_ptr_r;
  logic stats_full;

  // ring position of the next burst
  logic [RING_IDX_W-1:0] pos_r;
  logic lap_r;
  logic [RING_IDX_W-1:0] idx_r;
  logic [RING_IDX_W-1:0] idx_nxt;
  logic [RING_IDX_W:0] low_sum_r;
  logic [RING_IDX_W-1:0] to_end_r;
  logic [BEAT_ADDR_W-1:0] beat_addr_r;
  logic [BEATS_W-1:0] limit_r;
  logic [BEATS_W-1:0] to_page;
  logic [BEATS_W-1:0] to_end;
  logic [FRESH_W-1:0] fresh_r;

  // burst decision
  logic issue;
  logic [BEATS_W-1:0] beats;
  logic wrap;
  logic burst_last;

  // bursts from decision to write response
  logic [BURSTS-1:0][BEATS_W-1:0] burst_len_r;
  logic [BURSTS-1:0][RING_IDX_W-1:0] burst_wr_r;
  logic [BURSTS-1:0] burst_last_r;
  logic [BURSTS-1:0] burst_err_r;
  logic [BURST_PTR_W-1:0] burst_tail_r;
  logic [BURST_PTR_W-1:0] burst_w_ptr_r;
  logic [BURST_PTR_W-1:0] burst_head_r;
  logic [BURST_PTR_W-1:0] burst_count;

  // channels
  logic awvalid_r;
  logic [BEAT_ADDR_W-1:0] awaddr_r;
  logic [AXI_LEN_W-1:0] awlen_r;
  logic wvalid_r;
  logic wlast_r;
  logic [AXI_DATA_W-1:0] wdata_r;
  logic [BEATS_W-1:0] w_beat_r;
  logic w_load;
  logic w_burst_end;
  logic b_fire;
  logic b_error;
  logic berr_acc_r;
  logic [RING_IDX_W-1:0] ring_wr_r;
  logic job_done_r;
  logic job_error_r;
  job_stats_t job_stats_r;

  // record intake
  // after a job's last record, intake waits until that record has a burst to keep jobs apart
  assign rec_count = rec_wr_ptr_r - rec_w_ptr_r;
  assign unassigned = rec_wr_ptr_r - rec_as_ptr_r;
  assign stats_full = (stats_wr_ptr_r - stats_rd_ptr_r) == STATS_PTR_W'(STATS_DEPTH);
  assign o_rec_ready = i_rst_n && rec_count != REC_PTR_W'(REC_DEPTH) && !last_pend_r && !stats_full;
  assign rec_fire = i_rec_valid && o_rec_ready;
  assign rec_error = (i_rec.status == ST_BUS_ERROR) || (i_rec.status == ST_CONFIG_ERROR);

  ht_regfile #(
      .DEPTH(REC_DEPTH),
      .WIDTH($bits(record_t))
  ) u_rec_mem (
      .i_clk  (i_clk),
      .i_we   (rec_fire),
      .i_waddr(rec_wr_ptr_r[REC_IDX_W-1:0]),
      .i_wdata(i_rec),
      .i_raddr(rec_w_ptr_r[REC_IDX_W-1:0]),
      .o_rdata(rec_rdata)
  );

  ht_regfile #(
      .DEPTH(STATS_DEPTH),
      .WIDTH($bits(job_stats_t))
  ) u_stats_mem (
      .i_clk  (i_clk),
      .i_we   (rec_fire && i_rec_last),
      .i_waddr(stats_wr_ptr_r[STATS_IDX_W-1:0]),
      .i_wdata(i_rec_stats),
      .i_raddr(stats_rd_ptr_r[STATS_IDX_W-1:0]),
      .o_rdata(stats_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_wr_ptr_r <= '0;
      stats_wr_ptr_r <= '0;
      last_pend_r <= 1'b0;
      err_acc_r <= 1'b0;
      pend_err_r <= 1'b0;
    end else begin
      if (rec_fire) begin
        rec_wr_ptr_r <= rec_wr_ptr_r + 1'b1;
        if (i_rec_last) begin
          stats_wr_ptr_r <= stats_wr_ptr_r + 1'b1;
          pend_err_r <= err_acc_r || rec_error;
          err_acc_r <= 1'b0;
        end else begin
          err_acc_r <= err_acc_r || rec_error;
        end
      end
      if (rec_fire && i_rec_last) last_pend_r <= 1'b1;
      else if (issue && burst_last) last_pend_r <= 1'b0;
    end
  end

  // ring address and burst limits
  assign to_page = (low_sum_r[PAGE_BEATS_W-1:BURST_LOG] == '1) ?
      BEATS_MAX - BEATS_W'(low_sum_r[BURST_LOG-1:0]) : BEATS_MAX;
  assign to_end = (to_end_r >= RING_IDX_W'(BURST_MAX)) ? BEATS_MAX : BEATS_W'(to_end_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_sum_r <= '0;
      to_end_r  <= '0;
      limit_r   <= '0;
    end else begin
      low_sum_r <= {1'b0, i_ring_base[LOW_W-1:0]} + {1'b0, pos_r};
      to_end_r  <= i_ring_size - pos_r;
      limit_r   <= (to_page < to_end) ? to_page : to_end;
    end
  end

  always_ff @(posedge i_clk) begin
    beat_addr_r <= {
      i_ring_base[BEAT_ADDR_W-1:LOW_W] + HIGH_W'(low_sum_r[LOW_W]), low_sum_r[LOW_W-1:0]
    };
  end

  // burst decision
  assign beats = (unassigned < REC_PTR_W'(limit_r)) ? BEATS_W'(unassigned) : limit_r;
  assign burst_count = burst_tail_r - burst_head_r;
  assign issue = fresh_r == '0 && unassigned != '0 && !awvalid_r &&
      burst_count != BURST_PTR_W'(BURSTS);
  assign wrap = (to_end_r == RING_IDX_W'(beats));
  assign burst_last = last_pend_r && (REC_PTR_W'(beats) == unassigned);
  assign idx_nxt = (wrap && lap_r) ? '0 : idx_r + RING_IDX_W'(beats);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ring_clear) begin
      pos_r   <= '0;
      lap_r   <= 1'b0;
      idx_r   <= '0;
      fresh_r <= '1;
    end else if (issue) begin
      pos_r   <= wrap ? '0 : pos_r + RING_IDX_W'(beats);
      lap_r   <= lap_r ^ wrap;
      idx_r   <= idx_nxt;
      fresh_r <= '1;
    end else if (fresh_r != '0) begin
      fresh_r <= fresh_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_as_ptr_r <= '0;
      burst_tail_r <= '0;
      awvalid_r <= 1'b0;
    end else begin
      if (issue) begin
        rec_as_ptr_r <= rec_as_ptr_r + REC_PTR_W'(beats);
        burst_tail_r <= burst_tail_r + 1'b1;
        awvalid_r <= 1'b1;
      end else if (i_axi_awready) begin
        awvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      awaddr_r <= beat_addr_r;
      awlen_r <= AXI_LEN_W'(beats - 1'b1);
      burst_len_r[burst_tail_r[BURST_IDX_W-1:0]] <= beats;
      burst_wr_r[burst_tail_r[BURST_IDX_W-1:0]] <= idx_nxt;
      burst_last_r[burst_tail_r[BURST_IDX_W-1:0]] <= burst_last;
      burst_err_r[burst_tail_r[BURST_IDX_W-1:0]] <= pend_err_r;
    end
  end

  assign o_axi_awid = '0;
  assign o_axi_awaddr = {awaddr_r, BEAT_LOG'(0)};
  assign o_axi_awlen = awlen_r;
  assign o_axi_awsize = AXI_SIZE_BEAT;
  assign o_axi_awburst = AXI_BURST_INCR;
  assign o_axi_awcache = AXI_CACHE_MODIFIABLE;
  assign o_axi_awprot = '0;
  assign o_axi_awvalid = i_rst_n && awvalid_r;

  // write data
  assign w_load = (rec_w_ptr_r != rec_as_ptr_r) && (!wvalid_r || i_axi_wready);
  assign w_burst_end = (w_beat_r == burst_len_r[burst_w_ptr_r[BURST_IDX_W-1:0]] - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_w_ptr_r <= '0;
      burst_w_ptr_r <= '0;
      w_beat_r <= '0;
      wvalid_r <= 1'b0;
    end else begin
      if (w_load) begin
        rec_w_ptr_r <= rec_w_ptr_r + 1'b1;
        wvalid_r <= 1'b1;
        if (w_burst_end) begin
          w_beat_r <= '0;
          burst_w_ptr_r <= burst_w_ptr_r + 1'b1;
        end else begin
          w_beat_r <= w_beat_r + 1'b1;
        end
      end else if (i_axi_wready) begin
        wvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_load) begin
      wdata_r <= rec_rdata;
      wlast_r <= w_burst_end;
    end
  end

  assign o_axi_wdata = wdata_r;
  assign o_axi_wstrb = '1;
  assign o_axi_wlast = wlast_r;
  assign o_axi_wvalid = i_rst_n && wvalid_r;

  // write responses in burst order
  assign o_axi_bready = i_rst_n;
  assign b_fire = i_axi_bvalid && o_axi_bready;
  assign b_error = i_axi_bresp[AXI_RESP_ERROR_BIT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_head_r <= '0;
      stats_rd_ptr_r <= '0;
      berr_acc_r <= 1'b0;
      job_done_r <= 1'b0;
      job_error_r <= 1'b0;
    end else begin
      job_done_r <= 1'b0;
      if (b_fire) begin
        burst_head_r <= burst_head_r + 1'b1;
        if (burst_last_r[burst_head_r[BURST_IDX_W-1:0]]) begin
          stats_rd_ptr_r <= stats_rd_ptr_r + 1'b1;
          berr_acc_r <= 1'b0;
          job_done_r <= 1'b1;
          job_error_r <= burst_err_r[burst_head_r[BURST_IDX_W-1:0]] || berr_acc_r || b_error;
        end else begin
          berr_acc_r <= berr_acc_r || b_error;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ring_clear) ring_wr_r <= '0;
    else if (b_fire) ring_wr_r <= burst_wr_r[burst_head_r[BURST_IDX_W-1:0]];
  end

  always_ff @(posedge i_clk) begin
    if (b_fire && burst_last_r[burst_head_r[BURST_IDX_W-1:0]]) job_stats_r <= stats_rdata;
  end

  assign o_ring_wr   = ring_wr_r;
  assign o_job_done  = job_done_r;
  assign o_job_error = job_error_r;
  assign o_job_stats = job_stats_r;

  // assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      o_axi_awaddr
  ) && $stable(
      o_axi_awlen
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      o_axi_wdata
  ) && $stable(
      o_axi_wlast
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_awvalid |-> o_axi_awlen < AXI_LEN_W'(BURST_MAX)
        && (PAGE_BEATS_W + 1)'(o_axi_awaddr[PAGE_LOG-1:BEAT_LOG]) + (PAGE_BEATS_W + 1)'(o_axi_awlen)
        < (PAGE_BEATS_W + 1)'(2 ** PAGE_BEATS_W));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> beats != '0 && RING_IDX_W'(beats) <= to_end_r && pos_r < i_ring_size);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    idx_r == pos_r + (lap_r ? i_ring_size : '0) || i_ring_size == '0 || i_ring_clear);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_count <= REC_PTR_W'(REC_DEPTH) && unassigned <= rec_count);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_fire |-> rec_count != REC_PTR_W'(REC_DEPTH));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_load |-> rec_count != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_fire && i_rec_last |-> !stats_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    burst_count <= BURST_PTR_W'(BURSTS)
        && BURST_PTR_W'(burst_w_ptr_r - burst_head_r) <= burst_count);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axi_bvalid |-> burst_w_ptr_r != burst_head_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    STATS_PTR_W'(stats_wr_ptr_r - stats_rd_ptr_r) <= STATS_PTR_W'(STATS_DEPTH));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ring_clear |-> rec_count == '0 && burst_count == '0 && !awvalid_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_done |-> $past(
      stats_wr_ptr_r != stats_rd_ptr_r
  ));

  // nothing offered or taken in reset
  assert property (@(posedge i_clk) !i_rst_n |-> !o_axi_awvalid && !o_axi_wvalid && !o_axi_bready);

  // every burst starts at the ring position of its first record
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> beat_addr_r == i_ring_base + BEAT_ADDR_W'(pos_r));

  // each data burst is as long as its address burst
  logic [BEATS_W-1:0] w_sent_r;
  logic [BURST_PTR_W-1:0] w_burst_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_sent_r  <= '0;
      w_burst_r <= '0;
    end else if (o_axi_wvalid && i_axi_wready) begin
      w_sent_r  <= o_axi_wlast ? '0 : w_sent_r + 1'b1;
      w_burst_r <= w_burst_r + BURST_PTR_W'(o_axi_wlast);
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid |-> o_axi_wlast == (w_sent_r == burst_len_r[w_burst_r[BURST_IDX_W-1:0]] - 1'b1));

  // write index per response
  logic [  RING_IDX_W:0] wr_sum;
  logic [RING_IDX_W-1:0] wr_expect_r;

  assign wr_sum = {1'b0, wr_expect_r} +
      (RING_IDX_W + 1)'(burst_len_r[burst_head_r[BURST_IDX_W-1:0]]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ring_clear) wr_expect_r <= '0;
    else if (b_fire)
      wr_expect_r <= RING_IDX_W'(wr_sum >= {i_ring_size, 1'b0} ?
        wr_sum - {i_ring_size, 1'b0} : wr_sum);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ring_wr == wr_expect_r);

  // job error flag
  logic [STATS_DEPTH-1:0] rec_err_job_r;
  logic b_err_seen_r;

  always_ff @(posedge i_clk) begin
    if (rec_fire && i_rec_last) rec_err_job_r[stats_wr_ptr_r[0]] <= err_acc_r || rec_error;
    if (!i_rst_n) b_err_seen_r <= 1'b0;
    else if (o_job_done) b_err_seen_r <= b_fire && b_error;
    else if (b_fire && b_error) b_err_seen_r <= 1'b1;
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_done |-> o_job_error == (rec_err_job_r[!stats_rd_ptr_r[0]] || b_err_seen_r));

  // progress bounds, checked while the memory keeps the conditions they assume: no address or
  // beat left waiting two cycles running, and the response of the oldest burst within
  // RESP_BOUND cycles once its address and last beat are taken
  localparam int RESP_BOUND = 64;
  localparam int GAP_BOUND = 2 * BURST_MAX + RESP_BOUND + 2;
  localparam int REC_BOUND = GAP_BOUND * (BURSTS + REC_DEPTH);
  localparam int SEQ_W = 8;
  localparam int WAIT_W = $clog2(RESP_BOUND) + 1;
  localparam int GAP_W = $clog2(GAP_BOUND) + 1;

  logic [BURST_PTR_W-1:0] aw_taken_r;
  logic resp_due;
  logic [WAIT_W-1:0] resp_wait_r;
  logic awready_low_r;
  logic wready_low_r;
  logic mem_kept_r;

  assign resp_due = burst_head_r != aw_taken_r && burst_head_r != w_burst_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_taken_r <= '0;
      resp_wait_r <= '0;
      awready_low_r <= 1'b0;
      wready_low_r <= 1'b0;
      mem_kept_r <= 1'b1;
    end else begin
      if (o_axi_awvalid && i_axi_awready) aw_taken_r <= aw_taken_r + 1'b1;
      resp_wait_r   <= (resp_due && !i_axi_bvalid) ? resp_wait_r + 1'b1 : '0;
      awready_low_r <= o_axi_awvalid && !i_axi_awready;
      wready_low_r  <= o_axi_wvalid && !i_axi_wready;
      if ((awready_low_r && !i_axi_awready) || (wready_low_r && !i_axi_wready) ||
          (resp_due && !i_axi_bvalid && resp_wait_r == WAIT_W'(RESP_BOUND - 1)))
        mem_kept_r <= 1'b0;
    end
  end

  // while records are held, a write response at most GAP_BOUND cycles after the previous one
  logic held;
  logic [GAP_W-1:0] gap_r;

  assign held = unassigned != '0 || burst_count != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || b_fire || !held) gap_r <= '0;
    else if (gap_r != '1) gap_r <= gap_r + 1'b1;
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mem_kept_r && held |-> gap_r < GAP_W'(GAP_BOUND));

  // record latency bound
  logic [31:0] cycle_r;
  logic [31:0] taken_at_r[1<<SEQ_W];
  logic [SEQ_W-1:0] in_seq_r;
  logic [SEQ_W-1:0] out_seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r   <= '0;
      in_seq_r  <= '0;
      out_seq_r <= '0;
    end else begin
      cycle_r <= cycle_r + 1'b1;
      if (rec_fire) in_seq_r <= in_seq_r + 1'b1;
      if (b_fire) out_seq_r <= out_seq_r + SEQ_W'(burst_len_r[burst_head_r[BURST_IDX_W-1:0]]);
    end
    if (rec_fire) taken_at_r[in_seq_r] <= cycle_r;
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mem_kept_r && b_fire |-> cycle_r - taken_at_r[out_seq_r] <= 32'(REC_BOUND));

  // job done timing
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_fire && burst_last_r[burst_head_r[BURST_IDX_W-1:0]] |=> o_job_done);
`endif

endmodule
