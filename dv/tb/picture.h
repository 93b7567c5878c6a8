// Raw test pictures, their memory layout and the padded source CTU
#pragma once

#include <algorithm>
#include <cstddef>
#include <cstdint>
#include <cstdio>
#include <stdexcept>
#include <string>
#include <vector>

#include "axi_memory.h"

namespace tb {

// One 4:2:0 picture as stored in its raw file
struct Picture {
  uint32_t width = 0;
  uint32_t height = 0;
  bool planar8 = false;
  std::vector<uint16_t> luma;     // file words, W x H
  std::vector<uint16_t> cb, cr;   // file words, W/2 x H/2

  uint32_t chroma_width() const { return width / 2; }
  uint32_t chroma_height() const { return height / 2; }
};

// Raw yuv420p or p010le file, one frame
inline Picture load_picture(const std::string& path, uint32_t width, uint32_t height,
                            bool planar8) {
  Picture picture;
  picture.width = width;
  picture.height = height;
  picture.planar8 = planar8;
  size_t luma_count = size_t(width) * height;
  size_t chroma_count = luma_count / 4;
  size_t bytes = planar8 ? luma_count + 2 * chroma_count : 2 * (luma_count + 2 * chroma_count);

  std::vector<uint8_t> raw(bytes);
  FILE* file = std::fopen(path.c_str(), "rb");
  if (!file) throw std::runtime_error("cannot open " + path);
  size_t got = std::fread(raw.data(), 1, bytes, file);
  std::fclose(file);
  if (got != bytes) throw std::runtime_error(path + " is shorter than one frame");

  picture.luma.resize(luma_count);
  picture.cb.resize(chroma_count);
  picture.cr.resize(chroma_count);
  if (planar8) {
    for (size_t i = 0; i < luma_count; ++i) picture.luma[i] = raw[i];
    for (size_t i = 0; i < chroma_count; ++i) {
      picture.cb[i] = raw[luma_count + i];
      picture.cr[i] = raw[luma_count + chroma_count + i];
    }
  } else {
    auto word = [&](size_t index) { return uint16_t(raw[2 * index] | raw[2 * index + 1] << 8); };
    for (size_t i = 0; i < luma_count; ++i) picture.luma[i] = word(i);
    for (size_t i = 0; i < chroma_count; ++i) {
      picture.cb[i] = word(luma_count + 2 * i);
      picture.cr[i] = word(luma_count + 2 * i + 1);
    }
  }
  return picture;
}

// Window of a larger picture, with x, y, width and height even so chroma stays aligned
inline Picture crop_picture(const Picture& source, uint32_t x, uint32_t y, uint32_t width,
                            uint32_t height) {
  if (x + width > source.width || y + height > source.height || (x | y | width | height) & 1)
    throw std::runtime_error("crop window outside the picture or not even");
  Picture picture;
  picture.width = width;
  picture.height = height;
  picture.planar8 = source.planar8;
  for (uint32_t row = 0; row < height; ++row) {
    auto first = source.luma.begin() + ptrdiff_t(size_t(y + row) * source.width + x);
    picture.luma.insert(picture.luma.end(), first, first + width);
  }
  uint32_t source_chroma = source.chroma_width();
  for (uint32_t row = 0; row < height / 2; ++row) {
    size_t offset = size_t(y / 2 + row) * source_chroma + x / 2;
    auto cb = source.cb.begin() + ptrdiff_t(offset);
    auto cr = source.cr.begin() + ptrdiff_t(offset);
    picture.cb.insert(picture.cb.end(), cb, cb + width / 2);
    picture.cr.insert(picture.cr.end(), cr, cr + width / 2);
  }
  return picture;
}

// Where a picture sits in memory
struct Layout {
  uint64_t base_y = 0, base_cb = 0, base_cr = 0;
  uint32_t stride_y = 0, stride_c = 0;
  uint64_t end = 0;
};

inline uint32_t round_up(uint32_t value, uint32_t unit) { return (value + unit - 1) / unit * unit; }

// Plane byte widths of a row
inline uint32_t luma_row_bytes(const Picture& picture) {
  return picture.planar8 ? picture.width : 2 * picture.width;
}
inline uint32_t chroma_row_bytes(const Picture& picture) {
  return picture.planar8 ? picture.width / 2 : 2 * picture.width;
}

// Planes are placed from base with the given strides (0 picks the tightest legal one)
inline Layout place_picture(const Picture& picture, uint64_t base, uint32_t stride_y,
                            uint32_t stride_c) {
  Layout layout;
  layout.stride_y = stride_y ? stride_y : round_up(luma_row_bytes(picture), 64);
  layout.stride_c = stride_c ? stride_c : round_up(chroma_row_bytes(picture), 64);
  if (!picture.planar8 && !stride_c) layout.stride_c = layout.stride_y;
  layout.base_y = base;
  uint64_t next = base + uint64_t(layout.stride_y) * picture.height;
  layout.base_cb = round_up(uint32_t(next - base), 4096) + base + 64;
  next = layout.base_cb + uint64_t(layout.stride_c) * picture.chroma_height();
  layout.base_cr = 0;
  if (picture.planar8) {
    layout.base_cr = round_up(uint32_t(next - base), 4096) + base + 128;
    next = layout.base_cr + uint64_t(layout.stride_c) * picture.chroma_height();
  }
  layout.end = next;
  return layout;
}

// Writes the picture, leaving the bytes between rows at their fill value
inline void store_picture(AxiMemory& memory, const Picture& picture, const Layout& layout) {
  memory.add_region(layout.base_y, layout.end - layout.base_y, 0xa5);
  uint32_t chroma_width = picture.chroma_width();
  std::vector<uint8_t> row;
  for (uint32_t y = 0; y < picture.height; ++y) {
    row.clear();
    for (uint32_t x = 0; x < picture.width; ++x) {
      uint16_t value = picture.luma[size_t(y) * picture.width + x];
      row.push_back(uint8_t(value));
      if (!picture.planar8) row.push_back(uint8_t(value >> 8));
    }
    memory.write(layout.base_y + uint64_t(y) * layout.stride_y, row.data(), row.size());
  }
  for (uint32_t y = 0; y < picture.chroma_height(); ++y) {
    std::vector<uint8_t> row_cb, row_cr;
    for (uint32_t x = 0; x < chroma_width; ++x) {
      uint16_t cb = picture.cb[size_t(y) * chroma_width + x];
      uint16_t cr = picture.cr[size_t(y) * chroma_width + x];
      if (picture.planar8) {
        row_cb.push_back(uint8_t(cb));
        row_cr.push_back(uint8_t(cr));
      } else {
        row_cb.push_back(uint8_t(cb));
        row_cb.push_back(uint8_t(cb >> 8));
        row_cb.push_back(uint8_t(cr));
        row_cb.push_back(uint8_t(cr >> 8));
      }
    }
    memory.write(layout.base_cb + uint64_t(y) * layout.stride_c, row_cb.data(), row_cb.size());
    if (picture.planar8)
      memory.write(layout.base_cr + uint64_t(y) * layout.stride_c, row_cr.data(), row_cr.size());
  }
}

inline std::vector<PlaneWindow> picture_windows(const Picture& picture, const Layout& layout) {
  std::vector<PlaneWindow> planes;
  planes.push_back({layout.base_y, layout.stride_y, picture.height, luma_row_bytes(picture)});
  planes.push_back({layout.base_cb, layout.stride_c, picture.chroma_height(),
                    chroma_row_bytes(picture)});
  if (picture.planar8)
    planes.push_back({layout.base_cr, layout.stride_c, picture.chroma_height(),
                      chroma_row_bytes(picture)});
  return planes;
}

// Internal 10-bit sample of a file word for the coded bit depth
inline uint16_t convert_sample(uint16_t word, bool planar8, bool bd10) {
  if (planar8) return bd10 ? uint16_t(word << 2) : word;
  uint16_t s10 = word >> 6;
  return bd10 ? s10 : uint16_t(std::min((s10 + 2) >> 2, 255));
}

// Padded CTU: 64x64 luma and two 32x32 chroma arrays, clamped at the picture edge
struct SourceCtu {
  uint16_t luma[64][64];
  uint16_t cb[32][32];
  uint16_t cr[32][32];
};

inline SourceCtu padded_ctu(const Picture& picture, bool bd10, uint32_t cx, uint32_t cy) {
  SourceCtu ctu;
  uint32_t chroma_width = picture.chroma_width();
  for (uint32_t y = 0; y < 64; ++y) {
    uint32_t py = std::min(64 * cy + y, picture.height - 1);
    for (uint32_t x = 0; x < 64; ++x) {
      uint32_t px = std::min(64 * cx + x, picture.width - 1);
      ctu.luma[y][x] = convert_sample(picture.luma[size_t(py) * picture.width + px],
                                      picture.planar8, bd10);
    }
  }
  for (uint32_t y = 0; y < 32; ++y) {
    uint32_t py = std::min(32 * cy + y, picture.chroma_height() - 1);
    for (uint32_t x = 0; x < 32; ++x) {
      uint32_t px = std::min(32 * cx + x, chroma_width - 1);
      size_t index = size_t(py) * chroma_width + px;
      ctu.cb[y][x] = convert_sample(picture.cb[index], picture.planar8, bd10);
      ctu.cr[y][x] = convert_sample(picture.cr[index], picture.planar8, bd10);
    }
  }
  return ctu;
}

inline uint16_t mean4(uint16_t a, uint16_t b, uint16_t c, uint16_t d) {
  return uint16_t((a + b + c + d + 2) >> 2);
}

}  // namespace tb
