// One transform block through prediction, transform, quantization and reconstruction
#include <stdexcept>

#include "predict.h"
#include "quant.h"
#include "rate.h"
#include "transform.h"
#include "units.h"

namespace tpz {

LaneResult code_lane_job(const LaneJob& job, const Tables& tables) {
  const int size = 1 << job.log2_size;
  const size_t samples = size_t(size) * size;
  const bool luma = job.component == kLuma;
  if (job.log2_size < 2 || job.log2_size > kMaxLog2Tb || job.refs.size() != size_t(4 * size + 1) ||
      job.original.size() != samples || job.component < kLuma || job.component > kCr) {
    throw std::invalid_argument("malformed lane job");
  }

  LaneResult result;
  const std::vector<int> refs =
      filter_references(job.refs, job.log2_size, job.mode, luma, job.strong_smooth, job.bit_depth);
  result.prediction = predict_block(refs, job.log2_size, job.mode, luma, job.bit_depth);

  // Forward path
  std::vector<int32_t> residual(samples);
  for (size_t i = 0; i < samples; ++i) residual[i] = job.original[i] - result.prediction[i];
  const bool dst = luma && job.log2_size == 2;
  const int qp = luma ? job.qp : chroma_qp(job.qp, job.chroma_offset, job.bit_depth);
  const int qp_prime = quant_qp(qp, job.bit_depth);
  result.levels =
      quantize_block(forward_transform(residual, job.log2_size, dst, job.bit_depth), qp_prime, job.log2_size, job.bit_depth);
  for (int16_t level : result.levels) result.cbf = result.cbf || level != 0;

  // Reconstruction
  result.recon = result.prediction;
  if (result.cbf) {
    const std::vector<int32_t> decoded = inverse_transform(
        dequantize_block(result.levels, qp_prime, job.log2_size, job.bit_depth), job.log2_size, dst, job.bit_depth);
    const int max_value = (1 << job.bit_depth) - 1;
    for (size_t i = 0; i < samples; ++i) result.recon[i] = clip3(0, max_value, result.prediction[i] + decoded[i]);
  }
  for (size_t i = 0; i < samples; ++i) {
    const int64_t error = job.original[i] - result.recon[i];
    result.sse += uint64_t(error * error);
  }
  result.rate = block_cost(tables, luma, result.levels);
  return result;
}

std::vector<int> loop_references(const std::vector<int>& refs, const std::array<const LoopEdges*, kLoopUnits>& splice,
                                 const std::array<bool, kLoopUnits>& avail, int bit_depth) {
  constexpr int kUnitStart[kLoopUnits + 1] = {0, 4, 8, 9, 13, 17};
  if (refs.size() != size_t(kUnitStart[kLoopUnits])) throw std::invalid_argument("4x4 references need 17 samples");

  // Splice
  std::vector<int> spliced(refs);
  for (int unit = 0; unit < kLoopUnits; ++unit) {
    const LoopEdges* edges = splice[unit];
    if (!edges) continue;
    for (int k = kUnitStart[unit]; k < kUnitStart[unit + 1]; ++k) {
      const int offset = k - kUnitStart[unit];
      if (unit < 2) spliced[k] = edges->right[3 - offset];
      else if (unit == 2) spliced[k] = edges->bottom[3];
      else spliced[k] = edges->bottom[offset];
    }
  }

  // Substitution
  std::vector<bool> available(spliced.size());
  for (int unit = 0; unit < kLoopUnits; ++unit)
    for (int k = kUnitStart[unit]; k < kUnitStart[unit + 1]; ++k) available[k] = avail[unit];
  return substitute_references(spliced, available, bit_depth);
}

}  // namespace tpz
