// ============================================================================
// jx_tb_test_age.cpp : starvation bound of the age override
// ============================================================================

#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "jx_tb_env.h"

namespace tb {

namespace {

constexpr int kGroupBroadcast = 4095;

}  // namespace

// ----------------------------------------------------------------------------
// Unicast cells of input 0 under a broadcast overload from every other input
// ----------------------------------------------------------------------------
// While any input holds a broadcast cell the walk takes it first, so only the
// age override moves the unicast cells. A head stays aged until it leaves, and
// every SC the aged pointer moves past one aged input, held or not, so input
// 0 is found within P SCs of ageing. There its cell of FCN 1 is picked while
// a middle buffer is available. A head that became head in SC h is therefore
// decided by D_(h + age_limit + P - 1), whatever the hold limit.
void test_age_starve(Env& env) {
  const int kAgeLimit = 16;
  const int kHoldLimit = 4;
  const uint32_t kBroadcastCells = static_cast<uint32_t>(std::max(2, 48 / (kPorts - 1)));
  const int kBursts = 12;
  const int kBurstSlots = 100;
  const int kQuietSlots = 100;
  const double kUnicastLoad = 0.1;
  const int kOutput = 1 % kPorts;
  const int kUnicastQueue = kPorts;  // low class, FCN 1
  const int64_t kBound = kAgeLimit + kPorts - 1;

  env.set_group(kGroupBroadcast, kAllPorts);
  env.opt.allow_admission_drops = true;
  env.cfg_age_enable = true;
  env.cfg_hold_limit = kHoldLimit;
  env.power_on_reset();
  env.configure();
  env.apb_write(kRegCtrl, 1u | (5u << 4));
  env.apb_write(kRegAge, static_cast<uint32_t>(kAgeLimit) | (static_cast<uint32_t>(kHoldLimit) << 16));

  // The broadcast cells held in the input buffers take at most half the
  // congestion budget, so that some of it is left to the unicast output
  for (int p = 1; p < kPorts; ++p) {
    env.apb_write(port_reg(p, kPortLimit), kBroadcastCells | (128u << 8) | (128u << 16));
  }

  // Head SC of every unicast cell from its enqueue report and the unlink of
  // the cell before it, and its decision from dec_* one SC later
  std::vector<uint64_t> sc_cycles;
  std::deque<Cell*> waiting;
  std::vector<const Cell*> unicast;
  int64_t unlinked = -1;
  uint64_t decided = 0;
  uint64_t aged_picks = 0;
  uint64_t late = 0;
  int64_t longest = -1;
  int fewest_avail = kPorts;
  auto sc_of = [&](uint64_t cycle) {
    auto it = std::upper_bound(sc_cycles.begin(), sc_cycles.end(), cycle);
    return static_cast<int64_t>(it - sc_cycles.begin()) - 1;
  };
  env.sc_hook = [&](const ScRecord& rec) {
    int64_t k = static_cast<int64_t>(sc_cycles.size());
    sc_cycles.push_back(rec.cycle);
    if (k == 0) return;
    fewest_avail = std::min(fewest_avail, popcount(rec.dec_avail));
    if (!(rec.dec_valid & 1u)) return;
    if (rec.dec_queue[0] != kUnicastQueue) {
      env.error("input 0 dequeues queue " + std::to_string(rec.dec_queue[0]) + " in SC " + std::to_string(k) +
                ", it only has cells in queue " + std::to_string(kUnicastQueue));
      return;
    }
    while (!waiting.empty() && waiting.front()->state == CellState::kDropped) waiting.pop_front();
    if (waiting.empty() || waiting.front()->sel_cycle == 0) {
      env.error("input 0 dequeues a unicast cell in SC " + std::to_string(k) + " with none reported");
      return;
    }
    Cell* cell = waiting.front();
    waiting.pop_front();
    int64_t head = std::max(sc_of(cell->sel_cycle), unlinked);
    int64_t waited = k - 1 - head;
    unlinked = k;
    ++decided;
    aged_picks += waited >= kAgeLimit;
    longest = std::max(longest, waited);
    if (waited > kBound && ++late <= 10) {
      env.error("cell 0/" + std::to_string(cell->serial) + " became head in SC " + std::to_string(head) +
                " and was decided by D" + std::to_string(k - 1) + ", " + std::to_string(waited) +
                " SCs later, bound age_limit + P - 1 = " + std::to_string(kBound));
    }
  };

  // Broadcast cells of both classes at the line rate of every other input,
  // an offered load of P - 1 cells per slot at every output. The outputs
  // carry half the copies that the selector can place, so the input buffers
  // back up only in a burst and for a while after it, until pruning catches
  // up. Low-class broadcast heads age as well and compete for the aged
  // pointer.
  for (int burst = 0; burst < kBursts; ++burst) {
    for (int slot = 0; slot < kBurstSlots; ++slot) {
      for (int i = 1; i < kPorts; ++i) {
        while (env.queued(i) < 2) env.send(env.new_cell(i, env.randint(0, 7), true, kGroupBroadcast));
      }
      if (env.uniform() < kUnicastLoad) {
        Cell* cell = env.new_cell(0, env.randint(0, 3), false, kOutput);
        waiting.push_back(cell);
        unicast.push_back(cell);
        env.send(cell);
      }
      env.run(kSlot);
    }
    env.run(kQuietSlots * kSlot);
  }
  env.drain(200000);
  env.sc_hook = nullptr;
  env.final_checks();
  env.check_counters();

  uint64_t dropped = 0;
  for (const Cell* cell : unicast) dropped += cell->state == CellState::kDropped;
  uint64_t undecided = 0;
  for (const Cell* cell : waiting) undecided += cell->state != CellState::kDropped;
  std::printf("  unicast cells of input 0: %" PRIu64 " sent, %" PRIu64 " decided, %" PRIu64
              " of them after waiting age_limit, %" PRIu64 " dropped\n",
              static_cast<uint64_t>(unicast.size()), decided, aged_picks, dropped);
  std::printf("  longest wait as head %" PRId64 " SCs (age_limit %d, bound %" PRId64
              "), fewest available buffers %d, age holds %" PRIu64 "\n",
              longest, kAgeLimit, kBound, fewest_avail, env.hold_pulses);

  env.expect(undecided == 0, std::to_string(undecided) + " unicast cells of input 0 were never decided");
  env.expect(late == 0, std::to_string(late) + " unicast cells of input 0 waited past the bound");
  env.expect(fewest_avail > 0, "a decision saw no available middle buffer, so the bound does not apply");
  env.expect(decided >= 30, "only " + std::to_string(decided) + " unicast cells of input 0 were decided");
  env.expect(aged_picks * 4 >= decided * 3,
             "only " + std::to_string(aged_picks) + " of " + std::to_string(decided) +
                 " unicast cells waited age_limit, so the broadcast load did not starve input 0");
}

}  // namespace tb
