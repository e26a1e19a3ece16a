`ifdef FV_ASSUME_LEMMAS
`define FV_LEMMA assume
`else
`define FV_LEMMA assert
`endif

  localparam int CNT_W = 3;
  localparam int BURSTS = 4;
  localparam int BURST_IDX_W = $clog2(BURSTS);
  localparam int BURST_PTR_W = BURST_IDX_W + 1;
  localparam int REC_DEPTH = BURST_MAX;
  localparam int REC_PTR_W = $clog2(REC_DEPTH) + 1;
  localparam int BEATS_W = $clog2(BURST_MAX) + 1;
  localparam int T_W = 12;

  logic rec_valid;
  logic rec_ready;
  record_t rec;
  logic rec_last;
  job_stats_t rec_stats;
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

  assign rec_fire = rec_valid && rec_ready;
  assign aw_fire  = awvalid && i_axi_awready;
  assign w_fire   = wvalid && i_axi_wready;
  assign b_fire   = i_axi_bvalid && bready;

  // bursts by number: addresses taken, data bursts ended, responses taken
  logic [CNT_W-1:0] aw_count_r;
  logic [CNT_W-1:0] wl_count_r;
  logic [CNT_W-1:0] b_count_r;
  logic [(1<<CNT_W)-1:0][AXI_LEN_W-1:0] len_r;
  logic [BEATS_W-1:0] w_beat_r;
  logic b_due;

  assign b_due = b_count_r != aw_count_r && b_count_r != wl_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_count_r <= '0;
      wl_count_r <= '0;
      b_count_r  <= '0;
      w_beat_r   <= '0;
    end else begin
      if (aw_fire) aw_count_r <= aw_count_r + 1'b1;
      if (w_fire) begin
        w_beat_r <= wlast ? '0 : w_beat_r + 1'b1;
        if (wlast) wl_count_r <= wl_count_r + 1'b1;
      end
      if (b_fire) b_count_r <= b_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_fire) len_r[aw_count_r] <= awlen;
  end

  // memory: a response only for a burst whose address and last beat were taken
  always_comb begin
    if (i_rst_n && i_axi_bvalid) assume (b_due);
  end

  // counters of the harness against the pointers of the master
  logic [BURST_IDX_W-1:0] head;
  logic [BURST_PTR_W-1:0] bursts;
  logic [BURST_PTR_W-1:0] w_ptr_ahead;
  logic [BURST_PTR_W-1:0] w_burst_ahead;
  logic [BEATS_W-1:0] w_len;
  logic [REC_PTR_W-1:0] to_load;
  logic [T_W-1:0] w_owed;
  logic [BURST_IDX_W-1:0] slot;
  logic issued_r;

  assign head = u_wrm.burst_head_r[BURST_IDX_W-1:0];
  assign bursts = u_wrm.burst_count;
  assign w_ptr_ahead = u_wrm.burst_w_ptr_r - u_wrm.burst_head_r;
  assign w_burst_ahead = BURST_PTR_W'(wl_count_r - b_count_r);
  assign w_len = u_wrm.burst_len_r[wl_count_r[BURST_IDX_W-1:0]];
  assign to_load = u_wrm.rec_as_ptr_r - u_wrm.rec_w_ptr_r;

  // beats of the bursts from the one on w to the newest
  always_comb begin
    w_owed = '0;
    for (int k = 0; k < BURSTS; k++) begin
      if (BURST_PTR_W'(k) < bursts - w_burst_ahead)
        w_owed += T_W'(u_wrm.burst_len_r[BURST_IDX_W'(wl_count_r)+BURST_IDX_W'(k)]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) issued_r <= 1'b0;
    else if (u_wrm.issue) issued_r <= 1'b1;
  end

  always_comb begin
    slot = '0;
    if (i_rst_n) begin
      `FV_LEMMA(size_r != '0 && size_r <= RING_IDX_W'(RING_SIZE_MAX));
      `FV_LEMMA(u_wrm.pos_r < size_r);
      if (u_wrm.fresh_r <= 2'd2) `FV_LEMMA(u_wrm.to_end_r == size_r - u_wrm.pos_r);
      if (u_wrm.fresh_r <= 2'd1)
        `FV_LEMMA(u_wrm.limit_r != '0 && RING_IDX_W'(u_wrm.limit_r) <= u_wrm.to_end_r);
      `FV_LEMMA(u_wrm.limit_r <= BEATS_W'(BURST_MAX));
      `FV_LEMMA(bursts <= BURST_PTR_W'(BURSTS) && w_ptr_ahead <= bursts);
      `FV_LEMMA(w_burst_ahead <= bursts);
      `FV_LEMMA(u_wrm.rec_count <= REC_PTR_W'(REC_DEPTH) && u_wrm.unassigned <= u_wrm.rec_count);
      `FV_LEMMA(BURST_PTR_W'(b_count_r) == u_wrm.burst_head_r);
      `FV_LEMMA(BURST_PTR_W'(aw_count_r) + BURST_PTR_W'(u_wrm.awvalid_r) == u_wrm.burst_tail_r);
      `FV_LEMMA(
          BURST_PTR_W'(wl_count_r) + BURST_PTR_W'(u_wrm.wvalid_r && u_wrm.wlast_r) ==
              u_wrm.burst_w_ptr_r);
      if (u_wrm.awvalid_r) `FV_LEMMA(bursts != '0);
      if (!issued_r) begin
        `FV_LEMMA(bursts == '0 && b_count_r == '0 && aw_count_r == '0 && wl_count_r == '0);
        `FV_LEMMA(REC_PTR_W'(u_wrm.unassigned) + REC_PTR_W'(u_wrm.fresh_r) <= REC_PTR_W'(3));
      end else begin
        if (u_wrm.fresh_r != '0) `FV_LEMMA(bursts != '0);
        if (u_wrm.fresh_r >= 2'd2) `FV_LEMMA(w_burst_ahead < bursts);
        if (u_wrm.fresh_r == 2'd3) `FV_LEMMA(u_wrm.awvalid_r);
      end
      if (u_wrm.wvalid_r && u_wrm.wlast_r) `FV_LEMMA(w_ptr_ahead != '0);
      if (u_wrm.wvalid_r && !u_wrm.wlast_r) `FV_LEMMA(w_ptr_ahead < bursts);
      for (int j = 0; j < BURSTS; j++) begin
        slot = BURST_IDX_W'(j) - head;
        if (BURST_PTR_W'(slot) < bursts)
          `FV_LEMMA(u_wrm.burst_len_r[j] != '0 && u_wrm.burst_len_r[j] <= BEATS_W'(BURST_MAX));
      end
      if (u_wrm.wvalid_r && !u_wrm.wlast_r) `FV_LEMMA(u_wrm.w_beat_r == w_beat_r + 1'b1);
      if (u_wrm.wvalid_r && u_wrm.wlast_r) `FV_LEMMA(u_wrm.w_beat_r == '0);
      if (!u_wrm.wvalid_r) `FV_LEMMA(u_wrm.w_beat_r == w_beat_r);
      if (w_burst_ahead == bursts) begin
        `FV_LEMMA(!u_wrm.wvalid_r && w_beat_r == '0 && to_load == '0);
      end else begin
        `FV_LEMMA(w_beat_r < w_len);
        if (u_wrm.wvalid_r) `FV_LEMMA(u_wrm.wlast_r == (w_beat_r + 1'b1 == w_len));
        `FV_LEMMA(T_W'(to_load) + T_W'(w_beat_r) + T_W'(u_wrm.wvalid_r) == w_owed);
      end
    end
  end
