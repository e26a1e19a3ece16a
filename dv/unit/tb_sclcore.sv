module tb_sclcore;

  import ht_pkg::*;
  import ht_ref_pkg::*;

  localparam int PASS_TIMEOUT = 20000;
  localparam int SEED = 11;
  localparam int RANDOM_PASSES = 60;
  localparam int CYCLES_MAX = 3000;
  localparam int LINE_PASSES = 160;
  localparam int MU_MAX = 52;
  // the reset lands inside the pass, which is shorter at the small size
  localparam int RESET_CYCLES = (NMAX < 512) ? 300 : 700;

  // llr patterns of a pass
  typedef enum int {
    LLR_CLEAN,
    LLR_NOISY,
    LLR_RANDOM,
    LLR_EQUAL_RANDOM,
    LLR_EQUAL_CODEWORD,
    LLR_ZERO,
    LLR_WEAK,
    LLR_OTHER_RNTI
  } llr_kind_e;

  logic clk;
  logic rst_n;

  // pass port
  logic pass_valid;
  logic pass_ready;
  pass_cfg_t pass_cfg;
  logic result_valid;
  logic result_ready;
  pass_result_t result;

  // channel bank and tables
  logic ch_rd_en;
  logic ch_rd_bank;
  logic [1:0][BANK_ROW_W-1:0] ch_rd_row;
  logic [1:0][BANK_ROW_LLRS-1:0][LLR_W-1:0] ch_rd_data;
  logic tab_bank;
  logic [FRZ_ROW_W-1:0] frz_row;
  logic [FRZ_ROW_BITS-1:0] frz_bits;
  logic [ROLE_W-1:0] role_idx;
  logic [15:0][ROLE_W-1:0] roles;
  logic [NODE_W-1:0] node_idx;
  node_class_e node_class;
  logic [CRC_W-1:0] tab_crc_init;

  // sorter and crc
  logic sort_start;
  logic sort_list8;
  logic upd_valid;
  logic upd_fork;
  logic [LIST-1:0][PM_W-1:0] upd_pen0;
  logic [LIST-1:0][PM_W-1:0] upd_pen1;
  logic [LIST-1:0] upd_hard;
  logic [ROLE_W-1:0] upd_role;
  logic upd_info;
  logic sel_info;
  logic sel_valid;
  logic sel_fork;
  logic [LIST-1:0][LIST_W-1:0] sel_parent;
  logic [LIST-1:0] sel_bit;
  logic [LIST-1:0] sel_live;
  logic [ROLE_W-1:0] sel_role;
  logic [LIST-1:0][PM_W-1:0] pm;
  logic crc_start;
  logic [A_W-1:0] crc_a;
  logic [2:0] crc_rnti_count;
  logic [RNTI_MAX-1:0][RNTI_W-1:0] crc_rnti;
  logic [CRC_W-1:0] crc_init;
  logic bits_valid;
  logic [4:0] bits_count;
  logic [15:0][ROLE_W-1:0] bits_roles;
  logic [LIST-1:0][15:0] bits;
  logic dec_end;
  logic crc_upd_valid;
  logic [LIST-1:0][LIST_W-1:0] crc_upd_parent;
  logic [LIST-1:0] crc_upd_bit;
  logic [LIST-1:0] live;
  logic crc_abort;
  logic [K_W-1:0] crc_depth;
  logic final_valid;
  logic final_found;
  logic [LIST_W-1:0] final_lane;
  logic [1:0] final_rnti_idx;
  logic [PM_W-1:0] final_metric;

  // clock enables
  logic [LIST-1:0] lane_gate_en;
  logic [3:0] pe_gate_en;

  // models
  logic signed [LLR_W-1:0] bank_llr[2][NMAX];
  bit tab_frozen[2][NMAX];
  node_class_e tab_class[2][2*NMAX];
  // the bit-by-bit walk is kept in use: with nodes off every node reads as general
  bit nodes_on;
  int tab_role[2][K_MAX];
  int tab_a[2];

  int errors;
  int passes;
  int found_count;
  int abort_count;
  int parity_aborts;
  int rnti_aborts;
  int line_aborts;
  int line_full_depth;
  int stop_fork_wait;
  int stop_in_final;
  int stop_end_wait;
  int stop_node;
  int skipped_codes;
  int rep_chunked;
  int skipped_draws;
  pass_result_t last_expect;

  // node classes met in a pass, and outcomes seen with each class at each list size
  localparam int CLASSES = 5;
  logic [CLASSES-1:0] pass_classes;
  logic [CLASSES-1:0] abort_classes;
  bit cov_equal[2][CLASSES];
  bit cov_found[2][CLASSES];
  bit cov_crc[2][CLASSES];
  bit cov_line[2][CLASSES];
  int node_aborts[2][CLASSES];
  longint cycle;
  int max_cycles[2][NMAX_LOG+1];
  bit verbose;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always_ff @(posedge clk) cycle <= cycle + 1;

  ht_sclcore u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_pass_valid    (pass_valid),
      .o_pass_ready    (pass_ready),
      .i_pass_cfg      (pass_cfg),
      .o_result_valid  (result_valid),
      .i_result_ready  (result_ready),
      .o_result        (result),
      .o_ch_rd_en      (ch_rd_en),
      .o_ch_rd_bank    (ch_rd_bank),
      .o_ch_rd_row     (ch_rd_row),
      .i_ch_rd_data    (ch_rd_data),
      .o_tab_bank      (tab_bank),
      .o_frz_row       (frz_row),
      .i_frz_bits      (frz_bits),
      .o_role_idx      (role_idx),
      .i_roles         (roles),
      .o_node_idx      (node_idx),
      .i_node_class    (node_class),
      .i_crc_init      (tab_crc_init),
      .o_sort_start    (sort_start),
      .o_sort_list8    (sort_list8),
      .o_upd_valid     (upd_valid),
      .o_upd_fork      (upd_fork),
      .o_upd_pen0      (upd_pen0),
      .o_upd_pen1      (upd_pen1),
      .o_upd_hard      (upd_hard),
      .o_upd_role      (upd_role),
      .o_upd_info      (upd_info),
      .i_pm            (pm),
      .o_crc_start     (crc_start),
      .o_crc_a         (crc_a),
      .o_crc_rnti_count(crc_rnti_count),
      .o_crc_rnti      (crc_rnti),
      .o_crc_init      (crc_init),
      .o_bits_valid    (bits_valid),
      .o_bits_count    (bits_count),
      .o_bits_roles    (bits_roles),
      .o_bits          (bits),
      .o_end           (dec_end),
      .i_upd_valid     (crc_upd_valid),
      .i_upd_parent    (crc_upd_parent),
      .i_upd_bit       (crc_upd_bit),
      .i_live          (live),
      .i_abort         (crc_abort),
      .i_depth         (crc_depth),
      .i_final_valid   (final_valid),
      .i_final_found   (final_found),
      .i_final_lane    (final_lane),
      .i_final_rnti_idx(final_rnti_idx),
      .i_final_metric  (final_metric),
      .i_lane_gate_en  (lane_gate_en),
      .i_pe_gate_en    (pe_gate_en)
  );

  ht_pmsort u_pmsort (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_start     (sort_start),
      .i_list8     (sort_list8),
      .i_upd_valid (upd_valid),
      .i_upd_fork  (upd_fork),
      .i_upd_pen0  (upd_pen0),
      .i_upd_pen1  (upd_pen1),
      .i_upd_hard  (upd_hard),
      .i_upd_role  (upd_role),
      .i_upd_info  (upd_info),
      .i_live      (live),
      .o_sel_valid (sel_valid),
      .o_sel_fork  (sel_fork),
      .o_sel_parent(sel_parent),
      .o_sel_bit   (sel_bit),
      .o_sel_live  (sel_live),
      .o_sel_role  (sel_role),
      .o_sel_info  (sel_info),
      .o_pm        (pm)
  );

  ht_crcsel u_crcsel (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_start         (crc_start),
      .i_a             (crc_a),
      .i_rnti_count    (crc_rnti_count),
      .i_rnti          (crc_rnti),
      .i_crc_init      (crc_init),
      .i_sel_valid     (sel_valid),
      .i_sel_fork      (sel_fork),
      .i_sel_parent    (sel_parent),
      .i_sel_bit       (sel_bit),
      .i_sel_live      (sel_live),
      .i_sel_role      (sel_role),
      .i_sel_info      (sel_info),
      .i_pm            (pm),
      .i_bits_valid    (bits_valid),
      .i_bits_count    (bits_count),
      .i_bits_roles    (bits_roles),
      .i_bits          (bits),
      .i_end           (dec_end),
      .o_upd_valid     (crc_upd_valid),
      .o_upd_parent    (crc_upd_parent),
      .o_upd_bit       (crc_upd_bit),
      .o_live          (live),
      .o_abort         (crc_abort),
      .o_depth         (crc_depth),
      .o_final_valid   (final_valid),
      .o_final_found   (final_found),
      .o_final_lane    (final_lane),
      .o_final_rnti_idx(final_rnti_idx),
      .o_final_metric  (final_metric)
  );

  // channel bank, registered read of two rows
  always_ff @(posedge clk) begin
    if (ch_rd_en) begin
      for (int r = 0; r < 2; r++) begin
        for (int i = 0; i < BANK_ROW_LLRS; i++) begin
          ch_rd_data[r][i] <= bank_llr[ch_rd_bank][BANK_ROW_LLRS*int'(ch_rd_row[r])+i];
        end
      end
    end
  end

  // code tables, registered reads, entries at or above K read as noise
  always_ff @(posedge clk) begin
    for (int i = 0; i < FRZ_ROW_BITS; i++) begin
      frz_bits[i] <= tab_frozen[tab_bank][FRZ_ROW_BITS*int'(frz_row)+i];
    end
    for (int i = 0; i < 16; i++) begin
      int idx;
      idx = int'(role_idx) + i;
      roles[i] <= (idx < K_MAX) ? ROLE_W'(tab_role[tab_bank][idx]) : ROLE_W'($urandom);
    end
    node_class <= nodes_on ? tab_class[tab_bank][node_idx] : NODE_GENERAL;
  end

  assign tab_crc_init = ref_crc_init(tab_a[tab_bank]);

  // clock enables as the search unit drives them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_gate_en <= '0;
      pe_gate_en   <= '0;
    end else if (pass_valid && pass_ready) begin
      lane_gate_en <= pass_cfg.list8 ? '1 : LIST'(3);
      pe_gate_en   <= '1;
    end else if (result_valid && result_ready) begin
      lane_gate_en <= '0;
      pe_gate_en   <= '0;
    end
  end

  // encoder for test codewords, x in natural order as the bank holds it
  function automatic void encode(code_t code, logic [A_MAX-1:0] payload, logic [15:0] rnti,
                                 output bit x[NMAX]);
    bit frozen[NMAX];
    int role[K_MAX];
    node_class_e cls[2*NMAX];
    bit c[K_MAX];
    bit u[NMAX];
    logic [CRC_W-1:0] syn;
    int a;
    int k;
    int size;
    int info;
    a = int'(code.a);
    k = int'(code.k);
    size = 1 << code.n_log;
    ref_tables(code, frozen, role, cls);
    syn = ref_crc_init(a);
    for (int j = 0; j < a; j++) begin
      c[j] = payload[j];
      if (payload[j]) syn ^= ref_crc_row(a - 1 - j);
    end
    for (int j = 0; j < CRC_W; j++) begin
      c[a+j] = syn[CRC_W-1-j];
      if (j >= 8) c[a+j] ^= rnti[RNTI_W-1-(j-8)];
    end
    info = 0;
    for (int i = 0; i < NMAX; i++) begin
      u[i] = 1'b0;
      if (i < size && !frozen[i]) begin
        u[i] = c[role[info]];
        info++;
      end
    end
    for (int half = 1; half < size; half *= 2) begin
      for (int i = 0; i < size; i++) begin
        if ((i & half) == 0) u[i] ^= u[i+half];
      end
    end
    x = u;
  endfunction

  function automatic int clamp(int v);
    if (v > LLR_MAX) return LLR_MAX;
    if (v < -LLR_MAX) return -LLR_MAX;
    return v;
  endfunction

  function automatic int noise(int spread);
    int sum;
    sum = 0;
    for (int t = 0; t < 4; t++) sum += int'($urandom_range(0, 2 * spread)) - spread;
    return sum / 2;
  endfunction

  task automatic make_llrs(code_t code, llr_kind_e kind, logic [A_MAX-1:0] payload,
                           logic [15:0] rnti, output logic signed [7:0] d[NMAX]);
    bit x[NMAX];
    int size;
    int value;
    size = 1 << code.n_log;
    encode(code, payload, rnti, x);
    for (int i = 0; i < NMAX; i++) begin
      int sign;
      sign = x[i] ? -1 : 1;
      unique case (kind)
        LLR_CLEAN: value = sign * LLR_MAX;
        LLR_NOISY: value = clamp(sign * 24 + noise(20));
        LLR_RANDOM: value = int'($urandom_range(0, 2 * LLR_MAX)) - LLR_MAX;
        LLR_EQUAL_RANDOM: value = ($urandom_range(0, 1) != 0) ? 9 : -9;
        LLR_EQUAL_CODEWORD: value = sign * 3;
        LLR_ZERO: value = 0;
        LLR_WEAK: value = clamp(sign * 6 + noise(8));
        default: value = sign * 40;
      endcase
      d[i] = (i < size) ? 8'(value) : 8'($urandom);
    end
  endtask

  // bank b gets the candidate, the other bank noise
  task automatic load_bank(code_t code, logic signed [7:0] d[NMAX], bit bank);
    bit frozen[NMAX];
    int role[K_MAX];
    node_class_e cls[2*NMAX];
    ref_tables(code, frozen, role, cls);
    for (int i = 0; i < NMAX; i++) begin
      bank_llr[bank][i] = d[i];
      tab_frozen[bank][i] = frozen[i];
      bank_llr[!bank][i] = 8'($urandom);
      tab_frozen[!bank][i] = 1'($urandom);
    end
    for (int v = 0; v < 2 * NMAX; v++) begin
      tab_class[bank][v]  = cls[v];
      tab_class[!bank][v] = node_class_e'($urandom_range(0, 4));
    end
    for (int i = 0; i < K_MAX; i++) begin
      tab_role[bank][i]  = (i < int'(code.k)) ? role[i] : int'($urandom_range(0, 127));
      tab_role[!bank][i] = int'($urandom_range(0, 127));
    end
    tab_a[bank]  = int'(code.a);
    tab_a[!bank] = int'($urandom_range(12, 96));
  endtask

  always_ff @(posedge clk) begin
    if (pass_valid && pass_ready) begin
      pass_classes  <= '0;
      abort_classes <= '0;
    end else begin
      if (u_dut.u_seq.take) pass_classes[u_dut.u_seq.i_node_class] <= 1'b1;
      if (u_dut.abort_go && u_dut.node_busy_r) abort_classes[u_dut.node_class] <= 1'b1;
    end
  end

  // repetition nodes summed in more than one chunk, which happens only at a small PE
  always_ff @(posedge clk) begin
    if (rst_n && u_dut.sum_valid && u_dut.sum_end && !u_dut.sum_first
        && u_dut.node_class == NODE_REP)
      rep_chunked++;
  end

  // line stops that race a fork in flight, the end of the tree or the final selection
  always_ff @(posedge clk) begin
    if (rst_n && u_dut.line_go) begin
      if (u_dut.fork_wait_r || (u_dut.upd_valid_r && u_dut.upd_fork_r)) stop_fork_wait++;
      if (u_dut.state_r == u_dut.S_FINAL) stop_in_final++;
      if (u_dut.end_cnt_r != '0) stop_end_wait++;
      if (u_dut.node_busy_r) stop_node++;
    end
  end

  // channel magnitude of a pass: the mean magnitude of the bank, within the range of mu
  function automatic logic [MU_W-1:0] bank_mu(code_t code, logic signed [7:0] d[NMAX]);
    int sum;
    sum = 0;
    for (int i = 0; i < (1 << code.n_log); i++) sum += (d[i] < 0) ? -int'(d[i]) : int'(d[i]);
    sum = sum >> code.n_log;
    return MU_W'((sum > MU_MAX) ? MU_MAX : sum);
  endfunction

  function automatic pass_result_t expect_pass(code_t code, logic signed [7:0] d[NMAX],
                                               logic [MU_W-1:0] mu, bit list8, int rnti_count,
                                               logic [15:0] rnti[4], line_t line, bit nodes);
    return ref_decode_pass(code, d, list8, rnti_count, rnti, line, nodes, int'(mu));
  endfunction

  task automatic run_pass(code_t code, bit list8, int rnti_count, logic [15:0] rnti[4],
                          logic signed [7:0] d[NMAX], bit bank, string tag,
                          input line_t line = line_t'(LINE_DEFAULT),
                          input llr_kind_e kind = LLR_CLEAN);
    pass_result_t expect_result;
    bit frozen[NMAX];
    int role[K_MAX];
    node_class_e cls[2*NMAX];
    longint start_cycle;
    int cycles;
    int timeout;
    logic [MU_W-1:0] mu;

    ref_tables(code, frozen, role, cls);
    load_bank(code, d, bank);
    mu = bank_mu(code, d);
    expect_result = expect_pass(code, d, mu, list8, rnti_count, rnti, line, nodes_on);

    @(negedge clk);
    pass_cfg = '0;
    pass_cfg.code = code;
    pass_cfg.list8 = list8;
    pass_cfg.bank = bank;
    pass_cfg.rnti_count = 3'(rnti_count);
    for (int t = 0; t < RNTI_MAX; t++) pass_cfg.rnti[t] = rnti[t];
    pass_cfg.line = line;
    pass_cfg.rerun_offset = PM_W'(line.rerun) * PM_W'(RERUN_UNIT);
    pass_cfg.mu = mu;
    pass_valid = 1'b1;
    if (verbose) $display("start %s", tag);
    while (!pass_ready) @(negedge clk);
    @(posedge clk);
    start_cycle = cycle;
    #1 pass_valid = 1'b0;
    pass_cfg = '0;

    timeout  = 0;
    do begin
      @(negedge clk);
      timeout++;
    end while (!result_valid && timeout < PASS_TIMEOUT);
    cycles = int'(cycle - start_cycle);
    if (!result_valid) begin
      $display("ERROR %s: no result after %0d cycles", tag, PASS_TIMEOUT);
      errors++;
      return;
    end
    if (result !== expect_result) begin
      $display("ERROR %s: line %h", tag, line);
      $display(
          "  result found %0d abort %0d line %0d in %0d rnti %0d metric %0d depth %0d payload %h",
          result.found, result.crc_abort, result.line_abort, result.in_line, result.rnti_idx,
          result.metric, result.depth, result.payload);
      $display(
          "  expected found %0d abort %0d line %0d in %0d rnti %0d metric %0d depth %0d payload %h",
          expect_result.found, expect_result.crc_abort, expect_result.line_abort,
          expect_result.in_line, expect_result.rnti_idx, expect_result.metric, expect_result.depth,
          expect_result.payload);
      errors++;
    end
    passes++;
    last_expect = expect_result;
    for (int c = int'(NODE_RATE0); c < CLASSES; c++) begin
      if (pass_classes[c]) begin
        if (kind inside {LLR_EQUAL_RANDOM, LLR_EQUAL_CODEWORD}) cov_equal[list8][c] = 1'b1;
        if (expect_result.found) cov_found[list8][c] = 1'b1;
        if (expect_result.crc_abort) cov_crc[list8][c] = 1'b1;
        if (expect_result.line_abort) cov_line[list8][c] = 1'b1;
      end
      if (abort_classes[c]) node_aborts[list8][c]++;
    end
    if (expect_result.found) found_count++;
    if (expect_result.line_abort) begin
      line_aborts++;
      if (expect_result.depth == code.k) line_full_depth++;
    end
    if (expect_result.crc_abort) begin
      int j;
      abort_count++;
      j = role[int'(expect_result.depth)-1];
      if (j >= int'(code.a) && j < int'(code.a) + 8) parity_aborts++;
      else rnti_aborts++;
    end
    if (nodes_on && cycles > max_cycles[list8][code.n_log]) max_cycles[list8][code.n_log] = cycles;
    if (cycles > CYCLES_MAX) begin
      $display("ERROR %s: %0d cycles, above %0d", tag, cycles, CYCLES_MAX);
      errors++;
    end
    if (verbose) begin
      $display("%s: %0d cycles, found %0d abort %0d line %0d depth %0d metric %0d", tag, cycles,
               result.found, result.crc_abort, result.line_abort, result.depth, result.metric);
    end

    // result handshake after a random delay
    repeat ($urandom_range(0, 3)) @(negedge clk);
    result_ready = 1'b1;
    @(posedge clk);
    #1 result_ready = 1'b0;
    repeat ($urandom_range(0, 2)) @(posedge clk);
  endtask

  // rnti of the transmitted dci, outside the job for the other-rnti pattern
  function automatic logic [15:0] tx_rnti(llr_kind_e kind, logic [15:0] rnti[4], int tx);
    logic [15:0] other;
    if (kind != LLR_OTHER_RNTI) return rnti[tx];
    other = rnti[0] ^ 16'h5a5a;
    for (int t = 0; t < RNTI_MAX; t++) begin
      for (int u = 0; u < RNTI_MAX; u++) if (other == rnti[u]) other++;
    end
    return other;
  endfunction

  // mother code of TS 38.212 clause 5.3.1 before the package limits it to NMAX
  function automatic int standard_n_log(int a, int level);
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
    if (n > 9) n = 9;
    if (n < N_LOG_MIN) n = N_LOG_MIN;
    return n;
  endfunction

  // codes whose mother code is above NMAX are left out, since the package decodes them with a
  // shorter code than the standard's
  function automatic void add_code(ref code_t codes[$], ref string names[$], input code_t code,
                                   input string name, input int n_log, input rm_mode_e mode);
    if (n_log > NMAX_LOG) begin
      skipped_codes++;
      return;
    end
    if (int'(code.n_log) != n_log || code.mode != mode) begin
      $display("ERROR code %s has n %0d mode %s", name, code.n_log, code.mode.name());
      errors++;
    end
    codes.push_back(code);
    names.push_back(name);
  endfunction

  function automatic code_t small_code(int a, int n_log);
    code_t code;
    code = '0;
    code.a = A_W'(a);
    code.k = K_W'(a + CRC_W);
    code.e = E_W'(1 << n_log);
    code.n_log = N_LOG_W'(n_log);
    code.mode = RM_REPEAT;
    return code;
  endfunction

  // random candidate whose mother code fits NMAX, drawn again otherwise
  task automatic random_code(output code_t code, output int a, output int level);
    forever begin
      level = 1 << $urandom_range(0, 4);
      a = int'($urandom_range(A_MIN, A_MAX));
      if (a + CRC_W > CCE_LLRS * level) a = CCE_LLRS * level - CRC_W;
      if (standard_n_log(a, level) <= NMAX_LOG) break;
      skipped_draws++;
    end
    code = ref_code(a, level);
  endtask

  // line around the metric of the pass without a line, most of them cross somewhere; the rerun
  // field is zero in a third of the words and random otherwise, and a word of shape 7 is open
  function automatic line_t pick_line(int shape, pass_result_t plain, logic [MU_W-1:0] mu);
    line_t line;
    int metric;
    int reach;
    metric = int'(plain.metric);
    reach  = (mu == 0) ? 65535 : 256 * metric / int'(mu);
    if (reach > 65535) reach = 65535;
    line = line_t'(LINE_DEFAULT);
    line.rerun = ($urandom_range(0, 2) == 0) ? '0 : 8'($urandom);
    unique case (shape)
      1: line.offset = 16'($urandom_range(0, reach));
      2: begin
        line.offset = 16'($urandom_range(0, reach));
        line.slope  = 8'($urandom_range(0, 16));
      end
      3: begin
        line.offset = 16'($urandom_range(0, reach));
        line.slope  = 8'($urandom);
      end
      4: line = line_t'($urandom);
      5: line.offset = (reach > 0) ? 16'(reach - 1) : '0;
      6: begin
        line.offset = '0;
        line.slope  = 8'($urandom_range(0, 8));
      end
      7: begin
        line.offset = LINE_OPEN;
        line.slope  = 8'($urandom);
      end
      default: ;
    endcase
    return line;
  endfunction

  initial begin
    code_t codes[$];
    string names[$];
    logic [15:0] rnti[4];
    logic [A_MAX-1:0] payload;
    logic signed [7:0] d[NMAX];
    int pass_idx;
    int seed;
    int rnti_count;
    int tx;
    bit list8;
    errors = 0;
    if (!$value$plusargs("SEED=%d", seed)) seed = SEED;
    void'($urandom(seed));
    verbose = $test$plusargs("VERBOSE");
    nodes_on = 1'b1;

    passes = 0;
    skipped_codes = 0;
    skipped_draws = 0;
    found_count = 0;
    abort_count = 0;
    parity_aborts = 0;
    rnti_aborts = 0;
    foreach (max_cycles[l, n]) max_cycles[l][n] = 0;
    rst_n = 1'b0;
    pass_valid = 1'b0;
    pass_cfg = '0;
    result_ready = 1'b0;
    foreach (tab_a[b]) tab_a[b] = 12;

    // codes: n = 5, 6 and 7 built by hand, the others from the code construction
    add_code(codes, names, small_code(4, 5), "n32_a4", 5, RM_REPEAT);
    add_code(codes, names, small_code(20, 6), "n64_a20", 6, RM_REPEAT);
    add_code(codes, names, small_code(20, 7), "n128_a20_rep", 7, RM_REPEAT);
    add_code(codes, names, ref_code(20, 1), "n128_a20_l1_punct", 7, RM_PUNCTURE);
    add_code(codes, names, ref_code(60, 1), "n128_a60_l1_short", 7, RM_SHORTEN);
    add_code(codes, names, ref_code(40, 2), "n256_a40_l2_punct", 8, RM_PUNCTURE);
    add_code(codes, names, ref_code(80, 2), "n256_a80_l2_short", 8, RM_SHORTEN);
    add_code(codes, names, ref_code(60, 4), "n512_a60_l4_punct", 9, RM_PUNCTURE);
    add_code(codes, names, ref_code(96, 8), "n512_a96_l8_rep", 9, RM_REPEAT);
    add_code(codes, names, ref_code(12, 16), "n512_a12_l16_rep", 9, RM_REPEAT);
    $display("NMAX %0d, PE %0d: %0d of %0d codes above NMAX skipped", NMAX, PE, skipped_codes,
             skipped_codes + codes.size());
    if (codes.size() == 0) begin
      $display("TEST sclcore FAIL: no code fits NMAX %0d", NMAX);
      $finish;
    end

    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);

    pass_idx = 0;
    for (int l8 = 1; l8 >= 0; l8--) begin
      list8 = bit'(l8);
      foreach (codes[c]) begin
        for (int kind = LLR_CLEAN; kind <= LLR_OTHER_RNTI; kind++) begin
          string tag;
          llr_kind_e kind_e;
          kind_e = llr_kind_e'(kind);
          rnti_count = int'($urandom_range(1, 4));
          for (int t = 0; t < RNTI_MAX; t++) rnti[t] = 16'($urandom);
          tx = int'($urandom_range(0, rnti_count - 1));
          payload = {$urandom, $urandom, $urandom};
          make_llrs(codes[c], kind_e, payload, tx_rnti(kind_e, rnti, tx), d);
          tag = $sformatf("L%0d %s %s", list8 ? 8 : 2, names[c], kind_e.name());
          run_pass(codes[c], list8, rnti_count, rnti, d, bit'(pass_idx % 2), tag,
                   line_t'(LINE_DEFAULT), kind_e);
          pass_idx++;
        end
      end
    end

    // random candidates
    for (int idx = 0; idx < RANDOM_PASSES; idx++) begin
      code_t code;
      int level;
      int a;
      llr_kind_e kind_e;
      random_code(code, a, level);
      kind_e = llr_kind_e'($urandom_range(LLR_CLEAN, LLR_OTHER_RNTI));
      list8 = bit'($urandom_range(0, 1));
      rnti_count = int'($urandom_range(1, 4));
      for (int t = 0; t < RNTI_MAX; t++) rnti[t] = 16'($urandom);
      tx = int'($urandom_range(0, rnti_count - 1));
      payload = {$urandom, $urandom, $urandom};
      make_llrs(code, kind_e, payload, tx_rnti(kind_e, rnti, tx), d);
      nodes_on = idx % 2 == 0;
      run_pass(code, list8, rnti_count, rnti, d, bit'($urandom_range(0, 1)), $sformatf(
               "random %s L%0d a%0d level%0d %s",
               nodes_on ? "nodes" : "leaves",
               list8 ? 8 : 2,
               a,
               level,
               kind_e.name()
               ), line_t'(LINE_DEFAULT), kind_e);
    end
    nodes_on = 1'b1;

    // reset in the middle of a pass, then a clean pass
    begin
      code_t code;
      int level;
      level = 4;
      while (standard_n_log(60, level) > NMAX_LOG) level /= 2;
      code = ref_code(60, level);
      for (int t = 0; t < RNTI_MAX; t++) rnti[t] = 16'($urandom);
      payload = {$urandom, $urandom, $urandom};
      make_llrs(code, LLR_NOISY, payload, rnti[0], d);
      load_bank(code, d, 1'b0);
      @(negedge clk);
      pass_cfg = '0;
      pass_cfg.code = code;
      pass_cfg.list8 = 1'b1;
      pass_cfg.rnti_count = 3'd1;
      pass_cfg.rnti[0] = rnti[0];
      pass_cfg.line = line_t'(LINE_DEFAULT);
      pass_cfg.mu = bank_mu(code, d);
      pass_valid = 1'b1;
      while (!pass_ready) @(negedge clk);
      @(posedge clk);
      #1 pass_valid = 1'b0;
      repeat (RESET_CYCLES) @(posedge clk);
      #1;
      if (result_valid) begin
        $display("ERROR pass ended before the reset at %0d cycles", RESET_CYCLES);
        errors++;
      end
      rst_n = 1'b0;
      @(posedge clk);
      #1;
      if (pass_ready || result_valid || upd_valid || ch_rd_en || sort_start || dec_end) begin
        $display("ERROR outputs not idle in reset");
        errors++;
      end
      repeat (2) @(posedge clk);
      #1 rst_n = 1'b1;
      run_pass(code, 1'b1, 1, rnti, d, 1'b1, "after reset");
    end

    // passes with a metric line
    begin
      int line_runs;
      int line_found;
      int line_crc;
      int line_hits;
      int rerun_kept;
      int rerun_dropped;
      rerun_kept = 0;
      rerun_dropped = 0;
      line_runs = 0;
      line_found = 0;
      line_crc = 0;
      line_hits = 0;
      for (int idx = 0; idx < LINE_PASSES; idx++) begin
        code_t code;
        string name;
        int level;
        int a;
        int shape;
        llr_kind_e kind_e;
        line_t line;
        pass_result_t plain;
        if ($urandom_range(0, 1) != 0) begin
          int c;
          c = int'($urandom_range(0, codes.size() - 1));
          code = codes[c];
          name = names[c];
        end else begin
          random_code(code, a, level);
          name = $sformatf("a%0d level%0d", a, level);
        end
        shape = idx % 8;
        nodes_on = idx % 3 != 2;
        kind_e = llr_kind_e'($urandom_range(LLR_CLEAN, LLR_OTHER_RNTI));
        list8 = bit'($urandom_range(0, 1));
        rnti_count = int'($urandom_range(1, 4));
        for (int t = 0; t < RNTI_MAX; t++) rnti[t] = 16'($urandom);
        tx = int'($urandom_range(0, rnti_count - 1));
        payload = {$urandom, $urandom, $urandom};
        make_llrs(code, kind_e, payload, tx_rnti(kind_e, rnti, tx), d);
        plain = expect_pass(code, d, bank_mu(code, d), list8, rnti_count, rnti,
                            line_t'(LINE_DEFAULT), nodes_on);
        line = pick_line(shape, plain, bank_mu(code, d));
        run_pass(code, list8, rnti_count, rnti, d, bit'($urandom_range(0, 1)), $sformatf(
                 "line %0d L%0d %s %s", shape, list8 ? 8 : 2, name, kind_e.name()), line, kind_e);
        line_runs++;
        if (last_expect.found) line_found++;
        if (last_expect.crc_abort) line_crc++;
        if (last_expect.line_abort) line_hits++;
        if (!last_expect.found && !last_expect.line_abort) begin
          if (last_expect.in_line) rerun_kept++;
          else rerun_dropped++;
        end
      end
      $display(
          "line passes %0d: ended on the line %0d (at full depth %0d), crc aborts %0d, found %0d",
          line_runs, line_hits, line_full_depth, line_crc, line_found);
      nodes_on = 1'b1;
      $display(
          "line stops with a fork in flight %0d, in the final selection %0d, before the end %0d",
          stop_fork_wait, stop_in_final, stop_end_wait);
      $display("line stops while a node is decided %0d", stop_node);
      $display("passes ended within the line: rerun test passed %0d, failed %0d", rerun_kept,
               rerun_dropped);
      // A stop during the final selection needs a crossing at the last leaf, which cannot happen
      // now that failed paths stay: the best path always offers a child without penalty at the
      // last fork, so the smallest metric does not grow there. A fork is in flight at a stop only
      // in the passes that walk leaf by leaf, because a frozen leaf next to an information leaf
      // always forms a repetition node.
      if (line_hits == 0 || line_crc == 0 || line_found == 0 || stop_fork_wait == 0
          || stop_node == 0 || rerun_kept == 0 || rerun_dropped == 0) begin
        $display("ERROR line coverage: a pass outcome or a stop case was never reached");
        errors++;
      end
    end

    $display("passes %0d, found %0d, aborts %0d (parity bit %0d, rnti bit %0d)", passes,
             found_count, abort_count, parity_aborts, rnti_aborts);
    $display("random draws above NMAX skipped %0d", skipped_draws);
    $display("repetition nodes summed in more than one chunk %0d", rep_chunked);
    if (!u_dut.REP_ONE_CHUNK && rep_chunked == 0) begin
      $display("ERROR node coverage: no repetition node summed in more than one chunk");
      errors++;
    end
    for (int n = 5; n <= NMAX_LOG; n++) begin
      $display("N=%0d: longest pass with nodes %0d cycles at L=8, %0d cycles at L=2", 1 << n,
               max_cycles[1][n], max_cycles[0][n]);
    end
    // every node class at both list sizes with equal metrics, a find, a crc abort and a line abort
    for (int l8 = 0; l8 < 2; l8++) begin
      for (int c = int'(NODE_RATE0); c < CLASSES; c++) begin
        node_class_e cls;
        cls = node_class_e'(c);
        $display(
            "L%0d %s: equal %0d found %0d crc abort %0d line abort %0d, aborts at the node %0d",
            l8 ? 8 : 2, cls.name(), cov_equal[l8][c], cov_found[l8][c], cov_crc[l8][c],
            cov_line[l8][c], node_aborts[l8][c]);
        if (!(cov_equal[l8][c] && cov_found[l8][c] && cov_crc[l8][c] && cov_line[l8][c])) begin
          $display("ERROR node coverage: L%0d %s misses an outcome", l8 ? 8 : 2, cls.name());
          errors++;
        end
      end
    end
    if (parity_aborts == 0 || found_count == 0) begin
      $display("ERROR pattern coverage: no parity-bit abort or no found pass");
      errors++;
    end
    if (errors == 0) $display("TEST sclcore PASS");
    else $display("TEST sclcore FAIL: %0d errors", errors);
    $finish;
  end

endmodule
