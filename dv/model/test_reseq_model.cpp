// ============================================================================
// test_reseq_model.cpp : resequencer model self-test
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "jx_reseq_model.h"
#include "test_check.h"

namespace {

using jx_test::check;
using jx_test::check_eq;

std::vector<int> seqs(const std::vector<jx::ReseqOut>& out) {
  std::vector<int> s;
  for (const auto& r : out) s.push_back(r.token ? -1 - r.seq : r.seq);
  return s;
}

void test_order_and_chain() {
  jx::ReseqModel r(4);
  check(seqs(r.arrive(1, 0, 0, false, false)) == std::vector<int>{0}, "in order");
  check(r.arrive(1, 0, 2, false, false).empty(), "ahead held");
  check(r.arrive(1, 0, 3, false, false).empty(), "ahead held again");
  check(r.arrive(1, 1, 0, false, false).size() == 1, "other class independent");
  check_eq(r.held(), 2, "two held");
  check(seqs(r.arrive(1, 0, 1, false, false)) == std::vector<int>{1, 2, 3}, "chain");
  check_eq(r.expected(1, 0), 4, "expected after chain");
  check_eq(r.held(), 0, "nothing held");
}

// The truth of a skip: no copy of the number may be decided, queued or in
// delivery
void test_skip_safe() {
  jx::ReseqModel r(4);
  for (int s = 0; s < 4; s++) r.issue(1, 0, s);
  check(!r.skip_safe(1, 0), "no skip while number 0 is not yet written");
  for (int s = 0; s < 3; s++) {
    r.buffer_write(s, 1, 0, s);
    r.end_cycle();
  }
  r.buffer_take(1, 1, 0, 1);
  r.arrive(1, 0, 1, false, true);
  r.buffer_take(2, 1, 0, 2);
  r.arrive(1, 0, 2, false, false);
  check(r.loss_possible(1, 0), "loss possible with number 0 queued");
  check(!r.skip_safe(1, 0), "no skip while number 0 is queued");
  r.buffer_take(0, 1, 0, 0);
  check(!r.skip_safe(1, 0), "no skip while number 0 is in delivery");
  check(seqs(r.arrive(1, 0, 0, false, false)) == std::vector<int>{0}, "number 0 in order");
  check(r.skip_safe(1, 0), "skip of the lost number 1");
  check(seqs(r.loss_timeout(1, 0)) == std::vector<int>{2}, "skip releases number 2");
  check(r.live(1, 0, 3) && !r.skip_safe(1, 0), "number 3 decided and not written");
  check_eq(r.errors(), 0, "no model error");

  // A delivery that does not take the head of its VOQ is a caller error
  jx::ReseqModel q(4);
  q.buffer_write(0, 0, 0, 0);
  q.buffer_write(0, 0, 0, 1);
  check_eq(q.errors(), 1, "two writes of one input in one cycle flagged");
  q.buffer_take(0, 0, 0, 1);
  check_eq(q.errors(), 2, "delivery behind the head flagged");

  // A skip over a live number is an error of the design
  jx::ReseqModel u(4);
  u.issue(0, 0, 0);
  u.arrive(0, 0, 1, false, true);
  u.loss_timeout(0, 0);
  check_eq(u.errors(), 1, "skip over a number not yet written flagged");
}

void test_kill_tokens() {
  jx::ReseqModel r(4);
  check(seqs(r.arrive(0, 1, 0, true, false)) == std::vector<int>{-1}, "kill token in order");
  check_eq(r.expected(0, 1), 1, "token steps expected");
  check(r.arrive(0, 1, 2, true, false).empty(), "kill token ahead held");
  check(r.arrive(0, 1, 3, false, false).empty(), "cell behind token held");
  check(seqs(r.arrive(0, 1, 1, false, false)) == std::vector<int>{1, -3, 3}, "chain through token");
  check_eq(r.kill_count(), 2, "kill count");
  check_eq(r.late_count(), 0, "no late");
}

void test_anon_and_timeout() {
  jx::ReseqModel r(4);
  r.arrive(2, 0, 0, false, false);
  r.arrive(2, 0, 1, false, true);
  check_eq(r.lost_count(0), 1, "anon counted");
  check(!r.loss_possible(2, 0), "no timer without a waiting pair");
  r.arrive(2, 0, 2, false, false);
  check(r.loss_possible(2, 0), "timer may run");
  check(seqs(r.loss_timeout(2, 0)) == std::vector<int>{2}, "skip releases held");
  check_eq(r.expected(2, 0), 3, "expected after skip");
  check_eq(r.lost_count(0), 0, "lost count back to 0");
  check_eq(r.loss_count(), 1, "loss counted");

  // A late copy after a wrong skip restores the lost count
  check(r.arrive(2, 0, 1, false, false).empty(), "late discarded");
  check(r.last_arrival() == jx::ReseqArrival::kLate, "late class");
  check_eq(r.late_count(), 1, "late counted");
  check_eq(r.lost_count(0), 1, "late adds back");
  check_eq(r.errors(), 0, "no errors");
}

void test_wrap() {
  jx::ReseqModel r(2);
  for (int s = 0; s < 4095; s++) r.arrive(0, 0, s, false, false);
  check_eq(r.expected(0, 0), 4095, "near wrap");
  check(r.arrive(0, 0, 0, false, false).empty(), "0 is ahead of 4095");
  check(seqs(r.arrive(0, 0, 4095, false, false)) == std::vector<int>{4095, 0}, "chain across wrap");
  r.arrive(0, 0, 1, false, false);
  check(r.arrive(0, 0, 2049, false, false).empty() && r.last_arrival() == jx::ReseqArrival::kAhead, "ahead limit");
  check(r.arrive(0, 0, 2050, false, false).empty() && r.last_arrival() == jx::ReseqArrival::kLate, "behind limit");
}

// An anonymous token names its input, and a late copy adds back to that pair only
void test_anon_per_pair() {
  jx::ReseqModel r(4);
  check(r.arrive(1, 0, 77, false, true).empty(), "anonymous token releases nothing");
  check_eq(r.lost_count(1, 0), 1, "loss of pair (1, 0)");
  check_eq(r.lost_count(0, 0), 0, "pair (0, 0) untouched");
  check_eq(r.lost_count(1, 1), 0, "pair (1, 1) untouched");
  check_eq(r.lost_count(0), 1, "class sum");
  check_eq(r.expected(1, 0), 0, "anonymous token does not step expected");
  check_eq(r.freed_count(0), 1, "anonymous token frees its slot");

  r.arrive(1, 0, 1, false, false);
  check(r.loss_possible(1, 0), "pair (1, 0) may time out");
  check(!r.loss_possible(2, 0, true), "pair without a loss never times out");
  check(seqs(r.loss_timeout(1, 0)) == std::vector<int>{1}, "skip of number 0");
  check_eq(r.lost_count(1, 0), 0, "loss consumed");

  // Late copy of (1, 0) behind expected
  r.arrive(3, 0, 0, false, false);
  check(r.arrive(1, 0, 0, false, false).empty(), "late copy discarded");
  check_eq(r.lost_count(1, 0), 1, "late copy adds back to its pair");
  check_eq(r.lost_count(3, 0), 0, "not to another input");
  check_eq(r.lost_count(1, 1), 0, "not to another class");
  check_eq(r.freed_count(0), 2, "late copy frees its slot");
  check_eq(r.errors(), 0, "no errors");
}

// Counterexample of the pair wait: the held copy is released by the chain,
// and only the destroyed number may be skipped afterwards
void test_wait_excludes_chain() {
  for (int per_step = 0; per_step < 2; per_step++) {
    std::string mode = per_step ? "per step: " : "atomic: ";
    jx::ReseqModel r(4);
    r.set_chain_per_step(per_step != 0);
    check(r.arrive(0, 0, 1, false, false).empty(), mode + "copy 1 held");
    check(r.arrive(0, 0, 2, false, true).empty(), mode + "anonymous token of input 0");
    check_eq(r.lost_count(0, 0), 1, mode + "loss of pair (0, 0)");
    std::vector<int> got = seqs(r.arrive(0, 0, 0, false, false));
    if (per_step) {
      check(got == std::vector<int>{0}, mode + "copy 0 in order");
      check(r.chain_pending(0, 0), mode + "copy 1 pending in the chain");
      check(!r.waiting(0, 0), mode + "pending release is not a wait");
      check(!r.waiting(0, 0, true), mode + "not even with a head ahead");
      check(!r.loss_possible(0, 0, true), mode + "no timeout before the chain");
      check(seqs(r.chain_step()) == std::vector<int>{1}, mode + "chain releases copy 1");
      check(!r.chain_pending(), mode + "chain done");
      check(r.chain_step().empty(), mode + "nothing more to chain");
    } else {
      check(got == std::vector<int>{0, 1}, mode + "copy 0 and the chained copy 1");
    }
    check_eq(r.expected(0, 0), 2, mode + "expected at the destroyed number");
    check(!r.loss_possible(0, 0), mode + "no wait without a held tag or head");
    check(r.loss_possible(0, 0, true), mode + "pair (0, 0) may time out with a head ahead");
    for (int i = 1; i < 4; i++) {
      check(!r.loss_possible(i, 0, true), mode + "no other input may time out");
      check(!r.loss_possible(i, 1, true), mode + "no other class may time out");
    }
    check(!r.loss_possible(0, 1, true), mode + "not the other class of input 0");
    check(r.arrive(0, 0, 3, false, false).empty(), mode + "copy 3 held");
    check(r.loss_possible(0, 0), mode + "held copy 3 makes the pair wait");
    if (per_step) {
      check(r.loss_timeout(0, 0).empty(), mode + "timeout steps expected only");
      check(seqs(r.chain_step()) == std::vector<int>{3}, mode + "copy 3 chained after the skip");
    } else {
      check(seqs(r.loss_timeout(0, 0)) == std::vector<int>{3}, mode + "timeout releases copy 3");
    }
    check_eq(r.expected(0, 0), 4, mode + "number 2 skipped");
    check_eq(r.lost_count(0, 0), 0, mode + "loss consumed");
    check_eq(r.errors(), 0, mode + "no errors");
  }

  // A timeout while the chain is pending is an error of the design
  jx::ReseqModel r(4);
  r.set_chain_per_step(true);
  r.arrive(0, 0, 1, false, false);
  r.arrive(0, 0, 2, false, true);
  r.arrive(0, 0, 0, false, false);
  r.loss_timeout(0, 0);
  check_eq(r.errors(), 1, "timeout during a pending chain flagged");
}

// Per-pair loss: input 0 lost its copy 0, input 1 waits on a head ahead while
// its copy 0 is queued behind input 0's copy 1
void test_loss_per_pair() {
  jx::ReseqModel r(4);
  r.arrive(0, 0, 0, false, true);
  check(r.loss_possible(0, 0, true), "pair (0, 0) may time out");
  check(!r.loss_possible(1, 0, true), "pair (1, 0) never times out");
  check(r.waiting(1, 0, true), "pair (1, 0) waits all the same");
  check(r.loss_timeout(0, 0).empty(), "skip of input 0 number 0");
  check_eq(r.expected(1, 0), 0, "input 1 untouched");
  check(!r.loss_possible(1, 0, true), "still no timeout of pair (1, 0)");
  check(seqs(r.arrive(0, 0, 1, false, false)) == std::vector<int>{1}, "input 0 copy 1 in order");
  check(seqs(r.arrive(1, 0, 1, false, false)).empty(), "input 1 copy 1 held");
  check(!r.loss_possible(1, 0), "held copy without a loss");
  check(seqs(r.arrive(1, 0, 0, false, false)) == std::vector<int>{0, 1}, "input 1 copy 0 delivered, not skipped");
  check_eq(r.late_count(), 0, "nothing late");
  check_eq(r.errors(), 0, "no errors");

  // Timeout of a pair without a loss
  r.arrive(1, 0, 3, false, false);
  r.loss_timeout(1, 0);
  check_eq(r.errors(), 1, "timeout without a loss of the pair flagged");
}

// Slots: an early kill token keeps its slot until its number is reached
void test_kill_slot() {
  jx::ReseqModel r(4);
  check(r.arrive(2, 1, 1, true, false).empty(), "early kill token held");
  check_eq(r.freed_count(1), 0, "early kill token keeps its slot");
  check_eq(r.held_in_class(1), 1, "one held tag in class 1");
  check_eq(r.credits_due(1), 0, "no credit due");
  check(r.arrive(2, 1, 2, false, false).empty(), "cell behind the token held");
  check(seqs(r.arrive(2, 1, 0, false, false)) == std::vector<int>{0, -2, 2}, "chain through the token");
  check_eq(r.freed_count(1), 1, "token slot freed when reached");
  check_eq(r.released_cells(1), 2, "two cells to egress");
  check_eq(r.credits_due(1), 3, "three credits due");
  check(seqs(r.arrive(2, 1, 3, true, false)) == std::vector<int>{-4}, "in-order kill token");
  check_eq(r.freed_count(1), 2, "in-order token frees at once");
  check_eq(r.freed_count(0), 0, "other class untouched");
  check_eq(r.held_in_class(1), 0, "nothing held");

  // Per-step chain frees the token slot at its step
  jx::ReseqModel s(4);
  s.set_chain_per_step(true);
  s.arrive(0, 0, 1, true, false);
  s.arrive(0, 0, 0, false, false);
  check_eq(s.freed_count(0), 0, "token slot kept until its chain step");
  check(seqs(s.chain_step()) == std::vector<int>{-2}, "token chained");
  check_eq(s.freed_count(0), 1, "token slot freed at its step");

  // A loss skip that reaches a held token frees it
  jx::ReseqModel t(4);
  t.arrive(1, 0, 0, false, true);
  t.arrive(1, 0, 1, true, false);
  check_eq(t.freed_count(0), 1, "only the anonymous slot freed");
  check(seqs(t.loss_timeout(1, 0)) == std::vector<int>{-2}, "skip reaches the token");
  check_eq(t.freed_count(0), 2, "token slot freed by the skip");
}

// Loss timer minimum of four broadcast rounds
void test_loss_timer_min() {
  check_eq(jx::loss_timer_min(16), 128, "minimum at 16 ports");
  check_eq(jx::loss_timer_min(4), 32, "minimum at 4 ports");
  check_eq(jx::loss_timer_cycles(4096, 16), 4096, "reset value kept");
  check_eq(jx::loss_timer_cycles(0, 16), 128, "0 acts as the minimum");
  check_eq(jx::loss_timer_cycles(127, 16), 128, "just below the minimum");
  check_eq(jx::loss_timer_cycles(128, 16), 128, "at the minimum");
  check_eq(jx::loss_timer_cycles(129, 16), 129, "above the minimum");
  check_eq(jx::loss_timer_cycles(65535, 16), 65535, "largest value");
  jx::ReseqModel r(4);
  check_eq(r.loss_timer_cycles(10), 32, "model at 4 ports");
  check_eq(r.loss_timer_cycles(33), 33, "model above the minimum");
}

// Random permutations within a window always release in order
void test_random() {
  const int P = 4;
  jx::ReseqModel r(P);
  std::mt19937 rng(11);
  std::vector<int> next(P * 2, 0);
  int bad = 0;
  for (int round = 0; round < 500; round++) {
    int i = rng() % P;
    int c = rng() % 2;
    int n = 1 + rng() % 40;
    std::vector<int> s(n);
    for (int k = 0; k < n; k++) s[k] = (next[i * 2 + c] + k) & 0xFFF;
    std::shuffle(s.begin(), s.end(), rng);
    std::vector<int> got;
    for (int x : s) {
      bool kill = rng() % 10 == 0;
      for (const auto& o : r.arrive(i, c, x, kill, false)) {
        if (o.input != i || o.cls != c) bad++;
        got.push_back(o.seq);
      }
    }
    for (int k = 0; k < n; k++)
      if (k >= static_cast<int>(got.size()) || got[k] != ((next[i * 2 + c] + k) & 0xFFF)) bad++;
    next[i * 2 + c] = (next[i * 2 + c] + n) & 0xFFF;
  }
  check_eq(bad, 0, "random order");
  check_eq(r.held(), 0, "random drained");
}


// ----------------------------------------------------------------------------
// Drain rules, driven cycle by cycle
// ----------------------------------------------------------------------------
struct Write {
  int mb, input, cls, seq;
  bool anon;
};

struct Delivery {
  int mb, input, cls, seq;
  bool anon;
};

// SCs of six cycles and one broadcast per cycle over the 2P pairs. Each
// answer comes from the model's VOQ heads and is taken in the next cycle.
// As in a middle buffer, the compare in phase 0 of a delivery SC still sees
// the granted head, and its VOQ shows no head until the next one is loaded
// for phase 5. A pair that the rules permit strictly is skipped at once, the
// lowest pair first, outside phases 4 and 5 of an SC with a delivery.
class Drive {
 public:
  Drive(int ports, int timeout) : r(ports), ports_(ports) { r.set_loss_timeout(timeout); }

  jx::ReseqModel r;
  std::vector<int> skips;       // pair index class * P + input, in order
  std::vector<uint64_t> skip_cycles;
  int unsafe_permits = 0;       // cycles in which a live number was permitted
  bool skipping = true;

  void sc(const std::vector<Write>& writes = {}, const Delivery* dl = nullptr) {
    for (int phase = 0; phase < 6; phase++) {
      if (phase == 0) {
        r.sc_start();
        for (const Write& w : writes) {
          r.issue(w.input, w.cls, w.seq);
          r.buffer_write(w.mb, w.input, w.cls, w.seq, w.anon);
        }
        if (dl) {
          granted_head_ = r.heads(dl->input, dl->cls, 0)[dl->mb];
          r.buffer_take(dl->mb, dl->input, dl->cls, dl->seq);
        }
      }
      if (phase == 5 && dl) r.arrive(dl->input, dl->cls, dl->seq, false, dl->anon);
      cycle(dl != nullptr && phase >= 4, dl, phase);
    }
  }
  void write(int mb, int input, int cls, int seq, bool anon = false) { sc({{mb, input, cls, seq, anon}}); }
  void deliver(int mb, int input, int cls, int seq, bool anon = false) {
    Delivery d{mb, input, cls, seq, anon};
    sc({}, &d);
  }
  void idle(int scs) {
    for (int k = 0; k < scs; k++) sc();
  }

  // Class SCs: in each SC a copy of the filler input is written into the
  // filler buffer and delivered in order at once
  int fill_input = -1;
  int fill_mb = -1;
  void fill(int cls, int scs) {
    for (int k = 0; k < scs; k++) {
      int seq = fill_seq_[cls];
      fill_seq_[cls] = (seq + 1) & 4095;
      Delivery d{fill_mb, fill_input, cls, seq, false};
      sc({{fill_mb, fill_input, cls, seq, false}}, &d);
    }
  }
  void fill_ticks(int cls, uint64_t ticks) {
    while (r.ticks(cls) < ticks) fill(cls, 1);
  }
  int skip_count(int input, int cls) const {
    int n = 0;
    for (int p : skips) n += p == cls * ports_ + input ? 1 : 0;
    return n;
  }

 private:
  void cycle(bool hold, const Delivery* dl, int phase) {
    if (have_prev_) r.head_report(prev_input_, prev_cls_, prev_exp_, prev_);
    for (int p = 0; p < 2 * ports_; p++) {
      int i = p % ports_;
      int c = p / ports_;
      if (r.skip_permitted(i, c, false) && !r.skip_safe(i, c)) unsafe_permits++;
    }
    for (int p = 0; p < 2 * ports_ && skipping && !hold; p++) {
      int i = p % ports_;
      int c = p / ports_;
      if (!r.skip_permitted(i, c, true)) continue;
      skips.push_back(p);
      skip_cycles.push_back(r.cycle());
      r.loss_timeout(i, c);
      break;
    }
    // The answer carries the ages of this cycle, before the clocks move on
    prev_input_ = bc_ % ports_;
    prev_cls_ = bc_ / ports_;
    prev_exp_ = r.expected(prev_input_, prev_cls_);
    prev_ = r.heads(prev_input_, prev_cls_, prev_exp_);
    if (dl && dl->cls == prev_cls_ && phase <= 4) {
      jx::HeadReport& h = prev_[dl->mb];
      h = jx::HeadReport();
      if (phase == 0 && granted_head_.known) {
        int d = (dl->seq - prev_exp_) & 4095;
        h = granted_head_;
        h.ahead = dl->input == prev_input_ && d >= 1 && d < 2048;
      }
    }
    r.end_cycle();
    have_prev_ = true;
    bc_ = (bc_ + 1) % (2 * ports_);
  }

  int ports_;
  int bc_ = 0;
  bool have_prev_ = false;
  int prev_input_ = 0;
  int prev_cls_ = 0;
  int prev_exp_ = 0;
  std::vector<jx::HeadReport> prev_;
  jx::HeadReport granted_head_;
  int fill_seq_[2] = {0, 0};
};

void test_no_later() {
  using jx::no_later;
  using jx::Stamp;
  check(no_later(Stamp{10, 0}, Stamp{10, 0}), "same SC");
  check(no_later(Stamp{10, 1}, Stamp{11, 0}), "earlier, ages one apart");
  check(!no_later(Stamp{11, 0}, Stamp{10, 1}), "later, ages one apart");
  check(no_later(Stamp{0xFFFFE, 1}, Stamp{3, 0}), "across the stamp wrap");
  check(!no_later(Stamp{3, 0}, Stamp{0xFFFFE, 1}), "across the stamp wrap, reversed");
  check(no_later(Stamp{10, 3}, Stamp{11, 2}), "age 3 against age 2 by the stamps");
  check(!no_later(Stamp{11, 3}, Stamp{10, 2}), "age 3 against age 2, later by the stamps");
  check(no_later(Stamp{10, 14}, Stamp{11, 14}), "both age 14 by the stamps");
  check(no_later(Stamp{10, 13}, Stamp{11, 14}), "ages 13 and 14 by the stamps");
  check(no_later(Stamp{500, 5}, Stamp{400, 3}), "two epochs older, whatever the stamps");
  check(!no_later(Stamp{400, 3}, Stamp{500, 5}), "two epochs younger is not known");
  check(!no_later(Stamp{0, 0}, Stamp{10, 2}), "younger by the ages, earlier stamp");
  check(no_later(Stamp{500, 15}, Stamp{400, 13}), "age 15 before age 13");
  check(no_later(Stamp{500, 15}, Stamp{400, 0}), "age 15 before age 0");
  check(!no_later(Stamp{400, 15}, Stamp{500, 14}), "age 15 against age 14 unknown");
  check(!no_later(Stamp{400, 14}, Stamp{500, 15}), "age 14 against age 15 unknown");
  check(!no_later(Stamp{400, 15}, Stamp{500, 15}), "both age 15 unknown");
  check(!no_later(Stamp{400, 1}, Stamp{500, 15}), "younger against age 15 unknown");
}

// One SC of six cycles, or of three when fast, which still takes its tick,
// with a copy of each class in classes written, input and buffer 0 for class
// 0 and 1 for class 1, and taken in order at once. The count, pulse and tick
// count of every phase are kept.
struct ClockSc {
  uint32_t stamp[2] = {0, 0};
  uint32_t count[6][2] = {};
  bool pulse[6][2] = {};
  uint64_t ticks[6][2] = {};
  bool tick_now[6][2] = {};
};

ClockSc clock_sc(jx::ReseqModel& r, int classes, bool fast = false) {
  ClockSc t;
  r.sc_start();
  for (int c = 0; c < 2; c++) {
    if (!((classes >> c) & 1)) continue;
    int seq = r.expected(c, c);
    r.issue(c, c, seq);
    t.stamp[c] = r.buffer_write(c, c, c, seq);
    r.buffer_take(c, c, c, seq);
    r.arrive(c, c, seq, false, false);
  }
  for (int phase = 0; phase < (fast ? 3 : 6); phase++) {
    for (int c = 0; c < 2; c++) {
      t.count[phase][c] = r.order_count(c);
      t.pulse[phase][c] = r.order_tick(c);
      t.ticks[phase][c] = r.ticks(c);
      t.tick_now[phase][c] = r.age_tick(c);
    }
    r.end_cycle();
  }
  return t;
}

// Fast class SCs of class cls until its count is at value
void clock_to(jx::ReseqModel& r, int cls, uint32_t value) {
  while (r.order_count(cls) != value) clock_sc(r, 1 << cls, true);
}

void test_class_clock() {
  jx::ReseqModel r(4);
  check_eq(r.order_count(0) + r.order_count(1), 0u, "counts 0 after reset");

  // A class SC steps its count in phase 1, seen from phase 2
  ClockSc t = clock_sc(r, 1);
  check_eq(t.stamp[0], 1u, "the first copy of class 0 takes stamp 1");
  check(t.count[0][0] == 0 && t.count[1][0] == 0, "old count in phases 0 and 1");
  check(t.count[2][0] == 1 && t.count[5][0] == 1, "new count from phase 2");
  check(t.count[5][1] == 0, "class 1 count unchanged");
  bool pulse = false;
  for (int p = 0; p < 6; p++) pulse = pulse || t.pulse[p][0] || t.pulse[p][1];
  check(!pulse, "no tick pulse inside an epoch");

  // SCs without a copy of a class leave its count
  t = clock_sc(r, 0);
  check(t.count[5][0] == 1 && t.count[5][1] == 0, "an SC without copies steps nothing");
  t = clock_sc(r, 2);
  check(t.stamp[1] == 1 && t.count[5][0] == 1 && t.count[5][1] == 1, "a class 1 SC steps class 1 only");

  // The step to 0x20000 is the first class SC of epoch 1
  clock_to(r, 0, 0x1FFFF);
  check_eq(r.ticks(0), 0, "no tick before the count reaches 0x20000");
  t = clock_sc(r, 3);
  check_eq(t.stamp[0], 0x20000u, "stamp 0x20000");
  check(!t.pulse[1][0] && t.pulse[2][0] && !t.pulse[3][0], "tick pulse in phase 2 only");
  check(t.ticks[2][0] == 0 && t.ticks[3][0] == 1, "ages take the tick in phase 3");
  check(!t.tick_now[2][0] && t.tick_now[3][0] && !t.tick_now[4][0], "the tick is taken in phase 3 only");
  check(!t.pulse[2][1] && t.ticks[5][1] == 0, "class 1 does not tick");
  check_eq(r.age_since(0, 0), 1, "a copy of epoch 0 is at age 1");
  check_eq(r.age_since(0, 1), 0, "a copy of the ticking SC is at age 0");

  // An epoch is 2^17 class SCs, and the 20-bit count wraps to a tick
  clock_to(r, 0, 0x7FFFF);
  check_eq(r.ticks(0), 3, "a tick every 2^17 class SCs");
  check_eq(r.age_since(0, 0), 3, "age 3 after three ticks");
  clock_to(r, 0, 0xFFFFF);
  t = clock_sc(r, 1);
  check(t.stamp[0] == 0 && t.pulse[2][0], "the step to 0 after 0xfffff ticks");
  check_eq(r.ticks(0), 8, "eight ticks in a stamp period");
  clock_to(r, 0, 0xE0000);
  check_eq(r.age_since(0, 0), 15, "age 15 after fifteen ticks");
  clock_to(r, 0, 0);
  check_eq(r.age_since(0, 0), 15, "age saturates at 15");
  check_eq(r.age_since(0, 2), 14, "age 14 below the top");
  check_eq(r.ticks(1), 0, "class 1 has not ticked");
  check_eq(r.order_count(1), 2u, "class 1 stepped only in its own two SCs");
  check_eq(r.errors(), 0, "no model error");
}

// All copies of one class SC carry one stamp, and the next class SC of the
// class carries the next, whatever SCs lie between
void test_class_stamps() {
  jx::ReseqModel r(4);
  r.sc_start();
  uint32_t s0 = r.buffer_write(0, 0, 0, 0);
  uint32_t s1 = r.buffer_write(1, 1, 0, 0);
  uint32_t s2 = r.buffer_write(2, 2, 0, 0);
  uint32_t t0 = r.buffer_write(3, 3, 1, 0);
  check(s0 == 1 && s1 == 1 && s2 == 1, "one stamp for the copies of one class SC");
  check_eq(t0, 1u, "class 1 has a count of its own");
  for (int k = 0; k < 6; k++) r.end_cycle();
  for (int sc = 0; sc < 5; sc++) {
    r.sc_start();
    if (sc == 2) r.buffer_write(3, 3, 1, 1);
    for (int k = 0; k < 6; k++) r.end_cycle();
  }
  r.sc_start();
  uint32_t s3 = r.buffer_write(1, 0, 0, 1);
  check_eq(s3, 2u, "the next class SC takes the next stamp");
  std::vector<jx::HeadReport> h = r.heads(0, 0, 0);
  check(h[0].known && h[1].known && h[2].known && !h[3].known, "heads of class 0 known");
  check(h[1].head.stamp == 1 && h[1].head.age == 0, "head of buffer 1 keeps its stamp");
  check_eq(r.errors(), 0, "no model error");
}

// One lossy pair whose later copy is at a head drains once the buffer in
// front of its missing copy has filed it
void test_drain_single() {
  Drive d(4, 0);
  d.write(0, 1, 0, 0);
  d.write(1, 1, 0, 1, true);
  d.write(2, 1, 0, 2);
  d.deliver(1, 1, 0, 1, true);
  d.idle(20);
  check_eq(d.skip_count(1, 0), 0, "no skip while number 0 is queued");
  check(!d.r.drained(1, 0, false), "buffer 0 is not clear");
  d.deliver(0, 1, 0, 0);
  d.idle(20);
  check_eq(d.skip_count(1, 0), 1, "number 1 skipped after number 0 was filed");
  d.deliver(2, 1, 0, 2);
  check_eq(d.r.expected(1, 0), 3, "number 2 in order after the skip");
  check_eq(d.unsafe_permits, 0, "no unsafe permit");
  check_eq(d.r.errors(), 0, "no model error");
}

// D-3 layout: B0* in buffer 0, B1 then A0 in buffer 1, A1* in buffer 2 and
// A2 in buffer 3. B owns the oldest head and skips first, A0 is never
// stepped over, and A skips its own number 1 once A0 has been filed.
uint64_t run_cross(bool trickle, int* trickle_copies) {
  Drive d(4, 0);
  const int a = 0;
  const int b = 1;
  const int c = 2;
  d.write(0, b, 0, 0, true);
  d.write(1, b, 0, 1);
  d.write(1, a, 0, 0);
  d.write(2, a, 0, 1, true);
  d.write(3, a, 0, 2);
  d.deliver(0, b, 0, 0, true);
  d.deliver(2, a, 0, 1, true);

  // Input 2 sends an in-order copy to buffer 0 or 2 every third SC, and
  // each leaves two SCs after its write
  int sent = 0;
  uint64_t b_skip = 0;
  for (int k = 0; k < 120 && b_skip == 0; k++) {
    if (trickle && k % 3 == 0) {
      d.write((sent % 2) * 2, c, 0, sent);
    } else if (trickle && k % 3 == 2) {
      d.deliver((sent % 2) * 2, c, 0, sent);
      sent++;
    } else {
      d.idle(1);
    }
    if (d.skip_count(b, 0) > 0) b_skip = d.skip_cycles[0];
  }
  check(b_skip != 0, std::string(trickle ? "trickle: " : "") + "B skips");
  check(d.skips.size() == 1 && d.skips[0] == b, "B skips first and alone");
  check(d.r.live(a, 0, 0), "A0 still queued");
  d.deliver(1, b, 0, 1);
  d.deliver(1, a, 0, 0);
  d.idle(30);
  check_eq(d.skip_count(a, 0), 1, "A skips number 1 after A0 was filed");
  d.deliver(3, a, 0, 2);
  check_eq(d.r.expected(a, 0), 3, "A in order after its skip");
  check_eq(d.r.late_count(), 0, "nothing late");
  check_eq(d.unsafe_permits, 0, "no unsafe permit");
  check_eq(d.r.errors(), 0, "no model error");
  if (trickle_copies) *trickle_copies = sent;
  return b_skip;
}

void test_cross_block() {
  uint64_t plain = run_cross(false, nullptr);
  int sent = 0;
  uint64_t trickled = run_cross(true, &sent);
  check(sent > 0, "trickle copies sent before the skip");
  check(trickled <= plain + 2 * 2 * 4 + 12, "the trickle puts the skip off by at most a broadcast round and an SC: " +
                                                std::to_string(trickled) + " against " + std::to_string(plain));
}

// The filing that empties A's snapshot of buffer 1 is B's anonymous token,
// which starts a new drain. The design may judge A's buffers in that cycle
// against the snapshot before the start, so A is drained loosely, but not
// strictly while C0*, written after A's drain started and not ordered by
// its stamp, is in front.
void test_start_on_filing() {
  Drive d(4, 0);
  d.skipping = false;
  const int a = 0;
  const int b = 1;
  const int c = 2;
  d.write(0, a, 0, 0, true);
  d.write(1, b, 0, 0, true);
  d.write(3, a, 0, 1);
  d.write(2, b, 0, 1);
  d.deliver(0, a, 0, 0, true);
  d.deliver(2, b, 0, 1);
  d.idle(10);
  d.write(1, c, 0, 0, true);
  d.idle(20);
  check(!d.r.drained(a, 0, false), "A waits for B0* in buffer 1");
  d.deliver(1, b, 0, 0, true);
  check(d.r.drained(a, 0, false), "A drained loosely on its earlier snapshot");
  check(!d.r.drained(a, 0, true), "A not drained strictly with C0* in the new snapshot");
  d.idle(20);
  check(d.r.skip_permitted(a, 0, false), "A's skip permitted loosely");
  check(!d.r.skip_permitted(a, 0, true), "A's skip not permitted strictly");
  check_eq(d.unsafe_permits, 0, "no unsafe permit");
}

// A pair that steps with a counted loss and held tags may start a drain in
// the design while its chain is released. A has lost A0* and holds A1, never
// seen at a head, so only snapshots clear its buffers, and Z0 holds buffer
// 2 for it. C holds C1 and has lost C2*, which starts the last drain that
// the model sees. W is written after it, and C0 is filed, which the design
// may follow with a drain that snapshots W for A. Once Z0 is filed, A is
// drained loosely, and strictly only once W is filed.
void test_chain_start() {
  Drive d(4, 0);
  d.skipping = false;
  const int a = 0;
  const int c = 1;
  const int w = 2;
  const int z = 3;
  d.write(2, z, 0, 0);
  d.write(1, c, 0, 0);
  d.write(0, a, 0, 0, true);
  d.write(0, c, 0, 1);
  d.write(0, c, 0, 2, true);
  d.deliver(0, a, 0, 0, true);
  Delivery a1{3, a, 0, 1, false};
  d.sc({{3, a, 0, 1, false}}, &a1);
  d.deliver(0, c, 0, 1);
  d.deliver(0, c, 0, 2, true);
  d.idle(20);
  jx::Stamp ev;
  check(!d.r.evidence_copy(a, 0, &ev), "chain start: A has no evidence copy");
  check(d.r.evidence(a, 0) && !d.r.drained(a, 0, false), "chain start: Z0 holds buffer 2 for A");
  d.write(3, w, 0, 0);
  d.deliver(1, c, 0, 0);
  d.idle(20);
  d.deliver(2, z, 0, 0);
  d.idle(20);
  check(d.r.drained(a, 0, false), "chain start: A drained loosely");
  check(!d.r.drained(a, 0, true), "chain start: not strictly with W queued");
  d.deliver(3, w, 0, 0);
  d.idle(20);
  check(d.r.drained(a, 0, true), "chain start: strictly once W is filed");
  check_eq(d.unsafe_permits, 0, "chain start: no unsafe permit");
  check_eq(d.r.errors(), 0, "chain start: no model error");
}

// Two lossy pairs that both wait and the old quiet rule: A0 stays queued
// behind B's head, so no skip of A is permitted however long the class is
// quiet
void test_no_quiet_skip() {
  Drive d(4, 0);
  d.write(0, 1, 0, 0);
  d.write(0, 0, 0, 0);
  d.write(1, 0, 0, 1, true);
  d.write(2, 0, 0, 2);
  d.write(3, 1, 0, 1, true);
  d.deliver(1, 0, 0, 1, true);
  d.deliver(3, 1, 0, 1, true);
  d.idle(400);
  check_eq(d.skip_count(0, 0), 0, "no skip of A with A0 queued");
  check_eq(d.skip_count(1, 0), 0, "no skip of B with B0 at a head");
  check_eq(d.unsafe_permits, 0, "no unsafe permit");
}

// A report read before a step of its pair is dropped: A1 was ahead of 0 and
// is in order once A0 has been filed
void test_stale_report() {
  Drive d(4, 0);
  d.skipping = false;
  d.write(0, 0, 0, 0);
  d.write(1, 0, 0, 1);
  d.write(2, 0, 0, 2, true);
  d.write(3, 0, 0, 3);
  d.deliver(2, 0, 0, 2, true);
  d.deliver(3, 0, 0, 3);
  d.idle(10);
  d.deliver(0, 0, 0, 0);
  std::vector<jx::HeadReport> stale = d.r.heads(0, 0, 0);
  check(stale[1].ahead, "the report for number 0 shows A1 ahead");
  d.r.head_report(0, 0, 0, stale);
  d.idle(40);
  check(!d.r.drained(0, 0, false), "A1 is queued, so A is not drained");
  check_eq(d.unsafe_permits, 0, "no unsafe permit");
}

// The order is known within the epoch window. E1: both heads of a cross
// block come up at age 15, so the class stays stuck, while at age 14 their
// stamps still order them and B skips first. Input 4 writes the class SCs
// that age them, each copy into buffer 4 and delivered at once.
void test_epoch_stuck() {
  const int a = 0;
  const int b = 1;
  const int e = 2;
  const int f = 3;
  for (int ticks = 14; ticks <= 15; ticks++) {
    std::string tag = "E1 at age " + std::to_string(ticks) + ": ";
    Drive d(5, 0);
    d.fill_input = 4;
    d.fill_mb = 4;
    d.write(0, b, 0, 0, true);
    d.write(1, e, 0, 0);
    d.write(1, b, 0, 1);
    d.write(1, a, 0, 0);
    d.write(2, a, 0, 1, true);
    d.write(3, f, 0, 0);
    d.write(3, a, 0, 2);
    d.deliver(0, b, 0, 0, true);
    d.deliver(2, a, 0, 1, true);
    d.fill_ticks(0, static_cast<uint64_t>(ticks));
    d.deliver(1, e, 0, 0);
    d.deliver(3, f, 0, 0);
    d.idle(2000);
    if (ticks == 15) {
      check_eq(static_cast<long>(d.skips.size()), 0, tag + "stuck with both heads at age 15");
      check(d.r.evidence(a, 0) && d.r.evidence(b, 0), tag + "both pairs wait");
    } else {
      check(d.skips.size() == 1 && d.skips[0] == b, tag + "B skips first on the stamps");
      d.deliver(1, b, 0, 1);
      d.deliver(1, a, 0, 0);
      d.idle(40);
      check_eq(d.skip_count(a, 0), 1, tag + "A follows once A0 is filed");
    }
    check_eq(d.unsafe_permits, 0, tag + "no unsafe permit");
    check_eq(d.r.errors(), 0, tag + "no model error");
  }
}

// E2: A's evidence A1 was written after E0 and F0, which hold buffers 1 and
// 2. B1 is written behind E0 after the last tick and F1 behind F0 after an
// earlier one. B1 comes up at age 0, which the ages order against the old
// evidence. F1 comes up at age 2 against age 3, which the stamps order, at
// 13 against 15, which the ages order, or at 14 against 15, which stays
// unknown, and then A skips only once F1 is filed. Input 4 writes the class
// SCs, as in E1.
void test_epoch_window() {
  const int a = 0;
  const int b = 1;
  const int e = 2;
  const int f = 3;
  struct Window {
    int ticks;
    int f1_tick;
    bool f1_holds;
  };
  for (const Window& w : {Window{3, 1, false}, Window{15, 1, true}, Window{15, 2, false}}) {
    std::string tag = "E2 with F1 at age " + std::to_string(w.ticks - w.f1_tick) + " against " +
                      std::to_string(w.ticks) + ": ";
    Drive d(5, 0);
    d.fill_input = 4;
    d.fill_mb = 4;
    d.write(1, e, 0, 0);
    d.write(2, f, 0, 0);
    d.write(0, a, 0, 0, true);
    d.write(3, a, 0, 1);
    d.deliver(0, a, 0, 0, true);
    d.idle(50);
    check(!d.r.drained(a, 0, false), tag + "A waits for buffers 1 and 2");
    d.fill_ticks(0, static_cast<uint64_t>(w.f1_tick));
    d.idle(10);
    d.write(2, f, 0, 1);
    d.fill_ticks(0, static_cast<uint64_t>(w.ticks));
    d.idle(10);
    d.write(0, b, 0, 0, true);
    d.write(1, b, 0, 1);
    d.write(0, b, 0, 2);
    d.deliver(0, b, 0, 0, true);
    d.deliver(0, b, 0, 2);
    d.idle(10);
    check_eq(static_cast<long>(d.skips.size()), 0, tag + "no skip while E0 and F0 are in front");
    d.deliver(1, e, 0, 0);
    d.deliver(2, f, 0, 0);
    d.idle(40);
    if (w.f1_holds) {
      check_eq(static_cast<long>(d.skips.size()), 0, tag + "no skip with F1 in front");
      d.deliver(2, f, 0, 1);
      d.idle(40);
    } else {
      check(d.r.queued(f, 0, 1), tag + "F1 still queued");
    }
    check(d.skips.size() == 1 && d.skips[0] == a, tag + "A skips on the order against B1 and F1");
    if (!w.f1_holds) d.deliver(2, f, 0, 1);
    d.deliver(3, a, 0, 1);
    d.idle(40);
    check_eq(d.skip_count(b, 0), 1, tag + "B follows");
    check_eq(d.unsafe_permits, 0, tag + "no unsafe permit");
    check_eq(d.r.errors(), 0, tag + "no model error");
  }
}

// A stall of more than fifteen epochs of SCs in which no copy of the class
// is written or filed ages nothing. B has its evidence B1 before the stall,
// and E0 holds buffer 3 in front of A2 through it. A2 then comes up written
// after B1, so B skips first with A0 still queued, and A follows once A0 is
// filed.
void test_stall() {
  const int a = 0;
  const int b = 1;
  const int e = 2;
  Drive d(4, 0);
  d.write(0, b, 0, 0, true);
  d.write(3, e, 0, 0);
  d.write(1, b, 0, 1);
  d.write(1, a, 0, 0);
  d.write(2, a, 0, 1, true);
  d.write(3, a, 0, 2);
  d.deliver(2, a, 0, 1, true);
  d.deliver(0, b, 0, 0, true);
  d.idle(100);
  jx::Stamp ev;
  check(d.r.evidence_copy(b, 0, &ev) && ev.stamp == 3 && ev.age == 0, "stall: B1 is B's evidence");
  check(d.skips.empty(), "stall: no skip while E0 holds buffer 3");
  d.idle(15 * 131072 + 1000);
  check(d.skips.empty(), "stall: no skip in the stall");
  check(d.r.evidence_copy(b, 0, &ev) && ev.stamp == 3 && ev.age == 0, "stall: B's evidence has not aged");
  check(d.r.order_count(0) == 6 && d.r.ticks(0) == 0, "stall: six class SCs and no tick");
  d.deliver(3, e, 0, 0);
  d.idle(20);
  check(d.skips.size() == 1 && d.skips[0] == b, "stall: B skips first");
  check(d.r.queued(a, 0, 0), "stall: A0 still queued");
  d.deliver(1, b, 0, 1);
  d.deliver(1, a, 0, 0);
  d.idle(20);
  check_eq(d.skip_count(a, 0), 1, "stall: A skips once A0 is filed");
  d.deliver(3, a, 0, 2);
  check_eq(d.r.expected(a, 0), 3, "stall: A in order after its skip");
  check_eq(d.r.late_count(), 0, "stall: nothing late");
  check_eq(d.unsafe_permits, 0, "stall: no unsafe permit");
  check_eq(d.r.errors(), 0, "stall: no model error");
}

// Ticks of class 0 leave the ages of class 1. L (class 1) and K (class 0)
// each lost their copy 0 and hold their copy 1 as evidence, and the
// in-order copies Y0 and G0, written before, hold buffer 1. After two
// class 0 ticks the evidence of K is at age 2 and that of L at age 0, so
// Y0 still holds buffer 1 for L, which a stepped age would clear.
void test_class_ticks() {
  const int k = 0;
  const int y = 1;
  Drive d(5, 0);
  d.fill_input = 4;
  d.fill_mb = 4;
  d.write(1, y, 1, 0);
  d.write(1, y, 0, 0);
  d.write(0, k, 1, 0, true);
  d.write(0, k, 0, 0, true);
  d.write(2, k, 1, 1);
  d.write(2, k, 0, 1);
  d.deliver(0, k, 1, 0, true);
  d.deliver(0, k, 0, 0, true);
  d.idle(20);
  d.deliver(2, k, 1, 1);
  d.deliver(2, k, 0, 1);
  d.idle(20);
  jx::Stamp ev_l;
  jx::Stamp ev_k;
  check(d.r.evidence_copy(k, 1, &ev_l) && ev_l.age == 0, "class ticks: L holds its evidence");
  check(d.r.evidence_copy(k, 0, &ev_k) && ev_k.age == 0, "class ticks: K holds its evidence");
  d.fill_ticks(0, 2);
  d.idle(20);
  check(d.r.evidence_copy(k, 1, &ev_l) && ev_l.age == 0, "class ticks: L's evidence stays at age 0");
  check(d.r.evidence_copy(k, 0, &ev_k) && ev_k.age == 2, "class ticks: K's evidence at age 2");
  check(d.r.ticks(1) == 0 && d.r.order_count(1) == 3, "class ticks: class 1 has not moved");
  check(d.skips.empty(), "class ticks: no skip while Y0 and G0 hold buffer 1");
  d.deliver(1, y, 1, 0);
  d.idle(20);
  check(d.skips.size() == 1 && d.skips[0] == 1 * 5 + k, "class ticks: L skips once Y0 is filed");
  d.deliver(1, y, 0, 0);
  d.idle(20);
  check_eq(d.skip_count(k, 0), 1, "class ticks: K skips once G0 is filed");
  check_eq(d.unsafe_permits, 0, "class ticks: no unsafe permit");
  check_eq(d.r.errors(), 0, "class ticks: no model error");
}

// Flags of buffer m in the drain state of a pair
std::string buffer_flags(const jx::ReseqModel& r, int input, int cls, int m) {
  std::string s = r.drain_state(input, cls);
  std::string key = " " + std::to_string(m) + ":";
  std::size_t at = s.find(key, s.find(" buffers"));
  if (at == std::string::npos) return "?";
  at += key.size();
  return s.substr(at, s.find(' ', at) - at);
}

// The report of the cycle after a delivery start answers a compare with the
// granted head. A later copy of the broadcast pair there clears its buffer
// and may become the evidence, but the head sets no flag for another pair.
void test_granted_report() {
  // P0* is lost and P2 held. P1 is granted from buffer 1 behind Z0, with Y0
  // behind it, and the report after its start is the only one showing it.
  {
    jx::ReseqModel r(4);
    r.set_loss_timeout(0);
    const int p = 0;
    const int y = 1;
    const int z = 2;
    auto write = [&r](int mb, int input, int seq, bool anon) {
      r.sc_start();
      uint32_t stamp = r.buffer_write(mb, input, 0, seq, anon);
      r.end_cycle();
      return stamp;
    };
    write(0, p, 0, true);
    write(1, z, 0, false);
    uint32_t s1 = write(1, p, 1, false);
    write(1, y, 0, false);
    write(2, p, 2, false);
    for (int k = 0; k < 20; k++) r.end_cycle();
    r.buffer_take(0, p, 0, 0);
    r.arrive(p, 0, 0, false, true);
    r.end_cycle();
    r.buffer_take(2, p, 0, 2);
    r.arrive(p, 0, 2, false, false);
    r.end_cycle();
    r.buffer_take(1, z, 0, 0);
    r.arrive(z, 0, 0, false, false);
    r.end_cycle();
    check(!r.drained(p, 0, false), "granted: P waits for buffer 1");
    r.buffer_take(1, p, 0, 1);
    r.end_cycle();
    std::vector<jx::HeadReport> rep(4);
    rep[1].ahead = true;
    rep[1].known = true;
    rep[1].head = {s1, 0};
    r.head_report(p, 0, 0, rep);
    r.end_cycle();
    check(buffer_flags(r, p, 0, 1).find('o') != std::string::npos, "granted: buffer 1 seen for P");
    check(r.drain_state(p, 0).find(" ev " + std::to_string(s1) + "@0 ") != std::string::npos,
          "granted: P1 is the evidence");
    check(r.drained(p, 0, true), "granted: P drained with Y0 queued");
    for (int k = 0; k < 40; k++) r.end_cycle();
    check(r.skip_permitted(p, 0, true) && r.skip_safe(p, 0), "granted: P may skip its number 0");
    check(r.queued(y, 0, 0), "granted: Y0 still queued");
    check_eq(r.errors(), 0, "granted: no model error");
  }

  // J1 is ahead for J, which has no loss, and is granted from buffer 1 with
  // A0 behind it. The report after the start leaves buffer 1 closed for A.
  {
    jx::ReseqModel r(4);
    r.set_loss_timeout(0);
    const int j = 2;
    const int a = 3;
    uint32_t s1 = 0;
    const Write writes[] = {{0, j, 0, 0, false}, {1, j, 0, 1, false}, {1, a, 0, 0, false},
                            {2, a, 0, 1, true},  {3, a, 0, 2, false}};
    for (const Write& w : writes) {
      r.sc_start();
      uint32_t stamp = r.buffer_write(w.mb, w.input, w.cls, w.seq, w.anon);
      if (w.input == j && w.seq == 1) s1 = stamp;
      r.end_cycle();
    }
    for (int k = 0; k < 20; k++) r.end_cycle();
    r.buffer_take(2, a, 0, 1);
    r.arrive(a, 0, 1, false, true);
    r.end_cycle();
    r.buffer_take(3, a, 0, 2);
    r.arrive(a, 0, 2, false, false);
    r.end_cycle();
    r.buffer_take(1, j, 0, 1);
    r.end_cycle();
    std::vector<jx::HeadReport> rep(4);
    rep[1].ahead = true;
    rep[1].known = true;
    rep[1].head = {s1, 0};
    r.head_report(j, 0, 0, rep);
    r.end_cycle();
    check(buffer_flags(r, a, 0, 1).find('x') == std::string::npos, "granted other: no flag for J after the start");
    r.head_report(j, 0, 0, rep);
    r.end_cycle();
    check(buffer_flags(r, a, 0, 1).find('x') != std::string::npos, "granted other: a later report sets the flag");
    check(!r.drained(a, 0, false), "granted other: A waits for J0 in buffer 0");
    check_eq(r.errors(), 0, "granted other: no model error");
  }
}

}  // namespace

int main() {
  test_order_and_chain();
  test_kill_tokens();
  test_skip_safe();
  test_anon_and_timeout();
  test_wrap();
  test_anon_per_pair();
  test_wait_excludes_chain();
  test_loss_per_pair();
  test_kill_slot();
  test_loss_timer_min();
  test_random();
  test_no_later();
  test_class_clock();
  test_class_stamps();
  test_drain_single();
  test_cross_block();
  test_no_quiet_skip();
  test_start_on_filing();
  test_chain_start();
  test_stale_report();
  test_granted_report();
  test_epoch_stuck();
  test_epoch_window();
  test_stall();
  test_class_ticks();
  return jx_test::summary();
}
