// ============================================================================
// jx_tb_test_lists.cpp : list-array ECC and refused injection tests
// ============================================================================

#include <cinttypes>
#include <functional>
#include <string>
#include <vector>

#include "jx_tb_env.h"

namespace tb {

namespace {

constexpr int kGroupAll       = 4095;
constexpr int kGroupCorrected = 30;
constexpr int kPrioHigh       = 7;
constexpr uint32_t kIntEccAny = kIntEccCorr | kIntEccUncorr | kIntFatal;
constexpr uint32_t kIntLosses = kIntKill | kIntLossTimeout | kIntLate;

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
void print_view(const std::string& what, const EccView& now, const EccView& base) {
  std::printf("  %-36s CNT_ECC_CORR +%u, CNT_ECC_UNCORR +%u, ECC_LOG %s, INT_STATUS %s\n", what.c_str(),
              now.corr - base.corr, now.uncorr - base.uncorr, hex(now.log).c_str(), hex(now.status).c_str());
}

void start(Env& env) {
  env.power_on_reset();
  env.configure();
  env.apb_write(kRegIntStatus, kIntCauses);
  env.apb_write(kRegIntEnable, kIntFatal);
}

// Arms one array, false when the write is refused
bool arm(Env& env, uint32_t target, uint32_t array, uint32_t pattern, const std::string& what) {
  bool err = false;
  env.apb_write(kRegEccInject, ecc_inject(target, array, pattern), &err);
  if (err) env.error(what + ": ECC_INJECT of array " + std::to_string(array) + " toward target " + hex(target) +
                     " refused with PSLVERR");
  return !err;
}

void run_slots(Env& env, int slots, const std::function<void(int)>& each) {
  for (int s = 0; s < slots; ++s) {
    each(s);
    env.run(kSlot);
  }
}

// Unicast cells of random priority on every input to every output but one,
// about load cells per output and slot
void background(Env& env, double load, int except_output) {
  for (int i = 0; i < kPorts; ++i) {
    if (env.uniform() >= load) continue;
    int dest = env.randint(0, kPorts - 1);
    if (dest == except_output) continue;
    env.send(env.new_cell(i, env.randint(0, 7), false, dest));
  }
}

// One cell to the output from rotating inputs every slot in which the draw
// passes
void to_output(Env& env, int output, int cells, double per_slot) {
  int sent = 0;
  for (int s = 0; sent < cells; ++s) {
    if (env.uniform() < per_slot) {
      env.send(env.new_cell((output + 1 + sent) % kPorts, env.randint(0, 7), false, output));
      ++sent;
    }
    env.run(kSlot);
  }
}

void stall_output(Env& env, int output) {
  env.hold_returns[output] = true;
  env.load_credits(output, 0, 0);
}

void release_output(Env& env, int output) {
  env.load_credits(output, env.opt.credit_load, env.opt.credit_load);
  env.hold_returns[output] = false;
}

// Runs until the irq pin rises, one clk cycle at a time
bool wait_irq(Env& env, uint64_t cycles) {
  for (uint64_t k = 0; k < cycles; ++k) {
    if (env.irq()) return true;
    env.run(1);
  }
  return env.irq();
}

// A corrected event of the source alone since the base view
void expect_corrected(Env& env, uint32_t source, const EccView& base, const std::string& what) {
  EccView now = ecc_view(env);
  print_view(what, now, base);
  env.expect(now.corr - base.corr >= 1, what + ": CNT_ECC_CORR did not rise");
  env.expect(now.uncorr == base.uncorr, what + ": counted as uncorrectable");
  env.expect(now.log == (kEccLogValid | source),
             what + ": ECC_LOG reads " + hex(now.log) + ", expected " + hex(kEccLogValid | source));
  env.expect((now.status & kIntEccCorr) != 0, what + ": INT_STATUS bit 0 not set");
  env.expect((now.status & (kIntEccUncorr | kIntFatal | kIntLosses)) == 0,
             what + ": INT_STATUS " + hex(now.status) + " shows an uncorrectable error or a loss");
  env.expect(!env.irq(), what + ": irq high without a fatal event");
  env.apb_write(kRegIntStatus, kIntCauses);
}

// No ECC event since the base view
void expect_quiet(Env& env, const EccView& base, const std::string& what) {
  EccView now = ecc_view(env);
  print_view(what, now, base);
  env.expect(now.corr == base.corr && now.uncorr == base.uncorr && (now.status & kIntEccAny) == 0,
             what + ": an ECC event was reported before the entry was read");
}

// The fatal event of the source, with irq enabled for bit 2 alone. The log
// and the causes are read once the pin has risen.
uint32_t expect_fatal(Env& env, uint32_t source, const EccView& base, bool fired, const std::string& what) {
  env.run(8);
  EccView now = ecc_view(env);
  print_view(what, now, base);
  const uint32_t log_fatal = kEccLogValid | kEccLogUncorr | kEccLogFatal | source;
  env.expect(fired, what + ": irq did not rise");
  env.expect(now.log == log_fatal, what + ": ECC_LOG reads " + hex(now.log) + ", expected " + hex(log_fatal));
  env.expect((now.status & (kIntEccUncorr | kIntFatal)) == (kIntEccUncorr | kIntFatal),
             what + ": INT_STATUS " + hex(now.status) + ", expected bits 1 and 2");
  env.expect((now.status & (kIntEccCorr | kIntLosses)) == 0,
             what + ": INT_STATUS " + hex(now.status) + " shows a corrected error or a loss");
  env.expect(now.uncorr - base.uncorr >= 1, what + ": CNT_ECC_UNCORR did not rise");
  env.expect(env.irq(), what + ": irq low with INT_STATUS bit 2 set and enabled");
  return log_fatal;
}

// Until the core reset the registers answer, the log and the causes stay,
// and a write of 1 clears the causes and the pin
void after_fatal(Env& env, uint32_t log_fatal, const std::string& what) {
  bool err = false;
  uint32_t id = env.apb_read(kRegId, &err);
  env.expect(!err && id == kIdBase + kPorts, what + ": ID reads " + hex(id) + " after the fatal event");
  env.run(2000);
  uint32_t log = env.apb_read(kRegEccLog, &err);
  env.expect(!err && log == log_fatal, what + ": ECC_LOG reads " + hex(log) + " 2,000 cycles later");
  uint32_t status = env.apb_read(kRegIntStatus, &err);
  env.expect(!err && (status & (kIntEccUncorr | kIntFatal)) == (kIntEccUncorr | kIntFatal),
             what + ": INT_STATUS reads " + hex(status) + " 2,000 cycles later");
  env.expect(env.irq(), what + ": irq fell before the causes were cleared");
  env.apb_write(kRegIntStatus, kIntEccUncorr | kIntFatal, &err);
  env.expect(!err, what + ": INT_STATUS write refused after the fatal event");
  env.run(8);
  status = env.apb_read(kRegIntStatus);
  env.run(8);
  std::printf("  after the fatal event: ID %s, ECC_LOG %s, INT_STATUS after the clear %s, irq %d\n",
              hex(id).c_str(), hex(log).c_str(), hex(status).c_str(), env.irq() ? 1 : 0);
  env.expect((status & (kIntEccUncorr | kIntFatal)) == 0,
             what + ": INT_STATUS reads " + hex(status) + " after bits 1 and 2 were cleared");
  env.expect(!env.irq(), what + ": irq high after bits 1 and 2 were cleared");
  uint32_t general = env.apb_read(kRegStatus);
  env.expect((general & kStatusFatal) != 0,
             what + ": STATUS reads " + hex(general) + ", fatal not kept after INT_STATUS was cleared");
}

// Core reset: every register back at its reset value and the pin low
void core_reset(Env& env, const std::string& what) {
  env.core_reset_assert();
  env.run(40);
  env.core_reset_release();
  env.opt.tready_prob = 1.0;
  for (int p = 0; p < kPorts; ++p) env.hold_returns[p] = false;
  env.configure();
  EccView now = ecc_view(env);
  uint32_t enable = env.apb_read(kRegIntEnable);
  std::printf("  after the core reset: CNT_ECC_CORR %u, CNT_ECC_UNCORR %u, ECC_LOG %s, INT_STATUS %s\n", now.corr,
              now.uncorr, hex(now.log).c_str(), hex(now.status).c_str());
  env.expect(now.corr == 0 && now.uncorr == 0 && now.log == 0 && now.status == 0 && enable == 0,
             what + ": ECC registers or interrupt registers kept across the core reset");
  env.expect(!env.irq(), what + ": irq high after the core reset");
  uint32_t general = env.apb_read(kRegStatus);
  env.expect((general & kStatusFatal) == 0, what + ": STATUS reads " + hex(general) + " after the core reset");
  env.apb_write(kRegIntEnable, kIntFatal);
}

// Traffic after the core reset logs no ECC event
void expect_clean(Env& env, const std::string& what) {
  EccView now = ecc_view(env);
  env.expect(now.corr == 0 && now.uncorr == 0 && now.log == 0 && (now.status & (kIntEccAny | kIntLosses)) == 0,
             what + ": traffic after the core reset logged ECC_LOG " + hex(now.log) + ", INT_STATUS " +
                 hex(now.status));
}

// Traffic through one output after the core reset, more than twice round its
// free ring, with the end-of-test checks
void clean_through(Env& env, int output, const std::string& what) {
  run_slots(env, 400, [&](int slot) {
    if (env.uniform() < 0.85) env.send(env.new_cell((output + 1 + slot) % kPorts, env.randint(0, 7), false, output));
    background(env, 0.25, output);
  });
  env.drain(200000);
  expect_clean(env, what);
  env.final_checks();
  env.check_counters();
}

}  // namespace

// ----------------------------------------------------------------------------
// Injections that name an array the target does not have, or no target
// ----------------------------------------------------------------------------
// A refused write changes nothing, so the pattern of the injection armed
// before it still applies.
void test_inject_refused(Env& env) {
  const int input = 3 % kPorts;
  const int output = 5 % kPorts;
  const uint32_t input_target = kEccTargetInput + static_cast<uint32_t>(input);
  const uint32_t output_target = kEccTargetOutput + static_cast<uint32_t>(output);
  const uint32_t mid_target = kEccTargetMid + static_cast<uint32_t>(6 % kPorts);
  env.set_group(kGroupAll, kAllPorts);
  env.power_on_reset();
  env.configure();
  env.apb_write(kRegIntStatus, kIntCauses);

  // One corrected word in the cell store of an input buffer
  env.apb_write(kRegEccInject, ecc_inject(input_target, kArrayData, kPatternSingle));

  struct Refused {
    uint32_t target;
    uint32_t array;
  };
  std::vector<Refused> refused = {{output_target, kArrayDesc}, {output_target, kArraySecond}};
  for (uint32_t array = kArrayDesc; array <= kArraySecond; ++array) refused.push_back({kEccTargetGroup, array});
  for (uint32_t target : {kEccTargetGroup, input_target, mid_target, output_target}) {
    for (uint32_t array = 5; array <= 7; ++array) refused.push_back({target, array});
  }
  std::vector<uint32_t> unknown = {0x01, 0x0F, kEccTargetOutput + kPorts, 0x80, 0xFF};
  if (kPorts < 16) {
    unknown.push_back(kEccTargetInput + kPorts);
    unknown.push_back(kEccTargetMid + kPorts);
  }
  for (uint32_t target : unknown) refused.push_back({target, kArrayData});

  int accepted = 0;
  for (const Refused& r : refused) {
    bool err = false;
    env.apb_write(kRegEccInject, ecc_inject(r.target, r.array, kPatternDouble), &err);
    if (!err) {
      ++accepted;
      env.error("ECC_INJECT of array " + std::to_string(r.array) + " toward target " + hex(r.target) +
                " accepted, expected PSLVERR");
    }
  }
  std::printf("  refused injections %zu, accepted %d\n", refused.size() - static_cast<size_t>(accepted), accepted);

  // Every list array of every buffer is written and read again
  run_slots(env, 480, [&](int slot) {
    if (slot % 3 == 0) env.send(env.new_cell(slot % kPorts, env.randint(0, 7), true, kGroupAll));
    background(env, 0.45, -1);
  });
  env.drain(200000);

  EccView now = ecc_view(env);
  print_view("after the traffic", now, EccView());
  env.expect(now.corr >= 1, "the corrected word armed before the refused writes was not reported");
  env.expect(now.uncorr == 0, "an uncorrectable event after refused writes of a two-bit pattern");
  env.expect(now.log == (kEccLogValid | input_target),
             "ECC_LOG reads " + hex(now.log) + ", expected " + hex(kEccLogValid | input_target));
  env.expect((now.status & (kIntEccUncorr | kIntFatal | kIntLosses)) == 0,
             "INT_STATUS " + hex(now.status) + " shows an uncorrectable error or a loss");
  env.final_checks();
  env.check_counters();
  env.expect(env.cells_delivered >= per_port(1000),
             "only " + std::to_string(env.cells_delivered) + " cells delivered");
}

// ----------------------------------------------------------------------------
// Link array of an output buffer
// ----------------------------------------------------------------------------
// The output is stalled at its credits, so the cells queue behind one
// another and the second one writes the armed link entry. The entry is read
// when the first one leaves.
void test_ob_link_ecc(Env& env) {
  const int output = 5 % kPorts;
  const uint32_t source = kEccTargetOutput + static_cast<uint32_t>(output);
  const std::string name = "output buffer " + std::to_string(output) + " link";
  std::vector<int> inputs;
  for (int k = 1; k <= 3; ++k) inputs.push_back((output + k) % kPorts);
  uint64_t allocated = 0;
  env.sc_hook = [&](const ScRecord& rec) { allocated += (rec.out_valid >> output) & 1u; };
  start(env);
  run_slots(env, 200, [&](int) { background(env, 0.4, -1); });
  env.drain(100000);

  auto queue_up = [&](int cells) {
    uint64_t before = allocated;
    for (int k = 0; k < cells; ++k) {
      env.send(env.new_cell(inputs[static_cast<size_t>(k) % inputs.size()], kPrioHigh, false, output));
      if (k % 3 == 2) env.run(kSlot);
    }
    uint64_t limit = env.cycle() + 4000;
    while (allocated - before < static_cast<uint64_t>(cells) && env.cycle() < limit) env.run(kSlot);
    env.run(4 * kSlot);
    env.expect(allocated - before == static_cast<uint64_t>(cells),
               name + ": " + std::to_string(allocated - before) + " of " + std::to_string(cells) +
                   " cells reached the stalled output");
  };

  // Corrected entry
  EccView base = ecc_view(env);
  stall_output(env, output);
  if (arm(env, source, kArrayLink, kPatternSingle, name)) {
    queue_up(12);
    expect_quiet(env, base, name + ", queued");
    release_output(env, output);
    env.drain(100000);
    expect_corrected(env, source, base, name + ", single bit");
  } else {
    release_output(env, output);
  }

  // Uncorrectable entry. One credit lets the head leave, and nothing leaves
  // behind it until the core reset.
  base = ecc_view(env);
  stall_output(env, output);
  if (arm(env, source, kArrayLink, kPatternDouble, name)) {
    queue_up(6);
    expect_quiet(env, base, name + ", queued");
    uint64_t sent = env.tx(output, 0);
    env.load_credits(output, 1, 0);
    bool fired = wait_irq(env, 4000);
    uint32_t log_fatal = expect_fatal(env, source, base, fired, name + ", two bits");
    env.run(400);
    env.expect(env.tx(output, 0) == sent + 1, name + ": " + std::to_string(env.tx(output, 0) - sent) +
                                                  " cells left on one credit, expected the head alone");
    if (fired) after_fatal(env, log_fatal, name);
  }
  env.sc_hook = nullptr;
  core_reset(env, name);

  clean_through(env, output, name);
}

// ----------------------------------------------------------------------------
// Free list of an output buffer
// ----------------------------------------------------------------------------
// After a core reset the first 128 slots come from a counter, so an entry
// written by the first free is read at the 129th allocation and no earlier.
void test_ob_free_ecc(Env& env) {
  const int output = 6 % kPorts;
  const uint32_t source = kEccTargetOutput + static_cast<uint32_t>(output);
  const std::string name = "output buffer " + std::to_string(output) + " free list";
  uint64_t allocated = 0;
  env.sc_hook = [&](const ScRecord& rec) { allocated += (rec.out_valid >> output) & 1u; };
  start(env);

  // Corrected entry, armed before the first free
  EccView base = ecc_view(env);
  if (arm(env, source, kArrayFree, kPatternSingle, name)) {
    to_output(env, output, 120, 0.75);
    env.drain(100000);
    std::printf("  slots handed out since the core reset: %" PRIu64 "\n", allocated);
    env.expect(allocated == 120, name + ": " + std::to_string(allocated) + " slots handed out, expected 120");
    expect_quiet(env, base, name + ", 120 slots");
    to_output(env, output, 80, 0.75);
    env.drain(100000);
    expect_corrected(env, source, base, name + ", single bit");
  }

  // Uncorrectable entry. The output is stalled before the entry comes round,
  // so the cell given the broken slot never leaves.
  base = ecc_view(env);
  if (arm(env, source, kArrayFree, kPatternDouble, name)) {
    to_output(env, output, 120, 0.75);
    env.drain(100000);
    expect_quiet(env, base, name + ", 120 more slots");
    stall_output(env, output);
    uint64_t sent = env.tx(output, 0) + env.tx(output, 1);
    uint64_t first = allocated;
    bool fired = false;
    for (int k = 0; k < 40 && !fired; ++k) {
      env.send(env.new_cell((output + 1 + k) % kPorts, env.randint(0, 7), false, output));
      fired = wait_irq(env, 2 * kSlot);
    }
    std::printf("  fatal event at the slot handed out %" PRIu64 " after the stall\n", allocated - first);
    uint32_t log_fatal = expect_fatal(env, source, base, fired, name + ", two bits");
    env.expect(env.tx(output, 0) + env.tx(output, 1) == sent, name + ": a cell left the stalled output");
    if (fired) after_fatal(env, log_fatal, name);
  }
  env.sc_hook = nullptr;
  core_reset(env, name);

  clean_through(env, output, name);
}

// ----------------------------------------------------------------------------
// Fatal free-list entry of an input buffer
// ----------------------------------------------------------------------------
// One cell writes the armed entry when it is read out. The port then sends
// pairs of a cell with a bad header and a good cell. The bad cell takes the
// slot at the head of the free list and leaves it in the port's spare, and
// the good cell takes the spare and is read out, so every pair moves the
// list on by one entry and only a bad cell is given the broken slot.
void test_ib_free_fatal(Env& env) {
  const int port = 3 % kPorts;
  const int other = (port + 1) % kPorts;
  const int parked = (port + 2) % kPorts;
  const uint32_t source = kEccTargetInput + static_cast<uint32_t>(port);
  const std::string name = "input buffer " + std::to_string(port) + " free list";
  env.set_group(kGroupCorrected, 1u << parked);
  start(env);
  run_slots(env, 300, [&](int) { background(env, 0.4, -1); });
  env.drain(100000);

  EccView base = ecc_view(env);
  if (arm(env, source, kArrayFree, kPatternDouble, name)) {
    env.send(env.new_cell(port, kPrioHigh, false, other));
    env.drain(20000);
    expect_quiet(env, base, name + ", written");
    int taken = 0;
    bool fired = false;
    for (; taken < 300 && !fired; ++taken) {
      env.send(env.new_cell(port, kPrioHigh, false, other, Fault::kCrc));
      fired = wait_irq(env, kSlot);
      if (fired) break;
      env.send(env.new_cell(port, kPrioHigh, false, other));
      fired = wait_irq(env, kSlot);
    }
    env.drain(20000);
    std::printf("  fatal event at pair %d\n", taken);
    uint32_t log_fatal = expect_fatal(env, source, base, fired, name + ", two bits");
    if (fired) after_fatal(env, log_fatal, name);

    // ECC_LOG holds the last event, so a corrected group-table entry read
    // after the fatal event replaces it. Its cell waits at a stalled output.
    stall_output(env, parked);
    base = ecc_view(env);
    env.apb_write(kRegEccInject, ecc_inject(kEccTargetGroup, kArrayData, kPatternSingle));
    env.apb_write(kGroupShadow + 4u * kGroupCorrected, 1u << parked);
    env.apb_write(kRegGtCommit, 1);
    env.run_until([&env] { return (env.apb_read(kRegStatus) & 0x2u) == 0; }, 400000, "commit copy");
    env.send(env.new_cell(other, kPrioHigh, true, kGroupCorrected));
    env.run(600);
    EccView now = ecc_view(env);
    print_view("corrected entry after the fatal event", now, base);
    env.expect(now.corr - base.corr >= 1, name + ": the corrected group-table entry was not counted");
    env.expect(now.log == kEccLogValid, name + ": ECC_LOG reads " + hex(now.log) +
                                            " after a corrected group-table event, expected " + hex(kEccLogValid));
  }
  core_reset(env, name);

  // More than twice round the free ring after the reset
  run_slots(env, 320, [&](int slot) {
    env.send(env.new_cell(port, env.randint(0, 7), false, slot % kPorts));
    background(env, 0.3, -1);
  });
  env.drain(200000);
  expect_clean(env, name);
  env.final_checks();
  env.check_counters();
}

// ----------------------------------------------------------------------------
// Fatal free-list entry of a middle buffer
// ----------------------------------------------------------------------------
// One broadcast cell every two slots puts one copy in every middle buffer,
// which leaves before the next arrives, so the copy given the broken slot is
// alone in its buffer. The egress stops at the fatal event.
void test_mb_free_fatal(Env& env) {
  const int mid = 2 % kPorts;
  const uint32_t source = kEccTargetMid + static_cast<uint32_t>(mid);
  const std::string name = "middle buffer " + std::to_string(mid) + " free list";
  uint64_t allocated = 0;
  env.sc_hook = [&](const ScRecord& rec) { allocated += (rec.cp_valid >> mid) & 1u; };
  env.set_group(kGroupAll, kAllPorts);
  start(env);
  run_slots(env, 300, [&](int) { background(env, 0.4, -1); });
  env.drain(100000);

  EccView base = ecc_view(env);
  if (arm(env, source, kArrayFree, kPatternDouble, name)) {
    uint64_t first = allocated;
    bool fired = false;
    int cells = 0;
    for (; cells < 400 && !fired; ++cells) {
      env.send(env.new_cell(cells % kPorts, env.randint(0, 7), true, kGroupAll));
      fired = wait_irq(env, 2 * kSlot);
    }
    env.opt.tready_prob = 0.0;
    std::printf("  fatal event at broadcast cell %d, copies into the buffer since the arm %" PRIu64 "\n", cells,
                allocated - first);
    uint32_t log_fatal = expect_fatal(env, source, base, fired, name + ", two bits");
    if (fired) after_fatal(env, log_fatal, name);
  }
  env.sc_hook = nullptr;
  core_reset(env, name);

  // More than twice round the free ring after the reset
  run_slots(env, 600, [&](int slot) {
    if (slot % 2 == 0) env.send(env.new_cell(slot % kPorts, env.randint(0, 7), true, kGroupAll));
    background(env, 0.2, -1);
  });
  env.drain(200000);
  expect_clean(env, name);
  env.final_checks();
  env.check_counters();
}

}  // namespace tb
