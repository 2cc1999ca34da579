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
  test_anon_and_timeout();
  test_wrap();
  test_random();
  return jx_test::summary();
}
