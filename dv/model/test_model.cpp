// ============================================================================
// test_model.cpp : whole-switch model self-test
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <deque>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "jx_model.h"
#include "test_check.h"

namespace {

using jx_test::check;
using jx_test::check_eq;

jx::CellIn make_cell(int port, bool multicast, int dest, int priority, uint64_t tag) {
  jx::CellIn c;
  c.port = port;
  c.header[0] = static_cast<uint8_t>(0x10 | (multicast ? 0x08 : 0) | (priority & 7));
  c.header[1] = static_cast<uint8_t>(dest & 0xFF);
  c.header[2] = static_cast<uint8_t>((dest >> 8) & 0x0F);
  for (int k = 3; k < 14; k++) c.header[k] = static_cast<uint8_t>(tag * 7 + k);
  c.header[14] = 0;
  c.header[15] = jx::header_crc8(c.header.data(), 15);
  c.tag = tag;
  return c;
}

// Egress stand-in: drains released cells at line rate and returns credits
struct Harness {
  jx::SwitchModel& model;
  int ports;
  std::vector<std::deque<jx::Released>> egress;   // (output, class)
  std::vector<int> next_start;                    // per output, SC of the next cell start
  std::map<uint64_t, std::vector<int>> want;      // tag -> outputs still to deliver
  std::map<uint64_t, std::pair<int, int>> origin; // tag -> (input, class)
  std::map<std::pair<int, int>, std::deque<uint64_t>> copy_order;  // (input*P+output, class)
  int order_errors = 0;
  int duplicate_errors = 0;
  int match_errors = 0;
  int copy_errors = 0;
  int model_errors = 0;
  int delivered = 0;
  bool reserve_from_model = true;
  bool age_from_model = false;                    // head_aged and order_hold from the model's ages
  std::map<int, bool> reserve_force;              // (mb * 2 + class) * ports + output
  std::map<int, int> passed_over;                 // (mb * 2 + class) * ports + output, reserved grants to others
  std::map<int, uint64_t> eligible_head;          // same index, tag of the eligible head they passed over
  int passed_over_max = 0;
  int promoted = 0;                               // low-class grants of the first pass
  int held = 0;                                   // (output, class) samples with the order hold
  std::map<uint64_t, int> buffer_of;              // tag -> middle buffer of its last copy

  Harness(jx::SwitchModel& m) : model(m), ports(m.ports()), egress(m.ports() * 2), next_start(m.ports(), 0) {}

  jx::IngressVerdict send(const jx::CellIn& cell) {
    jx::IngressVerdict v = model.ingress(cell);
    if (!v.drop) {
      model.enqueue_seen(cell.port, v.cls * ports + v.fcn - 1);
      std::vector<int> outs;
      for (int o = 0; o < ports; o++)
        if ((v.pruned >> o) & 1) outs.push_back(o);
      want[cell.tag] = outs;
      origin[cell.tag] = {cell.port, v.cls};
    }
    return v;
  }

  // A copy destroyed on the way is neither delivered nor next in order
  void forget(uint64_t tag, int output) {
    auto o = origin.find(tag);
    if (o == origin.end()) return;
    std::deque<uint64_t>& q = copy_order[{o->second.first * ports + output, o->second.second}];
    q.erase(std::remove(q.begin(), q.end(), tag), q.end());
    auto w = want.find(tag);
    if (w == want.end()) return;
    w->second.erase(std::remove(w->second.begin(), w->second.end(), output), w->second.end());
    if (w->second.empty()) want.erase(w);
  }

  jx::ScResult step() {
    int sc = model.sc();
    if (reserve_from_model) {
      for (int m = 0; m < ports; m++)
        for (int c = 0; c < 2; c++)
          for (int o = 0; o < ports; o++) model.set_reserve_ok(m, c, o, model.reserve_expected(m, c, o));
    }
    for (const auto& f : reserve_force) model.set_reserve_ok(f.first / ports / 2, f.first / ports % 2, f.first % ports, f.second);
    if (age_from_model) {
      for (int m = 0; m < ports; m++)
        for (int c = 0; c < 2; c++)
          for (int o = 0; o < ports; o++) model.set_head_aged(m, c, o, model.head_aged_expected(m, c, o));
      for (int o = 0; o < ports; o++) {
        for (int c = 0; c < 2; c++) {
          bool hold = model.order_hold_expected(o, c);
          held += hold;
          model.set_order_hold(o, c, hold);
        }
      }
    }

    // Heads with reserve_ok that stay the same, for the bound on reserved
    // grants to other buffers
    for (int m = 0; m < ports; m++) {
      for (int c = 0; c < 2; c++) {
        for (int o = 0; o < ports; o++) {
          int k = (m * 2 + c) * ports + o;
          int input = 0;
          int seq = 0;
          uint64_t tag = 0;
          bool ok = reserve_from_model && model.reserve_expected(m, c, o) &&
                    model.voq_head(m, c, o, &input, &seq, &tag);
          if (!ok || eligible_head[k] != tag) passed_over[k] = 0;
          eligible_head[k] = ok ? tag : 0;
        }
      }
    }

    // Egress, one cell start every two SCs, high class first
    for (int o = 0; o < ports; o++) {
      if (sc < next_start[o]) continue;
      for (int c = 0; c < 2; c++) {
        std::deque<jx::Released>& q = egress[o * 2 + c];
        if (q.empty()) continue;
        q.pop_front();
        model.credit_return(o, c);
        next_start[o] = sc + 2;
        break;
      }
    }

    jx::ScResult r = model.end_sc();
    model_errors += static_cast<int>(r.errors.size());
    for (const std::string& e : r.errors) std::printf("model: %s\n", e.c_str());

    // Invariants of the decision and the copies
    int total = 0;
    for (int i : r.dec.order) total += r.dec.fcn[i];
    if (total > ports) copy_errors++;

    // Match is maximal per pass. The first pass takes high requests and aged
    // low requests, and its grants are the grants at such pairs.
    const jx::MatchBus& mt = r.match;
    auto first_pass = [&](int m, int o) {
      int low = (m * 2 + 1) * ports + o;
      return mt.request[(m * 2) * ports + o] || (mt.request[low] && mt.aged[low]);
    };
    for (int m = 0; m < ports; m++) {
      for (int o = 0; o < ports; o++) {
        bool low = mt.request[(m * 2 + 1) * ports + o];
        bool m_first = mt.gnt_valid[m] && first_pass(m, mt.gnt_output[m]);
        bool o_first = mt.out_valid[o] && first_pass(mt.out_src[o], o);
        if (first_pass(m, o) && !m_first && !o_first) match_errors++;
        if (low && !mt.gnt_valid[m] && !mt.out_valid[o]) match_errors++;
      }
      if (mt.gnt_valid[m]) {
        int o = mt.gnt_output[m];
        int cls = mt.gnt_class[m];
        if (!mt.request[(m * 2 + cls) * ports + o] || mt.out_src[o] != m) match_errors++;
        int high = (m * 2) * ports + o;
        int low = (m * 2 + 1) * ports + o;
        bool want_low = mt.request[low] && mt.aged[low] && !(mt.request[high] && mt.aged[high]);
        if (first_pass(m, o) && cls != (want_low ? 1 : 0)) match_errors++;
        if (first_pass(m, o) && cls == 1) promoted++;

        // A reserved grant goes to the pick and passes over the other eligible heads
        if (!mt.gnt_reserved[m]) continue;
        if (mt.reserve_pick[cls * ports + o] != m) match_errors++;
        for (int other = 0; other < ports; other++) {
          int k = (other * 2 + cls) * ports + o;
          if (other == m || eligible_head[k] == 0) continue;
          passed_over_max = std::max(passed_over_max, ++passed_over[k]);
        }
      }
    }

    // Copy order per (input, output, class)
    for (int mb = 0; mb < ports; mb++) {
      if (!r.copies.valid[mb]) continue;
      buffer_of[r.copies.tag[mb]] = mb;
      copy_order[{r.copies.input[mb] * ports + r.copies.output[mb], r.copies.cls[mb]}].push_back(r.copies.tag[mb]);
    }

    // Slots the resequencers freed, then deliveries
    for (const jx::FreedSlot& f : r.freed) model.credit_return(f.output, f.cls);
    for (const jx::Released& x : r.released) {
      if (x.token) continue;
      delivered++;
      egress[x.output * 2 + x.cls].push_back(x);
      auto w = want.find(x.tag);
      if (w == want.end()) {
        duplicate_errors++;
        continue;
      }
      auto it = std::find(w->second.begin(), w->second.end(), x.output);
      if (it == w->second.end()) {
        duplicate_errors++;
      } else {
        w->second.erase(it);
      }
      std::deque<uint64_t>& expect = copy_order[{x.input * ports + x.output, x.cls}];
      if (expect.empty() || expect.front() != x.tag) {
        order_errors++;
      } else {
        expect.pop_front();
      }
      if (origin[x.tag].first != x.input || origin[x.tag].second != x.cls) order_errors++;
      if (w->second.empty()) want.erase(w);
    }
    return r;
  }
};

// Uncontended unicast through every stage
void test_latency() {
  jx::SwitchModel m(4);
  Harness h(m);
  h.step();
  jx::IngressVerdict v = h.send(make_cell(2, false, 1, 7, 100));
  check(!v.drop && v.exact, "unicast admitted");
  check_eq(v.cls, 0, "priority 7 is high by reset");
  h.step();  // SC 1
  jx::ScResult d = h.step();  // SC 2
  check(d.dec.valid[2] && d.dec.fcn[2] == 1, "D_2 selects the cell");
  check_eq(d.dec_queue[2], 0, "queue {high, fcn 1}");
  jx::ScResult c = h.step();  // SC 3
  int mb = d.dec.reserved.empty() ? -1 : d.dec.reserved[0];
  check(mb >= 0 && c.copies.valid[mb] && c.copies.output[mb] == 1 && c.copies.seq[mb] == 0, "copy on cp_* in SC 4");
  h.step();                   // SC 4
  jx::ScResult g = h.step();  // SC 5
  check(mb >= 0 && g.match.gnt_valid[mb] && g.match.gnt_output[mb] == 1, "M_5 grants it");
  check(g.match.out_valid[1] && g.match.out_src[1] == mb, "out_* of output 1");
  jx::ScResult r = h.step();  // SC 6
  check(r.released.size() == 1 && r.released[0].tag == 100 && r.released[0].output == 1, "released in SC 6");
  check_eq(m.cong_count(1, 0), 0, "congestion count back to 0");
  check_eq(h.model_errors, 0, "no model errors");
}

// Drop reasons in precedence order
void test_drops() {
  jx::SwitchModel m(4);
  m.group_write(5, 0x6);
  m.group_commit();
  m.end_sc();
  check_eq(m.group_active(5), 0x6, "commit swaps at the SC boundary");
  check_eq(m.group_shadow(5), 0x6, "shadow copied after commit");

  jx::CellIn ok = make_cell(0, true, 5, 3, 1);
  jx::IngressVerdict v = m.ingress(ok);
  check_eq(v.cls, 1, "priority 3 is low by reset");
  check(!v.drop && v.fanout == 0x6 && v.fcn == 2, "multicast from group");
  m.enqueue_seen(0, v.cls * 4 + 1);

  jx::CellIn c = make_cell(1, false, 4, 0, 2);
  check_eq(m.ingress(c).reason, jx::kDropHeader, "unicast dest out of range");
  c = make_cell(1, false, 3, 0, 3);
  c.header[15] ^= 1;
  check_eq(m.ingress(c).reason, jx::kDropHeader, "CRC");
  c = make_cell(1, false, 3, 0, 4);
  c.header[0] = static_cast<uint8_t>((c.header[0] & 0x0F) | 0x20);
  c.header[15] = jx::header_crc8(c.header.data(), 15);
  check_eq(m.ingress(c).reason, jx::kDropHeader, "version");
  c = make_cell(1, false, 3, 0, 5);
  c.header[2] |= 0x10;
  c.header[15] = jx::header_crc8(c.header.data(), 15);
  check_eq(m.ingress(c).reason, jx::kDropHeader, "reserved bits");
  c = make_cell(1, false, 3, 0, 6);
  c.header[14] = 1;
  c.header[15] = jx::header_crc8(c.header.data(), 15);
  check_eq(m.ingress(c).reason, jx::kDropHeader, "reserved byte 14");
  c = make_cell(1, false, 3, 0, 7);
  c.header[15] ^= 1;
  c.tuser_last = true;
  check_eq(m.ingress(c).reason, jx::kDropTuser, "tuser before header");
  c.beats = 5;
  check_eq(m.ingress(c).reason, jx::kDropLength, "length before tuser");
  m.config().port_enable[1] = false;
  check_eq(m.ingress(c).reason, jx::kDropDisabled, "disabled first");
  m.config().port_enable[1] = true;
  c = make_cell(1, true, 9, 0, 8);
  check_eq(m.ingress(c).reason, jx::kDropEmpty, "empty group");
  c.group_uncorr = true;
  check_eq(m.ingress(c).reason, jx::kDropGroupEcc, "group uncorrectable before empty");

  // Class map and limits
  c = make_cell(2, false, 0, 5, 9);
  check_eq(m.ingress(c).cls, 0, "priority 5 maps to high by reset");
  check_eq(m.ingress(make_cell(2, false, 0, 3, 99)).cls, 1, "priority 3 maps to low by reset");
  m.config().class_map[2] = 0xFF;
  check_eq(m.ingress(make_cell(2, false, 0, 5, 10)).cls, 1, "class map");
  m.config().class_limit[3] = {1, 1};
  jx::IngressVerdict a = m.ingress(make_cell(3, false, 0, 7, 11));
  check(!a.drop, "first cell under class limit");
  check_eq(m.ingress(make_cell(3, false, 0, 7, 12)).reason, jx::kDropAdmit, "class limit");
  check(!m.ingress(make_cell(3, false, 0, 0, 13)).drop, "other class admitted");
  m.config().port_limit[3] = 2;
  check_eq(m.ingress(make_cell(3, false, 1, 0, 14)).reason, jx::kDropAdmit, "port limit");
}

// Observed verdicts: adopted where timing decides, flagged where exact
void test_observed() {
  jx::SwitchModel m(4);
  m.config().class_limit[1] = {1, 1};
  jx::IngressVerdict a = m.ingress(make_cell(1, false, 2, 7, 1));
  m.enqueue_seen(1, a.cls * 4 + a.fcn - 1);
  jx::IngressVerdict observed = a;
  observed.drop = true;
  observed.reason = jx::kDropAdmit;
  jx::IngressVerdict b = m.ingress(make_cell(1, false, 2, 7, 2), &observed);
  check(b.drop && b.exact && !b.mismatch, "class limit exact");
  jx::IngressVerdict c = m.ingress(make_cell(1, false, 3, 7, 3), &a);
  check(c.mismatch && c.drop, "exact verdict kept on mismatch");
  check_eq(static_cast<long>(m.end_sc().errors.size()), 1, "mismatch listed");

  // The queued cell is taken by D_1, so its slot frees at a time the model cannot see
  jx::ScResult d = m.end_sc();
  check(d.dec.valid[1], "cell taken");
  jx::IngressVerdict e = m.ingress(make_cell(1, false, 2, 7, 4), &observed);
  check(!e.exact && e.drop, "limit in flight is inexact, observed drop adopted");
  jx::IngressVerdict f = m.ingress(make_cell(1, false, 2, 7, 5), &a);
  check(!f.exact && !f.drop && !f.mismatch, "observed admit adopted");
  check_eq(m.stored(1, 0), 2, "adopted cell stored");
}

// A dropped cell frees its input-buffer slot for the cell behind it, and a
// slot freed by a read-out counts as held until the offer can have followed
void test_freed_slot() {
  jx::SwitchModel m(4);
  m.config().class_limit[0] = {100, 128};
  uint64_t tag = 1;
  auto fill = [&](int cells, int priority) {
    for (int k = 0; k < cells; k++) {
      jx::IngressVerdict v = m.ingress(make_cell(0, false, 1 + k % 3, priority, tag++));
      m.enqueue_seen(0, v.cls * 4 + v.fcn - 1);
    }
  };
  fill(100, 7);
  fill(27, 0);
  jx::IngressVerdict limited = m.ingress(make_cell(0, false, 1, 7, tag++));
  check(limited.drop && limited.exact && limited.reason == jx::kDropAdmit, "class limit drop with 127 held");
  jx::IngressVerdict no_slot;
  no_slot.drop = true;
  no_slot.reason = jx::kDropNoSlot;
  no_slot.cls = 1;
  jx::IngressVerdict behind = m.ingress(make_cell(0, false, 2, 0, tag++), &no_slot);
  check(behind.exact && !behind.drop && behind.mismatch, "cell behind the drop takes the freed slot, exactly");
  check_eq(m.stored(0, 0) + m.stored(0, 1), 128, "128 held");
  jx::IngressVerdict full = m.ingress(make_cell(0, false, 3, 7, tag++));
  check(full.exact && full.drop && full.reason == jx::kDropNoSlot, "then no slot");

  // D_1 to D_3 read out one cell each. The slot of D_1 is free in SC 3 and
  // offered by SC 4 at the latest, and the other two are still held.
  for (int sc = 0; sc <= 3; sc++) m.end_sc();
  check_eq(m.stored(0, 0) + m.stored(0, 1), 127, "first read-out cell left the counts");
  jx::CellIn early = make_cell(0, false, 1, 0, tag++);
  early.first_beat_sc = 4;
  jx::IngressVerdict at_offer = m.ingress(early, &no_slot);
  check(!at_offer.exact && at_offer.drop, "first beat in the SC of the offer is left to timing");
  m.end_sc();
  jx::CellIn late = make_cell(0, false, 1, 0, tag++);
  late.first_beat_sc = 5;
  jx::IngressVerdict after = m.ingress(late);
  check(after.exact && !after.drop, "first beat after the offer finds the slot");
}

// Port level: no enqueue report or decision, departures from the egress
void test_port_level() {
  // The same cells with enqueue reports and no decision fill the input buffer
  jx::SwitchModel full(4);
  for (uint64_t tag = 1; tag <= 128; tag++) {
    jx::IngressVerdict v = full.ingress(make_cell(0, false, 1 + static_cast<int>(tag % 3), 7, tag));
    full.enqueue_seen(0, v.cls * 4 + v.fcn - 1);
  }
  jx::IngressVerdict no_slot = full.ingress(make_cell(0, false, 1, 7, 129));
  check(no_slot.drop && no_slot.exact && no_slot.reason == jx::kDropNoSlot, "full input buffer is an exact NO_SLOT");

  jx::SwitchModel m(4);
  m.set_port_level(true);
  m.reset();
  check(m.port_level(), "port level kept across reset");
  int exact_drops = 0;
  int exact_admits = 0;
  for (uint64_t tag = 1; tag <= 200; tag++) {
    jx::IngressVerdict v = m.ingress(make_cell(0, false, 1 + static_cast<int>(tag % 3), 7, tag));
    if (v.exact && v.drop) exact_drops++;
    if (v.exact && !v.drop) exact_admits++;
  }
  check_eq(exact_drops, 0, "no exact drop while cells may have been read");
  check_eq(exact_admits, 128, "admissions exact while a slot is certainly free");
  check_eq(m.stored(0, 0), 200, "every cell that may be held counted");

  // Every cell read and every copy out of the masks: exact again
  for (uint64_t tag = 1; tag <= 200; tag++) {
    m.cell_read(tag);
    m.copy_delivered(1 + static_cast<int>(tag % 3), 0);
  }
  check_eq(m.stored(0, 0), 0, "read cells leave the counts");
  check_eq(m.cong_count(1, 0) + m.cong_count(2, 0) + m.cong_count(3, 0), 0, "delivered copies leave the counts");
  jx::IngressVerdict again = m.ingress(make_cell(0, false, 2, 7, 201));
  check(again.exact && !again.drop, "exact admission once read");

  // Copies held at one output: pruning is never exact
  for (uint64_t tag = 300; tag < 440; tag++) {
    m.ingress(make_cell(1, false, 3, 7, tag));
    m.cell_read(tag);
  }
  jx::IngressVerdict pruned = m.ingress(make_cell(2, false, 3, 7, 500));
  check(!pruned.exact, "output congested at the upper bound left to timing");

  // A limit of 0 does not depend on the counts
  m.config().class_limit[3] = {0, 128};
  jx::IngressVerdict limit = m.ingress(make_cell(3, false, 0, 7, 600));
  check(limit.exact && limit.drop && limit.reason == jx::kDropAdmit, "class limit 0 exact at port level");
  check_eq(static_cast<long>(m.end_sc().errors.size()), 0, "no model errors at port level");
}

// Group rewritten while its cells are queued, pointer wrap inside a cell
void test_group_rewrite() {
  jx::SwitchModel m(4);
  m.group_write(3, 0x7);
  m.group_commit();
  m.end_sc();
  jx::IngressVerdict a = m.ingress(make_cell(0, true, 3, 7, 1));
  m.enqueue_seen(0, a.cls * 4 + a.fcn - 1);
  m.group_write(3, 0x9);
  m.group_commit();
  m.end_sc();
  check_eq(m.group_active(3), 0x9, "new bitmap active");
  jx::IngressVerdict b = m.ingress(make_cell(1, true, 3, 7, 2));
  check(b.fanout == 0x9 && !b.exact, "new bitmap, inexact right after a commit");
  m.enqueue_seen(1, b.cls * 4 + b.fcn - 1);
  jx::ScResult d = m.end_sc();
  check(d.dec.valid[0] && d.dec.fcn[0] == 3, "queued cell keeps FCN 3");
  jx::ScResult c = m.end_sc();
  int seen = 0;
  for (int mb = 0; mb < 4; mb++) {
    if (c.copies.valid[mb] && c.copies.tag[mb] == 1) seen |= 1 << c.copies.output[mb];
  }
  check_eq(seen, 0x7, "copies follow the fanout fixed at admission");
  check(c.dec.valid[1] && c.dec.ptr == 3, "next decision starts at buffer 3");
  jx::ScResult w = m.end_sc();
  check(w.copies.valid[3] && w.copies.output[3] == 0 && w.copies.valid[0] && w.copies.output[0] == 3,
        "pointer wraps inside a cell");
  check_eq(w.copies.seq[3], 0, "first copy of input 1 to output 0");
}

// Lookups across a swap: either bitmap whole, never a mix
void test_group_swap() {
  jx::SwitchModel m(4);
  m.group_write(3, 0x3);
  m.group_commit();
  m.end_sc();
  auto observe = [](uint32_t fanout, uint32_t pruned) {
    jx::IngressVerdict o;
    o.cls = 0;
    o.fanout = fanout;
    o.fcn = __builtin_popcount(fanout);
    o.pruned = pruned;
    return o;
  };
  auto cell = [](int port, uint64_t tag, int first_beat_sc) {
    jx::CellIn c = make_cell(port, true, 3, 7, tag);
    c.first_beat_sc = first_beat_sc;
    return c;
  };
  auto admit = [&m](int port, const jx::IngressVerdict& v) {
    if (!v.drop) m.enqueue_seen(port, v.cls * 4 + v.fcn - 1);
  };
  jx::IngressVerdict old_v = observe(0x3, 0x3);
  jx::IngressVerdict new_v = observe(0xC, 0xC);
  jx::IngressVerdict mix_v = observe(0x6, 0x6);

  jx::IngressVerdict a = m.ingress(cell(0, 1, m.sc()), &old_v);
  check(a.exact && !a.mismatch && a.fanout == 0x3, "lookup after the first commit exact");
  admit(0, a);

  // Commit write in flight
  m.group_write(3, 0xC);
  m.group_commit_launch();
  jx::IngressVerdict b = m.ingress(cell(1, 2, m.sc()), &new_v);
  check(!b.exact && !b.mismatch && b.fcn == 2 && b.pruned == 0xC, "new bitmap accepted before the swap");
  admit(1, b);
  jx::IngressVerdict c = m.ingress(cell(2, 3, m.sc()), &old_v);
  check(!c.exact && !c.mismatch && c.pruned == 0x3, "old bitmap accepted before the swap");
  admit(2, c);
  jx::IngressVerdict d = m.ingress(cell(3, 4, m.sc()), &mix_v);
  check(d.mismatch, "mixed bitmap is a mismatch");
  admit(3, d);
  int before = m.sc();
  m.group_commit();
  check_eq(static_cast<long>(m.end_sc().errors.size()), 1, "mixed lookup listed");

  // After the swap, by the SC of the first beat
  jx::IngressVerdict e = m.ingress(cell(0, 5, before), &old_v);
  check(!e.exact && !e.mismatch && e.pruned == 0x3, "first beat before the swap may read the old bitmap");
  admit(0, e);
  jx::IngressVerdict f = m.ingress(cell(1, 6, m.sc()), &new_v);
  check(f.exact && !f.mismatch, "first beat after the swap reads the new bitmap");
  admit(1, f);
  jx::IngressVerdict g = m.ingress(cell(2, 7, m.sc()), &old_v);
  check(g.mismatch, "old bitmap after the swap is a mismatch");
  admit(2, g);
  check_eq(static_cast<long>(m.end_sc().errors.size()), 1, "late old lookup listed");

  // A refused commit opens no window
  m.end_sc();
  m.end_sc();
  m.end_sc();
  m.group_write(3, 0x9);
  m.group_commit_launch();
  m.group_commit_refused();
  jx::IngressVerdict h = m.ingress(cell(3, 8, jx::kMaskScUnknown), &new_v);
  check(h.exact && !h.mismatch, "refused commit leaves lookups exact");
  admit(3, h);
}

// XOFF hysteresis
void test_xoff() {
  jx::SwitchModel m(4);
  m.config().xoff_on[0] = {3, 3};
  m.config().xoff_off[0] = {1, 1};
  for (int k = 0; k < 3; k++) {
    jx::IngressVerdict v = m.ingress(make_cell(0, false, k, 7, 10 + k));
    m.enqueue_seen(0, v.cls * 4);
  }
  check(m.xoff(0, 0) && !m.xoff(0, 1), "XOFF on at 3 stored");
  for (int sc = 0; sc < 4; sc++) m.end_sc();
  check(m.xoff(0, 0), "XOFF held at 2 stored");
  for (int sc = 0; sc < 4; sc++) m.end_sc();
  check(!m.xoff(0, 0), "XOFF off once drained");
}

// Congestion threshold and pruning
void test_congestion() {
  jx::SwitchModel m(4);
  check_eq(m.cong_threshold(), 128, "threshold 384 budget x 1/2, capped");
  m.config().cong_shift = 1;
  check_eq(m.cong_threshold(), 96, "threshold 1/4");
  m.config().cong_shift = 5;
  check_eq(m.cong_threshold(), 128, "threshold cap");
  m.config().cong_shift = 0;
  check_eq(m.cong_threshold(), 48, "threshold 1/8");

  // Stall output 3: no credits ever return, so its copies pile up
  m.config().cong_shift = 2;
  m.group_write(1, 0xF);
  m.group_commit();
  Harness h(m);
  h.reserve_from_model = false;
  int pruned = 0;
  int dropped = 0;
  uint64_t tag = 1000;
  for (int sc = 0; sc < 3000; sc++) {
    for (int p = 0; p < 4; p++) {
      if (p == 0 && sc % 4 != 0) continue;
      jx::IngressVerdict v = h.send(make_cell(p, p == 0, p == 0 ? 1 : 3, 7, tag++));
      if (v.pruned_some) pruned++;
      if (v.drop) dropped++;
    }
    h.egress[3 * 2].clear();
    h.egress[3 * 2 + 1].clear();
    h.step();
  }
  check(pruned > 0, "broadcast pruned at a congested output");
  check(dropped > 0, "unicast to a congested output dropped");
  std::printf("congestion: count %d threshold %d pruned %d dropped %d\n", m.cong_count(3, 0), m.cong_threshold(), pruned, dropped);
  check(m.cong_count(3, 0) <= m.cong_threshold() + 8, "count held near threshold");
  check_eq(h.model_errors, 0, "no model errors under congestion");
}

// Broadcast against unicast cells at 16 ports
void test_broadcast() {
  jx::SwitchModel m(16);
  m.group_write(7, 0xFFFF);
  m.group_commit();
  Harness h(m);
  h.step();
  h.send(make_cell(0, true, 7, 7, 1));
  for (int p = 1; p < 16; p++) h.send(make_cell(p, false, p, 7, 1 + p));
  h.step();
  jx::ScResult d = h.step();
  check(d.dec.order.size() == 1 && d.dec.valid[0] && d.dec.fcn[0] == 16, "broadcast first and alone");
  jx::ScResult d2 = h.step();
  check_eq(static_cast<long>(d2.dec.order.size()), 15, "unicast cells next");
  std::vector<int> starts;
  for (int sc = 0; sc < 20; sc++) {
    jx::ScResult r = h.step();
    for (const jx::Released& x : r.released)
      if (x.tag == 1) starts.push_back(r.sc);
  }
  check_eq(static_cast<long>(starts.size()), 16, "16 copies delivered");
  check(!starts.empty() && starts.front() == starts.back(), "copies delivered in one SC");
  check_eq(h.model_errors, 0, "no model errors");
}

// Kill token, anonymous token and loss timeout
void test_errors() {
  jx::SwitchModel m(4);
  Harness h(m);
  for (int k = 0; k < 3; k++) h.send(make_cell(1, false, 2, 7, 50 + k));
  int killed = 0;
  int anon_done = 0;
  for (int sc = 0; sc < 40; sc++) {
    jx::ScResult r = h.step();

    // The first copy to output 2 is killed, the second one loses its descriptor
    for (int mb = 0; mb < 4; mb++) {
      if (!r.match.gnt_valid[mb] || r.match.gnt_output[mb] != 2) continue;
      if (killed == 0) {
        killed = 1;
        m.delivery_flags(2, true, false);
      } else if (anon_done == 0) {
        anon_done = 1;
        m.delivery_flags(2, false, true);
      }
    }
  }
  check_eq(m.reseq(2).kill_count(), 1, "kill token counted");
  check_eq(m.reseq(2).lost_count(0), 1, "anonymous loss recorded");
  check_eq(m.reseq(2).held(1, 0), 1, "third copy held");
  check(m.waiting(2, 1, 0), "pair waiting");
  std::vector<jx::Released> out = m.loss_timeout(2);
  check(out.size() == 1 && out[0].tag == 52, "timeout releases the held copy");
  check_eq(m.reseq(2).lost_count(0), 0, "lost count cleared");
  check_eq(h.model_errors, 0, "no model errors");
}

// ----------------------------------------------------------------------------
// Ordering and credit protocol cases at two ports, output 1, class 0
// ----------------------------------------------------------------------------
int force_key(int ports, int mb, int cls, int output) { return (mb * 2 + cls) * ports + output; }

bool has_error(const jx::ScResult& r, const std::string& text) {
  for (const std::string& e : r.errors)
    if (e.find(text) != std::string::npos) return true;
  return false;
}

// Input 0's copies 0, 1, 2 (tags 1, 2, 3) to output 1: copy 0 in buffer 0,
// copies 1 and 2 in buffer 1. Grants to output 1 stay blocked until all are
// visible, then the match grants copy 1 first on the one shared slot.
bool place_three_copies(Harness& h, jx::SwitchModel& m) {
  m.config().out_class_limit = {0, 126};
  for (int mb = 0; mb < 2; mb++) h.reserve_force[force_key(2, mb, 0, 1)] = false;

  // At two buffers the LFSR steps the pointer by 1 after D_3 and by 0 at the
  // next four wraps. Copies 0 and 1 are taken by D_1 and D_2, and copy 2
  // after that step.
  h.send(make_cell(0, false, 1, 7, 1));
  h.step();
  h.send(make_cell(0, false, 1, 7, 2));
  h.step();
  h.step();
  h.step();
  h.send(make_cell(0, false, 1, 7, 3));
  for (int k = 0; k < 4; k++) h.step();
  bool placed = h.buffer_of.count(3) && h.buffer_of[1] == 0 && h.buffer_of[2] == 1 && h.buffer_of[3] == 1 &&
                m.voq_count(0, 1, 0) == 1 && m.voq_count(1, 1, 0) == 2;
  check(placed, "copy 0 in buffer 0, copies 1 and 2 in buffer 1");
  if (!placed) return false;

  // Start diagonal 0 visits buffer 1 for output 1 first
  while (m.sc() % 2 != 0) h.step();
  m.config().out_class_limit = {1, 126};
  jx::ScResult g = h.step();
  bool granted = g.match.gnt_valid[1] && g.match.gnt_output[1] == 1 && !g.match.gnt_valid[0];
  check(granted, "copy 1 granted first");
  return granted;
}

// Counterexample of the pair wait: copy 1 held, anonymous token of input 0
// (copy 2), copy 0 in order releases copy 1 by the chain, then only pair
// (0, class 0) may time out, skipping number 2
void test_wait_counterexample() {
  jx::SwitchModel m(2);
  Harness h(m);
  if (!place_three_copies(h, m)) return;

  // Copy 2 takes the reserve as a head with a destroyed descriptor, once
  // the pick loaded from its flag serves the next match
  h.reserve_force[force_key(2, 1, 0, 1)] = true;
  jx::ScResult r = h.step();
  check(r.released.empty() && m.reseq(1).held(0, 0) == 1, "copy 1 held");
  check_eq(m.reserve_pick(1, 0), -1, "no pick while the flag of the granted VOQ is masked");
  r = h.step();
  check(!r.match.gnt_valid[1] && m.reserve_pick(1, 0) == 1, "buffer 1 picked for the next match");
  r = h.step();
  check(r.match.gnt_valid[1] && r.match.gnt_output[1] == 1, "copy 2 granted on the reserve");
  h.reserve_force[force_key(2, 1, 0, 1)] = false;
  h.reserve_force[force_key(2, 0, 0, 1)] = true;
  m.delivery_flags(1, false, true);
  r = h.step();
  check_eq(m.reseq(1).lost_count(0, 0), 1, "anonymous token counted for input 0");
  check_eq(m.reseq(1).lost_count(1, 0), 0, "not for input 1");
  check(r.freed.size() == 1 && r.freed[0].output == 1 && r.freed[0].cls == 0, "anonymous slot freed");
  check(m.loss_possible(1, 0, 0) && m.reserve_expected(0, 0, 1),
        "pair waits while copy 0, an in-order head, is still queued");
  jx::SwitchModel early = m;
  early.loss_timeout(1, 0, 0);
  check(has_error(early.end_sc(), "skips good copy 0"), "timeout before copy 0 arrives flagged");
  Harness late(early);
  late.reserve_force = h.reserve_force;
  bool late_flagged = false;
  for (int k = 0; k < 8 && !late_flagged; k++) late_flagged = has_error(late.step(), "late copy 0 of input 0");
  check(late_flagged, "copy 0 arriving behind the skipped number flagged");
  h.forget(3, 1);

  // Copy 0 in order, once the reserve is back
  std::vector<uint64_t> got;
  for (int k = 0; k < 8 && got.empty(); k++) {
    r = h.step();
    for (const jx::Released& x : r.released) got.push_back(x.tag);
  }
  check(got == std::vector<uint64_t>{1, 2}, "copy 0 releases the held copy 1 by the chain");
  check_eq(m.reseq(1).expected(0, 0), 2, "expected at the destroyed number");
  check_eq(m.reseq(1).held(), 0, "nothing held");
  for (int i = 0; i < 2; i++)
    for (int c = 0; c < 2; c++) check(!m.loss_possible(1, i, c), "no pair waits after the chain");

  // A later copy 3 of input 0 makes the pair wait; the timeout skips number 2 only
  h.reserve_force.clear();
  m.config().out_class_limit = {126, 126};
  h.send(make_cell(0, false, 1, 7, 4));
  for (int k = 0; k < 12 && m.reseq(1).held(0, 0) == 0; k++) h.step();
  check_eq(m.reseq(1).held(0, 0), 1, "copy 3 held");
  check(m.loss_possible(1, 0, 0), "pair (0, 0) may time out");
  check(!m.loss_possible(1, 1, 0) && !m.loss_possible(1, 0, 1) && !m.loss_possible(1, 1, 1), "no other pair");
  std::vector<jx::Released> out = m.loss_timeout(1);
  check(out.size() == 1 && out[0].tag == 4 && out[0].seq == 3, "timeout skips number 2 and releases copy 3");
  check_eq(m.reseq(1).lost_count(0), 0, "loss consumed");
  for (int k = 0; k < 6; k++) h.step();
  check(h.want.empty(), "every copy but the destroyed one delivered");
  check_eq(h.order_errors, 0, "order");
  check_eq(h.model_errors, 0, "no model errors");
  check_eq(h.duplicate_errors, 0, "no duplicates");
}

// Per-pair loss: input 0's copy 0 anonymous, input 1's copy 0 queued behind
// input 0's copy 1 in buffer 0, input 1's copy 1 at the head of buffer 1
void test_loss_per_pair() {
  jx::SwitchModel m(2);
  Harness h(m);
  m.config().out_class_limit = {0, 126};
  for (int mb = 0; mb < 2; mb++) h.reserve_force[force_key(2, mb, 0, 1)] = false;
  // Copy 0 of input 0 is taken by D_1 and copy 1 after the step of 1 that
  // follows D_3. A cell of input 1 to output 0 then moves the pointer back
  // to buffer 0 for the copies of input 1.
  h.send(make_cell(0, false, 1, 7, 1));
  h.step();
  h.step();
  h.step();
  h.send(make_cell(0, false, 1, 7, 2));
  h.step();
  h.send(make_cell(1, false, 0, 7, 10));
  h.send(make_cell(1, false, 1, 7, 11));
  h.send(make_cell(1, false, 1, 7, 12));
  for (int k = 0; k < 6; k++) h.step();
  bool placed = h.buffer_of.count(12) && h.buffer_of[1] == 0 && h.buffer_of[2] == 0 && h.buffer_of[11] == 0 &&
                h.buffer_of[12] == 1 && m.voq_count(0, 1, 0) == 3 && m.voq_count(1, 1, 0) == 1;
  check(placed, "input 0 copies 0, 1 and input 1 copy 0 in buffer 0, input 1 copy 1 in buffer 1");
  if (!placed) return;

  // Input 0's copy 0 goes out on the reserve and arrives anonymous
  h.reserve_force[force_key(2, 0, 0, 1)] = true;
  h.step();
  jx::ScResult r = h.step();
  check(r.match.gnt_valid[0] && r.match.gnt_output[0] == 1, "input 0 copy 0 granted");
  h.reserve_force[force_key(2, 0, 0, 1)] = false;
  m.delivery_flags(1, false, true);
  h.forget(1, 1);
  h.step();
  check_eq(m.reseq(1).lost_count(0, 0), 1, "loss of pair (0, 0)");
  check(m.waiting(1, 0, 0) && m.waiting(1, 1, 0), "both pairs wait on heads ahead");
  check(m.loss_possible(1, 0, 0), "pair (0, 0) may time out");
  check(!m.loss_possible(1, 1, 0), "pair (1, 0) may not");

  // A timeout naming pair (1, 0) is flagged
  jx::SwitchModel wrong = m;
  wrong.loss_timeout(1, 1, 0);
  jx::ScResult w = wrong.end_sc();
  check(has_error(w, "without a recorded loss"), "timeout of pair (1, 0) flagged");
  check(has_error(w, "skips good copy 0"), "skip of input 1 copy 0 flagged");

  std::vector<jx::Released> out = m.loss_timeout(1);
  check(out.empty() && m.reseq(1).expected(0, 0) == 1 && m.reseq(1).expected(1, 0) == 0, "timeout picks pair (0, 0)");

  // Drain: every good copy is delivered, none skipped
  h.reserve_force.clear();
  m.config().out_class_limit = {126, 126};
  for (int k = 0; k < 30 && !h.want.empty(); k++) h.step();
  check(h.want.empty(), "every copy but the destroyed one delivered");
  check_eq(m.reseq(1).late_count(), 0, "nothing late");
  check_eq(m.reseq(1).loss_count(), 1, "one loss");
  check_eq(h.order_errors, 0, "order");
  check_eq(h.model_errors, 0, "no model errors");
}

// Two waiting pairs with a loss each: input 0's copy 0 and input 1's copy 1
// destroyed. Input 1's copy 0 waits in buffer 0 behind input 0's copy 1, and
// its copy 3 is at the head of buffer 1. Only input 0 may be skipped first.
void test_two_lossy_pairs() {
  jx::SwitchModel m(2);
  Harness h(m);
  m.config().out_class_limit = {0, 126};
  for (int mb = 0; mb < 2; mb++) h.reserve_force[force_key(2, mb, 0, 1)] = false;
  h.send(make_cell(0, false, 1, 7, 1));
  h.step();
  h.step();
  h.step();
  h.send(make_cell(0, false, 1, 7, 2));
  h.step();
  h.send(make_cell(1, false, 0, 7, 10));
  h.send(make_cell(1, false, 1, 7, 11));
  h.send(make_cell(1, false, 1, 7, 12));
  for (int k = 0; k < 3; k++) h.step();
  h.send(make_cell(1, false, 1, 7, 13));
  h.step();
  h.step();
  h.send(make_cell(1, false, 1, 7, 14));
  for (int k = 0; k < 6; k++) h.step();
  bool placed = h.buffer_of.count(14) && h.buffer_of[1] == 0 && h.buffer_of[2] == 0 && h.buffer_of[11] == 0 &&
                h.buffer_of[13] == 0 && h.buffer_of[12] == 1 && h.buffer_of[14] == 1;
  check(placed, "input 0 copies 0, 1 and input 1 copies 0, 2 in buffer 0, input 1 copies 1, 3 in buffer 1");
  if (!placed) return;

  // Both heads go out on the reserve as anonymous tokens
  for (int mb = 0; mb < 2; mb++) {
    h.reserve_force[force_key(2, mb, 0, 1)] = true;
    bool granted = false;
    for (int k = 0; k < 4 && !granted; k++) {
      jx::ScResult r = h.step();
      granted = r.match.gnt_valid[mb] && r.match.gnt_output[mb] == 1;
    }
    check(granted, "destroyed head granted");
    h.reserve_force[force_key(2, mb, 0, 1)] = false;
    m.delivery_flags(1, false, true);
    h.forget(mb == 0 ? 1 : 12, 1);
    h.step();
  }
  check(m.loss_possible(1, 0, 0) && m.loss_possible(1, 1, 0), "both pairs wait with a loss");

  // A skip of input 1 steps over its queued copy 0, which then arrives late
  jx::SwitchModel wrong = m;
  wrong.loss_timeout(1, 1, 0);
  check(has_error(wrong.end_sc(), "skips good copy 0"), "skip of input 1 copy 0 flagged");

  std::vector<jx::Released> out = m.loss_timeout(1);
  check(out.empty() && m.reseq(1).expected(0, 0) == 1 && m.reseq(1).expected(1, 0) == 0,
        "timeout picks input 0, whose expected copy was destroyed");
  h.reserve_force.clear();
  m.config().out_class_limit = {126, 126};
  for (int k = 0; k < 30 && m.reseq(1).expected(1, 0) != 1; k++) h.step();
  check(m.loss_possible(1, 1, 0), "input 1 waits at its destroyed copy");
  out = m.loss_timeout(1);
  check(m.reseq(1).expected(1, 0) == 2, "timeout skips input 1 number 1");
  for (int k = 0; k < 30 && !h.want.empty(); k++) h.step();
  check(h.want.empty(), "every copy but the destroyed ones delivered");
  check_eq(m.reseq(1).late_count(), 0, "nothing late");
  check_eq(m.reseq(1).loss_count(), 2, "two losses");
  check_eq(h.order_errors, 0, "order");
  check_eq(h.model_errors, 0, "no model errors");
}

// Two pairs whose expected copies were destroyed: input 1 starts to wait
// first, so the loss timer of output 1 expires for it first, although input
// 0 is the lower pair
void test_skip_longest_wait() {
  jx::SwitchModel m(2);
  Harness h(m);
  auto send_lost = [&](int input, uint64_t tag) {
    h.send(make_cell(input, false, 1, 7, tag));
    for (int k = 0; k < 12; k++) {
      jx::ScResult r = h.step();
      if (!r.match.out_valid[1]) continue;
      m.delivery_flags(1, false, true);
      h.forget(tag, 1);
      h.step();
      return;
    }
  };
  auto send_held = [&](int input, uint64_t tag) {
    h.send(make_cell(input, false, 1, 7, tag));
    for (int k = 0; k < 12 && m.reseq(1).held(input, 0) == 0; k++) h.step();
  };
  send_lost(1, 1);
  send_held(1, 2);
  for (int k = 0; k < 4; k++) h.step();
  send_lost(0, 3);
  send_held(0, 4);
  check(m.loss_possible(1, 0, 0) && m.loss_possible(1, 1, 0), "both pairs wait with a destroyed expected copy");
  check(m.wait_since(1, 1, 0) >= 0 && m.wait_since(1, 1, 0) < m.wait_since(1, 0, 0), "input 1 waits longer");
  std::vector<jx::Released> out = m.loss_timeout(1);
  check(out.size() == 1 && out[0].tag == 2, "timeout skips input 1 number 0 and releases its copy 1");
  check(m.reseq(1).expected(1, 0) == 2 && m.reseq(1).expected(0, 0) == 0, "input 0 still waits");
  check_eq(m.wait_since(1, 1, 0), -1, "wait of input 1 ended");
  out = m.loss_timeout(1);
  check(out.size() == 1 && out[0].tag == 4, "then input 0");
  for (int k = 0; k < 8; k++) h.step();
  check(h.want.empty(), "every copy but the destroyed ones delivered");
  check_eq(h.model_errors, 0, "no model errors");
}

// An early kill token keeps its slot and credit until its number is reached
void test_kill_slot() {
  jx::SwitchModel m(2);
  Harness h(m);
  if (!place_three_copies(h, m)) return;
  m.delivery_flags(1, true, false);
  h.forget(2, 1);
  jx::ScResult r = h.step();
  check(r.released.empty() && r.freed.empty(), "early kill token frees nothing");
  check_eq(m.reseq(1).held_in_class(0), 1, "token held");
  check_eq(m.reseq(1).credits_due(0), 0, "no credit due");

  // A credit returned for it now is flagged
  jx::SwitchModel early = m;
  early.credit_return(1, 0);
  check(has_error(early.end_sc(), "credit return before its slot was freed"), "early credit return flagged");

  // Copy 0 reaches the token, which frees its slot then
  h.reserve_force[force_key(2, 0, 0, 1)] = true;
  h.reserve_force[force_key(2, 1, 0, 1)] = false;
  bool seen = false;
  for (int k = 0; k < 8 && !seen; k++) {
    r = h.step();
    if (r.released.empty()) continue;
    seen = true;
    check(r.released.size() == 2 && r.released[0].tag == 1 && r.released[1].token && r.released[1].seq == 1,
          "copy 0 then the token");
    check(r.freed.size() == 1 && r.freed[0].output == 1 && r.freed[0].cls == 0, "token slot freed when reached");
  }
  check(seen, "copy 0 delivered");
  h.reserve_force.clear();
  m.config().out_class_limit = {126, 126};
  for (int k = 0; k < 12 && !h.want.empty(); k++) h.step();
  check(h.want.empty(), "every copy but the killed one delivered");
  check_eq(h.order_errors, 0, "order");
  check_eq(m.reseq(1).kill_count(), 1, "kill counted");
  check_eq(h.model_errors, 0, "no model errors");
}

// A reserved-slot grant and a credit return of its output and class in one
// SC: the return frees a shared slot first, and the grant then holds the
// reserved slot
void test_reserve_and_return() {
  jx::SwitchModel m(2);
  m.config().out_class_limit = {1, 126};
  for (uint64_t tag = 1; tag <= 2; tag++) {
    jx::IngressVerdict v = m.ingress(make_cell(0, false, 1, 7, tag));
    m.enqueue_seen(0, v.cls * 2 + v.fcn - 1);
  }
  int grants = 0;
  int errors = 0;
  for (int k = 0; k < 12 && grants < 2; k++) {
    for (int mb = 0; mb < 2; mb++) m.set_reserve_ok(mb, 0, 1, true);
    jx::SwitchModel trial = m;
    jx::ScResult t = trial.end_sc();
    bool grant = t.match.gnt_valid[0] || t.match.gnt_valid[1];
    if (grant && grants == 1) m.credit_return(1, 0);
    jx::ScResult r = m.end_sc();
    errors += static_cast<int>(r.errors.size());
    if (grant) grants++;
  }
  check_eq(grants, 2, "both copies granted");
  check_eq(errors, 0, "no model errors");
  check_eq(m.shared_held(1, 0), 0, "the return freed the shared slot");
  check(m.reserve_used(1, 0), "the second grant holds the reserved slot");
}

// Descriptor and input both destroyed: the token is a loss of input 0
void test_input_lost() {
  jx::SwitchModel m(2);
  Harness h(m);
  h.send(make_cell(1, false, 0, 7, 1));
  bool flagged = false;
  for (int k = 0; k < 10; k++) {
    jx::ScResult r = h.step();
    if (!flagged && r.match.gnt_valid[0] + r.match.gnt_valid[1] > 0) {
      m.delivery_flags(0, true, true, true);
      flagged = true;
    }
  }
  check(flagged, "copy granted");
  check_eq(m.reseq(0).lost_count(0, 0), 1, "counted for input 0");
  check_eq(m.reseq(0).lost_count(1, 0), 0, "not for input 1");
  check_eq(m.reseq(0).expected(1, 0), 0, "input 1 expected unchanged");
  check_eq(h.model_errors, 0, "no model errors");

  // Loss timer length follows the register with its minimum
  check_eq(m.loss_timer_cycles(), 4096, "reset value");
  m.config().loss_timeout = 3;
  check_eq(m.loss_timer_cycles(), 16, "minimum of 8 per port");
}

// ----------------------------------------------------------------------------
// Reserve pick, aged heads and the order hold
// ----------------------------------------------------------------------------
// Inputs 0 to 3 each send one high cell to output 0 in SC 0, and D_2 puts
// the copy of input m into buffer m. The high class has no shared slot, so
// every grant takes the reserved slot, and each goes to the pick of the SC
// before its match.
void test_reserve_pick() {
  jx::SwitchModel m(4);
  Harness h(m);
  m.config().out_class_limit = {0, 126};
  for (int mb = 0; mb < 4; mb++) h.reserve_force[force_key(4, mb, 0, 0)] = false;
  for (int i = 0; i < 4; i++) h.send(make_cell(i, false, 0, 7, 1 + i));
  bool granted = false;
  while (m.sc() < 6) granted = granted || h.step().match.gnt_valid != std::vector<bool>(4, false);
  bool placed = true;
  for (int mb = 0; mb < 4; mb++) placed = placed && h.buffer_of[1 + mb] == mb && m.voq_count(mb, 0, 0) == 1;
  check(placed, "copy of input m in buffer m");
  if (!placed) return;
  check(!granted && m.reserve_pick(0, 0) == -1, "no eligible buffer, no pick and no grant");

  // SC 6: buffers 1 and 3 eligible, pointer at 0
  h.reserve_force[force_key(4, 1, 0, 0)] = true;
  h.reserve_force[force_key(4, 3, 0, 0)] = true;
  jx::ScResult r = h.step();
  check(r.match.gnt_valid == std::vector<bool>(4, false), "M_6 has no pick yet");
  check_eq(m.reserve_pick(0, 0), 1, "pick of SC 6 is the first eligible buffer from pointer 0");

  // SC 7: every head eligible, M_7 takes the pick of SC 6
  h.reserve_force.clear();
  r = h.step();
  check(r.match.gnt_valid[1] && r.match.gnt_reserved[1] && r.match.gnt_output[1] == 0,
        "M_7 grants buffer 1 the reserved slot");
  check(!r.match.gnt_valid[0] && !r.match.gnt_valid[2] && !r.match.gnt_valid[3], "and no other buffer");
  check(m.reserve_pointer(0, 0) == 0 && m.reserve_pick(0, 0) == 0, "pick of SC 7 from the unmoved pointer");

  // SC 8: the pointer steps past buffer 1, the slot is still out
  r = h.step();
  check(r.match.gnt_valid == std::vector<bool>(4, false), "M_8 waits for the reserved slot");
  check(m.reserve_pointer(0, 0) == 2 && m.reserve_pick(0, 0) == 2, "pointer and pick step to buffer 2");

  // The rest follow in rotation, wrapping to buffer 0
  std::vector<int> order = {1};
  for (int k = 0; k < 40 && order.size() < 4; k++) {
    r = h.step();
    for (int mb = 0; mb < 4; mb++) {
      if (!r.match.gnt_valid[mb]) continue;
      check(r.match.gnt_reserved[mb], "every grant takes the reserved slot");
      order.push_back(mb);
    }
  }
  check(order == std::vector<int>({1, 2, 3, 0}), "reserved grants in the order 1, 2, 3, 0");
  h.step();
  check_eq(m.reserve_pointer(0, 0), 1, "pointer past buffer 0 in the SC after its grant");
  check_eq(h.match_errors, 0, "every reserved grant went to its pick");
  check_eq(h.model_errors, 0, "no model errors");
}

// Reserved slots only at one output under load: a head that stays eligible
// is passed over by at most P - 1 reserved grants to other buffers
void test_reserve_bound(int ports, unsigned seed) {
  jx::SwitchModel m(ports);
  m.config().out_class_limit = {1, 1};
  Harness h(m);
  std::mt19937 rng(seed);
  uint64_t tag = 1;
  int reserved = 0;
  for (int sc = 0; sc < 3000; sc++) {
    for (int p = 0; p < ports; p++)
      if (rng() % 3 == 0) h.send(make_cell(p, false, rng() % 2, rng() % 8, tag++));
    jx::ScResult r = h.step();
    for (int mb = 0; mb < ports; mb++) reserved += r.match.gnt_valid[mb] && r.match.gnt_reserved[mb];
  }
  for (int sc = 0; sc < 4000 && !h.want.empty(); sc++) h.step();
  std::string text = std::to_string(ports) + " ports, reserve bound: ";
  std::printf("%s%d reserved grants, an eligible head passed over at most %d times\n", text.c_str(), reserved,
              h.passed_over_max);
  check(reserved > 1000, text + "reserved slot in use");
  check(h.passed_over_max <= ports - 1, text + "at most P - 1 reserved grants pass an eligible head");
  check_eq(static_cast<long>(h.want.size()), 0, text + "every copy delivered");
  check_eq(h.match_errors, 0, text + "maximal match, reserved grants to the pick");
  check_eq(h.order_errors + h.duplicate_errors + h.model_errors, 0, text + "order, duplicates, model errors");
}

// The two passes of the wavefront at 4 ports, start diagonal 0
void test_wavefront_aged() {
  const int P = 4;
  auto at = [](int m, int cls, int o) { return (m * 2 + cls) * P + o; };
  auto run = [&](const std::vector<std::array<int, 4>>& pairs) {
    // {buffer, output, class, aged}
    std::vector<bool> request(P * 2 * P, false);
    std::vector<bool> aged(P * 2 * P, false);
    for (const auto& p : pairs) {
      request[at(p[0], p[2], p[1])] = true;
      aged[at(p[0], p[2], p[1])] = p[3] != 0;
    }
    jx::MatchBus mt;
    jx::wavefront(P, request, aged, 0, mt);
    return mt;
  };
  auto grant = [](const jx::MatchBus& mt, int m) {
    return mt.gnt_valid[m] ? mt.gnt_output[m] * 2 + mt.gnt_class[m] : -1;
  };

  // Low head of buffer 0 for output 0 (diagonal 0) against a high head of
  // buffer 1 for output 0 (diagonal 3)
  jx::MatchBus plain = run({{0, 0, 1, 0}, {1, 0, 0, 0}});
  check(grant(plain, 1) == 0 && grant(plain, 0) == -1, "high head wins the output over a low head");
  jx::MatchBus promoted = run({{0, 0, 1, 1}, {1, 0, 0, 0}});
  check(grant(promoted, 0) == 1 && grant(promoted, 1) == -1, "aged low head on an earlier diagonal wins it in pass 1");
  jx::MatchBus later = run({{0, 0, 1, 0}, {1, 0, 0, 0}, {1, 0, 1, 1}});
  check(grant(later, 1) == 1 && grant(later, 0) == -1, "aged low head beside a high head of its pair is granted");

  // Class select at one pair
  check(grant(run({{2, 3, 0, 0}, {2, 3, 1, 1}}), 2) == 3 * 2 + 1, "aged low over unaged high");
  check(grant(run({{2, 3, 0, 1}, {2, 3, 1, 1}}), 2) == 3 * 2 + 0, "aged high over aged low");
  check(grant(run({{2, 3, 0, 1}, {2, 3, 1, 0}}), 2) == 3 * 2 + 0, "high over unaged low");
  check(grant(run({{2, 3, 1, 1}}), 2) == 3 * 2 + 1, "aged low alone");

  // Pass 2 takes unaged low heads over what pass 1 left free, in diagonal order
  jx::MatchBus second = run({{0, 1, 1, 0}, {1, 1, 0, 0}, {0, 2, 1, 0}});
  check(grant(second, 1) == 2 && grant(second, 0) == 2 * 2 + 1, "low head after the high pass");

  // An aged flag without a request does nothing
  jx::MatchBus idle = run({{3, 0, 0, 0}});
  std::vector<bool> request(P * 2 * P, false);
  std::vector<bool> aged(P * 2 * P, true);
  request[at(3, 0, 0)] = true;
  jx::wavefront(P, request, aged, 0, idle);
  check(grant(idle, 3) == 0, "aged flag of a VOQ without a request is ignored");
}

// head_aged in the model at 2 ports: low copies L0 (buffer 0), L1 and L2
// (buffer 1) of input 0 and high copy H (buffer 0) of input 1, all for output
// 1. Start diagonal 0 visits pair (1, 1) before pair (0, 1).
void test_aged_match() {
  jx::SwitchModel m(2);
  m.config().out_class_limit = {0, 0};
  auto send = [&](int port, int priority, uint64_t tag) {
    jx::IngressVerdict v = m.ingress(make_cell(port, false, 1, priority, tag));
    m.enqueue_seen(port, v.cls * 2 + v.fcn - 1);
  };
  std::map<uint64_t, int> buffer;
  auto step = [&]() {
    jx::ScResult r = m.end_sc();
    for (int mb = 0; mb < 2; mb++)
      if (r.copies.valid[mb]) buffer[r.copies.tag[mb]] = mb;
    return r;
  };
  send(0, 0, 1);
  step();
  send(0, 0, 2);
  step();
  step();
  step();
  send(0, 0, 3);
  step();
  send(1, 7, 10);
  while (m.sc() < 10) step();
  bool placed = buffer[1] == 0 && buffer[2] == 1 && buffer[3] == 1 && buffer[10] == 0 &&
                m.voq_count(1, 1, 1) == 2 && m.voq_count(0, 1, 0) == 1;
  check(placed, "L0 and H in buffer 0, L1 and L2 in buffer 1");
  if (!placed) return;
  m.config().out_class_limit = {126, 126};
  auto grant = [](const jx::ScResult& r, int mb) {
    return r.match.gnt_valid[mb] ? r.match.gnt_output[mb] * 2 + r.match.gnt_class[mb] : -1;
  };

  // SC 10, start diagonal 0
  jx::SwitchModel plain = m;
  jx::ScResult r = plain.end_sc();
  check(grant(r, 0) == 2 && grant(r, 1) == -1, "unaged: H wins output 1, the low pass finds it taken");
  jx::SwitchModel low_first = m;
  low_first.set_head_aged(0, 1, 1, true);
  r = low_first.end_sc();
  check(grant(r, 0) == 3 && grant(r, 1) == -1, "L0 aged: pass 1 grants the low class at pair (0, 1)");
  jx::SwitchModel both = m;
  both.set_head_aged(0, 1, 1, true);
  both.set_head_aged(0, 0, 1, true);
  r = both.end_sc();
  check(grant(r, 0) == 2, "L0 and H aged: H");

  // Aged sample of SC 9 is replaced by that of SC 10
  jx::SwitchModel stale = m;
  stale.set_head_aged(1, 1, 1, true);
  stale.set_head_aged(1, 1, 1, false);
  check(grant(stale.end_sc(), 0) == 2, "the last sample of the SC counts");

  // L1 aged takes output 1 on diagonal 0
  m.set_head_aged(1, 1, 1, true);
  r = m.end_sc();
  check(grant(r, 1) == 3 && grant(r, 0) == -1, "L1 aged beats H on a later diagonal");

  // SC 11 with start diagonal 0 again: the flag of VOQ (1, low, 1) still
  // shows L1, which M_10 granted, so it is masked and L2 is not promoted
  m.config().diagonal_offset = 1;
  r = m.end_sc();
  check(grant(r, 0) == 2 && grant(r, 1) == -1, "flag of the VOQ granted by the last match is masked");
  check(r.errors.empty(), "no model errors");
}

// The order hold sampled in phase 2 of SC k joins the mask loaded at the
// start of SC k+1, which a cell uses when its counts are those of SC k-1
void test_order_hold() {
  jx::SwitchModel m(4);
  m.group_write(5, 0xF);
  m.group_commit();
  while (m.sc() < 6) m.end_sc();
  m.set_order_hold(2, 0, true);
  m.end_sc();  // SC 6
  m.set_order_hold(2, 0, false);
  m.end_sc();  // SC 7
  m.end_sc();  // SC 8
  auto cell = [&](bool multicast, int priority, int mask_sc, uint64_t tag) {
    jx::CellIn c = make_cell(0, multicast, multicast ? 5 : 2, priority, tag);
    c.mask_sc = mask_sc;
    return c;
  };
  jx::IngressVerdict held = m.ingress(cell(true, 7, 5, 1));
  check(held.exact && !held.drop && held.pruned == 0xB && held.pruned_some, "held output pruned with counts of SC 5");
  jx::IngressVerdict unicast = m.ingress(cell(false, 7, 5, 2));
  check(unicast.exact && unicast.drop && unicast.reason == jx::kDropAdmit, "unicast to the held output dropped");
  jx::IngressVerdict low = m.ingress(cell(true, 0, 5, 3));
  check(low.exact && low.pruned == 0xF, "other class of the output not held");
  jx::IngressVerdict before = m.ingress(cell(true, 7, 4, 4));
  check(before.exact && before.pruned == 0xF, "mask of SC 6 does not hold yet");
  jx::IngressVerdict after = m.ingress(cell(true, 7, 6, 5));
  check(after.exact && after.pruned == 0xF, "mask of SC 8 no longer holds");
  check(!m.cong_mask(2, 0), "present mask view clear");

  // Without the counts SC, a hold seen in each of the last three SCs prunes
  // exactly and one that changed is left to timing
  for (int k = 0; k < 3; k++) {
    m.set_order_hold(1, 1, true);
    m.end_sc();
  }
  jx::CellIn any = make_cell(0, true, 5, 0, 6);
  jx::IngressVerdict steady = m.ingress(any);
  check(steady.exact && steady.pruned == 0xD, "steady hold prunes exactly");
  check(m.cong_mask(1, 1), "present mask view held");
  m.set_order_hold(1, 1, false);
  m.end_sc();
  any.tag = 7;
  check(!m.ingress(any).exact, "hold that changed in the last three SCs is inexact");

  // Port level: ports do not show the hold, so pruning turns inexact once a
  // head could be old enough
  jx::SwitchModel p(4);
  p.set_port_level(true);
  p.config().epoch_w = 2;
  jx::CellIn uni = make_cell(1, false, 3, 7, 8);
  check(p.ingress(uni).exact, "port level exact early on");
  while (p.sc() < 30) p.end_sc();
  uni.tag = 9;
  check(!p.ingress(uni).exact, "port level inexact once the hold is possible");
}

// Epoch ages at 4 ports with epochs of 4 class SCs. Output 1 high has no
// slot, so its copies stay queued while input 0 writes one per SC.
void test_head_ages() {
  jx::SwitchModel m(4);
  m.config().epoch_w = 2;
  m.config().out_class_limit = {0, 126};
  std::map<uint64_t, int> buffer;
  uint64_t tag = 1;
  std::vector<std::pair<int, int>> aged_at;   // class count, buffer of the first copy aged
  int hold_count = -1;
  for (int sc = 0; sc < 80; sc++) {
    if (sc < 60) {
      jx::IngressVerdict v = m.ingress(make_cell(0, false, 1, 7, tag++));
      m.enqueue_seen(0, v.cls * 4 + v.fcn - 1);
    }
    int first = buffer.count(1) ? buffer[1] : -1;
    if (first >= 0 && m.head_aged_expected(first, 0, 1) && aged_at.empty())
      aged_at.push_back({static_cast<int>(m.class_count(1, 0)), first});
    if (hold_count < 0 && m.order_hold_expected(1, 0)) hold_count = static_cast<int>(m.class_count(1, 0));
    jx::ScResult r = m.end_sc();
    for (int mb = 0; mb < 4; mb++)
      if (r.copies.valid[mb]) buffer[r.copies.tag[mb]] = mb;
  }
  // The first copy has stamp 1, so its age is floor(n / 4) at class count n
  check(!aged_at.empty() && aged_at[0].first == 8, "first head aged at class count 8 (age 2)");
  check_eq(hold_count, 48, "order hold at class count 48 (age 12)");
  check_eq(static_cast<long>(m.class_count(1, 0)), 60, "one class SC per written SC");
  check_eq(m.head_age(buffer[1], 0, 1), 15, "age saturates at 15");
  check_eq(m.head_age(buffer[1], 1, 1), -1, "no head, no age");
  int young = buffer[60];
  check(m.head_age(young, 0, 1) >= 0, "last copy queued");
}

// Random traffic with every invariant, then drain
// With epoch_w above 0 the heads age in epochs of 2^epoch_w class SCs, and
// head_aged and order_hold follow the model's ages.
void test_random(int ports, int scs, unsigned seed, double load, int epoch_w = 0) {
  jx::SwitchModel m(ports);
  if (epoch_w > 0) m.config().epoch_w = epoch_w;
  std::mt19937 rng(seed);
  for (int g = 0; g < 64; g++) {
    uint32_t bitmap = rng() & ((1u << ports) - 1);
    if (bitmap == 0) bitmap = 1;
    m.group_write(g, bitmap);
  }
  m.group_commit();
  m.config().age_enable = true;
  m.config().hold_limit = 4;
  Harness h(m);
  h.age_from_model = epoch_w > 0;
  std::uniform_real_distribution<double> u(0.0, 1.0);
  uint64_t tag = 1;
  int drops = 0;
  for (int sc = 0; sc < scs; sc++) {
    // Ageing flags from a simple rule so the override gets exercised
    for (int i = 0; i < ports; i++)
      for (int c = 0; c < 2; c++)
        for (int f = 1; f <= ports; f++) m.set_aged(i, c, f, rng() % 64 == 0);
    for (int p = 0; p < ports; p++) {
      if (u(rng) >= load) continue;
      bool multicast = rng() % 2;
      jx::IngressVerdict v = h.send(make_cell(p, multicast, multicast ? rng() % 64 : rng() % ports, rng() % 8, tag++));
      if (v.drop) drops++;
    }
    h.step();
  }
  for (int sc = 0; sc < 4000 && !h.want.empty(); sc++) h.step();
  std::string tag_text = std::to_string(ports) + " ports seed " + std::to_string(seed) + " ";
  check_eq(static_cast<long>(h.want.size()), 0, tag_text + "every copy delivered");
  check_eq(h.order_errors, 0, tag_text + "order");
  check_eq(h.duplicate_errors, 0, tag_text + "no duplicates");
  check_eq(h.match_errors, 0, tag_text + "maximal match");
  check_eq(h.copy_errors, 0, tag_text + "copies");
  check_eq(h.model_errors, 0, tag_text + "model errors");
  check(h.delivered > 0, tag_text + "traffic delivered");
  std::printf("%s: %d delivered, %d dropped, %d promoted, %d held samples\n", tag_text.c_str(), h.delivered, drops,
              h.promoted, h.held);
  if (epoch_w > 0) check(h.promoted > 0, tag_text + "aged low heads promoted");
}

}  // namespace

int main() {
  test_latency();
  test_drops();
  test_observed();
  test_freed_slot();
  test_port_level();
  test_xoff();
  test_group_rewrite();
  test_group_swap();
  test_congestion();
  test_broadcast();
  test_errors();
  test_wait_counterexample();
  test_loss_per_pair();
  test_two_lossy_pairs();
  test_skip_longest_wait();
  test_kill_slot();
  test_reserve_and_return();
  test_input_lost();
  test_reserve_pick();
  test_reserve_bound(4, 3);
  test_reserve_bound(16, 4);
  test_wavefront_aged();
  test_aged_match();
  test_order_hold();
  test_head_ages();
  test_random(4, 3000, 1, 0.4);
  test_random(16, 3000, 2, 0.3);
  test_random(4, 3000, 5, 0.5, 3);
  test_random(16, 3000, 6, 0.4, 3);
  return jx_test::summary();
}
