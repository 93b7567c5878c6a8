// Model call behind the tpz_rdo stand-in
#include <cstdint>

#include "svdpi.h"
#include "tpz_model.h"
#include "units.h"

extern "C" void standin_code_job(int comp, int log2_size, int mode, int qp, int bit_depth, int chroma_offset,
                                 int strong_smooth, const int* refs, const int* original, const int* costs, int* sse,
                                 int* rate, int* cbf, int* recon, int* levels) {
  const int size = 1 << log2_size;
  tpz::LaneJob job;
  job.component = comp;
  job.log2_size = log2_size;
  job.mode = mode;
  job.qp = qp;
  job.bit_depth = bit_depth;
  job.chroma_offset = chroma_offset;
  job.strong_smooth = strong_smooth != 0;
  job.refs.assign(refs, refs + 4 * size + 1);
  job.original.assign(original, original + size * size);

  tpz::Tables tables = tpz::Tables::defaults();
  for (int index = 0; index < tpz::kNumCosts; ++index) tables.cost[index] = uint8_t(costs[index]);
  const tpz::LaneResult result = tpz::code_lane_job(job, tables);
  *sse = int(result.sse);
  *rate = int(result.rate);
  *cbf = result.cbf;
  for (int i = 0; i < size * size; ++i) {
    recon[i] = result.recon[i];
    levels[i] = result.levels[i];
  }
}
