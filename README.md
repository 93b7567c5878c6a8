# Tupiza-IMD

Tupiza-IMD is an HEVC Main and Main 10 intra mode-decision and reconstruction
engine for 4:2:0 video. It reads source pictures over AXI4, searches each
64x64 CTU and emits the chosen CU, PU and TU quadtrees, the luma and chroma
modes, the QP and the quantized levels on one 64-bit AXI4-Stream and the
matching reconstruction on another. Entropy coding and in-loop filtering are
downstream blocks.

```
            APB                AXI4 read (128-bit)
             |                        |
         +-------+   picture    +-----------+   desc   +---------+
         |  ctl  |------------->|   fetch   |--------->|   pre   |
         +-------+              | src ring  |          +---------+
          ^   | config ring     +-----------+               |
          |   v (by tag)           ^   ^   ^                v
          |                        |   |   +----------> +---------+
          |                        |   |     source     |   rmd   |
          |                        |   |                +---------+
          |                  +-----------+   jobs   +---------------+
          |                  |    rdo    |<-------->|     tree      |
          |                  |  2 lanes  | results, |  final store  |
          |                  |  scratch  | commits  |               |
          |                  +-----------+          +---------------+
          |   picture done   +---------+                    |
          +------------------|   out   |<-------------------+
                             +---------+
                              |       |
                           syntax   reconstruction
                         (AXI4-Stream, 64-bit, each)
```

## Features

What the current build does. Both output streams are checked bit for bit
against the C++ model, so every unit on the path is checked through them,
except where a line below says otherwise.

- APB4 register file with a ten-entry configuration ring, four queued
  pictures, PUSH checks with refusal reasons, picture-done interrupt, two
  banks of firmware-loaded rate tables, and per-picture search settings: the
  depth range, the transform split, strong smoothing, rough list caps and RDO
  counts per depth, and the two cycle-guard levels
- AXI4 read manager with one ID, up to eight bursts outstanding, 4 KB
  splits, CTU-pair row segments and merged contiguous rows, P010 and 8-bit
  planar source at 8 or 10 coded bits, widths and heights in steps of 8,
  picture edges padded by repetition, and a 2:1 downsampled copy of every CTU
- Roberts-cross preprocessing of the downsampled CTU into depth ranges, TU
  depth limits and seed modes (built, but its result is not used yet and is
  checked only by the unit's assertions)
- open-loop rough search on original samples over every PU the depth range
  reaches: candidate lists from the parent's modes and the neighbouring PUs,
  a 35-mode predictor at 32 samples per cycle with smoothing and strong
  smoothing, 4x4 and 8x8 Hadamard SATD with half SATD for 64x64 and 32x32
  PUs, and a sorted candidate store
- two RDO lanes at 16 samples per cycle with prediction in all 35 modes,
  forward and inverse 4x4 DST and 4- to 32-point DCT, quantization over the
  whole QP range of both bit depths, reconstruction, SSE, rate estimates,
  two scratch buffers per lane with commits into the final store, one
  original cache shared by both lanes whose fill of the next CTU overlaps
  the current CTU's jobs, and a 4x4 loop path per lane with an eight-slot
  loop store, references spliced from either lane's earlier reconstructions
  and substituted in the lane, and commits from loop slots
- the full encoder search: CUs from 64x64 to 8x8 with NxN at 8x8, implicit
  splits at the picture edge, up to three luma candidates per PU, the
  transform split of the first-ranked candidate, five chroma candidates,
  split against unsplit for every CU, a fixed order for every tie, and the
  nominal count with its two guard levels; NxN PUs run as loop jobs, the
  next CTU is taken while the current one runs, and edge maps sit in 64 RAM
  banks
- MPM coding and both output streams under back-pressure, with a statistics
  beat per CTU carrying the nominal count and the guard flags

## Documents

- `doc/interface.rst`: ports, registers, APB, AXI and stream behaviour
- `doc/algorithm.rst`: the bit-exact algorithm, the search and both packet
  formats
- `doc/preprocessing.rst`: what tpz_pre computes
- `doc/microarchitecture.rst`: units, handshakes, schedules and stores
- `doc/verification.rst` and `doc/test_plan.rst`: what is checked and how
- `doc/design_review.rst`: the review of the plan and the tests that cover it
- `sw/tpz_regs.h`: register offsets and fields for software

## Build and test

The checks need Verilator 5, slang, Yosys with read_slang, SymbiYosys with
bitwuzla, eqy, g++, Python 3 and ffmpeg. `make elab` and `make synth` also
read the ASAP7 views of the OpenROAD flow named by `FLOW_HOME`.

```
make lint test elab
```

`.ci/run` installs ffmpeg, runs that command and then `make coverage formal
mutants`. `make test` builds the C++ model and its self-tests, the unit
testbenches of tpz_fetch, tpz_rmd, tpz_rdo and the RAM wrappers and the
top-level harness, generates the test pictures with ffmpeg and runs the test
lists. Each test program ends with a line `N passed, N failed`. A test marked
as a known failure in its list still runs and is reported, but does not fail
the run. `make perf` runs the long pictures (1920x1080 and the 3840x2160
target picture) outside CI, and `make synth` runs synthesis and timing.

## Measured results

All figures come from the make targets named beside them, run on the current
build.

| Figure | Value | Target |
|---|---|---|
| Model self-tests | 334 passed, 0 failed | `make test-model` |
| Top-level tests, bit-exact with all three invariants, 200-cycle latency and 10% stalls by default | 44 passed, 0 failed, 7 known failures (the cycle budgets below) | `make test-top` |
| tpz_rdo unit tests | 24 passed, 0 failed, 7 known failures (the lane latencies below) | `make test-rdo` |
| tpz_rmd unit tests | 14 passed, 0 failed | `make test-rmd` |
| tpz_fetch unit tests | 17 passed, 0 failed | `make test-fetch` |
| RAM wrapper tests, behavioural against macro tiling | 18 passed, 0 failed | `make test-ram` |
| CTU period, 10-bit noise at QP 22, 200-cycle latency and 10% stalls, depths {3,4} / {2,3} / {1,2} / reset range (target 3,000) | mean 6,860 / 7,278 / 5,834 / 6,761, worst 7,087 / 7,598 / 6,085 / 7,011 cycles | `make test-top` (cycles_target_noise_depth34, 23, 12, reset) |
| Nominal count of the same CTUs | 4,633 / 3,764 / 3,202 / 3,987 | `make test-top` (same tests) |
| RDO lane latency from the first prediction beat (accept + 4), 4x4 block path / 8x8 / 16x16 / 32x32 (limits 28, 64, 210) | 9 / 28 / 64 / 212 cycles, with no background block ahead | `make test-rdo` (latency_*) |
| 4x4 loop turn, first prediction beat of one loop job to that of a job spliced from it (architecture: 9) | 9 cycles, 10 for the second job of a lane's pair | `make test-rdo` (loop_chain) |
| RDO lane issue interval, 4x4 / 8x8 / 16x16 / 32x32 | 1 / 4 / 16 / 64 cycles | `make test-rdo` |
| tpz_rmd cycles per CTU with every list at 10, depths {0,1} / {1,2} / {2,3} / {3,4} / 0 to 4 | 2,628 / 2,618 / 2,623 / 2,890 / 6,763 at most | `make test-rmd` (depth_*) |
| Fetch period per CTU at 200-cycle latency, P010 / 8-bit planar | 1,286 / 1,603 (budget 1,296 / 1,664) | `make test-fetch` (budget_p010, budget_planar8) |
| Worst slack at 2,600 ps, units alone, slow corner, before placement | see `doc/verification.rst`; the whole design did not finish synthesis | `make synth-unit`, `make synth` |
| Formal proofs, unbounded | 5 of 5 proved | `make formal` |
| Line / branch coverage of the RTL over the top-level tests | 97.3% / 98.1% | `make coverage` |
| Test plan cover points hit | 37 of 40, 3 excluded with reasons (see known weaknesses) | `make coverage` |
| Mutants of tpz_ctl, tpz_fetch, tpz_rmd, tpz_rdo, tpz_tree and tpz_out (26 rows) | 21 killed (rows 38 to 40 in a run of the moved and new rows), 2 proved equivalent by eqy (2, 30), 1 waived (17); the last local run had not finished rows 36 (eqy proof) and 37 (waiver) | `make mutants` |
| Whole CI run (`.ci/run`), 8 cores | 31 minutes for lint, tests, elab and coverage beside a `make perf` run, then formal and mutants for more than 20 minutes | |

## Known issues

Targets not met:

- Target 1 is missed by more than two times. On 10-bit noise at QP 22 the
  CTU period is 5,834 to 7,278 cycles (`make test-top`,
  cycles_target_noise_*), even though every CTU there reaches both guard
  levels. The lanes now close the 4x4 loop in 9 cycles, but tpz_tree issues
  the next NxN PU only after the current PU's decision, so the loop is not
  used speculatively, and a dependent job reaches a lane 5 cycles after the
  result it waits for, against the 2 cycles of the architecture. The
  1920x1080 picture of `make perf` runs at 6,920 cycles per CTU on this
  build, and the 3840x2160 target picture ran whole on the build before this
  rework of the schedule at 8,050 cycles per CTU, both bit-exact.
- The nominal count reads 1.5 to 2 times below the real cycles, so the guard
  does not bound the CTU time. tpz_tree's checker compares the two, but that
  assertion is switched off, with the reason in its bind file.
- The chain latency of a 32x32 block is 212 cycles from its first prediction
  beat, 2 over the architecture's 210. Chain jobs are not read out ahead of
  background blocks: a lane holds a chain job at accept until a larger block
  ahead of it has passed, so an 8x8 chain job offered behind a 32x32 block
  returns 192 to 215 cycles later. The seven latency tests of `make test-rdo` that put a
  chain job behind a larger block, or measure 32x32, fail.
- tpz_rmd takes 6,763 cycles per CTU over the whole depth range at the
  largest caps (`make test-rmd`), which the reset settings use until tpz_pre's
  ranges are wired in. Every two-depth range is under 2,900.
- The whole design has not been synthesized: the hierarchical run stops at
  the 14 GB memory cap in the fine technology mapping, before ABC, after
  about 20 minutes, and tpz_rdo alone stops in the same pass. Timing is known
  per unit only (`make synth-unit`, figures in `doc/verification.rst`), and
  most of the tpz_rdo lane (inverse passes, transposers, scratch, lane
  control) and the final tpz_rmd are not timed.

Features not built yet:

- Chain priority on the lanes' block path (double-buffered transposers with
  chain jobs read out first), and out-of-order results other than between a
  lane's loop path and block path.
- In tpz_tree: speculative NxN PUs from both candidates' reconstructions,
  the 4x4 transform split of the 2Nx2N candidate as a second loop context,
  the next 8x8 CU issued from the first-ranked candidate's reconstruction,
  all five chroma candidates at once, the unsplit hypothesis beside the
  children's subtree, and the next dependent job within 2 cycles.
- tpz_pre's depth ranges, TU depth limits and seeds are not used, and the
  fast decisions (early RDO skip, RQT early termination) are not built, so
  the search covers the picture's whole depth range. The early skip is
  specified but not built.
- Abort, AXI error responses (ignored), per-row QP, bank locking of the rate
  tables and the full register map are not built. A rate-table write takes
  effect at once, so a write while a CTU is in flight can change that CTU's
  costs.
- The model has no exhaustive search yet, so the J of the search has not been
  measured against it.

Known weaknesses:

- The loop turn slips by a cycle or more when both lanes predict 8x8 to
  32x32 blocks at once, because each lane has one cache read a cycle and a
  loop job borrows the other lane's. A lane takes at most 16 loop jobs in
  flight.
- The original cache keeps two whole CTUs in 12 RAMs (184,320 bits), more
  than the architecture's two 32x32 quadrants plus chroma, because a CTU
  start fills a whole half.
- The synthesis view of every tiled RAM holds its last read word in flops.
- tpz_out holds one CTU of the final store at a time, so a long stall on one
  stream holds up the other after about one CTU.
- In the bottom CTU row tpz_fetch writes the padding rows itself and holds
  `rready` low meanwhile, up to about 100 cycles per CTU.
- `prdata` and `pslverr` come combinationally from `paddr` through a read
  multiplexer.
- The picture-done tag FIFO of tpz_out is checked in simulation only, not
  proved.
- CI takes about 50 minutes on 8 cores, over the half hour it should, most of
  it in the top-level list (now 50 tests), its second run for coverage and
  the mutant builds, so a 2-core machine will take well over an hour.
- Toggle coverage is not measured, and the mutants of tpz_pre are drawn but
  not run, because it has no testbench of its own and its result is unused.
- Three cover points are excluded in `dv/coverage/exclusions.txt`. No
  top-level test now pushes a picture in the cycle another is released (it
  happened before the schedule changed, and the formal proof of the queue
  covers it), and no top-level test makes a lane lend its cache port to the
  other lane's loop path, because tpz_tree never needs it. The rdo unit tests
  may reach the lending, but their coverage is not measured.
- tpz_tree_edge has no unit testbench. Its copies move only the bottom row
  and right column of a region, which rests on an argument about what later
  jobs read and on the bit-exact top-level tests.
- The model's encoder and decode path share their prediction, transform and
  quantization code, so the decode-path check shows that the syntax is
  complete, while those functions rest on the model's hand-worked self-tests
  and on the unit testbenches.
