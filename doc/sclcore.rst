Decoder core
============

``ht_sclcore`` walks the polar decoding tree of one candidate for every path
of the list at once. It holds eight path lanes, each with 64 f/g processing
elements, its own copy of the tree's LLR memory, its partial sums and its
96-bit payload register. A tree sequencer (``ht_sclseq``) issues one step at a
time to all lanes in lockstep. ``ht_pmsort`` keeps the path metrics and
selects the survivors of a fork, and ``ht_crcsel`` checks the distributed CRC
and picks the final path. Leaves are decided one bit at a time. Node decoders
are not built yet, so ``o_bits_valid`` and ``o_node_idx`` are held at zero and
the node class input is not read.

Tree steps
----------

Stage ``k`` holds the ``2^k`` LLRs of one node. The root stage ``n`` is the
channel bank, read through ``o_ch_rd_*`` two rows at a time, and stages 8 down
to 1 are kept in flops in every lane. A step at stage ``k`` reads the node's
LLRs and writes the ``2^(k-1)`` LLRs of one child into stage ``k - 1``,
computing f for a left child and g for a right child. A step covers up to 64
outputs a cycle, so it takes four cycles at stage 9, two at stage 8 and one
below. The step at stage 1 produces a leaf LLR, which is not stored.

Leaf ``i`` is reached by a g step at stage ``t + 1``, where ``t`` is the number
of trailing zeros of ``i``, followed by f steps down to stage 1. Leaf 0 starts
with f at the root.

Every step passes through three pipeline stages.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - issue
     - pointer-table lookup, channel read request
   * - read
     - row select in every copy, copy select per lane, channel conversion,
       operand registers
   * - compute
     - f or g with saturation, write of the child row, leaf penalties

A step that reads the stage written by the step before it is issued two cycles
after that step's last chunk. Every other step is issued in the next cycle, so
a frozen leaf adds no bubble. The channel arrives in two's complement and is
converted once to sign and magnitude, the format of every internal LLR. A
channel value of -128 is read as -127.

Processing elements
-------------------

Each element computes one output from the pair ``a``, ``b`` and, for g, the
partial sum ``s`` of the left child.

.. list-table::
   :header-rows: 1

   * - Step
     - Result
   * - f
     - sign ``a`` xor sign ``b``, magnitude ``min(|a|, |b|)``
   * - g, same signs
     - sign of ``b``, magnitude ``min(|a| + |b|, 127)``
   * - g, opposite signs
     - sign of the larger magnitude, magnitude ``||a| - |b||``

For g the sign of ``a`` is inverted when ``s`` is 1. A zero magnitude may carry
either sign, which changes neither a later result nor a penalty.

Leaves and forks
----------------

At a frozen leaf the core issues a non-fork update with ``o_upd_pen0`` set to
``|llr|`` for every live lane whose leaf LLR is negative, and continues without
waiting. At an information leaf it issues a fork with both penalties and the
role of the leaf, then holds the next step until ``ht_crcsel`` answers. The
answer copies each lane's state from ``i_upd_parent`` and records
``i_upd_bit`` in the same cycle as the held step is issued.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - leaf step computed
     - C
   * - ``o_upd_valid``
     - C + 1
   * - ``i_upd_valid`` (with the real sorter and CRC units)
     - C + 5
   * - next step computed after a fork
     - C + 7
   * - next step computed after a frozen leaf
     - C + 1

Lazy copy
---------

A pointer table names, for every lane and every stored stage, the lane copy
that holds that lane's LLRs. When a lane takes a fork child it takes the
parent's pointer row. A step always writes a lane's own copy and sets that
lane's pointer for the written stage to itself. Because all lanes write the
same stage in the same step, and a step never reads the stage it writes, no
copy is overwritten while another lane still points at it.

Partial sums and the payload register are copied whole at a fork. Partial sums
of stage ``s`` are kept for the left child that the next g at stage ``s + 1``
needs. Deciding bit ``u`` at leaf ``i`` clears stage ``s`` when the low ``s``
bits of ``i`` are zero and then adds ``u`` into every bit ``j`` with
``j & i = j``, for every stage whose bit ``s`` of ``i`` is zero. A payload bit
is written at its payload index (role below A), so the register holds the
payload in order.

Pass
----

.. list-table::
   :header-rows: 1

   * - Cycle
     - Action
   * - H
     - pass handshake, configuration and bank taken
   * - H + 1
     - CRC start value taken, first frozen row and role window requested
   * - H + 2
     - ``o_sort_start`` and ``o_crc_start`` pulse
   * - H + 4
     - first step issued
   * - after the last leaf
     - ``o_end`` pulse, one cycle after the fork answer or three cycles after
       the update of a frozen last leaf
   * - ``i_final_valid``
     - result registered, ``o_result_valid`` until ``i_result_ready``

Frozen flags and roles are read sixteen at a time and the next window is
fetched as soon as the current one is taken, so table reads never stall a step.

.. list-table::
   :header-rows: 1

   * - Result field
     - End of the tree
     - CRC abort
     - Line abort
   * - found
     - ``i_final_found``
     - 0
     - 0
   * - crc_abort
     - 0
     - 1
     - 0
   * - line_abort
     - 0
     - 0
     - 1
   * - rnti_idx
     - ``i_final_rnti_idx`` when found, else 0
     - 0
     - 0
   * - metric
     - ``i_final_metric``
     - ``i_pm[0]`` after the fork
     - ``M`` of the first leaf that crosses
   * - depth
     - ``i_depth`` of the last fork
     - ``i_depth``
     - information bits decided up to that leaf
   * - payload
     - payload register of ``i_final_lane``, zero from bit A up, zero when not
       found
     - 0
     - 0

Metric line
-----------

Every leaf is checked against the line of ``i_pass_cfg.line`` once its metric
update shows on ``i_pm``. For a frozen leaf this is the cycle after the update
is issued. For an information leaf it is the cycle of the fork answer, in which
``i_live`` holds every path of the new list, failed ones included, as the line
compares the smallest metric of all paths. A fork answer with ``i_abort`` is not
checked, because the CRC abort takes precedence.

The check is pipelined over four cycles, starting at the cycle V in which the
leaf's metrics show.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - V
     - dead lanes read as 65535, four pairwise minima, slope added to the
       lower part of the bound
   * - V + 1
     - two minima, carry added to the upper part of the bound
   * - V + 2
     - smallest metric ``M``, both remaining minima compared with the bound
   * - V + 3
     - first crossing of the pass stops the walk

The bound ``256 o + i s`` needs 26 bits. It is kept as a 16-bit lower part and
a 10-bit upper part, loaded with ``256 o`` at the pass handshake and advanced by
the slope at every check, and the carry of the lower part reaches the upper
part one cycle later. Because ``256 M`` exceeds the bound exactly when ``M``
exceeds the bound without its low eight bits, the compare is 16 bits wide and
counts as crossed only while bits 25 and 24 of the bound are zero. Each check
carries the depth of its leaf (``i_depth`` at a fork, else the depth of the last
fork) and its ``M``, so the result names the first leaf that crosses even when
later frozen leaves have been updated meanwhile.

At the first crossing the sequencer is stopped. Steps already in the read and
compute stages finish without issuing an update, and ``o_end`` is not sent.
The result is registered as soon as the sorter is idle, which is in the same
cycle when no update is in flight, one cycle later after a frozen-leaf update,
and in the cycle of the answer when a fork is in flight. The answer of that
fork is not applied. When ``o_end`` has already been sent, the core waits for
``i_final_valid`` and reports the line abort in place of the final selection.

Without anything in flight, ``o_result_valid`` rises four cycles after V. A
fork answer arrives at least four cycles after the check of the leaf before it
started, so that check has finished and a CRC abort never hides the crossing
of an earlier leaf. A line that is never crossed, such as 0xFFFF0000, changes
neither a result nor a cycle count.

Clock gating
------------

Every row of a lane's LLR memory, every partial-sum stage, the payload register
and each group of 16 operand registers sit behind their own ``ht_clkgate``. The
enable of each gate is the lane enable ``i_lane_gate_en`` combined with the
write of that group, and operand groups also need their ``i_pe_gate_en`` bit. A
lane that is not live does not compute, because no other lane will read its
copy before a fork refills it.

Cycle counts
------------

The counts below run from the pass handshake to ``o_result_valid`` and were
taken in the unit testbench with the real sorter and CRC units. The walk does
not depend on the list size, so a pass at L = 2 takes the same time unless it
aborts earlier.

.. list-table::
   :header-rows: 1

   * - N
     - A
     - Cycles
   * - 512
     - 96
     - 2,270
   * - 512
     - 60
     - 2,054
   * - 256
     - 80
     - 1,402
   * - 128
     - 60
     - 896
