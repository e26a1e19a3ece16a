module ht_ratercv
  import ht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // candidate start
    input  logic  i_start_valid,
    output logic  o_start_ready,
    input  code_t i_start_code,
    input  logic  i_start_bank,

    // chunks of the candidate, 7 per cce
    input  logic               i_llr_valid,
    output logic               o_llr_ready,
    input  logic [CHUNK_W-1:0] i_llr_data,
    input  logic               i_llr_error,

    // bank written
    output logic            o_done_valid,
    input  logic            i_done_ready,
    output logic            o_done_error,
    output logic [MU_W-1:0] o_done_mu,

    // decoder read port, data one cycle after the request
    input  logic                                                    i_rd_en,
    input  logic                                                    i_rd_bank,
    input  logic [BANK_READ_ROWS-1:0][   BANK_ROW_W-1:0]            i_rd_row,
    output logic [BANK_READ_ROWS-1:0][BANK_ROW_LLRS-1:0][LLR_W-1:0] o_rd_data,

    input logic [BANKS-1:0] i_bank_gate_en
);

  localparam int LANES = CHUNK_LLRS;
  localparam int LANE_W = $clog2(LANES);
  localparam int GROUPS = NMAX / LANES;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int SUB_BLOCKS = 32;
  localparam int SUB_BLOCK_W = $clog2(SUB_BLOCKS);
  localparam int POS_W = NMAX_LOG + 1;
  localparam int CHUNK_COUNT_W = $clog2(CCE_CHUNKS);
  // dci codes start at N = 128, clamped to NMAX like the largest
  localparam int N_LOG_LOW = (NMAX_LOG < 7) ? NMAX_LOG : 7;
  localparam int SIZES = NMAX_LOG - N_LOG_LOW + 1;
  localparam int FIRST_RUNS = LANES * SUB_BLOCKS / NMAX;
  localparam int RUNS = FIRST_RUNS * ((1 << SIZES) - 1);
  localparam int RUN_OFFSET_W = NMAX_LOG - SUB_BLOCK_W;
  localparam int ROW_ENTRY_W = $clog2(BANK_ROW_LLRS);
  localparam logic [LLR_W-1:0] LLR_SHORTENED = LLR_W'(LLR_MAX);
  localparam logic [LLR_IN_W-1:0] LLR_IN_MIN = {1'b1, {(LLR_IN_W - 1) {1'b0}}};
  localparam int MAG_W = LLR_IN_W - 1;
  localparam int QUAD = 4;
  localparam int QUADS = LANES / QUAD;
  localparam int QUAD_W = MAG_W + $clog2(QUAD);
  localparam int CHUNK_SUM_W = MAG_W + LANE_W;
  localparam int CHAN_SUM_W = MAG_W + E_W;
  localparam int MU_SHIFT_W = 4;
  localparam logic [MU_SHIFT_W-1:0] E_LOG_L1 = MU_SHIFT_W'($clog2(CCE_LLRS));

  // repeated upper bits of the llr stages, which synthesis removes
  localparam int MERGED_LLR_BITS = 96;

  typedef enum logic [1:0] {
    S_IDLE,
    S_RUN,
    S_DRAIN,
    S_DONE
  } state_e;

  typedef logic [LANES-1:0][LLR_W-1:0] group_t;

  // runs of one group at the size-th largest N, and where they sit among the RUNS addresses
  function automatic int size_runs(input int size);
    return FIRST_RUNS << size;
  endfunction

  function automatic int size_first_run(input int size);
    return FIRST_RUNS * ((1 << size) - 1);
  endfunction

  function automatic int run_length(input int size);
    return LANES / size_runs(size);
  endfunction

  // address bits that equal another one, or a constant, for every group
  // synthesis keeps one flop of each set, and the count depends on NMAX
  function automatic int repeated_block_bits();
    logic [RUNS*SUB_BLOCK_W-1:0][GROUPS-1:0] kept;
    int kept_count;
    int repeated;
    kept_count = 0;
    repeated   = 0;
    for (int s = 0; s < SIZES; s++) begin
      for (int r = 0; r < size_runs(s); r++) begin
        for (int b = 0; b < SUB_BLOCK_W; b++) begin
          logic [GROUPS-1:0] column;
          logic found;
          for (int g = 0; g < GROUPS; g++) begin
            column[g] = ht_tables_pkg::SUBBLOCK_PATTERN[(g*size_runs(s)+r)%SUB_BLOCKS][b];
          end
          found = (column == '0) || (column == '1);
          for (int i = 0; i < kept_count; i++) found = found || (kept[i] == column);
          if (found) begin
            repeated++;
          end else begin
            kept[kept_count] = column;
            kept_count++;
          end
        end
      end
    end
    return repeated;
  endfunction

  function automatic logic [LLR_W-1:0] sat_add(input logic [LLR_W-1:0] a,
                                               input logic [LLR_W-1:0] b);
    logic signed [LLR_W:0] sum;
    sum = $signed({a[LLR_W-1], a}) + $signed({b[LLR_W-1], b});
    if (sum > (LLR_W + 1)'(LLR_MAX)) return LLR_W'(LLR_MAX);
    if (sum < -(LLR_W + 1)'(LLR_MAX)) return LLR_W'(-LLR_MAX);
    return sum[LLR_W-1:0];
  endfunction

  // control
  state_e state_r;
  logic bank_r;
  rm_mode_e mode_r;
  logic [N_LOG_W-1:0] n_log_r;
  logic [E_W-1:0] left_r;
  logic [CHUNK_COUNT_W-1:0] chunk_r;
  logic [POS_W-1:0] pos_r;
  logic wrap_r;
  logic error_r;
  logic init_r;
  logic [LLR_W-1:0] fill_r;
  logic start_fire;
  logic chunk_fire;
  logic chunk_full;
  logic [LANE_W:0] chunk_llrs;
  logic chunk_last;
  logic [POS_W-1:0] pos_sum;
  logic [POS_W-1:0] pos_mask;
  logic pipe_busy;
  logic work_clk;
  group_t chunk_llr;

  // sum of the channel magnitudes of the candidate, in fours, then by chunk
  logic [MU_SHIFT_W-1:0] mu_shift_r;
  logic e1_valid_r;
  logic [QUADS-1:0][QUAD_W-1:0] e1_quad_r;
  logic e2_valid_r;
  logic [CHUNK_SUM_W-1:0] e2_chunk_r;
  logic [CHAN_SUM_W-1:0] chan_sum_r;

  // input register
  logic a_valid_r;
  group_t a_llr_r;
  logic [NMAX_LOG-1:0] a_pos_r;
  logic a_add_r;
  logic a_full_r;
  logic a_last_r;

  // realigner
  logic [LANE_W-1:0] phase;
  logic [GROUP_W-1:0] group;
  logic [LANE_W:0] chunk_end;
  logic group_complete;
  logic [GROUP_W-1:0] next_group;
  logic next_wraps;
  group_t rotated;
  group_t acc_r;
  logic flush_r;
  logic [GROUP_W-1:0] flush_group_r;
  logic flush_add_r;
  logic b_valid_r;
  logic [GROUP_W-1:0] b_group_r;
  logic b_add_r;
  group_t b_llr_r;

  // sub-block addresses
  logic c_valid_r;
  logic c_add_r;
  group_t c_llr_r;
  logic [RUNS-1:0][SUB_BLOCK_W-1:0] c_block_r;

  // read for combining, then write
  logic d_valid_r;
  logic d_add_r;
  group_t d_llr_r;
  group_t d_old_r;
  logic [RUNS-1:0][SUB_BLOCK_W-1:0] d_block_r;
  logic [SIZES-1:0] size_sel;
  group_t write_llr;
  logic [NMAX-1:0] write_en;
  logic [NMAX-1:0][LLR_W-1:0] write_data;

  // banks
  logic [BANKS-1:0][NMAX-1:0][LLR_W-1:0] bank_llr;
  logic rd_clk;
  logic [BANK_READ_ROWS-1:0][BANK_ROW_LLRS-1:0][LLR_W-1:0] rd_data_r;

  // start and chunk intake
  assign o_start_ready = (state_r == S_IDLE);
  assign o_llr_ready = (state_r == S_RUN);
  assign o_done_valid = (state_r == S_DONE);
  assign o_done_error = error_r;
  assign start_fire = i_start_valid && o_start_ready;
  assign chunk_fire = i_llr_valid && o_llr_ready;
  assign chunk_full = (chunk_r != CHUNK_COUNT_W'(CCE_CHUNKS - 1));
  assign chunk_llrs = chunk_full ? (LANE_W + 1)'(CHUNK_LLRS) : (LANE_W + 1)'(LAST_CHUNK_LLRS);
  assign chunk_last = (left_r == E_W'(chunk_llrs));
  assign pos_mask = (POS_W'(1) << n_log_r) - 1'b1;
  assign pos_sum = pos_r + POS_W'(chunk_llrs);
  assign pipe_busy = a_valid_r || flush_r || b_valid_r || c_valid_r || d_valid_r || e1_valid_r
      || e2_valid_r;

  // the 6-bit value -32 is read as -31
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      logic [LLR_IN_W-1:0] raw;
      raw = i_llr_data[j*LLR_IN_W+:LLR_IN_W];
      if (raw == LLR_IN_MIN) raw = raw + 1'b1;
      chunk_llr[j] = LLR_W'($signed(raw));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      init_r  <= 1'b0;
      error_r <= 1'b0;
    end else begin
      init_r <= start_fire;
      unique case (state_r)
        S_IDLE: begin
          if (start_fire) begin
            state_r <= S_RUN;
            error_r <= 1'b0;
          end
        end
        S_RUN: begin
          if (chunk_fire) begin
            error_r <= error_r || i_llr_error;
            if (chunk_last) state_r <= S_DRAIN;
          end
        end
        S_DRAIN: begin
          if (!pipe_busy) state_r <= S_DONE;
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
      bank_r  <= 1'b0;
      mode_r  <= RM_REPEAT;
      n_log_r <= '0;
      fill_r  <= '0;
      left_r  <= '0;
      chunk_r <= '0;
      wrap_r  <= 1'b0;
      pos_r   <= '0;
    end else if (start_fire) begin
      bank_r  <= i_start_bank;
      mode_r  <= i_start_code.mode;
      n_log_r <= i_start_code.n_log;
      fill_r  <= (i_start_code.mode == RM_SHORTEN) ? LLR_SHORTENED : '0;
      left_r  <= i_start_code.e;
      chunk_r <= '0;
      wrap_r  <= 1'b0;
      if (i_start_code.mode == RM_PUNCTURE) begin
        pos_r <= POS_W'((E_W'(1) << i_start_code.n_log) - i_start_code.e);
      end else begin
        pos_r <= '0;
      end
    end else if (chunk_fire) begin
      left_r  <= left_r - E_W'(chunk_llrs);
      chunk_r <= chunk_full ? chunk_r + 1'b1 : '0;
      pos_r   <= pos_sum & pos_mask;
      wrap_r  <= wrap_r || ((pos_sum >> n_log_r) != '0);
    end
  end

  // recovery datapath, clocked only while a candidate runs
  // synthesis removes the repeated llr bits and the repeated sub-block address bits of both
  // address stages
  ht_clkgate #(
      .FLOPS($bits(
          {
            a_llr_r,
            a_pos_r,
            a_add_r,
            a_full_r,
            a_last_r,
            acc_r,
            flush_group_r,
            flush_add_r,
            b_group_r,
            b_add_r,
            b_llr_r,
            c_add_r,
            c_llr_r,
            c_block_r,
            d_add_r,
            d_llr_r,
            d_old_r,
            d_block_r
          }
      ) - MERGED_LLR_BITS - 2 * repeated_block_bits())
  ) u_work_gate (
      .i_clk (i_clk),
      .i_en  (state_r != S_IDLE),
      .o_gclk(work_clk)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) a_valid_r <= 1'b0;
    else a_valid_r <= chunk_fire;
  end

  always_ff @(posedge work_clk) begin
    if (chunk_fire) begin
      a_llr_r  <= chunk_llr;
      a_pos_r  <= pos_r[NMAX_LOG-1:0];
      a_add_r  <= wrap_r;
      a_full_r <= chunk_full;
      a_last_r <= chunk_last;
    end
  end

  // channel magnitudes, the last four lanes of the last chunk of a cce left out
  // the values are already limited to -31 .. 31
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mu_shift_r <= '0;
      e1_valid_r <= 1'b0;
      e1_quad_r  <= '0;
      e2_valid_r <= 1'b0;
      e2_chunk_r <= '0;
      chan_sum_r <= '0;
    end else begin
      if (start_fire) mu_shift_r <= MU_SHIFT_W'(MU_SHIFT) + ceil_log2(i_start_code.e) - E_LOG_L1;
      e1_valid_r <= a_valid_r;
      e2_valid_r <= e1_valid_r;
      if (a_valid_r) begin
        for (int q = 0; q < QUADS; q++) begin
          logic [QUAD-1:0][MAG_W-1:0] mag;
          for (int i = 0; i < QUAD; i++) begin
            logic [LLR_W-1:0] llr;
            llr = a_llr_r[q*QUAD+i];
            mag[i] = (a_full_r || q * QUAD + i < LAST_CHUNK_LLRS) ?
                (llr[LLR_W-1] ? MAG_W'(-llr) : llr[MAG_W-1:0]) : '0;
          end
          e1_quad_r[q] <= (QUAD_W'(mag[0]) + QUAD_W'(mag[1])) + (QUAD_W'(mag[2]) + QUAD_W'(mag[3]));
        end
      end
      if (e1_valid_r) begin
        e2_chunk_r <= (CHUNK_SUM_W'(e1_quad_r[0]) + CHUNK_SUM_W'(e1_quad_r[1]))
            + (CHUNK_SUM_W'(e1_quad_r[2]) + CHUNK_SUM_W'(e1_quad_r[3]));
      end
      if (init_r) chan_sum_r <= '0;
      else if (e2_valid_r) chan_sum_r <= chan_sum_r + CHAN_SUM_W'(e2_chunk_r);
    end
  end

  // e is 108 L, so log2 L is the log of the power of two that e rounds up to, less that of 108
  assign o_done_mu = MU_W'(chan_sum_r >> mu_shift_r);

  // realign chunks onto groups of 16 y positions
  assign phase = a_pos_r[LANE_W-1:0];
  assign group = a_pos_r[NMAX_LOG-1:LANE_W];
  assign chunk_end = (LANE_W + 1)'(phase) +
      (a_full_r ? (LANE_W + 1)'(CHUNK_LLRS) : (LANE_W + 1)'(LAST_CHUNK_LLRS));
  assign group_complete = chunk_end[LANE_W];
  assign next_wraps = (group == GROUP_W'(pos_mask >> LANE_W));
  assign next_group = next_wraps ? '0 : group + 1'b1;

  always_comb begin
    for (int l = 0; l < LANES; l++) rotated[l] = a_llr_r[LANE_W'(l)-phase];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r   <= 1'b0;
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= (a_valid_r && group_complete) || flush_r;
      flush_r   <= a_valid_r && a_last_r && (chunk_end[LANE_W-1:0] != '0);
    end
  end

  always_ff @(posedge work_clk) begin
    if (init_r) begin
      acc_r <= {LANES{fill_r}};
    end else if (a_valid_r) begin
      for (int l = 0; l < LANES; l++) begin
        if (group_complete) begin
          acc_r[l] <= ((LANE_W + 1)'(l + LANES) < chunk_end) ? rotated[l] : fill_r;
        end else if (LANE_W'(l) >= phase && (LANE_W + 1)'(l) < chunk_end) begin
          acc_r[l] <= rotated[l];
        end
      end
    end

    if (a_valid_r) begin
      flush_group_r <= group_complete ? next_group : group;
      flush_add_r   <= a_add_r || (group_complete && next_wraps);
    end

    if (flush_r) begin
      b_group_r <= flush_group_r;
      b_add_r   <= flush_add_r;
      b_llr_r   <= acc_r;
    end else begin
      b_group_r <= group;
      b_add_r   <= a_add_r;
      for (int l = 0; l < LANES; l++) b_llr_r[l] <= (LANE_W'(l) >= phase) ? rotated[l] : acc_r[l];
    end
  end

  // bank blocks of the group, runs of N/32 entries for every size
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
      d_valid_r <= 1'b0;
    end else begin
      c_valid_r <= b_valid_r;
      d_valid_r <= c_valid_r;
    end
  end

  always_ff @(posedge work_clk) begin
    c_add_r <= b_add_r;
    c_llr_r <= b_llr_r;
    for (int s = 0; s < SIZES; s++) begin
      for (int r = 0; r < size_runs(s); r++) begin
        c_block_r[size_first_run(s)+r] <= ht_tables_pkg::SUBBLOCK_PATTERN[
            SUB_BLOCK_W'(unsigned'(int'(b_group_r)*size_runs(s)+r))];
      end
    end

    // repetition occurs only at N = NMAX, so the old values are read from the runs of that size
    d_add_r   <= c_add_r;
    d_llr_r   <= c_llr_r;
    d_block_r <= c_block_r;
    for (int j = 0; j < LANES; j++) begin
      d_old_r[j] <= bank_llr[bank_r][{c_block_r[j/run_length(0)], RUN_OFFSET_W'(j%run_length(0))}];
    end
  end

  // n_log values outside the sizes take the smallest
  always_comb begin
    size_sel = SIZES'(1) << (SIZES - 1);
    for (int s = 0; s < SIZES - 1; s++) begin
      if (n_log_r == N_LOG_W'(NMAX_LOG - s)) size_sel = SIZES'(1) << s;
    end
  end

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      write_llr[j] = d_add_r ? sat_add(d_old_r[j], d_llr_r[j]) : d_llr_r[j];
    end

    for (int i = 0; i < NMAX; i++) begin
      write_en[i]   = 1'b0;
      write_data[i] = write_llr[i%LANES];
    end

    for (int s = 0; s < SIZES; s++) begin
      for (int r = 0; r < size_runs(s); r++) begin
        for (int i = 0; i < (NMAX >> s); i++) begin
          logic hit;
          hit = d_block_r[size_first_run(s)+r] == SUB_BLOCK_W'(i / run_length(s));
          if (size_sel[s] && d_valid_r && hit) begin
            write_en[i]   = 1'b1;
            write_data[i] = write_llr[r*run_length(s)+i%run_length(s)];
          end
        end
      end
    end
  end

  // llr banks in gated flops, one gate per slice of LANES entries
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar slice = 0; slice < GROUPS; slice++) begin : g_slice
      logic gclk;
      logic slice_en;
      logic [LANES-1:0][LLR_W-1:0] llr_r;

      assign slice_en = bank_r == 1'(b) && (init_r || write_en[slice*LANES+:LANES] != '0);

      ht_clkgate #(
          .FLOPS($bits(llr_r))
      ) u_gate (
          .i_clk (i_clk),
          .i_en  (i_bank_gate_en[b] & slice_en),
          .o_gclk(gclk)
      );

      always_ff @(posedge gclk) begin
        for (int i = 0; i < LANES; i++) begin
          if (init_r) llr_r[i] <= fill_r;
          else if (write_en[slice*LANES+i]) llr_r[i] <= write_data[slice*LANES+i];
        end
      end

      assign bank_llr[b][slice*LANES+:LANES] = llr_r;
    end
  end

  // read port, clocked only on reads and in reset
  ht_clkgate #(
      .FLOPS($bits(o_rd_data))
  ) u_rd_gate (
      .i_clk (i_clk),
      .i_en  (i_rd_en || !i_rst_n),
      .o_gclk(rd_clk)
  );

  always_ff @(posedge rd_clk) begin
    if (!i_rst_n) begin
      rd_data_r <= '0;
    end else begin
      for (int r = 0; r < BANK_READ_ROWS; r++) begin
        for (int i = 0; i < BANK_ROW_LLRS; i++) begin
          rd_data_r[r][i] <= bank_llr[i_rd_bank][{i_rd_row[r], ROW_ENTRY_W'(i)}];
        end
      end
    end
  end

  assign o_rd_data = rd_data_r;

`ifndef SYNTHESIS
  // assertions
  logic start_wait;
  logic [$bits(code_t):0] start_request;
  logic chunk_wait;
  logic start_size_ok;
  logic start_code_ok;
  logic [N_LOG_W-1:0] expected_n_log;
  rm_mode_e expected_mode;
  logic [CHUNK_W+1:0] chunk_request;
  logic done_wait;
  logic [MU_W:0] done_payload;

  assign start_wait = i_start_valid && !o_start_ready;
  assign start_request = {i_start_code, i_start_bank};
  assign chunk_wait = i_llr_valid && !o_llr_ready;
  assign chunk_request = {i_llr_valid, i_llr_data, i_llr_error};
  assign done_wait = o_done_valid && !i_done_ready;
  assign done_payload = {o_done_error, o_done_mu};
  assign start_size_ok = i_start_code.n_log >= N_LOG_W'(N_LOG_LOW) &&
      i_start_code.n_log <= N_LOG_W'(NMAX_LOG) &&
      (i_start_code.mode != RM_REPEAT || i_start_code.n_log == N_LOG_W'(NMAX_LOG));
  assign expected_n_log = mother_n_log(i_start_code.k, i_start_code.e);
  assign expected_mode = rm_mode(i_start_code.k, i_start_code.e, i_start_code.n_log);
  assign start_code_ok = i_start_code.n_log == expected_n_log && i_start_code.mode == expected_mode;

  a_done_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done_valid && !i_done_ready |=> o_done_valid);

  a_done_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_wait |=> $stable(done_payload));

  a_start_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_wait |=> $stable(start_request));

  a_start_sizes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_valid |-> start_size_ok);

  a_start_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_valid |-> start_code_ok);

  a_chunk_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chunk_wait |=> $stable(chunk_request));

  a_gate_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      init_r || d_valid_r |-> i_bank_gate_en[bank_r]);

  a_combine_hazard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c_valid_r && c_add_r && d_valid_r |-> c_block_r[0] != d_block_r[0]);

  // the channel sum against a plain sum of the chunks as they are taken
  int unsigned chan_shadow_r;

  always_ff @(posedge i_clk) begin
    if (start_fire) begin
      chan_shadow_r <= 0;
    end else if (chunk_fire) begin
      int unsigned sum;
      sum = chan_shadow_r;
      for (int j = 0; j < LANES; j++) begin
        if (chunk_full || j < LAST_CHUNK_LLRS) begin
          sum +=
              unsigned'(chunk_llr[j][LLR_W-1] ? -int'($signed(chunk_llr[j])) : int'(chunk_llr[j]));
        end
      end
      chan_shadow_r <= sum;
    end
  end

  a_mu_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done_valid |-> 32'(chan_sum_r) == chan_shadow_r);

  a_add_only_repeat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      d_valid_r && d_add_r |-> mode_r == RM_REPEAT);
`endif

endmodule
