// Quantization, dequantization and QP derivation
#pragma once

#include <cstdint>
#include <vector>

namespace tpz {

// QpC of clause 8.6.1 for 4:2:0 from the luma QP and the picture's offset for the component
int chroma_qp(int qp_luma, int offset, int bit_depth);

// Qp' used by the quantizer for either component
inline int quant_qp(int qp, int bit_depth) { return qp + 6 * (bit_depth - 8); }

int16_t quantize(int64_t coefficient, int qp_prime, int log2_size, int bit_depth);
int32_t dequantize(int level, int qp_prime, int log2_size, int bit_depth);

std::vector<int16_t> quantize_block(const std::vector<int32_t>& coefficients, int qp_prime, int log2_size,
                                    int bit_depth);
std::vector<int32_t> dequantize_block(const std::vector<int16_t>& levels, int qp_prime, int log2_size,
                                      int bit_depth);

}  // namespace tpz
