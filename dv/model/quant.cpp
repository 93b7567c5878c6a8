// Quantization, dequantization and QP derivation
#include "quant.h"

#include <cstdlib>

#include "common.h"

namespace tpz {

namespace {

constexpr int kQuantScale[6] = {26214, 23302, 20560, 18396, 16384, 14564};
constexpr int kDequantScale[6] = {40, 45, 51, 57, 64, 72};

// QpC for qPi from 30 to 43
constexpr int kChromaTable[14] = {29, 30, 31, 32, 33, 33, 34, 34, 35, 35, 36, 36, 37, 37};

}  // namespace

int chroma_qp(int qp_luma, int offset, int bit_depth) {
  const int qp_bd_offset = 6 * (bit_depth - 8);
  const int qpi = clip3(-qp_bd_offset, 57, qp_luma + offset);
  if (qpi < 30) return qpi;
  if (qpi > 43) return qpi - 6;
  return kChromaTable[qpi - 30];
}

int16_t quantize(int64_t coefficient, int qp_prime, int log2_size, int bit_depth) {
  const int qbits = 14 + qp_prime / 6 + (15 - bit_depth - log2_size);
  const int64_t offset = int64_t(171) << (qbits - 9);
  const int64_t magnitude = (std::llabs(coefficient) * kQuantScale[qp_prime % 6] + offset) >> qbits;
  const int64_t level = coefficient < 0 ? -magnitude : magnitude;
  return int16_t(clip3(int64_t(kLevelMin), int64_t(kLevelMax), level));
}

int32_t dequantize(int level, int qp_prime, int log2_size, int bit_depth) {
  const int shift = bit_depth + log2_size - 5;
  const int64_t scaled = (int64_t(level) * 16 * kDequantScale[qp_prime % 6]) * (int64_t(1) << (qp_prime / 6));
  return int32_t(clip3(int64_t(kLevelMin), int64_t(kLevelMax), (scaled + (int64_t(1) << (shift - 1))) >> shift));
}

std::vector<int16_t> quantize_block(const std::vector<int32_t>& coefficients, int qp_prime, int log2_size,
                                    int bit_depth) {
  std::vector<int16_t> levels(coefficients.size());
  for (size_t i = 0; i < coefficients.size(); ++i) {
    levels[i] = quantize(coefficients[i], qp_prime, log2_size, bit_depth);
  }
  return levels;
}

std::vector<int32_t> dequantize_block(const std::vector<int16_t>& levels, int qp_prime, int log2_size,
                                      int bit_depth) {
  std::vector<int32_t> coefficients(levels.size());
  for (size_t i = 0; i < levels.size(); ++i) coefficients[i] = dequantize(levels[i], qp_prime, log2_size, bit_depth);
  return coefficients;
}

}  // namespace tpz
