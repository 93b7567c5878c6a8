// Model entry points for the unit testbenches
#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "common.h"
#include "tpz_model.h"

namespace tpz {

// Candidate store: PU k in z-scan order at depth d has index kPuIndexBase[d] + k
constexpr int kNumPuDepths = 5;
constexpr int kPuIndexBase[kNumPuDepths + 1] = {0, 1, 5, 21, 85, 341};
constexpr int kNumPus = 341;
constexpr int kMaxRdoCount = 3;

// Index of the PU at depth d whose top-left luma sample is (x, y) in the CTU
int pu_index(int depth, int x, int y);

// Which hypotheses a CU of the picture at luma (x, y) has before any rough split choice
struct CuShape {
  bool coded = false;
  bool inside = false;
  bool has_2nx2n = false;
  bool has_nxn = false;
  bool explores_split = false;
};
CuShape cu_shape(const PicConfig& cfg, int x, int y, int depth);

// Rough split choice of a CU of depth 0 to 2
enum Narrow : uint8_t { kNarrowNone = 0, kNarrowUnsplit = 1, kNarrowSplit = 2 };

struct RoughCandidate {
  int mode;
  uint64_t cost;  // Jrmd
};

struct RoughPu {
  bool searched = false;
  int depth = 0;
  int x = 0;  // top-left in the CTU, luma samples
  int y = 0;
  int size = 64;

  // Candidate store entry
  int count = 0;
  std::array<int, kMaxRdoCount> modes{};

  // Best and second-best rough modes; a list of one mode has no second
  int best_count = 0;
  std::array<int, 2> best{};

  // B, the first candidate's Jrmd, doubled for 64x64 and 32x32 PUs
  uint64_t best_cost = 0;

  // Whole list after sorting, for debugging a mismatch
  std::vector<RoughCandidate> ranked;
};

struct RoughCtu {
  int ctu_x = 0;
  int ctu_y = 0;
  std::array<RoughPu, kNumPus> pus;

  // Split choice by the index of the CU's 2Nx2N PU, kNarrowNone when ROUGH_SPLIT is clear
  std::array<Narrow, kPuIndexBase[3]> narrow{};
};

// Rough list of one PU, at most cap distinct modes. parent_best holds the parent's best and second-best
// rough modes (empty when the parent was not searched), and neighbours the best rough modes of the
// counted neighbouring PUs in the order left, above, above-left, above-right, below-left.
std::vector<int> rough_list(int cap, const std::vector<int>& parent_best, const std::vector<int>& neighbours);

// Side a CU keeps from B of its 2Nx2N PU (own) and the rough tree costs of its children (kids), with the
// margin in sixteenths
Narrow rough_split_choice(uint64_t own, uint64_t kids, int margin);

// Rough search of one CTU on the picture's converted luma plane (samples of cfg's bit depth).
// left is the result of the CTU to the left in the same row, or nullptr in column 0. Its best
// modes feed the MPMs of the PUs on the CTU's left edge.
RoughCtu rough_search_ctu(const PicConfig& cfg, const Tables& tables, const Plane& luma, int ctu_x, int ctu_y,
                          const RoughCtu* left);

// Every CTU of a picture in raster order
std::vector<RoughCtu> rough_search_picture(const PicConfig& cfg, const Tables& tables, const Plane& luma);

// One RDO lane job: one transform block of one component with one mode
struct LaneJob {
  int component = kLuma;
  int log2_size = 2;
  int mode = kModeDc;
  std::vector<int> refs;  // 4N + 1 after substitution and before smoothing, refs[0] is p(-1, 2N - 1)
  int qp = 0;             // QpY of the CTU
  int bit_depth = 8;
  int chroma_offset = 0;  // the picture's Cb or Cr offset, unused for luma
  bool strong_smooth = false;
  std::vector<int> original;  // N * N padded original samples in raster order
};

struct LaneResult {
  std::vector<int> prediction;
  std::vector<int16_t> levels;  // raster order of the block
  std::vector<int> recon;
  uint64_t sse = 0;
  uint32_t rate = 0;  // coded block flag and levels, 1/16 bit
  bool cbf = false;
};

LaneResult code_lane_job(const LaneJob& job, const Tables& tables);

// 4x4 loop: the five reference units of a 4x4 luma block in substitution order (below-left, left, corner,
// above, above-right), refs[0..3], refs[4..7], refs[8], refs[9..12] and refs[13..16]
constexpr int kLoopUnits = 5;

// Edges of an earlier 4x4 reconstruction that a later block takes as references
struct LoopEdges {
  std::array<int, 4> right{};   // column x = 3, top to bottom
  std::array<int, 4> bottom{};  // row y = 3, left to right
};

// References of a 4x4 luma block after splicing and substitution. Unit u is taken from splice[u] where that is
// set (the left units from its right column, the upper units from its bottom row, the corner from its
// bottom-right sample) and is otherwise left as refs holds it. Every unit whose avail bit is clear is then
// substituted.
std::vector<int> loop_references(const std::vector<int>& refs, const std::array<const LoopEdges*, kLoopUnits>& splice,
                                 const std::array<bool, kLoopUnits>& avail, int bit_depth);

}  // namespace tpz
