module tb_frozen;
  import ht_pkg::*;

  localparam int LINES_MAX = 512;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int SKIP_CYCLES_MAX = 3;
  localparam int FULL_CYCLES_MIN = 16;
  localparam int BUILD_CYCLES_MAX = 128;

  typedef struct {
    int a;
    int level;
    int n_log;
    int mode;
    logic [CRC_W-1:0] crc_init;
    logic [NMAX-1:0] frozen;
    int role_count;
    int role[K_MAX];
  } expect_t;

  logic clk;
  logic rst_n;

  logic build_valid;
  logic build_ready;
  code_t build_code;
  logic build_bank;
  logic done_valid;
  logic done_ready;
  logic rd_bank;
  logic [FRZ_ROW_W-1:0] frz_row;
  logic [FRZ_ROW_BITS-1:0] frz_bits;
  logic [ROLE_W-1:0] role_idx;
  logic [15:0][ROLE_W-1:0] roles;
  logic [NODE_W-1:0] node_idx;
  node_class_e node_class;
  logic [CRC_W-1:0] crc_init;
  logic [1:0] gate_en;

  expect_t exp_table[LINES_MAX];
  int line_count;
  int bank_line[2];
  int errors;
  string first_error;
  bit finished;

  ht_frozen u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_build_valid (build_valid),
      .o_build_ready (build_ready),
      .i_build_code  (build_code),
      .i_build_bank  (build_bank),
      .o_done_valid  (done_valid),
      .i_done_ready  (done_ready),
      .i_rd_bank     (rd_bank),
      .i_frz_row     (frz_row),
      .o_frz_bits    (frz_bits),
      .i_role_idx    (role_idx),
      .o_roles       (roles),
      .i_node_idx    (node_idx),
      .o_node_class  (node_class),
      .o_crc_init    (crc_init),
      .i_bank_gate_en(gate_en)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic fail(input string msg);
    if (errors == 0) first_error = msg;
    errors++;
    if (errors <= 10) $display("tb_frozen: %s", msg);
  endtask

  function automatic code_t make_code(input int a, input int level);
    code_t code;
    code.a = A_W'(a);
    code.k = K_W'(a + CRC_W);
    code.e = E_W'(CCE_LLRS * level);
    code.n_log = mother_n_log(code.k, code.e);
    code.mode = rm_mode(code.k, code.e, code.n_log);
    return code;
  endfunction

  // class of heap node v from the expected frozen mask, checked in decreasing priority
  function automatic node_class_e expected_class(input logic [NMAX-1:0] frozen, input int n_log,
                                                 input int v);
    int depth;
    int size;
    int first;
    int frozen_count;
    depth = $clog2(v + 1) - 1;
    size = 1 << (n_log - depth);
    first = (v - (1 << depth)) * size;
    frozen_count = 0;
    for (int i = first; i < first + size; i++) frozen_count += int'(frozen[i]);
    if (frozen_count == size) return NODE_RATE0;
    if (frozen_count == 0) return NODE_RATE1;
    if (frozen_count == size - 1 && !frozen[first+size-1]) return NODE_REP;
    if (frozen_count == 1 && frozen[first]) return NODE_SPC;
    return NODE_GENERAL;
  endfunction

  task automatic load_tables(input string path);
    int fd;
    int count;
    string roles_text;
    int value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open table dump '%s'", path));
      return;
    end
    line_count = 0;
    while (!$feof(
        fd
    ) && line_count < LINES_MAX) begin
      expect_t e;
      count = $fscanf(
          fd,
          "%d %d %d %d %h %h %s\n",
          e.a,
          e.level,
          e.n_log,
          e.mode,
          e.crc_init,
          e.frozen,
          roles_text
      );
      if (count != 7) break;
      e.role_count = 0;
      value = 0;
      for (int c = 0; c <= roles_text.len(); c++) begin
        if (c == roles_text.len() || roles_text[c] == ",") begin
          if (e.role_count < K_MAX) e.role[e.role_count] = value;
          e.role_count++;
          value = 0;
        end else begin
          value = value * 10 + int'(roles_text[c]) - int'("0");
        end
      end
      exp_table[line_count] = e;
      line_count++;
    end
    $fclose(fd);
    if (line_count == 0) fail($sformatf("no lines in table dump '%s'", path));
  endtask

  // one build through the handshakes, with the clock enable window of the search unit
  task automatic start_build(input code_t code, input bit bank);
    @(negedge clk);
    build_valid = 1'b1;
    build_code  = code;
    build_bank  = bank;
    while (!build_ready) @(negedge clk);
    @(negedge clk);
    build_valid   = 1'b0;
    gate_en[bank] = 1'b1;
  endtask

  task automatic run_build(input code_t code, input bit bank, output int cycles);
    start_build(code, bank);
    cycles = 1;
    while (!done_valid) begin
      @(negedge clk);
      cycles++;
      if (cycles > 4 * BUILD_CYCLES_MAX) break;
    end
    repeat ($urandom_range(0, 2)) @(negedge clk);
    done_ready = 1'b1;
    @(negedge clk);
    done_ready = 1'b0;
    if (done_valid) fail("done_valid stayed high after its handshake");
    @(negedge clk);
    gate_en[bank] = 1'b0;
  endtask

  task automatic check_bank(input bit bank, input int index, input string what);
    expect_t e;
    code_t code;
    int n;
    e = exp_table[index];
    code = make_code(e.a, e.level);
    n = 1 << e.n_log;

    @(negedge clk);
    rd_bank = bank;
    #1;
    if (crc_init !== e.crc_init) begin
      fail($sformatf(
           "%s A=%0d L=%0d bank %0d: crc init %06h, expected %06h",
           what,
           e.a,
           e.level,
           bank,
           crc_init,
           e.crc_init
           ));
    end

    for (int row = 0; row < FRZ_ROWS; row++) begin
      frz_row = FRZ_ROW_W'(row);
      @(negedge clk);
      if (frz_bits !== e.frozen[row*FRZ_ROW_BITS+:FRZ_ROW_BITS]) begin
        fail($sformatf(
             "%s A=%0d L=%0d bank %0d: frozen row %0d is %04h, expected %04h",
             what,
             e.a,
             e.level,
             bank,
             row,
             frz_bits,
             e.frozen[row*FRZ_ROW_BITS+:FRZ_ROW_BITS]
             ));
      end
    end

    for (int idx = 0; idx < int'(code.k); idx++) begin
      role_idx = ROLE_W'(idx);
      @(negedge clk);
      for (int i = 0; i < 16; i++) begin
        if (idx + i < int'(code.k) && int'(roles[i]) != e.role[idx+i]) begin
          fail($sformatf(
               "%s A=%0d L=%0d bank %0d: role %0d is %0d, expected %0d",
               what,
               e.a,
               e.level,
               bank,
               idx + i,
               roles[i],
               e.role[idx+i]
               ));
        end
      end
    end

    for (int v = 1; v < 2 * n; v++) begin
      node_class_e want;
      node_idx = NODE_W'(v);
      want = expected_class(e.frozen, e.n_log, v);
      @(negedge clk);
      if (node_class !== want) begin
        fail($sformatf(
             "%s A=%0d L=%0d bank %0d: node %0d class %0d, expected %0d",
             what,
             e.a,
             e.level,
             bank,
             v,
             node_class,
             want
             ));
      end
    end
  endtask

  task automatic build_and_check(input int index, input bit bank, input bit expect_skip,
                                 input string what);
    expect_t e;
    code_t code;
    int cycles;
    e = exp_table[index];
    code = make_code(e.a, e.level);
    run_build(code, bank, cycles);
    if (expect_skip && cycles > SKIP_CYCLES_MAX) begin
      fail($sformatf("%s A=%0d L=%0d: repeated build took %0d cycles", what, e.a, e.level, cycles));
    end
    if (!expect_skip && cycles < FULL_CYCLES_MIN) begin
      fail($sformatf("%s A=%0d L=%0d: build skipped (%0d cycles)", what, e.a, e.level, cycles));
    end
    if (cycles > BUILD_CYCLES_MAX) begin
      fail($sformatf("%s A=%0d L=%0d: build took %0d cycles", what, e.a, e.level, cycles));
    end
    bank_line[bank] = index;
    check_bank(bank, index, what);
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    string path;

    errors = 0;
    finished = 1'b0;
    build_valid = 1'b0;
    build_code = '0;
    build_bank = 1'b0;
    done_ready = 1'b0;
    rd_bank = 1'b0;
    frz_row = '0;
    role_idx = '0;
    node_idx = '0;
    gate_en = '0;
    bank_line = '{-1, -1};
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (!$value$plusargs("TABLES=%s", path)) path = "build/vectors/tables.txt";
    load_tables(path);
    if (errors == 0) run_all();

    finished = 1'b1;
    if (errors == 0) $display("TEST frozen_tables PASS");
    else $display("TEST frozen_tables FAIL: %s (%0d errors)", first_error, errors);
    $finish;
  end

  task automatic run_all();
    code_t code;
    int index;

    reset_dut();

    // code parameters against the dump
    for (int i = 0; i < line_count; i++) begin
      code = make_code(exp_table[i].a, exp_table[i].level);
      if (int'(code.n_log) != exp_table[i].n_log || int'(code.mode) != exp_table[i].mode) begin
        fail($sformatf(
             "A=%0d L=%0d: n_log %0d mode %0d, expected %0d %0d",
             exp_table[i].a,
             exp_table[i].level,
             code.n_log,
             code.mode,
             exp_table[i].n_log,
             exp_table[i].mode
             ));
      end
      if (exp_table[i].role_count != int'(code.k)) begin
        fail($sformatf(
             "A=%0d L=%0d: %0d roles in the dump",
             exp_table[i].a,
             exp_table[i].level,
             exp_table[i].role_count
             ));
      end
    end

    // every (A, L), alternating banks, each followed by a repeated build into the same bank
    for (int i = 0; i < line_count; i++) begin
      bit bank;
      bank = 1'(i % 2);
      build_and_check(i, bank, 1'b0, "build");
      if (bank_line[!bank] >= 0) check_bank(!bank, bank_line[!bank], "other bank");
      build_and_check(i, bank, 1'b1, "repeat");
      if (bank_line[!bank] >= 0) check_bank(!bank, bank_line[!bank], "other bank after repeat");
    end

    // the same (K, E) in the other bank still needs a full build
    index = line_count / 3;
    build_and_check(index, 1'b0, 1'b0, "tag bank 0");
    build_and_check(index, 1'b1, 1'b0, "tag bank 1");
    build_and_check(index, 1'b0, 1'b1, "tag bank 0 again");

    // reset clears both tags
    reset_dut();
    build_and_check(index, 1'b0, 1'b0, "after reset bank 0");
    build_and_check(index, 1'b1, 1'b0, "after reset bank 1");

    // reset in the middle of a build, then the same build again in full
    index = line_count / 2;
    build_and_check(index, 1'b1, 1'b0, "before mid-build reset");
    start_build(make_code(exp_table[index+1].a, exp_table[index+1].level), 1'b1);
    repeat (10) @(negedge clk);
    reset_dut();
    gate_en = '0;
    build_and_check(index + 1, 1'b1, 1'b0, "after mid-build reset");
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    finished = 1'b1;
    $display("TEST frozen_tables FAIL: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  final begin
    if (!finished) $display("TEST frozen_tables FAIL: simulation ended early");
  end

endmodule
