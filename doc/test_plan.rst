Test plan
=========

Tupiza-IMD is checked at the top level against the C++ transaction-level model
in ``dv/model``, which is written from the algorithm and interface
specifications alone. The Verilator harness drives APB, serves AXI reads from
a memory model with a 200-cycle latency and takes both streams through sinks
that stall 10% of the cycles, unless a test says otherwise. Every run checks
three invariants:

* both streams match the model bit for bit
* the model's decode path, which rebuilds samples from the syntax stream
  alone, matches the reconstruction stream
* every CTU header carries its own picture's ID, tag, QP, bit depth and
  smoothing setting

The bound checker modules in ``rtl/chk`` add concurrent assertions on every
handshake, FIFO and store ownership rule, and every simulation runs with them
and from random initial state.

What the harness reads for itself
---------------------------------

Beside the model comparison, the harness reads every syntax packet on its own,
so a fault shared by the model and the RTL still has a chance to show:

* the packet ends with the statistics beat and then the trailer, and every
  residual record is followed by its level beats
* every CU lies inside the picture and is legal for its own picture's search
  settings: a 2Nx2N CU is no shallower than ``DEPTH_MIN``, it is deeper than
  ``DEPTH_MAX`` only below a parent that crosses the picture edge, and NxN
  appears only with ``DEPTH_MAX`` at 4
* no transform split flag is coded as 1 in a picture with ``TU_SPLIT`` clear
* the count of the statistics beat is never above the picture's
  ``GUARD_FALLBACK``, in the block's packets and in the model's
* the search registers read their reset values after reset

The harness also rebuilds the luma mode of every PU from the CU records with
the MPM rules, which some tests below use.

Every picture is pushed with all four search registers written. A picture
option sets a field, and every other field keeps its reset value, for example
``depth=3-4``, ``tu_split=0``, ``strong_smooth=1``, ``rmd_cap=10,8,6,4,2``,
``rdo_count=1``, ``guard_split=300``, ``guard_fallback=65535``,
``rough_split=0`` or ``split_margin=15``. A list of one
value sets every depth. PUSH refuses a ``GUARD_FALLBACK`` below 2,184 (3,080
when ``DEPTH_MIN`` is 4), so a picture in {4,4} names its own limits.

``--model-only`` runs the model on every picture without the design and
prints the same summary and model counts, which is how we check a new test's
expectations and choose its pictures.

Measurements
------------

Each test prints one line per CTU (the cycle its syntax packet ended, the
period since the previous CTU of the picture, the nominal count and the guard
flags of the statistics beat) and a summary line, which the test runner
repeats under the test's result.

==================  ==========================================================
Figure              Definition
==================  ==========================================================
cycles/CTU          from the PUSH of a picture, or the last beat of the
                    previous picture if later, to the last beat of either
                    stream, divided by the CTUs, summed over the test
period              mean interval between the ends of consecutive syntax
                    packets of one picture, the steady-state CTU period
nominal             maximum and mean of the nominal count over all CTUs
guards              CTUs that reached each guard level
==================  ==========================================================

``--period-budget`` fails a test whose period is above the budget,
``--worst-period-budget`` one where any steady-state period is, and
``--ctu-budget`` one whose cycles/CTU is. The summary also gives the worst
steady-state period, the longest interval between two packet ends within a
picture, and the CTU where it occurred. Target 1 of the requirements is
3,000 cycles per CTU for a whole 2160p picture at a 200-cycle latency and 10%
stalls on both streams.

The rough split choice as first built made the reset range slower, so two
sets of tests hold its period to the build before the choice, at the settings
of ``cycles_target_noise_reset``. ``cycles_period_noise_reset`` holds the
noise test picture, and ``cycles_period_noise_seed*_reset`` in ``make perf``
hold every seeded noise picture to the largest figures of that build over the
seeds. The harness compares the exact mean, which was 6,769.1 on the test
picture (47,384 cycles over seven periods), so its mean budget is 6,769.2
because a budget of 6,769 would fail the build the figure came from. Both sets
pass on the current build. ``cycles_period_mandel_depth23``, ``12`` and
``01`` hold the fractal's periods in {2,3}, {1,2} and {0,1} in the same way,
to the means and worst periods of the build with the choice as first built.
The figures below come from these rows run on each build. All eight seeds
ran on the build before the choice, where the largest mean is that of seed 8
(6,898.7) and the largest worst that of seed 5. Only seed 8 ran on the build
with the choice as first built.

=============================  ======  ======  ===========================
Build                          Mean    Worst   Test
=============================  ======  ======  ===========================
before the rough split choice  6,769   6,959   ``cycles_period_noise_reset``
before the rough split choice  6,899   7,800   ``cycles_period_noise_seed*_reset``
choice as first built          6,830   7,487   ``cycles_period_noise_reset``
choice as first built          7,030   7,701   ``cycles_period_noise_seed8_reset``
current build                  6,769   6,950   ``cycles_period_noise_reset``
current build                  6,878   7,789   ``cycles_period_noise_seed*_reset``
choice as first built          6,868   8,160   ``cycles_period_mandel_depth23``
choice as first built          5,942   7,505   ``cycles_period_mandel_depth12``
choice as first built          4,693   6,120   ``cycles_period_mandel_depth01``
current build                  6,830   7,690   ``cycles_period_mandel_depth23``
current build                  6,061   7,419   ``cycles_period_mandel_depth12``
current build                  4,670   6,089   ``cycles_period_mandel_depth01``
=============================  ======  ======  ===========================

Only ``cycles_period_mandel_depth12`` misses its figures on the current
build, by its mean, and it is marked ``known=cycle-budget``.

Top-level tests
---------------

The pictures come from ffmpeg's lavfi sources (``dv/scripts/gen_pictures.sh``).
``mid`` is flat at 512 in 10 bits and 128 in 8 bits, which is the value every
reference takes when no neighbour is available. ``ramp``, ``saddle`` and
``ripple`` are smooth luma around that level (a shallow diagonal ramp,
``512 + x * y / 64`` and ``512 + 30 * sin(x / 4 + y / 8)``).

``stripes60``, the picture of the ``quality_stripes60_*`` rows, holds stripes
at 60 degrees with a period of 8 samples in every plane, each plane in its own
coordinates. A sample is ``floor((0.5 + 0.5 * sin(2 * pi * (x * cos 60 + y *
sin 60) / 8)) * max)``, with ``max`` 1,023 in the P010 file and 255 in the
8-bit planar file. Each file comes from a graph at its own depth instead of a
conversion of the other, so the first luma row reads 127, 176, 217, 245, 255,
245, 217 and 176 in 8 bits. The rough split choice as first built came to
1.74 to 2.12 times the J of the exhaustive search there (``make quality``),
and the model of the current specification matches the exhaustive search
exactly in all eight rows (``make quality-tool``, ``tpz_quality`` at the
reset settings).

======================================  =======================================
Test                                    What it shows
======================================  =======================================
``one_ctu_*``, ``flat_*``,              the tests of the first build with their
``two_wide_*``, ``mid_ctu_*``,          pictures and settings, now coded with
``noise_*``, ``cellauto_*``,            the reset settings, which narrow split
``gradients_720p_*``                    decisions by rough cost
``back_to_back``, ``ring_reuse``,       back-to-back pictures changing size,
``one_ctu_pictures``                    format, bit depth, QP, offsets and bank
``apb_errors``                          every PUSH refusal reason, including
                                        each out-of-range search setting and
                                        both guard limit rules in the reset
                                        range, {3,4} and {4,4}, with limits
                                        just inside them accepted, unmapped
                                        accesses and W1C writes meeting a
                                        release
``apb_map``                             a read of every word of the APB window,
                                        with the register values at start-up
                                        and ``pslverr``, zero data and
                                        ``IRQ_STATUS.UNMAPPED`` at every
                                        address with no register, then a write
                                        to each such address that must leave
                                        the registers and both banks as they
                                        were, and one picture on each bank
``apb_read_noise``                      register reads of both banks and every
                                        search register with ``pstrb`` low and
                                        a fresh ``pwdata`` in the setup and the
                                        access phase, so the APB checks hold
                                        ``pwdata`` and ``pstrb`` only in writes
``latency20_seed1``,                    the same pictures under two latencies
``latency200_seed2``                    and stall seeds give identical streams
``reset_mid_traffic``                   reset in mid-traffic, then the pictures
                                        again
``ring_full_one_ctu``                   six pictures in flight and four queued
``cycles_noise_depth34``, ``23``,       10-bit noise at QP 22 in the ranges
``12``                                  {3,4}, {2,3} and {1,2}, period held to
                                        3,000 cycles
``second_candidate_64x64``              saddle at QP 22 and ripple at QP 27
                                        in range {0,1}, where the rebuilt mode
                                        of some 64x64 CU must be the second
                                        entry of the model's candidate store
                                        for that PU (the CTUs are listed in
                                        ``dv/tests/cases``)
``flat_ties_mid``                       mid-level pictures, where every mode
                                        ties (see below)
``noise_clip_planar8_bd10_qp22``        10-bit noise at QP 22 in {3,4}, levels
                                        near their clipping range
``edge_200x120_*``                      widths and heights ending 8 samples
                                        into a CTU, forcing splits to 8x8
``tu_split_on``, ``tu_split_off``       ``TU_SPLIT`` set codes at least one
                                        transform split, and clear codes none
``guard_not_reached``,                  the guard flags seen over the test are
``guard_split_only``, ``guard_both``    exactly none, the split flag alone
                                        (split limit 300), and both (limits
                                        1,500 and 2,184)
``guard_floor_limits``                  the lowest ``GUARD_FALLBACK`` in {3,4}
                                        and {4,4} and ``GUARD_SPLIT`` at 0 in
                                        {1,3}, each PUSH accepted and both
                                        flags set
``search_settings_back_to_back``        pictures that change the depth range,
                                        caps, RDO counts, strong smoothing,
                                        transform split and guard levels
``cycles_target_noise_*``               target 1 at an explicit 200-cycle
                                        latency and 10% stalls, reset settings
                                        and the three ranges, cycles/CTU and
                                        period held to 3,000 (the three ranges
                                        code the same streams as the
                                        ``cycles_guard_noise_*`` tests, which
                                        hold the worst period instead)
``cycles_guard_noise_depth*``,          target 1 per CTU under the default
``cycles_guard_mandel_depth*``          guard limits in {3,4}, {2,3}, {1,2}
                                        and {0,1}, on 10-bit noise at QP 22
                                        and the 256x192 fractal at QP 27
                                        (its lower 256x128), every
                                        steady-state period held to 3,000
``cycles_period_noise_reset``           the reset-range period of the noise
                                        test picture held to that of the build
                                        before the rough split choice (see
                                        Measurements)
``cycles_period_mandel_depth23``,       the mean and worst period of the
``12``, ``01``                          fractal of ``cycles_guard_mandel_*`` in
                                        {2,3}, {1,2} and {0,1} held to those of
                                        an earlier build (6,868 and 8,160,
                                        5,942 and 7,505, 4,693 and 6,120),
                                        ``12`` marked ``known=cycle-budget``
``other_rank_every_size``               a candidate other than the first wins
                                        at 8x8, 16x16, 32x32 and 64x64, at
                                        least 10, 6, 5 and 3 times
``chroma34_depth24``                    chroma mode 34 wins where the luma
                                        winner is planar, 26, 10 or DC
``unsplit_wins_depth01``, ``12``        the unsplit CU beats its split in
                                        {0,1} and {1,2}, the second with
                                        ``ROUGH_SPLIT`` clear
``loop_handover_depth24_mandel``,       NxN CUs under a 16x16 CU inside the
``loop_handover_whole_range_saddle``    picture, so the 4x4 loop hands over to
                                        the 16x16 decision, in CTUs that mix
                                        NxN with larger CUs, with
                                        ``ROUGH_SPLIT`` clear
``chroma_later_winner_every_size``      a later candidate wins at 8x8 to 64x64
                                        with a chroma mode that no other
                                        candidate of its store entry allows
                                        (the {1,2} window with ``ROUGH_SPLIT``
                                        clear)
``chroma_nxn_derived_mode``             NxN wins with the derived chroma mode
                                        of a PU 0 mode that no 2Nx2N candidate
                                        of the CU has
``chroma_edges_*``                      both chroma cases in CUs on the right
                                        and bottom edges of 120x120 pictures,
                                        with ``ROUGH_SPLIT`` clear
``rough_split_split_ripple``,           the rough split choice narrowing CUs to
``rough_split_fallback_mandel``,        the split, also at the lowest
``rough_split_unsplit_mandel``          ``GUARD_FALLBACK`` in {0,4} and {1,4},
                                        where CUs with both sides or narrowed
                                        to the unsplit CU are refused and take
                                        the fallback, and to the unsplit CU
                                        (see below)
``rough_split_margin0_mandel``,         ``SPLIT_MARGIN`` 0 and 15 on the window
``rough_split_margin15_mandel``         of ``rough_split_unsplit_mandel``, so
                                        every CU keeps one side, or most keep
                                        both
``rough_split_off_on_saddle``           ``ROUGH_SPLIT`` clear and then set on
                                        the same picture
``rough_split_edge_mandel``             200x120 pictures, whose CUs across the
                                        edge are never narrowed
``rough_split_depth04_mandel``,         the choice in the ranges {0,4}, {1,3},
``13``, ``rough_split_depth24_saddle``  {2,4} and {1,4}, at every size and to
                                        every side they allow, and 32x32 CUs
                                        that keep their split side
``rough_split_one_ctu``                 one CTU narrowed mostly to the unsplit
                                        CU and one where CUs narrowed to the
                                        split take their split alone, also in
                                        the short list
``rough_split_back_to_back``            pictures that change ``ROUGH_SPLIT``,
                                        ``SPLIT_MARGIN`` and the depth range
                                        under fetch stalls
``random_mixed_*``,                     random settings, sizes and formats
``random_spec33_*``,                    (see below), the next three pinned to
``random_spec44_*``, ``random_flat_*``  depth 3 or 4 with the transform split,
                                        or on flat content
``tu_split_depth33_rdo2``               8x8 CUs trying the 4x4 transform split
                                        with two candidates, where the second
                                        candidate wins some CUs
``nxn_spec_stripes_*``,                 NxN on the stripes picture in {3,4} at
``nxn_only_stripes_*``,                 an explicit 200-cycle latency and 10%
``nxn_edge_stripes_*``                  stalls, both formats and bit depths,
                                        QPs 22 to 45 and the guards out of
                                        reach, where some PUs keep the first
                                        candidate and others the second, and
                                        2Nx2N beats NxN in other CUs ({4,4}
                                        for ``nxn_only``, a 200x120 window
                                        for ``nxn_edge``)
``nxn_guard_stripes_*``                 the same content with the reset guard
                                        levels, so the fallback starts in
                                        mid-CTU while NxN PUs run
``split8_stripes_*``,                   8x8 CUs in {2,3} and {3,3} where the
``split8_rdo1_stripes_*``               transform split trial wins about half
                                        the time and another candidate some of
                                        the rest, both formats and bit depths,
                                        and with one candidate only
``split8_off_stripes_*``                the same CUs with ``TU_SPLIT`` clear
``speculation_one_ctu``                 one CTU of NxN and one of the split
                                        trial, also in the short list
``speculation_back_to_back``            pictures that switch between those
                                        settings, under fetch stalls
``random_stripes34_seed901``,           random settings on the stripes in
``random_stripes23_seed902``            {3,4} and {2,3}
``edge_1080p_stripe_*``                 the bottom two CTU rows of the
                                        1920x1080 fractal, whose last row ends
                                        56 samples into the CTU
``random_init_seed3``, ``11``           other random initial states, for state
                                        that reset leaves alone
``quality_*`` (``make quality``)        target 3 on one-CTU pictures (the
                                        fractal at 64 iterations, random flat
                                        8x8 blocks, noise and stripes at 60
                                        degrees) at QPs 22, 27, 32 and 37 in
                                        both bit depths, with the reset
                                        settings: ``--quality-limit 1.04``
                                        fails a picture whose total J, read
                                        from the block's header QPs and
                                        trailers, is above 1.04 times that of
                                        the model's exhaustive search, and
                                        exits with 4 when that is its only
                                        error, which ``known=quality`` hides
======================================  =======================================

``--random SEED`` draws, for each of a few pictures, a window of one
``--source`` picture in steps of 8, its format, bit depth, QP, chroma offsets,
table bank and every search setting. The guard limits are drawn as never
reached, at their reset values, the split limit alone between 0 and 3,000, or
the fallback limit between 2,184 and 3,300 with the split limit at most that,
so both also trip in mid-CTU. A fallback limit below the floor of the final
depth range, which PUSH would refuse, is raised to it after the pins. A source can pin settings
(``--source noise_352x288:depth=3-3:tu_split=1``). The run prints every drawn
picture as the ``--pic`` argument that repeats it, and ``crop=WxH+X+Y`` takes
that window of a picture.

A test marked ``known=cycle-budget`` may fail its cycle budget alone. The
harness exits with 3 when missed budgets are its only errors, so such a test
that loses bit-exactness fails the run like any other.

On flat mid-level content every mode predicts the source exactly, so the
decisions rest on the rates and the fixed order of the specification. Every
candidate list then starts with planar and DC in some order, a split only adds
rate and the derived chroma mode is the cheapest. ``--expect-flat`` checks
that every CU is the largest that fits at its position, 2Nx2N (NxN when
``DEPTH_MIN`` is 4), coded as planar or DC through an MPM, with chroma index 4
and no residual. Below QP 22 the two chroma mode costs can round to the same
``J``, and index 0 then wins, so the flat test stays at QP 22 and above.

The stripes picture is ``512 + 220 * sin(1.7 * (x * cos(a) + y * sin(a)))``
in 10-bit luma, with the angle ``a`` a multiple of pi/8 that changes from one
4x4 block to the next in a scrambled order. On it NxN wins most 8x8 CUs in
{3,4}, about a third of the NxN PUs keep the second candidate, and in {2,3}
the 8x8 transform split wins about half of its trials. ``--expect-min
NAME=N[,NAME=N...]`` fails a test when the model's decisions take a path
fewer than ``N`` times, so a change of the search rules cannot remove the case
unnoticed. The counts cover every CTU. The model returns a path record with
every CU (full search or fallback, split explored, transform split tried, NxN
coded), and a counter that needs a hypothesis to have run counts only the CUs
whose record says it ran. The summary line gives the CTUs counted and how many
of them reached a guard level.

=====================  ========================================================
Counter                8x8 CUs or PUs counted
=====================  ========================================================
``nxn_cus``            CUs coded as NxN
``nxn_first``,         NxN PUs of fully searched CUs that kept the first or
``nxn_second``         the second entry of their candidate store entry
``nxn_switches``       NxN PUs whose rank differs from the PU before them
``nxn_mixed``          NxN CUs with at least one such PU
``nxn_lost``           CUs where 2Nx2N beat NxN after the PUs ran
``split8_trials``      2Nx2N CUs that tried the transform split
``split8_won``         those where the split won
``split8_other_rank``  those where a candidate other than the first won
=====================  ========================================================

The newer counters cover CUs of every size.

=====================  ========================================================
Counter                CUs counted
=====================  ========================================================
``other_rank8`` to     2Nx2N CUs of 8x8 to 64x64 whose mode is not the first
``other_rank64``       entry of their candidate store entry
``chroma34``           CUs with chroma index 0 to 3 whose candidate equals
                       the luma mode, so chroma mode 34 is coded
``unsplit_won``        2Nx2N CUs whose split was explored and lost
``nxn_under_parent``   NxN CUs whose 16x16 parent lies inside the picture
                       and has a 2Nx2N hypothesis (``DEPTH_MIN`` at most 2)
``mixed_ctus``         CTUs with an NxN CU and a CU of 16x16 or larger
``later_chroma8`` to   fully searched 2Nx2N CUs of 8x8 to 64x64 whose winner
``later_chroma64``     is not the first entry of their store entry and whose
                       chroma mode no other candidate of that entry allows
``nxn_chroma_dm``      fully searched NxN CUs with chroma index 4 whose PU 0
                       mode is none of the 2Nx2N candidates of the CU
``*_right``,           the same two cases in CUs whose right or bottom side
``*_bottom``           is the picture's edge
``guarded_ctus``       CTUs that reached either guard level
=====================  ========================================================

With a chroma counter named, the harness also prints every counted CU with
its CTU, modes and chroma choice, which names the CU to look at when the
streams differ there.

Rough split choice
~~~~~~~~~~~~~~~~~~

With ``ROUGH_SPLIT`` at its reset value every test that keeps the reset search
now narrows split decisions. Six tests lost their cases to it in the model's
decisions, because the cases sit in CUs that keep both sides:
``unsplit_wins_depth12``, both loop handover tests, both chroma edge tests and
the {1,2} window of ``chroma_later_winner_every_size``. Those pictures clear
``ROUGH_SPLIT``, so the tests still reach the paths they were chosen for, and
the case notes in ``dv/tests/cases`` give their counts with it set. Every other
test keeps its expectations with the choice on. With the choice set in those
pictures, ``--model-only`` runs give the counts below. The first three tests
still reach every floor they hold, while the last three fall short on the
counter shown.

==========================================  =========================  =====  =====
Test                                        Counter                    Count  Floor
==========================================  =========================  =====  =====
``unsplit_wins_depth12``                    ``unsplit_won``               49     40
``loop_handover_depth24_mandel``            ``unsplit_won``               30     20
``chroma_edges_planar8_bd8_qp32``           ``nxn_chroma_dm_right``        1      1
``loop_handover_whole_range_saddle``        ``unsplit_won``               42     50
``chroma_later_winner_every_size``          ``later_chroma32``             0      2
``chroma_edges_p010_bd10_qp22``             ``nxn_chroma_dm_right``        1      4
==========================================  =========================  =====  =====

Whenever ``--expect-min`` is given, the harness works out the choice of every
CU of depth 0 to 2 again from the model's rough search. It checks ``B`` of
every PU it uses against the ``Jrmd`` of the PU's first candidate, folds the
rough tree costs with the picture's own depth range, edges and margin,
narrows a CU whose parent has no 2Nx2N hypothesis only to its split and only
where its children explore no split, and fails the test when the model's
choice of any CU differs. A CU that takes its split alone
leaves no CU record of its own, so the model also returns the CUs of
depth 0 to 2 that took it. The harness fails a test where a CU not narrowed to
its split takes its split alone, where the model splits a CU narrowed to its
unsplit CU, or where a CU narrowed to its split in the coded tree has a CU
record of its own or is missing from that list. It also fails a CTU that has a
CU record coded by the fallback and a clear fallback flag. The converse does
not hold, because a CU that took the fallback leaves no record when its
parent's unsplit side wins. The counters below then count the CUs of depth 0
to 2 in the coded tree, those that hold a CU record of their own size or
smaller.

========================  =====================================================
Counter                   CUs counted
========================  =====================================================
``narrow_split``          narrowed to the split, so the CU took its split alone
``narrow_fallback``       narrowed to the unsplit CU or left with both sides,
                          and coded by the fallback
``narrow_unsplit``        narrowed to the unsplit CU
``narrow_both``           CUs with both sides that kept both
``narrow64`` to           64x64, 32x32 and 16x16 CUs narrowed to either side
``narrow16``
``edge_cus``              CUs across the right or bottom picture edge
``margin_ties``           CUs with both sides whose rough costs meet exactly a
                          bound of the margin that can decide their choice
``split_held``            CUs with both sides whose rough costs point to the
                          split, kept because their parent has no 2Nx2N
                          hypothesis and their children explore their split
========================  =====================================================

The ``rough_split_`` tests hold these counts, and the block must match the
model bit for bit on them. A CU of depth ``d`` can be narrowed when
``DEPTH_MIN <= d < DEPTH_MAX`` and ``d <= 2``. It goes to its unsplit CU only
where its parent has a 2Nx2N hypothesis, and to its split only there or where
its children explore no split. The shallowest CU with a hypothesis, such as
the 64x64 CU, one at ``DEPTH_MIN`` or one whose parent crosses the picture
edge, is therefore never narrowed to its unsplit CU. It goes to its split only
when ``d + 1 >= min(DEPTH_MAX, 3)``, as in a range of two adjacent depths or
for the 16x16 CUs of {2,4}. Elsewhere it keeps its split side, and
``split_held`` counts it. For example, over the whole range the mid-grey CTU
of ``rough_split_depth04_mandel`` keeps both sides of its 64x64 CU, although
the rough costs point to the unsplit CU, and codes one 64x64 CU. The 32x32
CUs of {1,3} in ``rough_split_depth13_mandel`` keep their split side 75
times, and the 16x16 CUs of {2,4} in ``rough_split_depth24_saddle`` go to
their split 142 times and never to their unsplit CU.

A CU exactly on a bound of the margin is rare. A tie on a bound that cannot
decide the choice of its CU decides nothing, so it is not counted. Such bounds
are the unsplit bound of a CU whose parent has no 2Nx2N hypothesis and the
split bound of a CU that cannot go to its split. At the reset margin of 3 the
8-bit 200x120 fractal at QP 13 and a 200x120 window of the 10-bit fractal at
QP 21 have one each, and ``rough_split_edge_mandel`` and
``rough_split_back_to_back`` code both. ``rough_split_depth24_saddle`` has one
in its second picture and one in its fourth. The three tests hold
``margin_ties`` at 1.

The counts of each test are in ``dv/tests/cases/speculation_stripes.txt``,
``dv/tests/cases/search_paths.txt``,
``dv/tests/cases/chroma_after_luma.txt`` and
``dv/tests/cases/rough_split.txt``. The floors of the ``rough_split_`` tests
are about 75% of the model's counts in ``--model-only`` runs, and 1 where the
model counts one or two.

Seeds 104, 203 and 303 join ``random_mixed_*``, ``random_spec33_*`` and
``random_spec44_*``, and ``random_init_seed17`` (the stripes in {4,4} and
{3,3}) joins ``random_init_seed3``, ``11``. ``make perf`` gains
``random_long_stripes_seed903``, eight random pictures of the stripes in
{3,4} and {2,3}.

``make test-top-quick`` runs a short subset with one-CTU pictures for the
mutant runs.

``make perf`` runs the tests marked ``set=perf`` in the list, which are not
part of ``make test`` or CI because each simulates millions of cycles. They
are a 1920x1080 P010 mandelbrot picture at QP 27 (``edge_1080p_*``), the
whole 1280x720 gradients picture (``gradients_720p_*``, whose last CTU rows
stay in the list as ``gradients_720p_stripe_*``), the
target 1 run (``target_2160p_noise_p010_*``), a 3840x2160 P010 picture of
10-bit noise at QP 22 with the reset settings, whose cycles/CTU and period
must both be at most 3,000, a 3840x256 stripe of the same picture
(``target_stripe_*``), and eight longer random runs of 60 CTUs per picture.
``target_2160p_noise_depth34_*`` and ``target_2160p_mandel_depth34_*`` code
the same noise and a 3840x2160 fractal at QP 27 in {3,4} under the default
guard limits, at most 6,120,000 cycles from PUSH to the last beat (3,000 per
CTU), at an explicit 200-cycle latency and 10% stalls. The harness simulates about 7,500 cycles a second with the
checkers, so the 2160p picture will take about 14 minutes once it meets the
target. ``cycles_guard_noise_seed*`` and ``cycles_target_noise_seed*`` code
eight 256x128 pictures of seeded 10-bit noise in every two-depth range and the
reset range at the settings of the ``cycles_guard_*`` tests,
``cycles_period_noise_seed*_reset`` hold their reset-range periods to the
build before the rough split choice (see Measurements), and ``make perf`` also
runs the ``layout_*`` rows of the tpz_fetch list, the worst bases and
strides of a layout sweep at a 200-cycle latency.

Unit tests
----------

==========================  ==================================================
Test                        What it shows
==========================  ==================================================
``test-model``              the model's transforms, prediction, MPM and
                            quantization on hand-worked cases, the nominal
                            count and guard flags of hand-worked CTUs (the
                            specification's {3,4} example, a 64x64 CU in
                            {0,1}, a CTU at the picture edge, the range
                            {1,3} and NxN alone), the walk of a CTU narrowed
                            to the split at four pairs of limits, with CUs
                            that search both sides, take their split alone
                            at once and are refused, the specification's
                            stripes and a flat CTU, whose 64x64 CUs are
                            never narrowed, search both sides and win, the
                            refused guard limits, and its decode path
                            against its own encoder
``test-fetch``              AXI burst shapes, 4 KB splits, pair and merged
                            bursts, at most eight outstanding, padded slot
                            contents and downsampled copies, descriptors and
                            slot back-pressure
``test-rdo``                the lanes of tpz_rdo against the model's lane
                            job, listed below
``test-rmd``                the candidate store of whole pictures against the
                            model's rough search in the depth ranges {0,1}
                            to {3,4} and 0 to 4, both bit depths, strong
                            smoothing, 200x120 edges, a mixed quadrant, short
                            lists, reader stalls, reset in mid-picture,
                            one-CTU pictures with lists of one straight after
                            CTUs with narrowed CUs, and the cycles per CTU at
                            the largest caps, which must not change when
                            ``ROUGH_SPLIT`` is cleared
==========================  ==================================================

tpz_rdo unit tests
~~~~~~~~~~~~~~~~~~

``make test-rdo`` drives both lanes of tpz_rdo from ``dv/units/rdo/tb_rdo.cpp``
and checks every result against the model's lane job. A result is matched to
its job by ID, so results may come back in any order, and its SSE, rate, coded
block flag, bottom row and right column must all match. The testbench keeps its
own copy of each lane's scratch buffers and loop store, updated as results are
taken, and checks every final store word a commit writes against that copy.
The same testbench also runs against a behavioural stand-in
(``make test-rdo-standin``) that codes every job through the model and returns
chain blocks well ahead of background blocks. Every test passes there, which
shows that the testbench's own checks can be met.

Chain latency is counted from the first prediction beat, taken as the accept
cycle plus ``LaneFirstBeat``, to the cycle the result is valid. The limits are
28 cycles for 8x8, 64 for 16x16 and 210 for 32x32. A lane could meet them just
by taking the chain job late, so a latency test whose background block is
larger than the chain block also needs at least one chain result ahead of its
background block. A 4x4 loop job offered in time must have its first beat 9
cycles after that of the job it splices from, or one cycle after the loop job
its lane took before it. A job taken late because both loop queue entries of
its lane were held by jobs that started late themselves is reported but not
failed. ``tpz_rdo_chk`` checks the same bound on every loop job whose original
was in its lane's store when it was taken, and that a chain job is taken in
the cycle it is offered unless another chain job of its lane still has reads
marked where the new one would read or write, its contexts or prediction store
are full, or it waits for its cache half, its splice sources or a block whose
scratch words it could overtake.

The testbench never offers a job while an in-flight job of the other kind
(chain or background) on the same lane writes any of its scratch words in the
same buffer, because the two sets of writes could then land in either order.
The tree keeps such jobs apart too. The testbench takes
``--seed N`` to move every test to another seed, which is how we sweep beyond
the listed seeds.

======================================  =======================================
Test                                    What it checks
======================================  =======================================
``modes_sizes_bd8``,                    every component, size and mode at QP 0
``modes_sizes_bd10``                    to 51, with and without strong
                                        smoothing
``chroma_offsets``                      chroma jobs with Cb and Cr QP offsets
                                        from -12 to 12 and the 4:2:0 QP mapping
``levels_clip_bd10_qp0``                levels at the clipping limit from
                                        10-bit white, noise and checkerboard
                                        content at QP 0 with zero references
``both_lanes_random``,                  random jobs on both lanes with gaps and
``both_lanes_heavy_stall``              20% and 75% result stalls
``commit_regions``                      quadtrees of jobs that tile a region,
                                        committed as one region
``ctus_back_to_back``,                  12 CTUs whose fills overlap the jobs of
``ctus_no_overlap``                     the CTU before, and 6 CTUs without
                                        overlap
``latency_C_behind_B``                  chain latency of size C behind one
(12 tests)                              background block of size B, for 4x4 to
                                        32x32 pairs
``latency_8x8_behind_two_32x32``,       chain latency with two background
``latency_16x16_behind_two_32x32``,     blocks taken ahead of every chain job
``latency_32x32_behind_two_32x32``,
``latency_8x8_behind_two_16x16``,
``latency_32x32_behind_two_8x8``,
``latency_16x16_behind_32x32_and_8x8``
``out_of_order_bd8``,                   every pairing of background size (any
``out_of_order_bd10_stall``             component) and chain size on both
                                        lanes, both blocks committed, with 0%
                                        and 40% result stalls, and on each lane
                                        a chain result of 8x8 or more ahead of
                                        every larger background size
``chain_mix_stall``,                    runs of dependent chain jobs behind
``chain_mix_heavy_stall``               random background blocks and loop jobs,
                                        with 30% and 70% result stalls
``rate_4x4``, ``rate_8x8``,             back-to-back jobs of one size at a
``rate_16x16_chroma``,                  median of one beat of 16 samples per
``rate_32x32``                          cycle
``loop_units_bd8``,                     every 4x4 mode with each reference unit
``loop_units_bd10``                     spliced from either lane, every
                                        substitution pattern, chroma loop jobs
                                        and commits from loop slots
``loop_chain``                          a chain of 16 PUs as loop jobs, both
                                        branches on each lane, and its 9-cycle
                                        turn beside block-path jobs
``loop_chain_beside_chain_blocks``,     the same chain beside chain blocks and
``loop_chain_beside_chain_blocks_2``,   background blocks up to 32x32 on both
``loop_chain_beside_chain_blocks_3``    lanes, in three draws
``loop_chain_beside_traffic_bd10``,     the same chain with a block of 8x8 to
``loop_chain_beside_traffic_bd8``,      32x32 on each lane at every PU, chain
``loop_chain_beside_traffic_chains``    or background, of any component, and in
                                        the last also the chain blocks above
``loop_slots_high_bd8``,                all 16 slots of both lanes held at
``loop_slots_high_bd10``                once, splices and commits naming slots
                                        8 to 15 from either lane, and split
                                        trial groups in slots 8 to 11 of lane 1
                                        beside groups in slots 12 to 15 of lane
                                        0
``shared_cache``                        both lanes reading one cache half while
                                        the next CTU fills the other
``reset_mid_traffic``                   reset after 30 jobs, then the whole
                                        plan again
======================================  =======================================

Results
-------

The table below is the top-level list of a ``.ci/run`` on the current build
on eight cores, eight tests at a time with coverage counters, with the
default guard limits of 2,600 unless a picture names others (92 passed and 0
failed with the same-streams check of the two ``latency*`` tests, and 16 known
failures). Every test that compares streams is bit-exact with all three
invariants and the harness's own checks, every count stays within the
picture's GUARD_FALLBACK, and the two ``latency*`` tests give identical
streams. Fifteen cycle tests fail only their 3,000-cycle budgets, and
``cycles_period_mandel_depth12`` only the mean period of an earlier build.
All sixteen are listed as known failures. A dash means the test has no two CTUs of one
picture in a row.

===========================================  ======  ====  ======  ======  ===========
Test                                         Result  Wall  Cycles  Period      Nominal
                                                      (s)    /CTU             max/mean
===========================================  ======  ====  ======  ======  ===========
``one_ctu_p010_bd10_qp32``                   PASS      17  17,060       -  2,600/2,600
``one_ctu_planar8_bd8_qp22``                 PASS      18  18,366       -  2,600/2,600
``flat_p010_bd8_qp27``                       PASS      16  15,686       -  2,508/2,508
``two_wide_planar8_bd8_qp27``                PASS      24  12,326   7,175  2,596/2,596
``one_wide_p010_bd8_qp37``                   PASS      24  12,509   7,607  2,594/2,593
``mid_ctu_planar8_bd10_qp22``                PASS      44   6,975   5,357  2,598/2,065
``mid_ctu_p010_bd10_qp51``                   PASS      48   6,924   5,340  2,598/2,065
``noise_p010_bd10_qp22``                     PASS     104   6,903   6,508  2,600/2,445
``noise_planar8_bd8_qp0``                    PASS      16  17,657       -  2,432/2,432
``cellauto_planar8_bd8_stride4k``            PASS      30   9,765   6,817  2,544/2,460
``gradients_720p_stripe_p010_bd10_qp27``     PASS     116   4,961   4,626  2,432/1,624
``back_to_back``                             PASS      61   7,393   5,734  2,600/2,315
``one_ctu_pictures``                         PASS      31   8,296       -  2,600/2,514
``ring_reuse``                               PASS      44   7,300   5,229  2,600/2,238
``apb_errors``                               PASS      27   8,006       -  2,600/2,502
``apb_map``                                  PASS      15  12,506       -  2,600/2,554
``apb_read_noise``                           PASS      12   9,708       -  2,600/2,513
``latency20_seed1``                          PASS      36   6,939   5,777  2,598/2,242
``latency200_seed2``                         PASS      37   6,994   5,761  2,598/2,242
``reset_mid_traffic``                        PASS       2   7,623   5,283  2,600/2,124
``ring_full_one_ctu``                        PASS     183  16,181       -  2,600/2,510
``cycles_noise_depth34``                     KNOWN     18   5,402   4,350  2,596/2,596
``cycles_noise_depth23``                     KNOWN     32   8,561   7,598  2,590/2,590
``cycles_noise_depth12``                     KNOWN     24   7,078   6,131  2,564/2,564
``second_candidate_64x64``                   PASS      32   4,483   4,066  2,432/2,094
``flat_ties_mid``                            PASS      56   5,010   4,484  3,072/1,767
``noise_clip_planar8_bd10_qp22``             PASS      18   4,910   3,696  2,596/2,035
``edge_200x120_mandel_p010_bd10_qp32``       PASS      28   7,274   5,637  2,600/2,015
``edge_200x120_noise_planar8_bd8_qp22``      PASS      23   6,084   4,708  2,594/2,033
``edge_200x120_mid_p010_bd8_qp37``           PASS      18   4,444   3,668  2,596/2,035
``edge_1080p_stripe_mandel_p010_bd10_qp27``  PASS     212   7,108   6,905  2,600/2,520
``tu_split_on``                              PASS      19   5,390   4,356  2,176/1,611
``tu_split_off``                             PASS      14   4,107   3,057    1,312/950
``guard_not_reached``                        PASS      21  11,375   9,698  3,136/3,136
``guard_split_only``                         PASS      16   9,249   7,571  2,240/2,240
``guard_both``                               PASS      16   8,056   6,344  2,128/2,128
``search_settings_back_to_back``             PASS      57   4,927   3,931  3,072/1,901
``cycles_target_noise_reset``                KNOWN     29   8,196   6,769  2,432/2,432
``cycles_target_noise_depth34``              KNOWN     18   5,402   4,350  2,596/2,596
``cycles_target_noise_depth23``              KNOWN     29   8,561   7,598  2,590/2,590
``cycles_target_noise_depth12``              KNOWN     23   7,078   6,131  2,564/2,564
``cycles_period_noise_reset``                PASS      28   8,196   6,769  2,432/2,432
``other_rank_every_size``                    PASS      34   4,235   3,825  2,432/1,860
``chroma34_depth24``                         PASS      32  10,140   8,806  3,264/3,148
``unsplit_wins_depth01``                     PASS      38   5,175   4,679  2,432/2,432
``unsplit_wins_depth12``                     PASS      48   7,172   6,692  2,816/2,816
``loop_handover_depth24_mandel``             PASS      41  11,900  10,717  3,264/3,264
``loop_handover_whole_range_saddle``         PASS      56  16,895  15,459  6,556/6,556
``chroma_later_winner_every_size``           PASS      14   5,474   6,590  3,072/2,095
``chroma_nxn_derived_mode``                  PASS       9   9,028       -  3,072/3,072
``chroma_edges_p010_bd10_qp22``              PASS      24  13,687   9,256  6,556/4,249
``chroma_edges_planar8_bd8_qp32``            PASS      19  10,504   8,315  3,264/2,781
``rough_split_split_ripple``                 PASS      35   9,964   8,607  3,076/3,076
``rough_split_fallback_mandel``              PASS      52   6,998   6,150  2,184/2,168
``rough_split_unsplit_mandel``               PASS      38  10,846   9,600  4,354/3,510
``rough_split_margin0_mandel``               PASS      29   8,433   7,092  2,688/2,636
``rough_split_margin15_mandel``              PASS      55  15,984  14,774  6,360/5,884
``rough_split_off_on_saddle``                PASS      54   7,756   6,999  2,596/2,513
``rough_split_edge_mandel``                  PASS      73   6,652   5,525  2,600/2,018
``rough_split_depth04_mandel``               PASS      47  11,755  11,062  5,080/4,014
``rough_split_depth13_mandel``               PASS     108  10,366  10,122  5,200/3,720
``rough_split_depth24_saddle``               PASS     100   8,963   8,677  4,220/3,195
``rough_split_one_ctu``                      PASS      12  12,313       -  2,600/2,588
``rough_split_back_to_back``                 PASS      70   6,768   5,585  2,600/2,187
``guard_floor_limits``                       PASS      30   5,369   4,787  3,072/1,990
``cycles_guard_noise_depth34``               KNOWN     18   5,402   4,350  2,596/2,596
``cycles_guard_noise_depth23``               KNOWN     29   8,561   7,598  2,590/2,590
``cycles_guard_noise_depth12``               KNOWN     24   7,078   6,131  2,564/2,564
``cycles_guard_noise_depth01``               KNOWN     18   5,581   4,613  2,432/2,432
``cycles_guard_mandel_depth34``              KNOWN     21   5,330   4,266  2,596/2,596
``cycles_guard_mandel_depth23``              KNOWN     28   7,702   6,830  2,600/2,594
``cycles_guard_mandel_depth12``              KNOWN     24   6,966   6,061  2,564/2,256
``cycles_guard_mandel_depth01``              KNOWN     20   5,730   4,670  2,432/2,162
``cycles_period_mandel_depth23``             PASS      27   7,702   6,830  2,600/2,594
``cycles_period_mandel_depth12``             KNOWN     22   6,966   6,061  2,564/2,256
``cycles_period_mandel_depth01``             PASS      18   5,730   4,670  2,432/2,162
``random_mixed_seed101``                     PASS      16   5,469   4,145  3,072/2,181
``random_mixed_seed102``                     PASS      17   4,556   2,698  2,636/1,694
``random_mixed_seed103``                     PASS      20   5,399   3,322  3,136/2,482
``random_mixed_seed104``                     PASS      13   5,190   2,886  3,072/2,496
``random_spec33_seed201``                    PASS      15   4,310   3,002  3,072/2,160
``random_spec33_seed202``                    PASS      17   4,354   2,136  3,072/2,184
``random_spec33_seed203``                    PASS      14   4,132   1,784  2,596/1,742
``random_spec44_seed301``                    PASS      17   4,152   1,961  3,072/2,172
``random_spec44_seed302``                    PASS      17   4,920   3,549  3,072/2,640
``random_spec44_seed303``                    PASS      16   4,560   3,257  3,072/2,640
``random_flat_seed401``                      PASS      13   3,383   1,954  3,072/1,998
``random_flat_seed402``                      PASS      14   3,496   1,942  3,072/1,508
``tu_split_depth33_rdo2``                    PASS       5   9,929       -  3,072/3,072
``nxn_spec_stripes_p010_bd10_qp22``          PASS      15   7,540   5,743  3,072/3,072
``nxn_spec_stripes_planar8_bd8_qp37``        PASS      14   7,193   5,623  3,072/3,072
``nxn_only_stripes_p010_bd8_qp30``           PASS      12   6,194   4,723  3,072/3,072
``nxn_edge_stripes_planar8_bd10_qp45``       PASS      19   5,263   4,030  3,072/2,250
``nxn_guard_stripes_p010_bd10_qp27``         PASS      19   5,364   4,378  2,596/2,596
``split8_stripes_p010_bd10_qp27``            PASS      22  11,767  10,186  3,136/3,136
``split8_stripes_planar8_bd8_qp17``          PASS      13   6,496   5,255  3,072/3,072
``split8_rdo1_stripes_planar8_bd10_qp32``    PASS      20  11,071   9,601  3,136/3,136
``split8_stripes_p010_bd8_qp12``             PASS      11   6,744   5,295  3,072/3,072
``split8_off_stripes_p010_bd8_qp37``         PASS      16   9,066   7,434  2,240/2,240
``split8_off_stripes_planar8_bd10_qp22``     PASS      10   5,709   4,549  2,176/2,176
``speculation_one_ctu``                      PASS       9   8,688       -  3,072/3,072
``speculation_back_to_back``                 PASS      25   7,557   6,765  3,136/3,090
``random_stripes34_seed901``                 PASS      23   5,574   4,375  3,072/2,976
``random_stripes23_seed902``                 PASS      26   7,776   5,552  2,912/2,286
``random_init_seed3``                        PASS       8  17,060       -  2,600/2,600
``random_init_seed11``                       PASS       5  10,722       -  2,596/2,596
``random_init_seed17``                       PASS       7   7,516       -  3,072/3,072
===========================================  ======  ====  ======  ======  ===========

In the cycle tests the encoder's real cycles from a CTU's first job to its
last result are 1.8 to 3.2 times the nominal count of the same CTUs
(``tpz_tree_chk`` prints both in each log), so the nominal count does not
bound the real cycles yet.

``make perf`` ran ``edge_1080p_mandel_p010_bd10_qp27`` whole on the build
before this one in 1,013 seconds, bit-exact, at 6,668 cycles per CTU with a mean period
of 6,646 and a worst of 8,869 cycles, so it fails its budget alone. The 2160p
target picture ran whole on an earlier build, before the rework of the
encoder's schedule, bit-exact, at 8,050 cycles per CTU and 16,422,569 cycles
in all.

Planned tests
-------------

These need features that the current build does not have yet.

==========================  ==================================================
Test                        What it will show
==========================  ==================================================
early skip scale            the skip test on cost sets that differ only in
                            scale gives the same decision
boundary idle               lane idle at picture boundaries, between smooth
                            pictures and for one-CTU-wide 8-bit pictures
                            packed and with a 4 KB stride
row QP                      early, on-time, late, out-of-order and
                            queued-picture updates, and updates across an
                            abort
abort                       abort at every stage, during an abort, with a
                            PUSH, and with one stream's packet finished and
                            the other's open, then a bit-exact picture
nominal against cycles      the nominal count of each CTU never below its
                            measured cycles, once the schedule meets it
==========================  ==================================================
