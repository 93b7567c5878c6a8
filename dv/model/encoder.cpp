// Picture encoder: the full search on real reconstruction
#include <array>
#include <limits>
#include <stdexcept>
#include <utility>

#include "coding_state.h"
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

constexpr int kMaxTrafoDepthIntra = 4;

struct CodedBlock {
  int component = kLuma;
  int x = 0;
  int y = 0;
  int log2_size = 2;
  std::vector<int16_t> levels;
  bool cbf = false;
  uint64_t distortion = 0;
  uint32_t rate = 0;
};

// Positions are luma samples in the picture
struct TransformNode {
  int x = 0;
  int y = 0;
  int log2_size = 2;
  int depth = 0;
  bool split = false;
  std::vector<TransformNode> children;
  int luma_block = -1;
  std::array<int, 2> chroma_blocks = {-1, -1};
};

struct CodingUnit {
  int x = 0;
  int y = 0;
  int log2_size = 3;
  std::vector<bool> split_flags;
  bool part_nxn = false;
  std::array<int, 4> luma_modes = {kModeDc, kModeDc, kModeDc, kModeDc};
  std::array<LumaModeSyntax, 4> mode_syntax{};
  int chroma_index = 4;
  TransformNode tree;
  std::vector<CodedBlock> blocks;
  uint64_t distortion = 0;
  uint64_t rate = 0;
  CuPath path;
};

// Distortion and rate of one side of a decision
struct Cost {
  uint64_t distortion = 0;
  uint64_t rate = 0;

  Cost& operator+=(const Cost& other) {
    distortion += other.distortion;
    rate += other.rate;
    return *this;
  }
};

struct Outcome {
  Cost cost;
  std::vector<CodingUnit> cus;
};

void split_node(TransformNode& node) {
  node.split = true;
  node.children.clear();
  const int half = 1 << (node.log2_size - 1);
  for (int i = 0; i < 4; ++i) {
    TransformNode child;
    child.x = node.x + (i & 1) * half;
    child.y = node.y + (i >> 1) * half;
    child.log2_size = node.log2_size - 1;
    child.depth = node.depth + 1;
    node.children.push_back(child);
  }
}

bool split_transform_coded(const CodingUnit& cu, const TransformNode& node) {
  const int max_depth = kMaxTrafoDepthIntra + (cu.part_nxn ? 1 : 0);
  return node.log2_size <= kMaxLog2Tb && node.log2_size > 2 && node.depth < max_depth &&
         !(cu.part_nxn && node.depth == 0);
}

bool chroma_cbf(const CodingUnit& cu, const TransformNode& node, int chroma) {
  if (node.chroma_blocks[chroma] >= 0 && cu.blocks[node.chroma_blocks[chroma]].cbf) return true;
  for (const TransformNode& child : node.children) {
    if (chroma_cbf(cu, child, chroma)) return true;
  }
  return false;
}

// Chroma blocks of a transform tree in coding order, each with the node that carries it
void chroma_targets(TransformNode& node, std::vector<TransformNode*>& targets) {
  if (!node.split) {
    if (node.log2_size > 2) targets.push_back(&node);
    return;
  }

  // Four 4x4 luma blocks share one 4x4 chroma block, coded with the last of them
  if (node.log2_size == 3) {
    targets.push_back(&node.children.back());
    return;
  }
  for (TransformNode& child : node.children) chroma_targets(child, targets);
}

uint64_t cu_rate(const Tables& tables, const CodingUnit& cu) {
  uint64_t rate = 0;
  for (bool flag : cu.split_flags) rate += tables.cost[flag ? kSplitCu1 : kSplitCu0];
  if (cu.log2_size == 3) rate += tables.cost[cu.part_nxn ? kPartNxN : kPart2Nx2N];
  for (int pu = 0; pu < (cu.part_nxn ? 4 : 1); ++pu) {
    rate += luma_mode_cost(tables, cu.mode_syntax[pu].prev_flag, cu.mode_syntax[pu].value);
  }
  rate += chroma_mode_cost(tables, cu.chroma_index);

  std::vector<const TransformNode*> nodes{&cu.tree};
  while (!nodes.empty()) {
    const TransformNode* node = nodes.back();
    nodes.pop_back();
    if (split_transform_coded(cu, *node)) rate += tables.cost[node->split ? kSplitTu1 : kSplitTu0];
    for (const TransformNode& child : node->children) nodes.push_back(&child);
  }
  for (const CodedBlock& block : cu.blocks) rate += block.rate;
  return rate;
}

class PictureEncoder {
 public:
  PictureEncoder(const PicConfig& cfg, const Tables& tables, const SourcePicture& source, int tag)
      : cfg_(cfg),
        tables_(tables),
        source_(source),
        tag_(tag),
        bit_depth_(cfg.bd10 ? 10 : 8),
        lambda_(lambda_rdo(tables, cfg.qp, bit_depth_)),
        state_(int(cfg.width), int(cfg.height), bit_depth_) {}

  CtuPackets encode_ctu(int ctu_x, int ctu_y, bool last);

 private:
  uint64_t rd(const Cost& cost) const { return rd_cost(cost.distortion, cost.rate, lambda_); }
  const RoughPu& rough_pu(int depth, int x, int y) const;

  struct CuShape {
    bool coded = false;
    bool inside = false;
    bool has_2nx2n = false;
    bool has_nxn = false;
    bool explores_split = false;
  };
  CuShape shape(int x, int y, int depth) const;
  NominalCost reserve(int x, int y, int depth) const;
  bool admitted(const NominalCost& cost, const NominalCost& rest, uint32_t limit) const;

  Outcome decide_cu(int x, int y, int depth, const NominalCost& rest, bool beside_above);
  CodingUnit code_2nx2n(int x, int y, int log2_size, const RoughPu& pu, bool try_split, bool fallback);
  CodingUnit code_nxn(int x, int y, bool fallback);
  Cost code_luma_node(CodingUnit& cu, TransformNode& node, int mode, bool try_split);
  void code_chroma(CodingUnit& cu, bool fallback);
  CodedBlock code_block(int component, int x, int y, int log2_size, int mode);
  void emit_cu(const CodingUnit& cu, std::vector<uint64_t>& beats) const;
  void emit_transform_tree(const CodingUnit& cu, const TransformNode& node, bool parent_cb, bool parent_cr,
                           std::vector<uint64_t>& beats) const;

  const PicConfig& cfg_;
  const Tables& tables_;
  const SourcePicture& source_;
  int tag_;
  int bit_depth_;
  uint64_t lambda_;
  CodingState state_;
  RoughCtu rough_;
  RoughCtu left_rough_;
  NominalCost count_;
  bool guard_split_reached_ = false;
  bool guard_fallback_reached_ = false;
};

CtuPackets PictureEncoder::encode_ctu(int ctu_x, int ctu_y, bool last) {
  rough_ = rough_search_ctu(cfg_, tables_, source_.planes[kLuma], ctu_x, ctu_y, ctu_x > 0 ? &left_rough_ : nullptr);
  count_ = NominalCost{};
  guard_split_reached_ = false;
  guard_fallback_reached_ = false;
  const Outcome outcome = decide_cu(kCtuSize * ctu_x, kCtuSize * ctu_y, 0, NominalCost{}, false);
  const uint32_t nominal = std::max(count_.chain, (count_.beats + 1) / 2);

  HeaderRecord header;
  header.pic_id = cfg_.pic_id;
  header.ctu_x = ctu_x;
  header.ctu_y = ctu_y;
  header.qp = cfg_.qp;
  header.tag = tag_;
  header.first = ctu_x == 0 && ctu_y == 0;
  header.last = last;
  header.bd10 = cfg_.bd10;
  header.cb_qp_offset = cfg_.cb_qp_offset;
  header.cr_qp_offset = cfg_.cr_qp_offset;
  header.strong_smooth = cfg_.strong_smooth;
  const uint64_t header_beat = pack_header(header);

  CtuPackets packets;
  packets.cx = ctu_x;
  packets.cy = ctu_y;
  packets.distortion = 0;
  packets.nominal_count = nominal;
  packets.chain_count = count_.chain;
  packets.beat_count = count_.beats;
  packets.guard_split_reached = guard_split_reached_;
  packets.guard_fallback_reached = guard_fallback_reached_;
  uint64_t rate = 0;
  std::vector<uint64_t> beats{header_beat};
  for (const CodingUnit& cu : outcome.cus) {
    emit_cu(cu, beats);
    packets.paths.push_back(cu.path);
    packets.distortion += cu.distortion;
    rate += cu_rate(tables_, cu);
  }

  // The decisions keep their own sums, so a slip in either shows up here
  if (packets.distortion != outcome.cost.distortion || rate != outcome.cost.rate) {
    throw std::logic_error("CTU cost differs from the sum of its decisions");
  }
  packets.rate = uint32_t(rate);
  beats.push_back(pack_stats(nominal, guard_split_reached_, guard_fallback_reached_));
  beats.push_back(pack_trailer(packets.distortion, packets.rate));
  packets.syn = make_packet(beats, header.first);
  packets.rec = recon_packet(header_beat, state_, ctu_x, ctu_y);
  left_rough_ = std::move(rough_);
  return packets;
}

const RoughPu& PictureEncoder::rough_pu(int depth, int x, int y) const {
  const RoughPu& pu = rough_.pus[pu_index(depth, x % kCtuSize, y % kCtuSize)];
  if (!pu.searched || pu.count < 1) throw std::logic_error("encoder reached a PU the rough search skipped");
  return pu;
}

PictureEncoder::CuShape PictureEncoder::shape(int x, int y, int depth) const {
  CuShape cu;
  const int size = kCtuSize >> depth;
  cu.coded = x < state_.width() && y < state_.height();
  if (!cu.coded) return cu;
  cu.inside = x + size <= state_.width() && y + size <= state_.height();
  cu.has_2nx2n = cu.inside && depth >= cfg_.depth_min;
  cu.has_nxn = cu.inside && depth == 3 && cfg_.depth_max == 4;
  cu.explores_split = !cu.inside || (depth < 3 && depth < cfg_.depth_max);
  return cu;
}

// What the fallback walk charges for a CU
NominalCost PictureEncoder::reserve(int x, int y, int depth) const {
  const CuShape cu = shape(x, y, depth);
  if (!cu.coded) return {};
  if (cu.has_2nx2n) return fallback_cost(kCtuLog2 - depth);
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
  const bool has_unsplit = has_2nx2n || has_nxn;
  const bool flag_coded = shape_of_cu.inside && log2_size > 3;

  // Children's reserves
  std::array<NominalCost, 4> child_reserve{};
  NominalCost children;
  if (shape_of_cu.explores_split) {
    for (int k = 0; k < 4; ++k) {
      child_reserve[k] = reserve(x + half * (k & 1), y + half * (k >> 1), depth + 1);
      children += child_reserve[k];
    }
  }

  // Admission of the full search, then of the transform split
  const bool beside = has_unsplit && shape_of_cu.explores_split && !beside_above;
  auto unsplit_of = [&](bool split) { return has_nxn ? nxn_unsplit_cost(has_2nx2n) : unsplit_cost(log2_size, split); };
  auto full_search = [&](bool split) {
    const NominalCost unsplit = unsplit_of(split);
    if (!shape_of_cu.explores_split) return unsplit;
    const uint32_t chain = beside ? std::max(unsplit.chain, children.chain) + kDecisionCycles
                                  : unsplit.chain + children.chain + kDecisionCycles;
    return NominalCost{chain, unsplit.beats + children.beats};
  };
  bool fallback = false;
  bool try_split = false;
  if (has_unsplit) {
    fallback = !admitted(full_search(false), rest, cfg_.guard_fallback);
    const bool split_wanted = !fallback && cfg_.tu_split && has_2nx2n && !has_nxn;
    try_split = split_wanted && admitted(full_search(true), rest, cfg_.guard_split);
    guard_split_reached_ = guard_split_reached_ || (split_wanted && !try_split);
    guard_fallback_reached_ = guard_fallback_reached_ || fallback;
  }
  const bool explores_split = shape_of_cu.explores_split && !fallback;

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
  const RoughPu* pu = has_2nx2n ? &rough_pu(depth, x, y) : nullptr;

  // Unsplit
  CodingUnit unsplit;
  if (has_2nx2n) unsplit = code_2nx2n(x, y, log2_size, *pu, try_split, fallback);
  if (has_nxn && !(fallback && has_2nx2n)) {
    RegionCopy keep;
    if (has_2nx2n) keep = state_.save(x, y, log2_size);
    CodingUnit nxn = code_nxn(x, y, fallback);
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
  if (!explores_split) {
    outcome.cost = Cost{unsplit.distortion, unsplit.rate};
    outcome.cus.push_back(std::move(unsplit));
    return outcome;
  }

  // Split, each child carrying the reserves after it and this CU's open decision
  RegionCopy keep;
  if (has_unsplit) keep = state_.save(x, y, log2_size);
  for (int k = 0; k < 4; ++k) {
    NominalCost child_rest = rest;
    if (has_unsplit) child_rest.chain += kDecisionCycles;
    for (int later = k + 1; later < 4; ++later) child_rest += child_reserve[later];
    Outcome child = decide_cu(x + half * (k & 1), y + half * (k >> 1), depth + 1, child_rest, beside_above || beside);
    outcome.cost += child.cost;
    for (CodingUnit& cu : child.cus) outcome.cus.push_back(std::move(cu));
  }
  if (flag_coded) {
    CodingUnit& first = outcome.cus.front();
    first.split_flags.insert(first.split_flags.begin(), true);
    first.rate += tables_.cost[kSplitCu1];
    outcome.cost.rate += tables_.cost[kSplitCu1];
  }
  if (!has_unsplit) return outcome;

  count_.chain = std::max(count_.chain, beside_end) + kDecisionCycles;
  if (rd(outcome.cost) < rd(Cost{unsplit.distortion, unsplit.rate})) return outcome;
  state_.restore(keep);
  Outcome kept;
  kept.cost = Cost{unsplit.distortion, unsplit.rate};
  kept.cus.push_back(std::move(unsplit));
  return kept;
}

CodingUnit PictureEncoder::code_2nx2n(int x, int y, int log2_size, const RoughPu& pu, bool try_split, bool fallback) {
  const std::array<int, 3> mpm = state_.most_probable_modes(x, y);
  const int count = fallback ? 1 : pu.count;
  CodingUnit best;
  uint64_t best_cost = std::numeric_limits<uint64_t>::max();
  RegionCopy best_copy;
  bool last_is_best = false;

  // Luma candidates in rank order, the first also trying the transform split
  for (int rank = 0; rank < count; ++rank) {
    const int mode = pu.modes[rank];
    CodingUnit cu;
    cu.x = x;
    cu.y = y;
    cu.log2_size = log2_size;
    cu.luma_modes[0] = mode;
    cu.mode_syntax[0] = luma_mode_syntax(mode, mpm);
    cu.tree.x = x;
    cu.tree.y = y;
    cu.tree.log2_size = log2_size;
    state_.set_luma_mode(x, y, log2_size, mode);

    Cost luma;
    if (log2_size > kMaxLog2Tb) {
      split_node(cu.tree);
      for (TransformNode& child : cu.tree.children) luma += code_luma_node(cu, child, mode, rank == 0 && try_split);
    } else {
      luma += code_luma_node(cu, cu.tree, mode, rank == 0 && try_split);
    }
    luma.rate += luma_mode_cost(tables_, cu.mode_syntax[0].prev_flag, cu.mode_syntax[0].value);
    if (log2_size == 3) luma.rate += tables_.cost[kPart2Nx2N];

    const uint64_t cost = rd(luma);
    last_is_best = cost < best_cost;
    if (last_is_best) {
      best_cost = cost;
      cu.distortion = luma.distortion;
      cu.rate = luma.rate;
      best = std::move(cu);
      if (rank + 1 < count) best_copy = state_.save(x, y, log2_size);
    }
  }
  if (!last_is_best) state_.restore(best_copy);

  code_chroma(best, fallback);
  return best;
}

// One luma block of the 2Nx2N tree, and its split into four when asked
Cost PictureEncoder::code_luma_node(CodingUnit& cu, TransformNode& node, int mode, bool try_split) {
  CodedBlock whole = code_block(kLuma, node.x, node.y, node.log2_size, mode);
  Cost unsplit{whole.distortion, whole.rate};
  if (split_transform_coded(cu, node)) unsplit.rate += tables_.cost[kSplitTu0];

  if (try_split) {
    const RegionCopy keep = state_.save(node.x, node.y, node.log2_size);
    TransformNode trial = node;
    split_node(trial);
    std::array<CodedBlock, 4> parts;
    Cost split{0, tables_.cost[kSplitTu1]};
    for (int i = 0; i < 4; ++i) {
      const TransformNode& child = trial.children[i];
      parts[i] = code_block(kLuma, child.x, child.y, child.log2_size, mode);
      split += Cost{parts[i].distortion, parts[i].rate};
      if (split_transform_coded(cu, child)) split.rate += tables_.cost[kSplitTu0];
    }
    if (rd(split) < rd(unsplit)) {
      for (int i = 0; i < 4; ++i) {
        trial.children[i].luma_block = int(cu.blocks.size());
        cu.blocks.push_back(std::move(parts[i]));
      }
      node = std::move(trial);
      return split;
    }
    state_.restore(keep);
  }

  node.split = false;
  node.luma_block = int(cu.blocks.size());
  cu.blocks.push_back(std::move(whole));
  return unsplit;
}

CodingUnit PictureEncoder::code_nxn(int x, int y, bool fallback) {
  CodingUnit cu;
  cu.x = x;
  cu.y = y;
  cu.log2_size = 3;
  cu.part_nxn = true;
  cu.tree.x = x;
  cu.tree.y = y;
  cu.tree.log2_size = 3;
  split_node(cu.tree);
  Cost luma{0, tables_.cost[kPartNxN]};

  // PUs in z-scan order, each seeing the modes and reconstruction chosen before it
  for (int pu = 0; pu < 4; ++pu) {
    const int pu_x = x + 4 * (pu & 1);
    const int pu_y = y + 4 * (pu >> 1);
    const RoughPu& entry = rough_pu(4, pu_x, pu_y);
    const std::array<int, 3> mpm = state_.most_probable_modes(pu_x, pu_y);
    const int count = fallback ? 1 : entry.count;
    CodedBlock best;
    Cost best_cost;
    uint64_t best_rd = std::numeric_limits<uint64_t>::max();
    RegionCopy best_copy;
    bool last_is_best = false;
    for (int rank = 0; rank < count; ++rank) {
      const int mode = entry.modes[rank];
      CodedBlock block = code_block(kLuma, pu_x, pu_y, 2, mode);
      const LumaModeSyntax syntax = luma_mode_syntax(mode, mpm);
      const Cost cost{block.distortion, block.rate + luma_mode_cost(tables_, syntax.prev_flag, syntax.value)};
      last_is_best = rd(cost) < best_rd;
      if (last_is_best) {
        best_rd = rd(cost);
        best_cost = cost;
        best = std::move(block);
        cu.luma_modes[pu] = mode;
        cu.mode_syntax[pu] = syntax;
        if (rank + 1 < count) best_copy = state_.save(pu_x, pu_y, 2);
      }
    }
    if (!last_is_best) state_.restore(best_copy);
    state_.set_luma_mode(pu_x, pu_y, 2, cu.luma_modes[pu]);
    cu.tree.children[pu].luma_block = int(cu.blocks.size());
    cu.blocks.push_back(std::move(best));
    luma += best_cost;
  }

  cu.distortion = luma.distortion;
  cu.rate = luma.rate;
  code_chroma(cu, fallback);
  return cu;
}

// Five chroma candidates over the chosen luma tree; the fallback codes the derived mode alone
void PictureEncoder::code_chroma(CodingUnit& cu, bool fallback) {
  std::vector<TransformNode*> targets;
  chroma_targets(cu.tree, targets);
  std::vector<CodedBlock> best;
  Cost best_cost;
  uint64_t best_rd = std::numeric_limits<uint64_t>::max();
  RegionCopy best_copy;
  bool last_is_best = false;

  for (int index = fallback ? 4 : 0; index <= 4; ++index) {
    const int mode = chroma_mode(index, cu.luma_modes[0]);
    std::vector<CodedBlock> blocks;
    Cost cost{0, chroma_mode_cost(tables_, index)};
    for (const TransformNode* node : targets) {
      // A 4x4 leaf carries the chroma block of its 8x8 parent, whose corner is three blocks back
      const int luma_x = node->log2_size == 2 ? node->x - 4 : node->x;
      const int luma_y = node->log2_size == 2 ? node->y - 4 : node->y;
      const int log2_size = std::max(node->log2_size - 1, 2);
      for (int component : {kCb, kCr}) {
        blocks.push_back(code_block(component, luma_x / 2, luma_y / 2, log2_size, mode));
        cost += Cost{blocks.back().distortion, blocks.back().rate};
      }
    }
    last_is_best = rd(cost) < best_rd;
    if (last_is_best) {
      best_rd = rd(cost);
      best_cost = cost;
      best = std::move(blocks);
      cu.chroma_index = index;
      if (index < 4) best_copy = state_.save(cu.x, cu.y, cu.log2_size);
    }
  }
  if (!last_is_best) state_.restore(best_copy);

  for (size_t target = 0; target < targets.size(); ++target) {
    for (int chroma = 0; chroma < 2; ++chroma) {
      targets[target]->chroma_blocks[chroma] = int(cu.blocks.size());
      cu.blocks.push_back(std::move(best[2 * target + chroma]));
    }
  }
  cu.distortion += best_cost.distortion;
  cu.rate += best_cost.rate;
}

// Codes one transform block from the current reconstruction and commits its samples
CodedBlock PictureEncoder::code_block(int component, int x, int y, int log2_size, int mode) {
  const int size = 1 << log2_size;
  LaneJob job;
  job.component = component;
  job.log2_size = log2_size;
  job.mode = mode;
  job.refs = state_.references(component, x, y, log2_size);
  job.qp = cfg_.qp;
  job.bit_depth = bit_depth_;
  job.chroma_offset = component == kCr ? cfg_.cr_qp_offset : cfg_.cb_qp_offset;
  job.strong_smooth = cfg_.strong_smooth;
  job.original.resize(size_t(size) * size);
  for (int row = 0; row < size; ++row) {
    for (int column = 0; column < size; ++column) {
      job.original[row * size + column] = source_.sample(component, x + column, y + row);
    }
  }

  LaneResult result = code_lane_job(job, tables_);
  state_.write_block(component, x, y, log2_size, result.recon);
  CodedBlock block;
  block.component = component;
  block.x = x;
  block.y = y;
  block.log2_size = log2_size;
  block.levels = std::move(result.levels);
  block.cbf = result.cbf;
  block.distortion = result.sse;
  block.rate = result.rate;
  return block;
}

void PictureEncoder::emit_cu(const CodingUnit& cu, std::vector<uint64_t>& beats) const {
  CuRecord record;
  record.x8 = (cu.x % kCtuSize) / 8;
  record.y8 = (cu.y % kCtuSize) / 8;
  record.log2_size = cu.log2_size;
  record.split_flags = cu.split_flags;
  record.part_nxn = cu.part_nxn;
  record.chroma_index = cu.chroma_index;
  for (int pu = 0; pu < (cu.part_nxn ? 4 : 1); ++pu) {
    record.pu[pu].prev_flag = cu.mode_syntax[pu].prev_flag;
    record.pu[pu].value = cu.mode_syntax[pu].value;
  }
  beats.push_back(pack_cu(record));
  emit_transform_tree(cu, cu.tree, false, false, beats);
}

// Flags that are not coded are sent as 0
void PictureEncoder::emit_transform_tree(const CodingUnit& cu, const TransformNode& node, bool parent_cb,
                                         bool parent_cr, std::vector<uint64_t>& beats) const {
  TtRecord record;
  record.x4 = (node.x % kCtuSize) / 4;
  record.y4 = (node.y % kCtuSize) / 4;
  record.log2_size = node.log2_size;
  record.depth = node.depth;
  record.split_coded = split_transform_coded(cu, node);
  record.split = record.split_coded && node.split;
  record.cbf_cb_coded = node.log2_size > 2 && (node.depth == 0 || parent_cb);
  record.cbf_cb = record.cbf_cb_coded && chroma_cbf(cu, node, 0);
  record.cbf_cr_coded = node.log2_size > 2 && (node.depth == 0 || parent_cr);
  record.cbf_cr = record.cbf_cr_coded && chroma_cbf(cu, node, 1);
  record.cbf_luma_coded = !node.split;
  record.cbf_luma = !node.split && cu.blocks[node.luma_block].cbf;
  beats.push_back(pack_tt(record));

  for (const TransformNode& child : node.children) {
    emit_transform_tree(cu, child, record.cbf_cb, record.cbf_cr, beats);
  }
  if (node.split) return;

  // Residuals of the leaf, luma first
  std::vector<int> blocks{node.luma_block, node.chroma_blocks[0], node.chroma_blocks[1]};
  for (int index : blocks) {
    if (index < 0 || !cu.blocks[index].cbf) continue;
    const CodedBlock& block = cu.blocks[index];
    const int ctu_size = block.component == kLuma ? kCtuSize : kCtuSize / 2;
    ResidualRecord residual;
    residual.component = block.component;
    residual.log2_size = block.log2_size;
    residual.x4 = (block.x % ctu_size) / 4;
    residual.y4 = (block.y % ctu_size) / 4;
    beats.push_back(pack_residual(residual));
    append_levels(beats, block.levels);
  }
}

void check_config(const PicConfig& cfg, int tag) {
  if (cfg.width < 8 || cfg.height < 8 || cfg.width % 8 != 0 || cfg.height % 8 != 0 || cfg.width > 4096 ||
      cfg.height > 4096) {
    throw std::invalid_argument("picture size the model cannot code");
  }
  if (cfg.qp < 0 || cfg.qp > 51 || tag < 0 || tag > 15) throw std::invalid_argument("QP or tag out of range");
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
