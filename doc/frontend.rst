Front end
=========

The front end turns the channel LLRs of a candidate into the inputs of the
decoder. ``ht_ccecache`` keeps the CCEs that overlapping candidates share, so
that each is read from memory once per job. ``ht_ratercv`` writes the recovered
LLRs ``d`` into one of two channel banks, and ``ht_frozen`` builds the frozen
set, the roles of the information leaves, the CRC start value and the node
classes into one of two table banks. Both work on the bank that the decoder is
not reading, so recovery and the table build of the next candidate overlap the
decoding of the current one. The coding rules they follow are those of the
decoder specification (code construction and rate recovery).

Rate recovery
-------------

Operation
~~~~~~~~~

After the start handshake the unit takes exactly ``7 L`` chunks at up to one a
cycle and tracks the ``y`` position of every chunk (``k mod N`` for repetition,
``k + N - E`` for puncturing, ``k`` for shortening). A stored value of -32 is
read as -31 and sign-extended to 8 bits. A realigner collects the chunks into
groups of 16 consecutive ``y`` positions that start at a multiple of 16. The 12
LLRs of the last chunk of a CCE and the offset ``N - E`` of puncturing are
absorbed there, and a group that the sequence leaves partly empty is padded
with the fill value.

Each group is written straight to its place in the bank. Position ``n`` of
``y`` belongs to bank entry ``J(n)``, so a group lands as one run of 16 entries
for ``N`` = 512, two runs of 8 for ``N`` = 256 and four runs of 4 for
``N`` = 128. No separate de-interleaving pass is needed.

In the cycle after the start handshake every entry of the bank is set to the
fill value, +127 for shortening and 0 otherwise. Positions that no ``e_k``
reaches keep it, which gives the punctured zeros and the shortened +127. With
repetition the first ``N`` LLRs are written, and every later group reads its
16-entry block, adds with saturation to -127 .. 127 and writes the sum back.
The same block returns only 32 groups later, so the read and the write never
meet in the pipeline.

.. list-table:: Recovery pipeline
   :header-rows: 1

   * - Stage
     - Work
   * - intake
     - chunk accepted, -32 mapped, ``y`` position, chunk size and pass recorded
   * - realign
     - rotation by the position modulo 16, merge with the open group
   * - address
     - sub-block pattern lookups for the runs of the group
   * - read
     - old block read for combining
   * - write
     - saturating add and write into the bank

At full input rate a candidate takes ``7 L + 6`` cycles from the start
handshake to ``o_done_valid``, one more when its last group is partial, so 118
cycles for ``E`` = 1,728. ``o_done_error`` is the OR of the chunk error flags
of the candidate.

Beside the realigner the unit sums the magnitudes of the ``E`` channel LLRs as
they are taken (-32 read as -31, the four unused lanes of the last chunk of a
CCE left out): the registered chunk is summed in fours, then the four sums, and
the chunk sum is added to a 16-bit total. ``o_done_mu`` is the total shifted
right by ``MU_SHIFT`` + log2 ``L``, the channel magnitude ``mu`` of the
candidate (0 to 52). The shift is taken at the start from ``E``, whose power of
two above is ``128 L``. The sum is complete before the done handshake, and
``ht_search`` keeps ``mu`` with the bank slot for every pass of the candidate.

Sizes
~~~~~

The unit takes ``N`` of 128, 256 and 512, and repetition only at ``N`` = 512.
These are the only cases of the code construction, since ``K`` is at least 36
and ``E`` is a multiple of 108. A start outside them fails an assertion.

A package with a smaller ``NMAX`` limits the mother code to ``NMAX``. The unit
then takes ``N`` from 128 up to ``NMAX`` and repetition at ``N`` = ``NMAX``,
and a group is written as the runs of those sizes only. 128 is the smallest
``NMAX`` that carries a level-1 code.

Clocking and reads
~~~~~~~~~~~~~~~~~~

Each channel bank is 512 entries of 8 bits in flops, split into 32 slices of
16 entries, each behind its own clock gate. A slice is clocked only in the
cycles that write it, which are the cycle that fills the bank and the cycles in
which the write stage hits one of its entries, and only while
``i_bank_gate_en`` of its bank is high. A cycle writes at most 16 entries, in
one slice at ``N`` = 512 and in up to four at ``N`` = 128. The read register of
``o_rd_data`` (1,024 flops) is clocked only in cycles with ``i_rd_en`` and
during reset, and the pipeline from intake to write (748 flops in the
synthesized netlist) only while a candidate is between its start and done
handshakes. Entries from ``N`` on hold the fill value.

Table build
-----------

Operation
~~~~~~~~~

A build takes ``N`` and the rate-matching mode from the code word of the
request. It then runs two streams side by side, 16 entries a cycle.

* The reliability sequence restricted to 512 is streamed from its most reliable
  end in 32 cycles. Each entry passes a filter (below ``N`` and not pre-frozen,
  computed from ``J^-1`` and the limits of puncturing or shortening), a prefix
  count over the 16 lanes and a compare against the number of positions still
  wanted. The first ``K`` survivors are cleared in the frozen mask of the bank,
  which starts with every leaf frozen.
* The input interleaver pattern is streamed in 11 cycles. Entries of at least
  ``164 - K`` are kept, reduced by ``164 - K``, compacted by a prefix count and
  appended to the role table, so that role ``k`` is ``Pi(k)``.

The decoder counts information leaves in increasing leaf order and addresses
the role table with that count, so the table needs no leaf index.

When the mask is complete, node flags (all frozen, all information, frozen
except the last, information except the first) are formed bottom-up over the
heap of size ``N``. Nodes 16 and above are classified in one cycle and nodes
1 to 15 in the next. The classification and the class tables of both banks sit
in the submodule ``ht_frozen_class``. The CRC start value ``CRC_INITS[A]`` is
stored at the start of the build.

A build takes 41 cycles from the build handshake to ``o_done_valid``. A bank
that already carries the requested ``(K, E)`` raises ``o_done_valid`` in the
cycle after the handshake. Tags are cleared by reset and invalidated when a
full build starts.

.. list-table:: Contents of a table bank
   :header-rows: 1

   * - Table
     - Entries
     - Bits
   * - frozen mask
     - 512 leaves
     - 512
   * - roles
     - 120 of 7 bits
     - 840
   * - node classes
     - 511 internal nodes of 3 bits
     - 1,533
   * - CRC start value and ``n``
     - 1
     - 28

Both banks sit in flops, and each bank has three clock gates, which follow
``i_bank_gate_en`` of the bank and the build that writes it.

.. list-table:: Clock gates of a table bank
   :header-rows: 1

   * - Gate
     - Flops
     - Clocked in
   * - ``u_frozen_gate``
     - frozen mask, CRC start value and ``n`` (540)
     - the first cycle of a build and the cycles of the last stream stage
   * - ``u_role_gate``
     - roles (840)
     - the cycles that append roles
   * - ``u_class_gate`` (in ``ht_frozen_class``)
     - node classes (1,277)
     - the two classification cycles

A node above two leaves is never SPC and class entry 0 is never written, so
synthesis keeps 2,657 flops a bank. A build that finds its ``(K, E)`` in the
bank clocks none of them. The build datapath (1,290 flops in the synthesized
netlist) is clocked only from the build handshake to the done handshake. Tags,
18 bits and a valid bit per bank, and the read registers are ungated.

Reads
~~~~~

.. list-table:: Table read ports
   :header-rows: 1

   * - Request
     - Result one cycle later
   * - ``i_frz_row``
     - ``o_frz_bits``, frozen flags of leaves ``16 row`` to ``16 row + 15``
   * - ``i_role_idx``
     - ``o_roles``, roles ``idx`` to ``idx + 15``, zero beyond 119
   * - ``i_node_idx``
     - ``o_node_class``. Nodes from ``N`` on are leaves and read as rate-0 or
       rate-1 from the frozen mask.
   * - ``i_rd_bank``
     - ``o_crc_init`` follows in the same cycle

CCE cache
---------

Organization
~~~~~~~~~~~~

The cache holds 16 CCEs, direct mapped by ``cce[3:0]`` and tagged by the full
CCE index. The LLRs sit in a single-port RAM of 128 rows of 96 bits behind
``ht_ram_sp``. Chunk ``m`` of entry ``e`` is row ``8 e + m``, and row 7 of every
entry is unused. Control state is kept in flops.

.. list-table:: Entry state
   :header-rows: 1

   * - Field
     - Meaning
   * - tag
     - CCE index of the entry
   * - valid
     - all 7 chunks written
   * - pending
     - allocated, chunks still to come
   * - error
     - a chunk of the CCE had a fetch error in this job
   * - stale
     - left from the previous job, never hit
   * - fetch pin, recovery pin
     - used by the candidate in that stage

A 256-bit vector records every CCE of the job that returned a fetch error.

Operation
~~~~~~~~~

A load enters the fetch stage when that stage is empty, and the entries of its
CCEs are looked up two cycles later. An entry hits when it is valid or pending,
not stale, and carries the CCE as its tag. Every other entry of the candidate
is a miss and is allocated (tag set, pending, error taken from the vector of
the job). When a miss falls on an entry that is pinned by either stage, the
whole lookup waits and is repeated in the next cycle. Otherwise the candidate
pins all its entries, hits included, and issues one fetch for each run of
consecutive missing CCEs, in CCE order, with a count of up to 16.

When every fetch has been accepted and the recovery stage is free, the
candidate moves there and its fetch pins become recovery pins. The recovery
stage waits until all its entries are valid, then reads the ``7 L`` rows in CCE
order into a four-entry output queue that drives ``o_llr_*``. ``o_llr_error``
is the OR of the error flags of the entries of the candidate and is set on
every chunk. The recovery pins are released when the last chunk is taken.
Because the fetch stage already works on the next load, its fetches overlap the
streaming of the current one.

Returning chunks pass a two-entry queue and are written at the row of their
CCE and index. The seventh chunk makes the entry valid, and a chunk with an
error flag marks the entry and the CCE as errored.

Shared resources
~~~~~~~~~~~~~~~~

.. list-table:: Requests that meet
   :header-rows: 1

   * - Requests
     - Outcome
   * - a chunk write and a stream read for the RAM port
     - they alternate while both wait, so neither is starved
   * - an allocation onto an entry pinned for another CCE
     - the lookup waits until the pin is released
   * - a hit on a pending entry
     - the candidate streams once the entry is filled
   * - ``i_job_start`` while a load is in the fetch stage
     - the invalidation and new loads wait until the fetch stage is empty
   * - ``i_job_start`` while a candidate streams
     - its entries become stale and it finishes with its own data

At the invalidation, unpinned entries are cleared, pinned entries become stale,
and the errored-CCE vector is cleared. A fetch error is therefore kept for the
rest of the job, also when the entry of the CCE is replaced and fetched again.
With candidates aligned to their level and taken in window order, each CCE is
fetched once per job.

Verification
------------

The unit testbench of the table build (``dv/unit/tb_frozen.sv``) compares every
table of both banks with the expected dump of ``dv/vectors/dump_tables.py`` for every
``A`` from 12 to 96 at every level with ``A + 24 <= 108 L``. It checks node
classes against classes recomputed from the expected frozen mask, a repeated
build of the same ``(K, E)`` into the same bank (done within 3 cycles), the
other bank after every build, a full build when only the other bank carries the
tag, and builds after a reset and after a reset in the middle of a build. It
is run with ``+TABLES=`` naming the dump.

The rate-recovery testbench (``dv/unit/tb_ratercv.sv``) reads every entry of
the written bank through both read ports and compares it with ``ref_recover``
of the reference model. It compares ``o_done_error`` with the error flags it
sent and ``o_done_mu`` with ``ref_channel_mu``. The candidates are payloads of
12, 20, 40, 60 and 96 bits at every level that takes them, then 40 random
payloads and levels, with random gaps between chunks and random values in the
unused lanes of the last chunk of a CCE. Most LLRs are near the largest
magnitudes, and -32 is sent as well. While one bank is written, the other is
read and checked, as during a decode. A reset after nine chunks of a candidate
is followed by a full candidate into the same bank. The test fails when a
rate-matching mode was never sent, or when no repeated entry saturated at a
size where a level-16 code repeats a position more than four times.

Both testbenches also run at the small layout size (PE 8, NMAX 128) as
``unit.frozen_small`` and ``unit.ratercv_small``. They are built from the
package copy that ``syn/pnr/reduce_pkg.py --size small`` writes to
``build/pkg_small``. Their table dump is written by ``dump_tables.py
--package``, which limits the mother code to the ``NMAX`` of that copy, so
every level above 1 is a repetition code at ``N`` = 128 there.

The cache testbench (``dv/unit/tb_ccecache.sv``) models the fetch port with a
latency, random ready and valid gaps, and errors on chosen CCEs. It checks
every streamed chunk and its error flag, and counts the fetches of every CCE
in every job. Its jobs cover every level in window order with a slow memory,
two loads of the same AL16 CCEs followed by the next window with a fast memory
and a slow consumer, a fetch error on a CCE shared by several candidates,
unaligned candidates with an error that the refetch does not repeat, random
jobs started while the previous one streams, and a reset in the middle of a
job.
