// ============================================================================
// jx_tb_test_cross.cpp : loss skips across pairs and at a stalled head
// ============================================================================

#include <algorithm>
#include <cinttypes>
#include <map>
#include <string>
#include <vector>

#include "jx_tb_env.h"
#include "jx_tb_loss.h"
#include "jx_tb_steer.h"

namespace tb {

namespace {

constexpr int kHigh = 0;

// Buffer of a requesting set that the high-class pass of a match starting at
// diagonal s gives the output (architecture section 9.3)
int wavefront_first(int s, int output, const std::vector<int>& buffers) {
  int best = -1;
  int best_rank = kPorts;
  for (int m : buffers) {
    int rank = (((output - m - s) % kPorts) + 2 * kPorts) % kPorts;
    if (rank < best_rank) {
      best_rank = rank;
      best = m;
    }
  }
  return best;
}

// ----------------------------------------------------------------------------
// Two lossy pairs with each later copy at the head the other waits on
// ----------------------------------------------------------------------------
// Pairs A (input 1) and B (input 2) of the high class at output 0, plug and
// trickle from input 3. With the egress stopped, OUT_LIMIT.high at 0 and the
// plug in the reserved slot, the copies queue as
//   buffer 0: b0 b1*    buffer 1: b2 b3 b4 a1    buffer 2: a0 a2*    buffer 3: a3 a4 a5
// in the write order b0 b1* a0 b2 b3 b4 a1 a2* a3 a4 a5, where * marks a
// destroyed descriptor. The egress then runs, so b0, a0 and both tokens pass
// the reserved slot in turn and b2 and a3 are left ahead at their heads. The
// limit is then raised to 2, and two of the ahead heads take the shared slots
// as held copies. Whichever two they are, buffer 1 still has a copy of B ahead
// of a1 and buffer 3 a copy of A. A may step only once a1 is in, which needs
// B's skip first. B owns the oldest queued copy and every head of A was
// written after b2, so B is skipped within the bound above and A after a1
// arrives.
void cross_case(Env& env, bool trickle) {
  const int output = fold(0);
  const int in_a = fold(1);
  const int in_b = fold(2);
  const int in_c = fold(3);
  const uint64_t timeout = trickle ? 2048 : 1024;
  const uint64_t period = 300;
  const uint64_t trickle_span = 8 * timeout;
  const uint32_t empty_buffers = (1u << 0) | (1u << 2);
  env.opt.watchdog = kNoWatchdog;
  env.cfg_out_limit_h = 0;
  start(env);
  env.apb_write(kRegLossTimeout, static_cast<uint32_t>(timeout));
  int_take(env);
  std::array<uint32_t, 32> loss_base = read_loss(env);
  SteeredClass x(env, output, timeout);
  x.hook();
  x.measure({in_a, in_b, in_c});
  std::printf("  decision lag in records (first, second slot half): A %d %d, B %d %d, C %d %d\n",
              x.steer.lag[in_a][0], x.steer.lag[in_a][1], x.steer.lag[in_b][0], x.steer.lag[in_b][1],
              x.steer.lag[in_c][0], x.steer.lag[in_c][1]);

  // Plug in the reserved slot, then the copies in write order
  stall_output(env, output);
  VoqCopy plug = x.send(in_c, output, kAllPorts, false, 0, "plug");
  env.expect(x.run_until([&] { return x.delivery_of(in_c, plug.seq) != nullptr; }, 40 * kSc),
             "the plug was not granted");
  env.run(4 * kSc);
  VoqCopy b0 = x.place(in_b, 0, "b0");
  VoqCopy b1 = x.place_destroyed(in_b, 0, "b1");
  VoqCopy a0 = x.place(in_a, 2, "a0");
  VoqCopy b2 = x.place(in_b, 1, "b2");
  VoqCopy b3 = x.place(in_b, 1, "b3");
  VoqCopy b4 = x.place(in_b, 1, "b4");
  VoqCopy a1 = x.place(in_a, 1, "a1");
  VoqCopy a2 = x.place_destroyed(in_a, 2, "a2");
  VoqCopy a3 = x.place(in_a, 3, "a3");
  VoqCopy a4 = x.place(in_a, 3, "a4");
  VoqCopy a5 = x.place(in_a, 3, "a5");
  env.run(4 * kSc);
  x.print_voqs("queued with the egress stopped");
  env.expect(x.voqs.at(0, kHigh, output).size() == 2 && x.voqs.at(1, kHigh, output).size() == 4 &&
                 x.voqs.at(2, kHigh, output).size() == 2 && x.voqs.at(3, kHigh, output).size() == 3,
             "the copies are not queued as planned");

  // Egress running: only in-order heads and tokens pass the reserved slot
  release_output(env, output, 64);
  bool drained = x.run_until(
      [&] {
        return x.voqs.at(0, kHigh, output).empty() && x.voqs.at(2, kHigh, output).empty() &&
               x.delivery_of(in_a, a2.seq) && x.delivery_of(in_b, b1.seq);
      },
      400 * kSc);
  env.run(2 * kSc);
  x.print_voqs("after the in-order heads and the tokens");
  env.expect(drained, "b0, a0 and the two tokens did not leave buffers 0 and 2");
  env.expect(x.voqs.at(1, kHigh, output).size() == 4 && x.voqs.at(3, kHigh, output).size() == 3,
             "a copy ahead of its pair's expected number left buffers 1 or 3 with no shared slot");

  // Two shared slots, taken by two ahead heads as held copies
  const size_t before = x.deliveries.size();
  env.apb_write(kRegOutLimit, 2u | (126u << 8));
  const uint64_t raised = env.cycle();
  bool held = x.run_until([&] { return x.deliveries.size() >= before + 2; }, 40 * kSc);
  env.run(4 * kSc);
  x.print_voqs("stuck class, shared slots held");
  const auto& left_b = x.voqs.at(1, kHigh, output);
  const auto& left_a = x.voqs.at(3, kHigh, output);
  env.expect(held && x.deliveries.size() == before + 2 && !left_b.empty() && left_b.front().input == in_b &&
                 left_b.back().seq == a1.seq && !left_a.empty() && left_a.front().input == in_a,
             "two held copies with a copy of B ahead of a1 and one of A at the head of buffer 3 were not reached");
  env.expect(env.shared_held(output, kHigh) == 2, "the shared high-class slots of the output are not both held");

  // A third input sends to the output every few hundred cycles, into the
  // buffers that the tokens left empty, so each copy is in order at an empty
  // VOQ and passes the reserved slot
  const uint64_t trickle_end = raised + trickle_span;
  std::vector<VoqCopy> trickled;
  if (trickle) {
    uint64_t next = env.cycle();
    while (env.cycle() < trickle_end) {
      if (env.cycle() >= next) {
        trickled.push_back(x.send(in_c, output, empty_buffers, false, 0, "trickle cell"));
        x.trickle_sent.push_back(env.cycle());
        next = env.cycle() + period;
      }
      env.run(kSc);
    }
  }
  settle(env, x.tracker, 4 * timeout + 3000, trickle ? 40 * timeout : 20 * timeout);
  env.sc_hook = nullptr;
  uint32_t status = int_take(env);

  // Skips and their bounds
  std::vector<uint64_t> skips = x.skips();
  std::printf("  plug %d, b0 %d, b1* %d, a0 %d, b2 %d, b3 %d, b4 %d, a1 %d, a2* %d, a3 %d, a4 %d, a5 %d; limit "
              "raised at cycle %" PRIu64 ", %zu trickle cells until cycle %" PRIu64 ", aims off the measured lag %d\n",
              plug.seq, b0.seq, b1.seq, a0.seq, b2.seq, b3.seq, b4.seq, a1.seq, a2.seq, a3.seq, a4.seq, a5.seq, raised,
              trickled.size(), trickle ? trickle_end : 0, x.steer.lag_misses);
  std::printf("  skips at cycle");
  for (uint64_t s : skips) {
    std::printf(" %" PRIu64 " (%+lld)", s, static_cast<long long>(s) - static_cast<long long>(raised));
  }
  std::printf("\n");
  env.expect(skips.size() == 2, std::to_string(skips.size()) + " loss skips at output " + std::to_string(output) +
                                    ", expected one for each pair");
  if (skips.size() >= 1) {
    ClassLog::Due due = x.skip_due(in_b, b1.seq, skips[0]);
    x.print_due("B skips b1", due, skips[0]);
    env.expect(skips[0] <= due.due, "the first skip at cycle " + std::to_string(skips[0]) + " is past the bound " +
                                        std::to_string(due.due) + " of pair B, which owns the oldest head");
    env.expect(due.reference == b2.seq, "B's oldest later copy at a head is number " +
                                            std::to_string(due.reference) + ", not b2");
  }
  if (skips.size() >= 2) {
    // The copies of B behind the skipped number and the trickle cells sent
    // by then can each stand ahead of a1
    const Delivery* a1_in = x.delivery_of(in_a, a1.seq);
    const uint64_t ahead = static_cast<uint64_t>(b4.seq - b1.seq);
    auto a1_bound = [&](uint64_t cycle) {
      return skips[0] + kReleaseBound + kCopyWindow * (ahead + count_until(x.trickle_sent, cycle));
    };
    uint64_t a1_due = a1_bound(skips[0]);
    while (a1_bound(a1_due) != a1_due) a1_due = a1_bound(a1_due);
    std::printf("  a1 delivered by cycle %" PRIu64 ", due by %" PRIu64 " after B's skip\n",
                a1_in ? a1_in->end : 0, a1_due);
    env.expect(a1_in && a1_in->end <= a1_due && a1_in->granted > skips[0],
               "a1 was not delivered after B's skip and within the release bound and the copies ahead of it");
    ClassLog::Due due = x.skip_due(in_a, a2.seq, skips[1]);
    x.print_due("A skips a2", due, skips[1]);
    env.expect(skips[1] <= due.due, "the second skip at cycle " + std::to_string(skips[1]) + " is past the bound " +
                                        std::to_string(due.due) + " of pair A");
  }

  // B's skip releases b2 and A's releases a3
  const Cell* b2_cell = x.cell_of(in_b, b2.seq);
  const Cell* a3_cell = x.cell_of(in_a, a3.seq);
  const uint64_t b2_out = b2_cell && ((b2_cell->delivered >> output) & 1u) ? b2_cell->first_beat[output] : 0;
  const uint64_t a3_out = a3_cell && ((a3_cell->delivered >> output) & 1u) ? a3_cell->first_beat[output] : 0;
  std::printf("  held copies leave the egress: b2 at cycle %" PRIu64 ", a3 at cycle %" PRIu64 "\n", b2_out, a3_out);
  env.expect(skips.size() == 2 && b2_out > skips[0] && b2_out < skips[1] && a3_out > skips[1],
             "b2 did not leave between the two skips and a3 after them, so B was not skipped first");

  // Every good copy once and in order, the destroyed ones counted
  x.expect_in_order(in_a, a2.seq, "pair A");
  x.expect_in_order(in_b, b1.seq, "pair B");
  x.expect_in_order(in_c, -1, "input 3");
  x.check_end(status, loss_base, 2);
  write_off_lost(env, x.tracker);
  env.final_checks();
  env.check_counters();
}

}  // namespace

// ----------------------------------------------------------------------------
// Cross-pair loss tests
// ----------------------------------------------------------------------------
void test_anon_cross(Env& env) { cross_case(env, false); }

void test_anon_cross_trickle(Env& env) { cross_case(env, true); }

// ----------------------------------------------------------------------------
// Stalled in-order head behind a counted loss
// ----------------------------------------------------------------------------
// Pair A (input 1, high class) at output 0, with inputs 2 and 3 as C and D.
// With the egress stopped, OUT_LIMIT.high at 0 and c0 in the reserved slot:
//   buffer 0: d0 a0    buffer 1: c1 a1* a2 a3
// The limit is raised to 2 by a write timed so that its first two matches
// give the output to buffer 1 over buffer 0 (architecture section 9.3). c1
// and the token a1* take the shared slots, the token's return refills the
// reserved slot, and d0, the only head then in order, takes it. a0 is then
// the head of buffer 0, in order with every slot held, while A has a counted
// loss and a2 at a head, for two LOSS_TIMEOUT periods. When the credits
// return a0 is matched, and the skip must wait until it is filed.
void test_anon_stalled_head(Env& env) {
  const int output = fold(0);
  const int in_a = fold(1);
  const int in_c = fold(2);
  const int in_d = fold(3);
  const int m0 = 0;
  const int m1 = 1;
  const uint64_t timeout = 512;
  env.opt.watchdog = kNoWatchdog;
  env.cfg_out_limit_h = 0;
  start(env);
  env.apb_write(kRegLossTimeout, static_cast<uint32_t>(timeout));
  int_take(env);
  std::array<uint32_t, 32> loss_base = read_loss(env);
  SteeredClass x(env, output, timeout);
  x.hook();
  x.measure({in_a, in_c, in_d});

  // Start diagonal of the first match that sees the limit
  int start_diagonal = -1;
  for (int s = 0; s < kPorts && start_diagonal < 0; ++s) {
    if (wavefront_first(s, output, {m0, m1}) == m1 && wavefront_first(s + 1, output, {m0, m1}) == m1) {
      start_diagonal = s;
    }
  }

  stall_output(env, output);
  VoqCopy c0 = x.send(in_c, output, kAllPorts, false, 0, "c0");
  env.expect(x.run_until([&] { return x.delivery_of(in_c, c0.seq) != nullptr; }, 40 * kSc), "c0 was not granted");
  env.run(4 * kSc);
  VoqCopy c1 = x.place(in_c, m1, "c1");
  VoqCopy d0 = x.place(in_d, m0, "d0");
  VoqCopy a0 = x.place(in_a, m0, "a0");
  VoqCopy a1 = x.place_destroyed(in_a, m1, "a1");
  VoqCopy a2 = x.place(in_a, m1, "a2");
  VoqCopy a3 = x.place(in_a, m1, "a3");
  env.run(4 * kSc);
  x.print_voqs("queued with the egress stopped");

  // Timed limit write, then the three planned grants
  const size_t before = x.deliveries.size();
  env.out_limit_write(2u | (126u << 8), [&](int match) { return match % kPorts == start_diagonal; });
  const uint64_t raised = env.cycle();
  env.run(8 * kSc);
  std::vector<std::string> order;
  for (size_t k = before; k < x.deliveries.size(); ++k) {
    const VoqCopy& c = x.deliveries[k].copy;
    order.push_back(std::to_string(c.input) + "/" + std::to_string(c.seq) + "@" +
                    std::to_string(x.deliveries[k].granted));
  }
  std::string order_text;
  for (const std::string& s : order) order_text += " " + s;
  std::printf("  first match at start diagonal %d, grants after the limit:%s\n", start_diagonal,
              order_text.c_str());
  const bool planned = x.deliveries.size() == before + 3 && x.deliveries[before].copy.seq == c1.seq &&
                       x.deliveries[before].copy.input == in_c && x.deliveries[before + 1].copy.seq == a1.seq &&
                       x.deliveries[before + 1].copy.input == in_a && x.deliveries[before + 2].copy.input == in_d &&
                       x.deliveries[before + 2].copy.seq == d0.seq;
  env.expect(planned, "the grants after the limit write were not c1, a1* and d0");

  // a0 waits in order at its head with every slot held
  const uint64_t stall_start = env.cycle();
  env.run(2 * timeout);
  x.print_voqs("after two LOSS_TIMEOUT periods");
  env.expect(x.delivery_of(in_a, a0.seq) == nullptr && !x.voqs.at(m0, kHigh, output).empty() &&
                 x.voqs.at(m0, kHigh, output).front().input == in_a &&
                 x.voqs.at(m0, kHigh, output).front().seq == a0.seq,
             "a0 left its head while the credits were withheld");
  env.expect(env.loss_skips.empty(), "a loss skip while a0 waited at its head");

  // Credits back: a0 is matched and filed before the skip of a1
  release_output(env, output, 64);
  const uint64_t released = env.cycle();
  settle(env, x.tracker, 4 * timeout + 3000, 40 * timeout);
  env.sc_hook = nullptr;
  uint32_t status = int_take(env);
  std::vector<uint64_t> skips = x.skips();
  const Delivery* a0_in = x.delivery_of(in_a, a0.seq);
  std::printf("  c0 %d, c1 %d, a0 %d, a1* %d, a2 %d, a3 %d, d0 %d; limit raised at cycle %" PRIu64
              ", credits withheld from %" PRIu64 " to %" PRIu64 ", a0 granted at %" PRIu64 "\n",
              c0.seq, c1.seq, a0.seq, a1.seq, a2.seq, a3.seq, d0.seq, raised, stall_start, released,
              a0_in ? a0_in->granted : 0);
  env.expect(skips.size() == 1, std::to_string(skips.size()) + " loss skips, expected one");
  if (!skips.empty() && a0_in) {
    ClassLog::Due due = x.skip_due(in_a, a1.seq, skips[0]);
    x.print_due("A skips a1", due, skips[0]);
    env.expect(skips[0] > a0_in->end, "the skip came before a0 was filed");
    env.expect(skips[0] <= due.due, "the skip at cycle " + std::to_string(skips[0]) + " is past the bound " +
                                        std::to_string(due.due));
    const Delivery* token = x.delivery_of(in_a, a1.seq);
    env.expect(token && a0_in->granted >= token->end + loss_wait(timeout),
               "a0 was matched before A's loss timer could expire, so the stalled head was not reached");
  }
  x.expect_in_order(in_a, a1.seq, "pair A");
  x.check_end(status, loss_base, 1);
  write_off_lost(env, x.tracker);
  env.final_checks();
  env.check_counters();
}

}  // namespace tb
