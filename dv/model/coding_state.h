// Reconstructed picture, luma modes and neighbour availability
#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "common.h"

namespace tpz {

// Availability of neighbour (x, y) for the block at (block_x, block_y), both in the component's own samples,
// in a picture of the given luma size
bool neighbour_available(int width, int height, int component, int x, int y, int block_x, int block_y);

// 4N + 1 substituted neighbours of a block taken from a plane, unfiltered
std::vector<int> gather_references(const Plane& plane, int width, int height, int component, int x, int y,
                                   int log2_size, int bit_depth);

// Samples and luma modes of a square region, to undo a hypothesis
struct RegionCopy {
  int x = 0;
  int y = 0;
  int size = 0;
  std::array<std::vector<uint16_t>, 3> samples;
  std::vector<uint8_t> modes;
};

class CodingState {
 public:
  CodingState(int width, int height, int bit_depth);

  int width() const { return width_; }
  int height() const { return height_; }
  int bit_depth() const { return bit_depth_; }
  const Plane& recon(int component) const { return planes_[component]; }

  // Neighbour (x, y) of the block at (block_x, block_y), both in the component's own samples
  bool available(int component, int x, int y, int block_x, int block_y) const;

  // 4N + 1 substituted neighbours of a block from the reconstruction, unfiltered
  std::vector<int> references(int component, int x, int y, int log2_size) const;

  // MPM list of the luma PU at (x, y)
  std::array<int, 3> most_probable_modes(int x, int y) const;

  void write_block(int component, int x, int y, int log2_size, const std::vector<int>& samples);
  void set_luma_mode(int x, int y, int log2_size, int mode);

  // Region of a luma square and its chroma, clipped to the picture
  RegionCopy save(int x, int y, int log2_size) const;
  void restore(const RegionCopy& copy);

 private:
  int luma_mode_at(int x, int y) const { return modes_[size_t(y / 4) * (width_ / 4) + x / 4]; }

  int width_;
  int height_;
  int bit_depth_;
  std::array<Plane, 3> planes_;
  std::vector<uint8_t> modes_;
};

}  // namespace tpz
