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

  localparam int CNT_W = 3;
  localparam int POS_W = RING_IDX_W + 1;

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
  logic [(1<<CNT_W)-1:0][AXI_LEN_W-1:0] len_r;
  logic [AXI_LEN_W-1:0] w_beat_r;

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

  // memory: a response only for a burst whose address and last beat were taken
  always_comb begin
    if (i_rst_n && i_axi_bvalid) begin
      assume (b_count_r != aw_count_r);
      assume (b_count_r != wl_count_r);
    end
  end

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

  // records placed one after another from the ring base, never past the ring end
  logic [RING_IDX_W-1:0] pos_r;
  logic [POS_W-1:0] pos_end;

  assign pos_end = POS_W'(pos_r) + POS_W'(awlen) + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pos_r <= '0;
    else if (aw_fire) pos_r <= (pos_end == POS_W'(size_r)) ? '0 : RING_IDX_W'(pos_end);
  end

  always_comb begin
    if (i_rst_n && awvalid) begin
      assert (pos_end <= POS_W'(size_r));
      assert (awaddr[AXI_ADDR_W-1:4] == base_r + (AXI_ADDR_W - 4)'(pos_r));
    end
  end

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

endmodule
