module ht_ccecache
  import ht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_job_start,

    // candidate loads in window order
    input  logic                     i_load_valid,
    output logic                     o_load_ready,
    input  logic [   AXI_ADDR_W-1:0] i_load_base,
    input  logic [        CCE_W-1:0] i_load_cce,
    input  logic [FETCH_COUNT_W-1:0] i_load_count,

    // fetches of missing cce runs
    output logic                     o_fetch_valid,
    input  logic                     i_fetch_ready,
    output logic [   AXI_ADDR_W-1:0] o_fetch_base,
    output logic [        CCE_W-1:0] o_fetch_cce,
    output logic [FETCH_COUNT_W-1:0] o_fetch_count,

    // realigned chunks from the bus
    input  logic                   i_chunk_valid,
    output logic                   o_chunk_ready,
    input  logic [    CHUNK_W-1:0] i_chunk_data,
    input  logic [      CCE_W-1:0] i_chunk_cce,
    input  logic [CHUNK_IDX_W-1:0] i_chunk_idx,
    input  logic                   i_chunk_error,

    // chunks of each candidate in order, 7 per cce
    output logic               o_llr_valid,
    input  logic               i_llr_ready,
    output logic [CHUNK_W-1:0] o_llr_data,
    output logic               o_llr_error
);

  localparam int ENTRIES = FETCH_CCES_MAX;
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int ROWS = ENTRIES * 2 ** CHUNK_IDX_W;
  localparam int ROW_W = $clog2(ROWS);
  localparam int CCES = 2 ** CCE_W;
  localparam int IN_DEPTH = 2;
  localparam int IN_W = $clog2(IN_DEPTH);
  localparam int OUT_DEPTH = 4;
  localparam int OUT_W = $clog2(OUT_DEPTH);
  localparam logic [CHUNK_IDX_W-1:0] LAST_CHUNK = CHUNK_IDX_W'(CCE_CHUNKS - 1);

  typedef enum logic [2:0] {
    F_IDLE,
    F_PREP,
    F_LOOKUP,
    F_RUN,
    F_ISSUE,
    F_HAND
  } fetch_state_e;

  typedef struct packed {
    logic [CHUNK_W-1:0] data;
    logic [CCE_W-1:0] cce;
    logic [CHUNK_IDX_W-1:0] idx;
    logic error;
  } fill_t;

  typedef struct packed {
    logic [CHUNK_W-1:0] data;
    logic error;
    logic last;
  } out_t;

  function automatic logic [ENTRY_W-1:0] lowest_index(input logic [ENTRIES-1:0] bits);
    for (int i = 0; i < ENTRIES; i++) begin
      if (bits[i]) return ENTRY_W'(i);
    end
    return '0;
  endfunction

  // entry state
  logic [ENTRIES-1:0] valid_r;
  logic [ENTRIES-1:0] pending_r;
  logic [ENTRIES-1:0] error_r;
  logic [ENTRIES-1:0] stale_r;
  logic [ENTRIES-1:0] pin_fetch_r;
  logic [ENTRIES-1:0] pin_rec_r;
  logic [ENTRIES-1:0][CCE_W-1:0] tag_r;
  logic [CCES-1:0] cce_error_r;
  logic inval_pending_r;
  logic inval;

  // fetch stage
  fetch_state_e fetch_state_r;
  logic [AXI_ADDR_W-1:0] f_base_r;
  logic [CCE_W-1:0] f_cce_r;
  logic [FETCH_COUNT_W-1:0] f_count_r;
  logic [ENTRIES-1:0] f_used_r;
  logic [ENTRIES-1:0][CCE_W-1:0] f_want_r;
  logic [ENTRIES-1:0] f_miss_r;
  logic [ENTRIES-1:0] f_run_r;
  logic load_fire;
  logic [ENTRIES-1:0] hit;
  logic [ENTRIES-1:0] miss;
  logic [ENTRIES-1:0] conflict;
  logic alloc_en;
  logic [ENTRIES-1:0] miss_order;
  logic [ENTRIES-1:0] lowest_run;
  logic fetch_valid_r;
  logic [CCE_W-1:0] fetch_cce_r;
  logic [FETCH_COUNT_W-1:0] fetch_count_r;
  logic handoff;

  // recovery stage
  logic r_active_r;
  logic r_started_r;
  logic r_reads_done_r;
  logic r_error_r;
  logic [ENTRY_W-1:0] r_entry_r;
  logic [FETCH_COUNT_W-1:0] r_count_r;
  logic [ENTRY_W-1:0] r_offset_r;
  logic [CHUNK_IDX_W-1:0] r_chunk_r;
  logic r_ready;
  logic r_last_read;

  // chunk input queue
  fill_t in_q_r[IN_DEPTH];
  logic [IN_W-1:0] in_head_r;
  logic [IN_W-1:0] in_tail_r;
  logic [IN_W:0] in_count_r;
  fill_t fill;
  logic fill_push;

  // output queue
  out_t out_q_r[OUT_DEPTH];
  logic [OUT_W-1:0] out_head_r;
  logic [OUT_W-1:0] out_tail_r;
  logic [OUT_W:0] out_count_r;
  logic rd_pending_r;
  logic rd_last_r;
  logic out_pop;
  logic out_last_pop;

  // ram port
  logic want_fill;
  logic want_read;
  logic grant_fill;
  logic grant_read;
  logic prefer_read_r;
  logic ram_en;
  logic [ROW_W-1:0] ram_addr;
  logic [CHUNK_W-1:0] ram_rdata;
  logic [ENTRY_W-1:0] fill_entry;
  logic fill_done;
  logic [ENTRY_W-1:0] read_entry;

  // loads
  assign o_load_ready = (fetch_state_r == F_IDLE) && !inval_pending_r;
  assign load_fire = i_load_valid && o_load_ready;

  // invalidation waits until the fetch stage holds no candidate of the previous job
  assign inval = (i_job_start || inval_pending_r) && fetch_state_r == F_IDLE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) inval_pending_r <= 1'b0;
    else inval_pending_r <= (i_job_start || inval_pending_r) && !inval;
  end

  // lookup, on registered cce offsets
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      hit[e] = f_used_r[e] && (valid_r[e] || pending_r[e]) && !stale_r[e] &&
          tag_r[e] == f_want_r[e];
      miss[e] = f_used_r[e] && !hit[e];
      conflict[e] = miss[e] && (pin_fetch_r[e] || pin_rec_r[e]);
    end
    alloc_en   = (fetch_state_r == F_LOOKUP) && (conflict == '0);
    miss_order = ENTRIES'({miss, miss} >> f_cce_r[ENTRY_W-1:0]);
    lowest_run = f_miss_r & ~(f_miss_r + (f_miss_r & -f_miss_r));
  end

  assign handoff = (fetch_state_r == F_HAND) && !r_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_state_r <= F_IDLE;
      fetch_valid_r <= 1'b0;
    end else begin
      unique case (fetch_state_r)
        F_IDLE: if (load_fire) fetch_state_r <= F_PREP;
        F_PREP: fetch_state_r <= F_LOOKUP;
        F_LOOKUP: if (alloc_en) fetch_state_r <= F_RUN;
        F_RUN: fetch_state_r <= (f_miss_r == '0) ? F_HAND : F_ISSUE;
        F_ISSUE: begin
          if (!fetch_valid_r) begin
            fetch_valid_r <= 1'b1;
          end else if (i_fetch_ready) begin
            fetch_valid_r <= 1'b0;
            fetch_state_r <= F_RUN;
          end
        end
        F_HAND: if (handoff) fetch_state_r <= F_IDLE;
        default: fetch_state_r <= F_IDLE;
      endcase
    end
  end

  // entries of the load and the runs still to fetch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f_used_r <= '0;
      f_miss_r <= '0;
      f_run_r  <= '0;
    end else begin
      if (fetch_state_r == F_PREP) begin
        for (int e = 0; e < ENTRIES; e++) begin
          logic [ENTRY_W-1:0] offset;
          offset = ENTRY_W'(e) - f_cce_r[ENTRY_W-1:0];
          f_used_r[e] <= FETCH_COUNT_W'(offset) < f_count_r;
        end
      end

      if (alloc_en) f_miss_r <= miss_order;
      else if (fetch_state_r == F_ISSUE && !fetch_valid_r) f_miss_r <= f_miss_r & ~f_run_r;

      if (fetch_state_r == F_RUN) f_run_r <= lowest_run;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_fire) begin
      f_base_r  <= i_load_base;
      f_cce_r   <= i_load_cce;
      f_count_r <= i_load_count;
    end

    if (fetch_state_r == F_PREP) begin
      for (int e = 0; e < ENTRIES; e++) begin
        logic [ENTRY_W-1:0] offset;
        offset = ENTRY_W'(e) - f_cce_r[ENTRY_W-1:0];
        f_want_r[e] <= f_cce_r + CCE_W'(offset);
      end
    end

    if (fetch_state_r == F_ISSUE && !fetch_valid_r) begin
      fetch_cce_r   <= f_cce_r + CCE_W'(lowest_index(f_run_r));
      fetch_count_r <= FETCH_COUNT_W'($countones(f_run_r));
    end
  end

  assign o_fetch_valid = fetch_valid_r;
  assign o_fetch_base = f_base_r;
  assign o_fetch_cce = fetch_cce_r;
  assign o_fetch_count = fetch_count_r;

  // chunk input queue
  assign o_chunk_ready = (in_count_r < (IN_W + 1)'(IN_DEPTH));
  assign fill_push = i_chunk_valid && o_chunk_ready;
  assign fill = in_q_r[in_head_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_head_r  <= '0;
      in_tail_r  <= '0;
      in_count_r <= '0;
    end else begin
      if (fill_push) in_tail_r <= in_tail_r + 1'b1;
      if (grant_fill) in_head_r <= in_head_r + 1'b1;
      in_count_r <= in_count_r + (IN_W + 1)'(fill_push) - (IN_W + 1)'(grant_fill);
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill_push) begin
      in_q_r[in_tail_r] <= '{
          data: i_chunk_data,
          cce: i_chunk_cce,
          idx: i_chunk_idx,
          error: i_chunk_error
      };
    end
  end

  // ram port shared by fills and reads, alternating when both wait
  assign want_fill = (in_count_r != '0);
  assign want_read = r_started_r && !r_reads_done_r &&
      (out_count_r + (OUT_W + 1)'(rd_pending_r) < (OUT_W + 1)'(OUT_DEPTH));
  assign grant_fill = want_fill && (!want_read || !prefer_read_r);
  assign grant_read = want_read && !grant_fill;
  assign fill_entry = fill.cce[ENTRY_W-1:0];
  assign fill_done = grant_fill && fill.idx == LAST_CHUNK;
  assign read_entry = r_entry_r + r_offset_r;
  assign ram_en = grant_fill || grant_read;
  assign ram_addr = grant_fill ? {fill_entry, fill.idx} : {read_entry, r_chunk_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) prefer_read_r <= 1'b0;
    else if (want_fill && want_read) prefer_read_r <= !prefer_read_r;
  end

  ht_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(CHUNK_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (grant_fill),
      .i_addr (ram_addr),
      .i_wdata(fill.data),
      .o_rdata(ram_rdata)
  );

  // entry state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      pending_r <= '0;
      error_r <= '0;
      stale_r <= '0;
      pin_fetch_r <= '0;
      pin_rec_r <= '0;
      cce_error_r <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (inval) begin
          if (pin_fetch_r[e] || pin_rec_r[e]) begin
            stale_r[e] <= 1'b1;
          end else begin
            valid_r[e] <= 1'b0;
            error_r[e] <= 1'b0;
          end
        end

        if (alloc_en && miss[e]) begin
          tag_r[e] <= f_want_r[e];
          valid_r[e] <= 1'b0;
          pending_r[e] <= 1'b1;
          error_r[e] <= cce_error_r[f_want_r[e]];
          stale_r[e] <= 1'b0;
        end

        if (grant_fill && fill_entry == ENTRY_W'(e)) begin
          if (fill.error) error_r[e] <= 1'b1;
          if (fill_done) begin
            valid_r[e]   <= 1'b1;
            pending_r[e] <= 1'b0;
          end
        end
      end

      if (inval) cce_error_r <= '0;
      else if (grant_fill && fill.error && !stale_r[fill_entry]) cce_error_r[fill.cce] <= 1'b1;

      if (alloc_en) pin_fetch_r <= f_used_r;
      else if (handoff) pin_fetch_r <= '0;

      if (handoff) pin_rec_r <= pin_fetch_r;
      else if (out_last_pop) pin_rec_r <= '0;
    end
  end

  // recovery stage, streams once every entry of the candidate is filled
  assign r_ready = r_active_r && !r_started_r && ((valid_r | ~pin_rec_r) == '1);
  assign r_last_read = (FETCH_COUNT_W'(r_offset_r) == r_count_r - 1'b1) && r_chunk_r == LAST_CHUNK;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_active_r <= 1'b0;
      r_started_r <= 1'b0;
      r_reads_done_r <= 1'b0;
    end else begin
      if (handoff) begin
        r_active_r <= 1'b1;
        r_started_r <= 1'b0;
        r_reads_done_r <= 1'b0;
      end else if (out_last_pop) begin
        r_active_r  <= 1'b0;
        r_started_r <= 1'b0;
      end else if (r_ready) begin
        r_started_r <= 1'b1;
      end
      if (grant_read && r_last_read) r_reads_done_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_entry_r  <= '0;
      r_count_r  <= '0;
      r_error_r  <= 1'b0;
      r_offset_r <= '0;
      r_chunk_r  <= '0;
    end else begin
      if (handoff) begin
        r_entry_r <= f_cce_r[ENTRY_W-1:0];
        r_count_r <= f_count_r;
      end
      if (r_ready) begin
        r_error_r  <= (error_r & pin_rec_r) != '0;
        r_offset_r <= '0;
        r_chunk_r  <= '0;
      end else if (grant_read) begin
        if (r_chunk_r == LAST_CHUNK) begin
          r_chunk_r  <= '0;
          r_offset_r <= r_offset_r + 1'b1;
        end else begin
          r_chunk_r <= r_chunk_r + 1'b1;
        end
      end
    end
  end

  // output queue, filled by ram reads one cycle after the grant
  assign out_pop = o_llr_valid && i_llr_ready;
  assign out_last_pop = out_pop && out_q_r[out_head_r].last;
  assign o_llr_valid = (out_count_r != '0);
  assign o_llr_data = out_q_r[out_head_r].data;
  assign o_llr_error = out_q_r[out_head_r].error;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pending_r <= 1'b0;
      out_head_r   <= '0;
      out_tail_r   <= '0;
      out_count_r  <= '0;
    end else begin
      rd_pending_r <= grant_read;
      if (rd_pending_r) out_tail_r <= out_tail_r + 1'b1;
      if (out_pop) out_head_r <= out_head_r + 1'b1;
      out_count_r <= out_count_r + (OUT_W + 1)'(rd_pending_r) - (OUT_W + 1)'(out_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rd_last_r <= 1'b0;
    else rd_last_r <= r_last_read;
  end

  always_ff @(posedge i_clk) begin
    if (rd_pending_r) begin
      out_q_r[out_tail_r] <= '{data: ram_rdata, error: r_error_r, last: rd_last_r};
    end
  end

`ifndef SYNTHESIS
  // assertions
  logic fetch_wait;
  logic [CCE_W+FETCH_COUNT_W:0] fetch_request;
  logic llr_wait;
  logic [CHUNK_W+1:0] llr_beat;
  logic chunk_wait;
  logic [$bits(fill_t):0] chunk_beat;
  logic fill_target_ok;
  logic load_ok;
  logic load_wait;
  logic [AXI_ADDR_W+CCE_W+FETCH_COUNT_W:0] load_request;

  assign load_wait = i_load_valid && !o_load_ready;
  assign load_request = {i_load_valid, i_load_base, i_load_cce, i_load_count};
  assign fetch_wait = o_fetch_valid && !i_fetch_ready;
  assign fetch_request = {o_fetch_valid, o_fetch_cce, o_fetch_count};
  assign llr_wait = o_llr_valid && !i_llr_ready;
  assign llr_beat = {o_llr_valid, o_llr_data, o_llr_error};
  assign chunk_wait = i_chunk_valid && !o_chunk_ready;
  assign chunk_beat = {i_chunk_valid, i_chunk_data, i_chunk_cce, i_chunk_idx, i_chunk_error};
  assign fill_target_ok = pending_r[fill_entry] && tag_r[fill_entry] == fill.cce;
  assign load_ok = i_load_count >= 1 && i_load_count <= FETCH_COUNT_W'(ENTRIES) &&
      {1'b0, i_load_cce} + (CCE_W + 1)'(i_load_count) <= (CCE_W + 1)'(CCES);

  a_load_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_wait |=> $stable(load_request));

  a_fetch_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_wait |=> $stable(fetch_request));

  a_llr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) llr_wait |=> $stable(llr_beat));

  a_chunk_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chunk_wait |=> $stable(chunk_beat));

  a_load_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_valid |-> load_ok);

  a_fill_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_fill |-> fill_target_ok);

  a_pinned_entries_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((pin_fetch_r | pin_rec_r) & ~(valid_r | pending_r)) == '0);

  a_alloc_unpinned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_en |-> (miss & (pin_fetch_r | pin_rec_r)) == '0);

  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_count_r <= (OUT_W + 1)'(OUT_DEPTH));

  a_in_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_count_r <= (IN_W + 1)'(IN_DEPTH));

  a_fetch_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fetch_valid |-> o_fetch_count >= 1 && o_fetch_count <= FETCH_COUNT_W'(ENTRIES));
`endif

endmodule
