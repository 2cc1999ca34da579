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

void test_skip_allowed() {
  jx::ReseqModel r(4);
  r.buffer_write(0, 1, 0, 0);
  r.buffer_write(1, 1, 0, 1);
  r.buffer_write(2, 1, 0, 2);
  r.buffer_take(1, 1, 0, 1);
  r.arrive(1, 0, 1, false, true);
  r.buffer_take(2, 1, 0, 2);
  r.arrive(1, 0, 2, false, false);
  check(r.loss_possible(1, 0), "loss possible with number 0 queued");
  check(!r.skip_allowed(1, 0), "no skip while number 0 is queued");
  r.buffer_take(0, 1, 0, 0);
  check(!r.skip_allowed(1, 0), "no skip while number 0 is in delivery");
  check(seqs(r.arrive(1, 0, 0, false, false)) == std::vector<int>{0}, "number 0 in order");
  check(r.skip_allowed(1, 0), "skip of the lost number 1");
  check(seqs(r.loss_timeout(1, 0)) == std::vector<int>{2}, "skip releases number 2");
  check_eq(r.errors(), 0, "no model error");

  // With a second pair of the class holding a loss the quiet rule may skip
  jx::ReseqModel q(4);
  q.buffer_write(0, 0, 0, 0);
  q.buffer_write(1, 0, 0, 1);
  q.buffer_take(1, 0, 0, 1);
  q.arrive(0, 0, 1, false, true);
  q.arrive(2, 0, 0, false, true);
  check(q.skip_allowed(0, 0), "queued copy may be skipped with two lossy pairs");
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

}  // namespace

int main() {
  test_order_and_chain();
  test_kill_tokens();
  test_skip_allowed();
  test_anon_and_timeout();
  test_wrap();
  test_anon_per_pair();
  test_wait_excludes_chain();
  test_loss_per_pair();
  test_kill_slot();
  test_loss_timer_min();
  test_random();
  return jx_test::summary();
}
