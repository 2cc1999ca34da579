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
//
// Then two core resets follow each other closely. After a long first reset,
// a second pulse of a few clk cycles starts shortly after edge E of the
// first, and a write of LOSS_TIMEOUT starts near the point where the APB
// side sees the end of the first reset. A write that fails changes nothing
// (section 8.2), so LOSS_TIMEOUT must then read its reset value. A write
// that completes without error has landed either before A of the second
// reset, which then cleared it, or after that reset.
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

  // Back-to-back core resets
  constexpr uint32_t kLossReset = 4096;
  constexpr uint32_t kLossWritten = 0x1234;
  constexpr uint64_t kEdgeE = 7;  // edge E of a long reset, in clk edges after the release
  constexpr int kGapMax = 12;
  constexpr int kWidthMin = 2;
  constexpr int kWidthMax = 8;
  constexpr int kStartMax = 4;
  int pair_failed = 0;
  int pair_failed_waited = 0;
  int pair_kept = 0;
  int pair_cleared = 0;
  for (int gap = 0; gap <= kGapMax; ++gap) {
    for (int width = kWidthMin; width <= kWidthMax; ++width) {
      for (int start = 0; start <= kStartMax; ++start) {
        env.core_reset_assert();
        env.run(40);
        align_pclk(env);
        const uint64_t release = env.cycle();
        const uint64_t pclk_base = env.pcycle();
        env.core_reset_release();

        bool fell = false;
        bool rose = false;
        bool started = false;
        uint64_t fall = 0;
        while (!rose || !started) {
          if (!fell && env.cycle() >= release + kEdgeE + static_cast<uint64_t>(gap)) {
            env.core_reset_assert();
            fell = true;
            fall = env.cycle();
          }
          if (fell && !rose && env.cycle() >= fall + static_cast<uint64_t>(width)) {
            env.core_reset_release();
            rose = true;
          }
          if (!started && env.pcycle() >= pclk_base + static_cast<uint64_t>(start)) {
            env.apb_start(true, kRegLossTimeout, kLossWritten);
            started = true;
          }
          env.step_edge();
        }
        env.apb_wait(400, "write of LOSS_TIMEOUT across two close core resets");
        const bool err = env.apb_last_err();
        const int cycles = env.apb_last_cycles();

        env.run(300);
        bool read_err = false;
        const uint32_t value = env.apb_read(kRegLossTimeout, &read_err) & 0xFFFFu;
        const std::string when = "second reset of " + std::to_string(width) + " clk cycles " +
                                 std::to_string(gap) + " clk cycles after E, write started " +
                                 std::to_string(start) + " pclk edges after the release";
        if (read_err) {
          env.error("read of LOSS_TIMEOUT failed after a " + when);
        } else if (err) {
          ++pair_failed;
          if (cycles > 1) ++pair_failed_waited;
          if (value != kLossReset) {
            env.error("write of LOSS_TIMEOUT failed but took effect, reading " + hex(value) + ", with a " + when);
          }
        } else if (value == kLossWritten) {
          ++pair_kept;
        } else if (value == kLossReset) {
          ++pair_cleared;
        } else {
          env.error("LOSS_TIMEOUT reads " + hex(value) + " after a " + when);
        }
      }
    }
  }
  std::printf("  close resets: writes %d failed (%d after wait states), %d kept, %d cleared by the second reset\n",
              pair_failed, pair_failed_waited, pair_kept, pair_cleared);
  env.expect(pair_failed_waited > 0, "no write was launched between the two resets");

  env.core_reset_assert();
  env.run(40);
  env.core_reset_release();
  env.run(200);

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
