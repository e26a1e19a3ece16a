module tb_ccecache;
  import ht_pkg::*;

  localparam int JOBS_MAX = 13;
  localparam int CCES = 2 ** CCE_W;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam logic [AXI_ADDR_W-1:0] BASE_STEP = 40'h10_0000;

  typedef struct {
    int job;
    int cce;
    int level;
    bit error;
  } cand_t;

  typedef struct {
    int job;
    int cce;
    int count;
    longint due;
  } request_t;

  // memory and traffic settings of the running job
  typedef struct {
    int latency;
    int fetch_ready_pct;
    int chunk_gap_pct;
    int llr_ready_pct;
    int load_gap_pct;
  } speed_t;

  logic clk;
  logic rst_n;
  logic job_start;
  logic load_valid;
  logic load_ready;
  logic [AXI_ADDR_W-1:0] load_base;
  logic [CCE_W-1:0] load_cce;
  logic [FETCH_COUNT_W-1:0] load_count;
  logic fetch_valid;
  logic fetch_ready;
  logic [AXI_ADDR_W-1:0] fetch_base;
  logic [CCE_W-1:0] fetch_cce;
  logic [FETCH_COUNT_W-1:0] fetch_count;
  logic chunk_valid;
  logic chunk_ready;
  logic [CHUNK_W-1:0] chunk_data;
  logic [CCE_W-1:0] chunk_cce;
  logic [CHUNK_IDX_W-1:0] chunk_idx;
  logic chunk_error;
  logic llr_valid;
  logic llr_ready;
  logic [CHUNK_W-1:0] llr_data;
  logic llr_error;

  speed_t speed;
  longint cycle;
  int errors;
  string first_error;
  bit finished;
  int job_count;
  bit error_cce[JOBS_MAX][CCES];
  bit error_once[JOBS_MAX];
  bit errored[JOBS_MAX][CCES];
  bit used_cce[JOBS_MAX][CCES];
  int fetched[JOBS_MAX][CCES];
  bit aligned_job[JOBS_MAX];
  int loads_streamed;

  cand_t load_q[$];
  cand_t expect_q[$];
  request_t request_q[$];

  bit load_fire;
  bit fetch_fire;
  bit chunk_fire;
  bit llr_fire;
  int expect_chunk;
  int return_offset;
  int return_chunk;
  logic [CHUNK_W-1:0] llr_seen;
  logic llr_error_seen;

  ht_ccecache u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_job_start  (job_start),
      .i_load_valid (load_valid),
      .o_load_ready (load_ready),
      .i_load_base  (load_base),
      .i_load_cce   (load_cce),
      .i_load_count (load_count),
      .o_fetch_valid(fetch_valid),
      .i_fetch_ready(fetch_ready),
      .o_fetch_base (fetch_base),
      .o_fetch_cce  (fetch_cce),
      .o_fetch_count(fetch_count),
      .i_chunk_valid(chunk_valid),
      .o_chunk_ready(chunk_ready),
      .i_chunk_data (chunk_data),
      .i_chunk_cce  (chunk_cce),
      .i_chunk_idx  (chunk_idx),
      .i_chunk_error(chunk_error),
      .o_llr_valid  (llr_valid),
      .i_llr_ready  (llr_ready),
      .o_llr_data   (llr_data),
      .o_llr_error  (llr_error)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic fail(input string msg);
    if (errors == 0) first_error = msg;
    errors++;
    if (errors <= 10) $display("tb_ccecache: %s", msg);
  endtask

  function automatic logic [AXI_ADDR_W-1:0] job_base(input int job);
    return BASE_STEP * AXI_ADDR_W'(job + 1);
  endfunction

  // contents of chunk m of a cce, different in every job
  function automatic logic [CHUNK_W-1:0] chunk_word(input int job, input int cce, input int m);
    logic [CHUNK_W-1:0] word;
    logic [31:0] h;
    h = 32'(job * 1_000_003 + cce * 7_919 + m * 104_729 + 12_345);
    for (int j = 0; j < CHUNK_LLRS; j++) begin
      h = h ^ (h << 13);
      h = h ^ (h >> 17);
      h = h ^ (h << 5);
      word[j*LLR_IN_W+:LLR_IN_W] = h[LLR_IN_W-1:0];
    end
    if (m == CCE_CHUNKS - 1) word[CHUNK_W-1:LAST_CHUNK_LLRS*LLR_IN_W] = '0;
    return word;
  endfunction

  // load driver
  always @(negedge clk) begin
    if (load_fire && load_q.size() > 0) begin
      expect_q.push_back(load_q.pop_front());
    end
    if (!rst_n) begin
      load_valid = 1'b0;
    end else if (load_q.size() > 0 && (load_valid || $urandom_range(
            0, 99
        ) >= speed.load_gap_pct)) begin
      load_valid = 1'b1;
      load_base  = job_base(load_q[0].job);
      load_cce   = CCE_W'(load_q[0].cce);
      load_count = FETCH_COUNT_W'(load_q[0].level);
    end else begin
      load_valid = 1'b0;
    end
    load_fire = load_valid && load_ready;
  end

  // memory: requests in order, chunks after the latency
  always @(negedge clk) begin
    cycle++;
    if (fetch_fire) begin
      request_t r;
      r.job   = int'(fetch_base / BASE_STEP) - 1;
      r.cce   = int'(fetch_cce);
      r.count = int'(fetch_count);
      r.due   = cycle + longint'(speed.latency);
      if (r.job < 0 || r.job >= job_count) fail($sformatf("fetch with base %h", fetch_base));
      else begin
        for (int c = r.cce; c < r.cce + r.count; c++) begin
          if (c < CCES) fetched[r.job][c]++;
        end
      end
      request_q.push_back(r);
    end
    fetch_ready = rst_n && ($urandom_range(0, 99) < speed.fetch_ready_pct);
    fetch_fire  = fetch_valid && fetch_ready;
  end

  always @(negedge clk) begin
    if (chunk_fire && request_q.size() > 0) begin
      return_chunk++;
      if (return_chunk == CCE_CHUNKS) begin
        return_chunk = 0;
        return_offset++;
        if (return_offset == request_q[0].count) begin
          return_offset = 0;
          void'(request_q.pop_front());
        end
      end
    end
    if (!rst_n) begin
      chunk_valid = 1'b0;
    end else if (chunk_valid && !chunk_fire) begin
      chunk_valid = 1'b1;
    end else if (request_q.size() > 0 && request_q[0].due <= cycle && $urandom_range(
            0, 99
        ) >= speed.chunk_gap_pct) begin
      int job;
      int cce;
      job = request_q[0].job;
      cce = request_q[0].cce + return_offset;
      chunk_valid = 1'b1;
      chunk_cce = CCE_W'(cce);
      chunk_idx = CHUNK_IDX_W'(return_chunk);
      chunk_data = chunk_word(job, cce, return_chunk);
      // with error_once only the first fetch of the cce fails, its later fetches return data
      chunk_error = error_cce[job][cce] && return_chunk == 2 && !(error_once[job] && errored[job][cce]);
      if (chunk_error) errored[job][cce] = 1'b1;
    end else begin
      chunk_valid = 1'b0;
    end
    chunk_fire = chunk_valid && chunk_ready;
  end

  // consumer, checks every chunk of every load
  always @(negedge clk) begin
    if (llr_fire && rst_n) begin
      if (expect_q.size() == 0) begin
        fail("chunk with no load outstanding");
      end else begin
        cand_t c;
        int cce;
        int m;
        c   = expect_q[0];
        cce = c.cce + expect_chunk / CCE_CHUNKS;
        m   = expect_chunk % CCE_CHUNKS;
        if (llr_seen !== chunk_word(c.job, cce, m)) begin
          fail($sformatf(
               "job %0d load cce %0d L %0d: chunk %0d of cce %0d wrong",
               c.job,
               c.cce,
               c.level,
               m,
               cce
               ));
        end
        if (llr_error_seen !== c.error) begin
          fail($sformatf(
               "job %0d load cce %0d L %0d: error flag %0b on chunk %0d",
               c.job,
               c.cce,
               c.level,
               llr_error_seen,
               expect_chunk
               ));
        end
        expect_chunk++;
        if (expect_chunk == CCE_CHUNKS * c.level) begin
          expect_chunk = 0;
          loads_streamed++;
          void'(expect_q.pop_front());
        end
      end
    end
    llr_ready = rst_n && ($urandom_range(0, 99) < speed.llr_ready_pct);
    llr_fire = llr_valid && llr_ready;
    llr_seen = llr_data;
    llr_error_seen = llr_error;
  end

  task automatic add_cand(input int job, input int cce, input int level);
    cand_t c;
    c.job   = job;
    c.cce   = cce;
    c.level = level;
    c.error = 1'b0;
    for (int i = cce; i < cce + level; i++) begin
      used_cce[job][i] = 1'b1;
      if (error_cce[job][i]) c.error = 1'b1;
    end
    load_q.push_back(c);
  endtask

  // a job starts once the loads of the previous one have been accepted
  task automatic start_job(input int job, input bit aligned);
    while (load_q.size() > 0 || load_valid) @(negedge clk);
    aligned_job[job] = aligned;
    job_count = job + 1;
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
  endtask

  task automatic wait_idle();
    while (load_q.size() > 0 || expect_q.size() > 0 || request_q.size() > 0) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  // aligned candidates of random levels, sorted into window order
  task automatic random_job(input int job);
    int windows[$];
    cand_t list[$];
    for (int w = 0; w < 4; w++) windows.push_back($urandom_range(0, 15));
    windows.sort();
    for (int i = 0; i < 12; i++) begin
      cand_t c;
      int level;
      level   = 1 << $urandom_range(0, 4);
      c.job   = job;
      c.level = level;
      c.cce   = windows[$urandom_range(0, 3)] * 16 + level * $urandom_range(0, 16 / level - 1);
      list.push_back(c);
    end
    for (int w = 0; w < 16; w++) begin
      foreach (list[i]) begin
        if (list[i].cce / 16 == w) add_cand(job, list[i].cce, list[i].level);
      end
    end
  endtask

  task automatic check_fetches();
    for (int j = 0; j < job_count; j++) begin
      for (int c = 0; c < CCES; c++) begin
        if (!used_cce[j][c] && fetched[j][c] != 0) begin
          fail($sformatf("job %0d: unused cce %0d fetched", j, c));
        end
        if (used_cce[j][c] && fetched[j][c] == 0) begin
          fail($sformatf("job %0d: cce %0d never fetched", j, c));
        end
        if (aligned_job[j] && fetched[j][c] > 1) begin
          fail($sformatf("job %0d: cce %0d fetched %0d times", j, c, fetched[j][c]));
        end
      end
    end
  endtask

  task automatic run_all();
    int job;
    int refetch[3] = '{0, 2, 3};

    // aligned candidates of every level in window order, slow memory
    speed = '{
        latency: 40,
        fetch_ready_pct: 50,
        chunk_gap_pct: 50,
        llr_ready_pct: 70,
        load_gap_pct: 30
    };
    job = 0;
    start_job(job, 1'b1);
    add_cand(job, 0, 16);
    add_cand(job, 0, 8);
    add_cand(job, 8, 8);
    add_cand(job, 4, 4);
    add_cand(job, 2, 2);
    add_cand(job, 1, 1);
    add_cand(job, 16, 4);
    add_cand(job, 20, 4);
    add_cand(job, 23, 1);
    add_cand(job, 32, 16);
    add_cand(job, 40, 8);
    add_cand(job, 240, 16);
    add_cand(job, 255, 1);

    // two payload sizes on one AL16 and the next window behind them, fast memory
    speed = '{
        latency: 1,
        fetch_ready_pct: 100,
        chunk_gap_pct: 0,
        llr_ready_pct: 30,
        load_gap_pct: 0
    };
    job = 1;
    start_job(job, 1'b1);
    add_cand(job, 0, 16);
    add_cand(job, 0, 16);
    add_cand(job, 16, 16);
    add_cand(job, 20, 4);
    add_cand(job, 32, 8);
    add_cand(job, 40, 8);
    wait_idle();

    // fetch error on a cce that several candidates share
    speed = '{
        latency: 8,
        fetch_ready_pct: 80,
        chunk_gap_pct: 20,
        llr_ready_pct: 80,
        load_gap_pct: 10
    };
    job = 2;
    error_cce[job][5] = 1'b1;
    error_cce[job][70] = 1'b1;
    start_job(job, 1'b1);
    add_cand(job, 0, 8);
    add_cand(job, 4, 4);
    add_cand(job, 5, 1);
    add_cand(job, 6, 2);
    add_cand(job, 0, 16);
    add_cand(job, 9, 1);
    add_cand(job, 64, 16);
    add_cand(job, 72, 8);
    add_cand(job, 68, 4);

    // unaligned candidates across windows, and a cce errored before its entry is replaced
    job = 3;
    error_cce[job][17] = 1'b1;
    error_once[job] = 1'b1;
    start_job(job, 1'b0);
    add_cand(job, 14, 4);
    add_cand(job, 17, 1);
    add_cand(job, 3, 16);
    add_cand(job, 33, 2);
    add_cand(job, 1, 16);
    add_cand(job, 17, 2);
    wait_idle();

    // random aligned jobs at random speeds, started while the previous one streams
    for (job = 4; job < 10; job++) begin
      speed.latency = $urandom_range(1, 40);
      speed.fetch_ready_pct = $urandom_range(30, 100);
      speed.chunk_gap_pct = $urandom_range(0, 60);
      speed.llr_ready_pct = $urandom_range(20, 100);
      speed.load_gap_pct = $urandom_range(0, 50);
      if (job == 6) error_cce[job][$urandom_range(0, 63)] = 1'b1;
      start_job(job, 1'b1);
      random_job(job);
    end
    wait_idle();

    // reset in the middle of a job, then a job from a clean cache
    job = 10;
    speed = '{
        latency: 4,
        fetch_ready_pct: 90,
        chunk_gap_pct: 10,
        llr_ready_pct: 60,
        load_gap_pct: 0
    };
    start_job(job, 1'b0);
    random_job(job);
    repeat (300) @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    load_q.delete();
    expect_q.delete();
    request_q.delete();
    expect_chunk  = 0;
    return_offset = 0;
    return_chunk  = 0;
    for (int c = 0; c < CCES; c++) begin
      used_cce[job][c] = 1'b0;
      fetched[job][c]  = 0;
    end
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    job   = 11;
    start_job(job, 1'b1);
    random_job(job);
    wait_idle();

    // cces refilled after a whole window took their entries, with no fetch error in the job
    job = 12;
    start_job(job, 1'b0);
    add_cand(job, 0, 4);
    add_cand(job, 16, 16);
    add_cand(job, 2, 2);
    add_cand(job, 0, 1);
    wait_idle();
    foreach (refetch[i]) begin
      if (fetched[job][refetch[i]] < 2)
        fail($sformatf("job %0d: cce %0d not fetched again", job, refetch[i]));
    end

    check_fetches();
    if (loads_streamed == 0) fail("no load streamed");
  endtask

  initial begin
    errors = 0;
    finished = 1'b0;
    cycle = 0;
    job_count = 0;
    loads_streamed = 0;
    expect_chunk = 0;
    return_offset = 0;
    return_chunk = 0;
    job_start = 1'b0;
    load_valid = 1'b0;
    load_base = '0;
    load_cce = '0;
    load_count = '0;
    fetch_ready = 1'b0;
    chunk_valid = 1'b0;
    chunk_data = '0;
    chunk_cce = '0;
    chunk_idx = '0;
    chunk_error = 1'b0;
    llr_ready = 1'b0;
    speed = '{
        latency: 1,
        fetch_ready_pct: 100,
        chunk_gap_pct: 0,
        llr_ready_pct: 100,
        load_gap_pct: 0
    };
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    run_all();
    finished = 1'b1;
    $display("tb_ccecache: %0d loads streamed in %0d cycles", loads_streamed, cycle);
    if (errors == 0) $display("TEST ccecache PASS");
    else $display("TEST ccecache FAIL: %s (%0d errors)", first_error, errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    finished = 1'b1;
    $display("TEST ccecache FAIL: watchdog after %0d cycles, %0d loads streamed", WATCHDOG_CYCLES,
             loads_streamed);
    $finish;
  end

  final begin
    if (!finished) $display("TEST ccecache FAIL: simulation ended early");
  end

endmodule
