Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan, a second reading of the plan added five cases, the
review of the first landed lanes five more, the review of the first
full-search build eleven, the review of the rough split choice nine, and the
review of its rework nine, and the review of the narrowing of the shallowest
CUs five.
Each row gives the failing case, its severity, the fix now in the
specification or the reason for none, and the test or run that covers it.
"Planned" names a test in the test plan that the current build cannot run yet,
because the feature it exercises is not built.

Review of the plan
------------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A CU that crosses the bottom or right picture edge must be split, but
       a flat padded region could be given a depth range with no legal CU
       (2160-row pictures, 1920x1080)
     - serious
     - tpz_pre clamps each region's range to the shallowest CU that fits in
       the picture and marks outside regions empty, tpz_rmd skips PUs that
       cross the edge
     - ``make test``: pictures ending mid-CTU (208x112) and 8 samples into a
       CTU (``edge_200x120_*``), bit-exact; ``make perf`` has the 1920x1080
       picture. Edge clamping of tpz_pre's ranges waits until they are used
   * - 2
     - The rough search read the above line while the encoder wrote it, so
       its results followed stream stalls
     - serious
     - tpz_rmd is open-loop, with its own original above line and left
       column written in its own CTU order
     - ``make test``: the same pictures under two stall seeds and two read
       latencies give identical streams, and one- and two-CTU-wide pictures
   * - 3
     - The row-QP queue could not tell an early update from a late one, and
       a reused picture ID picked up an old update
     - serious
     - unique picture IDs among live entries, head-only processing with wait,
       apply and drop rules, abort empties the queue
     - planned: row-QP directed test
   * - 4
     - Abort had no defined end for ring entries, bank locks or PUSH, so a
       second abort leaked entries
     - serious
     - abort is a state of tpz_ctl, PUSH refused and repeated abort ignored
       until abort-done, everything cleared at abort-done
     - planned: abort at every stage
   * - 5
     - One-CTU-wide 8-bit planar pictures need 128 bursts per CTU, 3,264
       cycles at 200-cycle latency, longer than the CTU period
     - serious
     - contiguous rows are merged into longer bursts; with a 4 KB stride no
       schedule within eight outstanding bursts meets the boundary target,
       so the case is measured and listed as a known limit
     - planned: boundary-idle measurement with packed and 4 KB-stride
       pictures
   * - 6
     - An eight-entry ring left room for only two queued pictures while six
       one-CTU pictures were in flight
     - minor
     - ten-entry ring with a 4-bit tag, and a picture is committed only
       while fewer than six are in flight, because the pipeline's stores can
       hold seven one-CTU pictures under stream back-pressure
     - ``make test``: ring_full_one_ctu fills the ring with six pictures in
       flight and four queued, and ``make formal`` proves the commit rule
   * - 7
     - The 4x4 loop could not close in 9 cycles with the mode decision inside
       it, and the cycle guard could not see chain time
     - serious
     - the next PU is predicted from both reconstructions of the current one,
       two loop contexts, and the guard counts nominal elapsed time
     - ``make test``: cycles per CTU on 10-bit noise at QP 22 and the
       nominal count of every CTU (``cycles_noise_*``, over budget and
       listed); the closed 4x4 loop, the nominal count staying above
       measured cycles and synthesis of tpz_rdo are not done yet
   * - 8
     - There was no storage for a second 64x64 candidate
     - serious
     - RDO counts capped in hardware; the second 64x64 candidate is kept in a
       lane's second scratch buffer
     - ``make test``: ``second_candidate_64x64``, pictures in {0,1} where the
       second 64x64 candidate wins, bit-exact
   * - 9
     - A single-port source slot cannot feed two lanes
     - serious
     - a multi-banked original cache in tpz_rdo holding two whole CTUs
     - ``make test`` runs both lanes from the cache and measures cycles per
       CTU on noise
   * - 10
     - The rough-search list length was unbounded, up to 3,072 cycles per
       CTU
     - serious
     - at most ten candidates per PU and references prepared in the previous
       PU's shadow
     - ``make test-rmd``: ``cycles_full_caps`` and the ``depth_*`` tests
       report cycles per CTU, 3,834 in {3,4}, over the budget and listed

Second reading of the plan
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 11
     - With angular seeds such as 10 and 26, neighbour modes were added only
       up to the RDO count, so planar, DC and half the angular modes were
       never scored in a mixed quadrant
     - serious
     - the list always holds planar and DC, the shallowest depth adds a
       spread of angular modes, and neighbour modes fill the list up to its
       cap (algorithm specification, Search, Rough search)
     - ``make test-rmd``: ``mixed_quadrants`` bit-exact with the model;
       ``make quality`` compares the total J with the model's exhaustive
       search, which target 3 still misses (README, Known issues)
   * - 12
     - The 4x4 transform split of an 8x8 CU after its 2Nx2N decision took 51
       cycles against a 37-cycle CU slot, 3,264 cycles for a CTU of 8x8 CUs
     - serious
     - no 4x4 transform split of 2Nx2N where NxN is tried, and the split of
       the first-ranked candidate starts with the unsplit candidates
       elsewhere (Search, Encoder decisions)
     - ``make test``: ``cycles_noise_depth34`` and ``23`` on 10-bit noise,
       over budget and listed
   * - 13
     - The early RDO skip compared the variance with the mean, so it depended
       on the scale of the costs (1000, 1100, 1200 dropped a candidate while
       10, 11, 12 did not)
     - serious
     - the right-hand side is ``alpha^2 * sum(R)^2`` (Search, Early RDO skip)
     - planned: directed skip test with scaled cost sets
   * - 14
     - Between two pictures of large CUs the rough search cannot run ahead of
       the encoder, so the lanes idle about 980 cycles at the boundary
     - serious
     - half SATD for 64x64 and 32x32 PUs (Search, Rough search)
     - planned: boundary-idle measurement between smooth pictures
   * - 15
     - After an abort near a picture's end the syntax stream could not show
       whether that picture was complete
     - serious
     - the abort beat names the oldest unreleased picture, which it cancels
       with every later one (algorithm specification, Abort beat)
     - planned: abort with one stream finished and the other open

Review of the first landed lanes
--------------------------------

The lanes of the first build had one latency for every block size. Working the
schedule through with that build found the cases below, and the architecture
now states a lane latency per block size.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 16
     - An 8x8 block took 78 cycles, as long as a 16x16 block, so a CTU of 64
       dependent 8x8 CUs needed over 5,000 cycles
     - serious
     - the lane latency of a chain job scales with its size (8x8 at most 28,
       16x16 at most 64, 32x32 at most 210 cycles) and the next dependent
       job is issued within 2 cycles
     - ``make test-rdo`` checks each latency from the first prediction beat
       with one or two background blocks of each size on the lane, and every
       size meets its limit (28, 64 and 210 cycles); ``tpz_tree_chk`` asserts
       the 2-cycle issue of every job that waited for a result; ``make
       test-top`` reports the CTU period in ranges {3,4}, {2,3} and {1,2},
       still over budget and listed as known failures
   * - 17
     - Once latency scales with size, a large background block holds a
       small chain block behind it in the same lane, and an 8x8 candidate
       stretches the 9-cycle 4x4 loop
     - serious
     - 4x4 blocks take a one-beat path without a transposer, the block
       path's transposers are double-buffered with chain jobs read out first,
       and results return by job ID out of issue order
     - ``make test-rdo`` runs PU chains of loop jobs beside block-path jobs
       and measures the 9-cycle turn (``loop_chain*``, one of them a known
       failure by one cycle), and puts chain jobs behind background blocks of
       every size with results checked by ID (``out_of_order_*``,
       ``latency_*``); ``make test-top`` reports the CTU period in {3,4} over
       budget
   * - 18
     - Starting the next 8x8 CU from the first-ranked candidate's
       reconstruction helps only where that candidate wins, so a CTU where
       every first-ranked candidate loses stays at 2,944 cycles
     - serious
     - the first guard level stops transform split trials past its limit and
       the second level keeps the full fallback
     - ``make test-top``: guard tests with small limits, and the nominal
       count of every CTU checked bit for bit against the model
   * - 19
     - A second RQT level has no budget row: a 16x16 CU trying four 4x4
       blocks under each 8x8 node takes 2,912 cycles in range {1,2}
     - serious
     - the RQT goes at most one level below the CU's largest legal
       transform block, and its cost in J is measured against the exhaustive
       search
     - ``make test-top`` checks the one-level RQT bit for bit; ``make
       quality`` measures the J against the exhaustive search with the full
       RQT, and ``make quality-tool`` with every CU admitted
   * - 20
     - The 16x16 chain figure left out the issue between dependent blocks,
       1,888 cycles against a true 2,016, so nominal costs taken from it
       read below real time
     - minor
     - every nominal cost is latency plus issue per dependent job
       (algorithm specification, Nominal count and cycle guard)
     - the nominal count is checked against the model in every top-level
       test; the assertion in tpz_tree's checker against measured cycles is
       switched off, because real cycles are 1.8 to 3.2 times the count

Review of the first full-search build
-------------------------------------

The first build of the full search was bit-exact but ran at about twice its
period. Reading its RTL and its traced runs against the schedule found the
cases below. Each changed the architecture, and most changed the nominal
count of the specification.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 21
     - The walk evaluated a CU's unsplit hypotheses only after its children,
       so the two chains added up: 5,806 cycles per CTU in range {2,3} and
       4,901 in {1,2} on 10-bit noise at QP 22
     - serious
     - two evaluation contexts, the parent's unsplit hypotheses beside its
       children's subtree, the split comparison waiting for both; the count
       charges the longer of the two
     - planned: the two contexts are not built yet; ``make test-top`` runs
       ``cycles_guard_noise_*`` and ``cycles_guard_mandel_*`` in every
       two-depth range as known failures of their budget
   * - 22
     - Chroma ran after the luma decision in two groups, so an 8x8 CU in
       range {3,4} took about 150 cycles, 135 of them chroma, against 41
     - serious
     - chroma starts with its hypothesis' luma; chroma blocks of 4x4 and 8x8
       run every distinct mode from the CU's start, larger ones the
       first-ranked mode's five and the winner's new modes after the decision
     - 8x8 CUs run every distinct chroma mode from the CU's start on the
       loop path and pick it after each hypothesis' luma decision. With the
       walk now ahead of the evaluation, ``cycles_guard_noise_depth34`` went
       from 6,415 to 4,703 cycles per CTU (``make test-top``). Larger CUs are
       planned. ``other_rank_every_size``,
       where a candidate other than the first-ranked wins at every CU size,
       is bit-exact, and the ``chroma_*`` tests hold chroma modes that only
       the winner allows
   * - 23
     - The nominal count read 1.3 to 1.7 times below the real cycles, so the
       guard bounded nothing and its check was off
     - serious
     - every cost derived from the schedule as scheduled, with a chain part
       and a lane-beat part (algorithm specification, Nominal count and
       cycle guard)
     - the count of every CTU is checked bit for bit against the model in
       every top-level test; the nominal check of ``tpz_tree_chk`` against
       real cycles is planned and stays off while real cycles are 1.8 to 3.2
       times the count
   * - 24
     - A fixed fallback limit does not bound the CTU, because the fallbacks
       of the rest of the CTU still add up after it: range {3,4} ended at a
       count of 4,633 with both limits reached
     - serious
     - work is admitted only while the count, its cost and the reserve of
       the rest of the CTU stay within the limit
     - ``make test-model`` works the {3,4} example of the specification;
       ``make test-top`` checks every CTU's count against GUARD_FALLBACK and
       against the model
   * - 25
     - A loop job borrowed the other lane's cache port, so the 4x4 loop
       slipped by up to 64 cycles when both lanes predicted blocks
     - serious
     - the loop path reads a small original store of its own, loaded ahead
       for the CU being coded
     - ``make test-rdo``: the loop turn asserted in ``tpz_rdo_chk`` on every
       loop job whose original is in the loop path's store when the lane
       takes it, with block traffic on both lanes
       (``loop_chain_beside_traffic_*``)
   * - 26
     - The loop turn is 10 cycles, not 9, when the second-issued branch wins
     - minor
     - budgets and the count use 10; the next 8x8 CU is no longer issued
       from the first-ranked candidate's reconstruction, because the guard
       bounds the case it served
     - ``make test-rdo``: loop chains with each branch winning
   * - 27
     - Chroma compared as results returned kept a mode that the winning luma
       mode makes illegal, and never ran mode 34 where the winner makes it
       legal
     - serious
     - the J of every chroma mode is kept and the mode is chosen after the
       luma decision among the winner's legal modes
     - ``other_rank_every_size``; ``chroma34_depth24``, where mode 34 wins
       behind a luma winner in planar, 26, 10 or DC;
       ``chroma_later_winner_every_size``, ``chroma_nxn_derived_mode`` and
       ``chroma_edges_*``, where the chosen chroma mode is legal only for a
       later luma winner or for the NxN PU 0 mode, also at picture edges
   * - 28
     - The count fell below real time where the 4x4 loop hands over to work
       that waits for the 2Nx2N/NxN decision
     - serious
     - an exit cost of 8 cycles in every CU with an NxN hypothesis and in
       the lowest legal fallback limit
     - ``loop_handover_depth24_mandel`` and
       ``loop_handover_whole_range_saddle``, bit-exact with the count checked
       against the model; the nominal check against real cycles is planned
   * - 29
     - One best and current pair per lane cannot hold two contexts and their
       chroma, and a 64x64 split trial had no buffer
     - serious
     - scratch per context and component, and the transform split of a
       64x64 candidate decided per 32x32 node
     - ``unsplit_wins_depth01`` and ``unsplit_wins_depth12``, where the
       parent wins, bit-exact on the serial walk; the per-context scratch is
       planned
   * - 30
     - The chroma re-run after a luma decision sat on the chain uncharged
     - serious
     - chroma up to 8x8 blocks runs every mode up front, and the re-run of
       larger chroma is charged as always taken
     - the count of ``cycles_guard_*_depth12`` and ``cycles_guard_*_depth01``
       checked against the model; the nominal check is planned
   * - 31
     - Limit registers could be set so that the guard cannot hold the count
       at the limit
     - serious
     - PUSH is refused when GUARD_SPLIT is above GUARD_FALLBACK or
       GUARD_FALLBACK is below the largest reserve of a CTU plus the exit
       cost
     - ``apb_errors`` and ``guard_floor_limits``: refusals of both settings
       and PUSHes at the lowest legal limits

Review of the rough split choice
--------------------------------

Row 32 is the case that led to the choice, and rows 33 to 40 come from its
review.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 32
     - At the reset limits the walk admits the 64x64 CU and the first 32x32
       quadrant with both sides of every split, and the other three quadrants
       of a detailed CTU take the fallback, so the total J is 1.8 to 3.0
       times that of the exhaustive search on the fractal and on flat 8x8
       blocks
     - serious
     - the rough split choice narrows each CU of depth 0 to 2 to its split,
       its unsplit hypothesis or both, from the rough tree costs of its CTU,
       under ``ROUGH_SPLIT`` and ``SPLIT_MARGIN``. The target is still
       missed (see the README)
     - ``make quality``, the ``rough_split_*`` tests and the rmd unit rows
       that compare every choice with the model
   * - 33
     - The microarchitecture added ``H`` to the children's rest of a CU
       narrowed to its split, so in a {0,4} CTU at the lowest legal limits
       an 8x8 CU would take the fallback where the specification admits it
     - serious
     - ``H`` is added only where the CU codes an unsplit hypothesis
     - ``rough_split_fallback_mandel`` at limits of 2,184, bit-exact with
       its counts and flags checked against the model
   * - 34
     - The cost and counting sentences read two ways for a CU narrowed to its
       split (``U`` added or not, the transform split tried and its flag set
       or not)
     - serious
     - such a CU has an admission step of its own, costed at ``Rc`` and
       ``Rv``, adds nothing and sets no flag
     - the model self-test of a {1,3} checkerboard CTU (counts and flags by
       hand), ``rough_split_depth13_mandel`` and ``rough_split_depth24_saddle``
   * - 35
     - ``T`` of an 8x8 CU with both hypotheses matched two rules, which give
       opposite choices for a 16x16 parent with ``own = 1,000``, 8x8 costs of
       300 and NxN sums of 200
     - serious
     - the first rule covers a CU with a 2Nx2N hypothesis alone
     - model self-test against a second implementation of ``T`` over every
       depth range, and the rmd unit rows
   * - 36
     - With the choice on at reset, tests whose floors count CUs that win
       unsplit, or later chroma modes, fall below them
     - serious
     - the six tests that target those paths name ``rough_split=0``, which
       keeps the search without the choice as a documented setting
     - the six tests, with their earlier counts
   * - 37
     - The choice is a depth decision from neither reference document
     - minor
     - the specification gives its reason. It stays on at reset because it
       brings the total J closest to the exhaustive search within the
       reset limits, and ``ROUGH_SPLIT`` clear restores the reference search
     - ``rough_split_off_on_saddle``, ``make quality``
   * - 38
     - The definition of a reached CU became circular, and step 5 of the
       encoder decisions left out the fallback of a narrowed CU
     - minor
     - reached CUs and ``T`` are taken before any narrowing, and step 5
       names the fallback
     - none needed
   * - 39
     - The sentence on two adjacent depths still said that every CU that
       explores a split runs beside its children
     - minor
     - only a CU that codes an unsplit hypothesis runs beside them
     - none needed
   * - 40
     - The microarchitecture did not say where the rough costs and choices
       are kept until the last PU of a CTU is ranked
     - minor
     - tpz_rmd keeps 85 costs and 21 choices per store half, and its pass
       adds 37 cycles to a CTU of depths 0 to 4
     - ``make test-rmd`` (the depth rows give the cycles)

Review of the rough split rework
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 41
     - A CU narrowed to its split lost its unsplit hypothesis at every depth.
       On 60-degree stripes with a period of 8 samples the children's rough
       cost is well below the CU's at every depth, so the CTU was coded as 48
       8x8 and four 16x16 CUs, J 2.05 times the exhaustive search's at QP 27
       and BD 8, where the encoder codes one 64x64 CU
     - serious
     - a CU whose parent has no 2Nx2N hypothesis is narrowed to its split
       only where its children explore no split, so the 64x64 CU over the
       whole range keeps its unsplit hypothesis, which runs beside its
       children (row 50 gives the cost in two-depth ranges)
     - ``make quality`` (``quality_stripes60_*``), the model self-tests on
       the same stripes
   * - 42
     - The rough split pass after the ranking added 37 cycles to every CTU
       of tpz_rmd, which sets the period over the whole depth range: the
       noise test picture went from 6,769 to 6,830 cycles on average
     - serious
     - the choice is decided while the CTU is ranked, each CU in the cycle
       its fourth child arrives, so the last choice is written before the
       ranking ends and the hand-over cycle does not move
     - ``make test-rmd`` (every CTU's cycles with ``ROUGH_SPLIT`` set and
       clear), ``cycles_period_noise_reset``, ``cycles_period_noise_seed*``
       in ``make perf``
   * - 43
     - A first form of the rework tried the full search of every CU narrowed
       to its split. On the 64x64 fractal at QP 27 the nested 32x32 and
       16x16 unsplit chains took the budget and every 8x8 CU took the
       fallback, J 1.47 to 1.57 times the exhaustive search's
     - serious
     - below the shallowest CU with a hypothesis, a CU narrowed to its split
       codes its split alone
     - ``make quality`` (fractal rows), model self-tests
   * - 44
     - A second form let a refused CU narrowed to its split take its split
       alone. In range {2,3} this raised the nominal count of fractal CTUs
       from 2,590 to 2,600 and the CTU period to 8,457 mean and 9,878 worst,
       above the 8,362 and 9,061 before the rough split choice
     - serious
     - a refused CU always takes the fallback, and a CU goes to its split
       alone only by its rough costs (rows 50 and 51)
     - ``cycles_guard_mandel_depth23`` and the other ``cycles_guard_*``
       periods against the figures before the choice
   * - 45
     - Under the second form statistics bit 42 was set by a refused split
       alone as well as by the fallback
     - minor
     - no refused CU takes its split alone, so the bit keeps its meaning
     - the harness compares the statistics beat with the model in every test
   * - 46
     - An overlapped pass would read costs that the next CTU's ranking
       overwrites, and the settings and store half of the CTU before it
     - serious
     - no pass runs after the ranking, so the next CTU starts only after
       every choice of the previous one is written
     - ``rough_split_short_next_ctu`` in ``make test-rmd`` (a narrowed CTU
       followed by one-CTU pictures with lists of one in {4,4}, {3,4} and
       {3,3})
   * - 47
     - Reserves that follow the choice need the choices of every CU below a
       CU, and a store half is cleared once released
     - serious
     - tpz_tree reads the split bits of the CTU's 21 CUs with its store half
       and ignores the bits below a CU that is not narrowed to its split
     - ``rough_split_*`` tests bit-exact with their counts and flags checked
       against the model, tpz_tree_chk's reserve assertions
   * - 48
     - The specification's example said that the 64x64 CU always runs beside
       its children over the whole range, which fails where it is narrowed
       to its unsplit hypothesis
     - minor
     - no CU whose parent has no 2Nx2N hypothesis is narrowed to its unsplit
       hypothesis any more (row 51), so the example holds as it stands
     - none needed
   * - 49
     - The stripes example said that the children's rough cost is about half
       the CU's at every depth. It is 0.43 to 0.50 at depth 0, 0.54 to 0.60 at
       depth 1 and 0.73 to 0.92 at depth 2
     - minor
     - the example says "well below"
     - none needed

Review of the narrowing of the shallowest CUs
---------------------------------------------

With the parent rule on both sides, every range of two adjacent depths ran as
with ``ROUGH_SPLIT`` clear, and the fractal test picture went back to the
periods of the build before the choice. The choice now lets a CU whose
children explore no split go to its split alone. Rows 50 to 54 come from the
review of that change.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 50
     - On the 64x64 stripes of row 41 in {2,3} and {2,4}, the 16x16 CUs go
       to their split alone where the encoder keeps many of them whole. At
       QP 22 to 37 the total J rises from 1.50 to 1.75 times the exhaustive
       search's to 1.64 to 2.02 in {2,3}, and to 1.80 to 2.25 in {2,4}
     - serious
     - kept, and stated in the specification: in these ranges the narrowing
       to the split is what saves the unsplit search that the hardware runs
       after the children, and over the whole range, where target 3 is
       measured, the stripes keep their 64x64 hypothesis
     - ``tpz_quality`` with ``depth=2-3`` and ``depth=2-4`` (figures in the
       README), ``make quality`` (``quality_stripes60_*``)
   * - 51
     - A first form also narrowed a CU whose parent has no 2Nx2N hypothesis
       to its unsplit side. The 32x32 CUs of the random flat 8x8 blocks in
       {1,2} were then coded whole, and J rose from 1.30 to 1.64 times the
       exhaustive search's to 1.83 to 2.92
     - serious
     - the unsplit side keeps the parent rule
     - ``tpz_quality`` with ``depth=1-2``, the model self-tests of the
       shallowest CU kept with both sides
   * - 52
     - The model self-tests and the harness's own choice still applied the
       parent rule to both sides, so ``make test-model`` and every
       ``--expect-min`` test with a narrowed shallowest CU failed
     - serious
     - both follow the new rule, worked again by hand from the
       specification, with a counter (``split_held``) for CUs that keep both
       sides because their children explore their split
     - ``make test-model``, ``rough_split_*``
   * - 53
     - The specification said that the shallowest CU of a wider range keeps
       its unsplit side, which fails in {2,4} and under a parent that
       crosses the picture edge, and that two adjacent depths narrow the
       shallowest CUs, which fails in {3,4}
     - minor
     - the text states the case by its condition and names the ranges
     - none needed
   * - 54
     - The microarchitecture, the verification and test plans and the README
       still described the parent rule on both sides and the two-depth
       periods of the earlier rule
     - minor
     - updated with the figures of this build
     - ``cycles_guard_mandel_*``, ``cycles_period_mandel_*``
