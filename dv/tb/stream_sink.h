// AXI4-Stream sink with seeded random stalls, collecting one packet per tlast
#pragma once

#include <cstdint>
#include <cstdio>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "tpz_model.h"

namespace tb {

class StreamSink {
 public:
  StreamSink(std::string name, int stall_percent, uint64_t seed)
      : name_(std::move(name)), stall_percent_(stall_percent), rng_(seed) {}

  bool tready() const { return ready_; }

  // Outputs sampled just before the clock edge
  void clock(uint64_t cycle, bool tvalid, uint64_t data, bool last, uint8_t user) {
    if (pending_ && !(tvalid && data == held_.data && last == held_.last && user == held_.user))
      fault(cycle, "beat changed or withdrawn before it was taken");

    if (tvalid && ready_) {
      current_.push_back({data, last, user});
      hash_ = mix(mix(mix(hash_, data), last), user);
      ++beats_;
      last_beat_cycle_ = cycle;
      if (last) {
        packets.push_back(std::move(current_));
        current_.clear();
      }
      pending_ = false;
    } else if (tvalid) {
      pending_ = true;
      held_ = {data, last, user};
    } else {
      pending_ = false;
    }

    ready_ = int(rng_() % 100) >= stall_percent_;
  }

  void reset() {
    packets.clear();
    current_.clear();
    pending_ = false;
    hash_ = kHashSeed;
  }

  std::deque<std::vector<tpz::Beat>> packets;

  const std::string& name() const { return name_; }
  uint64_t hash() const { return hash_; }
  uint64_t beats() const { return beats_; }
  uint64_t last_beat_cycle() const { return last_beat_cycle_; }
  size_t open_beats() const { return current_.size(); }
  int faults() const { return faults_; }

 private:
  static uint64_t mix(uint64_t hash, uint64_t value) {
    for (int i = 0; i < 8; ++i) {
      hash ^= (value >> (8 * i)) & 0xff;
      hash *= 0x100000001b3ull;
    }
    return hash;
  }

  void fault(uint64_t cycle, const char* what) {
    if (++faults_ <= 10)
      std::printf("ERROR [%llu] %s stream: %s\n", (unsigned long long)cycle, name_.c_str(), what);
  }

  std::string name_;
  int stall_percent_;
  std::mt19937_64 rng_;
  bool ready_ = false;
  bool pending_ = false;
  tpz::Beat held_{};
  std::vector<tpz::Beat> current_;
  static constexpr uint64_t kHashSeed = 0xcbf29ce484222325ull;
  uint64_t hash_ = kHashSeed;
  uint64_t beats_ = 0;
  uint64_t last_beat_cycle_ = 0;
  int faults_ = 0;
};

}  // namespace tb
