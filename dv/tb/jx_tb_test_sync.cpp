// ============================================================================
// jx_tb_test_sync.cpp : slot-sync pin timing and core reset edges
// ============================================================================

#include <cinttypes>
#include <cstdint>
#include <string>
#include <vector>

#include "jx_tb_env.h"

namespace tb {

namespace {

// Slot-sync timing
// The pin rises just after clk edge N, in the cycle that edge N starts, and
// edge N+1 is the first to sample it high. Interface section 7 sees the edge
// 3 to 4 cycles after the input rises. The fourth cycle is the synchronizer
// resolving one cycle late, which an ideal simulation never does (the rule of
// interface 12.1), so the detection cycle starts at edge N+3.
constexpr uint64_t kDetectEdges = 3;
constexpr int      kSyncWidth   = 2;   // high for three sampling edges
constexpr uint64_t kSyncLead    = 24;  // spacing before a chosen rise
constexpr uint64_t kIrqLag      = 4;   // irq after its event (interface 9.7)
constexpr uint64_t kEventLag    = 1;   // misaligned event after detection
constexpr uint64_t kResetCycles = 100;
constexpr uint64_t kReleaseEdge = 4;   // fourth edge with rst_n 1 (interface 12)

constexpr uint64_t kExecuteEdges   = 4;  // launch edge to the end of the execute cycle (interface 8.1)
constexpr int      kFirstOffsetMin = -4;
constexpr int      kFirstOffsetMax = 4;

constexpr uint32_t kSlotLockReq  = 1u << 0;
constexpr uint32_t kStatusLocked = 1u << 0;

constexpr int kPrioHigh = 7;

// One clk cycle, APB edges included
void clk_step(Env& env) {
  uint64_t now = env.cycle();
  while (env.cycle() == now) env.step_edge();
}

void run_to(Env& env, uint64_t edge) {
  if (env.cycle() > edge) throw TestFail("stimulus edge " + std::to_string(edge) + " already passed");
  while (env.cycle() < edge) clk_step(env);
}

void run_past(Env& env, uint64_t edge) {
  while (env.cycle() < edge) clk_step(env);
}

// Runs to just after the next rising pclk edge
void align_pclk(Env& env) {
  uint64_t edge = env.pcycle() + 1;
  while (env.pcycle() < edge) env.step_edge();
}

// Slot position p of the cycle that starts at clk edge E, for a grid whose
// slot started at edge origin and has not stretched since
int slot_position(uint64_t origin, uint64_t edge) {
  return static_cast<int>((edge - origin) % static_cast<uint64_t>(kSlot));
}

bool aligned(int p) { return p == kSlot - 1 || p == 0 || p == 1; }

// SC starts seen by the monitor, as the clk edge that starts each SC
struct GridLog {
  std::vector<uint64_t> sc_edge;
  std::vector<bool> second;
  void attach(Env& env) {
    env.sc_hook = [this](const ScRecord& rec) {
      sc_edge.push_back(rec.cycle - 1);
      second.push_back(rec.second);
    };
  }
  // First slot start at or after the given edge, 0 if none yet
  uint64_t slot_at_or_after(uint64_t edge) const {
    for (size_t k = 0; k < sc_edge.size(); ++k) {
      if (sc_edge[k] >= edge && !second[k]) return sc_edge[k];
    }
    return 0;
  }
  // First SC ending after the given edge that is longer than 6 cycles: the
  // edge of its first idle cycle and the number of idle cycles
  bool stretch_after(uint64_t edge, uint64_t* first_idle, int* length) const {
    for (size_t k = 0; k + 1 < sc_edge.size(); ++k) {
      if (sc_edge[k + 1] <= edge) continue;
      uint64_t period = sc_edge[k + 1] - sc_edge[k];
      if (period <= static_cast<uint64_t>(kSc)) continue;
      *first_idle = sc_edge[k] + kSc;
      *length = static_cast<int>(period) - kSc;
      return true;
    }
    return false;
  }
  // Last slot start at or before the given edge, 0 if none
  uint64_t slot_at_or_before(uint64_t edge) const {
    uint64_t found = 0;
    for (size_t k = 0; k < sc_edge.size(); ++k) {
      if (sc_edge[k] <= edge && !second[k]) found = sc_edge[k];
    }
    return found;
  }
  // SC starts that break the 6-cycle grid of a slot started at origin
  int off_grid(uint64_t origin, uint64_t from, uint64_t to) const {
    int bad = 0;
    for (size_t k = 0; k < sc_edge.size(); ++k) {
      uint64_t e = sc_edge[k];
      if (e < from || e >= to) continue;
      int p = slot_position(origin, e);
      if (p % kSc != 0 || second[k] != (p == kSc)) ++bad;
    }
    return bad;
  }
};

// Core reset of kResetCycles. Returns the edge that starts SC 0 after it.
uint64_t core_reset(Env& env, const char* what) {
  env.core_reset_assert();
  env.run(kResetCycles);
  const uint64_t release = env.cycle();
  env.core_reset_release();
  env.run_until([&env] { return !env.core_in_reset(); }, 400, what);
  return release + kReleaseEdge;
}

// The first slot after the release starts at the expected edge
void expect_sc0(Env& env, const GridLog& grid, uint64_t origin, const char* what) {
  run_past(env, origin + 2);
  uint64_t seen = grid.slot_at_or_after(origin - kReleaseEdge);
  std::printf("  %s: SC 0 expected at edge %" PRIu64 ", first slot start seen at edge %" PRIu64 "\n", what,
              origin, seen);
  env.expect(seen == origin, std::string(what) + ": first slot start after the release at edge " +
                                 std::to_string(seen) + ", expected " + std::to_string(origin) +
                                 " (interface 12)");
}

// Drives the pin after the edge N that puts the detection cycle at slot
// position p, no earlier than kSyncLead cycles from now. Returns N.
uint64_t rise_at(Env& env, uint64_t origin, int p, int width = kSyncWidth) {
  uint64_t edge = env.cycle() + kSyncLead;
  while (slot_position(origin, edge + kDetectEdges) != p) ++edge;
  run_to(env, edge);
  env.pulse_slot_sync(width);
  return edge;
}

// First edge in the next cycles after which irq reads 1, 0 if none
uint64_t irq_rise(Env& env, uint64_t cycles) {
  uint64_t seen = 0;
  for (uint64_t k = 0; k < cycles; ++k) {
    clk_step(env);
    if (seen == 0 && env.irq()) seen = env.cycle();
  }
  return seen;
}

}  // namespace

// ----------------------------------------------------------------------------
// Slot-sync pin to detection delay
// ----------------------------------------------------------------------------
// After a core reset the grid runs free from SC 0, so the slot position of
// every detection cycle is known from the release edge. A window of three
// aligned positions cannot tell a cycle more from a cycle less with one edge,
// so four edges are placed: p = 1 and p = 10 turn misaligned and aligned with
// one cycle more, p = 11 and p = 2 with one cycle less. The misaligned ones
// are timed on irq, one cycle of event plus the irq lag after detection.
// Then a lock request takes an edge at p = 7, and the next slot must start 12
// cycles after the detection cycle (interface 7.1), after a stretch of 7.
void test_sync_pin_delay(Env& env) {
  GridLog grid;
  grid.attach(env);
  env.power_on_reset();
  uint64_t origin = core_reset(env, "core reset release");
  expect_sc0(env, grid, origin, "core reset");
  env.run(40);

  env.apb_write(kRegIntStatus, kIntCauses);
  env.apb_write(kRegIntEnable, kIntMisalign);
  const uint64_t stretched = env.sc_stretched;

  // Free-running grid
  struct Probe {
    int p;
    const char* what;
  };
  const Probe probes[] = {
      {1, "p = 1, misaligned one cycle later"},
      {kSlot - 1, "p = 11, misaligned one cycle earlier"},
      {2, "p = 2, aligned one cycle earlier"},
      {kSlot - 2, "p = 10, aligned one cycle later"},
  };
  uint32_t misaligned = env.apb_read(kRegCntMisalign);
  env.expect(misaligned == 0, "CNT_MISALIGN reads " + std::to_string(misaligned) + " after the core reset");
  for (const Probe& probe : probes) {
    const uint64_t rise = rise_at(env, origin, probe.p);
    const uint64_t detect = rise + kDetectEdges;
    const bool counted = !aligned(probe.p);
    const uint64_t irq_edge = irq_rise(env, 40);
    const uint32_t count = env.apb_read(kRegCntMisalign);
    const uint32_t status = env.apb_read(kRegIntStatus);
    const uint64_t irq_expected = counted ? detect + kEventLag + kIrqLag : 0;
    std::printf("  edge %s: rise after edge %" PRIu64 ", detection at edge %" PRIu64
                ", CNT_MISALIGN %u, INT_STATUS 0x%03x, irq at edge %" PRIu64 " (expected %" PRIu64 ")\n",
                probe.what, rise, detect, count, status, irq_edge, irq_expected);
    const std::string id = std::string("slot-sync edge at ") + probe.what + ": ";
    env.expect(count == misaligned + (counted ? 1u : 0u),
               id + "CNT_MISALIGN rose by " + std::to_string(count - misaligned) + ", expected " +
                   (counted ? "1" : "0"));
    env.expect(((status & kIntMisalign) != 0) == counted,
               id + "INT_STATUS bit 6 is " + std::to_string((status >> 6) & 1u));
    env.expect(irq_edge == irq_expected, id + "irq rose at edge " + std::to_string(irq_edge) + ", expected " +
                                             std::to_string(irq_expected) + " (0 for none)");
    misaligned = count;
    env.apb_write(kRegIntStatus, kIntCauses);
  }
  env.expect(env.sc_stretched == stretched, "the grid stretched on an edge without a lock request");
  const int moved = grid.off_grid(origin, origin, env.cycle());
  env.expect(moved == 0, std::to_string(moved) + " SC starts off the grid of the core reset");

  // Lock at p = 7. The stretch event pulses in the first idle cycle, after
  // phases 2 to 5 of the second SC.
  const int lock_p = 7;
  const uint64_t first_idle = static_cast<uint64_t>(kSc - lock_p % kSc);
  env.apb_write(kRegIntEnable, kIntStretch);
  env.apb_write(kRegSlotCtrl, kSlotLockReq);
  const uint64_t rise = rise_at(env, origin, lock_p);
  const uint64_t detect = rise + kDetectEdges;
  const uint64_t irq_edge = irq_rise(env, 40);
  run_past(env, detect + 2 * kSlot + 2);
  const uint64_t next_slot = grid.slot_at_or_after(detect + 1);
  uint64_t idle_edge = 0;
  int idle_cycles = 0;
  grid.stretch_after(rise, &idle_edge, &idle_cycles);
  const uint32_t status = env.apb_read(kRegStatus);
  const uint32_t stretches = env.apb_read(kRegCntStretch);
  const uint32_t count = env.apb_read(kRegCntMisalign);
  std::printf("  lock edge at p = %d: rise after edge %" PRIu64 ", detection at edge %" PRIu64
              ", next slot at edge %" PRIu64 " (expected %" PRIu64 "), %d idle cycles from edge %" PRIu64
              " (expected %d from %" PRIu64 "), irq at edge %" PRIu64 " (expected %" PRIu64
              "), STATUS 0x%x, CNT_STRETCH %u\n",
              lock_p, rise, detect, next_slot, detect + kSlot, idle_cycles, idle_edge, lock_p,
              detect + first_idle, irq_edge, detect + first_idle + kIrqLag, status, stretches);
  env.expect(next_slot == detect + kSlot, "next slot after the lock edge starts at edge " +
                                              std::to_string(next_slot) + ", expected " +
                                              std::to_string(detect + kSlot) + " (interface 7.1)");
  env.expect(idle_cycles == lock_p && idle_edge == detect + first_idle,
             "lock stretch of " + std::to_string(idle_cycles) + " idle cycles from edge " +
                 std::to_string(idle_edge) + ", expected " + std::to_string(lock_p) + " from " +
                 std::to_string(detect + first_idle) + " (interface 7.1, 7.3)");
  env.expect(irq_edge == detect + first_idle + kIrqLag,
             "stretch irq at edge " + std::to_string(irq_edge) + ", expected " +
                 std::to_string(detect + first_idle + kIrqLag));
  env.expect(env.sc_stretched == stretched + 1, "the lock did not stretch exactly one SC");
  env.expect((status & kStatusLocked) != 0, "STATUS.locked not set after the lock stretch");
  env.expect(stretches == 1, "CNT_STRETCH reads " + std::to_string(stretches) + " after one lock");
  env.expect(count == misaligned, "the lock edge was counted as misaligned");
  origin = detect + kSlot;

  // A second request clears the locked bit and takes the next edge, at p = 3
  env.apb_write(kRegSlotCtrl, kSlotLockReq);
  const uint32_t cleared = env.apb_read(kRegStatus);
  env.expect((cleared & kStatusLocked) == 0, "STATUS.locked still set after a lock request");
  const uint64_t rise2 = rise_at(env, origin, 3);
  const uint64_t detect2 = rise2 + kDetectEdges;
  run_past(env, detect2 + 2 * kSlot + 2);
  const uint64_t next_slot2 = grid.slot_at_or_after(detect2 + 1);
  const uint32_t status2 = env.apb_read(kRegStatus);
  std::printf("  second lock edge at p = 3: detection at edge %" PRIu64 ", next slot at edge %" PRIu64
              " (expected %" PRIu64 "), STATUS 0x%x\n",
              detect2, next_slot2, detect2 + kSlot, status2);
  env.expect(next_slot2 == detect2 + kSlot, "next slot after the second lock edge starts at edge " +
                                                std::to_string(next_slot2) + ", expected " +
                                                std::to_string(detect2 + kSlot));
  env.expect((status2 & kStatusLocked) != 0, "STATUS.locked not set after the second lock");
  env.expect(env.apb_read(kRegCntStretch) == 2, "CNT_STRETCH is not 2 after two locks");
  env.expect(env.apb_read(kRegCntMisalign) == misaligned, "a lock edge was counted as misaligned");
  origin = detect2 + kSlot;
  const int moved2 = grid.off_grid(origin, origin, env.cycle());
  env.expect(moved2 == 0, std::to_string(moved2) + " SC starts off the grid of the second lock");
  env.sc_hook = nullptr;
  env.final_checks();
}

// ----------------------------------------------------------------------------
// First slot-sync edge that a lock request takes
// ----------------------------------------------------------------------------
// A write of lock_req takes effect at the clk edge W that ends its execute
// cycle, the fourth clk edge after the pclk edge that launches it (interface
// 8.1), and then waits for the next edge (interface 7.1). An edge detected in
// the execute cycle or before it is an ordinary edge, counted when it is
// misaligned, and one detected after the cycle that edge W starts is the lock
// edge, never counted. An edge detected in that cycle, the cycle of the
// lock_req pulse, may be either, because the specification does not say.
// Each trial launches the write on an idle handshake with the grid locked,
// places one edge at offset o from W and reads STATUS.locked once any stretch
// has ended. A request left waiting is used up by a later edge before the
// next trial.
void test_sync_lock_first(Env& env) {
  GridLog grid;
  grid.attach(env);
  env.power_on_reset();
  env.run(40);

  auto lock_now = [&env](const std::string& what) {
    env.pulse_slot_sync(kSyncWidth);
    env.run(3 * kSlot);
    uint32_t status = env.apb_read(kRegStatus);
    env.expect((status & kStatusLocked) != 0, what + ": STATUS.locked not set by a later edge");
  };
  env.apb_write(kRegSlotCtrl, kSlotLockReq);
  env.run(kSyncLead);
  lock_now("first lock");

  int wrong = 0;
  for (int offset = kFirstOffsetMin; offset <= kFirstOffsetMax; ++offset) {
    env.run(200);
    const uint32_t count_before = env.apb_read(kRegCntMisalign);
    env.run(200);
    align_pclk(env);
    const uint64_t launch_pclk = env.pcycle() + 2;
    env.apb_start(true, kRegSlotCtrl, kSlotLockReq);
    while (env.pcycle() < launch_pclk - 1) env.step_edge();

    // One pclk period holds six clk periods and a little more
    const uint64_t predicted = env.cycle() + 6 + kExecuteEdges;
    const uint64_t rise =
        static_cast<uint64_t>(static_cast<int64_t>(predicted) + offset - static_cast<int64_t>(kDetectEdges));
    uint64_t launch_clk = 0;
    bool raised = false;
    while (!raised || launch_clk == 0) {
      if (env.cycle() > rise && !raised) throw TestFail("slot-sync rise passed before it was driven");
      if (!raised && env.cycle() == rise) {
        env.pulse_slot_sync(kSyncWidth);
        raised = true;
      }
      if (launch_clk == 0 && env.pcycle() == launch_pclk) launch_clk = env.cycle();
      if (!raised || launch_clk == 0) env.step_edge();
    }
    const uint64_t effect = launch_clk + kExecuteEdges;
    const int64_t seen = static_cast<int64_t>(rise + kDetectEdges) - static_cast<int64_t>(effect);
    env.apb_wait(400, "lock request");
    env.run(3 * kSlot);
    const bool taken = (env.apb_read(kRegStatus) & kStatusLocked) != 0;
    const uint32_t counted = env.apb_read(kRegCntMisalign) - count_before;
    const uint64_t detect = rise + kDetectEdges;
    const int p = static_cast<int>(detect - grid.slot_at_or_before(detect));
    const bool expected = seen > 0;
    const bool checked = seen != 0;
    const uint32_t count_expected = taken || aligned(p) ? 0u : 1u;
    std::printf("  write effect at edge %" PRIu64 ", detection at edge %" PRIu64
                " (offset %+" PRId64 ", p = %d): %s, expected %s, CNT_MISALIGN rose by %u (expected %u)\n",
                effect, detect, seen, p, taken ? "taken as the lock edge" : "not taken",
                checked ? (expected ? "taken" : "not taken") : "either", counted, count_expected);
    if ((checked && taken != expected) || counted != count_expected) ++wrong;
    env.expect(counted == count_expected, "edge at p = " + std::to_string(p) + ", offset " + std::to_string(seen) +
                                              " from the write effect of lock_req: CNT_MISALIGN rose by " +
                                              std::to_string(counted) + ", expected " +
                                              std::to_string(count_expected) + " (interface 7.1, 7.2)");
    env.expect(!checked || taken == expected, "edge detected " + std::to_string(seen) +
                                                  " cycles after the write effect of lock_req was " +
                                                  (taken ? "" : "not ") +
                                                  "taken as the lock edge (interface 7.1, 8.1)");
    if (!taken) {
      env.run(kSyncLead);
      lock_now("request left waiting");
    }
  }
  std::printf("  trials with a wrong outcome: %d of %d\n", wrong, kFirstOffsetMax - kFirstOffsetMin + 1);
  env.sc_hook = nullptr;
  env.final_checks();
}

// ----------------------------------------------------------------------------
// Slot sync high across the end of a core reset
// ----------------------------------------------------------------------------
// slot_sync is ignored while the core is in reset, and an input that is high
// when the reset ends gives no edge until it falls and rises again (interface
// 12). The core leaves reset at the fourth clk edge with rst_n 1. Four cases:
// the pin rises just after rst_n falls, 10 cycles before rst_n rises, before
// the reset, and just after the second edge with rst_n 1, so that it is high
// at the third and fourth. None may give a misaligned event. A rise after
// the pin has fallen is then counted, so the detector still works.
void test_sync_reset_high(Env& env) {
  GridLog grid;
  grid.attach(env);
  env.power_on_reset();
  env.run(40);

  struct Case {
    const char* what;
    int64_t rise;  // clk edge of the rise, counted from the release of rst_n
  };
  const int64_t reset = static_cast<int64_t>(kResetCycles);
  const Case cases[] = {
      {"rise just after rst_n falls", -reset},
      {"rise 10 cycles before rst_n rises", -10},
      {"high before the reset", -reset - 30},
      {"rise 2 cycles before the reset ends", static_cast<int64_t>(kReleaseEdge) - 2},
  };
  const int case_count = static_cast<int>(sizeof(cases) / sizeof(cases[0]));
  const int64_t high_after = 60;
  int failures = 0;
  for (const Case& c : cases) {
    const uint64_t stretched = env.sc_stretched;
    const int64_t now = static_cast<int64_t>(env.cycle());
    const int64_t release = now + 40 + reset;
    const int64_t fall = release - reset;
    const int64_t rise = release + c.rise;
    for (int64_t edge = now; edge < release + high_after; ++edge) {
      if (edge == fall) env.core_reset_assert();
      if (edge == rise) env.pulse_slot_sync(static_cast<int>(release + high_after - rise));
      if (edge == release) env.core_reset_release();
      clk_step(env);
    }
    const uint64_t origin = static_cast<uint64_t>(release) + kReleaseEdge;
    expect_sc0(env, grid, origin, c.what);
    env.run(40);

    const uint32_t count = env.apb_read(kRegCntMisalign);
    const uint32_t status = env.apb_read(kRegIntStatus);
    const uint32_t slot_status = env.apb_read(kRegStatus);
    std::printf("  %s: CNT_MISALIGN %u, INT_STATUS 0x%03x, STATUS 0x%x\n", c.what, count, status, slot_status);
    const std::string id = std::string(c.what) + ": ";
    if (count != 0 || (status & kIntMisalign) != 0) ++failures;
    env.expect(count == 0, id + "CNT_MISALIGN reads " + std::to_string(count) + " after the release");
    env.expect((status & kIntMisalign) == 0, id + "INT_STATUS bit 6 set after the release");
    env.expect((slot_status & kStatusLocked) == 0, id + "STATUS.locked set after a core reset");
    env.expect(env.sc_stretched == stretched, id + "the grid stretched after the release");
    const int moved = grid.off_grid(origin, origin, env.cycle());
    env.expect(moved == 0, id + std::to_string(moved) + " SC starts off the grid of the core reset");

    // A real edge afterwards, at p = 6, is counted
    const uint64_t edge = rise_at(env, origin, kSc);
    env.run(40);
    const uint32_t after = env.apb_read(kRegCntMisalign);
    std::printf("    misaligned edge after the pin fell: rise after edge %" PRIu64 ", CNT_MISALIGN %u\n", edge,
                after);
    env.expect(after == count + 1, id + "a misaligned edge after the release is not counted");
  }
  std::printf("  cases with a misaligned event after the release: %d of %d\n", failures, case_count);
  env.sc_hook = nullptr;
  env.final_checks();
}

// ----------------------------------------------------------------------------
// Source holding a beat across a core reset
// ----------------------------------------------------------------------------
// Every port is in mid-cell when rst_n falls, and its source keeps the beat
// on the wire valid until the switch takes it. Port p holds beat h(p). The
// reset empties the ingress, so the held beat is the first beat of a new
// cell after the reset (interface 12.1), and beats h to 7 arrive as a cell of
// 8 - h beats with tlast before beat 7: dropped as LENGTH, counted in
// CNT_DROP_ERR with interrupt bit 9 (interface 4.3). A port that holds beat 0
// sends a whole cell, which is admitted. Cells admitted before the reset sit
// in the output buffers on zero downstream credits, and none of them, nor
// any beat taken before the reset, may leave after it.
void test_core_reset_hold(Env& env) {
  const int held_beat[8] = {1, 4, 7, 0, 2, 3, 5, 6};
  env.opt.credit_load = 0;
  env.power_on_reset();
  env.configure();

  // Cells held in the switch
  std::vector<Cell*> before;
  for (int p = 0; p < kPorts; ++p) {
    for (int k = 0; k < 2; ++k) {
      Cell* cell = env.new_cell(p, kPrioHigh, false, (p + k + 1) % kPorts);
      env.send(cell);
      before.push_back(cell);
    }
  }
  env.run_until(
      [&] {
        for (const Cell* cell : before) {
          if (cell->state != CellState::kAdmitted) return false;
        }
        return true;
      },
      4000, "admission of the cells before the reset");
  env.run(4 * kSlot);

  // Port p starts its cut cell h(p) + 1 cycles before rst_n falls, so beats
  // 0 to h(p) - 1 are taken and beat h(p) is on the wire
  env.opt.hold_on_reset = true;
  const uint64_t assert_edge = env.cycle() + 20;
  std::vector<Cell*> cut(static_cast<size_t>(kPorts), nullptr);
  for (uint64_t edge = env.cycle(); edge < assert_edge; ++edge) {
    for (int p = 0; p < kPorts; ++p) {
      if (edge + 1 + static_cast<uint64_t>(held_beat[p % 8]) == assert_edge) {
        cut[static_cast<size_t>(p)] = env.new_cell(p, kPrioHigh, false, (p + 2) % kPorts);
        env.send(cut[static_cast<size_t>(p)]);
      }
    }
    clk_step(env);
  }
  int misplaced = 0;
  for (int p = 0; p < kPorts; ++p) {
    if (env.wire_beat(p) != held_beat[p % 8] || env.wire_cell(p) != cut[static_cast<size_t>(p)]) {
      ++misplaced;
      env.error("port " + std::to_string(p) + " holds beat " + std::to_string(env.wire_beat(p)) +
                " at the reset, planned " + std::to_string(held_beat[p % 8]));
    }
  }
  if (misplaced != 0) throw TestFail("the cut cells are not at their planned beats");
  env.core_reset_assert();

  std::vector<Cell*> rest(static_cast<size_t>(kPorts), nullptr);
  for (int p = 0; p < kPorts; ++p) rest[static_cast<size_t>(p)] = env.wire_cell(p);
  env.run(kResetCycles);
  env.core_reset_release();
  env.opt.credit_load = 255;
  env.configure();

  // Traffic after the reset
  std::vector<Cell*> after;
  for (int p = 0; p < kPorts; ++p) {
    for (int k = 0; k < 2; ++k) {
      Cell* cell = env.new_cell(p, kPrioHigh, false, (p + 3 * k + 1) % kPorts);
      env.send(cell);
      after.push_back(cell);
    }
  }
  env.drain(40000);
  env.final_checks();
  env.check_counters();

  // Per port: the rest of the cut cell dropped as LENGTH, or the whole cell
  // admitted and delivered when beat 0 was held
  const uint32_t status = env.apb_read(kRegIntStatus);
  int wrong = 0;
  for (int p = 0; p < kPorts; ++p) {
    const int h = held_beat[p % 8];
    const Cell* cell = rest[static_cast<size_t>(p)];
    const uint32_t drop_err = env.apb_read(port_reg(p, kCntDropErr));
    const uint32_t admitted = env.apb_read(port_reg(p, kCntAdmitH)) + env.apb_read(port_reg(p, kCntAdmitL));
    const uint32_t admit_expected = static_cast<uint32_t>(2 + (h == 0 ? 1 : 0));
    const uint32_t drop_expected = h == 0 ? 0u : 1u;
    const bool whole = cell == cut[static_cast<size_t>(p)];
    std::printf("  port %d held beat %d: %s, %d beats, state %d, CNT_DROP_ERR %u, admitted %u\n", p, h,
                whole ? "whole cell" : "rest of the cut cell", cell ? cell->beats : 0,
                cell ? static_cast<int>(cell->state) : -1, drop_err, admitted);
    const std::string id = "port " + std::to_string(p) + " holding beat " + std::to_string(h) + ": ";
    bool ok = cell != nullptr && whole == (h == 0) && drop_err == drop_expected && admitted == admit_expected;
    if (cell && h == 0) ok = ok && cell->state == CellState::kDone;
    if (cell && h != 0) ok = ok && cell->state == CellState::kDropped && cell->beats == kBeats - h;
    if (!ok) ++wrong;
    env.expect(cell != nullptr, id + "no cell on the wire after the reset");
    env.expect(drop_err == drop_expected, id + "CNT_DROP_ERR reads " + std::to_string(drop_err) + ", expected " +
                                              std::to_string(drop_expected));
    env.expect(admitted == admit_expected, id + "admitted " + std::to_string(admitted) + " cells, expected " +
                                               std::to_string(admit_expected));
    if (cell && h == 0) env.expect(cell->state == CellState::kDone, id + "the whole cell was not delivered");
    if (cell && h != 0) {
      env.expect(cell->state == CellState::kDropped, id + "the rest of the cut cell was not dropped");
    }
  }
  bool any_cut = false;
  for (int p = 0; p < kPorts; ++p) any_cut = any_cut || held_beat[p % 8] != 0;
  env.expect(!any_cut || (status & kIntDrop) != 0, "INT_STATUS bit 9 not set by the dropped rest of a cell");
  for (const Cell* cell : before) {
    env.expect(cell->state == CellState::kLost, "cell " + std::to_string(cell->input) + "/" +
                                                    std::to_string(cell->serial) + " from before the reset left");
  }
  for (const Cell* cell : after) {
    env.expect(cell->state == CellState::kDone, "cell " + std::to_string(cell->input) + "/" +
                                                    std::to_string(cell->serial) + " after the reset not delivered");
  }
  std::printf("  ports with a wrong outcome: %d of %d, INT_STATUS 0x%03x\n", wrong, kPorts, status);
}


// ----------------------------------------------------------------------------
// Slot-sync edges while a stretch is pending or running
// ----------------------------------------------------------------------------
// Edges detected during a stretch, or while one is pending, are ignored
// (interface sections 7.3 and 11). A stretch is pending from its detection
// cycle to the end of phase 5 of that SC. Pulses high for two sampling edges
// and low for two allow a second rise four cycles after the first, which is
// detected in phase 5 after an edge at p = 1 or in phase 4 after one at
// p = 6. Automatic realignment with a count of 1 is on throughout, so an edge
// that was not ignored would be counted as misaligned and stretch the grid
// again. Each case expects one stretch of p idle cycles, the next slot 12
// cycles after the first detection, no misaligned count for the second edge
// and the grid locked.
namespace {

constexpr uint32_t kSlotAutoRealign = 1u << 1;
constexpr uint32_t kSlotRealignOne  = 1u << 4;

}  // namespace

void test_sync_pending(Env& env) {
  GridLog grid;
  grid.attach(env);
  env.power_on_reset();
  uint64_t origin = core_reset(env, "core reset release");
  expect_sc0(env, grid, origin, "core reset");
  env.run(40);

  struct Case {
    const char* what;
    bool lock;    // lock request, else a misaligned edge of a locked grid
    int p;        // slot position of the first edge
    uint64_t gap;  // rise of the second edge after the rise of the first
  };
  const Case cases[] = {
      {"lock at p = 1, second edge in phase 5 while the stretch is pending", true, 1, 4},
      {"lock at p = 7, second edge in the fourth idle cycle of the stretch", true, 7, 8},
      {"realignment at p = 6, second edge in phase 4 while the stretch is pending", false, 6, 4},
  };
  int wrong = 0;
  for (const Case& c : cases) {
    env.apb_write(kRegSlotCtrl, kSlotAutoRealign | kSlotRealignOne | (c.lock ? kSlotLockReq : 0u));
    env.run(40);
    const uint32_t misaligned = env.apb_read(kRegCntMisalign);
    const uint32_t stretches = env.apb_read(kRegCntStretch);
    const uint64_t stretched = env.sc_stretched;

    const uint64_t rise = rise_at(env, origin, c.p, 1);
    const uint64_t detect = rise + kDetectEdges;
    run_to(env, rise + c.gap);
    env.pulse_slot_sync(1);
    const uint64_t detect2 = rise + c.gap + kDetectEdges;
    run_past(env, detect + 3 * kSlot);

    const uint64_t next_slot = grid.slot_at_or_after(detect + 1);
    uint64_t idle_edge = 0;
    int idle_cycles = 0;
    grid.stretch_after(rise, &idle_edge, &idle_cycles);
    const uint64_t first_idle = detect + static_cast<uint64_t>(kSc - c.p % kSc);
    const uint32_t count = env.apb_read(kRegCntMisalign) - misaligned;
    const uint32_t stretch_count = env.apb_read(kRegCntStretch) - stretches;
    const bool locked = (env.apb_read(kRegStatus) & kStatusLocked) != 0;
    const uint32_t count_expected = c.lock ? 0u : 1u;
    std::printf("  %s: detections at edges %" PRIu64 " and %" PRIu64 ", stretch of %d from edge %" PRIu64
                " (expected %d from %" PRIu64 "), next slot at edge %" PRIu64 " (expected %" PRIu64
                "), CNT_MISALIGN +%u, CNT_STRETCH +%u, SCs stretched %" PRIu64 ", locked %d\n",
                c.what, detect, detect2, idle_cycles, idle_edge, c.p, first_idle, next_slot, detect + kSlot, count,
                stretch_count, env.sc_stretched - stretched, locked ? 1 : 0);
    const bool ok = next_slot == detect + kSlot && idle_cycles == c.p && idle_edge == first_idle &&
                    count == count_expected && stretch_count == 1 && env.sc_stretched == stretched + 1 && locked;
    if (!ok) ++wrong;
    const std::string id = std::string(c.what) + ": ";
    env.expect(next_slot == detect + kSlot, id + "next slot at edge " + std::to_string(next_slot) + ", expected " +
                                                std::to_string(detect + kSlot) + " (interface 7.1, 7.2)");
    env.expect(idle_cycles == c.p && idle_edge == first_idle,
               id + "stretch of " + std::to_string(idle_cycles) + " idle cycles from edge " +
                   std::to_string(idle_edge) + ", expected " + std::to_string(c.p) + " from " +
                   std::to_string(first_idle) + " (interface 7.3)");
    env.expect(count == count_expected, id + "CNT_MISALIGN rose by " + std::to_string(count) + ", expected " +
                                            std::to_string(count_expected) + " (interface 7.3, 11)");
    env.expect(stretch_count == 1 && env.sc_stretched == stretched + 1,
               id + "CNT_STRETCH rose by " + std::to_string(stretch_count) + ", expected 1 (interface 7.3, 11)");
    env.expect(locked, id + "STATUS.locked not set after the stretch");
    origin = detect + kSlot;
    const int moved = grid.off_grid(origin, origin, env.cycle());
    env.expect(moved == 0, id + std::to_string(moved) + " SC starts off the grid of the first edge");
  }
  std::printf("  cases with a wrong outcome: %d of 3\n", wrong);
  env.sc_hook = nullptr;
  env.final_checks();
}

}  // namespace tb
