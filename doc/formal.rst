Houting-SCL formal checks
=========================

``make formal`` runs SymbiYosys on the bus ports, on the record path, on the
progress of the bus masters and of decoding, on the pass handshake between the
search sequencer and the decoder, on the ranking of a node decoder lane, and
checks the netlists of the bus masters and the register slave for
combinational paths. Each proof has its own harness in ``formal/``, which
drives the inputs of the units under proof, states the environment as
assumptions and checks the properties as immediate assertions with registered
copies of the previous cycle. The harnesses of one bus master take its
instance, its memory model and the lemmas that tie their counters to the
master's pointers from one include file (``fv_rdm_env.svh`` for the read
master, ``fv_wrm_env.svh`` for the write master), so that a lemma proved in one
harness is stated the same way where another assumes it. Every property also
exists as a concurrent assertion at the end of the RTL module it concerns, or
in the testbench protocol checker, so that it runs in Verilator in the normal
tests. The exceptions, the read error flag and the lemmas and invariants that
make the proofs inductive, are noted below.

``formal/run_formal.py`` writes the package copies, runs the checks two at a
time and prints one line per check. ``--only`` followed by a regular
expression runs the checks whose names match it, without the structural ones.
Every check must end in PASS. A timeout, an error or a failed proof makes the
target fail, unless the check is listed in ``dv/tests/known_issues.txt`` with
its reason, in which case a failure is reported and the target still passes. Logs and counterexample traces are kept
in ``build/formal``.

Sizes
-----

The proofs read ``ht_pkg`` either at full size or with one of the following
sets of reduced values, substituted by the runner into a copy of the package.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full
     - Small
     - Decode
   * - ``NMAX``
     - 512
     - 512
     - 32
   * - ``PE``
     - 64
     - 64
     - 8
   * - ``CAND_MAX``
     - 48
     - 8
     - 8
   * - ``A_MAX``
     - 96
     - 24
     - 24
   * - ``RING_IDX_W``
     - 16
     - 8
     - 16

With the small package a job holds at most 8 candidates, a payload is 24 bits
wide and the ring holds at most 128 records. Eight is the smallest candidate
count that ``ht_search_lowest`` accepts. The ring base and size are taken from
free inputs in reset and then held, so the ring clear after a change of ring
registers is not covered by the write-master proofs.

With the decode package every code has ``N`` = 32 and a step at the root takes
two chunks. The decode64 package differs only in ``NMAX`` = 64, so that the
root step takes four chunks and a rate-0 or repetition node of 32 leaves is
read in two. ``LIST`` stays 8. ``PE`` is 8 rather than smaller so that a rate-1
or SPC node of 16 leaves is read in one chunk, as at full size, where only
rate-0 and repetition nodes of 128 leaves or more take several chunks.

Checks
------

.. list-table::
   :header-rows: 1

   * - Check
     - Units
     - Package
     - Mode
     - Depth
     - Result
   * - ``structure``
     - ``ht_bus_rdm``, ``ht_bus_wrm``, ``ht_bus_regs``
     - full
     - Yosys netlist
     - none
     - pass
   * - ``regs``
     - ``ht_bus_regs``, ``ht_bus_queue``
     - full
     - prove, k-induction
     - 8
     - pass
   * - ``rdm``
     - ``ht_bus_rdm``
     - full
     - prove, k-induction
     - 2
     - pass, given the read-master lemmas
   * - ``rdm.reach``
     - ``ht_bus_rdm``
     - full
     - cover
     - 24
     - pass
   * - ``wrm``
     - ``ht_bus_wrm``
     - small
     - prove, k-induction
     - 2
     - pass
   * - ``rdm.queues``
     - ``ht_bus_rdm``
     - full
     - prove, k-induction
     - 2
     - pass
   * - ``rdm.beats``
     - ``ht_bus_rdm``
     - full
     - prove, k-induction
     - 1
     - pass
   * - ``rdm.slots``
     - ``ht_bus_rdm``
     - full
     - prove, k-induction
     - 1
     - pass
   * - ``rdm.owed``
     - ``ht_bus_rdm``
     - full
     - prove, k-induction
     - 1
     - pass
   * - ``rdm.sum``
     - ``ht_bus_rdm``
     - full
     - prove, k-induction
     - 1
     - pass
   * - ``rdm.gap``
     - ``ht_bus_rdm``
     - full
     - prove, k-induction
     - 2
     - pass
   * - ``rdm.gap_reach``
     - ``ht_bus_rdm``
     - full
     - cover
     - 28
     - pass
   * - ``wrm.gap``
     - ``ht_bus_wrm``
     - small
     - prove, k-induction
     - 2
     - pass
   * - ``wrm.record``
     - ``ht_bus_wrm``
     - small
     - prove, k-induction
     - 2
     - pass
   * - ``wrm.gap_reach``
     - ``ht_bus_wrm``
     - small
     - cover
     - 32
     - pass
   * - ``order.jobs``
     - ``ht_search_ret``, ``ht_bus_wrm``
     - small
     - prove, k-induction
     - 1
     - pass, given the lemmas of ``wrm``
   * - ``order.ends``
     - ``ht_search_ret``, ``ht_bus_wrm``
     - small
     - prove, k-induction
     - 1
     - pass, given the lemmas of ``wrm``
   * - ``order.chain``
     - ``ht_search_ret``, ``ht_bus_wrm``
     - small
     - prove, k-induction
     - 1
     - pass, given the lemmas of ``wrm``, ``order.jobs`` and ``order.ends``
   * - ``order.held``
     - ``ht_search_ret``, ``ht_bus_wrm``
     - small
     - prove, k-induction
     - 1
     - pass, given the lemmas of ``wrm``, ``order.jobs`` and ``order.ends``
   * - ``order.marks``
     - ``ht_search_ret``, ``ht_bus_wrm``
     - small
     - prove, k-induction
     - 1
     - pass, given the lemmas of ``wrm``, ``order.jobs`` and ``order.ends``
   * - ``order.lasts``
     - ``ht_search_ret``, ``ht_bus_wrm``
     - small
     - prove, k-induction
     - 1
     - pass, given the lemmas of ``wrm``, ``order.jobs`` and ``order.ends``
   * - ``order.port``
     - ``ht_search_ret``, ``ht_bus_wrm``
     - small
     - prove, k-induction
     - 1
     - pass, given the lemmas of ``wrm``, ``order.jobs`` and ``order.ends``
   * - ``order.count``
     - ``ht_search_ret``, ``ht_bus_wrm``
     - small
     - prove, k-induction
     - 1
     - pass, given the lemmas of ``wrm``, ``order.jobs`` and ``order.ends``
   * - ``order.done``
     - ``ht_search_ret``, ``ht_bus_wrm``
     - small
     - prove, k-induction
     - 1
     - pass, given the lemmas of ``wrm``, ``order.jobs`` and ``order.ends``
   * - ``order.records``
     - ``ht_search_ret``, ``ht_bus_wrm``
     - small
     - prove, k-induction
     - 1
     - pass, given the lemmas of ``wrm`` and the order lemmas
   * - ``order.reach``
     - ``ht_search_ret``, ``ht_bus_wrm``
     - small
     - cover
     - 20
     - pass
   * - ``retire``
     - ``ht_search_ret``
     - small
     - prove, k-induction
     - 8
     - pass
   * - ``retire.reach``
     - ``ht_search_ret``
     - small
     - cover
     - 30
     - pass
   * - ``order.gate``
     - ``ht_search_ret``, ``ht_bus_wrm``
     - small
     - prove, k-induction
     - 2
     - pass, given the lemmas of ``wrm``
   * - ``candidate.adaptive``
     - ``ht_search_seq``, adaptive list
     - small
     - prove, k-induction
     - 4
     - pass
   * - ``candidate.base``
     - ``ht_search_seq``, list 8 alone
     - small
     - prove, k-induction
     - 4
     - pass
   * - ``candidate.reach``
     - ``ht_search_seq``
     - small
     - cover
     - 16
     - pass
   * - ``pass.adaptive``
     - ``ht_search_seq``, ``ht_sclcore``, adaptive list
     - decode
     - prove, k-induction
     - 2
     - pass
   * - ``pass.base``
     - ``ht_search_seq``, ``ht_sclcore``, list 8 alone
     - decode
     - prove, k-induction
     - 2
     - pass
   * - ``pass.reach``
     - ``ht_search_seq``, ``ht_sclcore``
     - decode
     - cover
     - 16
     - pass
   * - ``decode.step``
     - ``ht_sclcore``, ``ht_sclseq``, ``ht_sclpath``, ``ht_sclnode``,
       ``ht_pmsort``, ``ht_crcsel``
     - decode
     - prove, k-induction
     - 4
     - pass
   * - ``decode.info``
     - as ``decode.step``
     - decode
     - prove, k-induction
     - 1
     - pass, given ``decode.step``
   * - ``decode.pass``
     - as ``decode.step``
     - decode
     - prove, k-induction
     - 1
     - pass, given ``decode.step`` and ``decode.info``
   * - ``decode.reach``
     - as ``decode.step``
     - decode
     - cover
     - 40
     - pass
   * - ``decode64.step``
     - as ``decode.step``
     - decode64
     - prove, k-induction
     - 4
     - pass
   * - ``decode64.info``
     - as ``decode.step``
     - decode64
     - prove, k-induction
     - 1
     - pass, given ``decode64.step``
   * - ``decode64.pass``
     - as ``decode.step``
     - decode64
     - prove, k-induction
     - 1
     - pass, given ``decode64.step`` and ``decode64.info``
   * - ``rank.order``
     - ``ht_sclrank``
     - full
     - bmc
     - 3
     - pass
   * - ``rank.hold``
     - ``ht_sclrank``
     - full
     - prove, k-induction
     - 2
     - pass
   * - ``rank.reach``
     - ``ht_sclrank``
     - full
     - cover
     - 8
     - pass

``regs``, ``wrm``, ``retire``, ``wrm.gap``, ``wrm.record``, the read-master
lemmas (``rdm.queues``, ``rdm.beats``, ``rdm.slots``, ``rdm.owed`` and
``rdm.sum``), ``rdm.gap``, ``candidate.adaptive``, ``candidate.base``,
``pass.adaptive``, ``pass.base``, ``decode.step``, ``decode64.step`` and ``rank.hold`` are proved for every
trace. ``rdm`` is proved for every trace given the read-master lemmas, and
``order.gate`` given the write-master lemmas that ``wrm`` proves.
``decode.info`` and ``decode64.info`` are proved for every trace given the
lemmas of the step check of their size, and ``decode.pass`` and
``decode64.pass`` given the lemmas of both. The record order is proved for
every trace by the ``order`` checks of the table above, as described under
Records. ``rank.order`` is the only bounded check, and its three cycles from
any state of ``ht_sclrank`` cover every node, as described under Node ranking.
Every check has a limit of 240 seconds, except ``wrm.record`` and the other
write-master bound checks (480) and ``decode.pass``, ``decode.reach``,
``decode64.pass`` and ``rank.order`` (600). The three decode checks have taken
up to two minutes alone and more than four beside the simulation builds of CI,
so they have the longer limit and start first, together with ``rank.order``.

Structure
---------

The netlist of each module is flattened with its flops removed. No valid output
may then depend on a ready input (``ARVALID`` on ``ARREADY``, ``AWVALID`` and
``WVALID`` on ``AWREADY`` and ``WREADY``, ``BVALID`` and ``RVALID`` of the
slave on ``BREADY`` and ``RREADY``), and every valid and ready output of the
bus ports and ``o_irq`` must depend on ``i_rst_n``, which is how they are held
low in reset.

Bus ports
---------

The memory and the host are reset with the block. The memory answers read
bursts in order with the burst length asked for, holds a beat until it is
taken and answers a write burst only after its address and last beat were
taken. The host holds its address and data until they are taken. Readies of
the memory and valids of the host are otherwise free in every cycle, and so is
the reset after the first cycle.

.. list-table::
   :header-rows: 1

   * - Property
     - Checks
   * - no valid or ready output high while ``i_rst_n`` is low
     - rdm, wrm, regs
   * - a valid stays high with its payload unchanged until its ready
     - ``AR``, ``AW`` and ``W`` in rdm and wrm, ``B`` and ``R`` in regs
   * - INCR bursts of 16-byte beats, 1 to 16 beats, never across a 4 KB line,
       all write strobes set
     - rdm, wrm
   * - at most four read bursts between address handshake and last beat
     - rdm
   * - a chunk carries the read error flag exactly when one of its bytes is in
       a beat answered SLVERR or DECERR
     - rdm
   * - every write burst has as many beats as its address asks, ``WLAST`` on
       the last
     - wrm
   * - records at consecutive ring slots from the ring base, no burst past the
       ring end
     - wrm, order.records
   * - ``RING_WR`` advances by the records of every write response, whatever
       the response
     - wrm
   * - job error at done exactly when a record of the job was a bus or config
       error or one of its write responses was SLVERR or DECERR
     - wrm
   * - one write response per address and data pair, one read at a time
     - regs
   * - DECERR for every unmapped offset (reads return zero), SLVERR for a write
       to a read-only register, OKAY for the interrupt registers and for an
       all-clear write to the doorbell or a ring register, ``ID`` reads its
       value
     - regs
   * - a write answered SLVERR or DECERR leaves the ring registers, the read
       index and the interrupt enable unchanged
     - regs
   * - an all-clear write to the doorbell or a ring register changes no ring
       register and clears no index
     - regs
   * - ``STATUS[4]`` equals the ring-wait condition of the oldest job not
       started, four cycles earlier
     - regs
   * - ``o_irq`` is high out of reset exactly when a bit is set in both
       ``IRQ_STATUS`` and ``IRQ_ENABLE``
     - regs

Read errors are checked on the first request after reset, of one or two CCEs
from a 16-byte aligned base, in which one beat chosen in reset is answered
with an error. Every chunk of the request must carry the error flag exactly
when one of its bytes lies in that beat. ``rdm.reach`` shows a flagged chunk
that spans two beats (cycle 13) and the last chunk of the request (cycle 19).
This property has no assertion of its own in the RTL. In simulation it is
checked through the records, by the top-level bus-error tests against the
reference model.

``rdm`` and ``wrm`` hold by induction of length 2. ``rdm`` assumes the
read-master lemmas of the job bound (below), which give the burst checks a
loaded descriptor with beats left whenever the address stage is busy. The limit
of four bursts in flight is one of the queue lemmas, so ``rdm.queues`` proves
it. For the read error ``rdm`` follows the first request through the request pipeline, the
descriptor queue and the realigner, and ties the realigner's window position,
chunk and CCE to the beats and chunks seen and its two error flags to the beat
answered with the error. ``wrm`` asserts the write-master lemmas together with
invariants that tie the burst decision to the ring position, the bursts in
flight to the burst lengths taken at the address port and to a chain of write
indices from ``RING_WR``, and the error flags of the bursts and of the pending
last record to the errors of the open jobs. Its invariants have no assertion of
their own in the RTL. ``wrm`` runs at the small package, where the ring holds
at most 128 records and still wraps and crosses 4 KB lines. It runs on
bitwuzla. With yices it did not finish in 240 seconds, and at induction length
1 bitwuzla took 126 seconds alone. In the last full run of ``make formal``,
with 2 jobs on a machine shared with two layout runs, ``rdm`` took 8 seconds,
``wrm`` 22 and ``order.gate`` 1, against a limit of 240 seconds each, and the
whole target took 3 minutes 25 seconds.

Records
-------

``order`` joins the reorder store and retirement to the write master. The
harness plays the job tables of ``ht_search_order`` (filled in turn, busy from
job start until the last record of the job has retired) and the result gate
of ``ht_search_seq``, which hands a result over when ``o_open`` is high and its
table matches ``o_tag``. Results come in any order inside a job, each candidate
once, with any status the decoder reports, and the store is filled for later
jobs while earlier records are still being written.

Payloads and metrics are limited to their two low bits, which still gives
equal and different payloads for the duplicate check. The harness keeps the
candidate counts of eight jobs, because five jobs can be open between the
decoder and the ring. It follows the result of one candidate, given by a job
number and a candidate index that are free in reset, to the ring.
``order.reach`` shows the last record of a first job written (cycle 12) and
the last record of a second job written by cycle 19.

``order.records`` checks that every record written to the ring carries the
candidate index next in job order and that the record of the followed
candidate equals its result (a found result may leave as a duplicate with its
own RNTI index and metric). Since the followed candidate is free, the second
check holds for every record. In the earlier bounded form the comparison of a
duplicate was written as the failure action of the assertion before it, so a
duplicate was not compared at all. It now has an assertion of its own. ``order.done`` checks that no job is done before
all its records were written and that jobs are done in order. The checks
assume that a result is handed over only for the job that retirement is
working on, and ``order.gate`` proves that assumption against the gate of
``ht_search_seq``. ``order.gate`` holds by induction of length 2 with
invariants that give each busy table the job started on it, one job apart, the
tag of retirement the parity of the job it works on, and ``o_open`` exactly
the states of retirement other than idle. The ring-position check is the one
of ``wrm`` (``fv_wrm_ring.svh``). Every ``order`` check assumes the
write-master lemmas that ``wrm`` proves, which hold for any record stream and
memory timing, so also for the records that retirement hands over. The lemmas
of the address stage that the ring-position check needs are kept in
``fv_wrm_ring.svh``, so that ``wrm`` proves them and the ``order`` checks
assume them.

The record order holds by induction of length 1 over the lemmas below, which
name the candidate of every record from retirement to the write port. The
harness counts the candidate of the next record that the write master takes,
and keeps the candidate and the last-record flag of the record in every slot
of the record FIFO and the FIFO position after the last record of every burst.
``order.jobs`` and ``order.ends`` prove their lemmas on their own. Each other
lemma is proved in a cycle in which those hold and all the others held in the
cycle before, so that together the proofs show all of them in every cycle.
``order.records`` and ``order.reach`` assume all of them. The lemmas have no
assertion of their own in the RTL.

.. list-table::
   :header-rows: 1

   * - Lemma
     - Statement
     - Check
   * - ``TABLES``
     - the job-table invariants of ``order.gate``
     - ``order.jobs``
   * - ``RETIRE``
     - retirement stays inside the count of its job, the candidates before it
       are retired, every candidate given and not retired is in the store,
       and a slot it reads was written
     - ``order.jobs``
   * - ``OUTPUT``
     - the output register of ``ht_search_ret`` holds the candidate before the
       one retirement works on, with its last-record flag
     - ``order.jobs``
   * - ``BURST_END``
     - the bursts with beats still to load end one after another, the first
       after the beats it has left and the last at the first record not yet
       given a burst
     - ``order.ends``
   * - ``FIFO_ORDER``
     - every record in the FIFO follows the one before it in job order, the
       oldest follows the record on the write port and the newest comes just
       before the next record taken
     - ``order.chain``
   * - ``FIFO_HELD``
     - every record in the FIFO belongs to a started job at most three jobs
       behind retirement, and to a retired candidate when it is of the job
       being retired, and its flag marks the last candidate of its job
     - ``order.held``
   * - ``FIFO_LAST``
     - a last record that has a burst ends one, and one without a burst is the
       newest record while the write master holds its intake
     - ``order.marks``
   * - ``BURST_LAST``
     - a burst ends with a last record exactly when it is marked as the last
       burst of its job
     - ``order.lasts``
   * - ``W_PORT``
     - the record on the write port belongs to a started job and is the last of
       its job exactly when it is the last beat of a last burst
     - ``order.port``
   * - ``LASTS``
     - the jobs written and not yet done match the last bursts that wait for
       their response and the job done, the jobs taken and not yet written the
       last bursts still to send and the last record without a burst, and the
       statistics FIFO holds at most two jobs
     - ``order.count``
   * - ``JOB_ORDER``
     - the record on the write port belongs to a started job, and a job done
       was started and has all its records written
     - ``order.done``

The ``order`` proofs of the lemmas and of the records run on bitwuzla. In the
last full run of ``make formal``, with 2 jobs beside two layout runs,
``order.lasts`` took 29 seconds, ``order.ends`` 23 and the other ``order``
checks 1 to 18 seconds each, against the limit of 240 seconds. Burst ends
computed from the burst lengths rather than kept made ``order.lasts`` and ``order.marks`` run past 240
seconds. A single induction over all lemmas,
with the results of every candidate kept and compared in every FIFO slot, gave
no result in 10 minutes with yices. The seven lemmas after ``order.ends``
proved together gave no result in 300 seconds with bitwuzla, and five of them
took 132 seconds together against 6 to 20 seconds each alone. The check of
the record contents gave no result in 4 minutes while it compared every
record with the kept result of its candidate, and closes in seconds with one
followed candidate.

The gate compares a one-bit table tag, so it relies on a table not being
refilled while its job is still retiring. ``ht_search_order`` keeps a table
busy until ``ht_search_ret`` retires the last record of its job
(``o_retired``), and the harness plays the tables that way. A table released
when its last result was stored failed ``order.gate``: job 0 had its result in
the store and was retiring, job 1 took table 1, job 2 took table 0, and a
result of job 2 passed the gate and was written over the slot of job 0.

The proofs run every ``ht_clkgate`` as the plain clock (``fv_clkgate.sv``),
because they have one clock. The only gated group in their scope, the compare
table of ``ht_search_ret``, also carries its gate enable as a write enable, so
the model changes no behaviour.

Job bound
---------

The job bound of *Houting-SCL interface* is proved for the shares of
retirement, the write master, the read master and decoding, each under
conditions on its neighbours. The start of a job and the recovery and table
build after the last chunk of a candidate are allowances of the bound and are
not proved.

``retire`` runs ``ht_search_ret`` alone with the job tables and result gate of
``order`` and with no job table refilled while retirement is still on it. It
proves that once retirement reads a record whose result is in the store, the
record reaches the output stage within 5 ``CAND_MAX`` cycles (40 at the small
size). ``retire.reach`` shows a record that spends 12 cycles there, so the
duplicate compare is exercised. The figure covers the delay of the store read
by result writes, which have the port first, and a full compare with every
earlier found record of the job. Induction holds with invariants that bound the
cycles spent plus the most the record can still take by the results still to
come and the compare candidates left. The same proof at full size
(``CAND_MAX`` = 48) did not finish in the time tried and is not part of the
target.

The bus-master proofs (``fv_rdm_bound.sv`` and ``fv_wrm_bound.sv``) assume the
following of the memory and of the cache. Each condition follows from the
memory conditions of the job bound, except the one on chunks. ``ht_ccecache`` keeps that one
by its alternation of fill and read on its RAM port, which is not proved. In
the build without the cache the chunks go straight to rate recovery, which can
hold them back for a whole decode, so the read-master bound says nothing there.

.. list-table::
   :header-rows: 1

   * - Port
     - Condition
   * - ``AWREADY``, ``WREADY``, ``ARREADY``
     - no address or write beat is left waiting two cycles running
   * - ``BVALID``
     - the response of a burst comes within 64 cycles of the later of its
       address handshake, its last beat and the response before it
   * - ``RVALID``
     - the next beat of the oldest burst comes within 64 cycles of the later of
       its address handshake and the beat before it
   * - ``i_chunk_ready`` of ``ht_bus_rdm``
     - no chunk is left waiting three cycles running

Under these conditions the following bounds are proved. A master holds a
record from its handshake until its write response, and a fetch request from
its handshake until its last chunk is taken.

.. list-table::
   :header-rows: 1

   * - Property
     - Check
     - Bound
   * - while ``ht_bus_wrm`` holds records, a write response comes at most 98
       cycles after the previous one, or after the record that ended an idle
       master
     - ``wrm.gap``
     - 2 ``BURST_MAX`` + 64 + 2
   * - every record has its write response at most 1,960 cycles after it was
       taken, so it is counted in ``RING_WR`` from the next cycle
     - ``wrm.record``
     - 98 (4 + 16)
   * - a job is done in the cycle after the response of its last record, so at
       most 1,961 cycles after that record was taken
     - ``wrm.record``
     - 1,960 + 1
   * - while ``ht_bus_rdm`` holds requests, a chunk is taken at most 141 cycles
       after the previous one, or after the request that ended an idle master
     - ``rdm.gap``
     - 2 x 64 + 13

The 98 cycles are those of a response slot freed with 16 records waiting. The
burst is issued in the next cycle and its first beat loaded in the one after,
its 16 beats take at most 32 cycles with ``WREADY`` low every other cycle, and
the response takes 64. The record bound counts the
responses that can come before a record's own: the four bursts in flight and
one burst for each of the 15 records that can wait ahead of it in the record
FIFO, because a ring of one record makes every burst one beat long. The 141
cycles of the read master are those of a request that reaches an idle master
and whose first CCE starts late in its beat. Its descriptor takes 5 cycles,
the burst 2 more and the address handshake 2, its first chunk needs two beats
of 64 cycles each, and the chunk takes 4 cycles to be emitted and taken.

The read master is proved chunk by chunk only. A request of ``c`` CCEs yields
``7 c`` chunks and requests are served in order, so a request that finds no
other request held ends at most 141 (7 ``c`` + 1) cycles after its handshake,
the extra chunk being one that an earlier request may still hold in the output
register. With seven requests of 16 CCEs ahead of it, the most the descriptor
queue holds, it ends at most 141 (7 ``c`` + 785) cycles after its handshake.
These sums follow from ``rdm.gap`` and the chunk count by hand and are not
proved as properties.

Each of the three proofs holds by induction of length 2. Invariants tie the
harness counters to the pointers of the master and bound the cycles spent plus
the most the next response or chunk can still take, computed from the state of
the master and of the memory. The invariants are proved first and then assumed.
For the write master ``wrm.gap`` proves them together with its response bound,
and ``wrm.record`` assumes them. A single induction over all of them took more
than six minutes. The lemmas that tie the counters to the pointers are those
that ``wrm`` also proves, with a memory free in its timing. For the read master
``rdm.queues`` proves those of the descriptor queue, the fetch pipeline and the
memory counters, four more proofs those that tie the realigner's request to
the beats owed and to the address stage, and ``rdm.gap`` assumes all of them.
These five proofs run with a memory free in its timing, so that ``rdm`` can
assume their lemmas too. The lemmas on the wait counters of the memory and the
cache, which need the memory conditions above, are proved by ``rdm.gap``
together with its bound.

The read-master lemmas after those of the queues are single facts, listed
below. The harness counts, for each descriptor slot, the beats that the address
stage has issued and the realigner has not yet taken, the same beats in total,
and the beats that the memory owes from each address handshake on. Each proof
asserts its lemmas in a cycle in which every lemma held in the cycle before,
which it assumes through a registered copy of all lemmas, and in which the
queue lemmas hold. No lemma is checked in reset, so the four proofs together
show all of them in every cycle by induction over the cycles. Each runs at
induction length 1, and ``rdm.gap`` and ``rdm.gap_reach`` assume all of them.

.. list-table::
   :header-rows: 1

   * - Lemma
     - Statement
     - Check
   * - ``AR_IN_QUEUE``
     - the address stage has loaded no descriptor past the last one written
     - ``rdm.beats``
   * - ``RL_LOADED``
     - while the realigner is busy, the address stage has loaded its
       descriptor
     - ``rdm.beats``
   * - ``AR_LOADED``
     - while the address stage is busy, its descriptor is the realigner's or a
       later one
     - ``rdm.beats``
   * - ``AR_LEFT``
     - while the address stage is busy, it has beats left to issue
     - ``rdm.beats``
   * - ``AR_LEN``
     - an offered burst has at most 16 beats
     - ``rdm.beats``
   * - ``MEM_LEN``
     - every burst held by the memory has at most 16 beats
     - ``rdm.beats``
   * - ``RL_CCES``
     - a busy realigner has at least one CCE left
     - ``rdm.beats``
   * - ``RL_CCES_MAX``
     - a busy realigner has at most 16 CCEs left
     - ``rdm.beats``
   * - ``RL_CHUNK``
     - the chunk index of a busy realigner is below 7
     - ``rdm.beats``
   * - ``RL_POS``
     - the window position of a busy realigner is below 48
     - ``rdm.beats``
   * - ``RL_ENOUGH``
     - the bytes of a busy realigner, in its window and still to come, cover
       the rest of its request
     - ``rdm.beats``
   * - ``RL_EXCESS``
     - they exceed the rest of its request by less than one beat
     - ``rdm.beats``
   * - ``SLOT_IDLE``
     - a slot outside the descriptors loaded by the address stage and not
       finished by the realigner counts no beat
     - ``rdm.slots``
   * - ``SLOT_HEAD``
     - the beats of the realigner's descriptor issued and not taken, plus those
       the address stage has left, equal the beats the realigner waits for
     - ``rdm.slots``
   * - ``SLOT_LATER``
     - for every later loaded descriptor they equal its length in beats
     - ``rdm.slots``
   * - ``SLOT_SMALL``
     - no slot counts more than 127 beats
     - ``rdm.slots``
   * - ``HEAD_OWED``
     - while the memory owes beats and the realigner waits for one, the
       realigner's slot counts at least one
     - ``rdm.slots``
   * - ``MEM_OWED``
     - the beats the memory owes, counted beat by beat, equal their sum over
       the bursts it holds
     - ``rdm.owed``
   * - ``FLIGHT_OWED``
     - the beats issued and not taken equal those owed plus the burst offered
     - ``rdm.owed``
   * - ``FLIGHT_SUM``
     - the beats issued and not taken equal the sum of the slot counts
     - ``rdm.sum``

The read-master proofs run at full size, with eight descriptors, four bursts in
flight, requests of up to 16 CCEs and 40-bit addresses. ``rdm.sum`` runs on
boolector, ``rdm`` on yices and the other proofs on bitwuzla. In the last
full run of ``make formal``, ``rdm.beats`` took 1 second, ``rdm.slots`` 4,
``rdm.owed`` 11, ``rdm.sum`` 1, ``rdm.queues`` 1 and ``rdm.gap`` 1, against a
limit of 240 seconds each, and ``wrm.gap`` took 9 seconds and ``wrm.record`` 27
against 480. An earlier form of these lemmas summed the lengths of the later
loaded descriptors over a window that moves with the pointers. Its induction
step did not finish in the 240 seconds, nor in 8 minutes alone. The slot counts
make each step change one or two terms at known slots. Bitwuzla did not close
the step of ``FLIGHT_SUM`` in 200 seconds, which boolector closes in a few.

``rdm.gap`` fails its induction when the bound is lowered to 138 cycles, and
``wrm.gap_reach`` and ``rdm.gap_reach`` show responses and chunks that come 24
cycles or more after the previous one. ``rdm.gap_reach`` assumes the
read-master lemmas, so they exclude no such trace. Every lemma of the table
but ``MEM_LEN`` and ``MEM_OWED``, which concern the memory model, also runs as
an assertion at the end of ``ht_bus_rdm``, which keeps its own slot counts and
counts the beats owed at its port. Of the queue lemmas only those on the
descriptor pointers have RTL copies, and the write-master invariants have none.

The bounds of ``wrm.gap``, ``wrm.record`` and ``rdm.gap`` and the job done
after the last response also run as assertions at the end of ``ht_bus_wrm`` and
``ht_bus_rdm``. The bounds are checked only while the memory and the cache have
kept the conditions above since reset. The testbench memory keeps the memory
conditions in the tests that set it up for the job bound (latency 40, ready
low at most one cycle running, write response after 2 cycles), and in other
tests the bounds check nothing. Whether the cache kept its condition in a given
test was not measured.

Decoding
^^^^^^^^

``decode.step`` proves the cycles of the table of *Decoder core*, section
Pass bound: after every tree step the next step is issued, or the result is
valid when the walk has ended, within the cycles given for that step, and the
result follows a CRC abort or a line crossing within 4 cycles. The harness
counts the cycles since the last step, pass handshake or stop, and loads the
allowance of the step as it is issued, from its stage, chunk, leaf or node
class, the forks of a rate-1 or SPC node and the list size of the pass.

The harness holds ``ht_sclcore`` with its sequencer ``ht_sclseq``, its datapath
``ht_sclpath`` and node decoder ``ht_sclnode``, and ``ht_pmsort`` and
``ht_crcsel`` wired as in the top level. The datapath is cut where its values
steer no control, so every value below is free in every cycle:

* the eight ``ht_scllane`` instances and ``ht_sclpay``, so leaf and node
  LLRs, node sums, partial sums and payloads,
* the channel bank data and the roles of the information leaves,
* the path metrics and child metrics of ``ht_pmsort``, whose compares still
  give a strict order, so that the selection stays one child a lane,
* the syndromes, RNTI masks, batch decode registers and final compares of
  ``ht_crcsel``, so that a CRC abort may come at any leaf fork or bit batch
  and any path may be found,
* the decisions, ranks and penalties of ``ht_sclnode`` and the penalty and
  bit registers of the core, and the pointer table of ``ht_sclpath``,
* the crossing of the metric line. ``formal/fv_sclline.sv`` replaces
  ``ht_sclline`` with its four-cycle check pipeline, its busy, done and first
  crossing, and a free crossing at every check, so a line crossing may come
  at any check.

The code tables are those of ``ht_frozen`` for a frozen set taken from a free
input at each pass handshake. The harness computes the node classes from it by
the rules of ``ht_frozen``, with the data one cycle after the address, so the
walk meets every tree of 32 leaves and every node class and size that fits,
repetition and rate-0 nodes of 16 leaves included. The list size of each pass
is free. A pass comes in the cycle after a result is taken only after a
result that was not a line abort, as in ``ht_search_seq``, whose reruns follow
only a CRC abort or the end of the tree. Without that condition the proof
fails: a node read issued just before a line crossing still sums its LLRs
after the result is taken, and its update reaches a pass handed over in the
next cycle, which ``ht_search_seq`` never does.

Induction of length 4 holds with lemmas that bound the cycles spent plus the
most the pass can still take before its next step, computed from the state of
the sequencer, the step and node pipelines, the one fork or bit batch in
flight, ``ht_sclnode`` and the line checks, and with lemmas that tie these
states together. The lemmas have no assertion of their own in the RTL.
``decode.reach`` shows an information leaf that takes all of its 7 cycles
(cycle 22), a pass that reaches the end of its tree (cycle 29) and a rate-1 or
SPC node at list size 8 with at least two forks that is decided (cycle 32).
``decode.pass`` proves the pass bound ``T(N, K, L)`` of *Decoder core* at
``N`` = 32 for every frozen set, with ``K`` its number of information leaves,
and both list sizes: the result of every pass is valid at most ``T`` cycles
after its handshake. The harness adds up the allowances of the steps issued so
far and shows that, with the allowance of the current step and a budget of
the steps still to come, they stay below ``T``. The budget counts, stage by
stage in walk order, the steps above the leaves that are not yet issued,
3 cycles for every leaf not yet decided, 8 cycles until the walk has ended and
4 until the pass has stopped. The further cost of an information leaf, 10
cycles at list size 8 and 7 at list size 2, is not charged ahead but credited
against ``T`` once the walk has passed the leaf. The credit follows the
information count of ``ht_sclseq``, which takes in the leaves of a node
decoded whole as soon as the node is taken, so the harness holds them back
until the read step of the node has issued. A node decoded whole moves the
walk past the leaves and steps it replaces, so its allowance must fit their
budget and credit, which is what makes the bound hold for every tree. The
check assumes the lemmas and the step allowances of ``decode.step`` and the
lemmas of ``decode.info`` listed below, and holds by induction of length 1
with bitwuzla.

``decode.info`` assumes the lemmas of ``decode.step`` and proves those of the
information count by induction of length 1. While the walk runs, the count of
``ht_sclseq`` plus the information leaves from the walk position on equals
``K``, where the walk position is the leaf after a node that is taken and not
yet read. The proof relies on the lemmas of ``decode.step`` that the frozen
rows in the windows of ``ht_sclseq`` and the class of the node taken are those
of the pass's frozen set. ``decode.pass`` assumes only the consequences below,
so its induction needs no count of the frozen set at the walk position. The
lemmas have no assertion of their own in the RTL.

.. list-table::
   :header-rows: 1

   * - Lemma
     - Assumed by ``decode.pass``
   * - the count plus the information leaves from the walk position on equals
       ``K`` while the walk runs, and is zero while the tables load
     - no
   * - the count stays at or below ``K`` during a pass
     - yes
   * - a node taken does not carry the count past ``K``, and the count is
       below ``K`` when an information leaf is issued
     - yes
   * - the count of the node taken is that of its class and size, for a node
       of ``2^s`` leaves 0 for rate-0, 1 for repetition, ``2^s`` for rate-1
       and ``2^s - 1`` for SPC
     - yes
   * - while a node decoded whole is in progress, the step held behind it is
       the g step that opens the leaf after the node, at stage 2 or above
     - yes
   * - no leaf step is pending while the frozen windows of ``ht_sclseq`` reload
     - yes

The last two lemmas exclude states in which a pending leaf step takes its
frozen flag from a row that is still being reloaded behind a node. Without
them ``decode64.info`` fails its induction on such a state.

``decode64.step``, ``decode64.info`` and ``decode64.pass`` run the same checks
at ``N`` = 64, and the step allowances and the pass bound hold there too. An
earlier form of the pass check charged the information leaves still to come,
through a count of the frozen set indexed by the walk position. At ``N`` = 64
it did not close within the 600 seconds of ``make formal``, with bitwuzla at
induction length 1 or with yices at length 2, and ``abc pdr`` gave no result
on it in 8 minutes. The present form of ``decode64.pass`` gave no result in 4
minutes with yices or boolector, so it runs on bitwuzla like the info checks.
``decode64.pass`` fails its induction when an information leaf at list size 8
is budgeted at 12 cycles rather than 13, or when the credit runs one leaf
ahead of the count.

In the last full run of ``make formal``, with two jobs beside two layout
runs, ``decode.step`` took 12 seconds, ``decode.info`` 12, ``decode.pass`` 15,
``decode.reach`` 39, ``decode64.step`` 14, ``decode64.info`` 17 and
``decode64.pass`` 34. At full size the bound ``T``
follows from the same step cycles by the same sum, taken by hand over trees of
up to 512 leaves. ``a_pass_bound`` at the end of ``ht_sclcore`` checks it on
every pass of the simulations, and ``a_step_bound`` checks the cycles after
every step.

``candidate.adaptive`` and ``candidate.base`` prove the handoffs of a
candidate between its passes. ``ht_search_seq`` runs with a decoder that
accepts a pass while idle and gives its result at any time after it, and with
free loads, recovery and table builds that answer only work that was started.
From the launch of its first pass until its last result is taken, a candidate
spends at most 4 cycles with the adaptive list, a rerun included, and 2
without, that are neither inside a pass nor spent with its result offered and
not taken. A result is not taken while retirement is on another job or a
configuration or bus-error record takes the store port, which the retirement
share covers. ``candidate.reach`` shows a rerun candidate that uses all 4
cycles (cycle 10). ``a_handoff_bound`` at the end of ``ht_search_seq`` checks
the same count in simulation. The three checks take a few seconds each.

``pass.adaptive`` and ``pass.base`` prove that the pass stream from
``ht_search_seq`` to ``ht_sclcore`` is never held, so that a pass is never
offered to a core that is not ready, in every cycle after the first, reset
cycles included. ``formal/fv_pass.sv`` connects the two units as the top level
does. ``ht_sclseq``, ``ht_sclpath``, ``ht_sclnode`` and ``ht_sclline`` are cut
to free outputs, every other input of both units is free and reset may come in
any cycle, so the proof holds for any behavior of the tree walk, the sorter,
the CRC unit and the other streams of the sequencer. The assertions of the two
units are removed, because those inputs are free. The lemmas state that the
core is idle exactly while the sequencer has no pass in it, shows its result
exactly in ``S_RESULT`` and is ready while idle except in the first cycle after
reset, when no pass is offered. ``pass.reach`` shows a rerun pass taken (cycle
9). The property also runs as an assertion at the end of ``ht_top``. Each check
takes about a second. With the core made not ready in the cycle after its
result is taken, ``pass.adaptive`` fails its induction and ``pass.base`` still
passes, since without the adaptive list no pass is offered in that cycle.

In simulation the testbench watchdog ends every test that runs past its
limit, and every job of the tests that set up the memory for the job bound,
``bound48`` among them, is held to the job bound of *Houting-SCL interface*
computed from its own candidates. The bound of ``retire`` also runs as an
assertion in ``ht_search_ret``, so every simulated record is held to it.

Node ranking
------------

``formal/fv_rank.sv`` holds ``ht_sclrank`` at full size (16 positions, the 8
least reliable reported, 7-bit magnitudes) and sees only its ports, so the
checks hold for any body with the same port timing. A compare comes only in
the cycle after a load, a load never follows a load directly, a load need not
be followed by a compare, and ``i_size`` is at most 16. Every other input is
free in every cycle. The clock runs in every cycle, not only in those that
``u_rank_gate`` of ``ht_sclnode`` enables, so the idle cycles between nodes are
covered too.

The reference model replaces the magnitude at or past ``i_size``, and every
magnitude when ``i_lane_on`` is low, by the largest one. It gives each position
the number of positions that precede it, where a position is preceded by every
position of smaller magnitude and by every lower position of equal magnitude.
Rank ``t`` must then carry the position with ``t`` predecessors and its
magnitude, and ``o_least`` must mark the position with none.

.. list-table::
   :header-rows: 1

   * - Check
     - Property
   * - ``rank.order``
     - from any state of the unit, after a load in the first cycle and a
       compare in the second, ``o_pos``, ``o_mag`` and ``o_least`` equal the
       model of the load in the third cycle
   * - ``rank.hold``
     - the outputs do not change from the first cycle after a compare until
       the cycle of the next load, that cycle included
   * - ``rank.reach``
     - a second node with a tie among its ranked positions and positions past
       its size among the eight, held for three cycles after its compare
       (cycle 7)

Together ``rank.order`` and ``rank.hold`` show the model of the last load in
every cycle from the one after its compare until the next load. The depth of
``rank.order`` is enough because the registers of ``ht_sclrank`` are free in
its first cycle, as long as none of them has an initial value. At induction
length 2 the base case of ``rank.hold`` checks no cycle, so a fault shows as a
failed induction rather than a trace from the start. At length 4, where the
base case reaches the first held cycle, it took 74 to 163 seconds.

The model counts by pairwise sums and ORs the positions of each rank. With a
running sum ``rank.order`` did not finish in four minutes. Checked in every
cycle of free load timings, the same model did not get past the first checked
cycle in two minutes, which is why the check is split in two.

``rank.order`` fails when ties go to the higher position, when rank 7 carries
the magnitude of rank 8, or when the entry at ``i_size`` is not replaced, and
``rank.hold`` fails when the magnitudes reload in every cycle without a
compare. In the last full run of ``make formal``, ``rank.order`` took 4
seconds, ``rank.hold`` 2 and ``rank.reach`` 3.

The ranking has no concurrent assertion of its own in ``ht_sclrank``. In
simulation ``tb_sclnode`` checks the penalties and decisions that follow from
it against its node model, and ``ht_sclnode`` asserts that the ranking of
every lane is ordered and has no repeats.
