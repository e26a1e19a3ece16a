package ht_pkg;

  // sizes
  parameter int LIST = 8;
  parameter int PE = 64;
  parameter int PE_GROUPS = 4;
  parameter int NMAX = 512;
  parameter int LLR_IN_W = 6;
  parameter int LLR_W = 8;
  parameter int PM_W = 16;
  parameter int CAND_MAX = 48;
  parameter int A_MAX = 96;

  // build options, overridden per build through the top-level parameters
  parameter bit CACHE_EN_DEFAULT = 1'b1;
  parameter bit ADAPTIVE_EN_DEFAULT = 1'b1;

  // derived sizes
  localparam int NMAX_LOG = $clog2(NMAX);
  localparam int LIST_W = $clog2(LIST);
  localparam int CAND_W = $clog2(CAND_MAX);
  localparam int COUNT_W = CAND_W + 1;
  localparam int A_MIN = 12;
  localparam int A_W = 7;
  localparam int CRC_W = 24;
  localparam int RNTI_W = 16;
  localparam int RNTI_MAX = 4;
  localparam int RNTI_COUNT_W = $clog2(RNTI_MAX + 1);
  localparam int RNTI_IDX_W = $clog2(RNTI_MAX);
  localparam int K_MAX = A_MAX + CRC_W;
  localparam int K_W = 7;
  localparam int E_MAX = 1728;
  localparam int E_W = 11;
  localparam int N_LOG_W = 4;
  localparam int N_LOG_MIN = 5;
  localparam int LEVEL_W = 5;
  localparam int CCE_W = 8;
  localparam int LLR_MAX = 2 ** (LLR_W - 1) - 1;
  localparam int LLR_IN_MAX = 2 ** (LLR_IN_W - 1) - 1;
  localparam logic [PM_W-1:0] PM_SAT = '1;

  // channel data
  localparam int CCE_LLRS = 108;
  localparam int CCE_BYTES = 81;
  localparam int CHUNK_LLRS = 16;
  localparam int CCE_CHUNKS = 7;
  localparam int LAST_CHUNK_LLRS = CCE_LLRS - (CCE_CHUNKS - 1) * CHUNK_LLRS;
  localparam int CHUNK_W = CHUNK_LLRS * LLR_IN_W;
  localparam int CHUNK_IDX_W = 3;

  // channel bank rows as read by the decoder
  localparam int BANK_ROW_LLRS = PE;
  localparam int BANK_ROWS = NMAX / BANK_ROW_LLRS;
  localparam int BANK_ROW_W = $clog2(BANK_ROWS);
  localparam int BANK_READ_ROWS = 2;

  // channel and table banks, one written while the decoder reads the other
  localparam int BANKS = 2;

  // decoder tables
  localparam int LEAF_W = NMAX_LOG;
  localparam int FRZ_ROW_BITS = 16;
  localparam int FRZ_ROWS = NMAX / FRZ_ROW_BITS;
  localparam int FRZ_ROW_W = $clog2(FRZ_ROWS);
  localparam int ROLE_W = 7;
  localparam int ROLE_WINDOW = 16;
  localparam int NODE_W = NMAX_LOG + 1;

  // bus widths
  localparam int AXIL_ADDR_W = 12;
  localparam int AXIL_DATA_W = 32;
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 4;
  localparam int AXI_LEN_W = 8;
  localparam int BURST_MAX = 16;
  localparam int READS_MAX = 4;
  localparam int FETCH_CCES_MAX = 16;
  localparam int FETCH_COUNT_W = 5;

  // ring
  localparam int RING_IDX_W = 16;
  localparam int RING_SIZE_MAX = 2 ** (RING_IDX_W - 1);
  localparam int RECORD_BYTES = 16;

  // bus fields, alignment and codes
  localparam int AXIL_STRB_W = AXIL_DATA_W / 8;
  localparam int AXIL_WORD_LOG = $clog2(AXIL_STRB_W);
  localparam int AXI_RESP_W = 2;
  localparam int AXI_SIZE_W = 3;
  localparam int AXI_BURST_W = 2;
  localparam int AXI_CACHE_W = 4;
  localparam int AXI_PROT_W = 3;
  localparam int AXI_ADDR_HI_W = AXI_ADDR_W - AXIL_DATA_W;
  localparam int BEAT_LOG = $clog2(AXI_STRB_W);
  localparam int BURST_LOG = $clog2(BURST_MAX);
  localparam int PAGE_LOG = 12;
  localparam int PAGE_BEATS_LOG = PAGE_LOG - BEAT_LOG;
  localparam int RECORD_LOG = $clog2(RECORD_BYTES);
  localparam int RING_BASE_W = AXI_ADDR_W - RECORD_LOG;
  localparam int RNTIS_PER_WORD = AXIL_DATA_W / RNTI_W;
  localparam int JOB_RNTI_LSB = 8;

  // response bit 1 marks slverr and decerr, bit 0 only tells them apart
  localparam int AXI_RESP_ERROR_BIT = 1;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [AXI_SIZE_W-1:0] AXI_SIZE_BEAT = AXI_SIZE_W'(BEAT_LOG);
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_INCR = 2'd1;
  localparam logic [AXI_CACHE_W-1:0] AXI_CACHE_MODIFIABLE = 4'b0011;

  // job size word
  typedef struct packed {
    logic [AXIL_DATA_W-JOB_RNTI_LSB-RNTI_COUNT_W-1:0] reserved_hi;
    logic [RNTI_COUNT_W-1:0] rnti_count;
    logic [JOB_RNTI_LSB-CAND_W-1:0] reserved_lo;
    logic [CAND_W-1:0] cand_count;
  } job_size_t;

  // bytes under a set strobe from data, the others from old
  function automatic logic [AXIL_DATA_W-1:0] merge_bytes(input logic [AXIL_DATA_W-1:0] old,
                                                         input logic [AXIL_DATA_W-1:0] data,
                                                         input logic [AXIL_STRB_W-1:0] strb);
    logic [AXIL_DATA_W-1:0] merged;
    for (int b = 0; b < AXIL_STRB_W; b++) merged[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    return merged;
  endfunction

  // job queue
  localparam int SLOTS = 4;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int SLOT_WORDS = 64;
  localparam int SLOT_WORD_W = $clog2(SLOT_WORDS);
  localparam int LEVELS = 5;
  localparam int LINES = 2 * LEVELS;
  localparam int LEVEL_IDX_W = $clog2(LEVELS);

  // register map, byte addresses
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_DOORBELL = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_BASE_LO = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_BASE_HI = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_SIZE = 12'h028;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_WR = 12'h02C;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_RD = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_RSV = 12'h034;
  localparam logic [AXIL_ADDR_W-1:0] REG_STAT_PASSES = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_STAT_RERUNS = 12'h044;
  localparam logic [AXIL_ADDR_W-1:0] REG_STAT_ABORTS = 12'h048;
  localparam logic [AXIL_ADDR_W-1:0] REG_STAT_DEPTH = 12'h04C;
  localparam logic [AXIL_ADDR_W-1:0] REG_JOB_BASE = 12'h100;
  localparam logic [31:0] ID_VALUE = 32'h4854_0100;

  // job words, as word offsets inside the staging window
  localparam int JW_LLR_LO = 0;
  localparam int JW_LLR_HI = 1;
  localparam int JW_SIZE = 2;
  localparam int JW_RNTI01 = 3;
  localparam int JW_RNTI23 = 4;
  localparam int JW_LINE = 5;
  localparam int JW_RESERVED = 15;
  localparam int JW_CAND = 16;

  // word fields, search sizes and the mother code compares
  localparam int CAND_A_LSB = 16;
  localparam int CAND_RESERVED_LO_W = CAND_A_LSB - LEVEL_W - CCE_W;
  localparam int CAND_RESERVED_HI_W = AXIL_DATA_W - CAND_A_LSB - A_W;
  localparam int LINE_OFFSET_W = 16;
  localparam int LINE_SLOPE_W = 8;
  localparam int JOB_TABLES = 2;
  localparam int LIST_FIRST = 2;
  localparam int PASSES_MAX = 2;
  localparam int PASSES_W = $clog2(PASSES_MAX + 1);
  localparam int SIZE_CMP_W = 16;

  // irq status bits
  localparam int IRQ_DONE = 0;
  localparam int IRQ_ERROR = 1;

  // open line word, which turns the metric test off
  localparam logic [31:0] LINE_DEFAULT = 32'hFFFF_0000;

  // largest node of each class decoded whole, as log2 of its size, with no limit on rate-0 nodes
  localparam int REP_MAX_LOG = 6;
  localparam int RATE1_MAX_LOG = 4;
  localparam int SPC_MAX_LOG = 4;
  localparam int NODE_BITS_MAX = 2 ** RATE1_MAX_LOG;
  localparam int NODE_BITS_W = $clog2(NODE_BITS_MAX + 1);

  // rejects noiseless one-bit RNTI neighbours, which sit at least 32 above the list's best metric
  localparam int DETECT_MARGIN = 31;

  typedef enum logic [2:0] {
    ST_NOT_FOUND = 3'd0,
    ST_FOUND = 3'd1,
    ST_DUPLICATE = 3'd2,
    ST_BUS_ERROR = 3'd3,
    ST_CONFIG_ERROR = 3'd4
  } status_e;

  typedef enum logic [1:0] {
    RM_REPEAT   = 2'd0,
    RM_PUNCTURE = 2'd1,
    RM_SHORTEN  = 2'd2
  } rm_mode_e;

  typedef enum logic [2:0] {
    NODE_GENERAL = 3'd0,
    NODE_RATE0 = 3'd1,
    NODE_RATE1 = 3'd2,
    NODE_REP = 3'd3,
    NODE_SPC = 3'd4
  } node_class_e;

  // flags of a node, from which its class is formed
  typedef struct packed {
    logic rate0;
    logic rate1;
    logic rep;
    logic spc;
  } node_flags_t;

  // roles of one table read
  typedef logic [ROLE_WINDOW-1:0][ROLE_W-1:0] role_window_t;

  // candidate word of a job
  typedef struct packed {
    logic [CAND_RESERVED_HI_W-1:0] reserved_hi;
    logic [A_W-1:0] a;
    logic [CAND_RESERVED_LO_W-1:0] reserved_lo;
    logic [LEVEL_W-1:0] level;
    logic [CCE_W-1:0] first_cce;
  } cand_word_t;

  // metric line word of a job, the rerun field read from list-2 words only
  localparam int RERUN_W = 8;

  typedef struct packed {
    logic [LINE_OFFSET_W-1:0] offset;
    logic [RERUN_W-1:0] rerun;
    logic [LINE_SLOPE_W-1:0] slope;
  } line_t;

  // by list size (0 for 2, 1 for 8) and level, the words of unwritten line words, listed from
  // list size 8 and from level 16 as packed arrays are
  localparam line_t [1:0][LEVELS-1:0] LINE_DEFAULTS = '{
      '{32'h20CB_0044, 32'h1EBC_0025, 32'h1AC7_0021, 32'h026E_0042, 32'h01F4_0007},
      '{32'h1FA8_0046, 32'h1DC5_0028, 32'h083E_0F57, 32'h02DC_0043, 32'h026E_0903}
  };

  // an offset that never ends a pass and always passes the rerun test
  localparam logic [LINE_OFFSET_W-1:0] LINE_OPEN = 16'hFFFF;

  // rerun offset per unit of the rerun field of a list-2 line word
  localparam int RERUN_UNIT = 64;

  // the channel magnitude mu is the sum of |e_k| shifted right by MU_SHIFT + log2 L
  localparam int MU_SHIFT = 6;
  localparam int MU_W = 6;

  // job header handed to the search unit at job start
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] llr_base;
    logic [COUNT_W-1:0] cand_count;
    logic [RNTI_COUNT_W-1:0] rnti_count;
    logic [RNTI_MAX-1:0][RNTI_W-1:0] rnti;
    line_t [1:0][LEVELS-1:0] line;
  } job_hdr_t;

  // statistics of one job
  typedef struct packed {
    logic [AXIL_DATA_W-1:0] passes;
    logic [AXIL_DATA_W-1:0] reruns;
    logic [AXIL_DATA_W-1:0] aborts;
    logic [AXIL_DATA_W-1:0] depth;
  } job_stats_t;

  // code parameters of one candidate
  typedef struct packed {
    logic [A_W-1:0] a;
    logic [K_W-1:0] k;
    logic [E_W-1:0] e;
    logic [N_LOG_W-1:0] n_log;
    rm_mode_e mode;
  } code_t;

  // one 16-byte record as written to the ring
  typedef struct packed {
    logic [A_MAX-1:0] payload;
    logic [PM_W-1:0] metric;
    logic [CAND_W-1:0] cand;
    logic [RNTI_IDX_W-1:0] rnti_idx;
    logic [2:0] reserved;
    logic aborted;
    logic reran;
    status_e status;
  } record_t;

  // outcome of one decoding pass
  typedef struct packed {
    logic found;
    logic crc_abort;
    logic line_abort;
    logic in_line;
    logic [RNTI_IDX_W-1:0] rnti_idx;
    logic [PM_W-1:0] metric;
    logic [K_W-1:0] depth;
    logic [A_MAX-1:0] payload;
  } pass_result_t;

  // start of a decoding pass
  typedef struct packed {
    code_t code;
    logic list8;
    logic bank;
    logic [RNTI_COUNT_W-1:0] rnti_count;
    logic [RNTI_MAX-1:0][RNTI_W-1:0] rnti;
    line_t line;
    logic [PM_W-1:0] rerun_offset;
    logic [MU_W-1:0] mu;
  } pass_cfg_t;

  // crc24c generator without its x^24 term
  localparam logic [CRC_W-1:0] CRC_POLY = 24'hB2B117;

  typedef logic [CRC_W-1:0] crc_rows_t[K_MAX];
  typedef logic [CRC_W-1:0] crc_inits_t[A_MAX+1];

  // row j is x^(24+j) mod g(x), with the x^23 coefficient at bit 23
  function automatic crc_rows_t crc_rows();
    crc_rows_t rows;
    logic [CRC_W-1:0] r;
    r = CRC_POLY;
    for (int j = 0; j < K_MAX; j++) begin
      rows[j] = r;
      r = {r[CRC_W-2:0], 1'b0} ^ (r[CRC_W-1] ? CRC_POLY : '0);
    end
    return rows;
  endfunction

  localparam crc_rows_t CRC_ROWS = crc_rows();

  // remainder of the 24 leading ones ahead of an A-bit payload
  function automatic crc_inits_t crc_inits();
    crc_inits_t inits;
    crc_rows_t  rows;
    rows = crc_rows();
    for (int a = 0; a <= A_MAX; a++) begin
      inits[a] = '0;
      if (a + CRC_W <= K_MAX) begin
        for (int m = a; m < a + CRC_W; m++) inits[a] ^= rows[m];
      end
    end
    return inits;
  endfunction

  localparam crc_inits_t CRC_INITS = crc_inits();

  // smallest c with 2^c >= x, for x >= 1
  function automatic logic [N_LOG_W-1:0] ceil_log2(input logic [E_W-1:0] x);
    logic [N_LOG_W-1:0] c;
    c = '0;
    for (int b = 1; b <= E_W; b++) begin
      if (x > E_W'(1 << (b - 1))) c = N_LOG_W'(b);
    end
    return c;
  endfunction

  // mother code size, TS 38.212 clause 5.3.1 with nmax 9
  function automatic logic [N_LOG_W-1:0] mother_n_log(input logic [K_W-1:0] k,
                                                      input logic [E_W-1:0] e);
    logic [N_LOG_W-1:0] c;
    logic [N_LOG_W-1:0] n1;
    logic [N_LOG_W-1:0] n2;
    logic [N_LOG_W-1:0] n;
    logic [SIZE_CMP_W-1:0] e8;
    logic [SIZE_CMP_W-1:0] e9;
    logic [SIZE_CMP_W-1:0] k16;
    logic [SIZE_CMP_W-1:0] half;
    c = ceil_log2(e);
    e8 = SIZE_CMP_W'(e) << 3;
    e9 = e8 + SIZE_CMP_W'(e);
    k16 = SIZE_CMP_W'(k) << 4;
    half = (c == 0) ? '0 : (SIZE_CMP_W'(9) << (c - 1));
    n1 = (e8 <= half && k16 < e9) ? c - N_LOG_W'(1) : c;
    n2 = ceil_log2(E_W'(k)) + N_LOG_W'(3);
    n = (n1 < n2) ? n1 : n2;
    if (n > N_LOG_W'(NMAX_LOG)) n = N_LOG_W'(NMAX_LOG);
    if (n < N_LOG_W'(N_LOG_MIN)) n = N_LOG_W'(N_LOG_MIN);
    return n;
  endfunction

  // rate-matching mode, TS 38.212 clause 5.4.1.2
  function automatic rm_mode_e rm_mode(input logic [K_W-1:0] k, input logic [E_W-1:0] e,
                                       input logic [N_LOG_W-1:0] n_log);
    logic [SIZE_CMP_W-1:0] n;
    n = SIZE_CMP_W'(1) << n_log;
    if (SIZE_CMP_W'(e) >= n) return RM_REPEAT;
    if ((SIZE_CMP_W'(k) << 4) <= SIZE_CMP_W'(e) * SIZE_CMP_W'(7)) return RM_PUNCTURE;
    return RM_SHORTEN;
  endfunction

  // level code 1, 2, 4, 8 or 16 to its index 0 to 4
  function automatic logic [LEVEL_IDX_W-1:0] level_index(input logic [LEVEL_W-1:0] level);
    unique case (level)
      5'd1: return LEVEL_IDX_W'(0);
      5'd2: return LEVEL_IDX_W'(1);
      5'd4: return LEVEL_IDX_W'(2);
      5'd8: return LEVEL_IDX_W'(3);
      5'd16: return LEVEL_IDX_W'(4);
      default: return '1;
    endcase
  endfunction

endpackage
