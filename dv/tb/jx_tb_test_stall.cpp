// ============================================================================
// jx_tb_test_stall.cpp : two lossy pairs behind a long downstream stall
// ============================================================================

#include <algorithm>
#include <array>
#include <chrono>
#include <cinttypes>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "jx_tb_env.h"
#include "jx_tb_loss.h"

namespace tb {

namespace {

constexpr int kPrioHigh = 7;
constexpr int kHigh = 0;
constexpr int kOutput = 3;
constexpr int kTrickler = 2;
constexpr int kCells = 16;
constexpr uint32_t kTimeout = 400;
constexpr int kSharedHigh = 1;
constexpr int kReleaseCredits = 0x40;
constexpr uint64_t kStall = 11953764;
constexpr uint64_t kEpoch = (uint64_t{1} << 17) * kSc;

// Cell of each input whose copy loses its descriptor in the recipe, and the
// two patterns in the order they are armed
constexpr std::array<int, 2> kLostCell = {3, 4};
constexpr std::array<uint32_t, 2> kPattern = {0x0A, 0x48};

// Records from the SC hook that sends a cell to the record of its decision,
// as the probes of anon_cross measure it in both slot halves
constexpr int kDecisionLag = 4;

// Copies that can take the two output-buffer slots of the high class while
// the egress has no credit: the first copy, and the first in-order head of
// either pair after it
constexpr std::array<std::array<int, 2>, 3> kMayLeave = {{{0, 0}, {1, 0}, {0, 1}}};

// The burst starts late enough for the first ECC_INJECT write to end before
// its first cell
constexpr int kArmSlots = 8;
constexpr int kSearchSlots = 4096;

// ----------------------------------------------------------------------------
// Start of the burst and the two arms
// ----------------------------------------------------------------------------
// The allocation pointer steps once per decision and by the LFSR step after
// every fourth SC (architecture section 6.5), so the buffer of every copy
// follows from the SC of input 0's first decision. The copies of the two
// inputs alternate, one per SC, so copy k in write order is cell k / 2 of
// input k % 2. A descriptor arm fires on the next copy that its buffer links
// behind a VOQ head (interface section 9.3), and with the egress stopped
// only the copies of kMayLeave can leave a head.
// The first buffer is armed before the burst, so the lost copy of input 0
// must be the second copy written into it, behind a first one that cannot
// leave. The second buffer is armed once that copy is written, so that each
// arm takes its own pattern, and the write ends within the 3 SCs before the
// lost copy of input 1. That buffer must hold a copy that cannot leave and
// take no copy between the two lost ones. The search takes the first start
// that meets both, and at 4 ports the buffers must be 1 and then 0.
using Buffers = std::array<std::array<int, kCells>, 2>;

struct Plan {
  int delay = -1;                     // slots from the search to the first cell
  std::array<int, 2> lost{{-1, -1}};  // cell of each input whose copy is lost
  std::array<int, 2> mid{{-1, -1}};   // buffer of that copy
  Buffers buffer{};                   // buffer of every copy
};

int buffer_at(const Buffers& buffer, int k) {
  return buffer[static_cast<size_t>(k % 2)][static_cast<size_t>(k / 2)];
}

bool may_leave(int k) {
  for (const auto& c : kMayLeave) {
    if (c[0] == k % 2 && c[1] == k / 2) return true;
  }
  return false;
}

#ifdef JX_HAVE_SEL_MODEL
// Buffers of the copies when the first cell goes out at the record after
// the model's last decision
bool predict(jx::SelectorModel model, const Env& env, Buffers& buffer) {
  const int first = kDecisionLag - 2;
  for (int d = 0; d < first + 2 * kCells; ++d) {
    const int k = d - first;
    const int input = k >= 0 ? k % 2 : -1;
    if (input >= 0) model.enqueue(input, kHigh, 1);
    jx::SelDecision dec = model.decide(env.cfg_age_enable, env.cfg_hold_limit);
    if (input < 0) continue;
    const size_t i = static_cast<size_t>(input);
    if (!dec.valid[i] || dec.cls[i] != kHigh || dec.fcn[i] != 1) return false;
    buffer[i][static_cast<size_t>(k / 2)] = ranked_buffer(dec.ptr, dec.avail, dec.offset[i]);
  }
  return true;
}
#endif

bool fits(const Buffers& buffer, const std::array<int, 2>& lost, std::array<int, 2>& mid) {
  const int first = 2 * lost[0];
  const int second = 2 * lost[1] + 1;
  if (second < first + 3) return false;
  mid = {buffer_at(buffer, first), buffer_at(buffer, second)};
  if (mid[0] == mid[1]) return false;
  if (kPorts == 4 && (mid[0] != 1 || mid[1] != 0)) return false;
  int before = 0;
  bool leaves = false;
  for (int k = 0; k < first; ++k) {
    if (buffer_at(buffer, k) != mid[0]) continue;
    ++before;
    leaves = leaves || may_leave(k);
  }
  if (before != 1 || leaves) return false;
  bool held = false;
  for (int k = 0; k < second; ++k) {
    if (buffer_at(buffer, k) != mid[1]) continue;
    if (k > first) return false;
    held = held || !may_leave(k);
  }
  return held;
}

// The recipe's cells first over the whole window. At 16 ports the pointer
// seldom comes back to a buffer within the first six copies, so if they do
// not fit, the first start at which any cell of input 0 and a later cell of
// input 1 fit is taken.
Plan search(const Env& env) {
  Plan plan;
#ifdef JX_HAVE_SEL_MODEL
  for (int any = 0; any < 2 && plan.delay < 0; ++any) {
    jx::SelectorModel base = env.selector_model();
    for (int delay = 0; delay < kSearchSlots && plan.delay < 0; ++delay) {
      if (delay > 0) {
        base.decide(env.cfg_age_enable, env.cfg_hold_limit);
        base.decide(env.cfg_age_enable, env.cfg_hold_limit);
      }
      Buffers buffer{};
      if (delay < kArmSlots || !predict(base, env, buffer)) continue;
      for (int lost0 = any ? 1 : kLostCell[0]; lost0 < kCells - 1 && plan.delay < 0; ++lost0) {
        for (int lost1 = any ? lost0 + 1 : kLostCell[1]; lost1 < kCells - 1 && plan.delay < 0; ++lost1) {
          std::array<int, 2> mid{};
          if (fits(buffer, {lost0, lost1}, mid)) {
            plan.delay = delay;
            plan.lost = {lost0, lost1};
            plan.mid = mid;
            plan.buffer = buffer;
          }
          if (!any) break;
        }
        if (!any) break;
      }
    }
  }
#else
  (void)env;
#endif
  return plan;
}

// ----------------------------------------------------------------------------
// Scenario
// ----------------------------------------------------------------------------
struct Stall {
  Env& env;
  ClassLog log;
  VoqTracker voqs;
  Tracker tracker;
  Plan plan;
  std::array<std::vector<Cell*>, 2> cells;
  std::vector<Cell*> trickle;
  std::vector<uint64_t> trickle_sent;
  std::array<std::vector<int64_t>, 2> sent_tick;
  std::array<size_t, 2> decided{};
  int64_t tick = 0;
  int64_t first_tick = -1;
  int lag_misses = 0;
  bool searched = false;
  uint64_t lost0_written = 0;  // record of the lost copy of input 0

  explicit Stall(Env& e) : env(e), log(kOutput, kHigh, kTimeout) {}

  void hook() {
    voqs.on_grant = [this](int, const VoqCopy& head, const ScRecord& rec) { log.on_grant(head, rec); };
    env.sc_hook = [this](const ScRecord& rec) {
      voqs.on_sc(rec);
      log.on_sc(rec, voqs);
      on_sc(rec);
    };
  }

  // Input 0 sends in the first SC of a slot and input 1 six cycles later
  void on_sc(const ScRecord& rec) {
    ++tick;
    for (int m = 0; m < kPorts; ++m) {
      if (((rec.cp_valid >> m) & 1u) && rec.cp_input[m] == 0 && rec.cp_output[m] == kOutput &&
          rec.cp_seq[m] == plan.lost[0]) {
        lost0_written = rec.cycle;
      }
    }
    for (size_t i = 0; i < 2; ++i) {
      if (!((rec.dec_valid >> i) & 1u) || decided[i] >= sent_tick[i].size()) continue;
      if (sent_tick[i][decided[i]++] + kDecisionLag != tick) ++lag_misses;
    }
    if (!searched) {
      if (rec.second) return;
      searched = true;
      plan = search(env);
      if (plan.delay < 0) return;
      first_tick = tick + 2 * plan.delay;
    }
    if (first_tick < 0 || tick < first_tick || tick >= first_tick + 2 * kCells) return;
    const int k = static_cast<int>(tick - first_tick);
    const int input = k % 2;
    Cell* cell = tracker.send(env, env.new_cell(input, kPrioHigh, false, kOutput));
    cells[static_cast<size_t>(input)].push_back(cell);
    sent_tick[static_cast<size_t>(input)].push_back(tick);
  }

  int copies_written(int input) const {
    int count = 0;
    for (const VoqCopy& c : log.written) count += c.input == input ? 1 : 0;
    return count;
  }

  // Cell k of an input to the output, or null
  const Cell* cell_of(int input, int k) const {
    const auto& list = cells[static_cast<size_t>(input)];
    return k >= 0 && k < static_cast<int>(list.size()) ? list[static_cast<size_t>(k)] : nullptr;
  }

  uint64_t first_beat(const Cell* cell) const {
    return cell && ((cell->delivered >> kOutput) & 1u) ? cell->first_beat[kOutput] : 0;
  }

  void print_voqs(const char* when) {
    std::printf("  %s:", when);
    for (int m = 0; m < kPorts; ++m) {
      if (!voqs.at(m, kHigh, kOutput).empty()) {
        std::printf(" buffer %d %s", m, voqs.text(m, kHigh, kOutput).c_str());
      }
    }
    std::printf("\n");
  }

  // Every cell of a list leaves once and in order, except the one whose
  // copy was destroyed
  void expect_in_order(const std::vector<Cell*>& list, int lost, const std::string& name) {
    uint64_t previous = 0;
    int count = 0;
    std::string missing;
    for (size_t k = 0; k < list.size(); ++k) {
      const Cell* c = list[k];
      const bool sent = (c->delivered >> kOutput) & 1u;
      if (missing_of(c) != 0) {
        missing += (missing.empty() ? "" : ",") + std::to_string(k);
        env.expect(static_cast<int>(k) == lost, name + " number " + std::to_string(k) + ", " + cell_name(c) +
                                                    ", whose descriptor was intact, was never delivered");
        continue;
      }
      env.expect(sent, name + " number " + std::to_string(k) + ", " + cell_name(c) + ", did not leave output " +
                           std::to_string(kOutput));
      env.expect(!sent || c->first_beat[kOutput] > previous,
                 name + " number " + std::to_string(k) + " left out of order");
      if (sent) previous = c->first_beat[kOutput];
      count += sent ? 1 : 0;
    }
    const std::string expected = lost >= 0 ? std::to_string(lost) : "";
    env.expect(missing == expected, name + " misses numbers {" + missing + "}, expected {" + expected + "}");
    std::printf("  %s: %d copies delivered in order, numbers missing {%s}\n", name.c_str(), count, missing.c_str());
  }
};

// Cycles of the stall, +cycles=N to change them
uint64_t stall_cycles() {
  const char* arg = Verilated::commandArgsPlusMatch("cycles=");
  if (arg && std::strlen(arg) > 8) return std::strtoull(arg + 8, nullptr, 10);
  return kStall;
}

uint64_t seconds_since(const std::chrono::steady_clock::time_point& start) {
  return static_cast<uint64_t>(
      std::chrono::duration_cast<std::chrono::seconds>(std::chrono::steady_clock::now() - start).count());
}

// ----------------------------------------------------------------------------
// Two lossy pairs behind a full shared slot, then a stall of 15.2 epochs
// ----------------------------------------------------------------------------
// Inputs 0 and 1 send 16 high-class unicast cells each to output 3, one per
// slot, input 1 six cycles after input 0, while output 3 has no downstream
// credit and OUT_LIMIT.high is 1. The first copy takes the shared slot and
// an in-order head of the other pair the reserved one, so every other copy
// waits in the middle buffers. Two descriptor arms, of buffers 1 and 0 at 4
// ports with patterns 0x0A and 0x48, take the copies of cell 3 of input 0
// and cell 4 of input 1. From the last copy written the output stays
// stalled for 11,953,764 more cycles (15.2 epochs of 2^17 SCs), with a
// third input sending one cell every epoch in the trickle form, and its
// EG_CREDIT is then loaded with 0x4040.
// After the release each pair delivers its copies up to its token and then
// holds later copies, one in the shared slot. Both numbers must be skipped,
// each within the rule of interface section 6.2 taken from the deliveries,
// with one CNT_LOSS each at output 3, interrupt bit 4 and no late copy, and
// every other copy leaves once and in order. The stall adds no term to that
// rule. Both skips must also come by an overall bound from the release:
// the two stored cells at the line rate and 48 cycles, twice the 48-cycle
// latency for every copy queued at the release, and for each of the two
// pairs of the chain a head report, LOSS_TIMEOUT, the release bound and the
// 8 cycles of the skip.
void stall_case(Env& env, bool with_trickle) {
  const auto wall = std::chrono::steady_clock::now();
  const uint64_t stall = stall_cycles();
  const uint64_t queued_max = 2 * kCells + (with_trickle ? stall / kEpoch : 0);
  const uint64_t chain = 2 * (kHeadSeen + loss_wait(kTimeout) + kReleaseBound + kSkipLag);
  const uint64_t after_release = 2 * kSlot + 48 + kCopyWindow * queued_max + chain;
  const uint64_t quiet = 4 * kTimeout + 3000;

  // Only the stall and the release keep copies waiting this long
  env.opt.watchdog = stall + after_release + quiet;
  env.cfg_out_limit_h = kSharedHigh;
  start(env);
  env.apb_write(kRegLossTimeout, kTimeout);
  int_take(env);
  const std::array<uint32_t, 32> loss_base = read_loss(env);
  const uint32_t uncorr_base = env.apb_read(kRegCntEccUncorr);
  stall_output(env, kOutput);

  // Start and buffers from the selector model
  Stall x(env);
  x.hook();
  while (!x.searched) env.run(kSc);
  const Plan& plan = x.plan;
  if (plan.delay < 0) {
    throw TestFail("no start within " + std::to_string(kSearchSlots) + " slots puts the lost copies behind a head");
  }
  std::printf("  burst %d slots after the search, lost copies aimed at buffer %d (input 0 cell %d) and buffer %d "
              "(input 1 cell %d)\n",
              plan.delay, plan.mid[0], plan.lost[0], plan.mid[1], plan.lost[1]);
  for (int i = 0; i < 2; ++i) {
    std::printf("  planned buffers of input %d:", i);
    for (int k = 0; k < kCells; ++k) std::printf(" %d", plan.buffer[static_cast<size_t>(i)][static_cast<size_t>(k)]);
    std::printf("\n");
  }

  // First arm before the burst, the second once the first has fired
  auto arm = [&](size_t a) {
    const int mid = plan.mid[a];
    x.voqs.arm(mid);
    const uint64_t from = env.cycle();
    env.apb_write(kRegEccInject, ecc_inject(kEccTargetMid + static_cast<uint32_t>(mid), kArrayDesc, kPattern[a]));
    std::printf("  descriptor array of buffer %d armed with pattern %s, write from cycle %" PRIu64 " to %" PRIu64 "\n",
                mid, hex(kPattern[a]).c_str(), from, env.cycle());
  };
  arm(0);
  env.expect(x.tick < x.first_tick, "the first ECC_INJECT write ended after the burst had started");
  const uint64_t burst_limit = env.cycle() + (2 * static_cast<uint64_t>(plan.delay) + 4 * kCells + 40) * kSc;
  while (x.lost0_written == 0) {
    if (env.cycle() > burst_limit) {
      throw TestFail("the copy of input 0 cell " + std::to_string(plan.lost[0]) + " was not written");
    }
    env.run(1);
  }
  std::printf("  copy of input 0 cell %d written in the SC from cycle %" PRIu64 "\n", plan.lost[0], x.lost0_written);
  arm(1);
  while (x.copies_written(0) < kCells || x.copies_written(1) < kCells) {
    if (env.cycle() > burst_limit) throw TestFail("the copies of the burst were not all written");
    env.run(kSc);
  }
  const uint64_t stall_start = x.log.written.back().cycle;
  env.run(4 * kSc);
  x.print_voqs("queued with the egress stopped");

  // Every copy in its planned buffer, the arms on the two lost cells
  for (const VoqCopy& c : x.log.written) {
    if (c.input > 1 || c.seq >= kCells) continue;
    const int planned = plan.buffer[static_cast<size_t>(c.input)][static_cast<size_t>(c.seq)];
    env.expect(c.mid == planned, "copy " + std::to_string(c.input) + "/" + std::to_string(c.seq) + " went to buffer " +
                                     std::to_string(c.mid) + ", planned " + std::to_string(planned));
  }
  env.expect(x.lag_misses == 0, std::to_string(x.lag_misses) + " cells decided off the lag of the plan");
  const auto& hit = x.voqs.destroyed_all;
  std::string hit_text;
  for (const VoqCopy& c : hit) {
    hit_text += " " + std::to_string(c.input) + "/" + std::to_string(c.seq) + " in buffer " + std::to_string(c.mid);
  }
  env.expect(hit.size() == 2 && hit[0].input == 0 && hit[0].seq == plan.lost[0] && hit[0].mid == plan.mid[0] &&
                 hit[1].input == 1 && hit[1].seq == plan.lost[1] && hit[1].mid == plan.mid[1],
             "the arms take" + hit_text + ", planned 0/" + std::to_string(plan.lost[0]) + " and 1/" +
                 std::to_string(plan.lost[1]));
  env.expect(env.shared_held(kOutput, kHigh) == kSharedHigh && x.log.deliveries.size() == 2,
             "the stopped output did not take exactly its shared and reserved high-class slots");

  // The stall, with a cell of a third input every epoch in the trickle form
  const auto stall_wall = std::chrono::steady_clock::now();
  const uint64_t release_at = stall_start + stall;
  uint64_t next = with_trickle ? stall_start + kEpoch : release_at;
  while (env.cycle() < release_at) {
    if (env.cycle() >= next) {
      x.trickle.push_back(x.tracker.send(env, env.new_cell(kTrickler, kPrioHigh, false, kOutput)));
      x.trickle_sent.push_back(env.cycle());
      next += kEpoch;
    }
    env.run(std::min(next, release_at) - env.cycle());
  }
  std::printf("  stall of %" PRIu64 " cycles from cycle %" PRIu64 " took %" PRIu64 " s\n", stall, stall_start,
              seconds_since(stall_wall));
  x.print_voqs("at the release");
  uint64_t queued = 0;
  for (int m = 0; m < kPorts; ++m) queued += x.voqs.at(m, kHigh, kOutput).size();
  env.expect(x.log.deliveries.size() == 2 && env.loss_skips.empty() && env.tx(kOutput, kHigh) == 0,
             "a copy moved at the stalled output");

  // Release, and a watchdog for the drain once the first cell has left
  release_output(env, kOutput, kReleaseCredits);
  const uint64_t released = env.cycle();
  const uint64_t bound = released + after_release;
  const uint64_t sent_before = env.cells_delivered;
  while (env.cells_delivered == sent_before && env.cycle() < released + 200) env.run(kSc);
  if (env.cells_delivered != sent_before) env.opt.watchdog = after_release + quiet;
  settle(env, x.tracker, quiet, after_release + quiet);
  env.sc_hook = nullptr;
  const uint32_t status = int_take(env);
  const uint32_t uncorr = env.apb_read(kRegCntEccUncorr) - uncorr_base;
  const uint32_t log = env.apb_read(kRegEccLog);
  const uint32_t loss = env.apb_read(port_reg(kOutput, kCntLoss)) - loss_base[kOutput];
  std::vector<uint64_t> skips;
  for (const auto& s : env.loss_skips) {
    env.expect(s.second == kOutput, "loss timer skip at output " + std::to_string(s.second));
    if (s.second == kOutput) skips.push_back(s.first);
  }

  // Figures
  std::array<int, 3> left{};
  for (int i = 0; i < 2; ++i) {
    for (const Cell* c : x.cells[static_cast<size_t>(i)]) {
      left[static_cast<size_t>(i)] += (c->delivered >> kOutput) & 1u;
    }
  }
  for (const Cell* c : x.trickle) left[2] += (c->delivered >> kOutput) & 1u;
  std::printf("  %zu trickle cells, %" PRIu64 " copies queued at the release, credits loaded at cycle %" PRIu64 "\n",
              x.trickle.size(), queued, released);
  std::printf("  cells out of output %d: input 0 %d, input 1 %d, input %d %d; CNT_ECC_UNCORR +%u, ECC_LOG %s, "
              "INT_STATUS %s, CNT_LOSS of output %d +%u\n",
              kOutput, left[0], left[1], kTrickler, left[2], uncorr, hex(log).c_str(), hex(status).c_str(), kOutput,
              loss);
  std::printf("  skips at cycle");
  for (uint64_t s : skips) std::printf(" %" PRIu64 " (%+" PRId64 ")", s, static_cast<int64_t>(s - released));
  std::printf(", both due by cycle %" PRIu64 "\n", bound);
  x.print_voqs("at the end");

  // Each skip within the rule of interface section 6.2. A pair's next cell
  // leaves only after its skip, which leaves one or both orders of the skips.
  env.expect(skips.size() == 2, std::to_string(skips.size()) + " loss skips at output " + std::to_string(kOutput) +
                                    ", expected one for each pair");
  if (skips.size() == 2) {
    const std::array<uint64_t, 2> next_out = {x.first_beat(x.cell_of(0, plan.lost[0] + 1)),
                                              x.first_beat(x.cell_of(1, plan.lost[1] + 1))};
    bool met = false;
    for (int first = 0; first < 2 && !met; ++first) {
      const std::array<uint64_t, 2> at = {skips[static_cast<size_t>(first)], skips[static_cast<size_t>(1 - first)]};
      if (next_out[0] <= at[0] || next_out[1] <= at[1]) continue;
      const ClassLog::Due due0 = x.log.skip_due(0, plan.lost[0], at[0]);
      const ClassLog::Due due1 = x.log.skip_due(1, plan.lost[1], at[1]);
      x.log.print_due("input 0", due0, at[0]);
      x.log.print_due("input 1", due1, at[1]);
      met = at[0] <= due0.due && at[1] <= due1.due;
    }
    env.expect(met, "no order of the two skips meets the rule of interface section 6.2 with each pair's next cell "
                    "leaving after its skip");
  }
  for (uint64_t s : skips) {
    env.expect(s <= bound, "skip at cycle " + std::to_string(s) + " is past the bound " + std::to_string(bound));
  }

  // Counters and order
  env.expect(uncorr == 2, "CNT_ECC_UNCORR rose by " + std::to_string(uncorr) + ", expected 2");
  const uint32_t source = log & kEccLogSource;
  env.expect((log & (kEccLogValid | kEccLogUncorr | kEccLogFatal)) == (kEccLogValid | kEccLogUncorr) &&
                 (source == kEccTargetMid + static_cast<uint32_t>(plan.mid[0]) ||
                  source == kEccTargetMid + static_cast<uint32_t>(plan.mid[1])),
             "ECC_LOG reads " + hex(log) + " after the two descriptor errors");
  env.expect((status & kIntLossTimeout) != 0, "loss timeout cause (bit 4) not raised");
  env.expect((status & kIntLate) == 0, "a copy was discarded late (interrupt bit 5)");
  env.expect((status & (kIntFatal | kIntKill)) == 0, "fatal (bit 2) or kill (bit 3) cause raised");
  env.expect(loss == 2, "CNT_LOSS of output " + std::to_string(kOutput) + " rose by " + std::to_string(loss) +
                            ", expected 2");
  x.expect_in_order(x.cells[0], plan.lost[0], "input 0");
  x.expect_in_order(x.cells[1], plan.lost[1], "input 1");
  if (with_trickle) {
    env.expect(!x.trickle.empty(), "no trickle cell was sent during the stall");
    x.expect_in_order(x.trickle, -1, "input " + std::to_string(kTrickler));
  }
  check_loss_counts(env, x.tracker, loss_base, "end");
  write_off_lost(env, x.tracker);
  env.final_checks();
  env.check_counters();
  std::printf("  wall time %" PRIu64 " s\n", seconds_since(wall));
}

}  // namespace

// ----------------------------------------------------------------------------
// Long-stall loss tests
// ----------------------------------------------------------------------------
void test_stall_two_lossy(Env& env) { stall_case(env, false); }

void test_stall_two_lossy_trickle(Env& env) { stall_case(env, true); }

}  // namespace tb
