# Tupiza-IMD

Tupiza-IMD is an HEVC Main and Main 10 intra mode-decision and reconstruction
engine for 4:2:0 video. It reads source pictures over AXI4, encodes each
64x64 CTU and emits the coding decisions, QP and quantized levels on one
64-bit AXI4-Stream and the matching reconstruction on another. Entropy coding
and in-loop filtering are downstream blocks.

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
          |                  |  2 lanes  | results  |  final store  |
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
  pictures, PUSH checks with refusal reasons, picture-done interrupt and two
  banks of firmware-loaded rate tables (lambdas and bit costs)
- AXI4 read manager with one ID, up to eight bursts outstanding, 4 KB
  splits, CTU-pair row segments and merged contiguous rows, P010 and 8-bit
  planar source at 8 or 10 coded bits, picture edges padded by repetition,
  and a 2:1 downsampled copy of every CTU
- Roberts-cross preprocessing of the downsampled CTU into depth ranges, TU
  depth limits and seed modes (built, but its result is not used yet and is
  checked only by the unit's assertions)
- open-loop rough search on original samples with its own above line,
  reference availability, substitution, Hadamard SATD and a sorted candidate
  store (only the DC candidate reaches the streams)
- two RDO lanes at 16 samples per cycle with prediction, forward and inverse
  8- and 16-point DCT, quantization, reconstruction, SSE and rate estimates
  (8x8 and 16x16 DC jobs in this build)
- Z-order CU walk with neighbour buffers, a double-buffered final CTU store
  with a bank bit per 4x4 block, MPM coding and both output streams under
  back-pressure

The search is restricted for now: every CTU is coded as 16x16 CUs with one
16x16 luma transform block, DC luma prediction and the derived chroma mode, so
width and height must be multiples of 16. The full quadtree, all 35 modes,
the RQT, the fast decisions, reconfiguration rules, abort and per-row QP are
not built yet (see Known issues).

## Documents

- `doc/interface.rst`: ports, registers, APB, AXI and stream behaviour
- `doc/algorithm.rst`: the bit-exact algorithm and both packet formats
- `doc/preprocessing.rst`: what tpz_pre computes
- `doc/microarchitecture.rst`: units, handshakes and stores
- `doc/verification.rst` and `doc/test_plan.rst`: what is checked and how
- `doc/design_review.rst`: the review of the plan and the tests that cover it
- `sw/tpz_regs.h`: register offsets and fields for software

## Build and test

The checks need Verilator 5, slang, Yosys with read_slang, SymbiYosys with
bitwuzla, eqy, g++, Python 3 and ffmpeg. `make elab` also reads the ASAP7
macro views from the OpenROAD flow named by `FLOW_HOME`.

```
make lint test elab
```

`.ci/run` installs ffmpeg, runs that command and then `make coverage formal
mutants`. `make test` builds the C++ model and its self-tests, the unit
testbenches of tpz_fetch, tpz_rdo and the RAM wrappers and the top-level
harness, generates the test pictures with ffmpeg and runs the test lists. Each test program ends with a line `N passed, N failed`.

## Measured results

All figures come from the make targets named beside them, run on the current
build (16x16 CUs and DC prediction).

| Figure | Value | Target |
|---|---|---|
| Model self-tests | 381 passed, 0 failed | `make test-model` |
| Top-level tests, bit-exact with all three invariants, 200-cycle latency and 10% stalls by default | 20 passed, 0 failed | `make test-top` |
| RAM wrapper tests, behavioural against macro tiling | 16 passed, 0 failed | `make test-ram` |
| tpz_fetch unit tests | 15 passed, 0 failed | `make test-fetch` |
| tpz_rdo unit tests | 19 passed, 0 failed | `make test-rdo` |
| Cycles per CTU, 1280x720 P010 10-bit, push to last beat | 1,716 | `make test-top` (gradients_720p_p010_bd10_qp27) |
| Cycles per CTU, 352x288 P010 10-bit noise | 1,774 | `make test-top` (noise_p010_bd10_qp22) |
| Fetch period per CTU at 200-cycle latency, P010 / 8-bit planar | 1,286 / 1,603 (budget 1,296 / 1,664) | `make test-fetch` (budget_p010, budget_planar8) |
| RDO lane latency, 16x16 luma / 8x8 chroma | 90 / 78 cycles | `make test-rdo` (throughput_luma) |
| RDO lane issue interval, 16x16 / 8x8 | 16 / 4 cycles | `make test-rdo` |
| Formal proofs, unbounded | 5 of 5 proved | `make formal` |
| Line / branch coverage of the RTL over the top-level tests | 96.7% / 98.3% | `make coverage` |
| Test plan cover points hit | 33 of 35, 2 excluded with reasons | `make coverage` |
| Mutants of tpz_ctl, tpz_fetch, tpz_rdo, tpz_tree and tpz_out (22 rows) | 19 killed, 2 proved equivalent by eqy, 1 waived | `make mutants` |
| Whole CI run (`.ci/run`), 8 cores | 18 minutes | |

The block's own targets are not measured yet: the 3,000-cycle CTU budget at
2160p needs the full search, the 300-cycle lane idle at picture boundaries the
reconfiguration rules, the 4% J margin against exhaustive search the
exhaustive mode of the model, and the 4,000-cycle abort the abort path.
Synthesis and layout have not been run, and there are no synth or pnr targets
yet.

## Known issues

Features not built yet:

- The search codes 16x16 CUs with DC luma and DM chroma only. Width and height
  must be multiples of 16, so a 1920x1080 picture is refused (it can be pushed
  as 1920x1088). The full quadtree, the other 34 modes, the 4x4 and 32x32
  transforms, the RQT, the 4x4 loop and the cycle guard come next.
- The fast decisions (depth ranges, early RDO skip, RQT early termination) are
  not used, and tpz_pre's result is not consumed, so it is checked only by its
  own assertions. The candidate-list, half-SATD, early-skip and 8x8
  transform-split rules are specified but not built.
- Abort, AXI error responses (ignored), per-row QP, bank locking of the rate
  tables and the strong-smoothing setting are not built. A rate-table write
  takes effect at once, so a write while a CTU is in flight can change that
  CTU's rate estimate.
- The register map has only the registers listed in the interface
  specification.

Known weaknesses:

- Timing at 2,600 ps has not been checked. The design has not been
  synthesized as a whole.
- The RDO lanes keep their transposers in flops (about 49,000) and each lane
  has its own copy of the original cache, twice the storage of one shared
  cache.
- tpz_rdo returns a CTU's source slot after the last quadrant inside the
  picture is read, or at the next CTU start when a quadrant is never used, so
  the last CTU of a run holds its slot until the next CTU starts.
- The synthesis view of every tiled RAM holds its last read word in flops,
  about 7,700 in all, because a macro's output is not defined after a cycle
  without a read.
- tpz_out holds one CTU of the final store at a time, so a long stall on one
  stream holds up the other after about one CTU.
- In the bottom CTU row tpz_fetch writes the padding rows itself and holds
  `rready` low meanwhile, up to about 100 cycles per CTU.
- `prdata` and `pslverr` come combinationally from `paddr` through a read
  multiplexer of about 210 words.
- The picture-done tag FIFO of tpz_out is checked in simulation only, not
  proved.
- Toggle coverage is not measured. Two cover points, a stalled result on each
  RDO lane, are not reached at the top level, because in this build the two
  lanes never offer results in the same cycle, and are excluded with that
  reason (the tpz_rdo testbench stalls results).
- The mutants of tpz_pre and tpz_rmd are drawn but not run, because neither
  unit has its own testbench yet. Mutant 26 survives and is waived: it only
  sets availability bits that tpz_ref_subst ignores, and eqy could not
  partition its module within 15 minutes.
- CI takes about 18 minutes on 8 cores, most of it in the mutant builds. On a
  2-core machine it will take over an hour, more than the half hour aimed at.
- The model's encoder and decode path share their prediction, transform and
  quantization code, so the decode-path check shows that the syntax is
  complete, while those functions rest on the model's hand-worked self-tests.
