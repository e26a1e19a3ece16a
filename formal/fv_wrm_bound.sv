`ifdef FV_ASSUME_LEMMAS
`define FV_LEMMA assume
`else
`define FV_LEMMA assert
`endif

module fv_wrm_bound
  import ht_pkg::*;
#(
    parameter int RESP_MAX = 64
) (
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
    input logic       i_axi_bvalid,

    // the record to follow, chosen when it is taken
    input logic i_pick
);

  localparam int CNT_W = 3;
  localparam int SEQ_W = 8;
  localparam int WAIT_W = $clog2(RESP_MAX) + 1;
  localparam int BURSTS = 4;
  localparam int BURST_IDX_W = $clog2(BURSTS);
  localparam int BURST_PTR_W = BURST_IDX_W + 1;
  localparam int REC_PTR_W = $clog2(BURST_MAX) + 1;
  localparam int REC_DEPTH = BURST_MAX;
  localparam int BEATS_W = $clog2(BURST_MAX) + 1;

  logic rec_ready;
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

  logic [AXI_ADDR_W-5:0] base_r;
  logic [RING_IDX_W-1:0] size_r;

  ht_bus_wrm u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rec_valid  (i_rec_valid),
      .o_rec_ready  (rec_ready),
      .i_rec        (i_rec),
      .i_rec_last   (i_rec_last),
      .i_rec_stats  (i_rec_stats),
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

  // first cycle in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // ring registers, written before the first job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r <= i_ring_base;
      size_r <= i_ring_size;
    end
  end

  always_comb begin
    if (!i_rst_n) assume (i_ring_size != '0 && i_ring_size <= RING_IDX_W'(RING_SIZE_MAX));
  end

  // handshakes
  logic rec_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign rec_fire = i_rec_valid && rec_ready;
  assign aw_fire  = awvalid && i_axi_awready;
  assign w_fire   = wvalid && i_axi_wready;
  assign b_fire   = i_axi_bvalid && bready;

  // bursts by number: addresses taken, data bursts ended, responses taken
  logic [CNT_W-1:0] aw_count_r;
  logic [CNT_W-1:0] wl_count_r;
  logic [CNT_W-1:0] b_count_r;
  logic b_due;

  assign b_due = b_count_r != aw_count_r && b_count_r != wl_count_r;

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

  // memory: no address or beat left waiting two cycles running, and the response of a
  // burst within RESP_MAX cycles of the later of its address, its last beat and the response
  // before it
  logic awready_low_r;
  logic wready_low_r;
  logic [WAIT_W-1:0] b_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awready_low_r <= 1'b0;
      wready_low_r <= 1'b0;
      b_wait_r <= '0;
    end else begin
      awready_low_r <= awvalid && !i_axi_awready;
      wready_low_r <= wvalid && !i_axi_wready;
      b_wait_r <= (b_due && !i_axi_bvalid) ? b_wait_r + 1'b1 : '0;
    end
  end

  always_comb begin
    if (i_rst_n) begin
      if (awready_low_r) assume (i_axi_awready);
      if (wready_low_r) assume (i_axi_wready);
      if (i_axi_bvalid) assume (b_due);
      if (b_due && b_wait_r == WAIT_W'(RESP_MAX - 1)) assume (i_axi_bvalid);
    end
  end

  // write responses while records are held: the next one within GAP_MAX cycles of the previous
  // one, or of the record that ended an idle master
  localparam int T_W = 12;
  localparam int GAP_MAX = 2 * BURST_MAX + RESP_MAX + 2;

  logic [BURST_IDX_W-1:0] head;
  logic [BURST_PTR_W-1:0] bursts;
  logic [T_W-1:0] head_len;
  logic held;
  logic [T_W-1:0] gap_r;
  logic [BEATS_W-1:0] w_beat_r;

  assign head = u_dut.burst_head_r[BURST_IDX_W-1:0];
  assign bursts = u_dut.burst_count;
  assign head_len = T_W'(u_dut.burst_len_r[head]);
  assign held = u_dut.unassigned != '0 || bursts != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || b_fire || !held) gap_r <= '0;
    else gap_r <= gap_r + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) w_beat_r <= '0;
    else if (w_fire) w_beat_r <= wlast ? '0 : w_beat_r + 1'b1;
  end

  // most cycles until the next response: the burst still to issue, the beats and address of the
  // oldest burst, then the memory
  logic [T_W-1:0] issue_beats;
  logic [T_W-1:0] beats_left;
  logic [T_W-1:0] data_rest;
  logic [T_W-1:0] addr_rest;
  logic [T_W-1:0] rest;

  assign issue_beats = (T_W'(u_dut.unassigned) + T_W'(u_dut.fresh_r) < T_W'(BURST_MAX)) ?
      T_W'(u_dut.unassigned) + T_W'(u_dut.fresh_r) : T_W'(BURST_MAX);
  assign beats_left = (wl_count_r != b_count_r) ? '0 : head_len - T_W'(w_beat_r);
  assign data_rest = (beats_left == '0) ? '0 :
      u_dut.wvalid_r ? T_W'(!wready_low_r) + 2 * beats_left - 1'b1 : 2 * beats_left + 1'b1;
  assign addr_rest = (aw_count_r != b_count_r) ? '0 : awready_low_r ? T_W'(1) : T_W'(2);

  always_comb begin
    if (bursts == '0) rest = T_W'(u_dut.fresh_r) + 2 * issue_beats + T_W'(RESP_MAX) + 1'b1;
    else if (b_due) rest = T_W'(RESP_MAX - 1) - T_W'(b_wait_r);
    else rest = ((data_rest > addr_rest) ? data_rest : addr_rest) + T_W'(RESP_MAX - 1);
  end

  always_comb begin
    if (i_rst_n && held) `FV_LEMMA(gap_r < T_W'(GAP_MAX));
    if (i_rst_n && b_fire) cover (gap_r >= T_W'(24));
  end

`ifdef FV_RECORD
  // one record followed from the cycle it is taken until its write response, and for the last
  // record of a job until the job is done
  localparam int REC_MAX = GAP_MAX * (BURSTS + REC_DEPTH);

  logic [SEQ_W-1:0] in_seq_r;
  logic [SEQ_W-1:0] as_seq_r;
  logic [SEQ_W-1:0] out_seq_r;
  logic track_r;
  logic track_last_r;
  logic answered_r;
  logic [SEQ_W-1:0] track_seq_r;
  logic [T_W-1:0] age_r;
  logic [SEQ_W-1:0] track_ahead;
  logic answer;

  assign track_ahead = track_seq_r - out_seq_r;
  assign answer = track_r && !answered_r && b_fire && T_W'(track_ahead) < head_len;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_seq_r  <= '0;
      as_seq_r  <= '0;
      out_seq_r <= '0;
    end else begin
      if (rec_fire) in_seq_r <= in_seq_r + 1'b1;
      if (u_dut.issue) as_seq_r <= as_seq_r + SEQ_W'(u_dut.beats);
      if (b_fire) out_seq_r <= out_seq_r + SEQ_W'(head_len);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= 1'b0;
    end else if (!track_r) begin
      if (rec_fire && i_pick) begin
        track_r <= 1'b1;
        track_last_r <= i_rec_last;
        answered_r <= 1'b0;
        track_seq_r <= in_seq_r;
        age_r <= T_W'(1);
      end
    end else begin
      age_r <= age_r + 1'b1;
      if (answer) begin
        answered_r <= 1'b1;
        if (!track_last_r) track_r <= 1'b0;
      end
      if (answered_r) track_r <= 1'b0;
    end
  end

  always_comb begin
    if (i_rst_n && track_r && !answered_r) assert (age_r <= T_W'(REC_MAX));
    if (i_rst_n && track_r && answered_r) assert (job_done);
    if (i_rst_n && answer && track_last_r) cover (age_r >= T_W'(24));
  end
`endif

  // counters of the harness against the pointers of the master
  logic [BURST_PTR_W-1:0] w_ptr_ahead;
  logic [REC_PTR_W-1:0] to_load;

  logic [BURST_PTR_W-1:0] w_burst_ahead;
  logic [BEATS_W-1:0] w_len;

  assign w_ptr_ahead = u_dut.burst_w_ptr_r - u_dut.burst_head_r;
  assign w_burst_ahead = BURST_PTR_W'(wl_count_r - b_count_r);
  assign w_len = u_dut.burst_len_r[wl_count_r[BURST_IDX_W-1:0]];

  // beats of the bursts from the one on w to the newest
  logic [T_W-1:0] w_owed;

  always_comb begin
    w_owed = '0;
    for (int k = 0; k < BURSTS; k++) begin
      if (BURST_PTR_W'(k) < bursts - w_burst_ahead)
        w_owed += T_W'(u_dut.burst_len_r[BURST_IDX_W'(wl_count_r)+BURST_IDX_W'(k)]);
    end
  end

  assign to_load = u_dut.rec_as_ptr_r - u_dut.rec_w_ptr_r;

  logic [BURST_IDX_W-1:0] slot;
  logic issued_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) issued_r <= 1'b0;
    else if (u_dut.issue) issued_r <= 1'b1;
  end

`ifdef FV_RECORD
  // records of the bursts in flight, summed from the oldest, and the followed record's place
  logic [BURSTS-1:0][SEQ_W-1:0] upto;
  logic [SEQ_W-1:0] queued;
  logic [SEQ_W-1:0] flight;
  logic track_queued;
  logic [T_W-1:0] track_burst;
  logic [T_W-1:0] responses;

  always_comb begin
    flight = '0;
    for (int k = 0; k < BURSTS; k++) begin
      if (BURST_PTR_W'(k) < bursts) flight += SEQ_W'(u_dut.burst_len_r[BURST_IDX_W'(k)+head]);
      upto[k] = flight;
    end
  end

  assign queued = track_seq_r - as_seq_r;
  assign track_queued = queued < SEQ_W'(u_dut.unassigned);

  always_comb begin
    track_burst = '0;
    for (int k = 0; k < BURSTS; k++) begin
      if (BURST_PTR_W'(k) < bursts && upto[k] <= track_ahead) track_burst += 1'b1;
    end
    responses = track_queued ? T_W'(bursts) + T_W'(queued) + 1'b1 : track_burst + 1'b1;
  end
`endif

  // lemmas, assumed by the record proof once the response proof holds
  always_comb begin
    slot = '0;
    if (i_rst_n) begin
      `FV_LEMMA(size_r != '0 && size_r <= RING_IDX_W'(RING_SIZE_MAX));
      `FV_LEMMA(u_dut.pos_r < size_r);
      if (u_dut.fresh_r <= 2'd2) `FV_LEMMA(u_dut.to_end_r == size_r - u_dut.pos_r);
      if (u_dut.fresh_r <= 2'd1)
        `FV_LEMMA(u_dut.limit_r != '0 && RING_IDX_W'(u_dut.limit_r) <= u_dut.to_end_r);
      `FV_LEMMA(u_dut.limit_r <= BEATS_W'(BURST_MAX));
      `FV_LEMMA(bursts <= BURST_PTR_W'(BURSTS) && w_ptr_ahead <= bursts);
      `FV_LEMMA(w_burst_ahead <= bursts);
      `FV_LEMMA(u_dut.rec_count <= REC_PTR_W'(REC_DEPTH) && u_dut.unassigned <= u_dut.rec_count);
      `FV_LEMMA(BURST_PTR_W'(b_count_r) == u_dut.burst_head_r);
      `FV_LEMMA(BURST_PTR_W'(aw_count_r) + BURST_PTR_W'(u_dut.awvalid_r) == u_dut.burst_tail_r);
      `FV_LEMMA(
          BURST_PTR_W'(wl_count_r) + BURST_PTR_W'(u_dut.wvalid_r && u_dut.wlast_r) ==
              u_dut.burst_w_ptr_r);
      if (u_dut.awvalid_r) `FV_LEMMA(bursts != '0);
      if (!issued_r) begin
        `FV_LEMMA(bursts == '0 && b_count_r == '0 && aw_count_r == '0 && wl_count_r == '0);
        `FV_LEMMA(REC_PTR_W'(u_dut.unassigned) + REC_PTR_W'(u_dut.fresh_r) <= REC_PTR_W'(3));
      end else begin
        if (u_dut.fresh_r != '0) `FV_LEMMA(bursts != '0);
        if (u_dut.fresh_r >= 2'd2) `FV_LEMMA(w_burst_ahead < bursts);
        if (u_dut.fresh_r == 2'd3) `FV_LEMMA(u_dut.awvalid_r);
      end
      if (u_dut.wvalid_r && u_dut.wlast_r) `FV_LEMMA(w_ptr_ahead != '0);
      if (u_dut.wvalid_r && !u_dut.wlast_r) `FV_LEMMA(w_ptr_ahead < bursts);
      if (!b_due) `FV_LEMMA(b_wait_r == '0);
      `FV_LEMMA(b_wait_r < WAIT_W'(RESP_MAX));
      if (!held) `FV_LEMMA(gap_r == '0);
      for (int j = 0; j < BURSTS; j++) begin
        slot = BURST_IDX_W'(j) - head;
        if (BURST_PTR_W'(slot) < bursts)
          `FV_LEMMA(u_dut.burst_len_r[j] != '0 && u_dut.burst_len_r[j] <= BEATS_W'(BURST_MAX));
      end
      if (u_dut.wvalid_r && !u_dut.wlast_r) `FV_LEMMA(u_dut.w_beat_r == w_beat_r + 1'b1);
      if (u_dut.wvalid_r && u_dut.wlast_r) `FV_LEMMA(u_dut.w_beat_r == '0);
      if (!u_dut.wvalid_r) `FV_LEMMA(u_dut.w_beat_r == w_beat_r);
      if (w_burst_ahead == bursts) begin
        `FV_LEMMA(!u_dut.wvalid_r && w_beat_r == '0 && to_load == '0);
      end else begin
        `FV_LEMMA(w_beat_r < w_len);
        if (u_dut.wvalid_r) `FV_LEMMA(u_dut.wlast_r == (w_beat_r + 1'b1 == w_len));
        `FV_LEMMA(T_W'(to_load) + T_W'(w_beat_r) + T_W'(u_dut.wvalid_r) == w_owed);
      end
      if (held) `FV_LEMMA(gap_r + rest < T_W'(GAP_MAX));

`ifdef FV_RECORD
      assert (in_seq_r - as_seq_r == SEQ_W'(u_dut.unassigned));
      assert (as_seq_r - out_seq_r == flight);
      if (track_r && !answered_r) begin
        assert (held && track_ahead < in_seq_r - out_seq_r);
        assert (age_r + T_W'(GAP_MAX - 1) - gap_r + T_W'(GAP_MAX) * (responses - 1'b1) <=
                T_W'(REC_MAX));
        if (track_last_r && track_queued)
          assert (u_dut.last_pend_r && track_seq_r + 1'b1 == in_seq_r);
        if (track_last_r && !track_queued) begin
          assert (u_dut.burst_last_r[BURST_IDX_W'(track_burst)+head]);
          assert (track_ahead + 1'b1 == upto[track_burst]);
        end
      end
`endif
    end
  end

endmodule
