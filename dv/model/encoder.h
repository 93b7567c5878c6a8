// Nominal cycle costs of the encoder's walk
#pragma once

#include <cstdint>

namespace tpz {

// Chain and beat parts of a cost, a reserve or a count
struct NominalCost {
  uint32_t chain = 0;
  uint32_t beats = 0;

  NominalCost& operator+=(const NominalCost& other) {
    chain += other.chain;
    beats += other.beats;
    return *this;
  }
};

// Chain cost c of one dependent block of log2 size 2 to 5
uint32_t chain_cycles(int log2_size);

// Full unsplit hypotheses and fallback of a 2Nx2N CU of log2 size 3 to 6
NominalCost unsplit_cost(int log2_size, bool transform_split);
NominalCost fallback_cost(int log2_size);

// 8x8 CU with an NxN hypothesis, beside a 2Nx2N one or alone
NominalCost nxn_unsplit_cost(bool has_2nx2n);
NominalCost nxn_fallback_cost();

// Lowest GUARD_FALLBACK that PUSH accepts, the largest chain reserve of a CTU plus the exit
uint32_t guard_fallback_floor(int depth_min);

constexpr uint32_t kDecisionCycles = 4;
constexpr uint32_t kLoopExitCycles = 8;

}  // namespace tpz
