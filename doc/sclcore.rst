Decoder core
============

``ht_sclcore`` walks the polar decoding tree of one candidate for every path
of the list at once. It holds eight path lanes, each with 64 f/g processing
elements, its own copy of the tree's LLR memory, its partial sums and its
96-bit payload register. A tree sequencer (``ht_sclseq``) issues one step at a
time to all lanes in lockstep, and the datapath (``ht_sclpath``) holds the
pointer table, the read and compute stages and the lanes (``ht_scllane``).
Leaves are decided one bit at a time, and the first node on the way down that
qualifies is decoded whole. ``ht_pmsort`` keeps the path metrics and selects
the survivors of a fork, ``ht_crcsel`` checks the distributed CRC and picks the
final path, ``ht_sclnode`` decides rate-1 and SPC nodes, and ``ht_sclline``
checks the metric line.

.. list-table:: Ports
   :header-rows: 1

   * - Group
     - Signals
     - Use
   * - pass
     - ``i_pass_valid``, ``o_pass_ready``, ``i_pass_cfg``
     - one pass a handshake, taken only while idle
   * - result
     - ``o_result_valid``, ``i_result_ready``, ``o_result``
     - held until taken, fields below
   * - channel bank
     - ``o_ch_rd_en``, ``o_ch_rd_bank``, ``o_ch_rd_row``, ``i_ch_rd_data``
     - two rows of 64 LLRs, data one cycle after the request
   * - code tables
     - ``o_tab_bank``, ``o_frz_row``, ``i_frz_bits``, ``o_role_idx``,
       ``i_roles``, ``o_node_idx``, ``i_node_class``, ``i_crc_init``
     - data one cycle after the address, node index in heap order with the
       root at 1
   * - sorter
     - ``o_sort_start``, ``o_sort_list8``, ``o_upd_*``, ``i_pm``
     - one update or fork a cycle, at most one fork outstanding
   * - CRC unit
     - ``o_crc_*``, ``o_bits_*``, ``o_end``, ``i_upd_*``, ``i_live``,
       ``i_abort``, ``i_depth``, ``i_final_*``
     - answers to forks and bit batches, final selection
   * - clock enables
     - ``i_lane_gate_en``, ``i_pe_gate_en``
     - lane and PE group enables from ``ht_search``

Modules
-------

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Contents
   * - ``ht_sclcore``
     - 1
     - pass control, updates toward the sorter, line magnitudes, result
   * - ``ht_sclseq``
     - 1
     - tree walk, frozen and role windows, node classes
   * - ``ht_sclpath``
     - 1
     - pointer table, read and compute stage control, channel conversion,
       fork register, partial-sum masks and code bits of every decision, LLR
       order of a node
   * - ``ht_scllane``
     - 8
     - LLR memory of one path with its row select, operand select and operand
       registers, 64 PEs (``ht_sclpe``), node sums (``ht_sclsum``), partial
       sums
   * - ``ht_sclpay``
     - 1
     - payload registers of every lane with their fork copy and the bits of
       leaves and nodes, payload of the final lane
   * - ``ht_sclnode``
     - 1
     - rate-1 and SPC node control, fork state of every lane, penalties,
       information bits
   * - ``ht_sclrank``
     - 8
     - magnitudes, pair compares and ranks of one lane's node
   * - ``ht_sclline``
     - 1
     - metric line

A lane selects its own operands from the copies of all lanes or from the
channel, by its entry of the pointer table, and at a fork it takes the partial
sums of its parent. Each lane also registers its own copy of the row select of
the read stage and of the operation and partial-sum select of the compute
stage. Every output of a lane is therefore driven by its registers, through the
row select at most, and every input ends in a register or a clock-gate enable.
The LLR order of a rate-1 or SPC node is formed in ``ht_sclpath`` from the
first eight operands of ``a`` and ``b``. The payload registers of all lanes and
the placement of a node's bits by their roles sit in ``ht_sclpay``, whose size
does not depend on ``PE`` or ``NMAX``. None of this adds a cycle, so the cycle
tables below are those of the core as a whole.

For layout unit by unit, ``ht_scllane``, ``ht_sclpay``, ``ht_sclrank``,
``ht_sclseq`` and ``ht_sclline`` are units of their own, which are placed as
hard blocks in their parents. ``ht_sclnode`` is laid out with its eight ranks
as blocks. ``ht_sclcore`` holds ``ht_sclpath`` and the logic of ``ht_sclnode``
around the blocks of all the others, because a block holds no blocks of its
own. Each unit must stay under 40,000 cells at the reduced package sizes, and
no lane, rank or metric line has a combinational path from an input to an
output.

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
     - pointer-table lookup, channel read request, node class request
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
waiting. At an information leaf it issues a fork with both penalties, the
role of the leaf and the hard decision of every live lane on ``o_upd_hard``
(set when the leaf LLR is negative with a magnitude above zero), then holds the
next step until ``ht_crcsel`` answers. The held step is issued in the cycle
of the answer, in which each lane takes the pointer row of its parent
(``i_upd_parent``), because that step looks the table up at once. The rest of
the fork is registered in ``ht_sclpath``, and in the next cycle every lane of
the new list copies the partial sums and the payload of its parent and records
``i_upd_bit``. The held step reads the partial sums one cycle later again, in
its compute stage. The parent select fans out to every partial-sum and
payload bit of the lanes, and the register keeps that fan-out away from
``i_upd_parent``, which ``ht_crcsel`` drives from a single flop.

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

Nodes decoded whole
-------------------

The issue stage presents on ``o_node_idx`` the node that the current step
writes. Its class returns while that step is in the read stage, which is the
gap cycle before the next step down. When the node qualifies (rate-0 at any
size, repetition up to 64 leaves, rate-1 and SPC up to 16), the sequencer takes
it. It issues one more step at the node's stage, the node read, which is an f
step whose operand registers are kept and whose results are not written. The
node's first half arrives on operand ``a`` and its second half on operand
``b``, so a node of up to 128 LLRs is read in one cycle and a rate-0 node of
256 in two. The sequencer then sets up the g step of the leaf after the node
and holds it until the node is decided. A node that ends the tree ends the walk.

Taking a node moves the table windows past it. The information count rises by
the node's information bits, and the role window shifts when it crosses a
window boundary, so the node's roles can span two windows. They are copied at
the take (``o_bits_roles``). A node that ends a frozen row, or is wider than one,
reloads both frozen rows behind it, which takes three cycles and is over before
the next leaf. A plain shift of the rows is not used there, because a frozen
leaf that ended the row before the node may have shifted them two cycles
earlier, with the next row still being fetched.

.. list-table:: Node classes
   :header-rows: 1

   * - Class
     - Work after the node read
     - Step released
   * - rate-0
     - sum of ``|alpha|`` over the negative LLRs in every lane, one non-fork
       update
     - with the update
   * - repetition
     - both sums, one fork with ``o_upd_info`` set, the role of the node's
       information leaf and the hard decision (the sum of the positive LLRs is
       the smaller), code bits all equal to ``i_upd_bit``
     - with the answer
   * - rate-1, SPC
     - LLRs to ``ht_sclnode``, its updates passed on with ``o_upd_info`` low,
       answers passed back, then one bit batch on ``o_bits_*``
     - with the answer to the batch

The node sums are built in every lane (``ht_sclsum``) from the operand
registers. The first cycle adds groups of 16 magnitudes, masked to the node's
own entries, and the second adds the eight group sums of each sign. In lane 0
the second cycle also adds all sixteen group sums, the magnitude of every entry,
for the metric line. The core then adds the chunk into the penalty register,
which is also the update register, and the magnitude of lane 0 into its own
register. The hard decision of a repetition node compares the two sums of its
chunk, because a repetition node of up to 64 LLRs is read in one chunk when
``PE`` is at least 32. At a smaller ``PE`` it compares the two running sums
after the add, so that register has an add and a compare in series there.
It is a register-to-register path, whose slack at the reduced and small sizes
is given in the README, section Measured results.
Updates of ``ht_sclnode`` carry a hard decision of zero.

A rate-1 or SPC node is loaded only when no metric-line check is in flight.
Because a check can still stop the pass, the load waits for it, so that
``ht_sclnode`` never runs a node that the pass abandons. A fork inside such a
node copies pointer rows, partial sums and payloads from the parents like a
leaf fork, one cycle apart in the same way, but it records no decision, is not
checked against the line and ignores ``i_abort``. When ``ht_sclnode`` signals
``o_done``, the node's code bits are written into the partial sums and its
information bits into the payload registers. ``o_done`` can follow the last
answer at once, in the cycle of the registered copy, and the code and
information bits are then written on top of the parent's copy. The batch of
``o_info_count`` bits leaves on the next cycle. The answer to the batch ends
the node. Its ``i_abort`` and ``i_depth`` are handled as for a leaf fork.

.. list-table:: Node timing, from the gap cycle G in which the node is taken
   :header-rows: 1

   * - Event
     - rate-0
     - repetition
     - rate-1, SPC
   * - node read issued
     - G + 1
     - G + 1
     - G + 1
   * - operands ready, sums start or node load
     - G + 3
     - G + 3
     - G + 3 or later
   * - ``o_upd_valid``
     - G + 6
     - G + 6
     - one cycle after each ``ht_sclnode`` update
   * - step after the node issued
     - G + 6
     - G + 10
     - answer to the batch

A rate-0 node of 256 LLRs takes one cycle more.

Lazy copy
---------

A pointer table names, for every lane and every stored stage, the lane copy
that holds that lane's LLRs. When a lane takes a fork child it takes the
parent's pointer row. A step always writes a lane's own copy and sets that
lane's pointer for the written stage to itself. Because all lanes write the
same stage in the same step, and a step never reads the stage it writes, no
copy is overwritten while another lane still points at it. A node read writes
nothing and leaves the pointers alone.

Partial sums
------------

Partial sums of stage ``s`` are kept for the left child that the next g at
stage ``s + 1`` needs. A decision covers a leaf or a node of ``2^t`` leaves from
leaf ``f`` to leaf ``e = f + 2^t - 1``, with code bits ``beta``. It touches
every stage ``s`` whose bit ``s`` of ``e`` is zero, which are the stages from
``t`` up in which the node is part of a left child. A touched stage is cleared
first when the low ``s`` bits of ``f`` are zero, and then takes ``beta`` into
every bit ``j`` with ``j & e = j``, bit ``j`` taking ``beta[j mod 2^t]``. A leaf
is the case ``t = 0``. Code bits of a repetition node are all equal, so a
16-bit pattern covers every node size. Stages that a decision does not touch
are never read again before they are rewritten, so a fork copies only the
touched stages.

The payload register is copied whole at a fork. A leaf or repetition node
writes its bit at its payload index (role below A), and a rate-1 or SPC node
writes each information bit at the payload index of its role, so the register
holds the payload in order.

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
   * - after the last leaf or node
     - ``o_end`` pulse, one cycle after the last answer or three cycles after
       the update of a frozen last leaf or rate-0 last node
   * - ``i_final_valid``
     - result registered, ``o_result_valid`` until ``i_result_ready``

Frozen flags and roles are read sixteen at a time and the next window is
fetched as soon as the current one is taken, so table reads never stall a step.

A CRC abort stops the walk at once, and the result is registered three cycles
later, when the line check of the same leaf or node has given ``in_line``.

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
   * - in_line
     - rerun test of the last leaf or node
     - rerun test of the aborting leaf or node
     - rerun test of the leaf or node that crossed
   * - rnti_idx
     - ``i_final_rnti_idx`` when found, else 0
     - 0
     - 0
   * - metric
     - ``i_final_metric``
     - ``i_pm[0]`` after the answer
     - ``M`` of the first leaf or node that crosses
   * - depth
     - ``i_depth`` of the last answer
     - ``i_depth``
     - information bits decided up to that leaf or node
   * - payload
     - payload register of ``i_final_lane``, zero from bit A up, zero when not
       found
     - 0
     - 0

Metric line
-----------

``ht_sclline`` keeps two bounds for the pass: the line of ``i_pass_cfg.line``
and the rerun bound, which has the same slope and the rerun offset
``i_pass_cfg.rerun_offset``, which ``ht_search`` forms as ``RERUN_UNIT`` times
the rerun field of the list-2 line word of the level. In the cycle after the
pass handshake each bound is loaded with its offset times the channel magnitude
``mu`` of the candidate (``i_pass_cfg.mu``), a product of 16 by 6 bits in that
cycle alone. Every check raises both bounds by the slope (bits 7:0 of the line
word) times ``F``, the magnitude that lane 0 saw over the frozen leaves of the
leaf or node. A line word whose offset is ``LINE_OPEN`` leaves both bounds
uncrossed.

.. list-table:: ``F`` of a check, from lane 0 before its fork
   :header-rows: 1

   * - Leaf or node
     - ``F``
     - Source
   * - frozen leaf
     - ``|alpha|``
     - leaf LLR of lane 0, registered with the update
   * - rate-0 node
     - sum of ``|alpha_i|`` over the node
     - the sum of all magnitudes that the node sums of lane 0 add in a
       fourth level of their second stage, accumulated over the chunks
   * - repetition node
     - sum of ``|alpha_i|`` over the node
     - as for rate-0
   * - SPC node
     - ``|alpha_q0|``
     - least reliable magnitude of lane 0, registered by ``ht_sclnode`` as the
       node starts
   * - information leaf, rate-1 node
     - 0
     -

The core presents ``F`` one cycle ahead of its check, as a choice among
registers. The unit registers ``F`` as it arrives, registers the product of the
slope and ``F`` (8 by 16 bits) in the check cycle and adds that rise to both
bounds in the cycle after, so ``F`` reaches the multiplier only from a flop of
the unit.

The line is checked at the end of every leaf and every node decoded whole, once
its metric update shows on ``i_pm``. For a frozen leaf or a rate-0 node this is
the cycle after the update is issued. For an information leaf, a repetition
node and the bit batch of a rate-1 or SPC node it is the cycle of the answer,
in which ``i_live`` holds every path of the new list, failed ones included, as
the line compares the smallest metric of all paths. A check at a CRC abort only
sets ``in_line``, because the abort takes precedence.

The check is pipelined over four cycles, starting at the cycle V in which the
metrics show.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - V - 1
     - ``F`` of the check registered
   * - V
     - slope times ``F`` registered, dead lanes read as 65535, four pairwise
       minima
   * - V + 1
     - rise added to both 25-bit bounds, two minima
   * - V + 2
     - smallest metric ``M``, both remaining minima compared with both bounds
   * - V + 3
     - first crossing of the line stops the walk, ``in_line`` of the check
       available

A bound stays below 2^25, because the offset term is below 2^22 and the slope
times every frozen magnitude of a pass is below 2^24. Each bound is therefore a
single 25-bit register whose add never carries out. Both bounds share the rise,
which is formed once. Because ``256 M`` exceeds the bound exactly when ``M``
exceeds the bound without its low eight bits, the compare is 16 bits wide and
counts as crossed only while bit 24 of the bound is zero. The pairwise minima
of cycle V compare the raw metrics in two 8-bit halves that resolve side by
side, and the live bits only steer the select after the compare, because
``i_pm`` reaches the unit late in the cycle. Each check carries the depth of
its leaf or node, so the result names the first one that crosses even when
later frozen leaves have been updated meanwhile.

``ht_sclline`` signals the first crossing of a pass on ``o_cross``, driven
from its own flops. The core takes it as a stop only while the pass runs or
waits for the final selection (``line_go``), and the same pass state, on
``i_enable``, lets the unit record the crossing in its hit flop. A crossing in
any other state is neither acted on nor recorded.

At the first crossing of the line the sequencer is stopped. Steps already in
the read and compute stages finish without issuing an update, and ``o_end`` is
not sent. The result is registered as soon as the sorter is idle, which is in
the same cycle when no update is in flight, one cycle later after a frozen-leaf
update, and in the cycle of the answer when a fork is in flight. The answer of
that fork is not applied. When ``o_end`` has already been sent, the core waits
for ``i_final_valid`` and reports the line abort in place of the final
selection.

The rerun bound never stops a pass. Its test at the last check, at the end of
the tree or at a CRC abort, is the result's ``in_line``, on which
``ht_search`` decides the rerun of a list-2 pass. A line abort reports the
rerun test of the check that crossed.

Without anything in flight, ``o_result_valid`` rises four cycles after V. An
answer arrives at least four cycles after the check of the leaf or node before
it started, so that check has finished and a CRC abort never hides the crossing
of an earlier one.

Clock gating
------------

The datapath flops of the core sit behind ``ht_clkgate`` cells, each with
its ``FLOPS`` parameter giving the number of flops behind it. Every gate of a
lane also needs the lane enable ``i_lane_gate_en`` of ``ht_search``, and every
operand gate needs its bit of ``i_pe_gate_en``. Both are high for the whole
pass, so the terms below decide which cycles are clocked.

.. list-table:: Gates of one lane (``ht_scllane``, ``ht_sclsum``) and of ``ht_sclpay``
   :header-rows: 1

   * - Gate
     - Flops
     - Clocked when
   * - ``g_stage[s].g_row[r].u_gate``
     - one row of stage ``s``, 16 to 512
     - a step writes the row and the lane holds a path
   * - ``g_opd[g].u_gate``
     - 16 operand pairs, 256
     - a step enters the read stage, the lane holds a path and the step
       covers PE group ``g``
   * - ``g_sums[s].u_gate``
     - partial sums of stage ``s``, ``2^s``
     - a decision touches stage ``s`` and the lane holds a path after it,
       where a frozen leaf or rate-0 node writes only the stage it clears
   * - ``u_sum.u_part_gate``, ``u_sum.u_sum_gate``
     - group sums (176) and node sums (28, 42 in lane 0)
     - the read of a rate-0 or repetition node in a lane that holds a path,
       and the cycle after it (the node sums also in reset)
   * - ``u_pay.g_lane[l].u_gate``
     - payload, 96
     - a fork or node decision writes the lane and the lane holds a path
       after it

A step at stage ``k`` covers ``2^(k-1)`` PEs, so PE group ``g`` is clocked
only when ``2^(k-1)`` is above ``16 g``, and a node read covers its node size in
the same way. A lane that holds no path is not clocked at all. At a fork the
copy of the partial sums and the payload goes only to the lanes of the new list
(``i_live`` of the answer), so a lane that becomes live at the fork is clocked
in the cycle after the answer, when the registered copy is written, and no
earlier. Lanes that hold no path keep stale copies, which
no lane reads before a fork refills them.

.. list-table:: Gates of ``ht_sclnode``
   :header-rows: 1

   * - Gate
     - Flops
     - Clocked when
   * - ``u_rank_gate``
     - hard decisions and the magnitudes and ranks of the eight
       ``ht_sclrank``, 1,536
     - a rate-1 or SPC node is loaded, and the cycle after
   * - ``u_lane_gate``
     - code bits, ranked positions and magnitudes and parity flags of every
       lane, 840
     - the node starts its forks, and every answer
   * - ``u_pen_gate``
     - penalties, 128 in the synthesized netlist
     - the parity update of an SPC node, and every fork issued
   * - ``u_info_gate``
     - information bits, 128
     - the last answer

The channel read request ``o_ch_rd_en`` is raised only in the cycle in which a
step at the root stage is issued, so a step held for an answer does not clock
the read register of ``ht_ratercv``.

Cycle counts
------------

The counts below run from the pass handshake to ``o_result_valid`` for passes
that decode the whole tree. They were printed by the unit testbench, built by
``make build/unit_sclcore/Vtb`` and run with ``+VERBOSE``, with the real
sorter, CRC unit and node decoder. A pass that reaches the last leaf takes the
same time whatever its LLRs, and the list size matters only through the forks
inside rate-1 and SPC nodes.

.. list-table::
   :header-rows: 1

   * - N
     - A
     - Rate matching
     - Cycles at L = 8
     - Cycles at L = 2
   * - 512
     - 96
     - repetition
     - 1,037
     - 665
   * - 512
     - 60
     - puncturing
     - 809
     - 533
   * - 512
     - 12
     - repetition
     - 408
     - 312
   * - 256
     - 80
     - shortening
     - 820
     - 448
   * - 256
     - 40
     - puncturing
     - 561
     - 345
   * - 128
     - 60
     - shortening
     - 587
     - 299
   * - 128
     - 20
     - puncturing
     - 382
     - 232

Pass bound
----------

A pass ends within a bound set by ``N``, ``K`` and the list size. After each
tree step the sequencer issues the next step, or the result follows when the
walk has ended, within the cycles below. They are proved by ``decode.step`` of
``make formal`` and checked on every pass of the simulations (``a_step_bound``).

.. list-table::
   :header-rows: 1

   * - After
     - Cycles to the next step
   * - pass handshake
     - 4
   * - a chunk of a step that is not its last
     - 1
   * - the last chunk of a step above the leaves
     - 2
   * - frozen leaf
     - 1
   * - information leaf
     - 7
   * - rate-0 node
     - 5
   * - repetition node
     - 9
   * - rate-1 or SPC node with ``F`` forks
     - 13 + 6 ``F``, and one more for SPC
   * - the last leaf or node
     - 8 more for a frozen leaf, 6 more for a rate-0 node and 4 more for the
       others, to the last cycle before the result
   * - CRC abort or line crossing
     - 4 to the last cycle before the result

A rate-1 node forks ``min(L - 1, 2^s)`` times and an SPC node
``min(L, 2^s) - 1`` times. Summed over the tree, a node decoded whole costs
no more than the steps it replaces when every frozen leaf is counted as 3
cycles and every information leaf as 13 at list size 8 or 10 at list size 2.
A rate-1 node of two leaves at list size 8 sets the figure, with 13 + 12
cycles. The result of a pass is therefore valid at most

``T(N, K, L) = 17 + W(n) + 3 (N - K) + b_L K``

cycles after the pass handshake, with ``b_8`` = 13, ``b_2`` = 10 and
``W(n)`` the sum over the stages ``k`` from 2 to ``n`` of
``2^(n-k+1) (c_k + 1)``, where ``c_k`` is the number of cycles of one step at
stage ``k``. ``W`` is 252, 510 and 1,030 for ``N`` = 128, 256 and 512. The 17
cycles are the 4 before the first step, the 8 of a last frozen leaf and the 5
that a stop in the last step can leave before the result. At ``N`` = 512 and
``K`` = 120 the bound is 3,783 cycles at list size 8 and 3,423 at list size 2,
against the 1,037 and 665 that the fullest pass of the table above takes.
``make formal`` proves the bound at ``N`` = 32 and 64 for every frozen set
(``decode.pass`` and ``decode64.pass``), and ``a_pass_bound`` checks it on
every simulated pass.
