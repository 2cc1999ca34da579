// ============================================================================
// jx_tb_reserve.cpp : reserved-slot flags and model use checks
// ============================================================================

#include <algorithm>
#include <cinttypes>
#include <string>

#include "jx_tb_env.h"

namespace tb {

namespace {

// Release bound
// The model steps an expected number at once, the design releases held tags
// one per cycle. A pending pair is issued within floor(12 * (6P + 132) / 5)
// + 1 cycles, and a search that releases n tags takes n + 3 cycles plus at
// most 2 halted cycles per SC and 1 per egress read, which 2n + 11 covers.
constexpr uint64_t kReleaseIssue = (12 * (6 * kPorts + 132)) / 5 + 1;

uint64_t release_cycles(int steps) { return kReleaseIssue + 2 * static_cast<uint64_t>(steps) + 11; }

// Flag bound
// One broadcast round of 2P pairs reaches every head, and one more SC covers
// the compare, the flag and the reserve_ok register.
constexpr uint64_t kFlagWindow = 2 * kPorts + kSc;

// Every SC record with the comparison on is compared, except the one that
// starts the model after each reset. The count may fall short by this many
// more.
constexpr uint64_t kModelScMargin = 2;

std::string voq_text(int m, int c, int o) {
  return "VOQ (buffer " + std::to_string(m) + ", class " + std::to_string(c) + ", output " + std::to_string(o) +
         ")";
}

}  // namespace

void Env::reserve_reset() {
#ifdef JX_HAVE_SWITCH_MODEL
  const size_t n = static_cast<size_t>(kPorts * kQueues);
  reserve_heads_.assign(n, ReserveHead());
  reserve_expected_.assign(n, 0);
  reserve_settled_.assign(n, cycle_);
  for (std::string& due : reserve_anon_due_) due.clear();
  sw_anon_closed_ = 0;
  sw_fatal_closed_ = 0;
  reserve_broken_ = 0;
#endif
}

#ifdef JX_HAVE_SWITCH_MODEL
// reserve_ok of phase 0 of SC k against the model after it closed SC k-1.
// The model's expected numbers never trail the design's, so a flag at 1 for
// a head that the model holds ahead is wrong unless the head's descriptor was
// destroyed, which its delivery shows as an anonymous token (architecture
// 8.2). A head in order must show the flag within one broadcast round of the
// later of its load and the design's expected number reaching it. A fatal
// error leaves the lists of its buffer untrusted until a core reset
// (architecture 14), so the buffer is left out from then on.
void Env::reserve_check(const ScRecord& rec, const jx::ScResult& res) {
  const uint64_t now = rec.cycle;
  auto sc_id = [this, now]() {
    return "SC " + std::to_string(sw_model_->sc()) + " (cycle " + std::to_string(now) + ")";
  };

  // Flagged heads delivered in the last SC
  for (int m = 0; m < kPorts; ++m) {
    std::string& due = reserve_anon_due_[static_cast<size_t>(m)];
    if (due.empty()) continue;
    if ((sw_anon_closed_ >> m) & 1u) {
      ++reserve_desc_shown;
    } else {
      error(due + ", and it was delivered with its descriptor intact (architecture 8.2)");
    }
    due.clear();
  }
  reserve_broken_ |= sw_fatal_closed_;

  // Heads granted by the match just closed
  for (int m = 0; m < kPorts; ++m) {
    if (!res.match.gnt_valid[static_cast<size_t>(m)] || ((reserve_broken_ >> m) & 1u)) continue;
    int o = res.match.gnt_output[static_cast<size_t>(m)];
    int c = res.match.gnt_class[static_cast<size_t>(m)];
    ReserveHead& h = reserve_heads_[static_cast<size_t>(m * kQueues + c * kPorts + o)];
    if (h.valid && !h.note.empty()) reserve_anon_due_[static_cast<size_t>(m)] = h.note;
    h = ReserveHead();
  }

  // Expected numbers, and the cycle from which the design holds them too
  for (int o = 0; o < kPorts; ++o) {
    for (int c = 0; c < 2; ++c) {
      for (int i = 0; i < kPorts; ++i) {
        size_t k = static_cast<size_t>(o * kQueues + c * kPorts + i);
        int e = sw_model_->reseq(o).expected(i, c);
        int steps = (e - reserve_expected_[k]) & jx::kSeqMask;
        if (steps == 0) continue;
        uint64_t& settled = reserve_settled_[k];
        if (steps == 1 && settled + kSc <= now) {
          settled = now;
        } else {
          settled = std::max(settled, now) + release_cycles(steps);
        }
        reserve_expected_[k] = e;
      }
    }
  }

  // Flags against the heads
  for (int m = 0; m < kPorts; ++m) {
    if ((reserve_broken_ >> m) & 1u) continue;
    for (int c = 0; c < 2; ++c) {
      for (int o = 0; o < kPorts; ++o) {
        size_t q = static_cast<size_t>(m * kQueues + c * kPorts + o);
        ReserveHead& h = reserve_heads_[q];
        int input = 0;
        int seq = 0;
        uint64_t tag = 0;
        bool have = sw_model_->voq_head(m, c, o, &input, &seq, &tag);
        if (!have) {
          h = ReserveHead();
        } else if (!h.valid || h.input != input || h.seq != seq || h.tag != tag) {
          h = ReserveHead();
          h.valid = true;
          h.input = input;
          h.seq = seq;
          h.tag = tag;
          h.loaded = now + kSc;
        }
        bool flag = rec.reserve_ok[q] != 0;
        bool may = have && sw_model_->reserve_expected(m, c, o);
        auto head = [&]() {
          if (!have) return std::string("no copy in the model's VOQ");
          return "the model's head, input " + std::to_string(input) + " number " + std::to_string(seq) +
                 ", expected " + std::to_string(sw_model_->reseq(o).expected(input, c));
        };

        if (flag) {
          ++reserve_flags_checked;
          if (!have) {
            match_error(sc_id() + " reserve_ok of " + voq_text(m, c, o) + " is 1 with " + head() +
                        " (architecture 8.2)");
          } else if (!may && h.note.empty()) {
            ++reserve_ahead_flags;
            h.note = sc_id() + " reserve_ok of " + voq_text(m, c, o) + " is 1 with " + head() +
                     ", ahead of its expected number";
          }
        }

        if (!may) continue;
        size_t pair = static_cast<size_t>(o * kQueues + c * kPorts + input);
        uint64_t start = std::max(h.loaded, reserve_settled_[pair]);
        if (now < start + kFlagWindow) continue;
        ++reserve_heads_due;
        if (!flag && !h.reported) {
          h.reported = true;
          error(sc_id() + " reserve_ok of " + voq_text(m, c, o) + " is 0 with " + head() + ", in order or behind for " +
                std::to_string(now - start) + " cycles, bound " + std::to_string(kFlagWindow) +
                " (architecture 8.2, 16)");
        }
      }
    }
  }
}

// head_aged of phase 0 of SC k against the epoch ages of the model after it
// closed SC k-1. A VOQ that M_(k-1) granted is masked in the record, and its
// flag still shows the granted head, so it is left out.
void Env::age_flag_check(const ScRecord& rec) {
  for (int m = 0; m < kPorts; ++m) {
    if ((reserve_broken_ >> m) & 1u) continue;
    for (int c = 0; c < 2; ++c) {
      for (int o = 0; o < kPorts; ++o) {
        bool granted = ((rec.gnt_valid >> m) & 1u) && rec.gnt_output[m] == o && rec.gnt_class[m] == c;
        if (granted) continue;
        bool seen = rec.head_aged[static_cast<size_t>(m * kQueues + c * kPorts + o)] != 0;
        ++aged_flags_checked;
        aged_flags_set += seen;
        if (seen == sw_model_->head_aged_expected(m, c, o)) continue;
        match_error("SC " + std::to_string(sw_model_->sc()) + " (cycle " + std::to_string(rec.cycle) +
                    ") head_aged of " + voq_text(m, c, o) + " is " + std::to_string(seen) +
                    ", the model's head has epoch age " + std::to_string(sw_model_->head_age(m, c, o)) +
                    " at class count " + std::to_string(sw_model_->class_count(o, c)) + " (aged from " +
                    std::to_string(jx::kAgedAge) + ")");
      }
    }
  }
}
#endif

// head_hold and order_hold in phase 2 of SC k. The order hold goes to the
// model for the pruning mask loaded at the start of SC k+1, and every
// buffer's flag is checked against the epoch age of its head, granted or not.
void Env::on_hold(uint32_t order_hold, const std::vector<uint8_t>& head_hold) {
#ifdef JX_HAVE_SWITCH_MODEL
  if (mon_in_reset_ || !sw_started_ || !opt.check_model) return;
  for (int c = 0; c < 2; ++c) {
    for (int o = 0; o < kPorts; ++o) sw_model_->set_order_hold(o, c, (order_hold >> (c * kPorts + o)) & 1u);
  }
  for (int m = 0; m < kPorts; ++m) {
    if ((reserve_broken_ >> m) & 1u) continue;
    for (int c = 0; c < 2; ++c) {
      for (int o = 0; o < kPorts; ++o) {
        bool seen = head_hold[static_cast<size_t>(m * kQueues + c * kPorts + o)] != 0;
        ++hold_flags_checked;
        hold_flags_set += seen;
        if (seen == sw_model_->head_hold_expected(m, c, o)) continue;
        match_error("SC " + std::to_string(sw_model_->sc()) + " (cycle " + std::to_string(cycle_) + ") head_hold of " +
                    voq_text(m, c, o) + " is " + std::to_string(seen) + " in phase 2, the model's head has epoch age " +
                    std::to_string(sw_model_->head_age(m, c, o)) + " at class count " +
                    std::to_string(sw_model_->class_count(o, c)) + " (held from " + std::to_string(jx::kHoldAge) +
                    ")");
      }
    }
  }
#else
  (void)order_hold;
  (void)head_hold;
#endif
}

// Both models must be linked, and every SC seen with the comparison on must
// have been compared
void Env::model_use_checks() {
  if (!model_linked()) error("the selector model is not linked, so its checks cannot run");
  if (!switch_model_linked()) error("the switch model is not linked, so its checks cannot run");
#ifdef JX_HAVE_SWITCH_MODEL
  std::printf("[%s] switch model: %" PRIu64 " SCs seen with the comparison on, %" PRIu64 " compared, %" PRIu64
              " starts\n",
              name_.c_str(), model_scs_on, model_scs_compared, model_starts);
  if (model_scs_compared + model_starts + kModelScMargin < model_scs_on) {
    error("switch model compared " + std::to_string(model_scs_compared) + " of " + std::to_string(model_scs_on) +
          " SCs seen with the comparison on, after " + std::to_string(model_starts) + " starts");
  }
  std::printf("[%s] reserve_ok: %" PRIu64 " flags checked against the model, %" PRIu64
              " samples of a head past the flag bound, %" PRIu64 " heads ahead with the flag, %" PRIu64
              " of them delivered as anonymous tokens, buffers left out after a fatal error 0x%x\n",
              name_.c_str(), reserve_flags_checked, reserve_heads_due, reserve_ahead_flags, reserve_desc_shown,
              reserve_broken_);
  std::printf("[%s] epoch ages: head_aged %" PRIu64 " flags checked, %" PRIu64 " at 1, head_hold %" PRIu64
              " checked, %" PRIu64 " at 1; reserved grants %" PRIu64 ", first-pass low grants %" PRIu64 "\n",
              name_.c_str(), aged_flags_checked, aged_flags_set, hold_flags_checked, hold_flags_set, reserve_grants,
              promoted_grants);
  for (int m = 0; m < kPorts; ++m) {
    if (!reserve_anon_due_[static_cast<size_t>(m)].empty()) {
      error(reserve_anon_due_[static_cast<size_t>(m)] + ", and its delivery flags were not seen by the end");
    }
  }
  for (size_t q = 0; q < reserve_heads_.size(); ++q) {
    const ReserveHead& h = reserve_heads_[q];
    bool broken = (reserve_broken_ >> (q / kQueues)) & 1u;
    if (h.valid && !h.note.empty() && !broken) error(h.note + ", and it was not delivered by the end");
  }
#endif
}

}  // namespace tb
