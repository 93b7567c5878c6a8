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
@RESULTS@

## Known issues

Targets not met:

@KNOWN_TARGETS@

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

@KNOWN_WEAK@
