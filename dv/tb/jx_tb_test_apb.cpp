// ============================================================================
// jx_tb_test_apb.cpp : register responses and event counts under load
// ============================================================================

#include <array>
#include <cinttypes>
#include <string>

#include "jx_tb_env.h"

namespace tb {

namespace {

constexpr int kSweepCycles = 40;
constexpr int kGroupFirst  = 100;
constexpr int kRateSlots   = 60;

// Runs to just after the next rising pclk edge
void align_pclk(Env& env) {
  uint64_t edge = env.pcycle() + 1;
  while (env.pcycle() < edge) env.step_edge();
}

}  // namespace

// ----------------------------------------------------------------------------
// Core reset landing while a response crosses to the APB side
// ----------------------------------------------------------------------------
// A read of ID and a write of ID (read only) are started at a pclk edge, and
// rst_n falls k clk cycles later, for every k of the sweep. Interface
// sections 8.1, 8.2 and 12.1 allow exactly two outcomes for each access: the
// read returns ID without error, or it fails with PSLVERR and PRDATA 0, and
// the write fails with PSLVERR.
void test_core_reset_response(Env& env) {
  env.power_on_reset();
  env.configure();
  const uint32_t id = kIdBase + kPorts;

  int read_ok = 0;
  int read_failed = 0;
  int read_wrong = 0;
  int write_failed = 0;
  int write_accepted = 0;
  for (int pass = 0; pass < 2; ++pass) {
    const bool write = pass == 1;
    for (int k = 0; k <= kSweepCycles; ++k) {
      align_pclk(env);
      env.apb_start(write, kRegId, 0);
      env.run(static_cast<uint64_t>(k));
      env.core_reset_assert();
      env.apb_wait(400, write ? "write of ID across a core reset" : "read of ID across a core reset");
      const bool err = env.apb_last_err();
      const uint32_t data = env.apb_last_rdata();
      if (write) {
        if (err) {
          ++write_failed;
        } else {
          ++write_accepted;
          env.error("write of ID with rst_n falling " + std::to_string(k) +
                    " clk cycles after its start completed without PSLVERR");
        }
      } else if (err && data == 0) {
        ++read_failed;
      } else if (!err && data == id) {
        ++read_ok;
      } else {
        ++read_wrong;
        env.error("read of ID with rst_n falling " + std::to_string(k) + " clk cycles after its start returned " +
                  hex(data) + " with PSLVERR " + std::to_string(err ? 1 : 0));
      }

      // rst_n low for more than 4 pclk cycles, then past the edge L
      env.run(40);
      env.core_reset_release();
      env.run(200);
    }
  }
  std::printf("  reads: %d returned ID, %d failed, %d wrong; writes of ID: %d failed, %d accepted\n", read_ok,
              read_failed, read_wrong, write_failed, write_accepted);
  env.expect(read_ok > 0 && read_failed > 0, "the sweep did not reach both outcomes of the read");

  env.configure();
  env.expect(env.apb_read(kRegId) == id, "ID does not read back after the sweep");
  env.final_checks();
}

// ----------------------------------------------------------------------------
// Corrected group-table entries looked up at line rate
// ----------------------------------------------------------------------------
// Every port sends one multicast cell per slot to a group of its own whose
// entry holds a single-bit error, and each group names one output, so no
// output is overloaded. Each lookup corrects the entry once, and the test
// plan counts one corrected event per read (word_ecc_single), so
// CNT_ECC_CORR must rise by the number of cells sent.
void test_group_ecc_rate(Env& env) {
  std::array<uint32_t, 32> fanout{};
  for (int i = 0; i < kPorts; ++i) {
    fanout[i] = 1u << ((i + 1) % kPorts);
    env.set_group(kGroupFirst + i, fanout[i]);
  }
  env.opt.allow_admission_drops = true;
  env.power_on_reset();
  env.configure();

  for (int i = 0; i < kPorts; ++i) {
    env.apb_write(kRegEccInject, ecc_inject(kEccTargetGroup, kArrayData, kPatternSingle));
    env.apb_write(kGroupShadow + 4u * static_cast<uint32_t>(kGroupFirst + i), fanout[i]);
  }
  env.apb_write(kRegGtCommit, 1);
  env.run_until([&env] { return (env.apb_read(kRegStatus) & 0x2u) == 0; }, 400000, "commit copy");
  const uint32_t corr_base = env.apb_read(kRegCntEccCorr);
  const uint32_t uncorr_base = env.apb_read(kRegCntEccUncorr);

  uint64_t sent = 0;
  for (int slot = 0; slot < kRateSlots; ++slot) {
    for (int i = 0; i < kPorts; ++i) {
      if (env.queued(i) < 2) {
        env.send(env.new_cell(i, 0, true, kGroupFirst + i));
        ++sent;
      }
    }
    env.run(kSlot);
  }
  env.drain(40000);

  const uint32_t corr = env.apb_read(kRegCntEccCorr) - corr_base;
  const uint32_t uncorr = env.apb_read(kRegCntEccUncorr) - uncorr_base;
  std::printf("  cells sent %" PRIu64 ", CNT_ECC_CORR rose by %u, CNT_ECC_UNCORR by %u\n", sent, corr, uncorr);
  env.expect(corr == sent, "CNT_ECC_CORR rose by " + std::to_string(corr) + " for " + std::to_string(sent) +
                               " lookups of corrected entries");
  env.expect(uncorr == 0, "CNT_ECC_UNCORR rose without an uncorrectable entry");
  env.final_checks();
  env.check_counters();
  env.expect(env.cells_delivered >= sent / 2, "too few cells delivered");
}

}  // namespace tb
