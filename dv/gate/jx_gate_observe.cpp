// ============================================================================
// jx_gate_observe.cpp : port-level observations for the netlist testbench
// ============================================================================

#include "jx_tb_env.h"

#include <algorithm>

namespace tb {

// Core reset release as seen at the ports: the three-stage synchronizer
// plus one cycle for the registered reset fan-out.
constexpr int kResetReleaseCycles = 4;

// A copy seen at egress reached its output buffer in the SC of the frame's
// last beat or earlier, and it is out of the mask of every decision three SCs
// later (phase 0 takes the counts of SC k-3). Three SCs with the longest
// stretch (11 idle cycles) end within this many cycles.
constexpr uint64_t kMaskLagCycles = 3 * (kSc + 11);

// The first copy of a cell at egress shows that the cell has left its input
// buffer. Its copy leaves the congestion counts once no mask can hold it.
void Env::port_delivered(const Cell* cell, int port) {
  if ((cell->delivered >> port) & 1u) return;
  if (cell->delivered == 0) sw_model_->cell_read(cell_key(cell->input, cell->serial));
  port_copies_.push_back(std::make_tuple(cycle_ + kMaskLagCycles, port, cell->cls));
}

// A netlist has no internal monitor, so each cell gets its ingress verdict
// from the switch model in the cycle its last beat is taken. The model runs
// at port level, with the cells not yet seen at egress as the cells that may
// be held, so a verdict is exact only where every read and delivery time
// inside the SC grid gives the same result.
//
// A verdict left to timing (a slot count, limit or threshold within reach of
// the cells that may be held) may be a drop or an admission. The harness
// cannot see a drop reason, so it takes such a cell as admitted with the
// whole fanout, unless the cell is dropped for a reason of its own (LENGTH,
// TUSER, HEADER, GROUP_ECC), which holds at any slot count. The gate-level tests run
// below every threshold, and final_checks prints how many verdicts were left
// to timing. A cell dropped inside that window shows up as missing at the
// drain or in the port counters, so it fails the test.
void Env::port_observe() {
  if (opt.check_model || opt.check_idle_credits) {
    std::printf("[%s] port-only build: SC-level model comparison, idle credit check, "
                "XOFF timing check, EG_CREDIT load timing and bound checkers are not run\n",
                name_.c_str());
    opt.check_model = false;
    opt.check_idle_credits = false;
  }

  // Reset state
  port_release_cycles_ = rst_n_ ? port_release_cycles_ + 1 : 0;
  bool in_reset = port_release_cycles_ < kResetReleaseCycles;

  // Ingress verdicts of the cells completed in this cycle
  std::vector<std::pair<int, IngEvent>> ing;
  std::vector<EnqReport> enq;
  std::vector<int> enq_port;
  if (!in_reset) {
    for (int p = 0; p < kPorts; ++p) {
      for (Cell* cell : drivers_[p].sent) {
        jx::CellIn in;
        in.port = p;
        std::copy(std::begin(cell->header), std::end(cell->header), in.header.begin());
        in.beats = cell->beats;
        in.tuser_last = cell->fault == Fault::kTuser;
        in.tag = cell_key(cell->input, cell->serial);
        jx::IngressVerdict verdict = sw_model_->ingress(in);
        bool own_reason = verdict.reason == kDropLength || verdict.reason == kDropTuser ||
                          verdict.reason == kDropHeader || verdict.reason == kDropGroupEcc;
        if (!verdict.exact) ++port_timed_verdicts_;
        port_held_max_ = std::max(port_held_max_, sw_model_->stored(p, 0) + sw_model_->stored(p, 1));

        IngEvent event;
        event.cls = verdict.cls;
        event.drop = verdict.drop && (verdict.exact || own_reason);
        event.reason = verdict.reason;
        event.pruned = false;
        ing.push_back(std::make_pair(p, event));
        if (!event.drop) {
          EnqReport report;
          report.cls = verdict.cls;
          report.fcn = verdict.exact ? verdict.fcn : popcount(verdict.fanout);
          report.fanout = verdict.exact ? verdict.pruned : verdict.fanout;
          report.cycle = cycle_;
          enq.push_back(report);
          enq_port.push_back(p);
        }
      }
    }
  }

  // Copies out of every mask
  while (!port_copies_.empty() && std::get<0>(port_copies_.front()) <= cycle_) {
    sw_model_->copy_delivered(std::get<1>(port_copies_.front()), std::get<2>(port_copies_.front()));
    port_copies_.pop_front();
  }

  // The model closes an SC every 6 cycles only to take group commits.
  // Its decisions are not compared, because no SC is seen at the ports, but
  // the errors of its port-level counts are.
  if (!in_reset && port_release_cycles_ % kSc == 0) {
    for (const std::string& e : sw_model_->end_sc().errors) model_case("model input check: " + e);
  }

  on_cycle(in_reset, 0, false, false, enq, enq_port, {}, ing, 0, 0);

  // EG_CREDIT load at the edge the interface specifies, so the downstream
  // credit count follows the write. The load edge itself is not observed.
  // The load is queued at the end of the execute cycle and applied by
  // credit_post one cycle later, in the second cycle after the execute cycle.
  if (load_check_port_ >= 0 && load_check_edges_ == 1) port_credit_value_ = apb_req_data_;
  if (load_check_port_ >= 0 && load_check_edges_ == 4) {
    load_next_ |= 1u << load_check_port_;
    load_value_next_[load_check_port_] = port_credit_value_;
  }
  xoff_now_ = in_reset ? 0u : static_cast<uint32_t>(top_->xoff);
}

}  // namespace tb
