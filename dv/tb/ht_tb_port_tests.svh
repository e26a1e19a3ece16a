// port handshake counts
int valid_waits[5];
int ready_alone[5];
int ids_returned;
int first_releases;
bit first_aw_taken;
bit first_w_taken;
bit first_ar_taken;
logic rst_n_before;

initial begin
  foreach (valid_waits[c]) begin
    valid_waits[c] = 0;
    ready_alone[c] = 0;
  end
  ids_returned   = 0;
  first_releases = 0;
  first_aw_taken = 1'b0;
  first_w_taken  = 1'b0;
  first_ar_taken = 1'b0;
  rst_n_before   = 1'b1;
end

// master AR, AW and W, then register B and R
always @(posedge clk) begin
  logic [4:0] valid;
  logic [4:0] ready;
  valid = {tbif.axil_rvalid, tbif.axil_bvalid, axi_wvalid, axi_awvalid, axi_arvalid};
  ready = {tbif.axil_rready, tbif.axil_bready, axi_wready, axi_awready, axi_arready};
  if (tbif.rst_n) begin
    if ((axi_rvalid && axi_rid != 0) || (axi_bvalid && axi_bid != 0)) ids_returned++;
    for (int c = 0; c < 5; c++) begin
      if (valid[c] && !ready[c]) valid_waits[c]++;
      if (!valid[c] && ready[c]) ready_alone[c]++;
    end
  end

  // handshakes in the first cycle after reset
  if (tbif.rst_n && !rst_n_before) begin
    first_releases++;
    first_aw_taken = tbif.axil_awvalid && tbif.axil_awready;
    first_w_taken  = tbif.axil_wvalid && tbif.axil_wready;
    first_ar_taken = tbif.axil_arvalid && tbif.axil_arready;
  end
  rst_n_before = tbif.rst_n;
end

// every model ready waits for its valid, so a port that waits for a ready before raising its
// valid hangs until the watchdog
task automatic test_ready_after_valid(output string why);
  job_c list[$];
  logic [31:0] data;
  string names[5];
  names = '{"AR", "AW", "W", "AXI4-Lite B", "AXI4-Lite R"};
  load_vector_list(list, why);
  if (why != "") return;
  env.mem.ready_after_valid = 1'b1;
  env.host.ready_after_valid = 1'b1;
  env.mem.latency = 40;
  env.mem.set_low_pct(30);
  env.mem.b_delay = 4;

  env.reg_read(12'h004, data, DECERR, "unmapped read");
  env.reg_write(12'h004, 32'h1, DECERR, 4'hF, "unmapped write");
  env.reg_write(REG_STATUS, 32'h1, SLVERR, 4'hF, "read-only write");
  env.run_jobs(list, 64, test_name);

  for (int c = 0; c < 5; c++) begin
    $display("%s: %s valid waited %0d cycles for its ready, ready alone %0d cycles", test_name,
             names[c], valid_waits[c], ready_alone[c]);
    if (ready_alone[c] != 0)
      tb_error($sformatf(
               "%s ready high without its valid in %0d cycles, the models are not strict",
               names[c],
               ready_alone[c]
               ));
    if (valid_waits[c] == 0) tb_error($sformatf("%s valid never waited for its ready", names[c]));
  end
endtask

// random response IDs
task automatic test_response_ids(output string why);
  job_c list[$];
  load_vector_list(list, why);
  if (why != "") return;
  env.memory_for_bound();
  env.mem.random_ids = 1'b1;
  env.run_jobs(list, 64, test_name);
  $display("%s: %0d cycles with a non-zero RID or BID", test_name, ids_returned);
  if (ids_returned == 0) tb_error("no response carried a non-zero ID");
endtask

// target36 with both DCIs checked against their payloads
task automatic test_target36_found(output string why);
  int sent;
  env.sent_noisy = 1'b1;
  env.test_target36(why);
  if (why != "" || env.jobs.size() == 0) return;
  sent = env.jobs[0].tx.size();
  $display("%s: %0d of %0d sent DCIs found with their payloads", test_name, env.tx_checked, sent);
  if (sent < 2 || env.tx_checked != sent)
    tb_error($sformatf("%0d of %0d sent DCIs checked against their payloads", env.tx_checked, sent
             ));
endtask

// address bits 1:0 on both register channels
task automatic test_axil_low_bits(output string why);
  job_c job;
  logic [1:0] resp;
  logic [31:0] data;
  why = "";
  for (int b = 1; b < 4; b++) begin
    logic [AXIL_ADDR_W-1:0] low;
    low = AXIL_ADDR_W'(b);
    env.reg_expect(REG_ID | low, ID_VALUE, $sformatf("ID at offset %0d", b));
    env.reg_write(REG_IRQ_ENABLE | low, 32'h3, OKAY, 4'hF, $sformatf("IRQ_ENABLE at offset %0d", b
                  ));
    env.reg_expect(REG_IRQ_ENABLE, 32'h3, $sformatf("IRQ_ENABLE written at offset %0d", b));
    env.reg_write(REG_IRQ_ENABLE, 32'h0);
    env.reg_expect(REG_IRQ_ENABLE | low, 32'h0, $sformatf("IRQ_ENABLE read at offset %0d", b));
    env.reg_read(12'h004 | low, data, DECERR, $sformatf("unmapped 0x004 at offset %0d", b));
    env.reg_write(12'h018 | low, 32'h1, DECERR, 4'hF, $sformatf("unmapped 0x018 at offset %0d", b));
    env.reg_write(REG_RING_WR | low, 32'h1, SLVERR, 4'hF, $sformatf("RING_WR at offset %0d", b));
    env.reg_read(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_RESERVED) | low, data, DECERR, $sformatf(
                 "job word 15 at offset %0d", b));
  end

  // ring, staging and doorbell at offsets 1 to 3
  env.reg_write(REG_RING_BASE_LO | 12'h1, RING_AT[31:0], OKAY, 4'hF, "RING_BASE_LO at offset 1");
  env.reg_write(REG_RING_BASE_HI | 12'h2, {24'h0, RING_AT[39:32]}, OKAY, 4'hF,
                "RING_BASE_HI at offset 2");
  env.reg_write(REG_RING_SIZE | 12'h3, 32'd24, OKAY, 4'hF, "RING_SIZE at offset 3");
  env.reg_expect(REG_RING_BASE_LO, RING_AT[31:0], "RING_BASE_LO");
  env.reg_expect(REG_RING_SIZE, 32'd24, "RING_SIZE");
  env.ring_base = RING_AT;
  env.ring_size = 24;
  env.ring_restart();
  env.set_irq_enable(2'b11);
  job = env.config_job(9, 3);
  for (int w = 0; w < JW_CAND + job.count(); w++) begin
    if (w == JW_RESERVED || (w >= JW_LINE && w < JW_LINE + LINES)) continue;
    env.reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * w + 1 + w % 3), job.word(w), OKAY, 4'hF,
                  $sformatf("staging word %0d at offset %0d", w, 1 + w % 3));
  end
  env.host.write(REG_DOORBELL | 12'h2, 32'h1, 4'hF, resp);
  if (resp !== OKAY) tb_error($sformatf("doorbell at offset 2 answered %s", env.resp_name(resp)));
  else env.accept_job(job);
  env.drain_ring(env.g_total, "job staged at offsets 1 to 3");
  env.reg_write(REG_RING_RD | 12'h3, 32'h0, SLVERR, 4'hF, "RING_RD behind itself at offset 3");
  env.check_quiet(test_name);
endtask

// doorbell with no strobe
task automatic test_doorbell_no_strobe(output string why);
  job_c first;
  job_c second;
  logic [1:0] resp;
  why = "";
  env.set_ring(RING_AT, 32);
  env.set_irq_enable(2'b11);
  first = env.config_job(5, 2);
  env.stage_job(first);
  env.host.write(REG_DOORBELL, 32'hFFFF_FFFF, 4'b0000, resp);
  if (resp !== OKAY)
    tb_error($sformatf("doorbell with no strobe answered %s", env.resp_name(resp)));
  env.wait_cycles(300);
  env.expect_status(0, 0, 0, "after a doorbell with no strobe");
  env.reg_expect(REG_RING_RSV, 0, "RING_RSV after a doorbell with no strobe");
  if (env.g_issued != 0) tb_error("records written after a doorbell with no strobe");

  // one strobe rings for the words staged before
  env.host.write(REG_DOORBELL, 32'h0, 4'b0100, resp);
  if (resp !== OKAY) tb_error($sformatf("doorbell with strobe 2 answered %s", env.resp_name(resp)));
  else env.accept_job(first);

  // again beside a running job
  env.mem.b_hold = 1'b1;
  env.wait_b_waiting("first job");
  second = env.config_job(7, 1);
  env.stage_job(second);
  env.host.write(REG_DOORBELL, 32'h1, 4'b0000, resp);
  if (resp !== OKAY)
    tb_error($sformatf(
             "doorbell with no strobe beside a running job answered %s", env.resp_name(resp)));
  env.wait_cycles(50);
  env.expect_status(1, 1, 0, "running job and a doorbell with no strobe");
  env.reg_write(REG_DOORBELL, 32'h1, OKAY, 4'b0001, "doorbell with strobe 0");
  env.accept_job(second);
  env.expect_status(2, 1, 0, "running job and one queued");
  @(negedge clk);
  env.mem.b_hold = 1'b0;
  env.drain_ring(env.g_total, "two jobs");
  env.check_quiet(test_name);
endtask

// an address presented in the first cycle after each kind of reset must be taken in that cycle
task automatic release_with_access(bit write, string what);
  logic [1:0] resp;
  logic [31:0] data;
  int releases_before;
  @(negedge clk);
  tbif.rst_n <= 1'b1;
  env.env_clear();
  releases_before = first_releases;
  if (write) env.host.write(REG_IRQ_ENABLE, 32'h2, 4'hF, resp, 0);
  else env.host.read(REG_ID, data, resp, 0);
  if (first_releases != releases_before + 1) begin
    tb_error($sformatf("%s: the release was not seen", what));
    return;
  end
  $display("%s: first cycle AW %0d W %0d AR %0d", what, first_aw_taken, first_w_taken,
           first_ar_taken);
  if (write && !first_aw_taken)
    tb_error($sformatf("%s: write address not taken in the first cycle", what));
  if (!write && !first_ar_taken)
    tb_error($sformatf("%s: read address not taken in the first cycle", what));
  if (resp !== OKAY) tb_error($sformatf("%s: access answered %s", what, env.resp_name(resp)));
  if (write) env.reg_expect(REG_IRQ_ENABLE, 32'h2, {what, ": IRQ_ENABLE"});
  else if (data !== ID_VALUE) tb_error($sformatf("%s: ID reads %08h", what, data));
  env.reg_expect(REG_STATUS, 0, {what, ": STATUS"});
  env.reg_expect(REG_RING_SIZE, 0, {what, ": RING_SIZE"});
  env.reg_expect(REG_IRQ_STATUS, 0, {what, ": IRQ_STATUS"});
  env.reg_write(REG_IRQ_ENABLE, 32'h0);
endtask

task automatic enter_reset();
  @(negedge clk);
  tbif.rst_n <= 1'b0;
  env.host.abort();
  env.mem.b_hold = 1'b0;
  repeat (3) @(posedge clk);
  while (env.host.write_busy || env.host.read_busy) @(posedge clk);
endtask

task automatic test_reset_first_access(output string why);
  string kinds[4];
  kinds = '{"idle", "read bursts in flight", "record responses held", "register responses waiting"};
  why = "";
  env.mem.latency = 60;
  for (int round = 0; round < 8; round++) begin
    int kind;
    string what;
    string access;
    longint start;
    kind   = round / 2;
    access = "read";
    if (round % 2 == 0) access = "write";
    what  = $sformatf("reset %0d, %s, %s", round, kinds[kind], access);
    start = tbif.cycle;
    case (kind)
      1: begin
        job_c fetching;
        env.set_ring(RING_AT, 64);
        fetching = env.noise_job(8, LLR_AT, 7 + round);
        env.load_coreset(fetching);
        env.stage_job(fetching);
        env.doorbell(fetching, OKAY, what);
        while (env.mem.reads_open == 0 && tbif.cycle - start < 20_000) @(posedge clk);
        if (env.mem.reads_open == 0) tb_error($sformatf("%s: no read burst in flight", what));
      end
      2: begin
        job_c held;
        env.set_ring(RING_AT, 64);
        env.mem.b_hold = 1'b1;
        held = env.config_job(12);
        env.stage_job(held);
        env.doorbell(held, OKAY, what);
        env.wait_b_waiting(what);
      end
      3: begin
        bit aw_done;
        bit w_done;
        bit ar_done;
        int waited;
        // a ready left high by a host access ahead would take the responses
        @(negedge clk);
        tbif.axil_bready  <= 1'b0;
        tbif.axil_rready  <= 1'b0;
        tbif.axil_awaddr  <= REG_RING_SIZE;
        tbif.axil_awprot  <= 3'b000;
        tbif.axil_awvalid <= 1'b1;
        tbif.axil_wdata   <= 32'd16;
        tbif.axil_wstrb   <= 4'hF;
        tbif.axil_wvalid  <= 1'b1;
        tbif.axil_araddr  <= REG_RING_SIZE;
        tbif.axil_arprot  <= 3'b000;
        tbif.axil_arvalid <= 1'b1;
        aw_done = 1'b0;
        w_done  = 1'b0;
        ar_done = 1'b0;
        waited  = 0;

        // leave both responses waiting
        while (!(aw_done && w_done && ar_done) && waited < 100) begin
          @(posedge clk);
          if (tbif.axil_awvalid && tbif.axil_awready) aw_done = 1'b1;
          if (tbif.axil_wvalid && tbif.axil_wready) w_done = 1'b1;
          if (tbif.axil_arvalid && tbif.axil_arready) ar_done = 1'b1;
          @(negedge clk);
          if (aw_done) tbif.axil_awvalid <= 1'b0;
          if (w_done) tbif.axil_wvalid <= 1'b0;
          if (ar_done) tbif.axil_arvalid <= 1'b0;
          waited++;
        end
        while (!(tbif.axil_bvalid && tbif.axil_rvalid) && waited < 100) begin
          @(posedge clk);
          waited++;
        end
        if (waited >= 100) tb_error($sformatf("%s: no register response left waiting", what));
      end
      default: env.reg_write(REG_RING_SIZE, 32'd8);
    endcase
    enter_reset();
    release_with_access(round % 2 == 0, what);
    if (errors > 0) return;
  end

  // a job after the last reset
  env.set_ring(RING_AT, 64);
  env.set_irq_enable(2'b11);
  env.run_config_job(env.config_job(10), "job after the resets");
  env.check_quiet(test_name);
endtask

// STATUS read 8 or more cycles after an access response
task automatic status_after(longint from, logic [31:0] value, logic [31:0] mask, string what);
  logic [31:0] data;
  logic [ 1:0] resp;
  for (int tries = 0; tries < 20; tries++) begin
    env.host.read(REG_STATUS, data, resp, 0);
    if (env.host.last_ar_cycle - from < 8) continue;
    if (resp !== OKAY || (data & mask) !== (value & mask))
      tb_error($sformatf(
               "%s: STATUS %08h %0d cycles after, expected %08h (mask %08h)",
               what,
               data,
               env.host.last_ar_cycle - from,
               value,
               mask
               ));
    return;
  end
  tb_error($sformatf("%s: no STATUS read 8 cycles after", what));
endtask

// ring-wait bit after the doorbell and after the RING_RD write that frees room
task automatic test_status_timing(output string why);
  job_c filler;
  job_c waiting;
  why = "";
  env.set_ring(RING_AT, 6);
  env.set_irq_enable(2'b11);
  filler = env.config_job(6);
  env.stage_job(filler);
  env.doorbell(filler, OKAY, "ring filler");
  env.wait_jobs_done(1, 100_000, "ring filler");
  waiting = env.config_job(4);
  env.stage_job(waiting);
  env.doorbell(waiting, OKAY, "job short of ring room");
  status_after(env.host.last_b_cycle, 32'h0000_0011, 32'hFFFF_FFFF, "after the doorbell");
  env.drain_ring(6, "room for the second job");
  status_after(env.host.last_b_cycle, 32'h0, 32'h0000_0010, "after the RING_RD write");
  env.drain_ring(env.g_total, "second job");
  env.check_quiet(test_name);
endtask

// RING_RD strobes with indices above 255
task automatic test_ring_rd_strobes(output string why);
  why = "";
  env.set_ring(RING_AT, 300);
  env.set_irq_enable(2'b00);
  for (int k = 0; k < 6; k++) begin
    job_c job;
    job = env.config_job(48, 1 + k % 4);
    env.stage_job(job);
    env.doorbell(job, OKAY, $sformatf("job %0d", k));
    env.wait_jobs_done(k + 1, 100_000, $sformatf("job %0d", k));
  end
  env.reg_expect(REG_RING_WR, 32'd288, "RING_WR after six jobs");
  for (longint g = 0; g < 288; g++) env.check_record(g);

  // byte 0, byte 1, a merge past RING_WR, no strobe
  env.reg_write(REG_RING_RD, 32'h0000_0120, OKAY, 4'b0001, "RING_RD byte 0");
  env.reg_expect(REG_RING_RD, 32'h0000_0020, "RING_RD after byte 0");
  env.reg_write(REG_RING_RD, 32'hFFFF_0100, OKAY, 4'b0010, "RING_RD byte 1");
  env.reg_expect(REG_RING_RD, 32'h0000_0120, "RING_RD after byte 1");
  env.reg_write(REG_RING_RD, 32'h0000_0200, SLVERR, 4'b0010, "RING_RD merged past RING_WR");
  env.reg_write(REG_RING_RD, 32'h0000_0000, OKAY, 4'b0000, "RING_RD, no strobe");
  env.reg_expect(REG_RING_RD, 32'h0000_0120, "RING_RD after a refused write and no strobe");
  env.g_read = 288;
  env.g_freed = 288;
  env.g_freed_sent = 288;
  env.ring_rd = 288;
  env.note_room();

  // a job in the freed room
  env.set_irq_enable(2'b11);
  env.run_config_job(env.config_job(40, 2), "job after the strobed reads");
  env.check_quiet(test_name);
endtask

// RING_RD write over a record whose write response lands around it
task automatic test_ring_rd_race(output string why);
  int taken;
  int refused;
  why = "";
  taken = 0;
  refused = 0;
  env.set_ring(RING_AT, 16);
  env.set_irq_enable(2'b00);
  env.mem.set_low_pct(0);
  env.mem.b_delay = 0;
  for (int trial = 0; trial < 26; trial++) begin
    job_c job;
    logic [1:0] resp;
    longint record;
    longint landed;
    longint presented;
    int release_at;
    record = env.g_total;
    release_at = 2 + trial % 13;
    env.mem.b_hold = 1'b1;
    job = env.config_job(1);
    env.stage_job(job);
    env.doorbell(job, OKAY, $sformatf("trial %0d", trial));
    env.wait_b_waiting($sformatf("trial %0d", trial));
    fork
      begin
        env.wait_cycles(release_at);
        @(negedge clk);
        env.mem.b_hold = 1'b0;
      end
      begin
        env.wait_cycles(8);
        env.host.write(REG_RING_RD, 32'(env.ring_index(record + 1)), 4'hF, resp, 0);
      end
    join
    env.wait_until_done(record + 1, $sformatf("trial %0d", trial));
    landed = env.rec_done_cycle[record];
    presented = (env.host.last_aw_cycle > env.host.last_w_cycle) ? env.host.last_aw_cycle :
        env.host.last_w_cycle;

    // taken only for a response that has landed, refused only for one still to land
    $display("%s: trial %0d, address and data at %0d, response at %0d, record answered at %0d, %s",
             test_name, trial, presented, env.host.last_b_cycle, landed, env.resp_name(resp));
    if (resp === OKAY) begin
      taken++;
      if (landed > env.host.last_b_cycle)
        tb_error($sformatf(
                 "trial %0d: RING_RD taken at cycle %0d over a record answered at %0d",
                 trial,
                 env.host.last_b_cycle,
                 landed
                 ));
    end else if (resp === SLVERR) begin
      refused++;
      if (landed + 1 < presented)
        tb_error($sformatf(
                 "trial %0d: RING_RD written at cycle %0d refused, record answered at %0d",
                 trial,
                 presented,
                 landed
                 ));
      env.reg_write(REG_RING_RD, 32'(env.ring_index(record + 1)), OKAY, 4'hF, "RING_RD again");
    end else begin
      tb_error($sformatf("trial %0d: RING_RD answered %s", trial, env.resp_name(resp)));
    end
    env.check_record(record);
    env.g_read = record + 1;
    env.g_freed = record + 1;
    env.g_freed_sent = record + 1;
    env.ring_rd = env.ring_index(record + 1);
    env.note_room();
  end
  $display("%s: %0d writes taken, %0d refused", test_name, taken, refused);
  if (taken == 0 || refused == 0) tb_error("the race did not give both answers");
  env.check_quiet(test_name);
endtask

// read and write of one register together
task automatic test_same_register(output string why);
  logic [AXIL_ADDR_W-1:0] regs[2];
  logic [31:0] masks[2];
  int old_reads;
  int new_reads;
  why = "";
  regs = '{REG_IRQ_ENABLE, REG_RING_BASE_LO};
  masks = '{32'h0000_0003, 32'hFFFF_FFF0};
  old_reads = 0;
  new_reads = 0;
  foreach (regs[r]) begin
    logic [31:0] value;
    value = 32'h0;
    for (int t = 0; t < 18; t++) begin
      logic [31:0] next;
      logic [31:0] seen;
      logic [1:0] wresp;
      logic [1:0] rresp;
      int write_gap;
      int read_gap;
      next = (32'h9E37_79B9 * (t + 1) + 32'(r)) & masks[r];
      if (next == value) next = value ^ masks[r];
      write_gap = t % 3;
      read_gap  = (t / 3) % 3;
      fork
        env.host.write(regs[r], next, 4'hF, wresp, write_gap);
        env.host.read(regs[r], seen, rresp, read_gap);
      join
      if (wresp !== OKAY || rresp !== OKAY)
        tb_error(
            $sformatf(
            "register %03h: write %s, read %s", regs[r], env.resp_name(wresp), env.resp_name(rresp)
            ));
      if (seen === value) old_reads++;
      else if (seen === next) new_reads++;
      else
        tb_error(
            $sformatf(
            "register %03h read %08h beside a write of %08h over %08h", regs[r], seen, next, value
            ));
      value = next;
      env.reg_expect(regs[r], value, "after the race");
    end
  end
  env.reg_write(REG_IRQ_ENABLE, 32'h0);
  env.reg_write(REG_RING_BASE_LO, 32'h0);
  $display("%s: %0d reads returned the value before the write, %0d the value after it", test_name,
           old_reads, new_reads);
endtask

// -32 read as -31, against a copy with every -32 at -31
task automatic test_llr_min(output string why);
  job_c list[$];
  job_c jobs[$];
  int lowest;
  int changed;
  int found;
  int offset;
  load_vector_list(list, why);
  if (why != "") return;
  lowest  = 0;
  changed = 0;
  foreach (list[k]) begin
    job_c copy;
    job_c nearer;
    plant_job(list[k]);
    copy = new list[k];
    copy.base = list[k].base + 40'h100_0000;
    nearer = new copy;
    foreach (copy.llr[j]) begin
      if (list[k].llr[j] == 6'b100000) begin
        copy.llr[j]   = 6'b100001;
        nearer.llr[j] = 6'b100010;
        lowest++;
      end
    end

    // the model must show that these LLRs decide some record
    env.expect_job(copy);
    env.expect_job(nearer);
    foreach (copy.exp_rec[i]) if (copy.exp_rec[i] != nearer.exp_rec[i]) changed++;
    jobs.push_back(list[k]);
    jobs.push_back(copy);
  end
  $display("%s: %0d LLRs at -32, %0d records of the model change when they read -30", test_name,
           lowest, changed);
  if (lowest < 100 || changed == 0) begin
    why = $sformatf("%s: %0d LLRs at -32 and %0d records that depend on them", env.vec_path, lowest,
                    changed);
    return;
  end

  env.memory_for_bound();
  env.run_jobs(jobs, 64, test_name);
  offset = 0;
  found  = 0;
  foreach (list[k]) begin
    for (int i = 0; i < list[k].count(); i++) begin
      record_t with_min;
      record_t without;
      with_min = env.act_rec[offset+i];
      without  = env.act_rec[offset+list[k].count()+i];
      if (with_min.status == ST_FOUND) found++;
      if (with_min !== without)
        tb_error($sformatf(
                 "job %0d candidate %0d: record %s with -32, %s with -31",
                 k,
                 i,
                 rec_str(
                     with_min
                 ),
                 rec_str(
                     without
                 )
                 ));
    end
    offset += 2 * list[k].count();
  end
  if (found < 2) tb_error($sformatf("%0d found records", found));
endtask

// read error on a beat shared by two CCEs
task automatic test_shared_beat_error(output string why);
  job_c list[$];
  job_c job;
  int cce;
  int first_only;
  int second_only;
  int decoded;
  logic [AXI_ADDR_W-1:0] lo;
  env.load_vectors(list, why);
  if (why != "") return;
  job = list[0];
  // lowest CCE boundary inside a beat with candidates on each side
  cce = -1;
  for (int c = 0; c < 255 && cce < 0; c++) begin
    first_only = 0;
    second_only = 0;
    decoded = 0;
    if ((job.base + AXI_ADDR_W'(CCE_BYTES * (c + 1))) % 16 == 0) continue;
    foreach (job.cand[i]) begin
      int first;
      int last;
      first = int'(job.cand[i].first_cce);
      last  = first + int'(job.cand[i].level) - 1;
      if (!cand_is_valid(job.cand[i])) continue;
      if (first <= c && last == c) first_only++;
      else if (first == c + 1) second_only++;
      else if (last < c || first > c + 1) decoded++;
    end
    if (first_only > 0 && second_only > 0 && decoded > 0) cce = c;
  end
  if (cce < 0) begin
    why = $sformatf("%s: no CCE boundary inside a beat with candidates on each side alone",
                    env.vec_path);
    return;
  end
  lo = (job.base + AXI_ADDR_W'(CCE_BYTES * (cce + 1))) & ~AXI_ADDR_W'(15);
  env.mem.add_read_error(lo, lo + 15, (env.seed % 2 == 0) ? SLVERR : DECERR);
  env.mark_cce_errors(job, lo, lo + 15);
  $display(
      "%s: error on the beat at %h shared by CCEs %0d and %0d, %0d candidates on the first only, %0d on the second only, %0d decoded",
      test_name, lo, cce, cce + 1, first_only, second_only, decoded);
  if (!job.cce_error[cce] || !job.cce_error[cce+1]) begin
    why = $sformatf("the beat at %h does not mark CCEs %0d and %0d", lo, cce, cce + 1);
    return;
  end
  env.memory_for_bound();
  env.run_jobs(list, 64, test_name);
  if (env.mem.rd_err_beats == 0) tb_error("the errored beat was never fetched");
  if (env.irq_error_seen == 0) tb_error("ERROR never read set");
endtask

task automatic run_port_test(string name, output bit handled, output string why);
  handled = 1'b1;
  why = "";
  case (name)
    "ready_after_valid": test_ready_after_valid(why);
    "response_ids": test_response_ids(why);
    "target36_found": test_target36_found(why);
    "axil_low_bits": test_axil_low_bits(why);
    "doorbell_no_strobe": test_doorbell_no_strobe(why);
    "reset_first_access": test_reset_first_access(why);
    "same_register": test_same_register(why);
    "status_timing": test_status_timing(why);
    "ring_rd_strobes": test_ring_rd_strobes(why);
    "ring_rd_race": test_ring_rd_race(why);
    "llr_min": test_llr_min(why);
    "shared_beat_error": test_shared_beat_error(why);
    default: handled = 1'b0;
  endcase
  if (handled && why == "" && errors == 0 && !REF_MODEL &&
      (name inside {"ready_after_valid", "response_ids", "target36_found", "llr_min",
                    "shared_beat_error"}))
    why = "no reference model";
endtask
