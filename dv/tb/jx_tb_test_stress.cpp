// ============================================================================
// jx_tb_test_stress.cpp : saturated traffic with every egress held back
// ============================================================================

#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <numeric>
#include <string>
#include <vector>

#include "jx_tb_env.h"

namespace tb {

namespace {

constexpr int kGroupBroadcast = 4095;
constexpr int kGroupRotating  = 4000;
constexpr int kRotating       = 4;
constexpr uint32_t kStatusCommit = 1u << 1;

// Group of random fanout with at least one port
uint32_t random_fanout(Env& env) {
  uint32_t fanout = 0;
  while (fanout == 0) {
    int fcn = env.randint(1, kPorts);
    std::vector<int> perm(kPorts);
    std::iota(perm.begin(), perm.end(), 0);
    std::shuffle(perm.begin(), perm.end(), env.rng);
    for (int k = 0; k < fcn; ++k) fanout |= 1u << perm[static_cast<size_t>(k)];
  }
  return fanout;
}

// A cell has passed its group lookup once the ingress has reported on it
bool looked_up(const Cell* cell) {
  return cell->state != CellState::kQueued && cell->state != CellState::kSending &&
         cell->state != CellState::kSent;
}

// Rotating groups, one of them out of use while it is rewritten
struct Rotation {
  std::vector<int> ids;
  std::vector<uint32_t> fanout;
  std::vector<std::vector<const Cell*>> cells;
  int retired = -1;
  int state = 0;  // 0 in use, 1 waiting for lookups, 2 commit copy
  uint64_t commits = 0;
  uint64_t cells_after_commit = 0;
};

}  // namespace

// ----------------------------------------------------------------------------
// Every egress back-pressured, XOFF, group rewrites, both classes saturated
// ----------------------------------------------------------------------------
void test_stress_backpressure(Env& env) {
  const uint64_t kLoadCycles = 36000;
  const uint64_t kCommits = 10;
  const int kRewriteSlots = 25;
  const uint32_t kAgeLimit = 4;
  const int kHoldLimit = 8;

  // Balanced groups of FCN 1 to NUM_PORTS-1, broadcast and the rotating set
  std::vector<int> fixed;
  int next_group = 1;
  for (int f = 1; f < kPorts; ++f) {
    std::vector<int> perm(kPorts);
    std::iota(perm.begin(), perm.end(), 0);
    std::shuffle(perm.begin(), perm.end(), env.rng);
    uint32_t fanout = 0;
    for (int j = 0; j < f; ++j) fanout |= 1u << perm[static_cast<size_t>(j)];
    env.set_group(next_group, fanout);
    fixed.push_back(next_group++);
  }
  env.set_group(kGroupBroadcast, kAllPorts);
  fixed.push_back(kGroupBroadcast);
  Rotation rot;
  for (int k = 0; k < kRotating; ++k) {
    rot.ids.push_back(kGroupRotating + k);
    rot.fanout.push_back(random_fanout(env));
    rot.cells.emplace_back();
    env.set_group(rot.ids.back(), rot.fanout.back());
  }

  // Scarce credits, tready low half the time, XOFF honored by the line card
  // and ageing on
  env.opt.tready_prob = 0.5;
  env.opt.gap_prob = 0.1;
  env.opt.credit_load = 3;
  env.opt.credit_delay_min = 10;
  env.opt.credit_delay_max = 60;
  env.opt.honor_xoff = true;
  env.opt.allow_admission_drops = true;
  env.opt.watchdog = 60000;
  env.cfg_age_enable = true;
  env.cfg_hold_limit = kHoldLimit;
  for (int p = 0; p < kPorts; ++p) env.xoff_thresh[p] = 0x01030103u;
  env.power_on_reset();
  env.configure();

  // Short age limit, because the outputs and not the selector hold the cells
  // back, and heads rarely wait the reset limit of 256 SCs
  env.apb_write(kRegAge, kAgeLimit | (static_cast<uint32_t>(kHoldLimit) << 16));
  uint64_t age_picks = 0;
#ifdef JX_HAVE_SEL_MODEL
  env.sc_hook = [&](const ScRecord&) {
    if (env.have_selector_prediction() && env.selector_prediction().age_pick >= 0) ++age_picks;
  };
#endif

  // Saturated ingress, half of it multicast and a fifth to the rotating set.
  // The load runs until the last of its commits, because a commit copy takes
  // thousands of cycles.
  uint64_t end = env.cycle() + kLoadCycles;
  int slot = 0;
  while (env.cycle() < end || rot.commits < kCommits) {
    if (env.cycle() > end + 200000) throw TestFail("group commits stay busy under traffic");
    for (int i = 0; i < kPorts; ++i) {
      while (env.queued(i) < 2) {
        double pick = env.uniform();
        int prio = env.randint(0, 7);
        if (pick < 0.5) {
          env.send(env.new_cell(i, prio, false, env.randint(0, kPorts - 1)));
        } else if (pick < 0.8) {
          int g = fixed[static_cast<size_t>(env.randint(0, static_cast<int>(fixed.size()) - 1))];
          env.send(env.new_cell(i, prio, true, g));
        } else {
          int k = env.randint(0, kRotating - 1);
          if (k == rot.retired) k = (k + 1) % kRotating;
          Cell* c = env.new_cell(i, prio, true, rot.ids[static_cast<size_t>(k)]);
          rot.cells[static_cast<size_t>(k)].push_back(c);
          if (rot.commits > 0) ++rot.cells_after_commit;
          env.send(c);
        }
      }
    }
    env.run(kSlot);
    ++slot;

    // Rewrite one rotating group at a time. The testbench takes the fanout of
    // a multicast cell when it creates the cell, so the group is kept out of
    // use from before the write until the commit copy has ended.
    if (rot.state == 0 && slot % kRewriteSlots == 0) {
      rot.retired = static_cast<int>(rot.commits % kRotating);
      rot.state = 1;
    } else if (rot.state == 1) {
      auto& list = rot.cells[static_cast<size_t>(rot.retired)];
      if (std::all_of(list.begin(), list.end(), looked_up)) {
        list.clear();
        uint32_t fanout = random_fanout(env);
        rot.fanout[static_cast<size_t>(rot.retired)] = fanout;
        env.apb_write(kGroupShadow + 4u * static_cast<uint32_t>(rot.ids[static_cast<size_t>(rot.retired)]),
                      fanout);
        env.apb_write(kRegGtCommit, 1);
        rot.state = 2;
      }
    } else if (rot.state == 2 && (env.apb_read(kRegStatus) & kStatusCommit) == 0) {
      int id = rot.ids[static_cast<size_t>(rot.retired)];
      uint32_t fanout = rot.fanout[static_cast<size_t>(rot.retired)];
      uint32_t active = env.apb_read(kGroupActive + 4u * static_cast<uint32_t>(id));
      env.expect(active == fanout, "group " + std::to_string(id) + " reads " + hex(active) +
                                       " after its commit, expected " + hex(fanout));
      env.set_group(id, fanout);
      ++rot.commits;
      rot.retired = -1;
      rot.state = 0;
    }
  }

  // Every egress released, then a full drain
  env.sc_hook = nullptr;
  env.opt.tready_prob = 1.0;
  env.drain(400000);
  env.final_checks();
  env.check_counters();

  int xoff_ports = 0;
  for (int p = 0; p < kPorts; ++p) {
    if (env.xoff_rises[p] > 0 && env.xoff_falls[p] > 0) ++xoff_ports;
  }
  uint64_t pruned = 0;
  uint64_t sent[2] = {0, 0};
  for (int p = 0; p < kPorts; ++p) {
    pruned += env.cong_pruned[p];
    sent[0] += env.tx(p, 0);
    sent[1] += env.tx(p, 1);
  }
  std::printf("  cells delivered %" PRIu64 ", copies %" PRIu64 ", ingress drops %" PRIu64
              ", copies pruned %" PRIu64 "\n",
              env.cells_delivered, env.copies_delivered, env.drops_seen, pruned);
  std::printf("  copies sent per class %" PRIu64 " high, %" PRIu64 " low\n", sent[0], sent[1]);
  std::printf("  group commits %" PRIu64 ", cells to rewritten groups %" PRIu64
              ", ports with XOFF raised and dropped %d of %d\n",
              rot.commits, rot.cells_after_commit, xoff_ports, kPorts);
  std::printf("  age picks %" PRIu64 ", age holds %" PRIu64 " in %" PRIu64 " runs, longest %d\n", age_picks,
              env.hold_pulses, env.hold_runs, env.hold_run_max);
  std::printf("  SCs %" PRIu64 ", decisions compared %" PRIu64 ", differing %" PRIu64
              ", model SCs compared %" PRIu64 ", matches checked %" PRIu64 "\n",
              env.sc_seen, env.decisions_compared, env.decisions_skipped, env.model_scs_compared,
              env.matches_checked);
  env.expect(sent[0] > 0 && sent[1] > 0, "a class sent no copy");
#ifdef JX_HAVE_SEL_MODEL
  env.expect(age_picks > 0, "no age pick under the short age limit");
#endif
  env.expect(rot.cells_after_commit > 0, "no cell sent to a rewritten group");
  env.expect(xoff_ports == kPorts, "XOFF did not rise and fall on every port");
  env.expect(env.xoff_state() == 0, "XOFF still raised after the traffic drained");
  env.expect(env.cells_delivered >= per_port(4000),
             "only " + std::to_string(env.cells_delivered) + " cells delivered");
}

}  // namespace tb
