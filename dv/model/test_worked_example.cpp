// ============================================================================
// test_worked_example.cpp : LFCNF-UMBA worked example at 2 x 4
// ============================================================================

#include <cstdio>
#include <string>
#include <vector>

#include "jx_alloc_model.h"
#include "jx_sel_model.h"
#include "test_check.h"

namespace {

using jx_test::check;
using jx_test::check_eq;

// Expected copies of one cell, all numbered from 0
struct ExpectCell {
  int input;
  int fcn;
  std::vector<int> outputs;
  std::vector<int> buffers;
};

struct ExpectDecision {
  std::vector<ExpectCell> cells;   // in selection order
  int ptr_after;
};

}  // namespace

int main() {
  const int kInputs = 2;
  const int kOutputs = 4;

  // Input buffers before the first decision, from "Achieving 100% Throughput
  // in a Two-Stage Multicast Switch", section II.B, Figure 4, renumbered from
  // 0. Input 0 holds {0,2,3} and {0,1}, input 1 holds {0,2}.
  struct Cell {
    int input;
    uint32_t fanout;
  };
  const std::vector<Cell> cells = {
      {0, 0xDu},
      {0, 0x3u},
      {1, 0x5u},
  };

  // Decisions of the same example. D_0 copies {0,2,3} to buffers 0,1,2 and
  // leaves the pointer at 3. D_1 copies {0,1} to buffers 3,0 and then {0,2}
  // to buffers 1,2, leaving the pointer at 3.
  const std::vector<ExpectDecision> expect = {
      {{{0, 3, {0, 2, 3}, {0, 1, 2}}}, 3},
      {{{0, 2, {0, 1}, {3, 0}}, {1, 2, {0, 2}, {1, 2}}}, 3},
  };

  jx::SelectorModel sel(kInputs, kOutputs);
  jx::AllocModel alloc(kInputs, kOutputs);

  // Head of each (input, fcn) queue, all high class
  std::vector<std::vector<std::vector<uint32_t>>> queue(
      kInputs, std::vector<std::vector<uint32_t>>(kOutputs + 1));
  for (const Cell& c : cells) {
    int fcn = __builtin_popcount(c.fanout);
    queue[c.input][fcn].push_back(c.fanout);
    sel.enqueue(c.input, jx::kClassHigh, fcn);
  }
  check_eq(sel.alloc_ptr(), 0, "initial pointer");

  for (size_t n = 0; n < expect.size(); n++) {
    const std::string tag = "D_" + std::to_string(n) + " ";
    jx::SelDecision d = sel.decide(false, 0);

    // Dequeued heads
    std::vector<uint32_t> pruned(kInputs, 0);
    for (int i : d.order) {
      std::vector<uint32_t>& q = queue[i][d.fcn[i]];
      if (!q.empty()) {
        pruned[i] = q.front();
        q.erase(q.begin());
      }
    }
    jx::AllocResult a = alloc.allocate(d, pruned);

    const ExpectDecision& e = expect[n];
    check(!d.hold, tag + "no hold");
    check_eq(static_cast<int>(d.order.size()), static_cast<int>(e.cells.size()), tag + "cells");
    check_eq(d.avail, 0xF, tag + "avail");
    int total = 0;
    size_t copy = 0;
    for (size_t k = 0; k < e.cells.size() && k < d.order.size(); k++) {
      const ExpectCell& ec = e.cells[k];
      const std::string ctag = tag + "cell " + std::to_string(k) + " ";
      check_eq(d.order[k], ec.input, ctag + "input");
      check_eq(d.fcn[ec.input], ec.fcn, ctag + "fcn");
      check_eq(d.cls[ec.input], jx::kClassHigh, ctag + "class");
      check_eq(d.offset[ec.input], total, ctag + "offset");
      total += ec.fcn;
      for (size_t t = 0; t < ec.outputs.size(); t++, copy++) {
        const std::string ttag = ctag + "copy " + std::to_string(t) + " ";
        if (copy >= a.copies.size()) {
          check(false, ttag + "missing");
          continue;
        }
        check_eq(a.copies[copy].input, ec.input, ttag + "input");
        check_eq(a.copies[copy].output, ec.outputs[t], ttag + "output");
        check_eq(a.copies[copy].mb, ec.buffers[t], ttag + "buffer");
      }
    }
    check_eq(static_cast<int>(a.copies.size()), static_cast<int>(copy), tag + "copies");
    check_eq(d.total, total, tag + "total");
    check_eq(static_cast<int>(a.unused), 0, tag + "unused");
    check_eq(sel.alloc_ptr(), e.ptr_after, tag + "pointer after");
  }

  // All queues drained
  for (int i = 0; i < kInputs; i++) {
    for (int f = 1; f <= kOutputs; f++) check_eq(sel.queue_count(i, jx::kClassHigh, f), 0, "queue empty");
  }

  return jx_test::summary();
}
