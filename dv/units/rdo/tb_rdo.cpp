// Unit testbench for tpz_rdo, checked against the reference model
#include <algorithm>
#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtpz_rdo_tb.h"
#include "verilated.h"

#include "common.h"
#include "predict.h"
#include "quant.h"
#include "rate.h"
#include "tpz_model.h"
#include "transform.h"

namespace {

constexpr int kNumSlots = 5;
constexpr int kSrcWords = 192;
constexpr int kWordSamples = 32;
constexpr int kSlotSamples = kSrcWords * kWordSamples;
constexpr int kMaxRefs = 129;
constexpr int kSampleW = 10;
constexpr int kFsCbBase = 256;
constexpr int kFsCrBase = 320;
constexpr int kCtuPeriod = 2900;
constexpr int kMaxErrorLines = 12;

// Bit fields of Verilator wide ports
uint32_t get_field(const EData* words, int lsb, int width) {
  uint64_t pair = words[lsb / 32];
  if ((lsb % 32) + width > 32) pair |= uint64_t(words[lsb / 32 + 1]) << 32;
  return uint32_t((pair >> (lsb % 32)) & ((uint64_t(1) << width) - 1));
}

void set_field(EData* words, int lsb, int width, uint32_t value) {
  for (int bit = 0; bit < width; ++bit) {
    EData& word = words[(lsb + bit) / 32];
    const EData mask = EData(1) << ((lsb + bit) % 32);
    word = ((value >> bit) & 1) ? (word | mask) : (word & ~mask);
  }
}

struct Picture {
  int tag;
  bool bd10;
  int bank;
  int qp;
  int cb_offset, cr_offset;
  int bit_depth() const { return bd10 ? 10 : 8; }
  int max_value() const { return (1 << bit_depth()) - 1; }
};

enum class Content { kRandom, kSmooth, kExtreme, kNoise, kFlat };
enum class Pattern { kZOrder, kRandom, kLumaOnly, kChromaOnly, kEdge };
enum class LaneMap { kAlternate, kRandom, kLane0, kLane1, kSplit };

struct TestSpec {
  std::string name;
  uint64_t seed = 1;
  std::vector<Picture> pictures;
  std::vector<int> ctu_qps;  // QpY of CTU k, cycled; empty means the picture's QP
  std::vector<Content> contents;
  int ctus = 1;
  Pattern pattern = Pattern::kZOrder;
  int random_jobs = 48;
  LaneMap lanes = LaneMap::kAlternate;
  int max_gap = 0;
  int stall_percent = 0;
  int window = 2;
  bool overlap = false;
  int reset_after_jobs = -1;
  bool measure = false;
  bool period_check = false;
};

struct Job {
  int id = 0;
  int lane = 0;
  int ctu = 0;
  int tag = 0, comp = 0, x4 = 0, y4 = 0, log2_size = 0, mode = tpz::kModeDc, qp = 0;
  bool fs_half = false, write_fs = false;
  bool issued = false;
  std::vector<int> refs;
};

struct FsWord {
  int half = 0, addr = 0;
  std::array<int, 16> recon{};
  std::array<int, 16> levels{};
};

struct Expected {
  Job job;
  uint32_t sse = 0, rate = 0;
  bool cbf = false;
  std::array<int, 32> bottom{}, right{};
  std::vector<FsWord> writes;
  uint64_t accept_cycle = 0;
  uint64_t valid_cycle = 0;
  bool seen_valid = false;
};

// What the expected values of a test reached
struct Coverage {
  int cbf_set = 0;
  int cbf_clear = 0;
  int max_level = 0;
  int escapes = 0;
  int dequant_clips = 0;
  int clipped_samples = 0;
};

struct PendingWrite {
  int job_id;
  std::string job_text;
  FsWord word;
};

struct CtuPlan {
  int index = 0;
  int picture = 0;
  int qp = 0;
  int slot = 0;
  bool half = false;
  Content content = Content::kRandom;
  std::vector<uint16_t> source;
  std::vector<Job> jobs;
  uint64_t start_cycle = 0;
  uint64_t last_result_cycle = 0;
  int results = 0;
  int reads = 0;
};

// Lane port access by lane number
struct LanePorts {
  CData *job_valid, *job_ready, *job_id, *job_tag, *job_comp, *job_x4, *job_y4, *job_log2_size, *job_mode,
      *job_qp, *job_fs_half, *job_write_fs;
  EData* job_refs;
  CData *result_valid, *result_ready, *result_id, *result_cbf;
  IData *result_sse, *result_rate;
  EData *result_bottom, *result_right;
  CData *fs_en, *fs_half;
  SData* fs_addr;
  EData *fs_recon, *fs_levels;
};

std::string describe(const Job& job) {
  char text[160];
  std::snprintf(text, sizeof text, "lane %d job id=%d tag=%d comp=%d x4=%d y4=%d log2=%d mode=%d qp=%d half=%d wfs=%d",
                job.lane, job.id, job.tag, job.comp, job.x4, job.y4, job.log2_size, job.mode, job.qp,
                int(job.fs_half), int(job.write_fs));
  return text;
}

// Original sample of a component from a slot image
int original(const std::vector<uint16_t>& slot, int comp, int x, int y) {
  if (comp == tpz::kLuma) return slot[(2 * y + x / 32) * kWordSamples + x % 32];
  const int base = comp == tpz::kCb ? 128 : 160;
  return slot[(base + y) * kWordSamples + x];
}

// Expected result and final store words of one job, from the model's own functions
Expected expect(const Job& job, const Picture& picture, const std::vector<uint16_t>& slot,
                const tpz::Tables& tables, Coverage& coverage) {
  const int size = 1 << job.log2_size;
  const int bit_depth = picture.bit_depth();
  const bool luma = job.comp == tpz::kLuma;
  const bool dst = luma && job.log2_size == 2;
  Expected result;
  result.job = job;

  const std::vector<int> refs =
      tpz::filter_references(job.refs, job.log2_size, job.mode, luma, false, bit_depth);
  const std::vector<int> pred = tpz::predict_block(refs, job.log2_size, job.mode, luma, bit_depth);

  std::vector<int32_t> residual(size_t(size) * size);
  std::vector<int> source(size_t(size) * size);
  for (int y = 0; y < size; ++y) {
    for (int x = 0; x < size; ++x) {
      source[y * size + x] = original(slot, job.comp, 4 * job.x4 + x, 4 * job.y4 + y);
      residual[y * size + x] = source[y * size + x] - pred[y * size + x];
    }
  }

  int qp_prime = tpz::quant_qp(job.qp, bit_depth);
  if (!luma) {
    const int offset = job.comp == tpz::kCb ? picture.cb_offset : picture.cr_offset;
    qp_prime = tpz::quant_qp(tpz::chroma_qp(job.qp, offset, bit_depth), bit_depth);
  }
  const std::vector<int16_t> levels = tpz::quantize_block(
      tpz::forward_transform(residual, job.log2_size, dst, bit_depth), qp_prime, job.log2_size, bit_depth);
  for (int16_t level : levels) {
    result.cbf = result.cbf || level != 0;
    coverage.max_level = std::max(coverage.max_level, std::abs(int(level)));
    coverage.escapes += std::abs(int(level)) >= 15;
  }
  ++(result.cbf ? coverage.cbf_set : coverage.cbf_clear);

  std::vector<int> recon(pred);
  if (result.cbf) {
    const std::vector<int32_t> dequantized = tpz::dequantize_block(levels, qp_prime, job.log2_size, bit_depth);
    for (int32_t value : dequantized) coverage.dequant_clips += value == tpz::kLevelMax || value == tpz::kLevelMin;
    const std::vector<int32_t> decoded = tpz::inverse_transform(dequantized, job.log2_size, dst, bit_depth);
    for (size_t i = 0; i < recon.size(); ++i) {
      const int value = pred[i] + decoded[i];
      recon[i] = tpz::clip3(0, picture.max_value(), value);
      coverage.clipped_samples += recon[i] != value;
    }
  }

  uint64_t sse = 0;
  for (size_t i = 0; i < recon.size(); ++i) {
    const int64_t error = source[i] - recon[i];
    sse += uint64_t(error * error);
  }
  result.sse = uint32_t(sse);
  result.rate = tpz::block_cost(tables, luma, levels);
  for (int k = 0; k < size; ++k) {
    result.bottom[k] = recon[(size - 1) * size + k];
    result.right[k] = recon[k * size + size - 1];
  }

  if (job.write_fs) {
    for (int by = 0; by < size / 4; ++by) {
      for (int bx = 0; bx < size / 4; ++bx) {
        FsWord word;
        word.half = job.fs_half;
        const int column = job.x4 + bx, row = job.y4 + by;
        word.addr = luma ? 16 * row + column : (job.comp == tpz::kCb ? kFsCbBase : kFsCrBase) + 8 * row + column;
        for (int k = 0; k < 16; ++k) {
          const int index = (4 * by + k / 4) * size + 4 * bx + k % 4;
          word.recon[k] = recon[index];
          word.levels[k] = levels[index];
        }
        result.writes.push_back(word);
      }
    }
  }
  return result;
}

// Position of the 16x16 CU with a given z-scan index, in CU units
void zorder_position(int index, int& cx, int& cy) {
  cx = (index & 1) | ((index >> 1) & 2);
  cy = ((index >> 1) & 1) | ((index >> 2) & 2);
}

class RdoBench {
 public:
  explicit RdoBench(VerilatedContext* context) : context_(context), dut_(new Vtpz_rdo_tb(context)) {
    lanes_[0] = {&dut_->job0_valid,     &dut_->job0_ready,    &dut_->job0_id,     &dut_->job0_tag,
                 &dut_->job0_comp,      &dut_->job0_x4,       &dut_->job0_y4,     &dut_->job0_log2_size,
                 &dut_->job0_mode,      &dut_->job0_qp,       &dut_->job0_fs_half, &dut_->job0_write_fs,
                 dut_->job0_refs.m_storage, &dut_->result0_valid, &dut_->result0_ready, &dut_->result0_id,
                 &dut_->result0_cbf,    &dut_->result0_sse,   &dut_->result0_rate, dut_->result0_bottom.m_storage,
                 dut_->result0_right.m_storage, &dut_->fs0_en, &dut_->fs0_half, &dut_->fs0_addr,
                 dut_->fs0_recon.m_storage, dut_->fs0_levels.m_storage};
    lanes_[1] = {&dut_->job1_valid,     &dut_->job1_ready,    &dut_->job1_id,     &dut_->job1_tag,
                 &dut_->job1_comp,      &dut_->job1_x4,       &dut_->job1_y4,     &dut_->job1_log2_size,
                 &dut_->job1_mode,      &dut_->job1_qp,       &dut_->job1_fs_half, &dut_->job1_write_fs,
                 dut_->job1_refs.m_storage, &dut_->result1_valid, &dut_->result1_ready, &dut_->result1_id,
                 &dut_->result1_cbf,    &dut_->result1_sse,   &dut_->result1_rate, dut_->result1_bottom.m_storage,
                 dut_->result1_right.m_storage, &dut_->fs1_en, &dut_->fs1_half, &dut_->fs1_addr,
                 dut_->fs1_recon.m_storage, dut_->fs1_levels.m_storage};
    tables_[0] = tpz::Tables::defaults();

    // Bank 1 gets unrelated values so a wrong bank or index shows up in the rate
    std::mt19937_64 rng(99);
    for (int qp = 0; qp < 52; ++qp) {
      tables_[1].lambda_rdo[qp] = uint32_t(rng() & 0xffffff);
      tables_[1].lambda_rmd[qp] = uint32_t(rng() & 0xffff);
    }
    for (int index = 0; index < tpz::kNumCosts; ++index) tables_[1].cost[index] = uint8_t(rng());
  }

  ~RdoBench() { dut_->final(); }

  bool run(const TestSpec& spec);
  bool verbose = false;

 private:
  void error(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void cycle();
  void monitor();
  void after_edge();
  void reset(const TestSpec& spec);
  void drive_idle();
  void clear_state();
  CtuPlan plan_ctu(const TestSpec& spec, int index);
  void fill_slot(std::vector<uint16_t>& slot, Content content, const Picture& picture);
  std::vector<int> make_refs(const CtuPlan& ctu, const Picture& picture, int comp, int x4, int y4, int log2_size);
  void present(int lane, const Job& job);
  void check_result(int lane, const Expected& expected);
  bool drain_done() const;

  VerilatedContext* context_;
  std::unique_ptr<Vtpz_rdo_tb> dut_;
  int assertion_failures_ = 0;
  LanePorts lanes_[2];
  tpz::Tables tables_[2];
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  bool in_reset_ = true;

  // Testbench state of one test
  const TestSpec* spec_ = nullptr;
  std::vector<Picture> pictures_;
  std::deque<CtuPlan> ctus_;
  std::vector<uint16_t> slots_[kNumSlots];
  int slot_owner_[kNumSlots] = {-1, -1, -1, -1, -1};
  int read_pending_ = -1;
  int read_addr_ = 0;
  bool ctu_offered_ = false;
  int next_ctu_ = 0;
  int started_ctus_ = 0;
  std::vector<Job*> order_;
  size_t first_unaccepted_ = 0;
  std::deque<size_t> queue_[2];
  long presenting_[2] = {-1, -1};
  int gap_[2] = {0, 0};
  std::deque<Expected> inflight_[2];
  std::vector<PendingWrite> pending_writes_[2];
  bool held_valid_[2] = {false, false};
  std::vector<EData> held_payload_[2];
  int accepted_ = 0;
  int results_ = 0;
  int next_id_ = 0;
  int reset_done_ = 0;
  Coverage coverage_;
  int both_busy_cycles_ = 0;
  int both_issue_cycles_ = 0;
  std::vector<std::pair<int, uint64_t>> accept_cycles_[2];
  std::vector<uint64_t> latencies_[2];
};

void RdoBench::error(const char* format, ...) {
  ++errors_;
  if (errors_ > kMaxErrorLines) return;
  char text[512];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  std::printf("ERROR %s: cycle %llu: %s\n", spec_ ? spec_->name.c_str() : "", (unsigned long long)cycle_, text);
}

void RdoBench::drive_idle() {
  dut_->cfg_write = 0;
  dut_->table_write = 0;
  dut_->ctu_valid = 0;
  for (LanePorts& lane : lanes_) {
    *lane.job_valid = 0;
    *lane.result_ready = 0;
  }
}

// Configuration is written while reset is held, one entry a cycle
void RdoBench::reset(const TestSpec& spec) {
  in_reset_ = true;
  drive_idle();
  dut_->rst_n = 0;
  for (const Picture& picture : spec.pictures) {
    dut_->cfg_write = 1;
    dut_->cfg_tag = picture.tag;
    dut_->cfg_pic_id = uint16_t(0x100 + picture.tag);
    dut_->cfg_width = 1920;
    dut_->cfg_height = 1088;
    dut_->cfg_bit_depth_10 = picture.bd10;
    dut_->cfg_bank = picture.bank;
    dut_->cfg_qp = picture.qp;
    dut_->cfg_cb_qp_offset = uint8_t(picture.cb_offset) & 0x1f;
    dut_->cfg_cr_qp_offset = uint8_t(picture.cr_offset) & 0x1f;
    cycle();
  }
  dut_->cfg_write = 0;
  for (int bank = 0; bank < 2; ++bank) {
    for (int field = 0; field < 3; ++field) {
      const int count = field == 2 ? tpz::kNumCosts : 52;
      for (int index = 0; index < count; ++index) {
        dut_->table_write = 1;
        dut_->table_bank = bank;
        dut_->table_field = field;
        dut_->table_index = index;
        dut_->table_value = field == 0   ? tables_[bank].lambda_rdo[index]
                            : field == 1 ? tables_[bank].lambda_rmd[index]
                                         : tables_[bank].cost[index];
        cycle();
      }
    }
  }
  dut_->table_write = 0;
  for (int i = 0; i < 4; ++i) cycle();
  dut_->rst_n = 1;
  in_reset_ = false;
}

void RdoBench::clear_state() {
  for (int slot = 0; slot < kNumSlots; ++slot) slot_owner_[slot] = -1;
  read_pending_ = -1;
  ctu_offered_ = false;
  for (int lane = 0; lane < 2; ++lane) {
    queue_[lane].clear();
    presenting_[lane] = -1;
    gap_[lane] = 0;
    inflight_[lane].clear();
    pending_writes_[lane].clear();
    held_valid_[lane] = false;
  }
}

void RdoBench::cycle() {
  dut_->clk = 0;
  dut_->eval();
  monitor();
  dut_->clk = 1;
  dut_->eval();
  after_edge();

  // Bound checker failures print their own message and count against the running test
  if (context_->errorCount() != assertion_failures_) {
    assertion_failures_ = context_->errorCount();
    error("bound checker assertion failed");
  }
  ++cycle_;
}

// Source ring read data one cycle after the request, and noise otherwise
void RdoBench::after_edge() {
  EData* data = dut_->src_rdata.m_storage;
  if (read_pending_ >= 0) {
    for (int k = 0; k < kWordSamples; ++k)
      set_field(data, kSampleW * k, kSampleW, slots_[read_pending_][read_addr_ * kWordSamples + k]);
  } else {
    for (int word = 0; word < kWordSamples * kSampleW / 32; ++word) data[word] = EData(rng_());
  }
  read_pending_ = -1;
  dut_->eval();
}

void RdoBench::check_result(int lane, const Expected& expected) {
  const LanePorts& ports = lanes_[lane];
  const Job& job = expected.job;
  const int size = 1 << job.log2_size;
  const std::string text = describe(job);
  if (*ports.result_sse != expected.sse)
    error("%s: sse expected %u seen %u", text.c_str(), expected.sse, *ports.result_sse);
  if (*ports.result_rate != expected.rate)
    error("%s: rate expected %u seen %u", text.c_str(), expected.rate, *ports.result_rate);
  if (bool(*ports.result_cbf) != expected.cbf)
    error("%s: cbf expected %d seen %d", text.c_str(), int(expected.cbf), int(*ports.result_cbf));
  for (int k = 0; k < 32; ++k) {
    const int bottom = int(get_field(ports.result_bottom, kSampleW * k, kSampleW));
    const int right = int(get_field(ports.result_right, kSampleW * k, kSampleW));
    const int want_bottom = k < size ? expected.bottom[k] : 0;
    const int want_right = k < size ? expected.right[k] : 0;
    if (bottom != want_bottom) {
      error("%s: bottom[%d] expected %d seen %d", text.c_str(), k, want_bottom, bottom);
      break;
    }
    if (right != want_right) {
      error("%s: right[%d] expected %d seen %d", text.c_str(), k, want_right, right);
      break;
    }
  }
}

void RdoBench::monitor() {
  if (in_reset_) return;

  // CTU start
  if (dut_->ctu_valid && dut_->ctu_ready) {
    CtuPlan& ctu = ctus_[next_ctu_];
    ctu.start_cycle = cycle_;
    slot_owner_[ctu.slot] = ctu.index;
    ctu_offered_ = false;
    ++next_ctu_;
    ++started_ctus_;
    if (verbose)
      std::printf("INFO cycle %llu: CTU %d starts on slot %d with %d results outstanding\n",
                  (unsigned long long)cycle_, ctu.index, ctu.slot, int(inflight_[0].size() + inflight_[1].size()));
    for (Job& job : ctu.jobs) {
      order_.push_back(&job);
      queue_[job.lane].push_back(order_.size() - 1);
    }
  }

  // Slot reads and return
  if (dut_->src_en) {
    const int slot = dut_->src_slot;
    if (slot >= kNumSlots || slot_owner_[slot] < 0) {
      error("read of slot %d word %d, which rdo does not hold", slot, int(dut_->src_addr));
    } else if (dut_->src_addr >= kSrcWords) {
      error("read of slot %d word %d, past the slot", slot, int(dut_->src_addr));
    } else {
      read_pending_ = slot;
      read_addr_ = dut_->src_addr;
      ++ctus_[slot_owner_[slot]].reads;
    }
  }
  if (dut_->release_valid) {
    const int slot = dut_->release_slot;
    if (slot >= kNumSlots || slot_owner_[slot] < 0) {
      error("return of slot %d, which rdo does not hold", slot);
    } else {
      if (verbose)
        std::printf("INFO cycle %llu: slot %d of CTU %d returned after %d reads\n", (unsigned long long)cycle_, slot,
                    slot_owner_[slot], ctus_[slot_owner_[slot]].reads);
      slot_owner_[slot] = -1;

      // fetch refills a returned slot, so any late read sees other data
      for (uint16_t& sample : slots_[slot]) sample = uint16_t(rng_() & 0x3ff);
    }
  }

  both_busy_cycles_ += !inflight_[0].empty() && !inflight_[1].empty();
  both_issue_cycles_ += *lanes_[0].job_valid && *lanes_[0].job_ready && *lanes_[1].job_valid && *lanes_[1].job_ready;
  for (int lane = 0; lane < 2; ++lane) {
    LanePorts& ports = lanes_[lane];

    // Job handshake
    if (*ports.job_valid && *ports.job_ready) {
      Job& job = *order_[presenting_[lane]];
      const CtuPlan& ctu = ctus_[job.ctu];
      Expected expected = expect(job, pictures_[ctu.picture], ctu.source, tables_[pictures_[ctu.picture].bank],
                                 coverage_);
      expected.accept_cycle = cycle_;
      for (const FsWord& word : expected.writes)
        pending_writes_[lane].push_back({job.id, describe(job), word});
      inflight_[lane].push_back(std::move(expected));
      accept_cycles_[lane].push_back({job.ctu, cycle_});
      presenting_[lane] = -1;
      ++accepted_;
      job.issued = true;
      while (first_unaccepted_ < order_.size() && order_[first_unaccepted_]->issued) ++first_unaccepted_;
    }

    // Result payload holds while stalled
    std::vector<EData> payload(22);
    payload[0] = *ports.result_id | (EData(*ports.result_cbf) << 8);
    payload[1] = *ports.result_sse ^ (EData(*ports.result_rate) << 7);
    for (int word = 0; word < 10; ++word) {
      payload[2 + word] = ports.result_bottom[word];
      payload[12 + word] = ports.result_right[word];
    }
    const bool held = held_valid_[lane];
    if (held) {
      if (!*ports.result_valid) error("lane %d result valid dropped before it was taken", lane);
      else if (payload != held_payload_[lane]) error("lane %d result payload changed while stalled", lane);
    }
    held_valid_[lane] = *ports.result_valid && !*ports.result_ready;
    held_payload_[lane] = payload;

    // Results in issue order
    if (*ports.result_valid) {
      if (inflight_[lane].empty()) {
        if (!held) error("lane %d result id %d with no job in flight", lane, *ports.result_id);
      } else if (!inflight_[lane].front().seen_valid) {
        inflight_[lane].front().seen_valid = true;
        inflight_[lane].front().valid_cycle = cycle_;
      }
    }
    if (*ports.result_valid && *ports.result_ready && !inflight_[lane].empty()) {
      const int id = *ports.result_id;
      auto match = std::find_if(inflight_[lane].begin(), inflight_[lane].end(),
                                [id](const Expected& e) { return e.job.id == id; });
      if (match == inflight_[lane].end()) {
        error("%s: id expected %d seen %d, no job in flight has it", describe(inflight_[lane].front().job).c_str(),
              inflight_[lane].front().job.id, id);
        match = inflight_[lane].begin();
      } else if (match != inflight_[lane].begin()) {
        error("lane %d result id %d returned ahead of id %d issued before it", lane, id,
              inflight_[lane].front().job.id);
      }
      const Expected expected = *match;
      if (match == inflight_[lane].begin()) latencies_[lane].push_back(expected.valid_cycle - expected.accept_cycle);
      check_result(lane, expected);
      inflight_[lane].erase(match);
      CtuPlan& ctu = ctus_[expected.job.ctu];
      ++ctu.results;
      ctu.last_result_cycle = cycle_;
      ++results_;
    }

    // Final store writes
    if (*ports.fs_en) {
      const int half = *ports.fs_half;
      const int addr = *ports.fs_addr;
      auto& pending = pending_writes_[lane];
      auto match = std::find_if(pending.begin(), pending.end(), [&](const PendingWrite& p) {
        return p.word.half == half && p.word.addr == addr;
      });
      if (match == pending.end()) {
        error("lane %d final store write to half %d address %d that no job in flight expects", lane, half, addr);
      } else {
        for (int k = 0; k < 16; ++k) {
          const int recon = int(get_field(ports.fs_recon, kSampleW * k, kSampleW));
          const int level = int(int16_t(get_field(ports.fs_levels, 16 * k, 16)));
          if (recon != match->word.recon[k]) {
            error("%s: store half %d address %d sample %d expected %d seen %d", match->job_text.c_str(), half, addr,
                  k, match->word.recon[k], recon);
            break;
          }
          if (level != match->word.levels[k]) {
            error("%s: store half %d address %d level %d expected %d seen %d", match->job_text.c_str(), half, addr,
                  k, match->word.levels[k], level);
            break;
          }
        }
        pending.erase(match);
      }
    }
  }
}

// Content of one CTU slot
void RdoBench::fill_slot(std::vector<uint16_t>& slot, Content content, const Picture& picture) {
  const int max_value = picture.max_value();
  slot.assign(kSlotSamples, 0);
  auto uniform = [&](int low, int high) { return low + int(rng_() % uint64_t(high - low + 1)); };
  const int base = uniform(0, max_value);
  const int slope_x = uniform(-3, 3), slope_y = uniform(-3, 3);
  for (int comp = 0; comp < 3; ++comp) {
    const int size = comp == 0 ? 64 : 32;
    const int region = comp == 0 ? 16 : 8;
    std::vector<int> patterns(16);
    for (int& pattern : patterns) pattern = uniform(0, 5);
    for (int y = 0; y < size; ++y) {
      for (int x = 0; x < size; ++x) {
        int value = 0;
        switch (content) {
          case Content::kRandom:
          case Content::kNoise:
            value = uniform(0, max_value);
            break;
          case Content::kSmooth:
            value = tpz::clip3(0, max_value, base + slope_x * x + slope_y * y + uniform(-2, 2));
            break;
          case Content::kFlat:
            value = base;
            break;
          case Content::kExtreme:
            switch (patterns[(y / region) * 4 + x / region]) {
              case 0: value = 0; break;
              case 1: value = max_value; break;
              case 2: value = ((x + y) & 1) ? max_value : 0; break;
              case 3: value = (x & 2) ? max_value : 0; break;
              case 4: value = (y & 1) ? 0 : max_value; break;
              default: value = (rng_() & 1) ? max_value : 0; break;
            }
            break;
        }
        const int word = comp == 0 ? 2 * y + x / 32 : (comp == 1 ? 128 : 160) + y;
        slot[word * kWordSamples + x % 32] = uint16_t(value);
      }
    }
  }
}

// Substituted references of one job in scan order, refs[0] = p(-1, 2N - 1)
std::vector<int> RdoBench::make_refs(const CtuPlan& ctu, const Picture& picture, int comp, int x4, int y4,
                                     int log2_size) {
  const int size = 1 << log2_size;
  const int count = 4 * size + 1;
  const int max_value = picture.max_value();
  const std::vector<uint16_t>& slot = ctu.source;
  const int plane = comp == 0 ? 64 : 32;
  std::vector<int> refs(count);
  auto uniform = [&](int low, int high) { return low + int(rng_() % uint64_t(high - low + 1)); };

  // A few jobs see no available neighbour at all
  if (rng_() % 16 == 0) return std::vector<int>(count, 1 << (picture.bit_depth() - 1));
  switch (ctu.content) {
    case Content::kRandom:
      for (int& value : refs) value = uniform(0, max_value);
      break;
    case Content::kNoise: {
      const int kind = uniform(0, 2);
      for (int& value : refs) value = kind == 0 ? uniform(0, max_value) : kind == 1 ? 0 : max_value;
      break;
    }
    case Content::kSmooth:
    case Content::kFlat:
      for (int k = 0; k < count; ++k) {
        const int x = k < 2 * size ? -1 : k - 2 * size - 1;
        const int y = k <= 2 * size ? 2 * size - 1 - k : -1;
        const int px = std::clamp(4 * x4 + x, 0, plane - 1), py = std::clamp(4 * y4 + y, 0, plane - 1);
        const int noise = ctu.content == Content::kFlat ? 0 : uniform(-3, 3);
        refs[k] = tpz::clip3(0, max_value, original(slot, comp, px, py) + noise);
      }
      break;
    case Content::kExtreme: {
      const int kind = uniform(0, 3);
      for (int k = 0; k < count; ++k) {
        refs[k] = kind == 0 ? 0 : kind == 1 ? max_value : kind == 2 ? ((k & 1) ? max_value : 0)
                                                                    : ((rng_() & 1) ? max_value : 0);
      }
      break;
    }
  }
  return refs;
}

CtuPlan RdoBench::plan_ctu(const TestSpec& spec, int index) {
  CtuPlan ctu;
  ctu.index = index;
  ctu.picture = index % int(spec.pictures.size());
  const Picture& picture = spec.pictures[ctu.picture];
  ctu.qp = spec.ctu_qps.empty() ? picture.qp : spec.ctu_qps[index % spec.ctu_qps.size()];
  ctu.half = index & 1;
  ctu.content = spec.contents[index % spec.contents.size()];

  // Any slot rdo does not hold, as fetch would hand over
  std::vector<int> free_slots;
  for (int slot = 0; slot < kNumSlots; ++slot)
    if (slot_owner_[slot] < 0 && (index == 0 || slot != ctus_[index - 1].slot)) free_slots.push_back(slot);
  ctu.slot = free_slots[rng_() % free_slots.size()];
  fill_slot(ctu.source, ctu.content, picture);
  slots_[ctu.slot] = ctu.source;

  // Blocks of the CTU: (comp, x4, y4)
  std::vector<std::array<int, 3>> blocks;
  if (spec.pattern == Pattern::kRandom) {
    std::vector<std::array<int, 3>> luma, chroma;
    for (int n = 0; n < spec.random_jobs; ++n) {
      const int comp = int(rng_() % 3);
      if (comp == 0) luma.push_back({0, 4 * int(rng_() % 4), 4 * int(rng_() % 4)});
      else chroma.push_back({comp, 2 * int(rng_() % 4), 2 * int(rng_() % 4)});
    }

    // Luma stays in 32x32 quadrant order, as the tree walks it
    auto quadrant = [](const std::array<int, 3>& b) { return (b[2] / 8) * 2 + b[1] / 8; };
    std::stable_sort(luma.begin(), luma.end(),
                     [&](const auto& a, const auto& b) { return quadrant(a) < quadrant(b); });
    size_t next_luma = 0, next_chroma = 0;
    while (next_luma < luma.size() || next_chroma < chroma.size()) {
      const bool take_luma = next_chroma == chroma.size() || (next_luma < luma.size() && rng_() % 3 == 0);
      blocks.push_back(take_luma ? luma[next_luma++] : chroma[next_chroma++]);
    }
  } else {
    // A CTU at the right or bottom picture edge codes only the CUs inside the picture
    int columns = 4, rows = 4;
    if (spec.pattern == Pattern::kEdge && rng_() % 4 != 0) {
      columns = 1 + int(rng_() % 4);
      rows = 1 + int(rng_() % 4);
    }
    for (int cu = 0; cu < 16; ++cu) {
      int cx, cy;
      zorder_position(cu, cx, cy);
      if (cx >= columns || cy >= rows) continue;
      if (spec.pattern != Pattern::kChromaOnly) blocks.push_back({0, 4 * cx, 4 * cy});
      if (spec.pattern != Pattern::kLumaOnly) {
        blocks.push_back({1, 2 * cx, 2 * cy});
        blocks.push_back({2, 2 * cx, 2 * cy});
      }
    }
  }

  for (size_t n = 0; n < blocks.size(); ++n) {
    Job job;
    job.id = next_id_;
    next_id_ = (next_id_ + 1) % 256;
    job.ctu = index;
    job.tag = picture.tag;
    job.comp = blocks[n][0];
    job.x4 = blocks[n][1];
    job.y4 = blocks[n][2];
    job.log2_size = job.comp == 0 ? 4 : 3;
    job.mode = tpz::kModeDc;
    job.qp = ctu.qp;
    job.fs_half = ctu.half;
    job.write_fs = true;
    if (spec.pattern == Pattern::kRandom) {
      job.write_fs = rng_() % 2;
      job.fs_half = rng_() % 2;
    }
    switch (spec.lanes) {
      case LaneMap::kAlternate: job.lane = job.comp == 0 ? 0 : 1; break;
      case LaneMap::kRandom: job.lane = int(rng_() % 2); break;
      case LaneMap::kLane0: job.lane = 0; break;
      case LaneMap::kLane1: job.lane = 1; break;
      case LaneMap::kSplit: job.lane = int(n % 2); break;
    }
    job.refs = make_refs(ctu, picture, job.comp, job.x4, job.y4, job.log2_size);
    ctu.jobs.push_back(std::move(job));
  }
  return ctu;
}

void RdoBench::present(int lane, const Job& job) {
  LanePorts& ports = lanes_[lane];
  *ports.job_valid = 1;
  *ports.job_id = uint8_t(job.id);
  *ports.job_tag = uint8_t(job.tag);
  *ports.job_comp = uint8_t(job.comp);
  *ports.job_x4 = uint8_t(job.x4);
  *ports.job_y4 = uint8_t(job.y4);
  *ports.job_log2_size = uint8_t(job.log2_size);
  *ports.job_mode = uint8_t(job.mode);
  *ports.job_qp = uint8_t(job.qp);
  *ports.job_fs_half = job.fs_half;
  *ports.job_write_fs = job.write_fs;
  for (int word = 0; word < (kMaxRefs * kSampleW + 31) / 32; ++word) ports.job_refs[word] = 0;
  for (size_t k = 0; k < job.refs.size(); ++k) set_field(ports.job_refs, kSampleW * int(k), kSampleW, job.refs[k]);
}

bool RdoBench::drain_done() const {
  for (int lane = 0; lane < 2; ++lane)
    if (!inflight_[lane].empty() || !pending_writes_[lane].empty()) return false;
  for (int slot = 0; slot < kNumSlots; ++slot)
    if (slot_owner_[slot] >= 0) return false;
  return true;
}

bool RdoBench::run(const TestSpec& spec) {
  spec_ = &spec;
  rng_.seed(spec.seed);
  errors_ = 0;
  pictures_ = spec.pictures;
  ctus_.clear();
  order_.clear();
  first_unaccepted_ = 0;
  accepted_ = results_ = 0;
  next_ctu_ = started_ctus_ = 0;
  reset_done_ = 0;
  coverage_ = Coverage();
  both_busy_cycles_ = both_issue_cycles_ = 0;
  for (int lane = 0; lane < 2; ++lane) {
    accept_cycles_[lane].clear();
    latencies_[lane].clear();
  }
  clear_state();
  reset(spec);
  const uint64_t start = cycle_;

  int total_jobs = 0;
  uint64_t last_progress = cycle_;
  int last_count = -1;
  int delay = 0;
  while (true) {
    // Next CTU start once the previous CTU's jobs are issued and, unless overlapping, answered
    const bool jobs_issued = first_unaccepted_ == order_.size();
    const bool answered = results_ == total_jobs && jobs_issued;
    if (!ctu_offered_ && int(ctus_.size()) < spec.ctus && jobs_issued && (spec.overlap || answered)) {
      if (delay > 0) {
        --delay;
      } else {
        ctus_.push_back(plan_ctu(spec, int(ctus_.size())));
        total_jobs += int(ctus_.back().jobs.size());
        ctu_offered_ = true;
        delay = spec.max_gap ? int(rng_() % (spec.max_gap + 1)) : 0;
      }
    }
    if (ctu_offered_) {
      const CtuPlan& ctu = ctus_.back();
      dut_->ctu_valid = 1;
      dut_->ctu_tag = pictures_[ctu.picture].tag;
      dut_->ctu_x = uint8_t(ctu.index % 30);
      dut_->ctu_y = uint8_t(ctu.index / 30);
      dut_->ctu_qp = uint8_t(ctu.qp);
      dut_->ctu_first = ctu.index == 0;
      dut_->ctu_last = ctu.index == spec.ctus - 1;
      dut_->ctu_slot = uint8_t(ctu.slot);
    } else {
      dut_->ctu_valid = 0;
    }

    // Jobs with random gaps, each lane in its own order, no lane more than the window ahead
    for (int lane = 0; lane < 2; ++lane) {
      if (presenting_[lane] < 0 && !queue_[lane].empty()) {
        if (gap_[lane] > 0) {
          --gap_[lane];
        } else if (queue_[lane].front() < first_unaccepted_ + size_t(spec.window)) {
          presenting_[lane] = long(queue_[lane].front());
          queue_[lane].pop_front();
          present(lane, *order_[presenting_[lane]]);
          gap_[lane] = spec.max_gap ? int(rng_() % (spec.max_gap + 1)) : 0;
        }
      }
      if (presenting_[lane] < 0) *lanes_[lane].job_valid = 0;
      *lanes_[lane].result_ready = int(rng_() % 100) >= spec.stall_percent;
    }

    cycle();

    // Reset in mid-traffic drops everything in flight, and the run carries on with fresh CTUs
    if (spec.reset_after_jobs >= 0 && reset_done_ == 0 && accepted_ >= spec.reset_after_jobs) {
      reset_done_ = 1;
      std::printf("INFO %s: reset after %d jobs at cycle %llu\n", spec.name.c_str(), accepted_,
                  (unsigned long long)cycle_);
      clear_state();
      for (Job* job : order_) job->issued = true;
      first_unaccepted_ = order_.size();
      total_jobs = results_ = 0;
      for (CtuPlan& ctu : ctus_) ctu.results = int(ctu.jobs.size());
      reset(spec);
      continue;
    }

    if (int(ctus_.size()) == spec.ctus && !ctu_offered_ && first_unaccepted_ == order_.size() &&
        results_ == total_jobs)
      break;
    const int progress = accepted_ + results_ + started_ctus_;
    if (progress != last_count) {
      last_count = progress;
      last_progress = cycle_;
    } else if (cycle_ - last_progress > 20000) {
      error("no progress for 20000 cycles: %d of %d CTUs started, %d jobs issued, %d results", started_ctus_,
            spec.ctus, accepted_, results_);

      // Reset drops the stuck handshakes legally before the next test
      clear_state();
      reset(spec);
      break;
    }
  }

  // Late writes and slot returns
  drive_idle();
  for (int i = 0; i < 2000 && !drain_done(); ++i) {
    for (int lane = 0; lane < 2; ++lane) *lanes_[lane].result_ready = 1;
    cycle();
  }
  for (int lane = 0; lane < 2; ++lane) {
    for (const PendingWrite& pending : pending_writes_[lane])
      error("%s: store half %d address %d never written", pending.job_text.c_str(), pending.word.half,
            pending.word.addr);
    for (const Expected& expected : inflight_[lane]) error("%s: no result", describe(expected.job).c_str());
  }
  // The last CTU may keep its slot when its luma jobs leave a 32x32 quadrant unread, because only the next CTU
  // start tells rdo that no more jobs will come
  for (int slot = 0; slot < kNumSlots; ++slot) {
    const int owner = slot_owner_[slot];
    if (owner < 0) continue;
    int quadrants = 0;
    for (const Job& job : ctus_[owner].jobs)
      if (job.comp == tpz::kLuma) quadrants |= 1 << ((job.y4 / 8) * 2 + job.x4 / 8);
    if (owner == int(ctus_.size()) - 1 && quadrants != 15)
      std::printf("INFO %s: slot %d of the last CTU is still held after %d reads, its luma jobs cover quadrants "
                  "0x%x\n", spec.name.c_str(), slot, ctus_[owner].reads, quadrants);
    else
      error("slot %d of CTU %d never returned", slot, owner);
  }
  for (int i = 0; i < 50; ++i) {
    for (int lane = 0; lane < 2; ++lane) *lanes_[lane].result_ready = 1;
    cycle();
  }

  // Measurements
  const uint64_t cycles = cycle_ - start;
  int reads = 0;
  for (const CtuPlan& ctu : ctus_) reads += ctu.reads;
  std::printf("INFO %s: %d CTUs, %d jobs, %d results, %llu cycles, %d slot reads, both lanes busy %d cycles, "
              "issued together %d times\n",
              spec.name.c_str(), int(ctus_.size()), accepted_, results_, (unsigned long long)cycles, reads,
              both_busy_cycles_, both_issue_cycles_);
  std::printf("INFO %s: cbf set %d clear %d, largest level %d, %d escape levels, %d dequantizer clips, %d clipped "
              "samples\n", spec.name.c_str(), coverage_.cbf_set, coverage_.cbf_clear, coverage_.max_level,
              coverage_.escapes, coverage_.dequant_clips, coverage_.clipped_samples);
  if (spec.measure) {
    // Steady state is the median gap between issues of one CTU, so CTU boundaries do not count
    for (int lane = 0; lane < 2; ++lane) {
      const auto& accepts = accept_cycles_[lane];
      std::vector<uint64_t> gaps;
      for (size_t i = 1; i < accepts.size(); ++i)
        if (accepts[i].first == accepts[i - 1].first) gaps.push_back(accepts[i].second - accepts[i - 1].second);
      if (gaps.empty() || latencies_[lane].empty()) continue;
      std::sort(gaps.begin(), gaps.end());
      const uint64_t median = gaps[gaps.size() / 2];
      std::printf("INFO %s: lane %d latency %llu to %llu cycles, issue gap min %llu median %llu cycles (%.4f jobs per "
                  "cycle)\n",
                  spec.name.c_str(), lane,
                  (unsigned long long)*std::min_element(latencies_[lane].begin(), latencies_[lane].end()),
                  (unsigned long long)*std::max_element(latencies_[lane].begin(), latencies_[lane].end()),
                  (unsigned long long)gaps.front(), (unsigned long long)median, 1.0 / double(median));
    }
  }
  if (spec.period_check) {
    for (const CtuPlan& ctu : ctus_) {
      const uint64_t span = ctu.last_result_cycle - ctu.start_cycle + 1;
      std::printf("INFO %s: CTU %d took %llu cycles from its start to its last result\n", spec.name.c_str(),
                  ctu.index, (unsigned long long)span);
      if (span > uint64_t(kCtuPeriod)) error("CTU %d took %llu cycles, over the %d-cycle period", ctu.index,
                                            (unsigned long long)span, kCtuPeriod);
    }
  }
  if (errors_ > kMaxErrorLines) std::printf("ERROR %s: %d more errors\n", spec.name.c_str(), errors_ - kMaxErrorLines);
  if (errors_ == 0) std::printf("PASS %s\n", spec.name.c_str());
  else std::printf("FAIL %s: %d errors\n", spec.name.c_str(), errors_);
  std::fflush(stdout);
  spec_ = nullptr;
  return errors_ == 0;
}

std::vector<TestSpec> test_list() {
  const Picture p8{0, false, 0, 22, 0, 0};
  const Picture p10{1, true, 0, 22, 0, 0};
  const Picture p8_offsets{2, false, 1, 37, -12, 12};
  const Picture p10_offsets{3, true, 1, 37, 12, -12};
  const Picture p8_small{4, false, 0, 0, 5, -7};
  const Picture p10_small{5, true, 1, 51, -3, 9};
  const std::vector<int> qps = {0, 22, 37, 51};
  using C = Content;
  std::vector<TestSpec> tests;

  auto add = [&](TestSpec spec) { tests.push_back(spec); };

  TestSpec spec;
  spec.name = "dc_8bit_qp_sweep";
  spec.seed = 11;
  spec.pictures = {p8};
  spec.ctu_qps = qps;
  spec.contents = {C::kRandom, C::kSmooth, C::kRandom, C::kSmooth, C::kFlat, C::kSmooth, C::kRandom, C::kSmooth};
  spec.ctus = 8;
  add(spec);

  spec.name = "dc_10bit_qp_sweep";
  spec.seed = 12;
  spec.pictures = {p10};
  add(spec);

  spec = TestSpec();
  spec.name = "extreme_8bit";
  spec.seed = 13;
  spec.pictures = {p8, p8_offsets};
  spec.ctu_qps = {0, 0, 22, 22, 37, 37, 51, 51};
  spec.contents = {C::kExtreme};
  spec.ctus = 8;
  spec.lanes = LaneMap::kRandom;
  add(spec);

  spec.name = "extreme_10bit";
  spec.seed = 14;
  spec.pictures = {p10, p10_offsets};
  add(spec);

  spec = TestSpec();
  spec.name = "chroma_qp_offsets";
  spec.seed = 15;
  spec.pictures = {p8_offsets, p10_offsets, p8_small, p10_small};
  spec.ctu_qps = {0, 51, 22, 37, 51, 0, 37, 22};
  spec.contents = {C::kRandom, C::kSmooth};
  spec.ctus = 8;
  spec.lanes = LaneMap::kSplit;
  add(spec);

  spec = TestSpec();
  spec.name = "noise_10bit_qp22";
  spec.seed = 16;
  spec.pictures = {p10};
  spec.ctu_qps = {22};
  spec.contents = {C::kNoise};
  spec.ctus = 4;
  spec.lanes = LaneMap::kRandom;
  add(spec);

  spec = TestSpec();
  spec.name = "both_lanes_gaps_backpressure";
  spec.seed = 17;
  spec.pictures = {p8, p10_offsets, p10, p8_small};
  spec.ctu_qps = qps;
  spec.contents = {C::kRandom, C::kExtreme, C::kSmooth, C::kNoise};
  spec.ctus = 8;
  spec.pattern = Pattern::kRandom;
  spec.random_jobs = 64;
  spec.lanes = LaneMap::kRandom;
  spec.max_gap = 5;
  spec.stall_percent = 40;
  add(spec);

  spec.name = "both_lanes_no_gaps_heavy_stall";
  spec.seed = 18;
  spec.max_gap = 0;
  spec.stall_percent = 75;
  add(spec);

  spec = TestSpec();
  spec.name = "ctus_in_a_row_slot_changes";
  spec.seed = 19;
  spec.pictures = {p10, p10, p8_offsets, p8_offsets, p10_small, p8};
  spec.contents = {C::kRandom, C::kSmooth, C::kExtreme};
  spec.ctus = 12;
  spec.lanes = LaneMap::kRandom;
  spec.max_gap = 3;
  spec.stall_percent = 20;
  add(spec);

  spec = TestSpec();
  spec.name = "edge_ctus_partial";
  spec.seed = 29;
  spec.pictures = {p8, p10_offsets};
  spec.ctu_qps = qps;
  spec.contents = {C::kRandom, C::kSmooth, C::kExtreme};
  spec.ctus = 10;
  spec.pattern = Pattern::kEdge;
  spec.lanes = LaneMap::kRandom;
  spec.max_gap = 2;
  spec.stall_percent = 25;
  add(spec);

  spec = TestSpec();
  spec.name = "lanes_drift_apart";
  spec.seed = 20;
  spec.pictures = {p8, p10};
  spec.ctu_qps = qps;
  spec.contents = {C::kRandom, C::kSmooth};
  spec.ctus = 4;
  spec.lanes = LaneMap::kRandom;
  spec.max_gap = 8;
  spec.stall_percent = 30;
  spec.window = 1000;
  add(spec);

  spec = TestSpec();
  spec.name = "single_lane_0";
  spec.seed = 21;
  spec.pictures = {p10_offsets};
  spec.ctu_qps = qps;
  spec.contents = {C::kRandom};
  spec.ctus = 2;
  spec.lanes = LaneMap::kLane0;
  spec.stall_percent = 10;
  add(spec);

  spec.name = "single_lane_1";
  spec.seed = 22;
  spec.pictures = {p8_small};
  spec.lanes = LaneMap::kLane1;
  add(spec);

  // A picture QP that differs from the CTU's QpY, as after a row QP update
  spec = TestSpec();
  spec.name = "job_qp_not_picture_qp";
  spec.seed = 23;
  spec.pictures = {p8, p10_offsets};
  spec.ctu_qps = {30, 45, 8, 51};
  spec.contents = {C::kRandom};
  spec.ctus = 4;
  spec.lanes = LaneMap::kSplit;
  add(spec);

  spec = TestSpec();
  spec.name = "ctu_start_overlaps_results";
  spec.seed = 24;
  spec.pictures = {p8, p10};
  spec.ctu_qps = qps;
  spec.contents = {C::kRandom, C::kSmooth};
  spec.ctus = 6;
  spec.lanes = LaneMap::kRandom;
  spec.stall_percent = 30;
  spec.overlap = true;
  add(spec);

  spec = TestSpec();
  spec.name = "reset_mid_traffic";
  spec.seed = 25;
  spec.pictures = {p10, p8};
  spec.ctu_qps = {22, 37};
  spec.contents = {C::kRandom};
  spec.ctus = 3;
  spec.lanes = LaneMap::kRandom;
  spec.stall_percent = 50;
  spec.reset_after_jobs = 20;
  add(spec);

  spec = TestSpec();
  spec.name = "throughput_luma";
  spec.seed = 26;
  spec.pictures = {p10};
  spec.contents = {C::kRandom};
  spec.ctus = 2;
  spec.pattern = Pattern::kLumaOnly;
  spec.lanes = LaneMap::kSplit;
  spec.window = 1000;
  spec.measure = true;
  add(spec);

  spec.name = "throughput_chroma";
  spec.seed = 27;
  spec.pattern = Pattern::kChromaOnly;
  add(spec);

  spec = TestSpec();
  spec.name = "ctu_period";
  spec.seed = 28;
  spec.pictures = {p10, p8_offsets};
  spec.ctu_qps = {22, 0};
  spec.contents = {C::kNoise, C::kRandom};
  spec.ctus = 4;
  spec.lanes = LaneMap::kAlternate;
  spec.window = 1000;
  spec.measure = true;
  spec.period_check = true;
  add(spec);

  return tests;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  // A failed assertion must not end the run, because the remaining tests and the summary still have to print
  context->errorLimit(1 << 30);
  std::string filter;
  bool verbose = false;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg == "--test" && i + 1 < argc) filter = argv[++i];
    if (arg == "--verbose") verbose = true;
  }

  RdoBench bench(context.get());
  bench.verbose = verbose;
  int passed = 0, failed = 0;
  for (const TestSpec& spec : test_list()) {
    if (!filter.empty() && spec.name != filter) continue;
    if (bench.run(spec)) ++passed;
    else ++failed;
  }
  if (passed + failed == 0) ++failed;
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
