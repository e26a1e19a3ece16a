package ht_ref_pkg;

  import ht_pkg::*;
  import ht_tables_pkg::*;

  // the model reads only some fields of the shared structs
  // verilator lint_off UNUSEDSIGNAL

  typedef struct {
    int cand_count;
    int rnti_count;
    logic [15:0] rnti[4];
    cand_word_t cand[CAND_MAX];
    line_t line[2][5];
  } ref_job_t;

  localparam int IL_MAX = 164;
  localparam int SUBBLOCKS = 32;
  localparam int RATE1_MAX = 16;
  localparam int SPC_MAX = 16;
  localparam int REP_MAX = 64;
  localparam logic [CRC_W-1:0] REF_CRC24C = 24'hB2B117;

  job_stats_t last_job_stats;

  function automatic job_stats_t ref_last_stats();
    return last_job_stats;
  endfunction

  // code construction

  function automatic int ref_ceil_log2(int x);
    int c = 0;
    while ((1 << c) < x) c++;
    return c;
  endfunction

  function automatic code_t ref_code(int a, int level);
    code_t code;
    int k;
    int e;
    int c;
    int n1;
    int n2;
    int n;
    k  = a + CRC_W;
    e  = CCE_LLRS * level;
    c  = ref_ceil_log2(e);
    n1 = c;
    if (c > 0 && 8 * e <= 9 * (1 << (c - 1)) && 16 * k < 9 * e) n1 = c - 1;
    n2 = ref_ceil_log2(8 * k);
    n  = (n1 < n2) ? n1 : n2;
    if (n > NMAX_LOG) n = NMAX_LOG;
    if (n < N_LOG_MIN) n = N_LOG_MIN;
    code.a = A_W'(a);
    code.k = K_W'(k);
    code.e = E_W'(e);
    code.n_log = N_LOG_W'(n);
    if (e >= (1 << n)) code.mode = RM_REPEAT;
    else if (16 * k <= 7 * e) code.mode = RM_PUNCTURE;
    else code.mode = RM_SHORTEN;
    return code;
  endfunction

  function automatic bit ref_cand_valid(cand_word_t c);
    int a = int'(c.a);
    int level = int'(c.level);
    if (a < A_MIN || a > A_MAX) return 1'b0;
    if (!(level inside {1, 2, 4, 8, 16})) return 1'b0;
    if (a + CRC_W > CCE_LLRS * level) return 1'b0;
    if (int'(c.first_cce) + level - 1 > 255) return 1'b0;
    return 1'b1;
  endfunction

  // sub-block interleaver J(n)
  function automatic int ref_subblock(int size, int n);
    int run = size / SUBBLOCKS;
    return int'(SUBBLOCK_PATTERN[n/run]) * run + n % run;
  endfunction

  // downlink input interleaver Pi(k) for K bits
  function automatic void ref_interleaver(int k, output int pi[K_MAX]);
    int idx = 0;
    for (int m = 0; m < K_MAX; m++) pi[m] = 0;
    for (int m = 0; m < IL_MAX; m++) begin
      if (int'(IL_PATTERN[m]) >= IL_MAX - k) begin
        pi[idx] = int'(IL_PATTERN[m]) - (IL_MAX - k);
        idx++;
      end
    end
  endfunction

  function automatic void ref_tables(code_t code, output bit frozen[NMAX], output int role[K_MAX],
                                     output node_class_e cls[2*NMAX]);
    int size = 1 << code.n_log;
    int e = int'(code.e);
    int k = int'(code.k);
    int below;
    int taken;
    bit prefrozen[NMAX];

    // pre-freezing
    for (int i = 0; i < NMAX; i++) prefrozen[i] = 1'b0;
    if (code.mode == RM_PUNCTURE) begin
      for (int n = 0; n < size - e; n++) prefrozen[ref_subblock(size, n)] = 1'b1;
      if (4 * e >= 3 * size) below = (3 * size - 2 * e + 3) / 4;
      else below = (9 * size - 4 * e + 15) / 16;
      for (int i = 0; i < below; i++) prefrozen[i] = 1'b1;
    end else if (code.mode == RM_SHORTEN) begin
      for (int n = e; n < size; n++) prefrozen[ref_subblock(size, n)] = 1'b1;
    end

    // k most reliable remaining positions
    for (int i = 0; i < NMAX; i++) frozen[i] = 1'b1;
    taken = 0;
    for (int r = NMAX - 1; r >= 0 && taken < k; r--) begin
      int q = int'(REL_SEQ[r]);
      if (q < size && !prefrozen[q]) begin
        frozen[q] = 1'b0;
        taken++;
      end
    end

    ref_interleaver(k, role);

    // node classes, heap order with the root at 1 and leaf i at size + i
    for (int v = 0; v < 2 * NMAX; v++) cls[v] = NODE_GENERAL;
    for (int depth = 0; depth <= int'(code.n_log); depth++) begin
      int width = size >> depth;
      for (int q = 0; q < (1 << depth); q++) begin
        int first = q * width;
        int frozen_count = 0;
        node_class_e c;
        for (int i = first; i < first + width; i++) frozen_count += int'(frozen[i]);
        c = NODE_GENERAL;
        if (frozen_count == width) c = NODE_RATE0;
        else if (frozen_count == 0 && width <= RATE1_MAX) c = NODE_RATE1;
        else if (frozen_count == width - 1 && !frozen[first+width-1] && width <= REP_MAX)
          c = NODE_REP;
        else if (frozen_count == 1 && frozen[first] && width <= SPC_MAX) c = NODE_SPC;
        cls[(1<<depth)+q] = c;
      end
    end
  endfunction

  // rate recovery

  function automatic int ref_sat(int x);
    if (x > LLR_MAX) return LLR_MAX;
    if (x < -LLR_MAX) return -LLR_MAX;
    return x;
  endfunction

  function automatic int ref_raw_llr(logic [5:0] raw);
    int v = int'(signed'(raw));
    return (v < -LLR_IN_MAX) ? -LLR_IN_MAX : v;
  endfunction

  function automatic void ref_recover(code_t code, logic [5:0] e_llr[$],
                                      output logic signed [7:0] d[NMAX]);
    int size = 1 << code.n_log;
    int e = int'(code.e);
    int y[NMAX];

    for (int n = 0; n < NMAX; n++) begin
      y[n] = 0;
      d[n] = '0;
    end
    if (code.mode == RM_SHORTEN) begin
      for (int n = e; n < size; n++) y[n] = LLR_MAX;
    end

    // combining in increasing k
    for (int k = 0; k < e; k++) begin
      int pos;
      int value = (k < e_llr.size()) ? ref_raw_llr(e_llr[k]) : 0;
      case (code.mode)
        RM_REPEAT: pos = k % size;
        RM_PUNCTURE: pos = k + size - e;
        default: pos = k;
      endcase
      y[pos] = ref_sat(y[pos] + value);
    end

    for (int n = 0; n < size; n++) d[ref_subblock(size, n)] = 8'(y[n]);
  endfunction

  // list decoding primitives

  function automatic logic signed [7:0] ref_f(logic signed [7:0] a, logic signed [7:0] b);
    int ma = (a < 0) ? -int'(a) : int'(a);
    int mb = (b < 0) ? -int'(b) : int'(b);
    int m = (ma < mb) ? ma : mb;
    return 8'(((a < 0) != (b < 0)) ? -m : m);
  endfunction

  function automatic logic signed [7:0] ref_g(logic signed [7:0] a, logic signed [7:0] b, bit s);
    return 8'(ref_sat(s ? int'(b) - int'(a) : int'(b) + int'(a)));
  endfunction

  function automatic logic [15:0] ref_penalty(bit u, logic signed [7:0] llr);
    if (u && llr > 0) return 16'(llr);
    if (!u && llr < 0) return 16'(-int'(llr));
    return '0;
  endfunction

  function automatic logic [15:0] ref_pm_add(logic [15:0] pm, logic [15:0] penalty);
    logic [16:0] sum = {1'b0, pm} + {1'b0, penalty};
    return sum[16] ? PM_SAT : sum[15:0];
  endfunction

  // one fork: children ranked by (metric, index), rank r to lane r, live marking a lane that holds
  // a path whether it failed the crc or not
  function automatic void ref_select(
      bit list8, logic [15:0] pm[8], bit live[8], logic [15:0] pen0[8], logic [15:0] pen1[8],
      output int parent[8], output bit u[8], output logic [15:0] new_pm[8], output bit new_live[8]);
    int list_max = list8 ? LIST : 2;
    int live_count = 0;
    int survivors;
    logic [15:0] child_pm[2*LIST];
    bit child_free[2*LIST];

    for (int c = 0; c < 2 * LIST; c++) begin
      int p = c / 2;
      child_free[c] = live[p];
      child_pm[c]   = ref_pm_add(pm[p], (c % 2 == 1) ? pen1[p] : pen0[p]);
    end
    for (int p = 0; p < LIST; p++) live_count += int'(live[p]);
    survivors = (2 * live_count < list_max) ? 2 * live_count : list_max;

    for (int r = 0; r < LIST; r++) begin
      int best = -1;
      parent[r] = 0;
      u[r] = 1'b0;
      new_pm[r] = '0;
      new_live[r] = 1'b0;
      if (r < survivors) begin
        for (int c = 0; c < 2 * LIST; c++) begin
          if (child_free[c] && (best < 0 || child_pm[c] < child_pm[best])) best = c;
        end
        child_free[best] = 1'b0;
        parent[r] = best / 2;
        u[r] = best[0];
        new_pm[r] = child_pm[best];
        new_live[r] = 1'b1;
      end
    end
  endfunction

  // crc rows and start value, computed apart from ht_pkg so the test can compare them
  function automatic logic [CRC_W-1:0] ref_crc_row(int m);
    logic [CRC_W-1:0] r = REF_CRC24C;
    for (int j = 0; j < m; j++) r = {r[CRC_W-2:0], 1'b0} ^ (r[CRC_W-1] ? REF_CRC24C : '0);
    return r;
  endfunction

  function automatic logic [CRC_W-1:0] ref_crc_init(int a);
    logic [CRC_W-1:0] r = '0;
    for (int i = 0; i < CRC_W + a; i++) begin
      bit b = (i < CRC_W);
      r = (r[CRC_W-1] != b) ? ({r[CRC_W-2:0], 1'b0} ^ REF_CRC24C) : {r[CRC_W-2:0], 1'b0};
    end
    return r;
  endfunction

  // 256 M > 256 o + i s, kept in 32 bits because the right side needs 26
  function automatic bit ref_line_exceeded(line_t line, logic [15:0] metric, int leaves);
    logic [31:0] lhs;
    logic [31:0] rhs;
    lhs = {8'd0, metric, 8'd0};
    rhs = {8'd0, line.offset, 8'd0} + 32'(leaves) * {16'd0, line.slope};
    return lhs > rhs;
  endfunction

  function automatic pass_result_t ref_decode_pass(code_t code, logic signed [7:0] d[NMAX],
                                                   bit list8, int rnti_count, logic [15:0] rnti[4],
                                                   input line_t line = ht_pkg::LINE_DEFAULT);
    // one copy for all callers, since Verilator inlines a function at every call by default
    /*verilator no_inline_task*/
    pass_result_t result;
    int size = 1 << code.n_log;
    int n_log = int'(code.n_log);
    int a = int'(code.a);
    int k_total = int'(code.k);
    bit frozen[NMAX];
    int role[K_MAX];
    node_class_e cls[2*NMAX];
    logic [CRC_W-1:0] rows[A_MAX];
    logic [RNTI_MAX-1:0] all_rntis;
    int info;
    bit passing;

    // lane state, tree stage s at [2^s, 2^(s+1)) and beta holding left-child decisions, a failed
    // path keeps its lane with an empty mask
    logic signed [7:0] alpha[LIST][NMAX];
    bit beta[LIST][NMAX];
    logic [A_MAX-1:0] payload[LIST];
    logic [CRC_W-1:0] syndrome[LIST];
    logic [RNTI_MAX-1:0] mask[LIST];
    logic [15:0] pm[LIST];
    bit held[LIST];
    logic signed [7:0] leaf_llr[LIST];
    bit cur[NMAX];

    // fork scratch
    logic signed [7:0] alpha_old[LIST][NMAX];
    bit beta_old[LIST][NMAX];
    logic [A_MAX-1:0] payload_old[LIST];
    logic [CRC_W-1:0] syndrome_old[LIST];
    logic [RNTI_MAX-1:0] mask_old[LIST];
    logic [15:0] pen0[8];
    logic [15:0] pen1[8];
    int parent[8];
    bit u[8];
    logic [15:0] new_pm[8];
    bit new_held[8];

    result = '0;
    ref_tables(code, frozen, role, cls);
    for (int m = 0; m < A_MAX; m++) rows[m] = (m < a) ? ref_crc_row(m) : '0;
    all_rntis = '0;
    for (int r = 0; r < RNTI_MAX; r++) if (r < rnti_count) all_rntis[r] = 1'b1;

    for (int lane = 0; lane < LIST; lane++) begin
      held[lane] = (lane == 0);
      pm[lane] = '0;
      payload[lane] = '0;
      syndrome[lane] = ref_crc_init(a);
      mask[lane] = all_rntis;
      leaf_llr[lane] = '0;
      for (int i = 0; i < NMAX; i++) begin
        alpha[lane][i] = '0;
        beta[lane][i]  = 1'b0;
      end
    end

    info = 0;
    for (int leaf = 0; leaf < size; leaf++) begin
      int top;

      // stage whose right child holds this leaf, then f down to the leaf
      top = n_log;
      if (leaf > 0) begin
        top = 1;
        while (((leaf >> (top - 1)) & 1) == 0) top++;
      end
      for (int lane = 0; lane < LIST; lane++) begin
        if (!held[lane]) continue;
        for (int s = top - 1; s >= 0; s--) begin
          int half = 1 << s;
          for (int i = 0; i < half; i++) begin
            logic signed [7:0] upper;
            logic signed [7:0] lower;
            if (s + 1 == n_log) begin
              upper = d[i];
              lower = d[i+half];
            end else begin
              upper = alpha[lane][2*half+i];
              lower = alpha[lane][2*half+i+half];
            end
            if (s == top - 1 && leaf > 0)
              alpha[lane][half+i] = ref_g(upper, lower, beta[lane][half+i]);
            else alpha[lane][half+i] = ref_f(upper, lower);
          end
        end
        leaf_llr[lane] = alpha[lane][1];
      end

      if (frozen[leaf]) begin
        for (int lane = 0; lane < LIST; lane++) begin
          if (held[lane]) pm[lane] = ref_pm_add(pm[lane], ref_penalty(1'b0, leaf_llr[lane]));
        end
        for (int lane = 0; lane < LIST; lane++) u[lane] = 1'b0;
      end else begin
        int j = role[info];

        // fork
        for (int lane = 0; lane < LIST; lane++) begin
          pen0[lane] = ref_penalty(1'b0, leaf_llr[lane]);
          pen1[lane] = ref_penalty(1'b1, leaf_llr[lane]);
        end
        ref_select(list8, pm, held, pen0, pen1, parent, u, new_pm, new_held);
        alpha_old = alpha;
        beta_old = beta;
        payload_old = payload;
        syndrome_old = syndrome;
        mask_old = mask;
        for (int lane = 0; lane < LIST; lane++) begin
          held[lane] = new_held[lane];
          pm[lane]   = new_pm[lane];
          if (!new_held[lane] || parent[lane] == lane) continue;
          alpha[lane] = alpha_old[parent[lane]];
          beta[lane] = beta_old[parent[lane]];
          payload[lane] = payload_old[parent[lane]];
          syndrome[lane] = syndrome_old[parent[lane]];
          mask[lane] = mask_old[parent[lane]];
        end

        // crc on the survivors, a failed path only loses its mask
        for (int lane = 0; lane < LIST; lane++) begin
          if (!held[lane]) continue;
          if (j < a) begin
            payload[lane][j] = u[lane];
            if (u[lane]) syndrome[lane] ^= rows[a-1-j];
          end else if (j < a + 8) begin
            if (u[lane] != syndrome[lane][CRC_W-1-(j-a)]) mask[lane] = '0;
          end else begin
            for (int r = 0; r < RNTI_MAX; r++) begin
              if (u[lane] != (syndrome[lane][CRC_W-1-(j-a)] ^ rnti[r][RNTI_W-1-(j-a-8)]))
                mask[lane][r] = 1'b0;
            end
          end
        end

        // abort when every path has failed
        passing = 1'b0;
        for (int lane = 0; lane < LIST; lane++) if (held[lane] && mask[lane] != '0) passing = 1'b1;
        if (!passing) begin
          result.found = 1'b0;
          result.crc_abort = 1'b1;
          result.metric = new_pm[0];
          result.depth = K_W'(info + 1);
          return result;
        end
        info++;
      end

      // metric line on every path, failed or not
      begin
        logic [15:0] best_pm;
        best_pm = PM_SAT;
        for (int lane = 0; lane < LIST; lane++) begin
          if (held[lane] && pm[lane] < best_pm) best_pm = pm[lane];
        end
        if (ref_line_exceeded(line, best_pm, leaf + 1)) begin
          result.found = 1'b0;
          result.line_abort = 1'b1;
          result.metric = best_pm;
          result.depth = K_W'(info);
          return result;
        end
      end

      // partial sums
      for (int lane = 0; lane < LIST; lane++) begin
        int stage;
        int node;
        if (!held[lane]) continue;
        cur[0] = u[lane];
        stage  = 0;
        node   = leaf;
        while (stage < n_log) begin
          int half = 1 << stage;
          if (node % 2 == 0) begin
            for (int i = 0; i < half; i++) beta[lane][half+i] = cur[i];
            break;
          end
          for (int i = 0; i < half; i++) begin
            cur[half+i] = cur[i];
            cur[i] = beta[lane][half+i] ^ cur[i];
          end
          stage++;
          node = node / 2;
        end
      end
    end

    // best passing lane by (metric, lane), lowest rnti left in its mask
    begin
      int best = -1;
      for (int lane = 0; lane < LIST; lane++) begin
        if (held[lane] && mask[lane] != '0 && (best < 0 || pm[lane] < pm[best])) best = lane;
      end
      result.found   = 1'b1;
      result.metric  = pm[best];
      result.depth   = K_W'(k_total);
      result.payload = payload[best];
      for (int r = RNTI_MAX - 1; r >= 0; r--) if (mask[best][r]) result.rnti_idx = 2'(r);
    end
    return result;
  endfunction

  // job level

  function automatic bit ref_overlap(cand_word_t x, cand_word_t y);
    int x_first = int'(x.first_cce);
    int y_first = int'(y.first_cce);
    return (x_first < y_first + int'(y.level)) && (y_first < x_first + int'(x.level));
  endfunction

  // a duplicate is never compared against later records
  function automatic void ref_mark_duplicates(ref_job_t job, ref record_t rec[$]);
    for (int idx = 0; idx < rec.size(); idx++) begin
      if (rec[idx].status != ST_FOUND) continue;
      for (int prev = 0; prev < idx; prev++) begin
        bit same;
        same = rec[prev].status == ST_FOUND && rec[prev].rnti_idx == rec[idx].rnti_idx &&
            job.cand[prev].a == job.cand[idx].a && rec[prev].payload == rec[idx].payload;
        same &= ref_overlap(job.cand[prev], job.cand[idx]);
        if (same) begin
          rec[idx].status  = ST_DUPLICATE;
          rec[idx].payload = A_MAX'(prev);
          break;
        end
      end
    end
  endfunction

  function automatic void ref_decode_job(ref_job_t job, logic [5:0] llr[$], bit cce_error[256],
                                         ref record_t rec[$], input bit list8 = 1'b1);
    int count = (job.cand_count > CAND_MAX) ? CAND_MAX : job.cand_count;
    job_stats_t stats;

    rec.delete();
    stats = '0;
    for (int idx = 0; idx < count; idx++) begin
      cand_word_t cand = job.cand[idx];
      record_t r;
      r = '0;
      r.cand = CAND_W'(idx);
      if (!ref_cand_valid(cand)) begin
        r.status = ST_CONFIG_ERROR;
      end else begin
        int first = int'(cand.first_cce);
        int level = int'(cand.level);
        bit bus_error = 1'b0;
        for (int c = first; c < first + level; c++) bus_error |= cce_error[c];
        if (bus_error) begin
          r.status = ST_BUS_ERROR;
        end else begin
          code_t code = ref_code(int'(cand.a), level);
          logic [5:0] e_llr[$];
          logic signed [7:0] d[NMAX];
          pass_result_t pass;
          e_llr.delete();
          for (int i = first * CCE_LLRS; i < (first + level) * CCE_LLRS; i++) begin
            e_llr.push_back((i < llr.size()) ? llr[i] : 6'd0);
          end
          ref_recover(code, e_llr, d);
          pass = ref_decode_pass(code, d, list8, job.rnti_count, job.rnti,
                                 job.line[list8][level_index(cand.level)]);
          stats.passes++;
          if (pass.crc_abort || pass.line_abort) begin
            stats.aborts++;
            stats.depth += 32'(pass.depth);
          end
          r.metric = pass.metric;
          if (pass.found) begin
            r.status   = ST_FOUND;
            r.rnti_idx = pass.rnti_idx;
            r.payload  = pass.payload;
          end else begin
            r.status  = ST_NOT_FOUND;
            r.aborted = pass.crc_abort | pass.line_abort;
          end
        end
      end
      rec.push_back(r);
    end

    ref_mark_duplicates(job, rec);

    last_job_stats = stats;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

endpackage
