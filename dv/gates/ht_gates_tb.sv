`timescale 1ns / 1ps

// outputs of ht_bus toward the decoding units
`define HT_BUS_UNIT_OUTPUTS(KIND, PREFIX) \
  KIND PREFIX``cand_valid; \
  KIND [5:0] PREFIX``cand_idx; \
  KIND [31:0] PREFIX``cand_word; \
  KIND PREFIX``job_start; \
  KIND [433:0] PREFIX``job_hdr; \
  KIND PREFIX``fetch_ready; \
  KIND PREFIX``chunk_valid; \
  KIND [95:0] PREFIX``chunk_data; \
  KIND [7:0] PREFIX``chunk_cce; \
  KIND [2:0] PREFIX``chunk_idx; \
  KIND PREFIX``chunk_error; \
  KIND PREFIX``rec_ready;

module ht_gates_tb;

  `include "ht_gates_ports.vh"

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

  `HT_TOP_OUTPUTS(wire, o_)
  `HT_BUS_UNIT_OUTPUTS(wire, o_)

  // outputs of the rtl in the same cycle
  `HT_TOP_OUTPUTS(reg, expect_)
  `HT_BUS_UNIT_OUTPUTS(reg, expect_)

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
  integer unknown_flops;
  string proof_note = "";
  reg [8*256-1:0] path;

`ifdef RESET_PROOF
  `include "reset_proof.vh"
`endif

  task automatic mismatch(input [8*32-1:0] name);
    begin
      errors = errors + 1;
      if (errors <= 20) $display("cycle %0d: %0s differs from the rtl", cycle, name);
    end
  endtask

  task automatic is_unknown(input [8*32-1:0] name);
    begin
      unknown = unknown + 1;
      if (unknown <= 20) $display("cycle %0d: %0s is unknown", cycle, name);
    end
  endtask

  // control outputs low once reset is sampled and known ever after
  task automatic check_control(input [8*16-1:0] name, input value, input expected);
    begin
      if (^value === 1'bx) is_unknown(name);
      else if (!i_rst_n && sampled_reset && value !== 1'b0) mismatch({name, " in reset"});
      else if (released && value !== expected) mismatch(name);
    end
  endtask

  // data outputs as the rtl while qualified
  task automatic check_data(input [8*16-1:0] name, input qualified, input [433:0] value,
                            input [433:0] expected);
    begin
      if (qualified && value !== expected) begin
        mismatch(name);
        if (errors <= 20) $display("  netlist %0h, rtl %0h", value, expected);
      end
    end
  endtask

  task automatic check;
    begin
      if (reset_cycles > 0) begin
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
        check_control("o_cand_valid", o_cand_valid, expect_cand_valid);
        check_control("o_job_start", o_job_start, expect_job_start);
        check_control("o_fetch_ready", o_fetch_ready, expect_fetch_ready);
        check_control("o_chunk_valid", o_chunk_valid, expect_chunk_valid);
        check_control("o_rec_ready", o_rec_ready, expect_rec_ready);
      end

      if (released && !control_only) begin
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
        check_data("o_cand_idx", expect_cand_valid, o_cand_idx, expect_cand_idx);
        check_data("o_cand_word", expect_cand_valid, o_cand_word, expect_cand_word);
        check_data("o_job_hdr", hdr_loaded, o_job_hdr, expect_job_hdr);
        check_data("o_chunk_data", expect_chunk_valid, o_chunk_data, expect_chunk_data);
        check_data("o_chunk_cce", expect_chunk_valid, o_chunk_cce, expect_chunk_cce);
        check_data("o_chunk_idx", expect_chunk_valid, o_chunk_idx, expect_chunk_idx);
        check_data("o_chunk_error", expect_chunk_valid, o_chunk_error, expect_chunk_error);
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
`ifdef RESET_PROOF
        if (i_rst_n && reset_cycles > 0 && !released) begin
          count_unknown_flops(unknown_flops);
          proof_note = $sformatf(
              ", %0d flops resolved by proof (%0s), %0d flops unknown after reset",
              reset_resolved_count,
              reset_resolved_names.substr(
                  1, reset_resolved_names.len() - 1
              ),
              unknown_flops
          );
        end
`endif
        if (i_rst_n && reset_cycles > 0) released = 1;
        if (released && expect_job_start) hdr_loaded = 1;
        #0.6;
        check;
`ifdef RESET_PROOF
        if (!i_rst_n) hold_reset_flops;
`endif

        @(posedge clk);
        #0.1;
        cycle = cycle + 1;
        sampled_reset = !i_rst_n;
`ifdef RESET_PROOF
        if (sampled_reset) release_reset_flops;
`endif
        if (!i_rst_n) reset_cycles = reset_cycles + 1;
      end
    end

    if (reset_cycles == 0) $display("GATES FAIL no reset in %0d cycles", cycle);
    else if (errors || unknown)
      $display(
          "GATES FAIL %0d cycles, %0d mismatches, %0d unknown control outputs%0s",
          cycle,
          errors,
          unknown,
          proof_note
      );
    else if (control_only)
      $display(
          "GATES PASS control outputs, %0d cycles, %0d in reset%0s", cycle, reset_cycles, proof_note
      );
    else $display("GATES PASS every output, %0d cycles, %0d in reset", cycle, reset_cycles);
    $finish;
  end

`ifdef FLOP_INIT
  `include "flop_init.vh"
`endif

endmodule
