// Source picture read from memory
#pragma once

#include <array>

#include "common.h"
#include "tpz_model.h"

namespace tpz {

struct SourcePicture {
  int bit_depth = 8;
  std::array<Plane, 3> planes;

  // Padded source sample, clamped to the picture
  int sample(int component, int x, int y) const { return planes[component].padded(x, y); }
};

SourcePicture load_source(const PicConfig& cfg, const MemRead& mem);

}  // namespace tpz
