// ============================================================================
// jx_gate_observe.cpp : port-level observations for the netlist testbench
// ============================================================================

#include "jx_tb_env.h"

namespace tb {

// Core reset release as seen at the ports: the three-stage synchronizer
// plus one cycle for the registered reset fan-out.
constexpr int kResetReleaseCycles = 4;

// A netlist has no internal monitor, so each cell gets its ingress verdict
// from the switch model in the cycle its last beat is taken. Verdicts that
// depend on timing inside an SC (limits, congestion, a full input buffer)
// are taken as admitted with the whole fanout, because the gate-level tests
// run below every threshold. A wrong admission then shows up at the egress
// check or in the port counters.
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
        in.tag = (static_cast<uint64_t>(cell->input) << 32) | cell->serial;
        jx::IngressVerdict verdict = sw_model_->ingress(in);

        IngEvent event;
        event.cls = verdict.cls;
        event.drop = verdict.exact && verdict.drop;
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

  // The model closes an SC every 6 cycles only to take group commits.
  // Its decisions are not compared, because no SC is seen at the ports.
  if (!in_reset && port_release_cycles_ % kSc == 0) sw_model_->end_sc();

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
