// ============================================================================
// jx_alloc_model.cpp : copy allocation and sequence number model
// ============================================================================

#include "jx_alloc_model.h"

namespace jx {

AllocModel::AllocModel(int inputs, int outputs) : inputs_(inputs), outputs_(outputs) { reset(); }

void AllocModel::reset() { seq_.assign(inputs_ * outputs_ * kClasses, 0); }

int AllocModel::seq(int input, int output, int cls) const {
  return seq_[(input * outputs_ + output) * kClasses + cls];
}

AllocResult AllocModel::allocate(const SelDecision& d, const std::vector<uint32_t>& pruned) {
  AllocResult r;
  for (int input : d.order) {
    int slot = d.offset[input];
    int used = 0;
    for (int o = 0; o < outputs_; o++) {
      if (!((pruned[input] >> o) & 1u)) continue;
      if (used >= d.fcn[input]) break;
      int& counter = seq_[(input * outputs_ + o) * kClasses + d.cls[input]];
      r.copies.push_back({d.reserved[slot + used], input, o, d.cls[input], counter});
      counter = (counter + 1) & kSeqMask;
      used++;
    }

    // Reserved buffers beyond the pruned fanout
    for (int t = used; t < d.fcn[input]; t++) r.unused |= 1u << d.reserved[slot + t];
  }
  return r;
}

}  // namespace jx
