// RAM wrapper testbench: behavioural and macro builds against a reference memory
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vram_beh.h"
#include "Vram_syn.h"
#include "verilated.h"

namespace {

constexpr int kShapes = 18;
constexpr int kDataWords = 768 / 32;
constexpr long kDefaultCycles = 40000;

struct Shape {
  bool two_port = false;
  uint32_t depth = 0;
  uint32_t width = 0;
};

using Word = std::vector<uint32_t>;

// Reference memory and the word the read port must show
struct Reference {
  std::vector<Word> data;
  std::vector<bool> written;
  std::vector<uint32_t> recent;
  Word expected;
  bool expected_valid = false;
  long checked = 0;
  long mismatches = 0;
};

struct Request {
  bool wr_en = false;
  uint32_t wr_addr = 0;
  Word wr_data;
  bool rd_en = false;
  uint32_t rd_addr = 0;
};

template <typename Model>
void drive(Model& model, int s, const Request& request) {
  if (request.wr_en) model.wr_en |= 1u << s;
  else model.wr_en &= ~(1u << s);
  if (request.rd_en) model.rd_en |= 1u << s;
  else model.rd_en &= ~(1u << s);

  // Addresses are 16 bits each, two to a word
  const int word = s / 2;
  const int shift = (s % 2) * 16;
  const uint32_t mask = 0xffffu << shift;
  model.wr_addr[word] = (model.wr_addr[word] & ~mask) | (request.wr_addr << shift);
  model.rd_addr[word] = (model.rd_addr[word] & ~mask) | (request.rd_addr << shift);
  for (int w = 0; w < kDataWords; w++) model.wr_data[s * kDataWords + w] = request.wr_data[w];
}

template <typename Model>
Word read_back(const Model& model, int s) {
  Word word(kDataWords);
  for (int w = 0; w < kDataWords; w++) word[w] = model.rd_data[s * kDataWords + w];
  return word;
}

template <typename Model>
Shape shape_of(const Model& model, int s) {
  Shape shape;
  shape.two_port = (model.shape_two_port >> s) & 1u;
  shape.depth = (model.shape_depth[s / 2] >> ((s % 2) * 16)) & 0xffffu;
  shape.width = (model.shape_width[s / 2] >> ((s % 2) * 16)) & 0xffffu;
  return shape;
}

// Bits above the shape's width are always zero in both builds
Word masked(Word word, uint32_t width) {
  for (int w = 0; w < kDataWords; w++) {
    const uint32_t low = uint32_t(w) * 32;
    if (low >= width) word[w] = 0;
    else if (width - low < 32) word[w] &= (1u << (width - low)) - 1;
  }
  return word;
}

std::string hex(const Word& word, uint32_t width) {
  std::string text;
  char digits[16];
  for (int w = int((width + 31) / 32) - 1; w >= 0; w--) {
    std::snprintf(digits, sizeof digits, "%08x", word[w]);
    text += digits;
  }
  return text;
}

long plusarg(const char* name, long fallback) {
  const char* value = Verilated::commandArgsPlusMatch(name);
  const size_t length = std::strlen(name);
  if (value[0] == '+' && std::strncmp(value + 1, name, length) == 0 && value[1 + length] == '=') {
    return std::strtol(value + 2 + length, nullptr, 0);
  }
  return fallback;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const long seed = plusarg("seed", 1);
  const long cycles = plusarg("cycles", kDefaultCycles);
  std::printf("seed %ld, %ld cycles\n", seed, cycles);

  auto beh = std::make_unique<Vram_beh>();
  auto syn = std::make_unique<Vram_syn>();
  beh->clk = 0;
  syn->clk = 0;
  beh->wr_en = syn->wr_en = 0;
  beh->rd_en = syn->rd_en = 0;
  beh->eval();
  syn->eval();

  // Both builds must describe the same shapes
  std::vector<Shape> shapes(kShapes);
  for (int s = 0; s < kShapes; s++) {
    shapes[s] = shape_of(*beh, s);
    const Shape other = shape_of(*syn, s);
    if (other.two_port != shapes[s].two_port || other.depth != shapes[s].depth ||
        other.width != shapes[s].width) {
      std::printf("FAIL shape %d differs between the builds\n", s);
      std::printf("0 passed, %d failed\n", kShapes);
      return 1;
    }
  }

  std::mt19937_64 generator{uint64_t(seed)};
  auto chance = [&](int percent) { return int(generator() % 100) < percent; };
  std::vector<Reference> reference(kShapes);
  for (int s = 0; s < kShapes; s++) {
    reference[s].data.assign(shapes[s].depth, Word(kDataWords, 0));
    reference[s].written.assign(shapes[s].depth, false);
  }

  for (long cycle = 0; cycle < cycles; cycle++) {
    std::vector<Request> requests(kShapes);
    for (int s = 0; s < kShapes; s++) {
      const Shape& shape = shapes[s];
      Reference& ref = reference[s];
      Request& request = requests[s];
      request.wr_data.resize(kDataWords);
      for (auto& w : request.wr_data) w = uint32_t(generator());
      request.wr_data = masked(request.wr_data, shape.width);

      // Single-port shapes take a write, a read or nothing
      if (shape.two_port) {
        request.wr_en = chance(50);
        request.rd_en = chance(50);
      } else {
        const int pick = int(generator() % 10);
        request.wr_en = pick < 4;
        request.rd_en = pick >= 4 && pick < 8;
      }

      // Reads favour recent writes, and two-port shapes often read the row being written
      request.wr_addr = uint32_t(generator() % shape.depth);
      request.rd_addr = uint32_t(generator() % shape.depth);
      if (!ref.recent.empty() && chance(50)) {
        request.rd_addr = ref.recent[generator() % ref.recent.size()];
      }
      if (shape.two_port && request.wr_en && chance(10)) request.rd_addr = request.wr_addr;

      drive(*beh, s, request);
      drive(*syn, s, request);
    }

    beh->clk = 1;
    syn->clk = 1;
    beh->eval();
    syn->eval();

    // The read sees the memory before this edge's write
    for (int s = 0; s < kShapes; s++) {
      Reference& ref = reference[s];
      const Request& request = requests[s];
      if (request.rd_en) {
        ref.expected_valid = ref.written[request.rd_addr];
        ref.expected = ref.data[request.rd_addr];
      }
      if (request.wr_en) {
        ref.data[request.wr_addr] = request.wr_data;
        ref.written[request.wr_addr] = true;
        if (ref.recent.size() < 8) ref.recent.push_back(request.wr_addr);
        else ref.recent[generator() % 8] = request.wr_addr;
      }
    }

    // Read data must hold until the next read
    for (int s = 0; s < kShapes; s++) {
      Reference& ref = reference[s];
      if (!ref.expected_valid) continue;
      const Word got_beh = masked(read_back(*beh, s), shapes[s].width);
      const Word got_syn = masked(read_back(*syn, s), shapes[s].width);
      ref.checked++;
      if (got_beh != ref.expected || got_syn != ref.expected) {
        if (ref.mismatches < 3) {
          std::printf("shape %d cycle %ld: expected %s\n  behavioural %s\n  macros      %s\n", s,
                      cycle, hex(ref.expected, shapes[s].width).c_str(),
                      hex(got_beh, shapes[s].width).c_str(),
                      hex(got_syn, shapes[s].width).c_str());
        }
        ref.mismatches++;
      }
    }

    beh->clk = 0;
    syn->clk = 0;
    beh->eval();
    syn->eval();
  }

  int passed = 0;
  int failed = 0;
  for (int s = 0; s < kShapes; s++) {
    const Shape& shape = shapes[s];
    const Reference& ref = reference[s];
    const bool pass = ref.checked > 0 && ref.mismatches == 0;
    std::printf("%s shape %d %s %ux%u: %ld cycles checked, %ld mismatches\n",
                pass ? "PASS" : "FAIL", s, shape.two_port ? "1r1w" : "1rw", shape.depth,
                shape.width, ref.checked, ref.mismatches);
    (pass ? passed : failed)++;
  }

  beh->final();
  syn->final();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
