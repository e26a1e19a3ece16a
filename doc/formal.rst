Houting-SCL formal checks
=========================

``make formal`` runs SymbiYosys on the bus ports and on the record path, and
checks the netlists of the bus masters and the register slave for combinational
paths. Each proof has its own harness in ``formal/``, which drives the inputs
of the units under proof, states the environment as assumptions and checks the
properties as immediate assertions with registered copies of the previous
cycle. Every property also exists as a concurrent assertion at the end of the
RTL module it concerns, or in the testbench protocol checker, so that it runs
in Verilator in the normal tests. The one exception, the read error flag, is
noted below.

``formal/run_formal.py`` writes the package copies, runs the checks two at a
time and prints one line per check. Every check must end in PASS. A timeout,
an error or a failed proof makes the target fail, unless the check is listed
in ``dv/tests/known_issues.txt`` with its reason, in which case a failure is
reported and the target still passes. Logs and counterexample traces are kept
in ``build/formal``.

Sizes
-----

The proofs read ``ht_pkg`` either at full size or with the following reduced
values, substituted by the runner into a copy of the package.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full
     - Small
   * - ``CAND_MAX``
     - 48
     - 8
   * - ``A_MAX``
     - 96
     - 24
   * - ``RING_IDX_W``
     - 16
     - 8

With the small package a job holds at most 8 candidates, a payload is 24 bits
wide and the ring holds at most 128 records. Eight is the smallest candidate
count that ``ht_search_lowest`` accepts. The ring base and size are taken from
free inputs in reset and then held, so the ring clear after a change of ring
registers is not covered by the write-master proofs.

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
     - bmc
     - 20
     - pass
   * - ``rdm.reach``
     - ``ht_bus_rdm``
     - full
     - cover
     - 24
     - pass
   * - ``wrm``
     - ``ht_bus_wrm``
     - full
     - bmc
     - 14
     - pass
   * - ``order.records``
     - ``ht_search_ret``, ``ht_bus_wrm``
     - small
     - bmc
     - 16
     - pass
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
     - bmc
     - 10
     - pass

A bounded check says that no trace from reset of at most that many cycles
violates a property. Only ``regs`` and ``retire`` are proved for every trace.
The read and write masters were also run in prove mode, with k-induction
(yices) and with ``abc pdr``, with and without invariants that tie the harness
counters to the burst and descriptor state, and no run finished in runs of up
to 400 seconds. The whole target took two minutes and twenty seconds with two
jobs, on a machine shared with other builds.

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
       to a read-only register, OKAY for the interrupt registers and an
       all-clear doorbell, ``ID`` reads its value
     - regs
   * - a write answered SLVERR or DECERR leaves the ring registers, the read
       index and the interrupt enable unchanged
     - regs

Read errors are checked on the first request after reset, of one or two CCEs
from a 16-byte aligned base, in which one beat chosen in reset is answered
with an error. Every chunk of the request must carry the error flag exactly
when one of its bytes lies in that beat. ``rdm.reach`` shows a flagged chunk
that spans two beats (cycle 13) and the last chunk of the request (cycle 19)
within the depth of ``rdm``. This property has no assertion of its own in the
RTL. In simulation it is checked through the records, by the top-level
bus-error tests against the reference model.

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
equal and different payloads for the duplicate check. ``order.reach`` shows
that the depth of ``order.records`` is enough for the last record of a first
job to be written (cycle 12) and that the last record of a second job is
written by cycle 19.

``order.records`` checks that every record written to the ring carries the
candidate index next in job order, that it equals the result given for that
candidate (a found result may leave as a duplicate with its own RNTI index and
metric), that no job is done before all its records were written and that
jobs are done in order. It assumes that a result is handed over only for the
job that retirement is working on, and ``order.gate`` checks that assumption
against the gate of ``ht_search_seq``.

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

The job bound of *Houting-SCL interface* is proved only for the share of
retirement. ``retire`` runs ``ht_search_ret`` alone with the job tables and
result gate of ``order`` and with no job table refilled while retirement is
still on it. It proves that once retirement reads a record whose result is in
the store, the record reaches the output stage within 5 ``CAND_MAX`` cycles (40
at the small size). ``retire.reach`` shows a record that spends 12 cycles
there, so the duplicate compare is exercised. The figure covers the delay of
the store read by result writes, which have the port first, and a full compare
with every earlier found record of the job. Induction holds with invariants
that bound the cycles spent plus the most the record can still take by the
results still to come and the compare candidates left. The same proof at full
size (``CAND_MAX`` = 48) did not finish in the time tried and is not part of
the target.

The rest of the bound is not proved. Fetch, decoding and the write master need
traces longer than the bounded checks reach, and the write-master induction
did not finish. It is left to simulation, where the testbench watchdog ends
every test that runs past its limit and the 36-candidate job is timed against
its cycle target. The bound of ``retire`` also runs as an assertion in
``ht_search_ret``, so every simulated record is held to it.
