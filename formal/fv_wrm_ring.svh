  localparam int POS_W = RING_IDX_W + 1;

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
