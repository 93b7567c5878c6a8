// Unit testbench for tpz_rmd, checked against the model's rough search
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vtpz_rmd_tb.h"
#include "verilated.h"

#include "coding_state.h"
#include "common.h"
#include "predict.h"
#include "tpz_model.h"
#include "unit_bench.h"
#include "units.h"

namespace {

using namespace unit_tb;

constexpr int kPreWords = 6;
constexpr int kStuckCycles = 200000;
constexpr int kCtuPeriod = 2900;

enum class Content { kNoise, kSmooth, kTexture, kMixed };

struct PictureSpec {
  int tag = 0;
  int width = 128, height = 128;
  bool bd10 = false;
  int qp = 22;
  int bank = 0;
  bool strong = false;
  bool rough_split = true;
  int split_margin = 2;
  int depth_min = 0, depth_max = 4;
  std::array<int, 5> cap = {10, 10, 10, 10, 10};
  std::array<int, 5> count = {2, 3, 3, 3, 2};
  Content content = Content::kTexture;
};

struct TestSpec {
  std::string name;
  uint64_t seed = 1;
  std::vector<PictureSpec> pictures;
  int out_stall_percent = 0;
  int read_gap_percent = 0;
  bool report_cycles = false;
  int reset_after_ctus = -1;

  // Run the pictures again with ROUGH_SPLIT clear, which must not move any CTU by a cycle
  bool same_cycles_without_choice = false;
};

struct Picture {
  PictureSpec spec;
  tpz::Plane luma, cb, cr;
  std::vector<tpz::RoughCtu> expected;
  int ctus_wide = 0, ctus_high = 0;
};

struct CtuJob {
  int picture = 0;
  int ctu_x = 0, ctu_y = 0;
  int slot = -1;
  std::array<EData, kPreWords> pre{};
  std::vector<uint16_t> slot_image;
  uint64_t in_cycle = 0, out_cycle = 0;
  bool out_seen = false;
};

// Luma content with a direction, so the rankings differ between PUs
void fill_picture(Picture& picture, std::mt19937_64& rng) {
  const PictureSpec& spec = picture.spec;
  const int max_value = spec.bd10 ? 1023 : 255;
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  picture.luma = tpz::Plane(spec.width, spec.height);
  picture.cb = tpz::Plane(spec.width / 2, spec.height / 2);
  picture.cr = tpz::Plane(spec.width / 2, spec.height / 2);

  // Patches of oriented stripes for the texture content
  struct Patch {
    double angle, period, phase, amplitude;
  };
  std::vector<Patch> patches(64);
  for (Patch& patch : patches)
    patch = {unit(rng) * M_PI, 3.0 + 29.0 * unit(rng), unit(rng) * 2 * M_PI, 0.15 + 0.35 * unit(rng)};

  const double scale = max_value;

  // Gentle gradients with a little noise, so that strong smoothing applies to many 32x32 blocks
  const double slope_x = 0.5 * unit(rng) / std::max(spec.width, 64);
  const double slope_y = 0.5 * unit(rng) / std::max(spec.height, 64);
  for (int y = 0; y < spec.height; ++y) {
    for (int x = 0; x < spec.width; ++x) {
      double value = 0.5;
      Content content = spec.content;
      const int quadrant = ((y / 32) % 2) * 2 + (x / 32) % 2;
      if (content == Content::kMixed) {
        // Smooth, horizontal edges, vertical edges and texture by 32x32 quadrant
        if (quadrant == 0) {
          value = 0.3 + 0.4 * (x + y) / double(spec.width + spec.height);
        } else if (quadrant == 1) {
          value = ((y / 5) % 2) ? 0.8 : 0.2;
        } else if (quadrant == 2) {
          value = ((x / 7) % 2) ? 0.75 : 0.25;
        } else {
          content = Content::kTexture;
        }
      }
      switch (content) {
        case Content::kNoise: value = unit(rng); break;
        case Content::kSmooth:
          value = 0.25 + slope_x * x + slope_y * y + (unit(rng) - 0.5) * 3.0 / scale;
          break;
        case Content::kTexture: {
          const Patch& patch = patches[((y / 16) % 8) * 8 + (x / 16) % 8];
          const double along = x * std::cos(patch.angle) + y * std::sin(patch.angle);
          value = 0.5 + patch.amplitude * std::sin(2 * M_PI * along / patch.period + patch.phase) + 0.03 * unit(rng);
          break;
        }
        case Content::kMixed: break;
      }
      picture.luma.at(x, y) = uint16_t(tpz::clip3(0, max_value, int(std::lround(value * scale))));
    }
  }
  for (int y = 0; y < spec.height / 2; ++y) {
    for (int x = 0; x < spec.width / 2; ++x) {
      picture.cb.at(x, y) = uint16_t(rng() % (max_value + 1));
      picture.cr.at(x, y) = uint16_t(rng() % (max_value + 1));
    }
  }
}

class RmdBench : public UnitBench<Vtpz_rmd_tb, RmdBench> {
 public:
  explicit RmdBench(VerilatedContext* context) : UnitBench(context) {
    tables_[0] = tpz::Tables::defaults();

    // Bank 1 has other mode costs and lambdas, so a wrong bank changes the rankings
    tables_[1] = tables_[0];
    std::mt19937_64 rng(77);
    for (int index = tpz::kPrevFlag1; index <= tpz::kRemMode; ++index) tables_[1].cost[index] = uint8_t(rng() % 120);
    for (int qp = 0; qp < 52; ++qp) tables_[1].lambda_rmd[qp] = uint32_t(rng() % 4096);
  }
  bool run(const TestSpec& spec);

 private:
  friend class UnitBench<Vtpz_rmd_tb, RmdBench>;
  void monitor();
  void reset();
  void drive();
  void check_entry(const CtuJob& ctu, int pu_index);
  std::vector<tpz::RoughCtu> expected_ctus(const Picture& picture) const;
  uint64_t run_ctus(const TestSpec& spec);
  void check_cycles_without_choice(const TestSpec& spec);

  const TestSpec* spec_ = nullptr;

  std::vector<Picture> pictures_;
  std::vector<CtuJob> ctus_;
  size_t next_in_ = 0, next_out_ = 0;
  bool in_offered_ = false;

  // Candidate store reader
  int reading_ = -1;
  bool reading_half_ = false;
  std::vector<int> to_read_;
  size_t read_next_ = 0;
  int pending_pu_ = -1;
  int entries_checked_ = 0;
  int mismatched_pus_ = 0;
  int mismatched_choices_ = 0;
  std::array<int, 3> choices_seen_{};
  int large_cu_choices_ = 0;
  int strong_blocks_ = 0;
  uint64_t progress_cycle_ = 0;
};

void RmdBench::reset() {
  in_reset_ = true;
  dut_->rst_n = 0;
  dut_->in_valid = 0;
  dut_->out_ready = 0;
  dut_->cand_en = 0;
  dut_->cand_release = 0;
  dut_->table_write = 0;
  for (const Picture& picture : pictures_) {
    const PictureSpec& spec = picture.spec;
    dut_->cfg_write = 1;
    dut_->cfg_tag = spec.tag;
    dut_->cfg_width = spec.width;
    dut_->cfg_height = spec.height;
    dut_->cfg_bit_depth_10 = spec.bd10;
    dut_->cfg_bank = spec.bank;
    dut_->cfg_qp = spec.qp;
    dut_->cfg_depth_min = spec.depth_min;
    dut_->cfg_depth_max = spec.depth_max;
    dut_->cfg_strong_smooth = spec.strong;
    dut_->cfg_rough_split = spec.rough_split;
    dut_->cfg_split_margin = spec.split_margin;
    uint32_t caps = 0, counts = 0;
    for (int depth = 0; depth < 5; ++depth) {
      caps |= uint32_t(spec.cap[depth]) << (4 * depth);
      counts |= uint32_t(spec.count[depth]) << (2 * depth);
    }
    dut_->cfg_rmd_cap = caps;
    dut_->cfg_rdo_count = counts;
    cycle();
  }
  dut_->cfg_write = 0;
  write_tables();
  for (int i = 0; i < 4; ++i) cycle();
  dut_->rst_n = 1;
  in_reset_ = false;
}

void RmdBench::check_entry(const CtuJob& ctu, int pu_index) {
  const tpz::RoughCtu& expected =
      pictures_[ctu.picture].expected[ctu.ctu_y * pictures_[ctu.picture].ctus_wide + ctu.ctu_x];
  const tpz::RoughPu& pu = expected.pus[pu_index];

  // Rough split choice, read with the entry
  const int narrow = int(dut_->cand_narrow);
  const int expected_narrow = pu_index < int(expected.narrow.size()) ? int(expected.narrow[pu_index]) : 0;
  if (narrow >= 0 && narrow < 3) ++choices_seen_[narrow];
  if (narrow != 0 && pu_index < 5) ++large_cu_choices_;
  if (narrow != expected_narrow) {
    ++mismatched_choices_;
    error("CTU (%d,%d) of picture %d, PU %d (depth %d): expected rough split choice %d, seen %d (B %llu)", ctu.ctu_x,
          ctu.ctu_y, ctu.picture, pu_index, pu.depth, expected_narrow, narrow, (unsigned long long)pu.best_cost);
  }

  const int count = dut_->cand_count;
  int modes[3];
  for (int k = 0; k < 3; ++k) modes[k] = int((dut_->cand_mode >> (6 * k)) & 0x3f);
  ++entries_checked_;
  bool same = count == pu.count;
  for (int k = 0; k < pu.count && same; ++k) same = modes[k] == pu.modes[k];
  if (same) return;

  ++mismatched_pus_;
  std::string ranked;
  for (size_t k = 0; k < pu.ranked.size() && k < 5; ++k) {
    char item[48];
    std::snprintf(item, sizeof item, " %d:%llu", pu.ranked[k].mode, (unsigned long long)pu.ranked[k].cost);
    ranked += item;
  }
  error("CTU (%d,%d) of picture %d, PU %d (depth %d, %dx%d at %d,%d): expected count %d modes %d %d %d, seen count %d "
        "modes %d %d %d; model ranking mode:cost%s",
        ctu.ctu_x, ctu.ctu_y, ctu.picture, pu_index, pu.depth, pu.size, pu.size, pu.x, pu.y, pu.count,
        pu.count > 0 ? pu.modes[0] : -1, pu.count > 1 ? pu.modes[1] : -1, pu.count > 2 ? pu.modes[2] : -1, count,
        modes[0], modes[1], modes[2], ranked.c_str());
}

void RmdBench::monitor() {
  if (in_reset_) return;

  // Candidate store data one cycle after the read
  if (pending_pu_ >= 0) {
    check_entry(ctus_[reading_], pending_pu_);
    pending_pu_ = -1;
  }
  if (dut_->cand_en) pending_pu_ = int(dut_->cand_pu);
  if (dut_->cand_release) {
    reading_ = -1;
  }

  // CTU in
  if (dut_->in_valid && dut_->in_ready) {
    CtuJob& ctu = ctus_[next_in_];
    ctu.in_cycle = cycle_;
    slot_owner_[ctu.slot] = int(next_in_);
    ++next_in_;
    in_offered_ = false;
    progress_cycle_ = cycle_;
  }

  // Source reads only of slots rmd holds
  if (dut_->src_en) take_source_read("rmd");

  if (dut_->out_valid && next_out_ < ctus_.size() && !ctus_[next_out_].out_seen) {
    ctus_[next_out_].out_seen = true;
    ctus_[next_out_].out_cycle = cycle_;
  }

  // CTU out, in order, with its descriptor and preprocessing result unchanged
  if (dut_->out_valid && dut_->out_ready) {
    if (next_out_ >= ctus_.size()) {
      error("CTU out with no CTU in flight");
    } else {
      CtuJob& ctu = ctus_[next_out_];
      const PictureSpec& picture = pictures_[ctu.picture].spec;
      const Picture& owner = pictures_[ctu.picture];
      const bool first = ctu.ctu_x == 0 && ctu.ctu_y == 0;
      const bool last = ctu.ctu_x == owner.ctus_wide - 1 && ctu.ctu_y == owner.ctus_high - 1;
      if (dut_->out_tag != picture.tag || dut_->out_ctu_x != ctu.ctu_x || dut_->out_ctu_y != ctu.ctu_y ||
          dut_->out_qp != picture.qp || dut_->out_first != first || dut_->out_last != last || dut_->out_slot != ctu.slot)
        error("CTU out descriptor tag %d (%d,%d) qp %d first %d last %d slot %d, expected tag %d (%d,%d) qp %d slot %d",
              dut_->out_tag, dut_->out_ctu_x, dut_->out_ctu_y, dut_->out_qp, dut_->out_first, dut_->out_last,
              dut_->out_slot, picture.tag, ctu.ctu_x, ctu.ctu_y, picture.qp, ctu.slot);
      for (int word = 0; word < kPreWords; ++word) {
        if (dut_->out_pre.m_storage[word] != ctu.pre[word]) {
          error("CTU (%d,%d) preprocessing result changed on its way through", ctu.ctu_x, ctu.ctu_y);
          break;
        }
      }
      slot_owner_[ctu.slot] = -1;

      // Read every searched PU and every CU of depths 0 to 2 in a shuffled order
      reading_ = int(next_out_);
      reading_half_ = dut_->out_half;
      to_read_.clear();
      const tpz::RoughCtu& expected = owner.expected[ctu.ctu_y * owner.ctus_wide + ctu.ctu_x];
      for (int index = 0; index < tpz::kNumPus; ++index)
        if (expected.pus[index].searched || index < int(expected.narrow.size())) to_read_.push_back(index);
      std::shuffle(to_read_.begin(), to_read_.end(), rng_);
      read_next_ = 0;
      ++next_out_;
      progress_cycle_ = cycle_;
    }
  }
}

void RmdBench::drive() {
  // CTUs in raster order, each in a slot no CTU in flight holds
  if (!in_offered_ && next_in_ < ctus_.size()) {
    int slot = -1;
    for (int s = 0; s < kNumSlots && slot < 0; ++s)
      if (slot_owner_[s] < 0) slot = s;
    if (slot >= 0) {
      ctus_[next_in_].slot = slot;
      in_offered_ = true;
    }
  }
  dut_->in_valid = in_offered_;
  if (in_offered_) {
    const CtuJob& ctu = ctus_[next_in_];
    const Picture& picture = pictures_[ctu.picture];
    dut_->in_tag = picture.spec.tag;
    dut_->in_ctu_x = ctu.ctu_x;
    dut_->in_ctu_y = ctu.ctu_y;
    dut_->in_qp = picture.spec.qp;
    dut_->in_first = ctu.ctu_x == 0 && ctu.ctu_y == 0;
    dut_->in_last = ctu.ctu_x == picture.ctus_wide - 1 && ctu.ctu_y == picture.ctus_high - 1;
    dut_->in_slot = ctu.slot;
    for (int word = 0; word < kPreWords; ++word) dut_->in_pre.m_storage[word] = ctu.pre[word];
  }

  // One CTU of the store at a time: reads, then the release pulse
  dut_->cand_en = 0;
  dut_->cand_release = 0;
  dut_->out_ready = reading_ < 0 && int(rng_() % 100) >= spec_->out_stall_percent;
  if (reading_ >= 0) {
    dut_->cand_half = reading_half_;
    if (read_next_ < to_read_.size()) {
      if (int(rng_() % 100) >= spec_->read_gap_percent) {
        dut_->cand_en = 1;
        dut_->cand_pu = to_read_[read_next_++];
      }
    } else if (pending_pu_ < 0) {
      dut_->cand_release = 1;
    }
  }
}

std::vector<tpz::RoughCtu> RmdBench::expected_ctus(const Picture& picture) const {
  const PictureSpec& spec = picture.spec;
  tpz::PicConfig cfg{};
  cfg.width = uint32_t(spec.width);
  cfg.height = uint32_t(spec.height);
  cfg.bd10 = spec.bd10;
  cfg.bank = spec.bank;
  cfg.qp = spec.qp;
  cfg.depth_min = spec.depth_min;
  cfg.depth_max = spec.depth_max;
  cfg.strong_smooth = spec.strong;
  cfg.rough_split = spec.rough_split;
  cfg.split_margin = spec.split_margin;
  cfg.rmd_cap = spec.cap;
  cfg.rdo_count = spec.count;
  return tpz::rough_search_picture(cfg, tables_[spec.bank], picture.luma);
}

// Every CTU in and out from reset, with every entry read; the cycles of the last run
uint64_t RmdBench::run_ctus(const TestSpec& spec) {
  auto restart = [&]() {
    next_in_ = next_out_ = 0;
    in_offered_ = false;
    clear_slots();
    reading_ = -1;
    pending_pu_ = -1;
    for (CtuJob& ctu : ctus_) ctu.out_seen = false;
    reset();
    progress_cycle_ = cycle_;
  };
  restart();
  uint64_t start = cycle_;
  bool reset_done = spec.reset_after_ctus < 0;
  while (next_out_ < ctus_.size() || reading_ >= 0) {
    drive();
    cycle();

    // A reset in the middle of a CTU drops everything, then the whole list runs again
    if (!reset_done && int(next_in_) > spec.reset_after_ctus &&
        cycle_ - ctus_[spec.reset_after_ctus].in_cycle > 500) {
      reset_done = true;
      std::printf("INFO %s: reset with %zu CTUs in and %zu out, %d entries read\n", spec.name.c_str(), next_in_,
                  next_out_, entries_checked_);
      restart();
      start = cycle_;
      continue;
    }
    if (too_many_assertions()) break;
    if (cycle_ - progress_cycle_ > kStuckCycles) {
      error("no progress for %d cycles: %zu of %zu CTUs in, %zu out", kStuckCycles, next_in_, ctus_.size(), next_out_);
      break;
    }
  }
  const uint64_t cycles = cycle_ - start;
  dut_->in_valid = 0;
  dut_->out_ready = 0;
  dut_->cand_en = 0;
  dut_->cand_release = 0;
  for (int i = 0; i < 20; ++i) cycle();
  if (dut_->out_valid) error("CTU out offered with no CTU in");
  return cycles;
}

// The same CTUs with ROUGH_SPLIT clear: the same cycles from CTU in to out and between CTU starts
void RmdBench::check_cycles_without_choice(const TestSpec& spec) {
  const std::vector<CtuJob> with_choice = ctus_;
  for (Picture& picture : pictures_) {
    picture.spec.rough_split = false;
    picture.expected = expected_ctus(picture);
  }
  run_ctus(spec);
  int moved = 0;
  for (size_t index = 0; index < ctus_.size(); ++index) {
    const uint64_t latency = ctus_[index].out_cycle - ctus_[index].in_cycle;
    const uint64_t latency_choice = with_choice[index].out_cycle - with_choice[index].in_cycle;
    const uint64_t spacing = index == 0 ? 0 : ctus_[index].in_cycle - ctus_[index - 1].in_cycle;
    const uint64_t spacing_choice = index == 0 ? 0 : with_choice[index].in_cycle - with_choice[index - 1].in_cycle;
    if (latency == latency_choice && spacing == spacing_choice) continue;
    ++moved;
    error("CTU %zu with ROUGH_SPLIT clear: in to out %llu cycles and %llu since the previous start, against %llu and "
          "%llu with it set",
          index, (unsigned long long)latency, (unsigned long long)spacing, (unsigned long long)latency_choice,
          (unsigned long long)spacing_choice);
  }
  std::printf("INFO %s: with ROUGH_SPLIT clear %zu CTUs, %d with other cycles\n", spec.name.c_str(), ctus_.size(),
              moved);
}

bool RmdBench::run(const TestSpec& spec) {
  spec_ = &spec;
  start_test(spec.name, spec.seed);
  entries_checked_ = mismatched_pus_ = mismatched_choices_ = strong_blocks_ = 0;
  choices_seen_ = {};
  large_cu_choices_ = 0;

  // Pictures and the model's expected store contents
  pictures_.clear();
  ctus_.clear();
  for (const PictureSpec& picture_spec : spec.pictures) {
    Picture picture;
    picture.spec = picture_spec;
    fill_picture(picture, rng_);
    picture.expected = expected_ctus(picture);

    // 32x32 prediction blocks whose references the strong filter changes
    if (picture_spec.strong) {
      const int bit_depth = picture_spec.bd10 ? 10 : 8;
      for (const tpz::RoughCtu& ctu : picture.expected) {
        for (const tpz::RoughPu& pu : ctu.pus) {
          if (!pu.searched || pu.size < 32) continue;
          for (int block = 0; block < pu.size * pu.size / 1024; ++block) {
            const std::vector<int> refs = tpz::gather_references(
                picture.luma, picture_spec.width, picture_spec.height, tpz::kLuma,
                64 * ctu.ctu_x + pu.x + 32 * (block & 1), 64 * ctu.ctu_y + pu.y + 32 * (block >> 1), 5, bit_depth);
            strong_blocks_ += tpz::filter_references(refs, 5, 2, true, true, bit_depth) !=
                              tpz::filter_references(refs, 5, 2, true, false, bit_depth);
          }
        }
      }
    }
    picture.ctus_wide = (picture_spec.width + 63) / 64;
    picture.ctus_high = (picture_spec.height + 63) / 64;
    pictures_.push_back(std::move(picture));
  }
  for (size_t index = 0; index < pictures_.size(); ++index) {
    const Picture& picture = pictures_[index];
    for (int ctu_y = 0; ctu_y < picture.ctus_high; ++ctu_y) {
      for (int ctu_x = 0; ctu_x < picture.ctus_wide; ++ctu_x) {
        CtuJob ctu;
        ctu.picture = int(index);
        ctu.ctu_x = ctu_x;
        ctu.ctu_y = ctu_y;
        for (EData& word : ctu.pre) word = EData(rng_());
        ctu.pre[kPreWords - 1] &= (EData(1) << (172 - 32 * (kPreWords - 1))) - 1;

        // Padded CTU in the slot layout
        ctu.slot_image.assign(size_t(kSrcWords) * kWordSamples, 0);
        for (int y = 0; y < 64; ++y)
          for (int x = 0; x < 64; ++x)
            ctu.slot_image[(2 * y + x / 32) * kWordSamples + x % 32] = picture.luma.padded(64 * ctu_x + x, 64 * ctu_y + y);
        for (int y = 0; y < 32; ++y) {
          for (int x = 0; x < 32; ++x) {
            ctu.slot_image[(128 + y) * kWordSamples + x] = picture.cb.padded(32 * ctu_x + x, 32 * ctu_y + y);
            ctu.slot_image[(160 + y) * kWordSamples + x] = picture.cr.padded(32 * ctu_x + x, 32 * ctu_y + y);
          }
        }
        ctus_.push_back(std::move(ctu));
      }
    }
  }

  const uint64_t cycles = run_ctus(spec);

  // Cycles per CTU: input to output, and the spacing of outputs
  std::vector<uint64_t> latency, spacing;
  for (size_t index = 0; index < ctus_.size(); ++index) {
    const CtuJob& ctu = ctus_[index];
    if (!ctu.out_seen) continue;
    latency.push_back(ctu.out_cycle - ctu.in_cycle);
    if (index > 0 && ctus_[index - 1].out_seen) spacing.push_back(ctu.out_cycle - ctus_[index - 1].out_cycle);
  }
  std::printf("INFO %s: %zu CTUs, %d entries read, %d PUs mismatched, %d 32x32 blocks strong-smoothed, %llu cycles\n",
              spec.name.c_str(), ctus_.size(), entries_checked_, mismatched_pus_, strong_blocks_,
              (unsigned long long)cycles);
  std::printf("INFO %s: rough split choices read: %d none, %d unsplit, %d split (%d of 64x64 and 32x32 CUs), %d "
              "mismatched\n",
              spec.name.c_str(), choices_seen_[0], choices_seen_[1], choices_seen_[2], large_cu_choices_,
              mismatched_choices_);
  if (!latency.empty()) {
    std::sort(latency.begin(), latency.end());
    std::printf("INFO %s: CTU in to out %llu to %llu cycles\n", spec.name.c_str(),
                (unsigned long long)latency.front(), (unsigned long long)latency.back());
  }
  if (spec.report_cycles && !spacing.empty()) {
    std::sort(spacing.begin(), spacing.end());
    const uint64_t median = spacing[spacing.size() / 2];
    std::printf("INFO %s: cycles per CTU min %llu median %llu max %llu (CTU period %d)\n", spec.name.c_str(),
                (unsigned long long)spacing.front(), (unsigned long long)median, (unsigned long long)spacing.back(),
                kCtuPeriod);
  }
  if (spec.same_cycles_without_choice) check_cycles_without_choice(spec);

  const bool passed = finish_test();
  spec_ = nullptr;
  return passed;
}

PictureSpec picture(int tag, int width, int height, bool bd10, int qp, int depth_min, int depth_max, bool strong,
                    Content content) {
  PictureSpec spec;
  spec.tag = tag;
  spec.width = width;
  spec.height = height;
  spec.bd10 = bd10;
  spec.qp = qp;
  spec.depth_min = depth_min;
  spec.depth_max = depth_max;
  spec.strong = strong;
  spec.content = content;
  return spec;
}

std::vector<TestSpec> test_list() {
  using C = Content;
  std::vector<TestSpec> tests;

  // The returned pointer stays valid because the list never grows past this
  tests.reserve(32);
  auto add = [&](const std::string& name, uint64_t seed, std::vector<PictureSpec> pictures) {
    TestSpec spec;
    spec.name = name;
    spec.seed = seed;
    spec.pictures = std::move(pictures);
    tests.push_back(spec);
    return &tests.back();
  };

  // Rankings exposed by three kept candidates where the depth allows, and the cycles per CTU of each range
  add("depth_0_1_bd8", 1, {picture(0, 128, 128, false, 22, 0, 1, false, C::kTexture)});
  add("depth_1_2_bd10_strong", 2, {picture(1, 128, 128, true, 37, 1, 2, true, C::kSmooth)});
  add("depth_2_3_bd8_strong", 3, {picture(2, 128, 128, false, 27, 2, 3, true, C::kTexture)});
  add("depth_3_4_bd10", 4, {picture(3, 128, 128, true, 22, 3, 4, false, C::kTexture)});
  add("depth_0_4_bd8", 5, {picture(4, 128, 128, false, 32, 0, 4, false, C::kTexture)});
  add("depth_0_4_bd10_strong", 6, {picture(5, 128, 128, true, 22, 0, 4, true, C::kSmooth)});
  for (TestSpec& test : tests) test.same_cycles_without_choice = true;
  add("edge_200x120_bd10", 7, {picture(6, 200, 120, true, 30, 0, 4, true, C::kTexture)});
  add("edge_200x120_bd8", 8, {picture(7, 200, 120, false, 45, 1, 3, false, C::kNoise)});
  add("mixed_quadrants", 9, {picture(8, 128, 128, false, 22, 0, 4, false, C::kMixed)});

  // Short lists, a parent with one candidate and one kept candidate
  PictureSpec short_lists = picture(9, 128, 64, true, 12, 0, 4, true, C::kMixed);
  short_lists.cap = {1, 3, 2, 5, 7};
  short_lists.count = {1, 3, 2, 1, 2};
  short_lists.bank = 1;
  add("short_lists_bank1", 10, {short_lists});

  // Configuration changes between pictures
  PictureSpec third = picture(2, 128, 64, false, 51, 0, 4, true, C::kTexture);
  third.count = {1, 1, 1, 1, 1};
  TestSpec* back_to_back = add(
      "pictures_back_to_back", 11,
      {picture(0, 64, 64, false, 0, 0, 1, false, C::kNoise), picture(1, 200, 120, true, 40, 2, 3, false, C::kMixed),
       third});
  back_to_back->same_cycles_without_choice = true;

  TestSpec* stalls = add("reader_stalls", 12, {picture(3, 192, 128, false, 22, 0, 4, false, C::kTexture)});
  stalls->out_stall_percent = 60;
  stalls->read_gap_percent = 40;

  TestSpec* reset = add("reset_mid_picture", 14, {picture(5, 200, 120, false, 22, 0, 4, false, C::kTexture)});
  reset->reset_after_ctus = 2;
  reset->out_stall_percent = 20;

  // Rough split choice: margins, off, and depth ranges without a narrowed CU
  for (int margin : {0, 7, 15}) {
    PictureSpec narrow = picture(margin % 10, 200, 120, margin % 2 != 0, 27, 0, 4, false, C::kMixed);
    narrow.split_margin = margin;
    add("rough_split_margin_" + std::to_string(margin), 20 + margin, {narrow});
  }
  PictureSpec shallow = picture(6, 200, 120, false, 32, 1, 2, false, C::kMixed);
  shallow.split_margin = 4;
  add("rough_split_depth_1_2", 40, {shallow});
  PictureSpec off = picture(7, 200, 120, false, 22, 0, 4, false, C::kMixed);
  off.rough_split = false;
  off.split_margin = 15;
  add("rough_split_off", 41, {off, picture(8, 128, 64, true, 30, 0, 3, false, C::kTexture)});
  add("rough_split_no_narrowed_cu", 42,
      {picture(0, 128, 128, false, 22, 0, 0, false, C::kTexture), picture(1, 128, 64, false, 22, 2, 2, false, C::kMixed),
       picture(2, 200, 120, true, 27, 3, 4, false, C::kTexture)});

  // Short CTUs of one-CTU pictures straight after CTUs with narrowed CUs: lists of one, the deepest ranges and
  // pictures of a single 8x8 CU
  std::vector<PictureSpec> short_ctus = {picture(0, 200, 120, false, 27, 0, 4, false, C::kMixed),
                                         picture(1, 64, 64, true, 22, 4, 4, false, C::kTexture),
                                         picture(2, 64, 64, false, 32, 0, 4, false, C::kMixed),
                                         picture(3, 24, 16, false, 22, 3, 4, false, C::kNoise),
                                         picture(4, 64, 64, true, 27, 0, 2, false, C::kTexture),
                                         picture(5, 8, 8, false, 37, 0, 4, false, C::kNoise),
                                         picture(6, 8, 8, false, 22, 3, 3, false, C::kTexture),
                                         picture(7, 16, 16, false, 22, 0, 4, false, C::kTexture)};
  for (size_t index = 1; index < short_ctus.size(); ++index) {
    short_ctus[index].cap = {1, 1, 1, 1, 1};
    short_ctus[index].count = {1, 1, 1, 1, 1};
  }
  short_ctus[0].split_margin = 3;
  TestSpec* short_next = add("rough_split_short_next_ctu", 43, short_ctus);
  short_next->same_cycles_without_choice = true;

  PictureSpec full = picture(4, 256, 128, true, 22, 0, 4, true, C::kMixed);
  full.cap = {10, 10, 10, 10, 10};
  full.count = {2, 3, 3, 3, 2};
  TestSpec* cycles = add("cycles_full_caps", 13, {full});
  cycles->report_cycles = true;
  return tests;
}

}  // namespace

int main(int argc, char** argv) { return run_tests<RmdBench>(argc, argv, test_list()); }
