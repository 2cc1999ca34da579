// ============================================================================
// jx_tb_test_words.cpp : ECC of every word of a stored cell
// ============================================================================

#include <array>
#include <cinttypes>
#include <string>
#include <vector>

#include "jx_tb_backdoor.h"
#include "jx_tb_env.h"

namespace tb {

namespace {

constexpr int kGroupAll = 4095;
constexpr int kRounds   = 2;
constexpr uint32_t kIntEccCauses = kIntEccCorr | kIntEccUncorr | kIntFatal;
constexpr uint32_t kIntLosses    = kIntKill | kIntLossTimeout | kIntLate;

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
const char* store_name(Store store) {
  switch (store) {
    case Store::kInput: return "input buffer";
    case Store::kMiddle: return "middle buffer";
    case Store::kOutput: return "output buffer";
  }
  return "";
}

struct View : EccView {
  std::array<uint32_t, 32> loss{};
};

View view(Env& env) {
  View v;
  static_cast<EccView&>(v) = ecc_view(env);
  v.loss = read_loss(env);
  return v;
}

// Bits of one flip. Two bits of one aligned byte always fall into one
// (72,64) lane, in its data or in its check bits, so the pair is
// uncorrectable.
std::vector<int> pick_bits(Env& env, bool two) {
  int byte = env.randint(0, kWordBits / 8 - 1);
  int first = env.randint(0, 7);
  if (!two) return {8 * byte + first};
  int second = (first + env.randint(1, 7)) % 8;
  return {8 * byte + first, 8 * byte + second};
}

std::string bits_text(const std::vector<int>& bits) {
  std::string text;
  for (int bit : bits) text += (text.empty() ? "" : ",") + std::to_string(bit);
  return text;
}

// Copy written into a middle buffer, as the SC record shows it
struct MidCopy {
  uint64_t cycle;
  int mid;
  int input;
  int output;
};

void start(Env& env) {
  env.set_group(kGroupAll, kAllPorts);
  env.opt.watchdog = 40000;
  env.power_on_reset();
  env.configure();

  // A killed copy must leave without the loss timer
  env.apb_write(kRegLossTimeout, 0xFFFF);
  env.apb_write(kRegIntStatus, kIntCauses);
}

Cell* send_cell(Env& env, std::vector<Cell*>& sent, int input, bool broadcast, int dest) {
  Cell* cell = env.new_cell(input, env.randint(0, 7), broadcast, broadcast ? kGroupAll : dest);
  env.send(cell);
  sent.push_back(cell);
  return cell;
}

// ----------------------------------------------------------------------------
// One case
// ----------------------------------------------------------------------------
// Flips of one case, by word
struct Flip {
  int word;
  bool two;
};

// Light: one cell passes the empty switch, so the armed banks hold no other
// cell. A middle-buffer case sends a broadcast cell, which puts one copy into
// every middle buffer. Loaded: one bank is armed under mixed traffic and
// takes whichever word is written next.
void word_case(Env& env, Backdoor& backdoor, Store store, const std::vector<Flip>& wanted, bool loaded, int round) {
  const int unit = env.randint(0, kPorts - 1);
  const uint32_t source = Backdoor::source(store, unit);
  bool two = false;
  std::string what = std::string(loaded ? "loaded " : "") + store_name(store) + " " + std::to_string(unit);
  std::vector<std::vector<int>> bits;
  for (const Flip& f : wanted) {
    bits.push_back(pick_bits(env, f.two));
    two = two || f.two;
    what += " word " + std::to_string(f.word) + " bits " + bits_text(bits.back());
  }

  std::vector<MidCopy> copies;
  env.sc_hook = [&](const ScRecord& rec) {
    for (int m = 0; m < kPorts; ++m) {
      if ((rec.cp_valid >> m) & 1u) copies.push_back({rec.cycle, m, rec.cp_input[m], rec.cp_output[m]});
    }
  };
  env.apb_write(kRegIntStatus, kIntCauses);
  View base = view(env);
  uint64_t bad_before = env.bad_frames;
  env.bad_word[unit] = -2;
  std::vector<Cell*> sent;
  std::vector<WordFlip*> flips;
  auto arm = [&] {
    for (size_t k = 0; k < wanted.size(); ++k) {
      WordFlip* flip = backdoor.arm(store, unit, wanted[k].word, bits[k]);
      if (flip) flips.push_back(flip);
    }
    if (flips.size() == wanted.size() && two && store == Store::kOutput) env.expect_bad_cell(unit);
    return flips.size() == wanted.size();
  };

  // Traffic through the store
  if (!loaded) {
    int input = store == Store::kInput ? unit : env.randint(0, kPorts - 1);
    bool broadcast = store == Store::kMiddle || (store == Store::kInput ? round % 2 == 0 : round % 2 == 1);
    int dest = store == Store::kOutput ? unit : env.randint(0, kPorts - 1);
    if (!arm()) return;
    send_cell(env, sent, input, broadcast, dest);
  } else {
    for (int slot = 0; slot < 48; ++slot) {
      if (slot == 8 && !arm()) return;
      for (int i = 0; i < kPorts; ++i) {
        double load = store == Store::kInput && i == unit ? 0.7 : 0.35;
        if (env.uniform() >= load) continue;
        bool broadcast = env.uniform() < 0.15;
        int dest = store == Store::kOutput && env.uniform() < 0.3 ? unit : env.randint(0, kPorts - 1);
        send_cell(env, sent, i, broadcast, dest);
      }
      env.run(kSlot);
    }
  }

  // Every copy leaves except those killed, which stay open
  auto all_read = [&] {
    for (const WordFlip* f : flips) {
      if (f->reads == 0) return false;
    }
    return true;
  };
  const uint64_t open = two && store != Store::kOutput ? 1 : 0;
  uint64_t end = env.cycle() + 20000;
  while (env.cycle() < end && !(env.outstanding() <= open && all_read())) env.run(16);
  env.run(400);
  env.sc_hook = nullptr;

  // Copies killed as the store's rules give them: an input-buffer word
  // poisons its cell, and a middle-buffer word kills the copy of that buffer
  Cell* hit = nullptr;
  uint32_t killed = 0;
  if (two && store == Store::kInput) {
    for (Cell* c : sent) {
      if (c->state == CellState::kAdmitted && c->delivered != c->pruned && !hit) hit = c;
    }
    if (hit) killed = hit->pruned;
    env.expect(hit && hit->input == unit, what + ": no cell of the input lost its copies");
  }
  if (two && store == Store::kMiddle) {
    const MidCopy* copy = nullptr;
    for (const MidCopy& c : copies) {
      if (c.mid == unit && c.cycle <= flips.front()->write_cycle) copy = &c;
    }
    for (Cell* c : sent) {
      if (copy && c->input == copy->input && c->state == CellState::kAdmitted && c->delivered != c->pruned) hit = c;
    }
    if (copy) killed = 1u << copy->output;
    env.expect(copy != nullptr, what + ": no copy written into the middle buffer");
    env.expect(hit != nullptr, what + ": no cell of input " + std::to_string(copy ? copy->input : -1) +
                                   " lost a copy");
  }

  // Every flip reached its word once the word was stored, and every read of
  // it counts. A loaded input buffer may read a multicast cell once per
  // decision.
  View now = view(env);
  uint32_t corr = now.corr - base.corr;
  uint32_t uncorr = now.uncorr - base.uncorr;
  uint32_t want_corr = 0;
  uint32_t want_uncorr = 0;
  std::string reads_text;
  bool once = store != Store::kInput || !loaded;
  for (size_t k = 0; k < flips.size(); ++k) {
    const WordFlip* f = flips[k];
    env.expect(f->flipped, what + ": bank " + std::to_string(f->bank) + " was never written");
    env.expect(once ? f->reads == 1 : f->reads >= 1, what + ": the flipped entry of bank " +
                                                         std::to_string(f->bank) + " was read " +
                                                         std::to_string(f->reads) + " times");
    (wanted[k].two ? want_uncorr : want_corr) += static_cast<uint32_t>(f->reads);
    reads_text += (k ? "/" : "") + std::to_string(f->entry) + ":" + std::to_string(f->reads);
  }
  std::printf("  %-60s entry:reads %s, cells %zu, killed %s, CNT_ECC_CORR +%u, CNT_ECC_UNCORR +%u, "
              "ECC_LOG %s, INT_STATUS %s\n",
              what.c_str(), reads_text.c_str(), sent.size(), hex(killed).c_str(), corr, uncorr,
              hex(now.log).c_str(), hex(now.status).c_str());
  env.expect(corr == want_corr, what + ": CNT_ECC_CORR rose by " + std::to_string(corr) + ", expected " +
                                    std::to_string(want_corr));
  env.expect(uncorr == want_uncorr, what + ": CNT_ECC_UNCORR rose by " + std::to_string(uncorr) +
                                        ", expected " + std::to_string(want_uncorr));

  // The log keeps the last event, so its kind is checked for one flip alone
  const uint32_t log = kEccLogValid | (two ? kEccLogUncorr : 0u) | source;
  if (wanted.size() == 1) {
    env.expect(now.log == log, what + ": ECC_LOG reads " + hex(now.log) + ", expected " + hex(log));
  } else {
    env.expect((now.log & (kEccLogValid | kEccLogFatal | kEccLogSource)) == (kEccLogValid | source),
               what + ": ECC_LOG reads " + hex(now.log) + ", expected an event of source " + hex(source));
  }

  // Causes and loss counts
  uint32_t causes = (want_corr ? kIntEccCorr : 0u) | (want_uncorr ? kIntEccUncorr : 0u) | (killed ? kIntKill : 0u);
  env.expect((now.status & (kIntEccCauses | kIntLosses)) == causes,
             what + ": INT_STATUS reads " + hex(now.status) + ", expected causes " + hex(causes));
  for (int p = 0; p < kPorts; ++p) {
    uint32_t counted = now.loss[p] - base.loss[p];
    uint32_t lost = (killed >> p) & 1u;
    env.expect(counted == lost, what + ": port " + std::to_string(p) + " CNT_LOSS rose by " +
                                    std::to_string(counted) + ", copies killed " + std::to_string(lost));
  }
  for (Cell* c : sent) {
    if (c->state != CellState::kAdmitted) continue;
    uint32_t expected = c == hit ? c->pruned & ~killed : c->pruned;
    env.expect(c->delivered == expected, what + ": cell " + std::to_string(c->input) + "/" +
                                             std::to_string(c->serial) + " delivered " + hex(c->delivered) +
                                             ", expected " + hex(expected));
    if (c == hit && c->delivered == expected) env.write_off(c);
  }

  // An uncorrectable output-buffer word leaves with tuser, and its frame
  // differs from the image in that word at most
  if (store == Store::kOutput) {
    uint64_t bad = env.bad_frames - bad_before;
    env.expect(bad == (two ? 1u : 0u), what + ": " + std::to_string(bad) + " frames with tuser");
    int differs = env.bad_word[unit];
    bool known = differs == -1;
    for (const Flip& f : wanted) known = known || (f.two && f.word == differs);
    env.expect(!two || known, what + ": the bad frame differs in word " + std::to_string(differs));
  }

  // The next cell of the input takes the same outputs without delay
  if (hit) {
    env.apb_write(kRegIntStatus, kIntCauses);
    send_cell(env, sent, hit->input, hit->mcast, hit->dest);
    env.drain(3000);
  }
}

void word_test(Env& env, bool two) {
  start(env);
  Backdoor backdoor(env);
  if (!backdoor.available()) {
    env.error("backdoor: " + backdoor.missing());
    return;
  }
  const Store stores[] = {Store::kInput, Store::kMiddle, Store::kOutput};
  for (int round = 0; round < kRounds; ++round) {
    for (Store store : stores) {
      for (int word = 0; word < 4; ++word) word_case(env, backdoor, store, {{word, two}}, false, round);
    }
  }
  for (Store store : stores) {
    for (int word = 0; word < 4; ++word) word_case(env, backdoor, store, {{word, two}}, true, 0);
  }

  // Two words of one cell, the later one corrected. Each word gives its own
  // event, and a corrected word read after an uncorrectable one leaves the
  // cell as the uncorrectable word made it.
  for (Store store : stores) {
    int first = env.randint(0, 2);
    int second = env.randint(first + 1, 3);
    word_case(env, backdoor, store, {{first, two}, {second, false}}, false, 0);
  }

  // Traffic goes on through every store
  env.apb_write(kRegIntStatus, kIntCauses);
  View base = view(env);
  for (int slot = 0; slot < 400; ++slot) {
    for (int i = 0; i < kPorts; ++i) {
      if (env.uniform() < 0.3) env.send(env.new_cell(i, env.randint(0, 7), false, env.randint(0, kPorts - 1)));
    }
    if (slot % 8 == 0) env.send(env.new_cell(env.randint(0, kPorts - 1), env.randint(0, 7), true, kGroupAll));
    env.run(kSlot);
  }
  env.drain(100000);
  View now = view(env);
  env.expect((now.status & (kIntEccCauses | kIntLosses)) == 0 && now.corr == base.corr && now.uncorr == base.uncorr,
             "traffic after the cases raised INT_STATUS " + hex(now.status) + ", ECC_LOG " + hex(now.log));
  env.final_checks();
  env.check_counters();
}

}  // namespace

// ----------------------------------------------------------------------------
// Single-bit and two-bit errors in each word of each cell store
// ----------------------------------------------------------------------------
void test_word_ecc_single(Env& env) { word_test(env, false); }

void test_word_ecc_double(Env& env) { word_test(env, true); }

}  // namespace tb
