// payload signature of the compare table: XOR of the four 24-bit words of the payload field
function automatic logic [23:0] payload_signature(logic [A_MAX-1:0] payload);
  logic [23:0] signature;
  signature = '0;
  for (int w = 0; w < A_MAX / 24; w++) signature ^= payload[24*w+:24];
  return signature;
endfunction

// Two DCIs for the same RNTI and A on overlapping candidates, with payloads that differ but share
// a signature. Job 1 of the vector file holds a level-8 DCI, which is written at LLR magnitude 1
// over CCEs 0 to 7 of the level-16 DCI of job 0. The level-8 candidate sees only its own DCI,
// and the level-16 candidate, whose repetition combining adds CCEs 8 to 15 at magnitude 8, sees
// only the level-16 DCI.
task automatic test_dup_signature(output string why);
  job_c list[$];
  job_c one[$];
  job_c job;
  tx_c low;
  tx_c high;
  bit same_signature;
  longint first;
  env.load_vectors(list, why);
  if (why != "") return;
  if (list.size() != 2 || list[0].tx.size() != 1 || list[1].tx.size() != 1) begin
    why = $sformatf("%s must hold two jobs of one DCI each", env.vec_path);
    return;
  end
  job  = list[0];
  high = job.tx[0];
  low  = list[1].tx[0];
  if (low.level != 8 || high.level != 16 || low.first_cce != high.first_cce || low.a != high.a ||
      low.rnti != high.rnti || job.sigma != 0.0) begin
    why = "the two DCIs must be noiseless, at levels 8 and 16 on the same first CCE, same A and RNTI";
    return;
  end
  same_signature = payload_signature(low.payload) == payload_signature(high.payload);
  if (low.payload == high.payload || !same_signature) begin
    why = $sformatf("payloads %024h and %024h do not collide", low.payload, high.payload);
    return;
  end

  plant_job(job);
  for (int k = 0; k < CCE_LLRS * low.level; k++)
    job.llr[CCE_LLRS*low.first_cce+k] = (low.bits.getc(k) == "1") ? -LLR_IN_W'(1) : LLR_IN_W'(1);
  job.tx.push_front(low);

  one.push_back(job);
  env.memory_for_bound();
  env.run_jobs(one, 64, test_name);
  if (errors > 0) return;

  // candidates 0 and 1 are both found, 2 and 3 are duplicates of the one with their payload
  first = job.g_start;
  for (int i = 0; i < job.count(); i++) begin
    record_t r;
    record_t want;
    r = env.act_rec[first+i];
    want = '0;
    want.cand = CAND_W'(i);
    case (i)
      0: begin
        want.status  = ST_FOUND;
        want.payload = low.payload;
      end
      1: begin
        want.status  = ST_FOUND;
        want.payload = high.payload;
      end
      default: begin
        want.status  = ST_DUPLICATE;
        want.payload = (job.cand[i].level == 8) ? '0 : A_MAX'(1);
      end
    endcase
    if (r.status != want.status || r.payload != want.payload)
      tb_error($sformatf(
               "candidate %0d: %s, expected status %0d payload %024h",
               i,
               rec_str(
                   r
               ),
               want.status,
               want.payload
               ));
  end
endtask

// Ring of the largest size, run through the wrap of its indices from 65535 to 0. Every index can
// reach its top only through records, so jobs of 48 config-error candidates fill the ring, and a
// job that straddles the wrap is followed by read-index writes on both sides of it.
task automatic test_ring_wrap_max(output string why);
  localparam int JOB_CANDS = CAND_MAX;
  localparam int INDEX_SPAN = 2 * RING_SIZE_MAX;
  localparam int FREE_BATCH = 4096;
  int fillers;
  longint start;
  job_c job;

  why = "";
  fillers = INDEX_SPAN / JOB_CANDS;
  env.host.configure(env.seed, 0);
  env.mem.set_low_pct(0);
  env.mem.b_delay = 0;
  env.set_ring(RING_AT, RING_SIZE_MAX);
  env.set_irq_enable(2'b00);
  start = tbif.cycle;

  // filler jobs, up to one job short of the wrap
  for (int n = 0; n < fillers; n++) begin
    while (env.jobs.size() - env.jobs_done > SLOTS - 2) @(posedge clk);
    job = env.config_job(JOB_CANDS);
    env.stage_job(job, 1'b0);
    env.doorbell(job, OKAY, $sformatf("filler job %0d", n));
    if (env.g_done - env.g_read >= FREE_BATCH) free_records(env.done_before(tbif.cycle - 2));
    if (errors > 0) return;
  end
  env.wait_jobs_done(fillers, 1_000_000, "filler jobs");
  env.wait_cycles(4);
  free_records(env.g_done);
  env.reg_expect(REG_RING_WR, 32'(env.ring_index(env.g_total)), "RING_WR before the wrap");
  env.reg_expect(REG_RING_RSV, 32'(env.ring_index(env.g_total)), "RING_RSV before the wrap");
  env.reg_expect(REG_RING_RD, 32'(env.ring_index(env.g_total)), "RING_RD before the wrap");
  $display("ring_wrap_max: indices at %0d after %0d cycles", env.ring_index(env.g_total),
           tbif.cycle - start);

  // the job across the wrap, its records split at the ring end
  job = env.config_job(JOB_CANDS, 2);
  env.stage_job(job, 1'b0);
  env.doorbell(job, OKAY, "job across the wrap");
  env.wait_jobs_done(fillers + 1, 100_000, "job across the wrap");
  env.wait_cycles(4);
  env.reg_expect(REG_RING_RSV, 32'(env.ring_index(env.g_total)), "RING_RSV after the wrap");
  env.reg_expect(REG_RING_WR, 32'(env.ring_index(env.g_total)), "RING_WR after the wrap");
  if (env.ring_index(env.g_total) >= JOB_CANDS) begin
    why = $sformatf("the job did not cross the wrap, indices end at %0d",
                    env.ring_index(env.g_total));
    return;
  end

  // read index span from before the wrap to after it
  begin
    int rd;
    int wr;
    rd = env.ring_rd;
    wr = env.ring_index(env.g_total);
    env.reg_write(REG_RING_RD, 32'(wr + 1), SLVERR, 4'hF, "RING_RD past RING_WR after the wrap");
    env.reg_write(REG_RING_RD, 32'(rd - 1), SLVERR, 4'hF, "RING_RD behind itself before the wrap");
    env.reg_expect(REG_RING_RD, 32'(rd), "RING_RD after refused writes");
    for (longint g = env.g_read; g < env.g_total; g++) env.check_record(g);
    env.g_freed_sent = env.g_total;
    env.reg_write(REG_RING_RD, 32'(INDEX_SPAN - 1), OKAY, 4'hF, "RING_RD at its largest value");
    env.reg_write(REG_RING_RD, 32'h0, OKAY, 4'hF, "RING_RD wrapped to 0");
    env.reg_write(REG_RING_RD, 32'(wr), OKAY, 4'hF, "RING_RD to RING_WR after the wrap");
    env.g_read  = env.g_total;
    env.g_freed = env.g_total;
    env.ring_rd = wr;
    env.note_room();
  end

  // an ordinary job after the wrap
  job = env.config_job(JOB_CANDS, 3);
  env.run_config_job(job, "job after the wrap");
  env.check_quiet("ring wrap at the largest size");
  $display("ring_wrap_max: %0d records in %0d cycles", env.g_total, tbif.cycle - start);
endtask

// records up to g checked and handed back to the ring
task automatic free_records(longint upto);
  if (upto <= env.g_read) return;
  for (longint g = env.g_read; g < upto; g++) env.check_record(g);
  env.g_freed_sent = upto;
  env.reg_write(REG_RING_RD, 32'(env.ring_index(upto)), OKAY, 4'hF, "freeing records");
  env.g_read  = upto;
  env.g_freed = upto;
  env.ring_rd = env.ring_index(upto);
  env.note_room();
endtask

task automatic run_corner_test(string name, output bit handled, output string why);
  handled = 1'b1;
  why = "";
  case (name)
    "dup_signature": test_dup_signature(why);
    "ring_wrap_max": test_ring_wrap_max(why);
    default: handled = 1'b0;
  endcase
  if (handled && why == "" && errors == 0 && !REF_MODEL && name == "dup_signature")
    why = "no reference model";
endtask
