// ============================================================================
// jx_sel_model.cpp : copy selector reference model
// ============================================================================

#include "jx_sel_model.h"

namespace jx {

SelectorModel::SelectorModel(int ports) : SelectorModel(ports, ports) {}

SelectorModel::SelectorModel(int inputs, int buffers) : inputs_(inputs), buffers_(buffers) {
  reset();
}

void SelectorModel::reset() {
  queue_count_.assign(inputs_ * kClasses * buffers_, 0);
  aged_.assign(inputs_ * kClasses * buffers_, false);
  mb_count_.assign(buffers_, 0);
  rotation_ptr_.assign((buffers_ + 1) * kClasses, 0);
  last_deq_.assign(inputs_, -1);
  alloc_ptr_ = 0;
  aged_ptr_ = 0;
  decision_count_ = 0;
  step_lfsr_ = kStepLfsrSeed;
  hold_count_ = 0;
  hold_input_ = -1;
  errors_ = 0;
}

int SelectorModel::qindex(int input, int cls, int fcn) const {
  return (input * kClasses + cls) * buffers_ + (fcn - 1);
}

void SelectorModel::enqueue(int input, int cls, int fcn) {
  if (input < 0 || input >= inputs_ || cls < 0 || cls >= kClasses || fcn < 1 || fcn > buffers_) {
    errors_++;
    return;
  }
  queue_count_[qindex(input, cls, fcn)]++;
}

void SelectorModel::release(int mb) {
  if (mb < 0 || mb >= buffers_ || mb_count_[mb] == 0) {
    errors_++;
    return;
  }
  mb_count_[mb]--;
}

void SelectorModel::set_aged(int input, int cls, int fcn, bool aged) {
  aged_[qindex(input, cls, fcn)] = aged;
}

int SelectorModel::queue_count(int input, int cls, int fcn) const {
  return queue_count_[qindex(input, cls, fcn)];
}

int SelectorModel::mb_count(int mb) const { return mb_count_[mb]; }

void SelectorModel::set_mb_count(int mb, int count) { mb_count_[mb] = count; }

int SelectorModel::rotation_ptr(int fcn, int cls) const {
  return rotation_ptr_[fcn * kClasses + cls];
}

// The aged flag of a queue that the previous decision dequeued still
// describes the old head, so it is ignored for one decision.
bool SelectorModel::aged_effective(int input, int cls, int fcn) const {
  int q = qindex(input, cls, fcn);
  if (!aged_[q] || queue_count_[q] == 0) return false;
  return last_deq_[input] != cls * buffers_ + (fcn - 1);
}

SelDecision SelectorModel::decide(bool age_enable, int hold_limit) {
  const int num_in = inputs_;
  const int num_mb = buffers_;

  SelDecision d;
  d.valid.assign(num_in, false);
  d.cls.assign(num_in, 0);
  d.fcn.assign(num_in, 0);
  d.offset.assign(num_in, 0);
  d.ptr = alloc_ptr_;

  // Availability
  int capacity = 0;
  for (int m = 0; m < num_mb; m++) {
    if (mb_count_[m] <= kMbAvailMax) {
      d.avail |= 1u << m;
      capacity++;
    }
  }
  d.capacity = capacity;
  int remaining = capacity;

  auto select = [&](int input, int cls, int fcn) {
    d.valid[input] = true;
    d.cls[input] = cls;
    d.fcn[input] = fcn;
    d.offset[input] = d.total;
    d.total += fcn;
    d.order.push_back(input);
    remaining -= fcn;
  };

  // Age override
  bool held_this = false;
  int held_input = -1;
  if (age_enable) {
    int pick = -1;
    int pick_cls = 0;
    int pick_fcn = 0;
    for (int k = 0; k < num_in && pick < 0; k++) {
      int i = (aged_ptr_ + k) % num_in;
      for (int f = num_mb; f >= 1 && pick < 0; f--) {
        for (int c = 0; c < kClasses; c++) {
          if (aged_effective(i, c, f)) {
            pick = i;
            pick_cls = c;
            pick_fcn = f;
            break;
          }
        }
      }
    }
    if (pick >= 0) {
      aged_ptr_ = (pick + 1) % num_in;
      if (pick_fcn <= capacity) {
        select(pick, pick_cls, pick_fcn);
        d.age_pick = pick;
      } else {
        if (hold_count_ < hold_limit) {
          held_this = true;
          held_input = pick;
          hold_count_++;
        }
      }
    }
  }
  if (!held_this) hold_count_ = 0;
  hold_input_ = held_input;
  d.hold = held_this;

  // LFCNF walk, levels from the largest FCN down
  if (!held_this) {
    for (int f = num_mb; f >= 1; f--) {
      for (int c = 0; c < kClasses; c++) {
        int start = rotation_ptr_[f * kClasses + c];
        int last = -1;
        for (int k = 0; k < num_in; k++) {
          int i = (start + k) % num_in;
          if (d.valid[i]) continue;
          bool high_here = queue_count_[qindex(i, kClassHigh, f)] > 0;
          bool candidate = (c == kClassHigh) ? high_here
                                             : (!high_here && queue_count_[qindex(i, kClassLow, f)] > 0);
          if (candidate && f <= remaining) {
            select(i, c, f);
            last = i;
          }
        }
        if (last >= 0) rotation_ptr_[f * kClasses + c] = (last + 1) % num_in;
      }
    }
  }

  // Dequeues
  for (int i = 0; i < num_in; i++) {
    if (d.valid[i]) {
      queue_count_[qindex(i, d.cls[i], d.fcn[i])]--;
      last_deq_[i] = d.cls[i] * num_mb + (d.fcn[i] - 1);
    } else {
      last_deq_[i] = -1;
    }
  }

  // Reservation
  int m = alloc_ptr_;
  int last_reserved = -1;
  for (int k = 0; k < num_mb && static_cast<int>(d.reserved.size()) < d.total; k++) {
    int b = (alloc_ptr_ + k) % num_mb;
    if (d.avail & (1u << b)) {
      d.reserved.push_back(b);
      mb_count_[b]++;
      last_reserved = b;
    }
  }
  if (static_cast<int>(d.reserved.size()) != d.total) errors_++;
  if (last_reserved >= 0) m = (last_reserved + 1) % num_mb;

  // Decision counter and extra pointer step after every fourth decision,
  // sized by the low bits of the LFSR, which then advances
  decision_count_ = (decision_count_ + 1) % kExtraStepPeriod;
  if (decision_count_ == 0) {
    m = (m + static_cast<int>(step_lfsr_ % static_cast<uint32_t>(num_mb))) % num_mb;
    step_lfsr_ = step_lfsr_next(step_lfsr_);
  }
  alloc_ptr_ = m;

  return d;
}

}  // namespace jx
