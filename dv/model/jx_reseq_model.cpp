// ============================================================================
// jx_reseq_model.cpp : output resequencer reference model
// ============================================================================

#include "jx_reseq_model.h"

#include "jx_alloc_model.h"

namespace jx {

ReseqModel::ReseqModel(int ports) : ports_(ports) { reset(); }

void ReseqModel::reset() {
  expected_.assign(ports_ * 2, 0);
  held_.assign(ports_ * 2, {});
  lost_.assign(ports_ * 2, 0);
  for (int c = 0; c < 2; c++) {
    freed_[c] = 0;
    released_cells_[c] = 0;
  }
  voq_.assign(ports_ * 2, {});
  in_flight_ = false;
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

int ReseqModel::held_in_class(int cls) const {
  int n = 0;
  for (int i = 0; i < ports_; i++) n += held(i, cls);
  return n;
}

int ReseqModel::lost_count(int cls) const {
  int n = 0;
  for (int i = 0; i < ports_; i++) n += lost_[pair(i, cls)];
  return n;
}

// ----------------------------------------------------------------------------
// Waiting pairs and the loss timer
// ----------------------------------------------------------------------------
bool ReseqModel::chain_pending(int input, int cls) const {
  int exp = expected_[pair(input, cls)];
  for (const Tag& t : held_[pair(input, cls)])
    if (t.seq == exp) return true;
  return false;
}

bool ReseqModel::chain_pending() const {
  for (int i = 0; i < ports_; i++)
    for (int c = 0; c < 2; c++)
      if (chain_pending(i, c)) return true;
  return false;
}

bool ReseqModel::waiting(int input, int cls, bool head_ahead) const {
  if (chain_pending(input, cls)) return false;
  return !held_[pair(input, cls)].empty() || head_ahead;
}

bool ReseqModel::loss_possible(int input, int cls) const { return loss_possible(input, cls, false); }

bool ReseqModel::loss_possible(int input, int cls, bool head_ahead) const {
  return lost_[pair(input, cls)] > 0 && waiting(input, cls, head_ahead);
}

// ----------------------------------------------------------------------------
// Middle buffers
// ----------------------------------------------------------------------------
void ReseqModel::buffer_write(int mb, int input, int cls, int seq) { voq_[mb * 2 + cls].push_back({input, seq}); }

void ReseqModel::buffer_take(int mb, int input, int cls, int seq) {
  std::deque<Queued>& q = voq_[mb * 2 + cls];
  bool found = false;
  for (std::size_t k = 0; k < q.size() && !found; k++) {
    if (q[k].input == input && q[k].seq == seq) {
      q.erase(q.begin() + static_cast<long>(k));
      found = true;
    }
  }
  if (!found) errors_++;
  in_flight_ = true;
  flight_input_ = input;
  flight_cls_ = cls;
  flight_seq_ = seq;
}

bool ReseqModel::queued(int input, int cls, int seq) const {
  if (in_flight_ && flight_input_ == input && flight_cls_ == cls && flight_seq_ == seq) return true;
  for (int mb = 0; mb < ports_; mb++)
    for (const Queued& q : voq_[mb * 2 + cls])
      if (q.input == input && q.seq == seq) return true;
  return false;
}

bool ReseqModel::skip_allowed(int input, int cls) const {
  if (!queued(input, cls, expected_[pair(input, cls)])) return true;
  int lossy = 0;
  for (int i = 0; i < ports_; i++) lossy += lost_[pair(i, cls)] > 0 ? 1 : 0;
  return lossy > 1;
}

// ----------------------------------------------------------------------------
// Release
// ----------------------------------------------------------------------------
void ReseqModel::account(const std::vector<ReseqOut>& out, std::size_t from) {
  for (std::size_t k = from; k < out.size(); k++) {
    if (out[k].token) {
      freed_[out[k].cls]++;
    } else {
      released_cells_[out[k].cls]++;
    }
  }
}

void ReseqModel::step(int input, int cls, std::vector<ReseqOut>& out) {
  int& exp = expected_[pair(input, cls)];
  exp = (exp + 1) & kSeqMask;
  if (!chain_per_step_) chain(input, cls, out);
}

// Release the held tag of the pair that equals the expected number, if any
bool ReseqModel::release_next(int input, int cls, std::vector<ReseqOut>& out) {
  int& exp = expected_[pair(input, cls)];
  std::vector<Tag>& tags = held_[pair(input, cls)];
  for (std::size_t k = 0; k < tags.size(); k++) {
    if (tags[k].seq != exp) continue;
    out.push_back({input, cls, exp, tags[k].token});
    tags.erase(tags.begin() + static_cast<long>(k));
    exp = (exp + 1) & kSeqMask;
    return true;
  }
  return false;
}

void ReseqModel::chain(int input, int cls, std::vector<ReseqOut>& out) {
  while (release_next(input, cls, out)) {
  }
}

std::vector<ReseqOut> ReseqModel::chain_step() {
  std::vector<ReseqOut> out;
  for (int i = 0; i < ports_ && out.empty(); i++)
    for (int c = 0; c < 2 && out.empty(); c++) release_next(i, c, out);
  account(out, 0);
  return out;
}

// ----------------------------------------------------------------------------
// Arrival
// ----------------------------------------------------------------------------
std::vector<ReseqOut> ReseqModel::arrive(int input, int cls, int seq, bool kill, bool anon) {
  std::vector<ReseqOut> out;
  in_flight_ = false;

  // Anonymous token, a loss of the named pair
  if (anon) {
    lost_[pair(input, cls)]++;
    anon_count_++;
    freed_[cls]++;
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
    step(input, cls, out);
    account(out, 0);
    return out;
  }

  // Ahead of expected, a kill token keeps its slot until reached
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
  lost_[pair(input, cls)]++;
  freed_[cls]++;
  return out;
}

std::vector<ReseqOut> ReseqModel::loss_timeout(int input, int cls) {
  std::vector<ReseqOut> out;
  int& lost = lost_[pair(input, cls)];
  if (lost == 0 || chain_pending(input, cls) || !skip_allowed(input, cls)) errors_++;
  if (lost > 0) lost--;
  loss_count_++;
  step(input, cls, out);
  account(out, 0);
  return out;
}

}  // namespace jx
