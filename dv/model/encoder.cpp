// Picture encoder: the full search on real reconstruction
#include <array>
#include <limits>
#include <stdexcept>
#include <utility>

#include "coding_state.h"
#include "cu_coder.h"
#include "encoder.h"
#include "predict.h"
#include "rate.h"
#include "source.h"
#include "syntax.h"
#include "tpz_model.h"
#include "units.h"

namespace tpz {

uint32_t chain_cycles(int log2_size) {
  constexpr uint32_t kChain[4] = {10, 30, 66, 212};
  if (log2_size < 2 || log2_size > kMaxLog2Tb) throw std::logic_error("no chain cost for this size");
  return kChain[log2_size - 2];
}

// Cost tables of 8x8 to 64x64 CUs
NominalCost unsplit_cost(int log2_size, bool transform_split) {
  constexpr uint32_t kChain[2][4] = {{34, 70, 282, 1064}, {48, 128, 338, 1288}};
  constexpr uint32_t kBeats[2][4] = {{28, 112, 416, 1408}, {32, 192, 640, 2304}};
  if (log2_size < 3 || log2_size > kCtuLog2) throw std::logic_error("no CU of this size");
  return {kChain[transform_split][log2_size - 3], kBeats[transform_split][log2_size - 3]};
}

NominalCost fallback_cost(int log2_size) {
  constexpr uint32_t kChain[4] = {34, 70, 216, 852};
  constexpr uint32_t kBeats[4] = {6, 24, 96, 384};
  if (log2_size < 3 || log2_size > kCtuLog2) throw std::logic_error("no CU of this size");
  return {kChain[log2_size - 3], kBeats[log2_size - 3]};
}

NominalCost nxn_unsplit_cost(bool has_2nx2n) { return has_2nx2n ? NominalCost{48, 54} : NominalCost{48, 26}; }

NominalCost nxn_fallback_cost() { return {48, 6}; }

uint32_t guard_fallback_floor(int depth_min) {
  const uint32_t eight = depth_min == 4 ? nxn_fallback_cost().chain : fallback_cost(3).chain;
  return 64 * eight + kLoopExitCycles;
}

namespace {

class PictureEncoder : public CuCoder {
 public:
  PictureEncoder(const PicConfig& cfg, const Tables& tables, const SourcePicture& source, int tag)
      : CuCoder(cfg, tables, source), tag_(tag) {}

  CtuPackets encode_ctu(int ctu_x, int ctu_y, bool last);

 private:
  const RoughPu& rough_pu(int depth, int x, int y) const;

  CuShape shape(int x, int y, int depth) const { return cu_shape(cfg_, x, y, depth); }
  Narrow narrow(int x, int y, int depth) const {
    return depth < 3 ? rough_.narrow[pu_index(depth, x % kCtuSize, y % kCtuSize)] : kNarrowNone;
  }
  NominalCost reserve(int x, int y, int depth) const;
  bool admitted(const NominalCost& cost, const NominalCost& rest, uint32_t limit) const;

  Outcome decide_cu(int x, int y, int depth, const NominalCost& rest, bool beside_above);

  int tag_;
  RoughCtu rough_;
  RoughCtu left_rough_;
  NominalCost count_;
  std::array<bool, kPuIndexBase[3]> split_alone_{};
  bool guard_split_reached_ = false;
  bool guard_fallback_reached_ = false;
};

CtuPackets PictureEncoder::encode_ctu(int ctu_x, int ctu_y, bool last) {
  rough_ = rough_search_ctu(cfg_, tables_, source_.planes[kLuma], ctu_x, ctu_y, ctu_x > 0 ? &left_rough_ : nullptr);
  count_ = NominalCost{};
  split_alone_.fill(false);
  guard_split_reached_ = false;
  guard_fallback_reached_ = false;
  const Outcome outcome = decide_cu(kCtuSize * ctu_x, kCtuSize * ctu_y, 0, NominalCost{}, false);
  const uint32_t nominal = std::max(count_.chain, (count_.beats + 1) / 2);

  CtuPackets packets = pack_ctu(ctu_x, ctu_y, last, tag_, outcome, nominal, guard_split_reached_,
                                 guard_fallback_reached_);
  packets.chain_count = count_.chain;
  packets.beat_count = count_.beats;
  packets.split_alone = split_alone_;
  left_rough_ = std::move(rough_);
  return packets;
}

const RoughPu& PictureEncoder::rough_pu(int depth, int x, int y) const {
  const RoughPu& pu = rough_.pus[pu_index(depth, x % kCtuSize, y % kCtuSize)];
  if (!pu.searched || pu.count < 1) throw std::logic_error("encoder reached a PU the rough search skipped");
  return pu;
}

// What the fallback walk charges for a CU
NominalCost PictureEncoder::reserve(int x, int y, int depth) const {
  const CuShape cu = shape(x, y, depth);
  if (!cu.coded) return {};
  if (cu.has_2nx2n && narrow(x, y, depth) != kNarrowSplit) return fallback_cost(kCtuLog2 - depth);
  if (cu.has_nxn) return nxn_fallback_cost();
  NominalCost sum;
  const int half = (kCtuSize >> depth) / 2;
  for (int k = 0; k < 4; ++k) sum += reserve(x + half * (k & 1), y + half * (k >> 1), depth + 1);
  return sum;
}

bool PictureEncoder::admitted(const NominalCost& cost, const NominalCost& rest, uint32_t limit) const {
  const uint64_t chain = uint64_t(count_.chain) + cost.chain + rest.chain;
  const uint64_t beats = uint64_t(count_.beats) + cost.beats + rest.beats;
  return chain <= limit && (beats + 1) / 2 <= limit;
}

Outcome PictureEncoder::decide_cu(int x, int y, int depth, const NominalCost& rest, bool beside_above) {
  Outcome outcome;
  const CuShape shape_of_cu = shape(x, y, depth);
  if (!shape_of_cu.coded) return outcome;
  const int log2_size = kCtuLog2 - depth;
  const int size = 1 << log2_size;
  const int half = size / 2;
  const bool has_2nx2n = shape_of_cu.has_2nx2n;
  const bool has_nxn = shape_of_cu.has_nxn;
  const bool has_hypothesis = has_2nx2n || has_nxn;
  const bool flag_coded = shape_of_cu.inside && log2_size > 3;

  // Rough split choice
  const Narrow choice = narrow(x, y, depth);
  const bool may_split = shape_of_cu.explores_split && choice != kNarrowUnsplit;

  // Children's reserves
  std::array<NominalCost, 4> child_reserve{};
  NominalCost children;
  if (may_split) {
    for (int k = 0; k < 4; ++k) {
      child_reserve[k] = reserve(x + half * (k & 1), y + half * (k >> 1), depth + 1);
      children += child_reserve[k];
    }
  }

  // Admission of the full search, then of the transform split
  bool beside = has_hypothesis && may_split && !beside_above;
  auto unsplit_of = [&](bool split) { return has_nxn ? nxn_unsplit_cost(has_2nx2n) : unsplit_cost(log2_size, split); };
  auto full_search = [&](bool split) {
    const NominalCost unsplit = unsplit_of(split);
    if (!may_split) return unsplit;
    const uint32_t chain = beside ? std::max(unsplit.chain, children.chain) + kDecisionCycles
                                  : unsplit.chain + children.chain + kDecisionCycles;
    return NominalCost{chain, unsplit.beats + children.beats};
  };
  // A CU narrowed to its split needs no admission for its children, whose reserves are its own
  const bool split_alone = choice == kNarrowSplit && has_hypothesis && may_split;
  bool fallback = false;
  bool try_split = false;
  if (has_hypothesis && !split_alone) {
    fallback = !admitted(full_search(false), rest, cfg_.guard_fallback);
    guard_fallback_reached_ = guard_fallback_reached_ || fallback;
    const bool split_wanted = !fallback && cfg_.tu_split && has_2nx2n && !has_nxn;
    try_split = split_wanted && admitted(full_search(true), rest, cfg_.guard_split);
    guard_split_reached_ = guard_split_reached_ || (split_wanted && !try_split);
  }
  if (split_alone) {
    beside = false;
    split_alone_[size_t(pu_index(depth, x % kCtuSize, y % kCtuSize))] = true;
  }
  const bool explores_split = may_split && !fallback;
  const bool has_unsplit = has_hypothesis && (fallback || !split_alone);

  // Counting on entry; a CU beside its children adds its chain after them
  uint32_t beside_end = 0;
  if (fallback) {
    count_ += has_2nx2n ? fallback_cost(log2_size) : nxn_fallback_cost();
  } else if (has_unsplit) {
    const NominalCost unsplit = unsplit_of(try_split);
    count_.beats += unsplit.beats;
    if (beside) {
      beside_end = count_.chain + unsplit.chain;
    } else {
      count_.chain += unsplit.chain;
    }
  }

  // Unsplit
  CodingUnit unsplit;
  if (has_unsplit && has_2nx2n) {
    const RoughPu& pu = rough_pu(depth, x, y);
    const std::vector<int> modes(pu.modes.begin(), pu.modes.begin() + (fallback ? 1 : pu.count));
    unsplit = code_2nx2n(x, y, log2_size, modes, try_split ? 1 : 0, 0, fallback);
  }
  if (has_nxn && !(fallback && has_2nx2n)) {
    RegionCopy keep;
    if (has_2nx2n) keep = state_.save(x, y, log2_size);
    std::array<std::vector<int>, 4> modes;
    for (int k = 0; k < 4; ++k) {
      const RoughPu& entry = rough_pu(4, x + 4 * (k & 1), y + 4 * (k >> 1));
      modes[k].assign(entry.modes.begin(), entry.modes.begin() + (fallback ? 1 : entry.count));
    }
    CodingUnit nxn = code_nxn(x, y, modes, fallback);
    if (!has_2nx2n || rd(Cost{nxn.distortion, nxn.rate}) < rd(Cost{unsplit.distortion, unsplit.rate})) {
      unsplit = std::move(nxn);
    } else {
      state_.restore(keep);
    }
  }
  unsplit.path.full_search = has_unsplit && !fallback;
  unsplit.path.split_explored = explores_split;
  unsplit.path.tu_split_tried = try_split;
  unsplit.path.nxn_tried = has_nxn && !(fallback && has_2nx2n);
  unsplit.path.has_2nx2n = has_2nx2n;
  if (has_unsplit && flag_coded) {
    unsplit.split_flags.push_back(false);
    unsplit.rate += tables_.cost[kSplitCu0];
  }
  if (!explores_split) return single(std::move(unsplit));

  // Split, each child carrying the reserves after it and this CU's open decision
  RegionCopy keep;
  if (has_unsplit) keep = state_.save(x, y, log2_size);
  for (int k = 0; k < 4; ++k) {
    NominalCost child_rest = rest;
    if (has_unsplit) child_rest.chain += kDecisionCycles;
    for (int later = k + 1; later < 4; ++later) child_rest += child_reserve[later];
    Outcome child = decide_cu(x + half * (k & 1), y + half * (k >> 1), depth + 1, child_rest, beside_above || beside);
    append(outcome, std::move(child));
  }
  if (flag_coded) charge_split_flag(outcome);
  if (!has_unsplit) return outcome;

  count_.chain = std::max(count_.chain, beside_end) + kDecisionCycles;
  return choose(std::move(outcome), std::move(unsplit), keep);
}

void check_config(const PicConfig& cfg, int tag) {
  check_picture(cfg);
  if (tag < 0 || tag > 15) throw std::invalid_argument("tag out of range");
  if (cfg.depth_min < 0 || cfg.depth_min > cfg.depth_max || cfg.depth_max > 4) {
    throw std::invalid_argument("depth range out of order");
  }
  for (int depth = 0; depth < kNumPuDepths; ++depth) {
    const int most = depth == 0 || depth == 4 ? 2 : 3;
    if (cfg.rmd_cap[depth] < 1 || cfg.rmd_cap[depth] > 10 || cfg.rdo_count[depth] < 1 || cfg.rdo_count[depth] > most) {
      throw std::invalid_argument("list length out of range");
    }
  }
  if (cfg.guard_split > cfg.guard_fallback || cfg.guard_fallback < guard_fallback_floor(cfg.depth_min) ||
      cfg.guard_fallback > 65535) {
    throw std::invalid_argument("guard limits that PUSH refuses");
  }
  if (cfg.split_margin < 0 || cfg.split_margin > 15) throw std::invalid_argument("split margin out of range");
}

}  // namespace

std::vector<CtuPackets> encode_picture(const PicConfig& cfg, const Tables& tables, const MemRead& mem, int tag) {
  check_config(cfg, tag);
  const SourcePicture source = load_source(cfg, mem);
  PictureEncoder encoder(cfg, tables, source, tag);

  const int ctus_wide = int(cfg.width + kCtuSize - 1) / kCtuSize;
  const int ctus_high = int(cfg.height + kCtuSize - 1) / kCtuSize;
  std::vector<CtuPackets> ctus;
  for (int ctu_y = 0; ctu_y < ctus_high; ++ctu_y) {
    for (int ctu_x = 0; ctu_x < ctus_wide; ++ctu_x) {
      const bool last = ctu_x == ctus_wide - 1 && ctu_y == ctus_high - 1;
      ctus.push_back(encoder.encode_ctu(ctu_x, ctu_y, last));
    }
  }
  return ctus;
}

uint64_t picture_cost(const std::vector<CtuPackets>& ctus, const PicConfig& cfg, const Tables& tables) {
  const int bit_depth = cfg.bd10 ? 10 : 8;
  uint64_t total = 0;
  for (const CtuPackets& ctu : ctus) {
    const int qp = ctu.syn.empty() ? cfg.qp : unpack_header(ctu.syn.front().data).qp;
    total += rd_cost(ctu.distortion, ctu.rate, lambda_rdo(tables, qp, bit_depth));
  }
  return total;
}

}  // namespace tpz
