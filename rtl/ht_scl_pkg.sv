package ht_scl_pkg;

  import ht_pkg::*;

  // tree stages: stage k holds the 2^k llrs of one node, the root is the channel bank
  localparam int STAGE_W = 4;
  localparam int MEM_STAGES = NMAX_LOG - 1;
  localparam int PE_LOG = $clog2(PE);
  localparam int PE_GROUP = PE / PE_GROUPS;
  localparam int SUM_W = NMAX - 1;
  localparam int NODE_SUM_W = LLR_W - 1 + $clog2(2 * PE);

  // cycles of one f or g step at stage k, also the rows of stage k - 1
  function automatic int step_chunks(int k);
    return (k - 1 > PE_LOG) ? 2 ** (k - 1 - PE_LOG) : 1;
  endfunction

  // first select index of stage k when the steps of stages 1 .. k - 1 come first
  function automatic int chunk_base(int k);
    int base = 0;
    for (int j = 1; j < k; j++) base += step_chunks(j);
    return base;
  endfunction

  // llrs in one row of stage s
  function automatic int row_llrs(int s);
    return (s > PE_LOG) ? PE : 2 ** s;
  endfunction

  localparam int ROOT_CHUNKS = step_chunks(NMAX_LOG);
  localparam int STEP_CHUNK_W = (ROOT_CHUNKS > 1) ? $clog2(ROOT_CHUNKS) : 1;

  // selects: stage reads, partial-sum reads and row writes
  localparam int RD_SRCS = chunk_base(NMAX_LOG);
  localparam int SUM_SRCS = chunk_base(NMAX_LOG + 1);
  localparam int WR_ROWS = SUM_SRCS - 1;
  localparam int RD_SRC_W = $clog2(RD_SRCS);
  localparam int SUM_SRC_W = $clog2(SUM_SRCS);

  function automatic int rd_index(int k, int c);
    return chunk_base(k) + c;
  endfunction

  function automatic int sum_index(int k, int c);
    return chunk_base(k) + c;
  endfunction

  function automatic int wr_index(int k, int c);
    return chunk_base(k) - 1 + c;
  endfunction

  // step operation
  typedef enum logic {
    OP_F = 1'b0,
    OP_G = 1'b1
  } step_op_e;

  // one tree step as it moves through the read and compute stages
  typedef struct packed {
    logic [STAGE_W-1:0] stage;
    step_op_e op;
    logic [STEP_CHUNK_W-1:0] chunk;
    logic [LEAF_W-1:0] leaf;
    logic frozen;
    logic last;
    logic [ROLE_W-1:0] role;
    logic node;
  } step_t;

  // a node met on the way down that is decoded whole
  function automatic logic node_whole(input node_class_e node_class,
                                      input logic [STAGE_W-1:0] size_log);
    unique case (node_class)
      NODE_RATE0: return 1'b1;
      NODE_REP: return size_log <= STAGE_W'(REP_MAX_LOG);
      NODE_RATE1: return size_log <= STAGE_W'(RATE1_MAX_LOG);
      NODE_SPC: return size_log <= STAGE_W'(SPC_MAX_LOG);
      default: return 1'b0;
    endcase
  endfunction

  // information bits of a node decoded whole
  function automatic logic [NODE_BITS_W-1:0] node_info_count(input node_class_e node_class,
                                                             input logic [STAGE_W-1:0] size_log);
    unique case (node_class)
      NODE_REP: return NODE_BITS_W'(1);
      NODE_RATE1: return NODE_BITS_W'(1) << size_log;
      NODE_SPC: return (NODE_BITS_W'(1) << size_log) - NODE_BITS_W'(1);
      default: return '0;
    endcase
  endfunction

endpackage
