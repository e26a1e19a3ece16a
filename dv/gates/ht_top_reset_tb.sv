`timescale 1ns / 1ps

module ht_top_reset_tb;

  localparam integer RESET_CYCLES = 8;
  localparam integer RUN_CYCLES = 64;
  localparam [31:0] ID_VALUE = 32'h4854_0100;

  `include "ht_gates_ports.vh"

  reg i_rst_n;
  reg [11:0] i_axil_awaddr;
  reg i_axil_awvalid;
  reg [31:0] i_axil_wdata;
  reg [3:0] i_axil_wstrb;
  reg i_axil_wvalid;
  reg i_axil_bready;
  reg [11:0] i_axil_araddr;
  reg i_axil_arvalid;
  reg i_axil_rready;
  reg i_axi_arready;
  reg i_axi_rvalid;
  reg i_axi_awready;
  reg i_axi_wready;
  reg i_axi_bvalid;

  `HT_TOP_OUTPUTS(wire, o_)

  ht_top u_dut (
      .i_clk(clk),
      .i_rst_n(i_rst_n),
      .i_axil_awaddr(i_axil_awaddr),
      .i_axil_awprot(3'd0),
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
      .i_axil_arprot(3'd0),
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
      .i_axi_rid(4'd0),
      .i_axi_rdata(128'd0),
      .i_axi_rresp(2'd0),
      .i_axi_rlast(1'b0),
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
      .i_axi_bid(4'd0),
      .i_axi_bresp(2'd0),
      .i_axi_bvalid(i_axi_bvalid),
      .o_axi_bready(o_axi_bready),
      .o_irq(o_irq)
  );

  wire [10:0] control = {
    o_axil_awready,
    o_axil_wready,
    o_axil_bvalid,
    o_axil_arready,
    o_axil_rvalid,
    o_irq,
    o_axi_arvalid,
    o_axi_rready,
    o_axi_awvalid,
    o_axi_wvalid,
    o_axi_bready
  };

  integer cycle;
  integer errors;
  integer reads;
  reg accepted;

  task automatic fail(input [8*64-1:0] what);
    begin
      errors = errors + 1;
      if (errors <= 20) $display("cycle %0d: %0s, control outputs %b", cycle, what, control);
    end
  endtask

  // every state starts unknown; only the inputs are driven
  initial begin
    clk = 1'b0;
    cycle = 0;
    errors = 0;
    reads = 0;
    i_rst_n = 1'b0;
    i_axil_awaddr = 12'd0;
    i_axil_awvalid = 1'b0;
    i_axil_wdata = 32'd0;
    i_axil_wstrb = 4'd0;
    i_axil_wvalid = 1'b0;
    i_axil_bready = 1'b1;
    i_axil_araddr = 12'd0;
    i_axil_arvalid = 1'b0;
    i_axil_rready = 1'b1;
    i_axi_arready = 1'b1;
    i_axi_rvalid = 1'b0;
    i_axi_awready = 1'b1;
    i_axi_wready = 1'b1;
    i_axi_bvalid = 1'b0;

    // in reset every valid, ready and the interrupt are low from the first clock edge
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      #0.4;
      cycle = cycle + 1;
      if (^control === 1'bx) fail("control output unknown in reset");
      else if (control !== 11'd0) fail("control output high in reset");
    end

    // the ID register is read from the first cycle after reset
    @(negedge clk);
    i_rst_n = 1'b1;
    i_axil_araddr = 12'h000;
    i_axil_arvalid = 1'b1;
    repeat (RUN_CYCLES) begin
      #0.4;
      if (^control === 1'bx) fail("control output unknown after reset");
      if (o_axil_rvalid === 1'b1) begin
        reads = reads + 1;
        if (o_axil_rdata !== ID_VALUE || o_axil_rresp !== 2'd0)
          fail("ID read differs from 0x48540100 OKAY");
      end
      accepted = i_axil_arvalid && o_axil_arready === 1'b1;
      @(posedge clk);
      #0.1;
      if (accepted) i_axil_arvalid = 1'b0;
      cycle = cycle + 1;
    end

    if (reads != 1) fail("no single ID read response");
    if (errors) $display("RESET FAIL %0d errors in %0d cycles", errors, cycle);
    else
      $display(
          "RESET PASS control outputs known from X, %0d cycles in reset, %0d after, ID read",
          RESET_CYCLES,
          RUN_CYCLES
      );
    $finish;
  end

endmodule
