module ht_bus_queue
  import ht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // staging writes and doorbells
    input  logic                   i_req,
    input  logic                   i_req_doorbell,
    input  logic [SLOT_WORD_W-1:0] i_req_word,
    input  logic [AXIL_DATA_W-1:0] i_req_wdata,
    input  logic [AXIL_STRB_W-1:0] i_req_wstrb,
    output logic                   o_req_done,
    output logic                   o_req_error,

    // ring
    input  logic [RING_IDX_W-1:0] i_ring_size,
    input  logic [  RING_IDX_W:0] i_ring_span,
    input  logic [RING_IDX_W-1:0] i_ring_rd,
    input  logic                  i_ring_rd_write,
    input  logic                  i_ring_clear,
    output logic [RING_IDX_W-1:0] o_ring_rsv,

    // queue state
    output logic [SLOT_W:0] o_jobs,
    output logic            o_running,
    output logic            o_waiting,
    input  logic            i_job_done,

    // job handoff
    input  logic                    i_job_req,
    output logic                    o_cand_valid,
    output logic       [CAND_W-1:0] o_cand_idx,
    output cand_word_t              o_cand_word,
    output logic                    o_job_start,
    output job_hdr_t                o_job_hdr
);

  localparam int RAM_DEPTH = SLOTS * SLOT_WORDS;
  localparam int RAM_ADDR_W = SLOT_W + SLOT_WORD_W;
  localparam int HDR_WORDS = JW_RESERVED;
  localparam int OPT_FIRST = JW_RNTI23;
  localparam int OPT_WORDS = HDR_WORDS - OPT_FIRST;
  localparam int SETTLE_W = 3;
  localparam int ROOM_STAGES = 4;
  localparam logic [SETTLE_W-1:0] SETTLE_CYCLES = SETTLE_W'(ROOM_STAGES);
  localparam logic [SLOT_W:0] SLOTS_FULL = (SLOT_W + 1)'(SLOTS);

  typedef enum logic [2:0] {
    RQ_IDLE,
    RQ_STAGE,
    RQ_MERGE,
    RQ_WRITE,
    RQ_CHECK,
    RQ_COMMIT
  } req_state_e;

  // value of an unwritten word
  function automatic logic [AXIL_DATA_W-1:0] word_default(input logic [SLOT_WORD_W-1:0] word);
    for (int s = 0; s < 2; s++) begin
      for (int g = 0; g < LEVELS; g++) begin
        if (word == SLOT_WORD_W'(JW_LINE + LEVELS * s + g)) return LINE_DEFAULTS[s][g];
      end
    end
    return '0;
  endfunction

  // slot bookkeeping
  logic [SLOT_W-1:0] head_r;
  logic [SLOT_W:0] jobs_r;
  logic [SLOT_W:0] started_r;
  logic [SLOT_W-1:0] tail_slot;
  logic [SLOT_W-1:0] next_slot;
  logic tail_free;
  logic [SLOTS-1:0][COUNT_W-1:0] slot_count_r;
  logic [SLOTS-1:0][OPT_WORDS-1:0] slot_opt_written_r;

  // tail staging state
  logic [SLOT_WORDS-1:0] written_r;
  logic [COUNT_W-2:0] stage_count_r;
  logic [RNTI_COUNT_W-1:0] stage_rnti_count_r;
  logic [BEAT_LOG-1:0] stage_llr_low_r;

  // request sequence
  req_state_e req_state_r;
  req_state_e req_state_nxt;
  logic [SLOT_WORD_W-1:0] req_word_r;
  logic [AXIL_DATA_W-1:0] req_wdata_r;
  logic [AXIL_STRB_W-1:0] req_wstrb_r;
  logic [AXIL_DATA_W-1:0] merged_r;
  logic req_done_r;
  logic req_error_r;
  logic stage_read;
  logic stage_write;
  logic commit;

  // doorbell checks
  logic [CAND_MAX-1:0] cand_needed;
  logic check_free_r;
  logic check_words_r;
  logic check_cands_r;
  logic check_count_r;
  logic check_rnti_r;
  logic check_align_r;
  logic check_ring_r;
  logic doorbell_ok;

  // slot ram
  logic ram_en;
  logic ram_we;
  logic [RAM_ADDR_W-1:0] ram_addr;
  logic [AXIL_DATA_W-1:0] ram_rdata;

  // size word fields, the reserved ones unread
  // verilator lint_off UNUSEDSIGNAL
  job_size_t merged_size;
  job_size_t ram_size;
  // verilator lint_on UNUSEDSIGNAL

  // ring room and reserve index
  logic [RING_IDX_W-1:0] rsv_r;
  logic rsv_pend_r;
  logic [RING_IDX_W:0] rsv_sum_r;
  logic [RING_IDX_W+1:0] rsv_wrap;
  logic [RING_IDX_W:0] occ_dist_r;
  logic [RING_IDX_W-1:0] occ_r;
  logic [RING_IDX_W:0] room_r;
  logic [ROOM_STAGES-2:0][COUNT_W-1:0] next_count_r;
  logic [ROOM_STAGES-2:0] pending_r;
  logic room_ok_r;
  logic [SETTLE_W-1:0] settle_r;
  logic settle_reload;
  logic waiting_r;

  // loader
  logic start;
  logic ld_active_r;
  logic [SLOT_W-1:0] ld_slot_r;
  logic [SLOT_WORD_W-1:0] ld_word_r;
  logic [SLOT_WORD_W-1:0] ld_last_word_r;
  logic ld_issue_r;
  logic ld_grant;
  logic ld_data_r;
  logic [SLOT_WORD_W-1:0] ld_data_word_r;
  logic ld_data_last_r;
  logic [OPT_WORDS-1:0] ld_opt_written_r;
  logic job_start_r;
  logic job_start_d_r;
  job_hdr_t hdr_r;

  assign tail_slot = head_r + SLOT_W'(jobs_r);
  assign next_slot = head_r + SLOT_W'(started_r);
  assign tail_free = (jobs_r != SLOTS_FULL);

  // request sequence
  always_comb begin
    req_state_nxt = req_state_r;
    stage_read = 1'b0;
    stage_write = 1'b0;
    commit = 1'b0;

    unique case (req_state_r)
      RQ_IDLE: begin
        if (i_req) req_state_nxt = i_req_doorbell ? RQ_CHECK : RQ_STAGE;
      end

      RQ_STAGE: begin
        if (!tail_free) req_state_nxt = RQ_IDLE;
        else if (req_wstrb_r != '1 && written_r[req_word_r]) begin
          stage_read = 1'b1;
          req_state_nxt = RQ_MERGE;
        end else req_state_nxt = RQ_WRITE;
      end

      RQ_MERGE: req_state_nxt = RQ_WRITE;

      RQ_WRITE: begin
        stage_write   = 1'b1;
        req_state_nxt = RQ_IDLE;
      end

      RQ_CHECK: req_state_nxt = RQ_COMMIT;

      RQ_COMMIT: begin
        commit = doorbell_ok;
        req_state_nxt = RQ_IDLE;
      end

      default: req_state_nxt = RQ_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_state_r <= RQ_IDLE;
      req_done_r  <= 1'b0;
      req_error_r <= 1'b0;
    end else begin
      req_state_r <= req_state_nxt;
      req_done_r  <= 1'b0;
      if (req_state_r == RQ_STAGE && !tail_free) begin
        req_done_r  <= 1'b1;
        req_error_r <= 1'b1;
      end else if (stage_write) begin
        req_done_r  <= 1'b1;
        req_error_r <= 1'b0;
      end else if (req_state_r == RQ_COMMIT) begin
        req_done_r  <= 1'b1;
        req_error_r <= !doorbell_ok;
      end
    end
  end

  assign o_req_done  = req_done_r;
  assign o_req_error = req_error_r;

  always_ff @(posedge i_clk) begin
    if (req_state_r == RQ_IDLE && i_req) begin
      req_word_r  <= i_req_word;
      req_wdata_r <= i_req_wdata;
      req_wstrb_r <= i_req_wstrb;
    end
    if (req_state_r == RQ_STAGE) begin
      merged_r <= merge_bytes(word_default(req_word_r), req_wdata_r, req_wstrb_r);
    end else if (req_state_r == RQ_MERGE) begin
      merged_r <= merge_bytes(ram_rdata, req_wdata_r, req_wstrb_r);
    end
  end

  // tail written flags and the fields the doorbell checks
  assign merged_size = job_size_t'(merged_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || commit) begin
      written_r <= '0;
      stage_count_r <= '0;
      stage_rnti_count_r <= '0;
      stage_llr_low_r <= '0;
    end else if (stage_write) begin
      written_r[req_word_r] <= 1'b1;
      if (req_word_r == SLOT_WORD_W'(JW_SIZE)) begin
        stage_count_r <= merged_size.cand_count;
        stage_rnti_count_r <= merged_size.rnti_count;
      end
      if (req_word_r == SLOT_WORD_W'(JW_LLR_LO)) stage_llr_low_r <= merged_r[BEAT_LOG-1:0];
    end
  end

  // doorbell checks
  always_comb begin
    for (int c = 0; c < CAND_MAX; c++) cand_needed[c] = (COUNT_W - 1)'(c) < stage_count_r;
  end

  always_ff @(posedge i_clk) begin
    if (req_state_r == RQ_CHECK) begin
      check_free_r <= tail_free;
      check_words_r <= written_r[JW_LLR_LO] && written_r[JW_LLR_HI] && written_r[JW_SIZE] &&
          written_r[JW_RNTI01] &&
          (written_r[JW_RNTI23] || stage_rnti_count_r <= RNTI_COUNT_W'(RNTIS_PER_WORD));
      check_cands_r <= &(written_r[JW_CAND+:CAND_MAX] | ~cand_needed);
      check_count_r <= stage_count_r != '0 && stage_count_r <= (COUNT_W - 1)'(CAND_MAX);
      check_rnti_r <= stage_rnti_count_r != '0 && stage_rnti_count_r <= RNTI_COUNT_W'(RNTI_MAX);
      check_align_r <= stage_llr_low_r == '0;
      check_ring_r <= RING_IDX_W'(stage_count_r) <= i_ring_size;
    end
  end

  assign doorbell_ok = check_free_r && check_words_r && check_cands_r && check_count_r &&
      check_rnti_r && check_align_r && check_ring_r;

  // slot counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      jobs_r <= '0;
      started_r <= '0;
    end else begin
      jobs_r <= jobs_r + (SLOT_W + 1)'(commit) - (SLOT_W + 1)'(i_job_done);
      started_r <= started_r + (SLOT_W + 1)'(start) - (SLOT_W + 1)'(i_job_done);
      if (i_job_done) head_r <= head_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_count_r <= '0;
      slot_opt_written_r <= '0;
    end else if (commit) begin
      slot_count_r[tail_slot] <= COUNT_W'(stage_count_r);
      slot_opt_written_r[tail_slot] <= written_r[OPT_FIRST+:OPT_WORDS];
    end
  end

  assign o_jobs = jobs_r;
  assign o_running = (started_r != '0);

  // staging takes the port first, and the loader is still served soon because the slave leaves
  // at least two idle cycles after every staging access
  assign ld_grant = ld_issue_r && !stage_read && !stage_write;

  always_comb begin
    ram_en = stage_read || stage_write || ld_grant;
    ram_we = stage_write;
    if (stage_read || stage_write) ram_addr = {tail_slot, req_word_r};
    else ram_addr = {ld_slot_r, ld_word_r};
  end

  ht_ram_sp #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(AXIL_DATA_W)
  ) u_slot_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(merged_r),
      .o_rdata(ram_rdata)
  );

  // ring room of the next job
  // the count and pending flag are staged with the indices, so STATUS[4] needs no settle wait
  // job done is no reload event because it leaves the next job and its room unchanged
  assign settle_reload = start || rsv_pend_r || commit || i_ring_rd_write || i_ring_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_dist_r <= '0;
      occ_r <= '0;
      room_r <= '0;
      next_count_r <= '0;
      room_ok_r <= 1'b0;
    end else begin
      occ_dist_r <= {1'b0, rsv_r} - {1'b0, i_ring_rd};
      occ_r <= RING_IDX_W'(occ_dist_r[RING_IDX_W] ? occ_dist_r + i_ring_span : occ_dist_r);
      room_r <= {1'b0, i_ring_size} - {1'b0, occ_r};
      next_count_r <= {next_count_r[ROOM_STAGES-3:0], slot_count_r[next_slot]};
      room_ok_r <= room_r >= (RING_IDX_W + 1)'(next_count_r[ROOM_STAGES-2]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r  <= SETTLE_CYCLES;
      pending_r <= '0;
      waiting_r <= 1'b0;
    end else begin
      if (settle_reload) settle_r <= SETTLE_CYCLES;
      else if (settle_r != '0) settle_r <= settle_r - 1'b1;
      pending_r <= {pending_r[ROOM_STAGES-3:0], started_r != jobs_r};
      waiting_r <= pending_r[ROOM_STAGES-2] &&
          room_r < (RING_IDX_W + 1)'(next_count_r[ROOM_STAGES-2]);
    end
  end

  assign o_waiting = waiting_r;

  // reserve index
  assign rsv_wrap  = {1'b0, rsv_sum_r} - {1'b0, i_ring_span};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ring_clear) begin
      rsv_r <= '0;
      rsv_pend_r <= 1'b0;
    end else begin
      rsv_pend_r <= start;
      if (rsv_pend_r) begin
        rsv_r <= rsv_wrap[RING_IDX_W+1] ? rsv_sum_r[RING_IDX_W-1:0] : rsv_wrap[RING_IDX_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) rsv_sum_r <= {1'b0, rsv_r} + (RING_IDX_W + 1)'(slot_count_r[next_slot]);
  end

  assign o_ring_rsv = rsv_r;

  // job start and loader
  // the request of search is ignored in the start cycle and the one after it
  assign start = !ld_active_r && !job_start_r && !job_start_d_r && (started_r != jobs_r) &&
      settle_r == '0 && room_ok_r && i_job_req;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ld_active_r <= 1'b0;
      ld_issue_r <= 1'b0;
      ld_data_r <= 1'b0;
      ld_data_last_r <= 1'b0;
      job_start_r <= 1'b0;
      job_start_d_r <= 1'b0;
    end else begin
      if (start) begin
        ld_active_r <= 1'b1;
        ld_issue_r  <= 1'b1;
      end else if (ld_grant && ld_word_r == ld_last_word_r) begin
        ld_issue_r <= 1'b0;
      end
      ld_data_r <= ld_grant;
      ld_data_last_r <= ld_grant && ld_word_r == ld_last_word_r;
      job_start_r <= ld_data_last_r;
      job_start_d_r <= job_start_r;
      if (ld_data_last_r) ld_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ld_slot_r <= '0;
      ld_word_r <= '0;
      ld_last_word_r <= '0;
      ld_opt_written_r <= '0;
      ld_data_word_r <= '0;
    end else begin
      if (start) begin
        ld_slot_r <= next_slot;
        ld_word_r <= '0;
        ld_last_word_r <= SLOT_WORD_W'(JW_CAND - 1) + SLOT_WORD_W'(slot_count_r[next_slot]);
        ld_opt_written_r <= slot_opt_written_r[next_slot];
      end else if (ld_grant) begin
        ld_word_r <= (ld_word_r == SLOT_WORD_W'(HDR_WORDS - 1)) ? SLOT_WORD_W'(JW_CAND) :
            ld_word_r + 1'b1;
      end
      if (ld_grant) ld_data_word_r <= ld_word_r;
    end
  end

  // header fields
  assign ram_size = job_size_t'(ram_rdata);

  always_ff @(posedge i_clk) begin
    if (start) hdr_r.cand_count <= slot_count_r[next_slot];

    if (ld_data_r) begin
      unique case (ld_data_word_r)
        SLOT_WORD_W'(JW_LLR_LO): hdr_r.llr_base[AXIL_DATA_W-1:0] <= ram_rdata;
        SLOT_WORD_W'(JW_LLR_HI): begin
          hdr_r.llr_base[AXI_ADDR_W-1:AXIL_DATA_W] <= ram_rdata[AXI_ADDR_HI_W-1:0];
        end
        SLOT_WORD_W'(JW_SIZE): hdr_r.rnti_count <= ram_size.rnti_count;
        SLOT_WORD_W'(JW_RNTI01): hdr_r.rnti[0+:RNTIS_PER_WORD] <= ram_rdata;
        SLOT_WORD_W'(JW_RNTI23): begin
          hdr_r.rnti[RNTIS_PER_WORD+:RNTIS_PER_WORD] <= ld_opt_written_r[0] ? ram_rdata : '0;
        end
        default: ;
      endcase
      for (int s = 0; s < 2; s++) begin
        for (int g = 0; g < LEVELS; g++) begin
          if (ld_data_word_r == SLOT_WORD_W'(JW_LINE + LEVELS * s + g)) begin
            hdr_r.line[s][g] <= ld_opt_written_r[JW_LINE-OPT_FIRST+LEVELS*s+g] ? ram_rdata :
                LINE_DEFAULTS[s][g];
          end
        end
      end
    end
  end

  assign o_cand_valid = ld_data_r && (ld_data_word_r >= SLOT_WORD_W'(JW_CAND));
  assign o_cand_idx = CAND_W'(ld_data_word_r - SLOT_WORD_W'(JW_CAND));
  assign o_cand_word = cand_word_t'(ram_rdata);
  assign o_job_start = job_start_r;
  assign o_job_hdr = hdr_r;

  // assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    jobs_r <= SLOTS_FULL && started_r <= jobs_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_job_done |-> started_r != '0 && !(ld_active_r && started_r == (SLOT_W + 1)'(1)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req |-> req_state_r == RQ_IDLE);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    commit |-> tail_free && stage_count_r != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ring_clear |-> jobs_r == '0 && !rsv_pend_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start |-> !rsv_pend_r && slot_count_r[next_slot] != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cand_valid |-> ld_active_r && o_cand_idx < CAND_W'(hdr_r.cand_count));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_start |=> !o_job_start && !start);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_start |-> !start);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (stage_read || stage_write) |-> tail_free);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ring_size != '0 |-> {1'b0, rsv_r} < i_ring_span || i_ring_clear);
`endif

endmodule
