module tb_sclnode;

  import ht_pkg::*;

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int REPEATS = 24;
  localparam int LOAD_CYCLES_MAX = 4;
  localparam int FORK_CYCLES_MAX = 2;
  localparam int MAG_MAX = 2 ** (LLR_W - 1) - 1;

  // llr styles
  typedef enum int {
    LLR_WIDE,
    LLR_ZEROS,
    LLR_EQUAL,
    LLR_TIES,
    LLR_SATURATED,
    LLR_SAME_LANES,
    LLR_STYLES
  } llr_style_e;

  typedef int llr_row_t[NODE_BITS_MAX];

  logic clk;
  logic rst_n;

  logic load;
  node_class_e node_class;
  logic [2:0] size_log;
  logic list8;
  logic [LIST-1:0] lane_on;
  logic [LIST-1:0][NODE_BITS_MAX-1:0][LLR_W-1:0] llr;
  logic upd_valid;
  logic upd_fork;
  logic [LIST-1:0][PM_W-1:0] upd_pen0;
  logic [LIST-1:0][PM_W-1:0] upd_pen1;
  logic fork_valid;
  logic [LIST-1:0][LIST_W-1:0] fork_parent;
  logic [LIST-1:0] fork_bit;
  logic [LIST-1:0] fork_live;
  logic done;
  logic [LIST-1:0][NODE_BITS_MAX-1:0] beta;
  logic [LIST-1:0][NODE_BITS_MAX-1:0] info;
  logic [NODE_BITS_W-1:0] info_count;
  logic [LLR_W-2:0] least_mag;

  int failures = 0;
  string first_failure = "";
  int nodes_checked = 0;
  int forks_checked = 0;
  int parity_updates = 0;
  int odd_lanes = 0;
  int zero_llrs = 0;
  int load_cycles_max = 0;
  int fork_cycles_max = 0;
  int runs[2][2][RATE1_MAX_LOG+1];

  // model of the list: every lane holds a path with its metric and its own copy of the node
  bit m_live[LIST];
  int m_pm[LIST];
  llr_row_t m_alpha[LIST];
  bit m_beta[LIST][NODE_BITS_MAX];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  ht_sclnode u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_load       (load),
      .i_class      (node_class),
      .i_size_log   (size_log),
      .i_list8      (list8),
      .i_lane_on    (lane_on),
      .i_llr        (llr),
      .o_upd_valid  (upd_valid),
      .o_upd_fork   (upd_fork),
      .o_upd_pen0   (upd_pen0),
      .o_upd_pen1   (upd_pen1),
      .i_fork_valid (fork_valid),
      .i_fork_parent(fork_parent),
      .i_fork_bit   (fork_bit),
      .i_fork_live  (fork_live),
      .o_done       (done),
      .o_beta       (beta),
      .o_info       (info),
      .o_info_count (info_count),
      .o_least_mag  (least_mag)
  );

  function automatic void check(bit ok, string what);
    if (!ok) begin
      if (failures == 0) first_failure = what;
      failures++;
      if (failures <= 10) $display("mismatch at %0t: %s", $time, what);
    end
  endfunction

  function automatic int magnitude(int a);
    return a < 0 ? -a : a;
  endfunction

  // positions in increasing (|alpha|, index), q[0] the least reliable
  function automatic void rank_positions(llr_row_t alpha, int size, output int q[NODE_BITS_MAX]);
    bit taken[NODE_BITS_MAX];
    for (int i = 0; i < NODE_BITS_MAX; i++) taken[i] = 1'b0;
    for (int t = 0; t < size; t++) begin
      int best;
      best = -1;
      for (int i = 0; i < size; i++) begin
        if (!taken[i] && (best < 0 || magnitude(alpha[i]) < magnitude(alpha[best]))) best = i;
      end
      taken[best] = 1'b1;
      q[t] = best;
    end
  endfunction

  // u = beta G: a node of size 2m decided (beta_l ^ beta_r, beta_r) for its halves
  function automatic void node_bits(bit x[NODE_BITS_MAX], int first, int size,
                                    ref bit u[NODE_BITS_MAX]);
    int half;
    bit left [NODE_BITS_MAX];
    if (size == 1) begin
      u[first] = x[first];
      return;
    end
    half = size / 2;
    left = x;
    for (int i = 0; i < half; i++) left[first+i] = x[first+i] ^ x[first+half+i];
    node_bits(left, first, half, u);
    node_bits(x, first + half, half, u);
  endfunction

  function automatic int random_magnitude(llr_style_e style, int equal);
    case (style)
      LLR_ZEROS: return $urandom_range(0, 1) == 0 ? 0 : $urandom_range(0, 20);
      LLR_EQUAL: return equal;
      LLR_TIES: return $urandom_range(0, 3);
      LLR_SATURATED: return $urandom_range(0, 3) == 0 ? $urandom_range(100, MAG_MAX) : MAG_MAX;
      default: return $urandom_range(0, MAG_MAX);
    endcase
  endfunction

  // sign and magnitude, a zero with either sign
  function automatic logic [LLR_W-1:0] encode(int a);
    logic sign;
    sign = a < 0 || (a == 0 && $urandom_range(0, 1) == 1);
    return {sign, (LLR_W - 1)'(magnitude(a))};
  endfunction

  function automatic logic [LIST-1:0] pack_flags(bit flags[LIST]);
    logic [LIST-1:0] v;
    for (int l = 0; l < LIST; l++) v[l] = flags[l];
    return v;
  endfunction

  task automatic drive_idle();
    load = 1'b0;
    fork_valid = 1'b0;
  endtask

  // inputs the unit must not look at outside their cycle
  task automatic scramble_inputs();
    node_class = $urandom_range(0, 1) == 0 ? NODE_RATE1 : NODE_SPC;
    size_log = 3'($urandom_range(1, RATE1_MAX_LOG));
    list8 = 1'($urandom);
    lane_on = LIST'($urandom);
    for (int l = 0; l < LIST; l++) begin
      for (int i = 0; i < NODE_BITS_MAX; i++) llr[l][i] = LLR_W'($urandom);
      fork_parent[l] = LIST_W'($urandom);
    end
    fork_bit  = LIST'($urandom);
    fork_live = LIST'($urandom);
  endtask

  // waits for the next update, checking that nothing else happens meanwhile
  task automatic wait_update(int limit, string what, output int cycles);
    cycles = 0;
    while (!upd_valid && cycles <= limit) begin
      check(!done, {what, ": done before the last fork"});
      @(negedge clk);
      cycles++;
    end
    check(upd_valid, $sformatf("%s: no update within %0d cycles", what, limit));
  endtask

  // one fork: pen0 keeps, pen1 inverts, then the best children by (metric, 2p + u)
  task automatic run_fork(bit spc, int lmax, int size, int position);
    int pen1[LIST];
    int child_pm[2*LIST];
    bit child_free[2*LIST];
    int count;
    int survivors;
    int parent[LIST];
    bit u[LIST];
    bit new_live[LIST];
    int new_pm[LIST];
    llr_row_t new_alpha[LIST];
    bit new_beta[LIST][NODE_BITS_MAX];
    int delay;

    // penalties of the inverting child
    for (int l = 0; l < LIST; l++) begin
      int q[NODE_BITS_MAX];
      int moved;
      pen1[l] = 0;
      check(!$isunknown(upd_pen0[l]) && !$isunknown(upd_pen1[l]), "penalty unknown");
      if (!m_live[l]) continue;
      rank_positions(m_alpha[l], size, q);
      moved = magnitude(m_alpha[l][q[position]]);
      if (!spc) begin
        pen1[l] = moved;
      end else begin
        bit hard_q0;
        hard_q0 = m_alpha[l][q[0]] < 0;
        pen1[l] = m_beta[l][q[0]] != hard_q0 ? moved - magnitude(m_alpha[l][q[0]]) :
            moved + magnitude(m_alpha[l][q[0]]);
      end
      check(upd_pen0[l] == '0, $sformatf("lane %0d keeps with penalty %0d", l, upd_pen0[l]));
      check(upd_pen1[l] == PM_W'(pen1[l]), $sformatf(
            "fork %0d lane %0d penalty %0d, expected %0d", position, l, upd_pen1[l], pen1[l]));
    end
    forks_checked++;

    // selection
    count = 0;
    for (int c = 0; c < 2 * LIST; c++) begin
      int p;
      p = c / 2;
      child_free[c] = m_live[p];
      child_pm[c] = m_pm[p] + (c % 2 == 1 ? pen1[p] : 0);
      if (child_pm[c] > int'(PM_SAT)) child_pm[c] = int'(PM_SAT);
      count += int'(child_free[c]);
    end
    survivors = count < lmax ? count : lmax;
    for (int r = 0; r < LIST; r++) begin
      new_live[r] = 1'b0;
      parent[r] = $urandom_range(0, LIST - 1);
      u[r] = 1'($urandom);
      if (r < survivors) begin
        int best;
        best = -1;
        for (int c = 0; c < 2 * LIST; c++) begin
          if (child_free[c] && (best < 0 || child_pm[c] < child_pm[best])) best = c;
        end
        child_free[best] = 1'b0;
        parent[r] = best / 2;
        u[r] = best % 2 == 1;
        new_live[r] = 1'b1;
        new_pm[r] = child_pm[best];
      end
    end

    // children copy their parent's node and invert q_t, and q_0 in an spc node
    for (int r = 0; r < LIST; r++) begin
      if (!new_live[r]) continue;
      new_alpha[r] = m_alpha[parent[r]];
      new_beta[r]  = m_beta[parent[r]];
      if (u[r]) begin
        int q[NODE_BITS_MAX];
        rank_positions(new_alpha[r], size, q);
        new_beta[r][q[position]] = !new_beta[r][q[position]];
        if (spc) new_beta[r][q[0]] = !new_beta[r][q[0]];
      end
    end
    for (int r = 0; r < LIST; r++) begin
      m_live[r] = new_live[r];
      if (!new_live[r]) continue;
      m_pm[r] = new_pm[r];
      m_alpha[r] = new_alpha[r];
      m_beta[r] = new_beta[r];
    end

    // answer a few cycles later, with only one fork in flight
    delay = $urandom_range(1, 6);
    for (int d = 0; d < delay; d++) begin
      @(negedge clk);
      scramble_inputs();
      check(!upd_valid && !done, "update or done while a fork is in flight");
    end
    fork_valid = 1'b1;
    for (int r = 0; r < LIST; r++) begin
      fork_parent[r] = LIST_W'(parent[r]);
      fork_bit[r] = u[r];
    end
    fork_live = pack_flags(new_live);
    @(negedge clk);
    drive_idle();
    scramble_inputs();
  endtask

  // one node from load to done
  task automatic run_node(bit list8_mode, bit spc, int s, llr_style_e style);
    int size;
    int lmax;
    int lanes;
    int equal;
    int first_fork;
    int last_fork;
    int cycles;
    llr_row_t shared;
    bit u[NODE_BITS_MAX];
    int least0;

    size  = 1 << s;
    lmax  = list8_mode ? LIST : 2;
    lanes = $urandom_range(1, lmax);
    equal = $urandom_range(0, MAG_MAX);
    for (int i = 0; i < NODE_BITS_MAX; i++) begin
      shared[i] = random_magnitude(LLR_WIDE, 0) * ($urandom_range(0, 1) == 0 ? 1 : -1);
    end

    // llrs and metrics of the lanes that hold a path
    @(negedge clk);
    scramble_inputs();
    for (int l = 0; l < LIST; l++) begin
      m_live[l] = l < lanes;
      m_pm[l]   = style == LLR_SAME_LANES ? 100 : $urandom_range(0, 300);
      for (int i = 0; i < NODE_BITS_MAX; i++) begin
        int a;
        a = random_magnitude(style, equal) * ($urandom_range(0, 1) == 0 ? 1 : -1);
        if (style == LLR_SAME_LANES) a = shared[i];
        m_alpha[l][i] = i < size ? a : 0;
        m_beta[l][i]  = 1'b0;
        if (m_live[l] && i < size) begin
          llr[l][i] = encode(a);
          zero_llrs += int'(a == 0);
        end
      end
    end
    // least reliable magnitude of lane 0 as the node starts, for the metric line
    least0 = MAG_MAX;
    for (int i = 0; i < size; i++) begin
      int m;
      m = (m_alpha[0][i] < 0) ? -m_alpha[0][i] : m_alpha[0][i];
      if (m < least0) least0 = m;
    end
    load = 1'b1;
    node_class = spc ? NODE_SPC : NODE_RATE1;
    size_log = 3'(s);
    list8 = list8_mode;
    lane_on = pack_flags(m_live);
    @(negedge clk);
    drive_idle();
    scramble_inputs();

    // every path starts from the hard decisions
    for (int l = 0; l < LIST; l++) begin
      for (int i = 0; i < size; i++) m_beta[l][i] = m_alpha[l][i] < 0;
    end

    wait_update(LOAD_CYCLES_MAX, "load", cycles);
    if (cycles + 1 > load_cycles_max) load_cycles_max = cycles + 1;

    // spc: parity update on the least reliable position of every odd lane
    if (spc) begin
      check(!upd_fork, "spc node starts with a fork");
      parity_updates++;
      for (int l = 0; l < LIST; l++) begin
        int q[NODE_BITS_MAX];
        bit parity;
        int pen;
        if (!m_live[l]) continue;
        rank_positions(m_alpha[l], size, q);
        parity = 1'b0;
        for (int i = 0; i < size; i++) parity ^= m_beta[l][i];
        pen = parity ? magnitude(m_alpha[l][q[0]]) : 0;
        if (parity) begin
          m_beta[l][q[0]] = !m_beta[l][q[0]];
          odd_lanes++;
        end
        check(upd_pen0[l] == PM_W'(pen), $sformatf(
              "parity lane %0d penalty %0d, expected %0d", l, upd_pen0[l], pen));
        m_pm[l] += pen;
      end
      @(negedge clk);
      check(upd_valid && upd_fork, "no fork right after the parity update");
    end

    first_fork = spc ? 1 : 0;
    last_fork  = spc ? (size < lmax ? size : lmax) - 1 : (size < lmax - 1 ? size : lmax - 1) - 1;
    for (int t = first_fork; t <= last_fork; t++) begin
      if (t > first_fork) begin
        wait_update(FORK_CYCLES_MAX, "fork", cycles);
        if (cycles + 1 > fork_cycles_max) fork_cycles_max = cycles + 1;
      end
      check(upd_fork, $sformatf("update %0d is not a fork", t));
      run_fork(spc, lmax, size, t);
    end

    // decision and information bits
    cycles = 0;
    while (!done && cycles < 4) begin
      check(!upd_valid, "update after the last fork");
      @(negedge clk);
      cycles++;
    end
    check(done, "no done after the last fork");
    check(int'(least_mag) == least0, $sformatf("least magnitude of lane 0 %0d, expected %0d",
                                               least_mag, least0));
    check(info_count == NODE_BITS_W'(spc ? size - 1 : size), $sformatf(
          "info count %0d for size %0d", info_count, size));
    for (int l = 0; l < LIST; l++) begin
      logic [NODE_BITS_MAX-1:0] exp_beta;
      logic [NODE_BITS_MAX-1:0] exp_info;
      check(!$isunknown(beta[l]) && !$isunknown(info[l]), "decision unknown");
      if (!m_live[l]) continue;
      node_bits(m_beta[l], 0, size, u);
      exp_beta = '0;
      exp_info = '0;
      for (int i = 0; i < size; i++) exp_beta[i] = m_beta[l][i];
      for (int i = spc ? 1 : 0; i < size; i++) exp_info[i-(spc?1 : 0)] = u[i];
      if (spc) check(!u[0], "spc model leaves odd parity");
      check(beta[l] == exp_beta, $sformatf("lane %0d beta %h, expected %h", l, beta[l], exp_beta));
      check(info[l] == exp_info, $sformatf("lane %0d info %h, expected %h", l, info[l], exp_info));
    end
    @(negedge clk);
    check(!done && !upd_valid, "done longer than a pulse");
    nodes_checked++;
    runs[list8_mode][spc][s]++;
  endtask

  // reset after the first fork, then a node in the first cycle after it
  task automatic reset_in_node();
    int cycles;
    @(negedge clk);
    scramble_inputs();
    load = 1'b1;
    node_class = NODE_RATE1;
    size_log = 3'd4;
    list8 = 1'b1;
    lane_on = 8'h0F;
    @(negedge clk);
    drive_idle();
    wait_update(LOAD_CYCLES_MAX, "reset case", cycles);
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      check(!upd_valid && !done, "outputs not idle in reset");
    end
    rst_n = 1'b1;
  endtask

  initial begin
    int seed;
    int unused;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    unused = $urandom(seed);
    rst_n  = 1'b0;
    drive_idle();
    scramble_inputs();
    repeat (4) @(negedge clk);
    check(!upd_valid && !done, "outputs not idle in reset");
    rst_n = 1'b1;

    for (int rep = 0; rep < REPEATS; rep++) begin
      for (int style = 0; style < LLR_STYLES; style++) begin
        for (int s = 1; s <= RATE1_MAX_LOG; s++) begin
          run_node(1'b1, 1'b0, s, llr_style_e'(style));
          run_node(1'b1, 1'b1, s, llr_style_e'(style));
          run_node(1'b0, 1'b0, s, llr_style_e'(style));
          run_node(1'b0, 1'b1, s, llr_style_e'(style));
        end
      end
      if (rep == REPEATS / 2) reset_in_node();
    end

    for (int m = 0; m < 2; m++) begin
      for (int c = 0; c < 2; c++) begin
        for (int s = 1; s <= RATE1_MAX_LOG; s++) begin
          check(runs[m][c][s] > 0, $sformatf("no node of list8 %0d spc %0d size %0d", m, c, s));
        end
      end
    end
    check(odd_lanes > 0 && zero_llrs > 0, "no odd spc lane or no zero llr");
    $display("%0d nodes, %0d forks, %0d parity updates with %0d odd lanes, %0d zero llrs",
             nodes_checked, forks_checked, parity_updates, odd_lanes, zero_llrs);
    $display("load to first update %0d cycles, answer to next fork %0d cycles", load_cycles_max,
             fork_cycles_max);
    if (failures == 0) $display("TEST sclnode PASS");
    else $display("TEST sclnode FAIL: %s (%0d mismatches)", first_failure, failures);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST sclnode FAIL: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
