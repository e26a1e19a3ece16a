Path metric sorter and CRC selector
===================================

Two units keep the list of the decoder. ``ht_pmsort`` holds the path metric of
every lane and chooses the survivors at each information leaf. ``ht_crcsel``
follows the survivors with their CRC syndrome and RNTI mask, marks the paths
that fail, and picks the reported path at the end of a pass. The selection
never looks at the CRC. A path that fails a CRC bit keeps its lane and keeps
competing, so the list evolves by metric alone and a noise input cannot steer it
through the CRC bits.

Path metrics
------------

Each of the eight lanes holds a 16-bit unsigned metric in a register. Metrics
saturate at 65535, are never normalized and are cleared to zero by
``i_start``. A plain update (``i_upd_fork`` low) adds ``i_upd_pen0`` to every
live lane in one cycle, and the new metrics are seen on ``o_pm`` in the next
cycle. Plain updates can be issued back to back, and each one is passed on as
``o_sel_valid`` with ``o_sel_fork`` low in the cycle after it. A lane is live
when ``i_live`` is set for it and it belongs to the list size of the pass
(lanes 0 and 1 at L = 2). Dead lanes keep their metric.

Fork selection
--------------

At a fork every live lane ``p`` offers the children ``2p`` and ``2p+1`` with the
metrics ``pm[p] + pen0[p]`` and ``pm[p] + pen1[p]``, saturated. Children of dead
lanes are dead. Child ``i`` precedes child ``j`` when its (metric, index) is
smaller, and every live child precedes every dead one. The child of rank ``r``
is placed on lane ``r`` for ``r`` below ``min(L, 2 * live)``. The list therefore
grows 1, 2, 4, 8 over the first forks, because only live lanes offer children.

The order of the parents is never assumed. Frozen leaves and rate-0 nodes change
the metrics between forks without a sort, so the lanes are not sorted when a
fork arrives (lanes with metrics 10 and 12 become 30 and 12 after a frozen leaf
with penalty 20 on lane 0). All 120 pairs of the 16 children are compared.

.. list-table:: Fork pipeline
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - t
     - metric update
     - 16 saturating sums and the live flag of each child are registered
   * - t + 1
     - compare
     - 120 parallel 16-bit compares, one flag per pair ``i < j`` is registered
   * - t + 2
     - count and place
     - rank of every child from a 15-input adder tree, one-hot placement on the
       lanes, new metrics and selection registered
   * - t + 3
     - output
     - ``o_sel_valid``, ``o_sel_fork``, ``o_sel_parent``, ``o_sel_bit``,
       ``o_sel_live``, ``o_sel_role`` and ``o_pm`` show the selection

The rank of a child is the number of children that precede it. The pair flags
describe a strict total order, so the 16 ranks are distinct and no child can be
placed twice. ``o_sel_live`` always has the form ``2^S - 1``. At L = 2 the same
network runs on the four children of lanes 0 and 1, and only ranks 0 and 1 are
placed. No update may arrive in cycles t + 1 and t + 2. An update in cycle t + 3
already sees the new metrics, although the core waits for the answer of
``ht_crcsel`` in the next cycle.

Only one 16-bit compare lies in any stage. A unit synthesis with Yosys and
OpenSTA on the ASAP7 slow-corner libraries, without placement or wires, gives
about 1.12 ns for the count and place stage against the 1.74 ns clock period.

CRC check
---------

``ht_crcsel`` keeps a 24-bit syndrome and a 4-bit RNTI mask per lane. At
``i_start`` lane 0 becomes the only live lane, with the syndrome ``i_crc_init``
and a mask with the low ``i_rnti_count`` bits set. It takes each fork selection
in one cycle. New lane ``r`` copies the syndrome and mask of lane
``i_sel_parent[r]`` and then applies its bit ``i_sel_bit[r]`` according to the
role ``j`` of the leaf.

.. list-table:: Bit roles
   :header-rows: 1

   * - Role
     - Action
   * - ``j < A`` (payload bit)
     - when the bit is 1, the syndrome takes ``CRC_ROWS[A - 1 - j]``
   * - ``A <= j < A + 8``
     - the path fails when the bit differs from syndrome bit ``23 - (j - A)``
   * - ``j >= A + 8``
     - RNTI ``t`` stays in the mask only when the bit equals syndrome bit
       ``23 - (j - A)`` XOR bit ``15 - (j - A - 8)`` of RNTI ``t``

Both checks use bit ``A + 23 - j`` of the syndrome and, for the RNTI, the same
bit index of the RNTI, so one subtraction decodes the role for all lanes.

A failed path has its mask cleared and stays in the list. Its children copy the
empty mask, so a failed path never matches again within the pass. A lane is
live after the fork when it was selected (``i_sel_live``), whether its path has
failed or not, and it matches when it is live and its mask is not empty. The
pass aborts when no live lane matches. The matching flags are registered next to
the live flags, and the final selection reads them instead of the masks.

.. list-table:: Answer to a fork, one cycle after ``i_sel_valid``
   :header-rows: 1

   * - Output
     - Meaning
   * - ``o_upd_valid``
     - pulse, only for forks
   * - ``o_upd_parent``, ``o_upd_bit``
     - copies of the selection
   * - ``o_live``
     - registered mask of the lanes that hold a path, equal to
       ``i_sel_live`` of the fork and used by ``i_live`` of the sorter and of
       the core
   * - ``o_abort``
     - no live lane matches, every path has failed
   * - ``o_depth``
     - information bits decided in the pass, this one included

Final selection
---------------

An ``i_end`` pulse starts a two-cycle selection. The first cycle registers the
28 pairwise compares of ``i_pm``, and the second picks the matching lane that
precedes every other matching lane by (metric, lane). Failed paths are skipped
even when their metric is smaller. ``o_final_valid`` is pulsed two cycles after
``i_end``.

.. list-table:: Final result
   :header-rows: 1

   * - Output
     - Value
   * - ``o_final_found``
     - any lane matches
   * - ``o_final_lane``
     - matching lane with the smallest (metric, lane), lane 0 when none
       matches
   * - ``o_final_rnti_idx``
     - lowest RNTI index left in the mask of that lane, 0 when none matches
   * - ``o_final_metric``
     - metric of that lane

``i_pm`` must not change between ``i_end`` and the final pulse. A pass that
reaches ``i_end`` without an abort always has a matching lane, because masks
change only at forks.

Node bits
---------

The node-bit port (``i_bits_*``) is reserved for node decoders and is not used
by this version. Its inputs are ignored.

Verification
------------

The unit testbench ``tb_pmsort`` drives both units. It compares every fork
selection with ``ref_select`` of the reference model, at L = 8 and L = 2, with
random, tied, equal and saturating penalties, equal metrics on all live lanes,
random live masks and updates back to back. It runs the frozen-leaf case above
in both list sizes and both LLR signs, and expects the survivors 12 and 17. In
whole passes the live lanes, abort, depth and final selection are checked
against a model that divides the decided payload by the CRC24C generator and
keeps failed paths in the list with an empty mask. The transmitted path is
favoured on most leaves, and some passes end with a frozen leaf that penalizes
only the transmitted path, so the final selection must skip failed paths with
smaller metrics. The test fails when no pass is found, none aborts, no failed
path is carried or no failed path is skipped. One reset in the middle of a fork
is applied, and its outputs are checked idle.

Assertions in both units check that no two lanes hold the same child, that a
child metric is never below that of its parent, and the survivor count. In
``ht_crcsel`` they also check that ``o_live`` equals the selected lanes after a
fork, that a child never holds an RNTI its parent had lost (so an empty mask
stays empty), that the RNTIs of the whole list only shrink within a pass, that
the matching flags agree with the masks, and that the final lane is the
matching lane with the smallest (metric, lane) and the lowest RNTI of its mask.
