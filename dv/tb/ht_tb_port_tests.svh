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

// Reset alone with every register away from its reset value: both interrupt bits set and enabled,
// statistics loaded, the ring moved above 4 GB with all three indices off zero, a job waiting for
// ring room and a tail slot half staged. A doorbell is presented in the first cycle after it.
task automatic test_reset_registers(output string why);
  localparam logic [AXI_ADDR_W-1:0] RING_HIGH = 40'h5A_0012_3450;
  job_c first;
  job_c decoded;
  job_c waiting;
  job_c after;
  logic [31:0] value;
  logic [1:0] resp;
  int releases_before;
  logic [AXIL_ADDR_W-1:0] cleared[$];
  int head_words[4];
  why = "";
  head_words = '{JW_LLR_LO, JW_LLR_HI, JW_SIZE, JW_RNTI01};
  env.set_ring(RING_HIGH, 4);
  env.set_irq_enable(2'b11);
  first = env.config_job(1);
  env.stage_job(first);
  env.doorbell(first, OKAY, "config-error job");
  decoded = env.noise_job(2, LLR_AT, 3);
  env.load_coreset(decoded);
  env.expect_job(decoded);
  env.stage_job(decoded);
  env.doorbell(decoded, OKAY, "decoded job");
  env.wait_jobs_done(2, 200_000, "jobs before the reset");
  for (longint g = 0; g < 3; g++) env.check_record(g);
  env.g_freed_sent = 2;
  env.reg_write(REG_RING_RD, 32'd2, OKAY, 4'hF, "RING_RD before the reset");
  env.g_read  = 2;
  env.g_freed = 2;
  env.ring_rd = 2;
  env.note_room();

  // 4 - (3 - 2) leaves three records of room for four
  waiting = env.config_job(4);
  env.stage_job(waiting);
  env.doorbell(waiting, OKAY, "job waiting for room");
  after = env.config_job(3, 2);
  foreach (head_words[i]) begin
    int w;
    w = head_words[i];
    env.reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * w), after.word(w), OKAY, 4'hF, $sformatf(
                  "word %0d staged before the reset", w));
  end
  env.wait_cycles(IRQ_MARGIN + 12);
  env.expect_status(1, 0, 1, "before the reset");
  env.reg_expect(REG_IRQ_STATUS, 32'h3, "before the reset: IRQ_STATUS");
  env.reg_expect(REG_RING_BASE_HI, 32'h5A, "before the reset: RING_BASE_HI");
  env.reg_expect(REG_RING_WR, 32'd3, "before the reset: RING_WR");
  env.reg_expect(REG_RING_RSV, 32'd3, "before the reset: RING_RSV");
  env.reg_read(REG_STAT_PASSES, value);
  if (value == 0)
    tb_error("STAT_PASSES reads 0 after a decoded job, the reset would clear nothing");
  else if (decoded.exp_known && value != decoded.exp_stats.passes)
    tb_error($sformatf("STAT_PASSES %0d, expected %0d", value, decoded.exp_stats.passes));
  if (tbif.irq !== 1'b1) tb_error("o_irq low before the reset with both bits set and enabled");
  if (errors > 0) return;

  // o_irq must drop in the first reset cycle
  @(negedge clk);
  tbif.rst_n <= 1'b0;
  env.host.abort();
  env.mem.b_hold = 1'b0;
  for (int c = 0; c < 4; c++) begin
    @(posedge clk);
    if (tbif.irq !== 1'b0) tb_error($sformatf("o_irq high in reset cycle %0d", c));
  end

  // nothing is staged and the ring size is 0, so the doorbell is refused
  @(negedge clk);
  tbif.rst_n <= 1'b1;
  env.env_clear();
  releases_before = first_releases;
  env.host.write(REG_DOORBELL, 32'h1, 4'hF, resp, 0);
  if (first_releases != releases_before + 1) tb_error("the release was not seen");
  else if (!first_aw_taken) tb_error("doorbell address not taken in the first cycle after reset");
  if (resp !== SLVERR)
    tb_error($sformatf(
             "doorbell in the first cycle answered %s, expected SLVERR", env.resp_name(resp)));
  env.wait_cycles(300);
  if (env.g_issued != 0) tb_error("record written after the reset");
  env.reg_expect(REG_ID, ID_VALUE, "after the reset: ID");
  cleared = '{
      REG_STATUS,
      REG_IRQ_STATUS,
      REG_IRQ_ENABLE,
      REG_RING_BASE_LO,
      REG_RING_BASE_HI,
      REG_RING_SIZE,
      REG_RING_WR,
      REG_RING_RD,
      REG_RING_RSV,
      REG_STAT_PASSES,
      REG_STAT_RERUNS,
      REG_STAT_ABORTS,
      REG_STAT_DEPTH
  };
  foreach (cleared[i]) env.reg_expect(cleared[i], 32'h0, "after the reset");
  if (tbif.irq !== 1'b0) tb_error("o_irq high after the reset");

  // the words staged before the reset no longer count
  env.set_ring(RING_AT, 8);
  env.set_irq_enable(2'b11);
  for (int i = 0; i < after.count(); i++)
    env.reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * (JW_CAND + i)), after.word(JW_CAND + i));
  env.doorbell(null, SLVERR, "only candidate words written since the reset");
  foreach (head_words[i])
    env.reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * head_words[i]), after.word(head_words[i]));
  env.doorbell(after, OKAY, "job staged again after the reset");
  env.drain_ring(env.g_total, "job after the reset");
  env.check_quiet(test_name);
endtask

// every word offset of the register port: mapped registers answer OKAY, the staging window reads
// zero, everything else answers DECERR on both channels and a write there changes nothing
task automatic test_map_scan(output string why);
  job_c job;
  logic [31:0] data;
  logic [AXIL_ADDR_W-1:0] regs[$];
  int unmapped;
  why = "";
  regs = '{
      REG_ID,
      REG_STATUS,
      REG_IRQ_STATUS,
      REG_IRQ_ENABLE,
      REG_DOORBELL,
      REG_RING_BASE_LO,
      REG_RING_BASE_HI,
      REG_RING_SIZE,
      REG_RING_WR,
      REG_RING_RD,
      REG_RING_RSV,
      REG_STAT_PASSES,
      REG_STAT_RERUNS,
      REG_STAT_ABORTS,
      REG_STAT_DEPTH
  };
  env.set_ring(RING_AT, 16);
  env.set_irq_enable(2'b01);
  job = env.config_job(6, 4);
  job.base = 40'h9A_8765_4320;
  env.stage_job(job);
  unmapped = 0;
  for (int w = 0; w < 1024; w++) begin
    logic [AXIL_ADDR_W-1:0] addr;
    int slot_word;
    addr = AXIL_ADDR_W'(4 * w);
    slot_word = (int'(addr) - int'(REG_JOB_BASE)) / 4;
    if (addr inside {regs}) continue;
    if (addr >= REG_JOB_BASE && slot_word < SLOT_WORDS && slot_word != JW_RESERVED) begin
      env.reg_expect(addr, 32'h0, $sformatf("staged job word %0d", slot_word));
    end else begin
      unmapped++;
      env.reg_read(addr, data, DECERR, "unmapped read");
      env.reg_write(addr, 32'hFFFF_FFFF, DECERR, 4'hF, "unmapped write");
    end
    if (errors > 0) return;
  end
  $display("%s: %0d unmapped offsets", test_name, unmapped);
  if (unmapped != 1024 - regs.size() - (SLOT_WORDS - 1))
    tb_error($sformatf("%0d unmapped offsets scanned", unmapped));

  // the registers and the staged job are as before
  env.reg_expect(REG_ID, ID_VALUE, "ID after the scan");
  env.reg_expect(REG_DOORBELL, 32'h0, "DOORBELL after the scan");
  env.reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after the scan");
  env.reg_expect(REG_IRQ_ENABLE, 32'h1, "IRQ_ENABLE after the scan");
  env.reg_expect(REG_RING_BASE_LO, RING_AT[31:0], "RING_BASE_LO after the scan");
  env.reg_expect(REG_RING_BASE_HI, 32'(RING_AT[39:32]), "RING_BASE_HI after the scan");
  env.reg_expect(REG_RING_SIZE, 32'd16, "RING_SIZE after the scan");
  env.reg_expect(REG_STAT_PASSES, 32'h0, "STAT_PASSES after the scan");
  env.check_quiet("after the scan");
  env.doorbell(job, OKAY, "job staged before the scan");
  env.drain_ring(env.g_total, "job staged before the scan");
  env.reg_expect(REG_RING_RSV, 32'd6, "RING_RSV after the job");
  env.check_quiet(test_name);
endtask

// reserved bits set in every ring register and staging word that has them
task automatic test_reserved_bits(output string why);
  job_c list[$];
  job_c job;
  load_vector_list(list, why);
  if (why != "") return;

  // ring registers take their fields alone
  env.reg_write(REG_RING_SIZE, 32'hFFFF_0010, OKAY, 4'hF, "RING_SIZE with bits 31:16 set");
  env.reg_expect(REG_RING_SIZE, 32'h0000_0010, "RING_SIZE with bits 31:16 set");
  env.reg_write(REG_RING_BASE_LO, RING_AT[31:0] | 32'hF, OKAY, 4'hF, "RING_BASE_LO with bits 3:0");
  env.reg_write(REG_RING_BASE_HI, 32'hFFFF_FF00 | 32'(RING_AT[39:32]), OKAY, 4'hF,
                "RING_BASE_HI with bits 31:8 set");
  env.reg_expect(REG_RING_BASE_LO, RING_AT[31:0], "RING_BASE_LO");
  env.reg_expect(REG_RING_BASE_HI, 32'(RING_AT[39:32]), "RING_BASE_HI");
  env.ring_base = RING_AT;
  env.ring_size = 16;
  env.ring_restart();
  env.set_irq_enable(2'b11);
  env.run_config_job(env.config_job(3), "first job");
  job = env.config_job(5);
  env.stage_job(job);
  env.doorbell(job, OKAY, "second job");
  env.wait_jobs_done(2, 100_000, "second job");
  for (longint g = 3; g < 8; g++) env.check_record(g);
  env.g_freed_sent = 8;
  env.reg_write(REG_RING_RD, 32'hABCD_0006, OKAY, 4'hF, "RING_RD 6 with bits 31:16 set");
  env.reg_expect(REG_RING_RD, 32'd6, "RING_RD with bits 31:16 set");
  env.reg_write(REG_RING_RD, 32'h8000_0008, OKAY, 4'hF, "RING_RD 8 with bit 31 set");
  env.reg_expect(REG_RING_RD, 32'd8, "RING_RD with bit 31 set");
  env.g_read  = 8;
  env.g_freed = 8;
  env.ring_rd = 8;

  // refused sizes write nothing and leave the indices
  env.reg_write(REG_RING_SIZE, 32'h0, SLVERR, 4'hF, "ring size 0 with the indices at 8");
  env.reg_write(REG_RING_SIZE, 32'h8001, SLVERR, 4'hF, "ring size 32769 with the indices at 8");
  env.reg_write(REG_RING_SIZE, 32'hFFFF_0000, SLVERR, 4'hF, "ring size field 0, bits 31:16 set");
  env.reg_expect(REG_RING_SIZE, 32'd16, "RING_SIZE after refused sizes");
  env.check_quiet("after refused sizes");
  env.reg_write(REG_IRQ_STATUS, 32'h3);

  // the jobs of the vector file with every reserved bit of their staging words set
  env.memory_for_bound();
  env.stage_reserved = 1'b1;
  env.run_jobs(list, 64, test_name);
  env.stage_reserved = 1'b0;
  if (env.found_seen == 0) tb_error("no record found");
endtask

// write errors on the records of a job that has no config or bus error: ERROR is set by the
// write responses alone, and the next job without errors sets DONE alone
task automatic test_write_error_only(output string why);
  job_c list[$];
  job_c jobs[$];
  job_c copy;
  logic [AXI_ADDR_W-1:0] slot;
  int count;
  load_vector_list(list, why);
  if (why != "") return;
  copy = new list[0];
  jobs.push_back(list[0]);
  jobs.push_back(copy);
  count = list[0].count();
  env.memory_for_bound();
  env.load_jobs(jobs);
  if (jobs[0].exp_error || count < 4) begin
    why = $sformatf("%s: job 0 needs 4 candidates and no config or bus error", env.vec_path);
    return;
  end
  env.set_ring(RING_FAR, 64);
  env.set_irq_enable(2'b11);
  slot = RING_FAR + AXI_ADDR_W'(RECORD_BYTES * 1);
  env.mem.add_write_error(slot, slot + 15, SLVERR);
  slot = RING_FAR + AXI_ADDR_W'(RECORD_BYTES * (count - 1));
  env.mem.add_write_error(slot, slot + 15, DECERR);

  for (int k = 0; k < 2; k++) begin
    string what;
    what = $sformatf("job %0d", k);
    env.stage_job(jobs[k]);
    env.doorbell(jobs[k], OKAY, what);
    env.wait_jobs_done(k + 1, 2_000_000, what);
    env.wait_cycles(IRQ_MARGIN);
    env.reg_expect(REG_IRQ_STATUS, (k == 0) ? 32'h3 : 32'h1, {what, ": IRQ_STATUS"});
    env.reg_expect(REG_RING_WR, 32'(count * (k + 1)), {what, ": RING_WR"});
    if (jobs[k].exp_known) begin
      env.reg_expect(REG_STAT_PASSES, jobs[k].exp_stats.passes, {what, ": STAT_PASSES"});
      env.reg_expect(REG_STAT_DEPTH, jobs[k].exp_stats.depth, {what, ": STAT_DEPTH"});
    end
    env.reg_write(REG_IRQ_STATUS, 32'h3);
    for (longint g = env.g_read; g < env.g_total; g++) env.check_record(g);
    env.check_sent(jobs[k], k);
    env.g_freed_sent = env.g_total;
    env.reg_write(REG_RING_RD, 32'(env.ring_index(env.g_total)), OKAY, 4'hF, {what, ": RING_RD"});
    env.g_read  = env.g_total;
    env.g_freed = env.g_total;
    env.ring_rd = env.ring_index(env.g_total);
  end
  if (env.rec_resp[1] != SLVERR || env.rec_resp[longint'(count-1)] != DECERR)
    tb_error($sformatf(
             "records 1 and %0d answered %s and %s",
             count - 1,
             env.resp_name(
                 env.rec_resp[1]
             ),
             env.resp_name(
                 env.rec_resp[longint'(count-1)]
             )
             ));
  if (!jobs[0].write_error || jobs[1].write_error) tb_error("write errors not where they were set");
  env.check_quiet(test_name);
endtask

// statistics are loaded at job done, and a job with no decoding pass loads zero
task automatic test_stats_load(output string why);
  job_c decoded;
  job_c invalid;
  job_c errored;
  logic [AXI_ADDR_W-1:0] errored_at;
  why = "";
  env.set_ring(RING_AT, 32);
  env.set_irq_enable(2'b11);
  for (int round = 0; round < 2; round++) begin
    job_c  none;
    string what;
    decoded = env.noise_job(3, LLR_AT, 11 + round);
    env.load_coreset(decoded);
    env.expect_job(decoded);
    env.run_config_job(decoded, "decoded job");
    if (!decoded.exp_known) begin
      why = "no reference model";
      return;
    end
    expect_stats(decoded.exp_stats, "after the decoded job");
    if (decoded.exp_stats.passes == 0) tb_error("the decoded job made no pass");

    // no candidate decoded: every one a config error, or every one on an errored CCE
    if (round == 0) begin
      what = "job of config errors";
      invalid = env.config_job(4);
      none = invalid;
    end else begin
      what = "job of bus errors";
      errored_at = LLR_AT + 40'h10_0000;
      errored = env.noise_job(3, errored_at, 21);
      env.load_coreset(errored);
      env.mem.add_read_error(errored_at, errored_at + AXI_ADDR_W'(32 * CCE_BYTES), SLVERR);
      env.mark_cce_errors(errored, errored_at, errored_at + AXI_ADDR_W'(32 * CCE_BYTES));
      env.expect_job(errored);
      none = errored;
    end
    if (REF_MODEL) void'(env.ref_job(none));
    env.mem.b_hold = 1'b1;
    env.stage_job(none);
    env.doorbell(none, OKAY, what);
    env.wait_b_waiting(what);
    env.wait_cycles(100);
    expect_stats(decoded.exp_stats, {what, " running"});
    env.release_b();
    env.drain_ring(env.g_total, what);
    env.wait_jobs_done(2 * round + 2, 10_000, what);
    env.wait_cycles(IRQ_MARGIN);
    expect_stats(none.exp_stats, {what, " done"});
    if (none.exp_stats != '0) tb_error($sformatf("%s: the model counts passes", what));
  end
  env.check_quiet(test_name);
endtask

task automatic expect_stats(job_stats_t want, string what);
  env.reg_expect(REG_STAT_PASSES, want.passes, {what, ": STAT_PASSES"});
  env.reg_expect(REG_STAT_RERUNS, want.reruns, {what, ": STAT_RERUNS"});
  env.reg_expect(REG_STAT_ABORTS, want.aborts, {what, ": STAT_ABORTS"});
  env.reg_expect(REG_STAT_DEPTH, want.depth, {what, ": STAT_DEPTH"});
endtask

// Two writes presented back to back with BREADY low for 16 cycles, so the second address and
// data wait behind the first response or are taken beside it. The responses return in order.
task automatic write_pair(logic [AXIL_ADDR_W-1:0] first_addr, logic [31:0] first_data,
                          logic [AXIL_ADDR_W-1:0] second_addr, logic [31:0] second_data,
                          output logic [1:0] resp[2]);
  int aw_taken;
  int w_taken;
  int answered;
  int waited;
  int second_at;
  int first_answer_at;
  while (env.host.write_busy) @(posedge clk);
  env.host.write_busy = 1'b1;
  @(negedge clk);
  tbif.axil_bready  <= 1'b0;
  tbif.axil_awaddr  <= first_addr;
  tbif.axil_awprot  <= 3'b000;
  tbif.axil_awvalid <= 1'b1;
  tbif.axil_wdata   <= first_data;
  tbif.axil_wstrb   <= 4'hF;
  tbif.axil_wvalid  <= 1'b1;
  aw_taken        = 0;
  w_taken         = 0;
  answered        = 0;
  waited          = 0;
  resp            = '{2'bxx, 2'bxx};
  second_at       = -1;
  first_answer_at = -1;
  while (answered < 2 && waited < 2000) begin
    bit aw_hs;
    bit w_hs;
    @(posedge clk);
    aw_hs = tbif.axil_awvalid && tbif.axil_awready;
    w_hs  = tbif.axil_wvalid && tbif.axil_wready;
    if (tbif.axil_bvalid && tbif.axil_bready) begin
      if (answered == 0) first_answer_at = waited;
      resp[answered++] = tbif.axil_bresp;
    end
    @(negedge clk);
    if (aw_hs) begin
      aw_taken++;
      if (aw_taken == 2) second_at = waited;
      if (aw_taken == 1) tbif.axil_awaddr <= second_addr;
      else tbif.axil_awvalid <= 1'b0;
    end
    if (w_hs) begin
      w_taken++;
      if (w_taken == 1) tbif.axil_wdata <= second_data;
      else tbif.axil_wvalid <= 1'b0;
    end
    waited++;
    tbif.axil_bready <= (waited > 16);
  end
  tbif.axil_bready <= 1'b0;
  env.host.write_busy = 1'b0;
  $display("%s: second address taken in cycle %0d of the pair, first response in cycle %0d",
           test_name, second_at, first_answer_at);
  if (answered < 2) tb_error($sformatf("%0d of two pipelined writes answered", answered));
endtask

function automatic bit pair_is(logic [1:0] resp[2], logic [1:0] first, logic [1:0] second,
                               string what);
  if (resp[0] === first && resp[1] === second) return 1'b1;
  tb_error($sformatf(
           "%s: answered %s and %s, expected %s and %s",
           what,
           env.resp_name(
               resp[0]
           ),
           env.resp_name(
               resp[1]
           ),
           env.resp_name(
               first
           ),
           env.resp_name(
               second
           )
           ));
  return 1'b0;
endfunction

// staging writes, doorbells and ring writes pipelined on the register port take effect in the
// order of their write responses
task automatic test_axil_pipelined(output string why);
  job_c job;
  job_c next;
  logic [1:0] resp[2];
  why = "";
  env.set_ring(RING_AT, 8);
  env.set_irq_enable(2'b11);

  // a doorbell ahead of a size write: the job is queued, so the size is refused
  env.mem.b_hold = 1'b1;
  job = env.config_job(5);
  env.stage_job(job);
  write_pair(REG_DOORBELL, 32'h1, REG_RING_SIZE, 32'd4, resp);
  if (pair_is(resp, OKAY, SLVERR, "doorbell, then ring size")) env.accept_job(job);
  env.reg_expect(REG_RING_SIZE, 32'd8, "RING_SIZE after the refused size");
  env.release_b();
  env.drain_ring(env.g_total, "job ahead of the size write");
  env.wait_jobs_done(1, 100_000, "job ahead of the size write");

  // a size write ahead of a doorbell: the doorbell is judged against the new size
  job = env.config_job(5);
  env.stage_job(job);
  write_pair(REG_RING_SIZE, 32'd4, REG_DOORBELL, 32'h1, resp);
  if (pair_is(resp, OKAY, SLVERR, "ring size, then doorbell")) begin
    env.ring_size = 4;
    env.ring_restart();
  end
  env.reg_expect(REG_RING_SIZE, 32'd4, "RING_SIZE after the size write");
  env.check_quiet("size write ahead of a refused doorbell");

  // the last staging word ahead of the doorbell belongs to the job, whose count is 0 before it
  env.set_ring(RING_AT, 8);
  job = env.config_job(3, 2);
  env.reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_SIZE), 32'h0);
  for (int w = 0; w < JW_CAND + job.count(); w++) begin
    if (w == JW_SIZE || w == JW_RNTI23 || (w >= JW_LINE && w <= JW_RESERVED)) continue;
    env.reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * w), job.word(w));
  end
  write_pair(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_SIZE), job.word(JW_SIZE), REG_DOORBELL, 32'h1,
             resp);
  if (pair_is(resp, OKAY, OKAY, "JOB_SIZE, then doorbell")) env.accept_job(job);
  env.drain_ring(env.g_total, "job completed by the write ahead of its doorbell");

  // a staging write behind the doorbell belongs to the next job
  job  = env.config_job(4);
  next = env.config_job(1);
  env.stage_job(job);
  write_pair(REG_DOORBELL, 32'h1, REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_SIZE), next.word(JW_SIZE),
             resp);
  if (pair_is(resp, OKAY, OKAY, "doorbell, then JOB_SIZE")) env.accept_job(job);
  env.drain_ring(env.g_total, "job ahead of the next staging write");
  env.doorbell(null, SLVERR, "next job with only JOB_SIZE written");
  env.reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_LLR_LO), next.word(JW_LLR_LO));
  env.reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_LLR_HI), next.word(JW_LLR_HI));
  env.reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_RNTI01), next.word(JW_RNTI01));
  env.reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_CAND), next.word(JW_CAND));
  env.doorbell(next, OKAY, "next job");
  env.drain_ring(env.g_total, "next job");
  env.check_quiet(test_name);
endtask

// A JOB_SIZE staging write raced against the slot that the oldest of four held jobs frees. The
// held write responses are let go at a swept cycle, so that the later handshake of the write
// falls from 7 cycles before the response of the oldest job's record to 4 after it, with WVALID
// raised 0, 1 or 2 cycles after AWVALID. The write must be taken when its later handshake comes
// no earlier than the cycle before that response, and refused otherwise.
task automatic test_staging_race(output string why);
  localparam int OffsetMin = -7;
  localparam int OffsetMax = 4;
  localparam int LagMax = 2;
  localparam int PresentAt = 12;
  localparam int CoverMin = -4;
  localparam int CoverMax = 2;
  int taken;
  int refused;
  int trials;
  int wrong;
  string first_wrong;
  int hits[LagMax+1][OffsetMax-OffsetMin+1];
  why = "";
  taken = 0;
  refused = 0;
  trials = 0;
  wrong = 0;
  first_wrong = "";
  foreach (hits[l, o]) hits[l][o] = 0;
  env.set_ring(RING_AT, 64);
  env.set_irq_enable(2'b00);
  env.mem.set_low_pct(0);
  env.mem.b_delay = 0;
  for (int lag = 0; lag <= LagMax; lag++) begin
    for (int target = OffsetMin; target <= OffsetMax; target++) begin
      job_c held[SLOTS];
      job_c next;
      logic [1:0] resp;
      logic [1:0] expected;
      logic [31:0] status;
      longint address_at;
      longint data_at;
      longint later;
      longint freed_at;
      int release_at;
      string what;
      what = $sformatf("data lag %0d, target offset %0d", lag, target);
      trials++;

      // four jobs of one config-error candidate, all held at their write responses
      env.mem.b_hold = 1'b1;
      for (int n = 0; n < SLOTS; n++) begin
        held[n] = env.config_job(1, 1 + n);
        env.stage_job(held[n]);
        env.doorbell(held[n], OKAY, {what, ": held job"});
      end
      env.wait_b_waiting(what);
      env.reg_read(REG_STATUS, status);
      if (status[2:0] != 3'(SLOTS)) begin
        tb_error($sformatf("%s: STATUS %08h, the queue is not full", what, status));
        return;
      end

      // The response lands two edges after the release and the address is taken at the edge
      // after it is raised, so the release cycle below aims at the target offset.
      next = env.config_job(1, 2);
      release_at = PresentAt + lag - 1 - target;
      fork
        begin
          env.wait_cycles(release_at);
          @(negedge clk);
          env.mem.b_hold = 1'b0;
        end
        begin
          env.wait_cycles(PresentAt);
          env.host.write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_SIZE), next.word(JW_SIZE), 4'hF, resp,
                         0, 3'b000, lag);
        end
      join
      env.wait_until_done(held[0].g_start + held[0].count(), what);
      freed_at = held[0].done_cycle;
      address_at = env.host.last_aw_cycle;
      data_at = env.host.last_w_cycle;
      later = (address_at > data_at) ? address_at : data_at;

      // slot rule of the interface
      expected = (later >= freed_at - 1) ? OKAY : SLVERR;
      if (data_at - address_at >= 0 && data_at - address_at <= LagMax &&
          later - freed_at >= OffsetMin && later - freed_at <= OffsetMax)
        hits[data_at-address_at][later-freed_at-OffsetMin]++;
      $display(
          "%s: %s, AW at %0d, W at %0d, oldest job answered at %0d (offset %0d), %s, expected %s",
          test_name, what, address_at, data_at, freed_at, later - freed_at, env.resp_name(resp),
          env.resp_name(expected));
      if (resp !== expected && (resp === OKAY || resp === SLVERR)) begin
        wrong++;
        if (first_wrong == "")
          first_wrong = $sformatf(
              "AW at %0d and W at %0d against the oldest job's response at %0d answered %s, expected %s",
              address_at,
              data_at,
              freed_at,
              env.resp_name(
                  resp
              ),
              env.resp_name(
                  expected
              )
          );
      end

      // the other words, then the doorbell, which needs JOB_SIZE written
      env.reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_LLR_LO), next.word(JW_LLR_LO));
      env.reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_LLR_HI), next.word(JW_LLR_HI));
      env.reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_RNTI01), next.word(JW_RNTI01));
      env.reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_CAND), next.word(JW_CAND));
      if (resp === OKAY) begin
        taken++;
        env.doorbell(next, OKAY, {what, ": doorbell after a taken staging write"});
      end else if (resp === SLVERR) begin
        refused++;
        env.doorbell(null, SLVERR, {what, ": doorbell after a refused staging write"});
        env.reg_write(REG_JOB_BASE + AXIL_ADDR_W'(4 * JW_SIZE), next.word(JW_SIZE));
        env.doorbell(next, OKAY, {what, ": doorbell with JOB_SIZE written again"});
      end else begin
        tb_error($sformatf("%s: staging write answered %s", what, env.resp_name(resp)));
      end
      env.drain_ring(env.g_total, what);
      env.wait_jobs_done(env.jobs.size(), 10_000, what);
      if (errors > 0) return;
    end
  end
  $display("%s: %0d trials, %0d staging writes taken, %0d refused, %0d against the slot rule",
           test_name, trials, taken, refused, wrong);

  if (wrong > 0)
    tb_error(
        $sformatf(
        "%0d of %0d staging writes against the slot rule, first: %s", wrong, trials, first_wrong));

  // every offset of the window at every data lag
  for (int l = 0; l <= LagMax; l++) begin
    string line;
    line = "";
    for (int o = OffsetMin; o <= OffsetMax; o++) begin
      line = {line, $sformatf(" %0d:%0d", o, hits[l][o-OffsetMin])};
    end
    $display("%s: W %0d cycles after AW, trials by offset%s", test_name, l, line);
    for (int o = CoverMin; o <= CoverMax; o++) begin
      if (hits[l][o-OffsetMin] == 0)
        tb_error($sformatf("no trial with W %0d cycles after AW at offset %0d", l, o));
    end
  end
  if (taken == 0 || refused == 0) tb_error("the race did not give both answers");
  env.check_quiet(test_name);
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
    "reset_registers": test_reset_registers(why);
    "map_scan": test_map_scan(why);
    "reserved_bits": test_reserved_bits(why);
    "write_error_only": test_write_error_only(why);
    "stats_load": test_stats_load(why);
    "axil_pipelined": test_axil_pipelined(why);
    "staging_race": test_staging_race(why);
    default: handled = 1'b0;
  endcase
  if (handled && why == "" && errors == 0 && !REF_MODEL &&
      (name inside {"ready_after_valid", "response_ids", "target36_found", "llr_min",
                    "shared_beat_error", "reset_registers", "reserved_bits", "write_error_only",
                    "stats_load"}))
    why = "no reference model";
endtask
