// Self-tests of the reference model
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <stdexcept>
#include <string>
#include <vector>

#include "coding_state.h"
#include "encoder.h"
#include "predict.h"
#include "quant.h"
#include "rate.h"
#include "syntax.h"
#include "tpz_model.h"
#include "transform.h"

using namespace tpz;

namespace {

int passed = 0;
int failed = 0;

void check(bool condition, const std::string& name) {
  if (condition) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s\n", name.c_str());
  }
}

// Deterministic generator so the runs never change
struct Lcg {
  uint32_t state;
  explicit Lcg(uint32_t seed) : state(seed) {}
  uint32_t next() {
    state = state * 1664525u + 1013904223u;
    return state >> 8;
  }
  int range(int low, int high) { return low + int(next() % uint32_t(high - low + 1)); }
};

// Transform matrices

void test_known_rows() {
  const int dct4[4][4] = {{64, 64, 64, 64}, {83, 36, -36, -83}, {64, -64, -64, 64}, {36, -83, 83, -36}};
  const int dst4[4][4] = {{29, 55, 74, 84}, {74, 74, 0, -74}, {84, -29, -74, 55}, {55, -84, 74, -29}};
  bool dct_ok = true;
  bool dst_ok = true;
  for (int row = 0; row < 4; ++row) {
    for (int column = 0; column < 4; ++column) {
      dct_ok = dct_ok && transform_coefficient(2, false, row, column) == dct4[row][column];
      dst_ok = dst_ok && transform_coefficient(2, true, row, column) == dst4[row][column];
    }
  }
  check(dct_ok, "4-point DCT matrix");
  check(dst_ok, "4-point DST matrix");

  const int dct8_row1[8] = {89, 75, 50, 18, -18, -50, -75, -89};
  const int dct8_row3[8] = {75, -18, -89, -50, 50, 89, 18, -75};
  const int dct16_row1[16] = {90, 87, 80, 70, 57, 43, 25, 9, -9, -25, -43, -57, -70, -80, -87, -90};
  const int dct32_row1[16] = {90, 90, 88, 85, 82, 78, 73, 67, 61, 54, 46, 38, 31, 22, 13, 4};
  const int dct32_row31[16] = {4, -13, 22, -31, 38, -46, 54, -61, 67, -73, 78, -82, 85, -88, 90, -90};
  bool ok8 = true;
  bool ok16 = true;
  bool ok32 = true;
  for (int k = 0; k < 8; ++k) {
    ok8 = ok8 && transform_coefficient(3, false, 1, k) == dct8_row1[k];
    ok8 = ok8 && transform_coefficient(3, false, 3, k) == dct8_row3[k];
  }
  for (int k = 0; k < 16; ++k) ok16 = ok16 && transform_coefficient(4, false, 1, k) == dct16_row1[k];
  for (int k = 0; k < 16; ++k) {
    ok32 = ok32 && transform_coefficient(5, false, 1, k) == dct32_row1[k];
    ok32 = ok32 && transform_coefficient(5, false, 1, 31 - k) == -dct32_row1[k];
    ok32 = ok32 && transform_coefficient(5, false, 31, k) == dct32_row31[k];
    ok32 = ok32 && transform_coefficient(5, false, 31, 31 - k) == -dct32_row31[k];
  }
  check(ok8, "8-point DCT rows 1 and 3");
  check(ok16, "16-point DCT row 1");
  check(ok32, "32-point DCT rows 1 and 31");
}

void test_forward_dc() {
  // A flat residual of 1 gives (64 * 4 + 1) >> 1 = 128 per row and (64 * 128 * 4 + 128) >> 8 = 128
  const std::vector<int32_t> coefficients = forward_transform(std::vector<int32_t>(16, 1), 2, false, 8);
  bool ok = coefficients[0] == 128;
  for (size_t i = 1; i < coefficients.size(); ++i) ok = ok && coefficients[i] == 0;
  check(ok, "forward DCT of a flat 4x4 block");
}

// The integer matrices are only nearly orthogonal, so the allowed error grows with the amplitude
void test_round_trip() {
  Lcg random(7);
  for (int bit_depth : {8, 10}) {
    for (int log2_size = 2; log2_size <= 5; ++log2_size) {
      for (bool dst : {false, true}) {
        if (dst && log2_size != 2) continue;
        const int size = 1 << log2_size;
        const int peak = (1 << bit_depth) - 1;
        bool ok = true;
        int worst = 0;
        for (int amplitude : {32, 255, peak}) {
          for (int trial = 0; trial < 100; ++trial) {
            std::vector<int32_t> residual(size_t(size) * size);
            for (int32_t& value : residual) value = random.range(-amplitude, amplitude);
            const std::vector<int32_t> back =
                inverse_transform(forward_transform(residual, log2_size, dst, bit_depth), log2_size, dst, bit_depth);
            for (size_t i = 0; i < residual.size(); ++i) {
              const int error = std::abs(back[i] - residual[i]);
              worst = std::max(worst, error);
              ok = ok && error <= 1 + amplitude / 50;
            }
          }
        }
        std::vector<int32_t> flat(size_t(size) * size, -peak);
        if (!dst) ok = ok && inverse_transform(forward_transform(flat, log2_size, dst, bit_depth), log2_size, dst, bit_depth) == flat;
        check(ok, "inverse of forward, " + std::to_string(size) + (dst ? " DST" : " DCT") + ", BD " +
                      std::to_string(bit_depth) + " (worst " + std::to_string(worst) + ")");
      }
    }
  }
}

// Prediction

void test_substitution() {
  // 4x4 block, only the top row present: everything below it copies p(0, -1)
  std::vector<int> values(17, 0);
  std::vector<bool> present(17, false);
  for (int i = 9; i <= 16; ++i) {
    values[i] = 100 + i;
    present[i] = true;
  }
  std::vector<int> refs = substitute_references(values, present, 8);
  bool ok = true;
  for (int i = 0; i <= 9; ++i) ok = ok && refs[i] == 109;
  for (int i = 10; i <= 16; ++i) ok = ok && refs[i] == 100 + i;
  check(ok, "substitution from the first available sample");

  // Left column present down to y = 1 only: p(-1, 2) and p(-1, 3) take p(-1, 1), the top row p(-1, -1)
  std::fill(present.begin(), present.end(), false);
  for (int i = 2; i <= 8; ++i) {
    values[i] = 50 + i;
    present[i] = true;
  }
  refs = substitute_references(values, present, 8);
  ok = refs[0] == 52 && refs[1] == 52 && refs[8] == 58;
  for (int i = 9; i <= 16; ++i) ok = ok && refs[i] == 58;
  check(ok, "substitution along the scan");

  refs = substitute_references(values, std::vector<bool>(17, false), 10);
  check(refs == std::vector<int>(17, 512), "no neighbour gives 1 << (BD - 1)");
}

// Scan-order references of a 4x4 block from its left column (y = 0 .. 7), corner and top row (x = 0 .. 7)
std::vector<int> make_refs(const std::vector<int>& left, int corner, const std::vector<int>& top) {
  std::vector<int> refs;
  for (int y = 7; y >= 0; --y) refs.push_back(left[y]);
  refs.push_back(corner);
  for (int x = 0; x < 8; ++x) refs.push_back(top[x]);
  return refs;
}

void test_dc_prediction() {
  // dcVal = (10 + 20 + 30 + 40 + 50 + 60 + 70 + 80 + 4) >> 3 = 45
  const std::vector<int> refs =
      make_refs({50, 60, 70, 80, 0, 0, 0, 0}, 0, {10, 20, 30, 40, 0, 0, 0, 0});
  const std::vector<int> expected = {38, 39, 41, 44, 49, 45, 45, 45, 51, 45, 45, 45, 54, 45, 45, 45};
  check(predict_block(refs, 2, kModeDc, true, 8) == expected, "luma DC with edge filter");
  check(predict_block(refs, 2, kModeDc, false, 8) == std::vector<int>(16, 45), "chroma DC unfiltered");
  check(filter_references(refs, 4, kModeDc, true, false, 8) == refs, "no smoothing for DC");
}

void test_angular_prediction() {
  const std::vector<int> left = {50, 60, 70, 80, 90, 100, 110, 120};
  const std::vector<int> top = {10, 20, 30, 40, 41, 42, 43, 44};
  const std::vector<int> refs = make_refs(left, 5, top);

  // Vertical with the left-column boundary filter: p(0, -1) + ((p(-1, y) - p(-1, -1)) >> 1)
  const std::vector<int> vertical = predict_block(refs, 2, kModeVer, true, 8);
  bool ok = true;
  for (int y = 0; y < 4; ++y) {
    ok = ok && vertical[y * 4] == std::min(255, 10 + ((left[y] - 5) >> 1));
    for (int x = 1; x < 4; ++x) ok = ok && vertical[y * 4 + x] == top[x];
  }
  check(ok, "vertical mode with boundary filter");

  // Mode 34 copies p(x + y + 1, -1), mode 2 copies p(-1, x + y + 1), mode 18 runs down the diagonal
  const std::vector<int> diagonal_up = predict_block(refs, 2, 34, true, 8);
  const std::vector<int> diagonal_down = predict_block(refs, 2, 2, true, 8);
  const std::vector<int> diagonal = predict_block(refs, 2, 18, true, 8);
  bool ok34 = true;
  bool ok2 = true;
  bool ok18 = true;
  for (int y = 0; y < 4; ++y) {
    for (int x = 0; x < 4; ++x) {
      ok34 = ok34 && diagonal_up[y * 4 + x] == top[x + y + 1];
      ok2 = ok2 && diagonal_down[y * 4 + x] == left[x + y + 1];
      const int expected = x > y ? top[x - y - 1] : x < y ? left[y - x - 1] : 5;
      ok18 = ok18 && diagonal[y * 4 + x] == expected;
    }
  }
  check(ok34, "mode 34");
  check(ok2, "mode 2");
  check(ok18, "mode 18");

  check(predict_block(std::vector<int>(17, 77), 2, kModePlanar, true, 8) == std::vector<int>(16, 77),
        "planar of flat references");

  // [1 2 1] for planar at 8x8, kept ends
  std::vector<int> ramp(33);
  for (int i = 0; i < 33; ++i) ramp[i] = (i % 2) * 8;
  const std::vector<int> smooth = filter_references(ramp, 3, kModePlanar, true, false, 8);
  check(smooth[0] == 0 && smooth[1] == 4 && smooth[2] == 4 && smooth[32] == 0, "[1 2 1] smoothing");
  check(filter_references(ramp, 3, kModeVer, true, false, 8) == ramp, "no smoothing for vertical 8x8");
}

// Most probable modes of clause 8.4.2

void test_mpm() {
  struct Case {
    int left;
    int above;
    std::array<int, 3> expected;
  };
  const Case cases[] = {
      {1, 1, {0, 1, 26}},    {0, 0, {0, 1, 26}},   {10, 10, {10, 9, 11}}, {2, 2, {2, 33, 3}},
      {34, 34, {34, 33, 3}}, {26, 10, {26, 10, 0}}, {0, 26, {0, 26, 1}},  {0, 1, {0, 1, 26}},
      {1, 0, {1, 0, 26}},    {18, 1, {18, 1, 0}},
  };
  for (const Case& test : cases) {
    check(most_probable_modes(test.left, test.above) == test.expected,
          "MPM of " + std::to_string(test.left) + " and " + std::to_string(test.above));
  }

  const std::array<int, 3> list = {0, 1, 26};
  const LumaModeSyntax dc = luma_mode_syntax(1, list);
  const LumaModeSyntax five = luma_mode_syntax(5, list);
  const LumaModeSyntax thirty = luma_mode_syntax(30, list);
  check(dc.prev_flag && dc.value == 1, "DC coded as mpm_idx 1");
  check(!five.prev_flag && five.value == 3 && !thirty.prev_flag && thirty.value == 27, "rem_intra_luma_pred_mode");

  bool round_trip = true;
  for (const Case& test : cases) {
    for (int mode = 0; mode <= 34; ++mode) {
      const LumaModeSyntax syntax = luma_mode_syntax(mode, test.expected);
      round_trip = round_trip && syntax.value < 32 && luma_mode_from_syntax(syntax, test.expected) == mode;
    }
  }
  check(round_trip, "luma mode syntax round trip");

  check(chroma_mode(4, 18) == 18 && chroma_mode(1, 26) == 34 && chroma_mode(3, 26) == 1 && chroma_mode(0, 0) == 34,
        "chroma candidates");
}

void test_availability() {
  const CodingState state(128, 128, 8);
  check(state.available(kLuma, 63, 0, 64, 0), "left CTU available");
  check(state.available(kLuma, 63, 32, 64, 16), "below-left in the previous CTU available");
  check(state.available(kLuma, 64, 63, 0, 64), "above-right CTU available");
  check(!state.available(kLuma, 63, 64, 64, 48), "below-left in the next CTU row unavailable");
  check(!state.available(kLuma, 15, 16, 16, 0), "later z-scan block unavailable");
  check(state.available(kLuma, 15, 15, 16, 0), "earlier z-scan block available");
  check(!state.available(kLuma, 128, 0, 112, 16) && !state.available(kLuma, -1, 0, 0, 0), "outside the plane");
  check(state.available(kCb, 7, 8, 8, 0) == state.available(kLuma, 14, 16, 16, 0), "chroma uses the luma position");
  check(state.most_probable_modes(64, 64) == std::array<int, 3>{0, 1, 26}, "MPM with DC neighbours");
}

// Quantization

void test_quantization() {
  // qbits = 14 + 3 + (15 - 8 - 4) = 20, (1000 * 16384 + (171 << 11)) >> 20 = 15, (15 * 16 * 64 << 3 + 64) >> 7 = 960
  check(quantize(1000, 22, 4, 8) == 15, "hand-worked level");
  check(quantize(-1000, 22, 4, 8) == -15, "negative level");
  check(dequantize(15, 22, 4, 8) == 960, "hand-worked dequantization");
  check(quantize(int64_t(1) << 40, 0, 5, 10) == 32767 && quantize(-(int64_t(1) << 40), 0, 5, 10) == -32768,
        "level clipping");
  check(dequantize(-32768, 63, 5, 10) == -32768 && dequantize(32767, 63, 2, 8) == 32767, "dequantization clipping");

  const int kScale[6] = {40, 45, 51, 57, 64, 72};
  Lcg random(11);
  bool ok = true;
  for (int bit_depth : {8, 10}) {
    for (int qp = 0; qp <= 51; ++qp) {
      const int qp_prime = quant_qp(qp, bit_depth);
      for (int log2_size = 2; log2_size <= 5; ++log2_size) {
        // One level step in coefficient units, and the 171/512 rounding offset leaves at most 2/3 of it
        const double step = 16.0 * kScale[qp_prime % 6] * (1 << (qp_prime / 6)) / (1 << (bit_depth + log2_size - 5));
        for (int trial = 0; trial < 20; ++trial) {
          const int coefficient = random.range(-20000, 20000);
          const int back = dequantize(quantize(coefficient, qp_prime, log2_size, bit_depth), qp_prime, log2_size, bit_depth);
          ok = ok && std::abs(back - coefficient) <= 0.67 * step + 1 + 1e-4 * std::abs(coefficient);
        }
      }
    }
  }
  check(ok, "quantization round trips within two thirds of a step");

  check(chroma_qp(29, 0, 8) == 29 && chroma_qp(35, 0, 8) == 33 && chroma_qp(43, 0, 8) == 37 &&
            chroma_qp(50, 0, 8) == 44 && chroma_qp(51, 12, 8) == 51,
        "chroma QP mapping");
  check(chroma_qp(0, -12, 10) == -12 && quant_qp(chroma_qp(0, -12, 10), 10) == 0 && chroma_qp(0, -12, 8) == 0,
        "chroma QP lower clip");
}

// Rate tables

void test_tables() {
  const Tables tables = Tables::defaults();
  check(tables.lambda_rdo[12] == 146 && tables.lambda_rmd[12] == 193, "default lambdas at QP 12");
  check(tables.lambda_rdo[51] < (1u << 24) && tables.lambda_rmd[51] < (1u << 16), "default lambdas fit");
  check(tables.cost[kLevel0 + 3] == 80 && tables.cost[kLevel0 + 13] == 240 && tables.cost[kLevel0 + 14] == 255 &&
            tables.cost[kLevel0 + 15] == 255 && tables.cost[kLevelEsc] == 32 && tables.cost[35] == 0,
        "default level costs");
  check(level_cost(tables, 0) == 4 && level_cost(tables, -15) == 255 && level_cost(tables, 16) == 287 &&
            level_cost(tables, 18) == 319,
        "level cost with escape");
  check(block_cost(tables, true, std::vector<int16_t>(16, 0)) == 8 &&
            block_cost(tables, false, {1, 0, 0, -2}) == 24 + 40 + 4 + 4 + 64,
        "block cost");
  check(rd_cost(100, 1744, lambda_rdo(tables, 12, 10)) == 100 + ((146u * 16 * 1744) >> 12), "RD cost");
}

// Whole pictures

struct Layout {
  uint32_t width;
  uint32_t height;
  bool planar8;
  bool bd10;
};

enum Pattern { kFlatMid, kFlat, kGradient, kNoise };

// File word of a sample: 8 bits for planar, the P010 word otherwise
unsigned file_word(Pattern pattern, int component, int x, int y, bool planar8, Lcg& random) {
  int value = 0;
  switch (pattern) {
    case kFlatMid:
      value = 512;
      break;
    case kFlat:
      value = 700 - 100 * component;
      break;
    case kGradient:
      value = (component == kLuma ? 3 * x + 5 * y : 200 + 7 * x - 4 * y * component) & 1023;
      break;
    case kNoise:
      value = random.range(0, 1023);
      break;
  }
  return planar8 ? unsigned(value >> 2) : unsigned(value << 6);
}

int convert(unsigned word, bool planar8, bool bd10) {
  if (planar8) return bd10 ? int(word << 2) : int(word);
  const int s10 = int(word >> 6);
  return bd10 ? s10 : std::min((s10 + 2) >> 2, 255);
}

struct Memory {
  std::vector<uint8_t> bytes;
  std::array<Plane, 3> expected;  // converted source
};

Memory build_memory(const Layout& layout, Pattern pattern, PicConfig& cfg) {
  const uint32_t width = layout.width;
  const uint32_t height = layout.height;
  cfg.width = width;
  cfg.height = height;
  cfg.planar8 = layout.planar8;
  cfg.bd10 = layout.bd10;
  const uint32_t bytes_per_sample = layout.planar8 ? 1 : 2;
  cfg.stride_y = (width * bytes_per_sample + 63) / 64 * 64 + 64;
  cfg.stride_c = layout.planar8 ? (width / 2 + 63) / 64 * 64 + 64 : cfg.stride_y;
  cfg.base_y = 0x1000;
  cfg.base_cb = cfg.base_y + uint64_t(cfg.stride_y) * height + 0x1000;
  cfg.base_cr = cfg.base_cb + uint64_t(cfg.stride_c) * height / 2 + 0x1000;

  Memory memory;
  memory.bytes.assign(cfg.base_cr + uint64_t(cfg.stride_c) * height / 2 + 0x1000, 0xA5);
  memory.expected = {Plane(int(width), int(height)), Plane(int(width / 2), int(height / 2)),
                     Plane(int(width / 2), int(height / 2))};
  Lcg random(uint32_t(pattern * 977 + width + height + layout.planar8 * 3));

  auto store = [&](uint64_t address, unsigned word) {
    memory.bytes[address] = uint8_t(word);
    if (!layout.planar8) memory.bytes[address + 1] = uint8_t(word >> 8);
  };
  for (int component = 0; component < 3; ++component) {
    Plane& plane = memory.expected[component];
    for (int y = 0; y < plane.height; ++y) {
      for (int x = 0; x < plane.width; ++x) {
        const unsigned word = file_word(pattern, component, x, y, layout.planar8, random);
        plane.at(x, y) = uint16_t(convert(word, layout.planar8, layout.bd10));
        uint64_t address = 0;
        if (component == kLuma) {
          address = cfg.base_y + uint64_t(y) * cfg.stride_y + bytes_per_sample * x;
        } else if (layout.planar8) {
          address = (component == kCb ? cfg.base_cb : cfg.base_cr) + uint64_t(y) * cfg.stride_c + x;
        } else {
          address = cfg.base_cb + uint64_t(y) * cfg.stride_c + 4 * x + (component == kCr ? 2 : 0);
        }
        store(address, word);
      }
    }
  }
  return memory;
}

bool same_beats(const std::vector<Beat>& a, const std::vector<Beat>& b) {
  if (a.size() != b.size()) return false;
  for (size_t i = 0; i < a.size(); ++i) {
    if (a[i].data != b[i].data || a[i].last != b[i].last || a[i].user != b[i].user) return false;
  }
  return true;
}

// Fields of every packet, and the distortion recomputed from the reconstruction stream
std::string check_packets(const std::vector<CtuPackets>& ctus, const PicConfig& cfg, const Memory& memory, int tag) {
  const int ctus_wide = int(cfg.width + 63) / 64;
  const int ctus_high = int(cfg.height + 63) / 64;
  if (int(ctus.size()) != ctus_wide * ctus_high) return "CTU count";
  for (size_t index = 0; index < ctus.size(); ++index) {
    const CtuPackets& ctu = ctus[index];
    const int cx = int(index) % ctus_wide;
    const int cy = int(index) / ctus_wide;
    const uint8_t user = index == 0 ? 1 : 0;
    if (ctu.cx != cx || ctu.cy != cy) return "CTU order";

    const HeaderRecord header = unpack_header(ctu.syn.front().data);
    if (record_type(ctu.syn.front().data) != kRecordHeader || header.pic_id != cfg.pic_id || header.ctu_x != cx ||
        header.ctu_y != cy || header.qp != cfg.qp || header.tag != tag || header.first != (index == 0) ||
        header.last != (index + 1 == ctus.size()) || header.bd10 != cfg.bd10 || header.cb_qp_offset != cfg.cb_qp_offset ||
        header.cr_qp_offset != cfg.cr_qp_offset || (ctu.syn.front().data & 0x1FF) != 0) {
      return "header of CTU " + std::to_string(index);
    }
    if (ctu.rec.front().data != ctu.syn.front().data) return "reconstruction header";

    const uint64_t trailer = ctu.syn.back().data;
    if (record_type(trailer) != kRecordTrailer || ((trailer >> 24) & ((uint64_t(1) << 36) - 1)) != ctu.distortion ||
        (trailer & 0xFFFFFF) != ctu.rate) {
      return "trailer of CTU " + std::to_string(index);
    }
    for (const std::vector<Beat>* packet : {&ctu.syn, &ctu.rec}) {
      for (size_t i = 0; i < packet->size(); ++i) {
        if ((*packet)[i].last != (i + 1 == packet->size()) || (*packet)[i].user != user) return "tlast or tuser";
      }
    }

    // Reconstruction layout and SSD against the source
    const int w = std::min(64, int(cfg.width) - 64 * cx);
    const int h = std::min(64, int(cfg.height) - 64 * cy);
    if (ctu.rec.size() != size_t(1 + h * w / 4 + 2 * (h / 2) * (w / 8))) return "reconstruction length";
    size_t beat = 1;
    uint64_t ssd = 0;
    const int peak = cfg.bd10 ? 1023 : 255;
    for (int component = 0; component < 3; ++component) {
      const int scale = component == kLuma ? 1 : 2;
      for (int y = 0; y < h / scale; ++y) {
        for (int x = 0; x < w / scale; ++x) {
          const int sample = int((ctu.rec[beat + size_t(x / 4)].data >> (16 * (x % 4))) & 0xFFFF);
          if (sample > peak) return "reconstructed sample out of range";
          const int error = sample - memory.expected[component].at(64 / scale * cx + x, 64 / scale * cy + y);
          ssd += uint64_t(error * error);
        }
        beat += size_t(w / scale / 4);
      }
    }
    if (ssd != ctu.distortion) return "distortion of CTU " + std::to_string(index);
  }
  return "";
}

// Rate of a CTU whose blocks are all zero with the default tables: 16 per split flag and per CU
// 8 + 32 (DC as mpm_idx 1) + 8 (DM) + 16 (split_transform_flag) + 8 + 8 + 8 (coded block flags)
uint32_t flat_ctu_rate(const PicConfig& cfg, int cx, int cy) {
  uint32_t rate = 0;
  auto inside = [&](int x, int y, int size) { return x + size <= int(cfg.width) && y + size <= int(cfg.height); };
  if (inside(64 * cx, 64 * cy, 64)) rate += 16;
  for (int quadrant = 0; quadrant < 4; ++quadrant) {
    const int x32 = 64 * cx + 32 * (quadrant & 1);
    const int y32 = 64 * cy + 32 * (quadrant >> 1);
    if (inside(x32, y32, 32)) rate += 16;
    for (int i = 0; i < 4; ++i) {
      if (inside(x32 + 16 * (i & 1), y32 + 16 * (i >> 1), 16)) rate += 16 + 88;
    }
  }
  return rate;
}

// Random decisions reach the parts of the syntax the current search never uses
class RandomSearch : public SearchPolicy {
 public:
  explicit RandomSearch(uint32_t seed) : random_(seed) {}
  bool split_cu(int, int, int) override { return random_.range(0, 1) == 1; }
  CuChoice choose_cu(int, int, int log2_size) override {
    CuChoice choice;
    choice.part_nxn = log2_size == 3 && random_.range(0, 1) == 1;
    for (int& mode : choice.luma_modes) mode = random_.range(0, 34);
    choice.chroma_index = random_.range(0, 4);
    return choice;
  }
  bool split_transform(int, int, int, int) override { return random_.range(0, 4) < 2; }

 private:
  Lcg random_;
};

void test_picture(const Layout& layout, Pattern pattern, int qp, SearchPolicy* search = nullptr) {
  PicConfig cfg{};
  cfg.pic_id = uint16_t(0x1234 + qp);
  cfg.bank = 1;
  cfg.qp = qp;
  cfg.cb_qp_offset = pattern == kNoise ? 3 : 0;
  cfg.cr_qp_offset = pattern == kNoise ? -5 : 0;
  const Memory memory = build_memory(layout, pattern, cfg);
  const Tables tables = Tables::defaults();
  const int tag = 9;
  const std::string name = std::to_string(layout.width) + "x" + std::to_string(layout.height) +
                           (layout.planar8 ? " planar" : " P010") + (layout.bd10 ? " 10-bit" : " 8-bit") +
                           " pattern " + std::to_string(int(pattern)) + " QP " + std::to_string(qp) +
                           (search ? " random search" : "");

  bool outside = false;
  const MemRead mem = [&](uint64_t address) -> uint8_t {
    if (address >= memory.bytes.size()) {
      outside = true;
      return 0;
    }
    return memory.bytes[address];
  };

  std::vector<CtuPackets> ctus;
  try {
    ctus = search ? encode_picture(cfg, tables, mem, tag, *search) : encode_picture(cfg, tables, mem, tag);
  } catch (const std::exception& error) {
    check(false, name + ": encode threw " + error.what());
    return;
  }
  check(!outside, name + ": reads stay inside memory");
  const std::string problem = check_packets(ctus, cfg, memory, tag);
  check(problem.empty(), name + ": packets (" + problem + ")");

  std::vector<std::vector<Beat>> syntax;
  for (const CtuPackets& ctu : ctus) syntax.push_back(ctu.syn);
  bool decoded = true;
  try {
    const std::vector<std::vector<Beat>> recon =
        decode_picture(cfg.width, cfg.height, syntax);
    decoded = recon.size() == ctus.size();
    for (size_t i = 0; decoded && i < ctus.size(); ++i) decoded = same_beats(recon[i], ctus[i].rec);
  } catch (const std::exception& error) {
    decoded = false;
    std::printf("  decode threw: %s\n", error.what());
  }
  check(decoded, name + ": decode path equals reconstruction");

  if (pattern == kFlatMid && !search) {
    bool ok = true;
    for (const CtuPackets& ctu : ctus) {
      ok = ok && ctu.distortion == 0 && ctu.rate == flat_ctu_rate(cfg, ctu.cx, ctu.cy);
    }
    check(ok, name + ": mid-grey CTUs cost only their mode and flag bits");
  }
}

void test_picture_cost() {
  PicConfig cfg{};
  cfg.qp = 30;
  cfg.bd10 = true;
  const Tables tables = Tables::defaults();
  CtuPackets ctu{};
  ctu.syn.push_back(Beat{pack_header(HeaderRecord{1, 0, 0, 30, 0, true, true, true}), false, 1});
  ctu.distortion = 1000;
  ctu.rate = 1744;
  const uint64_t expected = 1000 + ((uint64_t(tables.lambda_rdo[30]) * 16 * 1744) >> 12);
  check(picture_cost({ctu, ctu}, cfg, tables) == 2 * expected, "picture cost sums J of every CTU");
}

// The decode path must follow the syntax, not a copy of the encoder's state
void test_decoder_faults() {
  PicConfig cfg{};
  cfg.pic_id = 3;
  cfg.qp = 27;
  const Memory memory = build_memory({128, 64, true, false}, kNoise, cfg);
  const MemRead mem = [&](uint64_t address) { return memory.bytes.at(address); };
  const std::vector<CtuPackets> ctus = encode_picture(cfg, Tables::defaults(), mem, 0);
  std::vector<std::vector<Beat>> syntax;
  for (const CtuPackets& ctu : ctus) syntax.push_back(ctu.syn);

  // A changed level changes the reconstruction
  std::vector<std::vector<Beat>> changed = syntax;
  for (size_t i = 0; i < changed[1].size(); ++i) {
    if (record_type(changed[1][i].data) == kRecordResidual) {
      changed[1][i + 1].data ^= 0x10;
      break;
    }
  }
  const std::vector<std::vector<Beat>> recon = decode_picture(cfg.width, cfg.height, changed);
  check(same_beats(recon[0], ctus[0].rec) && !same_beats(recon[1], ctus[1].rec), "decode follows the levels");

  auto throws = [&](std::vector<std::vector<Beat>> packets) {
    try {
      decode_picture(cfg.width, cfg.height, packets);
    } catch (const std::runtime_error&) {
      return true;
    }
    return false;
  };
  std::vector<std::vector<Beat>> truncated = syntax;
  truncated[0].pop_back();
  check(throws(truncated), "missing trailer throws");
  std::vector<std::vector<Beat>> moved = syntax;
  moved[0][1].data ^= uint64_t(1) << 57;
  check(throws(moved), "misplaced CU record throws");
  std::vector<std::vector<Beat>> extra_flag = syntax;
  extra_flag[0][1].data += uint64_t(1) << 49;
  check(throws(extra_flag), "wrong split flag count throws");
}

}  // namespace

int main() {
  test_known_rows();
  test_forward_dc();
  test_round_trip();
  test_substitution();
  test_dc_prediction();
  test_angular_prediction();
  test_mpm();
  test_availability();
  test_quantization();
  test_tables();
  test_picture_cost();

  const Layout layouts[] = {{64, 64, false, true},   {64, 64, true, false},   {64, 64, false, false},
                            {64, 64, true, true},    {208, 112, false, true}, {208, 112, true, false},
                            {208, 112, false, false}, {208, 112, true, true}};
  for (const Layout& layout : layouts) {
    for (Pattern pattern : {kFlatMid, kFlat, kGradient, kNoise}) {
      for (int qp : {22, 37}) test_picture(layout, pattern, qp);
    }
  }
  test_picture({208, 112, false, true}, kNoise, 0);
  test_picture({208, 112, false, true}, kNoise, 51);
  test_decoder_faults();

  uint32_t seed = 1;
  for (const Layout& layout : layouts) {
    for (Pattern pattern : {kGradient, kNoise}) {
      for (int qp : {4, 30}) {
        RandomSearch search(seed++);
        test_picture(layout, pattern, qp, &search);
      }
    }
  }

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
