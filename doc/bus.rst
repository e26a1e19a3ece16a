Houting-SCL bus unit
====================

``ht_bus`` connects the decoder to the system. It holds the register file and
the job queue behind the AXI4-Lite slave, fetches LLRs with the AXI4 read
master and writes records to the ring with the AXI4 write master. The register
map and every rule seen at the ports are given in *Houting-SCL interface*. This
section describes how the unit implements them.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``ht_bus_regs``
     - AXI4-Lite slave, global registers, ring base, size and read index,
       interrupt, statistics
   * - ``ht_bus_queue``
     - slot RAM, written flags of the tail slot, doorbell checks, slot
       bookkeeping, reserve index, ring-room check, job loader
   * - ``ht_bus_rdm``
     - fetch address pipeline, burst issue, realigner from beats to chunks
   * - ``ht_bus_wrm``
     - record FIFO, burst forming, write data, write responses, ring write
       index, job done
   * - ``ht_bus``
     - wiring only

Register slave
--------------

The write address and the write data are each held in a register as soon as
they arrive, in either order and in any cycles, and ``AWREADY`` and ``WREADY``
stay low until the write response has been taken. Both readies are high in the
first cycle after reset. Once both halves are held, the write is decoded in one
cycle and performed in the next, where every register write, refusal and
interrupt clear takes effect. A ``RING_RD`` write spends two more cycles on its
span check, and staging writes and doorbells are handed to the queue, which
answers with a done pulse and an error flag. ``BVALID`` follows.

Reads are taken one at a time. The address is registered, the read multiplexer
is registered in the next cycle, and ``RVALID`` rises two cycles after the
address handshake.

The ``RING_RD`` check is pipelined over three cycles so that no stage holds more
than one 17-bit subtract or compare. The distances ``(v - RING_RD)`` and
``(RING_WR - RING_RD)`` modulo twice the ring size are formed in the first two
cycles and compared in the third. ``RING_WR`` is sampled in the first cycle, so
the write is judged against the write index of that cycle. A write of the ring
base or size clears ``RING_RD`` in the cycle it is performed and pulses a clear
to the queue and the write master, which clear ``RING_RSV`` and ``RING_WR`` one
cycle later.

A job-done pulse from the write master sets ``DONE`` (and ``ERROR`` when
flagged) and loads the four statistics registers in the same cycle. The new
status is ``(status & ~clear) | event``, so an event wins over a clear of the
same bit. ``o_irq`` comes from a flop loaded with the next status bits, each
ANDed with its next enable and then ORed, so it always equals the OR of the
enabled status bits. The flop output is ANDed with ``i_rst_n`` at the port.

Job queue
---------

The four slots share one single-port RAM of 256 words by 32 bits (``ht_ram_sp``),
addressed by slot and word. Slots are used in ring order. ``head`` is the oldest
slot that holds a job, ``jobs`` counts the slots in use, and ``started`` counts
the jobs that have started and are not yet done. The tail slot is
``head + jobs`` and the next slot to start is ``head + started``.

Staging writes go to the tail slot. The tail keeps a written flag for each of
its 64 words and shadow copies of the candidate count, the RNTI count and LLR
base bits 3:0, so that the doorbell needs no RAM read. A write to a word not
yet written is merged with the word's unwritten value (zero, or the word's
entry of ``LINE_DEFAULTS`` for a line word) and written at once, and so is a
write with all four strobes. A partial write to a word already written reads the word
first and takes one more cycle. Either way the word's written flag is set.

The doorbell checks are registered in one cycle and combined in the next. On
success the candidate count and the written flags of words 4 to 14 are copied
into per-slot registers, ``jobs`` is incremented, and the tail's written flags
and shadows are cleared, since the next slot now becomes the tail. When
the job is loaded, the per-slot flags replace every unwritten line word by its
entry of ``LINE_DEFAULTS`` (by list size and level) and an unwritten RNTI word
by zero.

Job start
---------

The next job starts when the loader is idle, ``i_job_req`` is high, the ring has
room and neither the current nor the previous cycle carried ``o_job_start``.
Ring room is computed from ``RING_RSV``, ``RING_RD`` and ``RING_SIZE`` in four
registered stages (distance, modulo, room, compare with the next job's count).
The next job's count and a flag that a queued job has not started are sampled
in the same cycle as the indices and are delayed along with them, so every
result belongs to one cycle.

A settle counter of four cycles is reloaded by these events:

* a job start, and the reserve update in the cycle after it,
* a doorbell that queues a job,
* an accepted ``RING_RD`` write,
* the clear that follows a write of the ring base or size.

A reload sets the counter to four, and it counts down by one a cycle. A job
starts only once the counter has run out, at the earliest in the fifth cycle
after the last reload event, so a stale result can delay a start but never
allow one. The reload of an accepted ``RING_RD`` write falls in the first
cycle of its ``BVALID``. A job done is not a reload event. It moves ``head``
and ``started`` together, so the next job and its room stay the same.

``STATUS[4]`` does not wait for the counter. It is registered from the room
result in every cycle and shows the room condition of four cycles earlier,
whatever events follow. It therefore trails a change of the condition by four
cycles, within the 8 cycles that *Houting-SCL interface* gives for it.

At the start ``started`` is incremented and ``RING_RSV`` advances by the
candidate count over two cycles (sum, then conditional subtract of twice the
size). The loader then reads words 0 to 14 into the header register and words
16 to 15 + ``n`` for the candidates. Each candidate word is presented on
``o_cand_word`` straight from the RAM output register with ``o_cand_valid``,
one cycle after its read. ``o_job_start`` follows in the cycle after the last
candidate, ``n`` + 17 cycles after the start when the RAM is not shared.

Staging accesses have priority on the RAM port. A staging write occupies the
port for one or two cycles and is followed by at least two cycles in which the
slave issues no RAM access (response and the next address), so the loader is
never held off for long, and a staging write never waits.

Read master
-----------

A fetch request enters a four-stage address pipeline. ``81 c`` and ``81 n`` are
formed as ``(x << 6) + (x << 4) + x`` over two stages, the 40-bit start address
``base + 81 c`` over two more (the low 16 bits with carry, then the high 24
bits), and the beat count ``((start mod 16) + 81 n - 1) / 16 + 1`` in the last
stage. The result is a descriptor (first beat address, byte offset in the first
beat, beat count, first CCE and CCE count) pushed into an 8-entry FIFO.
``o_fetch_ready`` is high while fewer than eight requests are in the pipeline,
in the FIFO or in the realigner, so the pipeline never stalls.

The FIFO has two read pointers. The burst issue walks the descriptors in order
and splits each into INCR bursts of ``min(16, beats left, beats to the next
4 KB line)``. At most four bursts are in flight, counted from ``ARVALID`` to
the handshake of ``RLAST``. The page number (address bits 39:12) and its
increment are kept in separate registers, so the first burst of a descriptor
and a burst that starts on a new page wait one cycle for the increment. ``ARVALID`` and its payload are registered
and change only after the handshake.

The realigner holds a window of two beats (32 bytes) and a 6-bit position of the
next chunk counted from the start of the older beat. A new request starts at
position 32 plus the byte offset, that is two beats before the window. A beat is
accepted, shifting the window by 16 bytes, when the request still has beats to
come and the position is at least 16, so ``RREADY`` depends on registers only. A
chunk of 12 bytes (9 for chunk 6) is emitted when it lies inside the window,
through a byte shifter into the output register, and the position advances by
its length. Both can happen in one cycle, so the output runs at one chunk per
cycle while beats arrive. The error flag of a chunk is the OR of the ``RRESP``
error bits of the one or two beats that hold its bytes. The request is retired
after its last chunk, which frees its descriptor.

Write master
------------

Records enter a 16-entry FIFO, whose rows are held in a register file
(``ht_regfile``, flops with an unclocked read) while the pointers stay in the
master. After a job's last record, intake stops until
that record has been placed in a burst, so a burst never holds records of two
jobs. The ring position of the next burst is kept as ``pos`` (0 to size - 1), a
lap bit and the index modulo twice the size. Two registered stages derive the
beat address ``base + 16 pos``, the records left to the ring end and the beats
left to the next 4 KB line. A burst is formed when no address is pending, fewer
than four bursts are outstanding and the address stages are up to date. It
takes ``min(records waiting, 16, records to the ring end, beats to the 4 KB
line)`` records, and its entry in the burst table holds its length, the ring
index after it, whether it ends a job, and the job's record-status error.

Write data leave the FIFO in order through a registered ``W`` stage and may run
ahead of their address. Write responses arrive in burst order. Each one sets
``RING_WR`` to the index stored with its burst, whatever the response, and a
response other than OKAY is remembered for the job. The response of a job's
last burst pulses job done with the job's error flag and statistics, which were
taken from the last record into a two-entry FIFO in a second register file.

Assertions
----------

Every module ends with concurrent assertions on its own handshakes and
invariants. They cover stable valid and payload on every AXI channel and on the
chunk output, burst length and the 4 KB rule on both masters, at most four reads
in flight, no burst past the ring end, FIFO and table occupancy, all three ring
indices below twice the ring size, the queue counters, and the order of job
loading and job done.
