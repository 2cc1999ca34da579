// ============================================================================
// jx_tb_loss.h : helpers of the loss and fault tests
// ============================================================================

#ifndef JX_TB_LOSS_H
#define JX_TB_LOSS_H

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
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

// The rank-th available buffer at or after the allocation pointer
inline int ranked_buffer(int ptr, uint32_t avail, int rank) {
  int seen = 0;
  for (int k = 0; k < kPorts; ++k) {
    int m = (ptr + k) % kPorts;
    if (!((avail >> m) & 1u)) continue;
    if (seen++ == rank) return m;
  }
  return -1;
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
  uint32_t armed = 0;  // buffers whose descriptor array is armed
  bool fired = false;
  VoqCopy destroyed;
  std::vector<VoqCopy> destroyed_all;
  std::function<void(int, const VoqCopy&, const ScRecord&)> on_grant;

  // Every copy linked behind a head in the watched buffer
  int watched_mid = -1;
  std::vector<VoqCopy> behind;

  std::deque<VoqCopy>& at(int mid, int cls, int output) {
    return voq[static_cast<size_t>(mid * kQueues + cls * kPorts + output)];
  }

  // Copies of one VOQ as input/seq, destroyed ones marked with a star
  std::string text(int mid, int cls, int output) {
    std::string line;
    for (const VoqCopy& c : at(mid, cls, output)) {
      line += (line.empty() ? "" : " ") + std::to_string(c.input) + "/" + std::to_string(c.seq) +
              (c.destroyed ? "*" : "");
    }
    return "[" + line + "]";
  }

  // Each armed buffer keeps its arm until it fires, as the design does
  void arm(int mid) {
    armed |= 1u << mid;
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
      copy.destroyed = ((armed >> m) & 1u) && !queue.empty();
      if (m == watched_mid && !queue.empty()) behind.push_back(copy);
      if (copy.destroyed) {
        fired = true;
        armed &= ~(1u << m);
        destroyed = copy;
        destroyed_all.push_back(copy);
      }
      queue.push_back(copy);
    }
  }
};

// Arms the descriptor array of a middle buffer, places one copy there and
// checks that the arm destroyed that copy
template <typename Place>
VoqCopy place_destroyed(Env& env, VoqTracker& voqs, uint32_t inject, int input, int mid, const std::string& what,
                        Place place) {
  env.apb_write(kRegEccInject, inject);
  voqs.arm(mid);
  VoqCopy copy = place(input, mid, what);
  env.expect(voqs.fired && voqs.destroyed.input == input && voqs.destroyed.seq == copy.seq,
             "the descriptor arm of buffer " + std::to_string(mid) + " did not fire on " + what);
  return copy;
}

// ----------------------------------------------------------------------------
// Copies of one class at one output and the bound of a loss skip
// ----------------------------------------------------------------------------
// The skip comes at most 8 cycles after the latest of three events
// (interface section 6.2): the pair has waited LOSS_TIMEOUT cycles (8P at
// least) since its expected number last stepped, 2P cycles have passed since
// the last of the copies it must see leave was delivered, and the release
// bound (554 cycles, 381 at 4 ports) has passed since the last delivery of a
// copy of the pair. The wait starts once the loss is counted (the token
// delivered) and a later copy of the pair has been delivered or has been at a
// VOQ head for 2P + 3 cycles. The copies the pair must see leave are those of
// its class written before its oldest later copy seen at a VOQ head since the
// step, because the missing copy was written before that one. Copies written
// after it, from any input, never delay the skip, also while another pair of
// the class has a counted loss. A copy counts as delivered at the end of its
// delivery SC.
constexpr uint64_t kHeadSeen = 2 * kPorts + 3;

// Twice the 48-cycle latency for every copy that can stand ahead of another
constexpr uint64_t kCopyWindow = 2 * 48;

struct Delivery {
  VoqCopy copy;
  uint64_t granted;
  uint64_t end;
};

struct ClassLog {
  const int output;
  const int cls;
  const uint64_t timeout;
  std::vector<Delivery> deliveries;                    // copies of the class for the output
  std::map<std::pair<int, int>, uint64_t> head_since;  // (input, number) at a VOQ head from
  std::vector<VoqCopy> written;                        // copies of the class for the output

  ClassLog(int o, int c, uint64_t t) : output(o), cls(c), timeout(t) {}

  void on_grant(const VoqCopy& head, const ScRecord& rec) {
    if (head.output == output && head.cls == cls) deliveries.push_back({head, rec.cycle, rec.cycle + kSc});
  }

  // After the VOQs have taken the record
  void on_sc(const ScRecord& rec, VoqTracker& voqs) {
    for (int m = 0; m < kPorts; ++m) {
      if (((rec.cp_valid >> m) & 1u) && rec.cp_output[m] == output && rec.cp_class[m] == cls) {
        VoqCopy copy;
        copy.input = rec.cp_input[m];
        copy.output = output;
        copy.cls = cls;
        copy.seq = rec.cp_seq[m];
        copy.cycle = rec.cycle;
        copy.mid = m;
        written.push_back(copy);
      }
      const auto& queue = voqs.at(m, cls, output);
      if (queue.empty()) continue;
      const auto key = std::make_pair(queue.front().input, queue.front().seq);
      if (head_since.find(key) == head_since.end()) head_since[key] = rec.cycle + kSc;
    }
  }

  const Delivery* delivery_of(int input, int seq) const {
    for (const Delivery& d : deliveries) {
      if (d.copy.input == input && d.copy.seq == seq) return &d;
    }
    return nullptr;
  }

  // Latest cycle by which interface section 6.2 allows the skip of number
  // lost of a pair, from the deliveries before it
  struct Due {
    uint64_t step = 0;
    uint64_t wait = 0;
    uint64_t cleared = 0;
    uint64_t last = 0;
    int reference = -1;
    uint64_t due = 0;
  };

  Due skip_due(int input, int lost, uint64_t skip) const {
    Due d;
    auto later = [lost](int seq) { return seq != lost && ((seq - lost) & 0xFFF) < 0x800; };
    const Delivery* before = delivery_of(input, (lost - 1) & 0xFFF);
    d.step = before ? before->end : 0;
    const Delivery* token = delivery_of(input, lost);
    uint64_t counted = token ? token->end : skip;
    uint64_t evidence = skip;
    uint64_t reference_written = 0;
    for (const VoqCopy& c : written) {
      if (c.input != input || !later(c.seq)) continue;
      const Delivery* got = delivery_of(input, c.seq);
      if (got && got->end <= skip) evidence = std::min(evidence, std::max(got->end, d.step));
      auto head = head_since.find({input, c.seq});
      if (head == head_since.end() || head->second > skip) continue;
      if (got && got->granted < d.step) continue;
      evidence = std::min(evidence, std::max(head->second, d.step) + kHeadSeen);
      if (d.reference < 0 || c.cycle < reference_written) {
        d.reference = c.seq;
        reference_written = c.cycle;
      }
    }
    d.wait = std::max({d.step, counted, evidence});
    d.cleared = d.wait;
    for (const Delivery& g : deliveries) {
      if (d.reference >= 0 && g.copy.cycle < reference_written && g.end > d.wait) {
        d.cleared = std::max(d.cleared, g.end);
      }
    }
    for (const Delivery& g : deliveries) {
      if (g.copy.input == input && g.end <= skip) d.last = std::max(d.last, g.end);
    }
    d.due = std::max({d.wait + loss_wait(timeout), d.cleared + kDrainGap, d.last + kReleaseBound}) + kSkipLag;
    return d;
  }

  void print_due(const char* name, const Due& d, uint64_t skip) const {
    std::printf("  %s: step at cycle %" PRIu64 ", waits from %" PRIu64 ", oldest later copy at a head number %d, "
                "earlier copies gone by %" PRIu64 ", last delivery %" PRIu64 ", skip at %" PRIu64 ", due by %" PRIu64
                "\n",
                name, d.step, d.wait, d.reference, d.cleared, d.last, skip, d.due);
  }
};

}  // namespace tb

#endif
