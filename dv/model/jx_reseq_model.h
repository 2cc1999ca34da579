// ============================================================================
// jx_reseq_model.h : output resequencer reference model
// ============================================================================

#ifndef JX_RESEQ_MODEL_H
#define JX_RESEQ_MODEL_H

#include <cstddef>
#include <cstdint>
#include <deque>
#include <set>
#include <string>
#include <vector>

namespace jx {

// A released entry. Tokens step the expected number and send nothing to egress.
struct ReseqOut {
  int input, cls, seq;
  bool token;
};

// Classification of one arrival
enum class ReseqArrival { kInOrder, kAhead, kLate, kAnon };

// Loss timer length in cycles. Values below four broadcast rounds act as that
// minimum, so every VOQ head has seen the current expected number first.
constexpr int kLossRoundsMin = 4;
inline int loss_timer_min(int ports) { return kLossRoundsMin * 2 * ports; }
inline int loss_timer_cycles(int cfg_loss_timeout, int ports) {
  return cfg_loss_timeout < loss_timer_min(ports) ? loss_timer_min(ports) : cfg_loss_timeout;
}

// ----------------------------------------------------------------------------
// Write stamps and epoch ages
// ----------------------------------------------------------------------------
constexpr int kStampBits = 20;
constexpr uint32_t kStampMask = (1u << kStampBits) - 1;
constexpr int kEpochBits = 17;
constexpr uint32_t kEpochMask = (1u << kEpochBits) - 1;
constexpr int kAgeBits = 4;
constexpr int kAgeMax = (1 << kAgeBits) - 1;

struct Stamp {
  uint32_t stamp = 0;
  int age = 0;
};

// a was written no later than b, for certain
bool no_later(const Stamp& a, const Stamp& b);

// Report of one middle buffer for the VOQ compared with a broadcast
struct HeadReport {
  bool ahead = false;
  bool known = false;
  Stamp head;
};

class ReseqModel {
 public:
  explicit ReseqModel(int ports);
  void reset();

  // One arriving copy. kill marks a kill token, anon an anonymous token (seq
  // is then ignored, input names the pair whose copy was lost). Returns what
  // is released as a consequence, in order, including chains of held tags.
  std::vector<ReseqOut> arrive(int input, int cls, int seq, bool kill, bool anon);

  // Loss timer of (input, class) expired: the expected number steps by one,
  // the lost-copy count of the pair drops and held tags chain out.
  std::vector<ReseqOut> loss_timeout(int input, int cls);

  // Chain release one tag per step instead of all at once, as the design
  // does one per cycle. While a step is pending the pair is not waiting.
  void set_chain_per_step(bool on) { chain_per_step_ = on; }
  bool chain_pending() const;
  bool chain_pending(int input, int cls) const;
  std::vector<ReseqOut> chain_step();   // at most one tag, lowest pair first

  // A pair waits when it holds a tag and none of its held tags equals the
  // expected number, or when a middle buffer reports a head of the pair
  // ahead of expected (head_ahead, seen only by the caller).
  bool waiting(int input, int cls, bool head_ahead = false) const;

  // Whether the pair may be skipped as far as the resequencer knows: a loss
  // is recorded for the pair and it waits. Other arrivals of the class never
  // stop the loss timer.
  bool loss_possible(int input, int cls) const;
  bool loss_possible(int input, int cls, bool head_ahead) const;

  int expected(int input, int cls) const;
  int held() const;
  int held(int input, int cls) const;
  int held_in_class(int cls) const;
  int late_count() const { return late_count_; }
  int kill_count() const { return kill_count_; }
  int lost_count(int cls) const;                       // sum over inputs
  int lost_count(int input, int cls) const { return lost_[pair(input, cls)]; }
  int loss_count() const { return loss_count_; }
  int anon_count() const { return anon_count_; }
  int errors() const { return errors_; }
  ReseqArrival last_arrival() const { return last_arrival_; }

  // Output-buffer slots. A held tag (cell or kill token) keeps its slot. The
  // resequencer frees a slot itself for an anonymous token, a late copy and
  // a kill token once its number is reached; a released cell frees its slot
  // at the egress read. Counts are totals since reset.
  int freed_count(int cls) const { return freed_[cls]; }
  int released_cells(int cls) const { return released_cells_[cls]; }
  int credits_due(int cls) const { return freed_[cls] + released_cells_[cls]; }

  // --------------------------------------------------------------------------
  // Copies on their way to this output
  // --------------------------------------------------------------------------
  // A number is live from its decision (issue) until its copy is filed, also
  // as an anonymous token. A copy joins the VOQ (buffer, class) when it is
  // written and leaves it at the start of its delivery, from the head only,
  // and it is in delivery until filed. The caller reports every copy, and a
  // write returns the stamp of the copy.
  void issue(int input, int cls, int seq);
  uint32_t buffer_write(int mb, int input, int cls, int seq, bool anon = false);
  void buffer_take(int mb, int input, int cls, int seq);
  bool queued(int input, int cls, int seq) const;
  bool live(int input, int cls, int seq) const;

  // A skip must never step over a number that is live. This is the truth
  // from the copies, independent of what the output can see.
  bool skip_safe(int input, int cls) const;
  int loss_timer_cycles(int cfg_loss_timeout) const { return jx::loss_timer_cycles(cfg_loss_timeout, ports_); }

  // --------------------------------------------------------------------------
  // Class counts and epoch ticks of this output
  // --------------------------------------------------------------------------
  // A class SC of class c is an SC in which a copy of class c is written for
  // this output. Its count steps in phase 1 and is seen from phase 2, and a
  // step to the first count of an epoch drives the tick pulse in phase 2,
  // which every age takes in phase 3. The caller marks every SC start and
  // ends every cycle, and reports the writes of an SC in its first cycle.
  void sc_start();
  uint32_t order_count(int cls) const { return clock_[cls].count; }
  bool order_tick(int cls) const { return clock_[cls].pulse; }
  uint64_t ticks(int cls) const { return clock_[cls].ticks; }
  bool age_tick(int cls) const { return clock_[cls].tick_now; }
  int age_since(int cls, uint64_t write_tick) const;

  // VOQ heads as the middle buffers report them for a broadcast of (input,
  // class, expected), without the grant and link timing of the buffers
  std::vector<HeadReport> heads(int input, int cls, int expected) const;

  // --------------------------------------------------------------------------
  // Drain rules of the loss timer, advanced once per cycle
  // --------------------------------------------------------------------------
  // The caller reports each cycle's answer with the expected number that
  // was broadcast, then ends the cycle. Where the design may take an event
  // a few cycles earlier or later, or may pick either of two heads whose
  // order is unknown, the rules are kept twice: loose grants everything
  // that some allowed timing or pick grants, strict only what every one
  // grants. A skip of the design must be permitted loosely, and a skip that
  // is permitted strictly must come within the release bound.
  void set_loss_timeout(int cfg_loss_timeout) { loss_timeout_cfg_ = cfg_loss_timeout; }
  void head_report(int input, int cls, int expected, const std::vector<HeadReport>& heads);
  void end_cycle();
  bool skip_permitted(int input, int cls, bool strict) const;
  bool drained(int input, int cls, bool strict) const;
  bool evidence(int input, int cls) const;
  // The evidence copy with its present age, where only one copy can be it
  bool evidence_copy(int input, int cls, Stamp* copy) const;
  int timer(int input, int cls) const { return drain_[pair(input, cls)].timer; }
  std::string drain_state(int input, int cls) const;
  uint64_t cycle() const { return cycle_; }
  uint64_t drain_start(int cls) const { return snap_cycle_[cls]; }

  // Cycles by which the design may take an event earlier or later
  static constexpr int kSlack = 4;

  // Cycles within which the release engine takes a pending pair
  int release_issue_cycles() const { return 12 * (6 * ports_ + 132) / 5 + 1; }

 private:
  struct Tag {
    int seq;
    bool token;
  };

  struct Queued {
    int input, seq;
    bool anon;
    uint32_t stamp;
    uint64_t write_tick;    // class ticks up to and with its write SC
    uint64_t write_cycle;   // cycle in which the output counts it
  };

  struct ClassClock {
    uint32_t count = 0;       // as driven
    bool written = false;     // this SC is a class SC
    bool step_due = false;    // its step is not yet seen
    uint32_t stamp = 0;       // count after the step of this SC
    uint64_t stamp_tick = 0;  // ticks with the one of this SC
    bool pulse = false;       // tick pulse driven in this cycle
    uint64_t ticks = 0;       // ticks taken by the ages
    bool tick_now = false;    // one taken in this cycle
  };

  // A possible evidence copy: the stamp and the class tick count at its
  // write, or saturated once its age is known to be at the top value
  struct Evidence {
    uint32_t stamp;
    bool saturated;
    uint64_t write_tick;
  };

  struct Drain {
    int timer = 0;
    bool ahead_seen = false;
    bool covered = false;
    uint64_t covered_at = 0;           // cycle of the drain that first covered it
    bool done[2] = {false, false};     // loose, strict
    std::vector<Evidence> ev;          // possible values of the evidence stamp
    std::vector<bool> own_seen;        // per buffer
    std::vector<bool> newer[2];        // per buffer, loose and strict
  };

  int pair(int input, int cls) const { return input * 2 + cls; }
  int voq(int mb, int cls) const { return mb * 2 + cls; }
  void step(int input, int cls, std::vector<ReseqOut>& out);
  void chain(int input, int cls, std::vector<ReseqOut>& out);
  bool release_next(int input, int cls, std::vector<ReseqOut>& out);
  void account(const std::vector<ReseqOut>& out, std::size_t from);
  void on_step(int input, int cls);
  void settle_live(int input, int cls, int seq);

  Stamp evidence_at(const Evidence& e, uint64_t ticks) const;
  void step_seen(ClassClock& k);
  void tick_taken(ClassClock& k);
  bool snap_open(int input, int cls, int mb, bool strict) const;
  bool other_ok(int input, int cls, int mb) const;
  bool buffer_clear(int input, int cls, int mb, bool strict) const;

  int ports_;
  bool chain_per_step_ = false;
  std::vector<int> expected_;            // (input, class)
  std::vector<std::vector<Tag>> held_;   // (input, class)
  std::vector<int> lost_;                // (input, class)
  int freed_[2] = {0, 0};
  int released_cells_[2] = {0, 0};
  int late_count_ = 0;
  int kill_count_ = 0;
  int loss_count_ = 0;
  int anon_count_ = 0;
  int errors_ = 0;
  ReseqArrival last_arrival_ = ReseqArrival::kInOrder;

  // Copies
  std::vector<std::deque<Queued>> voq_;  // (buffer, class)
  std::vector<std::multiset<int>> live_; // (input, class)
  std::vector<uint64_t> write_cycle_;    // per input, cycle of the last write plus one
  bool in_flight_ = false;
  int flight_mb_ = 0;
  Queued flight_{};
  int flight_cls_ = 0;

  // Class clocks, phase and cycle count
  ClassClock clock_[2];
  int phase_ = 0;
  uint64_t cycle_ = 0;

  // Drain rules
  int loss_timeout_cfg_ = 0;
  std::vector<Drain> drain_;             // (input, class)
  std::vector<bool> other_valid_;        // (buffer, class)
  std::vector<int> other_input_;         // (buffer, class)
  std::vector<uint64_t> take_cycle_;     // (buffer, class), cycle after the last delivery start
  uint64_t snap_cycle_[2] = {0, 0};      // last drain start of the class
  uint64_t prev_snap_cycle_[2] = {0, 0}; // the one before it
  uint64_t late_start_until_[2] = {0, 0}; // last cycle of a drain start by a chain
};

}  // namespace jx

#endif
