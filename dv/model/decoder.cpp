// Decode path from the syntax stream alone
#include <array>
#include <deque>
#include <memory>
#include <stdexcept>
#include <string>

#include "coding_state.h"
#include "predict.h"
#include "quant.h"
#include "syntax.h"
#include "tpz_model.h"
#include "transform.h"

namespace tpz {

namespace {

constexpr int kMaxTrafoDepthIntra = 4;

class PacketReader {
 public:
  PacketReader(const std::vector<Beat>& packet, int ctu_index) : packet_(packet), ctu_index_(ctu_index) {}

  uint64_t next() {
    if (position_ >= packet_.size()) fail("packet ends early");
    return packet_[position_++].data;
  }

  uint64_t next_record(int type) {
    const uint64_t data = next();
    if (record_type(data) != type) {
      fail("expected record type " + std::to_string(type) + ", found " + std::to_string(record_type(data)));
    }
    return data;
  }

  std::vector<int16_t> levels(int log2_size) {
    const size_t count = size_t(1) << (2 * log2_size - 2);
    if (position_ + count > packet_.size()) fail("level beats missing");
    std::vector<uint64_t> beats;
    for (size_t i = 0; i < count; ++i) beats.push_back(packet_[position_++].data);
    return unpack_levels(beats.data(), count);
  }

  int peek_type() {
    if (position_ >= packet_.size()) fail("packet ends early");
    return record_type(packet_[position_].data);
  }

  bool at_end() const { return position_ == packet_.size(); }

  [[noreturn]] void fail(const std::string& reason) const {
    throw std::runtime_error("syntax packet " + std::to_string(ctu_index_) + ", beat " + std::to_string(position_) +
                             ": " + reason);
  }

 private:
  const std::vector<Beat>& packet_;
  int ctu_index_;
  size_t position_ = 0;
};

class PictureDecoder {
 public:
  PictureDecoder(int width, int height) : width_(width), height_(height) {}

  std::vector<Beat> decode_ctu(const std::vector<Beat>& packet, int ctu_index);

 private:
  struct CuContext {
    int x = 0;
    int y = 0;
    int log2_size = 3;
    bool part_nxn = false;
    std::array<int, 4> luma_modes{};
    int chroma_mode = kModeDc;
  };

  void coding_quadtree(PacketReader& reader, int x, int y, int log2_size);
  void coding_unit(PacketReader& reader, int x, int y, int log2_size);
  void transform_tree(PacketReader& reader, const CuContext& cu, int x, int y, int log2_size, int depth,
                      int block_index, bool parent_cb, bool parent_cr, int base_x, int base_y);
  void decode_block(PacketReader& reader, int component, int x, int y, int log2_size, int mode, bool cbf);
  int qp_prime(int component) const;

  int width_;
  int height_;
  std::unique_ptr<CodingState> state_;
  HeaderRecord header_;
  std::deque<bool> flags_;
  bool have_cu_record_ = false;
  CuRecord cu_record_;
};

std::vector<Beat> PictureDecoder::decode_ctu(const std::vector<Beat>& packet, int ctu_index) {
  PacketReader reader(packet, ctu_index);
  const uint64_t header_beat = reader.next_record(kRecordHeader);
  header_ = unpack_header(header_beat);
  const int bit_depth = header_.bd10 ? 10 : 8;
  if (!state_ || state_->bit_depth() != bit_depth) {
    if (state_) reader.fail("bit depth changes within the picture");
    state_ = std::make_unique<CodingState>(width_, height_, bit_depth);
  }
  if (header_.qp > 51) reader.fail("QP above 51");
  if (kCtuSize * header_.ctu_x >= width_ || kCtuSize * header_.ctu_y >= height_) reader.fail("CTU outside the picture");

  flags_.clear();
  have_cu_record_ = false;
  coding_quadtree(reader, kCtuSize * header_.ctu_x, kCtuSize * header_.ctu_y, kCtuLog2);
  if (have_cu_record_ || !flags_.empty()) reader.fail("CU record left over");

  if (reader.peek_type() == kRecordStats) reader.next();
  reader.next_record(kRecordTrailer);
  if (!reader.at_end() || !packet.back().last) reader.fail("trailer is not the last beat");
  return recon_packet(header_beat, *state_, header_.ctu_x, header_.ctu_y);
}

void PictureDecoder::coding_quadtree(PacketReader& reader, int x, int y, int log2_size) {
  const int size = 1 << log2_size;
  if (x >= width_ || y >= height_) return;
  const bool inside = x + size <= width_ && y + size <= height_;

  // A CU record carries the split flags coded before its CU, so it is read at the first flag it holds
  bool split = !inside;
  if (inside && log2_size > 3) {
    if (!have_cu_record_) {
      cu_record_ = unpack_cu(reader.next_record(kRecordCu));
      if (cu_record_.split_flags.size() > 4) reader.fail("more than four split flags");
      flags_.assign(cu_record_.split_flags.begin(), cu_record_.split_flags.end());
      have_cu_record_ = true;
    }
    if (flags_.empty()) reader.fail("CU record has too few split flags");
    split = flags_.front();
    flags_.pop_front();
  } else if (!inside && log2_size == 3) {
    reader.fail("8x8 CU crosses the picture edge");
  }

  if (!split) {
    coding_unit(reader, x, y, log2_size);
    return;
  }
  const int half = size / 2;
  for (int i = 0; i < 4; ++i) coding_quadtree(reader, x + (i & 1) * half, y + (i >> 1) * half, log2_size - 1);
}

void PictureDecoder::coding_unit(PacketReader& reader, int x, int y, int log2_size) {
  if (!have_cu_record_) {
    cu_record_ = unpack_cu(reader.next_record(kRecordCu));
    flags_.assign(cu_record_.split_flags.begin(), cu_record_.split_flags.end());
  }
  have_cu_record_ = false;
  if (!flags_.empty()) reader.fail("CU record has too many split flags");
  if (cu_record_.x8 != (x % kCtuSize) / 8 || cu_record_.y8 != (y % kCtuSize) / 8 || cu_record_.log2_size != log2_size) {
    reader.fail("CU record position or size differs from the quadtree");
  }
  if (cu_record_.part_nxn && log2_size != 3) reader.fail("NxN partition above 8x8");

  CuContext cu;
  cu.x = x;
  cu.y = y;
  cu.log2_size = log2_size;
  cu.part_nxn = cu_record_.part_nxn;

  // Luma modes in PU order, each MPM list seeing the PUs before it
  const int pu_count = cu.part_nxn ? 4 : 1;
  const int pu_log2 = cu.part_nxn ? log2_size - 1 : log2_size;
  for (int pu = 0; pu < pu_count; ++pu) {
    const int pu_x = x + (pu & 1) * (1 << pu_log2);
    const int pu_y = y + (pu >> 1) * (1 << pu_log2);
    const LumaModeSyntax syntax{cu_record_.pu[pu].prev_flag, cu_record_.pu[pu].value};
    try {
      cu.luma_modes[pu] = luma_mode_from_syntax(syntax, state_->most_probable_modes(pu_x, pu_y));
    } catch (const std::runtime_error& error) {
      reader.fail(error.what());
    }
    state_->set_luma_mode(pu_x, pu_y, pu_log2, cu.luma_modes[pu]);
  }
  try {
    cu.chroma_mode = chroma_mode(cu_record_.chroma_index, cu.luma_modes[0]);
  } catch (const std::runtime_error& error) {
    reader.fail(error.what());
  }

  transform_tree(reader, cu, x, y, log2_size, 0, 0, false, false, x, y);
}

void PictureDecoder::transform_tree(PacketReader& reader, const CuContext& cu, int x, int y, int log2_size,
                                    int depth, int block_index, bool parent_cb, bool parent_cr, int base_x,
                                    int base_y) {
  const TtRecord record = unpack_tt(reader.next_record(kRecordTt));
  if (record.x4 != (x % kCtuSize) / 4 || record.y4 != (y % kCtuSize) / 4 || record.log2_size != log2_size ||
      record.depth != depth) {
    reader.fail("transform node position, size or depth differs from the tree");
  }

  // Which flags are coded follows from the walk; values of flags that are not coded are ignored
  const int max_depth = kMaxTrafoDepthIntra + (cu.part_nxn ? 1 : 0);
  const bool split_coded =
      log2_size <= kMaxLog2Tb && log2_size > 2 && depth < max_depth && !(cu.part_nxn && depth == 0);
  const bool cb_coded = log2_size > 2 && (depth == 0 || parent_cb);
  const bool cr_coded = log2_size > 2 && (depth == 0 || parent_cr);
  if (record.split_coded != split_coded || record.cbf_cb_coded != cb_coded || record.cbf_cr_coded != cr_coded) {
    reader.fail("transform node codes the wrong flags");
  }
  const bool split = split_coded ? record.split : (log2_size > kMaxLog2Tb || (cu.part_nxn && depth == 0));
  // A 4x4 node takes the chroma flags of its parent
  const bool cbf_cb = cb_coded ? record.cbf_cb : (log2_size == 2 && parent_cb);
  const bool cbf_cr = cr_coded ? record.cbf_cr : (log2_size == 2 && parent_cr);
  if (record.cbf_luma_coded == split) reader.fail("cbf_luma coded on an inner node or missing on a leaf");

  if (split) {
    if (log2_size == 2) reader.fail("4x4 transform node split");
    const int half = 1 << (log2_size - 1);
    for (int i = 0; i < 4; ++i) {
      transform_tree(reader, cu, x + (i & 1) * half, y + (i >> 1) * half, log2_size - 1, depth + 1, i, cbf_cb, cbf_cr,
                     x, y);
    }
    return;
  }

  // Leaf blocks, luma first
  const int half_cu = 1 << (cu.log2_size - 1);
  const int pu = cu.part_nxn ? ((y - cu.y) >= half_cu ? 2 : 0) + ((x - cu.x) >= half_cu ? 1 : 0) : 0;
  decode_block(reader, kLuma, x, y, log2_size, cu.luma_modes[pu], record.cbf_luma);
  if (log2_size > 2) {
    decode_block(reader, kCb, x / 2, y / 2, log2_size - 1, cu.chroma_mode, cbf_cb);
    decode_block(reader, kCr, x / 2, y / 2, log2_size - 1, cu.chroma_mode, cbf_cr);
  } else if (block_index == 3) {
    decode_block(reader, kCb, base_x / 2, base_y / 2, 2, cu.chroma_mode, cbf_cb);
    decode_block(reader, kCr, base_x / 2, base_y / 2, 2, cu.chroma_mode, cbf_cr);
  }
}

int PictureDecoder::qp_prime(int component) const {
  const int bit_depth = state_->bit_depth();
  if (component == kLuma) return quant_qp(header_.qp, bit_depth);
  return quant_qp(chroma_qp(header_.qp, component == 1 ? header_.cb_qp_offset : header_.cr_qp_offset, bit_depth), bit_depth);
}

void PictureDecoder::decode_block(PacketReader& reader, int component, int x, int y, int log2_size, int mode,
                                  bool cbf) {
  const int bit_depth = state_->bit_depth();
  const bool luma = component == kLuma;

  const std::vector<int> refs = filter_references(state_->references(component, x, y, log2_size), log2_size, mode,
                                                  luma, header_.strong_smooth, bit_depth);
  std::vector<int> samples = predict_block(refs, log2_size, mode, luma, bit_depth);

  if (cbf) {
    const ResidualRecord record = unpack_residual(reader.next_record(kRecordResidual));
    const int ctu_size = luma ? kCtuSize : kCtuSize / 2;
    if (record.component != component || record.log2_size != log2_size || record.x4 != (x % ctu_size) / 4 ||
        record.y4 != (y % ctu_size) / 4) {
      reader.fail("residual record does not match its block");
    }
    const std::vector<int16_t> levels = reader.levels(log2_size);
    const bool dst = luma && log2_size == 2;
    const std::vector<int32_t> residual = inverse_transform(
        dequantize_block(levels, qp_prime(component), log2_size, bit_depth), log2_size, dst, bit_depth);
    const int max_value = (1 << bit_depth) - 1;
    for (size_t i = 0; i < samples.size(); ++i) samples[i] = clip3(0, max_value, samples[i] + residual[i]);
  }
  state_->write_block(component, x, y, log2_size, samples);
}

}  // namespace

std::vector<std::vector<Beat>> decode_picture(uint32_t width, uint32_t height,
                                              const std::vector<std::vector<Beat>>& syn_packets) {
  if (width < 8 || height < 8 || width % 8 != 0 || height % 8 != 0 || width > 4096 || height > 4096) {
    throw std::invalid_argument("picture size the model cannot decode");
  }
  PictureDecoder decoder{int(width), int(height)};
  std::vector<std::vector<Beat>> recon;
  for (size_t i = 0; i < syn_packets.size(); ++i) recon.push_back(decoder.decode_ctu(syn_packets[i], int(i)));
  return recon;
}

}  // namespace tpz
