module tb_ratercv;
  import ht_pkg::*;
  import ht_ref_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int RANDOM_CANDS = 40;
  localparam int AGGREGATION[LEVELS] = '{1, 2, 4, 8, 16};
  localparam int PAYLOADS[5] = '{12, 20, 40, 60, 96};
  localparam int REPEATS_MAX = (CCE_LLRS * 16 + NMAX - 1) / NMAX;
  // below NMAX 512 a level-16 code repeats a position often enough to saturate
  localparam bit SATURATES = REPEATS_MAX * LLR_IN_MAX > LLR_MAX;

  typedef struct {
    code_t code;
    int level;
    bit bank;
    bit error;
    int error_chunk;
    logic [LLR_IN_W-1:0] e_llr[$];
  } cand_t;

  logic clk;
  logic rst_n;
  logic start_valid;
  logic start_ready;
  code_t start_code;
  logic start_bank;
  logic llr_valid;
  logic llr_ready;
  logic [CHUNK_W-1:0] llr_data;
  logic llr_error;
  logic done_valid;
  logic done_ready;
  logic done_error;
  logic [MU_W-1:0] done_mu;
  logic rd_en;
  logic rd_bank;
  logic [1:0][BANK_ROW_W-1:0] rd_row;
  logic [1:0][BANK_ROW_LLRS-1:0][LLR_W-1:0] rd_data;
  logic [1:0] gate_en;

  logic signed [LLR_W-1:0] expected[2][NMAX];
  bit bank_known[2];
  int modes_seen[3];
  int saturated;
  int errors;
  string first_error;
  bit finished;

  ht_ratercv u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_start_valid (start_valid),
      .o_start_ready (start_ready),
      .i_start_code  (start_code),
      .i_start_bank  (start_bank),
      .i_llr_valid   (llr_valid),
      .o_llr_ready   (llr_ready),
      .i_llr_data    (llr_data),
      .i_llr_error   (llr_error),
      .o_done_valid  (done_valid),
      .i_done_ready  (done_ready),
      .o_done_error  (done_error),
      .o_done_mu     (done_mu),
      .i_rd_en       (rd_en),
      .i_rd_bank     (rd_bank),
      .i_rd_row      (rd_row),
      .o_rd_data     (rd_data),
      .i_bank_gate_en(gate_en)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic fail(input string msg);
    if (errors == 0) first_error = msg;
    errors++;
    if (errors <= 10) $display("tb_ratercv: %s", msg);
  endtask

  // mostly large magnitudes, so that repetition saturates, and -32 now and then
  function automatic logic [LLR_IN_W-1:0] random_llr();
    int pick;
    int magnitude;
    pick = $urandom_range(0, 9);
    magnitude = $urandom_range(28, 31);
    if (pick == 0) return LLR_IN_W'(-32);
    if (pick < 3) return LLR_IN_W'(-magnitude);
    if (pick < 6) return LLR_IN_W'(magnitude);
    return LLR_IN_W'($urandom);
  endfunction

  function automatic cand_t make_cand(input int a, input int level, input bit bank);
    cand_t c;
    c.code = ref_code(a, level);
    c.level = level;
    c.bank = bank;
    c.error = ($urandom_range(0, 4) == 0);
    c.error_chunk = $urandom_range(0, 7 * level - 1);
    for (int k = 0; k < CCE_LLRS * level; k++) c.e_llr.push_back(random_llr());
    return c;
  endfunction

  // bank contents from the reference recovery; entries from N on keep the fill value
  task automatic expect_bank(input cand_t c);
    logic signed [7:0] d[NMAX];
    int size;
    ref_recover(c.code, c.e_llr, d);
    size = 1 << c.code.n_log;
    for (int i = 0; i < NMAX; i++) begin
      if (i < size) expected[c.bank][i] = d[i];
      else expected[c.bank][i] = (c.code.mode == RM_SHORTEN) ? LLR_W'(LLR_MAX) : '0;
      if (c.code.mode == RM_REPEAT && (d[i] == LLR_W'(LLR_MAX) || d[i] == LLR_W'(-LLR_MAX))) begin
        saturated++;
      end
    end
    bank_known[c.bank] = 1'b1;
  endtask

  // chunks of 16 LLRs, 7 to a cce, the unused lanes of the last one random
  task automatic send_cand(input cand_t c, input int gap_pct, input int chunks);
    int k;
    k = 0;

    @(negedge clk);
    start_valid = 1'b1;
    start_code  = c.code;
    start_bank  = c.bank;
    while (!start_ready) @(negedge clk);
    @(negedge clk);
    start_valid = 1'b0;
    start_code  = '0;

    for (int m = 0; m < chunks; m++) begin
      int lanes;
      lanes = (m % CCE_CHUNKS == CCE_CHUNKS - 1) ? LAST_CHUNK_LLRS : CHUNK_LLRS;
      while ($urandom_range(1, 100) <= gap_pct) @(negedge clk);
      llr_valid = 1'b1;
      llr_error = c.error && (m == c.error_chunk);
      for (int j = 0; j < CHUNK_LLRS; j++) begin
        llr_data[j*LLR_IN_W+:LLR_IN_W] = (j < lanes) ? c.e_llr[k+j] : LLR_IN_W'($urandom);
      end
      k += lanes;
      while (!llr_ready) @(negedge clk);
      @(negedge clk);
      llr_valid = 1'b0;
      llr_error = 1'b0;
    end
  endtask

  task automatic finish_cand(input cand_t c);
    int wait_cycles;
    int mu;
    wait_cycles = 0;
    while (!done_valid && wait_cycles < 1000) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (!done_valid) begin
      fail($sformatf("A=%0d L=%0d: no done", c.code.a, c.level));
      return;
    end
    repeat ($urandom_range(0, 3)) @(negedge clk);
    if (!done_valid) fail("done_valid dropped before its handshake");
    if (done_error !== c.error) begin
      fail($sformatf(
           "A=%0d L=%0d: done error %0b, expected %0b", c.code.a, c.level, done_error, c.error));
    end
    mu = ref_channel_mu(c.level, c.e_llr);
    if (int'(done_mu) != mu) begin
      fail($sformatf("A=%0d L=%0d: mu %0d, expected %0d", c.code.a, c.level, done_mu, mu));
    end
    done_ready = 1'b1;
    @(negedge clk);
    done_ready = 1'b0;
    gate_en[c.bank] = 1'b0;
  endtask

  task automatic recover(input cand_t c, input int gap_pct);
    gate_en[c.bank] = 1'b1;
    send_cand(c, gap_pct, 7 * c.level);
    finish_cand(c);
    expect_bank(c);
    modes_seen[int'(c.code.mode)]++;
  endtask

  // every row of a bank through both read ports, in opposite order
  task automatic check_bank(input bit bank, input string what);
    if (!bank_known[bank]) return;
    for (int row = 0; row < BANK_ROWS; row++) begin
      @(negedge clk);
      rd_en = 1'b1;
      rd_bank = bank;
      rd_row[0] = BANK_ROW_W'(row);
      rd_row[1] = BANK_ROW_W'(BANK_ROWS - 1 - row);
      @(negedge clk);
      rd_en = 1'b0;
      for (int r = 0; r < 2; r++) begin
        for (int i = 0; i < BANK_ROW_LLRS; i++) begin
          int entry;
          logic signed [LLR_W-1:0] value;
          entry = int'(rd_row[r]) * BANK_ROW_LLRS + i;
          value = rd_data[r][i];
          if (value !== expected[bank][entry]) begin
            fail($sformatf(
                 "%s: bank %0d entry %0d is %0d, expected %0d",
                 what,
                 bank,
                 entry,
                 value,
                 expected[bank][entry]
                 ));
          end
        end
      end
    end
  endtask

  // recovery into one bank while the other is read, as during a decode
  task automatic recover_and_read(input cand_t c, input int gap_pct, input string what);
    fork
      recover(c, gap_pct);
      check_bank(!c.bank, {what, ", other bank"});
    join
    check_bank(c.bank, what);
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic run_all();
    bit bank;
    cand_t c;
    bank = 1'b0;
    reset_dut();

    // the listed payloads at every level, full rate and with gaps
    for (int l = 0; l < LEVELS; l++) begin
      for (int p = 0; p < 5; p++) begin
        if (PAYLOADS[p] + CRC_W > CCE_LLRS * AGGREGATION[l]) continue;
        c = make_cand(PAYLOADS[p], AGGREGATION[l], bank);
        recover_and_read(c, (p % 2 == 0) ? 0 : 40, "listed");
        bank = !bank;
      end
    end

    // random payloads, levels and banks
    for (int i = 0; i < RANDOM_CANDS; i++) begin
      int level;
      int a;
      level = AGGREGATION[$urandom_range(0, LEVELS-1)];
      a = $urandom_range(A_MIN,
                         (A_MAX + CRC_W <= CCE_LLRS * level) ? A_MAX : CCE_LLRS * level - CRC_W);
      c = make_cand(a, level, 1'($urandom_range(0, 1)));
      recover_and_read(c, $urandom_range(0, 60), "random");
    end

    // reset in the middle of a candidate, then a full candidate into the same bank
    c = make_cand(40, 2, 1'b1);
    gate_en[1] = 1'b1;
    send_cand(c, 20, 9);
    reset_dut();
    gate_en = '0;
    bank_known[1] = 1'b0;
    c = make_cand(40, 2, 1'b1);
    recover_and_read(c, 10, "after mid-candidate reset");

    for (int m = 0; m < 3; m++) begin
      if (modes_seen[m] == 0) fail($sformatf("no candidate in rate-matching mode %0d", m));
    end
    if (SATURATES && saturated == 0) fail("no saturated bank entry");
  endtask

  initial begin
    errors = 0;
    finished = 1'b0;
    saturated = 0;
    modes_seen = '{0, 0, 0};
    bank_known = '{1'b0, 1'b0};
    start_valid = 1'b0;
    start_code = '0;
    start_bank = 1'b0;
    llr_valid = 1'b0;
    llr_data = '0;
    llr_error = 1'b0;
    done_ready = 1'b0;
    rd_en = 1'b0;
    rd_bank = 1'b0;
    rd_row = '0;
    gate_en = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    run_all();

    finished = 1'b1;
    $display("ratercv: NMAX %0d, PE %0d, modes %0d / %0d / %0d, %0d saturated entries", NMAX, PE,
             modes_seen[0], modes_seen[1], modes_seen[2], saturated);
    if (errors == 0) $display("TEST ratercv_banks PASS");
    else $display("TEST ratercv_banks FAIL: %s (%0d errors)", first_error, errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    finished = 1'b1;
    $display("TEST ratercv_banks FAIL: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  final begin
    if (!finished) $display("TEST ratercv_banks FAIL: simulation ended early");
  end

endmodule
