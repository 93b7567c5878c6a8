// Unit testbench for tpz_fetch: bursts, slot contents, companions and descriptors
#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtpz_fetch_tb.h"
#include "verilated.h"

#include "axi_memory.h"
#include "picture.h"

namespace {

constexpr int kNumSlots = 5;
constexpr int kRingDepth = 10;
constexpr int kSrcWords = 192;
constexpr int kDsWords = 96;

struct PictureSpec {
  uint32_t width = 64, height = 64;
  bool planar8 = false;
  bool bd10 = true;
  int qp = 32;
  uint32_t stride_y = 0, stride_c = 0;
};

struct Options {
  std::vector<PictureSpec> pictures;
  uint32_t latency = 200;
  int bubble = 0;
  int ar_stall = 0;
  int desc_stall = 0;
  uint32_t hold = 0;
  bool recheck = false;
  uint64_t seed = 1;
  uint64_t reset_at = 0;
  double budget = 0;
  uint64_t watchdog = 100000;
  bool verbose = false;
};

struct PictureRun {
  PictureSpec spec;
  tb::Picture picture;
  tb::Layout layout;
  int tag = 0;
  int columns = 0, rows = 0;
  int received = 0;
  int checked = 0;
  std::vector<uint64_t> desc_cycles;
};

// One CTU handed over, on its way through the companion and slot reads
struct HeldCtu {
  int picture;
  int cx, cy;
  int slot;
  int pass = 0;
  uint64_t release_cycle = 0;
};

// Reads one whole slot or companion through one port, a word a cycle
struct Reader {
  int port = 0;  // 0 ds, 1 rmd, 2 rdo
  int words = 0;
  int issued = 0;
  bool pending = false;
  int pending_addr = 0;
  bool busy = false;
  HeldCtu ctu{};
  std::vector<std::vector<uint16_t>> data;
};

uint16_t field(const uint32_t* words, int bit) {
  uint64_t pair = words[bit / 32] | uint64_t(words[bit / 32 + 1]) << 32;
  return uint16_t((pair >> (bit % 32)) & 0x3ff);
}

// Upper bound on bursts: row segments of CTU pairs, contiguous rows merged, split at 4 KB
uint64_t count_range(uint64_t start, uint64_t end) {
  uint64_t count = 0;
  start &= ~uint64_t(15);
  end = (end + 15) & ~uint64_t(15);
  while (start < end) {
    uint64_t boundary = (start | 0xfff) + 1;
    start = std::min(end, boundary);
    ++count;
  }
  return count;
}

uint64_t burst_bound(const PictureRun& run) {
  const tb::Picture& picture = run.picture;
  uint32_t luma_bytes = picture.planar8 ? 1 : 2;
  uint32_t chroma_bytes = picture.planar8 ? 1 : 4;
  struct Plane {
    uint64_t base;
    uint32_t stride, rows, ctu_rows, ctu_width, sample_bytes, width;
  };
  std::vector<Plane> planes = {
      {run.layout.base_y, run.layout.stride_y, picture.height, 64, 64, luma_bytes, picture.width},
      {run.layout.base_cb, run.layout.stride_c, picture.height / 2, 32, 32, chroma_bytes,
       picture.width / 2}};
  if (picture.planar8)
    planes.push_back({run.layout.base_cr, run.layout.stride_c, picture.height / 2, 32, 32,
                      chroma_bytes, picture.width / 2});

  uint64_t bound = 0;
  for (const Plane& plane : planes) {
    for (int cy = 0; cy < run.rows; ++cy) {
      uint32_t y0 = cy * plane.ctu_rows;
      uint32_t y1 = std::min(y0 + plane.ctu_rows, plane.rows);
      for (int pair = 0; 2 * pair < run.columns; ++pair) {
        uint32_t x0 = 2 * pair * plane.ctu_width * plane.sample_bytes;
        uint32_t x1 = std::min(2 * (pair + 1) * plane.ctu_width, plane.width) * plane.sample_bytes;
        if (x0 == 0 && x1 == plane.stride) {
          bound += count_range(plane.base + uint64_t(y0) * plane.stride,
                               plane.base + uint64_t(y1) * plane.stride);
        } else {
          for (uint32_t y = y0; y < y1; ++y)
            bound += count_range(plane.base + uint64_t(y) * plane.stride + x0,
                                 plane.base + uint64_t(y) * plane.stride + x1);
        }
      }
    }
  }
  return bound;
}

class FetchBench {
 public:
  FetchBench(const Options& options, VerilatedContext* context)
      : options_(options), dut_(new Vtpz_fetch_tb(context)), memory_(options.seed * 5 + 1),
        rng_(options.seed) {
    memory_.latency = options.latency;
    memory_.bubble_percent = options.bubble;
    memory_.ar_stall_percent = options.ar_stall;
    memory_.verbose = options.verbose;
    readers_[0].port = 0;
    readers_[0].words = kDsWords;
    readers_[1].words = kSrcWords;
  }

  ~FetchBench() { dut_->final(); }

  int run();

 private:
  void tick();
  void reset();
  void load_ring();
  bool run_pictures(uint64_t stop_cycle);
  void accept_descriptor();
  void step_reader(Reader& reader);
  void finish_read(Reader& reader);
  void check_slot(const HeldCtu& ctu, const std::vector<std::vector<uint16_t>>& words);
  void check_companion(const HeldCtu& ctu, const std::vector<std::vector<uint16_t>>& words);
  void check_bursts(PictureRun& run);
  void error(const char* format, ...) __attribute__((format(printf, 2, 3)));

  Options options_;
  std::unique_ptr<Vtpz_fetch_tb> dut_;
  tb::AxiMemory memory_;
  std::mt19937_64 rng_;
  std::vector<PictureRun> runs_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  int budget_misses_ = 0;

  // Picture handover and descriptor order
  size_t next_pic_ = 0;
  size_t expect_pic_ = 0;
  int expect_ctu_ = 0;
  std::set<int> committed_;

  // Slots held by the testbench and the readers working on them
  bool slot_held_[kNumSlots] = {};
  std::deque<HeldCtu> companion_queue_, slot_queue_;
  std::vector<HeldCtu> releasing_;
  Reader readers_[2];
  int slot_port_toggle_ = 0;
  int release_slot_ = -1;
  bool desc_ready_ = false;
  bool ring_loaded_ = false;
};

void FetchBench::error(const char* format, ...) {
  if (++errors_ > 20) return;
  std::printf("ERROR [%llu] ", (unsigned long long)cycle_);
  va_list args;
  va_start(args, format);
  std::vprintf(format, args);
  va_end(args);
  std::printf("\n");
}

void FetchBench::tick() {
  // Memory and testbench outputs for this cycle
  dut_->arready = memory_.arready();
  dut_->rvalid = memory_.rvalid();
  dut_->rlast = memory_.rlast();
  dut_->rid = 0;
  dut_->rresp = 0;
  for (int half = 0; half < 2; ++half) {
    uint64_t word = memory_.rdata_word(half);
    dut_->rdata[2 * half] = uint32_t(word);
    dut_->rdata[2 * half + 1] = uint32_t(word >> 32);
  }
  bool pic_valid = ring_loaded_ && next_pic_ < runs_.size();
  dut_->pic_valid = pic_valid;
  dut_->pic_tag = pic_valid ? runs_[next_pic_].tag : 0;
  dut_->desc_ready = desc_ready_;
  dut_->release_valid = release_slot_ >= 0;
  dut_->release_slot = release_slot_ >= 0 ? release_slot_ : 0;

  dut_->ds_en = 0;
  dut_->rmd_en = 0;
  dut_->rdo_en = 0;
  for (Reader& reader : readers_) {
    if (!reader.busy || reader.issued >= reader.words) continue;
    if (reader.port == 0) {
      dut_->ds_en = 1;
      dut_->ds_slot = reader.ctu.slot;
      dut_->ds_addr = reader.issued;
    } else if (reader.port == 1) {
      dut_->rmd_en = 1;
      dut_->rmd_slot = reader.ctu.slot;
      dut_->rmd_addr = reader.issued;
    } else {
      dut_->rdo_en = 1;
      dut_->rdo_slot = reader.ctu.slot;
      dut_->rdo_addr = reader.issued;
    }
  }

  dut_->clk = 0;
  dut_->eval();

  // Read data of last cycle's requests, then this cycle's handshakes
  for (Reader& reader : readers_) {
    if (!reader.pending) continue;
    const uint32_t* words = reader.port == 0   ? dut_->ds_rdata.data()
                            : reader.port == 1 ? dut_->rmd_rdata.data()
                                               : dut_->rdo_rdata.data();
    int samples = reader.port == 0 ? 16 : 32;
    std::vector<uint16_t> word(samples);
    for (int k = 0; k < samples; ++k) word[k] = field(words, 10 * k);
    reader.data[reader.pending_addr] = word;
    reader.pending = false;
  }
  bool arvalid = dut_->arvalid;
  bool r_fire = dut_->rvalid && dut_->rready;
  uint64_t araddr = dut_->araddr;
  uint32_t arlen = dut_->arlen, arsize = dut_->arsize, arburst = dut_->arburst;
  uint32_t arid = dut_->arid, arcache = dut_->arcache, arprot = dut_->arprot;
  bool pic_fire = pic_valid && dut_->pic_ready;
  bool desc_fire = dut_->desc_valid && desc_ready_;

  if (pic_fire) {
    committed_.insert(int(next_pic_));
    ++next_pic_;
  }
  if (desc_fire) accept_descriptor();

  dut_->clk = 1;
  dut_->eval();
  memory_.clock(cycle_, arvalid, araddr, arlen, arsize, arburst, arid, arcache, arprot, r_fire);
  ++cycle_;

  // Readers move on
  for (Reader& reader : readers_) step_reader(reader);
  release_slot_ = -1;
  for (size_t i = 0; i < releasing_.size(); ++i) {
    if (releasing_[i].release_cycle <= cycle_) {
      if (options_.recheck && releasing_[i].pass == 1) {
        releasing_[i].pass = 2;
        slot_queue_.push_back(releasing_[i]);
      } else {
        release_slot_ = releasing_[i].slot;
        slot_held_[release_slot_] = false;
      }
      releasing_.erase(releasing_.begin() + i);
      break;
    }
  }
  desc_ready_ = int(rng_() % 100) >= options_.desc_stall;
}

void FetchBench::accept_descriptor() {
  int tag = dut_->desc_tag, cx = dut_->desc_ctu_x, cy = dut_->desc_ctu_y, slot = dut_->desc_slot;
  if (expect_pic_ >= runs_.size()) {
    error("descriptor (%d,%d) after the last picture", cx, cy);
    return;
  }
  PictureRun& run = runs_[expect_pic_];
  int want_x = expect_ctu_ % run.columns, want_y = expect_ctu_ / run.columns;
  bool first = expect_ctu_ == 0;
  bool last = expect_ctu_ == run.columns * run.rows - 1;
  if (!committed_.count(int(expect_pic_)))
    error("descriptor of picture %zu before its tag was taken", expect_pic_);
  if (tag != run.tag || cx != want_x || cy != want_y || int(dut_->desc_qp) != run.spec.qp ||
      bool(dut_->desc_first) != first || bool(dut_->desc_last) != last)
    error("descriptor tag %d CTU (%d,%d) qp %d first %d last %d, expected tag %d CTU (%d,%d) "
          "qp %d first %d last %d",
          tag, cx, cy, int(dut_->desc_qp), int(dut_->desc_first), int(dut_->desc_last), run.tag,
          want_x, want_y, run.spec.qp, first, last);
  if (slot >= kNumSlots || slot_held_[slot]) {
    error("descriptor names slot %d, which is not free", slot);
  } else {
    slot_held_[slot] = true;
  }
  run.desc_cycles.push_back(cycle_);
  ++run.received;
  companion_queue_.push_back({int(expect_pic_), want_x, want_y, slot < kNumSlots ? slot : 0, 0, 0});
  if (++expect_ctu_ == run.columns * run.rows) {
    ++expect_pic_;
    expect_ctu_ = 0;
  }
}

void FetchBench::step_reader(Reader& reader) {
  if (reader.busy && reader.issued < reader.words) {
    reader.pending = true;
    reader.pending_addr = reader.issued++;
    return;
  }
  if (reader.busy && !reader.pending) finish_read(reader);
  if (reader.busy) return;

  // A reader never names a slot the other reader is on
  std::deque<HeldCtu>& queue = &reader == &readers_[0] ? companion_queue_ : slot_queue_;
  if (queue.empty()) return;
  const Reader& other = &reader == &readers_[0] ? readers_[1] : readers_[0];
  if (other.busy && other.ctu.slot == queue.front().slot) return;
  reader.ctu = queue.front();
  queue.pop_front();
  reader.busy = true;
  reader.issued = 0;
  reader.data.assign(reader.words, {});
  if (&reader == &readers_[1]) reader.port = 1 + (slot_port_toggle_++ & 1);
}

void FetchBench::finish_read(Reader& reader) {
  reader.busy = false;
  HeldCtu ctu = reader.ctu;
  if (&reader == &readers_[0]) {
    check_companion(ctu, reader.data);
    slot_queue_.push_back(ctu);
    return;
  }
  check_slot(ctu, reader.data);
  if (ctu.pass == 0) {
    ctu.pass = 1;
    ++runs_[ctu.picture].checked;
    ctu.release_cycle = cycle_ + (options_.hold ? rng_() % options_.hold : 0);
  } else {
    ctu.release_cycle = cycle_;
  }
  releasing_.push_back(ctu);
}

void FetchBench::check_slot(const HeldCtu& ctu, const std::vector<std::vector<uint16_t>>& words) {
  const PictureRun& run = runs_[ctu.picture];
  tb::SourceCtu want = tb::padded_ctu(run.picture, run.spec.bd10, ctu.cx, ctu.cy);
  int mismatches = 0;
  for (int w = 0; w < kSrcWords && mismatches < 3; ++w) {
    for (int k = 0; k < 32; ++k) {
      uint16_t expected;
      if (w < 128) expected = want.luma[w / 2][32 * (w % 2) + k];
      else if (w < 160) expected = want.cb[w - 128][k];
      else expected = want.cr[w - 160][k];
      if (words[w][k] != expected) {
        error("picture %d CTU (%d,%d) slot %d%s word %d sample %d: expected %u, seen %u",
              ctu.picture, ctu.cx, ctu.cy, ctu.slot, ctu.pass ? " (before release)" : "", w, k,
              expected, words[w][k]);
        ++mismatches;
        break;
      }
    }
  }
}

void FetchBench::check_companion(const HeldCtu& ctu,
                                 const std::vector<std::vector<uint16_t>>& words) {
  const PictureRun& run = runs_[ctu.picture];
  tb::SourceCtu src = tb::padded_ctu(run.picture, run.spec.bd10, ctu.cx, ctu.cy);
  int mismatches = 0;
  for (int w = 0; w < kDsWords && mismatches < 3; ++w) {
    for (int k = 0; k < 16; ++k) {
      uint16_t expected;
      if (w < 64) {
        int y = w / 2, x = 16 * (w % 2) + k;
        expected = tb::mean4(src.luma[2 * y][2 * x], src.luma[2 * y][2 * x + 1],
                             src.luma[2 * y + 1][2 * x], src.luma[2 * y + 1][2 * x + 1]);
      } else {
        auto& plane = w < 80 ? src.cb : src.cr;
        int y = w < 80 ? w - 64 : w - 80;
        expected = tb::mean4(plane[2 * y][2 * k], plane[2 * y][2 * k + 1], plane[2 * y + 1][2 * k],
                             plane[2 * y + 1][2 * k + 1]);
      }
      if (words[w][k] != expected) {
        error("picture %d CTU (%d,%d) companion of slot %d word %d sample %d: expected %u, seen %u",
              ctu.picture, ctu.cx, ctu.cy, ctu.slot, w, k, expected, words[w][k]);
        ++mismatches;
        break;
      }
    }
  }
}

void FetchBench::check_bursts(PictureRun& run) {
  uint64_t low = run.layout.base_y, high = run.layout.end;
  uint64_t bursts = 0, beats = 0;
  std::set<uint64_t> seen;
  for (const tb::Burst& burst : memory_.history()) {
    if (burst.addr < low || burst.addr >= high) continue;
    ++bursts;
    beats += burst.beats;
    for (uint32_t i = 0; i < burst.beats; ++i) seen.insert(burst.addr + 16 * i);
  }

  // Every beat holding a picture byte must have been read
  uint64_t missing = 0;
  for (const tb::PlaneWindow& plane : tb::picture_windows(run.picture, run.layout))
    for (uint32_t y = 0; y < plane.rows; ++y)
      for (uint32_t x = 0; x < plane.row_bytes; x += 16)
        missing += !seen.count((plane.base + uint64_t(y) * plane.stride + x) & ~uint64_t(15));
  if (missing) error("picture %d: %llu beats of the picture never read", int(&run - runs_.data()),
                     (unsigned long long)missing);

  uint64_t bound = burst_bound(run);
  if (bursts > bound)
    error("picture %d: %llu bursts, more than the %llu of paired and merged row segments",
          int(&run - runs_.data()), (unsigned long long)bursts, (unsigned long long)bound);

  // Mean period over whole fetch units, from the last CTU of the first unit (a pair, or a lone
  // CTU in a one-column picture) to the last descriptor. The two CTUs of a pair come out a cycle
  // apart, so a start in mid-pair would skew the mean.
  double interval = 0;
  size_t first_end = run.columns > 1 ? 1 : 0;
  if (run.desc_cycles.size() > first_end + 1)
    interval = double(run.desc_cycles.back() - run.desc_cycles[first_end]) /
               (run.desc_cycles.size() - 1 - first_end);
  std::printf("picture %d %ux%u %s bd%d stride %u/%u: %llu bursts (bound %llu), %llu beats, "
              "%zu distinct, %.0f cycles per CTU\n",
              int(&run - runs_.data()), run.spec.width, run.spec.height,
              run.spec.planar8 ? "planar8" : "p010", run.spec.bd10 ? 10 : 8, run.layout.stride_y,
              run.layout.stride_c, (unsigned long long)bursts, (unsigned long long)bound,
              (unsigned long long)beats, seen.size(), interval);
  if (options_.budget > 0 && interval > options_.budget) {
    error("picture %d: %.0f cycles per CTU, budget %.0f", int(&run - runs_.data()), interval,
          options_.budget);
    ++budget_misses_;
  }
}

void FetchBench::reset() {
  // Testbench state goes first, so nothing is read or released while the block is in reset
  next_pic_ = runs_.size();
  desc_ready_ = false;
  release_slot_ = -1;
  std::fill(std::begin(slot_held_), std::end(slot_held_), false);
  companion_queue_.clear();
  slot_queue_.clear();
  releasing_.clear();
  for (Reader& reader : readers_) reader.busy = reader.pending = false;

  dut_->rst_n = 0;
  for (int i = 0; i < 8; ++i) {
    tick();
    if (dut_->arvalid || dut_->rready || dut_->desc_valid || dut_->pic_ready)
      error("fetch offers or accepts a transfer during reset");
  }
  dut_->rst_n = 1;
  memory_.reset();
  memory_.clear_history();

  next_pic_ = expect_pic_ = 0;
  expect_ctu_ = 0;
  committed_.clear();
  for (PictureRun& run : runs_) {
    run.received = run.checked = 0;
    run.desc_cycles.clear();
  }
}

void FetchBench::load_ring() {
  ring_loaded_ = false;
  for (const PictureRun& run : runs_) {
    dut_->cfg_write = 1;
    dut_->cfg_tag = run.tag;
    dut_->cfg_pic_id = 0x100 + run.tag;
    dut_->cfg_width = run.spec.width;
    dut_->cfg_height = run.spec.height;
    dut_->cfg_planar8 = run.spec.planar8;
    dut_->cfg_bit_depth_10 = run.spec.bd10;
    dut_->cfg_bank = 0;
    dut_->cfg_qp = run.spec.qp;
    dut_->cfg_cb_qp_offset = 0;
    dut_->cfg_cr_qp_offset = 0;
    dut_->cfg_base_y = run.layout.base_y;
    dut_->cfg_base_cb = run.layout.base_cb;
    dut_->cfg_base_cr = run.layout.base_cr;
    dut_->cfg_stride_y = run.layout.stride_y;
    dut_->cfg_stride_c = run.layout.stride_c;
    tick();
  }
  dut_->cfg_write = 0;
  ring_loaded_ = true;
}

bool FetchBench::run_pictures(uint64_t stop_cycle) {
  load_ring();
  uint64_t last_progress = cycle_;
  uint64_t last_beats = 0;
  size_t last_checked = 0;
  for (;;) {
    tick();
    if (stop_cycle && cycle_ >= stop_cycle) return false;

    size_t checked = 0;
    for (const PictureRun& run : runs_) checked += run.checked;
    uint64_t beats = memory_.beats_delivered();
    if (beats != last_beats || checked != last_checked) {
      last_beats = beats;
      last_checked = checked;
      last_progress = cycle_;
    }
    bool done = expect_pic_ == runs_.size() && releasing_.empty() && slot_queue_.empty() &&
                companion_queue_.empty() && !readers_[0].busy && !readers_[1].busy;
    if (done) return true;
    if (cycle_ - last_progress > options_.watchdog) {
      error("watchdog: no progress for %llu cycles at picture %zu CTU %d",
            (unsigned long long)options_.watchdog, expect_pic_, expect_ctu_);
      return true;
    }
  }
}

int FetchBench::run() {
  if (options_.pictures.size() > kRingDepth) {
    std::printf("FAIL: at most %d pictures per run\n", kRingDepth);
    return 2;
  }

  // Random pictures with random P010 low bits, which the block must ignore
  std::mt19937_64 content(options_.seed * 11 + 5);
  runs_.resize(options_.pictures.size());
  for (size_t i = 0; i < runs_.size(); ++i) {
    PictureRun& run = runs_[i];
    run.spec = options_.pictures[i];
    run.tag = int((3 * i + 7) % kRingDepth);
    run.picture.width = run.spec.width;
    run.picture.height = run.spec.height;
    run.picture.planar8 = run.spec.planar8;
    size_t luma = size_t(run.spec.width) * run.spec.height;
    uint16_t mask = run.spec.planar8 ? 0xff : 0xffff;
    for (auto* plane : {&run.picture.luma, &run.picture.cb, &run.picture.cr}) {
      plane->resize(plane == &run.picture.luma ? luma : luma / 4);
      for (auto& value : *plane) value = uint16_t(content()) & mask;
    }
    uint64_t base = 0x0300000000ull + i * 0x2000000ull + 64 * (i % 7);
    run.layout = tb::place_picture(run.picture, base, run.spec.stride_y, run.spec.stride_c);
    tb::store_picture(memory_, run.picture, run.layout);
    memory_.allow(int(i), tb::picture_windows(run.picture, run.layout));
    run.columns = int((run.spec.width + 63) / 64);
    run.rows = int((run.spec.height + 63) / 64);
  }

  reset();
  if (options_.reset_at) {
    run_pictures(cycle_ + options_.reset_at);
    std::printf("reset at cycle %llu with %zu bursts outstanding\n", (unsigned long long)cycle_,
                memory_.outstanding());
    reset();
  }
  run_pictures(0);

  for (PictureRun& run : runs_) {
    if (run.checked != run.columns * run.rows)
      error("picture %d: %d of %d CTUs checked", int(&run - runs_.data()), run.checked,
            run.columns * run.rows);
    check_bursts(run);
  }
  for (int i = 0; i < 16; ++i) tick();
  if (dut_->desc_valid) error("descriptor offered after the last picture");
  if (memory_.outstanding()) error("%zu bursts still outstanding", memory_.outstanding());
  errors_ += memory_.faults();

  std::printf("max bursts outstanding %zu\n", memory_.max_outstanding_seen());
  std::printf("%s: %d errors in %llu cycles\n", errors_ ? "FAIL" : "PASS", errors_,
              (unsigned long long)cycle_);

  // Exit code 3 lets the runner keep a missed budget apart from a data or protocol error
  if (errors_ && errors_ == budget_misses_) return 3;
  return errors_ ? 1 : 0;
}

// --pic WxH:FORMAT:BD:QP[:stride=S][:stride_c=S]
PictureSpec parse_picture(const std::string& text) {
  std::vector<std::string> fields;
  size_t start = 0;
  for (;;) {
    size_t colon = text.find(':', start);
    fields.push_back(text.substr(start, colon - start));
    if (colon == std::string::npos) break;
    start = colon + 1;
  }
  PictureSpec spec;
  if (fields.size() < 4 ||
      std::sscanf(fields[0].c_str(), "%ux%u", &spec.width, &spec.height) != 2)
    throw std::runtime_error("bad --pic " + text);
  if (fields[1] != "p010" && fields[1] != "planar8")
    throw std::runtime_error("unknown format " + fields[1]);
  spec.planar8 = fields[1] == "planar8";
  spec.bd10 = std::stoi(fields[2]) == 10;
  spec.qp = std::stoi(fields[3]);
  for (size_t i = 4; i < fields.size(); ++i) {
    size_t equals = fields[i].find('=');
    std::string key = fields[i].substr(0, equals);
    uint32_t value = uint32_t(std::stoul(fields[i].substr(equals + 1), nullptr, 0));
    if (key == "stride") spec.stride_y = value;
    else if (key == "stride_c") spec.stride_c = value;
    else throw std::runtime_error("unknown picture option " + key);
  }
  return spec;
}

Options parse_options(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    auto value = [&]() -> std::string {
      if (i + 1 >= argc) throw std::runtime_error(arg + " needs a value");
      return argv[++i];
    };
    if (arg.rfind("+verilator", 0) == 0) continue;
    if (arg == "--pic") options.pictures.push_back(parse_picture(value()));
    else if (arg == "--latency") options.latency = uint32_t(std::stoul(value()));
    else if (arg == "--bubble") options.bubble = std::stoi(value());
    else if (arg == "--ar-stall") options.ar_stall = std::stoi(value());
    else if (arg == "--desc-stall") options.desc_stall = std::stoi(value());
    else if (arg == "--hold") options.hold = uint32_t(std::stoul(value()));
    else if (arg == "--recheck") options.recheck = true;
    else if (arg == "--seed") options.seed = std::stoull(value());
    else if (arg == "--reset-at") options.reset_at = std::stoull(value());
    else if (arg == "--budget") options.budget = std::stod(value());
    else if (arg == "--watchdog") options.watchdog = std::stoull(value());
    else if (arg == "--verbose") options.verbose = true;
    else throw std::runtime_error("unknown option " + arg);
  }
  if (options.pictures.empty()) throw std::runtime_error("no --pic given");
  return options;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  try {
    Options options = parse_options(argc, argv);
    FetchBench bench(options, context.get());
    return bench.run();
  } catch (const std::exception& failure) {
    std::printf("FAIL: %s\n", failure.what());
    return 2;
  }
}
