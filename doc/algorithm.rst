Algorithm specification
=======================

This document defines what Tupiza-IMD computes, exactly enough that a model
written from it alone produces the same syntax and reconstruction bit for bit.
Terms follow the HEVC specification (ITU-T H.265), which is cited by clause.
Where a rule is the standard's, only the clause is named.

The search has two stages. The rough search scores candidate luma modes of
every PU on original samples, keeps the best few and, from the same costs,
may narrow the split decision of each CU. The encoder then codes
those candidates with real transforms and reconstruction, chooses between them
and between the CU, PU and transform splits by rate-distortion cost, and emits
the winner. The preprocessing result, the early RDO skip and the RQT early
termination are not used yet.

Samples
-------

A picture has width ``W`` and height ``H`` in luma samples, 4:2:0 chroma and a
coded bit depth ``BD`` of 8 or 10. Internally every sample is 10 bits wide and
holds a value in ``0 .. 2^BD - 1``.

Source samples are converted as follows, where ``s10`` is a P010 word shifted
right by 6 and ``s8`` an 8-bit planar sample.

============  ===========================  =========================
Format        ``BD`` = 10                  ``BD`` = 8
============  ===========================  =========================
P010          ``s10``                      ``min((s10 + 2) >> 2, 255)``
8-bit planar  ``s8 << 2``                  ``s8``
============  ===========================  =========================

Memory layout
~~~~~~~~~~~~~

P010 has a luma plane of 16-bit little-endian words, sample ``(x, y)`` at
``BASE_Y + y * STRIDE_Y + 2 * x``, and one interleaved chroma plane, Cb of
``(x, y)`` at ``BASE_CB + y * STRIDE_C + 4 * x`` and Cr two bytes after it.
8-bit planar has three planes, ``BASE_Y + y * STRIDE_Y + x``,
``BASE_CB + y * STRIDE_C + x`` and ``BASE_CR + y * STRIDE_C + x``. The sample
value of a P010 word is its top ten bits.

CTUs and padding
~~~~~~~~~~~~~~~~

The picture is covered by ``ceil(W / 64) x ceil(H / 64)`` CTUs, processed in
raster order. The source CTU at ``(cx, cy)`` holds 64x64 luma and two 32x32
chroma arrays. A position outside the picture takes the value of the picture
sample at the clamped position, ``min(x, W - 1)`` and ``min(y, H - 1)`` for
luma and ``min(x, W/2 - 1)`` and ``min(y, H/2 - 1)`` for chroma.

The downsampled CTU is the rounded mean of every 2x2 group of the padded CTU,
``d(x, y) = (s(2x, 2y) + s(2x+1, 2y) + s(2x, 2y+1) + s(2x+1, 2y+1) + 2) >> 2``,
giving 32x32 luma and two 16x16 chroma arrays.

QP and lambda
-------------

Every CTU carries a luma QP ``QpY`` in ``0 .. 51``, which is the picture's QP
in the current build. Chroma QPs follow clause 8.6.1 with
``qPi = Clip3(-QpBdOffsetC, 57, QpY + offset)`` and the 4:2:0 mapping table,
where ``offset`` is the picture's Cb or Cr offset and
``QpBdOffsetC = 6 * (BD - 8)``. The quantizer uses ``Qp' = Qp + 6 * (BD - 8)``
for both components.

Every CTU reads its rate tables from the bank its picture names. The lambdas
of a CTU are the table entries at its ``QpY``, scaled for the bit depth:

* ``lambda_rdo = LAMBDA_RDO[QpY] << (2 * (BD - 8))``
* ``lambda_rmd = LAMBDA_RMD[QpY] << (BD - 8)``

Both table entries are unsigned with 8 fraction bits. Bit costs are unsigned
with 4 fraction bits (1/16 bit). A rate ``R`` is a sum of bit costs, so the
products below carry 12 fraction bits, which are dropped.

* Rough cost: ``Jrmd = SATD + ((lambda_rmd * Rmode) >> 12)``
* RD cost: ``J = D + ((lambda_rdo * R) >> 12)``

Reference samples
-----------------

A block of size ``N`` at ``(xB, yB)`` in its component plane uses the
``4N + 1`` neighbours ``p(-1, y)`` for ``y = -1 .. 2N - 1`` and ``p(x, -1)``
for ``x = 0 .. 2N - 1``.

Availability
~~~~~~~~~~~~

A neighbour is available when it lies inside the component plane and its luma
position is already coded: the CTU holding it precedes the current CTU in
raster order, or it lies in the current CTU and its 4x4 luma block comes
earlier in z-scan order than the 4x4 luma block at the top-left of the current
block. For chroma the luma position is twice the chroma position. This is the
rule of clause 6.4.1 with one slice and one tile per picture.

Values
~~~~~~

The encoder takes available neighbours from its own reconstruction. The rough
search in tpz_rmd takes them from the padded original samples instead, under
the same availability rule, so its results never depend on the encoder.

Substitution follows clause 8.4.4.2.2. When no neighbour is available every
reference is ``1 << (BD - 1)``. Otherwise the scan runs from ``p(-1, 2N-1)`` up
to ``p(-1, -1)`` and on from ``p(0, -1)`` to ``p(2N-1, -1)``, the first
available value replaces ``p(-1, 2N-1)`` if that one is unavailable, and every
other unavailable sample copies its predecessor in the scan.

Smoothing follows clause 8.4.4.2.3 for luma only. It is off for DC and for
4x4 blocks. Otherwise ``minDistVerHor = min(|mode - 26|, |mode - 10|)`` is
compared with 7, 1 and 0 for 8x8, 16x16 and 32x32 blocks and the [1 2 1]
filter applies when it is larger. For a 32x32 block with the picture's
``STRONG_SMOOTH`` setting, the bilinear filter replaces it when
``|p(-1,-1) + p(2N-1,-1) - 2 * p(N-1,-1)| < (1 << (BD - 5))`` and the same
holds for the left column.

Prediction
----------

Planar, DC and angular prediction follow clauses 8.4.4.2.4 to 8.4.4.2.6. For
DC, ``dcVal = (sum of p(x, -1) for x < N + sum of p(-1, y) for y < N + N) >>
(log2(N) + 1)``. For luma blocks smaller than 32x32 the first row and column
are filtered: ``pred(0, 0) = (p(-1, 0) + 2 * dcVal + p(0, -1) + 2) >> 2``,
``pred(x, 0) = (p(x, -1) + 3 * dcVal + 2) >> 2`` for ``x > 0`` and
``pred(0, y) = (p(-1, y) + 3 * dcVal + 2) >> 2`` for ``y > 0``. Chroma DC is
``dcVal`` everywhere.

Rough search
------------

tpz_rmd scores each candidate mode of a luma PU on original samples. For a 4x4
PU the distortion is the 4x4 Hadamard SATD, for larger PUs the sum over its 8x8
blocks of the 8x8 Hadamard SATD, and a 64x64 PU is scored as its four 32x32
quadrants, each predicted from its own references.

* ``SATD4 = (sum |H4 * E * H4'| + 1) >> 1``
* ``SATD8 = (sum |H8 * E * H8'| + 2) >> 2``

``E`` is original minus prediction and ``H4`` and ``H8`` are Hadamard matrices
with entries of plus and minus one. The sum of absolute values does not depend
on the order of their rows.

``Rmode`` is the luma mode cost (see Rate) with the most probable modes derived
from the best rough modes of the left and above PUs of the same size, under the
rules of the MPM section and with original-sample neighbours. A neighbouring
PU that was not rough-searched counts as DC.

Candidates of a PU are kept sorted by ``Jrmd``, lower first, and among equal
costs the lower mode number first. The candidate store entry of a PU holds the
first ``count`` modes, with ``count = min(RDO_COUNT[d], list length)``. The
PU's best and second-best rough modes (``p0`` and ``p1``) are the first two
modes of its sorted list, whatever ``RDO_COUNT[d]`` is, and a list of one mode
has no ``p1``. Which PUs are
searched and which modes their lists hold is given under Search.

Transform and quantization
--------------------------

The residual is original minus prediction.

Forward transform
~~~~~~~~~~~~~~~~~

The forward transform uses the coefficient matrix ``M`` of clause 8.6.4.2
(``transMatrix`` with the rows for the size, or the DST matrix for 4x4 luma).
First every row of the residual is transformed, then every column:

* ``t(y, u) = (sum over k of M(u, k) * r(y, k) + (1 << (s1 - 1))) >> s1`` with
  ``s1 = log2(N) + BD - 9``
* ``c(v, u) = (sum over k of M(v, k) * t(k, u) + (1 << (s2 - 1))) >> s2`` with
  ``s2 = log2(N) + 6``

The shifts are arithmetic and no intermediate value is clipped.

Quantization
~~~~~~~~~~~~

With ``qbits = 14 + Qp' / 6 + (15 - BD - log2(N))``, the scale
``Q = {26214, 23302, 20560, 18396, 16384, 14564}[Qp' % 6]`` and
``offset = 171 << (qbits - 9)``, each level is

``level = sign(c) * ((|c| * Q + offset) >> qbits)``

clipped to ``-32768 .. 32767``. A block with any nonzero level has its coded
block flag set.

Reconstruction
~~~~~~~~~~~~~~

Dequantization follows clause 8.6.2 and 8.6.4.1 with flat scaling (``m = 16``):
``d = Clip3(-32768, 32767, ((level * 16 * S[Qp' % 6] << (Qp' / 6)) + (1 <<
(b - 1))) >> b)`` with ``S = {40, 45, 51, 57, 64, 72}`` and
``b = BD + log2(N) - 5``.

The inverse transform follows clause 8.6.4.2: columns first with a shift of 7
and a clip of every intermediate to ``-32768 .. 32767``, then rows with a shift
of ``20 - BD``. The reconstruction is ``Clip3(0, 2^BD - 1, pred + res)``, and a
block whose levels are all zero reconstructs as its prediction.

Distortion
~~~~~~~~~~

``D`` of a transform block is the sum of squared differences between the
padded original and the reconstruction over the whole block.

Rate
----

The bit costs are table entries, named here by their register index name.

Levels of a transform block, each with ``a = |level|``:

* ``a < 15``: ``COST[LEVEL0 + a]``
* ``a >= 15``: ``COST[LEVEL0 + 15] + COST[LEVEL_ESC] * bitlen(a - 15)``, where
  ``bitlen(0) = 0`` and ``bitlen(v) = floor(log2(v)) + 1``

A luma transform block costs ``COST[CBF_LUMA0]`` when all its levels are zero
and ``COST[CBF_LUMA1]`` plus the cost of all its levels otherwise. A chroma
block costs the same with ``CBF_CHROMA0`` and ``CBF_CHROMA1``.

A CU costs the sum of:

* ``COST[SPLIT_CU0]`` or ``COST[SPLIT_CU1]`` for every split flag coded
  before it (see Syntax)
* ``COST[PART_2NX2N]`` or ``COST[PART_NXN]`` for an 8x8 CU
* for every luma PU, ``COST[PREV_FLAG1] + COST[MPM_IDX0 + i]`` when its mode
  is entry ``i`` of its MPM list, otherwise ``COST[PREV_FLAG0] +
  COST[REM_MODE]``
* ``COST[CHROMA_DM]`` for chroma index 4, otherwise ``COST[CHROMA_OTHER]``
* ``COST[SPLIT_TU0]`` or ``COST[SPLIT_TU1]`` for every coded transform split
  flag
* the cost of each of its transform blocks

The distortion of a CTU is the sum of ``D`` over all its coded transform
blocks, and its rate the sum of the costs of its CUs. Both appear in the
trailer of the CTU's syntax packet.

Most probable modes
-------------------

The three MPMs of a PU follow clause 8.4.2. The left candidate is the luma mode
of the PU covering ``(xPb - 1, yPb)`` and the above candidate that of
``(xPb, yPb - 1)``. A candidate is DC when its position is unavailable or, for
the above one, lies in the CTU row above. Equal candidates below 2 give
``{planar, DC, 26}``, an equal angular candidate ``A`` gives
``{A, 2 + ((A + 29) % 32), 2 + ((A - 1) % 32)}``, and different candidates
give both plus planar, DC or 26, the first that is neither. A mode not in the
list is coded as ``rem_intra_luma_pred_mode``, its number less the count of
MPMs below it.

The five chroma candidates are planar (index 0), 26 (1), 10 (2) and DC (3),
with a candidate equal to the luma mode replaced by 34, and the luma mode
itself (index 4).

Coding structure
----------------

The syntax assumes these sequence parameter set values: 64x64 CTUs,
``log2_min_luma_coding_block_size_minus3 = 0``, minimum transform 4x4, maximum
transform 32x32, ``max_transform_hierarchy_depth_intra = 4``, no scaling
lists, no transform skip, no PCM, one slice and one tile per picture.

A split flag is coded for a CU of size ``S`` at ``(x, y)`` when ``S > 8`` and
the CU lies wholly inside the picture. A CU that crosses the right or bottom
edge is split without a flag, and a CU wholly outside is not coded.

Search
------

Every picture carries its search settings in its configuration. Depths are
PU depths: depth ``d`` from 0 to 3 is a 2Nx2N CU of size ``64 >> d``, and depth
4 is the NxN partition of an 8x8 CU into four 4x4 PUs.

==================  =========================================================
Setting             Meaning
==================  =========================================================
``DEPTH_MIN``       shallowest depth searched, 0 to 4
``DEPTH_MAX``       deepest depth searched, ``DEPTH_MIN`` to 4
``TU_SPLIT``        the transform split of the first-ranked candidate is tried
``STRONG_SMOOTH``   strong smoothing of 32x32 luma references
``RMD_CAP[d]``      rough list length at depth ``d``, 1 to 10
``RDO_COUNT[d]``    candidates kept for the encoder at depth ``d``, 1 to 2 at
                    depths 0 and 4 and 1 to 3 otherwise
``GUARD_SPLIT``     limit against which a transform split is admitted
``GUARD_FALLBACK``  limit against which the full search of a CU is admitted
``ROUGH_SPLIT``     rough costs narrow the split decision of a CU
``SPLIT_MARGIN``    margin of that choice in sixteenths, 0 to 15
==================  =========================================================

Which CUs are coded
~~~~~~~~~~~~~~~~~~~

A CU at depth ``d`` is *reached* when ``d = 0`` or its parent is reached and
*explores its split*. A reached CU that lies wholly outside the picture is not
coded. A reached CU that crosses the right or bottom picture edge always
explores its split and has no unsplit hypothesis. A reached CU inside the
picture:

* explores its split when ``d < 3`` and ``d < DEPTH_MIN`` (the split flag is
  coded as 1), or when ``d < 3`` and ``d < DEPTH_MAX`` (the split competes with
  the unsplit hypothesis);
* has a 2Nx2N hypothesis when ``d >= DEPTH_MIN`` and ``d <= 3``;
* at ``d = 3`` also has an NxN hypothesis when ``DEPTH_MAX = 4``.

An inside CU deeper than ``DEPTH_MAX`` is reached only through splits forced by
the picture edge. It has its 2Nx2N hypothesis and explores no split. Because
width and height are multiples of 8, every 8x8 CU lies inside or outside.

Rough search
~~~~~~~~~~~~

tpz_rmd searches the 2Nx2N PU of every reached inside CU with a 2Nx2N
hypothesis, and the four 4x4 PUs of every reached inside 8x8 CU with an NxN
hypothesis, all independent of the encoder's guard. A PU's parent is the PU of
the next shallower depth that contains it. Lists hold distinct modes and are
built in the order below until they hold ``RMD_CAP[d]`` modes.

* Seed list, for a PU whose parent was not searched: planar, DC, then 10, 26,
  2, 18, 34, 6, 14, 22 and 30. Planar and DC stand in for the two seed modes of
  preprocessing.
* Other PUs: the parent's best and second-best rough modes (``p0`` and
  ``p1``), planar, DC, ``p0 - 1``, ``p0 + 1``, ``p1 - 1``, ``p1 + 1``,
  ``p0 - 2``, ``p0 + 2``, ``p1 - 2``, ``p1 + 2``, then the best rough modes of
  the left, above, above-left, above-right and below-left PUs, and then the
  seed list. Angular modes wrap on the ring 2 to 34, so ``m + k`` stands for
  ``2 + (m - 2 + k) mod 33``, and planar and DC have no neighbours.

The neighbouring PUs of a list are the PUs of the same depth that contain the
samples ``(x - 1, y)``, ``(x, y - 1)``, ``(x - 1, y - 1)``, ``(x + S, y - 1)``
and ``(x - 1, y + S)`` for a PU of size ``S`` at ``(x, y)``, counted only when
they lie in the current CTU, were searched, and come earlier in z-scan order.

For 64x64 and 32x32 PUs the SATD sums only the 8x8 blocks whose column and row
indices within the PU have an even sum.

Rough split choice
~~~~~~~~~~~~~~~~~~

When ``ROUGH_SPLIT`` is set, the rough costs of a CTU narrow the split
decision of its CUs before the encoder starts on it. A CU that the rough search
expects to win whole explores no split, which saves the search of its
children. A CU whose children are expected to win codes its split alone,
which saves its unsplit search, and its reserve follows its children, so a
CTU whose budget runs out codes the rest of a detailed area by smaller CUs
rather than by one large CU. Neither
reference document has this step. The thesis fixes the depth range of a CTU
in preprocessing, which the choice narrows further per CU.

Rough costs of different CU sizes are a weak guide to the encoder's decision.
A small PU predicts well from original neighbours and its rough cost carries
no residual, so the children often read cheaper than the CU. On 60-degree
stripes with a period of 8 samples, for example, the children's rough cost is
well below the CU's at every depth, while the encoder codes the CTU as one
64x64 CU. Narrowed to its split at every depth, such a CTU would lose every
unsplit hypothesis above 8x8. A CU is therefore narrowed to its split only
where its parent has a 2Nx2N hypothesis, so that an unsplit hypothesis above
it stays in the search, or where its children explore no split, so that the
choice decides a single level. A CU with neither, such as the 64x64 CU over
the whole depth range, keeps its unsplit side. Its unsplit hypotheses run
beside its children and cost the count little beyond them. Deeper CUs run
theirs after their children and take the whole chain from the budget, and
there the choice saves it.

The shallowest CUs of the ranges {0,1}, {1,2}, {2,3} and {2,4}, and CUs
whose parent crosses the picture edge above children that explore no split,
can therefore go to their split alone. This saves their unsplit search where
the children win, at a loss on content such as the stripes above, whose
16x16 CUs in {2,3} and {2,4} go to their split while the encoder would keep
many of them whole. A CU whose parent has no 2Nx2N hypothesis is never
narrowed to its unsplit hypothesis. The half SATD of a 32x32 PU can read well
below its children's on content that changes from one 8x8 block to the next,
such as random flat 8x8 blocks, whose 32x32 CUs in {1,2} would then be coded
whole at up to twice the J.

Let ``B`` of a searched PU be the ``Jrmd`` of its first candidate, doubled
for 64x64 and 32x32 PUs because their SATD covers half of their 8x8 blocks.
The rough tree cost ``T`` of a reached inside CU is

* ``B`` of its 2Nx2N PU when it has a 2Nx2N hypothesis alone and explores no
  split;
* the sum of ``B`` over its four 4x4 PUs for an 8x8 CU with an NxN hypothesis
  alone, and the smaller of that sum and ``B`` of its 2Nx2N PU with both;
* otherwise the smaller of ``B`` of its 2Nx2N PU, where it has that
  hypothesis, and the sum of ``T`` over its four children.

A *narrowed* CU is an inside CU of depth ``d < 3`` that has a 2Nx2N
hypothesis and explores its split. With ``own`` its ``B``, ``kids`` the sum of
``T`` over its children and ``m = SPLIT_MARGIN``, it is

* narrowed to its unsplit hypothesis (it explores no split) when
  ``16 * kids > (16 + m) * own`` and its parent has a 2Nx2N hypothesis;
* narrowed to its split when ``16 * own > (16 + m) * kids`` and either its
  parent has a 2Nx2N hypothesis or ``d + 1 >= min(DEPTH_MAX, 3)``, so that
  its children explore no split;
* left with both sides otherwise.

The rough search and ``T`` take the CUs reached and their
hypotheses as given under Which CUs are coded, before any narrowing. The
choice uses only rough costs, so it is fixed for the whole CTU and does not
depend on the guard or on any other encoder decision. 8x8 CUs are never
narrowed. For example, with ``m = 3`` a 32x32 CU with ``own = 900`` inside a
64x64 CU with a 2Nx2N hypothesis keeps both sides for ``kids`` from 758 to
1,068, is narrowed to its split below 758 and to its unsplit hypothesis above
1,068. With ``DEPTH_MIN = 1`` the same CU keeps both sides, except that it is
narrowed to its split below 758 when ``DEPTH_MAX`` is 2.

Early RDO skip
~~~~~~~~~~~~~~

The early skip is specified here but not used yet, so every kept candidate
goes to the encoder. With ``n`` kept rough costs ``R``, the spread test
compares the normalized standard deviation with ``alpha`` as
``n * sum(R^2) - sum(R)^2 > alpha^2 * sum(R)^2``, with ``alpha^2`` a register
in 16 fraction bits. When it holds, every candidate with ``n * R > sum(R)`` is
dropped. The best candidate always survives.

Encoder decisions
~~~~~~~~~~~~~~~~~

Every comparison is of ``J = D + ((lambda_rdo * R) >> 12)`` computed on the
summed distortion ``D`` and rate ``R`` of each side, and on a tie the first
option named wins. The rates are those of the Rate section: a split flag is
charged to the CU it belongs to, as ``SPLIT_CU0`` to the unsplit hypothesis and
``SPLIT_CU1`` to the split, and only where it is coded.

A CU is decided in this order.

1. **Luma of a 2Nx2N hypothesis.** The candidates from the candidate store are
   coded in rank order. A candidate is coded as a transform tree of blocks of
   size ``L = min(S, 32)``, four of them in z-scan order for a 64x64 CU. Its
   luma rate is the levels and coded block flags of its blocks, the coded
   transform split flags, ``PART_2NX2N`` at 8x8, and its mode cost with the true
   MPMs of the CU. The first-ranked candidate is compared in the form that
   step 2 chose for each of its blocks. The candidate of lowest ``J`` wins, the
   earlier on a tie.
2. **Transform split.** The first-ranked candidate also tries one level of
   split below each of its blocks of size ``L`` when ``TU_SPLIT`` is set,
   ``L >= 8``, the CU is not an 8x8 CU with an NxN hypothesis, and the guard
   allows it. Each block of size ``L`` keeps its unsplit form unless its four
   sub-blocks, each predicted from the reconstruction before it, have a lower
   ``J``. The unsplit form carries the block's own ``SPLIT_TU0``. The RQT goes
   no deeper, so the split form carries the block's ``SPLIT_TU1`` plus each
   sub-block's ``SPLIT_TU0`` where it is coded. The next block of size ``L`` is
   predicted from the chosen form.
3. **Chroma of the hypothesis.** With the winning luma mode and transform tree,
   the five chroma candidates are coded in index order. The chroma transform
   blocks are half the size of the luma blocks, except that four 4x4 luma
   blocks of an 8x8 node share one 4x4 chroma block per component, coded after
   the fourth. A candidate costs the ``D`` and ``R`` of its Cb and Cr blocks plus
   ``CHROMA_DM`` or ``CHROMA_OTHER``. The lowest ``J`` wins, the lower index on
   a tie. The hypothesis is then its luma and chroma together.
4. **NxN hypothesis.** Each 4x4 PU in z-scan order codes its candidates as one
   4x4 luma block each, with its mode cost under the true MPMs, so a later PU
   sees the modes and reconstruction chosen for the earlier ones. The lowest
   ``J`` wins per PU. Chroma follows as in step 3 with one 4x4 block per
   component, the derived mode taken from PU 0. ``PART_NXN`` is charged once.
   At 8x8 the 2Nx2N hypothesis wins a tie with NxN.
5. **Split.** The four children are decided in z-scan order, each by these
   same steps. The unsplit hypothesis wins a tie with the split. A CU narrowed
   to its split codes its split alone, and a CU narrowed to its unsplit
   hypothesis codes that side alone unless the guard gives it the fallback.

The true MPMs follow the MPM section with the modes decided so far: outside the
CU those are final, and inside it they are the hypothesis's own.

Nominal count and cycle guard
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The encoder keeps a nominal count of the cycles a CTU takes, from its first
lane job to its last result, and admits each CU's work only while that count,
with the cheapest coding of the rest of the CTU held in reserve, stays within a
limit. The count grows by fixed costs, so the model reproduces it exactly. The
costs are chosen so that the count is never below the real cycles of the
schedule, and then the limit bounds the time of every CTU whatever its content.

The count has two parts. ``N`` follows the chains of dependent jobs and ``M``
the lane beats of all jobs, and the count of the CTU is
``max(N, ceil(M / 2))``, because the two lanes take one beat each per cycle.
Both start at 0 for every CTU.

Costs
^^^^^

A CU of log2 size ``s`` has three kinds of work: its full unsplit hypotheses
without the transform split (``t = 0``), the same with the transform split
(``t = 1``), and its fallback. Each has a chain cost and a beat cost, given in
the tables below. They come from the encoder schedule, where the chroma of a
hypothesis runs beside its luma and its chroma mode is chosen after the luma
decision, with these chain costs of one dependent block (lane latency and the
issue of the next job), a decision ``H = 4`` and an exit ``E = 8`` where the
4x4 loop hands over to work that waits for the 2Nx2N/NxN decision.

==============  ====  ====  ====  =====
log2 size       2     3     4     5
==============  ====  ====  ====  =====
chain ``c``     10    30    66    212
beats ``b``     1     4     16    64
==============  ====  ====  ====  =====

The unsplit chain of a 2Nx2N hypothesis is ``B * max(c(L), t * (4 * c(L - 1)
+ H)) + H + K``, with ``L = min(s, 5)``, ``B`` 4 for a 64x64 CU and 1
otherwise, and ``K`` the re-run of a chroma mode that the luma winner makes
legal, ``c(s - 1)`` for 32x32 and 64x64 CUs and 0 below. An 8x8 CU with an NxN
hypothesis costs ``max(c(3) + H, 4 * c(2)) + E`` with both hypotheses and
``4 * c(2) + E`` with NxN alone. The beat costs count every job of the worst
case: three luma candidates (two at 64x64), the split trial, and every chroma
mode the schedule runs (eight up front for chroma blocks of 4x4 and 8x8, five
and a re-run of two for larger ones). The fallback codes one candidate and its
derived chroma mode beside it, with chain ``B * c(L) + H`` and beats
``B * b(L) + 2 * b(s - 1)``, and ``4 * c(2) + E`` and 6 beats for NxN alone.

===========================  ========  ========  ========  =========
CU                           8x8       16x16     32x32     64x64
===========================  ========  ========  ========  =========
unsplit chain, ``t = 0``     34        70        282       1,064
unsplit chain, ``t = 1``     48        128       338       1,288
unsplit beats, ``t = 0``     28        112       416       1,408
unsplit beats, ``t = 1``     32        192       640       2,304
fallback chain               34        70        216       852
fallback beats               6         24        96        384
===========================  ========  ========  ========  =========

An 8x8 CU with an NxN hypothesis never tries the transform split. With both
hypotheses its unsplit chain is 48 and its beats 54, and with NxN alone (only
when ``DEPTH_MIN = 4``) its unsplit chain and its fallback chain are both 48,
its unsplit beats 26 and its fallback beats 6.

Reserve
^^^^^^^

The fallback walk codes every CU narrowed to its split by its children, and
every other CU that has a hypothesis by its fallback, exploring no split below
it. The *reserve* of a CU is what that walk charges for it: the fallback costs
of the CU itself if it has a hypothesis and is not narrowed to its split, and
otherwise the sum of the reserves of its children that are not wholly outside
the picture. A CTU's reserve is that of its 64x64 CU, and every reserve has a
chain part and a beat part. The reserves of a CTU are known once its rough
split choice is. Four children never cost less than their parent's fallback
(chain 136, 280 and 864 against 70, 216 and 852, and equal beats), so the
largest chain reserve of any CTU is 64 times the fallback chain of an 8x8 CU,
2,176 when ``DEPTH_MIN`` is at most 3 and 3,072 when it is 4.

The walk carries, for every CU it enters, the *rest* after it, which is the
reserve of everything the CTU still has to code after the CU, together with
the decisions of its ancestors that are still open. For the 64x64 CU the rest
is zero. For child ``i`` of a CU ``X``, the rest is the reserves of the
children after it (those not wholly outside the picture), plus ``H`` in the
chain part when ``X`` codes an unsplit hypothesis and explores its split, plus
the rest of ``X``.

Admission
^^^^^^^^^

Work is *admitted against a limit* when both
``N + chain + rest chain <= limit`` and
``ceil((M + beats + rest beats) / 2) <= limit`` hold, where chain and beats
are the cost of that work.

On entering a coded CU the walk decides in this order.

1. A CU without a hypothesis (forced by ``DEPTH_MIN`` or the picture edge)
   adds nothing and walks its children.
2. A CU narrowed to its split takes its *split alone*: it codes no unsplit
   hypothesis, adds nothing to ``N`` or ``M`` and walks its children with its
   split flag coded as 1, as in step 1. This needs no admission, because the
   CU's reserve is already the sum of its children's.
3. Any other CU with a hypothesis tries its *full search*, costed with
   ``t = 0``, against ``GUARD_FALLBACK``. A CU narrowed to its unsplit
   hypothesis counts here as a CU that explores no split. If the full search
   is not admitted, the CU takes the fallback: it codes its 2Nx2N hypothesis
   where it has one, and its NxN hypothesis otherwise, with the first
   candidate of its store entry for luma and for each PU, no transform split,
   and chroma index 4 alone. It explores no split, and ``N`` and ``M`` grow by
   its fallback chain and beats.
4. A CU whose full search is admitted tries its transform split, costed with
   ``t = 1``, against ``GUARD_SPLIT``, when ``TU_SPLIT`` is set and the
   specification's other conditions for the split hold (Encoder decisions,
   step 2).

The cost of a full search includes the children's reserves when the CU
explores its split. Let ``U`` and ``V`` be the unsplit chain and beats for the
chosen ``t``, and ``Rc`` and ``Rv`` the sums of the chain and beat reserves of
the children not wholly outside the picture. A CU that explores no split costs
``U`` and ``V``. A CU that codes an unsplit hypothesis and explores its split
costs ``V + Rv`` in beats, and in chain ``max(U, Rc) + H`` when it runs beside
its children and ``U + Rc + H`` when it does not.

A CU *runs beside its children* when it codes an unsplit hypothesis, explores
its split, and no CU that contains it runs beside its own children. Its unsplit
hypotheses then run in one evaluation context while its children are walked in
the other. With a depth range of two adjacent depths this is every CU that
codes an unsplit hypothesis and explores its split, and in wider ranges the
deeper levels run one after another in the child context.

For example, over the whole depth range the 64x64 CU of an inside CTU is
never narrowed and runs beside its children. Its full search costs at most
``max(1,064, 2,176) + 4 = 2,180`` in chain, within every ``GUARD_FALLBACK``
that PUSH accepts, while a 32x32 or 16x16 CU narrowed to its split codes its
split alone.

Counting
^^^^^^^^

The counts grow as the walk admits work, in pre-order.

* A fallback CU adds its fallback chain to ``N`` and beats to ``M``.
* A CU that takes its split alone adds nothing.
* A CU whose full search is admitted in step 3 adds ``V`` to ``M``. One that
  explores no split adds ``U`` to ``N``. One that explores its split and does
  not run beside its children adds ``U`` to ``N`` on entry and ``H`` after its
  last child. One that runs beside its children records ``P = N + U`` on entry,
  lets its children add to ``N``, and after its last child sets ``N`` to
  ``max(N, P) + H``.

Each child is admitted again with its own rest, so a CU admitted on the
strength of its children's reserves can still see a child take the fallback.
Because every admission keeps the counts plus the rest within the limit, and
neither the fallback nor the split alone of a CU costs more than its reserve, ``N`` and
``ceil(M / 2)`` never exceed ``GUARD_FALLBACK`` at the end of a CTU as long as
the CTU's reserve fits, which the PUSH check of the interface ensures
(``GUARD_SPLIT`` no higher than ``GUARD_FALLBACK``, and ``GUARD_FALLBACK`` no
lower than the largest chain reserve plus ``E``).

For example, in a CTU of depth range {3,4} with both limits at 2,600, every
8x8 CU has both hypotheses, so its full search costs 48 in chain and 54 in
beats, and its fallback 34 and 6. The 16x16 CUs have no hypothesis and add
nothing. The rest after CU ``k`` (counting from 0) is ``34 * (63 - k)``, so
while every CU before it was admitted, CU ``k`` is admitted when
``48 * (k + 1) + 34 * (63 - k) <= 2,600``, which holds up to ``k = 29``. From
CU 30 on the check gives 2,610 every time, so CUs 30 to 63 take the fallback
and the CTU ends at ``N = 30 * 48 + 34 * 34 = 2,596``, with
``M = 30 * 54 + 34 * 6 = 1,824``.

The statistics beat of the syntax packet carries the count at the end of the
CTU and two flags, so the model and the block must agree on them exactly. The
split flag is set when a CU whose full search was admitted would have tried its
transform split but was not admitted against ``GUARD_SPLIT``, and the fallback
flag when a CU took the fallback.

Syntax stream
-------------

Each CTU is one packet of 64-bit beats. A typed beat has its record type in
bits 63:60. Level beats carry no type and follow a residual record.

Header (type 1)
~~~~~~~~~~~~~~~

======  ====================================================
Bits    Field
======  ====================================================
63:60   1
59:44   picture ID
43:38   CTU column
37:32   CTU row
31:26   ``QpY``
25:22   configuration tag
21      first CTU of the picture
20      last CTU of the picture
19      ``BD`` is 10
18:14   Cb QP offset of the picture, two's complement
13:9    Cr QP offset of the picture, two's complement
8       ``STRONG_SMOOTH`` of the picture
7:0     0
======  ====================================================

The offsets and the smoothing bit let a decoder rebuild the samples from the
stream alone.

CU (type 2)
~~~~~~~~~~~

One record per coded CU in z-scan order.

======  ====================================================
Bits    Field
======  ====================================================
63:60   2
59:57   CU column in the CTU, in 8-sample units
56:54   CU row in the CTU, in 8-sample units
53:52   ``log2(size) - 3``
51:49   number of split flags coded before this CU, 0 to 3
48:45   their values, the first coded in bit 45
44      ``part_mode`` is NxN
43:41   ``intra_chroma_pred_mode``
40:35   PU 0: bit 40 ``prev_intra_luma_pred_flag``, bits 39:35
        ``mpm_idx`` or ``rem_intra_luma_pred_mode``
34:29   PU 1, as PU 0
28:23   PU 2, as PU 0
22:17   PU 3, as PU 0
16:0    0
======  ====================================================

The split flags of a CU are those coded since the previous CU record or the
start of the CTU, in order: one for each enclosing CU first entered since then
and the CU's own. Only PU 0 is used by a 2Nx2N CU, and unused PU fields are 0.

Transform tree node (type 3)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One record per node of each CU's transform tree, in the order of clause
7.3.8.8, following the CU record. The tree of a 64x64 CU starts with a 64x64
node whose split is inferred. A flag that is not coded has its value bit at
0.

======  ====================================================
Bits    Field
======  ====================================================
63:60   3
59:56   column in the CTU, in 4-sample luma units
55:52   row in the CTU, in 4-sample luma units
51:49   ``log2(size)``, 2 to 6
48:46   ``trafoDepth``
45      ``split_transform_flag`` coded
44      ``split_transform_flag``
43      ``cbf_cb`` coded
42      ``cbf_cb``
41      ``cbf_cr`` coded
40      ``cbf_cr``
39      ``cbf_luma`` coded (leaf nodes)
38      ``cbf_luma``
37:0    0
======  ====================================================

Residual (type 4)
~~~~~~~~~~~~~~~~~

One record per transform block whose coded block flag is set, after its leaf
node, luma first, then Cb, then Cr.

======  ====================================================
Bits    Field
======  ====================================================
63:60   4
59:58   component, 0 luma, 1 Cb, 2 Cr
57:55   ``log2(size)``
54:51   column in the CTU, in 4-sample units of the component
50:47   row in the CTU, in 4-sample units of the component
46:0    0
======  ====================================================

``N * N / 4`` level beats follow in raster order of the block, four levels a
beat, level ``k`` of the beat in bits ``16k + 15 .. 16k`` as a two's-complement
16-bit value. The entropy coder applies its own scan.

Statistics (type 5)
~~~~~~~~~~~~~~~~~~~

======  ====================================================
Bits    Field
======  ====================================================
63:60   5
59:44   the count ``max(N, ceil(M / 2))`` at the end of the CTU
43      a transform split was not admitted
42      a CU took the fallback
41:0    0
======  ====================================================

The statistics beat comes just before the trailer. A decoder skips it.

Trailer (type F)
~~~~~~~~~~~~~~~~

======  ====================================================
Bits    Field
======  ====================================================
63:60   F
59:24   distortion of the CTU
23:0    rate of the CTU, 1/16 bit units
======  ====================================================

The trailer is the last beat of the packet and carries ``tlast``.

Reconstruction stream
---------------------

Each CTU is one packet: the same header beat as on the syntax stream, then the
reconstructed samples of the part of the CTU inside the picture. With
``w = min(64, W - 64 * cx)`` and ``h = min(64, H - 64 * cy)``, the luma rows
``0 .. h - 1`` come first, each as ``w / 4`` beats, then the ``h / 2`` Cb rows
and the ``h / 2`` Cr rows of ``w / 8`` beats each. Sample ``k`` of a beat is in
bits ``16k + 15 .. 16k``, zero-extended, leftmost sample in ``k = 0``. The last
sample beat carries ``tlast``.

On both streams ``tuser[0]`` is set on every beat of the first CTU's packet of
a picture and ``tuser[1]`` marks an abort beat.

Abort beat (type A)
~~~~~~~~~~~~~~~~~~~

An abort closes the open packet of each stream with one abort beat carrying
``tlast``, or sends the beat as a packet of its own when no packet is open.
Both streams carry the same fields.

======  ====================================================
Bits    Field
======  ====================================================
63:60   A
59:44   picture ID of the oldest picture not yet released
43      that ID is valid
42:0    0
======  ====================================================

The abort cancels the named picture and every later one on both streams.
Pictures released before the abort are complete and valid, even when one
stream had finished a picture and the other had not. When no picture was in
flight the valid bit is clear. The current build does not abort yet.
