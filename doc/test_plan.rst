Test plan
=========

Tupiza-IMD is checked at the top level against the C++ transaction-level model
in ``dv/model``, which is written from the algorithm and interface
specifications alone. The Verilator harness drives APB, serves AXI reads from
a memory model with programmable latency and takes both streams through sinks
with random stalls. Every run checks three invariants:

* both streams match the model bit for bit
* the model's decode path, which rebuilds samples from the syntax stream
  alone, matches the reconstruction stream
* every CTU header carries its own picture's ID, tag, QP and bit depth

The bound checker modules in ``rtl/chk`` add concurrent assertions on every
handshake, FIFO and store ownership rule, and every simulation runs with them
and from random initial state.

Tests in the current build
--------------------------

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
``test-rdo``                both lanes on 16x16 luma and 8x8 chroma DC jobs
                            against the model's prediction, transforms,
                            quantization and rates, at both bit depths, QPs 0
                            to 51, chroma offsets, extreme and noisy content,
                            random gaps and back-pressure, slot changes and
                            reset in mid-traffic
``test-top``                pictures of several sizes, both formats and both
                            bit depths at several QPs, back to back, under
                            200-cycle latency and 10% stalls, bit-exact with
                            the three invariants; the same pictures under two
                            stall seeds and two latencies give identical
                            streams; every PUSH refusal reason, unmapped
                            accesses and W1C writes meeting a set
                            (apb_errors); a full ring of six pictures in
                            flight and four queued (ring_full_one_ctu)
==========================  ==================================================

``make formal`` proves the picture queue of tpz_ctl, the AXI issue rules of
tpz_fetch and the FIFOs and stream stages of tpz_out, ``make coverage``
measures line and branch coverage over the top-level list, and ``make
mutants`` runs the one-line faults of ``dv/mutants/mutants.tsv`` against the
tests named in that table (see the verification document).

Planned tests
-------------

These need features that the current build does not have yet.

==========================  ==================================================
Test                        What it will show
==========================  ==================================================
edge splits                 widths and heights ending on 8 samples
                            (1920x1080, 200x120) with implicit splits
all-4x4 noise               cycles per CTU on 10-bit noise at QP 22 with depth
                            range {3,4}, and the nominal count never below the
                            measured cycles
second 64x64 candidate      flat and gradient content with range {0,1} where
                            the second 64x64 candidate wins
rough search time           tpz_rmd cycles per CTU with the largest caps
mixed quadrant              planar and DC scored beside angular seeds, and
                            the quality run against exhaustive search
8x8 transform split         cycles per CTU with ranges {3,4} and {2,3} on
                            textured content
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
reset                       reset in mid-traffic and an access in the first
                            cycle after it
==========================  ==================================================
