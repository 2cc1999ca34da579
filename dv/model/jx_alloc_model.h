// ============================================================================
// jx_alloc_model.h : copy allocation and sequence number model
// ============================================================================

#ifndef JX_ALLOC_MODEL_H
#define JX_ALLOC_MODEL_H

#include <cstdint>
#include <vector>

#include "jx_sel_model.h"

namespace jx {

constexpr int kSeqBits = 12;
constexpr int kSeqMask = (1 << kSeqBits) - 1;

// One copy on the copy crossbar
struct CopyOut {
  int mb;
  int input;
  int output;
  int cls;
  int seq;
};

struct AllocResult {
  std::vector<CopyOut> copies;   // in reservation order
  uint32_t unused = 0;           // reserved buffers that get no copy
};

class AllocModel {
 public:
  AllocModel(int inputs, int outputs);
  void reset();

  // pruned[i] is the pruned fanout of the cell that input i dequeued for d
  AllocResult allocate(const SelDecision& d, const std::vector<uint32_t>& pruned);

  int seq(int input, int output, int cls) const;

 private:
  int inputs_;
  int outputs_;
  std::vector<int> seq_;   // (input, output, class)
};

}  // namespace jx

#endif
