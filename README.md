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
- Sort of the best 8 of 16 children by a rank network in three stages that
  compares the 112 pairs of children of different paths and orders the two
  children of one path by its hard decision, distributed CRC checks with a 4-bit RNTI mask per path, where a failed
  path stays in the list so that the CRC keeps its power to detect noise, and an
  abort when every path has failed.
- A detection margin: a path that passes the CRC is reported only within 31 of
  the best metric of the list, so a DCI for an RNTI one bit away from a job
  RNTI is not reported.
- Adaptive list (build option `ADAPTIVE_EN`): every candidate is decoded at list
  size 2 with lanes 2 to 7 gated off, and a pass that ends without a CRC match
  is rerun at list size 8 when it passes a rerun test on its final state.
  A metric line per list size and aggregation level ends a pass whose best
  metric crosses it. The line is a running sum, checked at the end of every leaf
  or node. It starts at an offset times the mean channel LLR magnitude of the
  candidate and rises with the LLR magnitudes of the frozen leaves.
- Window order for cache reuse, in-order retirement through a reorder store and
  duplicate suppression across overlapping candidates. A job table stays with
  its job until the job's last record has retired.
- Clock gates on path lanes, PE groups, 16-entry slices of the LLR banks, the
  parts of each table bank, the load cycles of the node decoder, the CRC batch
  stages, job tables and unit datapaths, driven one cycle ahead of use. A lane
  is clocked only while it holds a path or at the fork that gives it one. Job statistics count passes,
  reruns, aborts and the depth at abort.

The default line words keep the DCIs of each level from 2 dB above its 1% BLER
operating point up, and they end noise passes early. Below that, software
writes the low-SNR words of `doc/interface.rst` for the Es/N0 of its CORESET.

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
eqy, Icarus Verilog for the gate-level runs and the X check, Python 3 with
`dv/vectors/requirements.txt`, and the OpenROAD flow in `$FLOW_HOME` for
synthesis and layout. `.ci/run` installs the Python packages and runs the CI
targets. It compiles every simulation build first (`make builds`), with lint,
elab and formal running beside the builds, and then runs test, coverage,
mutants and the X check side by side. Each stage writes its log to `build/ci`, and the logs are
printed at the end. The last full run on a clean clone with an empty `HOME`, on the machine's 8
cores beside a layout, passed every stage in 1,261 seconds: 88 pytest cases,
209 simulation tests and the 2 listed known issues, 47 formal checks, the
coverage targets, every mutant row and the four X-check runs. The longest stage is the mutants, six of which hang their
test until the testbench's cycle watchdog ends it.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and the build without cache and adaptive list (waivers with reasons in `rtl/ht.vlt`) |
| `make elab` | Yosys reads both builds and checks for latches, loops, undriven, undefined and multiply driven nets, and that `o_irq` comes from a flop gated only by `i_rst_n` |
| `make test` | the test command: pytest on the code construction and on `sw/ht_regs.h` against the register map, then every unit, reference-model and top-level test on both builds (`dv/tests/testlist.txt`); tests in `dv/tests/known_issues.txt` run and are reported without failing the target |
| `make builds` | every Verilator build of test and coverage |
| `make coverage` | line and branch coverage of `rtl/` over the top-level tests of the default build, and the cover points of `doc/testplan.rst`; exclusions with reasons in `dv/cov/exclusions.txt` |
| `make formal` | SymbiYosys checks of the bus ports, the record path, the retirement bound, the progress bounds of the bus masters and the decoding bound (`doc/formal.rst`) |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of `rtl/`, with the eqy proofs of the equivalent ones and the eqy search that shows M27 different |
| `make synth` | synthesis and timing before placement of the full design on ASAP7 at 575 MHz, outside CI |
| `make pnr` | layout of one unit (`PNR_TOP`, default `ht_bus`; `PNR_SIZE=reduced` or `small` for the reduced package sizes) through the stock flow at both corners, and a check of its reports, outside CI; `make pnr-table` prints one row for every unit whose layout has started |
| `make gates` | the `ht_bus` ports of one top-level test replayed in Icarus on the netlist of `make synth TOP=ht_bus`, which `make pnr` synthesizes the same way, from X and from a random flop state, outside CI. Before the run from X, Yosys proves on the netlist with the Liberty cell functions which flops take one value after a clock edge in reset from every state, and only those are set to that value where the simulation leaves them unknown |
| `make gates-top` | the top-level tests of `GATES_TOP_TESTS` (default `smoke`) on the full netlist of `make synth` in Verilator from a random state, records checked by the reference model, and a reset from X followed by a read of `ID` on the same netlist in Icarus, outside CI |
| `make xcheck` | the `ht_top` ports of each run of `XCHECK_RUNS` (default `both_errors` and `smoke` on both builds) recorded in Verilator and replayed in Icarus on a generic Yosys netlist of its build from X, with every valid, ready, `o_irq` and clock-gate enable known after reset and every output equal to the RTL where it is checked, and a pass or fail line per run |
| `make power` | OpenSTA `report_power` of the full netlist of `make synth` with the activity of `target36` from an RTL simulation, outside CI |
| `make gate-use` | the clock edges that every clock gate lets through over one top-level test (`GATE_USE_TEST`, default `target36`), and those in which one of its flops takes a new value, outside CI |
| `make bler` | block error rate, neighbour-RNTI false detection, noise detection and abort depth of the bit-exact reference model against a NumPy floating-point CA-SCL decoder at list size 8, QPSK over AWGN, about 10 minutes on 3 cores, outside CI |
| `make crosscheck` | code construction compared with sionna-no-rt, outside CI |

A zero-delay gate simulation can keep X where the logic does not, for example
where a flop feeds both sides of a gate pair that reset forces to 0. The run of
`make gates` from X therefore sets a flop that is still unknown after an edge in
reset, but only if `dv/gates/reset_proof.py` has proven with Yosys `sat` that
this edge gives it one value from every state and every input. Every other flop
stays X, so a register without reset still fails the check once its X reaches
a control output. The pass line
names the flops that were set this way and counts the flops still unknown after
reset.

`make gates-top` runs its tests in Verilator, because Icarus 13 does not compile
the top-level testbench and the reference model (unpacked structs, `inside` and
unpacked array parameters are not supported). Verilator has no model of the
cell library, so Yosys flattens the cells into plain logic from the functions in
the slow-corner Liberty files. The clock gate (`ICGx1_ASAP7_75t_R`) and the two
RAM macros have no function there and keep models from `dv/gates`. The test
build swaps `ht_top` for the netlist with the define `HT_NETLIST`. The reset
check from X runs in Icarus on the netlist of the flow with the Verilog models
of the ASAP7 cells, because Verilator has no X state. On the full netlist the
flattening needs about 10 GB of memory and the Verilator build about 11 GB, and
the last run from a clean build directory took 19 minutes with 4 compile jobs.
`GATES_TOP_TESTS` holds `smoke` alone, which finds DCIs at two payload sizes
(A = 40 at level 2 and A = 70 at level 8) among candidates of A = 20 to 70.

## Layout

The full design (its cell count of `make synth` is under Measured results) is
far past the 40,000 cells up to which a block is laid out whole, so `make pnr`
lays out one unit at a time from the same `syn/config.mk` and
`syn/constraint.sdc`. The check in `syn/pnr/check_pnr.py` passes a unit when every signal net has a wire, the
detailed router leaves no violation (its metrics and `5_route_drc.rpt` must
agree), and setup and hold slack are not negative at the slow (WC) and fast
(BC) corners with extracted parasitics. A path between two units laid out
apart is timed in two parts, so the output delay of the driver and the input
delay of the receiver must add up to the clock period. Every port gets half the
period, except the connections listed in `syn/budgets.tcl`, whose driver is a
flop directly at its port and keeps a share of 0.2 of the period. The reset input of `ht_bus`, which gates every ready and valid of its ports,
arrives at 0.2 of the period (an `input_budget` row of the table), because the
interface manual asks for `i_rst_n` from a flop on the clock. Every other unit
takes the reset at half the period, which is later. The check
refuses a unit when a port's maximum delay in the final SDC of the flow
(`6_final.sdc`) differs from what the defaults and the table give it, when a
row of the table names a port that the unit lacks, or when the two budgets of a
row add up to less than the period. A missing report or line fails it. A
unit past 40,000 cells is laid out at a reduced size, which reads a copy of
`rtl/ht_pkg.sv` in the unit's build folder (`build/syn_<unit>_<size>`).
`PNR_SIZE=reduced` sets PE 16 and NMAX 256, and `PNR_SIZE=small` sets PE 8 and
NMAX 128, the smallest NMAX that carries a level-1 code. LIST stays 8 at both.
`ht_frozen` and `ht_ratercv` are laid out at the small size, where a run ends
within about two hours here, and `ht_scllane` and `ht_sclseq` at the reduced
size. Their cell counts are in the tables below.
`ht_frozen` streams the positions below NMAX of the 512-entry reliability
sequence in sequence order, and `ht_ratercv` writes its sub-block runs for every
N from 128 up to NMAX. `make test` runs both units at the small size as well
(`unit.frozen_small`, `unit.ratercv_small`), and the core testbench too
(`unit.sclcore_small`), with the codes whose mother code fits NMAX. No
top-level test runs at a reduced size. `ht_sclcore` is laid out unit by unit: `ht_scllane` (at the
reduced size), `ht_sclpay`, `ht_sclrank`, `ht_sclseq` and `ht_sclline` are units
of their own, and `ht_sclnode` and `ht_sclcore` are parents that hold them as
hard blocks.

`make pnr PNR_TOP=ht_sclnode` first runs `make pnr` on each child
(`ht_sclrank`) in the child's own build folder, at the parent's size, and
writes the child's abstract from its final layout with the flow's
`generate_abstract`: a LEF view of its pins and occupied layers, a Liberty
timing model at each corner and the number of flops on its clock port, which
`make synth` adds to the clock gate that drives the block. The parent is read
without the children's source, so the slang front end takes each child from its
slow-corner model as a black box, and the macro placer places the blocks in the
parent's floorplan. A unit that is a block is routed on M2 to M5 under the
flow's block power grid, whose pins are on M5, and a parent's grid adds a core
ring (2 µm core margin) and M6 stripes that cross the blocks and reach their
power pins. `ht_sclcore` takes `ht_scllane`, `ht_sclpay`, `ht_sclseq`,
`ht_sclline` and the eight `ht_sclrank` as blocks and keeps the logic of
`ht_sclnode` itself, because a block holds no blocks. The check of a parent
fails unless every block passed its own check, its abstract was written from
`6_final`, and the abstract occupies no layer above M5. `BLOCK_STAGE=3_place`
takes each block only to that stage for a trial of the parent, which its check
then fails, and `FLAT=1` synthesizes a parent whole in
`build/syn_<unit>[_<size>]_flat`.

Every die is square. Its size comes from a utilization of 30%
(`CORE_UTILIZATION_BASE` in `syn/config.mk`) unless the unit's ports need a
longer edge. The pin placer puts one pin on every second M4 track of the left
and right edges and every second M5 track of the top and bottom edges, both at
a 48 nm pitch, which is about 10.4 pins per micron of perimeter. After synthesis
`make pnr` runs `syn/pnr/pin_die.tcl`, which counts the port bits and the cell
and macro area of the netlist. When the utilization die has fewer places than
the port bits plus 20%, the script writes a larger square die to `pin_die.mk` in
the unit's build folder, and the utilization drops. The spare places let the pin
placer put each pin on the part of the edge nearest its cells. Of the units in
the table only `ht_scllane` needs the larger die (5,399 port bits, a 158 µm
die). Every other unit has at least three times the places its port bits need,
so its die is sized by utilization alone. A parent's die is sized from its
blocks instead. Each block counts at its own footprint widened by half of
`MACRO_PLACE_CHANNEL` (10 µm) on every side, the parent's own cells fill the
rest at 30%, and the die grows further only for the port bits.
`make -C syn stage TOP=<unit> STAGE=<stage>` runs the flow up to one of its
stages, such as `3_3_place_gp`.

Each unit synthesized alone with the present constraints and RTL gives the
slack below at the slow corner before placement (`make synth TOP=<unit>`, with
`PNR_SIZE` at the size of the layout table and `FLAT=1` for `ht_sclnode`). Every
run kept as many flops behind each clock gate as its `FLOPS` value. A path from
an input straight to an output is counted under both inputs and outputs.

| Unit | Size | Cells | Register to register | From inputs | To outputs | Failing endpoints |
|---|---|---|---|---|---|---|
| `ht_bus` | full | 28,506 | +866.8 ps | +470.6 ps | +484.7 ps | 0 |
| `ht_search` | full | 36,477 | +890.6 ps | +348.0 ps | +299.7 ps | 0 |
| `ht_ccecache` | full | 8,905 | +1,046.8 ps | +607.5 ps | +508.4 ps | 0 |
| `ht_ratercv` | small | 38,217 | +975.3 ps | +358.0 ps | +458.4 ps | 0 |
| `ht_frozen` | small | 28,136 | +1,002.7 ps | +16.3 ps | +16.3 ps | 0 |
| `ht_pmsort` | full | 12,872 | +762.2 ps | +114.9 ps | +248.4 ps | 0 |
| `ht_crcsel` | full | 39,045 | +730.4 ps | +276.7 ps | +248.5 ps | 0 |
| `ht_scllane` | reduced | 21,284 | +769.6 ps | +19.4 ps | +17.6 ps | 0 |
| `ht_sclpay` | full | 31,156 | +1,328.2 ps | +210.6 ps | +210.6 ps | 0 |
| `ht_sclrank` | full | 5,135 | +780.1 ps | +615.0 ps | +415.8 ps | 0 |
| `ht_sclseq` | reduced | 4,318 | +1,159.6 ps | +196.2 ps | +196.2 ps | 0 |
| `ht_sclline` | full | 3,893 | +716.2 ps | +245.2 ps | +592.3 ps | 0 |
| `ht_sclnode` | full, flat | 60,619 | +773.0 ps | +374.5 ps | +736.8 ps | 0 |

Only the `ht_bus`, `ht_pmsort`, `ht_ccecache`, `ht_search`, `ht_sclseq`,
`ht_sclrank` and `ht_sclline` rows of the layout table below ran on the present
RTL and constraints. The `ht_ratercv` row gives synthesis figures, and every other row
is the latest run of its unit, made with port budgets of 0.3 of the period
outside each port, which the check refuses (see Known issues).

Cells and cell area are those of the final layout without tap and filler cells
for a unit that was laid out, and those of `make synth TOP=<unit>` (with
`PNR_SIZE=reduced` where the size says so) for the others. The utilization is
that of the placed core. Each layout ran beside at most one other layout with
2 to 5 threads, except `ht_crcsel`, which ran alone with 7, and `ht_bus`, which
ran beside no other layout with 8.

| Unit | Size | Cells | Cell / macro area | Utilization | Setup WC / BC | Hold WC / BC | Router violations after each pass | Result | Make target |
|---|---|---|---|---|---|---|---|---|---|
| `ht_bus` | full | 29,088 | 4,242 / 351 µm² | 31.9% | +174.1 / +388.7 ps | +78.7 / +23.4 ps | 6,160, 473, 118, 0 | passed on the present constraints, with `i_rst_n` at 0.2 of the period from `syn/budgets.tcl`, in 20 minutes with 8 threads, at 12.7 GB | `make pnr` |
| `ht_pmsort` | full | 12,522 | 1,610 µm² / none | 30.5% | +49.5 / +188.5 ps | +104.4 / +51.7 ps | 4,569, 1,037, 949, 29, 1, 1, 0 | passed on the present constraints, with its seven selection outputs at 0.2 of the period from `syn/budgets.tcl`, in 54 minutes with 3 threads beside a CI run | `make pnr PNR_TOP=ht_pmsort` |
| `ht_ccecache` | full | 9,285 | 1,234 / 1,405 µm² | 31.2% | +110.5 / +503.3 ps | +103.4 / +29.8 ps | 1,756, 131, 24, 2, 2, 0 | passed on the present constraints, in 24 minutes with 4 threads | `make pnr PNR_TOP=ht_ccecache` |
| `ht_search` | full | 39,649 | 5,725 / 1,405 µm² | 32.4% | +65.3 / +392.5 ps | +100.6 / +39.3 ps | 9,663, 1,308, 664, 15, 0 | passed on the present constraints, with `i_result` at 0.2 of the period from `syn/budgets.tcl`, in 2 hours 48 minutes with 4 threads beside two smaller layouts and test builds, at 15.4 GB | `make pnr PNR_TOP=ht_search` |
| `ht_crcsel` | full | 37,260 | 4,561 µm² / none | 30% | +182.3 / +814.1 ps | +101.8 / +50.1 ps | 16,088, 3,332, 2,817, 76, 3, 3, 0 | passed, on the RTL before its batch stages were gated (39,045 cells at synthesis on the present RTL) | `make pnr PNR_TOP=ht_crcsel` |
| `ht_frozen` | small (PE 8, NMAX 128) | 26,302 (47,950 at full size on the present RTL) | 3,759 µm² / none | 32% | +286.0 / +456.3 ps | +98.5 / +49.2 ps | 7,354, 1,080, 735, 18, 1, 1, 0 | passed, on the RTL before the reset of its control state and the move of its node classifier into `ht_frozen_class` | `make pnr PNR_TOP=ht_frozen PNR_SIZE=small` |
| `ht_ratercv` | small (PE 8, NMAX 128) | 38,217 before placement (60,708 reduced before the finer clock gates) | 4,386 µm² / none before placement | | | | | not run | `make pnr PNR_TOP=ht_ratercv PNR_SIZE=small` |
| `ht_scllane` (8 in the core) | reduced (PE 16, NMAX 256) | 21,284 before placement (60,362 at full size) | 2,696 µm² / none before placement | 11.1% (158 µm die for 5,399 port bits) | −429.4 ps WC after clock tree synthesis, 141 failing endpoints (worst `o_leaf[1]`) | | | on the present constraints the run passed floorplan, placement and clock tree synthesis and was stopped in timing repair after global routing, before detailed routing, so it is no finished run | `make pnr PNR_TOP=ht_scllane PNR_SIZE=reduced` |
| `ht_sclpay` | full (no PE or NMAX) | 31,156 before placement | | | | | 26,935 at 80% of the first pass | the first run as a block (M2 to M5) was stopped by the kernel for lack of memory in detailed routing at 12.0 GB, while other builds shared the machine, so it is no finished run | `make pnr PNR_TOP=ht_sclpay` |
| `ht_sclrank` (8 in `ht_sclnode` and `ht_sclcore`) | full (no PE or NMAX) | 5,012 | 610 µm² / none | 30.6% | +250.0 / +566.7 ps | +110.2 / +54.0 ps | 2,068, 418, 334, 5, 0 | passed on the present constraints as a block (M2 to M5), worst `o_mag[5]` leaving the block 619.5 ps after the clock, in 1 hour 16 minutes with 2 threads beside another layout and test builds, at 2.7 GB | `make pnr PNR_TOP=ht_sclrank` |
| `ht_sclseq` | reduced (PE 16, NMAX 256) | 4,252 | 522 µm² / none | 31.1% | +51.0 / +332.0 ps | +102.8 / +49.8 ps | 1,169, 127, 79, 3, 3, 0 | passed on the present constraints as a block (M2 to M5), with `i_n_log` at 0.2 of the period from `syn/budgets.tcl`, in 22 minutes with 3 threads beside the `ht_sclrank` run | `make pnr PNR_TOP=ht_sclseq PNR_SIZE=reduced` |
| `ht_sclline` | full | 3,940 | 499 µm² / none | 31.5% | +333.3 / +623.8 ps | +111.4 / +54.5 ps | 513, 35, 6, 0 | passed on the present constraints as a block (M2 to M5), with `i_mu` at 0.2 of the period from `syn/budgets.tcl`, in 42 minutes with 2 threads beside another layout, at 2.0 GB | `make pnr PNR_TOP=ht_sclline` |
| `ht_sclnode` with 8 `ht_sclrank` blocks | full | 20,521 and 8 blocks before placement (55,216 flat) | 2,341 / 16,180 µm² before placement | 57.9% with the blocks, 183 µm die | −43.2 ps WC after global placement, before timing repair | | | synthesis, floorplan, macro placement, power grid, pin placement and global placement passed on the block-sized die (overflow 0.0995); not run further | `make -C syn stage TOP=ht_sclnode STAGE=3_3_place_gp` |
| `ht_sclcore` with `ht_sclpath`, the logic of `ht_sclnode` and 19 blocks | reduced (PE 16, NMAX 256) | 32,963 and 19 blocks before placement (263,546 flat) | 3,795 / 105,904 µm² before placement | | | | | synthesis (+244.9 ps before placement) and floorplan passed on abstracts of the blocks from `2_floorplan` | `make pnr PNR_TOP=ht_sclcore PNR_SIZE=reduced` |

The router converges on its own. Its violations are end-of-line keep-out,
shorts and end-of-line and metal spacing, nearly all on M2 and M3 (in the first
finished run of `ht_bus`, 2,823 of the 5,699 after the first pass are end-of-line
keep-out on M2 and 885 are rechecks on M2), and they fall with each pass until
none is left. Detailed routing of `ht_bus` took 26 to 29 minutes and peaked at
11.2 GB, that of `ht_pmsort` 31 minutes at 6.0 GB, and that of `ht_search`
about 45 minutes at 14.4 GB. Beside another layout and test builds, detailed
routing of `ht_pmsort` took 61 minutes at 5.6 GB with 3 threads and that of
`ht_frozen` (small) 59 minutes at 10.3 GB with 4, in a layout of 1 hour 44
minutes. The router of `ht_crcsel` converges more slowly
(2,817 violations after its third pass, 76 after its fourth) and took 1 hour 43
minutes at 15.7 GB, beside test builds. Earlier runs that were stopped with
violations left had shared the machine with other builds, which slowed each pass
to 30 minutes or more. The router reports the place of a violation only in its
final `5_route_drc.rpt`, which is empty for every unit that passed. No run
logged a pin without access points (DRT-0073), and global routing ended with no
overflow.

`syn/config.mk` repairs hold to 50 ps (`HOLD_SLACK_MARGIN`). Without that
margin `ht_bus` met hold after global route and missed it with the extracted
parasitics of the routed nets, by -14.3 ps at WC and -25.5 ps at BC on 32 and 33
endpoints, all of them data pins of the job-queue RAM macro
(`fakeram7_256x32`), whose library hold time is 50 ps and whose clock arrives
through the tree about 28 ps after the flops that drive them. The macro halo is
2 µm, because at 5 µm the 84 µm tall RAM of `ht_ccecache` does not fit its core
(MPL-0006).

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
(`base.*`), with the default line words unless a row says otherwise.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| cycles of the 36-candidate job, default / base build | at most 22,000 | 8,857 / 8,059 | `make test` (`target36`) |
| mean fraction of flops enabled per cycle over the 36-candidate job, default / base build | under 25% | 14.23% / 14.62% | `make test` (`enable_fraction`) |
| mean depth at abort on the noise-only job (sigma 1.0 per coded bit, LLR scale 8, 48 candidates of every level), default / base build | under 40% of the information bits at every level | 17.2% / 9.3%; levels 1, 2, 4, 8, 16: 26.3, 11.2, 20.6, 1.3, 6.3% / 16.0, 3.8, 9.9, 1.3, 6.3% | `make test` (`abort_depth`) |
| mean depth at abort on the 34 noise candidates of the 36-candidate job (sigma 0.5, LLR scale 8), default / base build | under 40% at every level | 34.4% / 26.4%; level 1: 62.2% / 60.0% (missed); levels 2 to 16: 1.0 to 16.7% / 1.0 to 18.1% | `make test` (`abort_depth36`, level 1 in `abort_depth36_level1`) |
| noise-only candidates detected in those runs | none | 0 | `make test` (`abort_depth`, `abort_depth36`) |
| CCEs fetched for the 36-candidate job, with / without cache | each CCE once with the cache | 42 / 124 | `make test` (`cce_fetch_count`) |
| cycles of the 48-candidate bound job against the job bound, default / base build | within the bound | 60,166 of 479,641 / 38,592 of 362,921 | `make test` (`bound48`) |
| Es/N0 gap to floating-point CA-SCL at 1% BLER, A = 40 at level 4, adaptive list / list 8 alone, with the line words in force at each Es/N0 | at most 0.2 dB | 0.150 / 0.111 dB | `make bler` |
| Es/N0 gap to floating-point CA-SCL at 1% BLER, A = 60 at level 8, adaptive list / list 8 alone, same | at most 0.2 dB | 0.089 / 0.081 dB | `make bler` |
| frames for a one-bit-neighbour RNTI reported found, A = 40 at level 4 / A = 60 at level 8 | not above the floating-point decoder | 11 / 0 of 12,500 (floating point 136 / 9) | `make bler` |
| noise-only candidates reported found, every level, at the BLER operating points / at the SNR of the 36-candidate job | none | 0 of 20,000 / 0 of 20,000 | `make bler` |
| noiseless one-bit-neighbour DCIs reported found, every RNTI bit and level | none | 0 of 2,560 | `make bler` |
| mean depth at abort on noise at the BLER operating points with the low-SNR words, levels 1 to 16, adaptive list / list 8 alone | reported, not targeted | 48.9 to 68.5% / 42.0 to 72.3% | `make bler` |
| mean depth at abort on noise at the SNR of the 36-candidate job with the default words, adaptive list / list 8 alone | under 40% at every level | levels 2 to 16: 4.2 to 22.5% / 4.1 to 11.9%; level 1: 56.2% / 47.5% (missed); mean 23.3% / 15.6% | `make bler` |
| DCIs at the SNR of the 36-candidate job lost to the default words, adaptive list / list 8 alone | none | 0 / 0 of 10,000 | `make bler` |
| lines / branches of `rtl/` covered, default build | at least 90% each | 91.8% / 95.9% (1,384 of 1,508 / 969 of 1,010), every cover point hit | `make coverage` |
| formal checks | every check passes | 47 of 47 passed in the last full run (34 proofs, 9 covers, 1 bounded check, 3 structural), run with 2 jobs beside two layout runs; the slowest record-order lemma, `order.lasts`, closed in 29 s of its 240 s limit, and the pass bound at N = 64, `decode64.pass`, in 34 s of its 600 s limit | `make formal` |
| mutants killed or proved equivalent | every row but at most two waivers | 47 rows: 37 killed (M27 by an eqy search), 8 proved equivalent by eqy, 2 waived (M03, M17) | `make mutants` |
| cells, full design before placement | | 792,153 | `make synth` |
| flip-flops / clock gates / flops behind the gates | | 83,934 / 308 / 72,913; every gate equal to its `FLOPS` value | `make synth` |
| cell area / macro area | | 100,432 µm² / 3,160 µm² | `make synth` |
| worst setup slack at 1,739 ps, slow corner, before placement, full design, register to register / from inputs / to outputs (half the period outside each port) | no negative slack | +514.0 / +531.2 / +483.2 ps, no failing endpoint | `make synth` |
| worst setup slack of the flattened core at the reduced size (PE 16, NMAX 256, 263,546 cells) / small size (PE 8, NMAX 128, 182,720 cells), register to register / from inputs / to outputs, with the earlier port budgets of 0.3 of the period outside each port | no negative slack | +367 / +38 / +325 ps; +372 / +20 / +328 ps; no failing endpoint, every gate equal to its `FLOPS` value | `make synth TOP=ht_sclcore PNR_SIZE=reduced FLAT=1`, `PNR_SIZE=small` |
| slack of the hard decision of a repetition node below PE 32, where its running sum and compare share a register stage, reduced / small size | no negative slack | at least +367 / +372 ps, the worst register-to-register slack of those runs | same targets |
| full netlist of `make synth`, `smoke` in Verilator from a random state, every record checked by the reference model | passes | passes (2.4 s of simulation) | `make gates-top` |
| full netlist of `make synth`, reset from X in Icarus | every valid, ready and `o_irq` known and low in reset and known for 64 cycles after it, `ID` read in the first cycle | met (46.3 s of simulation) | `make gates-top` |
| generic Yosys netlist of each build replayed in Icarus from X: `smoke` (N 128, 256 and 512; 2,848 / 2,680 cycles) and `both_errors` (a read error, record writes answered with an error, job errors, metric-line and CRC aborts, reruns at list 8 and a second job; 7,790 / 9,916 cycles), default / base build | every valid, ready, `o_irq` and clock-gate enable known after reset, every output equal to the RTL where it is checked | met in all four runs | `make xcheck` |
| `ht_bus` netlist replay of `target36` in Icarus (9,319 cycles, 10 in reset), on the netlist of `make synth TOP=ht_bus` (28,506 cells, 5,374 flops, worst slack +470.6 ps, +866.8 ps register to register), which `make pnr` synthesizes the same way | control outputs known after reset from X, every output equal to the RTL from a random state | met from a random state of every flop and from X. The proof finds 717 of the 5,374 flops fixed by one edge in reset, and the run from X sets one of them (`u_wrm.pos_r[4]`), which the simulation left unknown at the first reset edge. 4,358 flops without a reset value stay unknown after reset (4 minutes for the whole target with `JOBS=2`) | `make gates` |
| power of the full design before placement over the 36-candidate job (8,857 cycles), slow / fast corner | reported, not targeted | 20.25 / 27.79 mW | `make power` |
| energy of that job, slow / fast corner | reported, not targeted | 311.8 / 428.1 nJ | `make power` |

The layout figures of `make pnr` are in the table of the Layout section.

The BLER figures come from the bit-exact reference model on 10,000 frames per
Es/N0 step, five steps per point. The test suite shows that the model and the
RTL agree record for record on the same LLRs. The default line words and the
low-SNR words of `doc/interface.rst` were chosen by `dv/bler/line_study.py`,
which replays every candidate word on check-point traces of the model taken
with open lines.

A full synthesis took 40 minutes here at 3.7 GB beside a CI run, `make gates-top`
19 minutes at 11.1 GB and `make power` 5 minutes at 3.8 GB beside each other.

The power figures come from the unplaced netlist, so nets carry pin capacitance
only and there is no clock tree, which understates switching power. The
activity is a SAIF of the RTL simulation from the doorbell to the end of the
job, mapped onto the netlist by register name. It sets the clock pins of all
83,934 flops and the outputs of 83,885 of them, and OpenSTA propagates the
rest. In a mean cycle of that job 14.23% of the flops are clocked.

## Known issues

Failing tests run in `make test` and are listed with their reasons in
`dv/tests/known_issues.txt`. A formal check that does not close would be listed
there too and reported by `make formal` without failing it; none is listed now.

| Issue | Reason |
|---|---|
| Mean depth at abort on level-1 noise at the SNR of the 36-candidate job is 62.2% / 60.0% of the information bits (`abort_depth36_level1`, default / base build) and 56.2% / 47.5% in `make bler`, against under 40% at every level; the job's mean over its noise candidates (34.4% / 26.4%) and the noise-only job (`abort_depth`) meet it | a level-1 code (N 128, K 63 to 84 of E 108) has too few frozen leaves before its CRC bits; every line form of the line study that ends level-1 noise passes earlier loses level-1 DCIs at that SNR, so the level-1 defaults keep the DCIs and the noise passes run to their CRC aborts |
| On the present RTL and constraints `make pnr` has passed `ht_bus`, `ht_pmsort`, `ht_ccecache`, `ht_search`, `ht_sclseq` (reduced), `ht_sclrank` and `ht_sclline` only; `ht_crcsel` and `ht_frozen` (small) passed with the earlier budgets of 0.3 of the period outside each port, which the check now refuses, and on RTL that has changed since (the clock gates of the `ht_crcsel` batch stages, the reset of control state), and the requirements ask for every unit in a release | every unit's constraints changed with the budgets, and a layout takes 20 minutes to 2 1/4 hours here, with at most two at once within the machine's memory (a detailed router peaks at 10 to 16 GB) and none beside a full synthesis or `make gates-top`; `ht_ratercv` has not been run, `ht_sclpay` and `ht_scllane` have the issues below, and the parents `ht_sclnode` and `ht_sclcore` have not been laid out in full |
| `ht_sclnode` and `ht_sclcore` have not been laid out in full | `ht_sclcore` has run through floorplan on abstracts of its blocks from `2_floorplan`, on the RTL before the finer clock gates and not with the block-sized die, and every block must first pass `make pnr` with the block settings (routing on M2 to M5), which `ht_sclpay` and `ht_scllane` have not |
| The first `ht_sclpay` run as a block (routing on M2 to M5) had 26,935 violations at 80% of the first detailed-routing pass and had grown to 12.0 GB when the kernel stopped it for lack of memory | other builds shared the machine, so the run did not finish and counts as no attempt; a run alone, or a block with more routing layers under a higher parent grid, has not been tried |
| `ht_scllane` is under 40,000 cells only at the reduced size (21,284; 60,362 at full size), and its 5,399 port bits need a die of 158 µm (11.1% utilization) from `syn/pnr/pin_die.tcl`, where 30% utilization gives 97 µm with 3,972 pin places; on that die pin placement passes, and the first full run, with the flow before the block settings, reached detailed routing (7,195 violations after the first pass) and was stopped before it ended | each lane selects its own operands from every lane's copy and its parent's partial sums, so its ports carry every copy's rows; on the present constraints, after clock tree synthesis, its register-to-output paths miss setup by up to 429.4 ps at WC on 141 endpoints, because the clock reaches its ungated flops about 366 ps after `i_clk`: the flow's clock tree puts eight delay buffers (about 256 ps) ahead of the tree of those flops to balance it with the deeper trees behind the clock gates, and the output budget of half the period does not allow for that latency. The same buffers appear in the `ht_bus` layout, which passed. Neither a latency-aware output budget nor a clock tree without that balancing has been tried |
| `ht_ratercv` has not been laid out, and at the small size (PE 8, NMAX 128) it has 38,217 cells before placement (`make synth TOP=ht_ratercv PNR_SIZE=small`), 1,783 below the 40,000 up to which a unit is laid out | at NMAX 256 every bank entry compares the runs of both N 256 and N 128 (60,708 cells), and NMAX 128 is the smallest size; buffering and hold repair in layout may take it past 40,000 |
| The duplicate check of `ht_search_ret` reads the reorder store once for every earlier found record of the job whose RNTI index, A, CCE overlap and 24-bit payload signature match, lowest first, until a payload matches in full, so it is a loop that searches a RAM | it takes one read unless two different payloads share a signature (`dup_signature`), and at most 47 reads or 193 cycles a record, inside the retirement bound; an exact check in a fixed number of cycles needs every found payload in flops, about 3,500 more flops and 20,000 more cells in `ht_search`, and any shorter signature lets different payloads collide |
| The input paths of the SC core from `i_upd_parent` kept little margin at synthesis with the earlier port budgets of 0.3 of the period: +38 ps at the reduced size and +20 ps at the small size in the flattened core | the flattened core has not been synthesized with the present constraints, where `i_upd_parent` arrives at 0.2 of the period; a fork register in `ht_sclpath` took the partial sums and payload off this path, and the rest still runs through a chain of about 16 buffers into the fork penalty of `ht_sclnode`, the step copy select and the pointer table; selecting a penalty computed ahead of the answer has not been tried |
| Some registers that are always loaded before they are read are not reset: the request and check registers of `ht_bus_queue` (`check_*_r`, `req_*_r`, `merged_r`, `rsv_sum_r`, `hdr_r`), the write and read registers of `ht_bus_regs` (`wr_value_r`, `rd_*_r`, `awaddr_r`, `wstrb_r`) and `wlast_r` and `beat_addr_r` of `ht_bus_wrm`, and small tables stay in flops outside a wrapper (the descriptor FIFO of `ht_bus_rdm`, the burst table of `ht_bus_wrm`, the per-slot tables of `ht_bus_queue`) | every one is written before its first read after reset, which the top-level tests and the `regs`, `rdm`, `wrm` and `order` proofs check; the record and statistics queues of the write master are behind `ht_regfile` |
| The formal job bound is proved share by share at reduced sizes | the pass bound is proved at N = 32 and 64 and taken by hand from the proved step cycles at full size, where the simulations check it on every pass; the job start, the recovery and table build after the last chunk and the shares of a bus-error candidate are allowances that are not proved; the burst, ring and error checks of both masters, the result gate and the record order through retirement and the write master are proved by induction (`doc/formal.rst`) |
| Before placement `ht_frozen` (small) keeps +16.3 ps from `i_rd_bank` to `o_crc_init` and `ht_scllane` (reduced) +19.4 / +17.6 ps from inputs / to outputs | margins this thin may go negative in layout; the layouts of these units on the present constraints have not been run |
| The port-budget check of `make pnr` reads the final SDC of the unit, so it sees only ports that carry a delay there, and it cannot confirm that a row of `syn/budgets.tcl` naming a block pin of a parent (such as `u_line/i_mu`) names a pin that exists | `syn/constraint.sdc` puts a delay on every input and output, and a row that names a port the unit lacks stops the SDC with an error |
| `ring_rd_race` fails a refused `RING_RD` write only when the record landed more than one cycle before the write was presented, so it does not check the exact cycle of the rule at the ports in `doc/interface.rst` | the test was written before that rule was stated at the ports and has not been tightened |
| `make xcheck` replays `smoke` and `both_errors` on both builds, and in them some registers that are loaded before use still hold X while unused: role entries of `ht_frozen` past K and the registers they reach in `ht_sclseq`, `ht_pmsort` and `ht_crcsel`, the frozen-bit and node-class registers of a bank not yet built, the job-table stages of `ht_search_order` in bubbles, the key registers of `ht_search_ret` and old bank rows in `ht_ratercv` | no output or clock-gate enable goes unknown in those runs or in 12 other tests of the default build replayed by hand (`levels`, `ratematch`, `target36`, `bus_error`, `overlap`, `reset_mid_job`, `jobs2`, `llr_min`, `reset_first_access`, `rand_init`, `write_error`, `cached_bus_error`); X on read data makes the AXI valids and many clock-gate enables unknown, as the LLRs decide when a pass ends, so a memory that returns X is not covered |
| The run of `make gates` from X checks control outputs only, so a flop whose reset is missing fails it only when its X reaches a valid, ready or `o_irq` within `target36`. With the reset gate of `u_wrm.lap_r` tied off in a copy of the netlist, the proof dropped that flop and the run left it unknown, but `make gates` still passed; with the same fault on `u_wrm.awvalid_r` it failed | in `target36` the X of `lap_r` reaches no control output; the proof's list of flops fixed in reset (`build/gates/reset_proof/values.txt`) has not been compared with the registers that the RTL resets |
