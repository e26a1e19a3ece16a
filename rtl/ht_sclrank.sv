module ht_sclrank
  import ht_pkg::*;
#(
    localparam int MAG_W  = LLR_W - 1,
    localparam int POS_W  = $clog2(NODE_BITS_MAX),
    localparam int RANKED = LIST
) (
    input logic i_clk,

    // node start
    input logic                                i_load,
    input logic                                i_compare,
    input logic                                i_lane_on,
    input logic [  NODE_BITS_W-1:0]            i_size,
    input logic [NODE_BITS_MAX-1:0][LLR_W-1:0] i_llr,

    // least reliable positions in rank order
    output logic [       RANKED-1:0][POS_W-1:0] o_pos,
    output logic [       RANKED-1:0][MAG_W-1:0] o_mag,
    output logic [NODE_BITS_MAX-1:0]            o_least
);

  localparam int PAIRS = NODE_BITS_MAX * (NODE_BITS_MAX - 1) / 2;

  typedef logic [NODE_BITS_MAX-1:0] bits_t;

  function automatic int pair_index(input int i, input int j);
    return i * (2 * NODE_BITS_MAX - i - 1) / 2 + j - i - 1;
  endfunction

  function automatic logic [POS_W-1:0] count_ones(input bits_t flags);
    logic [NODE_BITS_MAX-1:0][POS_W:0] part;
    for (int i = 0; i < NODE_BITS_MAX; i++) part[i] = (POS_W + 1)'(flags[i]);
    for (int step = 1; step < NODE_BITS_MAX; step = 2 * step) begin
      for (int i = 0; i + step < NODE_BITS_MAX; i = i + 2 * step) part[i] = part[i] + part[i+step];
    end
    return part[0][POS_W-1:0];
  endfunction

  logic [NODE_BITS_MAX-1:0][MAG_W-1:0] mag_r;
  logic [PAIRS-1:0] first;
  logic [NODE_BITS_MAX-1:0][POS_W-1:0] rank;
  logic [NODE_BITS_MAX-1:0][POS_W-1:0] rank_r;

  // stage 1, magnitudes
  // entries past the node and lanes without a path take the largest magnitude, so they rank behind
  // every position of the node and never carry an x from the core
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      for (int i = 0; i < NODE_BITS_MAX; i++) begin
        mag_r[i] <= (i_lane_on && NODE_BITS_W'(i) < i_size) ? i_llr[i][MAG_W-1:0] : '1;
      end
    end
  end

  // stage 2, every pair of positions, i before j (i < j) when its magnitude is not larger
  for (genvar i = 0; i < NODE_BITS_MAX; i++) begin : g_row
    for (genvar j = i + 1; j < NODE_BITS_MAX; j++) begin : g_col
      assign first[pair_index(i, j)] = mag_r[i] <= mag_r[j];
    end
  end

  // rank of every position
  always_comb begin
    for (int i = 0; i < NODE_BITS_MAX; i++) begin
      bits_t beaten_by;
      for (int other = 0; other < NODE_BITS_MAX; other++) begin
        if (other < i) beaten_by[other] = first[pair_index(other, i)];
        else if (other > i) beaten_by[other] = !first[pair_index(i, other)];
        else beaten_by[other] = 1'b0;
      end
      rank[i] = count_ones(beaten_by);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_compare) rank_r <= rank;
  end

  // stage 3, the eight least reliable
  always_comb begin
    for (int t = 0; t < RANKED; t++) begin
      o_pos[t] = '0;
      o_mag[t] = '0;
      for (int i = 0; i < NODE_BITS_MAX; i++) begin
        o_pos[t] |= rank_r[i] == POS_W'(t) ? POS_W'(i) : '0;
        o_mag[t] |= rank_r[i] == POS_W'(t) ? mag_r[i] : '0;
      end
    end

    for (int i = 0; i < NODE_BITS_MAX; i++) o_least[i] = rank_r[i] == '0;
  end

endmodule
