// Clocking, error accounting, table loading and the test loop shared by the unit testbenches
#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "verilated.h"

#include "tpz_model.h"

namespace unit_tb {

constexpr int kNumSlots = 5;
constexpr int kSrcWords = 192;
constexpr int kWordSamples = 32;
constexpr int kSampleW = 10;
constexpr int kMaxErrorLines = 16;
constexpr int kMaxAssertions = 200;

// Bit fields of Verilator wide ports
inline uint32_t get_field(const EData* words, int lsb, int width) {
  uint64_t pair = words[lsb / 32];
  if ((lsb % 32) + width > 32) pair |= uint64_t(words[lsb / 32 + 1]) << 32;
  return uint32_t((pair >> (lsb % 32)) & ((uint64_t(1) << width) - 1));
}

inline void set_field(EData* words, int lsb, int width, uint32_t value) {
  for (int bit = 0; bit < width; ++bit) {
    EData& word = words[(lsb + bit) / 32];
    const EData mask = EData(1) << ((lsb + bit) % 32);
    word = ((value >> bit) & 1) ? (word | mask) : (word & ~mask);
  }
}

// Base of a unit bench. Bench supplies monitor(), called before each rising edge, and ctus_, whose slot_image
// holds the source slot contents of each CTU.
template <class Dut, class Bench>
class UnitBench {
 public:
  explicit UnitBench(VerilatedContext* context) : context_(context), dut_(new Dut(context)) {}
  ~UnitBench() { dut_->final(); }

 protected:
  void error(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    ++errors_;
    if (errors_ > kMaxErrorLines) return;
    char text[800];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    std::printf("ERROR %s: cycle %llu: %s\n", test_name_.c_str(), (unsigned long long)cycle_, text);
  }

  void cycle() {
    dut_->clk = 0;
    dut_->eval();
    static_cast<Bench*>(this)->monitor();
    dut_->clk = 1;
    dut_->eval();
    answer_source_read();

    // Bound checker failures print their own messages, and the first of a test counts as one error
    if (context_->errorCount() != assertion_failures_) {
      if (test_assertions_ == 0) error("bound checker assertion failed");
      test_assertions_ += context_->errorCount() - assertion_failures_;
      assertion_failures_ = context_->errorCount();
    }
    ++cycle_;
  }

  void start_test(const std::string& name, uint64_t seed) {
    test_name_ = name;
    rng_.seed(seed);
    errors_ = 0;
    test_assertions_ = 0;
  }

  bool finish_test() {
    const char* name = test_name_.c_str();
    if (test_assertions_ > 1)
      std::printf("INFO %s: %d bound checker assertion failures in all\n", name, test_assertions_);
    if (errors_ > kMaxErrorLines) std::printf("ERROR %s: %d more errors\n", name, errors_ - kMaxErrorLines);
    if (errors_ == 0) std::printf("PASS %s\n", name);
    else std::printf("FAIL %s: %d errors\n", name, errors_);
    std::fflush(stdout);
    test_name_.clear();
    return errors_ == 0;
  }

  bool too_many_assertions() {
    if (test_assertions_ <= kMaxAssertions) return false;
    error("stopped after %d bound checker assertion failures", test_assertions_);
    return true;
  }

  // Both banks of the rate tables, while reset is held
  void write_tables() {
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
  }

  void clear_slots() {
    for (int& owner : slot_owner_) owner = -1;
    read_ctu_ = -1;
  }

  // A source read of a slot the unit holds; the owner index, or -1 after an error
  int take_source_read(const char* unit) {
    const int slot = dut_->src_slot;
    if (slot >= kNumSlots || slot_owner_[slot] < 0) {
      error("read of slot %d word %d, which %s does not hold", slot, int(dut_->src_addr), unit);
      return -1;
    }
    if (dut_->src_addr >= kSrcWords) {
      error("read of slot %d word %d, past the slot", slot, int(dut_->src_addr));
      return -1;
    }
    read_ctu_ = slot_owner_[slot];
    read_addr_ = dut_->src_addr;
    return read_ctu_;
  }

  VerilatedContext* context_;
  std::unique_ptr<Dut> dut_;
  tpz::Tables tables_[2];
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  int test_assertions_ = 0;
  bool in_reset_ = true;
  int slot_owner_[kNumSlots] = {-1, -1, -1, -1, -1};

 private:
  // Slot read data one cycle after the request, and noise otherwise
  void answer_source_read() {
    EData* data = dut_->src_rdata.m_storage;
    if (read_ctu_ >= 0) {
      const std::vector<uint16_t>& image = static_cast<Bench*>(this)->ctus_[read_ctu_].slot_image;
      for (int k = 0; k < kWordSamples; ++k)
        set_field(data, kSampleW * k, kSampleW, image[size_t(read_addr_) * kWordSamples + k]);
    } else {
      for (int word = 0; word < kWordSamples * kSampleW / 32; ++word) data[word] = EData(rng_());
    }
    read_ctu_ = -1;
    dut_->eval();
  }

  int assertion_failures_ = 0;
  std::string test_name_;
  int read_ctu_ = -1, read_addr_ = 0;
};

// Runs every test of the list, or the one named by --test; --list prints the names
template <class Bench, class Spec>
int run_tests(int argc, char** argv, const std::vector<Spec>& tests) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  // A failed assertion must not end the run, because the remaining tests and the summary still have to print
  context->errorLimit(1 << 30);
  std::string filter;
  bool list = false;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg == "--test" && i + 1 < argc) filter = argv[++i];
    if (arg == "--list") list = true;
  }
  if (list) {
    for (const Spec& spec : tests) std::printf("%s\n", spec.name.c_str());
    return 0;
  }

  Bench bench(context.get());
  int passed = 0, failed = 0;
  for (const Spec& spec : tests) {
    if (!filter.empty() && spec.name != filter) continue;
    if (bench.run(spec)) ++passed;
    else ++failed;
  }
  if (passed + failed == 0) ++failed;
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

}  // namespace unit_tb
