  localparam int POS_W = RING_IDX_W + 1;
  localparam int LOW_W = RING_IDX_W;
  localparam int BEAT_ADDR_W = AXI_ADDR_W - 4;

  // records placed one after another from the ring base, never past the ring end
  logic [RING_IDX_W-1:0] pos_r;
  logic [POS_W-1:0] pos_end;

  assign pos_end = POS_W'(pos_r) + POS_W'(awlen) + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pos_r <= '0;
    else if (aw_fire) pos_r <= (pos_end == POS_W'(size_r)) ? '0 : RING_IDX_W'(pos_end);
  end

  always_comb begin
    if (i_rst_n && awvalid) begin
      assert (pos_end <= POS_W'(size_r));
      assert (awaddr[AXI_ADDR_W-1:4] == base_r + (AXI_ADDR_W - 4)'(pos_r));
    end
  end

  // address stage against the ring position
  logic [BURST_IDX_W-1:0] tail;

  assign tail = u_wrm.burst_tail_r[BURST_IDX_W-1:0];

  always_comb begin
    if (i_rst_n) begin
      if (u_wrm.fresh_r <= 2'd2)
        `FV_LEMMA(u_wrm.low_sum_r == {1'b0, base_r[LOW_W-1:0]} + {1'b0, u_wrm.pos_r});
      if (u_wrm.fresh_r <= 2'd1)
        `FV_LEMMA(
            u_wrm.beat_addr_r == base_r + BEAT_ADDR_W'(u_wrm.pos_r) &&
                {1'b0, u_wrm.beat_addr_r[7:0]} + 9'(u_wrm.limit_r) <= 9'd256);
      `FV_LEMMA(pos_r < size_r);
      if (u_wrm.awvalid_r) begin
        `FV_LEMMA(
            u_wrm.awlen_r < AXI_LEN_W'(BURST_MAX) &&
                {1'b0, u_wrm.awaddr_r[7:0]} + {1'b0, u_wrm.awlen_r} < 9'd256);
        `FV_LEMMA(u_wrm.awaddr_r == base_r + BEAT_ADDR_W'(pos_r) && pos_end <= POS_W'(size_r));
        `FV_LEMMA(u_wrm.pos_r == ((pos_end == POS_W'(size_r)) ? '0 : RING_IDX_W'(pos_end)));
        `FV_LEMMA(POS_W'(u_wrm.burst_len_r[tail-1'b1]) == POS_W'(awlen) + 1'b1);
      end else begin
        `FV_LEMMA(u_wrm.pos_r == pos_r);
      end
    end
  end
