module fv_wrm_bound
  import ht_pkg::*;
#(
    parameter int RESP_MAX = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic       i_rec_valid,
    input record_t    i_rec,
    input logic       i_rec_last,
    input job_stats_t i_rec_stats,

    // ring set-up, taken in reset
    input logic [AXI_ADDR_W-5:0] i_ring_base,
    input logic [RING_IDX_W-1:0] i_ring_size,

    input logic       i_axi_awready,
    input logic       i_axi_wready,
    input logic [1:0] i_axi_bresp,
    input logic       i_axi_bvalid,

    // the record to follow, chosen when it is taken
    input logic i_pick
);

  localparam int SEQ_W = 8;
  localparam int WAIT_W = $clog2(RESP_MAX) + 1;

  `include "fv_wrm_env.svh"

  assign rec_valid = i_rec_valid;
  assign rec = i_rec;
  assign rec_last = i_rec_last;
  assign rec_stats = i_rec_stats;

  // memory: no address or beat left waiting two cycles running, and the response of a
  // burst within RESP_MAX cycles of the later of its address, its last beat and the response
  // before it
  logic awready_low_r;
  logic wready_low_r;
  logic [WAIT_W-1:0] b_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awready_low_r <= 1'b0;
      wready_low_r <= 1'b0;
      b_wait_r <= '0;
    end else begin
      awready_low_r <= awvalid && !i_axi_awready;
      wready_low_r <= wvalid && !i_axi_wready;
      b_wait_r <= (b_due && !i_axi_bvalid) ? b_wait_r + 1'b1 : '0;
    end
  end

  always_comb begin
    if (i_rst_n) begin
      if (awready_low_r) assume (i_axi_awready);
      if (wready_low_r) assume (i_axi_wready);
      if (b_due && b_wait_r == WAIT_W'(RESP_MAX - 1)) assume (i_axi_bvalid);
    end
  end

  // write responses while records are held: the next one within GAP_MAX cycles of the previous
  // one, or of the record that ended an idle master
  localparam int GAP_MAX = 2 * BURST_MAX + RESP_MAX + 2;

  logic [T_W-1:0] head_len;
  logic held;
  logic [T_W-1:0] gap_r;

  assign head_len = T_W'(u_wrm.burst_len_r[head]);
  assign held = u_wrm.unassigned != '0 || bursts != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || b_fire || !held) gap_r <= '0;
    else gap_r <= gap_r + 1'b1;
  end

  // most cycles until the next response: the burst still to issue, the beats and address of the
  // oldest burst, then the memory
  logic [T_W-1:0] issue_beats;
  logic [T_W-1:0] beats_left;
  logic [T_W-1:0] data_rest;
  logic [T_W-1:0] addr_rest;
  logic [T_W-1:0] rest;

  assign issue_beats = (T_W'(u_wrm.unassigned) + T_W'(u_wrm.fresh_r) < T_W'(BURST_MAX)) ?
      T_W'(u_wrm.unassigned) + T_W'(u_wrm.fresh_r) : T_W'(BURST_MAX);
  assign beats_left = (wl_count_r != b_count_r) ? '0 : head_len - T_W'(w_beat_r);
  assign data_rest = (beats_left == '0) ? '0 :
      u_wrm.wvalid_r ? T_W'(!wready_low_r) + 2 * beats_left - 1'b1 : 2 * beats_left + 1'b1;
  assign addr_rest = (aw_count_r != b_count_r) ? '0 : awready_low_r ? T_W'(1) : T_W'(2);

  always_comb begin
    if (bursts == '0) rest = T_W'(u_wrm.fresh_r) + 2 * issue_beats + T_W'(RESP_MAX) + 1'b1;
    else if (b_due) rest = T_W'(RESP_MAX - 1) - T_W'(b_wait_r);
    else rest = ((data_rest > addr_rest) ? data_rest : addr_rest) + T_W'(RESP_MAX - 1);
  end

  always_comb begin
    if (i_rst_n && held) `FV_LEMMA(gap_r < T_W'(GAP_MAX));
    if (i_rst_n && b_fire) cover (gap_r >= T_W'(24));
  end

`ifdef FV_RECORD
  // one record followed from the cycle it is taken until its write response, and for the last
  // record of a job until the job is done
  localparam int REC_MAX = GAP_MAX * (BURSTS + REC_DEPTH);

  logic [SEQ_W-1:0] in_seq_r;
  logic [SEQ_W-1:0] as_seq_r;
  logic [SEQ_W-1:0] out_seq_r;
  logic track_r;
  logic track_last_r;
  logic answered_r;
  logic [SEQ_W-1:0] track_seq_r;
  logic [T_W-1:0] age_r;
  logic [SEQ_W-1:0] track_ahead;
  logic answer;

  assign track_ahead = track_seq_r - out_seq_r;
  assign answer = track_r && !answered_r && b_fire && T_W'(track_ahead) < head_len;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_seq_r  <= '0;
      as_seq_r  <= '0;
      out_seq_r <= '0;
    end else begin
      if (rec_fire) in_seq_r <= in_seq_r + 1'b1;
      if (u_wrm.issue) as_seq_r <= as_seq_r + SEQ_W'(u_wrm.beats);
      if (b_fire) out_seq_r <= out_seq_r + SEQ_W'(head_len);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= 1'b0;
    end else if (!track_r) begin
      if (rec_fire && i_pick) begin
        track_r <= 1'b1;
        track_last_r <= i_rec_last;
        answered_r <= 1'b0;
        track_seq_r <= in_seq_r;
        age_r <= T_W'(1);
      end
    end else begin
      age_r <= age_r + 1'b1;
      if (answer) begin
        answered_r <= 1'b1;
        if (!track_last_r) track_r <= 1'b0;
      end
      if (answered_r) track_r <= 1'b0;
    end
  end

  always_comb begin
    if (i_rst_n && track_r && !answered_r) assert (age_r <= T_W'(REC_MAX));
    if (i_rst_n && track_r && answered_r) assert (job_done);
    if (i_rst_n && answer && track_last_r) cover (age_r >= T_W'(24));
  end
`endif

`ifdef FV_RECORD
  // records of the bursts in flight, summed from the oldest, and the followed record's place
  logic [BURSTS-1:0][SEQ_W-1:0] upto;
  logic [SEQ_W-1:0] queued;
  logic [SEQ_W-1:0] flight;
  logic track_queued;
  logic [T_W-1:0] track_burst;
  logic [T_W-1:0] responses;

  always_comb begin
    flight = '0;
    for (int k = 0; k < BURSTS; k++) begin
      if (BURST_PTR_W'(k) < bursts) flight += SEQ_W'(u_wrm.burst_len_r[BURST_IDX_W'(k)+head]);
      upto[k] = flight;
    end
  end

  assign queued = track_seq_r - as_seq_r;
  assign track_queued = queued < SEQ_W'(u_wrm.unassigned);

  always_comb begin
    track_burst = '0;
    for (int k = 0; k < BURSTS; k++) begin
      if (BURST_PTR_W'(k) < bursts && upto[k] <= track_ahead) track_burst += 1'b1;
    end
    responses = track_queued ? T_W'(bursts) + T_W'(queued) + 1'b1 : track_burst + 1'b1;
  end
`endif

  // lemmas of the memory wait and the response bound
  always_comb begin
    if (i_rst_n) begin
      if (!b_due) `FV_LEMMA(b_wait_r == '0);
      `FV_LEMMA(b_wait_r < WAIT_W'(RESP_MAX));
      if (!held) `FV_LEMMA(gap_r == '0);
      if (held) `FV_LEMMA(gap_r + rest < T_W'(GAP_MAX));
`ifdef FV_RECORD
      assert (in_seq_r - as_seq_r == SEQ_W'(u_wrm.unassigned));
      assert (as_seq_r - out_seq_r == flight);
      if (track_r && !answered_r) begin
        assert (held && track_ahead < in_seq_r - out_seq_r);
        assert (age_r + T_W'(GAP_MAX - 1) - gap_r + T_W'(GAP_MAX) * (responses - 1'b1) <=
                T_W'(REC_MAX));
        if (track_last_r && track_queued)
          assert (u_wrm.last_pend_r && track_seq_r + 1'b1 == in_seq_r);
        if (track_last_r && !track_queued) begin
          assert (u_wrm.burst_last_r[BURST_IDX_W'(track_burst)+head]);
          assert (track_ahead + 1'b1 == upto[track_burst]);
        end
      end
`endif
    end
  end

endmodule
