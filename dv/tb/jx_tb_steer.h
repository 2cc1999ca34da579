// ============================================================================
// jx_tb_steer.h : copies aimed at middle buffers by the allocation pointer
// ============================================================================

#ifndef JX_TB_STEER_H
#define JX_TB_STEER_H

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "jx_tb_env.h"
#include "jx_tb_loss.h"

namespace tb {

inline std::string buffers_text(uint32_t mask) {
  std::string text;
  for (int m = 0; m < kPorts; ++m) {
    if ((mask >> m) & 1u) text += (text.empty() ? "" : ",") + std::to_string(m);
  }
  return text;
}

// ----------------------------------------------------------------------------
// Copies aimed at middle buffers
// ----------------------------------------------------------------------------
// A high-class cell sent from the SC hook is decided a fixed number of
// records later, measured per input and slot half with probes. The selector
// model decides one SC ahead of the records, so a cell decided lag records
// after its send is the model's decision lag - 2 from now. Cells go out one
// at a time and only once the one before has its copy, so the model holds
// every cell in flight.
// An input with rank groups sends multicast cells. Group r holds the aimed
// output and r ports below it, so the copy for that output takes the buffer
// of rank r in the decision, and the probes of the input take its probe
// group. Every other input sends unicast cells.
struct Steer {
  static constexpr int kPrio = 7;
  static constexpr int kClass = 0;

  Env& env;
  int64_t tick = 0;
  std::array<std::array<int, 2>, 32> lag;
  std::array<std::vector<int>, 32> rank_groups;
  std::array<int, 32> probe_groups;

  bool busy = false;
  bool probe = false;
  int probe_half = 0;
  int input = -1;
  int output = -1;
  uint32_t allowed = 0;
  Cell* cell = nullptr;
  int64_t sent = 0;
  int sent_half = 0;
  bool decided = false;
  VoqCopy copy;
  int lag_misses = 0;

  explicit Steer(Env& e) : env(e) {
    for (auto& l : lag) l = {-1, -1};
    probe_groups.fill(-1);
  }

  // Buffers by rank of the decision that takes a cell of an input sent now,
  // empty while its lag is not known
  std::vector<int> aim(int from, bool second) const {
    std::vector<int> ranked;
#ifdef JX_HAVE_SEL_MODEL
    int l = lag[static_cast<size_t>(from)][second ? 1 : 0];
    if (l < 2 || !env.have_selector_prediction()) return ranked;
    jx::SelectorModel model = env.selector_model();
    const int own = l - 2;
    for (int d = 0; d <= own; ++d) {
      if (d == own) model.enqueue(from, kClass, 1);
      jx::SelDecision dec = model.decide(env.cfg_age_enable, env.cfg_hold_limit);
      if (d < own) continue;
      const size_t f = static_cast<size_t>(from);
      if (!dec.valid[f] || dec.cls[f] != kClass || dec.fcn[f] != 1) return ranked;
      for (int r = 0; r < kPorts; ++r) ranked.push_back(ranked_buffer(dec.ptr, dec.avail, dec.offset[f] + r));
    }
#else
    (void)from;
    (void)second;
#endif
    return ranked;
  }

  // Rank of the first allowed buffer that a cell of the input can reach now,
  // -1 if none
  int rank_now(int from, bool second, uint32_t buffers) const {
    const std::vector<int> ranked = aim(from, second);
    const auto& groups = rank_groups[static_cast<size_t>(from)];
    const size_t ranks = std::min(ranked.size(), groups.empty() ? size_t{1} : groups.size());
    for (size_t r = 0; r < ranks; ++r) {
      if (ranked[r] >= 0 && ((buffers >> ranked[r]) & 1u)) return static_cast<int>(r);
    }
    return -1;
  }

  Cell* make_cell(int from, int to, bool is_probe, int rank) const {
    const size_t f = static_cast<size_t>(from);
    if (is_probe && probe_groups[f] >= 0) return env.new_cell(from, kPrio, true, probe_groups[f]);
    if (is_probe || rank_groups[f].empty()) return env.new_cell(from, kPrio, false, to);
    return env.new_cell(from, kPrio, true, rank_groups[f][static_cast<size_t>(rank)]);
  }

  void on_sc(const ScRecord& rec) {
    ++tick;
    if (cell && !decided && ((rec.dec_valid >> input) & 1u)) {
      decided = true;
      int measured = static_cast<int>(tick - sent);
      int& known = lag[static_cast<size_t>(input)][static_cast<size_t>(sent_half)];
      if (probe) {
        known = known < 0 ? measured : std::min(known, measured);
      } else if (measured != known) {
        ++lag_misses;
      }
    }
    if (decided && copy.input < 0) {
      for (int m = 0; m < kPorts; ++m) {
        if (!((rec.cp_valid >> m) & 1u) || rec.cp_input[m] != input || rec.cp_output[m] != output) continue;
        copy.input = input;
        copy.output = output;
        copy.cls = rec.cp_class[m];
        copy.seq = rec.cp_seq[m];
        copy.cycle = rec.cycle;
        copy.mid = m;
        busy = false;
      }
    }
    if (!busy || cell || env.queued(input) != 0) return;
    const int half = rec.second ? 1 : 0;
    int rank = 0;
    if (probe) {
      if (half != probe_half) return;
    } else {
      rank = rank_now(input, rec.second, allowed);
      if (rank < 0) return;
    }
    cell = make_cell(input, output, probe, rank);
    sent = tick;
    sent_half = half;
  }
};

// ----------------------------------------------------------------------------
// Copies of the high class at one output, sent through the steer
// ----------------------------------------------------------------------------
struct SteeredClass : ClassLog {
  Env& env;
  Tracker tracker;
  VoqTracker voqs;
  Steer steer;
  std::vector<uint64_t> trickle_sent;

  SteeredClass(Env& e, int o, uint64_t t) : ClassLog(o, Steer::kClass, t), env(e), steer(e) {}

  void hook() {
    voqs.on_grant = [this](int, const VoqCopy& head, const ScRecord& rec) { on_grant(head, rec); };
    env.sc_hook = [this](const ScRecord& rec) {
      voqs.on_sc(rec);
      on_sc(rec, voqs);
      Cell* before = steer.cell;
      steer.on_sc(rec);
      if (steer.cell && steer.cell != before) tracker.send(env, steer.cell);
    };
  }

  // Probes to another output give the decision lag of every input in both
  // slot halves
  void measure(const std::vector<int>& inputs) {
    const int probe_output = (output + 1) % kPorts;
    for (int i : inputs) {
      for (int k = 0; k < 4; ++k) send(i, probe_output, kAllPorts, true, k % 2, "probe");
    }
  }

  // One copy of a high-class cell from an input to an output in one of the
  // allowed buffers
  VoqCopy send(int from, int to, uint32_t buffers, bool probe, int half, const std::string& what) {
    steer.busy = true;
    steer.probe = probe;
    steer.probe_half = half;
    steer.input = from;
    steer.output = to;
    steer.allowed = buffers;
    steer.cell = nullptr;
    steer.decided = false;
    steer.copy = VoqCopy();
    const uint64_t limit = env.cycle() + 4000 * kSc;
    while (steer.busy) {
      if (env.cycle() > limit) {
        throw TestFail("no copy of " + what + " from input " + std::to_string(from) + " reached buffers " +
                       buffers_text(buffers) + " in 4000 SCs");
      }
      env.run(kSc);
    }
    VoqCopy copy = steer.copy;
    steer.cell = nullptr;
    if (!((buffers >> copy.mid) & 1u)) {
      env.error(what + " from input " + std::to_string(from) + " went to buffer " + std::to_string(copy.mid) +
                ", aimed at " + buffers_text(buffers));
    }
    return copy;
  }

  VoqCopy place(int from, int mid, const std::string& what) { return send(from, output, 1u << mid, false, 0, what); }

  // The next copy linked behind a VOQ head of a buffer loses its descriptor
  VoqCopy place_destroyed(int from, int mid, const std::string& what) {
    return tb::place_destroyed(env, voqs, destroy_descriptor(mid), from, mid, what,
                               [this](int i, int m, const std::string& w) { return place(i, m, w); });
  }

  // Every copy of an input to the output is one of the test's unicast cells,
  // numbered in send order
  const Cell* cell_of(int input, int seq) const {
    int k = 0;
    for (const Cell* c : tracker.cells) {
      if (c->input != input || c->fanout != (1u << output)) continue;
      if (k++ == seq) return c;
    }
    return nullptr;
  }

  bool run_until(const std::function<bool()>& done, uint64_t limit) {
    const uint64_t end = env.cycle() + limit;
    while (!done()) {
      if (env.cycle() > end) return false;
      env.run(kSc);
    }
    return true;
  }

  std::vector<uint64_t> skips() {
    std::vector<uint64_t> out;
    for (const auto& s : env.loss_skips) {
      env.expect(s.second == output, "loss timer skip at output " + std::to_string(s.second));
      if (s.second == output) out.push_back(s.first);
    }
    return out;
  }

  void print_voqs(const char* when) {
    std::printf("  %s:", when);
    for (int m = 0; m < std::min(kPorts, 4); ++m) {
      std::printf(" buffer %d %s", m, voqs.text(m, Steer::kClass, output).c_str());
    }
    std::printf("\n");
  }

  // Every copy of an input's cells to the output delivered once and in
  // number order, except the destroyed one, if any
  void expect_in_order(int input, int destroyed, const char* name) {
    uint64_t previous = 0;
    int count = 0;
    int lost = 0;
    int seq = 0;
    for (const Cell* c : tracker.cells) {
      if (c->input != input || c->fanout != (1u << output)) continue;
      const bool sent = (c->delivered >> output) & 1u;
      const bool gone = missing_of(c) != 0;
      if (gone) {
        ++lost;
        env.expect(seq == destroyed, std::string(name) + " lost number " + std::to_string(seq) + ", " +
                                         cell_name(c) + ", whose descriptor was intact");
      } else {
        env.expect(sent, std::string(name) + " number " + std::to_string(seq) + ", " + cell_name(c) +
                             ", was never delivered");
        env.expect(!sent || c->first_beat[output] > previous,
                   std::string(name) + " number " + std::to_string(seq) + " left out of order");
        if (sent) previous = c->first_beat[output];
        count += sent;
      }
      ++seq;
    }
    env.expect(lost == (destroyed >= 0 ? 1 : 0), std::string(name) + ": " + std::to_string(lost) + " copies lost");
    std::printf("  %s: %d copies delivered in order, %d lost\n", name, count, lost);
  }

  void check_end(uint32_t status, const std::array<uint32_t, 32>& loss_base, size_t skips_expected) {
    uint32_t loss = env.apb_read(port_reg(output, kCntLoss)) - loss_base[output];
    std::printf("  INT_STATUS %s, CNT_LOSS of output %d +%u, %zu skips\n", hex(status).c_str(), output, loss,
                env.loss_skips.size());
    env.expect((status & kIntLate) == 0, "a copy was discarded late (interrupt bit 5)");
    env.expect((status & kIntLossTimeout) != 0, "loss timeout cause (bit 4) not raised");
    env.expect((status & kIntFatal) == 0, "fatal cause (bit 2) raised");
    env.expect(loss == skips_expected, "CNT_LOSS of output " + std::to_string(output) + " rose by " +
                                           std::to_string(loss) + ", expected " + std::to_string(skips_expected));
    check_loss_counts(env, tracker, loss_base, "end");
  }
};

}  // namespace tb

#endif
