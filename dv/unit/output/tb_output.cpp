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
#include <type_traits>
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
constexpr int kShared = 126;
constexpr int kDataWords32 = 16;  // 512 bits
constexpr int kLossTimeout = 24;
constexpr int kAheadWindow = 24;

// A tag in order is released within this many cycles after its pair became
// pending (architecture section 10.5)
constexpr int kReleaseBound = 12 * (6 * kPorts + 132) / 5 + 1 + 6;

// A skip that the rules permit strictly comes within the release bound and
// four broadcast rounds
constexpr int kLiveBound = kReleaseBound + 8 * kPorts;

// Field of a port of any width
template <typename T>
void put_bits(T& port, int lsb, int width, uint64_t value) {
  if constexpr (std::is_integral_v<T>) {
    uint64_t mask = (width >= 64 ? ~0ull : ((1ull << width) - 1)) << lsb;
    port = static_cast<T>((static_cast<uint64_t>(port) & ~mask) | ((value << lsb) & mask));
  } else {
    for (int b = 0; b < width; b++) {
      int bit = lsb + b;
      uint32_t one = 1u << (bit % 32);
      if ((value >> b) & 1) port[bit / 32] |= one;
      else port[bit / 32] &= ~one;
    }
  }
}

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
  bool filler = false;     // written by a filler
  uint64_t written_sc = 0;
  uint32_t stamp = 0;      // class count after the step of its write SC
  uint64_t write_tick = 0; // class ticks up to and with its write SC
};

enum class StepKind {
  kDeliver,
  kWrite,
  kWait,
  kReads,
  kSettle,
  kRandom,
  kReset,
  kCase,
  kMark,
  kDelayMax,
  kDelayVs,
  kExpect,
  kAwaitSkip,
  kTrickle,
  kAlign,
  kEpochAlign,
  kEpochRoom,
  kWaitTicks,
  kTicksNone,
  kTicksEach,
  kFill,
  kEvidence,
  kWritten,
  kBuild
};

struct Step {
  StepKind kind;
  Copy copy;
  int count = 0;
  std::string name;
  int pair = 0;
  std::vector<int> list;
  uint64_t start = 0;
  std::vector<Copy> copies;
};

// Background sender of in-order copies, delivered whenever the script waits
struct Trickle {
  std::deque<Copy> copies;
  int input = 0;
  int cls = 0;
  int period = 1;
  uint64_t next_sc = 0;
  std::vector<int> buffers;
  int sent = 0;
};

// Copies of one pair, written while few are outstanding, one per SC into its
// buffers in turn, and delivered in order whenever the script delivers
// nothing. They drive the class SCs that epoch ticks need. An aligning
// filler stops once the low bits of the class count reach align.
struct Filler {
  bool on = false;
  int input = 0;
  std::vector<int> buffers;
  size_t next = 0;
  bool aligning = false;
  uint32_t align = 0;
};

// Parts of the script: the directed and random cases, the epoch case, the
// stall and class-tick cases, or all three
enum class Part { kMain, kEpoch, kStall, kAll };

class Bench {
 public:
  Bench(uint32_t seed, Part part) : rng_(seed), model_(kPorts), part_(part) {
    ctx_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vtb_output_top>(ctx_.get());
    next_issue_.assign(kPorts * 2, 0);
    released_.assign(kPorts * 2, {});
  }

  int run();

 private:
  // --------------------------------------------------------------------------
  // Pair bookkeeping, pair index class * P + input as the unit orders them
  // --------------------------------------------------------------------------
  static int pair(int input, int cls) { return cls * kPorts + input; }
  static std::string pair_name(int p) {
    return "(" + std::to_string(p % kPorts) + ", " + std::to_string(p / kPorts) + ")";
  }

  // A number is decided when issued, and written later
  int issue(int input, int cls) {
    int p = pair(input, cls);
    int s = next_issue_[p];
    next_issue_[p] = (s + 1) & kSeqMask;
    model_.issue(input, cls, s);
    return s;
  }

  Copy take(int input, int cls, int seq) {
    Copy c;
    c.input = input;
    c.cls = cls;
    c.seq = seq;
    c.uid = ++uid_;
    return c;
  }

  Copy next_copy(int input, int cls, bool anon = false) {
    Copy c = take(input, cls, issue(input, cls));
    c.anon = anon;
    return c;
  }

  // A copy issued in random traffic is written at once into a random buffer
  void issue_written(int input, int cls) {
    Copy c = next_copy(input, cls);
    c.mb = static_cast<int>(rng_() % kPorts);
    write_copy(c);
  }

  void add(StepKind kind, int count = 0, const std::string& name = "", int p = 0) {
    Step st{kind, Copy(), count, name, p, {}, 0, {}};
    script_.push_back(st);
  }
  void script_deliver(const Copy& c) {
    Step st{StepKind::kDeliver, c, 0, "", 0, {}, 0, {}};
    script_.push_back(st);
  }
  void script_write(Copy& c, int mb) {
    c.mb = mb % kPorts;
    Step st{StepKind::kWrite, c, 0, "", 0, {}, 0, {}};
    script_.push_back(st);
  }
  void script_expect(const std::vector<int>& skips) {
    Step st{StepKind::kExpect, Copy(), 0, "", 0, skips, 0, {}};
    script_.push_back(st);
  }
  // The copies are numbered now, in script order with the other steps
  void script_trickle(int input, int cls, int count, int period, const std::vector<int>& buffers) {
    Step st{StepKind::kTrickle, Copy(), period, "", pair(input, cls), buffers, 0, {}};
    for (int k = 0; k < count; k++) st.copies.push_back(next_copy(input, cls));
    script_.push_back(st);
  }
  void script_wait(int sc) { add(StepKind::kWait, sc); }
  void script_reads(int on) { add(StepKind::kReads, on); }
  void script_settle(const char* name) { add(StepKind::kSettle, 0, name); }
  void script_random(int sc) { add(StepKind::kRandom, sc); }
  void script_reset() { add(StepKind::kReset); }
  void script_case(const char* name) { add(StepKind::kCase, 0, name); }
  void script_mark(int p) { add(StepKind::kMark, 0, "", p); }
  void script_await_skip(int p, int cycles) { add(StepKind::kAwaitSkip, cycles, "", p); }
  void script_align(int p, int offset, const char* how = "") { add(StepKind::kAlign, offset, how, p); }
  void script_written() { add(StepKind::kWritten); }
  void script_fill(int input, int cls, const std::vector<int>& buffers) {
    Step st{StepKind::kFill, Copy(), 1, "", pair(input, cls), buffers, 0, {}};
    script_.push_back(st);
  }
  void script_fill_stop(int cls) { add(StepKind::kFill, 0, "", pair(0, cls)); }
  void script_wait_ticks(int cls, int ticks) { add(StepKind::kWaitTicks, ticks, "", cls); }
  void script_evidence(int input, int cls, int age) { add(StepKind::kEvidence, age, "", pair(input, cls)); }
  // Fills with the first input for class 0 and the second for class 1
  void script_epoch_step(StepKind kind, int scs, int input0, int input1) {
    Step st{kind, Copy(), scs, "", 0, {input0, input1}, 0, {}};
    script_.push_back(st);
  }
  void reset_all(int cycles);

  void build_script();
  void build_stamp_cases();
  void build_epoch_case();
  void build_stall_cases();
  bool pick_random(Copy& out);
  bool pick_head(Copy& out, const bool closed[2]);
  bool pick_trickle(Copy& out);
  bool pick_filler(Copy& out);
  void write_copy(Copy& c);
  void write_sc();
  void trickle_write();
  void fill_write();
  void fill_start(int cls, bool on, int input, const std::vector<int>& buffers);
  void fill_align(int cls, int input, uint32_t align);
  bool fill_idle() const;
  void check_evidence(const Step& st);
  bool visible(const Copy& c) const { return c.queued && c.written_sc + 2 <= sc_count_ && c.written_sc != 0; }
  bool find_buffered(uint32_t uid, int* mb, size_t* pos) const;
  void head_answer();
  bool buffers_empty() const;
  bool reserve_eligible(const Copy& c) const;
  bool credit_allows(const Copy& c, bool closed) const;
  void take_credit(Copy& c, bool closed);
  int slots_in_use() const;
  void cycle();
  void start_sc();
  bool instant_steps();
  void drive_delivery();
  void drive_heads();
  void observe();
  void observe_skip();
  void check_liveness();
  void check_read();
  void check_settled(const std::string& where);
  void fail(const std::string& msg, bool always = false);

  int lost_sum(int cls) {
    int n = 0;
    for (int i = 0; i < kPorts; i++) n += top_->rootp->tb_output_top__DOT__u_dut__DOT__u_loss__DOT__lost_reg[pair(i, cls)];
    return n;
  }

  std::mt19937 rng_;
  jx::ReseqModel model_;
  Part part_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vtb_output_top> top_;

  std::vector<int> next_issue_;

  // Middle buffers of this output: one VOQ per (buffer, class), filled in
  // write order from one queue, at most one copy per buffer and per input
  // in an SC
  std::vector<std::deque<Copy>> voq_ = std::vector<std::deque<Copy>>(kPorts * 2);
  std::deque<Copy> write_q_;
  uint64_t sc_count_ = 0;
  uint32_t cp_valid_ = 0;
  uint32_t cp_class_ = 0;
  bool draining_ = false;

  // Class counts as the middle buffers stamp with them, and the class ticks
  // that their ages have taken, from the last core reset. A tick is due in
  // phase 3 of a class SC that steps to a new epoch.
  uint32_t class_count_[2] = {0, 0};
  uint64_t class_ticks_[2] = {0, 0};
  bool tick_due_[2] = {false, false};
  Filler fill_[2];
  int fill_turn_ = 0;

  // Head report for the broadcast of the previous cycle, driven in this one
  std::vector<jx::HeadReport> report_ = std::vector<jx::HeadReport>(kPorts);
  std::vector<jx::HeadReport> report_next_ = std::vector<jx::HeadReport>(kPorts);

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
  bool force_idle_ = false;
  bool no_idle_ = false;

  // Delivery in flight
  uint64_t delivery_starts_ = 0;
  bool dl_active_ = false;
  int dl_src_ = 0;
  Copy dl_copy_;

  // Credits as the matcher sees them: a shared pool and one reserved slot
  // per class. A return in SC k is usable by the match of SC k+1, which is
  // delivered in SC k+2.
  int shared_used_ = 0;
  bool reserve_used_[2] = {false, false};
  int returns_next_cycle_[2] = {0, 0};
  int returns_this_sc_[2] = {0, 0};
  int returns_last_sc_[2] = {0, 0};
  int returns_pending() const {
    int n = 0;
    for (int c = 0; c < 2; c++) n += returns_next_cycle_[c] + returns_this_sc_[c] + returns_last_sc_[c];
    return n;
  }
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

  // Random traffic. A closed class is at its shared limit, so only heads
  // that may take the reserved slot move.
  int random_left_ = 0;
  int kill_pct_ = 0;
  int anon_pct_ = 0;
  int deliver_pct_ = 70;
  bool random_closed_[2] = {false, false};
  Trickle trickle_;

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
  std::vector<int64_t> bc_last_ = std::vector<int64_t>(kPorts * 2, -1);
  bool align_due_ = false;
  int align_tries_ = 0;
  Copy last_;

  // Case state: the skips of the case in order, a marked pair and the
  // delay of its skip after the mark or its last filing before the skip,
  // the delays of earlier cases by name
  std::string case_name_ = "start";
  std::vector<int> case_skips_;
  uint64_t case_ticks_[2] = {0, 0};
  int mark_pair_ = -1;
  uint64_t mark_cycle_ = 0;
  uint64_t mark_filed_ = 0;
  uint64_t mark_skip_ = 0;
  std::map<std::string, uint64_t> delays_;

  // Strict permits not yet followed by a skip, per pair
  std::vector<uint64_t> permit_since_ = std::vector<uint64_t>(kPorts * 2, 0);
  std::vector<bool> permit_reported_ = std::vector<bool>(kPorts * 2, false);
  uint64_t max_latency_ = 0;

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
  int case_errors_ = 0;
  int model_errors_ = 0;
  int loss_fires_ = 0;
  int aligned_ = 0;
};

void Bench::fail(const std::string& msg, bool always) {
  errors_++;
  if (++case_errors_ <= 12 || always)
    std::printf("MISMATCH cycle %llu [%s]: %s\n", static_cast<unsigned long long>(cycle_count_), case_name_.c_str(),
                msg.c_str());
}

// ----------------------------------------------------------------------------
// Directed cases, then random traffic
// ----------------------------------------------------------------------------
void Bench::build_script() {
  if (part_ == Part::kEpoch || part_ == Part::kStall) {
    add(StepKind::kBuild, 0, part_ == Part::kEpoch ? "epoch" : "stall");
    return;
  }

  // In order on every pair
  script_case("in-order");
  for (int r = 0; r < 3; r++)
    for (int cls = 0; cls < 2; cls++)
      for (int i = 0; i < kPorts; i++) script_deliver(next_copy(i, cls));
  script_settle("in-order");

  // Chain of 30 held cells, delivered in reverse
  {
    script_case("chain");
    std::vector<int> s;
    for (int k = 0; k < 31; k++) s.push_back(issue(1, 0));
    script_reads(0);
    for (int k = 30; k >= 1; k--) script_deliver(take(1, 0, s[k]));
    script_wait(4);
    script_reads(1);
    script_deliver(take(1, 0, s[0]));
    script_settle("chain");
  }

  // Kill tokens, in order and early
  {
    script_case("kill");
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
    script_settle("kill");
  }

  // Anonymous token, then the loss timeout skips the missing number
  {
    script_case("anon-loss");
    int i = 3 % kPorts;
    Copy cl = next_copy(i, 0, true);
    Copy ca = next_copy(i, 0);
    Copy cb = next_copy(i, 0);
    script_write(cl, 0);
    script_write(ca, 1);
    script_write(cb, 2);
    script_deliver(cl);
    script_deliver(cb);
    script_deliver(ca);
    script_settle("anon-loss");
    script_expect({pair(i, 0)});
  }

  // A copy that waits long in its middle buffer is not skipped. The number
  // that was really lost is skipped once that copy has arrived.
  {
    script_case("slow");
    int i = 4 % kPorts;
    Copy cs = next_copy(i, 0);
    Copy cl = next_copy(i, 0, true);
    Copy ch = next_copy(i, 0);
    script_write(cs, 0);
    script_write(cl, 1);
    script_write(ch, 2);
    script_deliver(cl);
    script_deliver(ch);
    script_wait(40);
    script_deliver(cs);
    script_settle("slow");
    script_expect({pair(i, 0)});
  }

  // A trickle of the same class from another input, one copy every 10 SCs,
  // does not put the skip off. It comes within the timer and four broadcast
  // rounds of the last copy held back for the lost number, or before it.
  {
    script_case("trickle");
    int a = 5 % kPorts;
    int t = 8 % kPorts;
    if (t == a) t = (a + 1) % kPorts;
    std::vector<Copy> burst;
    for (int k = 0; k < 7; k++) {
      Copy c = next_copy(a, 0, k == 0);
      script_write(c, 3 + k);
      burst.push_back(c);
    }
    script_mark(pair(a, 0));
    for (const Copy& c : burst) script_deliver(c);
    for (int k = 0; k < 40; k++) {
      script_deliver(next_copy(t, 0));
      script_wait(9);
    }
    script_settle("trickle");
    add(StepKind::kDelayMax, model_.loss_timer_cycles(kLossTimeout) + 8 * kPorts);
    script_expect({pair(a, 0)});
  }

  // Full output buffer with the reserve in use
  {
    script_case("full");
    int i6 = 6 % kPorts;
    int i7 = 7 % kPorts;
    std::vector<int> s;
    for (int k = 0; k < 127; k++) s.push_back(issue(i6, 1));
    script_reads(0);
    for (int k = 1; k < 127; k++) script_deliver(take(i6, 1, s[k]));
    script_deliver(next_copy(i7, 0));
    script_deliver(next_copy(i7, 1));
    script_wait(6);
    script_reads(1);
    script_deliver(take(i6, 1, s[0]));
    script_settle("full");
  }

  // Both ends of the sequence window: 2047 ahead is held, 2048 behind is late
  {
    script_case("window");
    int i = 9 % kPorts;
    std::vector<int> s;
    for (int k = 0; k < 2048; k++) s.push_back(issue(i, 1));
    script_deliver(take(i, 1, s[2047]));
    for (int k = 0; k < 2047; k++) script_deliver(take(i, 1, s[k]));
    script_deliver(take(i, 1, s[0]));
    script_settle("window");
  }

  build_stamp_cases();

  // Random traffic with a reset in the middle of it, random traffic across
  // the first epoch tick of both classes, then the other parts if the whole
  // script runs. Inputs 0 and 1 fill the classes up to 1,500 class SCs
  // before their ticks.
  script_case("random");
  script_random(3000);
  script_reset();
  script_random(20000);
  script_settle("random");
  script_epoch_step(StepKind::kEpochAlign, 1500, 0, 1);
  script_case("random-tick");
  script_random(20000);
  script_settle("random-tick");
  add(StepKind::kTicksEach, 1);
  if (part_ == Part::kAll) {
    add(StepKind::kBuild, 0, "epoch");
    add(StepKind::kBuild, 0, "stall");
  }
}

// ----------------------------------------------------------------------------
// Cases of the write-SC stamp rule
// ----------------------------------------------------------------------------
// In these cases the class is at its shared limit: the script delivers only
// the copies it names, so a copy ahead of its expected number stays at its
// head until its pair steps.
void Bench::build_stamp_cases() {
  const int a = 0;
  const int b = 1 % kPorts;
  const int c = 2 % kPorts;
  const int timer = model_.loss_timer_cycles(kLossTimeout);
  const int await = timer + kLiveBound + 200;

  // D-3 cross block: B0* in buffer 0, B1 then A0 in buffer 1, A1* in buffer
  // 2 and A2 in buffer 3, and A1* arrives first. A and B both have a counted
  // loss and each has a later copy at a head that the other waits on. B owns
  // the oldest head and skips first. A0 is never stepped over, and A skips
  // its number 1 after A0 has been filed. In the second run input 2 sends an
  // in-order copy to buffer 0 or 2 every third SC (D-4), which must not put
  // the skips off.
  for (int run = 0; run < 2; run++) {
    const char* name = run ? "cross-trickle" : "cross";
    script_case(name);
    Copy b0 = next_copy(b, 0, true);
    Copy b1 = next_copy(b, 0);
    Copy a0 = next_copy(a, 0);
    Copy a1 = next_copy(a, 0, true);
    Copy a2 = next_copy(a, 0);
    script_write(b0, 0);
    script_write(b1, 1);
    script_write(a0, 1);
    script_write(a1, 2);
    script_write(a2, 3);
    script_written();
    script_deliver(a1);
    script_deliver(b0);
    script_mark(pair(b, 0));
    if (run) script_trickle(c, 0, 60, 3, {0, 2 % kPorts});
    script_await_skip(pair(b, 0), await);
    script_expect({pair(b, 0)});
    script_deliver(b1);
    script_deliver(a0);
    script_await_skip(pair(a, 0), await);
    script_deliver(a2);
    script_expect({pair(b, 0), pair(a, 0)});
    if (run) add(StepKind::kDelayVs, 2 * 2 * kPorts + 12, "cross");
    script_settle(name);
  }

  // A pair steps between a report and its use. S0 is in buffer 0, S1 in
  // buffer 1, S2* is lost and S3 is held. The filing of S0 is placed at
  // offsets of -1 to 3 cycles from a broadcast of S, and S1 is then kept
  // at its head, in order, for the timer and the release bound. A report
  // read for number 0 shows S1 ahead, and if it were taken after the step
  // it would clear buffer 1 with S1 still in it.
  const int s = 3 % kPorts;
  for (int offset = -1; offset <= 3; offset++) {
    std::string name = "step-" + std::to_string(offset + 1);
    script_case("step");
    Copy s0 = next_copy(s, 0);
    Copy s1 = next_copy(s, 0);
    Copy s2 = next_copy(s, 0, true);
    Copy s3 = next_copy(s, 0);
    script_write(s0, 0);
    script_write(s1, 1);
    script_write(s2, 2);
    script_write(s3, 3);
    script_written();
    script_deliver(s2);
    script_deliver(s3);
    script_wait(12);
    script_align(pair(s, 0), offset);
    script_deliver(s0);
    script_wait((timer + kLiveBound) / 6 + 20);
    script_expect({});
    script_deliver(s1);
    script_await_skip(pair(s, 0), await);
    script_expect({pair(s, 0)});
    script_settle("step");
  }

  // The report of the cycle after a delivery start answers a compare with
  // the granted head. P0* is lost and P2 is held, and P1 waits behind Z0 in
  // buffer 1 with Y0 behind it, so no other report shows P1 at a head. Z0 is
  // filed one cycle before a broadcast of P and P1 is granted in the next
  // SC, whose phase-0 compare with P1 answers that broadcast. P1 is a later
  // copy of P, so that report clears buffer 1 for P, and P skips with Y0
  // still at the head of buffer 1. Y0 is in order and written in an SC
  // before P2, so without that report nothing would clear buffer 1 for P.
  {
    script_case("granted");
    const int y = 1 % kPorts;
    const int z = 2 % kPorts;
    Copy p0 = next_copy(a, 0, true);
    Copy p1 = next_copy(a, 0);
    Copy p2 = next_copy(a, 0);
    Copy z0 = next_copy(z, 0);
    Copy y0 = next_copy(y, 0);
    script_write(p0, 0);
    script_write(z0, 1);
    script_write(p1, 1);
    script_write(y0, 1);
    script_written();
    script_write(p2, 2);
    script_written();
    script_deliver(p0);
    script_deliver(p2);
    script_wait(12);
    script_align(pair(a, 0), -1, "no-stretch");
    script_deliver(z0);
    script_deliver(p1);
    script_await_skip(pair(a, 0), await);
    script_expect({pair(a, 0)});
    script_deliver(y0);
    script_settle("granted");
  }
}

// The order of two copies is known from their ages alone when they are at
// least two epochs apart and the younger is below age 15, and from their
// stamps when both are below 15 and at most one apart. The case writes its
// first copies with room before the next epoch tick of both classes, and
// input 2 of class 0 (into buffer 3) and input 3 of class 1 (into buffers 0
// and 2) then write the class SCs of 15 ticks of each class.
//
// Class 0: A0* is lost and A1 is A's evidence, filed and held once a report
// has shown it, so the evidence then ages in the unit's own register. X0 in
// buffer 1, X1 in buffer 2 and B0 in buffer 0, all written before A1, keep
// those buffers from clearing for A. X1 is ahead for X until X0 is filed,
// which clears buffer 2 by the flag of another pair while X0 still holds
// buffer 1. After the first tick X2 is written behind X1 and B1 behind B0.
// After the third tick B0 is filed, and B1 comes up at age 2 against A's
// evidence at age 3, which the stamps order, so buffer 0 clears for A.
// After the fifteenth tick B2* is lost, B3 is written behind X0 and B4 is
// held. Once X0 is filed, B3 comes up at age 0 against age 15, which the
// ages order although the stamps have wrapped, and buffer 1 clears for A.
// Once X1 is filed, X2 comes up at age 14 against age 15, whose order is
// unknown, so A skips only once X2 is filed, with B1 and B3 still queued. B
// skips its number 2 once B1 is filed.
//
// Class 1, the stated limit: the D-3 layout with both later heads held
// behind in-order copies of input 2 until they are at age 15. Neither lossy
// pair can clear the other's buffer, so the class stays stuck until the
// core reset.
void Bench::build_epoch_case() {
  const int a = 0;
  const int b = 1 % kPorts;
  const int e = 2 % kPorts;
  const int x = 3 % kPorts;
  const int timer = model_.loss_timer_cycles(kLossTimeout);
  const int await = timer + kLiveBound + 200;

  script_case("epoch");
  script_epoch_step(StepKind::kEpochRoom, 2000, e, x);

  // Class 1
  Copy qb0 = next_copy(b, 1, true);
  Copy qe0 = next_copy(e, 1);
  Copy qb1 = next_copy(b, 1);
  Copy qa0 = next_copy(a, 1);
  Copy qa1 = next_copy(a, 1, true);
  Copy qe1 = next_copy(e, 1);
  Copy qa2 = next_copy(a, 1);
  script_write(qb0, 0);
  script_write(qe0, 1);
  script_write(qb1, 1);
  script_write(qa0, 1);
  script_write(qa1, 2);
  script_write(qe1, 3);
  script_write(qa2, 3);

  // Class 0 before the first tick
  Copy x0 = next_copy(x, 0);
  Copy x1 = next_copy(x, 0);
  Copy a0 = next_copy(a, 0, true);
  Copy b0 = next_copy(b, 0);
  Copy a1 = next_copy(a, 0);
  script_write(x0, 1);
  script_write(x1, 2);
  script_write(a0, 0);
  script_write(b0, 0);
  script_write(a1, 3);
  script_written();
  script_deliver(qb0);
  script_deliver(qa1);
  script_deliver(a0);
  script_wait(20);
  script_deliver(a1);
  script_wait(20);
  add(StepKind::kTicksNone);
  script_evidence(a, 0, 0);

  // Class SCs of both classes
  script_fill(e, 0, {3});
  script_fill(x, 1, {0, 2});

  // After the first tick
  script_wait_ticks(0, 1);
  script_wait(20);
  Copy x2 = next_copy(x, 0);
  Copy b1 = next_copy(b, 0);
  script_write(x2, 2);
  script_write(b1, 0);
  script_written();

  // After the third tick B1 comes up at age 2
  script_wait_ticks(0, 3);
  script_wait(20);
  script_evidence(a, 0, 3);
  script_deliver(b0);
  script_wait((timer + kLiveBound) / 6 + 20);
  script_expect({});

  // After the fifteenth tick of class 0
  script_wait_ticks(0, 15);
  script_fill_stop(0);
  script_wait(20);
  script_evidence(a, 0, 15);
  Copy b2 = next_copy(b, 0, true);
  Copy b3 = next_copy(b, 0);
  Copy b4 = next_copy(b, 0);
  script_write(b2, 3);
  script_write(b3, 1);
  script_write(b4, 3);
  script_written();
  script_deliver(b2);
  script_deliver(b4);

  // The class-1 heads come up at age 15
  script_wait_ticks(1, 15);
  script_fill_stop(1);
  script_wait(20);
  script_deliver(qe0);
  script_deliver(qe1);
  script_wait(20);
  script_expect({});

  script_deliver(x0);
  script_deliver(x1);
  script_wait((timer + kLiveBound) / 6 + 20);
  script_expect({});
  script_deliver(x2);
  script_await_skip(pair(a, 0), await);
  script_deliver(b1);
  script_await_skip(pair(b, 0), await);
  script_deliver(b3);
  script_expect({pair(a, 0), pair(b, 0)});

  // Class 1 stays stuck
  script_wait((10 * timer + kLiveBound) / 6);
  script_expect({pair(a, 0), pair(b, 0)});
  script_reset();
  script_case("after-reset");
  script_random(500);
  script_settle("after-reset");
}

// ----------------------------------------------------------------------------
// Cases of the class-SC clock
// ----------------------------------------------------------------------------
// Stall: class 1 stops for longer than fifteen epochs of SCs, in which the
// output files nothing and no copy is written, as when its output is held
// downstream. B0* and A1* are lost, so both pairs have a counted loss. B
// holds B1 at the head of buffer 1 as its evidence, and E0 in buffer 3,
// written before B1, holds that buffer for B, with A2 behind it. Nothing
// ages in the stall, because no class SC comes. Once E0 is filed, A2 comes
// up written after B1 and clears buffer 3 for B, which skips with A0 still
// queued behind B1. A skips once B1 and A0 are filed, and the class then
// runs in order. The stall is longer than the order window, so ages that
// counted SCs would leave B1 and A2 unordered and the class stuck.
//
// Class ticks: only class 0 is written, 2 ticks of it, by input 2 into
// buffer 3. L and K, input 0 in class 1 and class 0, each lost their copy 0
// and hold copy 1 as evidence, and Y0 and G0 of input 1, in order and
// written before, hold buffer 1. K's evidence ages to 2 and L's stays at 0. A class-1 evidence
// stepped by the class-0 ticks would be taken as two epochs older than Y0
// and clear buffer 1 for L with Y0 still queued.
void Bench::build_stall_cases() {
  const int a = 0;
  const int b = 1 % kPorts;
  const int e = 2 % kPorts;
  const int timer = model_.loss_timer_cycles(kLossTimeout);
  const int await = timer + kLiveBound + 200;
  const int stall_scs = 15 * (1 << jx::kEpochBits) + (1 << (jx::kEpochBits - 1));

  script_case("stall");
  Copy b0 = next_copy(b, 1, true);
  Copy e0 = next_copy(e, 1);
  Copy b1 = next_copy(b, 1);
  Copy a0 = next_copy(a, 1);
  Copy a1 = next_copy(a, 1, true);
  Copy a2 = next_copy(a, 1);
  script_write(b0, 0);
  script_write(e0, 3);
  script_write(b1, 1);
  script_write(a0, 1);
  script_write(a1, 2);
  script_write(a2, 3);
  script_written();
  script_deliver(a1);
  script_deliver(b0);
  script_wait((timer + kLiveBound) / 6 + 20);
  script_expect({});
  script_evidence(b, 1, 0);

  // No copy written or filed
  script_wait(stall_scs);
  script_expect({});
  script_evidence(b, 1, 0);

  // E0 leaves, B skips within two broadcast rounds of its filing and A
  // within the release bound of the filing of A0
  script_mark(pair(b, 1));
  script_deliver(e0);
  script_await_skip(pair(b, 1), await);
  add(StepKind::kDelayMax, 6 + 2 * 2 * kPorts + 12);
  script_expect({pair(b, 1)});
  script_mark(pair(a, 1));
  script_deliver(b1);
  script_deliver(a0);
  script_await_skip(pair(a, 1), await);
  add(StepKind::kDelayMax, kReleaseBound + 8);
  script_deliver(a2);
  script_expect({pair(b, 1), pair(a, 1)});
  for (int k = 0; k < 4; k++) {
    script_deliver(next_copy(a, 1));
    script_deliver(next_copy(b, 1));
    script_deliver(next_copy(e, 1));
  }
  script_settle("stall");

  script_case("class-ticks");
  const int lossy = 0;
  const int y = 1 % kPorts;
  Copy y0 = next_copy(y, 1);
  Copy g0 = next_copy(y, 0);
  Copy l0 = next_copy(lossy, 1, true);
  Copy k0 = next_copy(lossy, 0, true);
  Copy l1 = next_copy(lossy, 1);
  Copy k1 = next_copy(lossy, 0);
  script_write(y0, 1);
  script_write(g0, 1);
  script_write(l0, 0);
  script_write(k0, 0);
  script_write(l1, 2);
  script_write(k1, 2);
  script_written();
  script_deliver(l0);
  script_deliver(k0);
  script_wait(20);
  script_deliver(l1);
  script_deliver(k1);
  script_wait(20);
  script_evidence(lossy, 1, 0);
  script_evidence(lossy, 0, 0);
  script_fill(e, 0, {3});
  script_wait_ticks(0, 2);
  script_fill_stop(0);
  script_wait(20);
  script_evidence(lossy, 1, 0);
  script_evidence(lossy, 0, 2);
  script_wait((timer + kLiveBound) / 6 + 20);
  script_expect({});
  script_deliver(y0);
  script_await_skip(pair(lossy, 1), await);
  script_deliver(g0);
  script_await_skip(pair(lossy, 0), await);
  script_expect({pair(lossy, 1), pair(lossy, 0)});
  script_settle("class-ticks");
}

// ----------------------------------------------------------------------------
// Credits
// ----------------------------------------------------------------------------
// Only a head in order, behind or anonymous may take the reserved slot
bool Bench::reserve_eligible(const Copy& c) const {
  if (c.anon) return true;
  int ahead = (c.seq - model_.expected(c.input, c.cls)) & kSeqMask;
  return ahead == 0 || ahead >= 2048;
}

bool Bench::credit_allows(const Copy& c, bool closed) const {
  if (shared_used_ < kShared && !closed) return true;
  return !reserve_used_[c.cls] && reserve_eligible(c);
}

void Bench::take_credit(Copy& c, bool closed) {
  if (shared_used_ < kShared && !closed) {
    shared_used_++;
  } else {
    reserve_used_[c.cls] = true;
  }
}

int Bench::slots_in_use() const {
  return shared_used_ + (reserve_used_[0] ? 1 : 0) + (reserve_used_[1] ? 1 : 0) - returns_pending();
}

bool Bench::pick_random(Copy& out) {
  std::uniform_int_distribution<int> pct(0, 99);
  // Busy and sparse stretches, so loss timers get room to run, stretches in
  // which a class is at its shared limit and egress stalls
  if (random_left_ % 300 == 0) deliver_pct_ = (deliver_pct_ == 85) ? 15 : 85;
  if (random_left_ % 500 == 250) {
    for (int c = 0; c < 2; c++) random_closed_[c] = pct(rng_) < 30;
  }
  if (random_left_ % 700 == 100) read_pct_ = pct(rng_) < 25 ? 3 : 60;

  // Every pair keeps a few copies written ahead of its deliveries
  int p = std::uniform_int_distribution<int>(0, kPorts * 2 - 1)(rng_);
  while (outstanding_pair_[p] < kAheadWindow / 3) issue_written(p % kPorts, p / kPorts);

  if (pct(rng_) >= deliver_pct_) return false;
  return pick_head(out, random_closed_);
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

// Copies leave the write queue in its order, one per buffer and one per
// input in an SC. The first copy of a class in the SC steps its class count,
// and every copy of the class carries the stepped count.
void Bench::write_sc() {
  cp_valid_ = 0;
  cp_class_ = 0;
  uint32_t used = 0;
  uint32_t inputs = 0;
  bool stepped[2] = {false, false};
  while (!write_q_.empty()) {
    Copy c = write_q_.front();
    if ((used >> c.mb) & 1u) break;
    if ((inputs >> c.input) & 1u) break;
    if (voq_[c.mb * 2].size() + voq_[c.mb * 2 + 1].size() >= static_cast<size_t>(kCells - 1)) break;
    used |= 1u << c.mb;
    inputs |= 1u << c.input;
    c.queued = true;
    c.written_sc = sc_count_;
    if (!stepped[c.cls]) {
      stepped[c.cls] = true;
      class_count_[c.cls] = (class_count_[c.cls] + 1) & jx::kStampMask;
      tick_due_[c.cls] = (class_count_[c.cls] & jx::kEpochMask) == 0;
    }
    c.stamp = class_count_[c.cls];
    c.write_tick = class_ticks_[c.cls] + (tick_due_[c.cls] ? 1 : 0);
    cp_valid_ |= 1u << c.mb;
    if (c.cls) cp_class_ |= 1u << c.mb;
    if (model_.buffer_write(c.mb, c.input, c.cls, c.seq, c.anon) != c.stamp) fail("stamp differs from the model");
    voq_[c.mb * 2 + c.cls].push_back(c);
    write_q_.pop_front();
  }
}

void Bench::trickle_write() {
  Trickle& t = trickle_;
  if (t.copies.empty() || sc_count_ < t.next_sc) return;
  Copy c = t.copies.front();
  t.copies.pop_front();
  c.mb = t.buffers[static_cast<size_t>(t.sent) % t.buffers.size()] % kPorts;
  write_copy(c);
  t.sent++;
  t.next_sc = sc_count_ + static_cast<uint64_t>(t.period);
}

// One copy of each running filler, while fewer than five of its pair are
// outstanding and none of its class waits to be written
void Bench::fill_write() {
  for (int cls = 0; cls < 2; cls++) {
    Filler& f = fill_[cls];
    if (!f.on) continue;
    uint32_t queued = 0;
    for (const Copy& w : write_q_) queued += w.cls == cls ? 1u : 0u;
    if (f.aligning && ((class_count_[cls] + queued) & jx::kEpochMask) == f.align) {
      f.on = false;
      continue;
    }
    if (queued != 0 || outstanding_pair_[pair(f.input, cls)] >= 5) continue;
    Copy c = next_copy(f.input, cls);
    c.filler = true;
    c.mb = f.buffers[f.next++ % f.buffers.size()] % kPorts;
    write_copy(c);
  }
}

// A filler of a class, or none, and the read rate that keeps its copies moving
void Bench::fill_start(int cls, bool on, int input, const std::vector<int>& buffers) {
  Filler& f = fill_[cls];
  f = Filler();
  f.on = on;
  f.input = input % kPorts;
  f.buffers = buffers;
  read_pct_ = (fill_[0].on || fill_[1].on) ? 100 : 60;
}

void Bench::fill_align(int cls, int input, uint32_t align) {
  std::vector<int> all;
  for (int m = 0; m < kPorts; m++) all.push_back(m);
  fill_start(cls, true, input, all);
  fill_[cls].aligning = true;
  fill_[cls].align = align;
}

bool Bench::fill_idle() const {
  for (const Copy& w : write_q_)
    if (w.filler) return false;
  for (const auto& q : voq_)
    for (const Copy& w : q)
      if (w.filler) return false;
  return true;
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

// A visible head that can be delivered now, from a random buffer
bool Bench::pick_head(Copy& out, const bool closed[2]) {
  std::vector<int> ok;
  for (int v = 0; v < kPorts * 2; v++) {
    if (voq_[v].empty() || !visible(voq_[v].front())) continue;
    const Copy& h = voq_[v].front();
    if (!credit_allows(h, closed[h.cls])) continue;
    ok.push_back(v);
  }
  if (ok.empty()) return false;
  int v = ok[std::uniform_int_distribution<size_t>(0, ok.size() - 1)(rng_)];
  out = voq_[v].front();
  voq_[v].pop_front();
  return true;
}

// A head of the background sender
bool Bench::pick_trickle(Copy& out) {
  if (trickle_.sent == 0) return false;
  for (int m = 0; m < kPorts; m++) {
    std::deque<Copy>& q = voq_[m * 2 + trickle_.cls];
    if (q.empty() || !visible(q.front()) || q.front().input != trickle_.input) continue;
    if (!credit_allows(q.front(), false)) continue;
    out = q.front();
    q.pop_front();
    return true;
  }
  return false;
}

// The oldest visible filler head, taking the classes in turn
bool Bench::pick_filler(Copy& out) {
  for (int k = 0; k < 2; k++) {
    int cls = (fill_turn_ + k) & 1;
    std::deque<Copy>* best = nullptr;
    for (int m = 0; m < kPorts; m++) {
      std::deque<Copy>& q = voq_[m * 2 + cls];
      if (q.empty() || !q.front().filler || !visible(q.front()) || !credit_allows(q.front(), false)) continue;
      if (!best || q.front().uid < best->front().uid) best = &q;
    }
    if (!best) continue;
    out = best->front();
    best->pop_front();
    fill_turn_ = cls ^ 1;
    return true;
  }
  return false;
}

// The VOQ head of (buffer, class) as the middle buffer compares it: the
// granted head in phase 0 of its delivery SC, none in phases 1 to 4, and a
// copy only from the SC after its write, when it is linked.
const Copy* head_of(const std::deque<Copy>& q, bool dl_here, const Copy& dl_copy, int phase, uint64_t sc) {
  if (dl_here) {
    if (phase == 0) return &dl_copy;
    if (phase <= 4) return nullptr;
  }
  if (q.empty() || q.front().written_sc >= sc) return nullptr;
  return &q.front();
}

// Answer to the broadcast on the bus in this cycle, driven in the next. The
// ages count the ticks of their own class, including one taken in this
// cycle.
void Bench::head_answer() {
  auto* t = top_.get();
  for (auto& r : report_next_) r = jx::HeadReport();
  if (!t->bc_valid) return;
  int input = t->bc_input;
  int cls = t->bc_class;
  int exp = t->bc_expected;
  for (int m = 0; m < kPorts; m++) {
    bool dl_here = dl_active_ && dl_src_ == m && dl_copy_.cls == cls;
    const Copy* h = head_of(voq_[m * 2 + cls], dl_here, dl_copy_, phase_, sc_count_);
    if (!h || h->anon) continue;
    jx::HeadReport& r = report_next_[m];
    r.known = true;
    uint64_t age = class_ticks_[cls] > h->write_tick ? class_ticks_[cls] - h->write_tick : 0;
    r.head = {h->stamp, age >= static_cast<uint64_t>(jx::kAgeMax) ? jx::kAgeMax : static_cast<int>(age)};
    int d = (h->seq - exp) & kSeqMask;
    r.ahead = h->input == input && d >= 1 && d < 2048;
  }
}

void Bench::drive_heads() {
  auto* t = top_.get();
  report_ = report_next_;
  uint32_t ahead = 0;
  uint32_t known = 0;
  for (int m = 0; m < kPorts; m++) {
    const jx::HeadReport& r = report_[m];
    if (r.ahead) ahead |= 1u << m;
    if (r.known) known |= 1u << m;
    put_bits(t->head_stamp, m * jx::kStampBits, jx::kStampBits, r.known ? r.head.stamp : rng_() & jx::kStampMask);
    put_bits(t->head_age, m * jx::kAgeBits, jx::kAgeBits,
             r.known ? static_cast<uint64_t>(r.head.age) : rng_() & static_cast<uint32_t>(jx::kAgeMax));
  }
  t->head_ahead = ahead;
  t->head_known = known;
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
  for (int w = 0; w < kPorts; w++) put_bits(t->mb_dl_seq, w * 12, 12, rng_());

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
  put_bits(t->mb_dl_seq, m * 12, 12, static_cast<uint64_t>(seq));
  // Word b in phase b+2
  int word = phase_ - 2;
  bool wv = word >= 0 && word <= 3;
  set_bit(t->mb_dl_word_valid, m, wv);
  set_bit(t->mb_dl_word_kill, m, wv && c.kill && word == c.kill_word);
  if (wv)
    for (int k = 0; k < kDataWords32; k++) t->mb_dl_data[m * kDataWords32 + k] = word_bits(c.uid, word, k);
}

// ----------------------------------------------------------------------------
// Script steps at the start of an SC
// ----------------------------------------------------------------------------
// Steps that take no SC of their own. Returns false while an alignment
// holds the delivery of this SC back.
bool Bench::instant_steps() {
  while (!script_.empty()) {
    Step& st = script_.front();
    switch (st.kind) {
      case StepKind::kReads:
        reads_on_ = st.count != 0;
        break;
      case StepKind::kWrite:
        write_copy(st.copy);
        break;
      case StepKind::kCase:
        case_name_ = st.name;
        case_errors_ = 0;
        case_skips_.clear();
        case_ticks_[0] = class_ticks_[0];
        case_ticks_[1] = class_ticks_[1];
        break;
      case StepKind::kMark:
        mark_pair_ = st.pair;
        mark_cycle_ = cycle_count_;
        mark_filed_ = cycle_count_;
        mark_skip_ = 0;
        break;
      case StepKind::kTrickle:
        trickle_ = Trickle();
        trickle_.copies.assign(st.copies.begin(), st.copies.end());
        trickle_.input = st.pair % kPorts;
        trickle_.cls = st.pair / kPorts;
        trickle_.period = st.count;
        trickle_.buffers = st.list;
        trickle_.next_sc = sc_count_;
        break;
      case StepKind::kExpect:
        if (st.list != case_skips_) {
          std::string want;
          std::string got;
          for (int p : st.list) want += " " + pair_name(p);
          for (int p : case_skips_) got += " " + pair_name(p);
          fail("skips" + (got.empty() ? std::string(" none") : got) + ", expected" +
               (want.empty() ? std::string(" none") : want));
        }
        break;
      case StepKind::kTicksNone:
        if (class_ticks_[0] != case_ticks_[0] || class_ticks_[1] != case_ticks_[1])
          fail("an epoch tick came before the first copies of the case were filed");
        break;
      case StepKind::kTicksEach:
        for (int cls = 0; cls < 2; cls++)
          if (class_ticks_[cls] - case_ticks_[cls] < static_cast<uint64_t>(st.count))
            fail("class " + std::to_string(cls) + " took " + std::to_string(class_ticks_[cls] - case_ticks_[cls]) +
                 " epoch ticks in the case, expected at least " + std::to_string(st.count));
        break;
      case StepKind::kFill:
        fill_start(st.pair / kPorts, st.count != 0, st.pair % kPorts, st.list);
        break;
      case StepKind::kEvidence:
        check_evidence(st);
        break;
      case StepKind::kDelayMax:
      case StepKind::kDelayVs: {
        uint64_t bound = static_cast<uint64_t>(st.count);
        if (st.kind == StepKind::kDelayVs) bound += delays_[st.name];
        if (mark_skip_ == 0) {
          fail("the marked pair " + pair_name(mark_pair_) + " was never skipped");
        } else {
          uint64_t delay = mark_skip_ - mark_filed_;
          std::printf("%-13s skip %llu cycles after the mark, bound %llu\n", case_name_.c_str(),
                      static_cast<unsigned long long>(delay), static_cast<unsigned long long>(bound));
          if (delay > bound) fail("skip " + std::to_string(delay) + " cycles after the mark, bound " +
                                  std::to_string(bound));
        }
        mark_pair_ = -1;
        break;
      }
      case StepKind::kAlign: {
        // The delivery starting now is filed in phase 5, which should come
        // offset cycles after a broadcast of the pair
        int64_t last = bc_last_[st.pair];
        int64_t filing = static_cast<int64_t>(cycle_count_) + 5;
        int64_t period = 2 * kPorts;
        bool hit = last >= 0 && (((filing - st.count - last) % period) + period) % period == 0;
        if (!hit && align_tries_++ < 8 * period) {
          force_idle_ = true;
          return false;
        }
        if (!hit) fail("no SC start lines up with a broadcast of " + pair_name(st.pair));
        if (hit) align_due_ = true;
        if (hit && st.name == "no-stretch") no_idle_ = true;
        align_tries_ = 0;
        break;
      }
      default:
        return true;
    }
    script_.pop_front();
  }
  return true;
}

void Bench::start_sc() {
  trickle_write();
  fill_write();
  Copy c;
  bool have = false;
  if (wait_left_ > 0) {
    wait_left_--;
  } else if (instant_steps()) {
    if (random_left_ > 0) {
      random_left_--;
      have = pick_random(c);
    } else if (draining_) {
      bool open[2] = {false, false};
      have = pick_head(c, open);
    } else if (!script_.empty()) {
      Step& st = script_.front();
      if (st.kind == StepKind::kDeliver) {
        // Scripted copies are written in script order a few deliveries
        // ahead, unless the script wrote them already, and each is
        // delivered from the head of its VOQ once visible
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
          if (!known && delivered_.count(next.copy.uid) == 0) {
            Copy w = next.copy;
            if (w.mb < 0) w.mb = lazy_mb_++ % kPorts;
            write_copy(w);
          }
        }
        int mb = 0;
        size_t pos = 0;
        if (find_buffered(st.copy.uid, &mb, &pos) && pos == 0) {
          Copy& live = voq_[mb * 2 + st.copy.cls].front();
          if (visible(live) && credit_allows(live, false)) {
            c = live;
            voq_[mb * 2 + st.copy.cls].pop_front();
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
        anon_pct_ = 2;
        script_.pop_front();
      } else if (st.kind == StepKind::kAwaitSkip) {
        if (st.start == 0) st.start = cycle_count_;
        int n = 0;
        for (int p : case_skips_) n += p == st.pair ? 1 : 0;
        if (n > 0) {
          script_.pop_front();
        } else if (cycle_count_ - st.start > static_cast<uint64_t>(st.count)) {
          fail(pair_name(st.pair) + " was not skipped within " + std::to_string(st.count) + " cycles: " +
               model_.drain_state(st.pair % kPorts, st.pair / kPorts));
          script_.pop_front();
        }
      } else if (st.kind == StepKind::kWritten) {
        // Filler copies come and go on their own
        bool all = true;
        for (const Copy& w : write_q_) all = all && w.filler;
        for (const auto& q : voq_)
          for (const Copy& w : q) all = all && (w.filler || visible(w));
        if (all) script_.pop_front();
      } else if (st.kind == StepKind::kWaitTicks) {
        if (class_ticks_[st.pair] - case_ticks_[st.pair] >= static_cast<uint64_t>(st.count)) script_.pop_front();
      } else if (st.kind == StepKind::kEpochRoom || st.kind == StepKind::kEpochAlign) {
        // Room: a class whose next tick is closer than count class SCs is
        // filled past it. Alignment: every class is filled to count class
        // SCs before its next tick.
        uint32_t n = static_cast<uint32_t>(st.count);
        bool done = true;
        for (int cls = 0; cls < 2; cls++) {
          uint32_t low = class_count_[cls] & jx::kEpochMask;
          bool room = st.kind == StepKind::kEpochRoom;
          if (room ? low + n <= jx::kEpochMask : low == jx::kEpochMask - n) continue;
          done = false;
          if (!fill_[cls].on) fill_align(cls, st.list[static_cast<size_t>(cls)], room ? 0 : jx::kEpochMask - n);
        }
        if (done && fill_idle()) {
          case_ticks_[0] = class_ticks_[0];
          case_ticks_[1] = class_ticks_[1];
          read_pct_ = 60;
          script_.pop_front();
        }
      }
    }
  }
  if (align_due_ && !have) {
    fail("the aligned delivery did not start");
    align_due_ = false;
  }
  if (align_due_) {
    aligned_++;
    align_due_ = false;
  }
  if (!have && random_left_ == 0 && !draining_) have = pick_trickle(c);
  if (!have && random_left_ == 0 && !draining_) have = pick_filler(c);
  if (!have) return;

  bool closed = random_left_ > 0 && random_closed_[c.cls];
  if (!credit_allows(c, closed)) fail("testbench picked a copy without credit");
  take_credit(c, closed);
  outstanding_cls_[c.cls]++;
  outstanding_pair_[pair(c.input, c.cls)]--;
  if (inj_pending_ == 1) c.inj_single = true;
  if (inj_pending_ == 2) c.inj_double = true;
  inj_pending_ = 0;
  dl_active_ = true;
  dl_copy_ = c;
  dl_src_ = c.mb;
  delivery_starts_++;
  model_.buffer_take(c.mb, c.input, c.cls, c.seq);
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
    if (phase_next_ == 5 && !no_idle_ && (force_idle_ || pct(rng_) < 4)) {
      idle_left_ = force_idle_ ? 1 : 1 + pct(rng_) % 3;
      idle_left_--;
      phase_next_ = 6;
      force_idle_ = false;
    } else {
      phase_next_ = 0;
      second_next_ = !second_next_;
      no_idle_ = false;
    }
  } else {
    phase_next_++;
  }
  t->sc_phase_next = phase_next_;
  t->sc_second_next = second_next_;

  // The class clocks of the model follow the SC starts, and the ages take
  // a due tick in phase 3
  if (sc_start && !in_reset_) model_.sc_start();
  if (phase_ == 3 && !in_reset_) {
    for (int c = 0; c < 2; c++) {
      if (!tick_due_[c]) continue;
      tick_due_[c] = false;
      class_ticks_[c]++;
      std::printf("%-13s cycle %8llu class %d epoch tick %llu\n", case_name_.c_str(),
                  static_cast<unsigned long long>(cycle_count_), c, static_cast<unsigned long long>(class_ticks_[c]));
    }
  }

  // Credit returns move on one SC at every SC start
  if (sc_start) {
    for (int c = 0; c < 2; c++) {
      for (int k = 0; k < returns_last_sc_[c]; k++) {
        if (reserve_used_[c]) {
          reserve_used_[c] = false;
        } else {
          shared_used_--;
        }
      }
      returns_last_sc_[c] = returns_this_sc_[c];
      returns_this_sc_[c] = 0;
    }
  }
  for (int c = 0; c < 2; c++) {
    returns_this_sc_[c] += returns_next_cycle_[c];
    returns_next_cycle_[c] = 0;
  }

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
    if (!hold_ && !in_reset_) start_sc();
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

  drive_heads();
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
  if (t->bc_valid) bc_last_[pair(t->bc_input, t->bc_class)] = static_cast<int64_t>(cycle_count_);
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

  // Class counts and tick pulses of the unit, and the ticks that the middle
  // buffers have taken, against the model
  for (int c = 0; c < 2; c++) {
    uint32_t count = static_cast<uint32_t>(static_cast<uint64_t>(t->order_count) >> (c * jx::kStampBits)) &
                     jx::kStampMask;
    bool tick = (t->order_tick >> c) & 1;
    if (count != model_.order_count(c) || tick != model_.order_tick(c)) {
      char buf[200];
      std::snprintf(buf, sizeof buf, "class %d count %u tick %d in phase %d, model count %u tick %d", c, count, tick,
                    phase_, model_.order_count(c), model_.order_tick(c));
      fail(buf);
    }
    if (model_.ticks(c) != class_ticks_[c]) fail("class " + std::to_string(c) + " ticks differ from the model");
  }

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
    returns_next_cycle_[t->cr_class]++;
    outstanding_cls_[t->cr_class]--;
    if (outstanding_cls_[t->cr_class] < 0) fail("credit returned for a class with no slot in use");
    if (slots_in_use() < 0) fail("more credits returned than taken");
  }

  // Filing of the delivery, seen by the model at the end of the SC
  if (dl_active_ && phase_ == 5) {
    const Copy& c = dl_copy_;
    delivered_[c.uid] = c;
    last_ = c;
    if (pair(c.input, c.cls) == mark_pair_ && mark_skip_ == 0) mark_filed_ = cycle_count_;
    auto out = model_.arrive(c.input, c.cls, c.seq, c.kill, c.anon);
    for (const auto& o : out)
      if (!o.token) released_[pair(o.input, o.cls)].push_back(o);
  }

  observe_skip();

  // The report driven in this cycle, then the rules of the cycle
  if (bc_prev_valid_) model_.head_report(bc_prev_input_, bc_prev_class_, bc_prev_expected_, report_);
  model_.end_cycle();
  check_liveness();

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

// Loss timer expiry, the pair is taken from the design. A skip must step
// over no live number, must be permitted by the drain rules, and must not
// fall into phases 4 and 5 of an SC with a delivery.
void Bench::observe_skip() {
  auto* root = top_->rootp;
  if (!root->tb_output_top__DOT__u_dut__DOT__fire_any) return;
  uint64_t hot = root->tb_output_top__DOT__u_dut__DOT__fire_hot;
  int idx = 0;
  while (idx < kPorts * 2 && !((hot >> idx) & 1)) idx++;
  int input = idx % kPorts;
  int cls = idx / kPorts;
  int p = pair(input, cls);
  loss_fires_++;
  std::string what = "loss skip of " + pair_name(p) + " number " + std::to_string(model_.expected(input, cls));
  if (dl_active_ && (phase_ == 4 || phase_ == 5)) fail(what + " in phase " + std::to_string(phase_) + " of a delivery");
  if (!model_.skip_safe(input, cls)) fail(what + ", whose copy is queued, in delivery or not yet written");
  if (!model_.skip_permitted(input, cls, false))
    fail(what + " not permitted by the drain rules: " + model_.drain_state(input, cls));
  if (permit_since_[p] != 0 && cycle_count_ - permit_since_[p] > max_latency_)
    max_latency_ = cycle_count_ - permit_since_[p];
  case_skips_.push_back(p);
  if (random_left_ == 0 && case_name_.rfind("random", 0) != 0 && case_name_ != "after-reset")
    std::printf("%-13s cycle %8llu skip of %s number %d\n", case_name_.c_str(),
                static_cast<unsigned long long>(cycle_count_), pair_name(p).c_str(), model_.expected(input, cls));
  if (p == mark_pair_ && mark_skip_ == 0) {
    mark_skip_ = cycle_count_;
    delays_[case_name_] = mark_skip_ - mark_filed_;
  }
  auto out = model_.loss_timeout(input, cls);
  for (const auto& o : out)
    if (!o.token) released_[pair(o.input, o.cls)].push_back(o);
}

// A pair that the rules permit strictly is skipped within the live bound
void Bench::check_liveness() {
  for (int p = 0; p < kPorts * 2; p++) {
    int input = p % kPorts;
    int cls = p / kPorts;
    if (!model_.skip_permitted(input, cls, true)) {
      permit_since_[p] = 0;
      permit_reported_[p] = false;
      continue;
    }
    if (permit_since_[p] == 0) permit_since_[p] = cycle_count_;
    if (!permit_reported_[p] && cycle_count_ - permit_since_[p] > static_cast<uint64_t>(kLiveBound)) {
      permit_reported_[p] = true;
      fail(pair_name(p) + " permitted by the drain rules for " + std::to_string(kLiveBound) +
           " cycles and not skipped: " + model_.drain_state(input, cls));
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

// The evidence copy that the unit holds for a pair against the model, and
// the age that the case expects
void Bench::check_evidence(const Step& st) {
  auto* root = top_->rootp;
  int p = st.pair;
  bool valid = (static_cast<uint64_t>(root->tb_output_top__DOT__u_dut__DOT__u_loss__DOT__ev_valid_reg) >> p) & 1;
  uint32_t stamp = root->tb_output_top__DOT__u_dut__DOT__u_loss__DOT__ev_stamp_reg[p];
  int age = root->tb_output_top__DOT__u_dut__DOT__u_loss__DOT__ev_age_reg[p];
  jx::Stamp want;
  if (!model_.evidence_copy(p % kPorts, p / kPorts, &want)) {
    fail("the model holds no single evidence copy of " + pair_name(p));
    return;
  }
  std::printf("%-13s evidence of %s: valid %d stamp %u age %d, model stamp %u age %d\n", case_name_.c_str(),
              pair_name(p).c_str(), valid, stamp, age, want.stamp, want.age);
  if (!valid || stamp != want.stamp || age != want.age) fail("evidence of " + pair_name(p) + " differs from the model");
  if (want.age != st.count)
    fail("model evidence age of " + pair_name(p) + " is " + std::to_string(want.age) + ", expected " +
         std::to_string(st.count));
}

// ----------------------------------------------------------------------------
// Settle point: counts and expected numbers
// ----------------------------------------------------------------------------
void Bench::check_settled(const std::string& where) {
  auto* t = top_.get();
  char buf[200];
  for (int p = 0; p < kPorts * 2; p++) {
    if (!released_[p].empty()) {
      std::snprintf(buf, sizeof buf, "input %d class %d has %zu released cells never read", p % kPorts, p / kPorts,
                    released_[p].size());
      fail(buf);
      released_[p].clear();
    }
  }
  if (evt_late_ != model_.late_count()) fail("late " + std::to_string(evt_late_) + ", model " + std::to_string(model_.late_count()));
  if (evt_kill_ != model_.kill_count()) fail("kill " + std::to_string(evt_kill_) + ", model " + std::to_string(model_.kill_count()));
  if (evt_loss_ != model_.loss_count()) fail("loss " + std::to_string(evt_loss_) + ", model " + std::to_string(model_.loss_count()));
  for (int cls = 0; cls < 2; cls++) {
    int lost = lost_sum(cls);
    if (lost != model_.lost_count(cls))
      fail("lost count class " + std::to_string(cls) + " is " + std::to_string(lost) + ", model " +
           std::to_string(model_.lost_count(cls)));
  }
  if (model_.errors() != model_errors_)
    fail("model reports " + std::to_string(model_.errors() - model_errors_) +
         " errors: a duplicate tag, a skip over a live number or a delivery behind a head");
  model_errors_ = model_.errors();

  // Held cells and held kill tokens keep their slots, everything else is free
  if (slots_in_use() != model_.held())
    fail(std::to_string(slots_in_use()) + " slots in use, model holds " + std::to_string(model_.held()));

  // Every pair broadcast once with its expected number
  for (int k = 0; k < kPorts * 2 + 2; k++) {
    cycle();
    if (t->bc_valid) {
      int input = t->bc_input;
      int cls = t->bc_class;
      if (static_cast<int>(t->bc_expected) != model_.expected(input, cls))
        fail("expected of input " + std::to_string(input) + " class " + std::to_string(cls) + " is " +
             std::to_string(static_cast<int>(t->bc_expected)) + ", model " +
             std::to_string(model_.expected(input, cls)));
    }
  }
  std::printf("%-13s cycle %8llu read %6d late %4d kill %4d loss %4d lost %d/%d held %d slots %d\n", where.c_str(),
              static_cast<unsigned long long>(cycle_count_), cells_read_, evt_late_, evt_kill_, evt_loss_,
              model_.lost_count(0), model_.lost_count(1), model_.held(), slots_in_use());
}

// Core reset: every copy in flight is gone, the sequence numbering and the
// SC count restart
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
  force_idle_ = false;
  resets_++;
  model_.reset();
  model_.set_loss_timeout(kLossTimeout);
  model_errors_ = 0;
  for (int c = 0; c < 2; c++) {
    class_count_[c] = 0;
    class_ticks_[c] = 0;
    tick_due_[c] = false;
    fill_[c] = Filler();
  }
  fill_turn_ = 0;
  next_issue_.assign(kPorts * 2, 0);
  released_.assign(kPorts * 2, {});
  delivered_.clear();
  shared_used_ = 0;
  for (int c = 0; c < 2; c++) {
    reserve_used_[c] = false;
    returns_next_cycle_[c] = 0;
    returns_this_sc_[c] = 0;
    returns_last_sc_[c] = 0;
    outstanding_cls_[c] = 0;
    random_closed_[c] = false;
  }
  read_pct_ = 60;
  evt_late_ = 0;
  evt_kill_ = 0;
  evt_loss_ = 0;
  inj_pending_ = 0;
  lost_diverged_ = false;
  bc_prev_valid_ = false;
  bc_last_.assign(kPorts * 2, -1);
  voq_.assign(kPorts * 2, {});
  write_q_.clear();
  outstanding_pair_.assign(kPorts * 2, 0);
  cp_valid_ = 0;
  cp_class_ = 0;
  for (auto& r : report_next_) r = jx::HeadReport();
  draining_ = false;
  trickle_ = Trickle();
  permit_since_.assign(kPorts * 2, 0);
  permit_reported_.assign(kPorts * 2, false);
  case_skips_.clear();
  mark_pair_ = -1;
}

int Bench::run() {
  auto* t = top_.get();
  reset_all(8);
  build_script();

  // A unit that stops releasing can leave a delivery or a step waiting for
  // good, so the run also ends after a stretch without either
  uint64_t limit = part_ == Part::kMain    ? 4000000
                   : part_ == Part::kEpoch ? 40000000
                   : part_ == Part::kStall ? 20000000
                                           : 70000000;
  const uint64_t stall_cycles = 100000;
  uint64_t progress_cycle = 0;
  size_t steps_seen = script_.size();
  uint64_t starts_seen = 0;
  while (!script_.empty() && cycle_count_ < limit) {
    StepKind front = script_.front().kind;
    bool long_wait = wait_left_ > 0 || random_left_ > 0 || front == StepKind::kWaitTicks ||
                     front == StepKind::kEpochAlign || front == StepKind::kEpochRoom;
    if (long_wait || script_.size() != steps_seen || delivery_starts_ != starts_seen) {
      progress_cycle = cycle_count_;
      steps_seen = script_.size();
      starts_seen = delivery_starts_;
    }
    if (cycle_count_ - progress_cycle > stall_cycles) {
      fail("no delivery and no script step for " + std::to_string(stall_cycles) + " cycles, " +
           std::to_string(script_.size()) + " steps left",
           true);
      break;
    }

    // A case built after a core reset takes its numbers from the restart
    if (script_.front().kind == StepKind::kBuild && random_left_ == 0 && wait_left_ == 0) {
      std::deque<Step> rest;
      std::string what = script_.front().name;
      script_.pop_front();
      rest.swap(script_);
      if (what == "epoch") build_epoch_case();
      if (what == "stall") build_stall_cases();
      for (const Step& st : rest) script_.push_back(st);
      continue;
    }
    if (script_.front().kind == StepKind::kReset && random_left_ == 0 && wait_left_ == 0) {
      std::printf("reset with %d held, %d slots in use\n", model_.held(), slots_in_use());
      reset_all(5);
      script_.pop_front();
      continue;
    }
    if (script_.front().kind == StepKind::kSettle && random_left_ == 0 && wait_left_ == 0) {
      // Deliver the copies left in the middle buffers before the settle point
      fill_[0].on = false;
      fill_[1].on = false;
      if (!buffers_empty()) {
        draining_ = true;
        cycle();
        continue;
      }
      draining_ = false;
      trickle_ = Trickle();
      read_pct_ = 60;
      // Let chains, timers and reads settle
      hold_ = true;
      for (int k = 0; k < 120 * 6; k++) cycle();
      uint64_t settle_end = cycle_count_ + 100000;
      while ((rd_pending_ || t->eg_avail) && cycle_count_ < settle_end) cycle();
      if (rd_pending_ || t->eg_avail) fail("reads still pending 100000 cycles into the settle point");
      for (int k = 0; k < 12; k++) cycle();
      check_settled(script_.front().name);
      hold_ = false;
      script_.pop_front();
      continue;
    }
    cycle();
  }
  if (!script_.empty()) fail("script did not finish", true);
  if (evt_corr_ != exp_corr_) fail("corrected-error events differ from injected single errors read");
  if (evt_uncorr_ != exp_uncorr_) fail("uncorrected-error events differ from injected double errors read");
  std::printf("cycles %llu, cells read %d, loss fires %d, longest permit to skip %llu cycles, aligned steps %d, "
              "ecc corr %d uncorr %d\n",
              static_cast<unsigned long long>(cycle_count_), cells_read_, loss_fires_,
              static_cast<unsigned long long>(max_latency_), aligned_, evt_corr_, evt_uncorr_);
  int aligned_cases = (part_ == Part::kMain || part_ == Part::kAll) ? 6 : 0;
  if (aligned_ != aligned_cases)
    fail("aligned steps " + std::to_string(aligned_) + ", expected " + std::to_string(aligned_cases));
  if (errors_ || ctx_->gotError()) {
    std::printf("FAIL: %d mismatches\n", errors_);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  // Long parts report their ticks as they go
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  Part part = Part::kAll;
  for (int k = 1; k < argc; k++) {
    if (std::strncmp(argv[k], "--seed=", 7) == 0) seed = static_cast<uint32_t>(std::strtoul(argv[k] + 7, nullptr, 0));
    if (std::strncmp(argv[k], "--part=", 7) != 0) continue;
    if (std::strcmp(argv[k] + 7, "main") == 0) {
      part = Part::kMain;
    } else if (std::strcmp(argv[k] + 7, "epoch") == 0) {
      part = Part::kEpoch;
    } else if (std::strcmp(argv[k] + 7, "stall") == 0) {
      part = Part::kStall;
    } else if (std::strcmp(argv[k] + 7, "all") != 0) {
      std::printf("FAIL: unknown %s\n", argv[k]);
      return 1;
    }
  }
  Bench bench(seed, part);
  int rc = bench.run();
  return rc;
}
