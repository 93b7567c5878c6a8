Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan, a second reading of the plan added five cases, and
the review of the first landed lanes added five more.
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
     - ``make test-rmd``: ``mixed_quadrants`` bit-exact with the model; the
       quality run against exhaustive search is planned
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
     - ``make test-top`` checks the one-level RQT bit for bit; the J
       measurement waits for the exhaustive search of the model
   * - 20
     - The 16x16 chain figure left out the issue between dependent blocks,
       1,888 cycles against a true 2,016, so nominal costs taken from it
       read below real time
     - minor
     - every nominal cost is latency plus issue per dependent job
       (algorithm specification, Nominal count and cycle guard)
     - the nominal count is checked against the model in every top-level
       test; the assertion in tpz_tree's checker against measured cycles is
       switched off, because real cycles are 1.3 to 1.7 times the count
