// Tupiza-IMD transaction-level reference model
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <vector>

namespace tpz {

struct PicConfig {
  uint16_t pic_id;
  uint32_t width, height;
  bool planar8;
  bool bd10;
  int bank;
  int qp;
  int cb_qp_offset, cr_qp_offset;
  uint64_t base_y, base_cb, base_cr;
  uint32_t stride_y, stride_c;

  // Search settings at their reset values
  int depth_min = 0;
  int depth_max = 4;
  bool tu_split = true;
  bool strong_smooth = false;
  std::array<int, 5> rmd_cap = {10, 10, 10, 10, 10};
  std::array<int, 5> rdo_count = {2, 3, 3, 3, 2};
  uint32_t guard_split = 2600;
  uint32_t guard_fallback = 2600;
  bool rough_split = true;
  int split_margin = 3;  // sixteenths
};

struct Tables {
  uint32_t lambda_rdo[52];
  uint32_t lambda_rmd[52];
  uint8_t cost[36];
  static Tables defaults();
};

struct Beat {
  uint64_t data;
  bool last;
  uint8_t user;
};

// How the search reached one coded CU, in the order of the CU records
struct CuPath {
  bool full_search = false;     // admitted against GUARD_FALLBACK, every kept candidate coded
  bool split_explored = false;  // its split was coded beside it and lost
  bool tu_split_tried = false;  // the first-ranked candidate tried the transform split
  bool nxn_tried = false;       // 8x8 CU whose NxN hypothesis was coded
  bool has_2nx2n = false;       // 2Nx2N hypothesis coded, beside NxN or alone
};

struct CtuPackets {
  int cx, cy;
  std::vector<Beat> syn, rec;
  uint64_t distortion;
  uint32_t rate;

  // Statistics beat, the count being max(chain_count, ceil(beat_count / 2))
  uint32_t nominal_count;
  bool guard_split_reached;
  bool guard_fallback_reached;

  // Both parts of the count at the end of the CTU
  uint32_t chain_count = 0;
  uint32_t beat_count = 0;

  // One entry per CU record
  std::vector<CuPath> paths;

  // CUs of depth 0 to 2 that took their split alone, by the index of their 2Nx2N PU. Such a CU has
  // no record of its own, so its path shows only here.
  std::array<bool, 21> split_alone{};
};

using MemRead = std::function<uint8_t(uint64_t addr)>;

// Encode one picture read from memory; tag is the picture's configuration tag; returns one entry per CTU in raster order.
// Throws std::invalid_argument for a picture the model cannot code.
std::vector<CtuPackets> encode_picture(const PicConfig& cfg, const Tables& tables, const MemRead& mem, int tag);

// Decode path: rebuild the reconstruction packet of every CTU from the syntax packets alone.
// Throws std::runtime_error when a packet does not parse.
std::vector<std::vector<Beat>> decode_picture(uint32_t width, uint32_t height,
                                              const std::vector<std::vector<Beat>>& syn_packets);

// Optional helpers the harness may use
uint64_t picture_cost(const std::vector<CtuPackets>& ctus, const PicConfig& cfg, const Tables& tables);  // total J

struct SearchTotals { uint64_t distortion = 0; uint64_t rate = 0; int qp = 0; };
// Exhaustive search over all luma modes, all CU depths and the full RQT, one entry per CTU in raster order
std::vector<SearchTotals> exhaustive_picture(const PicConfig& cfg, const Tables& tables, const MemRead& mem);
// Total J of a picture, the sum over CTUs of D + ((lambda_rdo(QpY) * R) >> 12), as picture_cost computes it
uint64_t totals_cost(const std::vector<SearchTotals>& ctus, const PicConfig& cfg, const Tables& tables);

}  // namespace tpz
