// Rate tables, bit costs and RD costs
#include "rate.h"

#include <cmath>
#include <cstdlib>

#include "common.h"

namespace tpz {

Tables Tables::defaults() {
  Tables tables{};
  for (int qp = 0; qp < 52; ++qp) {
    const double lambda = 0.57 * std::pow(2.0, (qp - 12) / 3.0);
    tables.lambda_rdo[qp] = uint32_t(std::llround(256.0 * lambda));
    tables.lambda_rmd[qp] = uint32_t(std::llround(256.0 * std::sqrt(lambda)));
  }

  const uint8_t syntax_costs[kLevel0] = {16, 16, 16, 16, 8, 24, 16, 32, 32, 80, 8, 40, 16, 16, 8, 24, 8, 24};
  for (int index = 0; index < kLevel0; ++index) tables.cost[index] = syntax_costs[index];

  // 80 + 16 * 11 does not fit 8 bits, so a = 14 saturates at 255 like a = 15
  tables.cost[kLevel0 + 0] = 4;
  tables.cost[kLevel0 + 1] = 40;
  tables.cost[kLevel0 + 2] = 64;
  for (int a = 3; a <= 15; ++a) tables.cost[kLevel0 + a] = uint8_t(std::min(255, 80 + 16 * (a - 3)));
  tables.cost[kLevelEsc] = 32;
  tables.cost[kNumCosts - 1] = 0;
  return tables;
}

uint64_t lambda_rdo(const Tables& tables, int qp, int bit_depth) {
  return uint64_t(tables.lambda_rdo[qp]) << (2 * (bit_depth - 8));
}

uint64_t lambda_rmd(const Tables& tables, int qp, int bit_depth) {
  return uint64_t(tables.lambda_rmd[qp]) << (bit_depth - 8);
}

uint32_t level_cost(const Tables& tables, int level) {
  const uint32_t magnitude = uint32_t(std::abs(level));
  if (magnitude < 15) return tables.cost[kLevel0 + magnitude];
  return tables.cost[kLevel0 + 15] + uint32_t(tables.cost[kLevelEsc]) * uint32_t(bitlen(magnitude - 15));
}

uint32_t block_cost(const Tables& tables, bool luma, const std::vector<int16_t>& levels) {
  bool coded = false;
  uint32_t cost = 0;
  for (int16_t level : levels) {
    coded = coded || level != 0;
    cost += level_cost(tables, level);
  }
  if (!coded) return tables.cost[luma ? kCbfLuma0 : kCbfChroma0];
  return tables.cost[luma ? kCbfLuma1 : kCbfChroma1] + cost;
}

uint32_t luma_mode_cost(const Tables& tables, bool prev_flag, int mpm_index) {
  if (prev_flag) return uint32_t(tables.cost[kPrevFlag1]) + tables.cost[kMpmIdx0 + mpm_index];
  return uint32_t(tables.cost[kPrevFlag0]) + tables.cost[kRemMode];
}

uint32_t chroma_mode_cost(const Tables& tables, int chroma_index) {
  return tables.cost[chroma_index == 4 ? kChromaDm : kChromaOther];
}

uint64_t rd_cost(uint64_t distortion, uint64_t rate, uint64_t lambda) { return distortion + ((lambda * rate) >> 12); }

}  // namespace tpz
