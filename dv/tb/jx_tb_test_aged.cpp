// ============================================================================
// jx_tb_test_aged.cpp : aged low-class heads and the order hold
// ============================================================================

#include <algorithm>
#include <array>
#include <chrono>
#include <cinttypes>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "jx_tb_env.h"
#include "jx_tb_loss.h"

#ifndef JX_EPOCH_W
#define JX_EPOCH_W 17
#endif

namespace tb {

namespace {

constexpr int kPrioHigh = 7;
constexpr int kPrioLow = 0;
constexpr int kHigh = 0;
constexpr int kLow = 1;

// Epochs of the build, and the aged and hold ages (JX_AGED_AGE, JX_HOLD_AGE)
constexpr int kEpochW = JX_EPOCH_W;
constexpr uint32_t kEpoch = 1u << kEpochW;
constexpr int kAgeMax = 15;
constexpr int kAgedAge = 2;
constexpr int kHoldAge = 12;

// Both tests are sized for the short-epoch build at 4 ports
void require_short_epoch() {
  if (kPorts != 4 || kEpochW != 8) {
    throw TestFail("this test needs the short-epoch build (4 ports, JX_EPOCH_W = 8), not " + std::to_string(kPorts) +
                   " ports with JX_EPOCH_W = " + std::to_string(kEpochW));
  }
}

// Group g holds the outputs of bitmap g, so a multicast cell names its fanout
void fanout_groups(Env& env) {
  for (uint32_t g = 1; g <= kAllPorts; ++g) env.set_group(static_cast<int>(g), g);
}

int mod_ports(int v) { return ((v % kPorts) + kPorts) % kPorts; }

uint64_t seconds_since(const std::chrono::steady_clock::time_point& start) {
  return static_cast<uint64_t>(
      std::chrono::duration_cast<std::chrono::seconds>(std::chrono::steady_clock::now() - start).count());
}

// ----------------------------------------------------------------------------
// Class SCs and epoch ages of one (output, class)
// ----------------------------------------------------------------------------
// A class SC is an SC whose record carries a copy of the class for the
// output. The age of a copy is the number of epoch starts, class counts with
// the low JX_EPOCH_W bits zero, after the count of its write SC
// (architecture 8.2), saturated at 15.
struct ClassClock {
  const int output;
  const int cls;
  uint32_t count = 0;
  std::map<std::pair<int, int>, uint32_t> written;  // (input, number) to the count of its write SC
  std::vector<uint64_t> tick_cycles;                // record cycle of every epoch start

  ClassClock(int o, int c) : output(o), cls(c) {}

  void on_sc(const ScRecord& rec) {
    bool step = false;
    for (int m = 0; m < kPorts; ++m) {
      step = step || (((rec.cp_valid >> m) & 1u) && rec.cp_output[m] == output && rec.cp_class[m] == cls);
    }
    if (!step) return;
    ++count;
    if (count % kEpoch == 0) tick_cycles.push_back(rec.cycle);
    for (int m = 0; m < kPorts; ++m) {
      if (((rec.cp_valid >> m) & 1u) && rec.cp_output[m] == output && rec.cp_class[m] == cls) {
        written[{rec.cp_input[m], rec.cp_seq[m]}] = count;
      }
    }
  }

  static int age_between(uint32_t from, uint32_t to) {
    return static_cast<int>(std::min<uint32_t>(kAgeMax, to / kEpoch - from / kEpoch));
  }

  int age(const VoqCopy& copy) const {
    auto it = written.find({copy.input, copy.seq});
    return it == written.end() ? 0 : age_between(it->second, count);
  }
};

// ----------------------------------------------------------------------------
// Copies aimed at middle buffers
// ----------------------------------------------------------------------------
// A cell sent from the SC hook of record k is decided in record k + lag,
// with a lag per input and slot half measured by probes. The selector model
// after record k makes the decision of record k + 2 first, so the decision of
// a later record is found by stepping a copy of the model with every cell in
// flight enqueued at its own decision. A decision's copies are written in
// the next record, copy t of a cell into the ranked buffer of its offset
// plus t (architecture 6.5).
struct Flight {
  Cell* cell = nullptr;
  int input = 0;
  int cls = 0;
  int fcn = 0;
  int64_t sent = 0;
  int64_t decide = -1;
  std::map<int, int> want;  // output to the buffer its copy must take
  bool probe = false;
  bool decided = false;
  std::string what;
};

struct Aimer {
  Env& env;
  int64_t tick = 0;
  bool second = false;
  std::array<std::array<int, 2>, 32> lag;
  std::array<int64_t, 32> last_send;
  std::deque<Flight> flights;
  std::vector<std::string> misses;
  uint64_t aimed = 0;
  std::function<void(const Flight&, int, int, const ScRecord&)> on_copy;
  std::function<void()> planner;  // sends of the hook, after the record is taken

  explicit Aimer(Env& e) : env(e) {
    for (auto& l : lag) l = {-1, -1};
    last_send.fill(-100);
  }

  bool free(int input) const {
    return tick - last_send[static_cast<size_t>(input)] >= 2 && env.queued(input) == 0 &&
           env.wire_cell(input) == nullptr;
  }

  int lag_now(int input) const { return lag[static_cast<size_t>(input)][second ? 1 : 0]; }

  void miss(const std::string& text) {
    if (misses.size() < 20) misses.push_back("record " + std::to_string(tick) + ": " + text);
    if (misses.size() == 20) misses.push_back("...");
  }

  void on_record(const ScRecord& rec) {
    ++tick;
    second = rec.second;

    // Decisions of this record
    for (int i = 0; i < kPorts; ++i) {
      if (!((rec.dec_valid >> i) & 1u)) continue;
      Flight* f = nullptr;
      for (Flight& g : flights) {
        if (g.input == i && !g.decided && g.cell->state != CellState::kDropped) {
          f = &g;
          break;
        }
      }
      if (!f) continue;
      f->decided = true;
      if (f->probe) {
        int& known = lag[static_cast<size_t>(i)][f->decide];
        int seen = static_cast<int>(tick - f->sent);
        known = known < 0 ? seen : std::min(known, seen);
        continue;
      }
      if (f->decide != tick) {
        miss(f->what + " decided in record " + std::to_string(tick) + ", planned " + std::to_string(f->decide));
      }
      f->decide = tick;
    }

    // Copies of the decisions of the previous record
    for (Flight& f : flights) {
      if (!f.decided || f.probe || f.decide != tick - 1) continue;
      for (int m = 0; m < kPorts; ++m) {
        if (!((rec.cp_valid >> m) & 1u) || rec.cp_input[m] != f.input) continue;
        auto it = f.want.find(rec.cp_output[m]);
        if (it != f.want.end()) {
          ++aimed;
          if (it->second != m) {
            miss(f.what + " copy for output " + std::to_string(rec.cp_output[m]) + " went to buffer " +
                 std::to_string(m) + ", aimed at " + std::to_string(it->second));
          }
        }
        if (on_copy) on_copy(f, rec.cp_output[m], m, rec);
      }
    }
    while (!flights.empty()) {
      const Flight& f = flights.front();
      bool dropped = f.cell->state == CellState::kDropped;
      bool done = f.decided && (f.probe || f.decide < tick);
      if (!dropped && !done) break;
      flights.pop_front();
    }
    if (planner) planner();
  }

  // Decision shown in a record, from the model and the cells in flight, with
  // one more cell that would be sent now
  bool predict(int64_t record, jx::SelDecision& out, const Flight* extra = nullptr) const {
#ifdef JX_HAVE_SEL_MODEL
    if (!env.have_selector_prediction() || record < tick + 2) return false;
    jx::SelectorModel model = env.selector_model();
    for (int64_t r = tick + 2; r <= record; ++r) {
      for (const Flight& f : flights) {
        if (f.probe || f.decided || f.decide != r || f.cell->sel_cycle != 0) continue;
        if (f.cell->state == CellState::kDropped) continue;
        model.enqueue(f.input, f.cls, f.fcn);
      }
      if (extra && extra->decide == r) model.enqueue(extra->input, extra->cls, extra->fcn);
      out = model.decide(env.cfg_age_enable, env.cfg_hold_limit);
    }
    return true;
#else
    (void)record;
    (void)out;
    (void)extra;
    return false;
#endif
  }

  // Allocation pointer at the decision of a record, -1 if not known
  int pointer_at(int64_t record) const {
    jx::SelDecision dec;
    return predict(record, dec) ? dec.ptr : -1;
  }

  Flight plan(int input, int prio, uint32_t fanout, const std::string& what) const {
    Flight f;
    f.input = input;
    f.cls = env.class_of(input, prio);
    f.fcn = popcount(fanout);
    f.sent = tick;
    f.decide = tick + lag_now(input);
    f.what = what;
    return f;
  }

  Cell* send(Flight f, int prio, uint32_t fanout) {
    const bool mcast = popcount(fanout) > 1;
    f.cell = env.new_cell(f.input, prio, mcast, mcast ? static_cast<int>(fanout) : __builtin_ctz(fanout));
    env.send(f.cell);
    last_send[static_cast<size_t>(f.input)] = tick;
    flights.push_back(f);
    return f.cell;
  }

  // Probes of every input in both slot halves, one at a time, each sent
  // from the hook of a record of its half
  void measure(const std::vector<int>& inputs, int output, int prio) {
    for (int i : inputs) {
      for (int k = 0; k < 4; ++k) {
        const bool half = (k % 2) != 0;
        const uint64_t limit = env.cycle() + 400 * kSc;
        bool out = false;
        planner = [&]() {
          if (out || second != half || !free(i) || !flights.empty()) return;
          Flight f = plan(i, prio, 1u << output, "probe");
          f.probe = true;
          f.decide = half ? 1 : 0;
          send(f, prio, 1u << output);
          out = true;
        };
        while (!out || !flights.empty()) {
          if (env.cycle() > limit) throw TestFail("probe of input " + std::to_string(i) + " was not decided");
          env.run(1);
        }
        planner = nullptr;
      }
      if (lag[static_cast<size_t>(i)][0] < 2 || lag[static_cast<size_t>(i)][1] < 2) {
        throw TestFail("no decision lag measured for input " + std::to_string(i));
      }
    }
  }
};

// Copies of a class for an output per middle buffer, from a VOQ tracker
int queued(VoqTracker& voqs, int mid, int cls, int output) {
  return static_cast<int>(voqs.at(mid, cls, output).size());
}

// ----------------------------------------------------------------------------
// Test 1: two lossy pairs and the order hold
// ----------------------------------------------------------------------------
// Output 3, high class, OUT_LIMIT.high at 0 and LOSS_TIMEOUT at 0xFFFF.
// Pairs B (input 1) and A (input 0) each lose one copy to a destroyed
// descriptor. With the output stopped and a plug of input 2 in the reserved
// slot, the copies are queued as
//   buffer Z: b0 b1* a0    buffer Y: b2 a1*    buffer X: a2
// in the write order b0 b1* b2 a0 a1* a2. When the output runs, b0, the token
// b1* and a0 pass the reserved slot and leave b2 and a2 ahead at their heads.
// B waits from its token on, and A counts its loss only when b2 has left
// after B's skip, so a2 stays queued for two loss timers. Input 2 sends one
// cell every 4 SCs into the buffers other than X and Y, which is the rate of
// the reserved slot, and input 3 moves the allocation pointer where needed
// with copies for the other outputs. A queued copy reaches epoch age 12
// during A's wait, from then on the output is pruned from input 2's cells,
// and no queued copy of the class passes age 13. Both numbers are skipped
// within the rule of interface 6.2, each pair's other copies leave once and
// in order, and input 2 is admitted again once the old heads have left.
constexpr int kHoldOutput = 3;
constexpr int kInA = 0;
constexpr int kInB = 1;
constexpr int kInC = 2;
constexpr int kInK = 3;
constexpr uint32_t kHoldTimeout = 0xFFFF;
constexpr int kCPeriod = 4;
constexpr int kReleaseCredits = 64;

struct HoldCase {
  Env& env;
  VoqTracker voqs;
  ClassLog log;
  ClassClock clock;
  Aimer aim;
  Tracker tracker;
  std::vector<Cell*> c_cells;

  // Buffers of the case
  int mid_x = 2;
  int mid_y = 1;
  int mid_z = 0;

  // Flow of input 2 and its pointer moves
  int64_t next_c = 0;
  uint64_t k_moves = 0;
  uint64_t c_waits = 0;

  // Order hold as the queued heads give it
  std::vector<uint64_t> rec_cycle;
  std::vector<uint8_t> hold_on;
  int max_age = 0;
  std::string max_age_copy;
  int64_t hold_first = -1;
  int64_t hold_last = -1;

  explicit HoldCase(Env& e)
      : env(e), log(kHoldOutput, kHigh, kHoldTimeout), clock(kHoldOutput, kHigh), aim(e) {}

  bool allowed(int mid) const { return mid != mid_x && mid != mid_y; }

  void hook() {
    voqs.on_grant = [this](int, const VoqCopy& head, const ScRecord& rec) { log.on_grant(head, rec); };
    env.sc_hook = [this](const ScRecord& rec) {
      voqs.on_sc(rec);
      log.on_sc(rec, voqs);
      clock.on_sc(rec);
      watch(rec);
      aim.on_record(rec);
    };
  }

  // Ages of the queued copies and the heads that hold the class
  void watch(const ScRecord& rec) {
    bool hold = false;
    for (int m = 0; m < kPorts; ++m) {
      const auto& q = voqs.at(m, kHigh, kHoldOutput);
      for (size_t k = 0; k < q.size(); ++k) {
        int age = clock.age(q[k]);
        if (age > max_age) {
          max_age = age;
          max_age_copy = std::to_string(q[k].input) + "/" + std::to_string(q[k].seq) + " in buffer " +
                         std::to_string(m) + " at cycle " + std::to_string(rec.cycle);
        }
        if (k == 0 && age >= kHoldAge) hold = true;
      }
    }
    rec_cycle.push_back(rec.cycle);
    hold_on.push_back(hold ? 1 : 0);
    if (hold) {
      if (hold_first < 0) hold_first = static_cast<int64_t>(hold_on.size()) - 1;
      hold_last = static_cast<int64_t>(hold_on.size()) - 1;
    }
  }

  // One cell of input 2 every 4 SCs, unicast to the output, decided where
  // the pointer is at a buffer other than X and Y. Otherwise input 3 sends a
  // cell to outputs 0 to 2 whose FCN brings the pointer there for the next
  // decision.
  void flow_step() {
    const int64_t d = aim.tick + aim.lag_now(kInC);
    if (d < next_c) return;
    const int ptr = aim.pointer_at(d);
    if (ptr < 0) return;
    if (allowed(ptr)) {
      if (!aim.free(kInC)) return;
      Flight f = aim.plan(kInC, kPrioHigh, 1u << kHoldOutput, "input 2 cell");
      f.want[kHoldOutput] = ptr;
      Cell* cell = aim.send(f, kPrioHigh, 1u << kHoldOutput);
      cell->may_drop = true;
      tracker.cells.push_back(cell);
      c_cells.push_back(cell);
      next_c = d + kCPeriod;
      return;
    }
    ++c_waits;
    const int64_t dk = aim.tick + aim.lag_now(kInK);
    if (!aim.free(kInK) || dk != d) return;
    for (int f = 1; f < kPorts; ++f) {
      const uint32_t fanout = (1u << f) - 1u;
      Flight k = aim.plan(kInK, kPrioHigh, fanout, "pointer move");
      jx::SelDecision next;
      if (!aim.predict(d + 1, next, &k) || !allowed(next.ptr)) continue;
      tracker.cells.push_back(aim.send(k, kPrioHigh, fanout));
      ++k_moves;
      return;
    }
  }

  // One copy of the output into a buffer while nothing else is in flight.
  // The output is the highest port, so a cell whose fanout adds the f - 1
  // ports below it puts that copy f - 1 buffers past the pointer.
  VoqCopy place(int input, int mid, const std::string& what) {
    const uint64_t limit = env.cycle() + 2000 * kSc;
    int64_t first_try = -1;
    bool sent = false;
    VoqCopy copy;
    aim.on_copy = [&](const Flight& f, int output, int m, const ScRecord& rec) {
      if (f.what != what || output != kHoldOutput) return;
      copy.input = f.input;
      copy.output = output;
      copy.cls = kHigh;
      copy.mid = m;
      copy.seq = rec.cp_seq[m];
      copy.cycle = rec.cycle;
    };
    aim.planner = [&]() {
      if (sent || !aim.flights.empty() || !aim.free(input)) return;
      const int64_t d = aim.tick + aim.lag_now(input);
      const int ptr = aim.pointer_at(d);
      if (ptr < 0) return;
      if (first_try < 0) first_try = aim.tick;
      const int f = mod_ports(mid - ptr) + 1;
      if (f > 1 && aim.tick - first_try < 8) return;
      uint32_t fanout = 0;
      for (int k = 0; k < f; ++k) fanout |= 1u << (kHoldOutput - k);
      Flight p = aim.plan(input, kPrioHigh, fanout, what);
      p.want[kHoldOutput] = mid;
      tracker.cells.push_back(aim.send(p, kPrioHigh, fanout));
      sent = true;
    };
    while (copy.input < 0) {
      if (env.cycle() > limit) throw TestFail("no copy of " + what + " reached buffer " + std::to_string(mid));
      env.run(kSc);
    }
    aim.on_copy = nullptr;
    aim.planner = nullptr;
    env.expect(copy.mid == mid, what + " went to buffer " + std::to_string(copy.mid) + ", aimed at " +
                                    std::to_string(mid));
    return copy;
  }

  VoqCopy place_destroyed(int input, int mid, const std::string& what) {
    return tb::place_destroyed(env, voqs, destroy_descriptor(mid), input, mid, what,
                               [this](int i, int m, const std::string& w) { return place(i, m, w); });
  }

  void print_voqs(const char* when) {
    std::printf("  %s:", when);
    for (int m = 0; m < kPorts; ++m) std::printf(" buffer %d %s", m, voqs.text(m, kHigh, kHoldOutput).c_str());
    std::printf("\n");
  }

  int64_t record_of(uint64_t cycle) const {
    auto it = std::upper_bound(rec_cycle.begin(), rec_cycle.end(), cycle);
    return static_cast<int64_t>(it - rec_cycle.begin()) - 1;
  }

  // Hold state over the records from j - 3 to j: 1 all on, 0 all off, -1 mixed
  int hold_around(int64_t j) const {
    int on = 0;
    int off = 0;
    for (int64_t r = j - 3; r <= j; ++r) {
      if (r < 0 || r >= static_cast<int64_t>(hold_on.size())) continue;
      (hold_on[static_cast<size_t>(r)] ? on : off) += 1;
    }
    return off == 0 ? 1 : (on == 0 ? 0 : -1);
  }

  // Every cell of an input to the output leaves once and in number order,
  // except the one whose copy was destroyed
  void expect_in_order(int input, int lost, const char* name) {
    uint64_t previous = 0;
    int count = 0;
    int missing = 0;
    int seq = 0;
    for (const Cell* c : tracker.cells) {
      if (c->input != input || !((c->pruned >> kHoldOutput) & 1u)) continue;
      const bool sent = (c->delivered >> kHoldOutput) & 1u;
      if (missing_of(c) & (1u << kHoldOutput)) {
        ++missing;
        env.expect(seq == lost, std::string(name) + " lost number " + std::to_string(seq) + ", " + cell_name(c) +
                                    ", whose descriptor was intact");
      } else {
        env.expect(sent, std::string(name) + " number " + std::to_string(seq) + ", " + cell_name(c) +
                             ", never left the output");
        env.expect(!sent || c->first_beat[kHoldOutput] > previous,
                   std::string(name) + " number " + std::to_string(seq) + " left out of order");
        if (sent) previous = c->first_beat[kHoldOutput];
        count += sent ? 1 : 0;
      }
      ++seq;
    }
    env.expect(missing == (lost >= 0 ? 1 : 0), std::string(name) + ": " + std::to_string(missing) + " copies lost");
    std::printf("  %s: %d copies out in order, %d lost\n", name, count, missing);
  }
};

void hold_case(Env& env) {
  const auto wall = std::chrono::steady_clock::now();
  require_short_epoch();
  env.opt.watchdog = kNoWatchdog;
  env.cfg_out_limit_h = 0;
  fanout_groups(env);
  start(env);
  env.apb_write(kRegLossTimeout, kHoldTimeout);
  int_take(env);
  const std::array<uint32_t, 32> loss_base = read_loss(env);
  const uint32_t drop_base = env.apb_read(port_reg(kInC, kCntDropH));
  const uint32_t admit_base = env.apb_read(port_reg(kInC, kCntAdmitH));

  HoldCase x(env);
  x.hook();
  x.aim.measure({kInA, kInB, kInC, kInK}, 0, kPrioHigh);
  std::printf("  decision lag in records (first, second slot half): A %d %d, B %d %d, input 2 %d %d, input 3 %d %d\n",
              x.aim.lag[kInA][0], x.aim.lag[kInA][1], x.aim.lag[kInB][0], x.aim.lag[kInB][1], x.aim.lag[kInC][0],
              x.aim.lag[kInC][1], x.aim.lag[kInK][0], x.aim.lag[kInK][1]);

  // Plug in the reserved slot, then the copies in write order
  stall_output(env, kHoldOutput);
  Cell* plug = env.new_cell(kInC, kPrioHigh, false, kHoldOutput);
  x.tracker.send(env, plug);
  x.c_cells.push_back(plug);
  env.run_until([&] { return !x.log.deliveries.empty(); }, 400 * kSc, "the plug's grant");
  env.run(4 * kSc);
  VoqCopy b0 = x.place(kInB, x.mid_z, "b0");
  VoqCopy b1 = x.place_destroyed(kInB, x.mid_z, "b1");
  VoqCopy b2 = x.place(kInB, x.mid_y, "b2");
  VoqCopy a0 = x.place(kInA, x.mid_z, "a0");
  VoqCopy a1 = x.place_destroyed(kInA, x.mid_y, "a1");
  VoqCopy a2 = x.place(kInA, x.mid_x, "a2");
  env.run(4 * kSc);
  x.print_voqs("queued with the output stopped");
  env.expect(queued(x.voqs, x.mid_z, kHigh, kHoldOutput) == 3 && queued(x.voqs, x.mid_y, kHigh, kHoldOutput) == 2 &&
                 queued(x.voqs, x.mid_x, kHigh, kHoldOutput) == 1,
             "the copies are not queued as planned");

  // The output runs and input 2 keeps the class moving
  release_output(env, kHoldOutput, kReleaseCredits);
  const uint64_t released = env.cycle();
  x.aim.planner = [&x]() { x.flow_step(); };
  const uint64_t wait = loss_wait(kHoldTimeout);
  const uint64_t limit = released + 3 * wait + 40000;
  auto skips_at = [&]() {
    std::vector<uint64_t> out;
    for (const auto& s : env.loss_skips) {
      if (s.second == kHoldOutput) out.push_back(s.first);
    }
    return out;
  };
  uint64_t report = released;
  while (skips_at().size() < 2 && env.cycle() < limit) {
    env.run(64 * kSc);
    if (env.cycle() >= report) {
      std::printf("  cycle %" PRIu64 ": class count %u, oldest queued age %d, skips %zu, input 2 cells %zu\n",
                  env.cycle(), x.clock.count, x.max_age, skips_at().size(), x.c_cells.size());
      report += 20000;
    }
  }
  const uint64_t second_skip = env.cycle();

  // Input 2 keeps sending after the skips, then everything drains
  env.run(2000 * kSc);
  x.aim.planner = nullptr;
  settle(env, x.tracker, 8000, 200000);
  env.sc_hook = nullptr;
  const uint32_t status = int_take(env);
  const uint32_t loss = env.apb_read(port_reg(kHoldOutput, kCntLoss)) - loss_base[kHoldOutput];
  const uint32_t drops = env.apb_read(port_reg(kInC, kCntDropH)) - drop_base;
  const uint32_t admits = env.apb_read(port_reg(kInC, kCntAdmitH)) - admit_base;
  std::vector<uint64_t> skips = skips_at();
  x.print_voqs("at the end");

  // Input 2's verdicts against the hold
  int dropped_in_hold = 0;
  int dropped_outside = 0;
  int admitted_in_hold = 0;
  int admitted_after = 0;
  int c_dropped = 0;
  std::string outside_text;
  for (const Cell* c : x.c_cells) {
    c_dropped += c->state == CellState::kDropped ? 1 : 0;
    if (c == plug || c->ing_cycle == 0) continue;
    const int64_t j = x.record_of(c->ing_cycle);
    const int around = x.hold_around(j);
    const bool dropped = c->state == CellState::kDropped;
    if (dropped && around == 1) ++dropped_in_hold;
    if (dropped && around == 0) {
      ++dropped_outside;
      if (outside_text.empty()) outside_text = cell_name(c) + " at cycle " + std::to_string(c->ing_cycle);
    }
    if (!dropped && around == 1) ++admitted_in_hold;
    if (!dropped && around == 0 && x.hold_last >= 0 && j > x.hold_last) ++admitted_after;
  }

  // Figures
  std::printf("  b0 %d, b1* %d, b2 %d, a0 %d, a1* %d, a2 %d; output released at cycle %" PRIu64 "\n", b0.seq,
              b1.seq, b2.seq, a0.seq, a1.seq, a2.seq, released);
  std::printf("  class SCs %u, epoch starts %zu, oldest queued copy reached age %d (%s)\n", x.clock.count,
              x.clock.tick_cycles.size(), x.max_age, x.max_age_copy.c_str());
  if (x.hold_first >= 0) {
    std::printf("  head of age %d or more queued from cycle %" PRIu64 " to %" PRIu64 "\n", kHoldAge,
                x.rec_cycle[static_cast<size_t>(x.hold_first)], x.rec_cycle[static_cast<size_t>(x.hold_last)]);
  } else {
    std::printf("  no head reached age %d\n", kHoldAge);
  }
  std::printf("  input 2: %zu cells, CNT_ADMIT_H +%u, CNT_DROP_H +%u; dropped in the hold %d, admitted in the hold %d, "
              "dropped outside it %d, admitted after it %d; pointer moves %" PRIu64 ", waits %" PRIu64 "\n",
              x.c_cells.size(), admits, drops, dropped_in_hold, admitted_in_hold, dropped_outside, admitted_after,
              x.k_moves, x.c_waits);
  std::printf("  INT_STATUS %s, CNT_LOSS of output %d +%u, skips at cycle", hex(status).c_str(), kHoldOutput, loss);
  for (uint64_t s : skips) std::printf(" %" PRIu64 " (%+" PRId64 ")", s, static_cast<int64_t>(s - released));
  std::printf("; aimed copies %" PRIu64 ", aim misses %zu\n", x.aim.aimed, x.aim.misses.size());
  for (const std::string& m : x.aim.misses) std::printf("    aim: %s\n", m.c_str());

  // Both skips, B first, each within the rule of interface 6.2
  env.expect(skips.size() == 2, std::to_string(skips.size()) + " loss skips at output " +
                                    std::to_string(kHoldOutput) + " by cycle " + std::to_string(second_skip) +
                                    ", expected one for each pair");
  if (skips.size() >= 1) {
    ClassLog::Due due = x.log.skip_due(kInB, b1.seq, skips[0]);
    x.log.print_due("B skips b1", due, skips[0]);
    env.expect(skips[0] <= due.due, "B's skip at cycle " + std::to_string(skips[0]) + " is past the bound " +
                                        std::to_string(due.due));
  }
  if (skips.size() >= 2) {
    const Delivery* b2_in = x.log.delivery_of(kInB, b2.seq);
    env.expect(b2_in && b2_in->granted > skips[0], "b2 did not leave after B's skip");
    ClassLog::Due due = x.log.skip_due(kInA, a1.seq, skips[1]);
    x.log.print_due("A skips a1", due, skips[1]);
    env.expect(skips[1] <= due.due, "A's skip at cycle " + std::to_string(skips[1]) + " is past the bound " +
                                        std::to_string(due.due));
  }

  // The order hold
  env.expect(x.max_age <= kHoldAge + 1, "queued copy " + x.max_age_copy + " reached epoch age " +
                                            std::to_string(x.max_age) + ", the hold keeps every age at " +
                                            std::to_string(kHoldAge + 1) + " or less");
  env.expect(x.hold_first >= 0, "no queued head reached epoch age " + std::to_string(kHoldAge) +
                                    ", so the hold was not exercised");
  env.expect(dropped_in_hold > 0, "input 2 was never pruned while a head of age " + std::to_string(kHoldAge) +
                                      " or more was queued");
  env.expect(admitted_in_hold == 0, std::to_string(admitted_in_hold) +
                                        " cells of input 2 were admitted while a head of age " +
                                        std::to_string(kHoldAge) + " or more was queued");
  env.expect(dropped_outside == 0, std::to_string(dropped_outside) + " cells of input 2 were dropped with no old head "
                                   "queued, first " + outside_text);
  env.expect(admitted_after > 0, "input 2 was not admitted again after the old heads left");
  env.expect(drops == static_cast<uint32_t>(c_dropped), "CNT_DROP_H of input 2 rose by " + std::to_string(drops) +
                                                          ", " + std::to_string(c_dropped) + " of its cells dropped");

  // Counters, interrupts and order
  env.expect(x.aim.misses.empty(), "a copy missed its planned buffer or decision");
  env.expect((status & kIntLossTimeout) != 0, "loss timeout cause (bit 4) not raised");
  env.expect((status & kIntLate) == 0, "a copy was discarded late (interrupt bit 5)");
  env.expect((status & (kIntFatal | kIntKill)) == 0, "fatal (bit 2) or kill (bit 3) cause raised");
  env.expect(loss == 2, "CNT_LOSS of output " + std::to_string(kHoldOutput) + " rose by " + std::to_string(loss) +
                            ", expected 2");
  x.expect_in_order(kInA, a1.seq, "pair A");
  x.expect_in_order(kInB, b1.seq, "pair B");
  x.expect_in_order(kInC, -1, "input 2");
  check_loss_counts(env, x.tracker, loss_base, "end");
  write_off_lost(env, x.tracker);
  env.final_checks();
  env.check_counters();
  std::printf("  wall time %" PRIu64 " s\n", seconds_since(wall));
}

// ----------------------------------------------------------------------------
// Test 2: a low-class head held by high-class traffic on its buffer
// ----------------------------------------------------------------------------
// Output 0 takes low-class cells of input 3 (C, one per slot) and the held
// copy D, output 1 filler cells of input 2, outputs 2 and 3 high-class cells
// of inputs 0 and 1 whose copies all go to one buffer Z.
// In most SCs the allocation pointer stands one past Z, a low-class cell of
// FCN 3 reserves the three buffers from there with its one copy first, and a
// high-class unicast cell takes Z. The other outputs of the low-class cells
// are 2 and 3, whose low class has no downstream credit, so once their counts
// reach the congestion threshold those reservations carry no copy. After an
// extra step of the pointer (architecture 6.5) the SC has a low-class cell
// of FCN 2, or no low-class cell, or no cell for Z, so that the pointer is
// one past Z again. Z holds copies for outputs 2 and 3, each kept under the congestion
// threshold, and is matched to one of them in the high-class pass of every
// match once its backlog is built. D, a low-class cell of input 0 to output
// 0, takes the place of one high-class cell and waits at the head of its VOQ
// in Z while C's copies of the class move through the other buffers.
// D is written in the class SC with count c, and it is aged in the class SC
// whose step takes the count to K2 = 2^8 * (floor(c / 2^8) + 2), after more
// than 2^8 and at most 2^9 class SCs. Its VOQ head is aged from phase 3 of
// that SC k2, the matcher samples it in phase 0 of SC k2 + 1, and pass 1
// grants it at the latest in the match whose start diagonal puts (Z, 0) on
// diagonal 0, one of M(k2+1) to M(k2+P). The grant of M(g) is held in SC
// g + 1, so D is delivered by SC k2 + P + 1, 6 * (P + 1) cycles after the
// start of SC k2, while output 0 has a low-class slot free. D's write is put
// near the end of an epoch, so that it is aged after about 2^8 class SCs,
// and the load on Z runs on for 600 SCs past the bound or until its backlog
// is spent.
constexpr int kAgedOutput = 0;
constexpr int kFillOutput = 1;
constexpr std::array<int, 2> kZOutputs = {2, 3};
constexpr int kInHigh0 = 0;  // first slot half, and D
constexpr int kInHigh1 = 1;  // second slot half
constexpr int kInFill = 2;   // second slot half
constexpr int kInC2 = 3;     // first slot half
constexpr int kLowShared = 6;
constexpr int kWarmSc = 300;
constexpr int kZPerOutput = 40;  // copies on Z per output, under the threshold
constexpr int kZBuilt = 76;
constexpr int kPastBoundSc = 600;

struct AgedCase {
  Env& env;
  VoqTracker voqs;
  ClassClock clock;
  Aimer aim;
  Tracker tracker;
  int mid_z = -1;
  bool stream = false;
  int64_t stream_start = -1;
  uint64_t skipped_high = 0;  // SCs of the stream without a copy for Z

  // D
  bool d_armed = false;  // D goes out once the count fits
  Cell* d_cell = nullptr;
  VoqCopy d_copy;
  int64_t d_write = -1;
  uint32_t d_count = 0;
  uint32_t k2_count = 0;
  int64_t k2 = -1;
  uint64_t k2_cycle = 0;
  int64_t d_grant = -1;
  uint64_t d_grant_cycle = 0;
  int64_t first_unmatched = -1;
  int64_t no_credit = 0;  // records from k2 on with output 0's low shared slots all held

  explicit AgedCase(Env& e) : env(e), clock(kAgedOutput, kLow), aim(e) {}

  int z_backlog() {
    int n = 0;
    for (int o : kZOutputs) n += queued(voqs, mid_z, kHigh, o);
    return n;
  }

  // Copies for an output on Z, with those of the cells in flight
  int z_load(int output) {
    int n = queued(voqs, mid_z, kHigh, output);
    for (const Flight& f : aim.flights) {
      if (!f.probe && f.cls == kHigh && f.want.count(output) && f.want.at(output) == mid_z && f.decide >= aim.tick) ++n;
    }
    return n;
  }

  void hook() {
    voqs.on_grant = [this](int, const VoqCopy& head, const ScRecord& rec) {
      if (d_write >= 0 && head.input == kInHigh0 && head.output == kAgedOutput && head.cls == kLow && d_grant < 0) {
        d_grant = aim.tick + 1;
        d_grant_cycle = rec.cycle;
      }
    };
    env.sc_hook = [this](const ScRecord& rec) {
      voqs.on_sc(rec);
      clock.on_sc(rec);
      aim.on_record(rec);
      watch(rec);
    };
  }

  // D's write, its aging SC, and the matches of Z while D waits. The Aimer
  // counts the records, so aim.tick is the record just taken.
  void watch(const ScRecord& rec) {
    const int64_t r = aim.tick;
    if (d_cell && d_write < 0) {
      for (int m = 0; m < kPorts; ++m) {
        if (((rec.cp_valid >> m) & 1u) && rec.cp_input[m] == kInHigh0 && rec.cp_output[m] == kAgedOutput &&
            rec.cp_class[m] == kLow) {
          d_write = r;
          d_count = clock.count;
          k2_count = (d_count / kEpoch + kAgedAge) * kEpoch;
          d_copy.input = kInHigh0;
          d_copy.output = kAgedOutput;
          d_copy.cls = kLow;
          d_copy.seq = rec.cp_seq[m];
          d_copy.mid = m;
          d_copy.cycle = rec.cycle;
        }
      }
    }
    if (d_write >= 0 && k2 < 0 && clock.count >= k2_count) {
      k2 = r;
      k2_cycle = rec.cycle;
    }
    if (k2 >= 0 && d_grant < 0 && env.shared_held(kAgedOutput, kLow) >= kLowShared) ++no_credit;

    // M(w+1), held in SC w + 2, is the first match that can take D
    if (d_write >= 0 && r >= d_write + 2 && stream && first_unmatched < 0 && (d_grant < 0 || r < d_grant)) {
      const bool matched = ((rec.gnt_valid >> mid_z) & 1u) && rec.gnt_class[mid_z] == kHigh;
      if (!matched) first_unmatched = r;
    }
  }

  // Class SCs of output 0 up to and with the write of a decision in record
  // d, with the copies of the cells in flight
  uint32_t count_at_write(int64_t d) const {
    uint32_t n = clock.count;
    for (const Flight& f : aim.flights) {
      if (f.probe || f.input != kInC2 || f.cls != kLow || f.cell->state == CellState::kDropped) continue;
      if (f.decide + 1 > aim.tick && f.decide + 1 <= d) ++n;
    }
    return n + 1;
  }

  // The cell for Z: D, or a high-class cell for the output with fewer copies
  // on Z, or none while both are at their cap
  void send_z(int input, int64_t d) {
    if (input == kInHigh0 && d_armed && !d_cell && count_at_write(d) % kEpoch >= kEpoch - 5) {
      Flight f = aim.plan(input, kPrioLow, 1u << kAgedOutput, "D");
      f.want[kAgedOutput] = mid_z;
      d_cell = aim.send(f, kPrioLow, 1u << kAgedOutput);
      tracker.cells.push_back(d_cell);
      ++skipped_high;
      return;
    }
    const int a = z_load(kZOutputs[0]);
    const int b = z_load(kZOutputs[1]);
    const int output = a <= b ? kZOutputs[0] : kZOutputs[1];
    if (std::min(a, b) >= kZPerOutput) {
      ++skipped_high;
      return;
    }
    Flight f = aim.plan(input, kPrioHigh, 1u << output, "high-class cell");
    f.want[output] = mid_z;
    tracker.cells.push_back(aim.send(f, kPrioHigh, 1u << output));
  }

  // The cells of one input for the decision of record d, from the pointer
  void stream_send(int input) {
    if (!aim.free(input)) return;
    const int64_t d = aim.tick + aim.lag_now(input);
    const int ptr = aim.pointer_at(d);
    if (ptr < 0) return;
    if (mid_z < 0) {
      mid_z = mod_ports(ptr - 1);
      stream_start = d;
    }
    if (d < stream_start) return;
    const int rel = mod_ports(ptr - mid_z);
    const bool high_input = input == kInHigh0 || input == kInHigh1;
    if (high_input) {
      if (rel == 3) {
        ++skipped_high;
        return;
      }
      send_z(input, d);
      return;
    }
    if (rel == 0) return;
    const int real = input == kInC2 ? kAgedOutput : kFillOutput;
    uint32_t fanout = 1u << real;
    if (rel == 1) fanout |= (1u << kZOutputs[0]) | (1u << kZOutputs[1]);
    if (rel == 2 || rel == 3) fanout |= 1u << kZOutputs[d % 2 == 0 ? 0 : 1];
    Flight f = aim.plan(input, kPrioLow, fanout, input == kInC2 ? "cell of C" : "filler cell");
    f.want[real] = ptr;
    tracker.cells.push_back(aim.send(f, kPrioLow, fanout));
  }

  void stream_step() {
    if (!stream) return;
    if (!aim.second) {
      stream_send(kInC2);
      stream_send(kInHigh0);
    } else {
      stream_send(kInFill);
      stream_send(kInHigh1);
    }
  }
};

void aged_case(Env& env) {
  const auto wall = std::chrono::steady_clock::now();
  require_short_epoch();
  env.cfg_out_limit_l = kLowShared;
  fanout_groups(env);
  start(env);
  for (int o : kZOutputs) env.load_credits(o, env.opt.credit_load, 0);
  int_take(env);

  AgedCase x(env);
  x.hook();
  x.aim.measure({kInHigh0, kInHigh1, kInFill, kInC2}, kFillOutput, kPrioHigh);
  std::printf("  decision lag in records (first, second slot half): %d %d, %d %d, %d %d, %d %d\n",
              x.aim.lag[0][0], x.aim.lag[0][1], x.aim.lag[1][0], x.aim.lag[1][1], x.aim.lag[2][0], x.aim.lag[2][1],
              x.aim.lag[3][0], x.aim.lag[3][1]);

  // Warm-up: the low-class counts of outputs 2 and 3 reach their threshold
  x.stream = true;
  x.aim.planner = [&x]() { x.stream_step(); };
  env.run(kWarmSc * kSc);
  auto stuck = [&x](int output) {
    int n = 0;
    for (int m = 0; m < kPorts; ++m) n += queued(x.voqs, m, kLow, output);
    return n;
  };
  std::printf("  buffer Z is %d; after %d SCs low-class copies held for outputs 2 and 3: %d and %d\n", x.mid_z,
              kWarmSc, stuck(kZOutputs[0]), stuck(kZOutputs[1]));

  // Backlog on Z: with no shared high-class slot, outputs 2 and 3 take one
  // copy per reserved-slot turn. Then the shared slots come back.
  const uint64_t limit = env.cycle() + 3000 * kSc;
  env.out_limit_write(static_cast<uint32_t>(kLowShared) << 8);
  while (x.z_backlog() < kZBuilt) {
    if (env.cycle() > limit) throw TestFail("no backlog of high-class copies built up on buffer Z");
    env.run(kSc);
  }
  env.out_limit_write(126u | (static_cast<uint32_t>(kLowShared) << 8));
  std::printf("  backlog on Z when the shared high-class slots are back: %d copies (cycle %" PRIu64 ")\n",
              x.z_backlog(), env.cycle());
  x.d_armed = true;

  // D waits until it is aged, or while the load on Z lasts
  const uint64_t end_limit = env.cycle() + 6000 * kSc;
  while (env.cycle() < end_limit) {
    env.run(kSc);
    if (x.d_grant >= 0 && x.aim.tick > x.d_grant + 20) break;
    if (x.k2 >= 0 && x.aim.tick > x.k2 + kPorts + 1 + kPastBoundSc) break;
    if (x.d_write >= 0 && x.z_backlog() < 3) break;
  }
  const int64_t stream_end = x.aim.tick;
  const int backlog_end = x.z_backlog();
  x.stream = false;
  x.aim.planner = nullptr;

  // Stuck low-class copies of outputs 2 and 3 drain, then everything
  for (int o : kZOutputs) env.load_credits(o, env.opt.credit_load, env.opt.credit_load);
  env.drain(400000);
  env.sc_hook = nullptr;

  // Figures
  const int64_t bound = x.k2 + kPorts + 1;
  std::printf("  D written in record %" PRId64 " at cycle %" PRIu64 " into buffer %d with class count %u\n", x.d_write,
              x.d_copy.cycle, x.d_copy.mid, x.d_count);
  std::printf("  aged when the count reaches %u (+%u class SCs), in record %" PRId64 " at cycle %" PRIu64 "\n",
              x.k2_count, x.k2_count - x.d_count, x.k2, x.k2_cycle);
  std::printf("  bound: grant held by record %" PRId64 " (cycle %" PRIu64 "); D granted in record %" PRId64
              " at cycle %" PRIu64 " (%+" PRId64 " records from the bound)\n",
              bound, x.k2_cycle + static_cast<uint64_t>(kSc * (kPorts + 1)), x.d_grant, x.d_grant_cycle,
              x.d_grant - bound);
  std::printf("  stream ended in record %" PRId64 " with %d copies left on Z; SCs without a copy for Z %" PRIu64
              "; first record with Z not matched to the high class %" PRId64
              "; records without a low-class slot of output 0 after aging %" PRId64 "\n",
              stream_end, backlog_end, x.skipped_high, x.first_unmatched, x.no_credit);
  std::printf("  class count at the end %u; aimed copies %" PRIu64 ", aim misses %zu\n", x.clock.count, x.aim.aimed,
              x.aim.misses.size());
  for (const std::string& m : x.aim.misses) std::printf("    aim: %s\n", m.c_str());

  // Checks
  env.expect(x.aim.misses.empty(), "a copy missed its planned buffer or decision, so the load on Z is not as planned");
  env.expect(x.d_write >= 0 && x.d_copy.mid == x.mid_z, "D was not written into buffer Z");
  env.expect(x.k2 >= 0, "D's class did not reach the count at which D is aged before the load on Z ended");
  env.expect(x.first_unmatched < 0,
             "buffer Z was not matched to the high class in record " + std::to_string(x.first_unmatched) +
                 " while D waited, so the load did not hold D");
  env.expect(x.d_grant < 0 || x.k2 < 0 || x.d_grant > x.k2,
             "D was delivered in record " + std::to_string(x.d_grant) + " before it was aged in record " +
                 std::to_string(x.k2));
  env.expect(x.k2 < 0 || (x.d_grant >= 0 && x.d_grant <= bound + x.no_credit),
             "D was not delivered by record " + std::to_string(bound + x.no_credit) + ", " +
                 std::to_string(kPorts + 1) + " SCs after it was aged in record " + std::to_string(x.k2) +
                 " (delivered in record " + std::to_string(x.d_grant) + ")");
  env.expect(x.d_grant < 0 || x.d_grant <= stream_end, "D left only after the high-class load on Z ended");
  env.final_checks();
  env.check_counters();
  std::printf("  wall time %" PRIu64 " s\n", seconds_since(wall));
}

}  // namespace

// ----------------------------------------------------------------------------
// Aged-head and order-hold tests
// ----------------------------------------------------------------------------
void test_hold_two_lossy(Env& env) { hold_case(env); }

void test_aged_low(Env& env) { aged_case(env); }

}  // namespace tb
