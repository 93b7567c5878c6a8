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
``--ctu-budget`` one whose cycles/CTU is. The summary also gives the worst
steady-state period, the longest interval between two packet ends within a
picture, and the CTU where it occurred. Target 1 of the requirements is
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
``cycles_target_noise_*``               target 1 at an explicit 200-cycle
                                        latency and 10% stalls, reset settings
                                        and the three ranges, cycles/CTU and
                                        period held to 3,000
``random_mixed_*``,                     random settings, sizes and formats
``random_spec33_*``,                    (see below), the next three pinned to
``random_spec44_*``, ``random_flat_*``  depth 3 or 4 with the transform split,
                                        or on flat content
``tu_split_depth33_rdo2``               8x8 CUs trying the 4x4 transform split
                                        with two candidates, so the next CU is
                                        issued from the first-ranked candidate
                                        and again when the other one wins
``random_init_seed3``, ``11``           other random initial states, for state
                                        that reset leaves alone
======================================  =======================================

``--random SEED`` draws, for each of a few pictures, a window of one
``--source`` picture in steps of 8, its format, bit depth, QP, chroma offsets,
table bank and every search setting. The guard levels are drawn as never
reached, at their reset values, the split level alone, or both between 100 and
3,000 cycles, so both levels also trip in mid-CTU. A source can pin settings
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

``make test-top-quick`` runs a short subset with one-CTU pictures for the
mutant runs.

``make perf`` runs the tests marked ``set=perf`` in the list, which are not
part of ``make test`` or CI because each simulates millions of cycles. They
are a 1920x1080 P010 mandelbrot picture at QP 27 (``edge_1080p_*``), the
target 1 run (``target_2160p_*``), a 3840x2160 P010 picture of 10-bit noise at
QP 22 with the reset settings, whose cycles/CTU and period must both be at
most 3,000, a 3840x256 stripe of the same picture (``target_stripe_*``), and
eight longer random runs of 60 CTUs per picture. The harness simulates about 7,500 cycles a second with the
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
                            of each size behind a background block of each
                            size, random gaps, back-pressure and reset in
                            mid-traffic, loop jobs of every 4x4 mode with
                            each reference unit spliced from either lane and
                            substituted in the lane, commits from loop
                            slots, a PU chain of loop jobs with its 9-cycle
                            turn (the first beat taken as the result cycle
                            less ``LaneLatency4x4`` where the result port was
                            free), and jobs of one cache half while the next
                            CTU fills the other
``test-rmd``                the candidate store of whole pictures against the
                            model's rough search in the depth ranges {0,1}
                            to {3,4} and 0 to 4, both bit depths, strong
                            smoothing, 200x120 edges, a mixed quadrant, short
                            lists, reader stalls, reset in mid-picture, and
                            the cycles per CTU at the largest caps
==========================  ==================================================

Results
-------

The table below is a run of ``make test-top`` on the current build, on eight
cores with six tests at a time. Every test that compares streams is
bit-exact with all three invariants and the harness's own checks, and the two
``latency*`` tests give identical streams. The seven ``cycles_*`` tests fail
only their 3,000-cycle budgets and are listed as known failures. A dash means
the test has no two CTUs of one picture in a row.

=======================================  ======  =====  ======  ======  =============
Test                                     Result   Wall  Cycles  Period  Nominal
                                                   (s)    /CTU          max/mean
=======================================  ======  =====  ======  ======  =============
``one_ctu_p010_bd10_qp32``               PASS        4  17,348       -  3,987/3,987
``one_ctu_planar8_bd8_qp22``             PASS        4  18,419       -  3,987/3,987
``flat_p010_bd8_qp27``                   PASS        4  16,799       -  3,987/3,987
``two_wide_planar8_bd8_qp27``            PASS        6  11,756   6,805  3,987/3,987
``one_wide_p010_bd8_qp37``               PASS        6  12,208   7,426  3,987/3,987
``mid_ctu_planar8_bd10_qp22``            PASS       14   7,016   5,375  3,987/3,346
``mid_ctu_p010_bd10_qp51``               PASS       14   7,094   5,500  3,987/3,346
``noise_p010_bd10_qp22``                 PASS       46   6,817   6,415  3,987/3,675
``noise_planar8_bd8_qp0``                PASS        5  17,625       -  3,987/3,987
``cellauto_planar8_bd8_stride4k``        PASS        9   9,756   6,704  3,987/3,987
``gradients_720p_p010_bd10_qp27``        PASS      361   6,614   6,564  3,987/3,860
``back_to_back``                         PASS       27   7,281   5,732  3,987/3,666
``one_ctu_pictures``                     PASS       16   8,277       -  3,987/3,987
``ring_reuse``                           PASS       23   7,364   5,422  3,987/3,592
``apb_errors``                           PASS       16   8,059       -  3,987/3,987
``latency20_seed1``                      PASS       18   6,839   5,750  3,987/3,559
``latency200_seed2``                     PASS       18   6,893   5,730  3,987/3,559
``reset_mid_traffic``                    PASS       16   7,603   5,415  3,987/3,417
``ring_full_one_ctu``                    PASS       77  16,263       -  3,987/3,987
``cycles_noise_depth34``                 KNOWN      14   7,891   6,860  4,633/4,633
``cycles_noise_depth23``                 KNOWN      14   8,259   7,278  3,764/3,764
``cycles_noise_depth12``                 KNOWN      12   6,774   5,834  3,202/3,202
``second_candidate_64x64``               PASS       24   6,042   5,545  3,010/3,010
``flat_ties_mid``                        PASS       31   5,456   4,776  4,160/2,551
``noise_clip_planar8_bd10_qp22``         PASS       13   6,434   5,059  4,633/3,544
``edge_200x120_mandel_p010_bd10_qp32``   PASS       13   7,035   5,354  3,987/3,158
``edge_200x120_noise_planar8_bd8_qp22``  PASS       12   6,890   5,481  3,964/2,990
``edge_200x120_mid_p010_bd8_qp37``       PASS       10   5,981   5,127  3,284/2,421
``tu_split_on``                          PASS       12   6,142   5,011  3,202/2,431
``tu_split_off``                         PASS        9   5,061   3,913  2,880/2,005
``guard_not_reached``                    PASS       14  16,028  14,322  6,080/6,080
``guard_split_only``                     PASS       10  12,318  10,588  4,814/4,814
``guard_both``                           PASS        4   4,585   2,868  2,114/2,114
``search_settings_back_to_back``         PASS       32   5,558   4,425  4,633/2,816
``cycles_target_noise_reset``            KNOWN      14   8,210   6,761  3,987/3,987
``cycles_target_noise_depth34``          KNOWN      13   7,891   6,860  4,633/4,633
``cycles_target_noise_depth23``          KNOWN      16   8,259   7,278  3,764/3,764
``cycles_target_noise_depth12``          KNOWN      11   6,774   5,834  3,202/3,202
``random_mixed_seed101``                 PASS       10   7,498   5,785  4,736/3,623
``random_mixed_seed102``                 PASS       10   6,244   4,079  5,952/2,969
``random_mixed_seed103``                 PASS       12   6,741   4,303  6,080/3,589
``random_spec33_seed201``                PASS       10   6,375   4,876  3,392/2,502
``random_spec33_seed202``                PASS       12   6,135   3,508  3,392/2,412
``random_spec44_seed301``                PASS       11   5,926   3,294  4,160/2,941
``random_spec44_seed302``                PASS       10   7,034   5,409  4,160/3,575
``random_flat_seed401``                  PASS        8   5,020   3,088  4,160/2,706
``random_flat_seed402``                  PASS        7   4,433   2,571  4,160/1,993
``tu_split_depth33_rdo2``                PASS        3  13,417       -  3,392/3,392
``random_init_seed3``                    PASS        4  17,348       -  3,987/3,987
``random_init_seed11``                   PASS        3  13,470       -  3,284/3,284
=======================================  ======  =====  ======  ======  =============

In the cycle tests the measured period is 1.5 to 2 times the nominal count of
the same CTUs, so the nominal count does not bound the real cycles yet.

``make perf`` ran ``edge_1080p_mandel_p010_bd10_qp27`` whole on the current
build in 941 seconds, bit-exact, at 6,920 cycles per CTU with a mean period of
6,896 and a worst of 8,601 cycles, so it fails its budget alone. The 2160p
target picture ran whole on the build before the rework of the encoder's
schedule, bit-exact, at 8,050 cycles per CTU and 16,422,569 cycles in all.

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
