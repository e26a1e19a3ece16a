Houting-SCL decoder
===================

This document gives the coding and decoding rules that decide every field of a
record, exactly enough for a bit-exact model. Coding follows the downlink
control format of 3GPP TS 38.212, clauses 7.3.2 (CRC attachment), 5.3.1 (polar
coding) and 5.4.1 (rate matching). Tables are those of py3gpp 0.6.0.

Code construction
-----------------

A candidate of aggregation level ``L`` with payload ``a_0 .. a_{A-1}`` has

* ``K = A + 24`` and ``E = 108 L``,
* the mother code size ``N = 2^n`` of clause 5.3.1 with ``nmin = 5`` and
  ``nmax = 9``: ``n1 = ceil(log2 E) - 1`` when ``8 E <= 9 * 2^(ceil(log2 E) - 1)``
  and ``16 K < 9 E``, else ``ceil(log2 E)``; ``n2 = ceil(log2 8K)``;
  ``n = max(min(n1, n2, 9), 5)``,
* rate matching by repetition when ``E >= N``, by puncturing when ``E < N`` and
  ``16 K <= 7 E``, and by shortening otherwise (clause 5.4.1.2).

The CRC is CRC24C over 24 ones followed by the payload. With the remainder
``p_0 .. p_23`` (``p_0`` the coefficient of ``x^23``), the block is
``c = a_0 .. a_{A-1}, p_0 .. p_7, p_8 ^ r_15, .., p_23 ^ r_0`` where ``r`` is the
16-bit RNTI. ``c`` is interleaved by the downlink input interleaver of
clause 5.3.1.1 (``c'_k = c_{Pi(k)}``, pattern for ``K_IL,max = 164``).

Frozen positions are taken from the reliability sequence restricted to ``N``.
Before selection, the pre-frozen set of clause 5.3.1.2 is removed: for
puncturing the positions ``J(0) .. J(N-E-1)`` and the positions below
``ceil(3N/4 - E/2)`` when ``E >= 3N/4``, else below ``ceil(9N/16 - E/4)``; for
shortening the positions ``J(E) .. J(N-1)``. ``J`` is the sub-block interleaver
of clause 5.4.1.1. The ``K`` most reliable remaining positions carry ``c'`` in
increasing position order, and every other position is frozen to zero. The
codeword is ``d = u G_N``, sub-block interleaved to ``y_n = d_{J(n)}``, and
``e_k`` is ``y_{k mod N}`` (repetition), ``y_{k + N - E}`` (puncturing) or
``y_k`` (shortening).

Rate recovery
-------------

Channel LLRs are 6-bit values in -31 to 31. Recovered LLRs are 8-bit values
kept in -127 to 127. Every position of ``y`` starts at zero, is set to
``+127`` when it is shortened, and receives each ``e_k`` that maps to it by a
saturating add in increasing ``k``. A punctured position stays zero. The channel
bank holds ``d_i = y_{J^-1(i)}`` for ``i`` below ``N``.

Successive-cancellation list decoding
-------------------------------------

All arithmetic is on integers. ``sat(x)`` clamps to -127 to 127.

* ``f(a, b)`` has magnitude ``min(|a|, |b|)`` and is negative when exactly one of
  ``a`` and ``b`` is negative.
* ``g(a, b, s) = sat(b + a)`` when the partial sum ``s`` is 0 and ``sat(b - a)``
  when it is 1.

A node of size ``2m`` with LLRs ``alpha`` gives its left child
``f(alpha_i, alpha_{i+m})`` and, after the left child has decided ``beta_l``,
its right child ``g(alpha_i, alpha_{i+m}, beta_l,i)``. Its decision is
``beta_l,i ^ beta_r,i`` followed by ``beta_r,i``. The root holds ``d``. Leaves
are visited in increasing index.

The list holds up to ``Lmax`` paths (2 or 8) on numbered lanes. A pass starts
with one path on lane 0, with metric 0. Metrics are 16-bit unsigned and
saturate at 65535. The penalty of deciding bit ``u`` on LLR ``lambda`` is
``|lambda|`` when ``u = 1`` and ``lambda > 0`` or ``u = 0`` and ``lambda < 0``,
and zero otherwise.

At a frozen leaf every path in the list decides 0 and adds its penalty.

At the ``k``-th information leaf (``k`` from 0) every lane ``p`` that holds a
path offers two children, ``u = 0`` and ``u = 1``, with index ``2p + u`` and
metric the lane's metric plus the penalty. With ``n`` paths in the list, the
``min(Lmax, 2n)`` children with the smallest (metric, index) survive, and the child of rank ``r`` takes lane ``r``
with a copy of its parent's state. The selection ignores the CRC.

The survivors then check the CRC. Each path carries a 24-bit syndrome, which
starts at the remainder of the 24 ones for ``A`` (``CRC_INITS[A]``), and a 4-bit
mask of the RNTIs it still matches, which starts with the RNTIs of the job.
With ``j = Pi(k)``:

* ``j < A``: the decided bit is ``a_j``, and when it is 1 the syndrome takes
  ``x^(24 + A - 1 - j) mod g(x)`` (``CRC_ROWS[A - 1 - j]``).
* ``A <= j < A + 8``: the path fails when the bit differs from ``p_{j-A}``, the
  bit of the syndrome at ``x^(23 - (j - A))``.
* ``j >= A + 8``: each RNTI ``r`` stays in the mask only when the bit equals
  ``p_{j-A} ^ r_{15 - (j - A - 8)}``.

A path that fails a bit is marked failed by clearing its mask. It stays in the
list, keeps competing in later forks, and its children inherit the empty mask.
Failed paths are never refilled by children of the others, so the list evolves
by metric alone and the CRC keeps its power to detect errors and noise. When
every path in the list has failed, the pass aborts. Its depth is ``k + 1`` and
it reports the metric of lane 0 as chosen at that leaf.

When the last leaf has been decided, the candidate path is the path with a
non-empty mask and the smallest (metric, lane). It is reported found, for the
lowest RNTI index left in its mask and with the payload bits ``a_j`` it decided,
only when its metric exceeds the smallest metric of the list (failed paths
included) by at most ``DETECT_MARGIN`` of the package. Otherwise the pass ends
not found and reports the candidate path's metric. The margin rejects a path
that matches an RNTI of the job only because a saturated LLR made a one-bit
change of the RNTI cheap. In floating point such a path pays the sum of many
channel LLRs and never reaches the list.

Node decoders
-------------

The tree is walked depth first, and a node is decoded whole instead of being
descended into when its class and size allow it. A node of size ``2^s`` (``s``
from 1) is

* rate-0 when all its leaves are frozen, at any size,
* rate-1 when none of its leaves is frozen, up to ``2^RATE1_MAX_LOG`` (16),
* repetition when only its last leaf is an information leaf, up to
  ``2^REP_MAX_LOG`` (64),
* single parity check (SPC) when only its first leaf is frozen, up to
  ``2^SPC_MAX_LOG`` (16).

A size-2 node with a frozen and an information leaf is a repetition node. The
first node met on the way down that qualifies is decoded whole, so a node is
never split further. Nodes that do not qualify, and single leaves, follow the
rules above.

A node's LLRs ``alpha_0 .. alpha_{2^s - 1}`` are those its parent would pass
down, computed by f or g as for a leaf. The hard decision ``h_i`` is 1 when
``alpha_i < 0`` and 0 otherwise, so a zero LLR decides 0. Positions are ranked
by (``|alpha_i|``, ``i``) in increasing order, ``q_0`` being the least
reliable. The node's decision ``beta`` (its ``2^s`` code bits) replaces the
decisions of its leaves in the partial sums, and its information bits are
``u = beta G`` taken at its information leaves in increasing leaf order.

* Rate-0: every path decides ``beta = 0`` and adds the penalty
  ``sum |alpha_i|`` over the negative ``alpha_i``, in one metric update.
* Repetition: the node is decided like an information leaf whose two children
  are ``beta = 0`` with penalty ``sum |alpha_i|`` over the negative
  ``alpha_i``, and ``beta = 1..1`` with penalty ``sum |alpha_i|`` over the
  positive ``alpha_i``. The CRC check of its single information bit follows as
  at a leaf.
* Rate-1: every path starts from ``beta = h``. Then ``F = min(Lmax - 1, 2^s)``
  forks follow, fork ``t`` on position ``q_t``. At a fork every path offers the
  child that keeps its current ``beta_{q_t}`` (``u = 0``, penalty 0) and the
  child that inverts it (``u = 1``, penalty ``|alpha_{q_t}|``), and the
  survivors are selected exactly as at an information leaf, without a CRC
  check.
* SPC: every path starts from ``beta = h``. When the parity of ``h`` is odd,
  every path inverts ``beta_{q_0}`` and adds ``|alpha_{q_0}|`` in one metric
  update. Then ``F = min(Lmax, 2^s) - 1`` forks follow, fork ``t`` (from 1) on
  position ``q_t``. The inverting child inverts both ``beta_{q_t}`` and
  ``beta_{q_0}`` and pays ``|alpha_{q_t}| - |alpha_{q_0}|`` when the path's
  ``beta_{q_0}`` differs from ``h_{q_0}``, else ``|alpha_{q_t}| + |alpha_{q_0}|``.
  Both are at least zero because ``q_0`` is the least reliable position.

At the end of a rate-1 or SPC node, every path sends the node's information
bits to its CRC check in increasing leaf order, as if they had been decided at
their leaves one after another, and the CRC abort is tested once, after the
last of them. The distributed CRC interleaver places every CRC bit after the
payload bits it checks, so the order inside a node changes no outcome.
A CRC abort after a node reports the metric of lane 0 after the node's last
fork, and its depth includes every information bit of the node.

The depth of a pass counts information bits decided, with every information
bit of a node counted when the node ends.

Metric line
-----------

A pass ends early when its best path metric rises above a line that grows with
the LLR magnitudes of the frozen leaves decoded so far. On a frozen leaf a
noise path pays about half of what the leaf's LLR magnitude offers, and a path
that follows a DCI pays far less, so the line is a fraction of the magnitude
that a noise path would pay, which holds at any LLR scale. Its offset scales
with the channel magnitude of the candidate.

The channel magnitude of a candidate at level ``L`` is

``mu = floor((|e_0| + .. + |e_{E-1}|) / 2^(6 + log2 L))``,

taken over its ``E`` channel LLRs as read (-32 read as -31), an integer from 0
to 52. It is formed before the first pass of the candidate and serves every
pass of it.

Every pass takes the line word of its list size and the level of its candidate
(see the job words in *Houting-SCL interface*), which gives the offset ``O``
(16 bits) and the slope ``S`` (8 bits). At the start of the pass the line is
``R = O mu``.

Each leaf or node decoded whole adds ``S F`` to ``R``, where ``F`` comes from
the LLRs ``alpha`` with which lane 0 entered it (lane 0 holds the path of rank
0 after the last fork before it):

* frozen leaf: ``F = |alpha|``,
* rate-0 node: ``F`` is the sum of ``|alpha_i|`` over the node,
* repetition node: ``F`` is the sum of ``|alpha_i|`` over the node,
* SPC node: ``F = |alpha_{q_0}|``, ``q_0`` being its least reliable position,
* information leaf and rate-1 node: ``F = 0``.

``F`` is below 2^16 and ``S F`` below 2^24. ``R`` is exact and stays below
2^25, with no saturation.

When the leaf or node has been decoded and its metric updates and CRC checks
are done, ``R`` takes ``S F`` and the smallest metric ``M`` of the paths in
the list, failed or not, is compared with it. The pass ends when
``256 M > R``. It is then not found with a line abort, reports ``M`` and has
the depth of the information bits decided so far. Forks inside a node are not
checked. A CRC abort at the same leaf or node takes precedence. The check
applies to the last leaf or node as well, so a pass that reaches the end with
its best metric above the line is not found.

A line word whose ``O`` is 0xFFFF never ends a pass, whatever ``mu`` and
``S``. A line word that the job leaves unwritten takes the default of
``LINE_DEFAULTS`` in the package for its list size and level. The defaults and
the words that software writes at low SNR are given in *Houting-SCL
interface*.

Adaptive list
-------------

With ``ADAPTIVE_EN = 1`` every valid candidate is first decoded at list size 2
with the line for list size 2.

* A found pass is final.
* A pass that ends with a line abort is final and not found.
* A pass that ends not found at the last leaf, or with a CRC abort, is decoded
  again at list size 8 with the line for list size 8 when it passes the rerun
  test. The record then takes the outcome of the list-8 pass and has its rerun
  flag set.
* Otherwise the list-2 pass is final and not found.

The rerun test moves the list-2 line to the rerun offset ``Or`` of the level,
held in the list-2 line word (``Or`` is 64 times its 8-bit field, 0 to 16,320).
With ``R``, ``M`` and ``mu`` of the list-2 pass at its last check (the leaf or
node at which it ended, its ``S F`` included), the candidate is rerun when

``256 M <= R - O mu + Or mu``.

``Or mu`` is formed with ``O mu`` at the start of the pass. A list-2 line word
whose ``O`` is 0xFFFF always passes the rerun test.

With ``ADAPTIVE_EN = 0`` every valid candidate is decoded once at list size 8
with the line for list size 8. The abort flag of a record is set when its final
pass ended with a CRC or line abort, and its metric is the final pass's.

The statistics of a job count every pass (``passes``), the list-8 passes that
followed a list-2 pass (``reruns``), every pass that ended with a CRC or line
abort (``aborts``) and the sum of the depths of those passes (``depth``).

Retirement
----------

A record is made for every candidate in job order. A found record whose RNTI
index, ``A`` and payload equal those of an earlier found record of the same job
whose CCE range overlaps its own becomes a duplicate naming the earliest such
candidate. A duplicate is never compared against later records.
