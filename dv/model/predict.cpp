// Intra reference samples, prediction and mode derivation
#include "predict.h"

#include <algorithm>
#include <cstdlib>
#include <stdexcept>

#include "common.h"

namespace tpz {

namespace {

constexpr int kIntraPredAngle[35] = {0,   0,   32,  26,  21,  17,  13,  9,  5,  2,  0,  -2,
                                     -5,  -9,  -13, -17, -21, -26, -32, -26, -21, -17, -13, -9,
                                     -5,  -2,  0,   2,   5,   9,   13,  17,  21,  26,  32};

// invAngle for modes 11 to 25
constexpr int kInvAngle[15] = {-4096, -1638, -910, -630, -482, -390, -315, -256,
                               -315,  -390,  -482, -630, -910, -1638, -4096};

// Neighbour access in picture terms on top of the scan-order array
class References {
 public:
  References(const std::vector<int>& refs, int size) : refs_(refs), size_(size) {}

  // p(-1, y) for y = -1 .. 2N - 1
  int left(int y) const { return refs_[2 * size_ - 1 - y]; }
  // p(x, -1) for x = -1 .. 2N - 1
  int top(int x) const { return refs_[2 * size_ + 1 + x]; }

 private:
  const std::vector<int>& refs_;
  int size_;
};

std::vector<int> predict_planar(const References& p, int size, int log2_size) {
  std::vector<int> pred(size_t(size) * size);
  for (int y = 0; y < size; ++y) {
    for (int x = 0; x < size; ++x) {
      pred[y * size + x] = ((size - 1 - x) * p.left(y) + (x + 1) * p.top(size) + (size - 1 - y) * p.top(x) +
                            (y + 1) * p.left(size) + size) >>
                           (log2_size + 1);
    }
  }
  return pred;
}

std::vector<int> predict_dc(const References& p, int size, int log2_size, bool luma) {
  int sum = size;
  for (int i = 0; i < size; ++i) sum += p.top(i) + p.left(i);
  const int dc = sum >> (log2_size + 1);
  std::vector<int> pred(size_t(size) * size, dc);

  // Edge filter for luma below 32x32
  if (luma && size < 32) {
    pred[0] = (p.left(0) + 2 * dc + p.top(0) + 2) >> 2;
    for (int x = 1; x < size; ++x) pred[x] = (p.top(x) + 3 * dc + 2) >> 2;
    for (int y = 1; y < size; ++y) pred[y * size] = (p.left(y) + 3 * dc + 2) >> 2;
  }
  return pred;
}

std::vector<int> predict_angular(const References& p, int size, int mode, bool luma, int bit_depth) {
  const bool vertical = mode >= 18;
  const int angle = kIntraPredAngle[mode];
  const int max_value = (1 << bit_depth) - 1;

  // Main reference along the prediction direction, ref[k] stored at line[k + size]
  auto main_ref = [&](int k) { return vertical ? p.top(k - 1) : p.left(k - 1); };
  auto side_ref = [&](int k) { return vertical ? p.left(k - 1) : p.top(k - 1); };
  std::vector<int> line(3 * size + 1, 0);
  for (int k = 0; k <= size; ++k) line[k + size] = main_ref(k);
  if (angle < 0) {
    if (((size * angle) >> 5) < -1) {
      const int inv_angle = kInvAngle[mode - 11];
      for (int k = (size * angle) >> 5; k <= -1; ++k) line[k + size] = side_ref((k * inv_angle + 128) >> 8);
    }
  } else {
    for (int k = size + 1; k <= 2 * size; ++k) line[k + size] = main_ref(k);
  }

  // Along the main axis i and across it j
  std::vector<int> pred(size_t(size) * size);
  for (int j = 0; j < size; ++j) {
    const int index = ((j + 1) * angle) >> 5;
    const int fraction = ((j + 1) * angle) & 31;
    for (int i = 0; i < size; ++i) {
      const int a = line[i + index + 1 + size];
      const int value = fraction == 0 ? a : ((32 - fraction) * a + fraction * line[i + index + 2 + size] + 16) >> 5;
      if (vertical) {
        pred[j * size + i] = value;
      } else {
        pred[i * size + j] = value;
      }
    }
  }

  // Boundary filter of pure vertical and horizontal luma
  if (luma && size < 32) {
    if (mode == kModeVer) {
      for (int y = 0; y < size; ++y) pred[y * size] = clip3(0, max_value, p.top(0) + ((p.left(y) - p.left(-1)) >> 1));
    } else if (mode == kModeHor) {
      for (int x = 0; x < size; ++x) pred[x] = clip3(0, max_value, p.left(0) + ((p.top(x) - p.top(-1)) >> 1));
    }
  }
  return pred;
}

}  // namespace

std::vector<int> substitute_references(const std::vector<int>& values, const std::vector<bool>& available,
                                       int bit_depth) {
  const size_t count = values.size();
  const auto first = std::find(available.begin(), available.end(), true);
  if (first == available.end()) return std::vector<int>(count, 1 << (bit_depth - 1));

  std::vector<int> refs(count);
  refs[0] = available[0] ? values[0] : values[size_t(first - available.begin())];
  for (size_t i = 1; i < count; ++i) refs[i] = available[i] ? values[i] : refs[i - 1];
  return refs;
}

std::vector<int> filter_references(const std::vector<int>& refs, int log2_size, int mode, bool luma,
                                   bool strong_smoothing, int bit_depth) {
  const int size = 1 << log2_size;
  if (!luma || mode == kModeDc || size == 4) return refs;
  const int min_dist = std::min(std::abs(mode - kModeVer), std::abs(mode - kModeHor));
  const int threshold = size == 8 ? 7 : size == 16 ? 1 : 0;
  if (min_dist <= threshold) return refs;

  const size_t last = refs.size() - 1;
  const References p(refs, size);
  const int limit = 1 << (bit_depth - 5);
  std::vector<int> filtered(refs);
  if (strong_smoothing && size == 32 &&
      std::abs(p.left(-1) + p.top(2 * size - 1) - 2 * p.top(size - 1)) < limit &&
      std::abs(p.left(-1) + p.left(2 * size - 1) - 2 * p.left(size - 1)) < limit) {
    // Bilinear between the corner and the two far ends
    for (int k = 0; k < 63; ++k) {
      filtered[2 * size - 1 - k] = ((63 - k) * p.left(-1) + (k + 1) * p.left(63) + 32) >> 6;
      filtered[2 * size + 1 + k] = ((63 - k) * p.top(-1) + (k + 1) * p.top(63) + 32) >> 6;
    }
    return filtered;
  }

  for (size_t i = 1; i < last; ++i) filtered[i] = (refs[i - 1] + 2 * refs[i] + refs[i + 1] + 2) >> 2;
  return filtered;
}

std::vector<int> predict_block(const std::vector<int>& refs, int log2_size, int mode, bool luma, int bit_depth) {
  const int size = 1 << log2_size;
  if (refs.size() != size_t(4 * size + 1) || mode < 0 || mode > kModeDiag) {
    throw std::invalid_argument("bad prediction request");
  }
  const References p(refs, size);
  if (mode == kModePlanar) return predict_planar(p, size, log2_size);
  if (mode == kModeDc) return predict_dc(p, size, log2_size, luma);
  return predict_angular(p, size, mode, luma, bit_depth);
}

std::array<int, 3> most_probable_modes(int left, int above) {
  if (left == above) {
    if (left < 2) return {kModePlanar, kModeDc, kModeVer};
    return {left, 2 + ((left + 29) % 32), 2 + ((left - 1) % 32)};
  }
  int third = kModeVer;
  if (left != kModePlanar && above != kModePlanar) {
    third = kModePlanar;
  } else if (left != kModeDc && above != kModeDc) {
    third = kModeDc;
  }
  return {left, above, third};
}

LumaModeSyntax luma_mode_syntax(int mode, const std::array<int, 3>& mpm) {
  for (int i = 0; i < 3; ++i) {
    if (mpm[i] == mode) return {true, i};
  }
  int below = 0;
  for (int candidate : mpm) below += candidate < mode ? 1 : 0;
  return {false, mode - below};
}

int luma_mode_from_syntax(const LumaModeSyntax& syntax, const std::array<int, 3>& mpm) {
  if (syntax.prev_flag) {
    if (syntax.value > 2) throw std::runtime_error("mpm_idx above 2");
    return mpm[syntax.value];
  }
  std::array<int, 3> sorted = mpm;
  std::sort(sorted.begin(), sorted.end());
  int mode = syntax.value;
  for (int candidate : sorted) mode += mode >= candidate ? 1 : 0;
  if (mode > kModeDiag) throw std::runtime_error("rem_intra_luma_pred_mode out of range");
  return mode;
}

int chroma_mode(int chroma_index, int luma_mode) {
  constexpr int kCandidates[4] = {kModePlanar, kModeVer, kModeHor, kModeDc};
  if (chroma_index == 4) return luma_mode;
  if (chroma_index < 0 || chroma_index > 4) throw std::runtime_error("intra_chroma_pred_mode out of range");
  const int mode = kCandidates[chroma_index];
  return mode == luma_mode ? kModeDiag : mode;
}

}  // namespace tpz
