module ht_crcsel
  import ht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // pass start
    input logic                                i_start,
    input logic [         A_W-1:0]             i_a,
    input logic [RNTI_COUNT_W-1:0]             i_rnti_count,
    input logic [    RNTI_MAX-1:0][RNTI_W-1:0] i_rnti,
    input logic [       CRC_W-1:0]             i_crc_init,

    // selection from the sorter
    input logic                          i_sel_valid,
    input logic                          i_sel_fork,
    input logic [  LIST-1:0][LIST_W-1:0] i_sel_parent,
    input logic [  LIST-1:0]             i_sel_bit,
    input logic [  LIST-1:0]             i_sel_live,
    input logic [ROLE_W-1:0]             i_sel_role,
    input logic                          i_sel_info,
    input logic [  LIST-1:0][  PM_W-1:0] i_pm,

    // information bits of a node, up to 16 a cycle
    input logic                                        i_bits_valid,
    input logic [  NODE_BITS_W-1:0]                    i_bits_count,
    input logic [NODE_BITS_MAX-1:0][       ROLE_W-1:0] i_bits_roles,
    input logic [         LIST-1:0][NODE_BITS_MAX-1:0] i_bits,

    input logic i_end,

    // update done, survivors after the crc check
    output logic                        o_upd_valid,
    output logic [LIST-1:0][LIST_W-1:0] o_upd_parent,
    output logic [LIST-1:0]             o_upd_bit,
    output logic [LIST-1:0]             o_live,
    output logic                        o_abort,
    output logic [ K_W-1:0]             o_depth,

    // final selection
    output logic                  o_final_valid,
    output logic                  o_final_found,
    output logic [    LIST_W-1:0] o_final_lane,
    output logic [RNTI_IDX_W-1:0] o_final_rnti_idx,
    output logic [      PM_W-1:0] o_final_metric
);

  localparam int POS_W = K_W + 1;
  localparam int PAIRS = LIST * (LIST - 1) / 2;
  localparam int BATCH = NODE_BITS_MAX;
  localparam int MARGIN_W = PM_W + 1;

  function automatic int pair_index(input int i, input int j);
    return i * (2 * LIST - i - 1) / 2 + j - i - 1;
  endfunction

  logic [A_W-1:0] row_base_r;
  logic [POS_W-1:0] pos_base_r;
  logic [RNTI_MAX-1:0][RNTI_W-1:0] rnti_r;

  logic [LIST-1:0][CRC_W-1:0] syndrome_r;
  logic [LIST-1:0][RNTI_MAX-1:0] mask_r;
  logic [LIST-1:0] live_r;
  logic [LIST-1:0] match_r;
  logic [LIST-1:0][CRC_W-1:0] syndrome_nxt;
  logic [LIST-1:0][RNTI_MAX-1:0] mask_nxt;
  logic [LIST-1:0] match_nxt;

  logic sel_fork;
  logic [POS_W-1:0] pos;
  logic [A_W-1:0] row_idx;
  logic is_payload;
  logic is_parity;
  logic [CRC_W-1:0] row;
  logic [CRC_W-1:0] pos_onehot;
  logic [RNTI_MAX-1:0] rnti_bit;

  logic batch_in;
  logic decode_valid_r;
  logic [BATCH-1:0] decode_on_r;
  logic [BATCH-1:0][POS_W-1:0] decode_pos_r;
  logic [BATCH-1:0][A_W-1:0] decode_row_r;
  logic [LIST-1:0][BATCH-1:0] decode_bits_r;
  logic [NODE_BITS_W-1:0] decode_count_r;
  logic check_valid_r;
  logic [BATCH-1:0][CRC_W-1:0] check_row_r;
  logic [BATCH-1:0][CRC_W-1:0] check_onehot_r;
  logic [BATCH-1:0] check_parity_r;
  logic [BATCH-1:0][RNTI_MAX-1:0] check_rnti_r;
  logic [LIST-1:0][BATCH-1:0] check_bits_r;
  logic [NODE_BITS_W-1:0] check_count_r;
  logic batch_done;
  logic [LIST-1:0][CRC_W-1:0] batch_syndrome;
  logic [LIST-1:0][RNTI_MAX-1:0] batch_mask;
  logic [LIST-1:0] batch_match;

  logic upd_valid_r;
  logic [LIST-1:0][LIST_W-1:0] upd_parent_r;
  logic [LIST-1:0] upd_bit_r;
  logic abort_r;
  logic [K_W-1:0] depth_r;

  logic end_r;
  logic [PAIRS-1:0] first;
  logic [PAIRS-1:0] first_r;
  logic [LIST-1:0] best;
  logic [LIST-1:0] best_lane;
  logic [LIST-1:0] lowest;
  logic [LIST_W-1:0] best_idx;
  logic [PM_W-1:0] best_pm;
  logic [PM_W-1:0] lowest_pm;
  logic [RNTI_MAX-1:0] best_mask;
  logic [RNTI_IDX_W-1:0] best_rnti;
  logic cand_valid_r;
  logic cand_any_r;
  logic [LIST_W-1:0] cand_lane_r;
  logic [RNTI_IDX_W-1:0] cand_rnti_r;
  logic [PM_W-1:0] cand_pm_r;
  logic [MARGIN_W-1:0] cand_limit_r;
  logic final_valid_r;
  logic final_found_r;
  logic [LIST_W-1:0] final_lane_r;
  logic [RNTI_IDX_W-1:0] final_rnti_r;
  logic [PM_W-1:0] final_pm_r;

  assign sel_fork = i_sel_valid && i_sel_fork && !i_start;
  assign batch_in = i_bits_valid && !i_start;

  // pass constants
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      row_base_r <= i_a - 1'b1;
      pos_base_r <= POS_W'(i_a) + POS_W'(CRC_W - 1);
      rnti_r <= i_rnti;
    end
  end

  // role decode, shared by all lanes
  // pos = A + 23 - role is the syndrome bit checked by a crc bit and, for a payload bit, 24 above
  // the generator row it adds
  assign pos = pos_base_r - POS_W'(i_sel_role);
  assign row_idx = row_base_r - i_sel_role;
  assign is_payload = pos >= POS_W'(CRC_W);
  assign is_parity = !is_payload && pos >= POS_W'(RNTI_W);
  assign row = CRC_ROWS[row_idx];

  always_comb begin
    for (int b = 0; b < CRC_W; b++) pos_onehot[b] = pos == POS_W'(b);
    for (int t = 0; t < RNTI_MAX; t++) rnti_bit[t] = |(rnti_r[t] & pos_onehot[RNTI_W-1:0]);
  end

  // children take the parent state, then their own bit
  // a failed path keeps its lane with an empty mask that its children inherit, and a fork inside
  // a node copies the parent state alone because its bits come later as a batch
  always_comb begin
    for (int r = 0; r < LIST; r++) begin
      logic [CRC_W-1:0] parent_syndrome;
      logic [RNTI_MAX-1:0] parent_mask;
      logic expect_bit;
      logic [RNTI_MAX-1:0] keep;

      parent_syndrome = syndrome_r[i_sel_parent[r]];
      parent_mask = mask_r[i_sel_parent[r]];
      expect_bit = |(parent_syndrome & pos_onehot);
      if (is_payload || !i_sel_info) keep = '1;
      else if (is_parity) keep = {RNTI_MAX{i_sel_bit[r] == expect_bit}};
      else keep = ~({RNTI_MAX{i_sel_bit[r] ^ expect_bit}} ^ rnti_bit);

      syndrome_nxt[r] = parent_syndrome ^ (i_sel_info && is_payload && i_sel_bit[r] ? row : '0);
      mask_nxt[r] = parent_mask & keep;
      match_nxt[r] = i_sel_live[r] && mask_nxt[r] != '0;
    end
  end

  // batch stage 1, role decode of every bit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) decode_valid_r <= 1'b0;
    else decode_valid_r <= batch_in;
  end

  // both batch stages are clocked only in the cycles that load them, a few per node
  logic decode_clk;
  logic check_clk;

  // a row index is its position less 24, so its low three bits equal the position's, and the top
  // count bit equals the last on bit, so synthesis merges those flops
  localparam int ROW_SHARED_W = 3;

  ht_clkgate #(
      .FLOPS($bits(
          {decode_on_r, decode_pos_r, decode_row_r, decode_bits_r, decode_count_r}
      ) - BATCH * ROW_SHARED_W - 1)
  ) u_decode_gate (
      .i_clk (i_clk),
      .i_en  (batch_in),
      .o_gclk(decode_clk)
  );

  ht_clkgate #(
      .FLOPS($bits(
          {check_row_r, check_onehot_r, check_parity_r, check_rnti_r, check_bits_r, check_count_r}
      ))
  ) u_check_gate (
      .i_clk (i_clk),
      .i_en  (decode_valid_r),
      .o_gclk(check_clk)
  );

  always_ff @(posedge decode_clk) begin
    if (batch_in) begin
      for (int j = 0; j < BATCH; j++) begin
        decode_on_r[j]  <= NODE_BITS_W'(j) < i_bits_count;
        decode_pos_r[j] <= pos_base_r - POS_W'(i_bits_roles[j]);
        decode_row_r[j] <= row_base_r - i_bits_roles[j];
      end
      decode_bits_r  <= i_bits;
      decode_count_r <= i_bits_count;
    end
  end

  // batch stage 2, generator rows of the payload bits and the syndrome bit of every crc bit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) check_valid_r <= 1'b0;
    else check_valid_r <= decode_valid_r && !i_start;
  end

  always_ff @(posedge check_clk) begin
    if (decode_valid_r) begin
      for (int j = 0; j < BATCH; j++) begin
        logic payload;
        logic [CRC_W-1:0] onehot;
        payload = decode_pos_r[j] >= POS_W'(CRC_W);
        for (int b = 0; b < CRC_W; b++) onehot[b] = decode_on_r[j] && decode_pos_r[j] == POS_W'(b);
        check_row_r[j] <= decode_on_r[j] && payload ? CRC_ROWS[decode_row_r[j]] : '0;
        check_onehot_r[j] <= onehot;
        check_parity_r[j] <= decode_pos_r[j] >= POS_W'(RNTI_W);
        for (int t = 0; t < RNTI_MAX; t++) begin
          check_rnti_r[j][t] <= |(rnti_r[t] & onehot[RNTI_W-1:0]);
        end
      end
      check_bits_r  <= decode_bits_r;
      check_count_r <= decode_count_r;
    end
  end

  // batch stage 3, every payload row first, then every check on the new syndrome
  // the distributed interleaver places every crc bit after the payload bits it checks, so a
  // payload bit later in the batch never touches the syndrome bit of an earlier crc bit
  assign batch_done = check_valid_r && !i_start;

  always_comb begin
    for (int l = 0; l < LIST; l++) begin
      logic [RNTI_MAX-1:0] keep;
      batch_syndrome[l] = syndrome_r[l];
      for (int j = 0; j < BATCH; j++) begin
        batch_syndrome[l] ^= check_bits_r[l][j] ? check_row_r[j] : '0;
      end

      keep = '1;
      for (int j = 0; j < BATCH; j++) begin
        logic expect_bit;
        expect_bit = |(batch_syndrome[l] & check_onehot_r[j]);
        if (check_onehot_r[j] != '0) begin
          if (check_parity_r[j]) keep &= {RNTI_MAX{check_bits_r[l][j] == expect_bit}};
          else keep &= ~({RNTI_MAX{check_bits_r[l][j] ^ expect_bit}} ^ check_rnti_r[j]);
        end
      end
      batch_mask[l]  = mask_r[l] & keep;
      batch_match[l] = live_r[l] && batch_mask[l] != '0;
    end
  end

  // path state, live lanes hold a path and matching lanes still have an rnti
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r  <= '0;
      match_r <= '0;
    end else if (i_start) begin
      live_r  <= LIST'(1);
      match_r <= LIST'(1);
    end else if (sel_fork) begin
      live_r  <= i_sel_live;
      match_r <= match_nxt;
    end else if (batch_done) begin
      match_r <= batch_match;
    end
  end

  // the rnti masks decide the match, so lanes without a path start empty
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '0;
    end else if (i_start) begin
      mask_r <= '0;
      mask_r[0] <= RNTI_MAX'((1 << i_rnti_count) - 1);
    end else if (sel_fork) begin
      mask_r <= mask_nxt;
    end else if (batch_done) begin
      mask_r <= batch_mask;
    end
  end

  // a syndrome is path data, read only from live lanes, so only lane 0 is set at the start
  always_ff @(posedge i_clk) begin
    if (i_start) syndrome_r[0] <= i_crc_init;
    else if (sel_fork) syndrome_r <= syndrome_nxt;
    else if (batch_done) syndrome_r <= batch_syndrome;
  end

  // answer to the core, a batch keeps every path on its lane
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_valid_r <= 1'b0;
      upd_parent_r <= '0;
      upd_bit_r <= '0;
      abort_r <= 1'b0;
      depth_r <= '0;
    end else begin
      upd_valid_r <= sel_fork || batch_done;
      if (i_start) begin
        abort_r <= 1'b0;
        depth_r <= '0;
      end else if (sel_fork) begin
        upd_parent_r <= i_sel_parent;
        upd_bit_r <= i_sel_bit;
        abort_r <= i_sel_info && match_nxt == '0;
        depth_r <= depth_r + K_W'(i_sel_info);
      end else if (batch_done) begin
        for (int l = 0; l < LIST; l++) upd_parent_r[l] <= LIST_W'(l);
        upd_bit_r <= '0;
        abort_r   <= batch_match == '0;
        depth_r   <= depth_r + K_W'(check_count_r);
      end
    end
  end

  assign o_upd_valid = upd_valid_r;
  assign o_upd_parent = upd_parent_r;
  assign o_upd_bit = upd_bit_r;
  assign o_live = live_r;
  assign o_abort = abort_r;
  assign o_depth = depth_r;

  // final selection, stage 1: every pair of lanes
  for (genvar i = 0; i < LIST; i++) begin : g_row
    for (genvar j = i + 1; j < LIST; j++) begin : g_col
      assign first[pair_index(i, j)] = i_pm[i] <= i_pm[j];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) end_r <= 1'b0;
    else end_r <= i_end && !i_start;
  end

  always_ff @(posedge i_clk) begin
    if (i_end) first_r <= first;
  end

  // stage 2: the matching lane that precedes every other matching lane, the live lane that
  // precedes every other live lane, and the detection limit above the latter
  always_comb begin
    for (int l = 0; l < LIST; l++) begin
      best[l]   = match_r[l];
      lowest[l] = live_r[l];
      for (int m = 0; m < LIST; m++) begin
        if (m < l) begin
          best[l] &= !match_r[m] || !first_r[pair_index(m, l)];
          lowest[l] &= !live_r[m] || !first_r[pair_index(m, l)];
        end else if (m > l) begin
          best[l] &= !match_r[m] || first_r[pair_index(l, m)];
          lowest[l] &= !live_r[m] || first_r[pair_index(l, m)];
        end
      end
    end

    // lane 0 when none matches
    best_lane = match_r != '0 ? best : LIST'(1);
    best_idx  = '0;
    best_pm   = '0;
    best_mask = '0;
    lowest_pm = '0;
    for (int l = 0; l < LIST; l++) begin
      best_idx |= best_lane[l] ? LIST_W'(l) : '0;
      best_pm |= best_lane[l] ? i_pm[l] : '0;
      best_mask |= best_lane[l] ? mask_r[l] : '0;
      lowest_pm |= lowest[l] ? i_pm[l] : '0;
    end

    best_rnti = '0;
    for (int t = RNTI_MAX - 1; t >= 0; t--) begin
      if (best_mask[t]) best_rnti = RNTI_IDX_W'(t);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
      cand_any_r   <= 1'b0;
    end else begin
      cand_valid_r <= end_r && !i_start;
      if (end_r) cand_any_r <= match_r != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (end_r) begin
      cand_lane_r <= best_idx;
      cand_rnti_r <= match_r != '0 ? best_rnti : '0;
      cand_pm_r <= best_pm;
      cand_limit_r <= MARGIN_W'(lowest_pm) + MARGIN_W'(DETECT_MARGIN);
    end
  end

  // stage 3: the candidate is found only within the margin of the list's best metric
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      final_valid_r <= 1'b0;
      final_found_r <= 1'b0;
      final_lane_r <= '0;
      final_rnti_r <= '0;
      final_pm_r <= '0;
    end else begin
      final_valid_r <= cand_valid_r && !i_start;
      if (cand_valid_r) begin
        final_found_r <= cand_any_r && MARGIN_W'(cand_pm_r) <= cand_limit_r;
        final_lane_r <= cand_lane_r;
        final_rnti_r <= cand_any_r && MARGIN_W'(cand_pm_r) <= cand_limit_r ? cand_rnti_r : '0;
        final_pm_r <= cand_pm_r;
      end
    end
  end

  assign o_final_valid = final_valid_r;
  assign o_final_found = final_found_r;
  assign o_final_lane = final_lane_r;
  assign o_final_rnti_idx = final_rnti_r;
  assign o_final_metric = final_pm_r;

`ifndef SYNTHESIS
  logic [LIST-1:0] selected_r;
  logic [LIST-1:0][RNTI_MAX-1:0] parent_mask_r;
  logic checked_r;
  logic [LIST-1:0][PM_W-1:0] end_pm_r;
  logic [LIST-1:0] has_rnti;
  logic [RNTI_MAX-1:0] list_rntis;
  logic [RNTI_MAX-1:0] list_rntis_r;
  logic final_beaten;
  logic final_within;
  logic [PM_W-1:0] end_lowest;
  logic [RNTI_MAX-1:0] final_mask;
  logic batch_busy;
  logic batch_ordered;
  logic batch_in_block;

  assign batch_busy = decode_valid_r || check_valid_r;

  always_ff @(posedge i_clk) begin
    if (sel_fork) begin
      selected_r <= i_sel_live;
      checked_r  <= i_sel_info;
      for (int r = 0; r < LIST; r++) parent_mask_r[r] <= mask_r[i_sel_parent[r]];
    end else if (batch_done) begin
      selected_r <= live_r;
      checked_r <= 1'b1;
      parent_mask_r <= mask_r;
    end
    if (i_end) end_pm_r <= i_pm;
    list_rntis_r <= list_rntis;
  end

  always_comb begin
    list_rntis = '0;
    for (int l = 0; l < LIST; l++) begin
      has_rnti[l] = mask_r[l] != '0;
      list_rntis |= live_r[l] ? mask_r[l] : '0;
    end

    final_mask   = mask_r[o_final_lane];
    final_beaten = end_pm_r[o_final_lane] != o_final_metric;
    end_lowest   = PM_SAT;
    for (int l = 0; l < LIST; l++) begin
      if (match_r[l] && (end_pm_r[l] < o_final_metric ||
                         (end_pm_r[l] == o_final_metric && LIST_W'(l) < o_final_lane)))
        final_beaten = 1'b1;
      if (live_r[l] && end_pm_r[l] < end_lowest) end_lowest = end_pm_r[l];
    end
    final_within  = int'(o_final_metric) <= int'(end_lowest) + DETECT_MARGIN;

    // a crc bit sees no payload bit that follows it in its batch
    batch_ordered = 1'b1;
    for (int j = 0; j < BATCH; j++) begin
      for (int k = j + 1; k < BATCH; k++) begin
        if ((check_row_r[k] & check_onehot_r[j]) != '0) batch_ordered = 1'b0;
      end
    end

    batch_in_block = 1'b1;
    for (int j = 0; j < BATCH; j++) begin
      if (NODE_BITS_W'(j) < i_bits_count && POS_W'(i_bits_roles[j]) > pos_base_r)
        batch_in_block = 1'b0;
    end
  end

  a_upd_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sel_fork |=> o_upd_valid);

  a_batch_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    batch_in ##1 !i_start ##1 !i_start |=> o_upd_valid);

  a_live_selected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_upd_valid |-> o_live == selected_r);

  a_list_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_upd_valid |-> o_live[0]);

  a_match_has_rnti :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) match_r == (live_r & has_rnti));

  a_abort_all_failed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_upd_valid |-> o_abort == (checked_r && (o_live & has_rnti) == '0));

  // a child never holds an rnti its parent had lost, so an empty mask stays empty
  for (genvar r = 0; r < LIST; r++) begin : g_mask_check
    a_mask_inherited :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_upd_valid && o_live[r] |-> (mask_r[r] & ~parent_mask_r[r]) == '0);
  end

  a_list_rntis_shrink :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_upd_valid |-> (list_rntis & ~list_rntis_r) == '0);

  a_rnti_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> i_rnti_count != '0 && i_rnti_count <= RNTI_COUNT_W'(RNTI_MAX));

  a_start_one_path :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |=> o_live == LIST'(1) && match_r == LIST'(1));

  a_role_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sel_fork && i_sel_info |-> pos <= pos_base_r);

  a_batch_role_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) batch_in |-> batch_in_block);

  a_batch_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    batch_in |-> i_bits_count != '0 && i_bits_count <= NODE_BITS_W'(BATCH));

  a_batch_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_valid_r |-> batch_ordered);

  // the syndromes and masks have one writer at a time
  a_batch_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    batch_busy || batch_in |-> !(i_sel_valid && i_sel_fork) && !i_end);

  a_batch_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) batch_busy |-> !i_bits_valid);

  a_final_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_end && !i_start ##1 !i_start ##1 !i_start |=> o_final_valid);

  // the metrics must hold still while the final selection reads them
  a_final_pm_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_r |-> i_pm == end_pm_r);

  a_final_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_final_valid |-> o_final_found == ((o_live & has_rnti) != '0 && final_within));

  a_final_best :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_final_valid && (o_live & has_rnti) != '0 |-> o_live[o_final_lane] && !final_beaten);

  a_final_rnti :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_final_valid && o_final_found |->
      final_mask[o_final_rnti_idx] &&
      (final_mask & RNTI_MAX'((1 << o_final_rnti_idx) - 1)) == '0);

  a_end_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_end && i_sel_valid));
`endif

endmodule
