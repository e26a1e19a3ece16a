module ht_ccecache
  import ht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_job_start,

    // candidate loads in window order
    input  logic                     i_load_valid,
    output logic                     o_load_ready,
    input  logic [   AXI_ADDR_W-1:0] i_load_base,
    input  logic [        CCE_W-1:0] i_load_cce,
    input  logic [FETCH_COUNT_W-1:0] i_load_count,

    // fetches of missing cce runs
    output logic                     o_fetch_valid,
    input  logic                     i_fetch_ready,
    output logic [   AXI_ADDR_W-1:0] o_fetch_base,
    output logic [        CCE_W-1:0] o_fetch_cce,
    output logic [FETCH_COUNT_W-1:0] o_fetch_count,

    // realigned chunks from the bus
    input  logic                   i_chunk_valid,
    output logic                   o_chunk_ready,
    input  logic [    CHUNK_W-1:0] i_chunk_data,
    input  logic [      CCE_W-1:0] i_chunk_cce,
    input  logic [CHUNK_IDX_W-1:0] i_chunk_idx,
    input  logic                   i_chunk_error,

    // chunks of each candidate in order, 7 per cce
    output logic               o_llr_valid,
    input  logic               i_llr_ready,
    output logic [CHUNK_W-1:0] o_llr_data,
    output logic               o_llr_error
);

endmodule
