// Forward and inverse DCT and DST
#pragma once

#include <cstdint>
#include <vector>

namespace tpz {

// Entry (row, column) of the N-point DCT matrix, or of the 4-point DST when dst is set
int transform_coefficient(int log2_size, bool dst, int row, int column);

// Blocks are N*N values in raster order; coefficients are indexed [vertical * N + horizontal]
std::vector<int32_t> forward_transform(const std::vector<int32_t>& residual, int log2_size, bool dst, int bit_depth);
std::vector<int32_t> inverse_transform(const std::vector<int32_t>& coefficients, int log2_size, bool dst,
                                       int bit_depth);

}  // namespace tpz
