// Coding decisions the encoder takes from its search
#pragma once

#include <array>
#include <vector>

#include "common.h"
#include "tpz_model.h"

namespace tpz {

struct CuChoice {
  bool part_nxn = false;
  std::array<int, 4> luma_modes = {kModeDc, kModeDc, kModeDc, kModeDc};
  int chroma_index = 4;
};

// Each question is asked only where the syntax codes the answer; inferred splits are never asked
class SearchPolicy {
 public:
  virtual ~SearchPolicy() = default;
  virtual bool split_cu(int x, int y, int log2_size) = 0;
  virtual CuChoice choose_cu(int x, int y, int log2_size) = 0;
  virtual bool split_transform(int x, int y, int log2_size, int depth) = 0;
};

// 16x16 CUs, luma DC, chroma DM and one transform block per CU
class CurrentSearch : public SearchPolicy {
 public:
  bool split_cu(int, int, int log2_size) override { return log2_size > 4; }
  CuChoice choose_cu(int, int, int) override { return CuChoice{}; }
  bool split_transform(int, int, int, int) override { return false; }
};

std::vector<CtuPackets> encode_picture(const PicConfig& cfg, const Tables& tables, const MemRead& mem, int tag,
                                       SearchPolicy& search);

}  // namespace tpz
