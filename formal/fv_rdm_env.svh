`ifdef FV_QUEUES_PROVED
`define FV_QUEUE assume
`else
`define FV_QUEUE assert
`endif

  localparam int READS_W = $clog2(READS_MAX) + 1;
  localparam int BURST_IDX_W = $clog2(READS_MAX);

  logic                   fetch_ready;
  logic                   chunk_valid;
  logic [    CHUNK_W-1:0] chunk_data;
  logic [      CCE_W-1:0] chunk_cce;
  logic [CHUNK_IDX_W-1:0] chunk_idx;
  logic                   chunk_error;
  logic [   AXI_ID_W-1:0] arid;
  logic [ AXI_ADDR_W-1:0] araddr;
  logic [  AXI_LEN_W-1:0] arlen;
  logic [            2:0] arsize;
  logic [            1:0] arburst;
  logic [            3:0] arcache;
  logic [            2:0] arprot;
  logic                   arvalid;
  logic                   rready;

  ht_bus_rdm u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_fetch_valid(i_fetch_valid),
      .o_fetch_ready(fetch_ready),
      .i_fetch_base (i_fetch_base),
      .i_fetch_cce  (i_fetch_cce),
      .i_fetch_count(i_fetch_count),
      .o_chunk_valid(chunk_valid),
      .i_chunk_ready(i_chunk_ready),
      .o_chunk_data (chunk_data),
      .o_chunk_cce  (chunk_cce),
      .o_chunk_idx  (chunk_idx),
      .o_chunk_error(chunk_error),
      .o_axi_arid   (arid),
      .o_axi_araddr (araddr),
      .o_axi_arlen  (arlen),
      .o_axi_arsize (arsize),
      .o_axi_arburst(arburst),
      .o_axi_arcache(arcache),
      .o_axi_arprot (arprot),
      .o_axi_arvalid(arvalid),
      .i_axi_arready(i_axi_arready),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (i_axi_rlast),
      .i_axi_rvalid (i_axi_rvalid),
      .o_axi_rready (rready)
  );

  // first cycle in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // fetch requests as the search unit issues them
  always_comb begin
    if (i_fetch_valid)
      assume (i_fetch_count != '0 && i_fetch_count <= FETCH_COUNT_W'(FETCH_CCES_MAX));
  end

  // memory: bursts answered in order, each with its own length, reset with the block
  logic ar_fire;
  logic r_fire;
  logic [READS_W-1:0] reads_r;
  logic [BURST_IDX_W:0] len_wr_r;
  logic [BURST_IDX_W:0] len_rd_r;
  logic [READS_MAX-1:0][AXI_LEN_W-1:0] len_r;
  logic [AXI_LEN_W-1:0] beat_r;

  assign ar_fire = arvalid && i_axi_arready;
  assign r_fire  = i_axi_rvalid && rready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_r  <= '0;
      len_wr_r <= '0;
      len_rd_r <= '0;
      beat_r   <= '0;
    end else begin
      reads_r <= reads_r + READS_W'(ar_fire) - READS_W'(r_fire && i_axi_rlast);
      if (ar_fire) len_wr_r <= len_wr_r + 1'b1;
      if (r_fire) begin
        beat_r <= i_axi_rlast ? '0 : beat_r + 1'b1;
        if (i_axi_rlast) len_rd_r <= len_rd_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_fire) len_r[len_wr_r[BURST_IDX_W-1:0]] <= arlen;
  end

  always_comb begin
    if (i_rst_n && i_axi_rvalid) begin
      assume (reads_r != '0);
      assume (i_axi_rlast == (beat_r == len_r[len_rd_r[BURST_IDX_W-1:0]]));
    end
  end

  // the memory holds its beat until taken
  logic r_hold_r;

  always_ff @(posedge i_clk) r_hold_r <= i_rst_n && i_axi_rvalid && !rready;

  always_comb begin
    if (i_rst_n && r_hold_r) assume (i_axi_rvalid);
  end

  // descriptor queue and request pipeline
  localparam int T_W = 12;
  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int CHUNK_BYTES = CHUNK_W / 8;
  localparam int CCE_BYTES = CCE_LLRS * LLR_IN_W / 8;
  localparam int WIN_BYTES = 2 * BEAT_BYTES;
  localparam int WIN_POS_W = 6;
  localparam int NBEATS_W = 7;
  localparam int DESCS = 8;
  localparam int DESC_IDX_W = $clog2(DESCS);
  localparam int DESC_PTR_W = DESC_IDX_W + 1;

  logic [DESC_IDX_W-1:0] rl_slot;
  logic [DESC_PTR_W-1:0] ar_ahead;
  logic [DESC_PTR_W-1:0] wr_ahead;
  logic desc_ready;
  logic [DESC_PTR_W-1:0] in_pipe;
  logic [T_W-1:0] req_beats;
  logic [DESC_IDX_W-1:0] desc_slot;

  assign rl_slot = u_dut.desc_rl_ptr_r[DESC_IDX_W-1:0];
  assign ar_ahead = u_dut.desc_ar_ptr_r - u_dut.desc_rl_ptr_r;
  assign wr_ahead = u_dut.desc_wr_ptr_r - u_dut.desc_rl_ptr_r;
  assign desc_ready = u_dut.desc_rl_ptr_r != u_dut.desc_wr_ptr_r;
  assign in_pipe = DESC_PTR_W'(u_dut.p1_valid_r) + DESC_PTR_W'(u_dut.p2_valid_r) +
      DESC_PTR_W'(u_dut.p3_valid_r) + DESC_PTR_W'(u_dut.p4_valid_r);

  // lemmas of the memory and the queues
  always_comb begin
    desc_slot = '0;
    req_beats = '0;
    if (i_rst_n) begin
      `FV_QUEUE(
          reads_r <= READS_W'(READS_MAX) && BURST_IDX_W'(len_wr_r - len_rd_r) ==
              BURST_IDX_W'(reads_r) && (len_wr_r - len_rd_r) == (BURST_IDX_W + 1)'(reads_r));
      `FV_QUEUE(u_dut.reads_r == reads_r + READS_W'(u_dut.arvalid_r));
      `FV_QUEUE(u_dut.reads_r <= READS_W'(READS_MAX));
      if (reads_r == '0) `FV_QUEUE(beat_r == '0);
      else `FV_QUEUE(beat_r <= len_r[len_rd_r[BURST_IDX_W-1:0]]);

      `FV_QUEUE(wr_ahead <= DESC_PTR_W'(DESCS));
      if (!desc_ready) `FV_QUEUE(!u_dut.rl_active_r);
      if (u_dut.p1_valid_r)
        `FV_QUEUE(
            u_dut.p1_count_r != '0 && u_dut.p1_count_r <= FETCH_COUNT_W'(FETCH_CCES_MAX) &&
                T_W'(u_dut.p1_count80_r) == T_W'(CCE_BYTES - 1) * T_W'(u_dut.p1_count_r));
      if (u_dut.p2_valid_r)
        `FV_QUEUE(
            u_dut.p2_count_r != '0 && u_dut.p2_count_r <= FETCH_COUNT_W'(FETCH_CCES_MAX) &&
                T_W'(u_dut.p2_len_r) == T_W'(CCE_BYTES) * T_W'(u_dut.p2_count_r));
      if (u_dut.p3_valid_r)
        `FV_QUEUE(
            u_dut.p3_count_r != '0 && u_dut.p3_count_r <= FETCH_COUNT_W'(FETCH_CCES_MAX) &&
                T_W'(u_dut.p3_len_m1_r) + 1'b1 == T_W'(CCE_BYTES) * T_W'(u_dut.p3_count_r));
      if (u_dut.p4_valid_r)
        `FV_QUEUE(
            u_dut.p4_count_r != '0 && u_dut.p4_count_r <= FETCH_COUNT_W'(FETCH_CCES_MAX) &&
                T_W'(u_dut.p4_span_r) + 1'b1 == T_W'(u_dut.p4_low_r[3:0]) +
                T_W'(CCE_BYTES) * T_W'(u_dut.p4_count_r));
      `FV_QUEUE(u_dut.reserved_r == in_pipe + wr_ahead && u_dut.reserved_r <= DESC_PTR_W'(DESCS));
      for (int j = 0; j < DESCS; j++) begin
        desc_slot = DESC_IDX_W'(j) - rl_slot;
        req_beats = T_W'(u_dut.desc_offset_r[j]) +
            T_W'(CCE_BYTES) * T_W'(u_dut.desc_count_r[j]) + T_W'(BEAT_BYTES - 1);
        if (DESC_PTR_W'(desc_slot) < wr_ahead) begin
          `FV_QUEUE(
              u_dut.desc_count_r[j] != '0 &&
                    u_dut.desc_count_r[j] <= FETCH_COUNT_W'(FETCH_CCES_MAX));
          `FV_QUEUE(T_W'(u_dut.desc_beats_r[j]) == (req_beats >> $clog2(BEAT_BYTES)));
        end
      end
    end
  end

  // beats the memory owes: the rest of the bursts whose address was taken, then the address
  // still offered
  logic [T_W-1:0] owed;
  logic [T_W-1:0] offered;
  logic [BURST_IDX_W-1:0] read_slot;

  always_comb begin
    owed = '0;
    read_slot = '0;
    for (int k = 0; k < READS_MAX; k++) begin
      read_slot = BURST_IDX_W'(k) - len_rd_r[BURST_IDX_W-1:0];
      if (READS_W'(read_slot) < reads_r) owed += T_W'(len_r[k]) + 1'b1;
    end
    owed -= T_W'(beat_r);
  end

  assign offered = u_dut.arvalid_r ? T_W'(u_dut.arlen_r) + 1'b1 : '0;

  // bytes of the realigner's request
  logic [T_W-1:0] rl_need;
  logic [T_W-1:0] rl_avail;
  logic [T_W-1:0] rl_left;

  assign rl_left = u_dut.rl_active_r ? T_W'(u_dut.rl_beats_r) : T_W'(u_dut.desc_beats_r[rl_slot]);
  assign rl_need = T_W'(CCE_BYTES) * T_W'(u_dut.rl_cces_left_r) -
      T_W'(CHUNK_BYTES) * T_W'(u_dut.rl_chunk_r);
  assign rl_avail = T_W'(WIN_BYTES) - T_W'(u_dut.rl_pos_r) +
      T_W'(BEAT_BYTES) * T_W'(u_dut.rl_beats_r);

`ifndef FV_QUEUES_ONLY
  // lemmas of the beats owed, one fact each
  localparam int AR_IN_QUEUE = 0;
  localparam int RL_LOADED = 1;
  localparam int AR_LOADED = 2;
  localparam int AR_LEFT = 3;
  localparam int AR_LEN = 4;
  localparam int MEM_LEN = 5;
  localparam int RL_CCES = 6;
  localparam int RL_CCES_MAX = 7;
  localparam int RL_CHUNK = 8;
  localparam int RL_POS = 9;
  localparam int RL_ENOUGH = 10;
  localparam int RL_EXCESS = 11;
  localparam int SLOT_IDLE = 12;
  localparam int SLOT_HEAD = 13;
  localparam int SLOT_LATER = 14;
  localparam int SLOT_SMALL = 15;
  localparam int HEAD_OWED = 16;
  localparam int MEM_OWED = 17;
  localparam int FLIGHT_OWED = 18;
  localparam int FLIGHT_SUM = 19;
  localparam int LEMMAS = 20;

  localparam logic [LEMMAS-1:0] STAGE_LEMMAS = LEMMAS'(2 ** (RL_EXCESS + 1) - 1);
  localparam logic [LEMMAS-1:0] SLOT_LEMMAS = LEMMAS'(2 ** (HEAD_OWED + 1) - 2 ** SLOT_IDLE);
  localparam logic [LEMMAS-1:0] OWED_LEMMAS = LEMMAS'(2 ** MEM_OWED + 2 ** FLIGHT_OWED);
  localparam logic [LEMMAS-1:0] SUM_LEMMAS = LEMMAS'(2 ** FLIGHT_SUM);
`ifdef FV_PROVE
  localparam logic [LEMMAS-1:0] PROVE = `FV_PROVE;
`else
  localparam logic [LEMMAS-1:0] PROVE = '0;
`endif
`ifdef FV_LEMMAS_PROVED
  localparam logic [LEMMAS-1:0] HOLD = '1;
`else
  localparam logic [LEMMAS-1:0] HOLD = '0;
`endif

  // beats addressed and not yet taken, per request slot and in total, and beats owed by the
  // memory, counted beat by beat
  logic [DESCS-1:0][T_W-1:0] flight_r;
  logic [T_W-1:0] flight_total_r;
  logic [T_W-1:0] owed_r;
  logic [DESC_IDX_W-1:0] ar_slot;
  logic [T_W-1:0] flight_sum;

  assign ar_slot = u_dut.desc_ar_ptr_r[DESC_IDX_W-1:0] - 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
      flight_total_r <= '0;
      owed_r <= '0;
    end else begin
      for (int j = 0; j < DESCS; j++) begin
        flight_r[j] <= flight_r[j] +
            ((u_dut.ar_issue && DESC_IDX_W'(j) == ar_slot) ? T_W'(u_dut.beats) : '0) -
            T_W'(u_dut.r_fire && DESC_IDX_W'(j) == rl_slot);
      end
      flight_total_r <= flight_total_r + (u_dut.ar_issue ? T_W'(u_dut.beats) : '0) -
          T_W'(u_dut.r_fire);
      owed_r <= owed_r + (ar_fire ? T_W'(arlen) + 1'b1 : '0) - T_W'(r_fire);
    end
  end

  always_comb begin
    flight_sum = '0;
    for (int j = 0; j < DESCS; j++) flight_sum += flight_r[j];
  end

  logic [LEMMAS-1:0] lemma;
  logic [LEMMAS-1:0] lemma_r;
  logic [BURST_IDX_W-1:0] burst_ahead;
  logic [DESC_IDX_W-1:0] slot_ahead;
  logic [T_W-1:0] to_come;

  always_comb begin
    lemma = '1;
    burst_ahead = '0;
    slot_ahead = '0;
    to_come = '0;
    if (i_rst_n) begin
      lemma[AR_IN_QUEUE] = ar_ahead <= wr_ahead;
      if (u_dut.rl_active_r) lemma[RL_LOADED] = ar_ahead != '0;
      if (u_dut.ar_active_r) lemma[AR_LOADED] = ar_ahead != '0;
      if (u_dut.ar_active_r) lemma[AR_LEFT] = u_dut.rem_r != '0;
      if (u_dut.arvalid_r) lemma[AR_LEN] = u_dut.arlen_r < AXI_LEN_W'(BURST_MAX);
      for (int k = 0; k < READS_MAX; k++) begin
        burst_ahead = BURST_IDX_W'(k) - len_rd_r[BURST_IDX_W-1:0];
        if (READS_W'(burst_ahead) < reads_r) lemma[MEM_LEN] &= len_r[k] < AXI_LEN_W'(BURST_MAX);
      end

      if (u_dut.rl_active_r) begin
        lemma[RL_CCES] = u_dut.rl_cces_left_r != '0;
        lemma[RL_CCES_MAX] = u_dut.rl_cces_left_r <= FETCH_COUNT_W'(FETCH_CCES_MAX);
        lemma[RL_CHUNK] = u_dut.rl_chunk_r < CHUNK_IDX_W'(CCE_CHUNKS);
        lemma[RL_POS] = u_dut.rl_pos_r < WIN_POS_W'(WIN_BYTES + BEAT_BYTES);
        lemma[RL_ENOUGH] = rl_avail >= rl_need;
        lemma[RL_EXCESS] = rl_avail < rl_need + T_W'(BEAT_BYTES);
      end

      // beats of each request still to come: addressed, or left in the address stage
      for (int j = 0; j < DESCS; j++) begin
        slot_ahead = DESC_IDX_W'(j) - rl_slot;
        to_come = flight_r[j] +
            ((u_dut.ar_active_r && DESC_IDX_W'(j) == ar_slot) ? T_W'(u_dut.rem_r) : '0);
        if (DESC_PTR_W'(slot_ahead) >= ar_ahead) lemma[SLOT_IDLE] &= flight_r[j] == '0;
        else if (slot_ahead == '0) lemma[SLOT_HEAD] &= to_come == rl_left;
        else lemma[SLOT_LATER] &= to_come == T_W'(u_dut.desc_beats_r[j]);
        lemma[SLOT_SMALL] &= flight_r[j] < T_W'(2 ** NBEATS_W);
      end
      if (owed_r != '0 && u_dut.rl_active_r && u_dut.rl_beats_r != '0)
        lemma[HEAD_OWED] = flight_r[rl_slot] != '0;

      lemma[MEM_OWED] = owed_r == owed;
      lemma[FLIGHT_OWED] = flight_total_r == owed_r + offered;
      lemma[FLIGHT_SUM] = flight_total_r == flight_sum;
    end
  end

  // a task proves its lemmas in a cycle in which every lemma held in the cycle before, so that
  // together the tasks prove all of them by induction over the cycles
  always_ff @(posedge i_clk) lemma_r <= lemma;

  always_comb begin
    if (i_rst_n) begin
      for (int i = 0; i < LEMMAS; i++) begin
        assume (lemma_r[i]);
        if (PROVE[i]) begin
          assert (lemma[i]);
        end else if (HOLD[i]) begin
          assume (lemma[i]);
        end
      end
    end
  end
`endif
