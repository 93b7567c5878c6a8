// Intra reference samples, prediction and mode derivation
#pragma once

#include <array>
#include <vector>

namespace tpz {

// Reference arrays hold the 4N + 1 neighbours in scan order: refs[0] is p(-1, 2N - 1), refs[2N] is
// p(-1, -1) and refs[4N] is p(2N - 1, -1).
std::vector<int> substitute_references(const std::vector<int>& values, const std::vector<bool>& available,
                                       int bit_depth);
std::vector<int> filter_references(const std::vector<int>& refs, int log2_size, int mode, bool luma,
                                   bool strong_smoothing, int bit_depth);

// Prediction from filtered references, N*N samples in raster order
std::vector<int> predict_block(const std::vector<int>& refs, int log2_size, int mode, bool luma, int bit_depth);

// Most probable modes of clause 8.4.2 from the left and above candidates
std::array<int, 3> most_probable_modes(int left, int above);

// Luma mode as coded: prev_intra_luma_pred_flag with mpm_idx or rem_intra_luma_pred_mode
struct LumaModeSyntax {
  bool prev_flag;
  int value;
};

LumaModeSyntax luma_mode_syntax(int mode, const std::array<int, 3>& mpm);
int luma_mode_from_syntax(const LumaModeSyntax& syntax, const std::array<int, 3>& mpm);

// Chroma mode of intra_chroma_pred_mode 0 to 4 for 4:2:0
int chroma_mode(int chroma_index, int luma_mode);

}  // namespace tpz
