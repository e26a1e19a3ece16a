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

task automatic run_corner_test(string name, output bit handled, output string why);
  handled = 1'b1;
  why = "";
  case (name)
    "dup_signature": test_dup_signature(why);
    default: handled = 1'b0;
  endcase
  if (handled && why == "" && errors == 0 && !REF_MODEL && name == "dup_signature")
    why = "no reference model";
endtask
