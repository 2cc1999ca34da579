// ============================================================================
// jx_tb_main.cpp : top-level tests of jx_top
// ============================================================================

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdlib>
#include <cstring>
#include <map>
#include <numeric>

#include "jx_tb_env.h"

using namespace tb;

// Tests of jx_tb_test_fault.cpp
namespace tb {
void test_group_commit(Env& env);
void test_ecc_kill(Env& env);
void test_anon_timeout(Env& env);
void test_anon_trickle(Env& env);
void test_loss_bound(Env& env);
void test_stall_output(Env& env);
void test_bcast_stall(Env& env);
void test_bcast_stall_pinned(Env& env);
void test_desc_reserve(Env& env);
void test_ecc_log(Env& env);
void test_prune_order(Env& env);
void test_group_ecc(Env& env);
}  // namespace tb

// Tests of jx_tb_test_release.cpp
namespace tb {
void test_multi_stall(Env& env);
void test_irq_pin(Env& env);
void test_reset_ports(Env& env);
void test_low_share(Env& env);
void test_ecc_arrays(Env& env);
void test_ib_desc_loss(Env& env);
void test_ib_desc_fatal(Env& env);
void test_link_fatal(Env& env);
}  // namespace tb

// Tests of jx_tb_test_lists.cpp
namespace tb {
void test_inject_refused(Env& env);
void test_ob_link_ecc(Env& env);
void test_ob_free_ecc(Env& env);
void test_ib_free_fatal(Env& env);
void test_mb_free_fatal(Env& env);
}  // namespace tb

// Tests of jx_tb_test_words.cpp
namespace tb {
void test_word_ecc_single(Env& env);
void test_word_ecc_double(Env& env);
}  // namespace tb

// Tests of jx_tb_test_apb.cpp
namespace tb {
void test_core_reset_response(Env& env);
void test_group_ecc_rate(Env& env);
}  // namespace tb

// Tests of jx_tb_test_ring.cpp
namespace tb {
void test_ib_ring_laps(Env& env);
}  // namespace tb

// Tests of jx_tb_test_ecc.cpp
namespace tb {
void test_ecc_copy_corr(Env& env);
void test_ecc_same_cycle(Env& env);
}  // namespace tb

// Tests of jx_tb_test_stress.cpp
namespace tb {
void test_stress_backpressure(Env& env);
}  // namespace tb

// Tests of jx_tb_test_age.cpp
namespace tb {
void test_age_starve(Env& env);
}  // namespace tb

// Tests of jx_tb_test_sync.cpp
namespace tb {
void test_sync_pin_delay(Env& env);
void test_sync_lock_first(Env& env);
void test_sync_reset_high(Env& env);
void test_core_reset_hold(Env& env);
}  // namespace tb

// Tests of jx_tb_test_swap.cpp
namespace tb {
void test_group_swap(Env& env);
}  // namespace tb

// Tests of jx_tb_test_rate.cpp
namespace tb {
void test_line_rate(Env& env);
void test_no_slot(Env& env);
}  // namespace tb

// Tests of jx_tb_test_cross.cpp
namespace tb {
void test_anon_cross(Env& env);
void test_anon_cross_trickle(Env& env);
void test_anon_stalled_head(Env& env);
}  // namespace tb

// Tests of jx_tb_test_stall.cpp
namespace tb {
void test_stall_two_lossy(Env& env);
void test_stall_two_lossy_trickle(Env& env);
}  // namespace tb

// Tests of jx_tb_test_starve.cpp
namespace tb {
void test_reserve_starve(Env& env);
}  // namespace tb

// Tests of jx_tb_test_held.cpp
namespace tb {
void test_held_two_lossy(Env& env);
}  // namespace tb

// Tests of jx_tb_test_aged.cpp
namespace tb {
void test_hold_two_lossy(Env& env);
void test_aged_low(Env& env);
}  // namespace tb

// Tests of jx_tb_test_limits.cpp
namespace tb {
void test_slot_reuse(Env& env);
void test_limit_lower(Env& env);
}  // namespace tb

// Tests of jx_tb_test_regs.cpp, jx_tb_test_ecc.cpp and jx_tb_test_sync.cpp
namespace tb {
void test_reg_map(Env& env);
void test_class_map(Env& env);
void test_class_limit(Env& env);
void test_w1c_event(Env& env);
void test_ecc_sources(Env& env);
void test_sync_pending(Env& env);
}  // namespace tb

namespace {

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
constexpr int kGroupAll = 4095;

void setup(Env& env) {
  env.power_on_reset();
  env.configure();
}

int random_prio(Env& env) { return env.randint(0, 7); }

Cell* unicast(Env& env, int input, int dest) {
  return env.new_cell(input, random_prio(env), false, dest);
}

Cell* multicast(Env& env, int input, int group) {
  return env.new_cell(input, random_prio(env), true, group);
}

// Groups 1..16*15: for each FCN f in 1..NUM_PORTS-1, sixteen groups that
// cover every output exactly f times, so the load stays balanced.
std::vector<std::vector<int>> balanced_groups(Env& env) {
  std::vector<std::vector<int>> by_fcn(kPorts + 1);
  int group = 1;
  for (int f = 1; f < kPorts; ++f) {
    std::vector<int> perm(kPorts);
    std::iota(perm.begin(), perm.end(), 0);
    std::shuffle(perm.begin(), perm.end(), env.rng);
    for (int k = 0; k < kPorts; ++k) {
      uint32_t fanout = 0;
      for (int j = 0; j < f; ++j) fanout |= 1u << perm[(k + j) % kPorts];
      env.set_group(group, fanout);
      by_fcn[f].push_back(group);
      ++group;
    }
  }
  env.set_group(kGroupAll, kAllPorts);
  by_fcn[kPorts].push_back(kGroupAll);
  return by_fcn;
}

void finish_traffic(Env& env, uint64_t limit = 200000) {
  env.drain(limit);
  env.final_checks();
  env.check_counters();
}

void report_sched(Env& env) {
  std::printf("  SCs %" PRIu64 ", stretched %" PRIu64 ", decisions compared %" PRIu64
              ", differing %" PRIu64 ", matches checked %" PRIu64 "\n",
              env.sc_seen, env.sc_stretched, env.decisions_compared, env.decisions_skipped,
              env.matches_checked);
}

// Every test that runs traffic must see the scheduler at work, or it has not
// really run.
void expect_traffic(Env& env, uint64_t cells) {
  env.expect(env.cells_delivered >= cells,
             "only " + std::to_string(env.cells_delivered) + " cells delivered, expected at least " +
                 std::to_string(cells));
}

// ----------------------------------------------------------------------------
// Smoke tests
// ----------------------------------------------------------------------------
void test_unicast(Env& env) {
  setup(env);
  for (int round = 0; round < 4; ++round) {
    for (int i = 0; i < kPorts; ++i) env.send(unicast(env, i, (i + round * 5 + 1) % kPorts));
    env.run(60);
  }
  finish_traffic(env);
  expect_traffic(env, 4 * kPorts);
  report_sched(env);
}

void test_multicast(Env& env) {
  auto groups = balanced_groups(env);
  setup(env);
  for (int round = 0; round < 6; ++round) {
    for (int i = 0; i < kPorts; ++i) {
      int f = env.randint(2, kPorts - 1);
      env.send(multicast(env, i, groups[f][env.randint(0, kPorts - 1)]));
    }
    env.run(120);
  }
  finish_traffic(env);
  expect_traffic(env, 6 * kPorts);
  report_sched(env);
}

void test_broadcast(Env& env) {
  env.set_group(kGroupAll, kAllPorts);
  setup(env);
  for (int round = 0; round < 3; ++round) {
    for (int i = 0; i < kPorts; ++i) {
      env.send(multicast(env, i, kGroupAll));
      env.run(24);
    }
  }
  finish_traffic(env);
  expect_traffic(env, 3 * kPorts);
  report_sched(env);
}

// ----------------------------------------------------------------------------
// Allocation pointer wrapping inside a cell's copies
// ----------------------------------------------------------------------------
void test_ptr_wrap(Env& env) {
  auto groups = balanced_groups(env);
  setup(env);
  // FCNs that rarely divide the port count; 2 and 3 at 4 ports
  std::vector<int> fcns;
  for (int f : {3, 5, 7, 11}) {
    if (f < kPorts) fcns.push_back(f);
  }
  if (fcns.size() < 2) fcns = {2, kPorts - 1};
  const int last = static_cast<int>(fcns.size()) - 1;
  for (int round = 0; round < 40; ++round) {
    for (int i = 0; i < 4; ++i) {
      int f = fcns[static_cast<size_t>(env.randint(0, last))];
      env.send(multicast(env, (round + i) % kPorts, groups[f][env.randint(0, kPorts - 1)]));
    }
    env.run(24);
  }
  finish_traffic(env);
  std::printf("  decisions with a reservation wrapping past buffer %d: %" PRIu64 "\n", kPorts - 1,
              env.pointer_wraps);
  env.expect(env.pointer_wraps > 0, "no decision wrapped the allocation pointer inside a cell");
  expect_traffic(env, 160);
  report_sched(env);
}

// ----------------------------------------------------------------------------
// A broadcast cell against 15 unicast cells in the same slot
// ----------------------------------------------------------------------------
void test_bcast_vs_unicast(Env& env) {
  env.set_group(kGroupAll, kAllPorts);
  setup(env);
  for (int round = 0; round < 20; ++round) {
    int b = env.randint(0, kPorts - 1);
    for (int i = 0; i < kPorts; ++i) {
      if (i == b) {
        env.send(multicast(env, i, kGroupAll));
      } else {
        env.send(unicast(env, i, env.randint(0, kPorts - 1)));
      }
    }
    env.run(48);
  }
  finish_traffic(env);
#ifdef JX_TB_PORT_ONLY
  std::printf("  lone broadcast decision beside unicast cells: not checked, the decisions need the monitor\n");
#else
  std::printf("  lone broadcast decision beside %d or more unicast cells: %" PRIu64 " consecutive decisions, %" PRIu64
              " of them in one slot\n",
              kPorts - 1, env.bcast_unicast_pairs, env.bcast_unicast_slots);
  env.expect(env.bcast_unicast_slots > 0, "no slot held a lone broadcast decision and one of " +
                                              std::to_string(kPorts - 1) + " unicast cells or more");
#endif
  expect_traffic(env, 20 * kPorts);
  report_sched(env);
}

// ----------------------------------------------------------------------------
// Header errors and admission drops, read back through the counters
// ----------------------------------------------------------------------------
void test_errors(Env& env) {
  // Ports with special limits, and up to four other ports that send faulty
  // cells. At 4 ports only port 0 is left for the faulty cells.
  const int disabled = kPorts > 8 ? 5 : 1;
  const int no_room = disabled + 1;
  const int no_low = disabled + 2;
  const int mcast_port = kPorts > 8 ? 8 : 0;
  std::vector<int> senders;
  for (int p = 0; p < kPorts && senders.size() < 4; ++p) {
    if (p != disabled && p != no_room && p != no_low) senders.push_back(p);
  }
  const int empty_group = 9;
  env.set_group(empty_group, 0);
  env.set_group(10, 0x3u & kAllPorts);
  env.power_on_reset();
  env.configure();

  // Per-port limits
  env.apb_write(port_reg(disabled, kPortCfg), 0x0F00u);
  env.apb_write(port_reg(no_room, kPortLimit), 0u | (128u << 8) | (128u << 16));
  env.apb_write(port_reg(no_low, kPortLimit), 128u | (128u << 8) | (0u << 16));
  env.cfg_port_enable = kAllPorts & ~(1u << disabled);

  const Fault faults[] = {Fault::kVersion, Fault::kCrc,  Fault::kReserved0, Fault::kReserved1,
                          Fault::kDest,    Fault::kShort, Fault::kLong,     Fault::kTuser};
  for (int round = 0; round < 3; ++round) {
    for (Fault f : faults) {
      for (int i : senders) {
        env.send(env.new_cell(i, random_prio(env), false, env.randint(0, kPorts - 1), f));
        env.send(unicast(env, i, env.randint(0, kPorts - 1)));
      }
      env.run(30);
    }
    env.send(unicast(env, disabled, 1));
    Cell* c = unicast(env, no_room, 2);
    c->expect_drop = kDropAdmit;
    env.send(c);
    Cell* low = env.new_cell(no_low, 0, false, 3);
    low->expect_drop = kDropAdmit;
    env.send(low);
    env.send(env.new_cell(no_low, 7, false, 3));
    env.send(env.new_cell(mcast_port, random_prio(env), true, empty_group));
    env.send(env.new_cell(mcast_port, random_prio(env), true, 10));
    env.run(60);
  }
  finish_traffic(env);
  std::printf("  cells dropped at ingress: %" PRIu64 "\n", env.drops_seen);
  env.expect(env.drops_seen == 3u * (8u * senders.size() + 4u), "wrong number of ingress drops");
  uint32_t irq = env.apb_read(kRegIntStatus);
  env.expect(((irq >> 9) & 1u) != 0, "INT_STATUS ingress drop bit not set");
  env.apb_write(kRegIntStatus, 1u << 9);
  env.expect(((env.apb_read(kRegIntStatus) >> 9) & 1u) == 0, "INT_STATUS bit 9 does not clear");
  bool err = false;
  env.apb_read(0x0FFC, &err);
  env.expect(err, "read of an unmapped address returns no PSLVERR");
  env.apb_write(kRegId, 0, &err);
  env.expect(err, "write of a read-only register returns no PSLVERR");
}

// ----------------------------------------------------------------------------
// XOFF raised and dropped within two slots
// ----------------------------------------------------------------------------
void test_xoff(Env& env) {
  // Cells to outputs 0 to 3 only. Broadcast cells from every input reach
  // the congestion threshold at 16 ports before most queues reach the on
  // threshold.
  const int group_four = 4001;
  env.set_group(group_four, 0xFu);
  for (int p = 0; p < kPorts; ++p) env.xoff_thresh[p] = 0x02060206u;
  env.opt.honor_xoff = true;
  env.opt.allow_admission_drops = true;
  setup(env);
  for (int slot = 0; slot < 250; ++slot) {
    for (int i = 0; i < kPorts; ++i) {
      if (env.queued(i) < 2) env.send(multicast(env, i, group_four));
    }
    env.run(kSlot);
  }
  finish_traffic(env);
  int ports_seen = 0;
  for (int p = 0; p < kPorts; ++p) {
    if (env.xoff_rises[p] > 0 && env.xoff_falls[p] > 0) ++ports_seen;
  }
  std::printf("  ports with XOFF raised and dropped: %d of %d, ingress drops %" PRIu64 "\n",
              ports_seen, kPorts, env.drops_seen);
  env.expect(ports_seen == kPorts, "XOFF did not rise and fall on every port");
  env.expect(env.xoff_state() == 0, "XOFF still raised after the traffic drained");
  for (int p = 0; p < kPorts; ++p) {
    env.expect(env.apb_read(port_reg(p, kPortStatus)) == 0, "PORT_STATUS shows XOFF after drain");
  }
}

// ----------------------------------------------------------------------------
// Random fanouts and classes with egress backpressure and scarce credits
// ----------------------------------------------------------------------------
void random_traffic(Env& env, const std::vector<std::vector<int>>& groups, double load,
                    uint64_t cycles) {
  // Mean FCN of the mix below is about (1 + 8.5) / 2
  const double mean_fcn = (1.0 + (kPorts + 1) / 2.0) / 2.0;
  const double p_cell = load / mean_fcn;
  for (uint64_t t = 0; t < cycles; t += kSlot) {
    for (int i = 0; i < kPorts; ++i) {
      if (env.uniform() >= p_cell) continue;
      if (env.uniform() < 0.5) {
        env.send(unicast(env, i, env.randint(0, kPorts - 1)));
      } else {
        int f = env.randint(1, kPorts);
        const auto& set = groups[static_cast<size_t>(f)];
        env.send(multicast(env, i, set[static_cast<size_t>(env.randint(0, static_cast<int>(set.size()) - 1))]));
      }
    }
    env.run(kSlot);
  }
}

void test_random_mixed(Env& env) {
  auto groups = balanced_groups(env);
  env.opt.tready_prob = 0.7;
  env.opt.gap_prob = 0.2;
  env.opt.credit_load = 2;
  env.opt.credit_delay_min = 20;
  env.opt.credit_delay_max = 120;
  env.opt.allow_admission_drops = true;
  setup(env);
  random_traffic(env, groups, 0.4, 30000);
  finish_traffic(env, 400000);
  std::printf("  cells delivered %" PRIu64 ", copies %" PRIu64 ", ingress drops %" PRIu64 "\n",
              env.cells_delivered, env.copies_delivered, env.drops_seen);
  expect_traffic(env, per_port(1000));
  report_sched(env);
}

// ----------------------------------------------------------------------------
// Output credit exhaustion
// ----------------------------------------------------------------------------
void test_credit_exhaust(Env& env) {
  const int port = 2;
  setup(env);
  env.hold_returns[port] = true;
  env.load_credits(port, 3, 3);
  for (int k = 0; k < 10; ++k) {
    for (int i = 0; i < kPorts; i += 3) {
      env.send(env.new_cell(i, 7, false, port));  // high class
      env.send(env.new_cell(i, 0, false, port));  // low class
      env.send(unicast(env, i, (port + 1 + env.randint(0, kPorts - 2)) % kPorts));
    }
    env.run(kSlot);
  }
  env.run(4000);
  std::printf("  port %d sent %" PRIu64 " high and %" PRIu64 " low cells on 3 + 3 credits\n", port,
              env.tx(port, 0), env.tx(port, 1));
  env.expect(env.tx(port, 0) == 3 && env.tx(port, 1) == 3,
             "egress did not stop exactly at its downstream credits");
  for (int o = 0; o < kPorts; ++o) {
    if (o != port) env.expect(env.tx(o, 0) + env.tx(o, 1) > 0, "other outputs stalled");
  }
  env.hold_returns[port] = false;
  finish_traffic(env);
  expect_traffic(env, 60);
}

// ----------------------------------------------------------------------------
// Middle buffers filled behind stopped outputs
// ----------------------------------------------------------------------------
// Every output is held at one downstream credit per class, at the largest
// cong_shift. Cells of both classes go in turn, or the high class first and
// the low class after it.
void fill_held_outputs(Env& env, bool class_after_class) {
  env.opt.allow_admission_drops = true;
  setup(env);
  env.apb_write(kRegCtrl, 5u << 4);
  for (int o = 0; o < kPorts; ++o) {
    env.hold_returns[o] = true;
    env.load_credits(o, 1, 1);
  }
  auto send_wave = [&env](int cells, int high_every) {
    for (int k = 0; k < cells; ++k) {
      int prio = (k % high_every == 0) ? 7 : 0;
      for (int i = 0; i < kPorts; ++i) env.send(env.new_cell(i, prio, false, (i + k) % kPorts));
    }
    env.run_until(
        [&env] {
          for (int i = 0; i < kPorts; ++i) {
            if (env.queued(i) != 0) return false;
          }
          return true;
        },
        static_cast<uint64_t>(cells) * 2 * kSlot, "ingress of the held cells");
    env.run(1000);
  };
  if (class_after_class) {
    send_wave(192, 1);
    send_wave(128, 1 << 30);
  } else {
    send_wave(320, 2);
  }

  uint64_t sent = 0;
  for (int o = 0; o < kPorts; ++o) {
    env.expect(env.tx(o, 0) == 1 && env.tx(o, 1) == 1,
               "egress " + std::to_string(o) + " did not stop exactly at its downstream credits");
    sent += env.tx(o, 0) + env.tx(o, 1);
  }
  std::printf("  %" PRIu64 " cells sent on the loaded credits, %" PRIu64 " outstanding, %" PRIu64
              " dropped at ingress\n",
              sent, env.outstanding(), env.drops_seen);
  for (int o = 0; o < kPorts; ++o) env.hold_returns[o] = false;
  finish_traffic(env);
  expect_traffic(env, static_cast<uint64_t>(kPorts) * 128);
}

void test_mid_buf_full(Env& env) { fill_held_outputs(env, false); }

void test_mid_buf_top(Env& env) { fill_held_outputs(env, true); }

// ----------------------------------------------------------------------------
// Group table commit under multicast traffic
// ----------------------------------------------------------------------------
void test_commit_lookups(Env& env) {
  auto groups = balanced_groups(env);
  const int group_new = 4000;
  const uint32_t fanout_new = kAllPorts >> 1;
  env.set_group(group_new, 1u);
  setup(env);

  // Four broadcast cells a slot from inputs in turn, twice what the selector
  // takes at every size, so cells wait in the input buffers when the commit
  // starts. The burst is kept short because its backlog reaches the
  // congestion threshold after about 30 slots at 4 ports.
  const int per_slot = 4;
  const int burst_slots = 20;
  for (int t = 0; t < burst_slots; ++t) {
    for (int k = 0; k < per_slot; ++k) env.send(multicast(env, (t * per_slot + k) % kPorts, kGroupAll));
    env.run(kSlot);
  }
  env.apb_write(kGroupShadow + 4u * group_new, fanout_new);
  env.apb_write(kRegGtCommit, 1);

  // Lookups of the other groups throughout the commit copy
  uint64_t copy_start = env.cycle();
  for (;;) {
    for (int i = 0; i < kPorts; ++i) {
      if (env.uniform() >= 0.3) continue;
      int f = env.randint(1, kPorts - 1);
      const auto& set = groups[static_cast<size_t>(f)];
      env.send(multicast(env, i, set[static_cast<size_t>(env.randint(0, static_cast<int>(set.size()) - 1))]));
    }
    env.run(kSlot);
    if ((env.apb_read(kRegStatus) & 0x2u) == 0) break;
    if (env.cycle() - copy_start > 200000) throw TestFail("group table commit stays busy");
  }
  std::printf("  commit copy took about %" PRIu64 " cycles under traffic\n", env.cycle() - copy_start);

  // Cells of the rewritten group take its new fanout
  env.set_group(group_new, fanout_new);
  env.expect(env.apb_read(kGroupActive + 4u * group_new) == fanout_new,
             "active entry of the rewritten group differs from its committed shadow");
  for (int t = 0; t < 4; ++t) {
    for (int i = 0; i < kPorts; ++i) env.send(multicast(env, i, group_new));
    env.run(kSlot);
  }
  finish_traffic(env);
  expect_traffic(env, 40 * kPorts);
}

// ----------------------------------------------------------------------------
// Reserved slot granted in the SC of a credit return at a full output
// ----------------------------------------------------------------------------
void test_reserve_return(Env& env) {
  const int port = 1;
  const int step = kPorts >= 8 ? 4 : 1;
  env.opt.allow_admission_drops = true;
  setup(env);
  for (int slot = 0; slot < 400; ++slot) {
    for (int i = 0; i < kPorts; i += step) {
      if (env.queued(i) < 2) env.send(env.new_cell(i, 7, false, port));
    }
    env.run(kSlot);
  }
  finish_traffic(env);
  std::printf("  reserved-slot grants %" PRIu64 ", of them beside a return of the pair %" PRIu64 "\n",
              env.reserve_grants, env.reserve_grants_with_return);
  env.expect(env.reserve_grants_with_return > 0,
             "no reserved-slot grant met a credit return of its output and class");
  expect_traffic(env, 200);
  report_sched(env);
}

// ----------------------------------------------------------------------------
// Core reset in mid-traffic
// ----------------------------------------------------------------------------
void run_to_pclk(Env& env, uint64_t edge) {
  while (env.pcycle() < edge) env.step_edge();
}

void run_to_clk(Env& env, uint64_t edge) {
  while (env.cycle() < edge) env.step_edge();
}

// Starts a read of ID whose setup cycle ends at pclk edge `edge`
void read_id_at(Env& env, uint64_t edge, const char* what) {
  run_to_pclk(env, edge - 2);
  env.apb_start(false, kRegId, 0);
  env.apb_wait(400, what);
}

// Core reset with the APB window edges of the interface: A is the second clk
// edge with rst_n 0, F the third pclk edge after it, E the seventh clk edge
// with rst_n 1 again and L the second pclk edge after that. Returns the pclk
// edge L.
uint64_t core_reset_window(Env& env, bool access_in_reset) {
  env.core_reset_assert();
  run_to_clk(env, env.cycle() + 2);
  const uint64_t edge_f = env.pcycle() + 3;
  if (access_in_reset) {
    read_id_at(env, edge_f + 2, "read during core reset");
    std::printf("  access during core reset: PSLVERR %d, data 0x%08x, %d access cycles\n",
                env.apb_last_err() ? 1 : 0, env.apb_last_rdata(), env.apb_last_cycles());
    env.expect(env.apb_last_err() && env.apb_last_rdata() == 0,
               "access during core reset has no PSLVERR or nonzero data");
    env.expect(env.apb_last_cycles() == 1, "access during core reset has wait states");
  }

  // rst_n low for more than 4 pclk cycles, released between two edges
  run_to_pclk(env, edge_f + 6);
  env.run(3);
  env.core_reset_release();
  run_to_clk(env, env.cycle() + 7);
  return env.pcycle() + 2;
}

void test_core_reset(Env& env) {
  auto groups = balanced_groups(env);
  env.opt.allow_admission_drops = true;
  setup(env);
  random_traffic(env, groups, 0.5, 2400);

  // Reset in mid-traffic, one access inside the window and the last one that
  // still fails, with its setup cycle ending at L
  uint64_t edge_l = core_reset_window(env, true);
  read_id_at(env, edge_l, "read ending its setup at L");
  std::printf("  access with its setup ending at L: PSLVERR %d, data 0x%08x, %d access cycles\n",
              env.apb_last_err() ? 1 : 0, env.apb_last_rdata(), env.apb_last_cycles());
  env.expect(env.apb_last_err() && env.apb_last_rdata() == 0 && env.apb_last_cycles() == 1,
             "access ending its setup at L does not fail at once with data 0");

  env.configure();
  random_traffic(env, groups, 0.5, 2400);

  // A second reset: the first access after the window works
  edge_l = core_reset_window(env, false);
  read_id_at(env, edge_l + 1, "read ending its setup after L");
  std::printf("  access with its setup ending after L: PSLVERR %d, data 0x%08x\n",
              env.apb_last_err() ? 1 : 0, env.apb_last_rdata());
  env.expect(!env.apb_last_err() && env.apb_last_rdata() == kIdBase + kPorts,
             "first access after the core reset window does not return ID");

  env.configure();
  random_traffic(env, groups, 0.5, 2400);
  finish_traffic(env);
  int closed = 0;
  for (int p = 0; p < kPorts; ++p) closed += env.closed_after_reset(p) ? 1 : 0;
  std::printf("  egress ports that closed the cut frame: %d of %d, cells cut by the reset %" PRIu64
              "\n",
              closed, kPorts, env.cells_cut_by_reset);
  env.expect(closed == kPorts, "not every egress port sent its closing beat after the reset");
  expect_traffic(env, per_port(200));
}

// ----------------------------------------------------------------------------
// APB reset alone in mid-traffic
// ----------------------------------------------------------------------------
void test_apb_reset(Env& env) {
  auto groups = balanced_groups(env);
  setup(env);
  env.apb_write(kRegAge, 300u | (50u << 16));
  env.apb_write(port_reg(3 % kPorts, kPortWeight), 77);
  random_traffic(env, groups, 0.4, 2400);

  // The first access after the reset is started at once, so it waits for the
  // fourth pclk edge with presetn 1 and must then work
  env.apb_reset_assert();
  random_traffic(env, groups, 0.4, 120);
  env.apb_reset_release();
  env.apb_start(false, kRegAge, 0);
  env.apb_wait(400, "read right after APB reset");
  std::printf("  first access after APB reset: PSLVERR %d, data 0x%08x\n",
              env.apb_last_err() ? 1 : 0, env.apb_last_rdata());
  env.expect(!env.apb_last_err() && env.apb_last_rdata() == (300u | (50u << 16)),
             "first access after APB reset does not return AGE");
  env.expect(env.apb_read(kRegAge) == (300u | (50u << 16)), "APB reset changed AGE");
  env.expect(env.apb_read(port_reg(3 % kPorts, kPortWeight)) == 77, "APB reset changed EG_WEIGHT");
  random_traffic(env, groups, 0.4, 2400);
  finish_traffic(env);
  env.expect(env.drops_seen == 0, "cells dropped around an APB reset");
  expect_traffic(env, per_port(200));
  report_sched(env);
}

// ----------------------------------------------------------------------------
// Slot sync
// ----------------------------------------------------------------------------
// A slot-sync edge is detected this many cycles after the cycle in which the
// input rises (interface section 7)
constexpr uint64_t kSyncSeenMin = 3;
constexpr uint64_t kSyncSeenMax = 4;

// Raises slot_sync for the pulse of the tests and returns the cycle in which
// the input is first high
uint64_t sync_pulse(Env& env) {
  env.pulse_slot_sync(2);
  return env.cycle() + 1;
}

// A lock or a realignment starts the next slot exactly 12 cycles after the
// detection cycle (interface sections 7.1 and 7.2). A slot start up to the
// latest detection cycle belongs to the grid before the edge.
void expect_slot_after_edge(Env& env, uint64_t rise, const std::string& what) {
  env.run_until([&] { return env.last_slot_cycle() > rise + kSyncSeenMax; }, 4 * kSlot,
                "the first slot start after a slot-sync edge");
  const uint64_t after = env.last_slot_cycle() - rise;
  std::printf("  %s: slot starts %" PRIu64 " cycles after the rise of slot_sync\n", what.c_str(), after);
  env.expect(after >= kSyncSeenMin + kSlot && after <= kSyncSeenMax + kSlot,
             what + ": the next slot starts " + std::to_string(after) +
                 " cycles after the rise of slot_sync, expected 12 after a detection " +
                 std::to_string(kSyncSeenMin) + " to " + std::to_string(kSyncSeenMax) + " cycles after it");
}

// Slot sync arriving mid-slot
void test_slot_sync(Env& env) {
  auto groups = balanced_groups(env);
  setup(env);
  auto traffic = [&](uint64_t cycles) { random_traffic(env, groups, 0.4, cycles); };

  // Lock: the first pulse aligns the grid with one stretched SC
  traffic(600);
  env.apb_write(kRegSlotCtrl, 1u);
  uint64_t before = env.sc_stretched;
  env.run_until([&] { return env.cycle() == env.last_slot_cycle() + kSlot / 2; }, 100,
                "mid-slot position");
  uint64_t lock_cycle = env.cycle();
  expect_slot_after_edge(env, sync_pulse(env), "lock edge in mid-slot");
  traffic(240);
  env.expect(env.sc_stretched == before + 1, "lock did not stretch exactly one SC");
  env.expect((env.apb_read(kRegStatus) & 1u) != 0, "STATUS does not show lock");

  // Aligned pulses: same position in the slot
  auto pulse_at = [&](uint64_t offset, const char* realign = nullptr) {
    uint64_t now = env.cycle();
    uint64_t phase = (now - lock_cycle) % kSlot;
    uint64_t wait = (offset + kSlot - phase) % kSlot;
    traffic(0);
    env.run(wait);
    uint64_t rise = sync_pulse(env);
    if (realign) expect_slot_after_edge(env, rise, realign);
    uint64_t end = rise - 1 + kSlot * 6;
    if (env.cycle() < end) env.run(end - env.cycle());
  };
  for (int k = 0; k < 3; ++k) pulse_at(0);
  uint32_t mis0 = env.apb_read(kRegCntMisalign);
  uint32_t str0 = env.apb_read(kRegCntStretch);
  env.expect(mis0 == 0, "aligned pulses counted as misaligned");
  env.expect(str0 == 1, "CNT_STRETCH is not 1 after the lock");

  // A pulse mid-slot is counted and the grid stays
  before = env.sc_stretched;
  pulse_at(5);
  traffic(240);
  env.expect(env.apb_read(kRegCntMisalign) == mis0 + 1, "mid-slot pulse not counted");
  env.expect(env.sc_stretched == before, "mid-slot pulse moved the grid without auto realign");
  env.expect(((env.apb_read(kRegIntStatus) >> 6) & 1u) != 0, "misaligned interrupt cause not set");

  // Auto realign after two misaligned pulses. An aligned pulse first ends
  // the streak of the earlier misaligned one.
  pulse_at(0);
  env.apb_write(kRegSlotCtrl, (1u << 1) | (2u << 4));
  pulse_at(5);
  env.expect(env.sc_stretched == before, "realigned after one pulse with a count of two");
  pulse_at(5, "second misaligned edge");
  traffic(240);
  env.expect(env.sc_stretched == before + 1, "two misaligned pulses did not realign once");
  env.expect(env.apb_read(kRegCntStretch) == str0 + 1, "CNT_STRETCH did not step");

  finish_traffic(env);
  std::printf("  stretched SCs %" PRIu64 ", misaligned pulses %u\n", env.sc_stretched,
              env.apb_read(kRegCntMisalign));
  expect_traffic(env, per_port(100));
}

// ----------------------------------------------------------------------------
// Slot-sync lock alone
// ----------------------------------------------------------------------------
// The lock pulse comes three cycles after a slot start, in light traffic or
// with broadcast cells waiting in every input when the stretch falls.
//
// The burst puts 6 * kPorts copies on every output, and at 16 ports its
// 1,536 copies fill the whole congestion budget, so the cells decided while
// it drains may be pruned down to nothing and dropped with reason ADMIT.
// Such drops are allowed until every output has had one SC for each copy,
// and the verdict of each one is compared with the switch model.
void lock_in_traffic(Env& env, bool queued) {
  auto groups = balanced_groups(env);
  setup(env);
  random_traffic(env, groups, 0.3, 1200);

  const uint64_t burst_drain = queued ? 6 * kPorts * kSc : 0;
  env.apb_write(kRegSlotCtrl, 1u);
  if (queued) {
    env.opt.allow_admission_drops = true;
    for (int k = 0; k < 6; ++k) {
      for (int i = 0; i < kPorts; ++i) env.send(multicast(env, i, kGroupAll));
    }
    env.run(4 * kSlot);
  }
  uint64_t stretched = env.sc_stretched;
  env.run_until([&env] { return env.cycle() == env.last_slot_cycle() + 3; }, 2 * kSlot,
                "slot position of the pulse");
  expect_slot_after_edge(env, sync_pulse(env), "lock edge");
  random_traffic(env, groups, 0.3, burst_drain);
  env.opt.allow_admission_drops = false;
  random_traffic(env, groups, 0.3, 1200 - burst_drain);
  uint32_t status = env.apb_read(kRegStatus);
  uint32_t stretches = env.apb_read(kRegCntStretch);
  std::printf("  SCs stretched %" PRIu64 ", CNT_STRETCH %u, STATUS 0x%x\n", env.sc_stretched - stretched,
              stretches, status);
  env.expect(env.sc_stretched == stretched + 1, "lock did not stretch exactly one SC");
  env.expect(stretches == 1, "CNT_STRETCH is not 1 after the lock");
  env.expect((status & 1u) != 0, "STATUS does not show lock");
  finish_traffic(env);
  expect_traffic(env, 100);

  // Pruning is the only drop
  for (int p = 0; p < kPorts; ++p) {
    uint32_t errors = env.apb_read(port_reg(p, kCntDropErr));
    env.expect(errors == 0, "port " + std::to_string(p) + ": CNT_DROP_ERR reads " + std::to_string(errors));
  }
  if (queued) std::printf("  cells pruned while the burst drained: %" PRIu64 "\n", env.drops_seen);
}

void test_sync_lock(Env& env) { lock_in_traffic(env, false); }

void test_sync_lock_queued(Env& env) { lock_in_traffic(env, true); }

// ----------------------------------------------------------------------------
// Throughput and decision timing
// ----------------------------------------------------------------------------
enum class Pattern { kUniform, kTwoPorts };

// Offered output load of interface section 6.1: 19 copies every 20 slots
constexpr int    kLoadCopies       = 19;
constexpr int    kLoadSlots        = 20;
constexpr double kLoad             = static_cast<double>(kLoadCopies) / kLoadSlots;
constexpr double kSwitchLoadMargin = 0.005;
constexpr double kOutputLoadMargin = 0.02;

// Cards dealt in a shuffled order, the deck shuffled again once it is spent
class Deck {
 public:
  explicit Deck(std::vector<int> cards) : cards_(std::move(cards)), next_(cards_.size()) {}

  int draw(Env& env) {
    if (next_ == cards_.size()) {
      std::shuffle(cards_.begin(), cards_.end(), env.rng);
      next_ = 0;
    }
    return cards_[next_++];
  }

 private:
  std::vector<int> cards_;
  size_t next_;
};

// Arrivals of one input, so many cells in so many slots
Deck arrival_deck(int cells, int slots) {
  int common = std::gcd(cells, slots);
  std::vector<int> cards(static_cast<size_t>(slots / common), 0);
  std::fill_n(cards.begin(), cells / common, 1);
  return Deck(std::move(cards));
}

Deck range_deck(int first, int last) {
  std::vector<int> cards(static_cast<size_t>(last - first + 1));
  std::iota(cards.begin(), cards.end(), first);
  return Deck(std::move(cards));
}

// Both patterns of "Achieving 100% Throughput in a Two-Stage Multicast
// Switch", section IV.A, at exactly the offered load over the window. Arrivals,
// FCNs and fanouts come from shuffled decks, so the load cannot drift.
void throughput_run(Env& env, Pattern pattern, uint64_t cycles) {
  auto groups = balanced_groups(env);
  env.opt.tready_prob = 1.0;
  env.opt.credit_load = 255;
  env.opt.watchdog = 5000;
  setup(env);

  // Uniform: FCN uniform on 1..NUM_PORTS-1 (mean NUM_PORTS/2), so each input
  // offers load/(N/2) cells per slot. Two Ports: input 0 unicast, input 1
  // broadcast, each at load*N/(N+1).
  const bool uniform = pattern == Pattern::kUniform;
  const Deck arrival = uniform ? arrival_deck(2 * kLoadCopies, kLoadSlots * kPorts)
                               : arrival_deck(kLoadCopies * kPorts, kLoadSlots * (kPorts + 1));
  std::vector<Deck> arrivals(uniform ? kPorts : 2, arrival);
  Deck fcns = range_deck(1, kPorts - 1);
  std::vector<Deck> fanouts(static_cast<size_t>(kPorts), range_deck(0, kPorts - 1));

  // Measurement window
  env.measure_window = true;
  uint64_t offered = 0;
  uint64_t slots = 0;
  std::array<uint64_t, 32> offered_at{};
  auto offer = [&](Cell* c) {
    for (int o = 0; o < kPorts; ++o) offered_at[o] += (c->fanout >> o) & 1u;
    offered += static_cast<uint64_t>(popcount(c->fanout));
    env.send(c);
  };
  for (uint64_t t = 0; t < cycles; t += kSlot) {
    ++slots;
    if (uniform) {
      for (int i = 0; i < kPorts; ++i) {
        if (!arrivals[i].draw(env)) continue;
        int f = fcns.draw(env);
        int card = fanouts[f].draw(env);
        offer(f == 1 ? unicast(env, i, card) : multicast(env, i, groups[f][static_cast<size_t>(card)]));
      }
    } else {
      if (arrivals[0].draw(env)) offer(unicast(env, 0, fanouts[1].draw(env)));
      if (arrivals[1].draw(env)) offer(multicast(env, 1, kGroupAll));
    }
    env.run(kSlot);
  }
  env.measure_window = false;
  uint64_t delivered = env.window_copies_delivered;
  finish_traffic(env, 100000);

  // Offered load, whole switch and per output
  const double slot_count = static_cast<double>(slots);
  double offered_load = static_cast<double>(offered) / (slot_count * kPorts);
  double load_min = 1.0;
  double load_max = 0.0;
  for (int o = 0; o < kPorts; ++o) {
    double load = static_cast<double>(offered_at[o]) / slot_count;
    load_min = std::min(load_min, load);
    load_max = std::max(load_max, load);
  }
  double ratio = offered ? static_cast<double>(delivered) / static_cast<double>(offered) : 0.0;
  std::printf("  %s: offered output load %.4f (outputs %.4f to %.4f), copies offered %" PRIu64
              ", delivered in window %" PRIu64 ", delivered/offered %.4f, ingress drops %" PRIu64 "\n",
              uniform ? "Uniform" : "Two Ports", offered_load, load_min, load_max,
              offered, delivered, ratio, env.drops_seen);
  env.expect(std::fabs(offered_load - kLoad) <= kSwitchLoadMargin,
             "offered output load of the switch off 0.95 by more than 0.005");
  env.expect(std::fabs(load_min - kLoad) <= kOutputLoadMargin &&
                 std::fabs(load_max - kLoad) <= kOutputLoadMargin,
             "offered load of an output off 0.95 by more than 0.02");
  env.expect(ratio >= 0.99, "delivered rate more than 1% below the offered rate");

  uint32_t pruned = 0;
  for (int p = 0; p < kPorts; ++p) pruned += env.cong_pruned[p];
  env.expect(env.drops_seen == 0, "cells dropped at 0.95 load");
  env.expect(pruned == 0, "copies pruned by congestion at 0.95 load");
}

void check_decision_timing(Env& env) {
  std::printf("  decision timing: %" PRIu64 " SCs, %" PRIu64 " not 6 cycles, %" PRIu64
              " stretched, %" PRIu64 " decisions compared with the model, %" PRIu64
              " differing, %" PRIu64 " matches checked\n",
              env.sc_seen, env.sc_bad_period, env.sc_stretched, env.decisions_compared,
              env.decisions_skipped, env.matches_checked);
  env.expect(env.sc_bad_period == 0 && env.sc_stretched == 0, "SC grid not 6 cycles throughout");
  if (!env.model_linked()) {
    env.error("decision check cannot run: the selector model is not linked");
    return;
  }
  env.expect(env.decisions_compared + 2 >= env.sc_seen, "decisions not compared every SC");
  env.expect(env.decisions_skipped == 0, "decisions differ from the model");
  env.expect(env.matches_checked + 3 >= env.sc_seen, "matches not checked every SC");
}

uint64_t long_cycles() {
  const char* arg = Verilated::commandArgsPlusMatch("cycles=");
  if (arg && std::strlen(arg) > 8) return std::strtoull(arg + 8, nullptr, 10);
  return 200000;
}

void test_tput_uniform(Env& env) {
  throughput_run(env, Pattern::kUniform, long_cycles());
  check_decision_timing(env);
}

void test_tput_two_ports(Env& env) {
  throughput_run(env, Pattern::kTwoPorts, long_cycles());
  check_decision_timing(env);
}

// ----------------------------------------------------------------------------
// Fixed latency of uncontended unicast cells
// ----------------------------------------------------------------------------
void test_latency(Env& env) {
  setup(env);
  for (int k = 0; k < 200; ++k) {
    env.send(unicast(env, env.randint(0, kPorts - 1), env.randint(0, kPorts - 1)));
    env.drain(2000);
    env.run(env.randint(0, 20));
  }
  env.final_checks();
  env.check_counters();
  if (env.latencies.empty()) {
    env.error("no latency measured");
    return;
  }
  auto mm = std::minmax_element(env.latencies.begin(), env.latencies.end());
  std::map<uint64_t, int> histogram;
  for (uint64_t v : env.latencies) ++histogram[v];
  std::printf("  unicast latency from SC boundary to first egress beat: min %" PRIu64 " max %" PRIu64
              " cycles over %zu cells (limit 48); counts:",
              *mm.first, *mm.second, env.latencies.size());
  for (const auto& h : histogram) std::printf(" %" PRIu64 "x%d", h.first, h.second);
  std::printf("\n");
  if (!env.sel_latencies.empty()) {
    auto sm = std::minmax_element(env.sel_latencies.begin(), env.sel_latencies.end());
    std::printf("  same, counted from the selector's enqueue report: min %" PRIu64 " max %" PRIu64
                "\n",
                *sm.first, *sm.second);
  }
  int listed = 0;
  for (size_t k = 0; k < env.latencies.size() && listed < 8; ++k) {
    if (env.latencies[k] == *mm.first) continue;
    const Cell* c = env.latency_cells[k];
    std::printf("  cell %d/%u to output %d class %d: %" PRIu64 " cycles, enqueue report %" PRIu64
                " cycles before its SC boundary\n",
                c->input, c->serial, c->dest, c->cls, env.latencies[k],
                c->first_sc_cycle - c->enq_cycle);
    ++listed;
  }
  env.expect(*mm.first == *mm.second, "latency of uncontended unicast cells is not constant");
  env.expect(*mm.second <= 48, "latency above 48 cycles");
  env.expect(env.latencies.size() == 200, "latency not measured for every cell");
}

// ----------------------------------------------------------------------------
// Broadcast skew
// ----------------------------------------------------------------------------
void test_bcast_skew(Env& env) {
  env.set_group(kGroupAll, kAllPorts);
  setup(env);
  for (int k = 0; k < 40; ++k) {
    env.send(multicast(env, env.randint(0, kPorts - 1), kGroupAll));
    env.drain(4000);
    env.run(env.randint(0, 20));
  }
  env.final_checks();
  env.check_counters();
  if (env.skews.empty()) {
    env.error("no broadcast skew measured");
    return;
  }
  uint64_t worst = *std::max_element(env.skews.begin(), env.skews.end());
  std::printf("  broadcast skew of first egress beats: max %" PRIu64 " cycles over %zu cells (limit 12)\n",
              worst, env.skews.size());
  env.expect(worst <= 12, "broadcast copies start more than 12 cycles apart");
  env.expect(env.skews.size() == 40, "skew not measured for every cell");
}

// ----------------------------------------------------------------------------
// Test table
// ----------------------------------------------------------------------------
struct TestEntry {
  const char* name;
  void (*run)(Env&);
  uint64_t seed;
};

const TestEntry kTests[] = {
    {"unicast", test_unicast, 101},
    {"multicast", test_multicast, 102},
    {"broadcast", test_broadcast, 103},
    {"ptr_wrap", test_ptr_wrap, 104},
    {"bcast_vs_unicast", test_bcast_vs_unicast, 105},
    {"errors", test_errors, 106},
    {"xoff", test_xoff, 107},
    {"random_mixed", test_random_mixed, 108},
    {"credit_exhaust", test_credit_exhaust, 109},
    {"mid_buf_full", test_mid_buf_full, 122},
    {"mid_buf_top", test_mid_buf_top, 124},
    {"commit_lookups", test_commit_lookups, 123},
    {"group_ecc", tb::test_group_ecc, 125},
    {"sync_lock", test_sync_lock, 126},
    {"sync_lock_queued", test_sync_lock_queued, 127},
    {"core_reset", test_core_reset, 110},
    {"apb_reset", test_apb_reset, 111},
    {"slot_sync", test_slot_sync, 112},
    {"tput_uniform", test_tput_uniform, 113},
    {"tput_two_ports", test_tput_two_ports, 114},
    {"latency", test_latency, 115},
    {"bcast_skew", test_bcast_skew, 116},
    {"group_commit", tb::test_group_commit, 117},
    {"ecc_kill", tb::test_ecc_kill, 118},
    {"anon_timeout", tb::test_anon_timeout, 119},
    {"anon_trickle", tb::test_anon_trickle, 161},
    {"loss_bound", tb::test_loss_bound, 162},
    {"stall_output", tb::test_stall_output, 120},
    {"prune_order", tb::test_prune_order, 121},
    {"reserve_return", test_reserve_return, 122},
    {"bcast_stall", tb::test_bcast_stall, 125},
    {"bcast_stall_seed127", tb::test_bcast_stall, 127},
    {"bcast_stall_pinned", tb::test_bcast_stall_pinned, 129},
    {"desc_reserve", tb::test_desc_reserve, 123},
    {"ecc_log", tb::test_ecc_log, 124},
    {"multi_stall", tb::test_multi_stall, 131},
    {"irq_pin", tb::test_irq_pin, 132},
    {"reset_ports", tb::test_reset_ports, 133},
    {"low_share", tb::test_low_share, 134},
    {"ecc_arrays", tb::test_ecc_arrays, 135},
    {"ib_desc_loss", tb::test_ib_desc_loss, 136},
    {"ib_desc_fatal", tb::test_ib_desc_fatal, 137},
    {"link_fatal", tb::test_link_fatal, 138},
    {"inject_refused", tb::test_inject_refused, 139},
    {"ob_link_ecc", tb::test_ob_link_ecc, 140},
    {"ob_free_ecc", tb::test_ob_free_ecc, 141},
    {"ib_free_fatal", tb::test_ib_free_fatal, 142},
    {"mb_free_fatal", tb::test_mb_free_fatal, 143},
    {"word_ecc_single", tb::test_word_ecc_single, 144},
    {"word_ecc_double", tb::test_word_ecc_double, 145},
    {"core_reset_response", tb::test_core_reset_response, 146},
    {"group_ecc_rate", tb::test_group_ecc_rate, 147},
    {"ib_ring_laps", tb::test_ib_ring_laps, 146},
    {"ecc_copy_corr", tb::test_ecc_copy_corr, 146},
    {"ecc_same_cycle", tb::test_ecc_same_cycle, 147},
    {"stress_backpressure", tb::test_stress_backpressure, 146},
    {"sync_pin_delay", tb::test_sync_pin_delay, 148},
    {"sync_lock_first", tb::test_sync_lock_first, 151},
    {"sync_reset_high", tb::test_sync_reset_high, 149},
    {"core_reset_hold", tb::test_core_reset_hold, 150},
    {"group_swap", tb::test_group_swap, 148},
    {"line_rate", tb::test_line_rate, 158},
    {"no_slot", tb::test_no_slot, 159},
    {"reg_map", tb::test_reg_map, 152},
    {"class_map", tb::test_class_map, 153},
    {"class_limit", tb::test_class_limit, 154},
    {"w1c_event", tb::test_w1c_event, 155},
    {"ecc_sources", tb::test_ecc_sources, 156},
    {"sync_pending", tb::test_sync_pending, 157},
    {"age_starve", tb::test_age_starve, 160},
    {"slot_reuse", tb::test_slot_reuse, 162},
    {"limit_lower", tb::test_limit_lower, 163},
    {"anon_cross", tb::test_anon_cross, 164},
    {"anon_cross_trickle", tb::test_anon_cross_trickle, 165},
    {"anon_stalled_head", tb::test_anon_stalled_head, 166},
    {"stall_two_lossy", tb::test_stall_two_lossy, 167},
    {"stall_two_lossy_trickle", tb::test_stall_two_lossy_trickle, 168},
    {"reserve_starve", tb::test_reserve_starve, 169},
    {"held_two_lossy", tb::test_held_two_lossy, 170},
    {"hold_two_lossy", tb::test_hold_two_lossy, 171},
    {"aged_low", tb::test_aged_low, 172},
};

}  // namespace

double sc_time_stamp() { return 0; }

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const char* arg = Verilated::commandArgsPlusMatch("test=");
  if (!arg || std::strlen(arg) <= 6) {
    std::printf("usage: +test=NAME [+seed=N] [+cycles=N]; tests:");
    for (const TestEntry& t : kTests) std::printf(" %s", t.name);
    std::printf("\n0 passed, 1 failed\n");
    return 2;
  }
  std::string name(arg + 6);
  const TestEntry* entry = nullptr;
  for (const TestEntry& t : kTests) {
    if (name == t.name) entry = &t;
  }
  if (!entry) {
    std::printf("unknown test %s\n0 passed, 1 failed\n", name.c_str());
    return 2;
  }
  uint64_t seed = entry->seed;
  const char* seed_arg = Verilated::commandArgsPlusMatch("seed=");
  if (seed_arg && std::strlen(seed_arg) > 6) seed = std::strtoull(seed_arg + 6, nullptr, 10);

  bool pass = false;
  {
    Env env(name, seed, argc, argv);
    std::printf("[%s] seed %" PRIu64 ", %d ports, selector model %s\n", name.c_str(), seed, kPorts,
                env.model_linked() ? "linked" : "not linked");
    try {
      entry->run(env);
    } catch (const TestFail& e) {
      env.error(e.what());
    }
    pass = env.errors() == 0;
    std::printf("[%s] %s after %" PRIu64 " cycles, %d errors\n", name.c_str(), pass ? "PASS" : "FAIL",
                env.cycle(), env.errors());
  }
  std::printf("%d passed, %d failed\n", pass ? 1 : 0, pass ? 0 : 1);
  return pass ? 0 : 1;
}
