// Self-tests of the reference model
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "coding_state.h"
#include "encoder.h"
#include "exhaustive.h"
#include "predict.h"
#include "quant.h"
#include "rate.h"
#include "syntax.h"
#include "tpz_model.h"
#include "transform.h"
#include "units.h"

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

// Ten-bit value of a sample, stored as 8 bits for planar and as the P010 word otherwise
using SampleValue = std::function<int(int component, int x, int y)>;

SampleValue pattern_values(Pattern pattern, uint32_t seed) {
  auto random = std::make_shared<Lcg>(seed);
  return [pattern, random](int component, int x, int y) {
    switch (pattern) {
      case kFlatMid:
        return 512;
      case kFlat:
        return 700 - 100 * component;
      case kGradient:
        return (component == kLuma ? 3 * x + 5 * y : 200 + 7 * x - 4 * y * component) & 1023;
      case kNoise:
        break;
    }
    return random->range(0, 1023);
  };
}

unsigned file_word(int value, bool planar8) { return planar8 ? unsigned(value >> 2) : unsigned(value << 6); }

int convert(unsigned word, bool planar8, bool bd10) {
  if (planar8) return bd10 ? int(word << 2) : int(word);
  const int s10 = int(word >> 6);
  return bd10 ? s10 : std::min((s10 + 2) >> 2, 255);
}

struct Memory {
  std::vector<uint8_t> bytes;
  std::array<Plane, 3> expected;  // converted source
};

Memory build_memory(const Layout& layout, const SampleValue& value, PicConfig& cfg) {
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
  auto store = [&](uint64_t address, unsigned word) {
    memory.bytes[address] = uint8_t(word);
    if (!layout.planar8) memory.bytes[address + 1] = uint8_t(word >> 8);
  };
  for (int component = 0; component < 3; ++component) {
    Plane& plane = memory.expected[component];
    for (int y = 0; y < plane.height; ++y) {
      for (int x = 0; x < plane.width; ++x) {
        const unsigned word = file_word(value(component, x, y), layout.planar8);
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

Memory build_memory(const Layout& layout, Pattern pattern, PicConfig& cfg) {
  return build_memory(layout, pattern_values(pattern, uint32_t(pattern * 977 + layout.width + layout.height + layout.planar8 * 3)),
                      cfg);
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

    const uint64_t stats = ctu.syn[ctu.syn.size() - 2].data;
    if (record_type(stats) != kRecordStats || ((stats >> 44) & 0xFFFF) != std::min(ctu.nominal_count, 65535u) ||
        ((stats >> 43) & 1) != ctu.guard_split_reached || ((stats >> 42) & 1) != ctu.guard_fallback_reached ||
        (stats & ((uint64_t(1) << 42) - 1)) != 0) {
      return "statistics of CTU " + std::to_string(index);
    }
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

// A mid-grey CTU inside the picture is one 64x64 CU with planar luma, DM chroma and no residual. It costs
// SPLIT_CU0 16, planar as mpm_idx 0 8 + 16, four 32x32 blocks with SPLIT_TU0 and CBF_LUMA0 4 * 24,
// CHROMA_DM 8 and eight chroma blocks with CBF_CHROMA0 8 * 8.
constexpr uint32_t kFlatCtuRate = 16 + 24 + 96 + 8 + 64;

void test_picture(const Layout& layout, Pattern pattern, int qp) {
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
                           " pattern " + std::to_string(int(pattern)) + " QP " + std::to_string(qp);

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
    ctus = encode_picture(cfg, tables, mem, tag);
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

  if (pattern == kFlatMid) {
    bool ok = true;
    for (const CtuPackets& ctu : ctus) {
      const bool inside = 64 * ctu.cx + 64 <= int(cfg.width) && 64 * ctu.cy + 64 <= int(cfg.height);
      ok = ok && ctu.distortion == 0 && (!inside || ctu.rate == kFlatCtuRate);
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


// Search rules

// Records of one syntax packet
struct PacketRecords {
  std::vector<CuRecord> cus;
  std::vector<TtRecord> nodes;
};

PacketRecords parse_records(const std::vector<Beat>& packet) {
  PacketRecords records;
  for (size_t i = 0; i < packet.size(); ++i) {
    const uint64_t data = packet[i].data;
    if (record_type(data) == kRecordCu) records.cus.push_back(unpack_cu(data));
    if (record_type(data) == kRecordTt) records.nodes.push_back(unpack_tt(data));
    if (record_type(data) == kRecordResidual) i += size_t(1) << (2 * unpack_residual(data).log2_size - 2);
  }
  return records;
}

struct Encoded {
  Memory memory;
  std::vector<CtuPackets> ctus;
  bool decoded = false;
};

Encoded encode_and_decode(PicConfig& cfg, const Layout& layout, const SampleValue& value,
                          const Tables& tables = Tables::defaults()) {
  Encoded result;
  result.memory = build_memory(layout, value, cfg);
  const Memory& memory = result.memory;
  const MemRead mem = [&](uint64_t address) { return memory.bytes.at(address); };
  result.ctus = encode_picture(cfg, tables, mem, 2);
  std::vector<std::vector<Beat>> syntax;
  for (const CtuPackets& ctu : result.ctus) syntax.push_back(ctu.syn);
  const std::vector<std::vector<Beat>> recon = decode_picture(cfg.width, cfg.height, syntax);
  result.decoded = recon.size() == result.ctus.size();
  for (size_t i = 0; result.decoded && i < recon.size(); ++i) result.decoded = same_beats(recon[i], result.ctus[i].rec);
  return result;
}

void test_reset_settings() {
  const PicConfig cfg{};
  const uint32_t search = 0x3540;
  const uint32_t rmd_cap = 0xAAAAA;
  const uint32_t rdo_count = 0x2FE;
  const uint32_t guard = 0x0A280A28;
  bool ok = cfg.depth_min == int(search & 7) && cfg.depth_max == int((search >> 4) & 7) &&
            cfg.tu_split == bool((search >> 8) & 1) && cfg.strong_smooth == bool((search >> 9) & 1) &&
            cfg.rough_split == bool((search >> 10) & 1) && cfg.split_margin == int((search >> 12) & 15) &&
            cfg.guard_split == (guard & 0xFFFF) && cfg.guard_fallback == guard >> 16;
  for (int depth = 0; depth < 5; ++depth) {
    ok = ok && cfg.rmd_cap[depth] == int((rmd_cap >> (4 * depth)) & 15) &&
         cfg.rdo_count[depth] == int((rdo_count >> (2 * depth)) & 3);
  }
  check(ok, "search settings default to the register reset values");
}

void test_rough_lists() {
  // With parent modes 2 and 34, 2 - 1 wraps to 34 and 34 + 1 to 2
  check(rough_list(10, {2, 34}, {}) == std::vector<int>{2, 34, 0, 1, 3, 33, 4, 32, 10, 26}, "rough list wraps at 2 and 34");
  check(rough_list(10, {2, 34}, {18, 5}) == std::vector<int>{2, 34, 0, 1, 3, 33, 4, 32, 18, 5},
        "rough list takes neighbour modes after the parent's");
  check(rough_list(8, {33}, {}) == std::vector<int>{33, 0, 1, 32, 34, 31, 2, 10}, "rough list of a parent with one mode");
  check(rough_list(10, {0, 1}, {26, 0}) == std::vector<int>{0, 1, 26, 10, 2, 18, 34, 6, 14, 22},
        "planar and DC have no angular neighbours");
  check(rough_list(3, {}, {26}) == std::vector<int>{0, 1, 10} && rough_list(10, {}, {}).back() == 22,
        "seed list when the parent was not searched");
  check(pu_index(0, 0, 0) == 0 && pu_index(1, 32, 0) == 2 && pu_index(2, 16, 16) == 8 && pu_index(3, 56, 56) == 84 &&
            pu_index(4, 8, 0) == 89 && pu_index(4, 60, 60) == 340,
        "candidate store indices");
}

// Every mode predicts mid-grey here, so Jrmd is the mode cost alone. At QP 27 and 10 bits lambda_rmd is
// 1093 << 2, so planar as mpm_idx 0 costs (4372 * 24) >> 12 = 25, DC and 26 (4372 * 40) >> 12 = 42 and
// the rest (4372 * 104) >> 12 = 111.
void test_rough_flat_tie() {
  PicConfig cfg{};
  cfg.qp = 27;
  cfg.bd10 = true;
  cfg.width = 64;
  cfg.height = 64;
  Plane luma(64, 64);
  std::fill(luma.samples.begin(), luma.samples.end(), uint16_t(512));
  const std::vector<RoughCtu> ctus = rough_search_picture(cfg, Tables::defaults(), luma);
  const RoughPu& top = ctus[0].pus[0];
  std::vector<int> order;
  std::vector<uint64_t> costs;
  for (const RoughCandidate& candidate : top.ranked) {
    order.push_back(candidate.mode);
    costs.push_back(candidate.cost);
  }
  check(order == std::vector<int>{0, 1, 26, 2, 6, 10, 14, 18, 22, 34}, "flat ties resolve by mode number");
  check(costs[0] == 25 && costs[1] == 42 && costs[2] == 42 && costs[3] == 111 && costs[9] == 111,
        "flat rough costs are the mode costs");
  check(top.count == 2 && top.modes[0] == 0 && top.modes[1] == 1 && top.best_count == 2,
        "64x64 store entry keeps RDO_COUNT[0] modes");
  const RoughPu& right = ctus[0].pus[2];
  check(right.searched && right.count == 3 && right.modes[0] == 0 && right.modes[1] == 1 && right.modes[2] == 26,
        "32x32 store entry keeps RDO_COUNT[1] modes");

  int searched = 0;
  for (const RoughPu& pu : ctus[0].pus) searched += pu.searched ? 1 : 0;
  check(searched == 341, "every PU is searched at the reset settings");
  cfg.depth_min = 1;
  cfg.depth_max = 2;
  const RoughCtu narrow = rough_search_picture(cfg, Tables::defaults(), luma)[0];
  bool ok = !narrow.pus[0].searched;
  for (int index = 1; index < kNumPus; ++index) ok = ok && narrow.pus[index].searched == (index < 21);
  check(ok && narrow.pus[1].ranked.size() == 10 && narrow.pus[1].ranked[0].mode == 0,
        "depth range limits the searched PUs and a root without parent takes the seed list");
}

// An 8x8 bump of 100 over mid-grey at 10 bits adds (64 * 100 + 2) >> 2 = 1600 to a full 8x8 SATD, and a
// 4x4 PU inside it (16 * 100 + 1) >> 1 = 800
void test_half_satd() {
  PicConfig cfg{};
  cfg.qp = 27;
  cfg.bd10 = true;
  cfg.width = 64;
  cfg.height = 64;
  for (int bump_x : {0, 8}) {
    Plane luma(64, 64);
    for (int y = 0; y < 64; ++y) {
      for (int x = 0; x < 64; ++x) luma.at(x, y) = uint16_t(x >= bump_x && x < bump_x + 8 && y < 8 ? 612 : 512);
    }
    const RoughCtu ctu = rough_search_picture(cfg, Tables::defaults(), luma)[0];
    const uint64_t masked = bump_x == 0 ? 1600 : 0;
    const std::string where = bump_x == 0 ? "even" : "odd";
    check(ctu.pus[0].ranked[0].mode == 0 && ctu.pus[0].ranked[0].cost == masked + 25,
          "64x64 half SATD, bump in an " + where + " block");
    check(ctu.pus[1].ranked[0].mode == 0 && ctu.pus[1].ranked[0].cost == masked + 25,
          "32x32 half SATD, bump in an " + where + " block");
    check(ctu.pus[5].ranked[0].cost == 1600 + 25, "16x16 full SATD, bump in an " + where + " block");
    if (bump_x == 8) check(ctu.pus[89].ranked[0].mode == 0 && ctu.pus[89].ranked[0].cost == 800 + 25, "4x4 SATD");
  }
}

// The chain column of the cost tables from c(2..5) = 10, 30, 66, 212, H = 4 and the chroma re-run K
void test_cost_tables() {
  bool ok = true;
  for (int log2_size = 3; log2_size <= 6; ++log2_size) {
    const int block = std::min(log2_size, 5);
    const uint32_t blocks = log2_size == 6 ? 4 : 1;
    const uint32_t rerun = log2_size >= 5 ? chain_cycles(log2_size - 1) : 0;
    for (bool split : {false, true}) {
      const uint32_t trial = split ? 4 * chain_cycles(block - 1) + kDecisionCycles : 0;
      ok = ok && unsplit_cost(log2_size, split).chain ==
                     blocks * std::max(chain_cycles(block), trial) + kDecisionCycles + rerun;
    }
    const uint32_t beats = 1u << (2 * (block - 2));
    const uint32_t chroma_beats = 1u << (2 * (log2_size - 3));
    ok = ok && fallback_cost(log2_size).chain == blocks * chain_cycles(block) + kDecisionCycles &&
         fallback_cost(log2_size).beats == blocks * beats + 2 * chroma_beats;
  }
  check(ok, "unsplit and fallback chains follow the chain costs");
  check(nxn_unsplit_cost(true).chain == std::max(chain_cycles(3) + kDecisionCycles, 4 * chain_cycles(2)) +
                                            kLoopExitCycles &&
            nxn_unsplit_cost(false).chain == 4 * chain_cycles(2) + kLoopExitCycles,
        "NxN chains");
  check(guard_fallback_floor(0) == 2184 && guard_fallback_floor(3) == 2184 && guard_fallback_floor(4) == 3080,
        "lowest GUARD_FALLBACK");
}

// PUSH refuses these limits, so the model does too
void test_guard_refusal() {
  struct Limits {
    int depth_min;
    uint32_t split;
    uint32_t fallback;
    bool legal;
  };
  const Limits cases[] = {{0, 2184, 2184, true},  {3, 0, 2183, false},    {3, 2601, 2600, false},
                          {4, 3080, 3080, true},  {4, 2600, 3079, false}, {0, 65535, 65535, true}};
  for (const Limits& limits : cases) {
    PicConfig cfg{};
    cfg.qp = 32;
    cfg.depth_min = limits.depth_min;
    cfg.guard_split = limits.split;
    cfg.guard_fallback = limits.fallback;
    bool refused = false;
    try {
      encode_and_decode(cfg, {64, 64, false, true}, pattern_values(kFlatMid, 0));
    } catch (const std::invalid_argument&) {
      refused = true;
    }
    check(refused != limits.legal, "guard limits " + std::to_string(limits.split) + " and " +
                                       std::to_string(limits.fallback) + " from depth " +
                                       std::to_string(limits.depth_min));
  }
}

struct NominalCase {
  const char* name;
  uint32_t width;
  int ctu;
  int depth_min;
  int depth_max;
  uint32_t guard_split;
  uint32_t guard_fallback;
  uint32_t chain;
  uint32_t beats;
  bool split_reached;
  bool fallback_reached;
};

// Counts depend on the CU structure alone, so mid-grey pictures serve. Worked by hand from the cost tables,
// with the rest of every CU the reserves after it plus H for each open decision above it. The rough split
// choice is off because it would narrow every CU of these flat pictures to its unsplit hypothesis.
void test_nominal_count() {
  const NominalCase cases[] = {
      // The specification's example: CUs 0 to 29 at 48 and 54, the other 34 fallbacks at 34 and 6
      {"range {3,4}", 64, 0, 3, 4, 2600, 2600, 30 * 48 + 34 * 34, 30 * 54 + 34 * 6, false, true},
      // The 64x64 CU beside its children with the split, 1288 and 2304. Each 32x32 child is admitted with
      // the split at 338 and 640, and the decision makes max(4 * 338, 1288) + 4.
      {"64x64 in {0,1}", 64, 0, 0, 1, 2600, 2600, 4 * 338 + 4, 2304 + 4 * 640, false, false},
      // Split limit 1200: the 64x64 split (1292) is refused, so 1064 and 1408. Child 0 takes the split
      // (990 and 1168), child 1 not on beats (1440), child 2 not on beats (1600), child 3 not on chain
      // (902 + 338 + 4), which gives max(338 + 3 * 282, 1064) + 4 and 1408 + 640 + 3 * 416.
      {"64x64 in {0,1}, split limit", 64, 0, 0, 1, 1200, 2600, 338 + 3 * 282 + 4, 1408 + 640 + 3 * 416, true, false},
      // 32x32 CUs beside their children, 16x16 CUs walked with theirs. CU 0 adds 338 and 640, four 16x16
      // CUs of 128 + 4 * 48 + 4 and 192 + 4 * 32, ending at max(1296, 338) + 4 = 1300 and 1920. In CU 1
      // two 16x16 CUs do the same (1948, 3200) and the other two take the fallback at 2664, ending at 2092
      // and 3248. CU 2 is admitted at 2594 without the split (2650) and all its 16x16 CUs fall back at
      // 2732, ending at max(2372, 2374) + 4 = 2378 and 3760, and CU 3 falls back at 2664.
      {"range {1,3}", 64, 0, 1, 3, 2600, 2600, 2378 + 216, 3760 + 96, true, true},
      // Right CTU of a 112x64 picture in {1,2}: 32x32 CUs at (0,0) and (0,32) beside their children, and
      // 16x16 CUs at x = 32 under forced splits. The limit 1200 refuses the split from the second 32x32
      // CU on, at 1254 or 1256 every time, so 516 and 1408 for the first 32x32, 128 and 192 for each of
      // the next two 16x16 CUs, max(772 + 4 * 70, 772 + 282) + 4 and 416 + 4 * 112 for the second 32x32,
      // and 70 and 112 for each of the last two.
      {"picture edge", 112, 1, 1, 2, 1200, 2600, 1058 + 2 * 70, 1408 + 2 * 192 + 416 + 4 * 112 + 2 * 112, true,
       false},
      // The same CTU without the split limit: 516, 256, 516 and 256 in chain, 1408, 384, 1408 and 384 in beats
      {"picture edge, no split limit", 112, 1, 1, 2, 2600, 2600, 1544, 3584, false, false},
      // Sixty-four NxN CUs of 48 and 26, each admitted at exactly 64 * 48 = 3072
      {"NxN only", 64, 0, 4, 4, 3080, 3080, 64 * 48, 64 * 26, false, false},
      // Sixteen 16x16 CUs with the split, beside their 8x8 children: max(128, 4 * 48) + 4 and 192 + 4 * 32
      {"range {2,3} without limits", 64, 0, 2, 3, 65535, 65535, 16 * 196, 16 * 320, false, false},
  };
  for (const NominalCase& test : cases) {
    PicConfig cfg{};
    cfg.qp = 32;
    cfg.depth_min = test.depth_min;
    cfg.depth_max = test.depth_max;
    cfg.guard_split = test.guard_split;
    cfg.guard_fallback = test.guard_fallback;
    cfg.rough_split = false;
    const Encoded encoded = encode_and_decode(cfg, {test.width, 64, false, true}, pattern_values(kFlatMid, 0));
    const CtuPackets& ctu = encoded.ctus[size_t(test.ctu)];
    const uint32_t nominal = std::max(test.chain, (test.beats + 1) / 2);
    const bool ok = ctu.chain_count == test.chain && ctu.beat_count == test.beats && ctu.nominal_count == nominal &&
                    ctu.guard_split_reached == test.split_reached &&
                    ctu.guard_fallback_reached == test.fallback_reached;
    if (!ok) {
      std::printf("  %s: chain %u beats %u count %u flags %d %d\n", test.name, ctu.chain_count, ctu.beat_count,
                  ctu.nominal_count, ctu.guard_split_reached, ctu.guard_fallback_reached);
    }
    check(ok, std::string("nominal count, ") + test.name);
    check(ctu.nominal_count <= test.guard_fallback, std::string("count within GUARD_FALLBACK, ") + test.name);
    check(encoded.decoded, std::string("decode path, ") + test.name);
  }
}

// Every depth range at the lowest legal limits, on noise with picture edges, stays within GUARD_FALLBACK
void test_count_bound() {
  bool ok = true;
  for (int depth_min = 0; depth_min <= 4; ++depth_min) {
    for (int depth_max = depth_min; depth_max <= 4; ++depth_max) {
      PicConfig cfg{};
      cfg.qp = 22;
      cfg.depth_min = depth_min;
      cfg.depth_max = depth_max;
      cfg.guard_fallback = guard_fallback_floor(depth_min);
      cfg.guard_split = cfg.guard_fallback / 2;
      const Encoded encoded = encode_and_decode(cfg, {120, 72, false, true}, pattern_values(kNoise, 3));
      for (const CtuPackets& ctu : encoded.ctus) {
        ok = ok && ctu.chain_count <= cfg.guard_fallback && (ctu.beat_count + 1) / 2 <= cfg.guard_fallback;
      }
      ok = ok && encoded.decoded;
    }
  }
  check(ok, "count within the lowest GUARD_FALLBACK in every depth range");
}

// The specification's example on noise: CUs 30 to 63 take the fallback, coding 2Nx2N with the first
// candidate of the store entry and the derived chroma mode
void test_guard_levels() {
  PicConfig cfg{};
  cfg.qp = 22;
  cfg.depth_min = 3;
  cfg.depth_max = 4;
  const Layout layout{64, 64, false, true};
  const Encoded encoded = encode_and_decode(cfg, layout, pattern_values(kNoise, 7));
  const CtuPackets& ctu = encoded.ctus[0];
  check(ctu.nominal_count == 2596 && ctu.beat_count == 1824 && !ctu.guard_split_reached && ctu.guard_fallback_reached,
        "noise in {3,4} ends at 2,596 with the fallback");

  const PacketRecords records = parse_records(ctu.syn);
  const RoughCtu rough = rough_search_picture(cfg, Tables::defaults(), encoded.memory.expected[kLuma])[0];
  CodingState modes(64, 64, 10);
  bool fallback_ok = records.cus.size() == 64;
  bool full_search_seen = false;
  for (size_t index = 0; fallback_ok && index < records.cus.size(); ++index) {
    const CuRecord& cu = records.cus[index];
    const int x = 8 * cu.x8;
    const int y = 8 * cu.y8;
    int first_mode = 0;
    for (int pu = 0; pu < (cu.part_nxn ? 4 : 1); ++pu) {
      const int pu_x = x + (cu.part_nxn ? 4 * (pu & 1) : 0);
      const int pu_y = y + (cu.part_nxn ? 4 * (pu >> 1) : 0);
      const LumaModeSyntax syntax{cu.pu[pu].prev_flag, cu.pu[pu].value};
      const int mode = luma_mode_from_syntax(syntax, modes.most_probable_modes(pu_x, pu_y));
      modes.set_luma_mode(pu_x, pu_y, cu.part_nxn ? 2 : 3, mode);
      if (pu == 0) first_mode = mode;
    }
    if (index < 30) {
      full_search_seen = full_search_seen || cu.part_nxn || cu.chroma_index != 4 ||
                         first_mode != rough.pus[pu_index(3, x, y)].modes[0];
    } else {
      fallback_ok = !cu.part_nxn && cu.chroma_index == 4 && first_mode == rough.pus[pu_index(3, x, y)].modes[0];
    }
  }
  check(fallback_ok, "fallback CUs code 2Nx2N with their first candidate and the derived chroma mode");
  check(full_search_seen, "admitted CUs take NxN, another candidate or another chroma mode");

  // Path records: CUs 0 to 29 searched in full with both hypotheses, the rest 2Nx2N alone
  bool paths_ok = ctu.paths.size() == records.cus.size();
  for (size_t index = 0; paths_ok && index < ctu.paths.size(); ++index) {
    const CuPath& path = ctu.paths[index];
    const bool full = index < 30;
    paths_ok = path.full_search == full && path.nxn_tried == full && path.has_2nx2n && !path.split_explored &&
               !path.tu_split_tried;
  }
  check(paths_ok, "path records follow the fallback from CU 30 on");
  check(encoded.decoded, "decode path across the fallback");
}

// Rough split choice

// The specification's example with m = 3 and own = 900, the same at m = 2, the bounds at m = 0 and 15, and
// costs past 32 bits
void test_split_choice_bounds() {
  struct Choice {
    uint64_t own;
    uint64_t kids;
    int margin;
    Narrow side;
  };
  const uint64_t large = uint64_t(1) << 40;
  const Choice cases[] = {{900, 757, 3, kNarrowSplit},
                          {900, 758, 3, kNarrowNone},
                          {900, 1068, 3, kNarrowNone},
                          {900, 1069, 3, kNarrowUnsplit},
                          {900, 799, 2, kNarrowSplit},
                          {900, 800, 2, kNarrowNone},
                          {900, 1012, 2, kNarrowNone},
                          {900, 1013, 2, kNarrowUnsplit},
                          {100, 100, 0, kNarrowNone},
                          {100, 101, 0, kNarrowUnsplit},
                          {101, 100, 0, kNarrowSplit},
                          {16, 31, 15, kNarrowNone},
                          {16, 32, 15, kNarrowUnsplit},
                          {31, 16, 15, kNarrowNone},
                          {32, 16, 15, kNarrowSplit},
                          {0, 0, 2, kNarrowNone},
                          {0, 1, 2, kNarrowUnsplit},
                          {1, 0, 2, kNarrowSplit},
                          {8 * large, 9 * large, 2, kNarrowNone},
                          {8 * large, 9 * large + 1, 2, kNarrowUnsplit},
                          {9 * large + 1, 8 * large, 2, kNarrowSplit}};
  for (const Choice& choice : cases) {
    check(rough_split_choice(choice.own, choice.kids, choice.margin) == choice.side,
          "split choice for own " + std::to_string(choice.own) + ", kids " + std::to_string(choice.kids) +
              ", margin " + std::to_string(choice.margin));
  }

  bool refused_ok = true;
  for (int margin : {-1, 0, 15, 16}) {
    PicConfig cfg{};
    cfg.qp = 32;
    cfg.split_margin = margin;
    bool refused = false;
    try {
      encode_and_decode(cfg, {64, 64, false, true}, pattern_values(kFlatMid, 0));
    } catch (const std::invalid_argument&) {
      refused = true;
    }
    refused_ok = refused_ok && refused == (margin < 0 || margin > 15);
  }
  check(refused_ok, "split margin 0 to 15 accepted, -1 and 16 refused");
}

// Flat 16x16 squares of 300 and 800 in a checkerboard
int checker_value(int, int x, int y) { return (x / 16 + y / 16) & 1 ? 800 : 300; }

// T and the choice folded again from B of every PU, one CTU. A CU whose parent has no 2Nx2N hypothesis is
// never narrowed to its unsplit side, and goes to its split only where its children explore no split. Every
// such CU held back from its split is counted by its reason (the 64x64 CU, a parent across the picture edge,
// or a parent above DEPTH_MIN). We also count those held back from their unsplit side and those that go to
// their split.
struct TreeFold {
  const PicConfig& cfg;
  const RoughCtu& ctu;
  std::array<Narrow, kPuIndexBase[3]> narrow{};
  int held_top = 0;
  int held_edge = 0;
  int held_range = 0;
  int held_unsplit = 0;
  int shallowest_split = 0;

  uint64_t tree(int x, int y, int depth, bool parent_inside, bool parent_whole) {
    const int size = 64 >> depth;
    const int left = 64 * ctu.ctu_x + x;
    const int top = 64 * ctu.ctu_y + y;
    if (left >= int(cfg.width) || top >= int(cfg.height)) return 0;
    const bool inside = left + size <= int(cfg.width) && top + size <= int(cfg.height);
    const bool split = !inside || (depth < 3 && (depth < cfg.depth_min || depth < cfg.depth_max));
    const bool whole = depth >= cfg.depth_min;
    uint64_t kids = 0;
    if (split) {
      for (int k = 0; k < 4; ++k) {
        kids += tree(x + size / 2 * (k & 1), y + size / 2 * (k >> 1), depth + 1, inside, inside && whole);
      }
    }
    if (!inside) return 0;

    const uint64_t own = whole ? ctu.pus[pu_index(depth, x, y)].best_cost : 0;
    if (depth == 3 && cfg.depth_max == 4) {
      uint64_t parts = 0;
      for (int k = 0; k < 4; ++k) parts += ctu.pus[pu_index(4, x + 4 * (k & 1), y + 4 * (k >> 1))].best_cost;
      return whole ? std::min(own, parts) : parts;
    }
    if (!split) return own;
    if (!whole) return kids;

    // Children of an inside CU are inside too
    const int child = depth + 1;
    const bool kids_split = child < 3 && (child < cfg.depth_min || child < cfg.depth_max);
    const uint64_t margin = 16 + uint64_t(cfg.split_margin);
    Narrow& side = narrow[pu_index(depth, x, y)];
    side = 16 * kids > margin * own ? kNarrowUnsplit : 16 * own > margin * kids ? kNarrowSplit : kNarrowNone;
    if (parent_whole) return std::min(own, kids);

    held_unsplit += side == kNarrowUnsplit;
    if (side == kNarrowSplit && kids_split) {
      held_top += depth == 0;
      held_edge += depth > 0 && !parent_inside;
      held_range += depth > 0 && parent_inside;
    }
    if (side == kNarrowUnsplit || kids_split) side = kNarrowNone;
    shallowest_split += side == kNarrowSplit;
    return std::min(own, kids);
  }
};

// Every depth range and three margins on content with picture edges, against the fold above. The choice
// changes no rough list, and with ROUGH_SPLIT clear no CU is narrowed. The pictures hold CUs below no 2Nx2N
// hypothesis that are kept from their split for each reason, kept from their unsplit side, and narrowed to
// their split, so the model must apply the parent rule where the fold does.
void test_split_choice_fold() {
  const Tables tables = Tables::defaults();
  const SampleValue pictures[] = {pattern_values(kNoise, 5), pattern_values(kGradient, 0), checker_value};
  bool costs_ok = true;
  bool fold_ok = true;
  bool off_ok = true;
  bool both_sides_seen[3] = {false, false, false};
  int held_top = 0;
  int held_edge = 0;
  int held_range = 0;
  int held_unsplit = 0;
  int shallowest_split = 0;
  for (const SampleValue& value : pictures) {
    for (int depth_min = 0; depth_min <= 4; ++depth_min) {
      for (int depth_max = depth_min; depth_max <= 4; ++depth_max) {
        for (int margin : {0, 2, 15}) {
          PicConfig cfg{};
          cfg.qp = 30;
          cfg.depth_min = depth_min;
          cfg.depth_max = depth_max;
          cfg.split_margin = margin;
          const Memory memory = build_memory({208, 112, false, true}, value, cfg);
          const std::vector<RoughCtu> ctus = rough_search_picture(cfg, tables, memory.expected[kLuma]);
          PicConfig off = cfg;
          off.rough_split = false;
          const std::vector<RoughCtu> plain = rough_search_picture(off, tables, memory.expected[kLuma]);
          for (size_t index = 0; index < ctus.size(); ++index) {
            const RoughCtu& ctu = ctus[index];
            for (const RoughPu& pu : ctu.pus) {
              const uint64_t expected = pu.searched ? pu.ranked.front().cost << (pu.size >= 32 ? 1 : 0) : 0;
              costs_ok = costs_ok && pu.best_cost == expected;
            }
            TreeFold fold{cfg, ctu};
            fold.tree(0, 0, 0, false, false);
            fold_ok = fold_ok && fold.narrow == ctu.narrow;
            held_top += fold.held_top;
            held_edge += fold.held_edge;
            held_range += fold.held_range;
            held_unsplit += fold.held_unsplit;
            shallowest_split += fold.shallowest_split;
            for (Narrow side : ctu.narrow) both_sides_seen[side] = true;
            for (Narrow side : plain[index].narrow) off_ok = off_ok && side == kNarrowNone;
            for (int pu = 0; pu < kNumPus; ++pu) off_ok = off_ok && plain[index].pus[pu].modes == ctu.pus[pu].modes;
          }
        }
      }
    }
  }
  check(costs_ok, "B is the first Jrmd, doubled at 64x64 and 32x32");
  check(fold_ok, "narrowing follows the rough tree costs");
  check(both_sides_seen[kNarrowNone] && both_sides_seen[kNarrowUnsplit] && both_sides_seen[kNarrowSplit],
        "every choice occurs in the fold test");
  check(held_top > 0 && held_edge > 0 && held_range > 0,
        "the fold test keeps both sides for a 64x64 CU, a CU below the edge and one below DEPTH_MIN");
  check(held_unsplit > 0 && shallowest_split > 0,
        "the fold test keeps CUs below no 2Nx2N hypothesis from their unsplit side and narrows some to the split");
  check(off_ok, "ROUGH_SPLIT clear narrows nothing and leaves the lists alone");
}

// Flat mid-grey at QP 27 and 10 bits: every PU's B is planar's mode cost of 25 (test_rough_flat_tie),
// doubled to 50 at 64x64 and 32x32. An 8x8 CU folds to min(25, 4 * 25) = 25, so each 16x16 CU is narrowed
// to its unsplit hypothesis at the reset margin of 3 (16 * 100 > 19 * 25), as is each 32x32 CU
// (16 * 100 > 19 * 50). The 64x64 CU's costs point the same way (16 * 200 > 19 * 50), but it has no parent
// and keeps both sides.
//
// At the reset limits of 2600 the 64x64 CU runs beside its four 32x32 CUs, whose reserves are their own
// fallbacks of 216 and 96. Its full search is admitted at max(1064, 864) + 4 = 1068 and 1408 + 384 = 1792
// beats, the transform split at max(1288, 864) + 4 = 1292 and 2304 + 384 = 2688, and it records P = 1288.
// 32x32 CU i explores no split and takes the transform split at 338 * (i + 1) + 216 * (3 - i) + 4, at most
// 1356, and 2304 + 640 * (i + 1) + 96 * (3 - i) beats, at most 4864. The children end at 4 * 338 = 1352,
// so the CTU ends at max(1352, 1288) + 4 = 1356 and 4864, and the 64x64 CU wins on its own.
void test_split_choice_flat() {
  PicConfig cfg{};
  cfg.qp = 27;
  const Encoded encoded = encode_and_decode(cfg, {64, 64, false, true}, pattern_values(kFlatMid, 0));
  const RoughCtu rough = rough_search_picture(cfg, Tables::defaults(), encoded.memory.expected[kLuma])[0];
  bool costs_ok = true;
  for (int index = 0; index < kNumPus; ++index) {
    costs_ok = costs_ok && rough.pus[index].best_cost == (index < kPuIndexBase[2] ? 50u : 25u);
  }
  check(costs_ok, "B of flat PUs");
  bool unsplit = rough.narrow[0] == kNarrowNone && rough_split_choice(50, 200, 3) == kNarrowUnsplit;
  for (int index = 1; index < kPuIndexBase[3]; ++index) unsplit = unsplit && rough.narrow[index] == kNarrowUnsplit;
  check(unsplit, "flat 64x64 CU keeps both sides, the CUs below it their unsplit hypotheses alone");

  const CtuPackets& ctu = encoded.ctus[0];
  const PacketRecords records = parse_records(ctu.syn);
  const bool one_cu = records.cus.size() == 1 && records.cus[0].log2_size == 6 && ctu.paths.size() == 1 &&
                      ctu.paths[0].full_search && ctu.paths[0].tu_split_tried && ctu.paths[0].split_explored;
  check(one_cu && ctu.chain_count == 1356 && ctu.beat_count == 4864 && ctu.nominal_count == 2432 &&
            !ctu.guard_split_reached && !ctu.guard_fallback_reached,
        "flat CTU coded as one 64x64 CU at 1356 and 4864");
  check(encoded.decoded, "decode path of the flat CTU");
}

// Syntax and reconstruction packets of a picture in one number
uint64_t packet_digest(const std::vector<CtuPackets>& ctus) {
  uint64_t hash = 14695981039346656037ull;
  auto mix = [&](uint64_t word) {
    for (int byte = 0; byte < 8; ++byte) {
      hash ^= (word >> (8 * byte)) & 0xFF;
      hash *= 1099511628211ull;
    }
  };
  for (const CtuPackets& ctu : ctus) {
    for (const Beat& beat : ctu.syn) mix(beat.data ^ (uint64_t(beat.last) << 63));
    for (const Beat& beat : ctu.rec) mix(beat.data);
  }
  return hash;
}

// Depth and top-left corner in the CTU of the CU whose 2Nx2N PU has this index, for depths 0 to 2
struct CuPlace {
  int depth;
  int x;
  int y;
};

CuPlace cu_place(int index) {
  CuPlace place{0, 0, 0};
  while (place.depth < 2 && index >= kPuIndexBase[place.depth + 1]) ++place.depth;
  const int z = index - kPuIndexBase[place.depth];
  for (int bit = 0; bit < place.depth; ++bit) {
    place.x |= ((z >> (2 * bit)) & 1) << bit;
    place.y |= ((z >> (2 * bit + 1)) & 1) << bit;
  }
  place.x *= 64 >> place.depth;
  place.y *= 64 >> place.depth;
  return place;
}

// Checkerboard CTU in {1,3}, or {0,3}, with both limits at the same value, its rough split choice and its walk
struct CheckerWalk {
  Encoded encoded;
  RoughCtu rough;
};

CheckerWalk checker_walk(uint32_t limit, bool rough_split, const SampleValue& value = checker_value,
                         int depth_min = 1) {
  PicConfig cfg{};
  cfg.qp = 30;
  cfg.depth_min = depth_min;
  cfg.depth_max = 3;
  cfg.guard_split = limit;
  cfg.guard_fallback = limit;
  cfg.rough_split = rough_split;
  CheckerWalk walk;
  walk.encoded = encode_and_decode(cfg, {64, 64, false, true}, value);
  walk.rough = rough_search_picture(cfg, Tables::defaults(), walk.encoded.memory.expected[kLuma])[0];
  return walk;
}

bool split_alone_at(const CtuPackets& ctu, int first, int last) {
  std::array<bool, kPuIndexBase[3]> expected{};
  for (int index = first; index <= last; ++index) expected[size_t(index)] = true;
  return ctu.split_alone == expected;
}

// The first count CU records are the first count 8x8 CUs of the CTU: each opens the splits above it that
// start at its position, every one was admitted, and the first split_tries tried the transform split
bool eight_by_eight_records(const CtuPackets& ctu, int count, int split_tries) {
  const PacketRecords records = parse_records(ctu.syn);
  if (int(records.cus.size()) < count || ctu.paths.size() != records.cus.size()) return false;
  for (int k = 0; k < count; ++k) {
    const int x = 32 * ((k >> 4) & 1) + 16 * ((k >> 2) & 1) + 8 * (k & 1);
    const int y = 32 * (k >> 5) + 16 * ((k >> 3) & 1) + 8 * ((k >> 1) & 1);
    const size_t opened = k == 0 ? 3 : k % 16 == 0 ? 2 : k % 4 == 0 ? 1 : 0;
    const CuRecord& cu = records.cus[size_t(k)];
    const CuPath& path = ctu.paths[size_t(k)];
    if (cu.log2_size != 3 || 8 * cu.x8 != x || 8 * cu.y8 != y || cu.split_flags != std::vector<bool>(opened, true) ||
        !path.full_search || path.tu_split_tried != (k < split_tries) || path.split_explored || !path.has_2nx2n) {
      return false;
    }
  }
  return true;
}

// Record index of the CTU is the 32x32 CU at (x, y), coded by its fallback with its split flag 0
bool fallback_record(const CtuPackets& ctu, size_t index, int x, int y) {
  const PacketRecords records = parse_records(ctu.syn);
  if (index >= records.cus.size() || ctu.paths.size() != records.cus.size()) return false;
  const CuRecord& cu = records.cus[index];
  const CuPath& path = ctu.paths[index];
  return cu.log2_size == 5 && 8 * cu.x8 == x && 8 * cu.y8 == y && cu.split_flags == std::vector<bool>{false} &&
         !cu.part_nxn && cu.chroma_index == 4 && !path.full_search && !path.split_explored && !path.tu_split_tried;
}

// Rough tree cost of an inside CU of depth 1 to 3 whose CUs all have a 2Nx2N hypothesis, with or without
// NxN hypotheses at 8x8
uint64_t rough_tree(const RoughCtu& rough, int x, int y, int depth, bool nxn) {
  const int half = 32 >> depth;
  const int parts = depth == 3 ? 4 : half;
  uint64_t kids = depth == 3 && !nxn ? UINT64_MAX : 0;
  for (int k = 0; k < 4 && kids != UINT64_MAX; ++k) {
    const int child_x = x + parts * (k & 1);
    const int child_y = y + parts * (k >> 1);
    kids += depth == 3 ? rough.pus[pu_index(4, child_x, child_y)].best_cost
                       : rough_tree(rough, child_x, child_y, depth + 1, nxn);
  }
  return std::min(rough.pus[pu_index(depth, x, y)].best_cost, kids);
}

// The checkerboard in {1,3} has no 64x64 hypothesis and its 16x16 CUs explore their split, so its 32x32 CUs
// keep both sides, although their children read far cheaper. Its 16x16 CUs are narrowed to their split. The
// reserves are 34 and 6 for an 8x8 CU, 136 and 24 for a 16x16 CU, and 216 and 96 for a 32x32 CU, whose own
// fallback it is. The beats never bind here.
//
// Each 32x32 CU runs beside its children and tries its full search at max(282, 4 * 136) + 4 = 548 in chain,
// the same with the transform split (338), against a rest of 216 for each 32x32 CU after it. Its 16x16 CUs
// take their split alone and add nothing, and its 8x8 CU i tries the transform split at
// N + 48 + rest + 4 + 34 * (15 - i). 32x32 CU 0 is admitted at 548 + 648 = 1196, its 8x8 CUs all take the
// transform split (at most 1420), and it ends at max(16 * 48, 338) + 4 = 772. CU 1 is admitted at
// 772 + 548 + 432 = 1752, its 8x8 CUs take the transform split at 1766 + 14 * i, and it ends at 1544. CU 2
// is admitted at 1544 + 548 + 216 = 2308, its 8x8 CUs take the transform split at 2322 + 14 * i, and it
// ends at 2316. CU 3 is refused at 2316 + 548 = 2864 and takes the fallback at 216 and 96. The CTU ends at
// 2316 + 216 = 2532 and 3 * (640 + 16 * 32) + 96 = 3552 with the fallback flag set. Without the choice the
// structure is that of the mid-grey case of range {1,3}, which ends at 2594 and 3856.
void test_split_choice_walk() {
  const CheckerWalk off = checker_walk(2600, false);
  check(off.encoded.ctus[0].chain_count == 2594 && off.encoded.ctus[0].beat_count == 3856 &&
            off.encoded.ctus[0].guard_split_reached && off.encoded.ctus[0].guard_fallback_reached,
        "checkerboard in {1,3} without the choice counts as mid-grey");

  const CheckerWalk walk = checker_walk(2600, true);
  const CtuPackets& ctu = walk.encoded.ctus[0];
  bool held = walk.rough.narrow[0] == kNarrowNone;
  for (int index = 1; index < kPuIndexBase[2]; ++index) {
    const CuPlace cu = cu_place(index);
    uint64_t kids = 0;
    for (int k = 0; k < 4; ++k) kids += rough_tree(walk.rough, cu.x + 16 * (k & 1), cu.y + 16 * (k >> 1), 2, false);
    held = held && walk.rough.narrow[index] == kNarrowNone &&
           rough_split_choice(walk.rough.pus[index].best_cost, kids, 3) == kNarrowSplit;
  }
  bool split = true;
  for (int index = kPuIndexBase[2]; index < kPuIndexBase[3]; ++index) {
    split = split && walk.rough.narrow[index] == kNarrowSplit;
  }
  check(held, "checkerboard in {1,3}: 32x32 CUs below no 2Nx2N hypothesis never narrowed to the split");
  check(split, "checkerboard in {1,3}: 16x16 CUs narrowed to the split");
  check(split_alone_at(ctu, kPuIndexBase[2], kPuIndexBase[2] + 11),
        "checkerboard in {1,3}: the 16x16 CUs of the first three 32x32 CUs take their split alone");
  check(ctu.chain_count == 2532 && ctu.beat_count == 3552 && ctu.nominal_count == 2532 && !ctu.guard_split_reached &&
            ctu.guard_fallback_reached,
        "checkerboard in {1,3} ends at 2532 and 3552");
  check(eight_by_eight_records(ctu, 48, 48) && fallback_record(ctu, 48, 32, 32) &&
            parse_records(ctu.syn).cus.size() == 49,
        "checkerboard in {1,3}: 48 8x8 CU records with the transform split, then the last 32x32 CU's fallback");
  check(walk.encoded.decoded, "decode path, checkerboard in {1,3}");
}

// A CU narrowed to its split takes its split alone without an admission, so it adds nothing and sets no
// flag. At both limits 2900 the checkerboard's walk follows the one above up to 32x32 CU 3, which is now
// admitted at 2864 and records P = 2316 + 338 = 2654. Its 8x8 CUs 0 and 1 take the transform split at
// 2878 and 2892, and the others are refused it at 2906 and fit without it at 2892. The CTU ends at
// 2316 + 2 * 48 + 14 * 34 + 4 = 2892 and 4 * 640 + 50 * 32 + 14 * 28 = 4552, with the split flag alone.
// Had the 16x16 CUs of CU 3 tried their full search, which would not run beside their children, at
// 70 + 136 + 4 = 210, the first would have been refused at 2316 + 210 + 4 + 3 * 136 = 2938. Without limits
// each 32x32 CU records P = N + 338, its 8x8 CUs add 16 * 48 and it ends 772 after it started, so the CTU
// ends at 4 * 772 = 3088 and 4 * (640 + 16 * 32) = 4608. With ROUGH_SPLIT clear the 16x16 CUs keep their
// unsplit side, and the same CTU ends at 4 * (max(338, 4 * 324) + 4) = 5200 and 4 * (640 + 4 * 320) = 7680.
void test_split_alone_at_once() {
  const CheckerWalk near = checker_walk(2900, true);
  const CtuPackets& tight = near.encoded.ctus[0];
  check(split_alone_at(tight, kPuIndexBase[2], kPuIndexBase[3] - 1) && !tight.guard_fallback_reached,
        "16x16 CUs narrowed to the split take it alone where their full search would be refused");
  check(tight.chain_count == 2892 && tight.beat_count == 4552 && tight.nominal_count == 2892 &&
            tight.guard_split_reached,
        "checkerboard in {1,3} at limits 2900 ends at 2892 and 4552");
  check(eight_by_eight_records(tight, 64, 50) && near.encoded.decoded,
        "checkerboard in {1,3} at limits 2900: 8x8 CU records, the first 50 with the transform split");

  const CheckerWalk walk = checker_walk(65535, true);
  const CtuPackets& ctu = walk.encoded.ctus[0];
  check(split_alone_at(ctu, kPuIndexBase[2], kPuIndexBase[3] - 1) && !ctu.guard_fallback_reached,
        "16x16 CUs narrowed to the split take it alone without limits");
  check(ctu.chain_count == 3088 && ctu.beat_count == 4608 && ctu.nominal_count == 3088 && !ctu.guard_split_reached,
        "checkerboard in {1,3} without limits ends at 3088 and 4608");
  check(eight_by_eight_records(ctu, 64, 64) && walk.encoded.decoded,
        "checkerboard in {1,3} without limits: 8x8 CU records with the transform split");

  const CtuPackets off = checker_walk(65535, false).encoded.ctus[0];
  check(off.chain_count == 5200 && off.beat_count == 7680 && !off.guard_split_reached && !off.guard_fallback_reached,
        "checkerboard in {1,3} without limits or the choice ends at 5200 and 7680");
}

// The specification's stripes, 60 degrees with a period of 8 samples and 200 around mid-grey in 10-bit luma,
// at QP 27 and the reset settings. The children's rough cost is below the 64x64 CU's own, which keeps both
// sides because its children explore their split, and every 32x32 and 16x16 CU is narrowed to its split. The
// reserve is 64 * 34 = 2176 in chain and 64 * 6 = 384 in beats. The 64x64 CU runs beside its children and
// is admitted at max(1064, 2176) + 4 = 2180, with the transform split at the same chain and
// 2304 + 384 = 2688 beats, and records P = 1288. Its 32x32 and 16x16 CUs take their split alone. 8x8 CU i
// costs 48 and 54 with both hypotheses and is admitted while 48 * i + 48 + 4 + 34 * (63 - i) <= 2600, which
// holds up to i = 29. CUs 30 to 63 take the fallback at 2614, so the children end at
// 30 * 48 + 34 * 34 = 2596 and the CTU at max(2596, 1288) + 4 = 2600 and 2304 + 30 * 54 + 34 * 6 = 4128.
// The 64x64 CU then wins against its split, as the specification says.
int stripes_value(int component, int x, int y) {
  if (component != kLuma) return 512;
  return int(std::lround(512 + 200 * std::sin(2 * M_PI * (x * 0.5 + y * std::sqrt(3.0) / 2) / 8)));
}

void test_split_kept_beside() {
  PicConfig cfg{};
  cfg.qp = 27;
  const Encoded encoded = encode_and_decode(cfg, {64, 64, false, true}, stripes_value);
  const RoughCtu rough = rough_search_picture(cfg, Tables::defaults(), encoded.memory.expected[kLuma])[0];
  const CtuPackets& ctu = encoded.ctus[0];
  uint64_t kids = 0;
  for (int index = 1; index < kPuIndexBase[2]; ++index) {
    const CuPlace cu = cu_place(index);
    kids += rough_tree(rough, cu.x, cu.y, 1, true);
  }
  bool all_split = rough.narrow[0] == kNarrowNone && rough_split_choice(rough.pus[0].best_cost, kids, 3) == kNarrowSplit;
  for (int index = 1; index < kPuIndexBase[3]; ++index) all_split = all_split && rough.narrow[index] == kNarrowSplit;
  check(all_split, "stripes: the 64x64 CU kept from its split, every CU of depth 1 and 2 narrowed to it");
  check(split_alone_at(ctu, 1, kPuIndexBase[3] - 1), "stripes: the 32x32 and 16x16 CUs take their split alone");
  check(ctu.chain_count == 2600 && ctu.beat_count == 4128 && ctu.nominal_count == 2600 && !ctu.guard_split_reached &&
            ctu.guard_fallback_reached,
        "stripes end at 2600 and 4128");

  const PacketRecords records = parse_records(ctu.syn);
  check(records.cus.size() == 1 && records.cus[0].log2_size == 6 && ctu.paths[0].full_search &&
            ctu.paths[0].split_explored && ctu.paths[0].tu_split_tried && encoded.decoded,
        "the 64x64 CU searches both sides and wins");
}

// The last 32x32 CU of a 64x64 checkerboard continues the squares above it as two columns, so vertical
// prediction fits it whole and the choice narrows it to its unsplit side where its parent has a 2Nx2N
// hypothesis
int checker_columns(int component, int x, int y) {
  const int half = component == kLuma ? 32 : 16;
  if (x < half || y < half) return checker_value(component, x, y);
  return x < half + half / 2 ? 800 : 300;
}

// A refused CU takes the fallback whatever its choice. At both limits 2340 the checkerboard's walk follows
// test_split_choice_walk up to 32x32 CU 2, admitted at 2308. Its 8x8 CUs 0 and 1 take the transform split at
// 2322 and 2336, and the others are refused it at 2350 and fit without it at 2336, so CU 2 ends at
// 1544 + 2 * 48 + 14 * 34 + 4 = 2120. CU 3, with both sides, is refused at 2120 + 548 = 2668 and takes the
// fallback. The CTU ends at 2336 and 3 * 640 + 34 * 32 + 14 * 28 + 96 = 3496 with both flags.
//
// In {1,3} the columns picture keeps the last 32x32 CU with both sides, as its parent has no 2Nx2N
// hypothesis. Its walk is that of the checkerboard up to CU 3, whose reserve is the same 216 and 96. The full
// search of CU 3 costs at least max(282, 4 * 70) + 4 = 286 whatever its children's choice, so it is refused
// at 2406 or more and the CTU ends as the checkerboard's.
//
// In {0,3} the 64x64 CU keeps both sides, its first three 32x32 CUs and their
// 16x16 CUs are narrowed to their split, and the last 32x32 CU to its unsplit side. The reserves are 48 8x8
// CUs at 34 and 6, then 216 and 96. The 64x64 CU runs beside its children at max(1288, 3 * 544 + 216) + 4 =
// 1852 with the transform split and records P = 1288 and M = 2304. 8x8 CU i takes the transform split at
// 14 * i + 1866 up to i = 33, and the others are refused it at 2342 and fit without it at 2328, so the 8x8
// CUs end at 34 * 48 + 14 * 34 = 2108. The last 32x32 CU is refused at 2108 + 282 + 4 = 2394 and takes the
// fallback. The CTU ends at max(2324, 1288) + 4 = 2328 and 2304 + 34 * 32 + 14 * 28 + 96 = 3880.
void test_refused_fallback() {
  struct Refused {
    const char* name;
    SampleValue value;
    int depth_min;
    Narrow side;
    int first_split_alone;
    uint32_t chain;
    uint32_t beats;
  };
  const Refused cases[] = {{"both sides", checker_value, 1, kNarrowNone, kPuIndexBase[2], 2336, 3496},
                           {"narrowed to its unsplit side", checker_columns, 0, kNarrowUnsplit, 1, 2328, 3880},
                           {"of the columns with both sides in {1,3}", checker_columns, 1, kNarrowNone,
                            kPuIndexBase[2], 2336, 3496}};
  for (const Refused& refused : cases) {
    const CheckerWalk walk = checker_walk(2340, true, refused.value, refused.depth_min);
    const CtuPackets& ctu = walk.encoded.ctus[0];
    const std::string name = std::string("limits 2340, last 32x32 CU ") + refused.name;
    std::array<bool, kPuIndexBase[3]> split_alone{};
    for (int index = refused.first_split_alone; index < kPuIndexBase[3]; ++index) {
      split_alone[size_t(index)] = index < 4 || (index >= kPuIndexBase[2] && index < kPuIndexBase[2] + 12);
    }
    check(walk.rough.narrow[4] == refused.side && ctu.split_alone == split_alone, name + ": choice and split alone");
    check(ctu.chain_count == refused.chain && ctu.beat_count == refused.beats && ctu.nominal_count == refused.chain &&
              ctu.guard_split_reached && ctu.guard_fallback_reached,
          name + ": ends at " + std::to_string(refused.chain) + " and " + std::to_string(refused.beats));
    check(eight_by_eight_records(ctu, 48, 34) && fallback_record(ctu, 48, 32, 32) &&
              parse_records(ctu.syn).cus.size() == 49 && walk.encoded.decoded,
          name + ": coded by its fallback");
  }
}

// Flat 8x8 squares of 300 and 800 in a checkerboard, and horizontal stripes with a period of 8 rows
int fine_checker_value(int, int x, int y) { return (x / 8 + y / 8) & 1 ? 800 : 300; }

int rows_value(int component, int, int y) {
  if (component != kLuma) return 512;
  return int(std::lround(512 + 200 * std::sin(M_PI * y / 4)));
}

// Ranges of two adjacent depths, where the shallowest CUs can go to their split but never to their unsplit
// side alone. Flat mid-grey in {0,1} points the 64x64 CU to its unsplit side (16 * 4 * 50 > 19 * 50), but
// it keeps both sides. Its 32x32 CUs explore no split, as in test_split_choice_flat, so the walk is the same
// and the CTU ends at 1356 and 4864 with one 64x64 CU. In the fine checkerboard the 32x32 CUs read well
// below the 64x64 CU, so it is narrowed to its split and takes it alone. Each 32x32 CU is then admitted with
// the transform split at 338 against a rest of 216 for each CU after it, so the CTU ends at 4 * 338 = 1352
// and 4 * 640 = 2560 with four 32x32 CU records.
//
// The specification's 32x32 CU with DEPTH_MIN = 1 and DEPTH_MAX = 2 is that of the horizontal stripes. The
// 64x64 CU has no hypothesis and the 16x16 CUs explore no split, so each 32x32 CU is held against the sum of
// B over its four 16x16 CUs. The first three are narrowed to their split. The last one's costs point to its
// unsplit side, so it keeps both sides and its reserve is its fallback of 216 and 96. Every 16x16 CU of the
// first three is admitted with the transform split at 128 and 192 against a rest of at most
// 3 * 70 + 2 * 280 + 216 = 986 and 3 * 24 + 3 * 96 = 360, which gives 1536 and 2304. The last 32x32 CU runs
// beside its children. Its full search is admitted at 1536 + max(282, 280) + 4 = 1822 and the transform
// split at 1536 + 342 = 1878 and 2304 + 640 + 96 = 3040 beats, and it records P = 1536 + 338 = 1874. Its
// 16x16 CU j takes the transform split at 1536 + 128 * (j + 1) + 70 * (3 - j) + 4, at most 2052. The
// children end at 1536 + 4 * 128 = 2048, so the CTU ends at max(2048, 1874) + 4 = 2052 and
// 2304 + 640 + 4 * 192 = 3712. The 32x32 CU then wins against its split.
//
// In {1,3} the 32x32 CUs explore a split whose children explore theirs, so they keep both sides wherever
// their costs point. The columns picture shows it with its last 32x32 CU, whose costs point to the unsplit
// side. At both limits 2600 the walk follows test_split_choice_walk, where CU 3 also keeps both sides and
// takes the fallback. Its full search costs at least 286 and is refused at 2316 + 286 = 2602 or more, so the
// CTU ends at 2532 and 3552 with the fallback flag.
void test_split_choice_two_depths() {
  struct Range {
    const char* name;
    SampleValue value;
    int depth_min;
    int depth_max;
  };
  const Range ranges[] = {{"flat in {0,1}", pattern_values(kFlatMid, 0), 0, 1},
                          {"fine checkerboard in {0,1}", fine_checker_value, 0, 1},
                          {"stripes in {1,2}", rows_value, 1, 2}};
  std::vector<Encoded> encoded;
  std::vector<RoughCtu> rough;
  for (const Range& range : ranges) {
    PicConfig cfg{};
    cfg.qp = 27;
    cfg.depth_min = range.depth_min;
    cfg.depth_max = range.depth_max;
    encoded.push_back(encode_and_decode(cfg, {64, 64, false, true}, range.value));
    rough.push_back(rough_search_picture(cfg, Tables::defaults(), encoded.back().memory.expected[kLuma])[0]);
    check(encoded.back().decoded, std::string("decode path, ") + range.name);
  }

  // Flat 64x64 CU with both sides
  const CtuPackets& flat = encoded[0].ctus[0];
  const PacketRecords flat_records = parse_records(flat.syn);
  uint64_t flat_kids = 0;
  for (int index = 1; index < kPuIndexBase[2]; ++index) flat_kids += rough[0].pus[index].best_cost;
  check(rough[0].pus[0].best_cost == 50 && flat_kids == 200 && rough[0].narrow[0] == kNarrowNone,
        "flat in {0,1}: 64x64 CU keeps both sides although its costs point to its unsplit hypothesis");
  check(flat_records.cus.size() == 1 && flat_records.cus[0].log2_size == 6 && flat.paths.size() == 1 &&
            flat.paths[0].full_search && flat.paths[0].tu_split_tried && flat.paths[0].split_explored &&
            flat.chain_count == 1356 && flat.beat_count == 4864 && flat.nominal_count == 2432 &&
            !flat.guard_split_reached && !flat.guard_fallback_reached,
        "flat in {0,1}: one 64x64 CU at 1356 and 4864");

  // Fine checkerboard 64x64 CU narrowed to its split
  const CtuPackets& checker = encoded[1].ctus[0];
  const PacketRecords checker_records = parse_records(checker.syn);
  uint64_t kids = 0;
  for (int index = 1; index < kPuIndexBase[2]; ++index) kids += rough[1].pus[index].best_cost;
  check(16 * rough[1].pus[0].best_cost > 19 * kids && rough[1].narrow[0] == kNarrowSplit &&
            split_alone_at(checker, 0, 0),
        "fine checkerboard in {0,1}: 64x64 CU narrowed to its split and takes it alone");
  bool quarters = checker_records.cus.size() == 4 && checker.paths.size() == 4;
  for (size_t k = 0; quarters && k < 4; ++k) {
    quarters = checker_records.cus[k].log2_size == 5 && checker.paths[k].full_search &&
               checker.paths[k].tu_split_tried && !checker.paths[k].split_explored;
  }
  check(quarters && checker.chain_count == 1352 && checker.beat_count == 2560 && checker.nominal_count == 1352 &&
            !checker.guard_split_reached && !checker.guard_fallback_reached,
        "fine checkerboard in {0,1}: four 32x32 CUs at 1352 and 2560");

  // 32x32 CUs in {1,2} to the split or with both sides
  const CtuPackets& rows = encoded[2].ctus[0];
  const PacketRecords row_records = parse_records(rows.syn);
  bool sides = true;
  for (int index = 1; index < kPuIndexBase[2]; ++index) {
    const CuPlace cu = cu_place(index);
    uint64_t sum = 0;
    for (int k = 0; k < 4; ++k) sum += rough[2].pus[pu_index(2, cu.x + 16 * (k & 1), cu.y + 16 * (k >> 1))].best_cost;
    const uint64_t own = rough[2].pus[index].best_cost;
    sides = sides && (index < 4 ? 16 * own > 19 * sum && rough[2].narrow[index] == kNarrowSplit
                                : 16 * sum > 19 * own && rough[2].narrow[index] == kNarrowNone);
  }
  check(sides && split_alone_at(rows, 1, 3),
        "stripes in {1,2}: three 32x32 CUs narrowed to their split, the last kept with both sides");
  bool records_ok = row_records.cus.size() == 13 && rows.paths.size() == 13;
  for (size_t k = 0; records_ok && k < 13; ++k) {
    records_ok = row_records.cus[k].log2_size == (k < 12 ? 4 : 5) && rows.paths[k].full_search &&
                 rows.paths[k].tu_split_tried && rows.paths[k].split_explored == (k == 12);
  }
  check(records_ok && rows.chain_count == 2052 && rows.beat_count == 3712 && rows.nominal_count == 2052 &&
            !rows.guard_split_reached && !rows.guard_fallback_reached,
        "stripes in {1,2}: twelve 16x16 CUs, then the last 32x32 CU won against its split, at 2052 and 3712");

  // The same 32x32 CUs in {1,3}
  const CheckerWalk wide = checker_walk(2600, true, checker_columns);
  const CtuPackets& ctu = wide.encoded.ctus[0];
  bool held = true;
  for (int index = 1; index < kPuIndexBase[2]; ++index) {
    const CuPlace cu = cu_place(index);
    uint64_t sum = 0;
    for (int k = 0; k < 4; ++k) sum += rough_tree(wide.rough, cu.x + 16 * (k & 1), cu.y + 16 * (k >> 1), 2, false);
    const uint64_t own = wide.rough.pus[index].best_cost;
    held = held && wide.rough.narrow[index] == kNarrowNone && (index < 4 ? 16 * own > 19 * sum : 16 * sum > 19 * own);
  }
  check(held && split_alone_at(ctu, kPuIndexBase[2], kPuIndexBase[2] + 11),
        "columns in {1,3}: every 32x32 CU keeps both sides, whichever side its costs point to");
  check(eight_by_eight_records(ctu, 48, 48) && fallback_record(ctu, 48, 32, 32) &&
            parse_records(ctu.syn).cus.size() == 49 && wide.encoded.decoded,
        "columns in {1,3}: 48 8x8 CU records, then the columns CU by its fallback");
  check(ctu.chain_count == 2532 && ctu.beat_count == 3552 && ctu.nominal_count == 2532 && !ctu.guard_split_reached &&
            ctu.guard_fallback_reached,
        "columns in {1,3} at limits 2600 ends at 2532 and 3552");
}

// At the lowest GUARD_FALLBACK, 2184 with the split limit the same, 32x32 CUs 0 and 1 are admitted as in
// test_split_choice_walk, with every 8x8 CU taking the transform split (at most 1976), and end at 1544.
// CU 2 is refused at 1544 + 548 + 216 = 2308 and CU 3 at 1760 + 548 = 2308, and both take the fallback. The
// CTU ends at 1544 + 2 * 216 = 1976 and 2 * (640 + 16 * 32) + 2 * 96 = 2496. The full search of CU 2 holds
// the reserves of its 16x16 CUs narrowed to their split, 4 * 136. Had they reserved their own fallback of
// 70, it would have cost max(282, 280) + 4 = 286 and been admitted at 1544 + 286 + 216 = 2046.
void test_split_choice_floor() {
  const CheckerWalk walk = checker_walk(2184, true);
  const CtuPackets& ctu = walk.encoded.ctus[0];
  check(split_alone_at(ctu, kPuIndexBase[2], kPuIndexBase[2] + 7),
        "lowest GUARD_FALLBACK: the 16x16 CUs of the first two 32x32 CUs take their split alone");
  check(ctu.chain_count == 1976 && ctu.beat_count == 2496 && ctu.nominal_count == 1976 && !ctu.guard_split_reached &&
            ctu.guard_fallback_reached,
        "a 32x32 full search holds the reserves of its children narrowed to the split, 1976 and 2496");
  check(eight_by_eight_records(ctu, 32, 32) && fallback_record(ctu, 32, 0, 32) && fallback_record(ctu, 33, 32, 32) &&
            parse_records(ctu.syn).cus.size() == 34 && walk.encoded.decoded,
        "checkerboard at the lowest GUARD_FALLBACK: 32 8x8 CU records and two 32x32 fallbacks");

  // Every limit up to the full search of the whole CTU without the choice
  bool within = true;
  for (uint32_t limit = 2184; limit <= 5200; limit += 104) {
    const CheckerWalk other = checker_walk(limit, true);
    const CtuPackets& end = other.encoded.ctus[0];
    within = within && end.chain_count <= limit && (end.beat_count + 1) / 2 <= limit && other.encoded.decoded;
  }
  check(within, "a CTU narrowed to the split ends within GUARD_FALLBACK from 2184 to 5200");
}

// Coded CUs against the choice. In the coded tree, where no larger CU record encloses it, a CU narrowed to
// its unsplit side is one CU record that explored no split, coded by its full search or its fallback, and
// one narrowed to its split has no record and took its split alone. Only a CU narrowed to its split takes
// its split alone. A CU is narrowed to its unsplit side only where its parent has a 2Nx2N hypothesis, and to
// its split only there or where its children explore no split. A CU record coded by its fallback needs the
// fallback flag. The flag can also come from a CU whose parent's unsplit side won, so it leaves no record.
struct NarrowedCounts {
  int split_alone = 0;
  int unsplit = 0;
  int both_fallback = 0;
  int shallowest = 0;
};

bool narrowed_ctu_ok(const PicConfig& cfg, const CtuPackets& ctu, const RoughCtu& rough, NarrowedCounts& counts) {
  const PacketRecords records = parse_records(ctu.syn);
  if (ctu.paths.size() != records.cus.size()) return false;
  bool any_fallback = false;
  for (const CuPath& path : ctu.paths) any_fallback = any_fallback || !path.full_search;
  bool ok = !any_fallback || ctu.guard_fallback_reached;

  for (int pu = 0; pu < kPuIndexBase[3]; ++pu) {
    const CuPlace cu = cu_place(pu);
    const int size = 64 >> cu.depth;
    const CuShape shape = cu_shape(cfg, 64 * ctu.cx + cu.x, 64 * ctu.cy + cu.y, cu.depth);
    const Narrow side = rough.narrow[pu];
    const bool split_alone = ctu.split_alone[size_t(pu)];
    bool parent_2nx2n = false;
    if (cu.depth > 0) {
      const int parent_size = 2 * size;
      parent_2nx2n = cu_shape(cfg, 64 * ctu.cx + cu.x / parent_size * parent_size,
                              64 * ctu.cy + cu.y / parent_size * parent_size, cu.depth - 1)
                         .has_2nx2n;
    }
    const bool kids_split = cu_shape(cfg, 64 * ctu.cx + cu.x, 64 * ctu.cy + cu.y, cu.depth + 1).explores_split;
    ok = ok && (side != kNarrowSplit || parent_2nx2n || !kids_split) && (side != kNarrowUnsplit || parent_2nx2n) &&
         (!split_alone || side == kNarrowSplit);
    counts.shallowest += side != kNarrowNone && !parent_2nx2n;

    // Own record and any larger record around it
    int own = -1;
    bool enclosed = false;
    for (size_t record = 0; record < records.cus.size(); ++record) {
      const CuRecord& found = records.cus[record];
      const int x = 8 * found.x8;
      const int y = 8 * found.y8;
      const int found_size = 8 << (found.log2_size - 3);
      if (x == cu.x && y == cu.y && found_size == size) own = int(record);
      enclosed = enclosed || (found_size > size && cu.x >= x && cu.x < x + found_size && cu.y >= y &&
                              cu.y < y + found_size);
    }
    if (!shape.coded || enclosed) continue;

    const bool fallback = own >= 0 && !ctu.paths[size_t(own)].full_search;
    if (side == kNarrowUnsplit) {
      ok = ok && own >= 0 && !ctu.paths[size_t(own)].split_explored;
      ++counts.unsplit;
    } else if (side == kNarrowSplit) {
      ok = ok && split_alone && own < 0;
      ++counts.split_alone;
    } else if (shape.has_2nx2n && shape.explores_split) {
      counts.both_fallback += fallback;
    }
  }
  return ok;
}

void test_split_choice_records() {
  const SampleValue pictures[] = {pattern_values(kNoise, 9), checker_value, pattern_values(kGradient, 0)};
  bool ok = true;
  NarrowedCounts counts;
  for (const SampleValue& value : pictures) {
    for (int depth_min = 0; depth_min <= 2; ++depth_min) {
      for (int depth_max = depth_min + 1; depth_max <= 4; ++depth_max) {
        for (uint32_t limit : {guard_fallback_floor(depth_min), 2600u, 65535u}) {
          PicConfig cfg{};
          cfg.qp = 27;
          cfg.depth_min = depth_min;
          cfg.depth_max = depth_max;
          cfg.guard_fallback = limit;
          cfg.guard_split = limit / 2;
          const Encoded encoded = encode_and_decode(cfg, {120, 72, false, true}, value);
          const std::vector<RoughCtu> rough =
              rough_search_picture(cfg, Tables::defaults(), encoded.memory.expected[kLuma]);
          for (size_t index = 0; index < encoded.ctus.size(); ++index) {
            ok = ok && narrowed_ctu_ok(cfg, encoded.ctus[index], rough[index], counts);
          }
          ok = ok && encoded.decoded;
        }
      }
    }
  }
  check(ok && counts.split_alone > 0 && counts.unsplit > 0 && counts.both_fallback > 0 && counts.shallowest > 0,
        "narrowed CUs code their unsplit side or its fallback, or their split alone");
}

// With ROUGH_SPLIT clear the packets are those of the search before the choice. The digests were taken from
// the model without the choice, on the same pictures and settings.
void test_rough_split_off() {
  struct Case {
    const char* name;
    Layout layout;
    SampleValue value;
    int qp;
    int depth_min;
    int depth_max;
    uint64_t digest;
  };
  const Case cases[] = {
      {"noise", {208, 112, false, true}, pattern_values(kNoise, 5), 22, 0, 4, 0xd65f08cfdae19146ull},
      {"gradient", {208, 112, true, false}, pattern_values(kGradient, 0), 37, 0, 4, 0x6a0988515bad4bb2ull},
      {"checkerboard", {128, 64, false, true}, checker_value, 30, 1, 3, 0xe29722e76b4da742ull},
  };
  bool changed = false;
  for (const Case& test : cases) {
    PicConfig cfg{};
    cfg.qp = test.qp;
    cfg.depth_min = test.depth_min;
    cfg.depth_max = test.depth_max;
    cfg.rough_split = false;
    const Encoded off = encode_and_decode(cfg, test.layout, test.value);
    check(packet_digest(off.ctus) == test.digest && off.decoded,
          std::string("ROUGH_SPLIT clear reproduces the earlier search, ") + test.name);
    cfg.rough_split = true;
    changed = changed || packet_digest(encode_and_decode(cfg, test.layout, test.value).ctus) != test.digest;
  }
  check(changed, "ROUGH_SPLIT set changes some of those pictures");
}

// 200 = 3 * 64 + 8, so the last CTU column holds one column of 8x8 CUs reached by forced splits
void test_implicit_split() {
  PicConfig cfg{};
  cfg.qp = 30;
  const Encoded encoded = encode_and_decode(cfg, {200, 64, true, false}, pattern_values(kGradient, 0));
  const PacketRecords records = parse_records(encoded.ctus[3].syn);
  bool ok = records.cus.size() == 8;
  for (size_t row = 0; ok && row < records.cus.size(); ++row) {
    const CuRecord& cu = records.cus[row];
    ok = cu.x8 == 0 && cu.y8 == int(row) && cu.log2_size == 3 && cu.split_flags.empty();
  }
  check(ok, "width 200 splits the last CTU column down to 8x8 without flags");
  check(encoded.decoded, "decode path at width 200");
}

// With CHROMA_DM raised to CHROMA_OTHER every chroma candidate of a mid-grey CU costs the same, so index 0
// wins. The same picture at the default costs picks the derived mode.
void test_chroma_tie() {
  PicConfig cfg{};
  cfg.qp = 30;
  cfg.depth_min = 2;
  cfg.depth_max = 3;
  cfg.guard_split = 65535;
  cfg.guard_fallback = 65535;
  Tables tables = Tables::defaults();
  for (int dm_cost : {8, 40}) {
    tables.cost[kChromaDm] = uint8_t(dm_cost);
    const Encoded encoded = encode_and_decode(cfg, {128, 64, true, true}, pattern_values(kFlatMid, 0), tables);
    bool ok = true;
    for (const CtuPackets& ctu : encoded.ctus) {
      for (const CuRecord& cu : parse_records(ctu.syn).cus) ok = ok && cu.chroma_index == (dm_cost == 40 ? 0 : 4);
    }
    check(ok && encoded.decoded, dm_cost == 40 ? "chroma tie goes to the lowest index" : "chroma picks DM when it is cheaper");
  }
}

// Flat left CTU and a detailed right one, searched without guards, reach a 64x64 CU, NxN and a transform
// split. The rough split choice is cleared, because with it the detailed CTU is coded as one 64x64 CU.
void test_structures_round_trip() {
  PicConfig cfg{};
  cfg.qp = 22;
  cfg.cb_qp_offset = 2;
  cfg.cr_qp_offset = -3;
  cfg.guard_split = 65535;
  cfg.guard_fallback = 65535;
  cfg.rough_split = false;
  auto random = std::make_shared<Lcg>(11);
  const SampleValue value = [random](int component, int x, int y) {
    const int scale = component == kLuma ? 1 : 2;
    if (x * scale < 64) return 512;
    const int stripes = ((x / 2 + y) % 12 < 6 ? 300 : 700) + (x * y % 5) * 8;
    return y * scale < 32 ? stripes : random->range(100, 900);
  };
  const Encoded encoded = encode_and_decode(cfg, {128, 64, false, true}, value);
  const PacketRecords left = parse_records(encoded.ctus[0].syn);
  const PacketRecords right = parse_records(encoded.ctus[1].syn);
  bool nxn = false;
  bool split = false;
  for (const CuRecord& cu : right.cus) nxn = nxn || cu.part_nxn;
  for (const TtRecord& node : right.nodes) split = split || (node.split_coded && node.split);
  check(left.cus.size() == 1 && left.cus[0].log2_size == 6, "flat CTU is one 64x64 CU");
  check(nxn, "detailed CTU has an NxN CU");
  check(split, "detailed CTU has a transform split");
  check(encoded.decoded, "decode path with 64x64, NxN and transform splits");

  cfg.strong_smooth = true;
  const Encoded smoothed = encode_and_decode(cfg, {128, 64, false, true}, value);
  check(smoothed.decoded, "decode path with strong smoothing");
}

// A lane job worked by hand: chroma 4x4 DC at 8 bits and QP 22, refs 100 and original 108
void test_lane_job() {
  const Tables tables = Tables::defaults();
  LaneJob job;
  job.component = kCb;
  job.log2_size = 2;
  job.mode = kModeDc;
  job.refs.assign(17, 100);
  job.qp = 22;
  job.bit_depth = 8;
  job.original.assign(16, 108);

  // Rows (64 * 8 * 4 + 1) >> 1 = 1024, columns (64 * 1024 * 4 + 128) >> 8 = 1024, level
  // (1024 * 16384 + (171 << 13)) >> 22 = 4, back to 1024, then 512 and 8
  const LaneResult result = code_lane_job(job, tables);
  std::vector<int16_t> levels(16, 0);
  levels[0] = 4;
  check(result.prediction == std::vector<int>(16, 100) && result.levels == levels && result.cbf,
        "lane job prediction and levels");
  check(result.recon == std::vector<int>(16, 108) && result.sse == 0 && result.rate == 24 + 96 + 15 * 4,
        "lane job reconstruction, SSE and rate");

  job.original.assign(16, 100);
  const LaneResult flat = code_lane_job(job, tables);
  check(!flat.cbf && flat.rate == 8 && flat.sse == 0, "lane job with no residual");
}


// Exhaustive search

// Flat 8x8 luma blocks of hashed level, the content where the specified search falls furthest behind
SampleValue flat_blocks(uint32_t seed) {
  return [seed](int component, int x, int y) {
    const int scale = component == kLuma ? 1 : 2;
    const uint32_t column = uint32_t(x * scale / 8);
    const uint32_t row = uint32_t(y * scale / 8);
    const uint32_t hash = (column * 7919u + row * 104729u + column * row * 31337u + seed) * 2654435761u;
    return int((hash >> (12 + 3 * component)) & 1023);
  };
}

struct Searched {
  std::vector<CtuPackets> packets;
  std::vector<SearchTotals> totals;
  uint64_t exhaustive_cost = 0;
  uint64_t fast_cost = 0;
  uint64_t open_fast_cost = 0;
};

// Exhaustive and specified search of one picture, the latter at its settings and with both guards at 65535
bool search_both(const std::string& name, PicConfig cfg, const Layout& layout, const SampleValue& value,
                 Searched& searched) {
  const Tables tables = Tables::defaults();
  const Memory memory = build_memory(layout, value, cfg);
  const MemRead mem = [&](uint64_t address) { return memory.bytes.at(address); };
  try {
    searched.packets = exhaustive_packets(cfg, tables, mem);
    searched.totals = exhaustive_picture(cfg, tables, mem);
    searched.exhaustive_cost = totals_cost(searched.totals, cfg, tables);
    searched.fast_cost = picture_cost(encode_picture(cfg, tables, mem, 0), cfg, tables);
    PicConfig open = cfg;
    open.guard_split = 65535;
    open.guard_fallback = 65535;
    searched.open_fast_cost = picture_cost(encode_picture(open, tables, mem, 0), open, tables);
  } catch (const std::exception& error) {
    check(false, name + ": search threw " + error.what());
    return false;
  }

  bool same = searched.totals.size() == searched.packets.size();
  for (size_t i = 0; same && i < searched.totals.size(); ++i) {
    same = searched.totals[i].distortion == searched.packets[i].distortion &&
           searched.totals[i].rate == searched.packets[i].rate && searched.totals[i].qp == cfg.qp;
  }
  check(same, name + ": exhaustive totals are the trailers of its packets");
  const std::string problem = check_packets(searched.packets, cfg, memory, 0);
  check(problem.empty(), name + ": exhaustive packets (" + problem + ")");

  std::vector<std::vector<Beat>> syntax;
  for (const CtuPackets& ctu : searched.packets) syntax.push_back(ctu.syn);
  bool decoded = false;
  try {
    const std::vector<std::vector<Beat>> recon = decode_picture(cfg.width, cfg.height, syntax);
    decoded = recon.size() == searched.packets.size();
    for (size_t i = 0; decoded && i < recon.size(); ++i) decoded = same_beats(recon[i], searched.packets[i].rec);
  } catch (const std::exception& error) {
    std::printf("  decode threw: %s\n", error.what());
  }
  check(decoded, name + ": exhaustive decisions decode to their reconstruction");
  check(searched.exhaustive_cost <= searched.fast_cost && searched.exhaustive_cost <= searched.open_fast_cost,
        name + ": exhaustive J not above the specified search's J");
  return true;
}

// Largest transform tree depth below a CU of 16x16 or more, counted in split levels
int deepest_split(const std::vector<CtuPackets>& ctus) {
  int deepest = 0;
  for (const CtuPackets& ctu : ctus) {
    int cu_log2 = 6;
    for (const Beat& beat : ctu.syn) {
      const int type = record_type(beat.data);
      if (type == kRecordCu) cu_log2 = unpack_cu(beat.data).log2_size;
      if (type == kRecordTt && cu_log2 >= 4) {
        const TtRecord node = unpack_tt(beat.data);
        deepest = std::max(deepest, std::min(cu_log2, 5) - node.log2_size);
      }
    }
  }
  return deepest;
}

void test_totals_cost() {
  PicConfig cfg{};
  cfg.qp = 30;
  cfg.bd10 = true;
  const Tables tables = Tables::defaults();
  const std::vector<SearchTotals> totals = {{100, 1744, 12}, {5, 0, 30}};
  check(totals_cost(totals, cfg, tables) == 100 + ((146u * 16 * 1744) >> 12) + 5, "exhaustive totals J");
  check(totals_cost({}, cfg, tables) == 0, "exhaustive totals J of no CTU");
}

void test_exhaustive() {
  struct Case {
    Layout layout;
    int qp;
    int pattern;  // 0 flat blocks, 1 gradient, 2 noise
    int depth_min, depth_max;
  };
  const Case cases[] = {
      {{64, 64, false, true}, 22, 0, 0, 4},  {{64, 64, false, true}, 37, 0, 0, 4},
      {{64, 64, true, false}, 27, 1, 0, 4},  {{128, 64, false, false}, 32, 2, 0, 4},
      {{64, 64, true, true}, 32, 0, 3, 4},   {{64, 64, false, false}, 27, 0, 1, 2},
      {{72, 72, false, true}, 27, 0, 0, 4},  {{64, 72, true, false}, 37, 1, 0, 4},
      {{72, 64, false, false}, 22, 2, 2, 3},
  };
  int deepest = 0;
  bool nxn = false;
  for (const Case& test : cases) {
    PicConfig cfg{};
    cfg.qp = test.qp;
    cfg.depth_min = test.depth_min;
    cfg.depth_max = test.depth_max;
    cfg.cb_qp_offset = test.pattern == 2 ? 3 : 0;
    cfg.cr_qp_offset = test.pattern == 2 ? -5 : 0;
    const SampleValue value = test.pattern == 0 ? flat_blocks(uint32_t(test.qp))
                                                : pattern_values(test.pattern == 1 ? kGradient : kNoise, 5);
    const std::string name = "exhaustive " + std::to_string(test.layout.width) + "x" +
                             std::to_string(test.layout.height) + (test.layout.planar8 ? " planar" : " P010") +
                             (test.layout.bd10 ? " 10-bit" : " 8-bit") + " pattern " + std::to_string(test.pattern) +
                             " QP " + std::to_string(test.qp) + " depth " + std::to_string(test.depth_min) + "-" +
                             std::to_string(test.depth_max);
    Searched searched;
    if (!search_both(name, cfg, test.layout, value, searched)) continue;
    deepest = std::max(deepest, deepest_split(searched.packets));
    for (const CtuPackets& ctu : searched.packets) {
      for (const CuRecord& cu : parse_records(ctu.syn).cus) nxn = nxn || cu.part_nxn;
    }
  }
  check(deepest >= 2, "exhaustive search splits a transform tree more than one level");
  check(nxn, "exhaustive search picks NxN somewhere");

  // Mid-grey CTUs inside the picture cost what the specified search charges them
  PicConfig flat{};
  flat.qp = 27;
  Searched grey;
  if (search_both("exhaustive mid-grey 72x72", flat, {72, 72, false, true}, pattern_values(kFlatMid, 0), grey)) {
    bool ok = grey.totals.size() == 4;
    for (size_t i = 0; ok && i < grey.totals.size(); ++i) ok = grey.totals[i].distortion == 0;
    check(ok && grey.totals[0].rate == kFlatCtuRate && grey.exhaustive_cost == grey.fast_cost,
          "exhaustive mid-grey CTU costs only its mode and flag bits");
  }

  // Same picture, same totals
  PicConfig cfg{};
  cfg.qp = 32;
  cfg.strong_smooth = true;
  const Layout layout{72, 64, false, true};
  const Memory memory = build_memory(layout, flat_blocks(9), cfg);
  const MemRead mem = [&](uint64_t address) { return memory.bytes.at(address); };
  const Tables tables = Tables::defaults();
  const std::vector<SearchTotals> first = exhaustive_picture(cfg, tables, mem);
  const std::vector<SearchTotals> second = exhaustive_picture(cfg, tables, mem);
  bool same = first.size() == second.size() && first.size() == 2;
  for (size_t i = 0; same && i < first.size(); ++i) {
    same = first[i].distortion == second[i].distortion && first[i].rate == second[i].rate && first[i].qp == second[i].qp;
  }
  check(same, "exhaustive search is deterministic");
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
  test_lane_job();
  test_reset_settings();
  test_rough_lists();
  test_rough_flat_tie();
  test_half_satd();
  test_cost_tables();
  test_guard_refusal();
  test_nominal_count();
  test_count_bound();
  test_guard_levels();
  test_split_choice_bounds();
  test_split_choice_fold();
  test_split_choice_flat();
  test_split_choice_walk();
  test_split_alone_at_once();
  test_split_kept_beside();
  test_refused_fallback();
  test_split_choice_two_depths();
  test_split_choice_floor();
  test_split_choice_records();
  test_rough_split_off();
  test_implicit_split();
  test_structures_round_trip();
  test_chroma_tie();
  test_totals_cost();
  test_exhaustive();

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

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
