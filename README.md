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
  counts per depth, the rough split choice and its margin, and the two
  cycle-guard limits, with a PUSH refused
  where the fallback limit cannot hold the largest reserve of a CTU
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
  PUs, a sorted candidate store, and the rough split choice, which narrows
  each 32x32 and 16x16 CU whose parent has a 2Nx2N hypothesis to its split,
  its unsplit CU or both by the rough costs of its CTU, and takes a CU whose
  parent has none to its split where its children explore no split (the
  shallowest CUs of {0,1}, {1,2}, {2,3} and {2,4}), decided while the CTU is
  ranked
- two RDO lanes at 16 samples per cycle with prediction in all 35 modes,
  forward and inverse 4x4 DST and 4- to 32-point DCT with constant products
  as shift-and-add and the 32-point odd part folded over two beats,
  quantization over the
  whole QP range of both bit depths, reconstruction, SSE, rate estimates,
  two scratch buffers per lane with commits into the final store, one
  original cache shared by both lanes whose fill of the next CTU overlaps
  the current CTU's jobs, a block path whose double-buffered transposers
  (64-bit words of four line neighbours in regfile macros) read chain jobs
  out ahead of background blocks, a chain job taken in the cycle it is
  offered, with results returned by
  ID in the order they finish, and a 4x4 loop path per lane with a 16-slot
  loop store, references spliced from either lane's earlier reconstructions
  and substituted in the lane, commits from loop slots, chain loop jobs ahead
  of the others, and a store of its own for the originals of two 8x8 CUs,
  the next one in z-order loaded ahead
- the full encoder search: CUs from 64x64 to 8x8 with NxN at 8x8, implicit
  splits at the picture edge, up to three luma candidates per PU, the
  transform split of the first-ranked candidate, five chroma candidates
  (in an 8x8 CU every mode a winner can make legal runs from the CU's start
  on the loop path and the mode is picked after the luma decision),
  split against unsplit for every CU that the rough split choice leaves
  both sides, a fixed order for every tie, and the
  nominal count with its chain and beat parts, against which each CU's full
  search and transform split are admitted while the count and the reserve
  of the rest of the CTU stay within their limits; NxN PUs run as speculative loop
  jobs from both candidates of the PU before them, beside the 2Nx2N luma,
  the transform split trial of an 8x8 CU runs as a second loop context, a
  request whose references are still in flight is held and patched from
  the result, so its job reaches the lane 2 cycles after that result, the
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
bitwuzla, eqy, g++, Python 3 and ffmpeg. `make elab`, `make synth` and `make pnr`
also read the ASAP7 views of the OpenROAD flow named by `FLOW_HOME`.

```
make lint test elab
```

`.ci/run` installs ffmpeg and ccache and runs that command with
`COVERAGE=1` together with `make coverage`, so the top-level list runs once
for both, and then `make formal` and `make mutants`. `make test` builds the C++ model and its self-tests, the unit
testbenches of tpz_fetch, tpz_rmd, tpz_rdo and the RAM wrappers and the
top-level harness, generates the test pictures with ffmpeg and runs the test
lists, among them `make quality`, which compares the total J of one-CTU
pictures with the model's exhaustive search. `make quality-tool` builds
`tpz_quality`, which runs the model's search and its exhaustive search on one
picture without the RTL. Each test program ends with a line `N passed, N failed`. A test marked
as a known failure in its list still runs and is reported, but does not fail
the run. `make perf` runs the long pictures (1280x720, 1920x1080 and 3840x2160,
among them whole 3840x2160 pictures of noise and of the fractal in range
{3,4} against the 6,120,000-cycle target), eight seeds of 256x128 noise in
every range and the worst fetch layouts of a layout sweep outside CI, and `make synth` runs synthesis and timing.
`make pnr` places and routes the units under 40,000 cells with the same
configuration and constraints, and `make gl-reset` checks in Icarus Verilog
that their netlists leave reset from X with every control output known, both
outside CI.

## Measured results

All figures come from the make targets named beside them, run on the current
build.

| Figure | Value | Target |
|---|---|---|
| Model self-tests | 482 passed, 0 failed | `make test-model` |
| Top-level tests, bit-exact with all three invariants, 200-cycle latency and 10% stalls by default | 92 passed, 0 failed, 16 known failures (the cycle budgets below) | `make test-top` |
| tpz_rdo unit tests | 49 passed, 0 failed | `make test-rdo` |
| tpz_rmd unit tests, with every rough split choice compared with the model and every CTU's cycles equal with `ROUGH_SPLIT` set and clear | 21 passed, 0 failed | `make test-rmd` |
| tpz_fetch unit tests | 16 passed, 0 failed, 1 known failure (the P010 fetch budget below) | `make test-fetch` |
| RAM wrapper tests, behavioural against macro tiling | 18 passed, 0 failed | `make test-ram` |
| Total J against the model's exhaustive search, one-CTU pictures at QP 22 / 27 / 32 / 37, BD 10 from P010 and BD 8 from 8-bit planar, reset settings (target 3: at most 1.04) | fractal of 64 iterations 1.39 / 1.36 / 1.28 / 1.44 and 1.31 / 1.26 / 1.46 / 1.44, random flat 8x8 blocks 1.19 / 1.16 / 1.39 / 1.29 and 1.20 / 1.50 / 1.38 / 1.30, 60-degree stripes of period 8 and noise 1.00 at every QP; 16 passed, 16 known failures | `make quality` |
| The same with `ROUGH_SPLIT` clear, the search before the rough split choice | fractal 2.18 to 2.47, blocks 1.83 to 2.96, stripes and noise 1.00 | `make quality-tool` (`tpz_quality` with `rough_split=0`) |
| The same in the model with both guard limits at 3,100, and at 65,535 | at 3,100: fractal 1.07 / 1.07 / 1.12 / 1.21 and 1.12 / 1.08 / 1.12 / 1.27, blocks 1.02 / 1.02 / 1.39 / 1.29 and 1.03 / 1.50 / 1.38 / 1.30; at 65,535: fractal 1.07 / 1.07 / 1.09 / 1.11 and 1.09 / 1.05 / 1.09 / 1.14, blocks 1.02 / 1.02 / 1.03 / 1.05 and 1.03 / 1.04 / 1.04 / 1.05; stripes and noise 1.00 at both | `make quality-tool` (`tpz_quality` with `guard=3100` and `guard=65535`) |
| CTU period, test picture of 10-bit noise (noise_256x128, whose geq noise repeats a 14-row strip and has Cb equal to Cr) at QP 22, 200-cycle latency and 10% stalls, default guard limits, depths {3,4} / {2,3} / {1,2} / {0,1} / reset range (target 3,000) | mean 4,350 / 7,598 / 6,131 / 4,613 / 6,769, worst 4,403 / 7,731 / 6,254 / 4,718 / 6,950 cycles | `make test-top` (cycles_guard_noise_depth34, 23, 12, 01, cycles_target_noise_reset, cycles_period_noise_reset) |
| The same on eight 256x128 pictures of seeded 10-bit noise (noise_seed1 to noise_seed8, geq's random state seeded in every row with st()), largest over the seeds | mean 4,402 / 7,746 / 6,553 / 5,155 / 6,878, worst 4,537 / 8,021 / 7,038 / 6,132 / 7,789 cycles (seeds 1, 7, 1, 1, 1 and 5, 7, 5, 5, 5) | `make perf` (cycles_guard_noise_seed*, cycles_target_noise_seed*_reset, cycles_period_noise_seed*_reset) |
| The same on the fractal at QP 27, {3,4} / {2,3} / {1,2} / {0,1}, held in {2,3} / {1,2} / {0,1} to means of 6,868 / 5,942 / 4,693 and worst periods of 8,160 / 7,505 / 6,120 | mean 4,266 / 6,830 / 6,061 / 4,670, worst 5,261 / 7,690 / 7,419 / 6,089 cycles; the {1,2} mean misses its figure | `make test-top` (cycles_guard_mandel_*, cycles_period_mandel_*) |
| Nominal count of the noise CTUs, and the encoder's real cycles from first job to last result | count 2,596 / 2,590 / 2,564 / 2,432 / 2,432, never above GUARD_FALLBACK; real 4,295 / 7,512 / 5,986 / 4,266 / 5,938 mean | `make test-top` (same tests, tpz_tree_chk) |
| RDO lane latency of a chain job from the first prediction beat (accept + 4), 4x4 block path / 8x8 / 16x16 / 32x32 (limits 28, 64, 210) | 9 / 28 / 64 / 210 cycles, also behind one or two background blocks of any size, and the same from the first offer | `make test-rdo` (latency_*) |
| Issue of a dependent job, result taken to job on the lane port (architecture: 2) | at most 2 cycles for every request offered before its result, 4 cycles for one offered after it, as chroma blocks and the next 32x32 block of a candidate still are | `make test-top` (tpz_tree_chk, a_issue_delay) |
| 4x4 loop turn, first prediction beat of one loop job to that of a job spliced from it (architecture: 9) | 9 cycles, 10 for the second job of a lane's pair, also with blocks predicted on both lanes; asserted on every loop job whose original was loaded when it was taken | `make test-rdo` (loop_chain*) |
| RDO lane issue interval, 4x4 / 8x8 / 16x16 / 32x32 | 1 / 4 / 16 / 64 cycles | `make test-rdo` |
| tpz_rmd cycles per CTU with every list at 10, depths {0,1} / {1,2} / {2,3} / {3,4} / 0 to 4 | 2,628 / 2,618 / 2,623 / 2,890 / 6,763 at most, the same with `ROUGH_SPLIT` set and clear | `make test-rmd` (depth_*) |
| Fetch period per CTU at 200-cycle latency, the mean over whole CTU pairs of a picture (descriptor of its second CTU to its last descriptor, or of its first CTU in a picture one CTU wide), 1280x128 with packed strides and the luma base on a 4 KB boundary (chroma 64 bytes past one, Cr 128 bytes in 8-bit planar), P010 / 8-bit planar | 1,324 / 1,648 against budgets of 1,296 / 1,664. The P010 budget is missed | `make test-fetch` (budget_p010, a known failure, and budget_planar8) |
| Fetch period per CTU in the same measure at 200-cycle latency, over a sweep of 3,780 runs: sizes 64x512, 128x512, 192x512, 200x512, 256x512, 320x384, 640x192, 1000x128, 1216x128, 1280x128, 1352x128, 1920x128, 3840x64 and 4096x64; strides the packed stride plus 64k bytes for k from 0 to 64 on both planes together, and 70 random pairs per size and format drawn for this sweep, each stride the packed stride plus a random multiple of 64 bytes below 4,096; seven pictures a run with the luma base 0 to 384 bytes past a 4 KB boundary in steps of 64, Cb 64 and Cr 128 bytes further; worst rows, P010 / 8-bit planar | 1,376 / 1,680 at 1280x128, 1,444 / 1,702 at most over the swept sizes of an even number of CTU columns (128x512 / 256x512), 1,442 / 1,761 at 1216x128 and 2,615 / 3,248 at 64x512. The 8-bit budget held on 7,813 of the 13,230 8-bit pictures, among them every picture of an even number of CTU columns whose luma base is a multiple of 256 bytes, and on none of an odd number of CTU columns. The P010 budget held on 261 of the 13,230 P010 pictures, among them every picture of an even number of CTU columns up to 1,352 wide with both strides at 4,096 bytes. It was missed on every picture of 3840x64 and 4096x64, on every picture of an odd number of CTU columns except 64x512 with packed strides, and at every swept base of 1280x128 with packed strides (1,319 to 1,375). These figures are not bounds for other sizes, strides or bases, nor for the period of one CTU pair (see Known issues) | `make perf` (layout_*, the worst rows of the sweep) |
| Whole design at 2,600 ps, slow corner, setup only, before placement with paths from `rst_n` cut (the reset net is not buffered yet), with clock uncertainty, transition, driving cell and load, 35 of 35 blocks synthesized (cells, flops, macros, area, worst slack) | 4,137,475 cells, 229,276 flops, 522 macros, 610,954 um2, -106.3 ps; table per unit in `doc/verification.rst` | `make synth` (steps `synth-elab`, `synth-blocks`, `synth-time`) |
| Place and route of tpz_out (11,460 cells), stock OpenROAD flow to detailed route, extracted parasitics, setup and hold at the slow (WC) and fast (BC) corners with `rst_n` timed | every net routed, no router DRC violation, setup +897.2 / +1,352.1 ps and hold +70.7 / +31.5 ps at WC / BC | `make pnr` |
| Place and route of tpz_ctl, reset margin 3 | fails: detailed route runs out of memory at 15.8 GB under a 16 GB cap; after global route, setup +3.4 ps | `make pnr` (`PNR_UNITS=tpz_ctl PNR_CORES=2 PNR_MEMORY_KB=16000000`) |
| Place and route of tpz_rmd_narrow (19,189 cells), the rough split choice of tpz_rmd, behind the flat ports of `make synth-unit` | every net routed, no router DRC violation, hold +75.3 / +31.2 ps at WC / BC, setup +551.1 ps at BC; setup fails by 458.7 ps at WC on the two paths from the `depth_max` port to the `choice_wr_value` ports, which carry the 520 ps port delay at both ends, and on no other endpoint (total -917.4 ps) | `make pnr` (`PNR_UNITS=tpz_rmd_narrow PNR_CORES=3`) |
| Gate-level reset from X in Icarus, every control output known after reset | tpz_out routed netlist, 8 outputs; tpz_rmd_narrow routed netlist, 1 output; tpz_ctl synthesized netlist with the reset margin of 3, 4 outputs | `make gl-reset` (`PNR_UNITS=tpz_rmd_narrow` for tpz_rmd_narrow, `GL_STAGE=synth` for tpz_ctl) |
| Formal proofs, unbounded | 5 of 5 proved | `make formal` |
| Line / branch coverage of the RTL over the top-level tests | 97.4% / 97.6% | `make coverage` |
| Test plan cover points hit | 44 of 44, none excluded | `make coverage` |
| Mutants of tpz_ctl, tpz_fetch, tpz_rmd, tpz_rdo, tpz_tree and tpz_out (27 rows) | 23 killed (6 of them by bounded formal checks), 2 proved equivalent by eqy (2, 30), 2 waived (17, 37) | `make mutants` |
| Whole CI run (`.ci/run`) in a fresh clone with an empty HOME, eight make and test jobs on an 8-core machine | 17.6 minutes (checks 639 s, formal 26 s, mutants 389 s), 726 passed and 0 failed over every test program, 33 known failures | |
| Mutant phase of the same run, with ccache | 389 s, 27 of 27 passed: unmutated builds 80 s, top-level rows 49 to 74 s, tpz_rdo rows 45 to 200 s | `make mutants JOBS=8` |

## Known issues

Targets not met:

- Target 1 is missed by two to three times. With the default guard limits
  the CTU period is 4,350 to 7,598 cycles on the test picture of 10-bit noise
  at QP 22 and 4,266 to 6,830 on the fractal at QP 27 over the four two-depth
  ranges (`make test-top`, cycles_guard_*, listed as known failures). Over
  eight seeds of 256x128 noise the largest means are 4,402 to 7,746 and the
  worst CTU 8,021 (`make perf`, cycles_guard_noise_seed*). The best figures of
  earlier builds were 4,901 to 6,776 on the noise picture. The 1920x1080
  picture of `make perf` ran at 6,668 cycles per CTU with a mean period of
  6,646, bit-exact, on an earlier build, and the two 3840x2160
  pictures of `make perf` (noise and fractal in {3,4}) have not been run to
  the end on this build.
- The nominal count never exceeds GUARD_FALLBACK, but the real cycles of the
  encoder are 1.6 to 3.0 times the count, so the guard does not bound the CTU
  time yet. tpz_tree's checker compares the two, and that assertion stays
  switched off, with the reason in its bind file. The count charges the
  schedule of the specification, which the hardware does not run yet (see
  Features not built), and it admits full searches and transform splits
  against that schedule. Ranges {2,3} and {1,2} therefore run more split
  trials and are slower than under the earlier fixed limits (5,806 and 4,901
  before).
- The fractal's {1,2} period is longer than on an earlier build: a mean of
  6,061 cycles against 5,942, with a worst CTU of 7,419 against 7,505
  (`make test-top`, cycles_period_mandel_depth12, a known failure). Its
  {2,3} and {0,1} periods are within the earlier figures (6,830 and 4,670
  mean against 6,868 and 4,693). The rough split choice takes the shallowest
  CUs of these ranges to their split alone where their children explore no
  split, and tpz_tree hands over from one CU to the next sooner, 12 cycles
  from the last result to the next CU's first job on average in {1,2}
  (tpz_tree_chk in the same test). A 16x16 or 32x32 CU of {1,2} still runs
  its chroma candidates in two groups after its luma decision, and running
  that chroma beside the next CU's luma (see Features not built) is what the
  rest of the gap needs.
- The chain costs of the count (30, 66 and 212 cycles per 8x8, 16x16 and
  32x32 block) leave out the 4 cycles from a lane's accept to its first
  prediction beat, so the shortest real chains are 34, 70 and 216. They are
  to be raised with the specification, the model and the PUSH floor once
  the nominal check can be switched on.
- tpz_rmd takes 6,763 cycles per CTU over the whole depth range at the
  largest caps (`make test-rmd`), which the reset settings use until
  tpz_pre's ranges are wired in. Every two-depth range is under 2,900.
- Target 3 is missed. At the reset settings the total J of the one-CTU
  quality pictures is 1.26 to 1.46 times that of the model's exhaustive
  search on the fractal and 1.16 to 1.50 times on random flat 8x8 blocks, and
  within 1.04 only on stripes and noise (`make quality`, the 16 rows marked
  known=quality). Over the whole depth range a full search of every 8x8 CU
  of such a CTU is charged 3,072 nominal cycles, so at the reset limits of
  2,600 its last CUs take the fallback. The rough split choice spends the
  budget on the side its rough costs favour, but rough costs of different
  CU sizes are a weak guide, so it cannot keep every unsplit hypothesis that
  wins. With the choice clear the fractal comes to 2.18 to 2.47 and the
  blocks to 1.83 to 2.96 (`make quality-tool` with `rough_split=0`). Where
  no CU takes the fallback (`make quality-tool` with `guard=65535`) the
  fractal still comes to 1.05 to 1.14 and the blocks to 1.02 to 1.05. That
  loss lies in the search itself, which keeps at most three luma candidates
  per PU (two for NxN PUs), tries the transform split of the first-ranked
  candidate only and one level deep, and scores rough lists of at most 10 of
  the 35 modes. In a copy of the model, rough lists of all 35 modes with
  eight candidates per PU and no guard brought the fractal to 1.00 to 1.042,
  which is several times the rough search and lane work that the CTU period
  allows. The same holds for stripes at other angles and periods: 64x64
  stripes at 33 degrees with a period of 15 samples come to 1.24 to 1.44 at
  the reset settings and 1.14 to 1.32 with no guard (`make quality-tool`, on
  a picture written outside the make targets), and all 35 modes in the rough
  lists bring them to 0.99 to 1.06 in the copy of the model. The narrowing
  of the shallowest CUs in two-depth ranges and the shorter handover in
  tpz_tree leave the reset-range streams of the quality pictures as they
  were.
- The fetch budgets of 1,296 cycles per CTU in P010 and 1,664 in 8-bit
  planar hold only for some layouts. The P010 budget is missed on the
  1280x128 picture with packed strides and the luma base on a 4 KB boundary,
  at 1,324 cycles per CTU (`make test-fetch`, budget_p010, marked
  known=fetch-budget), and in the layout sweep of the second fetch row it
  held on 261 of the 13,230 P010 pictures. The maxima of that row are
  means over the whole CTU pairs of pictures of the swept sizes and strides.
  The period of one CTU pair can be longer, and so can other layouts,
  because every row segment that a 4 KB boundary splits costs one more
  burst, and in the worst case a boundary falls inside every row segment of
  a pair. The table gives the period of the second CTU pair of a 256x64
  picture (depths {0,0}, one candidate per list, 200-cycle latency, no
  stalls), as half the time from the last read beat of CTU 1 to that of CTU
  3, measured outside the make targets. Bases are in bytes past a 4 KB
  boundary. The first four have their bases within the swept range and
  strides on 64-byte multiples, and they are within the maxima of that
  row over the sizes of an even number of CTU columns (1,444 in P010 and
  1,702 in 8-bit planar). The three P010 rows among them are above the P010
  budget and the third row is within the 8-bit budget. The last two, with
  bases outside the swept range, are above those maxima.

  | Format | Luma base | Chroma bases | Strides | Cycles |
  |---|---|---|---|---|
  | P010 | 64 | 128 | 640 / 1,984 | 1,372 |
  | P010 | 128 | 192 | 2,496 / 1,792 | 1,378 |
  | 8-bit planar | 192 | 256 / 320 | 2,688 / 1,216 | 1,656 |
  | P010 | 256 | 320 | 768 / 1,600 | 1,304 |
  | P010 | 1,152 | 3,200 | 512 / 512 | 1,472 |
  | 8-bit planar | 3,648 | 3,008 / 1,600 | 256 / 640 | 1,736 |

  No bound over every legal layout has been measured.
- `make pnr` fails. tpz_ctl, the second of the two units under 40,000
  cells, does not finish its detailed route. Its flat-port top brings the
  configuration ring and tables out as 7,556 pins, and the detailed router
  grows from 2.2 GB to past 15.7 GB within the first tenth of its first
  iteration. With the reset margin of 3 it was run twice with 2 cores and a
  16 GB cap (`make pnr PNR_UNITS=tpz_ctl PNR_CORES=2
  PNR_MEMORY_KB=16000000`): on the 240 um die of the configuration, global
  route meets setup by 3.4 ps and detailed route runs out of memory, and on
  a 400 um die, tried on a copy of the configuration, setup fails by 159.8
  ps after global route on the longer paths to `prdata` and detailed route
  again runs out of memory. Only tpz_out passes (`make pnr`, on the build
  before the rough split choice, which no later change touches). tpz_rmd and
  tpz_tree, which the rough split choice and the shorter handover between
  CUs change, are over 40,000 cells and not in `make pnr` or `make gl-reset`
  (see Features not built). Of tpz_rmd, only tpz_rmd_narrow, which holds the
  choice, was placed and routed on its own (`make pnr
  PNR_UNITS=tpz_rmd_narrow`), and it fails setup only on its two paths from
  port to port, which the flat-port top gives the 520 ps port delay at both
  ends. No submodule of tpz_tree was placed.
- The stitched timing run of `make synth` fails by 106.3 ps (total negative
  slack -2,085 ps), on paths from the state of tpz_rmd_score into the
  position registers of the rough predictor, which failed by 27.7 ps before
  the constraints gained their clock uncertainty of 100 ps. The lane
  predictors of tpz_rdo fail by 24.8 ps on the same constraints.

Features not built yet:

- Place and route of tpz_fetch, tpz_pre, tpz_rmd, tpz_tree and tpz_rdo (52,000
  to 3.2 million cells), whole, at reduced sizes or unit by unit, so their
  hold, fast-corner and post-placement `rst_n` timing is not measured. `make
  pnr` is to take them through `PNR_UNITS`. The whole design is timed only by
  `make synth`, at the slow corner, for setup, before placement and with
  paths from `rst_n` cut.
- The top-level test and the reset check from X on the synthesized netlist of
  the whole design. At 4.1 million cells a gate-level simulation of tpz_top in
  Icarus is not feasible here, and `make synth` writes only block netlists.
  `make gl-reset` runs the reset check on the unit netlists of `make pnr`.

- In tpz_tree: the two evaluation contexts (a CU's unsplit hypotheses beside
  its children's subtree, with scratch per context and the 64x64 transform
  split decided per 32x32 node), the next CU's first job issued within 2
  cycles of the result it waits for (the walk and the finalize now run beside
  the evaluation, but the next CU still starts only after the current CU's
  decision, 17 cycles on average after a fallback CU's last result in `make
  test-top`, cycles_guard_noise_depth34), chroma of CUs from 16x16 up started
  with its luma and chosen after the luma decision among the winner's legal
  modes, chroma of a decided CU beside the next CU's luma, the first PU of
  the next 8x8 CU predicted from the 2Nx2N reconstruction, and early
  requests for chroma blocks and for the next 32x32 block of a 64x64
  candidate. The five chroma candidates of those CUs go in two groups over
  the free scratch slots after the luma decision.
- tpz_pre's depth ranges, TU depth limits and seeds are not used, and the
  fast decisions of the journal paper (early RDO skip, RQT early termination)
  are not built, so the search covers the picture's whole depth range, which
  only the rough split choice narrows. The early skip is specified but not
  built.
- Abort, AXI error responses (ignored), per-row QP, bank locking of the rate
  tables and the full register map are not built. A rate-table write takes
  effect at once, so a write while a CTU is in flight can change that CTU's
  costs.

Known weaknesses:

- The random pictures of the harness never vary `ROUGH_SPLIT` or
  `SPLIT_MARGIN`, so they all run the choice at its reset margin of 3. The
  harness works out every choice again from the model's rough costs only in
  the tests with `--expect-min`; elsewhere the choice rests on the bit-exact
  streams and on the rmd unit tests.
- Six tests whose floors count CUs that win unsplit or later chroma modes
  name `rough_split=0`, so those paths are measured only without the choice.
  With the choice at its reset settings, three of them would still reach
  their floors and three would not (loop_handover_whole_range_saddle with 42
  unsplit wins against 50, chroma_later_winner_every_size with no later
  chroma mode at 32x32 against 2, and chroma_edges_p010_bd10_qp22 with 1 NxN
  derived chroma mode on the right edge against 4), by the harness's
  `--model-only` runs.
- Where the children of a CU explore no split, the rough split choice can
  take the CU to its split alone, and the rough costs favour small CUs on
  stripe content. On the 64x64 quality picture of 60-degree stripes in
  {2,3} the total J is 1.64 to 2.02 times the exhaustive search's at the four
  QPs and both bit depths, and 1.80 to 2.25 in {2,4}, against 1.50 to 1.75
  in both with `ROUGH_SPLIT` clear (`make quality-tool`, `tpz_quality` with
  `depth=2-3` and `depth=2-4`). Over the whole depth range, where target 3
  is measured, the stripes keep their 64x64 CU.
- An 8x8 CU whose chroma winner sits in loop slots 8 to 11 of lane 1 queues
  its Cr commit two or more cycles after the next CU's first split-trial job,
  which writes slot 8 of lane 1. The lanes hold a job back only against
  commits already queued, so only the lane's own latency keeps that job from
  overwriting the slot before the commit reads it. No test aims at this case,
  and it was found by reading the design.
- The test runner treats a `known=` tag that its table of exit codes lacks as
  hiding every failure of that test, so a misspelt tag would hide a stream
  mismatch.
- The rough split choice adds 19,327 cells to tpz_rmd (403,319 at +185 ps in
  `make synth-unit`, against 383,992 at +293 ps, measured before the choice
  gained its parent condition), most of them the 85 rough costs that
  tpz_rmd_narrow keeps in flops. The worst path of that run goes from the
  state of tpz_rmd_score into the rough predictor, which the choice does not
  touch. tpz_rmd_narrow alone is 18,832 cells (`make synth-unit`), and in
  `make synth` tpz_rmd is 427,549 cells. tpz_tree_walk has a chain of buffers of about
  1 ns on the fanout of its depth register, and its worst path has +298 ps
  in `make synth-unit` on an earlier form of the reserve logic.
- The loop path loads the next 8x8 CU in z-order ahead, and a loop job of
  any other CU (the first CU of a chain, or a CU after a jump in the walk)
  waits for its original, which only chain beats of its lane can delay, by
  up to one chain block's prediction. A chain of CUs in z-order finds its
  originals in place unless a 32x32 chain block of its lane predicts for
  more than about one CU's loop time. A lane takes at most 16 loop jobs in
  flight.
- Each transposer bank needs 64 words of 64 bits, exactly the 4,096 bits
  that the RAM wrappers keep in flops, so the bank RAM is 128 words deep and
  half of every transposer macro is unused.
- The 4x4 loop turn is asserted only on loop jobs whose original was in the
  loop path's store when the lane took them. Holding background beats while
  the store loads made the {3,4} period about 100 cycles longer.
- tpz_rmd is 403,319 cells at +185 ps (`make synth-unit`), of which its
  predictor took 114,339 and its SATD 111,019 before the rough split choice. Mapped flat by ABC's area
  script, as `make synth` maps a block, tpz_rmd_pred fits in 3.2 GB (141,511
  cells, `make synth-unit` with `SYNTH_HIERARCHICAL=0 ABC_AREA=1`, measured
  before its lane products were shared per group). The eight short 4x4
  transforms of the lanes came to 579,184 cells in `make synth` before their
  rework, after which one forward unit is 33,109 cells (`make synth-unit`).
  tpz_tree comes to 261,888 cells with its edge maps stubbed (`make
  synth-unit`, on the constraints with clock uncertainty).
- tpz_rdo is 3,163,396 of the design's 4,139,767 cells (`make synth`).
- `.ci/run` was last run on this build with eight jobs on an 8-core machine,
  in 17.6 minutes. It has not been run on this build with `CI_CORES=2`, which
  took 45 minutes on the build before, nor ever on a machine with only 2
  cores. Its first phase (639 s) is bound by the top-level lists with
  coverage counters, whose longest tests are
  edge_1080p_stripe_mandel_p010_bd10_qp27 (212 s), ring_full_one_ctu
  (183 s), gradients_720p_stripe_p010_bd10_qp27 (116 s) and
  rough_split_depth13_mandel (108 s).
- The tests cycles_target_noise_depth34, 23 and 12 code the same streams as
  cycles_guard_noise_depth34, 23 and 12 and hold a different figure of the
  same runs (cycles per CTU from PUSH against the worst period), so about two
  minutes of the list simulate the same pictures twice.
- The path counters of `--expect-min` take which hypotheses ran from the
  model's own path record of each CU, which nothing outside the model checks.
- The chroma tests rest on windows chosen with the model. A 64x64 CU whose
  chroma mode only a later luma winner allows was found only in one-CTU
  pictures in {0,0}, one per picture, so chroma_later_winner_every_size has
  three, each of them mode 34 winning over mode 2 with its derived chroma
  mode. Chroma mode 34 in place of the winner's own mode occurs once over all
  the chroma tests (an 8x8 CU of chroma_nxn_derived_mode), and no counter
  holds that case on its own. The edge counters count every CU on the
  picture's right or bottom edge, also where that edge is a CTU boundary, and
  only the two chroma_edges tests place the edge inside a CTU.
- The hold pool makes tpz_tree_lanes 134,600 cells, against 72,000 without
  it (`make synth-unit`, +571 ps), and tpz_tree_pool alone takes 65,800 of
  them. tpz_rdo_lane is 691 lines, most of them port connections.
- tpz_tree_chk's check of the gap between a CU's last result and the next
  CU's first job (`a_cu_gap`, at most 2 cycles after a fallback CU) is
  switched off in its bind file, because the next CU still enters the
  evaluation only after the current CU's decision.
- An 8x8 CU with an NxN hypothesis alone runs up to seven chroma modes
  (14 beats) beside its 14 NxN jobs, 28 lane beats against the 26 that the
  count charges, so the beat part may read below the lanes' load there. A
  CU's chroma runs also wait until every run of the CU before it is back.
  The tenth chroma mode of an 8x8 CU (PU 0's second candidate, run in loop
  slot 1) and the reuse of that slot have no cover point.
- tpz_tree_eval has 609 lines of logic and tpz_tree_walk 606, just over the
  house limit of about 600.
- The forward 4x4 short transform takes only the low 11 bits of a residual
  and the second inverse pass no longer clips, both on the bound of 10-bit
  samples and levels, which no assertion checks.
- The pool's issue choice was reworked for timing without a finished
  equivalence proof (eqy ran out of time), so it rests on the bit-exact
  top-level tests. The longest path from a lane's ready into tpz_tree now
  runs through the pool's data select and substitution into the lane
  register.
- The stitched timing run of `make synth` needs 11.0 GB, above the 8 GB cap
  of a block, under a cap of its own of 12 GB.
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
- Toggle coverage is not measured, and the mutants of tpz_pre are drawn but
  not run, because it has no testbench of its own and its result is unused.
- tpz_tree_edge has no unit testbench. Its copies move only the bottom row
  and right column of a region, which rests on an argument about what later
  jobs read and on the bit-exact top-level tests.
- The harness drives `pstrb` high in register reads, which APB4 does not
  allow, except under `--apb-read-noise` (the test apb_read_noise), which
  drives it low with a fresh `pwdata` in both phases of every read.
- The harness writes registers and tables with all four strobes set, so the
  byte-lane merge of a partial write is not checked at the top level.
- `prdata` is zero outside the access phase of a mapped read, but the
  interface specification leaves it undefined there and no test looks at it.
  A one-line fault that drives the read multiplexer in writes and idle cycles
  (`access || !pwrite && mapped` in tpz_ctl) passes every test.
- The exhaustive search chooses each transform tree on luma J alone, so it
  is not a strict lower bound. On noise at QP 37 the block's J is 0.03%
  below it (`make quality`, quality_noise_planar8_bd8_qp37).
- The quality pictures are one CTU each, so `make quality` covers three
  contents and no CTU boundary.
- The model's encoder and decode path share their prediction, transform and
  quantization code, so the decode-path check shows that the syntax is
  complete, while those functions rest on the model's hand-worked self-tests
  and on the unit testbenches.
