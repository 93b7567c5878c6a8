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
* the search registers read their reset values after reset

The harness also rebuilds the luma mode of every PU from the CU records with
the MPM rules, which some tests below use.

Every picture is pushed with all four search registers written. A picture
option sets a field, and every other field keeps its reset value, for example
``depth=3-4``, ``tu_split=0``, ``strong_smooth=1``, ``rmd_cap=10,8,6,4,2``,
``rdo_count=1``, ``guard_split=300`` or ``guard_fallback=65535``. A list of one
value sets every depth.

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

``--period-budget`` fails a test whose period is above the budget, and
``--ctu-budget`` one whose cycles/CTU is. Target 1 of the requirements is
3,000 cycles per CTU for a whole 2160p picture at a 200-cycle latency and 10%
stalls on both streams.

Top-level tests
---------------

The pictures come from ffmpeg's lavfi sources (``dv/scripts/gen_pictures.sh``).
``mid`` is flat at 512 in 10 bits and 128 in 8 bits, which is the value every
reference takes when no neighbour is available. ``ramp``, ``saddle`` and
``ripple`` are smooth luma around that level (a shallow diagonal ramp,
``512 + x * y / 64`` and ``512 + 30 * sin(x / 4 + y / 8)``).

======================================  =======================================
Test                                    What it shows
======================================  =======================================
``one_ctu_*``, ``flat_*``,              the tests of the first build with their
``two_wide_*``, ``mid_ctu_*``,          pictures and settings, now coded by the
``noise_*``, ``cellauto_*``,            full search with the reset settings
``gradients_720p_*``
``back_to_back``, ``ring_reuse``,       back-to-back pictures changing size,
``one_ctu_pictures``                    format, bit depth, QP, offsets and bank
``apb_errors``                          every PUSH refusal reason, including
                                        each out-of-range search setting,
                                        unmapped accesses and W1C writes
                                        meeting a release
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
``guard_split_only``, ``guard_both``    exactly none, the split level alone,
                                        and both
``search_settings_back_to_back``        pictures that change the depth range,
                                        caps, RDO counts, strong smoothing,
                                        transform split and guard levels
======================================  =======================================

On flat mid-level content every mode predicts the source exactly, so the
decisions rest on the rates and the fixed order of the specification. Every
candidate list then starts with planar and DC in some order, a split only adds
rate and the derived chroma mode is the cheapest. ``--expect-flat`` checks
that every CU is the largest that fits at its position, 2Nx2N (NxN when
``DEPTH_MIN`` is 4), coded as planar or DC through an MPM, with chroma index 4
and no residual. Below QP 22 the two chroma mode costs can round to the same
``J``, and index 0 then wins, so the flat test stays at QP 22 and above.

``make test-top-quick`` runs a short subset with one-CTU pictures for the
mutant runs.

``make perf`` runs the tests marked ``set=perf`` in the list, which are not
part of ``make test`` or CI because each simulates millions of cycles. They
are a 1920x1080 P010 mandelbrot picture at QP 27 (``edge_1080p_*``) and the
target 1 run (``target_2160p_*``), a 3840x2160 P010 picture of 10-bit noise at
QP 22 with the reset settings, whose cycles/CTU and period must both be at
most 3,000. The harness simulates about 7,500 cycles a second with the
checkers, so the 2160p picture will take about 14 minutes once it meets the
target.

Unit tests
----------

==========================  ==================================================
Test                        What it shows
==========================  ==================================================
``test-model``              the model's transforms, prediction, MPM and
                            quantization on hand-worked cases, and its decode
                            path against its own encoder
``test-fetch``              AXI burst shapes, 4 KB splits, pair and merged
                            bursts, at most eight outstanding, padded slot
                            contents and downsampled copies, descriptors and
                            slot back-pressure
``test-rdo``                every block size, all 35 modes, QP 0 to 51 at
                            both bit depths and chroma offsets against the
                            model's lane job, the committed final-store
                            words, both lanes at once, results matched by ID,
                            commits in order, issue rate, the chain latency
                            of each size behind a background block, random
                            gaps, back-pressure and reset in mid-traffic
``test-rmd``                the candidate store of whole pictures against the
                            model's rough search in the depth ranges {0,1}
                            to {3,4} and 0 to 4, both bit depths, strong
                            smoothing, 200x120 edges, a mixed quadrant, short
                            lists, reader stalls, reset in mid-picture, and
                            the cycles per CTU at the largest caps
==========================  ==================================================

Results
-------

The table below is the run of ``make test-top`` inside one ``.ci/run`` on
eight cores, with the whole design. Every test that compares streams is
bit-exact with all three invariants and the harness's own checks. The three
``cycles_noise_*`` tests fail only their 3,000-cycle period budget and are
listed as known failures. A dash means the test has no two CTUs of one
picture in a row.

=======================================  ======  =====  ======  ======  ===========
Test                                     Result  Wall   Cycles  Period  Nominal
                                                 (s)    /CTU            max/mean
=======================================  ======  =====  ======  ======  ===========
``one_ctu_p010_bd10_qp32``               PASS       4  19,128       -  3,987/3,987
``one_ctu_planar8_bd8_qp22``             PASS       5  20,219       -  3,987/3,987
``flat_p010_bd8_qp27``                   PASS       4  19,142       -  3,987/3,987
``two_wide_planar8_bd8_qp27``            PASS       4  13,264   7,827  3,987/3,987
``one_wide_p010_bd8_qp37``               PASS       7  13,518   8,259  3,987/3,987
``mid_ctu_planar8_bd10_qp22``            PASS      12   8,308   6,562  3,987/3,346
``mid_ctu_p010_bd10_qp51``               PASS      14   8,312   6,591  3,987/3,346
``noise_p010_bd10_qp22``                 PASS      41   8,001   7,570  3,987/3,675
``noise_planar8_bd8_qp0``                PASS       5  19,402       -  3,987/3,987
``cellauto_planar8_bd8_stride4k``        PASS       7  11,345   8,147  3,987/3,987
``gradients_720p_p010_bd10_qp27``        PASS     304   7,908   7,856  3,987/3,860
``back_to_back``                         PASS      23   8,462   6,865  3,987/3,666
``one_ctu_pictures``                     PASS      14   9,549       -  3,987/3,987
``ring_reuse``                           PASS      20   8,547   6,580  3,987/3,592
``apb_errors``                           PASS      14   9,352       -  3,987/3,987
``latency20_seed1``                      PASS      15   8,018   6,876  3,987/3,559
``latency200_seed2``                     PASS      15   8,072   6,863  3,987/3,559
``reset_mid_traffic``                    PASS      15   8,825   6,573  3,987/3,417
``ring_full_one_ctu``                    PASS      58  16,350       -  3,987/3,987
``cycles_noise_depth34``                 FAIL      15  11,051   9,906  4,633/4,633
``cycles_noise_depth23``                 FAIL      14  10,445   9,464  3,764/3,764
``cycles_noise_depth12``                 FAIL      10   7,224   6,289  3,202/3,202
``second_candidate_64x64``               PASS      21   6,293   5,805  3,010/3,010
``flat_ties_mid``                        PASS      28   6,651   5,781  4,160/2,551
``noise_clip_planar8_bd10_qp22``         PASS      13   8,811   7,251  4,633/3,544
``edge_200x120_mandel_p010_bd10_qp32``   PASS      12   8,276   6,521  3,987/3,158
``edge_200x120_noise_planar8_bd8_qp22``  PASS      13   8,230   6,802  3,964/2,990
``edge_200x120_mid_p010_bd8_qp37``       PASS      13   8,859   7,869  3,284/2,421
``tu_split_on``                          PASS       9   6,467   5,345  3,202/2,431
``tu_split_off``                         PASS       7   5,296   4,128  2,880/2,005
``guard_not_reached``                    PASS      13  19,452  17,743  6,080/6,080
``guard_split_only``                     PASS      10  14,146  12,413  4,814/4,814
``guard_both``                           PASS       4   5,672   3,950  2,114/2,114
``search_settings_back_to_back``         PASS      30   7,087   5,860  4,633/2,816
=======================================  ======  =====  ======  ======  ===========

In every test the measured period is about two times the nominal count of
the same CTUs, so the nominal count does not bound the real cycles yet.

``make perf`` was run on the earlier build, with the checkers, but not to the
end. ``edge_1080p_mandel_p010_bd10_qp27`` ran whole in 674 seconds and was
bit-exact, with a period of 9,895 cycles, so it failed only its budget. The
2160p picture was stopped after 408 of its 2,040 CTUs and 551 seconds, still
bit-exact, at 9,445 cycles per CTU, about three times target 1.

Planned tests
-------------

These need features that the current build does not have yet.

==========================  ==================================================
Test                        What it will show
==========================  ==================================================
quality                     the total J of each picture against the model's
                            exhaustive search, which includes the mixed
                            quadrant of design review finding 11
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
