// Search settings and the parts of a syntax packet that the harness reads on its own
#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "apb_map.h"
#include "tpz_model.h"

namespace tb {

constexpr int kDepths = 5;

struct SearchSettings {
  int depth_min = 0;
  int depth_max = 0;
  bool tu_split = false;
  bool strong_smooth = false;
  bool rough_split = false;
  int split_margin = 0;
  int rmd_cap[kDepths] = {};
  int rdo_count[kDepths] = {};
  uint32_t guard_split = 0;
  uint32_t guard_fallback = 0;

  static SearchSettings from_words(uint32_t search, uint32_t cap, uint32_t count, uint32_t guard) {
    SearchSettings settings;
    settings.depth_min = int(search & 7);
    settings.depth_max = int((search >> 4) & 7);
    settings.tu_split = (search >> 8) & 1;
    settings.strong_smooth = (search >> 9) & 1;
    settings.rough_split = (search >> 10) & 1;
    settings.split_margin = int((search >> 12) & 15);
    for (int d = 0; d < kDepths; ++d) {
      settings.rmd_cap[d] = int((cap >> (4 * d)) & 15);
      settings.rdo_count[d] = int((count >> (2 * d)) & 3);
    }
    settings.guard_split = guard & 0xffff;
    settings.guard_fallback = guard >> 16;
    return settings;
  }

  static SearchSettings reset_values() {
    return from_words(apb::kPicSearchReset, apb::kPicRmdCapReset, apb::kPicRdoCountReset,
                      apb::kPicGuardReset);
  }

  uint32_t search_word() const {
    return uint32_t(depth_min & 7) | uint32_t(depth_max & 7) << 4 | uint32_t(tu_split) << 8 |
           uint32_t(strong_smooth) << 9 | uint32_t(rough_split) << 10 |
           uint32_t(split_margin & 15) << 12;
  }
  uint32_t cap_word() const {
    uint32_t word = 0;
    for (int d = 0; d < kDepths; ++d) word |= uint32_t(rmd_cap[d] & 15) << (4 * d);
    return word;
  }
  uint32_t count_word() const {
    uint32_t word = 0;
    for (int d = 0; d < kDepths; ++d) word |= uint32_t(rdo_count[d] & 3) << (2 * d);
    return word;
  }
  uint32_t guard_word() const { return (guard_split & 0xffff) | (guard_fallback & 0xffff) << 16; }
};

struct CuRecord {
  int x = 0, y = 0;  // luma samples in the CTU
  int log2_size = 3;
  bool nxn = false;
  int chroma_index = 0;
  bool prev_flag[4] = {};
  int mode_index[4] = {};
  bool root_split = false;
};

struct SyntaxView {
  std::vector<CuRecord> cus;
  int coded_tu_splits = 0;
  int residuals = 0;
  bool has_stats = false;
  uint32_t nominal = 0;
  bool split_guard = false;
  bool fallback_guard = false;
  std::string error;
};

// Walks the typed records, stepping over the level beats of every residual record
inline SyntaxView read_syntax(const std::vector<tpz::Beat>& packet) {
  SyntaxView view;
  size_t count = packet.size();
  for (size_t i = 1; i < count && view.error.empty(); ++i) {
    uint64_t beat = packet[i].data;
    int type = int(beat >> 60);
    switch (type) {
      case 2: {
        CuRecord cu;
        cu.x = 8 * int((beat >> 57) & 7);
        cu.y = 8 * int((beat >> 54) & 7);
        cu.log2_size = 3 + int((beat >> 52) & 3);
        cu.nxn = (beat >> 44) & 1;
        cu.chroma_index = int((beat >> 41) & 7);
        for (int pu = 0; pu < 4; ++pu) {
          int field = int((beat >> (35 - 6 * pu)) & 0x3f);
          cu.prev_flag[pu] = field >> 5;
          cu.mode_index[pu] = field & 31;
        }
        view.cus.push_back(cu);
        break;
      }
      case 3: {
        bool split = ((beat >> 45) & 1) && ((beat >> 44) & 1);
        view.coded_tu_splits += split;
        if (((beat >> 46) & 7) == 0 && !view.cus.empty()) view.cus.back().root_split = split;
        break;
      }
      case 4: {
        size_t size = size_t(1) << ((beat >> 55) & 7);
        ++view.residuals;
        i += size * size / 4;
        if (i >= count) view.error = "residual record runs past the end of the packet";
        break;
      }
      case 5:
        if (i != count - 2) view.error = "statistics beat at " + std::to_string(i) + " of " +
                                         std::to_string(count);
        view.has_stats = true;
        view.nominal = uint32_t((beat >> 44) & 0xffff);
        view.split_guard = (beat >> 43) & 1;
        view.fallback_guard = (beat >> 42) & 1;
        break;
      case 15:
        if (i != count - 1) view.error = "trailer at beat " + std::to_string(i);
        break;
      default:
        view.error = "beat " + std::to_string(i) + " has record type " + std::to_string(type);
    }
  }
  if (view.error.empty() && !view.has_stats) view.error = "no statistics beat";
  return view;
}

// Whether the picture's search settings allow this CU, from the rules for reached CUs
inline std::string check_cu_depth(const CuRecord& cu, uint32_t ctu_x, uint32_t ctu_y,
                                  uint32_t width, uint32_t height, const SearchSettings& search) {
  uint32_t size = 1u << cu.log2_size;
  uint32_t x = 64 * ctu_x + uint32_t(cu.x), y = 64 * ctu_y + uint32_t(cu.y);
  int depth = 6 - cu.log2_size;
  if (x + size > width || y + size > height) return "CU crosses the picture edge";
  if (cu.nxn) {
    if (cu.log2_size != 3 || search.depth_max != 4) return "NxN CU outside the depth range";
    return "";
  }
  if (depth < search.depth_min) return "2Nx2N CU shallower than DEPTH_MIN";

  // Deeper than DEPTH_MAX only below a parent that crosses the edge
  if (depth > search.depth_max) {
    uint32_t parent = 2 * size;
    uint32_t parent_x = x & ~(parent - 1), parent_y = y & ~(parent - 1);
    if (parent_x + parent <= width && parent_y + parent <= height)
      return "2Nx2N CU deeper than DEPTH_MAX with its parent inside the picture";
  }
  return "";
}

// Size of the largest CU at this position that lies inside the picture and the depth range
inline int largest_log2(const CuRecord& cu, uint32_t ctu_x, uint32_t ctu_y, uint32_t width,
                        uint32_t height, const SearchSettings& search) {
  uint32_t x = 64 * ctu_x + uint32_t(cu.x), y = 64 * ctu_y + uint32_t(cu.y);
  for (int log2 = 6 - search.depth_min; log2 > 3; --log2) {
    uint32_t size = 1u << log2;
    uint32_t corner_x = x & ~(size - 1), corner_y = y & ~(size - 1);
    if (corner_x == x && corner_y == y && x + size <= width && y + size <= height) return log2;
  }
  return 3;
}

// Luma modes of a picture rebuilt from the CU records, with the MPM rules of the specification
class ModeMap {
 public:
  ModeMap(uint32_t width, uint32_t height)
      : columns_(int(width / 4)), rows_(int(height / 4)), modes_(size_t(columns_) * rows_, 1) {}

  // Records of one CTU in coding order; returns the mode of PU 0 of every CU, and every PU's
  // mode through pu_modes when given
  std::vector<int> decode(const std::vector<CuRecord>& cus, int ctu_x, int ctu_y,
                          std::vector<std::array<int, 4>>* pu_modes = nullptr) {
    std::vector<int> first_modes;
    for (const CuRecord& cu : cus) {
      int x = 64 * ctu_x + cu.x, y = 64 * ctu_y + cu.y;
      int size = 1 << cu.log2_size;
      int parts = cu.nxn ? 4 : 1;
      int pu_size = cu.nxn ? size / 2 : size;
      std::array<int, 4> modes{};
      for (int pu = 0; pu < parts; ++pu) {
        int pu_x = x + pu_size * (pu & 1), pu_y = y + pu_size * (pu >> 1);
        int mode = pu_mode(pu_x, pu_y, cu.prev_flag[pu], cu.mode_index[pu]);
        modes[size_t(pu)] = mode;
        if (pu == 0) first_modes.push_back(mode);
        for (int by = pu_y / 4; by < (pu_y + pu_size) / 4 && by < rows_; ++by)
          for (int bx = pu_x / 4; bx < (pu_x + pu_size) / 4 && bx < columns_; ++bx)
            modes_[size_t(by) * columns_ + bx] = mode;
      }
      if (pu_modes) pu_modes->push_back(modes);
    }
    return first_modes;
  }

 private:
  int at(int x, int y) const { return modes_[size_t(y / 4) * columns_ + x / 4]; }

  int pu_mode(int x, int y, bool prev_flag, int index) const {
    int left = x > 0 ? at(x - 1, y) : 1;
    int above = (y % 64) > 0 ? at(x, y - 1) : 1;
    int list[3];
    if (left == above) {
      if (left < 2) {
        list[0] = 0;
        list[1] = 1;
        list[2] = 26;
      } else {
        list[0] = left;
        list[1] = 2 + ((left + 29) % 32);
        list[2] = 2 + ((left - 1) % 32);
      }
    } else {
      list[0] = left;
      list[1] = above;
      list[2] = left != 0 && above != 0 ? 0 : left != 1 && above != 1 ? 1 : 26;
    }
    if (prev_flag) return list[index < 3 ? index : 0];

    std::sort(list, list + 3);
    int mode = index;
    for (int candidate : list)
      if (mode >= candidate) ++mode;
    return mode;
  }

  int columns_, rows_;
  std::vector<int> modes_;
};

}  // namespace tb
