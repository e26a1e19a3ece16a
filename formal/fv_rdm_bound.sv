`ifdef FV_GAP
`define FV_WAIT assert
`else
`define FV_WAIT assume
`endif

module fv_rdm_bound
  import ht_pkg::*;
#(
    parameter int RESP_MAX = 64
) (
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
    input logic                  i_axi_rvalid
);

  `include "fv_rdm_env.svh"

  // memory and cache: no address left waiting two cycles running, no chunk three, and the next
  // beat of the oldest burst within RESP_MAX cycles of the later of its address and the beat
  // before it
  localparam int WAIT_W = $clog2(RESP_MAX) + 1;
  localparam int CHUNK_WAIT_MAX = 2;

  logic arready_low_r;
  logic [1:0] chunk_low_r;
  logic [WAIT_W-1:0] r_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arready_low_r <= 1'b0;
      chunk_low_r <= '0;
      r_wait_r <= '0;
    end else begin
      arready_low_r <= arvalid && !i_axi_arready;
      chunk_low_r <= (chunk_valid && !i_chunk_ready) ? chunk_low_r + 1'b1 : '0;
      r_wait_r <= (reads_r != '0 && !i_axi_rvalid) ? r_wait_r + 1'b1 : '0;
    end
  end

`ifndef FV_ANY_TIMING
  always_comb begin
    if (i_rst_n) begin
      if (arready_low_r) assume (i_axi_arready);
      if (chunk_low_r == 2'(CHUNK_WAIT_MAX)) assume (i_chunk_ready);
      if (reads_r != '0 && r_wait_r == WAIT_W'(RESP_MAX - 1)) assume (i_axi_rvalid);
    end
  end
`endif

  // while requests are held, the next chunk taken within GAP_MAX cycles of the previous one, or of
  // the request that ended an idle master
  localparam int LAST_BYTES = LAST_CHUNK_LLRS * LLR_IN_W / 8;
  localparam int GAP_MAX = 2 * RESP_MAX + 13;

  logic chunk_fire;
  logic held;
  logic [T_W-1:0] gap_r;

  assign chunk_fire = chunk_valid && i_chunk_ready;
  assign held = u_dut.reserved_r != '0 || chunk_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || chunk_fire || !held) gap_r <= '0;
    else gap_r <= gap_r + 1'b1;
  end

  always_comb begin
`ifdef FV_GAP
    if (i_rst_n && held) assert (gap_r < T_W'(GAP_MAX));
`endif
    if (i_rst_n && chunk_fire) cover (gap_r >= T_W'(24));
  end

  // most cycles until the next chunk is taken: the address of the next burst, the first one or
  // two beats the realigner waits for, the chunk and the cache
  logic [T_W-1:0] pipe_wait;
  logic [T_W-1:0] ar_wait;
  logic [T_W-1:0] first_beat;
  logic [T_W-1:0] second_from;
  logic [T_W-1:0] take_from;
  logic [T_W-1:0] first_take;
  logic [T_W-1:0] second_beat;
  logic [T_W-1:0] to_fit;
  logic [T_W-1:0] to_emit;
  logic [T_W-1:0] rest;
  logic two_beats;

  assign pipe_wait = u_dut.p4_valid_r ? T_W'(1) : u_dut.p3_valid_r ? T_W'(2) :
      u_dut.p2_valid_r ? T_W'(3) : T_W'(4);

  always_comb begin
    if (u_dut.ar_active_r) begin
      if (!u_dut.page_ok_r) ar_wait = T_W'(1);
      else if (u_dut.arvalid_r) ar_wait = arready_low_r ? T_W'(0) : T_W'(1);
      else ar_wait = '0;
    end else if (u_dut.desc_ar_ptr_r != u_dut.desc_wr_ptr_r) begin
      ar_wait = T_W'(2);
    end else begin
      ar_wait = pipe_wait + T_W'(2);
    end

    if (owed != '0) first_beat = i_axi_rvalid ? '0 : T_W'(RESP_MAX - 1) - T_W'(r_wait_r);
    else if (offered != '0) first_beat = T_W'(!arready_low_r) + T_W'(RESP_MAX);
    else first_beat = ar_wait + T_W'(RESP_MAX + 2);

    if (owed >= T_W'(2)) second_from = '0;
    else if (owed + offered >= T_W'(2)) second_from = T_W'(!arready_low_r);
    else if (owed != '0 || offered != '0) second_from = ar_wait + T_W'(2);
    else second_from = ar_wait + T_W'(4);
    to_fit = (u_dut.rl_active_r || desc_ready) ? '0 : pipe_wait;
    take_from = u_dut.rl_active_r ? '0 : to_fit + 1'b1;
    first_take = (first_beat > take_from) ? first_beat : take_from;
    second_beat = ((first_take > second_from) ? first_take : second_from) + T_W'(RESP_MAX);

    two_beats = 1'b0;
    if (u_dut.rl_active_r) begin
      two_beats = u_dut.rl_pos_r > (u_dut.last_chunk ?
          WIN_POS_W'(WIN_BYTES - LAST_BYTES + BEAT_BYTES) :
          WIN_POS_W'(WIN_BYTES - CHUNK_BYTES + BEAT_BYTES));
      if (u_dut.chunk_fits) to_emit = '0;
      else to_emit = (two_beats ? second_beat : first_take) + 1'b1;
    end else begin
      to_emit = second_beat + 1'b1;
    end

    if (u_dut.out_valid_r) rest = T_W'(CHUNK_WAIT_MAX) - T_W'(chunk_low_r);
    else rest = to_emit + T_W'(CHUNK_WAIT_MAX + 1);
  end

  // lemmas of the wait counters, proved with the bound
  always_comb begin
    if (i_rst_n) begin
`ifndef FV_ANY_TIMING
      if (reads_r == '0) `FV_WAIT(r_wait_r == '0);
      `FV_WAIT(r_wait_r < WAIT_W'(RESP_MAX));
      `FV_WAIT(chunk_low_r <= 2'(CHUNK_WAIT_MAX));
      if (chunk_low_r != '0) `FV_WAIT(u_dut.out_valid_r);
      if (!held) `FV_WAIT(gap_r == '0);
`endif
`ifdef FV_GAP
      if (held) assert (gap_r + rest < T_W'(GAP_MAX));
`endif
    end
  end

endmodule
