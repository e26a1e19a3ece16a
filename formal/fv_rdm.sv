module fv_rdm
  import ht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                     i_fetch_valid,
    input logic [   AXI_ADDR_W-1:0] i_fetch_base,
    input logic [        CCE_W-1:0] i_fetch_cce,
    input logic [FETCH_COUNT_W-1:0] i_fetch_count,
    input logic                     i_chunk_ready,

    input logic                  i_axi_arready,
    input logic [AXI_DATA_W-1:0] i_axi_rdata,
    input logic [           1:0] i_axi_rresp,
    input logic                  i_axi_rlast,
    input logic                  i_axi_rvalid,

    // the one beat of the first request answered with an error, taken in reset
    input logic [3:0] i_err_beat
);

  `include "fv_rdm_env.svh"

  // previous cycle
  logic ar_wait_r;
  logic [AXI_ADDR_W+AXI_LEN_W+AXI_ID_W+3+2+4+3-1:0] ar_past_r;
  logic [AXI_DATA_W+2:0] r_past_r;
  logic [AXI_ADDR_W+AXI_LEN_W+AXI_ID_W+3+2+4+3-1:0] ar_now;
  logic [AXI_DATA_W+2:0] r_now;

  assign ar_now = {araddr, arlen, arid, arsize, arburst, arcache, arprot};
  assign r_now  = {i_axi_rdata, i_axi_rresp, i_axi_rlast};

  always_ff @(posedge i_clk) begin
    ar_wait_r <= i_rst_n && arvalid && !i_axi_arready;
    ar_past_r <= ar_now;
    r_past_r  <= r_now;
  end

  // the memory holds its beat unchanged until taken
  always_comb begin
    if (i_rst_n && r_hold_r) assume (r_now == r_past_r);
  end

  // nothing is offered or accepted in reset
  always_comb begin
    if (!i_rst_n) assert (!arvalid && !rready);
  end

  // address held with its payload until ready
  always_comb begin
    if (i_rst_n && ar_wait_r) assert (arvalid && ar_now == ar_past_r);
  end

  // INCR bursts of whole beats, 1 to 16 beats, inside one 4 KB page
  always_comb begin
    if (i_rst_n && arvalid) begin
      assert (arburst == 2'd1 && arsize == 3'd4 && araddr[3:0] == '0 && arid == '0);
      assert (arlen < AXI_LEN_W'(BURST_MAX));
      assert ({1'b0, araddr[11:4]} + {1'b0, arlen} < 9'd256);
    end
  end

  // at most four bursts in flight
  always_comb begin
    if (i_rst_n) assert (reads_r <= READS_W'(READS_MAX));
  end

  // read errors: in the first request after reset one beat is answered SLVERR or DECERR, and
  // exactly the chunks with a byte in that beat carry the error flag
  localparam int FIRST_CCES_MAX = 2;

  logic first_taken_r;
  logic [CCE_W-1:0] first_cce_r;
  logic [FETCH_COUNT_W-1:0] first_count_r;
  logic [3:0] first_offset_r;
  logic [3:0] err_beat_r;
  logic [7:0] beats_seen_r;
  logic [7:0] chunks_seen_r;
  logic [7:0] first_beats;
  logic [7:0] first_chunks;
  logic first_beat;
  logic fetch_fire;
  logic chunk_fire;
  logic [11:0] chunk_start;
  logic [11:0] chunk_end;
  logic [CCE_W-1:0] chunk_rel;

  assign fetch_fire   = i_fetch_valid && fetch_ready;
  assign chunk_fire   = chunk_valid && i_chunk_ready;
  assign first_beats  = 8'((12'(first_offset_r) + 12'd81 * 12'(first_count_r) + 12'd15) >> 4);
  assign first_chunks = 8'(7 * first_count_r);
  assign first_beat   = first_taken_r && beats_seen_r < first_beats;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_taken_r <= 1'b0;
      beats_seen_r <= '0;
      chunks_seen_r <= '0;
      err_beat_r <= i_err_beat;
    end else begin
      if (fetch_fire && !first_taken_r) begin
        first_taken_r <= 1'b1;
        first_cce_r <= i_fetch_cce;
        first_count_r <= i_fetch_count;
        first_offset_r <= i_fetch_base[3:0] + i_fetch_cce[3:0];
      end
      if (r_fire && beats_seen_r != 8'hFF) beats_seen_r <= beats_seen_r + 1'b1;
      if (chunk_fire && chunks_seen_r != 8'hFF) chunks_seen_r <= chunks_seen_r + 1'b1;
    end
  end

  always_comb begin
    if (fetch_fire && !first_taken_r) assume (i_fetch_count <= FETCH_COUNT_W'(FIRST_CCES_MAX));
    if (i_rst_n && i_axi_rvalid) begin
      if (first_beat && beats_seen_r == 8'(err_beat_r))
        assume (i_axi_rresp[1]);
        else assume (!i_axi_rresp[1]);
    end
  end

  assign chunk_rel   = chunk_cce - first_cce_r;
  assign chunk_start = 12'(first_offset_r) + 12'd81 * 12'(chunk_rel) + 12'd12 * 12'(chunk_idx);
  assign chunk_end   = chunk_start + ((chunk_idx == 3'd6) ? 12'd8 : 12'd11);

  always_comb begin
    if (i_rst_n && chunk_valid && first_taken_r && chunks_seen_r < first_chunks) begin
      assert (chunk_error == (chunk_start[11:4] <= 8'(err_beat_r) && 8'(err_beat_r) <= chunk_end[11:4]));
      cover (chunk_error && chunk_start[11:4] != chunk_end[11:4]);
      cover (!chunk_error && chunks_seen_r == first_chunks - 1'b1);
    end
  end

  // first request through the pipeline, the descriptors and the realigner
  logic [3:0] first_pipe_r;
  logic first_desc_r;
  logic first_done_r;
  logic [CCE_W-1:0] rl_rel;
  logic [CCE_W-1:0] out_rel;
  logic [7:0] rl_chunks;
  logic [3:0] p1_offset;
  logic [3:0] p2_offset;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_pipe_r <= '0;
      first_desc_r <= 1'b0;
      first_done_r <= 1'b0;
    end else begin
      first_pipe_r <= {first_pipe_r[2:0], fetch_fire && !first_taken_r};
      if (first_pipe_r[3]) first_desc_r <= 1'b1;
      if (first_desc_r && u_dut.rl_done) first_done_r <= 1'b1;
    end
  end

  assign rl_rel = u_dut.rl_cce_r - first_cce_r;
  assign out_rel = u_dut.out_cce_r - first_cce_r;
  assign rl_chunks = 8'(7 * rl_rel) + 8'(u_dut.rl_chunk_r);
  assign p1_offset = u_dut.p1_base_r[3:0] + u_dut.p1_cce_r[3:0];
  assign p2_offset = u_dut.p2_base_r[3:0] + u_dut.p2_prod_r[3:0];

  always_comb begin
    if (i_rst_n) begin
      if (!first_taken_r)
        assert (u_dut.reserved_r == '0 && first_pipe_r == '0 && !first_desc_r &&
                beats_seen_r == '0 && chunks_seen_r == '0);
      if (!first_desc_r)
        assert (u_dut.desc_wr_ptr_r == '0 && u_dut.desc_ar_ptr_r == '0 &&
                u_dut.desc_rl_ptr_r == '0 && !u_dut.ar_active_r && !u_dut.arvalid_r &&
                u_dut.reads_r == '0 && !u_dut.out_valid_r && !first_done_r &&
                beats_seen_r == '0 && chunks_seen_r == '0);
      if (first_taken_r && !first_desc_r)
        assert (first_pipe_r != '0 && (first_pipe_r & (first_pipe_r - 1'b1)) == '0);
      if (first_pipe_r[0]) assert (!u_dut.p2_valid_r);
      if (first_pipe_r[1:0] != '0) assert (!u_dut.p3_valid_r);
      if (first_pipe_r[2:0] != '0) assert (!u_dut.p4_valid_r);
      if (first_desc_r) assert (first_pipe_r == '0);
      assert (first_taken_r || !first_desc_r);
      assert (first_count_r != '0 && first_count_r <= FETCH_COUNT_W'(FIRST_CCES_MAX) ||
              !first_taken_r);

      if (first_pipe_r[0])
        assert (u_dut.p1_valid_r && u_dut.p1_cce_r == first_cce_r &&
                u_dut.p1_count_r == first_count_r && p1_offset == first_offset_r);
      if (first_pipe_r[1])
        assert (u_dut.p2_valid_r && u_dut.p2_cce_r == first_cce_r &&
                u_dut.p2_count_r == first_count_r && p2_offset == first_offset_r &&
                u_dut.p2_prod_r[3:0] == u_dut.p2_cce_r[3:0]);
      if (first_pipe_r[2])
        assert (u_dut.p3_valid_r && u_dut.p3_cce_r == first_cce_r &&
                u_dut.p3_count_r == first_count_r && u_dut.p3_low_r[3:0] == first_offset_r);
      if (first_pipe_r[3])
        assert (u_dut.p4_valid_r && u_dut.p4_cce_r == first_cce_r &&
                u_dut.p4_count_r == first_count_r && u_dut.p4_low_r[3:0] == first_offset_r);

      if (first_desc_r && !first_done_r) begin
        assert (u_dut.desc_rl_ptr_r == '0 && u_dut.desc_wr_ptr_r != '0);
        assert (u_dut.desc_cce_r[0] == first_cce_r && u_dut.desc_count_r[0] == first_count_r &&
                u_dut.desc_offset_r[0] == first_offset_r);
        assert (8'(u_dut.desc_beats_r[0]) == first_beats);
        if (!u_dut.rl_active_r) assert (beats_seen_r == '0 && chunks_seen_r == '0 && !chunk_valid);
      end

      if (first_desc_r && !first_done_r && u_dut.rl_active_r) begin
        assert (rl_rel < CCE_W'(first_count_r) &&
                u_dut.rl_cces_left_r == first_count_r - FETCH_COUNT_W'(rl_rel));
        assert (u_dut.rl_chunk_r < 3'd7 && chunks_seen_r < first_chunks);
        assert (beats_seen_r + 8'(u_dut.rl_beats_r) == first_beats);
        assert (12'(first_offset_r) + 12'd81 * 12'(rl_rel) + 12'd12 * 12'(u_dut.rl_chunk_r) +
                12'd32 == 12'(u_dut.rl_pos_r) + 12'd16 * 12'(beats_seen_r));
        assert (chunks_seen_r + 8'(chunk_valid) == rl_chunks);
        if (beats_seen_r != '0) assert (u_dut.err_new_r == (8'(err_beat_r) == beats_seen_r - 1'b1));
        if (beats_seen_r > 8'd1)
          assert (u_dut.err_old_r == (8'(err_beat_r) == beats_seen_r - 8'd2));
      end

      if (first_done_r && chunks_seen_r < first_chunks)
        assert (chunk_valid && chunks_seen_r == first_chunks - 1'b1);
      if (first_taken_r && chunk_valid && chunks_seen_r < first_chunks)
        assert (u_dut.out_idx_r < 3'd7 && 8'(7 * out_rel) + 8'(u_dut.out_idx_r) == chunks_seen_r);
    end
  end

endmodule
