// Reconstructed picture, luma modes and neighbour availability
#include "coding_state.h"

#include "predict.h"

namespace tpz {

CodingState::CodingState(int width, int height, int bit_depth)
    : width_(width),
      height_(height),
      bit_depth_(bit_depth),
      planes_{Plane(width, height), Plane(width / 2, height / 2), Plane(width / 2, height / 2)},
      modes_(size_t(width / 4) * (height / 4), kModeDc) {}

bool CodingState::available(int component, int x, int y, int block_x, int block_y) const {
  const Plane& plane = planes_[component];
  if (x < 0 || y < 0 || x >= plane.width || y >= plane.height) return false;

  const int scale = component == kLuma ? 1 : 2;
  const int luma_x = x * scale;
  const int luma_y = y * scale;
  const int block_luma_x = block_x * scale;
  const int block_luma_y = block_y * scale;
  const int ctus_wide = (width_ + kCtuSize - 1) / kCtuSize;
  const int ctu = (luma_y >> kCtuLog2) * ctus_wide + (luma_x >> kCtuLog2);
  const int block_ctu = (block_luma_y >> kCtuLog2) * ctus_wide + (block_luma_x >> kCtuLog2);
  if (ctu != block_ctu) return ctu < block_ctu;

  const int mask = kCtuSize - 1;
  return zscan_index((luma_x & mask) >> 2, (luma_y & mask) >> 2) <
         zscan_index((block_luma_x & mask) >> 2, (block_luma_y & mask) >> 2);
}

std::vector<int> CodingState::references(int component, int x, int y, int log2_size) const {
  const int size = 1 << log2_size;
  const Plane& plane = planes_[component];
  std::vector<int> values(4 * size + 1, 0);
  std::vector<bool> present(4 * size + 1, false);

  // Left column bottom up, then the corner, then the top row
  for (int i = 0; i <= 4 * size; ++i) {
    const int neighbour_x = i <= 2 * size ? x - 1 : x + i - 2 * size - 1;
    const int neighbour_y = i <= 2 * size ? y + 2 * size - 1 - i : y - 1;
    present[i] = available(component, neighbour_x, neighbour_y, x, y);
    if (present[i]) values[i] = plane.at(neighbour_x, neighbour_y);
  }
  return substitute_references(values, present, bit_depth_);
}

std::array<int, 3> CodingState::most_probable_modes(int x, int y) const {
  const int left = available(kLuma, x - 1, y, x, y) ? luma_mode_at(x - 1, y) : kModeDc;

  // The above candidate never reaches into the CTU row above
  const bool above_in_ctu = ((y - 1) >> kCtuLog2) == (y >> kCtuLog2);
  const int above = above_in_ctu && available(kLuma, x, y - 1, x, y) ? luma_mode_at(x, y - 1) : kModeDc;
  return tpz::most_probable_modes(left, above);
}

void CodingState::write_block(int component, int x, int y, int log2_size, const std::vector<int>& samples) {
  const int size = 1 << log2_size;
  Plane& plane = planes_[component];
  for (int row = 0; row < size; ++row) {
    for (int column = 0; column < size; ++column) {
      if (x + column < plane.width && y + row < plane.height) {
        plane.at(x + column, y + row) = uint16_t(samples[row * size + column]);
      }
    }
  }
}

void CodingState::set_luma_mode(int x, int y, int log2_size, int mode) {
  const int size = 1 << log2_size;
  for (int row = y; row < y + size && row < height_; row += 4) {
    for (int column = x; column < x + size && column < width_; column += 4) {
      modes_[size_t(row / 4) * (width_ / 4) + column / 4] = uint8_t(mode);
    }
  }
}

}  // namespace tpz
