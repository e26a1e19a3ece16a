// fetches of every CCE of a job, counted on the beats that lie wholly inside the CCE
function void count_fetches(job_c job, int k, output int fetched[256]);
  foreach (fetched[c]) begin
    logic [AXI_ADDR_W-1:0] first;
    logic [AXI_ADDR_W-1:0] last;
    logic [AXI_ADDR_W-1:0] beat;
    first = job.base + AXI_ADDR_W'(CCE_BYTES * c);
    last = first + AXI_ADDR_W'(CCE_BYTES - 1);
    beat = (first + AXI_ADDR_W'(AXI_STRB_W - 1)) & ~AXI_ADDR_W'(AXI_STRB_W - 1);
    fetched[c] = -1;
    while (beat + AXI_ADDR_W'(AXI_STRB_W - 1) <= last) begin
      int reads;
      reads = beat_reads.exists(beat) ? beat_reads[beat] : 0;
      if (fetched[c] < 0) fetched[c] = reads;
      else if (reads != fetched[c])
        tb_error($sformatf(
                 "job %0d CCE %0d: beat at %h read %0d times, an earlier beat of the CCE %0d times",
                 k,
                 c,
                 beat,
                 reads,
                 fetched[c]
                 ));
      beat += AXI_ADDR_W'(AXI_STRB_W);
    end
  end
endfunction

// with the cache every CCE of a decoded candidate once, without it once per candidate
function void expected_fetches(job_c job, output int want[256]);
  foreach (want[c]) want[c] = 0;
  foreach (job.cand[i]) begin
    if (cand_is_valid(job.cand[i])) begin
      for (
          int c = int'(job.cand[i].first_cce);
          c < int'(job.cand[i].first_cce) + int'(job.cand[i].level);
          c++
      ) begin
        if (cache_en) want[c] = 1;
        else want[c]++;
      end
    end
  end
endfunction

function void check_fetches(job_c list[$]);
  int fetched[$][256];
  int spans[$];
  string rule;
  rule = cache_en ? "cache built in, every CCE once" : "no cache, every candidate its own CCEs";

  // per CCE against the build's rule
  foreach (list[k]) begin
    int got[256];
    int want[256];
    int total;
    int want_total;
    int bad;
    count_fetches(list[k], k, got);
    expected_fetches(list[k], want);
    total = 0;
    want_total = 0;
    bad = -1;
    foreach (got[c]) begin
      total += got[c];
      want_total += want[c];
      if (bad < 0 && got[c] != want[c]) bad = c;
    end
    $display("%s: job %0d fetched %0d CCEs, expected %0d (%s)", test_name, k, total, want_total,
             rule);
    if (total != want_total)
      tb_error($sformatf("job %0d: %0d CCEs fetched, expected %0d", k, total, want_total));
    else if (bad >= 0)
      tb_error($sformatf(
               "job %0d: CCE %0d fetched %0d times, expected %0d", k, bad, got[bad], want[bad]));
    fetched.push_back(got);
    spans.push_back(list[k].llr.size() / CCE_LLRS);
  end

  // a beat shared by two CCEs is read for either of them, and no other beat is read
  foreach (beat_reads[beat]) begin
    int owner;
    owner = -1;
    foreach (list[k]) begin
      if (beat >= list[k].base && beat < list[k].base + AXI_ADDR_W'(CCE_BYTES * spans[k]))
        owner = k;
    end
    if (owner < 0) begin
      tb_error($sformatf("beat at %h read %0d times, outside every CORESET", beat, beat_reads[beat]
               ));
    end else begin
      int offset;
      int low;
      int high;
      int most;
      offset = int'(beat - list[owner].base);
      low = offset / CCE_BYTES;
      high = (offset + AXI_STRB_W - 1) / CCE_BYTES;
      if (high >= spans[owner]) high = spans[owner] - 1;
      most = fetched[owner][low] + ((high != low) ? fetched[owner][high] : 0);
      if (beat_reads[beat] > most || beat_reads[beat] < fetched[owner][low] ||
          beat_reads[beat] < fetched[owner][high])
        tb_error($sformatf(
                 "job %0d: beat at %h (CCEs %0d to %0d) read %0d times, its CCEs fetched %0d and %0d times",
                 owner,
                 beat,
                 low,
                 high,
                 beat_reads[beat],
                 fetched[owner][low],
                 fetched[owner][high]
                 ));
    end
  end
endfunction

// every job held to the bound, and the protocol checker bound, sampling and evaluating
function void require_checks(int job_count);
  if (!bound_mode || bound_checked != job_count)
    tb_error($sformatf("%0d of %0d jobs held to the job bound", bound_checked, job_count));
  if (checker_cycles == 0 || checker_passes == 0)
    tb_error($sformatf(
             "protocol checker idle: %0d cycles sampled, %0d assertion passes",
             checker_cycles,
             checker_passes
             ));
  if (checker_reads != reads_seen)
    tb_error($sformatf(
             "protocol checker saw %0d read bursts, the port monitor %0d", checker_reads, reads_seen
             ));
endfunction

task test_cce_fetch_count(output string why);
  job_c list[$];
  load_vectors(list, why);
  if (why != "") return;
  foreach (list[k]) begin
    foreach (list[k].cand[i]) begin
      int level;
      level = int'(list[k].cand[i].level);
      if (!cand_is_valid(list[k].cand[i])) continue;
      if (int'(list[k].cand[i].first_cce) % level != 0) begin
        why = $sformatf("%s: job %0d candidate %0d is not aligned to its level", vec_path, k, i);
        return;
      end
    end
  end
  memory_for_bound();
  beat_reads.delete();
  run_jobs(list, 64, test_name);
  check_fetches(list);
  require_checks(list.size());
endtask

// two sizes on the same level-16 CCEs followed by a candidate of the next window
function bit review_shape(job_c job);
  foreach (job.cand[i]) begin
    for (int j = i + 1; j < job.count(); j++) begin
      if (job.cand[i].level == LEVEL_W'(16) && job.cand[j].level == LEVEL_W'(16) &&
          job.cand[i].first_cce == job.cand[j].first_cce && job.cand[i].a != job.cand[j].a) begin
        foreach (job.cand[n]) begin
          if (job.cand[n].first_cce[7:4] == job.cand[i].first_cce[7:4] + 4'd1) return 1'b1;
        end
      end
    end
  end
  return 1'b0;
endfunction

task test_cache_review(output string why);
  job_c list[$];
  load_vectors(list, why);
  if (why != "") return;
  foreach (list[k]) begin
    if (!review_shape(list[k])) begin
      why = $sformatf(
          "%s: job %0d has no two sizes on level-16 CCEs with a candidate in the next window",
          vec_path,
          k
      );
      return;
    end
  end

  // fast memory keeps the refill of the next window right behind the current one
  mem.latency = 4;
  mem.set_low_pct(0);
  mem.low_run_max = 0;
  mem.b_delay = 1;
  bound_mode = 1'b1;
  reader_period = 4;
  reader_batch = 16;
  run_jobs(list, 64, test_name);
  require_checks(list.size());
endtask

// a read error on one beat inside one CCE of the first job, with candidates of every level on it
task test_cached_bus_error(output string why);
  job_c list[$];
  job_c job;
  int cce;
  int offset;
  logic [AXI_ADDR_W-1:0] lo;
  bit level_hit[5];
  bit every_level;
  int errored;
  int decoded;
  int bus_records[$];
  int want_reads;
  load_vectors(list, why);
  if (why != "") return;
  if (list.size() < 2) begin
    why = $sformatf("%s holds %0d job, a second job without the error is needed", vec_path,
                    list.size());
    return;
  end
  job = list[0];
  cce = 8;
  offset = CCE_BYTES * cce + AXI_STRB_W - 1;
  lo = (job.base + AXI_ADDR_W'(offset)) & ~AXI_ADDR_W'(AXI_STRB_W - 1);
  lo += AXI_ADDR_W'(AXI_STRB_W);
  mem.add_read_error(lo, lo + AXI_ADDR_W'(AXI_STRB_W - 1), (seed % 2 == 0) ? SLVERR : DECERR);
  mark_cce_errors(job, lo, lo + AXI_ADDR_W'(AXI_STRB_W - 1));
  foreach (job.cce_error[c]) begin
    if (job.cce_error[c] && c != cce) begin
      why = $sformatf("errored beat at %h reaches CCE %0d too", lo, c);
      return;
    end
  end

  // candidates on the errored CCE at every level, and others decoded
  errored = 0;
  decoded = 0;
  foreach (level_hit[g]) level_hit[g] = 1'b0;
  foreach (job.cand[i]) begin
    int first;
    int level;
    first = int'(job.cand[i].first_cce);
    level = int'(job.cand[i].level);
    if (!cand_is_valid(job.cand[i])) continue;
    if (cce >= first && cce < first + level) begin
      errored++;
      level_hit[$clog2(level)] = 1'b1;
    end else begin
      decoded++;
    end
  end
  $display("%s: read error at %h inside CCE %0d of job 0, %0d candidates on it, %0d decoded",
           test_name, lo, cce, errored, decoded);
  every_level = 1'b1;
  foreach (level_hit[g]) every_level &= level_hit[g];
  if (!every_level || decoded == 0) begin
    why = $sformatf("%s: CCE %0d is not used at every level, or no candidate is left to decode",
                    vec_path, cce);
    return;
  end

  memory_for_bound();
  run_jobs(list, 64, test_name);

  // bus-error records per job, from the records read back
  foreach (list[k]) bus_records.push_back(0);
  foreach (act_rec[g]) begin
    int k;
    k = job_of(g);
    if (k >= 0 && act_rec[g].status == ST_BUS_ERROR) bus_records[k]++;
  end
  // the cache keeps the error, so the beat is read once, and without it once per candidate
  want_reads = cache_en ? 1 : errored;
  $display("%s: errored beat read %0d times, expected %0d", test_name, mem.rd_err_beats,
           want_reads);
  if (mem.rd_err_beats != want_reads)
    tb_error($sformatf("errored beat read %0d times, expected %0d", mem.rd_err_beats, want_reads));
  if (bus_records[0] != errored)
    tb_error($sformatf("job 0: %0d bus-error records, expected %0d", bus_records[0], errored));
  for (int k = 1; k < list.size(); k++) begin
    if (bus_records[k] != 0)
      tb_error($sformatf("job %0d: %0d bus-error records with no read error", k, bus_records[k]));
  end
  if (!jobs[0].exp_error) tb_error("job with a read error expects no ERROR");
  if (irq_error_seen == 0) tb_error("IRQ_STATUS.ERROR never read as set");
  require_checks(list.size());
endtask

// no signal and no noise: every LLR is zero and the metrics tie at every fork
task test_equal_metrics(output string why);
  job_c list[$];
  bit level_seen[5];
  int levels;
  load_vectors(list, why);
  if (why != "") return;
  foreach (level_seen[g]) level_seen[g] = 1'b0;
  foreach (list[k]) begin
    if (list[k].tx.size() != 0 || list[k].sigma != 0.0) begin
      why = $sformatf("%s: job %0d carries a transmission or noise", vec_path, k);
      return;
    end
    if (list[k].llr.size() == 0) plant_job(list[k]);
    foreach (list[k].llr[j]) begin
      if (list[k].llr[j] != '0) begin
        why = $sformatf("%s: job %0d LLR %0d is not zero", vec_path, k, j);
        return;
      end
    end
    foreach (list[k].cand[i])
    if (cand_is_valid(list[k].cand[i])) level_seen[$clog2(int'(list[k].cand[i].level))] = 1'b1;
  end
  levels = 0;
  foreach (level_seen[g]) levels += int'(level_seen[g]);
  if (levels < 3) begin
    why = $sformatf("%s: candidates at %0d levels, at least 3 are needed", vec_path, levels);
    return;
  end
  memory_for_bound();
  run_jobs(list, 64, test_name);
  require_checks(list.size());
endtask

task run_cache_test(string name, output bit handled, output string why);
  handled = 1'b1;
  why = "";
  case (name)
    "cce_fetch_count": test_cce_fetch_count(why);
    "cache_review": test_cache_review(why);
    "cached_bus_error": test_cached_bus_error(why);
    "equal_metrics": test_equal_metrics(why);
    default: handled = 1'b0;
  endcase
  if (handled && why == "" && errors == 0 && !REF_MODEL) why = "no reference model";
endtask
