// ============================================================================
// jx_tb_test_starve.cpp : oldest copy held off the reserved slot
// ============================================================================

#include <algorithm>
#include <cinttypes>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "jx_tb_env.h"
#include "jx_tb_loss.h"

namespace tb {

namespace {

constexpr int kPrioHigh = 7;
constexpr int kPrioLow = 0;
constexpr int kHigh = 0;
constexpr int kLow = 1;
constexpr int kOutput = 3;

// Cells of the fault report: E2 and the stream of input 3, and D0 of input 2
constexpr int kSender = 3;
constexpr int kWaiter = 2;
constexpr int kFirstBuffer = 2;
constexpr int kSenderBuffer = 3;
constexpr int kWaiterBuffer = 0;

// Downstream of output 3
constexpr int kLoader = 1;
constexpr int kOwed = 9;
constexpr int kCredits = 64;
constexpr int kReturnMax = 40;

constexpr uint32_t kTimeout = 400;
constexpr uint32_t kOutLimit = 0x7E00;
constexpr int kQueued = 5;
constexpr int kPeriod = 4;
constexpr uint64_t kSendCycles = 40000;

// Records from a send in the SC hook to the record that shows its decision
constexpr int kDecisionLag = 4;
constexpr int kAhead = kDecisionLag - 1;

// ----------------------------------------------------------------------------
// Bound of the waiting copy
// ----------------------------------------------------------------------------
// With credits on hand downstream, a reserved slot granted in M_g is
// delivered in SC g+1, requested by the egress in g+2, read and freed in
// g+3, so M_(g+4) has it again.
constexpr int kTurnaround = 4;

// The reserve pick passes over an eligible head for at most P - 1 grants to
// other buffers. Each of them comes within P SCs of a free slot and holds
// the slot for the turn-around, and the head itself is granted within P
// SCs once it is the pick.
constexpr int kGrantScs = (kPorts - 1) * (kTurnaround + kPorts - 1) + (kPorts - 1);

// First beat in the third SC after the grant, counted to the end of that SC,
// and one slot of margin
constexpr int kBeatScs = 4;
constexpr uint64_t kMargin = kSlot;
constexpr uint64_t kBound = static_cast<uint64_t>(kGrantScs + kBeatScs) * kSc + kMargin;

// ----------------------------------------------------------------------------
// Scenario
// ----------------------------------------------------------------------------
struct Planned {
  int input = 0;
  int cls = 0;
  int output = 0;
  int buffer = -1;  // aimed buffer, -1 for a filler
  int ptr = -1;
  int64_t decision = 0;
  Cell* cell = nullptr;
  bool written = false;
};

struct Grant {
  int64_t sc = 0;
  int buffer = 0;
  VoqCopy head;
  int kind = 0;
};

enum class Stage { kFirst, kFirstGrant, kOldest, kOldestCopy, kStream, kStopped };

const char* stage_name(Stage stage) {
  switch (stage) {
    case Stage::kFirst: return "aiming E2";
    case Stage::kFirstGrant: return "waiting for the grant of E2";
    case Stage::kOldest: return "aiming D0";
    case Stage::kOldestCopy: return "waiting for the copy of D0";
    case Stage::kStream: return "sending the stream of input 3";
    case Stage::kStopped: return "stopped";
  }
  return "";
}

struct Starve {
  Env& env;
  Tracker tracker;
  VoqTracker voqs;
  Stage stage = Stage::kFirst;

  // SC count of the present record, unwrapped
  int64_t sc = -1;
  int last_count = 0;

  // Cells by the decision that must take them, and the aimed target
  std::map<int64_t, std::vector<Planned>> plan;
  std::map<int64_t, std::vector<Planned>> decided;
  int64_t target_decision = -1;
  int target_input = -1;
  int target_buffer = -1;

  std::vector<Planned> sender;  // E2 first, then the stream
  Planned oldest;
  int stream_written = 0;
  int fillers = 0;

  // Credit release, first free slot and the grants of output 3, high class
  bool released = false;
  int64_t free_sc = -1;
  uint64_t free_cycle = 0;
  uint64_t stop_cycle = 0;
  std::vector<Grant> grants;

  explicit Starve(Env& e) : env(e) {}

  void hook() {
    voqs.on_grant = [this](int m, const VoqCopy& head, const ScRecord&) {
      if (head.output != kOutput || head.cls != kHigh) return;
      grants.push_back({sc - 1, m, head, env.grant_kind[static_cast<size_t>(m)]});
      if (stage == Stage::kFirstGrant && head.input == kSender) stage = Stage::kOldest;
    };
    env.sc_hook = [this](const ScRecord& rec) { on_sc(rec); };
  }

  bool done() const { return stage == Stage::kStopped && target_decision < 0; }

  void on_sc(const ScRecord& rec) {
    sc = sc < 0 ? rec.count : sc + ((rec.count - last_count) & 0xFFFF);
    last_count = rec.count;
    check_decision(rec);
    check_copies(rec);
    voqs.on_sc(rec);
    credit_release(rec);
    steer(rec);
  }

  // Record of SC s holds D_(s-1)
  void check_decision(const ScRecord& rec) {
    auto it = plan.find(sc - 1);
    if (it == plan.end()) return;
    for (Planned& p : it->second) {
      const int queue = p.cls * kPorts;
      if (!((rec.dec_valid >> p.input) & 1u) || rec.dec_queue[p.input] != queue) {
        throw TestFail("the cell of input " + std::to_string(p.input) + " planned for decision D" +
                       std::to_string(p.decision) + " was not decided there, so the aim is lost");
      }
      if (p.buffer >= 0 && rec.dec_ptr != p.ptr) {
        throw TestFail("decision D" + std::to_string(p.decision) + " has allocation pointer " +
                       std::to_string(rec.dec_ptr) + ", planned " + std::to_string(p.ptr));
      }
    }
    decided[sc - 1] = it->second;
    plan.erase(it);
  }

  // Record of SC s holds the copies of D_(s-2)
  void check_copies(const ScRecord& rec) {
    auto it = decided.find(sc - 2);
    if (it == decided.end()) return;
    for (Planned& p : it->second) {
      for (int m = 0; m < kPorts; ++m) {
        if (!((rec.cp_valid >> m) & 1u) || rec.cp_input[m] != p.input || rec.cp_output[m] != p.output) continue;
        p.written = true;
        if (p.buffer >= 0 && m != p.buffer) {
          throw TestFail("the copy of input " + std::to_string(p.input) + " number " + std::to_string(rec.cp_seq[m]) +
                         " went to middle buffer " + std::to_string(m) + ", aimed at " + std::to_string(p.buffer));
        }
      }
      if (!p.written) {
        throw TestFail("the copy of input " + std::to_string(p.input) + " decided in D" + std::to_string(p.decision) +
                       " was not written in SC " + std::to_string(sc));
      }
      if (p.input == kSender && p.output == kOutput) {
        for (Planned& s : sender) {
          if (s.cell == p.cell) s.written = true;
        }
        if (p.buffer == kSenderBuffer) ++stream_written;
      }
      if (p.cell == oldest.cell) {
        oldest.written = true;
        if (stage == Stage::kOldestCopy) stage = Stage::kStream;
      }
    }
    decided.erase(it);
  }

  // One credit in phase 1 of SC h-2 and eight in the cycles after it, from
  // the returns downstream still owes. The hook runs at the edge that ends
  // phase 0, so a return released here is driven in phase 1.
  void credit_release(const ScRecord& rec) {
    if (sc == free_sc) free_cycle = rec.cycle;
    if (released || stage < Stage::kStream || !oldest.written || stream_written < kQueued) return;
    if (sc % kPeriod != kPeriod - 2) return;
    const size_t flag = static_cast<size_t>(kWaiterBuffer * kQueues + kHigh * kPorts + kOutput);
    env.expect(rec.reserve_ok[flag] != 0, "D0 is not flagged in order at the head of its VOQ in SC " +
                                              std::to_string(sc));
    env.expect(env.tx(kOutput, kHigh) == static_cast<uint64_t>(kOwed),
               "a high-class cell left output " + std::to_string(kOutput) + " before the credit return");
    return_credits(env, kOutput);
    released = true;
    free_sc = sc + 2;
  }

  // Selector model after D_(s+2): the model of the records holds D_s, and
  // the cells already sent are decided in D_(s+1) and D_(s+2)
  jx::SelectorModel project() const {
    jx::SelectorModel model = env.selector_model();
    for (int64_t n = sc + 1; n < sc + kAhead; ++n) {
      auto it = plan.find(n);
      if (it != plan.end()) {
        for (const Planned& p : it->second) model.enqueue(p.input, p.cls, 1);
      }
      model.decide(env.cfg_age_enable, env.cfg_hold_limit);
    }
    return model;
  }

  Planned send(int input, int cls, int output, int buffer, int ptr) {
    if (env.queued(input) != 0 || env.wire_cell(input) != nullptr) {
      throw TestFail("input " + std::to_string(input) + " is still sending when its next cell is due");
    }
    Planned p;
    p.input = input;
    p.cls = cls;
    p.output = output;
    p.buffer = buffer;
    p.ptr = ptr;
    p.decision = sc + kAhead;
    p.cell = tracker.send(env, env.new_cell(input, cls == kHigh ? kPrioHigh : kPrioLow, false, output));
    plan[p.decision].push_back(p);
    return p;
  }

  // Input i sends a low-class filler to output i. The fillers bring the
  // pointer to the target buffer three decisions later, past one extra step.
  void aim(int input, int buffer) {
    const jx::SelectorModel base = project();
    std::vector<int> inputs;
    for (int i = 0; i < kPorts; ++i) {
      if (i != kSender && i != kOutput) inputs.push_back(i);
    }
    int count = -1;
    for (int f = 0; f <= static_cast<int>(inputs.size()) && count < 0; ++f) {
      jx::SelectorModel model = base;
      for (int k = 0; k < f; ++k) model.enqueue(inputs[static_cast<size_t>(k)], kLow, 1);
      for (int d = 0; d < kAhead; ++d) model.decide(env.cfg_age_enable, env.cfg_hold_limit);
      if (model.alloc_ptr() == buffer) count = f;
    }
    if (count < 0) throw TestFail("no filler count brings the pointer to buffer " + std::to_string(buffer));
    for (int k = 0; k < count; ++k) {
      const int i = inputs[static_cast<size_t>(k)];
      send(i, kLow, i, -1, -1);
    }
    fillers += count;
    target_decision = sc + 2 * kAhead;
    target_input = input;
    target_buffer = buffer;
  }

  void steer(const ScRecord& rec) {
    if (target_decision == sc + kAhead) {
      const int ptr = project().alloc_ptr();
      if (ptr != target_buffer) {
        throw TestFail("the pointer of decision D" + std::to_string(target_decision) + " is " + std::to_string(ptr) +
                       ", aimed at buffer " + std::to_string(target_buffer));
      }
      const Planned p = send(target_input, kHigh, kOutput, target_buffer, ptr);
      target_decision = -1;
      if (stage == Stage::kFirst) {
        sender.push_back(p);
        stage = Stage::kFirstGrant;
      } else if (stage == Stage::kOldest) {
        oldest = p;
        stage = Stage::kOldestCopy;
      } else {
        sender.push_back(p);
      }
      return;
    }
    if (target_decision >= 0) return;
    if (stage == Stage::kFirst) {
      aim(kSender, kFirstBuffer);
    } else if (stage == Stage::kOldest) {
      aim(kWaiter, kWaiterBuffer);
    } else if (stage == Stage::kStream) {
      if (free_cycle != 0 && rec.cycle >= free_cycle + kSendCycles) {
        stage = Stage::kStopped;
        stop_cycle = rec.cycle;
        return;
      }
      aim(kSender, kSenderBuffer);
    }
  }
};

}  // namespace

// ----------------------------------------------------------------------------
// Reserved slot taken from the oldest copy by a younger input
// ----------------------------------------------------------------------------
// The fault report, at 4 ports after a core reset with 64 credits of each
// class on every output and a LOSS_TIMEOUT of 400. OUT_LIMIT is 0x7E00, so
// the high class of output 3 has its reserved slot only, and output 3 has no
// high-class credit downstream. E2 of input 3 takes that slot and waits in
// the output buffer. D0 of input 2 is written into middle buffer 0 and waits
// at its VOQ head in order. Input 3 then sends a cell every fourth SC, each
// decided with the allocation pointer at buffer 3, with low-class fillers of
// inputs 0 to 2 in the SCs between to bring the pointer back. Downstream
// returns one credit in phase 1 of SC h-2 (h a multiple of 4) so that the
// slot is first free for M_h, eight more in the cycles after it, and each
// later credit within 40 cycles of the cell's last beat. The turn-around of
// the slot is then four SCs, so it is free only for matches that start at
// diagonal 0, which visit buffer 3 first for output 3 and buffer 0 last.
// D0 must leave within the bound of the reserve pick, while input 3 keeps
// sending for 40,000 cycles from the first free slot.
void test_reserve_starve(Env& env) {
  if (kPorts != 4) throw TestFail("reserve_starve aims copies at the buffers of the 4-port build");
#ifndef JX_HAVE_SEL_MODEL
  throw TestFail("reserve_starve aims copies with the selector model, which is not linked");
#else
  env.opt.credit_load = kCredits;
  env.opt.credit_delay_max = kReturnMax;
  start(env);
  env.apb_write(kRegLossTimeout, kTimeout);

  // Nine cells whose credits downstream keeps
  Starve x(env);
  hold_credits(env, kOutput);
  for (int k = 0; k < kOwed; ++k) x.tracker.send(env, env.new_cell(kLoader, kPrioHigh, false, kOutput));
  env.run_until([&env] { return env.outstanding() == 0; }, 20000, "the cells whose credits downstream keeps");
  env.run(4 * kSlot);

  // No shared slot for the high class, and no high-class credit at output 3
  env.apb_write(kRegOutLimit, kOutLimit);
  env.load_credits(kOutput, 0, kCredits);
  env.run(4 * kSlot);

  // Aim, release and stream
  x.hook();
  const uint64_t limit = env.cycle() + kSendCycles + 40000;
  while (!x.done()) {
    if (env.cycle() > limit) throw TestFail(std::string("the scenario stopped while ") + stage_name(x.stage));
    env.run(kSc);
  }
  env.drain(40000);
  env.sc_hook = nullptr;

  // Placement
  const Planned& first = x.sender.front();
  const Cell* d0 = x.oldest.cell;
  std::printf("  E2 (cell %d/%u) in buffer %d, D0 (cell %d/%u) in buffer %d, %zu more cells of input %d in "
              "buffer %d, %d fillers\n",
              kSender, first.cell->serial, first.buffer, kWaiter, d0->serial, x.oldest.buffer, x.sender.size() - 1,
              kSender, kSenderBuffer, x.fillers);

  // First free slot and the grants while D0 waits
  const Grant* d0_grant = nullptr;
  for (const Grant& g : x.grants) {
    if (g.head.input == kWaiter && !d0_grant) d0_grant = &g;
    env.expect(g.kind == 2, "grant of output " + std::to_string(kOutput) + " in M_" + std::to_string(g.sc) +
                                " took a shared slot, but OUT_LIMIT gives the high class none");
  }
  const int64_t h = x.free_sc;
  const int64_t d0_sc = d0_grant ? d0_grant->sc : -1;
  const int64_t window_end = d0_grant ? std::min(d0_sc, h + kGrantScs) : h + kGrantScs;
  const Grant* first_free = nullptr;
  int64_t previous = -1;
  int passed = 0;
  std::set<int> passed_buffers;
  std::set<int64_t> passed_phases;
  for (const Grant& g : x.grants) {
    if (g.sc < h) continue;
    if (!first_free) {
      first_free = &g;
      env.expect(g.sc == h, "the reserved slot was first granted in M_" + std::to_string(g.sc) +
                                " after the credit return, expected M_" + std::to_string(h));
    } else if (g.sc <= window_end) {
      env.expect(g.sc - previous == kTurnaround,
                 "the reserved slot was granted in M_" + std::to_string(g.sc) + " after M_" + std::to_string(previous) +
                     ", a turn-around other than the " + std::to_string(kTurnaround) + " SCs of the bound");
    }
    previous = g.sc;
    if (&g == d0_grant) break;
    ++passed;
    passed_buffers.insert(g.buffer);
    passed_phases.insert(g.sc % kPeriod);
  }
  for (const Grant& g : x.grants) {
    env.expect(g.sc >= h || g.head.input != kSender || g.head.seq == 0,
               "a copy of input 3 took the reserved slot in M_" + std::to_string(g.sc) + " before the credit return");
  }
  std::string buffers;
  for (int m : passed_buffers) buffers += " " + std::to_string(m);
  std::string phases;
  for (int64_t p : passed_phases) phases += " " + std::to_string(p);
  std::printf("  credit returned in SC %" PRId64 ", slot first free for M_%" PRId64 " (cycle %" PRIu64
              "), E2 first beat at cycle %" PRIu64 "\n",
              h - 2, h, x.free_cycle, first.cell->first_beat[kOutput]);
  std::printf("  reserved grants of output %d before D0: %d, from buffers%s, in SCs%s modulo %d\n", kOutput, passed,
              buffers.c_str(), phases.c_str(), kPeriod);

  // D0 within the bound
  const uint64_t due = x.free_cycle + kBound;
  const bool d0_out = (d0->delivered >> kOutput) & 1u;
  const Planned& last = x.sender.back();
  if (d0_out) {
    std::printf("  D0 granted in M_%" PRId64 " (%+" PRId64 " SCs), first beat at cycle %" PRIu64 " (+%" PRIu64
                " after the first free slot), due by cycle %" PRIu64 " (+%" PRIu64 ")\n",
                d0_sc, d0_sc - h, d0->first_beat[kOutput], d0->first_beat[kOutput] - x.free_cycle, due, kBound);
    if (((last.cell->delivered >> kOutput) & 1u) && d0->first_beat[kOutput] > last.cell->first_beat[kOutput]) {
      std::printf("  D0 left %" PRIu64 " cycles after the last cell of input %d\n",
                  d0->first_beat[kOutput] - last.cell->first_beat[kOutput], kSender);
    }
  }
  env.expect(d0_out && d0->first_beat[kOutput] <= due,
             "D0 " + std::string(d0_out ? "left at cycle " + std::to_string(d0->first_beat[kOutput]) : "never left") +
                 ", bound " + std::to_string(kBound) + " cycles after the slot came free in cycle " +
                 std::to_string(x.free_cycle) + " (by cycle " + std::to_string(due) + ")");
  env.expect(d0_grant == nullptr || d0_sc <= h + kGrantScs,
             "D0 granted in M_" + std::to_string(d0_sc) + ", past M_" + std::to_string(h + kGrantScs));

  // Input 3 kept sending, and every copy left once and in order
  env.expect(x.stop_cycle >= x.free_cycle + kSendCycles, "input 3 stopped before " + std::to_string(kSendCycles) +
                                                             " cycles from the first free slot");
  uint64_t before = 0;
  int out = 0;
  int after_d0 = 0;
  int after_d0_out = 0;
  for (size_t k = 0; k < x.sender.size(); ++k) {
    const Planned& p = x.sender[k];
    const bool sent = (p.cell->delivered >> kOutput) & 1u;
    env.expect(p.written, "cell " + std::to_string(k) + " of input 3 was never written");
    env.expect(sent, "cell " + std::to_string(k) + " of input 3, " + cell_name(p.cell) + ", did not leave output 3");
    env.expect(!sent || p.cell->first_beat[kOutput] > before,
               "cell " + std::to_string(k) + " of input 3 left out of order");
    if (sent) before = p.cell->first_beat[kOutput];
    out += sent ? 1 : 0;
    if (d0_grant && p.decision > d0_sc) {
      ++after_d0;
      after_d0_out += sent ? 1 : 0;
    }
  }
  std::printf("  input %d: %zu cells to output %d, %d out in order, %d decided after the grant of D0 and %d of them "
              "out; sending stopped at cycle %" PRIu64 "\n",
              kSender, x.sender.size(), kOutput, out, after_d0, after_d0_out, x.stop_cycle);
  env.expect(after_d0 == after_d0_out, "a cell of input 3 decided after the grant of D0 did not leave");
  env.final_checks();
  env.check_counters();
#endif
}

}  // namespace tb
