// ============================================================================
// tb_output.cpp : resequencer and output buffer unit testbench
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_output_top.h"
#include "Vtb_output_top___024root.h"
#include "jx_reseq_model.h"
#include "verilated.h"

#ifndef JX_NUM_PORTS
#define JX_NUM_PORTS 16
#endif

namespace {

// ----------------------------------------------------------------------------
// Sizes
// ----------------------------------------------------------------------------
constexpr int kPorts = JX_NUM_PORTS;
constexpr int kPortBits = (kPorts <= 2) ? 1 : (kPorts <= 4) ? 2 : (kPorts <= 8) ? 3 : (kPorts <= 16) ? 4 : 5;
constexpr int kSeqMask = 4095;
constexpr int kCells = 128;
constexpr int kDataWords32 = 16;  // 512 bits
constexpr int kLossTimeout = 24;
constexpr int kAheadWindow = 24;

uint64_t mix64(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

// Word b of a delivery: the uid and word index in the low 32 bits, the rest
// a hash of both.
uint32_t word_bits(uint32_t uid, int word, int k) {
  if (k == 0) return (uid << 2) | static_cast<uint32_t>(word);
  return static_cast<uint32_t>(mix64((static_cast<uint64_t>(uid) << 8) ^ (word << 5) ^ k));
}

struct Copy {
  int input = 0;
  int cls = 0;
  int seq = 0;
  bool kill = false;
  bool anon = false;
  int kill_word = 0;
  uint32_t uid = 0;
  bool inj_single = false;
  bool inj_double = false;
  int mb = -1;             // middle buffer, chosen when written
  bool queued = false;     // in the write queue or a buffer
  uint64_t written_sc = 0;
};

enum class StepKind { kDeliver, kWrite, kWait, kReads, kQuiet, kRandom, kReset, kMark };

struct Step {
  StepKind kind;
  Copy copy;
  int count = 0;
  const char* name = "";
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed), model_(kPorts) {
    ctx_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vtb_output_top>(ctx_.get());
    next_issue_.assign(kPorts * 2, 0);
    pending_.assign(kPorts * 2, {});
    released_.assign(kPorts * 2, {});
  }

  int run();

 private:
  // --------------------------------------------------------------------------
  // Pair bookkeeping
  // --------------------------------------------------------------------------
  static int pair(int input, int cls) { return cls * kPorts + input; }

  int issue(int input, int cls) {
    int p = pair(input, cls);
    int s = next_issue_[p];
    next_issue_[p] = (s + 1) & kSeqMask;
    pending_[p].push_back(s);
    return s;
  }

  // A copy issued in random traffic is written at once into a random buffer
  void issue_written(int input, int cls) {
    Copy c = take(input, cls, issue(input, cls));
    c.mb = static_cast<int>(rng_() % kPorts);
    write_copy(c);
  }

  Copy take(int input, int cls, int seq) {
    auto& pend = pending_[pair(input, cls)];
    for (size_t k = 0; k < pend.size(); k++) {
      if (pend[k] == seq) {
        pend.erase(pend.begin() + static_cast<long>(k));
        break;
      }
    }
    Copy c;
    c.input = input;
    c.cls = cls;
    c.seq = seq;
    c.uid = ++uid_;
    return c;
  }

  void script_deliver(const Copy& c) { script_.push_back({StepKind::kDeliver, c, 0}); }
  void script_write(Copy& c, int mb) {
    c.mb = mb % kPorts;
    script_.push_back({StepKind::kWrite, c, 0});
  }
  void script_mark() { script_.push_back({StepKind::kMark, Copy(), 0}); }
  void script_wait(int sc) { script_.push_back({StepKind::kWait, Copy(), sc}); }
  void script_reads(int on) { script_.push_back({StepKind::kReads, Copy(), on}); }
  void script_quiet(const char* name) { script_.push_back({StepKind::kQuiet, Copy(), 0, name}); }
  void script_random(int sc) { script_.push_back({StepKind::kRandom, Copy(), sc}); }
  void script_reset() { script_.push_back({StepKind::kReset, Copy(), 0}); }
  void reset_all(int cycles);

  void build_script();
  bool pick_random(Copy& out);
  bool pick_head(Copy& out, bool reserve_only);
  void write_copy(Copy& c);
  void write_sc();
  bool visible(const Copy& c) const { return c.queued && c.written_sc + 2 <= sc_count_ && c.written_sc != 0; }
  bool find_buffered(uint32_t uid, int* mb, size_t* pos) const;
  void head_answer();
  int head_ok() const;
  bool buffers_empty() const;
  bool credit_allows(const Copy& c) const;
  void cycle();
  void drive_delivery();
  void observe();
  void check_read();
  void check_quiet(const char* where);
  void fail(const std::string& msg);

  int lost_sum(int cls) {
    int n = 0;
    for (int i = 0; i < kPorts; i++) n += top_->rootp->tb_output_top__DOT__u_dut__DOT__u_loss__DOT__lost_reg[pair(i, cls)];
    return n;
  }

  std::mt19937 rng_;
  jx::ReseqModel model_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vtb_output_top> top_;

  std::vector<int> next_issue_;
  std::vector<std::vector<int>> pending_;

  // Middle buffers of this output: one VOQ per (buffer, class), filled in
  // write order from one queue, at most one copy per buffer and SC
  std::vector<std::deque<Copy>> voq_ = std::vector<std::deque<Copy>>(kPorts * 2);
  std::deque<Copy> write_q_;
  uint64_t sc_count_ = 0;
  uint32_t cp_valid_ = 0;
  uint32_t cp_class_ = 0;
  uint32_t ahead_next_ = 0;
  bool draining_ = false;

  // Trickle case: pair under test, the cycle its last held copy was filed
  // and the cycle of its skip
  int mark_pair_ = -1;
  uint64_t mark_cycle_ = 0;
  uint64_t mark_skip_ = 0;
  std::vector<std::deque<jx::ReseqOut>> released_;
  std::vector<int> outstanding_pair_ = std::vector<int>(kPorts * 2, 0);
  int lazy_mb_ = 0;
  std::map<uint32_t, Copy> delivered_;
  std::deque<Step> script_;
  uint32_t uid_ = 0;

  // Timing grid
  uint64_t cycle_count_ = 0;
  int phase_ = 0;
  int phase_next_ = 0;
  bool second_next_ = false;
  int idle_left_ = 0;

  // Delivery in flight
  bool dl_active_ = false;
  int dl_src_ = 0;
  Copy dl_copy_;

  // Credits as the matcher sees them. A return in SC k is usable by the
  // match of SC k+1, which is delivered in SC k+2.
  int credits_ = kCells;
  int returns_next_cycle_ = 0;
  int returns_this_sc_ = 0;
  int returns_last_sc_ = 0;
  int returns_pending() const { return returns_next_cycle_ + returns_this_sc_ + returns_last_sc_; }
  int outstanding_cls_[2] = {0, 0};

  // Egress reads
  bool reads_on_ = true;
  int read_pct_ = 60;
  bool rd_pending_ = false;
  int rd_class_ = 0;
  // A request in phase 5 can meet the last word of the read before it
  bool rd_queued_ = false;
  int rd_queued_class_ = 0;
  int rd_words_ = 0;
  uint32_t rd_data_[4][kDataWords32] = {};
  bool rd_bad_[4] = {};

  // Injection
  int inj_pending_ = 0;  // 1 single, 2 double, armed for the next delivery

  // Random traffic
  int random_left_ = 0;
  int kill_pct_ = 0;
  int anon_pct_ = 0;
  int deliver_pct_ = 70;

  // Script state
  int wait_left_ = 0;
  bool hold_ = false;
  bool in_reset_ = false;
  int resets_ = 0;
  bool lost_diverged_ = false;
  bool bc_prev_valid_ = false;
  int bc_prev_input_ = 0;
  int bc_prev_class_ = 0;
  int bc_prev_expected_ = 0;
  std::vector<bool> ahead_seen_ = std::vector<bool>(kPorts * 2, false);
  Copy last_;
  int quiet_count_ = 0;

  // Event counts
  int evt_late_ = 0;
  int evt_kill_ = 0;
  int evt_loss_ = 0;
  int evt_corr_ = 0;
  int evt_uncorr_ = 0;
  int evt_fatal_ = 0;
  int exp_corr_ = 0;
  int exp_uncorr_ = 0;
  int cells_read_ = 0;
  int errors_ = 0;
  int loss_fires_ = 0;
  int ahead_fires_ = 0;
};

void Bench::fail(const std::string& msg) {
  errors_++;
  if (errors_ <= 20) std::printf("MISMATCH cycle %llu: %s\n", static_cast<unsigned long long>(cycle_count_), msg.c_str());
}

// ----------------------------------------------------------------------------
// Directed cases, then random traffic
// ----------------------------------------------------------------------------
void Bench::build_script() {
  // In order on every pair
  for (int r = 0; r < 3; r++)
    for (int cls = 0; cls < 2; cls++)
      for (int i = 0; i < kPorts; i++) script_deliver(take(i, cls, issue(i, cls)));
  script_quiet("in-order");

  // Chain of 30 held cells, delivered in reverse
  {
    std::vector<int> s;
    for (int k = 0; k < 31; k++) s.push_back(issue(1, 0));
    script_reads(0);
    for (int k = 30; k >= 1; k--) script_deliver(take(1, 0, s[k]));
    script_wait(4);
    script_reads(1);
    script_deliver(take(1, 0, s[0]));
    script_quiet("chain");
  }

  // Kill tokens, in order and early
  {
    int i = 2 % kPorts;
    std::vector<int> s;
    for (int k = 0; k < 5; k++) s.push_back(issue(i, 1));
    Copy c = take(i, 1, s[0]);
    c.kill = true;
    c.kill_word = 3;
    script_deliver(c);
    c = take(i, 1, s[2]);
    c.kill = true;
    c.kill_word = 0;
    script_deliver(c);
    script_deliver(take(i, 1, s[3]));
    c = take(i, 1, s[4]);
    c.kill = true;
    c.kill_word = 1;
    script_deliver(c);
    script_deliver(take(i, 1, s[1]));
    script_quiet("kill");
  }

  // Anonymous token, then the loss timeout skips the missing number
  {
    int i = 3 % kPorts;
    int lost = issue(i, 0);
    int a = issue(i, 0);
    int b = issue(i, 0);
    Copy cl = take(i, 0, lost);
    cl.anon = true;
    Copy ca = take(i, 0, a);
    Copy cb = take(i, 0, b);
    script_write(cl, 0);
    script_write(ca, 1);
    script_write(cb, 2);
    script_deliver(cl);
    script_deliver(cb);
    script_deliver(ca);
    script_quiet("anon-loss");
  }

  // A copy that waits long in its middle buffer is not skipped. The number
  // that was really lost is skipped once that copy has arrived.
  {
    int i = 4 % kPorts;
    int slow = issue(i, 0);
    int lost = issue(i, 0);
    int held = issue(i, 0);
    Copy cs = take(i, 0, slow);
    Copy cl = take(i, 0, lost);
    cl.anon = true;
    Copy ch = take(i, 0, held);
    script_write(cs, 0);
    script_write(cl, 1);
    script_write(ch, 2);
    script_deliver(cl);
    script_deliver(ch);
    script_wait(40);
    script_deliver(cs);
    script_quiet("slow");
  }

  // A trickle of the same class from another input, one copy every 10 SCs,
  // does not put the skip off. It comes within the timer of the last copy
  // held back for the lost number.
  {
    int a = 5 % kPorts;
    int t = 8 % kPorts;
    std::vector<Copy> burst;
    for (int k = 0; k < 7; k++) {
      Copy c = take(a, 0, issue(a, 0));
      c.anon = (k == 0);
      script_write(c, 3 + k);
      burst.push_back(c);
    }
    for (const Copy& c : burst) script_deliver(c);
    script_mark();
    for (int k = 0; k < 40; k++) {
      script_deliver(take(t, 0, issue(t, 0)));
      script_wait(9);
    }
    script_quiet("trickle");
  }

  // Full output buffer with the reserve in use
  {
    int i6 = 6 % kPorts;
    int i7 = 7 % kPorts;
    std::vector<int> s;
    for (int k = 0; k < 127; k++) s.push_back(issue(i6, 1));
    script_reads(0);
    for (int k = 1; k < 127; k++) script_deliver(take(i6, 1, s[k]));
    script_deliver(take(i7, 0, issue(i7, 0)));
    script_deliver(take(i7, 1, issue(i7, 1)));
    script_wait(6);
    script_reads(1);
    script_deliver(take(i6, 1, s[0]));
    script_quiet("full");
  }

  // Both ends of the sequence window: 2047 ahead is held, 2048 behind is late
  {
    int i = 9 % kPorts;
    std::vector<int> s;
    for (int k = 0; k < 2048; k++) s.push_back(issue(i, 1));
    script_deliver(take(i, 1, s[2047]));
    for (int k = 0; k < 2047; k++) script_deliver(take(i, 1, s[k]));
    Copy c;
    c.input = i;
    c.cls = 1;
    c.seq = s[0];
    c.uid = ++uid_;
    script_deliver(c);
    script_quiet("window");
  }

  // Random traffic with a reset in the middle of it
  script_random(3000);
  script_reset();
  script_random(3000);
  script_quiet("random");
}

// A copy may take a shared slot, or a reserved slot when it is in order or
// behind for the model.
bool Bench::credit_allows(const Copy& c) const {
  if (credits_ > 2) return true;
  if (credits_ <= 0) return false;
  if (c.anon) return false;
  int ahead = (c.seq - model_.expected(c.input, c.cls)) & kSeqMask;
  return ahead == 0 || ahead >= 2048;
}

bool Bench::pick_random(Copy& out) {
  std::uniform_int_distribution<int> pct(0, 99);
  // Busy and sparse stretches, so loss timers get room to run
  if (random_left_ % 300 == 0) deliver_pct_ = (deliver_pct_ == 85) ? 15 : 85;

  // Every pair keeps a few copies written ahead of its deliveries
  int p = std::uniform_int_distribution<int>(0, kPorts * 2 - 1)(rng_);
  while (outstanding_pair_[p] < kAheadWindow / 3) issue_written(p % kPorts, p / kPorts);

  if (pct(rng_) >= deliver_pct_) return false;
  return pick_head(out, credits_ <= 2);
}

// ----------------------------------------------------------------------------
// Middle buffers
// ----------------------------------------------------------------------------
void Bench::write_copy(Copy& c) {
  std::uniform_int_distribution<int> pct(0, 99);
  if (random_left_ > 0) {
    if (pct(rng_) < kill_pct_) {
      c.kill = true;
      c.kill_word = std::uniform_int_distribution<int>(0, 3)(rng_);
    } else if (pct(rng_) < anon_pct_) {
      c.anon = true;
    }
  }
  outstanding_pair_[pair(c.input, c.cls)]++;
  write_q_.push_back(c);
}

// Copies leave the write queue in its order, one per buffer and SC
void Bench::write_sc() {
  cp_valid_ = 0;
  cp_class_ = 0;
  uint32_t used = 0;
  while (!write_q_.empty()) {
    Copy c = write_q_.front();
    if ((used >> c.mb) & 1u) break;
    if (voq_[c.mb * 2].size() + voq_[c.mb * 2 + 1].size() >= static_cast<size_t>(kCells - 1)) break;
    used |= 1u << c.mb;
    c.queued = true;
    c.written_sc = sc_count_;
    cp_valid_ |= 1u << c.mb;
    if (c.cls) cp_class_ |= 1u << c.mb;
    model_.buffer_write(c.mb, c.input, c.cls, c.seq);
    voq_[c.mb * 2 + c.cls].push_back(c);
    write_q_.pop_front();
  }
}

bool Bench::find_buffered(uint32_t uid, int* mb, size_t* pos) const {
  for (int v = 0; v < kPorts * 2; v++)
    for (size_t k = 0; k < voq_[v].size(); k++)
      if (voq_[v][k].uid == uid) {
        *mb = v / 2;
        *pos = k;
        return true;
      }
  return false;
}

bool Bench::buffers_empty() const {
  if (!write_q_.empty()) return false;
  for (const auto& q : voq_)
    if (!q.empty()) return false;
  return true;
}

// A head that can be delivered now, from a random buffer. Near the credit
// limit only a head in order or behind, which may use the reserve.
bool Bench::pick_head(Copy& out, bool reserve_only) {
  std::vector<int> ok;
  for (int v = 0; v < kPorts * 2; v++) {
    if (voq_[v].empty() || !visible(voq_[v].front())) continue;
    const Copy& h = voq_[v].front();
    if (reserve_only && credits_ > 0 && !h.anon) {
      int ahead = (h.seq - model_.expected(h.input, h.cls)) & kSeqMask;
      if (ahead != 0 && ahead < 2048) continue;
    }
    if (!credit_allows(h)) continue;
    ok.push_back(v);
  }
  if (ok.empty()) return false;
  int v = ok[std::uniform_int_distribution<size_t>(0, ok.size() - 1)(rng_)];
  out = voq_[v].front();
  voq_[v].pop_front();
  return true;
}

// The VOQ head of (buffer, class) as the middle buffer compares it: the
// granted head in phase 0 of its delivery SC, none in phases 1 to 4, and a
// copy only from the SC after its write, when it is linked.
namespace {
const Copy* head_of(const std::deque<Copy>& q, bool dl_here, const Copy& dl_copy, int phase, uint64_t sc) {
  if (dl_here) {
    if (phase == 0) return &dl_copy;
    if (phase <= 4) return nullptr;
  }
  if (q.empty() || q.front().written_sc >= sc) return nullptr;
  return &q.front();
}
}  // namespace

// Answer to the broadcast on the bus in this cycle, driven in the next
void Bench::head_answer() {
  auto* t = top_.get();
  ahead_next_ = 0;
  if (!t->bc_valid) return;
  int input = t->bc_input;
  int cls = t->bc_class;
  int exp = t->bc_expected;
  for (int m = 0; m < kPorts; m++) {
    bool dl_here = dl_active_ && dl_src_ == m && dl_copy_.cls == cls;
    const Copy* h = head_of(voq_[m * 2 + cls], dl_here, dl_copy_, phase_, sc_count_);
    if (!h || h->anon || h->input != input) continue;
    int d = (h->seq - exp) & kSeqMask;
    if (d >= 1 && d < 2048) ahead_next_ |= 1u << m;
  }
}

// A head that is in order, behind or anonymous, per class
int Bench::head_ok() const {
  int ok = 0;
  for (int m = 0; m < kPorts; m++)
    for (int cls = 0; cls < 2; cls++) {
      bool dl_here = dl_active_ && dl_src_ == m && dl_copy_.cls == cls;
      const Copy* h = head_of(voq_[m * 2 + cls], dl_here, dl_copy_, phase_, sc_count_);
      if (!h) continue;
      int d = (h->seq - model_.expected(h->input, cls)) & kSeqMask;
      if (h->anon || d == 0 || d >= 2048) ok |= 1 << cls;
    }
  return ok;
}

// ----------------------------------------------------------------------------
// Delivery driving, one SC per copy
// ----------------------------------------------------------------------------
void Bench::drive_delivery() {
  auto* t = top_.get();
  for (int w = 0; w < kPorts; w++) {
    // Other middle buffers carry unrelated traffic
    uint32_t r = static_cast<uint32_t>(rng_());
    if (r & 1) t->mb_dl_valid |= (1u << w);
    else t->mb_dl_valid &= ~(1u << w);
    if (r & 2) t->mb_dl_word_valid |= (1u << w);
    else t->mb_dl_word_valid &= ~(1u << w);
    if (r & 4) t->mb_dl_word_kill |= (1u << w);
    else t->mb_dl_word_kill &= ~(1u << w);
    if (r & 8) t->mb_dl_anon |= (1u << w);
    else t->mb_dl_anon &= ~(1u << w);
    if (r & 16) t->mb_dl_class |= (1u << w);
    else t->mb_dl_class &= ~(1u << w);
    for (int k = 0; k < kDataWords32; k++) t->mb_dl_data[w * kDataWords32 + k] = static_cast<uint32_t>(rng_());
  }
  uint64_t in_bits = 0;
  for (int w = 0; w < kPorts; w++) in_bits |= static_cast<uint64_t>(rng_() & (kPorts - 1)) << (w * kPortBits);
  t->mb_dl_input = in_bits;
  for (int w = 0; w < kPorts * 12 / 32 + 1; w++) t->mb_dl_seq[w] = static_cast<uint32_t>(rng_());

  if (!dl_active_) return;
  int m = dl_src_;
  const Copy& c = dl_copy_;
  auto set_bit = [](auto& v, int b, bool on) {
    if (on) v |= (1u << b);
    else v &= ~(1u << b);
  };
  bool desc = phase_ >= 1 && phase_ <= 5;
  set_bit(t->mb_dl_valid, m, desc);
  set_bit(t->mb_dl_class, m, c.cls);
  set_bit(t->mb_dl_anon, m, desc && c.anon);
  int in = c.input;
  int seq = c.anon ? static_cast<int>(rng_() & kSeqMask) : c.seq;
  uint64_t mask = static_cast<uint64_t>(kPorts - 1) << (m * kPortBits);
  t->mb_dl_input = (t->mb_dl_input & ~mask) | (static_cast<uint64_t>(in) << (m * kPortBits));
  for (int b = 0; b < 12; b++) {
    int bit = m * 12 + b;
    uint32_t& wd = t->mb_dl_seq[bit / 32];
    if ((seq >> b) & 1) wd |= (1u << (bit % 32));
    else wd &= ~(1u << (bit % 32));
  }
  // Word b in phase b+2
  int word = phase_ - 2;
  bool wv = word >= 0 && word <= 3;
  set_bit(t->mb_dl_word_valid, m, wv);
  set_bit(t->mb_dl_word_kill, m, wv && c.kill && word == c.kill_word);
  if (wv)
    for (int k = 0; k < kDataWords32; k++) t->mb_dl_data[m * kDataWords32 + k] = word_bits(c.uid, word, k);
}

// ----------------------------------------------------------------------------
// One clock cycle
// ----------------------------------------------------------------------------
void Bench::cycle() {
  auto* t = top_.get();
  std::uniform_int_distribution<int> pct(0, 99);

  // Phase walk with an occasional stretched SC, one cycle ahead of the
  // phase that the unit shows
  phase_ = phase_next_;
  bool sc_start = phase_ == 0;
  if (idle_left_ > 0) {
    idle_left_--;
    phase_next_ = 6;
  } else if (phase_next_ == 5 || phase_next_ == 6) {
    if (phase_next_ == 5 && pct(rng_) < 4) {
      idle_left_ = 1 + pct(rng_) % 3;
      idle_left_--;
      phase_next_ = 6;
    } else {
      phase_next_ = 0;
      second_next_ = !second_next_;
    }
  } else {
    phase_next_++;
  }
  t->sc_phase_next = phase_next_;
  t->sc_second_next = second_next_;

  // Credit returns move on one SC at every SC start
  if (sc_start) {
    credits_ += returns_last_sc_;
    returns_last_sc_ = returns_this_sc_;
    returns_this_sc_ = 0;
  }
  returns_this_sc_ += returns_next_cycle_;
  returns_next_cycle_ = 0;

  // Writes into the middle buffers, held for the SC
  if (sc_start) {
    sc_count_++;
    if (!in_reset_) write_sc();
  }
  t->mb_cp_valid = cp_valid_;
  t->mb_cp_class = cp_class_;

  // New delivery at the start of an SC
  if (sc_start) {
    dl_active_ = false;
    if (hold_) {
      // Quiet point, nothing new
    } else if (wait_left_ > 0) {
      wait_left_--;
    } else {
      while (!script_.empty() && (script_.front().kind == StepKind::kReads ||
                                  script_.front().kind == StepKind::kWrite ||
                                  script_.front().kind == StepKind::kMark)) {
        Step& st = script_.front();
        if (st.kind == StepKind::kReads) reads_on_ = st.count != 0;
        if (st.kind == StepKind::kWrite) write_copy(st.copy);
        if (st.kind == StepKind::kMark) {
          mark_pair_ = pair(last_.input, last_.cls);
          mark_cycle_ = cycle_count_;
          mark_skip_ = 0;
        }
        script_.pop_front();
      }
      Copy c;
      bool have = false;
      if (random_left_ > 0) {
        random_left_--;
        have = pick_random(c);
      } else if (draining_) {
        have = pick_head(c, credits_ <= 2);
      } else if (!script_.empty()) {
        Step& st = script_.front();
        if (st.kind == StepKind::kDeliver) {
          // Scripted copies are written in script order a few deliveries
          // ahead, unless the script wrote them already, and each is
          // delivered from its buffer once visible
          int ahead = 0;
          for (size_t k = 0; k < script_.size() && ahead < 4; k++) {
            const Step& next = script_[k];
            if (next.kind == StepKind::kWait) continue;
            if (next.kind != StepKind::kDeliver) break;
            ahead++;
            int wmb = 0;
            size_t wpos = 0;
            bool known = find_buffered(next.copy.uid, &wmb, &wpos);
            for (const Copy& w : write_q_)
              if (w.uid == next.copy.uid) known = true;
            if (!known) {
              Copy w = next.copy;
              if (w.mb < 0) w.mb = lazy_mb_++ % kPorts;
              write_copy(w);
            }
          }
          int mb = 0;
          size_t pos = 0;
          if (find_buffered(st.copy.uid, &mb, &pos)) {
            Copy& live = voq_[mb * 2 + st.copy.cls][pos];
            if (visible(live) && credit_allows(live)) {
              c = live;
              voq_[mb * 2 + st.copy.cls].erase(voq_[mb * 2 + st.copy.cls].begin() + static_cast<long>(pos));
              have = true;
              script_.pop_front();
            }
          }
        } else if (st.kind == StepKind::kWait) {
          wait_left_ = st.count;
          script_.pop_front();
        } else if (st.kind == StepKind::kRandom) {
          random_left_ = st.count;
          kill_pct_ = 3;
          anon_pct_ = 1;
          script_.pop_front();
        }
      }
      if (have) {
        if (!credit_allows(c)) fail("testbench picked a copy without credit");
        credits_--;
        outstanding_cls_[c.cls]++;
        outstanding_pair_[pair(c.input, c.cls)]--;
        if (inj_pending_ == 1) c.inj_single = true;
        if (inj_pending_ == 2) c.inj_double = true;
        inj_pending_ = 0;
        dl_active_ = true;
        dl_copy_ = c;
        dl_src_ = c.mb;
        model_.buffer_take(c.mb, c.input, c.cls, c.seq);
      }
    }
  }
  t->in_valid = dl_active_;
  t->in_src = dl_src_;
  t->in_class = dl_active_ ? dl_copy_.cls : (rng_() & 1);
  drive_delivery();

  // Injection lands on the next delivery, armed in an SC without one
  // The pattern flips one or two of the low eight code bits
  t->inj_arm = 0;
  if (random_left_ > 0 && phase_ == 1 && !dl_active_ && inj_pending_ == 0 && pct(rng_) < 5) {
    inj_pending_ = 1 + (pct(rng_) & 1);
    int first = static_cast<int>(rng_() % 8);
    int second = (first + 1 + static_cast<int>(rng_() % 7)) % 8;
    t->inj_arm = 1;
    t->inj_pattern = (1u << first) | (inj_pending_ == 2 ? (1u << second) : 0u);
  }

  // Head reports: ahead per buffer for the broadcast of the previous cycle,
  // and in order per class from the heads of this cycle
  t->head_ahead = ahead_next_;
  if (bc_prev_valid_) ahead_seen_[pair(bc_prev_input_, bc_prev_class_)] = ahead_next_ != 0;
  t->head_ok_any = head_ok();
  t->cfg_loss_timeout = kLossTimeout;

  // Egress read request in phase 5
  t->eg_req = 0;
  t->eg_req_class = 0;
  bool rd_room = !rd_pending_ || (rd_words_ == 3 && !rd_queued_);
  if (phase_ == 5 && reads_on_ && !in_reset_ && rd_room && pct(rng_) < read_pct_) {
    int avail = t->eg_avail;
    if (avail) {
      int cls = (avail == 3) ? static_cast<int>(rng_() & 1) : (avail == 2 ? 1 : 0);
      t->eg_req = 1;
      t->eg_req_class = cls;
      if (rd_pending_) {
        rd_queued_ = true;
        rd_queued_class_ = cls;
      } else {
        rd_pending_ = true;
        rd_class_ = cls;
        rd_words_ = 0;
      }
    }
  }

  // Combinational settle, sample, clock edge
  t->clk = 0;
  t->eval();
  if (!in_reset_) observe();
  head_answer();
  bc_prev_valid_ = t->bc_valid;
  bc_prev_input_ = t->bc_input;
  bc_prev_class_ = t->bc_class;
  bc_prev_expected_ = t->bc_expected;
  t->clk = 1;
  t->eval();
  ctx_->timeInc(1);
  cycle_count_++;
}

// ----------------------------------------------------------------------------
// Observation of one cycle
// ----------------------------------------------------------------------------
void Bench::observe() {
  auto* t = top_.get();
  auto* root = t->rootp;

  // Lost-copy counts follow the model cycle by cycle
  for (int p = 0; p < kPorts * 2 && !lost_diverged_; p++) {
    int lost = root->tb_output_top__DOT__u_dut__DOT__u_loss__DOT__lost_reg[p];
    if (lost != model_.lost_count(p % kPorts, p / kPorts)) {
      lost_diverged_ = true;
      char buf[200];
      std::snprintf(buf, sizeof buf,
                    "lost count input %d class %d is %d, model %d (last delivery input %d class %d seq %d kill %d anon %d)",
                    p % kPorts, p / kPorts, lost, model_.lost_count(p % kPorts, p / kPorts), last_.input, last_.cls,
                    last_.seq, last_.kill, last_.anon);
      fail(buf);
    }
  }

  if (t->evt_late) evt_late_++;
  if (t->evt_kill) evt_kill_++;
  if (t->evt_loss) evt_loss_++;
  if (t->evt_ecc_corr) evt_corr_++;
  if (t->evt_ecc_uncorr) evt_uncorr_++;
  if (t->evt_fatal) {
    evt_fatal_++;
    fail("evt_fatal");
  }
  if (t->evt_list_broken) fail("evt_list_broken");

  // Credit returns
  if (t->cr_valid) {
    returns_next_cycle_++;
    outstanding_cls_[t->cr_class]--;
    if (outstanding_cls_[t->cr_class] < 0) fail("credit returned for a class with no slot in use");
    if (credits_ + returns_pending() > kCells) fail("more credits returned than taken");
  }

  // Filing of the delivery, seen by the model at the end of the SC
  if (dl_active_ && phase_ == 5) {
    const Copy& c = dl_copy_;
    delivered_[c.uid] = c;
    last_ = c;
    auto out = model_.arrive(c.input, c.cls, c.seq, c.kill, c.anon);
    for (const auto& o : out)
      if (!o.token) released_[pair(o.input, o.cls)].push_back(o);
  }

  // Loss timer expiry, the pair is taken from the design and checked
  if (root->tb_output_top__DOT__u_dut__DOT__fire_any) {
    uint64_t hot = root->tb_output_top__DOT__u_dut__DOT__fire_hot;
    int idx = 0;
    while (idx < kPorts * 2 && !((hot >> idx) & 1)) idx++;
    int input = idx % kPorts;
    int cls = idx / kPorts;
    loss_fires_++;
    if (!model_.loss_possible(input, cls, ahead_seen_[pair(input, cls)])) {
      char buf[160];
      std::snprintf(buf, sizeof buf, "loss timeout on input %d class %d, model lost %d held %d", input, cls,
                    model_.lost_count(cls), model_.held(input, cls));
      fail(buf);
    }
    if (!model_.loss_possible(input, cls)) ahead_fires_++;
    if (!model_.skip_allowed(input, cls)) {
      char buf[160];
      std::snprintf(buf, sizeof buf, "loss skip of input %d class %d number %d, whose copy is still queued", input,
                    cls, model_.expected(input, cls));
      fail(buf);
    }
    if (pair(input, cls) == mark_pair_ && mark_skip_ == 0) mark_skip_ = cycle_count_;
    auto out = model_.loss_timeout(input, cls);
    for (const auto& o : out)
      if (!o.token) released_[pair(o.input, o.cls)].push_back(o);
  }

  // Egress words
  if (t->eg_word_valid) {
    if (!rd_pending_ || rd_words_ >= 4) {
      fail("egress word without a request");
    } else {
      for (int k = 0; k < kDataWords32; k++) rd_data_[rd_words_][k] = t->eg_word[k];
      rd_bad_[rd_words_] = t->eg_word_bad;
      rd_words_++;
      if (rd_words_ == 4) {
        check_read();
        if (rd_queued_) {
          rd_pending_ = true;
          rd_class_ = rd_queued_class_;
          rd_words_ = 0;
          rd_queued_ = false;
        }
      }
    }
  }
}

void Bench::check_read() {
  rd_pending_ = false;
  cells_read_++;
  uint32_t uid = rd_data_[1][0] >> 2;
  auto it = delivered_.find(uid);
  if (it == delivered_.end()) {
    uid = rd_data_[2][0] >> 2;
    it = delivered_.find(uid);
  }
  if (it == delivered_.end()) {
    fail("egress cell with an unknown identity");
    return;
  }
  const Copy& c = it->second;
  char buf[200];
  if (c.inj_single) exp_corr_++;
  if (c.inj_double) exp_uncorr_++;
  for (int w = 0; w < 4; w++) {
    bool expect_bad = c.inj_double && w == 0;
    if (rd_bad_[w] != expect_bad) {
      std::snprintf(buf, sizeof buf, "uid %u word %d bad %d expected %d", uid, w, rd_bad_[w], expect_bad);
      fail(buf);
    }
    if (expect_bad) continue;
    for (int k = 0; k < kDataWords32; k++) {
      if (rd_data_[w][k] != word_bits(uid, w, k)) {
        std::snprintf(buf, sizeof buf, "uid %u word %d data mismatch at 32-bit word %d", uid, w, k);
        fail(buf);
        break;
      }
    }
  }
  if (c.cls != rd_class_) {
    std::snprintf(buf, sizeof buf, "read class %d returned a class %d cell", rd_class_, c.cls);
    fail(buf);
  }
  auto& q = released_[pair(c.input, c.cls)];
  if (q.empty()) {
    std::snprintf(buf, sizeof buf, "input %d class %d seq %d read, model released nothing", c.input, c.cls, c.seq);
    fail(buf);
    return;
  }
  if (q.front().seq != c.seq) {
    std::snprintf(buf, sizeof buf, "input %d class %d: read seq %d, model order expects seq %d", c.input, c.cls,
                  c.seq, q.front().seq);
    fail(buf);
  }
  q.pop_front();
  delivered_.erase(it);
}

// ----------------------------------------------------------------------------
// Quiet point: counts and expected numbers
// ----------------------------------------------------------------------------
void Bench::check_quiet(const char* where) {
  auto* t = top_.get();
  auto* root = t->rootp;
  char buf[200];
  for (int p = 0; p < kPorts * 2; p++) {
    if (!released_[p].empty()) {
      std::snprintf(buf, sizeof buf, "%s: input %d class %d has %zu released cells never read", where, p % kPorts,
                    p / kPorts, released_[p].size());
      fail(buf);
      released_[p].clear();
    }
  }
  if (evt_late_ != model_.late_count()) {
    std::snprintf(buf, sizeof buf, "%s: late %d, model %d", where, evt_late_, model_.late_count());
    fail(buf);
  }
  if (evt_kill_ != model_.kill_count()) {
    std::snprintf(buf, sizeof buf, "%s: kill %d, model %d", where, evt_kill_, model_.kill_count());
    fail(buf);
  }
  if (evt_loss_ != model_.loss_count()) {
    std::snprintf(buf, sizeof buf, "%s: loss %d, model %d", where, evt_loss_, model_.loss_count());
    fail(buf);
  }
  for (int cls = 0; cls < 2; cls++) {
    int lost = lost_sum(cls);
    if (lost != model_.lost_count(cls)) {
      std::snprintf(buf, sizeof buf, "%s: lost count class %d is %d, model %d", where, cls, lost,
                    model_.lost_count(cls));
      fail(buf);
    }
  }
  if (model_.errors() != 0) fail(std::string(where) + ": model reports a duplicate or an unexpected loss");

  // The trickle does not put the skip off: it comes within the timer and
  // four broadcast rounds of the last copy held back for the lost number
  if (std::strcmp(where, "trickle") == 0) {
    uint64_t bound = static_cast<uint64_t>(model_.loss_timer_cycles(kLossTimeout) + 8 * kPorts);
    if (mark_skip_ != 0)
      std::printf("trickle    skip %llu cycles after the last held copy\n",
                  static_cast<unsigned long long>(mark_skip_ - mark_cycle_));
    if (mark_skip_ == 0) {
      fail("trickle: the lost number was never skipped");
    } else if (mark_skip_ > mark_cycle_ + bound) {
      std::snprintf(buf, sizeof buf, "trickle: skip %llu cycles after the last held copy, bound %llu",
                    static_cast<unsigned long long>(mark_skip_ - mark_cycle_), static_cast<unsigned long long>(bound));
      fail(buf);
    }
    mark_pair_ = -1;
  }

  // Held cells and held kill tokens keep their slots, everything else is free
  if (kCells - credits_ - returns_pending() != model_.held()) {
    std::snprintf(buf, sizeof buf, "%s: %d slots in use, model holds %d", where, kCells - credits_ - returns_pending(),
                  model_.held());
    fail(buf);
  }

  // Every pair broadcast once with its expected number
  for (int k = 0; k < kPorts * 2 + 2; k++) {
    cycle();
    if (t->bc_valid) {
      int input = t->bc_input;
      int cls = t->bc_class;
      if (static_cast<int>(t->bc_expected) != model_.expected(input, cls)) {
        std::snprintf(buf, sizeof buf, "%s: expected of input %d class %d is %d, model %d", where, input, cls,
                      static_cast<int>(t->bc_expected), model_.expected(input, cls));
        fail(buf);
      }
    }
  }
  std::printf("%-10s cycle %8llu read %6d late %4d kill %4d loss %4d lost %d/%d held %d credits %d\n", where,
              static_cast<unsigned long long>(cycle_count_), cells_read_, evt_late_, evt_kill_, evt_loss_,
              model_.lost_count(0), model_.lost_count(1), model_.held(), credits_);
}

// Core reset: every copy in flight is gone, the sequence numbering restarts
void Bench::reset_all(int cycles) {
  auto* t = top_.get();
  if (!rd_pending_ && (evt_corr_ != exp_corr_ || evt_uncorr_ != exp_uncorr_))
    fail("ECC events differ from injected errors read before the reset");
  evt_corr_ = exp_corr_ = evt_uncorr_ = exp_uncorr_ = 0;
  t->rst = 1;
  in_reset_ = true;
  hold_ = true;
  dl_active_ = false;
  rd_pending_ = false;
  rd_queued_ = false;
  for (int k = 0; k < cycles; k++) cycle();
  t->rst = 0;
  in_reset_ = false;
  hold_ = false;
  // The unit grid leaves reset at the start of an SC
  phase_next_ = 0;
  second_next_ = false;
  idle_left_ = 0;
  resets_++;
  model_.reset();
  next_issue_.assign(kPorts * 2, 0);
  pending_.assign(kPorts * 2, {});
  released_.assign(kPorts * 2, {});
  delivered_.clear();
  credits_ = kCells;
  returns_next_cycle_ = 0;
  returns_this_sc_ = 0;
  returns_last_sc_ = 0;
  outstanding_cls_[0] = 0;
  outstanding_cls_[1] = 0;
  evt_late_ = 0;
  evt_kill_ = 0;
  evt_loss_ = 0;
  inj_pending_ = 0;
  lost_diverged_ = false;
  bc_prev_valid_ = false;
  ahead_seen_.assign(kPorts * 2, false);
  voq_.assign(kPorts * 2, {});
  write_q_.clear();
  outstanding_pair_.assign(kPorts * 2, 0);
  cp_valid_ = 0;
  cp_class_ = 0;
  ahead_next_ = 0;
  draining_ = false;
}

int Bench::run() {
  auto* t = top_.get();
  build_script();

  reset_all(8);

  uint64_t limit = 200000;
  while (!script_.empty() && cycle_count_ < limit) {
    if (script_.front().kind == StepKind::kReset && random_left_ == 0) {
      std::printf("reset with %d held, %d credits in use\n", model_.held(),
                  kCells - credits_ - returns_pending());
      reset_all(5);
      script_.pop_front();
      continue;
    }
    if (script_.front().kind == StepKind::kQuiet && random_left_ == 0 && wait_left_ == 0) {
      // Deliver the copies left in the middle buffers before the quiet point
      if (!buffers_empty()) {
        draining_ = true;
        cycle();
        continue;
      }
      draining_ = false;
      // Let chains, timers and reads settle
      hold_ = true;
      for (int k = 0; k < 120 * 6; k++) cycle();
      uint64_t quiet_end = cycle_count_ + 100000;
      while ((rd_pending_ || t->eg_avail) && cycle_count_ < quiet_end) cycle();
      if (rd_pending_ || t->eg_avail) fail("reads still pending 100000 cycles into the quiet point");
      for (int k = 0; k < 12; k++) cycle();
      check_quiet(script_.front().name);
      hold_ = false;
      script_.pop_front();
      continue;
    }
    cycle();
  }
  if (!script_.empty()) fail("script did not finish");
  if (evt_corr_ != exp_corr_) fail("corrected-error events differ from injected single errors read");
  if (evt_uncorr_ != exp_uncorr_) fail("uncorrected-error events differ from injected double errors read");
  std::printf("cycles %llu, cells read %d, loss fires %d (%d on a head report only), ecc corr %d uncorr %d\n",
              static_cast<unsigned long long>(cycle_count_), cells_read_, loss_fires_, ahead_fires_, evt_corr_,
              evt_uncorr_);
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
  int rc = bench.run();
  return rc;
}
