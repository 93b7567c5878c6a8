// Unit testbench for tpz_rdo, checked against the reference model
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vtpz_rdo_tb.h"
#include "verilated.h"

#include "common.h"
#include "predict.h"
#include "tpz_model.h"
#include "unit_bench.h"
#include "units.h"

namespace {

using namespace unit_tb;

constexpr int kMaxRefs = 129;
constexpr int kFsWords = 384;
constexpr int kFsCbBase = 256;
constexpr int kFsCrBase = 320;
constexpr int kStuckCycles = 20000;
constexpr int kLoopSlots = 16;
constexpr int kLoopUnits = tpz::kLoopUnits;
constexpr int kLoopPeriod = 9;

// Chain latency limits by log2 size, first prediction beat to result valid
int latency_limit(int log2_size) {
  switch (log2_size) {
    case 3: return 28;
    case 4: return 64;
    case 5: return 210;
    default: return 0;
  }
}

int beats(int log2_size) { return std::max(1, (1 << (2 * log2_size)) / 16); }

struct Picture {
  int tag = 0;
  bool bd10 = false;
  int bank = 0;
  int qp = 22;
  int cb_offset = 0, cr_offset = 0;
  bool strong = false;
  int bit_depth() const { return bd10 ? 10 : 8; }
  int max_value() const { return (1 << bit_depth()) - 1; }
};

enum class Content { kRandom, kSmooth, kExtreme, kNoise, kFlat, kRamp, kWhite };
enum class Pattern {
  kAllModes,
  kRandom,
  kTiles,
  kLatency,
  kRate,
  kLoopUnits,
  kLoopChain,
  kSharedCache,
  kOutOfOrder,
  kChainMix,
  kLoopSlots
};

struct FsWord {
  int addr = 0;
  std::array<int, 16> recon{};
  std::array<int, 16> levels{};
};

// Reference unit of a 4x4 luma job taken from an earlier loop job
struct Splice {
  bool take = false;
  int lane = 0, slot = 0;
  int source = -1;  // job index
};

struct Job {
  int index = 0;
  int lane = 0;
  int ctu = 0;
  int tag = 0, comp = 0, x4 = 0, y4 = 0, log2_size = 2, mode = tpz::kModeDc, qp = 0;
  bool chain = false, buf = false;
  std::vector<int> refs;
  int after = -1;
  int delay = 0;

  // Loop store fields, and what the lane must make of the references
  bool loop = false;
  int loop_slot = 0;
  int avail = (1 << kLoopUnits) - 1;
  std::array<Splice, kLoopUnits> splice{};
  std::vector<int> lane_refs;

  // Offer only after these jobs are taken, these have returned and these commits are done
  std::vector<int> wait_taken;
  std::vector<int> wait_returned;
  std::vector<int> wait_commits;

  int after_taken = -1;
  int taken_delay = 0;

  // 4x4 loop chain: PU number, candidate and branch, and the job of the PU before that this one splices from
  int pu = -1, candidate = 0, branch = 0;
  int loop_source = -1;

  // Expected values
  uint32_t sse = 0, rate = 0;
  bool cbf = false;
  std::vector<int> bottom, right;
  std::vector<FsWord> words;
  int max_level = 0, clipped_levels = 0;
  bool strong_used = false;

  // Run state
  int id = -1;
  bool accepted = false, delivered = false;
  uint64_t offer_cycle = 0, accept_cycle = 0, valid_cycle = 0, deliver_cycle = 0;
  bool seen_valid = false;
  bool port_clear = false;  // the result port was idle the cycle before the result
  std::vector<int> seen_bottom, seen_right;

  bool spliced() const {
    for (const Splice& unit : splice)
      if (unit.take) return true;
    return false;
  }
};

struct Commit {
  int lane = 0;
  bool from_loop = false;
  int loop_slot = 0;
  bool buf = false;
  int comp = 0, x4 = 0, y4 = 0, log2_size = 2;
  bool half = false;
  std::vector<int> prereqs;

  std::vector<FsWord> words;
  std::vector<bool> written;
  bool done = false;
  uint64_t take_cycle = 0;
};

struct Ctu {
  int picture = 0;
  int qp = 0;
  int slot = -1;
  Content content = Content::kRandom;
  int extent[3] = {0, 0, 0};
  std::vector<int> field[3];  // (2S + 1)^2 samples around the CTU, (-1, -1) first
  std::vector<uint16_t> slot_image;
  std::vector<int> jobs;
  bool started = false, released = false;
  uint64_t offer_cycle = 0, start_cycle = 0, release_cycle = 0;
  int reads = 0;

  int sample(int comp, int x, int y) const {
    const int width = 2 * extent[comp] + 1;
    return field[comp][size_t(y + 1) * width + x + 1];
  }
};

struct TestSpec {
  std::string name;
  uint64_t seed = 1;
  std::vector<Picture> pictures;
  std::vector<int> qps;
  std::vector<Content> contents = {Content::kRandom};
  int ctus = 1;
  Pattern pattern = Pattern::kRandom;
  int random_jobs = 64;
  int max_gap = 0;
  int stall_percent = 0;
  int commit_percent = 50;
  int chain_percent = 30;
  int zero_refs_percent = 0;
  bool chroma_only = false;
  bool overlap = true;
  int reset_after_jobs = -1;
  int chain_log2 = 3, background_log2 = 5;
  std::vector<int> queued_log2;  // background blocks taken ahead of each chain job, background_log2 when empty
  bool early_ctu = false;
  bool loop_noise = false;
  int loop_pus = 16;
  bool loop_beside_chains = false;
  bool loop_beside_traffic = false;
  int rate_log2 = 2;
  bool check_latency = false;
  bool check_rate = false;
};

// Lane port access by lane number
struct LanePorts {
  CData *job_valid, *job_ready, *job_id, *job_tag, *job_comp, *job_x4, *job_y4, *job_log2_size, *job_mode, *job_qp,
      *job_chain, *job_scratch, *job_ctu, *job_loop, *job_loop_slot, *job_avail;
  IData* job_splice;
  EData* job_refs;
  CData *result_valid, *result_ready, *result_id, *result_cbf;
  IData *result_sse, *result_rate;
  EData *result_bottom, *result_right;
  CData *commit_valid, *commit_ready, *commit_from_loop, *commit_loop_slot, *commit_scratch, *commit_comp,
      *commit_x4, *commit_y4, *commit_log2_size, *commit_fs_half, *commit_done;
  CData *fs_en, *fs_half;
  SData* fs_addr;
  EData *fs_recon, *fs_levels;
};

const char* comp_name(int comp) { return comp == 0 ? "Y" : comp == 1 ? "Cb" : "Cr"; }

std::string describe(const Job& job) {
  char text[320];
  int length =
      std::snprintf(text, sizeof text, "lane %d job %d (id %d) %s %dx%d at (%d,%d) mode %d qp %d chain %d buf %d%s",
                    job.lane, job.index, job.id, comp_name(job.comp), 1 << job.log2_size, 1 << job.log2_size,
                    4 * job.x4, 4 * job.y4, job.mode, job.qp, int(job.chain), int(job.buf),
                    job.strong_used ? " strong-smoothed" : "");
  if (job.loop) length += std::snprintf(text + length, sizeof text - length, " loop slot %d", job.loop_slot);
  if (job.comp == tpz::kLuma && job.log2_size == 2 && (job.spliced() || job.avail != (1 << kLoopUnits) - 1)) {
    length += std::snprintf(text + length, sizeof text - length, " avail of units 0-4 %d%d%d%d%d splice", job.avail & 1,
                            (job.avail >> 1) & 1, (job.avail >> 2) & 1, (job.avail >> 3) & 1, (job.avail >> 4) & 1);
    for (const Splice& unit : job.splice) {
      if (unit.take) length += std::snprintf(text + length, sizeof text - length, " L%d.%d", unit.lane, unit.slot);
      else length += std::snprintf(text + length, sizeof text - length, " -");
    }
  }
  if (job.pu >= 0)
    std::snprintf(text + length, sizeof text - length, " PU %d candidate %d branch %d", job.pu, job.candidate,
                  job.branch);
  return text;
}

std::string describe(const Commit& commit) {
  char text[160];
  if (commit.from_loop) {
    std::snprintf(text, sizeof text, "lane %d commit of loop slot %d to %s 4x4 at (%d,%d) half %d", commit.lane,
                  commit.loop_slot, comp_name(commit.comp), 4 * commit.x4, 4 * commit.y4, int(commit.half));
    return text;
  }
  std::snprintf(text, sizeof text, "lane %d commit %s %dx%d at (%d,%d) buf %d half %d", commit.lane,
                comp_name(commit.comp), 1 << commit.log2_size, 1 << commit.log2_size, 4 * commit.x4,
                4 * commit.y4, int(commit.buf), int(commit.half));
  return text;
}

int store_address(int comp, int column, int row) {
  if (comp == tpz::kLuma) return 16 * row + column;
  return (comp == tpz::kCb ? kFsCbBase : kFsCrBase) + 8 * row + column;
}

std::vector<int> region_addresses(int comp, int x4, int y4, int log2_size) {
  std::vector<int> addresses;
  const int units = (1 << log2_size) / 4;
  for (int row = 0; row < units; ++row)
    for (int column = 0; column < units; ++column) addresses.push_back(store_address(comp, x4 + column, y4 + row));
  return addresses;
}

bool shares_words(const Job& a, const Job& b) {
  if (a.comp != b.comp) return false;
  const int a_units = (1 << a.log2_size) / 4, b_units = (1 << b.log2_size) / 4;
  return a.x4 < b.x4 + b_units && b.x4 < a.x4 + a_units && a.y4 < b.y4 + b_units && b.y4 < a.y4 + a_units;
}

// Expected result and scratch words of one job
void expect(Job& job, const Picture& picture, const Ctu& ctu, const tpz::Tables& tables) {
  const int size = 1 << job.log2_size;
  tpz::LaneJob lane_job;
  lane_job.component = job.comp;
  lane_job.log2_size = job.log2_size;
  lane_job.mode = job.mode;
  lane_job.refs = job.lane_refs.empty() ? job.refs : job.lane_refs;
  lane_job.qp = job.qp;
  lane_job.bit_depth = picture.bit_depth();
  lane_job.chroma_offset = job.comp == tpz::kCb ? picture.cb_offset : job.comp == tpz::kCr ? picture.cr_offset : 0;
  lane_job.strong_smooth = picture.strong;
  for (int y = 0; y < size; ++y)
    for (int x = 0; x < size; ++x) lane_job.original.push_back(ctu.sample(job.comp, 4 * job.x4 + x, 4 * job.y4 + y));
  const tpz::LaneResult result = tpz::code_lane_job(lane_job, tables);
  const int bit_depth = picture.bit_depth();
  job.strong_used = picture.strong && job.comp == tpz::kLuma &&
                    tpz::filter_references(lane_job.refs, job.log2_size, job.mode, true, true, bit_depth) !=
                        tpz::filter_references(lane_job.refs, job.log2_size, job.mode, true, false, bit_depth);

  job.sse = uint32_t(result.sse);
  job.rate = result.rate;
  job.cbf = result.cbf;
  job.max_level = job.clipped_levels = 0;
  for (int16_t level : result.levels) {
    job.max_level = std::max(job.max_level, std::abs(int(level)));
    job.clipped_levels += level == tpz::kLevelMax || level == tpz::kLevelMin;
  }
  job.bottom.assign(size, 0);
  job.right.assign(size, 0);
  for (int k = 0; k < size; ++k) {
    job.bottom[k] = result.recon[(size - 1) * size + k];
    job.right[k] = result.recon[k * size + size - 1];
  }

  job.words.clear();
  for (int by = 0; by < size / 4; ++by) {
    for (int bx = 0; bx < size / 4; ++bx) {
      FsWord word;
      word.addr = store_address(job.comp, job.x4 + bx, job.y4 + by);
      for (int k = 0; k < 16; ++k) {
        const int index = (4 * by + k / 4) * size + 4 * bx + k % 4;
        word.recon[k] = result.recon[index];
        word.levels[k] = result.levels[index];
      }
      job.words.push_back(word);
    }
  }
}

struct ScratchWord {
  bool valid = false;
  uint64_t cycle = 0;
  FsWord word;
};

class RdoBench : public UnitBench<Vtpz_rdo_tb, RdoBench> {
 public:
  explicit RdoBench(VerilatedContext* context);
  bool run(const TestSpec& spec);

 private:
  friend class UnitBench<Vtpz_rdo_tb, RdoBench>;
  void monitor();
  void reset();
  void drive_idle();
  void clear_run_state();

  void plan(const TestSpec& spec);
  void fill_ctu(Ctu& ctu, const Picture& picture);
  int add_job(int ctu, int lane, int comp, int x4, int y4, int log2_size, int mode, bool chain, bool buf);
  void add_commit(int lane, bool buf, int comp, int x4, int y4, int log2_size, bool half,
                  std::vector<int> prereqs);
  void claim_slot(int job, int slot = -1);
  void protect_commits(int job);
  void add_splice(int job, int unit, int source);
  void resolve_references(Job& job, bool returned);
  void add_loop_commit(int source, bool half, int comp, int x4, int y4);
  void plan_all_modes(int ctu);
  void plan_random(int ctu);
  void plan_tiles(int ctu);
  void plan_latency(int ctu);
  void plan_rate(int ctu);
  void plan_loop_units(int ctu);
  void plan_loop_chain(int ctu);
  void plan_shared_cache(int ctu);
  void plan_out_of_order(int ctu);
  void plan_chain_mix(int ctu);
  void plan_loop_slots(int ctu);
  void plan_trial(int ctu, int lane, int first_slot, int x4, int y4, int left_lane, int left_slot);
  void split_region(int ctu, int lane, bool buf, int comp, int x4, int y4, int log2_size, std::vector<int>& leaves);

  bool phase(int stop_after_jobs);
  void drive();
  bool job_blocked(const Job& job) const;
  bool commit_ready_to_offer(const Commit& commit) const;
  void present_job(int lane, Job& job);
  int free_id(int lane);
  void check_result(int lane, const Job& job);
  void measure();
  void measure_loop();
  void measure_overlap();
  void measure_out_of_order();
  void measure_loop_slots();

  LanePorts lanes_[2];
  const TestSpec* spec_ = nullptr;

  // Plan of one test
  std::vector<Ctu> ctus_;
  std::vector<Job> jobs_;
  std::vector<Commit> commits_;
  std::vector<int> lane_jobs_[2];
  std::vector<int> lane_commits_[2];

  // Loop slots while planning: latest loop job of each slot, and the jobs and commits that read it
  int next_slot_[2] = {0, 0};
  std::vector<int> pinned_;
  int slot_job_[2][kLoopSlots];
  std::vector<int> slot_readers_[2][kLoopSlots];
  std::vector<int> slot_commits_[2][kLoopSlots];

  // Run state
  int next_ctu_ = 0;
  bool ctu_offered_ = false;
  size_t job_head_[2] = {0, 0};
  size_t commit_head_[2] = {0, 0};
  int presenting_[2] = {-1, -1};
  int offering_commit_[2] = {-1, -1};
  int gap_[2] = {0, 0};
  std::map<int, int> inflight_[2];  // id to job index
  std::vector<int> accepted_order_[2];
  std::deque<int> open_commits_[2];
  std::array<std::array<ScratchWord, kFsWords>, 2> scratch_[2];
  std::array<ScratchWord, kLoopSlots> loop_store_[2];
  std::array<int, kLoopSlots> loop_owner_[2];
  uint64_t last_result_valid_[2] = {0, 0};
  int last_result_job_[2] = {-1, -1};
  bool held_valid_[2] = {false, false};
  std::vector<EData> held_payload_[2];
  int accepted_ = 0, delivered_ = 0, commits_done_ = 0, out_of_order_ = 0, paired_accepts_ = 0;
  uint64_t progress_cycle_ = 0;
  int next_id_ = 0;
};

// Lane n of the harness, in LanePorts order
#define RDO_LANE_PORTS(d, n)                                                                                         \
  LanePorts{&d.job##n##_valid, &d.job##n##_ready, &d.job##n##_id, &d.job##n##_tag, &d.job##n##_comp, &d.job##n##_x4, \
    &d.job##n##_y4, &d.job##n##_log2_size, &d.job##n##_mode, &d.job##n##_qp, &d.job##n##_chain,                      \
    &d.job##n##_scratch, &d.job##n##_ctu, &d.job##n##_loop, &d.job##n##_loop_slot, &d.job##n##_avail,                \
    &d.job##n##_splice, d.job##n##_refs.m_storage, &d.result##n##_valid, &d.result##n##_ready,                       \
    &d.result##n##_id, &d.result##n##_cbf, &d.result##n##_sse, &d.result##n##_rate,                                  \
    d.result##n##_bottom.m_storage, d.result##n##_right.m_storage, &d.commit##n##_valid, &d.commit##n##_ready,       \
    &d.commit##n##_from_loop, &d.commit##n##_loop_slot, &d.commit##n##_scratch, &d.commit##n##_comp,                 \
    &d.commit##n##_x4, &d.commit##n##_y4, &d.commit##n##_log2_size, &d.commit##n##_fs_half, &d.commit##n##_done,     \
    &d.fs##n##_en, &d.fs##n##_half, &d.fs##n##_addr, d.fs##n##_recon.m_storage, d.fs##n##_levels.m_storage}

RdoBench::RdoBench(VerilatedContext* context) : UnitBench(context) {
  Vtpz_rdo_tb& d = *dut_;
  lanes_[0] = RDO_LANE_PORTS(d, 0);
  lanes_[1] = RDO_LANE_PORTS(d, 1);
#undef RDO_LANE_PORTS

  tables_[0] = tpz::Tables::defaults();

  // Bank 1 gets unrelated costs so a wrong bank or index shows up in the rate
  std::mt19937_64 rng(99);
  tables_[1] = tables_[0];
  for (int index = 0; index < tpz::kNumCosts; ++index) tables_[1].cost[index] = uint8_t(rng());
}

void RdoBench::drive_idle() {
  dut_->cfg_write = 0;
  dut_->table_write = 0;
  dut_->ctu_valid = 0;
  for (LanePorts& lane : lanes_) {
    *lane.job_valid = 0;
    *lane.result_ready = 0;
    *lane.commit_valid = 0;
  }
}

// Ring entries and tables are written while reset is held
void RdoBench::reset() {
  in_reset_ = true;
  drive_idle();
  dut_->rst_n = 0;
  for (const Picture& picture : spec_->pictures) {
    dut_->cfg_write = 1;
    dut_->cfg_tag = picture.tag;
    dut_->cfg_pic_id = uint16_t(0x200 + picture.tag);
    dut_->cfg_width = 1920;
    dut_->cfg_height = 1088;
    dut_->cfg_bit_depth_10 = picture.bd10;
    dut_->cfg_bank = picture.bank;
    dut_->cfg_qp = picture.qp;
    dut_->cfg_cb_qp_offset = uint8_t(picture.cb_offset) & 0x1f;
    dut_->cfg_cr_qp_offset = uint8_t(picture.cr_offset) & 0x1f;
    dut_->cfg_strong_smooth = picture.strong;
    cycle();
  }
  dut_->cfg_write = 0;
  write_tables();
  for (int i = 0; i < 4; ++i) cycle();
  dut_->rst_n = 1;
  in_reset_ = false;
}

// Source field of a CTU: the CTU itself plus the neighbours any block of it can reference
void RdoBench::fill_ctu(Ctu& ctu, const Picture& picture) {
  const int max_value = picture.max_value();
  auto uniform = [&](int low, int high) { return low + int(rng_() % uint64_t(high - low + 1)); };
  const int base = uniform(0, max_value);
  const int slope_x = uniform(-3, 3), slope_y = uniform(-3, 3);
  for (int comp = 0; comp < 3; ++comp) {
    const int extent = comp == tpz::kLuma ? 64 : 32;
    const int width = 2 * extent + 1;
    ctu.extent[comp] = extent;
    ctu.field[comp].assign(size_t(width) * width, 0);
    for (int y = -1; y < 2 * extent; ++y) {
      for (int x = -1; x < 2 * extent; ++x) {
        int value = 0;
        switch (ctu.content) {
          case Content::kRandom: value = uniform(0, max_value); break;
          case Content::kSmooth:
            value = base + slope_x * x + slope_y * y + uniform(-max_value / 64, max_value / 64);
            break;
          case Content::kExtreme: value = (((x >> 2) ^ (y >> 1)) & 1) ? max_value : 0; break;
          case Content::kNoise: value = (rng_() & 1) ? max_value : 0; break;
          case Content::kFlat: value = base; break;
          case Content::kRamp: value = base + slope_x * x + slope_y * y; break;
          case Content::kWhite: value = max_value; break;
        }
        ctu.field[comp][size_t(y + 1) * width + x + 1] = tpz::clip3(0, max_value, value);
      }
    }
  }
  ctu.slot_image.assign(size_t(kSrcWords) * kWordSamples, 0);
  for (int y = 0; y < 64; ++y)
    for (int x = 0; x < 64; ++x) ctu.slot_image[(2 * y + x / 32) * kWordSamples + x % 32] = ctu.sample(0, x, y);
  for (int y = 0; y < 32; ++y) {
    for (int x = 0; x < 32; ++x) {
      ctu.slot_image[(128 + y) * kWordSamples + x] = ctu.sample(1, x, y);
      ctu.slot_image[(160 + y) * kWordSamples + x] = ctu.sample(2, x, y);
    }
  }
}

int RdoBench::add_job(int ctu_index, int lane, int comp, int x4, int y4, int log2_size, int mode, bool chain,
                      bool buf) {
  const Ctu& ctu = ctus_[ctu_index];
  const Picture& picture = spec_->pictures[ctu.picture];
  Job job;
  job.index = int(jobs_.size());
  job.lane = lane;
  job.ctu = ctu_index;
  job.tag = picture.tag;
  job.comp = comp;
  job.x4 = x4;
  job.y4 = y4;
  job.log2_size = log2_size;
  job.mode = mode;
  job.qp = ctu.qp;
  job.chain = chain;
  job.buf = buf;

  // References mostly from the field around the block, some random and some nearly linear
  const int size = 1 << log2_size;
  const int style = int(rng_() % 10);
  job.refs.assign(4 * size + 1, 0);
  const int x0 = 4 * x4, y0 = 4 * y4;
  const int max_value = picture.max_value();
  const int start = int(rng_() % uint64_t(max_value + 1));
  const int step = int(rng_() % 5) - 2;
  const bool zero = int(rng_() % 100) < spec_->zero_refs_percent;
  for (int k = 0; k <= 4 * size; ++k) {
    const int x = k <= 2 * size ? -1 : k - 2 * size - 1;
    const int y = k <= 2 * size ? 2 * size - 1 - k : -1;
    if (style < 7) job.refs[k] = ctu.sample(comp, x0 + x, y0 + y);
    else if (style < 9) job.refs[k] = tpz::clip3(0, max_value, start + step * (k - 2 * size) + int(rng_() % 3) - 1);
    else job.refs[k] = int(rng_() % uint64_t(max_value + 1));
    if (zero) job.refs[k] = 0;
  }
  expect(job, picture, ctu, tables_[picture.bank]);

  // The lane must ignore avail and splice of any job but a 4x4 luma one
  if (spec_->loop_noise && !(comp == tpz::kLuma && log2_size == 2)) {
    job.avail = int(rng_() % 32);
    for (Splice& unit : job.splice) {
      unit.take = rng_() & 1;
      unit.lane = int(rng_() & 1);
      unit.slot = int(rng_() % kLoopSlots);
    }
  }
  jobs_.push_back(job);
  lane_jobs_[lane].push_back(job.index);
  ctus_[ctu_index].jobs.push_back(job.index);
  return job.index;
}

void RdoBench::add_commit(int lane, bool buf, int comp, int x4, int y4, int log2_size, bool half,
                          std::vector<int> prereqs) {
  Commit commit;
  commit.lane = lane;
  commit.buf = buf;
  commit.comp = comp;
  commit.x4 = x4;
  commit.y4 = y4;
  commit.log2_size = log2_size;
  commit.half = half;
  commit.prereqs = std::move(prereqs);
  lane_commits_[lane].push_back(int(commits_.size()));
  commits_.push_back(commit);
}

// A loop job takes the given slot or the next slot of its lane that holds no pinned job, once every job reading
// the slot's last job has returned and every commit of it is done
void RdoBench::claim_slot(int index, int slot) {
  Job& job = jobs_[index];
  const int lane = job.lane;
  const auto pinned = [&](int s) {
    return std::find(pinned_.begin(), pinned_.end(), slot_job_[lane][s]) != pinned_.end();
  };
  if (slot < 0) {
    slot = next_slot_[lane];
    while (pinned(slot)) slot = (slot + 1) % kLoopSlots;
    next_slot_[lane] = (slot + 1) % kLoopSlots;
  } else if (pinned(slot)) {
    std::printf("testbench plan error: job %d claims slot %d of lane %d, which is pinned\n", index, slot, lane);
    std::exit(2);
  }
  job.loop = true;
  job.loop_slot = slot;
  job.wait_returned.insert(job.wait_returned.end(), slot_readers_[lane][slot].begin(),
                           slot_readers_[lane][slot].end());
  job.wait_commits.insert(job.wait_commits.end(), slot_commits_[lane][slot].begin(), slot_commits_[lane][slot].end());
  slot_job_[lane][slot] = index;
  slot_readers_[lane][slot].clear();
  slot_commits_[lane][slot].clear();
}

void RdoBench::add_splice(int index, int unit, int source) {
  Job& job = jobs_[index];
  const Job& from = jobs_[source];
  if (!from.loop || slot_job_[from.lane][from.loop_slot] != source) {
    std::printf("testbench plan error: job %d splices job %d, which no longer holds its slot\n", index, source);
    std::exit(2);
  }
  job.splice[unit] = Splice{true, from.lane, from.loop_slot, source};
  job.wait_taken.push_back(source);
  slot_readers_[from.lane][from.loop_slot].push_back(index);
}

// References as the lane must see them after splicing and substitution, from the model's edges of the source
// jobs or, once every source has returned, from the edges the lane returned
void RdoBench::resolve_references(Job& job, bool returned) {
  if (job.comp != tpz::kLuma || job.log2_size != 2) return;
  const Ctu& ctu = ctus_[job.ctu];
  const Picture& picture = spec_->pictures[ctu.picture];
  std::array<tpz::LoopEdges, kLoopUnits> edges;
  std::array<const tpz::LoopEdges*, kLoopUnits> splice{};
  std::array<bool, kLoopUnits> avail{};
  for (int unit = 0; unit < kLoopUnits; ++unit) {
    avail[unit] = (job.avail >> unit) & 1;
    if (!job.splice[unit].take) continue;
    const Job& from = jobs_[job.splice[unit].source];
    if (returned && from.seen_bottom.size() < 4) return;
    for (int k = 0; k < 4; ++k) {
      edges[unit].right[k] = returned ? from.seen_right[k] : from.right[k];
      edges[unit].bottom[k] = returned ? from.seen_bottom[k] : from.bottom[k];
    }
    splice[unit] = &edges[unit];
  }
  const std::vector<int> refs = tpz::loop_references(job.refs, splice, avail, picture.bit_depth());
  if (refs == job.lane_refs) return;
  job.lane_refs = refs;
  expect(job, picture, ctu, tables_[picture.bank]);
}

// A job waits for the last planned commit of its lane that copies any of its words, so that every job's words
// reach the final store before they are overwritten
void RdoBench::protect_commits(int index) {
  const Job& job = jobs_[index];
  for (auto it = lane_commits_[job.lane].rbegin(); it != lane_commits_[job.lane].rend(); ++it) {
    const Commit& commit = commits_[*it];
    if (commit.from_loop || commit.buf != job.buf) continue;
    Job region;
    region.comp = commit.comp;
    region.x4 = commit.x4;
    region.y4 = commit.y4;
    region.log2_size = commit.log2_size;
    if (!shares_words(job, region)) continue;
    jobs_[index].wait_commits.push_back(*it);
    return;
  }
}

void RdoBench::add_loop_commit(int source, bool half, int comp, int x4, int y4) {
  const Job& from = jobs_[source];
  add_commit(from.lane, rng_() & 1, comp, x4, y4, 2, half, {source});
  Commit& commit = commits_.back();
  commit.from_loop = true;
  commit.loop_slot = from.loop_slot;
  slot_commits_[from.lane][from.loop_slot].push_back(int(commits_.size()) - 1);
}

// Every component, size and mode once, at random aligned positions
void RdoBench::plan_all_modes(int ctu) {
  for (int comp = 0; comp < 3; ++comp) {
    if (spec_->chroma_only && comp == 0) continue;
    const int extent = comp == 0 ? 64 : 32;
    for (int log2_size = 2; log2_size <= 5; ++log2_size) {
      const int units = extent >> log2_size;
      for (int mode = 0; mode < tpz::kModeDiag + 1; ++mode) {
        const int lane = int(rng_() & 1);
        const int x4 = int(rng_() % units) << (log2_size - 2);
        const int y4 = int(rng_() % units) << (log2_size - 2);
        const bool chain = int(rng_() % 100) < spec_->chain_percent;
        const int job = add_job(ctu, lane, comp, x4, y4, log2_size, mode, chain, rng_() & 1);
        if (int(rng_() % 100) < spec_->commit_percent)
          add_commit(lane, jobs_[job].buf, comp, x4, y4, log2_size, rng_() & 1, {job});
      }
    }
  }
}

void RdoBench::plan_random(int ctu) {
  for (int n = 0; n < spec_->random_jobs; ++n) {
    int comp = int(rng_() % 4);
    comp = comp == 3 ? 0 : comp;
    if (spec_->chroma_only) comp = 1 + int(rng_() & 1);
    const int log2_size = 2 + int(rng_() % 4);
    const int units = (comp == 0 ? 64 : 32) >> log2_size;
    const int x4 = int(rng_() % units) << (log2_size - 2);
    const int y4 = int(rng_() % units) << (log2_size - 2);
    const int lane = int(rng_() & 1);
    const bool chain = int(rng_() % 100) < spec_->chain_percent;
    const int job = add_job(ctu, lane, comp, x4, y4, log2_size, int(rng_() % 35), chain, rng_() & 1);
    if (int(rng_() % 100) < spec_->commit_percent)
      add_commit(lane, jobs_[job].buf, comp, x4, y4, log2_size, rng_() & 1, {job});
  }
}

// Random quadtree of blocks in z-order
void RdoBench::split_region(int ctu, int lane, bool buf, int comp, int x4, int y4, int log2_size,
                            std::vector<int>& leaves) {
  const bool split = log2_size > 2 && rng_() % 100 < 55;
  if (!split) {
    leaves.push_back(add_job(ctu, lane, comp, x4, y4, log2_size, int(rng_() % 35), rng_() % 100 < 50, buf));
    return;
  }
  const int half = 1 << (log2_size - 3);
  for (int k = 0; k < 4; ++k)
    split_region(ctu, lane, buf, comp, x4 + (k & 1) * half, y4 + (k >> 1) * half, log2_size - 1, leaves);
}

// Regions tiled by jobs on one lane and buffer, then committed whole
void RdoBench::plan_tiles(int ctu) {
  for (int region = 0; region < 6; ++region) {
    const int lane = region & 1;
    const bool buf = (region >> 1) & 1;
    const int comp = region < 2 ? 0 : int(rng_() % 3);
    const int log2_size = 3 + int(rng_() % 3);
    const int units = (comp == 0 ? 64 : 32) >> log2_size;
    const int x4 = int(rng_() % units) << (log2_size - 2);
    const int y4 = int(rng_() % units) << (log2_size - 2);
    std::vector<int> leaves;
    split_region(ctu, lane, buf, comp, x4, y4, log2_size, leaves);
    add_commit(lane, buf, comp, x4, y4, log2_size, rng_() & 1, leaves);
  }
}

// Chain jobs on both lanes, each waiting for the result of the one before it and offered a few cycles after the
// last of its background blocks, so the blocks are still in the lane
void RdoBench::plan_latency(int ctu) {
  const int chain_log2 = spec_->chain_log2;
  std::vector<int> queued = spec_->queued_log2;
  if (queued.empty()) queued.push_back(spec_->background_log2);
  for (int lane = 0; lane < 2; ++lane) {
    int previous = -1;
    for (int n = 0; n < 12; ++n) {
      int background = -1, background_log2 = 2;
      for (int log2_size : queued) {
        const int bg_units = 64 >> log2_size;
        background = add_job(ctu, lane, 0, int(rng_() % bg_units) << (log2_size - 2),
                             int(rng_() % bg_units) << (log2_size - 2), log2_size, int(rng_() % 35), false, false);
        jobs_[background].after = previous;
        background_log2 = log2_size;
      }
      const int units = 64 >> chain_log2;
      const int job = add_job(ctu, lane, 0, int(rng_() % units) << (chain_log2 - 2),
                              int(rng_() % units) << (chain_log2 - 2), chain_log2, int(rng_() % 35), true, true);
      jobs_[job].after = previous;
      jobs_[job].delay = int(rng_() % 3);
      jobs_[job].after_taken = background;
      jobs_[job].taken_delay = 1 + int(rng_() % std::min(beats(background_log2), 24));
      previous = job;
    }
  }
}

// Back-to-back background jobs of one size on both lanes
void RdoBench::plan_rate(int ctu) {
  const int log2_size = spec_->rate_log2;
  for (int lane = 0; lane < 2; ++lane) {
    for (int n = 0; n < 48; ++n) {
      const int comp = spec_->chroma_only ? 1 + (n & 1) : 0;
      const int units = (comp == 0 ? 64 : 32) >> log2_size;
      add_job(ctu, lane, comp, int(rng_() % units) << (log2_size - 2), int(rng_() % units) << (log2_size - 2),
              log2_size, int(rng_() % 35), false, rng_() & 1);
    }
  }
}

// Every 4x4 luma mode with each reference unit spliced from its own lane and from the other one. Substitution
// starts from the spliced unit, or all, none or a random set of units is available.
void RdoBench::plan_loop_units(int ctu) {
  const int max_value = spec_->pictures[ctus_[ctu].picture].max_value();
  auto position = [&](int extent) { return int(rng_() % uint64_t(extent / 4)); };

  for (int mode = 0; mode < tpz::kModeDiag + 1; ++mode) {
    std::array<int, 2> sources;
    for (int lane = 0; lane < 2; ++lane) {
      sources[lane] = add_job(ctu, lane, tpz::kLuma, position(64), position(64), 2, int(rng_() % 35), rng_() & 1,
                              false);
      claim_slot(sources[lane]);
    }
    pinned_.assign(sources.begin(), sources.end());

    for (int unit = 0; unit < kLoopUnits; ++unit) {
      for (int other = 0; other < 2; ++other) {
        const int lane = int(rng_() & 1);
        const int index = add_job(ctu, lane, tpz::kLuma, position(64), position(64), 2, mode, rng_() & 1, rng_() & 1);
        add_splice(index, unit, sources[other ? 1 - lane : lane]);
        for (int u = 0; u < kLoopUnits; ++u)
          if (u != unit && rng_() % 100 < 30) add_splice(index, u, sources[rng_() & 1]);

        Job& job = jobs_[index];
        const int pattern = (mode + 2 * unit + other) % 4;
        job.avail = pattern == 0 ? (0x1f << unit) & 0x1f : pattern == 1 ? 0x1f : pattern == 2 ? 0 : int(rng_() % 32);
        constexpr int kUnitStart[kLoopUnits + 1] = {0, 4, 8, 9, 13, 17};
        for (int u = 0; u < kLoopUnits; ++u) {
          if (!job.splice[u].take && ((job.avail >> u) & 1)) continue;
          for (int k = kUnitStart[u]; k < kUnitStart[u + 1]; ++k) job.refs[k] = int(rng_() % uint64_t(max_value + 1));
        }
        resolve_references(job, false);

        // Loop slot and a copy of it to the final store, or scratch and a commit
        if (rng_() & 1) {
          claim_slot(index);
          if (rng_() % 100 < 50) add_loop_commit(index, rng_() & 1, tpz::kLuma, job.x4, job.y4);
        } else if (rng_() % 100 < 30) {
          add_commit(lane, job.buf, tpz::kLuma, job.x4, job.y4, 2, rng_() & 1, {index});
        }
      }
    }
    pinned_.clear();
  }

  // Chroma loop jobs
  for (int n = 0; n < 16; ++n) {
    const int comp = 1 + (n & 1);
    const int index = add_job(ctu, (n >> 1) & 1, comp, position(32), position(32), 2, int(rng_() % 35),
                              rng_() & 1, rng_() & 1);
    claim_slot(index);
    if (rng_() % 100 < 70) add_loop_commit(index, (n >> 2) & 1, comp, jobs_[index].x4, jobs_[index].y4);
  }
}

// A chain of 4x4 PUs in z-order with one candidate per lane. Each PU after the first is predicted from both
// candidates of the PU before it, so each lane takes the candidate spliced from branch A (lane 0's
// reconstruction) and then from branch B (lane 1's), and only the winner's branch is carried on.
void RdoBench::plan_loop_chain(int ctu_index) {
  const Ctu& ctu = ctus_[ctu_index];
  const int max_value = spec_->pictures[ctu.picture].max_value();
  const int region_x4 = 4 * int(rng_() % 4), region_y4 = 4 * int(rng_() % 4);
  const int pus = spec_->loop_pus;
  std::vector<std::array<std::array<int, 2>, 2>> pu_jobs(pus);
  std::vector<int> winner(pus), decided(pus);
  std::vector<int> region(16 * 16, 0);
  constexpr int kUnitDx[kLoopUnits] = {-1, -1, -1, 0, 1};
  constexpr int kUnitDy[kLoopUnits] = {1, 0, -1, -1, -1};

  auto z_order = [](int x, int y) { return (x & 1) | ((y & 1) << 1) | ((x & 2) << 1) | ((y & 2) << 2); };
  auto survivor = [&](int pu, int candidate) { return pu_jobs[pu][candidate][pu == 0 ? 0 : winner[pu - 1]]; };

  for (int pu = 0; pu < pus; ++pu) {
    const int px = (pu & 1) | ((pu >> 1) & 2), py = ((pu >> 1) & 1) | ((pu >> 2) & 2);
    const int branches = pu == 0 ? 1 : 2;
    winner[pu] = int(rng_() & 1);
    for (int branch = 0; branch < branches; ++branch) {
      for (int lane = 0; lane < 2; ++lane) {
        const int index = add_job(ctu_index, lane, tpz::kLuma, region_x4 + px, region_y4 + py, 2,
                                  int(rng_() % 35), true, false);
        claim_slot(index);
        Job& job = jobs_[index];
        job.pu = pu;
        job.candidate = lane;
        job.branch = branch;
        job.avail = 0;
        pu_jobs[pu][lane][branch] = index;

        // Each unit is spliced from the last two PUs, taken from the decided reconstruction of an older one,
        // read from the CTU's neighbours outside the region, or left to substitution
        for (int unit = 0; unit < kLoopUnits; ++unit) {
          const int nx = px + kUnitDx[unit], ny = py + kUnitDy[unit];
          const bool inside = nx >= 0 && nx < 4 && ny >= 0 && ny < 4;
          const int neighbour = inside ? z_order(nx, ny) : -1;
          const bool available = inside ? neighbour < pu : ny < 4;
          if (available) job.avail |= 1 << unit;
          constexpr int kUnitStart[kLoopUnits + 1] = {0, 4, 8, 9, 13, 17};
          for (int k = kUnitStart[unit]; k < kUnitStart[unit + 1]; ++k) {
            const int x = k <= 8 ? -1 : k - 9, y = k <= 8 ? 7 - k : -1;
            const int rx = 4 * px + x, ry = 4 * py + y;
            if (!available || (inside && neighbour >= pu - 2)) job.refs[k] = int(rng_() % uint64_t(max_value + 1));
            else if (inside) job.refs[k] = region[ry * 16 + rx];
            else job.refs[k] = ctu.sample(tpz::kLuma, 4 * region_x4 + rx, 4 * region_y4 + ry);
          }
          if (!available || !inside) continue;
          if (neighbour == pu - 1) {
            const int source = survivor(pu - 1, branch);
            add_splice(index, unit, source);
            jobs_[index].loop_source = source;
          } else if (neighbour == pu - 2) {
            add_splice(index, unit, decided[pu - 2]);
          }
        }
        resolve_references(jobs_[index], false);
      }
    }

    // The winner's reconstruction goes to the final store and stands in for the PU from now on
    decided[pu] = survivor(pu, winner[pu]);
    const Job& chosen = jobs_[decided[pu]];
    for (int k = 0; k < 16; ++k) region[(4 * py + k / 4) * 16 + 4 * px + k % 4] = chosen.words[0].recon[k];
    add_loop_commit(decided[pu], (ctu_index + pu) & 1, tpz::kLuma, chosen.x4, chosen.y4);

    // A block-path job in flight beside the chain
    if (pu % 4 == 1) {
      const int log2_size = 3 + (pu / 4) % 3;
      const int units = 64 >> log2_size;
      add_job(ctu_index, (pu / 4) & 1, tpz::kLuma, int(rng_() % units) << (log2_size - 2),
              int(rng_() % units) << (log2_size - 2), log2_size, int(rng_() % 35), false, rng_() & 1);
    }

    // Blocks of 8x8 to 32x32 on both lanes at every PU, chain and background, so both lanes predict blocks
    // while the loop runs
    if (spec_->loop_beside_traffic) {
      for (int lane = 0; lane < 2; ++lane) {
        const int log2_size = 3 + int(rng_() % 3);
        const int units = 64 >> log2_size;
        const int comp = int(rng_() % 3);
        const int extent = comp == tpz::kLuma ? units : std::max(1, units / 2);
        const int index = add_job(ctu_index, lane, comp, int(rng_() % uint64_t(extent)) << (log2_size - 2),
                                  int(rng_() % uint64_t(extent)) << (log2_size - 2), log2_size, int(rng_() % 35),
                                  rng_() % 100 < 40, rng_() & 1);
        protect_commits(index);
      }
    }

    // Chain blocks that the lane reads out ahead of the background ones
    if (spec_->loop_beside_chains && pu % 4 != 1) {
      const int log2_size = 3 + pu % 3;
      const int units = 64 >> log2_size;
      add_job(ctu_index, (pu / 2) & 1, tpz::kLuma, int(rng_() % units) << (log2_size - 2),
              int(rng_() % units) << (log2_size - 2), log2_size, int(rng_() % 35), pu % 4 != 3, rng_() & 1);
    }
  }
}

// Both lanes on one CTU while the next one fills, on the same block or on different blocks in the same cycle
void RdoBench::plan_shared_cache(int ctu) {
  for (int n = 0; n < 72; ++n) {
    const int pick = int(rng_() % 10);
    const int log2_size = pick < 6 ? 2 : pick < 9 ? 3 : 4;
    const bool same = !(n & 1);
    int comp = 0, x4 = 0, y4 = 0;
    for (int lane = 0; lane < 2; ++lane) {
      if (lane == 0 || !same) {
        comp = int(rng_() % 3);
        const int units = (comp == 0 ? 64 : 32) >> log2_size;
        x4 = int(rng_() % units) << (log2_size - 2);
        y4 = int(rng_() % units) << (log2_size - 2);
      }
      const int job = add_job(ctu, lane, comp, x4, y4, log2_size, int(rng_() % 35), rng_() % 100 < 30, rng_() & 1);
      if (int(rng_() % 100) < spec_->commit_percent)
        add_commit(lane, jobs_[job].buf, comp, x4, y4, log2_size, rng_() & 1, {job});
    }
  }
}

// Every pairing of a background block and a chain block on both lanes. The chain job is offered a few cycles
// after its background block is taken, and both are committed. A background block is committed after the next
// chain block, so the chain commit can run while the background block is still in the lane. Its words must then
// stay clear of the next background block.
void RdoBench::plan_out_of_order(int ctu) {
  auto position = [&](int comp, int log2_size) {
    const int units = (comp == tpz::kLuma ? 64 : 32) >> log2_size;
    return int(rng_() % uint64_t(units)) << (log2_size - 2);
  };
  auto commit_job = [&](int index) {
    const Job& job = jobs_[index];
    add_commit(job.lane, job.buf, job.comp, job.x4, job.y4, job.log2_size, rng_() & 1, {index});
  };
  for (int lane = 0; lane < 2; ++lane) {
    const bool chain_buf = (lane + ctu) & 1;
    int previous = -1, previous_background = -1;
    for (int background_log2 = 2; background_log2 <= 5; ++background_log2) {
      for (int chain_log2 = 2; chain_log2 <= 5; ++chain_log2) {
        Job region;
        region.log2_size = background_log2;
        do {
          region.comp = int(rng_() % 3);
          region.x4 = position(region.comp, background_log2);
          region.y4 = position(region.comp, background_log2);
        } while (previous_background >= 0 && shares_words(region, jobs_[previous_background]));
        const int background = add_job(ctu, lane, region.comp, region.x4, region.y4, background_log2,
                                       int(rng_() % 35), false, !chain_buf);
        jobs_[background].after = previous;
        protect_commits(background);

        const int cx4 = position(tpz::kLuma, chain_log2), cy4 = position(tpz::kLuma, chain_log2);
        const int chain = add_job(ctu, lane, tpz::kLuma, cx4, cy4, chain_log2, int(rng_() % 35), true, chain_buf);
        Job& job = jobs_[chain];
        job.after = previous;
        job.delay = int(rng_() % 3);
        job.after_taken = background;
        job.taken_delay = 1 + int(rng_() % std::min(beats(background_log2), 24));
        protect_commits(chain);

        commit_job(chain);
        if (previous_background >= 0) commit_job(previous_background);
        previous = chain;
        previous_background = background;
      }
    }
    commit_job(previous_background);
  }
}

// Runs of chain jobs behind background blocks of any size and component, with 4x4 loop jobs between them. A
// chain job waits for the result of the chain job before it on its lane, as the next block of a hypothesis does.
void RdoBench::plan_chain_mix(int ctu) {
  constexpr int kChainSizes[] = {2, 3, 3, 3, 4, 4, 5};
  constexpr int kBackgroundSizes[] = {2, 3, 4, 4, 5, 5};
  int last_chain[2] = {-1, -1};
  int last_loop = -1;
  for (int n = 0; n < spec_->random_jobs; ++n) {
    const int lane = int(rng_() & 1);
    const int pick = int(rng_() % 100);
    int comp = int(rng_() % 4);
    comp = comp == 3 ? 0 : comp;

    // Loop job, sometimes splicing its left unit from the loop job before it
    if (pick >= spec_->chain_percent && pick < spec_->chain_percent + 15) {
      const int index = add_job(ctu, lane, comp, int(rng_() % (comp ? 8 : 16)), int(rng_() % (comp ? 8 : 16)), 2,
                                int(rng_() % 35), true, false);
      if (comp == tpz::kLuma && last_loop >= 0 && jobs_[last_loop].comp == tpz::kLuma && (rng_() & 1)) {
        add_splice(index, 1, last_loop);
        resolve_references(jobs_[index], false);
      }
      claim_slot(index);
      if (rng_() & 1) add_loop_commit(index, rng_() & 1, comp, jobs_[index].x4, jobs_[index].y4);
      last_loop = index;
      continue;
    }

    const bool chain = pick < spec_->chain_percent;
    if (chain) comp = tpz::kLuma;
    const int log2_size = chain ? kChainSizes[rng_() % 7] : kBackgroundSizes[rng_() % 6];
    const int units = (comp == tpz::kLuma ? 64 : 32) >> log2_size;
    const int x4 = int(rng_() % uint64_t(units)) << (log2_size - 2);
    const int y4 = int(rng_() % uint64_t(units)) << (log2_size - 2);
    const int index = add_job(ctu, lane, comp, x4, y4, log2_size, int(rng_() % 35), chain, rng_() & 1);
    if (chain) {
      jobs_[index].after = last_chain[lane];
      jobs_[index].delay = int(rng_() % 3);
      last_chain[lane] = index;
    }
    protect_commits(index);
    if (int(rng_() % 100) < spec_->commit_percent)
      add_commit(lane, jobs_[index].buf, comp, x4, y4, log2_size, rng_() & 1, {index});
  }
}

// Four 4x4 loop jobs of an 8x8 block in slots first_slot to first_slot + 3, each splicing the sub-blocks
// before it in z-order and, when left_slot is set, the right sub-blocks of the group to its left
void RdoBench::plan_trial(int ctu, int lane, int first_slot, int x4, int y4, int left_lane, int left_slot) {
  constexpr int kUnitDx[kLoopUnits] = {-1, -1, -1, 0, 1};
  constexpr int kUnitDy[kLoopUnits] = {1, 0, -1, -1, -1};
  constexpr int kUnitStart[kLoopUnits + 1] = {0, 4, 8, 9, 13, 17};
  const int max_value = spec_->pictures[ctus_[ctu].picture].max_value();
  std::array<int, 4> group{};
  for (int b = 0; b < 4; ++b) {
    const int bx = b & 1, by = b >> 1;
    const int index = add_job(ctu, lane, tpz::kLuma, x4 + bx, y4 + by, 2, int(rng_() % 35), true, false);
    Job& job = jobs_[index];
    job.avail = 0;
    for (int unit = 0; unit < kLoopUnits; ++unit) {
      const int nx = bx + kUnitDx[unit], ny = by + kUnitDy[unit];
      const bool inside = nx >= 0 && nx < 2 && ny >= 0 && ny < 2;
      const bool coded = inside && nx + 2 * ny < b;
      const bool from_left = !inside && nx < 0 && ny >= 0 && ny < 2 && left_slot >= 0;
      const bool available = coded || from_left || (!inside && ny < 0) || (!inside && nx < 0 && ny < 2);
      if (available) job.avail |= 1 << unit;
      if (coded || from_left || !available)
        for (int k = kUnitStart[unit]; k < kUnitStart[unit + 1]; ++k)
          jobs_[index].refs[k] = int(rng_() % uint64_t(max_value + 1));
      if (coded) add_splice(index, unit, group[nx + 2 * ny]);
      if (from_left) add_splice(index, unit, slot_job_[left_lane][left_slot + 1 + 2 * ny]);
    }
    resolve_references(jobs_[index], false);
    claim_slot(index, first_slot + b);
    group[b] = index;
  }
  for (int b = 0; b < 4; ++b)
    add_loop_commit(group[b], (ctu + b) & 1, tpz::kLuma, jobs_[group[b]].x4, jobs_[group[b]].y4);
}

// Loop jobs in all 16 slots of both lanes at once, so slots s and s + 8 hold different blocks. Jobs on either lane
// then splice from the upper slots, every slot is committed, and two rounds of split trial groups reuse slots
// 8 to 15.
void RdoBench::plan_loop_slots(int ctu) {
  const int max_value = spec_->pictures[ctus_[ctu].picture].max_value();
  constexpr int kUnitStart[kLoopUnits + 1] = {0, 4, 8, 9, 13, 17};
  std::array<std::array<int, kLoopSlots>, 2> sources{};
  for (int slot = 0; slot < kLoopSlots; ++slot) {
    for (int lane = 0; lane < 2; ++lane) {
      const int comp = slot % 8 == 7 ? 1 + lane : tpz::kLuma;
      const int extent = comp == tpz::kLuma ? 16 : 8;
      const int index = add_job(ctu, lane, comp, int(rng_() % uint64_t(extent)), int(rng_() % uint64_t(extent)), 2,
                                int(rng_() % 35), rng_() & 1, false);
      claim_slot(index, slot);
      sources[lane][slot] = index;
    }
  }

  // Splices from the upper slots, with the lower twin of the same slot on some other unit
  for (int n = 0; n < 32; ++n) {
    const int lane = n & 1;
    const int index = add_job(ctu, lane, tpz::kLuma, int(rng_() % 16), int(rng_() % 16), 2, int(rng_() % 35),
                              rng_() & 1, rng_() & 1);
    const int high = 8 + (n / 2) % 7;
    const int unit = (n / 2) % kLoopUnits;
    add_splice(index, unit, sources[(n >> 2) & 1][high]);
    const int twin_unit = (unit + 1 + int(rng_() % 4)) % kLoopUnits;
    add_splice(index, twin_unit, sources[rng_() & 1][high - 8]);
    Job& job = jobs_[index];
    job.avail = rng_() % 100 < 50 ? 0x1f : int(rng_() % 32);
    for (int u = 0; u < kLoopUnits; ++u) {
      if (!job.splice[u].take && ((job.avail >> u) & 1)) continue;
      for (int k = kUnitStart[u]; k < kUnitStart[u + 1]; ++k) job.refs[k] = int(rng_() % uint64_t(max_value + 1));
    }
    resolve_references(job, false);
    if (rng_() % 100 < 40) add_commit(lane, job.buf, tpz::kLuma, job.x4, job.y4, 2, rng_() & 1, {index});
  }

  // Every slot to the final store, the upper ones first
  for (int step = 0; step < kLoopSlots; ++step) {
    const int slot = (step + 8) % kLoopSlots;
    for (int lane = 0; lane < 2; ++lane) {
      const Job& source = jobs_[sources[lane][slot]];
      add_loop_commit(source.index, (slot + lane) & 1, source.comp, source.x4, source.y4);
    }
  }

  // Split trial groups on lane 1 in slots 8 to 11 beside groups on lane 0 in slots 12 to 15 to their right
  for (int round = 0; round < 2; ++round) {
    const int x4 = 2 * int(rng_() % 7), y4 = 2 * int(rng_() % 8);
    plan_trial(ctu, 1, 8, x4, y4, -1, -1);
    plan_trial(ctu, 0, 12, x4 + 2, y4, 1, 8);
  }
}

void RdoBench::plan(const TestSpec& spec) {
  ctus_.clear();
  jobs_.clear();
  commits_.clear();
  for (int lane = 0; lane < 2; ++lane) {
    lane_jobs_[lane].clear();
    lane_commits_[lane].clear();
    next_slot_[lane] = 0;
    pinned_.clear();
    for (int slot = 0; slot < kLoopSlots; ++slot) {
      slot_job_[lane][slot] = -1;
      slot_readers_[lane][slot].clear();
      slot_commits_[lane][slot].clear();
    }
  }
  for (int index = 0; index < spec.ctus; ++index) {
    Ctu ctu;
    ctu.picture = index % int(spec.pictures.size());
    ctu.qp = spec.qps.empty() ? spec.pictures[ctu.picture].qp : spec.qps[index % spec.qps.size()];
    ctu.content = spec.contents[index % spec.contents.size()];
    fill_ctu(ctu, spec.pictures[ctu.picture]);
    ctus_.push_back(std::move(ctu));
    switch (spec.pattern) {
      case Pattern::kAllModes: plan_all_modes(index); break;
      case Pattern::kRandom: plan_random(index); break;
      case Pattern::kTiles: plan_tiles(index); break;
      case Pattern::kLatency: plan_latency(index); break;
      case Pattern::kRate: plan_rate(index); break;
      case Pattern::kLoopUnits: plan_loop_units(index); break;
      case Pattern::kLoopChain: plan_loop_chain(index); break;
      case Pattern::kSharedCache: plan_shared_cache(index); break;
      case Pattern::kOutOfOrder: plan_out_of_order(index); break;
      case Pattern::kChainMix: plan_chain_mix(index); break;
      case Pattern::kLoopSlots: plan_loop_slots(index); break;
    }
  }
}

void RdoBench::clear_run_state() {
  next_ctu_ = 0;
  ctu_offered_ = false;
  for (int lane = 0; lane < 2; ++lane) {
    job_head_[lane] = commit_head_[lane] = 0;
    presenting_[lane] = offering_commit_[lane] = -1;
    gap_[lane] = 0;
    inflight_[lane].clear();
    accepted_order_[lane].clear();
    open_commits_[lane].clear();
    held_valid_[lane] = false;
    for (auto& buffer : scratch_[lane])
      for (ScratchWord& word : buffer) word = ScratchWord();
    for (ScratchWord& word : loop_store_[lane]) word = ScratchWord();
    loop_owner_[lane].fill(-1);
    last_result_valid_[lane] = ~uint64_t(0) - 1;
    last_result_job_[lane] = -1;
  }
  clear_slots();
  for (Ctu& ctu : ctus_) {
    ctu.started = ctu.released = false;
    ctu.slot = -1;
    ctu.reads = 0;
  }
  for (Job& job : jobs_) {
    job.id = -1;
    job.accepted = job.delivered = job.seen_valid = job.port_clear = false;
    job.seen_bottom.clear();
    job.seen_right.clear();
  }
  for (Commit& commit : commits_) {
    commit.words.clear();
    commit.written.clear();
    commit.done = false;
  }
  accepted_ = delivered_ = commits_done_ = out_of_order_ = paired_accepts_ = 0;
}

// A job may not write scratch words that an open commit of its lane still has to read
bool RdoBench::job_blocked(const Job& job) const {
  if (!ctus_[job.ctu].started) return true;
  if (job.after >= 0) {
    const Job& before = jobs_[job.after];
    if (!before.delivered || cycle_ < before.deliver_cycle + 1 + uint64_t(job.delay)) return true;
  }
  if (job.after_taken >= 0) {
    const Job& before = jobs_[job.after_taken];
    if (!before.accepted || cycle_ < before.accept_cycle + uint64_t(job.taken_delay)) return true;
  }
  for (int index : job.wait_taken)
    if (!jobs_[index].accepted) return true;
  for (int index : job.wait_returned)
    if (!jobs_[index].delivered) return true;
  for (int index : job.wait_commits)
    if (!commits_[index].done) return true;
  if (job.loop) return false;

  // A chain job may overtake a background block, so their scratch writes could then land in either order. We
  // keep jobs of the two kinds off each other's words while both are in flight, as the tree does.
  for (const auto& entry : inflight_[job.lane]) {
    const Job& other = jobs_[entry.second];
    if (!other.loop && other.chain != job.chain && other.buf == job.buf && shares_words(job, other)) return true;
  }
  std::vector<int> open(open_commits_[job.lane].begin(), open_commits_[job.lane].end());
  if (offering_commit_[job.lane] >= 0) open.push_back(offering_commit_[job.lane]);
  for (int index : open) {
    const Commit& commit = commits_[index];
    if (commit.from_loop || commit.buf != job.buf) continue;
    for (int address : region_addresses(commit.comp, commit.x4, commit.y4, commit.log2_size))
      for (const FsWord& word : job.words)
        if (word.addr == address) return true;
  }
  return false;
}

// A commit goes out once every word it copies was delivered in an earlier cycle, with no job in flight on them
// and no other lane's open commit writing the same store words
bool RdoBench::commit_ready_to_offer(const Commit& commit) const {
  for (int prereq : commit.prereqs)
    if (!jobs_[prereq].delivered) return false;
  const std::vector<int> addresses = region_addresses(commit.comp, commit.x4, commit.y4, commit.log2_size);
  if (commit.from_loop) {
    const ScratchWord& word = loop_store_[commit.lane][commit.loop_slot];
    if (!word.valid || word.cycle >= cycle_) return false;
  }
  for (int address : addresses) {
    if (commit.from_loop) break;
    const ScratchWord& word = scratch_[commit.lane][commit.buf][address];
    if (!word.valid || word.cycle >= cycle_) return false;
  }
  std::vector<int> busy;
  for (const auto& entry : inflight_[commit.lane]) busy.push_back(entry.second);
  if (presenting_[commit.lane] >= 0) busy.push_back(presenting_[commit.lane]);
  for (int index : busy) {
    const Job& job = jobs_[index];
    if (commit.from_loop) {
      if (job.loop && job.loop_slot == commit.loop_slot) return false;
      continue;
    }
    if (job.loop || job.buf != commit.buf) continue;
    for (const FsWord& word : job.words)
      if (std::find(addresses.begin(), addresses.end(), word.addr) != addresses.end()) return false;
  }
  std::vector<int> open(open_commits_[1 - commit.lane].begin(), open_commits_[1 - commit.lane].end());
  if (offering_commit_[1 - commit.lane] >= 0) open.push_back(offering_commit_[1 - commit.lane]);
  for (int index : open) {
    const Commit& other = commits_[index];
    if (other.half != commit.half) continue;
    for (int address : region_addresses(other.comp, other.x4, other.y4, other.log2_size))
      if (std::find(addresses.begin(), addresses.end(), address) != addresses.end()) return false;
  }
  return true;
}

// IDs are unique among the jobs in flight or offered on both lanes
int RdoBench::free_id(int lane) {
  for (int attempt = 0; attempt < 256; ++attempt) {
    next_id_ = (next_id_ + 1) & 0xff;
    const int other = presenting_[1 - lane];
    if (!inflight_[0].count(next_id_) && !inflight_[1].count(next_id_) && (other < 0 || jobs_[other].id != next_id_))
      return next_id_;
  }
  return -1;
}

void RdoBench::present_job(int lane, Job& job) {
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
  *ports.job_chain = job.chain;
  *ports.job_scratch = job.buf;
  *ports.job_ctu = job.ctu & 1;
  *ports.job_loop = job.loop;
  *ports.job_loop_slot = uint8_t(job.loop_slot);
  *ports.job_avail = uint8_t(job.avail);
  IData splice = 0;
  for (int unit = 0; unit < kLoopUnits; ++unit) {
    const Splice& field = job.splice[unit];
    splice |= IData((int(field.take) << 5) | (field.lane << 4) | field.slot) << (6 * unit);
  }
  *ports.job_splice = splice;

  // Entries above 4N are don't-care, so they carry noise. The bits above the port in its top word must stay
  // clear, because Verilator ORs them into the neighbouring job fields.
  constexpr int kRefBits = kMaxRefs * kSampleW;
  for (int word = 0; word < (kRefBits + 31) / 32; ++word) ports.job_refs[word] = EData(rng_());
  ports.job_refs[kRefBits / 32] &= (EData(1) << (kRefBits % 32)) - 1;
  for (size_t k = 0; k < job.refs.size(); ++k) set_field(ports.job_refs, kSampleW * int(k), kSampleW, job.refs[k]);
}

void RdoBench::check_result(int lane, const Job& job) {
  const LanePorts& ports = lanes_[lane];
  const int size = 1 << job.log2_size;
  const std::string text = describe(job);
  const int errors_before = errors_;
  if (*ports.result_sse != job.sse) error("%s: sse expected %u seen %u", text.c_str(), job.sse, *ports.result_sse);
  if (*ports.result_rate != job.rate)
    error("%s: rate expected %u seen %u", text.c_str(), job.rate, *ports.result_rate);
  if (bool(*ports.result_cbf) != job.cbf)
    error("%s: cbf expected %d seen %d", text.c_str(), int(job.cbf), int(*ports.result_cbf));
  for (int k = 0; k < size; ++k) {
    const int bottom = int(get_field(ports.result_bottom, kSampleW * k, kSampleW));
    if (bottom != job.bottom[k]) {
      error("%s: bottom[%d] expected %d seen %d", text.c_str(), k, job.bottom[k], bottom);
      break;
    }
  }
  for (int k = 0; k < size; ++k) {
    const int right = int(get_field(ports.result_right, kSampleW * k, kSampleW));
    if (right != job.right[k]) {
      error("%s: right[%d] expected %d seen %d", text.c_str(), k, job.right[k], right);
      break;
    }
  }

  // References the lane should have used after splicing and substitution
  if (errors_ > errors_before && errors_before < kMaxErrorLines && !job.lane_refs.empty()) {
    std::string refs;
    for (int value : job.lane_refs) refs += " " + std::to_string(value);
    std::printf("INFO %s: job %d references%s\n", spec_->name.c_str(), job.index, refs.c_str());
  }
}

void RdoBench::monitor() {
  if (in_reset_) return;

  // CTU start
  if (dut_->ctu_valid && dut_->ctu_ready) {
    Ctu& ctu = ctus_[next_ctu_];
    ctu.started = true;
    ctu.start_cycle = cycle_;
    slot_owner_[ctu.slot] = next_ctu_;
    ctu_offered_ = false;
    ++next_ctu_;
    progress_cycle_ = cycle_;
  }

  // Slot reads and return
  if (dut_->src_en) {
    const int owner = take_source_read("rdo");
    if (owner >= 0) ++ctus_[owner].reads;
  }
  if (dut_->release_valid) {
    const int slot = dut_->release_slot;
    if (slot >= kNumSlots || slot_owner_[slot] < 0) {
      error("return of slot %d, which rdo does not hold", slot);
    } else {
      Ctu& ctu = ctus_[slot_owner_[slot]];
      ctu.released = true;
      ctu.release_cycle = cycle_;
      slot_owner_[slot] = -1;
    }
  }

  paired_accepts_ += *lanes_[0].job_valid && *lanes_[0].job_ready && *lanes_[1].job_valid && *lanes_[1].job_ready;
  for (int lane = 0; lane < 2; ++lane) {
    LanePorts& ports = lanes_[lane];

    // Job handshake
    if (*ports.job_valid && *ports.job_ready) {
      Job& job = jobs_[presenting_[lane]];
      if (spec_->early_ctu && ctus_[job.ctu].reads < kSrcWords)
        error("%s: taken after %d of %d slot reads of the fill of its cache half", describe(job).c_str(),
              ctus_[job.ctu].reads, kSrcWords);
      job.accepted = true;
      job.accept_cycle = cycle_;
      inflight_[lane][job.id] = job.index;
      accepted_order_[lane].push_back(job.index);
      presenting_[lane] = -1;
      ++job_head_[lane];
      ++accepted_;
      progress_cycle_ = cycle_;
    }

    // Result payload holds while stalled
    std::vector<EData> payload(22);
    payload[0] = *ports.result_id | (EData(*ports.result_cbf) << 8);
    payload[1] = *ports.result_sse ^ (EData(*ports.result_rate) << 7);
    for (int word = 0; word < 10; ++word) {
      payload[2 + word] = ports.result_bottom[word];
      payload[12 + word] = ports.result_right[word];
    }
    if (held_valid_[lane]) {
      if (!*ports.result_valid) error("lane %d result valid dropped before it was taken", lane);
      else if (payload != held_payload_[lane]) error("lane %d result payload changed while stalled", lane);
    }
    held_valid_[lane] = *ports.result_valid && !*ports.result_ready;
    held_payload_[lane] = payload;

    // Results matched by ID
    if (*ports.result_valid) {
      auto match = inflight_[lane].find(*ports.result_id);
      const int matched = match == inflight_[lane].end() ? -1 : match->second;
      if (matched < 0) {
        if (*ports.result_ready) error("lane %d result id %d with no such job in flight", lane, *ports.result_id);
      } else {
        Job& job = jobs_[matched];
        if (!job.seen_valid) {
          job.seen_valid = true;
          job.valid_cycle = cycle_;
          // The result port was free for this result a cycle earlier, or took the result of an earlier 4x4 job
          // that left on time, which the short path keeps one cycle ahead
          job.port_clear = last_result_valid_[lane] + 1 != cycle_;
          if (!job.port_clear && last_result_job_[lane] >= 0) {
            const Job& before = jobs_[last_result_job_[lane]];
            job.port_clear = before.log2_size == 2 && before.port_clear && before.valid_cycle + 1 == cycle_ &&
                             before.accept_cycle < job.accept_cycle;
          }
          const int size = 1 << job.log2_size;
          job.seen_bottom.resize(size);
          job.seen_right.resize(size);
          for (int k = 0; k < size; ++k) {
            job.seen_bottom[k] = int(get_field(ports.result_bottom, kSampleW * k, kSampleW));
            job.seen_right[k] = int(get_field(ports.result_right, kSampleW * k, kSampleW));
          }
          if (job.spliced()) resolve_references(job, true);
        }
        if (*ports.result_ready) {
          check_result(lane, job);
          for (int older : accepted_order_[lane]) {
            if (older == job.index) break;
            if (!jobs_[older].delivered) {
              ++out_of_order_;
              break;
            }
          }
          job.delivered = true;
          job.deliver_cycle = cycle_;
          inflight_[lane].erase(match);
          if (job.loop) {
            ScratchWord& entry = loop_store_[lane][job.loop_slot];
            entry.valid = true;
            entry.cycle = cycle_;
            entry.word = job.words[0];
            loop_owner_[lane][job.loop_slot] = job.index;
          }
          for (const FsWord& word : job.words) {
            if (job.loop) break;
            ScratchWord& entry = scratch_[lane][job.buf][word.addr];
            entry.valid = true;
            entry.cycle = cycle_;
            entry.word = word;
          }
          ++delivered_;
          progress_cycle_ = cycle_;
        }
      }
      last_result_valid_[lane] = cycle_;
      last_result_job_[lane] = matched;
    }

    // Commit handshake takes its words from the scratch model
    if (*ports.commit_valid && *ports.commit_ready) {
      Commit& commit = commits_[offering_commit_[lane]];
      if (commit.from_loop) {
        FsWord word = loop_store_[lane][commit.loop_slot].word;
        word.addr = store_address(commit.comp, commit.x4, commit.y4);
        commit.words.push_back(word);
        if (loop_owner_[lane][commit.loop_slot] != commit.prereqs[0])
          error("%s: testbench slot holds job %d, not job %d", describe(commit).c_str(),
                loop_owner_[lane][commit.loop_slot], commit.prereqs[0]);
      }
      for (int address : region_addresses(commit.comp, commit.x4, commit.y4, commit.log2_size))
        if (!commit.from_loop) commit.words.push_back(scratch_[lane][commit.buf][address].word);
      commit.written.assign(commit.words.size(), false);
      commit.take_cycle = cycle_;
      open_commits_[lane].push_back(offering_commit_[lane]);
      offering_commit_[lane] = -1;
      ++commit_head_[lane];
      progress_cycle_ = cycle_;
    }

    // Final store writes belong to the open commits of the lane
    if (*ports.fs_en) {
      const int address = *ports.fs_addr;
      const bool half = *ports.fs_half;
      bool matched = false;
      for (int index : open_commits_[lane]) {
        Commit& commit = commits_[index];
        if (commit.half != half) continue;
        for (size_t w = 0; w < commit.words.size() && !matched; ++w) {
          if (commit.words[w].addr != address || commit.written[w]) continue;
          matched = true;
          commit.written[w] = true;
          const FsWord& want = commit.words[w];
          for (int k = 0; k < 16; ++k) {
            const int recon = int(get_field(ports.fs_recon, kSampleW * k, kSampleW));
            const int level = int(int16_t(get_field(ports.fs_levels, 16 * k, 16)));
            if (recon != want.recon[k]) {
              error("%s: store word %d sample %d expected %d seen %d", describe(commit).c_str(), address, k,
                    want.recon[k], recon);
              break;
            }
            if (level != want.levels[k]) {
              error("%s: store word %d level %d expected %d seen %d", describe(commit).c_str(), address, k,
                    want.levels[k], level);
              break;
            }
          }
        }
        if (matched) break;
      }
      if (!matched) error("lane %d wrote store half %d word %d, which no open commit copies", lane, int(half), address);
    }

    // Done pulses in commit order
    if (*ports.commit_done) {
      if (open_commits_[lane].empty()) {
        error("lane %d commit done with no commit open", lane);
      } else {
        Commit& commit = commits_[open_commits_[lane].front()];
        const int missing = int(std::count(commit.written.begin(), commit.written.end(), false));
        if (missing) error("%s: done with %d of %zu words not written", describe(commit).c_str(), missing,
                           commit.words.size());
        open_commits_[lane].pop_front();
        commit.done = true;
        ++commits_done_;
        progress_cycle_ = cycle_;
      }
    }
  }
}

// Inputs for the coming cycle
void RdoBench::drive() {
  const TestSpec& spec = *spec_;

  // Next CTU start once every job of the CTUs before it is accepted
  if (!ctu_offered_ && next_ctu_ < int(ctus_.size())) {
    bool ready = true;
    for (int c = 0; c < next_ctu_ - int(spec.early_ctu) && ready; ++c)
      for (int index : ctus_[c].jobs) ready = ready && jobs_[index].accepted;
    if (!spec.overlap)
      for (const Job& job : jobs_) ready = ready && (!job.accepted || job.delivered);
    int slot = -1;
    for (int s = 0; s < kNumSlots && slot < 0; ++s) {
      bool used = slot_owner_[s] >= 0;
      for (const Ctu& ctu : ctus_) used = used || (ctu.slot == s && !ctu.started);
      if (!used) slot = s;
    }
    if (ready && slot >= 0) {
      ctus_[next_ctu_].slot = slot;
      ctus_[next_ctu_].offer_cycle = cycle_;
      ctu_offered_ = true;
    }
  }
  if (ctu_offered_) {
    const Ctu& ctu = ctus_[next_ctu_];
    dut_->ctu_valid = 1;
    dut_->ctu_tag = spec.pictures[ctu.picture].tag;
    dut_->ctu_x = uint8_t(next_ctu_ % 30);
    dut_->ctu_y = uint8_t(next_ctu_ / 30);
    dut_->ctu_qp = uint8_t(ctu.qp);
    dut_->ctu_first = next_ctu_ == 0;
    dut_->ctu_last = next_ctu_ == int(ctus_.size()) - 1;
    dut_->ctu_slot = uint8_t(ctu.slot);
  } else {
    dut_->ctu_valid = 0;
  }

  for (int lane = 0; lane < 2; ++lane) {
    LanePorts& ports = lanes_[lane];

    // Jobs in plan order per lane, with random gaps
    if (presenting_[lane] < 0 && job_head_[lane] < lane_jobs_[lane].size()) {
      Job& job = jobs_[lane_jobs_[lane][job_head_[lane]]];
      if (gap_[lane] > 0) {
        --gap_[lane];
      } else if (!job_blocked(job) && (job.id = free_id(lane)) >= 0) {
        presenting_[lane] = job.index;
        job.offer_cycle = cycle_;
        present_job(lane, job);
        gap_[lane] = spec.max_gap ? int(rng_() % (spec.max_gap + 1)) : 0;
      }
    }
    if (presenting_[lane] < 0) *ports.job_valid = 0;

    // Commits in plan order per lane
    if (offering_commit_[lane] < 0 && commit_head_[lane] < lane_commits_[lane].size()) {
      const int index = lane_commits_[lane][commit_head_[lane]];
      if (commit_ready_to_offer(commits_[index])) offering_commit_[lane] = index;
    }
    if (offering_commit_[lane] >= 0) {
      const Commit& commit = commits_[offering_commit_[lane]];
      *ports.commit_valid = 1;
      *ports.commit_from_loop = commit.from_loop;
      *ports.commit_loop_slot = uint8_t(commit.loop_slot);
      *ports.commit_scratch = commit.buf;
      *ports.commit_comp = uint8_t(commit.comp);
      *ports.commit_x4 = uint8_t(commit.x4);
      *ports.commit_y4 = uint8_t(commit.y4);
      *ports.commit_log2_size = uint8_t(commit.log2_size);
      *ports.commit_fs_half = commit.half;
    } else {
      *ports.commit_valid = 0;
    }

    *ports.result_ready = int(rng_() % 100) >= spec.stall_percent;
  }
}

// One pass over the plan; false when it stopped early or got stuck
bool RdoBench::phase(int stop_after_jobs) {
  clear_run_state();
  reset();
  progress_cycle_ = cycle_;
  const uint64_t start = cycle_;
  for (;;) {
    const bool jobs_done = delivered_ == int(jobs_.size());
    const bool commits_done = commits_done_ == int(commits_.size());
    if (jobs_done && commits_done && next_ctu_ == int(ctus_.size())) break;
    drive();
    cycle();
    if (stop_after_jobs >= 0 && accepted_ >= stop_after_jobs) {
      std::printf("INFO %s: reset after %d jobs, %d results, %d commits at cycle %llu\n", spec_->name.c_str(),
                  accepted_, delivered_, commits_done_, (unsigned long long)(cycle_ - start));
      return false;
    }
    if (too_many_assertions()) return false;
    if (cycle_ - progress_cycle_ > kStuckCycles) {
      int open = 0;
      for (int lane = 0; lane < 2; ++lane) open += int(open_commits_[lane].size());

      // The hang must show even when earlier mismatches used up the error lines
      if (errors_ >= kMaxErrorLines)
        std::printf("INFO %s: stopped at cycle %llu with no progress, %d of %zu jobs accepted, %d results\n",
                    spec_->name.c_str(), (unsigned long long)cycle_, accepted_, jobs_.size(), delivered_);
      error("no progress for %d cycles: %d of %zu CTUs started, %d of %zu jobs accepted, %d results, %d of %zu "
            "commits done, %d open", kStuckCycles, next_ctu_, ctus_.size(), accepted_, jobs_.size(), delivered_,
            commits_done_, commits_.size(), open);
      for (int lane = 0; lane < 2; ++lane)
        for (const auto& entry : inflight_[lane]) error("%s: no result", describe(jobs_[entry.second]).c_str());
      return false;
    }
  }

  // Stray writes and done pulses after the last commit
  drive_idle();
  for (int i = 0; i < 200; ++i) {
    for (LanePorts& lane : lanes_) *lane.result_ready = 1;
    cycle();
  }
  for (size_t index = 0; index < ctus_.size(); ++index)
    if (!ctus_[index].released) error("slot %d of CTU %zu never returned", ctus_[index].slot, index);
  std::printf("INFO %s: %zu CTUs, %d jobs, %d commits in %llu cycles, %d results out of issue order, both lanes took "
              "a job in %d cycles\n", spec_->name.c_str(), ctus_.size(), accepted_, commits_done_,
              (unsigned long long)(cycle_ - start), out_of_order_, paired_accepts_);
  return true;
}

void RdoBench::measure() {
  const TestSpec& spec = *spec_;

  // Fill time of the original cache
  uint64_t fill_max = 0;
  int reads = 0;
  for (const Ctu& ctu : ctus_) {
    if (ctu.released) fill_max = std::max(fill_max, ctu.release_cycle - ctu.start_cycle);
    reads += ctu.reads;
  }
  std::printf("INFO %s: slot held at most %llu cycles from CTU start, %d slot reads\n", spec.name.c_str(),
              (unsigned long long)fill_max, reads);

  // Level range reached
  int max_level = 0, clipped = 0, coded = 0, strong = 0;
  for (const Job& job : jobs_) {
    max_level = std::max(max_level, job.max_level);
    clipped += job.clipped_levels;
    coded += job.cbf;
    strong += job.strong_used;
  }
  std::printf("INFO %s: %d of %zu blocks coded, largest level %d, %d levels at the clipping limit, %d blocks with "
              "strong smoothing\n", spec.name.c_str(), coded, jobs_.size(), max_level, clipped, strong);

  // Latency by size from the first prediction beat, chain jobs and all jobs
  const uint64_t first_beat = dut_->lane_first_beat;
  for (int log2_size = 2; log2_size <= 5; ++log2_size) {
    std::vector<uint64_t> latencies, all, offered;
    for (const Job& job : jobs_) {
      if (job.log2_size != log2_size || !job.seen_valid || job.loop) continue;
      all.push_back(job.valid_cycle - job.accept_cycle - first_beat);
      if (job.chain) latencies.push_back(all.back());
      if (job.chain) offered.push_back(job.valid_cycle - job.offer_cycle - first_beat);
    }
    const int size = 1 << log2_size;
    if (spec.check_latency && log2_size == spec.chain_log2 && latencies.empty())
      error("no chain %dx%d result to measure", size, size);
    if (!all.empty()) {
      std::sort(all.begin(), all.end());
      std::printf("INFO %s: %dx%d latency %llu to %llu cycles over %zu jobs\n", spec.name.c_str(), size, size,
                  (unsigned long long)all.front(), (unsigned long long)all.back(), all.size());
    }
    if (latencies.empty()) continue;
    std::sort(latencies.begin(), latencies.end());
    std::sort(offered.begin(), offered.end());
    std::printf("INFO %s: chain %dx%d latency %llu to %llu cycles over %zu jobs, %llu to %llu from the first offer, "
                "with the first beat %llu cycles after the handshake\n",
                spec.name.c_str(), size, size, (unsigned long long)latencies.front(),
                (unsigned long long)latencies.back(), latencies.size(), (unsigned long long)offered.front(),
                (unsigned long long)offered.back(), (unsigned long long)first_beat);
    if (spec.check_latency && latency_limit(log2_size) && int(latencies.back()) > latency_limit(log2_size))
      error("chain %dx%d latency %llu over the limit of %d cycles", size, size,
            (unsigned long long)latencies.back(), latency_limit(log2_size));
  }

  // Chain jobs taken while their background block was still in the lane, and results that overtook it
  if (spec.check_latency && spec.chain_log2 > 2) {
    int beside = 0, chains = 0;
    for (const Job& job : jobs_) {
      if (!job.chain || job.after_taken < 0 || !job.accepted) continue;
      const Job& background = jobs_[job.after_taken];
      ++chains;
      beside += !background.seen_valid || background.valid_cycle > job.accept_cycle;
    }
    std::printf("INFO %s: %d of %d chain jobs taken with their background block in flight, %d results out of issue "
                "order\n", spec.name.c_str(), beside, chains, out_of_order_);
    if (beside == 0) error("no chain job was taken while a background block was in flight");
    if (spec.background_log2 > spec.chain_log2 && out_of_order_ == 0) {
      const Job* job = nullptr;
      for (const Job& candidate : jobs_)
        if (!job && candidate.chain && candidate.after_taken >= 0 && candidate.seen_valid) job = &candidate;
      if (!job) {
        error("no chain result overtook a larger background block");
      } else {
        const int queued = std::max<int>(1, int(spec.queued_log2.size()));
        int largest = job->after_taken;
        for (int k = job->after_taken; k > job->after_taken - queued; --k)
          if (jobs_[k].log2_size > jobs_[largest].log2_size) largest = k;
        const Job& background = jobs_[largest];
        error("no chain result overtook a larger background block, for example %s offered in cycle %llu and "
              "taken in cycle %llu, %llu cycles after job %d, with results in cycles %llu and %llu (job %d)",
              describe(*job).c_str(), (unsigned long long)job->offer_cycle, (unsigned long long)job->accept_cycle,
              (unsigned long long)(job->accept_cycle - background.accept_cycle), background.index,
              (unsigned long long)job->valid_cycle, (unsigned long long)background.valid_cycle, background.index);
      }
    }
  }
  if (spec.pattern == Pattern::kLoopChain) measure_loop();
  if (spec.pattern == Pattern::kOutOfOrder) measure_out_of_order();
  if (spec.pattern == Pattern::kLoopSlots) measure_loop_slots();
  if (spec.early_ctu) measure_overlap();

  // Issue rate between accepts of one CTU
  if (spec.check_rate) {
    for (int lane = 0; lane < 2; ++lane) {
      std::vector<uint64_t> gaps;
      const std::vector<int>& order = accepted_order_[lane];
      for (size_t i = 1; i < order.size(); ++i) {
        const Job& before = jobs_[order[i - 1]];
        const Job& job = jobs_[order[i]];
        if (before.ctu == job.ctu) gaps.push_back(job.accept_cycle - before.accept_cycle);
      }
      if (gaps.empty()) {
        error("lane %d took no two jobs of one CTU", lane);
        continue;
      }
      std::sort(gaps.begin(), gaps.end());
      const uint64_t median = gaps[gaps.size() / 2];
      const int size = 1 << spec.rate_log2;
      std::printf("INFO %s: lane %d %dx%d issue interval min %llu median %llu max %llu cycles, %.1f samples a cycle\n",
                  spec.name.c_str(), lane, size, size, (unsigned long long)gaps.front(), (unsigned long long)median,
                  (unsigned long long)gaps.back(), double(size * size) / double(median));
      if (int(median) > beats(spec.rate_log2))
        error("lane %d %dx%d median issue interval %llu cycles, over %d", lane, size, size,
              (unsigned long long)median, beats(spec.rate_log2));
    }
  }
}

// The first prediction beat of a 4x4 job is LaneLatency4x4 cycles before its result when the result port was
// idle the cycle before. A job spliced from the PU before it must start at most 9 cycles after its source when it
// was offered in time, or one cycle after the loop job its lane took before it, since they start in that order.
void RdoBench::measure_loop() {
  const TestSpec& spec = *spec_;
  const uint64_t first_beat = dut_->lane_first_beat, latency = dut_->lane_latency_4x4;
  auto beat = [&](const Job& job) { return job.valid_cycle - latency; };
  std::map<int, int> taken_before;  // loop job to the loop job its lane took before it
  for (int lane = 0; lane < 2; ++lane) {
    std::vector<std::pair<uint64_t, int>> order;
    for (const Job& job : jobs_)
      if (job.loop && job.lane == lane && job.accepted) order.push_back({job.accept_cycle, job.index});
    std::sort(order.begin(), order.end());
    for (size_t i = 1; i < order.size(); ++i) taken_before[order[i].second] = order[i - 1].second;
  }

  // Loop jobs of a lane taken before cycle t and not yet started in it
  auto waiting = [&](int lane, uint64_t t) {
    int count = 0;
    for (const Job& other : jobs_)
      count += other.loop && other.lane == lane && other.seen_valid && other.accept_cycle < t && beat(other) - 2 >= t;
    return count;
  };

  int checked = 0, late_offers = 0, unclear = 0, queue_full = 0;
  int64_t loop_min = INT64_MAX, loop_max = INT64_MIN;
  uint64_t start_min = ~uint64_t(0), start_max = 0;
  for (const Job& job : jobs_) {
    if (job.pu < 0 || !job.seen_valid) continue;
    if (job.loop_source < 0 && job.port_clear) {
      start_min = std::min(start_min, job.valid_cycle - job.accept_cycle);
      start_max = std::max(start_max, job.valid_cycle - job.accept_cycle);
    }

    // The first job of each lane finds the lane free, so its result pins the first beat measure down
    if (job.ctu == 0 && job.pu == 0 && job.valid_cycle - job.accept_cycle != first_beat + latency)
      error("%s: result %llu cycles after the handshake on a free lane, where LaneFirstBeat and LaneLatency4x4 give "
            "%llu", describe(job).c_str(), (unsigned long long)(job.valid_cycle - job.accept_cycle),
            (unsigned long long)(first_beat + latency));
    if (job.loop_source < 0) continue;
    const Job& source = jobs_[job.loop_source];
    if (!job.port_clear || !source.port_clear) {
      ++unclear;
      continue;
    }
    if (job.offer_cycle + first_beat > beat(source) + kLoopPeriod) {
      ++late_offers;
      continue;
    }
    uint64_t bound = beat(source) + kLoopPeriod;
    const auto before = taken_before.find(job.index);
    if (beat(job) > bound && before != taken_before.end()) {
      const Job& first = jobs_[before->second];
      if (!first.port_clear) {
        ++unclear;
        continue;
      }
      bound = std::max(bound, beat(first) + 1);
    }
    const int64_t loop = int64_t(beat(job)) - int64_t(beat(source));

    // Taken less than two cycles before its source's reconstruction because the lane's two loop queue entries
    // were held by earlier jobs that started late themselves
    if (beat(job) > bound && waiting(job.lane, job.accept_cycle - 1) >= 2 &&
        job.accept_cycle + 2 > beat(source) - 2 + kLoopPeriod) {
      ++queue_full;
      std::printf("INFO %s: job %d first beat %lld cycles after its source, taken late behind a full loop queue\n",
                  spec.name.c_str(), job.index, (long long)loop);
      continue;
    }
    ++checked;
    loop_min = std::min(loop_min, loop);
    loop_max = std::max(loop_max, loop);
    if (beat(job) > bound)
      error("%s: first beat %lld cycles after that of its source, job %d, where %llu is due", describe(job).c_str(),
            (long long)loop, source.index, (unsigned long long)(bound - beat(source)));
  }
  std::printf("INFO %s: %d spliced pairs timed, %lld to %lld cycles between first beats, %d offered too late, %d not "
              "timed because the result port was busy, %d late behind a full loop queue\n", spec.name.c_str(), checked,
              (long long)(checked ? loop_min : 0), (long long)(checked ? loop_max : 0), late_offers, unclear,
              queue_full);
  if (start_max)
    std::printf("INFO %s: 4x4 loop jobs without splices return %llu to %llu cycles after the handshake, LaneFirstBeat "
                "%llu plus LaneLatency4x4 %llu\n", spec.name.c_str(), (unsigned long long)start_min,
                (unsigned long long)start_max, (unsigned long long)first_beat, (unsigned long long)latency);
  if (checked == 0) error("no spliced pair could be timed");
}

// Chain results ahead of their background block for each pair of sizes, which a chain block of 8x8 or more must
// manage at least once on each lane when the background block is larger
void RdoBench::measure_out_of_order() {
  const TestSpec& spec = *spec_;
  std::map<std::array<int, 3>, std::array<int, 2>> ahead;  // (lane, background, chain) to {ahead, pairs}
  std::map<std::array<int, 3>, int> example;
  int committed_early = 0, chain_commits = 0;
  for (const Job& job : jobs_) {
    if (!job.chain || job.after_taken < 0 || !job.seen_valid) continue;
    const Job& background = jobs_[job.after_taken];
    example[{job.lane, background.log2_size, job.log2_size}] = job.index;
    std::array<int, 2>& count = ahead[{job.lane, background.log2_size, job.log2_size}];
    count[0] += job.valid_cycle < background.valid_cycle;
    ++count[1];
    for (const Commit& commit : commits_) {
      if (commit.prereqs.size() != 1 || commit.prereqs[0] != job.index || !commit.done) continue;
      ++chain_commits;
      committed_early += commit.take_cycle < background.deliver_cycle;
    }
  }

  for (int lane = 0; lane < 2; ++lane) {
    std::string line;
    for (const auto& entry : ahead) {
      const auto& [key, count] = entry;
      if (key[0] != lane) continue;
      const int background = 1 << key[1], chain = 1 << key[2];
      line += " " + std::to_string(chain) + "/" + std::to_string(background) + ":" + std::to_string(count[0]) + "/" +
              std::to_string(count[1]);
      if (key[2] >= 3 && key[1] > key[2] && count[0] == 0) {
        const Job& job = jobs_[example[key]];
        const Job& block = jobs_[job.after_taken];
        error("lane %d: no chain %dx%d result came ahead of its background %dx%d block in %d pairs, for example "
              "job %d taken in cycle %llu and job %d in cycle %llu, results in cycles %llu and %llu", lane, chain,
              chain, background, background, count[1], block.index, (unsigned long long)block.accept_cycle,
              job.index, (unsigned long long)job.accept_cycle, (unsigned long long)block.valid_cycle,
              (unsigned long long)job.valid_cycle);
      }
    }
    std::printf("INFO %s: lane %d chain results ahead of their background block (chain/background:ahead/pairs)%s\n",
                spec.name.c_str(), lane, line.c_str());
  }
  std::printf("INFO %s: %d of %d chain commits taken before the background block's result\n", spec.name.c_str(),
              committed_early, chain_commits);
}

// Splices and commits that named slots 8 to 15 and were checked
void RdoBench::measure_loop_slots() {
  int splices = 0, commits = 0, cross = 0;
  for (const Job& job : jobs_) {
    if (!job.delivered) continue;
    for (const Splice& unit : job.splice) {
      splices += unit.take && unit.slot >= 8;
      cross += unit.take && unit.slot >= 8 && unit.lane != job.lane;
    }
  }
  for (const Commit& commit : commits_) commits += commit.done && commit.from_loop && commit.loop_slot >= 8;
  std::printf("INFO %s: %d spliced units from slots 8 to 15, %d of them from the other lane, %d commits from those "
              "slots\n", spec_->name.c_str(), splices, cross, commits);
  if (splices == 0 || cross == 0 || commits == 0) error("slots 8 to 15 were not all used");
}

// Jobs of the CTU before taken while the fill of the next one ran, from its start to the slot return
void RdoBench::measure_overlap() {
  int overlapped = 0, both = 0;
  for (size_t c = 1; c < ctus_.size(); ++c) {
    const Ctu& ctu = ctus_[c];
    for (int index : ctus_[c - 1].jobs) {
      const Job& job = jobs_[index];
      if (job.accept_cycle < ctu.start_cycle || job.accept_cycle > ctu.release_cycle) continue;
      ++overlapped;
      for (int other : ctus_[c - 1].jobs)
        if (other != index && jobs_[other].lane != job.lane && jobs_[other].accept_cycle == job.accept_cycle) {
          ++both;
          break;
        }
    }
  }
  std::printf("INFO %s: %d jobs taken during the fill of the next CTU, %d of them beside a job on the other lane\n",
              spec_->name.c_str(), overlapped, both);

  // A start waits for the jobs of the CTU two before, which used the same cache half
  uint64_t wait_max = 0;
  for (size_t c = 2; c < ctus_.size(); ++c) {
    uint64_t free_cycle = ctus_[c].offer_cycle;
    for (int index : ctus_[c - 2].jobs) free_cycle = std::max(free_cycle, jobs_[index].deliver_cycle);
    wait_max = std::max(wait_max, ctus_[c].start_cycle - std::min(free_cycle, ctus_[c].start_cycle));
  }
  std::printf("INFO %s: CTU starts taken at most %llu cycles after their offer and the last result of the CTU two "
              "before\n", spec_->name.c_str(), (unsigned long long)wait_max);
  if (overlapped == 0) error("no job was taken while the next CTU filled the cache");
}

bool RdoBench::run(const TestSpec& spec) {
  spec_ = &spec;
  start_test(spec.name, spec.seed);
  plan(spec);

  // A reset in mid-traffic drops everything, then the whole plan must still pass
  bool complete = true;
  if (spec.reset_after_jobs >= 0) complete = phase(spec.reset_after_jobs) || errors_ == 0;
  if (complete) complete = phase(-1);
  if (complete) measure();
  const bool passed = finish_test();

  // Leave the unit idle for the next test
  if (!complete) {
    in_reset_ = true;
    drive_idle();
  }
  spec_ = nullptr;
  return passed;
}

std::vector<TestSpec> test_list() {
  const Picture p8{0, false, 0, 22, 0, 0, false};
  const Picture p10{1, true, 0, 22, 0, 0, false};
  const Picture p8_strong{2, false, 1, 22, 0, 0, true};
  const Picture p10_strong{3, true, 1, 22, 0, 0, true};
  const Picture p8_offsets{4, false, 0, 37, -12, 12, false};
  const Picture p10_offsets{5, true, 1, 37, 12, -12, true};
  const Picture p8_small{6, false, 1, 0, 5, -7, false};
  const Picture p10_small{7, true, 0, 51, -3, 9, false};
  using C = Content;
  std::vector<TestSpec> tests;
  TestSpec spec;

  spec = TestSpec();
  spec.name = "modes_sizes_bd8";
  spec.seed = 11;
  spec.pictures = {p8, p8_strong};
  spec.qps = {0, 22, 37, 51};
  spec.contents = {C::kRamp, C::kSmooth, C::kRandom, C::kSmooth};
  spec.ctus = 4;
  spec.pattern = Pattern::kAllModes;
  tests.push_back(spec);

  spec.name = "modes_sizes_bd10";
  spec.seed = 12;
  spec.pictures = {p10, p10_strong};
  tests.push_back(spec);

  spec.name = "chroma_offsets";
  spec.seed = 13;
  spec.pictures = {p8_offsets, p10_offsets, p8_small, p10_small};
  spec.qps = {0, 51, 22, 37, 51, 0};
  spec.contents = {C::kRandom, C::kSmooth, C::kFlat};
  spec.ctus = 6;
  spec.chroma_only = true;
  tests.push_back(spec);

  spec = TestSpec();
  spec.name = "levels_clip_bd10_qp0";
  spec.seed = 14;
  spec.pictures = {p10, p10_strong};
  spec.qps = {0};
  spec.contents = {C::kWhite, C::kNoise, C::kExtreme};
  spec.ctus = 3;
  spec.zero_refs_percent = 60;
  spec.pattern = Pattern::kAllModes;
  tests.push_back(spec);

  spec = TestSpec();
  spec.name = "both_lanes_random";
  spec.seed = 15;
  spec.pictures = {p8, p10_offsets, p10, p8_small};
  spec.qps = {0, 22, 37, 51};
  spec.contents = {C::kRandom, C::kExtreme, C::kSmooth, C::kNoise};
  spec.ctus = 6;
  spec.random_jobs = 80;
  spec.max_gap = 3;
  spec.stall_percent = 20;
  tests.push_back(spec);

  spec.name = "both_lanes_heavy_stall";
  spec.seed = 16;
  spec.max_gap = 0;
  spec.stall_percent = 75;
  spec.commit_percent = 80;
  tests.push_back(spec);

  spec = TestSpec();
  spec.name = "commit_regions";
  spec.seed = 17;
  spec.pictures = {p8, p10_offsets};
  spec.qps = {22, 37};
  spec.contents = {C::kRandom, C::kSmooth};
  spec.ctus = 6;
  spec.pattern = Pattern::kTiles;
  spec.stall_percent = 15;
  tests.push_back(spec);

  spec = TestSpec();
  spec.name = "ctus_back_to_back";
  spec.seed = 18;
  spec.pictures = {p10, p8_offsets, p10_small, p8};
  spec.contents = {C::kRandom, C::kSmooth, C::kExtreme};
  spec.ctus = 12;
  spec.random_jobs = 24;
  spec.max_gap = 2;
  tests.push_back(spec);

  spec.name = "ctus_no_overlap";
  spec.seed = 19;
  spec.ctus = 6;
  spec.overlap = false;
  tests.push_back(spec);

  // Chain latency with a background block of another size on the same lane
  spec = TestSpec();
  spec.name = "latency_8x8_behind_32x32";
  spec.seed = 20;
  spec.pictures = {p10, p8_strong};
  spec.qps = {22, 37};
  spec.contents = {C::kRandom, C::kSmooth};
  spec.ctus = 2;
  spec.pattern = Pattern::kLatency;
  spec.chain_log2 = 3;
  spec.background_log2 = 5;
  spec.check_latency = true;
  tests.push_back(spec);

  spec.name = "latency_8x8_behind_4x4";
  spec.seed = 30;
  spec.chain_log2 = 3;
  spec.background_log2 = 2;
  tests.push_back(spec);

  spec.name = "latency_16x16_behind_8x8";
  spec.seed = 21;
  spec.chain_log2 = 4;
  spec.background_log2 = 3;
  tests.push_back(spec);

  spec.name = "latency_16x16_behind_32x32";
  spec.seed = 22;
  spec.chain_log2 = 4;
  spec.background_log2 = 5;
  tests.push_back(spec);

  spec.name = "latency_32x32_behind_16x16";
  spec.seed = 23;
  spec.chain_log2 = 5;
  spec.background_log2 = 4;
  tests.push_back(spec);

  spec.name = "latency_32x32_behind_8x8";
  spec.seed = 31;
  spec.chain_log2 = 5;
  spec.background_log2 = 3;
  tests.push_back(spec);

  spec.name = "latency_4x4_behind_16x16";
  spec.seed = 24;
  spec.chain_log2 = 2;
  spec.background_log2 = 4;
  tests.push_back(spec);

  spec.name = "latency_8x8_behind_8x8";
  spec.seed = 40;
  spec.chain_log2 = 3;
  spec.background_log2 = 3;
  tests.push_back(spec);

  spec.name = "latency_8x8_behind_16x16";
  spec.seed = 41;
  spec.chain_log2 = 3;
  spec.background_log2 = 4;
  tests.push_back(spec);

  spec.name = "latency_16x16_behind_4x4";
  spec.seed = 42;
  spec.chain_log2 = 4;
  spec.background_log2 = 2;
  tests.push_back(spec);

  spec.name = "latency_16x16_behind_16x16";
  spec.seed = 43;
  spec.chain_log2 = 4;
  spec.background_log2 = 4;
  tests.push_back(spec);

  spec.name = "latency_32x32_behind_4x4";
  spec.seed = 44;
  spec.chain_log2 = 5;
  spec.background_log2 = 2;
  tests.push_back(spec);

  spec.name = "latency_32x32_behind_32x32";
  spec.seed = 45;
  spec.chain_log2 = 5;
  spec.background_log2 = 5;
  tests.push_back(spec);

  // Two background blocks taken ahead of each chain job
  spec.name = "latency_8x8_behind_two_32x32";
  spec.seed = 46;
  spec.chain_log2 = 3;
  spec.background_log2 = 5;
  spec.queued_log2 = {5, 5};
  tests.push_back(spec);

  spec.name = "latency_16x16_behind_two_32x32";
  spec.seed = 47;
  spec.chain_log2 = 4;
  tests.push_back(spec);

  spec.name = "latency_32x32_behind_two_32x32";
  spec.seed = 48;
  spec.chain_log2 = 5;
  tests.push_back(spec);

  spec.name = "latency_8x8_behind_two_16x16";
  spec.seed = 49;
  spec.chain_log2 = 3;
  spec.background_log2 = 4;
  spec.queued_log2 = {4, 4};
  tests.push_back(spec);

  spec.name = "latency_32x32_behind_two_8x8";
  spec.seed = 60;
  spec.chain_log2 = 5;
  spec.background_log2 = 3;
  spec.queued_log2 = {3, 3};
  tests.push_back(spec);

  spec.name = "latency_16x16_behind_32x32_and_8x8";
  spec.seed = 61;
  spec.chain_log2 = 4;
  spec.background_log2 = 5;
  spec.queued_log2 = {5, 3};
  tests.push_back(spec);

  // Chain results ahead of background blocks, matched by ID and committed
  spec = TestSpec();
  spec.name = "out_of_order_bd8";
  spec.seed = 62;
  spec.pictures = {p8, p8_strong};
  spec.qps = {22, 37};
  spec.contents = {C::kRandom, C::kSmooth};
  spec.ctus = 2;
  spec.pattern = Pattern::kOutOfOrder;
  tests.push_back(spec);

  spec.name = "out_of_order_bd10_stall";
  spec.seed = 63;
  spec.pictures = {p10, p10_offsets};
  spec.qps = {0, 51};
  spec.contents = {C::kNoise, C::kRamp};
  spec.stall_percent = 40;
  tests.push_back(spec);

  spec = TestSpec();
  spec.name = "chain_mix_stall";
  spec.seed = 64;
  spec.pictures = {p8, p10_offsets, p10, p8_small};
  spec.qps = {0, 22, 37, 51};
  spec.contents = {C::kRandom, C::kSmooth, C::kExtreme, C::kNoise};
  spec.ctus = 4;
  spec.pattern = Pattern::kChainMix;
  spec.random_jobs = 80;
  spec.chain_percent = 45;
  spec.commit_percent = 60;
  spec.max_gap = 2;
  spec.stall_percent = 30;
  tests.push_back(spec);

  spec.name = "chain_mix_heavy_stall";
  spec.seed = 65;
  spec.max_gap = 0;
  spec.stall_percent = 70;
  tests.push_back(spec);

  // Issue rate, 16 samples a cycle
  spec = TestSpec();
  spec.name = "rate_4x4";
  spec.seed = 25;
  spec.pictures = {p10};
  spec.contents = {C::kRandom};
  spec.ctus = 2;
  spec.pattern = Pattern::kRate;
  spec.commit_percent = 0;
  spec.check_rate = true;
  spec.rate_log2 = 2;
  tests.push_back(spec);

  spec.name = "rate_8x8";
  spec.seed = 26;
  spec.rate_log2 = 3;
  tests.push_back(spec);

  spec.name = "rate_16x16_chroma";
  spec.seed = 27;
  spec.rate_log2 = 4;
  spec.chroma_only = true;
  tests.push_back(spec);

  spec.name = "rate_32x32";
  spec.seed = 28;
  spec.rate_log2 = 5;
  spec.chroma_only = false;
  tests.push_back(spec);

  // 4x4 loop jobs and loop commits
  spec = TestSpec();
  spec.name = "loop_units_bd8";
  spec.seed = 50;
  spec.pictures = {p8, p8_offsets};
  spec.qps = {22, 37};
  spec.contents = {C::kRandom, C::kSmooth};
  spec.ctus = 2;
  spec.pattern = Pattern::kLoopUnits;
  spec.loop_noise = true;
  spec.stall_percent = 20;
  tests.push_back(spec);

  spec.name = "loop_units_bd10";
  spec.seed = 51;
  spec.pictures = {p10, p10_small};
  spec.qps = {0, 51};
  spec.contents = {C::kNoise, C::kRamp};
  tests.push_back(spec);

  spec = TestSpec();
  spec.name = "loop_chain";
  spec.seed = 52;
  spec.pictures = {p10, p8};
  spec.qps = {22, 32};
  spec.contents = {C::kSmooth, C::kRandom};
  spec.ctus = 2;
  spec.pattern = Pattern::kLoopChain;
  spec.loop_noise = true;
  tests.push_back(spec);

  spec.name = "loop_chain_beside_chain_blocks";
  spec.seed = 66;
  spec.loop_beside_chains = true;
  tests.push_back(spec);

  spec.name = "loop_chain_beside_chain_blocks_2";
  spec.seed = 66 + (2 << 16);
  tests.push_back(spec);

  spec.name = "loop_chain_beside_chain_blocks_3";
  spec.seed = 66 + (3 << 16);
  tests.push_back(spec);

  // Blocks on both lanes at every PU of the chain
  spec.name = "loop_chain_beside_traffic_bd10";
  spec.seed = 69;
  spec.loop_beside_chains = false;
  spec.loop_beside_traffic = true;
  tests.push_back(spec);

  spec.name = "loop_chain_beside_traffic_bd8";
  spec.seed = 70;
  spec.pictures = {p8, p10_offsets};
  spec.qps = {37, 0};
  tests.push_back(spec);

  spec.name = "loop_chain_beside_traffic_chains";
  spec.seed = 71;
  spec.loop_beside_chains = true;
  tests.push_back(spec);

  // Loop slots 8 to 15
  spec = TestSpec();
  spec.name = "loop_slots_high_bd8";
  spec.seed = 67;
  spec.pictures = {p8, p8_offsets};
  spec.qps = {22, 37};
  spec.contents = {C::kRandom, C::kSmooth};
  spec.ctus = 2;
  spec.pattern = Pattern::kLoopSlots;
  spec.loop_noise = true;
  spec.stall_percent = 20;
  tests.push_back(spec);

  spec.name = "loop_slots_high_bd10";
  spec.seed = 68;
  spec.pictures = {p10, p10_small};
  spec.qps = {0, 51};
  spec.contents = {C::kNoise, C::kRamp};
  spec.stall_percent = 0;
  tests.push_back(spec);

  // Both lanes on one cache half while the other fills
  spec = TestSpec();
  spec.name = "shared_cache";
  spec.seed = 53;
  spec.pictures = {p8, p10_offsets, p10, p8_small};
  spec.qps = {22, 37, 0, 51};
  spec.contents = {C::kRandom, C::kSmooth, C::kNoise, C::kExtreme};
  spec.ctus = 6;
  spec.pattern = Pattern::kSharedCache;
  spec.early_ctu = true;
  spec.stall_percent = 30;
  spec.commit_percent = 30;
  tests.push_back(spec);

  spec = TestSpec();
  spec.name = "reset_mid_traffic";
  spec.seed = 29;
  spec.pictures = {p10, p8};
  spec.qps = {22, 37};
  spec.ctus = 3;
  spec.random_jobs = 40;
  spec.stall_percent = 40;
  spec.reset_after_jobs = 30;
  tests.push_back(spec);

  return tests;
}

}  // namespace

// --seed N moves every test to another seed, for sweeps beyond the listed ones
int main(int argc, char** argv) {
  std::vector<TestSpec> tests = test_list();
  for (int i = 1; i + 1 < argc; ++i) {
    if (std::string(argv[i]) != "--seed") continue;
    const uint64_t offset = std::strtoull(argv[i + 1], nullptr, 0);
    for (TestSpec& spec : tests) spec.seed += offset << 16;
  }
  return run_tests<RdoBench>(argc, argv, tests);
}
