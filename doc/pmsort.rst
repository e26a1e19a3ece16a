Path metric sorter, CRC selector and node decoder
=================================================

Two units keep the list of the decoder. ``ht_pmsort`` holds the path metric of
every lane and chooses the survivors at each information leaf and at each fork
of a node. ``ht_crcsel`` follows the survivors with their CRC syndrome and RNTI
mask, marks the paths that fail, and picks the reported path at the end of a
pass. ``ht_sclnode`` decodes rate-1 and SPC nodes whole and drives both units
through the same update port as a leaf. The selection never looks at the CRC. A
path that fails a CRC bit keeps its lane and keeps competing, so the list
evolves by metric alone and a noise input cannot steer it through the CRC bits.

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
with penalty 20 on lane 0). Every pair of children of different parents is
therefore compared, which is 112 of the 120 pairs.

The two children of one lane share its metric, so their order is known without
a compare. With each fork the core sends ``i_upd_hard[p]``, which must be set
exactly when ``pen1[p] < pen0[p]`` on every live lane. It is the hard decision
of the leaf or node, as listed below. Child ``2p`` then precedes child ``2p+1``
when ``i_upd_hard[p]`` is low, or when the metric of child ``2p+1`` is 65535,
because both sums have then saturated and the tie goes to the lower index. The
result is the same as that of a compare of the two child metrics in every case.

.. list-table:: Hard decision sent with a fork
   :header-rows: 1

   * - Fork
     - ``i_upd_hard[p]``
   * - information leaf
     - the leaf LLR is negative and its magnitude is not zero
   * - repetition node
     - the sum of the positive LLR magnitudes is smaller than that of the
       negative ones, from a compare of the two sums in the core
   * - fork of a rate-1 or SPC node
     - low, because the keeping child has penalty zero
   * - lane outside the list or dead
     - low, because both penalties are zero

No other pair is pruned. The children of two different lanes are ordered by
their parent metrics, which are not known to be in order at a fork.

.. list-table:: Fork pipeline
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - t
     - metric update
     - 16 saturating sums, the live flag of each child and ``i_upd_hard`` are
       registered
   * - t + 1
     - compare
     - 112 parallel 16-bit compares and 8 sibling flags from the hard
       decisions, one flag per pair ``i < j`` is registered
   * - t + 2
     - count and place
     - rank of every child from a 15-input adder tree, one-hot placement on the
       lanes, new metrics and selection registered
   * - t + 3
     - output
     - ``o_sel_valid``, ``o_sel_fork``, ``o_sel_parent``, ``o_sel_bit``,
       ``o_sel_live``, ``o_sel_role``, ``o_sel_info`` and ``o_pm`` show the
       selection

The rank of a child is the number of children that precede it. The pair flags
describe a strict total order, so the 16 ranks are distinct and no child can be
placed twice. ``o_sel_live`` always has the form ``2^S - 1``. At L = 2 the same
network runs on the four children of lanes 0 and 1, and only ranks 0 and 1 are
placed. No update may arrive in cycles t + 1 and t + 2. An update in cycle t + 3
already sees the new metrics, although the core waits for the answer of
``ht_crcsel`` in the next cycle.

Only one 16-bit compare lies in any stage. The slack of the unit synthesis
(``make synth TOP=ht_pmsort``) is given in the README, section Layout.

CRC check
---------

``ht_crcsel`` keeps a 24-bit syndrome and a 4-bit RNTI mask per lane. At
``i_start`` lane 0 becomes the only live lane, with the syndrome ``i_crc_init``
and a mask with the low ``i_rnti_count`` bits set. It takes each fork selection
in one cycle. New lane ``r`` copies the syndrome and mask of lane
``i_sel_parent[r]`` and then applies its bit ``i_sel_bit[r]`` according to the
role ``j`` of the leaf. A fork inside a node (``i_sel_info`` low) copies the
syndrome and mask alone, ignores the role, leaves the depth unchanged and never
aborts. The node's bits arrive later as one batch.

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

.. list-table:: Answer to a fork, one cycle after ``i_sel_valid``, or to a batch
   :header-rows: 1

   * - Output
     - Meaning
   * - ``o_upd_valid``
     - pulse for every fork, and three cycles after ``i_bits_valid`` for a batch
   * - ``o_upd_parent``, ``o_upd_bit``
     - copies of the selection
   * - ``o_live``
     - registered mask of the lanes that hold a path, equal to
       ``i_sel_live`` of the fork and used by ``i_live`` of the sorter and of
       the core
   * - ``o_abort``
     - no live lane matches after a leaf fork or a batch, every path has failed
   * - ``o_depth``
     - information bits decided in the pass, this one or this batch included

Node bits
---------

At the end of a rate-1 or SPC node the core sends the node's information bits
in one cycle (``i_bits_valid``). ``i_bits_count`` gives the number of bits (1 to
16), ``i_bits_roles[j]`` the role of bit ``j`` and ``i_bits[l][j]`` its value on
lane ``l``. Every lane treats the bits as if they had been decided at their
leaves in the order ``j = 0, 1, ..``, with the rules of the bit roles above. The
lanes keep their paths, so the answer carries ``o_upd_parent[r] = r``,
``o_upd_bit`` cleared and ``o_live`` unchanged. ``o_abort`` is set when no live
lane matches after the whole batch, and ``o_depth`` grows by ``i_bits_count``.

.. list-table:: Batch pipeline
   :header-rows: 1

   * - Cycle
     - Work
   * - t
     - ``i_bits_valid``, the syndrome bit index ``A + 23 - j`` and the row index
       ``A - 1 - j`` of every role are registered
   * - t + 1
     - generator rows of the payload bits read from ``CRC_ROWS``, a one-hot
       syndrome bit and the RNTI bits of every CRC bit are registered
   * - t + 2
     - every lane adds the rows of its payload bits that are 1 (a 16-input XOR
       tree), checks every CRC bit against the new syndrome and registers the
       syndrome, the mask and the answer
   * - t + 3
     - ``o_upd_valid`` and the answer outputs

Checking every CRC bit against the syndrome after the whole batch gives the
result of deciding the bits one after another, because the distributed
interleaver of TS 38.212 clause 5.3.1.1 places every CRC bit after the payload
bits it checks. A payload bit later in the batch therefore never changes the
syndrome bit of an earlier CRC bit. An assertion checks this property on every
batch. No fork, no second batch and no ``i_end`` may arrive before the answer.
The registers of cycles t and t + 1 sit behind one clock gate each and are
clocked only in the cycle that loads them. They hold 389 and 981 bits. In the
first, the low three bits of each row index equal those of its position and
the top count bit equals the last on flag, so synthesis keeps 340 flops there.

Final selection
---------------

An ``i_end`` pulse starts a three-cycle selection. The first cycle registers the
28 pairwise compares of ``i_pm``. The second picks the candidate, which is the
matching lane that precedes every other matching lane by (metric, lane), and
the live lane with the smallest (metric, lane), failed paths included. It
registers the candidate's metric and the limit, the smallest metric plus
``DETECT_MARGIN`` (31). The third compares the two, so every stage holds a
single compare. Failed paths are never candidates, even when their metric is
smaller. ``o_final_valid`` is pulsed three cycles after ``i_end``.

.. list-table:: Final result
   :header-rows: 1

   * - Output
     - Value
   * - ``o_final_found``
     - a candidate exists and its metric is at most the limit
   * - ``o_final_lane``
     - the candidate, lane 0 when no lane matches
   * - ``o_final_rnti_idx``
     - lowest RNTI index left in the mask of the candidate when found, else 0
   * - ``o_final_metric``
     - metric of the candidate, also when it is rejected

``i_pm`` must not change in the cycle of ``i_end`` and the next one. A pass that
reaches ``i_end`` without an abort always has a matching lane, because masks
change only at forks and batches, and each of them tests the abort.

Node decoder
------------

``ht_sclnode`` decodes a rate-1 or SPC node of size 2 to 16 on all eight lanes
at once, by the rules of the node decoders in the decoder document. The core
loads the node's LLRs of every lane with ``i_load``. Each lane ranks its
positions by (magnitude, index), keeps the eight least reliable and starts from
the hard decisions. The unit then issues the node's metric update and forks on
the update port of ``ht_pmsort`` with ``i_upd_info`` low, and waits for the
answer of ``ht_crcsel`` after each fork. At every answer lane ``r`` copies the
node state of lane ``i_fork_parent[r]`` (decisions, ranking and magnitudes) and
inverts the fork's positions when ``i_fork_bit[r]`` is set. After the last
answer it pulses ``o_done`` with the decisions and the information bits of
every lane, which the core then sends to ``ht_crcsel`` as one batch.

.. list-table:: Ports of ht_sclnode
   :header-rows: 1

   * - Port
     - Meaning
   * - ``i_load``
     - one-cycle pulse, the node starts with ``i_class``, ``i_size_log`` (1 to
       4), ``i_list8``, ``i_lane_on`` and ``i_llr``
   * - ``i_llr[l][i]``
     - LLR ``alpha_i`` of lane ``l`` in sign and magnitude, sign in bit 7.
       Entries from ``2^i_size_log`` on and lanes outside ``i_lane_on`` are
       ignored
   * - ``o_upd_valid``, ``o_upd_fork``
     - one-cycle update toward ``ht_pmsort``, a plain metric update when
       ``o_upd_fork`` is low
   * - ``o_upd_pen0``, ``o_upd_pen1``
     - penalties of the keeping and the inverting child, ``o_upd_pen0`` alone
       for a plain update
   * - ``i_fork_valid``, ``i_fork_parent``, ``i_fork_bit``, ``i_fork_live``
     - answer to the outstanding fork, from the answer outputs of
       ``ht_crcsel``
   * - ``o_done``
     - one-cycle pulse after the last answer
   * - ``o_beta[l]``
     - decisions of lane ``l``, bit ``i`` for position ``i``, zero above the
       node
   * - ``o_info[l]``
     - information bits of lane ``l`` (``u = beta G`` at the information
       leaves in increasing leaf order), packed from bit 0
   * - ``o_info_count``
     - ``2^s`` for rate-1 and ``2^s - 1`` for SPC
   * - ``o_least_mag``
     - least reliable magnitude of lane 0, registered in cycle t + 2 of the
       node timing below

A rate-1 node forks ``min(Lmax - 1, 2^s)`` times, on ``q_0`` first. An SPC
node always issues one plain update first, with ``o_upd_pen0`` equal to
``|alpha_q0|`` on the lanes whose hard decisions have odd parity and zero on
the others, and then forks ``min(Lmax, 2^s) - 1`` times from ``q_1``. ``Lmax``
is 8 with ``i_list8`` and 2 without. The keeping child always has penalty zero.

.. list-table:: Node timing
   :header-rows: 1

   * - Cycle
     - Work
   * - t
     - ``i_load``, magnitudes and hard decisions registered, with the largest
       magnitude in the ignored entries so that they rank last
   * - t + 1
     - 120 compares of 7-bit magnitudes per lane, and the rank of every
       position from a 15-input adder tree registered
   * - t + 2
     - the eight least reliable positions and their magnitudes selected by
       rank, SPC parity, first update registered
   * - t + 3
     - first update on ``o_upd_valid``. An SPC node shows its first fork in
       the next cycle
   * - a
     - answer to a fork, the lane state is copied and the next fork or the
       decisions and information bits are registered
   * - a + 1
     - next fork on ``o_upd_valid``, or ``o_done``

Only one fork is in flight. With three cycles in the sorter and one in
``ht_crcsel``, a fork costs five cycles. ``o_beta`` and ``o_info`` hold from
``o_done`` until the next node reaches cycle t + 3. Outputs of lanes that hold
no path are meaningless but never unknown, because ignored inputs are replaced
at the load. The datapath flops sit behind four clock gates, each clocked only
in the cycles that load its registers: the hard decisions and the magnitudes
and ranks of every lane in cycles t and t + 1, the lane state at t + 2 and
at every answer, the penalties when a fork or the SPC parity update is issued,
and the information bits at the last answer. The magnitudes, compares and
ranks of each lane (cycles t to t + 2) are held in an ``ht_sclrank`` of their
own, which runs on the first of these clocks.

The lane state, penalty and information registers have no write enable. Their
gates select exactly the cycles above and never run while ``i_load`` is high,
so ``i_load`` and ``i_fork_valid`` drive only the control flops and the four
gate enables, and stay off the wide datapath. The next lane state is the
ranked node in cycle t + 2 and the child of the answered fork otherwise, and
the information bits are taken from the answered child. The first fork of an
SPC node is issued in the cycle after its parity update, with no answer. For
its penalty every lane reads itself as its own child with nothing inverted, so
every fork penalty is formed from the same next lane state.


Verification
------------

The unit testbench ``tb_pmsort`` drives the sorter and the CRC unit. It
compares every fork selection with ``ref_select`` of the reference model, at
L = 8 and L = 2, with random, tied, equal and saturating penalties, equal
metrics on all live lanes, random live masks and updates back to back. It sets
``i_upd_hard`` from the penalties, and it fails when no live lane has a child 1
that pays less, none has equal penalties, or none has both children saturated
with a child 1 that pays less. It runs
the frozen-leaf case above in both list sizes and both LLR signs, and expects
the survivors 12 and 17. In whole passes the live lanes, abort, depth and final
selection are checked against a model that divides the decided payload by the
CRC24C generator and keeps failed paths in the list with an empty mask. The
transmitted path is favoured on most leaves. One reset in the middle of a fork
is applied, and its outputs are checked idle.

Every third pass decides its bits in the order of the real interleaver for its
``K`` and turns about a third of its steps into nodes. A node is one to three
forks with ``i_upd_info`` low and a random role, then a batch of 1 to 16 bits
whose values the model checks one after another at their leaves. A quarter of
the batches that contain a parity bit invert it on every path, so that the pass
aborts inside the batch. Before ``i_end`` a last plain update sets the final
metrics on most passes. It puts the smallest metric on a failed path and the
others ``DETECT_MARGIN`` or one more above it, or makes all metrics equal, or
adds a noisy leaf against the transmitted path. The test fails when any of these
never occurs: a found pass, an aborted pass, a failed path carried, a found pass
that skips a failed path of smaller metric, a node fork, a batch, an abort
inside a batch, a candidate rejected by the margin, a candidate found exactly at
the margin, one rejected one above it, and a pass found with equal metrics.

The unit testbench ``tb_sclnode`` drives ``ht_sclnode`` alone at both list
sizes, both classes and every size from 2 to 16. Its LLRs are random, or have
many zeros of either sign, all-equal magnitudes, magnitudes from 0 to 3,
saturated magnitudes, or identical LLRs and metrics on every lane. A list model
in the testbench answers every fork after one to six cycles with the best
children by (metric, ``2p + u``), and with random parents and bits on the lanes
that hold no path. A model of the node written from the decoder document gives
the penalties of every update on the live lanes, and the decisions, the
information bits and their count at the end. Inputs the unit must not read are
scrambled outside their cycle. The test also checks that the first update comes
at most three cycles after the load and the next fork one cycle after an
answer, that nothing is issued while a fork is in flight, and it applies a
reset in the middle of a node.

Assertions in both units check that no two lanes hold the same child, that a
child metric is never below that of its parent, and the survivor count. In
``ht_pmsort`` they also check that ``i_upd_hard`` agrees with the penalties on
every live lane of a fork, so every top-level test checks the hard decisions
of the core. In
``ht_crcsel`` they also check that ``o_live`` equals the selected lanes after a
fork, that a child never holds an RNTI its parent had lost (so an empty mask
stays empty), that the RNTIs of the whole list only shrink within a pass, that
the matching flags agree with the masks, that no payload bit of a batch follows
a CRC bit it feeds, that found agrees with the margin, and that the final lane
is the matching lane with the smallest (metric, lane) and the lowest RNTI of
its mask. In ``ht_sclnode`` they check that the ranking is ordered and has no
repeats, that an SPC node ends with even parity on every live lane, that
decisions stay inside the node and that no fork is issued while another is
outstanding.
