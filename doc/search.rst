Houting-SCL search unit
=======================

``ht_search`` takes the candidate list of a job from ``ht_bus``, decodes the
candidates in window order through the loads, rate recovery, table build and
decoding passes, and hands one record per candidate back to ``ht_bus`` in job
order. Results enter a reorder store, where duplicates are found as the
records retire. The unit also drives the clock enables of the path lanes, the
PE groups and both LLR and table banks.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``ht_search_order``
     - two job tables, window order, configuration check, code parameters
   * - ``ht_search_seq``
     - load issue, cache job start, bank slots, recovery, build and pass
       handoffs, result merge, clock enables
   * - ``ht_search_ret``
     - reorder store, compare table, retirement, duplicate check, records and
       job statistics
   * - ``ht_search_lowest``
     - lowest set bit of a vector, searched in groups of eight
   * - ``ht_search``
     - wiring only

Job tables
----------

The unit holds two job tables, each with 48 candidate words and the job
header, so the words of the next job are taken while the current job is
decoded. ``o_job_req`` is registered and is high while the table to be filled
next is free. After ``i_job_start`` it stays high only when the other table is
free as well. A table is freed when the last record of its job has retired
(``o_retired`` of ``ht_search_ret``), not when its last result is stored.
Retirement admits a result by the one-bit table tag, so a table refilled while
its job still retires would let a result of the new job overwrite a slot that
has yet to retire.

Candidate order
---------------

The window of a candidate is ``first_cce[7:4]``. Each cycle the lowest window
that still holds a pending candidate of the current job is found and
registered. In the next cycle the pending candidates of that window form a
match vector, and a priority encoder picks the one with the lowest index. The
registered window lags the pending set by one cycle, so the last pick of a
window is followed by one idle cycle. Windows are taken in increasing order and
candidates in job order inside a window. The picks of a job end before those of
the next job begin.

A picked candidate passes four registered stages: word read, configuration
check with ``K = A + 24``, the mother code size and the rate-matching mode. The
last two use ``mother_n_log`` and ``rm_mode`` of the package with ``E = 108 L``
as a constant of each level, so each stage holds one small compare. A candidate
is a configuration error when any of the following holds, and it is then not
decoded:

* ``A`` is below 12 or above 96,
* the level is not 1, 2, 4, 8 or 16,
* ``A + 24`` is above ``108 L``,
* ``first_cce + L - 1`` is above 255.

Candidate pipeline
------------------

A decodable candidate waits in one register while its load is issued
(``o_load_base`` from the job header, ``o_load_cce`` = first CCE,
``o_load_count`` = ``L``). Ahead of the first load of every job that has a
decodable candidate, ``o_cache_job_start`` is pulsed for one cycle, and that
load is offered in the next cycle at the earliest. At most two loads are
outstanding between their load handshake and the done handshake of their
recovery, one in recovery and one waiting for a bank.

A loaded candidate moves to the next bank slot when that slot is free. The two
slots are used alternately, and slot ``b`` owns LLR bank ``b`` and table bank
``b``. Recovery starts, build starts and passes are each issued in slot order,
so recovery starts follow the load order. The recovery and the build of a slot
are started independently, each as soon as the other unit is ready. A pass is
issued when both have completed, the decoder is idle and the slot is next in
order. Only one pass is outstanding. The list size and line of each pass are
set by the adaptive list below.

.. list-table::
   :header-rows: 1

   * - Slot event
     - Condition
   * - filled
     - candidate loaded, slot free
   * - recovery start (``o_rc_*``, bank ``b``)
     - slot filled, earlier slots started
   * - build start (``o_build_*``, bank ``b``)
     - slot filled, earlier slots started
   * - pass (``o_pass_*``, bank ``b``)
     - recovery and build done, no bus error, decoder idle; ``mu`` of the
       recovery done handshake, kept with the slot, goes with every pass
   * - rerun (``o_pass_*``, bank ``b``)
     - result handshake of its list-2 pass with a rerun due
   * - bus-error record
     - recovery and build done, recovery done with ``i_rc_done_error``
   * - released
     - result handshake of its last pass, or bus-error record taken

The done handshakes of recovery and build are always accepted
(``o_rc_done_ready`` and ``o_build_done_ready`` are high from the second cycle
after reset). A slot is released only after the result of its last pass, so a
bank is never written while it is decoded, and a rerun reads the LLRs and
tables of its first pass.

Adaptive list
-------------

With ``ADAPTIVE_EN = 1`` the first pass of a candidate runs at list size 2
(``list8`` = 0) with the list-2 line of its level and the rerun offset of that
word (``RERUN_UNIT`` times its rerun field), on which the core reports the
rerun test as ``in_line``. Its result decides whether
the candidate is rerun at list size 8 with the list-8 line of its level, on the
same bank slot, as given below. With ``ADAPTIVE_EN = 0`` every candidate has one
pass, at list size 8 with the list-8 line.

A result that starts a rerun writes nothing to the reorder store, so it is
taken as soon as it is offered, even while the previous job still retires. The
rerun is offered in the next cycle, and ``ht_sclcore`` accepts it in that cycle.
The pass order does not advance, and the recovery and build of the other slot go
on while the rerun is decoded.

From the launch of its first pass to the take of its last result, a candidate
spends at most 4 cycles outside its passes with the adaptive list, a rerun
included, and 2 without, not counting cycles in which its result waits for
retirement or for the store port (``a_handoff_bound``).

.. list-table::
   :header-rows: 1

   * - First pass at list size 2
     - Outcome
   * - found
     - final, found
   * - line abort
     - final, not found
   * - not found at the last leaf or CRC abort, ``in_line`` = 1
     - rerun at list size 8
   * - not found at the last leaf or CRC abort, ``in_line`` = 0
     - final, not found

Results
-------

Configuration errors, bus errors and pass results are merged into one write of
the reorder store, in that order of priority, at most one per cycle. A pass
result is taken with ``o_result_ready``. A result of the next job is held where
it is, at the decoder or in the pipeline, until the previous job has retired its
last record, because the duplicate check of a late record still reads the
earlier slots of its own job.

The last pass of a candidate gives a record with status found or not found, the
RNTI index and payload when found, the metric of the result, and the abort flag
set when the result reports a CRC abort or a line abort. The rerun flag is set
when that pass was a rerun.

Reorder store and retirement
----------------------------

The store is a 64 x 128 single-port RAM (``ht_ram_sp``) that holds one record
per candidate index. Writes take the port first and delay a retirement read by
one cycle. Beside the store, a compare table in flops keeps for every slot the
found flag, the RNTI index, ``A``, the first and last CCE and a 24-bit payload
signature, the XOR of the four 24-bit words of the payload.

Records retire in job order. The record of the next index is read when its
result has been written. Meanwhile its compare-table entry is compared in
parallel with the entries of all earlier slots of the job, and a match vector
marks the found slots with the same RNTI index, ``A`` and signature whose CCE
range overlaps. When the record is found, the matching slots are read from the
store in increasing index and their payloads compared in full. The first equal
payload makes the record a duplicate, with bits 5:0 of the payload naming that
candidate and every other payload bit zero. A duplicate keeps the RNTI index,
metric and abort flag of its own pass, and its found flag in the compare table
is cleared, so it is never compared against later records.

A record that needs no full compare reaches ``o_rec_valid`` six cycles after its
result is written, and records follow each other every five cycles. Each full
compare adds four cycles, or three when it finds the duplicate. The output
register lets the next record be read while ``i_rec_ready`` is low.
``o_rec_last`` marks the last record of a job, and ``o_rec_stats`` carries the
job statistics with it and is zero on other records.

.. list-table::
   :header-rows: 1

   * - Statistic
     - Sum over the job
   * - ``passes``
     - decoding passes
   * - ``reruns``
     - passes rerun at list size 8 after a list-2 pass
   * - ``aborts``
     - passes with a CRC abort or a line abort, first passes of a rerun
       included
   * - ``depth``
     - depth reported by the aborted passes

Clock enables
-------------

Every enable is registered, so it is high in the cycle before the clock edge
that it lets through. Each gated group sits behind ``ht_clkgate``.

.. list-table::
   :header-rows: 1

   * - Enable
     - High
     - Combined in the gates with
   * - ``o_lane_gate_en[l]``
     - lanes below the list size of the pass, from the cycle after the pass
       handshake through the first cycle in which its result is offered
     - the write of each group of the lane, while the lane holds a path or at
       the fork that gives it one
   * - ``o_pe_gate_en``
     - all four groups, in the same cycles as lane 0
     - an operand load of a live lane by a step or node read that covers the
       group
   * - ``o_llr_bank_gate_en[b]``
     - from the cycle after the recovery start handshake for bank ``b``
       through the cycle of its done handshake
     - the fill of the bank or a write into the 16-entry slice
   * - ``o_tab_bank_gate_en[b]``
     - from the cycle after the build start handshake for bank ``b`` through
       the cycle of its done handshake
     - the build cycles that write the frozen mask, the roles or the node
       classes

The enables of this unit open a window, and each gate behind them is clocked
only in the cycles of that window in which its own flops are loaded. The gates
of the core are listed in *Decoder core*, section Clock gating, and those of
the banks in *Front end*. During a list-2 pass lanes 2 to 7 are off, and no lane
is clocked while no pass runs. The decoder writes no lane once its result is
offered, so a result held for retirement keeps every lane off. A pass reads
both banks through ports that need no bank clock (the channel read register of
``ht_ratercv`` has its own gate, clocked only when a step at the root stage is
issued and in reset).

Inside the unit the candidate words and the header of each job table, and the
compare table of the reorder store, are clocked only in the cycles that write
them.

.. list-table::
   :header-rows: 1

   * - Gate
     - Flops
     - Enable
   * - ``u_order.g_table[t].u_word_gate``
     - 960
     - candidate word for table ``t``
   * - ``u_order.g_table[t].u_header_gate``
     - 393
     - job start into table ``t``
   * - ``u_ret.u_table_gate``
     - 2,352
     - result written to the store

The flop counts are those of the synthesized netlist. The top bit of the
candidate count in a header is always zero, and the rerun fields of the list-8
line words are never read, so both are dropped. The gated part of the compare
table (RNTI index, ``A``, both CCEs and the signature) has exactly 48 rows of 49
flops, because its rows are written and read through decoded slot numbers. The
found flags are reset and sit outside the gate.

``make gate-use`` counts, for every gate of the block over the job of
``target36`` on the default build (8,857 cycles from the doorbell to the last
write response), the clock edges that the gate lets through and the edges in
which at least one flop behind it takes a new value. The table sums both by
group of gates, each edge weighted by the ``FLOPS`` of its gate, in thousands
of flop-edges. An edge that changes no flop is not always avoidable (a write of
the value already held, or one flop of a gate that changes while the others
keep theirs).

.. list-table:: Use of the clock gates over the 36-candidate job
   :header-rows: 1

   * - Group
     - Gates
     - Flops
     - Enabled
     - With a new value
   * - operand groups of the lanes
     - 32
     - 8,192
     - 1,444
     - 1,389
   * - partial sums of the lanes
     - 72
     - 4,088
     - 1,335
     - 567
   * - recovery pipeline
     - 1
     - 748
     - 1,179
     - 791
   * - table build pipeline
     - 1
     - 1,290
     - 975
     - 882
   * - node decoder: ranks and hard decisions
     - 1
     - 1,536
     - 510
     - 502
   * - node decoder: lane state
     - 1
     - 840
     - 488
     - 307
   * - LLR rows of the lanes
     - 96
     - 32,640
     - 444
     - 422
   * - table banks: frozen mask, CRC start value, ``n``
     - 2
     - 1,080
     - 321
     - 102
   * - payloads
     - 8
     - 768
     - 293
     - 116
   * - LLR bank slices
     - 64
     - 8,192
     - 283
     - 223
   * - CRC batch stages
     - 2
     - 1,321
     - 219
     - 219
   * - table banks: roles
     - 2
     - 1,680
     - 166
     - 15
   * - channel read register
     - 1
     - 1,024
     - 150
     - 125
   * - node sums of the lanes
     - 16
     - 1,646
     - 126
     - 125
   * - node decoder: penalties and information bits
     - 2
     - 256
     - 89
     - 88
   * - compare table
     - 1
     - 2,352
     - 85
     - 85
   * - table banks: node classes
     - 2
     - 2,554
     - 46
     - 31
   * - job tables
     - 4
     - 2,706
     - 35
     - 35
   * - all gates
     - 308
     - 72,913
     - 8,188
     - 6,024

The netlist of the full ``make synth`` holds 83,934 flops, the total that the
testbench divides by, so 11,021 sit behind no gate. They add about 97,600
thousand flop-edges in the same job, twelve times the gated total.

In the elaboration of ``make elab``, counted by the instance that holds each
register, the largest ungated groups are the read master of ``ht_bus`` (1,305
flops), its job queue (827), the retirement of this unit (825), the control and
pass registers of ``ht_sclcore`` (798), the CCE cache (761), ``ht_pmsort``
(589) and the write master of ``ht_bus`` (559).

Build options
-------------

``ADAPTIVE_EN`` selects the adaptive list. With ``ADAPTIVE_EN = 0`` no rerun
is ever due and every pass runs at list size 8.

Assertions
----------

Each module ends with concurrent assertions. They cover stable valid and
payload on the candidate stream and on the load, recovery, build, pass and
record handshakes, recovery starts in load order, done and result handshakes
only for work that was started, no recovery, build or pass on a bank in use, at
most one rerun a candidate and only at list size 8 on its own bank, the list
size of every pass, lane and PE enables only around a pass, at most one result
per candidate and only for the job being retired, records in job order, window
order of the picks, and a job handed over only into a free table.
