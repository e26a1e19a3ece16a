module ht_search_seq
  import ht_pkg::*;
#(
    parameter bit ADAPTIVE_EN = ht_pkg::ADAPTIVE_EN_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    // candidates in window order
    input  logic                    i_cand_valid,
    output logic                    o_cand_ready,
    input  logic                    i_cand_tag,
    input  logic                    i_cand_first,
    input  logic  [     CAND_W-1:0] i_cand_idx,
    input  logic                    i_cand_error,
    input  code_t                   i_cand_code,
    input  logic  [LEVEL_IDX_W-1:0] i_cand_level_idx,
    input  logic  [    LEVEL_W-1:0] i_cand_level,
    input  logic  [      CCE_W-1:0] i_cand_cce,
    input  logic  [      CCE_W-1:0] i_cand_last_cce,

    // job tables
    input job_hdr_t [JOB_TABLES-1:0] i_hdr,

    // loads, to the cache or straight to the fetch port
    output logic                     o_cache_job_start,
    output logic                     o_load_valid,
    input  logic                     i_load_ready,
    output logic [   AXI_ADDR_W-1:0] o_load_base,
    output logic [        CCE_W-1:0] o_load_cce,
    output logic [FETCH_COUNT_W-1:0] o_load_count,

    // rate recovery
    output logic o_rc_valid,
    input logic i_rc_ready,
    output code_t o_rc_code,
    output logic o_rc_bank,
    input logic i_rc_done_valid,
    output logic o_rc_done_ready,
    input logic i_rc_done_error,
    input logic [MU_W-1:0] i_rc_done_mu,

    // table build
    output logic  o_build_valid,
    input  logic  i_build_ready,
    output code_t o_build_code,
    output logic  o_build_bank,
    input  logic  i_build_done_valid,
    output logic  o_build_done_ready,

    // decoding passes
    output logic         o_pass_valid,
    input  logic         i_pass_ready,
    output pass_cfg_t    o_pass_cfg,
    input  logic         i_result_valid,
    output logic         o_result_ready,
    input  pass_result_t i_result,

    // results to the reorder store, taken in the cycle they are offered
    output logic                   o_res_valid,
    output logic                   o_res_tag,
    output record_t                o_res_rec,
    output logic    [     A_W-1:0] o_res_a,
    output logic    [   CCE_W-1:0] o_res_cce,
    output logic    [   CCE_W-1:0] o_res_last_cce,
    output logic    [PASSES_W-1:0] o_res_passes,
    output logic                   o_res_rerun,
    output logic    [PASSES_W-1:0] o_res_aborts,
    output logic    [       K_W:0] o_res_depth,
    input  logic                   i_ret_open,
    input  logic                   i_ret_tag,

    // clock enables
    output logic [     LIST-1:0] o_lane_gate_en,
    output logic [PE_GROUPS-1:0] o_pe_gate_en,
    output logic [    BANKS-1:0] o_llr_bank_gate_en,
    output logic [    BANKS-1:0] o_tab_bank_gate_en
);

  localparam int LOADS_AHEAD = 2;
  localparam int LOADS_W = $clog2(LOADS_AHEAD + 1);
  localparam logic [LIST-1:0] LANES_L2 = LIST'((1 << LIST_FIRST) - 1);
  localparam logic [LIST-1:0] LANES_L8 = '1;

  // candidate waiting for its load and a bank
  logic d_valid_r;
  logic d_tag_r;
  logic d_error_r;
  logic d_loaded_r;
  logic [CAND_W-1:0] d_idx_r;
  code_t d_code_r;
  logic [LEVEL_IDX_W-1:0] d_level_idx_r;
  logic [LEVEL_W-1:0] d_level_r;
  logic [CCE_W-1:0] d_cce_r;
  logic [CCE_W-1:0] d_last_cce_r;
  logic d_leave;
  logic d_take;
  logic inval_due_r;
  logic cache_start_r;
  logic load_hs;
  logic [LOADS_W-1:0] loads_out_r;

  // bank slots, one candidate each
  logic [BANKS-1:0] s_valid_r;
  logic [BANKS-1:0] s_tag_r;
  logic [BANKS-1:0] s_rc_sent_r;
  logic [BANKS-1:0] s_rc_done_r;
  logic [BANKS-1:0] s_rc_error_r;
  logic [BANKS-1:0][MU_W-1:0] s_mu_r;
  logic [BANKS-1:0] s_build_sent_r;
  logic [BANKS-1:0] s_build_done_r;
  logic [CAND_W-1:0] s_idx_r[BANKS];
  code_t s_code_r[BANKS];
  logic [LEVEL_IDX_W-1:0] s_level_idx_r[BANKS];
  logic [CCE_W-1:0] s_cce_r[BANKS];
  logic [CCE_W-1:0] s_last_cce_r[BANKS];
  logic fill_r;
  logic rc_ptr_r;
  logic rc_done_ptr_r;
  logic build_ptr_r;
  logic build_done_ptr_r;
  logic pass_ptr_r;
  logic done_ready_r;
  logic rc_hs;
  logic rc_done_hs;
  logic build_hs;
  logic build_done_hs;

  // decoding pass
  logic pass_valid_r;
  logic pass_busy_r;
  logic dec_bank_r;
  pass_cfg_t pass_cfg_r;
  line_t rerun_line_r;
  logic rerun_r;
  logic pass_hs;
  logic pass_launch;
  logic first_launch;
  logic rerun_due;
  logic rerun_take;
  logic final_take;
  logic slot_decodable;
  logic slot_bus_error;
  logic [LEVEL_IDX_W-1:0] pass_level_idx;
  logic pass_tag;

  // result sources
  logic config_req;
  logic bus_req;
  logic result_open;
  logic result_take;
  logic result_aborted;
  logic first_aborted_r;
  logic [K_W-1:0] first_depth_r;

  // clock enables
  logic [LIST-1:0] lane_en_r;
  logic [PE_GROUPS-1:0] pe_en_r;
  logic [BANKS-1:0] llr_en_r;
  logic [BANKS-1:0] tab_en_r;

  // handshakes
  assign load_hs = o_load_valid && i_load_ready;
  assign rc_hs = o_rc_valid && i_rc_ready;
  assign rc_done_hs = i_rc_done_valid && done_ready_r;
  assign build_hs = o_build_valid && i_build_ready;
  assign build_done_hs = i_build_done_valid && done_ready_r;
  assign pass_hs = o_pass_valid && i_pass_ready;

  // result ports, in priority order: config error, bus error, pass result
  assign config_req = d_valid_r && d_error_r && i_ret_open && d_tag_r == i_ret_tag;
  assign slot_bus_error = s_valid_r[pass_ptr_r] && s_rc_done_r[pass_ptr_r]
      && s_build_done_r[pass_ptr_r] && s_rc_error_r[pass_ptr_r];
  assign bus_req = slot_bus_error && i_ret_open && s_tag_r[pass_ptr_r] == i_ret_tag;
  assign result_open = pass_busy_r && i_ret_open && s_tag_r[dec_bank_r] == i_ret_tag;
  assign result_aborted = i_result.crc_abort || i_result.line_abort;

  // a list-2 pass that ends within its rerun test goes again at list size 8 and writes no result
  assign rerun_due = ADAPTIVE_EN && !pass_cfg_r.list8 && !i_result.found && !i_result.line_abort
      && i_result.in_line;
  assign o_result_ready = pass_busy_r && (rerun_due || (result_open && !config_req && !bus_req));
  assign result_take = i_result_valid && o_result_ready;
  assign rerun_take = result_take && rerun_due;
  assign final_take = result_take && !rerun_due;

  // candidate intake, a loaded candidate moving on to a free bank slot
  assign d_leave = d_valid_r && (d_error_r ? config_req : d_loaded_r && !s_valid_r[fill_r]);
  assign o_cand_ready = !d_valid_r || d_leave;
  assign d_take = i_cand_valid && o_cand_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
      d_tag_r <= 1'b0;
      d_error_r <= 1'b0;
      d_loaded_r <= 1'b0;
      inval_due_r <= 1'b0;
      cache_start_r <= 1'b0;
    end else begin
      if (d_take) begin
        d_valid_r  <= 1'b1;
        d_tag_r    <= i_cand_tag;
        d_error_r  <= i_cand_error;
        d_loaded_r <= 1'b0;
      end else if (d_leave) begin
        d_valid_r <= 1'b0;
      end else if (load_hs) begin
        d_loaded_r <= 1'b1;
      end

      // the cache is cleared ahead of the first load of every job
      cache_start_r <= d_valid_r && !d_error_r && inval_due_r && !cache_start_r;
      if (d_take && i_cand_first) inval_due_r <= 1'b1;
      else if (d_valid_r && !d_error_r && inval_due_r) inval_due_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (d_take) begin
      d_idx_r <= i_cand_idx;
      d_code_r <= i_cand_code;
      d_level_idx_r <= i_cand_level_idx;
      d_level_r <= i_cand_level;
      d_cce_r <= i_cand_cce;
      d_last_cce_r <= i_cand_last_cce;
    end
  end

  // loads taken and not yet recovered, one in recovery and one waiting for a bank
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) loads_out_r <= '0;
    else loads_out_r <= loads_out_r + LOADS_W'(load_hs) - LOADS_W'(rc_done_hs);
  end

  assign o_cache_job_start = cache_start_r;
  assign o_load_valid = d_valid_r && !d_error_r && !d_loaded_r && !inval_due_r && !cache_start_r
      && loads_out_r != LOADS_W'(LOADS_AHEAD);
  assign o_load_base = i_hdr[d_tag_r].llr_base;
  assign o_load_cce = d_cce_r;
  assign o_load_count = FETCH_COUNT_W'(d_level_r);

  // slot control
  assign slot_decodable = s_valid_r[pass_ptr_r] && s_rc_done_r[pass_ptr_r]
      && s_build_done_r[pass_ptr_r] && !s_rc_error_r[pass_ptr_r];
  assign first_launch = !pass_valid_r && !pass_busy_r && slot_decodable;
  assign pass_launch = first_launch || rerun_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s_valid_r <= '0;
      s_tag_r <= '0;
      s_rc_sent_r <= '0;
      s_rc_done_r <= '0;
      s_rc_error_r <= '0;
      s_mu_r <= '0;
      s_build_sent_r <= '0;
      s_build_done_r <= '0;
      fill_r <= 1'b0;
      rc_ptr_r <= 1'b0;
      rc_done_ptr_r <= 1'b0;
      build_ptr_r <= 1'b0;
      build_done_ptr_r <= 1'b0;
      pass_ptr_r <= 1'b0;
      pass_valid_r <= 1'b0;
      pass_busy_r <= 1'b0;
      rerun_r <= 1'b0;
      dec_bank_r <= 1'b0;
      done_ready_r <= 1'b0;
    end else begin
      done_ready_r <= 1'b1;

      if (d_leave && !d_error_r) begin
        s_valid_r[fill_r] <= 1'b1;
        s_tag_r[fill_r] <= d_tag_r;
        s_rc_sent_r[fill_r] <= 1'b0;
        s_rc_done_r[fill_r] <= 1'b0;
        s_rc_error_r[fill_r] <= 1'b0;
        s_build_sent_r[fill_r] <= 1'b0;
        s_build_done_r[fill_r] <= 1'b0;
        fill_r <= !fill_r;
      end

      if (rc_hs) begin
        s_rc_sent_r[rc_ptr_r] <= 1'b1;
        rc_ptr_r <= !rc_ptr_r;
      end
      if (rc_done_hs) begin
        s_rc_done_r[rc_done_ptr_r] <= 1'b1;
        s_rc_error_r[rc_done_ptr_r] <= i_rc_done_error;
        s_mu_r[rc_done_ptr_r] <= i_rc_done_mu;
        rc_done_ptr_r <= !rc_done_ptr_r;
      end
      if (build_hs) begin
        s_build_sent_r[build_ptr_r] <= 1'b1;
        build_ptr_r <= !build_ptr_r;
      end
      if (build_done_hs) begin
        s_build_done_r[build_done_ptr_r] <= 1'b1;
        build_done_ptr_r <= !build_done_ptr_r;
      end

      // a rerun keeps its bank and leaves the pass order alone
      if (pass_launch) begin
        pass_valid_r <= 1'b1;
      end else if (pass_hs) begin
        pass_valid_r <= 1'b0;
        pass_busy_r  <= 1'b1;
        if (!rerun_r) begin
          dec_bank_r <= pass_ptr_r;
          pass_ptr_r <= !pass_ptr_r;
        end
      end

      if (pass_launch) rerun_r <= rerun_take;

      // a bank is released after the result of its last pass, or after its bus error
      if (result_take) begin
        pass_busy_r <= 1'b0;
        if (!rerun_due) s_valid_r[dec_bank_r] <= 1'b0;
      end
      if (bus_req && !config_req) begin
        s_valid_r[pass_ptr_r] <= 1'b0;
        pass_ptr_r <= !pass_ptr_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (d_leave && !d_error_r) begin
      s_idx_r[fill_r] <= d_idx_r;
      s_code_r[fill_r] <= d_code_r;
      s_level_idx_r[fill_r] <= d_level_idx_r;
      s_cce_r[fill_r] <= d_cce_r;
      s_last_cce_r[fill_r] <= d_last_cce_r;
    end
  end

  // recovery and build of a slot go out in slot order, so in load order
  assign o_rc_valid = s_valid_r[rc_ptr_r] && !s_rc_sent_r[rc_ptr_r];
  assign o_rc_code = s_code_r[rc_ptr_r];
  assign o_rc_bank = rc_ptr_r;
  assign o_rc_done_ready = done_ready_r;

  assign o_build_valid = s_valid_r[build_ptr_r] && !s_build_sent_r[build_ptr_r];
  assign o_build_code = s_code_r[build_ptr_r];
  assign o_build_bank = build_ptr_r;
  assign o_build_done_ready = done_ready_r;

  // the core takes the rerun field only as rerun_offset, so it is cleared in the line of a pass to
  // let synthesis drop the unread list-8 fields of the job headers
  // verilator lint_off UNUSEDSIGNAL
  function automatic line_t pass_line(input line_t line);
    return '{offset: line.offset, rerun: '0, slope: line.slope};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // pass set-up, keeping the list-8 line for a rerun
  assign pass_tag = s_tag_r[pass_ptr_r];
  assign pass_level_idx = s_level_idx_r[pass_ptr_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_cfg_r   <= '0;
      rerun_line_r <= '0;
    end else if (rerun_take) begin
      pass_cfg_r.list8 <= 1'b1;
      pass_cfg_r.line  <= rerun_line_r;
    end else if (pass_launch) begin
      pass_cfg_r <= '{
          code: s_code_r[pass_ptr_r],
          list8: !ADAPTIVE_EN,
          bank: pass_ptr_r,
          rnti_count: i_hdr[pass_tag].rnti_count,
          rnti: i_hdr[pass_tag].rnti,
          line: pass_line(i_hdr[pass_tag].line[!ADAPTIVE_EN][pass_level_idx]),
          rerun_offset: PM_W'(i_hdr[pass_tag].line[0][pass_level_idx].rerun) * PM_W'(RERUN_UNIT),
          mu: s_mu_r[pass_ptr_r]
      };
      rerun_line_r <= pass_line(i_hdr[pass_tag].line[1][pass_level_idx]);
    end
  end

  // first pass of a rerun candidate, counted with its record
  always_ff @(posedge i_clk) begin
    if (pass_launch) begin
      first_aborted_r <= rerun_take && result_aborted;
      first_depth_r   <= rerun_take && result_aborted ? i_result.depth : '0;
    end
  end

  assign o_pass_valid = pass_valid_r;
  assign o_pass_cfg   = pass_cfg_r;

  // result to the store
  always_comb begin
    o_res_rec = '0;
    o_res_passes = '0;
    o_res_rerun = 1'b0;
    o_res_aborts = '0;
    o_res_depth = '0;
    if (config_req) begin
      o_res_tag = d_tag_r;
      o_res_rec.status = ST_CONFIG_ERROR;
      o_res_rec.cand = d_idx_r;
      o_res_a = d_code_r.a;
      o_res_cce = d_cce_r;
      o_res_last_cce = d_last_cce_r;
    end else if (bus_req) begin
      o_res_tag = s_tag_r[pass_ptr_r];
      o_res_rec.status = ST_BUS_ERROR;
      o_res_rec.cand = s_idx_r[pass_ptr_r];
      o_res_a = s_code_r[pass_ptr_r].a;
      o_res_cce = s_cce_r[pass_ptr_r];
      o_res_last_cce = s_last_cce_r[pass_ptr_r];
    end else begin
      o_res_tag = s_tag_r[dec_bank_r];
      o_res_rec.status = i_result.found ? ST_FOUND : ST_NOT_FOUND;
      o_res_rec.cand = s_idx_r[dec_bank_r];
      o_res_rec.rnti_idx = i_result.found ? i_result.rnti_idx : '0;
      o_res_rec.metric = i_result.metric;
      o_res_rec.payload = i_result.found ? i_result.payload : '0;
      o_res_rec.aborted = result_aborted;
      o_res_rec.reran = rerun_r;
      o_res_a = s_code_r[dec_bank_r].a;
      o_res_cce = s_cce_r[dec_bank_r];
      o_res_last_cce = s_last_cce_r[dec_bank_r];
      o_res_passes = rerun_r ? PASSES_W'(PASSES_MAX) : PASSES_W'(1);
      o_res_rerun = rerun_r;
      o_res_aborts = PASSES_W'(first_aborted_r) + PASSES_W'(result_aborted);
      o_res_depth = (K_W + 1)'(first_depth_r) + (result_aborted ? (K_W + 1)'(i_result.depth) : '0);
    end
  end

  assign o_res_valid = config_req || bus_req || final_take;

  // clock enables
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_en_r <= '0;
      pe_en_r   <= '0;
      llr_en_r  <= '0;
      tab_en_r  <= '0;
    end else begin
      // the core writes no lane once its result is up, so a held result keeps the lanes off
      if (pass_hs) begin
        lane_en_r <= o_pass_cfg.list8 ? LANES_L8 : LANES_L2;
        pe_en_r   <= '1;
      end else if (i_result_valid) begin
        lane_en_r <= '0;
        pe_en_r   <= '0;
      end

      for (int b = 0; b < BANKS; b++) begin
        if (rc_hs && rc_ptr_r == 1'(b)) llr_en_r[b] <= 1'b1;
        else if (rc_done_hs && rc_done_ptr_r == 1'(b)) llr_en_r[b] <= 1'b0;
        if (build_hs && build_ptr_r == 1'(b)) tab_en_r[b] <= 1'b1;
        else if (build_done_hs && build_done_ptr_r == 1'(b)) tab_en_r[b] <= 1'b0;
      end
    end
  end

  assign o_lane_gate_en = lane_en_r;
  assign o_pe_gate_en = pe_en_r;
  assign o_llr_bank_gate_en = llr_en_r;
  assign o_tab_bank_gate_en = tab_en_r;

`ifndef SYNTHESIS
  logic load_wait_r;
  logic [AXI_ADDR_W+CCE_W+FETCH_COUNT_W-1:0] load_past_r;
  logic rc_wait_r;
  logic [$bits(code_t):0] rc_past_r;
  logic build_wait_r;
  logic [$bits(code_t):0] build_past_r;
  logic pass_wait_r;
  pass_cfg_t pass_past_r;
  logic [CAND_W-1:0] load_order_r[4];
  logic [1:0] load_wr_r;
  logic [1:0] load_rd_r;
  logic [AXI_ADDR_W+CCE_W+FETCH_COUNT_W-1:0] load_port;
  logic [$bits(code_t):0] rc_port;
  logic [$bits(code_t):0] build_port;

  // candidates loaded and not yet started in recovery
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_wr_r <= '0;
      load_rd_r <= '0;
    end else begin
      if (load_hs) begin
        load_order_r[load_wr_r] <= d_idx_r;
        load_wr_r <= load_wr_r + 1'b1;
      end
      if (rc_hs) load_rd_r <= load_rd_r + 1'b1;
    end
  end

  // payloads as offered in the previous cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_wait_r  <= 1'b0;
      rc_wait_r    <= 1'b0;
      build_wait_r <= 1'b0;
      pass_wait_r  <= 1'b0;
    end else begin
      load_wait_r  <= o_load_valid && !i_load_ready;
      rc_wait_r    <= o_rc_valid && !i_rc_ready;
      build_wait_r <= o_build_valid && !i_build_ready;
      pass_wait_r  <= o_pass_valid && !i_pass_ready;
    end
    load_past_r  <= load_port;
    rc_past_r    <= rc_port;
    build_past_r <= build_port;
    pass_past_r  <= o_pass_cfg;
  end

  // recovery starts follow the loads one for one
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rc_hs |-> load_rd_r != load_wr_r && load_order_r[load_rd_r] == s_idx_r[rc_ptr_r]);

  // handshakes held until taken
  assign load_port = {o_load_base, o_load_cce, o_load_count};
  assign rc_port = {o_rc_code, o_rc_bank};
  assign build_port = {o_build_code, o_build_bank};

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_wait_r |-> o_load_valid && load_port == load_past_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rc_wait_r |-> o_rc_valid && rc_port == rc_past_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      build_wait_r |-> o_build_valid && build_port == build_past_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pass_wait_r |-> o_pass_valid && o_pass_cfg == pass_past_r);

  // done and result only for work that was started
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rc_done_valid |-> s_valid_r[rc_done_ptr_r] && s_rc_sent_r[rc_done_ptr_r]
      && !s_rc_done_r[rc_done_ptr_r]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_build_done_valid |-> s_valid_r[build_done_ptr_r] && s_build_sent_r[build_done_ptr_r]
      && !s_build_done_r[build_done_ptr_r]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_result_valid |-> pass_busy_r);

  // a bank is never written while it is decoded
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pass_busy_r |-> !llr_en_r[dec_bank_r] && !tab_en_r[dec_bank_r]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rc_valid && pass_busy_r |-> o_rc_bank != dec_bank_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_build_valid && pass_busy_r |-> o_build_bank != dec_bank_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pass_valid |-> !llr_en_r[o_pass_cfg.bank] && !tab_en_r[o_pass_cfg.bank]);

  // at most one rerun a candidate, at list size 8 on the bank of its first pass
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rerun_take |-> !rerun_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pass_valid && rerun_r |-> o_pass_cfg.list8 && o_pass_cfg.bank == dec_bank_r
      && s_valid_r[dec_bank_r]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_valid |-> pass_cfg_r.list8 == (!ADAPTIVE_EN || rerun_r));

  // lanes and pe groups clocked only around a pass
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !pass_busy_r |-> lane_en_r == '0 && pe_en_r == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_en_r != '0 |-> lane_en_r == (pass_cfg_r.list8 ? LANES_L8 : LANES_L2));
`endif

`ifndef SYNTHESIS
  // candidate bound: cycles of a candidate between the launch of its first pass and the take of
  // its last result that neither a pass nor a retirement that holds the result accounts for
  localparam int HANDOFF_MAX = ADAPTIVE_EN ? 4 : 2;

  logic handoff_open_r;
  logic [5:0] handoff_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      handoff_open_r <= 1'b0;
      handoff_r <= '0;
    end else if (first_launch) begin
      handoff_open_r <= 1'b1;
      handoff_r <= 6'd1;
    end else if (final_take) begin
      handoff_open_r <= 1'b0;
    end else if (handoff_open_r && !(pass_busy_r && !i_result_valid)
        && !(i_result_valid && !o_result_ready) && handoff_r != '1) begin
      handoff_r <= handoff_r + 1'b1;
    end
  end

  a_handoff_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      handoff_open_r |-> handoff_r <= 6'(HANDOFF_MAX));
`endif

endmodule
