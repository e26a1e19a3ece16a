package ht_tb_pkg;

  import ht_pkg::*;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] EXOKAY = 2'b01;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;

  // cycles between a job's last write response and the interrupt bits it sets
  localparam int IRQ_MARGIN = 8;

  // Table of metric line words, by level 1, 2, 4, 8 and 16: the defaults of the package and the
  // low-SNR words that software writes for a level while the Es/N0 of the coreset is below the
  // level's threshold (in 0.01 dB, per QPSK symbol)
  localparam logic [31:0] TABLE_DEFAULT2[LEVELS] = '{
      32'h026E0903, 32'h02DC0043, 32'h083E0F57, 32'h1DC50028, 32'h1FA80046
  };
  localparam logic [31:0] TABLE_DEFAULT8[LEVELS] = '{
      32'h01F40007, 32'h026E0042, 32'h1AC70021, 32'h1EBC0025, 32'h20CB0044
  };
  localparam int TABLE_BELOW_CDB[LEVELS] = '{500, 200, -200, -400, -800};
  localparam logic [31:0] TABLE_LINE2[LEVELS] = '{
      32'h00CA024B, 32'h031C035B, 32'h0C82275B, 32'h1DB3754C, 32'h23AF855A
  };
  localparam logic [31:0] TABLE_LINE8[LEVELS] = '{
      32'h01DF0025, 32'h04A40045, 32'h19F90039, 32'h2631003B, 32'h41C6003B
  };

  // 1% BLER points of the levels in make bler, where the low-SNR words were measured lowest
  localparam int BLER_POINT_CDB[LEVELS] = '{300, -100, -425, -600, -1025};

  // memory map of the tests
  localparam logic [AXI_ADDR_W-1:0] RING_AT = 40'h00_0008_0000;
  localparam logic [AXI_ADDR_W-1:0] LLR_AT = 40'h00_0010_0000;
  localparam logic [AXI_ADDR_W-1:0] RING_FAR = 40'hE0_0000_0000;

  // extra checks of a decode test
  localparam int CHECK_NONE = 0;
  localparam int CHECK_NO_FOUND = 1;
  localparam int CHECK_ALL_NOT_FOUND = 2;
  localparam int CHECK_DUPLICATE = 3;

  // memory channels
  localparam int MEM_AR = 0;
  localparam int MEM_R = 1;
  localparam int MEM_AW = 2;
  localparam int MEM_W = 3;
  localparam int MEM_B = 4;
  localparam int MEM_CHANNELS = 5;

  // failure bookkeeping shared by every testbench component
  int errors;
  string first_error;
  int notes;

  // activity of the protocol checker, so that a test can tell it was bound and running
  int checker_cycles;
  int checker_reads;
  int checker_passes;

  function automatic void tb_error(string msg);
    if (errors == 0) first_error = msg;
    errors++;
    $display("[%0t] ERROR %s", $time, msg);
  endfunction

  function automatic void tb_note(string msg);
    notes++;
    $display("[%0t] NOTE %s", $time, msg);
  endfunction

  // private generator so that every model keeps its own deterministic stream
  function automatic int unsigned next_rand(ref int unsigned state);
    int unsigned x;
    x = (state == 0) ? 32'h9E37_79B9 : state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    state = x;
    return x;
  endfunction

  function automatic int unsigned rand_range(ref int unsigned state, input int unsigned lo,
                                             input int unsigned hi);
    return lo + (next_rand(state) % (hi - lo + 1));
  endfunction

  // storage and settings of the AXI memory model, shared with the tests
  typedef struct {
    logic [AXI_ADDR_W-1:0] lo;
    logic [AXI_ADDR_W-1:0] hi;
    logic [1:0] resp;
  } err_range_t;

  class mem_store_c;
    logic [7:0] bytes[logic [AXI_ADDR_W-1:0]];
    int latency;
    int b_delay;
    int low_pct[MEM_CHANNELS];
    int low_run_max;
    bit b_hold;
    bit stall[MEM_CHANNELS];
    bit ready_after_valid;
    bit random_ids;
    int unsigned id_rng;
    err_range_t rd_err[$];
    err_range_t wr_err[$];
    int unsigned rng;
    int low_run[MEM_CHANNELS];
    int rd_err_beats;
    int wr_err_bursts;
    int reads_open;
    int responses_waiting;

    function new();
      set_defaults(1);
    endfunction

    function void set_defaults(int unsigned seed);
      latency = 40;
      b_delay = 2;
      foreach (low_pct[i]) low_pct[i] = 50;
      foreach (low_run[i]) low_run[i] = 0;
      low_run_max = 0;
      b_hold = 1'b0;
      foreach (stall[i]) stall[i] = 1'b0;
      ready_after_valid = 1'b0;
      random_ids = 1'b0;
      id_rng = seed ^ 32'h1b87_3593;
      rd_err.delete();
      wr_err.delete();
      rng = seed ^ 32'h5bd1_e995;
      rd_err_beats = 0;
      wr_err_bursts = 0;
    endfunction

    function void set_low_pct(int pct);
      foreach (low_pct[i]) low_pct[i] = pct;
    endfunction

    function void add_read_error(logic [AXI_ADDR_W-1:0] lo, logic [AXI_ADDR_W-1:0] hi,
                                 logic [1:0] resp);
      rd_err.push_back('{lo, hi, resp});
    endfunction

    function void add_write_error(logic [AXI_ADDR_W-1:0] lo, logic [AXI_ADDR_W-1:0] hi,
                                  logic [1:0] resp);
      wr_err.push_back('{lo, hi, resp});
    endfunction

    function void poke(logic [AXI_ADDR_W-1:0] addr, logic [7:0] value);
      bytes[addr] = value;
    endfunction

    // unwritten bytes read as zero
    function logic [7:0] peek(logic [AXI_ADDR_W-1:0] addr);
      return bytes.exists(addr) ? bytes[addr] : 8'h00;
    endfunction

    function logic [AXI_DATA_W-1:0] peek_beat(logic [AXI_ADDR_W-1:0] addr);
      logic [AXI_DATA_W-1:0] beat;
      for (int b = 0; b < AXI_STRB_W; b++) beat[8*b+:8] = peek(addr + AXI_ADDR_W'(b));
      return beat;
    endfunction

    // response of the 16-byte beat at addr
    function logic [1:0] range_resp(err_range_t ranges[$], logic [AXI_ADDR_W-1:0] addr);
      foreach (ranges[i]) begin
        if (addr <= ranges[i].hi && addr + AXI_ADDR_W'(AXI_STRB_W - 1) >= ranges[i].lo)
          return ranges[i].resp;
      end
      return OKAY;
    endfunction

    // response ID, zero unless random_ids is set
    function logic [AXI_ID_W-1:0] draw_id();
      return random_ids ? AXI_ID_W'(next_rand(id_rng)) : '0;
    endfunction

    function bit draw_high(int ch);
      bit high;
      high = (next_rand(rng) % 100) >= low_pct[ch];
      if (!high && low_run_max > 0 && low_run[ch] >= low_run_max) high = 1'b1;

      // a stalled channel still draws, so the other channels keep the stream of their seed
      if (stall[ch]) high = 1'b0;
      low_run[ch] = high ? 0 : low_run[ch] + 1;
      return high;
    endfunction
  endclass

  mem_store_c memory;

  function automatic mem_store_c mem_store();
    if (memory == null) memory = new();
    return memory;
  endfunction

  // string helpers for the vector file
  function automatic void split_words(string line, ref string words[$]);
    string word;
    words.delete();
    word = "";
    for (int i = 0; i < line.len(); i++) begin
      byte c = line.getc(i);
      if (c == " " || c == "\t" || c == "\n" || c == "\r") begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(c)};
      end
    end
    if (word.len() > 0) words.push_back(word);
  endfunction

  function automatic bit parse_hex(string s, output logic [127:0] value);
    int start;
    value = '0;
    start = 0;
    if (s.len() > 2 && s.getc(0) == "0" && (s.getc(1) == "x" || s.getc(1) == "X")) start = 2;
    if (start >= s.len()) return 1'b0;
    for (int i = start; i < s.len(); i++) begin
      byte c = s.getc(i);
      logic [3:0] nibble;
      if (c >= "0" && c <= "9") nibble = 4'(c - "0");
      else if (c >= "a" && c <= "f") nibble = 4'(c - "a" + 10);
      else if (c >= "A" && c <= "F") nibble = 4'(c - "A" + 10);
      else if (c == "_") continue;
      else return 1'b0;
      value = {value[123:0], nibble};
    end
    return 1'b1;
  endfunction

  // one transmitted dci of a vector job
  class tx_c;
    int first_cce;
    int level;
    int a;
    logic [RNTI_W-1:0] rnti;
    logic [A_MAX-1:0] payload;
    int e;
    string bits;
  endclass

  // one job as the testbench stages it, with its coreset and expectations
  class job_c;
    string name;
    logic [AXI_ADDR_W-1:0] base;
    int rnti_count;
    logic [RNTI_W-1:0] rnti[RNTI_MAX];
    real sigma;
    real scale;
    int nseed;
    bit has_noise;
    cand_word_t cand[$];
    tx_c tx[$];
    logic [31:0] line[LINES];
    bit line_given[LINES];
    logic [31:0] line_bus[LINES];
    logic [3:0] line_strb[LINES];
    bit line_table;

    // coreset, LLR j of CCE c at 108 c + j
    logic [LLR_IN_W-1:0] llr[$];
    bit cce_error[256];

    // expectations
    bit exp_known;
    record_t exp_rec[$];
    job_stats_t exp_stats;
    bit exp_error;

    // progress seen at the ports
    longint g_start;
    longint doorbell_cycle;
    longint room_cycle;
    longint done_cycle;
    bit done;
    bit write_error;

    function new();
      base = '0;
      rnti_count = 1;
      foreach (rnti[i]) rnti[i] = '0;
      sigma = 0.0;
      scale = 8.0;
      nseed = 1;
      has_noise = 1'b0;
      foreach (line[i]) begin
        line[i] = LINE_DEFAULT;
        line_given[i] = 1'b0;
        line_bus[i] = LINE_DEFAULT;
        line_strb[i] = 4'hF;
      end
      line_table = 1'b0;
      foreach (cce_error[i]) cce_error[i] = 1'b0;
      exp_known = 1'b0;
      exp_stats = '0;
      exp_error = 1'b0;
      g_start = 0;
      doorbell_cycle = -1;
      room_cycle = -1;
      done_cycle = -1;
      done = 1'b0;
      write_error = 1'b0;
    endfunction

    function int count();
      return cand.size();
    endfunction

    function logic [31:0] word(int w);
      case (w)
        JW_LLR_LO: return base[31:0];
        JW_LLR_HI: return {24'h0, base[AXI_ADDR_W-1:32]};
        JW_SIZE:   return {21'h0, 3'(rnti_count), 2'b00, 6'(cand.size())};
        JW_RNTI01: return {rnti[1], rnti[0]};
        JW_RNTI23: return {rnti[3], rnti[2]};
        default: begin
          if (w >= JW_LINE && w < JW_LINE + LINES) return line[w-JW_LINE];
          if (w >= JW_CAND && w < JW_CAND + cand.size()) return 32'(cand[w-JW_CAND]);
          return 32'h0;
        end
      endcase
    endfunction
  endclass

  // one step of the tree walk of a pass: a node decoded whole, or a single leaf of width 1
  typedef struct {
    int leaf;
    int width;
    node_class_e kind;
    int info_before;
    int info;
  } walk_step_t;

  // how the passes of one candidate ended, by list size (0 for 2, 1 for 8)
  typedef struct {
    bit decoded[2];
    bit found[2];
    bit crc_abort[2];
    bit line_abort[2];
    int steps[2];
    walk_step_t last[2];
    logic [15:0] least[2];
    logic [15:0] lane0[2];
    record_t rec;
    job_stats_t stats;
  } pass_end_t;

  function automatic string step_str(walk_step_t step);
    string kind;
    if (step.width == 1) kind = (step.kind == NODE_RATE0) ? "frozen leaf" : "information leaf";
    else
      case (step.kind)
        NODE_RATE0: kind = "rate-0 node";
        NODE_RATE1: kind = "rate-1 node";
        NODE_REP: kind = "repetition node";
        default: kind = "SPC node";
      endcase
    return $sformatf("%s of %0d at leaves %0d to %0d, %0d information bits before it", kind,
                     step.width, step.leaf, step.leaf + step.width - 1, step.info_before);
  endfunction

  // candidate check of the record table
  function automatic bit cand_is_valid(cand_word_t c);
    int level;
    int a;
    level = int'(c.level);
    a = int'(c.a);
    if (!(level == 1 || level == 2 || level == 4 || level == 8 || level == 16)) return 1'b0;
    if (a < A_MIN || a > A_MAX) return 1'b0;
    if (a + CRC_W > CCE_LLRS * level) return 1'b0;
    if (int'(c.first_cce) + level - 1 > 255) return 1'b0;
    return 1'b1;
  endfunction

  // job bound of the interface, summed over the candidates of a job
  localparam int BOUND_START = 1000;
  localparam int BOUND_DONE = 1961;
  localparam int BOUND_CCE = 7 * 141;
  localparam int BOUND_REQUEST = 141;
  localparam int BOUND_BUILD = 128;
  localparam int BOUND_RECORD = 5 * CAND_MAX + 98;

  function automatic int pass_bound(int n, int k, bit list8);
    int walk;
    walk = 0;
    for (int s = 2; s <= n; s++) begin
      int chunks;
      chunks = (s - 1 > $clog2(PE)) ? 2 ** (s - 1 - $clog2(PE)) : 1;
      walk += (2 ** (n - s + 1)) * (chunks + 1);
    end
    return 17 + walk + 3 * ((2 ** n) - k) + (list8 ? 13 : 10) * k;
  endfunction

  function automatic longint job_bound(job_c job, bit adaptive);
    longint cycles;
    cycles = BOUND_START + BOUND_DONE;
    foreach (job.cand[i]) begin
      cand_word_t c;
      c = job.cand[i];
      cycles += BOUND_RECORD;
      if (cand_is_valid(c)) begin
        int k;
        int n;
        k = int'(c.a) + CRC_W;
        n = int'(mother_n_log(K_W'(k), E_W'(CCE_LLRS * int'(c.level))));
        cycles += BOUND_CCE * int'(c.level) + BOUND_REQUEST + BOUND_BUILD;
        cycles += adaptive ? pass_bound(
            n, k, 1'b0
        ) + pass_bound(
            n, k, 1'b1
        ) + 4 : pass_bound(
            n, k, 1'b1
        ) + 2;
      end
    end
    return cycles;
  endfunction

  // reserved bits of the staging words outside the line words
  function automatic logic [31:0] reserved_bits(int w);
    if (w == JW_LLR_HI) return 32'hFFFF_FF00;
    if (w == JW_SIZE) return 32'hFFFF_F8C0;
    if (w >= JW_CAND && w < JW_CAND + CAND_MAX) return 32'hFF80_E000;
    return 32'h0;
  endfunction

  function automatic cand_word_t make_cand(int first_cce, int level, int a);
    cand_word_t c;
    c = '0;
    c.first_cce = CCE_W'(first_cce);
    c.level = LEVEL_W'(level);
    c.a = A_W'(a);
    return c;
  endfunction

  function automatic bit overlap(cand_word_t x, cand_word_t y);
    int xf;
    int yf;
    xf = int'(x.first_cce);
    yf = int'(y.first_cce);
    return (xf < yf + int'(y.level)) && (yf < xf + int'(x.level));
  endfunction

  function automatic string rec_str(record_t r);
    return $sformatf(
        "status %0d cand %0d rnti %0d rerun %0b abort %0b res %0d metric %0d payload %024h",
        r.status,
        r.cand,
        r.rnti_idx,
        r.reran,
        r.aborted,
        r.reserved,
        r.metric,
        r.payload
    );
  endfunction

  // Es/N0 of a job's coreset in dB, from the noise of the channel plant per real dimension
  function automatic real job_es_n0_db(job_c job);
    if (!job.has_noise || job.sigma == 0.0) return 99.0;
    return -20.0 * $log10(job.sigma);
  endfunction

  // A first write to a line word starts from its default, so bytes with a clear strobe keep it.
  // The job then holds the word as the model sees it and the data and strobes of the write.
  function automatic void partial_line(job_c job, int w, logic [31:0] data, logic [3:0] strb);
    logic [31:0] value;
    value = 32'(LINE_DEFAULTS[w/LEVELS][w%LEVELS]);
    for (int b = 0; b < 4; b++) if (strb[b]) value[8*b+:8] = data[8*b+:8];
    job.line[w] = value;
    job.line_given[w] = 1'b1;
    job.line_bus[w] = data;
    job.line_strb[w] = strb;
  endfunction

  // the table's words for every level whose threshold lies above the coreset's Es/N0
  function automatic void table_lines(job_c job);
    real es_n0_db;
    es_n0_db = job_es_n0_db(job);
    for (int g = 0; g < LEVELS; g++) begin
      if (es_n0_db + 1.0e-6 >= real'(TABLE_BELOW_CDB[g]) / 100.0) continue;
      job.line[g] = TABLE_LINE2[g];
      job.line[LEVELS+g] = TABLE_LINE8[g];
      job.line_given[g] = 1'b1;
      job.line_given[LEVELS+g] = 1'b1;
    end
  endfunction

  // vector file reader
  function automatic bit read_vectors(string path, ref job_c jobs[$], output string why);
    int fd;
    string line;
    string w[$];
    job_c job;
    int line_no;
    logic [127:0] value;
    jobs.delete();
    job = null;
    line_no = 0;
    why = "";
    fd = $fopen(path, "r");
    if (fd == 0) begin
      why = $sformatf("cannot open vector file %s", path);
      return 1'b0;
    end
    while (!$feof(
        fd
    )) begin
      line = "";
      if ($fgets(line, fd) == 0) break;
      line_no++;
      split_words(line, w);
      if (w.size() == 0 || w[0].getc(0) == "#") continue;
      if (w[0] == "job") begin
        if (job != null || w.size() < 3) begin
          why = $sformatf("%s:%0d: misplaced job line", path, line_no);
          break;
        end
        job = new();
        job.name = $sformatf("%s job %0d", path, jobs.size());
        void'(parse_hex(w[1], value));
        job.base = value[AXI_ADDR_W-1:0];
        job.rnti_count = w[2].atoi();
        for (int r = 0; r < RNTI_MAX; r++) begin
          if (w.size() > 3 + r) begin
            void'(parse_hex(w[3+r], value));
            job.rnti[r] = value[RNTI_W-1:0];
          end
        end
      end else if (w[0] == "noise" && job != null && w.size() >= 4) begin
        job.sigma = w[1].atoreal();
        job.scale = w[2].atoreal();
        job.nseed = w[3].atoi();
        job.has_noise = 1'b1;
      end else if (w[0] == "cand" && job != null && w.size() >= 4) begin
        job.cand.push_back(make_cand(w[1].atoi(), w[2].atoi(), w[3].atoi()));
      end else if (w[0] == "tx" && job != null && w.size() >= 8) begin
        tx_c tx = new();
        tx.first_cce = w[1].atoi();
        tx.level = w[2].atoi();
        tx.a = w[3].atoi();
        void'(parse_hex(w[4], value));
        tx.rnti = value[RNTI_W-1:0];
        void'(parse_hex(w[5], value));
        tx.payload = value[A_MAX-1:0];
        tx.e = w[6].atoi();
        tx.bits = w[7];
        if (tx.bits.len() != tx.e || tx.e != CCE_LLRS * tx.level) begin
          why = $sformatf(
              "%s:%0d: tx with E %0d and %0d bits at level %0d",
              path,
              line_no,
              tx.e,
              tx.bits.len(),
              tx.level
          );
          break;
        end
        job.tx.push_back(tx);
      end else if (w[0] == "line" && job != null && w.size() == 3 && w[1].atoi() >= 0 &&
                   w[1].atoi() < LINES) begin
        void'(parse_hex(w[2], value));
        job.line[w[1].atoi()] = value[31:0];
        job.line_given[w[1].atoi()] = 1'b1;
      end else if (w[0] == "lines" && job != null && w.size() == 2 && w[1] == "table") begin
        job.line_table = 1'b1;
        table_lines(job);
      end else if (w[0] == "end" && job != null) begin
        jobs.push_back(job);
        job = null;
      end else begin
        why = $sformatf("%s:%0d: cannot read '%s'", path, line_no, w[0]);
        break;
      end
    end
    $fclose(fd);
    if (why == "" && job != null) why = $sformatf("%s: job without end", path);
    if (why == "" && jobs.size() == 0) why = $sformatf("%s: no job", path);
    return why == "";
  endfunction

  // python's round, half to even
  function automatic int round_even(real x);
    real f;
    int  r;
    f = $floor(x);
    r = $rtoi(f);
    if (x - f > 0.5) r++;
    else if (x - f == 0.5 && (r % 2 != 0)) r++;
    return r;
  endfunction

  // channel plant: coreset LLRs of a job, noise drawn CCE by CCE in LLR order
  function automatic void plant_job(job_c job);
    int cces;
    int seed;
    int tx_of[256];
    cces = 0;
    foreach (job.cand[i]) begin
      int last;
      last = int'(job.cand[i].first_cce) + int'(job.cand[i].level);
      if (last > 256) last = 256;
      if (last > cces) cces = last;
    end
    foreach (tx_of[c]) tx_of[c] = -1;
    foreach (job.tx[t]) begin
      for (int c = job.tx[t].first_cce; c < job.tx[t].first_cce + job.tx[t].level && c < 256; c++)
      tx_of[c] = t;
      if (job.tx[t].first_cce + job.tx[t].level > cces)
        cces = (job.tx[t].first_cce + job.tx[t].level > 256) ? 256 :
            job.tx[t].first_cce + job.tx[t].level;
    end
    seed = job.nseed;
    job.llr.delete();
    for (int c = 0; c < cces; c++) begin
      for (int j = 0; j < CCE_LLRS; j++) begin
        real y;
        int  q;
        y = 0.0;
        if (tx_of[c] >= 0) begin
          tx_c tx;
          int  k;
          tx = job.tx[tx_of[c]];
          k  = (c - tx.first_cce) * CCE_LLRS + j;
          y  = (tx.bits.getc(k) == "1") ? -1.0 : 1.0;
        end
        if (job.sigma != 0.0) y += job.sigma * ($itor($dist_normal(seed, 0, 1000000)) / 1.0e6);
        q = round_even(job.scale * y);
        if (q < -32) q = -32;
        if (q > 31) q = 31;
        job.llr.push_back(LLR_IN_W'(q));
      end
    end
  endfunction

endpackage
