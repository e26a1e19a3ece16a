`timescale 1ns / 1ps

module ht_gates_tb;

  reg clk;
  reg i_rst_n;
  reg [11:0] i_axil_awaddr;
  reg [2:0] i_axil_awprot;
  reg i_axil_awvalid;
  reg [31:0] i_axil_wdata;
  reg [3:0] i_axil_wstrb;
  reg i_axil_wvalid;
  reg i_axil_bready;
  reg [11:0] i_axil_araddr;
  reg [2:0] i_axil_arprot;
  reg i_axil_arvalid;
  reg i_axil_rready;
  reg i_axi_arready;
  reg [3:0] i_axi_rid;
  reg [127:0] i_axi_rdata;
  reg [1:0] i_axi_rresp;
  reg i_axi_rlast;
  reg i_axi_rvalid;
  reg i_axi_awready;
  reg i_axi_wready;
  reg [3:0] i_axi_bid;
  reg [1:0] i_axi_bresp;
  reg i_axi_bvalid;
  reg i_job_req;
  reg i_fetch_valid;
  reg [39:0] i_fetch_base;
  reg [7:0] i_fetch_cce;
  reg [4:0] i_fetch_count;
  reg i_chunk_ready;
  reg i_rec_valid;
  reg [127:0] i_rec;
  reg i_rec_last;
  reg [127:0] i_rec_stats;

  wire o_axil_awready;
  wire o_axil_wready;
  wire [1:0] o_axil_bresp;
  wire o_axil_bvalid;
  wire o_axil_arready;
  wire [31:0] o_axil_rdata;
  wire [1:0] o_axil_rresp;
  wire o_axil_rvalid;
  wire o_irq;
  wire [3:0] o_axi_arid;
  wire [39:0] o_axi_araddr;
  wire [7:0] o_axi_arlen;
  wire [2:0] o_axi_arsize;
  wire [1:0] o_axi_arburst;
  wire [3:0] o_axi_arcache;
  wire [2:0] o_axi_arprot;
  wire o_axi_arvalid;
  wire o_axi_rready;
  wire [3:0] o_axi_awid;
  wire [39:0] o_axi_awaddr;
  wire [7:0] o_axi_awlen;
  wire [2:0] o_axi_awsize;
  wire [1:0] o_axi_awburst;
  wire [3:0] o_axi_awcache;
  wire [2:0] o_axi_awprot;
  wire o_axi_awvalid;
  wire [127:0] o_axi_wdata;
  wire [15:0] o_axi_wstrb;
  wire o_axi_wlast;
  wire o_axi_wvalid;
  wire o_axi_bready;
  wire o_cand_valid;
  wire [5:0] o_cand_idx;
  wire [31:0] o_cand_word;
  wire o_job_start;
  wire [433:0] o_job_hdr;
  wire o_fetch_ready;
  wire o_chunk_valid;
  wire [95:0] o_chunk_data;
  wire [7:0] o_chunk_cce;
  wire [2:0] o_chunk_idx;
  wire o_chunk_error;
  wire o_rec_ready;

  // outputs of the rtl in the same cycle
  reg expect_axil_awready;
  reg expect_axil_wready;
  reg [1:0] expect_axil_bresp;
  reg expect_axil_bvalid;
  reg expect_axil_arready;
  reg [31:0] expect_axil_rdata;
  reg [1:0] expect_axil_rresp;
  reg expect_axil_rvalid;
  reg expect_irq;
  reg [3:0] expect_axi_arid;
  reg [39:0] expect_axi_araddr;
  reg [7:0] expect_axi_arlen;
  reg [2:0] expect_axi_arsize;
  reg [1:0] expect_axi_arburst;
  reg [3:0] expect_axi_arcache;
  reg [2:0] expect_axi_arprot;
  reg expect_axi_arvalid;
  reg expect_axi_rready;
  reg [3:0] expect_axi_awid;
  reg [39:0] expect_axi_awaddr;
  reg [7:0] expect_axi_awlen;
  reg [2:0] expect_axi_awsize;
  reg [1:0] expect_axi_awburst;
  reg [3:0] expect_axi_awcache;
  reg [2:0] expect_axi_awprot;
  reg expect_axi_awvalid;
  reg [127:0] expect_axi_wdata;
  reg [15:0] expect_axi_wstrb;
  reg expect_axi_wlast;
  reg expect_axi_wvalid;
  reg expect_axi_bready;
  reg expect_cand_valid;
  reg [5:0] expect_cand_idx;
  reg [31:0] expect_cand_word;
  reg expect_job_start;
  reg [433:0] expect_job_hdr;
  reg expect_fetch_ready;
  reg expect_chunk_valid;
  reg [95:0] expect_chunk_data;
  reg [7:0] expect_chunk_cce;
  reg [2:0] expect_chunk_idx;
  reg expect_chunk_error;
  reg expect_rec_ready;

  ht_bus u_dut (
      .i_clk(clk),
      .i_rst_n(i_rst_n),
      .i_axil_awaddr(i_axil_awaddr),
      .i_axil_awprot(i_axil_awprot),
      .i_axil_awvalid(i_axil_awvalid),
      .i_axil_wdata(i_axil_wdata),
      .i_axil_wstrb(i_axil_wstrb),
      .i_axil_wvalid(i_axil_wvalid),
      .i_axil_bready(i_axil_bready),
      .i_axil_araddr(i_axil_araddr),
      .i_axil_arprot(i_axil_arprot),
      .i_axil_arvalid(i_axil_arvalid),
      .i_axil_rready(i_axil_rready),
      .i_axi_arready(i_axi_arready),
      .i_axi_rid(i_axi_rid),
      .i_axi_rdata(i_axi_rdata),
      .i_axi_rresp(i_axi_rresp),
      .i_axi_rlast(i_axi_rlast),
      .i_axi_rvalid(i_axi_rvalid),
      .i_axi_awready(i_axi_awready),
      .i_axi_wready(i_axi_wready),
      .i_axi_bid(i_axi_bid),
      .i_axi_bresp(i_axi_bresp),
      .i_axi_bvalid(i_axi_bvalid),
      .i_job_req(i_job_req),
      .i_fetch_valid(i_fetch_valid),
      .i_fetch_base(i_fetch_base),
      .i_fetch_cce(i_fetch_cce),
      .i_fetch_count(i_fetch_count),
      .i_chunk_ready(i_chunk_ready),
      .i_rec_valid(i_rec_valid),
      .i_rec(i_rec),
      .i_rec_last(i_rec_last),
      .i_rec_stats(i_rec_stats),
      .o_axil_awready(o_axil_awready),
      .o_axil_wready(o_axil_wready),
      .o_axil_bresp(o_axil_bresp),
      .o_axil_bvalid(o_axil_bvalid),
      .o_axil_arready(o_axil_arready),
      .o_axil_rdata(o_axil_rdata),
      .o_axil_rresp(o_axil_rresp),
      .o_axil_rvalid(o_axil_rvalid),
      .o_irq(o_irq),
      .o_axi_arid(o_axi_arid),
      .o_axi_araddr(o_axi_araddr),
      .o_axi_arlen(o_axi_arlen),
      .o_axi_arsize(o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .o_axi_arcache(o_axi_arcache),
      .o_axi_arprot(o_axi_arprot),
      .o_axi_arvalid(o_axi_arvalid),
      .o_axi_rready(o_axi_rready),
      .o_axi_awid(o_axi_awid),
      .o_axi_awaddr(o_axi_awaddr),
      .o_axi_awlen(o_axi_awlen),
      .o_axi_awsize(o_axi_awsize),
      .o_axi_awburst(o_axi_awburst),
      .o_axi_awcache(o_axi_awcache),
      .o_axi_awprot(o_axi_awprot),
      .o_axi_awvalid(o_axi_awvalid),
      .o_axi_wdata(o_axi_wdata),
      .o_axi_wstrb(o_axi_wstrb),
      .o_axi_wlast(o_axi_wlast),
      .o_axi_wvalid(o_axi_wvalid),
      .o_axi_bready(o_axi_bready),
      .o_cand_valid(o_cand_valid),
      .o_cand_idx(o_cand_idx),
      .o_cand_word(o_cand_word),
      .o_job_start(o_job_start),
      .o_job_hdr(o_job_hdr),
      .o_fetch_ready(o_fetch_ready),
      .o_chunk_valid(o_chunk_valid),
      .o_chunk_data(o_chunk_data),
      .o_chunk_cce(o_chunk_cce),
      .o_chunk_idx(o_chunk_idx),
      .o_chunk_error(o_chunk_error),
      .o_rec_ready(o_rec_ready)
  );

  integer file;
  integer fields;
  integer cycle;
  integer errors;
  integer unknown;
  integer reset_cycles;
  integer released;
  integer sampled_reset;
  integer hdr_loaded;
  integer control_only;
  reg [8*256-1:0] path;

  // 1,739 ps period as in the constraints, so that the dumped activity has the right rate
  always begin
    #0.870 clk = 1'b1;
    #0.869 clk = 1'b0;
  end

  task automatic mismatch(input [8*24-1:0] name);
    begin
      errors = errors + 1;
      if (errors <= 20) $display("cycle %0d: %0s differs from the rtl", cycle, name);
    end
  endtask

  task automatic is_unknown(input [8*24-1:0] name);
    begin
      unknown = unknown + 1;
      if (unknown <= 20) $display("cycle %0d: %0s is unknown", cycle, name);
    end
  endtask

  // control outputs low once reset is sampled and known ever after, data outputs as the rtl
  // while qualified
  task automatic check;
    begin
      if (reset_cycles > 0) begin
        if (^o_axil_awready === 1'bx) is_unknown("o_axil_awready");
        else if (!i_rst_n && sampled_reset && o_axil_awready !== 1'b0)
          mismatch("o_axil_awready in reset");
        else if (released && o_axil_awready !== expect_axil_awready) mismatch("o_axil_awready");
        if (^o_axil_wready === 1'bx) is_unknown("o_axil_wready");
        else if (!i_rst_n && sampled_reset && o_axil_wready !== 1'b0)
          mismatch("o_axil_wready in reset");
        else if (released && o_axil_wready !== expect_axil_wready) mismatch("o_axil_wready");
        if (^o_axil_bvalid === 1'bx) is_unknown("o_axil_bvalid");
        else if (!i_rst_n && sampled_reset && o_axil_bvalid !== 1'b0)
          mismatch("o_axil_bvalid in reset");
        else if (released && o_axil_bvalid !== expect_axil_bvalid) mismatch("o_axil_bvalid");
        if (^o_axil_arready === 1'bx) is_unknown("o_axil_arready");
        else if (!i_rst_n && sampled_reset && o_axil_arready !== 1'b0)
          mismatch("o_axil_arready in reset");
        else if (released && o_axil_arready !== expect_axil_arready) mismatch("o_axil_arready");
        if (^o_axil_rvalid === 1'bx) is_unknown("o_axil_rvalid");
        else if (!i_rst_n && sampled_reset && o_axil_rvalid !== 1'b0)
          mismatch("o_axil_rvalid in reset");
        else if (released && o_axil_rvalid !== expect_axil_rvalid) mismatch("o_axil_rvalid");
        if (^o_irq === 1'bx) is_unknown("o_irq");
        else if (!i_rst_n && sampled_reset && o_irq !== 1'b0) mismatch("o_irq in reset");
        else if (released && o_irq !== expect_irq) mismatch("o_irq");
        if (^o_axi_arvalid === 1'bx) is_unknown("o_axi_arvalid");
        else if (!i_rst_n && sampled_reset && o_axi_arvalid !== 1'b0)
          mismatch("o_axi_arvalid in reset");
        else if (released && o_axi_arvalid !== expect_axi_arvalid) mismatch("o_axi_arvalid");
        if (^o_axi_rready === 1'bx) is_unknown("o_axi_rready");
        else if (!i_rst_n && sampled_reset && o_axi_rready !== 1'b0)
          mismatch("o_axi_rready in reset");
        else if (released && o_axi_rready !== expect_axi_rready) mismatch("o_axi_rready");
        if (^o_axi_awvalid === 1'bx) is_unknown("o_axi_awvalid");
        else if (!i_rst_n && sampled_reset && o_axi_awvalid !== 1'b0)
          mismatch("o_axi_awvalid in reset");
        else if (released && o_axi_awvalid !== expect_axi_awvalid) mismatch("o_axi_awvalid");
        if (^o_axi_wvalid === 1'bx) is_unknown("o_axi_wvalid");
        else if (!i_rst_n && sampled_reset && o_axi_wvalid !== 1'b0)
          mismatch("o_axi_wvalid in reset");
        else if (released && o_axi_wvalid !== expect_axi_wvalid) mismatch("o_axi_wvalid");
        if (^o_axi_bready === 1'bx) is_unknown("o_axi_bready");
        else if (!i_rst_n && sampled_reset && o_axi_bready !== 1'b0)
          mismatch("o_axi_bready in reset");
        else if (released && o_axi_bready !== expect_axi_bready) mismatch("o_axi_bready");
        if (^o_cand_valid === 1'bx) is_unknown("o_cand_valid");
        else if (!i_rst_n && sampled_reset && o_cand_valid !== 1'b0)
          mismatch("o_cand_valid in reset");
        else if (released && o_cand_valid !== expect_cand_valid) mismatch("o_cand_valid");
        if (^o_job_start === 1'bx) is_unknown("o_job_start");
        else if (!i_rst_n && sampled_reset && o_job_start !== 1'b0)
          mismatch("o_job_start in reset");
        else if (released && o_job_start !== expect_job_start) mismatch("o_job_start");
        if (^o_fetch_ready === 1'bx) is_unknown("o_fetch_ready");
        else if (!i_rst_n && sampled_reset && o_fetch_ready !== 1'b0)
          mismatch("o_fetch_ready in reset");
        else if (released && o_fetch_ready !== expect_fetch_ready) mismatch("o_fetch_ready");
        if (^o_chunk_valid === 1'bx) is_unknown("o_chunk_valid");
        else if (!i_rst_n && sampled_reset && o_chunk_valid !== 1'b0)
          mismatch("o_chunk_valid in reset");
        else if (released && o_chunk_valid !== expect_chunk_valid) mismatch("o_chunk_valid");
        if (^o_rec_ready === 1'bx) is_unknown("o_rec_ready");
        else if (!i_rst_n && sampled_reset && o_rec_ready !== 1'b0)
          mismatch("o_rec_ready in reset");
        else if (released && o_rec_ready !== expect_rec_ready) mismatch("o_rec_ready");
      end

      if (released && !control_only) begin
        if (expect_axil_bvalid && o_axil_bresp !== expect_axil_bresp) begin
          mismatch("o_axil_bresp");
          if (errors <= 20) $display("  netlist %h, rtl %h", o_axil_bresp, expect_axil_bresp);
        end
        if (expect_axil_rvalid && o_axil_rdata !== expect_axil_rdata) begin
          mismatch("o_axil_rdata");
          if (errors <= 20) $display("  netlist %h, rtl %h", o_axil_rdata, expect_axil_rdata);
        end
        if (expect_axil_rvalid && o_axil_rresp !== expect_axil_rresp) begin
          mismatch("o_axil_rresp");
          if (errors <= 20) $display("  netlist %h, rtl %h", o_axil_rresp, expect_axil_rresp);
        end
        if (expect_axi_arvalid && o_axi_arid !== expect_axi_arid) begin
          mismatch("o_axi_arid");
          if (errors <= 20) $display("  netlist %h, rtl %h", o_axi_arid, expect_axi_arid);
        end
        if (expect_axi_arvalid && o_axi_araddr !== expect_axi_araddr) begin
          mismatch("o_axi_araddr");
          if (errors <= 20) $display("  netlist %h, rtl %h", o_axi_araddr, expect_axi_araddr);
        end
        if (expect_axi_arvalid && o_axi_arlen !== expect_axi_arlen) begin
          mismatch("o_axi_arlen");
          if (errors <= 20) $display("  netlist %h, rtl %h", o_axi_arlen, expect_axi_arlen);
        end
        if (expect_axi_arvalid && o_axi_arsize !== expect_axi_arsize) begin
          mismatch("o_axi_arsize");
          if (errors <= 20) $display("  netlist %h, rtl %h", o_axi_arsize, expect_axi_arsize);
        end
        if (expect_axi_arvalid && o_axi_arburst !== expect_axi_arburst) begin
          mismatch("o_axi_arburst");
          if (errors <= 20) $display("  netlist %h, rtl %h", o_axi_arburst, expect_axi_arburst);
        end
        if (expect_axi_arvalid && o_axi_arcache !== expect_axi_arcache) begin
          mismatch("o_axi_arcache");
          if (errors <= 20) $display("  netlist %h, rtl %h", o_axi_arcache, expect_axi_arcache);
        end
        if (expect_axi_arvalid && o_axi_arprot !== expect_axi_arprot) begin
          mismatch("o_axi_arprot");
          if (errors <= 20) $display("  netlist %h, rtl %h", o_axi_arprot, expect_axi_arprot);
        end
        if (expect_axi_awvalid && o_axi_awid !== expect_axi_awid) begin
          mismatch("o_axi_awid");
          if (errors <= 20) $display("  netlist %h, rtl %h", o_axi_awid, expect_axi_awid);
        end
        if (expect_axi_awvalid && o_axi_awaddr !== expect_axi_awaddr) begin
          mismatch("o_axi_awaddr");
          if (errors <= 20) $display("  netlist %h, rtl %h", o_axi_awaddr, expect_axi_awaddr);
        end
        if (expect_axi_awvalid && o_axi_awlen !== expect_axi_awlen) begin
          mismatch("o_axi_awlen");
          if (errors <= 20) $display("  netlist %h, rtl %h", o_axi_awlen, expect_axi_awlen);
        end
        if (expect_axi_awvalid && o_axi_awsize !== expect_axi_awsize) begin
          mismatch("o_axi_awsize");
          if (errors <= 20) $display("  netlist %h, rtl %h", o_axi_awsize, expect_axi_awsize);
        end
        if (expect_axi_awvalid && o_axi_awburst !== expect_axi_awburst) begin
          mismatch("o_axi_awburst");
          if (errors <= 20) $display("  netlist %h, rtl %h", o_axi_awburst, expect_axi_awburst);
        end
        if (expect_axi_awvalid && o_axi_awcache !== expect_axi_awcache) begin
          mismatch("o_axi_awcache");
          if (errors <= 20) $display("  netlist %h, rtl %h", o_axi_awcache, expect_axi_awcache);
        end
        if (expect_axi_awvalid && o_axi_awprot !== expect_axi_awprot) begin
          mismatch("o_axi_awprot");
          if (errors <= 20) $display("  netlist %h, rtl %h", o_axi_awprot, expect_axi_awprot);
        end
        if (expect_axi_wvalid && o_axi_wdata !== expect_axi_wdata) begin
          mismatch("o_axi_wdata");
          if (errors <= 20) $display("  netlist %h, rtl %h", o_axi_wdata, expect_axi_wdata);
        end
        if (expect_axi_wvalid && o_axi_wstrb !== expect_axi_wstrb) begin
          mismatch("o_axi_wstrb");
          if (errors <= 20) $display("  netlist %h, rtl %h", o_axi_wstrb, expect_axi_wstrb);
        end
        if (expect_axi_wvalid && o_axi_wlast !== expect_axi_wlast) begin
          mismatch("o_axi_wlast");
          if (errors <= 20) $display("  netlist %h, rtl %h", o_axi_wlast, expect_axi_wlast);
        end
        if (expect_cand_valid && o_cand_idx !== expect_cand_idx) begin
          mismatch("o_cand_idx");
          if (errors <= 20) $display("  netlist %h, rtl %h", o_cand_idx, expect_cand_idx);
        end
        if (expect_cand_valid && o_cand_word !== expect_cand_word) begin
          mismatch("o_cand_word");
          if (errors <= 20) $display("  netlist %h, rtl %h", o_cand_word, expect_cand_word);
        end
        if (hdr_loaded && o_job_hdr !== expect_job_hdr) begin
          mismatch("o_job_hdr");
          if (errors <= 20) $display("  netlist %h, rtl %h", o_job_hdr, expect_job_hdr);
        end
        if (expect_chunk_valid && o_chunk_data !== expect_chunk_data) begin
          mismatch("o_chunk_data");
          if (errors <= 20) $display("  netlist %h, rtl %h", o_chunk_data, expect_chunk_data);
        end
        if (expect_chunk_valid && o_chunk_cce !== expect_chunk_cce) begin
          mismatch("o_chunk_cce");
          if (errors <= 20) $display("  netlist %h, rtl %h", o_chunk_cce, expect_chunk_cce);
        end
        if (expect_chunk_valid && o_chunk_idx !== expect_chunk_idx) begin
          mismatch("o_chunk_idx");
          if (errors <= 20) $display("  netlist %h, rtl %h", o_chunk_idx, expect_chunk_idx);
        end
        if (expect_chunk_valid && o_chunk_error !== expect_chunk_error) begin
          mismatch("o_chunk_error");
          if (errors <= 20) $display("  netlist %h, rtl %h", o_chunk_error, expect_chunk_error);
        end
      end
    end
  endtask

  initial begin
    clk = 1'b0;
    cycle = 0;
    errors = 0;
    unknown = 0;
    reset_cycles = 0;
    released = 0;
    sampled_reset = 0;
    hdr_loaded = 0;
    control_only = $test$plusargs("CONTROL_ONLY");
    if (!$value$plusargs("TRACE=%s", path)) $fatal(1, "no +TRACE file");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %0s", path);
    if ($value$plusargs("VCD=%s", path)) begin
      $dumpfile(path);
      $dumpvars(0, u_dut);
    end

    while (!$feof(
        file
    )) begin
      @(negedge clk);
      fields = $fscanf(
          file,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          i_rst_n,
          i_axil_awaddr,
          i_axil_awprot,
          i_axil_awvalid,
          i_axil_wdata,
          i_axil_wstrb,
          i_axil_wvalid,
          i_axil_bready,
          i_axil_araddr,
          i_axil_arprot,
          i_axil_arvalid,
          i_axil_rready,
          i_axi_arready,
          i_axi_rid,
          i_axi_rdata,
          i_axi_rresp,
          i_axi_rlast,
          i_axi_rvalid,
          i_axi_awready,
          i_axi_wready,
          i_axi_bid,
          i_axi_bresp,
          i_axi_bvalid,
          i_job_req,
          i_fetch_valid,
          i_fetch_base,
          i_fetch_cce,
          i_fetch_count,
          i_chunk_ready,
          i_rec_valid,
          i_rec,
          i_rec_last,
          i_rec_stats,
          expect_axil_awready,
          expect_axil_wready,
          expect_axil_bresp,
          expect_axil_bvalid,
          expect_axil_arready,
          expect_axil_rdata,
          expect_axil_rresp,
          expect_axil_rvalid,
          expect_irq,
          expect_axi_arid,
          expect_axi_araddr,
          expect_axi_arlen,
          expect_axi_arsize,
          expect_axi_arburst,
          expect_axi_arcache,
          expect_axi_arprot,
          expect_axi_arvalid,
          expect_axi_rready,
          expect_axi_awid,
          expect_axi_awaddr,
          expect_axi_awlen,
          expect_axi_awsize,
          expect_axi_awburst,
          expect_axi_awcache,
          expect_axi_awprot,
          expect_axi_awvalid,
          expect_axi_wdata,
          expect_axi_wstrb,
          expect_axi_wlast,
          expect_axi_wvalid,
          expect_axi_bready,
          expect_cand_valid,
          expect_cand_idx,
          expect_cand_word,
          expect_job_start,
          expect_job_hdr,
          expect_fetch_ready,
          expect_chunk_valid,
          expect_chunk_data,
          expect_chunk_cce,
          expect_chunk_idx,
          expect_chunk_error,
          expect_rec_ready
      );
      if (fields != 76) begin
        if (!$feof(file) || fields > 0) $fatal(1, "trace line %0d has %0d fields", cycle, fields);
      end else begin
        if (i_rst_n && reset_cycles > 0) released = 1;
        if (released && expect_job_start) hdr_loaded = 1;
        #0.6;
        check;

        @(posedge clk);
        #0.1;
        cycle = cycle + 1;
        sampled_reset = !i_rst_n;
        if (!i_rst_n) reset_cycles = reset_cycles + 1;
      end
    end

    if (reset_cycles == 0) $display("GATES FAIL no reset in %0d cycles", cycle);
    else if (errors || unknown)
      $display(
          "GATES FAIL %0d cycles, %0d mismatches, %0d unknown control outputs",
          cycle,
          errors,
          unknown
      );
    else if (control_only)
      $display("GATES PASS control outputs, %0d cycles, %0d in reset", cycle, reset_cycles);
    else $display("GATES PASS every output, %0d cycles, %0d in reset", cycle, reset_cycles);
    $finish;
  end

`ifdef FLOP_INIT
  `include "flop_init.vh"
`endif

endmodule
