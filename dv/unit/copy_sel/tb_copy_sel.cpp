// ============================================================================
// tb_copy_sel.cpp : copy selector unit testbench against the model
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "Vjx_copy_sel.h"
#include "Vjx_copy_sel___024root.h"
#include "jx_sel_model.h"
#include "verilated.h"

#ifndef JX_NUM_PORTS
#define JX_NUM_PORTS 16
#endif

namespace {

constexpr int kPorts = JX_NUM_PORTS;
constexpr int kQueues = 2 * kPorts;
constexpr int kQueueW = (kPorts == 16) ? 5 : 3;
constexpr int kFcnW = (kPorts == 16) ? 5 : 3;
constexpr int kPortW = (kPorts == 16) ? 4 : 2;
constexpr int kPhaseIdle = 6;
constexpr int kInputCells = 120;

// ----------------------------------------------------------------------------
// Bit access on Verilator port types
// ----------------------------------------------------------------------------
template <std::size_t N>
uint32_t get_bits(const VlWide<N>& v, int lo, int width) {
  uint32_t out = 0;
  for (int b = 0; b < width; b++) {
    int bit = lo + b;
    out |= ((v[bit / 32] >> (bit % 32)) & 1u) << b;
  }
  return out;
}

template <typename T>
uint32_t get_bits(const T& v, int lo, int width) {
  return static_cast<uint32_t>((static_cast<uint64_t>(v) >> lo) & ((1ull << width) - 1));
}

template <std::size_t N>
void set_bits(VlWide<N>& v, int lo, int width, uint32_t value) {
  for (int b = 0; b < width; b++) {
    int bit = lo + b;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1u) v[bit / 32] |= mask;
    else v[bit / 32] &= ~mask;
  }
}

template <typename T>
void set_bits(T& v, int lo, int width, uint32_t value) {
  uint64_t mask = ((1ull << width) - 1) << lo;
  uint64_t cur = static_cast<uint64_t>(v);
  cur = (cur & ~mask) | ((static_cast<uint64_t>(value) << lo) & mask);
  v = static_cast<T>(cur);
}

template <std::size_t N>
void clear_all(VlWide<N>& v) {
  for (std::size_t w = 0; w < N; w++) v[w] = 0;
}

template <typename T>
void clear_all(T& v) {
  v = 0;
}

// ----------------------------------------------------------------------------
// Harness
// ----------------------------------------------------------------------------
struct Enq {
  int input, cls, fcn;
};

struct Release {
  std::vector<bool> grant;   // mb_release
  std::vector<bool> unused;  // alloc_unused
};

class Bench {
 public:
  Bench(VerilatedContext* ctx, const std::string& name, uint32_t seed)
      : dut_(new Vjx_copy_sel(ctx)), model_(kPorts), name_(name), rng_(seed) {
    aged_.assign(kPorts * kQueues, false);
    dut_->clk = 0;
    dut_->rst = 1;
    dut_->sc_phase_next = kPhaseIdle;
    dut_->sc_second_next = 0;
    dut_->cfg_age_enable = 0;
    dut_->cfg_hold_limit = 0;
    dut_->enq_valid = 0;
    clear_all(dut_->enq_queue);
    clear_all(dut_->queue_aged);
    dut_->mb_release = 0;
    dut_->alloc_unused = 0;
    for (int c = 0; c < 4; c++) tick();
    dut_->rst = 0;

    // The unit grid leaves reset at the start of an SC, so the bench runs
    // that SC empty and keeps the model in step with its decision.
    shown_phase_ = 0;
    for (int t = 0; t < 6; t++) {
      begin_cycle(t);
      if (t < 5) end_cycle(t + 1);
    }
    pending_ = true;
    model_.decide(false, 0);
  }
  ~Bench() {
    std::printf("[%s] %d SCs, %d cells, %d copies, %d age picks, %d holds, %d short of capacity, %d with four cells or more\n",
                name_.c_str(), sc_, stat_cells_, stat_copies_, stat_age_, stat_holds_, stat_short_,
                stat_many_);
    dut_->final();
    delete dut_;
  }

  jx::SelectorModel& model() { return model_; }
  std::mt19937& rng() { return rng_; }
  int errors() const { return errors_; }
  int decisions() const { return sc_; }
  const jx::SelDecision& last() const { return last_; }
  void set_age(bool enable, int hold_limit) {
    age_enable_ = enable;
    hold_limit_ = hold_limit;
    dut_->cfg_age_enable = enable;
    dut_->cfg_hold_limit = hold_limit;
  }

  // Enqueues before the first scheduling cycle, one per input per cycle
  void preload(const std::vector<Enq>& cells) {
    std::vector<std::vector<Enq>> per_input(kPorts);
    for (const Enq& e : cells) {
      per_input[e.input].push_back(e);
      model_.enqueue(e.input, e.cls, e.fcn);
    }
    bool more = true;
    for (std::size_t n = 0; more; n++) {
      more = false;
      std::vector<Enq> now;
      for (int i = 0; i < kPorts; i++) {
        if (n < per_input[i].size()) {
          now.push_back(per_input[i][n]);
          more = more || n + 1 < per_input[i].size();
        }
      }
      begin_cycle(kPhaseIdle);
      drive_enq(now);
      pending_ = true;
    }
  }

  // Aged flags to be sampled in phase 0 of the next scheduling cycle
  void set_aged(int input, int cls, int fcn, bool aged) {
    aged_[input * kQueues + cls * kPorts + fcn - 1] = aged;
  }

  // One scheduling cycle. enq_gen returns the enqueues of each cycle,
  // rel_gen picks the releases held during the cycle from model counts.
  void run_sc(const std::function<std::vector<Enq>(int)>& enq_gen,
              const std::function<Release()>& rel_gen, int stretch = 0) {
    Release rel = rel_gen ? rel_gen() : Release{};
    rel.grant.resize(kPorts, false);
    rel.unused.resize(kPorts, false);

    for (int i = 0; i < kPorts; i++) {
      for (int c = 0; c < 2; c++) {
        for (int f = 1; f <= kPorts; f++) {
          model_.set_aged(i, c, f, aged_[i * kQueues + c * kPorts + f - 1]);
        }
      }
    }
    std::vector<int> rot_before(2 * kPorts);
    for (int f = 1; f <= kPorts; f++)
      for (int c = 0; c < 2; c++) rot_before[(f - 1) * 2 + c] = model_.rotation_ptr(f, c);
    jx::SelDecision d = model_.decide(age_enable_, hold_limit_);
    for (int m = 0; m < kPorts; m++) {
      if (rel.grant[m]) model_.release(m);
      if (rel.unused[m]) model_.release(m);
    }

    uint32_t grant = 0;
    uint32_t unused = 0;
    for (int m = 0; m < kPorts; m++) {
      grant |= rel.grant[m] ? 1u << m : 0u;
      unused |= rel.unused[m] ? 1u << m : 0u;
    }
    int cycles = 6 + stretch;
    bool hold_seen = false;
    for (int t = 0; t < cycles; t++) {
      int phase = t < 6 ? t : kPhaseIdle;
      begin_cycle(phase);
      if (t == 0) {
        dut_->mb_release = grant;
        dut_->alloc_unused = unused;
      }
      for (int b = 0; b < kPorts * kQueues; b++) {
        // Outside phase 0 the flags are scrambled so that a late sample shows
        bool v = phase == 0 ? aged_[b] : (rng_() & 1u) != 0;
        set_bits(dut_->queue_aged, b, 1, v ? 1u : 0u);
      }
      std::vector<Enq> now = enq_gen ? enq_gen(t) : std::vector<Enq>{};
      for (const Enq& e : now) model_.enqueue(e.input, e.cls, e.fcn);
      drive_enq(now);
      // The cycle after the last one starts the next SC
      end_cycle(t + 1 < cycles ? (t + 1 < 6 ? t + 1 : kPhaseIdle) : 0);
      if (t == 5 && dut_->evt_hold) hold_seen = true;
      if (t > 5 && dut_->evt_hold) hold_seen = true;
    }
    drive_enq({});
    compare(d, hold_seen);
    compare_state(d, rot_before);
    stat_holds_ += d.hold ? 1 : 0;
    stat_age_ += d.age_pick >= 0 ? 1 : 0;
    stat_cells_ += static_cast<int>(d.order.size());
    stat_copies_ += d.total;
    stat_short_ += d.capacity < kPorts ? 1 : 0;
    stat_many_ += d.order.size() >= 4 ? 1 : 0;
    last_ = d;
    sc_++;
  }

  // Total cells the model holds at an input
  int input_cells(int input) const {
    int n = 0;
    for (int c = 0; c < 2; c++)
      for (int f = 1; f <= kPorts; f++) n += model_.queue_count(input, c, f);
    return n;
  }

  void fail(const std::string& what) {
    errors_++;
    if (errors_ <= 20) std::printf("[%s] SC %d: %s\n", name_.c_str(), sc_, what.c_str());
  }

 private:
  void tick() {
    dut_->clk = 0;
    dut_->eval();
    dut_->clk = 1;
    dut_->eval();
  }

  // The unit loads its phase from sc_phase_next at the edge that ends a
  // cycle, so a cycle is ended only once the phase of the next one is known.
  // A cycle left open is ended by the next begin_cycle.
  void end_cycle(int next_phase) {
    dut_->sc_phase_next = next_phase;
    if (next_phase == 0) second_next_ = !second_next_;
    dut_->sc_second_next = second_next_;
    tick();
    shown_phase_ = next_phase;
    pending_ = false;
  }

  void begin_cycle(int phase) {
    if (pending_) end_cycle(phase);
    if (shown_phase_ != phase) {
      fail("phase " + std::to_string(shown_phase_) + " shown where " + std::to_string(phase) +
           " was meant");
      std::exit(1);
    }
  }

  void drive_enq(const std::vector<Enq>& now) {
    uint32_t valid = 0;
    clear_all(dut_->enq_queue);
    for (const Enq& e : now) {
      valid |= 1u << e.input;
      set_bits(dut_->enq_queue, e.input * kQueueW, kQueueW,
               static_cast<uint32_t>(e.cls * kPorts + e.fcn - 1));
    }
    dut_->enq_valid = valid;
  }

  void compare(const jx::SelDecision& d, bool hold_seen) {
    std::string diff;
    auto note = [&](const std::string& s) { diff += "  " + s + "\n"; };
    for (int i = 0; i < kPorts; i++) {
      bool v = get_bits(dut_->dec_valid, i, 1) != 0;
      uint32_t queue = get_bits(dut_->dec_queue, i * kQueueW, kQueueW);
      uint32_t offset = get_bits(dut_->dec_offset, i * kFcnW, kFcnW);
      if (v != d.valid[i]) {
        note("input " + std::to_string(i) + " valid expected " + std::to_string(d.valid[i]) +
             " observed " + std::to_string(v));
        continue;
      }
      if (!v) continue;
      uint32_t want_q = static_cast<uint32_t>(d.cls[i] * kPorts + d.fcn[i] - 1);
      if (queue != want_q) {
        note("input " + std::to_string(i) + " queue expected class " + std::to_string(d.cls[i]) +
             " fcn " + std::to_string(d.fcn[i]) + " observed class " +
             std::to_string(queue / kPorts) + " fcn " + std::to_string(queue % kPorts + 1));
      }
      if (offset != static_cast<uint32_t>(d.offset[i])) {
        note("input " + std::to_string(i) + " offset expected " + std::to_string(d.offset[i]) +
             " observed " + std::to_string(offset));
      }
    }
    if (get_bits(dut_->dec_ptr, 0, 8) != static_cast<uint32_t>(d.ptr))
      note("ptr expected " + std::to_string(d.ptr) + " observed " +
           std::to_string(get_bits(dut_->dec_ptr, 0, 8)));
    if (get_bits(dut_->dec_avail, 0, kPorts) != d.avail)
      note("avail expected " + std::to_string(d.avail) + " observed " +
           std::to_string(get_bits(dut_->dec_avail, 0, kPorts)));
    if (get_bits(dut_->dec_total, 0, kFcnW) != static_cast<uint32_t>(d.total))
      note("total expected " + std::to_string(d.total) + " observed " +
           std::to_string(get_bits(dut_->dec_total, 0, kFcnW)));
    if (hold_seen != d.hold)
      note("hold expected " + std::to_string(d.hold) + " observed " + std::to_string(hold_seen));
    if (!diff.empty()) {
      std::string order;
      for (int i : d.order) order += std::to_string(i) + " ";
      fail("mismatch, expected selection order " + order + "\n" + diff);
    }
  }

  // Selector state at the end of the scheduling cycle. The rotation pointers
  // and the counts take the decision only at the next commit, so the model
  // values are taken before the decision or corrected by it.
  void compare_state(const jx::SelDecision& d, const std::vector<int>& rot_before) {
    std::string diff;
    auto note = [&](const std::string& s) { diff += "  " + s + "\n"; };
    const auto* root = dut_->rootp;
    for (int f = 1; f <= kPorts; f++) {
      for (int c = 0; c < 2; c++) {
        int k = (f - 1) * 2 + c;
        int rtl = static_cast<int>(get_bits(root->jx_copy_sel__DOT__lptr_reg, k * kPortW, kPortW));
        if (rtl != rot_before[k])
          note("rotation pointer fcn " + std::to_string(f) + " class " + std::to_string(c) +
               " expected " + std::to_string(rot_before[k]) + " observed " + std::to_string(rtl));
      }
    }
    int aged = static_cast<int>(get_bits(root->jx_copy_sel__DOT__aged_ptr_reg, 0, kPortW));
    if (aged != model_.aged_ptr())
      note("aged pointer expected " + std::to_string(model_.aged_ptr()) + " observed " +
           std::to_string(aged));
    int hold = static_cast<int>(get_bits(root->jx_copy_sel__DOT__hold_cnt_reg, 0, 12));
    if (hold != model_.hold_count())
      note("hold count expected " + std::to_string(model_.hold_count()) + " observed " +
           std::to_string(hold));
    for (int i = 0; i < kPorts; i++) {
      for (int c = 0; c < 2; c++) {
        for (int f = 1; f <= kPorts; f++) {
          int q = c * kPorts + f - 1;
          int want = model_.queue_count(i, c, f);
          if (d.valid[i] && d.cls[i] == c && d.fcn[i] == f) want++;
          int rtl = static_cast<int>(get_bits(root->jx_copy_sel__DOT__qcnt_reg,
                                              (i * kQueues + q) * 8, 8));
          if (rtl != want)
            note("queue count input " + std::to_string(i) + " class " + std::to_string(c) +
                 " fcn " + std::to_string(f) + " expected " + std::to_string(want) +
                 " observed " + std::to_string(rtl));
        }
      }
    }
    for (int m = 0; m < kPorts; m++) {
      int want = model_.mb_count(m);
      for (int r : d.reserved) want -= r == m ? 1 : 0;
      int rtl = static_cast<int>(get_bits(root->jx_copy_sel__DOT__mbcnt_reg, m * 8, 8));
      if (rtl != want)
        note("buffer count " + std::to_string(m) + " expected " + std::to_string(want) +
             " observed " + std::to_string(rtl));
    }
    if (!diff.empty()) fail("state mismatch\n" + diff);
  }

  Vjx_copy_sel* dut_;
  jx::SelectorModel model_;
  std::string name_;
  std::mt19937 rng_;
  std::vector<bool> aged_;
  bool age_enable_ = false;
  int hold_limit_ = 0;
  int errors_ = 0;
  int sc_ = 0;
  int shown_phase_ = 0;
  bool second_next_ = false;
  bool pending_ = false;
  int stat_holds_ = 0;
  int stat_age_ = 0;
  int stat_cells_ = 0;
  int stat_copies_ = 0;
  int stat_short_ = 0;
  int stat_many_ = 0;
  jx::SelDecision last_;
};

// ----------------------------------------------------------------------------
// Random traffic
// ----------------------------------------------------------------------------
struct Load {
  double enq_rate;      // per input and cycle
  double release_rate;  // per buffer and scheduling cycle
  double aged_rate;     // per queue and scheduling cycle
  double low_share;
  int max_fcn;
};

std::function<std::vector<Enq>(int)> random_enq(Bench& b, const Load& load) {
  return [&b, load](int) {
    std::vector<Enq> now;
    std::uniform_real_distribution<double> u(0.0, 1.0);
    for (int i = 0; i < kPorts; i++) {
      if (u(b.rng()) >= load.enq_rate || b.input_cells(i) >= kInputCells) continue;
      int cls = u(b.rng()) < load.low_share ? 1 : 0;
      int span = load.max_fcn < kPorts ? load.max_fcn : kPorts;
      int fcn = 1 + static_cast<int>(b.rng()() % static_cast<uint32_t>(span));
      now.push_back({i, cls, fcn});
    }
    return now;
  };
}

std::function<Release()> random_release(Bench& b, double rate) {
  return [&b, rate]() {
    Release r;
    std::uniform_real_distribution<double> u(0.0, 1.0);
    for (int m = 0; m < kPorts; m++) {
      int count = b.model().mb_count(m);
      bool g = count >= 1 && u(b.rng()) < rate;
      bool x = count >= (g ? 2 : 1) && u(b.rng()) < rate * 0.25;
      r.grant.push_back(g);
      r.unused.push_back(x);
    }
    return r;
  };
}

void random_aged(Bench& b, double rate) {
  std::uniform_real_distribution<double> u(0.0, 1.0);
  for (int i = 0; i < kPorts; i++)
    for (int c = 0; c < 2; c++)
      for (int f = 1; f <= kPorts; f++) b.set_aged(i, c, f, u(b.rng()) < rate);
}

int run_random(VerilatedContext* ctx, const std::string& name, uint32_t seed, int scs, bool age,
               int hold_limit) {
  Bench b(ctx, name, seed);
  b.set_age(age, hold_limit);
  // Sweep the load so that the buffers pass through empty, busy and full
  const Load loads[] = {
      {0.10, 0.90, 0.05, 0.3, kPorts},
      {0.30, 0.60, 0.10, 0.5, kPorts},
      {0.60, 0.20, 0.20, 0.5, kPorts},
      {0.50, 0.05, 0.30, 0.2, kPorts},
      {0.40, 0.95, 0.10, 0.5, 3},
      {0.30, 1.00, 0.05, 0.5, kPorts / 3},
      {0.50, 1.00, 0.02, 0.5, kPorts / 2},
  };
  const int kLoads = 7;
  int per = scs / kLoads;
  for (int n = 0; n < scs; n++) {
    const Load& load = loads[(n / per) % kLoads];
    if (age) random_aged(b, load.aged_rate);
    int stretch = (b.rng()() % 97 == 0) ? 1 + static_cast<int>(b.rng()() % 6) : 0;
    b.run_sc(random_enq(b, load), random_release(b, load.release_rate), stretch);
  }
  return b.errors();
}

// Short queues of small and middle FCNs, so that most decisions take many
// cells and run through several segments
int run_sparse(VerilatedContext* ctx, const std::string& name, uint32_t seed, int scs, bool age) {
  Bench b(ctx, name, seed);
  b.set_age(age, 2);
  const Load loads[] = {
      {0.06, 1.00, 0.05, 0.5, 4},
      {0.04, 1.00, 0.05, 0.5, 7},
      {0.03, 1.00, 0.05, 0.5, kPorts},
      {0.10, 0.70, 0.10, 0.5, 3},
  };
  int per = scs / 4;
  for (int n = 0; n < scs; n++) {
    const Load& load = loads[(n / per) % 4];
    if (age) random_aged(b, load.aged_rate);
    b.run_sc(random_enq(b, load), random_release(b, load.release_rate));
  }
  return b.errors();
}

// ----------------------------------------------------------------------------
// Directed cases
// ----------------------------------------------------------------------------
std::function<Release()> no_release() {
  return []() { return Release{}; };
}

// FCN-10 at input 0, FCN-10 and FCN-6 at input 1, capacity 16
int run_dr03(VerilatedContext* ctx) {
  Bench b(ctx, "dr03", 3);
  b.preload({{0, 0, 10}, {1, 0, 10}, {1, 0, 6}});
  b.run_sc(nullptr, no_release());
  if (b.last().total != 16) b.fail("model total " + std::to_string(b.last().total) + " not 16");
  return b.errors();
}

// Heads of FCN 9, 9, 4, 4, 2, 2 and 1 at inputs 1 to 7, capacity 16. Each
// segment stops at its second cell, so the walk runs through all four, and
// the last cell is taken by input 7 at level 1.
int run_four_segments(VerilatedContext* ctx) {
  Bench b(ctx, "four_segments", 8);
  b.preload({{1, 0, 9}, {2, 0, 9}, {3, 0, 4}, {4, 0, 4}, {5, 0, 2}, {6, 0, 2}, {7, 0, 1}});
  b.run_sc(nullptr, no_release());
  const jx::SelDecision& d = b.last();
  if (d.order.size() != 4 || d.total != 16 || !d.valid[7])
    b.fail("model decision does not reach the fourth segment");
  return b.errors();
}

// One, two and three cells without arrivals, every cell taken exactly once
int run_dr02(VerilatedContext* ctx) {
  Bench b(ctx, "dr02", 2);
  std::vector<Enq> cells;
  const int fcn = kPorts / 2;
  for (int n = 0; n < 1; n++) cells.push_back({0, 0, fcn});
  for (int n = 0; n < 2; n++) cells.push_back({1, 0, fcn});
  for (int n = 0; n < 3; n++) cells.push_back({2, 1, fcn});
  b.preload(cells);
  std::vector<int> taken(kPorts, 0);
  auto all_release = [&b]() {
    Release r;
    for (int m = 0; m < kPorts; m++) {
      r.grant.push_back(b.model().mb_count(m) >= 1);
      r.unused.push_back(false);
    }
    return r;
  };
  for (int n = 0; n < 10; n++) {
    b.run_sc(nullptr, all_release);
    for (int i = 0; i < kPorts; i++) taken[i] += b.last().valid[i] ? 1 : 0;
  }
  const int want[3] = {1, 2, 3};
  for (int i = 0; i < kPorts; i++) {
    int w = i < 3 ? want[i] : 0;
    if (taken[i] != w)
      b.fail("input " + std::to_string(i) + " taken " + std::to_string(taken[i]) + " want " +
             std::to_string(w));
  }
  return b.errors();
}

// One buffer held at 126 and one at 127
int run_dr11(VerilatedContext* ctx) {
  Bench b(ctx, "dr11", 11);
  const int low = 1;
  const int high = 2;
  int extra_done = 0;
  // Broadcast cells fill every buffer by one per decision, the others are
  // released at once, and one extra release keeps buffer low one behind.
  auto keep = [&b, &extra_done, low, high]() {
    Release r;
    for (int m = 0; m < kPorts; m++) {
      int count = b.model().mb_count(m);
      bool g = m != low && m != high && count >= 1;
      bool x = false;
      if (m == low && !extra_done && count >= 1) {
        g = true;
        extra_done = 1;
      }
      r.grant.push_back(g);
      r.unused.push_back(x);
    }
    return r;
  };
  auto broadcast = [&b](int t) {
    std::vector<Enq> now;
    if (t == 0 && b.input_cells(0) < 4) now.push_back({0, 0, kPorts});
    if (t == 0 && b.input_cells(1) < 4) now.push_back({1, 0, kPorts - 1});
    return now;
  };
  bool saw_126 = false;
  bool saw_127 = false;
  for (int n = 0; n < 140; n++) {
    b.run_sc(broadcast, keep);
    const jx::SelDecision& d = b.last();
    bool low_avail = (d.avail >> low) & 1u;
    bool high_avail = (d.avail >> high) & 1u;
    if (b.model().mb_count(high) >= 127 && !high_avail) saw_127 = true;
    if (b.model().mb_count(low) == 127 && low_avail && !high_avail) saw_126 = true;
  }
  if (!saw_126 || !saw_127) b.fail("buffers never reached 126 and 127 as planned");
  return b.errors();
}

// Contract worked example at four ports with inputs 2 and 3 idle
int run_worked(VerilatedContext* ctx) {
  Bench b(ctx, "worked", 4);
  if (kPorts != 4) return 0;
  b.preload({{0, 0, 3}, {0, 0, 2}, {1, 0, 2}});
  b.run_sc(nullptr, no_release());
  const jx::SelDecision& d0 = b.last();
  if (!(d0.valid[0] && d0.fcn[0] == 3 && !d0.valid[1] && d0.total == 3 && d0.ptr == 0))
    b.fail("D_0 is not input 0 at FCN 3 into buffers 0,1,2");
  b.run_sc(nullptr, no_release());
  const jx::SelDecision& d1 = b.last();
  if (!(d1.valid[0] && d1.valid[1] && d1.offset[0] == 0 && d1.offset[1] == 2 && d1.ptr == 3 &&
        d1.total == 4))
    b.fail("D_1 is not inputs 0 and 1 at FCN 2 into buffers 3,0,1,2");
  if (b.model().alloc_ptr() != 3) b.fail("pointer after D_1 is not 3");
  return b.errors();
}

// Every queue full
int run_full(VerilatedContext* ctx, bool age) {
  Bench b(ctx, age ? "full_aged" : "full", age ? 21 : 20);
  b.set_age(age, 3);
  std::vector<Enq> cells;
  const int depth = kInputCells / kQueues;
  for (int i = 0; i < kPorts; i++)
    for (int n = 0; n < depth; n++)
      for (int c = 0; c < 2; c++)
        for (int f = 1; f <= kPorts; f++) cells.push_back({i, c, f});
  b.preload(cells);
  const Load refill = {0.5, 0.0, 0.0, 0.5, kPorts};
  for (int n = 0; n < 400; n++) {
    if (age) random_aged(b, 0.3);
    b.run_sc(random_enq(b, refill), random_release(b, 0.5));
  }
  return b.errors();
}

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext* ctx = new VerilatedContext;
  ctx->commandArgs(argc, argv);
  int scs = 3000;
  for (int a = 1; a < argc; a++) {
    std::string s = argv[a];
    if (s.rfind("+scs=", 0) == 0) scs = std::atoi(s.c_str() + 5);
  }

  struct Test {
    std::string name;
    std::function<int()> run;
  };
  std::vector<Test> tests = {
      {"random_seed1", [&] { return run_random(ctx, "random_seed1", 1, scs, false, 0); }},
      {"random_seed2", [&] { return run_random(ctx, "random_seed2", 2, scs, false, 0); }},
      {"random_aged_seed3", [&] { return run_random(ctx, "random_aged_seed3", 3, scs, true, 4); }},
      {"random_aged_seed4", [&] { return run_random(ctx, "random_aged_seed4", 4, scs, true, 0); }},
      {"random_aged_seed5", [&] { return run_random(ctx, "random_aged_seed5", 5, scs, true, 64); }},
      {"dr03", [&] { return run_dr03(ctx); }},
      {"sparse_seed6", [&] { return run_sparse(ctx, "sparse_seed6", 6, scs, false); }},
      {"sparse_aged_seed7", [&] { return run_sparse(ctx, "sparse_aged_seed7", 7, scs, true); }},
      {"dr02", [&] { return run_dr02(ctx); }},
      {"dr11", [&] { return run_dr11(ctx); }},
      {"worked_example", [&] { return run_worked(ctx); }},
      {"full", [&] { return run_full(ctx, false); }},
      {"full_aged", [&] { return run_full(ctx, true); }},
  };
  if (kPorts != 4) tests.erase(tests.begin() + 10);
  if (kPorts != 16) tests.erase(tests.begin() + 5);
  if (kPorts == 16) tests.push_back({"four_segments", [&] { return run_four_segments(ctx); }});

  int passed = 0;
  int failed = 0;
  for (const Test& t : tests) {
    int e = t.run();
    std::printf("%s %s (%d ports)\n", e == 0 ? "PASS" : "FAIL", t.name.c_str(), kPorts);
    if (e == 0) passed++;
    else failed++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  delete ctx;
  return failed == 0 ? 0 : 1;
}
