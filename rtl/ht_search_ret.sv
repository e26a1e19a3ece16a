module ht_search_ret
  import ht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // job tables
    input logic [JOB_TABLES-1:0]              i_tab_busy,
    input logic [JOB_TABLES-1:0][COUNT_W-1:0] i_tab_count,

    // results, one per candidate, always taken
    input  logic                   i_res_valid,
    input  logic                   i_res_tag,
    input  record_t                i_res_rec,
    input  logic    [     A_W-1:0] i_res_a,
    input  logic    [   CCE_W-1:0] i_res_cce,
    input  logic    [   CCE_W-1:0] i_res_last_cce,
    input  logic    [PASSES_W-1:0] i_res_passes,
    input  logic                   i_res_rerun,
    input  logic    [PASSES_W-1:0] i_res_aborts,
    input  logic    [       K_W:0] i_res_depth,
    output logic                   o_open,
    output logic                   o_tag,
    output logic                   o_retired,

    // records in job order
    output logic       o_rec_valid,
    input  logic       i_rec_ready,
    output record_t    o_rec,
    output logic       o_rec_last,
    output job_stats_t o_rec_stats
);

  localparam int SLOTS_RAM = 64;
  localparam int RAM_ADDR_W = $clog2(SLOTS_RAM);
  localparam int SIG_W = 24;
  localparam int STAT_W = 16;

  typedef enum logic [3:0] {
    RT_IDLE,
    RT_WAIT,
    RT_READ,
    RT_DATA,
    RT_CHECK,
    RT_CREAD,
    RT_CDATA,
    RT_CCMP,
    RT_OUT
  } ret_state_e;

  ret_state_e state_r;
  ret_state_e state_nxt;
  logic tag_r;
  logic open_r;
  logic [CAND_W-1:0] idx_r;
  logic [CAND_W-1:0] last_idx_r;
  logic [CAND_MAX-1:0] earlier_r;
  logic [CAND_MAX-1:0] written_r;
  logic [CAND_MAX-1:0] written_nxt;
  logic retire;
  logic retire_last;

  // per-slot compare table
  logic [CAND_MAX-1:0] found_r;
  logic [CAND_MAX-1:0] found_nxt;
  logic [CAND_MAX-1:0][RNTI_IDX_W-1:0] rnti_r;
  logic [CAND_MAX-1:0][A_W-1:0] a_r;
  logic [CAND_MAX-1:0][CCE_W-1:0] cce_r;
  logic [CAND_MAX-1:0][CCE_W-1:0] last_cce_r;
  logic [CAND_MAX-1:0][SIG_W-1:0] sig_r;
  logic [SIG_W-1:0] res_sig;
  logic [CAND_MAX-1:0] row_write;
  logic table_clk;

  // key of the record being retired
  logic [RNTI_IDX_W-1:0] key_rnti_r;
  logic [A_W-1:0] key_a_r;
  logic [CCE_W-1:0] key_cce_r;
  logic [CCE_W-1:0] key_last_cce_r;
  logic [SIG_W-1:0] key_sig_r;
  logic [RNTI_IDX_W-1:0] key_rnti;
  logic [A_W-1:0] key_a;
  logic [CCE_W-1:0] key_cce;
  logic [CCE_W-1:0] key_last_cce;
  logic [SIG_W-1:0] key_sig;
  logic [CAND_MAX-1:0] match;
  logic [CAND_MAX-1:0] match_r;
  logic match_any;
  logic [CAND_MAX-1:0] match_onehot;
  logic [CAND_W-1:0] match_idx;

  // store
  logic ram_en;
  logic ram_read;
  logic [RAM_ADDR_W-1:0] ram_addr;
  logic [CAND_W-1:0] read_slot;
  record_t ram_rdata;
  record_t rec_r;
  logic [CAND_W-1:0] cmp_idx_r;
  logic [A_MAX-1:0] cmp_payload_r;

  // statistics of the job
  logic res_counted_r;
  logic [PASSES_W-1:0] res_passes_r;
  logic res_rerun_r;
  logic [PASSES_W-1:0] res_aborts_r;
  logic [K_W:0] res_depth_r;
  logic [STAT_W-1:0] passes_r;
  logic [STAT_W-1:0] reruns_r;
  logic [STAT_W-1:0] aborts_r;
  logic [STAT_W-1:0] depth_r;
  job_stats_t job_stats;

  // records out
  logic rec_valid_r;
  record_t rec_out_r;
  logic rec_last_r;
  job_stats_t rec_stats_r;

  // store port, writes first
  assign ram_read = !i_res_valid && (state_r == RT_READ || state_r == RT_CREAD);
  assign ram_en = i_res_valid || ram_read;
  assign read_slot = state_r == RT_READ ? idx_r : cmp_idx_r;
  assign ram_addr = RAM_ADDR_W'(i_res_valid ? i_res_rec.cand : read_slot);

  ht_ram_sp #(
      .DEPTH(SLOTS_RAM),
      .WIDTH($bits(record_t))
  ) u_store (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (i_res_valid),
      .i_addr (ram_addr),
      .i_wdata(i_res_rec),
      .o_rdata(ram_rdata)
  );

  // compare table
  always_comb begin
    res_sig = '0;
    for (int w = 0; w < A_MAX / SIG_W; w++) res_sig ^= i_res_rec.payload[w*SIG_W+:SIG_W];
  end

  ht_clkgate #(
      .FLOPS(CAND_MAX * (RNTI_IDX_W + A_W + 2 * CCE_W + SIG_W))
  ) u_table_gate (
      .i_clk (i_clk),
      .i_en  (i_res_valid),
      .o_gclk(table_clk)
  );

  // rows are written and read through decoded slot numbers, not through the 6-bit index, because
  // synthesis otherwise builds a row for all 64 index values
  always_comb begin
    for (int j = 0; j < CAND_MAX; j++) row_write[j] = i_res_valid && i_res_rec.cand == CAND_W'(j);
  end

  // the write enable repeats the gate enable, so the table holds even where the gate is modelled
  // as a plain clock, as it is in the formal proofs
  always_ff @(posedge table_clk) begin
    for (int j = 0; j < CAND_MAX; j++) begin
      if (row_write[j]) begin
        rnti_r[j] <= i_res_rec.rnti_idx;
        a_r[j] <= i_res_a;
        cce_r[j] <= i_res_cce;
        last_cce_r[j] <= i_res_last_cce;
        sig_r[j] <= res_sig;
      end
    end
  end

  // key lookup
  always_comb begin
    key_rnti = '0;
    key_a = '0;
    key_cce = '0;
    key_last_cce = '0;
    key_sig = '0;
    for (int j = 0; j < CAND_MAX; j++) begin
      if (idx_r == CAND_W'(j)) begin
        key_rnti = rnti_r[j];
        key_a = a_r[j];
        key_cce = cce_r[j];
        key_last_cce = last_cce_r[j];
        key_sig = sig_r[j];
      end
    end
  end

  // earlier found records that overlap and may match
  always_comb begin
    for (int j = 0; j < CAND_MAX; j++) begin
      match[j] = earlier_r[j] && found_r[j] && rnti_r[j] == key_rnti_r && a_r[j] == key_a_r
          && sig_r[j] == key_sig_r && cce_r[j] <= key_last_cce_r && key_cce_r <= last_cce_r[j];
    end
  end

  ht_search_lowest #(
      .WIDTH(CAND_MAX)
  ) u_match (
      .i_clk(i_clk),
      .i_vec(match_r),
      .o_any(match_any),
      .o_onehot(match_onehot),
      .o_idx(match_idx)
  );

  // retirement
  assign retire = state_r == RT_OUT && (!rec_valid_r || i_rec_ready);
  assign retire_last = idx_r == last_idx_r;

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      RT_IDLE:  if (i_tab_busy[tag_r]) state_nxt = RT_WAIT;
      RT_WAIT:  if (written_r[idx_r]) state_nxt = RT_READ;
      RT_READ:  if (ram_read) state_nxt = RT_DATA;
      RT_DATA:  state_nxt = RT_CHECK;
      RT_CHECK: state_nxt = rec_r.status == ST_FOUND && match_any ? RT_CREAD : RT_OUT;
      RT_CREAD: if (ram_read) state_nxt = RT_CDATA;
      RT_CDATA: state_nxt = RT_CCMP;
      RT_CCMP:  state_nxt = cmp_payload_r == rec_r.payload ? RT_OUT : RT_CHECK;
      RT_OUT:   if (retire) state_nxt = retire_last ? RT_IDLE : RT_WAIT;
      default:  state_nxt = RT_IDLE;
    endcase
  end

  always_comb begin
    written_nxt = written_r;
    found_nxt   = found_r;
    if (retire) begin
      written_nxt[idx_r] = 1'b0;
      if (rec_r.status == ST_DUPLICATE) found_nxt[idx_r] = 1'b0;
    end
    if (i_res_valid) begin
      written_nxt[i_res_rec.cand] = 1'b1;
      found_nxt[i_res_rec.cand]   = i_res_rec.status == ST_FOUND;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= RT_IDLE;
      tag_r <= 1'b0;
      open_r <= 1'b0;
      idx_r <= '0;
      last_idx_r <= '0;
      earlier_r <= '0;
      written_r <= '0;
      found_r <= '0;
    end else begin
      state_r   <= state_nxt;
      written_r <= written_nxt;
      found_r   <= found_nxt;

      if (state_r == RT_IDLE && i_tab_busy[tag_r]) begin
        open_r <= 1'b1;
        idx_r <= '0;
        last_idx_r <= CAND_W'(i_tab_count[tag_r] - 1'b1);
        earlier_r <= '0;
      end

      if (retire) begin
        if (retire_last) begin
          open_r <= 1'b0;
          tag_r  <= !tag_r;
        end else begin
          idx_r <= idx_r + 1'b1;
          earlier_r <= {earlier_r[CAND_MAX-2:0], 1'b1};
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) match_r <= '0;
    else if (state_r == RT_READ) match_r <= match;
    else if (state_r == RT_CHECK) match_r <= match_r & ~match_onehot;
  end

  always_ff @(posedge i_clk) begin
    if (state_r == RT_WAIT) begin
      key_rnti_r <= key_rnti;
      key_a_r <= key_a;
      key_cce_r <= key_cce;
      key_last_cce_r <= key_last_cce;
      key_sig_r <= key_sig;
    end

    if (state_r == RT_DATA) rec_r <= ram_rdata;
    else if (state_r == RT_CCMP && cmp_payload_r == rec_r.payload) begin
      rec_r.status  <= ST_DUPLICATE;
      rec_r.payload <= A_MAX'(cmp_idx_r);
    end

    if (state_r == RT_CHECK) cmp_idx_r <= match_idx;
    if (state_r == RT_CDATA) cmp_payload_r <= ram_rdata.payload;
  end

  // statistics, summed a cycle after each result is stored
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_counted_r <= 1'b0;
    end else begin
      res_counted_r <= i_res_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_res_valid) begin
      res_passes_r <= i_res_passes;
      res_rerun_r  <= i_res_rerun;
      res_aborts_r <= i_res_aborts;
      res_depth_r  <= i_res_depth;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      passes_r <= '0;
      reruns_r <= '0;
      aborts_r <= '0;
      depth_r  <= '0;
    end else if (retire && retire_last) begin
      passes_r <= '0;
      reruns_r <= '0;
      aborts_r <= '0;
      depth_r  <= '0;
    end else if (res_counted_r) begin
      passes_r <= passes_r + STAT_W'(res_passes_r);
      reruns_r <= reruns_r + STAT_W'(res_rerun_r);
      aborts_r <= aborts_r + STAT_W'(res_aborts_r);
      depth_r  <= depth_r + STAT_W'(res_depth_r);
    end
  end

  assign job_stats = '{
          passes: AXIL_DATA_W'(passes_r),
          reruns: AXIL_DATA_W'(reruns_r),
          aborts: AXIL_DATA_W'(aborts_r),
          depth: AXIL_DATA_W'(depth_r)
      };

  // record output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= 1'b0;
      rec_last_r  <= 1'b0;
      rec_stats_r <= '0;
      rec_out_r   <= '0;
    end else if (retire) begin
      rec_valid_r <= 1'b1;
      rec_out_r   <= rec_r;
      rec_last_r  <= retire_last;
      rec_stats_r <= retire_last ? job_stats : '0;
    end else if (i_rec_ready) begin
      rec_valid_r <= 1'b0;
    end
  end

  assign o_open = open_r;
  assign o_retired = retire && retire_last;
  assign o_tag = tag_r;
  assign o_rec_valid = rec_valid_r;
  assign o_rec = rec_out_r;
  assign o_rec_last = rec_last_r;
  assign o_rec_stats = rec_stats_r;

`ifndef SYNTHESIS
  logic rec_wait_r;
  logic [$bits(record_t)+$bits(job_stats_t):0] rec_past_r;
  logic [CAND_W-1:0] expect_cand_r;
  logic [$bits(record_t)+$bits(job_stats_t):0] rec_port;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) expect_cand_r <= '0;
    else if (o_rec_valid && i_rec_ready) expect_cand_r <= o_rec_last ? '0 : expect_cand_r + 1'b1;
  end

  // payloads as offered in the previous cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rec_wait_r <= 1'b0;
    else rec_wait_r <= o_rec_valid && !i_rec_ready;
    rec_past_r <= rec_port;
  end

  // one result per candidate, for the job being retired only
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_res_valid |-> open_r && i_res_tag == tag_r && !written_r[i_res_rec.cand]
      && !earlier_r[i_res_rec.cand] && i_res_rec.cand <= last_idx_r);

  // records leave in job order
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_valid && i_rec_ready |-> o_rec.cand == expect_cand_r);

  // record held until taken
  assign rec_port = {o_rec, o_rec_last, o_rec_stats};

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_wait_r |-> o_rec_valid && rec_port == rec_past_r);

  // every result is counted before the last record of its job leaves
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire && retire_last |-> !res_counted_r);

  // a duplicate names an earlier found record
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire && rec_r.status == ST_DUPLICATE |-> earlier_r[cmp_idx_r] && found_r[cmp_idx_r]);

  // the store is read only for slots that hold a result of this job
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_read && state_r == RT_READ |-> written_r[idx_r]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_read && state_r == RT_CREAD |-> earlier_r[cmp_idx_r] && found_r[cmp_idx_r]);

  // a record whose result is in the store reaches the output stage within 5 CAND_MAX cycles,
  // its duplicate check included
  localparam int PREP_MAX = 5 * CAND_MAX;

  localparam int PREP_W = $clog2(PREP_MAX + 1) + 1;

  logic [PREP_W-1:0] prep_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r inside {RT_IDLE, RT_WAIT, RT_OUT}) prep_cycles_r <= '0;
    else prep_cycles_r <= prep_cycles_r + 1'b1;
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) prep_cycles_r <= PREP_W'(PREP_MAX));
`endif

endmodule
