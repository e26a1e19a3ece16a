module ht_axi_mem
  import ht_pkg::*;
  import ht_tb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // read address and data
    input  logic [  AXI_ID_W-1:0] i_arid,
    input  logic [AXI_ADDR_W-1:0] i_araddr,
    input  logic [ AXI_LEN_W-1:0] i_arlen,
    input  logic                  i_arvalid,
    output logic                  o_arready,
    output logic [  AXI_ID_W-1:0] o_rid,
    output logic [AXI_DATA_W-1:0] o_rdata,
    output logic [           1:0] o_rresp,
    output logic                  o_rlast,
    output logic                  o_rvalid,
    input  logic                  i_rready,

    // write address, data and response
    input  logic [  AXI_ID_W-1:0] i_awid,
    input  logic [AXI_ADDR_W-1:0] i_awaddr,
    input  logic [ AXI_LEN_W-1:0] i_awlen,
    input  logic                  i_awvalid,
    output logic                  o_awready,
    input  logic [AXI_DATA_W-1:0] i_wdata,
    input  logic [AXI_STRB_W-1:0] i_wstrb,
    input  logic                  i_wlast,
    input  logic                  i_wvalid,
    output logic                  o_wready,
    output logic [  AXI_ID_W-1:0] o_bid,
    output logic [           1:0] o_bresp,
    output logic                  o_bvalid,
    input  logic                  i_bready
);

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int beats;
    longint ready_at;
  } rd_burst_t;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int beats;
    logic [1:0] resp;
  } wr_burst_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } wr_beat_t;

  typedef struct {
    logic [1:0] resp;
    longint ready_at;
  } wr_resp_t;

  mem_store_c store;
  longint cycle;
  rd_burst_t rd_q[$];
  int rd_beat;
  wr_burst_t aw_q[$];
  wr_beat_t w_q[$];
  int wr_beat;
  wr_resp_t b_q[$];
  bit ar_draw;
  bit aw_draw;
  bit w_draw;

  // registered outputs, held low through reset
  logic arready_r;
  logic rvalid_r;
  logic awready_r;
  logic wready_r;
  logic bvalid_r;

  assign o_arready = arready_r && i_rst_n;
  assign o_rvalid  = rvalid_r && i_rst_n;
  assign o_awready = awready_r && i_rst_n;
  assign o_wready  = wready_r && i_rst_n;
  assign o_bvalid  = bvalid_r && i_rst_n;

  initial begin
    store = mem_store();
    cycle = 0;
    arready_r = 1'b0;
    rvalid_r = 1'b0;
    awready_r = 1'b0;
    wready_r = 1'b0;
    bvalid_r = 1'b0;
  end

  always @(posedge i_clk) cycle <= cycle + 1;

  // read side
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_q.delete();
      rd_beat = 0;
      arready_r <= 1'b0;
      rvalid_r <= 1'b0;
      o_rid <= '0;
      o_rdata <= '0;
      o_rresp <= '0;
      o_rlast <= 1'b0;
    end else begin
      if (i_arvalid && o_arready) begin
        rd_q.push_back('{i_araddr, int'(i_arlen) + 1, cycle + longint'(store.latency)});
      end
      // with ready_after_valid every ready waits for its valid, as the slowest legal slave
      ar_draw = store.draw_high(MEM_AR);
      arready_r <= ar_draw && (!store.ready_after_valid || (i_arvalid && !o_arready));

      if (o_rvalid && i_rready) begin
        rd_beat++;
        if (rd_beat == rd_q[0].beats) begin
          void'(rd_q.pop_front());
          rd_beat = 0;
        end
      end
      if (!(o_rvalid && !i_rready)) begin
        if (rd_q.size() > 0 && cycle + 1 >= rd_q[0].ready_at && store.draw_high(MEM_R)) begin
          logic [AXI_ADDR_W-1:0] addr;
          addr = rd_q[0].addr + AXI_ADDR_W'(AXI_STRB_W * rd_beat);
          rvalid_r <= 1'b1;
          o_rid <= store.draw_id();
          o_rdata <= store.peek_beat(addr);
          o_rresp <= store.range_resp(store.rd_err, addr);
          o_rlast <= (rd_beat == rd_q[0].beats - 1);
          if (store.range_resp(store.rd_err, addr) != OKAY) store.rd_err_beats++;
        end else begin
          rvalid_r <= 1'b0;
          o_rlast  <= 1'b0;
        end
      end
    end
  end

  // write side, data lands when both the address and the beat are known
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      wr_beat = 0;
      awready_r <= 1'b0;
      wready_r <= 1'b0;
      bvalid_r <= 1'b0;
      o_bid <= '0;
      o_bresp <= '0;
    end else begin
      if (i_awvalid && o_awready) begin
        logic [1:0] resp;
        resp = OKAY;
        for (int b = 0; b <= int'(i_awlen); b++) begin
          logic [1:0] r;
          r = store.range_resp(store.wr_err, i_awaddr + AXI_ADDR_W'(AXI_STRB_W * b));
          if (r != OKAY) resp = r;
        end
        aw_q.push_back('{i_awaddr, int'(i_awlen) + 1, resp});
        if (resp != OKAY) store.wr_err_bursts++;
      end
      if (i_wvalid && o_wready) w_q.push_back('{i_wdata, i_wstrb});
      aw_draw = store.draw_high(MEM_AW);
      w_draw  = store.draw_high(MEM_W);

      while (aw_q.size() > 0 && w_q.size() > 0) begin
        wr_beat_t beat;
        beat = w_q.pop_front();
        if (aw_q[0].resp == OKAY) begin
          for (int b = 0; b < AXI_STRB_W; b++) begin
            if (beat.strb[b])
              store.poke(aw_q[0].addr + AXI_ADDR_W'(AXI_STRB_W * wr_beat + b), beat.data[8*b+:8]);
          end
        end
        wr_beat++;
        if (wr_beat == aw_q[0].beats) begin
          b_q.push_back('{aw_q[0].resp, cycle + longint'(store.b_delay)});
          void'(aw_q.pop_front());
          wr_beat = 0;
        end
      end

      // AWREADY may wait for WVALID or early data, WREADY for AWVALID or an open address
      awready_r <= aw_draw && (!store.ready_after_valid ||
          (i_awvalid && !o_awready && (i_wvalid || w_q.size() > 0)));
      wready_r <= w_draw && (!store.ready_after_valid ||
          (i_wvalid && !o_wready && (i_awvalid || aw_q.size() > 0)));

      if (o_bvalid && i_bready) void'(b_q.pop_front());
      if (!(o_bvalid && !i_bready)) begin
        if (b_q.size() > 0 && !store.b_hold && cycle + 1 >= b_q[0].ready_at && store.draw_high(
                MEM_B
            )) begin
          bvalid_r <= 1'b1;
          o_bid <= store.draw_id();
          o_bresp <= b_q[0].resp;
        end else begin
          bvalid_r <= 1'b0;
        end
      end
    end
  end

  initial cycle = 0;
  // open bursts for the tests
  always @(posedge i_clk) begin
    store.reads_open = rd_q.size();
    store.responses_waiting = b_q.size();
  end

endmodule
