Preprocessing
=============

tpz_pre looks at the downsampled copy of a CTU before the rough search and
decides, for every 16x16 region, which CU depths are worth searching and how
deep the transform tree may go, and it proposes two seed modes for the CTU and
for each 32x32 quadrant. Everything is computed from the 32x32 downsampled
luma ``L`` and the two 16x16 downsampled chroma arrays ``Cb`` and ``Cr``
defined in the algorithm specification (section CTUs and padding), so the
padding of edge CTUs takes part like any other sample. This document defines
the result exactly, so a model written from it matches tpz_pre bit for bit.

The method follows the edge-detector based level decision of the thesis *High
performance intra algorithm and parallel hardware architecture for the next
generation video coding* (Chapter 3): Roberts-cross gradients, a chroma range
check that can veto a merge, and a bottom-up merge of homogeneous units. The
per-region depth range follows the fast PU depth decision of the same thesis
(Section 5.3.2), where we use the Roberts-cross texture instead of the SSIM
reference confidence to decide whether one depth is enough.

Positions are written ``(i, j)`` with ``i`` the column and ``j`` the row.
Position ``(i, j)`` of ``L`` covers the 2x2 luma samples at ``(2i, 2j)`` of the
CTU, and position ``(i, j)`` of ``Cb`` or ``Cr`` covers the 4x4 luma block at
``(4i, 4j)``. All arithmetic is on integers without overflow.

Thresholds
----------

The thresholds are module parameters of tpz_pre. They will move to firmware
registers later. Each is given for 8-bit pictures and is shifted left by 2 for
10-bit pictures, because gradients and chroma ranges scale by 4 with the bit
depth. ``T4`` and so on below always mean the shifted values.

==============================  ============  =========  ===========================================
Parameter                       Symbol        Default    Source
==============================  ============  =========  ===========================================
``GradThreshold4``              ``T4``        128        thesis, Section 3.3.3 (Table 3.2)
``GradThreshold8``              ``T8``        512        ``T4`` scaled by area
``GradThreshold16``             ``T16``       2048       ``T4`` scaled by area
``GradThreshold32``             ``T32``       8192       ``T4`` scaled by area
``GradThreshold64``             ``T64``       32768      ``T4`` scaled by area
``ChromaRangeThreshold``        ``TC``        16         our starting value
``SeedMinWeight``               ``WMIN``      256        our starting value
``SeedDominanceShift``          ``DS``        2          our starting value (not scaled)
==============================  ============  =========  ===========================================

The thesis gives no number for the chroma check, the seeds or the confidence
margin. The defaults above are our own starting estimates and are expected to
change once the quality target is measured. With the area-scaled defaults the
``T8`` to ``T64`` tests never fail when all four children merged, so by
default a unit merges exactly when all its 4x4 blocks are homogeneous and none
of its 8x8 units has a large chroma range.

Gradients
---------

For every position of ``L`` (``i, j = 0 .. 31``), with ``i1 = min(i + 1, 31)``
and ``j1 = min(j + 1, 31)``:

* ``Gx = L(i, j) - L(i1, j1)``
* ``Gy = L(i1, j) - L(i, j1)``
* ``m(i, j) = |Gx| + |Gy|``

The clamp makes the last row and column use their own samples as the
neighbour below or to the right.

Texture and chroma range
------------------------

The texture of the 4x4 luma block ``(u, v)`` (``u, v = 0 .. 15``) is the sum
of ``m`` over its four positions,
``b(u, v) = m(2u, 2v) + m(2u + 1, 2v) + m(2u, 2v + 1) + m(2u + 1, 2v + 1)``.
The block is homogeneous when ``b(u, v) < T4``.

The texture ``t`` of a larger unit (8x8, 16x16, 32x32 or the 64x64 CTU) is the
sum of ``b`` over its 4x4 blocks.

The 8x8 unit ``(p, q)`` (``p, q = 0 .. 7``) covers the chroma positions
``(2p .. 2p + 1, 2q .. 2q + 1)``. Its chroma range is the larger of the two
component ranges, each being the maximum minus the minimum of the four
samples. The unit has a sharp chroma change when its chroma range is greater
than ``TC``.

Bottom-up merge
---------------

Units merge from 8x8 upwards:

* an 8x8 unit merges when its four 4x4 blocks are homogeneous, ``t < T8``, and
  it has no sharp chroma change
* a 16x16, 32x32 or 64x64 unit merges when its four children merged and
  ``t < T16``, ``T32`` or ``T64``

A merged unit is close to its threshold when ``2 * t >= T`` for its own
threshold ``T``. This is our measure of low confidence: such a unit also gets
the next deeper depth searched.

Depth range of a region
-----------------------

The CTU has 16 regions of 16x16 luma samples, numbered in z-scan order. Each
gets a range of one or two adjacent PU depths, where depth ``d`` is a CU of
``64 >> d`` samples for ``d = 0 .. 3`` and depth 4 is an 8x8 CU with NxN
partition. The first matching line decides the unclamped range:

=====================================================  ===========================
Condition                                              Range
=====================================================  ===========================
the CTU merged                                         {0}, or {0, 1} when close
the region's 32x32 quadrant merged                     {1}, or {1, 2} when close
the region merged                                      {2}, or {2, 3} when close
all four 8x8 units of the region merged                {3}, or {3, 4} when any of
                                                       them is close
one to three 8x8 units of the region merged            {3, 4}
no 8x8 unit of the region merged                       {4}
=====================================================  ===========================

For example, a flat region in a quadrant that did not merge gets {2}, or
{2, 3} when its texture is at least half of ``T16``, and a region with one
textured 8x8 unit gets {3, 4}.

Edge clamp
~~~~~~~~~~

A CU that crosses the right or bottom picture edge cannot be coded. For region
``(rx, ry)`` (``rx, ry = 0 .. 3``) of the CTU at ``(cx, cy)``, the CU of depth
``d`` (size ``S = 64 >> d``) that contains it fits when
``64 * cx + floor(16 * rx / S) * S + S <= W`` and the same holds for rows with
``H``. The fitting depth ``f`` is the smallest ``d`` in 0 to 2 that fits, or 3
if none does. With the unclamped range ``{lo}`` or ``{lo, lo + 1}`` and ``hi``
its deepest depth, the result is ``lo' = max(lo, f)`` and ``hi' = max(hi, f)``.
For example, the bottom CTU row of a 3840x2160 picture has 48 rows inside the
picture. The regions of the two top quadrants get at least depth 1, the
regions at rows 32 to 47 at least depth 2 (a 32x32 CU there would cross the
edge), and the regions at rows 48 to 63 are empty.

A region is empty when it lies wholly outside the picture,
``64 * cx + 16 * rx >= W`` or ``64 * cy + 16 * ry >= H``. Every field of an
empty region is zero.

Transform depth limit
---------------------

``tu_depth_max`` of a non-empty region counts its textured 4x4 blocks
(``b >= T4``). It is 0 when there are none, 1 for one to eight and 2 for more
than eight. It is the number of transform splits allowed below the CU's own
size, beyond the split that a 64x64 CU always needs.

Seed modes
----------

Every position of ``L`` votes for one angular mode with the weight ``m(i, j)``.
The vote uses the gradient ``gx = Gy - Gx`` and ``gy = -(Gx + Gy)``, which is
twice the horizontal and vertical derivative, and picks the angular mode whose
prediction direction is nearest to the edge direction, that is perpendicular
to the gradient. A position with ``m = 0`` adds nothing.

Direction bins
~~~~~~~~~~~~~~

The edge is near horizontal when ``|gx| <= |gy|``. Then ``base = 2``,
``den = |gy|`` and ``num = gx`` (``-gx`` when ``gy < 0``). Otherwise
``base = 18``, ``den = |gx|`` and ``num = -gy`` (``gy`` when ``gx < 0``).
``32 * num / den`` estimates the ``intraPredAngle`` of clause 8.4.4.2.6 in
mode order, and the bin boundaries lie halfway between the angles of adjacent
modes. With

``C = {58, 47, 38, 30, 22, 14, 7, 2, -2, -7, -14, -22, -30, -38, -47, -58}``

the mode is ``base`` plus the number of ``k`` for which
``64 * num < C[k] * den``. The comparison is strict, so a slope exactly on a
boundary goes to the lower mode. For example, ``L(i, j) = i`` gives ``gx = 2``
and ``gy = 0`` and votes for mode 26, ``L(i, j) = j`` votes for mode 10 and
``L(i, j) = i + j`` for mode 2.

Histograms and selection
~~~~~~~~~~~~~~~~~~~~~~~~

Each quadrant has a histogram over modes 2 to 34 of the weights of its 256
positions (quadrant ``(i >= 16) + 2 * (j >= 16)``), and the CTU histogram is
their sum. For each histogram, ``best`` is the mode with the largest weight
and ``second`` the mode with the largest weight among the others, the lower
mode winning a tie in both. A mode is dominant when its weight shifted left by
``DS`` is greater than the total weight and the total weight is at least
``WMIN`` (``4 * WMIN`` for the CTU). The seeds are:

* ``{best, second}`` when both are dominant
* ``{best, planar}`` when only ``best`` is dominant
* ``{planar, DC}`` otherwise

A mode with zero weight is never ``best`` or ``second``.

Result
------

================================  ================================================
Field of ``pre_res_t``            Contents
================================  ================================================
``depth_min[r]``                  shallowest depth of region ``r``, 0 to 4
``depth_two[r]``                  the range also holds ``depth_min[r] + 1``
``region_empty[r]``               region ``r`` lies wholly outside the picture
``tu_depth_max[r]``               transform depth limit of region ``r``, 0 to 2
``seed[0]``                       seeds of the CTU
``seed[1 + q]``                   seeds of quadrant ``q`` in z-scan order
``seed[h][0]``, ``seed[h][1]``    first and second seed
================================  ================================================

Region ``r`` is the 16x16 region at ``rx = 2 * r[2] + r[0]`` and
``ry = 2 * r[3] + r[1]``, which is also the order of the depth-2 PUs in the
candidate store.

Schedule
--------

tpz_pre reads the 32 chroma words first, then the luma rows, two words each,
and analyses each row with the one below at four positions a cycle. A CTU
takes 442 cycles from the descriptor to the result, within the 800-cycle
budget of the stage. The result is held on ``ctu_out`` until tpz_rmd takes
it, and the next descriptor is accepted only then.
