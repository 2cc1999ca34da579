// ============================================================================
// jx_sel_model.h : copy selector reference model
// ============================================================================

#ifndef JX_SEL_MODEL_H
#define JX_SEL_MODEL_H

#include <cstdint>
#include <vector>

namespace jx {

// Classes
constexpr int kClassHigh = 0;
constexpr int kClassLow  = 1;
constexpr int kClasses   = 2;

// Middle buffer occupancy up to which a buffer takes a new copy
constexpr int kMbAvailMax = 126;

// Decisions between extra steps of the allocation pointer
constexpr int kExtraStepPeriod = 4;

// LFSR that sizes the extra step: reset value and Galois taps
constexpr uint32_t kStepLfsrSeed = 0xACE1u;
constexpr uint32_t kStepLfsrTaps = 0xB400u;

inline uint32_t step_lfsr_next(uint32_t v) { return (v >> 1) ^ ((v & 1u) ? kStepLfsrTaps : 0u); }

// One decision. Per-input vectors are indexed by input; cls, fcn and offset
// are meaningful only where valid is set.
struct SelDecision {
  std::vector<int> order;
  std::vector<bool> valid;
  std::vector<int> cls, fcn;
  std::vector<int> offset;
  int ptr = 0;
  uint32_t avail = 0;
  int total = 0;
  bool hold = false;
  std::vector<int> reserved;
  int age_pick = -1;   // input selected by the age override, -1 if none
  int capacity = 0;    // C, available buffers
};

class SelectorModel {
 public:
  explicit SelectorModel(int ports);
  SelectorModel(int inputs, int buffers);

  void reset();

  // Visible to the next decide()
  void enqueue(int input, int cls, int fcn);
  void release(int mb);
  void set_aged(int input, int cls, int fcn, bool aged);

  // One scheduling cycle, applies its own dequeues and reservations
  SelDecision decide(bool age_enable, int hold_limit);

  int queue_count(int input, int cls, int fcn) const;
  int mb_count(int mb) const;

  // Test preset of one middle buffer count
  void set_mb_count(int mb, int count);

  // State views
  int inputs() const { return inputs_; }
  int buffers() const { return buffers_; }
  int alloc_ptr() const { return alloc_ptr_; }
  int aged_ptr() const { return aged_ptr_; }
  int rotation_ptr(int fcn, int cls) const;
  int decision_count() const { return decision_count_; }
  uint32_t step_lfsr() const { return step_lfsr_; }
  int hold_count() const { return hold_count_; }
  int hold_input() const { return hold_input_; }
  int errors() const { return errors_; }

 private:
  int qindex(int input, int cls, int fcn) const;
  bool aged_effective(int input, int cls, int fcn) const;

  int inputs_;
  int buffers_;
  std::vector<int> queue_count_;   // (input, class, fcn)
  std::vector<bool> aged_;         // (input, class, fcn)
  std::vector<int> mb_count_;
  std::vector<int> rotation_ptr_;  // (fcn, class)
  std::vector<int> last_deq_;      // queue index dequeued by the previous decision, -1 if none
  int alloc_ptr_ = 0;
  int aged_ptr_ = 0;
  int decision_count_ = 0;
  uint32_t step_lfsr_ = kStepLfsrSeed;
  int hold_count_ = 0;
  int hold_input_ = -1;
  int errors_ = 0;
};

}  // namespace jx

#endif
