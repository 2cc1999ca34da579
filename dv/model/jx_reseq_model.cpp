// ============================================================================
// jx_reseq_model.cpp : output resequencer reference model
// ============================================================================

#include "jx_reseq_model.h"

#include <cstddef>

#include "jx_alloc_model.h"

namespace jx {

ReseqModel::ReseqModel(int ports) : ports_(ports) { reset(); }

void ReseqModel::reset() {
  expected_.assign(ports_ * 2, 0);
  held_.assign(ports_ * 2, {});
  lost_count_[0] = 0;
  lost_count_[1] = 0;
  late_count_ = 0;
  kill_count_ = 0;
  loss_count_ = 0;
  anon_count_ = 0;
  errors_ = 0;
  last_arrival_ = ReseqArrival::kInOrder;
}

int ReseqModel::expected(int input, int cls) const { return expected_[pair(input, cls)]; }

int ReseqModel::held() const {
  int n = 0;
  for (const auto& h : held_) n += static_cast<int>(h.size());
  return n;
}

int ReseqModel::held(int input, int cls) const { return static_cast<int>(held_[pair(input, cls)].size()); }

bool ReseqModel::loss_possible(int input, int cls) const {
  return lost_count_[cls] > 0 && !held_[pair(input, cls)].empty();
}

// Step the expected number, then release held tags while the next one is held
void ReseqModel::step_and_chain(int input, int cls, std::vector<ReseqOut>& out) {
  int& exp = expected_[pair(input, cls)];
  std::vector<Tag>& tags = held_[pair(input, cls)];
  exp = (exp + 1) & kSeqMask;
  bool found = true;
  while (found) {
    found = false;
    for (std::size_t k = 0; k < tags.size(); k++) {
      if (tags[k].seq == exp) {
        out.push_back({input, cls, exp, tags[k].token});
        tags.erase(tags.begin() + static_cast<long>(k));
        exp = (exp + 1) & kSeqMask;
        found = true;
        break;
      }
    }
  }
}

std::vector<ReseqOut> ReseqModel::arrive(int input, int cls, int seq, bool kill, bool anon) {
  std::vector<ReseqOut> out;

  // Anonymous token
  if (anon) {
    lost_count_[cls]++;
    anon_count_++;
    last_arrival_ = ReseqArrival::kAnon;
    return out;
  }
  if (kill) kill_count_++;

  int exp = expected_[pair(input, cls)];
  int ahead = (seq - exp) & kSeqMask;

  // In order
  if (ahead == 0) {
    last_arrival_ = ReseqArrival::kInOrder;
    out.push_back({input, cls, seq, kill});
    step_and_chain(input, cls, out);
    return out;
  }

  // Ahead of expected
  if (ahead < (1 << (kSeqBits - 1))) {
    last_arrival_ = ReseqArrival::kAhead;
    for (const Tag& t : held_[pair(input, cls)])
      if (t.seq == seq) errors_++;
    held_[pair(input, cls)].push_back({seq, kill});
    return out;
  }

  // Behind expected, only after a loss skip, so the loss is still outstanding
  last_arrival_ = ReseqArrival::kLate;
  late_count_++;
  lost_count_[cls]++;
  return out;
}

std::vector<ReseqOut> ReseqModel::loss_timeout(int input, int cls) {
  std::vector<ReseqOut> out;
  if (lost_count_[cls] == 0) {
    errors_++;
  } else {
    lost_count_[cls]--;
  }
  loss_count_++;
  step_and_chain(input, cls, out);
  return out;
}

}  // namespace jx
