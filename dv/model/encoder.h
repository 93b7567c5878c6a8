// Nominal cycle costs of the encoder's walk
#pragma once

#include <cstdint>

namespace tpz {

// Chain cost c of one dependent block of log2 size 2 to 5
uint32_t chain_cycles(int log2_size);
uint32_t interleaved_cycles(uint32_t chain_length, uint32_t chains, int log2_size);

// Added for every decision
constexpr uint32_t kDecisionCycles = 4;

}  // namespace tpz
