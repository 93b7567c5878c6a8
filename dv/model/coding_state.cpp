// Reconstructed picture, luma modes and neighbour availability
#include "coding_state.h"

#include <algorithm>

#include "predict.h"

namespace tpz {

bool neighbour_available(int width, int height, int component, int x, int y, int block_x, int block_y) {
  const int scale = component == kLuma ? 1 : 2;
  if (x < 0 || y < 0 || x >= width / scale || y >= height / scale) return false;

  const int luma_x = x * scale;
  const int luma_y = y * scale;
  const int block_luma_x = block_x * scale;
  const int block_luma_y = block_y * scale;
  const int ctus_wide = (width + kCtuSize - 1) / kCtuSize;
  const int ctu = (luma_y >> kCtuLog2) * ctus_wide + (luma_x >> kCtuLog2);
  const int block_ctu = (block_luma_y >> kCtuLog2) * ctus_wide + (block_luma_x >> kCtuLog2);
  if (ctu != block_ctu) return ctu < block_ctu;

  const int mask = kCtuSize - 1;
  return zscan_index((luma_x & mask) >> 2, (luma_y & mask) >> 2) <
         zscan_index((block_luma_x & mask) >> 2, (block_luma_y & mask) >> 2);
}

std::vector<int> gather_references(const Plane& plane, int width, int height, int component, int x, int y,
                                   int log2_size, int bit_depth) {
  const int size = 1 << log2_size;
  std::vector<int> values(4 * size + 1, 0);
  std::vector<bool> present(4 * size + 1, false);

  // Left column bottom up, then the corner, then the top row. Availability holds for a whole 4x4 luma
  // block, so it is looked up once per block.
  const int unit = component == kLuma ? 4 : 2;
  bool unit_available = false;
  for (int i = 0; i <= 4 * size; ++i) {
    const int neighbour_x = i <= 2 * size ? x - 1 : x + i - 2 * size - 1;
    const int neighbour_y = i <= 2 * size ? y + 2 * size - 1 - i : y - 1;
    const bool unit_start = i == 0 || i == 2 * size || i == 2 * size + 1 || (i < 2 * size ? i % unit == 0 : (i - 2 * size - 1) % unit == 0);
    if (unit_start) unit_available = neighbour_available(width, height, component, neighbour_x, neighbour_y, x, y);
    present[i] = unit_available;
    if (present[i]) values[i] = plane.at(neighbour_x, neighbour_y);
  }
  return substitute_references(values, present, bit_depth);
}

CodingState::CodingState(int width, int height, int bit_depth)
    : width_(width),
      height_(height),
      bit_depth_(bit_depth),
      planes_{Plane(width, height), Plane(width / 2, height / 2), Plane(width / 2, height / 2)},
      modes_(size_t(width / 4) * (height / 4), kModeDc) {}

bool CodingState::available(int component, int x, int y, int block_x, int block_y) const {
  return neighbour_available(width_, height_, component, x, y, block_x, block_y);
}

std::vector<int> CodingState::references(int component, int x, int y, int log2_size) const {
  return gather_references(planes_[component], width_, height_, component, x, y, log2_size, bit_depth_);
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

RegionCopy CodingState::save(int x, int y, int log2_size) const {
  RegionCopy copy;
  copy.x = x;
  copy.y = y;
  copy.size = 1 << log2_size;
  for (int component = 0; component < 3; ++component) {
    const int scale = component == kLuma ? 1 : 2;
    const Plane& plane = planes_[component];
    const int x0 = x / scale;
    const int y0 = y / scale;
    const int x1 = std::min(plane.width, x0 + copy.size / scale);
    const int y1 = std::min(plane.height, y0 + copy.size / scale);
    for (int row = y0; row < y1; ++row) {
      copy.samples[component].insert(copy.samples[component].end(), plane.samples.begin() + (size_t(row) * plane.width + x0),
                                     plane.samples.begin() + (size_t(row) * plane.width + x1));
    }
  }
  for (int row = y; row < std::min(height_, y + copy.size); row += 4) {
    for (int column = x; column < std::min(width_, x + copy.size); column += 4) {
      copy.modes.push_back(modes_[size_t(row / 4) * (width_ / 4) + column / 4]);
    }
  }
  return copy;
}

void CodingState::restore(const RegionCopy& copy) {
  for (int component = 0; component < 3; ++component) {
    const int scale = component == kLuma ? 1 : 2;
    Plane& plane = planes_[component];
    const int x0 = copy.x / scale;
    const int y0 = copy.y / scale;
    const int x1 = std::min(plane.width, x0 + copy.size / scale);
    const int y1 = std::min(plane.height, y0 + copy.size / scale);
    auto source = copy.samples[component].begin();
    for (int row = y0; row < y1; ++row) {
      std::copy(source, source + (x1 - x0), plane.samples.begin() + (size_t(row) * plane.width + x0));
      source += x1 - x0;
    }
  }
  auto mode = copy.modes.begin();
  for (int row = copy.y; row < std::min(height_, copy.y + copy.size); row += 4) {
    for (int column = copy.x; column < std::min(width_, copy.x + copy.size); column += 4) {
      modes_[size_t(row / 4) * (width_ / 4) + column / 4] = *mode++;
    }
  }
}

}  // namespace tpz
