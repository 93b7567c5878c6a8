// Syntax records and stream packets
#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "coding_state.h"
#include "tpz_model.h"

namespace tpz {

enum RecordType { kRecordHeader = 0x1, kRecordCu = 0x2, kRecordTt = 0x3, kRecordResidual = 0x4, kRecordStats = 0x5,
                  kRecordTrailer = 0xF };

inline int record_type(uint64_t data) { return int(data >> 60); }

struct HeaderRecord {
  uint16_t pic_id = 0;
  int ctu_x = 0;
  int ctu_y = 0;
  int qp = 0;
  int tag = 0;
  bool first = false;
  bool last = false;
  bool bd10 = false;
  int cb_qp_offset = 0;
  int cr_qp_offset = 0;
  bool strong_smooth = false;
};

struct PuField {
  bool prev_flag = false;
  int value = 0;
};

struct CuRecord {
  int x8 = 0;
  int y8 = 0;
  int log2_size = 3;
  std::vector<bool> split_flags;
  bool part_nxn = false;
  int chroma_index = 4;
  std::array<PuField, 4> pu{};
};

struct TtRecord {
  int x4 = 0;
  int y4 = 0;
  int log2_size = 2;
  int depth = 0;
  bool split_coded = false;
  bool split = false;
  bool cbf_cb_coded = false;
  bool cbf_cb = false;
  bool cbf_cr_coded = false;
  bool cbf_cr = false;
  bool cbf_luma_coded = false;
  bool cbf_luma = false;
};

struct ResidualRecord {
  int component = 0;
  int log2_size = 2;
  int x4 = 0;
  int y4 = 0;
};

uint64_t pack_header(const HeaderRecord& record);
HeaderRecord unpack_header(uint64_t data);
uint64_t pack_cu(const CuRecord& record);
CuRecord unpack_cu(uint64_t data);
uint64_t pack_tt(const TtRecord& record);
TtRecord unpack_tt(uint64_t data);
uint64_t pack_residual(const ResidualRecord& record);
ResidualRecord unpack_residual(uint64_t data);
uint64_t pack_stats(uint32_t nominal_count, bool guard_split_reached, bool guard_fallback_reached);
uint64_t pack_trailer(uint64_t distortion, uint32_t rate);

// Four 16-bit levels a beat in raster order
void append_levels(std::vector<uint64_t>& beats, const std::vector<int16_t>& levels);
std::vector<int16_t> unpack_levels(const uint64_t* beats, size_t count);

// Beats of one packet with tlast on the final beat and tuser[0] on every beat of a first CTU
std::vector<Beat> make_packet(const std::vector<uint64_t>& data, bool first_ctu);

// Reconstruction packet of the CTU at (ctu_x, ctu_y) after its header
std::vector<Beat> recon_packet(uint64_t header, const CodingState& state, int ctu_x, int ctu_y);

}  // namespace tpz
