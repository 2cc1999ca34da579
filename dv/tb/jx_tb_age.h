// ============================================================================
// jx_tb_age.h : expected age flags of the input-buffer queue heads
// ============================================================================

#ifndef JX_TB_AGE_H
#define JX_TB_AGE_H

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

namespace tb {

struct ScRecord;

constexpr int kIbFatalChecks = 3;  // fatal flags per input buffer

// Per (input, queue), the SC at which the present head became head, and the
// queue_aged flag that age_limit gives for it in phase 0 of every SC
class AgeCheck {
 public:
  static constexpr int kResetLimit = 256;  // AGE.age_limit after a core reset

  AgeCheck(int ports, int queues);

  // Core reset: empty queues, SC count from 0, reset value of the limit
  void reset();

  // AGE write in its APB setup cycle, and its completion
  void limit_launch(int limit);
  void limit_done(bool err);

  // The buffer of an input raised a fatal event, so its queues are undefined
  // until the next core reset
  void fatal(int input);

  // Enqueue at the input buffer (ib_enq) and its report to the selector
  // (sel_enq), in the current SC
  void admit(int input);
  void report(int input, int queue);

  // Record of a new SC: checks its aged flags, then unlinks the heads that
  // its dec_* name. Mismatches are appended to errors.
  void sc(const ScRecord& rec, std::vector<std::string>& errors);

  int64_t current_sc() const { return sc_; }

  uint64_t flags_checked = 0;
  uint64_t aged_checked = 0;  // of them, expected and seen aged
  uint64_t flags_open = 0;    // left open by the two SCs of an enqueue
  uint64_t flags_undefined = 0;

 private:
  struct Queue {
    int count = 0;
    int64_t head_first = 0;  // earliest SC the present head can have become head in
    int64_t head_last = 0;   // latest such SC
    int64_t unlinked = -1;   // SC of the last unlink
  };

  Queue& queue(int input, int q) { return queues_[static_cast<size_t>(input * nq_ + q)]; }

  int ports_;
  int nq_;
  int64_t sc_ = -1;
  std::vector<Queue> queues_;
  std::vector<std::deque<int64_t>> admits_;  // SCs of enqueues not yet reported, per input
  std::vector<bool> undefined_;
  std::vector<int> limits_;                  // values the limit may have, more than one while a write lands
  int launched_ = -1;                        // value of the AGE write in flight
};

}  // namespace tb

#endif
