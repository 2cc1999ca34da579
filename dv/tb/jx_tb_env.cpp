// ============================================================================
// jx_tb_env.cpp : drivers, monitors and scoreboard of the top-level testbench
// ============================================================================

#include "jx_tb_env.h"

#include <algorithm>
#include <cinttypes>
#include <sstream>

#ifndef JX_TB_PORT_ONLY
#include "Vjx_top__Dpi.h"
#include "svdpi.h"
#endif

namespace tb {

static Env* g_env = nullptr;

#ifdef JX_HAVE_SWITCH_MODEL
static_assert(kScUnknown == jx::kMaskScUnknown, "unknown SC differs from the switch model");
#endif

// ----------------------------------------------------------------------------
// Construction
// ----------------------------------------------------------------------------
Env::Env(const std::string& name, uint64_t seed, int argc, char** argv)
    : rng(seed), ctx_(new VerilatedContext), name_(name) {
  ctx_->commandArgs(argc, argv);
  ctx_->fatalOnError(false);
  ctx_->assertOn(false);
  top_.reset(new Vjx_top(ctx_.get(), "top"));
  g_env = this;
  voq_.assign(kPorts * kPorts * 2, 0);
  idle_voq_.assign(kPorts * kPorts * 2, 0);
  sel_queue_.resize(static_cast<size_t>(kPorts * kQueues));
  sel_early_.resize(static_cast<size_t>(kPorts * kQueues));
  cr_this_sc_.assign(kPorts * 2, 0);
  check_ptr_.assign(kQueues, 0);
  for (std::vector<int>& pick : check_pick_) pick.assign(kQueues, -1);
  xoff_thresh.assign(kPorts, 0);
  age_.reset(new AgeCheck(kPorts, kQueues));
  next_clk_ = kClkHalf;
  next_pclk_ = kPclkHalf + 211;
  top_->clk = 0;
  top_->pclk = 0;
  top_->rst_n = 1;
  top_->presetn = 1;
  top_->s_axis_tvalid = 0;
  top_->s_axis_tlast = 0;
  top_->s_axis_tuser = 0;
  top_->m_axis_tready = 0;
  top_->credit_return = 0;
  top_->slot_sync = 0;
  top_->psel = 0;
  top_->penable = 0;
  top_->pwrite = 0;
  top_->paddr = 0;
  top_->pwdata = 0;
  top_->eval();

  // The reset synchronizers set on the level of rst_n and presetn, but the
  // simulator acts on an edge only, so both resets fall after the first
  // evaluation. The synchronized resets are then high before the first clock
  // edge, as in silicon, and every unit reset stage takes 1 at that edge.
  top_->rst_n = 0;
  top_->presetn = 0;
  top_->eval();
#ifdef JX_HAVE_SEL_MODEL
  sel_model_.reset(new jx::SelectorModel(kPorts));
#endif
#ifdef JX_HAVE_SWITCH_MODEL
  sw_model_.reset(new jx::SwitchModel(kPorts));
#endif
#ifdef JX_TB_PORT_ONLY
  sw_model_->set_port_level(true);
#endif
  switch_model_reset();
}

Env::~Env() {
  top_->final();
  g_env = nullptr;
}

bool Env::switch_model_linked() const {
#ifdef JX_HAVE_SWITCH_MODEL
  return true;
#else
  return false;
#endif
}

int Env::model_stored(int port) const {
#ifdef JX_HAVE_SWITCH_MODEL
  return sw_model_->stored(port, 0) + sw_model_->stored(port, 1);
#else
  (void)port;
  return -1;
#endif
}

bool Env::model_linked() const {
#ifdef JX_HAVE_SEL_MODEL
  return true;
#else
  return false;
#endif
}

// Match errors repeat every SC once they start, so only the first few are
// printed and the rest are counted.
void Env::match_error(const std::string& what) {
  if (++match_errors_ <= 20) {
    error(what);
  } else {
    ++errors_;
  }
}

void Env::error(const std::string& what) {
  ++errors_;
  if (errors_ <= 30) {
    std::printf("[%s] ERROR at cycle %" PRIu64 ": %s\n", name_.c_str(), cycle_, what.c_str());
  }
  if (errors_ == 200) throw TestFail("too many errors");
}

// ----------------------------------------------------------------------------
// Time wheel
// ----------------------------------------------------------------------------
void Env::step_edge() {
  if (next_clk_ <= next_pclk_) {
    time_ps_ = next_clk_;
    next_clk_ += kClkHalf;
    if (!clk_level_) {
      clk_rise();
    } else {
      clk_fall();
    }
  } else {
    time_ps_ = next_pclk_;
    next_pclk_ += kPclkHalf;
    if (!pclk_level_) {
      pclk_rise();
    } else {
      pclk_fall();
    }
  }
  if (ctx_->gotError()) {
    ctx_->gotError(false);
    ctx_->gotFinish(false);
    error("assertion failed in the RTL or a bound checker");
  }
  if (ctx_->gotFinish()) throw TestFail("$finish or $stop in the RTL");
}

void Env::run(uint64_t cycles) {
  uint64_t end = cycle_ + cycles;
  while (cycle_ < end) step_edge();
}

void Env::run_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
  uint64_t end = cycle_ + limit;
  while (!done()) {
    if (cycle_ >= end) throw TestFail(std::string("timeout waiting for ") + what);
    step_edge();
  }
}

// ----------------------------------------------------------------------------
// Core clock edges
// ----------------------------------------------------------------------------
void Env::clk_rise() {
  ingress_pre();
  egress_pre();
  if (edge_hook) edge_hook();

  clk_level_ = true;
  top_->clk = 1;
  ++cycle_;
  top_->eval();

  ingress_post();
  credit_post();
  egress_post();
  downstream_post();
#ifdef JX_TB_PORT_ONLY
  port_observe();
#endif

  if (slot_sync_left_ > 0) {
    --slot_sync_left_;
    top_->slot_sync = slot_sync_left_ > 0;
  }

  // Watchdog
  if (outstanding_ == 0) last_progress_ = cycle_;
  if (outstanding_ > 0 && cycle_ - last_progress_ > opt.watchdog) {
    std::ostringstream os;
    os << "watchdog: no cell delivered or resolved for " << opt.watchdog << " cycles with "
       << outstanding_ << " cells outstanding";
    last_progress_ = cycle_;
    throw TestFail(os.str());
  }
  top_->eval();
}

void Env::clk_fall() {
  clk_level_ = false;
  top_->clk = 0;
  top_->eval();
}

// ----------------------------------------------------------------------------
// APB clock edges
// ----------------------------------------------------------------------------
void Env::pclk_rise() {
  bool pready = top_->pready;
  bool pslverr = top_->pslverr;
  uint32_t prdata = top_->prdata;

  pclk_level_ = true;
  top_->pclk = 1;
  ++pcycle_;
  top_->eval();

  if (apb_state_ == 1) {
    top_->penable = 1;
    apb_state_ = 2;
    apb_cycles_ = 1;

    // A write of EG_CREDIT launched on an idle handshake has a known load edge
    const uint64_t idle_after = last_pready_ps_ + 3 * 2 * kPclkHalf + 4 * 2 * kClkHalf;
    if (limit_timed_ && apb_req_write_ && apb_req_addr_ == kRegOutLimit) {
      if (time_ps_ < idle_after) error("timed OUT_LIMIT write launched before the handshake was idle");
      timed_pending_ = true;
      timed_value_ = apb_req_data_;
      timed_effect_ = cycle_ + 4;
    }
    uint32_t offset = (apb_req_addr_ - kPortBase) % kPortStride;
    if (apb_req_write_ && apb_req_addr_ >= kPortBase && apb_req_addr_ < port_reg(kPorts, 0) &&
        offset == kPortCredit && time_ps_ >= idle_after && rst_n_ && !mon_in_reset_) {
      load_check_port_ = static_cast<int>((apb_req_addr_ - kPortBase) / kPortStride);
      load_check_edges_ = 0;
    }
  } else if (apb_state_ == 2) {
    if (pready) {
      last_pready_ps_ = time_ps_;
#ifdef JX_HAVE_SWITCH_MODEL
      if (pslverr && apb_req_write_ && apb_req_addr_ == kRegGtCommit) sw_model_->group_commit_refused();
#endif
      apb_err_ = pslverr;
      apb_rdata_ = prdata;
      apb_done_ = true;
      if (apb_req_write_ && apb_req_addr_ == kRegAge) age_->limit_done(pslverr);
      apb_state_ = 0;
      top_->psel = 0;
      top_->penable = 0;
      top_->pwrite = 0;
    } else {
      ++apb_cycles_;
    }
  }
  if (apb_state_ == 0 && apb_pending_) {
    apb_pending_ = false;
    apb_done_ = false;
    top_->psel = 1;
    top_->penable = 0;
    top_->pwrite = apb_req_write_;
    top_->paddr = apb_req_addr_;
    top_->pwdata = apb_req_data_;
    apb_state_ = 1;
    if (apb_req_write_ && apb_req_addr_ == kRegAge) {
      age_->limit_launch(static_cast<int>(apb_req_data_ & 0xFFFu));
    }
#ifdef JX_HAVE_SWITCH_MODEL
    // From the setup cycle on, lookups may see the new bank
    if (apb_req_write_ && apb_req_addr_ == kRegGtCommit && (apb_req_data_ & 1u)) {
      sw_model_->group_commit_launch();
    }
#endif
  }
  top_->eval();
}

void Env::pclk_fall() {
  pclk_level_ = false;
  top_->pclk = 0;
  top_->eval();
}

void Env::apb_start(bool write, uint32_t addr, uint32_t data) {
  apb_pending_ = true;
  apb_done_ = false;
  apb_req_write_ = write;
  apb_req_addr_ = addr;
  apb_req_data_ = data;
}

void Env::apb_wait(uint64_t limit_pclk, const char* what) {
  uint64_t end = pcycle_ + limit_pclk;
  while (!apb_done_ || apb_pending_ || apb_state_ != 0) {
    if (pcycle_ >= end) {
      std::ostringstream os;
      os << "APB " << what << " at 0x" << std::hex << apb_req_addr_ << " got no PREADY";
      top_->psel = 0;
      top_->penable = 0;
      apb_state_ = 0;
      apb_pending_ = false;
      throw TestFail(os.str());
    }
    step_edge();
  }
}

uint32_t Env::apb_read(uint32_t addr, bool* err) {
  apb_start(false, addr, 0);
  apb_wait(400, "read");
  if (err) {
    *err = apb_err_;
  } else if (apb_err_) {
    std::ostringstream os;
    os << "APB read of 0x" << std::hex << addr << " returned PSLVERR";
    error(os.str());
  }
  return apb_rdata_;
}

void Env::apb_write(uint32_t addr, uint32_t data, bool* err) {
  const bool limit = addr == kRegOutLimit && !limit_timed_;
  if (limit) {
    limit_next_ = {static_cast<int>(data & 0x7Fu), static_cast<int>((data >> 8) & 0x7Fu)};
    limit_pending_ = true;
    limit_until_ = 0;
  }
  apb_start(true, addr, data);
  apb_wait(400, "write");
  if (err) {
    *err = apb_err_;
  } else if (apb_err_) {
    std::ostringstream os;
    os << "APB write of 0x" << std::hex << addr << " returned PSLVERR";
    error(os.str());
  }
  if (apb_err_) {
    if (limit) limit_pending_ = false;
    return;
  }
  if (addr == kRegOutLimit && limit_timed_) return;
  track_class_map(addr, data);
  if (limit && limit_pending_ && limit_followed()) {
    limit_until_ = cycle_ + kLimitFollow;
  } else {
    model_config_write(addr, data);
    if (limit) limit_apply();
  }

  // A two-bit injection into the data array of an output buffer marks the
  // next cell written there bad. Arming again before it fires adds nothing.
  uint32_t target = data & 0xFFu;
  uint32_t array = (data >> kInjectArrayShift) & 7u;
  uint32_t pattern = (data >> kInjectPatternShift) & 0xFFu;
  bool two_bits = pattern == 0 ? (data & kInjectDouble) != 0 : popcount(pattern) == 2;
  if (addr == kRegEccInject && array == kArrayData && two_bits && target >= kEccTargetOutput &&
      target < kEccTargetOutput + kPorts) {
    sinks_[target - kEccTargetOutput].bad_armed = 1;
  }
}

// ----------------------------------------------------------------------------
// OUT_LIMIT writes under traffic
// ----------------------------------------------------------------------------
// The interface fixes the edge at which a write takes effect, not the first
// match that uses the new limit. From the launch of the write until
// kLimitFollow cycles after its PREADY, the checker and the switch model keep
// the old limit until a match comes out as the new limit gives it and not as
// the old one does, and take the new limit from that match on.
bool Env::limit_followed() const {
#if defined(JX_HAVE_SWITCH_MODEL) && !defined(JX_TB_PORT_ONLY)
  return sw_started_ && opt.check_model && !mon_in_reset_;
#else
  return false;
#endif
}

void Env::limit_apply() {
  limit_pending_ = false;
  cfg_out_limit_h = limit_next_[0];
  cfg_out_limit_l = limit_next_[1];
#ifdef JX_HAVE_SWITCH_MODEL
  sw_model_->config().out_class_limit = limit_next_;
#endif
}

void Env::limit_follow(const ScRecord& rec) {
  if (!limit_pending_) return;
  bool take = limit_until_ != 0 && rec.cycle >= limit_until_;
#if defined(JX_HAVE_SWITCH_MODEL) && !defined(JX_TB_PORT_ONLY)
  if (!take && limit_followed()) {
    auto same = [&rec](const jx::ScResult& t) {
      for (int m = 0; m < kPorts; ++m) {
        bool v = (rec.gnt_valid >> m) & 1u;
        if (v != t.match.gnt_valid[static_cast<size_t>(m)]) return false;
        if (v && (t.match.gnt_output[static_cast<size_t>(m)] != rec.gnt_output[m] ||
                  t.match.gnt_class[static_cast<size_t>(m)] != rec.gnt_class[m])) {
          return false;
        }
      }
      return true;
    };
    jx::SwitchModel old_limit(*sw_model_);
    jx::SwitchModel new_limit(*sw_model_);
    new_limit.config().out_class_limit = limit_next_;
    bool new_same = same(new_limit.end_sc());
    bool old_same = same(old_limit.end_sc());
    take = new_same && !old_same;

    // The same grants on different slots leave the limit in use unknown
    bool slots_differ = false;
    for (int o = 0; o < kPorts; ++o) {
      for (int c = 0; c < 2; ++c) {
        slots_differ = slots_differ || old_limit.shared_held(o, c) != new_limit.shared_held(o, c) ||
                       old_limit.reserve_used(o, c) != new_limit.reserve_used(o, c);
      }
    }
    if (new_same && old_same && slots_differ) {
      model_case("SC " + std::to_string(sw_model_->sc()) + " (cycle " + std::to_string(rec.cycle) +
                 "): the match is the same under the old and the new OUT_LIMIT but takes different slots, so the "
                 "limit in use cannot be told");
    }
  }
#endif
  if (take) limit_apply();
}

// Accepted configuration writes reach the whole-switch model as well
void Env::model_config_write(uint32_t addr, uint32_t data) {
#ifdef JX_HAVE_SWITCH_MODEL
  jx::ModelConfig& mc = sw_model_->config();
  if (addr == kRegCtrl) {
    mc.age_enable = (data & 1u) != 0;
    mc.cong_shift = static_cast<int>((data >> 4) & 7u);
  } else if (addr == kRegAge) {
    mc.hold_limit = static_cast<int>((data >> 16) & 0xFFFu);
  } else if (addr == kRegOutLimit) {
    mc.out_class_limit = {static_cast<int>(data & 0x7Fu), static_cast<int>((data >> 8) & 0x7Fu)};
  } else if (addr == kRegLossTimeout) {
    mc.loss_timeout = static_cast<int>(data & 0xFFFFu);
  } else if (addr == kRegGtCommit) {
    if (data & 1u) sw_model_->group_commit();
  } else if (addr >= kGroupShadow && addr < kGroupShadow + 4u * 4096u) {
    sw_model_->group_write(static_cast<int>((addr - kGroupShadow) / 4u), data & ((1u << kPorts) - 1u));
  } else if (addr >= port_reg(0, 0) && addr < port_reg(kPorts, 0)) {
    size_t p = (addr - port_reg(0, 0)) / 0x40u;
    uint32_t off = (addr - port_reg(0, 0)) % 0x40u;
    if (off == kPortCfg) {
      mc.port_enable[p] = (data & 1u) != 0;
      mc.class_map[p] = static_cast<uint8_t>((data >> 8) & 0xFFu);
    } else if (off == kPortLimit) {
      mc.port_limit[p] = static_cast<int>(data & 0xFFu);
      mc.class_limit[p] = {static_cast<int>((data >> 8) & 0xFFu), static_cast<int>((data >> 16) & 0xFFu)};
    } else if (off == kPortXoff) {
      for (size_t c = 0; c < 2; ++c) {
        mc.xoff_on[p][c] = static_cast<int>((data >> (16 * c)) & 0xFFu);
        mc.xoff_off[p][c] = static_cast<int>((data >> (16 * c + 8)) & 0xFFu);
      }
    }
  }
#else
  (void)addr;
  (void)data;
#endif
}

void Env::track_class_map(uint32_t addr, uint32_t data) {
  if (addr < port_reg(0, 0) || addr >= port_reg(kPorts, 0)) return;
  if ((addr - port_reg(0, 0)) % kPortStride != kPortCfg) return;
  class_map_[(addr - port_reg(0, 0)) / kPortStride] = (data >> kClassMapShift) & 0xFFu;
}

// ----------------------------------------------------------------------------
// Resets
// ----------------------------------------------------------------------------
void Env::core_reset_assert() {
  rst_n_ = false;
  top_->rst_n = 0;
  top_->eval();
  drivers_abort();
}

// The line card abandons the cell on the wire and its queued cells
void Env::drivers_abort() {
  uint32_t held = 0;
  for (int p = 0; p < kPorts; ++p) {
    Driver& d = drivers_[p];
    for (Cell* cell : d.queue) {
      cell->state = CellState::kLost;
      --outstanding_;
    }
    d.queue.clear();
    if (opt.hold_on_reset && d.current && d.valid) {
      hold_cut(p);
      held |= 1u << p;
      continue;
    }
    if (d.current) {
      d.current->state = CellState::kLost;
      --outstanding_;
    }
    d.current = nullptr;
    d.valid = false;
  }
  s_valid_ &= held;
  top_->s_axis_tvalid = s_valid_ | ingress_held_;
}

// The source keeps its beat valid through the reset. The switch has lost the
// beats it took before, so the rest of the cell reaches the ingress as a
// cell of its own, which ends early at the tlast of beat 7 (interface 4.3).
void Env::hold_cut(int port) {
  Driver& d = drivers_[port];
  if (d.beat == 0) return;
  Cell* cut = d.current;
  cut->state = CellState::kLost;

  std::unique_ptr<Cell> rest(new Cell);
  rest->input = port;
  rest->serial = ++serial_[port];
  rest->prio = cut->prio;
  rest->cls = cut->cls;
  rest->fault = cut->fault == Fault::kTuser ? Fault::kTuser : Fault::kNone;
  rest->beats = d.nbeats - d.beat;
  rest->expect_drop = rest->beats == kBeats ? -1 : kDropLength;
  rest->state = CellState::kSending;
  const Beat& first = d.image[static_cast<size_t>(std::min<int>(d.beat, static_cast<int>(d.image.size()) - 1))];
  for (int k = 0; k < 16; ++k) rest->header[k] = static_cast<uint8_t>(first[k / 4] >> (8 * (k % 4)));

  d.image.erase(d.image.begin(), d.image.begin() + std::min<int>(d.beat, static_cast<int>(d.image.size()) - 1));
  d.nbeats = rest->beats;
  d.beat = 0;
  d.current = rest.get();
  cells_[cell_key(port, rest->serial)] = std::move(rest);
}

int Env::wire_beat(int port) const {
  const Driver& d = drivers_[port];
  return d.current && d.valid ? d.beat : -1;
}

Cell* Env::wire_cell(int port) const { return drivers_[port].current; }

void Env::core_reset_release() {
  rst_n_ = true;
  top_->rst_n = 1;
  top_->eval();
}

void Env::apb_reset_assert() {
  // An abandoned handshake may run on well past the reset
  last_pready_ps_ = time_ps_ + 6 * 2 * kPclkHalf + 8 * 2 * kClkHalf;
  load_check_port_ = -1;
  presetn_ = false;
  top_->presetn = 0;
  top_->eval();
}

void Env::apb_reset_release() {
  presetn_ = true;
  top_->presetn = 1;
  top_->eval();
}

void Env::power_on_reset() {
  core_reset_assert();
  apb_reset_assert();
  run(40);

  // Checkers start once both synchronized resets are known to be high
  ctx_->assertOn(true);
  apb_reset_release();
  core_reset_release();
  run(8);
}

// Everything inside the switch is gone: cells in flight are lost, counters
// and the scheduling state start again.
void Env::core_state_lost() {
  drivers_abort();
  timed_pending_ = false;
  for (auto& entry : cells_) {
    Cell* cell = entry.second.get();
    if (cell->state == CellState::kSent || cell->state == CellState::kAdmitted) {
      if (cell->state == CellState::kAdmitted && cell->delivered != 0 &&
          (cell->delivered & cell->pruned) != cell->pruned) {
        ++cells_cut_by_reset;
      }
      cell->state = CellState::kLost;
      --outstanding_;
    }
  }
  for (int p = 0; p < kPorts; ++p) {
    Driver& d = drivers_[p];
    d.sent.clear();
    d.sel_cycles.clear();
    d.sel_queues.clear();
    d.sel_wait.clear();
    d.admitted.clear();
    d.enq.clear();
    Sink& s = sinks_[p];
    s.expect_close = true;
    s.returns.clear();
    s.bad_armed = 0;
    for (int c = 0; c < 2; ++c) {
      exp_admit_[p][c] = 0;
      exp_drop_[p][c] = 0;
      exp_tx_[p][c] = 0;
      s.credit[c] = 0;
      credit_shared_[p][c] = 0;
      credit_reserve_[p][c] = 0;
    }
    exp_drop_err_[p] = 0;
    s.presented = false;
  }
  load_check_port_ = -1;
  top_->credit_return = 0;
  credit_now_ = 0;
  std::fill(voq_.begin(), voq_.end(), 0);
  std::fill(cr_this_sc_.begin(), cr_this_sc_.end(), 0);
  std::fill(check_ptr_.begin(), check_ptr_.end(), 0);
  for (std::vector<int>& pick : check_pick_) std::fill(pick.begin(), pick.end(), -1);
  recent_sc_.clear();
  latency_probe_.clear();
  have_prev_sc_ = false;
  match_primed_ = false;
  sc_since_reset_ = 0;
  last_progress_ = cycle_;
#ifdef JX_HAVE_SEL_MODEL
  sel_model_->reset();
  have_prediction_ = false;
  release_prev_ = 0;
  std::fill(std::begin(release_prev_count_), std::end(release_prev_count_), 0);
#endif
  sel_enq_sc_.clear();
  for (auto& queue : sel_queue_) queue.clear();
  for (auto& early : sel_early_) early.clear();
  last_dec_sc_.clear();
  order_undefined_ = false;
  std::fill(idle_voq_.begin(), idle_voq_.end(), 0);
  for (auto& held : idle_held_) held = {0, 0};
  idle_have_prev_ = false;
  class_map_ = reset_class_maps();
  age_->reset();
  switch_model_reset();
}

// ----------------------------------------------------------------------------
// Timed OUT_LIMIT writes
// ----------------------------------------------------------------------------
// The write takes effect at the fourth clk edge after its launch (interface
// 8.1), and the matcher samples the limits at sc_start. The launch is put
// where that edge falls in phases 2 to 4, so a cycle more or less on either
// side cannot move the write to another match. The pclk period is an integer
// 6.006 clk periods, so the phase drifts slowly and the wait can reach a few
// thousand cycles.
void Env::out_limit_write(uint32_t data, const std::function<bool(int)>& first_match) {
  const uint64_t pclk_period = 2 * kPclkHalf;
  const uint64_t clk_period = 2 * kClkHalf;
  const uint64_t idle_after = last_pready_ps_ + 3 * pclk_period + 4 * clk_period;
  const uint64_t limit = cycle_ + 20000;
  for (;;) {
    const uint64_t pcycle = pcycle_;
    while (pcycle_ == pcycle) step_edge();
    if (cycle_ > limit) throw TestFail("no launch of the OUT_LIMIT write in the middle of an SC");
    const uint64_t setup_ps = time_ps_ + pclk_period;
    const uint64_t launch_ps = setup_ps + pclk_period;
    if (setup_ps < idle_after || mon_in_reset_) continue;
    const uint64_t next_rise = clk_level_ ? next_clk_ + kClkHalf : next_clk_;
    const uint64_t rises = launch_ps >= next_rise ? (launch_ps - next_rise) / clk_period + 1 : 0;
    const uint64_t effect = cycle_ + rises + 4;
    const uint64_t sc_first = last_sc_cycle_ - 1;
    const uint64_t phase = (effect - sc_first) % kSc;
    if (phase < 2 || phase > 4) continue;
    const int match = prev_sc_.count + static_cast<int>((effect - sc_first) / kSc) + 1;
    if (!first_match || first_match(match)) break;
  }
  limit_timed_ = true;
  apb_write(kRegOutLimit, data);
  limit_timed_ = false;
  if (!timed_pending_) return;

  // The checks have not yet seen the match after the write
  run_until([this] { return !timed_pending_; }, 4 * kSc, "the match after the OUT_LIMIT write");
}

// Match M_(k-1), held in SC k, took the limits of the sc_start cycle of SC
// k-1, which is the cycle before prev_sc_.cycle.
void Env::timed_take() {
  if (!timed_pending_ || !have_prev_sc_ || prev_sc_.cycle < timed_effect_ + 1) return;
  timed_pending_ = false;
  ++out_limit_timed;
  out_limit_cycle = timed_effect_;
  const int high = static_cast<int>(timed_value_ & 0x7Fu);
  const int low = static_cast<int>((timed_value_ >> 8) & 0x7Fu);
  for (int c = 0; c < 2; ++c) {
    int held = 0;
    for (int o = 0; o < kPorts; ++o) held = std::max(held, credit_shared_[o][c]);
    if ((c == 0 ? high : low) < held) ++out_limit_below[c];
  }
  cfg_out_limit_h = high;
  cfg_out_limit_l = low;
  model_config_write(kRegOutLimit, timed_value_);
}

// ----------------------------------------------------------------------------
// Configuration
// ----------------------------------------------------------------------------
uint32_t Env::group(int group) const {
  auto it = groups_.find(group);
  return it == groups_.end() ? 0u : it->second;
}

// The write waits for an idle handshake, so its load edge is known
void Env::load_credits(int port, int high, int low) {
  while (time_ps_ < last_pready_ps_ + 3 * 2 * kPclkHalf + 4 * 2 * kClkHalf) step_edge();
  apb_write(port_reg(port, kPortCredit),
            static_cast<uint32_t>(high & 0xFF) | (static_cast<uint32_t>(low & 0xFF) << 8));
}

void Env::configure() {
  // Wait for the core to leave reset and the group table to initialize
  run_until([this] { return !mon_in_reset_; }, 2000, "core reset release");
  uint64_t end = cycle_ + 40000;
  for (;;) {
    bool err = false;
    uint32_t status = apb_read(kRegStatus, &err);
    if (!err && (status & 0x6u) == 0) break;
    if (cycle_ > end) throw TestFail("group table init stays busy");
    run(64);
  }

  uint32_t id = apb_read(kRegId);
  expect(id == kIdBase + kPorts, "ID register reads wrong value");

  apb_write(kRegCtrl, (cfg_age_enable ? 1u : 0u) | (2u << 4));
  apb_write(kRegAge, 256u | (static_cast<uint32_t>(cfg_hold_limit) << 16));
  apb_write(kRegOutLimit, static_cast<uint32_t>(cfg_out_limit_h) |
                              (static_cast<uint32_t>(cfg_out_limit_l) << 8));
  for (int p = 0; p < kPorts; ++p) {
    apb_write(port_reg(p, kPortCfg),
              ((cfg_port_enable >> p) & 1u) | ((cfg_class_map & 0xFFu) << 8));
    apb_write(port_reg(p, kPortLimit), static_cast<uint32_t>(cfg_port_limit) |
                                           (static_cast<uint32_t>(cfg_class_limit_h) << 8) |
                                           (static_cast<uint32_t>(cfg_class_limit_l) << 16));
    if (xoff_thresh[p] != 0) apb_write(port_reg(p, kPortXoff), xoff_thresh[p]);
    load_credits(p, opt.credit_load, opt.credit_load);
  }

  // Group table
  if (!groups_.empty()) {
    for (const auto& g : groups_) apb_write(kGroupShadow + 4u * g.first, g.second);
    apb_write(kRegGtCommit, 1);
    uint64_t limit = cycle_ + 200000;
    for (;;) {
      run(200);
      bool err = false;
      uint32_t status = apb_read(kRegStatus, &err);
      if (!err && (status & 0x2u) == 0) break;
      if (cycle_ > limit) throw TestFail("group table commit stays busy");
    }
    int checked = 0;
    for (const auto& g : groups_) {
      if (checked++ >= 8) break;
      uint32_t v = apb_read(kGroupActive + 4u * g.first);
      expect(v == g.second, "active group entry differs from the committed shadow");
    }
  }
  last_progress_ = cycle_;
}

// ----------------------------------------------------------------------------
// Cells
// ----------------------------------------------------------------------------
Cell* Env::new_cell(int input, int prio, bool mcast, int dest, Fault fault) {
  std::unique_ptr<Cell> cell(new Cell);
  cell->input = input;
  cell->serial = ++serial_[input];
  cell->prio = prio & 7;
  cell->cls = class_of(input, cell->prio);
  cell->mcast = mcast;
  cell->dest = dest;
  cell->fault = fault;
  cell->may_drop = opt.allow_admission_drops;

  uint8_t* h = cell->header;
  h[0] = static_cast<uint8_t>((1u << 4) | (mcast ? 8u : 0u) | static_cast<uint32_t>(cell->prio));
  h[1] = static_cast<uint8_t>(dest & 0xFF);
  h[2] = static_cast<uint8_t>((dest >> 8) & 0x0F);
  h[3] = static_cast<uint8_t>(input);
  h[4] = static_cast<uint8_t>(cell->serial);
  h[5] = static_cast<uint8_t>(cell->serial >> 8);
  h[6] = static_cast<uint8_t>(cell->serial >> 16);
  h[7] = static_cast<uint8_t>(cell->serial >> 24);
  for (int k = 8; k < 14; ++k) h[k] = static_cast<uint8_t>(payload_word(input, cell->serial, 1000 + k));
  h[14] = 0;
  switch (fault) {
    case Fault::kVersion: h[0] = static_cast<uint8_t>((h[0] & 0x0F) | 0x20); break;
    case Fault::kReserved0: h[2] |= 0x40; break;
    case Fault::kReserved1: h[14] = 0x01; break;
    default: break;
  }
  h[15] = crc8(h, 15);
  if (fault == Fault::kCrc) h[15] ^= 0x10;

  // Expected outcome
  if (mcast) {
    cell->fanout = group(dest);
  } else {
    cell->fanout = dest < kPorts ? (1u << dest) : 0u;
  }
  bool header_bad = fault == Fault::kVersion || fault == Fault::kCrc ||
                    fault == Fault::kReserved0 || fault == Fault::kReserved1 ||
                    fault == Fault::kDest || (!mcast && dest >= kPorts);
  if (fault == Fault::kDest) {
    cell->dest = kPorts + (dest % (4096 - kPorts));
    h[1] = static_cast<uint8_t>(cell->dest & 0xFF);
    h[2] = static_cast<uint8_t>((cell->dest >> 8) & 0x0F);
    h[15] = crc8(h, 15);
    cell->fanout = 0;
  }
  if (fault == Fault::kShort) cell->beats = 5;
  if (fault == Fault::kLong) cell->beats = 10;

  if (!((cfg_port_enable >> input) & 1u)) {
    cell->expect_drop = kDropDisabled;
  } else if (fault == Fault::kShort || fault == Fault::kLong) {
    cell->expect_drop = kDropLength;
  } else if (fault == Fault::kTuser) {
    cell->expect_drop = kDropTuser;
  } else if (header_bad) {
    cell->expect_drop = kDropHeader;
  } else if (cell->fanout == 0) {
    cell->expect_drop = kDropEmpty;
  }

  Cell* raw = cell.get();
  cells_[cell_key(input, cell->serial)] = std::move(cell);
  return raw;
}

void Env::send(Cell* cell) {
  drivers_[cell->input].queue.push_back(cell);
  ++outstanding_;
}

void Env::hold_ingress(uint32_t ports) {
  ingress_held_ = ports & kAllPorts;
  top_->s_axis_tvalid = s_valid_ | ingress_held_;
  top_->eval();
}

void Env::write_off(Cell* cell) {
  if (cell->state != CellState::kAdmitted) return;
  cell->state = CellState::kLost;
  --outstanding_;
}

void Env::pulse_slot_sync(int width) {
  slot_sync_left_ = width + 1;
  top_->slot_sync = 1;
}

// ----------------------------------------------------------------------------
// Ingress drivers
// ----------------------------------------------------------------------------
void Env::ingress_pre() {
  uint32_t ready = static_cast<uint32_t>(top_->s_axis_tready);
  s_fire_ = s_valid_ & ready;
}

void Env::ingress_post() {
  uint32_t valid = 0;
  uint32_t last = 0;
  uint32_t user = 0;
  for (int p = 0; p < kPorts; ++p) {
    Driver& d = drivers_[p];
    if ((s_fire_ >> p) & 1u) {
      ++d.beat;
      if (d.beat == 1) {
        d.current->accept_cycle = cycle_;
#ifdef JX_HAVE_SWITCH_MODEL
        if (sw_started_) d.current->accept_sc = sw_model_->sc();
#endif
      }
      if (d.beat == d.nbeats) {
        d.current->state = CellState::kSent;
        d.sent.push_back(d.current);
        d.current = nullptr;
        last_progress_ = cycle_;
      }
    }
    // A source that holds its beat keeps it through a core reset
    bool hold = opt.hold_on_reset && d.current && d.valid;
    if (!rst_n_ && !hold) continue;

    // Hold a beat that was not taken
    if (d.current && d.valid && !((s_fire_ >> p) & 1u)) {
      valid |= 1u << p;
    } else {
      d.valid = false;
      if (!d.current && !d.queue.empty()) {
        Cell* next = d.queue.front();
        bool blocked = opt.honor_xoff && ((xoff_now_ >> (2 * p + next->cls)) & 1u);
        if (!blocked) {
          d.queue.pop_front();
          d.current = next;
          d.current->state = CellState::kSending;
          d.image = cell_image(*next);
          d.nbeats = next->beats;
          d.beat = 0;
        }
      }
      if (d.current && uniform() >= opt.gap_prob) {
        d.valid = true;
        valid |= 1u << p;
      }
    }
    if ((valid >> p) & 1u) {
      const Beat& beat = d.image[static_cast<size_t>(std::min(d.beat, static_cast<int>(d.image.size()) - 1))];
      for (int w = 0; w < kBeatWords; ++w) top_->s_axis_tdata[p * kBeatWords + w] = beat[w];
      if (d.beat == d.nbeats - 1) {
        last |= 1u << p;
        if (d.current->fault == Fault::kTuser) user |= 1u << p;
      }
    }
  }
  s_valid_ = valid;
  top_->s_axis_tvalid = valid | ingress_held_;
  top_->s_axis_tlast = last;
  top_->s_axis_tuser = user;
}

// ----------------------------------------------------------------------------
// Egress monitors
// ----------------------------------------------------------------------------
void Env::egress_pre() {
  uint32_t valid = static_cast<uint32_t>(top_->m_axis_tvalid);
  m_fire_ = valid & m_ready_;

  // The first cycle of a first beat takes the credit of its cell. The closing
  // beat after a reset takes none.
  for (int p = 0; p < kPorts; ++p) {
    Sink& s = sinks_[p];
    take_class_[p] = -1;
    if (!((valid >> p) & 1u) || !s.beats.empty() || s.presented || s.expect_close) continue;
    uint32_t w0 = top_->m_axis_tdata[p * kBeatWords];
    uint32_t w4 = top_->m_axis_tdata[p * kBeatWords + 4];
    uint32_t w5 = top_->m_axis_tdata[p * kBeatWords + 5];
    const int input = static_cast<int>((w4 >> 8) & 0xFFu);
    int cls = input < kPorts ? class_of(input, static_cast<int>(w0 & 7u)) : static_cast<int>((0x0Fu >> (w0 & 7u)) & 1u);
    auto it = cells_.find(cell_key((w4 >> 8) & 0xFFu, w5));
    if ((w4 >> 16) == kTagMagic && it != cells_.end()) cls = it->second->cls;
    take_class_[p] = cls;
    s.presented = true;
  }
  egress_spacing();
  m_last_ = static_cast<uint32_t>(top_->m_axis_tlast);
  m_user_ = static_cast<uint32_t>(top_->m_axis_tuser);
  for (int p = 0; p < kPorts; ++p) {
    if ((m_fire_ >> p) & 1u) {
      for (int w = 0; w < kBeatWords; ++w) m_data_[p][w] = top_->m_axis_tdata[p * kBeatWords + w];
    }
  }
  egress_hold(valid);
}

// While m_axis_tvalid is 0, m_axis_tdata holds the last beat sent, or 0 after
// a core reset until the first beat (interface section 5.1). No rule covers
// the span from the fall of rst_n until the core has left reset, and after a
// pulse too short to reset the core the port is checked again from its next
// beat.
void Env::egress_hold(uint32_t valid) {
  if (!rst_n_ || mon_in_reset_) {
    hold_window_ = true;
    hold_window_reset_ = hold_window_reset_ || mon_in_reset_;
  } else if (hold_window_) {
    hold_window_ = false;
    for (int p = 0; p < kPorts; ++p) {
      Sink& s = sinks_[p];
      s.held.fill(0);
      s.held_known = hold_window_reset_;
      s.held_reset = hold_window_reset_;
      s.held_reported = false;
    }
    hold_window_reset_ = false;
  }

  for (int p = 0; p < kPorts; ++p) {
    Sink& s = sinks_[p];
    if ((m_fire_ >> p) & 1u) {
      s.held = m_data_[p];
      s.held_known = true;
      s.held_reset = s.held_reset && std::all_of(s.held.begin(), s.held.end(), [](uint32_t w) { return w == 0; });
      s.held_reported = false;
      continue;
    }
    if (hold_window_ || ((valid >> p) & 1u) || !s.held_known) continue;
    ++hold_checks;
    if (s.held_reset) ++hold_zero_checks;
    int differs = -1;
    for (int w = 0; w < kBeatWords && differs < 0; ++w) {
      if (top_->m_axis_tdata[p * kBeatWords + w] != s.held[static_cast<size_t>(w)]) differs = w;
    }
    if (differs < 0 || s.held_reported) continue;
    s.held_reported = true;
    error("egress port " + std::to_string(p) + " changed m_axis_tdata word " + std::to_string(differs) +
          " to " + hex(top_->m_axis_tdata[p * kBeatWords + differs]) + " with m_axis_tvalid 0, expected " +
          hex(s.held[static_cast<size_t>(differs)]) + (s.held_reset ? " before the first cell after a core reset" : ""));
  }
}

// Cell starts at one egress port are a slot or more apart (interface 5.1),
// unless the previous cell was held up by a credit wait at its first beat, by
// m_axis_tready or by a stretch of the slot grid. The next cell may then start
// right after the last beat of that one. A credit wait only follows an
// EG_CREDIT load below the cells requested and not yet started, so a cell is
// taken to have waited when its class had no credit in the cycle before it
// was presented and it is among the cells of its class pending at the port at
// such a load. A stretch is taken to hold up a cell that started within two
// slots after it. The cells that follow a held-up one closely are let through
// as well, until a gap of a slot shows that the port is back on its requests.
void Env::egress_spacing() {
  if (!rst_n_ || mon_in_reset_) {
    spacing_.fill(Spacing{});
    return;
  }
  for (int p = 0; p < kPorts; ++p) {
    Spacing& sp = spacing_[p];
    const Sink& s = sinks_[p];
    const bool load = (load_now_ >> p) & 1u;

    // Short load
    if (load) {
      std::array<int, 2> pending{};
      for (const auto& entry : cells_) {
        const Cell* cell = entry.second.get();
        if (cell->state == CellState::kAdmitted && ((cell->pruned >> p) & 1u) && !((cell->delivered >> p) & 1u)) {
          ++pending[static_cast<size_t>(cell->cls)];
        }
      }
      for (int c = 0; c < 2; ++c) {
        int value = static_cast<int>((load_value_[p] >> (8 * c)) & 0xFFu);
        if (value < pending[c]) sp.wait_left[c] = std::max(sp.wait_left[c], pending[c]);
      }
    }

    // Gap to the previous start
    const int cls = take_class_[p];
    if (cls >= 0) {
      bool follows = false;
      if (sp.started) {
        const uint64_t gap = cycle_ - sp.last_start;
        const bool prev_held = sp.held;
        const bool held_up = sp.backlog || prev_held;
        const uint64_t least = held_up ? kBeats : kSlot;
        ++spacing_checks;
        if (held_up) ++spacing_waived;
        if (gap < least) {
          error("egress port " + std::to_string(p) + " started a cell " + std::to_string(gap) +
                " cycles after the previous one, below the " + std::to_string(least) + "-cycle spacing" +
                (held_up ? " after a held-up cell" : " of the slot"));
        }
        follows = held_up && (gap < static_cast<uint64_t>(kSlot) || prev_held);
      }
      const bool after_stretch = stretched_ && cycle_ <= last_stretch_cycle_ + 2 * kSlot;
      sp.backlog = follows || after_stretch || (sp.no_credit[cls] && sp.wait_left[cls] > 0);
      sp.held = false;
      if (sp.wait_left[cls] > 0) --sp.wait_left[cls];
      sp.started = true;
      sp.last_start = cycle_;
      if (egress_start_hook) egress_start_hook(p, cycle_);
    }

    // Beat held by the sink
    if (((top_->m_axis_tvalid >> p) & 1u) && !((m_ready_ >> p) & 1u)) sp.held = true;

    // Credit of this cycle, as the next start sees it
    for (int c = 0; c < 2; ++c) {
      int base = load ? static_cast<int>((load_value_[p] >> (8 * c)) & 0xFFu) : s.credit[c];
      sp.no_credit[c] = base <= 0;
    }
  }
}

void Env::egress_post() {
  for (int p = 0; p < kPorts; ++p) {
    if (!((m_fire_ >> p) & 1u)) continue;
    Sink& s = sinks_[p];
    if (s.beats.empty()) s.first_cycle = cycle_;
    s.beats.push_back(m_data_[p]);
    s.tuser.push_back((m_user_ >> p) & 1);
    s.tlast.push_back((m_last_ >> p) & 1);
    if ((m_last_ >> p) & 1u) {
      frame_done(p, s.beats, s.tuser, s.tlast, s.first_cycle);
      s.presented = false;
      s.beats.clear();
      s.tuser.clear();
      s.tlast.clear();
    } else if (s.beats.size() > static_cast<size_t>(kBeats)) {
      error("egress port " + std::to_string(p) + " frame runs past 8 beats");
      s.presented = false;
      s.beats.clear();
      s.tuser.clear();
      s.tlast.clear();
    }
  }
  uint32_t ready = 0;
  for (int p = 0; p < kPorts; ++p) {
    if (opt.tready_prob >= 1.0 || uniform() < opt.tready_prob) ready |= 1u << p;
  }
  m_ready_ = ready;
  top_->m_axis_tready = ready;
}

void Env::frame_done(int port, std::vector<Beat>& beats, std::vector<int>& tuser,
                     std::vector<int>& tlast, uint64_t first_cycle) {
  (void)tlast;
  Sink& s = sinks_[port];
  std::string where = "egress port " + std::to_string(port) + ": ";

  // Closing beat after a core reset
  if (s.expect_close) {
    const Beat& last = beats.back();
    bool zero = std::all_of(last.begin(), last.end(), [](uint32_t w) { return w == 0; });
    if (tuser.back() && zero) {
      s.expect_close = false;
      s.closed_once = true;
      return;
    }
    error(where + "first frame after reset is not the closing beat (tlast, tuser, zero data)");
    s.expect_close = false;
  }

  if (beats.size() != static_cast<size_t>(kBeats)) {
    error(where + "frame of " + std::to_string(beats.size()) + " beats");
    return;
  }
  for (int b = 0; b < kBeats - 1; ++b) {
    if (tuser[b]) error(where + "tuser set before the last beat");
  }
  bool bad = tuser[kBeats - 1] != 0;
  if (bad && s.bad_armed == 0) error(where + "tuser set on a cell without injected errors");
  if (bad && s.bad_armed > 0) {
    --s.bad_armed;
    ++bad_frames;
  }

  // Tag. A bad frame may have lost it, so the cell is then found by its data.
  const Beat& b0 = beats[0];
  uint32_t magic = b0[4] >> 16;
  int input = static_cast<int>((b0[4] >> 8) & 0xFF);
  uint32_t serial = b0[5];
  Cell* cell = nullptr;
  if (magic == kTagMagic && input < kPorts) {
    auto it = cells_.find(cell_key(input, serial));
    if (it != cells_.end()) cell = it->second.get();
  }
  if (bad && (!cell || cell->state != CellState::kAdmitted)) cell = bad_frame_cell(port, beats);
  if (!cell) {
    error(where + (magic == kTagMagic && input < kPorts ? "cell with an unknown tag" : "cell without a valid tag"));
    return;
  }
  input = cell->input;
  serial = cell->serial;
  std::string id = "cell " + std::to_string(input) + "/" + std::to_string(serial) + " at " + where;

  // Data. A bad frame may differ in one output-buffer word, two beats.
  std::vector<Beat> image = cell_image(*cell);
  if (!bad && image_checksum(beats) != beats[kBeats - 1][kBeatWords - 1]) error(id + "checksum mismatch");
  int word_bad = -1;
  for (int b = 0; b < kBeats; ++b) {
    if (beats[b] == image[b]) continue;
    if (bad && (word_bad < 0 || word_bad == b / 2)) {
      word_bad = b / 2;
      continue;
    }
    error(id + "data differs in beat " + std::to_string(b));
    break;
  }
  if (bad) bad_word[port] = word_bad;

  // Exactly once, within the admitted fanout
  if (cell->state == CellState::kLost) {
    error(id + "delivered after a core reset cleared it");
    return;
  }
  if (cell->state != CellState::kAdmitted) {
    error(id + "delivered but not admitted");
    return;
  }
  if (!((cell->pruned >> port) & 1u)) error(id + "output outside the admitted fanout");
  if ((cell->delivered >> port) & 1u) error(id + "delivered twice");
#ifdef JX_TB_PORT_ONLY
  port_delivered(cell, port);
#endif
  cell->delivered |= 1u << port;
  cell->first_beat[port] = first_cycle;

  // Order per (input, output, class) within one FCN queue: the selector may
  // take a larger FCN ahead of an older cell of a smaller one
  auto key = std::make_tuple(input, port, cell->cls * 64 + popcount(cell->fanout));
  auto last = last_serial_.find(key);
  if (last != last_serial_.end() && static_cast<int64_t>(serial) <= last->second) {
    error(id + "out of order after serial " + std::to_string(last->second));
  }
  last_serial_[key] = serial;

  // Order of copy decisions per (input, output, class). One decision takes at
  // most one cell of an input, so the SC counts of its cells never repeat.
  // Between a fatal event and the core reset the order is undefined.
#ifndef JX_TB_PORT_ONLY
  if (!order_undefined_) {
    if (cell->dec_sc < 0) {
      error(id + "delivered before its copy decision was seen");
    } else {
      auto dec_key = std::make_tuple(input, port, cell->cls);
      auto dec_last = last_dec_sc_.find(dec_key);
      if (dec_last != last_dec_sc_.end() && cell->dec_sc < dec_last->second) {
        error(id + "decided in SC " + std::to_string(cell->dec_sc) + " but delivered after a cell of class " +
              std::to_string(cell->cls) + " decided in SC " + std::to_string(dec_last->second));
      }
      last_dec_sc_[dec_key] = cell->dec_sc;
      ++decision_order_checks;
    }
  }
#endif

  int delay = randint(opt.credit_delay_min, opt.credit_delay_max);
  s.returns.push_back(std::make_pair(cycle_ + static_cast<uint64_t>(delay), cell->cls));

  ++exp_tx_[port][cell->cls];
  ++copies_delivered;
  if (measure_window) ++window_copies_delivered;
  last_progress_ = cycle_;
  if ((cell->delivered & cell->pruned) == cell->pruned) {
    cell->state = CellState::kDone;
    --outstanding_;
    ++cells_delivered;
    if (popcount(cell->pruned) == kPorts) {
      uint64_t lo = UINT64_MAX;
      uint64_t hi = 0;
      for (int o = 0; o < kPorts; ++o) {
        lo = std::min(lo, cell->first_beat[o]);
        hi = std::max(hi, cell->first_beat[o]);
      }
      skews.push_back(hi - lo);
    }
    if (popcount(cell->fanout) == 1 && cell->first_sc_cycle != 0) {
      latencies.push_back(first_cycle - cell->first_sc_cycle);
      sel_latencies.push_back(first_cycle - cell->first_sc_cycle);
      latency_cells.push_back(cell);
      if (cell->enq_sc_cycle != 0) enq_latencies.push_back(first_cycle - cell->enq_sc_cycle);
    }
  }
}

// The admitted cell, not yet seen at this port, whose image the frame matches
// outside one word
Cell* Env::bad_frame_cell(int port, const std::vector<Beat>& beats) {
  for (auto& entry : cells_) {
    Cell* cell = entry.second.get();
    if (cell->state != CellState::kAdmitted || !((cell->pruned >> port) & 1u)) continue;
    if ((cell->delivered >> port) & 1u) continue;
    std::vector<Beat> image = cell_image(*cell);
    int words = 0;
    for (int w = 0; w < kBeats / 2; ++w) {
      if (beats[2 * w] != image[2 * w] || beats[2 * w + 1] != image[2 * w + 1]) ++words;
    }
    if (words <= 1) return cell;
  }
  return nullptr;
}

// Downstream credit counts, clk cycle by clk cycle (interface section 5.3):
// count' = min(255, base + return) - take, where base is the loaded value in
// the cycle of a load. A first beat may only be presented on a base above 0.
void Env::credit_post() {
  if (rst_n_ && !mon_in_reset_) {
    for (int p = 0; p < kPorts; ++p) {
      Sink& s = sinks_[p];
      for (int c = 0; c < 2; ++c) {
        int base = (load_now_ >> p) & 1u ? static_cast<int>((load_value_[p] >> (8 * c)) & 0xFFu) : s.credit[c];
        int take = take_class_[p] == c ? 1 : 0;
        if (take && base <= 0) {
          error("egress port " + std::to_string(p) + " class " + std::to_string(c) +
                " presented a first beat without a downstream credit");
        }
        int ret = static_cast<int>((credit_now_ >> (2 * p + c)) & 1u);
        s.credit[c] = std::min(255, base + ret) - take;
      }
    }
  }

  // The load of a write launched on an idle handshake falls in the clk cycle
  // after its execute cycle, which ends at the fourth clk edge after the launch
  if (load_check_port_ >= 0) {
    ++load_check_edges_;
    bool loaded = (load_now_ >> load_check_port_) & 1u;
    if (loaded || load_check_edges_ > 6) {
      ++credit_loads_timed;
      if (load_check_edges_ != 6) {
        error("EG_CREDIT of port " + std::to_string(load_check_port_) + " loaded at clk edge " +
              (loaded ? std::to_string(load_check_edges_) : std::string("none")) +
              " after the launch, expected edge 6");
      }
      load_check_port_ = -1;
    }
  }
  load_now_ = load_next_;
  load_value_ = load_value_next_;
  load_next_ = 0;
}

// Credit returns: one pulse per (port, class) and cycle at most
void Env::downstream_post() {
  uint32_t pulses = 0;
  if (rst_n_) {
    for (int p = 0; p < kPorts; ++p) {
      if (hold_returns[p]) continue;
      Sink& s = sinks_[p];
      bool used[2] = {false, false};
      for (auto it = s.returns.begin(); it != s.returns.end();) {
        if (it->first <= cycle_ && !used[it->second]) {
          used[it->second] = true;
          pulses |= 1u << (2 * p + it->second);
          it = s.returns.erase(it);
        } else {
          ++it;
        }
      }
    }
  }
  credit_now_ = pulses;
  top_->credit_return = pulses;
}

// ----------------------------------------------------------------------------
// Ingress results and enqueues
// ----------------------------------------------------------------------------
void Env::pair_enq(int port) {
  Driver& d = drivers_[port];
  while (!d.admitted.empty() && !d.enq.empty()) {
    Cell* cell = d.admitted.front();
    EnqReport rep = d.enq.front();
    d.admitted.pop_front();
    d.enq.pop_front();
    std::string id = "cell " + std::to_string(cell->input) + "/" + std::to_string(cell->serial) + ": ";

    // A lookup across a group-table swap may have read the other bitmap
    auto fits = [&rep](uint32_t fanout) {
      return rep.fcn == popcount(fanout) && (rep.fanout & ~fanout) == 0;
    };
    if (cell->alt_fanout != 0 && !fits(cell->fanout) && fits(cell->alt_fanout)) {
      std::swap(cell->fanout, cell->alt_fanout);
    }
    expect(rep.cls == cell->cls, id + "enqueued in the wrong class");
    expect(rep.fcn == popcount(cell->fanout), id + "enqueued with the wrong FCN");
    expect((rep.fanout & ~cell->fanout) == 0, id + "enqueued fanout outside the group");
    expect(rep.fanout != 0, id + "enqueued with an empty fanout");
    cell->pruned = rep.fanout;
    cell->enq_cycle = rep.cycle;
    if (!d.sel_cycles.empty()) {
      cell->sel_cycle = d.sel_cycles.front();
      d.sel_cycles.pop_front();
      sel_file(port, cell, d.sel_queues.front());
      d.sel_queues.pop_front();
      latency_mark(cell);
    } else {
      d.sel_wait.push_back(cell);
    }
#ifdef JX_HAVE_SWITCH_MODEL
    if (sw_started_) {
      jx::CellIn in;
      in.port = port;
      std::copy(std::begin(cell->header), std::end(cell->header), in.header.begin());
      in.beats = cell->beats;
      in.tuser_last = cell->fault == Fault::kTuser;
      in.tag = cell_key(cell->input, cell->serial);
      in.mask_sc = rep.mask_sc;
      in.first_beat_sc = cell->accept_sc;
      // Drops take their mask from the cycle of the ingress event, which is
      // the cycle of the enqueue report for an admitted cell
      if (rep.cycle != cell->ing_cycle) {
        model_case("cell " + std::to_string(cell->input) + "/" + std::to_string(cell->serial) +
                   " enqueued " + std::to_string(static_cast<int64_t>(rep.cycle - cell->ing_cycle)) +
                   " cycles after its ingress event");
      }
      jx::IngressVerdict seen;
      seen.drop = false;
      seen.cls = rep.cls;
      seen.fanout = cell->fanout;
      seen.pruned = rep.fanout;
      seen.fcn = rep.fcn;
      jx::IngressVerdict v = sw_model_->ingress(in, &seen);
      if (v.mismatch) {
        model_case("ingress of cell " + std::to_string(cell->input) + "/" +
                   std::to_string(cell->serial) + ": model class " + std::to_string(v.cls) +
                   " fcn " + std::to_string(v.fcn) + " pruned " + std::to_string(v.pruned) +
                   ", observed class " + std::to_string(rep.cls) + " fcn " +
                   std::to_string(rep.fcn) + " pruned " + std::to_string(rep.fanout));
      }
      ++sw_admitted_[port];
      switch_model_flush(port);
    }
#endif
    cell->state = CellState::kAdmitted;
    if (rep.fanout != cell->fanout) cong_pruned[port] += popcount(cell->fanout & ~rep.fanout);
    if (rep.fanout == 0) {
      cell->state = CellState::kDone;
      --outstanding_;
    } else {
      for (uint64_t sc : recent_sc_) {
        if (sc > cell->enq_cycle) {
          cell->enq_sc_cycle = sc;
          break;
        }
      }
      bool probed = std::find(latency_probe_.begin(), latency_probe_.end(), cell) != latency_probe_.end();
      if (!probed && (cell->enq_sc_cycle == 0 || cell->first_sc_cycle == 0)) {
        latency_probe_.push_back(cell);
      }
    }
    ++exp_admit_[port][cell->cls];
  }
}

void Env::resolve_cell(Cell* cell) { (void)cell; }

// ----------------------------------------------------------------------------
// Copy decisions of the admitted cells
// ----------------------------------------------------------------------------
// A selector queue is FIFO, so the cells of each (input, queue) are taken by
// the decisions of that queue in the order of their enqueue reports.
void Env::sel_file(int port, Cell* cell, int queue) {
  const int expected = cell->cls * kPorts + popcount(cell->fanout) - 1;
  if (queue != expected) {
    error("cell " + std::to_string(cell->input) + "/" + std::to_string(cell->serial) +
          ": selector enqueue in queue " + std::to_string(queue) + ", expected " + std::to_string(expected) +
          " for class " + std::to_string(cell->cls) + " and FCN " + std::to_string(popcount(cell->fanout)));
  }
  const size_t k = static_cast<size_t>(port * kQueues + queue);
  if (!sel_early_[k].empty()) {
    cell->dec_sc = sel_early_[k].front().first;
    cell->dec_cycle = sel_early_[k].front().second;
    sel_early_[k].pop_front();
    return;
  }
  sel_queue_[k].push_back(cell);
}

// Decision D_(k-1) is held on dec_* in SC k. Its cells are stamped with the
// SC count of that decision and the first cycle of its SC.
void Env::decision_take(const ScRecord& rec) {
  const int64_t sc = static_cast<int64_t>(sc_seen) - 1;
  const uint64_t start = have_prev_sc_ ? prev_sc_.cycle : rec.cycle - kSc;
  for (int i = 0; i < kPorts; ++i) {
    if (!((rec.dec_valid >> i) & 1u)) continue;
    const size_t k = static_cast<size_t>(i * kQueues + rec.dec_queue[i]);
    if (sel_queue_[k].empty()) {
      sel_early_[k].push_back(std::make_pair(sc, start));
      continue;
    }
    Cell* cell = sel_queue_[k].front();
    sel_queue_[k].pop_front();
    cell->dec_sc = sc;
    cell->dec_cycle = start;
  }

  // A lone broadcast cell and P - 1 unicast cells or more in consecutive
  // decisions, and in the two decisions of one slot. D_(k-2) and D_(k-1)
  // share a slot when SC k-1 is the second SC of its slot.
  if (!have_prev_sc_) return;
  auto fcn_of = [](const ScRecord& r, int i) { return (r.dec_queue[i] & (kPorts - 1)) + 1; };
  auto lone_broadcast = [&fcn_of](const ScRecord& r) {
    if (popcount(r.dec_valid) != 1) return false;
    return fcn_of(r, __builtin_ctz(r.dec_valid)) == kPorts;
  };
  auto unicast_cells = [&fcn_of](const ScRecord& r) {
    int n = 0;
    for (int i = 0; i < kPorts; ++i) n += ((r.dec_valid >> i) & 1u) && fcn_of(r, i) == 1;
    return n;
  };
  const bool pair = (lone_broadcast(prev_sc_) && unicast_cells(rec) >= kPorts - 1) ||
                    (lone_broadcast(rec) && unicast_cells(prev_sc_) >= kPorts - 1);
  if (pair) {
    ++bcast_unicast_pairs;
    if (prev_sc_.second) ++bcast_unicast_slots;
  }
}

void Env::on_cycle(bool in_reset, int phase, bool slot, bool hold, const std::vector<EnqReport>& enq,
                   const std::vector<int>& enq_port, const std::vector<std::pair<int, int>>& sel_enq,
                   const std::vector<std::pair<int, IngEvent>>& ing, uint32_t cr_valid,
                   uint32_t cr_class) {
  if (in_reset) seen_reset_ = true;
  if (!seen_reset_) return;
  if (slot && !in_reset) {
    last_slot_cycle_ = cycle_;
    ++slots_seen;
  }
  if (in_reset) {
    if (!mon_in_reset_) core_state_lost();
    mon_in_reset_ = true;
    return;
  }
  mon_in_reset_ = false;
  if (hold) {
    ++hold_pulses;
    hold_this_sc_ = true;
  }

  for (const auto& ev : ing) {
    int p = ev.first;
    Driver& d = drivers_[p];
    if (d.sent.empty()) {
      error("ingress port " + std::to_string(p) + " reports a cell that was not sent");
      continue;
    }
    Cell* cell = d.sent.front();
    d.sent.pop_front();
    cell->ing_cycle = cycle_;
    last_progress_ = cycle_;
    std::string id = "cell " + std::to_string(cell->input) + "/" + std::to_string(cell->serial) + ": ";
    const IngEvent& e = ev.second;
    if (e.drop) {
      ++drops_seen;
      cell->state = CellState::kDropped;
      --outstanding_;
      bool ok = false;
      if (cell->expect_drop >= 0) {
        ok = e.reason == cell->expect_drop;
      } else if (cell->may_drop) {
        ok = e.reason == kDropAdmit || e.reason == kDropNoSlot;
      }
      if (!ok) {
        error(id + "dropped with reason " + std::to_string(e.reason) + ", expected " +
              (cell->expect_drop >= 0 ? std::to_string(cell->expect_drop) : std::string("no drop")));
      }
#ifdef JX_HAVE_SWITCH_MODEL
      if (sw_started_) {
        jx::CellIn in;
        in.port = p;
        std::copy(std::begin(cell->header), std::end(cell->header), in.header.begin());
        in.beats = cell->beats;
        in.tuser_last = cell->fault == Fault::kTuser;
        in.no_slot_seen = e.reason == kDropNoSlot;
        in.group_uncorr = e.reason == kDropGroupEcc;
        in.mask_sc = mask_sc(phase);
        in.first_beat_sc = cell->accept_sc;
        in.tag = cell_key(cell->input, cell->serial);
        jx::IngressVerdict seen;
        seen.drop = true;
        seen.reason = e.reason;
        seen.cls = e.cls;
        seen.fanout = cell->fanout;
        jx::IngressVerdict v = sw_model_->ingress(in, &seen);
        if (v.mismatch) {
          model_case("ingress of cell " + std::to_string(cell->input) + "/" +
                     std::to_string(cell->serial) + ": model " +
                     (v.drop ? "drop reason " + std::to_string(v.reason) : std::string("admit")) +
                     ", observed drop reason " + std::to_string(e.reason));
        }
        if (!v.drop) {
          ++sw_admitted_[p];
          switch_model_flush(p);
        }
      }
#endif
      bool header_valid = e.reason == kDropAdmit || e.reason == kDropEmpty ||
                          e.reason == kDropGroupEcc;
      if (header_valid) {
        ++exp_drop_[p][cell->cls];
      } else {
        ++exp_drop_err_[p];
      }
    } else {
      if (cell->expect_drop >= 0) {
        error(id + "admitted, expected drop reason " + std::to_string(cell->expect_drop));
      }
      d.admitted.push_back(cell);
      pair_enq(p);
    }
  }

  for (size_t k = 0; k < enq.size(); ++k) {
    int p = enq_port[k];
    drivers_[p].enq.push_back(enq[k]);
    drivers_[p].enq.back().mask_sc = mask_sc(phase);
    age_->admit(p);
    pair_enq(p);
  }

  for (const auto& s : sel_enq) {
    sel_enq_sc_.push_back(s);
    age_->report(s.first, s.second);
    Driver& d = drivers_[s.first];
    if (!d.sel_wait.empty()) {
      d.sel_wait.front()->sel_cycle = cycle_;
      sel_file(s.first, d.sel_wait.front(), s.second);
      latency_mark(d.sel_wait.front());
      d.sel_wait.pop_front();
    } else {
      d.sel_cycles.push_back(cycle_);
      d.sel_queues.push_back(s.second);
    }
#ifdef JX_HAVE_SWITCH_MODEL
    if (sw_started_) {
      if (sw_admitted_[s.first] == 0) ++model_late_enqueues;
      sw_sel_pending_[s.first].push_back(s.second);
      switch_model_flush(s.first);
    }
#endif
  }

  for (int o = 0; o < kPorts; ++o) {
    if (!((cr_valid >> o) & 1u)) continue;
    int c = static_cast<int>((cr_class >> o) & 1u);
    ++cr_this_sc_[o * 2 + c];
    if (--idle_held_[o][c] < 0) {
      idle_held_[o][c] = 0;
      if (++idle_errors_ <= 10) {
        error("DR-01: credit return at output " + std::to_string(o) + " class " + std::to_string(c) +
              " with no slot granted");
      }
    }
#ifdef JX_HAVE_SWITCH_MODEL
    if (sw_started_) sw_model_->credit_return(o, c);
#endif
  }
}

// The decision cycle of an admission is the cycle before its enqueue report.
// Its pruning mask comes from the counts at the end of SC k-2, where k is the
// SC of the decision, and in phase 0 from those of SC k-3 (interface 4.4).
int Env::mask_sc(int phase) const {
#ifdef JX_HAVE_SWITCH_MODEL
  return sw_model_->sc() - (phase <= 1 ? 3 : 2);
#else
  (void)phase;
  return 0;
#endif
}

// Latency start: the first SC boundary strictly after the selector's
// enqueue report of the cell
void Env::latency_mark(Cell* cell) {
  if (cell->sel_cycle == 0 || cell->first_sc_cycle != 0) return;
  for (uint64_t sc : recent_sc_) {
    if (sc > cell->sel_cycle) {
      cell->first_sc_cycle = sc;
      return;
    }
  }
  if (std::find(latency_probe_.begin(), latency_probe_.end(), cell) == latency_probe_.end()) {
    latency_probe_.push_back(cell);
  }
}

// XOFF follows the stored cells of its class within two slots. The stored
// count is read from ib_count, byte c of port p's 16-bit field.
void Env::on_stored(uint32_t xoff, const uint32_t* stored) {
  if (mon_in_reset_ || !seen_reset_) {
    xoff_now_ = 0;
    return;
  }
  const uint64_t window = 2 * kSlot;
  for (int p = 0; p < kPorts; ++p) {
    uint32_t thresh = xoff_thresh[p] != 0 ? xoff_thresh[p] : 0x40604060u;
    for (int c = 0; c < 2; ++c) {
      int bit = 16 * p + 8 * c;
      int count = 0;
      for (int k = 0; k < 8; ++k) count |= static_cast<int>((stored[(bit + k) >> 5] >> ((bit + k) & 31)) & 1u) << k;
      int on = static_cast<int>((thresh >> (16 * c)) & 0xFF);
      int off = static_cast<int>((thresh >> (16 * c + 8)) & 0xFF);
      if (count >= on) stored_above_[p][c] = cycle_;
      if (count <= off) stored_below_[p][c] = cycle_;
      bool was = (xoff_now_ >> (2 * p + c)) & 1u;
      bool now = (xoff >> (2 * p + c)) & 1u;
      auto id = [p, c]() { return "port " + std::to_string(p) + " class " + std::to_string(c) + ": "; };
      if (!was && now) {
        ++xoff_rises[p];
        if (stored_above_[p][c] == 0 || cycle_ - stored_above_[p][c] > window) {
          error(id() + "XOFF raised without the stored count reaching the on threshold");
        }
      }
      if (was && !now) {
        ++xoff_falls[p];
        if (stored_below_[p][c] == 0 || cycle_ - stored_below_[p][c] > window) {
          error(id() + "XOFF dropped without the stored count reaching the off threshold");
        }
      }
      bool late = (!now && count >= on) || (now && count <= off);
      if (!late) {
        xoff_late_since_[p][c] = 0;
      } else if (xoff_late_since_[p][c] == 0) {
        xoff_late_since_[p][c] = cycle_;
      } else if (cycle_ - xoff_late_since_[p][c] > window) {
        error(id() + (now ? "XOFF not dropped" : "XOFF not raised") + " within two slots");
        xoff_late_since_[p][c] = cycle_;
      }
    }
  }
  xoff_now_ = xoff;
}

// Kill and anonymous flags of the deliveries of this SC, per middle buffer.
// They reach the model with the close of the SC, where the grant names the
// output. A loss skip reaches it at once.
void Env::on_flags(uint32_t anon, uint32_t kill, uint32_t fatal, uint32_t loss) {
  if (!mon_in_reset_ && fatal != 0) order_undefined_ = true;
  for (int o = 0; o < kPorts; ++o) {
    if (!mon_in_reset_ && ((loss >> o) & 1u)) loss_skips.push_back({cycle_, o});
  }
#ifdef JX_HAVE_SWITCH_MODEL
  if (mon_in_reset_ || !sw_started_) return;
  sw_anon_ |= anon;
  sw_kill_ |= kill;
  sw_fatal_ |= fatal;
  for (int o = 0; o < kPorts; ++o) {
    if ((loss >> o) & 1u) sw_model_->loss_timeout(o);
  }
#else
  (void)anon;
  (void)kill;
  (void)fatal;
  (void)loss;
#endif
}

// EG_CREDIT loads as the egress sees them, applied by credit_post
void Env::on_credit(uint32_t load, const uint32_t* value) {
  load_next_ = load;
  for (int p = 0; p < kPorts; ++p) {
    uint32_t v = 0;
    for (int k = 0; k < 16; ++k) v |= ((value[(16 * p + k) >> 5] >> ((16 * p + k) & 31)) & 1u) << k;
    load_value_next_[p] = v;
  }
}

// ----------------------------------------------------------------------------
// Per-SC checks
// ----------------------------------------------------------------------------
void Env::on_sc(const ScRecord& rec) {
  if (!seen_reset_) return;
  ++sc_seen;
  ++sc_since_reset_;
  if (have_prev_sc_) {
    uint64_t period = rec.cycle - prev_sc_.cycle;
    if (period != kSc) {
      if (period > kSc) {
        ++sc_stretched;
        stretched_ = true;
        last_stretch_cycle_ = rec.cycle;
      } else {
        ++sc_bad_period;
        error("SC of " + std::to_string(period) + " cycles");
      }
    }
  }
  last_sc_cycle_ = rec.cycle;

  // First SC boundary after each enqueue, for the latency figure
  recent_sc_.push_back(rec.cycle);
  if (recent_sc_.size() > 16) recent_sc_.pop_front();
  for (auto it = latency_probe_.begin(); it != latency_probe_.end();) {
    Cell* cell = *it;
    if (cell->enq_sc_cycle == 0 && cell->enq_cycle != 0 && rec.cycle > cell->enq_cycle) {
      cell->enq_sc_cycle = rec.cycle;
    }
    if (cell->first_sc_cycle == 0 && cell->sel_cycle != 0 && rec.cycle > cell->sel_cycle) {
      cell->first_sc_cycle = rec.cycle;
    }
    if (cell->first_sc_cycle != 0 && (cell->enq_sc_cycle != 0 || cell->enq_cycle == 0)) {
      it = latency_probe_.erase(it);
    } else {
      ++it;
    }
  }

  // Allocation pointer wrapping inside one cell's copies
  for (int i = 0; i < kPorts; ++i) {
    if ((rec.dec_valid >> i) & 1u) {
      ++decisions_nonempty;
      int fcn = (rec.dec_queue[i] & (kPorts - 1)) + 1;
      int first = rec.dec_offset[i];
      int seen = 0;
      int start = -1;
      int end = -1;
      for (int k = 0; k < kPorts && seen < first + fcn; ++k) {
        int mb = (rec.dec_ptr + k) % kPorts;
        if (!((rec.dec_avail >> mb) & 1u)) continue;
        if (seen == first) start = mb;
        if (seen == first + fcn - 1) end = mb;
        ++seen;
      }
      if (start >= 0 && end >= 0 && end < start) ++pointer_wraps;
    }
  }

  decision_take(rec);

  if (hold_this_sc_) {
    if (hold_run++ == 0) ++hold_runs;
    hold_run_max = std::max(hold_run_max, hold_run);
  } else {
    hold_run = 0;
  }
  hold_this_sc_ = false;

  age_sc(rec);
  timed_take();
  limit_follow(rec);
  if (have_prev_sc_ && opt.check_match) check_match(prev_sc_, rec);
  if (opt.check_decisions) model_sc(rec);
  idle_sc(rec);
  if (opt.check_model) ++model_scs_on;
  switch_model_sc(rec);
  if (sc_hook) sc_hook(rec);

  prev_sc_ = rec;
  have_prev_sc_ = true;
}

// Match M_(k-1) is held on gnt_* in SC k. It counts the copies held in SC k-2
// and earlier, the returns of SC k-2 and earlier, and reserve_ok and
// head_aged of phase 0 of SC k-1. Its reserve term allows only the reserve
// pick loaded in SC k-2. Its grants take their slots at the start of SC k,
// after the returns of SC k-1.
void Env::check_match(const ScRecord& prev, const ScRecord& rec) {
  auto apply_return = [this](int o, int c) {
    if (credit_reserve_[o][c] > 0) {
      credit_reserve_[o][c] = 0;
    } else if (credit_shared_[o][c] > 0) {
      --credit_shared_[o][c];
    } else {
      match_error("credit return at output " + std::to_string(o) + " class " + std::to_string(c) +
            " without a slot held");
    }
  };
  auto apply_returns = [this, &apply_return]() {
    for (int o = 0; o < kPorts; ++o) {
      for (int c = 0; c < 2; ++c) {
        for (int n = 0; n < cr_this_sc_[o * 2 + c]; ++n) apply_return(o, c);
      }
    }
    std::fill(cr_this_sc_.begin(), cr_this_sc_.end(), 0);
  };
  auto add_copies = [this](const ScRecord& r) {
    for (int m = 0; m < kPorts; ++m) {
      if ((r.cp_valid >> m) & 1u) ++voq_[(m * kPorts + r.cp_output[m]) * 2 + r.cp_class[m]];
    }
  };

  // Pick of every queue loaded in the SC of a record, from its reserve_ok
  // (the VOQ of the last match already masked) and the pointer after that match
  auto load_pick = [this](const ScRecord& r) {
    std::vector<int> pick(static_cast<size_t>(kQueues), -1);
    std::vector<bool> eligible(static_cast<size_t>(kPorts));
    for (int q = 0; q < kQueues; ++q) {
      for (int m = 0; m < kPorts; ++m) {
        eligible[static_cast<size_t>(m)] = r.reserve_ok[static_cast<size_t>(m * kQueues + q)] != 0;
      }
      pick[static_cast<size_t>(q)] = jx::reserve_pick_of(eligible, check_ptr_[static_cast<size_t>(q)]);
    }
    return pick;
  };
  if (sc_since_reset_ < 3) {
    apply_returns();
    if (sc_since_reset_ == 2) {
      add_copies(prev);
      check_pick_[0] = load_pick(prev);
      check_pick_[1] = load_pick(rec);
    }
    return;
  }
  ++matches_checked;

  auto limit = [this](int c) { return c == 0 ? cfg_out_limit_h : cfg_out_limit_l; };
  auto shared_free = [this, &limit](int o, int c) {
    int used = credit_shared_[o][0] + credit_shared_[o][1];
    return used < 126 && credit_shared_[o][c] < limit(c);
  };
  const std::vector<int>& pick = check_pick_[0];
  auto flag = [](const std::vector<uint8_t>& flags, int m, int c, int o) {
    return flags[static_cast<size_t>(m * kQueues + c * kPorts + o)] != 0;
  };

  // Requests in the credit view of the match, which holds the returns up to
  // SC k-2. The first pass takes a pair with a high request or an aged low
  // one, and the second the low requests left.
  std::vector<bool> req(static_cast<size_t>(kPorts * 2 * kPorts), false);
  auto wants = [&req](int m, int c, int o) { return req[static_cast<size_t>((m * 2 + c) * kPorts + o)]; };
  for (int m = 0; m < kPorts; ++m) {
    for (int c = 0; c < 2; ++c) {
      for (int o = 0; o < kPorts; ++o) {
        if (voq_[(m * kPorts + o) * 2 + c] <= 0) continue;
        bool reserve = credit_reserve_[o][c] == 0 && flag(prev.reserve_ok, m, c, o) &&
                       pick[static_cast<size_t>(c * kPorts + o)] == m;
        req[static_cast<size_t>((m * 2 + c) * kPorts + o)] = shared_free(o, c) || reserve;
      }
    }
  }
  auto old = [&](int m, int c, int o) { return wants(m, c, o) && flag(prev.head_aged, m, c, o); };
  auto first_pass = [&](int m, int o) { return wants(m, 0, o) || old(m, 1, o); };
  auto first_grant = [&rec, &first_pass](int m) {
    return ((rec.gnt_valid >> m) & 1u) != 0 && first_pass(m, rec.gnt_output[m]);
  };

  // Maximality per pass: every pair of the first pass has its buffer or its
  // output taken in the first pass, and every low request by either pass
  for (int m = 0; m < kPorts; ++m) {
    for (int o = 0; o < kPorts; ++o) {
      bool first = first_pass(m, o);
      if (!first && !wants(m, 1, o)) continue;
      bool m_taken = false;
      bool o_taken = false;
      for (int mm = 0; mm < kPorts; ++mm) {
        if (!((rec.gnt_valid >> mm) & 1u)) continue;
        if (first && !first_grant(mm)) continue;
        if (mm == m) m_taken = true;
        if (rec.gnt_output[mm] == o) o_taken = true;
      }
      if (!m_taken && !o_taken) {
        match_error("match not maximal: buffer " + std::to_string(m) + " output " + std::to_string(o) +
                    (first ? " requests in the first pass (high, or aged low)" : " requests low") +
                    " and both are free");
      }
    }
  }

  // Legality: a request, the class that the first pass selects, an
  // ungranted copy and a credit. The slot kind of each grant was fixed at the
  // start of SC k-1 from the same credit view; the returns of SC k-1 land
  // before the grants of M_(k-1).
  std::vector<int> kind(static_cast<size_t>(kPorts), 0);
  uint32_t o_used = 0;
  for (int m = 0; m < kPorts; ++m) {
    if (!((rec.gnt_valid >> m) & 1u)) continue;
    int o = rec.gnt_output[m];
    int c = rec.gnt_class[m];
    std::string id = "grant of buffer " + std::to_string(m) + " to output " + std::to_string(o) +
                     " class " + std::to_string(c);
    if ((o_used >> o) & 1u) match_error("output " + std::to_string(o) + " granted twice");
    o_used |= 1u << o;
    int& count = voq_[(m * kPorts + o) * 2 + c];
    if (count <= 0) match_error(id + " with no ungranted copy");
    --count;
    if (first_pass(m, o)) {
      int select = old(m, 1, o) && !old(m, 0, o) ? 1 : 0;
      if (select == 1) ++promoted_grants;
      if (c != select) {
        match_error(id + " in the first pass, which selects class " + std::to_string(select) +
                    " (head_aged high " + std::to_string(flag(prev.head_aged, m, 0, o)) + ", low " +
                    std::to_string(flag(prev.head_aged, m, 1, o)) + ")");
      }
    } else if (c != 1 || !wants(m, 1, o)) {
      match_error(id + " without a request");
    }
    if (shared_free(o, c)) {
      kind[static_cast<size_t>(m)] = 1;
    } else if (credit_reserve_[o][c] == 0) {
      kind[static_cast<size_t>(m)] = 2;
      ++reserve_grants;
      if (cr_this_sc_[o * 2 + c] > 0) ++reserve_grants_with_return;
      int allowed = pick[static_cast<size_t>(c * kPorts + o)];
      if (!flag(prev.reserve_ok, m, c, o) || allowed != m) {
        match_error(id + " takes the reserved slot with reserve_ok " +
                    std::to_string(flag(prev.reserve_ok, m, c, o)) + " and reserve pick " +
                    std::to_string(allowed) + " (shared slots held " +
                    std::to_string(credit_shared_[o][0]) + " high, " + std::to_string(credit_shared_[o][1]) +
                    " low)");
      }
    } else {
      match_error(id + " without an output-buffer credit");
    }
  }
  for (int m = 0; m < kPorts; ++m) {
    int o = rec.gnt_output[m];
    grant_kind[static_cast<size_t>(m)] = kind[static_cast<size_t>(m)];
    grant_shared_held[static_cast<size_t>(m)] = credit_shared_[o][0] + credit_shared_[o][1];
  }
  apply_returns();
  for (int m = 0; m < kPorts; ++m) {
    int o = rec.gnt_output[m];
    int c = rec.gnt_class[m];
    if (kind[static_cast<size_t>(m)] == 1) ++credit_shared_[o][c];
    if (kind[static_cast<size_t>(m)] == 2) {
      credit_reserve_[o][c] = 1;
      check_ptr_[static_cast<size_t>(c * kPorts + o)] = (m + 1) % kPorts;
    }
  }

  // Pick of SC k, for M_(k+1)
  check_pick_[0] = check_pick_[1];
  check_pick_[1] = load_pick(rec);

  // Copies held in SC k-1 join the counts for M_k
  add_copies(prev);
}

// Decision D_(k-1) is held on dec_* in SC k and is compared with the model's
// prediction made one SC earlier. Then D_k is predicted from the enqueues and
// releases of SC k-1 and the aged flags of phase 0 of SC k.
void Env::model_sc(const ScRecord& rec) {
#ifdef JX_HAVE_SEL_MODEL
  if (have_prediction_) {
    const jx::SelDecision& d = prediction_;
    ++decisions_compared;
    bool same = true;
    std::ostringstream os;
    for (int i = 0; i < kPorts; ++i) {
      bool v = (rec.dec_valid >> i) & 1u;
      bool mv = d.valid.size() > static_cast<size_t>(i) && d.valid[static_cast<size_t>(i)];
      if (v != mv) {
        same = false;
        os << " valid[" << i << "] " << v << "/" << mv;
        continue;
      }
      if (!v) continue;
      int q = d.cls[static_cast<size_t>(i)] * kPorts + d.fcn[static_cast<size_t>(i)] - 1;
      if (rec.dec_queue[i] != q) {
        same = false;
        os << " queue[" << i << "] " << rec.dec_queue[i] << "/" << q;
      }
      if (rec.dec_offset[i] != d.offset[static_cast<size_t>(i)]) {
        same = false;
        os << " offset[" << i << "] " << rec.dec_offset[i] << "/" << d.offset[static_cast<size_t>(i)];
      }
    }
    if (rec.dec_ptr != d.ptr) {
      same = false;
      os << " ptr " << rec.dec_ptr << "/" << d.ptr;
    }
    if (rec.dec_avail != d.avail) {
      same = false;
      os << " avail " << std::hex << rec.dec_avail << "/" << d.avail << std::dec;
    }
    if (rec.dec_total != d.total) {
      same = false;
      os << " total " << rec.dec_total << "/" << d.total;
    }
    if (!same) {
      ++decisions_skipped;
      error("copy decision differs from the model (rtl/model):" + os.str());
    }
  }

  // Inputs of the next decision
  for (const auto& e : sel_enq_sc_) {
    int cls = e.second / kPorts;
    int fcn = (e.second % kPorts) + 1;
    sel_model_->enqueue(e.first, cls, fcn);
  }
  for (int m = 0; m < kPorts; ++m) {
    for (int n = 0; n < release_prev_count_[m]; ++n) sel_model_->release(m);
  }
  for (int i = 0; i < kPorts; ++i) {
    for (int q = 0; q < kQueues; ++q) {
      sel_model_->set_aged(i, q / kPorts, (q % kPorts) + 1,
                           rec.aged[static_cast<size_t>(i * kQueues + q)] != 0);
    }
  }
  prediction_ = sel_model_->decide(cfg_age_enable, cfg_hold_limit);
  have_prediction_ = true;
  if (sel_model_->errors() != 0) error("selector model reports an internal error");

  // Releases held in this SC count from D_(k+1)
  sel_enq_sc_.clear();
  for (int m = 0; m < kPorts; ++m) {
    release_prev_count_[m] = static_cast<int>((rec.gnt_valid >> m) & 1u) +
                             static_cast<int>((rec.unused >> m) & 1u);
  }
#else
  (void)rec;
  sel_enq_sc_.clear();
#endif
}

// ----------------------------------------------------------------------------
// Idle bookkeeping of copies, grants and output credits
// ----------------------------------------------------------------------------
// A grant held in SC k may only take a copy held on cp_* in SC k-2 or
// earlier, so the copies of a record join the counts one SC later.
void Env::idle_sc(const ScRecord& rec) {
  for (int m = 0; m < kPorts; ++m) {
    if (!((rec.gnt_valid >> m) & 1u)) continue;
    int o = rec.gnt_output[m];
    int c = rec.gnt_class[m];
    int64_t& count = idle_voq_[static_cast<size_t>((m * kPorts + o) * 2 + c)];
    if (--count < 0) {
      count = 0;
      if (++idle_errors_ <= 10) {
        error("DR-01: VOQ of buffer " + std::to_string(m) + " output " + std::to_string(o) +
              " class " + std::to_string(c) + " granted more often than it received copies");
      }
    }
    ++idle_held_[o][c];
  }
  if (idle_have_prev_) {
    for (int m = 0; m < kPorts; ++m) {
      if ((idle_prev_.cp_valid >> m) & 1u) {
        ++idle_voq_[static_cast<size_t>((m * kPorts + idle_prev_.cp_output[m]) * 2 +
                                        idle_prev_.cp_class[m])];
      }
    }
  }
  idle_prev_ = rec;
  idle_have_prev_ = true;
}

// Once no copy is left in a middle buffer and every output slot has come
// back, each output holds 126 shared and both reserved slots free again.
void Env::idle_check() {
  auto copies_left = [this]() {
    int64_t n = 0;
    for (int64_t v : idle_voq_) n += v;
    if (idle_have_prev_) n += popcount(idle_prev_.cp_valid);
    return n;
  };
  auto slots_held = [this]() {
    int64_t n = 0;
    for (int o = 0; o < kPorts; ++o) n += idle_held_[o][0] + idle_held_[o][1];
    return n;
  };
  run(2 * kSc);
  uint64_t end = cycle_ + 4000;
  while (cycle_ < end && !mon_in_reset_ && (copies_left() > 0 || slots_held() > 0)) step_edge();
  if (mon_in_reset_) return;
  if (outstanding_ != 0) {
    error("DR-01: switch not idle at the end of the test, " + std::to_string(outstanding_) +
          " cells outstanding");
  }
  for (int m = 0; m < kPorts; ++m) {
    for (int o = 0; o < kPorts; ++o) {
      for (int c = 0; c < 2; ++c) {
        int64_t n = idle_voq_[static_cast<size_t>((m * kPorts + o) * 2 + c)];
        if (n != 0) {
          error("DR-01: VOQ of buffer " + std::to_string(m) + " output " + std::to_string(o) +
                " class " + std::to_string(c) + " keeps " + std::to_string(n) +
                " ungranted copies at the end of the test");
        }
      }
    }
  }
  for (int o = 0; o < kPorts; ++o) {
    if (idle_held_[o][0] != 0 || idle_held_[o][1] != 0) {
      error("DR-01: output " + std::to_string(o) + " credits not back to full at idle: " +
            std::to_string(idle_held_[o][0]) + " high and " + std::to_string(idle_held_[o][1]) +
            " low slots granted and never returned");
    }
  }
}

// ----------------------------------------------------------------------------
// Whole-switch model
// ----------------------------------------------------------------------------
void Env::model_case(const std::string& what) {
  ++model_disagreements;
  if (model_disagreements <= 12) {
    error("model case: " + what);
  } else {
    ++errors_;
  }
}

void Env::switch_model_reset() {
  limit_pending_ = false;
#ifdef JX_HAVE_SWITCH_MODEL
  sw_model_->reset();
  sw_model_->reset_config();
#ifdef JX_EPOCH_W
  sw_model_->config().epoch_w = JX_EPOCH_W;
#endif
  sw_started_ = false;
  sw_offsets_.clear();
  for (int k = 0; k < kPorts; ++k) sw_offsets_.push_back(k);
  for (auto& q : sw_sel_pending_) q.clear();
  sw_admitted_.fill(0);
  sw_anon_ = 0;
  sw_kill_ = 0;
  sw_fatal_ = 0;
  port_copies_.clear();
#endif
  reserve_reset();
}

// Enqueue reports wait for the admission of their cell in the model
void Env::switch_model_flush(int port) {
#ifdef JX_HAVE_SWITCH_MODEL
  while (sw_admitted_[port] > 0 && !sw_sel_pending_[port].empty()) {
    int queue = sw_sel_pending_[port].front();
    sw_sel_pending_[port].pop_front();
    --sw_admitted_[port];
    sw_model_->enqueue_seen(port, queue);
  }
#else
  (void)port;
#endif
}

#ifdef JX_HAVE_SWITCH_MODEL
namespace {

std::string copy_text(bool valid, int output, int cls, int input, int seq) {
  if (!valid) return "none";
  return "out " + std::to_string(output) + " cls " + std::to_string(cls) + " in " +
         std::to_string(input) + " seq " + std::to_string(seq);
}

}  // namespace
#endif

// The record of SC k closes model SC k-1: D_(k-1), the copies of D_(k-2)
// and M_(k-1) are held on dec_*, cp_* and gnt_*/out_* in SC k. Then the
// aged flags and reserve_ok of phase 0 of SC k are passed in for SC k.
void Env::switch_model_sc(const ScRecord& rec) {
#ifdef JX_HAVE_SWITCH_MODEL
  if (!opt.check_model) return;
  if (sw_started_) {
    // The start diagonal at reset is not visible, so it is learned from the
    // matches that only some start diagonals reproduce. An SC without a
    // grant narrows nothing, because every start diagonal grants as soon as
    // there is a request, so the trial copy of the model is left out there.
    if (sw_offsets_.size() > 1 && rec.gnt_valid != 0) {
      jx::SwitchModel trial(*sw_model_);
      jx::ScResult t = trial.end_sc();
      std::vector<int> keep;
      for (int offset : sw_offsets_) {
        jx::MatchBus replay;
        jx::wavefront(kPorts, t.match.request, t.match.aged, (t.sc + offset) % kPorts, replay);
        bool same = true;
        for (int m = 0; m < kPorts && same; ++m) {
          bool v = (rec.gnt_valid >> m) & 1u;
          if (v != replay.gnt_valid[static_cast<size_t>(m)]) same = false;
          if (v && same) {
            same = replay.gnt_output[static_cast<size_t>(m)] == rec.gnt_output[m] &&
                   replay.gnt_class[static_cast<size_t>(m)] == rec.gnt_class[m];
          }
        }
        if (same) keep.push_back(offset);
      }
      if (!keep.empty()) sw_offsets_ = keep;
      sw_model_->config().diagonal_offset = sw_offsets_.front();
    }

    for (int m = 0; m < kPorts; ++m) {
      bool anon = (sw_anon_ >> m) & 1u;
      bool kill = (sw_kill_ >> m) & 1u;
      if (!anon && !kill) continue;
      if (!((prev_sc_.gnt_valid >> m) & 1u)) {
        model_case("delivery flags of middle buffer " + std::to_string(m) + " without a grant");
        continue;
      }
      bool input_lost = anon && ((sw_fatal_ >> m) & 1u);
      sw_model_->delivery_flags(prev_sc_.gnt_output[m], kill, anon, input_lost);
    }
    sw_anon_closed_ = sw_anon_;
    sw_fatal_closed_ = sw_fatal_;
    sw_anon_ = 0;
    sw_kill_ = 0;
    sw_fatal_ = 0;
    jx::ScResult res = sw_model_->end_sc();
    ++model_scs_compared;

    // The texts of a disagreement are built only when one is found
    auto sc_id = [&]() { return "SC " + std::to_string(res.sc) + " (cycle " + std::to_string(rec.cycle) + ")"; };

    // Copies of D_(j-1)
    auto stim = [&]() {
      std::ostringstream os;
      os << "decision D" << res.sc - 1 << " ptr " << prev_sc_.dec_ptr << " avail 0x" << std::hex
         << prev_sc_.dec_avail << std::dec << " cells";
      for (int i = 0; i < kPorts; ++i) {
        if ((prev_sc_.dec_valid >> i) & 1u) {
          os << " in" << i << ":q" << prev_sc_.dec_queue[i] << "@" << prev_sc_.dec_offset[i];
        }
      }
      return os.str();
    };
    for (int m = 0; m < kPorts; ++m) {
      const size_t k = static_cast<size_t>(m);
      bool mv = res.copies.valid[k];
      bool rv = (rec.cp_valid >> m) & 1u;
      bool same = mv == rv;
      if (same && mv) {
        same = res.copies.output[k] == rec.cp_output[m] && res.copies.cls[k] == rec.cp_class[m] &&
               res.copies.input[k] == rec.cp_input[m] && res.copies.seq[k] == rec.cp_seq[m];
      }
      if (same) continue;
      std::string mt = copy_text(mv, res.copies.output[k], res.copies.cls[k], res.copies.input[k], res.copies.seq[k]);
      std::string rt = copy_text(rv, rec.cp_output[m], rec.cp_class[m], rec.cp_input[m], rec.cp_seq[m]);
      model_case(sc_id() + " copy into buffer " + std::to_string(m) + ": " + stim() + "; model " + mt +
                 ", observed " + rt);
    }
    if (res.copies.alloc_unused != rec.unused) {
      std::ostringstream os;
      os << sc_id() << " alloc_unused: " << stim() << "; model 0x" << std::hex
         << res.copies.alloc_unused << ", observed 0x" << rec.unused;
      model_case(os.str());
    }

    // Match M_j
    auto requests = [&]() {
      std::ostringstream req;
      int listed = 0;
      for (int m = 0; m < kPorts; ++m) {
        for (int c = 0; c < 2; ++c) {
          for (int o = 0; o < kPorts; ++o) {
            if (!res.match.request[static_cast<size_t>((m * 2 + c) * kPorts + o)]) continue;
            if (listed++ < 12) req << " " << m << ">" << o << (c ? "L" : "H");
          }
        }
      }
      if (listed > 12) req << " ...(" << listed << ")";
      return req.str();
    };
    for (int m = 0; m < kPorts; ++m) {
      bool mv = res.match.gnt_valid[static_cast<size_t>(m)];
      bool rv = (rec.gnt_valid >> m) & 1u;
      bool same = mv == rv;
      if (same && mv) {
        same = res.match.gnt_output[static_cast<size_t>(m)] == rec.gnt_output[m] &&
               res.match.gnt_class[static_cast<size_t>(m)] == rec.gnt_class[m];
      }
      if (same) continue;
      int o = mv ? res.match.gnt_output[static_cast<size_t>(m)] : rec.gnt_output[m];
      int c = mv ? res.match.gnt_class[static_cast<size_t>(m)] : rec.gnt_class[m];
      std::ostringstream os;
      os << sc_id() << " grant of buffer " << m << ": start diagonal " << res.match.start_diagonal
         << ", model requests" << requests() << "; model VOQ(" << m << "," << o << "," << c
         << ") count after the match " << sw_model_->voq_count(m, o, c) << ", output " << o << " shared used "
         << sw_model_->shared_used(o) << " reserve " << sw_model_->reserve_used(o, c) << " (checker "
         << credit_shared_[o][0] + credit_shared_[o][1] << " reserve " << credit_reserve_[o][c] << ")"
         << ", reserve_ok " << (prev_sc_.reserve_ok.empty() ? -1 : static_cast<int>(prev_sc_.reserve_ok[static_cast<size_t>(m * kQueues + c * kPorts + o)]))
         << "; model " << (mv ? "out " + std::to_string(res.match.gnt_output[static_cast<size_t>(m)]) + " cls " +
                                    std::to_string(res.match.gnt_class[static_cast<size_t>(m)])
                              : std::string("none"))
         << ", observed "
         << (rv ? "out " + std::to_string(rec.gnt_output[m]) + " cls " + std::to_string(rec.gnt_class[m])
                : std::string("none"));
      model_case(os.str());
    }
    for (int o = 0; o < kPorts; ++o) {
      bool mv = res.match.out_valid[static_cast<size_t>(o)];
      bool rv = (rec.out_valid >> o) & 1u;
      bool same = mv == rv;
      if (same && mv) {
        same = res.match.out_src[static_cast<size_t>(o)] == rec.out_src[o] &&
               res.match.out_class[static_cast<size_t>(o)] == rec.out_class[o];
      }
      if (!same) {
        model_case(sc_id() + " out_* of output " + std::to_string(o) + ": model " +
                   (mv ? "src " + std::to_string(res.match.out_src[static_cast<size_t>(o)]) + " cls " +
                             std::to_string(res.match.out_class[static_cast<size_t>(o)])
                       : std::string("none")) +
                   ", observed " +
                   (rv ? "src " + std::to_string(rec.out_src[o]) + " cls " + std::to_string(rec.out_class[o])
                       : std::string("none")));
      }
    }
    for (const std::string& e : res.errors) model_case("model input check: " + e);
    reserve_check(rec, res);
    age_flag_check(rec);
  }
  if (!sw_started_) ++model_starts;
  sw_started_ = true;

  // Inputs of SC k sampled in its phase 0
  for (int i = 0; i < kPorts; ++i) {
    for (int q = 0; q < kQueues; ++q) {
      sw_model_->set_aged(i, q / kPorts, (q % kPorts) + 1,
                          rec.aged[static_cast<size_t>(i * kQueues + q)] != 0);
    }
  }
  for (int m = 0; m < kPorts; ++m) {
    for (int c = 0; c < 2; ++c) {
      for (int o = 0; o < kPorts; ++o) {
        size_t k = static_cast<size_t>(m * kQueues + c * kPorts + o);
        sw_model_->set_reserve_ok(m, c, o, rec.reserve_ok[k] != 0);
        sw_model_->set_head_aged(m, c, o, rec.head_aged[k] != 0);
      }
    }
  }
#else
  (void)rec;
#endif
}

// ----------------------------------------------------------------------------
// End of test
// ----------------------------------------------------------------------------
void Env::drain(uint64_t limit) {
  uint64_t end = cycle_ + limit;
  while (outstanding_ > 0) {
    if (cycle_ >= end) {
      throw TestFail("drain: " + std::to_string(outstanding_) + " cells still outstanding");
    }
    step_edge();
  }
  run(200);
}

void Env::check_counters() {
  for (int p = 0; p < kPorts; ++p) {
    struct Item {
      uint32_t offset;
      uint64_t expected;
      const char* name;
    } items[] = {
        {kCntAdmitH, exp_admit_[p][0], "CNT_ADMIT_H"}, {kCntAdmitL, exp_admit_[p][1], "CNT_ADMIT_L"},
        {kCntDropH, exp_drop_[p][0], "CNT_DROP_H"},    {kCntDropL, exp_drop_[p][1], "CNT_DROP_L"},
        {kCntDropErr, exp_drop_err_[p], "CNT_DROP_ERR"}, {kCntTxH, exp_tx_[p][0], "CNT_TX_H"},
        {kCntTxL, exp_tx_[p][1], "CNT_TX_L"},
    };
    for (const Item& item : items) {
      uint32_t v = apb_read(port_reg(p, item.offset));
      if (v != static_cast<uint32_t>(item.expected)) {
        error("port " + std::to_string(p) + " " + item.name + " reads " + std::to_string(v) +
              ", expected " + std::to_string(item.expected));
      }
    }
  }
}

void Env::final_checks() {
  for (int p = 0; p < kPorts; ++p) {
    const Driver& d = drivers_[p];
    if (!d.sent.empty()) error("port " + std::to_string(p) + " has cells without an ingress result");
    if (!d.admitted.empty() || !d.enq.empty()) {
      error("port " + std::to_string(p) + " has unpaired admissions and enqueue reports");
    }
    if (sinks_[p].beats.size() != 0) error("egress port " + std::to_string(p) + " ends mid-frame");
    if (sinks_[p].bad_armed != 0) {
      error("egress port " + std::to_string(p) + " never sent the cell of its output-buffer injection");
    }
  }
  for (size_t k = 0; k < sel_early_.size() && !order_undefined_; ++k) {
    if (sel_early_[k].empty()) continue;
    error("input " + std::to_string(k / kQueues) + " has " + std::to_string(sel_early_[k].size()) +
          " copy decisions of queue " + std::to_string(k % kQueues) + " that took no admitted cell");
  }
  std::printf("[%s] copies checked in copy-decision order: %" PRIu64 "\n", name_.c_str(), decision_order_checks);
  if (opt.check_idle_credits) idle_check();
  age_summary();
  std::printf("[%s] EG_CREDIT loads timed from the APB launch: %" PRIu64 "\n", name_.c_str(),
              credit_loads_timed);
  std::printf("[%s] egress cell starts checked against the slot: %" PRIu64 ", %" PRIu64
              " of them after a held-up cell\n",
              name_.c_str(), spacing_checks, spacing_waived);
  std::printf("[%s] m_axis_tdata held in %" PRIu64 " idle port cycles, %" PRIu64 " of them at 0 after a reset\n",
              name_.c_str(), hold_checks, hold_zero_checks);
#ifdef JX_TB_PORT_ONLY
  std::printf("[%s] port-only build: %" PRIu64 " ingress verdicts left to timing, at most %d cells "
              "possibly held at one port\n",
              name_.c_str(), port_timed_verdicts_, port_held_max_);
#endif
#ifdef JX_HAVE_SWITCH_MODEL
  if (opt.check_model) {
    std::printf("[%s] switch model: %" PRIu64 " SCs compared, %" PRIu64
                " disagreements, %" PRIu64 " enqueue reports ahead of the admission\n",
                name_.c_str(), model_scs_compared, model_disagreements, model_late_enqueues);
  }
#endif
  model_use_checks();
}

}  // namespace tb

// ----------------------------------------------------------------------------
// DPI entry points
// ----------------------------------------------------------------------------
#ifndef JX_TB_PORT_ONLY
namespace {

inline uint32_t field(const svBitVecVal* v, int lsb, int width) {
  uint32_t out = 0;
  for (int k = 0; k < width; ++k) {
    int bit = lsb + k;
    out |= ((v[bit >> 5] >> (bit & 31)) & 1u) << k;
  }
  return out;
}

}  // namespace

extern "C" void jx_mon_sc(const svBitVecVal* count, svBit second, const svBitVecVal* d_valid,
                          const svBitVecVal* d_queue, const svBitVecVal* d_offset,
                          const svBitVecVal* d_ptr, const svBitVecVal* d_avail,
                          const svBitVecVal* d_total, const svBitVecVal* unused,
                          const svBitVecVal* c_valid, const svBitVecVal* c_output,
                          const svBitVecVal* c_class, const svBitVecVal* c_input,
                          const svBitVecVal* c_seq, const svBitVecVal* g_valid,
                          const svBitVecVal* g_output, const svBitVecVal* g_class,
                          const svBitVecVal* o_valid, const svBitVecVal* o_src,
                          const svBitVecVal* o_class, const svBitVecVal* r_ok,
                          const svBitVecVal* aged, const svBitVecVal* h_aged) {
  using namespace tb;
  if (!g_env) return;
  ScRecord rec;
  rec.cycle = g_env->cycle();
  rec.count = static_cast<int>(field(count, 0, 16));
  rec.second = second;
  rec.dec_valid = field(d_valid, 0, kPorts);
  for (int i = 0; i < kPorts; ++i) {
    rec.dec_queue[i] = static_cast<int>(field(d_queue, i * kQueueW, kQueueW));
    rec.dec_offset[i] = static_cast<int>(field(d_offset, i * kFcnW, kFcnW));
    rec.cp_output[i] = static_cast<int>(field(c_output, i * kPortW, kPortW));
    rec.cp_input[i] = static_cast<int>(field(c_input, i * kPortW, kPortW));
    rec.cp_seq[i] = static_cast<int>(field(c_seq, i * kSeqW, kSeqW));
    rec.gnt_output[i] = static_cast<int>(field(g_output, i * kPortW, kPortW));
    rec.cp_class[i] = static_cast<int>(field(c_class, i, 1));
    rec.gnt_class[i] = static_cast<int>(field(g_class, i, 1));
    rec.out_src[i] = static_cast<int>(field(o_src, i * kPortW, kPortW));
    rec.out_class[i] = static_cast<int>(field(o_class, i, 1));
  }
  rec.out_valid = field(o_valid, 0, kPorts);
  rec.dec_ptr = static_cast<int>(field(d_ptr, 0, kPortW));
  rec.dec_avail = field(d_avail, 0, kPorts);
  rec.dec_total = static_cast<int>(field(d_total, 0, kFcnW));
  rec.unused = field(unused, 0, kPorts);
  rec.cp_valid = field(c_valid, 0, kPorts);
  rec.gnt_valid = field(g_valid, 0, kPorts);
  rec.reserve_ok.resize(static_cast<size_t>(kPorts * kQueues));
  rec.aged.resize(static_cast<size_t>(kPorts * kQueues));
  rec.head_aged.resize(static_cast<size_t>(kPorts * kQueues));
  for (int k = 0; k < kPorts * kQueues; ++k) {
    rec.reserve_ok[static_cast<size_t>(k)] = static_cast<uint8_t>(field(r_ok, k, 1));
    rec.aged[static_cast<size_t>(k)] = static_cast<uint8_t>(field(aged, k, 1));
    rec.head_aged[static_cast<size_t>(k)] = static_cast<uint8_t>(field(h_aged, k, 1));
  }
  // In phase 0 a middle buffer still flags the head that this SC's grant
  // delivers, and the matcher masks that VOQ itself (architecture 8.2)
  for (int m = 0; m < kPorts; ++m) {
    if ((rec.gnt_valid >> m) & 1u) {
      size_t k = static_cast<size_t>(m * kQueues + rec.gnt_class[m] * kPorts + rec.gnt_output[m]);
      rec.reserve_ok[k] = 0;
      rec.head_aged[k] = 0;
    }
  }
  g_env->on_sc(rec);
}

extern "C" void jx_mon_cycle(svBit in_reset, const svBitVecVal* phase, svBit slot, svBit hold,
                             const svBitVecVal* e_valid, const svBitVecVal* e_class,
                             const svBitVecVal* e_fcn, const svBitVecVal* e_fanout,
                             const svBitVecVal* s_valid, const svBitVecVal* s_queue,
                             const svBitVecVal* i_valid, const svBitVecVal* i_class,
                             const svBitVecVal* i_drop, const svBitVecVal* i_reason,
                             const svBitVecVal* i_pruned, const svBitVecVal* r_valid,
                             const svBitVecVal* r_class, const svBitVecVal* stored,
                             const svBitVecVal* xoff_now) {
  using namespace tb;
  if (!g_env) return;
  std::vector<EnqReport> enq;
  std::vector<int> enq_port;
  std::vector<std::pair<int, int>> sel_enq;
  std::vector<std::pair<int, IngEvent>> ing;
  uint32_t ev = field(e_valid, 0, kPorts);
  uint32_t sv = field(s_valid, 0, kPorts);
  uint32_t iv = field(i_valid, 0, kPorts);
  for (int p = 0; p < kPorts; ++p) {
    if ((iv >> p) & 1u) {
      IngEvent e;
      e.cls = static_cast<int>(field(i_class, p, 1));
      e.drop = field(i_drop, p, 1) != 0;
      e.reason = static_cast<int>(field(i_reason, p * kDropW, kDropW));
      e.pruned = field(i_pruned, p, 1) != 0;
      ing.push_back(std::make_pair(p, e));
    }
    if ((ev >> p) & 1u) {
      EnqReport r;
      r.cls = static_cast<int>(field(e_class, p, 1));
      r.fcn = static_cast<int>(field(e_fcn, p * kFcnW, kFcnW));
      r.fanout = field(e_fanout, p * kPorts, kPorts);
      r.cycle = g_env->cycle();
      enq.push_back(r);
      enq_port.push_back(p);
    }
    if ((sv >> p) & 1u) {
      sel_enq.push_back(std::make_pair(p, static_cast<int>(field(s_queue, p * kQueueW, kQueueW))));
    }
  }
  g_env->on_cycle(in_reset, static_cast<int>(field(phase, 0, 3)), slot, hold, enq, enq_port,
                  sel_enq, ing, field(r_valid, 0, kPorts), field(r_class, 0, kPorts));
  g_env->on_stored(field(xoff_now, 0, 2 * kPorts), stored);
}

extern "C" void jx_mon_flags(const svBitVecVal* anon, const svBitVecVal* kill, const svBitVecVal* fatal,
                             const svBitVecVal* loss) {
  using namespace tb;
  if (!g_env) return;
  g_env->on_flags(field(anon, 0, kPorts), field(kill, 0, kPorts), field(fatal, 0, kPorts),
                  field(loss, 0, kPorts));
}

extern "C" void jx_mon_hold(const svBitVecVal* hold, const svBitVecVal* heads) {
  using namespace tb;
  if (!g_env) return;
  std::vector<uint8_t> head_hold(static_cast<size_t>(kPorts * kQueues));
  for (int k = 0; k < kPorts * kQueues; ++k) {
    head_hold[static_cast<size_t>(k)] = static_cast<uint8_t>(field(heads, k, 1));
  }
  g_env->on_hold(field(hold, 0, kQueues), head_hold);
}

extern "C" void jx_mon_ib_fatal(const svBitVecVal* hit) {
  using namespace tb;
  if (!g_env) return;
  uint32_t inputs = 0;
  for (int i = 0; i < kPorts; ++i) {
    if (field(hit, i * kIbFatalChecks, kIbFatalChecks) != 0) inputs |= 1u << i;
  }
  g_env->on_ib_fatal(inputs);
}

extern "C" void jx_mon_credit(const svBitVecVal* load, const svBitVecVal* value) {
  using namespace tb;
  if (!g_env) return;
  g_env->on_credit(field(load, 0, kPorts), value);
}
#endif
