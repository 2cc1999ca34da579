// ============================================================================
// jx_tb_loss.h : helpers of the loss and fault tests
// ============================================================================

#ifndef JX_TB_LOSS_H
#define JX_TB_LOSS_H

#include <algorithm>
#include <array>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "jx_reseq_model.h"
#include "jx_tb_env.h"

namespace tb {

// Makes the descriptor of the next copy written into middle buffer m
// uncorrectable
constexpr uint32_t destroy_descriptor(int mid) {
  return ecc_inject(kEccTargetMid + static_cast<uint32_t>(mid), kArrayDesc, kPatternDouble);
}

constexpr uint64_t kNoWatchdog = 1ull << 40;

// Terms of the loss-skip bound of interface section 6.2: the release bound
// (554 cycles, 381 at 4 ports) after the issue of a pair, the 2P cycles after
// the last copy the pair must see leave, and the 8 cycles of the skip itself
constexpr uint64_t kReleaseIssue = (12 * (6 * kPorts + 132)) / 5 + 1;
constexpr uint64_t kReleaseBound = kReleaseIssue + 6;
constexpr uint64_t kDrainGap = 2 * kPorts;
constexpr uint64_t kSkipLag = 8;

// Cycles a pair waits before its skip, LOSS_TIMEOUT with its minimum
inline uint64_t loss_wait(uint64_t timeout) {
  return static_cast<uint64_t>(jx::loss_timer_cycles(static_cast<int>(timeout), kPorts));
}

// Port p of the 16-port plan, folded into the port count
constexpr int fold(int p) { return p % kPorts; }

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
inline void start(Env& env) {
  env.power_on_reset();
  env.configure();
}

inline std::string cell_name(const Cell* cell) {
  return "cell " + std::to_string(cell->input) + "/" + std::to_string(cell->serial);
}

// A cell written off after a counted loss is resolved as well
inline bool resolved(const Cell* cell) {
  return cell->state == CellState::kDone || cell->state == CellState::kDropped ||
         cell->state == CellState::kLost;
}

// Copies of admitted cells that have not reached their output
inline uint32_t missing_of(const Cell* cell) {
  if (cell->state != CellState::kAdmitted) return 0;
  return cell->pruned & ~cell->delivered;
}

// The first copy of a burst that never reached its output, and the copies
// of the burst behind it
struct BurstLoss {
  size_t index;
  const Cell* cell;
  std::vector<const Cell*> held;
};

inline BurstLoss burst_loss(const std::vector<Cell*>& burst) {
  BurstLoss loss{burst.size(), nullptr, {}};
  for (size_t k = 0; k < burst.size() && loss.index == burst.size(); ++k) {
    if (missing_of(burst[k]) != 0) loss.index = k;
  }
  if (loss.index < burst.size()) loss.cell = burst[loss.index];
  for (size_t k = loss.index + 1; k < burst.size(); ++k) loss.held.push_back(burst[k]);
  return loss;
}

// Times in a list at or before a cycle
inline uint64_t count_until(const std::vector<uint64_t>& times, uint64_t cycle) {
  uint64_t count = 0;
  for (uint64_t time : times) count += time <= cycle ? 1 : 0;
  return count;
}

struct Tracker {
  std::vector<Cell*> cells;

  Cell* send(Env& env, Cell* cell) {
    env.send(cell);
    cells.push_back(cell);
    return cell;
  }

  std::array<int, 32> missing_per_port() const {
    std::array<int, 32> count{};
    for (const Cell* cell : cells) {
      uint32_t m = missing_of(cell);
      for (int o = 0; o < kPorts; ++o) count[o] += (m >> o) & 1u;
    }
    return count;
  }

  int missing() const {
    int total = 0;
    for (const Cell* cell : cells) total += popcount(missing_of(cell));
    return total;
  }

  bool all_resolved() const {
    return std::all_of(cells.begin(), cells.end(), [](const Cell* c) { return resolved(c); });
  }

  // Copies already matched with CNT_LOSS and taken off the scoreboard
  std::array<int, 32> written_off{};

  void write_off(Env& env, Cell* cell) {
    uint32_t m = missing_of(cell);
    for (int o = 0; o < kPorts; ++o) written_off[o] += (m >> o) & 1u;
    env.write_off(cell);
  }
};

// Runs until every tracked cell is resolved, or until no copy has left the
// switch for quiet cycles. Lost copies keep their cells open, so the
// environment's drain cannot be used once a loss is expected.
inline void settle(Env& env, const Tracker& tracker, uint64_t quiet, uint64_t limit) {
  uint64_t end = env.cycle() + limit;
  uint64_t last = env.copies_delivered;
  uint64_t since = env.cycle();
  for (;;) {
    env.run(64);
    bool idle = true;
    for (int p = 0; p < kPorts; ++p) idle = idle && env.queued(p) == 0;
    if (idle && tracker.all_resolved()) break;
    if (env.copies_delivered != last) {
      last = env.copies_delivered;
      since = env.cycle();
    } else if (env.cycle() - since > quiet) {
      break;
    }
    if (env.cycle() > end) break;
  }
  env.run(200);
}

// Compares the copies the scoreboard misses with CNT_LOSS, port by port
inline void check_loss_counts(Env& env, const Tracker& tracker, const std::array<uint32_t, 32>& base,
                       const char* phase) {
  std::array<uint32_t, 32> now = read_loss(env);
  std::array<int, 32> missing = tracker.missing_per_port();
  for (int p = 0; p < kPorts; ++p) {
    uint32_t counted = now[p] - base[p];
    int lost = missing[p] + tracker.written_off[p];
    if (counted != static_cast<uint32_t>(lost)) {
      env.error(std::string(phase) + ": port " + std::to_string(p) + " CNT_LOSS rose by " +
                std::to_string(counted) + ", copies lost " + std::to_string(lost));
    }
  }
}

inline uint32_t int_take(Env& env) {
  uint32_t status = env.apb_read(kRegIntStatus);
  env.apb_write(kRegIntStatus, kIntCauses);
  return status;
}

inline void stall_output(Env& env, int port) {
  env.hold_returns[port] = true;
  env.load_credits(port, 0, 0);
}

inline void release_output(Env& env, int port, int credits) {
  env.load_credits(port, credits, credits);
  env.hold_returns[port] = false;
}

// The downstream keeps its credits and returns none, so the output stops
// once its credits are used. No EG_CREDIT write is involved.
inline void hold_credits(Env& env, int port) { env.hold_returns[port] = true; }
inline void return_credits(Env& env, int port) { env.hold_returns[port] = false; }

// Cells whose lost copies were matched with CNT_LOSS leave the scoreboard
inline void write_off_lost(Env& env, Tracker& tracker) {
  for (Cell* c : tracker.cells) {
    if (missing_of(c) != 0) tracker.write_off(env, c);
  }
}

// ----------------------------------------------------------------------------
// Middle-buffer VOQs as the monitor sees them
// ----------------------------------------------------------------------------
struct VoqCopy {
  int input = -1;
  int output = -1;
  int cls = -1;
  int seq = -1;
  int mid = -1;
  bool destroyed = false;
  uint64_t cycle = 0;
};

// Copies per (middle buffer, class, output) in arrival order. A grant in the
// record of SC k reads its head in SC k, before the copies of that record are
// linked. An armed descriptor array fires on the first copy its middle buffer
// links behind the head of a VOQ.
struct VoqTracker {
  std::vector<std::deque<VoqCopy>> voq = std::vector<std::deque<VoqCopy>>(kPorts * kQueues);
  int armed_mid = -1;
  bool fired = false;
  VoqCopy destroyed;
  std::function<void(int, const VoqCopy&, const ScRecord&)> on_grant;

  // Every copy linked behind a head in the watched buffer
  int watched_mid = -1;
  std::vector<VoqCopy> behind;

  std::deque<VoqCopy>& at(int mid, int cls, int output) {
    return voq[static_cast<size_t>(mid * kQueues + cls * kPorts + output)];
  }

  void arm(int mid) {
    armed_mid = mid;
    fired = false;
  }

  void on_sc(const ScRecord& rec) {
    for (int m = 0; m < kPorts; ++m) {
      if (!((rec.gnt_valid >> m) & 1u)) continue;
      auto& queue = at(m, rec.gnt_class[m], rec.gnt_output[m]);
      if (queue.empty()) continue;
      VoqCopy head = queue.front();
      queue.pop_front();
      if (on_grant) on_grant(m, head, rec);
    }
    for (int m = 0; m < kPorts; ++m) {
      if (!((rec.cp_valid >> m) & 1u)) continue;
      auto& queue = at(m, rec.cp_class[m], rec.cp_output[m]);
      VoqCopy copy;
      copy.input = rec.cp_input[m];
      copy.output = rec.cp_output[m];
      copy.cls = rec.cp_class[m];
      copy.seq = rec.cp_seq[m];
      copy.mid = m;
      copy.cycle = rec.cycle;
      copy.destroyed = m == armed_mid && !fired && !queue.empty();
      if (m == watched_mid && !queue.empty()) behind.push_back(copy);
      if (copy.destroyed) {
        fired = true;
        armed_mid = -1;
        destroyed = copy;
      }
      queue.push_back(copy);
    }
  }
};

}  // namespace tb

#endif
