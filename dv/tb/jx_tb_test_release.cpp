// ============================================================================
// jx_tb_test_release.cpp : stalled outputs and release coverage tests
// ============================================================================

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdint>
#include <deque>
#include <numeric>
#include <string>
#include <vector>

#include "jx_tb_env.h"

#ifndef JX_TB_PORT_ONLY
#include "Vjx_top__Dpi.h"
#include "svdpi.h"
#endif

namespace tb {

namespace {

constexpr int kGroupBroadcast = 4095;
constexpr int kMidCells       = 128;
constexpr int kMidAvailable   = 126;
constexpr int kPrioHigh       = 7;
constexpr int kPrioLow        = 0;

constexpr uint32_t kStatusInit   = 1u << 2;
constexpr uint32_t kEccLogKind   = kEccLogUncorr | kEccLogFatal;

// Causes an ECC test does not expect besides its own
constexpr uint32_t kIntEccBad    = kIntEccUncorr | kIntFatal | kIntKill | kIntLossTimeout | kIntLate;
constexpr uint32_t kIntOtherLoss = kIntFatal | kIntKill | kIntLossTimeout | kIntLate;

#ifdef JX_HAVE_SWITCH_MODEL
// Congestion threshold of the switch model at the largest factor
constexpr int kCongShiftMax  = jx::kCongShiftMax;
constexpr int kBudgetPerPort = jx::kCongBudget;

int64_t threshold(int64_t total) {
  return jx::cong_threshold_for(static_cast<int>(total), kBudgetPerPort * kPorts, kCongShiftMax);
}
#endif

// Groups 1..count with FCN 2..NUM_PORTS on random ports, each reaching at
// least one port outside the given mask
std::vector<int> spread_groups(Env& env, int count, uint32_t outside) {
  std::vector<int> ids;
  std::vector<int> perm(kPorts);
  std::iota(perm.begin(), perm.end(), 0);
  for (int g = 1; g <= count; ++g) {
    uint32_t fanout = 0;
    while ((fanout & ~outside) == 0) {
      std::shuffle(perm.begin(), perm.end(), env.rng);
      int fcn = env.randint(2, kPorts);
      fanout = 0;
      for (int k = 0; k < fcn; ++k) fanout |= 1u << perm[static_cast<size_t>(k)];
    }
    env.set_group(g, fanout);
    ids.push_back(g);
  }
  return ids;
}

// ----------------------------------------------------------------------------
// Core reset and unit handshakes from the monitor
// ----------------------------------------------------------------------------
// Levels of the cycle that one clk edge ends
struct PortEdge {
  bool in_reset = false;
  uint32_t in_valid = 0;
  uint32_t in_ready = 0;
  uint32_t eg_valid = 0;
  uint32_t eg_ready = 0;
};

std::function<void(const PortEdge&)> g_port_edge;

// Edges from the fall of rst_n until the synchronized core reset has fallen
// again
struct ResetEdges {
  bool have_first = false;
  uint64_t first_cycle = 0;
  PortEdge first;
  uint64_t reset_cycles = 0;
  uint64_t ingress_ready_cycles = 0;  // an ingress unit ready behind the gate
  uint64_t egress_valid_cycles = 0;   // an egress unit offering a beat
  uint64_t ingress_taken = 0;
  uint64_t egress_sent = 0;
  uint64_t first_taken = 0;
  uint64_t first_sent = 0;
  uint32_t taken_ports = 0;
  uint32_t sent_ports = 0;
  bool released = false;

  void add(uint64_t cycle, const PortEdge& e) {
    if (!have_first) {
      have_first = true;
      first_cycle = cycle;
      first = e;
    }
    if (!e.in_reset) {
      released = released || reset_cycles > 0;
      return;
    }
    ++reset_cycles;
    ingress_ready_cycles += e.in_ready != 0;
    egress_valid_cycles += e.eg_valid != 0;
    uint32_t taken = e.in_valid & e.in_ready;
    uint32_t sent = e.eg_valid & e.eg_ready;
    if (taken && !ingress_taken++) first_taken = cycle;
    if (sent && !egress_sent++) first_sent = cycle;
    taken_ports |= taken;
    sent_ports |= sent;
  }
};

// Drops the report hook on every way out of a test
struct PortEdgeHook {
  ~PortEdgeHook() { g_port_edge = nullptr; }
};

// One clk cycle, APB edges included
void clk_cycle(Env& env) {
  uint64_t now = env.cycle();
  while (env.cycle() == now) env.step_edge();
}

// Keeps every listed input two cells deep in cells of one priority to one
// output
void keep_queued(Env& env, const std::vector<int>& inputs, int prio, int output) {
  for (int i : inputs) {
    if (env.queued(i) < 2) env.send(env.new_cell(i, prio, false, output));
  }
}

// Unicast and multicast cells of random priority in equal numbers, at the
// given output load in cells per slot
void mixed_load(Env& env, const std::vector<int>& groups, double load, uint64_t cycles) {
  const double mean_fcn = 0.5 + 0.5 * (kPorts + 2) / 2.0;
  const double per_input = load / mean_fcn;
  for (uint64_t t = 0; t < cycles; t += kSlot) {
    for (int i = 0; i < kPorts; ++i) {
      if (env.uniform() >= per_input) continue;
      if (env.uniform() < 0.5) {
        env.send(env.new_cell(i, env.randint(0, 7), false, env.randint(0, kPorts - 1)));
      } else {
        int g = groups[static_cast<size_t>(env.randint(0, static_cast<int>(groups.size()) - 1))];
        env.send(env.new_cell(i, env.randint(0, 7), true, g));
      }
    }
    env.run(kSlot);
  }
}

}  // namespace

// ----------------------------------------------------------------------------
// Several outputs stalled downstream at the largest congestion factor
// ----------------------------------------------------------------------------
void test_multi_stall(Env& env) {
#ifndef JX_HAVE_SWITCH_MODEL
  (void)env;
  throw TestFail("the congestion threshold comes from the switch model, which is not linked");
#else
  const std::vector<int> stalled = kPorts > 8 ? std::vector<int>{2, 7, 12} : std::vector<int>{1, 3};
  uint32_t stalled_mask = 0;
  for (int o : stalled) stalled_mask |= 1u << o;
  const int pairs = 2 * static_cast<int>(stalled.size());
  const int factor = 1 << (kCongShiftMax - 3);
  const double load = 0.8;
  const uint64_t warm_up = kPorts > 8 ? 14000 : 8000;
  const uint64_t window = 12000;

  std::vector<int> groups = spread_groups(env, 64, stalled_mask);
  env.set_group(kGroupBroadcast, kAllPorts);
  env.opt.credit_load = 32;
  env.opt.watchdog = 40000;

  // A threshold of 0 prunes every pair, so whole cells can be dropped as
  // ADMIT. Each verdict is still compared with the switch model.
  env.opt.allow_admission_drops = true;
  env.power_on_reset();
  env.configure();
  env.apb_write(kRegCtrl, static_cast<uint32_t>(kCongShiftMax) << 4);

  // Held copies per (output, class), counted from the admissions and grants
  // the harness sees. A copy leaves the count one SC after its grant.
  std::vector<Cell*> cells;
  size_t scan_from = 0;
  std::vector<Cell*> waiting;
  std::array<std::array<int64_t, 2>, 32> held{};
  std::vector<int64_t> mid_stalled(static_cast<size_t>(kPorts), 0);
  // A pair gains copies only by admissions whose mask came from counts at
  // most five SC records back, so one of those records must show the pair
  // below the threshold, give or take the admissions of one SC. A port
  // decides at most three cells of 8 beats in the 20 cycles of the mask lag,
  // which bounds how far past the threshold a pair can go.
  const int history = 5;
  std::deque<std::vector<int64_t>> recent_held;
  std::deque<int64_t> recent_threshold;
  const int64_t sc_slack = kPorts;
  const int64_t lag_slack = 3 * kPorts;
  int64_t gains = 0;
  uint64_t over_cycle = 0;
  std::string over_text;
  uint64_t full_buffer_cycle = 0;
  int64_t held_stalled_max = 0;
  int64_t pair_held_max = 0;
  int64_t mid_stalled_max = 0;
  uint64_t xoff_seen = 0;
  env.sc_hook = [&](const ScRecord& rec) {
    xoff_seen |= env.xoff_level();
    for (; scan_from < cells.size(); ++scan_from) waiting.push_back(cells[scan_from]);
    for (auto it = waiting.begin(); it != waiting.end();) {
      Cell* c = *it;
      if (c->state == CellState::kAdmitted || c->state == CellState::kDone) {
        for (int o = 0; o < kPorts; ++o) held[o][c->cls] += (c->pruned >> o) & 1u;
        it = waiting.erase(it);
      } else if (c->state == CellState::kDropped) {
        it = waiting.erase(it);
      } else {
        ++it;
      }
    }
    for (int m = 0; m < kPorts; ++m) {
      if ((rec.gnt_valid >> m) & 1u) {
        held[rec.gnt_output[m]][rec.gnt_class[m]] -= 1;
        if ((stalled_mask >> rec.gnt_output[m]) & 1u) --mid_stalled[static_cast<size_t>(m)];
      }
      if (((rec.cp_valid >> m) & 1u) && ((stalled_mask >> rec.cp_output[m]) & 1u)) {
        ++mid_stalled[static_cast<size_t>(m)];
      }
    }

    int64_t total = 0;
    int64_t held_stalled = 0;
    std::vector<int64_t> pair_held;
    for (int o = 0; o < kPorts; ++o) {
      for (int c = 0; c < 2; ++c) {
        total += held[o][c];
        if ((stalled_mask >> o) & 1u) {
          held_stalled += held[o][c];
          pair_held.push_back(held[o][c]);
        }
      }
    }
    if (recent_held.size() == static_cast<size_t>(history)) {
      for (size_t k = 0; k < pair_held.size(); ++k) {
        if (pair_held[k] <= recent_held.back()[k]) continue;
        ++gains;
        bool below = false;
        for (size_t j = 0; j < recent_held.size(); ++j) {
          below = below || recent_held[j][k] < recent_threshold[j] + sc_slack;
        }
        if (!below && over_cycle == 0) {
          over_cycle = rec.cycle;
          int o = stalled[k / 2];
          over_text = "output " + std::to_string(o) + " class " + std::to_string(k % 2) + " rose to " +
                      std::to_string(pair_held[k]) + " copies at cycle " + std::to_string(rec.cycle) +
                      ", held " + std::to_string(recent_held.front()[k]) + " against a threshold of " +
                      std::to_string(recent_threshold.front()) + " five SCs before";
        }
      }
    }
    recent_held.push_back(pair_held);
    recent_threshold.push_back(threshold(total));
    if (recent_held.size() > static_cast<size_t>(history)) {
      recent_held.pop_front();
      recent_threshold.pop_front();
    }
    held_stalled_max = std::max(held_stalled_max, held_stalled);
    for (int64_t h : pair_held) pair_held_max = std::max(pair_held_max, h);
    for (int m = 0; m < kPorts; ++m) {
      mid_stalled_max = std::max(mid_stalled_max, mid_stalled[static_cast<size_t>(m)]);
      if (mid_stalled[static_cast<size_t>(m)] > kMidAvailable && full_buffer_cycle == 0) {
        full_buffer_cycle = rec.cycle;
      }
    }
  };

  // Broadcast and multicast cells of both classes, each output offered the
  // given load in cells per slot
  const double share = 0.5 + 0.5 * (kPorts + 2) / (2.0 * kPorts);
  const double per_input = load / (kPorts * share);
  std::array<uint64_t, 32> offered{};
  bool counting = false;
  auto offer = [&](uint64_t cycles) {
    for (uint64_t t = 0; t < cycles; t += kSlot) {
      for (int i = 0; i < kPorts; ++i) {
        if (env.uniform() >= per_input) continue;
        int group = kGroupBroadcast;
        if (env.uniform() < 0.5) {
          group = groups[static_cast<size_t>(env.randint(0, static_cast<int>(groups.size()) - 1))];
        }
        Cell* c = env.new_cell(i, env.randint(0, 7), true, group);
        env.send(c);
        cells.push_back(c);
        if (counting) {
          for (int o = 0; o < kPorts; ++o) offered[o] += (c->fanout >> o) & 1u;
        }
      }
      env.run(kSlot);
    }
  };

  // Stall, warm up until the held copies settle, then measure the others
  for (int o : stalled) env.hold_returns[o] = true;
  offer(warm_up);
  int64_t held_at_warm_up = held_stalled_max;
  std::array<uint64_t, 32> tx_start{};
  for (int o = 0; o < kPorts; ++o) tx_start[o] = env.tx(o, 0) + env.tx(o, 1);
  counting = true;
  const size_t window_first = cells.size();
  offer(window);
  counting = false;

  double worst = 1.0;
  int worst_port = -1;
  for (int o = 0; o < kPorts; ++o) {
    if ((stalled_mask >> o) & 1u) continue;
    uint64_t sent = env.tx(o, 0) + env.tx(o, 1) - tx_start[o];
    double rate = offered[o] ? static_cast<double>(sent) / static_cast<double>(offered[o]) : 1.0;
    if (rate < worst) {
      worst = rate;
      worst_port = o;
    }
    env.expect(sent * 100 >= offered[o] * 95,
               "output " + std::to_string(o) + " sent " + std::to_string(sent) + " of " +
                   std::to_string(offered[o]) + " offered cells with " +
                   std::to_string(stalled.size()) + " outputs stalled");
  }
  uint64_t pruned = 0;
  for (int p = 0; p < kPorts; ++p) pruned += env.cong_pruned[p];
  uint64_t window_drops = 0;
  uint64_t window_free_pruned = 0;
  for (size_t k = window_first; k < cells.size(); ++k) {
    const Cell* c = cells[k];
    if (c->state == CellState::kDropped) {
      ++window_drops;
    } else if (c->state != CellState::kQueued && c->state != CellState::kSending &&
               c->state != CellState::kSent) {
      window_free_pruned += static_cast<uint64_t>(popcount(c->fanout & ~c->pruned & ~stalled_mask));
    }
  }
  // The threshold is 0 once the counts reach the budget and never above the
  // cap, so the held copies stay below the smaller of the two plus what the
  // ports decide within the mask lag. Each pair settles at the cap or where
  // the shrinking threshold meets it.
  const int64_t kf = static_cast<int64_t>(pairs) * factor;
  const int64_t settle = std::min<int64_t>(static_cast<int64_t>(pairs) * jx::kCongCap,
                                           static_cast<int64_t>(kBudgetPerPort) * kPorts * kf / (1 + kf));
  const int64_t bound = std::min<int64_t>(static_cast<int64_t>(kBudgetPerPort) * kPorts,
                                          static_cast<int64_t>(pairs) * jx::kCongCap) +
                        lag_slack * static_cast<int64_t>(stalled.size());
  std::printf("  stalled outputs %zu (k * f = %" PRId64 "), cells %zu, copies pruned %" PRIu64 "\n",
              stalled.size(), kf, cells.size(), pruned);
  std::printf("  copies held for the stalled outputs: most %" PRId64 " (%" PRId64
              " after the warm-up), settling point %" PRId64 ", bound %" PRId64
              ", most in one middle buffer %" PRId64 " of %d, most for one pair %" PRId64 "\n",
              held_stalled_max, held_at_warm_up, settle, bound, mid_stalled_max, kMidCells, pair_held_max);
  std::printf("  worst delivered/offered at a free output %.3f (output %d), SCs in which a stalled "
              "pair gained copies %" PRId64 "\n",
              worst, worst_port, gains);
  // No XOFF means no input buffer came near its port or class limit, so the
  // ADMIT drops are cells pruned to an empty fanout
  std::printf("  in the window: cells dropped %" PRIu64 ", copies for free outputs pruned %" PRIu64
              "; XOFF raised during the stall 0x%" PRIx64 "\n",
              window_drops, window_free_pruned, xoff_seen);
  std::printf("  decisions compared with the model %" PRIu64 ", differing %" PRIu64 "\n",
              env.decisions_compared, env.decisions_skipped);

  env.expect(pruned > 0, "no copy was pruned, so the threshold was never reached");
  env.expect(over_cycle == 0, "a stalled pair gained copies above its threshold: " + over_text);
  env.expect(held_stalled_max <= bound, "copies held for the stalled outputs reached " +
                                            std::to_string(held_stalled_max) + ", bound " +
                                            std::to_string(bound));
  env.expect(full_buffer_cycle == 0, "a middle buffer held more than " + std::to_string(kMidAvailable) +
                                         " copies for the stalled outputs at cycle " +
                                         std::to_string(full_buffer_cycle));

  // Credits back, and every copy leaves exactly once
  env.sc_hook = nullptr;
  for (int o : stalled) env.hold_returns[o] = false;
  env.drain(400000);
  env.final_checks();
  env.check_counters();
  env.expect(env.cells_delivered >= cells.size() / 2,
             "only " + std::to_string(env.cells_delivered) + " cells delivered");
#endif
}

// ----------------------------------------------------------------------------
// Interrupt pin against INT_STATUS and INT_ENABLE
// ----------------------------------------------------------------------------
void test_irq_pin(Env& env) {
  env.power_on_reset();
  env.configure();
  env.apb_write(kRegIntStatus, kIntCauses);

  // The pin is compared with the registers once every access has completed
  auto expect_irq = [&](const std::string& step) {
    env.run(4);
    uint32_t status = env.apb_read(kRegIntStatus);
    uint32_t enable = env.apb_read(kRegIntEnable);
    env.run(4);
    bool level = (status & enable) != 0;
    std::printf("  %-44s INT_STATUS 0x%03x INT_ENABLE 0x%03x irq %d\n", step.c_str(), status, enable,
                env.irq() ? 1 : 0);
    env.expect(env.irq() == level, step + ": irq " + std::to_string(env.irq() ? 1 : 0) +
                                       " with INT_STATUS " + std::to_string(status) + " and INT_ENABLE " +
                                       std::to_string(enable));
    return status;
  };

  // A drop with every cause disabled leaves the pin low throughout
  bool high_while_disabled = false;
  env.sc_hook = [&](const ScRecord&) { high_while_disabled = high_while_disabled || env.irq(); };
  expect_irq("after reset");
  env.send(env.new_cell(0, kPrioHigh, false, 1, Fault::kCrc));
  env.drain(4000);
  uint32_t status = expect_irq("header drop, causes disabled");
  env.expect((status & kIntDrop) != 0, "INT_STATUS bit 9 not set by the header drop");
  env.sc_hook = nullptr;
  env.expect(!high_while_disabled, "irq high while INT_ENABLE was 0");

  // Enable, mask and clear
  env.apb_write(kRegIntEnable, kIntDrop);
  expect_irq("bit 9 enabled");
  env.apb_write(kRegIntEnable, kIntCauses & ~kIntDrop);
  expect_irq("every other bit enabled");
  env.apb_write(kRegIntEnable, kIntDrop);
  env.apb_write(kRegIntStatus, kIntDrop);
  expect_irq("bit 9 cleared");

  // A new drop raises the pin while enabled
  Cell* bad = env.new_cell(1 % kPorts, kPrioLow, false, 0, Fault::kCrc);
  env.send(bad);
  env.run_until([&env] { return env.irq(); }, 2000, "irq after the second header drop");
  env.expect(bad->state == CellState::kDropped, "irq rose before the drop was reported");
  expect_irq("second header drop, bit 9 enabled");

  // An APB reset alone keeps the core registers and the pin
  bool fell = false;
  bool apb_driven = false;
  env.apb_reset_assert();
  for (int k = 0; k < 60; ++k) {
    clk_cycle(env);
    fell = fell || !env.irq();
    apb_driven = apb_driven || (k > 8 && !env.apb_outputs_zero());
  }
  env.apb_reset_release();
  env.expect(!apb_driven, "pready, pslverr or prdata not 0 during an APB reset");
  for (int k = 0; k < 60; ++k) {
    clk_cycle(env);
    fell = fell || !env.irq();
  }
  env.expect(!fell, "irq fell during an APB reset");
  expect_irq("after an APB reset");

  // A misaligned slot-sync edge with only bit 6 enabled. The input rises 4
  // cycles into a slot, so the edge is detected mid-slot whether it is seen
  // 3 or 4 cycles later.
  env.apb_write(kRegIntEnable, kIntMisalign);
  env.apb_write(kRegIntStatus, kIntDrop);
  expect_irq("bit 9 cleared, bit 6 enabled");
  env.run_until([&env] { return env.cycle() == env.last_slot_cycle() + 3; }, 2 * kSlot, "slot position of the pulse");
  env.pulse_slot_sync(2);
  env.run_until([&env] { return env.irq(); }, 200, "irq after a misaligned slot-sync edge");
  status = expect_irq("misaligned slot-sync edge");
  env.expect((status & kIntMisalign) != 0, "INT_STATUS bit 6 not set by the misaligned edge");

  // A core reset clears both registers, so the pin falls
  env.core_reset_assert();
  env.run(40);
  env.core_reset_release();
  env.configure();
  expect_irq("after a core reset");
  env.expect(env.apb_read(kRegIntEnable) == 0, "INT_ENABLE kept across a core reset");

  env.send(env.new_cell(0, kPrioHigh, false, 1 % kPorts));
  env.drain(4000);
  env.final_checks();
  env.check_counters();
}

// ----------------------------------------------------------------------------
// Ports held off through a core reset and the group-table initialization
// ----------------------------------------------------------------------------
void test_reset_ports(Env& env) {
  std::vector<int> groups = spread_groups(env, 32, 0);
  env.opt.allow_admission_drops = true;
  env.power_on_reset();
  env.configure();
  auto traffic = [&](uint64_t cycles) { mixed_load(env, groups, 0.5, cycles); };
  traffic(2400);

  // rst_n falls in a cycle in which every ingress port is in mid-cell and an
  // egress port offers a beat. Every ingress port then holds its beat and
  // every egress port is ready until the synchronized core reset has fallen
  // again, and no unit may take or send a beat in a cycle of that reset, the
  // edge of the fall included.
  PortEdgeHook hook;
  ResetEdges edges;
  const uint64_t fall_limit = env.cycle() + 4000;
  while (env.ingress_valid() != kAllPorts || env.egress_valid() == 0) {
    if (env.cycle() > fall_limit) throw TestFail("no cycle with every ingress port in mid-cell and an egress beat");
    for (int p = 0; p < kPorts; ++p) {
      if (env.queued(p) == 0) env.send(env.new_cell(p, env.randint(0, 7), false, env.randint(0, kPorts - 1)));
    }
    clk_cycle(env);
  }
  const uint32_t valid_at_fall = env.ingress_valid();
  const uint32_t ready_at_fall = env.ingress_ready();
  const uint32_t offered_at_fall = env.egress_valid();
  g_port_edge = [&](const PortEdge& e) { edges.add(env.cycle(), e); };
  env.hold_ingress(kAllPorts);

  // In reset: no ingress ready, no egress valid, no XOFF and no irq. The
  // monitor reports the reset of the cycle before each edge, so it is
  // compared with the levels sampled after the edge before. The cycle in
  // which rst_n falls is not checked here.
  env.core_reset_assert();
  const uint64_t fall_edge = env.cycle() + 1;
  bool held = true;
  uint64_t in_reset = 0;
  uint64_t ready_in_reset = 0;
  uint64_t valid_in_reset = 0;
  uint64_t quiet_in_reset = 0;
  bool ready_before = false;
  bool valid_before = false;
  bool quiet_before = true;
  for (int k = 0; k < 64 || env.core_in_reset(); ++k) {
    if (k == 64) env.core_reset_release();
    clk_cycle(env);
    if (held && edges.released) {
      env.hold_ingress(0);
      held = false;
    }
    if (k > 0 && env.core_in_reset()) {
      ++in_reset;
      ready_in_reset += ready_before;
      valid_in_reset += valid_before;
      quiet_in_reset += !quiet_before;
    }
    ready_before = env.ingress_ready() != 0;
    valid_before = env.egress_valid() != 0;
    quiet_before = env.xoff_level() == 0 && !env.irq();
    if (k > 4000) throw TestFail("core stays in reset");
  }
  env.hold_ingress(0);
  g_port_edge = nullptr;
  // The unit handshakes are seen through the monitor, which a netlist build
  // does not have
#ifndef JX_TB_PORT_ONLY
  std::printf("  fall of rst_n before clk edge %" PRIu64 ": ingress valid %s and ready %s on the pins, egress "
              "valid %s; synchronized reset %s at that edge\n",
              fall_edge, hex(valid_at_fall).c_str(), hex(ready_at_fall).c_str(), hex(offered_at_fall).c_str(),
              edges.have_first ? (edges.first.in_reset ? "1" : "0") : "not reported");
  std::printf("  cycles of synchronized reset %" PRIu64 ": ingress units ready in %" PRIu64
              ", egress units offering a beat in %" PRIu64 ", beats taken %" PRIu64 ", beats sent %" PRIu64 "\n",
              edges.reset_cycles, edges.ingress_ready_cycles, edges.egress_valid_cycles, edges.ingress_taken,
              edges.egress_sent);
  env.expect(edges.reset_cycles > 0 && edges.released,
             "the monitor did not report the synchronized core reset rising and falling");
  env.expect(edges.have_first && edges.first_cycle == fall_edge && edges.first.in_reset,
             "the synchronized core reset was not 1 at the clk edge after the fall of rst_n");
  env.expect(edges.have_first && edges.first.in_ready != 0 && edges.first.eg_valid != 0,
             "at the clk edge after the fall of rst_n no ingress unit was ready or no egress unit offered a beat, "
             "so the gates were not exercised");
  env.expect(edges.ingress_taken == 0,
             "ingress units took beats in " + std::to_string(edges.ingress_taken) +
                 " cycles of core reset, first in cycle " + std::to_string(edges.first_taken) + ", ports " +
                 hex(edges.taken_ports));
  env.expect(edges.egress_sent == 0,
             "egress units sent beats in " + std::to_string(edges.egress_sent) +
                 " cycles of core reset, first in cycle " + std::to_string(edges.first_sent) + ", ports " +
                 hex(edges.sent_ports));
#endif
  env.expect(env.opt.tready_prob >= 1.0, "egress ports not ready in every cycle of the reset");

  // After reset: no ingress ready while STATUS.init_busy reads 1. A read
  // that returns 1 shows the bit was 1 up to its own start, because the bit
  // falls once only.
  uint64_t first_ready = 0;
  uint64_t last_busy_start = 0;
  uint64_t reads = 0;
  uint64_t busy_reads = 0;
  const uint64_t limit = env.cycle() + 60000;
  for (;;) {
    uint64_t start = env.cycle();
    env.apb_start(false, kRegStatus, 0);
    while (env.apb_busy()) {
      clk_cycle(env);
      if (first_ready == 0 && env.ingress_ready() != 0) first_ready = env.cycle();
    }
    ++reads;
    if (!env.apb_last_err()) {
      if ((env.apb_last_rdata() & kStatusInit) == 0) break;
      ++busy_reads;
      last_busy_start = start;
    }
    if (env.cycle() > limit) throw TestFail("STATUS.init_busy stays 1");
  }
  std::printf("  cycles in core reset %" PRIu64 ": ingress ready in %" PRIu64 ", egress valid in %" PRIu64
              ", xoff or irq in %" PRIu64 "\n",
              in_reset, ready_in_reset, valid_in_reset, quiet_in_reset);
  std::printf("  STATUS reads %" PRIu64 ", init_busy in %" PRIu64 ", last of them started at cycle %" PRIu64
              ", first ingress ready at cycle %" PRIu64 "\n",
              reads, busy_reads, last_busy_start, first_ready);
  env.expect(in_reset > 0, "the monitor never saw the core in reset");
  env.expect(ready_in_reset == 0, "s_axis_tready high in core reset");
  env.expect(valid_in_reset == 0, "m_axis_tvalid high in core reset");
  env.expect(quiet_in_reset == 0, "xoff or irq high in core reset");
  env.expect(busy_reads > 0, "no STATUS read saw the group-table initialization");
  env.expect(first_ready == 0 || first_ready > last_busy_start,
             "s_axis_tready high at cycle " + std::to_string(first_ready) +
                 " while STATUS.init_busy was 1");

  env.configure();
  traffic(2400);
  env.drain(200000);
  env.final_checks();
  env.check_counters();
  env.expect(env.cells_delivered >= per_port(200), "only " + std::to_string(env.cells_delivered) +
                                                       " cells delivered");
}

// ----------------------------------------------------------------------------
// Low-class minimum share at a backlogged output
// ----------------------------------------------------------------------------
void test_low_share(Env& env) {
  const int output = 0;
  const uint32_t weight = 64;
  const std::vector<int> high_inputs = kPorts > 8 ? std::vector<int>{1, 2, 3} : std::vector<int>{0, 1};
  const std::vector<int> low_inputs = kPorts > 8 ? std::vector<int>{4, 5, 6} : std::vector<int>{2, 3};
  env.opt.allow_admission_drops = true;

  // The high class may hold half of the shared output slots, so both classes
  // stay queued at the egress while the output is overloaded
  env.cfg_out_limit_h = 64;
  env.power_on_reset();
  env.configure();
  env.apb_write(port_reg(output, kPortWeight), 0);

  auto overload = [&](uint64_t cycles) {
    for (uint64_t t = 0; t < cycles; t += kSlot) {
      keep_queued(env, high_inputs, kPrioHigh, output);
      keep_queued(env, low_inputs, kPrioLow, output);
      env.run(kSlot);
    }
  };
  uint64_t window_slots = 0;
  auto window = [&](uint64_t cycles, uint64_t* high, uint64_t* low) {
    uint64_t high_start = env.tx(output, 0);
    uint64_t low_start = env.tx(output, 1);
    uint64_t slots_start = env.slots_seen;
    overload(cycles);
    *high = env.tx(output, 0) - high_start;
    *low = env.tx(output, 1) - low_start;
    window_slots = env.slots_seen - slots_start;
  };

  // Weight 0 is strict priority
  overload(3000);
  uint64_t strict_high = 0;
  uint64_t strict_low = 0;
  window(3000, &strict_high, &strict_low);

  // Weight 64 gives the low class at least a quarter of the cell starts
  env.apb_write(port_reg(output, kPortWeight), weight);
  overload(1200);
  uint64_t share_high = 0;
  uint64_t share_low = 0;
  const uint64_t share_cycles = 6000;
  window(share_cycles, &share_high, &share_low);
  uint64_t starts = share_high + share_low;
  std::printf("  weight 0: high %" PRIu64 ", low %" PRIu64 "; weight %u: high %" PRIu64 ", low %" PRIu64
              " (low share %.3f), ingress drops %" PRIu64 "\n",
              strict_high, strict_low, weight, share_high, share_low,
              starts ? static_cast<double>(share_low) / static_cast<double>(starts) : 0.0, env.drops_seen);
  env.expect(strict_high > 0 && strict_low == 0,
             "weight 0: " + std::to_string(strict_low) + " low-class starts beside " +
                 std::to_string(strict_high) + " high-class starts");
  env.expect(starts * 100 >= share_cycles / kSlot * 95,
             "output " + std::to_string(output) + " started only " + std::to_string(starts) +
                 " cells in " + std::to_string(share_cycles) + " cycles");
  env.expect(share_low * 256 + 2 * 256 >= static_cast<uint64_t>(weight) * starts,
             "weight " + std::to_string(weight) + ": low class got " + std::to_string(share_low) + " of " +
                 std::to_string(starts) + " cell starts");

  // Upper bound. With high-class cells and credits at hand a low-class request
  // needs 256 tokens and takes all 256, and the count starts the window at 512
  // or less and gains at most the weight per slot, so G slots allow at most
  // (512 + weight * G) / 256 requests. Cells are counted as they complete,
  // a fixed delay after their request at tready 1 and full credits, so the
  // request window keeps its length and may hold one more slot start.
  const uint64_t low_most = (512 + static_cast<uint64_t>(weight) * (window_slots + 1)) / 256;
  std::printf("  weight %u: at most %" PRIu64 " low-class cells in %" PRIu64 " slots\n", weight, low_most,
              window_slots);
  env.expect(window_slots > 0, "no slot seen in the share window");
  env.expect(share_low <= low_most,
             "weight " + std::to_string(weight) + ": low class got " + std::to_string(share_low) + " of " +
                 std::to_string(starts) + " cell starts in " + std::to_string(window_slots) + " slots, above " +
                 std::to_string(low_most));

  env.drain(200000);
  env.final_checks();
  env.check_counters();
}

// ----------------------------------------------------------------------------
// Corrected errors in the link and free-list arrays, unused second copies
// ----------------------------------------------------------------------------
// A buffer checks the second copy of an entry only when its descriptor is
// uncorrectable, so the second-copy windows must raise no event at all
// (ecc_copy_corr corrects a second copy). A free-list entry is read only when
// its cell is offered or allocated again, a ring lap after its write, so each
// free-list window is followed by unarmed traffic that takes every ring entry
// twice before the second-copy window starts.
void test_ecc_arrays(Env& env) {
  std::vector<int> groups = spread_groups(env, 32, 0);
  env.power_on_reset();
  env.configure();
  env.apb_write(kRegIntStatus, kIntCauses);

  // A middle buffer takes about a sixteenth of the copies at 16 ports, and a
  // freed entry is read again only after the rest of its free ring, so its
  // phases run longer
  struct Target {
    const char* name;
    uint32_t source;
    uint64_t cycles;
  };
  const Target targets[] = {
      {"input buffer", kEccTargetInput + static_cast<uint32_t>(3 % kPorts), 3000},
      {"middle buffer", kEccTargetMid + static_cast<uint32_t>(6 % kPorts), 7000},
  };
  const struct {
    const char* name;
    uint32_t array;
  } arrays[] = {{"link", kArrayLink}, {"free list", kArrayFree}, {"second copy", kArraySecond}};

  // Half-load traffic, with the target input busier, long enough for every
  // entry of a free list to be written and read again. The array is armed
  // again every four slots, because a link or copy entry may be rewritten
  // before it is read, and then its error is never seen.
  //
  // A middle buffer writes a link only for a copy queued behind the head of
  // its VOQ, which the background load seldom leaves in one given buffer at
  // 16 ports. With hot set, every input sends two cells of one class to one
  // output every 32 windows, so that copies queue in every middle buffer.
  const int busy_input = static_cast<int>(targets[0].source - kEccTargetInput);
  const int busy_mid = static_cast<int>(targets[1].source - kEccTargetMid);
  uint64_t busy_cells = 0;
  uint64_t mid_copies = 0;
  env.sc_hook = [&](const ScRecord& rec) { mid_copies += (rec.cp_valid >> busy_mid) & 1u; };
  auto window = [&](uint64_t index, uint32_t arm, bool hot) {
    if (arm != 0) env.apb_write(kRegEccInject, arm);
    if (hot && index % 32 == 0) {
      int output = static_cast<int>(index / 32) % kPorts;
      for (int i = 0; i < kPorts; ++i) {
        env.send(env.new_cell(i, 7, false, output));
        env.send(env.new_cell(i, 7, false, output));
      }
    }
    for (int k = 0; k < 4; ++k) {
      if (env.uniform() < 0.8) {
        env.send(env.new_cell(busy_input, env.randint(0, 7), false, env.randint(0, kPorts - 1)));
        ++busy_cells;
      }
    }
    mixed_load(env, groups, 0.4, 4 * kSlot);
  };
  auto traffic = [&](uint64_t cycles, uint32_t arm, bool hot) {
    uint64_t index = 0;
    for (uint64_t t = 0; t < cycles; t += 4 * kSlot, ++index) window(index, arm, hot);
    env.drain(100000);
  };

  // Two laps of the target's free ring: cells started at the input port, or
  // copies allocated in the middle buffer, which takes no cell from its
  // counter after the first 128
  auto flush = [&](const Target& target) {
    const bool mid = target.source >= kEccTargetMid;
    const uint64_t need = 2 * 128;
    const uint64_t start = mid ? mid_copies : busy_cells;
    uint64_t index = 0;
    uint64_t end = env.cycle() + 60000;
    while ((mid ? mid_copies : busy_cells) - start < need && env.cycle() < end) window(index++, 0, mid);
    env.drain(100000);
    uint64_t taken = (mid ? mid_copies : busy_cells) - start;
    env.expect(taken >= need, std::string(target.name) + ": the flush took " + std::to_string(taken) +
                                  " free-list entries, expected " + std::to_string(need));
  };

  traffic(600, 0, false);
  for (const Target& target : targets) {
    for (const auto& array : arrays) {
      std::string what = std::string(target.name) + " " + array.name;
      const bool second = array.array == kArraySecond;
      uint32_t corrected = env.apb_read(kRegCntEccCorr);
      uint32_t uncorrectable = env.apb_read(kRegCntEccUncorr);
      uint32_t log_before = env.apb_read(kRegEccLog);
      bool hot = target.source >= kEccTargetMid && array.array == kArrayLink;
      traffic(target.cycles, ecc_inject(target.source, array.array, kPatternSingle), hot);
      uint32_t in_window = env.apb_read(kRegCntEccCorr) - corrected;
      if (array.array == kArrayFree) flush(target);
      uint32_t corrected_now = env.apb_read(kRegCntEccCorr);
      uint32_t uncorrectable_now = env.apb_read(kRegCntEccUncorr);
      uint32_t log = env.apb_read(kRegEccLog);
      uint32_t status = env.apb_read(kRegIntStatus);
      env.apb_write(kRegIntStatus, kIntCauses);
      std::string flushed = array.array == kArrayFree
                                ? " and +" + std::to_string(corrected_now - corrected - in_window) + " in the flush"
                                : std::string();
      std::printf("  %-26s CNT_ECC_CORR +%u%s, CNT_ECC_UNCORR +%u, ECC_LOG 0x%08x, INT_STATUS 0x%03x\n",
                  what.c_str(), in_window, flushed.c_str(), uncorrectable_now - uncorrectable, log, status);
      env.expect(uncorrectable_now == uncorrectable, what + ": counted as uncorrectable");
      env.expect((status & kIntEccBad) == 0, what + ": INT_STATUS shows an uncorrectable error or a loss");
      if (second) {
        env.expect(corrected_now == corrected, what + ": CNT_ECC_CORR rose with every descriptor intact");
        env.expect(log == log_before, what + ": ECC_LOG changed from " + hex(log_before) + " to " + hex(log));
        env.expect((status & kIntEccCorr) == 0, what + ": INT_STATUS bit 0 set with every descriptor intact");
        continue;
      }
      env.expect(corrected_now - corrected >= 1, what + ": CNT_ECC_CORR did not rise");
      env.expect(log == (kEccLogValid | target.source),
                 what + ": ECC_LOG reads " + std::to_string(log) + ", expected a corrected event of source " +
                     std::to_string(target.source));
      env.expect((status & kIntEccCorr) != 0, what + ": INT_STATUS bit 0 not set");
      env.expect((log & kEccLogKind) == 0, what + ": logged as uncorrectable or fatal");
    }
  }
  env.sc_hook = nullptr;

  env.final_checks();
  env.check_counters();
  env.expect(env.cells_delivered >= per_port(1000), "only " + std::to_string(env.cells_delivered) +
                                                        " cells delivered");
}

// ----------------------------------------------------------------------------
// Uncorrectable input-buffer descriptor, alone or with its second copy
// ----------------------------------------------------------------------------
// The lost cell sends no copy, which the switch model does not follow, so
// its comparison is off. Decisions are still compared with the selector
// model. With the second copy also destroyed the error is fatal, and a core
// reset follows before traffic goes on.
namespace {

void desc_loss(Env& env, bool fatal) {
  const int port = 2 % kPorts;
  const int group = 1;
  const uint32_t fanout = 0x7u << 1;
  const uint32_t source = kEccTargetInput + static_cast<uint32_t>(port);
  std::vector<int> groups = spread_groups(env, 16, 0);
  env.set_group(group, fanout & kAllPorts);
  env.opt.check_model = false;
  env.power_on_reset();
  env.configure();
  env.apb_write(kRegIntStatus, kIntCauses);

  std::array<uint32_t, 32> loss_before{};
  for (int o = 0; o < kPorts; ++o) loss_before[o] = env.apb_read(port_reg(o, kCntLoss));
  uint32_t uncorr_before = env.apb_read(kRegCntEccUncorr);

  // The next enqueue at the port writes the destroyed descriptor (and its
  // second copy), so the first cell sent after the arm is the one lost
  env.apb_write(kRegEccInject, ecc_inject(source, kArrayDesc, kPatternDouble));
  if (fatal) env.apb_write(kRegEccInject, ecc_inject(source, kArraySecond, kPatternDouble));
  std::vector<Cell*> sent;
  for (int k = 0; k < 24; ++k) {
    Cell* c = env.new_cell(port, env.randint(0, 7), true, group);
    env.send(c);
    sent.push_back(c);
    if (k % 4 == 3) env.run(4 * kSlot);
  }
  env.run(4000);

  std::vector<Cell*> lost;
  for (Cell* c : sent) {
    if (c->state == CellState::kAdmitted && c->delivered == 0) lost.push_back(c);
  }
  uint32_t log = env.apb_read(kRegEccLog);
  uint32_t status = env.apb_read(kRegIntStatus);
  uint32_t uncorr = env.apb_read(kRegCntEccUncorr) - uncorr_before;
  uint32_t counted = 0;
  for (int o = 0; o < kPorts; ++o) counted += env.apb_read(port_reg(o, kCntLoss)) - loss_before[o];
  std::printf("  cells lost %zu (first sent %s), ECC_LOG 0x%08x, INT_STATUS 0x%03x, CNT_ECC_UNCORR +%u, "
              "CNT_LOSS +%u\n",
              lost.size(), !lost.empty() && lost.front() == sent.front() ? "yes" : "no", log, status,
              uncorr, counted);
  const uint32_t log_kind = fatal ? kEccLogKind : kEccLogUncorr;
  const uint32_t causes = fatal ? kIntEccUncorr | kIntFatal : kIntEccUncorr;
  env.expect(lost.size() == 1 && lost.front() == sent.front(),
             std::to_string(lost.size()) + " cells lost, expected the first cell after the arm alone");
  env.expect(log == (kEccLogValid | log_kind | source),
             "ECC_LOG reads " + std::to_string(log) + ", expected " + std::to_string(kEccLogValid | log_kind | source));
  env.expect((status & (kIntEccUncorr | kIntOtherLoss)) == causes,
             "INT_STATUS reads " + std::to_string(status) + ", expected causes " + std::to_string(causes));
  env.expect(uncorr >= 1, "CNT_ECC_UNCORR did not rise");
  env.expect(counted == 0, "CNT_LOSS rose by " + std::to_string(counted) + " for a lost descriptor");
  for (Cell* c : lost) env.write_off(c);

  if (fatal) {
    env.core_reset_assert();
    env.run(40);
    env.core_reset_release();
    env.configure();
    env.expect(env.apb_read(kRegIntStatus) == 0 && env.apb_read(kRegEccLog) == 0,
               "INT_STATUS or ECC_LOG kept across the core reset");
  }

  // Traffic goes on at every input
  mixed_load(env, groups, 0.5, 2400);
  env.drain(100000);
  env.final_checks();
  env.check_counters();
}

}  // namespace

void test_ib_desc_loss(Env& env) { desc_loss(env, false); }

void test_ib_desc_fatal(Env& env) { desc_loss(env, true); }

// ----------------------------------------------------------------------------
// Fatal link error in a middle buffer
// ----------------------------------------------------------------------------
// Nothing leaves the egress ports between the arm and the core reset, because
// the cells read through a broken link are not defined.
void test_link_fatal(Env& env) {
  const int mid = 1 % kPorts;
  const uint32_t source = kEccTargetMid + static_cast<uint32_t>(mid);
  std::vector<int> groups = spread_groups(env, 16, 0);
  env.opt.allow_admission_drops = true;
  env.power_on_reset();
  env.configure();
  env.apb_write(kRegIntStatus, kIntCauses);
  mixed_load(env, groups, 0.5, 1200);
  env.drain(100000);

  env.opt.tready_prob = 0.0;
  env.apb_write(kRegEccInject, ecc_inject(source, kArrayLink, kPatternDouble));
  uint32_t status = 0;
  for (int k = 0; k < 40 && (status & kIntFatal) == 0; ++k) {
    mixed_load(env, groups, 0.5, 120);
    status = env.apb_read(kRegIntStatus);
  }
  // ECC_LOG keeps the last event, and reads through the broken list can log
  // more, so only the sticky causes are checked
  uint32_t log = env.apb_read(kRegEccLog);
  std::printf("  INT_STATUS 0x%03x, ECC_LOG 0x%08x\n", status, log);
  env.expect((status & (kIntEccUncorr | kIntFatal)) == (kIntEccUncorr | kIntFatal),
             "INT_STATUS bits 1 and 2 not both set after the link error");
  env.expect((log & kEccLogValid) != 0 && (log & kEccLogSource) == source,
             "ECC_LOG reads " + std::to_string(log) + ", no event of middle buffer " + std::to_string(mid));

  env.core_reset_assert();
  env.run(40);
  env.core_reset_release();
  env.opt.tready_prob = 1.0;
  env.configure();
  mixed_load(env, groups, 0.5, 2400);
  env.drain(100000);
  env.final_checks();
  env.check_counters();
}

}  // namespace tb

// ----------------------------------------------------------------------------
// DPI entry point
// ----------------------------------------------------------------------------
#ifndef JX_TB_PORT_ONLY
extern "C" void jx_mon_port_reset(svBit in_reset, const svBitVecVal* in_valid, const svBitVecVal* in_ready,
                                  const svBitVecVal* eg_valid, const svBitVecVal* eg_ready) {
  using namespace tb;
  if (!g_port_edge) return;
  PortEdge e;
  e.in_reset = in_reset != 0;
  e.in_valid = in_valid[0] & kAllPorts;
  e.in_ready = in_ready[0] & kAllPorts;
  e.eg_valid = eg_valid[0] & kAllPorts;
  e.eg_ready = eg_ready[0] & kAllPorts;
  g_port_edge(e);
}
#endif
