// AXI4 read-only memory model shared by the top-level and fetch testbenches
#pragma once

#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

namespace tb {

// One plane of a picture as the block may read it
struct PlaneWindow {
  uint64_t base;
  uint32_t stride;
  uint32_t rows;
  uint32_t row_bytes;
};

struct Burst {
  uint64_t addr;
  uint32_t beats;
  uint64_t accept_cycle;
  uint64_t ready_cycle;
};

class AxiMemory {
 public:
  static constexpr uint32_t kBeatBytes = 16;
  static constexpr uint32_t kMaxOutstanding = 8;

  uint32_t latency = 200;
  int bubble_percent = 0;
  int ar_stall_percent = 0;
  bool verbose = false;

  explicit AxiMemory(uint64_t seed = 1) : rng_(seed) {}

  // Backing store
  void add_region(uint64_t base, uint64_t size, uint8_t fill) {
    regions_[base] = std::vector<uint8_t>(size, fill);
  }

  void write(uint64_t addr, const uint8_t* data, size_t size) {
    for (size_t i = 0; i < size; ++i) *byte(addr + i) = data[i];
  }

  uint8_t read(uint64_t addr) const {
    auto it = regions_.upper_bound(addr);
    if (it == regions_.begin()) return 0;
    --it;
    if (addr - it->first >= it->second.size()) return 0;
    return it->second[addr - it->first];
  }

  // Readable windows, one list per picture
  void allow(int owner, const std::vector<PlaneWindow>& planes) { windows_[owner] = planes; }
  void revoke(int owner) { windows_.erase(owner); }

  // Outputs presented to the DUT in the coming cycle
  bool arready() const { return arready_; }
  bool rvalid() const { return beat_ready_; }
  bool rlast() const { return beat_ready_ && beat_index_ + 1 == bursts_.front().beats; }
  uint64_t rdata_word(int half) const {
    uint64_t word = 0;
    if (!beat_ready_) return 0;
    uint64_t addr = bursts_.front().addr + uint64_t(beat_index_) * kBeatBytes + 8 * half;
    for (int i = 7; i >= 0; --i) word = (word << 8) | read(addr + i);
    return word;
  }

  // Called once per cycle with the DUT outputs seen at the clock edge
  void clock(uint64_t cycle, bool arvalid, uint64_t araddr, uint32_t arlen, uint32_t arsize,
             uint32_t arburst, uint32_t arid, uint32_t arcache, uint32_t arprot, bool r_fire) {
    bool ar_fire = arvalid && arready_;
    if (ar_waiting_ && !(arvalid && araddr == ar_held_.addr && arlen + 1 == ar_held_.beats))
      fault(cycle, "read address changed or withdrawn before arready");
    ar_waiting_ = arvalid && !arready_;
    ar_held_ = {araddr, arlen + 1, 0, 0};
    arready_ = ar_stall_percent == 0 || int(rng_() % 100) >= ar_stall_percent;

    if (r_fire) {
      if (!beat_ready_) {
        fault(cycle, "rready sampled with no beat offered");
      } else {
        ++beats_delivered_;
        if (++beat_index_ == bursts_.front().beats) {
          bursts_.pop_front();
          beat_index_ = 0;
        }
      }
    }

    if (ar_fire) accept(cycle, araddr, arlen, arsize, arburst, arid, arcache, arprot);

    // A beat once offered must stay until taken, so bubbles only delay a new one
    bool held = beat_ready_ && !r_fire;
    beat_ready_ = held || (!bursts_.empty() && bursts_.front().ready_cycle <= cycle + 1 &&
                           (bubble_percent == 0 || int(rng_() % 100) >= bubble_percent));
  }

  size_t outstanding() const { return bursts_.size(); }
  size_t max_outstanding_seen() const { return max_outstanding_; }
  uint64_t beats_delivered() const { return beats_delivered_; }
  const std::vector<Burst>& history() const { return history_; }
  void clear_history() { history_.clear(); }
  int faults() const { return faults_; }

  void reset() {
    ar_waiting_ = false;
    bursts_.clear();
    beat_ready_ = false;
    beat_index_ = 0;
  }

 private:
  uint8_t* byte(uint64_t addr) {
    auto it = regions_.upper_bound(addr);
    if (it != regions_.begin()) {
      --it;
      if (addr - it->first < it->second.size()) return &it->second[addr - it->first];
    }
    std::fprintf(stderr, "axi_memory: write outside every region at 0x%llx\n",
                 (unsigned long long)addr);
    std::abort();
  }

  bool beat_inside_picture(uint64_t addr) const {
    for (const auto& owner : windows_) {
      for (const auto& plane : owner.second) {
        if (addr < plane.base) continue;
        uint64_t offset = addr - plane.base;
        uint64_t row = offset / plane.stride;
        uint64_t column = offset % plane.stride;
        if (row < plane.rows && column < plane.row_bytes) return true;
      }
    }
    return false;
  }

  void accept(uint64_t cycle, uint64_t addr, uint32_t arlen, uint32_t arsize, uint32_t arburst,
              uint32_t arid, uint32_t arcache, uint32_t arprot) {
    uint32_t beats = arlen + 1;
    if (bursts_.size() >= kMaxOutstanding) fault(cycle, "ninth burst outstanding");
    if (arsize != 4) fault(cycle, "arsize " + std::to_string(arsize) + " is not 4");
    if (arburst != 1) fault(cycle, "arburst " + std::to_string(arburst) + " is not INCR");
    if (arid != 0) fault(cycle, "arid is not 0");
    if (arcache != 3) fault(cycle, "arcache is not 4'b0011");
    if (arprot != 0) fault(cycle, "arprot is not 0");
    if (addr % kBeatBytes) fault(cycle, "araddr not aligned to 16 bytes");
    if ((addr & 0xfff) + uint64_t(beats) * kBeatBytes > 4096) fault(cycle, "burst crosses 4 KB");
    for (uint32_t i = 0; i < beats; ++i) {
      uint64_t beat_addr = (addr & ~uint64_t(kBeatBytes - 1)) + uint64_t(i) * kBeatBytes;
      if (!beat_inside_picture(beat_addr)) {
        char text[96];
        std::snprintf(text, sizeof text, "beat at 0x%llx outside the picture planes",
                      (unsigned long long)beat_addr);
        fault(cycle, text);
        break;
      }
    }

    Burst burst{addr, beats, cycle, cycle + latency};
    bursts_.push_back(burst);
    history_.push_back(burst);
    if (bursts_.size() > max_outstanding_) max_outstanding_ = bursts_.size();
    if (verbose)
      std::printf("[%llu] AR 0x%010llx len %u\n", (unsigned long long)cycle,
                  (unsigned long long)addr, arlen);
  }

  void fault(uint64_t cycle, const std::string& what) {
    if (++faults_ <= 10)
      std::printf("ERROR [%llu] axi: %s\n", (unsigned long long)cycle, what.c_str());
  }

  std::map<uint64_t, std::vector<uint8_t>> regions_;
  std::map<int, std::vector<PlaneWindow>> windows_;
  std::deque<Burst> bursts_;
  std::vector<Burst> history_;
  std::mt19937_64 rng_;
  bool arready_ = true;
  bool ar_waiting_ = false;
  Burst ar_held_{};
  bool beat_ready_ = false;
  uint32_t beat_index_ = 0;
  size_t max_outstanding_ = 0;
  uint64_t beats_delivered_ = 0;
  int faults_ = 0;
};

}  // namespace tb
