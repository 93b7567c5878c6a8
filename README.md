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
  two scratch buffers per lane with commits into the final store, and a
  one-beat path for 4x4 blocks
- the full encoder search: CUs from 64x64 to 8x8 with NxN at 8x8, implicit
  splits at the picture edge, up to three luma candidates per PU, the
  transform split of the first-ranked candidate, five chroma candidates,
  split against unsplit for every CU, a fixed order for every tie, and the
  nominal count with its two guard levels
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
| Top-level tests, bit-exact with all three invariants, 200-cycle latency and 10% stalls by default | 32 passed, 0 failed, 3 known failures (the cycle budgets below) | `make test-top` |
| tpz_rdo unit tests | 15 passed, 0 failed, 6 known failures (the lane latencies below) | `make test-rdo` |
| tpz_rmd unit tests | 14 passed, 0 failed | `make test-rmd` |
| tpz_fetch unit tests | 17 passed, 0 failed | `make test-fetch` |
| RAM wrapper tests, behavioural against macro tiling | 16 passed, 0 failed | `make test-ram` |
| CTU period, 10-bit noise at QP 22, depths {3,4} / {2,3} / {1,2} (target 3,000) | 9,906 / 9,464 / 6,289 cycles | `make test-top` (cycles_noise_depth34, 23, 12) |
| Nominal count of the same CTUs | 4,633 / 3,764 / 3,202 | `make test-top` (same tests) |
| Cycles per CTU, 352x288 P010 10-bit noise, reset settings, push to last beat | 8,001 | `make test-top` (noise_p010_bd10_qp22) |
| Cycles per CTU, 1280x720 P010 10-bit gradients, reset settings | 7,908 | `make test-top` (gradients_720p_p010_bd10_qp27) |
| RDO lane latency from job accept, 4x4 / 8x8 / 16x16 / 32x32 (limits 28, 64, 210 from the first prediction beat, 4 cycles after accept) | 13 / 32 / 68 / 216 cycles | `make test-rdo` (latency_*) |
| RDO lane issue interval, 4x4 / 8x8 / 16x16 / 32x32 | 1 / 4 / 16 / 64 cycles | `make test-rdo` |
| tpz_rmd cycles per CTU with every list at 10, depths {0,1} / {2,3} / {3,4} / 0 to 4 | 2,634 / 2,863 / 3,834 / 7,983 at most | `make test-rmd` (depth_*) |
| Fetch period per CTU at 200-cycle latency, P010 / 8-bit planar | 1,286 / 1,603 (budget 1,296 / 1,664) | `make test-fetch` (budget_p010, budget_planar8) |
| Formal proofs, unbounded | 5 of 5 proved | `make formal` |
| Line / branch coverage of the RTL over the top-level tests | 97.5% / 98.8% | `make coverage` |
| Test plan cover points hit | 36 of 36, none excluded | `make coverage` |
| Mutants of tpz_ctl, tpz_fetch, tpz_rmd, tpz_rdo, tpz_tree and tpz_out (26 rows) | 21 killed, 3 proved equivalent by eqy, 2 waived | `make mutants` |
| Whole CI run (`.ci/run`), 8 cores | 27 minutes, before the eqy proof of mutant 36 joined it (7 minutes more, measured alone) | |

## Known issues

Targets not met:

- Target 1 is missed by about three times. The encoder runs each step of a
  hypothesis to its results before the next, the lanes return results in
  issue order with no priority for chain jobs, and the lanes take no jobs
  during each CTU's 193-cycle cache fill, so the CTU period is 6,289 to
  9,906 cycles on noise (`make test-top`, cycles_noise_*). The 3840x2160
  target picture (`make perf`) has not been run to the end.
- The nominal count reads about two times below the real cycles, so the guard
  does not bound the CTU time. tpz_tree's checker compares the two, but that
  assertion is switched off, with the reason in its bind file.
- The chain latency of the lanes, measured from job accept, is 32, 68 and 216
  cycles for 8x8, 16x16 and 32x32 blocks. From the first prediction beat that
  is 28, 64 and 212, so 32x32 is 2 cycles over the architecture's 210 and the
  six latency tests of `make test-rdo`, which count from accept, fail.
- tpz_rmd takes 3,834 cycles per CTU with depths {3,4} and 7,983 with the
  whole range at the largest caps (`make test-rmd`), against about 2,560 plus
  setup in the architecture's budget. The chain of dependent 4x4 PUs adds
  about 1,300 cycles.
- `make synth` exists but the full design has not been synthesized: two flat
  runs of the earlier build ran out of the machine's memory in the mapper
  (7.8 GB and 15.8 GB), and the hierarchical setting has not been run. Timing
  at 2,600 ps is therefore not known, and the worst paths have not been read.
- With the reset settings (the whole depth range) the nominal count passes
  both guard levels in nearly every CTU, so most CUs below 64x64 take the
  fallback. Narrower depth ranges, as tpz_pre will give, stay inside them.

Features not built yet:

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

- tpz_tree keeps its edge maps in 153,600 bits of flops instead of RAM
  wrappers. Yosys runs out of memory lowering them, so `make elab` reads
  tpz_tree_edge as a black box and that module is checked by lint alone.
  Banking the maps into 32 RAMs would fix both.
- tpz_tree runs the chroma candidates in two groups, because two scratch
  buffers per lane leave room for four beside the best, while the nominal
  count assumes five in flight. The 4x4 loop is not closed inside tpz_rdo with
  two contexts and speculative prediction, and the next CU does not start
  from the first-ranked candidate's reconstruction.
- tpz_rdo holds its original cache twice, once per lane, and does not read
  chain jobs out ahead of background blocks, so results never return out of
  issue order.
- `tpz_tree_eval.sv` has about 850 lines of logic, past the 600-line split.
- The synthesis view of every tiled RAM holds its last read word in flops.
- tpz_out holds one CTU of the final store at a time, so a long stall on one
  stream holds up the other after about one CTU.
- In the bottom CTU row tpz_fetch writes the padding rows itself and holds
  `rready` low meanwhile, up to about 100 cycles per CTU.
- `prdata` and `pslverr` come combinationally from `paddr` through a read
  multiplexer.
- The picture-done tag FIFO of tpz_out is checked in simulation only, not
  proved.
- CI takes about 35 minutes on 8 cores, most of it in the mutant builds and
  the coverage run, so a 2-core machine will take well over an hour.
- Toggle coverage is not measured, and the mutants of tpz_pre are drawn but
  not run, because it has no testbench of its own and its result is unused.
- The model's encoder and decode path share their prediction, transform and
  quantization code, so the decode-path check shows that the syntax is
  complete, while those functions rest on the model's hand-worked self-tests
  and on the unit testbenches.
