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
    line_t line[2][LEVELS];
    bit line_written[2][LEVELS];
  } ref_job_t;

  localparam int IL_MAX = 164;
  localparam int SUBBLOCKS = 32;
  localparam int RATE1_MAX = 2 ** RATE1_MAX_LOG;
  localparam int SPC_MAX = 2 ** SPC_MAX_LOG;
  localparam int REP_MAX = 2 ** REP_MAX_LOG;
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

    // k most reliable remaining positions, searched over the whole sequence because below NMAX
    // 512 its first NMAX entries miss positions under N
    for (int i = 0; i < NMAX; i++) frozen[i] = 1'b1;
    taken = 0;
    for (int r = $size(REL_SEQ) - 1; r >= 0 && taken < k; r--) begin
      int q = int'(REL_SEQ[r]);
      if (q < size && !prefrozen[q]) begin
        frozen[q] = 1'b0;
        taken++;
      end
    end
    if (taken != k) $error("ref_tables: %0d information positions for K %0d", taken, k);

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

  // Fields of the metric line word, decoded from its 32 bits so that the model does not depend on
  // the field names of line_t. The constants are those of the interface specification.
  localparam int REF_MU_SHIFT = 6;
  localparam int REF_RERUN_UNIT = 64;
  localparam logic [15:0] REF_LINE_OPEN = 16'hFFFF;

  function automatic int ref_line_offset(line_t line);
    logic [31:0] word = 32'(line);
    return int'(word[31:16]);
  endfunction

  function automatic int ref_line_rerun(line_t line);
    logic [31:0] word = 32'(line);
    return REF_RERUN_UNIT * int'(word[15:8]);
  endfunction

  function automatic int ref_line_slope(line_t line);
    logic [31:0] word = 32'(line);
    return int'(word[7:0]);
  endfunction

  function automatic bit ref_line_open(line_t line);
    logic [31:0] word = 32'(line);
    return word[31:16] == REF_LINE_OPEN;
  endfunction

  // channel magnitude of a candidate from its E channel LLRs as read
  function automatic int ref_channel_mu(int level, logic [5:0] e_llr[$]);
    int sum = 0;
    int shift = REF_MU_SHIFT;
    for (int l = level; l > 1; l = l / 2) shift++;
    foreach (e_llr[k]) begin
      int value = ref_raw_llr(e_llr[k]);
      sum += (value < 0) ? -value : value;
    end
    return sum >> shift;
  endfunction

  // decoding events over every pass since ref_cover_clear, by list size
  localparam int COV_FROZEN_LEAF = 0;
  localparam int COV_INFO_LEAF = 1;
  localparam int COV_RATE0 = 2;
  localparam int COV_RATE1 = 3;
  localparam int COV_REP = 4;
  localparam int COV_SPC = 5;
  localparam int COV_NODE_TIE = 6;
  localparam int COV_CRC_ABORT = 7;
  localparam int COV_LINE_ABORT = 8;
  localparam int COV_MARGIN = 9;
  localparam int COV_FOUND = 10;
  localparam int COV_RANK_TIE = 11;
  localparam int COV_EVENTS = 12;

  int unsigned ref_cover[2][COV_EVENTS];

  function automatic void ref_cover_clear();
    for (int s = 0; s < 2; s++) for (int v = 0; v < COV_EVENTS; v++) ref_cover[s][v] = 0;
  endfunction

  function automatic string ref_cover_text(bit list8);
    return $sformatf(
        "list %0d: frozen leaves %0d, information leaves %0d, rate-0 %0d, rate-1 %0d, repetition %0d, SPC %0d, tied node forks %0d, tied node ranks %0d, crc aborts %0d, line aborts %0d, margin rejects %0d, found %0d",
        list8 ? LIST : 2,
        ref_cover[list8][COV_FROZEN_LEAF],
        ref_cover[list8][COV_INFO_LEAF],
        ref_cover[list8][COV_RATE0],
        ref_cover[list8][COV_RATE1],
        ref_cover[list8][COV_REP],
        ref_cover[list8][COV_SPC],
        ref_cover[list8][COV_NODE_TIE],
        ref_cover[list8][COV_RANK_TIE],
        ref_cover[list8][COV_CRC_ABORT],
        ref_cover[list8][COV_LINE_ABORT],
        ref_cover[list8][COV_MARGIN],
        ref_cover[list8][COV_FOUND]
    );
  endfunction

  // state of one lane; alpha and beta hold stage s at [2^s, 2^(s+1)), beta the left-child
  // decisions, node the decisions of the node being decoded
  typedef struct {
    logic signed [7:0] alpha[NMAX];
    bit beta[NMAX];
    bit node[NMAX];
    logic [A_MAX-1:0] payload;
    logic [CRC_W-1:0] syndrome;
    logic [RNTI_MAX-1:0] mask;
    logic [15:0] pm;
    bit held;
  } ref_lane_t;

  // f and g from the parent stages down to stage s for the node that starts at this leaf
  function automatic void ref_descend(inout ref_lane_t lane, input logic signed [7:0] d[NMAX],
                                      input int n_log, input int leaf, input int s);
    int top;
    top = n_log;
    if (leaf > 0) begin
      top = 1;
      while (((leaf >> (top - 1)) & 1) == 0) top++;
    end
    for (int stage = top - 1; stage >= s; stage--) begin
      int half = 1 << stage;
      for (int i = 0; i < half; i++) begin
        logic signed [7:0] upper;
        logic signed [7:0] lower;
        if (stage + 1 == n_log) begin
          upper = d[i];
          lower = d[i+half];
        end else begin
          upper = lane.alpha[2*half+i];
          lower = lane.alpha[2*half+i+half];
        end
        if (stage == top - 1 && leaf > 0)
          lane.alpha[half+i] = ref_g(upper, lower, lane.beta[half+i]);
        else lane.alpha[half+i] = ref_f(upper, lower);
      end
    end
  endfunction

  // node decisions into the partial sums of the stages above it
  function automatic void ref_partial_sums(inout ref_lane_t lane, input int n_log, input int first,
                                           input int s);
    bit cur[NMAX];
    int stage;
    int index;
    for (int i = 0; i < NMAX; i++) cur[i] = (i < (1 << s)) ? lane.node[i] : 1'b0;
    stage = s;
    index = first >> s;
    while (stage < n_log) begin
      int half = 1 << stage;
      if (index % 2 == 0) begin
        for (int i = 0; i < half; i++) lane.beta[half+i] = cur[i];
        break;
      end
      for (int i = 0; i < half; i++) begin
        cur[half+i] = cur[i];
        cur[i] = lane.beta[half+i] ^ cur[i];
      end
      stage++;
      index = index / 2;
    end
  endfunction

  function automatic int ref_magnitude(logic signed [7:0] llr);
    return (llr < 0) ? -int'(llr) : int'(llr);
  endfunction

  // node positions by (|alpha|, index), least reliable first
  function automatic void ref_rank(ref_lane_t lane, input int s, output int q[NODE_BITS_MAX]);
    int width = 1 << s;
    for (int i = 0; i < NODE_BITS_MAX; i++) q[i] = i;
    for (int i = 1; i < width; i++) begin
      int pos = q[i];
      int at = i;
      while (at > 0 && ref_magnitude(
          lane.alpha[width+q[at-1]]
      ) > ref_magnitude(
          lane.alpha[width+pos]
      )) begin
        q[at] = q[at-1];
        at--;
      end
      q[at] = pos;
    end
  endfunction

  // one fork over the list, the child of rank r taking lane r with its parent's state
  function automatic void ref_fork(bit list8, inout ref_lane_t lanes[LIST],
                                   input logic [15:0] pen0[8], input logic [15:0] pen1[8],
                                   output bit u[8], output bit tie);
    logic [15:0] pm[8];
    bit held[8];
    int parent[8];
    logic [15:0] new_pm[8];
    bit new_held[8];
    ref_lane_t old[LIST];
    logic [15:0] first_metric;
    bit seen;

    tie = 1'b1;
    seen = 1'b0;
    first_metric = '0;
    for (int lane = 0; lane < LIST; lane++) begin
      pm[lane]   = lanes[lane].pm;
      held[lane] = lanes[lane].held;
      if (!held[lane]) continue;
      for (int child = 0; child < 2; child++) begin
        logic [15:0] metric;
        metric = ref_pm_add(pm[lane], (child == 1) ? pen1[lane] : pen0[lane]);
        if (seen && metric != first_metric) tie = 1'b0;
        first_metric = metric;
        seen = 1'b1;
      end
    end
    ref_select(list8, pm, held, pen0, pen1, parent, u, new_pm, new_held);
    old = lanes;
    for (int lane = 0; lane < LIST; lane++) begin
      if (new_held[lane]) lanes[lane] = old[parent[lane]];
      lanes[lane].pm   = new_pm[lane];
      lanes[lane].held = new_held[lane];
    end
  endfunction

  // one decided information bit k of the pass through the crc, j = Pi(k)
  function automatic void ref_crc_step(inout ref_lane_t lane, input int j, input bit u, input int a,
                                       input logic [15:0] rnti[4], input logic [CRC_W-1:0] row);
    if (j < a) begin
      lane.payload[j] = u;
      if (u) lane.syndrome ^= row;
    end else if (j < a + 8) begin
      if (u != lane.syndrome[CRC_W-1-(j-a)]) lane.mask = '0;
    end else begin
      for (int r = 0; r < RNTI_MAX; r++) begin
        if (u != (lane.syndrome[CRC_W-1-(j-a)] ^ rnti[r][RNTI_W-1-(j-a-8)])) lane.mask[r] = 1'b0;
      end
    end
  endfunction

  // Trace of every check point to this file when nonzero, for the line study of dv/bler. It
  // changes no result. Lines: 0 list8 N K mu_recovered sum mu; 1 leaves info M pm0 frozen abs min
  // crc width; 2 found crc_abort line_abort in_line depth metric.
  int ref_trace_fd = 0;

  // smallest metric and lane-0 metric at the latest check of each list size, for the line tests
  logic [15:0] ref_check_least[2];
  logic [15:0] ref_check_lane0[2];

  function automatic void ref_trace_end(int trace_fd, pass_result_t result);
    if (trace_fd == 0) return;
    $fwrite(trace_fd, "2 %0d %0d %0d %0d %0d %0d 0 0 0\n", result.found, result.crc_abort,
            result.line_abort, result.in_line, result.depth, result.metric);
  endfunction

  function automatic pass_result_t ref_pass_core(code_t code, logic signed [7:0] d[NMAX], bit list8,
                                                 int rnti_count, logic [15:0] rnti[4], line_t line,
                                                 int mu, bit nodes, int trace_fd,
                                                 output int unsigned events[COV_EVENTS],
                                                 output logic [15:0] check_least,
                                                 output logic [15:0] check_lane0);
    // one copy for all callers, since Verilator inlines a function at every call by default
    /*verilator no_inline_task*/
    pass_result_t result;
    int size = 1 << code.n_log;
    int n_log = int'(code.n_log);
    int a = int'(code.a);
    int k_total = int'(code.k);
    int list_max = list8 ? LIST : 2;
    bit frozen[NMAX];
    int role[K_MAX];
    node_class_e cls[2*NMAX];
    logic [CRC_W-1:0] rows[A_MAX];
    logic [RNTI_MAX-1:0] all_rntis;
    ref_lane_t lanes[LIST];
    int info;
    int leaf;
    bit line_open;
    longint line_start;
    longint rerun_start;
    longint rise;
    int slope;

    result = '0;
    check_least = '0;
    check_lane0 = '0;
    for (int v = 0; v < COV_EVENTS; v++) events[v] = 0;
    ref_tables(code, frozen, role, cls);
    for (int m = 0; m < A_MAX; m++) rows[m] = (m < a) ? ref_crc_row(m) : '0;
    all_rntis = '0;
    for (int r = 0; r < RNTI_MAX; r++) if (r < rnti_count) all_rntis[r] = 1'b1;

    for (int lane = 0; lane < LIST; lane++) begin
      lanes[lane].held = (lane == 0);
      lanes[lane].pm = '0;
      lanes[lane].payload = '0;
      lanes[lane].syndrome = ref_crc_init(a);
      lanes[lane].mask = all_rntis;
      for (int i = 0; i < NMAX; i++) begin
        lanes[lane].alpha[i] = '0;
        lanes[lane].beta[i]  = 1'b0;
        lanes[lane].node[i]  = 1'b0;
      end
    end

    if (trace_fd != 0) begin
      int magnitude_sum = 0;
      for (int i = 0; i < size; i++) magnitude_sum += ref_magnitude(d[i]);
      $fwrite(trace_fd, "0 %0d %0d %0d %0d %0d %0d 0 0 0\n", list8, size, k_total,
              magnitude_sum >> n_log, magnitude_sum, mu);
    end

    // line and rerun line from their offsets at mu, raised together by S F at every check
    line_open = ref_line_open(line);
    line_start = longint'(ref_line_offset(line)) * longint'(mu);
    rerun_start = longint'(ref_line_rerun(line)) * longint'(mu);
    slope = ref_line_slope(line);
    rise = 0;

    info = 0;
    leaf = 0;
    while (leaf < size) begin
      int s;
      int width;
      int bits;
      node_class_e kind;
      logic [15:0] pen0[8];
      logic [15:0] pen1[8];
      bit u[8];
      bit tie;
      bit crc_abort;
      logic [15:0] best_pm;
      int frozen_count;
      int feature;
      int trace_min;

      // first qualifying node on the way down that starts at this leaf
      s = 0;
      kind = frozen[leaf] ? NODE_RATE0 : NODE_REP;
      if (nodes) begin
        int top;
        top = 0;
        while (top < n_log - 1 && ((leaf >> top) & 1) == 0) top++;
        for (int stage = top; stage >= 1; stage--) begin
          node_class_e c = cls[(1<<(n_log-stage))+(leaf>>stage)];
          if (c != NODE_GENERAL) begin
            s = stage;
            kind = c;
            break;
          end
        end
      end
      width = 1 << s;
      bits  = 0;
      for (int lane = 0; lane < LIST; lane++) begin
        if (lanes[lane].held) ref_descend(lanes[lane], d, n_log, leaf, s);
      end

      // frozen leaves of this leaf or node and the lane-0 magnitudes they see
      frozen_count = 0;
      feature = 0;
      trace_min = 0;
      begin
        int negative = 0;
        int positive = 0;
        for (int i = 0; i < width; i++) begin
          if (lanes[0].alpha[width+i] < 0) negative += ref_magnitude(lanes[0].alpha[width+i]);
          else positive += ref_magnitude(lanes[0].alpha[width+i]);
        end
        case (kind)
          NODE_RATE0: begin
            frozen_count = width;
            feature = negative + positive;
            trace_min = negative + positive;
          end
          NODE_REP: begin
            frozen_count = width - 1;
            if (width > 1) begin
              feature = negative + positive;
              trace_min = (negative < positive) ? negative : positive;
            end
          end
          NODE_SPC: begin
            int q[NODE_BITS_MAX];
            ref_rank(lanes[0], s, q);
            frozen_count = 1;
            feature = ref_magnitude(lanes[0].alpha[width+q[0]]);
            trace_min = feature;
          end
          default: ;
        endcase
      end

      case (kind)
        NODE_RATE0: begin
          events[(s==0)?COV_FROZEN_LEAF : COV_RATE0]++;
          for (int lane = 0; lane < LIST; lane++) begin
            logic [15:0] sum;
            if (!lanes[lane].held) continue;
            sum = '0;
            for (int i = 0; i < width; i++) begin
              if (lanes[lane].alpha[width+i] < 0)
                sum += 16'(ref_magnitude(lanes[lane].alpha[width+i]));
              lanes[lane].node[i] = 1'b0;
            end
            lanes[lane].pm = ref_pm_add(lanes[lane].pm, sum);
          end
        end

        NODE_REP: begin
          events[(s==0)?COV_INFO_LEAF : COV_REP]++;
          for (int lane = 0; lane < LIST; lane++) begin
            pen0[lane] = '0;
            pen1[lane] = '0;
            if (!lanes[lane].held) continue;
            for (int i = 0; i < width; i++) begin
              if (lanes[lane].alpha[width+i] < 0)
                pen0[lane] += 16'(ref_magnitude(lanes[lane].alpha[width+i]));
              else pen1[lane] += 16'(ref_magnitude(lanes[lane].alpha[width+i]));
            end
          end
          ref_fork(list8, lanes, pen0, pen1, u, tie);
          for (int lane = 0; lane < LIST; lane++) begin
            if (!lanes[lane].held) continue;
            for (int i = 0; i < width; i++) lanes[lane].node[i] = u[lane];
          end
          bits = 1;
        end

        NODE_RATE1, NODE_SPC: begin
          int forks;
          int first_fork;
          bit spc;
          spc = (kind == NODE_SPC);
          events[spc?COV_SPC : COV_RATE1]++;

          // hard decisions, then the parity correction of an SPC node
          for (int lane = 0; lane < LIST; lane++) begin
            int q[NODE_BITS_MAX];
            bit parity;
            bit rank_tie;
            if (!lanes[lane].held) continue;
            rank_tie = 1'b0;
            for (int i = 0; i < width; i++) begin
              for (int m = 0; m < i; m++) begin
                if (ref_magnitude(
                        lanes[lane].alpha[width+i]
                    ) == ref_magnitude(
                        lanes[lane].alpha[width+m]
                    ))
                  rank_tie = 1'b1;
              end
            end
            if (rank_tie) events[COV_RANK_TIE]++;
            parity = 1'b0;
            for (int i = 0; i < width; i++) begin
              lanes[lane].node[i] = (lanes[lane].alpha[width+i] < 0);
              parity ^= lanes[lane].node[i];
            end
            if (spc && parity) begin
              ref_rank(lanes[lane], s, q);
              lanes[lane].node[q[0]] = ~lanes[lane].node[q[0]];
              lanes[lane].pm =
                  ref_pm_add(lanes[lane].pm, 16'(ref_magnitude(lanes[lane].alpha[width+q[0]])));
            end
          end

          if (spc) begin
            forks = ((list_max < width) ? list_max : width) - 1;
            first_fork = 1;
          end else begin
            forks = (list_max - 1 < width) ? list_max - 1 : width;
            first_fork = 0;
          end

          for (int t = first_fork; t < first_fork + forks; t++) begin
            for (int lane = 0; lane < LIST; lane++) begin
              int q[NODE_BITS_MAX];
              int flip;
              pen0[lane] = '0;
              pen1[lane] = '0;
              if (!lanes[lane].held) continue;
              ref_rank(lanes[lane], s, q);
              flip = ref_magnitude(lanes[lane].alpha[width+q[t]]);
              if (spc) begin
                int least = ref_magnitude(lanes[lane].alpha[width+q[0]]);
                bit moved = lanes[lane].node[q[0]] != (lanes[lane].alpha[width+q[0]] < 0);
                flip = moved ? flip - least : flip + least;
              end
              pen1[lane] = 16'(flip);
            end
            ref_fork(list8, lanes, pen0, pen1, u, tie);
            if (tie) events[COV_NODE_TIE]++;
            for (int lane = 0; lane < LIST; lane++) begin
              int q[NODE_BITS_MAX];
              if (!lanes[lane].held || !u[lane]) continue;
              ref_rank(lanes[lane], s, q);
              lanes[lane].node[q[t]] = ~lanes[lane].node[q[t]];
              if (spc) lanes[lane].node[q[0]] = ~lanes[lane].node[q[0]];
            end
          end
          bits = spc ? width - 1 : width;
        end

        default: ;
      endcase

      // information bits u = beta G of the node, in leaf order through the crc
      crc_abort = 1'b0;
      if (bits > 0) begin
        bit passing;
        passing = 1'b0;
        for (int lane = 0; lane < LIST; lane++) begin
          bit v [NMAX];
          int k;
          if (!lanes[lane].held) continue;
          for (int i = 0; i < NMAX; i++) v[i] = (i < width) ? lanes[lane].node[i] : 1'b0;
          for (int h = 1; h < width; h = h * 2) begin
            for (int i = 0; i < width; i++) if ((i & h) == 0) v[i] ^= v[i+h];
          end
          k = info;
          for (int i = 0; i < width; i++) begin
            int j;
            if (frozen[leaf+i]) continue;
            j = role[k];
            ref_crc_step(lanes[lane], j, v[i], a, rnti, (j < a) ? rows[a-1-j] : '0);
            k++;
          end
          if (lanes[lane].mask != '0) passing = 1'b1;
        end
        info += bits;
        crc_abort = !passing;
      end
      leaf += width;

      best_pm = PM_SAT;
      for (int lane = 0; lane < LIST; lane++) begin
        if (lanes[lane].held && lanes[lane].pm < best_pm) best_pm = lanes[lane].pm;
      end
      // in_line carries the rerun test, which an open word always passes
      rise += longint'(slope) * longint'(feature);
      result.in_line = line_open || 256 * longint'(best_pm) <= rerun_start + rise;
      check_least = best_pm;
      check_lane0 = lanes[0].pm;
      if (trace_fd != 0)
        $fwrite(trace_fd, "1 %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", leaf, info, best_pm,
                lanes[0].pm, frozen_count, feature, trace_min, crc_abort, width);

      // crc abort ahead of the line
      if (crc_abort) begin
        events[COV_CRC_ABORT]++;
        result.crc_abort = 1'b1;
        result.metric = lanes[0].pm;
        result.depth = K_W'(info);
        ref_trace_end(trace_fd, result);
        return result;
      end
      if (!line_open && 256 * longint'(best_pm) > line_start + rise) begin
        events[COV_LINE_ABORT]++;
        result.line_abort = 1'b1;
        result.metric = best_pm;
        result.depth = K_W'(info);
        ref_trace_end(trace_fd, result);
        return result;
      end

      for (int lane = 0; lane < LIST; lane++) begin
        if (lanes[lane].held) ref_partial_sums(lanes[lane], n_log, leaf - width, s);
      end
    end

    // best passing lane by (metric, lane), reported only within the margin of the list's best
    begin
      int best = -1;
      logic [15:0] least;
      least = PM_SAT;
      for (int lane = 0; lane < LIST; lane++) begin
        if (!lanes[lane].held) continue;
        if (lanes[lane].pm < least) least = lanes[lane].pm;
        if (lanes[lane].mask != '0 && (best < 0 || lanes[lane].pm < lanes[best].pm)) best = lane;
      end
      result.depth = K_W'(k_total);
      if (best < 0) begin
        ref_trace_end(trace_fd, result);
        return result;
      end
      result.metric = lanes[best].pm;
      if (int'(lanes[best].pm) - int'(least) <= DETECT_MARGIN) begin
        events[COV_FOUND]++;
        result.found   = 1'b1;
        result.payload = lanes[best].payload;
        for (int r = RNTI_MAX - 1; r >= 0; r--) if (lanes[best].mask[r]) result.rnti_idx = 2'(r);
      end else begin
        events[COV_MARGIN]++;
      end
    end
    ref_trace_end(trace_fd, result);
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

  // mu may be left out only with an open line, which never reads it
  function automatic pass_result_t ref_decode_pass(
      code_t code, logic signed [7:0] d[NMAX], bit list8, int rnti_count, logic [15:0] rnti[4],
      input line_t line = ht_pkg::LINE_DEFAULT, input bit nodes = 1'b1, input int mu = -1);
    pass_result_t result;
    int unsigned  events [COV_EVENTS];
    if (mu < 0 && !ref_line_open(line)) $fatal(1, "ref_decode_pass: line %h without mu", line);
    result = ref_pass_core(code, d, list8, rnti_count, rnti, line, (mu < 0) ? 0 : mu, nodes,
                           ref_trace_fd, events, ref_check_least[list8], ref_check_lane0[list8]);
    for (int v = 0; v < COV_EVENTS; v++) ref_cover[list8][v] += events[v];
    return result;
  endfunction

  // line of a pass, the package default for a word that the job left unwritten
  function automatic line_t ref_job_line(ref_job_t job, bit list8, cand_word_t cand);
    int g = int'(level_index(cand.level));
    return job.line_written[list8][g] ? job.line[list8][g] : LINE_DEFAULTS[list8][g];
  endfunction

  function automatic void ref_pass_stats(inout job_stats_t stats, input pass_result_t pass);
    stats.passes++;
    if (pass.crc_abort || pass.line_abort) begin
      stats.aborts++;
      stats.depth += 32'(pass.depth);
    end
  endfunction

  // With the adaptive list a candidate is decoded at list size 2 first and again at list size 8
  // when that pass did not find it, did not cross its line, and passed the rerun test.
  function automatic void ref_decode_job(ref_job_t job, logic [5:0] llr[$], bit cce_error[256],
                                         ref record_t rec[$], input bit adaptive_en);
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
          int mu;
          e_llr.delete();
          for (int i = first * CCE_LLRS; i < (first + level) * CCE_LLRS; i++) begin
            e_llr.push_back((i < llr.size()) ? llr[i] : 6'd0);
          end
          ref_recover(code, e_llr, d);
          mu = ref_channel_mu(level, e_llr);

          if (adaptive_en) begin
            pass = ref_decode_pass(code, d, 1'b0, job.rnti_count, job.rnti,
                                   ref_job_line(job, 1'b0, cand), 1'b1, mu);
            ref_pass_stats(stats, pass);
            if (!pass.found && !pass.line_abort && pass.in_line) begin
              pass = ref_decode_pass(code, d, 1'b1, job.rnti_count, job.rnti,
                                     ref_job_line(job, 1'b1, cand), 1'b1, mu);
              ref_pass_stats(stats, pass);
              stats.reruns++;
              r.reran = 1'b1;
            end
          end else begin
            pass = ref_decode_pass(code, d, 1'b1, job.rnti_count, job.rnti,
                                   ref_job_line(job, 1'b1, cand), 1'b1, mu);
            ref_pass_stats(stats, pass);
          end

          r.metric  = pass.metric;
          r.aborted = pass.crc_abort | pass.line_abort;
          if (pass.found) begin
            r.status   = ST_FOUND;
            r.rnti_idx = pass.rnti_idx;
            r.payload  = pass.payload;
          end else begin
            r.status = ST_NOT_FOUND;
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
