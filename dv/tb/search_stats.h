// How often the model's decisions take the encoder's speculative paths
#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <map>
#include <stdexcept>
#include <string>
#include <vector>

#include "syntax_view.h"
#include "tpz_model.h"
#include "units.h"

namespace tb {

// Counts over every CTU. A counter that needs a hypothesis to have run counts only the CUs whose
// path record says it ran, so CUs that took the fallback never count as a search that was made.
struct SearchStats {
  int nxn_cus = 0;
  int nxn_pu_rank[tpz::kMaxRdoCount] = {};
  int nxn_switches = 0;
  int nxn_mixed_cus = 0;
  int nxn_lost = 0;
  int split8_trials = 0;
  int split8_won = 0;
  int split8_other_rank = 0;

  // Every CU size
  int other_rank[4] = {};
  int chroma34 = 0;
  int unsplit_won = 0;
  int nxn_under_parent = 0;
  int mixed_ctus = 0;

  // Chroma modes that only the luma winner makes legal
  int later_chroma[4] = {};
  int nxn_chroma_dm = 0;
  int later_chroma_right = 0;
  int later_chroma_bottom = 0;
  int nxn_chroma_dm_right = 0;
  int nxn_chroma_dm_bottom = 0;

  // Rough split choice, over the CUs of depth 0 to 2 in the coded tree
  int narrow_split = 0;
  int narrow_fallback = 0;
  int narrow_unsplit = 0;
  int narrow_both = 0;
  int narrowed[3] = {};
  int edge_cus = 0;
  int margin_ties = 0;
  int split_held = 0;

  // CTUs counted and those that reached a guard level
  int ctus = 0;
  int guarded_ctus = 0;

  // Each chroma case as a line naming the CU, so a failing test can point at it
  std::vector<std::string> chroma_cases;

  // Named counters for --expect-min
  std::map<std::string, int> named() const {
    return {{"nxn_cus", nxn_cus},
            {"nxn_first", nxn_pu_rank[0]},
            {"nxn_second", nxn_pu_rank[1]},
            {"nxn_switches", nxn_switches},
            {"nxn_mixed", nxn_mixed_cus},
            {"nxn_lost", nxn_lost},
            {"split8_trials", split8_trials},
            {"split8_won", split8_won},
            {"split8_other_rank", split8_other_rank},
            {"other_rank8", other_rank[0]},
            {"other_rank16", other_rank[1]},
            {"other_rank32", other_rank[2]},
            {"other_rank64", other_rank[3]},
            {"chroma34", chroma34},
            {"unsplit_won", unsplit_won},
            {"nxn_under_parent", nxn_under_parent},
            {"mixed_ctus", mixed_ctus},
            {"later_chroma8", later_chroma[0]},
            {"later_chroma16", later_chroma[1]},
            {"later_chroma32", later_chroma[2]},
            {"later_chroma64", later_chroma[3]},
            {"nxn_chroma_dm", nxn_chroma_dm},
            {"later_chroma_right", later_chroma_right},
            {"later_chroma_bottom", later_chroma_bottom},
            {"nxn_chroma_dm_right", nxn_chroma_dm_right},
            {"nxn_chroma_dm_bottom", nxn_chroma_dm_bottom},
            {"narrow_split", narrow_split},
            {"narrow_fallback", narrow_fallback},
            {"narrow_unsplit", narrow_unsplit},
            {"narrow_both", narrow_both},
            {"narrow64", narrowed[0]},
            {"narrow32", narrowed[1]},
            {"narrow16", narrowed[2]},
            {"edge_cus", edge_cus},
            {"margin_ties", margin_ties},
            {"split_held", split_held},
            {"guarded_ctus", guarded_ctus}};
  }

  void add(const SearchStats& other) {
    nxn_cus += other.nxn_cus;
    for (int rank = 0; rank < tpz::kMaxRdoCount; ++rank)
      nxn_pu_rank[rank] += other.nxn_pu_rank[rank];
    nxn_switches += other.nxn_switches;
    nxn_mixed_cus += other.nxn_mixed_cus;
    nxn_lost += other.nxn_lost;
    split8_trials += other.split8_trials;
    split8_won += other.split8_won;
    split8_other_rank += other.split8_other_rank;
    for (int size = 0; size < 4; ++size) {
      other_rank[size] += other.other_rank[size];
      later_chroma[size] += other.later_chroma[size];
    }
    chroma34 += other.chroma34;
    unsplit_won += other.unsplit_won;
    nxn_under_parent += other.nxn_under_parent;
    mixed_ctus += other.mixed_ctus;
    nxn_chroma_dm += other.nxn_chroma_dm;
    later_chroma_right += other.later_chroma_right;
    later_chroma_bottom += other.later_chroma_bottom;
    nxn_chroma_dm_right += other.nxn_chroma_dm_right;
    nxn_chroma_dm_bottom += other.nxn_chroma_dm_bottom;
    narrow_split += other.narrow_split;
    narrow_fallback += other.narrow_fallback;
    narrow_unsplit += other.narrow_unsplit;
    narrow_both += other.narrow_both;
    for (int depth = 0; depth < 3; ++depth) narrowed[depth] += other.narrowed[depth];
    edge_cus += other.edge_cus;
    margin_ties += other.margin_ties;
    split_held += other.split_held;
    ctus += other.ctus;
    guarded_ctus += other.guarded_ctus;
    chroma_cases.insert(chroma_cases.end(), other.chroma_cases.begin(), other.chroma_cases.end());
  }

  std::string text() const {
    char line[1536];
    std::snprintf(line, sizeof line,
                  "over %d CTUs, %d of them with a guard level reached: NxN CUs %d, PUs on the "
                  "first candidate %d and the second %d, rank changes %d in %d mixed CUs, 2Nx2N "
                  "over NxN %d, 8x8 split trials %d won %d, other rank %d, later candidates at 8x8 "
                  "to 64x64 %d/%d/%d/%d, chroma 34 %d, unsplit over split %d, NxN under an inside "
                  "16x16 parent %d, CTUs of NxN and larger CUs %d, chroma legal only for a later "
                  "winner at 8x8 to 64x64 %d/%d/%d/%d, at the right edge %d, at the bottom edge %d, "
                  "NxN derived chroma off the 2Nx2N list %d, at the right edge %d, at the bottom "
                  "edge %d, narrowed to the split %d, to the unsplit CU %d, both kept %d, "
                  "fallbacks of those %d, narrowed at 64x64/32x32/16x16 %d/%d/%d, CUs across the edge %d, "
                  "costs on a margin bound %d, kept from the split %d",
                  ctus, guarded_ctus, nxn_cus, nxn_pu_rank[0], nxn_pu_rank[1], nxn_switches,
                  nxn_mixed_cus, nxn_lost, split8_trials, split8_won, split8_other_rank,
                  other_rank[0], other_rank[1], other_rank[2], other_rank[3], chroma34,
                  unsplit_won, nxn_under_parent, mixed_ctus, later_chroma[0], later_chroma[1],
                  later_chroma[2], later_chroma[3], later_chroma_right, later_chroma_bottom,
                  nxn_chroma_dm, nxn_chroma_dm_right, nxn_chroma_dm_bottom, narrow_split,
                  narrow_unsplit, narrow_both, narrow_fallback, narrowed[0], narrowed[1], narrowed[2], edge_cus, margin_ties,
                  split_held);
    return line;
  }
};

// Chroma mode of intra_chroma_pred_mode 0 to 4 under a luma mode, candidates 0 to 3 being planar,
// 26, 10 and DC with the one equal to the luma mode replaced by 34
inline int chroma_of(int index, int luma) {
  const int list[4] = {0, 26, 10, 1};
  if (index == 4) return luma;
  return list[index] == luma ? 34 : list[index];
}

inline bool chroma_legal(int chroma, int luma) {
  for (int index = 0; index <= 4; ++index)
    if (chroma_of(index, luma) == chroma) return true;
  return false;
}

inline int store_rank(const tpz::RoughPu& pu, int mode) {
  for (int rank = 0; rank < pu.count; ++rank)
    if (pu.modes[size_t(rank)] == mode) return rank;
  return -1;
}

inline std::string case_line(const char* kind, const CuRecord& cu, int luma, int rank,
                             const tpz::RoughPu& entry, int chroma) {
  std::string list;
  for (int other = 0; other < entry.count; ++other)
    list += (other ? "," : "") + std::to_string(entry.modes[size_t(other)]);
  char line[200];
  std::snprintf(line, sizeof line,
                "%s, CU at (%d,%d) size %d, luma %d rank %d of {%s}, chroma index %d mode %d",
                kind, cu.x, cu.y, 1 << cu.log2_size, luma, rank, list.c_str(), cu.chroma_index,
                chroma);
  return line;
}

// Rough split choice of one CTU, worked out again from the B of every searched PU
class RoughChoice {
 public:
  RoughChoice(const tpz::RoughCtu& rough, const tpz::PicConfig& config, int ctu_x, int ctu_y)
      : rough_(rough), config_(config), x0_(64 * ctu_x), y0_(64 * ctu_y) {
    narrow_.fill(tpz::kNarrowNone);
    visit(0, 0, 0);
  }

  tpz::Narrow narrow(int index) const { return narrow_[size_t(index)]; }
  bool tie(int index) const { return tie_[size_t(index)]; }
  bool held(int index) const { return held_[size_t(index)]; }

  bool inside(int depth, int x, int y) const {
    const int size = 64 >> depth;
    return x0_ + x + size <= int(config_.width) && y0_ + y + size <= int(config_.height);
  }
  bool outside(int x, int y) const {
    return x0_ + x >= int(config_.width) || y0_ + y >= int(config_.height);
  }

  // Only for a CU inside the picture
  bool has_2nx2n(int depth) const { return depth >= config_.depth_min && depth <= 3; }
  bool explores(int depth) const { return depth < 3 && depth < config_.depth_max; }

  // B of a PU, checked against its first candidate
  uint64_t best(int depth, int x, int y) const {
    const tpz::RoughPu& pu = rough_.pus[size_t(tpz::pu_index(depth, x, y))];
    if (!pu.searched || pu.ranked.empty())
      throw std::logic_error("rough tree cost needs a PU that was not searched");
    const uint64_t doubled = pu.ranked[0].cost << (depth < 2 ? 1 : 0);
    if (pu.best_cost != doubled)
      throw std::logic_error("best_cost " + std::to_string(pu.best_cost) + " of PU " +
                             std::to_string(tpz::pu_index(depth, x, y)) + ", expected " +
                             std::to_string(doubled));
    return pu.best_cost;
  }

 private:
  // A CU that crosses the edge has no hypothesis, but its children inside the picture can
  void visit(int depth, int x, int y) {
    if (outside(x, y)) return;
    if (inside(depth, x, y)) {
      tree_cost(depth, x, y, false);
      return;
    }
    const int half = 32 >> depth;
    for (int child = 0; child < 4; ++child)
      visit(depth + 1, x + half * (child & 1), y + half * (child >> 1));
  }

  // A CU whose parent has no 2Nx2N hypothesis (the 64x64 CU, one whose parent crosses the edge, or
  // one at DEPTH_MIN) never goes to its unsplit side, and goes to its split only when its children
  // explore no split. A tie counts only on a bound that can decide the choice.
  uint64_t tree_cost(int depth, int x, int y, bool parent_2nx2n) {
    const int half = 32 >> depth;
    if (depth == 3) {
      if (config_.depth_max < 4) return best(3, x, y);
      uint64_t parts = 0;
      for (int pu = 0; pu < 4; ++pu) parts += best(4, x + 4 * (pu & 1), y + 4 * (pu >> 1));
      return has_2nx2n(3) ? std::min(parts, best(3, x, y)) : parts;
    }
    if (!explores(depth)) return best(depth, x, y);

    uint64_t kids = 0;
    for (int child = 0; child < 4; ++child)
      kids += tree_cost(depth + 1, x + half * (child & 1), y + half * (child >> 1),
                        has_2nx2n(depth));
    if (!has_2nx2n(depth)) return kids;

    const uint64_t own = best(depth, x, y);
    if (!config_.rough_split) return std::min(own, kids);

    const bool split_side = parent_2nx2n || !explores(depth + 1);
    const uint64_t margin = 16 + uint64_t(config_.split_margin);
    tpz::Narrow& choice = narrow_[size_t(tpz::pu_index(depth, x, y))];
    if (parent_2nx2n && 16 * kids > margin * own) choice = tpz::kNarrowUnsplit;
    if (split_side && 16 * own > margin * kids) choice = tpz::kNarrowSplit;
    held_[size_t(tpz::pu_index(depth, x, y))] = !split_side && 16 * own > margin * kids;
    tie_[size_t(tpz::pu_index(depth, x, y))] =
        (parent_2nx2n && 16 * kids == margin * own) || (split_side && 16 * own == margin * kids);
    return std::min(own, kids);
  }

  const tpz::RoughCtu& rough_;
  const tpz::PicConfig& config_;
  int x0_, y0_;
  std::array<tpz::Narrow, 21> narrow_;
  std::array<bool, 21> tie_{};
  std::array<bool, 21> held_{};
};

// The model's choice must equal the one worked out here. The CUs of the coded tree, those that hold
// a CU record of their own size or smaller, are then counted by the side they kept. A CU narrowed
// to its unsplit side explores no split, and only a CU narrowed to its split takes its split
// alone. Every such CU in the coded tree takes it, so it never has a record of its own.
inline void count_rough_choice(SearchStats& stats, const SyntaxView& view,
                               const std::vector<tpz::CuPath>& paths,
                               const std::array<bool, 21>& split_alone, const tpz::RoughCtu& rough,
                               const tpz::PicConfig& config, int ctu_x, int ctu_y) {
  const RoughChoice choice(rough, config, ctu_x, ctu_y);
  const char* names[3] = {"both", "unsplit", "split"};
  for (int depth = 0; depth < 3; ++depth) {
    const int size = 64 >> depth;
    for (int z = 0; z < 1 << (2 * depth); ++z) {
      int x = 0, y = 0;
      for (int bit = 0; bit < depth; ++bit) {
        x |= ((z >> (2 * bit)) & 1) << bit;
        y |= ((z >> (2 * bit + 1)) & 1) << bit;
      }
      x *= size;
      y *= size;
      const int index = tpz::kPuIndexBase[depth] + z;
      const tpz::Narrow narrow = rough.narrow[size_t(index)];
      if (narrow > tpz::kNarrowSplit)
        throw std::logic_error("choice " + std::to_string(int(narrow)) + " of PU " +
                               std::to_string(index));
      if (narrow != choice.narrow(index))
        throw std::logic_error(std::string("CU at (") + std::to_string(x) + "," +
                               std::to_string(y) + ") size " + std::to_string(size) +
                               " narrowed to " + names[narrow] + ", expected " +
                               names[choice.narrow(index)]);
      if (split_alone[size_t(index)] && narrow != tpz::kNarrowSplit)
        throw std::logic_error(std::string("CU at (") + std::to_string(x) + "," +
                               std::to_string(y) + ") size " + std::to_string(size) +
                               " narrowed to " + names[narrow] + " takes its split alone");
      if (choice.outside(x, y)) continue;

      // In the coded tree when a record at or below its size lies in it, whole when one fills it
      bool in_tree = false;
      int whole = -1;
      for (size_t i = 0; i < view.cus.size(); ++i) {
        const CuRecord& cu = view.cus[i];
        if (cu.x < x || cu.x >= x + size || cu.y < y || cu.y >= y + size) continue;
        in_tree = in_tree || 6 - cu.log2_size >= depth;
        if (cu.x == x && cu.y == y && 6 - cu.log2_size == depth) whole = int(i);
      }
      if (!in_tree) continue;
      if (!choice.inside(depth, x, y)) {
        ++stats.edge_cus;
        continue;
      }
      if (!choice.has_2nx2n(depth) || !choice.explores(depth)) continue;

      std::string where = "CU at (" + std::to_string(x) + "," + std::to_string(y) + ") size " +
                          std::to_string(size) + " narrowed to the ";
      const bool fallback = whole >= 0 && !paths[size_t(whole)].full_search;
      if (narrow == tpz::kNarrowNone) {
        ++stats.narrow_both;
        stats.narrow_fallback += fallback;
        stats.margin_ties += choice.tie(index);
        stats.split_held += choice.held(index);
        continue;
      }
      ++stats.narrowed[depth];
      if (narrow == tpz::kNarrowUnsplit) {
        if (whole < 0 || paths[size_t(whole)].split_explored)
          throw std::logic_error(where + "unsplit CU explores its split");
        ++stats.narrow_unsplit;
        stats.narrow_fallback += fallback;
        continue;
      }

      if (!split_alone[size_t(index)] || whole >= 0)
        throw std::logic_error(where + "split codes an unsplit hypothesis");
      ++stats.narrow_split;
    }
  }
}

// One CTU of the model's syntax, its CU modes already rebuilt in CTU order, with the model's path
// record of every CU and the CUs that took their split alone
inline SearchStats search_stats(const SyntaxView& view,
                                const std::vector<std::array<int, 4>>& pu_modes,
                                const std::vector<tpz::CuPath>& paths,
                                const std::array<bool, 21>& split_alone,
                                const tpz::RoughCtu& rough, const tpz::PicConfig& config,
                                int ctu_x, int ctu_y) {
  const int width = int(config.width), height = int(config.height);
  SearchStats stats;
  stats.ctus = 1;
  stats.guarded_ctus = view.split_guard || view.fallback_guard;
  if (paths.size() != view.cus.size() || pu_modes.size() != view.cus.size())
    throw std::logic_error("path records and CU records differ in number");
  const bool any_fallback = std::any_of(paths.begin(), paths.end(),
                                        [](const tpz::CuPath& path) { return !path.full_search; });
  if (any_fallback && !view.fallback_guard)
    throw std::logic_error("a CU coded by its fallback without the fallback flag");

  bool has_nxn = false;
  bool has_large = false;
  for (size_t i = 0; i < view.cus.size(); ++i) {
    const CuRecord& cu = view.cus[i];
    const tpz::CuPath& path = paths[i];
    const int depth = 6 - cu.log2_size;
    const int size = 1 << cu.log2_size;
    const bool right = 64 * ctu_x + cu.x + size == width;
    const bool bottom = 64 * ctu_y + cu.y + size == height;
    const int luma = pu_modes[i][0];
    const int chroma = chroma_of(cu.chroma_index, luma);
    has_nxn = has_nxn || cu.nxn;
    has_large = has_large || cu.log2_size > 3;

    // Chroma candidate 0 to 3 equal to the luma mode, so coded as 34
    if (cu.chroma_index < 4 && chroma == 34) ++stats.chroma34;

    if (!cu.nxn) {
      const tpz::RoughPu& entry = rough.pus[size_t(tpz::pu_index(depth, cu.x, cu.y))];
      int rank = store_rank(entry, luma);
      if (rank < 0) throw std::logic_error("2Nx2N mode missing from its store entry");
      stats.other_rank[cu.log2_size - 3] += rank > 0;

      // A later candidate won with a chroma mode that no other candidate of the entry allows
      bool only_winner = rank > 0 && path.full_search;
      for (int other = 0; other < entry.count && only_winner; ++other)
        only_winner = other == rank || !chroma_legal(chroma, entry.modes[size_t(other)]);
      stats.later_chroma[cu.log2_size - 3] += only_winner;
      stats.later_chroma_right += only_winner && right;
      stats.later_chroma_bottom += only_winner && bottom;
      if (only_winner)
        stats.chroma_cases.push_back(case_line("later winner", cu, luma, rank, entry, chroma));

      // The split was explored beside this CU and lost
      stats.unsplit_won += path.split_explored;
    }

    // NxN CUs below a 16x16 CU inside the picture with a 2Nx2N hypothesis, where the 4x4 loop
    // hands over to the 16x16 decision
    if (cu.nxn && config.depth_min <= 2) {
      const int parent_x = 64 * ctu_x + (cu.x & ~15), parent_y = 64 * ctu_y + (cu.y & ~15);
      stats.nxn_under_parent += parent_x + 16 <= width && parent_y + 16 <= height;
    }
    if (cu.log2_size != 3) continue;

    // NxN PUs by rank in their store entries
    if (cu.nxn) {
      ++stats.nxn_cus;
      if (!path.full_search) continue;

      // PU 0's derived chroma mode, which no 2Nx2N candidate of the CU had as its luma mode
      if (path.has_2nx2n && cu.chroma_index == 4) {
        const tpz::RoughPu& entry = rough.pus[size_t(tpz::pu_index(3, cu.x, cu.y))];
        const bool off_list = store_rank(entry, luma) < 0;
        stats.nxn_chroma_dm += off_list;
        stats.nxn_chroma_dm_right += off_list && right;
        stats.nxn_chroma_dm_bottom += off_list && bottom;
        if (off_list)
          stats.chroma_cases.push_back(case_line("NxN PU 0", cu, luma, -1, entry, chroma));
      }

      int previous = -1;
      bool mixed = false;
      for (int pu = 0; pu < 4; ++pu) {
        const tpz::RoughPu& entry =
            rough.pus[size_t(tpz::pu_index(4, cu.x + 4 * (pu & 1), cu.y + 4 * (pu >> 1)))];
        int rank = store_rank(entry, pu_modes[i][size_t(pu)]);
        if (rank < 0) throw std::logic_error("NxN PU mode missing from its store entry");
        ++stats.nxn_pu_rank[rank];
        if (previous >= 0 && rank != previous) {
          ++stats.nxn_switches;
          mixed = true;
        }
        previous = rank;
      }
      stats.nxn_mixed_cus += mixed;
      continue;
    }

    // 2Nx2N at 8x8 after the NxN PUs ran, or with the transform split trial
    if (path.nxn_tried) {
      ++stats.nxn_lost;
    } else if (path.tu_split_tried) {
      ++stats.split8_trials;
      stats.split8_won += cu.root_split;
      const tpz::RoughPu& entry = rough.pus[size_t(tpz::pu_index(3, cu.x, cu.y))];
      stats.split8_other_rank += store_rank(entry, luma) > 0;
    }
  }
  stats.mixed_ctus += has_nxn && has_large;
  count_rough_choice(stats, view, paths, split_alone, rough, config, ctu_x, ctu_y);
  return stats;
}

}  // namespace tb
