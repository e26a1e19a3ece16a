module ht_search_order
  import ht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // job handoff
    output logic                    o_job_req,
    input  logic                    i_cand_valid,
    input  logic       [CAND_W-1:0] i_cand_idx,
    // reserved bits of the candidate word are ignored
    // verilator lint_off UNUSEDSIGNAL
    input  cand_word_t              i_cand_word,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                    i_job_start,
    input  job_hdr_t                i_job_hdr,

    // job tables
    output job_hdr_t [JOB_TABLES-1:0]              o_hdr,
    output logic     [JOB_TABLES-1:0]              o_tab_busy,
    output logic     [JOB_TABLES-1:0][COUNT_W-1:0] o_tab_count,

    // a result of a table's job has been stored
    input logic i_res_done,
    input logic i_res_tag,

    // the last record of the job being retired has left, its table is free
    input logic i_retired,
    input logic i_retired_tag,

    // candidates in window order
    output logic                    o_cand_valid,
    input  logic                    i_cand_ready,
    output logic                    o_cand_tag,
    output logic                    o_cand_first,
    output logic  [     CAND_W-1:0] o_cand_idx,
    output logic                    o_cand_error,
    output code_t                   o_cand_code,
    output logic  [LEVEL_IDX_W-1:0] o_cand_level_idx,
    output logic  [    LEVEL_W-1:0] o_cand_level,
    output logic  [      CCE_W-1:0] o_cand_cce,
    output logic  [      CCE_W-1:0] o_cand_last_cce
);

  localparam int WINDOWS = 16;
  localparam int WINDOW_W = $clog2(WINDOWS);
  localparam int CCE_SUM_W = CCE_W + 1;

  typedef struct packed {
    logic [A_W-1:0]     a;
    logic [LEVEL_W-1:0] level;
    logic [CCE_W-1:0]   first_cce;
  } entry_t;

  function automatic logic [E_W-1:0] level_e(input int g);
    return E_W'(CCE_LLRS << g);
  endfunction

  // job tables
  entry_t entry[JOB_TABLES][CAND_MAX];
  job_hdr_t [JOB_TABLES-1:0] hdr;
  logic [JOB_TABLES-1:0][CAND_MAX-1:0] pend_r;
  logic [JOB_TABLES-1:0][CAND_MAX-1:0] pend_nxt;
  logic [JOB_TABLES-1:0] busy_r;
  logic [JOB_TABLES-1:0] busy_nxt;
  logic [JOB_TABLES-1:0] picking_r;
  logic [JOB_TABLES-1:0] picking_nxt;
  logic [JOB_TABLES-1:0] fresh_r;
  logic [JOB_TABLES-1:0] fresh_nxt;
  logic fill_r;
  logic pick_r;
  logic pick_nxt;
  logic job_req_r;
  logic [CAND_MAX-1:0] count_mask;

  // window order
  logic [CAND_MAX-1:0] pend_pick;
  logic [CAND_MAX-1:0][WINDOW_W-1:0] window;
  logic [WINDOWS-1:0][CAND_MAX-1:0] in_window;
  logic [WINDOWS-1:0] occupied;
  logic occupied_any;
  // only the index of the lowest window is used
  // verilator lint_off UNUSEDSIGNAL
  logic [WINDOWS-1:0] occupied_onehot;
  // verilator lint_on UNUSEDSIGNAL
  logic [WINDOW_W-1:0] lowest_window;
  logic [WINDOW_W-1:0] window_r;
  logic [CAND_MAX-1:0] match;
  logic match_any;
  logic [CAND_MAX-1:0] match_onehot;
  logic [CAND_W-1:0] match_idx;
  logic adv;
  logic pick;

  // candidate pipeline
  logic s1_valid_r;
  logic s1_tag_r;
  logic s1_first_r;
  logic [CAND_W-1:0] s1_idx_r;

  logic s2_valid_r;
  logic s2_tag_r;
  logic s2_first_r;
  logic [CAND_W-1:0] s2_idx_r;
  entry_t s2_entry_r;
  logic [LEVELS-1:0] s2_level_hit;
  logic s2_a_bad;
  logic s2_k_bad;
  logic s2_level_bad;
  logic s2_range_bad;
  logic [CCE_SUM_W-1:0] s2_cce_sum;

  logic s3_valid_r;
  logic s3_tag_r;
  logic s3_first_r;
  logic [CAND_W-1:0] s3_idx_r;
  entry_t s3_entry_r;
  logic s3_error_r;
  logic [K_W-1:0] s3_k_r;
  logic [LEVEL_IDX_W-1:0] s3_level_idx_r;
  logic [CCE_SUM_W-1:0] s3_cce_sum_r;
  logic [N_LOG_W-1:0] s3_n_log;

  logic s4_valid_r;
  logic s4_tag_r;
  logic s4_first_r;
  logic [CAND_W-1:0] s4_idx_r;
  entry_t s4_entry_r;
  logic s4_error_r;
  logic [K_W-1:0] s4_k_r;
  logic [LEVEL_IDX_W-1:0] s4_level_idx_r;
  logic [CCE_W-1:0] s4_last_cce_r;
  logic [N_LOG_W-1:0] s4_n_log_r;
  logic [E_W-1:0] s4_e;
  rm_mode_e s4_mode;

  logic out_valid_r;
  logic out_tag_r;
  logic out_first_r;
  logic [CAND_W-1:0] out_idx_r;
  logic [LEVEL_W-1:0] out_level_r;
  logic [CCE_W-1:0] out_cce_r;
  logic out_error_r;
  code_t out_code_r;
  logic [LEVEL_IDX_W-1:0] out_level_idx_r;
  logic [CCE_W-1:0] out_last_cce_r;

  // candidate words and header, clocked only while their table is filled
  for (genvar t = 0; t < JOB_TABLES; t++) begin : g_table
    logic word_en;
    logic header_en;
    logic word_clk;
    logic header_clk;
    entry_t word_r[CAND_MAX];
    job_hdr_t header_r;

    assign word_en   = i_cand_valid && fill_r == 1'(t);
    assign header_en = i_job_start && fill_r == 1'(t);

    ht_clkgate #(
        .FLOPS(CAND_MAX * $bits(entry_t))
    ) u_word_gate (
        .i_clk (i_clk),
        .i_en  (word_en),
        .o_gclk(word_clk)
    );

    // the top bit of the candidate count is always zero, since the bus refuses counts above 48,
    // and the rerun fields of the list-8 line words are never read, so synthesis drops both
    ht_clkgate #(
        .FLOPS($bits(job_hdr_t) - 1 - LEVELS * RERUN_W)
    ) u_header_gate (
        .i_clk (i_clk),
        .i_en  (header_en),
        .o_gclk(header_clk)
    );

    always_ff @(posedge word_clk) begin
      word_r[i_cand_idx] <= '{
          a: i_cand_word.a,
          level: i_cand_word.level,
          first_cce: i_cand_word.first_cce
      };
    end

    always_ff @(posedge header_clk) begin
      header_r <= i_job_hdr;
    end

    assign entry[t] = word_r;
    assign hdr[t]   = header_r;
  end

  always_comb begin
    for (int i = 0; i < CAND_MAX; i++) begin
      count_mask[i] = COUNT_W'(i) < i_job_hdr.cand_count;
    end
  end

  // table state
  always_comb begin
    pend_nxt = pend_r;
    busy_nxt = busy_r;
    picking_nxt = picking_r;
    fresh_nxt = fresh_r;
    pick_nxt = pick_r;

    if (pick) begin
      pend_nxt[pick_r]  = pend_r[pick_r] & ~match_onehot;
      fresh_nxt[pick_r] = 1'b0;
    end

    if (picking_r[pick_r] && !occupied_any) begin
      picking_nxt[pick_r] = 1'b0;
      pick_nxt = !pick_r;
    end

    // a table stays with its job until the last record retires, because a result of the job that
    // refills it would otherwise pass the retirement gate of the job still being retired
    if (i_retired) busy_nxt[i_retired_tag] = 1'b0;

    if (i_job_start) begin
      pend_nxt[fill_r] = count_mask;
      busy_nxt[fill_r] = 1'b1;
      picking_nxt[fill_r] = 1'b1;
      fresh_nxt[fill_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
      busy_r <= '0;
      picking_r <= '0;
      fresh_r <= '0;
      fill_r <= 1'b0;
      pick_r <= 1'b0;
      job_req_r <= 1'b0;
    end else begin
      pend_r <= pend_nxt;
      busy_r <= busy_nxt;
      picking_r <= picking_nxt;
      fresh_r <= fresh_nxt;
      pick_r <= pick_nxt;
      if (i_job_start) fill_r <= !fill_r;
      job_req_r <= !busy_nxt[fill_r^i_job_start];
    end
  end

  assign o_job_req = job_req_r;
  assign o_hdr = hdr;
  assign o_tab_busy = busy_r;

  always_comb begin
    for (int t = 0; t < JOB_TABLES; t++) o_tab_count[t] = hdr[t].cand_count;
  end

  // lowest occupied window, one cycle behind the pending set
  always_comb begin
    pend_pick = pend_r[pick_r];
    for (int i = 0; i < CAND_MAX; i++) begin
      window[i] = entry[pick_r][i].first_cce[CCE_W-1-:WINDOW_W];
    end
    for (int w = 0; w < WINDOWS; w++) begin
      for (int i = 0; i < CAND_MAX; i++) begin
        in_window[w][i] = pend_pick[i] && window[i] == WINDOW_W'(w);
      end
      occupied[w] = |in_window[w];
    end
  end

  ht_search_lowest #(
      .WIDTH(WINDOWS)
  ) u_window (
      .i_clk(i_clk),
      .i_vec(occupied),
      .o_any(occupied_any),
      .o_onehot(occupied_onehot),
      .o_idx(lowest_window)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) window_r <= '0;
    else window_r <= lowest_window;
  end

  // window_r never passes the lowest pending window, so a stale value only costs a cycle
  always_comb begin
    for (int i = 0; i < CAND_MAX; i++) begin
      match[i] = pend_pick[i] && window[i] == window_r;
    end
  end

  ht_search_lowest #(
      .WIDTH(CAND_MAX)
  ) u_pick (
      .i_clk(i_clk),
      .i_vec(match),
      .o_any(match_any),
      .o_onehot(match_onehot),
      .o_idx(match_idx)
  );

  assign adv  = !out_valid_r || i_cand_ready;
  assign pick = adv && match_any;

  // pick
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_tag_r   <= 1'b0;
      s1_first_r <= 1'b0;
    end else if (adv) begin
      s1_valid_r <= pick;
      s1_tag_r   <= pick_r;
      s1_first_r <= fresh_r[pick_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (adv) s1_idx_r <= match_idx;
  end

  // word read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_tag_r   <= 1'b0;
      s2_first_r <= 1'b0;
    end else if (adv) begin
      s2_valid_r <= s1_valid_r;
      s2_tag_r   <= s1_tag_r;
      s2_first_r <= s1_first_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (adv) begin
      s2_idx_r   <= s1_idx_r;
      s2_entry_r <= entry[s1_tag_r][s1_idx_r];
    end
  end

  // configuration check
  always_comb begin
    s2_k_bad = 1'b0;
    for (int g = 0; g < LEVELS; g++) begin
      s2_level_hit[g] = s2_entry_r.level == LEVEL_W'(1 << g);
      if (s2_level_hit[g] && int'(s2_entry_r.a) + CRC_W > CCE_LLRS << g) s2_k_bad = 1'b1;
    end
    s2_a_bad = s2_entry_r.a < A_W'(A_MIN) || s2_entry_r.a > A_W'(A_MAX);
    s2_cce_sum = CCE_SUM_W'(s2_entry_r.first_cce) + CCE_SUM_W'(s2_entry_r.level);
    s2_level_bad = !(|s2_level_hit);
    s2_range_bad = s2_cce_sum > CCE_SUM_W'(2 ** CCE_W);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
      s3_tag_r   <= 1'b0;
      s3_first_r <= 1'b0;
      s3_error_r <= 1'b0;
    end else if (adv) begin
      s3_valid_r <= s2_valid_r;
      s3_tag_r   <= s2_tag_r;
      s3_first_r <= s2_first_r;
      s3_error_r <= s2_a_bad || s2_k_bad || s2_level_bad || s2_range_bad;
    end
  end

  always_ff @(posedge i_clk) begin
    if (adv) begin
      s3_idx_r <= s2_idx_r;
      s3_entry_r <= s2_entry_r;
      s3_k_r <= K_W'(s2_entry_r.a) + K_W'(CRC_W);
      s3_level_idx_r <= level_index(s2_entry_r.level);
      s3_cce_sum_r <= s2_cce_sum;
    end
  end

  // mother code size, with E a constant of each level
  always_comb begin
    s3_n_log = N_LOG_W'(N_LOG_MIN);
    for (int g = 0; g < LEVELS; g++) begin
      if (s3_level_idx_r == LEVEL_IDX_W'(g)) s3_n_log = mother_n_log(s3_k_r, level_e(g));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
      s4_tag_r   <= 1'b0;
      s4_first_r <= 1'b0;
      s4_error_r <= 1'b0;
    end else if (adv) begin
      s4_valid_r <= s3_valid_r;
      s4_tag_r   <= s3_tag_r;
      s4_first_r <= s3_first_r;
      s4_error_r <= s3_error_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (adv) begin
      s4_idx_r <= s3_idx_r;
      s4_entry_r <= s3_entry_r;
      s4_k_r <= s3_k_r;
      s4_level_idx_r <= s3_level_idx_r;
      s4_last_cce_r <= CCE_W'(s3_cce_sum_r - CCE_SUM_W'(1));
      s4_n_log_r <= s3_n_log;
    end
  end

  // rate-matching mode
  always_comb begin
    s4_e = '0;
    s4_mode = RM_REPEAT;
    for (int g = 0; g < LEVELS; g++) begin
      if (s4_level_idx_r == LEVEL_IDX_W'(g)) begin
        s4_e = level_e(g);
        s4_mode = rm_mode(s4_k_r, level_e(g), s4_n_log_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_tag_r   <= 1'b0;
      out_first_r <= 1'b0;
      out_error_r <= 1'b0;
    end else if (adv) begin
      out_valid_r <= s4_valid_r;
      out_tag_r   <= s4_tag_r;
      out_first_r <= s4_first_r;
      out_error_r <= s4_error_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (adv) begin
      out_idx_r <= s4_idx_r;
      out_level_r <= s4_entry_r.level;
      out_cce_r <= s4_entry_r.first_cce;
      out_code_r <= '{a: s4_entry_r.a, k: s4_k_r, e: s4_e, n_log: s4_n_log_r, mode: s4_mode};
      out_level_idx_r <= s4_level_idx_r;
      out_last_cce_r <= s4_last_cce_r;
    end
  end

  assign o_cand_valid = out_valid_r;
  assign o_cand_tag = out_tag_r;
  assign o_cand_first = out_first_r;
  assign o_cand_idx = out_idx_r;
  assign o_cand_error = out_error_r;
  assign o_cand_code = out_code_r;
  assign o_cand_level_idx = out_level_idx_r;
  assign o_cand_level = out_level_r;
  assign o_cand_cce = out_cce_r;
  assign o_cand_last_cce = out_last_cce_r;

`ifndef SYNTHESIS
  logic cand_wait_r;
  logic [CAND_W+$bits(code_t)+1:0] cand_past_r;
  logic [WINDOW_W-1:0] last_window_r;
  logic last_tag_r;
  logic last_valid_r;
  logic [CAND_W+$bits(code_t)+1:0] cand_port;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= 1'b0;
    end else if (pick) begin
      last_valid_r  <= 1'b1;
      last_window_r <= window[match_idx];
      last_tag_r    <= pick_r;
    end
  end

  // payloads as offered in the previous cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cand_wait_r <= 1'b0;
    else cand_wait_r <= o_cand_valid && !i_cand_ready;
    cand_past_r <= cand_port;
  end

  // a job is filled only into a free table
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cand_valid |-> !busy_r[fill_r]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_start |-> !busy_r[fill_r] && i_job_hdr.cand_count != '0
      && i_job_hdr.cand_count <= COUNT_W'(CAND_MAX));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_req |-> !busy_r[fill_r]);

  // results only for a running job
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res_done |-> busy_r[i_res_tag]);

  // picks never go back to a lower window within a job
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick && last_valid_r && last_tag_r == pick_r && !fresh_r[pick_r]
      |-> window[match_idx] >= last_window_r);

  // candidate stream held until taken
  assign cand_port = {o_cand_tag, o_cand_idx, o_cand_error, o_cand_code};

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cand_wait_r |-> o_cand_valid && cand_port == cand_past_r);
`endif

endmodule
