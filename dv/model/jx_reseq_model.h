// ============================================================================
// jx_reseq_model.h : output resequencer reference model
// ============================================================================

#ifndef JX_RESEQ_MODEL_H
#define JX_RESEQ_MODEL_H

#include <cstddef>
#include <deque>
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

  // Middle-buffer view of this output, kept only when the caller reports the
  // copies. A copy joins the VOQ (buffer, class) when it is written and
  // leaves it when its delivery starts, and it is in delivery until filed.
  void buffer_write(int mb, int input, int cls, int seq);
  void buffer_take(int mb, int input, int cls, int seq);
  bool queued(int input, int cls, int seq) const;

  // A skip may not step over a number whose copy is still in a middle buffer
  // or in delivery. The exception is a class with a recorded loss on more
  // than one pair, where the quiet-class rule may skip such a copy.
  bool skip_allowed(int input, int cls) const;
  int loss_timer_cycles(int cfg_loss_timeout) const { return jx::loss_timer_cycles(cfg_loss_timeout, ports_); }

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

 private:
  struct Tag {
    int seq;
    bool token;
  };

  int pair(int input, int cls) const { return input * 2 + cls; }
  void step(int input, int cls, std::vector<ReseqOut>& out);
  void chain(int input, int cls, std::vector<ReseqOut>& out);
  bool release_next(int input, int cls, std::vector<ReseqOut>& out);
  void account(const std::vector<ReseqOut>& out, std::size_t from);

  struct Queued {
    int input, seq;
  };

  int ports_;
  bool chain_per_step_ = false;
  std::vector<std::deque<Queued>> voq_;  // (buffer, class)
  bool in_flight_ = false;
  int flight_input_ = 0;
  int flight_cls_ = 0;
  int flight_seq_ = 0;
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
};

}  // namespace jx

#endif
