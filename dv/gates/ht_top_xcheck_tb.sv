`timescale 1ns / 1ps

module ht_top_xcheck_tb;

  `include "ht_gates_ports.vh"

  localparam integer FIELDS = 54;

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

  `HT_TOP_OUTPUTS(wire, o_)

  // outputs of the rtl in the same cycle
  `HT_TOP_OUTPUTS(reg, expect_)

  ht_top u_dut (
      .i_clk(clk),
      .i_rst_n(i_rst_n),
      .i_axil_awaddr(i_axil_awaddr),
      .i_axil_awprot(i_axil_awprot),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_wdata(i_axil_wdata),
      .i_axil_wstrb(i_axil_wstrb),
      .i_axil_wvalid(i_axil_wvalid),
      .o_axil_wready(o_axil_wready),
      .o_axil_bresp(o_axil_bresp),
      .o_axil_bvalid(o_axil_bvalid),
      .i_axil_bready(i_axil_bready),
      .i_axil_araddr(i_axil_araddr),
      .i_axil_arprot(i_axil_arprot),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .o_axil_rdata(o_axil_rdata),
      .o_axil_rresp(o_axil_rresp),
      .o_axil_rvalid(o_axil_rvalid),
      .i_axil_rready(i_axil_rready),
      .o_axi_arid(o_axi_arid),
      .o_axi_araddr(o_axi_araddr),
      .o_axi_arlen(o_axi_arlen),
      .o_axi_arsize(o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .o_axi_arcache(o_axi_arcache),
      .o_axi_arprot(o_axi_arprot),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .i_axi_rid(i_axi_rid),
      .i_axi_rdata(i_axi_rdata),
      .i_axi_rresp(i_axi_rresp),
      .i_axi_rlast(i_axi_rlast),
      .i_axi_rvalid(i_axi_rvalid),
      .o_axi_rready(o_axi_rready),
      .o_axi_awid(o_axi_awid),
      .o_axi_awaddr(o_axi_awaddr),
      .o_axi_awlen(o_axi_awlen),
      .o_axi_awsize(o_axi_awsize),
      .o_axi_awburst(o_axi_awburst),
      .o_axi_awcache(o_axi_awcache),
      .o_axi_awprot(o_axi_awprot),
      .o_axi_awvalid(o_axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_wdata(o_axi_wdata),
      .o_axi_wstrb(o_axi_wstrb),
      .o_axi_wlast(o_axi_wlast),
      .o_axi_wvalid(o_axi_wvalid),
      .i_axi_wready(i_axi_wready),
      .i_axi_bid(i_axi_bid),
      .i_axi_bresp(i_axi_bresp),
      .i_axi_bvalid(i_axi_bvalid),
      .o_axi_bready(o_axi_bready),
      .o_irq(o_irq)
  );

  integer file;
  integer fields;
  integer cycle;
  integer errors;
  integer unknown;
  integer unknown_enables;
  integer reset_cycles;
  integer released;
  integer sampled_reset;
  integer checking;
  integer records;
  reg [8*256-1:0] path;

  task automatic report(input [8*32-1:0] name, input [127:0] value, input [127:0] expected);
    begin
      if (^value === 1'bx) begin
        unknown = unknown + 1;
        if (errors + unknown <= 20) $display("cycle %0d: %0s is unknown, %0h", cycle, name, value);
      end else begin
        errors = errors + 1;
        if (errors + unknown <= 20)
          $display("cycle %0d: %0s differs, netlist %0h, rtl %0h", cycle, name, value, expected);
      end
    end
  endtask

  // known from the first sampled reset, low while reset is held, as the rtl after it
  task automatic check_control(input [8*32-1:0] name, input value, input expected);
    begin
      if (value !== 1'b0 && value !== 1'b1) report(name, value, expected);
      else if (sampled_reset && !i_rst_n && value !== 1'b0)
        report({name, " in reset"}, value, 1'b0);
      else if (released && value !== expected) report(name, value, expected);
    end
  endtask

  // known and as the rtl while qualified
  task automatic check_data(input [8*32-1:0] name, input qualified, input [127:0] value,
                            input [127:0] expected);
    begin
      if (qualified && value !== expected) report(name, value, expected);
    end
  endtask

  task automatic check;
    begin
      check_control("o_axil_awready", o_axil_awready, expect_axil_awready);
      check_control("o_axil_wready", o_axil_wready, expect_axil_wready);
      check_control("o_axil_bvalid", o_axil_bvalid, expect_axil_bvalid);
      check_control("o_axil_arready", o_axil_arready, expect_axil_arready);
      check_control("o_axil_rvalid", o_axil_rvalid, expect_axil_rvalid);
      check_control("o_irq", o_irq, expect_irq);
      check_control("o_axi_arvalid", o_axi_arvalid, expect_axi_arvalid);
      check_control("o_axi_rready", o_axi_rready, expect_axi_rready);
      check_control("o_axi_awvalid", o_axi_awvalid, expect_axi_awvalid);
      check_control("o_axi_wvalid", o_axi_wvalid, expect_axi_wvalid);
      check_control("o_axi_bready", o_axi_bready, expect_axi_bready);

      if (released) begin
        check_data("o_axil_bresp", expect_axil_bvalid, o_axil_bresp, expect_axil_bresp);
        check_data("o_axil_rdata", expect_axil_rvalid, o_axil_rdata, expect_axil_rdata);
        check_data("o_axil_rresp", expect_axil_rvalid, o_axil_rresp, expect_axil_rresp);
        check_data("o_axi_arid", expect_axi_arvalid, o_axi_arid, expect_axi_arid);
        check_data("o_axi_araddr", expect_axi_arvalid, o_axi_araddr, expect_axi_araddr);
        check_data("o_axi_arlen", expect_axi_arvalid, o_axi_arlen, expect_axi_arlen);
        check_data("o_axi_arsize", expect_axi_arvalid, o_axi_arsize, expect_axi_arsize);
        check_data("o_axi_arburst", expect_axi_arvalid, o_axi_arburst, expect_axi_arburst);
        check_data("o_axi_arcache", expect_axi_arvalid, o_axi_arcache, expect_axi_arcache);
        check_data("o_axi_arprot", expect_axi_arvalid, o_axi_arprot, expect_axi_arprot);
        check_data("o_axi_awid", expect_axi_awvalid, o_axi_awid, expect_axi_awid);
        check_data("o_axi_awaddr", expect_axi_awvalid, o_axi_awaddr, expect_axi_awaddr);
        check_data("o_axi_awlen", expect_axi_awvalid, o_axi_awlen, expect_axi_awlen);
        check_data("o_axi_awsize", expect_axi_awvalid, o_axi_awsize, expect_axi_awsize);
        check_data("o_axi_awburst", expect_axi_awvalid, o_axi_awburst, expect_axi_awburst);
        check_data("o_axi_awcache", expect_axi_awvalid, o_axi_awcache, expect_axi_awcache);
        check_data("o_axi_awprot", expect_axi_awvalid, o_axi_awprot, expect_axi_awprot);
        check_data("o_axi_wdata", expect_axi_wvalid, o_axi_wdata, expect_axi_wdata);
        check_data("o_axi_wstrb", expect_axi_wvalid, o_axi_wstrb, expect_axi_wstrb);
        check_data("o_axi_wlast", expect_axi_wvalid, o_axi_wlast, expect_axi_wlast);
      end
    end
  endtask

  // no flop or memory word is set, so every state starts unknown
  initial begin
    clk = 1'b0;
    cycle = 0;
    errors = 0;
    unknown = 0;
    unknown_enables = 0;
    reset_cycles = 0;
    released = 0;
    sampled_reset = 0;
    checking = 0;
    records = 0;
    if (!$value$plusargs("TRACE=%s", path)) begin
      $display("XCHECK FAIL no +TRACE file");
      $finish;
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("XCHECK FAIL cannot open %0s", path);
      $finish;
    end

    while (!$feof(
        file
    )) begin
      @(negedge clk);
      fields = $fscanf(
          file,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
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
          expect_axi_bready
      );
      if (fields != FIELDS) begin
        if (!$feof(file) || fields > 0) begin
          $display("XCHECK FAIL trace line %0d has %0d fields", cycle + 1, fields);
          $finish;
        end
      end else begin
        if (i_rst_n && reset_cycles > 0) released = 1;
        checking = reset_cycles > 0;
        #0.6;
        if (checking) check;
        if (released && expect_axi_wvalid && i_axi_wready) records = records + 1;

        @(posedge clk);
        #0.1;
        cycle = cycle + 1;
        sampled_reset = !i_rst_n;
        if (!i_rst_n) reset_cycles = reset_cycles + 1;
      end
    end

    if (reset_cycles == 0) $display("XCHECK FAIL no reset in %0d cycles", cycle);
    else if (records == 0) $display("XCHECK FAIL no record written in %0d cycles", cycle);
    else if (errors || unknown || unknown_enables)
      $display(
          "XCHECK FAIL %0d cycles, %0d unknown outputs, %0d mismatches, %0d unknown clock enables",
          cycle,
          unknown,
          errors,
          unknown_enables
      );
    else
      $display(
          "XCHECK PASS %0d cycles from X, %0d in reset, %0d record beats, control outputs and clock enables known, checked outputs equal to the rtl",
          cycle,
          reset_cycles,
          records
      );
    $finish;
  end

endmodule
