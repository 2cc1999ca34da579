// ============================================================================
// jx_tb_test_limits.cpp : freed input slots and lowered output limits
// ============================================================================

#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "jx_tb_env.h"

namespace tb {

namespace {

constexpr int kGroupBroadcast = 4095;
constexpr int kGroupEmpty     = 4000;
constexpr int kGroupFirst     = 1;
constexpr int kGroupCount     = 32;
constexpr int kPrioHigh       = 7;  // class 0 under the reset map
constexpr int kPrioLow        = 0;  // class 1 under the reset map
constexpr int kAdmit          = -1;
constexpr int kBufferCells    = 128;

struct Counts {
  uint32_t admit_h = 0;
  uint32_t admit_l = 0;
  uint32_t drop_h = 0;
  uint32_t drop_l = 0;
  uint32_t drop_err = 0;
};

Counts read_counts(Env& env, int port) {
  Counts c;
  c.admit_h = env.apb_read(port_reg(port, kCntAdmitH));
  c.admit_l = env.apb_read(port_reg(port, kCntAdmitL));
  c.drop_h = env.apb_read(port_reg(port, kCntDropH));
  c.drop_l = env.apb_read(port_reg(port, kCntDropL));
  c.drop_err = env.apb_read(port_reg(port, kCntDropErr));
  return c;
}

Counts delta(const Counts& after, const Counts& before) {
  Counts d;
  d.admit_h = after.admit_h - before.admit_h;
  d.admit_l = after.admit_l - before.admit_l;
  d.drop_h = after.drop_h - before.drop_h;
  d.drop_l = after.drop_l - before.drop_l;
  d.drop_err = after.drop_err - before.drop_err;
  return d;
}

std::string counts_text(const Counts& c) {
  return "ADMIT_H " + std::to_string(c.admit_h) + ", ADMIT_L " + std::to_string(c.admit_l) + ", DROP_H " +
         std::to_string(c.drop_h) + ", DROP_L " + std::to_string(c.drop_l) + ", DROP_ERR " +
         std::to_string(c.drop_err);
}

bool decided(const Cell* cell) {
  return cell->state == CellState::kAdmitted || cell->state == CellState::kDropped ||
         cell->state == CellState::kDone || cell->state == CellState::kLost;
}

// One cell of a round, with the verdict the interface gives it
struct Step {
  int prio;
  Fault fault;
  bool empty_group;
  int expect;
};

struct Round {
  const char* what;
  uint32_t limit;
  std::vector<Step> steps;
  int held;  // cells held by the port once every verdict is in
};

Step good(int prio, int expect) { return {prio, Fault::kNone, false, expect}; }

// High and low cells in turn
std::vector<Step> fill_alternating(int cells) {
  std::vector<Step> steps;
  for (int k = 0; k < cells; ++k) steps.push_back(good((k & 1) ? kPrioLow : kPrioHigh, kAdmit));
  return steps;
}

}  // namespace

// ----------------------------------------------------------------------------
// Input-buffer slot of a dropped cell reused by the next cell
// ----------------------------------------------------------------------------
// Inputs 1 and 2 send one high-class broadcast cell per SC between them, so
// every copy decision takes a broadcast cell with the whole capacity and no
// cell of port 0 is read out (architecture section 6.2). Port 0 sends unicast
// cells at line rate, 8 beats and 4 idle cycles each. A dropped cell frees its
// slot at its last beat, and NO_SLOT is reported only when no slot is free at
// the first beat (interface section 4.3), so with 127 cells held a cell that
// is dropped for any reason leaves its slot to the cell right behind it.
// Each round expects every verdict and the counter changes of port 0, and
// the switch model checks them as well. The port empties between rounds.
void test_slot_reuse(Env& env) {
  const int target = 0;
  const int senders[2] = {1 % kPorts, 2 % kPorts};
  const uint32_t reset_limit = 128u | (128u << kLimitHighShift) | (128u << kLimitLowShift);
  env.set_group(kGroupBroadcast, kAllPorts);
  env.set_group(kGroupEmpty, 0);
  env.power_on_reset();
  env.configure();
  if (env.model_stored(target) < 0) {
    env.error("slot reuse check cannot run: the switch model is not linked");
    return;
  }

  // The largest congestion factor keeps the unicast cells of port 0 clear of
  // pruning while the broadcast copies back up at the outputs
  env.apb_write(kRegCtrl, 5u << 4);

  std::vector<Round> rounds;
  {
    Round r{"high limit 100", 128u | (100u << kLimitHighShift) | (128u << kLimitLowShift), {}, 128};
    for (int k = 0; k < 100; ++k) r.steps.push_back(good(kPrioHigh, kAdmit));
    for (int k = 0; k < 27; ++k) r.steps.push_back(good(kPrioLow, kAdmit));
    r.steps.push_back(good(kPrioHigh, kDropAdmit));
    r.steps.push_back(good(kPrioLow, kAdmit));
    for (int k = 0; k < 4; ++k) r.steps.push_back(good((k & 1) ? kPrioLow : kPrioHigh, kDropNoSlot));
    rounds.push_back(r);
  }
  {
    Round r{"port limit 127", 127u | (128u << kLimitHighShift) | (128u << kLimitLowShift),
            fill_alternating(kBufferCells - 1), kBufferCells - 1};
    for (int k = 0; k < 13; ++k) r.steps.push_back(good((k & 1) ? kPrioLow : kPrioHigh, kDropAdmit));
    rounds.push_back(r);
  }
  struct FaultRound {
    const char* what;
    Fault fault;
    bool empty_group;
    int reason;
  };
  const FaultRound faults[] = {
      {"header error", Fault::kCrc, false, kDropHeader},
      {"early tlast", Fault::kShort, false, kDropLength},
      {"tuser", Fault::kTuser, false, kDropTuser},
      {"empty group", Fault::kNone, true, kDropEmpty},
  };
  for (const FaultRound& f : faults) {
    Round r{f.what, reset_limit, fill_alternating(kBufferCells - 1), kBufferCells};
    r.steps.push_back({kPrioHigh, f.fault, f.empty_group, f.reason});
    r.steps.push_back(good(kPrioLow, kAdmit));
    r.steps.push_back(good(kPrioHigh, kDropNoSlot));
    rounds.push_back(r);
  }

  // Broadcast cells from the two senders in turn, and the read-outs of port 0
  bool blocking = false;
  int next_sender = 0;
  uint64_t readouts = 0;
  env.sc_hook = [&](const ScRecord& rec) {
    if ((rec.dec_valid >> target) & 1u) ++readouts;
    if (!blocking) return;
    env.send(env.new_cell(senders[next_sender], kPrioHigh, true, kGroupBroadcast));
    next_sender ^= 1;
  };

  int round_failures = 0;
  for (const Round& round : rounds) {
    env.apb_write(port_reg(target, kPortLimit), round.limit);
    const Counts before = read_counts(env, target);

    // A backlog of two cells per sender absorbs any SC without an arrival
    blocking = true;
    for (int s : senders) {
      for (int k = 0; k < 2; ++k) env.send(env.new_cell(s, kPrioHigh, true, kGroupBroadcast));
    }
    env.run(10 * kSlot);
    readouts = 0;

    // The cells of port 0 at line rate
    std::vector<Cell*> cells;
    Counts expected;
    int dest = 1 % kPorts;
    for (const Step& step : round.steps) {
      Cell* cell = step.empty_group ? env.new_cell(target, step.prio, true, kGroupEmpty)
                                    : env.new_cell(target, step.prio, false, dest, step.fault);
      dest = (dest + 1) % kPorts;
      cell->expect_drop = step.expect;
      const bool header_valid =
          step.expect == kDropAdmit || step.expect == kDropEmpty || step.expect == kDropGroupEcc;
      if (step.expect == kAdmit) {
        ++(cell->cls == 0 ? expected.admit_h : expected.admit_l);
      } else if (header_valid) {
        ++(cell->cls == 0 ? expected.drop_h : expected.drop_l);
      } else {
        ++expected.drop_err;
      }
      cells.push_back(cell);
      env.send(cell);
      env.run(kSlot);
    }
    env.run_until([&cells] { return std::all_of(cells.begin(), cells.end(), decided); }, 200 * kSlot,
                  "the verdicts of the cells of port 0");
    const uint64_t readouts_decided = readouts;
    const int held = env.model_stored(target);
    env.run(8);
    const Counts seen = delta(read_counts(env, target), before);

    // The last cells must have come at line rate, or the round did not test it
    int off_rate = 0;
    const size_t tail = std::min<size_t>(cells.size(), 20);
    for (size_t k = cells.size() - tail + 1; k < cells.size(); ++k) {
      if (cells[k]->accept_cycle - cells[k - 1]->accept_cycle != static_cast<uint64_t>(kSlot)) ++off_rate;
    }

    // Verdicts of the cells after the first 127
    std::string verdicts;
    for (size_t k = kBufferCells - 1; k < cells.size(); ++k) {
      const Cell* cell = cells[k];
      verdicts += cell->state == CellState::kDropped ? " drop" : " admit";
      verdicts += cell->cls == 0 ? "(H)" : "(L)";
    }
    std::printf("  %s: %zu cells, verdicts after the first %d:%s\n", round.what, cells.size(), kBufferCells - 1,
                verdicts.c_str());
    std::printf("    seen     %s, %d held, %" PRIu64 " read-outs of port %d\n", counts_text(seen).c_str(), held,
                readouts_decided, target);
    std::printf("    expected %s, %d held, 0 read-outs\n", counts_text(expected).c_str(), round.held);
    const bool counts_ok = seen.admit_h == expected.admit_h && seen.admit_l == expected.admit_l &&
                           seen.drop_h == expected.drop_h && seen.drop_l == expected.drop_l &&
                           seen.drop_err == expected.drop_err;
    env.expect(counts_ok, std::string(round.what) + ": counters of port 0 differ from the expected verdicts");
    env.expect(held == round.held, std::string(round.what) + ": the switch model holds " + std::to_string(held) +
                                       " cells of port 0, expected " + std::to_string(round.held));
    env.expect(readouts_decided == 0,
               std::string(round.what) + ": cells of port 0 were read out while the broadcast cells waited");
    env.expect(off_rate == 0, std::string(round.what) + ": " + std::to_string(off_rate) +
                                  " of the last cells did not start a slot after the one before");
    if (!counts_ok || held != round.held) ++round_failures;

    // Empty the switch before the next round
    blocking = false;
    env.drain(60000);
    env.expect(std::all_of(cells.begin(), cells.end(),
                           [](const Cell* c) { return c->state == CellState::kDone || c->state == CellState::kDropped; }),
               std::string(round.what) + ": admitted cells of port 0 not all delivered");
  }
  env.sc_hook = nullptr;
  env.apb_write(port_reg(target, kPortLimit), reset_limit);
  env.final_checks();
  env.check_counters();
  std::printf("  rounds with counts or held cells off the expected values: %d of %zu\n", round_failures,
              rounds.size());
}

// ----------------------------------------------------------------------------
// OUT_LIMIT lowered below what a class holds
// ----------------------------------------------------------------------------
// OUT_LIMIT may be written at any time (interface section 9.1), so a class can
// hold more shared output-buffer slots than its new limit. It then takes no
// shared slot until it has drained below the limit, and every cell still
// leaves once, in order. Output 0 is stopped with EG_CREDIT at 0 while it
// holds 30 low-class cells, the low limit is lowered to 5, more cells of both
// classes arrive, and the credits are loaded again. Random traffic follows
// with outputs stopped in turn and OUT_LIMIT written above and below the
// slots that each class holds. Every write is timed, so the match checks and
// the switch model take the new limits from the same match as the design.
void test_limit_lower(Env& env) {
  const int output = 0;
  const int credits = 8;
  const int first_low = 30;
  const int later_low = 10;
  const int later_high = 10;
  const uint32_t lowered = 0x057Eu;
  const uint32_t reset_limits = 126u | (126u << 8);
  const int writes = 12;
  const double load = 0.6;

  std::vector<int> groups;
  for (int g = kGroupFirst; g < kGroupFirst + kGroupCount; ++g) {
    uint32_t fanout = 0;
    while (fanout == 0) fanout = static_cast<uint32_t>(env.randint(0, static_cast<int>(kAllPorts)));
    env.set_group(g, fanout);
    groups.push_back(g);
  }
  env.opt.credit_load = credits;
  env.opt.allow_admission_drops = true;
  env.power_on_reset();
  env.configure();

  // Output 0 stopped with 30 low-class cells in its shared slots
  env.load_credits(output, 0, 0);
  std::vector<Cell*> stalled;
  auto send_to_output = [&](int count, int prio) {
    for (int k = 0; k < count; ++k) {
      Cell* cell = env.new_cell(static_cast<int>(stalled.size()) % kPorts, prio, false, output);
      cell->may_drop = false;
      stalled.push_back(cell);
      env.send(cell);
    }
  };
  send_to_output(first_low, kPrioLow);
  env.run_until([&] { return env.shared_held(output, 1) == first_low; }, 400 * kSlot,
                "30 low-class cells held at output 0");
  const int high_before = env.shared_held(output, 0);
  env.expect(env.tx(output, 0) + env.tx(output, 1) == 0, "output 0 sent a cell on no credit");

  // Low limit 5 under 30 held cells
  const uint64_t below_before = env.out_limit_below[1];
  env.out_limit_write(lowered);
  env.expect(env.out_limit_below[1] == below_before + 1, "the lowered low limit was not taken below the held cells");
  std::printf("  OUT_LIMIT 0x%04x in force from cycle %" PRIu64
              " with %d low-class and %d high-class shared slots held at output %d\n",
              lowered, env.out_limit_cycle, env.shared_held(output, 1), high_before, output);

  int low_most = 0;
  env.sc_hook = [&](const ScRecord&) { low_most = std::max(low_most, env.shared_held(output, 1)); };
  send_to_output(later_low, kPrioLow);
  send_to_output(later_high, kPrioHigh);
  env.run(150 * kSlot);
  env.sc_hook = nullptr;
  const int high_held = env.shared_held(output, 0);
  std::printf("  while stopped: most low-class shared slots held %d, high-class held %d\n", low_most, high_held);
  env.expect(low_most <= first_low, "the low class took shared slots above its lowered limit");
  env.expect(high_held == later_high, "the high class did not take its shared slots under its own limit");

  env.load_credits(output, credits, credits);
  env.drain(100000);
  int left = 0;
  for (const Cell* cell : stalled) left += cell->state == CellState::kDone ? 0 : 1;
  std::printf("  cells of the stopped output: %zu sent, %d not delivered\n", stalled.size(), left);
  env.expect(left == 0, std::to_string(left) + " cells of the stopped output were not delivered");

  // Random traffic, outputs stopped in turn, limits written above and below
  const double mean_fcn = (1.0 + (kPorts + 1) / 2.0) / 2.0;
  const double p_sc = load / mean_fcn / 2.0;
  bool traffic = true;
  env.opt.tready_prob = 0.6;
  env.sc_hook = [&](const ScRecord&) {
    if (!traffic) return;
    for (int i = 0; i < kPorts; ++i) {
      if (env.uniform() >= p_sc) continue;
      const int prio = env.randint(0, 7);
      if (env.uniform() < 0.5) {
        env.send(env.new_cell(i, prio, false, env.randint(0, kPorts - 1)));
      } else {
        env.send(env.new_cell(i, prio, true, groups[static_cast<size_t>(env.randint(0, kGroupCount - 1))]));
      }
    }
  };
  const uint64_t timed_before = env.out_limit_timed;
  const std::array<uint64_t, 2> below_start = env.out_limit_below;
  for (int w = 0; w < writes; ++w) {
    env.run(static_cast<uint64_t>(env.randint(100, 300)) * kSc);
    const int o = env.randint(0, kPorts - 1);
    env.hold_returns[static_cast<size_t>(o)] = !env.hold_returns[static_cast<size_t>(o)];

    uint32_t value = 0;
    for (int c = 0; c < 2; ++c) {
      int held = 0;
      for (int p = 0; p < kPorts; ++p) held = std::max(held, env.shared_held(p, c));
      const bool below = held > 0 && env.randint(0, 1) == 0;
      const int limit = below ? env.randint(0, held - 1) : env.randint(std::min(held + 1, 127), 127);
      value |= static_cast<uint32_t>(limit) << (8 * c);
    }
    env.out_limit_write(value);
  }
  traffic = false;
  env.sc_hook = nullptr;
  for (int p = 0; p < kPorts; ++p) env.hold_returns[static_cast<size_t>(p)] = false;
  env.out_limit_write(reset_limits);
  env.drain(400000);
  env.final_checks();
  env.check_counters();

  const uint64_t timed = env.out_limit_timed - timed_before;
  std::printf("  random phase: %" PRIu64 " timed OUT_LIMIT writes, below the held slots: %" PRIu64
              " high, %" PRIu64 " low; cells delivered %" PRIu64 ", ingress drops %" PRIu64 "\n",
              timed, env.out_limit_below[0] - below_start[0], env.out_limit_below[1] - below_start[1],
              env.cells_delivered, env.drops_seen);
  env.expect(timed == static_cast<uint64_t>(writes) + 1, "timed OUT_LIMIT writes not all taken by the checks");
  env.expect(env.out_limit_below[0] > below_start[0], "no high-class limit written below the held slots");
  env.expect(env.out_limit_below[1] > below_start[1], "no low-class limit written below the held slots");
  env.expect(env.cells_delivered >= per_port(2000), "only " + std::to_string(env.cells_delivered) +
                                                         " cells delivered in the random phase");
}

}  // namespace tb
