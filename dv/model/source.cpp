// Source picture read from memory
#include "source.h"

namespace tpz {

namespace {

int convert_p010(unsigned word, bool bd10) {
  const int s10 = int(word >> 6);
  return bd10 ? s10 : std::min((s10 + 2) >> 2, 255);
}

int convert_planar8(unsigned byte, bool bd10) { return bd10 ? int(byte << 2) : int(byte); }

}  // namespace

SourcePicture load_source(const PicConfig& cfg, const MemRead& mem) {
  const int width = int(cfg.width);
  const int height = int(cfg.height);
  SourcePicture source;
  source.bit_depth = cfg.bd10 ? 10 : 8;
  source.planes = {Plane(width, height), Plane(width / 2, height / 2), Plane(width / 2, height / 2)};

  auto word_at = [&](uint64_t address) { return unsigned(mem(address)) | (unsigned(mem(address + 1)) << 8); };

  // Luma
  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; ++x) {
      const uint64_t row = cfg.base_y + uint64_t(y) * cfg.stride_y;
      source.planes[kLuma].at(x, y) = uint16_t(cfg.planar8 ? convert_planar8(mem(row + x), cfg.bd10)
                                                           : convert_p010(word_at(row + 2 * uint64_t(x)), cfg.bd10));
    }
  }

  // Chroma, interleaved for P010
  for (int y = 0; y < height / 2; ++y) {
    for (int x = 0; x < width / 2; ++x) {
      if (cfg.planar8) {
        source.planes[kCb].at(x, y) = uint16_t(convert_planar8(mem(cfg.base_cb + uint64_t(y) * cfg.stride_c + x), cfg.bd10));
        source.planes[kCr].at(x, y) = uint16_t(convert_planar8(mem(cfg.base_cr + uint64_t(y) * cfg.stride_c + x), cfg.bd10));
      } else {
        const uint64_t address = cfg.base_cb + uint64_t(y) * cfg.stride_c + 4 * uint64_t(x);
        source.planes[kCb].at(x, y) = uint16_t(convert_p010(word_at(address), cfg.bd10));
        source.planes[kCr].at(x, y) = uint16_t(convert_p010(word_at(address + 2), cfg.bd10));
      }
    }
  }
  return source;
}

}  // namespace tpz
