// Open-loop rough search on original luma samples
#include <algorithm>
#include <cstdint>
#include <cstdlib>
#include <stdexcept>

#include "coding_state.h"
#include "predict.h"
#include "rate.h"
#include "units.h"

namespace tpz {

namespace {

constexpr int kSeedModes[11] = {kModePlanar, kModeDc, 10, 26, 2, 18, 34, 6, 14, 22, 30};

// Angular modes wrap on the ring 2 to 34
int angular_step(int mode, int step) { return 2 + ((mode - 2 + step) % 33 + 33) % 33; }

// SATD of a size x size block of a difference array with row pitch `pitch`. The sum of absolute values
// does not depend on the order of the Hadamard rows, so plain butterflies do.
template <int size>
uint64_t satd(const int32_t* difference, int pitch) {
  int32_t block[size * size];
  for (int y = 0; y < size; ++y) {
    for (int x = 0; x < size; ++x) block[y * size + x] = difference[y * pitch + x];
  }
  for (int span = 1; span < size; span *= 2) {
    for (int y = 0; y < size; ++y) {
      for (int start = 0; start < size; start += 2 * span) {
        for (int i = start; i < start + span; ++i) {
          const int32_t a = block[y * size + i];
          const int32_t b = block[y * size + i + span];
          block[y * size + i] = a + b;
          block[y * size + i + span] = a - b;
        }
      }
    }
  }
  for (int span = 1; span < size; span *= 2) {
    for (int start = 0; start < size; start += 2 * span) {
      for (int i = start; i < start + span; ++i) {
        for (int x = 0; x < size; ++x) {
          const int32_t a = block[i * size + x];
          const int32_t b = block[(i + span) * size + x];
          block[i * size + x] = a + b;
          block[(i + span) * size + x] = a - b;
        }
      }
    }
  }
  uint32_t sum = 0;
  for (int i = 0; i < size * size; ++i) sum += uint32_t(std::abs(block[i]));
  return size == 4 ? (sum + 1) >> 1 : (sum + 2) >> 2;
}

// Original samples and unfiltered references of one prediction block
struct RoughBlock {
  int log2_size = 2;
  std::vector<int> refs;
  std::vector<int32_t> original;
};

class CtuSearch {
 public:
  CtuSearch(const PicConfig& cfg, const Tables& tables, const Plane& luma, int ctu_x, int ctu_y, const RoughCtu* left)
      : cfg_(cfg),
        tables_(tables),
        luma_(luma),
        left_(left),
        width_(int(cfg.width)),
        height_(int(cfg.height)),
        bit_depth_(cfg.bd10 ? 10 : 8),
        lambda_(lambda_rmd(tables, cfg.qp, bit_depth_)) {
    result_.ctu_x = ctu_x;
    result_.ctu_y = ctu_y;
    origin_x_ = kCtuSize * ctu_x;
    origin_y_ = kCtuSize * ctu_y;
  }

  RoughCtu run();

 private:
  CuShape shape(int x, int y, int depth) const { return cu_shape(cfg_, origin_x_ + x, origin_y_ + y, depth); }
  void mark_reached(int x, int y, int depth);
  uint64_t tree_cost(int x, int y, int depth, bool parent_2nx2n);
  void search_pu(RoughPu& pu);
  std::vector<int> candidate_list(const RoughPu& pu) const;
  int mpm_neighbour(int depth, int x, int y) const;
  RoughBlock block_at(int x, int y, int log2_size) const;
  uint64_t distortion(const RoughBlock& block, int mode) const;

  const RoughPu* same_depth_pu(int depth, int x, int y) const {
    if (x < 0 || y < 0 || x >= kCtuSize || y >= kCtuSize) return nullptr;
    return &result_.pus[pu_index(depth, x, y)];
  }

  const PicConfig& cfg_;
  const Tables& tables_;
  const Plane& luma_;
  const RoughCtu* left_;
  int width_;
  int height_;
  int bit_depth_;
  uint64_t lambda_;
  int origin_x_ = 0;
  int origin_y_ = 0;
  RoughCtu result_;
};

RoughCtu CtuSearch::run() {
  for (int depth = 0; depth < kNumPuDepths; ++depth) {
    const int size = kCtuSize >> depth;
    for (int y = 0; y < kCtuSize; y += size) {
      for (int x = 0; x < kCtuSize; x += size) {
        RoughPu& pu = result_.pus[pu_index(depth, x, y)];
        pu.depth = depth;
        pu.x = x;
        pu.y = y;
        pu.size = size;
      }
    }
  }
  mark_reached(0, 0, 0);

  // Parents first, then z-scan order within a depth
  for (int depth = 0; depth < kNumPuDepths; ++depth) {
    for (int index = kPuIndexBase[depth]; index < kPuIndexBase[depth + 1]; ++index) {
      if (result_.pus[index].searched) search_pu(result_.pus[index]);
    }
  }
  if (cfg_.rough_split) tree_cost(0, 0, 0, false);
  return result_;
}


// Marks the PUs that are searched, walking the CUs the encoder can reach
void CtuSearch::mark_reached(int x, int y, int depth) {
  const CuShape cu = shape(x, y, depth);
  if (!cu.coded) return;
  if (cu.has_2nx2n) result_.pus[pu_index(depth, x, y)].searched = true;
  if (cu.has_nxn) {
    for (int k = 0; k < 4; ++k) result_.pus[pu_index(4, x + 4 * (k & 1), y + 4 * (k >> 1))].searched = true;
  }
  if (!cu.explores_split) return;
  const int half = (kCtuSize >> depth) / 2;
  for (int k = 0; k < 4; ++k) mark_reached(x + half * (k & 1), y + half * (k >> 1), depth + 1);
}

// Rough tree cost T of a reached CU, narrowing every inside CU with both sides on the way. The value
// returned for a CU that crosses the picture edge is never used. Only a CU whose parent has a 2Nx2N
// hypothesis is narrowed, except that one whose children explore no split may go to its split.
uint64_t CtuSearch::tree_cost(int x, int y, int depth, bool parent_2nx2n) {
  const CuShape cu = shape(x, y, depth);
  if (!cu.coded) return 0;
  const uint64_t own = cu.has_2nx2n ? result_.pus[pu_index(depth, x, y)].best_cost : UINT64_MAX;

  if (cu.has_nxn) {
    uint64_t parts = 0;
    for (int k = 0; k < 4; ++k) parts += result_.pus[pu_index(4, x + 4 * (k & 1), y + 4 * (k >> 1))].best_cost;
    return std::min(own, parts);
  }
  if (!cu.explores_split) return own;

  uint64_t kids = 0;
  const int half = (kCtuSize >> depth) / 2;
  for (int k = 0; k < 4; ++k) kids += tree_cost(x + half * (k & 1), y + half * (k >> 1), depth + 1, cu.has_2nx2n);
  if (!cu.has_2nx2n) return kids;

  const Narrow choice = rough_split_choice(own, kids, cfg_.split_margin);
  const bool kids_whole = depth + 1 >= std::min(3, int(cfg_.depth_max));
  result_.narrow[pu_index(depth, x, y)] = parent_2nx2n || (choice == kNarrowSplit && kids_whole) ? choice : kNarrowNone;
  return std::min(own, kids);
}

std::vector<int> CtuSearch::candidate_list(const RoughPu& pu) const {
  std::vector<int> parent_best;
  std::vector<int> neighbours;
  if (pu.depth > 0) {
    const int parent_size = 2 * pu.size;
    const RoughPu& parent = result_.pus[pu_index(pu.depth - 1, pu.x & ~(parent_size - 1), pu.y & ~(parent_size - 1))];
    if (parent.searched) parent_best.assign(parent.best.begin(), parent.best.begin() + parent.best_count);
  }
  if (parent_best.empty()) return rough_list(cfg_.rmd_cap[pu.depth], parent_best, neighbours);

  // Left, above, above-left, above-right and below-left, when searched earlier in this CTU
  const int own = pu_index(pu.depth, pu.x, pu.y);
  const int positions[5][2] = {{pu.x - 1, pu.y},
                               {pu.x, pu.y - 1},
                               {pu.x - 1, pu.y - 1},
                               {pu.x + pu.size, pu.y - 1},
                               {pu.x - 1, pu.y + pu.size}};
  for (const auto& position : positions) {
    const RoughPu* neighbour = same_depth_pu(pu.depth, position[0], position[1]);
    if (neighbour == nullptr || !neighbour->searched) continue;
    if (pu_index(pu.depth, neighbour->x, neighbour->y) >= own) continue;
    neighbours.push_back(neighbour->best[0]);
  }
  return rough_list(cfg_.rmd_cap[pu.depth], parent_best, neighbours);
}

// Best rough mode of the same-depth PU covering (x, y), or DC
int CtuSearch::mpm_neighbour(int depth, int x, int y) const {
  if (y < 0 || origin_x_ + x < 0) return kModeDc;
  if (x >= 0) {
    const RoughPu* pu = same_depth_pu(depth, x, y);
    return pu->searched ? pu->best[0] : kModeDc;
  }
  if (left_ == nullptr) throw std::invalid_argument("rough search needs the CTU to the left");
  const RoughPu& pu = left_->pus[pu_index(depth, x + kCtuSize, y)];
  return pu.searched ? pu.best[0] : kModeDc;
}

RoughBlock CtuSearch::block_at(int x, int y, int log2_size) const {
  const int size = 1 << log2_size;
  RoughBlock block;
  block.log2_size = log2_size;
  block.refs = gather_references(luma_, width_, height_, kLuma, origin_x_ + x, origin_y_ + y, log2_size, bit_depth_);
  block.original.resize(size_t(size) * size);
  for (int row = 0; row < size; ++row) {
    for (int column = 0; column < size; ++column) {
      block.original[row * size + column] = luma_.at(origin_x_ + x + column, origin_y_ + y + row);
    }
  }
  return block;
}

// SATD of one prediction block, with the checkerboard of half the 8x8 blocks at 32x32
uint64_t CtuSearch::distortion(const RoughBlock& block, int mode) const {
  const int size = 1 << block.log2_size;
  const std::vector<int> pred = predict_block(
      filter_references(block.refs, block.log2_size, mode, true, cfg_.strong_smooth, bit_depth_), block.log2_size, mode,
      true, bit_depth_);
  std::vector<int32_t> difference(size_t(size) * size);
  for (size_t i = 0; i < difference.size(); ++i) difference[i] = block.original[i] - pred[i];
  if (size == 4) return satd<4>(difference.data(), 4);

  uint64_t sum = 0;
  for (int row = 0; row < size / 8; ++row) {
    for (int column = 0; column < size / 8; ++column) {
      if (size == 32 && (row + column) % 2 != 0) continue;
      sum += satd<8>(difference.data() + (8 * row * size + 8 * column), size);
    }
  }
  return sum;
}

void CtuSearch::search_pu(RoughPu& pu) {
  const std::array<int, 3> mpm =
      most_probable_modes(mpm_neighbour(pu.depth, pu.x - 1, pu.y), mpm_neighbour(pu.depth, pu.x, pu.y - 1));

  // A 64x64 PU is scored as four 32x32 quadrants, each with its own references
  std::vector<RoughBlock> blocks;
  if (pu.size == kCtuSize) {
    for (int quadrant = 0; quadrant < 4; ++quadrant) blocks.push_back(block_at(32 * (quadrant & 1), 32 * (quadrant >> 1), 5));
  } else {
    blocks.push_back(block_at(pu.x, pu.y, kCtuLog2 - pu.depth));
  }

  for (int mode : candidate_list(pu)) {
    uint64_t sad = 0;
    for (const RoughBlock& block : blocks) sad += distortion(block, mode);
    const LumaModeSyntax syntax = luma_mode_syntax(mode, mpm);
    const uint64_t mode_rate = luma_mode_cost(tables_, syntax.prev_flag, syntax.value);
    pu.ranked.push_back(RoughCandidate{mode, sad + ((lambda_ * mode_rate) >> 12)});
  }

  std::sort(pu.ranked.begin(), pu.ranked.end(), [](const RoughCandidate& a, const RoughCandidate& b) {
    return a.cost != b.cost ? a.cost < b.cost : a.mode < b.mode;
  });
  pu.count = std::min(cfg_.rdo_count[pu.depth], int(pu.ranked.size()));
  for (int k = 0; k < pu.count; ++k) pu.modes[k] = pu.ranked[k].mode;
  pu.best_count = std::min(2, int(pu.ranked.size()));
  for (int k = 0; k < pu.best_count; ++k) pu.best[k] = pu.ranked[k].mode;
  pu.best_cost = pu.ranked.front().cost << (pu.size >= 32 ? 1 : 0);
}

}  // namespace

std::vector<int> rough_list(int cap, const std::vector<int>& parent_best, const std::vector<int>& neighbours) {
  std::vector<int> list;
  auto add = [&](int mode) {
    if (int(list.size()) < cap && std::find(list.begin(), list.end(), mode) == list.end()) list.push_back(mode);
  };

  if (!parent_best.empty()) {
    for (int mode : parent_best) add(mode);
    add(kModePlanar);
    add(kModeDc);

    // Planar and DC have no angular neighbours
    for (int step : {1, 2}) {
      for (int mode : parent_best) {
        if (mode <= kModeDc) continue;
        add(angular_step(mode, -step));
        add(angular_step(mode, step));
      }
    }
    for (int mode : neighbours) add(mode);
  }
  for (int mode : kSeedModes) add(mode);
  return list;
}

Narrow rough_split_choice(uint64_t own, uint64_t kids, int margin) {
  const uint64_t scaled = 16 + uint64_t(margin);
  if (16 * kids > scaled * own) return kNarrowUnsplit;
  if (16 * own > scaled * kids) return kNarrowSplit;
  return kNarrowNone;
}

CuShape cu_shape(const PicConfig& cfg, int x, int y, int depth) {
  CuShape cu;
  const int size = kCtuSize >> depth;
  const int width = int(cfg.width);
  const int height = int(cfg.height);
  cu.coded = x < width && y < height;
  if (!cu.coded) return cu;
  cu.inside = x + size <= width && y + size <= height;
  cu.has_2nx2n = cu.inside && depth >= cfg.depth_min;
  cu.has_nxn = cu.inside && depth == 3 && cfg.depth_max == 4;
  cu.explores_split = !cu.inside || (depth < 3 && depth < cfg.depth_max);
  return cu;
}

int pu_index(int depth, int x, int y) {
  return kPuIndexBase[depth] + (zscan_index(x >> 2, y >> 2) >> (2 * (4 - depth)));
}

RoughCtu rough_search_ctu(const PicConfig& cfg, const Tables& tables, const Plane& luma, int ctu_x, int ctu_y,
                          const RoughCtu* left) {
  if (luma.width != int(cfg.width) || luma.height != int(cfg.height)) {
    throw std::invalid_argument("luma plane does not match the picture");
  }
  return CtuSearch(cfg, tables, luma, ctu_x, ctu_y, left).run();
}

std::vector<RoughCtu> rough_search_picture(const PicConfig& cfg, const Tables& tables, const Plane& luma) {
  std::vector<RoughCtu> ctus;
  const int ctus_wide = int(cfg.width + kCtuSize - 1) / kCtuSize;
  const int ctus_high = int(cfg.height + kCtuSize - 1) / kCtuSize;
  ctus.reserve(size_t(ctus_wide) * ctus_high);
  for (int ctu_y = 0; ctu_y < ctus_high; ++ctu_y) {
    for (int ctu_x = 0; ctu_x < ctus_wide; ++ctu_x) {
      ctus.push_back(rough_search_ctu(cfg, tables, luma, ctu_x, ctu_y, ctu_x > 0 ? &ctus.back() : nullptr));
    }
  }
  return ctus;
}

}  // namespace tpz
