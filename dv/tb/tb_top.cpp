// Top-level testbench for tpz_top, checked beat by beat against the C++ model
#include <algorithm>
#include <array>
#include <chrono>
#include <cmath>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vtpz_top.h"
#include "verilated.h"

#include "apb_map.h"
#include "axi_memory.h"
#include "encoder.h"
#include "picture.h"
#include "search_stats.h"
#include "stream_sink.h"
#include "syntax_view.h"
#include "tpz_model.h"
#include "units.h"

namespace {

struct PictureSpec {
  std::string file;
  bool planar8 = false;
  bool bd10 = false;
  int qp = 32;
  uint32_t width = 0, height = 0;
  int bank = 0;
  int cb_offset = 0, cr_offset = 0;
  uint32_t stride_y = 0, stride_c = 0;
  int id = -1;
  int after = 0;
  tb::SearchSettings search = tb::SearchSettings::reset_values();

  // A window of a larger file when file_width is set
  uint32_t file_width = 0, file_height = 0;
  uint32_t crop_x = 0, crop_y = 0;
};

// Content for --random, one lavfi picture in both formats with the settings it pins
struct Source {
  std::string stem;
  uint32_t width = 0, height = 0;
  std::vector<std::pair<std::string, std::string>> pinned;
};

std::string describe_picture(const PictureSpec& spec);

struct PictureRun {
  PictureSpec spec;
  tb::Picture picture;
  tb::Layout layout;
  tpz::PicConfig config{};
  int tag = -1;
  int ctus = 0;
  std::vector<tpz::CtuPackets> expected;
  std::vector<std::vector<tpz::Beat>> seen[2];
  uint64_t push_cycle = 0;
  uint64_t done_cycle[2] = {0, 0};
  bool released = false;

  // Per CTU, from the syntax stream
  std::vector<uint64_t> syn_cycle;
  std::vector<uint32_t> nominal;
  std::vector<uint8_t> guards;
  int coded_tu_splits = 0;
  std::unique_ptr<tb::ModeMap> modes;

  // Candidate store entry of the 64x64 PU of every CTU, with --expect-second64
  std::vector<std::vector<int>> root_candidates;

  // The model's decisions on the speculative paths, with --expect-min
  tb::SearchStats search_stats;
};

struct Options {
  std::vector<PictureSpec> pictures;
  uint32_t latency = 200;
  int syn_stall = 10, rec_stall = 10;
  int bubble = 0;
  int ar_stall = 0;
  uint64_t seed = 1;
  uint64_t watchdog = 200000;
  uint64_t reset_at = 0;
  bool apb_errors = false;
  bool apb_map = false;
  bool apb_read_noise = false;
  bool verbose = false;
  bool model_only = false;
  bool expect_flat = false;
  bool expect_second64 = false;
  int expect_guards = -1;
  int expect_tu_split = -1;
  std::vector<std::pair<std::string, int>> expect_min;
  double period_budget = 0;
  double worst_period_budget = 0;
  double ctu_budget = 0;
  int progress = 0;

  // Highest allowed ratio of the block's total J to the exhaustive search's, 0 for no check
  double quality_limit = 0;

  // Randomized search settings
  bool random = false;
  uint64_t random_seed = 0;
  int random_pictures = 3;
  int random_ctus = 8;
  std::vector<Source> sources;
};

constexpr uint8_t kGuardSplit = 1;
constexpr uint8_t kGuardFallback = 2;

struct ResetRequest {};

constexpr int kSyn = 0;
constexpr int kRec = 1;
constexpr int kRingDepth = 10;
constexpr int kQueueDepth = 4;

// A release is taken to reach the ring within this many cycles of the last beat
constexpr uint64_t kReleaseSlack = 64;

// Default rate tables, computed here from the register description
tpz::Tables spec_default_tables() {
  tpz::Tables tables{};
  for (int q = 0; q < 52; ++q) {
    double lambda = 0.57 * std::pow(2.0, (q - 12) / 3.0);
    tables.lambda_rdo[q] = uint32_t(std::lround(256.0 * lambda));
    tables.lambda_rmd[q] = uint32_t(std::lround(256.0 * std::sqrt(lambda)));
  }
  const uint8_t head[18] = {16, 16, 16, 16, 8, 24, 16, 32, 32, 80, 8, 40, 16, 16, 8, 24, 8, 24};
  for (int i = 0; i < 18; ++i) tables.cost[i] = head[i];
  tables.cost[18] = 4;
  tables.cost[19] = 40;
  tables.cost[20] = 64;
  for (int a = 3; a <= 14; ++a) tables.cost[18 + a] = uint8_t(std::min(80 + 16 * (a - 3), 255));
  tables.cost[33] = 255;
  tables.cost[34] = 32;
  tables.cost[35] = 0;
  return tables;
}

// Bank 1 variant, so a picture naming bank 1 codes differently from bank 0
tpz::Tables bank1_tables(const tpz::Tables& defaults) {
  tpz::Tables tables = defaults;
  for (int q = 0; q < 52; ++q) {
    tables.lambda_rdo[q] = std::min<uint32_t>(defaults.lambda_rdo[q] * 5 / 2, 0xffffff);
    tables.lambda_rmd[q] = std::min<uint32_t>(defaults.lambda_rmd[q] * 3 / 4, 0xffff);
  }
  for (int i = 0; i < 35; ++i) tables.cost[i] = uint8_t(std::min(defaults.cost[i] + 3 * (i % 5), 255));
  return tables;
}

bool same_tables(const tpz::Tables& a, const tpz::Tables& b) {
  for (int q = 0; q < 52; ++q)
    if (a.lambda_rdo[q] != b.lambda_rdo[q] || a.lambda_rmd[q] != b.lambda_rmd[q]) return false;
  for (int i = 0; i < 36; ++i)
    if (a.cost[i] != b.cost[i]) return false;
  return true;
}

uint64_t header_beat(const PictureRun& run, int cx, int cy) {
  int columns = (run.spec.width + 63) / 64;
  int rows = (run.spec.height + 63) / 64;
  bool first = cx == 0 && cy == 0;
  bool last = cx == columns - 1 && cy == rows - 1;
  return uint64_t(1) << 60 | uint64_t(run.config.pic_id) << 44 | uint64_t(cx) << 38 |
         uint64_t(cy) << 32 | uint64_t(run.spec.qp) << 26 | uint64_t(run.tag) << 22 |
         uint64_t(first) << 21 | uint64_t(last) << 20 | uint64_t(run.spec.bd10) << 19 |
         uint64_t(run.spec.cb_offset & 31) << 14 | uint64_t(run.spec.cr_offset & 31) << 9 |
         uint64_t(run.spec.search.strong_smooth) << 8;
}

class Harness {
 public:
  Harness(const Options& options, VerilatedContext* context)
      : options_(options),
        context_(context),
        top_(new Vtpz_top(context)),
        memory_(options.seed * 7 + 3),
        read_noise_(options.seed * 7 + 5),
        sinks_{tb::StreamSink("syntax", options.syn_stall, options.seed * 2 + 1),
               tb::StreamSink("reconstruction", options.rec_stall, options.seed * 2 + 2)} {
    memory_.latency = options.latency;
    memory_.bubble_percent = options.bubble;
    memory_.ar_stall_percent = options.ar_stall;
    memory_.verbose = options.verbose;
  }

  ~Harness() { top_->final(); }

  int run();

 private:
  void tick();
  uint32_t apb_access(bool write, uint32_t addr, uint32_t data, bool* slverr = nullptr);
  uint32_t apb_read(uint32_t addr);
  void apb_write(uint32_t addr, uint32_t data, bool* slverr = nullptr) {
    apb_access(true, addr, data, slverr);
  }

  void reset();
  void encode_all();
  void restart();
  void check_identity();
  void check_apb_errors();
  bool startup_word(uint32_t addr, uint32_t* value) const;
  void check_apb_map();
  void push_refused(uint32_t reason_a, uint32_t reason_b);
  void wait_cycles(uint64_t cycles);
  void check_tables(int bank, const tpz::Tables& expected);
  void write_tables(int bank, const tpz::Tables& tables);
  void prepare(PictureRun& run, int index);
  void push(PictureRun& run);
  void expect(PictureRun& run);
  void collect();
  void check_packet(int stream, const std::vector<tpz::Beat>& packet);
  void check_syntax(PictureRun& run, int cx, int cy, const std::vector<tpz::Beat>& packet);
  std::vector<tpz::RoughCtu> rough_search(const PictureRun& run);
  void find_root_candidates(PictureRun& run, const std::vector<tpz::RoughCtu>& rough);
  void count_search_paths(PictureRun& run, const std::vector<tpz::RoughCtu>& rough);
  void finish_picture(PictureRun& run);
  void report();
  void summarize();
  uint64_t stream_cost(const PictureRun& run, const std::vector<std::vector<tpz::Beat>>& packets);
  void check_quality();
  void print_drawn();
  void error(const char* format, ...) __attribute__((format(printf, 2, 3)));

  Options options_;
  VerilatedContext* context_;
  std::unique_ptr<Vtpz_top> top_;
  tb::AxiMemory memory_;
  std::mt19937 read_noise_;
  tb::StreamSink sinks_[2];
  std::vector<PictureRun> runs_;
  std::deque<std::pair<int, int>> pending_[2];
  bool reset_due_ = false;
  tpz::Tables tables_[2];
  bool ring_busy_[kRingDepth] = {};
  uint64_t last_release_cycle_ = 0;
  int last_pushed_ = -1;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  int budget_misses_ = 0;
  int quality_misses_ = 0;
  int ctus_seen_ = 0;
  int second64_wins_ = 0;
  std::chrono::steady_clock::time_point start_ = std::chrono::steady_clock::now();

  // APB signals driven in the coming cycle and the reply seen at its edge
  bool psel_ = false, penable_ = false, pwrite_ = false;
  uint32_t paddr_ = 0, pwdata_ = 0;
  uint32_t pstrb_ = 0xf;
  bool pready_seen_ = false, pslverr_seen_ = false;
  uint32_t prdata_seen_ = 0;
};

void Harness::error(const char* format, ...) {
  if (++errors_ > 20) return;
  std::printf("ERROR [%llu] ", (unsigned long long)cycle_);
  va_list args;
  va_start(args, format);
  std::vprintf(format, args);
  va_end(args);
  std::printf("\n");
}

void Harness::tick() {
  if (reset_due_ && cycle_ == options_.reset_at) {
    reset_due_ = false;
    throw ResetRequest{};
  }

  // Inputs for this cycle
  top_->psel = psel_;
  top_->penable = penable_;
  top_->pwrite = pwrite_;
  top_->paddr = paddr_;
  top_->pwdata = pwdata_;
  top_->pstrb = pstrb_;
  top_->arready = memory_.arready();
  top_->rvalid = memory_.rvalid();
  top_->rlast = memory_.rlast();
  top_->rid = 0;
  top_->rresp = 0;
  for (int half = 0; half < 2; ++half) {
    uint64_t word = memory_.rdata_word(half);
    top_->rdata[2 * half] = uint32_t(word);
    top_->rdata[2 * half + 1] = uint32_t(word >> 32);
  }
  top_->syn_tready = sinks_[kSyn].tready();
  top_->rec_tready = sinks_[kRec].tready();
  top_->clk = 0;
  top_->eval();

  // Handshakes as the edge will see them
  bool arvalid = top_->arvalid;
  bool r_fire = top_->rvalid && top_->rready;
  uint64_t araddr = top_->araddr;
  uint32_t arlen = top_->arlen, arsize = top_->arsize, arburst = top_->arburst;
  uint32_t arid = top_->arid, arcache = top_->arcache, arprot = top_->arprot;
  bool syn_valid = top_->syn_tvalid, rec_valid = top_->rec_tvalid;
  uint64_t syn_data = top_->syn_tdata, rec_data = top_->rec_tdata;
  bool syn_last = top_->syn_tlast, rec_last = top_->rec_tlast;
  uint8_t syn_user = top_->syn_tuser, rec_user = top_->rec_tuser;
  pready_seen_ = top_->pready;
  pslverr_seen_ = top_->pslverr;
  prdata_seen_ = top_->prdata;

  top_->clk = 1;
  top_->eval();

  // A failed assertion only counts here, so the run ends with its cycle and the drawn settings
  if (context_->errorCount()) {
    error("assertion failed in the design, see the message above");
    print_drawn();
    throw std::runtime_error("stopped at the first failed assertion");
  }

  memory_.clock(cycle_, arvalid, araddr, arlen, arsize, arburst, arid, arcache, arprot, r_fire);
  sinks_[kSyn].clock(cycle_, syn_valid, syn_data, syn_last, syn_user);
  sinks_[kRec].clock(cycle_, rec_valid, rec_data, rec_last, rec_user);
  ++cycle_;
  collect();
}

uint32_t Harness::apb_access(bool write, uint32_t addr, uint32_t data, bool* slverr) {
  psel_ = true;
  penable_ = false;
  pwrite_ = write;
  paddr_ = addr;
  pwdata_ = data;
  pstrb_ = 0xf;

  // A read under --apb-read-noise drives pstrb low and pwdata that changes from setup to access,
  // which APB4 allows because the bridge drives pwdata in writes only
  bool noise = !write && options_.apb_read_noise;
  if (noise) {
    pwdata_ = uint32_t(read_noise_());
    pstrb_ = 0;
  }
  tick();

  penable_ = true;
  if (noise) pwdata_ = uint32_t(read_noise_());
  int waits = 0;
  do {
    tick();
    if (++waits > 16) {
      error("APB access to 0x%03x never completed", addr);
      break;
    }
  } while (!pready_seen_);
  if (waits > 1) error("APB access to 0x%03x took %d wait states", addr, waits - 1);

  psel_ = false;
  penable_ = false;
  if (slverr) *slverr = pslverr_seen_;
  return prdata_seen_;
}

uint32_t Harness::apb_read(uint32_t addr) {
  bool slverr = false;
  uint32_t data = apb_access(false, addr, 0, &slverr);
  if (slverr) error("read of register 0x%03x gave pslverr", addr);
  return data;
}

void Harness::reset() {
  top_->rst_n = 0;
  for (int i = 0; i < 10; ++i) {
    tick();
    if (top_->pready || top_->arvalid || top_->rready || top_->syn_tvalid || top_->rec_tvalid)
      error("a port offers or accepts a transfer during reset");
  }
  top_->rst_n = 1;
  memory_.reset();
  sinks_[kSyn].reset();
  sinks_[kRec].reset();
}

void Harness::check_identity() {
  uint32_t id = apb_read(apb::kId);
  uint32_t version = apb_read(apb::kVersion);
  uint32_t status = apb_read(apb::kStatus);
  if (id != 0x54505A31) error("ID reads 0x%08x", id);
  if (version != 0x00010000) error("VERSION reads 0x%08x", version);
  if (status != apb::kStatusIdle) error("STATUS after reset reads 0x%08x", status);

  const uint32_t search_registers[4][2] = {{apb::kPicSearch, apb::kPicSearchReset},
                                           {apb::kPicRmdCap, apb::kPicRmdCapReset},
                                           {apb::kPicRdoCount, apb::kPicRdoCountReset},
                                           {apb::kPicGuard, apb::kPicGuardReset}};
  for (const auto& entry : search_registers) {
    uint32_t value = apb_read(entry[0]);
    if (value != entry[1])
      error("register 0x%03x reads 0x%08x after reset, expected 0x%08x", entry[0], value,
            entry[1]);
  }
}

// An unmapped access, then PUSHes of an empty queue that break one rule each
void Harness::check_apb_errors() {
  bool slverr = false;
  uint32_t data = apb_access(false, 0x020, 0, &slverr);
  if (!slverr || data != 0) error("unmapped read gave pslverr %d data 0x%08x", slverr, data);
  if (!(apb_read(apb::kIrqStatus) & apb::kIrqUnmapped)) error("unmapped read left UNMAPPED clear");

  apb_write(apb::kPicId, 0x1234);
  apb_write(apb::kPicSize, 68 | 64 << 16);
  apb_write(apb::kPicFormat, 1);
  apb_write(apb::kPicQp, 32);
  apb_write(apb::kStride, 128 | 64 << 16);
  push_refused(3, 3);

  apb_write(apb::kPicSize, 64 | 64 << 16);
  apb_write(apb::kBaseYLo, 0x20);
  push_refused(4, 4);

  // Search settings out of range, each refused as a bad geometry (3) ahead of the bad layout (4).
  // Guard limits at the edge of the legal range leave the layout as the only fault. Search words
  // keep ROUGH_SPLIT and SPLIT_MARGIN at reset except where a row names them.
  const tb::SearchSettings good = tb::SearchSettings::reset_values();
  const uint32_t bad_search[][5] = {
      {apb::kPicSearch, 0x00003523, 0, 0, 3},                    // DEPTH_MIN 3 above DEPTH_MAX 2
      {apb::kPicSearch, 0x00003550, 0, 0, 3},                    // DEPTH_MAX 5
      {apb::kPicSearch, 0x0000f140, 0, 0, 4},                    // SPLIT_MARGIN 15, no ROUGH_SPLIT
      {apb::kPicSearch, 0x00000540, 0, 0, 4},                    // SPLIT_MARGIN 0
      {apb::kPicRmdCap, 0x000aa0aa, 0, 0, 3},                    // RMD_CAP[2] 0
      {apb::kPicRmdCap, 0x000baaaa, 0, 0, 3},                    // RMD_CAP[4] 11
      {apb::kPicRdoCount, 0x000002ff, 0, 0, 3},                  // RDO_COUNT[0] 3
      {apb::kPicRdoCount, 0x000003fe, 0, 0, 3},                  // RDO_COUNT[4] 3
      {apb::kPicRdoCount, 0x000002f2, 0, 0, 3},                  // RDO_COUNT[1] 0
      {apb::kPicGuard, 0x0a280a29, 0, 0, 3},                     // GUARD_SPLIT 2,601 above 2,600
      {apb::kPicGuard, 0xffff0000, 0, 0, 4},                     // GUARD_SPLIT 0 below 65,535
      {apb::kPicGuard, 0x08870000, 0, 0, 3},                     // GUARD_FALLBACK 2,183
      {apb::kPicGuard, 0x08870887, apb::kPicSearch, 0x2443, 3},  // 2,183 in {3,4}
      {apb::kPicGuard, 0x08880888, apb::kPicSearch, 0x2443, 4},  // 2,184 in {3,4}
      {apb::kPicSearch, 0x00002544, 0, 0, 3},                    // reset limits of 2,600 in {4,4}
      {apb::kPicGuard, 0x0c070c07, apb::kPicSearch, 0x2444, 3},  // 3,079 in {4,4}
      {apb::kPicGuard, 0x0c080c08, apb::kPicSearch, 0x2444, 4},  // 3,080 in {4,4}
      {apb::kPicGuard, 0x0c080c09, apb::kPicSearch, 0x2444, 3},  // split 3,081 above 3,080 in {4,4}
      {apb::kPicGuard, 0xffffffff, apb::kPicSearch, 0x2444, 4}}; // both at 65,535 in {4,4}
  for (const auto& bad : bad_search) {
    apb_write(bad[0], bad[1]);
    if (bad[2]) apb_write(bad[2], bad[3]);
    push_refused(bad[4], bad[4]);
    apb_write(apb::kPicSearch, good.search_word());
    apb_write(apb::kPicRmdCap, good.cap_word());
    apb_write(apb::kPicRdoCount, good.count_word());
    apb_write(apb::kPicGuard, good.guard_word());
  }

  apb_write(apb::kIrqStatus, apb::kIrqPushRefused | apb::kIrqUnmapped);
  if (apb_read(apb::kIrqStatus) != 0) error("IRQ_STATUS not cleared by its W1C write");
  if (apb_read(apb::kStatus) != apb::kStatusIdle) error("a refused PUSH changed STATUS");
}

// Value of a mapped word at start-up with PIC_DONE enabled, false for an address with no register
bool Harness::startup_word(uint32_t addr, uint32_t* value) const {
  const uint32_t registers[][2] = {{apb::kId, 0x54505A31},
                                   {apb::kVersion, 0x00010000},
                                   {apb::kCtrl, 0},
                                   {apb::kStatus, apb::kStatusIdle},
                                   {apb::kIrqStatus, 0},
                                   {apb::kIrqEnable, apb::kIrqPicDone},
                                   {apb::kPushError, 0},
                                   {apb::kDoneId, 0},
                                   {apb::kPicId, 0},
                                   {apb::kPicSize, 0},
                                   {apb::kPicFormat, 0},
                                   {apb::kPicQp, 0},
                                   {apb::kBaseYLo, 0},
                                   {apb::kBaseYHi, 0},
                                   {apb::kBaseCbLo, 0},
                                   {apb::kBaseCbHi, 0},
                                   {apb::kBaseCrLo, 0},
                                   {apb::kBaseCrHi, 0},
                                   {apb::kStride, 0},
                                   {apb::kPicSearch, apb::kPicSearchReset},
                                   {apb::kPicRmdCap, apb::kPicRmdCapReset},
                                   {apb::kPicRdoCount, apb::kPicRdoCountReset},
                                   {apb::kPicGuard, apb::kPicGuardReset}};
  for (const auto& entry : registers) {
    if (entry[0] == addr) {
      *value = entry[1];
      return true;
    }
  }

  for (int bank = 0; bank < 2; ++bank) {
    const tpz::Tables& tables = tables_[bank];
    uint32_t offset = addr - apb::kTableBank[bank];
    auto within = [&](uint32_t start, uint32_t words) {
      return offset >= start && offset < start + 4 * words;
    };
    if (within(apb::kLambdaRdo, 52)) {
      *value = tables.lambda_rdo[(offset - apb::kLambdaRdo) / 4];
      return true;
    }
    if (within(apb::kLambdaRmd, 52)) {
      *value = tables.lambda_rmd[(offset - apb::kLambdaRmd) / 4];
      return true;
    }
    if (within(apb::kCosts, 9)) {
      uint32_t k = (offset - apb::kCosts) / 4;
      *value = 0;
      for (int j = 0; j < 4; ++j) *value |= uint32_t(tables.cost[4 * k + j]) << (8 * j);
      return true;
    }
  }
  return false;
}

// Every word of the APB window read, then every unmapped word written. Each unmapped access
// must set UNMAPPED and is cleared straight after, so a fault shows at its own address.
void Harness::check_apb_map() {
  int read_faults = 0, write_faults = 0, irq_faults = 0;
  std::map<uint32_t, uint32_t> held;
  std::vector<uint32_t> unmapped;

  auto check_irq = [&](uint32_t addr, bool mapped) {
    uint32_t expected = mapped ? 0 : apb::kIrqUnmapped;
    uint32_t irq = apb_read(apb::kIrqStatus);
    if (irq != expected && irq_faults++ < 4)
      error("address map: IRQ_STATUS 0x%08x after access to 0x%03x, expected 0x%08x", irq, addr,
            expected);
    if (!mapped) apb_write(apb::kIrqStatus, apb::kIrqUnmapped);
  };

  // Reads
  for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
    uint32_t expected = 0;
    bool mapped = startup_word(addr, &expected);
    bool slverr = false;
    uint32_t data = apb_access(false, addr, 0, &slverr);
    if ((slverr == mapped || data != expected) && read_faults++ < 4)
      error("address map: read of 0x%03x gave pslverr %d data 0x%08x, expected pslverr %d data "
            "0x%08x",
            addr, slverr, data, !mapped, expected);
    check_irq(addr, mapped);
    if (mapped && addr < apb::kTableBank[0]) held[addr] = data;
    if (!mapped) unmapped.push_back(addr);
  }

  // Writes
  for (uint32_t addr : unmapped) {
    uint32_t data = addr << 20 | addr << 8 | 0x5b;
    bool slverr = false;
    apb_write(addr, data, &slverr);
    if (!slverr && write_faults++ < 4)
      error("address map: write of 0x%08x to 0x%03x completed without pslverr", data, addr);
    check_irq(addr, false);
  }

  // Nothing written
  check_tables(0, tables_[0]);
  check_tables(1, tables_[1]);
  for (const auto& [addr, before] : held) {
    uint32_t after = apb_read(addr);
    if (after != before && write_faults++ < 4)
      error("address map: register 0x%03x reads 0x%08x after the unmapped writes, expected "
            "0x%08x",
            addr, after, before);
  }

  if (read_faults > 4 || write_faults > 4 || irq_faults > 4)
    error("address map: %d read, %d write and %d IRQ_STATUS faults in all", read_faults,
          write_faults, irq_faults);
}

// A refused PUSH may not leave the shadow set, so the next PUSH sees the same settings
void Harness::push_refused(uint32_t reason_a, uint32_t reason_b) {
  bool refused = false;
  apb_write(apb::kCtrl, apb::kCtrlPush, &refused);
  uint32_t reason = apb_read(apb::kPushError);
  if (!refused || (reason != reason_a && reason != reason_b))
    error("PUSH expected refused with reason %u or %u: pslverr %d, PUSH_ERROR %u", reason_a,
          reason_b, refused, reason);
  if (!(apb_read(apb::kIrqStatus) & apb::kIrqPushRefused))
    error("refused PUSH left PUSH_REFUSED clear");
}

// With --apb-errors, the harness keeps APB busy while at least two pictures are unfinished, so
// some accesses meet a release. It alternates W1C clears of PIC_DONE with PUSHes of the shadow
// set, which still holds the ID of the last picture pushed. Those PUSHes are made only while that
// picture is unfinished, so they must be refused. The last release stays visible for the end check.
void Harness::wait_cycles(uint64_t cycles) {
  uint64_t end = cycle_ + cycles;
  while (cycle_ < end) {
    int unfinished = 0;
    for (const auto& run : runs_) unfinished += !run.released;
    bool busy = options_.apb_errors && unfinished >= 2;
    bool last_live = last_pushed_ >= 0 && !runs_[last_pushed_].released;
    if (busy && last_live && (cycle_ & 2)) {
      bool refused = false;
      apb_write(apb::kCtrl, apb::kCtrlPush, &refused);
      if (!refused) error("PUSH of a live picture ID accepted");
    } else if (busy) {
      apb_write(apb::kIrqStatus, apb::kIrqPicDone);
    } else {
      tick();
    }
  }
}

void Harness::check_tables(int bank, const tpz::Tables& expected) {
  uint32_t base = apb::kTableBank[bank];
  int mismatches = 0;
  for (int q = 0; q < 52; ++q) {
    uint32_t rdo = apb_read(base + apb::kLambdaRdo + 4 * q);
    uint32_t rmd = apb_read(base + apb::kLambdaRmd + 4 * q);
    if (rdo != expected.lambda_rdo[q] && mismatches++ < 4)
      error("bank %d LAMBDA_RDO[%d] reads %u, expected %u", bank, q, rdo, expected.lambda_rdo[q]);
    if (rmd != expected.lambda_rmd[q] && mismatches++ < 4)
      error("bank %d LAMBDA_RMD[%d] reads %u, expected %u", bank, q, rmd, expected.lambda_rmd[q]);
  }
  for (int k = 0; k < 9; ++k) {
    uint32_t word = apb_read(base + apb::kCosts + 4 * k);
    for (int j = 0; j < 4; ++j) {
      uint32_t cost = (word >> (8 * j)) & 0xff;
      if (cost != expected.cost[4 * k + j] && mismatches++ < 4)
        error("bank %d cost %d reads %u, expected %u", bank, 4 * k + j, cost,
              expected.cost[4 * k + j]);
    }
  }
}

void Harness::write_tables(int bank, const tpz::Tables& tables) {
  uint32_t base = apb::kTableBank[bank];
  for (int q = 0; q < 52; ++q) {
    apb_write(base + apb::kLambdaRdo + 4 * q, tables.lambda_rdo[q]);
    apb_write(base + apb::kLambdaRmd + 4 * q, tables.lambda_rmd[q]);
  }
  for (int k = 0; k < 9; ++k) {
    uint32_t word = 0;
    for (int j = 0; j < 4; ++j) word |= uint32_t(tables.cost[4 * k + j]) << (8 * j);
    apb_write(base + apb::kCosts + 4 * k, word);
  }
}

void Harness::prepare(PictureRun& run, int index) {
  const PictureSpec& spec = run.spec;
  if (spec.file_width) {
    tb::Picture whole =
        tb::load_picture(spec.file, spec.file_width, spec.file_height, spec.planar8);
    run.picture = tb::crop_picture(whole, spec.crop_x, spec.crop_y, spec.width, spec.height);
  } else {
    run.picture = tb::load_picture(spec.file, spec.width, spec.height, spec.planar8);
  }

  // Each picture gets its own 40-bit window, above 4 GB to exercise the high base words
  uint64_t base = 0x1200000000ull + uint64_t(index) * 0x1000000ull + 64 * (index % 5);
  run.layout = tb::place_picture(run.picture, base, spec.stride_y, spec.stride_c);
  tb::store_picture(memory_, run.picture, run.layout);

  tpz::PicConfig& config = run.config;
  config.pic_id = uint16_t(spec.id >= 0 ? spec.id : 0x5a00 + 37 * index);
  config.width = spec.width;
  config.height = spec.height;
  config.planar8 = spec.planar8;
  config.bd10 = spec.bd10;
  config.bank = spec.bank;
  config.qp = spec.qp;
  config.cb_qp_offset = spec.cb_offset;
  config.cr_qp_offset = spec.cr_offset;
  config.base_y = run.layout.base_y;
  config.base_cb = run.layout.base_cb;
  config.base_cr = run.layout.base_cr;
  config.stride_y = run.layout.stride_y;
  config.stride_c = run.layout.stride_c;
  config.depth_min = spec.search.depth_min;
  config.depth_max = spec.search.depth_max;
  config.tu_split = spec.search.tu_split;
  config.strong_smooth = spec.search.strong_smooth;
  config.rough_split = spec.search.rough_split;
  config.split_margin = spec.search.split_margin;
  for (int d = 0; d < tb::kDepths; ++d) {
    config.rmd_cap[d] = spec.search.rmd_cap[d];
    config.rdo_count[d] = spec.search.rdo_count[d];
  }
  config.guard_split = spec.search.guard_split;
  config.guard_fallback = spec.search.guard_fallback;
  run.ctus = int(((spec.width + 63) / 64) * ((spec.height + 63) / 64));
}

void Harness::push(PictureRun& run) {
  // Room in the queue, and no release so recent that it may not have reached the ring
  uint64_t wait_start = cycle_;
  for (;;) {
    uint32_t status = apb_read(apb::kStatus);
    uint32_t queued = (status >> 4) & 7;
    int released = 0;
    for (const auto& other : runs_) released += other.released;
    if (queued < kQueueDepth && released >= run.spec.after &&
        cycle_ >= last_release_cycle_ + kReleaseSlack)
      break;
    if (cycle_ - wait_start > options_.watchdog) {
      error("watchdog: PUSH of picture 0x%04x still waiting after %llu cycles", run.config.pic_id,
            (unsigned long long)options_.watchdog);
      return;
    }
    wait_cycles(32);
  }

  const tpz::PicConfig& config = run.config;
  apb_write(apb::kPicId, config.pic_id);
  apb_write(apb::kPicSize, config.width | config.height << 16);
  apb_write(apb::kPicFormat, uint32_t(config.planar8) | uint32_t(config.bd10) << 1 |
                                 uint32_t(config.bank) << 4);
  apb_write(apb::kPicQp, uint32_t(config.qp) | (uint32_t(config.cb_qp_offset) & 0x1f) << 8 |
                             (uint32_t(config.cr_qp_offset) & 0x1f) << 16);
  apb_write(apb::kBaseYLo, uint32_t(config.base_y));
  apb_write(apb::kBaseYHi, uint32_t(config.base_y >> 32));
  apb_write(apb::kBaseCbLo, uint32_t(config.base_cb));
  apb_write(apb::kBaseCbHi, uint32_t(config.base_cb >> 32));
  apb_write(apb::kBaseCrLo, uint32_t(config.base_cr));
  apb_write(apb::kBaseCrHi, uint32_t(config.base_cr >> 32));
  apb_write(apb::kStride, config.stride_y | config.stride_c << 16);
  const tb::SearchSettings& search = run.spec.search;
  apb_write(apb::kPicSearch, search.search_word());
  apb_write(apb::kPicRmdCap, search.cap_word());
  apb_write(apb::kPicRdoCount, search.count_word());
  apb_write(apb::kPicGuard, search.guard_word());

  // The lowest free ring entry becomes the tag
  int tag = 0;
  while (tag < kRingDepth && ring_busy_[tag]) ++tag;
  if (tag == kRingDepth) {
    error("harness found no free ring entry for picture 0x%04x", config.pic_id);
    return;
  }
  int index = int(&run - runs_.data());
  memory_.allow(index, tb::picture_windows(run.picture, run.layout));
  run.tag = tag;
  ring_busy_[tag] = true;
  expect(run);

  bool refused = false;
  run.push_cycle = cycle_;
  apb_write(apb::kCtrl, apb::kCtrlPush, &refused);
  if (refused) {
    error("PUSH of picture 0x%04x refused, PUSH_ERROR %u", config.pic_id,
          apb_read(apb::kPushError));
    return;
  }
  for (int k = 0; k < run.ctus; ++k) {
    pending_[kSyn].push_back({index, k});
    pending_[kRec].push_back({index, k});
  }
  last_pushed_ = index;

  // The same picture ID again is refused as in use, or as a full queue if this PUSH filled it
  if (options_.apb_errors) push_refused(1, 2);
}

// The model's packets of a picture, and the counts the expectations read from them
void Harness::expect(PictureRun& run) {
  const tpz::PicConfig& config = run.config;
  try {
    run.expected = tpz::encode_picture(config, tables_[config.bank],
                                       [this](uint64_t addr) { return memory_.read(addr); }, run.tag);
  } catch (const std::exception& failure) {
    error("model cannot encode picture 0x%04x: %s", config.pic_id, failure.what());
  }
  if (int(run.expected.size()) != run.ctus)
    error("model returned %zu CTUs for picture 0x%04x, expected %d", run.expected.size(),
          config.pic_id, run.ctus);
  for (const tpz::CtuPackets& ctu : run.expected)
    if (ctu.nominal_count > config.guard_fallback)
      error("model count %u of picture 0x%04x CTU (%d,%d) above GUARD_FALLBACK %u",
            ctu.nominal_count, config.pic_id, ctu.cx, ctu.cy, config.guard_fallback);
  run.modes = std::make_unique<tb::ModeMap>(config.width, config.height);
  if (options_.expect_second64 || !options_.expect_min.empty()) {
    std::vector<tpz::RoughCtu> rough = rough_search(run);
    if (options_.expect_second64) find_root_candidates(run, rough);
    if (!options_.expect_min.empty()) count_search_paths(run, rough);
  }
}

void Harness::collect() {
  for (int stream = 0; stream < 2; ++stream) {
    auto& packets = sinks_[stream].packets;
    while (!packets.empty()) {
      check_packet(stream, packets.front());
      packets.pop_front();
    }
  }
}

void Harness::check_packet(int stream, const std::vector<tpz::Beat>& packet) {
  const char* name = stream == kSyn ? "syntax" : "reconstruction";
  if (pending_[stream].empty()) {
    error("%s packet of %zu beats with no CTU expected", name, packet.size());
    return;
  }
  auto [index, k] = pending_[stream].front();
  pending_[stream].pop_front();
  PictureRun& run = runs_[index];
  run.seen[stream].push_back(packet);

  int columns = int((run.spec.width + 63) / 64);
  int cx = k % columns, cy = k / columns;

  // Own reading of the header and framing
  uint64_t header = header_beat(run, cx, cy);
  if (packet.empty() || packet[0].data != header)
    error("%s header of picture 0x%04x CTU (%d,%d): expected 0x%016llx, seen 0x%016llx", name,
          run.config.pic_id, cx, cy, (unsigned long long)header,
          (unsigned long long)(packet.empty() ? 0 : packet[0].data));
  for (size_t i = 0; i < packet.size(); ++i) {
    uint8_t user = k == 0 ? 1 : 0;
    if (packet[i].user != user) {
      error("%s picture 0x%04x CTU (%d,%d) beat %zu: tuser %u, expected %u", name,
            run.config.pic_id, cx, cy, i, packet[i].user, user);
      break;
    }
  }
  if (stream == kRec) {
    size_t w = std::min<uint32_t>(64, run.spec.width - 64 * cx);
    size_t h = std::min<uint32_t>(64, run.spec.height - 64 * cy);
    size_t beats = 1 + h * w / 4 + h * w / 8;
    if (packet.size() != beats)
      error("reconstruction picture 0x%04x CTU (%d,%d): %zu beats, expected %zu",
            run.config.pic_id, cx, cy, packet.size(), beats);
  } else {
    if ((packet.back().data >> 60) != 0xf)
      error("syntax picture 0x%04x CTU (%d,%d): last beat 0x%016llx is not a trailer",
            run.config.pic_id, cx, cy, (unsigned long long)packet.back().data);
    check_syntax(run, cx, cy, packet);
  }

  // Model comparison
  if (k < int(run.expected.size())) {
    const auto& want = stream == kSyn ? run.expected[k].syn : run.expected[k].rec;
    if (!want.empty() && want[0].data != header)
      error("model %s header 0x%016llx differs from 0x%016llx", name,
            (unsigned long long)want[0].data, (unsigned long long)header);
    size_t count = std::max(want.size(), packet.size());
    for (size_t i = 0; i < count; ++i) {
      if (i >= want.size() || i >= packet.size()) {
        error("%s picture 0x%04x CTU (%d,%d): %zu beats, model has %zu", name, run.config.pic_id,
              cx, cy, packet.size(), want.size());
        break;
      }
      if (want[i].data != packet[i].data || want[i].last != packet[i].last ||
          want[i].user != packet[i].user) {
        error("%s picture 0x%04x CTU (%d,%d) beat %zu: expected 0x%016llx last %d user %u, "
              "seen 0x%016llx last %d user %u",
              name, run.config.pic_id, cx, cy, i, (unsigned long long)want[i].data, want[i].last,
              want[i].user, (unsigned long long)packet[i].data, packet[i].last, packet[i].user);
        break;
      }
    }
  }

  if (k == run.ctus - 1) {
    run.done_cycle[stream] = cycle_;
    if (!run.seen[kSyn].empty() && int(run.seen[kSyn].size()) == run.ctus &&
        int(run.seen[kRec].size()) == run.ctus)
      finish_picture(run);
  }
}

// Own reading of the records: framing, statistics, depth range and the expectations of the test
void Harness::check_syntax(PictureRun& run, int cx, int cy, const std::vector<tpz::Beat>& packet) {
  tb::SyntaxView view = tb::read_syntax(packet);
  uint16_t id = run.config.pic_id;
  if (!view.error.empty())
    error("syntax picture 0x%04x CTU (%d,%d): %s", id, cx, cy, view.error.c_str());

  run.syn_cycle.push_back(cycle_);
  run.nominal.push_back(view.nominal);
  run.guards.push_back(uint8_t((view.split_guard ? kGuardSplit : 0) |
                               (view.fallback_guard ? kGuardFallback : 0)));
  run.coded_tu_splits += view.coded_tu_splits;
  std::vector<int> cu_modes;
  if (run.modes) cu_modes = run.modes->decode(view.cus, cx, cy);
  if (options_.progress && ++ctus_seen_ % options_.progress == 0) {
    std::chrono::duration<double> elapsed = std::chrono::steady_clock::now() - start_;
    std::printf("progress %d CTUs at cycle %llu after %.0f s\n", ctus_seen_,
                (unsigned long long)cycle_, elapsed.count());
    std::fflush(stdout);
  }

  const tb::SearchSettings& search = run.spec.search;
  if (view.has_stats && view.nominal > search.guard_fallback)
    error("syntax picture 0x%04x CTU (%d,%d): count %u above GUARD_FALLBACK %u", id, cx, cy,
          view.nominal, search.guard_fallback);
  for (const tb::CuRecord& cu : view.cus) {
    std::string fault = tb::check_cu_depth(cu, cx, cy, run.spec.width, run.spec.height, search);
    if (!fault.empty())
      error("syntax picture 0x%04x CTU (%d,%d) CU at (%d,%d) size %d: %s", id, cx, cy, cu.x,
            cu.y, 1 << cu.log2_size, fault.c_str());
  }
  if (!search.tu_split && view.coded_tu_splits)
    error("syntax picture 0x%04x CTU (%d,%d): %d transform splits with TU_SPLIT clear", id, cx,
          cy, view.coded_tu_splits);

  // Flat mid-level content predicts exactly in every mode, so only the rates decide. Every list
  // then starts with planar and DC in some order, and the cheapest split, partition and chroma
  // choices are the largest CU, 2Nx2N unless DEPTH_MIN is 4, and the derived mode. Below QP 22
  // the chroma mode costs can round to a tie, which index 0 wins, so flat tests use QP 22 and up.
  if (options_.expect_flat) {
    if (view.residuals)
      error("flat picture 0x%04x CTU (%d,%d): %d residual records", id, cx, cy, view.residuals);
    for (size_t i = 0; i < view.cus.size() && i < cu_modes.size(); ++i) {
      const tb::CuRecord& cu = view.cus[i];
      int log2 = tb::largest_log2(cu, cx, cy, run.spec.width, run.spec.height, search);
      bool nxn = search.depth_min == 4;
      if (cu.nxn != nxn || cu.log2_size != log2 || cu_modes[i] > 1 || !cu.prev_flag[0] ||
          cu.chroma_index != 4) {
        error("flat picture 0x%04x CTU (%d,%d) CU at (%d,%d): size %d%s, mode %d, prev flag %d, "
              "chroma %d, expected the largest size %d, planar or DC as an MPM and chroma 4",
              id, cx, cy, cu.x, cu.y, 1 << cu.log2_size, cu.nxn ? " NxN" : "", cu_modes[i],
              cu.prev_flag[0], cu.chroma_index, 1 << log2);
        break;
      }
    }
  }

  // A 64x64 CU coded with the second candidate of its store entry
  size_t k = size_t(cy) * ((run.spec.width + 63) / 64) + size_t(cx);
  if (k < run.root_candidates.size() && run.root_candidates[k].size() > 1) {
    for (size_t i = 0; i < view.cus.size() && i < cu_modes.size(); ++i)
      if (view.cus[i].log2_size == 6 && cu_modes[i] == run.root_candidates[k][1]) {
        std::printf("second 64x64 candidate, mode %d over %d, wins in picture 0x%04x CTU (%d,%d)\n",
                    cu_modes[i], run.root_candidates[k][0], id, cx, cy);
        ++second64_wins_;
      }
  }
}

// Rough search of the model, for the candidate store entries of every CTU
std::vector<tpz::RoughCtu> Harness::rough_search(const PictureRun& run) {
  const tb::Picture& picture = run.picture;
  tpz::Plane luma(int(picture.width), int(picture.height));
  for (size_t i = 0; i < picture.luma.size(); ++i)
    luma.samples[i] = tb::convert_sample(picture.luma[i], picture.planar8, run.spec.bd10);
  return tpz::rough_search_picture(run.config, tables_[run.config.bank], luma);
}

void Harness::find_root_candidates(PictureRun& run, const std::vector<tpz::RoughCtu>& rough) {
  for (const tpz::RoughCtu& ctu : rough) {
    const tpz::RoughPu& root = ctu.pus[0];
    std::vector<int> modes;
    if (root.searched) modes.assign(root.modes.begin(), root.modes.begin() + root.count);
    run.root_candidates.push_back(modes);
  }
}

// Read from the model's packets, so the counts describe the stimulus and not the design
void Harness::count_search_paths(PictureRun& run, const std::vector<tpz::RoughCtu>& rough) {
  tb::ModeMap modes(run.config.width, run.config.height);
  int columns = int((run.spec.width + 63) / 64);
  for (size_t k = 0; k < run.expected.size() && k < rough.size(); ++k) {
    tb::SyntaxView view = tb::read_syntax(run.expected[k].syn);
    std::vector<std::array<int, 4>> pu_modes;
    modes.decode(view.cus, int(k) % columns, int(k) / columns, &pu_modes);
    try {
      tb::SearchStats stats =
          tb::search_stats(view, pu_modes, run.expected[k].paths, run.expected[k].split_alone,
                           rough[k], run.config, int(k) % columns, int(k) / columns);
      char where[64];
      std::snprintf(where, sizeof where, "picture 0x%04x CTU (%d,%d) ", run.config.pic_id,
                    int(k) % columns, int(k) / columns);
      for (std::string& line : stats.chroma_cases) line = where + line;
      run.search_stats.add(stats);
    } catch (const std::exception& failure) {
      error("model picture 0x%04x CTU %zu: %s", run.config.pic_id, k, failure.what());
    }
  }
}

void Harness::finish_picture(PictureRun& run) {
  ring_busy_[run.tag] = false;
  run.released = true;
  last_release_cycle_ = cycle_;
  memory_.revoke(int(&run - runs_.data()));

  // Decode path on the block's own syntax
  std::vector<std::vector<tpz::Beat>> decoded;
  try {
    decoded = tpz::decode_picture(run.spec.width, run.spec.height, run.seen[kSyn]);
  } catch (const std::exception& failure) {
    error("decode of picture 0x%04x failed: %s", run.config.pic_id, failure.what());
    return;
  }
  if (decoded.size() != run.seen[kRec].size()) {
    error("decode of picture 0x%04x gave %zu packets for %zu CTUs", run.config.pic_id,
          decoded.size(), run.seen[kRec].size());
    return;
  }
  int columns = int((run.spec.width + 63) / 64);
  for (size_t k = 0; k < decoded.size(); ++k) {
    const auto& want = decoded[k];
    const auto& got = run.seen[kRec][k];
    size_t count = std::min(want.size(), got.size());
    if (want.size() != got.size())
      error("decode of picture 0x%04x CTU (%zu,%zu): %zu beats, reconstruction has %zu",
            run.config.pic_id, k % columns, k / columns, want.size(), got.size());
    for (size_t i = 0; i < count; ++i) {
      if (want[i].data != got[i].data || want[i].last != got[i].last) {
        error("decode of picture 0x%04x CTU (%zu,%zu) beat %zu: decoded 0x%016llx, "
              "reconstruction 0x%016llx",
              run.config.pic_id, k % columns, k / columns, i, (unsigned long long)want[i].data,
              (unsigned long long)got[i].data);
        break;
      }
    }
  }
}

void Harness::report() {
  std::printf("ctu  picture  index  column  row  syntax done  period  nominal  guards\n");
  for (size_t i = 0; i < runs_.size(); ++i) {
    const PictureRun& run = runs_[i];
    int columns = int((run.spec.width + 63) / 64);
    for (size_t k = 0; k < run.syn_cycle.size(); ++k) {
      uint64_t period = k ? run.syn_cycle[k] - run.syn_cycle[k - 1] : 0;
      std::printf("ctu  %-7zu  %5zu  %6zu  %3zu  %11llu  %6llu  %7u  %s%s\n", i, k, k % columns,
                  k / columns, (unsigned long long)run.syn_cycle[k], (unsigned long long)period,
                  run.nominal[k], run.guards[k] & kGuardSplit ? "S" : "-",
                  run.guards[k] & kGuardFallback ? "F" : "-");
    }
  }

  std::printf("picture  id      size        format   bd  qp  depth  tag  CTUs  push      done      "
              "cycles/CTU  period  worst   nominal max/mean\n");
  uint64_t previous_done = 0;
  for (size_t i = 0; i < runs_.size(); ++i) {
    const PictureRun& run = runs_[i];
    uint64_t done = std::max(run.done_cycle[kSyn], run.done_cycle[kRec]);
    uint64_t start = std::max(run.push_cycle, previous_done);
    double per_ctu = run.released ? double(done - start) / run.ctus : 0.0;
    size_t seen = run.syn_cycle.size();
    double period =
        seen > 1 ? double(run.syn_cycle.back() - run.syn_cycle.front()) / double(seen - 1) : 0;
    uint64_t worst = 0;
    for (size_t k = 1; k < seen; ++k)
      worst = std::max(worst, run.syn_cycle[k] - run.syn_cycle[k - 1]);
    uint32_t nominal_max = 0;
    double nominal_sum = 0;
    for (uint32_t nominal : run.nominal) {
      nominal_max = std::max(nominal_max, nominal);
      nominal_sum += nominal;
    }
    std::printf("%-7zu  0x%04x  %4ux%-4u   %-7s  %2d  %2d  %d-%d    %3d  %4d  %-8llu  %-8llu  "
                "%10.0f  %6.0f  %6llu  %u/%.0f\n",
                i, run.config.pic_id, run.spec.width, run.spec.height,
                run.spec.planar8 ? "planar8" : "p010", run.spec.bd10 ? 10 : 8, run.spec.qp,
                run.spec.search.depth_min, run.spec.search.depth_max, run.tag, run.ctus,
                (unsigned long long)run.push_cycle, (unsigned long long)done, per_ctu, period,
                (unsigned long long)worst, nominal_max, seen ? nominal_sum / seen : 0.0);
    previous_done = done;
  }
  std::printf("max bursts outstanding %zu, beats read %llu\n", memory_.max_outstanding_seen(),
              (unsigned long long)memory_.beats_delivered());
  std::printf("stream hash syn %016llx rec %016llx\n", (unsigned long long)sinks_[kSyn].hash(),
              (unsigned long long)sinks_[kRec].hash());
}

// Whole-test figures, the budgets and the expectations on guards and transform splits
void Harness::summarize() {
  uint64_t busy = 0, previous_done = 0, period_cycles = 0, period_max = 0;
  int ctus = 0, periods = 0, nominal_count = 0, tu_splits = 0;
  size_t worst_picture = 0, worst_ctu = 0;
  double limit = options_.worst_period_budget > 0 ? options_.worst_period_budget
                 : options_.period_budget > 0     ? options_.period_budget
                                                  : options_.ctu_budget;
  int periods_over = 0;
  int guard_count[2] = {0, 0};
  uint32_t nominal_max = 0;
  double nominal_sum = 0;
  for (const PictureRun& run : runs_) {
    uint64_t done = std::max(run.done_cycle[kSyn], run.done_cycle[kRec]);
    if (run.released) {
      busy += done - std::max(run.push_cycle, previous_done);
      ctus += run.ctus;
    }
    previous_done = done;
    for (size_t k = 1; k < run.syn_cycle.size(); ++k) {
      uint64_t period = run.syn_cycle[k] - run.syn_cycle[k - 1];
      period_cycles += period;
      if (period > period_max) {
        period_max = period;
        worst_picture = size_t(&run - runs_.data());
        worst_ctu = k;
      }
      periods_over += limit > 0 && double(period) > limit;
      ++periods;
    }
    for (size_t k = 0; k < run.nominal.size(); ++k) {
      nominal_max = std::max(nominal_max, run.nominal[k]);
      nominal_sum += run.nominal[k];
      ++nominal_count;
      guard_count[0] += (run.guards[k] & kGuardSplit) != 0;
      guard_count[1] += (run.guards[k] & kGuardFallback) != 0;
    }
    tu_splits += run.coded_tu_splits;
  }
  double per_ctu = ctus ? double(busy) / ctus : 0;
  double period = periods ? double(period_cycles) / periods : 0;
  std::printf("measure: cycles/CTU %.0f, period mean %.0f max %llu, nominal max %u mean %.0f, "
              "guards split %d fallback %d of %d CTUs, transform splits %d\n",
              per_ctu, period, (unsigned long long)period_max, nominal_max,
              nominal_count ? nominal_sum / nominal_count : 0.0, guard_count[0], guard_count[1],
              nominal_count, tu_splits);

  // The worst period is the longest interval between two syntax packets of one picture, so the
  // first CTU of each picture, which carries the pipeline fill, is never counted
  if (options_.ctu_budget > 0 || options_.period_budget > 0 || options_.worst_period_budget > 0) {
    const PictureRun& worst = runs_[worst_picture];
    int columns = int((worst.spec.width + 63) / 64);
    std::printf("target: worst steady-state period %llu cycles at picture %zu CTU (%d,%d), "
                "%d of %d periods over %.0f\n",
                (unsigned long long)period_max, worst_picture, int(worst_ctu) % columns,
                int(worst_ctu) / columns, periods_over, periods, limit);
  }
  if (options_.ctu_budget > 0) {
    std::printf("target: %.0f cycles per CTU from push to last beat against %.0f\n", per_ctu,
                options_.ctu_budget);
    if (!ctus || per_ctu > options_.ctu_budget) {
      error("%.0f cycles per CTU, over the budget of %.0f", per_ctu, options_.ctu_budget);
      budget_misses_ += ctus > 0;
    }
  }
  if (options_.worst_period_budget > 0) {
    std::printf("target: worst period %llu cycles against %.0f\n", (unsigned long long)period_max,
                options_.worst_period_budget);
    if (!periods || double(period_max) > options_.worst_period_budget) {
      error("worst period of %llu cycles, over the budget of %.0f", (unsigned long long)period_max,
            options_.worst_period_budget);
      budget_misses_ += periods > 0;
    }
  }
  if (options_.period_budget > 0) {
    std::printf("target: period %.0f cycles per CTU against %.0f\n", period,
                options_.period_budget);
    if (!periods || period > options_.period_budget) {
      error("period of %.0f cycles per CTU, over the budget of %.0f", period,
            options_.period_budget);
      budget_misses_ += periods > 0;
    }
  }

  int guards_seen = (guard_count[0] ? kGuardSplit : 0) | (guard_count[1] ? kGuardFallback : 0);
  if (options_.expect_guards >= 0 && guards_seen != options_.expect_guards)
    error("guard levels reached in %d and %d CTUs, expected split %s and fallback %s",
          guard_count[0], guard_count[1], options_.expect_guards & kGuardSplit ? "reached" : "not",
          options_.expect_guards & kGuardFallback ? "reached" : "not");
  if (options_.expect_tu_split == 1 && !tu_splits) error("no transform split was coded");
  if (options_.expect_tu_split == 0 && tu_splits)
    error("%d transform splits coded, expected none", tu_splits);
  if (options_.expect_second64 && !second64_wins_)
    error("no 64x64 CU took the second candidate of its store entry");

  if (!options_.expect_min.empty()) {
    tb::SearchStats total;
    for (const PictureRun& run : runs_) total.add(run.search_stats);
    std::printf("measure: %s\n", total.text().c_str());
    bool chroma_expected = false;
    for (const auto& expectation : options_.expect_min)
      chroma_expected = chroma_expected || expectation.first.rfind("later_chroma", 0) == 0 ||
                        expectation.first.rfind("nxn_chroma", 0) == 0;
    if (chroma_expected)
      for (const std::string& line : total.chroma_cases) std::printf("model case: %s\n", line.c_str());
    std::map<std::string, int> counts = total.named();
    for (const auto& [name, least] : options_.expect_min)
      if (counts.at(name) < least)
        error("model took the path %s %d times, expected at least %d", name.c_str(),
              counts.at(name), least);
  }
}

// Total J of one picture from the header and trailer of each syntax packet
uint64_t Harness::stream_cost(const PictureRun& run,
                              const std::vector<std::vector<tpz::Beat>>& packets) {
  const tpz::Tables& tables = tables_[run.config.bank];
  uint64_t total = 0;
  for (size_t k = 0; k < packets.size(); ++k) {
    const std::vector<tpz::Beat>& packet = packets[k];
    if (packet.size() < 2 || packet.front().data >> 60 != 1 || packet.back().data >> 60 != 0xf) {
      error("quality of picture 0x%04x: syntax packet %zu has no header or trailer",
            run.config.pic_id, k);
      continue;
    }
    int qp = int((packet.front().data >> 26) & 0x3f);
    bool bd10 = (packet.front().data >> 19) & 1;
    if (qp > 51) {
      error("quality of picture 0x%04x: syntax packet %zu has QpY %d", run.config.pic_id, k, qp);
      continue;
    }
    uint64_t distortion = (packet.back().data >> 24) & ((uint64_t(1) << 36) - 1);
    uint64_t rate = packet.back().data & 0xffffff;
    uint64_t lambda = uint64_t(tables.lambda_rdo[qp]) << (bd10 ? 4 : 0);
    total += distortion + ((lambda * rate) >> 12);
  }
  return total;
}

// Target 3, the block's total J of each picture against the model's exhaustive search of the
// same picture and settings. We read the model's packets the same way and compare with the
// model's own J, so a misread trailer or lambda shows up as an error.
void Harness::check_quality() {
  if (options_.quality_limit <= 0) return;
  for (size_t i = 0; i < runs_.size(); ++i) {
    const PictureRun& run = runs_[i];
    const tpz::Tables& tables = tables_[run.config.bank];
    uint16_t id = run.config.pic_id;

    std::vector<std::vector<tpz::Beat>> model_packets;
    for (const tpz::CtuPackets& ctu : run.expected) model_packets.push_back(ctu.syn);
    const auto& packets = options_.model_only ? model_packets : run.seen[kSyn];
    if (int(packets.size()) != run.ctus) {
      error("quality of picture 0x%04x: %zu syntax packets for %d CTUs", id, packets.size(),
            run.ctus);
      continue;
    }
    int errors_before = errors_;
    uint64_t block_cost = stream_cost(run, packets);
    uint64_t model_cost = stream_cost(run, model_packets);
    uint64_t model_own = tpz::picture_cost(run.expected, run.config, tables);
    if (model_cost != model_own)
      error("quality of picture 0x%04x: model J %llu, read from its packets as %llu", id,
            (unsigned long long)model_own, (unsigned long long)model_cost);

    uint64_t best_cost = 0;
    try {
      std::vector<tpz::SearchTotals> best = tpz::exhaustive_picture(
          run.config, tables, [this](uint64_t addr) { return memory_.read(addr); });
      if (int(best.size()) != run.ctus)
        error("exhaustive search of picture 0x%04x returned %zu CTUs for %d", id, best.size(),
              run.ctus);
      best_cost = tpz::totals_cost(best, run.config, tables);
    } catch (const std::exception& failure) {
      error("exhaustive search of picture 0x%04x failed: %s", id, failure.what());
    }
    if (errors_ != errors_before) continue;

    double ratio = best_cost ? double(block_cost) / double(best_cost) : block_cost ? HUGE_VAL : 1;
    std::printf("target: picture %zu total J %llu, exhaustive search %llu, ratio %.4f against "
                "%.2f\n",
                i, (unsigned long long)block_cost, (unsigned long long)best_cost, ratio,
                options_.quality_limit);
    if (ratio > options_.quality_limit) {
      error("picture 0x%04x total J %.4f times the exhaustive search's, above %.2f", id, ratio,
            options_.quality_limit);
      ++quality_misses_;
    }
  }
}

// Seed and settings of a --random run, each picture as the --pic that repeats it
void Harness::print_drawn() {
  if (!options_.random) return;
  std::printf("random seed %llu, stall seed %llu, %zu pictures\n",
              (unsigned long long)options_.random_seed, (unsigned long long)options_.seed,
              runs_.size());
  for (size_t i = 0; i < runs_.size(); ++i)
    std::printf("random picture %zu, %d CTUs: --pic %s\n", i, runs_[i].ctus,
                describe_picture(runs_[i].spec).c_str());
  std::fflush(stdout);
}

void Harness::encode_all() {
  reset();
  check_identity();
  check_tables(0, tables_[0]);
  check_tables(1, tables_[1]);
  apb_write(apb::kIrqEnable, apb::kIrqPicDone);
  if (options_.apb_map) check_apb_map();
  if (options_.apb_errors) check_apb_errors();

  bool uses_bank1 = false;
  for (const auto& run : runs_) uses_bank1 |= run.spec.bank == 1;
  if (uses_bank1) {
    tables_[1] = bank1_tables(tables_[0]);
    write_tables(1, tables_[1]);
    check_tables(1, tables_[1]);
  }

  for (auto& run : runs_) push(run);

  // Drain both streams under the watchdog
  uint64_t last_progress = cycle_;
  uint64_t last_beats = 0;
  while (!pending_[kSyn].empty() || !pending_[kRec].empty()) {
    wait_cycles(1);
    uint64_t beats = sinks_[kSyn].beats() + sinks_[kRec].beats() + memory_.beats_delivered();
    if (beats != last_beats) {
      last_beats = beats;
      last_progress = cycle_;
    }
    if (cycle_ - last_progress > options_.watchdog) {
      error("watchdog: no progress for %llu cycles, %zu syntax and %zu reconstruction packets "
            "outstanding",
            (unsigned long long)options_.watchdog, pending_[kSyn].size(), pending_[kRec].size());
      break;
    }
  }
}

void Harness::restart() {
  psel_ = penable_ = false;
  last_pushed_ = -1;
  tables_[1] = tables_[0];
  std::fill(std::begin(ring_busy_), std::end(ring_busy_), false);
  for (int stream = 0; stream < 2; ++stream) pending_[stream].clear();
  for (size_t i = 0; i < runs_.size(); ++i) {
    PictureRun& run = runs_[i];
    memory_.revoke(int(i));
    run.tag = -1;
    run.expected.clear();
    run.seen[kSyn].clear();
    run.seen[kRec].clear();
    run.push_cycle = 0;
    run.done_cycle[kSyn] = run.done_cycle[kRec] = 0;
    run.released = false;
    run.syn_cycle.clear();
    run.nominal.clear();
    run.guards.clear();
    run.coded_tu_splits = 0;
    run.modes.reset();
    run.root_candidates.clear();
    run.search_stats = tb::SearchStats();
  }
}

int Harness::run() {
  tables_[0] = spec_default_tables();
  tables_[1] = tables_[0];
  tpz::Tables model_defaults = tpz::Tables::defaults();
  if (!same_tables(model_defaults, tables_[0]))
    error("model default tables differ from the register description");

  runs_.resize(options_.pictures.size());
  for (size_t i = 0; i < runs_.size(); ++i) {
    runs_[i].spec = options_.pictures[i];
    prepare(runs_[i], int(i));
  }
  print_drawn();

  // The model's side of every expectation, without the design
  if (options_.model_only) {
    options_.ctu_budget = options_.period_budget = options_.worst_period_budget = 0;
    for (PictureRun& run : runs_) {
      run.tag = 0;
      expect(run);
      int columns = int((run.spec.width + 63) / 64);
      for (int k = 0; k < int(run.expected.size()); ++k)
        check_syntax(run, k % columns, k / columns, run.expected[size_t(k)].syn);
    }
    summarize();
    check_quality();
    bool quality_only = errors_ && errors_ == quality_misses_;
    std::printf("%s: model only, %d errors%s\n", errors_ ? "FAIL" : "PASS", errors_,
                quality_only ? ", quality only" : "");
    if (quality_only) return 4;
    return errors_ ? 1 : 0;
  }

  // A reset in mid-traffic abandons everything, then the whole sequence runs again
  if (options_.reset_at) {
    reset_due_ = true;
    try {
      encode_all();
    } catch (const ResetRequest&) {
      std::printf("reset at cycle %llu with %zu syntax and %zu reconstruction packets due\n",
                  (unsigned long long)cycle_, pending_[kSyn].size(), pending_[kRec].size());
      restart();
    }
  }
  encode_all();

  // Idle, interrupt and last finished picture
  for (uint64_t i = 0; i < kReleaseSlack; ++i) tick();
  uint32_t status = apb_read(apb::kStatus);
  if (status != apb::kStatusIdle) error("STATUS reads 0x%08x after the last picture", status);
  uint32_t done_id = apb_read(apb::kDoneId);
  if (done_id != runs_.back().config.pic_id)
    error("DONE_ID reads 0x%04x, expected 0x%04x", done_id, runs_.back().config.pic_id);
  if (!top_->irq) error("irq low with PIC_DONE enabled after the last picture");
  apb_write(apb::kIrqStatus, apb::kIrqPicDone);
  tick();
  if (top_->irq) error("irq still high after PIC_DONE was cleared");

  if (sinks_[kSyn].open_beats() || sinks_[kRec].open_beats())
    error("a packet was left open on a stream");
  if (memory_.outstanding()) error("%zu bursts still outstanding", memory_.outstanding());
  errors_ += memory_.faults() + sinks_[kSyn].faults() + sinks_[kRec].faults();

  report();
  summarize();
  check_quality();
  if (errors_) print_drawn();
  bool budget_only = errors_ && errors_ == budget_misses_;
  bool quality_only = errors_ && errors_ == quality_misses_;
  std::printf("%s: %d errors in %llu cycles%s\n", errors_ ? "FAIL" : "PASS", errors_,
              (unsigned long long)cycle_,
              budget_only ? ", cycle budgets only" : quality_only ? ", quality only" : "");
  std::printf("%d passed, %d failed\n", errors_ ? 0 : 1, errors_ ? 1 : 0);

  // Exit codes 3 and 4 let the runner keep a missed budget or a missed quality target apart
  // from a stream or protocol error. A test missing both gets 1.
  if (budget_only) return 3;
  if (quality_only) return 4;
  return errors_ ? 1 : 0;
}

std::vector<std::string> split(const std::string& text, char separator) {
  std::vector<std::string> fields;
  size_t start = 0;
  for (;;) {
    size_t end = text.find(separator, start);
    fields.push_back(text.substr(start, end - start));
    if (end == std::string::npos) break;
    start = end + 1;
  }
  return fields;
}

std::vector<int> parse_list(const std::string& text) {
  std::vector<int> values;
  for (const std::string& field : split(text, ',')) values.push_back(std::stoi(field));
  return values;
}

// One key=value field of --pic or --source
void apply_option(PictureSpec& spec, const std::string& key, const std::string& text_value) {
  tb::SearchSettings& search = spec.search;
  if (key == "depth") {
    if (std::sscanf(text_value.c_str(), "%d-%d", &search.depth_min, &search.depth_max) != 2)
      throw std::runtime_error("bad depth range " + text_value);
    return;
  }
  if (key == "rmd_cap" || key == "rdo_count") {
    int* list = key == "rmd_cap" ? search.rmd_cap : search.rdo_count;
    std::vector<int> values = parse_list(text_value);
    if (values.size() != 1 && values.size() != size_t(tb::kDepths))
      throw std::runtime_error(key + " takes one value or five");
    for (int d = 0; d < tb::kDepths; ++d) list[d] = values[values.size() == 1 ? 0 : d];
    return;
  }
  if (key == "crop") {
    if (std::sscanf(text_value.c_str(), "%ux%u+%u+%u", &spec.file_width, &spec.file_height,
                    &spec.crop_x, &spec.crop_y) != 4)
      throw std::runtime_error("bad crop " + text_value);
    return;
  }
  if (key == "format") {
    if (text_value != "p010" && text_value != "planar8")
      throw std::runtime_error("unknown format " + text_value);
    spec.planar8 = text_value == "planar8";
    return;
  }
  long value = std::stol(text_value, nullptr, 0);
  if (key == "bd") spec.bd10 = value == 10;
  else if (key == "qp") spec.qp = int(value);
  else if (key == "tu_split") search.tu_split = value != 0;
  else if (key == "strong_smooth") search.strong_smooth = value != 0;
  else if (key == "rough_split") search.rough_split = value != 0;
  else if (key == "split_margin") search.split_margin = int(value);
  else if (key == "guard_split") search.guard_split = uint32_t(value);
  else if (key == "guard_fallback") search.guard_fallback = uint32_t(value);
  else if (key == "bank") spec.bank = int(value);
  else if (key == "cb") spec.cb_offset = int(value);
  else if (key == "cr") spec.cr_offset = int(value);
  else if (key == "stride") spec.stride_y = uint32_t(value);
  else if (key == "stride_c") spec.stride_c = uint32_t(value);
  else if (key == "id") spec.id = int(value);
  else if (key == "after") spec.after = int(value);
  else throw std::runtime_error("unknown picture option " + key);
}

std::pair<std::string, std::string> key_value(const std::string& field) {
  size_t equals = field.find('=');
  if (equals == std::string::npos) throw std::runtime_error("expected key=value, got " + field);
  return {field.substr(0, equals), field.substr(equals + 1)};
}

// --pic FILE:FORMAT:BD:QP:WxH[:KEY=VALUE...]
//   bank=B, cb=O, cr=O, stride=S, stride_c=S, id=N, after=N (PUSH once N pictures are released),
//   crop=FWxFH+X+Y (the WxH window at X,Y of an FWxFH file), depth=MIN-MAX, tu_split=0|1,
//   strong_smooth=0|1, rough_split=0|1, split_margin=N, rmd_cap=C[,C...], rdo_count=N[,N...]
//   (one value sets every depth), guard_split=N, guard_fallback=N
PictureSpec parse_picture(const std::string& text) {
  std::vector<std::string> fields = split(text, ':');
  if (fields.size() < 5) throw std::runtime_error("bad --pic " + text);

  PictureSpec spec;
  spec.file = fields[0];
  apply_option(spec, "format", fields[1]);
  apply_option(spec, "bd", fields[2]);
  apply_option(spec, "qp", fields[3]);
  if (std::sscanf(fields[4].c_str(), "%ux%u", &spec.width, &spec.height) != 2)
    throw std::runtime_error("bad size " + fields[4]);
  for (size_t i = 5; i < fields.size(); ++i) {
    auto [key, value] = key_value(fields[i]);
    apply_option(spec, key, value);
  }
  return spec;
}

// The --pic argument that repeats a drawn picture on its own
std::string describe_picture(const PictureSpec& spec) {
  const tb::SearchSettings& search = spec.search;
  auto list = [](const int* values) {
    std::string text;
    for (int d = 0; d < tb::kDepths; ++d) text += (d ? "," : "") + std::to_string(values[d]);
    return text;
  };
  char head[160];
  std::snprintf(head, sizeof head, ":%s:%d:%d:%ux%u", spec.planar8 ? "planar8" : "p010",
                spec.bd10 ? 10 : 8, spec.qp, spec.width, spec.height);
  std::string text = spec.file + head;
  if (spec.file_width)
    text += ":crop=" + std::to_string(spec.file_width) + "x" + std::to_string(spec.file_height) +
            "+" + std::to_string(spec.crop_x) + "+" + std::to_string(spec.crop_y);
  text += ":bank=" + std::to_string(spec.bank) + ":cb=" + std::to_string(spec.cb_offset) +
          ":cr=" + std::to_string(spec.cr_offset);
  text += ":depth=" + std::to_string(search.depth_min) + "-" + std::to_string(search.depth_max);
  text += ":tu_split=" + std::to_string(search.tu_split) +
          ":strong_smooth=" + std::to_string(search.strong_smooth);
  text += ":rough_split=" + std::to_string(search.rough_split) +
          ":split_margin=" + std::to_string(search.split_margin);
  text += ":rmd_cap=" + list(search.rmd_cap) + ":rdo_count=" + list(search.rdo_count);
  text += ":guard_split=" + std::to_string(search.guard_split) +
          ":guard_fallback=" + std::to_string(search.guard_fallback);
  return text;
}

// --source STEM[:KEY=VALUE...] names the pair STEM_p010.yuv and STEM_planar8.yuv written by
// gen_pictures.sh, whose stem ends in the size, and the settings that every picture drawn from
// it keeps (the keys of --pic, and format, bd and qp)
Source parse_source(const std::string& text) {
  std::vector<std::string> fields = split(text, ':');
  Source source;
  source.stem = fields[0];
  size_t underscore = source.stem.rfind('_');
  if (underscore == std::string::npos ||
      std::sscanf(source.stem.c_str() + underscore + 1, "%ux%u", &source.width,
                  &source.height) != 2)
    throw std::runtime_error("source stem must end in _WxH: " + source.stem);
  if (source.width < 64 || source.height < 64 || (source.width | source.height) & 7)
    throw std::runtime_error("source smaller than 64x64 or not in steps of 8: " + source.stem);
  for (size_t i = 1; i < fields.size(); ++i) source.pinned.push_back(key_value(fields[i]));
  return source;
}

// Every draw is made whatever the source pins, so a seed gives the same sizes and settings
// when a pin is added or removed
void draw_pictures(Options& options) {
  if (options.sources.empty()) throw std::runtime_error("--random needs a --source");
  std::mt19937_64 rng(options.random_seed);
  auto draw = [&rng](int low, int high) { return low + int(rng() % uint64_t(high - low + 1)); };
  auto ctus = [](uint32_t width, uint32_t height) {
    return int(((width + 63) / 64) * ((height + 63) / 64));
  };

  int ctus_left = options.random_ctus;
  for (int i = 0; i < options.random_pictures; ++i) {
    const Source& source = options.sources[size_t(draw(0, int(options.sources.size()) - 1))];
    PictureSpec spec;
    spec.planar8 = draw(0, 1);
    spec.bd10 = draw(0, 1);
    spec.qp = draw(0, 51);
    spec.bank = draw(0, 1);
    bool offsets = draw(0, 3) == 0;
    int cb_offset = draw(-12, 12), cr_offset = draw(-12, 12);
    if (offsets) {
      spec.cb_offset = cb_offset;
      spec.cr_offset = cr_offset;
    }

    // Size in steps of 8, leaving one CTU for every later picture
    int room = std::max(1, ctus_left - (options.random_pictures - 1 - i));
    uint32_t width = 64, height = 64;
    for (int attempt = 0; attempt < 64; ++attempt) {
      uint32_t w = 8 * uint32_t(draw(8, int(source.width / 8)));
      uint32_t h = 8 * uint32_t(draw(8, int(source.height / 8)));
      if (ctus(w, h) <= room) {
        width = w;
        height = h;
        break;
      }
    }
    spec.width = width;
    spec.height = height;
    spec.file_width = source.width;
    spec.file_height = source.height;
    spec.crop_x = 8 * uint32_t(draw(0, int((source.width - width) / 8)));
    spec.crop_y = 8 * uint32_t(draw(0, int((source.height - height) / 8)));
    ctus_left -= ctus(width, height);

    tb::SearchSettings& search = spec.search;
    search.depth_min = draw(0, 4);
    search.depth_max = draw(search.depth_min, 4);
    search.tu_split = draw(0, 1);
    search.strong_smooth = draw(0, 1);
    for (int d = 0; d < tb::kDepths; ++d) {
      search.rmd_cap[d] = draw(1, 10);
      search.rdo_count[d] = draw(1, d == 0 || d == 4 ? 2 : 3);
    }

    // Guard limits never reached, at reset, the split limit alone, or both low enough to trip in
    // mid-CTU. Without limits a CTU's count runs to about 6,000.
    int regime = draw(0, 3);
    uint32_t low_split = uint32_t(draw(0, 3000)), low_fallback = uint32_t(draw(2184, 3300));
    if (regime == 0) {
      search.guard_split = search.guard_fallback = 65535;
    } else if (regime == 2) {
      search.guard_split = low_split;
      search.guard_fallback = 65535;
    } else if (regime == 3) {
      search.guard_split = std::min(low_split, low_fallback);
      search.guard_fallback = low_fallback;
    }

    for (const auto& [key, value] : source.pinned) apply_option(spec, key, value);

    // PUSH refuses a fallback limit below the reserve of the final range, so the draw is raised
    search.guard_fallback = std::max(search.guard_fallback, tpz::guard_fallback_floor(search.depth_min));
    search.guard_split = std::min(search.guard_split, search.guard_fallback);
    spec.file = source.stem + (spec.planar8 ? "_planar8.yuv" : "_p010.yuv");
    options.pictures.push_back(spec);
  }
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
    else if (arg == "--stall") options.syn_stall = options.rec_stall = std::stoi(value());
    else if (arg == "--syn-stall") options.syn_stall = std::stoi(value());
    else if (arg == "--rec-stall") options.rec_stall = std::stoi(value());
    else if (arg == "--bubble") options.bubble = std::stoi(value());
    else if (arg == "--ar-stall") options.ar_stall = std::stoi(value());
    else if (arg == "--seed") options.seed = std::stoull(value());
    else if (arg == "--watchdog") options.watchdog = std::stoull(value());
    else if (arg == "--reset-at") options.reset_at = std::stoull(value());
    else if (arg == "--apb-errors") options.apb_errors = true;
    else if (arg == "--apb-map") options.apb_map = true;
    else if (arg == "--apb-read-noise") options.apb_read_noise = true;
    else if (arg == "--verbose") options.verbose = true;
    else if (arg == "--model-only") options.model_only = true;
    else if (arg == "--expect-flat") options.expect_flat = true;
    else if (arg == "--expect-second64") options.expect_second64 = true;
    else if (arg == "--expect-tu-split") options.expect_tu_split = std::stoi(value());
    else if (arg == "--expect-min") {
      std::map<std::string, int> counters = tb::SearchStats().named();
      for (const std::string& field : split(value(), ',')) {
        auto [name, least] = key_value(field);
        if (!counters.count(name)) throw std::runtime_error("--expect-min has no counter " + name);
        options.expect_min.push_back({name, std::stoi(least)});
      }
    }
    else if (arg == "--period-budget") options.period_budget = std::stod(value());
    else if (arg == "--worst-period-budget") options.worst_period_budget = std::stod(value());
    else if (arg == "--ctu-budget") options.ctu_budget = std::stod(value());
    else if (arg == "--progress") options.progress = std::stoi(value());
    else if (arg == "--quality-limit") {
      options.quality_limit = std::stod(value());
      if (!(options.quality_limit > 0)) throw std::runtime_error("--quality-limit must be above 0");
    }
    else if (arg == "--random") {
      options.random = true;
      options.random_seed = std::stoull(value());
    }
    else if (arg == "--random-pictures") options.random_pictures = std::stoi(value());
    else if (arg == "--random-ctus") options.random_ctus = std::stoi(value());
    else if (arg == "--source") options.sources.push_back(parse_source(value()));
    else if (arg == "--expect-guards") {
      std::string which = value();
      if (which == "none") options.expect_guards = 0;
      else if (which == "split") options.expect_guards = kGuardSplit;
      else if (which == "fallback") options.expect_guards = kGuardFallback;
      else if (which == "both") options.expect_guards = kGuardSplit | kGuardFallback;
      else throw std::runtime_error("--expect-guards takes none, split, fallback or both");
    }
    else throw std::runtime_error("unknown option " + arg);
  }
  if (options.random) draw_pictures(options);
  if (options.pictures.empty()) throw std::runtime_error("no --pic given");
  return options;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->errorLimit(2);
  context->commandArgs(argc, argv);
  try {
    Options options = parse_options(argc, argv);
    Harness harness(options, context.get());
    const int status = harness.run();
#if VM_COVERAGE
    // The counters live in the model, so they are written before the harness goes away
    context->coveragep()->write();
#endif
    return status;
  } catch (const std::exception& failure) {
    std::printf("FAIL: %s\n", failure.what());
    std::printf("0 passed, 1 failed\n");
    return 2;
  }
}
