Houting-SCL interface
=====================

Houting-SCL decodes the PDCCH candidates of one monitored slot. Software writes
the descrambled LLRs of a CORESET to memory, stages a job of up to 48 candidates
and up to four RNTIs through the register port, and rings a doorbell. The block
fetches the LLRs over its AXI4 master, decodes every candidate with a CRC-aided
list decoder and writes one 16-byte record per candidate, in the order of the
job, to a ring in memory. A level interrupt reports the end of the job.

The decoding rules that decide the content of a record are given in the
companion document, *Houting-SCL decoder*.

Ports
-----

The block has one clock and one synchronous active-low reset.

.. list-table::
   :header-rows: 1

   * - Port group
     - Direction
     - Protocol
     - Use
   * - ``i_clk``
     - in
     - clock
     - 575 MHz target
   * - ``i_rst_n``
     - in
     - synchronous, active low
     - reset
   * - ``i_axil_*``, ``o_axil_*``
     - slave
     - AXI4-Lite, 12-bit address, 32-bit data
     - registers and job staging
   * - ``o_axi_ar*``, ``i_axi_r*``
     - master
     - AXI4 read, 40-bit address, 128-bit data, 4-bit ID
     - LLR fetch
   * - ``o_axi_aw*``, ``o_axi_w*``, ``i_axi_b*``
     - master
     - AXI4 write, same widths
     - record ring
   * - ``o_irq``
     - out
     - level, active high
     - job done or job error

The master drives ID 0 on every request and ignores the ID of responses, so it
needs responses in request order on each channel. Every request is an INCR
burst of full 16-byte beats (``AxSIZE`` = 4, ``AxBURST`` = 1), with
``AxCACHE`` = 0b0011, ``AxPROT`` = 0b000 and all write strobes set. A burst has 1
to 16 beats and never crosses a 4 KB boundary. At most four read bursts are in
flight. A valid is never lowered before its ready, its payload is held stable
until the handshake, and no valid waits for a ready. The slave accepts
``AxPROT`` of any value and ignores it.

Reset
-----

One cycle with ``i_rst_n`` low is enough to reset the whole block. While
``i_rst_n`` is low every valid and ready output of both bus ports is low and
``o_irq`` is low, so no transfer is accepted. Reset abandons every transaction
in flight, so the memory system and the host must be reset with the block.
Reset empties the job queue, clears the ring registers, the interrupt registers
and the statistics, and invalidates the decoder tables and the CCE cache. The
first cycle with ``i_rst_n`` high is an ordinary cycle, in which ``AWREADY``,
``WREADY`` and ``ARREADY`` of the slave are high.

``i_rst_n`` must be driven by a flop on ``i_clk`` and reach the block no later
than 0.2 of the clock period (348 ps at 575 MHz) after the clock edge, because
it gates the valid and ready outputs of both bus ports directly.

Register map
------------

Registers are 32 bits wide and word aligned, and address bits 1:0 of both
AXI4-Lite address channels are ignored. Byte strobes apply to every writable
register. A write with a clear strobe leaves those bytes unchanged, including
the bytes of a staging word. The interrupt status acts on the bytes written. A
write with every strobe clear to ``DOORBELL``, ``RING_BASE_LO``,
``RING_BASE_HI``, ``RING_SIZE`` or ``RING_RD`` writes no byte and has no
effect. It queues nothing, clears no ring index and is answered OKAY, also
while a job is queued or running. Reserved bits read as zero and ignore writes.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x48540100
     - [31:16] block identifier 0x4854, [15:8] major version 1, [7:0] minor
       version 0
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - [2:0] jobs queued or running (0 to 4), [3] a job has started and is
       not done,
       [4] the oldest job that has not started waits for ring room, updated
       within 8 cycles
   * - 0x00C
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - [0] ``DONE``, [1] ``ERROR``
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [0] enables ``DONE``, [1] enables ``ERROR``
   * - 0x014
     - ``DOORBELL``
     - WO
     - none
     - any write queues the staged job, reads return 0
   * - 0x020
     - ``RING_BASE_LO``
     - RW
     - 0
     - [31:4] ring base bits 31:4, [3:0] read as zero
   * - 0x024
     - ``RING_BASE_HI``
     - RW
     - 0
     - [7:0] ring base bits 39:32
   * - 0x028
     - ``RING_SIZE``
     - RW
     - 0
     - [15:0] ring size in records, 1 to 32768
   * - 0x02C
     - ``RING_WR``
     - RO
     - 0
     - [15:0] write index, advanced as records are written
   * - 0x030
     - ``RING_RD``
     - RW
     - 0
     - [15:0] read index, written by software
   * - 0x034
     - ``RING_RSV``
     - RO
     - 0
     - [15:0] reserve index, advanced at job start
   * - 0x040
     - ``STAT_PASSES``
     - RO
     - 0
     - decoding passes of the last finished job
   * - 0x044
     - ``STAT_RERUNS``
     - RO
     - 0
     - passes rerun at list size 8
   * - 0x048
     - ``STAT_ABORTS``
     - RO
     - 0
     - passes ended by a CRC abort or a line abort
   * - 0x04C
     - ``STAT_DEPTH``
     - RO
     - 0
     - information bits decoded, summed over aborted passes
   * - 0x100 to 0x1FC
     - ``JOB``
     - WO
     - none
     - staging window, see below

Any other offset is unmapped. A read of a write-only register or of the staging
window returns zero with OKAY.

Job staging
-----------

The staging window holds one job of 64 words. Word ``w`` is at offset
0x100 + 4 ``w``.

.. list-table::
   :header-rows: 1

   * - Word
     - Name
     - Fields
     - Required
   * - 0
     - ``JOB_LLR_LO``
     - [31:0] LLR base bits 31:0, bits 3:0 must be zero
     - yes
   * - 1
     - ``JOB_LLR_HI``
     - [7:0] LLR base bits 39:32
     - yes
   * - 2
     - ``JOB_SIZE``
     - [5:0] candidate count, 1 to 48, [10:8] RNTI count, 1 to 4
     - yes
   * - 3
     - ``JOB_RNTI01``
     - [15:0] RNTI 0, [31:16] RNTI 1
     - yes
   * - 4
     - ``JOB_RNTI23``
     - [15:0] RNTI 2, [31:16] RNTI 3
     - when the RNTI count is above 2
   * - 5 to 14
     - ``JOB_LINE``
     - [7:0] slope ``S``, [15:8] rerun offset ``Or`` / 64 (list size 2 only,
       reserved at list size 8), [31:16] offset ``O``; word 5 + 5 ``s`` + ``g``
       for list size 2 (``s`` = 0) or 8 (``s`` = 1) and level index ``g``
       (levels 1, 2, 4, 8, 16), see `Metric line words`_
     - no, ``LINE_DEFAULTS`` of the package when unwritten
   * - 15
     - reserved
     - unmapped
     -
   * - 16 to 63
     - ``JOB_CAND``
     - [7:0] first CCE, [12:8] aggregation level, [22:16] payload size A
     - candidates 0 to count - 1

The job queue has four slots. Staging writes go straight into the tail slot,
the first free slot after the queued jobs, so a queued or running job never
sees a later staging write. The tail slot keeps a written flag for every word,
cleared when the slot becomes the tail after a doorbell or reset. A word counts
as written after any write to it, whatever its strobes. A write to a word that
was not written since the slot became the tail starts from zero, or from its
entry of ``LINE_DEFAULTS`` for a line word, so bytes with a clear strobe keep
that value. A line
word that was never written takes its value from ``LINE_DEFAULTS``. While all
four slots hold jobs, there is no tail slot, and a staging write is answered
SLVERR and changes nothing, not even a written flag.

A doorbell write queues the staged job when all of the following hold, and is
answered SLVERR with nothing queued otherwise:

* a slot is free,
* every required word has been written since the slot became the tail,
* the candidate count and the RNTI count are within the ranges of
  ``JOB_SIZE``,
* LLR base bits 3:0 are zero,
* the candidate count is at most ``RING_SIZE``.

Candidates are checked when they are decoded, not at the doorbell. A queued job
starts when the jobs before it have started and the ring has room for all its
records. A running job keeps its slot until the write response of its last
record has returned. A staging write or doorbell finds that slot free when
the later of its address and data handshakes comes no earlier than the cycle
before the handshake of that write response, and finds it still held when
both of its handshakes come earlier.

The queue serves one AXI4-Lite write at a time, so staging writes and doorbells
take effect in the order of their write responses. A staging write that is
answered OKAY belongs to the job of the next successful doorbell.

Metric line words
-----------------

A line word gives the offset ``O``, the slope ``S`` and, at list size 2, the
rerun offset ``Or`` of the metric line of one list size and level, as defined
in *Houting-SCL decoder* (sections Metric line and Adaptive list). The line
starts at ``O mu``, where ``mu`` is the channel magnitude of the candidate,
and rises by ``S`` times the magnitude ``F`` of each frozen leaf, rate-0,
repetition or SPC node that the pass decodes (``F`` is defined in the decoder
specification). Bits
[15:8] of a list-8 word are stored as written and never used. A word whose
``O`` is 0xFFFF never ends a pass and, at list size 2, always passes the rerun
test, so 0xFFFF0000 turns the metric test off.

The package (``rtl/ht_pkg.sv``) holds these constants, which the decoder and
its reference model share.

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
     - Meaning
   * - ``LINE_DEFAULTS``
     - table below
     - ``line_t [1:0][LEVELS-1:0]``, by list size (0 for 2, 1 for 8) and level
       index, the words of unwritten line words
   * - ``line_t``
     - ``{offset[15:0], rerun[7:0], slope[7:0]}``
     - packed line word, ``rerun`` = ``Or`` / 64
   * - ``LINE_OPEN``
     - 0xFFFF
     - offset that never ends a pass and always passes the rerun test
   * - ``RERUN_UNIT``
     - 64
     - ``Or`` per unit of the ``rerun`` field
   * - ``MU_SHIFT``
     - 6
     - ``mu`` is the sum of ``|e_k|`` over the candidate shifted right by
       ``MU_SHIFT`` + log2 ``L``

The defaults lose at most a tenth of the block errors of open lines at each
Es/N0 from the threshold of the level up, as measured by the replay described
below. Below the threshold, software that knows the Es/N0 of the CORESET writes the low-SNR
words of the level. Es/N0 is per QPSK symbol.

.. list-table::
   :header-rows: 1

   * - Level
     - Default, list 2
     - Default, list 8
     - Threshold
     - Below it, list 2
     - Below it, list 8
   * - 1
     - 0x026E0903
     - 0x01F40007
     - 5 dB
     - 0x00CA024B
     - 0x01DF0025
   * - 2
     - 0x02DC0043
     - 0x026E0042
     - 2 dB
     - 0x031C035B
     - 0x04A40045
   * - 4
     - 0x083E0F57
     - 0x1AC70021
     - -2 dB
     - 0x0C82275B
     - 0x19F90039
   * - 8
     - 0x1DC50028
     - 0x1EBC0025
     - -4 dB
     - 0x1DB3754C
     - 0x2631003B
   * - 16
     - 0x1FA80046
     - 0x20CB0044
     - -8 dB
     - 0x23AF855A
     - 0x41C6003B

The words come from the bit-exact model on the frames of ``make bler``
(``dv/bler/line_study.py``). Passes were traced with open lines and every
candidate word was replayed on the traces. Each word is the offset and slope
that end noise-only passes earliest while losing at most a tenth of the block
errors of open lines at each Es/N0 they cover. Signal frames carry A = 40 and
60 at every level, and A = 39 and 57 at 5 and 6 dB. The defaults cover the
threshold and above, with signal frames up to 6 dB, where they lost none. The low-SNR words cover
every Es/N0 measured for the level. The rerun offset comes from the same
replay with the slope of the list-2 word. ``make bler`` applies the words in
force at each Es/N0 of its sweep.

LLR buffer
----------

The CORESET buffer holds 108 LLRs per CCE (6 REGs of 9 QPSK resource elements)
in CCE order. Each LLR is a 6-bit two's complement value, positive when bit 0 is
more likely, and the LLRs are packed LSB first into 81 bytes per CCE, so LLR
``j`` of CCE ``c`` occupies bits ``6 j`` to ``6 j + 5`` of the little-endian
byte string that starts at ``llr_base + 81 c``. The value -32 is read as -31.
The rate-matched sequence ``e_0`` to ``e_{E-1}`` of a candidate at level ``L``
starting at CCE ``c0`` is the 108 ``L`` LLRs of CCEs ``c0`` to ``c0 + L - 1``
in order.

Records
-------

Each candidate of a job produces exactly one record of 16 bytes, written as one
beat at ``ring_base + 16 (index mod RING_SIZE)``. Records appear in candidate
order.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - status
     - see the table below
   * - 3
     - rerun
     - the reported pass ran at list size 8 after a pass at list size 2
   * - 4
     - abort
     - the reported pass ended with a CRC abort or a line abort
   * - 7:5
     - reserved
     - zero
   * - 9:8
     - RNTI index
     - RNTI of the job that matched, zero unless found or duplicate
   * - 15:10
     - candidate
     - index of the candidate in the job
   * - 31:16
     - metric
     - path metric of the reported path
   * - 127:32
     - payload
     - found: ``a_i`` at bit 32 + ``i``, zero above A; duplicate: bits 37:32
       name the earlier candidate that reported the DCI; otherwise zero

.. list-table::
   :header-rows: 1

   * - Code
     - Status
     - Meaning
   * - 0
     - not found
     - no path passed the CRC for any RNTI of the job
   * - 1
     - found
     - a path passed the full CRC for the RNTI given by the index
   * - 2
     - duplicate
     - an earlier candidate of the job in job order with an overlapping CCE range
       was reported found with the same RNTI index, A and payload
   * - 3
     - bus error
     - one of its CCEs was marked by a fetch error (Errors), not decoded
   * - 4
     - config error
     - A outside 12 to 96, A + 24 above 108 L, a level other than 1, 2, 4, 8 or 16,
       or a last CCE above 255; not decoded

Bus-error and config-error records carry zero in every field but status and
candidate. A duplicate record keeps the RNTI index, metric, rerun flag and abort
flag of its own pass. A not-found record carries the metric of the pass it
reports, which is the best path at an abort.

Ring
----

The ring holds ``RING_SIZE`` records from ``ring_base``. Its three indices count
modulo twice the ring size, so a full ring and an empty one differ:

* ``RING_WR`` advances by one for every record whose write response has
  returned, with either response, and counts the record from the cycle after
  the handshake of that response, so a burst of several records advances it
  by its length at once,
* ``RING_RSV`` advances by the candidate count when a job starts,
* ``RING_RD`` is written by software after it has read records.

The ring is empty when ``RING_WR`` equals ``RING_RD`` and holds
(``RING_WR`` - ``RING_RD``) mod 2 ``RING_SIZE`` records. A job starts only when
``RING_SIZE`` - ((``RING_RSV`` - ``RING_RD``) mod 2 ``RING_SIZE``) is at least its
candidate count, so a started job never waits for ring space.

``RING_BASE_LO``, ``RING_BASE_HI`` and ``RING_SIZE`` can be written only while
no job is queued or running. Such a write clears all three indices. Only a
write with every strobe clear writes no byte, so a write whose strobes select
only reserved bytes (``RING_SIZE`` bytes 3:2, ``RING_BASE_HI`` bytes 3:1) also
clears them. A size outside the range of the register map is refused with
SLVERR. ``RING_RD`` can be written at any time.
A value ``v`` is taken when ``v`` is below 2 ``RING_SIZE`` and
(``v`` - ``RING_RD``) mod 2 ``RING_SIZE`` is at most
(``RING_WR`` - ``RING_RD``) mod 2 ``RING_SIZE``, and is refused with SLVERR
otherwise. A ``RING_RD`` write counts a record in ``RING_WR`` when the later
of its address and data handshakes comes no earlier than the cycle before the
handshake of that record's write response, and does not count it when both of
its handshakes come earlier. A record is thus freed only after its write
response has returned.

Records are written as INCR bursts of 1 to 16 beats that never cross the ring
end or a 4 KB boundary. A job is done when the write response of its last
record has returned.

Interrupt
---------

When a job is done, ``IRQ_STATUS.DONE`` is set, and ``IRQ_STATUS.ERROR`` is set
too when any record of the job had status bus error or config error or received
a write response of SLVERR or DECERR. Writing one to a status bit clears it.

``o_irq`` is high while any bit of ``IRQ_STATUS`` is set together with its
enable. It is driven by a single flop that changes on the same clock edge as
``IRQ_STATUS`` and ``IRQ_ENABLE``, so it does not pulse when a status bit and
its enable change together. The registers and ``o_irq`` take their new values
at these latencies, counted from the cycle ``h`` of the handshake named:

.. list-table::
   :header-rows: 1

   * - Event
     - Handshake ``h``
     - New value from cycle
   * - job done (``DONE`` set, ``ERROR`` set when due, statistics registers
       loaded)
     - write response of the job's last record
     - ``h`` + 2
   * - ``IRQ_STATUS`` or ``IRQ_ENABLE`` write
     - the later of its address and data handshakes
     - ``h`` + 3, the first cycle of its ``BVALID``

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Response
   * - RRESP SLVERR or DECERR on a fetch
     - the CCEs of that fetch with a byte in that beat are marked, every
       candidate on a marked CCE gets a bus-error record, ``ERROR`` at done
   * - BRESP SLVERR or DECERR on a record
     - record lost, ``RING_WR`` still advances, ``ERROR`` at done
   * - invalid candidate
     - config-error record, ``ERROR`` at done
   * - doorbell refused, see job staging
     - SLVERR, nothing queued
   * - staging write with all four slots taken
     - SLVERR, nothing written
   * - ring base, size or ``RING_RD`` write refused, see ring
     - SLVERR, nothing written
   * - write to a read-only register (``ID``, ``STATUS``, ``RING_WR``,
       ``RING_RSV``, statistics)
     - SLVERR
   * - read or write of an unmapped offset, including job word 15
     - DECERR, also for a write to job word 15 while all four slots hold jobs

A fetch that reads the same beat and gets OKAY marks nothing, so the
candidates of a CCE that shares the beat but was fetched by another request
are decoded from their data. A mark is kept for the rest of the job when the
CCE cache is built in, so a later candidate on the same CCE also gets a
bus-error record. Without the cache every candidate fetches its own CCEs and is
judged by its own fetch.

Ordering
--------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - a read and a write of the same register at the same time
     - order free, the read returns the value before or after the write
   * - staging writes and doorbells while the queue fills or drains
     - taken one at a time in the order of their write responses; a write
       answered SLVERR changed nothing
   * - ``RING_RD`` write while records land
     - a record counts by the handshake rule of section Ring
   * - ``IRQ_STATUS`` clear whose new value falls in the same cycle as that of
       a job done on the same bit
     - the event wins, the bit stays set
   * - ring base or size write in the cycle a job is queued by the doorbell
     - cannot happen, the slave performs one write at a time

Job bound
---------

A job is done within a bound set by its candidates, counted from the cycle in
which it is at the head of the queue with ring room, when no other job runs and
the memory keeps to these limits:

* the first beat of every read comes within 64 cycles of its address
  handshake, and every later beat within 64 cycles of the beat before it,
* every write response comes within 64 cycles of the last beat of its burst,
* ``ARREADY``, ``AWREADY`` and ``WREADY`` are high at least one cycle in two.

The bound is the sum of the terms below over the candidates of the job, plus
2,961 cycles. A candidate with a configuration error adds its 338 cycles of
retirement alone. A candidate with a bus error adds the shares of fetch,
recovery and table build, and retirement, but no decoding share. ``L`` is the
aggregation level of a candidate, and ``T`` is the pass bound of *Decoder
core*, section Pass bound, for the candidate's ``N`` and ``K``.

.. list-table::
   :header-rows: 1

   * - Share
     - Cycles
     - Basis
   * - job start to the first load, once per job
     - 1,000
     - allowance, not proved
   * - fetch
     - 987 ``L`` + 141
     - read master, 7 chunks a CCE at most 141 cycles apart
   * - recovery and table build after the last chunk
     - 128
     - allowance, not proved
   * - decoding with the adaptive list
     - ``T(N, K, 2)`` + ``T(N, K, 8)`` + 4
     - decoder core and candidate handoffs
   * - decoding without the adaptive list
     - ``T(N, K, 8)`` + 2
     - decoder core and candidate handoffs
   * - retirement and hand-over to the write master
     - 338
     - 5 ``CAND_MAX`` in retirement and 98 for a free record slot
   * - last write response and done, once per job
     - 1,961
     - write master

The shares are added as if nothing overlapped. Every stage takes candidates in
order and waits only for work of earlier candidates, so no candidate ends later
than the sum of the shares of all candidates up to it. A candidate at level 16
with ``N`` = 512 and ``K`` = 120 has the largest terms, 23,609 cycles, so a job
of ``n`` candidates is done within 2,961 + 23,609 ``n`` cycles. *Houting-SCL
formal checks* gives which shares are proved and at which sizes.
