// Picture encoder
#include <array>
#include <stdexcept>
#include <utility>

#include "coding_state.h"
#include "encoder.h"
#include "predict.h"
#include "quant.h"
#include "rate.h"
#include "source.h"
#include "syntax.h"
#include "tpz_model.h"
#include "transform.h"

namespace tpz {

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
  uint32_t rate = 0;
};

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

class PictureEncoder {
 public:
  PictureEncoder(const PicConfig& cfg, const Tables& tables, const SourcePicture& source, int tag,
                 SearchPolicy& search)
      : cfg_(cfg),
        tables_(tables),
        source_(source),
        search_(search),
        tag_(tag),
        bit_depth_(cfg.bd10 ? 10 : 8),
        state_(int(cfg.width), int(cfg.height), bit_depth_) {}

  CtuPackets encode_ctu(int ctu_x, int ctu_y, bool last);

 private:
  void coding_quadtree(int x, int y, int log2_size, std::vector<bool>& pending, std::vector<CodingUnit>& cus);
  CodingUnit code_cu(int x, int y, int log2_size, std::vector<bool> split_flags);
  void code_transform_tree(CodingUnit& cu, TransformNode& node);
  int code_block(CodingUnit& cu, int component, int x, int y, int log2_size, int mode);
  int qp_prime(int component) const;
  void emit_cu(const CodingUnit& cu, std::vector<uint64_t>& beats) const;
  void emit_transform_tree(const CodingUnit& cu, const TransformNode& node, bool parent_cb, bool parent_cr,
                           std::vector<uint64_t>& beats) const;

  const PicConfig& cfg_;
  const Tables& tables_;
  const SourcePicture& source_;
  SearchPolicy& search_;
  int tag_;
  int bit_depth_;
  CodingState state_;
};

CtuPackets PictureEncoder::encode_ctu(int ctu_x, int ctu_y, bool last) {
  std::vector<CodingUnit> cus;
  std::vector<bool> pending;
  coding_quadtree(kCtuSize * ctu_x, kCtuSize * ctu_y, kCtuLog2, pending, cus);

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
  const uint64_t header_beat = pack_header(header);

  CtuPackets packets;
  packets.cx = ctu_x;
  packets.cy = ctu_y;
  packets.distortion = 0;
  packets.rate = 0;
  std::vector<uint64_t> beats{header_beat};
  for (const CodingUnit& cu : cus) {
    emit_cu(cu, beats);
    packets.distortion += cu.distortion;
    packets.rate += cu.rate;
  }
  beats.push_back(pack_trailer(packets.distortion, packets.rate));
  packets.syn = make_packet(beats, header.first);
  packets.rec = recon_packet(header_beat, state_, ctu_x, ctu_y);
  return packets;
}

// Split flags collect in pending until the CU they precede
void PictureEncoder::coding_quadtree(int x, int y, int log2_size, std::vector<bool>& pending,
                                     std::vector<CodingUnit>& cus) {
  const int size = 1 << log2_size;
  if (x >= state_.width() || y >= state_.height()) return;
  const bool inside = x + size <= state_.width() && y + size <= state_.height();

  bool split = !inside;
  if (inside && log2_size > 3) {
    split = search_.split_cu(x, y, log2_size);
    pending.push_back(split);
  }

  if (!split) {
    cus.push_back(code_cu(x, y, log2_size, std::move(pending)));
    pending.clear();
    return;
  }
  const int half = size / 2;
  for (int i = 0; i < 4; ++i) coding_quadtree(x + (i & 1) * half, y + (i >> 1) * half, log2_size - 1, pending, cus);
}

CodingUnit PictureEncoder::code_cu(int x, int y, int log2_size, std::vector<bool> split_flags) {
  CodingUnit cu;
  cu.x = x;
  cu.y = y;
  cu.log2_size = log2_size;
  cu.split_flags = std::move(split_flags);
  const CuChoice choice = search_.choose_cu(x, y, log2_size);
  cu.part_nxn = choice.part_nxn;
  cu.chroma_index = choice.chroma_index;
  if ((cu.part_nxn && log2_size != 3) || cu.chroma_index < 0 || cu.chroma_index > 4) {
    throw std::logic_error("search chose an illegal CU");
  }

  // Luma modes, MPMs taken before the CU's own modes are stored
  const int pu_count = cu.part_nxn ? 4 : 1;
  const int pu_log2 = cu.part_nxn ? log2_size - 1 : log2_size;
  for (int pu = 0; pu < pu_count; ++pu) {
    const int pu_x = x + (pu & 1) * (1 << pu_log2);
    const int pu_y = y + (pu >> 1) * (1 << pu_log2);
    cu.luma_modes[pu] = choice.luma_modes[pu];
    if (cu.luma_modes[pu] < 0 || cu.luma_modes[pu] > kModeDiag) throw std::logic_error("search chose an illegal mode");
    cu.mode_syntax[pu] = luma_mode_syntax(cu.luma_modes[pu], state_.most_probable_modes(pu_x, pu_y));
    state_.set_luma_mode(pu_x, pu_y, pu_log2, cu.luma_modes[pu]);
  }

  cu.tree.x = x;
  cu.tree.y = y;
  cu.tree.log2_size = log2_size;
  cu.tree.depth = 0;
  code_transform_tree(cu, cu.tree);

  // Rate
  uint32_t rate = 0;
  for (bool flag : cu.split_flags) rate += tables_.cost[flag ? kSplitCu1 : kSplitCu0];
  if (log2_size == 3) rate += tables_.cost[cu.part_nxn ? kPartNxN : kPart2Nx2N];
  for (int pu = 0; pu < pu_count; ++pu) {
    rate += luma_mode_cost(tables_, cu.mode_syntax[pu].prev_flag, cu.mode_syntax[pu].value);
  }
  rate += chroma_mode_cost(tables_, cu.chroma_index);

  std::vector<const TransformNode*> nodes{&cu.tree};
  while (!nodes.empty()) {
    const TransformNode* node = nodes.back();
    nodes.pop_back();
    if (split_transform_coded(cu, *node)) rate += tables_.cost[node->split ? kSplitTu1 : kSplitTu0];
    for (const TransformNode& child : node->children) nodes.push_back(&child);
  }

  for (const CodedBlock& block : cu.blocks) {
    rate += block.rate;
    cu.distortion += block.distortion;
  }
  cu.rate = rate;
  return cu;
}

void PictureEncoder::code_transform_tree(CodingUnit& cu, TransformNode& node) {
  const int chroma_mode_cu = chroma_mode(cu.chroma_index, cu.luma_modes[0]);
  if (split_transform_coded(cu, node)) {
    node.split = search_.split_transform(node.x, node.y, node.log2_size, node.depth);
  } else {
    node.split = node.log2_size > kMaxLog2Tb || (cu.part_nxn && node.depth == 0);
  }

  if (node.split) {
    const int half = 1 << (node.log2_size - 1);
    for (int i = 0; i < 4; ++i) {
      TransformNode child;
      child.x = node.x + (i & 1) * half;
      child.y = node.y + (i >> 1) * half;
      child.log2_size = node.log2_size - 1;
      child.depth = node.depth + 1;
      node.children.push_back(child);
    }
    for (TransformNode& child : node.children) code_transform_tree(cu, child);

    // 4:2:0 chroma of four 4x4 luma blocks is one 4x4 block, coded with the last of them
    if (node.log2_size == 3) {
      TransformNode& last = node.children.back();
      for (int chroma = 0; chroma < 2; ++chroma) {
        last.chroma_blocks[chroma] = code_block(cu, kCb + chroma, node.x / 2, node.y / 2, 2, chroma_mode_cu);
      }
    }
    return;
  }

  // Leaf
  const int half_cu = 1 << (cu.log2_size - 1);
  const int pu = cu.part_nxn ? ((node.y - cu.y) >= half_cu ? 2 : 0) + ((node.x - cu.x) >= half_cu ? 1 : 0) : 0;
  node.luma_block = code_block(cu, kLuma, node.x, node.y, node.log2_size, cu.luma_modes[pu]);
  if (node.log2_size > 2) {
    for (int chroma = 0; chroma < 2; ++chroma) {
      node.chroma_blocks[chroma] =
          code_block(cu, kCb + chroma, node.x / 2, node.y / 2, node.log2_size - 1, chroma_mode_cu);
    }
  }
}

int PictureEncoder::qp_prime(int component) const {
  if (component == kLuma) return quant_qp(cfg_.qp, bit_depth_);
  const int offset = component == kCb ? cfg_.cb_qp_offset : cfg_.cr_qp_offset;
  return quant_qp(chroma_qp(cfg_.qp, offset, bit_depth_), bit_depth_);
}

// Codes one transform block and commits its reconstruction; returns its index in the CU
int PictureEncoder::code_block(CodingUnit& cu, int component, int x, int y, int log2_size, int mode) {
  const int size = 1 << log2_size;
  const bool luma = component == kLuma;
  const int max_value = (1 << bit_depth_) - 1;

  // Prediction. The picture configuration has no strong smoothing bit, so it is always off.
  const std::vector<int> refs = filter_references(state_.references(component, x, y, log2_size), log2_size, mode,
                                                  luma, false, bit_depth_);
  const std::vector<int> pred = predict_block(refs, log2_size, mode, luma, bit_depth_);

  // Forward path
  std::vector<int32_t> residual(size_t(size) * size);
  for (int row = 0; row < size; ++row) {
    for (int column = 0; column < size; ++column) {
      residual[row * size + column] = source_.sample(component, x + column, y + row) - pred[row * size + column];
    }
  }
  const bool dst = luma && log2_size == 2;
  CodedBlock block;
  block.component = component;
  block.x = x;
  block.y = y;
  block.log2_size = log2_size;
  block.levels = quantize_block(forward_transform(residual, log2_size, dst, bit_depth_), qp_prime(component),
                                log2_size, bit_depth_);
  for (int16_t level : block.levels) block.cbf = block.cbf || level != 0;

  // Reconstruction
  std::vector<int> recon(pred);
  if (block.cbf) {
    const std::vector<int32_t> decoded = inverse_transform(
        dequantize_block(block.levels, qp_prime(component), log2_size, bit_depth_), log2_size, dst, bit_depth_);
    for (size_t i = 0; i < recon.size(); ++i) recon[i] = clip3(0, max_value, pred[i] + decoded[i]);
  }
  for (int row = 0; row < size; ++row) {
    for (int column = 0; column < size; ++column) {
      const int64_t error = source_.sample(component, x + column, y + row) - recon[row * size + column];
      block.distortion += uint64_t(error * error);
    }
  }
  block.rate = block_cost(tables_, luma, block.levels);
  state_.write_block(component, x, y, log2_size, recon);

  cu.blocks.push_back(std::move(block));
  return int(cu.blocks.size()) - 1;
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
}

}  // namespace

std::vector<CtuPackets> encode_picture(const PicConfig& cfg, const Tables& tables, const MemRead& mem, int tag,
                                       SearchPolicy& search) {
  check_config(cfg, tag);
  const SourcePicture source = load_source(cfg, mem);
  PictureEncoder encoder(cfg, tables, source, tag, search);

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

std::vector<CtuPackets> encode_picture(const PicConfig& cfg, const Tables& tables, const MemRead& mem, int tag) {
  CurrentSearch search;
  return encode_picture(cfg, tables, mem, tag, search);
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
