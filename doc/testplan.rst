Houting-SCL test plan
=====================

The top-level testbench drives ``ht_top`` through its ports only. Every
expectation comes from *Houting-SCL interface*, *Houting-SCL decoder* and the
bit-exact reference model ``ht_ref_pkg``, never from the design.

Testbench
---------

The testbench module ``ht_tb`` (``dv/tb``) instantiates ``ht_top`` with the
build parameters ``CACHE_EN`` and ``ADAPTIVE_EN`` and the following models.

.. list-table::
   :header-rows: 1

   * - Component
     - File
     - Behaviour
   * - AXI memory
     - ``ht_axi_mem.sv``
     - Sparse byte memory, unwritten bytes read as zero. Read data of a
       burst starts no earlier than the latency (default 40 cycles) after its
       address handshake, and bursts return in order. Every ready and every
       memory-side valid is low with a set probability per channel (default
       50 %), optionally with at most one low cycle in a row. ``ARREADY``,
       ``AWREADY`` and ``WREADY`` are drawn every cycle whether or not a valid
       waits, so a valid finds its ready already high or waits for it, at
       random. Read and write errors are injected by address range, per
       16-byte beat. An errored write burst is not stored. Write responses can
       be held back, and any channel can be stalled, its ready or memory-side
       valid held low until the stall is lifted. Two options serve the port rule tests: readies that rise
       only in the cycle after their valid (``AWREADY`` and ``WREADY`` also
       wait for the other write channel or for an open burst), and random
       ``RID`` and ``BID``.
   * - AXI4-Lite host
     - ``ht_tb_env_pkg.sv`` (``host_c``)
     - Write with strobes and read, each with random gaps before the address,
       data and response handshakes (AW before W, W before AW or both
       together). Any ``AxPROT`` can be given, and a write can raise
       ``WVALID`` a set number of cycles after ``AWVALID``. The response
       ready rises after the last address or data handshake and the drawn
       gap. With a
       ready-ahead share (``+HOST_AHEAD=P``, default 50), an access raises
       ``BREADY`` or ``RREADY`` with its address instead, with probability
       P %, so the ready is already high when the address is taken. The
       ready then stays high while the port is idle, until an access without
       it starts. These draws use their own stream of the seed, so the gaps
       of a seed do not change with P. For the port rule tests ``BREADY`` and
       ``RREADY`` can instead be held until the response is valid.
   * - Channel plant
     - ``ht_tb_pkg.sv`` (``plant_job``)
     - Builds the CORESET of a job from a vector file: CCEs 0 to the highest
       used CCE, ``y = (1 - 2e) + sigma n`` on CCEs carrying a transmitted DCI
       and ``y = sigma n`` elsewhere, ``LLR = clamp(round(scale y), -32, 31)``
       with rounding half to even. The noise ``n`` is ``$dist_normal`` on the
       seed ``NSEED`` with a standard deviation of 10\ :sup:`6`, scaled by
       10\ :sup:`-6`, drawn LLR by LLR in CCE order and only when sigma is not
       zero. The LLRs are packed six bits each, LSB first, from the job's base.
   * - Ring reader
     - ``env_c::read_ring``
     - Polls ``RING_WR`` every ``reader_period`` cycles, checks up to
       ``reader_batch`` records and writes ``RING_RD`` past them.
   * - Scoreboard
     - ``env_c::check_record``, ``env_c::check_sent``
     - Compares every record with ``ht_ref_pkg::ref_decode_job``, which is
       given the ``ADAPTIVE_EN`` of the build and the written flag of every
       line word, so an unwritten word takes ``LINE_DEFAULTS``. Config-error
       and bus-error records are also derived from the record rules and must
       agree with the model. Every DCI sent with sigma 0 to an RNTI of the job
       must be reported on its candidate, found with that RNTI index and
       payload, or as a duplicate of an earlier found record with both.
       ``noise_line`` applies the same check to DCIs sent with noise.
   * - Interrupt service
     - ``env_c::service_irq``
     - Reads ``IRQ_STATUS`` when ``o_irq`` is high, checks ``DONE`` and
       ``ERROR`` against the jobs done since the last clear, clears what it
       read and checks the statistics registers when no other job finished
       around the reads.
   * - Protocol checker
     - ``ht_tb_check.sv``
     - Bound to ``ht_top``, see below.

A port monitor follows every record burst. It checks that bursts are written
in ring order at ``ring_base + 16 (index mod RING_SIZE)``, never cross the
ring end, never cover a record of a job that was not accepted, and never
overwrite a record that software has not released. A job is done at the write
response of its last record. The cycles from the later of its doorbell, its
ring room and the end of the previous job to that response must stay within
the job bound of its candidates whenever the memory keeps to the conditions of
the job bound (latency 40, ready low at most one cycle in a row).

The same monitor counts the reads of every 16-byte beat of the read port, from
which the fetch-count test recovers the CCEs fetched.

Vector files are made by ``dv/vectors/gen_vectors.py`` from the case files in
``dv/tests/cases``. A case file holds ``seed``, ``job``, ``noise``, ``cand`` and
``tx`` lines. ``lines table`` writes the line words that software writes for
the Es/N0 of the job, -20 log10 sigma: for every level whose threshold lies
above it, the low-SNR words of both list sizes of the table in *Houting-SCL
interface* (section Metric line words), and no word for the other levels.
``line S L OFFSET LOW`` then writes the line word of list size ``S`` (2 or 8)
and level ``L`` with ``O`` = ``OFFSET`` and bits 15:0 = ``LOW``. The table is
transcribed once, as the ``TABLE_*`` constants of ``ht_tb_pkg``, and every test
that writes line words takes them from there. Every codeword is decoded back by
py3gpp's SC decoder before it is written.

Jobs of the register and bus tests hold only invalid candidates (unknown level,
A outside 12 to 96, A + 24 above 108 L, last CCE above 255), so their records
are known without decoding and the tests do not depend on the decoder.

Every top-level test runs with the default ready-ahead share of 50 %. A test
run with a share between 1 and 99 fails unless it took write and read
responses both with and without the ready ahead, and prints how many of each.
``ready_after_valid`` is left out of this check, because its host holds every
ready until the response is valid.

Protocol checker
----------------

The checker samples the ports of ``ht_top`` at every rising edge. It holds
concurrent assertions for the handshake and burst rules and counting checks for
the rules that span transfers. A failure ends the test with its message.

.. list-table::
   :header-rows: 1

   * - Rule
     - Ports
   * - Every valid and ready output and ``o_irq`` low while ``i_rst_n`` is low,
       from the first reset cycle, and the models quiet too
     - all
   * - Valid held until ready, payload stable meanwhile
     - AR, AW, W of the master, R and B of the memory, B and R of the slave,
       AW, W and AR of the host
   * - ID 0, INCR, ``AxSIZE`` 4, ``AxCACHE`` 0b0011, ``AxPROT`` 0, 1 to 16
       beats, 16-byte aligned address, no 4 KB crossing, all strobes set
     - AR, AW, W
   * - At most four read bursts between address handshake and last beat
     - AR, R
   * - ``WLAST`` exactly on beat ``AWLEN`` + 1, with data before or after its
       address
     - AW, W
   * - A write response only after its address and last beat, read data only
       after its address, no ``EXOKAY``
     - both ports

The checker also counts the cycles it samples out of reset, the read bursts it
sees and the passes of ``ar_page_a``. The tests of the cache and of equal
metrics require all three to be non-zero and the read bursts to equal those of
the port monitor, and every job to have been held to the job bound, so neither
check can be left out of these tests silently.

A cycle watchdog (``+WATCHDOG``, default 3,000,000 cycles) ends a hung test as
a failure.

Running
-------

The testbench is compiled with::

   verilator --binary --timing --assert -Wno-fatal --x-initial unique \
     --x-assign unique -f rtl/ht.f dv/ref/ht_ref_pkg.sv -f dv/tb/tb.f \
     --top-module ht_tb -GCACHE_EN=1 -GADAPTIVE_EN=1

and run from the repository root as ``Vht_tb +TEST=name [+VEC=file] [+SEED=n]
[+HOST_AHEAD=P] +verilator+rand+reset+2 +verilator+seed+n``.
``dv/tests/testlist.txt`` lists every test with its arguments, and each runs
on both builds. ``dv/run_tests.py`` starts its tests in the order given, and
``make test`` gives the reference-model and unit tests first, then each line
of the list on both builds before the next line, so the longest tests head
the list and run beside the others. A test prints exactly one line ``TEST
name PASS`` or ``TEST name FAIL: reason``. ``+DUMP`` prints every record read
back.

A decode test that passes every check but was compiled with ``HT_TB_NO_REF``
defined fails with the reason ``no reference model``.

Register and bus tests
----------------------

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``reg_reset``
     - Reset value of every register, reads of the staging window and the
       doorbell return zero, ``DECERR`` on unmapped offsets and job word 15 for
       reads and writes, ``SLVERR`` and no change on every read-only
       register, reserved bits of every writable register, largest ring size,
       ``AxPROT`` ignored.
   * - ``reg_strobes``
     - Byte strobes on ``IRQ_ENABLE``, ``RING_BASE_LO``, ``RING_BASE_HI`` and
       ``RING_SIZE`` (a merged size of 0 or above 32768 is refused), on staging
       words (a candidate count, an LLR base byte and the RNTI count changed
       alone and seen in the doorbell's answer and the records), and
       ``IRQ_STATUS`` cleared only through the written byte.
   * - ``ring_regs``
     - Ring size 0, 32769 and 65535 refused, 1 and 32768 taken. ``RING_RD``
       outside the span refused (ahead of ``RING_WR``, at twice the size,
       behind itself) and inside it taken. Base and size refused while a job
       runs and while one waits for room. A record whose write response is
       held cannot be released. Base or size writes clear all three indices.
   * - ``ring_strobes``
     - ``RING_BASE_LO``, ``RING_BASE_HI``, ``RING_SIZE`` and ``RING_RD`` written
       with every strobe clear while the indices are not zero, first with the
       ring idle and then while a job runs. Each write is answered OKAY, and
       the ring registers and all three indices keep their values. Later jobs
       write their records at the positions that follow.
   * - ``doorbell_checks``
     - Every doorbell refusal: ring size 0, candidate count 0, 49 and 63,
       RNTI count 0, 5 and 7, LLR base bits 3:0 set, more candidates than ring
       records, and each required word left out in turn (words 0 to 4 and
       candidate words). A refused doorbell keeps the staged words. Two RNTIs
       need no ``JOB_RNTI23``, line words are never required, 48 candidates
       with four RNTIs and a base above 4 GB are taken.
   * - ``written_flags``
     - Job 5 in the slot of job 1 with only candidate words rewritten is
       refused, then refused again without ``JOB_RNTI01`` and without
       ``JOB_RNTI23`` for three RNTIs. Job 6 in the slot of job 2 is staged by
       writes with no strobe and runs with the words of job 2. With the queue
       full, staging writes are refused and mark nothing written. A slot freed
       midway through staging leaves the refused words unwritten, so the
       doorbell is refused until they are written.
   * - ``queue_full``
     - Four jobs held by ring room, ``STATUS`` counts and the ring-wait bit,
       staging, doorbell and ring size refused with the queue full, and each
       released batch of records starting exactly the next job.
   * - ``status_wait``
     - A job waiting for ring room behind a full ring is given room by a
       ``RING_RD`` write while the running job is done one to four cycles
       after it. ``STATUS`` read nine cycles after the write's response must
       have bit 4 clear, and the test fails if the job done misses that window.
   * - ``status_start``
     - A job start leaves the next job without room, and a second ``RING_RD``
       write that frees too little lands 0 to 4 cycles after the reserve
       index moves. ``STATUS[4]`` read eight cycles after the start must be
       set. The start cycle is taken from *Houting-SCL bus unit*, section Job
       start.
   * - ``queue_config``
     - Two jobs staged and queued with other bases, counts, RNTI counts and
       candidates while a 40-candidate job runs with its write responses held.
   * - ``ring_wrap``
     - A 48-candidate job on a 48-record ring: full and empty differ
       (``RING_WR`` 48, ``RING_RD`` 0), the next 48-candidate job waits with one
       record unread and starts once ``RING_RD`` reaches 48, indices wrap to 0
       at 96, ``RING_RD`` span at the wrap, resizing clears the indices.
   * - ``irq``
     - ``IRQ_STATUS`` set with both enables clear, ``o_irq`` as the OR of the
       enabled bits, W1C of each bit alone.
   * - ``irq_race``
     - Latencies from a job's last write response and from a status clear to
       ``o_irq`` are measured, then clears are placed from four cycles before
       to four cycles after the done event. A clear taking effect in the cycle
       of the event must leave ``DONE`` set, an earlier one too, a later one
       clears it. The test fails if no trial reaches the same cycle.
   * - ``irq_race_error``
     - The trials of ``irq_race`` on ``ERROR``, with only its enable set and
       the clear writing only its bit. The jobs hold a config-error candidate,
       so the done event sets ``ERROR`` too.
   * - ``queue_order``
     - Four jobs started with every write response held fill the queue, so a
       staging write and a doorbell are refused until the responses return.
       In a reused slot, ``JOB_SIZE`` written through byte 0 alone keeps an
       RNTI count of 0 and the doorbell is refused. Byte 1 then completes it,
       and the job runs with three records although all 48 candidate words
       were written. With the ring full of unread records, a job of 8 waits
       at the head and a job of 1 behind it. Freeing one record must start
       neither (``STATUS`` 0x12, ``RING_RSV`` unchanged, no record written
       for 300 cycles), and freeing the rest starts the job of 8 alone.
   * - ``reset_traffic``
     - Reset with record writes waiting for their responses and read bursts in
       flight, an AXI4-Lite write and read presented in the first cycle after
       reset, every register back at its reset value, a reset during an
       AXI4-Lite write, then a normal job.
   * - ``rand_init``
     - One reset cycle from random initial state, then ``reg_reset`` and a
       48-record job.
   * - ``write_error``
     - ``SLVERR`` on the write of record 3: the record is lost, ``RING_WR``
       still advances, the job is done and ``ERROR`` is set.
   * - ``ring_wrap_max``
     - A ring of 32,768 records taken through the wrap of its indices from
       65,535 to 0. The indices can reach their top only through records, so
       1,365 jobs of 48 config-error candidates bring them to 65,520, with
       the host gaps at zero, every memory ready high and the records
       released every 4,096. The next job crosses the wrap, its records split
       at the ring end. ``RING_RSV`` and ``RING_WR`` must read 32 after it,
       ``RING_RD`` of 33 (past ``RING_WR``) and 65,519 (behind itself) are
       refused, 65,535, 0 and 32 are taken in turn, and one more job runs.
       The test takes about 508,000 cycles and is by far the longest
       top-level test, so it heads ``dv/tests/testlist.txt`` and starts
       first. The register port sets the pace, 53 writes of about seven
       cycles for every 48 records.

Decode tests
------------

Decode tests stage their jobs as soon as a slot is free, read the ring with the
ring reader and serve the interrupt as described above. At the end,
``RING_WR``, ``RING_RSV`` and ``RING_RD`` equal the record count modulo twice
the ring size, ``STATUS`` is 0 and the statistics registers hold those of the
last job. Unless stated, the ring holds 64 records at ``0xE0_0000_0000`` and
the memory keeps to the conditions of the job bound.

.. list-table::
   :header-rows: 1

   * - Test
     - Vectors
     - Covers
   * - ``smoke``
     - ``smoke``
     - One noiseless job at levels 1, 2, 4 and 8.
   * - ``levels``
     - ``levels``
     - Every level and payload sizes across the range, with noise.
   * - ``ratematch``
     - ``ratematch``
     - Repetition, puncturing and shortening at one payload size.
   * - ``overlap``
     - ``overlap``
     - The same DCI on overlapping candidates: found on the first in job
       order, duplicate records naming it on the others. At least one
       duplicate must be seen.
   * - ``dup_signature``
     - ``dup_signature``
     - Two DCIs for the same RNTI and A = 40 on overlapping candidates (level
       8 and level 16 from CCE 0), whose payloads differ in bits 0 and 24, so
       the XOR of their 24-bit words, the signature of the compare table in
       *Houting-SCL search unit*, is the same. The level-8 DCI is written at
       LLR magnitude 1 over CCEs 0 to 7 of the level-16 DCI at magnitude 8.
       Level 8 then sees only its own codeword, and at level 16 repetition
       combining adds CCEs 8 to 15, so every combined LLR has the sign of the
       level-16 codeword. Candidates 0 (level 8) and 1 (level 16) must both be
       found with their own payloads after the full compare of 1 against 0.
       Candidate 2 (level 16 again) must be a duplicate of 1 after an unequal
       compare with 0, and candidate 3 (level 8 again) a duplicate of 0.
       The test fails if the vector file does not give such a pair.
   * - ``noise_only``
     - ``noise_only``
     - Noise-only candidates: no found or duplicate record.
   * - ``noise_line``
     - ``noise_only``, then ``levels`` (``+VEC2``)
     - Every job writes the line words of the table for its Es/N0: the
       low-SNR words of levels 1 and 2 for the noise job at 0 dB, and no word
       for ``levels`` at 6 dB. Records must match the reference model run with
       the same lines. Every noise record must be not found with the abort
       flag set, and every DCI of ``levels`` must be found with its RNTI index
       and payload although it was sent with noise. The statistics of each job
       are checked after it.
   * - ``crc_fail``
     - ``crc_fail``
     - DCIs whose CRC fails for every RNTI of the job: every record not found.
       The DCI sent to 1235 with 1234 monitored must not be found.
   * - ``neighbour_rnti``
     - ``neighbour_rnti``
     - Noiseless DCIs sent to 4601 with one RNTI bit flipped, for each of the
       16 bits at each level 1 to 16 (80 candidates in four jobs), with 4601
       monitored and the sent RNTI not. Every record and every record of the
       model must be not found.
   * - ``equal_ke``
     - ``equal_ke``
     - Neighbouring candidates of equal K and E with the signal on the second
       and on the third.
   * - ``jobs2``
     - ``jobs2``
     - Two jobs with different settings back to back, the second queued
       while the first runs, with the write channels ready 25 % of the time and
       delayed write responses.
   * - ``ring_two48``
     - ``48cand``
     - Two 48-candidate jobs on a 64-record ring read four records every 300
       cycles, so the second job waits for room and wraps the ring.
   * - ``ring_wait``
     - jobs made by the testbench
     - A 40-candidate job fills a 48-record ring, the next job waits with
       ``STATUS`` showing the ring wait and writes nothing until a ``RING_RD``
       write releases room.
   * - ``bus_error``
     - ``levels``
     - ``SLVERR`` or ``DECERR`` on one beat inside a CCE of the middle
       candidate: its candidates get bus-error records, the others are
       decoded, ``ERROR`` is set.
   * - ``equal_metrics``
     - ``equal_metrics``
     - No DCI and sigma 0 on candidates of every level with shortening,
       puncturing and repetition, so every LLR is zero and every path metric
       ties at every fork. Records must match the reference model, including
       the metric and the path chosen among equals. The test fails if the
       vector file carries a transmission, noise or fewer than three levels.
   * - ``random_1`` to ``random_3``
     - ``random_S`` from ``gen_vectors.py --random S``
     - Random jobs with random memory latency, backpressure, host gaps,
       reader speed and ring size drawn from the seed.
   * - ``target36``
     - ``target36``
     - The 36-candidate job (sigma 0.5 per coded bit, LLR scale 8) with first
       data after 40 cycles and every ready low half the time, with the line
       words that software writes for its Es/N0 (6 dB, above the threshold of
       every level, so no word is written and every level keeps its
       defaults). Prints ``MEASURE target36_cycles N target 22000`` and
       ``met`` or ``missed``, counting from the doorbell's
       response to the last write response. The test fails above 22,000
       cycles. When the job writes line words, the same job with every word
       left to its default runs after it and ``MEASURE
       target36_defaults_cycles`` is printed beside the figure, not judged.
   * - ``enable_fraction``
     - ``target36``
     - The job of ``target36``, whose cycle count is not judged here. The
       enable of every ``ht_clkgate`` is sampled each cycle and weighted by its
       ``FLOPS`` value. The flops of the design that sit behind no gate,
       by the total given under Clock enables of *Houting-SCL search unit*,
       count as enabled in every cycle. The mean fraction from the doorbell
       to the last write response must be under 25%. Prints
       ``MEASURE enable_fraction``.
   * - ``abort_depth``
     - ``abort_depth``
     - A noise-only job of 48 candidates at every level, all with A = 39
       (sigma 1.0, LLR scale 8), with the default line words. The job runs
       whole, then as one job per level and payload size, each run alone, so
       that ``STAT_DEPTH`` over ``STAT_ABORTS`` and K gives the mean depth at
       abort of each level. The jobs of the levels must add up to the whole
       job. The mean must be under 40% of the information bits at every level
       and over all, and no record may be found or duplicate. Prints
       ``MEASURE abort_depth level L`` for each level and ``MEASURE
       abort_depth`` for the whole, with the target and ``met`` or
       ``missed``.
   * - ``abort_depth36``
     - ``target36``
     - The noise candidates of the 36-candidate job (the 34 that carry no
       transmitted DCI, with the line words of ``target36``), measured and
       judged as ``abort_depth``, one job per level and payload size, except
       that level 1 is printed and not judged. Levels 2 to 16 and the mean
       over all levels must be under 40%.
   * - ``abort_depth36_level1``
     - ``target36``
     - The level-1 noise candidates of the 36-candidate job alone, as one job
       and then one job per payload size. The mean depth at abort of level 1
       must be under 40% of the information bits. The other checks of
       ``abort_depth`` run too, and ``abort_depth36`` makes them on the same
       candidates.
   * - ``node_mix``
     - ``node_mix``
     - One window of noisy DCIs, other payload sizes on their CCEs and noise,
       at -5 dB with the line words that software writes there (the low-SNR
       words of levels 1 to 8). The model must decode every node
       class and end passes on the CRC and on the line at each list size the
       build decodes, and none at list size 2 without the adaptive list. With
       the adaptive list, the model records must hold a rerun followed by
       another decoded candidate, and a rerun between two candidates that end
       at list size 2. Candidates of one window are decoded in job order. The
       overlap of a rerun with the recovery of the next candidate cannot be
       seen at the ports, so the test only makes it happen.
   * - ``node_ties``
     - ``node_ties``
     - Sigma 0: zero LLRs on candidates without a DCI and noiseless DCIs of
       equal LLR magnitude. The model must see rate-1 and SPC nodes with every
       child at one metric and with positions of equal magnitude, at each
       list size the build decodes.
   * - ``line_words``
     - ``line_words``
     - Two jobs at -8.5 dB, below the threshold of every level, that write
       the low-SNR words of all ten line words, the second with the open word
       0xFFFF0000 written over its list-2 words, so that its list-2 passes
       that are not found and not ended on the line are rerun under the
       list-8 words. Every word that the build uses must change a record of
       the model when it is left unwritten, and no list-2 word may change one
       without the adaptive list.
   * - ``line_end``
     - ``line_end``
     - Noise only at 6 dB with the default line words: every level at A 39
       and 57, and codes that hold two-leaf repetition nodes (level 1 at A 32
       to 36 and 47 to 49, levels 4, 8 and 16 at A 58 to 63). From the model, the first candidate whose only pass the line
       ends at the end of a rate-0 node, and the first whose only pass it ends
       at a repetition node of two leaves. The model's node events of a pass
       are matched against the tree walk of the code (nodes taken whole by
       the rules of *Houting-SCL decoder*), which gives the step at which the
       pass ended and the information bits decided up to it. No code of the
       block decodes a leaf alone, because no leaf pair holds an information
       leaf ahead of a frozen one, which the test checks over every A and
       level, so the two-leaf repetition node is the smallest step. Each
       candidate runs as a job of its own. Its record must be not found with
       the abort flag set, and ``STAT_PASSES``, ``STAT_ABORTS`` and
       ``STAT_DEPTH`` must read 1, 1 and the information bits up to that
       step. The noise seed moves on from the case's when no candidate
       qualifies, up to eight seeds.
   * - ``line_low_snr``
     - ``line_low_snr``
     - DCIs of A 40 and 60 on each level, one job per level at its 1% BLER
       point of ``make bler`` (3, -1, -4.25, -6 and -10.25 dB, the lowest
       Es/N0 at which the low-SNR words were measured) and one at its
       threshold (the lowest Es/N0 of the defaults), with the words that
       software writes there and the LLR scale of ``make bler``. The noise
       seed of each job is the first from the case's, up to 32, whose DCIs
       the model finds at list size 8 with every line word open. With the
       table's words, no pass of these DCIs may end on the line in the model,
       and every DCI must be found with its RNTI index and payload.
   * - ``rerun_found``
     - ``rerun_found``
     - Four DCIs on each of levels 2, 4 and 8 at the 1% BLER point of the
       level, with the low-SNR words. The noise seed of each job is the first
       from the case's, up to 64, at which the adaptive model loses some DCI
       at list size 2 (not found at its end or on a CRC abort), passes the
       rerun test and finds it at list size 8. That record must be found,
       with the rerun flag on the default build and without it on the build
       without adaptive list.
   * - ``line_reset_words``
     - ``line_reset_words``
     - ``LINE_DEFAULTS`` of the package must equal the defaults of the table.
       The low-SNR words of the case's job (-3 dB, levels 1, 2 and 4) are
       staged in the tail slot, then the block is reset. Four jobs follow on
       the same candidates, queued back to back: the first writes no line
       word and must decode with the defaults, the second writes the table's
       words and the third none again, so the written flags of each new tail
       slot start clear. The fourth writes only parts of three line words:
       the slope byte of the list-2 level-1 word and the offset half of the
       list-8 level-2 word from the table, and the list-2 level-4 word with
       every strobe clear, so each keeps the rest of its default. Records and
       statistics must match the model given the written flag and the merged
       value of every word. The defaults must give other records or
       statistics in the model than the table's words and than the parts.
   * - ``line8_unused``
     - ``node_mix``
     - Every list-8 line word is written with bits 15:8 at 0xFF, taking the
       case's word or the default for the rest. The model must give the same
       records and statistics with those bits clear, and on the default build
       its records must hold a rerun. Records and statistics must match the
       model.
   * - ``line_last``
     - ``line_last``
     - Level-1 DCIs of A 20 (N 128, puncturing), whose tree walk ends on an
       SPC node of 16 leaves, at 0 dB. A pass must cross its flat line
       (``S`` = 0) at the check of that node. The offset ``O`` is the
       smallest at which the model's pass reaches that check, found by
       bisection, and the candidate qualifies when the model ends the pass
       there with a line abort and finds its DCI with the line out of the
       way. The noise seed is the first from the case's,
       up to 64, with such a candidate, and the test fails when there is
       none. On the default build the list-2 word has the rerun offset
       16,320, above ``O``, and the pass must pass the rerun test, so a
       design that took the crossing for a pass that ended not found would
       rerun it. Its record must be not found with the abort flag and no
       rerun flag, with ``STAT_PASSES``, ``STAT_RERUNS``, ``STAT_ABORTS`` and
       ``STAT_DEPTH`` at 1, 0, 1 and K. A second job opens the list-2 word
       (0xFFFF0000), so that a list-2 pass that is not found is rerun, and
       takes a candidate whose list-8 rerun crosses at its last check. Its
       record must be not found with the abort and rerun flags, with 2
       passes, 1 rerun, and 1 abort and depth K plus the abort and depth of
       the list-2 pass when that pass ended on a CRC abort. The build without
       adaptive list runs only the second job, where the single list-8 pass
       must give 1, 0, 1 and K. Each candidate runs as a job of its own, and
       the model's record and statistics must equal these values too. A
       shortened code such as A 60 is not used, because its walk ends on a
       rate-0 node over the shortened positions, whose LLRs carry the +127
       of shortening, and no model pass that reached that node raised the
       smallest metric there.
   * - ``line_least``
     - ``line_least``
     - Level-2 DCIs of A 72 (N 256, shortening) at 3 dB (sigma 0.5, LLR
       scale 20). Their walk ends on the rate-0 node of leaves 224 to 255,
       which adds a penalty per lane without a fork, so the smallest metric
       M of the list can leave lane 0 at the last check. At this Es/N0 and
       LLR scale the +127 of the shortened positions kept every LLR of that
       node positive for lane 0 in the model runs that chose the case
       (``line_least_noise`` finds such passes on AWGN alone at a lower Es/N0
       with full-scale LLRs), so the test turns up to seven channel LLRs of
       the candidate to full scale against their sign. They are drawn from
       the noise seed among the positions that g alone combines into one LLR
       of the last node. A candidate qualifies when the model, with the line
       out of the way, reaches the last check with lane 0's metric above M.
       The flat offset is then the smallest with ``256 M <= R``, which
       leaves lane 0's metric above the line, so a line judged on lane 0
       would end the pass with a line abort. The noise seed is the first
       from the case's, up to 256, with such a candidate, and the test fails
       when there is none. The first job takes a list-2 pass that finds its
       DCI. Its record must be found with its RNTI index and payload and
       without the abort flag, and ``STAT_PASSES``, ``STAT_RERUNS``,
       ``STAT_ABORTS`` and ``STAT_DEPTH`` must read 1, 0, 0 and 0. The
       second job opens the list-2 word and takes a list-8 rerun, whose
       record must have the rerun flag and no abort flag, with 2 passes, 1
       rerun, and the abort and depth of the list-2 pass when it ended on a
       CRC abort. The build without adaptive list runs only the second job,
       where the single list-8 pass must give 1, 0, 0 and 0. Each candidate
       runs as a job of its own, and the model's record and statistics must
       equal these values too.
   * - ``line_least_noise``
     - ``line_least_noise``
     - The checks of ``line_least`` on level-2 DCIs of A 80 (N 256,
       shortening) at 0.9 dB (sigma 0.9) with LLR scale 60, so that most LLRs
       sit at full scale, and with no LLR changed by the test. In the passes
       chosen, lane 0 pays more than the lane of the smallest metric in the
       last node, the rate-0 node of leaves 224 to 255, although that node
       holds the +127 of the shortened positions. The noise seed of each job
       is the case's, the first from 5000 at which the model gives such a
       pass (2 of 40,787 list-2 passes and 12 of 61,222 list-8 passes that
       reached their end over 2,000 seeds), and moves on from it up to 256
       seeds.
   * - ``margin_rerun``
     - ``margin_rerun``
     - Level-1 DCIs of A 20 (N 128, puncturing) at 3 dB (sigma 0.5, LLR
       scale 6), sent to RNTIs that differ from the monitored one in bit 13
       or 14. A list-2 pass keeps the path that flips such a late bit, and
       the detection margin rejects it. The list-2 word is open and the
       list-8 word flat. A candidate qualifies when the model of the adaptive
       list ends its list-2 pass not found at the end, reruns it and finds
       nothing at list size 8, and the smallest list-8 offset at which the
       rerun reaches its last check, found by bisection, is above 0. The
       noise seed is the first from the case's, up to 64, with such a
       candidate. The candidate runs twice as a job of its own, at that
       offset and one below it, where the rerun ends on the line before its
       last check. The record must be not found with the rerun flag, and
       with the abort flag only when the rerun ended on the line.
       ``STAT_PASSES`` and ``STAT_RERUNS`` must read 2 and 1, and
       ``STAT_ABORTS`` and ``STAT_DEPTH`` must count the rerun alone. The
       build without adaptive list runs the same list-8 passes and must read
       1 pass and no rerun. The model's records and statistics must equal
       these values too.
   * - ``rerun_last``
     - ``rerun_last``
     - DCIs of A 20 sent to an RNTI that differs from the monitored one in
       bit 13 or 14, whose walk ends on an SPC node of 16 leaves: level 1
       (N 128, puncturing) at 1.9 dB (sigma 0.8, LLR scale 8) with flat words
       of both list sizes, and level 16 (N 512, repetition) at -10.9 dB
       (sigma 3.5) with the open list-2 word and a flat list-8 word. In each
       job a candidate qualifies when the model of the adaptive list ends its
       list-2 pass not found at the end, because the detection margin rejects
       its match, reruns it, finds nothing at list size 8, and raises the
       smallest metric M of the rerun in its last node. A flat list-2 word
       takes the smallest offset at which the pass stays within its line at
       every check and the smallest rerun field that passes the rerun test.
       The list-8 offset is the largest with ``256 M > R`` at the last check,
       and the model must end the rerun there with a line abort. The noise
       seed of each job is the case's, the first from a round number at
       which the model gives such a rerun (one of 315 reruns that reached
       their end over 5,000 seeds at level 1, two of three over 300 seeds at
       level 16), and moves on from it up to eight seeds. The candidate runs
       as a job of its own at that offset, whose record must be not found
       with the rerun and abort flags and metric M, with ``STAT_PASSES``,
       ``STAT_RERUNS``, ``STAT_ABORTS`` and ``STAT_DEPTH`` at 2, 1, 1 and K.
       It runs again with the list-8 offset one higher, where the rerun
       reaches its end within the line (rerun flag, no abort flag, 2, 1, 0
       and 0), and under the flat list-2 word with the rerun field one
       lower, where the list-2 pass is final (no flags, 1, 0, 0 and 0). The
       build without adaptive list runs the first two of each job as single
       list-8 passes, with 1 pass and no rerun. The model's records and
       statistics must equal these values too.

CCE fetch and cache tests
-------------------------

These tests run on both builds and state their expectation for each. A CCE
counts as fetched once for every read of the beats that lie wholly inside it
(every CCE has at least four such beats, and all of them must be read equally
often). A beat shared by two CCEs must be read at least as often as either of
them and at most as often as both together, and no beat outside the CORESET of
a job may be read.

.. list-table::
   :header-rows: 1

   * - Test
     - Vectors
     - Covers
   * - ``cce_fetch_count``
     - ``target36``
     - With ``CACHE_EN`` = 1 every CCE of a decoded candidate is fetched exactly
       once per job (42 for ``target36``) and no other CCE is fetched. With
       ``CACHE_EN`` = 0 every decoded candidate fetches its own CCEs, so a CCE
       is fetched once per candidate on it and the job total is the sum of
       their levels (124). Candidates must be aligned to their level, or the
       test fails. Memory as for the job bound.
   * - ``cache_review``
     - ``cache_review``
     - Two or three payload sizes on the same level-16 CCEs followed by
       candidates of the next window at levels 1, 4, 8 and 16, noiseless,
       with the DCI on the first, the middle or the last size, and once with
       the next window first in job order. The memory returns first data 4
       cycles after the address and never holds a ready low, so the refill of
       the next window follows the hits on the current one closely. Records
       must match the reference model and every DCI must be found.
   * - ``cached_bus_error``
     - ``cached_bus_error``
     - ``DECERR`` (``SLVERR`` for an even seed) on the second beat that lies
       wholly inside CCE 8 of job 0, which candidates of levels 1, 2, 4, 8 and
       16 use, one of them carrying a DCI. Exactly those five candidates get
       bus-error records, the others (CCE 9, which shares a beat with CCE 8,
       and CCE 24, 16 CCEs above it, included) are decoded as the reference
       model says, and ``ERROR`` is read set. Job 1 repeats the candidates at
       another base with no error and must have no bus-error record. With the
       cache the error is kept for the CCE, so the errored beat is read exactly
       once. Without it every candidate on CCE 8 reads the beat and gets the
       error from its own fetch, so the beat is read five times and both
       builds expect the same records.
   * - ``cache_error_first``
     - ``cached_bus_error``
     - Every job after the first moves to another base and keeps only its
       candidates in the last window of the job before, behind a first
       candidate that is a config error (level 3 at CCE 0). A cache that was
       not cleared because the first pick of the job was not decoded would
       serve the LLRs of the job before. Records must match the reference
       model. Memory as for the job bound.

System tests
------------

These tests run several jobs or disturb one, on both builds, with the
records of every job checked against the reference model as in the decode
tests. Jobs taken from several vector files (``+VEC`` and ``+VEC2`` to
``+VEC6``) are placed in memory as for one file. The block has one clock and
one reset, so ``reset_mid_job`` covers the reset of every clock domain.

.. list-table::
   :header-rows: 1

   * - Test
     - Vectors
     - Covers
   * - ``ring_full_jobs``
     - ``48cand``, ``mix48``, ``target36``, ``jobs2``
     - Six jobs (189 records) staged back to back on a 50-record ring that
       software reads three records every 700 cycles, so the queue fills,
       jobs wait for room and the indices wrap at positions that are not
       multiples of a job. At least three jobs must have waited for room.
   * - ``queue_depths``
     - ``jobs2``, ``smoke``, ``levels``, ``rnti_equal``, ``ratematch``,
       ``equal_ke``
     - Nine jobs with other bases, RNTI counts, candidate counts and line
       words (the low-SNR list-8 words of the table on every third job, its
       list-2 words on the next),
       each staged and queued while earlier jobs run. ``STATUS`` is read
       before and after every doorbell, and a doorbell counts at the depth
       read before it only when the count read after it is one higher. A
       doorbell must be seen with 0, 1, 2 and 3 jobs held.
   * - ``ring_moves``
     - ``jobs2``, ``ratematch``, ``smoke``, ``equal_ke``
     - The ring registers are written between jobs, after the next job is
       staged and with records left unread: ``RING_BASE_LO`` alone (a ring
       that starts three records short of a 4 KB boundary), ``RING_BASE_HI``
       alone, ``RING_SIZE`` alone, then all three. All three indices read zero
       after each write, and the records of the next job land from slot 0 of
       the new ring.
   * - ``both_errors``
     - ``levels``, then ``smoke``
     - A read error on one beat inside a CCE of the middle candidate and
       write errors on three records (the bus-error record of that
       candidate, the record of a decoded one and the last record) in the
       same job. The bus-error
       records, the lost records, ``RING_WR`` and ``ERROR`` are as in the
       error table, and the next job has neither error.
   * - ``reset_mid_job``
     - ``mix48``, ``target36``, ``48cand``
     - Three resets, each during a job with the next job staged in the tail
       slot: with read bursts in flight, after four records have been
       written, and with record write responses held. Every reset releases
       with a ``JOB_SIZE`` staging write and a ``STATUS`` read already
       presented. The read must return 0 and the ring, interrupt and
       statistics registers must read their reset values. A doorbell with
       only ``JOB_SIZE`` written since the reset must be refused, and once
       the other words are written again the job must run with the
       ``JOB_SIZE`` of the first cycle. Every job is placed at the same base with other LLRs, so
       tables or CCEs kept through a reset give wrong records. The last job
       runs to the end.
   * - ``reset_one_cycle``
     - ``ratematch``, then ``smoke``
     - Six resets of exactly one rising edge, each while the five-candidate
       job is fetched and decoded and a valid/ready pair inside
       ``ht_search`` is held (valid high and ready low at the reset edge).
       The pairs are, in order, the candidate stream of ``u_order``, the
       record stream of ``u_ret``, and the load, recovery, table build and
       pass streams of ``u_seq``. Round ``n`` (0 to 5) waits for pair ``n``
       and, 400 cycles on, takes the first held pair in that order. The
       first round starts looking 300 cycles after the doorbell and the
       others at the doorbell, and a round fails when no pair is held before
       the job ends. With this memory the record and pass streams are never
       held, nor the load stream in the build without cache and adaptive
       list, so those rounds fall back to the candidate stream. The
       assertions of the design must hold through every release, which is
       made as in ``reset_mid_job``. Both addresses must be taken in the
       first cycle, the ring, interrupt and statistics registers must read
       their reset values, a doorbell with only ``JOB_SIZE`` written since
       the reset must be refused and no burst may start before the next job
       is queued. The second job then runs at the same base with other LLRs.
   * - ``reset_one_cycle_streams``
     - ``ratematch``, then ``smoke``
     - A reset of exactly one rising edge on every pair of ``reset_one_cycle``
       that can be held, one round each, in the order of that list. The
       candidate, load and table-build streams are held by the
       five-candidate job on the memory of the job bound, the recovery stream
       by read data stalled from the doorbell on, and the record stream by a
       second copy of the job queued behind the first with the write address
       and data channels stalled. In the build without cache and adaptive
       list the fetch port takes every load outside reset, because it takes
       eight requests and the sequencer keeps at most two loads open, but
       reset clears its ready. The load round of that build therefore asserts
       reset in a cycle in which a load is offered, so the load is held at the
       reset edge. A round fails when its pair is not held (or, for that load
       round, not offered) within 20,000 cycles of the doorbell or before the
       job ends, or when it is not held at the reset edge, and the log names
       the pair held at every reset. The release and the checks after it are
       those of ``reset_one_cycle``, and after every reset ``smoke`` runs at
       the same base with other LLRs and is checked record for record. The
       pass stream gets no round in either build, because ``ht_search_seq``
       offers a pass only to an idle core, which is ready until it takes it
       (proved by ``pass.adaptive`` and ``pass.base``). The test fails if the
       pass stream, or the load stream of the build without cache, is held in
       any cycle outside reset.
   * - ``bound48``
     - ``bound48``
     - 48 noiseless DCIs sent to an RNTI that differs from a monitored one
       in its last bit, so every pass runs to the last CRC bit and the
       adaptive build reruns every candidate. The memory sits at the limits
       of the job bound: first read data 63 cycles after the address, a
       write response 63 cycles after the address and the last beat, every
       ready and memory valid low half the time and never two cycles in a
       row. The job must end within the job bound of its candidates, which
       must not exceed that of 48 candidates at level 16. Prints
       ``MEASURE bound48_cycles`` and the latencies seen at the ports (a
       burst counted from the later of its request and the end of the burst
       ahead), which must reach 63 and stay at or below 64.
   * - ``bound_small``
     - ``bound48``
     - The last level-16 candidates of ``bound48`` as four jobs of one, one,
       two and three candidates, queued back to back with the memory as in
       ``bound48``, so the constant term of the job bound is tested where it
       counts most. Every job must end within the job bound of its
       candidates, counted from the later of its doorbell, its ring room and the end of the job before
       it, and ``MEASURE bound_small`` prints each figure.
   * - ``mix48``
     - ``mix48``
     - 48 candidates over four windows at every level, with puncturing and
       shortening at levels 1 and 2 and at their edges, puncturing at level
       4 and repetition at levels 8 and 16, and eight DCIs for all four RNTIs
       with noise. At least one record must be found.
   * - ``rnti_equal``
     - ``rnti_equal``
     - All four RNTIs equal, pairs of equal RNTIs and two equal RNTIs, with
       noiseless DCIs and a duplicate on overlapping candidates. Every DCI
       must be found with the lowest index that holds its RNTI.
   * - ``dup48``
     - ``dup48``
     - Three 48-candidate jobs of noiseless DCIs: one level-16 candidate
       repeated 48 times (one found record, 47 duplicates of candidate 0),
       one payload on 48 level-1 candidates of distinct CCEs (48 found, since
       none overlap), and level-16 and level-8 candidates on one DCI in turn
       with a candidate on its second half every sixth place (one found, 39
       duplicates of candidate 0).
   * - ``addr_carry``
     - ``target36``, ``levels``
     - The coreset of the first job crosses the 4 GB line inside CCE 19 and
       that of the second the 512 GB line inside CCE 12, and the 40-record
       ring starts six records below the 8 GB line, so the fetch and record
       addresses carry out of the low address word and into bit 39.
   * - ``ring_one``
     - ``smoke``, ``ratematch``
     - Every candidate as a job of its own on a one-record ring read one
       record every 40 cycles, so every job waits for the record before it
       and the indices count modulo 2.
   * - ``invalid_mix``
     - ``mix48``
     - Every fifth candidate without a DCI is replaced by an invalid one,
       taking each kind of the record rules in turn (so some sort into the
       last window), and ``DECERR`` is returned on a beat inside CCE 40. The
       config-error, bus-error and decoded records must retire in job order
       as the model gives them, and ``ERROR`` is set.
   * - ``unaligned``
     - ``unaligned``
     - Candidates whose first CCE is not a multiple of their level, which
       the record rules accept, many of them spanning two windows or ending
       at CCE 255, beside aligned ones on the same CCEs. A noiseless job with
       five DCIs, four of them off alignment, every one of which must be
       found (a level-16 candidate that combines a level-8 DCI with zero
       LLRs is its duplicate), and a job with noise.
   * - ``channel_stalls``
     - ``jobs2``, ``mix48``, ``48cand``, ``dup48``
     - Eight jobs while the memory channels AR, R, AW, W and B, in turn,
       hold their ready or valid low for 500 to 6,000 cycles at random
       intervals (30 % low at random otherwise), so fetches, records and write
       responses back up through the decoder, the reorder store and the queue.
       Every channel must have been held at least once. The memory is outside
       the conditions of the job bound, which is not checked.
   * - ``soak_11`` to ``soak_13``
     - ``soak_S`` from ``gen_vectors.py --random S --jobs 6``
     - Six random jobs a test (163 to 216 candidates), each drawn on its own
       seed, with random memory, host and reader timing as for the random
       tests.
   * - ``make xcheck`` (default build only)
     - ``smoke`` (``XCHECK_TEST``)
     - The ports of ``ht_top`` in every cycle of the test are recorded from
       the RTL and replayed in Icarus on a generic Yosys netlist of the block
       in which no flop, latch or memory word is set. From the first edge in
       reset every valid, ready, ``o_irq`` and clock-gate enable must be known.
       The valids, readies and ``o_irq`` must be low while reset is held and
       equal to the RTL after it, and every other output must be known and
       equal to the RTL while its valid is high. The netlist keeps the X of a
       read outside a constant table, which Verilator, having two states,
       turns into a value.

Port rule tests
---------------

These tests check rules of *Houting-SCL interface* that the other tests leave
open, on both builds. Records are checked as in the decode tests.

.. list-table::
   :header-rows: 1

   * - Test
     - Vectors
     - Covers
   * - ``ready_after_valid``
     - ``smoke``, ``jobs2``
     - The memory raises ``ARREADY``, ``AWREADY`` and ``WREADY`` only in the
       cycle after their valid, ``AWREADY`` also waits for ``WVALID`` or
       data taken ahead of the address, and ``WREADY`` for ``AWVALID`` or an
       open burst. The host raises ``BREADY`` and ``RREADY`` only after the
       response is valid. A port that waits for a ready before its valid
       hangs, and the watchdog (600,000 cycles) ends the test. Every channel
       must have carried a transfer and no model ready may rise alone. An
       unmapped access and a write to a read-only register are made under
       the same host.
   * - ``response_ids``
     - ``smoke``, ``ratematch``
     - Every read beat and write response carries a random ID, which the
       master must ignore. At least one non-zero ID must be seen.
   * - ``target36_found``
     - ``target36``
     - The job and memory of ``target36``, with its two DCIs checked against
       their payloads although they were sent with noise. Both must be found
       with their RNTI index and payload, and the job must end within 22,000
       cycles.
   * - ``axil_low_bits``
     - none
     - Address bits 1:0 set to 1, 2 and 3 on reads and writes of ``ID``,
       ``IRQ_ENABLE``, an unmapped offset, ``RING_WR`` and job word 15, which
       must answer as at the aligned offset. The ring registers, every
       staging word and the doorbell are written with bits 1:0 set, and the
       job must run with its records as staged.
   * - ``doorbell_no_strobe``
     - none
     - A doorbell with every strobe clear is answered OKAY and queues nothing
       (``STATUS``, ``RING_RSV`` and the ring stay unchanged for 300 cycles),
       both with the queue empty and beside a running job. A doorbell with one
       strobe set then queues the job staged before it.
   * - ``reset_first_access``
     - none
     - Eight resets: idle, with read bursts in flight, with record write
       responses held and with an AXI4-Lite write and read response waiting,
       each released once with a write and once with a read presented in the
       first cycle. That address must be taken in the first cycle, the access
       must be answered OKAY and ``STATUS``, ``RING_SIZE`` and ``IRQ_STATUS``
       must read their reset values. A job runs after the last reset.
   * - ``ring_rd_strobes``
     - none
     - Six jobs of 48 config-error candidates fill a ring of 300 records
       (``RING_WR`` 288). ``RING_RD`` is written through byte 0 alone
       (0x20 taken) and byte 1 alone (0x120 taken), then with a byte 1 that
       merges to a value past ``RING_WR`` (refused) and with no strobe (no
       change). A job then runs in the freed room.
   * - ``ring_rd_race``
     - none
     - 26 jobs of one config-error candidate on a 16-record ring, each with
       its write response held. A ``RING_RD`` write that releases the record
       is presented while the response is let go 6 cycles before to 6 cycles
       after it. A write taken OKAY must have its response after the record's,
       and a write refused with SLVERR must have had its address and data
       taken no later than one cycle after the record's response. Both
       answers must occur.
   * - ``same_register``
     - none
     - A write and a read of ``IRQ_ENABLE`` and of ``RING_BASE_LO`` presented
       together or up to two cycles apart, 18 times each. The read must return
       the value before or after the write, and the register must then hold
       the written value.
   * - ``status_timing``
     - none
     - A job queued while the ring is full, then given room by a ``RING_RD``
       write. A ``STATUS`` read whose address is taken 8 or more cycles after
       the doorbell's write response must read 0x11 (one job queued, waiting
       for room), and one 8 or more cycles after the ``RING_RD`` write must
       have bit 4 clear.
   * - ``llr_min``
     - ``llr_min``
     - At LLR scale 16, DCIs with repetition, puncturing and shortening at
       Es/N0 3.1 dB, where about one coded bit of a DCI in twelve reads -32,
       and a noise-only job at sigma 1.0. Each job runs beside a copy at
       another base in which every -32 is replaced by -31, and the two must
       give equal records. At least 100 LLRs must be -32, at least two
       records found, and the model must give another record for some
       candidate when those LLRs read -30, so the LLRs at -32 decide records.
   * - ``shared_beat_error``
     - ``target36``
     - ``SLVERR`` or ``DECERR`` (by seed) on the beat that holds the end of
       one CCE and the start of the next, chosen so that candidates lie on
       each CCE alone. Every candidate on either CCE gets a bus-error record,
       the others are decoded as the model says and ``ERROR`` is read set.
   * - ``reset_registers``
     - none
     - One reset with both interrupt bits set and enabled (``o_irq`` high),
       the statistics of a decoded job loaded, the ring above 4 GB with
       ``RING_WR`` 3, ``RING_RD`` 2 and ``RING_RSV`` 3, a job waiting for ring
       room and four words of the tail slot staged. ``o_irq`` must be low in
       every reset cycle. A doorbell presented in the first cycle must have
       its address taken there and be refused, no record may follow, and
       every register must read its reset value. Candidate words alone then
       give a refused doorbell, because the words staged before the reset no
       longer count, and the job runs once the other words are written.
   * - ``map_scan``
     - none
     - All 1,024 word offsets with a job staged and the ring set. Each of the
       946 unmapped offsets must answer a read and a write of all ones with
       ``DECERR``, and every staging word must read zero. Every register then
       keeps its value, and the doorbell queues the job staged before the
       scan with its own records and nothing more.
   * - ``reserved_bits``
     - ``smoke``
     - ``RING_SIZE`` 0xFFFF0010 taken as 16, ``RING_BASE_LO`` bits 3:0 and
       ``RING_BASE_HI`` bits 31:8 ignored, ``RING_RD`` 0xABCD0006 and
       0x80000008 taken as 6 and 8. Sizes 0, 32769 and 0xFFFF0000 are refused
       with the indices at 8 and leave the ring as it was. The job of the
       vector file is then staged with every reserved bit of ``JOB_LLR_HI``,
       ``JOB_SIZE`` and the candidate words set, and its records must be
       those of the model for the plain words.
   * - ``write_error_only``
     - ``smoke``
     - The job of the vector file, which has no config or bus error, with
       ``SLVERR`` on record 1 and ``DECERR`` on its last record. ``IRQ_STATUS``
       must read 3 and ``RING_WR`` must count every record. The same job then
       runs again without an error and must set ``DONE`` alone. The
       statistics of each job are checked.
   * - ``axil_pipelined``
     - none
     - Two writes presented back to back with ``BREADY`` held low for 16
       cycles, so the second waits behind the first response or is taken
       beside it: a doorbell ahead of a ``RING_SIZE`` write (the job is
       queued, so the size is refused), a ``RING_SIZE`` write ahead of a
       doorbell (taken, and the doorbell is refused by the new size), the
       ``JOB_SIZE`` that completes a job ahead of its doorbell (both taken),
       and a doorbell ahead of a ``JOB_SIZE`` write, which must belong to the
       next job. Both responses must come back in order.
   * - ``staging_race``
     - none
     - 36 trials with four jobs of one config-error candidate holding every
       slot through their held write responses. A ``JOB_SIZE`` staging write
       is presented with ``WVALID`` 0, 1 or 2 cycles after ``AWVALID``, and
       the responses are let go so that its later handshake comes from 7
       cycles before the ``B`` handshake of the oldest job's record to 4
       cycles after it, one trial at each offset and data lag. The write must
       be answered ``OKAY`` when its later handshake comes no earlier than the
       cycle before that ``B`` handshake and ``SLVERR`` otherwise. Every offset
       from 4 before to 2 after must be reached at every data lag. After a
       taken write the doorbell after the other words must be taken. After a
       refused write it must be refused, because the word was not marked
       written, until ``JOB_SIZE`` is written again.
   * - ``stats_load``
     - none
     - A decoded noise job loads the statistics of the model. A job of
       config errors then runs with its write responses held, and the
       statistics must keep the values of the decoded job until it is done
       and read zero after it. The same follows for a job whose every CCE
       returns ``SLVERR``, so no candidate is decoded.

Register header
---------------

``dv/vectors/test_regs_header.py`` runs with the other pytest checks. It
reads the register map, the job staging table, the record tables and the
status codes of *Houting-SCL interface*, compiles a program that includes
``sw/ht_regs.h`` with the host C compiler and checks every macro against
them: register offsets, the ``ID`` value, the staging window and word
indices, the bits of ``STATUS`` and of the interrupt registers, the largest
ring size, counts and line default, the fields written by the packing macros
(each argument alone at all ones and at one) and the bits read by the record
macros (each of the 32 bits alone). The header carries no reset value other
than the ``ID`` value, so no other reset value is compared. A macro of the
header that no check covers fails the test.

Cover points
------------

The protocol checker holds the cover points of the ports and records, and
``ht_tb_cover.sv``, bound to ``ht_top`` beside it, holds those of the decoding
passes. All are ``cover property`` statements. The last column names tests
that reach each one.

.. list-table::
   :header-rows: 1

   * - Point
     - Event
     - Reached by
   * - ``c_reads_max``
     - four read bursts in flight
     - most decode tests
   * - ``c_read_16_beats``
     - a 16-beat read burst
     - most decode tests
   * - ``c_read_page_end``
     - a read burst ending on a 4 KB boundary
     - ``levels``, ``jobs2``, ``ring_two48``, random tests
   * - ``c_read_error``
     - an error response on a read beat
     - ``bus_error``, ``cached_bus_error``, ``both_errors``
   * - ``c_write_error``
     - an error response on a record burst
     - ``write_error``, ``both_errors``
   * - ``c_read_stall``
     - the block holds ``RREADY`` low with read data waiting
     - decode tests
   * - ``c_ar_wait``, ``c_w_wait``
     - a master valid waiting for its ready
     - decode tests, ``irq``, ``doorbell_checks``
   * - ``c_write_burst``
     - a record burst of several beats
     - ``queue_config``
   * - ``c_write_page_end``
     - a record burst ending on a 4 KB boundary
     - ``queue_config``, ``ring_moves``, ``addr_carry``
   * - ``c_write_data_first``
     - write data ahead of its address
     - bus tests, ``jobs2``
   * - ``c_rec_not_found``, ``c_rec_found``, ``c_rec_duplicate``
     - a record of each decoding status written
     - random tests, ``overlap``, ``ring_two48``, ``dup48``, ``rnti_equal``
   * - ``c_rec_bus_error``, ``c_rec_config_error``
     - a bus-error and a config-error record written
     - ``bus_error``, ``cached_bus_error``, bus tests
   * - ``c_rec_rerun``
     - a record with the rerun flag
     - ``node_mix``, ``node_ties``, ``line_words``, ``rerun_found``,
       ``bound48`` on the default build, where the model expects reruns
   * - ``c_rec_abort``
     - a record with the abort flag
     - random tests, ``ring_two48``, ``target36``
   * - ``c_rec_rnti3``, ``c_rec_cand47``
     - a DCI found for RNTI index 3, the record of candidate 47
     - random tests, ``ring_wrap``, ``mix48``, ``bound48``
   * - ``c_axil_same_cycle``, ``c_axil_data_first``
     - AXI4-Lite address and data together, data first
     - every test
   * - ``c_axil_slverr``, ``c_axil_decerr_write``, ``c_axil_decerr_read``
     - each error response of the register port
     - ``reg_reset``, ``doorbell_checks``
   * - ``c_axil_b_stall``, ``c_axil_r_stall``
     - a register response waiting for the host
     - random tests, every test
   * - ``c_axil_b_ahead``, ``c_axil_r_ahead``
     - ``BREADY`` high at the address or data handshake of a write,
       ``RREADY`` high at the address handshake of a read
     - every test
   * - ``c_irq``
     - ``o_irq`` high
     - ``irq``, decode tests
   * - ``c_reset_reads``, ``c_reset_writes``
     - reset with read bursts, with record writes in flight
     - ``reset_traffic``, ``reset_mid_job``
   * - ``c_first_cycle_access``
     - an AXI4-Lite address taken in the first cycle after reset
     - ``reset_traffic``, ``reset_mid_job``
   * - ``c_pass_list2``, ``c_pass_list8``
     - a pass handshake of ``ht_search`` (``o_pass_*``) at list size 2, at
       list size 8
     - decode tests on the default build (list size 2 and reruns), both
       builds (list size 8)
   * - ``c_node_rate0``, ``c_node_rate1``, ``c_node_rep``, ``c_node_spc``
     - a node of each class decoded whole
     - decode tests, ``node_mix``, ``node_ties``

A node decoded whole is not seen at the ports or in the records. It is taken
from the class read port of ``ht_frozen`` (``i_node_idx``, ``o_node_class`` one
cycle later): an internal node of the pass (index 1 to ``N`` - 1) whose class
is read and whose size is within the limit of its class. Because the tree
sequencer stops at the first node on the way down that qualifies, such a read
is the node that is decoded whole.

Every decode test also prints the decoding events of the model over its
jobs, by list size: frozen and information leaves decoded alone, rate-0,
rate-1, repetition and SPC nodes, rate-1 and SPC forks with every child at one
metric, nodes with positions of equal magnitude, CRC aborts, line aborts,
passes rejected by ``DETECT_MARGIN`` and found passes.

The tests also print what they reached: the number of found and duplicate
records, the DCIs checked against their payload, the read bursts and the most
in flight, the jobs held to the bound, and in ``irq_race`` the trials whose
clear fell in the cycle of the done event.

Coverage run
------------

``make coverage`` builds the default build (``CACHE_EN`` = 1,
``ADAPTIVE_EN`` = 1) with ``--coverage-line --coverage-user``, runs every test
of ``dv/tests/testlist.txt`` on it through ``dv/run_tests.py``, merges the
data of the tests with ``verilator_coverage`` and writes an annotated copy of
the sources to ``build/cov/annotated``. ``dv/cov/cov_report.py`` then reads the
merged file and prints the figures for ``rtl/*.sv``. The base build and the
unit testbenches are not part of the run.

.. list-table::
   :header-rows: 1

   * - Figure
     - Counted from
     - Target
   * - lines
     - every source line named by a Verilator line point (a block of
       statements and the lines it spans), covered when any instance ran it
     - 90 %
   * - branches
     - every Verilator branch point, that is each arm of an ``if``, ``else
       if`` and ``else``, each ``case`` item and each arm of a ``?:``, covered
       when any instance took it
     - 90 %
   * - cover points
     - the ``cover property`` counts, summed over instances
     - every point of the table above hit

The target fails when either figure is below 90 %, when a cover point of the
table is missing from the data or not hit, and when a test fails. A point that
cannot be hit yet is listed in ``dv/tests/known_issues.txt`` as
``cover.NAME`` with its reason and is reported, not failed. Code that is not
elaborated in the default build (the generate branches of ``CACHE_EN`` = 0 and
``ADAPTIVE_EN`` = 0) has no points. The uncovered lines and branches are
written to ``build/cov/missed.txt``.

Every exclusion is listed with its reason in ``dv/cov/exclusions.txt``. It
holds the code under ```ifndef SYNTHESIS`` in every RTL file (assertions and
the registers only they read) and the ```ifdef SYNTHESIS`` branches of
``ht_clkgate`` and ``ht_ram_sp`` (the ICG cell and the fakeram macros), which
are not compiled in simulation.

Reference model tests
---------------------

The model runs alone in ``tb_ref`` (``dv/ref``). Its expectations come from
*Houting-SCL decoder*, from py3gpp through the vector files and from checks
that restate a rule independently of the model's code.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``ref.selftest``
     - f, g, penalties and saturation, path selection with ties and empty
       lanes, code parameters and tables against ``ht_pkg``, rate recovery,
       duplicates. Every noiseless DCI of seven vector sets decodes to its
       payload with metric 0 at list sizes 2 and 8, and the node decoders give
       exactly the bit-by-bit result; all four node classes must occur at both
       list sizes. Zero-LLR candidates against a closed-form bit-by-bit
       prediction. Records and statistics of every job against its passes with
       and without the adaptive list, bus errors, 48 repeated candidates. The
       adaptive list on single-candidate jobs: a rerun after a list-2 pass in
       line, none after a line abort or a CRC abort out of line.
   * - ``ref.noise``
     - A noise job with no detection, records and statistics against their
       passes.
   * - ``ref.line``
     - The line at leaf granularity on a constructed codeword (bit by bit), a
       CRC abort ahead of a line crossed in the same node, lines per list size
       and level, lines that never end a pass, the lines of ``noise_line``
       bringing the noise depth under 40%.
   * - ``ref.crc_fail``
     - DCIs to RNTIs outside the job are not found.
   * - ``ref.neighbour``
     - ``neighbour_rnti``: every pass at list sizes 2 and 8 and every record
       with and without the adaptive list is not found, with all 16 bits
       flipped. Prints how the passes ended.
   * - ``ref.abort_depth``
     - ``abort_depth`` with the coreset of the top-level channel plant: the
       sum of depths over the sum of K of every aborted pass is under 40%,
       and nothing is detected, with and without the adaptive list. Prints
       ``MEASURE ref_abort_depth``.

Unit tests
----------

The unit testbenches (``dv/unit``) run before the top-level tests in ``make
test``. Those of the front end are described in *Front end* and those of the
sorter and node decoder in *Path metric sorter, CRC selector and node
decoder*, section Verification. The core's testbench is listed here.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``unit.sclcore``
     - ``ht_sclcore`` with the real sorter and CRC unit, every result checked
       against ``ref_decode_pass``. Ten codes from ``N`` = 32 to 512 in all
       three rate-matching modes, each with eight LLR patterns at list sizes 8
       and 2, then 60 random candidates (every second one decoded leaf by
       leaf), a reset inside a pass followed by a clean pass, and 160 passes
       with metric lines. It fails when a pass takes more than 3,000 cycles,
       when a node class at either list size misses a pass with equal metrics,
       a find, a CRC abort or a line abort, and when a line outcome or a stop
       beside a fork in flight or a node is never reached.
   * - ``unit.sclcore_small``
     - The same testbench at the small package (PE 8, NMAX 128). A code whose
       mother code of clause 5.3.1 (with ``nmax`` = 9) is above ``NMAX`` is
       skipped and counted, which leaves 5 of the 10 listed codes and level 1
       for the random candidates. It fails when no code is left, and when no
       repetition node is summed in more than one chunk, which happens only
       below PE 32 (the 32-leaf node at the start of the ``N`` = 128, ``K`` =
       44 code).
