module ht_tb
  import ht_pkg::*;
  import ht_tb_pkg::*;
  import ht_tb_env_pkg::*;
#(
    parameter bit CACHE_EN = ht_pkg::CACHE_EN_DEFAULT,
    parameter bit ADAPTIVE_EN = ht_pkg::ADAPTIVE_EN_DEFAULT
);

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  ht_tb_if tbif (.clk(clk));

  // axi4
  logic [AXI_ID_W-1:0] axi_arid;
  logic [AXI_ADDR_W-1:0] axi_araddr;
  logic [AXI_LEN_W-1:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic [3:0] axi_arcache;
  logic [2:0] axi_arprot;
  logic axi_arvalid;
  logic axi_arready;
  logic [AXI_ID_W-1:0] axi_rid;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_rvalid;
  logic axi_rready;
  logic [AXI_ID_W-1:0] axi_awid;
  logic [AXI_ADDR_W-1:0] axi_awaddr;
  logic [AXI_LEN_W-1:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic [3:0] axi_awcache;
  logic [2:0] axi_awprot;
  logic axi_awvalid;
  logic axi_awready;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [AXI_STRB_W-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_wvalid;
  logic axi_wready;
  logic [AXI_ID_W-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_bvalid;
  logic axi_bready;

  // the netlist of make synth is the default build and takes no parameters
  ht_top #(
`ifndef HT_NETLIST
      .CACHE_EN(CACHE_EN),
      .ADAPTIVE_EN(ADAPTIVE_EN)
`endif
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(tbif.rst_n),
      .i_axil_awaddr(tbif.axil_awaddr),
      .i_axil_awprot(tbif.axil_awprot),
      .i_axil_awvalid(tbif.axil_awvalid),
      .o_axil_awready(tbif.axil_awready),
      .i_axil_wdata(tbif.axil_wdata),
      .i_axil_wstrb(tbif.axil_wstrb),
      .i_axil_wvalid(tbif.axil_wvalid),
      .o_axil_wready(tbif.axil_wready),
      .o_axil_bresp(tbif.axil_bresp),
      .o_axil_bvalid(tbif.axil_bvalid),
      .i_axil_bready(tbif.axil_bready),
      .i_axil_araddr(tbif.axil_araddr),
      .i_axil_arprot(tbif.axil_arprot),
      .i_axil_arvalid(tbif.axil_arvalid),
      .o_axil_arready(tbif.axil_arready),
      .o_axil_rdata(tbif.axil_rdata),
      .o_axil_rresp(tbif.axil_rresp),
      .o_axil_rvalid(tbif.axil_rvalid),
      .i_axil_rready(tbif.axil_rready),
      .o_axi_arid(axi_arid),
      .o_axi_araddr(axi_araddr),
      .o_axi_arlen(axi_arlen),
      .o_axi_arsize(axi_arsize),
      .o_axi_arburst(axi_arburst),
      .o_axi_arcache(axi_arcache),
      .o_axi_arprot(axi_arprot),
      .o_axi_arvalid(axi_arvalid),
      .i_axi_arready(axi_arready),
      .i_axi_rid(axi_rid),
      .i_axi_rdata(axi_rdata),
      .i_axi_rresp(axi_rresp),
      .i_axi_rlast(axi_rlast),
      .i_axi_rvalid(axi_rvalid),
      .o_axi_rready(axi_rready),
      .o_axi_awid(axi_awid),
      .o_axi_awaddr(axi_awaddr),
      .o_axi_awlen(axi_awlen),
      .o_axi_awsize(axi_awsize),
      .o_axi_awburst(axi_awburst),
      .o_axi_awcache(axi_awcache),
      .o_axi_awprot(axi_awprot),
      .o_axi_awvalid(axi_awvalid),
      .i_axi_awready(axi_awready),
      .o_axi_wdata(axi_wdata),
      .o_axi_wstrb(axi_wstrb),
      .o_axi_wlast(axi_wlast),
      .o_axi_wvalid(axi_wvalid),
      .i_axi_wready(axi_wready),
      .i_axi_bid(axi_bid),
      .i_axi_bresp(axi_bresp),
      .i_axi_bvalid(axi_bvalid),
      .o_axi_bready(axi_bready),
      .o_irq(tbif.irq)
  );

  ht_axi_mem u_mem (
      .i_clk(clk),
      .i_rst_n(tbif.rst_n),
      .i_arid(axi_arid),
      .i_araddr(axi_araddr),
      .i_arlen(axi_arlen),
      .i_arvalid(axi_arvalid),
      .o_arready(axi_arready),
      .o_rid(axi_rid),
      .o_rdata(axi_rdata),
      .o_rresp(axi_rresp),
      .o_rlast(axi_rlast),
      .o_rvalid(axi_rvalid),
      .i_rready(axi_rready),
      .i_awid(axi_awid),
      .i_awaddr(axi_awaddr),
      .i_awlen(axi_awlen),
      .i_awvalid(axi_awvalid),
      .o_awready(axi_awready),
      .i_wdata(axi_wdata),
      .i_wstrb(axi_wstrb),
      .i_wlast(axi_wlast),
      .i_wvalid(axi_wvalid),
      .o_wready(axi_wready),
      .o_bid(axi_bid),
      .o_bresp(axi_bresp),
      .o_bvalid(axi_bvalid),
      .i_bready(axi_bready)
  );


  bind ht_top ht_tb_check u_tb_check (.*);

  env_c env;
  string test_name;
  longint watchdog;
  bit finished;

  `include "ht_tb_extra_tests.svh"
  `include "ht_tb_system_tests.svh"
  `include "ht_tb_line_tests.svh"
  `include "ht_tb_port_tests.svh"
  `include "ht_tb_corner_tests.svh"

  always @(posedge clk) begin
    if (env != null)
      env.monitor(axi_arvalid && axi_arready, axi_araddr, axi_arlen, axi_rvalid && axi_rready,
                  axi_rresp, axi_rlast, axi_awvalid && axi_awready, axi_awaddr, axi_awlen,
                  axi_bvalid && axi_bready, axi_bresp);
  end

  // end of test: exactly one result line
  task automatic finish_test(string reason);
    if (finished) return;
    finished = 1'b1;
    if (reason == "" && errors == 0) reason = host_modes_used();
    if (reason == "" && errors > 0) reason = first_error;
    if (reason == "") $display("TEST %s PASS", test_name);
    else $display("TEST %s FAIL: %s", test_name, reason);
    $finish;
  endtask

  // A test run with a ready-ahead share must have taken responses both ways. The strict host of
  // ready_after_valid never raises a ready ahead, so it is left out.
  function automatic string host_modes_used();
    host_c host;
    host = env.host;
    if (host.ahead_pct <= 0 || host.ahead_pct >= 100 || host.ready_after_valid) return "";
    $display("host: %0d writes and %0d reads with the ready ahead, %0d and %0d without",
             host.ahead_writes, host.ahead_reads, host.late_writes, host.late_reads);
    if (host.ahead_writes == 0 || host.late_writes == 0 || host.ahead_reads == 0 ||
        host.late_reads == 0)
      return "the host did not take write and read responses both with and without the ready ahead";
    return "";
  endfunction

  always @(posedge clk) begin
    if (errors > 0 && !finished) finish_test(first_error);
    if (tbif.cycle >= watchdog && !finished)
      finish_test($sformatf("watchdog, test still running after %0d cycles", tbif.cycle));
  end

  initial begin
    string why;
    bit extra;
    int unsigned seed;
    int ahead;
    finished = 1'b0;
    errors = 0;
    notes = 0;
    tbif.rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 3_000_000;
    env = new(tbif);
    env.test_name = test_name;
    env.cache_en = CACHE_EN;
    env.adaptive_en = ADAPTIVE_EN;
    if (!$value$plusargs("VEC=%s", env.vec_path)) env.vec_path = "";
    env.seed = seed;
    env.rng  = seed * 32'h9E37_79B9 + 1;
    env.mem.set_defaults(seed);
    if (!$value$plusargs("HOST_AHEAD=%d", ahead)) ahead = 50;
    env.host.configure(seed, 2, ahead);

    // a single reset cycle from random state in rand_init, eight elsewhere
    repeat (2) @(posedge clk);
    env.apply_reset((test_name == "rand_init") ? 1 : 8);
    @(posedge clk);

    why = "";
    run_system_test(test_name, extra, why);
    if (!extra) run_extra_test(test_name, extra, why);
    if (!extra) run_line_test(test_name, extra, why);
    if (!extra) run_port_test(test_name, extra, why);
    if (!extra) run_corner_test(test_name, extra, why);
    if (!extra) env.run_test(test_name, why);
    finish_test(why);
  end

endmodule
