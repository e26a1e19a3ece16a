module tb_pmsort;

  import ht_pkg::*;
  import ht_ref_pkg::*;

  // gCRC24C of TS 38.212 clause 5.1 without its x^24 term
  localparam logic [CRC_W-1:0] GEN_CRC24C = 24'hB2B117;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int RUNS = 300;
  localparam int FORKS_PER_RUN = 14;
  localparam int PASSES = 240;
  localparam int BATCH = 16;

  typedef logic [PM_W-1:0] pm_list_t[LIST];
  typedef bit flag_list_t[LIST];

  // penalty styles
  typedef enum int {
    PEN_WIDE,
    PEN_TIES,
    PEN_EQUAL,
    PEN_LLR,
    PEN_SATURATE
  } pen_style_e;

  logic clk;
  logic rst_n;

  logic sort_start;
  logic list8;
  logic upd_valid;
  logic upd_fork;
  logic [LIST-1:0][PM_W-1:0] upd_pen0;
  logic [LIST-1:0][PM_W-1:0] upd_pen1;
  logic [LIST-1:0] upd_hard;
  logic [ROLE_W-1:0] upd_role;
  logic upd_info;
  logic [LIST-1:0] tb_live;
  logic chained;
  logic [LIST-1:0] sort_live;

  logic sel_valid;
  logic sel_fork;
  logic [LIST-1:0][LIST_W-1:0] sel_parent;
  logic [LIST-1:0] sel_bit;
  logic [LIST-1:0] sel_live;
  logic [ROLE_W-1:0] sel_role;
  logic sel_info;
  logic [LIST-1:0][PM_W-1:0] pm;

  logic crc_start;
  logic [A_W-1:0] crc_a;
  logic [2:0] rnti_count;
  logic [RNTI_MAX-1:0][RNTI_W-1:0] rnti;
  logic [CRC_W-1:0] crc_init;
  logic bits_valid;
  logic [4:0] bits_count;
  logic [BATCH-1:0][ROLE_W-1:0] bits_roles;
  logic [LIST-1:0][BATCH-1:0] bits;
  logic dec_end;
  logic crc_upd_valid;
  logic [LIST-1:0][LIST_W-1:0] crc_upd_parent;
  logic [LIST-1:0] crc_upd_bit;
  logic [LIST-1:0] crc_live;
  logic crc_abort;
  logic [K_W-1:0] crc_depth;
  logic final_valid;
  logic final_found;
  logic [LIST_W-1:0] final_lane;
  logic [1:0] final_rnti_idx;
  logic [PM_W-1:0] final_metric;

  int failures = 0;
  string first_failure = "";
  int forks_checked = 0;
  int hard_lanes = 0;
  int hard_saturated = 0;
  int penalties_equal = 0;
  int passes_found = 0;
  int passes_aborted = 0;
  int passes_empty = 0;
  int passes_past_failed = 0;
  int failed_lanes = 0;
  int node_forks = 0;
  int batches = 0;
  int batch_aborts = 0;
  int batches_parity = 0;
  int batches_rnti = 0;
  int margin_inside = 0;
  int margin_outside = 0;
  int margin_equal = 0;
  int passes_rejected = 0;
  bit node_fork = 1'b0;

  // model of the list: metrics and live lanes as the sorter sees them
  pm_list_t m_pm;
  flag_list_t m_live;

  // model of the paths: decided payload and rnti mask, empty once the path has failed
  logic [A_MAX-1:0] m_pay[LIST];
  bit m_sent[LIST];
  logic [RNTI_MAX-1:0] m_mask[LIST];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  assign sort_live = chained ? crc_live : tb_live;

  ht_pmsort u_pmsort (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_start     (sort_start),
      .i_list8     (list8),
      .i_upd_valid (upd_valid),
      .i_upd_fork  (upd_fork),
      .i_upd_pen0  (upd_pen0),
      .i_upd_pen1  (upd_pen1),
      .i_upd_hard  (upd_hard),
      .i_upd_role  (upd_role),
      .i_upd_info  (upd_info),
      .i_live      (sort_live),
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
      .i_rnti_count    (rnti_count),
      .i_rnti          (rnti),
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
      .o_live          (crc_live),
      .o_abort         (crc_abort),
      .o_depth         (crc_depth),
      .o_final_valid   (final_valid),
      .o_final_found   (final_found),
      .o_final_lane    (final_lane),
      .o_final_rnti_idx(final_rnti_idx),
      .o_final_metric  (final_metric)
  );

  function automatic void check(bit ok, string what);
    if (!ok) begin
      if (failures == 0) first_failure = what;
      failures++;
      if (failures <= 10) $display("mismatch at %0t: %s", $time, what);
    end
  endfunction

  function automatic logic [PM_W-1:0] sat_sum(logic [PM_W-1:0] a, logic [PM_W-1:0] b);
    int sum;
    sum = int'(a) + int'(b);
    return sum > int'(PM_SAT) ? PM_SAT : PM_W'(sum);
  endfunction

  function automatic int lanes_of(bit list8_mode);
    return list8_mode ? LIST : 2;
  endfunction

  function automatic logic [LIST-1:0] pack_flags(flag_list_t flags);
    logic [LIST-1:0] v;
    for (int l = 0; l < LIST; l++) v[l] = flags[l];
    return v;
  endfunction

  function automatic string flags_text(flag_list_t flags);
    return $sformatf("%b", pack_flags(flags));
  endfunction

  // remainder of 24 ones followed by the payload, p_0 at bit 23, by long division
  function automatic logic [CRC_W-1:0] crc_remainder(int a, logic [A_MAX-1:0] payload);
    logic [CRC_W-1:0] r;
    r = '0;
    for (int i = 0; i < CRC_W + a; i++) begin
      bit in_bit;
      in_bit = i < CRC_W ? 1'b1 : payload[i-CRC_W];
      r = (r[CRC_W-1] ^ in_bit) ? ({r[CRC_W-2:0], 1'b0} ^ GEN_CRC24C) : {r[CRC_W-2:0], 1'b0};
    end
    return r;
  endfunction

  function automatic logic [PM_W-1:0] random_pen(pen_style_e style);
    case (style)
      PEN_WIDE: return PM_W'($urandom);
      PEN_TIES: return PM_W'($urandom_range(0, 2));
      PEN_SATURATE: return $urandom_range(0, 1) == 1 ? PM_SAT - PM_W'($urandom_range(0, 3)) : '0;
      default: return PM_W'($urandom_range(0, 127));
    endcase
  endfunction

  // penalties of one leaf, pen0 and pen1 per lane
  task automatic make_pens(pen_style_e style, output pm_list_t pen0, output pm_list_t pen1);
    logic [PM_W-1:0] same;
    same = random_pen(PEN_LLR);
    for (int l = 0; l < LIST; l++) begin
      case (style)
        PEN_EQUAL: begin
          pen0[l] = same;
          pen1[l] = same;
        end
        PEN_LLR: begin
          logic [PM_W-1:0] magnitude;
          magnitude = random_pen(PEN_LLR);
          if ($urandom_range(0, 1) == 1) begin
            pen0[l] = magnitude;
            pen1[l] = '0;
          end else begin
            pen0[l] = '0;
            pen1[l] = magnitude;
          end
        end
        default: begin
          pen0[l] = random_pen(style);
          pen1[l] = random_pen(style);
        end
      endcase
    end
  endtask

  task automatic drive_idle();
    sort_start = 1'b0;
    crc_start = 1'b0;
    upd_valid = 1'b0;
    upd_fork = 1'b0;
    upd_info = 1'b1;
    bits_valid = 1'b0;
    dec_end = 1'b0;
  endtask

  task automatic drive_update(bit is_fork, pm_list_t pen0, pm_list_t pen1, int role);
    upd_valid = 1'b1;
    upd_fork  = is_fork;
    for (int l = 0; l < LIST; l++) begin
      upd_pen0[l] = pen0[l];
      upd_pen1[l] = pen1[l];
      upd_hard[l] = pen1[l] < pen0[l];
    end
    upd_role = ROLE_W'(role);
    upd_info = !node_fork;
  endtask

  // start both units, the list holds lane 0 with metric 0
  task automatic start_pass(bit list8_mode, int a, int count, logic [RNTI_W-1:0] ids[RNTI_MAX]);
    @(negedge clk);
    drive_idle();
    sort_start = 1'b1;
    crc_start = 1'b1;
    list8 = list8_mode;
    crc_a = A_W'(a);
    rnti_count = 3'(count);
    for (int t = 0; t < RNTI_MAX; t++) rnti[t] = ids[t];
    crc_init = crc_remainder(a, '0);
    tb_live  = LIST'(1);
    for (int l = 0; l < LIST; l++) begin
      m_pm[l]   = '0;
      m_live[l] = l == 0;
      m_pay[l]  = '0;
      m_sent[l] = l == 0;
      m_mask[l] = RNTI_MAX'((1 << count) - 1);
    end
    @(negedge clk);
    drive_idle();
    check(pm == '0, "metrics not cleared at start");
  endtask

  // frozen leaf: live lanes add pen0, visible one cycle later
  task automatic plain_update(pm_list_t pen0);
    pm_list_t none;
    for (int l = 0; l < LIST; l++) none[l] = random_pen(PEN_WIDE);
    drive_update(1'b0, pen0, none, $urandom_range(0, K_MAX - 1));
    for (int l = 0; l < LIST; l++) begin
      if (m_live[l]) m_pm[l] = sat_sum(m_pm[l], pen0[l]);
    end
    @(negedge clk);
    drive_idle();
    check(sel_valid && !sel_fork, "plain update not passed on");
    if (chained) check(!crc_upd_valid, "crc unit answered a plain update");
    for (int l = 0; l < LIST; l++) begin
      string what;
      what = $sformatf("plain update lane %0d: %0d, expected %0d", l, pm[l], m_pm[l]);
      if (m_live[l]) check(pm[l] == m_pm[l], what);
    end
  endtask

  // fork: selection 3 cycles later, compared with the reference model
  task automatic fork_update(pm_list_t pen0, pm_list_t pen1, int role, output int parent[LIST],
                             output bit u[LIST], output pm_list_t new_pm,
                             output flag_list_t new_live);
    pm_list_t   old_pm;
    flag_list_t ref_live;
    string      what;

    // lanes of the other list size never offer children
    for (int l = 0; l < LIST; l++) ref_live[l] = m_live[l] && l < lanes_of(list8);
    old_pm = m_pm;
    ref_select(list8, m_pm, ref_live, pen0, pen1, parent, u, new_pm, new_live);
    for (int l = 0; l < LIST; l++) begin
      if (!ref_live[l]) continue;
      if (pen1[l] < pen0[l]) hard_lanes++;
      if (pen1[l] < pen0[l] && sat_sum(m_pm[l], pen1[l]) == PM_SAT) hard_saturated++;
      if (pen1[l] == pen0[l]) penalties_equal++;
    end

    drive_update(1'b1, pen0, pen1, role);
    @(negedge clk);
    drive_idle();
    @(negedge clk);
    @(negedge clk);
    forks_checked++;

    check(sel_valid && sel_fork, "fork selection missing after 3 cycles");
    check(sel_role == ROLE_W'(role), "role not passed on");
    what = $sformatf("live lanes %b, expected %s", sel_live, flags_text(new_live));
    check(sel_live == pack_flags(new_live), what);
    for (int r = 0; r < LIST; r++) begin
      if (!new_live[r]) continue;
      what = $sformatf("lane %0d child %0d.%0d, expected %0d.%0d", r, sel_parent[r], sel_bit[r],
                       parent[r], u[r]);
      check(sel_parent[r] == LIST_W'(parent[r]) && sel_bit[r] == u[r], what);
      what = $sformatf("lane %0d metric %0d, expected %0d", r, pm[r], new_pm[r]);
      check(pm[r] == new_pm[r], what);
      check(pm[r] >= old_pm[sel_parent[r]], $sformatf("lane %0d metric below its parent", r));
      for (int s = r + 1; s < LIST; s++) begin
        if (new_live[s]) begin
          check(!(sel_parent[r] == sel_parent[s] && sel_bit[r] == sel_bit[s]), $sformatf(
                "lanes %0d and %0d hold the same child", r, s));
        end
      end
    end

    for (int l = 0; l < LIST; l++) begin
      if (new_live[l]) m_pm[l] = new_pm[l];
    end
  endtask

  // a random subset of the lanes just selected, never empty
  task automatic thin_live(flag_list_t selected);
    int first;
    first = -1;
    for (int l = 0; l < LIST; l++) begin
      m_live[l] = selected[l] && $urandom_range(0, 3) != 0;
      if (selected[l] && first < 0) first = l;
    end
    if (pack_flags(m_live) == '0) m_live[first] = 1'b1;
    tb_live = pack_flags(m_live);
  endtask

  // sorter alone, live lanes from the testbench
  task automatic random_run(bit list8_mode, pen_style_e style);
    logic [RNTI_W-1:0] ids[RNTI_MAX];
    pm_list_t pen0;
    pm_list_t pen1;
    int parent[LIST];
    bit u[LIST];
    pm_list_t new_pm;
    flag_list_t new_live;

    for (int t = 0; t < RNTI_MAX; t++) ids[t] = '0;
    start_pass(list8_mode, A_MAX, 1, ids);
    for (int f = 0; f < FORKS_PER_RUN; f++) begin
      int plains;

      // frozen leaves, back to back
      plains = $urandom_range(0, 3) == 0 ? $urandom_range(1, 3) : 0;
      for (int p = 0; p < plains; p++) begin
        pm_list_t flat;
        pm_list_t none;
        make_pens(style, flat, none);
        if (style == PEN_EQUAL) begin
          logic [PM_W-1:0] top;

          // raise every live lane to the largest metric so that all are equal
          top = '0;
          for (int l = 0; l < LIST; l++) if (m_live[l] && m_pm[l] > top) top = m_pm[l];
          for (int l = 0; l < LIST; l++) flat[l] = m_live[l] ? top - m_pm[l] : '0;
        end
        plain_update(flat);
      end

      make_pens(style, pen0, pen1);
      fork_update(pen0, pen1, $urandom_range(0, K_MAX - 1), parent, u, new_pm, new_live);
      thin_live(new_live);
      if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 3)) @(negedge clk);
    end
  endtask

  // paths 10 and 12, a frozen leaf adds 20 to the first, then a fork with |LLR| 5
  task automatic review_case(bit list8_mode, bit negative);
    logic [RNTI_W-1:0] ids[RNTI_MAX];
    pm_list_t pen0;
    pm_list_t pen1;
    int parent[LIST];
    bit u[LIST];
    pm_list_t new_pm;
    flag_list_t new_live;
    bit ok;

    for (int t = 0; t < RNTI_MAX; t++) ids[t] = '0;
    start_pass(list8_mode, A_MAX, 1, ids);
    for (int l = 0; l < LIST; l++) begin
      pen0[l] = '0;
      pen1[l] = '0;
    end

    pen0[0] = 16'd10;
    plain_update(pen0);
    pen0[0] = 16'd0;
    pen1[0] = 16'd2;
    fork_update(pen0, pen1, 0, parent, u, new_pm, new_live);
    m_live  = new_live;
    tb_live = pack_flags(m_live);
    check(pm[0] == 16'd10 && pm[1] == 16'd12, "review case: paths 10 and 12 not set up");

    pen0[0] = 16'd20;
    pen0[1] = 16'd0;
    pen1[0] = 16'd0;
    plain_update(pen0);
    for (int p = 0; p < 2; p++) begin
      pen0[p] = negative ? 16'd5 : 16'd0;
      pen1[p] = negative ? 16'd0 : 16'd5;
    end
    fork_update(pen0, pen1, 1, parent, u, new_pm, new_live);
    check(pm[0] == 16'd12 && pm[1] == 16'd17, $sformatf(
          "review case: survivors %0d and %0d, expected 12 and 17", pm[0], pm[1]));
    ok = sel_parent[0] == 1 && sel_parent[1] == 1;
    ok &= sel_bit[0] == negative && sel_bit[1] == !negative;
    check(ok, "review case: survivors not both children of lane 1");
    if (list8_mode) begin
      check(sel_live == 8'h0F && pm[2] == 16'd30 && pm[3] == 16'd35, "review case: L=8 order");
    end else begin
      check(sel_live == 8'h03, "review case: L=2 keeps two");
    end
    m_live  = new_live;
    tb_live = pack_flags(m_live);
  endtask

  // crc check of one decided bit on the model path of lane l
  function automatic void model_bit(int l, int role, bit u, int a, int count,
                                    logic [RNTI_W-1:0] ids[RNTI_MAX]);
    logic [CRC_W-1:0] p;
    if (role < a) begin
      m_pay[l][role] = u;
      return;
    end
    p = crc_remainder(a, m_pay[l]);
    if (role < a + 8) begin
      if (u != p[CRC_W-1-(role-a)]) m_mask[l] = '0;
    end else begin
      for (int t = 0; t < count; t++) begin
        if (u != (p[CRC_W-1-(role-a)] ^ ids[t][RNTI_W-1-(role-a-8)])) m_mask[l][t] = 1'b0;
      end
    end
  endfunction

  function automatic int model_matching();
    int matching;
    matching = 0;
    for (int l = 0; l < LIST; l++) begin
      if (m_live[l] && m_mask[l] != '0) matching++;
      else if (m_live[l]) failed_lanes++;
    end
    return matching;
  endfunction

  // one decoding pass through both units, with the crc unit closing the loop
  // With nodes set, the bits follow the interleaver of the code, and some of them come as nodes:
  // forks that copy the parent state, then the node's bits as one batch.
  task automatic run_pass(bit list8_mode, bit payload_first, int guide, int spread, bit nodes);
    int a;
    int k;
    int count;
    int tx;
    int info;
    int roles[$];
    logic [RNTI_W-1:0] ids[RNTI_MAX];
    logic [A_MAX-1:0] tx_pay;
    logic [CRC_W-1:0] tx_crc;
    bit tx_bits[K_MAX];
    bit aborted;
    bit ok;
    string what;

    a = $urandom_range(A_MIN, A_MAX);
    k = a + CRC_W;
    count = $urandom_range(1, RNTI_MAX);
    tx = $urandom_range(0, count - 1);
    for (int t = 0; t < RNTI_MAX; t++) ids[t] = RNTI_W'($urandom);
    if (count > 1 && $urandom_range(0, 3) == 0) ids[count-1] = ids[tx];
    for (int i = 0; i < A_MAX; i++) tx_pay[i] = i < a ? 1'($urandom) : 1'b0;
    tx_crc = crc_remainder(a, tx_pay);
    for (int j = 0; j < k; j++) begin
      if (j < a) tx_bits[j] = tx_pay[j];
      else if (j < a + 8) tx_bits[j] = tx_crc[CRC_W-1-(j-a)];
      else tx_bits[j] = tx_crc[CRC_W-1-(j-a)] ^ ids[tx][RNTI_W-1-(j-a-8)];
    end

    // information bit order
    if (nodes) begin
      int pi[K_MAX];
      ref_interleaver(k, pi);
      for (int m = 0; m < k; m++) roles.push_back(pi[m]);
    end else begin
      for (int j = 0; j < a; j++) roles.push_back(j);
      roles.shuffle();
      if (payload_first) begin
        int crc_roles[$];
        for (int j = a; j < k; j++) crc_roles.push_back(j);
        crc_roles.shuffle();
        roles = {roles, crc_roles};
      end else begin
        for (int j = a; j < k; j++) roles.push_back(j);
        roles.shuffle();
      end
    end

    chained = 1'b1;
    start_pass(list8_mode, a, count, ids);
    aborted = 1'b0;
    info = 0;
    while (info < k && !aborted) begin
      pm_list_t pen0;
      pm_list_t pen1;
      int parent[LIST];
      bit u[LIST];
      pm_list_t new_pm;
      flag_list_t new_live;
      logic [A_MAX-1:0] old_pay[LIST];
      logic [RNTI_MAX-1:0] old_mask[LIST];
      bit old_sent[LIST];

      // frozen leaves ahead of the bit, mostly free on the transmitted path
      while ($urandom % 3 == 0) begin
        pm_list_t none;
        make_pens(PEN_LLR, pen0, none);
        for (int l = 0; l < LIST; l++) begin
          if (m_sent[l] ? $urandom_range(0, 99) < guide : $urandom_range(0, 2) != 0) pen0[l] = '0;
        end
        plain_update(pen0);
      end

      if (nodes && $urandom_range(0, 2) == 0) begin
        int node_bits;
        int spoil_j;
        logic [BATCH-1:0] batch_bits[LIST];

        // forks inside the node, no crc check and no depth
        node_bits = $urandom_range(1, BATCH);
        if (node_bits > k - info) node_bits = k - info;
        repeat ($urandom_range(
            1, 3
        )) begin
          make_pens(spread > 1 ? PEN_LLR : PEN_TIES, pen0, pen1);
          node_fork = 1'b1;
          fork_update(pen0, pen1, $urandom_range(0, K_MAX - 1), parent, u, new_pm, new_live);
          node_fork = 1'b0;
          node_forks++;
          old_pay  = m_pay;
          old_mask = m_mask;
          old_sent = m_sent;
          for (int r = 0; r < LIST; r++) begin
            m_live[r] = new_live[r];
            m_sent[r] = 1'b0;
            if (!new_live[r]) continue;
            m_pay[r]  = old_pay[parent[r]];
            m_mask[r] = old_mask[parent[r]];
            m_sent[r] = old_sent[parent[r]] && !u[r];
          end
          @(negedge clk);
          check(crc_upd_valid, "crc unit did not answer the node fork");
          check(crc_upd_parent == sel_parent && crc_upd_bit == sel_bit,
                "crc answer changed the node selection");
          check(crc_live == pack_flags(m_live), "crc live after a node fork");
          check(crc_depth == K_W'(info), "node fork counted in the depth");
          check(!crc_abort, "node fork aborted");
          if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 3)) @(negedge clk);
        end

        // the node's bits, in leaf order; some batches spoil a parity bit on every path
        spoil_j = -1;
        if ($urandom_range(0, 3) == 0) begin
          for (int j = node_bits - 1; j >= 0; j--) begin
            if (roles[info+j] >= a && roles[info+j] < a + 8) spoil_j = j;
          end
        end
        for (int l = 0; l < LIST; l++) begin
          batch_bits[l] = BATCH'($urandom);
          if (!m_live[l]) continue;
          for (int j = 0; j < node_bits; j++) begin
            int role;
            bit b;
            role = roles[info+j];
            b = tx_bits[role];
            if (!m_sent[l] && $urandom_range(0, 3) == 0) b = !b;
            if (j == spoil_j) begin
              logic [CRC_W-1:0] p;
              p = crc_remainder(a, m_pay[l]);
              b = !p[CRC_W-1-(role-a)];
            end
            m_sent[l] &= b == tx_bits[role];
            model_bit(l, role, b, a, count, ids);
            batch_bits[l][j] = b;
          end
        end

        @(negedge clk);
        bits_valid = 1'b1;
        bits_count = 5'(node_bits);
        for (int j = 0; j < BATCH; j++) begin
          bits_roles[j] = j < node_bits ? ROLE_W'(roles[info+j]) :
              ROLE_W'($urandom_range(0, k - 1));
        end
        for (int l = 0; l < LIST; l++) bits[l] = batch_bits[l];
        @(negedge clk);
        drive_idle();
        bits_count = 5'($urandom);
        bits_roles = '0;
        bits = '1;
        @(negedge clk);
        check(!crc_upd_valid, "batch answered early");
        @(negedge clk);
        info += node_bits;
        check(crc_upd_valid, "crc unit did not answer the batch");
        for (int l = 0; l < LIST; l++) begin
          check(crc_upd_parent[l] == LIST_W'(l) && !crc_upd_bit[l], "batch moved a path");
        end
        what = $sformatf("crc live %b after a batch, expected %s", crc_live, flags_text(m_live));
        check(crc_live == pack_flags(m_live), what);
        check(crc_depth == K_W'(info), $sformatf(
              "depth %0d after a batch, expected %0d", crc_depth, info));
        aborted = model_matching() == 0;
        check(crc_abort == aborted, $sformatf("abort flag after a batch, expected %0d", aborted));
        batches++;
        if (aborted) batch_aborts++;
        for (int j = 0; j < node_bits; j++) begin
          if (roles[info-node_bits+j] >= a && roles[info-node_bits+j] < a + 8) begin
            batches_parity++;
            break;
          end
        end
        for (int j = 0; j < node_bits; j++) begin
          if (roles[info-node_bits+j] >= a + 8) begin
            batches_rnti++;
            break;
          end
        end
      end else begin
        int role;

        // the transmitted bit is favoured on most leaves
        role = roles[info];
        for (int l = 0; l < LIST; l++) begin
          logic [PM_W-1:0] magnitude;
          bit favoured;
          magnitude = PM_W'($urandom_range(spread > 1 ? 1 : 0, spread));
          favoured  = $urandom_range(0, 99) < guide ? tx_bits[role] : 1'($urandom);
          pen0[l]   = favoured ? magnitude : '0;
          pen1[l]   = favoured ? '0 : magnitude;
        end

        fork_update(pen0, pen1, role, parent, u, new_pm, new_live);

        // crc on the survivors, failed paths stay in the list with an empty mask
        old_pay  = m_pay;
        old_mask = m_mask;
        old_sent = m_sent;
        for (int r = 0; r < LIST; r++) begin
          m_live[r] = new_live[r];
          m_sent[r] = 1'b0;
          if (!new_live[r]) continue;
          m_pay[r]  = old_pay[parent[r]];
          m_sent[r] = old_sent[parent[r]] && u[r] == tx_bits[role];
          m_mask[r] = old_mask[parent[r]];
          model_bit(r, role, u[r], a, count, ids);
        end
        info++;

        @(negedge clk);
        check(crc_upd_valid, "crc unit did not answer the fork");
        check(crc_upd_parent == sel_parent && crc_upd_bit == sel_bit,
              "crc answer changed the selection");
        what =
            $sformatf("crc live %b, expected %s at role %0d", crc_live, flags_text(m_live), role);
        check(crc_live == pack_flags(m_live), what);
        check(crc_depth == K_W'(info), $sformatf("depth %0d, expected %0d", crc_depth, info));
        aborted = model_matching() == 0;
        check(crc_abort == aborted, "abort flag");
        if (aborted) check(pm[0] == new_pm[0], "metric of lane 0 at the abort");
      end
      if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 3)) @(negedge clk);
    end

    if (aborted) begin
      passes_aborted++;
    end else begin
      int best;
      int lowest;
      int best_rnti;
      int mode;
      bit found;
      bit skipped;

      // a last frozen leaf sets the final metrics: the best metric on a failed lane where there is
      // one and the others around the detection margin above it, all metrics equal, or a noisy
      // leaf that lets failed paths overtake the transmitted one
      mode = $urandom_range(0, 3);
      if (mode != 0) begin
        pm_list_t late;
        int top;
        int low_lane;
        int step;
        top = 0;
        low_lane = 0;
        for (int l = 0; l < LIST; l++) begin
          if (m_live[l] && int'(m_pm[l]) > top) top = int'(m_pm[l]);
          if (m_live[l] && m_mask[l] == '0 && $urandom_range(0, 1) == 0) low_lane = l;
        end
        if (m_mask[low_lane] != '0) begin
          for (int l = 0; l < LIST; l++) if (m_live[l] && m_mask[l] == '0) low_lane = l;
        end
        step = DETECT_MARGIN + $urandom_range(0, 1);
        for (int l = 0; l < LIST; l++) begin
          int target;
          target = top;
          if (mode == 1 && l != low_lane) target = top + step + 20 * $urandom_range(0, 1);
          if (mode == 3) target = int'(m_pm[l]) + (m_sent[l] ? $urandom_range(1, 150) : 0);
          late[l] = PM_W'(target - int'(m_pm[l]));
        end
        plain_update(late);
        @(negedge clk);
      end

      // final selection
      if ($urandom_range(0, 1) == 0) @(negedge clk);
      dec_end = 1'b1;
      @(negedge clk);
      dec_end = 1'b0;
      check(!final_valid, "final selection too early");
      @(negedge clk);
      check(!final_valid, "final selection too early");
      @(negedge clk);
      best   = -1;
      lowest = -1;
      for (int l = 0; l < LIST; l++) begin
        if (m_live[l] && m_mask[l] != '0 && (best < 0 || m_pm[l] < m_pm[best])) best = l;
        if (m_live[l] && (lowest < 0 || m_pm[l] < m_pm[lowest])) lowest = l;
      end
      found = best >= 0 && int'(m_pm[best]) <= int'(m_pm[lowest]) + DETECT_MARGIN;
      check(final_valid, "no final selection");
      check(final_found == found, $sformatf("found flag %0d, expected %0d", final_found, found));
      if (best >= 0) begin
        skipped = 1'b0;
        for (int l = 0; l < LIST; l++) begin
          if (m_live[l] && m_mask[l] == '0 && (m_pm[l] < m_pm[best] ||
                                               (m_pm[l] == m_pm[best] && l < best)))
            skipped = 1'b1;
        end
        best_rnti = 0;
        if (found) for (int t = RNTI_MAX - 1; t >= 0; t--) if (m_mask[best][t]) best_rnti = t;
        ok = final_lane == LIST_W'(best) && final_metric == m_pm[best];
        ok &= final_rnti_idx == 2'(best_rnti);
        what = $sformatf(
            "final lane %0d metric %0d rnti %0d, expected %0d %0d %0d",
            final_lane,
            final_metric,
            final_rnti_idx,
            best,
            m_pm[best],
            best_rnti
        );
        check(ok, what);
        if (found) passes_found++;
        else passes_rejected++;
        if (found && skipped) passes_past_failed++;
        if (int'(m_pm[best]) - int'(m_pm[lowest]) == DETECT_MARGIN && found) margin_inside++;
        if (int'(m_pm[best]) - int'(m_pm[lowest]) == DETECT_MARGIN + 1 && !found) margin_outside++;
        if (mode == 2 && found) margin_equal++;
      end else begin
        check(final_lane == '0, "final lane with no matching path");
        passes_empty++;
      end
      @(negedge clk);
      check(!final_valid, "final selection longer than a pulse");
    end
    chained = 1'b0;
  endtask

  // reset in the middle of a fork, then a pass in the first cycle after it
  task automatic reset_in_fork();
    logic [RNTI_W-1:0] ids[RNTI_MAX];
    pm_list_t pen0;
    pm_list_t pen1;

    for (int t = 0; t < RNTI_MAX; t++) ids[t] = '0;
    start_pass(1'b1, A_MAX, 1, ids);
    make_pens(PEN_WIDE, pen0, pen1);
    drive_update(1'b1, pen0, pen1, 0);
    @(negedge clk);
    drive_idle();
    rst_n = 1'b0;
    repeat (3) begin
      bit idle;
      @(negedge clk);
      idle = !sel_valid && !crc_upd_valid && !final_valid && !crc_abort;
      idle &= pm == '0 && crc_live == '0;
      check(idle, "outputs not idle in reset");
    end
    rst_n = 1'b1;
  endtask

  initial begin
    int seed;
    int unused;
    int guide;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    unused = $urandom(seed);
    rst_n = 1'b0;
    chained = 1'b0;
    list8 = 1'b1;
    tb_live = '0;
    upd_pen0 = '0;
    upd_pen1 = '0;
    upd_hard = '0;
    upd_role = '0;
    crc_a = A_W'(A_MIN);
    rnti_count = 3'd1;
    rnti = '0;
    crc_init = '0;
    bits_count = '0;
    bits_roles = '0;
    bits = '0;
    drive_idle();
    repeat (4) @(negedge clk);
    check(!sel_valid && !crc_upd_valid && !final_valid, "outputs not idle in reset");
    rst_n = 1'b1;

    // the case that breaks a network relying on sorted parents
    review_case(1'b0, 1'b0);
    review_case(1'b0, 1'b1);
    review_case(1'b1, 1'b0);
    review_case(1'b1, 1'b1);

    // sorter alone with random metrics, penalties and live lanes
    for (int run = 0; run < RUNS; run++) begin
      random_run($urandom_range(0, 3) != 0, pen_style_e'(run % 5));
    end

    // sorter and crc unit together
    for (int pass = 0; pass < PASSES; pass++) begin
      // a weak channel on every eighth pass, a clean one on odd passes
      guide = pass % 8 == 0 ? 50 : pass % 2 == 1 ? 100 : 97;

      // every fifth pass has penalties of 0 and 1, so the final lanes tie; every third has nodes
      run_pass($urandom_range(0, 3) != 0, pass % 4 != 0, guide, pass % 5 == 1 ? 1 : 60,
               pass % 3 == 2);
      if (pass == PASSES / 2) reset_in_fork();
    end

    if (forks_checked == 0 || passes_found == 0 || passes_aborted == 0 || failed_lanes == 0 ||
        passes_past_failed == 0) begin
      check(1'b0, "a fork, a found pass, an aborted pass or a failed path never happened");
    end
    if (node_forks == 0 || batches == 0 || batch_aborts == 0 || batches_parity == 0 ||
        batches_rnti == 0) begin
      check(1'b0, "no node fork, no batch, no abort inside a batch or no crc bit in a batch");
    end
    if (hard_lanes == 0 || hard_saturated == 0 || penalties_equal == 0) begin
      check(1'b0, "no sibling order from the hard decision, saturated or tied");
    end
    if (margin_inside == 0 || margin_outside == 0 || margin_equal == 0 || passes_rejected == 0) begin
      check(1'b0,
            "the detection margin was not met exactly, passed by one or met with equal metrics");
    end
    $display("%0d forks checked, %0d passes found, %0d aborted, %0d ended empty", forks_checked,
             passes_found, passes_aborted, passes_empty);
    $display("%0d failed lanes carried, %0d found passes with a failed path of smaller metric",
             failed_lanes, passes_past_failed);
    $display(
        "%0d node forks, %0d batches (%0d with a parity bit, %0d with an rnti bit), %0d aborted",
        node_forks, batches, batches_parity, batches_rnti, batch_aborts);
    $display(
        "%0d passes rejected by the margin, %0d found at the margin, %0d rejected one above it",
        passes_rejected, margin_inside, margin_outside);
    $display("%0d found with equal metrics", margin_equal);
    $display("%0d lanes where child 1 pays less, %0d of them with both children saturated",
             hard_lanes, hard_saturated);
    $display("%0d lanes with equal penalties", penalties_equal);
    if (failures == 0) $display("TEST pmsort PASS");
    else $display("TEST pmsort FAIL: %s (%0d mismatches)", first_failure, failures);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST pmsort FAIL: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
