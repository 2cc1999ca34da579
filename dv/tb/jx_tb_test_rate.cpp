// ============================================================================
// jx_tb_test_rate.cpp : line rate and a full input buffer
// ============================================================================

#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "jx_tb_env.h"

namespace tb {

namespace {

constexpr int kGroupBroadcast = 4095;
constexpr int kBufferCells    = 128;

// Line-rate run: slots in all, slots per permutation, and the cell starts of
// each output left out of the spacing check while the pipeline fills
constexpr int kRateSlots      = 2000;
constexpr int kShiftSlots     = 100;
constexpr int kWarmupStarts   = 8;

bool all_done(const std::vector<Cell*>& cells) {
  return std::all_of(cells.begin(), cells.end(), [](const Cell* c) { return c->state == CellState::kDone; });
}

}  // namespace

// ----------------------------------------------------------------------------
// Every input at one cell per slot
// ----------------------------------------------------------------------------
// Input i sends to output (i + s) mod N, with s stepping every 100 slots, so
// every output takes exactly one cell per slot. The ingress must keep up, so
// no driver ever has more than the cell of the current slot waiting. Every
// output then starts a cell every 12 cycles, which is the egress rate of
// interface section 5.1, and nothing is dropped, held back by XOFF or left
// behind.
void test_line_rate(Env& env) {
  env.opt.tready_prob = 1.0;
  env.opt.gap_prob = 0.0;
  env.opt.credit_load = 255;
  env.power_on_reset();
  env.configure();

  std::vector<std::vector<uint64_t>> starts(static_cast<size_t>(kPorts));
  env.egress_start_hook = [&starts](int port, uint64_t cycle) { starts[static_cast<size_t>(port)].push_back(cycle); };

  uint64_t offered = 0;
  size_t queue_most = 0;
  int xoff_slots = 0;
  for (int slot = 0; slot < kRateSlots; ++slot) {
    const int shift = (slot / kShiftSlots) % kPorts;
    for (int i = 0; i < kPorts; ++i) {
      env.send(env.new_cell(i, env.randint(0, 7), false, (i + shift) % kPorts));
      ++offered;
      queue_most = std::max(queue_most, env.queued(i));
    }
    env.run(kSlot);
    if (env.xoff_level() != 0) ++xoff_slots;
  }
  const uint64_t end_of_offer = env.cycle();
  env.drain(20000);
  env.egress_start_hook = nullptr;
  env.final_checks();
  env.check_counters();

  // Gaps between the cell starts of each output after the first few
  std::map<uint64_t, uint64_t> gaps;
  uint64_t off_slot = 0;
  int first_off_port = -1;
  uint64_t first_off_cycle = 0;
  uint64_t first_off_gap = 0;
  for (int o = 0; o < kPorts; ++o) {
    const std::vector<uint64_t>& s = starts[static_cast<size_t>(o)];
    for (size_t k = kWarmupStarts + 1; k < s.size(); ++k) {
      const uint64_t gap = s[k] - s[k - 1];
      ++gaps[gap];
      if (gap == static_cast<uint64_t>(kSlot)) continue;
      ++off_slot;
      if (first_off_port < 0 || s[k] < first_off_cycle) {
        first_off_port = o;
        first_off_cycle = s[k];
        first_off_gap = gap;
      }
    }
    env.expect(s.size() == static_cast<size_t>(kRateSlots),
               "output " + std::to_string(o) + " started " + std::to_string(s.size()) + " cells, expected " +
                   std::to_string(kRateSlots));
  }

  uint64_t xoff_edges = 0;
  for (int p = 0; p < kPorts; ++p) xoff_edges += env.xoff_rises[p];
  std::printf("  cells offered %" PRIu64 ", delivered %" PRIu64 ", ingress drops %" PRIu64
              ", most cells waiting at a driver %zu, XOFF rises %" PRIu64 ", last cell offered at cycle %" PRIu64 "\n",
              offered, env.cells_delivered, env.drops_seen, queue_most, xoff_edges, end_of_offer);
  std::printf("  gaps between egress cell starts after the first %d of each output:", kWarmupStarts);
  for (const auto& g : gaps) std::printf(" %" PRIu64 "x%" PRIu64, g.first, g.second);
  std::printf("\n");
  if (first_off_port >= 0) {
    std::printf("  first gap other than the slot: output %d, %" PRIu64 " cycles, start at cycle %" PRIu64 "\n",
                first_off_port, first_off_gap, first_off_cycle);
  }

  env.expect(queue_most <= 1, "the ingress fell behind: " + std::to_string(queue_most) + " cells waited at a driver");
  env.expect(env.cells_delivered == offered, "delivered cells differ from the offered cells");
  env.expect(env.drops_seen == 0, "cells dropped at line rate");
  env.expect(xoff_edges == 0 && xoff_slots == 0, "XOFF raised at line rate");
  env.expect(off_slot == 0, std::to_string(off_slot) + " egress cell starts not exactly a slot after the previous one");
}

// ----------------------------------------------------------------------------
// NO_SLOT at a full input buffer
// ----------------------------------------------------------------------------
// Unicast cells fill input buffer 0 while broadcast cells of the other inputs
// take the whole copy capacity of every SC, so no cell of input 0 is read
// out. The port and class limits are at 255, so the admission limit never
// drops first. With 128 cells held, as the switch model counts them, the next
// cell finds no slot at its first beat and is dropped with reason NO_SLOT
// (interface 4.3), counted in CNT_DROP_ERR and flagged in INT_STATUS bit 9.
// The held cells leave once the broadcast cells stop.
void test_no_slot(Env& env) {
  const int target = 0;
  env.set_group(kGroupBroadcast, kAllPorts);
  env.power_on_reset();
  env.configure();
  if (env.model_stored(target) < 0) {
    env.error("no-slot check cannot run: the switch model is not linked");
    return;
  }
  env.apb_write(kRegCtrl, 5u << 4);
  env.apb_write(port_reg(target, kPortLimit), 255u | (255u << 8) | (255u << 16));
  const uint32_t status_before = env.apb_read(kRegIntStatus);
  const uint32_t drop_err_before = env.apb_read(port_reg(target, kCntDropErr));
  env.expect((status_before & kIntDrop) == 0, "INT_STATUS bit 9 set before any drop");
  env.expect(drop_err_before == 0, "CNT_DROP_ERR of the target port not 0 after the reset");

  // One broadcast cell every SC from the other inputs in turn, and the read
  // outs of the target
  bool blocking = true;
  int next_blocker = 1;
  uint64_t broadcasts = 0;
  uint64_t readouts = 0;
  env.sc_hook = [&](const ScRecord& rec) {
    if ((rec.dec_valid >> target) & 1u) ++readouts;
    if (!blocking) return;
    env.send(env.new_cell(next_blocker, env.randint(0, 7), true, kGroupBroadcast));
    ++broadcasts;
    next_blocker = next_blocker % (kPorts - 1) + 1;
  };
  env.run(4 * kSlot);

  // Fill the buffer, both classes to every output
  std::vector<Cell*> held;
  for (int k = 0; k < kBufferCells; ++k) {
    Cell* c = env.new_cell(target, (k & 1) ? 7 : 0, false, (k / 2) % kPorts);
    held.push_back(c);
    env.send(c);
  }
  env.run_until(
      [&] {
        return env.model_stored(target) == kBufferCells &&
               std::all_of(held.begin(), held.end(), [](const Cell* c) { return c->state == CellState::kAdmitted; });
      },
      static_cast<uint64_t>(kBufferCells) * 2 * kSlot, "128 cells held in input buffer 0");
  const uint64_t readouts_filled = readouts;
  const uint32_t status_full = env.apb_read(kRegIntStatus);
  std::printf("  input buffer %d holds %d cells at cycle %" PRIu64 ", %" PRIu64 " broadcast cells sent, %" PRIu64
              " cells of the port read out\n",
              target, env.model_stored(target), env.cycle(), broadcasts, readouts_filled);
  env.expect((status_full & kIntDrop) == 0, "INT_STATUS bit 9 set while the buffer filled without a drop");
  env.expect(env.model_stored(target) == kBufferCells, "input buffer no longer full before the next cell");

  // The next cell finds no slot
  Cell* probe = env.new_cell(target, 7, false, 1);
  probe->expect_drop = kDropNoSlot;
  env.send(probe);
  env.run_until(
      [probe] {
        return probe->state != CellState::kQueued && probe->state != CellState::kSending &&
               probe->state != CellState::kSent;
      },
      64 * kSlot, "the ingress result of the cell after the full buffer");
  const int stored_at_drop = env.model_stored(target);
  env.run(4);
  const uint32_t drop_err = env.apb_read(port_reg(target, kCntDropErr));
  const uint32_t status_drop = env.apb_read(kRegIntStatus);
  std::printf("  cell %d/%u %s with %d cells held, CNT_DROP_ERR %u, INT_STATUS %s\n", probe->input, probe->serial,
              probe->state == CellState::kDropped ? "dropped" : "admitted", stored_at_drop, drop_err,
              hex(status_drop).c_str());
  env.expect(probe->state == CellState::kDropped, "cell sent to the full input buffer was not dropped");
  env.expect(drop_err == drop_err_before + 1, "CNT_DROP_ERR did not count the NO_SLOT drop");
  env.expect((status_drop & kIntDrop) != 0, "INT_STATUS bit 9 not set by the NO_SLOT drop");
  env.expect(readouts == readouts_filled, "input buffer read out before the NO_SLOT drop");

  // The held cells leave once the broadcasts stop
  blocking = false;
  env.drain(40000);
  env.sc_hook = nullptr;
  env.final_checks();
  env.check_counters();
  env.expect(all_done(held), "cells held in the full input buffer not all delivered");
  env.apb_write(kRegIntStatus, kIntDrop);
  env.expect((env.apb_read(kRegIntStatus) & kIntDrop) == 0, "INT_STATUS bit 9 does not clear");
  env.expect(env.drops_seen == 1, std::to_string(env.drops_seen) + " ingress drops, expected the NO_SLOT drop alone");
}

}  // namespace tb
