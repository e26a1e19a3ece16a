// decode tests: jobs from vector files or made here, records checked against the reference
// model and every noiseless dci against its payload

bit reader_hold;
longint measured_cycles;

// a job of noise on a 32-CCE coreset, candidates on level boundaries
function job_c noise_job(int count, logic [AXI_ADDR_W-1:0] base, int nseed, real sigma = 1.0);
  job_c job;
  int unsigned r;
  int levels[5];
  levels = '{1, 2, 4, 8, 16};
  r = 32'(nseed) * 32'd7919 + 32'd13;
  job = new();
  job.name = $sformatf("noise job, seed %0d", nseed);
  job.base = base;
  job.rnti_count = int'(rand_range(r, 1, 4));
  for (int i = 0; i < RNTI_MAX; i++) job.rnti[i] = 16'(rand_range(r, 1, 16'hFFFE));
  job.sigma = sigma;
  job.scale = 4.0;
  job.nseed = nseed;
  job.has_noise = 1'b1;
  for (int i = 0; i < count; i++) begin
    int level;
    int a_max;
    level = levels[rand_range(r, 0, 4)];
    a_max = (CCE_LLRS * level - CRC_W < A_MAX) ? CCE_LLRS * level - CRC_W : A_MAX;
    job.cand.push_back(
        make_cand(
        level * int'(rand_range(r, 0, 32 / level - 1)), level, int'(rand_range(r, A_MIN, a_max))));
  end
  plant_job(job);
  return job;
endfunction

// coresets into memory. A job whose buffer overlaps an earlier one with other LLRs is
// moved up by whole megabytes, which keeps its offset inside the 4 KB page
task load_jobs(job_c list[$]);
  logic [7:0] seen[logic [AXI_ADDR_W-1:0]];
  ref_cover_clear();
  foreach (list[k]) begin
    int cces;
    if (list[k].llr.size() == 0) plant_job(list[k]);
    cces = list[k].llr.size() / CCE_LLRS;
    for (int j = 0; j < k; j++) begin
      longint lo;
      longint hi;
      lo = longint'(list[j].base);
      hi = lo + longint'(list[j].llr.size() / CCE_LLRS * CCE_BYTES);
      if (longint'(list[k].base) < hi && longint'(list[k].base) + longint'(cces * CCE_BYTES) > lo)
      begin
        logic [AXI_ADDR_W-1:0] moved;
        moved = list[k].base + 40'h10_0000 * AXI_ADDR_W'(k);
        tb_note($sformatf("job %0d at %h overlaps job %0d, moved to %h", k, list[k].base, j, moved
                ));
        list[k].base = moved;
      end
    end
    for (int c = 0; c < cces; c++) begin
      logic [CCE_BYTES*8-1:0] bits;
      for (int j = 0; j < CCE_LLRS; j++) bits[LLR_IN_W*j+:LLR_IN_W] = list[k].llr[CCE_LLRS*c+j];
      for (int b = 0; b < CCE_BYTES; b++) begin
        logic [AXI_ADDR_W-1:0] addr;
        addr = list[k].base + AXI_ADDR_W'(CCE_BYTES * c + b);
        if (seen.exists(addr) && seen[addr] != bits[8*b+:8]) begin
          tb_error($sformatf("jobs %0d and an earlier one put different LLRs at %h", k, addr));
          return;
        end
        if (addr >= RING_FAR && addr < RING_FAR + 40'h10_0000) begin
          tb_error($sformatf("job %0d coreset overlaps the ring at %h", k, addr));
          return;
        end
        seen[addr] = bits[8*b+:8];
        mem.poke(addr, bits[8*b+:8]);
      end
    end
    expect_job(list[k]);
  end
endtask

task wait_free_slot();
  logic [31:0] status;
  forever begin
    reg_read(REG_STATUS, status);
    if (status[2:0] < 3'(SLOTS)) return;
    wait_cycles(32);
  end
endtask

// stage every job as soon as a slot is free, read the ring and serve the interrupt
task run_jobs(job_c list[$], int ring, string what);
  longint total;
  total = 0;
  foreach (list[k]) total += list[k].count();
  load_jobs(list);
  set_ring(RING_FAR, ring);
  set_irq_enable(2'b11);
  reader_stop  = 1'b0;
  service_stop = 1'b0;
  fork
    begin
      while (reader_hold) @(posedge vif.clk);
      read_ring(total);
    end
    irq_service_loop();
  join_none
  foreach (list[k]) begin
    wait_free_slot();
    stage_job(list[k]);
    doorbell(list[k], OKAY, $sformatf("%s job %0d", what, k));
  end
  while (g_read < total || jobs_done < list.size()) @(posedge vif.clk);
  service_stop = 1'b1;
  while (!service_idle) @(posedge vif.clk);
  wait_cycles(IRQ_MARGIN + 2);
  service_irq(1'b0);
  check_quiet(what);

  // statistics of the last job
  if (list[list.size()-1].exp_known) begin
    job_stats_t want;
    want = list[list.size()-1].exp_stats;
    reg_expect(REG_STAT_PASSES, want.passes, {what, ": STAT_PASSES of the last job"});
    reg_expect(REG_STAT_RERUNS, want.reruns, {what, ": STAT_RERUNS of the last job"});
    reg_expect(REG_STAT_ABORTS, want.aborts, {what, ": STAT_ABORTS of the last job"});
    reg_expect(REG_STAT_DEPTH, want.depth, {what, ": STAT_DEPTH of the last job"});
    stats_checked++;
  end
  $display(
      "%s: %0d jobs, %0d records, %0d found, %0d duplicates, %0d sent DCIs checked, %0d read bursts, at most %0d open, %0d jobs held to the bound",
      what, list.size(), total, found_seen, dup_seen, tx_checked, reads_seen, max_reads_open,
      bound_checked);
  $display("%s: model, %s", what, ref_cover_text(1'b0));
  $display("%s: model, %s", what, ref_cover_text(1'b1));
endtask

// memory that keeps to the conditions of the job bound, with random gaps
task memory_for_bound();
  mem.latency = 40;
  mem.set_low_pct(50);
  mem.low_run_max = 1;
  mem.b_delay = 2;
  bound_mode = 1'b1;
endtask

task load_vectors(output job_c list[$], output string why);
  why = "";
  list.delete();
  if (vec_path == "") begin
    why = "no vector file given (+VEC)";
    return;
  end
  if (!read_vectors(vec_path, list, why)) return;
endtask

task test_vectors(int check, output string why);
  job_c list[$];
  load_vectors(list, why);
  if (why != "") return;
  memory_for_bound();
  run_jobs(list, 64, test_name);
  case (check)
    CHECK_NO_FOUND: begin
      if (found_seen != 0 || dup_seen != 0)
        tb_error($sformatf("%0d found and %0d duplicate records on noise", found_seen, dup_seen));
    end
    CHECK_ALL_NOT_FOUND: begin
      foreach (act_rec[g])
      if (act_rec[g].status != ST_NOT_FOUND)
        tb_error($sformatf("record %0d: %s, every candidate should fail", g, rec_str(act_rec[g])));
      foreach (list[k]) begin
        foreach (list[k].exp_rec[i]) begin
          if (list[k].exp_rec[i].status != ST_NOT_FOUND)
            tb_error($sformatf(
                     "job %0d candidate %0d: the reference model gives %s, every candidate should fail",
                     k,
                     i,
                     rec_str(
                         list[k].exp_rec[i]
                     )
                     ));
        end
      end
      if (act_rec.size() == 0) tb_error("no record read back");
    end
    CHECK_DUPLICATE: begin
      if (dup_seen == 0) tb_error("no duplicate record on overlapping candidates");
    end
    default: ;
  endcase
endtask

// two jobs back to back with the write channels mostly stalled
task test_jobs2(output string why);
  job_c list[$];
  load_vectors(list, why);
  if (why != "") return;
  if (list.size() < 2) begin
    why = $sformatf("%s holds %0d job, two are needed", vec_path, list.size());
    return;
  end
  mem.latency = 40;
  mem.set_low_pct(50);
  mem.low_pct[2] = 75;
  mem.low_pct[3] = 75;
  mem.low_pct[4] = 60;
  mem.b_delay = 12;
  run_jobs(list, 64, test_name);
endtask

// two 48-candidate jobs on a 64-record ring, read slowly
task test_ring_two48(output string why);
  job_c list[$];
  why = "";
  if (vec_path != "") begin
    load_vectors(list, why);
    if (why != "") return;
  end else begin
    list.push_back(noise_job(48, 40'h00_0020_0000, 11));
    list.push_back(noise_job(48, 40'h00_0030_0000, 12));
  end
  if (list.size() != 2 || list[0].count() != 48 || list[1].count() != 48) begin
    why = "two jobs of 48 candidates are needed";
    return;
  end
  memory_for_bound();
  reader_period = 300;
  reader_batch  = 4;
  run_jobs(list, 64, test_name);
endtask

// the second job waits until software frees ring space
task test_ring_wait(output string why);
  job_c list[$];
  logic [31:0] status;
  why = "";
  list.push_back(noise_job(40, 40'h00_0020_0000, 21));
  list.push_back(noise_job(16, 40'h00_0030_0000, 22));
  memory_for_bound();
  reader_hold = 1'b1;
  fork
    run_jobs(list, 48, test_name);
    begin
      while (jobs_done < 1 || jobs.size() < 2) @(posedge vif.clk);
      wait_cycles(500);
      reg_read(REG_STATUS, status);
      if (status[4:0] != 5'b10001)
        tb_error($sformatf("STATUS %08h with the second job short of ring room", status));
      if (g_issued != 40) tb_error("second job wrote records with no ring room");
      reader_hold = 1'b0;
    end
  join
  if (jobs[1].room_cycle < 0 || jobs[1].done_cycle < jobs[1].room_cycle)
    tb_error("second job finished before ring room was given");
endtask

// a read error on one CCE: its candidates get bus-error records, the rest are decoded
task test_bus_error(output string why);
  job_c list[$];
  job_c job;
  int cce;
  logic [AXI_ADDR_W-1:0] lo;
  int errored;
  int decoded;
  load_vectors(list, why);
  if (why != "") return;
  job = list[0];
  cce = int'(job.cand[job.count()/2].first_cce);
  lo  = (job.base + AXI_ADDR_W'(CCE_BYTES * cce + 32)) & ~AXI_ADDR_W'(15);
  mem.add_read_error(lo, lo + 15, (seed % 2 == 0) ? SLVERR : DECERR);
  mark_cce_errors(job, lo, lo + 15);
  errored = 0;
  decoded = 0;
  foreach (job.cand[i]) begin
    bit hit;
    hit = 1'b0;
    for (
        int c = int'(job.cand[i].first_cce);
        c < int'(job.cand[i].first_cce) + int'(job.cand[i].level);
        c++
    )
    hit |= job.cce_error[c];
    if (hit) errored++;
    else if (cand_is_valid(job.cand[i])) decoded++;
  end
  $display("bus_error: read error on CCE %0d of job 0, %0d candidates hit, %0d decoded", cce,
           errored, decoded);
  if (errored == 0 || decoded == 0) begin
    why = $sformatf("%s: CCE %0d leaves %0d candidates hit and %0d decoded", vec_path, cce, errored,
                    decoded);
    return;
  end
  memory_for_bound();
  run_jobs(list, 64, test_name);
  if (mem.rd_err_beats == 0) tb_error("the errored beat was never fetched");
  if (!jobs[0].exp_error) tb_error("job with a read error expects no ERROR");
endtask

// random jobs from a vector file with random memory, host and reader timing
task test_random(output string why);
  job_c list[$];
  int unsigned r;
  int largest;
  load_vectors(list, why);
  if (why != "") return;
  r = seed * 32'd2654435761 + 32'd77;
  mem.latency = int'(rand_range(r, 1, 100));
  mem.set_low_pct(int'(rand_range(r, 0, 75)));
  mem.low_pct[4] = int'(rand_range(r, 0, 75));
  mem.b_delay = int'(rand_range(r, 0, 20));
  host.configure(seed, int'(rand_range(r, 0, 3)));
  reader_period = int'(rand_range(r, 1, 200));
  reader_batch = int'(rand_range(r, 1, 16));
  largest = 1;
  foreach (list[k]) if (list[k].count() > largest) largest = list[k].count();
  $display("random: latency %0d, ready low %0d%%, reader every %0d cycles by %0d", mem.latency,
           mem.low_pct[0], reader_period, reader_batch);
  run_jobs(list, int'(rand_range(r, largest, 128)), test_name);
endtask

// cycles from doorbell to done for the 36-candidate job
task test_target36(output string why, input bit check_cycles = 1'b1,
                   input bit report_defaults = 1'b0);
  job_c list[$];
  load_vectors(list, why);
  if (why != "") return;
  mem.latency = 40;
  mem.set_low_pct(50);
  mem.low_run_max = 0;
  reader_period = 4;
  reader_batch = 16;
  run_jobs(list, 64, test_name);
  if (!jobs[0].done) begin
    tb_error("target36: the job never finished");
    return;
  end
  measured_cycles = jobs[0].done_cycle - jobs[0].doorbell_cycle;
  $display("MEASURE target36_cycles %0d target 22000 %s", measured_cycles,
           (measured_cycles <= 22_000) ? "met" : "missed");

  // the same job with every line word left to its default, reported beside the figure
  if (report_defaults) begin
    bit written;
    written = 1'b0;
    foreach (list[0].line_given[w]) written |= list[0].line_given[w];
    if (written) begin
      job_c plain[$];
      job_c copy;
      copy = new list[0];
      foreach (copy.line_given[w]) copy.line_given[w] = 1'b0;
      plain.push_back(copy);
      run_jobs(plain, 64, {test_name, " with the default line words"});
      if (jobs[0].done)
        $display("MEASURE target36_defaults_cycles %0d, reported, not judged",
                 jobs[0].done_cycle - jobs[0].doorbell_cycle);
    end
  end
  if (check_cycles && measured_cycles > 22_000)
    tb_error($sformatf("target36: %0d cycles, target 22000", measured_cycles));
endtask

// mean fraction of flops clocked per cycle over the 36-candidate job, from the clock enables
task test_enable_fraction(output string why);
  longint start;
  longint stop;
  longint cycles;
  longint ungated;
  real fraction;
  bit sampling;
  bit sampled;
  sampling = 1'b1;
  fork
    while (sampling) begin
      @(negedge vif.clk);
      ht_tb_gates_pkg::sample (vif.cycle);
    end
  join_none
  // the cycle target is judged by target36 alone
  test_target36(why, 1'b0);
  sampling = 1'b0;
  if (why != "") return;
  start = jobs[0].doorbell_cycle;
  stop = jobs[0].done_cycle;
  cycles = stop - start;
  ungated = ht_tb_gates_pkg::SYNTH_FLOPS - ht_tb_gates_pkg::gated_flops;
  $display(
      "enable_fraction: %0d clock gates, %0d with no flop count, %0d gated flops, %0d in synthesis",
      ht_tb_gates_pkg::gates, ht_tb_gates_pkg::gates_unsized, ht_tb_gates_pkg::gated_flops,
      ht_tb_gates_pkg::SYNTH_FLOPS);
  sampled = ht_tb_gates_pkg::enabled_at.exists(start) && ht_tb_gates_pkg::enabled_at.exists(stop);
  if (!sampled || cycles <= 0) begin
    why = $sformatf("no enable samples for cycles %0d to %0d", start, stop);
    return;
  end
  if (ungated < 0) begin
    why = $sformatf(
        "%0d gated flops, more than the %0d of synthesis",
        ht_tb_gates_pkg::gated_flops,
        ht_tb_gates_pkg::SYNTH_FLOPS
    );
    return;
  end
  fraction = real'(ht_tb_gates_pkg::enabled_at[stop] - ht_tb_gates_pkg::enabled_at[start]
      + cycles * ungated)
      / (real'(cycles) * real'(ht_tb_gates_pkg::SYNTH_FLOPS));
  $display("MEASURE enable_fraction %0.2f%% over %0d cycles", 100.0 * fraction, cycles);
  if (fraction >= 0.25)
    why = $sformatf("%0.2f%% of flops enabled per cycle, target under 25%%", 100.0 * fraction);
endtask

// noise jobs, then DCI jobs, with the line words that software writes for their SNR
task test_noise_line(output string why);
  job_c noise[$];
  job_c sent[$];
  string sent_path;
  int noise_records;
  int tx_count;
  int aborted;
  load_vectors(noise, why);
  if (why != "") return;
  if (!$value$plusargs("VEC2=%s", sent_path)) begin
    why = "no vector file of DCIs given (+VEC2)";
    return;
  end
  if (!read_vectors(sent_path, sent, why)) return;
  noise_records = 0;
  foreach (noise[k]) begin
    if (noise[k].tx.size() != 0) begin
      why = $sformatf("%s: job %0d carries a DCI", vec_path, k);
      return;
    end
    noise_records += noise[k].count();
  end
  tx_count = 0;
  foreach (sent[k]) tx_count += sent[k].tx.size();
  if (tx_count == 0) begin
    why = $sformatf("%s: no DCI sent", sent_path);
    return;
  end
  foreach (noise[k]) table_lines(noise[k]);
  foreach (sent[k]) table_lines(sent[k]);
  memory_for_bound();

  // noise: every record not found and ended on the line
  run_jobs(noise, 64, {test_name, " noise"});
  aborted = 0;
  foreach (act_rec[g]) begin
    if (act_rec[g].status != ST_NOT_FOUND || !act_rec[g].aborted)
      tb_error($sformatf("noise record %0d not ended on the line: %s", g, rec_str(act_rec[g])));
    else aborted++;
  end
  if (aborted != noise_records)
    tb_error($sformatf("%0d of %0d noise records read back aborted", aborted, noise_records));
  $display("%s noise: %0d of %0d records aborted, STAT_ABORTS %0d STAT_DEPTH %0d", test_name,
           aborted, noise_records, noise[noise.size()-1].exp_stats.aborts,
           noise[noise.size()-1].exp_stats.depth);

  // DCIs under noise: each still found with its payload
  sent_noisy = 1'b1;
  tx_checked = 0;
  run_jobs(sent, 64, {test_name, " dci"});
  if (tx_checked != tx_count)
    tb_error($sformatf("%0d of %0d sent DCIs checked against their payload", tx_checked, tx_count));
  $display("%s dci: %0d sent DCIs found, STAT_ABORTS %0d STAT_DEPTH %0d", test_name, tx_checked,
           sent[sent.size()-1].exp_stats.aborts, sent[sent.size()-1].exp_stats.depth);
endtask

// every node class and both abort kinds at each list size the build decodes, according to the model
function void expect_model_events(string what, string names[$]);
  for (int list8 = 0; list8 < 2; list8++) begin
    bit decoded;
    decoded = list8[0] || adaptive_en;
    foreach (names[n]) begin
      int unsigned count;
      count = ref_count(list8[0], names[n]);
      if (decoded && count == 0)
        tb_error($sformatf(
                 "%s: the model decodes no %s at list size %0d", what, names[n], list8 ? LIST : 2));
      if (!decoded && count != 0)
        tb_error($sformatf(
                 "%s: the model decodes %s at list size 2 without the adaptive list", what, names[n]
                 ));
    end
  end
endfunction

// records of the model in decode order, which is job order when every candidate sits in one window
task test_node_mix(output string why);
  job_c list[$];
  int pattern;
  int rerun_next;
  load_vectors(list, why);
  if (why != "") return;
  foreach (list[k]) begin
    foreach (list[k].cand[i]) begin
      if (list[k].cand[i].first_cce[7:4] != list[k].cand[0].first_cce[7:4]) begin
        why = $sformatf("%s: job %0d spans more than one window", vec_path, k);
        return;
      end
    end
  end
  memory_for_bound();
  run_jobs(list, 64, test_name);
  expect_model_events(test_name, '{"rate0", "rate1", "rep", "spc", "crc_abort", "line_abort"});

  // a rerun with the next candidate behind it, and list-2 and list-8 passes on neighbours
  pattern = 0;
  rerun_next = 0;
  foreach (list[k]) begin
    record_t r[$];
    r = list[k].exp_rec;
    for (int i = 0; i < r.size(); i++) begin
      if (!adaptive_en && r[i].reran)
        tb_error($sformatf("job %0d candidate %0d: rerun without the adaptive list", k, i));
      if (r[i].reran && i + 1 < r.size() && r[i+1].status inside {ST_NOT_FOUND, ST_FOUND, ST_DUPLICATE})
        rerun_next++;
      if (i > 0 && i + 1 < r.size() && r[i].reran && !r[i-1].reran && !r[i+1].reran &&
          r[i-1].status inside {ST_NOT_FOUND, ST_FOUND, ST_DUPLICATE} &&
          r[i+1].status inside {ST_NOT_FOUND, ST_FOUND, ST_DUPLICATE})
        pattern++;
    end
  end
  $display("%s: %0d reruns followed by a decoded candidate, %0d list-2, list-8, list-2 runs",
           test_name, rerun_next, pattern);
  if (adaptive_en && (rerun_next == 0 || pattern == 0))
    tb_error("node_mix: no rerun between candidates decoded at list size 2 in the model records");
endtask

// equal metrics inside rate-1 and SPC nodes on zero LLRs, equal magnitudes on noiseless DCIs
task test_node_ties(output string why);
  job_c list[$];
  load_vectors(list, why);
  if (why != "") return;
  foreach (list[k]) begin
    if (list[k].sigma != 0.0) begin
      why = $sformatf("%s: job %0d carries noise", vec_path, k);
      return;
    end
  end
  memory_for_bound();
  run_jobs(list, 64, test_name);
  expect_model_events(test_name, '{"rate1", "spc", "node_tie", "rank_tie"});
endtask

// every line word written by some job, and every word that the build uses changes a record of
// the model when it is left unwritten
task test_line_words(output string why);
  job_c list[$];
  bit written[LINES];
  bit observed[LINES];
  string text;
  load_vectors(list, why);
  if (why != "") return;
  foreach (written[w]) begin
    written[w]  = 1'b0;
    observed[w] = 1'b0;
  end
  memory_for_bound();
  run_jobs(list, 64, test_name);
  foreach (list[k]) begin
    for (int w = 0; w < LINES; w++) begin
      job_c other;
      if (!list[k].line_given[w]) continue;
      written[w] = 1'b1;
      other = new list[k];
      other.line_given[w] = 1'b0;
      expect_job(other);
      foreach (other.exp_rec[i]) if (other.exp_rec[i] != list[k].exp_rec[i]) observed[w] = 1'b1;
    end
  end
  text = "";
  for (int w = 0; w < LINES; w++) begin
    bit used;
    used = (w >= LEVELS) || adaptive_en;
    text = {text, $sformatf(" %0d:%0d", w, observed[w])};
    if (!written[w]) tb_error($sformatf("line word %0d written by no job", w));
    else if (used && !observed[w])
      tb_error($sformatf("line word %0d changes no record of the model", w));
    else if (!used && observed[w])
      tb_error($sformatf("list-2 line word %0d changes a record without the adaptive list", w));
  end
  $display("%s: line words that change a record of the model%s", test_name, text);
endtask

task run_decode_test(string name, output bit handled, output string why);
  handled = 1'b1;
  why = "";
  reader_hold = 1'b0;
  case (name)
    "smoke", "levels", "ratematch", "equal_ke": test_vectors(CHECK_NONE, why);
    "noise_only": test_vectors(CHECK_NO_FOUND, why);
    "crc_fail": test_vectors(CHECK_ALL_NOT_FOUND, why);
    "overlap": test_vectors(CHECK_DUPLICATE, why);
    "jobs2": test_jobs2(why);
    "ring_two48": test_ring_two48(why);
    "ring_wait": test_ring_wait(why);
    "bus_error": test_bus_error(why);
    "target36":
    test_target36(why, !$test$plusargs("NO_CYCLE_TARGET"), !$test$plusargs("NO_CYCLE_TARGET"));
    "enable_fraction": test_enable_fraction(why);
    "node_mix": test_node_mix(why);
    "node_ties": test_node_ties(why);
    "line_words": test_line_words(why);
    "neighbour_rnti": test_vectors(CHECK_ALL_NOT_FOUND, why);
    "noise_line": test_noise_line(why);
    default: begin
      if (name.len() > 7 && name.substr(0, 6) == "random_") test_random(why);
      else handled = 1'b0;
    end
  endcase
  if (handled && why == "" && errors == 0 && !REF_MODEL) why = "no reference model";
endtask
