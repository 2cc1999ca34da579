// ============================================================================
// jx_reseq_model.cpp : output resequencer reference model
// ============================================================================

#include "jx_reseq_model.h"

#include <algorithm>
#include <cstdio>

#include "jx_alloc_model.h"

namespace jx {

// ----------------------------------------------------------------------------
// Order compare
// ----------------------------------------------------------------------------
bool no_later(const Stamp& a, const Stamp& b) {
  if (b.age < kAgeMax && a.age >= b.age + 2) return true;
  if (a.age < kAgeMax && b.age < kAgeMax && a.age - b.age <= 1 && b.age - a.age <= 1) {
    uint32_t diff = (b.stamp - a.stamp) & kStampMask;
    return diff < (1u << (kStampBits - 1));
  }
  return false;
}

ReseqModel::ReseqModel(int ports) : ports_(ports) { reset(); }

void ReseqModel::reset() {
  expected_.assign(ports_ * 2, 0);
  held_.assign(ports_ * 2, {});
  lost_.assign(ports_ * 2, 0);
  for (int c = 0; c < 2; c++) {
    freed_[c] = 0;
    released_cells_[c] = 0;
    snap_cycle_[c] = 0;
    prev_snap_cycle_[c] = 0;
    late_start_until_[c] = 0;
  }
  voq_.assign(ports_ * 2, {});
  live_.assign(ports_ * 2, {});
  write_cycle_.assign(ports_, 0);
  in_flight_ = false;
  late_count_ = 0;
  kill_count_ = 0;
  loss_count_ = 0;
  anon_count_ = 0;
  errors_ = 0;
  last_arrival_ = ReseqArrival::kInOrder;
  clock_[0] = ClassClock();
  clock_[1] = ClassClock();
  phase_ = 0;
  cycle_ = 0;
  drain_.assign(ports_ * 2, {});
  for (Drain& d : drain_) {
    d.own_seen.assign(ports_, false);
    d.newer[0].assign(ports_, false);
    d.newer[1].assign(ports_, false);
  }
  other_valid_.assign(ports_ * 2, false);
  other_input_.assign(ports_ * 2, 0);
  take_cycle_.assign(ports_ * 2, 0);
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
// Copies on their way
// ----------------------------------------------------------------------------
void ReseqModel::issue(int input, int cls, int seq) { live_[pair(input, cls)].insert(seq & kSeqMask); }

uint32_t ReseqModel::buffer_write(int mb, int input, int cls, int seq, bool anon) {
  if (write_cycle_[input] == cycle_ + 1) errors_++;
  write_cycle_[input] = cycle_ + 1;

  // The first write of the class in this SC steps its count
  ClassClock& k = clock_[cls];
  if (!k.written) {
    k.written = true;
    k.step_due = true;
    k.stamp = (k.count + 1) & kStampMask;
    k.stamp_tick = k.ticks + ((k.stamp & kEpochMask) == 0 ? 1 : 0);
  }
  Queued q{input, seq & kSeqMask, anon, k.stamp, k.stamp_tick, cycle_ + 1};
  voq_[voq(mb, cls)].push_back(q);
  return k.stamp;
}

// A delivery takes the head of its VOQ
void ReseqModel::buffer_take(int mb, int input, int cls, int seq) {
  std::deque<Queued>& q = voq_[voq(mb, cls)];
  if (q.empty() || q.front().input != input || q.front().seq != (seq & kSeqMask)) {
    errors_++;
    for (std::size_t k = 0; k < q.size(); k++) {
      if (q[k].input == input && q[k].seq == (seq & kSeqMask)) {
        q.erase(q.begin() + static_cast<long>(k));
        break;
      }
    }
    flight_ = {input, seq & kSeqMask, false, 0, clock_[cls].ticks, cycle_};
  } else {
    flight_ = q.front();
    q.pop_front();
  }
  in_flight_ = true;
  flight_mb_ = mb;
  flight_cls_ = cls;

  // The buffer's flag for another pair ends with the start
  other_valid_[voq(mb, cls)] = false;
  take_cycle_[voq(mb, cls)] = cycle_ + 1;
}

bool ReseqModel::queued(int input, int cls, int seq) const {
  seq &= kSeqMask;
  if (in_flight_ && flight_.input == input && flight_cls_ == cls && flight_.seq == seq) return true;
  for (int mb = 0; mb < ports_; mb++)
    for (const Queued& q : voq_[voq(mb, cls)])
      if (q.input == input && q.seq == seq) return true;
  return false;
}

bool ReseqModel::live(int input, int cls, int seq) const {
  return live_[pair(input, cls)].count(seq & kSeqMask) != 0 || queued(input, cls, seq);
}

bool ReseqModel::skip_safe(int input, int cls) const { return !live(input, cls, expected_[pair(input, cls)]); }

void ReseqModel::settle_live(int input, int cls, int seq) {
  std::multiset<int>& s = live_[pair(input, cls)];
  auto it = s.find(seq & kSeqMask);
  if (it != s.end()) s.erase(it);
}

// ----------------------------------------------------------------------------
// Class clocks
// ----------------------------------------------------------------------------
void ReseqModel::step_seen(ClassClock& k) {
  k.count = k.stamp;
  k.step_due = false;
  k.pulse = (k.count & kEpochMask) == 0;
}

void ReseqModel::tick_taken(ClassClock& k) {
  k.pulse = false;
  k.ticks++;
  k.tick_now = true;
}

// An SC cut short before its phase 3 still completes its step and tick
void ReseqModel::sc_start() {
  for (ClassClock& k : clock_) {
    if (k.step_due) step_seen(k);
    if (k.pulse) tick_taken(k);
    k.written = false;
  }
  phase_ = 0;
}

int ReseqModel::age_since(int cls, uint64_t write_tick) const {
  uint64_t now = clock_[cls].ticks;
  if (now <= write_tick) return 0;
  uint64_t d = now - write_tick;
  return d >= static_cast<uint64_t>(kAgeMax) ? kAgeMax : static_cast<int>(d);
}

std::vector<HeadReport> ReseqModel::heads(int input, int cls, int expected) const {
  std::vector<HeadReport> r(ports_);
  for (int m = 0; m < ports_; m++) {
    const std::deque<Queued>& q = voq_[voq(m, cls)];
    if (q.empty()) continue;
    const Queued& h = q.front();
    if (h.anon) continue;
    r[m].known = true;
    r[m].head = {h.stamp, age_since(cls, h.write_tick)};
    int d = (h.seq - expected) & kSeqMask;
    r[m].ahead = h.input == input && d >= 1 && d < (1 << (kSeqBits - 1));
  }
  return r;
}

Stamp ReseqModel::evidence_at(const Evidence& e, uint64_t ticks) const {
  if (e.saturated) return {e.stamp, kAgeMax};
  uint64_t d = ticks - e.write_tick;
  return {e.stamp, d >= static_cast<uint64_t>(kAgeMax) ? kAgeMax : static_cast<int>(d)};
}

// ----------------------------------------------------------------------------
// Head reports
// ----------------------------------------------------------------------------
// A report is driven in the cycle after its compare and carries the ages of
// that cycle, so it is taken with the class tick count of the previous cycle.
void ReseqModel::head_report(int input, int cls, int exp, const std::vector<HeadReport>& heads) {
  int p = pair(input, cls);
  if ((exp & kSeqMask) != expected_[p]) return;
  Drain& d = drain_[p];
  const ClassClock& k = clock_[cls];
  uint64_t ticks_then = k.ticks - (k.tick_now ? 1 : 0);

  // Ahead heads: own buffers, the evidence candidates and the flags for
  // other pairs. The report of the cycle after a delivery start answers a
  // compare with the granted head. A later copy of the pair there counts for
  // its buffer and as an evidence candidate, but the head is in delivery and
  // sets no flag for other pairs. A start also ends the flag of its buffer.
  std::vector<Evidence> cand = d.ev;
  for (int m = 0; m < ports_; m++) {
    int v = voq(m, cls);
    bool start_now = take_cycle_[v] == cycle_ + 1;
    bool after_start = take_cycle_[v] == cycle_;
    const HeadReport& h = heads[m];
    if (!h.ahead) continue;
    d.ahead_seen = true;
    d.own_seen[m] = true;
    if (h.head.age >= kAgeMax) {
      cand.push_back({h.head.stamp, true, 0});
    } else {
      cand.push_back({h.head.stamp, false, ticks_then - static_cast<uint64_t>(h.head.age)});
    }
    if (!start_now && !after_start) {
      other_valid_[v] = true;
      other_input_[v] = input;
    }
  }

  // The oldest candidate. With the order of two unknown the design may keep
  // either, so every candidate that no other is certainly older than stays.
  // Later copies of one pair are written in different class SCs, and the
  // stamp wraps every eight epochs, so a stamp and an age name one copy.
  // The entry with its write tick is kept.
  std::vector<Evidence> next;
  for (std::size_t a = 0; a < cand.size(); a++) {
    Stamp sa = evidence_at(cand[a], ticks_then);
    bool beaten = false;
    for (std::size_t b = 0; b < cand.size() && !beaten; b++) {
      if (a == b) continue;
      Stamp sb = evidence_at(cand[b], ticks_then);
      beaten = no_later(sb, sa) && !no_later(sa, sb);
    }
    if (beaten) continue;
    bool dup = false;
    for (Evidence& e : next) {
      if (e.stamp != cand[a].stamp || evidence_at(e, ticks_then).age != sa.age) continue;
      dup = true;
      if (e.saturated && !cand[a].saturated) e = cand[a];
    }
    if (!dup) next.push_back(cand[a]);
  }
  d.ev = next;
  if (d.ev.empty()) return;

  // Heads written no earlier than the evidence
  for (int m = 0; m < ports_; m++) {
    const HeadReport& h = heads[m];
    if (!h.known) continue;
    bool any = false;
    bool all = true;
    for (const Evidence& e : d.ev) {
      bool nl = no_later(evidence_at(e, ticks_then), h.head);
      any = any || nl;
      all = all && nl;
    }
    if (any) d.newer[0][m] = true;
    if (all) d.newer[1][m] = true;
  }
}

// ----------------------------------------------------------------------------
// Drain rules
// ----------------------------------------------------------------------------
bool ReseqModel::evidence(int input, int cls) const {
  int p = pair(input, cls);
  return !held_[p].empty() || drain_[p].ahead_seen;
}

// Buffer m still holds a copy of the last drain snapshot of the class. The
// VOQ is first in, first out, so its oldest copy decides. The design may
// start a drain a few cycles after the model, so loosely a pair covered
// before the last start still holds the snapshot before it for that long.
// Strictly the snapshot is the latest that a chain release may have taken.
bool ReseqModel::snap_open(int input, int cls, int mb, bool strict) const {
  uint64_t start = snap_cycle_[cls];
  if (strict) start = std::max(start, std::min(cycle_, late_start_until_[cls]));
  const Drain& d = drain_[pair(input, cls)];
  if (!strict && cycle_ - start <= static_cast<uint64_t>(kSlack) && d.covered_at < start) start = prev_snap_cycle_[cls];
  uint64_t cut = strict ? start + kSlack : (start > static_cast<uint64_t>(kSlack) ? start - kSlack : 0);
  if (in_flight_ && flight_mb_ == mb && flight_cls_ == cls && flight_.write_cycle <= cut) return true;
  const std::deque<Queued>& q = voq_[voq(mb, cls)];
  return !q.empty() && q.front().write_cycle <= cut;
}

bool ReseqModel::other_ok(int input, int cls, int mb) const {
  int v = voq(mb, cls);
  if (!other_valid_[v] || other_input_[v] == input) return false;
  int j = other_input_[v];
  return lost_[pair(j, cls)] == 0 && !chain_pending(j, cls);
}

bool ReseqModel::buffer_clear(int input, int cls, int mb, bool strict) const {
  const Drain& d = drain_[pair(input, cls)];
  return !snap_open(input, cls, mb, strict) || d.own_seen[mb] || other_ok(input, cls, mb) ||
         d.newer[strict ? 1 : 0][mb];
}

bool ReseqModel::evidence_copy(int input, int cls, Stamp* copy) const {
  const Drain& d = drain_[pair(input, cls)];
  if (d.ev.size() != 1) return false;
  *copy = evidence_at(d.ev[0], clock_[cls].ticks);
  return true;
}

bool ReseqModel::drained(int input, int cls, bool strict) const { return drain_[pair(input, cls)].done[strict ? 1 : 0]; }

void ReseqModel::end_cycle() {
  int t = loss_timer_cycles(loss_timeout_cfg_);
  for (int c = 0; c < 2; c++) {
    // Timers
    bool start = false;
    for (int i = 0; i < ports_; i++) {
      Drain& d = drain_[pair(i, c)];
      bool ready = lost_[pair(i, c)] > 0 && evidence(i, c);
      if (ready && d.timer < t + 2 * kSlack) d.timer++;
      if (ready && !d.covered) start = true;
    }

    // A drain starts and covers every pair that is ready, and the pairs
    // covered before take its snapshot
    if (start) {
      prev_snap_cycle_[c] = snap_cycle_[c];
      snap_cycle_[c] = cycle_;
      for (int i = 0; i < ports_; i++) {
        Drain& d = drain_[pair(i, c)];
        if (lost_[pair(i, c)] == 0 || !evidence(i, c) || d.covered) continue;
        d.covered = true;
        d.covered_at = cycle_;
      }
    }

    // Drained when every buffer is clear in one cycle
    for (int i = 0; i < ports_; i++) {
      Drain& d = drain_[pair(i, c)];
      if (!d.covered) continue;
      for (int s = 0; s < 2; s++) {
        if (d.done[s]) continue;
        bool all = true;
        for (int m = 0; m < ports_ && all; m++) all = buffer_clear(i, c, m, s != 0);
        d.done[s] = all;
      }
    }
  }

  // Class clocks: a step of phase 1 is seen from phase 2, and its tick
  // pulse is taken in phase 3
  for (ClassClock& k : clock_) {
    k.tick_now = false;
    if (k.pulse) tick_taken(k);
    if (phase_ == 1 && k.step_due) step_seen(k);
  }
  if (phase_ < 6) phase_++;
  cycle_++;
}

bool ReseqModel::skip_permitted(int input, int cls, bool strict) const {
  int p = pair(input, cls);
  int t = loss_timer_cycles(loss_timeout_cfg_);
  int need = strict ? t + kSlack : t - kSlack;
  return lost_[p] > 0 && waiting(input, cls, drain_[p].ahead_seen) && drain_[p].done[strict ? 1 : 0] &&
         drain_[p].timer >= need;
}

std::string ReseqModel::drain_state(int input, int cls) const {
  int p = pair(input, cls);
  const Drain& d = drain_[p];
  std::string s = "lost " + std::to_string(lost_[p]) + " held " + std::to_string(held_[p].size()) + " ahead " +
                  std::to_string(d.ahead_seen) + " pending " + std::to_string(chain_pending(input, cls)) + " timer " +
                  std::to_string(d.timer) + " covered " + std::to_string(d.covered) + " drained " +
                  std::to_string(d.done[0]) + "/" + std::to_string(d.done[1]) + " ev";
  for (const Evidence& e : d.ev) {
    Stamp st = evidence_at(e, clock_[cls].ticks);
    s += " " + std::to_string(st.stamp) + "@" + std::to_string(st.age);
  }
  s += " buffers";
  for (int m = 0; m < ports_; m++) {
    s += " " + std::to_string(m) + ":";
    if (!snap_open(input, cls, m, false)) s += "s";
    if (d.own_seen[m]) s += "o";
    if (other_ok(input, cls, m)) s += "x";
    if (d.newer[0][m]) s += "n";
    if (d.newer[1][m]) s += "N";
    if (!buffer_clear(input, cls, m, false)) s += "-";
  }
  return s;
}

// Every step of the expected number ends the pair's drain state
void ReseqModel::on_step(int input, int cls) {
  Drain& d = drain_[pair(input, cls)];
  d.timer = 0;
  d.ahead_seen = false;
  d.covered = false;
  d.done[0] = false;
  d.done[1] = false;
  d.ev.clear();
  std::fill(d.own_seen.begin(), d.own_seen.end(), false);
  std::fill(d.newer[0].begin(), d.newer[0].end(), false);
  std::fill(d.newer[1].begin(), d.newer[1].end(), false);
  for (int m = 0; m < ports_; m++)
    if (other_valid_[voq(m, cls)] && other_input_[voq(m, cls)] == input) other_valid_[voq(m, cls)] = false;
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

// A pair that steps with a counted loss and held tags has ended its cover
// and still holds evidence while the design releases its chain, one tag at
// a time once the release engine takes it, so the design may start a drain
// of its class in any cycle until then
void ReseqModel::step(int input, int cls, std::vector<ReseqOut>& out) {
  int p = pair(input, cls);
  int& exp = expected_[p];
  exp = (exp + 1) & kSeqMask;
  on_step(input, cls);
  if (lost_[p] > 0 && !held_[p].empty()) {
    uint64_t tags = held_[p].size();
    uint64_t until = cycle_ + static_cast<uint64_t>(release_issue_cycles()) + 6 * (tags + 1);
    late_start_until_[cls] = std::max(late_start_until_[cls], until);
  }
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
    on_step(input, cls);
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
  settle_live(input, cls, seq);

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
  if (lost == 0 || chain_pending(input, cls) || !skip_safe(input, cls)) errors_++;
  if (lost > 0) lost--;
  loss_count_++;
  step(input, cls, out);
  account(out, 0);
  return out;
}

}  // namespace jx
