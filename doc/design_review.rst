Design review
=============

The plan of the block was reviewed before design work by working concrete cases
through it: operations that meet on the same state, full queues, errors and
resets in mid-operation, and the cycle, timing and storage budgets. Each fault
that could be shown is listed with its failing case, its severity, the change
made and the test or run that covers it. Test names are those of
``dv/tests/testlist.txt`` (top level, run on both builds) and of the unit
testbenches (``unit.*``). A row whose covering test is listed as a known issue
says so.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - No.
     - Failing case
     - Severity
     - Change
     - Covered by
   * - 1
     - Children that failed a CRC bit were dropped before the sort. Each parent
       always keeps its matching child, so no pass ever aborts and a noise
       candidate is reported with a random payload.
     - wrong result
     - The sort ignores the CRC. Survivors are checked afterwards, a path whose
       RNTI mask empties is killed, its lane is refilled at the next fork, and
       an empty list aborts the pass. Row 11 later replaced the killing and
       refilling.
     - ``unit.pmsort`` (whole passes with aborts), ``unit.sclcore``,
       ``noise_only``, ``ref.noise``; see row 11
   * - 2
     - A table build was skipped when (K, E) matched the previous build, but
       the next candidate reads the other bank. Two neighbouring candidates of
       one size and level lose the DCI on the second.
     - wrong result
     - Each table bank carries its own (K, E) tag, cleared by reset, and a build
       is skipped only when the bank about to be used carries the same tag.
     - ``unit.frozen``, ``equal_ke``
   * - 3
     - Cache hits were not pinned. A second candidate on the same CCEs hits
       entries that the prefetch for the next window refills while the
       candidate is still being recovered.
     - data corruption
     - Every entry a candidate uses is pinned, hits included, by a fetch-stage
       pin and a recovery-stage pin. An allocation onto an entry pinned for
       another CCE waits.
     - ``unit.ccecache``, ``overlap``
   * - 4
     - The next job reused a retired reorder slot while a late record of the
       current job still compared against it, so a DCI was reported twice or
       lost as a duplicate of another job's record.
     - wrong result
     - The next job writes no result until the previous job has retired its
       last record.
     - ``jobs2``
   * - 5
     - The ring room at job start ignored the records that a running job had
       yet to write, so a second job could overwrite unread records.
     - data corruption
     - Room is counted against a reserve index advanced by the candidate count
       at job start.
     - ``ring_two48``
   * - 6
     - The read index was locked with the other ring registers while a job was
       queued, so a job waiting for ring space could never start.
     - hang
     - Only base and size are locked. The read index is always writable, and a
       value outside the span from the read index to the write index is
       refused.
     - ``ring_wait``, ``ring_regs``
   * - 7
     - A CRC abort alone stops a noise pass late, near two thirds of the
       information bits, so the abort-depth target cannot be met.
     - target missed
     - A metric line ends a pass when the best metric crosses it, checked at
       the end of every leaf and of every node decoded whole.
     - ``unit.sclcore``, ``ref.line``, ``noise_line``, ``line_end``,
       ``abort_depth``, ``abort_depth36``, ``make bler``. Row 21 replaced the
       first form of the line. Level 1 still misses the target at the SNR of
       the 36-candidate job (``abort_depth36_level1``), a known issue.
   * - 8
     - A 16-to-8 sorting network of 7 to 10 compare layers does not fit two or
       three stages at 1.74 ns.
     - clock missed
     - Rank network in three stages: metric update, parallel compares of the
       children (112 of the 120 pairs, see row 14), win count and placement.
     - ``unit.pmsort``, ``make synth``
   * - 9
     - A table bank with 96 CRC generator rows exceeded the 4,096-bit limit of
       flop storage, and a single-port macro cannot deliver 16 rows a cycle.
     - cannot be built
     - The rows depend only on A - 1 - i and form one constant table shared by
       both banks.
     - ``unit.frozen``, ``make synth``
   * - 10
     - The metric test multiplied a job register by the depth, about 3 ns of
       logic.
     - clock missed
     - The line is a running sum raised by the slope at every leaf.
     - ``unit.sclcore``, ``make synth``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - No.
     - Failing case
     - Severity
     - Change
     - Covered by
   * - 11
     - With the CRC checked after the sort and failed paths replaced by
       children of the others at the next fork, the list steers through every
       CRC bit, so any pass that reaches the last leaf passes the full CRC.
       Noise and DCIs for other RNTIs were reported found.
     - wrong result
     - A path that fails a CRC bit stays in the list with an empty RNTI mask
       and keeps competing by metric, and its children inherit the empty mask.
       The list evolves by metric alone, so the CRC keeps its power to detect,
       and a pass aborts when every path has failed.
     - ``noise_only``, ``ref.noise``, ``unit.pmsort``, ``unit.sclcore``; an
       RNTI one bit away from a job RNTI needed row 16 as well
   * - 12
     - Write, reserve and read indices counted modulo the ring size cannot tell
       a full ring from an empty one, and a resize left indices outside the
       new ring.
     - data corruption or hang
     - All ring indices count modulo twice the ring size, and a write of the
       ring base or size clears them.
     - ``ring_wrap``, ``ring_regs``
   * - 13
     - One metric line per list size cannot stop noise at level 4 in the frozen
       prefix and keep a weak DCI at level 16.
     - target missed
     - The job carries a line per list size and per aggregation level.
     - ``ref.line`` (lines per list size and level), ``line_words`` (every line
       word that the build uses changes a record)
   * - 14
     - The pruned sort assumed sorted parents, but frozen leaves change metrics
       without a sort, so three children could claim one slot.
     - wrong result
     - Children of different lanes are always compared, 112 pairs. The two
       children of one lane share its metric, and their order comes from the
       lane's hard decision sent with the fork: the sign of the leaf LLR, the
       smaller sum of a repetition node (both of its children pay), or the
       keeping child of a rate-1 or SPC fork. Two saturated children tie and
       go by index.
     - ``unit.pmsort`` (paths 10 and 12, frozen leaf adding 20, fork on 5;
       equal, saturated and random penalties), the check of the hard decisions
       in every top-level test, and a k-induction run against the earlier
       sorter of all 120 compares, whose harness is not kept because that
       sorter is no longer in the repository
   * - 15
     - Job words that software did not rewrite came from an older job in the
       same slot or from uninitialized RAM.
     - wrong result
     - The tail slot keeps a written flag per word. Unwritten line words read as
       a line that never ends a pass, and the doorbell refuses a job with any
       other required word unwritten. Row 21 later gave unwritten line words
       the defaults of the package.
     - ``written_flags``, ``doorbell_checks``

Review of the built decoder
---------------------------

The decoder as built with bit-by-bit leaves, and the node decoders, detection
rule and adaptive list added after it, were reviewed the same way against the
running design, its tests and its synthesis results.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - No.
     - Failing case
     - Severity
     - Change
     - Covered by
   * - 16
     - A noiseless DCI for RNTI 1235 (A = 96, level 16) was reported found for
       RNTI 1234 of the job. The last RNTI bit sits on the last information
       leaf, whose LLR saturates at 127, so the path that inverts it costs 127
       and ties with paths that paid one saturated penalty elsewhere. In
       floating point it costs the sum of all channel LLRs and never reaches
       the list. Neighbouring C-RNTIs often differ in one bit.
     - wrong result
     - A path that passes the CRC is reported only when its metric is within
       ``DETECT_MARGIN`` (31) of the smallest metric of the list. On noiseless
       input the closest such neighbour path sits 32 above the best.
     - ``neighbour_rnti`` (every RNTI bit at every level, both builds),
       ``crc_fail``, ``ref.neighbour``, ``ref.crc_fail``, ``unit.pmsort``;
       ``make bler`` compares the neighbour false-detection rate with the
       floating-point decoder
   * - 17
     - ``target36`` printed a missed cycle target and passed, so a miss could
       not show as a failure.
     - test defect
     - Every test that measures a stated target fails when the figure misses
       it, and a miss stands in ``dv/tests/known_issues.txt`` with its figure.
       ``make bler`` exits non-zero on a miss and names the figure.
     - ``target36``, ``enable_fraction``, ``abort_depth``, ``ref.abort_depth``,
       ``make bler``. The misses of ``target36`` on the default build, of
       ``abort_depth`` on both builds and of ``ref.abort_depth`` stand as
       known issues.
   * - 18
     - ``ht_sclcore`` was near 600 lines of logic before the node decoders.
     - maintainability
     - The metric line (``ht_sclline``), the tree datapath (``ht_sclpath``),
       the rate-0 and repetition sums (``ht_sclsum``) and the rate-1 and SPC
       decoder (``ht_sclnode``) are separate modules with their own
       assertions.
     - ``unit.sclcore``, ``unit.sclnode``
   * - 19
     - The synthesis figures predated the last changes to ``ht_sclcore`` and
       ``ht_crcsel``.
     - stale result
     - ``make synth`` was run again on the decoder with node decoders and the
       adaptive list, and the README takes its figures. It missed the clock by
       427 ps in the partial sums of ``ht_sclsum``, a chain of 15 adders, which
       are now balanced adder trees with the same latency. The full design
       synthesized after that change has no failing endpoint, with a worst
       setup slack of +391 ps before placement.
     - ``make synth``, ``make synth TOP=ht_sclsum``
   * - 20
     - A job table was released when the last result of its job was stored,
       while the job could still be retiring under write backpressure. The job
       two after it then took the same table, and a config-error result of its
       first candidate passed the retirement gate, which compares only the
       one-bit table tag, and overwrote a slot still to be retired.
     - data corruption
     - A job table stays busy until the last record of its job has retired.
     - ``make formal`` (``order.gate``)
   * - 21
     - With lines that never end a pass, every noise candidate of the adaptive
       build runs a list-2 pass to its CRC abort and then a list-8 rerun, so
       the adaptive build is slower than the build without it.
     - target missed
     - The line now rises with the LLR magnitudes of the frozen leaves and
       starts at an offset times the channel magnitude of the candidate, and a
       rerun test of its own decides the list-8 pass. The package defaults end
       passes at every list size and level, and software writes the low-SNR
       words of the interface specification below each level's threshold.
     - ``target36``, ``enable_fraction``, ``abort_depth``, ``abort_depth36``,
       ``rerun_found``, ``line_low_snr``, ``make bler``. Level 1 of the
       36-candidate job (``abort_depth36_level1``) is a known issue.

Metric line review
------------------

The metric line that starts at the offset times the channel magnitude of the
candidate and rises with the LLR magnitudes of the frozen leaves and nodes, and
the rerun test of the adaptive list with its rerun offset, were reviewed the
same way against the requirements and the decoder and interface
specifications. The cases were worked by hand from the two specifications. No
simulation was run for this review.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - No.
     - Failing case
     - Severity
     - Change
     - Covered by
   * - 22
     - A first write to a line word starts from 0xFFFF0000, while a word never
       written takes ``LINE_DEFAULTS``. Writing only the slope byte (0x60) of
       the list-2 level-4 word gives 0xFFFF0060 instead of the intended
       0x083E0F60, which opens the line and passes every rerun test. Writing
       only the offset half (0x0C82) gives S = 0 and Or = 0, so a list-2 pass
       is rerun only at M = 0. A write with every strobe clear turns the
       default into the open word, against the rule that a clear strobe
       leaves its bytes unchanged.
     - wrong result
     - A first write to a line word starts from the ``LINE_DEFAULTS`` entry of
       its list size and level, so bytes with a clear strobe keep the default
       and a write with no strobe changes only the written flag.
     - ``line_reset_words``, which also writes with no strobe, a slope byte
       and an offset half to words never written, records checked against the
       model
   * - 23
     - A list-2 pass that crosses the line at its last check reads two ways.
       Level 1, A = 60 (N = 128, shortening, last node the rate-0 node of
       leaves 112 to 127), word 0x0100FF00 (O = 256, Or = 16,320, S = 0),
       mu = 10, so R = 2,560. M rises from 9 to 12 in the last node and
       3,072 > 2,560. As a line abort the pass is final with the abort flag
       and metric 12 (passes 1, aborts 1, depth 84). As a pass that ends not
       found at the last leaf it passes the rerun test
       (3,072 <= 163,200) and is rerun at list size 8 (passes 2, reruns 1).
       The rerun decision of the two readings agrees only when Or <= O, as
       in every word of the table, and the abort flag and the abort
       statistics differ at any Or. The metrics of this case were worked by
       hand.
       The interface calls such a pass one that ended early.
     - ambiguity
     - The adaptive list states that a crossing at any check, the last one
       included, is a line abort and final, and that the rerun test applies
       to a pass that reaches the end at or below the line and to a CRC
       abort. The abort flag and ``STAT_ABORTS`` say ended on the CRC or the
       metric line, without early.
     - ``line_last``, with records and statistics checked against the model:
       a list-2 pass under a word with Or above O and a list-8 rerun on the
       default build, and a single list-8 pass on the base build, each
       crossing at its last check. The test takes level-1 DCIs of A = 20,
       whose walk ends on an SPC node, because no model pass of the A = 60
       code raised M in its last node, where every LLR carries the +127 of
       shortening. On a copy of the RTL whose ``rerun_due`` in
       ``ht_search_seq`` drops its term ``!i_result.line_abort`` (a
       deliberate test bug, not a row of the mutant table), ``line_last``
       fails on the default build, because the list-2 pass is rerun and its
       record is found with the rerun flag. ``margin_rerun`` takes a list-2
       pass that reaches its end not found ahead of a list-8 rerun, which
       ends on the line or reaches its end within it, and checks that only
       the rerun counts in ``STAT_ABORTS`` and ``STAT_DEPTH``.
       ``rerun_last`` takes such a list-2 pass, at level 1 under a list-2
       line whose rerun test it passes and at level 16 (repetition) under
       the open word, and a list-8 rerun that crosses at its last check,
       where M rises in the last SPC node, on AWGN alone.
       ``line_least`` takes a shortened code whose last check finds the
       smallest metric off lane 0, with a few channel LLRs turned against
       their sign, and ``line_least_noise`` one on AWGN alone, and both check
       that the line is judged on the smallest metric.
   * - 24
     - The new word format reinterprets every line word that the tests and the
       register header write. ``node_mix`` writes offset 24 and slope 288 at
       list size 8 and level 4, now O = 24, reserved byte 1 and S = 32. Its
       list-2 word with slope 256 is now a flat line with Or = 64 and S = 0.
       The slopes 288, 384 and 448 of ``noise_line`` do not fit 8 bits. The
       flat offset 64 of ``target36_lines`` moves from M = 64 to 64 mu / 256,
       about 3.3 at mu = 13 (LLR scale 8, sigma 0.5), so a DCI path that
       pays one penalty above 3 is ended. ``HT_JOB_LINE_WORD`` packs a 16-bit slope and
       ``HT_JOB_LINE_DEFAULT`` is 0xFFFF0000.
     - test defect
     - The line words of ``noise_line``, ``target36_lines``,
       ``abort_depth_lines``, ``node_mix``, ``line_words`` and
       ``queue_depths`` are derived again in the new units. The header packs
       offset, rerun offset and slope and gives the default of every word.
       The known issues and rows 7 and 21, which rest on open defaults, are
       measured and written again.
     - ``node_mix``, ``line_words``, ``noise_line``, ``line_low_snr`` and
       ``queue_depths`` with words of the new form, taken from the table of
       the interface specification where they stand for software,
       ``dv/vectors/test_regs_header.py``. ``target36_lines`` and
       ``abort_depth_lines`` were retired, because software writes no word at
       their SNR and ``target36`` and ``abort_depth36`` run the same job with
       the defaults.
   * - 25
     - The interface says that the defaults keep every DCI of a level from its
       threshold up, and also that each word may lose a tenth of the block
       errors of open lines. It does not say which payload sizes the words
       were measured on, while they apply to every A from 12 to 96 (the
       signal points of ``make bler`` are A = 40 at level 4 and A = 60 at
       level 8).
     - documentation
     - The claim is stated as measured, with the payload sizes, the Es/N0
       range, the loss allowance and the make target that measured it.
     - ``line_low_snr``, ``make bler``
   * - 26
     - The interface says the line rises by S times the LLR magnitude of each
       frozen leaf or node. For a repetition node of size 2 with LLRs 9 and -5
       the decoder gives F = 14, while the magnitude of its frozen leaf is
       that of f(9, -5), 5. An SPC node adds only its least reliable
       magnitude.
     - ambiguity
     - The interface says the line rises by S F at every leaf or node, with F
       as defined in *Houting-SCL decoder*.
     - ``ref.line``, ``unit.sclcore``
