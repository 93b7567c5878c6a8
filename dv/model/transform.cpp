// Forward and inverse DCT and DST
#include "transform.h"

#include <algorithm>
#include <array>
#include <stdexcept>

#include "common.h"

namespace tpz {

namespace {

// First column of the 32-point matrix, one entry per row
constexpr std::array<int, 32> kColumn0 = {64, 90, 90, 90, 89, 88, 87, 85, 83, 82, 80, 78, 75, 73, 70, 67,
                                          64, 61, 57, 54, 50, 46, 43, 38, 36, 31, 25, 22, 18, 13, 9,  4};

constexpr int kDst[4][4] = {{29, 55, 74, 84}, {74, 74, 0, -74}, {84, -29, -74, 55}, {55, -84, 74, -29}};

// Every entry of rows 1 to 31 is the first-column value of its angle k * (2n + 1) in units of pi / 64,
// folded into the first quadrant with the sign of the cosine.
struct Dct32 {
  int entry[32][32];

  Dct32() {
    for (int column = 0; column < 32; ++column) entry[0][column] = 64;
    for (int row = 1; row < 32; ++row) {
      for (int column = 0; column < 32; ++column) {
        const int angle = (row * (2 * column + 1)) % 128;
        if (angle < 32) {
          entry[row][column] = kColumn0[angle];
        } else if (angle < 64) {
          entry[row][column] = -kColumn0[64 - angle];
        } else if (angle < 96) {
          entry[row][column] = -kColumn0[angle - 64];
        } else {
          entry[row][column] = kColumn0[128 - angle];
        }
      }
    }
  }
};

const Dct32& dct32() {
  static const Dct32 matrix;
  return matrix;
}

void check_size(int log2_size, bool dst) {
  if (log2_size < 2 || log2_size > kMaxLog2Tb || (dst && log2_size != 2)) {
    throw std::invalid_argument("unsupported transform size");
  }
}

int64_t round_shift(int64_t value, int shift) { return (value + (int64_t(1) << (shift - 1))) >> shift; }

// Matrices of every size, built once
const std::vector<int32_t>& matrix(int log2_size, bool dst) {
  static const std::array<std::vector<int32_t>, 5> matrices = [] {
    std::array<std::vector<int32_t>, 5> built;
    for (int index = 0; index < 5; ++index) {
      const int log2 = index == 4 ? 2 : index + 2;
      const int size = 1 << log2;
      built[index].resize(size_t(size) * size);
      for (int row = 0; row < size; ++row) {
        for (int column = 0; column < size; ++column) {
          built[index][row * size + column] = transform_coefficient(log2, index == 4, row, column);
        }
      }
    }
    return built;
  }();
  return matrices[dst ? 4 : log2_size - 2];
}

}  // namespace

int transform_coefficient(int log2_size, bool dst, int row, int column) {
  if (dst) return kDst[row][column];
  return dct32().entry[row << (kMaxLog2Tb - log2_size)][column];
}

// Sums stay within 32 bits: at most 32 * 90 * 46,000 in the forward columns and 32 * 90 * 32,768 in the inverse
std::vector<int32_t> forward_transform(const std::vector<int32_t>& residual, int log2_size, bool dst,
                                       int bit_depth) {
  check_size(log2_size, dst);
  const int size = 1 << log2_size;
  const int shift1 = log2_size + bit_depth - 9;
  const int shift2 = log2_size + 6;
  const std::vector<int32_t>& m = matrix(log2_size, dst);
  std::vector<int32_t> rows(size_t(size) * size);
  std::vector<int32_t> coefficients(size_t(size) * size);

  // Rows
  for (int y = 0; y < size; ++y) {
    const int32_t* line = &residual[y * size];
    for (int u = 0; u < size; ++u) {
      const int32_t* basis = &m[u * size];
      int32_t sum = 0;
      for (int k = 0; k < size; ++k) sum += basis[k] * line[k];
      rows[y * size + u] = int32_t(round_shift(sum, shift1));
    }
  }

  // Columns
  std::vector<int32_t> sums(size);
  for (int v = 0; v < size; ++v) {
    std::fill(sums.begin(), sums.end(), 0);
    for (int k = 0; k < size; ++k) {
      const int32_t weight = m[v * size + k];
      const int32_t* line = &rows[k * size];
      for (int u = 0; u < size; ++u) sums[u] += weight * line[u];
    }
    for (int u = 0; u < size; ++u) coefficients[v * size + u] = int32_t(round_shift(sums[u], shift2));
  }
  return coefficients;
}

std::vector<int32_t> inverse_transform(const std::vector<int32_t>& coefficients, int log2_size, bool dst,
                                       int bit_depth) {
  check_size(log2_size, dst);
  const int size = 1 << log2_size;
  const int shift2 = 20 - bit_depth;
  const std::vector<int32_t>& m = matrix(log2_size, dst);
  std::vector<int32_t> columns(size_t(size) * size, 0);
  std::vector<int32_t> residual(size_t(size) * size);

  // Columns, skipping rows of zero coefficients, clipped to 16 bits
  for (int v = 0; v < size; ++v) {
    const int32_t* line = &coefficients[v * size];
    if (std::all_of(line, line + size, [](int32_t value) { return value == 0; })) continue;
    for (int y = 0; y < size; ++y) {
      const int32_t weight = m[v * size + y];
      int32_t* target = &columns[y * size];
      for (int u = 0; u < size; ++u) target[u] += weight * line[u];
    }
  }
  for (int32_t& value : columns) value = int32_t(clip3(int64_t(kLevelMin), int64_t(kLevelMax), round_shift(value, 7)));

  // Rows
  std::vector<int32_t> sums(size);
  for (int y = 0; y < size; ++y) {
    std::fill(sums.begin(), sums.end(), 0);
    for (int u = 0; u < size; ++u) {
      const int32_t weight = columns[y * size + u];
      if (weight == 0) continue;
      const int32_t* basis = &m[u * size];
      for (int x = 0; x < size; ++x) sums[x] += weight * basis[x];
    }
    for (int x = 0; x < size; ++x) residual[y * size + x] = int32_t(round_shift(sums[x], shift2));
  }
  return residual;
}

}  // namespace tpz
