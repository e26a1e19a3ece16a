module tb_ref;

  import ht_pkg::*;
  import ht_tables_pkg::*;
  import ht_ref_pkg::*;

  // verilator lint_off UNUSEDSIGNAL

  typedef struct {
    int first;
    int level;
    int a;
    logic [15:0] rnti;
    logic [A_MAX-1:0] payload;
    string bits;
  } tx_t;

  typedef struct {
    ref_job_t job;
    real sigma;
    real scale;
    int noise_seed;
    tx_t tx[$];
  } vec_job_t;

  typedef line_t line_table_t[2][LEVELS];

  // Defaults of the interface specification (Metric line words), by list size and level. The
  // package LINE_DEFAULTS must equal them, which ref_abort_depth checks.
  localparam line_table_t SPEC_DEFAULTS = '{
      '{32'h026E_0903, 32'h02DC_0043, 32'h083E_0F57, 32'h1DC5_0028, 32'h1FA8_0046},
      '{32'h01F4_0007, 32'h026E_0042, 32'h1AC7_0021, 32'h1EBC_0025, 32'h20CB_0044}
  };

  // mu that makes the offset count in metric units, for tests that set lines by hand
  localparam int MU_UNIT = 256;

  int failures = 0;
  string first_failure = "";

  function automatic void check(bit ok, string what);
    if (!ok) begin
      if (failures == 0) first_failure = what;
      failures++;
      $display("check failed: %s", what);
    end
  endfunction

  function automatic ref_job_t empty_job();
    ref_job_t job;
    job.cand_count = 0;
    job.rnti_count = 1;
    for (int r = 0; r < 4; r++) job.rnti[r] = '0;
    for (int c = 0; c < CAND_MAX; c++) job.cand[c] = '0;
    for (int s = 0; s < 2; s++) begin
      for (int g = 0; g < LEVELS; g++) begin
        job.line[s][g] = LINE_DEFAULT;
        job.line_written[s][g] = 1'b0;
      end
    end
    return job;
  endfunction

  function automatic line_t make_line(int offset, int slope, int rerun = 0);
    return line_t'({16'(offset), 8'(rerun), 8'(slope)});
  endfunction

  function automatic void set_lines(ref ref_job_t job, input line_table_t lines);
    for (int s = 0; s < 2; s++) begin
      for (int g = 0; g < LEVELS; g++) begin
        job.line[s][g] = lines[s][g];
        job.line_written[s][g] = 1'b1;
      end
    end
  endfunction

  function automatic line_table_t same_lines(line_t line);
    line_table_t lines;
    for (int s = 0; s < 2; s++) for (int g = 0; g < LEVELS; g++) lines[s][g] = line;
    return lines;
  endfunction

  function automatic cand_word_t make_cand(int first, int level, int a);
    cand_word_t c;
    c = '0;
    c.first_cce = CCE_W'(first);
    c.level = LEVEL_W'(level);
    c.a = A_W'(a);
    return c;
  endfunction

  function automatic logic [5:0] quantize(real value);
    int q;
    q = int'(value);
    if (q > LLR_IN_MAX) q = LLR_IN_MAX;
    if (q < -LLR_IN_MAX - 1) q = -LLR_IN_MAX - 1;
    return 6'(q);
  endfunction

  // standard normal by Box-Muller on the simulator's own generator, so it differs from numpy
  function automatic real normal();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.141592653589793 * u2);
  endfunction

  // f, g, penalties and metric saturation
  task automatic test_primitives();
    check(ref_f(-8'sd5, 8'sd3) == -8'sd3, "f of mixed signs");
    check(ref_f(-8'sd5, -8'sd3) == 8'sd3, "f of two negatives");
    check(ref_f(8'sd0, -8'sd4) == 8'sd0, "f with a zero");
    check(ref_g(8'sd100, 8'sd100, 1'b0) == 8'sd127, "g positive saturation");
    check(ref_g(8'sd100, -8'sd100, 1'b1) == -8'sd127, "g negative saturation");
    check(ref_g(8'sd20, 8'sd5, 1'b1) == -8'sd15, "g with partial sum 1");
    check(ref_g(-8'sd20, 8'sd5, 1'b0) == -8'sd15, "g with partial sum 0");
    check(ref_penalty(1'b0, -8'sd9) == 16'd9, "penalty of 0 on a negative llr");
    check(ref_penalty(1'b1, -8'sd9) == 16'd0, "penalty of 1 on a negative llr");
    check(ref_penalty(1'b1, 8'sd9) == 16'd9, "penalty of 1 on a positive llr");
    check(ref_penalty(1'b0, 8'sd0) == 16'd0 && ref_penalty(1'b1, 8'sd0) == 16'd0,
          "penalty on a zero llr");
    check(ref_pm_add(16'd65530, 16'd127) == 16'hFFFF, "metric saturation");
  endtask

  task automatic run_select(string name, bit list8, logic [15:0] pm[8], bit live[8],
                            logic [15:0] pen0[8], logic [15:0] pen1[8], int exp_parent[8],
                            bit exp_u[8], logic [15:0] exp_pm[8], int exp_count);
    int parent[8];
    bit u[8];
    logic [15:0] new_pm[8];
    bit new_live[8];
    ref_select(list8, pm, live, pen0, pen1, parent, u, new_pm, new_live);
    for (int r = 0; r < 8; r++) begin
      check(new_live[r] == (r < exp_count), $sformatf("%s: lane %0d live", name, r));
      if (r < exp_count) begin
        check(parent[r] == exp_parent[r] && u[r] == exp_u[r] && new_pm[r] == exp_pm[r], $sformatf(
              "%s: lane %0d got parent %0d u %0d metric %0d", name, r, parent[r], u[r], new_pm[r]));
      end
    end
  endtask

  task automatic test_select();
    logic [15:0] pm[8];
    bit live[8];
    logic [15:0] pen0[8];
    logic [15:0] pen1[8];

    // all-equal metrics, ties go to the lower child index
    pm   = '{default: 16'd0};
    live = '{1, 1, 1, 1, 0, 0, 0, 0};
    pen0 = '{default: 16'd0};
    pen1 = '{default: 16'd0};
    run_select("all equal", 1'b1, pm, live, pen0, pen1, '{0, 0, 1, 1, 2, 2, 3, 3},
               '{0, 1, 0, 1, 0, 1, 0, 1}, '{default: 16'd0}, 8);

    // paths 10 and 12, a frozen leaf adds 20 to the first, then a fork with |llr| 5
    pm = '{default: 16'd0};
    live = '{1, 1, 0, 0, 0, 0, 0, 0};
    pm[0] = ref_pm_add(16'd10, ref_penalty(1'b0, -8'sd20));
    pm[1] = ref_pm_add(16'd12, ref_penalty(1'b0, 8'sd3));
    check(pm[0] == 16'd30 && pm[1] == 16'd12, "frozen leaf penalties");
    pen0 = '{default: 16'd0};
    pen1 = '{default: 16'd0};
    for (int p = 0; p < 2; p++) begin
      pen0[p] = ref_penalty(1'b0, 8'sd5);
      pen1[p] = ref_penalty(1'b1, 8'sd5);
    end
    run_select("unsorted parents at list 2", 1'b0, pm, live, pen0, pen1, '{1, 1, 0, 0, 0, 0, 0, 0},
               '{0, 1, 0, 0, 0, 0, 0, 0}, '{12, 17, 0, 0, 0, 0, 0, 0}, 2);
    run_select("unsorted parents at list 8", 1'b1, pm, live, pen0, pen1, '{1, 1, 0, 0, 0, 0, 0, 0},
               '{0, 1, 0, 1, 0, 0, 0, 0}, '{12, 17, 30, 35, 0, 0, 0, 0}, 4);

    // equal metrics from different parents
    pm   = '{default: 16'd0};
    live = '{1, 1, 0, 0, 0, 0, 0, 0};
    pen0 = '{3, 0, 0, 0, 0, 0, 0, 0};
    pen1 = '{0, 3, 0, 0, 0, 0, 0, 0};
    run_select("tie across parents", 1'b0, pm, live, pen0, pen1, '{0, 1, 0, 0, 0, 0, 0, 0},
               '{1, 0, 0, 0, 0, 0, 0, 0}, '{0, 0, 0, 0, 0, 0, 0, 0}, 2);

    // first fork of a pass
    live = '{1, 0, 0, 0, 0, 0, 0, 0};
    pen0 = '{0, 0, 0, 0, 0, 0, 0, 0};
    pen1 = '{6, 0, 0, 0, 0, 0, 0, 0};
    run_select("single path", 1'b1, pm, live, pen0, pen1, '{0, 0, 0, 0, 0, 0, 0, 0},
               '{0, 1, 0, 0, 0, 0, 0, 0}, '{0, 6, 0, 0, 0, 0, 0, 0}, 2);

    // empty lanes in the middle of the list
    pm   = '{7, 99, 4, 99, 0, 0, 0, 0};
    live = '{1, 0, 1, 0, 0, 0, 0, 0};
    pen0 = '{0, 0, 2, 0, 0, 0, 0, 0};
    pen1 = '{6, 0, 0, 0, 0, 0, 0, 0};
    run_select("empty lanes skipped", 1'b1, pm, live, pen0, pen1, '{2, 2, 0, 0, 0, 0, 0, 0},
               '{1, 0, 0, 1, 0, 0, 0, 0}, '{4, 6, 7, 13, 0, 0, 0, 0}, 4);

    // saturated metrics tie by index
    pm   = '{16'd65530, 16'd65535, 0, 0, 0, 0, 0, 0};
    live = '{1, 1, 0, 0, 0, 0, 0, 0};
    pen0 = '{0, 0, 0, 0, 0, 0, 0, 0};
    pen1 = '{127, 127, 0, 0, 0, 0, 0, 0};
    run_select("saturated metrics", 1'b1, pm, live, pen0, pen1, '{0, 0, 1, 1, 0, 0, 0, 0},
               '{0, 1, 0, 1, 0, 0, 0, 0}, '{65530, 65535, 65535, 65535, 0, 0, 0, 0}, 4);

    // full list, best 8 of 16
    pm   = '{0, 1, 2, 3, 4, 5, 6, 7};
    live = '{default: 1'b1};
    pen0 = '{default: 16'd0};
    pen1 = '{default: 16'd1};
    run_select("best 8 of 16", 1'b1, pm, live, pen0, pen1, '{0, 0, 1, 1, 2, 2, 3, 3},
               '{0, 1, 0, 1, 0, 1, 0, 1}, '{0, 1, 1, 2, 2, 3, 3, 4}, 8);
    pen1 = '{default: 16'd10};
    run_select("best 8 of 16, all zero decisions", 1'b1, pm, live, pen0, pen1,
               '{0, 1, 2, 3, 4, 5, 6, 7}, '{default: 1'b0}, '{0, 1, 2, 3, 4, 5, 6, 7}, 8);
  endtask

  // code parameters against the package functions, table sanity for every valid (A, level)
  task automatic test_tables();
    int levels[5] = '{1, 2, 4, 8, 16};
    int cases = 0;
    for (int m = 0; m < K_MAX; m++)
      check(ref_crc_row(m) == CRC_ROWS[m], $sformatf("crc row %0d", m));
    for (int a = A_MIN; a <= A_MAX; a++)
      check(ref_crc_init(a) == CRC_INITS[a], $sformatf("crc init %0d", a));
    for (int g = 0; g < 5; g++) begin
      for (int a = A_MIN; a <= A_MAX; a++) begin
        code_t code;
        bit frozen[NMAX];
        int role[K_MAX];
        node_class_e cls[2*NMAX];
        int size;
        int info;
        bit seen[K_MAX];
        if (a + CRC_W > CCE_LLRS * levels[g]) continue;
        cases++;
        code = ref_code(a, levels[g]);
        size = 1 << code.n_log;
        check(code.k == K_W'(a + CRC_W) && code.e == E_W'(CCE_LLRS * levels[g]), $sformatf(
              "K and E for A %0d level %0d", a, levels[g]));
        check(code.n_log == mother_n_log(code.k, code.e), $sformatf(
              "N for A %0d level %0d: model %0d, package %0d",
              a,
              levels[g],
              code.n_log,
              mother_n_log(
                  code.k, code.e
              )
              ));
        check(code.mode == rm_mode(code.k, code.e, code.n_log), $sformatf(
              "mode for A %0d level %0d", a, levels[g]));
        ref_tables(code, frozen, role, cls);
        info = 0;
        for (int i = 0; i < NMAX; i++) begin
          if (!frozen[i]) info++;
          if (i >= size) check(frozen[i], $sformatf("leaf %0d above N unfrozen", i));
        end
        check(info == int'(code.k), $sformatf("info leaves for A %0d level %0d", a, levels[g]));
        for (int k = 0; k < K_MAX; k++) seen[k] = 1'b0;
        for (int k = 0; k < int'(code.k); k++) begin
          if (role[k] >= 0 && role[k] < int'(code.k)) seen[role[k]] = 1'b1;
        end
        for (int k = 0; k < int'(code.k); k++)
        check(seen[k], $sformatf("interleaver for K %0d", code.k));
        for (int i = 0; i < size; i++) begin
          check(cls[size+i] == (frozen[i] ? NODE_RATE0 : NODE_RATE1), "leaf class");
        end
      end
    end
    $display("tables checked for %0d (A, level) pairs", cases);
  endtask

  task automatic test_valid();
    check(ref_cand_valid(make_cand(0, 1, 12)), "valid A 12 level 1");
    check(!ref_cand_valid(make_cand(0, 1, 11)), "A 11 refused");
    check(!ref_cand_valid(make_cand(0, 8, 97)), "A 97 refused");
    check(!ref_cand_valid(make_cand(0, 3, 40)), "level 3 refused");
    check(!ref_cand_valid(make_cand(0, 0, 40)), "level 0 refused");
    check(ref_cand_valid(make_cand(0, 1, 84)), "K 108 at level 1");
    check(!ref_cand_valid(make_cand(0, 1, 85)), "K 109 at level 1 refused");
    check(ref_cand_valid(make_cand(255, 1, 40)), "last CCE 255");
    check(!ref_cand_valid(make_cand(255, 2, 40)), "last CCE 256 refused");
    check(ref_cand_valid(make_cand(240, 16, 96)), "level 16 at CCE 240");
    check(!ref_cand_valid(make_cand(248, 16, 96)), "level 16 at CCE 248 refused");
  endtask

  task automatic test_recover();
    code_t code;
    logic [5:0] e_llr[$];
    logic signed [7:0] d[NMAX];
    int expect_y[32];

    // repeated -32 is read as -31 and saturates
    code = '0;
    code.n_log = 5;
    code.e = 200;
    code.mode = RM_REPEAT;
    e_llr.delete();
    for (int k = 0; k < 200; k++) e_llr.push_back(6'b100000);
    ref_recover(code, e_llr, d);
    for (int i = 0; i < NMAX; i++)
      check(d[i] == ((i < 32) ? -8'sd127 : 8'sd0), "repetition saturation");

    // two copies combined on the first eight positions
    code.e = 40;
    e_llr.delete();
    for (int k = 0; k < 40; k++) e_llr.push_back(6'(k % 5 - 2));
    for (int n = 0; n < 32; n++) expect_y[n] = n % 5 - 2 + ((n < 8) ? (n + 32) % 5 - 2 : 0);
    ref_recover(code, e_llr, d);
    for (int n = 0; n < 32; n++)
      check(d[int'(SUBBLOCK_PATTERN[n])] == 8'(expect_y[n]), "repetition combining");

    // puncturing leaves the first N - E positions at zero
    code.e = 20;
    code.mode = RM_PUNCTURE;
    e_llr.delete();
    for (int k = 0; k < 20; k++) e_llr.push_back(6'(k - 10));
    ref_recover(code, e_llr, d);
    for (int n = 0; n < 32; n++) begin
      check(d[int'(SUBBLOCK_PATTERN[n])] == 8'((n < 12) ? 0 : n - 12 - 10), "puncturing fill");
    end

    // shortening sets the last N - E positions to +127
    code.mode = RM_SHORTEN;
    ref_recover(code, e_llr, d);
    for (int n = 0; n < 32; n++) begin
      check(d[int'(SUBBLOCK_PATTERN[n])] == 8'((n < 20) ? n - 10 : 127), "shortening fill");
    end
  endtask

  task automatic test_duplicates();
    ref_job_t job;
    record_t  rec [$];
    record_t  r;
    job = empty_job();
    job.cand_count = 6;
    job.cand[0] = make_cand(0, 1, 20);
    job.cand[1] = make_cand(0, 2, 20);
    job.cand[2] = make_cand(1, 1, 20);
    job.cand[3] = make_cand(1, 1, 20);
    job.cand[4] = make_cand(1, 1, 21);
    job.cand[5] = make_cand(1, 1, 20);
    rec.delete();
    for (int c = 0; c < 6; c++) begin
      r = '0;
      r.status = ST_FOUND;
      r.cand = CAND_W'(c);
      r.payload = 96'h5A5;
      rec.push_back(r);
    end
    rec[5].rnti_idx = 2'd1;
    ref_mark_duplicates(job, rec);
    check(rec[0].status == ST_FOUND, "first record stays found");
    check(rec[1].status == ST_DUPLICATE && rec[1].payload == 96'd0, "overlap makes a duplicate");
    check(rec[2].status == ST_FOUND, "a duplicate is not compared against later records");
    check(rec[3].status == ST_DUPLICATE && rec[3].payload == 96'd2, "duplicate names the earliest");
    check(rec[4].status == ST_FOUND, "another A is no duplicate");
    check(rec[5].status == ST_FOUND, "another RNTI is no duplicate");
  endtask

  function automatic bit read_vectors(string path, ref vec_job_t jobs[$]);
    int fd;
    string line;
    string word;
    vec_job_t current;
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    forever begin
      if ($fgets(line, fd) == 0) break;
      if ($sscanf(line, "%s", word) != 1) continue;
      if (word == "job") begin
        logic [39:0] base;
        int count;
        logic [15:0] rnti[4];
        current.job = empty_job();
        current.sigma = 0.0;
        current.scale = 1.0;
        current.noise_seed = 0;
        current.tx.delete();
        void'($sscanf(
            line, "job %h %d %h %h %h %h", base, count, rnti[0], rnti[1], rnti[2], rnti[3]
        ));
        current.job.rnti_count = count;
        current.job.rnti = rnti;
      end else if (word == "noise") begin
        void'($sscanf(line, "noise %f %f %d", current.sigma, current.scale, current.noise_seed));
      end else if (word == "cand") begin
        int first;
        int level;
        int a;
        void'($sscanf(line, "cand %d %d %d", first, level, a));
        current.job.cand[current.job.cand_count] = make_cand(first, level, a);
        current.job.cand_count++;
      end else if (word == "tx") begin
        tx_t tx;
        int  e;
        void'($sscanf(
            line,
            "tx %d %d %d %h %h %d %s",
            tx.first,
            tx.level,
            tx.a,
            tx.rnti,
            tx.payload,
            e,
            tx.bits
        ));
        current.tx.push_back(tx);
      end else if (word == "line") begin
        int index;
        logic [31:0] value;
        void'($sscanf(line, "line %d %h", index, value));
        current.job.line[index/LEVELS][index%LEVELS] = line_t'(value);
        current.job.line_written[index/LEVELS][index%LEVELS] = 1'b1;
      end else if (word == "end") begin
        jobs.push_back(current);
      end
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  // coreset llrs of a vector job, noise only on cces without a tx
  function automatic void plant(vec_job_t vj, ref logic [5:0] llr[$]);
    int last = 0;
    real y[$];
    for (int c = 0; c < vj.job.cand_count; c++) begin
      int end_cce = int'(vj.job.cand[c].first_cce) + int'(vj.job.cand[c].level);
      if (end_cce > last) last = end_cce;
    end
    foreach (vj.tx[t]) begin
      if (vj.tx[t].first + vj.tx[t].level > last) last = vj.tx[t].first + vj.tx[t].level;
    end
    y.delete();
    for (int i = 0; i < last * CCE_LLRS; i++) y.push_back(0.0);
    foreach (vj.tx[t]) begin
      for (int k = 0; k < vj.tx[t].bits.len(); k++) begin
        y[vj.tx[t].first*CCE_LLRS+k] = (vj.tx[t].bits[k] == "1") ? -1.0 : 1.0;
      end
    end
    if (vj.sigma != 0.0) void'($urandom(vj.noise_seed));
    llr.delete();
    for (int i = 0; i < y.size(); i++) begin
      real value = y[i];
      if (vj.sigma != 0.0) value += vj.sigma * normal();
      llr.push_back(quantize(vj.scale * value));
    end
  endfunction

  // recovered llrs of one candidate from its coreset
  function automatic code_t cand_input(cand_word_t cand, logic [5:0] llr[$],
                                       output logic signed [7:0] d[NMAX]);
    code_t code;
    logic [5:0] e_llr[$];
    int first = int'(cand.first_cce);
    int level = int'(cand.level);
    code = ref_code(int'(cand.a), level);
    e_llr.delete();
    for (int i = first * CCE_LLRS; i < (first + level) * CCE_LLRS; i++) begin
      e_llr.push_back((i < llr.size()) ? llr[i] : 6'd0);
    end
    ref_recover(code, e_llr, d);
    return code;
  endfunction

  function automatic int cand_mu(cand_word_t cand, logic [5:0] llr[$]);
    logic [5:0] e_llr[$];
    int first = int'(cand.first_cce);
    int level = int'(cand.level);
    e_llr.delete();
    for (int i = first * CCE_LLRS; i < (first + level) * CCE_LLRS; i++) begin
      e_llr.push_back((i < llr.size()) ? llr[i] : 6'd0);
    end
    return ref_channel_mu(level, e_llr);
  endfunction

  function automatic int rnti_index(ref_job_t job, logic [15:0] rnti);
    for (int r = 0; r < job.rnti_count; r++) if (job.rnti[r] == rnti) return r;
    return -1;
  endfunction

  // With every llr zero all metrics stay 0, so lane r takes child r at every fork and the lanes
  // differ only in their last three decisions, lane r holding r in binary. The crc alone then
  // settles the pass.
  function automatic pass_result_t zero_llr_pass(code_t code, int rnti_count, logic [15:0] rnti[4]);
    bit frozen[NMAX];
    int role[K_MAX];
    node_class_e cls[2*NMAX];
    int a = int'(code.a);
    int k_total = int'(code.k);
    pass_result_t result;
    result = '0;
    ref_tables(code, frozen, role, cls);
    for (int k = 0; k < k_total; k++) begin
      int tail = (k < 2) ? k + 1 : 3;
      int best = -1;
      for (int lane = 0; lane < (1 << tail) && best < 0; lane++) begin
        logic [CRC_W-1:0] syndrome = CRC_INITS[a];
        logic [RNTI_MAX-1:0] mask = '0;
        logic [A_MAX-1:0] payload = '0;
        for (int r = 0; r < rnti_count; r++) mask[r] = 1'b1;
        for (int i = 0; i <= k; i++) begin
          int j = role[i];
          bit u = (i > k - tail) ? 1'((lane >> (k - i)) & 1) : 1'b0;
          if (j < a) begin
            payload[j] = u;
            if (u) syndrome ^= CRC_ROWS[a-1-j];
          end else if (j < a + 8) begin
            if (u != syndrome[CRC_W-1-(j-a)]) mask = '0;
          end else begin
            for (int r = 0; r < RNTI_MAX; r++) begin
              if (u != (syndrome[CRC_W-1-(j-a)] ^ rnti[r][RNTI_W-1-(j-a-8)])) mask[r] = 1'b0;
            end
          end
        end
        if (mask == '0) continue;
        best = lane;
        if (k == k_total - 1) begin
          result.found   = 1'b1;
          result.depth   = K_W'(k_total);
          result.in_line = 1'b1;
          result.payload = payload;
          for (int r = RNTI_MAX - 1; r >= 0; r--) if (mask[r]) result.rnti_idx = 2'(r);
        end
      end
      if (best < 0) begin
        result.crc_abort = 1'b1;
        result.in_line = 1'b1;
        result.depth = K_W'(k + 1);
        return result;
      end
    end
    return result;
  endfunction

  // record and statistics of every decoded candidate against its passes, with the adaptive list
  // rule restated here
  task automatic check_passes(string name, ref_job_t job, logic [5:0] llr[$], record_t rec[$],
                              job_stats_t stats, bit adaptive);
    job_stats_t want;
    want = '0;
    check(rec.size() == job.cand_count, $sformatf("%s: record count", name));
    foreach (rec[c]) begin
      logic signed [7:0] d[NMAX];
      code_t code;
      pass_result_t pass;
      bit reran;
      int mu;
      check(rec[c].cand == CAND_W'(c), $sformatf("%s: record %0d candidate field", name, c));
      if (rec[c].status inside {ST_CONFIG_ERROR, ST_BUS_ERROR}) continue;
      code = cand_input(job.cand[c], llr, d);
      mu = cand_mu(job.cand[c], llr);
      reran = 1'b0;
      pass = ref_decode_pass(code, d, !adaptive, job.rnti_count, job.rnti,
                             ref_job_line(job, !adaptive, job.cand[c]), 1'b1, mu);
      want.passes++;
      if (pass.crc_abort || pass.line_abort) begin
        want.aborts++;
        want.depth += 32'(pass.depth);
      end
      if (adaptive && !pass.found && !pass.line_abort && pass.in_line) begin
        reran = 1'b1;
        pass = ref_decode_pass(code, d, 1'b1, job.rnti_count, job.rnti,
                               ref_job_line(job, 1'b1, job.cand[c]), 1'b1, mu);
        want.passes++;
        want.reruns++;
        if (pass.crc_abort || pass.line_abort) begin
          want.aborts++;
          want.depth += 32'(pass.depth);
        end
      end
      check(
          !(pass.crc_abort && pass.line_abort) && !(pass.found && (pass.crc_abort ||
            pass.line_abort)),
          $sformatf("%s: candidate %0d pass %s", name, c, pass_str(pass)));
      check(
          rec[c].metric == pass.metric && rec[c].reran == reran &&
              rec[c].aborted == (pass.crc_abort | pass.line_abort) && rec[c].reserved == '0,
          $sformatf("%s: record %0d flags and metric against its pass %s", name, c, pass_str(pass)
          ));
      if (pass.found) begin
        check(
            (rec[c].status == ST_FOUND && rec[c].payload == pass.payload) ||
                rec[c].status == ST_DUPLICATE,
            $sformatf("%s: record %0d status %0d, pass found", name, c, rec[c].status));
        check(
            rec[c].rnti_idx == pass.rnti_idx && int'(rec[c].rnti_idx) < job.rnti_count &&
              (pass.payload >> job.cand[c].a) == '0,
            $sformatf("%s: found record %0d fields", name, c));
      end else begin
        check(rec[c].status == ST_NOT_FOUND && rec[c].payload == '0 && rec[c].rnti_idx == '0,
              $sformatf("%s: not-found record %0d fields", name, c));
      end
    end
    check(stats == want, $sformatf(
          "%s: statistics %0d %0d %0d %0d, expected %0d %0d %0d %0d",
          name,
          stats.passes,
          stats.reruns,
          stats.aborts,
          stats.depth,
          want.passes,
          want.reruns,
          want.aborts,
          want.depth
          ));
  endtask

  task automatic check_job(string name, vec_job_t vj, logic [5:0] llr[$], record_t rec[$],
                           job_stats_t stats, bit adaptive, ref int found, ref int outside);
    check_passes(name, vj.job, llr, rec, stats, adaptive);

    // candidates on cces without a tx against the all-zero prediction
    if (vj.sigma == 0.0) begin
      for (int c = 0; c < vj.job.cand_count; c++) begin
        cand_word_t cw = vj.job.cand[c];
        bit touched = 1'b0;
        bit zero = 1'b1;
        logic signed [7:0] d[NMAX];
        code_t code;
        pass_result_t expect_pass;
        pass_result_t pass;
        foreach (vj.tx[t]) begin
          if (int'(cw.first_cce) < vj.tx[t].first + vj.tx[t].level &&
              vj.tx[t].first < int'(cw.first_cce) + int'(cw.level))
            touched = 1'b1;
        end
        if (touched || !ref_cand_valid(cw)) continue;
        code = cand_input(cw, llr, d);
        foreach (d[i]) if (d[i] != '0) zero = 1'b0;
        if (!zero) begin
          $display("%s: all-zero candidate %0d is shortened, not predicted", name, c);
          continue;
        end
        expect_pass = zero_llr_pass(code, vj.job.rnti_count, vj.job.rnti);
        pass = ref_decode_pass(code, d, 1'b1, vj.job.rnti_count, vj.job.rnti, LINE_DEFAULT, 1'b0);
        check(pass == expect_pass, $sformatf(
              "%s: all-zero candidate %0d gave %s, predicted %s",
              name,
              c,
              pass_str(
                  pass
              ),
              pass_str(
                  expect_pass
              )
              ));
        check(rec[c].metric == '0, $sformatf("%s: all-zero candidate %0d metric", name, c));
      end
    end

    // every noiseless tx to a job RNTI is reported once, on its own candidate or an earlier one
    foreach (vj.tx[t]) begin
      int rnti_idx = rnti_index(vj.job, vj.tx[t].rnti);
      int reporter = -1;
      logic [A_MAX-1:0] payload;
      payload = vj.tx[t].payload & ((96'd1 << vj.tx[t].a) - 96'd1);
      if (vj.sigma != 0.0) continue;
      if (rnti_idx < 0) begin
        for (int c = 0; c < vj.job.cand_count; c++) begin
          cand_word_t cw = vj.job.cand[c];
          logic signed [7:0] d[NMAX];
          code_t code;
          pass_result_t pass;
          if (int'(cw.first_cce) != vj.tx[t].first || int'(cw.level) != vj.tx[t].level ||
              int'(cw.a) != vj.tx[t].a)
            continue;
          code = cand_input(cw, llr, d);
          pass = ref_decode_pass(code, d, 1'b1, vj.job.rnti_count, vj.job.rnti,
                                 vj.job.line[1][level_index(cw.level)], 1'b1, cand_mu(cw, llr));
          $display("%s: tx on CCE %0d level %0d A %0d to RNTI %h outside the job: %s", name,
                   vj.tx[t].first, vj.tx[t].level, vj.tx[t].a, vj.tx[t].rnti, pass_str(pass));
          outside++;
          check(rec[c].status == ST_NOT_FOUND, $sformatf(
                "%s: tx on CCE %0d level %0d to RNTI %h outside the job reported (status %0d)",
                name,
                vj.tx[t].first,
                vj.tx[t].level,
                vj.tx[t].rnti,
                rec[c].status
                ));
        end
        continue;
      end
      for (int c = 0; c < vj.job.cand_count; c++) begin
        cand_word_t cw = vj.job.cand[c];
        bit own;
        bit reported;
        own = int'(cw.first_cce) == vj.tx[t].first && int'(cw.level) == vj.tx[t].level &&
            int'(cw.a) == vj.tx[t].a;
        if (!own) continue;
        if (reporter < 0) begin
          found++;
          reporter = (rec[c].status == ST_DUPLICATE) ? int'(rec[c].payload[CAND_W-1:0]) : c;
          reported = reporter <= c && rec[reporter].status == ST_FOUND &&
              rec[reporter].payload == payload && int'(rec[reporter].rnti_idx) == rnti_idx;
          check(reported, $sformatf(
                "%s: tx on CCE %0d level %0d not reported (status %0d)",
                name,
                vj.tx[t].first,
                vj.tx[t].level,
                rec[c].status
                ));
          if (reporter == c) begin
            check(rec[c].metric == 16'd0 && !rec[c].aborted && !rec[c].reran, $sformatf(
                  "%s: noiseless metric of candidate %0d is %0d", name, c, rec[c].metric));
          end
        end else begin
          bit same_rnti = int'(rec[c].rnti_idx) == rnti_idx;
          check(rec[c].status == ST_DUPLICATE && rec[c].payload == A_MAX'(reporter) && same_rnti,
                $sformatf("%s: candidate %0d should duplicate %0d", name, c, reporter));
        end
      end
      if (reporter < 0) begin
        $display("%s: tx on CCE %0d level %0d A %0d has no candidate", name, vj.tx[t].first,
                 vj.tx[t].level, vj.tx[t].a);
      end
    end
  endtask

  task automatic test_vectors(string path, line_table_t lines, output int found,
                              output int outside);
    vec_job_t jobs[$];
    bit cce_error[256];
    found   = 0;
    outside = 0;
    if (!read_vectors(path, jobs)) begin
      check(1'b0, $sformatf("cannot read %s", path));
      return;
    end
    check(jobs.size() > 0, "vector file holds no job");
    for (int i = 0; i < 256; i++) cce_error[i] = 1'b0;

    foreach (jobs[j]) begin
      for (int adaptive = 0; adaptive < 2; adaptive++) begin
        logic [5:0] llr[$];
        record_t rec[$];
        record_t clean[$];
        vec_job_t vj = jobs[j];
        vec_job_t big;
        string name = $sformatf("job %0d adaptive %0d", j, adaptive);
        set_lines(vj.job, lines);
        plant(vj, llr);
        ref_decode_job(vj.job, llr, cce_error, rec, adaptive[0]);
        foreach (rec[c]) begin
          $display(
              "%s cand %0d: CCE %0d level %0d A %0d status %0d rnti %0d metric %0d rerun %0d abort %0d payload %h",
              name, c, vj.job.cand[c].first_cce, vj.job.cand[c].level, vj.job.cand[c].a,
              rec[c].status, rec[c].rnti_idx, rec[c].metric, rec[c].reran, rec[c].aborted,
              rec[c].payload);
        end
        check_job(name, vj, llr, rec, ref_last_stats(), adaptive[0], found, outside);
        clean = rec;

        // a fetch error on the CCE of the first tx
        if (vj.tx.size() > 0) begin
          int bad = vj.tx[0].first;
          cce_error[bad] = 1'b1;
          ref_decode_job(vj.job, llr, cce_error, rec, adaptive[0]);
          cce_error[bad] = 1'b0;
          foreach (rec[c]) begin
            cand_word_t cw = vj.job.cand[c];
            if (int'(cw.first_cce) <= bad && bad < int'(cw.first_cce) + int'(cw.level)) begin
              check(
                  rec[c].status == ST_BUS_ERROR && rec[c].metric == '0 && rec[c].payload == '0 &&
                    rec[c].rnti_idx == '0 && !rec[c].aborted && !rec[c].reran,
                  $sformatf("%s: bus error on candidate %0d", name, c));
            end else if (clean[c].status != ST_DUPLICATE) begin
              check(rec[c] == clean[c], $sformatf(
                    "%s: candidate %0d changed by an unrelated bus error", name, c));
            end
          end
        end

        // the job's candidates repeated up to 48, so later copies are duplicates
        big = vj;
        big.job.cand_count = CAND_MAX;
        for (int c = vj.job.cand_count; c < CAND_MAX && vj.job.cand_count > 0; c++) begin
          big.job.cand[c] = vj.job.cand[c%vj.job.cand_count];
        end
        ref_decode_job(big.job, llr, cce_error, rec, adaptive[0]);
        check_job({name, " repeated"}, big, llr, rec, ref_last_stats(), adaptive[0], found,
                  outside);
      end
    end
  endtask

  // candidates over gaussian noise only, then a bad candidate of every kind
  function automatic void noise_job(output ref_job_t job, output logic [5:0] llr[$],
                                    output int k_sum);
    int levels[5] = '{1, 2, 4, 8, 16};
    void'($urandom(17));
    job = empty_job();
    job.rnti_count = 4;
    for (int r = 0; r < 4; r++) job.rnti[r] = 16'($urandom);
    job.cand_count = CAND_MAX;
    k_sum = 0;
    for (int c = 0; c < CAND_MAX - 4; c++) begin
      int level = levels[c%5];
      int a_top = (CCE_LLRS * level - CRC_W < A_MAX) ? CCE_LLRS * level - CRC_W : A_MAX;
      int a = A_MIN + int'($urandom % (a_top - A_MIN + 1));
      int first = level * int'($urandom % (32 / level));
      job.cand[c] = make_cand(first, level, a);
      k_sum += a + CRC_W;
    end
    job.cand[CAND_MAX-4] = make_cand(0, 1, 11);
    job.cand[CAND_MAX-3] = make_cand(0, 3, 40);
    job.cand[CAND_MAX-2] = make_cand(0, 1, 85);
    job.cand[CAND_MAX-1] = make_cand(250, 8, 40);
    llr.delete();
    for (int i = 0; i < 32 * CCE_LLRS; i++) llr.push_back(quantize(8.0 * normal()));
  endfunction

  task automatic test_noise(bit expect_no_detection, line_table_t lines, bit adaptive,
                            output int depth_sum, output int line_aborts, output int k_sum);
    ref_job_t job;
    logic [5:0] llr[$];
    bit cce_error[256];
    record_t rec[$];
    job_stats_t stats;
    int found = 0;
    noise_job(job, llr, k_sum);
    set_lines(job, lines);
    for (int i = 0; i < 256; i++) cce_error[i] = 1'b0;
    ref_cover_clear();
    ref_decode_job(job, llr, cce_error, rec, adaptive);
    stats = ref_last_stats();
    line_aborts = int'(ref_cover[0][COV_LINE_ABORT] + ref_cover[1][COV_LINE_ABORT]);
    depth_sum = int'(stats.depth);
    check_passes($sformatf("noise job, adaptive %0d", adaptive), job, llr, rec, stats, adaptive);
    for (int c = 0; c < CAND_MAX - 4; c++) found += int'(rec[c].status == ST_FOUND);
    for (int c = CAND_MAX - 4; c < CAND_MAX; c++) begin
      record_t expect_rec;
      expect_rec = '0;
      expect_rec.status = ST_CONFIG_ERROR;
      expect_rec.cand = CAND_W'(c);
      check(rec[c] == expect_rec, $sformatf("config error record %0d", c));
    end
    check(stats.passes >= 32'(CAND_MAX - 4) && stats.depth < 32'(k_sum) * stats.passes,
          "noise job pass counts");
    $display(
        "noise job, adaptive %0d: %0d of %0d candidates found, %0d passes, %0d reruns, %0d aborted passes (%0d on the line), depth %0d, information bits %0d",
        adaptive, found, CAND_MAX - 4, stats.passes, stats.reruns, stats.aborts, line_aborts,
        stats.depth, k_sum);
    $display("%s", ref_cover_text(1'b0));
    $display("%s", ref_cover_text(1'b1));
    if (expect_no_detection) check(found == 0, $sformatf("%0d noise candidates found", found));
  endtask

  function automatic int ones(int x);
    int count = 0;
    for (int b = 0; b < NMAX_LOG; b++) count += (x >> b) & 1;
    return count;
  endfunction

  function automatic string pass_str(pass_result_t pass);
    return $sformatf(
        "found %0d crc %0d line %0d metric %0d depth %0d",
        pass.found,
        pass.crc_abort,
        pass.line_abort,
        pass.metric,
        pass.depth
    );
  endfunction

  // llr of leaf i on the all-zero path, with f and g of zero partial sums written out here
  function automatic int zero_path_llr(logic signed [7:0] d[NMAX], int n_log, int i);
    int v[NMAX];
    int width = 1 << n_log;
    for (int j = 0; j < NMAX; j++) v[j] = (j < width) ? int'(d[j]) : 0;
    for (int b = n_log - 1; b >= 0; b--) begin
      int half = width / 2;
      for (int j = 0; j < half; j++) begin
        int upper = v[j];
        int lower = v[j+half];
        int mag_upper = (upper < 0) ? -upper : upper;
        int mag_lower = (lower < 0) ? -lower : lower;
        int m = (mag_upper < mag_lower) ? mag_upper : mag_lower;
        int sum = upper + lower;
        if (((i >> b) & 1) == 0) v[j] = ((upper < 0) != (lower < 0)) ? -m : m;
        else v[j] = (sum > LLR_MAX) ? LLR_MAX : (sum < -LLR_MAX) ? -LLR_MAX : sum;
      end
      width = half;
    end
    return v[0];
  endfunction

  // The channel carries u with a single one on a frozen leaf. Before that leaf the all-zero path
  // is the sent one with metric 0, holds lane 0, and sees on each frozen leaf the llr that
  // zero_path_llr gives. At the leaf it takes |llr| = c 2^ones(leaf). A path that left it at an
  // earlier information leaf already carries at least as much, provided each such leaf has at
  // least as many ones. The line there is O mu + S times the frozen magnitudes up to the leaf,
  // the leaf's own included.
  task automatic test_line_leaf();
    code_t code;
    bit frozen[NMAX];
    int role[K_MAX];
    node_class_e cls[2*NMAX];
    logic signed [7:0] d[NMAX];
    logic [15:0] rnti[4];
    int size;
    int leaf = -1;
    int depth = 0;
    int min_ones = NMAX_LOG;
    bit in_payload = 1'b1;
    int magnitude = 33;
    int metric;
    int rise = 0;
    int own;
    int boundary;
    pass_result_t expect_abort;

    code = ref_code(40, 2);
    size = 1 << code.n_log;
    ref_tables(code, frozen, role, cls);
    rnti = '{16'h4601, 16'h0, 16'h0, 16'h0};
    for (int i = 0; i < size && leaf < 0; i++) begin
      if (!frozen[i]) begin
        if (ones(i) < min_ones) min_ones = ones(i);
        if (role[depth] >= int'(code.a)) in_payload = 1'b0;
        depth++;
      end else if (ones(i) == 1 && depth >= 2 && min_ones >= 1 && in_payload) begin
        leaf = i;
      end
    end
    check(leaf >= 0, "line leaf: no frozen leaf fits the construction");
    if (leaf < 0) return;

    for (int j = 0; j < size; j++) d[j] = ((j & leaf) == j) ? 8'(-magnitude) : 8'(magnitude);
    for (int j = size; j < NMAX; j++) d[j] = '0;
    metric = 2 * magnitude;
    for (int i = 0; i <= leaf; i++) begin
      int llr = zero_path_llr(d, int'(code.n_log), i);
      if (frozen[i]) rise += (llr < 0) ? -llr : llr;
    end
    own = zero_path_llr(d, int'(code.n_log), leaf);
    check(own == -metric, $sformatf("line leaf: llr %0d at the leaf", own));
    expect_abort = '0;
    expect_abort.line_abort = 1'b1;
    expect_abort.metric = 16'(metric);
    expect_abort.depth = K_W'(depth);
    $display("line leaf: N %0d, frozen leaf %0d after %0d information leaves, metric %0d, frozen magnitudes %0d",
             size, leaf, depth, metric, rise);

    // the first leaf above the offset, at both list sizes
    for (int list8 = 0; list8 < 2; list8++) begin
      pass_result_t pass;
      pass = ref_decode_pass(code, d, list8[0], 1, rnti, make_line(10, 0), 1'b0, 1);
      check(pass == expect_abort, $sformatf(
            "line leaf, offset 10, list8 %0d: %s", list8, pass_str(pass)));
    end

    // offset times mu
    begin
      pass_result_t pass;
      pass = ref_decode_pass(code, d, 1'b1, 1, rnti, make_line(metric - 1, 0), 1'b0, MU_UNIT);
      check(pass == expect_abort, $sformatf("line leaf, offset below: %s", pass_str(pass)));
      pass = ref_decode_pass(code, d, 1'b1, 1, rnti, make_line(metric, 0), 1'b0, MU_UNIT);
      check(!(pass.line_abort && int'(pass.metric) <= metric), $sformatf(
            "line leaf, offset equal to the metric: %s", pass_str(pass)));
      pass = ref_decode_pass(code, d, 1'b1, 1, rnti, make_line(metric / 2, 0), 1'b0, 2 * MU_UNIT);
      check(!(pass.line_abort && int'(pass.metric) <= metric), $sformatf(
            "line leaf, half the offset at twice mu: %s", pass_str(pass)));
    end

    // slope 1, where leaving out the leaf's own magnitude would end the pass at the boundary
    boundary = 256 * metric - rise;
    check(boundary > 0, "line leaf: the frozen magnitudes do not fit the construction");
    if (boundary > 0) begin
      pass_result_t pass;
      pass = ref_decode_pass(code, d, 1'b1, 1, rnti, make_line(boundary - 1, 1), 1'b0, 1);
      check(pass == expect_abort, $sformatf(
            "line leaf, offset %0d slope 1: %s", boundary - 1, pass_str(pass)));
      pass = ref_decode_pass(code, d, 1'b1, 1, rnti, make_line(boundary, 1), 1'b0, 1);
      check(!(pass.line_abort && int'(pass.metric) <= metric), $sformatf(
            "line leaf, offset %0d slope 1: %s", boundary, pass_str(pass)));
    end
  endtask

  // The smallest metric never falls, and lane 0 holds it after a fork, so a pass that ends on the
  // crc peaks at its reported metric. A line at that metric cannot end it first, and with the
  // largest rerun offset it passes the rerun test. One just below ends it on the line at an
  // earlier leaf, or at an earlier node, unless the metric crossed the line inside the node that
  // aborts on the crc, where the crc abort wins and the rerun test at offset 0 fails.
  task automatic test_line_crc_first();
    ref_job_t job;
    logic [5:0] llr[$];
    int k_sum;
    int tested[2] = '{0, 0};
    int same_node = 0;
    noise_job(job, llr, k_sum);
    for (int nodes = 0; nodes < 2; nodes++) begin
      for (int c = 0; c < CAND_MAX - 4; c++) begin
        logic signed [7:0] d[NMAX];
        code_t code;
        pass_result_t pass;
        pass_result_t at;
        pass_result_t below;
        string name;
        code = cand_input(job.cand[c], llr, d);
        pass = ref_decode_pass(code, d, 1'b1, job.rnti_count, job.rnti, LINE_DEFAULT, nodes[0]);
        if (!pass.crc_abort || pass.metric == '0) continue;
        tested[nodes]++;
        name = $sformatf("crc first, nodes %0d, candidate %0d", nodes, c);
        at = ref_decode_pass(code, d, 1'b1, job.rnti_count, job.rnti,
                             make_line(int'(pass.metric), 0, 255), nodes[0], MU_UNIT);
        check(at == pass, $sformatf("%s: line at its metric gave %s", name, pass_str(at)));
        below = ref_decode_pass(code, d, 1'b1, job.rnti_count, job.rnti,
                                make_line(int'(pass.metric) - 1, 0), nodes[0], MU_UNIT);
        if (nodes && below.crc_abort) begin
          check(below.metric == pass.metric && below.depth == pass.depth && !below.in_line,
                $sformatf("%s: line below its metric gave %s", name, pass_str(below)));
          same_node++;
          continue;
        end
        check(
            below.line_abort && !below.crc_abort && !below.found && below.metric == pass.metric &&
                below.depth < pass.depth && below.payload == '0 && below.rnti_idx == '0,
            $sformatf("%s: line below its metric gave %s", name, pass_str(below)));
      end
    end
    $display(
        "crc first: %0d crc-aborted noise passes bit by bit, %0d with nodes, %0d of them crossing the line in the aborting node",
        tested[0], tested[1], same_node);
    check(tested[0] > 0 && tested[1] > 0, "crc first: no noise pass ended on the crc");
  endtask

  // A noiseless DCI decoded for another RNTI keeps metric 0 until the first RNTI bit that differs.
  // The sent path fails there but stays in the list, and its children keep metric 0, so the line
  // still sees 0 and a line at 0 never ends the pass. When only the last RNTI bit differs, that bit
  // sits on the last information leaf.
  task automatic test_line_other_rnti(string path);
    vec_job_t jobs[$];
    logic [15:0] flips[2] = '{16'h0100, 16'h0001};
    int tested = 0;
    if (!read_vectors(path, jobs)) begin
      check(1'b0, $sformatf("cannot read %s", path));
      return;
    end
    foreach (jobs[j]) begin
      logic [5:0] llr[$];
      if (jobs[j].sigma != 0.0) continue;
      plant(jobs[j], llr);
      foreach (jobs[j].tx[t]) begin
        tx_t tx = jobs[j].tx[t];
        cand_word_t cand;
        code_t code;
        logic signed [7:0] d[NMAX];
        bit frozen[NMAX];
        int role[K_MAX];
        node_class_e cls[2*NMAX];
        cand = make_cand(tx.first, tx.level, tx.a);
        if (!ref_cand_valid(cand)) continue;
        code = cand_input(cand, llr, d);
        ref_tables(code, frozen, role, cls);
        foreach (flips[f]) begin
          logic [15:0] other[4];
          int fail = -1;
          string name;
          pass_result_t plain;
          pass_result_t pass;
          other = '{tx.rnti ^ flips[f], 16'h0, 16'h0, 16'h0};
          for (int k = 0; k < int'(code.k) && fail < 0; k++) begin
            int bit_idx = role[k] - tx.a - 8;
            if (bit_idx >= 0 && tx.rnti[RNTI_W-1-bit_idx] != other[0][RNTI_W-1-bit_idx]) fail = k;
          end
          name = $sformatf(
              "other RNTI, CCE %0d, RNTI %h, sent path fails at depth %0d",
              tx.first,
              other[0],
              fail + 1
          );
          plain = ref_decode_pass(code, d, 1'b1, 1, other);
          pass = ref_decode_pass(code, d, 1'b1, 1, other, make_line(0, 0), 1'b1, 0);
          tested++;
          check(pass == plain && !plain.line_abort, {
                name, ": line at 0 gave ", pass_str(pass), ", without a line ", pass_str(plain)});
          check(!plain.crc_abort || (int'(plain.depth) > fail && plain.metric == '0), {
                name, ": ", pass_str(plain)});
          if (flips[f] == 16'h0001) begin
            check(fail == int'(code.k) - 1, {name, ": last RNTI bit not on the last leaf"});
          end

          // for the record, what the default line makes of it
          pass = ref_decode_pass(code, d, 1'b1, 1, other, SPEC_DEFAULTS[1][level_index(cand.level)],
                                 1'b1, cand_mu(cand, llr));
          $display("other RNTI, level %0d A %0d, sent path fails at depth %0d: %s", tx.level, tx.a,
                   fail + 1, pass_str(pass));
        end
      end
    end
    check(tested > 0, "other RNTI: no noiseless tx in the vectors");
  endtask

  // the job hands each pass the line of its list size and level, the list-2 lines only with the
  // adaptive list
  task automatic test_line_select();
    int levels[LEVELS] = '{1, 2, 4, 8, 16};
    ref_job_t job;
    logic [5:0] llr[$];
    bit cce_error[256];
    int k_sum;
    int changed = 0;
    noise_job(job, llr, k_sum);
    for (int i = 0; i < 256; i++) cce_error[i] = 1'b0;
    for (int list8 = 0; list8 < 2; list8++) begin
      record_t plain[$];
      record_t rec[$];
      ref_job_t lined;
      bit adaptive = !list8[0];
      ref_decode_job(job, llr, cce_error, plain, adaptive);

      // without the adaptive list the list-2 lines change nothing
      if (!adaptive) begin
        lined = job;
        for (int g = 0; g < LEVELS; g++) begin
          lined.line[0][g] = make_line(0, 0);
          lined.line_written[0][g] = 1'b1;
        end
        ref_decode_job(lined, llr, cce_error, rec, adaptive);
        check(rec == plain, "line select: list-2 lines applied without the adaptive list");
      end

      for (int g = 0; g < LEVELS; g++) begin
        lined = job;
        lined.line[list8][g] = make_line(0, 0);
        lined.line_written[list8][g] = 1'b1;
        ref_decode_job(lined, llr, cce_error, rec, adaptive);
        foreach (rec[c]) begin
          if (c < CAND_MAX - 4 && int'(job.cand[c].level) == levels[g]) begin
            logic signed [7:0] d[NMAX];
            code_t code;
            pass_result_t pass;
            code = cand_input(job.cand[c], llr, d);
            pass = ref_decode_pass(code, d, list8[0], job.rnti_count, job.rnti, make_line(0, 0),
                                   1'b1, cand_mu(job.cand[c], llr));
            if (!adaptive || pass.line_abort || pass.found) begin
              check(
                  rec[c].metric == pass.metric && (rec[c].status == ST_FOUND) == pass.found &&
                      rec[c].aborted == (pass.crc_abort | pass.line_abort) && !rec[c].reran,
                  $sformatf("line select, list8 %0d: candidate %0d against its pass", list8, c));
            end
            if (rec[c] != plain[c]) changed++;
          end else begin
            check(rec[c] == plain[c], $sformatf(
                  "line select, list8 %0d level %0d: candidate %0d changed", list8, levels[g], c));
          end
        end
      end
    end
    check(changed > 0, "line select: no record changed by its line");
  endtask

  // explicit lines that never end a pass give what the default argument gives
  function automatic int same_as_default(string name, ref_job_t job, logic [5:0] llr[$]);
    line_t never[3];
    int passes = 0;
    never = '{LINE_DEFAULT, 32'hFFFF_FFFF, 32'hFFFF_00FF};
    for (int c = 0; c < job.cand_count; c++) begin
      logic signed [7:0] d[NMAX];
      code_t code;
      if (!ref_cand_valid(job.cand[c])) continue;
      code = cand_input(job.cand[c], llr, d);
      for (int list8 = 0; list8 < 2; list8++) begin
        pass_result_t plain;
        plain = ref_decode_pass(code, d, list8[0], job.rnti_count, job.rnti);
        passes++;
        foreach (never[n]) begin
          pass_result_t pass;
          pass = ref_decode_pass(code, d, list8[0], job.rnti_count, job.rnti, never[n], 1'b1,
                                 52 * n);
          check(pass == plain && !pass.line_abort && pass.in_line, $sformatf(
                "%s candidate %0d, line %h, list8 %0d: %s", name, c, never[n], list8, pass_str(pass)
                ));
        end
      end
    end
    return passes;
  endfunction

  task automatic test_line_default(string path);
    vec_job_t jobs[$];
    ref_job_t job;
    logic [5:0] llr[$];
    int k_sum;
    int passes = 0;
    if (!read_vectors(path, jobs)) begin
      check(1'b0, $sformatf("cannot read %s", path));
      return;
    end
    foreach (jobs[j]) begin
      plant(jobs[j], llr);
      passes += same_as_default($sformatf("job %0d", j), jobs[j].job, llr);
    end
    noise_job(job, llr, k_sum);
    passes += same_as_default("noise job", job, llr);
    $display("lines that never end a pass: %0d passes unchanged", passes);
  endtask

  // Every noiseless DCI of the vector sets to an RNTI of its job decodes to its payload with metric
  // 0 at both list sizes, and the node decoders decide exactly as the bit-by-bit decode does.
  task automatic test_node_agreement(string dir);
    string names[7] = '{
        "smoke",
        "ratematch",
        "overlap",
        "equal_ke",
        "cache_review",
        "jobs2",
        "cached_bus_error"
    };
    int decoded = 0;
    ref_cover_clear();
    foreach (names[f]) begin
      vec_job_t jobs[$];
      string path = {dir, names[f], ".vec"};
      if (!read_vectors(path, jobs)) begin
        check(1'b0, $sformatf("cannot read %s", path));
        continue;
      end
      foreach (jobs[j]) begin
        logic [5:0] llr[$];
        if (jobs[j].sigma != 0.0) continue;
        plant(jobs[j], llr);
        foreach (jobs[j].tx[t]) begin
          tx_t tx = jobs[j].tx[t];
          cand_word_t cand = make_cand(tx.first, tx.level, tx.a);
          int rnti_idx = rnti_index(jobs[j].job, tx.rnti);
          logic [A_MAX-1:0] payload;
          logic signed [7:0] d[NMAX];
          code_t code;
          if (rnti_idx < 0 || !ref_cand_valid(cand)) continue;
          payload = tx.payload & ((96'd1 << tx.a) - 96'd1);
          code = cand_input(cand, llr, d);
          for (int list8 = 0; list8 < 2; list8++) begin
            pass_result_t pass;
            pass_result_t plain;
            string name;
            name = $sformatf(
                "%s job %0d tx on CCE %0d level %0d A %0d, list8 %0d",
                names[f],
                j,
                tx.first,
                tx.level,
                tx.a,
                list8
            );
            pass = ref_decode_pass(code, d, list8[0], jobs[j].job.rnti_count, jobs[j].job.rnti);
            plain = ref_decode_pass(code, d, list8[0], jobs[j].job.rnti_count, jobs[j].job.rnti,
                                    LINE_DEFAULT, 1'b0);
            decoded++;
            check(
                pass.found && pass.payload == payload && int'(pass.rnti_idx) == rnti_idx &&
                    pass.metric == '0 && pass.in_line && int'(pass.depth) == int'(code.k),
                {name, ": ", pass_str(pass)});
            check(pass == plain, {
                  name, ": nodes gave ", pass_str(pass), ", bit by bit ", pass_str(plain)});
          end
        end
      end
    end
    $display("node agreement: %0d noiseless passes", decoded);
    $display("%s", ref_cover_text(1'b0));
    $display("%s", ref_cover_text(1'b1));
    check(decoded > 0, "node agreement: no noiseless DCI in the vector sets");
    for (int list8 = 0; list8 < 2; list8++) begin
      check(
          ref_cover[list8][COV_RATE0] > 0 && ref_cover[list8][COV_RATE1] > 0 &&
              ref_cover[list8][COV_REP] > 0 && ref_cover[list8][COV_SPC] > 0,
          $sformatf("node agreement: a node class not decoded at list8 %0d", list8));
    end
  endtask

  // Adaptive list on single-candidate jobs of the noise job: a rerun at list size 8 after a list-2
  // pass that did not find the DCI and passed the rerun test, none after a line abort or a failed
  // rerun test, and the statistics of each job counted pass by pass. A rerun offset of 0 fails
  // the test whenever the metric is positive with a zero slope, and the largest offset passes it
  // at a large mu.
  task automatic test_adaptive();
    ref_job_t noise;
    logic [5:0] llr[$];
    bit cce_error[256];
    int k_sum;
    int reruns = 0;
    int line_final = 0;
    int test_failed = 0;
    int test_passed = 0;
    noise_job(noise, llr, k_sum);
    for (int i = 0; i < 256; i++) cce_error[i] = 1'b0;
    for (int c = 0; c < CAND_MAX - 4; c++) begin
      ref_job_t job;
      record_t rec[$];
      job_stats_t stats;
      logic signed [7:0] d[NMAX];
      code_t code;
      pass_result_t pass2;
      pass_result_t pass8;
      int g = int'(level_index(noise.cand[c].level));
      int mu;
      string name = $sformatf("adaptive, candidate %0d", c);
      job = noise;
      job.cand_count = 1;
      job.cand[0] = noise.cand[c];
      code = cand_input(job.cand[0], llr, d);
      mu = cand_mu(job.cand[0], llr);

      // unwritten lines
      pass2 = ref_decode_pass(code, d, 1'b0, job.rnti_count, job.rnti, LINE_DEFAULTS[0][g], 1'b1,
                              mu);
      pass8 = ref_decode_pass(code, d, 1'b1, job.rnti_count, job.rnti, LINE_DEFAULTS[1][g], 1'b1,
                              mu);
      ref_decode_job(job, llr, cce_error, rec, 1'b1);
      stats = ref_last_stats();
      if (pass2.found) begin
        check(rec[0].status == ST_FOUND && !rec[0].reran && stats.passes == 1 && stats.reruns == 0,
              {name, ": found at list size 2"});
      end else if (!pass2.line_abort && pass2.in_line) begin
        check(
            rec[0].reran && rec[0].metric == pass8.metric &&
                rec[0].aborted == (pass8.crc_abort | pass8.line_abort) &&
                (rec[0].status == ST_FOUND) == pass8.found && stats.passes == 2 &&
                stats.reruns == 1 &&
                stats.aborts == 32'(int'(pass2.crc_abort) + int'(pass8.crc_abort | pass8.line_abort)) &&
                stats.depth == (pass2.crc_abort ? 32'(pass2.depth) : 0) +
                ((pass8.crc_abort | pass8.line_abort) ? 32'(pass8.depth) : 0),
            {name, ": rerun at list size 8"});
      end else begin
        check(!rec[0].reran && stats.passes == 1 && rec[0].status == ST_NOT_FOUND,
              {name, ": no rerun after a line abort or a failed rerun test"});
      end

      // a list-2 line at 0 ends the pass at the first positive metric, with no rerun
      job.line[0][g] = make_line(0, 0);
      job.line_written[0][g] = 1'b1;
      pass2 = ref_decode_pass(code, d, 1'b0, job.rnti_count, job.rnti, make_line(0, 0), 1'b1, mu);
      ref_decode_job(job, llr, cce_error, rec, 1'b1);
      stats = ref_last_stats();
      if (pass2.line_abort) begin
        line_final++;
        check(
            rec[0].status == ST_NOT_FOUND && rec[0].aborted && !rec[0].reran &&
                rec[0].metric == pass2.metric && stats.passes == 1 && stats.reruns == 0 &&
                stats.aborts == 1 && stats.depth == 32'(pass2.depth),
            {name, ": line abort at list size 2 is final"});
      end

      // a line that the pass never crosses, with the rerun offset at either end of its field
      for (int field = 0; field < 256; field += 255) begin
        int big_mu = 65535;
        job.line[0][g] = make_line(65534, 0, field);
        pass2 = ref_decode_pass(code, d, 1'b0, job.rnti_count, job.rnti, job.line[0][g], 1'b1,
                                big_mu);
        if (pass2.found || pass2.line_abort) continue;
        if (field == 0 && pass2.metric != '0) begin
          check(!pass2.in_line, {name, ": rerun offset 0 passed with a positive metric"});
          test_failed++;
        end
        if (field == 255) begin
          check(pass2.in_line, {name, ": largest rerun offset failed"});
          test_passed++;
        end
      end
    end

    // the job rule with the mu of the candidate: an open list-2 word always reruns, and a rerun
    // offset of 0 reruns only a pass whose metric stayed 0
    for (int c = 0; c < CAND_MAX - 4; c++) begin
      line_t words[2] = '{LINE_DEFAULT, make_line(65534, 0, 0)};
      foreach (words[w]) begin
        ref_job_t job;
        record_t rec[$];
        logic signed [7:0] d[NMAX];
        code_t code;
        pass_result_t pass2;
        int g = int'(level_index(noise.cand[c].level));
        job = noise;
        job.cand_count = 1;
        job.cand[0] = noise.cand[c];
        code = cand_input(job.cand[0], llr, d);
        job.line[0][g] = words[w];
        job.line_written[0][g] = 1'b1;
        pass2 = ref_decode_pass(code, d, 1'b0, job.rnti_count, job.rnti, job.line[0][g], 1'b1,
                                cand_mu(job.cand[0], llr));
        ref_decode_job(job, llr, cce_error, rec, 1'b1);
        if (pass2.found || pass2.line_abort) continue;
        check(rec[0].reran == pass2.in_line && (w == 1 || pass2.in_line) &&
                  (w == 0 || pass2.in_line == (pass2.metric == '0)),
              $sformatf("adaptive, candidate %0d, word %h: rerun flag against the rerun test", c,
                        words[w]));
        if (rec[0].reran) reruns++;
      end
    end
    $display("adaptive: %0d reruns, %0d final line aborts, %0d failed and %0d passed rerun tests",
             reruns, line_final, test_failed, test_passed);
    check(reruns > 0 && line_final > 0 && test_failed > 0 && test_passed > 0,
          "adaptive: a case was not reached");
  endtask

  // jobs of a vector file with the coreset that the top-level channel plant builds, unwritten lines
  function automatic bit plant_jobs(string path, ref ref_job_t jobs[$],
                                    ref ht_tb_pkg::job_c tb_jobs[$]);
    string why;
    jobs.delete();
    if (!ht_tb_pkg::read_vectors(path, tb_jobs, why)) begin
      check(1'b0, why);
      return 1'b0;
    end
    foreach (tb_jobs[k]) begin
      ref_job_t job;
      ht_tb_pkg::plant_job(tb_jobs[k]);
      job = empty_job();
      job.cand_count = tb_jobs[k].count();
      job.rnti_count = tb_jobs[k].rnti_count;
      for (int r = 0; r < RNTI_MAX; r++) job.rnti[r] = tb_jobs[k].rnti[r];
      foreach (tb_jobs[k].cand[c]) job.cand[c] = tb_jobs[k].cand[c];
      for (int w = 0; w < LINES; w++) begin
        job.line[w/LEVELS][w%LEVELS] = line_t'(tb_jobs[k].line[w]);
        job.line_written[w/LEVELS][w%LEVELS] = tb_jobs[k].line_given[w];
      end
      jobs.push_back(job);
    end
    return 1'b1;
  endfunction

  function automatic int popcount16(logic [15:0] x);
    int count = 0;
    for (int b = 0; b < 16; b++) count += int'(x[b]);
    return count;
  endfunction

  // DCIs sent to an RNTI one bit away from an RNTI of the job are never found, at either list
  // size and on either build
  task automatic test_neighbour(string path);
    ref_job_t jobs[$];
    ht_tb_pkg::job_c tb_jobs[$];
    bit cce_error[256];
    int sent = 0;
    int ended[3] = '{0, 0, 0};
    bit bits_seen[16];
    if (!plant_jobs(path, jobs, tb_jobs)) return;
    for (int i = 0; i < 256; i++) cce_error[i] = 1'b0;
    foreach (bits_seen[b]) bits_seen[b] = 1'b0;
    foreach (jobs[k]) begin
      check(tb_jobs[k].sigma == 0.0, $sformatf("%s job %0d carries noise", path, k));
      foreach (tb_jobs[k].tx[t]) begin
        ht_tb_pkg::tx_c tx = tb_jobs[k].tx[t];
        int near = 0;
        int cand = -1;
        for (int r = 0; r < jobs[k].rnti_count; r++) begin
          check(jobs[k].rnti[r] != tx.rnti, $sformatf(
                "%s job %0d: RNTI %h is monitored", path, k, tx.rnti));
          if (popcount16(jobs[k].rnti[r] ^ tx.rnti) == 1) begin
            near++;
            for (int b = 0; b < 16; b++)
            if ((jobs[k].rnti[r] ^ tx.rnti) == 16'(1 << b)) bits_seen[b] = 1'b1;
          end
        end
        check(near > 0, $sformatf("%s job %0d: RNTI %h is no neighbour", path, k, tx.rnti));
        foreach (tb_jobs[k].cand[c]) begin
          if (int'(tb_jobs[k].cand[c].first_cce) == tx.first_cce &&
              int'(tb_jobs[k].cand[c].level) == tx.level && int'(tb_jobs[k].cand[c].a) == tx.a)
            cand = c;
        end
        check(cand >= 0, $sformatf(
              "%s job %0d: tx on CCE %0d has no candidate", path, k, tx.first_cce));
        sent++;
      end
      for (int c = 0; c < jobs[k].cand_count; c++) begin
        logic signed [7:0] d[NMAX];
        code_t code;
        code = cand_input(jobs[k].cand[c], tb_jobs[k].llr, d);
        for (int list8 = 0; list8 < 2; list8++) begin
          pass_result_t pass;
          pass = ref_decode_pass(code, d, list8[0], jobs[k].rnti_count, jobs[k].rnti);
          check(!pass.found, $sformatf(
                "neighbour job %0d candidate %0d (CCE %0d level %0d A %0d), list8 %0d: %s",
                k,
                c,
                jobs[k].cand[c].first_cce,
                jobs[k].cand[c].level,
                jobs[k].cand[c].a,
                list8,
                pass_str(
                    pass
                )
                ));
          if (pass.crc_abort) ended[0]++;
          else if (pass.line_abort) ended[1]++;
          else ended[2]++;
        end
      end
      for (int adaptive = 0; adaptive < 2; adaptive++) begin
        record_t rec[$];
        ref_decode_job(jobs[k], tb_jobs[k].llr, cce_error, rec, adaptive[0]);
        check_passes($sformatf("neighbour job %0d adaptive %0d", k, adaptive), jobs[k],
                     tb_jobs[k].llr, rec, ref_last_stats(), adaptive[0]);
        foreach (rec[c]) begin
          check(
              rec[c].status == ST_NOT_FOUND, $sformatf(
              "neighbour job %0d adaptive %0d: record %0d status %0d", k, adaptive, c, rec[c].status
              ));
        end
      end
    end
    $display(
        "neighbour RNTIs: %0d DCIs, passes ended on the crc %0d, on the line %0d, rejected by the margin %0d",
        sent, ended[0], ended[1], ended[2]);
    check(sent > 0, $sformatf("%s: no DCI sent", path));
    foreach (bits_seen[b])
      check(bits_seen[b], $sformatf("%s: RNTI bit %0d never flipped", path, b));
  endtask

  // Mean depth at abort on noise, over every aborted pass of the job with its lines at their
  // defaults, against 40% of the information bits at every level and over the job, and no
  // detection. The package defaults must be those of the interface specification.
  task automatic test_abort_depth(string path);
    int levels[LEVELS] = '{1, 2, 4, 8, 16};
    ref_job_t jobs[$];
    ht_tb_pkg::job_c tb_jobs[$];
    bit cce_error[256];
    for (int size = 0; size < 2; size++) begin
      for (int g = 0; g < LEVELS; g++) begin
        check(LINE_DEFAULTS[size][g] == SPEC_DEFAULTS[size][g], $sformatf(
              "LINE_DEFAULTS list %0d level %0d is %h, the interface specification gives %h",
              (size == 1) ? 8 : 2, levels[g], LINE_DEFAULTS[size][g], SPEC_DEFAULTS[size][g]));
      end
    end
    if (!plant_jobs(path, jobs, tb_jobs)) return;
    for (int i = 0; i < 256; i++) cce_error[i] = 1'b0;
    for (int adaptive = 0; adaptive < 2; adaptive++) begin
      longint depth[LEVELS + 1];
      longint bits[LEVELS + 1];
      int aborts[LEVELS + 1];
      int found = 0;
      int candidates = 0;
      foreach (depth[g]) begin
        depth[g] = 0;
        bits[g] = 0;
        aborts[g] = 0;
      end
      foreach (jobs[k]) begin
        record_t rec[$];
        job_stats_t stats;
        longint job_depth = 0;
        check(tb_jobs[k].tx.size() == 0 && tb_jobs[k].sigma != 0.0, $sformatf(
              "%s job %0d is not noise only", path, k));
        ref_decode_job(jobs[k], tb_jobs[k].llr, cce_error, rec, adaptive[0]);
        stats = ref_last_stats();
        check_passes($sformatf("abort depth job %0d adaptive %0d", k, adaptive), jobs[k],
                     tb_jobs[k].llr, rec, stats, adaptive[0]);
        foreach (rec[c]) begin
          logic signed [7:0] d[NMAX];
          code_t code;
          pass_result_t pass;
          int g;
          int mu;
          candidates++;
          if (rec[c].status inside {ST_FOUND, ST_DUPLICATE}) found++;
          if (!ref_cand_valid(jobs[k].cand[c])) continue;
          g = int'(level_index(jobs[k].cand[c].level));

          // depth and information bits of every aborted pass, as the job rule runs them
          code = cand_input(jobs[k].cand[c], tb_jobs[k].llr, d);
          mu = cand_mu(jobs[k].cand[c], tb_jobs[k].llr);
          for (int run = 0; run < 2; run++) begin
            bit list8 = (run == 1) || !adaptive[0];
            if (run == 1 && !(adaptive[0] && rec[c].reran)) break;
            pass = ref_decode_pass(code, d, list8, jobs[k].rnti_count, jobs[k].rnti,
                                   ref_job_line(jobs[k], list8, jobs[k].cand[c]), 1'b1, mu);
            if (pass.crc_abort || pass.line_abort) begin
              for (int at = 0; at < 2; at++) begin
                int slot = (at == 1) ? LEVELS : g;
                depth[slot] += longint'(pass.depth);
                bits[slot] += longint'(code.k);
                aborts[slot]++;
              end
              job_depth += longint'(pass.depth);
            end
          end
        end
        check(longint'(stats.depth) == job_depth, $sformatf(
              "abort depth job %0d adaptive %0d: STAT_DEPTH %0d, passes %0d", k, adaptive,
              stats.depth, job_depth));
      end
      for (int slot = 0; slot <= LEVELS; slot++) begin
        bit met;
        string which = (slot == LEVELS) ? "every level" : $sformatf("level %0d", levels[slot]);
        met = aborts[slot] > 0 && bits[slot] > 0 && 100 * depth[slot] < 40 * bits[slot] &&
            found == 0;
        $display(
            "MEASURE ref_abort_depth adaptive %0d, %s: depth %0d of %0d information bits (%0.1f%%) over %0d aborted passes, target under 40%%, %0d of %0d candidates detected, target 0: %s",
            adaptive, which, depth[slot], bits[slot],
            (bits[slot] > 0) ? 100.0 * real'(depth[slot]) / real'(bits[slot]) : 0.0,
            aborts[slot], found, candidates, met ? "met" : "missed");
        check(met, $sformatf(
              "abort depth, adaptive %0d, %s: %0d of %0d information bits, %0d detected",
              adaptive, which, depth[slot], bits[slot], found));
      end
    end
  endtask

  // folder of a path with its slash, empty for a bare name
  function automatic string folder(string path);
    for (int i = path.len() - 1; i >= 0; i--) if (path[i] == "/") return path.substr(0, i);
    return "";
  endfunction

  initial begin
    string test;
    string path;
    string fail_path;
    int found;
    int outside;
    int depth;
    int line_aborts;
    int k_sum;
    if (!$value$plusargs("TEST=%s", test)) test = "ref_selftest";
    if (!$value$plusargs("VEC=%s", path)) path = "build/ref/smoke.vec";
    if (!$value$plusargs("FAIL_VEC=%s", fail_path)) fail_path = {folder(path), "crc_fail.vec"};
    if (test == "ref_selftest") begin
      test_primitives();
      test_select();
      test_valid();
      test_recover();
      test_tables();
      test_duplicates();
      test_node_agreement(folder(path));
      test_adaptive();
      test_vectors(path, same_lines(LINE_DEFAULT), found, outside);
      check(found > 0, "no noiseless tx had a candidate");
      test_noise(1'b0, same_lines(LINE_DEFAULT), 1'b0, depth, line_aborts, k_sum);
      test_noise(1'b0, same_lines(LINE_DEFAULT), 1'b1, depth, line_aborts, k_sum);
    end else if (test == "ref_crc_fail") begin
      test_vectors(fail_path, same_lines(LINE_DEFAULT), found, outside);
      check(outside > 0, $sformatf("%s: no noiseless tx to an RNTI outside the job", fail_path));
      test_vectors(fail_path, SPEC_DEFAULTS, found, outside);
    end else if (test == "ref_neighbour") begin
      test_neighbour(path);
    end else if (test == "ref_abort_depth") begin
      test_abort_depth(path);
    end else if (test == "ref_noise") begin
      test_noise(1'b1, same_lines(LINE_DEFAULT), 1'b0, depth, line_aborts, k_sum);
    end else if (test == "ref_line") begin
      int line_depth;
      test_line_leaf();
      test_line_crc_first();
      test_line_other_rnti(path);
      test_line_select();
      test_line_default(path);
      test_vectors(path, SPEC_DEFAULTS, found, outside);
      check(found > 0, "no noiseless tx had a candidate");

      // the default words must shorten the noise passes of both builds
      for (int adaptive = 0; adaptive < 2; adaptive++) begin
        test_noise(1'b1, same_lines(LINE_DEFAULT), adaptive[0], depth, line_aborts, k_sum);
        test_noise(1'b1, SPEC_DEFAULTS, adaptive[0], line_depth, line_aborts, k_sum);
        check(line_aborts > 0 && line_depth < depth, $sformatf(
              "default words, adaptive %0d: noise depth %0d, %0d without a line", adaptive,
              line_depth, depth));
      end
    end else begin
      check(1'b0, "unknown test");
    end
    if (failures == 0) $display("TEST %s PASS", test);
    else $display("TEST %s FAIL: %0d checks, first: %s", test, failures, first_failure);
    $finish;
  end

endmodule
