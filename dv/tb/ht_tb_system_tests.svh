// memory latencies seen at the ports. A burst waits for the one ahead of it on the same channel,
// so its latency counts from the later of its own request and the end of the burst ahead.
longint lat_ar_cycles[$];
longint lat_aw_cycles[$];
longint lat_wlast_cycles[$];
longint lat_r_free;
longint lat_b_free;
bit lat_r_first;
bit lat_b_first;
longint lat_read_max;
longint lat_write_max;
int lat_reads;
int lat_writes;

initial begin
  lat_read_max = 0;
  lat_write_max = 0;
  lat_reads = 0;
  lat_writes = 0;
  lat_r_first = 1'b1;
  lat_b_first = 1'b1;
  lat_r_free = 0;
  lat_b_free = 0;
end

// memory latencies
always @(posedge clk) begin
  if (!tbif.rst_n) begin
    lat_ar_cycles.delete();
    lat_aw_cycles.delete();
    lat_wlast_cycles.delete();
    lat_r_first = 1'b1;
    lat_b_first = 1'b1;
  end else begin
    if (axi_arvalid && axi_arready) lat_ar_cycles.push_back(tbif.cycle);
    if (axi_rvalid && lat_r_first && lat_ar_cycles.size() > 0) begin
      longint from;
      from = lat_ar_cycles.pop_front();
      if (lat_r_free > from) from = lat_r_free;
      if (tbif.cycle - from > lat_read_max) lat_read_max = tbif.cycle - from;
      lat_reads++;
      lat_r_first = 1'b0;
    end
    if (axi_rvalid && axi_rready && axi_rlast) begin
      lat_r_first = 1'b1;
      lat_r_free  = tbif.cycle;
    end

    if (axi_awvalid && axi_awready) lat_aw_cycles.push_back(tbif.cycle);
    if (axi_wvalid && axi_wready && axi_wlast) lat_wlast_cycles.push_back(tbif.cycle);
    if (axi_bvalid && lat_b_first && lat_aw_cycles.size() > 0 && lat_wlast_cycles.size() > 0) begin
      longint from;
      from = lat_aw_cycles.pop_front();
      if (lat_wlast_cycles[0] > from) from = lat_wlast_cycles[0];
      void'(lat_wlast_cycles.pop_front());
      if (lat_b_free > from) from = lat_b_free;
      if (tbif.cycle - from > lat_write_max) lat_write_max = tbif.cycle - from;
      lat_writes++;
      lat_b_first = 1'b0;
    end
    if (axi_bvalid && axi_bready) begin
      lat_b_first = 1'b1;
      lat_b_free  = tbif.cycle;
    end
  end
end

// jobs of +VEC, then of +VEC2 to +VEC6 when given
task automatic load_vector_list(output job_c list[$], output string why);
  env.load_vectors(list, why);
  if (why != "") return;
  for (int v = 2; v <= 6; v++) begin
    string path;
    bit given;
    job_c more[$];
    case (v)
      2: given = $value$plusargs("VEC2=%s", path);
      3: given = $value$plusargs("VEC3=%s", path);
      4: given = $value$plusargs("VEC4=%s", path);
      5: given = $value$plusargs("VEC5=%s", path);
      default: given = $value$plusargs("VEC6=%s", path);
    endcase
    if (!given) continue;
    if (!read_vectors(path, more, why)) return;
    foreach (more[k]) list.push_back(more[k]);
  end
endtask

function automatic longint list_records(job_c list[$]);
  longint total;
  total = 0;
  foreach (list[k]) total += longint'(list[k].count());
  return total;
endfunction

// jobs back to back on a short ring read slowly
task automatic test_ring_full_jobs(output string why);
  job_c list[$];
  longint total;
  int waited;
  int ring;
  load_vector_list(list, why);
  if (why != "") return;
  ring  = 50;
  total = list_records(list);
  if (list.size() < 5 || total < 3 * ring) begin
    why = $sformatf(
        "%0d jobs of %0d records, at least 5 jobs and %0d records are needed",
        list.size(),
        total,
        3 * ring
    );
    return;
  end
  env.memory_for_bound();
  env.reader_period = 700;
  env.reader_batch  = 3;
  env.run_jobs(list, ring, test_name);
  waited = 0;
  foreach (env.jobs[k]) begin
    if (env.jobs[k].room_cycle > env.jobs[k].doorbell_cycle + 100) waited++;
  end
  $display("%s: %0d of %0d jobs waited for ring room, %0d records on a ring of %0d", test_name,
           waited, list.size(), total, ring);
  if (waited < 3) tb_error($sformatf("only %0d jobs waited for ring room", waited));
endtask

// jobs with other bases, RNTIs, counts and line words queued while others run. The depth before
// a doorbell counts only when STATUS after it is one higher, so no job ended in between.
task automatic test_queue_depths(output string why);
  job_c list[$];
  longint total;
  int depth_count[SLOTS];
  string text;
  load_vector_list(list, why);
  if (why != "") return;
  if (list.size() < 6) begin
    why = $sformatf("%0d jobs, at least 6 are needed", list.size());
    return;
  end
  foreach (list[k]) begin
    for (int g = 0; g < LEVELS; g++) begin
      if (k % 3 == 1) begin
        list[k].line[LEVELS+g] = TABLE_LINE8[g];
        list[k].line_given[LEVELS+g] = 1'b1;
      end
      if (k % 3 == 2) begin
        list[k].line[g] = TABLE_LINE2[g];
        list[k].line_given[g] = 1'b1;
      end
    end
  end
  foreach (depth_count[d]) depth_count[d] = 0;
  total = list_records(list);
  env.memory_for_bound();
  env.load_jobs(list);
  env.set_ring(RING_FAR, 256);
  env.set_irq_enable(2'b11);
  env.reader_stop  = 1'b0;
  env.service_stop = 1'b0;
  fork
    env.read_ring(total);
    env.irq_service_loop();
  join_none
  foreach (list[k]) begin
    logic [31:0] status_before;
    logic [31:0] status_after;
    env.wait_free_slot();
    env.stage_job(list[k]);
    env.reg_read(REG_STATUS, status_before);
    env.doorbell(list[k], OKAY, $sformatf("%s job %0d", test_name, k));
    env.wait_cycles(8);
    env.reg_read(REG_STATUS, status_after);
    if (status_after[2:0] == status_before[2:0] + 3'd1 && int'(status_before[2:0]) < SLOTS)
      depth_count[int'(status_before[2:0])]++;
  end
  while (env.g_read < total || env.jobs_done < list.size()) @(posedge clk);
  env.service_stop = 1'b1;
  while (!env.service_idle) @(posedge clk);
  env.wait_cycles(IRQ_MARGIN + 2);
  env.service_irq(1'b0);
  env.check_quiet(test_name);
  text = "";
  foreach (depth_count[d]) text = {text, $sformatf(" %0d:%0d", d, depth_count[d])};
  $display("%s: %0d jobs, %0d records, %0d found, %0d duplicates, doorbells by jobs already held%s",
           test_name, list.size(), total, env.found_seen, env.dup_seen, text);
  foreach (depth_count[d]) begin
    if (depth_count[d] == 0)
      tb_error($sformatf("no job was queued with exactly %0d jobs held before it", d));
  end
endtask

// ring registers written between jobs
task automatic test_ring_moves(output string why);
  job_c list[$];
  logic [AXI_ADDR_W-1:0] bases[$];
  int sizes[$];
  int unread[$];
  load_vector_list(list, why);
  if (why != "") return;
  if (list.size() < 4) begin
    why = $sformatf("%0d jobs, at least 4 are needed", list.size());
    return;
  end
  bases = '{RING_FAR, RING_FAR + 40'hFD0, RING_FAR + 40'h01_0000_0FD0, RING_FAR + 40'h01_0000_0FD0};
  sizes = '{7, 7, 7, 33};
  unread = '{2, 0, 3, 0};
  env.memory_for_bound();
  env.load_jobs(list);
  env.set_irq_enable(2'b11);
  foreach (list[k]) begin
    int r;
    longint count;
    r = k % bases.size();
    count = longint'(list[k].count());
    if (count > longint'(sizes[r])) begin
      why = $sformatf("job %0d has %0d candidates, ring %0d holds %0d", k, count, r, sizes[r]);
      return;
    end

    // the next job is staged first, then only the registers that change are written
    env.stage_job(list[k]);
    if (k == 0 || bases[r][31:0] != env.ring_base[31:0])
      env.reg_write(REG_RING_BASE_LO, bases[r][31:0], OKAY, 4'hF, "ring base");
    if (k == 0 || bases[r][39:32] != env.ring_base[39:32])
      env.reg_write(REG_RING_BASE_HI, {24'h0, bases[r][39:32]}, OKAY, 4'hF, "ring base");
    if (k == 0 || sizes[r] != env.ring_size)
      env.reg_write(REG_RING_SIZE, 32'(sizes[r]), OKAY, 4'hF, "ring size");
    env.ring_base = bases[r];
    env.ring_size = sizes[r];
    env.ring_restart();
    env.reg_expect(REG_RING_WR, 0, "RING_WR after the ring registers were written");
    env.reg_expect(REG_RING_RSV, 0, "RING_RSV after the ring registers were written");
    env.reg_expect(REG_RING_RD, 0, "RING_RD after the ring registers were written");
    env.doorbell(list[k], OKAY, $sformatf("%s job %0d", test_name, k));

    // read all but the last few records, which stay in the ring when it moves
    env.reader_stop = 1'b0;
    env.read_ring(count - longint'(unread[r]));
    env.wait_jobs_done(1, 2_000_000, $sformatf("%s job %0d", test_name, k));
    env.wait_until_done(count, test_name);
    for (longint g = env.g_read; g < count; g++) env.check_record(g);
    env.check_sent(env.jobs[0], k);
    env.wait_cycles(IRQ_MARGIN + 2);
    env.service_irq(1'b1);
    env.reg_expect(REG_RING_WR, 32'(env.ring_index(count)), "RING_WR after the job");
    env.reg_expect(REG_RING_RD, 32'(env.ring_index(env.g_read)), "RING_RD after the job");
    env.reg_expect(REG_STATUS, 32'h0, "STATUS after the job");
  end
  $display("%s: %0d jobs on %0d rings, %0d found, %0d duplicates, %0d sent DCIs checked",
           test_name, list.size(), bases.size(), env.found_seen, env.dup_seen, env.tx_checked);
endtask

// read and write errors in one job
task automatic test_both_errors(output string why);
  job_c list[$];
  job_c job;
  int cce;
  int middle;
  int lost[3];
  logic [AXI_ADDR_W-1:0] lo;
  logic [1:0] rresp;
  logic [1:0] bresp;
  load_vector_list(list, why);
  if (why != "") return;
  if (list.size() < 2 || list[0].count() < 8) begin
    why = "a job of at least 8 candidates and a second job are needed";
    return;
  end
  job = list[0];
  middle = job.count() / 2;
  cce = int'(job.cand[middle].first_cce);
  lo = (job.base + AXI_ADDR_W'(CCE_BYTES * cce + 32)) & ~AXI_ADDR_W'(15);
  rresp = (env.seed % 2 == 0) ? SLVERR : DECERR;
  bresp = (env.seed % 2 == 0) ? DECERR : SLVERR;
  env.mem.add_read_error(lo, lo + 15, rresp);
  env.mark_cce_errors(job, lo, lo + 15);

  // the record of the errored candidate, one of a decoded candidate and the last one are lost
  lost = '{middle, 2, job.count() - 1};
  foreach (lost[i]) begin
    logic [AXI_ADDR_W-1:0] slot;
    slot = RING_FAR + AXI_ADDR_W'(RECORD_BYTES * lost[i]);
    env.mem.add_write_error(slot, slot + 15, bresp);
  end
  env.memory_for_bound();
  env.run_jobs(list, 64, test_name);
  if (env.mem.rd_err_beats == 0) tb_error("the errored beat was never fetched");
  if (!env.jobs[0].exp_error) tb_error("job with a read error expects no ERROR");
  if (!env.jobs[0].write_error) tb_error("no record write of job 0 got an error response");
  foreach (lost[i]) begin
    if (env.rec_resp[longint'(lost[i])] == OKAY)
      tb_error($sformatf("record %0d was answered OKAY, expected an error", lost[i]));
  end
  for (int k = 1; k < env.jobs.size(); k++) begin
    if (env.jobs[k].write_error) tb_error($sformatf("job %0d got a write error", k));
  end
  if (env.irq_error_seen == 0) tb_error("ERROR never read set");
  $display("%s: read error on CCE %0d, records %0d, %0d and %0d lost, %0d write error bursts",
           test_name, cce, lost[0], lost[1], lost[2], env.mem.wr_err_bursts);
endtask

// reset released with a staging write and a STATUS read already presented
task automatic reset_mid_job(output longint aw_cycle, output longint ar_cycle,
                             input logic [31:0] first_word, output logic [1:0] wresp,
                             output logic [1:0] rresp, output logic [31:0] status);
  @(negedge clk);
  tbif.rst_n <= 1'b0;
  env.host.abort();
  env.mem.b_hold = 1'b0;
  repeat (3) @(posedge clk);
  @(negedge clk);
  release_mid_job(aw_cycle, ar_cycle, first_word, wresp, rresp, status);
endtask

// called at a falling edge with the reset asserted
task automatic release_mid_job(output longint aw_cycle, output longint ar_cycle,
                               input logic [31:0] first_word, output logic [1:0] wresp,
                               output logic [1:0] rresp, output logic [31:0] status);
  longint release_cycle;
  tbif.rst_n <= 1'b1;
  env.env_clear();
  release_cycle = tbif.cycle;
  fork
    env.host.write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_SIZE), first_word, 4'hF, wresp, 0);
    env.host.read(REG_STATUS, status, rresp, 0);
  join
  aw_cycle = env.host.last_aw_cycle - release_cycle;
  ar_cycle = env.host.last_ar_cycle - release_cycle;
endtask

// every job is placed at the same base with other LLRs, so that a cache or table kept through a
// reset gives records of the job before it
task automatic test_reset_mid_job(output string why);
  job_c list[$];
  logic [AXI_ADDR_W-1:0] base;
  bit reader_active;
  int rounds;
  load_vector_list(list, why);
  if (why != "") return;
  if (list.size() < 4) begin
    why = $sformatf("%0d jobs, at least 4 are needed", list.size());
    return;
  end
  base   = 40'h00_0040_0000;
  rounds = list.size();
  env.memory_for_bound();
  reader_active = 1'b0;
  for (int k = 0; k < rounds; k++) begin
    job_c one[$];
    longint total;
    bit last;
    last = (k == rounds - 1);
    list[k].base = base;
    one.push_back(list[k]);
    total = longint'(list[k].count());
    env.load_jobs(one);
    env.set_ring(RING_FAR, 64);
    env.set_irq_enable(2'b11);

    // the words staged before the reset no longer count, and JOB_SIZE, written in the first
    // cycle, is left out here
    if (k > 0) env.doorbell(null, SLVERR, "doorbell with only JOB_SIZE written since the reset");
    if (k == 0) begin
      env.stage_job(list[k]);
    end else begin
      for (int w = 0; w < JW_CAND + list[k].count(); w++) begin
        if (w == JW_SIZE || w == JW_RESERVED) continue;
        if (w >= JW_LINE && w < JW_LINE + LINES && !list[k].line_given[w-JW_LINE]) continue;
        env.reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * w), list[k].word(w), OKAY, 4'hF, $sformatf(
                      "staging word %0d", w));
      end
    end
    env.doorbell(list[k], OKAY, $sformatf("%s job %0d", test_name, k));
    env.reader_stop = 1'b0;
    fork
      begin
        reader_active = 1'b1;
        env.read_ring(total);
        reader_active = 1'b0;
      end
    join_none
    if (last) begin
      env.service_stop = 1'b0;
      fork
        env.irq_service_loop();
      join_none
      while (env.g_read < total || env.jobs_done < 1) @(posedge clk);
      env.service_stop = 1'b1;
      while (!env.service_idle) @(posedge clk);
      env.wait_cycles(IRQ_MARGIN + 2);
      env.service_irq(1'b1);
      env.check_quiet(test_name);
    end else begin
      longint start;
      longint aw_cycle;
      longint ar_cycle;
      logic [1:0] wresp;
      logic [1:0] rresp;
      logic [31:0] status;
      int records;

      // the next job staged in the tail slot, then the reset with reads in flight, with records
      // landing, or with records landing and responses held
      list[k+1].base = base;
      env.stage_job(list[k+1]);
      start = tbif.cycle;
      case (k % 3)
        0: begin
          while (env.mem.reads_open == 0 && tbif.cycle - start < 500_000) @(posedge clk);
        end
        1: begin
          while (env.g_done < 4 && tbif.cycle - start < 500_000) @(posedge clk);
        end
        default: begin
          while (env.g_issued < 6 && tbif.cycle - start < 500_000) @(posedge clk);
          env.mem.b_hold = 1'b1;
          env.wait_cycles(200);
        end
      endcase
      env.reader_stop = 1'b1;
      while (reader_active) @(posedge clk);
      records = int'(env.g_done);
      $display(
          "%s: reset %0d cycles after job %0d and the staging of the next, %0d records written, %0d read bursts and %0d write responses open",
          test_name, tbif.cycle - start, k, records, env.mem.reads_open, env.mem.responses_waiting);
      if (env.jobs_done != 0)
        tb_error($sformatf("job %0d was done before its reset, the test resets nothing", k));
      reset_mid_job(aw_cycle, ar_cycle, list[k+1].word(JW_SIZE), wresp, rresp, status);
      $display("%s: first write taken %0d cycles and first read %0d cycles after the release",
               test_name, aw_cycle, ar_cycle);
      if (wresp !== OKAY)
        tb_error($sformatf("staging write in the first cycle answered %s", env.resp_name(wresp)));
      if (rresp !== OKAY || status !== 32'h0)
        tb_error($sformatf("STATUS read in the first cycle: %s %08h", env.resp_name(rresp), status
                 ));
      env.reg_expect(REG_RING_SIZE, 0, "RING_SIZE after reset");
      env.reg_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS after reset");
      env.reg_expect(REG_STAT_PASSES, 0, "STAT_PASSES after reset");
    end
  end
  $display("%s: %0d resets, %0d found, %0d duplicates, %0d sent DCIs checked", test_name,
           rounds - 1, env.found_seen, env.dup_seen, env.tx_checked);
endtask

// valid/ready pairs inside the search unit whose assertions keep a flag of a held handshake, in
// the order that reset_one_cycle takes them
localparam int PAIRS = 6;
localparam int PAIR_CAND = 0;
localparam int PAIR_REC = 1;
localparam int PAIR_LOAD = 2;
localparam int PAIR_RC = 3;
localparam int PAIR_BUILD = 4;
localparam int PAIR_PASS = 5;
localparam int HELD_FROM = 300;
localparam int PREFER_CYCLES = 400;
localparam logic [AXI_ADDR_W-1:0] RESET_BASE = 40'h00_0040_0000;

logic [PAIRS-1:0] pairs_held;
logic [PAIRS-1:0] pairs_at_edge;
logic load_offered;

`ifndef HT_NETLIST
assign pairs_held = {
  u_dut.u_search.u_seq.o_pass_valid && !u_dut.u_search.u_seq.i_pass_ready,
  u_dut.u_search.u_seq.o_build_valid && !u_dut.u_search.u_seq.i_build_ready,
  u_dut.u_search.u_seq.o_rc_valid && !u_dut.u_search.u_seq.i_rc_ready,
  u_dut.u_search.u_seq.o_load_valid && !u_dut.u_search.u_seq.i_load_ready,
  u_dut.u_search.u_ret.o_rec_valid && !u_dut.u_search.u_ret.i_rec_ready,
  u_dut.u_search.u_order.o_cand_valid && !u_dut.u_search.u_order.i_cand_ready
};
assign load_offered = u_dut.u_search.u_seq.o_load_valid;
`else
// the flat netlist has none of these nets
assign pairs_held   = '0;
assign load_offered = 1'b0;
`endif

always @(posedge clk) pairs_at_edge <= pairs_held;

function automatic string pair_name(int pair);
  case (pair)
    0: return "u_order o_cand_valid/i_cand_ready";
    1: return "u_ret o_rec_valid/i_rec_ready";
    2: return "u_seq o_load_valid/i_load_ready";
    3: return "u_seq o_rc_valid/i_rc_ready";
    4: return "u_seq o_build_valid/i_build_ready";
    default: return "u_seq o_pass_valid/i_pass_ready";
  endcase
endfunction

// from cycle from on, the first pair when it is held, after PREFER_CYCLES the lowest held pair,
// and -1 once the job has ended
task automatic wait_held_pair(int first, longint from, output int pair);
  pair = -1;
  forever begin
    @(negedge clk);
    if (env.jobs_done != 0) return;
    if (tbif.cycle < from) continue;
    if (pairs_held[first]) begin
      pair = first;
      return;
    end
    if (tbif.cycle < from + PREFER_CYCLES) continue;
    for (int p = 0; p < PAIRS; p++) begin
      if (pairs_held[p]) begin
        pair = p;
        return;
      end
    end
  end
endtask

// reset for exactly one rising edge while a pair is held, then a release with a staging write and
// a STATUS read already presented, and the state that the release must show
task automatic reset_at_held_pair(string what, int pair, longint doorbell_cycle,
                                  logic [31:0] first_word);
  longint aw_cycle;
  longint ar_cycle;
  logic [1:0] wresp;
  logic [1:0] rresp;
  logic [31:0] status;
  int releases;
  int reads;
  int writes;
  int records;
  records = int'(env.g_done);
  tbif.rst_n <= 1'b0;
  env.host.abort();
  env.mem.b_hold = 1'b0;
  foreach (env.mem.stall[c]) env.mem.stall[c] = 1'b0;
  @(posedge clk);
  @(negedge clk);
  if (!pairs_at_edge[pair])
    tb_error($sformatf("%s: %s no longer held at the reset edge", what, pair_name(pair)));
  $display("%s: reset %0d cycles after the doorbell with %s held, %0d records written", what,
           tbif.cycle - doorbell_cycle, pair_name(pair), records);
  releases = first_releases;
  reads = env.reads_seen;
  writes = env.writes_seen;
  release_mid_job(aw_cycle, ar_cycle, first_word, wresp, rresp, status);

  // state after the reset
  if (first_releases != releases + 1) tb_error($sformatf("%s: the release was not seen", what));
  if (!first_aw_taken || !first_ar_taken)
    tb_error($sformatf(
             "%s: first cycle took write address %0d and read address %0d",
             what,
             first_aw_taken,
             first_ar_taken
             ));
  if (wresp !== OKAY)
    tb_error($sformatf(
             "%s: staging write in the first cycle answered %s", what, env.resp_name(wresp)));
  if (rresp !== OKAY || status !== 32'h0)
    tb_error($sformatf(
             "%s: STATUS read in the first cycle: %s %08h", what, env.resp_name(rresp), status));
  if (tbif.irq !== 1'b0) tb_error($sformatf("%s: o_irq high after the reset", what));
  env.reg_expect(REG_IRQ_STATUS, 0, {what, ": IRQ_STATUS"});
  env.reg_expect(REG_IRQ_ENABLE, 0, {what, ": IRQ_ENABLE"});
  env.reg_expect(REG_RING_BASE_LO, 0, {what, ": RING_BASE_LO"});
  env.reg_expect(REG_RING_BASE_HI, 0, {what, ": RING_BASE_HI"});
  env.reg_expect(REG_RING_SIZE, 0, {what, ": RING_SIZE"});
  env.reg_expect(REG_RING_WR, 0, {what, ": RING_WR"});
  env.reg_expect(REG_RING_RD, 0, {what, ": RING_RD"});
  env.reg_expect(REG_RING_RSV, 0, {what, ": RING_RSV"});
  env.reg_expect(REG_STAT_PASSES, 0, {what, ": STAT_PASSES"});
  env.reg_expect(REG_STAT_RERUNS, 0, {what, ": STAT_RERUNS"});
  env.reg_expect(REG_STAT_ABORTS, 0, {what, ": STAT_ABORTS"});
  env.reg_expect(REG_STAT_DEPTH, 0, {what, ": STAT_DEPTH"});

  // the ring is set first, so the refusal comes from the written flags alone
  env.set_ring(RING_FAR, 64);
  env.doorbell(null, SLVERR, {what, ": doorbell with only JOB_SIZE written since the reset"});
  env.wait_cycles(100);
  env.expect_status(0, 0, 0, {what, ": after the refused doorbell"});
  if (env.reads_seen != reads || env.writes_seen != writes)
    tb_error($sformatf(
             "%s: %0d read and %0d record bursts after the reset with no job queued",
             what,
             env.reads_seen - reads,
             env.writes_seen - writes
             ));
endtask

// one-cycle resets at a handshake held inside the search unit, each round trying the pair of its
// own number first. The sequencer pairs are held only while a job starts, so every round but the
// first looks from the doorbell on. Both jobs are placed at the same base with other LLRs, so
// tables or CCEs kept through a reset give wrong records.
task automatic test_reset_one_cycle(output string why);
  job_c list[$];
  job_c after[$];
  int used[PAIRS];
  load_vector_list(list, why);
  if (why != "") return;
  if (list.size() != 2 || list[0].count() < 4 || list[0].count() > 6) begin
    why = "a job of 4 to 6 candidates and a job to run after the resets are needed";
    return;
  end
  list[0].base = RESET_BASE;
  list[1].base = RESET_BASE;
  env.memory_for_bound();
  foreach (used[p]) used[p] = 0;
  for (int round = 0; round < PAIRS; round++) begin
    job_c one[$];
    longint doorbell_cycle;
    int pair;
    string what;
    what = $sformatf("%s round %0d", test_name, round);
    one.push_back(list[0]);
    env.load_jobs(one);
    env.set_ring(RING_FAR, 64);
    env.set_irq_enable(2'b11);
    env.stage_job(list[0]);
    env.doorbell(list[0], OKAY, what);
    doorbell_cycle = tbif.cycle;
    wait_held_pair(round, doorbell_cycle + ((round == 0) ? HELD_FROM : 0), pair);
    if (pair < 0) begin
      tb_error($sformatf("%s: no handshake held inside the search unit before the job ended", what
               ));
      return;
    end
    used[pair]++;
    reset_at_held_pair(what, pair, doorbell_cycle, list[1].word(JW_SIZE));
    if (errors > 0) return;
  end

  after.push_back(list[1]);
  env.run_jobs(after, 64, test_name);
  $display("%s: resets at u_order %0d, u_ret %0d, u_seq load %0d, rc %0d, build %0d, pass %0d",
           test_name, used[0], used[1], used[2], used[3], used[4], used[5]);
endtask

localparam longint STREAM_LIMIT = 20_000;

int stream_held_cycles[PAIRS];

always @(posedge clk) begin
  if (tbif.rst_n) begin
    for (int p = 0; p < PAIRS; p++) if (pairs_held[p]) stream_held_cycles[p]++;
  end
end

// The pass stream is never held, because ht_search_seq offers a pass only to an idle core, which
// is ready until it takes it, so it gets no round and is watched instead. Without the cache the
// load stream is held only in reset, because the fetch port takes eight requests and the
// sequencer keeps at most two loads open, but reset clears o_fetch_ready. Its round therefore
// resets in a cycle with a load offered, and the test still fails if it is held outside reset.
function automatic bit stream_reachable(int pair);
  return pair != PAIR_PASS;
endfunction

function automatic bit stream_held_by_reset(int pair);
  return pair == PAIR_LOAD && !CACHE_EN;
endfunction

function automatic bit stream_watched(int pair);
  return !stream_reachable(pair) || stream_held_by_reset(pair);
endfunction

// one round for every pair that can be held, each with the stimulus that holds it: a second job
// behind the first and the write address and data channels stalled for the record stream, read
// data stalled for the recovery stream, and the plain memory of the job bound for the others.
// After every reset the second job of the vector list runs at the same base with other LLRs and
// is checked record for record.
task automatic test_reset_one_cycle_streams(output string why);
  job_c list[$];
  job_c after[$];
  string hit;
  string unheld;
  int rounds;
  load_vector_list(list, why);
  if (why != "") return;
  if (list.size() != 2 || list[0].count() < 4 || list[0].count() > 6) begin
    why = "a job of 4 to 6 candidates and a job to run after the resets are needed";
    return;
  end
  list[0].base = RESET_BASE;
  list[1].base = RESET_BASE;
  after.push_back(list[1]);
  foreach (stream_held_cycles[p]) stream_held_cycles[p] = 0;
  hit = "";
  rounds = 0;
  for (int pair = 0; pair < PAIRS; pair++) begin
    job_c jobs[$];
    longint doorbell_cycle;
    bit held;
    string what;
    if (!stream_reachable(pair)) continue;
    what = $sformatf("%s round %0d", test_name, rounds);
    jobs.push_back(list[0]);
    if (pair == PAIR_REC) begin
      job_c twin;
      twin = new list[0];
      twin.base = RESET_BASE + 40'h10_0000;
      jobs.push_back(twin);
    end

    // stalls break the conditions of the job bound
    env.memory_for_bound();
    env.bound_mode = 1'b0;
    env.load_jobs(jobs);
    env.set_ring(RING_FAR, 64);
    env.set_irq_enable(2'b11);
    if (pair == PAIR_REC) begin
      env.mem.stall[MEM_AW] = 1'b1;
      env.mem.stall[MEM_W]  = 1'b1;
    end
    if (pair == PAIR_RC) env.mem.stall[MEM_R] = 1'b1;
    doorbell_cycle = 0;
    foreach (jobs[k]) begin
      env.stage_job(jobs[k]);
      env.doorbell(jobs[k], OKAY, what);
      if (k == 0) doorbell_cycle = tbif.cycle;
    end

    held = 1'b0;
    while (!held && env.jobs_done == 0 && tbif.cycle - doorbell_cycle < STREAM_LIMIT) begin
      @(negedge clk);
      held = stream_held_by_reset(pair) ? load_offered : pairs_held[pair];
    end
    if (!held) begin
      tb_error($sformatf(
               "%s: %s not %s in the %0d cycles after the doorbell%s",
               what,
               pair_name(
                   pair
               ),
               stream_held_by_reset(
                   pair
               ) ? "offered" : "held",
               tbif.cycle - doorbell_cycle,
               (env.jobs_done != 0) ? ", the job ended first" : ""
               ));
      return;
    end
    reset_at_held_pair(what, pair, doorbell_cycle, list[1].word(JW_SIZE));
    if (errors > 0) return;
    hit = {hit, (rounds == 0) ? "" : ", ", pair_name(pair)};
    rounds++;

    env.memory_for_bound();
    env.run_jobs(after, 64, what);
    if (errors > 0) return;
  end

  unheld = "";
  for (int pair = 0; pair < PAIRS; pair++) begin
    if (!stream_watched(pair)) continue;
    unheld = {unheld, (unheld == "") ? "" : ", ", pair_name(pair)};
    if (stream_held_cycles[pair] != 0)
      tb_error($sformatf(
               "%s held for %0d cycles outside reset, which the test takes as impossible",
               pair_name(
                   pair
               ),
               stream_held_cycles[pair]
               ));
  end
  $display("%s: %0d resets, at %s", test_name, rounds, hit);
  if (unheld != "")
    $display("%s: never held outside reset in the whole test: %s", test_name, unheld);
endtask

// longest job at the memory limits of the job bound
task automatic test_bound48(output string why);
  job_c list[$];
  longint start;
  longint cycles;
  longint limit;
  load_vector_list(list, why);
  if (why != "") return;
  if (list.size() != 1 || list[0].count() != CAND_MAX) begin
    why = $sformatf("%s: one job of %0d candidates is needed", env.vec_path, CAND_MAX);
    return;
  end
  env.memory_for_bound();
  env.mem.latency   = 63;
  env.mem.b_delay   = 63;
  env.reader_period = 4;
  env.reader_batch  = 16;
  env.run_jobs(list, 64, test_name);
  if (!env.jobs[0].done) return;
  start = env.jobs[0].doorbell_cycle;
  if (env.jobs[0].room_cycle > start) start = env.jobs[0].room_cycle;
  cycles = env.jobs[0].done_cycle - start;
  limit  = job_bound(env.jobs[0], env.adaptive_en);
  $display("MEASURE bound48_cycles %0d bound %0d %s", cycles, limit,
           (cycles <= limit) ? "met" : "missed");
  if (limit > 2961 + 23609 * longint'(CAND_MAX))
    tb_error($sformatf("job bound %0d above the bound of %0d candidates", limit, CAND_MAX));
  $display(
      "%s: first read beat at most %0d cycles after its address over %0d bursts, write response at most %0d cycles after the last beat over %0d bursts",
      test_name, lat_read_max, lat_reads, lat_write_max, lat_writes);
  if (env.bound_checked != 1) tb_error($sformatf("%0d jobs held to the bound", env.bound_checked));
  if (lat_read_max > 64 || lat_write_max > 64)
    tb_error("the memory answered later than the conditions of the job bound");
  if (lat_read_max < 63 || lat_write_max < 63)
    tb_error("the memory never answered at the limit of the job bound");
endtask

// monitored DCIs on their candidates
function automatic int monitored_tx(job_c list[$]);
  int n;
  n = 0;
  foreach (list[k]) begin
    foreach (list[k].tx[t]) begin
      bit monitored;
      bit on_cand;
      monitored = 1'b0;
      on_cand   = 1'b0;
      for (int r = 0; r < list[k].rnti_count; r++)
      monitored |= list[k].rnti[r] == list[k].tx[t].rnti;
      foreach (list[k].cand[i]) begin
        on_cand |= int'(list[k].cand[i].first_cce) == list[k].tx[t].first_cce &&
            int'(list[k].cand[i].level) == list[k].tx[t].level &&
            int'(list[k].cand[i].a) == list[k].tx[t].a;
      end
      if (monitored && on_cand) n++;
    end
  end
  return n;
endfunction

// repeated RNTIs
task automatic test_rnti_equal(output string why);
  job_c list[$];
  int wanted;
  load_vector_list(list, why);
  if (why != "") return;
  foreach (list[k]) begin
    if (list[k].sigma != 0.0) begin
      why = $sformatf("%s: job %0d carries noise", env.vec_path, k);
      return;
    end
  end
  wanted = monitored_tx(list);
  env.memory_for_bound();
  env.run_jobs(list, 64, test_name);
  if (env.tx_checked != wanted)
    tb_error($sformatf("%0d of %0d sent DCIs checked against their payload", env.tx_checked, wanted
             ));
  if (env.dup_seen == 0) tb_error("no duplicate record");
endtask

// every level and rate-matching mode
task automatic test_mix48(output string why);
  job_c list[$];
  load_vector_list(list, why);
  if (why != "") return;
  if (list[0].count() != CAND_MAX) begin
    why = $sformatf("%s: job 0 has %0d candidates, %0d are needed", env.vec_path, list[0].count(),
                    CAND_MAX);
    return;
  end
  env.memory_for_bound();
  env.run_jobs(list, 64, test_name);
  if (env.found_seen == 0) tb_error("no found record");
endtask

// run_jobs with the ring elsewhere
task automatic run_jobs_at(job_c list[$], logic [AXI_ADDR_W-1:0] ring_base, int ring, string what);
  longint total;
  total = list_records(list);
  env.load_jobs(list);
  env.set_ring(ring_base, ring);
  env.set_irq_enable(2'b11);
  env.reader_stop  = 1'b0;
  env.service_stop = 1'b0;
  fork
    env.read_ring(total);
    env.irq_service_loop();
  join_none
  foreach (list[k]) begin
    env.wait_free_slot();
    env.stage_job(list[k]);
    env.doorbell(list[k], OKAY, $sformatf("%s job %0d", what, k));
  end
  while (env.g_read < total || env.jobs_done < list.size()) @(posedge clk);
  env.service_stop = 1'b1;
  while (!env.service_idle) @(posedge clk);
  env.wait_cycles(IRQ_MARGIN + 2);
  env.service_irq(1'b1);
  env.check_quiet(what);
  $display(
      "%s: %0d jobs, %0d records, %0d found, %0d duplicates, %0d sent DCIs checked, %0d read bursts, %0d jobs held to the bound",
      what, list.size(), total, env.found_seen, env.dup_seen, env.tx_checked, env.reads_seen,
      env.bound_checked);
endtask

// coresets across the 4 GB and 512 GB lines, ring across the 8 GB line
task automatic test_addr_carry(output string why);
  job_c list[$];
  logic [AXI_ADDR_W-1:0] bases[2];
  logic [AXI_ADDR_W-1:0] lines[2];
  load_vector_list(list, why);
  if (why != "") return;
  if (list.size() != 2) begin
    why = $sformatf("%0d jobs, two are needed", list.size());
    return;
  end
  bases = '{40'h00_FFFF_F9B0, 40'h7F_FFFF_FC00};
  lines = '{40'h01_0000_0000, 40'h80_0000_0000};
  foreach (list[k]) begin
    int cces;
    list[k].base = bases[k];
    plant_job(list[k]);
    cces = list[k].llr.size() / CCE_LLRS;
    if (longint'(bases[k]) + longint'(CCE_BYTES * cces) <= longint'(lines[k])) begin
      why = $sformatf("job %0d ends below %h", k, lines[k]);
      return;
    end
  end
  env.memory_for_bound();
  run_jobs_at(list, 40'h01_FFFF_FFA0, 40, test_name);
endtask

// one-record ring
task automatic test_ring_one(output string why);
  job_c list  [$];
  job_c single[$];
  load_vector_list(list, why);
  if (why != "") return;
  foreach (list[k]) begin
    foreach (list[k].cand[i]) begin
      job_c one;
      one = new list[k];
      one.cand.delete();
      one.cand.push_back(list[k].cand[i]);
      one.llr.delete();
      single.push_back(one);
    end
  end
  env.memory_for_bound();
  env.reader_period = 40;
  env.reader_batch  = 1;
  env.run_jobs(single, 1, test_name);
endtask

// duplicates at 48 candidates
task automatic test_dup48(output string why);
  job_c list[$];
  int want_found[3];
  int want_dup[3];
  load_vector_list(list, why);
  if (why != "") return;
  if (list.size() != 3) begin
    why = $sformatf("%0d jobs, three are needed", list.size());
    return;
  end
  want_found = '{1, 48, 1};
  want_dup   = '{47, 0, 39};
  env.memory_for_bound();
  env.run_jobs(list, 64, test_name);
  foreach (list[k]) begin
    int found;
    int dup;
    found = 0;
    dup   = 0;
    for (
        longint g = env.jobs[k].g_start;
        g < env.jobs[k].g_start + longint'(env.jobs[k].count());
        g++
    ) begin
      if (!env.act_rec.exists(g)) continue;
      if (env.act_rec[g].status == ST_FOUND) found++;
      if (env.act_rec[g].status == ST_DUPLICATE) begin
        dup++;
        if (env.act_rec[g].payload[CAND_W-1:0] != 0)
          tb_error($sformatf(
                   "job %0d record %0d names candidate %0d",
                   k,
                   g - env.jobs[k].g_start,
                   env.act_rec[g].payload[CAND_W-1:0]
                   ));
      end
    end
    if (found != want_found[k] || dup != want_dup[k])
      tb_error($sformatf(
               "job %0d: %0d found and %0d duplicate records, expected %0d and %0d",
               k,
               found,
               dup,
               want_found[k],
               want_dup[k]
               ));
  end
endtask

// invalid candidates among decoded ones
task automatic test_invalid_mix(output string why);
  job_c list[$];
  job_c job;
  int replaced;
  logic [AXI_ADDR_W-1:0] lo;
  load_vector_list(list, why);
  if (why != "") return;
  job = list[0];
  if (job.count() != CAND_MAX) begin
    why = $sformatf("%s: job 0 has %0d candidates, %0d are needed", env.vec_path, job.count(),
                    CAND_MAX);
    return;
  end
  replaced = 0;
  for (int i = 1; i < job.count(); i += 5) begin
    bit carries;
    carries = 1'b0;
    foreach (job.tx[t]) begin
      carries |= job.tx[t].first_cce == int'(job.cand[i].first_cce) &&
          job.tx[t].level == int'(job.cand[i].level) && job.tx[t].a == int'(job.cand[i].a);
    end
    if (carries) continue;
    job.cand[i] = env.bad_cand(replaced);
    replaced++;
  end
  lo = (job.base + AXI_ADDR_W'(CCE_BYTES * 40 + 48)) & ~AXI_ADDR_W'(15);
  env.mem.add_read_error(lo, lo + 15, DECERR);
  env.mark_cce_errors(job, lo, lo + 15);
  $display("%s: %0d candidates made invalid, read error at %h", test_name, replaced, lo);
  if (replaced < 8) begin
    why = $sformatf("only %0d candidates could be made invalid", replaced);
    return;
  end
  env.memory_for_bound();
  env.run_jobs(list, 64, test_name);
  if (!env.jobs[0].exp_error) tb_error("job 0 expects no ERROR");
endtask

// long stalls of each memory channel in turn
task automatic test_channel_stalls(output string why);
  job_c list[$];
  bit stalling;
  int stall_count;
  int held[MEM_CHANNELS];
  string names[MEM_CHANNELS];
  string text;
  int unsigned r;
  load_vector_list(list, why);
  if (why != "") return;
  names = '{"AR", "R", "AW", "W", "B"};
  foreach (held[c]) held[c] = 0;
  r = env.seed * 32'd2246822519 + 32'd5;
  env.mem.latency = 40;
  env.mem.set_low_pct(30);
  env.mem.low_run_max = 0;
  env.mem.b_delay = 4;
  env.reader_period = 50;
  env.reader_batch = 6;
  stalling = 1'b1;
  stall_count = 0;
  fork
    while (stalling) begin
      int channel;
      int cycles;
      env.wait_cycles(int'(rand_range(r, 200, 3000)));
      if (!stalling) break;
      channel = stall_count % MEM_CHANNELS;
      stall_count++;
      cycles = int'(rand_range(r, 500, 6000));
      env.mem.low_pct[channel] = 100;
      env.wait_cycles(cycles);
      env.mem.low_pct[channel] = 30;
      held[channel]++;
    end
  join_none
  env.run_jobs(list, 64, test_name);
  stalling = 1'b0;
  text = "";
  foreach (held[c]) text = {text, $sformatf(" %s %0d", names[c], held[c])};
  $display("%s: stalls by channel%s", test_name, text);
  foreach (held[c]) begin
    if (held[c] == 0) tb_error($sformatf("the %s channel was never stalled", names[c]));
  end
endtask

// unaligned candidates
task automatic test_unaligned(output string why);
  job_c list[$];
  job_c quiet[$];
  int unaligned;
  int wanted;
  load_vector_list(list, why);
  if (why != "") return;
  unaligned = 0;
  foreach (list[k]) begin
    foreach (list[k].cand[i]) begin
      if (int'(list[k].cand[i].first_cce) % int'(list[k].cand[i].level) != 0) unaligned++;
    end
    if (list[k].sigma == 0.0) quiet.push_back(list[k]);
  end
  wanted = monitored_tx(quiet);
  if (unaligned < 10 || wanted == 0) begin
    why = $sformatf("%s: %0d unaligned candidates and %0d noiseless DCIs", env.vec_path, unaligned,
                    wanted);
    return;
  end
  env.memory_for_bound();
  env.run_jobs(list, 64, test_name);
  $display("%s: %0d unaligned candidates", test_name, unaligned);
  if (env.tx_checked != wanted)
    tb_error($sformatf(
             "%0d of %0d noiseless DCIs checked against their payload", env.tx_checked, wanted));
endtask

// short jobs at the memory limits of the job bound, where its constant term counts most
task automatic test_bound_small(output string why);
  job_c list[$];
  job_c short_jobs[$];
  int sizes[$];
  int next;
  load_vector_list(list, why);
  if (why != "") return;
  if (list.size() != 1 || list[0].count() < 10) begin
    why = $sformatf("%s: one job of at least 10 candidates is needed", env.vec_path);
    return;
  end

  // the last candidates of the job, which are its longest, one, one, two and three at a time
  sizes = '{1, 1, 2, 3};
  next  = list[0].count() - 1;
  foreach (sizes[j]) begin
    job_c part;
    part = new list[0];
    part.cand.delete();
    part.llr.delete();
    for (int i = 0; i < sizes[j]; i++) begin
      part.cand.push_back(list[0].cand[next]);
      next--;
    end
    short_jobs.push_back(part);
  end
  env.memory_for_bound();
  env.mem.latency   = 63;
  env.mem.b_delay   = 63;
  env.reader_period = 4;
  env.reader_batch  = 16;
  env.run_jobs(short_jobs, 64, test_name);
  foreach (env.jobs[k]) begin
    longint start;
    start = env.jobs[k].doorbell_cycle;
    if (env.jobs[k].room_cycle > start) start = env.jobs[k].room_cycle;
    if (k > 0 && env.jobs[k-1].done_cycle > start) start = env.jobs[k-1].done_cycle;
    $display("MEASURE bound_small job %0d of %0d candidates: %0d cycles, bound %0d", k,
             env.jobs[k].count(), env.jobs[k].done_cycle - start, job_bound(env.jobs[k],
                                                                            env.adaptive_en));
  end
  if (env.bound_checked != short_jobs.size())
    tb_error($sformatf("%0d of %0d jobs held to the bound", env.bound_checked, short_jobs.size()));
  if (lat_read_max < 63 || lat_read_max > 64 || lat_write_max < 63 || lat_write_max > 64)
    tb_error($sformatf(
             "memory latencies %0d and %0d, the test needs 63 or 64", lat_read_max, lat_write_max));
endtask

task automatic run_system_test(string name, output bit handled, output string why);
  handled = 1'b1;
  why = "";
  env.reader_hold = 1'b0;
  case (name)
    "ring_full_jobs": test_ring_full_jobs(why);
    "queue_depths": test_queue_depths(why);
    "ring_moves": test_ring_moves(why);
    "both_errors": test_both_errors(why);
    "reset_mid_job": test_reset_mid_job(why);
    "reset_one_cycle": test_reset_one_cycle(why);
    "reset_one_cycle_streams": test_reset_one_cycle_streams(why);
    "bound48": test_bound48(why);
    "bound_small": test_bound_small(why);
    "rnti_equal": test_rnti_equal(why);
    "mix48": test_mix48(why);
    "addr_carry": test_addr_carry(why);
    "ring_one": test_ring_one(why);
    "dup48": test_dup48(why);
    "invalid_mix": test_invalid_mix(why);
    "channel_stalls": test_channel_stalls(why);
    "unaligned": test_unaligned(why);
    default: begin
      if (name.len() > 5 && name.substr(0, 4) == "soak_") env.test_random(why);
      else handled = 1'b0;
    end
  endcase
  if (handled && why == "" && errors == 0 && !REF_MODEL) why = "no reference model";
endtask
