// ============================================================================
// jx_tb_test_fault.cpp : group commit, ECC, loss and stall tests
// ============================================================================

#include <algorithm>
#include <deque>
#include <cinttypes>
#include <cstring>
#include <numeric>
#include <string>
#include <vector>

#include "jx_tb_env.h"
#include "jx_tb_loss.h"

namespace tb {

namespace {

uint32_t sum_of(const std::array<uint32_t, 32>& v) {
  uint32_t total = 0;
  for (int p = 0; p < kPorts; ++p) total += v[p];
  return total;
}

// Random FCN 1..NUM_PORTS groups, numbered from 1
std::vector<int> random_groups(Env& env, int count) {
  std::vector<int> ids;
  for (int g = 1; g <= count; ++g) {
    int fcn = env.randint(2, kPorts);
    std::vector<int> perm(kPorts);
    std::iota(perm.begin(), perm.end(), 0);
    std::shuffle(perm.begin(), perm.end(), env.rng);
    uint32_t fanout = 0;
    for (int k = 0; k < fcn; ++k) fanout |= 1u << perm[k];
    env.set_group(g, fanout);
    ids.push_back(g);
  }
  return ids;
}

// Mixed traffic, load in cells per input per slot
void mixed_traffic(Env& env, Tracker& tracker, const std::vector<int>& groups, double load,
                   uint64_t cycles) {
  for (uint64_t t = 0; t < cycles; t += kSlot) {
    for (int i = 0; i < kPorts; ++i) {
      if (env.uniform() >= load) continue;
      if (env.uniform() < 0.5 || groups.empty()) {
        tracker.send(env, env.new_cell(i, env.randint(0, 7), false, env.randint(0, kPorts - 1)));
      } else {
        int g = groups[static_cast<size_t>(env.randint(0, static_cast<int>(groups.size()) - 1))];
        tracker.send(env, env.new_cell(i, env.randint(0, 7), true, g));
      }
    }
    env.run(kSlot);
  }
}

void expect_delivered(Env& env, uint64_t cells) {
  env.expect(env.cells_delivered >= cells, "only " + std::to_string(env.cells_delivered) +
                                               " cells delivered, expected at least " +
                                               std::to_string(cells));
}

}  // namespace

// ----------------------------------------------------------------------------
// Group table commit under traffic
// ----------------------------------------------------------------------------
void test_group_commit(Env& env) {
  const int group_a = 10;
  const int group_b = 11;
  const int group_probe = 4000;
  // Disjoint fanouts, with their 4-port counterparts
  const bool wide = kPorts > 8;
  const uint32_t old_a = wide ? 0x000Fu : 0x3u;
  const uint32_t new_a = wide ? 0x1F00u : 0xCu;
  const uint32_t fanout_b = wide ? 0x00F0u : 0x6u;
  const uint32_t shadow_b = wide ? 0x8001u : 0x9u;
  const uint32_t refused = wide ? 0x0200u : 0x8u;
  env.set_group(group_a, old_a);
  env.set_group(group_b, fanout_b);
  env.set_group(group_probe, 0x0003u);
  env.opt.watchdog = 400000;
  start(env);
  Tracker tracker;

  // Shadow writes while traffic to the same groups runs
  for (int round = 0; round < 40; ++round) {
    for (int i = 0; i < kPorts; i += 2) {
      tracker.send(env, env.new_cell(i, env.randint(0, 7), true, round % 2 ? group_a : group_b));
    }
    if (round == 10) env.apb_write(kGroupShadow + 4u * group_b, shadow_b);
    if (round == 20) env.apb_write(kGroupShadow + 4u * group_b, fanout_b);
    env.run(kSlot);
  }
  env.expect(env.apb_read(kGroupActive + 4u * group_b) == fanout_b,
             "active entry follows a shadow write before any commit");

  // Commit with a shadow write and a second commit during the copy
  env.apb_write(kGroupShadow + 4u * group_probe, 0x0007u);
  env.apb_write(kRegGtCommit, 1);
  uint32_t status = env.apb_read(kRegStatus);
  bool busy = (status & 0x2u) != 0;
  env.expect(busy, "STATUS shows no commit in progress right after GT_COMMIT");
  bool err_write = false;
  bool err_commit = false;
  env.apb_write(kGroupShadow + 4u * group_probe, refused, &err_write);
  env.apb_write(kRegGtCommit, 1, &err_commit);
  bool still_busy = (env.apb_read(kRegStatus) & 0x2u) != 0;
  std::printf("  commit busy %d, shadow write during copy PSLVERR %d, commit during copy PSLVERR %d\n",
              busy ? 1 : 0, err_write ? 1 : 0, err_commit ? 1 : 0);
  env.expect(still_busy, "commit copy ended before the refused accesses were checked");
  env.expect(err_write, "shadow write during the commit copy completed without PSLVERR");
  env.expect(err_commit, "commit during the commit copy completed without PSLVERR");
  uint64_t commit_start = env.cycle();
  env.run_until([&env] { return (env.apb_read(kRegStatus) & 0x2u) == 0; }, 400000, "commit copy");
  std::printf("  commit copy took about %" PRIu64 " cycles\n", env.cycle() - commit_start);
  uint32_t probe_shadow = env.apb_read(kGroupShadow + 4u * group_probe);
  uint32_t probe_active = env.apb_read(kGroupActive + 4u * group_probe);
  env.expect(probe_shadow == 0x0007u,
             "refused shadow write changed the shadow entry (" + hex(probe_shadow) + ")");
  env.expect(probe_active == 0x0007u,
             "active entry after the commit is " + hex(probe_active) + ", expected 0x7");
  env.set_group(group_probe, 0x0007u);

  // Rewrite group A while its cells are held in the switch by a stopped egress
  env.opt.tready_prob = 0.0;
  Tracker old_cells;
  for (int round = 0; round < 12; ++round) {
    for (int i = 0; i < kPorts; i += 3) {
      old_cells.send(env, env.new_cell(i, env.randint(0, 7), true, group_a));
    }
    env.run(kSlot);
  }
  env.run_until(
      [&] {
        for (const Cell* c : old_cells.cells) {
          if (c->state != CellState::kAdmitted && c->state != CellState::kDropped) return false;
        }
        return true;
      },
      20000, "admission of the cells of the old group entry");
  env.apb_write(kGroupShadow + 4u * group_a, new_a);
  env.apb_write(kRegGtCommit, 1);
  env.run_until([&env] { return (env.apb_read(kRegStatus) & 0x2u) == 0; }, 400000, "second commit");
  env.expect(env.apb_read(kGroupActive + 4u * group_a) == new_a, "second commit did not take");
  env.set_group(group_a, new_a);
  int undelivered = 0;
  for (const Cell* c : old_cells.cells) undelivered += c->delivered != c->pruned;
  Tracker new_cells;
  for (int round = 0; round < 12; ++round) {
    for (int i = 1; i < kPorts; i += 3) {
      new_cells.send(env, env.new_cell(i, env.randint(0, 7), true, group_a));
    }
    env.run(kSlot);
  }
  env.opt.tready_prob = 1.0;
  env.drain(200000);

  int old_ok = 0;
  int new_ok = 0;
  for (const Cell* c : old_cells.cells) {
    if (c->state == CellState::kDropped) continue;
    if (c->pruned == old_a && c->delivered == old_a) {
      ++old_ok;
    } else {
      env.error(cell_name(c) + " admitted before the rewrite went to " + hex(c->delivered) +
                ", expected " + hex(old_a));
    }
  }
  for (const Cell* c : new_cells.cells) {
    if (c->state == CellState::kDropped) continue;
    if (c->pruned == new_a && c->delivered == new_a) {
      ++new_ok;
    } else {
      env.error(cell_name(c) + " admitted after the rewrite went to " + hex(c->delivered) +
                ", expected " + hex(new_a));
    }
  }
  std::printf("  cells held at the rewrite %d (still undelivered %d), old fanout kept %d of %zu, "
              "new fanout used %d of %zu\n",
              static_cast<int>(old_cells.cells.size()), undelivered, old_ok, old_cells.cells.size(),
              new_ok, new_cells.cells.size());
  env.expect(undelivered > 0, "no cell of the group was still queued at the rewrite");
  env.final_checks();
  env.check_counters();
  expect_delivered(env, per_port(200));
}

// ----------------------------------------------------------------------------
// ECC injection under traffic
// ----------------------------------------------------------------------------
void test_ecc_kill(Env& env) {
  auto groups = random_groups(env, 48);

  // Mixed traffic at about 0.6 cells per output and slot, which stays below
  // the congestion threshold at every size. Half the cells are unicast and
  // half take a group of FCN 2 to NUM_PORTS.
  const double mean_fcn = (1.0 + (2.0 + kPorts) / 2.0) / 2.0;
  const double load = 0.6 / mean_fcn;
  env.opt.watchdog = kNoWatchdog;
  start(env);

  // The loss timer must play no part in skipping a killed copy
  env.apb_write(kRegLossTimeout, 0xFFFF);
  int_take(env);
  Tracker tracker;
  std::array<uint32_t, 32> loss_base = read_loss(env);
  uint32_t corr_base = env.apb_read(kRegCntEccCorr);
  uint32_t uncorr_base = env.apb_read(kRegCntEccUncorr);

  // Single-bit errors are corrected
  const uint32_t single_targets[] = {kEccTargetInput + fold(5), kEccTargetMid + fold(3),
                                     kEccTargetOutput + fold(2)};
  for (uint32_t target : single_targets) {
    env.apb_write(kRegEccInject, target);
    mixed_traffic(env, tracker, groups, load, 1200);
  }
  settle(env, tracker, 4000, 100000);
  uint32_t corr = env.apb_read(kRegCntEccCorr) - corr_base;
  uint32_t uncorr = env.apb_read(kRegCntEccUncorr) - uncorr_base;
  uint32_t status = int_take(env);
  std::printf("  single-bit: corrected %u, uncorrectable %u, INT_STATUS %s, copies missing %d\n", corr,
              uncorr, hex(status).c_str(), tracker.missing());
  // A word read by several copy reads of one cell is corrected at each read
  env.expect(corr >= 3, "CNT_ECC_CORR rose by " + std::to_string(corr) + ", expected at least 3");
  env.expect(uncorr == 0, "single-bit injections counted as uncorrectable");
  env.expect((status & kIntEccCorr) != 0, "INT_STATUS bit 0 not set by corrected errors");
  env.expect((status & (kIntEccUncorr | kIntKill | kIntFatal)) == 0,
             "single-bit injections raised an uncorrectable, kill or fatal cause");
  env.expect(tracker.missing() == 0, "copies lost after single-bit injections");
  env.expect(tracker.all_resolved(), "cells outstanding after single-bit injections");
  check_loss_counts(env, tracker, loss_base, "single-bit");

  // Double-bit errors in a middle buffer and an input buffer kill copies
  struct Kill {
    uint32_t target;
    const char* name;
  };
  const int kill_mid = fold(6);
  const int kill_input = fold(9);
  const std::string mid_name = "middle buffer " + std::to_string(kill_mid);
  const std::string input_name = "input buffer " + std::to_string(kill_input);
  const Kill kills[] = {{kEccTargetMid + static_cast<uint32_t>(kill_mid), mid_name.c_str()},
                        {kEccTargetInput + static_cast<uint32_t>(kill_input), input_name.c_str()}};
  for (const Kill& kill : kills) {
    int missing_before = tracker.missing();
    std::vector<uint32_t> missing_mask_before;
    for (const Cell* c : tracker.cells) missing_mask_before.push_back(missing_of(c));
    uint32_t log_before = env.apb_read(kRegCntEccUncorr);
    env.apb_write(kRegEccInject, kill.target | kInjectDouble);
    uint64_t inject_cycle = env.cycle();
    mixed_traffic(env, tracker, groups, load, 1200);

    // Every other copy leaves without waiting for the loss timer
    settle(env, tracker, 3000, 60000);
    uint64_t settle_cycles = env.cycle() - inject_cycle;
    uint32_t log = env.apb_read(kRegEccLog);
    uint32_t uncorr_now = env.apb_read(kRegCntEccUncorr) - log_before;
    status = int_take(env);
    int killed = tracker.missing() - missing_before;
    std::vector<Cell*> hit;
    for (size_t k = 0; k < tracker.cells.size(); ++k) {
      uint32_t before = k < missing_mask_before.size() ? missing_mask_before[k] : 0;
      if (missing_of(tracker.cells[k]) != before) hit.push_back(tracker.cells[k]);
    }
    std::printf("  %s: copies killed %d in %zu cells, ECC_LOG %s, uncorrectable %u, INT_STATUS %s, "
                "settled in %" PRIu64 " cycles\n",
                kill.name, killed, hit.size(), hex(log).c_str(), uncorr_now, hex(status).c_str(),
                settle_cycles);
    env.expect(killed >= 1, std::string(kill.name) + ": no copy was killed");
    env.expect(hit.size() == 1, std::string(kill.name) + ": copies missing in " +
                                    std::to_string(hit.size()) + " cells, expected one cell");
    // A poisoned input-buffer cell loses every copy and a middle-buffer word
    // one copy. Only a loss of that shape leaves the scoreboard.
    std::vector<Cell*> spec_loss;
    for (Cell* c : hit) {
      int lost = popcount(missing_of(c));
      std::printf("    %s fanout %s delivered %s\n", cell_name(c).c_str(), hex(c->pruned).c_str(),
                  hex(c->delivered).c_str());
      bool as_spec;
      if (kill.target == kEccTargetInput + static_cast<uint32_t>(kill_input)) {
        env.expect(c->input == kill_input, cell_name(c) + " lost copies after an " + input_name + " error");
        env.expect(c->delivered == 0, cell_name(c) + " sent some copies after its input-buffer word failed");
        as_spec = c->input == kill_input && c->delivered == 0;
      } else {
        env.expect(lost == 1, cell_name(c) + " lost " + std::to_string(lost) +
                                  " copies after one middle-buffer word failed");
        as_spec = lost == 1;
      }
      if (as_spec) spec_loss.push_back(c);
    }
    env.expect(uncorr_now >= 1, std::string(kill.name) + ": CNT_ECC_UNCORR did not rise");
    env.expect((log & kEccLogValid) && (log & kEccLogUncorr) && (log & kEccLogSource) == kill.target,
               std::string(kill.name) + ": ECC_LOG reads " + hex(log));
    env.expect((status & kIntEccUncorr) && (status & kIntKill),
               std::string(kill.name) + ": INT_STATUS bits 1 and 3 not both set");
    env.expect((status & (kIntLossTimeout | kIntLate | kIntFatal)) == 0,
               std::string(kill.name) + ": loss timeout, late discard or fatal cause raised");
    env.expect(settle_cycles < 20000, std::string(kill.name) + ": remaining copies waited " +
                                          std::to_string(settle_cycles) + " cycles");
    std::vector<const Cell*> open;
    for (const Cell* c : tracker.cells) {
      if (!resolved(c) && missing_of(c) == 0) open.push_back(c);
    }
    env.expect(open.empty(), std::string(kill.name) + ": " + std::to_string(open.size()) +
                                 " cells still outstanding without a loss");
    check_loss_counts(env, tracker, loss_base, kill.name);
    for (Cell* c : spec_loss) tracker.write_off(env, c);
  }

  // Every output's credits came back: a full burst to every output drains
  Tracker burst;
  for (int round = 0; round < 24; ++round) {
    for (int i = 0; i < kPorts; ++i) {
      burst.send(env, env.new_cell(i, env.randint(0, 7), false, (i + round) % kPorts));
      tracker.cells.push_back(burst.cells.back());
    }
    env.run(kSlot);
  }
  settle(env, burst, 3000, 60000);
  env.expect(burst.all_resolved() && burst.missing() == 0,
             "a burst after the kills did not drain: " + std::to_string(burst.missing()) +
                 " copies missing");
  std::printf("  burst after the kills: %zu cells, all delivered %d\n", burst.cells.size(),
              burst.all_resolved() ? 1 : 0);

  // An uncorrectable output-buffer word leaves with tuser on its last beat
  const int bad_out = fold(4);
  const std::string out_name = "output buffer " + std::to_string(bad_out);
  uint32_t uncorr_before = env.apb_read(kRegCntEccUncorr);
  uint64_t bad_before = env.bad_frames;
  int missing_before = tracker.missing();
  env.apb_write(kRegEccInject, (kEccTargetOutput + static_cast<uint32_t>(bad_out)) | kInjectDouble);
  for (int round = 0; round < 8; ++round) {
    tracker.send(env, env.new_cell(round % kPorts, 7, false, bad_out));
    env.run(kSlot);
  }
  settle(env, tracker, 3000, 60000);
  uint32_t log = env.apb_read(kRegEccLog);
  status = int_take(env);
  uint32_t uncorr_out = env.apb_read(kRegCntEccUncorr) - uncorr_before;
  std::printf("  %s: ECC_LOG %s, uncorrectable %u, INT_STATUS %s, copies missing %d\n",
              out_name.c_str(), hex(log).c_str(), uncorr_out, hex(status).c_str(),
              tracker.missing() - missing_before);
  env.expect(uncorr_out >= 1, out_name + ": CNT_ECC_UNCORR did not rise");
  env.expect((log & kEccLogSource) == kEccTargetOutput + static_cast<uint32_t>(bad_out) && (log & kEccLogUncorr),
             out_name + ": ECC_LOG reads " + hex(log));
  env.expect(tracker.missing() == missing_before, out_name + ": a copy was lost");
  env.expect(env.bad_frames == bad_before + 1, out_name + ": " +
                                                   std::to_string(env.bad_frames - bad_before) +
                                                   " frames with tuser, expected one");
  env.expect((status & (kIntKill | kIntLossTimeout | kIntLate | kIntFatal)) == 0,
             out_name + ": a kill, timeout, late or fatal cause was raised");
  check_loss_counts(env, tracker, loss_base, out_name.c_str());
  env.final_checks();
  env.check_counters();
  expect_delivered(env, per_port(1000));
}

// ----------------------------------------------------------------------------
// ECC log of one uncorrectable middle-buffer word
// ----------------------------------------------------------------------------
void test_ecc_log(Env& env) {
  env.opt.watchdog = kNoWatchdog;
  start(env);
  env.apb_write(kRegLossTimeout, 0xFFFF);
  int_take(env);
  std::array<uint32_t, 32> loss_base = read_loss(env);
  uint32_t uncorr_base = env.apb_read(kRegCntEccUncorr);
  const uint32_t target = kEccTargetMid + static_cast<uint32_t>(fold(2));
  env.apb_write(kRegEccInject, target | kInjectDouble);
  Tracker tracker;
  for (int round = 0; round < 24; ++round) {
    for (int i = 0; i < kPorts; ++i) {
      tracker.send(env, env.new_cell(i, env.randint(0, 7), false, (i + round) % kPorts));
    }
    env.run(kSlot);
  }
  settle(env, tracker, 3000, 40000);
  uint32_t log = env.apb_read(kRegEccLog);
  uint32_t uncorr = env.apb_read(kRegCntEccUncorr) - uncorr_base;
  uint32_t status = int_take(env);
  std::printf("  ECC_LOG %s, uncorrectable %u, INT_STATUS %s, copies lost %d\n", hex(log).c_str(),
              uncorr, hex(status).c_str(), tracker.missing());
  env.expect(log == (kEccLogValid | kEccLogUncorr | target),
             "ECC_LOG reads " + hex(log) + ", expected " + hex(kEccLogValid | kEccLogUncorr | target));
  env.expect(uncorr >= 1, "CNT_ECC_UNCORR did not rise");
  env.expect((status & (kIntEccUncorr | kIntKill)) == (kIntEccUncorr | kIntKill) && (status & kIntFatal) == 0,
             "INT_STATUS " + hex(status) + ", expected bits 1 and 3 without bit 2");
  env.expect(tracker.missing() == 1, std::to_string(tracker.missing()) + " copies lost, expected 1");
  check_loss_counts(env, tracker, loss_base, "middle-buffer word");
  write_off_lost(env, tracker);
  env.final_checks();
  env.check_counters();
}

// ----------------------------------------------------------------------------
// Loss timeout after destroyed descriptors
// ----------------------------------------------------------------------------
void test_anon_timeout(Env& env) {
  auto groups = random_groups(env, 48);
  env.opt.watchdog = kNoWatchdog;
  env.opt.credit_load = 32;
  env.opt.allow_admission_drops = true;
  start(env);
  const uint32_t timeout = 256;
  env.apb_write(kRegLossTimeout, timeout);
  int_take(env);
  std::array<uint32_t, 32> loss_base = read_loss(env);
  Tracker tracker;

  // Traffic, then a stopped egress so cells queue in the middle buffers. One
  // descriptor written while they queue is destroyed, and the monitor names
  // the copy it belongs to.
  VoqTracker voqs;
  env.sc_hook = [&](const ScRecord& rec) { voqs.on_sc(rec); };
  mixed_traffic(env, tracker, groups, 0.3, 2400);
  env.opt.tready_prob = 0.0;
  mixed_traffic(env, tracker, groups, 0.3, 1500);
  const int mid = fold(3);
  env.apb_write(kRegEccInject, destroy_descriptor(mid));
  voqs.arm(mid);
  mixed_traffic(env, tracker, groups, 0.3, 1500);
  uint64_t flip_cycle = env.cycle();
  env.opt.tready_prob = 1.0;
  mixed_traffic(env, tracker, groups, 0.3, 2400);
  settle(env, tracker, 4 * timeout + 3000, 100000);
  uint32_t status = int_take(env);
  uint32_t log = env.apb_read(kRegEccLog);
  int lost = tracker.missing();
  const VoqCopy& hit = voqs.destroyed;
  std::printf("  descriptor of middle buffer %d armed, egress restarted at cycle %" PRIu64
              ", copies lost %d, ECC_LOG %s, INT_STATUS %s\n",
              mid, flip_cycle, lost, hex(log).c_str(), hex(status).c_str());
  std::printf("  destroyed copy: input %d, output %d, class %d, number %d, linked at cycle %" PRIu64 "\n",
              hit.input, hit.output, hit.cls, hit.seq, hit.cycle);
  env.expect(voqs.fired, "the descriptor arm of middle buffer " + std::to_string(mid) + " never fired");
  env.expect(lost == 1, std::to_string(lost) + " copies lost after one descriptor was destroyed");
  env.expect((log & (kEccLogValid | kEccLogSource)) == (kEccLogValid | (kEccTargetMid + static_cast<uint32_t>(mid))) &&
                 (log & kEccLogUncorr) != 0,
             "ECC_LOG reads " + hex(log) + " after the descriptor error");
  env.expect((status & kIntLossTimeout) != 0, "loss timeout cause (bit 4) not raised");
  env.expect((status & kIntLate) == 0, "a copy was discarded late (bit 5)");
  env.expect((status & kIntFatal) == 0, "fatal cause raised with intact input numbers");
  // The lost copy is the destroyed one: same input, output and class, and
  // its cell was admitted before the copy was linked
  for (const Cell* c : tracker.cells) {
    uint32_t m = missing_of(c);
    if (m == 0) continue;
    if (!voqs.fired || c->input != hit.input || m != (1u << hit.output) || c->cls != hit.cls ||
        c->ing_cycle > hit.cycle) {
      env.error(cell_name(c) + " (class " + std::to_string(c->cls) + ", admitted at cycle " +
                std::to_string(c->ing_cycle) + ") lost copies " + hex(m) +
                ", not the copy whose descriptor was destroyed");
    }
  }
  std::vector<const Cell*> open;
  for (const Cell* c : tracker.cells) {
    if (!resolved(c) && missing_of(c) == 0) open.push_back(c);
  }
  env.expect(open.empty(), std::to_string(open.size()) + " cells outstanding without a loss");
  check_loss_counts(env, tracker, loss_base, "destroyed descriptors");

  // Traffic goes on with no further loss
  mixed_traffic(env, tracker, groups, 0.4, 6000);
  settle(env, tracker, 4000, 100000);
  status = int_take(env);
  std::printf("  after the loss: copies lost %d in total, INT_STATUS %s\n", tracker.missing(),
              hex(status).c_str());
  env.expect(tracker.missing() == lost, "copies lost in the traffic after the destroyed descriptors");
  env.expect((status & (kIntLossTimeout | kIntLate)) == 0, "loss timeout or late discard without a loss");

  // A downstream pause longer than the loss timeout, at the output that lost
  // the copy, loses no good copy of any input in either class
  env.sc_hook = nullptr;
  const int paused = voqs.fired ? hit.output : fold(6);
  stall_output(env, paused);
  Tracker pause_cells;
  for (int round = 0; round < 40; ++round) {
    for (int i = round % 2; i < kPorts; i += 2) {
      Cell* c = env.new_cell(i, env.randint(0, 7), false, round % 3 ? paused : (i + round) % kPorts);
      pause_cells.send(env, c);
      tracker.cells.push_back(c);
    }
    env.run(kSlot);
  }
  env.run(8 * timeout + 2000);
  uint64_t held = env.tx(paused, 0) + env.tx(paused, 1);
  release_output(env, paused, 64);
  settle(env, tracker, 4000, 100000);
  status = int_take(env);
  std::printf("  output %d paused %u cycles: cells %zu, lost %d, INT_STATUS %s\n", paused,
              8 * timeout + 2000 + 40 * kSlot, pause_cells.cells.size(), pause_cells.missing(),
              hex(status).c_str());
  env.expect(env.tx(paused, 0) + env.tx(paused, 1) > held, "paused output never resumed");
  env.expect(pause_cells.missing() == 0 && pause_cells.all_resolved(),
             "good copies lost across the downstream pause");
  env.expect((status & (kIntLossTimeout | kIntLate)) == 0,
             "loss timer fired or a copy was discarded during the pause");
  check_loss_counts(env, tracker, loss_base, "pause");
  write_off_lost(env, tracker);
  env.final_checks();
  env.check_counters();
  expect_delivered(env, per_port(1000));
}

// ----------------------------------------------------------------------------
// Loss timer under a trickle of the same class
// ----------------------------------------------------------------------------
// Bound on the skip. With a loss on one pair of the class, the skip comes at
// most 8 cycles after the latest of three events: the pair has waited
// LOSS_TIMEOUT cycles, 2P cycles have passed since the last copy of the class
// that the middle buffers held at the start of the wait was delivered, and
// the release bound has passed since the last delivery of a copy of the
// pair. Each event follows the drain of the middle buffers by at most
// max(LOSS_TIMEOUT, 2P, release bound) cycles, because the wait starts with
// the delivery of the token and a later copy of the pair.
// After the release the output first sends the cells it stored while
// stopped, one per 12 cycles, which frees the slots of the queued copies. The
// shared limit leaves room for every copy behind the lost number, so from
// then on a copy can wait in a middle buffer only behind other copies for the
// output. Every copy of the burst still in a middle buffer at the release and
// every trickle cell sent is given twice the 48-cycle latency limit, so the
// drain ends within 12 x (stored cells) + 48 + 96 x (queued copies + trickle
// cells sent by then) cycles of the release.
// The release engine issues the pair within
// floor(12 x (6P + 132) / 5) + 1 cycles and frees an in-order tag 6 cycles
// later, and each of the k copies behind the lost number, and up to two
// trickle cells ahead of them at the egress, is given another 96 cycles, so
// the last of them begins within that issue bound + 6 + 96 (k + 2) cycles of
// the skip.
void test_anon_trickle(Env& env) {
  const int prio_high = 7;
  const int input = fold(1);
  const int output = fold(0);
  const int trickler = fold(2);
  const uint64_t timeout = 2048;
  const uint64_t period = 1000;
  const uint64_t window = 2 * 48;
  const int shared = 2 * kPorts + 8;
  const int burst_max = shared + 3 * kPorts + 8;
  env.opt.watchdog = kNoWatchdog;
  env.cfg_out_limit_h = shared;
  start(env);
  env.apb_write(kRegLossTimeout, static_cast<uint32_t>(timeout));
  int_take(env);
  std::array<uint32_t, 32> loss_base = read_loss(env);
  Tracker tracker;
  VoqTracker voqs;
  std::vector<int> numbers;
  uint64_t token_cycle = 0;
  voqs.on_grant = [&](int, const VoqCopy& copy, const ScRecord& rec) {
    if (copy.destroyed) token_cycle = rec.cycle;
  };
  env.sc_hook = [&](const ScRecord& rec) {
    for (int m = 0; m < kPorts; ++m) {
      if (((rec.cp_valid >> m) & 1u) && rec.cp_input[m] == input) numbers.push_back(rec.cp_seq[m]);
    }
    voqs.on_sc(rec);
  };

  // The stopped output fills its shared high-class slots and the reserved
  // one, so the burst then queues in the middle buffers. A buffer is armed
  // only with no copy in flight, and its next copy is linked behind the head.
  // The limit leaves room for every copy behind the lost number once the
  // output runs, so no trickle cell waits behind one in a middle buffer.
  std::vector<Cell*> burst;
  auto send_burst = [&] {
    burst.push_back(tracker.send(env, env.new_cell(input, prio_high, false, output)));
    env.run(kSlot);
  };
  auto queued_at = [&]() {
    for (int m = 0; m < kPorts; ++m) {
      if (!voqs.at(m, 0, output).empty()) return m;
    }
    return -1;
  };
  stall_output(env, output);
  for (int k = 0; k < env.cfg_out_limit_h + 2; ++k) send_burst();
  env.run(8 * kSlot);
  while (queued_at() < 0 && static_cast<int>(burst.size()) < burst_max) {
    send_burst();
    env.run(8 * kSlot);
  }
  const int mid = queued_at();
  env.expect(mid >= 0, "no copy of the burst queued in a middle buffer behind the stopped output");
  if (mid < 0) return;
  env.apb_write(kRegEccInject, destroy_descriptor(mid));
  voqs.arm(mid);
  while (!voqs.fired && static_cast<int>(burst.size()) < burst_max) send_burst();
  for (int k = 0; k < 2; ++k) send_burst();
  env.run(8 * kSlot);
  env.expect(voqs.fired, "the descriptor arm of middle buffer " + std::to_string(mid) + " never fired in " +
                             std::to_string(burst.size()) + " cells");
  const VoqCopy& hit = voqs.destroyed;
  env.expect(!voqs.fired || (hit.input == input && hit.output == output && hit.cls == 0),
             "destroyed copy is input " + std::to_string(hit.input) + " output " + std::to_string(hit.output) +
                 " class " + std::to_string(hit.cls) + ", not a high-class copy of the burst");

  // Release, then one high-class cell of another input every ~1,000 cycles
  uint64_t queued = 0;
  for (int m = 0; m < kPorts; ++m) queued += voqs.at(m, 0, output).size();
  const uint64_t stored = static_cast<uint64_t>(shared) + 1;
  release_output(env, output, 64);
  const uint64_t released = env.cycle();
  const uint64_t issue = kReleaseIssue;
  const uint64_t after_drain = std::max({loss_wait(timeout), kDrainGap, kReleaseBound}) + kSkipLag;
  auto skip_due = [&](uint64_t trickle_cells) {
    return released + 12 * stored + 48 + window * (queued + trickle_cells) + after_drain;
  };
  auto deadline_for = [&](uint64_t trickle_cells, uint64_t held_count) {
    return skip_due(trickle_cells) + issue + 6 + window * (held_count + 2);
  };
  uint64_t planned = deadline_for(0, burst.size());
  while (deadline_for((planned - released) / (period - 100) + 1, burst.size()) > planned) {
    planned = deadline_for((planned - released) / (period - 100) + 1, burst.size());
  }
  const uint64_t trickle_end = planned + 2 * timeout;
  std::vector<Cell*> trickle;
  std::vector<uint64_t> trickle_sent;
  uint64_t next = released;
  while (env.cycle() < trickle_end) {
    if (env.cycle() >= next) {
      trickle.push_back(tracker.send(env, env.new_cell(trickler, prio_high, false, output)));
      trickle_sent.push_back(env.cycle());
      next = env.cycle() + period - static_cast<uint64_t>(env.randint(0, 100));
    }
    env.run(16);
  }
  settle(env, tracker, 4 * timeout + 3000, 100000);
  env.sc_hook = nullptr;

  // The lost copy and the copies held behind it
  uint32_t status = int_take(env);
  uint32_t log = env.apb_read(kRegEccLog);
  int lost = tracker.missing();
  const BurstLoss loss = burst_loss(burst);
  const size_t lost_index = loss.index;
  const Cell* lost_cell = loss.cell;
  const std::vector<const Cell*>& held = loss.held;

  // Bound from the trickle cells actually sent
  auto sent_by = [&](uint64_t cycle) { return count_until(trickle_sent, cycle); };
  uint64_t due = skip_due(0);
  while (skip_due(sent_by(due)) != due) due = skip_due(sent_by(due));
  uint64_t deadline = deadline_for(0, held.size());
  while (deadline_for(sent_by(deadline), held.size()) != deadline) {
    deadline = deadline_for(sent_by(deadline), held.size());
  }
  std::vector<uint64_t> skips;
  for (const auto& skip : env.loss_skips) {
    env.expect(skip.second == output, "loss timer skip at output " + std::to_string(skip.second));
    if (skip.second == output) skips.push_back(skip.first);
  }
  uint64_t first_release = 0;
  uint64_t last_release = 0;
  for (const Cell* c : held) {
    uint64_t beat = (c->delivered >> output) & 1u ? c->first_beat[output] : 0;
    if (beat && (!first_release || beat < first_release)) first_release = beat;
    last_release = std::max(last_release, beat);
  }
  std::printf("  burst of %zu cells, descriptor of middle buffer %d destroyed: input %d, output %d, class %d, "
              "number %d, token granted at cycle %" PRIu64 "\n",
              burst.size(), mid, hit.input, hit.output, hit.cls, hit.seq, token_cycle);
  std::printf("  output released at cycle %" PRIu64 " with %" PRIu64 " copies queued, %zu trickle cells until "
              "cycle %" PRIu64 ", %zu held copies leave from cycle %" PRIu64 " to %" PRIu64 ", bound %" PRIu64 "\n",
              released, queued, trickle.size(), trickle_end, held.size(), first_release, last_release, deadline);
  std::printf("  copies lost %d, ECC_LOG %s, INT_STATUS %s, skips at cycle", lost, hex(log).c_str(),
              hex(status).c_str());
  for (uint64_t skip : skips) std::printf(" %" PRIu64, skip);
  std::printf(", skip due by cycle %" PRIu64 "\n", due);
  env.expect(skips.size() == 1 && skips[0] <= due,
             std::to_string(skips.size()) + " loss timer skips at output " + std::to_string(output) +
                 ", the first at cycle " + std::to_string(skips.empty() ? 0 : skips[0]) +
                 ", expected one by cycle " + std::to_string(due));
  env.expect(lost == 1 && lost_cell && lost_cell->input == input && missing_of(lost_cell) == (1u << output),
             std::to_string(lost) + " copies lost, expected the one of the burst whose descriptor was destroyed");
  env.expect(!held.empty(), "no copy of the burst followed the lost one");
  env.expect(lost_cell && lost_index < numbers.size() && numbers[lost_index] == hit.seq,
             "the lost cell is not the copy whose descriptor was destroyed (number " + std::to_string(hit.seq) + ")");
  env.expect((log & (kEccLogValid | kEccLogSource | kEccLogUncorr)) ==
                 (kEccLogValid | kEccLogUncorr | (kEccTargetMid + static_cast<uint32_t>(mid))),
             "ECC_LOG reads " + hex(log) + " after the descriptor error");
  env.expect((status & kIntLossTimeout) != 0, "loss timeout cause (bit 4) not raised");
  env.expect((status & (kIntLate | kIntFatal)) == 0, "late (bit 5) or fatal (bit 2) cause raised");
  check_loss_counts(env, tracker, loss_base, "destroyed descriptor");

  // Held copies in order and within the bound, every trickle cell delivered
  uint64_t previous = 0;
  for (const Cell* c : held) {
    bool sent = (c->delivered >> output) & 1u;
    env.expect(sent, cell_name(c) + " held behind the lost number was never delivered");
    if (!sent) continue;
    env.expect(c->first_beat[output] > previous, cell_name(c) + " left out of order behind the skipped number");
    previous = c->first_beat[output];
  }
  env.expect(last_release != 0 && last_release <= deadline,
             "held copies of input " + std::to_string(input) + " left by cycle " + std::to_string(last_release) +
                 ", bound " + std::to_string(deadline) + " under a trickle of " + std::to_string(trickle.size()) +
                 " cells");
  uint64_t slowest = 0;
  for (size_t k = 0; k < trickle.size(); ++k) {
    const Cell* c = trickle[k];
    env.expect(c->state == CellState::kDone, cell_name(c) + " of the trickle was not delivered");
    if (c->state == CellState::kDone) slowest = std::max(slowest, c->first_beat[output] - trickle_sent[k]);
  }
  std::printf("  trickle cells from send to first beat in at most %" PRIu64 " cycles\n", slowest);
  write_off_lost(env, tracker);
  env.final_checks();
  env.check_counters();
}

// ----------------------------------------------------------------------------
// Loss skip bound under a slow trickle of the same class
// ----------------------------------------------------------------------------
// Bound on the skip. With a loss on one pair of the class, the skip comes at
// most 8 cycles after the latest of three events: the pair has waited
// LOSS_TIMEOUT cycles, 2P cycles have passed since the last copy of the class
// that the middle buffers held at the start of the wait was delivered, and
// the release bound (554 cycles at 16 ports, 381 at 4) has passed since the
// last delivery of a copy of the pair. The pair starts to wait once the token
// and a later copy of the pair have been delivered.
// From the release, output 3 takes one copy in every SC while a middle buffer
// holds one for it, because the high-class pass of the match is maximal and
// no other output has traffic. Counting an SC for the limit to reach the
// match, the match SC, the delivery SC and the filing, every copy held in the
// middle buffers at the release, the token and every copy of the pair among
// them, has been delivered within 24 + 6 x (queued copies + trickle cells
// sent by then) cycles. All three events follow that drain by at most
// max(LOSS_TIMEOUT, 2P, release bound) cycles.
// The same rule is also checked with the deliveries that the monitor sees.
// At the pins the skip shows as the first beat of the copy behind the missing
// number. Its tag is freed within the release bound of the skip. Every cell
// that can be ahead of it in the class queue (the burst copies before the
// lost one and the trickle cells sent) leaves at the line rate of one per
// slot, and the copy itself is given the 48-cycle latency.
void test_loss_bound(Env& env) {
  const int prio_high = 7;
  const int input = 0;
  const int output = 3;
  const int trickler = 1;
  const uint64_t timeout = 400;
  const uint64_t period = 200;
  const size_t trickle_count = 20;
  const size_t burst_count = 35;
  const int stored = 3;
  env.opt.watchdog = kNoWatchdog;
  env.cfg_out_limit_h = 2;
  start(env);
  env.apb_write(kRegLossTimeout, static_cast<uint32_t>(timeout));
  int_take(env);
  std::array<uint32_t, 32> loss_base = read_loss(env);
  Tracker tracker;
  VoqTracker voqs;
  std::vector<int> numbers;
  uint64_t token_cycle = 0;

  // Every high-class copy for the output, with the end of its delivery SC
  struct Delivery {
    VoqCopy copy;
    uint64_t end;
  };
  std::vector<Delivery> deliveries;
  voqs.on_grant = [&](int, const VoqCopy& copy, const ScRecord& rec) {
    if (copy.destroyed) token_cycle = rec.cycle;
    if (copy.output == output && copy.cls == 0) deliveries.push_back({copy, rec.cycle + kSc});
  };
  env.sc_hook = [&](const ScRecord& rec) {
    for (int m = 0; m < kPorts; ++m) {
      if (((rec.cp_valid >> m) & 1u) && rec.cp_input[m] == input && rec.cp_output[m] == output) {
        numbers.push_back(rec.cp_seq[m]);
      }
    }
    voqs.on_sc(rec);
  };

  // Burst behind the stopped output. Its two shared high-class slots and the
  // reserved one take the first three copies, and the rest queue in the
  // middle buffers. The first buffer seen holding one is armed, so one of
  // its later copies, linked behind that head, loses its descriptor.
  stall_output(env, output);
  std::vector<Cell*> burst;
  const uint64_t burst_start = env.cycle();
  int mid = -1;
  uint64_t arm_start = 0;
  uint64_t arm_end = 0;
  while (burst.size() < burst_count) {
    if (mid < 0) {
      for (int m = 0; m < kPorts && mid < 0; ++m) {
        const auto& queue = voqs.at(m, 0, output);
        if (!queue.empty() && queue.front().seq >= stored) mid = m;
      }
      if (mid >= 0) {
        arm_start = env.cycle();
        voqs.watched_mid = mid;
        voqs.arm(mid);
        env.apb_write(kRegEccInject, destroy_descriptor(mid));
        arm_end = env.cycle();
      }
    }
    burst.push_back(tracker.send(env, env.new_cell(input, prio_high, false, output)));
    env.run(kSlot);
  }
  env.run(8 * kSlot);
  env.expect(mid >= 0, "no copy of the burst queued in a middle buffer behind the stopped output");
  if (mid < 0) return;

  // The descriptor write that the arm takes is the first behind a head from
  // its execute cycle, which lies inside the APB write
  std::vector<int> allowed;
  for (const VoqCopy& copy : voqs.behind) {
    if (copy.cycle < arm_start) continue;
    allowed.push_back(copy.seq);
    if (copy.cycle > arm_end + 1) break;
  }

  // Release: shared limit back to 126, then credits
  uint64_t queued = 0;
  for (int m = 0; m < kPorts; ++m) queued += voqs.at(m, 0, output).size();
  env.expect(queued == burst_count - stored, std::to_string(queued) + " copies queued in the middle buffers, " +
                                                 "expected " + std::to_string(burst_count - stored));
  env.apb_write(kRegOutLimit, 0x7E7Eu);
  const uint64_t released = env.cycle();
  release_output(env, output, 64);

  // One cell of input 1 every 200 cycles while CNT_LOSS of the output is read
  // back to back
  struct Poll {
    uint64_t start;
    uint64_t end;
    uint32_t value;
  };
  std::vector<Poll> polls;
  std::vector<Cell*> trickle;
  std::vector<uint64_t> trickle_sent;
  const uint64_t poll_end = released + period * trickle_count + 2 * timeout;
  while (env.cycle() < poll_end) {
    if (trickle.size() < trickle_count && env.cycle() >= released + period * trickle.size()) {
      trickle.push_back(tracker.send(env, env.new_cell(trickler, prio_high, false, output)));
      trickle_sent.push_back(env.cycle());
    }
    Poll poll;
    poll.start = env.cycle();
    poll.value = env.apb_read(port_reg(output, kCntLoss)) - loss_base[output];
    poll.end = env.cycle();
    polls.push_back(poll);
  }
  settle(env, tracker, 4 * timeout + 3000, 100000);
  env.sc_hook = nullptr;

  // The lost copy and the copies held behind it
  uint32_t status = int_take(env);
  uint32_t log = env.apb_read(kRegEccLog);
  int lost = tracker.missing();
  const BurstLoss loss = burst_loss(burst);
  const size_t lost_index = loss.index;
  const Cell* lost_cell = loss.cell;
  const std::vector<const Cell*>& held = loss.held;
  const int lost_number = lost_cell && lost_index < numbers.size() ? numbers[lost_index] : -1;
  const Cell* first_held = held.empty() ? nullptr : held.front();

  // Bounds from the trickle cells actually sent
  auto sent_by = [&](uint64_t cycle) { return count_until(trickle_sent, cycle); };
  const uint64_t wait_cycles = loss_wait(timeout);
  auto skip_due = [&](uint64_t trickle_cells) {
    uint64_t drained = released + 24 + 6 * (queued + trickle_cells);
    return drained + std::max({wait_cycles, kDrainGap, kReleaseBound}) + kSkipLag;
  };
  auto egress_due = [&](uint64_t skip, uint64_t trickle_cells) {
    return skip + kReleaseBound + kSlot * (lost_index + trickle_cells) + 48;
  };
  uint64_t due = skip_due(0);
  while (skip_due(sent_by(due)) != due) due = skip_due(sent_by(due));
  uint64_t first_due = egress_due(due, 0);
  while (egress_due(due, sent_by(first_due)) != first_due) first_due = egress_due(due, sent_by(first_due));

  // The same rule from the deliveries. The wait starts once the token and a
  // later copy of the pair are in. A copy counts as held at that start when
  // its record came no later than one SC after it, and as drained at the end
  // of its delivery SC, which leaves out the copies that stand behind a head
  // and only widens the bound.
  uint64_t wait_start = 0;
  uint64_t pair_last = 0;
  for (const Delivery& d : deliveries) {
    if (d.copy.input != input || d.copy.destroyed) continue;
    pair_last = std::max(pair_last, d.end);
    if (lost_number >= 0 && ((d.copy.seq - lost_number) & 0xFFF) < 0x800 && d.copy.seq != lost_number &&
        (!wait_start || d.end < wait_start)) {
      wait_start = d.end;
    }
  }
  if (token_cycle) wait_start = std::max(wait_start, token_cycle + kSc);
  uint64_t drained_at = wait_start;
  for (const Delivery& d : deliveries) {
    if (d.copy.cycle <= wait_start + kSc && d.end > wait_start) drained_at = std::max(drained_at, d.end);
  }
  const uint64_t rule_due =
      std::max({wait_start + wait_cycles, drained_at + kDrainGap, pair_last + kReleaseBound}) + kSkipLag;

  // Skips seen by the monitor and by the counter reads
  std::vector<uint64_t> skips;
  for (const auto& skip : env.loss_skips) {
    env.expect(skip.second == output, "loss timer skip at output " + std::to_string(skip.second));
    if (skip.second == output) skips.push_back(skip.first);
  }
  uint64_t counted_at = 0;
  const Poll* unseen = nullptr;
  const Poll* early = nullptr;
  const Poll* over = nullptr;
  for (const Poll& poll : polls) {
    if (poll.value != 0 && !counted_at) counted_at = poll.end;
    if (poll.value > 1 && !over) over = &poll;
    if (poll.start >= due + 2 && poll.value != 1 && !unseen) unseen = &poll;
    if (token_cycle && poll.end < token_cycle + timeout && poll.value != 0 && !early) early = &poll;
  }
  uint64_t first_beat = first_held && ((first_held->delivered >> output) & 1u) ? first_held->first_beat[output] : 0;

  std::printf("  burst from cycle %" PRIu64 ", copies linked behind a head of middle buffer %d (number@cycle):",
              burst_start, mid);
  for (const VoqCopy& copy : voqs.behind) std::printf(" %d@%" PRIu64, copy.seq, copy.cycle);
  std::printf("\n");
  std::printf("  burst of %zu cells, descriptor of middle buffer %d armed from cycle %" PRIu64 " to %" PRIu64
              ", copy %d lost, token granted at cycle %" PRIu64 "\n",
              burst.size(), mid, arm_start, arm_end, lost_number, token_cycle);
  std::printf("  output released at cycle %" PRIu64 " with %" PRIu64 " copies queued, %zu trickle cells, "
              "%zu copies held behind the lost one\n",
              released, queued, trickle.size(), held.size());
  std::printf("  wait from cycle %" PRIu64 ", copies held then delivered by cycle %" PRIu64
              ", last copy of the pair delivered at cycle %" PRIu64 "\n",
              wait_start, drained_at, pair_last);
  std::printf("  skips at cycle");
  for (uint64_t skip : skips) std::printf(" %" PRIu64 " (+%" PRIu64 ")", skip, skip - released);
  std::printf(", CNT_LOSS seen at cycle %" PRIu64 ", skip due by cycle %" PRIu64 " (+%" PRIu64
              ") from the release and by cycle %" PRIu64 " from the deliveries\n",
              counted_at, due, due - released, rule_due);
  std::printf("  first held copy leaves at cycle %" PRIu64 " (+%" PRIu64 "), due by cycle %" PRIu64 " (+%" PRIu64
              "), copies lost %d, ECC_LOG %s, INT_STATUS %s\n",
              first_beat, first_beat ? first_beat - released : 0, first_due, first_due - released, lost,
              hex(log).c_str(), hex(status).c_str());

  // One loss, the armed copy, skipped once within the bound
  env.expect(lost == 1 && lost_cell && missing_of(lost_cell) == (1u << output),
             std::to_string(lost) + " copies lost, expected one copy of the burst");
  env.expect(lost_number >= 0 && std::find(allowed.begin(), allowed.end(), lost_number) != allowed.end(),
             "lost copy " + std::to_string(lost_number) + " is not the first copy linked behind a head of " +
                 "middle buffer " + std::to_string(mid) + " after the arm");
  env.expect(!held.empty(), "no copy of the burst followed the lost one");
  env.expect(skips.size() == 1, std::to_string(skips.size()) + " loss timer skips at output " + std::to_string(output));
  env.expect(!skips.empty() && skips[0] <= due, "skip at cycle " + std::to_string(skips.empty() ? 0 : skips[0]) +
                                                    ", due by cycle " + std::to_string(due) + " from the release");
  env.expect(!skips.empty() && wait_start && skips[0] <= rule_due,
             "skip at cycle " + std::to_string(skips.empty() ? 0 : skips[0]) + ", due by cycle " +
                 std::to_string(rule_due) + " from the deliveries");
  env.expect(!skips.empty() && token_cycle && skips[0] >= token_cycle + timeout,
             "skip before LOSS_TIMEOUT had passed since the token was granted");
  env.expect(counted_at != 0, "CNT_LOSS of output " + std::to_string(output) + " never rose");
  if (unseen) {
    env.error("CNT_LOSS of output " + std::to_string(output) + " read from cycle " + std::to_string(unseen->start) +
              " shows no skip, due by cycle " + std::to_string(due));
  }
  if (early) {
    env.error("CNT_LOSS of output " + std::to_string(output) + " rose by cycle " + std::to_string(early->end) +
              ", before LOSS_TIMEOUT had passed since the token at cycle " + std::to_string(token_cycle));
  }
  if (over) {
    env.error("CNT_LOSS of output " + std::to_string(output) + " rose by " + std::to_string(over->value) +
              " by cycle " + std::to_string(over->end));
  }
  env.expect((log & (kEccLogValid | kEccLogSource | kEccLogUncorr)) ==
                 (kEccLogValid | kEccLogUncorr | (kEccTargetMid + static_cast<uint32_t>(mid))),
             "ECC_LOG reads " + hex(log) + " after the descriptor error");
  env.expect((status & kIntLossTimeout) != 0, "loss timeout cause (bit 4) not raised");
  env.expect((status & kIntLate) == 0, "a copy was discarded late (bit 5)");
  env.expect((status & kIntFatal) == 0, "fatal cause (bit 2) raised");
  check_loss_counts(env, tracker, loss_base, "destroyed descriptor");

  // Held copies in order after the skip, every trickle cell delivered
  env.expect(first_beat != 0 && first_beat <= first_due,
             "first copy behind the lost number left at cycle " + std::to_string(first_beat) + ", due by cycle " +
                 std::to_string(first_due));
  env.expect(first_beat == 0 || skips.empty() || first_beat > skips[0],
             "first copy behind the lost number left before the skip");
  uint64_t previous = 0;
  for (const Cell* c : held) {
    bool sent = (c->delivered >> output) & 1u;
    env.expect(sent, cell_name(c) + " held behind the lost number was never delivered");
    if (!sent) continue;
    env.expect(c->first_beat[output] > previous, cell_name(c) + " left out of order behind the skipped number");
    previous = c->first_beat[output];
  }
  for (const Cell* c : trickle) {
    env.expect(c->state == CellState::kDone, cell_name(c) + " of the trickle was not delivered");
  }
  write_off_lost(env, tracker);
  env.final_checks();
  env.check_counters();
}

// ----------------------------------------------------------------------------
// Destroyed descriptor at a VOQ head with the shared slots held
// ----------------------------------------------------------------------------
void test_desc_reserve(Env& env) {
  // Ports, priorities and phases drawn from the seed
  std::vector<int> ports(static_cast<size_t>(kPorts));
  std::iota(ports.begin(), ports.end(), 0);
  std::shuffle(ports.begin(), ports.end(), env.rng);
  const int input = ports[0];

  // A sweep to every output places its copy for the highest port in the
  // middle buffer. That copy must not be the output's, because near the end
  // it would need the output's last shared slot.
  const int output = env.randint(0, kPorts - 2);
  const int mid = env.randint(0, kPorts - 1);
  const int low = 1;
  const int high = 0;
  const int prio_low = env.randint(0, 3);
  const int prio_high = env.randint(4, 7);

  // An input sends at most one cell per slot, so the sweeps rotate over
  // several inputs to cover matches in a row
  const int sweeper_count = std::min(kPorts - 1, 4);
  const std::vector<int> sweepers(ports.begin() + 1, ports.begin() + 1 + sweeper_count);
  const int probes = 2 * sweeper_count;
  auto is_sweeper = [&](int p) { return std::find(sweepers.begin(), sweepers.end(), p) != sweepers.end(); };

  // The input's copies are kept below the cap of 128 per output and class,
  // so none is pruned and every cell reaches the selector as predicted
  const int backlog_cap = 120;
  const int arm_backlog = 96 + env.randint(0, kPorts);
  const int start_delay = env.randint(0, 2 * kPorts);
  const int order_margin = 4;
  const int arm_pause = 12;
  const int burst_per_port = (16 + kPorts - 2) / (kPorts - 1);
  const int end_margin = 4;
  const int max_scs = 20000;
  const uint32_t limit_both = 126u | (126u << 8);

  // A sweep cell goes to other outputs. Its FCN is chosen from the decision
  // predicted for it, so that its last copy lands in the middle buffer. The
  // outputs alternate between the low and the high end of the others.
  const int sweep_front = 300;
  const int sweep_back = 400;
  std::vector<int> others;
  for (int o = 0; o < kPorts; ++o) {
    if (o != output) others.push_back(o);
  }
  for (int s = 1; s < kPorts; ++s) {
    uint32_t front = 0;
    uint32_t back = 0;
    for (int k = 0; k < s; ++k) {
      front |= 1u << others[static_cast<size_t>(k)];
      back |= 1u << others[others.size() - 1 - static_cast<size_t>(k)];
    }
    env.set_group(sweep_front + s, front);
    env.set_group(sweep_back + s, back);
  }
  env.set_group(sweep_front + kPorts, kAllPorts);

  env.opt.watchdog = kNoWatchdog;
  env.opt.credit_load = 32;
  env.opt.allow_admission_drops = true;
  env.cfg_out_limit_l = 0;
  start(env);
  const uint32_t timeout = 256;
  env.apb_write(kRegLossTimeout, timeout);
  env.apb_write(kRegCtrl, 5u << 4);
  int_take(env);
  std::array<uint32_t, 32> loss_base = read_loss(env);
  Tracker tracker;
  env.run(static_cast<uint64_t>(start_delay) * kSc);

  // The pair (mid, output) has first priority in the matches M_j with
  // j = diagonal mod P. A match is numbered by the record that shows it,
  // minus one.
  const int diagonal = ((output - mid) % kPorts + kPorts) % kPorts;
  int64_t tick = 0;
  int diag_shift = 0;
  auto diagonal_of = [&](int64_t match) { return static_cast<int>((match + diag_shift) % kPorts); };

  VoqTracker voqs;
  auto position_of_destroyed = [&]() {
    const auto& queue = voqs.at(mid, low, output);
    for (size_t k = 0; k < queue.size(); ++k) {
      if (queue[k].destroyed) return static_cast<int>(k);
    }
    return -1;
  };
  auto seq_before = [](int a, int b) {
    return a != b && ((b - a) & ((1 << kSeqW) - 1)) < (1 << (kSeqW - 1));
  };
  auto is_later = [&](const VoqCopy& copy) {
    return copy.input == voqs.destroyed.input && seq_before(voqs.destroyed.seq, copy.seq);
  };
  auto copies_queued = [&](int cls, bool later_only) {
    int count = 0;
    for (int m = 0; m < kPorts; ++m) {
      for (const VoqCopy& copy : voqs.at(m, cls, output)) count += !later_only || is_later(copy);
    }
    return count;
  };

  // Copies of the input queued anywhere ahead of a number. At OUT_LIMIT.low
  // 0 they leave one at a time in number order.
  auto queued_before = [&](int seq) {
    int count = 0;
    for (int m = 0; m < kPorts; ++m) {
      for (const VoqCopy& copy : voqs.at(m, low, output)) count += copy.input == input && seq_before(copy.seq, seq);
    }
    return count;
  };

  // Cells not yet decided per input
  struct Pending {
    Cell* cell = nullptr;
    int64_t sent = 0;
    int fcn = 1;
    int cls = 0;
    bool alone = true;
    bool sweep = false;
    int predicted_ptr = -1;
    int predicted_offset = -1;
  };
  std::vector<std::deque<Pending>> pending(static_cast<size_t>(kPorts));
  std::vector<int64_t> last_send(static_cast<size_t>(kPorts), -100);
  std::vector<int> decision_lag(static_cast<size_t>(kPorts), -1);
  int aims_hit = 0;
  int aims_missed = 0;
  int aims_unsure = 0;
  int input_steered = 0;
  auto send_tracked = [&](int from, int prio, bool mcast, int dest, int fcn) -> Pending& {
    Pending cell;
    cell.cell = env.new_cell(from, prio, mcast, dest);
    tracker.send(env, cell.cell);
    cell.sent = tick;
    cell.fcn = fcn;
    cell.cls = cell.cell->cls;
    cell.alone = pending[static_cast<size_t>(from)].empty() && env.queued(from) == 1;
    pending[static_cast<size_t>(from)].push_back(cell);
    last_send[static_cast<size_t>(from)] = tick;
    return pending[static_cast<size_t>(from)].back();
  };
  auto lag_of = [&](int from) {
    int lag = decision_lag[static_cast<size_t>(from)];
    return lag >= 0 ? lag : decision_lag[static_cast<size_t>(sweepers[0])];
  };

  // Decision of a cell sent now from an input, from a copy of the selector
  // model run over the cells in flight. The model decides one SC ahead of
  // the records, so lag - 2 decisions come first. A cell the model already
  // holds is not enqueued again. A cell queued behind another at its ingress
  // port is taken one slot after it.
  struct Enqueue {
    int input;
    int cls;
    int fcn;
  };
  struct Aim {
    bool valid = false;
    bool sure = true;
    int ptr = -1;
    int offset = -1;
    int last = -1;
    bool input_after = false;
    bool extra_before = false;
  };
  auto aim_of = [&](int from, int cls, int fcn, int extra = -1, int extra_cls = 0, int extra_fcn = 0) {
    Aim aim;
#ifdef JX_HAVE_SEL_MODEL
    if (!env.have_selector_prediction()) return aim;
    jx::SelectorModel model = env.selector_model();
    const jx::SelDecision& next = env.selector_prediction();
    const int own = lag_of(from) - 2;
    if (own < 0) return aim;
    if (extra >= 0 && lag_of(extra) != lag_of(from)) return aim;
    std::vector<std::vector<Enqueue>> enqueue_at(static_cast<size_t>(own + 1));
    for (int i = 0; i < kPorts; ++i) {
      const auto& queue = pending[static_cast<size_t>(i)];
      size_t skip = next.valid[static_cast<size_t>(i)] ? 1 : 0;
      for (int c = 0; c < 2; ++c) {
        for (int f = 1; f <= kPorts; ++f) skip += static_cast<size_t>(model.queue_count(i, c, f));
      }
      int64_t prev = -1;
      for (size_t k = skip; k < queue.size(); ++k) {
        int64_t at = queue[k].sent + lag_of(i) - tick - 2;
        if (prev >= 0 && at < prev + 2) {
          at = prev + 2;
          if (at <= own) aim.sure = false;
        }
        at = std::max<int64_t>(at, 0);
        prev = at;
        if (at <= own) enqueue_at[static_cast<size_t>(at)].push_back({i, queue[k].cls, queue[k].fcn});
      }
    }
    for (int d = 0; d <= own; ++d) {
      for (const Enqueue& e : enqueue_at[static_cast<size_t>(d)]) model.enqueue(e.input, e.cls, e.fcn);
      if (d == own && extra >= 0) model.enqueue(extra, extra_cls, extra_fcn);
      if (d == own) model.enqueue(from, cls, fcn);
      jx::SelDecision dec = model.decide(env.cfg_age_enable, env.cfg_hold_limit);
      if (d < own) continue;
      const size_t f = static_cast<size_t>(from);
      if (!dec.valid[f] || dec.cls[f] != cls || dec.fcn[f] != fcn) return aim;
      if (extra >= 0) {
        const size_t e = static_cast<size_t>(extra);
        if (!dec.valid[e] || dec.cls[e] != extra_cls || dec.fcn[e] != extra_fcn) return aim;
        aim.extra_before = dec.offset[e] < dec.offset[f];
      }
      aim.valid = true;
      aim.ptr = dec.ptr;
      aim.offset = dec.offset[f];
      aim.last = ranked_buffer(dec.ptr, dec.avail, dec.offset[f] + fcn - 1);
      aim.input_after = dec.valid[static_cast<size_t>(input)] && dec.offset[static_cast<size_t>(input)] > dec.offset[f];
    }
#else
    (void)from;
    (void)cls;
    (void)fcn;
    (void)extra;
    (void)extra_cls;
    (void)extra_fcn;
#endif
    return aim;
  };

  // Probes, one at a time, measure the send-to-grant latency
  int probes_sent = 0;
  int probes_seen = 0;
  int probe_input = -1;
  int64_t probe_sent = 0;
  bool probe_open = false;
  int latency = -1;
  bool latency_same = true;

  // Matches planned from the latency: 1 swept, 2 held by high-class copies
  std::map<int64_t, int> plan;
  bool sweeping = false;
  int sweeps_sent = 0;
  int broadcasts = 0;
  std::vector<int64_t> broadcast_targets;
  int sweeps_unsent = 0;
  int followers = 0;
  int leaders = 0;
  int late_broadcasts = 0;
  int sweep_hits = 0;
  int sweep_misses = 0;
  size_t next_sweeper = 0;
  int blocks = 0;
  int blocks_covered = 0;
  int head_matches = 0;
  int head_swept = 0;
  int head_high = 0;
  int head_other = 0;
  int head_idle = 0;

  bool burst_granted = false;
  int burst_left = 0;
  bool guard_covered = false;
  int cover_misses = 0;
  int later_backlog_at_limit = -1;

  bool destroyed_moved = false;
  int later_granted = 0;
  int later_at_move = -1;
  int ahead_granted = 0;
  bool reserve_ok_at_move = false;
  int kind_at_move = 0;
  int shared_at_move = -1;
  int high_at_move = -1;
  int high_view = 0;
  ScRecord prev;
  bool have_prev = false;
  bool mid_swept = false;
  bool output_high = false;
  bool output_low = false;

  // A sweeper is free when nothing of its own waits at its ingress port and
  // its last cell is at least a slot old
  auto free_sweeper = [&]() {
    for (size_t k = 0; k < sweepers.size(); ++k) {
      int p = sweepers[(next_sweeper + k) % sweepers.size()];
      if (env.queued(p) != 0 || tick - last_send[static_cast<size_t>(p)] < 2) continue;
      next_sweeper = (next_sweeper + k + 1) % sweepers.size();
      return p;
    }
    return -1;
  };

  // The input sends a cell in this SC
  bool input_on = false;
  auto input_ready = [&]() {
    int in_flight = copies_queued(low, false) + static_cast<int>(pending[static_cast<size_t>(input)].size());
    return input_on && tick - last_send[static_cast<size_t>(input)] >= 2 && env.queued(input) == 0 &&
           in_flight < backlog_cap;
  };

  auto send_sweep = [&](int from, int64_t target) {
    int fcn = -1;
    Aim aim;
    for (int f = 1; f <= kPorts && fcn < 0; ++f) {
      aim = aim_of(from, high, f);
      if (aim.valid && aim.last == mid) fcn = f;
    }
    if (fcn < 0) {
      ++aims_unsure;
      fcn = 1;
      aim = Aim();
    } else if (!aim.sure) {
      ++aims_unsure;
    }

    // Near the end a sweep to every output is not sent, because its
    // high-class copy for the output would take a shared slot that the last
    // later copies need (architecture section 9.2). A low-class cell of a
    // larger FCN to the other outputs is taken first in the same decision
    // (section 6.2), so a shorter sweep then reaches the middle buffer. The
    // input itself sends that cell when every sweeper is busy.
    int lead = -1;
    int lead_fcn = 0;
    const bool near_end = target >= 0 && env.shared_held(output, low) + 2 * static_cast<int>(target - tick) +
                                             end_margin >= 126;
    if (fcn == kPorts && near_end) {
      std::vector<int> leads(sweepers);
      leads.push_back(input);
      for (size_t k = 0; k < leads.size() && lead < 0; ++k) {
        int p = leads[k];
        if (p == from || env.queued(p) != 0 || tick - last_send[static_cast<size_t>(p)] < 2) continue;
        for (int f = 1; kPorts - f > f && lead < 0; ++f) {
          Aim led = aim_of(from, high, f, p, low, kPorts - f);
          if (!led.valid || !led.extra_before || led.last != mid) continue;
          lead = p;
          lead_fcn = kPorts - f;
          fcn = f;
          aim = led;
        }
      }
      if (lead < 0) ++late_broadcasts;
    }

    // Only an FCN of P reaches the middle buffer from the pointer one past
    // it. The sweep then goes to every output, and its one copy for the
    // output of the pair reaches the output buffer in the high class.
    int group = (sweeps_sent % 2 == 0 ? sweep_front : sweep_back) + fcn;
    if (lead >= 0) {
      send_tracked(lead, prio_low, true, (sweeps_sent % 2 == 0 ? sweep_back : sweep_front) + lead_fcn, lead_fcn);
      ++leaders;
    }
    if (fcn == kPorts) {
      ++broadcasts;
      group = sweep_front + kPorts;
      if (target >= 0) broadcast_targets.push_back(target);
    }
    Pending& cell = send_tracked(from, prio_high, true, group, fcn);
    cell.sweep = true;
    cell.predicted_ptr = aim.ptr;
    cell.predicted_offset = aim.offset;

    // A sweep that ends at the middle buffer leaves the pointer one past it,
    // and a sweep in the next decision would then need every output. A
    // low-class cell to the next output, taken after the sweep in the same
    // decision, moves the pointer on. Its copy waits in the buffer after the
    // middle one, whose pair with the output comes ahead of it in every match
    // but the middle buffer's first-priority one.
    // Near the end the input's own cell of this SC may follow the sweep
    // instead, which keeps a sweeper free for the next decision.
    bool input_follows = aim.input_after;
    if (near_end && fcn < kPorts && lead < 0 && !input_follows && input_ready()) {
      Aim with = aim_of(from, high, fcn, input, low, 1);
      input_follows = with.valid && with.last == mid && with.input_after;
    }
    if (target >= 0 && fcn < kPorts && lead < 0 && !input_follows) {
      int follower = free_sweeper();
      if (follower >= 0) {
        send_tracked(follower, prio_low, false, (output + 1) % kPorts, 1);
        ++followers;
      }
    }
    if (target >= 0) {
      plan[target] = 1;
      ++sweeps_sent;
    }
  };

  // Sweeps to every output whose copy for the output is granted up to the
  // target
  auto broadcasts_before = [&](int64_t target) {
    int count = 0;
    for (int64_t t : broadcast_targets) count += t >= tick && t <= target;
    return count;
  };

  // A match can give the output to the destroyed copy unless a buffer ahead
  // of its own in the wavefront order still holds a copy for the output. The
  // matches before it take at most one of those copies each. While a
  // high-class copy holds a shared slot, the later copies can fill the rest
  // and leave the destroyed copy the reserved slot too early, so then every
  // match counts once the slots run short.
  auto exposed = [&](int64_t target) {
    const int gap = static_cast<int>(target - tick);
    const int high_held = env.shared_held(output, high) + broadcasts_before(target);
    if (high_held > 0 && env.shared_held(output, low) + high_held + gap + end_margin >= 126) return true;
    const int start_diagonal = diagonal_of(target);
    const int rank = ((diagonal - start_diagonal) % kPorts + kPorts) % kPorts;
    int ahead = 0;
    for (int r = 0; r < rank; ++r) {
      int m = ((output - (start_diagonal + r)) % kPorts + kPorts) % kPorts;
      ahead += static_cast<int>(voqs.at(m, low, output).size());
    }
    return ahead <= gap + 1;
  };

  // First-priority matches before the target that are neither swept nor
  // held, in which a copy ahead of the destroyed one leaves its buffer
  auto open_first = [&](int64_t target) {
    int count = 0;
    for (int64_t k = tick; k < target; ++k) {
      if (diagonal_of(k) != diagonal) continue;
      auto it = plan.find(k);
      count += it == plan.end() || it->second == 0;
    }
    return count;
  };

  // Plans the match the latency reaches. High-class copies for the output
  // hold it. A first-priority match is swept once the destroyed copy can be
  // the head of its VOQ by then, and is left open otherwise so that a copy
  // ahead of it can leave. Every other exposed match is swept, so copies
  // ahead of the destroyed one leave only in the open first-priority ones.
  auto plan_match = [&]() {
    const int64_t target = tick + latency;
    const int gap = static_cast<int>(target - tick);
    bool sweep = false;
    if (burst_left > gap + 1) {
      plan[target] = 2;
    } else if (diagonal_of(target) == diagonal) {
      int position = position_of_destroyed();
      sweep = position >= 0 && open_first(target) >= position;
    } else {
      sweep = exposed(target);
    }
    if (!sweep) {
      plan.emplace(target, 0);
      return;
    }
    int from = free_sweeper();
    if (from < 0) {
      ++sweeps_unsent;
      plan[target] = 0;
      return;
    }
    send_sweep(from, target);
  };

  voqs.on_grant = [&](int m, const VoqCopy& head, const ScRecord&) {
    if (head.cls == high && is_sweeper(head.input)) {
      if (m == mid) mid_swept = true;
      if (probe_open && head.input == probe_input) {
        probe_open = false;
        int measured = static_cast<int>(tick - 1 - probe_sent);
        if (latency >= 0 && measured != latency) latency_same = false;
        latency = std::max(latency, measured);
        ++probes_seen;
      }
    }
    if (head.output != output) return;
    if (head.cls == low && m != mid) output_low = true;
    if (head.cls == high) {
      output_high = true;
      if (burst_left > 0) {
        burst_granted = true;
        --burst_left;
      }
      return;
    }
    if (!voqs.fired || destroyed_moved) return;
    if (head.destroyed) {
      destroyed_moved = true;
      later_at_move = later_granted;
      kind_at_move = env.grant_kind[static_cast<size_t>(m)];
      shared_at_move = env.grant_shared_held[static_cast<size_t>(m)];
      high_at_move = high_view;
      reserve_ok_at_move =
          have_prev && prev.reserve_ok[static_cast<size_t>(m * kQueues + low * kPorts + output)] != 0;
    } else if (m == mid) {
      ++ahead_granted;
    } else if (is_later(head)) {
      ++later_granted;
    }
  };

  env.sc_hook = [&](const ScRecord& rec) {
    ++tick;
    diag_shift = ((rec.count - static_cast<int>(tick % kPorts)) % kPorts + kPorts) % kPorts;
    const int64_t match = tick - 1;
    const bool at_head = voqs.fired && !destroyed_moved && position_of_destroyed() == 0;
    mid_swept = false;
    output_high = false;
    output_low = false;
    voqs.on_sc(rec);
    prev = rec;
    have_prev = true;

    // What kept the destroyed copy at the head of its VOQ in this match
    if (sweeping && at_head) {
      ++head_matches;
      if (mid_swept) {
        ++head_swept;
      } else if (output_high) {
        ++head_high;
      } else if (output_low) {
        ++head_other;
      } else if (!destroyed_moved) {
        ++head_idle;
      }
      if (diagonal_of(match) == diagonal && !destroyed_moved) {
        ++blocks;
        blocks_covered += mid_swept;
      }
    }
    auto it = plan.find(match);
    if (it != plan.end() && it->second == 1) {
      sweep_hits += mid_swept;
      sweep_misses += !mid_swept;
    }

    // Decisions of the cells in flight. A cell dropped at admission is never
    // decided.
    for (int i = 0; i < kPorts; ++i) {
      auto& queue = pending[static_cast<size_t>(i)];
      queue.erase(std::remove_if(queue.begin(), queue.end(),
                                 [](const Pending& cell) { return cell.cell->state == CellState::kDropped; }),
                  queue.end());
      if (!((rec.dec_valid >> i) & 1u) || queue.empty()) continue;
      const Pending& cell = queue.front();
      int lag = static_cast<int>(tick - cell.sent);
      int& known = decision_lag[static_cast<size_t>(i)];
      if (cell.alone && (known < 0 || lag < known)) known = lag;
      if (cell.sweep && cell.predicted_ptr >= 0) {
        bool hit = rec.dec_ptr == cell.predicted_ptr && rec.dec_offset[i] == cell.predicted_offset;
        aims_hit += hit;
        aims_missed += !hit;
      }
      queue.pop_front();
    }

    // A limit write is taken in some SC before the environment learns of it,
    // so every match of that window must come out the same under both values
    if (guard_covered) {
      bool taken = false;
      for (int m = 0; m < kPorts; ++m) {
        taken = taken || (((rec.gnt_valid >> m) & 1u) && rec.gnt_output[m] == output && rec.gnt_class[m] == high);
      }
      cover_misses += !taken;
    }

    // Probes, one at a time, from every sweeper and at both slot phases
    if (probes_sent < probes && !probe_open && tick % (3 * kPorts) == probes_sent % 2) {
      probe_input = sweepers[static_cast<size_t>(probes_sent % sweeper_count)];
      probe_sent = tick;
      probe_open = true;
      ++probes_sent;
      send_sweep(probe_input, -1);
    }
    if (sweeping && !destroyed_moved && later_granted < 126) plan_match();

    // Cells of the input, sent from here so that each one reaches the
    // selector a fixed number of SCs after it is sent. Once the descriptor
    // is destroyed, a cell whose copy the model places in the middle buffer
    // waits an SC, so that the later copies queue where they can pass.
    if (input_ready()) {
      Aim aim = voqs.fired ? aim_of(input, low, 1) : Aim();
      if (aim.valid && aim.last == mid) {
        ++input_steered;
      } else {
        send_tracked(input, prio_low, false, output, 1);
      }
    }

    // Credit view of the next match
    high_view = env.shared_held(output, high);
  };

  // Low-class cells of the input at line rate. With no shared slot for the
  // low class only the in-order copy moves, on the reserved slot, so the
  // others queue in every middle buffer. The input pauses while the
  // descriptor error is armed.
  bool armed = false;
  int pause = 0;
  bool burst_sent = false;
  int position_at_burst = -1;
  int later_at_burst = -1;
  int before_at_burst = -1;
  input_on = true;
  for (int k = 0; k < max_scs && !destroyed_moved; ++k) {
    input_on = pause == 0;
    env.run(kSc);
    if (probes_seen < probes) continue;

    // The arm fires on the next copy linked behind a VOQ head of the middle
    // buffer, one of the input's. The input pauses first, because the write
    // takes effect some SCs before it completes and no copy may be linked in
    // between.
    if (!armed && pause == 0 && copies_queued(low, false) >= arm_backlog) pause = 1;
    if (!armed && pause > 0 && ++pause > arm_pause) {
      env.apb_write(kRegEccInject, destroy_descriptor(mid));
      voqs.arm(mid);
      armed = true;
      pause = 0;
    }

    // The later copies queue while the earlier ones leave in number order.
    // When few are left ahead of the copy just before the destroyed one,
    // high-class copies take the output while the shared slots open to the
    // low class.
    if (armed && voqs.fired && !burst_sent) {
      int position = position_of_destroyed();
      int before = position > 0 ? queued_before(voqs.at(mid, low, output)[static_cast<size_t>(position - 1)].seq) : 0;
      if (position >= 0 && before <= order_margin) {
        position_at_burst = position;
        later_at_burst = copies_queued(low, true);
        before_at_burst = before;
        for (int p = 0; p < kPorts; ++p) {
          if (p == input) continue;
          for (int n = 0; n < burst_per_port; ++n) {
            send_tracked(p, prio_high, false, output, 1);
            ++burst_left;
          }
        }
        burst_sent = true;
      }
    }
    if (burst_granted && !sweeping) {
      guard_covered = true;
      env.apb_write(kRegOutLimit, limit_both);
      env.run(2 * kSc);
      guard_covered = false;
      later_backlog_at_limit = copies_queued(low, true);
      sweeping = true;
    }
  }
  sweeping = false;
  input_on = false;
  settle(env, tracker, 4 * timeout + 3000, 60000);
  uint32_t status = int_take(env);
  uint32_t log = env.apb_read(kRegEccLog);
  const VoqCopy& hit = voqs.destroyed;
  std::printf("  input %d, output %d, middle buffer %d, sweeps from inputs", input, output, mid);
  for (int p : sweepers) std::printf(" %d", p);
  std::printf("\n  sweep decisions predicted %d, mispredicted %d, aimed without a sure prediction %d, input cells "
              "held back from the middle buffer %d\n",
              aims_hit, aims_missed, aims_unsure, input_steered);
  std::printf("  send-to-grant latency %d matches%s, sweeps %d (to every output %d, %d of them near the end, "
              "without a free input %d, followed by a low-class cell %d, led by one %d), swept at their match %d, "
              "missed %d\n",
              latency, latency_same ? "" : " (not constant)", sweeps_sent, broadcasts, late_broadcasts, sweeps_unsent,
              followers, leaders, sweep_hits, sweep_misses);
  std::printf("  destroyed copy %d deep with %d earlier copies ahead of the one before it when the output was "
              "opened, %d later copies queued then and %d at the limit change\n",
              position_at_burst, before_at_burst, later_at_burst, later_backlog_at_limit);
  std::printf("  destroyed copy: stored %d (input %d, output %d, class %d, number %d), moved %d after "
              "%d copies ahead of it in its buffer and %d later copies of its input\n",
              voqs.fired ? 1 : 0, hit.input, hit.output, hit.cls, hit.seq, destroyed_moved ? 1 : 0,
              ahead_granted, later_at_move);
  std::printf("  destroyed copy granted the %s slot with %d shared slots held (%d of them high-class), "
              "reserve_ok %d\n",
              kind_at_move == 2 ? "reserved" : kind_at_move == 1 ? "shared" : "no", shared_at_move, high_at_move,
              reserve_ok_at_move ? 1 : 0);
  std::printf("  matches with the destroyed copy at the head %d: its buffer swept %d, output taken by a high-class "
              "copy %d, by a copy from another buffer %d, neither %d\n",
              head_matches, head_swept, head_high, head_other, head_idle);
  std::printf("  first-priority matches with the destroyed copy at the head: %d, its buffer swept in %d, "
              "limit window misses %d\n",
              blocks, blocks_covered, cover_misses);
  std::printf("  cells %zu, copies lost %d, ECC_LOG %s, INT_STATUS %s\n", tracker.cells.size(),
              tracker.missing(), hex(log).c_str(), hex(status).c_str());
  env.expect(cover_misses == 0, "a match while the low limit changed had no high-class grant at the output");
  env.expect(voqs.fired && hit.output == output && hit.cls == low && hit.input == input,
             "the destroyed descriptor was not one of the input's low-class copies");
  env.expect(destroyed_moved, "the copy with the destroyed descriptor never left its middle buffer");
  env.expect(later_at_move == 126, std::to_string(later_at_move) +
                                       " later copies reached the output buffer ahead of the destroyed one, " +
                                       std::to_string(high_at_move) +
                                       " high-class copies held shared slots, so the aimed state was missed");
  env.expect(kind_at_move == 2 && shared_at_move == 126 && reserve_ok_at_move,
             "the destroyed head did not take the reserved slot with the shared slots held and reserve_ok");
  env.expect(tracker.missing() == 1,
             std::to_string(tracker.missing()) + " copies lost, expected the destroyed one");
  env.expect((log & (kEccLogValid | kEccLogSource)) == (kEccLogValid | (kEccTargetMid + static_cast<uint32_t>(mid))) &&
                 (log & kEccLogUncorr) != 0,
             "ECC_LOG reads " + hex(log) + " after the descriptor error");
  env.expect((status & kIntLossTimeout) != 0, "loss timeout cause (bit 4) not raised");
  env.expect((status & (kIntLate | kIntFatal)) == 0, "a late discard or a fatal cause was raised");
  check_loss_counts(env, tracker, loss_base, "destroyed head");

  // The class goes on
  env.sc_hook = nullptr;
  Tracker after;
  for (int k = 0; k < 40; ++k) {
    after.send(env, env.new_cell(input, prio_low, false, output));
    tracker.cells.push_back(after.cells.back());
    env.run(kSlot);
  }
  settle(env, after, 3000, 60000);
  env.expect(after.all_resolved() && after.missing() == 0, "low-class cells after the loss did not drain");
  write_off_lost(env, tracker);
  env.final_checks();
  env.check_counters();
  expect_delivered(env, 150);
}

// ----------------------------------------------------------------------------
// Stalled outputs
// ----------------------------------------------------------------------------
void test_stall_output(Env& env) {
  const int group_stalled = 100;
  const int stalled = kPorts > 8 ? 4 : 2;
  env.set_group(group_stalled, (1u << stalled) - 1u);
  env.opt.allow_admission_drops = true;
  env.opt.credit_load = 32;
  start(env);
  Tracker tracker;

  // Outputs 0 to 3 stalled (0 and 1 at 4 ports), multicast cells to them
  // from every input
  for (int o = 0; o < stalled; ++o) stall_output(env, o);
  std::array<uint64_t, 32> tx_start{};
  std::array<uint64_t, 32> offered{};
  const uint64_t window = 30000;
  for (uint64_t t = 0; t < window; t += kSlot) {
    if (t == 6000) {
      for (int o = 0; o < kPorts; ++o) tx_start[o] = env.tx(o, 0) + env.tx(o, 1);
    }
    for (int i = 0; i < kPorts; ++i) {
      if (env.uniform() >= 0.8) continue;
      if (env.uniform() < 0.5) {
        tracker.send(env, env.new_cell(i, env.randint(0, 7), true, group_stalled));
      } else {
        int o = env.randint(stalled, kPorts - 1);
        tracker.send(env, env.new_cell(i, env.randint(0, 7), false, o));
        if (t >= 6000) ++offered[o];
      }
    }
    env.run(kSlot);
  }
  int pruned = 0;
  int dropped = 0;
  for (const Cell* c : tracker.cells) {
    if (!c->mcast) continue;
    if (c->state == CellState::kDropped) ++dropped;
    else if (c->state != CellState::kQueued && c->state != CellState::kSending &&
             c->state != CellState::kSent && c->pruned != c->fanout) ++pruned;
  }
  double worst = 1.0;
  for (int o = stalled; o < kPorts; ++o) {
    uint64_t sent = env.tx(o, 0) + env.tx(o, 1) - tx_start[o];
    double rate = offered[o] ? static_cast<double>(sent) / static_cast<double>(offered[o]) : 1.0;
    worst = std::min(worst, rate);
    if (rate < 0.97) {
      env.error("output " + std::to_string(o) + " delivered " + std::to_string(sent) + " of " +
                std::to_string(offered[o]) + " offered cells while outputs 0 to " + std::to_string(stalled - 1) + " stalled");
    }
  }
  std::printf("  FCN-%d cells pruned %d, dropped %d, worst delivered/offered at the other outputs %.3f\n",
              stalled, pruned, dropped, worst);
  env.expect(pruned + dropped > 0, "no multicast cell was pruned or dropped by the threshold");
  for (int o = 0; o < stalled; ++o) release_output(env, o, 64);
  env.drain(400000);

  env.final_checks();
  env.check_counters();
  expect_delivered(env, per_port(1000));
}

// ----------------------------------------------------------------------------
// Broadcast with one stalled output and ageing on
// ----------------------------------------------------------------------------
namespace {

constexpr int kGroupAll    = 4095;
constexpr int kGroupPinned = 4094;

// Copies of one output per middle buffer, placed less granted, and the
// fewest buffers available to a decision since the last restart
struct MidHeld {
  int output = 0;
  std::vector<int64_t> held = std::vector<int64_t>(static_cast<size_t>(kPorts), 0);
  std::vector<uint64_t> placed = std::vector<uint64_t>(static_cast<size_t>(kPorts), 0);
  int fewest_avail = kPorts;

  void update(const ScRecord& rec) {
    for (int m = 0; m < kPorts; ++m) {
      size_t k = static_cast<size_t>(m);
      if (((rec.gnt_valid >> m) & 1u) && rec.gnt_output[m] == output) --held[k];
      if (((rec.cp_valid >> m) & 1u) && rec.cp_output[m] == output) {
        ++held[k];
        ++placed[k];
      }
    }
    fewest_avail = std::min(fewest_avail, popcount(rec.dec_avail));
  }

  int64_t most() const { return *std::max_element(held.begin(), held.end()); }

  std::string list() const {
    std::string text;
    for (int64_t n : held) text += " " + std::to_string(n);
    return text;
  }
};

// Copies of the stalled output that one middle buffer may hold, so that the
// buffer stays available to the other outputs (architecture section 16)
constexpr int64_t kStalledPerBuffer = 126;

// One cell of the pinned group and three idle SCs from one input. The
// cell's FCN is NUM_PORTS - 1, so a fixed extra step of one after every
// fourth decision would bring the allocation pointer back after each cell,
// and each output of the group would take its copies from one middle buffer.
void send_pinned(Env& env, Tracker& tracker, int input, int prio) {
  tracker.send(env, env.new_cell(input, prio, true, kGroupPinned));
  env.run(2 * kSlot);
}

// Groups kGroupAimed + r hold the aimed output and the first r outputs of
// the list below it
constexpr int kGroupAimed = 4064;

// Cells of one input whose copy for the aimed output lands in a target
// middle buffer. With one cell in flight and no other traffic, the pointer
// of the decision that takes it has moved only by the extra steps, which
// the selector model gives from its decision counter and LFSR. The cell
// then takes the group whose rank of the aimed output reaches the target.
struct Aim {
  int input = 0;
  int aimed = 0;
  int target = 0;
  std::vector<int> below;
  int lag = -1;  // SC records from a send to the one that shows its decision
  uint64_t records = 0;
  uint64_t sent_at = 0;
  bool in_flight = false;
  bool second = false;
  int predicted = -1;
  uint64_t hits = 0;
  uint64_t misses = 0;

  uint32_t fanout(int rank) const {
    uint32_t bits = 1u << aimed;
    for (int k = 0; k < rank; ++k) bits |= 1u << below[static_cast<size_t>(k)];
    return bits;
  }

  void observe(const ScRecord& rec) {
    ++records;
    second = rec.second;
    if (!in_flight || !((rec.dec_valid >> input) & 1u)) return;
    in_flight = false;
    int seen = static_cast<int>(records - sent_at);
    if (predicted >= 0) {
      if (seen == lag && rec.dec_ptr == predicted) ++hits;
      else ++misses;
    }
    lag = seen;
  }

#ifdef JX_HAVE_SEL_MODEL
  // Pointer of the decision that takes a cell sent now. The model decides
  // one SC ahead of the records, so lag - 2 idle decisions come first.
  int project(const jx::SelectorModel& sel) const {
    int ptr = sel.alloc_ptr();
    int count = sel.decision_count();
    uint32_t v = sel.step_lfsr();
    for (int d = 0; d < lag - 2; ++d) {
      count = (count + 1) % jx::kExtraStepPeriod;
      if (count != 0) continue;
      ptr = (ptr + static_cast<int>(v % static_cast<uint32_t>(kPorts))) % kPorts;
      v = jx::step_lfsr_next(v);
    }
    return ptr;
  }
#endif

  // Sends the next cell after an SC record, one at a time
  void step(Env& env, Tracker& tracker) {
    uint64_t seen = records;
    while (records == seen) env.run(1);
    if (in_flight || second) return;
    int rank = 0;
    predicted = -1;
#ifdef JX_HAVE_SEL_MODEL
    if (lag >= 2) {
      predicted = project(env.selector_model());
      rank = (target - predicted + kPorts) % kPorts;
      if (rank > static_cast<int>(below.size())) return;
    }
#endif
    tracker.send(env, env.new_cell(input, 7, true, kGroupAimed + rank));
    sent_at = records;
    in_flight = true;
  }
};

// Starts the switch with ageing on and the groups of the stall tests
void start_stall(Env& env, uint32_t pinned_fanout, uint32_t age_limit, int hold_limit, const Aim* aim = nullptr) {
  env.set_group(kGroupAll, kAllPorts);
  env.set_group(kGroupPinned, pinned_fanout);
  if (aim) {
    for (int r = 0; r <= static_cast<int>(aim->below.size()); ++r) env.set_group(kGroupAimed + r, aim->fanout(r));
  }
  env.opt.allow_admission_drops = true;
  env.opt.credit_load = 32;
  env.opt.watchdog = 40000;
  env.cfg_age_enable = true;
  env.cfg_hold_limit = hold_limit;
  start(env);
  env.apb_write(kRegAge, age_limit | (static_cast<uint32_t>(hold_limit) << 16));
  int_take(env);
}

bool others_drained(Env& env, const Tracker& tracker, uint32_t stalled_mask) {
  for (const Cell* c : tracker.cells) {
    if (c->state == CellState::kAdmitted && (c->pruned & ~c->delivered & ~stalled_mask) != 0) return false;
  }
  for (int p = 0; p < kPorts; ++p) {
    if (env.queued(p) != 0) return false;
  }
  return true;
}

}  // namespace

void test_bcast_stall(Env& env) {
  const int stalled = fold(5);
  const uint32_t age_limit = 64;
  const uint32_t short_age = 4;
  const int hold_limit = 4;
  Aim aim;
  aim.input = fold(2);
  aim.aimed = kPorts - 1;
  aim.target = 0;
  for (int o = 0; o < aim.aimed; ++o) {
    if (o != stalled) aim.below.push_back(o);
  }
  start_stall(env, kAllPorts & ~(1u << stalled), age_limit, hold_limit, &aim);

  MidHeld held;
  held.output = stalled;
  MidHeld aimed_held;
  aimed_held.output = aim.aimed;
  uint64_t long_run_cycle = 0;
  env.sc_hook = [&](const ScRecord& rec) {
    held.update(rec);
    aimed_held.update(rec);
    aim.observe(rec);
    if (env.hold_run > hold_limit && long_run_cycle == 0) long_run_cycle = rec.cycle;
  };
  hold_credits(env, stalled);
  Tracker bcast;
  auto offer = [&](double load, uint64_t cycles, uint64_t* counted) {
    for (uint64_t t = 0; t < cycles; t += kSlot) {
      for (int i = 0; i < kPorts; ++i) {
        if (env.uniform() >= load / kPorts) continue;
        bcast.send(env, env.new_cell(i, env.randint(0, 7), true, kGroupAll));
        if (counted) ++*counted;
      }
      env.run(kSlot);
    }
  };
  auto drain_others = [&](uint32_t stalled_mask, const char* what) {
    env.run_until([&] { return others_drained(env, bcast, stalled_mask); }, 100000, what);
  };

  // Cells offered at 0.9 load over a window, and the fewest sent in it by
  // an output other than the stalled one
  auto rate_window = [&](uint64_t* offered, uint64_t* least) {
    std::array<uint64_t, 32> tx_start{};
    for (int o = 0; o < kPorts; ++o) tx_start[o] = env.tx(o, 0) + env.tx(o, 1);
    offer(0.9, 30000, offered);
    *least = UINT64_MAX;
    for (int o = 0; o < kPorts; ++o) {
      if (o != stalled) *least = std::min(*least, env.tx(o, 0) + env.tx(o, 1) - tx_start[o]);
    }
  };

  // Rate of the other outputs, after a warm-up that fills the stalled
  // output's buffer and lets the threshold prune it
  offer(0.9, 6000, nullptr);
  uint64_t offered = 0;
  uint64_t min_sent = 0;
  rate_window(&offered, &min_sent);
  uint64_t holds_at_rate = env.hold_pulses;
  drain_others(1u << stalled, "the broadcast cells to drain with one output stalled");

  // Age hold. The highest output stops, unicast cells fill its output
  // buffer, and its copies are then aimed at one middle buffer until that
  // buffer is past 126 cells. Aged broadcast heads hold the decision until
  // the output resumes. The largest congestion factor keeps the aimed
  // output below the threshold, and a short age limit ages a head within a
  // few SCs of waiting.
  env.apb_write(kRegCtrl, 1u | (5u << 4));
  env.apb_write(kRegAge, short_age | (static_cast<uint32_t>(hold_limit) << 16));
  hold_credits(env, aim.aimed);
  Tracker aimed;
  const uint64_t aim_limit = 60000;
  uint64_t aim_start = env.cycle();
  auto waiting = [&] {
    int64_t total = 0;
    for (int64_t n : aimed_held.held) total += n;
    return total;
  };
  while (waiting() < 4 && env.cycle() - aim_start < aim_limit) {
    aimed.send(env, env.new_cell(aim.input, 7, false, aim.aimed));
    env.run(kSlot);
  }
  env.run(20 * kSlot);
  int64_t stray = aimed_held.most();
  held.fewest_avail = kPorts;
  while (held.fewest_avail == kPorts && env.cycle() - aim_start < aim_limit) aim.step(env, aimed);
  uint64_t aim_cycles = env.cycle() - aim_start;
  int fewest_aimed = held.fewest_avail;
  std::string aimed_text = aimed_held.list();
  offer(0.25, 600, nullptr);
  env.run(1200);
  uint64_t holds = env.hold_pulses - holds_at_rate;
  return_credits(env, aim.aimed);
  for (Cell* c : aimed.cells) bcast.cells.push_back(c);
  drain_others(1u << stalled, "the aimed output and the held broadcast cells to drain");

  // Overload with output 5 still stalled
  held.fewest_avail = kPorts;
  offer(1.25, 12000, nullptr);
  env.run(2000);
  uint64_t pulses_before = env.hold_pulses;
  uint32_t cnt_hold = env.apb_read(kRegCntHold);
  uint64_t pulses_after = env.hold_pulses;
  uint32_t status = int_take(env);
  drain_others(1u << stalled, "the other outputs to drain with one output stalled");
  int fewest_overload = held.fewest_avail;

  uint64_t total = 0;
  uint64_t most_placed = 0;
  int reached = 0;
  for (uint64_t n : held.placed) {
    total += n;
    most_placed = std::max(most_placed, n);
    reached += n > 0;
  }
  int dropped = 0;
  for (const Cell* c : bcast.cells) dropped += c->state == CellState::kDropped;
  std::printf("  broadcast cells %zu, dropped %d, offered at 0.9 %" PRIu64
              ", least sent by another output %" PRIu64 "\n",
              bcast.cells.size(), dropped, offered, min_sent);
  std::printf("  cells to output %d %zu over %" PRIu64 " cycles, %" PRIu64 " aimed decisions as predicted, %" PRIu64
              " not, fewest available buffers %d\n",
              aim.aimed, aimed.cells.size(), aim_cycles, aim.hits, aim.misses, fewest_aimed);
  std::printf("  copies for output %d held per middle buffer (%" PRId64 " before aiming):%s\n", aim.aimed, stray,
              aimed_text.c_str());
  std::printf("  age holds %" PRIu64 " (%" PRIu64 " at 0.9 load), CNT_HOLD %u, runs %" PRIu64
              ", longest run %d SCs (hold limit %d), INT_STATUS %s\n",
              holds, holds_at_rate, cnt_hold, env.hold_runs, env.hold_run_max, hold_limit,
              hex(status).c_str());
  std::printf("  overload: fewest available buffers %d; copies for output %d held per middle buffer:%s\n",
              fewest_overload, stalled, held.list().c_str());
  std::printf("  decisions compared with the model %" PRIu64 ", differing %" PRIu64 "\n",
              env.decisions_compared, env.decisions_skipped);
  if (long_run_cycle) {
    std::printf("  first run of holds past the limit at cycle %" PRIu64 "\n", long_run_cycle);
  }

  env.expect(min_sent * 100 >= offered * 95,
             "with output " + std::to_string(stalled) + " stalled another output sent only " +
                 std::to_string(min_sent) + " of " + std::to_string(offered) +
                 " offered broadcast cells");
  env.expect(fewest_aimed < kPorts, "no middle buffer passed 126 cells with the aimed output stopped");
  env.expect(holds > 0, "no age hold was reached");
  env.expect(cnt_hold >= pulses_before && cnt_hold <= pulses_after,
             "CNT_HOLD reads " + std::to_string(cnt_hold) + ", " + std::to_string(pulses_before) +
                 " holds seen");
  env.expect((status & (1u << 8)) != 0, "INT_STATUS bit 8 not set by the age holds");
  env.expect(env.hold_run_max <= hold_limit,
             "age holds in " + std::to_string(env.hold_run_max) + " consecutive SCs, first past the " +
                 "limit at cycle " + std::to_string(long_run_cycle));
  env.expect(env.hold_run_max == hold_limit,
             "no run of age holds reached hold_limit, so no SC passed over a held input");

  // The extra pointer step every fourth decision moves the stalled output's
  // copies round all buffers, none more than twice its share
  env.expect(reached == kPorts, "copies for the stalled output reached only " +
                                    std::to_string(reached) + " middle buffers");
  env.expect(most_placed * kPorts <= 2 * total + static_cast<uint64_t>(kPorts * kPorts),
             "one middle buffer took " + std::to_string(most_placed) + " of " + std::to_string(total) +
                 " copies for the stalled output");

  // After the holds, with the output still stalled, the other outputs keep
  // the offered rate, and no buffer holds more of its copies than the bound
  env.sc_hook = [&](const ScRecord& rec) { held.update(rec); };
  held.fewest_avail = kPorts;
  uint64_t offered_after = 0;
  uint64_t min_after = 0;
  rate_window(&offered_after, &min_after);
  env.sc_hook = nullptr;
  std::printf("  after the holds: offered at 0.9 %" PRIu64 ", least sent by another output %" PRIu64
              ", fewest available buffers %d\n",
              offered_after, min_after, held.fewest_avail);
  std::printf("  end of the stall: copies for output %d held per middle buffer:%s (bound %" PRId64 ")\n",
              stalled, held.list().c_str(), kStalledPerBuffer);
  env.expect(min_after * 100 >= offered_after * 95,
             "after the age holds another output sent only " + std::to_string(min_after) + " of " +
                 std::to_string(offered_after) + " offered broadcast cells");
  env.expect(held.most() <= kStalledPerBuffer,
             "a middle buffer holds " + std::to_string(held.most()) + " copies for output " +
                 std::to_string(stalled) + " at the end of the stall, bound " +
                 std::to_string(kStalledPerBuffer));

  return_credits(env, stalled);
  env.drain(400000);
  env.final_checks();
  env.check_counters();
  expect_delivered(env, per_port(2000));
}

// ----------------------------------------------------------------------------
// Stalled output under traffic that keeps the pointer in place
// ----------------------------------------------------------------------------
void test_bcast_stall_pinned(Env& env) {
  const int stalled = fold(5);
  const int pinned_input = fold(2);
  const int hold_limit = 4;
  const uint32_t age_limit = 64;
  const uint32_t fanout = kAllPorts & ~(1u << fold(15));
  start_stall(env, fanout, age_limit, hold_limit);

  MidHeld held;
  held.output = stalled;
  env.sc_hook = [&](const ScRecord& rec) { held.update(rec); };
  hold_credits(env, stalled);

  // The pinned flow alone, until the stalled output has filled its own
  // buffer and its copies wait in the middle buffers
  Tracker cells;
  for (int k = 0; k < 400; ++k) send_pinned(env, cells, pinned_input, 7);
  std::string filled = held.list();

  // The same flow at 0.5 cells per slot beside broadcast cells at 0.4 from
  // the other inputs, counted per output
  std::array<uint64_t, 32> tx_start{};
  std::array<uint64_t, 32> offered{};
  for (int o = 0; o < kPorts; ++o) tx_start[o] = env.tx(o, 0) + env.tx(o, 1);
  held.fewest_avail = kPorts;
  uint64_t holds_before = env.hold_pulses;
  const double load = 0.4;
  for (uint64_t t = 0; t < 24000; t += 2 * kSlot) {
    cells.send(env, env.new_cell(pinned_input, 7, true, kGroupPinned));
    for (int o = 0; o < kPorts; ++o) offered[o] += (fanout >> o) & 1u;
    for (int slot = 0; slot < 2; ++slot) {
      for (int i = 0; i < kPorts; ++i) {
        if (i == pinned_input || env.uniform() >= load / (kPorts - 1)) continue;
        cells.send(env, env.new_cell(i, env.randint(0, 7), true, kGroupAll));
        for (int o = 0; o < kPorts; ++o) ++offered[o];
      }
      env.run(kSlot);
    }
  }
  uint64_t holds = env.hold_pulses - holds_before;
  std::string worst_text;
  double worst = 1.0;
  for (int o = 0; o < kPorts; ++o) {
    if (o == stalled || offered[o] == 0) continue;
    uint64_t sent = env.tx(o, 0) + env.tx(o, 1) - tx_start[o];
    double rate = static_cast<double>(sent) / static_cast<double>(offered[o]);
    if (rate < worst) {
      worst = rate;
      worst_text = "output " + std::to_string(o) + " sent " + std::to_string(sent) + " of " +
                   std::to_string(offered[o]) + " offered cells";
    }
  }
  std::printf("  copies for output %d held per middle buffer after the pinned flow alone:%s\n", stalled,
              filled.c_str());
  std::printf("  at the end of the stall:%s (bound %" PRId64 "), fewest available buffers %d\n",
              held.list().c_str(), kStalledPerBuffer, held.fewest_avail);
  std::printf("  age holds %" PRIu64 ", worst other output: %s\n", holds,
              worst_text.empty() ? "none" : worst_text.c_str());
  env.expect(worst >= 0.95, "with output " + std::to_string(stalled) + " stalled " + worst_text);
  env.expect(held.most() <= kStalledPerBuffer,
             "a middle buffer holds " + std::to_string(held.most()) + " copies for output " +
                 std::to_string(stalled) + " at the end of the stall, bound " +
                 std::to_string(kStalledPerBuffer));

  env.sc_hook = nullptr;
  return_credits(env, stalled);
  env.drain(400000);
  env.final_checks();
  env.check_counters();
  expect_delivered(env, per_port(1000));
}

// ----------------------------------------------------------------------------
// Order of a multicast flow under pruning
// ----------------------------------------------------------------------------
void test_prune_order(Env& env) {
  const int group_flow = 200;
  const int flow_input = 0;
  const int flow_prio = 7;
  const int congested = kPorts / 2 - 1;
  env.set_group(group_flow, (1u << (congested + 1)) - 1u);
  env.opt.allow_admission_drops = true;
  env.opt.credit_load = 32;
  start(env);

  // A factor of 1/8 lets the congested output reach the threshold with fewer
  // held copies
  env.apb_write(kRegCtrl, 0u << 4);
  Tracker flow;
  Tracker other;
  for (int phase = 0; phase < 10; ++phase) {
    bool congest = phase % 2 == 0;
    if (congest) stall_output(env, congested);
    double other_load = congest ? 0.6 : 0.03;
    uint64_t length = congest ? 1500 : 3500;
    for (uint64_t t = 0; t < length; t += kSlot) {
      if ((t / kSlot) % 2 == 0) {
        flow.send(env, env.new_cell(flow_input, flow_prio, true, group_flow));
      }
      for (int i = 1; i < kPorts; ++i) {
        if (env.uniform() < other_load) other.send(env, env.new_cell(i, flow_prio, false, congested));
      }
      env.run(kSlot);
    }
    if (congest) release_output(env, congested, 64);
  }
  env.drain(600000);

  int pruned = 0;
  int full = 0;
  int dropped = 0;
  for (const Cell* c : flow.cells) {
    if (c->state == CellState::kDropped) {
      ++dropped;
      continue;
    }
    if (c->pruned == c->fanout) ++full;
    else ++pruned;
  }
  int order_errors = 0;
  for (int o = 0; o < congested; ++o) {
    uint64_t last = 0;
    const Cell* last_cell = nullptr;
    for (const Cell* c : flow.cells) {
      if (c->state == CellState::kDropped || !((c->delivered >> o) & 1u)) continue;
      if (last_cell && c->first_beat[o] <= last) {
        if (++order_errors <= 10) {
          env.error("output " + std::to_string(o) + ": " + cell_name(c) + " left before " +
                    cell_name(last_cell) + " (" + hex(c->pruned) + " after " +
                    hex(last_cell->pruned) + ")");
        }
      }
      last = c->first_beat[o];
      last_cell = c;
    }
  }
  std::printf("  flow cells %zu: full fanout %d, pruned %d, dropped %d, out of order %d; "
              "output %d cells %zu\n",
              flow.cells.size(), full, pruned, dropped, order_errors, congested, other.cells.size());
  env.expect(order_errors == 0, std::to_string(order_errors) + " flow cells out of ingress order");
  env.expect(pruned > 0 && full > 0, "the flow was not both pruned and unpruned");
  env.final_checks();
  env.check_counters();
  expect_delivered(env, per_port(500));
}

// ----------------------------------------------------------------------------
// Group table ECC: a corrected and an uncorrectable entry
// ----------------------------------------------------------------------------
void test_group_ecc(Env& env) {
  const int group_single = 20;
  const int group_double = 21;
  const uint32_t fanout = kAllPorts >> 1;
  env.set_group(group_single, 1u);
  env.set_group(group_double, 1u);
  start(env);
  int_take(env);

  // Clean traffic through every middle buffer logs no ECC event
  for (int round = 0; round < kPorts; ++round) {
    for (int i = 0; i < kPorts; ++i) env.send(env.new_cell(i, 7, false, (i + round) % kPorts));
    env.run(kSlot);
  }
  env.drain(20000);
  uint32_t corr_base = env.apb_read(kRegCntEccCorr);
  uint32_t uncorr_base = env.apb_read(kRegCntEccUncorr);
  uint32_t clean_log = env.apb_read(kRegEccLog);
  env.expect(corr_base == 0 && uncorr_base == 0 && clean_log == 0,
             "ECC counters " + std::to_string(corr_base) + " and " + std::to_string(uncorr_base) +
                 ", ECC_LOG " + hex(clean_log) + " after clean traffic");

  // Arms the table, rewrites one entry and commits it. The flipped bits sit
  // in that entry, and lookups of its group read them.
  auto rewrite = [&env, fanout](int group, uint32_t inject) {
    env.apb_write(kRegEccInject, inject);
    env.apb_write(kGroupShadow + 4u * group, fanout);
    env.apb_write(kRegGtCommit, 1);
    env.run_until([&env] { return (env.apb_read(kRegStatus) & 0x2u) == 0; }, 400000, "commit copy");
    env.set_group(group, fanout);
  };

  // A single-bit error is corrected and the cells keep their fanout
  rewrite(group_single, kEccTargetGroup);
  for (int i = 0; i < kPorts; ++i) env.send(env.new_cell(i, 7, true, group_single));
  env.drain(20000);
  uint32_t corr = env.apb_read(kRegCntEccCorr) - corr_base;
  uint32_t log = env.apb_read(kRegEccLog);
  uint32_t status = int_take(env);
  std::printf("  single-bit: corrected %u, ECC_LOG %s, INT_STATUS %s\n", corr, hex(log).c_str(),
              hex(status).c_str());
  env.expect(corr >= 1, "CNT_ECC_CORR did not rise after a single-bit group table error");
  env.expect(log == kEccLogValid, "ECC_LOG reads " + hex(log) + ", expected " + hex(kEccLogValid));
  env.expect((status & kIntEccCorr) != 0, "INT_STATUS bit 0 not set by the corrected entry");

  // A double-bit error drops the cells of that group as GROUP_ECC
  rewrite(group_double, kEccTargetGroup | kInjectDouble);
  for (int i = 0; i < kPorts; ++i) {
    Cell* cell = env.new_cell(i, 0, true, group_double);
    cell->expect_drop = kDropGroupEcc;
    env.send(cell);
  }
  env.drain(20000);
  uint32_t uncorr = env.apb_read(kRegCntEccUncorr) - uncorr_base;
  log = env.apb_read(kRegEccLog);
  status = int_take(env);
  std::printf("  double-bit: uncorrectable %u, ECC_LOG %s, INT_STATUS %s\n", uncorr, hex(log).c_str(),
              hex(status).c_str());
  env.expect(uncorr >= 1, "CNT_ECC_UNCORR did not rise after a double-bit group table error");
  env.expect(log == (kEccLogValid | kEccLogUncorr),
             "ECC_LOG reads " + hex(log) + ", expected " + hex(kEccLogValid | kEccLogUncorr));
  env.expect((status & kIntEccUncorr) != 0 && (status & kIntFatal) == 0,
             "INT_STATUS " + hex(status) + " after an uncorrectable group table entry");
  env.final_checks();
  env.check_counters();
}

}  // namespace tb
