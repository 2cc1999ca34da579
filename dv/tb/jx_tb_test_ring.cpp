// ============================================================================
// jx_tb_test_ring.cpp : input-buffer free ring over many laps
// ============================================================================

#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <string>
#include <vector>

#include "jx_tb_env.h"

namespace tb {

namespace {

constexpr int    kGroupBroadcast  = 4095;
constexpr int    kBufferCells     = 128;
constexpr int    kTargetLimit     = 120;
constexpr int    kNearFull        = 112;
constexpr double kStartChance     = 0.09;
constexpr double kFaultChance     = 0.15;

// Churn length and the least that it must reach. The full build runs more
// than ten times slower per cycle, so it churns for fewer laps.
struct Goals {
  uint64_t cycles;
  double laps;
  double laps_near_full;
  uint64_t rounds;
  int64_t raced;
};
constexpr Goals kGoals = kPorts > 8 ? Goals{16000, 7.0, 0.4, 2, 30} : Goals{72000, 24.0, 2.0, 6, 50};

std::string laps_text(double laps) {
  char text[32];
  std::snprintf(text, sizeof(text), "%.1f", laps);
  return text;
}

// Cycles of the churn phase, +cycles=N to change them
uint64_t churn_cycles() {
  const char* arg = Verilated::commandArgsPlusMatch("cycles=");
  if (arg && std::strlen(arg) > 8) return std::strtoull(arg + 8, nullptr, 10);
  return kGoals.cycles;
}

// One input buffer kept near full, with the harness view of its cells
struct Target {
  int port = 0;
  std::deque<Cell*> pending;  // sent, ingress result not yet seen
  int64_t admitted = 0;
  int64_t dequeued = 0;
  int64_t faults_sent = 0;
  int64_t faults_dropped = 0;
  int64_t good_dropped = 0;
  int64_t near_full_scs = 0;
  int64_t scs = 0;
  int64_t raced = 0;          // drops whose ingress event fell in a read-out SC
  int64_t pushes_seen = 0;
  int64_t pushes_near_full = 0;
  bool readout_next = false;  // the next SC reads out a cell of this buffer
  std::deque<uint64_t> readout_scs;

  int64_t stored() const { return admitted - dequeued; }
  // Pushes into the free ring that the harness can be sure of: every
  // read-out and every drop of a cell with a fault, which holds a slot
  int64_t pushes() const { return dequeued + faults_dropped; }
};

const Fault kFaults[] = {Fault::kCrc, Fault::kVersion, Fault::kDest, Fault::kShort, Fault::kLong,
                         Fault::kTuser};

Cell* target_cell(Env& env, int port) {
  int prio = env.uniform() < 0.7 ? env.randint(4, 7) : env.randint(0, 3);
  int dest = env.randint(0, kPorts - 1);
  if (env.uniform() < kFaultChance) {
    Fault f = kFaults[env.randint(0, static_cast<int>(sizeof(kFaults) / sizeof(kFaults[0])) - 1)];
    return env.new_cell(port, prio, false, dest, f);
  }
  return env.new_cell(port, prio, false, dest);
}

// Results of the ingress, in the order of the cells of one port
void collect(Target& t) {
  while (!t.pending.empty()) {
    Cell* c = t.pending.front();
    bool admitted = c->state == CellState::kAdmitted || c->state == CellState::kDone;
    bool dropped = c->state == CellState::kDropped;
    if (!admitted && !dropped) break;
    t.pending.pop_front();
    if (admitted) {
      ++t.admitted;
      continue;
    }
    if (c->fault != Fault::kNone) {
      ++t.faults_dropped;
    } else {
      ++t.good_dropped;
    }
    for (uint64_t sc : t.readout_scs) {
      if (c->ing_cycle >= sc && c->ing_cycle < sc + kSc) {
        ++t.raced;
        break;
      }
    }
  }
}

}  // namespace

// ----------------------------------------------------------------------------
// Input-buffer free ring kept near full over many laps
// ----------------------------------------------------------------------------
// Broadcast cells from the other inputs take the whole copy capacity of an
// SC, so the unicast cells of a target buffer wait for SCs without one. The
// harness sends one broadcast in every SC while a target holds fewer cells
// than its port limit, so the buffer stays just below that limit. Its cells
// are dropped at the limit (ADMIT) or for a fault in SCs that read out other
// cells of the buffer, and each drop frees its slot.
//
// Every SC that holds a target back carries one copy to every output, twice
// the egress line rate, so a buffer stays near full only while the output
// buffers and the congestion budget take up the excess. The churn therefore
// runs in rounds. A round holds the targets until the first blocker copy is
// pruned and then sends no broadcast until the blocker cells have left.
//
// A port limit of 120 leaves 8 slots for the cells that the ingress holds
// before its verdict, so no cell finds the buffer without a slot and every
// fault is reported with its own reason.
void test_ib_ring_laps(Env& env) {
  std::vector<Target> targets;
  std::vector<int> blockers;
  const std::vector<int> target_ports = kPorts > 8 ? std::vector<int>{0, 6, 11} : std::vector<int>{0};
  for (int p = 0; p < kPorts; ++p) {
    if (std::find(target_ports.begin(), target_ports.end(), p) != target_ports.end()) {
      targets.emplace_back();
      targets.back().port = p;
    } else {
      blockers.push_back(p);
    }
  }

  env.set_group(kGroupBroadcast, kAllPorts);
  env.opt.allow_admission_drops = true;
  env.power_on_reset();
  env.configure();
  env.apb_write(kRegCtrl, 5u << 4);
  for (const Target& t : targets) {
    env.apb_write(port_reg(t.port, kPortLimit),
                  static_cast<uint32_t>(kTargetLimit) | (128u << 8) | (128u << 16));
  }

  // Dequeues from the decisions. A decision held in SC n+1 reads its cells
  // out in SC n+2.
  env.sc_hook = [&targets](const ScRecord& rec) {
    for (Target& t : targets) {
      if (t.readout_next) {
        t.readout_scs.push_back(rec.cycle);
        if (t.readout_scs.size() > 64) t.readout_scs.pop_front();
      }
      t.readout_next = ((rec.dec_valid >> t.port) & 1u) != 0;
      if (t.readout_next) ++t.dequeued;
      ++t.scs;
      if (t.stored() >= kNearFull) ++t.near_full_scs;
    }
  };

  // Churn
  const uint64_t cycles = churn_cycles();
  std::deque<Cell*> blocker_pending;  // ingress result not yet seen
  std::deque<Cell*> blocker_open;     // admitted, not yet delivered everywhere
  size_t next_blocker = 0;
  uint64_t broadcasts = 0;
  uint64_t rounds = 0;
  bool holding = true;
  uint64_t last_sc = env.last_sc_cycle();
  for (uint64_t k = 0; k < cycles; ++k) {
    for (Target& t : targets) {
      if (env.queued(t.port) == 0 && env.uniform() < kStartChance) {
        Cell* c = target_cell(env, t.port);
        if (c->fault != Fault::kNone) ++t.faults_sent;
        t.pending.push_back(c);
        env.send(c);
      }
    }
    if (env.last_sc_cycle() != last_sc) {
      last_sc = env.last_sc_cycle();
      int64_t least = kBufferCells;
      for (const Target& t : targets) least = std::min(least, t.stored());
      if (holding && least < kTargetLimit) {
        for (size_t n = 0; n < blockers.size(); ++n) {
          int b = blockers[(next_blocker + n) % blockers.size()];
          if (env.queued(b) != 0) continue;
          Cell* c = env.new_cell(b, env.randint(0, 7), true, kGroupBroadcast);
          blocker_pending.push_back(c);
          env.send(c);
          ++broadcasts;
          next_blocker = (next_blocker + n + 1) % blockers.size();
          break;
        }
      }
    }
    env.run(1);
    for (Target& t : targets) {
      collect(t);
      if (t.stored() >= kNearFull) t.pushes_near_full += t.pushes() - t.pushes_seen;
      t.pushes_seen = t.pushes();
    }

    // Round state from the blocker cells in flight
    bool pruned = false;
    while (!blocker_pending.empty()) {
      Cell* c = blocker_pending.front();
      if (c->state == CellState::kDropped) {
        pruned = true;
      } else if (c->state == CellState::kAdmitted || c->state == CellState::kDone) {
        if (c->pruned != c->fanout) pruned = true;
        blocker_open.push_back(c);
      } else {
        break;
      }
      blocker_pending.pop_front();
    }
    while (!blocker_open.empty() && blocker_open.front()->state == CellState::kDone) blocker_open.pop_front();
    size_t open = blocker_pending.size() + blocker_open.size();
    if (holding && pruned) {
      holding = false;
      ++rounds;
    } else if (!holding && open <= static_cast<size_t>(kPorts)) {
      holding = true;
    }
  }

  env.drain(400000);
  for (Target& t : targets) collect(t);
  env.sc_hook = nullptr;
  env.final_checks();
  env.check_counters();

  // Report and checks of every target
  env.expect(rounds >= kGoals.rounds, "only " + std::to_string(rounds) + " rounds ended by a pruned copy");
  std::printf("  broadcast cells sent by the other inputs: %" PRIu64
              ", rounds ended by a pruned copy: %" PRIu64 "\n",
              broadcasts, rounds);
  for (const Target& t : targets) {
    std::string id = "input buffer " + std::to_string(t.port) + ": ";
    double laps = static_cast<double>(t.pushes()) / kBufferCells;
    double laps_near = static_cast<double>(t.pushes_near_full) / kBufferCells;
    double near = t.scs ? static_cast<double>(t.near_full_scs) / static_cast<double>(t.scs) : 0.0;
    std::printf("  %sadmitted %" PRId64 ", read out %" PRId64 ", faults %" PRId64 " of %" PRId64
                " dropped, good cells dropped %" PRId64 ", drops in a read-out SC %" PRId64
                ", ring laps at least %.1f, %.1f of them at %d cells or more, SCs at %d or more %.2f\n",
                id.c_str(), t.admitted, t.dequeued, t.faults_dropped, t.faults_sent, t.good_dropped,
                t.raced, laps, laps_near, kNearFull, kNearFull, near);
    env.expect(t.pending.empty(), id + "cells without an ingress result");
    env.expect(t.faults_dropped == t.faults_sent, id + "not every cell with a fault was dropped");
    env.expect(t.dequeued == t.admitted, id + std::to_string(t.admitted) + " cells admitted but " +
                                             std::to_string(t.dequeued) + " read out");
    env.expect(laps >= kGoals.laps, id + "fewer laps of the free ring than " + laps_text(kGoals.laps));
    env.expect(laps_near >= kGoals.laps_near_full,
               id + "fewer laps at " + std::to_string(kNearFull) + " cells or more than " +
                   laps_text(kGoals.laps_near_full));
    env.expect(t.good_dropped > 0, id + "no cell without a fault dropped");
    env.expect(t.raced >= kGoals.raced, id + "fewer than " + std::to_string(kGoals.raced) +
                                            " drops in an SC that read out a cell");
  }

  // Quiet switch after the drain
  uint32_t status = env.apb_read(kRegIntStatus);
  const uint32_t unexpected = kIntEccCorr | kIntEccUncorr | kIntFatal | kIntKill | kIntLossTimeout | kIntLate;
  env.expect((status & unexpected) == 0, "INT_STATUS reads " + hex(status) + " after clean traffic");
  env.expect(env.apb_read(kRegCntEccCorr) == 0 && env.apb_read(kRegCntEccUncorr) == 0,
             "ECC events counted in clean traffic");
  env.expect((env.apb_read(kRegStatus) & kStatusFatal) == 0, "STATUS.fatal set");
  for (int p = 0; p < kPorts; ++p) {
    env.expect(env.apb_read(port_reg(p, kCntLoss)) == 0, "port " + std::to_string(p) + ": CNT_LOSS is not 0");
    env.expect(env.apb_read(port_reg(p, kPortStatus)) == 0,
               "port " + std::to_string(p) + ": XOFF after the drain");
  }
  int64_t admitted = 0;
  for (const Target& t : targets) admitted += t.admitted;
  env.expect(admitted > 0 && env.cells_delivered >= static_cast<uint64_t>(admitted),
             "only " + std::to_string(env.cells_delivered) + " cells delivered");
}

}  // namespace tb
