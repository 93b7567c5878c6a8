// Syntax records and stream packets
#include "syntax.h"

#include <algorithm>

namespace tpz {

namespace {

uint64_t field(uint64_t value, int low, int width) { return (value & ((uint64_t(1) << width) - 1)) << low; }

unsigned bits(uint64_t data, int low, int width) { return unsigned((data >> low) & ((uint64_t(1) << width) - 1)); }

bool bit(uint64_t data, int position) { return ((data >> position) & 1) != 0; }

}  // namespace

uint64_t pack_header(const HeaderRecord& record) {
  return field(kRecordHeader, 60, 4) | field(record.pic_id, 44, 16) | field(record.ctu_x, 38, 6) |
         field(record.ctu_y, 32, 6) | field(record.qp, 26, 6) | field(record.tag, 22, 4) |
         field(record.first, 21, 1) | field(record.last, 20, 1) | field(record.bd10, 19, 1) |
         field(uint64_t(record.cb_qp_offset), 14, 5) | field(uint64_t(record.cr_qp_offset), 9, 5) | field(record.strong_smooth, 8, 1);
}

HeaderRecord unpack_header(uint64_t data) {
  HeaderRecord record;
  record.pic_id = uint16_t(bits(data, 44, 16));
  record.ctu_x = int(bits(data, 38, 6));
  record.ctu_y = int(bits(data, 32, 6));
  record.qp = int(bits(data, 26, 6));
  record.tag = int(bits(data, 22, 4));
  record.first = bit(data, 21);
  record.last = bit(data, 20);
  record.bd10 = bit(data, 19);
  record.cb_qp_offset = int(bits(data, 14, 5) ^ 16) - 16;
  record.cr_qp_offset = int(bits(data, 9, 5) ^ 16) - 16;
  record.strong_smooth = bit(data, 8);
  return record;
}

uint64_t pack_cu(const CuRecord& record) {
  uint64_t data = field(kRecordCu, 60, 4) | field(record.x8, 57, 3) | field(record.y8, 54, 3) |
                  field(record.log2_size - 3, 52, 2) | field(record.split_flags.size(), 49, 3) |
                  field(record.part_nxn, 44, 1) | field(record.chroma_index, 41, 3);
  for (size_t i = 0; i < record.split_flags.size(); ++i) data |= field(record.split_flags[i], 45 + int(i), 1);
  for (int pu = 0; pu < 4; ++pu) {
    const int low = 35 - 6 * pu;
    data |= field(record.pu[pu].prev_flag, low + 5, 1) | field(record.pu[pu].value, low, 5);
  }
  return data;
}

CuRecord unpack_cu(uint64_t data) {
  CuRecord record;
  record.x8 = int(bits(data, 57, 3));
  record.y8 = int(bits(data, 54, 3));
  record.log2_size = int(bits(data, 52, 2)) + 3;
  const unsigned count = bits(data, 49, 3);
  for (unsigned i = 0; i < count && i < 4; ++i) record.split_flags.push_back(bit(data, 45 + int(i)));
  if (count > 4) record.split_flags.resize(count, false);
  record.part_nxn = bit(data, 44);
  record.chroma_index = int(bits(data, 41, 3));
  for (int pu = 0; pu < 4; ++pu) {
    const int low = 35 - 6 * pu;
    record.pu[pu].prev_flag = bit(data, low + 5);
    record.pu[pu].value = int(bits(data, low, 5));
  }
  return record;
}

uint64_t pack_tt(const TtRecord& record) {
  return field(kRecordTt, 60, 4) | field(record.x4, 56, 4) | field(record.y4, 52, 4) |
         field(record.log2_size, 49, 3) | field(record.depth, 46, 3) | field(record.split_coded, 45, 1) |
         field(record.split, 44, 1) | field(record.cbf_cb_coded, 43, 1) | field(record.cbf_cb, 42, 1) |
         field(record.cbf_cr_coded, 41, 1) | field(record.cbf_cr, 40, 1) | field(record.cbf_luma_coded, 39, 1) |
         field(record.cbf_luma, 38, 1);
}

TtRecord unpack_tt(uint64_t data) {
  TtRecord record;
  record.x4 = int(bits(data, 56, 4));
  record.y4 = int(bits(data, 52, 4));
  record.log2_size = int(bits(data, 49, 3));
  record.depth = int(bits(data, 46, 3));
  record.split_coded = bit(data, 45);
  record.split = bit(data, 44);
  record.cbf_cb_coded = bit(data, 43);
  record.cbf_cb = bit(data, 42);
  record.cbf_cr_coded = bit(data, 41);
  record.cbf_cr = bit(data, 40);
  record.cbf_luma_coded = bit(data, 39);
  record.cbf_luma = bit(data, 38);
  return record;
}

uint64_t pack_residual(const ResidualRecord& record) {
  return field(kRecordResidual, 60, 4) | field(record.component, 58, 2) | field(record.log2_size, 55, 3) |
         field(record.x4, 51, 4) | field(record.y4, 47, 4);
}

ResidualRecord unpack_residual(uint64_t data) {
  ResidualRecord record;
  record.component = int(bits(data, 58, 2));
  record.log2_size = int(bits(data, 55, 3));
  record.x4 = int(bits(data, 51, 4));
  record.y4 = int(bits(data, 47, 4));
  return record;
}

uint64_t pack_stats(uint32_t nominal_count, bool guard_split_reached, bool guard_fallback_reached) {
  return field(kRecordStats, 60, 4) | field(std::min(nominal_count, 65535u), 44, 16) | field(guard_split_reached, 43, 1) |
         field(guard_fallback_reached, 42, 1);
}

uint64_t pack_trailer(uint64_t distortion, uint32_t rate) {
  return field(kRecordTrailer, 60, 4) | field(distortion, 24, 36) | field(rate, 0, 24);
}

void append_levels(std::vector<uint64_t>& beats, const std::vector<int16_t>& levels) {
  for (size_t i = 0; i < levels.size(); i += 4) {
    uint64_t data = 0;
    for (size_t k = 0; k < 4; ++k) data |= field(uint16_t(levels[i + k]), 16 * int(k), 16);
    beats.push_back(data);
  }
}

std::vector<int16_t> unpack_levels(const uint64_t* beats, size_t count) {
  std::vector<int16_t> levels(4 * count);
  for (size_t i = 0; i < count; ++i) {
    for (int k = 0; k < 4; ++k) levels[4 * i + k] = int16_t(uint16_t(bits(beats[i], 16 * k, 16)));
  }
  return levels;
}

std::vector<Beat> make_packet(const std::vector<uint64_t>& data, bool first_ctu) {
  std::vector<Beat> packet;
  packet.reserve(data.size());
  for (size_t i = 0; i < data.size(); ++i) {
    packet.push_back(Beat{data[i], i + 1 == data.size(), uint8_t(first_ctu ? 1 : 0)});
  }
  return packet;
}

std::vector<Beat> recon_packet(uint64_t header, const CodingState& state, int ctu_x, int ctu_y) {
  const int width = std::min(kCtuSize, state.width() - kCtuSize * ctu_x);
  const int height = std::min(kCtuSize, state.height() - kCtuSize * ctu_y);
  std::vector<uint64_t> data{header};

  auto append_rows = [&](int component, int x0, int y0, int row_width, int rows) {
    const Plane& plane = state.recon(component);
    for (int y = 0; y < rows; ++y) {
      for (int x = 0; x < row_width; x += 4) {
        uint64_t beat = 0;
        for (int k = 0; k < 4; ++k) beat |= field(plane.at(x0 + x + k, y0 + y), 16 * k, 16);
        data.push_back(beat);
      }
    }
  };

  // Luma rows, then Cb and Cr rows
  append_rows(kLuma, kCtuSize * ctu_x, kCtuSize * ctu_y, width, height);
  append_rows(kCb, kCtuSize / 2 * ctu_x, kCtuSize / 2 * ctu_y, width / 2, height / 2);
  append_rows(kCr, kCtuSize / 2 * ctu_x, kCtuSize / 2 * ctu_y, width / 2, height / 2);
  return make_packet(data, unpack_header(header).first);
}

}  // namespace tpz
