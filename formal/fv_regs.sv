module fv_regs
  import ht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input logic                   i_axil_awvalid,
    input logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input logic [            3:0] i_axil_wstrb,
    input logic                   i_axil_wvalid,
    input logic                   i_axil_bready,
    input logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input logic                   i_axil_arvalid,
    input logic                   i_axil_rready,

    input logic                  i_job_req,
    input logic                  i_job_done,
    input logic                  i_job_error,
    input logic                  i_wr_step,
    input logic [RING_IDX_W-1:0] i_wr_next
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  logic awready;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic arready;
  logic [AXIL_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic irq;

  logic queue_req;
  logic queue_doorbell;
  logic [SLOT_WORD_W-1:0] queue_word;
  logic [AXIL_DATA_W-1:0] queue_wdata;
  logic [3:0] queue_wstrb;
  logic queue_done;
  logic queue_error;
  logic [SLOT_W:0] jobs;
  logic running;
  logic waiting;
  logic [RING_IDX_W-1:0] ring_rsv;
  logic [AXI_ADDR_W-5:0] ring_base;
  logic [RING_IDX_W-1:0] ring_size;
  logic [RING_IDX_W:0] ring_span;
  logic [RING_IDX_W-1:0] ring_rd;
  logic ring_rd_write;
  logic ring_clear;
  logic [RING_IDX_W-1:0] ring_wr_r;
  logic cand_valid;
  logic [CAND_W-1:0] cand_idx;
  cand_word_t cand_word;
  logic job_start;
  job_hdr_t job_hdr;

  ht_bus_regs u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_axil_awaddr   (i_axil_awaddr),
      .i_axil_awvalid  (i_axil_awvalid),
      .o_axil_awready  (awready),
      .i_axil_wdata    (i_axil_wdata),
      .i_axil_wstrb    (i_axil_wstrb),
      .i_axil_wvalid   (i_axil_wvalid),
      .o_axil_wready   (wready),
      .o_axil_bresp    (bresp),
      .o_axil_bvalid   (bvalid),
      .i_axil_bready   (i_axil_bready),
      .i_axil_araddr   (i_axil_araddr),
      .i_axil_arvalid  (i_axil_arvalid),
      .o_axil_arready  (arready),
      .o_axil_rdata    (rdata),
      .o_axil_rresp    (rresp),
      .o_axil_rvalid   (rvalid),
      .i_axil_rready   (i_axil_rready),
      .o_irq           (irq),
      .o_queue_req     (queue_req),
      .o_queue_doorbell(queue_doorbell),
      .o_queue_word    (queue_word),
      .o_queue_wdata   (queue_wdata),
      .o_queue_wstrb   (queue_wstrb),
      .i_queue_done    (queue_done),
      .i_queue_error   (queue_error),
      .i_jobs          (jobs),
      .i_running       (running),
      .i_waiting       (waiting),
      .i_ring_rsv      (ring_rsv),
      .o_ring_base     (ring_base),
      .o_ring_size     (ring_size),
      .o_ring_span     (ring_span),
      .o_ring_rd       (ring_rd),
      .o_ring_rd_write (ring_rd_write),
      .o_ring_clear    (ring_clear),
      .i_ring_wr       (ring_wr_r),
      .i_job_done      (i_job_done),
      .i_job_error     (i_job_error),
      .i_job_stats     ('0)
  );

  ht_bus_queue u_queue (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_req          (queue_req),
      .i_req_doorbell (queue_doorbell),
      .i_req_word     (queue_word),
      .i_req_wdata    (queue_wdata),
      .i_req_wstrb    (queue_wstrb),
      .o_req_done     (queue_done),
      .o_req_error    (queue_error),
      .i_ring_size    (ring_size),
      .i_ring_span    (ring_span),
      .i_ring_rd      (ring_rd),
      .i_ring_rd_write(ring_rd_write),
      .i_ring_clear   (ring_clear),
      .o_ring_rsv     (ring_rsv),
      .o_jobs         (jobs),
      .o_running      (running),
      .o_waiting      (waiting),
      .i_job_done     (i_job_done),
      .i_job_req      (i_job_req),
      .o_cand_valid   (cand_valid),
      .o_cand_idx     (cand_idx),
      .o_cand_word    (cand_word),
      .o_job_start    (job_start),
      .o_job_hdr      (job_hdr)
  );

  // first cycle in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // write master: a job is done only after it has started and been loaded, and the
  // write index stays in the ring and is cleared with it
  always_comb begin
    if (i_rst_n && i_job_done) begin
      assume (u_queue.started_r != '0);
      assume (!(u_queue.ld_active_r && u_queue.started_r == 1'b1));
    end
    if (i_rst_n && i_wr_step) assume ({1'b0, i_wr_next} < ring_span && !ring_clear);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || ring_clear) ring_wr_r <= '0;
    else if (i_wr_step) ring_wr_r <= i_wr_next;
  end

  // the host holds each request until it is taken
  logic aw_wait_r;
  logic w_wait_r;
  logic ar_wait_r;
  logic [AXIL_ADDR_W-1:0] awaddr_past_r;
  logic [AXIL_DATA_W+3:0] w_past_r;
  logic [AXIL_ADDR_W-1:0] araddr_past_r;

  always_ff @(posedge i_clk) begin
    aw_wait_r <= i_rst_n && i_axil_awvalid && !awready;
    w_wait_r <= i_rst_n && i_axil_wvalid && !wready;
    ar_wait_r <= i_rst_n && i_axil_arvalid && !arready;
    awaddr_past_r <= i_axil_awaddr;
    w_past_r <= {i_axil_wdata, i_axil_wstrb};
    araddr_past_r <= i_axil_araddr;
  end

  always_comb begin
    if (i_rst_n && aw_wait_r) assume (i_axil_awvalid && i_axil_awaddr == awaddr_past_r);
    if (i_rst_n && w_wait_r) assume (i_axil_wvalid && {i_axil_wdata, i_axil_wstrb} == w_past_r);
    if (i_rst_n && ar_wait_r) assume (i_axil_arvalid && i_axil_araddr == araddr_past_r);
  end

  // responses held with their payload until ready
  logic b_wait_r;
  logic r_wait_r;
  logic [1:0] bresp_past_r;
  logic [AXIL_DATA_W+1:0] r_past_r;

  always_ff @(posedge i_clk) begin
    b_wait_r <= i_rst_n && bvalid && !i_axil_bready;
    r_wait_r <= i_rst_n && rvalid && !i_axil_rready;
    bresp_past_r <= bresp;
    r_past_r <= {rdata, rresp};
  end

  always_comb begin
    if (i_rst_n && b_wait_r) assert (bvalid && bresp == bresp_past_r);
    if (i_rst_n && r_wait_r) assert (rvalid && {rdata, rresp} == r_past_r);
  end

  // nothing is offered or accepted in reset
  always_comb begin
    if (!i_rst_n) assert (!awready && !wready && !bvalid && !arready && !rvalid && !irq);
  end

  // interrupt line equals the enabled status outside reset
  always_comb begin
    if (i_rst_n) assert (irq == |(u_regs.irq_status_r & u_regs.irq_enable_r));
  end

  // one response for each address and data pair, one read at a time
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic aw_open_r;
  logic w_open_r;
  logic ar_open_r;

  assign aw_fire = i_axil_awvalid && awready;
  assign w_fire  = i_axil_wvalid && wready;
  assign b_fire  = bvalid && i_axil_bready;
  assign ar_fire = i_axil_arvalid && arready;
  assign r_fire  = rvalid && i_axil_rready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_open_r <= 1'b0;
      w_open_r  <= 1'b0;
      ar_open_r <= 1'b0;
    end else begin
      if (aw_fire) aw_open_r <= 1'b1;
      else if (b_fire) aw_open_r <= 1'b0;
      if (w_fire) w_open_r <= 1'b1;
      else if (b_fire) w_open_r <= 1'b0;
      if (ar_fire) ar_open_r <= 1'b1;
      else if (r_fire) ar_open_r <= 1'b0;
    end
  end

  always_comb begin
    if (i_rst_n) begin
      if (bvalid) assert (aw_open_r && w_open_r);
      if (aw_fire) assert (!aw_open_r);
      if (w_fire) assert (!w_open_r);
      if (rvalid) assert (ar_open_r);
      if (ar_fire) assert (!ar_open_r);
    end
  end

  // response codes by address
  logic [AXIL_ADDR_W-1:0] waddr_r;
  logic [3:0] wstrb_r;
  logic [AXIL_ADDR_W-1:0] raddr_r;

  always_ff @(posedge i_clk) begin
    if (aw_fire) waddr_r <= {i_axil_awaddr[AXIL_ADDR_W-1:2], 2'b00};
    if (w_fire) wstrb_r <= i_axil_wstrb;
    if (ar_fire) raddr_r <= {i_axil_araddr[AXIL_ADDR_W-1:2], 2'b00};
  end

  function automatic logic unmapped(input logic [AXIL_ADDR_W-1:0] addr);
    if (addr >= REG_JOB_BASE && addr < REG_JOB_BASE + 12'h100)
      return addr == REG_JOB_BASE + 12'(4 * JW_RESERVED);
    return !(addr inside {REG_ID, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_DOORBELL,
        REG_RING_BASE_LO, REG_RING_BASE_HI, REG_RING_SIZE, REG_RING_WR, REG_RING_RD, REG_RING_RSV,
        REG_STAT_PASSES, REG_STAT_RERUNS, REG_STAT_ABORTS, REG_STAT_DEPTH});
  endfunction

  function automatic logic read_only(input logic [AXIL_ADDR_W-1:0] addr);
    return addr inside {REG_ID, REG_STATUS, REG_RING_WR, REG_RING_RSV, REG_STAT_PASSES,
        REG_STAT_RERUNS, REG_STAT_ABORTS, REG_STAT_DEPTH};
  endfunction

  function automatic logic empty_write(input logic [AXIL_ADDR_W-1:0] addr, input logic [3:0] strb);
    return strb == '0 && addr inside {REG_DOORBELL, REG_RING_BASE_LO, REG_RING_BASE_HI,
        REG_RING_SIZE, REG_RING_RD};
  endfunction

  always_comb begin
    if (i_rst_n && bvalid) begin
      if (unmapped(waddr_r))
        assert (bresp == RESP_DECERR);
        else if (read_only(waddr_r))
          assert (bresp == RESP_SLVERR);
          else if (waddr_r inside {REG_IRQ_STATUS, REG_IRQ_ENABLE})
            assert (bresp == RESP_OKAY);
            else if (empty_write(waddr_r, wstrb_r))
              assert (bresp == RESP_OKAY);
              else assert (bresp == RESP_OKAY || bresp == RESP_SLVERR);
    end
    if (i_rst_n && rvalid) begin
      if (unmapped(raddr_r))
        assert (rresp == RESP_DECERR && rdata == '0);
        else assert (rresp == RESP_OKAY);
      if (raddr_r == REG_ID) assert (rdata == ID_VALUE);
      if (raddr_r == REG_DOORBELL || raddr_r >= REG_JOB_BASE) assert (rdata == '0);
    end
  end

  // a refused write changes no register: the ring and interrupt enable are compared
  // with their values when the write was taken
  logic [AXI_ADDR_W-5+RING_IDX_W*2+1:0] regs_now;
  logic [AXI_ADDR_W-5+RING_IDX_W*2+1:0] regs_held_r;
  logic both_held;

  assign regs_now  = {ring_base, ring_size, ring_rd, u_regs.irq_enable_r};
  assign both_held = (aw_open_r || aw_fire) && (w_open_r || w_fire) && !(aw_open_r && w_open_r);

  always_ff @(posedge i_clk) begin
    if (both_held) regs_held_r <= regs_now;
  end

  always_comb begin
    if (i_rst_n && bvalid && bresp != RESP_OKAY) assert (regs_now == regs_held_r);
  end

  // a write of no byte to the doorbell or a ring register changes and clears nothing
  always_comb begin
    if (i_rst_n && bvalid && empty_write(waddr_r, wstrb_r))
      assert (regs_now == regs_held_r && !ring_clear && !ring_rd_write);
  end

  // STATUS[4] is the ring-wait condition of four cycles earlier
  logic [RING_IDX_W:0] wait_dist;
  logic [RING_IDX_W-1:0] wait_occ;
  logic [RING_IDX_W:0] wait_room;
  logic waits_now;
  logic [3:0] waits_past_r;
  logic [3:0] out_of_reset_r;

  assign wait_dist = {1'b0, ring_rsv} - {1'b0, ring_rd};
  assign wait_occ = RING_IDX_W'(wait_dist[RING_IDX_W] ? wait_dist + ring_span : wait_dist);
  assign wait_room = {1'b0, ring_size} - {1'b0, wait_occ};
  assign waits_now = u_queue.started_r != u_queue.jobs_r &&
      wait_room < (RING_IDX_W + 1)'(u_queue.slot_count_r[u_queue.next_slot]);

  always_ff @(posedge i_clk) begin
    waits_past_r   <= {waits_past_r[2:0], waits_now};
    out_of_reset_r <= i_rst_n ? {out_of_reset_r[2:0], 1'b1} : '0;
  end

  always_comb begin
    if (i_rst_n && out_of_reset_r[3]) assert (waiting == waits_past_r[3]);
  end

  // ring base and size change only with the queue empty, and sizes stay in range
  always_comb begin
    if (i_rst_n) assert (ring_size <= RING_IDX_W'(RING_SIZE_MAX));
  end

  // helper invariants for induction, tying the checker state to the slave
  localparam logic [3:0] WK_NONE = 4'd0;
  localparam logic [3:0] WK_SLVERR = 4'd1;
  localparam logic [3:0] WK_DECERR = 4'd2;
  localparam logic [3:0] WK_IRQ_STATUS = 4'd3;
  localparam logic [3:0] WK_IRQ_ENABLE = 4'd4;
  localparam logic [3:0] WK_RING_BASE_LO = 4'd6;
  localparam logic [3:0] WK_RING_SIZE = 4'd8;
  localparam logic [3:0] WK_RING_RD = 4'd9;
  localparam logic [2:0] WR_IDLE = 3'd0;
  localparam logic [2:0] WR_EXEC = 3'd1;
  localparam logic [2:0] WR_QUEUE = 3'd4;
  localparam logic [2:0] WR_RESP = 3'd5;

  logic [2:0] wr_state;
  logic [3:0] wr_kind;
  logic write_held;

  assign wr_state = u_regs.wr_state_r;
  assign wr_kind = u_regs.wr_kind_r;
  assign write_held = u_regs.aw_held_r && u_regs.w_held_r;

  always_comb begin
    if (i_rst_n) begin
      assert (aw_open_r == u_regs.aw_held_r && w_open_r == u_regs.w_held_r);
      assert (wr_state <= WR_RESP);
      if (aw_open_r) assert (waddr_r[1:0] == '0);
      if (ar_open_r) assert (raddr_r[1:0] == '0);
      if (wr_state != WR_IDLE) assert (write_held);
      if (u_regs.aw_held_r) assert (waddr_r[AXIL_ADDR_W-1:2] == u_regs.awaddr_r);
      if (u_regs.w_held_r) assert (wstrb_r == u_regs.wstrb_r);
      assert (ar_open_r == (u_regs.ar_held_r || u_regs.rvalid_r));
      assert (!(u_regs.ar_held_r && u_regs.rvalid_r));
      if (ar_open_r) assert (raddr_r[AXIL_ADDR_W-1:2] == u_regs.araddr_r);

      // decoded kind of the write in progress
      if (wr_state != WR_IDLE) begin
        if (unmapped(waddr_r))
          assert (wr_kind == WK_DECERR);
          else if (read_only(waddr_r))
            assert (wr_kind == WK_SLVERR);
            else if (waddr_r == REG_IRQ_STATUS)
              assert (wr_kind == WK_IRQ_STATUS);
              else if (waddr_r == REG_IRQ_ENABLE)
                assert (wr_kind == WK_IRQ_ENABLE);
                else if (empty_write(waddr_r, wstrb_r))
                  assert (wr_kind == WK_NONE);
                  else assert (wr_kind > WK_IRQ_ENABLE && wr_kind <= 4'd10);
      end
      if (wr_state == WR_RESP) begin
        if (wr_kind == WK_DECERR)
          assert (u_regs.bresp_r == RESP_DECERR);
          else if (wr_kind == WK_SLVERR)
            assert (u_regs.bresp_r == RESP_SLVERR);
            else if (wr_kind <= WK_IRQ_ENABLE)
              assert (u_regs.bresp_r == RESP_OKAY);
              else assert (u_regs.bresp_r != RESP_DECERR);
      end

      assert (u_queue.started_r <= u_queue.jobs_r && u_queue.jobs_r <= (SLOT_W + 1)'(SLOTS));

      // the queue is busy exactly while the slave waits for it
      assert ((wr_state == WR_QUEUE) == (u_queue.req_state_r != '0 || u_queue.req_done_r));
      if (u_queue.req_done_r) assert (u_queue.req_state_r == '0);

      // read data registered from the address held
      if (u_regs.rvalid_r) begin
        if (unmapped(raddr_r))
          assert (u_regs.rresp_r == RESP_DECERR && u_regs.rdata_r == '0);
          else assert (u_regs.rresp_r == RESP_OKAY);
        if (raddr_r == REG_ID) assert (u_regs.rdata_r == ID_VALUE);
        if (raddr_r == REG_DOORBELL || raddr_r >= REG_JOB_BASE) assert (u_regs.rdata_r == '0);
      end

      // registers unchanged until the write is performed
      if (wr_state inside {WR_EXEC, 3'd2, 3'd3, WR_QUEUE}) assert (regs_now == regs_held_r);
      if (wr_state == WR_IDLE && write_held) assert (regs_now == regs_held_r);
      if (wr_state == WR_RESP && u_regs.bresp_r != RESP_OKAY) assert (regs_now == regs_held_r);
      if (wr_state == WR_RESP && wr_kind == WK_NONE) assert (regs_now == regs_held_r);
      if (ring_clear)
        assert (wr_state == WR_RESP && wr_kind >= WK_RING_BASE_LO && wr_kind <= WK_RING_SIZE);
      if (ring_rd_write) assert (wr_state == WR_RESP && wr_kind == WK_RING_RD);
    end
  end

endmodule
