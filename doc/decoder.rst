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

When the last leaf has been decided, the reported path is the path with a
non-empty mask and the smallest (metric, lane), found for the lowest RNTI index
left in its mask, with the payload bits ``a_j`` it decided.

Metric line
-----------

Every pass carries a metric line taken from its job: the offset ``o`` and the
slope ``s`` (in 1/256 per leaf) of the line word for the list size of the pass
and the aggregation level of the candidate. After each leaf, once its metric
update and, at an information leaf, its CRC check are done, the smallest metric
``M`` of the paths in the list, failed or not, is compared with the line. With ``i`` leaves decided
(``i`` from 1), the pass ends when ``256 M > 256 o + i s``. It is then not
found with a line abort, reports ``M`` and has the depth of the information
bits decided so far. A CRC abort at the same leaf takes precedence. The check
applies at every leaf, the last included, so a pass that reaches the end with
its best metric above the line is not found. The line word 0xFFFF0000
(``o`` = 65535, ``s`` = 0) never ends a pass.

Every candidate is decoded in one pass at list size 8 with the line for list
size 8. The adaptive list, which decodes at list size 2 first, is not built.

Retirement
----------

A record is made for every candidate in job order. A found record whose RNTI
index, ``A`` and payload equal those of an earlier found record of the same job
whose CCE range overlaps its own becomes a duplicate naming the earliest such
candidate. A duplicate is never compared against later records.
