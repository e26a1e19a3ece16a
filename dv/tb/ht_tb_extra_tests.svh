// a later job at another base whose first pick is a config error, followed only by candidates in
// the window that the previous job left in the cache, so a cache not cleared for the job gives
// records of the previous job's LLRs
task automatic test_cache_error_first(output string why);
  job_c list[$];
  env.load_vectors(list, why);
  if (why != "") return;
  if (list.size() < 2) begin
    why = $sformatf("%s holds %0d job, two are needed", env.vec_path, list.size());
    return;
  end
  for (int k = 1; k < list.size(); k++) begin
    int last_window;
    cand_word_t kept[$];
    last_window = -1;
    foreach (list[k-1].cand[i]) begin
      if (cand_is_valid(list[k-1].cand[i]) && int'(list[k-1].cand[i].first_cce[7:4]) > last_window)
        last_window = int'(list[k-1].cand[i].first_cce[7:4]);
    end
    foreach (list[k].cand[i]) begin
      if (cand_is_valid(list[k].cand[i]) && int'(list[k].cand[i].first_cce[7:4]) == last_window)
        kept.push_back(list[k].cand[i]);
    end
    if (kept.size() == 0 || list[k].base == list[k-1].base) begin
      why = $sformatf(
          "%s: job %0d needs another base and a candidate in window %0d",
          env.vec_path,
          k,
          last_window
      );
      return;
    end
    kept.push_front(make_cand(0, 3, 40));
    list[k].cand = kept;
  end
  env.memory_for_bound();
  env.run_jobs(list, 64, test_name);
endtask

task automatic run_extra_test(string name, output bit handled, output string why);
  handled = 1'b1;
  why = "";
  case (name)
    "cache_error_first": test_cache_error_first(why);
    default: handled = 1'b0;
  endcase
  if (handled && why == "" && errors == 0 && !REF_MODEL) why = "no reference model";
endtask
