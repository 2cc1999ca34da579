// ============================================================================
// jx_model.cpp : whole-switch transaction-level reference model
// ============================================================================

#include "jx_model.h"

#include <algorithm>

namespace jx {

// CRC-8, polynomial 0x07, initial 0, MSB first
uint8_t header_crc8(const uint8_t* data, int length) {
  uint8_t crc = 0;
  for (int k = 0; k < length; k++) {
    crc ^= data[k];
    for (int b = 0; b < 8; b++) crc = (crc & 0x80) ? static_cast<uint8_t>((crc << 1) ^ 0x07) : static_cast<uint8_t>(crc << 1);
  }
  return crc;
}

namespace {

int popcount(uint32_t x) { return __builtin_popcount(x); }

int seq_key(int input, int cls, int seq) { return (input * 2 + cls) * (kSeqMask + 1) + seq; }

}  // namespace

int reserve_pick_of(const std::vector<bool>& eligible, int pointer) {
  const int n = static_cast<int>(eligible.size());
  for (int k = 0; k < n; k++) {
    int m = (pointer + k) % n;
    if (eligible[m]) return m;
  }
  return -1;
}

void wavefront(int ports, const std::vector<bool>& request, const std::vector<bool>& aged, int start,
               MatchBus& match) {
  const int P = ports;
  match.gnt_valid.assign(P, false);
  match.gnt_output.assign(P, 0);
  match.gnt_class.assign(P, 0);
  match.out_valid.assign(P, false);
  match.out_src.assign(P, 0);
  match.out_class.assign(P, 0);
  match.start_diagonal = start;
  auto wants = [&](int m, int cls, int o) { return request[(m * 2 + cls) * P + o]; };
  auto old = [&](int m, int cls, int o) { return wants(m, cls, o) && !aged.empty() && aged[(m * 2 + cls) * P + o]; };
  auto grant = [&](int m, int o, int cls) {
    match.gnt_valid[m] = true;
    match.gnt_output[m] = o;
    match.gnt_class[m] = cls;
    match.out_valid[o] = true;
    match.out_src[o] = m;
    match.out_class[o] = cls;
  };

  // High requests and aged low requests
  for (int k = 0; k < P; k++) {
    int diagonal = (start + k) % P;
    for (int m = 0; m < P; m++) {
      int o = (m + diagonal) % P;
      if (match.gnt_valid[m] || match.out_valid[o]) continue;
      bool low = old(m, 1, o);
      if (!wants(m, 0, o) && !low) continue;
      grant(m, o, low && !old(m, 0, o) ? 1 : 0);
    }
  }

  // Low requests over what is left
  for (int k = 0; k < P; k++) {
    int diagonal = (start + k) % P;
    for (int m = 0; m < P; m++) {
      int o = (m + diagonal) % P;
      if (match.gnt_valid[m] || match.out_valid[o] || !wants(m, 1, o)) continue;
      grant(m, o, 1);
    }
  }
}

SwitchModel::SwitchModel(int ports) : ports_(ports), sel_(ports), alloc_(ports, ports) {
  reset_config();
  active_.assign(kGroups, 0);
  shadow_.assign(kGroups, 0);
  previous_active_.assign(kGroups, 0);
  reset();
}

// Register reset values, as after a core reset
void SwitchModel::reset_config() {
  config_ = ModelConfig();
  config_.port_enable.assign(ports_, true);
  config_.class_map.assign(ports_, 0x0F);
  config_.port_limit.assign(ports_, 128);
  config_.class_limit.assign(ports_, {128, 128});
  config_.cong_total = kCongBudget * ports_;
  config_.xoff_on.assign(ports_, {96, 96});
  config_.xoff_off.assign(ports_, {64, 64});
}

void SwitchModel::reset() {
  sc_ = 0;
  next_cell_ = 1;
  errors_.clear();

  std::fill(active_.begin(), active_.end(), 0);
  std::fill(shadow_.begin(), shadow_.end(), 0);
  std::fill(previous_active_.begin(), previous_active_.end(), 0);
  commit_pending_ = false;
  commit_launched_ = false;
  last_commit_sc_ = -100;

  cells_.clear();
  queued_.assign(ports_, {0, 0});
  admitted_.assign(ports_, {});
  queues_.assign(ports_, std::vector<std::deque<uint64_t>>(2 * ports_));
  in_flight_.assign(ports_, {});
  freed_sc_.assign(ports_, {});
  enq_pending_.clear();
  unread_.clear();
  unread_count_.assign(ports_, {0, 0});

  sel_.reset();
  alloc_.reset();
  prev_dec_ = SelDecision();
  prev_cell_.assign(ports_, 0);
  releases_.clear();

  voq_.assign(ports_ * ports_ * 2, {});
  reserve_ok_.assign(ports_ * ports_ * 2, false);
  head_aged_.assign(ports_ * ports_ * 2, false);
  last_grant_.assign(ports_, -1);
  last_reserve_src_.assign(ports_ * 2, -1);
  rsv_ptr_.assign(ports_ * 2, 0);
  rsv_pick_.assign(ports_ * 2, -1);
  out_.assign(ports_, OutputCredit());
  credit_pending_.clear();

  delivering_.clear();
  dl_flags_.assign(ports_, {false, false, false});
  reseq_.assign(ports_, ReseqModel(ports_));
  out_tags_.assign(ports_, {});
  released_pending_.clear();
  freed_pending_.clear();
  anon_keys_.assign(ports_, {});
  input_lost_seen_.assign(ports_, false);
  wait_since_.assign(ports_ * 2 * ports_, -1);
  wait_expected_.assign(ports_ * 2 * ports_, 0);
  returned_.assign(ports_, {0, 0});

  cong_.assign(ports_ * 2, 0);
  cong_at_sc_.clear();
  order_hold_.assign(ports_ * 2, false);
  hold_at_sc_.clear();
  class_count_.assign(ports_ * 2, 0);
  class_step_.assign(ports_ * 2, false);
  xoff_.assign(ports_, {false, false});
  xoff_since_.assign(ports_, {0, 0});
}

void SwitchModel::update_xoff(int port) {
  for (int c = 0; c < 2; c++) {
    int n = stored(port, c);
    bool next = xoff_[port][c];
    if (n >= config_.xoff_on[port][c]) next = true;
    if (n <= config_.xoff_off[port][c]) next = false;
    if (next != xoff_[port][c]) {
      xoff_[port][c] = next;
      xoff_since_[port][c] = sc_;
    }
  }
}

// ----------------------------------------------------------------------------
// Group table
// ----------------------------------------------------------------------------
void SwitchModel::group_write(int group, uint32_t bitmap) {
  shadow_[group & (kGroups - 1)] = bitmap & ((1u << ports_) - 1);
}

void SwitchModel::group_commit() { commit_pending_ = true; }

void SwitchModel::group_commit_launch() { commit_launched_ = true; }

void SwitchModel::group_commit_refused() { commit_launched_ = false; }

// The other bitmap a lookup of this cell may read across a swap
bool SwitchModel::lookup_either(const CellIn& cell, uint32_t* other) const {
  const uint8_t* h = cell.header.data();
  if (!((h[0] >> 3) & 1)) return false;
  const uint32_t port_mask = (1u << ports_) - 1;
  int dest = h[1] | ((h[2] & 0x0F) << 8);
  uint32_t now = active_[dest] & port_mask;

  // Commit write in flight, swap not yet seen
  if (commit_launched_ || commit_pending_) {
    *other = shadow_[dest] & port_mask;
    if (*other != now) return true;
  }

  // Swapped, and the lookup may have come before the swap
  *other = previous_active_[dest] & port_mask;
  if (*other == now) return false;
  if (cell.first_beat_sc != kMaskScUnknown) return cell.first_beat_sc < last_commit_sc_;
  return sc_ - last_commit_sc_ <= 3;
}

uint32_t SwitchModel::group_active(int group) const { return active_[group & (kGroups - 1)]; }

uint32_t SwitchModel::group_shadow(int group) const { return shadow_[group & (kGroups - 1)]; }

// ----------------------------------------------------------------------------
// Congestion and admission state
// ----------------------------------------------------------------------------
int SwitchModel::threshold_for(int total) const {
  return cong_threshold_for(total, config_.cong_total, config_.cong_shift);
}

int SwitchModel::cong_threshold() const {
  int total = 0;
  for (int a : cong_) total += a;
  return threshold_for(total);
}

bool SwitchModel::cong_mask(int output, int cls) const {
  return cong_[output * 2 + cls] >= cong_threshold() || order_hold_[output * 2 + cls];
}

// Order hold of the phase-2 sample of SC sc, which joins the mask loaded at
// the start of SC sc+1
bool SwitchModel::hold_at(int sc, int output, int cls) const {
  auto it = hold_at_sc_.find(sc);
  if (it != hold_at_sc_.end()) return it->second[output * 2 + cls];
  if (sc >= sc_) return order_hold_[output * 2 + cls];
  return false;
}

int SwitchModel::stored(int port, int cls) const {
  int n = queued_[port][cls] + unread_count_[port][cls];
  for (uint64_t id : in_flight_[port])
    if (cells_[id - 1].cls == cls) n++;
  return n;
}

// ----------------------------------------------------------------------------
// Ingress
// ----------------------------------------------------------------------------
IngressVerdict SwitchModel::classify(const CellIn& cell, const uint32_t* bitmap) const {
  IngressVerdict v;
  const uint8_t* h = cell.header.data();
  const int p = cell.port;
  const uint32_t port_mask = (1u << ports_) - 1;

  int version = h[0] >> 4;
  bool multicast = (h[0] >> 3) & 1;
  int priority = h[0] & 7;
  int dest = h[1] | ((h[2] & 0x0F) << 8);
  v.cls = (config_.class_map[p] >> priority) & 1;

  auto drop = [&](int reason) {
    v.drop = true;
    v.reason = reason;
    v.pruned_some = false;
    return v;
  };

  if (!config_.port_enable[p]) return drop(kDropDisabled);

  // Input buffer slot at the first beat. A dropped cell frees its slot at its
  // last beat, so only admitted cells hold slots. A cell read out by decision
  // n frees its slot in SC n+2, and the offer may take until SC n+3, so it may
  // have held the slot at a first beat up to then.
  int stored_lo = queued_[p][0] + queued_[p][1];
  int stored_hi = stored_lo + static_cast<int>(in_flight_[p].size()) + unread_count_[p][0] + unread_count_[p][1];
  int slots_hi = stored_hi;
  for (int dequeue_sc : freed_sc_[p]) {
    if (cell.first_beat_sc == kMaskScUnknown || dequeue_sc + 3 >= cell.first_beat_sc) slots_hi++;
  }
  if (stored_lo >= kCellsPerStore) return drop(kDropNoSlot);
  if (slots_hi >= kCellsPerStore) {
    v.exact = false;
    if (cell.no_slot_seen) return drop(kDropNoSlot);
  }

  if (cell.beats != 8) return drop(kDropLength);
  if (cell.tuser_last) return drop(kDropTuser);

  bool header_ok = version == 1 && (h[2] >> 4) == 0 && h[14] == 0 && header_crc8(h, 15) == h[15];
  if (!multicast && dest >= ports_) header_ok = false;
  if (!header_ok) return drop(kDropHeader);

  // Fanout
  if (multicast) {
    if (cell.group_uncorr) return drop(kDropGroupEcc);
    v.fanout = (bitmap ? *bitmap : active_[dest]) & port_mask;
  } else {
    v.fanout = 1u << dest;
  }
  v.fcn = popcount(v.fanout);
  if (v.fanout == 0) return drop(kDropEmpty);

  // Pruning from the counts of a known SC, exact
  if (cell.mask_sc != kMaskScUnknown) {
    std::vector<int> counts = cong_snapshot(cell.mask_sc);
    int sum = 0;
    for (int a : counts) sum += a;
    int threshold = threshold_for(sum);
    uint32_t mask = 0;
    for (int o = 0; o < ports_; o++)
      if (counts[o * 2 + v.cls] >= threshold || hold_at(cell.mask_sc + 1, o, v.cls)) mask |= 1u << o;
    v.pruned = v.fanout & ~mask;
    v.pruned_some = v.pruned != v.fanout;
    if (v.pruned == 0) return drop(kDropAdmit);
  } else {
    classify_pruning_band(v);
    if (v.pruned == 0) return drop(kDropAdmit);
  }
  return classify_limits(cell, v, stored_lo, stored_hi);
}

// Counts after the admissions and deliveries up to the end of SC sc
std::vector<int> SwitchModel::cong_snapshot(int sc) const {
  auto it = cong_at_sc_.find(sc);
  if (it != cong_at_sc_.end()) return it->second;
  if (sc >= sc_) return cong_;
  return std::vector<int>(cong_.size(), 0);
}

// Pruning, with the congestion state moved by what may be in flight
void SwitchModel::classify_pruning_band(IngressVerdict& v) const {
  int total = 0;
  for (int a : cong_) total += a;

  // Port level: nothing is pruned at the lower bounds of 0, so an output
  // congested at the upper bounds is left to timing. A head reaches the
  // order hold only after kHoldAge epochs of class SCs, one SC each at least.
  if (port_level_) {
    int threshold = threshold_for(total);
    int64_t hold_sc = static_cast<int64_t>(kHoldAge) << config_.epoch_w;
    bool hold_possible = static_cast<int64_t>(sc_) + 2 * kHoldAge >= hold_sc;
    for (int o = 0; o < ports_; o++)
      if (((v.fanout >> o) & 1) && (cong_[o * 2 + v.cls] >= threshold || hold_possible)) v.exact = false;
    v.pruned = v.fanout;
    v.pruned_some = false;
    return;
  }
  auto threshold_at = [&](int total_shift) { return threshold_for(total + total_shift); };
  int threshold = threshold_at(0);
  int threshold_low = threshold_at(ports_);
  int threshold_high = threshold_at(-2 * ports_ * ports_);
  uint32_t mask = 0;
  for (int o = 0; o < ports_; o++) {
    int a = cong_[o * 2 + v.cls];
    bool hold = hold_at(sc_ - 2, o, v.cls);
    bool congested = a >= threshold || hold;
    bool most = a + 1 >= threshold_low;
    bool least = a - 2 * ports_ >= threshold_high;
    if (congested) mask |= 1u << o;
    if (((v.fanout >> o) & 1) && most != least && !hold) v.exact = false;
    for (int k = sc_ - 3; k < sc_; k++)
      if (((v.fanout >> o) & 1) && hold_at(k, o, v.cls) != hold) v.exact = false;
  }
  v.pruned = v.fanout & ~mask;
  v.pruned_some = v.pruned != v.fanout;
}

IngressVerdict SwitchModel::classify_limits(const CellIn& cell, IngressVerdict v, int stored_lo,
                                            int stored_hi) const {
  const int p = cell.port;
  int port_lo = stored_lo;
  int port_hi = stored_hi;
  int class_lo = queued_[p][v.cls];
  int class_hi = stored(p, v.cls);
  bool admit_lo = port_lo < config_.port_limit[p] && class_lo < config_.class_limit[p][v.cls];
  bool admit_hi = port_hi < config_.port_limit[p] && class_hi < config_.class_limit[p][v.cls];
  if (admit_lo != admit_hi) v.exact = false;
  if (!admit_lo) {
    v.drop = true;
    v.reason = kDropAdmit;
    v.pruned_some = false;
  }
  return v;
}

IngressVerdict SwitchModel::ingress(const CellIn& cell, const IngressVerdict* observed) {
  IngressVerdict v = classify(cell);
  uint32_t other = 0;
  bool either = lookup_either(cell, &other);

  if (observed) {
    auto matches = [observed](const IngressVerdict& w) {
      bool same = observed->drop == w.drop;
      if (same && w.drop) same = observed->reason == w.reason;
      if (same && !w.drop) same = observed->cls == w.cls && observed->fcn == w.fcn && observed->pruned == w.pruned;
      return same;
    };
    bool same = matches(v);
    bool exact = v.exact;

    // Verdict of the whole other bitmap
    if (!same && either) {
      IngressVerdict w = classify(cell, &other);
      same = matches(w);
      if (same) v = w;
      exact = exact && w.exact;
    }
    if (!same) {
      if (exact) {
        v.mismatch = true;
        errors_.push_back("SC " + std::to_string(sc_) + " port " + std::to_string(cell.port) +
                          " ingress verdict differs from the model");
      } else {
        v = *observed;
        v.exact = false;
        v.pruned_some = v.pruned != v.fanout && v.fanout != 0;
      }
    }
  }
  if (either) v.exact = false;

  // At port level a cell that may have been admitted counts as admitted,
  // with either bitmap of a swap
  bool maybe = port_level_ && v.drop && !v.exact && (v.reason == kDropAdmit || (v.reason == kDropEmpty && either));
  if (v.drop && !maybe) return v;
  uint32_t counted = v.drop ? v.fanout : v.pruned;
  if (!v.drop) {
    Cell c;
    c.id = next_cell_++;
    c.tag = cell.tag;
    c.port = cell.port;
    c.cls = v.cls;
    c.fcn = v.fcn;
    c.pruned = v.pruned;
    c.dequeue_sc = -1;
    cells_.push_back(c);
    v.cell = c.id;
  }
  if (port_level_) {
    if (either) counted |= other;
    unread_[cell.tag] = {cell.port, v.cls};
    unread_count_[cell.port][v.cls]++;
  } else {
    admitted_[cell.port].push_back(v.cell);
    queued_[cell.port][v.cls]++;
  }
  for (int o = 0; o < ports_; o++)
    if ((counted >> o) & 1) cong_[o * 2 + v.cls]++;
  update_xoff(cell.port);
  return v;
}

// ----------------------------------------------------------------------------
// Port-level departures
// ----------------------------------------------------------------------------
void SwitchModel::cell_read(uint64_t tag) {
  auto it = unread_.find(tag);
  if (it == unread_.end()) return;
  unread_count_[it->second.first][it->second.second]--;
  update_xoff(it->second.first);
  unread_.erase(it);
}

void SwitchModel::copy_delivered(int output, int cls) {
  int& count = cong_[output * 2 + cls];
  if (count == 0) {
    errors_.push_back("SC " + std::to_string(sc_) + " output " + std::to_string(output) + " class " +
                      std::to_string(cls) + " copy delivered with no copy counted");
    return;
  }
  count--;
}

bool SwitchModel::enqueue_seen(int port, int queue) {
  if (admitted_[port].empty()) {
    errors_.push_back("SC " + std::to_string(sc_) + " port " + std::to_string(port) + " enqueue without an admitted cell");
    return false;
  }
  uint64_t id = admitted_[port].front();
  admitted_[port].pop_front();
  const Cell& c = cells_[id - 1];
  int want = c.cls * ports_ + (c.fcn - 1);
  bool ok = want == queue;
  if (!ok) {
    errors_.push_back("SC " + std::to_string(sc_) + " port " + std::to_string(port) + " enqueue queue " +
                      std::to_string(queue) + " model " + std::to_string(want));
  }
  queues_[port][want].push_back(id);
  enq_pending_.push_back({port, want});
  return ok;
}

// ----------------------------------------------------------------------------
// Per-SC inputs
// ----------------------------------------------------------------------------
void SwitchModel::set_aged(int input, int cls, int fcn, bool aged) { sel_.set_aged(input, cls, fcn, aged); }

void SwitchModel::set_reserve_ok(int mb, int cls, int output, bool ok) {
  reserve_ok_[(mb * 2 + cls) * ports_ + output] = ok;
}

void SwitchModel::set_head_aged(int mb, int cls, int output, bool aged) {
  head_aged_[(mb * 2 + cls) * ports_ + output] = aged;
}

void SwitchModel::set_order_hold(int output, int cls, bool hold) { order_hold_[output * 2 + cls] = hold; }

void SwitchModel::credit_return(int output, int cls) { credit_pending_.push_back({output, cls}); }

void SwitchModel::delivery_flags(int output, bool kill, bool anon) { delivery_flags(output, kill, anon, false); }

void SwitchModel::delivery_flags(int output, bool kill, bool anon, bool input_lost) {
  dl_flags_[output][0] = dl_flags_[output][0] || kill;
  dl_flags_[output][1] = dl_flags_[output][1] || anon || input_lost;
  dl_flags_[output][2] = dl_flags_[output][2] || input_lost;
}

// A middle-buffer head of the pair ahead of its expected number
bool SwitchModel::head_ahead(int output, int input, int cls) const {
  const ReseqModel& r = reseq_[output];
  for (int m = 0; m < ports_; m++) {
    const std::deque<Copy>& q = voq_[voq(m, output, cls)];
    if (q.empty() || q.front().input != input) continue;
    int ahead = (q.front().seq - r.expected(input, cls)) & kSeqMask;
    if (ahead >= 1 && ahead < (1 << (kSeqBits - 1))) return true;
  }
  return false;
}

bool SwitchModel::waiting(int output, int input, int cls) const {
  return reseq_[output].waiting(input, cls, head_ahead(output, input, cls));
}

bool SwitchModel::loss_possible(int output, int input, int cls) const {
  return reseq_[output].loss_possible(input, cls, head_ahead(output, input, cls));
}

bool SwitchModel::reserve_expected(int mb, int cls, int output) const {
  const std::deque<Copy>& q = voq_[voq(mb, output, cls)];
  if (q.empty() || q.front().visible_sc > sc_) return false;
  int ahead = (q.front().seq - reseq_[output].expected(q.front().input, cls)) & kSeqMask;
  return ahead == 0 || ahead >= (1 << (kSeqBits - 1));
}

int SwitchModel::age_of(const Copy& copy) const {
  uint64_t count = class_count_[copy.cls * ports_ + copy.output];
  if (copy.stamp > count) return 0;
  uint64_t epochs = (count >> config_.epoch_w) - (copy.stamp >> config_.epoch_w);
  return epochs < kEpochAgeMax ? static_cast<int>(epochs) : kEpochAgeMax;
}

int SwitchModel::head_age(int mb, int cls, int output) const {
  const std::deque<Copy>& q = voq_[voq(mb, output, cls)];
  if (q.empty() || q.front().visible_sc > sc_) return -1;
  return age_of(q.front());
}

bool SwitchModel::head_aged_expected(int mb, int cls, int output) const {
  return head_age(mb, cls, output) >= kAgedAge;
}

// The head that the last match granted stays in its VOQ until its unlink in
// phase 4 of the delivery SC
bool SwitchModel::head_hold_expected(int mb, int cls, int output) const {
  if (last_grant_[mb] != cls * ports_ + output) return head_age(mb, cls, output) >= kHoldAge;
  for (const Delivery& d : delivering_)
    if (d.mb == mb) return age_of(d.copy) >= kHoldAge;
  return false;
}

bool SwitchModel::order_hold_expected(int output, int cls) const {
  for (int m = 0; m < ports_; m++)
    if (head_hold_expected(m, cls, output)) return true;
  return false;
}

bool SwitchModel::voq_head(int mb, int cls, int output, int* input, int* seq, uint64_t* tag) const {
  const std::deque<Copy>& q = voq_[voq(mb, output, cls)];
  if (q.empty() || q.front().visible_sc > sc_) return false;
  *input = q.front().input;
  *seq = q.front().seq;
  *tag = q.front().tag;
  return true;
}

// Released entries with their harness tags, and the slots freed on the way
void SwitchModel::collect(int output, const std::vector<ReseqOut>& out, const std::array<int, 2>& freed_before,
                          std::vector<Released>& released, std::vector<FreedSlot>& freed) {
  for (const ReseqOut& r : out) {
    Released x{output, r.cls, r.input, r.seq, r.token, 0};
    auto it = out_tags_[output].find(seq_key(r.input, r.cls, r.seq));
    if (it != out_tags_[output].end()) {
      x.tag = it->second;
      out_tags_[output].erase(it);
    }
    released.push_back(x);
  }
  for (int c = 0; c < 2; c++)
    for (int k = freed_before[c]; k < reseq_[output].freed_count(c); k++) freed.push_back({output, c});
}

std::vector<Released> SwitchModel::loss_timeout(int output, int input, int cls) {
  std::vector<Released> out;
  if (!loss_possible(output, input, cls)) {
    errors_.push_back("SC " + std::to_string(sc_) + " output " + std::to_string(output) + " loss timeout of input " +
                      std::to_string(input) + " class " + std::to_string(cls) +
                      " without a recorded loss of the pair and a wait");
  }
  ReseqModel& r = reseq_[output];
  auto skipped = anon_keys_[output].find(seq_key(input, cls, r.expected(input, cls)));
  if (skipped != anon_keys_[output].end()) {
    anon_keys_[output].erase(skipped);
  } else if (!input_lost_seen_[output]) {
    errors_.push_back("SC " + std::to_string(sc_) + " output " + std::to_string(output) + " loss timeout of input " +
                      std::to_string(input) + " class " + std::to_string(cls) + " skips good copy " +
                      std::to_string(r.expected(input, cls)));
  }
  std::array<int, 2> before = {r.freed_count(0), r.freed_count(1)};
  collect(output, r.loss_timeout(input, cls), before, out, freed_pending_);
  wait_since_[(output * 2 + cls) * ports_ + input] = -1;
  released_pending_.insert(released_pending_.end(), out.begin(), out.end());
  return out;
}

// The output does not say which pair it skipped. Every skip must step over a
// destroyed copy, so with several waiting pairs one whose expected copy was
// destroyed is taken. The loss timer of a pair runs from the start of its
// wait, so of those the pair that has waited longest is taken, the lowest on
// a tie. If no expected copy was destroyed, the pair that has waited longest
// is taken and its skip is listed as an error.
std::vector<Released> SwitchModel::loss_timeout(int output) {
  int found = 0;
  int input = -1;
  int cls = -1;
  bool destroyed = false;
  int since = 0;
  const ReseqModel& r = reseq_[output];
  for (int c = 0; c < 2; c++) {
    for (int i = 0; i < ports_; i++) {
      if (!loss_possible(output, i, c)) continue;
      found++;
      bool gone = anon_keys_[output].count(seq_key(i, c, r.expected(i, c))) != 0;
      int start = wait_since(output, i, c) < 0 ? sc_ : wait_since(output, i, c);
      bool longer = gone == destroyed && start < since;
      if (input < 0 || (gone && !destroyed) || longer) {
        input = i;
        cls = c;
        destroyed = gone;
        since = start;
      }
    }
  }
  if (found == 0) {
    errors_.push_back("SC " + std::to_string(sc_) + " output " + std::to_string(output) +
                      " loss timeout with no candidate pair");
    return {};
  }
  return loss_timeout(output, input, cls);
}

// ----------------------------------------------------------------------------
// Matcher
// ----------------------------------------------------------------------------
int SwitchModel::voq_count(int mb, int output, int cls) const {
  int n = 0;
  for (const Copy& c : voq_[voq(mb, output, cls)]) {
    if (c.visible_sc > sc_) break;
    n++;
  }
  return n;
}

// The reserve term needs the head eligible in phase 0 of this SC and the pick
// loaded in the SC before
bool SwitchModel::request(int mb, int output, int cls, const std::vector<bool>& eligible) const {
  if (voq_count(mb, output, cls) == 0) return false;
  bool reserve = !out_[output].reserve[cls] && eligible[(mb * 2 + cls) * ports_ + output] &&
                 rsv_pick_[cls * ports_ + output] == mb;
  return shared_free(output, cls) || reserve;
}

bool SwitchModel::shared_free(int output, int cls) const {
  const OutputCredit& cr = out_[output];
  return cr.shared_total < kOutSharedSlots && cr.shared[cls] < config_.out_class_limit[cls];
}

void SwitchModel::take_credit(int output, int cls, bool shared) {
  OutputCredit& cr = out_[output];
  if (shared) {
    cr.shared_total++;
    cr.shared[cls]++;
  } else {
    cr.reserve[cls] = true;
  }
}

void SwitchModel::apply_credit_returns(int j) {
  for (const auto& r : credit_pending_) {
    OutputCredit& cr = out_[r.first];
    int& returned = returned_[r.first][r.second];
    returned++;
    if (returned > reseq_[r.first].credits_due(r.second)) {
      errors_.push_back("SC " + std::to_string(j) + " output " + std::to_string(r.first) + " class " +
                        std::to_string(r.second) + " credit return before its slot was freed");
    }
    if (cr.reserve[r.second]) {
      cr.reserve[r.second] = false;
    } else if (cr.shared[r.second] > 0) {
      cr.shared[r.second]--;
      cr.shared_total--;
    } else {
      errors_.push_back("SC " + std::to_string(j) + " output " + std::to_string(r.first) +
                        " credit return with no slot in use");
    }
  }
  credit_pending_.clear();
}

// ----------------------------------------------------------------------------
// End of one SC
// ----------------------------------------------------------------------------
ScResult SwitchModel::end_sc() {
  const int P = ports_;
  const int j = sc_;
  ScResult res;
  res.sc = j;

  // Deliveries of this SC, the grants of the previous match
  res.released.swap(released_pending_);
  res.freed.swap(freed_pending_);
  for (const Delivery& d : delivering_) {
    int o = d.output;
    cong_[o * 2 + d.copy.cls]--;
    bool kill = dl_flags_[o][0];
    bool anon = dl_flags_[o][1];
    const Copy& c = d.copy;
    int input = dl_flags_[o][2] ? 0 : c.input;
    if (anon) anon_keys_[o].insert(seq_key(c.input, c.cls, c.seq));
    if (dl_flags_[o][2]) input_lost_seen_[o] = true;
    if (!anon) {
      int expected = reseq_[o].expected(c.input, c.cls);
      int ahead = (c.seq - expected) & kSeqMask;
      if (ahead < (1 << (kSeqBits - 1))) {
        out_tags_[o][seq_key(c.input, c.cls, c.seq)] = c.tag;
      } else if (!input_lost_seen_[o]) {
        // Only a skip of a copy that can still arrive leaves one behind
        errors_.push_back("SC " + std::to_string(j) + " output " + std::to_string(o) + " late copy " +
                          std::to_string(c.seq) + " of input " + std::to_string(c.input) + " class " +
                          std::to_string(c.cls) + ", expected " + std::to_string(expected));
      }
    }
    ReseqModel& r = reseq_[o];
    std::array<int, 2> before = {r.freed_count(0), r.freed_count(1)};
    collect(o, r.arrive(input, c.cls, c.seq, kill, anon), before, res.released, res.freed);
  }
  delivering_.clear();
  for (auto& f : dl_flags_) f = {false, false, false};

  // Counts at the end of this SC, for the pruning masks of SCs j+2 and j+3,
  // and the order hold of its phase 2 for the mask loaded at the start of SC j+1
  cong_at_sc_[j] = cong_;
  while (!cong_at_sc_.empty() && cong_at_sc_.begin()->first < j - 4) cong_at_sc_.erase(cong_at_sc_.begin());
  hold_at_sc_[j] = order_hold_;
  while (!hold_at_sc_.empty() && hold_at_sc_.begin()->first < j - 4) hold_at_sc_.erase(hold_at_sc_.begin());

  // Class SC of every queue written into in this SC
  for (int q = 0; q < 2 * P; q++) {
    if (class_step_[q]) class_count_[q]++;
    class_step_[q] = false;
  }

  // Buffers released from this decision on
  const int selector_errors = sel_.errors();
  auto rel = releases_.find(j);
  if (rel != releases_.end()) {
    for (int m : rel->second) sel_.release(m);
    releases_.erase(rel);
  }

  // Decision D_j
  res.dec = sel_.decide(config_.age_enable, config_.hold_limit);
  res.dec_queue.assign(P, -1);
  std::vector<uint64_t> taken(P, 0);
  for (int i : res.dec.order) {
    int q = res.dec.cls[i] * P + (res.dec.fcn[i] - 1);
    res.dec_queue[i] = q;
    if (queues_[i][q].empty()) {
      errors_.push_back("SC " + std::to_string(j) + " input " + std::to_string(i) + " selected an empty queue");
      continue;
    }
    uint64_t id = queues_[i][q].front();
    queues_[i][q].pop_front();
    Cell& c = cells_[id - 1];
    c.dequeue_sc = j;
    queued_[i][c.cls]--;
    in_flight_[i].push_back(id);
    taken[i] = id;
  }

  // Allocation of D_j-1, on cp_* in SC j+1
  res.copies.valid.assign(P, false);
  res.copies.output.assign(P, 0);
  res.copies.cls.assign(P, 0);
  res.copies.input.assign(P, 0);
  res.copies.seq.assign(P, 0);
  res.copies.tag.assign(P, 0);
  if (!prev_dec_.valid.empty()) {
    std::vector<uint32_t> pruned(P, 0);
    for (int i : prev_dec_.order)
      if (prev_cell_[i]) pruned[i] = cells_[prev_cell_[i] - 1].pruned;
    AllocResult a = alloc_.allocate(prev_dec_, pruned);
    for (const CopyOut& c : a.copies) {
      if (res.copies.valid[c.mb]) errors_.push_back("SC " + std::to_string(j) + " two copies into one buffer");
      uint64_t tag = cells_[prev_cell_[c.input] - 1].tag;
      res.copies.valid[c.mb] = true;
      res.copies.output[c.mb] = c.output;
      res.copies.cls[c.mb] = c.cls;
      res.copies.input[c.mb] = c.input;
      res.copies.seq[c.mb] = c.seq;
      res.copies.tag[c.mb] = tag;
      const int q = c.cls * P + c.output;
      class_step_[q] = true;
      voq_[voq(c.mb, c.output, c.cls)].push_back({tag, c.input, c.output, c.cls, c.seq, j + 2, class_count_[q] + 1});
    }
    res.copies.alloc_unused = a.unused;
    for (int m = 0; m < P; m++)
      if ((a.unused >> m) & 1) releases_[j + 2].push_back(m);
  }
  prev_dec_ = res.dec;
  prev_cell_ = taken;

  // Enqueues of this SC count from D_j+1
  for (const auto& e : enq_pending_) sel_.enqueue(e.first, e.second / P, e.second % P + 1);
  enq_pending_.clear();

  // Phase-0 samples of this SC, with the VOQ that M_j-1 granted to each
  // buffer masked, because its head still shows as ungranted
  std::vector<bool> eligible(P * 2 * P, false);
  std::vector<bool> aged(P * 2 * P, false);
  for (int m = 0; m < P; m++) {
    for (int cls = 0; cls < 2; cls++) {
      for (int o = 0; o < P; o++) {
        int k = (m * 2 + cls) * P + o;
        bool granted = last_grant_[m] == cls * P + o;
        eligible[k] = reserve_ok_[k] && !granted;
        aged[k] = head_aged_[k] && !granted;
      }
    }
  }

  // Match M_j, wrapped wavefront
  MatchBus& mt = res.match;
  mt.request.assign(P * 2 * P, false);
  for (int m = 0; m < P; m++)
    for (int cls = 0; cls < 2; cls++)
      for (int o = 0; o < P; o++) mt.request[(m * 2 + cls) * P + o] = request(m, o, cls, eligible);
  mt.aged = aged;
  mt.reserve_pick = rsv_pick_;
  wavefront(P, mt.request, mt.aged, ((j + config_.diagonal_offset) % P + P) % P, mt);

  // Reserve pointers step past the buffer of a reserved grant of M_j-1, and
  // the pick for M_j+1 is loaded from them and this SC's samples
  std::vector<bool> column(P);
  for (int q = 0; q < 2 * P; q++) {
    if (last_reserve_src_[q] >= 0) rsv_ptr_[q] = (last_reserve_src_[q] + 1) % P;
    for (int m = 0; m < P; m++) column[m] = eligible[(m * 2 + q / P) * P + q % P];
    rsv_pick_[q] = reserve_pick_of(column, rsv_ptr_[q]);
  }

  // The slot kind of a grant is fixed with the match, but the grants take
  // their slots at the next sc_start, after the returns of this SC.
  std::vector<bool> grant_shared(P, false);
  mt.gnt_reserved.assign(P, false);
  std::fill(last_grant_.begin(), last_grant_.end(), -1);
  std::fill(last_reserve_src_.begin(), last_reserve_src_.end(), -1);
  for (int m = 0; m < P; m++) {
    if (!mt.gnt_valid[m]) continue;
    int o = mt.gnt_output[m];
    int cls = mt.gnt_class[m];
    grant_shared[m] = shared_free(o, cls);
    last_grant_[m] = cls * P + o;
    mt.gnt_reserved[m] = !grant_shared[m];
    if (!grant_shared[m]) last_reserve_src_[cls * P + o] = m;
    std::deque<Copy>& q = voq_[voq(m, o, cls)];
    delivering_.push_back({m, o, q.front()});
    q.pop_front();
    releases_[j + 2].push_back(m);
  }

  // Credit returns of this SC count from M_j+1
  apply_credit_returns(j);
  for (int m = 0; m < P; m++)
    if (mt.gnt_valid[m]) take_credit(mt.gnt_output[m], mt.gnt_class[m], grant_shared[m]);

  // Group commit swaps at the next sc_start
  if (commit_pending_) {
    previous_active_ = active_;
    std::swap(active_, shadow_);
    shadow_ = active_;
    commit_pending_ = false;
    commit_launched_ = false;
    last_commit_sc_ = j + 1;
  }

  // Cells whose input-buffer slot is certainly free from SC j+1
  for (int p = 0; p < P; p++) {
    while (!in_flight_[p].empty() && cells_[in_flight_[p].front() - 1].dequeue_sc <= j - 2) {
      freed_sc_[p].push_back(cells_[in_flight_[p].front() - 1].dequeue_sc);
      in_flight_[p].pop_front();
    }
    while (!freed_sc_[p].empty() && freed_sc_[p].front() < j - kFreedWindow) freed_sc_[p].pop_front();
    update_xoff(p);
  }

  // Waits of the pairs, restarted by every step of the expected number
  for (int o = 0; o < P; o++) {
    for (int c = 0; c < 2; c++) {
      for (int i = 0; i < P; i++) {
        int k = (o * 2 + c) * P + i;
        int expected = reseq_[o].expected(i, c);
        bool now = loss_possible(o, i, c);
        if (!now || wait_expected_[k] != expected) wait_since_[k] = -1;
        if (now && wait_since_[k] < 0) {
          wait_since_[k] = j;
          wait_expected_[k] = expected;
        }
      }
    }
  }

  if (sel_.errors() != selector_errors) errors_.push_back("SC " + std::to_string(j) + " selector bookkeeping error");
  res.errors.swap(errors_);
  sc_++;
  return res;
}

}  // namespace jx
