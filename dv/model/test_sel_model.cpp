// ============================================================================
// test_sel_model.cpp : copy selector model self-test
// ============================================================================

#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "jx_sel_model.h"
#include "test_check.h"

namespace {

using jx_test::check;
using jx_test::check_eq;

const int H = jx::kClassHigh;
const int L = jx::kClassLow;

// Per-input fallback
void test_fallback() {
  jx::SelectorModel s(16);
  s.enqueue(0, H, 10);
  s.enqueue(1, H, 10);
  s.enqueue(1, H, 6);
  jx::SelDecision d = s.decide(false, 0);
  check_eq(d.total, 16, "fallback total");
  check(d.valid[0] && d.fcn[0] == 10, "fallback input 0 at 10");
  check(d.valid[1] && d.fcn[1] == 6, "fallback input 1 at 6");
  check_eq(d.offset[1], 10, "fallback offset");
  check_eq(s.rotation_ptr(10, H), 1, "fallback level 10 pointer");
  check_eq(s.rotation_ptr(6, H), 2 % 16, "fallback level 6 pointer");
  check_eq(s.alloc_ptr(), 0, "fallback pointer wraps to 0");
}

// Class tie-break and rotation inside a level
void test_class_and_rotation() {
  jx::SelectorModel s(4);
  s.enqueue(0, L, 1);
  s.enqueue(1, H, 1);
  s.enqueue(2, H, 1);
  s.enqueue(3, L, 1);
  s.enqueue(3, H, 1);
  jx::SelDecision d = s.decide(false, 0);
  std::vector<int> want = {1, 2, 3, 0};
  check(d.order == want, "class order high before low");
  check_eq(d.cls[3], H, "high queue preferred at one input");
  check_eq(d.cls[0], L, "low candidate selected");
  check_eq(s.rotation_ptr(1, H), 0, "level 1 high pointer past input 3");
  check_eq(s.rotation_ptr(1, L), 1, "level 1 low pointer past input 0");

  // Rotation now starts at input 0 for high
  s.enqueue(1, H, 2);
  s.enqueue(2, H, 2);
  s.enqueue(3, H, 2);
  s.decide(false, 0);
  check_eq(s.rotation_ptr(2, H), 3, "level 2 pointer past input 2");
  check_eq(s.queue_count(3, H, 2), 1, "input 3 left over");
  s.enqueue(2, H, 2);
  jx::SelDecision d2 = s.decide(false, 0);
  std::vector<int> want2 = {3, 2};
  check(d2.order == want2, "rotation from pointer 3");
}

// Availability, reservation skip and wrap
void test_reservation() {
  jx::SelectorModel s(4);
  s.set_mb_count(1, 127);
  s.set_mb_count(2, 126);
  s.enqueue(0, H, 3);
  jx::SelDecision d = s.decide(false, 0);
  check_eq(d.avail, 0xD, "buffer at 127 unavailable");
  check_eq(d.capacity, 3, "capacity");
  std::vector<int> want = {0, 2, 3};
  check(d.reserved == want, "reservation skips buffer 1");
  check_eq(s.mb_count(2), 127, "reserved count");
  check_eq(s.alloc_ptr(), 0, "pointer past buffer 3");

  // Now 1 and 2 are full, pointer 0
  s.enqueue(1, H, 3);
  jx::SelDecision d2 = s.decide(false, 0);
  check(!d2.valid[1], "FCN 3 does not fit capacity 2");
  s.enqueue(1, H, 2);
  jx::SelDecision d3 = s.decide(false, 0);
  std::vector<int> want3 = {0, 3};
  check(d3.valid[1] && d3.fcn[1] == 2, "input falls back to FCN 2");
  check(d3.reserved == want3, "reservation of two");
  s.release(1);
  s.release(2);
  check_eq(s.mb_count(1), 126, "release");
}

// Extra pointer step after every fourth decision, sized by the LFSR, at 4
// and 16 buffers. From reset the low two bits of the LFSR give steps 1, 0,
// 0, 0, 2 and the low four bits 1, 0, 8, 12, 14, 7.
void test_extra_step() {
  jx::SelectorModel s(4);
  for (int n = 0; n < 3; n++) s.decide(false, 0);
  check_eq(s.alloc_ptr(), 0, "no step before the fourth decision");
  s.decide(false, 0);
  check_eq(s.alloc_ptr(), 1, "extra step on the fourth decision");
  s.enqueue(0, H, 2);
  for (int n = 0; n < 3; n++) s.decide(false, 0);
  check_eq(s.alloc_ptr(), 3, "pointer past reservation");
  s.enqueue(0, H, 1);
  s.decide(false, 0);
  check_eq(s.alloc_ptr(), 0, "reservation then a step of 0");
  for (int n = 0; n < 8; n++) s.decide(false, 0);
  check_eq(s.alloc_ptr(), 0, "two more steps of 0");
  for (int n = 0; n < 3; n++) s.decide(false, 0);
  s.enqueue(1, H, 1);
  s.decide(false, 0);
  check_eq(s.alloc_ptr(), 3, "reservation then a step of 2");

  jx::SelectorModel wide(16);
  for (int n = 0; n < 3; n++) wide.decide(false, 0);
  check_eq(wide.alloc_ptr(), 0, "no step before the fourth decision at 16 buffers");
  const int steps[] = {1, 0, 8, 12, 14, 7};
  int ptr = 0;
  for (int step : steps) {
    for (int n = 0; n < 4; n++) wide.decide(false, 0);
    ptr = (ptr + step) % 16;
    check_eq(wide.alloc_ptr(), ptr, "extra step of " + std::to_string(step) + " at 16 buffers");
  }
}

// Age override, hold and hold limit
void test_age() {
  jx::SelectorModel s(4);
  s.enqueue(0, H, 4);
  s.enqueue(2, L, 1);
  s.enqueue(2, H, 1);
  s.set_aged(2, L, 1, true);
  jx::SelDecision d = s.decide(true, 2);
  check_eq(d.age_pick, 2, "aged input picked");
  check_eq(d.order.front(), 2, "aged input first");
  check_eq(d.cls[2], L, "aged low queue taken over high");
  check(!d.valid[0], "FCN 4 does not fit after age pick");
  check_eq(s.aged_ptr(), 3, "aged pointer past input 2");

  // Flag of the just dequeued queue is ignored, the queue is still nonempty
  s.enqueue(2, L, 1);
  jx::SelDecision d2 = s.decide(true, 2);
  check_eq(d2.age_pick, -1, "stale aged flag ignored");
  check(d2.valid[0] && d2.fcn[0] == 4, "walk selects FCN 4");
  s.set_aged(2, L, 1, false);

  // Hold: capacity 3, aged FCN 4
  jx::SelectorModel h(4);
  h.set_mb_count(0, 127);
  h.enqueue(1, H, 4);
  h.enqueue(3, H, 1);
  h.set_aged(1, H, 4, true);
  for (int n = 0; n < 2; n++) {
    jx::SelDecision dh = h.decide(true, 2);
    check(dh.hold, "hold " + std::to_string(n));
    check(dh.order.empty(), "hold selects nothing");
    check_eq(h.hold_count(), n + 1, "hold count");
  }
  jx::SelDecision dp = h.decide(true, 2);
  check(!dp.hold, "hold limit passes over");
  check(dp.valid[3], "walk runs after pass over");
  check_eq(h.hold_count(), 0, "hold count cleared");
  jx::SelDecision dh2 = h.decide(true, 2);
  check(dh2.hold, "hold again after pass over");
  h.set_mb_count(0, 126);
  jx::SelDecision df = h.decide(true, 2);
  check(df.valid[1] && df.age_pick == 1, "aged cell placed once it fits");

  // Holds of different inputs in consecutive SCs share one count
  jx::SelectorModel a(4);
  a.set_mb_count(0, 127);
  a.enqueue(0, H, 4);
  a.enqueue(2, H, 4);
  a.enqueue(3, H, 1);
  a.set_aged(0, H, 4, true);
  a.set_aged(2, H, 4, true);
  jx::SelDecision a0 = a.decide(true, 2);
  jx::SelDecision a1 = a.decide(true, 2);
  check(a0.hold && a1.hold, "holds of inputs 0 and 2");
  check_eq(a.hold_count(), 2, "hold count runs on across inputs");
  jx::SelDecision a2 = a.decide(true, 2);
  check(!a2.hold && a2.valid[3], "hold limit passes over the next input");
  check_eq(a.hold_count(), 0, "hold count cleared after the pass over");

  // Age disabled ignores flags
  jx::SelectorModel z(4);
  z.set_mb_count(0, 127);
  z.enqueue(1, H, 4);
  z.set_aged(1, H, 4, true);
  check(!z.decide(false, 2).hold, "no hold with ageing off");
}

// Random invariants against queue and buffer bookkeeping
void test_random() {
  const int P = 16;
  jx::SelectorModel s(P);
  std::mt19937 rng(7);
  std::vector<int> queue(P * 2 * P, 0);
  std::vector<int> mb(P, 0);
  int bad = 0;
  for (int n = 0; n < 20000; n++) {
    for (int i = 0; i < P; i++) {
      if (rng() % 3 == 0) {
        int c = rng() % 2;
        int f = 1 + rng() % P;
        s.enqueue(i, c, f);
        queue[(i * 2 + c) * P + f - 1]++;
      }
    }
    for (int m = 0; m < P; m++) {
      if (mb[m] > 0 && rng() % 4 != 0) {
        s.release(m);
        mb[m]--;
      }
    }
    for (int i = 0; i < P; i++)
      for (int c = 0; c < 2; c++)
        for (int f = 1; f <= P; f++) s.set_aged(i, c, f, rng() % 50 == 0);
    jx::SelDecision d = s.decide(true, 8);
    int capacity = 0;
    for (int m = 0; m < P; m++) capacity += mb[m] <= jx::kMbAvailMax;
    int total = 0;
    for (int i : d.order) {
      int q = (i * 2 + d.cls[i]) * P + d.fcn[i] - 1;
      if (queue[q] == 0) bad++;
      queue[q]--;
      total += d.fcn[i];
    }
    if (total != d.total || total > capacity || d.capacity != capacity) bad++;
    if (static_cast<int>(d.reserved.size()) != total) bad++;
    std::vector<bool> seen(P, false);
    for (int m : d.reserved) {
      if (seen[m] || mb[m] > jx::kMbAvailMax) bad++;
      seen[m] = true;
      mb[m]++;
    }

    // Greedy: no unselected input has a queue that fits the rest
    if (!d.hold) {
      for (int i = 0; i < P; i++) {
        if (d.valid[i]) continue;
        for (int q = 0; q < 2 * P; q++)
          if (queue[i * 2 * P + q] > 0 && (q % P) + 1 <= capacity - total) bad++;
      }
    }
  }
  check_eq(bad, 0, "random invariants");
  check_eq(s.errors(), 0, "random model errors");
}

}  // namespace

int main() {
  test_fallback();
  test_class_and_rotation();
  test_reservation();
  test_extra_step();
  test_age();
  test_random();
  return jx_test::summary();
}
