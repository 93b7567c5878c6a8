// Fast search against the exhaustive search on one raw picture
#include <algorithm>
#include <array>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <stdexcept>
#include <string>
#include <vector>

#include "tpz_model.h"

using namespace tpz;

namespace {

std::vector<std::string> split(const std::string& text, char separator) {
  std::vector<std::string> fields;
  size_t start = 0;
  while (true) {
    const size_t end = text.find(separator, start);
    fields.push_back(text.substr(start, end == std::string::npos ? std::string::npos : end - start));
    if (end == std::string::npos) return fields;
    start = end + 1;
  }
}

// One value sets every depth
void parse_list(const std::string& text, std::array<int, 5>& values) {
  const std::vector<std::string> fields = split(text, ',');
  if (fields.size() != 1 && fields.size() != values.size()) throw std::runtime_error("expected 1 or 5 values: " + text);
  for (size_t depth = 0; depth < values.size(); ++depth) values[depth] = std::stoi(fields[fields.size() == 1 ? 0 : depth]);
}

void apply_setting(PicConfig& cfg, const std::string& field) {
  if (field == "reset") {
    const PicConfig reset{};
    cfg.depth_min = reset.depth_min;
    cfg.depth_max = reset.depth_max;
    cfg.tu_split = reset.tu_split;
    cfg.rmd_cap = reset.rmd_cap;
    cfg.rdo_count = reset.rdo_count;
    cfg.guard_split = reset.guard_split;
    cfg.guard_fallback = reset.guard_fallback;
    cfg.rough_split = reset.rough_split;
    cfg.split_margin = reset.split_margin;
    return;
  }
  const size_t equals = field.find('=');
  if (equals == std::string::npos) throw std::runtime_error("expected key=value, got " + field);
  const std::string key = field.substr(0, equals);
  const std::string value = field.substr(equals + 1);
  if (key == "depth") {
    if (std::sscanf(value.c_str(), "%d-%d", &cfg.depth_min, &cfg.depth_max) != 2) throw std::runtime_error("bad depth " + value);
  } else if (key == "tu_split") {
    cfg.tu_split = std::stoi(value) != 0;
  } else if (key == "strong_smooth") {
    cfg.strong_smooth = std::stoi(value) != 0;
  } else if (key == "guard_split") {
    cfg.guard_split = uint32_t(std::stoul(value));
  } else if (key == "guard_fallback") {
    cfg.guard_fallback = uint32_t(std::stoul(value));
  } else if (key == "guard") {
    cfg.guard_split = cfg.guard_fallback = uint32_t(std::stoul(value));
  } else if (key == "rough_split") {
    cfg.rough_split = std::stoi(value) != 0;
  } else if (key == "split_margin") {
    cfg.split_margin = std::stoi(value);
  } else if (key == "rmd_cap") {
    parse_list(value, cfg.rmd_cap);
  } else if (key == "rdo_count") {
    parse_list(value, cfg.rdo_count);
  } else if (key == "cb") {
    cfg.cb_qp_offset = std::stoi(value);
  } else if (key == "cr") {
    cfg.cr_qp_offset = std::stoi(value);
  } else {
    throw std::runtime_error("unknown setting " + key);
  }
}

std::string describe(const PicConfig& cfg) {
  char text[200];
  std::snprintf(text, sizeof text,
                "depth=%d-%d tu_split=%d guard=%u/%u rough_split=%d/%d rdo=%d,%d,%d,%d,%d rmd=%d,%d,%d,%d,%d",
                cfg.depth_min, cfg.depth_max, int(cfg.tu_split), cfg.guard_split, cfg.guard_fallback,
                int(cfg.rough_split), cfg.split_margin, cfg.rdo_count[0], cfg.rdo_count[1], cfg.rdo_count[2],
                cfg.rdo_count[3], cfg.rdo_count[4], cfg.rmd_cap[0], cfg.rmd_cap[1], cfg.rmd_cap[2], cfg.rmd_cap[3],
                cfg.rmd_cap[4]);
  return text;
}

std::vector<uint8_t> read_file(const std::string& path, size_t bytes) {
  std::vector<uint8_t> data(bytes);
  FILE* file = std::fopen(path.c_str(), "rb");
  if (!file) throw std::runtime_error("cannot open " + path);
  const size_t got = std::fread(data.data(), 1, bytes, file);
  std::fclose(file);
  if (got != bytes) throw std::runtime_error(path + " is shorter than one frame");
  return data;
}

double seconds_since(std::chrono::steady_clock::time_point start) {
  return std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
}

void usage() {
  std::fprintf(stderr,
               "usage: tpz_quality FILE:FORMAT:BD:QP:WxH[:KEY=VALUE...] [SETTINGS...]\n"
               "  FORMAT p010 or planar8; keys depth=MIN-MAX, tu_split=0|1, guard=N, guard_split=N,\n"
               "  guard_fallback=N, rmd_cap=C[,C...], rdo_count=N[,N...], strong_smooth=0|1, rough_split=0|1,\n"
               "  split_margin=N, cb=O, cr=O.\n"
               "  Each SETTINGS is reset or KEY=VALUE[:KEY=VALUE...] on top of the picture's own and gives one\n"
               "  line of fast J against the exhaustive J, which is searched once.\n");
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) {
    usage();
    return 2;
  }
  try {
    const std::vector<std::string> fields = split(argv[1], ':');
    if (fields.size() < 5) throw std::runtime_error(std::string("bad picture ") + argv[1]);
    PicConfig cfg{};
    if (fields[1] != "p010" && fields[1] != "planar8") throw std::runtime_error("unknown format " + fields[1]);
    cfg.planar8 = fields[1] == "planar8";
    cfg.bd10 = std::stoi(fields[2]) == 10;
    if (!cfg.bd10 && std::stoi(fields[2]) != 8) throw std::runtime_error("bit depth must be 8 or 10");
    cfg.qp = std::stoi(fields[3]);
    if (std::sscanf(fields[4].c_str(), "%ux%u", &cfg.width, &cfg.height) != 2) throw std::runtime_error("bad size " + fields[4]);
    for (size_t i = 5; i < fields.size(); ++i) apply_setting(cfg, fields[i]);

    // The raw file is the memory image: yuv420p has three planes, p010le a luma and an interleaved chroma plane
    const size_t luma_samples = size_t(cfg.width) * cfg.height;
    const size_t bytes = cfg.planar8 ? luma_samples * 3 / 2 : luma_samples * 3;
    const std::vector<uint8_t> memory = read_file(fields[0], bytes);
    cfg.base_y = 0;
    cfg.stride_y = cfg.planar8 ? cfg.width : 2 * cfg.width;
    cfg.stride_c = cfg.planar8 ? cfg.width / 2 : 2 * cfg.width;
    cfg.base_cb = uint64_t(cfg.stride_y) * cfg.height;
    cfg.base_cr = cfg.planar8 ? cfg.base_cb + uint64_t(cfg.stride_c) * cfg.height / 2 : 0;
    bool outside = false;
    const MemRead mem = [&](uint64_t address) -> uint8_t {
      if (address >= memory.size()) {
        outside = true;
        return 0;
      }
      return memory[address];
    };

    const Tables tables = Tables::defaults();
    const auto exhaustive_start = std::chrono::steady_clock::now();
    const std::vector<SearchTotals> exhaustive = exhaustive_picture(cfg, tables, mem);
    const double exhaustive_time = seconds_since(exhaustive_start);
    const uint64_t exhaustive_cost = totals_cost(exhaustive, cfg, tables);
    std::printf("picture %s exhaustive_J %llu time %.2f s\n", argv[1], (unsigned long long)exhaustive_cost,
                exhaustive_time);

    std::vector<std::string> settings;
    for (int i = 2; i < argc; ++i) settings.push_back(argv[i]);
    if (settings.empty()) settings.push_back("");
    for (const std::string& text : settings) {
      PicConfig run = cfg;
      if (!text.empty()) {
        for (const std::string& field : split(text, ':')) apply_setting(run, field);
      }
      const auto fast_start = std::chrono::steady_clock::now();
      const std::vector<CtuPackets> fast = encode_picture(run, tables, mem, 0);
      const double fast_time = seconds_since(fast_start);
      const uint64_t fast_cost = picture_cost(fast, run, tables);

      // Largest nominal count of a CTU and how many CTUs hit a guard limit
      uint32_t count = 0;
      int guarded = 0;
      for (const CtuPackets& ctu : fast) {
        count = std::max(count, ctu.nominal_count);
        guarded += ctu.guard_split_reached || ctu.guard_fallback_reached;
      }
      std::printf("%s fast_J %llu exhaustive_J %llu ratio %.4f count %u guarded %d/%zu time %.2f s\n",
                  describe(run).c_str(), (unsigned long long)fast_cost, (unsigned long long)exhaustive_cost,
                  double(fast_cost) / double(exhaustive_cost), count, guarded, fast.size(), fast_time);
    }
    if (outside) throw std::runtime_error("a read fell outside the picture file");
  } catch (const std::exception& error) {
    std::fprintf(stderr, "tpz_quality: %s\n", error.what());
    return 1;
  }
  return 0;
}
