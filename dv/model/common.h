// Shared constants and sample planes of the model
#pragma once

#include <algorithm>
#include <cstdint>
#include <vector>

namespace tpz {

constexpr int kCtuLog2 = 6;
constexpr int kCtuSize = 1 << kCtuLog2;
constexpr int kMaxLog2Tb = 5;
constexpr int kLevelMin = -32768;
constexpr int kLevelMax = 32767;

enum Component { kLuma = 0, kCb = 1, kCr = 2 };

enum IntraMode { kModePlanar = 0, kModeDc = 1, kModeHor = 10, kModeVer = 26, kModeDiag = 34 };

// Bit cost table indices
enum CostIndex {
  kSplitCu0 = 0,
  kSplitCu1 = 1,
  kPart2Nx2N = 2,
  kPartNxN = 3,
  kPrevFlag1 = 4,
  kPrevFlag0 = 5,
  kMpmIdx0 = 6,
  kRemMode = 9,
  kChromaDm = 10,
  kChromaOther = 11,
  kSplitTu0 = 12,
  kSplitTu1 = 13,
  kCbfLuma0 = 14,
  kCbfLuma1 = 15,
  kCbfChroma0 = 16,
  kCbfChroma1 = 17,
  kLevel0 = 18,
  kLevelEsc = 34,
  kNumCosts = 36
};

inline int clip3(int low, int high, int value) { return std::min(high, std::max(low, value)); }

inline int64_t clip3(int64_t low, int64_t high, int64_t value) { return std::min(high, std::max(low, value)); }

inline int bitlen(uint32_t value) {
  int length = 0;
  while (value != 0) {
    ++length;
    value >>= 1;
  }
  return length;
}

// Z-scan order of a 4x4 luma block inside its CTU
inline int zscan_index(int block_x, int block_y) {
  int index = 0;
  for (int bit = 0; bit < kCtuLog2 - 2; ++bit) {
    index |= ((block_x >> bit) & 1) << (2 * bit);
    index |= ((block_y >> bit) & 1) << (2 * bit + 1);
  }
  return index;
}

struct Plane {
  int width = 0;
  int height = 0;
  std::vector<uint16_t> samples;

  Plane() = default;
  Plane(int plane_width, int plane_height)
      : width(plane_width), height(plane_height), samples(size_t(plane_width) * plane_height, 0) {}

  uint16_t& at(int x, int y) { return samples[size_t(y) * width + x]; }
  uint16_t at(int x, int y) const { return samples[size_t(y) * width + x]; }

  // Positions past the right or bottom edge repeat the last column or row
  uint16_t padded(int x, int y) const { return at(std::min(x, width - 1), std::min(y, height - 1)); }
};

}  // namespace tpz
