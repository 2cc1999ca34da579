// ============================================================================
// jx_tb_test_ecc.cpp : second-copy correction and same-cycle ECC errors
// ============================================================================

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdio>
#include <deque>
#include <string>
#include <vector>

#include "jx_tb_backdoor.h"
#include "jx_tb_env.h"

namespace tb {

namespace {

constexpr int kGroupPair     = 1;
constexpr int kPrioHigh      = 7;
constexpr int kCellW         = 7;
constexpr int kRingDepth     = 64;
constexpr uint32_t kLossWait = 400;
constexpr int kRounds        = 8;  // cells per input in a middle-buffer burst
constexpr uint32_t kIntEccCauses = kIntEccCorr | kIntEccUncorr | kIntFatal;
constexpr uint32_t kIntLosses    = kIntKill | kIntLossTimeout | kIntLate;

// Code widths of interface section 9.3 and architecture sections 5.1 and 8.1
constexpr int kFanoutCodeW = kPorts + (kPorts <= 4 ? 4 : 6);
constexpr int kInputCodeW  = kPorts <= 4 ? 6 : 8;

// Banks read in the cycle of a list entry (architecture sections 2.2 and 8.3)
constexpr int kInputPairBank = 1;  // phase 0 of the copy SC, beside the next unlink
constexpr int kMidPairBank   = 3;  // phase 3 of the delivery, beside the next entry

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
struct View : EccView {
  std::array<uint32_t, 32> loss{};
  uint32_t fatal = 0;
};

View view(Env& env) {
  View v;
  static_cast<EccView&>(v) = ecc_view(env);
  v.loss = read_loss(env);
  v.fatal = env.apb_read(kRegStatus) & kStatusFatal;
  return v;
}

void clear_causes(Env& env) { env.apb_write(kRegIntStatus, kIntCauses); }

void start(Env& env) {
  env.set_group(kGroupPair, 0x3u << 1);
  env.opt.watchdog = 40000;
  env.power_on_reset();
  env.configure();
  env.apb_write(kRegLossTimeout, kLossWait);
  clear_causes(env);
}

void restart(Env& env) {
  env.core_reset_assert();
  env.run(40);
  env.core_reset_release();
  env.configure();
  env.apb_write(kRegLossTimeout, kLossWait);
  clear_causes(env);
}

// Expected rise of the ECC registers over one case
struct Expect {
  uint32_t corr = 0;
  uint32_t uncorr = 0;
  uint32_t log = 0;
  uint32_t causes = 0;
  std::array<uint32_t, 32> loss{};
};

void check_view(Env& env, const std::string& what, const View& base, const View& now, const Expect& want) {
  uint32_t corr = now.corr - base.corr;
  uint32_t uncorr = now.uncorr - base.uncorr;
  uint32_t causes = now.status & (kIntEccCauses | kIntLosses);
  std::string loss_text;
  for (int p = 0; p < kPorts; ++p) {
    uint32_t rise = now.loss[p] - base.loss[p];
    if (rise) loss_text += " " + std::to_string(p) + ":+" + std::to_string(rise);
  }
  std::printf("  %-44s CNT_ECC_CORR +%u, CNT_ECC_UNCORR +%u, ECC_LOG %s, INT_STATUS %s, STATUS.fatal %u, "
              "CNT_LOSS%s\n",
              what.c_str(), corr, uncorr, hex(now.log).c_str(), hex(now.status).c_str(), now.fatal ? 1u : 0u,
              loss_text.empty() ? " +0" : loss_text.c_str());
  env.expect(corr == want.corr, what + ": CNT_ECC_CORR rose by " + std::to_string(corr) + ", expected " +
                                    std::to_string(want.corr));
  env.expect(uncorr == want.uncorr, what + ": CNT_ECC_UNCORR rose by " + std::to_string(uncorr) + ", expected " +
                                        std::to_string(want.uncorr));
  if (want.log) env.expect(now.log == want.log, what + ": ECC_LOG reads " + hex(now.log) + ", expected " + hex(want.log));
  env.expect(causes == want.causes, what + ": INT_STATUS reads " + hex(now.status) + ", expected causes " +
                                        hex(want.causes));
  env.expect(now.fatal == 0, what + ": STATUS.fatal set");
  for (int p = 0; p < kPorts; ++p) {
    uint32_t rise = now.loss[p] - base.loss[p];
    env.expect(rise == want.loss[p], what + ": port " + std::to_string(p) + " CNT_LOSS rose by " +
                                         std::to_string(rise) + ", expected " + std::to_string(want.loss[p]));
  }
}

bool is_sc_start(const std::vector<uint64_t>& starts, uint64_t cycle) {
  return std::find(starts.begin(), starts.end(), cycle) != starts.end();
}

// Hooks of one case, dropped on every way out of it
struct Hooks {
  Env& env;
  Backdoor& backdoor;
  ~Hooks() {
    env.sc_hook = nullptr;
    backdoor.cycle_hook = nullptr;
  }
};

// Runs until the condition holds, one edge at a time
bool wait_for(Env& env, const std::function<bool()>& done, uint64_t limit) {
  uint64_t end = env.cycle() + limit;
  while (!done()) {
    if (env.cycle() >= end) return false;
    env.run(1);
  }
  return true;
}

// Phase of a coming cycle on the unstretched grid
int phase_of(const Env& env, uint64_t cycle) {
  return static_cast<int>((cycle - env.last_sc_cycle()) % kSc);
}

// Later traffic through every port, all of it delivered
void later_traffic(Env& env, int slots) {
  for (int slot = 0; slot < slots; ++slot) {
    for (int i = 0; i < kPorts; ++i) {
      if (env.uniform() < 0.35) env.send(env.new_cell(i, env.randint(0, 7), false, env.randint(0, kPorts - 1)));
    }
    if (slot % 6 == 0) env.send(env.new_cell(env.randint(0, kPorts - 1), env.randint(0, 7), true, kGroupPair));
    env.run(kSlot);
  }
  env.drain(100000);
}

// ----------------------------------------------------------------------------
// Middle-buffer copies as the SC records show them
// ----------------------------------------------------------------------------
// A grant in the record of SC k reads its VOQ head in SC k, before the copies
// of that record are linked, so a copy is behind the head when its VOQ still
// holds a copy after the grants of its own record. Every copy writes its
// entry in phase 5 of the SC of its record.
struct MidCopy {
  uint64_t cycle = 0;
  int mid = 0;
  int input = 0;
  int output = 0;
  int cls = 0;
  int seq = 0;
  bool behind = false;
};

struct MidCopies {
  std::vector<std::deque<int>> voq = std::vector<std::deque<int>>(static_cast<size_t>(kPorts * kQueues));
  std::vector<MidCopy> copies;
  std::vector<uint64_t> starts;
  int armed = -1;
  int hit = -1;  // first copy behind a head in the armed buffer since the arm
  std::function<void(const MidCopy&)> on_hit;

  std::deque<int>& at(int mid, int cls, int output) {
    return voq[static_cast<size_t>(mid * kQueues + cls * kPorts + output)];
  }

  void arm(int mid) {
    armed = mid;
    hit = -1;
  }

  void on_sc(const ScRecord& rec) {
    starts.push_back(rec.cycle);
    for (int m = 0; m < kPorts; ++m) {
      if (!((rec.gnt_valid >> m) & 1u)) continue;
      auto& queue = at(m, rec.gnt_class[m], rec.gnt_output[m]);
      if (!queue.empty()) queue.pop_front();
    }
    for (int m = 0; m < kPorts; ++m) {
      if (!((rec.cp_valid >> m) & 1u)) continue;
      MidCopy c;
      c.cycle = rec.cycle;
      c.mid = m;
      c.input = rec.cp_input[m];
      c.output = rec.cp_output[m];
      c.cls = rec.cp_class[m];
      c.seq = rec.cp_seq[m];
      auto& queue = at(m, c.cls, c.output);
      c.behind = !queue.empty();
      int index = static_cast<int>(copies.size());
      copies.push_back(c);
      queue.push_back(index);
      if (m == armed && c.behind && hit < 0) {
        hit = index;
        armed = -1;
        if (on_hit) on_hit(c);
      }
    }
  }

  void clear() {
    for (auto& q : voq) q.clear();
    copies.clear();
    starts.clear();
    armed = -1;
    hit = -1;
  }
};

// Entry written for a copy, from the entry-RAM trace of its buffer
const ListAccess* entry_write(const Backdoor& backdoor, const MidCopy& copy) {
  for (const ListAccess& a : backdoor.accesses(List::kMidEntry, copy.mid)) {
    if (a.write && a.cycle >= copy.cycle && a.cycle < copy.cycle + kSc) return &a;
  }
  return nullptr;
}

int lowest_bit(uint64_t v) { return __builtin_ctzll(v); }

int popcount64(uint64_t v) { return __builtin_popcountll(v); }

// Two bits of one aligned byte fall into one (72,64) lane of a cell word, so
// the pair is uncorrectable
std::vector<int> lane_pair(Env& env) {
  const int byte = env.randint(0, kWordBits / 8 - 1);
  const int first = env.randint(0, 7);
  const int second = (first + env.randint(1, 7)) % 8;
  return {8 * byte + first, 8 * byte + second};
}

// Cycles from a send at an idle port to the enqueue report of its cell
bool report_lag(Env& env, int input, int output, uint64_t* lag) {
  const uint64_t sent_at = env.cycle();
  Cell* probe = env.new_cell(input, kPrioHigh, false, output);
  env.send(probe);
  if (!wait_for(env, [&] { return probe->sel_cycle != 0; }, 400)) return false;
  *lag = probe->sel_cycle - sent_at;
  env.drain(20000);
  return true;
}

// Sends cells from every input to the outputs in turn, all at once
void burst(Env& env, const std::vector<int>& outputs, int rounds, int prio) {
  for (int r = 0; r < rounds; ++r) {
    for (int i = 0; i < kPorts; ++i) {
      env.send(env.new_cell(i, prio, false, outputs[static_cast<size_t>(r) % outputs.size()]));
    }
  }
}

// ----------------------------------------------------------------------------
// Input buffer: uncorrectable descriptor, corrected fanout copy
// ----------------------------------------------------------------------------
// The switch model does not follow a cell lost with its descriptor, so its
// comparison is off from here on. Decisions are still compared with the
// selector model.
void input_copy_corr(Env& env, Backdoor& backdoor) {
  Hooks hooks{env, backdoor};
  const int port = env.randint(0, kPorts - 1);
  const uint32_t source = kEccTargetInput + static_cast<uint32_t>(port);
  const int code_bit = env.randint(0, std::min(8, kFanoutCodeW) - 1);
  const int prio = env.randint(0, 7);
  std::string what = "input buffer " + std::to_string(port);
  env.opt.check_model = false;

  // Position of the copy's code bit in the RAM word. Two cells of one
  // fanout store the same word, so an injection into the copy of the first
  // is the only difference. The copy is not checked while its descriptor is
  // good, so no event follows.
  clear_causes(env);
  View base = view(env);
  backdoor.trace(List::kInputDesc, port, true);
  env.apb_write(kRegEccInject, ecc_inject(source, kArraySecond, 1u << code_bit));
  for (int k = 0; k < 2; ++k) env.send(env.new_cell(port, prio, true, kGroupPair));
  env.drain(20000);
  std::vector<ListAccess> writes;
  for (const ListAccess& a : backdoor.accesses(List::kInputDesc, port)) {
    if (a.write) writes.push_back(a);
  }
  backdoor.trace(List::kInputDesc, port, false);
  uint64_t diff = writes.size() == 2 ? writes[0].data ^ writes[1].data : 0;
  env.expect(popcount64(diff) == 1, what + ": calibration writes " + std::to_string(writes.size()) +
                                        " descriptors differing in " + std::to_string(popcount64(diff)) +
                                        " bits, expected 2 differing in the injected bit");
  if (popcount64(diff) != 1) return;
  const int bit = lowest_bit(diff);
  check_view(env, what + " copy alone, code bit " + std::to_string(code_bit), base, view(env), Expect{});

  // The case: ECC_INJECT destroys the descriptor, the backdoor flips the
  // copy's bit in the same entry
  clear_causes(env);
  base = view(env);
  struct Ret {
    uint64_t cycle;
    uint32_t cls;
    uint32_t fanout;
  };
  std::vector<Ret> returned;
  Probe ret_valid = backdoor.probe(Store::kInput, port, "ret_valid");
  Probe ret_class = backdoor.probe(Store::kInput, port, "ret_class");
  Probe ret_fanout = backdoor.probe(Store::kInput, port, "ret_fanout");
  backdoor.cycle_hook = [&](uint64_t cycle) {
    if (ret_valid.read()) returned.push_back({cycle, ret_class.read(), ret_fanout.read()});
  };
  env.apb_write(kRegEccInject, ecc_inject(source, kArrayDesc, kPatternDouble));
  ListFlip* flip = backdoor.arm_list(List::kInputDesc, port, {bit});
  Cell* lost = env.new_cell(port, prio, true, kGroupPair);
  env.send(lost);
  bool read = flip && wait_for(env, [&] { return flip->reads > 0; }, 4000);
  env.run(400);
  backdoor.cycle_hook = nullptr;
  std::printf("  %s: copy bit %d (code bit %d), entry %d read %d times, cell %d/%u %s, returned", what.c_str(),
              bit, code_bit, flip ? flip->entry : -1, flip ? flip->reads : 0, lost->input, lost->serial,
              lost->delivered ? "delivered" : "not delivered");
  for (const Ret& r : returned) std::printf(" class %u fanout %s", r.cls, hex(r.fanout).c_str());
  std::printf("\n");
  env.expect(read && flip->reads == 1, what + ": the destroyed entry was read " +
                                           std::to_string(flip ? flip->reads : 0) + " times, expected once");
  env.expect(lost->state == CellState::kAdmitted && lost->delivered == 0,
             what + ": the cell with the destroyed descriptor sent copies " + hex(lost->delivered));
  env.expect(returned.size() == 1, what + ": " + std::to_string(returned.size()) +
                                       " returned counts, expected one from the corrected copy");
  if (returned.size() == 1) {
    env.expect(returned[0].fanout == lost->pruned && returned[0].cls == static_cast<uint32_t>(lost->cls),
               what + ": returned class " + std::to_string(returned[0].cls) + " fanout " +
                   hex(returned[0].fanout) + ", expected class " + std::to_string(lost->cls) + " fanout " +
                   hex(lost->pruned));
  }
  Expect want;
  want.corr = 1;
  want.uncorr = 1;
  want.log = kEccLogValid | kEccLogUncorr | source;
  want.causes = kIntEccCorr | kIntEccUncorr;
  check_view(env, what + " descriptor and copy", base, view(env), want);
  env.write_off(lost);

  // Traffic goes on at every port
  clear_causes(env);
  base = view(env);
  later_traffic(env, 150);
  check_view(env, what + " later traffic", base, view(env), Expect{});
}

// ----------------------------------------------------------------------------
// Middle buffer: uncorrectable descriptor, corrected input copy
// ----------------------------------------------------------------------------
// Starts from a core reset, so every flow numbers its copies from 0 and the
// two flows of each input below stay in step. Copies of one input with one
// number store the same input copy in every middle buffer.
void mid_copy_corr(Env& env, Backdoor& backdoor) {
  Hooks hooks{env, backdoor};
  const int mid = env.randint(0, kPorts - 1);
  const uint32_t source = kEccTargetMid + static_cast<uint32_t>(mid);
  const int code_bit = env.randint(0, std::min(8, kInputCodeW) - 1);
  const int first = env.randint(0, kPorts - 1);
  const std::vector<int> outputs = {first, (first + env.randint(1, kPorts - 1)) % kPorts};
  std::string what = "middle buffer " + std::to_string(mid);

  MidCopies copies;
  env.sc_hook = [&](const ScRecord& rec) { copies.on_sc(rec); };
  for (int m = 0; m < kPorts; ++m) backdoor.trace(List::kMidEntry, m, true);

  // Position of the input copy's code bit, from the entry of the first copy
  // queued behind a head and an entry of the same input and number. Their
  // descriptors differ in the write stamp, so only the input copy, the top
  // kInputCodeW bits of the entry, is compared.
  clear_causes(env);
  View base = view(env);
  env.apb_write(kRegEccInject, ecc_inject(source, kArraySecond, 1u << code_bit));
  copies.arm(mid);
  burst(env, outputs, kRounds, kPrioHigh);
  env.drain(20000);
  int bit = -1;
  const ListAccess* injected = copies.hit >= 0 ? entry_write(backdoor, copies.copies[copies.hit]) : nullptr;
  const ListAccess* twin = nullptr;
  if (injected) {
    const MidCopy& x = copies.copies[copies.hit];
    for (size_t k = 0; k < copies.copies.size() && !twin; ++k) {
      const MidCopy& c = copies.copies[k];
      if (static_cast<int>(k) == copies.hit || c.input != x.input || c.seq != x.seq) continue;
      twin = entry_write(backdoor, c);
    }
  }
  const int width = backdoor.list_width(List::kMidEntry, mid);
  const uint64_t copy_bits = ((uint64_t{1} << kInputCodeW) - 1) << (width - kInputCodeW);
  uint64_t diff = injected && twin ? (injected->data ^ twin->data) & copy_bits : 0;
  env.expect(popcount64(diff) == 1, what + ": calibration found " + std::string(injected ? "" : "no ") +
                                        "injected entry and " + (twin ? "" : "no ") + "entry of the same input " +
                                        "and number, with input copies differing in " +
                                        std::to_string(popcount64(diff)) + " bits");
  if (popcount64(diff) != 1) return;
  bit = lowest_bit(diff);
  check_view(env, what + " input copy alone, code bit " + std::to_string(code_bit), base, view(env), Expect{});

  // The case: ECC_INJECT destroys the descriptor of the first copy queued
  // behind a head, and the backdoor flips the input copy's bit in the entry
  // that the copy writes in phase 5 of the same SC
  clear_causes(env);
  base = view(env);
  copies.clear();
  for (int m = 0; m < kPorts; ++m) backdoor.trace(List::kMidEntry, m, true);
  ListFlip* flip = nullptr;
  copies.on_hit = [&](const MidCopy&) { flip = backdoor.arm_list(List::kMidEntry, mid, {bit}); };
  struct Anon {
    uint64_t cycle;
    uint32_t input;
  };
  std::vector<Anon> tokens;
  Probe dl_valid = backdoor.probe(Store::kMiddle, mid, "dl_valid");
  Probe dl_anon = backdoor.probe(Store::kMiddle, mid, "dl_anon");
  Probe dl_input = backdoor.probe(Store::kMiddle, mid, "dl_input");
  bool in_token = false;
  backdoor.cycle_hook = [&](uint64_t cycle) {
    bool now = dl_valid.read() && dl_anon.read();
    if (now && !in_token) tokens.push_back({cycle, dl_input.read()});
    in_token = now;
  };
  env.apb_write(kRegEccInject, ecc_inject(source, kArrayDesc, kPatternDouble));
  copies.arm(mid);
  std::vector<Cell*> sent;
  for (int r = 0; r < kRounds; ++r) {
    for (int i = 0; i < kPorts; ++i) {
      Cell* c = env.new_cell(i, kPrioHigh, false, outputs[static_cast<size_t>(r) % 2]);
      env.send(c);
      sent.push_back(c);
    }
  }

  // The copy with the destroyed descriptor is skipped after the loss
  // timeout, which runs only while a later copy of its pair waits
  uint64_t end = env.cycle() + 20000;
  while (env.cycle() < end && env.outstanding() > 1) env.run(64);
  if (copies.hit >= 0) {
    const MidCopy& x = copies.copies[copies.hit];
    Cell* next = env.new_cell(x.input, kPrioHigh, false, x.output);
    env.send(next);
    sent.push_back(next);
    end = env.cycle() + 20000;
    while (env.cycle() < end && env.outstanding() > 1) env.run(64);
  }
  env.run(400);
  backdoor.cycle_hook = nullptr;
  copies.on_hit = nullptr;
  env.sc_hook = nullptr;

  const MidCopy* hit = copies.hit >= 0 ? &copies.copies[copies.hit] : nullptr;
  const ListAccess* written = hit ? entry_write(backdoor, *hit) : nullptr;
  std::printf("  %s: input copy bit %d (code bit %d), copy %s, entry %d read %d times, tokens", what.c_str(), bit,
              code_bit,
              hit ? ("in " + std::to_string(hit->input) + " out " + std::to_string(hit->output) + " seq " +
                     std::to_string(hit->seq))
                        .c_str()
                  : "none",
              flip ? flip->entry : -1, flip ? flip->reads : 0);
  for (const Anon& t : tokens) std::printf(" input %u", t.input);
  std::printf("\n");
  env.expect(hit != nullptr, what + ": no copy was queued behind a head");
  env.expect(flip && written && flip->entry == written->addr,
             what + ": the backdoor flipped entry " + std::to_string(flip ? flip->entry : -1) +
                 ", not the entry of the copy with the destroyed descriptor");
  env.expect(flip && flip->reads == 1, what + ": the entry was read " + std::to_string(flip ? flip->reads : 0) +
                                           " times, expected once");
  env.expect(tokens.size() == 1 && hit && tokens[0].input == static_cast<uint32_t>(hit->input),
             what + ": " + std::to_string(tokens.size()) + " anonymous tokens, expected one naming input " +
                 std::to_string(hit ? hit->input : -1));

  // The one copy missing is the destroyed one
  Cell* short_cell = nullptr;
  int missing = 0;
  for (Cell* c : sent) {
    uint32_t m = c->state == CellState::kAdmitted ? c->pruned & ~c->delivered : 0u;
    if (!m) continue;
    ++missing;
    if (hit && c->input == hit->input && m == (1u << hit->output) && c->cls == hit->cls) short_cell = c;
  }
  env.expect(missing == 1 && short_cell, what + ": " + std::to_string(missing) +
                                             " cells short of a copy, expected the destroyed one alone");
  Expect want;
  want.corr = 1;
  want.uncorr = 1;
  want.log = kEccLogValid | kEccLogUncorr | source;
  want.causes = kIntEccCorr | kIntEccUncorr | kIntLossTimeout;
  if (hit) want.loss[hit->output] = 1;
  check_view(env, what + " descriptor and input copy", base, view(env), want);
  if (short_cell) env.write_off(short_cell);
  for (int m = 0; m < kPorts; ++m) backdoor.trace(List::kMidEntry, m, false);

  clear_causes(env);
  base = view(env);
  later_traffic(env, 150);
  check_view(env, what + " later traffic", base, view(env), Expect{});
}

// ----------------------------------------------------------------------------
// Input buffer: corrected descriptor and free-list entry in one cycle
// ----------------------------------------------------------------------------
// At rest the output stage offers cell A and the fetch stage holds B. The
// first cell takes A, which moves B and fetches the next ring entry, flipped
// here. The second cell is started so that the flipped entry moves to the
// output stage in phase 1 of the SC that unlinks the first cell, as its
// descriptor is checked. A move is seen as a new offered cell in the cycle
// after it, and the delay from a send to that move is taken from the first
// cell.
void input_same_cycle(Env& env, Backdoor& backdoor) {
  Hooks hooks{env, backdoor};
  const int port = env.randint(0, kPorts - 1);
  const uint32_t source = kEccTargetInput + static_cast<uint32_t>(port);
  const int code_bit = env.randint(0, std::min(8, kFanoutCodeW) - 1);
  std::string what = "input buffer " + std::to_string(port);
  later_traffic(env, env.randint(0, 40));

  // Next ring position, from the last two fetches
  const ListAccess* last[2] = {&backdoor.last_read(List::kInputRing0, port),
                               &backdoor.last_read(List::kInputRing1, port)};
  int latest = last[1]->cycle > last[0]->cycle ? 1 : 0;
  const ListAccess& other = *last[1 - latest];
  const int addr_latest = last[latest]->addr;
  bool ordered = last[0]->cycle && last[1]->cycle &&
                 (other.addr == addr_latest || (other.addr + 1) % kRingDepth == addr_latest);
  env.expect(ordered, what + ": ring fetches not in ring order, last at " + std::to_string(last[0]->addr) + " and " +
                          std::to_string(last[1]->addr));
  if (!ordered) return;
  const List ring = latest ? List::kInputRing0 : List::kInputRing1;
  const int addr = other.addr == addr_latest ? (addr_latest + 1) % kRingDepth : addr_latest;
  const uint32_t cell = static_cast<uint32_t>(backdoor.list_word(ring, port, addr)) & ((1u << kCellW) - 1u);
  const int ring_bit = env.randint(0, backdoor.list_width(ring, port) - 1);

  clear_causes(env);
  View base = view(env);
  env.apb_write(kRegEccInject, ecc_inject(source, kArrayDesc, 1u << code_bit));
  backdoor.trace(List::kInputDesc, port, true);
  std::vector<uint64_t> starts;
  env.sc_hook = [&](const ScRecord& rec) { starts.push_back(rec.cycle); };
  std::vector<std::pair<uint64_t, uint32_t>> offers;
  Probe offer = backdoor.probe(Store::kInput, port, "free_cell");
  uint32_t offered = offer.read();
  backdoor.cycle_hook = [&](uint64_t cycle) {
    uint32_t now = offer.read();
    if (now != offered) offers.push_back({cycle, now});
    offered = now;
  };
  ListFlip* flip = backdoor.flip_list(ring, port, addr, {ring_bit});
  auto move_after = [&](uint64_t cycle) -> const std::pair<uint64_t, uint32_t>* {
    for (const auto& o : offers) {
      if (o.first > cycle) return &o;
    }
    return nullptr;
  };

  // First cell, then the second timed from its enqueue report: the
  // descriptor is read in phase 0 two SCs after that report
  const uint64_t first_sent = env.cycle();
  Cell* first = env.new_cell(port, env.randint(0, 7), false, env.randint(0, kPorts - 1));
  env.send(first);
  bool reported = wait_for(env, [&] { return first->sel_cycle != 0; }, 400);
  const auto* first_move = move_after(first_sent);
  const uint64_t delay = first_move ? first_move->first - 1 - first_sent : 0;
  const uint64_t desc_read = env.last_sc_cycle() + 2 * kSc;
  bool in_time = reported && first_move && env.cycle() + delay < desc_read + 1;
  env.expect(in_time, what + ": the first cell was taken or reported too late to time the second");
  if (in_time) {
    env.run(desc_read + 1 - delay - env.cycle());
    env.send(env.new_cell(port, env.randint(0, 7), false, env.randint(0, kPorts - 1)));
  }
  env.run(4 * kSlot);
  env.send(env.new_cell(port, env.randint(0, 7), false, env.randint(0, kPorts - 1)));
  env.drain(20000);
  backdoor.cycle_hook = nullptr;
  env.sc_hook = nullptr;

  // The descriptor read of the first cell, and the move of the flipped
  // entry in the cycle after it
  int entry = -1;
  uint64_t read_cycle = 0;
  for (const ListAccess& a : backdoor.accesses(List::kInputDesc, port)) {
    if (a.write && entry < 0) entry = a.addr;
    if (!a.write && entry >= 0 && a.addr == entry && !read_cycle) read_cycle = a.cycle;
  }
  backdoor.trace(List::kInputDesc, port, false);
  // The ring read comes with the move of B, which shows in the next cycle
  const auto* moved = flip && flip->first_read_cycle ? move_after(flip->first_read_cycle + 1) : nullptr;
  const uint64_t move_cycle = moved ? moved->first - 1 : 0;
  std::printf("  %s: descriptor code bit %d, entry %d read in cycle %" PRIu64 " (phase %s), ring entry %d bit %d "
              "(cell %u) fetched in cycle %" PRIu64 ", moved in cycle %" PRIu64 " as cell %u, send to move %" PRIu64
              " cycles\n",
              what.c_str(), code_bit, entry, read_cycle, is_sc_start(starts, read_cycle) ? "0" : "not 0", addr,
              ring_bit, cell, flip ? flip->first_read_cycle : 0, move_cycle, moved ? moved->second : 0, delay);
  env.expect(read_cycle && is_sc_start(starts, read_cycle),
             what + ": the descriptor of the first cell was not read in phase 0");
  env.expect(flip && flip->reads == 1, what + ": the flipped ring entry was read " +
                                           std::to_string(flip ? flip->reads : 0) + " times, expected once");
  env.expect(moved && move_cycle == read_cycle + 1,
             what + ": the flipped free-list entry moved in cycle " + std::to_string(move_cycle) +
                 ", not in phase 1 of the unlink (cycle " + std::to_string(read_cycle + 1) + ")");
  env.expect(moved && moved->second == cell, what + ": the moved entry offers slot " +
                                                 std::to_string(moved ? moved->second : 0) +
                                                 ", expected the corrected slot " + std::to_string(cell));
  Expect want;
  want.corr = 2;
  want.log = kEccLogValid | source;
  want.causes = kIntEccCorr;
  check_view(env, what + " descriptor and free list", base, view(env), want);
}

// ----------------------------------------------------------------------------
// Middle buffer: corrected link and word 1 in one cycle
// ----------------------------------------------------------------------------
// Every input sends two cells to one output back to back. Their enqueue
// reports are 8 cycles apart, so with the first in phase 0 or 1 the two
// rounds are decided in consecutive SCs. Every middle buffer then takes one
// copy of each round, and the second is linked behind the first before the
// first can be delivered. The link and bank 1 of the first are read in phase
// 1 of its delivery and checked in phase 2.
void mid_same_cycle(Env& env, Backdoor& backdoor) {
  Hooks hooks{env, backdoor};
  const int mid = env.randint(0, kPorts - 1);
  const int output = env.randint(0, kPorts - 1);
  const uint32_t source = kEccTargetMid + static_cast<uint32_t>(mid);
  const int code_bit = env.randint(0, 7);
  const int word_bit = env.randint(0, kWordBits - 1);
  std::string what = "middle buffer " + std::to_string(mid);

  // Enqueue report of a cell after its first beat
  uint64_t sent_at = env.cycle();
  Cell* probe = env.new_cell(env.randint(0, kPorts - 1), kPrioHigh, false, output);
  env.send(probe);
  bool reported = wait_for(env, [&] { return probe->sel_cycle != 0; }, 400);
  env.expect(reported, what + ": no enqueue report of the timing cell");
  if (!reported) return;
  const uint64_t lag = probe->sel_cycle - sent_at;
  env.drain(20000);

  clear_causes(env);
  View base = view(env);
  env.apb_write(kRegEccInject, ecc_inject(source, kArrayLink, 1u << code_bit));
  backdoor.trace(List::kMidLink, mid, true);
  WordFlip* word = backdoor.arm(Store::kMiddle, mid, 1, {word_bit});
  if (!word) return;
  wait_for(env, [&] { return phase_of(env, env.cycle() + lag) <= 1; }, 2 * kSc);
  burst(env, {output}, 2, kPrioHigh);
  wait_for(env, [&] { return word->reads > 0; }, 4000);
  env.drain(20000);

  // The link written behind the first copy, and its read beside bank 1
  int link_entry = -1;
  uint64_t link_read = 0;
  int link_reads = 0;
  for (const ListAccess& a : backdoor.accesses(List::kMidLink, mid)) {
    if (a.write && link_entry < 0) link_entry = a.addr;
    if (!a.write && link_entry >= 0 && a.addr == link_entry && a.cycle > word->write_cycle) {
      if (!link_reads++) link_read = a.cycle;
    }
  }
  backdoor.trace(List::kMidLink, mid, false);
  std::printf("  %s: link code bit %d, word 1 bit %d, cell %d, link written at %d, bank 1 read in cycle %" PRIu64
              ", link read in cycle %" PRIu64 "\n",
              what.c_str(), code_bit, word_bit, word->entry, link_entry, word->first_read_cycle, link_read);
  env.expect(word->flipped && word->reads == 1,
             what + ": word 1 of the first copy was read " + std::to_string(word->reads) + " times, expected once");
  env.expect(link_entry >= 0 && link_entry == word->entry,
             what + ": the first link write went to entry " + std::to_string(link_entry) + ", not to cell " +
                 std::to_string(word->entry) + " of the first copy");
  env.expect(link_reads == 1 && link_read == word->first_read_cycle,
             what + ": the link of the first copy was read in cycle " + std::to_string(link_read) +
                 ", bank 1 in cycle " + std::to_string(word->first_read_cycle));
  Expect want;
  want.corr = 2;
  want.log = kEccLogValid | source;
  want.causes = kIntEccCorr;
  check_view(env, what + " link and word 1", base, view(env), want);
}

// ----------------------------------------------------------------------------
// Middle buffer: uncorrectable word 3 and descriptor in one cycle
// ----------------------------------------------------------------------------
// The burst of mid_same_cycle queues a second copy behind the first in every
// middle buffer. ECC_INJECT destroys the descriptor of the copy queued behind
// the head, and the backdoor word 3 of the head. Phase 3 of the head's
// delivery reads bank 3 and the entry of the next cell, and phase 4 checks
// both. The head leaves as a kill token, and the next copy as an anonymous
// token whose number is skipped after the loss timeout, which runs only while
// a later copy of its pair waits.
void mid_pair_uncorr(Env& env, Backdoor& backdoor) {
  Hooks hooks{env, backdoor};
  const int mid = env.randint(0, kPorts - 1);
  const int output = env.randint(0, kPorts - 1);
  const uint32_t source = kEccTargetMid + static_cast<uint32_t>(mid);
  const std::vector<int> word_bits = lane_pair(env);
  std::string what = "middle buffer " + std::to_string(mid);

  uint64_t lag = 0;
  bool timed = report_lag(env, env.randint(0, kPorts - 1), output, &lag);
  env.expect(timed, what + ": no enqueue report of the timing cell");
  if (!timed) return;

  clear_causes(env);
  View base = view(env);
  MidCopies copies;
  env.sc_hook = [&](const ScRecord& rec) { copies.on_sc(rec); };
  backdoor.trace(List::kMidEntry, mid, true);
  env.apb_write(kRegEccInject, ecc_inject(source, kArrayDesc, kPatternDouble));
  copies.arm(mid);
  WordFlip* word = backdoor.arm(Store::kMiddle, mid, kMidPairBank, word_bits);
  if (!word) return;
  wait_for(env, [&] { return phase_of(env, env.cycle() + lag) <= 1; }, 2 * kSc);
  std::vector<Cell*> sent;
  for (int r = 0; r < 2; ++r) {
    for (int i = 0; i < kPorts; ++i) {
      Cell* c = env.new_cell(i, kPrioHigh, false, output);
      env.send(c);
      sent.push_back(c);
    }
  }
  wait_for(env, [&] { return word->reads > 0; }, 4000);

  // Two copies stay short, and a later cell of the anonymous copy's input
  // lets the loss timer run
  uint64_t end = env.cycle() + 20000;
  while (env.cycle() < end && env.outstanding() > 2) env.run(64);
  if (copies.hit >= 0) {
    Cell* next = env.new_cell(copies.copies[copies.hit].input, kPrioHigh, false, output);
    env.send(next);
    sent.push_back(next);
    end = env.cycle() + 20000;
    while (env.cycle() < end && env.outstanding() > 2) env.run(64);
  }
  env.run(400);
  env.sc_hook = nullptr;

  // The head is the copy before the hit in the same VOQ of the buffer
  const MidCopy* hit = copies.hit >= 0 ? &copies.copies[copies.hit] : nullptr;
  const MidCopy* head = nullptr;
  for (int k = 0; hit && k < copies.hit; ++k) {
    const MidCopy& c = copies.copies[static_cast<size_t>(k)];
    if (c.mid == mid && c.output == hit->output && c.cls == hit->cls) head = &c;
  }
  const ListAccess* written = hit ? entry_write(backdoor, *hit) : nullptr;
  uint64_t entry_read = 0;
  int entry_reads = 0;
  for (const ListAccess& a : backdoor.accesses(List::kMidEntry, mid)) {
    if (written && !a.write && a.addr == written->addr && a.cycle > written->cycle) {
      if (!entry_reads++) entry_read = a.cycle;
    }
  }
  backdoor.trace(List::kMidEntry, mid, false);
  std::printf("  %s: word %d bits %d,%d of cell %d read in cycle %" PRIu64 ", descriptor of %s at entry %d "
              "read in cycle %" PRIu64 "\n",
              what.c_str(), kMidPairBank, word_bits[0], word_bits[1], word->entry, word->first_read_cycle,
              hit ? ("input " + std::to_string(hit->input) + " seq " + std::to_string(hit->seq)).c_str() : "none",
              written ? written->addr : -1, entry_read);
  env.expect(hit && head, what + ": no copy was queued behind a head");
  env.expect(word->flipped && word->reads == 1,
             what + ": word " + std::to_string(kMidPairBank) + " of the head was read " +
                 std::to_string(word->reads) + " times, expected once");
  env.expect(written != nullptr, what + ": no entry written for the copy behind the head");
  env.expect(entry_reads == 1 && entry_read == word->first_read_cycle,
             what + ": the entry of the next copy was read in cycle " + std::to_string(entry_read) + ", bank " +
                 std::to_string(kMidPairBank) + " of the head in cycle " + std::to_string(word->first_read_cycle));

  // The killed head and the anonymous copy are the only copies missing
  std::vector<int> short_inputs;
  std::vector<Cell*> short_cells;
  for (Cell* c : sent) {
    if (c->state == CellState::kAdmitted && (c->pruned & ~c->delivered) != 0) {
      short_inputs.push_back(c->input);
      short_cells.push_back(c);
    }
  }
  std::vector<int> want_inputs;
  if (head && hit) want_inputs = {head->input, hit->input};
  std::sort(short_inputs.begin(), short_inputs.end());
  std::sort(want_inputs.begin(), want_inputs.end());
  env.expect(!want_inputs.empty() && short_inputs == want_inputs,
             what + ": " + std::to_string(short_inputs.size()) +
                 " cells short of a copy, expected those of the head and of the copy behind it");
  Expect want;
  want.uncorr = 2;
  want.log = kEccLogValid | kEccLogUncorr | source;
  want.causes = kIntEccUncorr | kIntKill | kIntLossTimeout;
  want.loss[output] = 2;
  check_view(env, what + " word " + std::to_string(kMidPairBank) + " and descriptor", base, view(env), want);
  if (short_inputs == want_inputs) {
    for (Cell* c : short_cells) env.write_off(c);
  }
}

// ----------------------------------------------------------------------------
// Input buffer: uncorrectable word 1 and descriptor in one cycle
// ----------------------------------------------------------------------------
// Two cells of one input are decided in consecutive SCs. Word 1 of the first
// is read in phase 0 of its copy SC, the cycle in which the descriptor of the
// second is read for its unlink, and phase 1 checks both. The backdoor breaks
// the word as the first cell is stored, and the descriptor of the second as
// it is written, because an ECC_INJECT write cannot land between two
// descriptor writes 8 cycles apart. The RAM bits of two descriptor code bits
// are found first, each from a corrected ECC_INJECT flip that alone tells two
// cells of one fanout apart. The switch model does not follow a cell lost
// with its descriptor, so its comparison is off from here on.
void input_pair_uncorr(Env& env, Backdoor& backdoor) {
  Hooks hooks{env, backdoor};
  const int port = env.randint(0, kPorts - 1);
  const uint32_t source = kEccTargetInput + static_cast<uint32_t>(port);
  const int code_bits = std::min(8, kFanoutCodeW);
  const int code_first = env.randint(0, code_bits - 1);
  const int code_second = (code_first + env.randint(1, code_bits - 1)) % code_bits;
  const int prio = env.randint(0, 7);
  const int dest = env.randint(0, kPorts - 1);
  const std::vector<int> word_bits = lane_pair(env);
  std::string what = "input buffer " + std::to_string(port);
  env.opt.check_model = false;

  // Descriptor code bits in the RAM word
  clear_causes(env);
  View base = view(env);
  std::vector<int> desc_bits;
  for (int code_bit : {code_first, code_second}) {
    backdoor.trace(List::kInputDesc, port, true);
    env.apb_write(kRegEccInject, ecc_inject(source, kArrayDesc, 1u << code_bit));
    for (int k = 0; k < 2; ++k) env.send(env.new_cell(port, prio, false, dest));
    env.drain(20000);
    std::vector<ListAccess> writes;
    for (const ListAccess& a : backdoor.accesses(List::kInputDesc, port)) {
      if (a.write) writes.push_back(a);
    }
    uint64_t diff = writes.size() == 2 ? writes[0].data ^ writes[1].data : 0;
    env.expect(popcount64(diff) == 1, what + ": calibration of code bit " + std::to_string(code_bit) + " wrote " +
                                          std::to_string(writes.size()) + " descriptors differing in " +
                                          std::to_string(popcount64(diff)) + " bits, expected 2 differing in one");
    if (popcount64(diff) != 1) return;
    desc_bits.push_back(lowest_bit(diff));
  }
  backdoor.trace(List::kInputDesc, port, false);
  Expect calibration;
  calibration.corr = 2;
  calibration.log = kEccLogValid | source;
  calibration.causes = kIntEccCorr;
  check_view(env, what + " descriptor code bits " + std::to_string(code_first) + " and " +
                      std::to_string(code_second),
             base, view(env), calibration);

  uint64_t lag = 0;
  bool timed = report_lag(env, port, dest, &lag);
  env.expect(timed, what + ": no enqueue report of the timing cell");
  if (!timed) return;

  // The case
  clear_causes(env);
  base = view(env);
  std::vector<uint64_t> starts;
  env.sc_hook = [&](const ScRecord& rec) { starts.push_back(rec.cycle); };
  WordFlip* word = backdoor.arm(Store::kInput, port, kInputPairBank, word_bits);
  if (!word) return;
  backdoor.trace(List::kInputDesc, port, true);
  ListFlip* desc = nullptr;
  backdoor.cycle_hook = [&](uint64_t) {
    if (desc) return;
    for (const ListAccess& a : backdoor.accesses(List::kInputDesc, port)) {
      if (a.write) {
        desc = backdoor.arm_list(List::kInputDesc, port, desc_bits);
        break;
      }
    }
  };
  wait_for(env, [&] { return phase_of(env, env.cycle() + lag) <= 1; }, 2 * kSc);
  Cell* first = env.new_cell(port, prio, false, dest);
  Cell* second = env.new_cell(port, env.randint(0, 7), false, env.randint(0, kPorts - 1));
  env.send(first);
  env.send(second);
  wait_for(env, [&] { return word->reads > 0 && desc && desc->reads > 0; }, 4000);
  env.run(1000);
  backdoor.cycle_hook = nullptr;
  env.sc_hook = nullptr;
  backdoor.trace(List::kInputDesc, port, false);

  std::printf("  %s: word %d bits %d,%d of cell %d read in cycle %" PRIu64 ", descriptor bits %d,%d of entry %d "
              "read in cycle %" PRIu64 " (phase %s), cells %d/%u and %d/%u sent %s and %s\n",
              what.c_str(), kInputPairBank, word_bits[0], word_bits[1], word->entry, word->first_read_cycle,
              desc_bits[0], desc_bits[1], desc ? desc->entry : -1, desc ? desc->first_read_cycle : 0,
              desc && is_sc_start(starts, desc->first_read_cycle) ? "0" : "not 0", first->input, first->serial,
              second->input, second->serial, hex(first->delivered).c_str(), hex(second->delivered).c_str());
  env.expect(word->flipped && word->reads == 1, what + ": word " + std::to_string(kInputPairBank) +
                                                    " of the first cell was read " + std::to_string(word->reads) +
                                                    " times, expected once");
  env.expect(desc && desc->flipped && desc->reads == 1,
             what + ": the descriptor of the second cell was read " + std::to_string(desc ? desc->reads : 0) +
                 " times, expected once");
  env.expect(desc && is_sc_start(starts, desc->first_read_cycle),
             what + ": the descriptor of the second cell was not read in phase 0");
  env.expect(desc && desc->first_read_cycle == word->first_read_cycle,
             what + ": the descriptor of the second cell was read in cycle " +
                 std::to_string(desc ? desc->first_read_cycle : 0) + ", word " + std::to_string(kInputPairBank) +
                 " of the first in cycle " + std::to_string(word->first_read_cycle));
  env.expect(first->state == CellState::kAdmitted && first->delivered == 0,
             what + ": the cell with the broken word sent copies " + hex(first->delivered));
  env.expect(second->state == CellState::kAdmitted && second->delivered == 0,
             what + ": the cell with the destroyed descriptor sent copies " + hex(second->delivered));
  Expect want;
  want.uncorr = 2;
  want.log = kEccLogValid | kEccLogUncorr | source;
  want.causes = kIntEccUncorr | kIntKill;
  want.loss[dest] = 1;
  check_view(env, what + " word " + std::to_string(kInputPairBank) + " and descriptor", base, view(env), want);
  env.write_off(first);
  env.write_off(second);
}

// ----------------------------------------------------------------------------
// Middle buffers: errors of two sources in one cycle
// ----------------------------------------------------------------------------
// A broadcast cell into an idle switch puts one copy into every middle
// buffer, and all of them are granted in one SC, so every buffer reads bank b
// of its copy in the same cycle. The backdoor breaks that word in two
// buffers, with one or two bits each. Each source adds its own error to its
// counter, and ECC_LOG keeps an uncorrectable error over a corrected one and
// then the lower id (interface sections 9.3, 9.4 and 11). An uncorrectable
// word kills its copy, counted in CNT_LOSS of its output.
void mid_two_sources(Env& env, Backdoor& backdoor, int group, bool lo_uncorr, bool hi_uncorr) {
  Hooks hooks{env, backdoor};
  const int lo = env.randint(0, kPorts - 2);
  const int hi = env.randint(lo + 1, kPorts - 1);
  const int bank = env.randint(0, 3);
  const int input = env.randint(0, kPorts - 1);
  auto bits = [&env](bool uncorr) {
    return uncorr ? lane_pair(env) : std::vector<int>{env.randint(0, kWordBits - 1)};
  };
  const std::string what = std::string("middle buffers ") + std::to_string(lo) + (lo_uncorr ? " uncorr" : " corr") +
                           " and " + std::to_string(hi) + (hi_uncorr ? " uncorr" : " corr");

  clear_causes(env);
  View base = view(env);
  MidCopies copies;
  env.sc_hook = [&](const ScRecord& rec) { copies.on_sc(rec); };
  WordFlip* flip_lo = backdoor.arm(Store::kMiddle, lo, bank, bits(lo_uncorr));
  WordFlip* flip_hi = backdoor.arm(Store::kMiddle, hi, bank, bits(hi_uncorr));
  if (!flip_lo || !flip_hi) return;
  Cell* cell = env.new_cell(input, kPrioHigh, true, group);
  env.send(cell);
  wait_for(env, [&] { return flip_lo->reads > 0 && flip_hi->reads > 0; }, 4000);
  const uint64_t killed_count = (lo_uncorr ? 1u : 0u) + (hi_uncorr ? 1u : 0u);
  const uint64_t end = env.cycle() + 20000;
  while (env.cycle() < end && env.outstanding() > (killed_count ? 1u : 0u)) env.run(64);
  env.run(400);
  env.sc_hook = nullptr;

  int out_lo = -1;
  int out_hi = -1;
  for (const MidCopy& c : copies.copies) {
    if (c.input != input) continue;
    if (c.mid == lo) out_lo = c.output;
    if (c.mid == hi) out_hi = c.output;
  }
  std::printf("  %s: bank %d of the copies for outputs %d and %d read in cycles %" PRIu64 " and %" PRIu64 "\n",
              what.c_str(), bank, out_lo, out_hi, flip_lo->first_read_cycle, flip_hi->first_read_cycle);
  env.expect(out_lo >= 0 && out_hi >= 0, what + ": no copy of the broadcast cell in one of the buffers");
  env.expect(flip_lo->flipped && flip_lo->reads == 1 && flip_hi->flipped && flip_hi->reads == 1,
             what + ": the broken words were read " + std::to_string(flip_lo->reads) + " and " +
                 std::to_string(flip_hi->reads) + " times, expected once each");
  env.expect(flip_lo->first_read_cycle == flip_hi->first_read_cycle,
             what + ": the two words were read in cycles " + std::to_string(flip_lo->first_read_cycle) + " and " +
                 std::to_string(flip_hi->first_read_cycle) + ", not in one cycle");
  if (out_lo < 0 || out_hi < 0) return;

  Expect want;
  want.corr = (lo_uncorr ? 0u : 1u) + (hi_uncorr ? 0u : 1u);
  want.uncorr = static_cast<uint32_t>(killed_count);
  const int logged = (lo_uncorr || !hi_uncorr) ? lo : hi;
  want.log = kEccLogValid | (killed_count ? kEccLogUncorr : 0u) | (kEccTargetMid + static_cast<uint32_t>(logged));
  want.causes = (want.corr ? kIntEccCorr : 0u) | (killed_count ? kIntEccUncorr | kIntKill : 0u);
  uint32_t killed = 0;
  if (lo_uncorr) {
    ++want.loss[out_lo];
    killed |= 1u << out_lo;
  }
  if (hi_uncorr) {
    ++want.loss[out_hi];
    killed |= 1u << out_hi;
  }
  check_view(env, what, base, view(env), want);
  const uint32_t missing = cell->pruned & ~cell->delivered;
  env.expect(missing == killed, what + ": the broadcast cell is short of outputs " + hex(missing) + ", expected " +
                                    hex(killed));
  if (killed && missing == killed) env.write_off(cell);
}

}  // namespace

// ----------------------------------------------------------------------------
// Uncorrectable descriptor with a corrected second copy
// ----------------------------------------------------------------------------
void test_ecc_copy_corr(Env& env) {
  Backdoor backdoor(env);
  if (!backdoor.available()) {
    env.error("backdoor: " + backdoor.missing());
    return;
  }
  start(env);
  input_copy_corr(env, backdoor);
  env.final_checks();
  env.check_counters();

  // The middle buffer starts from a core reset, which also brings the switch
  // model back from the first SC after it
  env.opt.check_model = true;
  restart(env);
  mid_copy_corr(env, backdoor);
  env.final_checks();
  env.check_counters();
}

// ----------------------------------------------------------------------------
// Two errors checked by one buffer in one cycle
// ----------------------------------------------------------------------------
// Two corrected errors per buffer twice, then one uncorrectable pair in a
// middle and in an input buffer
void test_ecc_same_cycle(Env& env) {
  // The backdoor comes first, so that it sees the first ring fetches
  Backdoor backdoor(env);
  if (!backdoor.available()) {
    env.error("backdoor: " + backdoor.missing());
    return;
  }
  start(env);
  for (int round = 0; round < 2; ++round) {
    input_same_cycle(env, backdoor);
    mid_same_cycle(env, backdoor);
  }
  mid_pair_uncorr(env, backdoor);
  input_pair_uncorr(env, backdoor);
  clear_causes(env);
  View base = view(env);
  later_traffic(env, 200);
  check_view(env, "later traffic", base, view(env), Expect{});
  env.final_checks();
  env.check_counters();
}

}  // namespace tb

namespace tb {

// ----------------------------------------------------------------------------
// ECC errors of several sources in one cycle
// ----------------------------------------------------------------------------
void test_ecc_sources(Env& env) {
  constexpr int kGroupBroadcast = 4095;
  Backdoor backdoor(env);
  if (!backdoor.available()) {
    env.error("backdoor: " + backdoor.missing());
    return;
  }
  env.set_group(kGroupBroadcast, kAllPorts);
  start(env);
  mid_two_sources(env, backdoor, kGroupBroadcast, false, true);
  mid_two_sources(env, backdoor, kGroupBroadcast, false, false);
  mid_two_sources(env, backdoor, kGroupBroadcast, true, true);
  mid_two_sources(env, backdoor, kGroupBroadcast, true, false);
  clear_causes(env);
  View base = view(env);
  later_traffic(env, 100);
  check_view(env, "later traffic", base, view(env), Expect{});
  env.final_checks();
  env.check_counters();
}

}  // namespace tb
