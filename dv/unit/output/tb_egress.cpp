// ============================================================================
// tb_egress.cpp : egress scheduler and AXI source testbench
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>

#include "Vjx_egress.h"
#include "verilated.h"

namespace {

constexpr int kTokenShare = 256;
constexpr int kTokenCap = 512;
constexpr int kMinGap = 12;

uint32_t word_bits(uint32_t id, int word, int k) {
  if (k == 0) return (id << 2) | static_cast<uint32_t>(word);
  uint64_t x = (static_cast<uint64_t>(id) << 8) ^ (static_cast<uint64_t>(word) << 5) ^ static_cast<uint64_t>(k);
  x = (x ^ (x >> 31)) * 0x7fb5d329728ea185ull;
  return static_cast<uint32_t>(x ^ (x >> 29));
}

struct Cell {
  uint32_t id;
  int cls;
  bool bad[4];
};

// Scheduler state as the port description gives it
struct Reference {
  int token = 0;
  int credit[2] = {0, 0};
  int since_start = kMinGap;
  int cells = 0;
  int pending[2] = {0, 0};  // fetched, first beat not yet presented
  bool head_charged = false;
  bool first_sc = true;
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vjx_egress>(ctx_.get());
  }
  int run();

 private:
  void cycle();
  void reset(int cycles);
  void fail(const std::string& msg) {
    errors_++;
    if (errors_ <= 20)
      std::printf("MISMATCH cycle %llu: %s\n", static_cast<unsigned long long>(cycle_count_), msg.c_str());
  }
  int pct() { return static_cast<int>(rng_() % 100); }

  std::mt19937 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vjx_egress> top_;
  Reference ref_;
  uint64_t cycle_count_ = 0;
  int errors_ = 0;

  int phase_ = 5;
  int phase_next_ = 0;
  bool second_next_ = false;
  int idle_left_ = 0;
  int weight_ = 64;
  int ready_pct_ = 100;
  int return_pct_ = 10;
  int arrive_pct_ = 30;

  // Output buffer stand-in
  std::deque<Cell> queue_[2];
  uint32_t next_id_ = 1;
  bool read_armed_ = false;
  bool read_active_ = false;
  Cell read_cell_{};

  // AXI expectation
  bool expect_close_ = true;
  std::deque<Cell> sent_;
  int beat_ = 0;
  bool tuser_seen_ = false;
  int cells_done_[2] = {0, 0};
  int evt_cells_[2] = {0, 0};
  int evt_bad_ = 0;
  int bad_cells_ = 0;
  int starts_[2] = {0, 0};
  bool in_reset_ = false;
  bool load_now_ = false;
  bool load_due_ = false;
  int load_due_high_ = 0;
  int load_due_low_ = 0;
  bool seen_avail_[2] = {false, false};
  int load_high_ = 0;
  int load_low_ = 0;
};

void Bench::reset(int cycles) {
  top_->rst = 1;
  in_reset_ = true;
  for (int k = 0; k < cycles; k++) cycle();
  top_->rst = 0;
  in_reset_ = false;
  ref_ = Reference();
  load_due_ = false;
  seen_avail_[0] = false;
  seen_avail_[1] = false;
  expect_close_ = true;
  sent_.clear();
  beat_ = 0;
  read_armed_ = false;
  read_active_ = false;
  // The unit grid leaves reset at the start of the first SC of a slot
  phase_next_ = 0;
  second_next_ = false;
  idle_left_ = 0;
}

void Bench::cycle() {
  auto* t = top_.get();

  // Phase walk with an occasional stretched SC, one cycle ahead of the
  // phase that the unit shows
  // A stretch can move the slot start to the other SC, as a lock does
  phase_ = phase_next_;
  bool sc_start = phase_ == 0;
  if (idle_left_ > 0) {
    idle_left_--;
    phase_next_ = 6;
  } else if (phase_next_ == 5 && pct() < 4) {
    idle_left_ = static_cast<int>(rng_() % 3);
    phase_next_ = 6;
    if (pct() < 50) ref_.first_sc = !ref_.first_sc;
  } else if (phase_next_ >= 5) {
    phase_next_ = 0;
    second_next_ = !ref_.first_sc;
  } else {
    phase_next_++;
  }
  bool slot_start = sc_start && ref_.first_sc;
  t->sc_phase_next = phase_next_;
  t->sc_second_next = second_next_;
  t->cfg_weight = weight_;

  // Cells arriving in the class queues
  if (pct() < arrive_pct_) {
    Cell c{};
    c.id = next_id_++;
    c.cls = static_cast<int>(rng_() & 1);
    for (int w = 0; w < 4; w++) c.bad[w] = pct() < 2;
    queue_[c.cls].push_back(c);
  }
  t->ob_avail = (queue_[0].empty() ? 0 : 1) | (queue_[1].empty() ? 0 : 2);

  // Read words in phases 2..5 of the SC after the request
  if (sc_start && read_armed_) {
    read_armed_ = false;
    read_active_ = true;
  }
  t->ob_word_valid = 0;
  t->ob_word_bad = 0;
  if (read_active_ && phase_ >= 2 && phase_ <= 5) {
    int w = phase_ - 2;
    t->ob_word_valid = 1;
    t->ob_word_bad = read_cell_.bad[w];
    for (int k = 0; k < 16; k++) t->ob_word[k] = word_bits(read_cell_.id, w, k);
    if (w == 3) read_active_ = false;
  }

  // Credits and tready
  t->cfg_credit_load = load_now_;
  t->cfg_credit_value = static_cast<uint16_t>((load_low_ << 8) | load_high_);
  int ret = 0;
  if (!in_reset_) {
    if (pct() < return_pct_) ret |= 1;
    if (pct() < return_pct_) ret |= 2;
  }
  t->credit_return = ret;
  t->m_axis_tready = pct() < ready_pct_;

  t->clk = 0;
  t->eval();

  if (in_reset_) {
    if (t->m_axis_tvalid) fail("tvalid during reset");
    // The event of a cell whose last beat left just before the reset
    // shows in the first reset cycle
    if (t->evt_valid) evt_cells_[t->evt_class]++;
    if (t->evt_bad) evt_bad_++;
    t->clk = 1;
    t->eval();
    cycle_count_++;
    return;
  }

  // Cell start against the reference pick
  // The pick is made in phase 4 from the queues seen then, and a request
  // leaves in phase 5
  bool high_ok = seen_avail_[0] && ref_.credit[0] > ref_.pending[0];
  bool low_ok = seen_avail_[1] && ref_.credit[1] > ref_.pending[1];
  bool window = phase_ == 5 && ref_.since_start >= kMinGap && ref_.cells < 2;
  bool want = window && (high_ok || low_ok);
  int want_cls = (low_ok && (ref_.token >= kTokenShare || !high_ok)) ? 1 : 0;
  char buf[200];
  if (t->ob_req != want || (want && t->ob_req_class != want_cls)) {
    std::snprintf(buf, sizeof buf, "start %d class %d, reference %d class %d (token %d credits %d/%d)", t->ob_req,
                  t->ob_req_class, want, want_cls, ref_.token, ref_.credit[0], ref_.credit[1]);
    fail(buf);
  }

  // A cell takes its credit in the first cycle its first beat is presented,
  // from the loaded count when a load falls in that cycle
  int base[2] = {ref_.credit[0], ref_.credit[1]};
  if (load_due_) {
    base[0] = load_due_high_;
    base[1] = load_due_low_;
  }
  int charge_cls = -1;
  if (t->m_axis_tvalid && !expect_close_ && beat_ == 0 && !ref_.head_charged && !sent_.empty()) {
    charge_cls = sent_.front().cls;
    if (base[charge_cls] == 0) fail("first beat presented without a downstream credit");
  }

  // AXI beats
  bool done = false;
  if (t->m_axis_tvalid && t->m_axis_tready) {
    uint32_t d0 = t->m_axis_tdata[0];
    if (expect_close_) {
      bool zero = true;
      for (int k = 0; k < 8; k++) zero = zero && t->m_axis_tdata[k] == 0;
      if (!zero || !t->m_axis_tlast || !t->m_axis_tuser) fail("closing beat after reset is wrong");
      expect_close_ = false;
    } else if (sent_.empty()) {
      fail("beat with no cell requested");
    } else {
      const Cell& c = sent_.front();
      int w = beat_ / 2;
      int half = beat_ % 2;
      for (int k = 0; k < 8; k++) {
        if (t->m_axis_tdata[k] != word_bits(c.id, w, half * 8 + k)) {
          std::snprintf(buf, sizeof buf, "cell %u beat %d data (got %08x)", c.id, beat_, d0);
          fail(buf);
          break;
        }
      }
      bool any_bad = c.bad[0] || c.bad[1] || c.bad[2] || c.bad[3];
      if (t->m_axis_tlast != (beat_ == 7)) fail("tlast not on beat 7");
      if (t->m_axis_tuser != (beat_ == 7 && any_bad)) fail("tuser wrong");
      beat_++;
      if (beat_ == 8) {
        beat_ = 0;
        cells_done_[c.cls]++;
        if (any_bad) bad_cells_++;
        sent_.pop_front();
        done = true;
      }
    }
  }
  if (t->evt_valid) evt_cells_[t->evt_class]++;
  if (t->evt_bad) evt_bad_++;

  // Request bookkeeping
  if (t->ob_req) {
    int cls = t->ob_req_class;
    if (queue_[cls].empty()) {
      fail("start on an empty class");
    } else {
      read_cell_ = queue_[cls].front();
      queue_[cls].pop_front();
      sent_.push_back(read_cell_);
      read_armed_ = true;
      starts_[cls]++;
    }
  }

  // Reference update for this edge
  if (slot_start) ref_.token = std::min(kTokenCap, ref_.token + weight_);
  if (sc_start) ref_.first_sc = !ref_.first_sc;
  // A credit write takes effect in the cycle after its pulse
  load_due_ = load_now_;
  load_due_high_ = load_high_;
  load_due_low_ = load_low_;
  load_now_ = false;
  seen_avail_[0] = !queue_[0].empty();
  seen_avail_[1] = !queue_[1].empty();
  for (int c = 0; c < 2; c++) {
    ref_.credit[c] = base[c];
    if ((ret >> c) & 1) ref_.credit[c] = std::min(255, ref_.credit[c] + 1);
  }
  if (charge_cls >= 0) {
    ref_.credit[charge_cls] = std::max(0, ref_.credit[charge_cls] - 1);
    ref_.pending[charge_cls]--;
    ref_.head_charged = true;
  }
  if (done) ref_.head_charged = false;
  if (want) {
    ref_.pending[want_cls]++;
    if (want_cls == 1) ref_.token = std::max(0, ref_.token - kTokenShare);
    ref_.since_start = 0;
    ref_.cells++;
  }
  ref_.since_start = std::min(kMinGap, ref_.since_start + 1);
  if (done) ref_.cells--;

  t->clk = 1;
  t->eval();
  cycle_count_++;
}

int Bench::run() {
  reset(6);

  // No credit, no start
  return_pct_ = 0;
  for (int k = 0; k < 200; k++) cycle();
  if (starts_[0] + starts_[1] != 0) fail("start without a credit load");

  struct Mode {
    int ready, ret, arrive, weight, cycles;
  };
  const Mode modes[] = {{100, 20, 30, 64, 4000}, {40, 20, 40, 128, 4000}, {100, 3, 60, 32, 4000},
                        {70, 30, 50, 255, 4000}, {100, 50, 80, 0, 4000}};
  int m = 0;
  for (const Mode& md : modes) {
    ready_pct_ = md.ready;
    return_pct_ = md.ret;
    arrive_pct_ = md.arrive;
    weight_ = md.weight;

    // Credit load, a return in the same cycle adds one
    load_now_ = true;
    load_high_ = 4 + static_cast<int>(rng_() % 8);
    load_low_ = 4 + static_cast<int>(rng_() % 8);
    for (int k = 0; k < md.cycles; k++) {
      // Reloads in mid-traffic, some to zero, while returns are still coming
      if (k % 997 == 500) {
        load_now_ = true;
        load_high_ = (k % 3 == 0) ? 0 : static_cast<int>(rng_() % 6);
        load_low_ = (k % 2 == 0) ? 0 : static_cast<int>(rng_() % 6);
      }
      cycle();
    }
    m++;
    if (m == 3) {
      // Reset in mid-traffic: the cell in flight is cut, the close beat follows
      reset(4);
      int keep = return_pct_;
      return_pct_ = 0;
      for (int k = 0; k < 100; k++) cycle();
      return_pct_ = keep;
      if (!sent_.empty()) fail("start after reset before a credit load");
    }
  }

  // Drain
  ready_pct_ = 100;
  arrive_pct_ = 0;
  return_pct_ = 50;
  int done_before = cells_done_[0] + cells_done_[1];
  bool backlog = queue_[0].size() + queue_[1].size() >= 250;
  for (int k = 0; k < 3000; k++) cycle();
  if (backlog && cells_done_[0] + cells_done_[1] - done_before < 200) fail("egress slow to drain after the reloads");

  // One cycle without beats, for the event of the last cell sent
  ready_pct_ = 0;
  cycle();

  std::printf("starts high %d low %d, cells out high %d low %d, bad %d, events %d/%d bad %d\n", starts_[0],
              starts_[1], cells_done_[0], cells_done_[1], bad_cells_, evt_cells_[0], evt_cells_[1], evt_bad_);
  if (evt_cells_[0] != cells_done_[0] || evt_cells_[1] != cells_done_[1] || evt_bad_ != bad_cells_)
    fail("cell events differ from cells sent");
  if (sent_.size() > 2) fail("more than two cells fetched ahead of the AXI source");
  if (errors_ || ctx_->gotError()) {
    std::printf("FAIL: %d mismatches\n", errors_);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  for (int k = 1; k < argc; k++)
    if (std::strncmp(argv[k], "--seed=", 7) == 0) seed = static_cast<uint32_t>(std::strtoul(argv[k] + 7, nullptr, 0));
  Bench bench(seed);
  return bench.run();
}
