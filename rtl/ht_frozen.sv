module ht_frozen
  import ht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // table build, skipped when the bank already holds the same (K, E)
    input  logic  i_build_valid,
    output logic  o_build_ready,
    input  code_t i_build_code,
    input  logic  i_build_bank,
    output logic  o_done_valid,
    input  logic  i_done_ready,

    // decoder read ports, data one cycle after the request
    input  logic                            i_rd_bank,
    input  logic         [   FRZ_ROW_W-1:0] i_frz_row,
    output logic         [FRZ_ROW_BITS-1:0] o_frz_bits,
    input  logic         [      ROLE_W-1:0] i_role_idx,
    output role_window_t                    o_roles,
    input  logic         [      NODE_W-1:0] i_node_idx,
    output node_class_e                     o_node_class,
    output logic         [       CRC_W-1:0] o_crc_init,

    input logic [BANKS-1:0] i_bank_gate_en
);

  localparam int LANES = FRZ_ROW_BITS;
  localparam int LANE_W = $clog2(LANES);
  localparam int QUAD = 4;
  localparam int QUADS = LANES / QUAD;
  localparam int QUAD_PREFIX_W = $clog2(QUAD);
  localparam int QUAD_COUNT_W = $clog2(QUAD + 1);
  localparam int STREAM_CYCLES = NMAX / LANES;
  localparam int CYCLE_W = $clog2(STREAM_CYCLES);
  localparam int LANE_COUNT_W = LANE_W + 1;
  localparam int IL_LEN = 164;
  localparam int IL_W = 8;
  localparam int IL_CYCLES = (IL_LEN + LANES - 1) / LANES;
  // below NMAX 256 the pattern stream outlasts the reliability stream
  localparam int ISSUE_CYCLES = (STREAM_CYCLES > IL_CYCLES) ? STREAM_CYCLES : IL_CYCLES;
  localparam int ISSUE_W = $clog2(ISSUE_CYCLES + 1);
  localparam int ROLE_ROWS = (K_MAX + LANES - 1) / LANES;
  localparam int ROLE_ROW_W = $clog2(ROLE_ROWS);
  localparam int SUB_BLOCKS = 32;
  localparam int SUB_BLOCK_W = $clog2(SUB_BLOCKS);
  localparam int POS_W = E_W + 2;
  localparam int TIMER_W = 8;
  localparam int BUILD_CYCLES_MAX = 128;

  // constant and repeated bits of the prefix counts, the pattern lanes and the split flags, which
  // synthesis removes from the build datapath
  localparam int MERGED_BUILD_BITS = 116;

  // nodes below CLASS_SPLIT are classified one cycle after the others
  localparam int CLASS_SPLIT = 16;

  // flags of nodes CLASS_SPLIT to 2 CLASS_SPLIT - 1, which the classifier holds on the build
  // datapath clock
  localparam int SPLIT_FLAG_BITS = CLASS_SPLIT * $bits(node_flags_t);

  typedef enum logic [2:0] {
    S_IDLE,
    S_BUILD,
    S_CLASS_LOW,
    S_CLASS_HIGH,
    S_DONE
  } state_e;

  typedef logic [LEAF_W-1:0] leaf_table_t[NMAX];
  typedef logic [LANES-1:0][STREAM_CYCLES-1:0][LEAF_W-1:0] lane_table_t;
  typedef logic [SUB_BLOCK_W-1:0] block_table_t[SUB_BLOCKS];

  // reliability sequence restricted to the positions below NMAX, in sequence order
  function automatic leaf_table_t reliability_order();
    leaf_table_t order;
    int count;
    count = 0;
    for (int r = 0; r < $size(ht_tables_pkg::REL_SEQ); r++) begin
      if (int'(ht_tables_pkg::REL_SEQ[r]) < NMAX) begin
        order[count] = LEAF_W'(ht_tables_pkg::REL_SEQ[r]);
        count++;
      end
    end
    return order;
  endfunction

  localparam leaf_table_t REL_ORDER = reliability_order();

  // stream slot 16 c + j of every position, streamed as lane j of cycle c
  function automatic leaf_table_t stream_slots();
    leaf_table_t slots;
    for (int r = 0; r < NMAX; r++) begin
      slots[REL_ORDER[r]] = LEAF_W'(NMAX - 1 - r);
    end
    return slots;
  endfunction

  // lane j of stream cycle c carries REL_ORDER[NMAX - 1 - 16 c - j]
  function automatic lane_table_t lane_streams();
    lane_table_t streams;
    for (int j = 0; j < LANES; j++) begin
      for (int c = 0; c < STREAM_CYCLES; c++) begin
        streams[j][c] = REL_ORDER[NMAX-1-LANES*c-j];
      end
    end
    return streams;
  endfunction

  function automatic block_table_t subblock_inverse();
    block_table_t inverse;
    for (int i = 0; i < SUB_BLOCKS; i++) begin
      inverse[ht_tables_pkg::SUBBLOCK_PATTERN[i]] = SUB_BLOCK_W'(i);
    end
    return inverse;
  endfunction

  localparam leaf_table_t STREAM_SLOT = stream_slots();
  localparam lane_table_t LANE_STREAM = lane_streams();
  localparam block_table_t SUBBLOCK_INV = subblock_inverse();

  // bits of p1_pos_r that synthesis removes as constant or repeated
  function automatic int stream_merged_bits();
    logic [LANES*LEAF_W-1:0][STREAM_CYCLES-1:0] columns;
    int merged;
    for (int i = 0; i < LANES * LEAF_W; i++) begin
      for (int c = 0; c < STREAM_CYCLES; c++) columns[i][c] = LANE_STREAM[i/LEAF_W][c][i%LEAF_W];
    end
    merged = 0;
    for (int i = 0; i < LANES * LEAF_W; i++) begin
      logic repeated;
      repeated = (columns[i] == '0) || (columns[i] == '1);
      for (int k = 0; k < i; k++) repeated |= (columns[k] == columns[i]);
      merged += int'(repeated);
    end
    return merged;
  endfunction

  localparam int STREAM_MERGED_BITS = stream_merged_bits();

  // exclusive prefix count inside each quad of lanes
  function automatic logic [LANES-1:0][QUAD_PREFIX_W-1:0] quad_prefix(input logic [LANES-1:0] bits);
    logic [LANES-1:0][QUAD_PREFIX_W-1:0] prefix;
    for (int q = 0; q < QUADS; q++) begin
      prefix[QUAD*q] = '0;
      for (int m = 1; m < QUAD; m++) begin
        prefix[QUAD*q+m] = prefix[QUAD*q+m-1] + QUAD_PREFIX_W'(bits[QUAD*q+m-1]);
      end
    end
    return prefix;
  endfunction

  function automatic logic [QUADS-1:0][QUAD_COUNT_W-1:0] quad_count(input logic [LANES-1:0] bits);
    logic [QUADS-1:0][QUAD_COUNT_W-1:0] count;
    for (int q = 0; q < QUADS; q++) begin
      count[q] = '0;
      for (int m = 0; m < QUAD; m++) count[q] += QUAD_COUNT_W'(bits[QUAD*q+m]);
    end
    return count;
  endfunction

  // control
  state_e state_r;
  logic [TIMER_W-1:0] timer_r;
  logic [ISSUE_W-1:0] issue_r;
  code_t code_r;
  logic bank_r;
  logic tag_hit;
  logic [BANKS-1:0] tag_valid_r;
  logic [BANKS-1:0][K_W-1:0] tag_k_r;
  logic [BANKS-1:0][E_W-1:0] tag_e_r;
  logic build_fire;
  logic init_en;
  logic issuing;
  logic issue_valid;
  logic role_issue_valid;
  logic pipe_busy;
  logic work_clk;

  // limits of the pre-frozen set and of the interleaver pattern
  logic [POS_W-1:0] n_full;
  logic [POS_W-1:0] low_limit_a;
  logic [POS_W-1:0] low_limit_b;
  logic [POS_W-1:0] punct_limit_r;
  logic [POS_W-1:0] low_limit_r;
  logic [IL_W-1:0] il_limit_r;

  // reliability stream
  logic [LANES-1:0][LEAF_W-1:0] stream_pos;
  logic p1_valid_r;
  logic [CYCLE_W-1:0] p1_cycle_r;
  logic [LANES-1:0][LEAF_W-1:0] p1_pos_r;
  logic p2_valid_r;
  logic [CYCLE_W-1:0] p2_cycle_r;
  logic [LANES-1:0][LEAF_W-1:0] p2_jinv_r;
  logic [LANES-1:0] p2_in_n_r;
  logic [LANES-1:0] p2_below_r;
  logic p3_valid_r;
  logic [CYCLE_W-1:0] p3_cycle_r;
  logic [LANES-1:0] p3_ok_r;
  logic p4_valid_r;
  logic [CYCLE_W-1:0] p4_cycle_r;
  logic [LANES-1:0] p4_ok_r;
  logic [LANES-1:0][QUAD_PREFIX_W-1:0] p4_prefix_r;
  logic [QUADS-1:0][QUAD_COUNT_W-1:0] p4_count_r;
  logic p5_valid_r;
  logic [CYCLE_W-1:0] p5_cycle_r;
  logic [LANES-1:0] p5_ok_r;
  logic [LANES-1:0][LANE_W-1:0] p5_prefix_r;
  logic [LANE_COUNT_W-1:0] p5_total_r;
  logic [K_W-1:0] left_r;
  logic [LANES-1:0] pick;
  logic [STREAM_CYCLES-1:0] pick_cycle;
  logic [NMAX-1:0] info_set;

  // interleaver pattern stream
  logic r1_valid_r;
  logic [LANES-1:0][IL_W-1:0] r1_il_r;
  logic [LANES-1:0] r1_ok_r;
  logic r2_valid_r;
  logic [LANES-1:0] r2_keep_r;
  logic [LANES-1:0][ROLE_W-1:0] r2_role_r;
  logic r3_valid_r;
  logic [LANES-1:0] r3_keep_r;
  logic [LANES-1:0][ROLE_W-1:0] r3_role_r;
  logic [LANES-1:0][QUAD_PREFIX_W-1:0] r3_prefix_r;
  logic [QUADS-1:0][QUAD_COUNT_W-1:0] r3_count_r;
  logic r4_valid_r;
  logic [LANES-1:0] r4_keep_r;
  logic [LANES-1:0][ROLE_W-1:0] r4_role_r;
  logic [LANES-1:0][LANE_W-1:0] r4_prefix_r;
  logic [LANE_COUNT_W-1:0] r4_total_r;
  logic [K_W-1:0] role_base_r;
  logic [LANES-1:0][ROLE_W-1:0] role_rot;
  logic [LANE_W:0] role_end;
  logic r5_valid_r;
  logic [ROLE_ROW_W-1:0] r5_row_r;
  logic [LANES-1:0][ROLE_W-1:0] r5_rot_r;
  logic [LANES-1:0] r5_low_mask_r;
  logic [LANES-1:0] r5_high_mask_r;

  // node classes
  logic class_low;
  logic class_high;

  // bank storage
  logic [BANKS-1:0][NMAX-1:0] bank_frozen;
  logic [BANKS-1:0][K_MAX-1:0][ROLE_W-1:0] bank_role;
  logic [BANKS-1:0][CRC_W-1:0] bank_crc_init;
  logic [BANKS-1:0][N_LOG_W-1:0] bank_n_log;

  // read ports
  logic [NMAX-1:0] rd_frozen;
  logic [N_LOG_W-1:0] rd_n_log;
  logic [2*LANES-1:0][ROLE_W-1:0] role_window;
  logic rd_is_leaf;
  logic [LEAF_W-1:0] rd_leaf;
  node_class_e table_class;
  node_class_e rd_class;
  logic [FRZ_ROW_BITS-1:0] frz_bits_r;
  role_window_t roles_r;
  node_class_e node_class_r;

  // build control
  assign o_build_ready = (state_r == S_IDLE);
  assign o_done_valid = (state_r == S_DONE);
  assign build_fire = i_build_valid && o_build_ready;
  assign tag_hit = tag_valid_r[i_build_bank] && tag_k_r[i_build_bank] == i_build_code.k &&
      tag_e_r[i_build_bank] == i_build_code.e;
  assign init_en = (state_r == S_BUILD) && (issue_r == '0);
  assign issuing = (state_r == S_BUILD) && (issue_r < ISSUE_W'(ISSUE_CYCLES));
  assign issue_valid = (state_r == S_BUILD) && (issue_r < ISSUE_W'(STREAM_CYCLES));
  assign role_issue_valid = (state_r == S_BUILD) && (issue_r < ISSUE_W'(IL_CYCLES));
  assign pipe_busy = p1_valid_r || p2_valid_r || p3_valid_r || p4_valid_r || p5_valid_r ||
      r1_valid_r || r2_valid_r || r3_valid_r || r4_valid_r || r5_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      issue_r <= '0;
      timer_r <= '0;
      tag_valid_r <= '0;
    end else begin
      unique case (state_r)
        S_IDLE: begin
          timer_r <= '0;
          if (build_fire) begin
            issue_r <= '0;
            state_r <= tag_hit ? S_DONE : S_BUILD;
            if (!tag_hit) tag_valid_r[i_build_bank] <= 1'b0;
          end
        end
        S_BUILD: begin
          timer_r <= timer_r + 1'b1;
          if (issuing) issue_r <= issue_r + 1'b1;
          else if (!pipe_busy) state_r <= S_CLASS_LOW;
        end
        S_CLASS_LOW: begin
          timer_r <= timer_r + 1'b1;
          state_r <= S_CLASS_HIGH;
        end
        S_CLASS_HIGH: begin
          timer_r <= timer_r + 1'b1;
          tag_valid_r[bank_r] <= 1'b1;
          state_r <= S_DONE;
        end
        S_DONE: begin
          if (i_done_ready) state_r <= S_IDLE;
        end
        default: state_r <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_r <= '0;
      bank_r <= 1'b0;
    end else if (build_fire) begin
      code_r <= i_build_code;
      bank_r <= i_build_bank;
    end
    if (state_r == S_CLASS_HIGH) begin
      tag_k_r[bank_r] <= code_r.k;
      tag_e_r[bank_r] <= code_r.e;
    end
  end

  // build datapath, clocked only while a build runs
  // synthesis also merges bits of p1_pos_r (none at NMAX 512, one at NMAX 256)
  ht_clkgate #(
      .FLOPS($bits(
          {
            punct_limit_r,
            low_limit_r,
            il_limit_r,
            p1_cycle_r,
            p1_pos_r,
            p2_cycle_r,
            p2_jinv_r,
            p2_in_n_r,
            p2_below_r,
            p3_cycle_r,
            p3_ok_r,
            p4_cycle_r,
            p4_ok_r,
            p4_prefix_r,
            p4_count_r,
            p5_cycle_r,
            p5_ok_r,
            p5_prefix_r,
            p5_total_r,
            left_r,
            r1_ok_r,
            r1_il_r,
            r2_keep_r,
            r2_role_r,
            r3_keep_r,
            r3_role_r,
            r3_prefix_r,
            r3_count_r,
            r4_keep_r,
            r4_role_r,
            r4_prefix_r,
            r4_total_r,
            role_base_r,
            r5_row_r,
            r5_rot_r,
            r5_low_mask_r,
            r5_high_mask_r
          }
      ) + SPLIT_FLAG_BITS - MERGED_BUILD_BITS - STREAM_MERGED_BITS)
  ) u_work_gate (
      .i_clk (i_clk),
      .i_en  (state_r != S_IDLE),
      .o_gclk(work_clk)
  );

  // limits, ready one cycle after the build starts
  assign n_full = POS_W'(1) << code_r.n_log;
  assign low_limit_a = ((n_full + (n_full << 1)) >> 2) - (POS_W'(code_r.e) >> 1);
  assign low_limit_b = ((n_full + (n_full << 3)) >> 4) - (POS_W'(code_r.e) >> 2);

  always_ff @(posedge work_clk) begin
    if (init_en) begin
      punct_limit_r <= n_full - POS_W'(code_r.e);
      low_limit_r <= ((POS_W'(code_r.e) << 2) >= n_full + (n_full << 1)) ? low_limit_a :
          low_limit_b;
      il_limit_r <= IL_W'(IL_LEN) - IL_W'(code_r.k);
    end
  end

  // reliability stream, most reliable first
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      stream_pos[j] = LANE_STREAM[j][CYCLE_W'(issue_r)];
    end
  end

  // pre-frozen filter
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
      p2_valid_r <= 1'b0;
      p3_valid_r <= 1'b0;
      p4_valid_r <= 1'b0;
      p5_valid_r <= 1'b0;
    end else begin
      p1_valid_r <= issue_valid;
      p2_valid_r <= p1_valid_r;
      p3_valid_r <= p2_valid_r;
      p4_valid_r <= p3_valid_r;
      p5_valid_r <= p4_valid_r;
    end
  end

  always_ff @(posedge work_clk) begin
    logic [N_LOG_W-1:0] shift;
    logic [SUB_BLOCK_W-1:0] block;
    logic [LEAF_W-1:0] offset;
    logic pre_frozen;

    p1_cycle_r <= CYCLE_W'(issue_r);
    p1_pos_r   <= stream_pos;

    shift = code_r.n_log - N_LOG_W'(N_LOG_MIN);
    p2_cycle_r <= p1_cycle_r;
    for (int j = 0; j < LANES; j++) begin
      block  = SUB_BLOCK_W'(p1_pos_r[j] >> shift);
      offset = p1_pos_r[j] & ((LEAF_W'(1) << shift) - 1'b1);
      p2_jinv_r[j]  <= (LEAF_W'(SUBBLOCK_INV[block]) << shift) | offset;
      p2_in_n_r[j]  <= (POS_W'(p1_pos_r[j]) < n_full);
      p2_below_r[j] <= (POS_W'(p1_pos_r[j]) < low_limit_r);
    end

    p3_cycle_r <= p2_cycle_r;
    for (int j = 0; j < LANES; j++) begin
      unique case (code_r.mode)
        RM_PUNCTURE: pre_frozen = (POS_W'(p2_jinv_r[j]) < punct_limit_r) || p2_below_r[j];
        RM_SHORTEN: pre_frozen = (POS_W'(p2_jinv_r[j]) >= POS_W'(code_r.e));
        default: pre_frozen = 1'b0;
      endcase
      p3_ok_r[j] <= p2_in_n_r[j] && !pre_frozen;
    end

    p4_cycle_r <= p3_cycle_r;
    p4_ok_r <= p3_ok_r;
    p4_prefix_r <= quad_prefix(p3_ok_r);
    p4_count_r <= quad_count(p3_ok_r);
  end

  // prefix count over the sixteen lanes
  always_ff @(posedge work_clk) begin
    logic [LANE_COUNT_W-1:0] quad_base;
    p5_cycle_r <= p4_cycle_r;
    p5_ok_r <= p4_ok_r;
    quad_base = '0;
    for (int q = 0; q < QUADS; q++) begin
      for (int m = 0; m < QUAD; m++) begin
        p5_prefix_r[QUAD*q+m] <= LANE_W'(quad_base) + LANE_W'(p4_prefix_r[QUAD*q+m]);
      end
      quad_base = quad_base + LANE_COUNT_W'(p4_count_r[q]);
    end
    p5_total_r <= quad_base;
  end

  // the first K surviving positions carry information
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      pick[j] = p5_valid_r && p5_ok_r[j] && (K_W'(p5_prefix_r[j]) < left_r);
    end
    pick_cycle = '0;
    pick_cycle[p5_cycle_r] = p5_valid_r;
    for (int i = 0; i < NMAX; i++) begin
      info_set[i] = pick_cycle[STREAM_SLOT[i][LEAF_W-1:LANE_W]] && pick[STREAM_SLOT[i][LANE_W-1:0]];
    end
  end

  always_ff @(posedge work_clk) begin
    if (init_en) left_r <= code_r.k;
    else if (p5_valid_r) left_r <= (K_W'(p5_total_r) >= left_r) ? '0 : left_r - K_W'(p5_total_r);
  end

  // interleaver pattern, entries from 164 - K on in pattern order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= 1'b0;
      r2_valid_r <= 1'b0;
      r3_valid_r <= 1'b0;
      r4_valid_r <= 1'b0;
      r5_valid_r <= 1'b0;
    end else begin
      r1_valid_r <= role_issue_valid;
      r2_valid_r <= r1_valid_r;
      r3_valid_r <= r2_valid_r;
      r4_valid_r <= r3_valid_r;
      r5_valid_r <= r4_valid_r;
    end
  end

  always_ff @(posedge work_clk) begin
    logic [IL_W-1:0] il_index;
    logic [LANE_COUNT_W-1:0] quad_base;

    for (int j = 0; j < LANES; j++) begin
      il_index = IL_W'({issue_r, LANE_W'(j)});
      r1_ok_r[j] <= (il_index < IL_W'(IL_LEN));
      r1_il_r[j] <= (il_index < IL_W'(IL_LEN)) ? ht_tables_pkg::IL_PATTERN[il_index] : '0;
    end

    for (int j = 0; j < LANES; j++) begin
      r2_keep_r[j] <= r1_ok_r[j] && (r1_il_r[j] >= il_limit_r);
      r2_role_r[j] <= ROLE_W'(r1_il_r[j] - il_limit_r);
    end

    r3_keep_r   <= r2_keep_r;
    r3_role_r   <= r2_role_r;
    r3_prefix_r <= quad_prefix(r2_keep_r);
    r3_count_r  <= quad_count(r2_keep_r);

    r4_keep_r   <= r3_keep_r;
    r4_role_r   <= r3_role_r;
    quad_base = '0;
    for (int q = 0; q < QUADS; q++) begin
      for (int m = 0; m < QUAD; m++) begin
        r4_prefix_r[QUAD*q+m] <= LANE_W'(quad_base) + LANE_W'(r3_prefix_r[QUAD*q+m]);
      end
      quad_base = quad_base + LANE_COUNT_W'(r3_count_r[q]);
    end
    r4_total_r <= quad_base;
  end

  // compact the kept entries and rotate them onto the next free role slots
  always_comb begin
    logic [LANE_W-1:0] target;
    role_rot = '0;
    for (int j = 0; j < LANES; j++) begin
      target = LANE_W'(role_base_r) + r4_prefix_r[j];
      if (r4_keep_r[j]) role_rot[target] = r4_role_r[j];
    end
    role_end = (LANE_W + 1)'(role_base_r[LANE_W-1:0]) + (LANE_W + 1)'(r4_total_r);
  end

  always_ff @(posedge work_clk) begin
    if (init_en) role_base_r <= '0;
    else if (r4_valid_r) role_base_r <= role_base_r + K_W'(r4_total_r);
  end

  always_ff @(posedge work_clk) begin
    r5_row_r <= ROLE_ROW_W'(role_base_r >> LANE_W);
    r5_rot_r <= role_rot;
    for (int l = 0; l < LANES; l++) begin
      r5_low_mask_r[l]  <= (LANE_W'(l) >= role_base_r[LANE_W-1:0]) && ((LANE_W + 1)'(l) < role_end);
      r5_high_mask_r[l] <= ((LANE_W + 1)'(l + LANES) < role_end);
    end
  end

  // node classes, over the frozen mask of the bank being built
  assign class_low  = (state_r == S_CLASS_LOW);
  assign class_high = (state_r == S_CLASS_HIGH);

  ht_frozen_class #(
      .CLASS_SPLIT(CLASS_SPLIT)
  ) u_class (
      .i_clk         (i_clk),
      .i_work_clk    (work_clk),
      .i_bank        (bank_r),
      .i_bank_gate_en(i_bank_gate_en),
      .i_n_log       (code_r.n_log),
      .i_frozen      (bank_frozen[bank_r]),
      .i_class_low   (class_low),
      .i_class_high  (class_high),
      .i_rd_bank     (i_rd_bank),
      .i_rd_node     (LEAF_W'(i_node_idx)),
      .o_rd_class    (table_class)
  );

  // frozen and role tables in gated flops, a gate for each part that a build writes at its own time
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic build_here;
    logic frozen_clk;
    logic role_clk;
    logic [NMAX-1:0] frozen_r;
    logic [K_MAX-1:0][ROLE_W-1:0] role_r;
    logic [CRC_W-1:0] crc_init_r;
    logic [N_LOG_W-1:0] n_log_r;

    assign build_here = (bank_r == 1'(b));

    // positions are picked only in the cycles of the last stream stage
    ht_clkgate #(
        .FLOPS($bits({frozen_r, crc_init_r, n_log_r}))
    ) u_frozen_gate (
        .i_clk (i_clk),
        .i_en  (i_bank_gate_en[b] & build_here & (init_en | p5_valid_r)),
        .o_gclk(frozen_clk)
    );

    ht_clkgate #(
        .FLOPS($bits(role_r))
    ) u_role_gate (
        .i_clk (i_clk),
        .i_en  (i_bank_gate_en[b] & build_here & r5_valid_r),
        .o_gclk(role_clk)
    );

    always_ff @(posedge frozen_clk) begin
      if (init_en) begin
        frozen_r <= '1;
        crc_init_r <= CRC_INITS[code_r.a];
        n_log_r <= code_r.n_log;
      end else begin
        frozen_r <= frozen_r & ~info_set;
      end
    end

    always_ff @(posedge role_clk) begin
      for (int r = 0; r < ROLE_ROWS; r++) begin
        for (int l = 0; l < LANES; l++) begin
          if (r * LANES + l < K_MAX) begin
            if ((r5_row_r == ROLE_ROW_W'(r) && r5_low_mask_r[l]) ||
                (r5_row_r + 1'b1 == ROLE_ROW_W'(r) && r5_high_mask_r[l])) begin
              role_r[r*LANES+l] <= r5_rot_r[l];
            end
          end
        end
      end
    end

    assign bank_frozen[b] = frozen_r;
    assign bank_role[b] = role_r;
    assign bank_crc_init[b] = crc_init_r;
    assign bank_n_log[b] = n_log_r;
  end

  // read ports
  assign rd_frozen  = bank_frozen[i_rd_bank];
  assign rd_n_log   = bank_n_log[i_rd_bank];
  assign o_crc_init = bank_crc_init[i_rd_bank];

  always_comb begin
    logic [ROLE_ROW_W:0] row;
    row = (ROLE_ROW_W + 1)'(i_role_idx >> LANE_W);
    for (int m = 0; m < 2 * LANES; m++) begin
      logic [K_W:0] slot;
      slot = (K_W + 1)'({row, LANE_W'(0)}) + (K_W + 1)'(m);
      role_window[m] = (slot < (K_W + 1)'(K_MAX)) ? bank_role[i_rd_bank][K_W'(slot)] : '0;
    end
  end

  assign rd_is_leaf = (i_node_idx >> rd_n_log) != '0;
  assign rd_leaf = LEAF_W'(i_node_idx) & ((LEAF_W'(1) << rd_n_log) - 1'b1);
  assign rd_class = rd_is_leaf ? (rd_frozen[rd_leaf] ? NODE_RATE0 : NODE_RATE1) : table_class;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frz_bits_r <= '0;
      roles_r <= '0;
      node_class_r <= NODE_GENERAL;
    end else begin
      frz_bits_r <= rd_frozen[i_frz_row*FRZ_ROW_BITS+:FRZ_ROW_BITS];
      for (int i = 0; i < ROLE_WINDOW; i++) begin
        roles_r[i] <= role_window[(LANE_W+1)'(i_role_idx[LANE_W-1:0])+(LANE_W+1)'(i)];
      end
      node_class_r <= rd_class;
    end
  end

  assign o_frz_bits = frz_bits_r;
  assign o_roles = roles_r;
  assign o_node_class = node_class_r;

`ifndef SYNTHESIS
  // assertions
  logic [N_LOG_W-1:0] expected_n_log;
  rm_mode_e expected_mode;
  logic build_code_ok;
  logic build_wait;
  logic [$bits(code_t)+1:0] build_request;

  assign build_wait = i_build_valid && !o_build_ready;
  assign build_request = {i_build_valid, i_build_code, i_build_bank};
  assign expected_n_log = mother_n_log(i_build_code.k, i_build_code.e);
  assign expected_mode = rm_mode(i_build_code.k, i_build_code.e, i_build_code.n_log);
  assign build_code_ok = i_build_code.k == K_W'(i_build_code.a) + K_W'(CRC_W) &&
      i_build_code.n_log == expected_n_log && i_build_code.mode == expected_mode;

  a_done_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done_valid && !i_done_ready |=> o_done_valid);

  a_build_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) timer_r < TIMER_W'(BUILD_CYCLES_MAX));

  a_gate_on_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {S_BUILD, S_CLASS_LOW, S_CLASS_HIGH} |-> i_bank_gate_en[bank_r]);

  a_code_rules :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_build_valid |-> build_code_ok);

  a_build_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) build_wait |=> $stable(build_request));

  a_k_positions :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == S_CLASS_LOW |-> left_r == '0);

  a_k_roles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_CLASS_LOW |-> role_base_r == code_r.k);
`endif

endmodule
