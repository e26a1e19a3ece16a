// tests of the metric line and the rerun test, with line words from the table of ht_tb_pkg

// copy of a job with some of its candidates, on the same coreset
function automatic job_c sub_job(job_c job, int keep[$], string name);
  job_c part;
  part = new job;
  part.name = name;
  part.cand.delete();
  foreach (keep[i]) part.cand.push_back(job.cand[keep[i]]);
  part.exp_rec.delete();
  part.exp_known = 1'b0;
  return part;
endfunction

// the same job with its noise drawn from another seed
function automatic job_c reseeded(job_c job, int nseed);
  job_c other;
  other = new job;
  other.nseed = nseed;
  other.llr.delete();
  plant_job(other);
  return other;
endfunction

// every line word written with the word that never ends a pass
function automatic job_c without_lines(job_c job);
  job_c open;
  open = new job;
  for (int w = 0; w < LINES; w++) begin
    open.line[w] = LINE_DEFAULT;
    open.line_given[w] = 1'b1;
  end
  return open;
endfunction

// index of the candidate that carries a transmitted DCI, -1 when none does
function automatic int tx_cand(job_c job, tx_c tx);
  foreach (job.cand[i]) begin
    if (int'(job.cand[i].first_cce) == tx.first_cce && int'(job.cand[i].level) == tx.level &&
        int'(job.cand[i].a) == tx.a)
      return i;
  end
  return -1;
endfunction

// the list size of the last pass of a candidate, 0 for 2 and 1 for 8
function automatic int last_list(pass_end_t pe);
  return pe.decoded[1] ? 1 : 0;
endfunction

// a job run alone, its statistics read back after it
task automatic run_alone(job_c job, string what, output job_stats_t seen);
  job_c one[$];
  logic [31:0] value;
  one.push_back(job);
  env.run_jobs(one, 64, what);
  env.reg_read(REG_STAT_PASSES, value);
  seen.passes = value;
  env.reg_read(REG_STAT_RERUNS, value);
  seen.reruns = value;
  env.reg_read(REG_STAT_ABORTS, value);
  seen.aborts = value;
  env.reg_read(REG_STAT_DEPTH, value);
  seen.depth = value;
endtask

// codes of the block whose tree walk decodes a leaf alone
function automatic int single_leaf_codes();
  int levels[LEVELS];
  int count;
  levels = '{1, 2, 4, 8, 16};
  count = 0;
  foreach (levels[g]) begin
    for (int a = A_MIN; a <= A_MAX; a++) begin
      walk_step_t steps[$];
      cand_word_t c;
      c = make_cand(0, levels[g], a);
      if (!cand_is_valid(c)) continue;
      env.tree_walk(c, steps);
      foreach (steps[v]) begin
        if (steps[v].width == 1) begin
          count++;
          break;
        end
      end
    end
  end
  return count;
endfunction

// A noise pass ended on the line at the end of a rate-0 node and one at a single leaf, each
// taken from the model and run as a job of one candidate, so that its statistics give the
// depth at which the block ended it. No code of the block decodes a leaf alone, because a leaf
// pair never holds an information leaf ahead of a frozen one, so the second pass ends at the
// smallest step instead, a repetition node of two leaves.
task automatic test_line_end(output string why);
  job_c list[$];
  string kinds[2];
  int singles;
  env.load_vectors(list, why);
  if (why != "") return;
  singles = single_leaf_codes();
  kinds[0] = "rate-0 node";
  kinds[1] = "repetition node of two leaves";
  if (singles > 0) kinds[1] = "single leaf";
  $display("line_end: %0d codes decode a leaf alone", singles);
  foreach (list[k]) begin
    if (list[k].tx.size() != 0) begin
      why = $sformatf("%s: job %0d carries a DCI", env.vec_path, k);
      return;
    end
  end
  env.memory_for_bound();
  for (int want = 0; want < 2; want++) begin
    job_c picked;
    pass_end_t pe;
    int tries;
    picked = null;
    for (tries = 0; tries < 8 && picked == null; tries++) begin
      foreach (list[k]) begin
        job_c job;
        job = reseeded(list[k], list[k].nseed + 1000 * tries);
        foreach (job.cand[i]) begin
          int fin;
          int keep[$];
          if (picked != null || !cand_is_valid(job.cand[i])) continue;
          pe  = env.pass_end(job, i, env.adaptive_en);
          fin = last_list(pe);
          if (pe.stats.passes != 1 || !pe.line_abort[fin] || pe.crc_abort[fin]) continue;
          if (want == 0 && !(pe.last[fin].kind == NODE_RATE0 && pe.last[fin].width > 1)) continue;
          if (want == 1 && singles > 0 && pe.last[fin].width != 1) continue;
          if (want == 1 && singles == 0 &&
              !(pe.last[fin].kind == NODE_REP && pe.last[fin].width == 2))
            continue;
          keep.push_back(i);
          picked = sub_job(job, keep, $sformatf("%s, noise seed %0d, candidate %0d", kinds[want],
                                                job.nseed, i));
        end
      end
    end
    if (picked == null) begin
      tb_error($sformatf("line_end: the model ends no single noise pass on the line at a %s",
                         kinds[want]));
      continue;
    end
    begin
      job_stats_t seen;
      int fin;
      int depth;
      record_t r;
      fin = last_list(pe);
      depth = pe.last[fin].info_before + pe.last[fin].info;
      $display(
          "line_end: %s (cce %0d level %0d A %0d) at list size %0d ends on the line at the %s, depth %0d, metric %0d",
          picked.name, picked.cand[0].first_cce, picked.cand[0].level, picked.cand[0].a,
          fin ? LIST : 2, step_str(pe.last[fin]), depth, pe.rec.metric);
      run_alone(picked, {test_name, " ", kinds[want]}, seen);
      r = env.act_rec[env.g_total-1];
      if (r.status != ST_NOT_FOUND || !r.aborted)
        tb_error($sformatf("line_end %s: record %s, a line abort expected", kinds[want], rec_str(r)
                 ));
      if (pe.stats.depth != 32'(depth))
        tb_error($sformatf("line_end %s: model depth %0d, the walk gives %0d", kinds[want],
                           pe.stats.depth, depth));
      if (seen.passes != 1 || seen.aborts != 1 || seen.depth != 32'(depth))
        tb_error($sformatf(
                 "line_end %s: passes %0d aborts %0d depth %0d, expected 1 1 %0d",
                 kinds[want],
                 seen.passes,
                 seen.aborts,
                 seen.depth,
                 depth
                 ));
    end
  end
endtask

// DCIs at the lowest SNR of the line table. The noise seed is the first from the case's whose
// DCIs the model finds at list size 8 with lines that never end a pass; the table's words
// must then end none of them on the line, and each must be found.
task automatic test_line_low_snr(output string why);
  job_c list[$];
  int checked;
  env.load_vectors(list, why);
  if (why != "") return;
  checked = 0;
  foreach (list[k]) begin
    bit decodable;
    if (list[k].tx.size() == 0 || !list[k].line_table) begin
      why = $sformatf("%s: job %0d needs DCIs and the line table", env.vec_path, k);
      return;
    end
    decodable = 1'b0;
    for (int tries = 0; tries < 32 && !decodable; tries++) begin
      job_c job;
      job_c open;
      job = reseeded(list[k], list[k].nseed + tries);
      open = without_lines(job);
      decodable = 1'b1;
      foreach (job.tx[t]) begin
        int i;
        pass_end_t pe;
        i = tx_cand(job, job.tx[t]);
        if (i < 0) continue;
        pe = env.pass_end(open, i, 1'b0);
        if (pe.rec.status != ST_FOUND || pe.rec.payload != job.tx[t].payload) decodable = 1'b0;
      end
      if (decodable) list[k] = job;
    end
    if (!decodable) begin
      why = $sformatf("%s: job %0d has no noise seed whose DCIs list size 8 decodes", env.vec_path,
                      k);
      return;
    end
    foreach (list[k].tx[t]) begin
      int i;
      pass_end_t pe;
      i = tx_cand(list[k], list[k].tx[t]);
      if (i < 0) continue;
      pe = env.pass_end(list[k], i, env.adaptive_en);
      checked++;
      $display("line_low_snr: job %0d (Es/N0 %0.2f dB, noise seed %0d) candidate %0d level %0d: %s",
               k, job_es_n0_db(list[k]), list[k].nseed, i, list[k].cand[i].level, rec_str(pe.rec));
      for (int s = 0; s < 2; s++) begin
        if (pe.line_abort[s])
          tb_error($sformatf(
                   "line_low_snr: job %0d candidate %0d, the DCI ends on the line at list size %0d at the %s",
                   k,
                   i,
                   (s != 0) ? LIST : 2,
                   step_str(
                       pe.last[s]
                   )
                   ));
      end
    end
  end
  env.sent_noisy = 1'b1;
  env.tx_checked = 0;
  env.memory_for_bound();
  env.run_jobs(list, 64, test_name);
  if (env.tx_checked != checked)
    tb_error($sformatf("%0d of %0d DCIs checked against their payload", env.tx_checked, checked));
endtask

// A DCI that the list-2 pass loses, rerun at list size 8 and found. The noise seed is the first
// from the case's for which the model of the adaptive list does so on some DCI of the job.
task automatic test_rerun_found(output string why);
  job_c list[$];
  int chosen[$];
  env.load_vectors(list, why);
  if (why != "") return;
  foreach (list[k]) begin
    int pick;
    pick = -1;
    for (int tries = 0; tries < 64 && pick < 0; tries++) begin
      job_c job;
      job = reseeded(list[k], list[k].nseed + tries);
      foreach (job.tx[t]) begin
        int i;
        pass_end_t pe;
        i = tx_cand(job, job.tx[t]);
        if (i < 0 || pick >= 0) continue;
        pe = env.pass_end(job, i, 1'b1);
        if (pe.decoded[0] && !pe.found[0] && pe.decoded[1] && pe.found[1] && pe.rec.reran &&
            pe.rec.status == ST_FOUND && pe.rec.payload == job.tx[t].payload) begin
          string ending;
          ending = "not found";
          if (pe.crc_abort[0]) ending = "crc abort";
          if (pe.line_abort[0]) ending = "line abort";
          pick = i;
          list[k] = job;
          $display(
              "rerun_found: job %0d (Es/N0 %0.2f dB, noise seed %0d) candidate %0d level %0d A %0d: list size 2 %s at the %s, list size 8 found",
              k, job_es_n0_db(job), job.nseed, i, job.cand[i].level, job.cand[i].a,
              ending,
              step_str(pe.last[0]));
        end
      end
    end
    if (pick < 0) begin
      why = $sformatf("%s: job %0d, the model reruns and finds no DCI within 64 noise seeds",
                      env.vec_path, k);
      return;
    end
    chosen.push_back(pick);
  end
  env.memory_for_bound();
  env.run_jobs(list, 64, test_name);
  foreach (list[k]) begin
    record_t r;
    longint g;
    g = list[k].g_start + chosen[k];
    if (!env.act_rec.exists(g)) begin
      tb_error($sformatf("rerun_found: record of job %0d candidate %0d not read", k, chosen[k]));
      continue;
    end
    r = env.act_rec[g];
    if (r.status != ST_FOUND || r.reran != env.adaptive_en)
      tb_error($sformatf("rerun_found: job %0d candidate %0d record %s, found with rerun flag %0b expected",
                         k, chosen[k], rec_str(r), env.adaptive_en));
  end
endtask

// Line words staged before a reset are gone after it: the first job writes no line word and
// takes the defaults, the next writes the table's words, the one after none again. The last job
// writes parts of three words it never wrote before: the slope byte of one, the offset half of
// another and no byte of a third, so each keeps the rest of its default.
task automatic test_line_reset_words(output string why);
  job_c list[$];
  job_c runs[$];
  job_c partial;
  bit differ;
  env.load_vectors(list, why);
  if (why != "") return;
  if (!list[0].line_table) begin
    why = $sformatf("%s: job 0 does not take the line table", env.vec_path);
    return;
  end
  for (int j = 0; j < 3; j++) begin
    job_c copy;
    copy = new list[0];
    runs.push_back(copy);
  end
  foreach (runs[j]) begin
    runs[j].name = {list[0].name, ", no line word"};
    if (j == 1) runs[j].name = {list[0].name, ", table words"};
    if (j != 1) foreach (runs[j].line_given[w]) runs[j].line_given[w] = 1'b0;
  end
  partial = new runs[0];
  partial.name = $sformatf("%s, parts of line words", list[0].name);
  partial_line(partial, 0, TABLE_LINE2[0], 4'b0001);
  partial_line(partial, LEVELS + 1, TABLE_LINE8[1], 4'b1100);
  partial_line(partial, 2, TABLE_LINE2[2], 4'b0000);
  runs.push_back(partial);

  // the package defaults are those of the table
  for (int g = 0; g < LEVELS; g++) begin
    if (32'(LINE_DEFAULTS[0][g]) != TABLE_DEFAULT2[g] || 32'(LINE_DEFAULTS[1][g]) != TABLE_DEFAULT8[g])
      tb_error($sformatf("LINE_DEFAULTS of level index %0d are %08h and %08h, the table gives %08h and %08h",
                         g, LINE_DEFAULTS[0][g], LINE_DEFAULTS[1][g], TABLE_DEFAULT2[g],
                         TABLE_DEFAULT8[g]));
  end

  // the table's words staged, then reset
  env.set_ring(RING_AT, 64);
  for (int w = 0; w < LINES; w++) begin
    if (list[0].line_given[w])
      env.reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * (JW_LINE + w)), list[0].line[w], OKAY, 4'hF,
                    "line word before the reset");
  end
  env.apply_reset(8);

  env.memory_for_bound();
  env.run_jobs(runs, 64, test_name);
  differ = runs[0].exp_stats != runs[1].exp_stats;
  foreach (runs[0].exp_rec[i]) if (runs[0].exp_rec[i] != runs[1].exp_rec[i]) differ = 1'b1;
  if (!differ) tb_error("line_reset_words: the table's words change no record or statistic");
  differ = runs[0].exp_stats != runs[3].exp_stats;
  foreach (runs[0].exp_rec[i]) if (runs[0].exp_rec[i] != runs[3].exp_rec[i]) differ = 1'b1;
  if (!differ) tb_error("line_reset_words: the parts of line words change no record or statistic");
  $display("line_reset_words: statistics with the defaults %0d %0d %0d %0d, with the table %0d %0d %0d %0d",
           runs[0].exp_stats.passes, runs[0].exp_stats.reruns, runs[0].exp_stats.aborts,
           runs[0].exp_stats.depth, runs[1].exp_stats.passes, runs[1].exp_stats.reruns,
           runs[1].exp_stats.aborts, runs[1].exp_stats.depth);
endtask

// level index 0 is aggregation level 1
localparam bit [LEVELS-1:0] DEPTH_LEVELS_ALL = '1;
localparam bit [LEVELS-1:0] DEPTH_LEVEL_ONE = LEVELS'(1);

// Mean depth at abort of the noise candidates of a job at the ports. The candidates of the
// measured levels run as one job, then as one job per level and payload size, so that STAT_DEPTH
// over STAT_ABORTS and K gives each level, and the jobs of the levels must add up to the whole.
// A level that is measured but not judged is printed and leaves met alone. The mean over all
// measured levels is always judged.
task automatic measure_abort_depth(job_c job, string what, bit [LEVELS-1:0] measured,
                                   bit [LEVELS-1:0] judged, output bit met);
  longint depth[LEVELS];
  longint bits[LEVELS];
  longint aborts[LEVELS];
  longint depth_all;
  longint bits_all;
  longint aborts_all;
  int levels[LEVELS];
  int sizes[$];
  int noise[$];
  job_stats_t whole;
  levels = '{1, 2, 4, 8, 16};
  foreach (depth[g]) begin
    depth[g] = 0;
    bits[g] = 0;
    aborts[g] = 0;
  end
  foreach (job.cand[i]) begin
    bit seen;
    if (!cand_is_valid(job.cand[i]) || tx_cand_of(job, i) >= 0) continue;
    if (!measured[level_index(job.cand[i].level)]) continue;
    noise.push_back(i);
    seen = 1'b0;
    foreach (sizes[s]) if (sizes[s] == int'(job.cand[i].a)) seen = 1'b1;
    if (!seen) sizes.push_back(int'(job.cand[i].a));
  end
  run_alone(sub_job(job, noise, {what, " noise candidates"}), {what, " noise candidates"}, whole);
  foreach (levels[g]) begin
    foreach (sizes[s]) begin
      int keep[$];
      job_stats_t seen;
      foreach (noise[n]) begin
        if (int'(job.cand[noise[n]].level) == levels[g] && int'(job.cand[noise[n]].a) == sizes[s])
          keep.push_back(noise[n]);
      end
      if (keep.size() == 0) continue;
      run_alone(sub_job(job, keep, $sformatf("%s level %0d A %0d", what, levels[g], sizes[s])),
                $sformatf("%s level %0d A %0d", what, levels[g], sizes[s]), seen);
      depth[g] += longint'(seen.depth);
      aborts[g] += longint'(seen.aborts);
      bits[g] += longint'(seen.aborts) * longint'(sizes[s] + CRC_W);
    end
  end
  met = env.found_seen == 0 && env.dup_seen == 0;
  depth_all = 0;
  bits_all = 0;
  aborts_all = 0;
  foreach (levels[g]) begin
    bit level_met;
    string remark;
    if (bits[g] == 0) continue;
    level_met = 100 * depth[g] < 40 * bits[g];
    remark = "";
    if (judged[g]) met &= level_met;
    else remark = ", not judged in this test";
    depth_all += depth[g];
    bits_all += bits[g];
    aborts_all += aborts[g];
    $display(
        "MEASURE %s level %0d depth %0d over %0d aborted passes (%0.1f%% of the information bits), target under 40%%: %s%s",
        what, levels[g], depth[g], aborts[g], 100.0 * real'(depth[g]) / real'(bits[g]),
        level_met ? "met" : "missed", remark);
  end
  if (longint'(whole.depth) != depth_all || longint'(whole.aborts) != aborts_all)
    tb_error($sformatf(
             "%s: depth %0d over %0d aborts as one job, %0d over %0d as jobs per level",
             what,
             whole.depth,
             whole.aborts,
             depth_all,
             aborts_all
             ));
  if (bits_all == 0) begin
    tb_error($sformatf("%s: no pass aborted", what));
    met = 1'b0;
    return;
  end
  met &= 100 * depth_all < 40 * bits_all;
  $display(
      "MEASURE %s depth %0d over %0d aborted passes, %0d information bits (%0.1f%%), target under 40%%, %0d detected, target 0: %s",
      what, depth_all, aborts_all, bits_all, 100.0 * real'(depth_all) / real'(bits_all),
      env.found_seen + env.dup_seen, met ? "met" : "missed");
  if (env.found_seen != 0 || env.dup_seen != 0)
    tb_error($sformatf("%s: %0d found and %0d duplicate records on noise", what, env.found_seen,
                       env.dup_seen));
endtask

// noise-only jobs, or the noise candidates of a job with DCIs
task automatic test_abort_depth_levels(bit [LEVELS-1:0] measured, bit [LEVELS-1:0] judged,
                                       output string why);
  job_c list[$];
  bit met;
  env.load_vectors(list, why);
  if (why != "") return;
  if (list.size() != 1) begin
    why = $sformatf("%s holds %0d jobs, one is needed", env.vec_path, list.size());
    return;
  end
  env.memory_for_bound();
  measure_abort_depth(list[0], test_name, measured, judged, met);
  if (!met) tb_error($sformatf("%s: mean depth at abort not under 40%% where judged", test_name));
endtask

// candidate i carries a transmitted DCI
function automatic int tx_cand_of(job_c job, int i);
  foreach (job.tx[t]) if (tx_cand(job, job.tx[t]) == i) return t;
  return -1;
endfunction

// channel magnitude mu of candidate i, from its LLRs as read
function automatic int channel_mu(job_c job, int i);
  int first;
  int level;
  int shift;
  int sum;
  first = int'(job.cand[i].first_cce);
  level = int'(job.cand[i].level);
  shift = ht_ref_pkg::REF_MU_SHIFT + $clog2(level);
  sum   = 0;
  for (int k = first * CCE_LLRS; k < (first + level) * CCE_LLRS; k++) begin
    int value;
    value = int'($signed(job.llr[k]));
    if (value == -32) value = -31;
    sum += (value < 0) ? -value : value;
  end
  return sum >> shift;
endfunction

// the same job with the offset of one line word replaced
function automatic job_c with_offset(job_c job, int w, int offset);
  job_c other;
  other = new job;
  other.line[w] = {16'(offset), job.line[w][15:0]};
  other.line_given[w] = 1'b1;
  return other;
endfunction

// the pass of list size s (0 for 2, 1 for 8) reached the check of its last step
function automatic bit reaches_end(pass_end_t pe, int s, int walk);
  return pe.decoded[s] && !pe.crc_abort[s] && pe.steps[s] == walk;
endfunction

// A pass that crosses its flat line at the check of its last step. The first part ends a list-2
// pass there under a word whose rerun offset lies above its offset, so the crossing must be final
// although the pass would pass the rerun test. The second part opens the list-2 word, so the
// list-2 pass is rerun, and ends the list-8 rerun there. The build without the adaptive list runs
// only the second part, as its single list-8 pass. Job k of the case holds the DCIs and the words
// of part k. The noise seed comes from the model, and so does the offset, by bisection for the
// smallest at which the pass reaches its last check.
task automatic test_line_last(output string why);
  job_c list[$];
  int parts[$];
  logic [31:0] first_word;
  logic [31:0] second_word;
  env.load_vectors(list, why);
  if (why != "") return;
  if (list.size() != 2) begin
    why = $sformatf("%s holds %0d jobs, two are needed", env.vec_path, list.size());
    return;
  end
  foreach (list[k]) begin
    int g;
    if (list[k].tx.size() == 0 || list[k].cand.size() == 0) begin
      why = $sformatf("%s: job %0d needs DCIs", env.vec_path, k);
      return;
    end
    g = int'(level_index(list[k].cand[0].level));
    foreach (list[k].cand[i]) begin
      if (list[k].cand[i].level != list[k].cand[0].level) begin
        why = $sformatf("%s: job %0d mixes levels", env.vec_path, k);
        return;
      end
    end
    if (!list[k].line_given[g] || !list[k].line_given[LEVELS+g] || list[k].line[g][7:0] != 0 ||
        list[k].line[LEVELS+g][7:0] != 0) begin
      why = $sformatf("%s: job %0d needs flat words of both list sizes", env.vec_path, k);
      return;
    end
  end
  first_word  = list[0].line[int'(level_index(list[0].cand[0].level))];
  second_word = list[1].line[int'(level_index(list[1].cand[0].level))];
  if (first_word[31:16] == ht_ref_pkg::REF_LINE_OPEN ||
      second_word[31:16] != ht_ref_pkg::REF_LINE_OPEN) begin
    why = $sformatf("%s: job 0 needs a list-2 line, job 1 the open list-2 word", env.vec_path);
    return;
  end
  if (env.adaptive_en) parts.push_back(0);
  parts.push_back(1);
  env.memory_for_bound();

  foreach (parts[p]) begin
    int part;
    int s;
    int w;
    job_c picked;
    int offset;
    pass_end_t pe;
    walk_step_t walk[$];
    string label;
    part = parts[p];
    s = (part == 0) ? 0 : 1;
    label = (part == 0) ? "list-2 pass" : (env.adaptive_en ? "list-8 rerun" : "list-8 pass");
    picked = null;
    offset = 0;
    for (int tries = 0; tries < 64 && picked == null; tries++) begin
      job_c job;
      job = reseeded(list[part], list[part].nseed + tries);
      w   = LEVELS * s + int'(level_index(job.cand[0].level));
      foreach (job.cand[i]) begin
        int low;
        int high;
        int rerun;
        int mu;
        int keep[$];
        string name;
        if (picked != null || tx_cand_of(job, i) < 0) continue;
        env.tree_walk(job.cand[i], walk);

        // the pass must reach its last check and find the DCI with the line out of the way, so
        // that the crossing holds back a path that passed the crc
        pe = env.pass_end(with_offset(job, w, 'hFFFE), i, env.adaptive_en);
        if (!reaches_end(pe, s, walk.size()) || !pe.found[s]) continue;
        if (part == 1 && env.adaptive_en && (pe.found[0] || pe.line_abort[0])) continue;

        // smallest offset that still reaches the last check
        low  = 0;
        high = 'hFFFE;
        while (low < high) begin
          int middle;
          middle = (low + high) / 2;
          pe = env.pass_end(with_offset(job, w, middle), i, env.adaptive_en);
          if (reaches_end(pe, s, walk.size())) high = middle;
          else low = middle + 1;
        end
        pe = env.pass_end(with_offset(job, w, low), i, env.adaptive_en);
        if (!pe.line_abort[s] || pe.steps[s] != walk.size()) continue;

        // part 0 also needs the rerun test passed, so that the two readings differ
        mu = channel_mu(job, i);
        rerun = ht_ref_pkg::ref_line_rerun(job.line[w]);
        if (part == 0 && !(low < rerun && 256 * int'(pe.rec.metric) <= rerun * mu)) continue;
        keep.push_back(i);
        offset = low;
        name   = $sformatf("%s, noise seed %0d, candidate %0d", label, job.nseed, i);
        picked = sub_job(with_offset(job, w, low), keep, name);
      end
    end
    if (picked == null) begin
      tb_error({"line_last: no noise seed within 64 ends a ", label, " at its last check"});
      continue;
    end

    begin
      int mu;
      int k_bits;
      int rerun;
      record_t want;
      job_stats_t stats;
      job_stats_t seen;
      record_t r;
      pass_end_t open;
      string note;
      note = "single pass";
      mu = channel_mu(picked, 0);
      k_bits = int'(picked.cand[0].a) + CRC_W;
      rerun = ht_ref_pkg::ref_line_rerun(picked.line[w]);
      pe = env.pass_end(picked, 0, env.adaptive_en);
      env.tree_walk(picked.cand[0], walk);
      open = env.pass_end(with_offset(picked, w, int'(ht_ref_pkg::REF_LINE_OPEN)), 0,
                          env.adaptive_en);

      // record and statistics of the specification, the metric from the model
      want = '0;
      want.status = ST_NOT_FOUND;
      want.aborted = 1'b1;
      want.reran = part == 1 && env.adaptive_en;
      want.metric = pe.rec.metric;
      stats = '0;
      stats.passes = 1;
      stats.aborts = 1;
      stats.depth = 32'(k_bits);
      if (want.reran) begin
        stats.passes = 2;
        stats.reruns = 1;
        if (pe.crc_abort[0]) begin
          stats.aborts = 2;
          stats.depth += 32'(pe.last[0].info_before + pe.last[0].info);
        end
      end
      $display(
          "line_last: %s (cce %0d level %0d A %0d), word %08h, mu %0d, ends at the %s with metric %0d, line %0d",
          picked.name, picked.cand[0].first_cce, picked.cand[0].level, picked.cand[0].a,
          picked.line[w], mu, step_str(pe.last[s]), pe.rec.metric, offset * mu);
      if (part == 0) note = $sformatf("rerun test %0d <= %0d", 256 * pe.rec.metric, rerun * mu);
      else if (env.adaptive_en) note = {"list-2 pass to the ", step_str(pe.last[0])};
      if (part == 1 && env.adaptive_en && pe.crc_abort[0]) note = {note, ", crc abort"};
      $display("line_last: %s, %s, with the line open %s", label, note, rec_str(open.rec));
      if (!pe.line_abort[s] || pe.steps[s] != walk.size())
        tb_error({"line_last ", label, ": the model does not end on the line at the last step"});
      if (256 * int'(pe.rec.metric) <= offset * mu)
        tb_error($sformatf("line_last %s: metric %0d within the line", label, pe.rec.metric));
      if (pe.rec !== want || pe.stats != stats)
        tb_error($sformatf(
                 "line_last %s: the model gives %s, passes %0d reruns %0d aborts %0d depth %0d, the specification %s, %0d %0d %0d %0d",
                 label,
                 rec_str(
                     pe.rec
                 ),
                 pe.stats.passes,
                 pe.stats.reruns,
                 pe.stats.aborts,
                 pe.stats.depth,
                 rec_str(
                     want
                 ),
                 stats.passes,
                 stats.reruns,
                 stats.aborts,
                 stats.depth
                 ));

      // the block against both
      run_alone(picked, {test_name, " ", label}, seen);
      if (!env.act_rec.exists(env.g_total - 1)) begin
        tb_error($sformatf("line_last %s: record not read", label));
        continue;
      end
      r = env.act_rec[env.g_total-1];
      $display("line_last: %s, record %s, passes %0d reruns %0d aborts %0d depth %0d", label,
               rec_str(r), seen.passes, seen.reruns, seen.aborts, seen.depth);
      if (r !== want)
        tb_error($sformatf("line_last %s: record %s, expected %s", label, rec_str(r), rec_str(want)
                 ));
      if (seen != stats)
        tb_error($sformatf(
                 "line_last %s: passes %0d reruns %0d aborts %0d depth %0d, expected %0d %0d %0d %0d",
                 label,
                 seen.passes,
                 seen.reruns,
                 seen.aborts,
                 seen.depth,
                 stats.passes,
                 stats.reruns,
                 stats.aborts,
                 stats.depth
                 ));
    end
  end
endtask

// statistics of a job as the tests print them
function automatic string stats_str(job_stats_t stats);
  return $sformatf(
      "passes %0d reruns %0d aborts %0d depth %0d",
      stats.passes,
      stats.reruns,
      stats.aborts,
      stats.depth
  );
endfunction

// the RNTI index of a transmitted DCI in its job, -1 when the job does not monitor it
function automatic int tx_rnti_index(job_c job, tx_c tx);
  for (int r = 0; r < job.rnti_count; r++) if (job.rnti[r] == tx.rnti) return r;
  return -1;
endfunction

// Channel LLRs of candidate i turned to full scale against their sign at a few positions that a
// path combines, by g alone, into one LLR of the last step of a shortened code. The positions
// are drawn from the noise seed. On AWGN alone the +127 of the shortened positions keeps those
// LLRs positive on every lane, so no lane pays in the last node and lane 0 stays the smallest.
function automatic void jam_last_step(job_c job, int i, walk_step_t last);
  code_t code;
  int size;
  int blocks;
  int column;
  int flips;
  int unsigned state;
  code   = ht_ref_pkg::ref_code(int'(job.cand[i].a), int'(job.cand[i].level));
  size   = 1 << int'(code.n_log);
  blocks = size / last.width;
  state  = 32'(job.nseed) * 32'd7919 + 32'(i) + 1;
  column = int'(rand_range(state, 0, 32'(last.width - 1)));
  flips  = int'(rand_range(state, 1, 32'(blocks - 1)));
  for (int f = 0; f < flips; f++) begin
    int position;
    position = column + last.width * int'(rand_range(state, 0, 32'(blocks - 2)));
    for (int n = 0; n < int'(code.e); n++) begin
      if (ht_ref_pkg::ref_subblock(size, n) == position) begin
        int at;
        at = int'(job.cand[i].first_cce) * CCE_LLRS + n;
        job.llr[at] = ($signed(job.llr[at]) < 0) ? LLR_IN_W'(31) : LLR_IN_W'(-31);
      end
    end
  end
endfunction

// A pass whose smallest metric has left lane 0 at its last check. The codes are shortened, so
// the walk ends on rate-0 nodes, which add a penalty per lane without a fork. The flat offset
// is the smallest at which the smallest metric stays within the line there, and lane 0's metric
// must lie above it, so the pass reaches its end, where a line judged on lane 0 would end it
// with a line abort. The first part takes a list-2 pass that finds its DCI. The second opens
// the list-2 word and takes a list-8 rerun, and the build without adaptive list runs only the
// second part, as its single list-8 pass. Job k of the case holds the DCIs and words of part k.
// With jam clear the channel LLRs are those of the plant alone.
task automatic test_line_least(output string why, input bit jam);
  job_c list [$];
  int   parts[$];
  int   g;
  env.load_vectors(list, why);
  if (why != "") return;
  if (list.size() != 2) begin
    why = $sformatf("%s holds %0d jobs, two are needed", env.vec_path, list.size());
    return;
  end
  g = int'(level_index(list[0].cand[0].level));
  foreach (list[k]) begin
    if (list[k].tx.size() == 0) begin
      why = $sformatf("%s: job %0d needs DCIs", env.vec_path, k);
      return;
    end
    foreach (list[k].cand[i]) begin
      code_t code;
      code = ht_ref_pkg::ref_code(int'(list[k].cand[i].a), int'(list[k].cand[i].level));
      if (int'(level_index(list[k].cand[i].level)) != g || code.mode != RM_SHORTEN) begin
        why = $sformatf(
            "%s: job %0d candidate %0d is not a shortened code of the first level",
            env.vec_path,
            k,
            i
        );
        return;
      end
    end
  end
  if (!list[0].line_given[g] || list[0].line[g][7:0] != 0 || !list[1].line_given[g] ||
      list[1].line[g][31:16] != ht_ref_pkg::REF_LINE_OPEN || !list[1].line_given[LEVELS+g] ||
      list[1].line[LEVELS+g][7:0] != 0) begin
    why = $sformatf(
        "%s: job 0 needs a flat list-2 word, job 1 the open list-2 word and a flat list-8 word",
        env.vec_path
    );
    return;
  end
  if (env.adaptive_en) parts.push_back(0);
  parts.push_back(1);
  env.memory_for_bound();

  foreach (parts[p]) begin
    job_c picked;
    walk_step_t walk[$];
    pass_end_t pe;
    record_t want;
    record_t r;
    job_stats_t stats;
    job_stats_t seen;
    string label;
    string ending;
    string model;
    string spec;
    int part;
    int s;
    int w;
    int offset;
    int tx_index;
    int mu;
    part = parts[p];
    s = part;
    w = LEVELS * s + g;
    label = (part == 0) ? "list-2 pass" : (env.adaptive_en ? "list-8 rerun" : "list-8 pass");

    // first noise seed and candidate that part the two metrics
    picked = null;
    offset = 0;
    tx_index = -1;
    mu = 0;
    for (int tries = 0; tries < 256 && picked == null; tries++) begin
      job_c job;
      job = reseeded(list[part], list[part].nseed + tries);
      foreach (job.cand[i]) begin
        int keep[$];
        int t;
        string name;
        t = tx_cand_of(job, i);
        if (picked != null || t < 0) continue;
        env.tree_walk(job.cand[i], walk);
        if (jam) jam_last_step(job, i, walk[walk.size()-1]);
        pe = env.pass_end(with_offset(job, w, 'hFFFE), i, env.adaptive_en);
        if (!reaches_end(pe, s, walk.size()) || pe.least[s] >= pe.lane0[s]) continue;
        if (part == 0 && !pe.found[0]) continue;
        if (pe.found[s] && pe.rec.payload != job.tx[t].payload) continue;
        mu = channel_mu(job, i);
        if (mu == 0) continue;
        offset = (256 * int'(pe.least[s]) + mu - 1) / mu;
        if (256 * int'(pe.lane0[s]) <= offset * mu) continue;
        keep.push_back(i);
        tx_index = t;
        name = $sformatf("%s, noise seed %0d, candidate %0d", label, job.nseed, i);
        picked = sub_job(with_offset(job, w, offset), keep, name);
      end
    end
    if (picked == null) begin
      tb_error($sformatf("%s: no noise seed within 256 parts the two metrics of a %s", test_name,
                         label));
      continue;
    end

    // record and statistics of the specification, the status and metric from the model
    pe = env.pass_end(picked, 0, env.adaptive_en);
    env.tree_walk(picked.cand[0], walk);
    want = '0;
    want.status = ST_NOT_FOUND;
    if (pe.found[s]) begin
      want.status   = ST_FOUND;
      want.rnti_idx = RNTI_IDX_W'(tx_rnti_index(picked, picked.tx[tx_index]));
      want.payload  = picked.tx[tx_index].payload;
    end
    want.reran = part == 1 && env.adaptive_en;
    want.metric = pe.rec.metric;
    stats = '0;
    stats.passes = 1;
    if (want.reran) begin
      stats.passes = 2;
      stats.reruns = 1;
      if (pe.crc_abort[0]) begin
        stats.aborts = 1;
        stats.depth  = 32'(pe.last[0].info_before + pe.last[0].info);
      end
    end
    $display("%s: %s (cce %0d level %0d A %0d), word %08h, mu %0d, R %0d at the %s",
             test_name, picked.name, picked.cand[0].first_cce, picked.cand[0].level,
             picked.cand[0].a,
             picked.line[w], mu, offset * mu, step_str(pe.last[s]));
    ending = "not found";
    if (pe.found[s]) ending = "found";
    $display("%s: %s, 256 M %0d, 256 times lane 0's metric %0d, %s", test_name, label,
             256 * int'(pe.least[s]), 256 * int'(pe.lane0[s]), ending);

    // the model against the specification
    if (!reaches_end(pe, s, walk.size()) || pe.line_abort[s])
      tb_error({test_name, " ", label, ": the model does not reach the end within the line"});
    if (256 * int'(pe.least[s]) > offset * mu || 256 * int'(pe.lane0[s]) <= offset * mu)
      tb_error($sformatf("%s %s: R %0d does not part the two metrics", test_name, label,
                         offset * mu));
    model = {rec_str(pe.rec), ", ", stats_str(pe.stats)};
    spec  = {rec_str(want), ", ", stats_str(stats)};
    if (pe.rec !== want || pe.stats != stats)
      tb_error($sformatf(
               "%s %s: the model gives %s, the specification %s", test_name, label, model, spec));

    // the block against both
    run_alone(picked, {test_name, " ", label}, seen);
    if (!env.act_rec.exists(env.g_total - 1)) begin
      tb_error($sformatf("%s %s: record not read", test_name, label));
      continue;
    end
    r = env.act_rec[env.g_total-1];
    $display("%s: %s, record %s, %s", test_name, label, rec_str(r), stats_str(seen));
    if (r !== want)
      tb_error($sformatf("%s %s: record %s, expected %s", test_name, label, rec_str(r),
                         rec_str(want)));
    if (r.aborted && !want.aborted)
      tb_error({test_name, " ", label, ": an abort, as if the line read lane 0's metric"});
    if (seen != stats)
      tb_error($sformatf("%s %s: %s, expected %s", test_name, label, stats_str(seen),
                         stats_str(stats)));
  end
endtask

// A list-2 pass that reaches its end not found, because the detection margin rejects its crc
// match, and the list-8 rerun that follows. The DCIs are sent to an RNTI one bit away from the
// job's, and the list-2 word is open. The list-8 offset is the smallest at which the rerun
// reaches its last check, found by bisection, and one below it ends the rerun on the line
// before that check. Only the rerun may count as an abort. Candidates are picked by the model
// of the adaptive list on both builds, and the build without it runs the same list-8 passes.
task automatic test_margin_rerun(output string why);
  job_c list[$];
  job_c picked;
  walk_step_t walk[$];
  pass_end_t pe;
  string label;
  int g;
  int w;
  int offset;
  env.load_vectors(list, why);
  if (why != "") return;
  if (list.size() != 1 || list[0].tx.size() == 0) begin
    why = $sformatf("%s: one job with DCIs is needed", env.vec_path);
    return;
  end
  foreach (list[0].cand[i]) begin
    if (list[0].cand[i].level != list[0].cand[0].level) begin
      why = $sformatf("%s: the job mixes levels", env.vec_path);
      return;
    end
  end
  foreach (list[0].tx[t]) begin
    if (tx_rnti_index(list[0], list[0].tx[t]) >= 0) begin
      why = $sformatf("%s: DCI %0d is sent to an RNTI of the job", env.vec_path, t);
      return;
    end
  end
  g = int'(level_index(list[0].cand[0].level));
  w = LEVELS + g;
  if (!list[0].line_given[g] || list[0].line[g][31:16] != ht_ref_pkg::REF_LINE_OPEN ||
      !list[0].line_given[w] || list[0].line[w][7:0] != 0) begin
    why = $sformatf("%s: the job needs the open list-2 word and a flat list-8 word", env.vec_path);
    return;
  end
  label = env.adaptive_en ? "list-8 rerun" : "list-8 pass";
  env.memory_for_bound();

  // first noise seed and candidate whose list-2 pass ends not found, rerun without a find
  picked = null;
  offset = 0;
  for (int tries = 0; tries < 64 && picked == null; tries++) begin
    job_c job;
    job = reseeded(list[0], list[0].nseed + tries);
    foreach (job.cand[i]) begin
      int low;
      int high;
      int keep [$];
      if (picked != null || tx_cand_of(job, i) < 0) continue;
      env.tree_walk(job.cand[i], walk);
      pe = env.pass_end(with_offset(job, w, 'hFFFE), i, 1'b1);
      if (!reaches_end(pe, 0, walk.size()) || pe.found[0] || !pe.decoded[1] || pe.found[1])
        continue;

      // smallest list-8 offset that still reaches the last check
      low  = 0;
      high = 'hFFFE;
      while (low < high) begin
        int middle;
        middle = (low + high) / 2;
        pe = env.pass_end(with_offset(job, w, middle), i, 1'b1);
        if (reaches_end(pe, 1, walk.size())) high = middle;
        else low = middle + 1;
      end
      if (low == 0) continue;
      keep.push_back(i);
      offset = low;
      picked = sub_job(job, keep, $sformatf("noise seed %0d, candidate %0d", job.nseed, i));
    end
  end
  if (picked == null) begin
    tb_error("margin_rerun: no noise seed within 64 gives a list-2 pass that ends not found");
    return;
  end

  for (int part = 0; part < 2; part++) begin
    job_c run;
    record_t want;
    record_t r;
    job_stats_t stats;
    job_stats_t seen;
    pass_end_t adaptive;
    string what;
    string ending;
    string model;
    string spec;
    run = with_offset(picked, w, offset - part);
    run.name = $sformatf("%s, list-8 offset %0d", picked.name, offset - part);
    what = (part == 0) ? "at the smallest offset" : "one below it";
    adaptive = env.pass_end(run, 0, 1'b1);
    pe = env.pass_end(run, 0, env.adaptive_en);

    // record and statistics of the specification, the metric from the model
    want = '0;
    want.status = ST_NOT_FOUND;
    want.aborted = pe.line_abort[1];
    want.reran = env.adaptive_en;
    want.metric = pe.rec.metric;
    stats = '0;
    stats.passes = 1;
    if (pe.line_abort[1]) begin
      stats.aborts = 1;
      stats.depth  = 32'(pe.last[1].info_before + pe.last[1].info);
    end
    if (env.adaptive_en) begin
      stats.passes = 2;
      stats.reruns = 1;
    end
    $display("margin_rerun: %s (cce %0d level %0d A %0d), %s, word %08h, mu %0d", run.name,
             run.cand[0].first_cce, run.cand[0].level, run.cand[0].a, what, run.line[w],
             channel_mu(run, 0));
    ending = "not found";
    if (pe.line_abort[1]) ending = "line abort";
    $display("margin_rerun: list size 2 ends not found at the %s, smallest metric %0d", step_str(
             adaptive.last[0]), adaptive.least[0]);
    $display("margin_rerun: %s, %s at the %s", label, ending, step_str(pe.last[1]));

    // the model against the specification
    if (!reaches_end(adaptive, 0, walk.size()) || adaptive.found[0] || !adaptive.decoded[1])
      tb_error("margin_rerun: the model's list-2 pass does not end not found and rerun");
    if (pe.crc_abort[1] || pe.found[1] || (part == 0) != (pe.steps[1] == walk.size()) ||
        (part == 1 && !pe.line_abort[1]))
      tb_error($sformatf(
               "margin_rerun %s %s: the model ends at the %s", label, what, step_str(pe.last[1])));
    model = {rec_str(pe.rec), ", ", stats_str(pe.stats)};
    spec  = {rec_str(want), ", ", stats_str(stats)};
    if (pe.rec !== want || pe.stats != stats)
      tb_error(
          $sformatf(
          "margin_rerun %s %s: the model gives %s, the specification %s", label, what, model, spec
          ));

    // the block against both
    run_alone(run, {test_name, " ", what}, seen);
    if (!env.act_rec.exists(env.g_total - 1)) begin
      tb_error($sformatf("margin_rerun %s %s: record not read", label, what));
      continue;
    end
    r = env.act_rec[env.g_total-1];
    $display("margin_rerun: %s %s, record %s, %s", label, what, rec_str(r), stats_str(seen));
    if (r !== want)
      tb_error($sformatf(
               "margin_rerun %s %s: record %s, expected %s", label, what, rec_str(r), rec_str(want)
               ));
    if (seen != stats)
      tb_error($sformatf(
               "margin_rerun %s %s: %s, expected %s", label, what, stats_str(seen), stats_str(stats)
               ));
  end
endtask

// the same job with one line word replaced
function automatic job_c with_word(job_c job, int w, logic [31:0] word);
  job_c other;
  other = new job;
  other.line[w] = word;
  other.line_given[w] = 1'b1;
  return other;
endfunction

// flat line word of an offset and a rerun field
function automatic logic [31:0] flat_word(int offset, int rerun);
  return {16'(offset), 8'(rerun), 8'h00};
endfunction

// A list-2 pass that reaches its end not found, because the detection margin rejects its crc
// match, is rerun, and its list-8 rerun crosses a flat line at the check of its last node, an SPC
// node in which every path may pay. Each job of the case gives one candidate. A flat list-2 word
// takes the smallest offset that keeps the pass within its line at every check and the smallest
// rerun field that passes the rerun test, and an open one reruns every pass that is not found.
// The list-8 offset is the largest that ends the rerun on its line, and the model must end the
// rerun at its last check there. The candidate then runs again with the list-8 offset one higher,
// where the rerun reaches its end within the line, and on the default build under a flat list-2
// word with the rerun field one lower, where the list-2 pass is final. The build without adaptive
// list runs the two list-8 offsets as single passes. The noise seed of a job is the case's, which
// a search of the model chose, and moves on from it up to eight seeds.
task automatic rerun_last_job(job_c base, int k);
  job_c picked;
  walk_step_t walk[$];
  int parts[$];
  int w2;
  int w8;
  int offset2;
  int rerun;
  int offset8;
  int unit;
  bit open2;
  logic [31:0] word2;
  w2 = int'(level_index(base.cand[0].level));
  w8 = LEVELS + w2;
  open2 = base.line[w2][31:16] == ht_ref_pkg::REF_LINE_OPEN;
  unit = ht_ref_pkg::REF_RERUN_UNIT;

  // first noise seed and candidate whose rerun raises its smallest metric in the last node
  picked = null;
  offset2 = 0;
  rerun = 0;
  offset8 = 0;
  for (int tries = 0; tries < 8 && picked == null; tries++) begin
    job_c job;
    job = reseeded(base, base.nseed + tries);
    foreach (job.cand[i]) begin
      pass_end_t pe;
      int mu;
      int keep[$];
      if (picked != null || tx_cand_of(job, i) < 0) continue;
      env.tree_walk(job.cand[i], walk);
      mu = channel_mu(job, i);
      if (mu == 0) continue;

      // both passes to their last check with the lines out of the way
      word2 = open2 ? base.line[w2] : flat_word('hFFFE, 255);
      pe = env.pass_end(with_word(with_word(job, w2, word2), w8, flat_word('hFFFE, 0)), i, 1'b1);
      if (!reaches_end(pe, 0, walk.size()) || pe.found[0] || pe.line_abort[0] || !pe.decoded[1]
          || !reaches_end(pe, 1, walk.size()) || pe.found[1] || pe.line_abort[1])
        continue;
      if (pe.least[0] == 0 || pe.least[1] == 0) continue;
      offset2 = (256 * int'(pe.least[0]) + mu - 1) / mu;
      rerun   = (256 * int'(pe.least[0]) + unit * mu - 1) / (unit * mu);
      offset8 = (256 * int'(pe.least[1]) - 1) / mu;
      if (!open2 && (offset2 > 'hFFFE || rerun > 255)) continue;
      if (!open2) word2 = flat_word(offset2, rerun);

      // the largest list-8 offset that ends the rerun must end it at its last check
      pe = env.pass_end(with_word(with_word(job, w2, word2), w8, flat_word(offset8, 0)), i, 1'b1);
      if (!pe.decoded[1] || !pe.line_abort[1] || pe.steps[1] != walk.size()) continue;
      keep.push_back(i);
      picked = sub_job(job, keep, $sformatf("job %0d, noise seed %0d, candidate %0d", k, job.nseed,
                                            i));
    end
  end
  if (picked == null) begin
    tb_error($sformatf(
             "%s: job %0d, no noise seed within 8 gives a rerun that crosses at its last check",
             test_name, k));
    return;
  end

  parts.push_back(0);
  parts.push_back(1);
  if (env.adaptive_en && !open2) parts.push_back(2);
  foreach (parts[p]) begin
    job_c run;
    pass_end_t pe;
    record_t want;
    record_t r;
    job_stats_t stats;
    job_stats_t seen;
    string what;
    string ending;
    string model;
    string spec;
    int part;
    int mu;
    int k_bits;
    part = parts[p];
    run = with_word(picked, w8, flat_word((part == 1) ? offset8 + 1 : offset8, 0));
    if (!open2) run = with_word(run, w2, flat_word(offset2, (part == 2) ? rerun - 1 : rerun));
    what = "on the line at the last check";
    if (part == 1) what = "list-8 offset one higher";
    if (part == 2) what = "rerun field one lower";
    run.name = $sformatf("%s, %s", picked.name, what);
    env.tree_walk(run.cand[0], walk);
    mu = channel_mu(run, 0);
    k_bits = int'(run.cand[0].a) + CRC_W;
    pe = env.pass_end(run, 0, env.adaptive_en);

    // record and statistics of the specification, the metric from the model where the
    // specification does not give it
    want = '0;
    want.status = ST_NOT_FOUND;
    want.reran = env.adaptive_en && part != 2;
    want.aborted = part == 0;
    want.metric = (part == 0) ? pe.least[1] : pe.rec.metric;
    stats = '0;
    stats.passes = want.reran ? 2 : 1;
    stats.reruns = want.reran ? 1 : 0;
    if (part == 0) begin
      stats.aborts = 1;
      stats.depth  = 32'(k_bits);
    end
    $display("%s: %s (cce %0d level %0d A %0d), words %08h %08h, mu %0d", test_name, run.name,
             run.cand[0].first_cce, run.cand[0].level, run.cand[0].a, run.line[w2], run.line[w8],
             mu);
    if (env.adaptive_en && open2)
      $display("%s: list size 2 to the %s, 256 M %0d, open word", test_name, step_str(pe.last[0]),
               256 * int'(pe.least[0]));
    else if (env.adaptive_en)
      $display("%s: list size 2 to the %s, 256 M %0d, R %0d, Or mu %0d", test_name, step_str(
               pe.last[0]), 256 * int'(pe.least[0]), offset2 * mu,
               unit * ((part == 2) ? rerun - 1 : rerun) * mu);
    if (pe.decoded[1]) begin
      ending = "not found";
      if (pe.line_abort[1]) ending = "line abort";
      $display("%s: list size 8 to the %s, 256 M %0d, R %0d, %s", test_name, step_str(pe.last[1]),
               256 * int'(pe.least[1]), ((part == 1) ? offset8 + 1 : offset8) * mu, ending);
    end

    // the model against the specification
    if (env.adaptive_en && (!reaches_end(pe, 0, walk.size()) || pe.found[0] || pe.line_abort[0]))
      tb_error({test_name, " ", run.name,
                ": the model's list-2 pass does not reach its end not found"});
    if (part == 0 && (!pe.line_abort[1] || pe.crc_abort[1] || pe.steps[1] != walk.size()))
      tb_error($sformatf("%s %s: the model's list-8 pass ends at the %s", test_name, run.name,
                         step_str(pe.last[1])));
    if (part == 1 && (!reaches_end(pe, 1, walk.size()) || pe.line_abort[1] || pe.found[1]))
      tb_error({test_name, " ", run.name,
                ": the model's list-8 pass does not reach its end not found"});
    if (part == 2 && pe.decoded[1])
      tb_error({test_name, " ", run.name, ": the model reruns the pass"});
    model = {rec_str(pe.rec), ", ", stats_str(pe.stats)};
    spec  = {rec_str(want), ", ", stats_str(stats)};
    if (pe.rec !== want || pe.stats != stats)
      tb_error($sformatf(
               "%s %s: the model gives %s, the specification %s", test_name, run.name, model,
               spec));

    // the block against both
    run_alone(run, {test_name, " ", run.name}, seen);
    if (!env.act_rec.exists(env.g_total - 1)) begin
      tb_error($sformatf("%s %s: record not read", test_name, run.name));
      continue;
    end
    r = env.act_rec[env.g_total-1];
    $display("%s: %s, record %s, %s", test_name, what, rec_str(r), stats_str(seen));
    if (r !== want)
      tb_error($sformatf("%s %s: record %s, expected %s", test_name, run.name, rec_str(r),
                         rec_str(want)));
    if (seen != stats)
      tb_error($sformatf("%s %s: %s, expected %s", test_name, run.name, stats_str(seen),
                         stats_str(stats)));
  end
endtask

task automatic test_rerun_last(output string why);
  job_c list[$];
  env.load_vectors(list, why);
  if (why != "") return;
  foreach (list[k]) begin
    int w2;
    int w8;
    if (list[k].tx.size() == 0) begin
      why = $sformatf("%s: job %0d needs DCIs", env.vec_path, k);
      return;
    end
    foreach (list[k].cand[i]) begin
      if (list[k].cand[i].level != list[k].cand[0].level) begin
        why = $sformatf("%s: job %0d mixes levels", env.vec_path, k);
        return;
      end
    end
    foreach (list[k].tx[t]) begin
      if (tx_rnti_index(list[k], list[k].tx[t]) >= 0) begin
        why = $sformatf("%s: job %0d sends DCI %0d to an RNTI of the job", env.vec_path, k, t);
        return;
      end
    end
    w2 = int'(level_index(list[k].cand[0].level));
    w8 = LEVELS + w2;
    if (!list[k].line_given[w2] || list[k].line[w2][7:0] != 0 || !list[k].line_given[w8] ||
        list[k].line[w8][7:0] != 0) begin
      why = $sformatf("%s: job %0d needs flat or open words of both list sizes", env.vec_path, k);
      return;
    end
  end
  env.memory_for_bound();
  foreach (list[k]) rerun_last_job(list[k], k);
endtask

// Bits 15:8 of a list-8 word are stored and never used. Every list-8 word is written with them
// set, the words of the case or the defaults below, and the model must give the records and
// statistics that it gives with them clear.
task automatic test_line8_unused(output string why);
  job_c list[$];
  int reruns;
  env.load_vectors(list, why);
  if (why != "") return;
  reruns = 0;
  foreach (list[k]) begin
    job_c plain;
    bit same;
    if (list[k].llr.size() == 0) plant_job(list[k]);
    for (int g = 0; g < LEVELS; g++) begin
      logic [31:0] word;
      word = list[k].line_given[LEVELS+g] ? list[k].line[LEVELS+g] : 32'(LINE_DEFAULTS[1][g]);
      list[k].line[LEVELS+g] = {word[31:16], 8'hFF, word[7:0]};
      list[k].line_given[LEVELS+g] = 1'b1;
    end
    plain = new list[k];
    for (int g = 0; g < LEVELS; g++) plain.line[LEVELS+g][15:8] = 8'h00;
    env.expect_job(plain);
    env.expect_job(list[k]);
    if (!plain.exp_known || !list[k].exp_known) begin
      why = "no reference model";
      return;
    end
    same = plain.exp_stats == list[k].exp_stats && plain.exp_rec.size() == list[k].exp_rec.size();
    foreach (plain.exp_rec[i]) if (same && plain.exp_rec[i] != list[k].exp_rec[i]) same = 1'b0;
    if (!same) begin
      why = $sformatf("job %0d: the model uses bits 15:8 of a list-8 word", k);
      return;
    end
    foreach (list[k].exp_rec[i]) if (list[k].exp_rec[i].reran) reruns++;
  end
  $display("%s: %0d reruns in the model records", test_name, reruns);
  if (env.adaptive_en && reruns == 0) begin
    why = $sformatf("%s: no rerun in the model records, so the rerun test is not exercised",
                    env.vec_path);
    return;
  end
  env.memory_for_bound();
  env.run_jobs(list, 64, test_name);
endtask

task automatic run_line_test(string name, output bit handled, output string why);
  handled = 1'b1;
  why = "";
  env.reader_hold = 1'b0;
  case (name)
    "line_end": test_line_end(why);
    "line_low_snr": test_line_low_snr(why);
    "rerun_found": test_rerun_found(why);
    "line_last": test_line_last(why);
    "line_least": test_line_least(why, 1'b1);
    "line_least_noise": test_line_least(why, 1'b0);
    "rerun_last": test_rerun_last(why);
    "margin_rerun": test_margin_rerun(why);
    "line_reset_words": test_line_reset_words(why);
    "line8_unused": test_line8_unused(why);
    "abort_depth": test_abort_depth_levels(DEPTH_LEVELS_ALL, DEPTH_LEVELS_ALL, why);
    "abort_depth36": test_abort_depth_levels(DEPTH_LEVELS_ALL, ~DEPTH_LEVEL_ONE, why);
    "abort_depth36_level1": test_abort_depth_levels(DEPTH_LEVEL_ONE, DEPTH_LEVEL_ONE, why);
    default: handled = 1'b0;
  endcase
  if (handled && why == "" && errors == 0 && !REF_MODEL) why = "no reference model";
endtask
