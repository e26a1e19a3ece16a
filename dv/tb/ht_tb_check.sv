module ht_tb_check
  import ht_pkg::*;
  import ht_tb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input logic [            2:0] i_axil_awprot,
    input logic                   i_axil_awvalid,
    input logic                   o_axil_awready,
    input logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input logic [            3:0] i_axil_wstrb,
    input logic                   i_axil_wvalid,
    input logic                   o_axil_wready,
    input logic [            1:0] o_axil_bresp,
    input logic                   o_axil_bvalid,
    input logic                   i_axil_bready,
    input logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input logic [            2:0] i_axil_arprot,
    input logic                   i_axil_arvalid,
    input logic                   o_axil_arready,
    input logic [AXIL_DATA_W-1:0] o_axil_rdata,
    input logic [            1:0] o_axil_rresp,
    input logic                   o_axil_rvalid,
    input logic                   i_axil_rready,

    input logic [  AXI_ID_W-1:0] o_axi_arid,
    input logic [AXI_ADDR_W-1:0] o_axi_araddr,
    input logic [ AXI_LEN_W-1:0] o_axi_arlen,
    input logic [           2:0] o_axi_arsize,
    input logic [           1:0] o_axi_arburst,
    input logic [           3:0] o_axi_arcache,
    input logic [           2:0] o_axi_arprot,
    input logic                  o_axi_arvalid,
    input logic                  i_axi_arready,
    input logic [  AXI_ID_W-1:0] i_axi_rid,
    input logic [AXI_DATA_W-1:0] i_axi_rdata,
    input logic [           1:0] i_axi_rresp,
    input logic                  i_axi_rlast,
    input logic                  i_axi_rvalid,
    input logic                  o_axi_rready,

    input logic [  AXI_ID_W-1:0] o_axi_awid,
    input logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    input logic [ AXI_LEN_W-1:0] o_axi_awlen,
    input logic [           2:0] o_axi_awsize,
    input logic [           1:0] o_axi_awburst,
    input logic [           3:0] o_axi_awcache,
    input logic [           2:0] o_axi_awprot,
    input logic                  o_axi_awvalid,
    input logic                  i_axi_awready,
    input logic [AXI_DATA_W-1:0] o_axi_wdata,
    input logic [AXI_STRB_W-1:0] o_axi_wstrb,
    input logic                  o_axi_wlast,
    input logic                  o_axi_wvalid,
    input logic                  i_axi_wready,
    input logic [  AXI_ID_W-1:0] i_axi_bid,
    input logic [           1:0] i_axi_bresp,
    input logic                  i_axi_bvalid,
    input logic                  o_axi_bready,

    input logic o_irq
);

  localparam logic [2:0] SIZE_16 = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0011;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam int PAGE_BYTES = 4096;

  logic ar_hs;
  logic r_hs;
  logic aw_hs;
  logic w_hs;
  logic b_hs;
  logic axil_aw_hs;
  logic axil_w_hs;
  logic axil_b_hs;
  logic axil_ar_hs;
  logic axil_r_hs;

  assign ar_hs = o_axi_arvalid && i_axi_arready;
  assign r_hs = i_axi_rvalid && o_axi_rready;
  assign aw_hs = o_axi_awvalid && i_axi_awready;
  assign w_hs = o_axi_wvalid && i_axi_wready;
  assign b_hs = i_axi_bvalid && o_axi_bready;
  assign axil_aw_hs = i_axil_awvalid && o_axil_awready;
  assign axil_w_hs = i_axil_wvalid && o_axil_wready;
  assign axil_b_hs = o_axil_bvalid && i_axil_bready;
  assign axil_ar_hs = i_axil_arvalid && o_axil_arready;
  assign axil_r_hs = o_axil_rvalid && i_axil_rready;

  function automatic bit crosses_page(logic [AXI_ADDR_W-1:0] addr, logic [AXI_LEN_W-1:0] len);
    return int'(addr[11:0]) + (int'(len) + 1) * AXI_STRB_W > PAGE_BYTES;
  endfunction

  // reset: both ports quiet while the block is in reset

  reset_quiet_a :
  assert property (@(posedge i_clk) !i_rst_n |-> !(o_axi_arvalid || o_axi_awvalid ||
      o_axi_wvalid || o_axi_rready || o_axi_bready || o_axil_awready || o_axil_wready ||
      o_axil_arready || o_axil_bvalid || o_axil_rvalid || o_irq))
  else tb_error("block output valid, ready or irq high during reset");

  reset_quiet_tb_a :
  assert property (@(posedge i_clk) !i_rst_n |-> !(i_axi_arready || i_axi_rvalid ||
      i_axi_awready || i_axi_wready || i_axi_bvalid || i_axil_awvalid || i_axil_wvalid ||
      i_axil_bready || i_axil_arvalid || i_axil_rready))
  else tb_error("testbench valid or ready high during reset");

  // axi4 read address

  ar_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_arvalid && !i_axi_arready |=>
      o_axi_arvalid && $stable(
      {o_axi_arid, o_axi_araddr, o_axi_arlen, o_axi_arsize, o_axi_arburst, o_axi_arcache,
       o_axi_arprot}
  ))
  else tb_error("ARVALID dropped or AR payload changed before ARREADY");

  ar_form_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_arvalid |->
      o_axi_arid == '0 && o_axi_arsize == SIZE_16 && o_axi_arburst == BURST_INCR &&
      o_axi_arcache == CACHE_MODIFIABLE && o_axi_arprot == '0 && o_axi_arlen < BURST_MAX &&
      o_axi_araddr[3:0] == '0)
  else
    tb_error($sformatf(
             "AR form: id %0d addr %h len %0d size %0d burst %0d cache %b prot %b",
             o_axi_arid,
             o_axi_araddr,
             o_axi_arlen,
             o_axi_arsize,
             o_axi_arburst,
             o_axi_arcache,
             o_axi_arprot
             ));

  ar_page_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_arvalid |-> !crosses_page(
      o_axi_araddr, o_axi_arlen
  ))
    checker_passes++;
  else tb_error($sformatf("read burst at %h len %0d crosses 4 KB", o_axi_araddr, o_axi_arlen));

  // axi4 write address and data

  aw_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_awvalid && !i_axi_awready |=>
      o_axi_awvalid && $stable(
      {o_axi_awid, o_axi_awaddr, o_axi_awlen, o_axi_awsize, o_axi_awburst, o_axi_awcache,
       o_axi_awprot}
  ))
  else tb_error("AWVALID dropped or AW payload changed before AWREADY");

  aw_form_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_awvalid |->
      o_axi_awid == '0 && o_axi_awsize == SIZE_16 && o_axi_awburst == BURST_INCR &&
      o_axi_awcache == CACHE_MODIFIABLE && o_axi_awprot == '0 && o_axi_awlen < BURST_MAX &&
      o_axi_awaddr[3:0] == '0)
  else
    tb_error($sformatf(
             "AW form: id %0d addr %h len %0d size %0d burst %0d cache %b prot %b",
             o_axi_awid,
             o_axi_awaddr,
             o_axi_awlen,
             o_axi_awsize,
             o_axi_awburst,
             o_axi_awcache,
             o_axi_awprot
             ));

  aw_page_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_awvalid |-> !crosses_page(
      o_axi_awaddr, o_axi_awlen
  ))
  else tb_error($sformatf("write burst at %h len %0d crosses 4 KB", o_axi_awaddr, o_axi_awlen));

  w_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_wvalid && !i_axi_wready |=>
      o_axi_wvalid && $stable(
      {o_axi_wdata, o_axi_wstrb, o_axi_wlast}
  ))
  else tb_error("WVALID dropped or W payload changed before WREADY");

  w_strobe_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_wvalid |-> &o_axi_wstrb)
  else tb_error($sformatf("write strobes %h not all set", o_axi_wstrb));

  // memory model side, checked so that a model fault is not taken for a design fault

  r_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_rvalid && !o_axi_rready |=>
      i_axi_rvalid && $stable(
      {i_axi_rid, i_axi_rdata, i_axi_rresp, i_axi_rlast}
  ))
  else tb_error("memory model: RVALID or R payload changed before RREADY");

  b_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_bvalid && !o_axi_bready |=>
      i_axi_bvalid && $stable(
      {i_axi_bid, i_axi_bresp}
  ))
  else tb_error("memory model: BVALID or BRESP changed before BREADY");

  // axi4-lite, the block's side

  axil_b_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axil_bvalid && !i_axil_bready |=>
      o_axil_bvalid && $stable(
      o_axil_bresp
  ))
  else tb_error("AXI4-Lite BVALID dropped or BRESP changed before BREADY");

  axil_r_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axil_rvalid && !i_axil_rready |=>
      o_axil_rvalid && $stable(
      {o_axil_rdata, o_axil_rresp}
  ))
  else tb_error("AXI4-Lite RVALID dropped or R payload changed before RREADY");

  axil_bresp_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axil_bvalid |->
      o_axil_bresp != RESP_EXOKAY)
  else tb_error("AXI4-Lite EXOKAY write response");

  axil_rresp_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axil_rvalid |->
      o_axil_rresp != RESP_EXOKAY)
  else tb_error("AXI4-Lite EXOKAY read response");

  // host model side
  axil_aw_host_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axil_awvalid && !o_axil_awready |=>
      i_axil_awvalid && $stable(
      {i_axil_awaddr, i_axil_awprot}
  ))
  else tb_error("host model: AWVALID or AW payload changed before AWREADY");

  axil_w_host_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axil_wvalid && !o_axil_wready |=>
      i_axil_wvalid && $stable(
      {i_axil_wdata, i_axil_wstrb}
  ))
  else tb_error("host model: WVALID or W payload changed before WREADY");

  axil_ar_host_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axil_arvalid && !o_axil_arready |=>
      i_axil_arvalid && $stable(
      {i_axil_araddr, i_axil_arprot}
  ))
  else tb_error("host model: ARVALID or AR payload changed before ARREADY");

  // counting checks: bursts in flight, write beats, responses after their requests

  int reads_open;
  int w_beats;
  int aw_lens[$];
  int w_bursts[$];
  int bursts_written;
  int bursts_answered;
  int axil_aw_count;
  int axil_w_count;
  int axil_b_count;
  int axil_ar_count;
  int axil_r_count;
  int rd_beats;
  int rd_lens[$];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_open = 0;
      w_beats = 0;
      aw_lens.delete();
      w_bursts.delete();
      bursts_written = 0;
      bursts_answered = 0;
      axil_aw_count = 0;
      axil_w_count = 0;
      axil_b_count = 0;
      axil_ar_count = 0;
      axil_r_count = 0;
      rd_beats = 0;
      rd_lens.delete();
    end else begin
      checker_cycles++;

      // read bursts in flight
      if (ar_hs) begin
        checker_reads++;
        reads_open++;
        rd_lens.push_back(int'(o_axi_arlen) + 1);
      end
      if (r_hs) begin
        if (rd_lens.size() == 0) begin
          tb_error("read data with no read burst open");
        end else begin
          rd_beats++;
          if (i_axi_rlast != (rd_beats == rd_lens[0])) tb_error("memory model: RLAST out of place");
          if (rd_beats == rd_lens[0]) begin
            void'(rd_lens.pop_front());
            rd_beats = 0;
            reads_open--;
          end
        end
      end
      if (reads_open > READS_MAX)
        tb_error($sformatf("%0d read bursts in flight, at most %0d", reads_open, READS_MAX));

      // write beats against AWLEN, in either order of address and data
      if (aw_hs) aw_lens.push_back(int'(o_axi_awlen) + 1);
      if (w_hs) begin
        w_beats++;
        if (o_axi_wlast) begin
          w_bursts.push_back(w_beats);
          w_beats = 0;
        end else if (w_beats >= BURST_MAX) begin
          tb_error("write burst runs past 16 beats without WLAST");
        end
      end
      while (aw_lens.size() > 0 && w_bursts.size() > 0) begin
        if (aw_lens[0] != w_bursts[0])
          tb_error($sformatf(
                   "write burst of %0d beats with WLAST after %0d", aw_lens[0], w_bursts[0]));
        void'(aw_lens.pop_front());
        void'(w_bursts.pop_front());
        bursts_written++;
      end
      if (aw_lens.size() > 0 && w_beats >= aw_lens[0])
        tb_error($sformatf("WLAST missing on beat %0d of a %0d-beat burst", w_beats, aw_lens[0]));

      // responses only for requests taken at earlier edges
      if (i_axi_bvalid && bursts_answered >= bursts_written)
        tb_error("memory model: write response ahead of its write");
      if (b_hs) bursts_answered++;

      if (o_axil_bvalid && (axil_b_count >= axil_aw_count || axil_b_count >= axil_w_count))
        tb_error("AXI4-Lite write response before its address and data");
      if (o_axil_rvalid && axil_r_count >= axil_ar_count)
        tb_error("AXI4-Lite read data before its address");
      if (axil_aw_hs) axil_aw_count++;
      if (axil_w_hs) axil_w_count++;
      if (axil_ar_hs) axil_ar_count++;
      if (axil_b_hs) axil_b_count++;
      if (axil_r_hs) axil_r_count++;
    end
  end

  // cover points seen at the ports

  logic rst_seen_low;
  logic w_ahead;
  record_t w_record;

  assign w_record = record_t'(o_axi_wdata);
  assign w_ahead  = w_hs && aw_lens.size() == 0 && !aw_hs;

  always @(posedge i_clk) rst_seen_low <= !i_rst_n;

  c_reads_max :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reads_open == READS_MAX);
  c_read_16_beats :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ar_hs && o_axi_arlen == 8'd15);
  c_read_page_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ar_hs && int'(o_axi_araddr[11:0]) + (int'(o_axi_arlen) + 1) * AXI_STRB_W == PAGE_BYTES);
  c_read_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) r_hs && i_axi_rresp != 2'b00);
  c_read_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_rvalid && !o_axi_rready);
  c_ar_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_arvalid && !i_axi_arready);
  c_write_burst :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) aw_hs && o_axi_awlen != 0);
  c_write_page_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_hs && int'(o_axi_awaddr[11:0]) + (int'(o_axi_awlen) + 1) * AXI_STRB_W == PAGE_BYTES);
  c_write_data_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_ahead);
  c_w_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_wvalid && !i_axi_wready);
  c_write_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) b_hs && i_axi_bresp != 2'b00);

  // records as they are written
  c_rec_not_found :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_hs && w_record.status == ST_NOT_FOUND);
  c_rec_found :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_hs && w_record.status == ST_FOUND);
  c_rec_duplicate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_hs && w_record.status == ST_DUPLICATE);
  c_rec_bus_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_hs && w_record.status == ST_BUS_ERROR);
  c_rec_config_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_hs && w_record.status == ST_CONFIG_ERROR);
  c_rec_rerun :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_hs && w_record.reran);
  c_rec_abort :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_hs && w_record.aborted);
  c_rec_rnti3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_hs && w_record.status == ST_FOUND &&
      w_record.rnti_idx == 2'd3);
  c_rec_cand47 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_hs && w_record.cand == 6'd47);

  // register port
  c_axil_same_cycle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) axil_aw_hs && axil_w_hs);
  c_axil_data_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      axil_w_hs && !axil_aw_hs && axil_w_count >= axil_aw_count);
  c_axil_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) axil_b_hs && o_axil_bresp == 2'b10);
  c_axil_decerr_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) axil_b_hs && o_axil_bresp == 2'b11);
  c_axil_decerr_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) axil_r_hs && o_axil_rresp == 2'b11);
  c_axil_b_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_axil_bvalid && !i_axil_bready);
  c_axil_r_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_axil_rvalid && !i_axil_rready);
  c_axil_b_ahead :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (axil_aw_hs || axil_w_hs) && i_axil_bready);
  c_axil_r_ahead :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) axil_ar_hs && i_axil_rready);
  c_irq :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_irq);

  // reset
  c_reset_reads :
  cover property (@(posedge i_clk) !i_rst_n && !rst_seen_low && reads_open > 0);
  c_reset_writes :
  cover property (@(posedge i_clk) !i_rst_n && !rst_seen_low && bursts_written > bursts_answered);
  c_first_cycle_access :
  cover property (@(posedge i_clk) i_rst_n && rst_seen_low && axil_aw_hs);

endmodule
