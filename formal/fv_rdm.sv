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

  // previous cycle
  logic ar_wait_r;
  logic r_wait_r;
  logic [AXI_ADDR_W+AXI_LEN_W+AXI_ID_W+3+2+4+3-1:0] ar_past_r;
  logic [AXI_DATA_W+2:0] r_past_r;
  logic [AXI_ADDR_W+AXI_LEN_W+AXI_ID_W+3+2+4+3-1:0] ar_now;
  logic [AXI_DATA_W+2:0] r_now;

  assign ar_now = {araddr, arlen, arid, arsize, arburst, arcache, arprot};
  assign r_now  = {i_axi_rdata, i_axi_rresp, i_axi_rlast};

  always_ff @(posedge i_clk) begin
    ar_wait_r <= i_rst_n && arvalid && !i_axi_arready;
    r_wait_r  <= i_rst_n && i_axi_rvalid && !rready;
    ar_past_r <= ar_now;
    r_past_r  <= r_now;
  end

  // the memory holds its beat until taken
  always_comb begin
    if (i_rst_n && r_wait_r) assume (i_axi_rvalid && r_now == r_past_r);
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

endmodule
