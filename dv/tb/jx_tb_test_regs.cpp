// ============================================================================
// jx_tb_test_regs.cpp : register map, class map and class limit tests
// ============================================================================

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdint>
#include <string>
#include <utility>
#include <vector>

#include "jx_tb_env.h"

namespace tb {

namespace {

constexpr int kPrioHigh = 7;  // class 0 under the reset map
constexpr int kPrioLow  = 0;  // class 1 under the reset map
constexpr int kGroupAll = 4095;

constexpr uint32_t kOddClassMap = 0xA5;

// ----------------------------------------------------------------------------
// Register images
// ----------------------------------------------------------------------------
struct RegValue {
  std::string name;
  uint32_t addr;
  uint32_t value;
};

using Image = std::vector<RegValue>;

// Group-table entries read back in every image
std::vector<uint32_t> sampled_groups() { return {0, 1, 2, 1000, 2048, kGroups - 2, kGroups - 1}; }

std::string port_name(const RegSpec& r, int port) { return std::string(r.name) + "(" + std::to_string(port) + ")"; }

// Every register of the map and the sampled group entries, as read
Image read_image(Env& env, const std::string& what) {
  Image image;
  auto read = [&](const std::string& name, uint32_t addr) {
    bool err = false;
    uint32_t value = env.apb_read(addr, &err);
    env.expect(!err, what + ": read of " + name + " at " + hex(addr) + " returned PSLVERR");
    image.push_back({name, addr, value});
  };
  for (const RegSpec& r : kGlobalRegs) read(r.name, r.offset);
  for (int p = 0; p < kPorts; ++p) {
    for (const RegSpec& r : kPortRegs) read(port_name(r, p), port_reg(p, r.offset));
  }
  for (uint32_t g : sampled_groups()) {
    read("shadow entry " + std::to_string(g), kGroupShadow + 4 * g);
    read("active entry " + std::to_string(g), kGroupActive + 4 * g);
  }
  return image;
}

// Values after a core reset, once the group table has initialized
// (interface sections 9.1 to 9.8 and 10)
Image reset_image() {
  Image image;
  for (const RegSpec& r : kGlobalRegs) {
    image.push_back({r.name, r.offset, r.offset == kRegId ? kIdBase + kPorts : r.reset});
  }
  for (int p = 0; p < kPorts; ++p) {
    for (const RegSpec& r : kPortRegs) image.push_back({port_name(r, p), port_reg(p, r.offset), r.reset});
  }
  for (uint32_t g : sampled_groups()) {
    image.push_back({"shadow entry " + std::to_string(g), kGroupShadow + 4 * g, 0});
    image.push_back({"active entry " + std::to_string(g), kGroupActive + 4 * g, 0});
  }
  return image;
}

int compare_images(Env& env, const std::string& what, const Image& got, const Image& want) {
  int wrong = 0;
  for (size_t k = 0; k < got.size() && k < want.size(); ++k) {
    if (got[k].value == want[k].value) continue;
    ++wrong;
    env.error(what + ": " + got[k].name + " at " + hex(got[k].addr) + " reads " + hex(got[k].value) +
              ", expected " + hex(want[k].value));
  }
  env.expect(got.size() == want.size(), what + ": image sizes differ");
  std::printf("  %-52s %zu registers and entries, %d differ\n", what.c_str(), got.size(), wrong);
  return wrong;
}

// Runs until the core has left reset and the group table has initialized
void wait_ready(Env& env, const std::string& what) {
  env.run_until([&env] { return !env.core_in_reset(); }, 2000, what.c_str());
  const uint64_t end = env.cycle() + 40000;
  for (;;) {
    bool err = false;
    const uint32_t status = env.apb_read(kRegStatus, &err);
    if (!err && (status & kStatusBusyBits) == 0) return;
    if (env.cycle() > end) throw TestFail(what + ": the group table stays busy");
    env.run(64);
  }
}

void wait_commit(Env& env) {
  const uint64_t end = env.cycle() + 200000;
  while ((env.apb_read(kRegStatus) & kStatusBusyBits) != 0) {
    if (env.cycle() > end) throw TestFail("group table commit stays busy");
    env.run(200);
  }
}

// APB reset alone, with the APB outputs held at 0 throughout. The completion
// of the last access has ended before presetn falls.
void apb_reset(Env& env) {
  env.run(40);
  env.apb_reset_assert();
  bool quiet = true;
  const uint64_t end = env.cycle() + 120;
  while (env.cycle() < end) {
    env.step_edge();
    quiet = quiet && env.apb_outputs_zero();
  }
  env.apb_reset_release();
  env.expect(quiet, "pready, pslverr or prdata not 0 during an APB reset (interface 12)");
}

// ----------------------------------------------------------------------------
// Accesses that fail (interface section 8.2)
// ----------------------------------------------------------------------------
struct Refused {
  uint32_t addr;
  bool read;  // the read fails as well, not only the write
  std::string what;
};

std::vector<Refused> refused_accesses() {
  std::vector<Refused> list = {
      {0x044, true, "first word after the global registers"},
      {0x048, true, "unmapped global word"},
      {0x0FC, true, "last word before the port blocks"},
      {0x001, true, "unaligned, byte 1 of ID"},
      {0x006, true, "unaligned, byte 2 of CTRL"},
      {0x027, true, "unaligned, byte 3 of INT_ENABLE"},
      {port_reg(0, kPortCfg) + 1, true, "unaligned, byte 1 of PORT_CFG(0)"},
      {port_reg(0, kPortLimit) + 2, true, "unaligned, byte 2 of PORT_LIMIT(0)"},
      {kGroupShadow + 4 + 2, true, "unaligned, shadow entry 1"},
      {kGroupActive + 4 + 1, true, "unaligned, active entry 1"},
      {port_reg(0, 0x18), true, "offset 0x18 of port 0"},
      {port_reg(0, 0x1C), true, "offset 0x1C of port 0"},
      {port_reg(kPorts - 1, 0x18), true, "offset 0x18 of the last port"},
      {port_reg(kPorts - 1, 0x1C), true, "offset 0x1C of the last port"},
      {port_reg(kPorts, kPortCfg), true, "PORT_CFG of the block at NUM_PORTS"},
      {port_reg(kPorts, kPortLimit), true, "PORT_LIMIT of the block at NUM_PORTS"},
      {port_reg(kPorts, kCntAdmitH), true, "CNT_ADMIT_H of the block at NUM_PORTS"},
      {port_reg(kPorts + 1, kPortWeight), true, "EG_WEIGHT of the block after NUM_PORTS"},
      {port_reg(16, kPortCfg), true, "PORT_CFG of port block 16"},
      {0x3FC0, true, "first word of the last port block"},
      {0x3FFC, true, "last word below the shadow window"},
      {kMapEnd, true, "0xC000"},
      {kMapEnd + 4, true, "0xC004"},
      {0xE000, true, "0xE000"},
      {0xFFFC, true, "last word of the address space"},
      {kGroupActive, false, "active entry 0"},
      {kGroupActive + 4, false, "active entry 1"},
      {kGroupActive + 4 * (kGroups - 1), false, "active entry 4095"},
  };
  for (const RegSpec& r : kGlobalRegs) {
    if (r.access == Access::kRo) list.push_back({r.offset, false, std::string("read-only ") + r.name});
  }
  for (int p : {0, kPorts - 1}) {
    for (const RegSpec& r : kPortRegs) {
      if (r.access == Access::kRo) list.push_back({port_reg(p, r.offset), false, "read-only " + port_name(r, p)});
    }
  }
  return list;
}

// Every failing access completes with PSLVERR and data 0 and changes no
// register. Writes of all ones and of all zeros are both made, so that a write
// that reached a register through a decode alias would change it.
void check_refused(Env& env) {
  std::vector<Refused> list = refused_accesses();
  Image before = read_image(env, "before the failing accesses");
  int wrong = 0;
  for (const Refused& r : list) {
    for (uint32_t data : {0xFFFFFFFFu, 0x00000000u}) {
      bool err = false;
      env.apb_write(r.addr, data, &err);
      const uint32_t rdata = env.apb_last_rdata();
      if (!err || rdata != 0) ++wrong;
      env.expect(err, "write of " + hex(data) + " to " + hex(r.addr) + " (" + r.what + ") returned no PSLVERR");
      env.expect(rdata == 0, "failing write to " + hex(r.addr) + " returned prdata " + hex(rdata));
    }
    if (r.read) {
      bool err = false;
      const uint32_t rdata = env.apb_read(r.addr, &err);
      if (!err || rdata != 0) ++wrong;
      env.expect(err, "read of " + hex(r.addr) + " (" + r.what + ") returned no PSLVERR");
      env.expect(rdata == 0, "failing read of " + hex(r.addr) + " returned prdata " + hex(rdata));
    }
  }
  std::printf("  failing accesses: %zu addresses, %d with a wrong response\n", list.size(), wrong);
  compare_images(env, "after the failing accesses", read_image(env, "after the failing accesses"), before);
}

// ----------------------------------------------------------------------------
// Write-only, pulse and clear fields read 0 (interface sections 8.2 and 9)
// ----------------------------------------------------------------------------
void check_write_only(Env& env) {
  struct Case {
    uint32_t addr;
    uint32_t data;
    const char* what;
  };
  // The ECC_INJECT write arms the next shadow write, which the field test
  // below makes
  const Case cases[] = {
      {kRegEccInject, ecc_inject(kEccTargetGroup, kArrayData, kPatternSingle), "ECC_INJECT"},
      {port_reg(0, kPortCredit), 0x0000FFFFu, "EG_CREDIT(0)"},
      {port_reg(kPorts - 1, kPortCredit), 0x00001234u, "EG_CREDIT(last)"},
      {kRegSlotCtrl, kSlotCtrlReset | kSlotCtrlLockReq, "SLOT_CTRL.lock_req"},
      {kRegGtCommit, kGtCommitGo, "GT_COMMIT"},
      {kRegIntStatus, kIntCauses, "INT_STATUS"},
  };
  for (const Case& c : cases) {
    bool err = false;
    env.apb_write(c.addr, c.data, &err);
    env.expect(!err, std::string("write of ") + c.what + " returned PSLVERR");
    if (c.addr == kRegGtCommit) wait_commit(env);
    const uint32_t value = env.apb_read(c.addr, &err);
    const uint32_t want = c.addr == kRegSlotCtrl ? kSlotCtrlReset : 0u;
    std::printf("  %-20s written %s, reads %s\n", c.what, hex(c.data).c_str(), hex(value).c_str());
    env.expect(!err && value == want, std::string(c.what) + " reads " + hex(value) + " after a write of " +
                                          hex(c.data) + ", expected " + hex(want));
  }
}

// ----------------------------------------------------------------------------
// RW fields and unused bits
// ----------------------------------------------------------------------------
// Each RW register takes all ones, all zeros and a checkerboard, and reads
// back its field bits only. XOFF_THRESH keeps every on threshold above its
// off threshold, which the specification needs for XOFF to have a defined
// level, and still takes every bit both ways. The last pattern written stays.
void check_fields(Env& env, uint32_t last, uint32_t last_xoff) {
  const std::vector<uint32_t> patterns = {0xFFFFFFFFu, 0x00000000u, 0xA5A5A5A5u, last};
  const std::vector<uint32_t> xoff_patterns = {0xFEFFFEFFu, 0x01FF01FFu, 0x00010001u, 0x00FE00FEu, last_xoff};
  int wrong = 0;
  auto probe = [&](const std::string& name, uint32_t addr, uint32_t mask) {
    const bool xoff = addr >= kPortBase && (addr - kPortBase) % kPortStride == kPortXoff;
    for (uint32_t data : xoff ? xoff_patterns : patterns) {
      env.apb_write(addr, data);
      const uint32_t value = env.apb_read(addr);
      if (value != (data & mask)) {
        ++wrong;
        env.error(name + " reads " + hex(value) + " after a write of " + hex(data) + ", expected " +
                  hex(data & mask));
      }
    }
  };
  for (const RegSpec& r : kGlobalRegs) {
    if (r.access == Access::kRw) probe(r.name, r.offset, r.mask);
  }
  for (int p = 0; p < kPorts; ++p) {
    for (const RegSpec& r : kPortRegs) {
      if (r.access == Access::kRw) probe(port_name(r, p), port_reg(p, r.offset), r.mask);
    }
  }
  for (uint32_t g : {1u, 2u, kGroups - 1}) {
    probe("shadow entry " + std::to_string(g), kGroupShadow + 4 * g, kAllPorts);
  }
  std::printf("  RW fields: %d reads differ from the written field bits\n", wrong);
}

// A lock request with no slot-sync edge, a commit and a corrected group-table
// error leave STATUS and the ECC registers away from their reset values
void leave_marks(Env& env) {
  const EccView ecc = ecc_view(env);
  std::printf("  after the armed shadow write: CNT_ECC_CORR %u, CNT_ECC_UNCORR %u, ECC_LOG %s, INT_STATUS %s\n",
              ecc.corr, ecc.uncorr, hex(ecc.log).c_str(), hex(ecc.status).c_str());
  env.expect(ecc.corr == 1 && ecc.uncorr == 0, "the armed shadow write and its read did not count one corrected error");
  env.expect(ecc.log == (kEccLogValid | kEccTargetGroup), "ECC_LOG reads " + hex(ecc.log) +
                                                              " after a corrected group-table error");
  env.expect((ecc.status & kIntEccCorr) != 0, "INT_STATUS bit 0 not set by a corrected error");
  env.apb_write(kRegGtCommit, kGtCommitGo);
  wait_commit(env);
}

// While the group table initializes after a core reset, a shadow write and a
// commit fail with pslverr (interface sections 8.2 and 12.1). The first access
// that works must still find the initialization running.
void check_init_refusals(Env& env) {
  env.run_until([&env] { return !env.core_in_reset(); }, 2000, "core reset release");
  uint32_t status = 0;
  bool err = true;
  const uint64_t end = env.cycle() + 2000;
  while (err && env.cycle() < end) status = env.apb_read(kRegStatus, &err);
  const bool busy = !err && (status & kStatusBusyBits) == (1u << 2);
  std::printf("  first STATUS read after the core reset: %s\n", err ? "failed" : hex(status).c_str());
  env.expect(busy, "STATUS reads " + hex(status) + " at the first access after a core reset, expected init_busy alone");
  if (!busy) return;
  env.apb_write(kGroupShadow + 4, kAllPorts, &err);
  const bool shadow_refused = err && env.apb_last_rdata() == 0;
  env.apb_write(kRegGtCommit, kGtCommitGo, &err);
  const bool commit_refused = err && env.apb_last_rdata() == 0;
  status = env.apb_read(kRegStatus);
  std::printf("  during the initialization: shadow write %s, commit %s, STATUS then %s\n",
              shadow_refused ? "refused" : "taken", commit_refused ? "refused" : "taken", hex(status).c_str());
  env.expect(shadow_refused, "shadow write during the group-table initialization not refused with pslverr");
  env.expect(commit_refused, "commit during the group-table initialization not refused with pslverr");
  env.expect((status & (1u << 2)) != 0, "the initialization ended before the refused accesses were checked");
}

}  // namespace

// ----------------------------------------------------------------------------
// Register map
// ----------------------------------------------------------------------------
// Reset values after power-on, failing accesses, write-only reads and field
// bits, then traffic and ECC marks. An APB reset alone must leave every value,
// and a core reset alone must bring back the reset values, which a second APB
// reset then leaves as they are.
void test_reg_map(Env& env) {
  env.power_on_reset();
  wait_ready(env, "power-on reset");
  compare_images(env, "after the power-on reset", read_image(env, "power-on reset"), reset_image());

  check_refused(env);
  check_write_only(env);

  // Counters, drop cause and stored cells
  env.configure();
  for (int p = 0; p < kPorts; ++p) {
    env.send(env.new_cell(p, kPrioHigh, false, (p + 1) % kPorts));
    env.send(env.new_cell(p, kPrioLow, false, (p + 2) % kPorts));
    env.send(env.new_cell(p, kPrioLow, false, p, Fault::kCrc));
  }
  env.drain(40000);
  env.final_checks();
  env.check_counters();

  check_fields(env, 0x5A5A5A5Au, 0x20302030u);
  leave_marks(env);

  Image marked = read_image(env, "marked registers");
  const Image reset = reset_image();
  int marks = 0;
  for (size_t k = 0; k < marked.size() && k < reset.size(); ++k) marks += marked[k].value != reset[k].value ? 1 : 0;
  std::printf("  marked registers and entries away from their reset values: %d of %zu\n", marks, marked.size());
  env.expect(marks >= 4 * kPorts, "too few registers away from their reset values before the resets");
  apb_reset(env);
  compare_images(env, "after an APB reset, marked registers", read_image(env, "APB reset"), marked);

  env.core_reset_assert();
  env.run(40);
  env.core_reset_release();
  check_init_refusals(env);
  wait_ready(env, "core reset");
  env.cfg_out_limit_h = static_cast<int>(kOutLimitReset & 0x7Fu);
  env.cfg_out_limit_l = static_cast<int>((kOutLimitReset >> 8) & 0x7Fu);
  compare_images(env, "after a core reset", read_image(env, "core reset"), reset_image());

  apb_reset(env);
  compare_images(env, "after an APB reset, reset values", read_image(env, "second APB reset"), reset_image());
  env.final_checks();
}

// ----------------------------------------------------------------------------
// Class map per port
// ----------------------------------------------------------------------------
// Odd ports map priorities with 0xA5, which differs from the reset map at
// priorities 1, 3, 5 and 7. Random unicast and multicast of every priority
// with scarce credits check the class of every enqueue, credit and counter.
// A core reset brings the reset map back, seen with the priorities that the
// two maps class differently.
void test_class_map(Env& env) {
  for (int g = 1; g <= 32; ++g) {
    uint32_t fanout = 0;
    while (fanout == 0) fanout = static_cast<uint32_t>(env.randint(0, 0x7FFFFFFF)) & kAllPorts;
    env.set_group(g, fanout);
  }
  env.opt.tready_prob = 0.7;
  env.opt.gap_prob = 0.2;
  env.opt.credit_load = 2;
  env.opt.credit_delay_min = 20;
  env.opt.credit_delay_max = 120;
  env.opt.allow_admission_drops = true;
  env.power_on_reset();
  env.configure();
  for (int p = 1; p < kPorts; p += 2) {
    env.apb_write(port_reg(p, kPortCfg), kPortCfgEnable | (kOddClassMap << kClassMapShift));
    env.expect(env.apb_read(port_reg(p, kPortCfg)) == (kPortCfgEnable | (kOddClassMap << kClassMapShift)),
               "PORT_CFG of port " + std::to_string(p) + " does not read back the class map");
  }

  std::array<std::array<uint64_t, 2>, 2> sent{};  // [odd port][class]
  double mean_fcn = 0.0;
  for (int g = 1; g <= 32; ++g) mean_fcn += popcount(env.group(g)) / 32.0;
  const double p_cell = 0.4 / ((1.0 + mean_fcn) / 2.0);
  for (int t = 0; t < 6000; t += kSlot) {
    for (int i = 0; i < kPorts; ++i) {
      if (env.uniform() >= p_cell) continue;
      const int prio = env.randint(0, 7);
      Cell* cell = env.uniform() < 0.5 ? env.new_cell(i, prio, false, env.randint(0, kPorts - 1))
                                       : env.new_cell(i, prio, true, env.randint(1, 32));
      const int want = static_cast<int>((((i & 1) ? kOddClassMap : 0x0Fu) >> prio) & 1u);
      env.expect(cell->cls == want, "cell of port " + std::to_string(i) + " priority " + std::to_string(prio) +
                                        " classed " + std::to_string(cell->cls) + " by the testbench");
      ++sent[static_cast<size_t>(i & 1)][static_cast<size_t>(want)];
      env.send(cell);
    }
    env.run(kSlot);
  }
  env.drain(400000);
  env.final_checks();
  env.check_counters();
  std::printf("  cells sent: even ports %" PRIu64 " high %" PRIu64 " low, odd ports %" PRIu64 " high %" PRIu64
              " low; delivered %" PRIu64 ", drops %" PRIu64 "\n",
              sent[0][0], sent[0][1], sent[1][0], sent[1][1], env.cells_delivered, env.drops_seen);
  env.expect(env.cells_delivered >= per_port(300), "too few cells delivered");

  // Back to the reset map after a core reset. Only the credits are loaded.
  env.core_reset_assert();
  env.run(40);
  env.core_reset_release();
  wait_ready(env, "core reset");
  for (int p = 0; p < kPorts; ++p) {
    env.expect(env.apb_read(port_reg(p, kPortCfg)) == kPortCfgReset,
               "PORT_CFG of port " + std::to_string(p) + " is not back at its reset value");
    env.load_credits(p, 255, 255);
  }
  std::vector<Cell*> after;
  for (int p = 1; p < kPorts; p += 2) {
    for (int prio : {1, 3, 5, 7}) {
      Cell* cell = env.new_cell(p, prio, false, (p + prio) % kPorts);
      env.expect(cell->cls == ((0x0F >> prio) & 1), "testbench class map not reset with the core");
      env.send(cell);
      after.push_back(cell);
    }
  }
  env.drain(40000);
  env.final_checks();
  env.check_counters();
  for (const Cell* cell : after) {
    env.expect(cell->state == CellState::kDone, "cell " + std::to_string(cell->input) + "/" +
                                                    std::to_string(cell->serial) + " after the reset not delivered");
  }
}

// ----------------------------------------------------------------------------
// Class and port limits of PORT_LIMIT
// ----------------------------------------------------------------------------
// Every other port sends high-class broadcast cells at line rate, so each
// decision selects one broadcast cell with the whole capacity and the cells
// of the test port, of FCN 1, wait in its input buffer (architecture section
// 6.2). With the high limit at 4 and the low limit at 2 the first four high
// and the first two low cells are admitted and every later one is dropped as
// ADMIT and counted in CNT_DROP_H or CNT_DROP_L (interface sections 4.2 and
// 4.3). Then the port limit alone at 3. The switch model checks every verdict
// as well.
void test_class_limit(Env& env) {
  const int port = 1 % kPorts;
  const int dest = (port + 1) % kPorts;
  env.set_group(kGroupAll, kAllPorts);
  env.power_on_reset();
  env.configure();

  struct Phase {
    const char* what;
    uint32_t limit;
    std::vector<int> prios;
    int admit_high;
    int admit_low;
  };
  const std::vector<Phase> phases = {
      {"class limits high 4, low 2", 128u | (4u << kLimitHighShift) | (2u << kLimitLowShift),
       {kPrioLow, kPrioLow, kPrioLow, kPrioHigh, kPrioHigh, kPrioHigh, kPrioHigh, kPrioHigh, kPrioHigh, kPrioLow},
       4, 2},
      {"port limit 3", 3u | (128u << kLimitHighShift) | (128u << kLimitLowShift),
       {kPrioHigh, kPrioLow, kPrioHigh, kPrioLow, kPrioHigh},
       2, 1},
  };

  for (const Phase& phase : phases) {
    env.apb_write(port_reg(port, kPortLimit), phase.limit);
    const uint32_t admit_h = env.apb_read(port_reg(port, kCntAdmitH));
    const uint32_t admit_l = env.apb_read(port_reg(port, kCntAdmitL));
    const uint32_t drop_h = env.apb_read(port_reg(port, kCntDropH));
    const uint32_t drop_l = env.apb_read(port_reg(port, kCntDropL));

    // Broadcast backlog at three other ports. Two broadcast cells take every
    // decision of a slot, and a third keeps a backlog. More ports would fill
    // the congestion counts of the test port's output within a few slots at
    // 16 ports, and its unicast cells would then be pruned.
    auto top_up = [&env, port] {
      const int senders = std::min(3, kPorts - 1);
      for (int k = 1; k <= senders; ++k) {
        const int i = (port + k) % kPorts;
        if (env.queued(i) < 2) env.send(env.new_cell(i, kPrioHigh, true, kGroupAll));
      }
    };
    for (int slot = 0; slot < 10; ++slot) {
      top_up();
      env.run(kSlot);
    }

    // Cells of the test port, with their expected verdicts
    std::vector<Cell*> cells;
    int high = 0;
    int low = 0;
    for (int prio : phase.prios) {
      Cell* cell = env.new_cell(port, prio, false, dest);
      int& seen = cell->cls == 0 ? high : low;
      const int admit = cell->cls == 0 ? phase.admit_high : phase.admit_low;
      if (seen++ >= admit) cell->expect_drop = kDropAdmit;
      env.send(cell);
      cells.push_back(cell);
    }
    const uint64_t end = env.cycle() + 400 * kSlot;
    for (;;) {
      bool decided = true;
      for (const Cell* cell : cells) {
        decided = decided && cell->state != CellState::kQueued && cell->state != CellState::kSending &&
                  cell->state != CellState::kSent;
      }
      if (decided) break;
      if (env.cycle() > end) throw TestFail(std::string(phase.what) + ": cells of the test port not decided");
      top_up();
      env.run(kSlot);
    }

    // No cell of the test port may have left its input buffer while the
    // broadcast cells were selected
    int early = 0;
    for (const Cell* cell : cells) early += cell->delivered != 0 ? 1 : 0;
    env.drain(200000);
    env.final_checks();
    env.check_counters();

    const uint32_t got_admit_h = env.apb_read(port_reg(port, kCntAdmitH)) - admit_h;
    const uint32_t got_admit_l = env.apb_read(port_reg(port, kCntAdmitL)) - admit_l;
    const uint32_t got_drop_h = env.apb_read(port_reg(port, kCntDropH)) - drop_h;
    const uint32_t got_drop_l = env.apb_read(port_reg(port, kCntDropL)) - drop_l;
    std::printf("  %s: high admitted %u dropped %u, low admitted %u dropped %u, expected %d %d %d %d, "
                "%d cells out before the decisions ended\n",
                phase.what, got_admit_h, got_drop_h, got_admit_l, got_drop_l, phase.admit_high,
                high - phase.admit_high, phase.admit_low, low - phase.admit_low, early);
    env.expect(early == 0, std::string(phase.what) + ": " + std::to_string(early) +
                               " cells of the test port were selected while the broadcast cells waited");
    env.expect(got_admit_h == static_cast<uint32_t>(phase.admit_high) &&
                   got_drop_h == static_cast<uint32_t>(high - phase.admit_high) &&
                   got_admit_l == static_cast<uint32_t>(phase.admit_low) &&
                   got_drop_l == static_cast<uint32_t>(low - phase.admit_low),
               std::string(phase.what) + ": admission counters differ from the limits");
  }
  env.expect((env.apb_read(kRegIntStatus) & kIntDrop) != 0, "INT_STATUS bit 9 not set by the ADMIT drops");
  env.expect(env.drops_seen == 6, "ingress drops " + std::to_string(env.drops_seen) + ", expected 6");
}

// ----------------------------------------------------------------------------
// W1C clear and a new event of its bit in one cycle
// ----------------------------------------------------------------------------
// A header drop sets INT_STATUS bit 9 with a lag of 3 after its ingress event
// (interface 9.7), so at clk edge E + 3 when the event is in the cycle that
// edge E starts. The clear takes effect at the fourth clk edge after the pclk
// edge that launches it (interface 8.1). Each trial puts the clear k cycles
// after the set: at k = 0 the event wins and the bit stays 1 (interface 11),
// before the set it stays 1 as well, and after it the bit reads 0. The cell is
// sent so that its event falls where the trial needs it, from the drop latency
// of a cell at an idle port.
void test_w1c_event(Env& env) {
  constexpr uint64_t kStatusLag = 3;
  constexpr uint64_t kExecuteEdges = 4;
  const int port = 0;
  const int dest = 1 % kPorts;
  env.power_on_reset();
  env.configure();

  auto align_pclk = [&env] {
    const uint64_t edge = env.pcycle() + 1;
    while (env.pcycle() < edge) env.step_edge();
  };
  align_pclk();
  const uint64_t t0 = env.time_ps();
  align_pclk();
  const uint64_t pclk_period = env.time_ps() - t0;

  // Cycles from a send at an idle port to the monitor report of its drop,
  // which comes one cycle after the event
  auto drop_latency = [&env, port, dest] {
    env.run(100);
    const uint64_t sent = env.cycle();
    Cell* probe = env.new_cell(port, kPrioHigh, false, dest, Fault::kCrc);
    env.send(probe);
    env.run_until([probe] { return probe->state == CellState::kDropped; }, 400, "drop of the timing cell");
    return probe->ing_cycle - sent;
  };
  uint64_t latency = drop_latency();
  const uint64_t latency2 = drop_latency();
  std::printf("  drop reported %" PRIu64 " and %" PRIu64 " cycles after the send\n", latency, latency2);

  int wrong = 0;
  int untimed = 0;
  for (int offset = -2; offset <= 2; ++offset) {
    bool timed = false;
    for (int attempt = 0; attempt < 6 && !timed; ++attempt) {
      env.apb_write(kRegIntStatus, kIntCauses);
      env.run(200);
      align_pclk();
      const uint64_t p0 = env.pcycle();
      const uint64_t now_ps = env.time_ps();

      // Launch edge a + 2 pclk edges on, far enough for the cell to be sent
      uint64_t a = (latency + 12) * Env::clk_period_ps() / pclk_period;
      uint64_t launch_clk = 0;
      for (;; ++a) {
        const uint64_t launch_ps = now_ps + (a + 2) * pclk_period;
        launch_clk = env.cycle();
        while (Env::clk_edge_ps(launch_clk + 1) < launch_ps) ++launch_clk;
        if (Env::clk_edge_ps(launch_clk + 1) != launch_ps) break;
      }
      const uint64_t effect = launch_clk + kExecuteEdges;
      // Set edge E + 3, with the report in the cycle after E
      const uint64_t report = static_cast<uint64_t>(static_cast<int64_t>(effect) - offset) - kStatusLag + 1;
      const uint64_t send_at = report - latency;
      Cell* cell = env.new_cell(port, kPrioHigh, false, dest, Fault::kCrc);
      bool sent = false;
      bool started = false;
      uint64_t launch_seen = 0;
      while (!sent || !started || launch_seen == 0) {
        if (!sent && env.cycle() == send_at) {
          env.send(cell);
          sent = true;
        }
        if (!started && env.pcycle() == p0 + a) {
          env.apb_start(true, kRegIntStatus, kIntDrop);
          started = true;
        }
        if (started && launch_seen == 0 && env.pcycle() == p0 + a + 2) launch_seen = env.cycle();
        if (env.cycle() > send_at && !sent) throw TestFail("send cycle passed");
        if (!sent || !started || launch_seen == 0) env.step_edge();
      }
      env.apb_wait(400, "clear of INT_STATUS bit 9");
      env.expect(!env.apb_last_err(), "clear of INT_STATUS bit 9 returned PSLVERR");
      env.run_until([cell] { return cell->state == CellState::kDropped; }, 400, "drop of the trial cell");
      env.run(20);
      const uint32_t status = env.apb_read(kRegIntStatus);
      const int64_t seen = static_cast<int64_t>(effect) - static_cast<int64_t>(cell->ing_cycle - 1 + kStatusLag);
      timed = launch_seen == launch_clk && seen == offset;
      if (!timed) {
        ++untimed;
        std::printf("    trial off its timing: launch at clk %" PRIu64 " (planned %" PRIu64
                    "), drop reported at %" PRIu64 " (planned %" PRIu64 ")\n",
                    launch_seen, launch_clk, cell->ing_cycle, report);
        latency = cell->ing_cycle - send_at;
        continue;
      }
      const bool stays = (status & kIntDrop) != 0;
      const bool want = offset <= 0;
      std::printf("  clear at edge %" PRIu64 ", bit 9 set at edge %" PRIu64
                  " (clear %+d): bit 9 reads %d, expected %d\n",
                  effect, cell->ing_cycle - 1 + kStatusLag, offset, stays ? 1 : 0, want ? 1 : 0);
      if (stays != want) ++wrong;
      env.expect(stays == want, "W1C clear " + std::to_string(offset) + " cycles after the set of INT_STATUS bit 9: " +
                                    "bit reads " + std::to_string(stays ? 1 : 0) + ", expected " +
                                    std::to_string(want ? 1 : 0) + " (interface 8.1, 9.7, 11)");
    }
    env.expect(timed, "no trial with the clear " + std::to_string(offset) + " cycles after the set hit its timing");
  }
  std::printf("  trials with a wrong outcome: %d of 5, trials retried for timing: %d\n", wrong, untimed);
  env.drain(20000);
  env.final_checks();
  env.check_counters();
}

}  // namespace tb
