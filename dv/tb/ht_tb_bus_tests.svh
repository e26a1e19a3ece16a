// register, queue, ring and interrupt tests. Their jobs hold only invalid candidates, so
// every record follows from the record rules without decoding

// one invalid candidate of each kind in turn
function cand_word_t bad_cand(int i);
  case (i % 8)
    0: return make_cand(i % 200, 3, 40);
    1: return make_cand(i % 200, 2, 11);
    2: return make_cand(i % 200, 4, 97);
    3: return make_cand(i % 200, 1, 90);
    4: return make_cand(250, 8, 40);
    5: return make_cand(i % 200, 0, 40);
    6: return make_cand(i % 200, 16, 0);
    default: return make_cand(i % 200, 31, 40);
  endcase
endfunction

function job_c config_job(int count, int rnti_count = 1);
  job_c job;
  job = new();
  job.base = LLR_AT;
  job.rnti_count = rnti_count;
  for (int r = 0; r < RNTI_MAX; r++) job.rnti[r] = 16'(16'h4000 + 16'h0101 * r);
  for (int i = 0; i < count; i++) job.cand.push_back(bad_cand(i));
  expect_job(job);
  return job;
endfunction

// records up to g written back and handed to the ring
task drain_ring(longint upto, string what);
  wait_until_done(upto, what);
  for (longint g = g_read; g < upto; g++) check_record(g);
  g_freed_sent = upto;
  reg_write(REG_RING_RD, 32'(ring_index(upto)), OKAY, 4'hF, {what, ": RING_RD"});
  g_read  = upto;
  g_freed = upto;
  ring_rd = ring_index(upto);
  note_room();
endtask

task wait_until_done(longint upto, string what, int limit = 200_000);
  longint start;
  start = vif.cycle;
  while (g_done < upto) begin
    @(posedge vif.clk);
    if (vif.cycle - start > limit) begin
      tb_error($sformatf(
               "%s: %0d of %0d records written after %0d cycles", what, g_done, upto, limit));
      return;
    end
  end
endtask

task run_config_job(job_c job, string what);
  stage_job(job);
  doorbell(job, OKAY, what);
  drain_ring(g_total, what);
endtask

task expect_status(int queued, bit running, bit waiting, string what);
  reg_expect(REG_STATUS, {27'h0, waiting, running, 3'(queued)}, {what, ": STATUS"});
endtask

task wait_b_waiting(string what);
  longint start;
  start = vif.cycle;
  while (mem.responses_waiting == 0) begin
    @(posedge vif.clk);
    if (vif.cycle - start > 20_000) begin
      tb_error($sformatf("%s: no record write reached the memory", what));
      return;
    end
  end
endtask

task release_b();
  @(negedge vif.clk);
  mem.b_hold = 1'b0;
endtask

task run_bus_test(string name, output bit handled, output string why);
  handled = 1'b1;
  why = "";
  case (name)
    "reg_reset": test_reg_reset();
    "reg_strobes": test_reg_strobes();
    "ring_regs": test_ring_regs();
    "ring_strobes": test_ring_strobes();
    "doorbell_checks": test_doorbell_checks();
    "written_flags": test_written_flags();
    "queue_full": test_queue_full();
    "status_wait": test_status_wait();
    "status_start": test_status_start();
    "queue_config": test_queue_config();
    "ring_wrap": test_ring_wrap();
    "irq": test_irq();
    "irq_race": test_irq_race(IRQ_DONE);
    "irq_race_error": test_irq_race(IRQ_ERROR);
    "queue_order": test_queue_order();
    "reset_traffic": test_reset_traffic(why);
    "rand_init": test_rand_init();
    "write_error": test_write_error();
    default: handled = 1'b0;
  endcase
endtask

// reset values and access types of every register
task test_reg_reset();
  logic [31:0] data;
  logic [1:0] resp;
  logic [AXIL_ADDR_W-1:0] unmapped[$];
  logic [AXIL_ADDR_W-1:0] read_only[$];

  reg_expect(REG_ID, ID_VALUE, "ID");
  reg_expect(REG_STATUS, 0, "STATUS");
  reg_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS");
  reg_expect(REG_IRQ_ENABLE, 0, "IRQ_ENABLE");
  reg_expect(REG_DOORBELL, 0, "DOORBELL");
  reg_expect(REG_RING_BASE_LO, 0, "RING_BASE_LO");
  reg_expect(REG_RING_BASE_HI, 0, "RING_BASE_HI");
  reg_expect(REG_RING_SIZE, 0, "RING_SIZE");
  reg_expect(REG_RING_WR, 0, "RING_WR");
  reg_expect(REG_RING_RD, 0, "RING_RD");
  reg_expect(REG_RING_RSV, 0, "RING_RSV");
  reg_expect(REG_STAT_PASSES, 0, "STAT_PASSES");
  reg_expect(REG_STAT_RERUNS, 0, "STAT_RERUNS");
  reg_expect(REG_STAT_ABORTS, 0, "STAT_ABORTS");
  reg_expect(REG_STAT_DEPTH, 0, "STAT_DEPTH");
  if (vif.irq !== 1'b0) tb_error("o_irq high after reset");

  // staging window reads zero, word 15 is unmapped
  for (int w = 0; w < SLOT_WORDS; w++) begin
    if (w == JW_RESERVED) continue;
    reg_expect(REG_JOB_BASE + AXIL_ADDR_W'(4 * w), 0, $sformatf("job word %0d", w));
  end
  reg_read(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_RESERVED), data, DECERR, "job word 15");
  reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_RESERVED), 32'hFFFF_FFFF, DECERR, 4'hF,
            "job word 15");

  // unmapped offsets
  unmapped = '{
      12'h004,
      12'h018,
      12'h01C,
      12'h038,
      12'h03C,
      12'h050,
      12'h07C,
      12'h080,
      12'h0FC,
      12'h200,
      12'h204,
      12'h3FC,
      12'h400,
      12'h800,
      12'hC00,
      12'hFFC
  };
  foreach (unmapped[i]) begin
    reg_read(unmapped[i], data, DECERR, "unmapped");
    reg_write(unmapped[i], 32'hFFFF_FFFF, DECERR, 4'hF, "unmapped");
  end

  // read-only registers refuse writes and keep their value
  read_only = '{
      REG_ID,
      REG_STATUS,
      REG_RING_WR,
      REG_RING_RSV,
      REG_STAT_PASSES,
      REG_STAT_RERUNS,
      REG_STAT_ABORTS,
      REG_STAT_DEPTH
  };
  foreach (read_only[i]) reg_write(read_only[i], 32'hFFFF_FFFF, SLVERR, 4'hF, "read-only");
  reg_expect(REG_ID, ID_VALUE, "ID after write");
  reg_expect(REG_STATUS, 0, "STATUS after write");
  reg_expect(REG_RING_WR, 0, "RING_WR after write");
  reg_expect(REG_RING_RSV, 0, "RING_RSV after write");
  reg_expect(REG_STAT_PASSES, 0, "STAT_PASSES after write");
  reg_expect(REG_STAT_DEPTH, 0, "STAT_DEPTH after write");

  // writable fields and reserved bits
  reg_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
  reg_expect(REG_IRQ_ENABLE, 32'h3, "IRQ_ENABLE reserved bits");
  if (vif.irq !== 1'b0) tb_error("o_irq high with no status bit set");
  reg_write(REG_IRQ_ENABLE, 32'h0);
  reg_write(REG_RING_BASE_LO, 32'hFFFF_FFFF);
  reg_expect(REG_RING_BASE_LO, 32'hFFFF_FFF0, "RING_BASE_LO low bits");
  reg_write(REG_RING_BASE_HI, 32'hFFFF_FFFF);
  reg_expect(REG_RING_BASE_HI, 32'h0000_00FF, "RING_BASE_HI reserved bits");
  reg_write(REG_RING_SIZE, 32'h0000_8000);
  reg_expect(REG_RING_SIZE, 32'h0000_8000, "RING_SIZE at its largest");
  reg_write(REG_RING_RD, 32'h0);
  reg_expect(REG_RING_RD, 0, "RING_RD");
  reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  reg_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS after clearing nothing");
  reg_write(REG_RING_BASE_LO, 32'h0);
  reg_write(REG_RING_BASE_HI, 32'h0);
  reg_expect(REG_RING_BASE_LO, 0, "RING_BASE_LO cleared");

  // write-only registers read zero
  reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_LLR_LO), 32'h1234_5670);
  reg_expect(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_LLR_LO), 0, "staging word read back");
  reg_expect(REG_DOORBELL, 0, "DOORBELL read");

  // any AxPROT is accepted
  host.read(REG_ID, data, resp, -1, 3'b111);
  if (resp !== OKAY || data !== ID_VALUE)
    tb_error($sformatf("ID read with ARPROT 7: %s %08h", resp_name(resp), data));
  host.write(REG_IRQ_ENABLE, 32'h2, 4'hF, resp, -1, 3'b101);
  if (resp !== OKAY) tb_error($sformatf("write with AWPROT 5 answered %s", resp_name(resp)));
  reg_expect(REG_IRQ_ENABLE, 32'h2, "IRQ_ENABLE written with AWPROT 5");
  expect_status(0, 0, 0, "end");
endtask

// byte strobes on every kind of writable register
task test_reg_strobes();
  job_c job;
  job_c first;

  reg_write(REG_IRQ_ENABLE, 32'h3, OKAY, 4'b0000);
  reg_expect(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE, no strobe");
  reg_write(REG_IRQ_ENABLE, 32'h3, OKAY, 4'b0001);
  reg_expect(REG_IRQ_ENABLE, 32'h3, "IRQ_ENABLE, byte 0");
  reg_write(REG_IRQ_ENABLE, 32'h0, OKAY, 4'b1110);
  reg_expect(REG_IRQ_ENABLE, 32'h3, "IRQ_ENABLE, bytes 1 to 3");
  reg_write(REG_IRQ_ENABLE, 32'h0, OKAY, 4'b0001);

  reg_write(REG_RING_BASE_LO, 32'h1122_3340);
  reg_write(REG_RING_BASE_LO, 32'hAABB_CCD0, OKAY, 4'b0101);
  reg_expect(REG_RING_BASE_LO, 32'h11BB_33D0, "RING_BASE_LO, bytes 0 and 2");
  reg_write(REG_RING_BASE_LO, 32'hAABB_CCD0, OKAY, 4'b1010);
  reg_expect(REG_RING_BASE_LO, 32'hAABB_CCD0, "RING_BASE_LO, bytes 1 and 3");
  reg_write(REG_RING_BASE_HI, 32'h0000_00AB, OKAY, 4'b0001);
  reg_write(REG_RING_BASE_HI, 32'h0000_0012, OKAY, 4'b1110);
  reg_expect(REG_RING_BASE_HI, 32'h0000_00AB, "RING_BASE_HI, upper bytes");

  reg_write(REG_RING_SIZE, 32'h0000_0030);
  reg_write(REG_RING_SIZE, 32'h0000_0100, OKAY, 4'b0010);
  reg_expect(REG_RING_SIZE, 32'h0000_0130, "RING_SIZE, byte 1");
  reg_write(REG_RING_SIZE, 32'h0000_0000, SLVERR, 4'b0011, "RING_SIZE merged to zero");
  reg_expect(REG_RING_SIZE, 32'h0000_0130, "RING_SIZE after a refused write");
  reg_write(REG_RING_SIZE, 32'h0000_8100, SLVERR, 4'b0010, "RING_SIZE merged above 32768");
  reg_write(REG_RING_SIZE, 32'h0000_0000, OKAY, 4'b0000, "RING_SIZE, no strobe");
  reg_expect(REG_RING_SIZE, 32'h0000_0130, "RING_SIZE, no strobe");

  // staging words merge their bytes, and the job runs with the merged words
  set_ring(RING_AT, 64);
  set_irq_enable(2'b11);
  job = config_job(5);
  stage_job(job);
  reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_SIZE), 32'h0000_0003, OKAY, 4'b0001,
            "candidate count byte");
  first = config_job(3);
  doorbell(first, OKAY, "job with a merged size word");
  drain_ring(g_total, "merged size word");
  reg_expect(REG_RING_RSV, 3, "RING_RSV after three records");

  job = config_job(2);
  stage_job(job);
  reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_LLR_LO), 32'hFFFF_FF08, OKAY, 4'b0001,
            "LLR base low byte");
  doorbell(null, SLVERR, "base made unaligned through one byte");
  reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_LLR_LO), 32'h0000_0000, OKAY, 4'b0001,
            "LLR base low byte");
  doorbell(job, OKAY, "base aligned again");
  drain_ring(g_total, "aligned base");

  job = config_job(2);
  stage_job(job);
  reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_SIZE), 32'h0000_0000, OKAY, 4'b0010,
            "RNTI count byte");
  doorbell(null, SLVERR, "RNTI count cleared through byte 1");
  reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_SIZE), 32'h0000_0100, OKAY, 4'b0010,
            "RNTI count byte");
  doorbell(job, OKAY, "RNTI count restored");
  drain_ring(g_total, "RNTI count restored");

  // the interrupt status clears only the bytes written
  reg_expect(REG_IRQ_STATUS, 32'h3, "IRQ_STATUS after jobs with config errors");
  reg_write(REG_IRQ_STATUS, 32'h3, OKAY, 4'b0000);
  reg_expect(REG_IRQ_STATUS, 32'h3, "IRQ_STATUS, no strobe");
  reg_write(REG_IRQ_STATUS, 32'h3, OKAY, 4'b1110);
  reg_expect(REG_IRQ_STATUS, 32'h3, "IRQ_STATUS, upper strobes");
  reg_write(REG_IRQ_STATUS, 32'h1, OKAY, 4'b0001);
  reg_expect(REG_IRQ_STATUS, 32'h2, "IRQ_STATUS, DONE cleared");
  reg_write(REG_IRQ_STATUS, 32'h2, OKAY, 4'b0001);
  reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS, ERROR cleared");
  if (vif.irq !== 1'b0) tb_error("o_irq high after both bits were cleared");
  check_quiet("strobes");
endtask

// ring registers: size limits, locking while jobs are queued, read index span, clearing
task test_ring_regs();
  job_c job;
  logic [31:0] data;

  reg_write(REG_RING_SIZE, 32'h0, SLVERR, 4'hF, "ring size 0");
  reg_write(REG_RING_SIZE, 32'h8001, SLVERR, 4'hF, "ring size 32769");
  reg_write(REG_RING_SIZE, 32'hFFFF, SLVERR, 4'hF, "ring size 65535");
  reg_expect(REG_RING_SIZE, 0, "RING_SIZE after refused writes");
  reg_write(REG_RING_SIZE, 32'h8000, OKAY, 4'hF, "ring size 32768");
  reg_write(REG_RING_SIZE, 32'h1, OKAY, 4'hF, "ring size 1");
  reg_expect(REG_RING_SIZE, 1, "RING_SIZE 1");

  set_ring(RING_AT, 8);
  set_irq_enable(2'b11);
  job = config_job(3);
  stage_job(job);
  doorbell(job, OKAY);
  wait_until_done(g_total, "three records");
  for (longint g = 0; g < 3; g++) check_record(g);

  // read index span: 0 to 3 of 16
  reg_write(REG_RING_RD, 4, SLVERR, 4'hF, "RING_RD past RING_WR");
  reg_write(REG_RING_RD, 16, SLVERR, 4'hF, "RING_RD at twice the size");
  reg_write(REG_RING_RD, 15, SLVERR, 4'hF, "RING_RD behind itself");
  reg_expect(REG_RING_RD, 0, "RING_RD after refused writes");
  reg_write(REG_RING_RD, 2, OKAY, 4'hF, "RING_RD inside the span");
  reg_write(REG_RING_RD, 1, SLVERR, 4'hF, "RING_RD moved back");
  reg_write(REG_RING_RD, 2, OKAY, 4'hF, "RING_RD unchanged");
  reg_write(REG_RING_RD, 3, OKAY, 4'hF, "RING_RD to RING_WR");
  g_read = 3;
  g_freed = 3;
  g_freed_sent = 3;
  ring_rd = 3;

  // a running job, its record write held open, locks the ring base and size
  mem.b_hold = 1'b1;
  job = config_job(2);
  stage_job(job);
  doorbell(job, OKAY, "job held by its write responses");
  wait_b_waiting("held job");
  expect_status(1, 1, 0, "job running");
  reg_write(REG_RING_BASE_LO, RING_AT[31:0] + 32'h100, SLVERR, 4'hF, "ring base while running");
  reg_write(REG_RING_BASE_HI, 32'h1, SLVERR, 4'hF, "ring base while running");
  reg_write(REG_RING_SIZE, 32'h10, SLVERR, 4'hF, "ring size while running");
  reg_expect(REG_RING_BASE_LO, RING_AT[31:0], "RING_BASE_LO after refused write");
  reg_expect(REG_RING_BASE_HI, 0, "RING_BASE_HI after refused write");
  reg_expect(REG_RING_SIZE, 8, "RING_SIZE after refused write");

  // a record not yet answered cannot be freed
  reg_read(REG_RING_WR, data);
  if (data != 3) tb_error($sformatf("RING_WR %0d with the writes held, expected 3", data));
  reg_write(REG_RING_RD, 4, SLVERR, 4'hF, "RING_RD over a record with no response");
  release_b();
  wait_until_done(g_total, "held job");
  wait_cycles(4);
  reg_write(REG_RING_RD, 4, OKAY, 4'hF, "RING_RD once the response returned");
  check_record(3);
  g_read = 4;
  g_freed = 4;
  g_freed_sent = 4;
  ring_rd = 4;

  // a queued job waiting for ring room also locks them: 8 - (5 - 4) < 8
  job = config_job(8);
  stage_job(job);
  doorbell(job, OKAY, "job waiting for room");
  wait_cycles(50);
  expect_status(1, 0, 1, "job waiting for room");
  reg_expect(REG_RING_RSV, 5, "RING_RSV while waiting");
  reg_write(REG_RING_SIZE, 32'h10, SLVERR, 4'hF, "ring size while queued");
  reg_write(REG_RING_BASE_HI, 32'h0, SLVERR, 4'hF, "ring base while queued");
  reg_write(REG_RING_BASE_LO, RING_AT[31:0], SLVERR, 4'hF, "ring base while queued");
  drain_ring(5, "room for the waiting job");
  drain_ring(g_total, "waiting job");
  reg_expect(REG_RING_WR, 13, "RING_WR after thirteen records");
  reg_expect(REG_RING_RSV, 13, "RING_RSV after thirteen records");

  // writing the base or the size clears every index
  reg_write(REG_RING_SIZE, 32'h8, OKAY, 4'hF, "same ring size");
  ring_restart();
  reg_expect(REG_RING_WR, 0, "RING_WR after a size write");
  reg_expect(REG_RING_RD, 0, "RING_RD after a size write");
  reg_expect(REG_RING_RSV, 0, "RING_RSV after a size write");
  job = config_job(2);
  run_config_job(job, "job after the size write");
  reg_write(REG_RING_BASE_HI, 32'h0, OKAY, 4'hF, "same ring base");
  ring_restart();
  reg_expect(REG_RING_WR, 0, "RING_WR after a base write");
  reg_expect(REG_RING_RD, 0, "RING_RD after a base write");
  reg_expect(REG_RING_RSV, 0, "RING_RSV after a base write");
  job = config_job(1);
  run_config_job(job, "job after the base write");
  check_quiet("ring registers");
endtask

// ring registers written with every strobe clear, while the indices are not zero
task ring_writes_no_strobe(string what);
  reg_write(REG_RING_BASE_LO, 32'hFFFF_FFF0, OKAY, 4'b0000, {what, ": RING_BASE_LO"});
  reg_write(REG_RING_BASE_HI, 32'h0000_00FF, OKAY, 4'b0000, {what, ": RING_BASE_HI"});
  reg_write(REG_RING_SIZE, 32'h0000_0010, OKAY, 4'b0000, {what, ": RING_SIZE"});
  reg_write(REG_RING_RD, 32'h0000_0000, OKAY, 4'b0000, {what, ": RING_RD"});
endtask

task expect_ring(int wr, int rd, int rsv, string what);
  reg_expect(REG_RING_BASE_LO, RING_AT[31:0], {what, ": RING_BASE_LO"});
  reg_expect(REG_RING_BASE_HI, 32'(RING_AT[39:32]), {what, ": RING_BASE_HI"});
  reg_expect(REG_RING_SIZE, 8, {what, ": RING_SIZE"});
  reg_expect(REG_RING_WR, 32'(wr), {what, ": RING_WR"});
  reg_expect(REG_RING_RD, 32'(rd), {what, ": RING_RD"});
  reg_expect(REG_RING_RSV, 32'(rsv), {what, ": RING_RSV"});
endtask

task test_ring_strobes();
  job_c job;

  set_ring(RING_AT, 8);
  set_irq_enable(2'b11);
  job = config_job(5);
  stage_job(job);
  doorbell(job, OKAY, "first job");
  wait_until_done(g_total, "first job");
  for (longint g = 0; g < 3; g++) check_record(g);
  reg_write(REG_RING_RD, 3, OKAY, 4'hF, "RING_RD after three records");
  g_read = 3;
  g_freed = 3;
  g_freed_sent = 3;
  ring_rd = 3;
  wait_jobs_done(1, 10_000, "first job");
  ring_writes_no_strobe("ring idle");
  expect_ring(5, 3, 5, "after empty writes to an idle ring");

  // the same writes while a job is running are answered OKAY and leave the ring alone
  mem.b_hold = 1'b1;
  job = config_job(4);
  stage_job(job);
  doorbell(job, OKAY, "job held by its write responses");
  wait_b_waiting("held job");
  expect_status(1, 1, 0, "held job");
  ring_writes_no_strobe("job running");
  expect_ring(5, 3, 9, "after empty writes while a job runs");
  release_b();

  // records keep their ring positions across the wrap
  drain_ring(g_total, "held job");
  job = config_job(6);
  run_config_job(job, "job after the empty writes");
  expect_ring(15, 15, 15, "after the last job");
  check_quiet("ring strobes");
endtask

// doorbell refusals and the checks behind them
task test_doorbell_checks();
  job_c job;
  int   required[$];

  // ring size 0 refuses every job, and the staged words survive the refusal
  job = config_job(1);
  stage_job(job);
  doorbell(null, SLVERR, "ring size 0");
  expect_status(0, 0, 0, "after a refused doorbell");
  set_ring(RING_AT, 64);
  set_irq_enable(2'b11);
  doorbell(job, OKAY, "same staging after the ring was set");
  drain_ring(g_total, "first job");

  // counts
  begin
    logic [31:0] sizes[$];
    sizes = '{
        32'h0000_0100,
        32'h0000_0131,
        32'h0000_013F,
        32'h0000_0001,
        32'h0000_0501,
        32'h0000_0701
    };
    foreach (sizes[i]) begin
      job = config_job(2);
      stage_job(job);
      reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_SIZE), sizes[i]);
      doorbell(null, SLVERR, $sformatf("JOB_SIZE %08h", sizes[i]));
      reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_SIZE), job.word(JW_SIZE));
      doorbell(job, OKAY, "JOB_SIZE corrected");
      drain_ring(g_total, "JOB_SIZE corrected");
    end
  end

  // 48 candidates and four RNTIs are the largest job
  job = config_job(48, 4);
  run_config_job(job, "48 candidates, four RNTIs");

  // base alignment
  for (int low = 1; low < 16; low *= 2) begin
    job = config_job(1);
    job.base = LLR_AT + AXI_ADDR_W'(low);
    stage_job(job);
    doorbell(null, SLVERR, $sformatf("LLR base %h", job.base));
    job.base = LLR_AT;
    reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_LLR_LO), job.word(JW_LLR_LO));
    doorbell(job, OKAY, "LLR base aligned");
    drain_ring(g_total, "LLR base aligned");
  end
  job = config_job(1);
  job.base = 40'hAB_0000_0000;
  run_config_job(job, "LLR base above 4 GB");

  // more records than the ring holds
  set_ring(RING_AT, 4);
  job = config_job(5);
  stage_job(job);
  doorbell(null, SLVERR, "five candidates on a four-record ring");
  job = config_job(4);
  reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_SIZE), job.word(JW_SIZE));
  doorbell(job, OKAY, "four candidates on a four-record ring");
  drain_ring(g_total, "four candidates");
  set_ring(RING_AT, 64);

  // each required word left out in turn
  required = '{
      JW_LLR_LO,
      JW_LLR_HI,
      JW_SIZE,
      JW_RNTI01,
      JW_RNTI23,
      JW_CAND,
      JW_CAND + 2,
      JW_CAND + 4
  };
  foreach (required[i]) begin
    int w;
    w   = required[i];
    job = config_job(5, 3);
    for (int v = 0; v < JW_CAND + 5; v++) begin
      if (v == w || (v >= JW_LINE && v < JW_LINE + LINES) || v == JW_RESERVED) continue;
      reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * v), job.word(v));
    end
    doorbell(null, SLVERR, $sformatf("word %0d never written", w));
    reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * w), job.word(w));
    doorbell(job, OKAY, $sformatf("word %0d written", w));
    drain_ring(g_total, $sformatf("word %0d written", w));
  end

  // two RNTIs need no RNTI23 word, four do, and lines are never required
  job = config_job(3, 2);
  stage_job(job, 1'b0);
  doorbell(job, OKAY, "two RNTIs without RNTI23");
  drain_ring(g_total, "two RNTIs");
  job = config_job(3, 4);
  stage_job(job, 1'b0);
  doorbell(null, SLVERR, "four RNTIs without RNTI23");
  reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_RNTI23), job.word(JW_RNTI23));
  doorbell(job, OKAY, "four RNTIs with RNTI23");
  drain_ring(g_total, "four RNTIs");
  job = config_job(2);
  job.line[3] = TABLE_LINE2[3];
  job.line_given[3] = 1'b1;
  run_config_job(job, "one line word");
  check_quiet("doorbell checks");
endtask

// written flags: cleared for each new tail slot, set by any write, untouched by refused writes
task test_written_flags();
  job_c job;
  job_c kept[$];

  set_ring(RING_AT, 64);
  set_irq_enable(2'b11);
  for (int n = 0; n < 4; n++) begin
    job = config_job(2 + n, 1 + n);
    kept.push_back(job);
    run_config_job(job, $sformatf("job %0d", n + 1));
  end

  // job 5 reuses the slot of job 1 and rewrites only its candidates
  job = config_job(2);
  for (int i = 0; i < 2; i++)
    reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * (JW_CAND + i)), job.word(JW_CAND + i));
  doorbell(null, SLVERR, "job 5 with only candidates written");
  reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_LLR_LO), job.word(JW_LLR_LO));
  reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_LLR_HI), job.word(JW_LLR_HI));
  reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_SIZE), job.word(JW_SIZE));
  doorbell(null, SLVERR, "job 5 without RNTI01");
  job.rnti_count = 3;
  reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_SIZE), job.word(JW_SIZE));
  reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_RNTI01), job.word(JW_RNTI01));
  doorbell(null, SLVERR, "job 5 with three RNTIs without RNTI23");
  reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_RNTI23), job.word(JW_RNTI23));
  doorbell(job, OKAY, "job 5 complete");
  drain_ring(g_total, "job 5");

  // job 6 reuses the slot of job 2; writes with no strobe mark the words written
  // but start them from zero, so the job has no candidates until JOB_SIZE is written
  job = kept[1];
  for (int v = 0; v < JW_CAND + job.count(); v++) begin
    if ((v >= JW_LINE && v < JW_LINE + LINES) || v == JW_RESERVED) continue;
    reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * v), 32'hDEAD_BEEF, OKAY, 4'b0000, $sformatf(
              "word %0d with no strobe", v));
  end
  doorbell(null, SLVERR, "job 6 staged by writes with no strobe has a count of zero");
  job = config_job(kept[1].count(), kept[1].rnti_count);
  for (int v = 0; v < JW_CAND + job.count(); v++) begin
    if ((v >= JW_LINE && v < JW_LINE + LINES) || v == JW_RESERVED) continue;
    reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * v), job.word(v));
  end
  doorbell(job, OKAY, "job 6 rewritten with every strobe");
  drain_ring(g_total, "job 6");

  // queue full: one job done and unread, four waiting for ring room
  set_ring(RING_AT, 8);
  job = config_job(8);
  stage_job(job);
  doorbell(job, OKAY, "first ring load");
  wait_jobs_done(1, 100_000, "first ring load");
  begin
    job_c queued[$];
    for (int n = 0; n < 4; n++) begin
      job = config_job(8);
      stage_job(job);
      doorbell(job, OKAY, $sformatf("queued job %0d", n));
    end
    wait_cycles(20);
    expect_status(4, 0, 1, "four jobs waiting");

    // refused staging writes leave their words unwritten
    job = config_job(3, 2);
    reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_LLR_LO), job.word(JW_LLR_LO), SLVERR);
    reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_LLR_HI), job.word(JW_LLR_HI), SLVERR);
    reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_SIZE), job.word(JW_SIZE), SLVERR);
    doorbell(null, SLVERR, "doorbell with the queue full");

    // one record batch read frees a slot midway through staging
    drain_ring(8, "first ring load read");
    wait_jobs_done(jobs.size() - 3, 100_000, "first queued job");
    wait_cycles(20);
    expect_status(3, 0, 1, "three jobs waiting");
    reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_RNTI01), job.word(JW_RNTI01));
    for (int i = 0; i < job.count(); i++)
    reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * (JW_CAND + i)), job.word(JW_CAND + i));
    doorbell(null, SLVERR, "words refused while full were never written");
    reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_LLR_LO), job.word(JW_LLR_LO));
    reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_LLR_HI), job.word(JW_LLR_HI));
    reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_SIZE), job.word(JW_SIZE));
    doorbell(job, OKAY, "staging finished after the slot was freed");
    expect_status(4, 0, 1, "four jobs again");
    while (g_read < g_total)
    drain_ring((g_read + 8 < g_total) ? g_read + 8 : g_total, "draining the queue");
  end
  check_quiet("written flags");
endtask

// queue full with the head job waiting for ring room
task test_queue_full();
  job_c job;
  set_ring(RING_AT, 6);
  set_irq_enable(2'b11);
  job = config_job(6);
  stage_job(job);
  doorbell(job, OKAY, "ring filler");
  wait_jobs_done(1, 100_000, "ring filler");
  expect_status(0, 0, 0, "ring full, no job");
  for (int n = 0; n < 4; n++) begin
    job = config_job(n + 3);
    stage_job(job);
    doorbell(job, OKAY, $sformatf("queued job %0d", n));
    wait_cycles(10);
    expect_status(n + 1, 0, 1, $sformatf("%0d jobs queued", n + 1));
  end
  reg_expect(REG_RING_RSV, 6, "RING_RSV while the head waits");
  job = config_job(1);
  reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_LLR_LO), job.word(JW_LLR_LO), SLVERR, 4'hF,
            "staging with the queue full");
  reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * (JW_CAND + 1)), job.word(JW_CAND), SLVERR, 4'hF,
            "staging with the queue full");
  doorbell(null, SLVERR, "doorbell with the queue full");
  reg_write(REG_RING_SIZE, 32'd64, SLVERR, 4'hF, "ring size with the queue full");

  // each read batch lets exactly the next job start
  for (int n = 0; n < 4; n++) begin
    drain_ring(g_read + jobs[n].count(), $sformatf("room for job %0d", n + 1));
    wait_jobs_done(n + 2, 100_000, $sformatf("queued job %0d", n));
    wait_cycles(10);
    expect_status(3 - n, 0, n < 3, $sformatf("after queued job %0d", n));
  end
  drain_ring(g_total, "last records");
  check_quiet("queue full");
endtask

// STATUS[4] within 8 cycles of a RING_RD write that makes room for the waiting job, with the
// running job done four cycles after the write
task test_status_wait();
  job_c filler;
  job_c waiting;
  logic [31:0] data;
  logic [1:0] wresp;
  logic [1:0] rresp;
  longint freed;
  int bursts;
  int irq_after;

  set_ring(RING_AT, 8);
  set_irq_enable(2'b11);
  mem.set_low_pct(0);
  mem.b_delay = 0;
  mem.b_hold = 1'b1;
  filler = config_job(8);
  stage_job(filler);
  doorbell(filler, OKAY, "job filling the ring");
  wait_cycles(400);
  bursts = mem.responses_waiting;
  if (bursts < 2) begin
    tb_error($sformatf("the ring was filled in %0d burst, two are needed", bursts));
    return;
  end
  waiting = config_job(1);
  stage_job(waiting);
  doorbell(waiting, OKAY, "job waiting for room");
  wait_cycles(20);
  expect_status(2, 1, 1, "job waiting for room");

  // every write response but the last, one at a time
  for (int n = 0; n < bursts - 1; n++) begin
    @(negedge vif.clk);
    mem.b_hold = 1'b0;
    @(negedge vif.clk);
    mem.b_hold = 1'b1;
    wait_cycles(2);
  end
  freed = g_done;
  for (longint g = 0; g < freed; g++) check_record(g);

  // the held response is released in the cycle after BVALID of the RING_RD write (cycle c), so
  // the job is done in c + 4, o_irq rises in c + 5 and STATUS is sampled in c + 9
  g_freed_sent = freed;
  fork
    host.write(REG_RING_RD, 32'(ring_index(freed)), 4'hF, wresp, 0);
    begin
      @(posedge vif.clk iff vif.axil_bvalid);
      @(negedge vif.clk);
      mem.b_hold = 1'b0;
      fork
        begin
          irq_after = 0;
          do begin
            @(posedge vif.clk);
            irq_after++;
          end while (!vif.irq && irq_after < 20);
        end
        begin
          repeat (7) @(posedge vif.clk);
          host.read(REG_STATUS, data, rresp, 0);
        end
      join
    end
  join
  if (irq_after < 2 || irq_after > 5)
    tb_error($sformatf(
             "job done %0d cycles after RING_RD took effect, outside the 1 to 4 that the test needs",
             irq_after - 1
             ));
  if (wresp !== OKAY) tb_error($sformatf("RING_RD write answered %s", resp_name(wresp)));
  g_read  = freed;
  g_freed = freed;
  ring_rd = ring_index(freed);
  note_room();
  if (rresp !== OKAY) tb_error($sformatf("STATUS read answered %s", resp_name(rresp)));
  else if (data[4])
    tb_error(
        $sformatf(
        "STATUS %08h nine cycles after RING_RD gave the waiting job its room, bit 4 still set", data
        ));

  wait_jobs_done(2, 100_000, "filling and waiting jobs");
  drain_ring(g_total, "filling and waiting jobs");
  check_quiet("status wait");
endtask

// STATUS[4] within 8 cycles of a job start that leaves the next job without room, while a
// RING_RD write lands 0 to 4 cycles after the reserve moves. The start follows the first
// RING_RD write as in the unit manual (Job start), five cycles after its BVALID.
task test_status_start();
  job_c filler;
  job_c first;
  job_c second;
  logic [31:0] data;
  logic [1:0] wresp[2];
  logic [1:0] rresp;

  mem.set_low_pct(0);
  mem.b_delay = 0;
  set_irq_enable(2'b11);
  for (int delay = 0; delay <= 4; delay++) begin
    string what;
    what = $sformatf("second RING_RD write %0d cycles later", delay);
    set_ring(RING_AT, 8);
    filler = config_job(7);
    stage_job(filler);
    doorbell(filler, OKAY, "job filling the ring");
    wait_until_done(g_total, "job filling the ring");
    wait_jobs_done(1, 10_000, "job filling the ring");
    check_record(0);
    check_record(1);

    // 8 - (7 - 0) leaves one record of room for two, then eight
    first = config_job(2);
    stage_job(first);
    doorbell(first, OKAY, "two-record job");
    second = config_job(8);
    stage_job(second);
    doorbell(second, OKAY, "eight-record job");
    wait_cycles(20);
    expect_status(2, 0, 1, {what, ": both jobs waiting"});

    // RING_RD 1 starts the first job, RING_RD 2 leaves the second job one record short
    g_freed_sent = 2;
    host.write(REG_RING_RD, 32'd1, 4'hF, wresp[0], 0);
    fork
      begin
        repeat (delay) @(posedge vif.clk);
        host.write(REG_RING_RD, 32'd2, 4'hF, wresp[1], 0);
      end
      begin
        repeat (11) @(posedge vif.clk);
        host.read(REG_STATUS, data, rresp, 0);
      end
    join
    g_read  = 2;
    g_freed = 2;
    ring_rd = 2;
    note_room();
    for (int w = 0; w < 2; w++) begin
      if (wresp[w] !== OKAY)
        tb_error($sformatf("%s: RING_RD write %0d answered %s", what, w, resp_name(wresp[w])));
    end
    if (rresp !== OKAY) tb_error($sformatf("%s: STATUS read answered %s", what, resp_name(rresp)));
    else if (!data[4])
      tb_error($sformatf("%s: STATUS %08h eight cycles after the job start, bit 4 clear", what, data
               ));
    reg_expect(REG_RING_RSV, 9, {what, ": RING_RSV after the first job started"});
    expect_status(2, 1, 1, {what, ": second job waiting"});

    drain_ring(9, {what, ": first job"});
    drain_ring(g_total, {what, ": second job"});
    wait_jobs_done(3, 20_000, what);
  end
  check_quiet("status start");
endtask

// a job staged and queued with new settings while another runs
task test_queue_config();
  job_c first;
  job_c second;
  job_c third;
  // the ring starts eight records short of a 4 KB boundary
  set_ring(RING_AT + 40'hF80, 128);
  set_irq_enable(2'b11);
  mem.b_hold = 1'b1;
  first = config_job(40, 4);
  stage_job(first);
  doorbell(first, OKAY, "running job");
  wait_b_waiting("running job");
  expect_status(1, 1, 0, "first job running");
  second = config_job(7, 2);
  second.base = 40'h12_3456_7890;
  for (int i = 0; i < 7; i++) second.cand[i] = bad_cand(i + 3);
  expect_job(second);
  stage_job(second);
  doorbell(second, OKAY, "job queued while another runs");
  third = config_job(48, 1);
  stage_job(third);
  doorbell(third, OKAY, "third job");
  reg_expect(REG_STATUS, 3, "three jobs held", 32'h7);
  release_b();
  drain_ring(g_total, "three jobs");
  for (int k = 0; k < 3; k++) if (!jobs[k].done) tb_error($sformatf("job %0d never done", k));
  check_quiet("queue config");
endtask

// ring indices modulo twice the size: full and empty differ, a full ring holds the next job
task test_ring_wrap();
  job_c job;
  set_ring(RING_AT, 48);
  set_irq_enable(2'b11);
  job = config_job(48, 2);
  stage_job(job);
  doorbell(job, OKAY, "first 48-candidate job");
  wait_jobs_done(1, 100_000, "first 48-candidate job");
  for (longint g = 0; g < 48; g++) check_record(g);
  reg_expect(REG_RING_WR, 48, "full ring, RING_WR");
  reg_expect(REG_RING_RD, 0, "full ring, RING_RD");
  reg_expect(REG_RING_RSV, 48, "full ring, RING_RSV");

  // the next job waits until software reads
  job = config_job(48, 3);
  stage_job(job);
  doorbell(job, OKAY, "second 48-candidate job");
  wait_cycles(2000);
  expect_status(1, 0, 1, "second job waits for room");
  if (g_issued != 48) tb_error("records written into a full ring");
  reg_expect(REG_RING_RSV, 48, "RING_RSV while the second job waits");
  g_freed_sent = 47;
  reg_write(REG_RING_RD, 47, OKAY, 4'hF, "one record short");
  g_freed = 47;
  wait_cycles(500);
  expect_status(1, 0, 1, "second job still waits with one record unread");
  g_freed_sent = 48;
  reg_write(REG_RING_RD, 48, OKAY, 4'hF, "ring empty");
  g_read  = 48;
  g_freed = 48;
  ring_rd = 48;
  note_room();
  wait_jobs_done(2, 100_000, "second 48-candidate job");
  reg_expect(REG_RING_WR, 0, "RING_WR wrapped to 0");
  reg_expect(REG_RING_RSV, 0, "RING_RSV wrapped to 0");
  for (longint g = 48; g < 96; g++) check_record(g);
  reg_write(REG_RING_RD, 1, SLVERR, 4'hF, "RING_RD past the span");
  reg_write(REG_RING_RD, 96, SLVERR, 4'hF, "RING_RD at twice the size");
  reg_write(REG_RING_RD, 0, OKAY, 4'hF, "ring empty again");
  g_read = 96;
  g_freed_sent = 96;
  g_freed = 96;
  ring_rd = 0;
  reg_write(REG_RING_RD, 0, OKAY, 4'hF, "RING_RD unchanged on an empty ring");

  // a third job lands at slot 0 again
  job = config_job(5);
  run_config_job(job, "third job");
  reg_expect(REG_RING_WR, 5, "RING_WR after the third job");

  // resizing clears every index
  reg_write(REG_RING_SIZE, 32'd20, OKAY, 4'hF, "resize");
  ring_size = 20;
  ring_restart();
  reg_expect(REG_RING_WR, 0, "RING_WR after resize");
  reg_expect(REG_RING_RD, 0, "RING_RD after resize");
  reg_expect(REG_RING_RSV, 0, "RING_RSV after resize");
  job = config_job(20);
  run_config_job(job, "job after resize");
  check_quiet("ring wrap");
endtask

// interrupt status, enables and the level output
task test_irq();
  job_c job;
  set_ring(RING_AT, 16);
  set_irq_enable(2'b00);
  job = config_job(2);
  run_config_job(job, "job with the interrupt masked");
  wait_cycles(IRQ_MARGIN);
  reg_expect(REG_IRQ_STATUS, 32'h3, "IRQ_STATUS with masked enables");
  if (vif.irq !== 1'b0) tb_error("o_irq high with both enables clear");
  set_irq_enable(2'b01);
  wait_cycles(2);
  if (vif.irq !== 1'b1) tb_error("o_irq low with DONE set and enabled");
  set_irq_enable(2'b10);
  wait_cycles(2);
  if (vif.irq !== 1'b1) tb_error("o_irq low with ERROR set and enabled");
  reg_write(REG_IRQ_STATUS, 32'h2);
  wait_cycles(2);
  if (vif.irq !== 1'b0) tb_error("o_irq high after ERROR was cleared, DONE masked");
  reg_expect(REG_IRQ_STATUS, 32'h1, "DONE left set");
  set_irq_enable(2'b01);
  wait_cycles(2);
  if (vif.irq !== 1'b1) tb_error("o_irq low with DONE enabled");
  reg_write(REG_IRQ_STATUS, 32'h1);
  wait_cycles(2);
  if (vif.irq !== 1'b0) tb_error("o_irq high after DONE was cleared");
  reg_expect(REG_IRQ_STATUS, 32'h0, "both bits clear");

  // the level follows a new job while enabled
  set_irq_enable(2'b11);
  job = config_job(3);
  stage_job(job);
  doorbell(job, OKAY, "second job");
  wait_jobs_done(2, 100_000, "second job");
  wait_cycles(IRQ_MARGIN);
  if (vif.irq !== 1'b1) tb_error("o_irq low after a job was done");
  reg_expect(REG_IRQ_STATUS, 32'h3, "IRQ_STATUS after the second job");
  reg_write(REG_IRQ_STATUS, 32'h3);
  wait_cycles(2);
  if (vif.irq !== 1'b0) tb_error("o_irq high after both bits were cleared");
  drain_ring(g_total, "second job");
  if (irq_rises < 3) tb_error($sformatf("o_irq rose %0d times, expected 3", irq_rises));
  check_quiet("irq");
endtask

// a status clear landing in the vif.cycle a job is done leaves the bit set. The jobs hold one
// config-error candidate, so DONE and ERROR both rise at done.
task test_irq_race(int bit_index);
  job_c job;
  longint t_b;
  longint t_irq;
  longint t_clear;
  longint t_fall;
  int lat_set;
  int lat_clear;
  int same_cycle;
  logic [1:0] resp;
  string name;
  name = (bit_index == IRQ_DONE) ? "DONE" : "ERROR";
  set_ring(RING_AT, 256);
  set_irq_enable(2'(1 << bit_index));
  mem.low_pct[4] = 0;
  mem.b_delay = 0;
  host.configure(seed, 0);

  // latency from a job's last write response to the interrupt
  mem.b_hold = 1'b1;
  job = config_job(1);
  stage_job(job);
  doorbell(job, OKAY, "calibration job");
  wait_b_waiting("calibration job");
  release_b();
  wait_jobs_done(1, 1000, "calibration job");
  t_b = jobs[0].done_cycle;
  while (!vif.irq && vif.cycle - t_b < 100) @(posedge vif.clk);
  t_irq = vif.cycle;
  if (!vif.irq) begin
    tb_error("no interrupt within 100 cycles of a job done");
    return;
  end
  lat_set = int'(t_irq - t_b);

  // latency from a status clear to the interrupt falling
  @(posedge vif.clk);
  host.write(REG_IRQ_STATUS, 32'h3, 4'hF, resp, 0);
  t_clear = (host.last_aw_cycle > host.last_w_cycle) ? host.last_aw_cycle : host.last_w_cycle;
  while (vif.irq && vif.cycle - t_clear < 100) @(posedge vif.clk);
  t_fall = vif.cycle;
  if (vif.irq) begin
    tb_error("interrupt still high 100 cycles after the status was cleared");
    return;
  end
  lat_clear = int'(t_fall - t_clear);
  $display("%s: interrupt %0d cycles after the response, %0d after a clear", test_name, lat_set,
           lat_clear);

  // the clear lands from four cycles before to four cycles after the job's event
  same_cycle = 0;
  for (int d = -4; d <= 4; d++) begin
    longint plan_b;
    longint plan_clear;
    longint skew;
    logic [31:0] status;
    bit expect_set;
    int k;
    mem.b_hold = 1'b1;
    job = config_job(1);
    stage_job(job);
    doorbell(job, OKAY, "race job");
    k = jobs.size() - 1;
    wait_b_waiting("race job");
    wait_cycles(4);

    // response handshake at plan_b, clear handshake at plan_clear, chosen so that their
    // effects on the status register are d cycles apart
    plan_b = vif.cycle + 12;
    plan_clear = plan_b + lat_set + d - lat_clear;
    fork
      begin
        while (vif.cycle < plan_b - 2) @(posedge vif.clk);
        @(negedge vif.clk);
        mem.b_hold = 1'b0;
      end
      begin
        while (vif.cycle < plan_clear) @(posedge vif.clk);
        host.write(REG_IRQ_STATUS, 32'(1 << bit_index), 4'hF, resp, 0);
      end
    join
    wait_jobs_done(k + 1, 1000, "race job");
    wait_cycles(lat_set + 4);
    t_clear = (host.last_aw_cycle > host.last_w_cycle) ? host.last_aw_cycle : host.last_w_cycle;
    skew = (t_clear + lat_clear) - (jobs[k].done_cycle + lat_set);
    expect_set = (skew <= 0);
    if (skew == 0) same_cycle++;
    reg_read(REG_IRQ_STATUS, status);
    if (status[bit_index] != expect_set)
      tb_error($sformatf(
               "clear %0d cycles after the done event: %s %0b, expected %0b (response at %0d, clear at %0d)",
               skew,
               name,
               status[bit_index],
               expect_set,
               jobs[k].done_cycle,
               t_clear
               ));
    if (status[bit_index] || bit_index == IRQ_DONE) reg_write(REG_IRQ_STATUS, 32'h3);
    else reg_write(REG_IRQ_STATUS, 32'h1);
    drain_ring(g_total, "race job");
  end
  if (same_cycle == 0) tb_error("no trial put the clear in the cycle of the done event");
  $display("%s: %0d trials with the %s clear in the cycle of the event", test_name, same_cycle,
           name);
endtask

// reset with record writes and fetches in flight, then an access in the first vif.cycle
task test_reset_traffic(output string why);
  job_c held;
  job_c fetching;
  longint start;
  logic [1:0] wresp;
  logic [1:0] rresp;
  logic [31:0] rdata;
  longint release_cycle;

  why = "";
  set_ring(RING_AT, 64);
  set_irq_enable(2'b11);
  mem.latency = 60;
  mem.b_hold = 1'b1;
  held = config_job(16);
  stage_job(held);
  doorbell(held, OKAY, "job with held writes");
  fetching = noise_job(8, LLR_AT, 5);
  load_coreset(fetching);
  stage_job(fetching);
  doorbell(fetching, OKAY, "job with fetches");
  start = vif.cycle;
  while (!(mem.responses_waiting > 0 && mem.reads_open > 0)) begin
    @(posedge vif.clk);
    if (vif.cycle - start > 20_000) begin
      tb_error($sformatf(
               "could not get reads and writes in flight: %0d read bursts, %0d write responses",
               mem.reads_open,
               mem.responses_waiting
               ));
      return;
    end
  end
  $display("reset_traffic: reset with %0d read bursts and %0d write responses open",
           mem.reads_open, mem.responses_waiting);

  // reset for three cycles, then AWVALID, WVALID and ARVALID rise with the release
  @(negedge vif.clk);
  vif.rst_n <= 1'b0;
  host.abort();
  mem.b_hold = 1'b0;
  repeat (3) @(posedge vif.clk);
  @(negedge vif.clk);
  vif.rst_n <= 1'b1;
  env_clear();
  release_cycle = vif.cycle;
  fork
    host.write(REG_IRQ_ENABLE, 32'h2, 4'hF, wresp, 0);
    host.read(REG_ID, rdata, rresp, 0);
  join
  if (wresp !== OKAY) tb_error($sformatf("first write after reset answered %s", resp_name(wresp)));
  if (rresp !== OKAY || rdata !== ID_VALUE)
    tb_error($sformatf("first read after reset: %s %08h", resp_name(rresp), rdata));
  $display("reset_traffic: first write taken at cycle %0d, read at %0d, release at %0d",
           host.last_aw_cycle - release_cycle, host.last_ar_cycle - release_cycle, 0);
  irq_enable = 2'b10;

  // everything is back at its reset value
  reg_expect(REG_IRQ_ENABLE, 32'h2, "IRQ_ENABLE written in the first cycle");
  reg_expect(REG_STATUS, 0, "STATUS after reset");
  reg_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS after reset");
  reg_expect(REG_RING_BASE_LO, 0, "RING_BASE_LO after reset");
  reg_expect(REG_RING_SIZE, 0, "RING_SIZE after reset");
  reg_expect(REG_RING_WR, 0, "RING_WR after reset");
  reg_expect(REG_RING_RD, 0, "RING_RD after reset");
  reg_expect(REG_RING_RSV, 0, "RING_RSV after reset");
  reg_expect(REG_STAT_PASSES, 0, "STAT_PASSES after reset");
  wait_cycles(200);

  // reset during an AXI4-Lite write, then normal work
  fork
    host.write(REG_RING_SIZE, 32'd32, 4'hF, wresp, 1);
    begin
      wait_cycles(1);
      @(negedge vif.clk);
      vif.rst_n <= 1'b0;
      host.abort();
      mem.b_hold = 1'b0;
      repeat (2) @(posedge vif.clk);
      @(negedge vif.clk);
      vif.rst_n <= 1'b1;
      env_clear();
    end
  join
  reg_expect(REG_RING_SIZE, 0, "RING_SIZE after a reset cut its write short");
  set_ring(RING_AT, 64);
  set_irq_enable(2'b11);
  held = config_job(10);
  run_config_job(held, "job after reset");
  check_quiet("reset traffic");
endtask

// Jobs start in queue order: a job that fits the ring waits behind an earlier one that does not.
// A started job keeps its slot until the write response of its last record. A first write to a
// word of a reused slot starts from zero, and candidate words past the count make no record.
task test_queue_order();
  job_c   job;
  job_c   long_job;
  job_c   short_job;
  longint issued;
  set_ring(RING_AT, 8);
  set_irq_enable(2'b11);

  // four started jobs with every write response held fill the queue
  mem.b_hold = 1'b1;
  for (int n = 0; n < SLOTS; n++) begin
    job = config_job(2, 1 + n);
    stage_job(job);
    doorbell(job, OKAY, $sformatf("held job %0d", n));
    if (n == 0) begin
      wait_until_issued(2, "first held job");
      wait_cycles(20);
    end
  end
  wait_cycles(200);
  reg_expect(REG_STATUS, 32'h4, "four jobs held by their write responses", 32'h7);
  reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_LLR_LO), 32'h0, SLVERR, 4'hF,
            "staging while every slot is held");
  doorbell(null, SLVERR, "doorbell while every slot is held");
  release_b();
  drain_ring(g_total, "held jobs");
  wait_jobs_done(SLOTS, 10_000, "held jobs");
  expect_status(0, 0, 0, "held jobs done");

  // a reused slot: JOB_SIZE written through byte 0 alone keeps an RNTI count of 0
  job = config_job(3, 2);
  reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_LLR_LO), job.word(JW_LLR_LO));
  reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_LLR_HI), job.word(JW_LLR_HI));
  reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_RNTI01), job.word(JW_RNTI01));
  reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_SIZE), job.word(JW_SIZE), OKAY, 4'b0001,
            "candidate count alone");
  for (int i = 0; i < CAND_MAX; i++)
    reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * (JW_CAND + i)), 32'(bad_cand(i)));
  doorbell(null, SLVERR, "RNTI count never written in a reused slot");
  reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_SIZE), job.word(JW_SIZE), OKAY, 4'b0010,
            "RNTI count alone");
  doorbell(job, OKAY, "three candidates with 48 candidate words written");
  drain_ring(g_total, "three candidates");
  reg_expect(REG_RING_RSV, 32'(ring_index(g_total)), "RING_RSV after three candidates");

  // the ring full of unread records, a job of 8 ahead of a job of 1
  job = config_job(8);
  stage_job(job);
  doorbell(job, OKAY, "ring filler");
  wait_jobs_done(SLOTS + 2, 100_000, "ring filler");
  long_job = config_job(8, 2);
  stage_job(long_job);
  doorbell(long_job, OKAY, "job of 8 waiting");
  short_job = config_job(1, 3);
  short_job.cand[0] = bad_cand(5);
  expect_job(short_job);
  stage_job(short_job);
  doorbell(short_job, OKAY, "job of 1 behind it");
  issued = g_issued;

  // one record freed: room for the job of 1 only
  drain_ring(g_read + 1, "one record freed");
  wait_cycles(300);
  expect_status(2, 0, 1, "job of 8 at the head without room");
  reg_expect(REG_RING_RSV, 32'(ring_index(issued)), "RING_RSV with the head waiting");
  if (g_issued != issued)
    tb_error($sformatf("%0d records written while the head job had no room", g_issued - issued));

  // the rest freed: the job of 8 starts, then the job of 1 waits for it to be read
  drain_ring(issued, "ring filler read");
  wait_jobs_done(SLOTS + 3, 100_000, "job of 8");
  wait_cycles(50);
  expect_status(1, 0, 1, "job of 1 behind the job of 8");
  drain_ring(issued + 8, "job of 8 read");
  drain_ring(g_total, "job of 1");
  check_quiet("queue order");
endtask

task wait_until_issued(longint upto, string what);
  longint start;
  start = vif.cycle;
  while (g_issued < upto || mem.responses_waiting == 0) begin
    @(posedge vif.clk);
    if (vif.cycle - start > 20_000) begin
      tb_error($sformatf("%s: %0d of %0d records issued", what, g_issued, upto));
      return;
    end
  end
endtask

// from random initial state a single reset vif.cycle gives every reset value
task test_rand_init();
  job_c job;
  test_reg_reset();
  reg_write(REG_IRQ_ENABLE, 32'h0);
  set_ring(RING_AT + 40'h1000, 32);
  set_irq_enable(2'b11);
  job = config_job(32, 4);
  run_config_job(job, "first job from random state");
  check_quiet("random initial state");
endtask

// a write error loses the record, the write index still advances
task test_write_error();
  job_c job;
  set_ring(RING_AT, 32);
  set_irq_enable(2'b11);
  mem.add_write_error(RING_AT + 40'h30, RING_AT + 40'h3F, SLVERR);
  job = config_job(12);
  run_config_job(job, "job with a lost record");
  if (rec_resp[3] != SLVERR) tb_error("record 3 got no error response");
  if (!jobs[0].write_error) tb_error("write error not seen");
  reg_expect(REG_IRQ_STATUS, 32'h3, "IRQ_STATUS after a lost record");
  check_quiet("write error");
endtask
