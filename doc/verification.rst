Formal proofs and coverage
==========================

Simulation shows that the streams are bit-exact, but it rarely reaches the
corners of the control logic, such as a full queue meeting a commit and a
release in one cycle or a burst that ends exactly on a 4 KB boundary. We prove
those rules with SymbiYosys on small wrappers around the units, and we measure
how much of the RTL the top-level tests reach.

Formal proofs
-------------

``make formal`` runs every ``.sby`` file in ``syn/formal``. Each one reads its
unit and a wrapper from ``dv/formal`` with ``read_slang -D FORMAL``. The
wrapper drives the unit's inputs freely, restricts them only by the protocol
of the neighbouring unit, and states the properties as immediate assertions.
The target fails if any proof fails, is undecided or does not run. Output goes
to ``build/formal``, with one log per proof.

Every proof starts from reset and allows a reset in any later cycle. All
proofs are unbounded. The k-induction depth in the table is the window the
induction step needs, not a bound on the trace length.

=================  ==================  ==========================  ============
Proof              Unit                Engine                      Result
=================  ==================  ==========================  ============
``tpz_ctl_queue``  ``tpz_ctl``         smtbmc bitwuzla, k-ind. 2   unbounded
``tpz_fetch_ar``   ``tpz_fetch_ar``    abc pdr                     unbounded
``tpz_out_port``   ``tpz_out_port``    smtbmc bitwuzla, k-ind. 3   unbounded
``tpz_out_rec``    ``tpz_out_rec``     abc pdr                     unbounded
``tpz_out_syn``    ``tpz_out_syn``     smtbmc bitwuzla, k-ind. 3   unbounded
=================  ==================  ==========================  ============

The whole run takes about 30 seconds on two cores.

Picture queue and ring
~~~~~~~~~~~~~~~~~~~~~~

The wrapper keeps its own model of the queue, the entry states and the picture
IDs, written from the interface specification, and compares ``tpz_ctl`` with
it in every cycle. APB follows the protocol (setup, then access with the same
address and direction, and in a write the same data and strobes), and fetch
commits and out releases at random, including releases of tags that are not
in flight. The rate tables are cut out, because they play no part in the
queue. We prove that:

* an accepted PUSH takes the lowest free entry, so no entry is allocated twice
* the queued and in-flight sets and the queue order equal the model's, so no
  queued picture is lost or duplicated
* ``pic.valid`` is high exactly when something is queued, with the oldest tag
* a release frees only an entry in flight, and a queued entry is never freed
* ``STATUS`` reads return the model's QUEUED, LIVE and IDLE values
* a PUSH is refused exactly when the model's rules refuse it, and
  ``PUSH_ERROR`` reads return the model's reason
* the shadow search settings, the guard limits among them, equal the model's
  from their reset values on

The proof passes, with the base case and the induction step both proved at
depth 2 (``make formal``).

The refusal rules are those of the interface specification, with two choices
the specification leaves open. When several reasons apply, the lowest number
is reported. A full ring with fewer than four queued pictures is refused with
reason 1. That state needs ten live pictures, which the pipeline cannot hold,
but fetch may commit at random in the proof.

AXI read address side
~~~~~~~~~~~~~~~~~~~~~

The read planner (``tpz_fetch_ar``) is proved alone, because the rest of
``tpz_fetch`` holds the source slots. Every ring entry shows one free
configuration that passes the PUSH checks, the slot counts are free, and the
subordinate may complete a burst at any time after it has taken it. We prove
that the bursts taken and not completed, plus the one offered, never exceed
eight, that every burst starts on a 16-byte beat and ends at or before the
next 4 KB boundary, and that ``arvalid``, ``araddr`` and ``arlen`` hold until
``arready``.

Output stages of tpz_out
~~~~~~~~~~~~~~~~~~~~~~~~

The stream stage ``tpz_out_port`` is proved under the credit rule alone: a
beat is issued only with a credit and pushed some time after its issue. Both
packet builders are then proved to keep that rule, with the push exactly one
cycle after the issue. Together this shows for both streams that:

* the beat FIFO never overflows or underflows
* beats leave in the order they were pushed, shown by following one beat
  picked by the solver through the FIFO and the output register
* ``tvalid`` holds with ``tdata``, ``tlast`` and ``tuser`` stable until
  ``tready``, and is low in reset

The syntax builder proof also covers the decision list prefetch FIFO (no
overflow, no underflow, empty when a CTU starts) for any list contents. The
tag FIFO that reports finished pictures is not proved, because its bound
depends on the whole of ``tpz_out``. Its overflow assertion runs in
simulation.

Assertions in simulation
~~~~~~~~~~~~~~~~~~~~~~~~

Each proved property also exists as a concurrent assertion in the checker
modules of ``rtl/chk``, which every Verilator run binds. Three of them need
more than the unit's ports, so the bind files also connect internal signals:

* ``tpz_ctl_chk`` keeps its own copy of the shadow fields that the PUSH checks
  read, built from the APB writes it sees, and the picture ID of every entry
  it saw allocated. From these and the queue and ring state it computes the
  refusal reason, and it asserts that every PUSH is accepted or refused (with
  ``pslverr``) exactly by that reason and that ``PUSH_ERROR`` holds the last
  one.
* ``tpz_ctl_chk`` compares every occupied position of the ring's tag queue
  (``u_ring.queue`` from ``u_ring.head``) with the tags in the order they were
  pushed.
* ``tpz_fifo_chk`` keeps a reference queue of the pushed data in every
  ``tpz_fifo`` instance and asserts that the count matches and that the head
  is always the oldest entry.

Unlike the proofs, these only see the traffic the tests produce. The
tag-queue order was already partly checked by ``commit_of_oldest``, which
compares only the head.

Rough split choice
~~~~~~~~~~~~~~~~~~

The rough split choice has no proof of its own. We check it in simulation,
first against a second reading of the specification: whenever a top-level test
counts the model's decisions, the harness works out the choice of every CU of
depth 0 to 2 again from the model's rough costs and fails the test when the
model's choice differs (see the test plan). The block's choice then shows in
its streams, which must match the model's bit for bit. A CU narrowed to its
unsplit hypothesis codes other CU records than one with both sides, and the
count follows its shorter walk. A CU narrowed to its split takes its split
alone. It has no CU record of its own, codes its split flag as 1, adds nothing
to the count and sets no flag, and its reserve, the sum of its children's,
shows in the rest of every CU walked before it. From the CU records and the
model's list of the CUs that took their split alone, the harness checks that
each narrowed CU kept the side it was narrowed to. The ``rough_split_`` tests
hold floors on how often each side is kept and how often a CU that keeps one
side or both takes the fallback, so a change that stops narrowing fails them.
A CU whose parent has no 2Nx2N hypothesis is never narrowed to its unsplit
CU, and goes to its split only where its children explore no split. The
``rough_split_`` tests narrow such CUs to the split in {2,4} and hold a floor
on the 32x32 CUs of {1,3} and {1,4} that keep their split side. In ranges of
two adjacent depths the tpz_rmd unit tests compare such choices with the
model, to the split in {1,2} and {2,3}.
The checkers of tpz_rmd and tpz_tree carry its cover points (see Cover
points).
Because the reserves follow the choice, tpz_tree_chk also works out the
reserve of every CU the walk enters again, from the CU shapes and the choice
bits of the candidate store, and compares the walk's registered reserves with
it. It checks the rest of every CU the same way, from its parent's rest and
the reserves of its later siblings, with ``H`` only where the parent codes an
unsplit hypothesis. A CU narrowed to its split must add nothing to the count
on entry, never take the fallback and never be evaluated.

Coverage
--------

With ``COVERAGE=1``, ``make test-top`` builds the top-level testbench with
``--coverage-line`` and ``--coverage-user`` in ``build/coverage`` and every
test writes its own data file, so one run of the list gives both the test
results and the coverage data. ``make coverage`` then writes the report, and
alone it builds that testbench and runs the list itself.
``dv/scripts/coverage_report.py`` merges the files with ``verilator_coverage`` and counts the line and branch
points of the RTL. Points in ``rtl/chk`` and outside ``rtl`` are not counted.
A point in a module with several instances counts as covered when any
instance reaches it. The target fails below 90% of the line points or of the
branch points, and it lists the first uncovered points.

Exclusions are listed in ``dv/coverage/exclusions.txt``, one file, module,
line range or cover point a line, each with its reason.

Cover points
~~~~~~~~~~~~

The behaviours that the test plan claims for the current build are written as
``cover property`` statements in the checkers, with labels starting ``c_``.
The report lists every cover point with its hit count, summed over instances
and tests, and the target fails when a point is never hit and not excluded,
when no cover points are found at all, or when an exclusion names a point
that does not exist. We read the counts from the merged coverage data, because
covergroup ``get_coverage`` returns 0 in this Verilator. Verilator also
folds a cover property inside a generate loop into one point for all
iterations, so cover points are written outside generate loops.

==========================  ==================================================
Checker                     Cover points
==========================  ==================================================
``tpz_ctl_chk``             a PUSH refused for each of the four reasons, a
                            queue of four, ten live entries, every entry
                            reused, a PUSH accepted in the cycle of a
                            release, an unmapped access, a W1C clear of
                            ``PIC_DONE`` in the cycle it is set
``tpz_fetch_chk``           eight bursts outstanding, a burst cut at a 4 KB
                            boundary, a burst of merged rows, ``rready`` low
                            while ``rvalid``, a right-edge and a bottom-edge
                            CTU narrower than 64, a one-CTU-wide picture,
                            both formats at both bit depths, QP 0 and 51,
                            all slots taken, a stalled descriptor
``tpz_rdo_chk``             both lanes with jobs in flight, a result stalled
                            on each lane
``tpz_rmd_chk``             a rough split choice of each side written, a
                            choice whose costs meet a nonzero margin exactly
``tpz_tree_chk``            a CTU handed to tpz_out while it still holds the
                            other half, both lanes committing in one cycle,
                            results offered on both lanes in one cycle, a
                            CU narrowed to its split that takes its split
                            alone, and a CU narrowed to its unsplit
                            hypothesis
``tpz_out_chk``             each stream stalled on a ``tlast`` beat, the
                            first beat of a picture's first packet with
                            ``tuser`` on each stream, a picture done
==========================  ==================================================

The refusals, the unmapped access and the accesses that meet a release come
from the ``apb_errors`` test. Its ``--apb-errors`` option makes the harness
read an unmapped address and PUSH a bad geometry and a bad layout before the
first picture, and PUSH every picture a second time straight after it is
accepted, which is refused as a full queue or as an ID in use. The bad
geometries include both guard limit rules, a ``GUARD_SPLIT`` above
``GUARD_FALLBACK`` and a ``GUARD_FALLBACK`` below 2,184 (3,080 in {4,4}), and
limits just inside them must leave the bad layout as the only reason. While two or
more pictures are unfinished, the harness also keeps APB busy with W1C clears
of ``PIC_DONE`` and with PUSHes of the last picture's shadow set, made only
while that picture is unfinished, so each must be refused. The harness checks
``pslverr``, ``PUSH_ERROR`` and ``IRQ_STATUS`` against the interface
specification, and the checker checks every reason exactly. The ``--apb-map``
option of the ``apb_map`` test reads every word address from 0x000 to 0xFFC
and then writes every address with no register, and each of those accesses
must give ``pslverr`` and set ``UNMAPPED``, which the harness clears before
the next one.

No cover point is excluded. The result stalls of both lanes, excluded in the
16x16 build because its lanes never offered results in the same cycle, are
now hit at the top level.

The ``ring_full_one_ctu`` test pushes 22 one-CTU pictures under 90% stream
stalls. It fills the ring with six pictures in flight and four queued, and
reaches every entry. Before tpz_ctl limited the pictures in flight to six,
this load held seven in flight and a PUSH with only three queued was refused.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 31 one-line faults. Thirty were drawn once
by ``dv/scripts/mutants.py draw`` with ``shuf`` over the lines of the seven
units, four or five a unit and half of them in control logic. Row 44 is not
drawn. It makes tpz_ctl answer the cost words of the rate-table region outside
the two banks, and past the nine cost words of a bank, as mapped, and
``apb_map`` is the test that kills it. Each row gives
the old text, the new text and the smallest check that must catch it: a
formal wrapper run as a bounded check, the unit's own testbench for
tpz_fetch, tpz_rmd and tpz_rdo, or a short subset of the top-level list
(``test-top-quick``) for the others (see Continuous integration). These are deliberate test faults. Each
is applied to a copy of the tree under ``build/mutants``, never to the
product, and the copy is built and tested. A mutant is killed when its test
fails, a checker assertion fires or the testbench's cycle watchdog ends the
run. A build error or a wall-clock time-out is not a kill and fails the
target. A survivor listed in ``dv/mutants/equivalent.tsv`` passes only when
eqy proves the mutated module equivalent to the original, and
``dv/mutants/waivers.tsv`` may waive at most two survivors, each with its
reason.

``make mutants`` runs the rows of tpz_ctl, tpz_fetch, tpz_rmd, tpz_rdo,
tpz_tree and tpz_out, tpz_rmd and tpz_rdo against their own testbenches. The
rows of tpz_pre join when that unit has a testbench of its own, because no
test observes its result yet. When a rewrite removes a row's line,
``mutants.py refresh`` drops the row and draws a replacement line in the same
unit, and a row whose line only moved follows it. The rewrite of the search
removed eight rows and drew eight new ones, the rework of the encoder's
schedule removed two more (rows 23 and 31, replaced by 39 and 40), and chain
priority and the hold pool removed rows 35, 36 and 40 (replaced by 41 to
43). A known failure of a test list
does not count as a kill, because it fails with or without the fault.

Four survivors pass without a kill. Mutants 2 and 30 each write an element
that does not exist (past the ring, past the mode grid), and eqy proves each
mutated module equivalent to the original.
Two are waived. Mutant 17 marks the availability of one unit past the block's
side, which no block size expands into its output, but eqy matches the
internal nets by name and fails on that unit. Mutant 37 rewrites a holding
register of the 32-point forward pass on the even beats of a line, whose
folded sums are discarded, and the even beat before every odd beat rewrites it
anyway, but eqy cannot show that within its bounded depth.

Continuous integration
----------------------

``.ci/run`` is what CI runs. It installs ffmpeg and ccache when they are
missing, checks that every tool it calls is on ``PATH``, and then runs three
phases, each as one ``make -k -j<cores>`` call, so a failing check does not
hide the ones after it. The core count is ``nproc`` (``CI_CORES`` overrides it for a trial
of a smaller machine).

The first phase runs ``lint test elab coverage`` with ``COVERAGE=1``. With
that setting the top-level testbench is built once with line, branch and
cover-point counters under ``build/coverage``, and the top-level list runs
once. Its bit-exactness results are the test run, and the data file each test
writes feeds the coverage report. ``make test-top`` without ``COVERAGE`` still
builds the plain testbench for day-to-day use, and ``make coverage`` alone
builds the counted one and runs the list itself.

The second phase is ``make formal``, which runs every proof even when one
fails and ends with its own count line. The third is ``make mutants``. Each
row of the mutant table names the smallest check that kills it:

=========================  ==================================================
Test of a row              What runs
=========================  ==================================================
``formal:<proof>``         the proof's wrapper as a bounded check from reset,
                           40 clocks deep with smtbmc. Only a failed
                           assertion kills, because a failed induction step
                           is no counterexample.
``test-fetch``,            the unit's own testbench and list
``test-rmd``,
``test-rdo``
``test-top-quick``         the top-level testbench on the short list
=========================  ==================================================

A row listed in ``dv/mutants/equivalent.tsv`` is given to eqy before any
build, because no test can kill a mutant that is proved equivalent. Rows run
in parallel, two cores each, the longest first. A build error, a wall-clock
time-out, a crash or an undecided proof is not a kill and fails the row. The
test list of a row stops at its first failed check (``run_tests.py
--stop-on-fail``), because that decides the row, but a time-out or a crash
does not stop it.

Every Verilator build goes through ccache. ``.ci/run`` keeps the cache in
``build/ccache`` with the clone as its base folder, so a mutant's copy under
``build/mutants`` finds the entries of the original. Verilator would join its
C++ files into one per build job, so the builds pass ``--output-groups 0``,
and a one-line change then recompiles only the files whose code it changes,
unless it changes the model's header, which every file includes.
Before the rows, ``make mutants`` builds the unmutated testbenches that the
rows need on every core, so that each row starts from a full cache.

The run ends with the phase times, the cache hits, the known failures (a test marked
``known=`` in its list runs and is listed, but does not fail CI) and the sum
of every test program's count line.

On 8 cores beside one place-and-route run, with an empty ccache, ``.ci/run``
in a fresh clone with an empty ``HOME`` took 14 minutes: 464 s for the first
phase, 13 s for formal and 340 s for the mutants. The top-level tests of the
first phase add up to 2,291 s, and the longest are
edge_1080p_stripe_mandel_p010_bd10_qp27 (144 s), ring_full_one_ctu (140 s),
gradients_720p_stripe_p010_bd10_qp27 (91 s) and noise_p010_bd10_qp22 (86 s). Every run prints its five
longest tests and the summed test time after each list.

With ``CI_CORES=2`` on an otherwise idle 8-core machine, ``.ci/run`` in a
fresh clone with an empty ``HOME`` took 45 minutes: 1,791 s for the first
phase, whose top-level tests add up to 2,593 s, 11 s for formal and 880 s for
the 27 mutant rows. That run has not been repeated on a machine with only two
cores.

The mutant phase with ccache was timed as ``make mutants JOBS=2``, the form a
2-core CI machine runs, on a shared machine at a load of 16 to 20 on its 8
cores, so the figures are longer than an idle machine would give. It took
2,770 s and passed all 26 rows. Before the rows, the unmutated builds took
564 s (the plain top-level testbench and the tpz_fetch and tpz_rmd
testbenches). Of all the phase's C++ compiles, those builds included, 81%
were found in the cache. The cold
build of the tpz_rdo testbench alone took 931 s.

=====================  ============================  =============================
Rows                   8 cores, before ccache        2 cores, with ccache
=====================  ============================  =============================
``test-top-quick``     348 to 362 s each, about      99 to 209 s each. Mutant 24:
                       205 s of it in the C++ build  Verilator 67 s, C++ 13 s,
                                                     tests 117 s
``test-rdo``           429 to 485 s each, about      96 to 104 s for mutants 33,
                       350 s of it in the C++ build  41 and 42, 190 s for the
                                                     survivor 37, 745 s for
                                                     mutant 34, whose change
                                                     reaches the model's header,
                                                     so every file compiles
                                                     again
=====================  ============================  =============================

Exhaustive search of the model
------------------------------

The quality target of the requirements compares the total ``J`` of a picture
with what an exhaustive search would reach. The model provides that search as
``exhaustive_picture``, which returns the distortion, rate and ``QpY`` of every
CTU, and ``totals_cost``, which sums ``D + ((lambda_rdo * R) >> 12)`` over the
CTUs exactly as ``picture_cost`` does for the specified search. Source
conversion, references, prediction, transforms, quantization, reconstruction,
distortion and the bit costs are those of the algorithm specification, and the
search calls the same model functions as the specified search.

Every CU from 64x64 down to 8x8 that lies inside the picture tries all 35 luma
modes, in mode order. Each mode is coded as a full residual quadtree. At every
transform node where ``split_transform_flag`` is coded, the node is coded
whole and then as four sub-blocks, each of which is decided the same way, and
the split is kept only when its ``J`` is lower. Because
``max_transform_hierarchy_depth_intra`` is 4 and the largest transform is
32x32, every tree can reach 4x4, and the tree of a 64x64 CU starts with four
32x32 nodes. The luma mode with the lowest luma ``J`` wins, the lower mode on
a tie. Luma ``J`` counts the luma distortion and the rate of the levels, the
luma coded block flags, the transform split flags, ``PART_2NX2N`` at 8x8 and
the mode cost under the true MPMs. The five chroma candidates are then coded
over the winner's tree in index order, as in step 3 of the algorithm
specification's Encoder decisions. An 8x8 CU also tries NxN, where every 4x4
PU tries all 35 modes with the MPMs of the decisions before it, and 2Nx2N wins
a tie. Every CU above 8x8 finally tries its split, which must be strictly
cheaper to win. CUs that cross the picture edge split without a flag, as
Coding structure in the algorithm specification says. The depth range, the
list lengths, ``TU_SPLIT`` and both guard limits play no part.

The Rate section already charges per transform block and per coded flag, and
we apply it unchanged to the deeper trees, so both searches give the same rate
for the same tree:

* ``SPLIT_TU0`` or ``SPLIT_TU1`` at every node whose flag is coded. A 4x4
  node and the 64x64 root have none, and neither does the 8x8 root of an NxN
  CU, whose split is inferred.
* ``CBF_LUMA0`` or ``CBF_LUMA1`` with the levels for every luma leaf.
* ``CBF_CHROMA0`` or ``CBF_CHROMA1`` with the levels for every chroma block.
  A leaf of 8x8 or more carries one block per component of half its size. An
  8x8 node split into four 4x4 leaves carries one 4x4 block per component,
  coded after the fourth leaf.

HEVC also codes ``cbf_cb`` and ``cbf_cr`` at inner nodes of 8x8 and more,
wherever the parent's flag is set (or at depth 0). Neither search charges
those, just as the specified search does not charge them at the root of its
one-level split. A deep tree with chroma residual therefore costs a few flags
less here than in a real HEVC stream.

``exhaustive_packets`` gives the same decisions as syntax and reconstruction
packets with a zero count in the statistics beat. The self-tests (``make
test-model``) send them through the decode path and the packet checks, and
check that the exhaustive ``J`` is never above the specified search's ``J``
on pictures of flat 8x8 blocks, gradients and noise, among them pictures of
72x72, 64x72 and 72x64 with CTUs across the edge. They also check a mid-grey
picture, determinism, and that some tree splits more than one level.
Measured with the tool below, the exhaustive search takes about 0.2 s for a
64x64 CTU at ``-O2`` and 1.9 s for a 256x192 picture of 12 CTUs.

``make quality-tool`` builds ``build/model/tpz_quality``, which runs both
searches on one raw picture. The picture is given as in the top-level
testbench, ``FILE:FORMAT:BD:QP:WxH`` with optional ``KEY=VALUE`` fields
(``depth=MIN-MAX``, ``tu_split``, ``guard``, ``guard_split``,
``guard_fallback``, ``rmd_cap``, ``rdo_count``, ``strong_smooth``,
``rough_split``, ``split_margin``, ``cb`` and ``cr``). Every further argument is one set of search settings, either
``reset`` or fields joined by colons, and gives one line with the fast ``J``,
the exhaustive ``J``, their ratio, the largest nominal count of a CTU and the
number of CTUs that reached a guard limit. The exhaustive search runs once per
picture. ``dv/model/tools/study_pictures.sh`` writes one-CTU pictures to try
it on, for example:

.. code-block:: sh

   dv/model/tools/study_pictures.sh build/quality
   build/model/tpz_quality build/quality/mandel_64x64_p010.yuv:p010:10:27:64x64 \
       reset guard=65535

What was not run
----------------

Toggle coverage is not measured. The mutants of tpz_pre are not run, because
its result is not used yet and it has no testbench of its own.

Synthesis and timing
--------------------

``make synth`` synthesizes the whole design for ASAP7 with the OpenROAD flow
named by ``FLOW_HOME`` and times it at 2,600 ps at the slow corner. It defines
``SYNTHESIS``, so every RAM wrapper over 4,096 bits maps onto fakeram or
fakeregfile macros (``syn/orfs/config.mk``). One Yosys process cannot hold the
design. Mapped flat, ABC was killed at 15.8 GB, and with the hierarchy kept the
fine technology mapping stopped at a 14 GB cap after about 20 minutes. The
flow therefore works on blocks, all from the same configuration and
constraints, in three steps that can also be run on their own:

``make synth-elab``
   elaborates tpz_top once with slang and keeps the hierarchy.
   ``syn/split_blocks.py`` then cuts the result into the blocks named by
   ``SYN_BLOCKS`` in ``syn/synth.mk``. A block is an instance below tpz_top
   with the ports that slang gives its module (every interface signal becomes
   a port of its own, for example ``job0.valid``), and it holds everything
   below it that is not a block itself. Instances whose elaborated text is
   the same are synthesized once. Both RDO lanes share one netlist of each
   pass, transposer, predictor and scratch store, and so do the lane's and the
   loop's quantizers and short transforms. The loop and lane controls depend
   on ``LaneIndex`` and are synthesized per lane.

``make synth-blocks``
   synthesizes each block flat in a flow process of its own, ``SYN_JOBS`` at a
   time. The top goes first and every block goes before the blocks below it,
   because a missing block leaves everything below it unlinked, so a run that
   is stopped early can still be timed over the levels it finished.
   ``SYN_MEMORY_KB`` caps every step (8 GB by default, for one job at a
   time). A block that fails leaves the others running. The blocks use ABC's
   area script, because the speed script took three times as long on a block
   of 33,000 cells.

``make synth-time``
   reads every block netlist into one OpenSTA run, links them under tpz_top
   and times the stitched netlist with ``syn/tpz_top.sdc``
   (``syn/stitch.tcl``). Only the ports of tpz_top carry input and output
   delays. Endpoints are data pins and outputs, because resets are not
   buffered before placement, and paths from ``rst_n`` are cut in that
   script alone.

``syn/synth_summary.py`` writes ``summary.txt`` into the reports folder
(``build/synth``) with the design's cells, flops, macros, area and worst
slack, a row per unit, and a row per block instance with its run time and
peak memory. The ten worst paths and the worst path into each register bus
are written beside it, each with the blocks it crosses. The target fails when a block is missing, a report is
missing or no path was timed. A missing block is linked as a black box, so the
paths into and out of it are not timed, but the rest of the design still is.
Latches and combinational loops only warn in this flow, so ``make elab`` stays
the check for those. The cut on ``rst_n`` is made in the pre-placement
scripts of ``make synth`` alone, and ``make pnr`` times those paths.

The figures below come from one uninterrupted ``make synth`` with
``SYN_JOBS=3`` on the RTL of this revision, and on the constraints with clock
uncertainty, a clock transition, a driving cell and an output load (see Place
and route). All 35 blocks finished, and the stitched timing fails by 106.3 ps.
The figures of ``make synth-unit`` below were taken before the constraints
gained those terms, except where a row says otherwise.

=========  ========  =========  =======  ======  ==========  ======  =================
Unit       Blocks    Cells      Flops    Macros  Area (um2)  Slack   Longest block run
=========  ========  =========  =======  ======  ==========  ======  =================
tpz_ctl    1 of 1    38,592     7,962    0       5,793       +1,291  1.3 min, 0.3 GB
tpz_fetch  1 of 1    52,395     5,847    65      28,760      +1,244  0.7 min, 0.7 GB
tpz_pre    1 of 1    84,502     6,717    0       10,061      +923    2.0 min, 1.4 GB
tpz_rmd    5 of 5    427,549    28,542   16      53,935      -106    2.3 min, 3.1 GB
tpz_tree   4 of 4    361,312    35,904   167     96,427      +58     5.4 min, 2.8 GB
tpz_rdo    21 of 21  3,163,396  142,753  274     414,635     -25     3.0 min, 4.9 GB
tpz_out    1 of 1    9,729      1,551    0       1,343       +1,608  0.2 min, 0.2 GB
tpz_top    1 of 1    0          0        0       0           +864    0.0 min, 0.2 GB
Total      35 of 35  4,137,475  229,276  522     610,954     -106
=========  ========  =========  =======  ======  ==========  ======  =================

Slack is in ps at 2,600 ps, the worst over the endpoints in the unit, and the
row of tpz_top covers its outputs. Blocks count the distinct netlists, so the
RDO blocks that both lanes share count once, while cells count every
instance. The stitched timing run took 3.8 minutes and 11.0 GB. With an 8 GB
cap it ran out of memory, which is why it has a cap of its own
(``SYN_TIME_MEMORY_KB``, 12 GB).

The ten worst endpoints are position registers (``s1_pos``) of the rough
predictor, on paths from the state of tpz_rmd_score (worst -106.3 ps, total
negative slack -2,085 ps over the design). These paths failed by 27.7 ps
before the clock uncertainty of 100 ps was added, and the rough split choice
is not on them. The
lane predictors of tpz_rdo have -24.8 ps, against +94 ps before the
uncertainty. Only the ten worst paths were read, all of them in tpz_rmd.

Units behind flat ports
~~~~~~~~~~~~~~~~~~~~~~~

``make synth-unit SYN_UNIT=<module>`` synthesizes one unit behind a generated
wrapper with flat ports, and ``SYN_STUBS`` replaces named submodules with flops
at their ports. Ports carry a 520 ps delay, so paths from a port are
pessimistic. The units that finished, at 2,600 ps at the slow corner:

========================  =========  ======  ======  ================
Unit                      Cells      Flops   Macros  Worst slack (ps)
========================  =========  ======  ======  ================
tpz_ctl                   39,568     -       0       +866 (current constraints)
tpz_fetch                 52,714     5,847   65      +952
tpz_out                   10,598     1,582   0       +1,494
tpz_pre                   74,216     6,717   0       +449
tpz_tree, edge stubbed    261,528    25,611  92      +196 (current constraints)
tpz_rmd, before           410,977    26,177  16      +353
tpz_rmd                   403,319    28,542  16      +185 (current constraints)
tpz_rmd_narrow            18,832     2,681   0       -439 (current constraints, port to port)
tpz_rdo_cache             12,893     726     48      +1,474
tpz_rdo_pred              185,808    4,140   0       +602
tpz_rdo_fwd               108,572    2,975   0       +499
tpz_rdo_inv, before       146,106    5,008   0       +346
tpz_rdo_quant             37,241     1,211   0       +709
tpz_rdo_rate              11,741     650     0       +1,333
tpz_rdo_recon             21,512     1,674   0       +510
tpz_rdo_dequant           33,445     275     0       +649
tpz_rdo_short, before     50,462     550     0       +400
tpz_rdo_short             33,109     550     0       +820
tpz_rdo_loop, before      319,303    21,284  0       +416
tpz_rdo_loop              285,514    21,289  0       +388
tpz_rdo_sched             2,125      492     0       +1,085
tpz_rdo_transpose, flops  368,000    66,291  0       +781
tpz_rdo_scratch           86,522     10,572  56      +621
tpz_tree_lanes            134,621    12,294  0       +571
tpz_tree_edge             104,805    12,262  75      +813
tpz_tree_walk             22,962     -       0       +285 (current constraints)
tpz_tree_fin              1,264      -       0       +1,196 (current constraints)
tpz_tree_eval             57,061     -       0       +691 (current constraints)
tpz_tree_luma             9,892      -       0       +875 (current constraints)
tpz_tree_chroma, before   8,534      593     0       +935
tpz_tree_chroma           17,728     -       0       +691 (current constraints)
========================  =========  ======  ======  ================

tpz_rdo_loop came to 340,789 cells (+382 ps) on the RTL before its original
store. With the 4x4 short paths built as butterflies on 26 bits, one product
per sample in its predictor and the loop results reduced to SSE and edges, it
came to 319,303 cells at +416 ps, the worst path being in the dequantizer. The
largest parts are now the forward and inverse short paths (50,446
and 52,798 cells), tpz_rdo_loop's own flops and multiplexers (41,230), the
quantizer (37,336), the dequantizer (30,367), the loop levels RAM in flops
(22,078) and the original store (11,218).

The rows of tpz_rdo_short are its forward unit (``Inverse`` clear). Before,
each pass built the DCT and the DST of a line apart in 26 bits, with adders
between the butterflies, the products, the selection and the rounding, and
came to 5,889 um2. With one carry-save sum per output, the two transforms
sharing its rows, and the forward sums in 19 and 24 bits, it is 3,910 um2.
The first pass takes 14,554 cells and the second 17,963. In tpz_rdo_loop the
forward and inverse short paths dropped from 50,446 and 52,798 cells to 29,648
and 39,232, and the unit is 35,192 um2. Its worst path still runs from the
quantizer's tag into the dequantizer, and the path from the inverse short
path's output to the loop link has +1,344 ps.

These runs were made on the designs as they stood during their rework. The
rows of tpz_tree, tpz_rmd, tpz_rdo_sched, tpz_rdo_scratch, tpz_tree_lanes and
tpz_rdo_fwd are of the current RTL, and tpz_rdo_pred, now with the chain
and background prediction generators, gave +620 ps with 7,508 flops on it. In
tpz_tree the walk with its reserve and admission has +1,205 ps, and the worst
path runs from the NxN unit's count of decided PUs through the mode map into
the luma unit's candidate costs.
tpz_rdo_scratch failed by 1,043 ps on one unbuffered gate with a fanout of 57
between the commit size and the store and RAM addresses, and now registers the
read position, the bank select and one read address per bank. tpz_tree_lanes
gave 191,158 cells at +573 ps while every stale unit of the hold pool chose
its chunk of the returned edge through its own 8:1 mux, and with one rotation
per edge and entry it is 134,621 cells, of which tpz_tree_pool takes 65,782,
the substitution 20,933 and the commits 5,856. The DC sum of
tpz_rdo_pred was one serial chain of 64 adds (-3,377 ps) and is now eight
partial sums and their total in the next cycle. tpz_rmd came to 614,679 cells
at -194 ps in an earlier run, on a path from PU availability through the
left-row count into the gather's step, and the count is now registered. Its
row is the unit run ``make synth-unit SYN_UNIT=tpz_rmd`` of the current RTL,
after the predictor's per-lane line multiplexers gave way to one window per
slot of eight lanes, the gather to shifts and centred references, substitution
to units of four samples, the strong ramp to shared multiples and the SATD
accumulators to one term per beat. The predictor and the SATD are now its
largest parts, at about 133,000 and 119,000 cells in the synthesis statistics,
and its worst path runs from the SATD's 4x4 result into the sorter's costs.
tpz_rdo_pred also showed a long buffer chain on the fanout of the size decode,
which placement should resolve. The whole-lane runs of tpz_rdo (inverse
passes, transposers, scratch and lane control) did not finish, so those parts
are not timed.

The transform passes now reach the 4-point core by butterflies, build every
constant product from shared 3x, 5x, 9x and 11x multiples with one more add,
and fold the 32-point odd sums over two cycles. In unit runs (``make
synth-unit SYN_UNIT=tpz_rdo_fwd``) the forward pass had 173,166 cells at +483
ps with multiplies, and the first run of the reworked pass gave 107,927
cells and 2,969 flops at -185 ps, because the size select of the second
butterfly and its fanout sat in front of the products. Both butterflies now
sit in the input cycle, which gave the row in the table. The inverse pass row
is a unit run of the multiplier form before the rework (worst path from a data
port into the 32-point odd partial sums), and the reworked inverse pass has not
been synthesized yet.

The transposer row is of the flop form. Each bank is now a RAM of 128 words of
64 bits with the upper half unused, so it maps onto one fakeregfile_128x64 and
a transposer has 16 macros. By the platform's Liberty files that is 16 x
275.2 um2 = 4,403 um2 of macros, against 19,330 um2 for the 66,291 flops of
the flop form alone (0.2916 um2 per DFFHQNx1), so we keep the macros. The macro
form has not been through ``make synth-unit`` yet. In the flop form two paths
failed, and both have been cut.

tpz_rdo_pred picks each sample of the angular reference below zero among the
eight fixed positions of the eight invAngle values, where it multiplied and
searched a whole line before, and it forms strong smoothing and planar with
one product per term instead of two. Its row is of the RTL before that change.

Place and route
~~~~~~~~~~~~~~~

``make pnr`` takes each unit of ``PNR_UNITS`` through the whole OpenROAD flow
behind the flat-port wrapper of ``make synth-unit``: synthesis, floorplan,
placement, clock tree synthesis, global and detailed routing. It uses the same
configuration (``syn/orfs/config.mk``) and constraints (``syn/tpz_top.sdc``) as
``make synth``. By default it runs tpz_out and tpz_ctl, the two units under
40,000 cells, with ``PNR_CORES`` threads (4) and a ``PNR_MEMORY_KB`` cap
(12 GB) on every step. ``syn/pnr_report.tcl`` then extracts the parasitics of
the routed unit with OpenRCX and times it at the slow (WC) and fast (BC)
corners, and ``syn/pnr_summary.py`` writes the table below into
``build/pnr/summary.txt``. The target fails when a net is unrouted, the router
reports a DRC violation, setup or hold slack is negative at either corner, or a
figure is missing. Paths from ``rst_n`` are timed, and the target fails when
the constraints of the routed unit contain a false path.

The constraints give every port a maximum delay of 520 ps and a minimum delay
of 50 ps. Once the clock tree is built, these delays start from the clock's
arrival at one of the unit's own flops, because the flops of the neighbouring
units hang on the same tree. Taken from the clock port instead, every input
path of tpz_ctl failed hold by up to the tree's insertion delay (-422 ps
during clock tree synthesis). The clock has an uncertainty of 100 ps for
setup and 20 ps for hold, for jitter and for the gap between estimated and
extracted parasitics, and a 40 ps transition until the tree exists. Inputs
are driven by a BUFx2 and outputs carry 4 fF, which stand for the
neighbouring units. The repairs before routing aim at 20 ps of setup and hold
slack, because they work on estimated parasitics.

The wrapper brings the configuration ring and tables out as 7,556 pins, which
tpz_ctl drives and tpz_out reads. For tpz_out's 8,326 pins the pin placer
needs a perimeter of 800 um, where 40% utilization gives 245 um, so both units
are placed on a die of 240 um by 240 um instead.

The figures below are of ``make pnr``, tpz_out on the build before the rough
split choice, which no later change touches, tpz_ctl with
``PNR_UNITS=tpz_ctl PNR_CORES=3`` on a revision whose tpz_ctl is the one of
this revision, and tpz_rmd_narrow on this revision with
``PNR_UNITS=tpz_rmd_narrow PNR_CORES=3``. Slack is in ps at
2,600 ps on extracted parasitics, with the total negative slack in
parentheses, and cells count every instance but fill and tap cells.

=======  =======  ========  ===  ============  ==========  ============  =========
Unit     Cells    Unrouted  DRC  Setup WC      Hold WC     Setup BC      Hold BC
=======  =======  ========  ===  ============  ==========  ============  =========
tpz_out  11,460   0         0    +897.2 (0)    +70.7 (0)   +1,352.1 (0)  +31.5 (0)
tpz_ctl  51,954   -         -    +2.9 (0)      +32.4 (0)   -             -
narrow   19,189   0         0    -458.7        +75.3 (0)   +551.1 (0)    +31.2 (0)
                                 (-917.4)
=======  =======  ========  ===  ============  ==========  ============  =========

The row named narrow is tpz_rmd_narrow, the rough split choice of tpz_rmd,
placed and routed alone behind the flat-port top of ``make synth-unit``. Its
flow took 41 minutes with three threads and 6.5 GB. Only two endpoints fail,
the ``choice_wr_value`` outputs, on paths from the ``depth_max`` input that
pass no register and carry the 520 ps port delay at both ends. In tpz_rmd that
path starts at a configuration register and ends in the candidate store, so
the wrapper's delays do not apply there, and ``make synth`` times it with the
rest of tpz_rmd. The rest of tpz_rmd and every part of tpz_tree are not
placed.

tpz_ctl fails ``make pnr``, because its detailed route does not fit in
12 GB. Its row gives the figures that the flow of ``make pnr`` reports after
global routing (estimated parasitics, worst over both corners, every instance
counted), where setup meets by 2.9 ps at ``prdata[23]``. On the build
before the rough split choice it failed there by 1.7 ps.

The first runs of the detailed router, made with a 6 GB cap each so that both
units could route side by side, ran out of memory at 5.8 GB in its first
iteration, and were continued from the global route with the 12 GB default,
one unit after the other. tpz_out then took 9.1 GB and
13 minutes with four threads to route with no violation left. tpz_ctl ran out
of memory again in the first iteration, at 11.7 GB with four threads and at
11.8 GB with two, and on this revision at 11.8 GB with three. Its die is
sized for the pins, and a smaller die or pins on
more than one layer per side may cut the router's memory, but neither has been
tried yet.

``make gl-reset`` checks the routed netlist of each unit in Icarus Verilog
with the ASAP7 cell models (``dv/gl/reset_tb.py`` writes the testbench). Every
flop and input starts as X, the inputs are driven to 0 just after time 0,
``rst_n`` is held low for four cycles, and every valid, ready, enable, irq and
pslverr output must then be 0 or 1 for eight cycles. ``GL_STAGE=synth`` takes
the synthesized netlist of the same run instead. The routed netlist of tpz_out
passes with its eight control outputs known (``make gl-reset-tpz_out``), and so
does the synthesized netlist of tpz_ctl with pready, pslverr, irq and
pic_valid (``make gl-reset-tpz_ctl GL_STAGE=synth``). The routed netlist of
tpz_rmd_narrow passes with ``choice_wr_en`` known (``make gl-reset
PNR_UNITS=tpz_rmd_narrow``). The routed netlist of
tpz_ctl does not exist, because its route did not finish.

The other units (tpz_fetch, tpz_pre, tpz_rmd, tpz_tree and tpz_rdo) are above
40,000 cells and are not placed and routed, neither whole nor at reduced size
or unit by unit. The top-level test on the synthesized netlist of the whole
design is not built, because at 4.1 million cells a gate-level simulation of
tpz_top in Icarus Verilog is not feasible, and ``make synth`` writes only the
block netlists that its timing run stitches.
