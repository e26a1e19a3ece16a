# Houting-SCL

Houting-SCL is a CRC-aided successive-cancellation list decoder with blind
search for 5G NR downlink control information. Software stages a job of up to
48 PDCCH candidates and four RNTIs over AXI4-Lite. The block fetches the 6-bit
LLRs of the CORESET over its AXI4 master, decodes every candidate at list size 2
and, where a metric test allows, again at list size 8, and writes one 16-byte
record per candidate, in job order, to a ring in memory, followed by a level
interrupt.

This is version 1.0 of the block, and its `ID` register reads 0x48540100.
The known issues at the end list what is still missed.

```
 AXI4-Lite ─> ht_bus (registers, 4-slot job queue) ─job─> ht_search ─loads─> ht_ccecache <─chunks─ ht_bus (AXI read)
                                                             │                   │ chunks
                                                             │ (K, E, N)         v
                                                             ├────> ht_frozen   ht_ratercv ─> LLR bank 0/1
                                                             │        │ tables 0/1                │
                                                             │        v                           v
                                                             └─pass─> ht_sclcore <──> ht_pmsort, ht_crcsel
                                                                      (ht_sclpath, ht_sclsum,
                                                                       ht_sclnode, ht_sclline)
                                                                         │ result
             AXI write <── ht_bus (ring) <──records in job order── ht_search (rerun, reorder store, duplicates)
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
- Decoder core of 8 path lanes with 64 f/g processing elements each and lazy
  copy of path LLR memories through a pointer table. Rate-0 nodes of any size
  and repetition nodes up to 64 are decoded from penalty sums, rate-1 and SPC
  nodes up to 16 by forks on their least reliable bits, with the information
  bits of a node sent to the CRC checks at up to 16 a cycle.
- Sort of the best 8 of 16 children by an all-pairs rank network in three
  stages, distributed CRC checks with a 4-bit RNTI mask per path, where a failed
  path stays in the list so that the CRC keeps its power to detect noise, and an
  abort when every path has failed.
- A detection margin: a path that passes the CRC is reported only within 31 of
  the best metric of the list, so a DCI for an RNTI one bit away from a job
  RNTI is not reported.
- Adaptive list (build option `ADAPTIVE_EN`): every candidate is decoded at list
  size 2 with lanes 2 to 7 gated off, and a pass that ends without a CRC match
  is rerun at list size 8 when its best metric is still on or below its line.
  A metric line per list size and aggregation level, a running sum checked at
  the end of every leaf or node, ends a pass that crosses it.
- Window order for cache reuse, in-order retirement through a reorder store and
  duplicate suppression across overlapping candidates. A job table stays with
  its job until the job's last record has retired.
- Clock gates on path lanes, PE groups, LLR banks, table banks, job tables and
  unit datapaths, driven one cycle ahead of use. Job statistics count passes,
  reruns, aborts and the depth at abort.

The default line words of the package never end a pass, because no line met
the BLER target at the 1% BLER operating points and the abort-depth target
together (see the known issues). Software sets the lines of a job for the SNR
of its CORESET.

## Documents

| Document | Content |
|---|---|
| `doc/interface.rst` | ports, registers, job staging, LLR buffer, records, ring, interrupt, errors, ordering, job bound |
| `doc/decoder.rst` | code construction, rate recovery and the decoding rules that decide every record |
| `doc/bus.rst`, `doc/frontend.rst`, `doc/sclcore.rst`, `doc/pmsort.rst`, `doc/search.rst` | unit microarchitecture |
| `doc/formal.rst` | the formal checks, their sizes, depths and results |
| `doc/design_review.rst` | review findings, their fixes and covering tests |
| `doc/testplan.rst` | tests and cover points |
| `sw/ht_regs.h` | register header for software |

## Build options

| Parameter of `ht_top` | Default | Meaning |
|---|---|---|
| `CACHE_EN` | 1 | CCE cache; without it every candidate fetches its own CCEs |
| `ADAPTIVE_EN` | 1 | adaptive list; without it every candidate is decoded once at list size 8 |

Sizes (`LIST`, `PE`, `NMAX`, `LLR_IN_W`, `LLR_W`, `PM_W`, `CAND_MAX`, `A_MAX`)
are parameters of the package `rtl/ht_pkg.sv`. The file list is `rtl/ht.f`.

## Running

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys and
eqy, Icarus Verilog for the gate-level run, Python 3 with
`dv/vectors/requirements.txt`, and the OpenROAD flow in `$FLOW_HOME` for
synthesis and layout. `.ci/run` installs the Python packages and runs the CI
targets. It compiles every simulation build first (`make builds`), with lint,
elab and formal running beside the builds, and then runs test, coverage and
mutants side by side. Each stage writes its log to `build/ci`, and the logs are
printed at the end. A run on a clean clone with an empty `HOME` took 1,591
seconds on 8 cores.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and the build without cache and adaptive list (waivers with reasons in `rtl/ht.vlt`) |
| `make elab` | Yosys reads both builds and checks for latches, loops, undriven, undefined and multiply driven nets |
| `make test` | the test command: pytest on the code construction and on `sw/ht_regs.h` against the register map, then every unit, reference-model and top-level test on both builds (`dv/tests/testlist.txt`); tests in `dv/tests/known_issues.txt` run and are reported without failing the target |
| `make builds` | every Verilator build of test and coverage |
| `make coverage` | line and branch coverage of `rtl/` over the top-level tests of the default build, and the cover points of `doc/testplan.rst`; exclusions with reasons in `dv/cov/exclusions.txt` |
| `make formal` | SymbiYosys checks of the bus ports, the record path, the retirement bound and the progress bounds of the bus masters (`doc/formal.rst`) |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of `rtl/`, with the eqy proofs of the equivalent ones and the eqy search that shows M27 different |
| `make synth` | synthesis and timing before placement of the full design on ASAP7 at 575 MHz, outside CI |
| `make pnr` | layout of one unit (`PNR_TOP`, default `ht_bus`; `PNR_SIZE=reduced` for the reduced package sizes) through the stock flow at both corners, and a check of its reports, outside CI; `make pnr-table` prints one row for every unit whose layout has started |
| `make gates` | the `ht_bus` ports of one top-level test replayed on the netlist of the laid-out unit in Icarus, from X and from a random flop state, outside CI |
| `make power` | OpenSTA `report_power` of the full netlist of `make synth` with the activity of `target36` from an RTL simulation, outside CI |
| `make bler` | block error rate, neighbour-RNTI false detection, noise detection and abort depth of the bit-exact reference model against a NumPy floating-point CA-SCL decoder at list size 8, QPSK over AWGN, about 10 minutes on 3 cores, outside CI |
| `make crosscheck` | code construction compared with sionna-no-rt, outside CI |

## Layout

The full design has about 810,000 cells before placement, far past the 40,000
cells up to which a block is laid out whole, so `make pnr` lays out one unit at
a time from the same `syn/config.mk` and `syn/constraint.sdc`. The check in
`syn/pnr/check_pnr.py` passes a unit when every signal net has a wire, the
detailed router leaves no violation (its metrics and `5_route_drc.rpt` must
agree), and setup and hold slack are not negative at the slow (WC) and fast
(BC) corners with extracted parasitics. A missing report or line fails it. A
unit past 40,000 cells is laid out with `PNR_SIZE=reduced`, which reads a copy
of `rtl/ht_pkg.sv` in the unit's build folder with PE 16 and NMAX 256 (LIST
stays 8). `ht_frozen` builds its tables from the 512-entry reliability sequence
and does not elaborate below NMAX 512, so it has no reduced size.

`ht_ccecache` has passed the check. The runs of `ht_bus` and `ht_pmsort` were
stopped in detailed routing on a machine shared with other work, so their slack
figures are those of the flow after global route, at the slow corner only. For a
unit that passed, cells and cell area are those of the final layout without tap
and filler cells. For the others they are those of `make synth TOP=<unit>` (with
`PNR_SIZE=reduced` where the size says so). The utilization is that of the
placed core.

| Unit | Size | Cells | Cell / macro area | Utilization | Setup WC / BC | Hold WC / BC | Router violations | Make target |
|---|---|---|---|---|---|---|---|---|
| `ht_bus` | full | 28,233 | 4,005 / 351 µm² | 32% | +342.0 ps / not reached | +23.4 ps / not reached | 3,080 at 80% of the first pass, when the system stopped the router for lack of memory (10.8 GB in use) | `make pnr` |
| `ht_pmsort` | full | 13,240 | 1,641 µm² / none | 30% | +397.3 ps / not reached | +52.6 ps / not reached | 5,108, 1,292 and 1,002 after passes 1 to 3, then stopped | `make pnr PNR_TOP=ht_pmsort` |
| `ht_ccecache` | full | 8,735 | 1,195 / 1,405 µm² | 31% | +421.7 / +821.5 ps | +93.3 / +24.5 ps | 0 (1,546, 181, 88 and 0 after passes 1 to 4), passed | `make pnr PNR_TOP=ht_ccecache` |
| `ht_crcsel` | full | 39,914 | 4,678 µm² / none | not run | | | | `make pnr PNR_TOP=ht_crcsel` |
| `ht_search` | full | 36,487 | 5,287 / 1,405 µm² | not run | | | | `make pnr PNR_TOP=ht_search` |
| `ht_frozen` | full, no reduced size | 50,000 | 6,485 µm² / none | not run | | | | `make pnr PNR_TOP=ht_frozen` |
| `ht_ratercv` | reduced (PE 16, NMAX 256) | 45,916 (94,099 at full size) | 5,545 µm² / none | not run | | | | `make pnr PNR_TOP=ht_ratercv PNR_SIZE=reduced` |
| `ht_sclcore` with its submodules | reduced (PE 16, NMAX 256) | not synthesized | | not run | | | | `make pnr PNR_TOP=ht_sclcore PNR_SIZE=reduced` |

No pin, macro or power-grid fault was found behind the router violations. Pin
access found access points for every standard-cell pin, for every pin of both
RAM macros and for every port, with no DRT-0073 message. The power grid has its
macro grid with a 2 µm halo, global routing had no overflow, and placement
spread the cells evenly (0.45 to 0.52 of each 5 µm bin of `ht_bus` and
`ht_pmsort`). The violations are end-of-line keep-out, shorts and end-of-line
and metal spacing, three quarters of them on M2 and most of the rest on M3, with
under 4% on M4 and M5 where the ports and macro pins are. They fall with each
pass (`ht_ccecache` reached none after four), but a pass took about 30 minutes
on `ht_pmsort` and more than 30 on `ht_bus` here, so the earlier `ht_bus` runs
were stopped while the router was still working. The utilization does not decide
it either. The first pass on `ht_pmsort` left 5,108 violations at 30% and
density 0.45 and 6,385 at 50% and 0.60 in about the same time (`make pnr
PNR_TOP=ht_pmsort CORE_UTILIZATION=50 PLACE_DENSITY=0.60`). The one fault found
was the macro halo. At 5 µm it kept the 84 µm tall RAM of `ht_ccecache` out of
its core (MPL-0006). It is now 2 µm in `syn/config.mk`, and `ht_ccecache` then
passed.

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

Each figure names the make target that measured it. Tests run on the default
build (`default.*`) and on the build without cache and adaptive list
(`base.*`).

| Figure | Target | Measured | Make target |
|---|---|---|---|
| cycles of the 36-candidate job with the default lines, default / base build | at most 22,000 | 28,424 (missed) / 18,858 | `make test` (`target36`) |
| cycles of the same job with line words for its SNR, default / base build | at most 22,000 | 13,054 / 11,287 | `make test` (`target36_lines`) |
| mean fraction of flops enabled per cycle over the 36-candidate job, default / base build | under 25% | 16.79% / 17.39% | `make test` (`enable_fraction`) |
| mean depth at abort on the noise-only job (sigma 1.0), default lines, default / base build | under 40% of the information bits | 65.5% / 73.2% (missed) | `make test` (`abort_depth`) |
| mean depth at abort on the noise-only job at the SNR of the 36-candidate job, its line words, default / base build | under 40% | 43.0% (missed) / 36.8% | `make test` (`abort_depth_lines`) |
| noise-only candidates detected in those runs | none | 0 | `make test` (`abort_depth`, `abort_depth_lines`) |
| CCEs fetched for the 36-candidate job, with / without cache | each CCE once with the cache | 42 / 124 | `make test` (`cce_fetch_count`) |
| Es/N0 gap to floating-point CA-SCL at 1% BLER, A = 40 at level 4, adaptive list / list 8 alone | at most 0.2 dB | 0.082 / 0.082 dB | `make bler` |
| Es/N0 gap to floating-point CA-SCL at 1% BLER, A = 60 at level 8, adaptive list / list 8 alone | at most 0.2 dB | 0.073 / 0.076 dB | `make bler` |
| frames for a one-bit-neighbour RNTI reported found, A = 40 at level 4 / A = 60 at level 8 | not above the floating-point decoder | 11 / 0 of 12,500 (floating point 136 / 9) | `make bler` |
| noise-only candidates reported found, every level | none | 0 of 20,000 | `make bler` |
| noiseless one-bit-neighbour DCIs reported found, every RNTI bit and level | none | 0 of 2,560 | `make bler` |
| mean depth at abort on noise at the BLER operating points, levels 1 to 16, adaptive list | under 40% | 62.6 to 71.8% (missed) | `make bler` |
| lines / branches of `rtl/` covered, default build | at least 90% each | 93.7% / 96.0% | `make coverage` |
| formal checks | every check passes | 18 of 19 (6 proofs, 5 bounded checks, 4 covers, 3 structural); the read-master lemmas `rdm.beats` are undecided | `make formal` |
| mutants killed or proved equivalent, rows M01 to M30 | every row but at most two waivers | 23 killed (M27 by an eqy search), 5 proved by eqy, 2 waived | `make mutants` |
| mutants killed or proved equivalent, rows M31 to M40 (node decoders and adaptive list), M35 left the table when its line was rewritten | every row | 7 killed, 2 proved by eqy | `make mutants` |
| cells, full design before placement | | 811,630 | `make synth` |
| flip-flops / clock gates | | 85,026 / 237 | `make synth` |
| cell area / macro area | | 102,233 µm² / 3,160 µm² | `make synth` |
| worst setup slack at 1,739 ps, slow corner, before placement, full design, register to register / from inputs / to outputs | no negative slack | +391 / +899 / +840 ps, no failing endpoint | `make synth` |
| layout of every unit at both corners | every net routed, no DRC, no negative slack | `ht_ccecache` passed; `ht_bus` and `ht_pmsort` not finished and five units not run (missed), see Layout | `make pnr` |
| `ht_bus` netlist replay of `target36` in Icarus (28,882 cycles) | control outputs known after reset from X, every output equal to the RTL from a random state | met from X and from a random state of all 5,358 flops | `make gates` |
| power of the full design before placement over the 36-candidate job (28,424 cycles), slow / fast corner | reported, not targeted | 19.94 / 27.14 mW | `make power` |
| energy of that job, slow / fast corner | reported, not targeted | 985.7 / 1,341.7 nJ | `make power` |
| power and energy of the same job with its line words (13,054 cycles), slow / fast corner | reported, not targeted | 20.48 / 28.01 mW, 464.9 / 635.9 nJ | `make power POWER_TEST=target36_lines` |

The BLER figures come from the bit-exact reference model on 10,000 frames per
Es/N0 step, five steps per point. The test suite shows that the model and the
RTL agree record for record on the same LLRs. The line words of
`target36_lines` and `abort_depth_lines` are those software would write at that
SNR (sigma 0.5 per coded bit, LLR scale 8): level 1 is left open and levels 2
to 16 have flat lines of 64, 224, 384 and 512. `python3 dv/bler/bler.py --point
0.5 8 --lines ...` shows that they lose no DCI at that SNR or 1 dB below it.
The enable fraction counts 85,026 flops, the figure of the `make synth` run
above, in which the flops behind all 237 clock gates equal their `FLOPS`
values (72,890 flops). That run still had 64 rows in the compare table of
`ht_search_ret`. The table now has 48 rows, its gate counts 2,352 flops and
the gates 72,106, so the 784 flops removed are counted as ungated flops that
are always enabled until the total is taken from a new full synthesis.

The worst path of that run starts at the parent-select outputs of `ht_crcsel`
and ends in the partial-sum registers of `ht_scllane`, and most of its delay is
buffering of that fanout. The run read the RTL before the counters of the bus
read master, the CCE cache and the job queue were given their reset and before
the register renames and named widths, which change no logic otherwise.

The power figures come from the unplaced netlist, so nets carry pin capacitance
only and there is no clock tree, which understates switching power. The activity
is a SAIF of the RTL simulation from the doorbell to the end of the job, mapped
onto the netlist by register name. It sets every flop clock pin, every
clock-gate output and 84,193 of the 85,026 flop outputs, and OpenSTA propagates
the rest. That netlist still had the compare table of `ht_search_ret` as 64
rows, whose 784 unused flops have no activity from the file.

`ht_search_ret` alone, synthesized with its 48-row compare table, has 19,735
cells, 3,118 flops and 2,844 µm² of cells, against 24,589 cells, 3,902 flops
and 3,432 µm² with 64 rows. Its worst slack is +1,129 ps register to register
and +496 ps from inputs and to outputs, and the flops behind its table gate
equal the 2,352 of `FLOPS` (`make synth TOP=ht_search_ret`).

## Known issues

Failing tests run in `make test` and are listed with their reasons in
`dv/tests/known_issues.txt`.

| Issue | Reason |
|---|---|
| The 36-candidate job takes 28,424 cycles in the default build with the default lines, against 22,000 (`default.target36`) | the default lines never end a pass, so every noise candidate runs a list-2 pass to its CRC abort and then a list-8 rerun; with line words for its SNR the job takes 13,054 cycles |
| Mean depth at abort on noise is 62.6 to 71.8% at the BLER operating points and 65.5% / 73.2% on the noise-only job with the default lines (`abort_depth`, `ref.abort_depth`, `make bler`), against under 40% | at the 1% BLER operating points a noise candidate builds up about the same best metric as a decodable DCI, so no default line meets the depth target within the 0.2 dB BLER allowance; lines for a higher SNR do (`abort_depth_lines`) |
| Mean depth at abort is 43.0% in the default build with the line words of the job (`default.abort_depth_lines`) | no line keeps the level-1 DCIs at that SNR and shortens their noise passes, and each level-1 noise candidate runs two passes to its CRC abort |
| `make pnr` has completed the layout of `ht_ccecache` only, and the requirements ask for every unit in a release | the runs of `ht_bus` and `ht_pmsort` were stopped in detailed routing while their violations were still falling, and `ht_crcsel`, `ht_search`, `ht_frozen`, `ht_ratercv` and `ht_sclcore` have not been run (see Layout); `ht_frozen` (50,000 cells) has no reduced size, because its tables do not elaborate below NMAX 512 |
| The formal job bound covers retirement and the progress of the read and write masters, not decoding, and the burst and order properties of the masters are checked to a bounded depth | the read-master bound is proved chunk by chunk, given lemmas (`rdm.beats`) that did not close within the target's time limit, and the request bound follows from it by hand; decoding is left to the testbench watchdog and the job-bound check of the tests; k-induction and PDR did not finish for the burst and order properties (`doc/formal.rst`) |
| The full-design figures of `make synth` and `make power`, and the flop count of the enable fraction, come from the RTL before the compare table of `ht_search_ret` was reduced to 48 rows | the change was checked by a synthesis of `ht_search_ret` alone; a full run was started after it and stopped before it finished |
