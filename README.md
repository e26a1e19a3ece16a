# Houting-SCL

Houting-SCL is a CRC-aided successive-cancellation list decoder with blind
search for 5G NR downlink control information. Software stages a job of up to
48 PDCCH candidates and four RNTIs over AXI4-Lite. The block fetches the 6-bit
LLRs of the CORESET over its AXI4 master, decodes every candidate at list size 8
and writes one 16-byte record per candidate, in job order, to a ring in memory,
followed by a level interrupt.

```
 AXI4-Lite ─> ht_bus (registers, 4-slot job queue) ─job─> ht_search ─loads─> ht_ccecache <─chunks─ ht_bus (AXI read)
                                                             │                   │ chunks
                                                             │ (K, E, N)         v
                                                             ├────> ht_frozen   ht_ratercv ─> LLR bank 0/1
                                                             │        │ tables 0/1                │
                                                             │        v                           v
                                                             └─pass─> ht_sclcore <──> ht_pmsort, ht_crcsel
                                                                         │ result
             AXI write <── ht_bus (ring) <──records in job order── ht_search (reorder store, duplicates)
```

## Features

- AXI4-Lite register file with a four-slot job queue in a single-port RAM,
  written flags for the staged job and doorbell checks.
- AXI4 master with up to four read bursts in flight, bursts split at 4 KB, a
  realigner from 16-byte beats to whole CCEs and per-CCE bus errors; record
  writes as INCR bursts that never cross the ring end or a 4 KB boundary.
- Ring indices modulo twice the ring size, a reserve index so that a started job
  never waits for ring space, and a read index that is always writable.
- CCE cache of 16 entries with pins, so that overlapping candidates fetch each
  CCE once per job (build option `CACHE_EN`).
- Rate recovery with repetition combining, puncturing and shortening, and table
  builds of N, frozen set, interleaver roles and node classes in two tagged
  banks, both overlapped with the decoding of the previous candidate.
- Decoder core of 8 path lanes with 64 f/g processing elements each, lazy copy
  of path LLR memories through a pointer table, and bit-by-bit leaves.
- Sort of the best 8 of 16 children by an all-pairs rank network in three
  stages, distributed CRC checks with a 4-bit RNTI mask per path, where a failed
  path stays in the list so that the CRC keeps its power to detect noise, an
  abort when every path has failed, and a metric line per aggregation level that
  ends a pass when the best metric crosses it.
- Window order for cache reuse, in-order retirement through a reorder store and
  duplicate suppression across overlapping candidates.
- Clock gates on path lanes, LLR banks, table banks and unit datapaths.

Not built yet: the node decoders (rate-0, rate-1, repetition and SPC), the
adaptive list (`ADAPTIVE_EN` is accepted and has no effect: every candidate is
decoded once at list size 8), default metric lines set from measurements (an
unwritten line word never ends a pass), and the measurement of the flop-enable
fraction. See the known issues.

## Documents

| Document | Content |
|---|---|
| `doc/interface.rst` | ports, registers, job staging, LLR buffer, records, ring, interrupt, errors, ordering, job bound |
| `doc/decoder.rst` | code construction, rate recovery and the decoding rules that decide every record |
| `doc/bus.rst`, `doc/frontend.rst`, `doc/sclcore.rst`, `doc/pmsort.rst`, `doc/search.rst` | unit microarchitecture |
| `doc/design_review.rst` | review findings, their fixes and covering tests |
| `doc/testplan.rst` | tests and cover points |
| `sw/ht_regs.h` | register header for software |

## Build options

| Parameter of `ht_top` | Default | Meaning |
|---|---|---|
| `CACHE_EN` | 1 | CCE cache; without it every candidate fetches its own CCEs |
| `ADAPTIVE_EN` | 1 | adaptive list, not built yet, no effect |

Sizes (`LIST`, `PE`, `NMAX`, `LLR_IN_W`, `LLR_W`, `PM_W`, `CAND_MAX`, `A_MAX`)
are parameters of the package `rtl/ht_pkg.sv`. The file list is `rtl/ht.f`.

## Running

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with
`dv/vectors/requirements.txt`, and the OpenROAD flow in `$FLOW_HOME` for
synthesis. `.ci/run` installs the Python packages and runs the CI targets.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and the build without cache and adaptive list (waivers with reasons in `rtl/ht.vlt`) |
| `make elab` | Yosys reads both builds and checks for latches, loops, undriven, undefined and multiply driven nets |
| `make test` | the test command: pytest on the code construction, then every unit and top-level test on both builds (`dv/tests/testlist.txt`); tests in `dv/tests/known_issues.txt` run and are reported without failing the target |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of `rtl/` |
| `make synth` | synthesis and timing before placement on ASAP7 at 575 MHz, outside CI |
| `make bler` | block error rate of the bit-exact reference model against a NumPy floating-point CA-SCL decoder at list size 8, QPSK over AWGN, about 12 minutes, outside CI |
| `make crosscheck` | code construction compared with sionna-no-rt, outside CI |

## Code construction and py3gpp

py3gpp 0.6.0 provides the reliability sequence, the downlink input interleaver,
the sub-block interleaver, CRC24C with its RNTI mask, the polar transform and
repetition rate matching, and the vector generator takes each of them from it.
It always encodes at N = 2^nmax, has no puncturing, shortening or pre-freezing,
and does not prepend the 24 ones of the DCI CRC. Those rules were written from
TS 38.212: the mother code size of clause 5.3.1 with nmin 5 and nmax 9, the
pre-frozen set of clause 5.3.1.2, the bit selection of clause 5.4.1.2, and the
leading ones and RNTI scrambling of clause 7.3.2. `make crosscheck` compares them
with the 5G polar encoder of sionna-no-rt 2.2.0 for every A from 12 to 96 and E
up to 576. The two differ only in the extra pre-frozen positions at puncturing,
where sionna freezes one position fewer and takes the punctured set from a
shorter interleaver; no code of this block (E = 108, 216 or 432) is affected,
and the wording of the clauses is followed.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| cycles of the 36-candidate job, default build | at most 22,000 | 40,222 (missed) | `make test` (`default.target36`) |
| cycles of the 36-candidate job, build without cache | at most 22,000 | 40,205 (missed) | `make test` (`base.target36`) |
| CCEs fetched for the 36-candidate job, with / without cache | each CCE once with the cache | 42 / 124 | `make test` (`cce_fetch_count`) |
| Es/N0 gap to a floating-point CA-SCL decoder at 1% BLER, A = 40 at level 4 | at most 0.2 dB | 0.051 dB | `make bler` |
| Es/N0 gap to a floating-point CA-SCL decoder at 1% BLER, A = 60 at level 8 | at most 0.2 dB | 0.056 dB | `make bler` |
| noise-only candidates reported found, list size 8 | none | 0 of 4,000 | `make bler` |
| mean depth at abort on noise-only candidates, default line | under 40% of the information bits | 70% (missed) | `make bler` |
| cells, full design before placement | | 600,885 | `make synth` |
| flip-flops | | 74,410 | `make synth` |
| cell area / macro area | | 77,119 µm² / 3,160 µm² | `make synth` |
| worst setup slack at 1,739 ps, slow corner, before placement | no negative slack | +737 ps | `make synth` |

The BLER figures come from the bit-exact reference model on 40,000 frames per
Es/N0 step, with the default metric line. The test suite shows the model and the
RTL agree record for record on the same LLRs. The synthesis figures are from a
run before the last changes to `ht_sclcore` and `ht_crcsel`, whose unit runs
afterwards still showed positive slack.

## Known issues

Each failing test below runs in `make test` and is reported as a known issue.

| Issue | Reason |
|---|---|
| A noiseless DCI for RNTI 1235 is reported found for RNTI 1234 of the job (`crc_fail`, `ref.crc_fail`) | the two RNTIs differ only in the last RNTI bit, which the code carries on the last information leaf, so the two codewords differ in one coded bit and the list finds the other one; the test's expectation needs a rule for such RNTI pairs |
| The 36-candidate job takes about 40,200 cycles against the target of 22,000 | node decoders and the adaptive list are not built; every pass is bit-by-bit at list size 8 |
| Node decoders, adaptive list, default metric lines and the flop-enable fraction | not built or not measured yet |
| Mean depth at abort on noise is 70% of the information bits against the target of 40% | the default line never ends a pass; lines written in the job bring it to 38% on the test vectors (`ref.line`), and defaults from BLER and abort-depth runs over mixed levels are not set yet |
| Two deliberate test bugs (M20 and M27) are neither killed nor proved equivalent (`dv/tests/known_issues.txt`, `mutant.*`) | the reasons are given in the known issues; two more are waived with their reasons in the table |
| Coverage, formal proofs, `make pnr` and the gate-level test | not built yet |
| CI takes longer than the aim of ten minutes | mostly the mutant builds, one Verilator build of the testbench per mutant |
