// Forward and inverse DCT and DST
#include "transform.h"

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

std::vector<int> matrix(int log2_size, bool dst) {
  const int size = 1 << log2_size;
  std::vector<int> entries(size_t(size) * size);
  for (int row = 0; row < size; ++row) {
    for (int column = 0; column < size; ++column) entries[row * size + column] = transform_coefficient(log2_size, dst, row, column);
  }
  return entries;
}

}  // namespace

int transform_coefficient(int log2_size, bool dst, int row, int column) {
  if (dst) return kDst[row][column];
  return dct32().entry[row << (kMaxLog2Tb - log2_size)][column];
}

std::vector<int32_t> forward_transform(const std::vector<int32_t>& residual, int log2_size, bool dst,
                                       int bit_depth) {
  check_size(log2_size, dst);
  const int size = 1 << log2_size;
  const int shift1 = log2_size + bit_depth - 9;
  const int shift2 = log2_size + 6;
  const std::vector<int> m = matrix(log2_size, dst);
  std::vector<int64_t> rows(size_t(size) * size);
  std::vector<int32_t> coefficients(size_t(size) * size);

  // Rows
  for (int y = 0; y < size; ++y) {
    for (int u = 0; u < size; ++u) {
      int64_t sum = 0;
      for (int k = 0; k < size; ++k) sum += int64_t(m[u * size + k]) * residual[y * size + k];
      rows[y * size + u] = round_shift(sum, shift1);
    }
  }

  // Columns
  for (int u = 0; u < size; ++u) {
    for (int v = 0; v < size; ++v) {
      int64_t sum = 0;
      for (int k = 0; k < size; ++k) sum += m[v * size + k] * rows[k * size + u];
      coefficients[v * size + u] = int32_t(round_shift(sum, shift2));
    }
  }
  return coefficients;
}

std::vector<int32_t> inverse_transform(const std::vector<int32_t>& coefficients, int log2_size, bool dst,
                                       int bit_depth) {
  check_size(log2_size, dst);
  const int size = 1 << log2_size;
  const int shift2 = 20 - bit_depth;
  const std::vector<int> m = matrix(log2_size, dst);
  std::vector<int64_t> columns(size_t(size) * size);
  std::vector<int32_t> residual(size_t(size) * size);

  // Columns, clipped to 16 bits
  for (int u = 0; u < size; ++u) {
    for (int y = 0; y < size; ++y) {
      int64_t sum = 0;
      for (int v = 0; v < size; ++v) sum += int64_t(m[v * size + y]) * coefficients[v * size + u];
      columns[y * size + u] = clip3(int64_t(kLevelMin), int64_t(kLevelMax), round_shift(sum, 7));
    }
  }

  // Rows
  for (int y = 0; y < size; ++y) {
    for (int x = 0; x < size; ++x) {
      int64_t sum = 0;
      for (int u = 0; u < size; ++u) sum += m[u * size + x] * columns[y * size + u];
      residual[y * size + x] = int32_t(round_shift(sum, shift2));
    }
  }
  return residual;
}

}  // namespace tpz
