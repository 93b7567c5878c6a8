// How often the model's decisions take the encoder's speculative paths
#pragma once

#include <array>
#include <cstdio>
#include <map>
#include <stdexcept>
#include <string>
#include <vector>

#include "syntax_view.h"
#include "tpz_model.h"
#include "units.h"

namespace tb {

// Counts over the CUs of every CTU that reached neither guard level, where the encoder ran every
// hypothesis the settings allow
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
            {"mixed_ctus", mixed_ctus}};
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
    for (int size = 0; size < 4; ++size) other_rank[size] += other.other_rank[size];
    chroma34 += other.chroma34;
    unsplit_won += other.unsplit_won;
    nxn_under_parent += other.nxn_under_parent;
    mixed_ctus += other.mixed_ctus;
  }

  std::string text() const {
    char line[640];
    std::snprintf(line, sizeof line,
                  "NxN CUs %d, PUs on the first candidate %d and the second %d, rank changes %d in "
                  "%d mixed CUs, 2Nx2N over NxN %d, 8x8 split trials %d won %d, other rank %d, "
                  "later candidates at 8x8 to 64x64 %d/%d/%d/%d, chroma 34 %d, unsplit over split "
                  "%d, NxN with 16x16 in range %d, CTUs of NxN and larger CUs %d",
                  nxn_cus, nxn_pu_rank[0], nxn_pu_rank[1], nxn_switches, nxn_mixed_cus, nxn_lost,
                  split8_trials, split8_won, split8_other_rank, other_rank[0], other_rank[1],
                  other_rank[2], other_rank[3], chroma34, unsplit_won, nxn_under_parent,
                  mixed_ctus);
    return line;
  }
};

inline int store_rank(const tpz::RoughPu& pu, int mode) {
  for (int rank = 0; rank < pu.count; ++rank)
    if (pu.modes[size_t(rank)] == mode) return rank;
  return -1;
}

// One CTU of the model's syntax, its CU modes already rebuilt in CTU order
inline SearchStats search_stats(const SyntaxView& view,
                                const std::vector<std::array<int, 4>>& pu_modes,
                                const tpz::RoughCtu& rough, const SearchSettings& search) {
  SearchStats stats;
  if (view.split_guard || view.fallback_guard) return stats;

  bool has_nxn = false;
  bool has_large = false;
  for (size_t i = 0; i < view.cus.size() && i < pu_modes.size(); ++i) {
    const CuRecord& cu = view.cus[i];
    const int depth = 6 - cu.log2_size;
    has_nxn = has_nxn || cu.nxn;
    has_large = has_large || cu.log2_size > 3;

    // Chroma candidate 0 to 3 equal to the luma mode, so coded as 34
    const int chroma_list[4] = {0, 26, 10, 1};
    if (cu.chroma_index < 4 && pu_modes[i][0] == chroma_list[cu.chroma_index]) ++stats.chroma34;

    if (!cu.nxn) {
      const tpz::RoughPu& entry = rough.pus[size_t(tpz::pu_index(depth, cu.x, cu.y))];
      int rank = store_rank(entry, pu_modes[i][0]);
      if (rank < 0) throw std::logic_error("2Nx2N mode missing from its store entry");
      stats.other_rank[cu.log2_size - 3] += rank > 0;

      // The split was explored beside this CU and lost
      stats.unsplit_won += depth >= search.depth_min && depth < search.depth_max && depth < 3;
    }

    // NxN CUs in a range with 16x16 CUs, where the loop hands over to the 16x16 decision
    if (cu.nxn && search.depth_min <= 2) ++stats.nxn_under_parent;
    if (cu.log2_size != 3) continue;

    // NxN PUs by rank in their store entries
    if (cu.nxn) {
      ++stats.nxn_cus;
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
    if (search.depth_max == 4) {
      ++stats.nxn_lost;
    } else if (search.tu_split) {
      ++stats.split8_trials;
      stats.split8_won += cu.root_split;
      const tpz::RoughPu& entry = rough.pus[size_t(tpz::pu_index(3, cu.x, cu.y))];
      stats.split8_other_rank += store_rank(entry, pu_modes[i][0]) > 0;
    }
  }
  stats.mixed_ctus += has_nxn && has_large;
  return stats;
}

}  // namespace tb
