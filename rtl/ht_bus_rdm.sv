module ht_bus_rdm
  import ht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // fetch requests
    input  logic                     i_fetch_valid,
    output logic                     o_fetch_ready,
    input  logic [   AXI_ADDR_W-1:0] i_fetch_base,
    input  logic [        CCE_W-1:0] i_fetch_cce,
    input  logic [FETCH_COUNT_W-1:0] i_fetch_count,

    // realigned chunks
    output logic                   o_chunk_valid,
    input  logic                   i_chunk_ready,
    output logic [    CHUNK_W-1:0] o_chunk_data,
    output logic [      CCE_W-1:0] o_chunk_cce,
    output logic [CHUNK_IDX_W-1:0] o_chunk_idx,
    output logic                   o_chunk_error,

    // axi4 master, read
    output logic [   AXI_ID_W-1:0] o_axi_arid,
    output logic [ AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [  AXI_LEN_W-1:0] o_axi_arlen,
    output logic [ AXI_SIZE_W-1:0] o_axi_arsize,
    output logic [AXI_BURST_W-1:0] o_axi_arburst,
    output logic [AXI_CACHE_W-1:0] o_axi_arcache,
    output logic [ AXI_PROT_W-1:0] o_axi_arprot,
    output logic                   o_axi_arvalid,
    input  logic                   i_axi_arready,
    input  logic [ AXI_DATA_W-1:0] i_axi_rdata,
    // only the error bit is read
    // verilator lint_off UNUSEDSIGNAL
    input  logic [ AXI_RESP_W-1:0] i_axi_rresp,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                   i_axi_rlast,
    input  logic                   i_axi_rvalid,
    output logic                   o_axi_rready
);

  localparam int DESCS = 8;
  localparam int DESC_IDX_W = $clog2(DESCS);
  localparam int DESC_PTR_W = DESC_IDX_W + 1;
  localparam int BEAT_BYTES = AXI_STRB_W;
  localparam int OFFSET_W = BEAT_LOG;
  localparam int BEAT_ADDR_W = AXI_ADDR_W - OFFSET_W;
  localparam int PAGE_W = AXI_ADDR_W - PAGE_LOG;
  localparam int PAGE_BEATS_W = PAGE_LOG - OFFSET_W;
  localparam int PROD_W = 15;
  localparam int LEN_W = 11;
  localparam int LOW_W = 16;
  localparam int HIGH_W = AXI_ADDR_W - LOW_W;
  localparam int NBEATS_W = 7;
  localparam int BEATS_W = BURST_LOG + 1;
  localparam int READS_W = $clog2(READS_MAX) + 1;
  localparam int WIN_POS_W = 6;
  localparam int CHUNK_BYTES = CHUNK_W / 8;
  localparam int LAST_CHUNK_BYTES = LAST_CHUNK_LLRS * LLR_IN_W / 8;
  localparam logic [BEATS_W-1:0] BEATS_MAX = BEATS_W'(BURST_MAX);
  localparam logic [CHUNK_IDX_W-1:0] LAST_CHUNK = CHUNK_IDX_W'(CCE_CHUNKS - 1);
  localparam logic [WIN_POS_W-1:0] BEAT_STEP = WIN_POS_W'(BEAT_BYTES);

  // 81 bytes a cce as 64 + 16 + 1, so that the address products need no multiplier
  localparam int CCE_SHIFT_HIGH = 6;
  localparam int CCE_SHIFT_LOW = 4;

  if (2 ** CCE_SHIFT_HIGH + 2 ** CCE_SHIFT_LOW + 1 != CCE_BYTES) begin : g_cce_bytes
    $fatal(1, "ht_bus_rdm: the cce shifts do not give %0d bytes", CCE_BYTES);
  end

  // request address pipeline
  logic fetch_fire;
  logic [DESC_PTR_W-1:0] reserved_r;
  logic p1_valid_r;
  logic p2_valid_r;
  logic p3_valid_r;
  logic p4_valid_r;
  logic [AXI_ADDR_W-1:0] p1_base_r;
  logic [AXI_ADDR_W-1:0] p2_base_r;
  logic [HIGH_W-1:0] p3_high_r;
  logic [CCE_W-1:0] p1_cce_r;
  logic [CCE_W-1:0] p2_cce_r;
  logic [CCE_W-1:0] p3_cce_r;
  logic [CCE_W-1:0] p4_cce_r;
  logic [FETCH_COUNT_W-1:0] p1_count_r;
  logic [FETCH_COUNT_W-1:0] p2_count_r;
  logic [FETCH_COUNT_W-1:0] p3_count_r;
  logic [FETCH_COUNT_W-1:0] p4_count_r;
  logic [PROD_W-1:0] p1_cce80_r;
  logic [LEN_W-1:0] p1_count80_r;
  logic [PROD_W-1:0] p2_prod_r;
  logic [LEN_W-1:0] p2_len_r;
  logic [LOW_W:0] p3_low_r;
  logic [LEN_W-1:0] p3_len_m1_r;
  logic [HIGH_W-1:0] p4_high_r;
  logic [LOW_W-1:0] p4_low_r;
  // the byte offset of the last byte is not needed, only its beat
  // verilator lint_off UNUSEDSIGNAL
  logic [LEN_W-1:0] p4_span_r;
  // verilator lint_on UNUSEDSIGNAL

  // descriptor fifo
  logic [DESCS-1:0][BEAT_ADDR_W-1:0] desc_addr_r;
  logic [DESCS-1:0][OFFSET_W-1:0] desc_offset_r;
  logic [DESCS-1:0][NBEATS_W-1:0] desc_beats_r;
  logic [DESCS-1:0][CCE_W-1:0] desc_cce_r;
  logic [DESCS-1:0][FETCH_COUNT_W-1:0] desc_count_r;
  logic [DESC_PTR_W-1:0] desc_wr_ptr_r;
  logic [DESC_PTR_W-1:0] desc_ar_ptr_r;
  logic [DESC_PTR_W-1:0] desc_rl_ptr_r;

  // address issue
  logic ar_active_r;
  logic [PAGE_W-1:0] page_r;
  logic [PAGE_W-1:0] page_next_r;
  logic page_ok_r;
  logic [PAGE_BEATS_W-1:0] beat_r;
  logic [NBEATS_W-1:0] rem_r;
  logic [BEATS_W-1:0] to_page;
  logic [BEATS_W-1:0] beats;
  logic [PAGE_BEATS_W:0] beat_sum;
  logic ar_load;
  logic ar_issue;
  logic arvalid_r;
  logic [BEAT_ADDR_W-1:0] araddr_r;
  logic [AXI_LEN_W-1:0] arlen_r;
  logic [READS_W-1:0] reads_r;
  logic r_fire;
  logic r_last_fire;

  // realigner
  logic rl_active_r;
  logic rl_load;
  logic [WIN_POS_W-1:0] rl_pos_r;
  logic [NBEATS_W-1:0] rl_beats_r;
  logic [CHUNK_IDX_W-1:0] rl_chunk_r;
  logic [CCE_W-1:0] rl_cce_r;
  logic [FETCH_COUNT_W-1:0] rl_cces_left_r;
  logic [AXI_DATA_W-1:0] win_old_r;
  logic [AXI_DATA_W-1:0] win_new_r;
  logic err_old_r;
  logic err_new_r;
  logic last_chunk;
  logic [WIN_POS_W-1:0] chunk_bytes;
  logic chunk_fits;
  logic emit;
  logic rl_done;
  logic [2*AXI_DATA_W-1:0] window;
  logic [CHUNK_W-1:0] chunk_data;
  logic chunk_error;

  // output register
  logic out_valid_r;
  logic [CHUNK_W-1:0] out_data_r;
  logic [CCE_W-1:0] out_cce_r;
  logic [CHUNK_IDX_W-1:0] out_idx_r;
  logic out_error_r;

  // request intake
  assign o_fetch_ready = i_rst_n && reserved_r != DESC_PTR_W'(DESCS);
  assign fetch_fire = i_fetch_valid && o_fetch_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r <= '0;
      p1_valid_r <= 1'b0;
      p2_valid_r <= 1'b0;
      p3_valid_r <= 1'b0;
      p4_valid_r <= 1'b0;
    end else begin
      reserved_r <= reserved_r + DESC_PTR_W'(fetch_fire) - DESC_PTR_W'(rl_done);
      p1_valid_r <= fetch_fire;
      p2_valid_r <= p1_valid_r;
      p3_valid_r <= p2_valid_r;
      p4_valid_r <= p3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p1_base_r <= i_fetch_base;
    p1_cce_r <= i_fetch_cce;
    p1_count_r <= i_fetch_count;
    p1_cce80_r <= (PROD_W'(i_fetch_cce) << CCE_SHIFT_HIGH) +
        (PROD_W'(i_fetch_cce) << CCE_SHIFT_LOW);
    p1_count80_r <= (LEN_W'(i_fetch_count) << CCE_SHIFT_HIGH) +
        (LEN_W'(i_fetch_count) << CCE_SHIFT_LOW);

    p2_base_r <= p1_base_r;
    p2_cce_r <= p1_cce_r;
    p2_count_r <= p1_count_r;
    p2_prod_r <= p1_cce80_r + PROD_W'(p1_cce_r);
    p2_len_r <= p1_count80_r + LEN_W'(p1_count_r);

    p3_high_r <= p2_base_r[AXI_ADDR_W-1:LOW_W];
    p3_cce_r <= p2_cce_r;
    p3_count_r <= p2_count_r;
    p3_low_r <= {1'b0, p2_base_r[LOW_W-1:0]} + (LOW_W + 1)'(p2_prod_r);
    p3_len_m1_r <= p2_len_r - 1'b1;

    p4_high_r <= p3_high_r + HIGH_W'(p3_low_r[LOW_W]);
    p4_low_r <= p3_low_r[LOW_W-1:0];
    p4_cce_r <= p3_cce_r;
    p4_count_r <= p3_count_r;
    p4_span_r <= LEN_W'(p3_low_r[OFFSET_W-1:0]) + p3_len_m1_r;
  end

  always_ff @(posedge i_clk) begin
    if (p4_valid_r) begin
      desc_addr_r[desc_wr_ptr_r[DESC_IDX_W-1:0]] <= {p4_high_r, p4_low_r[LOW_W-1:OFFSET_W]};
      desc_offset_r[desc_wr_ptr_r[DESC_IDX_W-1:0]] <= p4_low_r[OFFSET_W-1:0];
      desc_beats_r[desc_wr_ptr_r[DESC_IDX_W-1:0]] <= NBEATS_W'(p4_span_r[LEN_W-1:OFFSET_W]) + 1'b1;
      desc_cce_r[desc_wr_ptr_r[DESC_IDX_W-1:0]] <= p4_cce_r;
      desc_count_r[desc_wr_ptr_r[DESC_IDX_W-1:0]] <= p4_count_r;
    end
  end

  // address issue
  assign ar_load = !ar_active_r && desc_ar_ptr_r != desc_wr_ptr_r;
  assign to_page = (beat_r[PAGE_BEATS_W-1:BURST_LOG] == '1) ?
      BEATS_MAX - BEATS_W'(beat_r[BURST_LOG-1:0]) : BEATS_MAX;
  assign beats = (rem_r < NBEATS_W'(to_page)) ? BEATS_W'(rem_r) : to_page;
  assign ar_issue = ar_active_r && page_ok_r && (!arvalid_r || i_axi_arready) &&
      reads_r != READS_W'(READS_MAX);
  assign beat_sum = {1'b0, beat_r} + (PAGE_BEATS_W + 1)'(beats);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_wr_ptr_r <= '0;
      desc_ar_ptr_r <= '0;
      ar_active_r <= 1'b0;
      page_ok_r <= 1'b0;
      arvalid_r <= 1'b0;
    end else begin
      if (p4_valid_r) desc_wr_ptr_r <= desc_wr_ptr_r + 1'b1;
      page_ok_r <= 1'b1;
      if (ar_load) begin
        desc_ar_ptr_r <= desc_ar_ptr_r + 1'b1;
        ar_active_r <= 1'b1;
        page_ok_r <= 1'b0;
      end else if (ar_issue) begin
        if (rem_r == NBEATS_W'(beats)) ar_active_r <= 1'b0;
        if (beat_sum[PAGE_BEATS_W]) page_ok_r <= 1'b0;
      end
      if (ar_issue) arvalid_r <= 1'b1;
      else if (i_axi_arready) arvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
      rem_r  <= '0;
    end else if (ar_load) begin
      beat_r <= desc_addr_r[desc_ar_ptr_r[DESC_IDX_W-1:0]][PAGE_BEATS_W-1:0];
      rem_r  <= desc_beats_r[desc_ar_ptr_r[DESC_IDX_W-1:0]];
    end else if (ar_issue) begin
      beat_r <= beat_sum[PAGE_BEATS_W-1:0];
      rem_r  <= rem_r - NBEATS_W'(beats);
    end
  end

  // a new page waits one cycle for its registered increment
  always_ff @(posedge i_clk) begin
    page_next_r <= page_r + 1'b1;
    if (ar_load) page_r <= desc_addr_r[desc_ar_ptr_r[DESC_IDX_W-1:0]][BEAT_ADDR_W-1:PAGE_BEATS_W];
    else if (ar_issue && beat_sum[PAGE_BEATS_W]) page_r <= page_next_r;
    if (ar_issue) begin
      araddr_r <= {page_r, beat_r};
      arlen_r  <= AXI_LEN_W'(beats - 1'b1);
    end
  end

  assign o_axi_arid = '0;
  assign o_axi_araddr = {araddr_r, OFFSET_W'(0)};
  assign o_axi_arlen = arlen_r;
  assign o_axi_arsize = AXI_SIZE_BEAT;
  assign o_axi_arburst = AXI_BURST_INCR;
  assign o_axi_arcache = AXI_CACHE_MODIFIABLE;
  assign o_axi_arprot = '0;
  assign o_axi_arvalid = i_rst_n && arvalid_r;

  // bursts in flight
  assign r_fire = i_axi_rvalid && o_axi_rready;
  assign r_last_fire = r_fire && i_axi_rlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) reads_r <= '0;
    else reads_r <= reads_r + READS_W'(ar_issue) - READS_W'(r_last_fire);
  end

  // beat intake
  assign rl_load = !rl_active_r && desc_rl_ptr_r != desc_wr_ptr_r;
  assign o_axi_rready = i_rst_n && rl_active_r && rl_beats_r != '0 && rl_pos_r >= BEAT_STEP;

  assign last_chunk = (rl_chunk_r == LAST_CHUNK);
  assign chunk_bytes = last_chunk ? WIN_POS_W'(LAST_CHUNK_BYTES) : WIN_POS_W'(CHUNK_BYTES);
  assign chunk_fits = last_chunk ? rl_pos_r <= WIN_POS_W'(2 * BEAT_BYTES - LAST_CHUNK_BYTES) :
      rl_pos_r <= WIN_POS_W'(2 * BEAT_BYTES - CHUNK_BYTES);
  assign emit = rl_active_r && chunk_fits && (!out_valid_r || i_chunk_ready);
  assign rl_done = emit && last_chunk && rl_cces_left_r == FETCH_COUNT_W'(1);

  assign window = {win_new_r, win_old_r};

  always_comb begin
    chunk_data = CHUNK_W'(window >> {rl_pos_r[WIN_POS_W-2:0], 3'b000});
    if (last_chunk) chunk_data[CHUNK_W-1:8*LAST_CHUNK_BYTES] = '0;
    chunk_error = (rl_pos_r < BEAT_STEP && err_old_r) ||
        (rl_pos_r + chunk_bytes > BEAT_STEP && err_new_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_rl_ptr_r <= '0;
      rl_active_r   <= 1'b0;
    end else begin
      if (rl_load) rl_active_r <= 1'b1;
      else if (rl_done) begin
        rl_active_r   <= 1'b0;
        desc_rl_ptr_r <= desc_rl_ptr_r + 1'b1;
      end
    end
  end

  // a new request starts two beats ahead of the window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rl_pos_r <= '0;
      rl_beats_r <= '0;
      rl_chunk_r <= '0;
      rl_cce_r <= '0;
      rl_cces_left_r <= '0;
    end else if (rl_load) begin
      rl_pos_r <= WIN_POS_W'(2 * BEAT_BYTES) +
          WIN_POS_W'(desc_offset_r[desc_rl_ptr_r[DESC_IDX_W-1:0]]);
      rl_beats_r <= desc_beats_r[desc_rl_ptr_r[DESC_IDX_W-1:0]];
      rl_chunk_r <= '0;
      rl_cce_r <= desc_cce_r[desc_rl_ptr_r[DESC_IDX_W-1:0]];
      rl_cces_left_r <= desc_count_r[desc_rl_ptr_r[DESC_IDX_W-1:0]];
    end else begin
      rl_pos_r <= rl_pos_r + (emit ? chunk_bytes : '0) - (r_fire ? BEAT_STEP : '0);
      if (r_fire) rl_beats_r <= rl_beats_r - 1'b1;
      if (emit) begin
        rl_chunk_r <= last_chunk ? '0 : rl_chunk_r + 1'b1;
        if (last_chunk) begin
          rl_cce_r <= rl_cce_r + 1'b1;
          rl_cces_left_r <= rl_cces_left_r - 1'b1;
        end
      end
    end
  end

  // read data window
  always_ff @(posedge i_clk) begin
    if (r_fire) begin
      win_old_r <= win_new_r;
      win_new_r <= i_axi_rdata;
      err_old_r <= err_new_r;
      err_new_r <= i_axi_rresp[AXI_RESP_ERROR_BIT];
    end
  end

  // chunk output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_valid_r <= 1'b0;
    else if (emit) out_valid_r <= 1'b1;
    else if (i_chunk_ready) out_valid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      out_data_r  <= chunk_data;
      out_cce_r   <= rl_cce_r;
      out_idx_r   <= rl_chunk_r;
      out_error_r <= chunk_error;
    end
  end

  assign o_chunk_valid = out_valid_r;
  assign o_chunk_data  = out_data_r;
  assign o_chunk_cce   = out_cce_r;
  assign o_chunk_idx   = out_idx_r;
  assign o_chunk_error = out_error_r;

  // assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      o_axi_araddr
  ) && $stable(
      o_axi_arlen
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid |-> o_axi_arlen < AXI_LEN_W'(BURST_MAX)
        && (PAGE_BEATS_W + 1)'(o_axi_araddr[PAGE_LOG-1:OFFSET_W]) + (PAGE_BEATS_W + 1)'(o_axi_arlen)
        < (PAGE_BEATS_W + 1)'(2 ** PAGE_BEATS_W));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reads_r <= READS_W'(READS_MAX));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_fire |-> reads_r != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reserved_r <= DESC_PTR_W'(DESCS)
        && DESC_PTR_W'(desc_wr_ptr_r - desc_rl_ptr_r) <= reserved_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    DESC_PTR_W'(desc_ar_ptr_r - desc_rl_ptr_r) <= DESC_PTR_W'(desc_wr_ptr_r - desc_rl_ptr_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fetch_fire |-> i_fetch_count != '0 && i_fetch_count <= FETCH_COUNT_W'(FETCH_CCES_MAX));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rl_done |-> rl_beats_r == '0 && !r_fire);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rl_active_r && !chunk_fits |-> rl_beats_r != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_chunk_valid && !i_chunk_ready |=> o_chunk_valid && $stable(
      o_chunk_data
  ) && $stable(
      o_chunk_cce
  ) && $stable(
      o_chunk_idx
  ) && $stable(
      o_chunk_error
  ));

  // nothing offered or taken in reset
  assert property (@(posedge i_clk) !i_rst_n |-> !o_axi_arvalid && !o_axi_rready);

  // progress bound, checked while the memory and the cache keep the conditions it assumes: no
  // address left waiting two cycles running, no chunk three, and the next beat of the oldest
  // burst within RESP_BOUND cycles of the later of its address and the beat before it
  localparam int RESP_BOUND = 64;
  localparam int CHUNK_WAIT_MAX = 2;
  localparam int CHUNK_WAIT_W = $clog2(CHUNK_WAIT_MAX + 1);
  localparam int GAP_BOUND = 2 * RESP_BOUND + 13;
  localparam int WAIT_W = $clog2(RESP_BOUND) + 1;
  localparam int GAP_W = $clog2(GAP_BOUND) + 1;

  logic beat_owed;
  logic [WAIT_W-1:0] beat_wait_r;
  logic arready_low_r;
  logic [CHUNK_WAIT_W-1:0] chunk_low_r;
  logic mem_kept_r;

  assign beat_owed = reads_r != READS_W'(arvalid_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_wait_r <= '0;
      arready_low_r <= 1'b0;
      chunk_low_r <= '0;
      mem_kept_r <= 1'b1;
    end else begin
      beat_wait_r   <= (beat_owed && !i_axi_rvalid) ? beat_wait_r + 1'b1 : '0;
      arready_low_r <= o_axi_arvalid && !i_axi_arready;
      chunk_low_r   <= (o_chunk_valid && !i_chunk_ready) ? chunk_low_r + 1'b1 : '0;
      if ((arready_low_r && !i_axi_arready) ||
          (chunk_low_r == CHUNK_WAIT_W'(CHUNK_WAIT_MAX) && !i_chunk_ready) ||
          (beat_owed && !i_axi_rvalid && beat_wait_r == WAIT_W'(RESP_BOUND - 1)))
        mem_kept_r <= 1'b0;
    end
  end

  // while requests are held, a chunk taken at most GAP_BOUND cycles after the previous one
  logic held;
  logic [GAP_W-1:0] gap_r;

  assign held = reserved_r != '0 || out_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (o_chunk_valid && i_chunk_ready) || !held) gap_r <= '0;
    else if (gap_r != '1) gap_r <= gap_r + 1'b1;
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mem_kept_r && held |-> gap_r < GAP_W'(GAP_BOUND));

  // progress bound lemmas
  localparam int TALLY_W = 12;

  logic [DESCS-1:0][TALLY_W-1:0] flight_r;
  logic [TALLY_W-1:0] flight_total_r;
  logic [TALLY_W-1:0] owed_r;
  logic [TALLY_W-1:0] flight_sum;
  logic [TALLY_W-1:0] offered;
  logic [DESC_IDX_W-1:0] ar_slot;
  logic [DESC_IDX_W-1:0] rl_slot;
  logic [DESC_PTR_W-1:0] ar_ahead;
  logic [TALLY_W-1:0] rl_left;
  logic [TALLY_W-1:0] rl_need;
  logic [TALLY_W-1:0] rl_avail;

  assign ar_slot = desc_ar_ptr_r[DESC_IDX_W-1:0] - 1'b1;
  assign rl_slot = desc_rl_ptr_r[DESC_IDX_W-1:0];
  assign ar_ahead = desc_ar_ptr_r - desc_rl_ptr_r;
  assign offered = arvalid_r ? TALLY_W'(arlen_r) + 1'b1 : '0;
  assign rl_left = rl_active_r ? TALLY_W'(rl_beats_r) : TALLY_W'(desc_beats_r[rl_slot]);
  assign rl_need = TALLY_W'(CCE_BYTES) * TALLY_W'(rl_cces_left_r) -
      TALLY_W'(CHUNK_BYTES) * TALLY_W'(rl_chunk_r);
  assign rl_avail = TALLY_W'(2 * BEAT_BYTES) - TALLY_W'(rl_pos_r) +
      TALLY_W'(BEAT_BYTES) * TALLY_W'(rl_beats_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
      flight_total_r <= '0;
      owed_r <= '0;
    end else begin
      for (int j = 0; j < DESCS; j++) begin
        flight_r[j] <= flight_r[j] +
            ((ar_issue && DESC_IDX_W'(j) == ar_slot) ? TALLY_W'(beats) : '0) -
            TALLY_W'(r_fire && DESC_IDX_W'(j) == rl_slot);
      end
      flight_total_r <= flight_total_r + (ar_issue ? TALLY_W'(beats) : '0) - TALLY_W'(r_fire);
      owed_r <= owed_r + ((o_axi_arvalid && i_axi_arready) ? TALLY_W'(o_axi_arlen) + 1'b1 : '0) -
          TALLY_W'(r_fire);
    end
  end

  always_comb begin
    flight_sum = '0;
    for (int j = 0; j < DESCS; j++) flight_sum += flight_r[j];
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) rl_active_r |-> ar_ahead != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_active_r |-> ar_ahead != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_active_r |-> rem_r != '0);

  // realigner lemmas
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rl_active_r |-> rl_cces_left_r != '0 && rl_cces_left_r <= FETCH_COUNT_W'(FETCH_CCES_MAX));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rl_active_r |-> rl_chunk_r < CHUNK_IDX_W'(CCE_CHUNKS));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rl_active_r |-> rl_pos_r < WIN_POS_W'(3 * BEAT_BYTES));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rl_active_r |-> rl_avail >= rl_need);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rl_active_r |-> rl_avail < rl_need + TALLY_W'(BEAT_BYTES));

  // descriptor lemmas
  for (genvar j = 0; j < DESCS; j++) begin : g_slot
    logic [DESC_IDX_W-1:0] ahead;
    logic [TALLY_W-1:0] to_come;

    assign ahead = DESC_IDX_W'(j) - rl_slot;
    assign to_come = flight_r[j] +
        ((ar_active_r && DESC_IDX_W'(j) == ar_slot) ? TALLY_W'(rem_r) : '0);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        DESC_PTR_W'(ahead) >= ar_ahead |-> flight_r[j] == '0);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        DESC_PTR_W'(ahead) < ar_ahead && ahead == '0 |-> to_come == rl_left);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        DESC_PTR_W'(ahead) < ar_ahead && ahead != '0 |-> to_come == TALLY_W'(desc_beats_r[j]));
    assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_r[j] < TALLY_W'(2 ** NBEATS_W));
  end

  // beats owed by the memory
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      owed_r != '0 && rl_active_r && rl_beats_r != '0 |-> flight_r[rl_slot] != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_total_r == owed_r + offered);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_total_r == flight_sum);
`endif

endmodule
