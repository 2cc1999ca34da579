// ============================================================================
// jx_tb_age.cpp : expected age flags of the input-buffer queue heads
// ============================================================================

#include "jx_tb_age.h"

#include <algorithm>
#include <cinttypes>
#include <sstream>

#include "jx_tb_env.h"

namespace tb {

AgeCheck::AgeCheck(int ports, int queues) : ports_(ports), nq_(queues) { reset(); }

void AgeCheck::reset() {
  sc_ = -1;
  queues_.assign(static_cast<size_t>(ports_ * nq_), Queue());
  admits_.assign(static_cast<size_t>(ports_), std::deque<int64_t>());
  undefined_.assign(static_cast<size_t>(ports_), false);
  limits_.assign(1, kResetLimit);
  launched_ = -1;
}

// The register may take the new value at any cycle of the handshake
void AgeCheck::limit_launch(int limit) {
  launched_ = limit;
  if (std::find(limits_.begin(), limits_.end(), limit) == limits_.end()) limits_.push_back(limit);
}

void AgeCheck::limit_done(bool err) {
  if (launched_ < 0) return;
  if (err) {
    if (limits_.size() > 1 && limits_.back() == launched_) limits_.pop_back();
  } else {
    limits_.assign(1, launched_);
  }
  launched_ = -1;
}

void AgeCheck::fatal(int input) { undefined_[static_cast<size_t>(input)] = true; }

void AgeCheck::admit(int input) { admits_[static_cast<size_t>(input)].push_back(sc_); }

// A cell enqueued into an empty queue becomes head in the SC of its enqueue.
// The buffer links it at ib_enq and reports it on sel_enq, and when the two
// fall in different SCs either SC can be the stamp. It cannot be earlier
// than the unlink of the head before it.
void AgeCheck::report(int input, int q) {
  auto& pending = admits_[static_cast<size_t>(input)];
  int64_t admitted = sc_;
  if (!pending.empty()) {
    admitted = pending.front();
    pending.pop_front();
  }
  Queue& s = queue(input, q);
  if (s.count++ == 0) {
    s.head_first = std::max(admitted, s.unlinked);
    s.head_last = sc_;
  }
}

// In phase 0 of SC k a head that became head in SC h is aged exactly when
// k - h >= age_limit (architecture 5 and 6.1). The flag is free for a queue
// that the selector counts as empty and for the queue that D_(k-1), held on
// dec_* in SC k, unlinks at that input.
void AgeCheck::sc(const ScRecord& rec, std::vector<std::string>& errors) {
  ++sc_;
  const int limit_low = *std::min_element(limits_.begin(), limits_.end());
  const int limit_high = *std::max_element(limits_.begin(), limits_.end());
  for (int i = 0; i < ports_; ++i) {
    bool dequeue = (rec.dec_valid >> i) & 1u;
    for (int q = 0; q < nq_; ++q) {
      const Queue& s = queue(i, q);
      if (s.count == 0 || (dequeue && rec.dec_queue[i] == q)) continue;
      if (undefined_[static_cast<size_t>(i)]) {
        ++flags_undefined;
        continue;
      }
      bool aged = rec.aged[static_cast<size_t>(i * nq_ + q)] != 0;
      bool must = sc_ - s.head_last >= limit_high;
      bool may = sc_ - s.head_first >= limit_low;
      if (must != may) {
        ++flags_open;
        continue;
      }
      ++flags_checked;
      if (aged == must) {
        aged_checked += aged;
        continue;
      }
      std::ostringstream os;
      os << "queue_aged of input " << i << " queue " << q << " (class " << q / ports_ << ", FCN "
         << q % ports_ + 1 << ") is " << aged << " in phase 0 of SC " << sc_ << " (sc_count " << rec.count
         << "), head since SC " << s.head_last;
      if (s.head_first != s.head_last) os << " or " << s.head_first;
      os << " with " << s.count << " cells, age_limit " << limit_high;
      if (limit_low != limit_high) os << " or " << limit_low;
      errors.push_back(os.str());
    }
  }

  // The heads that D_(k-1) names are unlinked in SC k
  for (int i = 0; i < ports_; ++i) {
    if (!((rec.dec_valid >> i) & 1u)) continue;
    int q = rec.dec_queue[i];
    if (q < 0 || q >= nq_) continue;
    Queue& s = queue(i, q);
    s.unlinked = sc_;
    if (s.count == 0) {
      if (!undefined_[static_cast<size_t>(i)]) {
        errors.push_back("input " + std::to_string(i) + " dequeues queue " + std::to_string(q) +
                         " in SC " + std::to_string(sc_) + " with no enqueue reported to it");
      }
      continue;
    }
    if (--s.count > 0) {
      s.head_first = sc_;
      s.head_last = sc_;
    }
  }
}

// ----------------------------------------------------------------------------
// Environment side
// ----------------------------------------------------------------------------
void Env::age_sc(const ScRecord& rec) {
  std::vector<std::string> found;
  age_->sc(rec, found);
  for (const std::string& what : found) {
    if (++age_errors_ <= 20) {
      error(what);
    } else {
      ++errors_;
    }
  }
}

void Env::on_ib_fatal(uint32_t inputs) {
  if (mon_in_reset_) return;
  if (inputs != 0) order_undefined_ = true;
  for (int i = 0; i < kPorts; ++i) {
    if ((inputs >> i) & 1u) age_->fatal(i);
  }
}

void Env::age_summary() const {
  std::printf("[%s] queue_aged: %" PRIu64 " flags checked, %" PRIu64 " of them aged, %" PRIu64
              " left open by an enqueue across an SC boundary, %" PRIu64 " after a fatal event\n",
              name_.c_str(), age_->flags_checked, age_->aged_checked, age_->flags_open,
              age_->flags_undefined);
}

}  // namespace tb
