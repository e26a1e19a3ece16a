package ht_tb_env_pkg;

  import ht_pkg::*;
  import ht_tb_pkg::*;

`ifdef HT_TB_NO_REF
  localparam bit REF_MODEL = 1'b0;
`else
  localparam bit REF_MODEL = 1'b1;
`endif

  // AXI4-Lite host. A response of xx means that reset cut the access short.
  class host_c;
    virtual ht_tb_if vif;

    function new(virtual ht_tb_if vif);
      this.vif = vif;
      configure(1, 2, 0);
      ready_after_valid = 1'b0;
      ahead_writes = 0;
      ahead_reads = 0;
      late_writes = 0;
      late_reads = 0;
      write_busy = 1'b0;
      read_busy = 1'b0;
      vif.axil_awvalid = 1'b0;
      vif.axil_wvalid = 1'b0;
      vif.axil_bready = 1'b0;
      vif.axil_arvalid = 1'b0;
      vif.axil_rready = 1'b0;
      vif.axil_awaddr = '0;
      vif.axil_awprot = '0;
      vif.axil_wdata = '0;
      vif.axil_wstrb = '0;
      vif.axil_araddr = '0;
      vif.axil_arprot = '0;
    endfunction

    int unsigned rng;
    int gap_max;
    bit ready_after_valid;
    int unsigned ahead_rng;
    int ahead_pct;
    bit write_busy;
    bit read_busy;

    // cycles of the last access, for tests that time a race
    longint last_aw_cycle;
    longint last_w_cycle;
    longint last_b_cycle;
    longint last_ar_cycle;
    longint last_r_cycle;
    bit last_aborted;
    int ahead_writes;
    int ahead_reads;
    int late_writes;
    int late_reads;

    // The ready-ahead draws have their own stream, so the gaps of a seed stay as they were. A
    // negative share keeps the one set before.
    function void configure(int unsigned seed, int gaps, int ahead = -1);
      rng = seed ^ 32'h2545_f491;
      gap_max = gaps;
      ahead_rng = seed ^ 32'h6a09_e667;
      if (ahead >= 0) ahead_pct = ahead;
    endfunction

    function int draw_gap();
      return (gap_max == 0) ? 0 : int'(rand_range(rng, 0, gap_max));
    endfunction

    // BREADY or RREADY high from the start of the access, before the response can be valid, and
    // left high after it until an access without the ready ahead starts
    function bit draw_ahead();
      if (ahead_pct <= 0 || ready_after_valid) return 1'b0;
      return (next_rand(ahead_rng) % 100) < 32'(ahead_pct);
    endfunction

    // called together with the reset, away from the rising edge. Accesses in progress end at
    // the next edge.
    function void abort();
      vif.axil_awvalid <= 1'b0;
      vif.axil_wvalid  <= 1'b0;
      vif.axil_bready  <= 1'b0;
      vif.axil_arvalid <= 1'b0;
      vif.axil_rready  <= 1'b0;
    endfunction

    // With no gaps the valids are up from the call to the next edge. A data lag raises WVALID
    // that many cycles after the address would be raised.
    task write(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data, input logic [3:0] strb,
               output logic [1:0] resp, input int gaps = -1, input logic [2:0] prot = 3'b000,
               input int data_lag = 0);
      int aw_gap;
      int w_gap;
      int b_gap;
      bit aw_done;
      bit w_done;
      bit ahead;
      while (write_busy) @(posedge vif.clk);
      write_busy = 1'b1;
      last_aborted = 1'b0;
      aw_gap = (gaps < 0) ? draw_gap() : gaps;
      w_gap = ((gaps < 0) ? draw_gap() : gaps) + data_lag;
      b_gap = (gaps < 0) ? draw_gap() : gaps;
      ahead = draw_ahead();
      b_gap = ahead ? 0 : b_gap;
      vif.axil_bready <= ahead;
      aw_done = 1'b0;
      w_done = 1'b0;
      resp = 2'bxx;
      while (!(aw_done && w_done)) begin
        if (!aw_done && aw_gap == 0) begin
          vif.axil_awvalid <= 1'b1;
          vif.axil_awaddr  <= addr;
          vif.axil_awprot  <= prot;
        end
        if (!w_done && w_gap == 0) begin
          vif.axil_wvalid <= 1'b1;
          vif.axil_wdata  <= data;
          vif.axil_wstrb  <= strb;
        end
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          abort();
          break;
        end
        if (!aw_done && vif.axil_awvalid && vif.axil_awready) begin
          aw_done = 1'b1;
          last_aw_cycle = vif.cycle;
          vif.axil_awvalid <= 1'b0;
        end
        if (!w_done && vif.axil_wvalid && vif.axil_wready) begin
          w_done = 1'b1;
          last_w_cycle = vif.cycle;
          vif.axil_wvalid <= 1'b0;
        end
        if (aw_gap > 0) aw_gap--;
        if (w_gap > 0) w_gap--;
      end
      while (vif.rst_n) begin
        if (b_gap > 0) b_gap--;
        else if (!ready_after_valid || vif.axil_bvalid) vif.axil_bready <= 1'b1;
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          abort();
          break;
        end
        if (vif.axil_bready && vif.axil_bvalid) begin
          resp = vif.axil_bresp;
          last_b_cycle = vif.cycle;
          if (ahead) ahead_writes++;
          else late_writes++;
          vif.axil_bready <= ahead;
          break;
        end
      end
      if (!vif.rst_n) last_aborted = 1'b1;
      write_busy = 1'b0;
    endtask

    task read(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data, output logic [1:0] resp,
              input int gaps = -1, input logic [2:0] prot = 3'b000);
      int ar_gap;
      int r_gap;
      bit ahead;
      while (read_busy) @(posedge vif.clk);
      read_busy = 1'b1;
      ar_gap = (gaps < 0) ? draw_gap() : gaps;
      r_gap = (gaps < 0) ? draw_gap() : gaps;
      ahead = draw_ahead();
      r_gap = ahead ? 0 : r_gap;
      vif.axil_rready <= ahead;
      resp = 2'bxx;
      data = 'x;
      forever begin
        if (ar_gap == 0) begin
          vif.axil_arvalid <= 1'b1;
          vif.axil_araddr  <= addr;
          vif.axil_arprot  <= prot;
        end else begin
          ar_gap--;
        end
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          abort();
          break;
        end
        if (vif.axil_arvalid && vif.axil_arready) begin
          last_ar_cycle = vif.cycle;
          vif.axil_arvalid <= 1'b0;
          break;
        end
      end
      while (vif.rst_n) begin
        if (r_gap > 0) r_gap--;
        else if (!ready_after_valid || vif.axil_rvalid) vif.axil_rready <= 1'b1;
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          abort();
          break;
        end
        if (vif.axil_rready && vif.axil_rvalid) begin
          data = vif.axil_rdata;
          resp = vif.axil_rresp;
          last_r_cycle = vif.cycle;
          if (ahead) ahead_reads++;
          else late_reads++;
          vif.axil_rready <= ahead;
          break;
        end
      end
      read_busy = 1'b0;
    endtask
  endclass

  class env_c;
    virtual ht_tb_if vif;
    host_c host;
    mem_store_c mem;
    bit dump;
    bit cache_en;
    bit adaptive_en;

    // test settings
    string test_name;
    string vec_path;
    int unsigned seed;
    int unsigned rng;

    // ring as the testbench knows it, g counting records since the indices were cleared
    logic [AXI_ADDR_W-1:0] ring_base;
    int ring_size;
    longint g_total;
    longint g_issued;
    longint g_done;
    longint g_freed;
    longint g_freed_sent;
    longint g_read;
    int ring_rd;
    job_c jobs[$];
    int jobs_done;
    logic [1:0] rec_resp[longint];
    longint rec_done_cycle[longint];
    record_t act_rec[longint];
    int aw_open[$];
    logic [1:0] irq_enable;

    // observations for cover points and measurements
    int reads_seen;
    int read_beats_seen;
    int read_errors_seen;
    int writes_seen;
    int write_errors_seen;
    int max_reads_open;
    int reads_open;
    int beat_reads[logic [AXI_ADDR_W-1:0]];
    int irq_error_seen;
    int bound_checked;
    bit bound_mode;
    int irq_rises;
    logic irq_last;
    int stats_checked;
    int found_seen;
    int dup_seen;
    int tx_checked;
    bit sent_noisy;
    longint last_done_cycle;

    // reader and interrupt service settings
    int reader_period;
    int reader_batch;
    bit reader_stop;
    bit service_stop;
    bit service_idle;
    bit stage_reserved;
    longint prev_read_cycle;
    longint prev_clear_cycle;

    function void env_clear();
      ring_base = '0;
      ring_size = 0;
      ring_restart();
      irq_enable = '0;
      prev_read_cycle = -1;
      prev_clear_cycle = -1;
    endfunction

    // the ring registers were written, so every index is zero
    function void ring_restart();
      g_total = 0;
      g_issued = 0;
      g_done = 0;
      g_freed = 0;
      g_freed_sent = 0;
      g_read = 0;
      ring_rd = 0;
      jobs.delete();
      jobs_done = 0;
      rec_resp.delete();
      rec_done_cycle.delete();
      act_rec.delete();
    endfunction

    function int ring_index(longint g);
      return (ring_size == 0) ? 0 : int'(g % (2 * ring_size));
    endfunction

    function logic [AXI_ADDR_W-1:0] ring_slot_addr(longint g);
      return ring_base + AXI_ADDR_W'(RECORD_BYTES * (g % ring_size));
    endfunction

    function int job_of(longint g);
      for (int k = 0; k < jobs.size(); k++) begin
        if (g >= jobs[k].g_start && g < jobs[k].g_start + jobs[k].count()) return k;
      end
      return -1;
    endfunction

    // records whose write response had returned before cycle c
    function longint done_before(longint c);
      longint n;
      n = g_done;
      while (n > 0 && rec_done_cycle[n-1] >= c) n--;
      return n;
    endfunction

    function void note_room();
      foreach (jobs[k]) begin
        if (jobs[k].room_cycle < 0 &&
            jobs[k].g_start + jobs[k].count() - g_freed <= longint'(ring_size))
          jobs[k].room_cycle = vif.cycle;
      end
    endfunction

    // job bound of the interface, when the memory keeps to its conditions
    function void check_bound(int k);
      longint start;
      longint limit;
      start = jobs[k].doorbell_cycle;
      if (jobs[k].room_cycle > start) start = jobs[k].room_cycle;
      if (k > 0 && jobs[k-1].done_cycle > start) start = jobs[k-1].done_cycle;
      limit = job_bound(jobs[k], adaptive_en);
      if (!bound_mode || jobs[k].room_cycle < 0) return;
      bound_checked++;
      if (jobs[k].done_cycle - start > limit)
        tb_error($sformatf(
                 "job %0d of %0d candidates took %0d cycles, bound %0d",
                 k,
                 jobs[k].count(),
                 jobs[k].done_cycle - start,
                 limit
                 ));
    endfunction

    // register access
    function string resp_name(logic [1:0] resp);
      case (resp)
        OKAY: return "OKAY";
        2'b01: return "EXOKAY";
        SLVERR: return "SLVERR";
        DECERR: return "DECERR";
        default: return "no response";
      endcase
    endfunction

    task reg_write(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                   input logic [1:0] expect_resp = OKAY, input logic [3:0] strb = 4'hF,
                   input string what = "");
      logic [1:0] resp;
      host.write(addr, data, strb, resp);
      if (resp !== expect_resp)
        tb_error($sformatf(
                 "%swrite %03h = %08h strobes %b answered %s, expected %s",
                 (what == "") ? "" : {what, ": "},
                 addr,
                 data,
                 strb,
                 resp_name(
                     resp
                 ),
                 resp_name(
                     expect_resp
                 )
                 ));
    endtask

    task reg_read(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data,
                  input logic [1:0] expect_resp = OKAY, input string what = "");
      logic [1:0] resp;
      host.read(addr, data, resp);
      if (resp !== expect_resp)
        tb_error($sformatf(
                 "%sread %03h answered %s, expected %s",
                 (what == "") ? "" : {what, ": "},
                 addr,
                 resp_name(
                     resp
                 ),
                 resp_name(
                     expect_resp
                 )
                 ));
    endtask

    task reg_expect(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] value,
                    input string what = "", input logic [31:0] mask = '1);
      logic [31:0] data;
      reg_read(addr, data, OKAY, what);
      if ((data & mask) !== (value & mask))
        tb_error($sformatf(
                 "%sregister %03h reads %08h, expected %08h (mask %08h)",
                 (what == "") ? "" : {what, ": "},
                 addr,
                 data,
                 value,
                 mask
                 ));
    endtask

    // reset of the block together with the memory system and the host
    task apply_reset(int cycles = 4);
      @(negedge vif.clk);
      vif.rst_n <= 1'b0;
      host.abort();
      mem.b_hold = 1'b0;
      repeat (cycles) @(posedge vif.clk);
      @(negedge vif.clk);
      vif.rst_n <= 1'b1;
      env_clear();
    endtask

    // ring set-up while no job is queued
    task set_ring(logic [AXI_ADDR_W-1:0] base, int size);
      reg_write(REG_RING_BASE_LO, base[31:0], OKAY, 4'hF, "ring base");
      reg_write(REG_RING_BASE_HI, {24'h0, base[39:32]}, OKAY, 4'hF, "ring base");
      reg_write(REG_RING_SIZE, 32'(size), OKAY, 4'hF, "ring size");
      ring_base = base;
      ring_size = size;
      ring_restart();
    endtask

    task set_irq_enable(logic [1:0] value);
      reg_write(REG_IRQ_ENABLE, {30'h0, value}, OKAY, 4'hF, "irq enable");
      irq_enable = value;
    endtask

    // expected records, from the record rules where they need no decoding and from the
    // reference model for the rest
    function void expect_job(job_c job);
      job.exp_rec.delete();
      job.exp_known = 1'b1;
      job.exp_error = 1'b0;
      foreach (job.cand[i]) begin
        record_t r;
        r = '0;
        r.cand = CAND_W'(i);
        if (!cand_is_valid(job.cand[i])) begin
          r.status = ST_CONFIG_ERROR;
          job.exp_error = 1'b1;
        end else begin
          bit bus_error;
          bus_error = 1'b0;
          for (
              int c = int'(job.cand[i].first_cce);
              c < int'(job.cand[i].first_cce) + int'(job.cand[i].level);
              c++
          )
          bus_error |= job.cce_error[c];
          if (bus_error) begin
            r.status = ST_BUS_ERROR;
            job.exp_error = 1'b1;
          end else begin
            job.exp_known = 1'b0;
          end
        end
        job.exp_rec.push_back(r);
      end
      if (!job.exp_known) void'(ref_job(job));
    endfunction

`ifdef HT_TB_NO_REF

    function bit ref_job(job_c job);
      return 1'b0;
    endfunction

    function void ref_cover_clear();
    endfunction

    function int unsigned ref_count(bit list8, string name);
      return 0;
    endfunction

    function string ref_cover_text(bit list8);
      return "no reference model";
    endfunction

    function void tree_walk(cand_word_t cand, ref walk_step_t steps[$]);
      steps.delete();
    endfunction

    function pass_end_t pass_end(job_c job, int i, bit adaptive);
      pass_end_t none;
      return none;
    endfunction
`else

    // decoding events of the model over the jobs loaded since the last clear
    function void ref_cover_clear();
      ht_ref_pkg::ref_cover_clear();
    endfunction

    function int unsigned ref_count(bit list8, string name);
      int index;
      case (name)
        "rate0": index = ht_ref_pkg::COV_RATE0;
        "rate1": index = ht_ref_pkg::COV_RATE1;
        "rep": index = ht_ref_pkg::COV_REP;
        "spc": index = ht_ref_pkg::COV_SPC;
        "node_tie": index = ht_ref_pkg::COV_NODE_TIE;
        "rank_tie": index = ht_ref_pkg::COV_RANK_TIE;
        "crc_abort": index = ht_ref_pkg::COV_CRC_ABORT;
        "line_abort": index = ht_ref_pkg::COV_LINE_ABORT;
        default: begin
          tb_error($sformatf("no model counter named %s", name));
          return 0;
        end
      endcase
      return ht_ref_pkg::ref_cover[list8][index];
    endfunction

    function string ref_cover_text(bit list8);
      return ht_ref_pkg::ref_cover_text(list8);
    endfunction

    function bit ref_job(job_c job);
      ht_ref_pkg::ref_job_t rj;
      record_t rec[$];
      record_t own[$];
      own = job.exp_rec;
      rj.cand_count = job.count();
      rj.rnti_count = job.rnti_count;
      foreach (rj.rnti[r]) rj.rnti[r] = job.rnti[r];
      foreach (rj.cand[i]) rj.cand[i] = (i < job.count()) ? job.cand[i] : '0;
      for (int s = 0; s < 2; s++) begin
        for (int g = 0; g < LEVELS; g++) begin
          rj.line[s][g] = line_t'(job.line[LEVELS*s+g]);
          rj.line_written[s][g] = job.line_given[LEVELS*s+g];
        end
      end
      ht_ref_pkg::ref_decode_job(rj, job.llr, job.cce_error, rec, adaptive_en);
      if (rec.size() != job.count()) begin
        tb_error($sformatf(
                 "reference model gave %0d records for %0d candidates", rec.size(), job.count()));
        return 1'b0;
      end
      foreach (rec[i]) begin
        if ((own[i].status == ST_CONFIG_ERROR || own[i].status == ST_BUS_ERROR) && rec[i] != own[i])
          tb_error($sformatf(
                   "reference model and record rules differ on candidate %0d: %s / %s",
                   i,
                   rec_str(
                       rec[i]
                   ),
                   rec_str(
                       own[i]
                   )
                   ));
      end
      job.exp_rec   = rec;
      job.exp_stats = ht_ref_pkg::ref_last_stats();
      job.exp_known = 1'b1;
      return 1'b1;
    endfunction

    // Tree walk of a candidate's code: at every leaf the first node on the way down that a node
    // decoder takes whole, else the single leaf.
    function void tree_walk(cand_word_t cand, ref walk_step_t steps[$]);
      code_t code;
      bit frozen[NMAX];
      int role[K_MAX];
      node_class_e cls[2*NMAX];
      int size;
      int n_log;
      int leaf;
      int info;
      steps.delete();
      code = ht_ref_pkg::ref_code(int'(cand.a), int'(cand.level));
      ht_ref_pkg::ref_tables(code, frozen, role, cls);
      n_log = int'(code.n_log);
      size = 1 << n_log;
      leaf = 0;
      info = 0;
      while (leaf < size) begin
        walk_step_t step;
        int top;
        step.leaf = leaf;
        step.width = 1;
        step.kind = frozen[leaf] ? NODE_RATE0 : NODE_REP;
        top = 0;
        while (top < n_log - 1 && ((leaf >> top) & 1) == 0) top++;
        for (int stage = top; stage >= 1; stage--) begin
          node_class_e c;
          int limit;
          c = cls[(1<<(n_log-stage))+(leaf>>stage)];
          case (c)
            NODE_RATE0: limit = n_log;
            NODE_RATE1: limit = RATE1_MAX_LOG;
            NODE_REP: limit = REP_MAX_LOG;
            NODE_SPC: limit = SPC_MAX_LOG;
            default: limit = -1;
          endcase
          if (stage <= limit) begin
            step.width = 1 << stage;
            step.kind  = c;
            break;
          end
        end
        step.info_before = info;
        step.info = 0;
        for (int i = leaf; i < leaf + step.width; i++) step.info += int'(!frozen[i]);
        info += step.info;
        leaf += step.width;
        steps.push_back(step);
      end
    endfunction

    // Candidate i of a job decoded alone by the model. The steps each pass visited are the
    // node and leaf events the model counted, so the pass ended at that step of the tree walk.
    // The smallest and the lane-0 metric are those of the last step the pass checked.
    function pass_end_t pass_end(job_c job, int i, bit adaptive);
      pass_end_t result;
      ht_ref_pkg::ref_job_t rj;
      record_t rec[$];
      int unsigned saved[2][ht_ref_pkg::COV_EVENTS];
      walk_step_t steps[$];
      saved = ht_ref_pkg::ref_cover;
      rj.cand_count = 1;
      rj.rnti_count = job.rnti_count;
      foreach (rj.rnti[r]) rj.rnti[r] = job.rnti[r];
      foreach (rj.cand[c]) rj.cand[c] = (c == 0) ? job.cand[i] : '0;
      for (int s = 0; s < 2; s++) begin
        for (int g = 0; g < LEVELS; g++) begin
          rj.line[s][g] = line_t'(job.line[LEVELS*s+g]);
          rj.line_written[s][g] = job.line_given[LEVELS*s+g];
        end
      end
      ht_ref_pkg::ref_cover_clear();
      ht_ref_pkg::ref_decode_job(rj, job.llr, job.cce_error, rec, adaptive);
      result.rec = rec[0];
      result.stats = ht_ref_pkg::ref_last_stats();
      tree_walk(job.cand[i], steps);
      for (int s = 0; s < 2; s++) begin
        int unsigned counts[ht_ref_pkg::COV_EVENTS];
        int seen[6];
        int visited;
        counts = ht_ref_pkg::ref_cover[s];
        visited = int'(counts[ht_ref_pkg::COV_FROZEN_LEAF] + counts[ht_ref_pkg::COV_INFO_LEAF] +
            counts[ht_ref_pkg::COV_RATE0] + counts[ht_ref_pkg::COV_RATE1] +
            counts[ht_ref_pkg::COV_REP] + counts[ht_ref_pkg::COV_SPC]);
        result.decoded[s] = visited > 0;
        result.found[s] = counts[ht_ref_pkg::COV_FOUND] != 0;
        result.crc_abort[s] = counts[ht_ref_pkg::COV_CRC_ABORT] != 0;
        result.line_abort[s] = counts[ht_ref_pkg::COV_LINE_ABORT] != 0;
        result.steps[s] = visited;
        result.last[s] = '{0, 0, NODE_GENERAL, 0, 0};
        result.least[s] = '0;
        result.lane0[s] = '0;
        if (visited == 0) continue;
        result.least[s] = ht_ref_pkg::ref_check_least[s];
        result.lane0[s] = ht_ref_pkg::ref_check_lane0[s];
        if (visited > steps.size()) begin
          tb_error($sformatf("candidate %0d: the model visits %0d steps of a walk of %0d", i,
                             visited, steps.size()));
          continue;
        end
        result.last[s] = steps[visited-1];

        // the walk up to that step must hold exactly the events the model counted
        foreach (seen[e]) seen[e] = 0;
        for (int v = 0; v < visited; v++) begin
          if (steps[v].width == 1) seen[(steps[v].kind == NODE_RATE0) ? 0 : 1]++;
          else
            case (steps[v].kind)
              NODE_RATE0: seen[2]++;
              NODE_RATE1: seen[3]++;
              NODE_REP: seen[4]++;
              default: seen[5]++;
            endcase
        end
        if (seen[0] != int'(counts[ht_ref_pkg::COV_FROZEN_LEAF]) ||
            seen[1] != int'(counts[ht_ref_pkg::COV_INFO_LEAF]) ||
            seen[2] != int'(counts[ht_ref_pkg::COV_RATE0]) ||
            seen[3] != int'(counts[ht_ref_pkg::COV_RATE1]) ||
            seen[4] != int'(counts[ht_ref_pkg::COV_REP]) ||
            seen[5] != int'(counts[ht_ref_pkg::COV_SPC]))
          tb_error($sformatf(
                   "candidate %0d list %0d: model events differ from the first %0d steps of the tree walk",
                   i, (s != 0) ? LIST : 2, visited));
      end
      ht_ref_pkg::ref_cover = saved;
      return result;
    endfunction
`endif

    // coreset bytes of a job into memory
    function void load_coreset(job_c job);
      int cces;
      cces = job.llr.size() / CCE_LLRS;
      for (int c = 0; c < cces; c++) begin
        logic [CCE_BYTES*8-1:0] bits;
        for (int j = 0; j < CCE_LLRS; j++) bits[LLR_IN_W*j+:LLR_IN_W] = job.llr[CCE_LLRS*c+j];
        for (int b = 0; b < CCE_BYTES; b++)
        mem.poke(job.base + AXI_ADDR_W'(CCE_BYTES * c + b), bits[8*b+:8]);
      end
    endfunction

    // cces whose bytes share a beat with an errored address range
    function void mark_cce_errors(job_c job, logic [AXI_ADDR_W-1:0] lo, logic [AXI_ADDR_W-1:0] hi);
      for (int c = 0; c < 256; c++) begin
        logic [AXI_ADDR_W-1:0] first;
        logic [AXI_ADDR_W-1:0] last;
        first = (job.base + AXI_ADDR_W'(CCE_BYTES * c)) & ~AXI_ADDR_W'(15);
        last  = (job.base + AXI_ADDR_W'(CCE_BYTES * c + CCE_BYTES - 1)) | AXI_ADDR_W'(15);
        if (first <= hi && last >= lo) job.cce_error[c] = 1'b1;
      end
    endfunction

    // staging of a job, every word once in a shuffled order
    task stage_job(job_c job, input bit with_rnti23 = 1'b1, input bit with_lines = 1'b0);
      int order[$];
      order = '{JW_LLR_LO, JW_LLR_HI, JW_SIZE, JW_RNTI01};
      if (with_rnti23) order.push_back(JW_RNTI23);
      for (int l = 0; l < LINES; l++) begin
        if (with_lines) job.line_given[l] = 1'b1;
        if (job.line_given[l]) order.push_back(JW_LINE + l);
      end
      for (int i = 0; i < job.count(); i++) order.push_back(JW_CAND + i);
      for (int i = order.size() - 1; i > 0; i--) begin
        int j;
        int t;
        j = int'(next_rand(rng) % (i + 1));
        t = order[i];
        order[i] = order[j];
        order[j] = t;
      end
      foreach (order[i]) begin
        int l;
        l = order[i] - JW_LINE;
        if (l >= 0 && l < LINES && job.line_strb[l] != 4'hF)
          reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * order[i]), job.line_bus[l], OKAY,
                    job.line_strb[l], $sformatf("staging line word %0d", order[i]));
        else
          reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * order[i]),
                    job.word(order[i]) | (stage_reserved ? reserved_bits(order[i]) : 32'h0), OKAY,
                    4'hF, $sformatf("staging word %0d", order[i]));
      end
    endtask

    // doorbell, an accepted job joins the list of the ring's jobs
    task doorbell(job_c job, input logic [1:0] expect_resp = OKAY, input string what = "");
      logic [1:0] resp;
      host.write(REG_DOORBELL, 32'h1, 4'hF, resp);
      if (resp !== expect_resp)
        tb_error($sformatf(
                 "%sdoorbell answered %s, expected %s",
                 (what == "") ? "" : {what, ": "},
                 resp_name(
                     resp
                 ),
                 resp_name(
                     expect_resp
                 )
                 ));
      if (resp === OKAY && job != null) accept_job(job);
    endtask

    function void accept_job(job_c job);
      job.g_start = g_total;
      job.doorbell_cycle = vif.cycle;
      job.room_cycle = -1;
      job.done = 1'b0;
      g_total += job.count();
      jobs.push_back(job);
      note_room();
    endfunction

    task wait_cycles(int n);
      repeat (n) @(posedge vif.clk);
    endtask

    task wait_jobs_done(int n, int limit = 2_000_000, string what = "jobs done");
      longint start;
      start = vif.cycle;
      while (jobs_done < n) begin
        @(posedge vif.clk);
        if (vif.cycle - start > limit) begin
          tb_error($sformatf("%s: %0d of %0d jobs done after %0d cycles", what, jobs_done, n, limit
                   ));
          return;
        end
      end
    endtask

    // record at ring position g against its expectation
    function void check_record(longint g);
      record_t r;
      int k;
      int i;
      job_c job;
      r = record_t'(mem.peek_beat(ring_slot_addr(g)));
      k = job_of(g);
      if (k < 0) begin
        tb_error($sformatf("record %0d belongs to no accepted job", g));
        return;
      end
      job = jobs[k];
      i   = int'(g - job.g_start);
      if (rec_resp[g] != OKAY) return;
      act_rec[g] = r;
      if (dump) $display("record %0d: %s", g, rec_str(r));
      if (r.status == ST_FOUND) found_seen++;
      if (r.status == ST_DUPLICATE) dup_seen++;
      if (int'(r.cand) != i)
        tb_error($sformatf("job %0d record %0d names candidate %0d: %s", k, i, r.cand, rec_str(r)));
      else if (job.exp_rec.size() > i && (job.exp_known || job.exp_rec[i].status ==
                                          ST_CONFIG_ERROR || job.exp_rec[i].status == ST_BUS_ERROR))
      begin
        if (r !== job.exp_rec[i])
          tb_error($sformatf(
                   "job %0d candidate %0d (cce %0d level %0d A %0d): record %s, expected %s",
                   k,
                   i,
                   job.cand[i].first_cce,
                   job.cand[i].level,
                   job.cand[i].a,
                   rec_str(
                       r
                   ),
                   rec_str(
                       job.exp_rec[i]
                   )
                   ));
      end else if (r.reserved != 0) begin
        tb_error($sformatf("job %0d record %0d has reserved bits set: %s", k, i, rec_str(r)));
      end
    endfunction

    // every noiseless dci of a job is reported with its own payload, noisy ones too when a test
    // asks for it
    function void check_sent(job_c job, int k);
      if (job.sigma != 0.0 && !sent_noisy) return;
      foreach (job.tx[t]) begin
        tx_c tx;
        int  idx;
        int  rnti_idx;
        bit  errored;
        tx  = job.tx[t];
        idx = -1;
        foreach (job.cand[i]) begin
          if (idx < 0 && int'(job.cand[i].first_cce) == tx.first_cce &&
              int'(job.cand[i].level) == tx.level && int'(job.cand[i].a) == tx.a)
            idx = i;
        end
        rnti_idx = -1;
        for (int r = job.rnti_count - 1; r >= 0; r--) if (job.rnti[r] == tx.rnti) rnti_idx = r;
        errored = 1'b0;
        for (int c = tx.first_cce; c < tx.first_cce + tx.level && c < 256; c++)
        errored |= job.cce_error[c];
        if (idx < 0 || rnti_idx < 0 || errored) continue;
        if (rec_resp[job.g_start+idx] != OKAY) continue;
        begin
          record_t r;
          record_t first;
          r = act_rec[job.g_start+idx];
          first = r;
          if (r.status == ST_DUPLICATE) begin
            int earlier;
            earlier = int'(r.payload[CAND_W-1:0]);
            if (earlier >= idx || rec_resp[job.g_start+earlier] != OKAY) begin
              tb_error($sformatf(
                       "job %0d candidate %0d: duplicate of candidate %0d", k, idx, earlier));
              continue;
            end
            first = act_rec[job.g_start+earlier];
          end
          tx_checked++;
          if (first.status != ST_FOUND || int'(first.rnti_idx) != rnti_idx ||
              first.payload != tx.payload)
            tb_error($sformatf(
                     "job %0d candidate %0d: sent RNTI %04h payload %024h, record %s",
                     k,
                     idx,
                     tx.rnti,
                     tx.payload,
                     rec_str(
                         r
                     )
                     ));
        end
      end
    endfunction

    // ring reader: polls the write index, checks records, hands them back
    task read_ring(longint total);
      while (g_read < total && !reader_stop) begin
        logic [31:0] wr;
        longint lo;
        longint hi;
        longint call;
        int avail;
        int take;
        wait_cycles(reader_period);
        call = vif.cycle;
        lo   = done_before(call - 2);
        reg_read(REG_RING_WR, wr, OKAY, "ring reader");
        hi = g_done;
        if (longint'((int'(wr[15:0]) - ring_index(lo) + 2 * ring_size) % (2 * ring_size)) > hi - lo)
          tb_error($sformatf("RING_WR reads %0d, records written %0d to %0d", wr[15:0], lo, hi));
        avail = (int'(wr[15:0]) - ring_rd + 2 * ring_size) % (2 * ring_size);
        if (longint'(avail) > g_done - g_read) avail = int'(g_done - g_read);
        take = (avail > reader_batch) ? reader_batch : avail;
        if (take == 0) continue;
        for (int i = 0; i < take; i++) begin
          check_record(g_read + i);
        end
        for (longint g = g_read; g < g_read + take; g++) begin
          int k;
          k = job_of(g);
          if (k >= 0 && g == jobs[k].g_start + jobs[k].count() - 1) check_sent(jobs[k], k);
        end
        g_freed_sent = g_read + take;
        reg_write(REG_RING_RD, 32'(ring_index(g_read + take)), OKAY, 4'hF, "ring reader");
        g_read += take;
        g_freed = g_read;
        ring_rd = ring_index(g_read);
        note_room();
      end
    endtask

    // interrupt service: every bit is checked against the jobs done in the windows where the
    // outcome is certain
    function void irq_window(longint from, longint upto, output bit done, output bit error);
      done  = 1'b0;
      error = 1'b0;
      foreach (jobs[k]) begin
        if (jobs[k].done && jobs[k].done_cycle > from && jobs[k].done_cycle < upto) begin
          done = 1'b1;
          if (jobs[k].exp_error || jobs[k].write_error) error = 1'b1;
        end
      end
    endfunction

    task service_irq(bit check_stats = 1'b1);
      logic [31:0] status;
      longint t_req;
      longint t_resp;
      bit must_done;
      bit must_error;
      bit may_done;
      bit may_error;
      bit amb_done;
      bit amb_error;
      int done_at_req;
      t_req = vif.cycle;
      done_at_req = jobs_done;
      reg_read(REG_IRQ_STATUS, status, OKAY, "interrupt service");
      t_resp = vif.cycle;
      irq_window(prev_clear_cycle + IRQ_MARGIN, t_req - IRQ_MARGIN, must_done, must_error);
      irq_window(prev_read_cycle - IRQ_MARGIN, t_resp + 1, may_done, may_error);
      if (must_done && !status[IRQ_DONE])
        tb_error($sformatf("IRQ_STATUS %08h: DONE clear after a job was done", status));
      if (must_error && !status[IRQ_ERROR])
        tb_error($sformatf("IRQ_STATUS %08h: ERROR clear after a job with an error", status));
      if (!may_done && status[IRQ_DONE])
        tb_error($sformatf("IRQ_STATUS %08h: DONE set with no job done", status));
      if (!may_error && status[IRQ_ERROR])
        tb_error($sformatf("IRQ_STATUS %08h: ERROR set with no job error", status));
      if (status[31:2] != 0) tb_error($sformatf("IRQ_STATUS %08h: reserved bits set", status));
      if (status[IRQ_ERROR]) irq_error_seen++;
      prev_read_cycle = t_req;
      if (status[1:0] != 0) begin
        reg_write(REG_IRQ_STATUS, status, OKAY, 4'hF, "interrupt service");
        prev_clear_cycle = vif.cycle;
      end

      // statistics belong to the last job done when no other job finished around the reads
      if (check_stats && jobs_done > 0 && jobs_done == done_at_req &&
          jobs[jobs_done-1].done_cycle < t_req - IRQ_MARGIN && jobs[jobs_done-1].exp_known) begin
        job_stats_t seen;
        logic [31:0] value;
        reg_read(REG_STAT_PASSES, value);
        seen.passes = value;
        reg_read(REG_STAT_RERUNS, value);
        seen.reruns = value;
        reg_read(REG_STAT_ABORTS, value);
        seen.aborts = value;
        reg_read(REG_STAT_DEPTH, value);
        seen.depth = value;
        if (jobs_done == done_at_req) begin
          stats_checked++;
          if (seen != jobs[jobs_done-1].exp_stats)
            tb_error($sformatf(
                     "job %0d statistics: passes %0d reruns %0d aborts %0d depth %0d, expected %0d %0d %0d %0d",
                     jobs_done - 1,
                     seen.passes,
                     seen.reruns,
                     seen.aborts,
                     seen.depth,
                     jobs[jobs_done-1].exp_stats.passes,
                     jobs[jobs_done-1].exp_stats.reruns,
                     jobs[jobs_done-1].exp_stats.aborts,
                     jobs[jobs_done-1].exp_stats.depth
                     ));
        end
      end
    endtask

    task irq_service_loop();
      while (!service_stop) begin
        service_idle = 1'b1;
        @(posedge vif.clk);
        if (vif.irq && !service_stop) begin
          service_idle = 1'b0;
          service_irq();
        end
      end
      service_idle = 1'b1;
    endtask

    // checks once every job has been read back
    task check_quiet(string what);
      reg_expect(REG_RING_WR, 32'(ring_index(g_total)), {what, ": RING_WR"});
      reg_expect(REG_RING_RSV, 32'(ring_index(g_total)), {what, ": RING_RSV"});
      reg_expect(REG_RING_RD, 32'(ring_rd), {what, ": RING_RD"});
      reg_expect(REG_STATUS, 32'h0, {what, ": STATUS"});
    endtask

    // port monitor, called at every rising edge with the values sampled there
    function void monitor(logic ar_hs, logic [AXI_ADDR_W-1:0] axi_araddr,
                          logic [AXI_LEN_W-1:0] axi_arlen, logic r_hs, logic [1:0] axi_rresp,
                          logic axi_rlast, logic aw_hs, logic [AXI_ADDR_W-1:0] axi_awaddr,
                          logic [AXI_LEN_W-1:0] axi_awlen, logic b_hs, logic [1:0] axi_bresp);
      if (!vif.rst_n) begin
        aw_open.delete();
        reads_open = 0;
      end else begin
        if (ar_hs) begin
          reads_seen++;
          reads_open++;
          if (reads_open > max_reads_open) max_reads_open = reads_open;
          for (int b = 0; b <= int'(axi_arlen); b++) begin
            logic [AXI_ADDR_W-1:0] beat;
            beat = axi_araddr + AXI_ADDR_W'(AXI_STRB_W * b);
            if (beat_reads.exists(beat)) beat_reads[beat]++;
            else beat_reads[beat] = 1;
          end
        end
        if (r_hs) begin
          read_beats_seen++;
          if (axi_rresp != OKAY) read_errors_seen++;
          if (axi_rlast) reads_open--;
        end
        if (aw_hs) begin
          int beats;
          beats = int'(axi_awlen) + 1;
          writes_seen++;
          if (ring_size == 0) begin
            tb_error($sformatf("record burst at %h with no ring set", axi_awaddr));
          end else begin
            if (axi_awaddr != ring_slot_addr(g_issued))
              tb_error($sformatf(
                       "record burst at %h, expected record %0d at %h",
                       axi_awaddr,
                       g_issued,
                       ring_slot_addr(
                           g_issued
                       )
                       ));
            if (longint'(beats) > longint'(ring_size) - g_issued % ring_size)
              tb_error($sformatf(
                       "record burst of %0d beats at slot %0d crosses the ring end",
                       beats,
                       g_issued % ring_size
                       ));
            if (g_issued + beats > g_total)
              tb_error(
                  $sformatf(
                  "record burst covers record %0d, only %0d accepted", g_issued + beats - 1, g_total
                  ));
            if (g_issued + beats - g_freed_sent > longint'(ring_size))
              tb_error($sformatf(
                       "record %0d written over an unread record (read index at %0d)",
                       g_issued + beats - 1,
                       g_freed_sent
                       ));
          end
          aw_open.push_back(beats);
          g_issued += beats;
        end
        if (b_hs) begin
          int beats;
          if (axi_bresp != OKAY) write_errors_seen++;
          if (aw_open.size() == 0) begin
            tb_error("write response with no record burst open");
          end else begin
            beats = aw_open.pop_front();
            for (int b = 0; b < beats; b++) begin
              int k;
              rec_resp[g_done] = axi_bresp;
              rec_done_cycle[g_done] = vif.cycle;
              k = job_of(g_done);
              if (k >= 0 && axi_bresp != OKAY) jobs[k].write_error = 1'b1;
              g_done++;
            end
            while (jobs_done < jobs.size() &&
                   g_done >= jobs[jobs_done].g_start + jobs[jobs_done].count()) begin
              jobs[jobs_done].done_cycle = vif.cycle;
              jobs[jobs_done].done = 1'b1;
              last_done_cycle = vif.cycle;
              check_bound(jobs_done);
              jobs_done++;
            end
          end
        end
        if (vif.irq && !irq_last) irq_rises++;
        irq_last = vif.irq;
      end
    endfunction

    function new(virtual ht_tb_if vif);
      this.vif = vif;
      dump = $test$plusargs("DUMP");
      host = new(vif);
      mem = mem_store();
      bound_mode = 1'b0;
      reader_period = 16;
      reader_batch = 8;
      reader_stop = 1'b0;
      reader_hold = 1'b0;
      stage_reserved = 1'b0;
      service_stop = 1'b0;
      service_idle = 1'b1;
      reads_seen = 0;
      read_beats_seen = 0;
      read_errors_seen = 0;
      writes_seen = 0;
      write_errors_seen = 0;
      max_reads_open = 0;
      reads_open = 0;
      bound_checked = 0;
      irq_rises = 0;
      irq_last = 1'b0;
      stats_checked = 0;
      found_seen = 0;
      dup_seen = 0;
      tx_checked = 0;
      sent_noisy = 1'b0;
      irq_error_seen = 0;
      cache_en = 1'b0;
      adaptive_en = 1'b0;
      last_done_cycle = -1;
      env_clear();
    endfunction

    task run_test(string name, output string why);
      bit handled;
      run_bus_test(name, handled, why);
      if (handled) return;
      run_decode_test(name, handled, why);
      if (handled) return;
      run_cache_test(name, handled, why);
      if (handled) return;
      why = $sformatf("unknown test %s", name);
    endtask

    `include "ht_tb_bus_tests.svh"
    `include "ht_tb_decode_tests.svh"
    `include "ht_tb_cache_tests.svh"
  endclass

endpackage
