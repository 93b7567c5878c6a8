// Rate tables, bit costs and RD costs
#pragma once

#include <cstdint>
#include <vector>

#include "tpz_model.h"

namespace tpz {

uint64_t lambda_rdo(const Tables& tables, int qp, int bit_depth);
uint64_t lambda_rmd(const Tables& tables, int qp, int bit_depth);

// Costs in 1/16 bit
uint32_t level_cost(const Tables& tables, int level);
uint32_t block_cost(const Tables& tables, bool luma, const std::vector<int16_t>& levels);
uint32_t luma_mode_cost(const Tables& tables, bool prev_flag, int mpm_index);
uint32_t chroma_mode_cost(const Tables& tables, int chroma_index);

// Lambda and rate products carry 12 fraction bits, which are dropped
uint64_t rd_cost(uint64_t distortion, uint64_t rate, uint64_t lambda);

}  // namespace tpz
