// ============================================================================
// jx_tb_test_swap.cpp : group lookups across a bank swap
// ============================================================================

#include <cinttypes>
#include <cstdint>
#include <string>
#include <vector>

#include "jx_tb_env.h"

namespace tb {

namespace {

constexpr int kGroup           = 2000;
constexpr int kProbeLow        = 1;
constexpr int kProbeHigh       = 4094;
constexpr uint32_t kStatusBusy = 1u << 1;
constexpr int kPreSlots        = 4;
constexpr int kPostSlots       = 3;

// Old and new bitmaps that overlap in some outputs and differ in several,
// with different FCNs
struct Bitmaps {
  uint32_t first;
  uint32_t second;
  uint32_t third;
};

Bitmaps bitmaps() {
  if (kPorts > 8) return {0x003Fu, 0x0FF0u, 0xC3C0u};
  return {0x3u, 0xEu, 0x9u};
}

std::string cell_name(const Cell* cell) {
  return "cell " + std::to_string(cell->input) + "/" + std::to_string(cell->serial);
}

// ----------------------------------------------------------------------------
// Line-rate source of one group
// ----------------------------------------------------------------------------
// One cell per input per slot, each input at its own phase of the slot
struct Pump {
  Env& env;
  bool on = false;
  uint32_t old_fanout = 0;
  uint32_t new_fanout = 0;
  std::vector<int> phase;
  std::vector<Cell*> cells;

  explicit Pump(Env& e) : env(e), phase(static_cast<size_t>(kPorts), 0) {
    for (int& p : phase) p = env.randint(0, kSlot - 1);
  }

  void start(uint32_t from, uint32_t to) {
    old_fanout = from;
    new_fanout = to;
    cells.clear();
    on = true;
  }

  void tick() {
    if (!on) return;
    for (int p = 0; p < kPorts; ++p) {
      if ((env.cycle() + static_cast<uint64_t>(phase[static_cast<size_t>(p)])) % kSlot != 0) continue;
      Cell* cell = env.new_cell(p, env.randint(0, 7), true, kGroup);
      cell->fanout = old_fanout;
      cell->alt_fanout = new_fanout;
      env.send(cell);
      cells.push_back(cell);
    }
  }
};

// ----------------------------------------------------------------------------
// GT_COMMIT with the edges of its setup cycle and its pready
// ----------------------------------------------------------------------------
struct Commit {
  uint64_t setup_ps = 0;   // pclk edge that starts the setup cycle
  uint64_t pready_ps = 0;  // pclk edge that samples pready
  bool err = false;
};

Commit timed_commit(Env& env) {
  Commit c;
  env.apb_start(true, kRegGtCommit, 1);
  uint64_t start = env.pcycle();
  while (env.pcycle() == start) env.step_edge();
  c.setup_ps = env.time_ps();
  env.apb_wait(400, "write");
  c.pready_ps = env.time_ps();
  c.err = env.apb_last_err();
  if (!c.err) env.model_config_write(kRegGtCommit, 1);
  return c;
}

void wait_copy(Env& env, const char* what) {
  uint64_t start = env.cycle();
  env.run_until([&env] { return (env.apb_read(kRegStatus) & kStatusBusy) == 0; }, 400000, what);
  std::printf("  %s took about %" PRIu64 " cycles\n", what, env.cycle() - start);
}

// ----------------------------------------------------------------------------
// Checks of one swap
// ----------------------------------------------------------------------------
// Every cell has the whole old or the whole new fanout, within the bounds of
// interface section 10, and one swap boundary holds for every port.
void check_swap(Env& env, const char* name, const std::vector<Cell*>& cells, uint32_t old_fanout,
                uint32_t new_fanout, const Commit& commit) {
  const uint64_t sc_ps = kSc * Env::clk_period_ps();
  std::vector<int> old_bound(static_cast<size_t>(kPorts), 0);
  std::vector<int> new_bound(static_cast<size_t>(kPorts), 0);
  std::vector<const Cell*> first_new(static_cast<size_t>(kPorts), nullptr);
  int between_old = 0;
  int between_new = 0;
  const Cell* last_old = nullptr;
  const Cell* earliest_new = nullptr;

  for (const Cell* cell : cells) {
    std::string id = std::string(name) + ": " + cell_name(cell) + " ";
    if (cell->state != CellState::kDone) {
      env.error(id + "was not delivered");
      continue;
    }
    bool is_old = cell->fanout == old_fanout;
    bool is_new = cell->fanout == new_fanout;
    if (!is_old && !is_new) {
      env.error(id + "has fanout " + hex(cell->fanout) + ", neither " + hex(old_fanout) + " nor " +
                hex(new_fanout));
      continue;
    }
    if (cell->pruned != cell->fanout) {
      env.error(id + "was pruned to " + hex(cell->pruned) + ", so its lookup cannot be judged");
    }
    if (cell->delivered != cell->fanout) {
      env.error(id + "reached " + hex(cell->delivered) + ", expected " + hex(cell->fanout));
    }

    // Bounds of the swap
    uint64_t verdict_end_ps = Env::clk_edge_ps(cell->enq_cycle - 1);
    uint64_t accept_ps = Env::clk_edge_ps(cell->accept_cycle);
    bool must_old = verdict_end_ps <= commit.setup_ps;
    bool must_new = accept_ps >= commit.pready_ps + sc_ps;
    size_t port = static_cast<size_t>(cell->input);
    if (must_old) ++old_bound[port];
    if (must_new) ++new_bound[port];
    if (must_old && !is_old) env.error(id + "decided before the setup cycle of the commit has the new fanout");
    if (must_new && !is_new) {
      env.error(id + "with its first beat " + std::to_string((accept_ps - commit.pready_ps) / 1000) +
                " ns after pready of the commit has the old fanout");
    }
    if (!must_old && !must_new) (is_old ? between_old : between_new)++;

    // Per input, new once and for good
    if (is_new && !first_new[port]) first_new[port] = cell;
    if (is_old && first_new[port]) {
      env.error(id + "has the old fanout after " + cell_name(first_new[port]) + " had the new one");
    }

    if (is_old && (!last_old || cell->accept_cycle > last_old->accept_cycle)) last_old = cell;
    if (is_new && (!earliest_new || cell->enq_cycle < earliest_new->enq_cycle)) earliest_new = cell;
  }

  // An old-fanout cell still queued at the swap. The swap precedes the
  // enqueue of the first new-fanout cell, and a cell stays in its queue at
  // least until the SC of its copy decision starts.
  int old_queued = 0;
  for (const Cell* cell : cells) {
    if (!earliest_new || cell->fanout != old_fanout || cell->dec_sc < 0) continue;
    if (cell->dec_cycle >= earliest_new->enq_cycle) ++old_queued;
  }
  std::printf("  %s: %d cells with the old fanout decided after the first enqueue with the new one\n", name,
              old_queued);
  if (old_queued == 0) {
    env.error(std::string(name) + ": no cell with the old fanout was still queued when the swap took effect");
  }

  // One boundary for all ports: no old lookup after a new one
  if (last_old && earliest_new && last_old->accept_cycle >= earliest_new->enq_cycle) {
    env.error(std::string(name) + ": " + cell_name(last_old) + " took its first beat at cycle " +
              std::to_string(last_old->accept_cycle) + " and has the old fanout, after " +
              cell_name(earliest_new) + " was enqueued with the new one at cycle " +
              std::to_string(earliest_new->enq_cycle));
  }

  // Each input must have cells on both sides of the swap, or the check did not run
  for (int p = 0; p < kPorts; ++p) {
    size_t k = static_cast<size_t>(p);
    if (old_bound[k] == 0 || new_bound[k] == 0) {
      env.error(std::string(name) + ": input " + std::to_string(p) + " has " + std::to_string(old_bound[k]) +
                " cells decided before the commit and " + std::to_string(new_bound[k]) +
                " started one SC after its pready");
    }
  }

  int total_old = 0;
  int total_new = 0;
  for (int p = 0; p < kPorts; ++p) {
    total_old += old_bound[static_cast<size_t>(p)];
    total_new += new_bound[static_cast<size_t>(p)];
  }
  std::printf("  %s: %zu cells, %d decided before the setup cycle, %d started one SC after pready, "
              "%d in between (%d old, %d new)\n",
              name, cells.size(), total_old, total_new, between_old + between_new, between_old, between_new);
  if (last_old && earliest_new) {
    auto ns = [](uint64_t ps, uint64_t ref) { return (static_cast<double>(ps) - static_cast<double>(ref)) / 1000.0; };
    std::printf("  %s: latest old first beat %+.1f ns from the setup cycle, earliest new verdict %+.1f ns "
                "from pready\n",
                name, ns(Env::clk_edge_ps(last_old->accept_cycle), commit.setup_ps),
                ns(Env::clk_edge_ps(earliest_new->enq_cycle - 1), commit.pready_ps));
  }
}

}  // namespace

// ----------------------------------------------------------------------------
// Lookups of one group at the line rate across two swaps and a refused commit
// ----------------------------------------------------------------------------
void test_group_swap(Env& env) {
  const Bitmaps b = bitmaps();
  env.set_group(kGroup, b.first);
  env.set_group(kProbeLow, b.first);
  env.set_group(kProbeHigh, b.first);
  env.opt.gap_prob = 0.05;
  env.power_on_reset();
  env.configure();

  // Every input sends to the group at once, which overloads its outputs. The
  // largest congestion factor keeps the threshold at its cap of 128 copies
  // through each window, so no copy is pruned and every fanout stays whole.
  env.apb_write(kRegCtrl, 5u << 4);

  Pump pump(env);
  env.edge_hook = [&pump] { pump.tick(); };

  // First swap, then a commit during its copy
  env.apb_write(kGroupShadow + 4u * kGroup, b.second);
  env.apb_write(kGroupShadow + 4u * kProbeLow, b.second);
  env.apb_write(kGroupShadow + 4u * kProbeHigh, b.second);
  pump.start(b.first, b.second);
  env.run(static_cast<uint64_t>(kPreSlots * kSlot + env.randint(0, kSlot - 1)));
  Commit first = timed_commit(env);
  env.expect(!first.err, "first commit returned PSLVERR");
  Commit refused = timed_commit(env);
  env.expect(refused.err, "commit during the commit copy completed without PSLVERR");
  env.run(static_cast<uint64_t>(kPostSlots * kSlot));
  pump.on = false;
  std::vector<Cell*> first_cells = pump.cells;

  // The refused commit swapped nothing
  bool busy = (env.apb_read(kRegStatus) & kStatusBusy) != 0;
  env.expect(busy, "commit copy ended before the refused commit was checked");
  int after_refused = 0;
  for (const Cell* cell : first_cells) {
    if (cell->accept_cycle == 0) continue;
    after_refused += Env::clk_edge_ps(cell->accept_cycle) >= refused.pready_ps + kSc * Env::clk_period_ps();
  }
  std::printf("  commit during the copy: pslverr %d, commit_busy %d after it, %d cells started one SC after "
              "its pready\n",
              refused.err ? 1 : 0, busy ? 1 : 0, after_refused);
  env.expect(after_refused >= kPorts, "too few cells after the refused commit");
  for (int g : {kGroup, kProbeLow, kProbeHigh}) {
    uint32_t active = env.apb_read(kGroupActive + 4u * static_cast<uint32_t>(g));
    env.expect(active == b.second, "active entry of group " + std::to_string(g) + " after the refused commit is " +
                                       hex(active) + ", expected " + hex(b.second));
  }
  wait_copy(env, "first commit copy");
  env.set_group(kGroup, b.second);
  env.set_group(kProbeLow, b.second);
  env.set_group(kProbeHigh, b.second);
  for (int k = 0; k < 4; ++k) {
    env.run(200);
    env.expect((env.apb_read(kRegStatus) & kStatusBusy) == 0, "commit copy restarted after the refused commit");
  }
  for (int g : {kGroup, kProbeLow, kProbeHigh}) {
    uint32_t shadow = env.apb_read(kGroupShadow + 4u * static_cast<uint32_t>(g));
    env.expect(shadow == b.second, "shadow entry of group " + std::to_string(g) + " after the copy is " +
                                       hex(shadow) + ", expected " + hex(b.second));
  }
  env.drain(200000);

  // Second swap once the copy is done
  env.apb_write(kGroupShadow + 4u * kGroup, b.third);
  pump.start(b.second, b.third);
  env.run(static_cast<uint64_t>(kPreSlots * kSlot + env.randint(0, kSlot - 1)));
  Commit second = timed_commit(env);
  env.expect(!second.err, "second commit returned PSLVERR");
  env.run(static_cast<uint64_t>((kPostSlots + 3) * kSlot));
  pump.on = false;
  std::vector<Cell*> second_cells = pump.cells;
  wait_copy(env, "second commit copy");
  env.set_group(kGroup, b.third);
  env.expect(env.apb_read(kGroupActive + 4u * kGroup) == b.third, "second commit did not take");
  env.drain(200000);
  env.edge_hook = nullptr;

  env.final_checks();
  env.check_counters();
  check_swap(env, "first swap", first_cells, b.first, b.second, first);
  check_swap(env, "second swap", second_cells, b.second, b.third, second);

  // The bounds above assume no stretch between the commit and its swap
  env.expect(env.sc_stretched == 0, "SCs stretched without a slot-sync edge");
  env.expect(env.cells_delivered >= first_cells.size() + second_cells.size(), "cells of the swaps not delivered");
}

}  // namespace tb
