module fv_rank
  import ht_pkg::*;
(
    input logic i_clk,

    input logic                                i_load,
    input logic                                i_compare,
    input logic                                i_lane_on,
    input logic [  NODE_BITS_W-1:0]            i_size,
    input logic [NODE_BITS_MAX-1:0][LLR_W-1:0] i_llr
);

  localparam int MAG_W = LLR_W - 1;
  localparam int POS_W = $clog2(NODE_BITS_MAX);
  localparam int RANKED = LIST;

  // compare only in the cycle after a load, as ht_sclnode drives it
  logic loaded_r = 1'b0;

  always_ff @(posedge i_clk) loaded_r <= i_load;

  always_comb begin
    if (loaded_r) assume (!i_load);
    if (i_compare) assume (loaded_r);
    assume (i_size <= NODE_BITS_W'(NODE_BITS_MAX));
  end

`ifdef FV_RANK_ONCE
  // one node from any state
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    assume (i_load == first_r);
  end
`endif

  logic [       RANKED-1:0][POS_W-1:0] pos;
  logic [       RANKED-1:0][MAG_W-1:0] mag;
  logic [NODE_BITS_MAX-1:0]            least;

  ht_sclrank u_rank (
      .i_clk    (i_clk),
      .i_load   (i_load),
      .i_compare(i_compare),
      .i_lane_on(i_lane_on),
      .i_size   (i_size),
      .i_llr    (i_llr),
      .o_pos    (pos),
      .o_mag    (mag),
      .o_least  (least)
  );

  // ranked from the cycle after a compare until the next load
  logic ranked_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (i_load) ranked_r <= 1'b0;
    else if (i_compare) ranked_r <= 1'b1;
  end

`ifdef FV_RANK_HOLD
  // outputs unchanged after the first ranked cycle
  logic held_r = 1'b0;
  logic [RANKED-1:0][POS_W-1:0] pos_r;
  logic [RANKED-1:0][MAG_W-1:0] mag_r;
  logic [NODE_BITS_MAX-1:0] least_r;

  always_ff @(posedge i_clk) begin
    held_r  <= ranked_r && !i_load;
    pos_r   <= pos;
    mag_r   <= mag;
    least_r <= least;
  end

  always_comb begin
    if (ranked_r && held_r) begin
      assert (pos == pos_r);
      assert (mag == mag_r);
      assert (least == least_r);
    end
  end
`else
  // reference ranks, ties to the lower position
  logic [NODE_BITS_MAX-1:0][MAG_W-1:0] magnitude;
  logic [NODE_BITS_MAX-1:0][NODE_BITS_MAX-1:0] precedes;
  logic [NODE_BITS_MAX-1:0][POS_W:0] rank;
  logic [RANKED-1:0][POS_W-1:0] model_pos;
  logic [RANKED-1:0][MAG_W-1:0] model_mag;
  logic [NODE_BITS_MAX-1:0] model_least;
  logic tie;

  // count by pairwise sums, which the solver matches with an adder tree far sooner than a
  // running sum
  function automatic logic [POS_W:0] count(input logic [NODE_BITS_MAX-1:0] flags);
    logic [2*NODE_BITS_MAX-2:0][POS_W:0] sum;
    for (int i = 0; i < NODE_BITS_MAX; i++) sum[NODE_BITS_MAX-1+i] = (POS_W + 1)'(flags[i]);
    for (int i = NODE_BITS_MAX - 2; i >= 0; i--) sum[i] = sum[2*i+1] + sum[2*i+2];
    return sum[0];
  endfunction

  always_comb begin
    for (int i = 0; i < NODE_BITS_MAX; i++) begin
      if (i_lane_on && i < int'(i_size)) magnitude[i] = i_llr[i][MAG_W-1:0];
      else magnitude[i] = '1;
    end

    for (int i = 0; i < NODE_BITS_MAX; i++) begin
      for (int j = 0; j < NODE_BITS_MAX; j++) begin
        if (j < i) precedes[i][j] = magnitude[j] <= magnitude[i];
        else if (j > i) precedes[i][j] = magnitude[j] < magnitude[i];
        else precedes[i][j] = 1'b0;
      end
      rank[i] = count(precedes[i]);
    end

    // the ranks are distinct, so the matches are ORed to spare the solver that proof
    model_pos = '0;
    model_mag = '0;
    for (int i = 0; i < NODE_BITS_MAX; i++) begin
      for (int t = 0; t < RANKED; t++) begin
        if (rank[i] == (POS_W + 1)'(t)) begin
          model_pos[t] = model_pos[t] | POS_W'(i);
          model_mag[t] = model_mag[t] | magnitude[i];
        end
      end
      model_least[i] = rank[i] == '0;
    end

    tie = 1'b0;
    for (int t = 1; t < RANKED; t++) begin
      if (i_lane_on && NODE_BITS_W'(model_pos[t]) < i_size && model_mag[t] == model_mag[t-1])
        tie = 1'b1;
    end
  end

  logic [RANKED-1:0][POS_W-1:0] expect_pos_r;
  logic [RANKED-1:0][MAG_W-1:0] expect_mag_r;
  logic [NODE_BITS_MAX-1:0] expect_least_r;
  logic expect_tie_r;
  logic expect_short_r;

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      expect_pos_r   <= model_pos;
      expect_mag_r   <= model_mag;
      expect_least_r <= model_least;
      expect_tie_r   <= tie;
      expect_short_r <= i_lane_on && i_size < NODE_BITS_W'(RANKED);
    end
  end

  always_comb begin
    if (ranked_r) begin
      for (int t = 0; t < RANKED; t++) begin
        assert (pos[t] == expect_pos_r[t]);
        assert (mag[t] == expect_mag_r[t]);
      end
      assert (least == expect_least_r);
    end
  end

  // a second node with a tie and entries past its size among the ranked, held after its compare
  logic [1:0] nodes_r = '0;
  logic [1:0] held_cycles_r = '0;

  always_ff @(posedge i_clk) begin
    if (i_compare && nodes_r != 2'd3) nodes_r <= nodes_r + 1'b1;
    if (!ranked_r || i_load) held_cycles_r <= '0;
    else if (held_cycles_r != 2'd3) held_cycles_r <= held_cycles_r + 1'b1;
  end

  always_comb begin
    cover (ranked_r && nodes_r == 2'd2 && held_cycles_r == 2'd3 && expect_tie_r && expect_short_r);
  end
`endif

endmodule
