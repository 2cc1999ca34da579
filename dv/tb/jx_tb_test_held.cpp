// ============================================================================
// jx_tb_test_held.cpp : two lossy pairs behind a starved in-order head
// ============================================================================

#include <algorithm>
#include <array>
#include <chrono>
#include <cinttypes>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "jx_tb_env.h"
#include "jx_tb_loss.h"
#include "jx_tb_steer.h"

namespace tb {

namespace {

#ifdef JX_EPOCH_W
constexpr int kEpochBits = JX_EPOCH_W;
#else
constexpr int kEpochBits = 0;
#endif
constexpr uint64_t kEpochScs = uint64_t{1} << kEpochBits;

constexpr int kHigh = 0;
constexpr int kOutput = 3;
constexpr int kInA = 0;
constexpr int kInB = 1;
constexpr int kInD = 2;
constexpr int kInE = 3;
constexpr int kStreamBuffer = 3;
constexpr uint32_t kTimeout = 400;
constexpr int kCredits = 64;
constexpr int kEpochs = 15;
constexpr int kBacklog = 5;

// Descriptor of middle buffer 3, code bits 4 and 0
constexpr uint32_t kInject = ecc_inject(kEccTargetMid + 3, kArrayDesc, 0x11);
static_assert(kInject == 0x00110223, "ECC_INJECT value of the fault report");

// Input 3 sends a cell every fourth SC, and downstream returns a credit of
// output 3 in phase 1 of every SC h - 2 with h a multiple of 4. That frees
// the reserved slot for M_h alone, whose start diagonal 0 visits buffer 3
// first and buffer 0 last (architecture section 9.3).
constexpr int kPeriod = 4;
constexpr int kStreamPhase = 0;
constexpr int kReturnPhase = 2;

// Groups of input 3: group kGroupRank + r holds output 3 and the r ports
// below it, so the copy for output 3 takes rank r of its decision. The
// probes of input 3 use group kGroupProbe, output 0 alone.
constexpr int kGroupRank = 4080;
constexpr int kGroupProbe = kGroupRank + 4;

// Time after input 3 stops, long enough to show a class that stays stuck
constexpr uint64_t kAfterStop = 275 * kTimeout;

// ----------------------------------------------------------------------------
// Bound of the two skips
// ----------------------------------------------------------------------------
// The reserved slot of (3, high) holds one copy at a time. A turn is a grant,
// the delivery SC, the release, a wait of at most one return period for a
// downstream credit, the egress request and read that free the slot, and up
// to P SCs until the match whose start diagonal puts the pick on diagonal 0,
// so 6 + P SCs. A head that stays eligible is passed over by at most P - 1
// reserved grants to other buffers, so it is granted within P turns. A head
// whose pair has just stepped is eligible after the release bound, one
// broadcast round of its flag and the SC that loads the pick. Each copy
// through the slot therefore takes at most kPass cycles, filed at the end
// of its delivery SC.
constexpr uint64_t kTurn = (6 + kPorts) * kSc;
constexpr uint64_t kFlagWindow = 2 * kPorts + kSc;
constexpr uint64_t kPass = kReleaseBound + kFlagWindow + kSc + kPorts * kTurn + 2 * kSc;

// The bound is taken with a quarter more as margin
constexpr uint64_t with_margin(uint64_t cycles) { return cycles + cycles / 4; }

// ----------------------------------------------------------------------------
// Scenario
// ----------------------------------------------------------------------------
struct Held {
  Env& env;
  SteeredClass& x;

  // Class count of (3, high) and the stamp of every copy of the class
  uint64_t class_count = 0;
  std::map<std::pair<int, int>, uint64_t> stamp;

  // Returns in phase 1 of SC h - 2
  bool returning = false;
  bool return_due = false;
  uint64_t returns = 0;
  uint64_t first_return = 0;

  // Stream of input 3 until the class count reaches stop_count
  bool streaming = false;
  uint64_t stop_count = 0;
  uint64_t stopped = 0;
  std::vector<Cell*> stream;
  uint64_t stream_decided = 0;
  int aim_misses = 0;

  // Reserved-slot grants of (3, high) by the start diagonal of their match
  std::array<uint64_t, kPorts> grants_by_diagonal{};

  Held(Env& e, SteeredClass& s) : env(e), x(s) {}

  void hook() {
    auto base = env.sc_hook;
    env.sc_hook = [this, base](const ScRecord& rec) {
      base(rec);
      on_sc(rec);
    };
    env.edge_hook = [this]() {
      if (!return_due) return;
      env.hold_returns[kOutput] = true;
      return_due = false;
    };
  }

  void unhook() {
    env.sc_hook = nullptr;
    env.edge_hook = nullptr;
    env.hold_returns[kOutput] = false;
  }

  void on_sc(const ScRecord& rec) {
    std::vector<int> copies;
    for (int m = 0; m < kPorts; ++m) {
      if (((rec.cp_valid >> m) & 1u) && rec.cp_output[m] == kOutput && rec.cp_class[m] == kHigh) copies.push_back(m);
    }
    if (!copies.empty()) ++class_count;
    for (int m : copies) {
      stamp[{rec.cp_input[m], rec.cp_seq[m]}] = class_count;
      if (streaming && rec.cp_input[m] == kInE && m != kStreamBuffer) ++aim_misses;
    }
    if (streaming && ((rec.dec_valid >> kInE) & 1u)) ++stream_decided;

    // The match of the last SC, as the records count them
    const int match = (rec.count - 1) & (kPorts - 1);
    for (int m = 0; m < kPorts; ++m) {
      if (((rec.gnt_valid >> m) & 1u) && rec.gnt_output[m] == kOutput && rec.gnt_class[m] == kHigh &&
          env.grant_kind[static_cast<size_t>(m)] == 2) {
        ++grants_by_diagonal[static_cast<size_t>(match)];
      }
    }

    // One return pulse in phase 1, the cycle after this record
    if (returning && (rec.count & (kPeriod - 1)) == kReturnPhase) {
      env.hold_returns[kOutput] = false;
      return_due = true;
      if (returns++ == 0) first_return = rec.cycle + 1;
    }

    if (!streaming) return;
    if (class_count >= stop_count) {
      streaming = false;
      stopped = rec.cycle;
      return;
    }
    if ((rec.count & (kPeriod - 1)) != kStreamPhase) return;

    // The model must hold the last cell of the stream before it aims the next
    const bool last_held = stream_decided == stream.size() ||
                           (stream_decided + 1 == stream.size() && env.have_selector_prediction() &&
                            env.selector_prediction().valid[static_cast<size_t>(kInE)]);
    if (!last_held) throw TestFail("input 3 is decided more than one period after its send");
    const int rank = x.steer.rank_now(kInE, rec.second, 1u << kStreamBuffer);
    if (rank < 0) throw TestFail("no rank of input 3 reaches buffer 3 at cycle " + std::to_string(rec.cycle));
    Cell* cell = x.steer.make_cell(kInE, kOutput, false, rank);
    x.tracker.send(env, cell);
    stream.push_back(cell);
  }

  // Cells of input 3 to output 3 in send order
  std::vector<const Cell*> stream_cells() const {
    std::vector<const Cell*> cells;
    for (const Cell* c : x.tracker.cells) {
      if (c->input == kInE && ((c->fanout >> kOutput) & 1u)) cells.push_back(c);
    }
    return cells;
  }

  uint64_t filed(int input, int seq) const {
    const Delivery* d = x.delivery_of(input, seq);
    return d ? d->end : 0;
  }

  uint64_t head_since(int input, int seq) const {
    auto it = x.head_since.find({input, seq});
    return it == x.head_since.end() ? 0 : it->second;
  }

  int age(int input, int seq) const {
    auto it = stamp.find({input, seq});
    if (it == stamp.end()) return -1;
    return static_cast<int>(std::min<uint64_t>(15, class_count / kEpochScs - it->second / kEpochScs));
  }
};

uint64_t seconds_since(const std::chrono::steady_clock::time_point& start) {
  return static_cast<uint64_t>(
      std::chrono::duration_cast<std::chrono::seconds>(std::chrono::steady_clock::now() - start).count());
}

}  // namespace

// ----------------------------------------------------------------------------
// Two lossy pairs held behind a starved in-order head
// ----------------------------------------------------------------------------
// In the short-epoch build, with 64 credits of each class on every output,
// LOSS_TIMEOUT 400, OUT_LIMIT 0x7E00 and EG_CREDIT of output 3 at 0x4000,
// every copy of the high class at output 3 passes the reserved slot. Input 3
// aims its cells at buffer 3 through rank groups, and the other inputs send
// unicast cells timed by the allocation pointer (architecture section 6.5).
// 1. E0 takes the slot and E1 waits at the head of buffer 3. Two arms of the
//    descriptor array of buffer 3 (ECC_INJECT 0x00110223) take A0 (input 0)
//    and then B0 (input 1), queued behind E1. EG_CREDIT 0x4040 lets E0, E1
//    and both tokens leave, with CNT_ECC_UNCORR +2 and CNT_LOSS +0.
// 2. EG_CREDIT 0x4000 again, E2 takes the slot and stays, and the copies are
//    written in the order D0 (input 2) into buffer 0, B1 and B2 into buffer 1,
//    A1 into buffer 0 behind D0, A2 into buffer 2 and five cells of input 3
//    into buffer 3. Each pair has a counted loss and a later copy at a head,
//    and D0 keeps both drains open.
// 3. Downstream returns one credit of output 3 in phase 1 of SC h - 2 with h
//    a multiple of 4, and input 3 sends a cell into buffer 3 every fourth SC,
//    until the class count has passed 15 epoch starts after the last copy of
//    step 2. Input 3 then stops, output 3 is loaded with 0x4040 and its
//    returns run freely.
// B must skip its number 0 and its copies leave, then A must do the same,
// with CNT_LOSS of output 3 +2, interrupt bit 4 and no late copy. Every
// other copy of A, B, D0 and input 3 leaves once and in order. Each skip must
// meet the rule of interface section 6.2 taken from the deliveries, and both
// must come within the bound of the chain from the first return: D0 through
// the reserved slot, B's skip, B1 and B2 through the slot, A's skip, A1 and
// A2 through the slot, with a quarter more as margin.
void test_held_two_lossy(Env& env) {
  if (kPorts != 4 || kEpochBits != 8) {
    throw TestFail("held_two_lossy runs in the 4-port build with JX_EPOCH_W = 8 (TB_PORTS=4e)");
  }
  const auto wall = std::chrono::steady_clock::now();
  env.opt.watchdog = kNoWatchdog;
  env.opt.credit_load = kCredits;
  env.cfg_out_limit_h = 0;
  env.cfg_out_limit_l = 126;
  for (int r = 0; r < kPorts; ++r) env.set_group(kGroupRank + r, (1u << kOutput) | ((1u << r) - 1u));
  env.set_group(kGroupProbe, 1u << 0);
  start(env);
  env.apb_write(kRegLossTimeout, kTimeout);
  int_take(env);
  const std::array<uint32_t, 32> loss_base = read_loss(env);
  const uint32_t uncorr_base = env.apb_read(kRegCntEccUncorr);

  SteeredClass x(env, kOutput, kTimeout);
  for (int r = 0; r < kPorts; ++r) x.steer.rank_groups[kInE].push_back(kGroupRank + r);
  x.steer.probe_groups[kInE] = kGroupProbe;
  x.hook();
  Held h(env, x);
  h.hook();
  x.measure({kInA, kInB, kInD, kInE});
  std::printf("  decision lag in records (first, second slot half): A %d %d, B %d %d, D %d %d, E %d %d\n",
              x.steer.lag[kInA][0], x.steer.lag[kInA][1], x.steer.lag[kInB][0], x.steer.lag[kInB][1],
              x.steer.lag[kInD][0], x.steer.lag[kInD][1], x.steer.lag[kInE][0], x.steer.lag[kInE][1]);

  // Step 1: two lost copies queued behind E1
  env.load_credits(kOutput, 0, kCredits);
  env.hold_returns[kOutput] = true;
  const VoqCopy e0 = x.place(kInE, 3, "E0");
  env.expect(x.run_until([&] { return x.delivery_of(kInE, e0.seq) != nullptr; }, 40 * kSc),
             "E0 did not take the reserved slot");
  const VoqCopy e1 = x.place(kInE, 3, "E1");
  auto place_lost = [&](int from, const char* what) {
    return place_destroyed(env, x.voqs, kInject, from, 3, what,
                           [&](int i, int m, const std::string& w) { return x.place(i, m, w); });
  };
  const VoqCopy a0 = place_lost(kInA, "A0");
  const VoqCopy b0 = place_lost(kInB, "B0");
  env.run(4 * kSc);
  x.print_voqs("step 1 queued with the egress stopped");
  env.load_credits(kOutput, kCredits, kCredits);
  env.expect(x.run_until([&] { return x.delivery_of(kInA, a0.seq) && x.delivery_of(kInB, b0.seq); }, 200 * kSc),
             "the tokens of A0 and B0 did not pass the reserved slot");
  env.run(20 * kSc);
  const uint32_t uncorr_step1 = env.apb_read(kRegCntEccUncorr) - uncorr_base;
  const uint32_t loss_step1 = env.apb_read(port_reg(kOutput, kCntLoss)) - loss_base[kOutput];
  std::printf("  step 1: E0 %d, E1 %d, A0* %d, B0* %d; CNT_ECC_UNCORR +%u, CNT_LOSS of output 3 +%u\n", e0.seq,
              e1.seq, a0.seq, b0.seq, uncorr_step1, loss_step1);
  env.expect(uncorr_step1 == 2, "CNT_ECC_UNCORR rose by " + std::to_string(uncorr_step1) + " in step 1, expected 2");
  env.expect(loss_step1 == 0, "CNT_LOSS of output 3 rose in step 1");
  const Cell* e1_cell = h.stream_cells().size() >= 2 ? h.stream_cells()[1] : nullptr;
  env.expect(e1_cell && ((e1_cell->delivered >> kOutput) & 1u), "E1 did not leave output 3 in step 1");

  // Step 2: E2 in the slot, then the held copies in write order
  env.load_credits(kOutput, 0, kCredits);
  const VoqCopy e2 = x.place(kInE, 3, "E2");
  env.expect(x.run_until([&] { return x.delivery_of(kInE, e2.seq) != nullptr; }, 40 * kSc),
             "E2 did not take the reserved slot");
  const VoqCopy d0 = x.place(kInD, 0, "D0");
  const VoqCopy b1 = x.place(kInB, 1, "B1");
  const VoqCopy b2 = x.place(kInB, 1, "B2");
  const VoqCopy a1 = x.place(kInA, 0, "A1");
  const VoqCopy a2 = x.place(kInA, 2, "A2");
  for (int k = 0; k < kBacklog; ++k) x.place(kInE, 3, "backlog cell of input 3");
  env.run(4 * kSc);
  x.print_voqs("step 2 queued with E2 in the slot");
  env.expect(x.voqs.at(0, kHigh, kOutput).size() == 2 && x.voqs.at(1, kHigh, kOutput).size() == 2 &&
                 x.voqs.at(2, kHigh, kOutput).size() == 1 &&
                 x.voqs.at(3, kHigh, kOutput).size() == static_cast<size_t>(kBacklog),
             "the copies of step 2 are not queued as planned");

  // Step 3: returns and the stream for 15 epochs past the copies of step 2
  const uint64_t last_stamp = h.stamp[{kInA, a2.seq}];
  h.stop_count = (last_stamp / kEpochScs + kEpochs) * kEpochScs;
  h.returning = true;
  h.streaming = true;
  const uint64_t stream_limit = env.cycle() + (h.stop_count - h.class_count + 64) * kPeriod * kSc;
  while (h.streaming) {
    if (env.cycle() > stream_limit) throw TestFail("the stream of input 3 did not reach 15 epochs");
    env.run(kSc);
  }
  const uint64_t t0 = h.first_return;
  for (const auto& s : env.loss_skips) {
    env.expect(s.first > t0, "a loss skip came before the first return, while E2 held the reserved slot");
  }
  std::printf("  step 3: first return at cycle %" PRIu64 ", %zu cells of input 3, %" PRIu64
              " class SCs of (3, high) at the stop in cycle %" PRIu64 " (stop at %" PRIu64
              "), reserved grants by start diagonal %" PRIu64 " %" PRIu64 " %" PRIu64 " %" PRIu64 "\n",
              t0, h.stream.size(), h.class_count, h.stopped, h.stop_count, h.grants_by_diagonal[0],
              h.grants_by_diagonal[1], h.grants_by_diagonal[2], h.grants_by_diagonal[3]);
  std::printf("  epoch ages at the stop: D0 %d, B1 %d, B2 %d, A1 %d, A2 %d\n", h.age(kInD, d0.seq),
              h.age(kInB, b1.seq), h.age(kInB, b2.seq), h.age(kInA, a1.seq), h.age(kInA, a2.seq));

  // Input 3 stops, output 3 runs freely
  h.returning = false;
  env.run(2 * kSc);
  env.load_credits(kOutput, kCredits, kCredits);
  env.hold_returns[kOutput] = false;
  settle(env, x.tracker, kAfterStop, kAfterStop);
  h.unhook();
  const uint32_t status = int_take(env);
  const uint32_t uncorr = env.apb_read(kRegCntEccUncorr) - uncorr_base;
  const std::vector<uint64_t> skips = x.skips();

  // Figures
  std::printf("  D0 %d, B1 %d, B2 %d, A1 %d, A2 %d filed at cycle %" PRIu64 " %" PRIu64 " %" PRIu64 " %" PRIu64
              " %" PRIu64 "\n",
              d0.seq, b1.seq, b2.seq, a1.seq, a2.seq, h.filed(kInD, d0.seq), h.filed(kInB, b1.seq),
              h.filed(kInB, b2.seq), h.filed(kInA, a1.seq), h.filed(kInA, a2.seq));
  const uint64_t d0_out = h.filed(kInD, d0.seq);
  if (d0_out != 0) {
    std::printf("  D0 filed %+" PRId64 " cycles from the first return and %+" PRId64 " from the stop\n",
                static_cast<int64_t>(d0_out - t0), static_cast<int64_t>(d0_out - h.stopped));
  }
  std::printf("  skips at cycle");
  for (uint64_t s : skips) std::printf(" %" PRIu64 " (%+" PRId64 ")", s, static_cast<int64_t>(s - t0));
  std::printf(" from the first return, %d aims of input 3 off buffer 3, lag misses %d, %" PRIu64 " returns\n",
              h.aim_misses, x.steer.lag_misses, h.returns);
  x.print_voqs("at the end");

  // Bound of the chain from the first return
  const uint64_t wait_b = std::max({t0, h.filed(kInB, b0.seq), h.head_since(kInB, b1.seq) + kHeadSeen});
  const uint64_t wait_a = std::max({t0, h.filed(kInA, a0.seq), h.head_since(kInA, a2.seq) + kHeadSeen});
  const uint64_t d0_due = t0 + kPass;
  const uint64_t skip_b_due = std::max({wait_b + loss_wait(kTimeout), d0_due + kDrainGap,
                                        h.filed(kInB, b0.seq) + kReleaseBound}) + kSkipLag;
  const uint64_t b2_due = skip_b_due + 2 * kPass;
  const uint64_t skip_a_due = std::max({wait_a + loss_wait(kTimeout), b2_due + kDrainGap,
                                        h.filed(kInA, a0.seq) + kReleaseBound}) + kSkipLag;
  const uint64_t a2_due = skip_a_due + 2 * kPass;
  const uint64_t bound_b = t0 + with_margin(skip_b_due - t0);
  const uint64_t bound_a = t0 + with_margin(skip_a_due - t0);
  const uint64_t bound_out = t0 + with_margin(a2_due - t0);
  std::printf("  bounds from the first return: B's skip %" PRIu64 ", A's skip %" PRIu64 ", A2 filed %" PRIu64
              " (chain %" PRIu64 ", %" PRIu64 ", %" PRIu64 " without the margin)\n",
              bound_b - t0, bound_a - t0, bound_out - t0, skip_b_due - t0, skip_a_due - t0, a2_due - t0);

  env.expect(skips.size() == 2, std::to_string(skips.size()) + " loss skips at output 3, expected one for each pair");
  if (skips.size() == 2) {
    env.expect(skips[0] <= bound_b, "the first skip is past the bound of B's skip");
    env.expect(skips[1] <= bound_a, "the second skip is past the bound of A's skip");
    ClassLog::Due due_b = x.skip_due(kInB, b0.seq, skips[0]);
    x.print_due("B skips B0", due_b, skips[0]);
    env.expect(skips[0] <= due_b.due, "B's skip is past the rule of interface section 6.2");
    ClassLog::Due due_a = x.skip_due(kInA, a0.seq, skips[1]);
    x.print_due("A skips A0", due_a, skips[1]);
    env.expect(skips[1] <= due_a.due, "A's skip is past the rule of interface section 6.2");
    const Delivery* b1_in = x.delivery_of(kInB, b1.seq);
    const Delivery* b2_in = x.delivery_of(kInB, b2.seq);
    const Delivery* a1_in = x.delivery_of(kInA, a1.seq);
    env.expect(b1_in && b2_in && b1_in->granted > skips[0] && b2_in->end < skips[1],
               "B1 and B2 did not leave between the two skips, so B was not skipped first");
    env.expect(a1_in && a1_in->granted > skips[1], "A1 left before A's skip");
  }
  for (const auto& c : {std::make_pair(kInB, b1.seq), std::make_pair(kInB, b2.seq), std::make_pair(kInA, a1.seq),
                        std::make_pair(kInA, a2.seq)}) {
    const uint64_t at = h.filed(c.first, c.second);
    env.expect(at != 0 && at <= bound_out, "copy " + std::to_string(c.first) + "/" + std::to_string(c.second) +
                                               " was not filed within the bound");
  }

  // Counters and order
  env.expect(h.aim_misses == 0, std::to_string(h.aim_misses) + " copies of input 3 missed buffer 3");
  env.expect(uncorr == 2, "CNT_ECC_UNCORR rose by " + std::to_string(uncorr) + ", expected 2");
  env.expect((status & kIntKill) == 0, "kill cause (bit 3) raised");
  x.expect_in_order(kInA, a0.seq, "pair A");
  x.expect_in_order(kInB, b0.seq, "pair B");
  x.expect_in_order(kInD, -1, "input 2");
  uint64_t previous = 0;
  int left = 0;
  for (const Cell* c : h.stream_cells()) {
    const bool sent = (c->delivered >> kOutput) & 1u;
    env.expect(sent && c->first_beat[kOutput] > previous, cell_name(c) + " of input 3 did not leave output 3 in order");
    if (sent) previous = c->first_beat[kOutput];
    left += sent ? 1 : 0;
  }
  std::printf("  input 3: %d cells out of output 3 in order\n", left);
  x.check_end(status, loss_base, 2);
  write_off_lost(env, x.tracker);
  env.final_checks();
  env.check_counters();
  std::printf("  wall time %" PRIu64 " s\n", seconds_since(wall));
}

}  // namespace tb
