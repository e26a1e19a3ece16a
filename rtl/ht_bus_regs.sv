module ht_bus_regs
  import ht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // axi4-lite slave, address bits 1:0 unused
    // verilator lint_off UNUSEDSIGNAL
    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic                   i_axil_awvalid,
    output logic                   o_axil_awready,
    input  logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [AXIL_STRB_W-1:0] i_axil_wstrb,
    input  logic                   i_axil_wvalid,
    output logic                   o_axil_wready,
    output logic [ AXI_RESP_W-1:0] o_axil_bresp,
    output logic                   o_axil_bvalid,
    input  logic                   i_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                   i_axil_arvalid,
    output logic                   o_axil_arready,
    output logic [AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [ AXI_RESP_W-1:0] o_axil_rresp,
    output logic                   o_axil_rvalid,
    input  logic                   i_axil_rready,

    output logic o_irq,

    // staging and doorbell requests to the queue
    output logic                   o_queue_req,
    output logic                   o_queue_doorbell,
    output logic [SLOT_WORD_W-1:0] o_queue_word,
    output logic [AXIL_DATA_W-1:0] o_queue_wdata,
    output logic [AXIL_STRB_W-1:0] o_queue_wstrb,
    input  logic                   i_queue_done,
    input  logic                   i_queue_error,

    // queue state
    input logic [      SLOT_W:0] i_jobs,
    input logic                  i_running,
    input logic                  i_waiting,
    input logic [RING_IDX_W-1:0] i_ring_rsv,

    // ring registers
    output logic [RING_BASE_W-1:0] o_ring_base,
    output logic [ RING_IDX_W-1:0] o_ring_size,
    output logic [   RING_IDX_W:0] o_ring_span,
    output logic [ RING_IDX_W-1:0] o_ring_rd,
    output logic                   o_ring_rd_write,
    output logic                   o_ring_clear,
    input  logic [ RING_IDX_W-1:0] i_ring_wr,

    // job done
    input logic       i_job_done,
    input logic       i_job_error,
    input job_stats_t i_job_stats
);

  localparam int IRQ_BITS = 2;
  localparam int BASE_LO_W = AXIL_DATA_W - RECORD_LOG;
  localparam int BASE_HI_W = AXI_ADDR_HI_W;
  localparam int WORD_ADDR_W = AXIL_ADDR_W - AXIL_WORD_LOG;
  localparam logic [RING_IDX_W-1:0] SIZE_LIMIT = RING_IDX_W'(RING_SIZE_MAX);

  typedef enum logic [3:0] {
    WK_NONE,
    WK_SLVERR,
    WK_DECERR,
    WK_IRQ_STATUS,
    WK_IRQ_ENABLE,
    WK_DOORBELL,
    WK_RING_BASE_LO,
    WK_RING_BASE_HI,
    WK_RING_SIZE,
    WK_RING_RD,
    WK_JOB
  } write_kind_e;

  typedef enum logic [2:0] {
    WR_IDLE,
    WR_EXEC,
    WR_RD_SPAN,
    WR_RD_DECIDE,
    WR_QUEUE,
    WR_RESP
  } write_state_e;

  function automatic logic in_job_window(input logic [WORD_ADDR_W-SLOT_WORD_W-1:0] page);
    return page == REG_JOB_BASE[AXIL_ADDR_W-1:SLOT_WORD_W+AXIL_WORD_LOG];
  endfunction

  function automatic write_kind_e write_kind(input logic [WORD_ADDR_W-1:0] word_addr,
                                             input logic [AXIL_STRB_W-1:0] strb);
    if (in_job_window(word_addr[WORD_ADDR_W-1:SLOT_WORD_W])) begin
      return (word_addr[SLOT_WORD_W-1:0] == SLOT_WORD_W'(JW_RESERVED)) ? WK_DECERR : WK_JOB;
    end
    unique case ({
      word_addr, AXIL_WORD_LOG'(0)
    })
      REG_ID, REG_STATUS, REG_RING_WR, REG_RING_RSV: return WK_SLVERR;
      REG_STAT_PASSES, REG_STAT_RERUNS, REG_STAT_ABORTS, REG_STAT_DEPTH: return WK_SLVERR;
      REG_IRQ_STATUS: return WK_IRQ_STATUS;
      REG_IRQ_ENABLE: return WK_IRQ_ENABLE;
      REG_DOORBELL: return (strb == '0) ? WK_NONE : WK_DOORBELL;
      REG_RING_BASE_LO: return (strb == '0) ? WK_NONE : WK_RING_BASE_LO;
      REG_RING_BASE_HI: return (strb == '0) ? WK_NONE : WK_RING_BASE_HI;
      REG_RING_SIZE: return (strb == '0) ? WK_NONE : WK_RING_SIZE;
      REG_RING_RD: return (strb == '0) ? WK_NONE : WK_RING_RD;
      default: return WK_DECERR;
    endcase
  endfunction

  // register state
  logic [IRQ_BITS-1:0] irq_status_r;
  logic [IRQ_BITS-1:0] irq_status_nxt;
  logic [IRQ_BITS-1:0] irq_enable_r;
  logic [IRQ_BITS-1:0] irq_enable_nxt;
  logic irq_r;
  logic [BASE_LO_W-1:0] base_lo_r;
  logic [BASE_HI_W-1:0] base_hi_r;
  logic [RING_IDX_W-1:0] size_r;
  logic [RING_IDX_W-1:0] rd_r;
  logic ring_clear_r;
  logic rd_write_r;
  job_stats_t stats_r;

  // write channel
  logic aw_held_r;
  logic [WORD_ADDR_W-1:0] awaddr_r;
  logic w_held_r;
  logic [AXIL_DATA_W-1:0] wdata_r;
  logic [AXIL_STRB_W-1:0] wstrb_r;
  write_state_e wr_state_r;
  write_state_e wr_state_nxt;
  write_kind_e wr_kind_r;
  logic [AXIL_DATA_W-1:0] wr_old;
  logic [AXIL_DATA_W-1:0] wr_value_r;
  logic [AXI_RESP_W-1:0] bresp_r;
  logic [AXI_RESP_W-1:0] bresp_nxt;
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  // read index check
  logic rd_in_range_r;
  logic [RING_IDX_W:0] rd_new_dist_r;
  logic [RING_IDX_W:0] rd_wr_dist_r;
  logic [RING_IDX_W-1:0] rd_new_span_r;
  logic [RING_IDX_W-1:0] rd_wr_span_r;

  // write side effects
  logic irq_enable_we;
  logic ring_we;
  logic ring_refused;
  logic rd_accept;
  logic [IRQ_BITS-1:0] irq_clear;
  logic [IRQ_BITS-1:0] irq_event;
  logic size_ok;

  // read channel
  logic ar_held_r;
  logic [WORD_ADDR_W-1:0] araddr_r;
  logic rvalid_r;
  logic [AXIL_DATA_W-1:0] rdata_r;
  logic [AXI_RESP_W-1:0] rresp_r;
  logic [AXIL_DATA_W-1:0] read_data;
  logic [AXI_RESP_W-1:0] read_resp;

  assign aw_fire = i_axil_awvalid && o_axil_awready;
  assign w_fire = i_axil_wvalid && o_axil_wready;
  assign b_fire = o_axil_bvalid && i_axil_bready;

  // one write in flight
  assign o_axil_awready = i_rst_n && !aw_held_r;
  assign o_axil_wready = i_rst_n && !w_held_r;
  assign o_axil_bvalid = i_rst_n && (wr_state_r == WR_RESP);
  assign o_axil_bresp = bresp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      w_held_r  <= 1'b0;
    end else begin
      if (aw_fire) aw_held_r <= 1'b1;
      else if (b_fire) aw_held_r <= 1'b0;
      if (w_fire) w_held_r <= 1'b1;
      else if (b_fire) w_held_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_fire) awaddr_r <= i_axil_awaddr[AXIL_ADDR_W-1:AXIL_WORD_LOG];
    if (w_fire) begin
      wdata_r <= i_axil_wdata;
      wstrb_r <= i_axil_wstrb;
    end
  end

  // old value under a partial write
  always_comb begin
    wr_old = '0;
    unique case ({
      awaddr_r, AXIL_WORD_LOG'(0)
    })
      REG_IRQ_ENABLE: wr_old = AXIL_DATA_W'(irq_enable_r);
      REG_RING_BASE_LO: wr_old = {base_lo_r, RECORD_LOG'(0)};
      REG_RING_BASE_HI: wr_old = AXIL_DATA_W'(base_hi_r);
      REG_RING_SIZE: wr_old = AXIL_DATA_W'(size_r);
      REG_RING_RD: wr_old = AXIL_DATA_W'(rd_r);
      default: wr_old = '0;
    endcase
  end

  // write sequence
  assign size_ok = (wr_value_r[RING_IDX_W-1:0] != '0) && (wr_value_r[RING_IDX_W-1:0] <= SIZE_LIMIT);
  assign ring_refused = (i_jobs != '0) || (wr_kind_r == WK_RING_SIZE && !size_ok);

  always_comb begin
    wr_state_nxt = wr_state_r;
    bresp_nxt = bresp_r;
    irq_enable_we = 1'b0;
    ring_we = 1'b0;
    rd_accept = 1'b0;
    irq_clear = '0;
    o_queue_req = 1'b0;

    unique case (wr_state_r)
      WR_IDLE: begin
        if (aw_held_r && w_held_r) wr_state_nxt = WR_EXEC;
      end

      WR_EXEC: begin
        wr_state_nxt = WR_RESP;
        bresp_nxt = AXI_RESP_OKAY;
        unique case (wr_kind_r)
          WK_NONE: ;
          WK_SLVERR: bresp_nxt = AXI_RESP_SLVERR;
          WK_DECERR: bresp_nxt = AXI_RESP_DECERR;
          WK_IRQ_STATUS: irq_clear = wstrb_r[0] ? wdata_r[IRQ_BITS-1:0] : '0;
          WK_IRQ_ENABLE: irq_enable_we = 1'b1;
          WK_RING_BASE_LO, WK_RING_BASE_HI, WK_RING_SIZE: begin
            ring_we = !ring_refused;
            if (ring_refused) bresp_nxt = AXI_RESP_SLVERR;
          end
          WK_RING_RD: wr_state_nxt = WR_RD_SPAN;
          WK_DOORBELL, WK_JOB: begin
            o_queue_req  = 1'b1;
            wr_state_nxt = WR_QUEUE;
          end
          default: bresp_nxt = AXI_RESP_DECERR;
        endcase
      end

      WR_RD_SPAN: wr_state_nxt = WR_RD_DECIDE;

      WR_RD_DECIDE: begin
        wr_state_nxt = WR_RESP;
        rd_accept = rd_in_range_r && (rd_new_span_r <= rd_wr_span_r);
        bresp_nxt = rd_accept ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
      end

      WR_QUEUE: begin
        if (i_queue_done) begin
          wr_state_nxt = WR_RESP;
          bresp_nxt = i_queue_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        end
      end

      WR_RESP: begin
        if (i_axil_bready) wr_state_nxt = WR_IDLE;
      end

      default: wr_state_nxt = WR_IDLE;
    endcase
  end

  assign o_queue_doorbell = (wr_kind_r == WK_DOORBELL);
  assign o_queue_word = awaddr_r[SLOT_WORD_W-1:0];
  assign o_queue_wdata = wdata_r;
  assign o_queue_wstrb = wstrb_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_state_r <= WR_IDLE;
      bresp_r <= AXI_RESP_OKAY;
      wr_kind_r <= WK_NONE;
    end else begin
      wr_state_r <= wr_state_nxt;
      bresp_r <= bresp_nxt;
      if (wr_state_r == WR_IDLE) wr_kind_r <= write_kind(awaddr_r, wstrb_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_state_r == WR_IDLE) wr_value_r <= merge_bytes(wr_old, wdata_r, wstrb_r);
  end

  // read index span check
  always_ff @(posedge i_clk) begin
    if (wr_state_r == WR_EXEC) begin
      rd_in_range_r <= {1'b0, wr_value_r[RING_IDX_W-1:0]} < o_ring_span;
      rd_new_dist_r <= {1'b0, wr_value_r[RING_IDX_W-1:0]} - {1'b0, rd_r};
      rd_wr_dist_r  <= {1'b0, i_ring_wr} - {1'b0, rd_r};
    end
    if (wr_state_r == WR_RD_SPAN) begin
      rd_new_span_r <= RING_IDX_W'(rd_new_dist_r[RING_IDX_W] ?
          rd_new_dist_r + o_ring_span : rd_new_dist_r);
      rd_wr_span_r <= RING_IDX_W'(rd_wr_dist_r[RING_IDX_W] ?
          rd_wr_dist_r + o_ring_span : rd_wr_dist_r);
    end
  end

  // ring registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_lo_r <= '0;
      base_hi_r <= '0;
      size_r <= '0;
      rd_r <= '0;
      ring_clear_r <= 1'b0;
      rd_write_r <= 1'b0;
    end else begin
      ring_clear_r <= ring_we;
      rd_write_r   <= rd_accept;
      if (ring_we) begin
        rd_r <= '0;
        unique case (wr_kind_r)
          WK_RING_BASE_LO: base_lo_r <= wr_value_r[AXIL_DATA_W-1:RECORD_LOG];
          WK_RING_BASE_HI: base_hi_r <= wr_value_r[BASE_HI_W-1:0];
          WK_RING_SIZE: size_r <= wr_value_r[RING_IDX_W-1:0];
          default: ;
        endcase
      end else if (rd_accept) begin
        rd_r <= wr_value_r[RING_IDX_W-1:0];
      end
    end
  end

  assign o_ring_base = {base_hi_r, base_lo_r};
  assign o_ring_size = size_r;
  assign o_ring_span = {size_r, 1'b0};
  assign o_ring_rd = rd_r;
  assign o_ring_rd_write = rd_write_r;
  assign o_ring_clear = ring_clear_r;

  // interrupt
  assign irq_event[IRQ_DONE] = i_job_done;
  assign irq_event[IRQ_ERROR] = i_job_done && i_job_error;
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_event;
  assign irq_enable_nxt = irq_enable_we ? wr_value_r[IRQ_BITS-1:0] : irq_enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r <= 1'b0;
      stats_r <= '0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r <= |(irq_status_nxt & irq_enable_nxt);
      if (i_job_done) stats_r <= i_job_stats;
    end
  end

  // The line leaves a flop, because a status bit rising on the edge where its enable falls
  // would pulse an AND of the two registers, and the receiver samples it on another clock.
  assign o_irq = i_rst_n && irq_r;

  // read channel
  assign o_axil_arready = i_rst_n && !ar_held_r && !rvalid_r;
  assign o_axil_rvalid = i_rst_n && rvalid_r;
  assign o_axil_rdata = rdata_r;
  assign o_axil_rresp = rresp_r;

  always_comb begin
    read_data = '0;
    read_resp = AXI_RESP_OKAY;
    if (in_job_window(araddr_r[WORD_ADDR_W-1:SLOT_WORD_W])) begin
      if (araddr_r[SLOT_WORD_W-1:0] == SLOT_WORD_W'(JW_RESERVED)) read_resp = AXI_RESP_DECERR;
    end else begin
      unique case ({
        araddr_r, AXIL_WORD_LOG'(0)
      })
        REG_ID: read_data = ID_VALUE;
        REG_STATUS: read_data = AXIL_DATA_W'({i_waiting, i_running, i_jobs});
        REG_IRQ_STATUS: read_data = AXIL_DATA_W'(irq_status_r);
        REG_IRQ_ENABLE: read_data = AXIL_DATA_W'(irq_enable_r);
        REG_DOORBELL: read_data = '0;
        REG_RING_BASE_LO: read_data = {base_lo_r, RECORD_LOG'(0)};
        REG_RING_BASE_HI: read_data = AXIL_DATA_W'(base_hi_r);
        REG_RING_SIZE: read_data = AXIL_DATA_W'(size_r);
        REG_RING_WR: read_data = AXIL_DATA_W'(i_ring_wr);
        REG_RING_RD: read_data = AXIL_DATA_W'(rd_r);
        REG_RING_RSV: read_data = AXIL_DATA_W'(i_ring_rsv);
        REG_STAT_PASSES: read_data = stats_r.passes;
        REG_STAT_RERUNS: read_data = stats_r.reruns;
        REG_STAT_ABORTS: read_data = stats_r.aborts;
        REG_STAT_DEPTH: read_data = stats_r.depth;
        default: read_resp = AXI_RESP_DECERR;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_held_r <= 1'b0;
      rvalid_r  <= 1'b0;
    end else begin
      if (i_axil_arvalid && o_axil_arready) ar_held_r <= 1'b1;
      else if (ar_held_r) ar_held_r <= 1'b0;
      if (ar_held_r) rvalid_r <= 1'b1;
      else if (i_axil_rready) rvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axil_arvalid && o_axil_arready) araddr_r <= i_axil_araddr[AXIL_ADDR_W-1:AXIL_WORD_LOG];
    if (ar_held_r) begin
      rdata_r <= read_data;
      rresp_r <= read_resp;
    end
  end

  // assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(
      o_axil_bresp
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && $stable(
      o_axil_rdata
  ) && $stable(
      o_axil_rresp
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axil_bvalid |-> aw_held_r && w_held_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_queue_req |=> !o_queue_req);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_queue_done |-> wr_state_r == WR_QUEUE);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_we |-> i_jobs == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) size_r <= SIZE_LIMIT);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    size_r != '0 && !ring_clear_r |-> {1'b0, rd_r} < o_ring_span && {1'b0, i_ring_wr} < o_ring_span
        && {1'b0, i_ring_rsv} < o_ring_span);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    size_r == '0 && !ring_clear_r |-> rd_r == '0 && i_ring_wr == '0 && i_ring_rsv == '0);

  // interrupt line follows the enabled status
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(irq_status_r & irq_enable_r));

  // nothing offered or taken in reset
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_axil_awready && !o_axil_wready && !o_axil_arready && !o_axil_bvalid
      && !o_axil_rvalid && !o_irq);

  // response codes
  function automatic logic unmapped(input logic [WORD_ADDR_W-1:0] word_addr);
    logic [AXIL_ADDR_W-1:0] addr;
    addr = {word_addr, AXIL_WORD_LOG'(0)};
    if (addr >= REG_JOB_BASE && addr < REG_JOB_BASE + AXIL_ADDR_W'(SLOT_WORDS * AXIL_STRB_W))
      return addr == REG_JOB_BASE + AXIL_ADDR_W'(JW_RESERVED * AXIL_STRB_W);
    return !(addr inside {REG_ID, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_DOORBELL,
        REG_RING_BASE_LO, REG_RING_BASE_HI, REG_RING_SIZE, REG_RING_WR, REG_RING_RD, REG_RING_RSV,
        REG_STAT_PASSES, REG_STAT_RERUNS, REG_STAT_ABORTS, REG_STAT_DEPTH});
  endfunction

  function automatic logic read_only(input logic [WORD_ADDR_W-1:0] word_addr);
    return {word_addr, AXIL_WORD_LOG'(0)} inside {REG_ID, REG_STATUS, REG_RING_WR, REG_RING_RSV,
        REG_STAT_PASSES, REG_STAT_RERUNS, REG_STAT_ABORTS, REG_STAT_DEPTH};
  endfunction

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axil_bvalid && unmapped(
      awaddr_r
  ) |-> o_axil_bresp == AXI_RESP_DECERR);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axil_bvalid && read_only(
      awaddr_r
  ) |-> o_axil_bresp == AXI_RESP_SLVERR);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_rvalid |-> o_axil_rresp == (unmapped(
      araddr_r
  ) ? AXI_RESP_DECERR : AXI_RESP_OKAY));

  // refused and empty writes
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_state_r == WR_EXEC && bresp_nxt != AXI_RESP_OKAY |-> !ring_we && !irq_enable_we);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_state_r != WR_IDLE && wstrb_r == '0 |-> !ring_we && !rd_accept);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_accept |-> bresp_nxt == AXI_RESP_OKAY);
`endif

endmodule
