// ============================================================================
// jx_tb_env.h : top-level testbench environment
// ============================================================================

#ifndef JX_TB_ENV_H
#define JX_TB_ENV_H

#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <tuple>
#include <unordered_map>
#include <vector>

#include "Vjx_top.h"
#include "jx_tb_regs.h"
#include "jx_tb_age.h"
#include "verilated.h"

#ifdef JX_HAVE_SEL_MODEL
#include "jx_sel_model.h"
#endif

#ifdef JX_HAVE_SWITCH_MODEL
#include "jx_model.h"
#endif

// The gate-level build sees the ports only and takes the ingress verdicts
// from the switch model.
#if defined(JX_TB_PORT_ONLY) && !defined(JX_HAVE_SWITCH_MODEL)
#error "the port-only build needs the switch model"
#endif

#ifndef JX_PORTS
#define JX_PORTS 16
#endif

namespace tb {

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------
constexpr int kPorts     = JX_PORTS;
constexpr int kPortW     = (kPorts <= 4) ? 2 : 4;
constexpr int kFcnW      = kPortW + 1;
constexpr int kQueueW    = kPortW + 1;
constexpr int kQueues    = 2 * kPorts;
constexpr int kSeqW      = 12;
constexpr int kDropW     = 3;
constexpr int kBeats     = 8;
constexpr int kBeatWords = 8;  // 32-bit words per 256-bit beat
constexpr int kSlot      = 12;
constexpr int kSc        = 6;
constexpr uint32_t kAllPorts = (kPorts == 32) ? 0xFFFFFFFFu : ((1u << kPorts) - 1u);
constexpr int kScUnknown     = -1000000;  // SC not known, as kMaskScUnknown of the switch model

constexpr int kDropHeader   = 0;
constexpr int kDropLength   = 1;
constexpr int kDropTuser    = 2;
constexpr int kDropNoSlot   = 3;
constexpr int kDropAdmit    = 4;
constexpr int kDropEmpty    = 5;
constexpr int kDropGroupEcc = 6;
constexpr int kDropDisabled = 7;

inline uint32_t port_reg(int port, uint32_t offset) {
  return kPortBase + kPortStride * static_cast<uint32_t>(port) + offset;
}

inline int popcount(uint32_t v) { return __builtin_popcount(v); }

inline std::string hex(uint32_t v) {
  char text[16];
  std::snprintf(text, sizeof(text), "0x%x", v);
  return text;
}

// Cell count of random traffic at 16 ports, scaled to the port count
inline uint64_t per_port(uint64_t cells) { return cells * static_cast<uint64_t>(kPorts) / 16u; }

struct TestFail : std::runtime_error {
  explicit TestFail(const std::string& what) : std::runtime_error(what) {}
};

// ----------------------------------------------------------------------------
// Cell header CRC-8, polynomial 0x07, MSB first
// ----------------------------------------------------------------------------
inline uint8_t crc8(const uint8_t* bytes, int count) {
  uint8_t crc = 0;
  for (int k = 0; k < count; ++k) {
    crc ^= bytes[k];
    for (int bit = 0; bit < 8; ++bit) {
      crc = (crc & 0x80) ? static_cast<uint8_t>((crc << 1) ^ 0x07) : static_cast<uint8_t>(crc << 1);
    }
  }
  return crc;
}

// ----------------------------------------------------------------------------
// Cells
// ----------------------------------------------------------------------------
enum class Fault {
  kNone,
  kVersion,
  kCrc,
  kReserved0,
  kReserved1,
  kDest,
  kShort,
  kLong,
  kTuser,
};

enum class CellState { kQueued, kSending, kSent, kAdmitted, kDone, kDropped, kLost };

struct Cell {
  int input = 0;
  uint32_t serial = 0;
  int prio = 0;
  int cls = 0;
  bool mcast = false;
  int dest = 0;
  uint32_t fanout = 0;  // unpruned fanout the testbench expects
  uint32_t alt_fanout = 0;  // the other fanout a lookup across a group-table swap may give
  Fault fault = Fault::kNone;
  int expect_drop = -1;   // reason that must be reported, -1 if none
  bool may_drop = false;  // admission and no-slot drops allowed
  uint8_t header[16] = {};
  CellState state = CellState::kQueued;
  uint32_t pruned = 0;     // fanout as enqueued
  uint32_t delivered = 0;  // outputs seen at egress
  uint64_t enq_cycle = 0;
  uint64_t first_sc_cycle = 0;  // first SC boundary strictly after the selector's enqueue report
  uint64_t sel_cycle = 0;       // cycle of the enqueue report to the selector
  uint64_t enq_sc_cycle = 0;    // first SC boundary after the input buffer's enqueue report
  std::array<uint64_t, 32> first_beat{};
  int beats = kBeats;
  uint64_t ing_cycle = 0;  // cycle of the ingress event
  uint64_t accept_cycle = 0;  // clk edge that accepted the first beat
  int accept_sc = kScUnknown;  // model SC of that edge
  int64_t dec_sc = -1;         // SC count of the copy decision that took it, -1 before it
  uint64_t dec_cycle = 0;      // first cycle of the SC of that decision
};

using Beat = std::array<uint32_t, kBeatWords>;

// Cell tag: input port and serial number
inline uint64_t cell_key(uint32_t input, uint32_t serial) {
  return (static_cast<uint64_t>(input) << 32) | serial;
}

// Payload word generator keyed by the cell tag
inline uint32_t payload_word(int input, uint32_t serial, int index) {
  uint64_t x = (static_cast<uint64_t>(input) << 40) ^ (static_cast<uint64_t>(serial) << 8) ^
               static_cast<uint64_t>(index);
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  x ^= x >> 31;
  return static_cast<uint32_t>(x);
}

constexpr uint32_t kTagMagic = 0x4A58u;

inline uint32_t image_checksum(const std::vector<Beat>& beats) {
  uint32_t sum = 0;
  for (int b = 0; b < kBeats; ++b) {
    for (int w = (b == 0 ? 4 : 0); w < kBeatWords; ++w) {
      if (b == kBeats - 1 && w == kBeatWords - 1) continue;
      sum = sum * 31u + beats[b][w];
    }
  }
  return sum;
}

// The full 8-beat image of a cell: header, tag, payload and checksum
inline std::vector<Beat> cell_image(const Cell& cell) {
  std::vector<Beat> beats(kBeats);
  for (int w = 0; w < 4; ++w) {
    beats[0][w] = static_cast<uint32_t>(cell.header[4 * w]) |
                  (static_cast<uint32_t>(cell.header[4 * w + 1]) << 8) |
                  (static_cast<uint32_t>(cell.header[4 * w + 2]) << 16) |
                  (static_cast<uint32_t>(cell.header[4 * w + 3]) << 24);
  }
  beats[0][4] = (kTagMagic << 16) | (static_cast<uint32_t>(cell.input) << 8) |
                static_cast<uint32_t>(cell.prio);
  beats[0][5] = cell.serial;
  int index = 0;
  for (int w = 6; w < kBeatWords; ++w) beats[0][w] = payload_word(cell.input, cell.serial, index++);
  for (int b = 1; b < kBeats; ++b) {
    for (int w = 0; w < kBeatWords; ++w) beats[b][w] = payload_word(cell.input, cell.serial, index++);
  }
  beats[kBeats - 1][kBeatWords - 1] = image_checksum(beats);
  return beats;
}


// ----------------------------------------------------------------------------
// Per-SC record of the scheduling observer
// ----------------------------------------------------------------------------
struct ScRecord {
  uint64_t cycle = 0;
  int count = 0;
  bool second = false;
  uint32_t dec_valid = 0;
  std::array<int, 32> dec_queue{};
  std::array<int, 32> dec_offset{};
  int dec_ptr = 0;
  uint32_t dec_avail = 0;
  int dec_total = 0;
  uint32_t unused = 0;
  uint32_t cp_valid = 0;
  std::array<int, 32> cp_output{}, cp_class{}, cp_input{}, cp_seq{};
  uint32_t gnt_valid = 0;
  std::array<int, 32> gnt_output{}, gnt_class{};
  uint32_t out_valid = 0;
  std::array<int, 32> out_src{}, out_class{};
  std::vector<uint8_t> reserve_ok;  // [m * kQueues + c * kPorts + o]
  std::vector<uint8_t> aged;        // [i * kQueues + q]
  std::vector<uint8_t> head_aged;   // [m * kQueues + c * kPorts + o]
};

struct EnqReport {
  int cls;
  int fcn;
  uint32_t fanout;
  uint64_t cycle;
  int mask_sc;  // model SC whose counts build the pruning mask of the decision
};

struct IngEvent {
  int cls;
  bool drop;
  int reason;
  bool pruned;
};

// ----------------------------------------------------------------------------
// Test options
// ----------------------------------------------------------------------------
struct Options {
  double tready_prob = 1.0;      // egress ready probability per cycle
  double gap_prob = 0.0;         // ingress idle probability per cycle
  int credit_load = 255;         // downstream credits per class
  int credit_delay_min = 4;      // credit return delay in cycles
  int credit_delay_max = 16;
  uint64_t watchdog = 20000;     // cycles without progress while cells are outstanding
  bool allow_admission_drops = false;
  bool honor_xoff = false;       // line card stops new cells of a class while XOFF
  bool check_match = true;       // maximal and legal match every SC
  bool check_decisions = true;   // compare decisions with the selector model
  bool check_model = true;       // compare copies and match with the switch model
  bool check_idle_credits = true;  // credits and VOQs back to empty at the end of the test
  bool hold_on_reset = false;    // a source keeps its beat valid across a core reset
};

// ----------------------------------------------------------------------------
// Environment
// ----------------------------------------------------------------------------
class Env {
 public:
  Env(const std::string& name, uint64_t seed, int argc, char** argv);
  ~Env();

  // Time
  void step_edge();
  void run(uint64_t cycles);
  void run_until(const std::function<bool()>& done, uint64_t limit, const char* what);
  uint64_t cycle() const { return cycle_; }
  uint64_t pcycle() const { return pcycle_; }
  uint64_t time_ps() const { return time_ps_; }

  // Time of rising clk edge n
  static constexpr uint64_t clk_edge_ps(uint64_t cycle) { return (2 * cycle - 1) * kClkHalf; }
  static constexpr uint64_t clk_period_ps() { return 2 * kClkHalf; }

  // Resets
  void core_reset_assert();
  void core_reset_release();
  void apb_reset_assert();
  void apb_reset_release();
  void power_on_reset();
  bool core_in_reset() const { return mon_in_reset_; }
  bool rst_n() const { return rst_n_; }

  // Port levels as sampled between edges
  bool irq() const { return top_->irq != 0; }
  uint32_t ingress_ready() const { return static_cast<uint32_t>(top_->s_axis_tready); }
  uint32_t ingress_valid() const { return static_cast<uint32_t>(top_->s_axis_tvalid); }
  uint32_t egress_valid() const { return static_cast<uint32_t>(top_->m_axis_tvalid); }
  uint64_t xoff_level() const { return static_cast<uint64_t>(top_->xoff); }
  bool apb_outputs_zero() const { return !top_->pready && !top_->pslverr && top_->prdata == 0; }

  // APB
  uint32_t apb_read(uint32_t addr, bool* err = nullptr);
  void apb_write(uint32_t addr, uint32_t data, bool* err = nullptr);
  void model_config_write(uint32_t addr, uint32_t data);
  void apb_start(bool write, uint32_t addr, uint32_t data);
  bool apb_busy() const { return apb_state_ != 0 || apb_pending_; }
  bool apb_last_err() const { return apb_err_; }
  uint32_t apb_last_rdata() const { return apb_rdata_; }
  int apb_last_cycles() const { return apb_cycles_; }
  void apb_wait(uint64_t limit_pclk, const char* what);

  // OUT_LIMIT write launched on an idle handshake with its execute cycle in
  // the middle of an SC. The match checks and the switch model take the new
  // limits from the first match after that cycle. A test that needs that
  // match to be a given one passes a check of its SC count.
  void out_limit_write(uint32_t data, const std::function<bool(int)>& first_match = nullptr);

  // Configuration
  void configure();
  void set_group(int group, uint32_t fanout) { groups_[group] = fanout; }
  uint32_t group(int group) const;
  void load_credits(int port, int high, int low);

  // Traffic
  // Holds s_axis_tvalid high on the given ingress ports over the drivers,
  // with the data on the wire. The switch must not take such a beat, so a
  // test holds one only while the core is in reset.
  void hold_ingress(uint32_t ports);
  Cell* new_cell(int input, int prio, bool mcast, int dest, Fault fault = Fault::kNone);
  void send(Cell* cell);
  size_t queued(int port) const { return drivers_[port].queue.size(); }
  uint64_t outstanding() const { return outstanding_; }
  void drain(uint64_t limit);
  void pulse_slot_sync(int width);
  // Beat on the ingress wire of a port and its cell, -1 and null when idle
  int wire_beat(int port) const;
  Cell* wire_cell(int port) const;
  // An admitted cell whose missing copies the test has matched with CNT_LOSS
  void write_off(Cell* cell);
  // One more cell at the port must leave with tuser, after an uncorrectable
  // output-buffer word that the test put there itself
  void expect_bad_cell(int port) { ++sinks_[port].bad_armed; }

  // Checks
  void error(const std::string& what);
  void match_error(const std::string& what);
  void expect(bool cond, const std::string& what) {
    if (!cond) error(what);
  }
  int errors() const { return errors_; }
  void check_counters();
  void final_checks();

  // Monitor reports
  void on_sc(const ScRecord& rec);
  void on_cycle(bool in_reset, int phase, bool slot, bool hold, const std::vector<EnqReport>& enq,
                const std::vector<int>& enq_port, const std::vector<std::pair<int, int>>& sel_enq,
                const std::vector<std::pair<int, IngEvent>>& ing, uint32_t cr_valid,
                uint32_t cr_class);
  void on_stored(uint32_t xoff, const uint32_t* stored);
  void on_flags(uint32_t anon, uint32_t kill, uint32_t fatal, uint32_t loss);
  void on_credit(uint32_t load, const uint32_t* value);
  void on_ib_fatal(uint32_t inputs);
  void on_hold(uint32_t order_hold, const std::vector<uint8_t>& head_hold);

  Options opt;
  std::mt19937_64 rng;
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng); }
  int randint(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }

  // Statistics
  uint64_t sc_seen = 0;
  uint64_t sc_bad_period = 0;
  uint64_t sc_stretched = 0;
  uint64_t decisions_compared = 0;
  uint64_t decisions_skipped = 0;
  uint64_t matches_checked = 0;
  uint64_t reserve_grants = 0;              // grants that took a reserved slot
  uint64_t reserve_grants_with_return = 0;  // the same, with a return of the pair in that SC
  uint64_t promoted_grants = 0;             // low-class grants of the first wavefront pass
  std::array<int, 32> grant_kind{};           // slot of each buffer's grant in this record: 1 shared, 2 reserved
  std::array<int, 32> grant_shared_held{};    // shared slots of its output held by both classes before it
  // Shared output-buffer slots held per class after the last match checked
  int shared_held(int port, int cls) const { return credit_shared_[port][cls]; }
  uint64_t copies_delivered = 0;
  std::vector<std::pair<uint64_t, int>> loss_skips;  // cycle and output of every loss-timer skip
  uint64_t cells_delivered = 0;
  uint64_t drops_seen = 0;
  uint64_t pointer_wraps = 0;
  uint64_t decisions_nonempty = 0;
  uint64_t decision_order_checks = 0;  // copies checked against the decision order of their (input, class)
  uint64_t bcast_unicast_pairs = 0;    // consecutive decisions of a lone broadcast cell and P - 1 unicast cells
  uint64_t bcast_unicast_slots = 0;    // the same, with both decisions in one slot
  uint64_t slots_seen = 0;             // slot starts out of core reset
  uint64_t cells_cut_by_reset = 0;
  uint64_t bad_frames = 0;        // frames with tuser after an output-buffer injection
  uint64_t credit_loads_timed = 0;  // EG_CREDIT loads whose edge was checked
  uint64_t hold_checks = 0;         // idle port cycles whose held tdata was checked
  uint64_t hold_zero_checks = 0;    // the same, before the first beat after a core reset
  std::vector<uint64_t> latencies;
  std::vector<uint64_t> sel_latencies;
  std::vector<uint64_t> enq_latencies;  // from the SC boundary after the input buffer's report
  std::vector<const Cell*> latency_cells;
  std::vector<uint64_t> skews;
  std::array<uint64_t, 32> xoff_rises{}, xoff_falls{};
  bool measure_window = false;
  uint64_t window_copies_delivered = 0;
  uint64_t window_copies_offered = 0;
  std::array<uint32_t, 32> cong_pruned{};
  std::vector<uint32_t> xoff_thresh;  // XOFF_THRESH per port, 0 keeps the reset value
  int cfg_port_limit = 128;
  int cfg_class_limit_h = 128;
  int cfg_class_limit_l = 128;
  uint32_t cfg_class_map = 0x0F;  // written to every port by configure()
  // Class of a priority at an ingress port, from the PORT_CFG.class_map that
  // the switch holds
  int class_of(int port, int prio) const { return static_cast<int>((class_map_[port] >> (prio & 7)) & 1u); }
  uint32_t cfg_port_enable = kAllPorts;
  bool cfg_age_enable = false;
  int cfg_hold_limit = 64;
  int cfg_out_limit_h = 126;
  int cfg_out_limit_l = 126;
  uint64_t out_limit_timed = 0;                 // timed OUT_LIMIT writes taken by the checks
  uint64_t out_limit_cycle = 0;                 // first cycle that held the last of them
  std::array<uint64_t, 2> out_limit_below{};    // of those, per class, below the shared slots held at an output
  bool model_linked() const;
#ifdef JX_HAVE_SEL_MODEL
  // Selector model after the last SC record, for stimulus that follows the
  // allocation pointer
  const jx::SelectorModel& selector_model() const { return *sel_model_; }
  // Decision that the model predicts for the next SC record
  bool have_selector_prediction() const { return have_prediction_; }
  const jx::SelDecision& selector_prediction() const { return prediction_; }
#endif
  bool switch_model_linked() const;
  uint64_t model_scs_compared = 0;
  uint64_t model_disagreements = 0;
  uint64_t model_late_enqueues = 0;
  uint64_t model_scs_on = 0;           // SC records seen with the model comparison on
  uint64_t model_starts = 0;           // starts of the switch model, after every reset
  uint64_t reserve_flags_checked = 0;  // reserve_ok at 1 checked against the model's VOQ head
  uint64_t reserve_heads_due = 0;      // samples of a head in order past the bound of its flag
  uint64_t reserve_ahead_flags = 0;    // heads ahead of expected that had reserve_ok
  uint64_t reserve_desc_shown = 0;     // of those, delivered as anonymous tokens
  uint64_t aged_flags_checked = 0;     // head_aged samples checked against the model's epoch ages
  uint64_t aged_flags_set = 0;         // of those, at 1
  uint64_t hold_flags_checked = 0;     // head_hold samples checked against the model's epoch ages
  uint64_t hold_flags_set = 0;         // of those, at 1
  uint32_t xoff_state() const { return xoff_now_; }
  uint64_t last_sc_cycle() const { return last_sc_cycle_; }
  uint64_t last_slot_cycle() const { return last_slot_cycle_; }
  uint64_t tx(int port, int cls) const { return exp_tx_[port][cls]; }
  bool closed_after_reset(int port) const { return !sinks_[port].expect_close; }
  std::array<bool, 32> hold_returns{};

  // Age holds seen on sel_evt_hold, and runs of them in consecutive SCs
  uint64_t hold_pulses = 0;
  int hold_run = 0;
  int hold_run_max = 0;
  uint64_t hold_runs = 0;

  // Called with every SC record after the environment's own checks
  std::function<void(const ScRecord&)> sc_hook;

  // Called before every rising clk edge, with the inputs of that edge applied
  std::function<void()> edge_hook;
  VerilatedContext* context() const { return ctx_.get(); }
  const char* top_name() const { return top_->name(); }

  // Word that differed from the image in the last bad frame of each port, -1
  // if none did
  std::array<int, 32> bad_word{};

  // Egress cell starts checked against the slot, and those after a credit wait
  uint64_t spacing_checks = 0;
  uint64_t spacing_waived = 0;
  // Called at the first cycle in which a cell presents its first beat
  std::function<void(int port, uint64_t cycle)> egress_start_hook;
  // Cells the switch model holds in the input buffer of a port, both classes
  int model_stored(int port) const;

 private:
  void clk_rise();
  void clk_fall();
  void pclk_rise();
  void pclk_fall();
  void ingress_pre();
  void ingress_post();
  void egress_pre();
  void egress_hold(uint32_t valid);
  void egress_post();
  void egress_spacing();
  void downstream_post();
  void credit_post();
  void frame_done(int port, std::vector<Beat>& beats, std::vector<int>& tuser,
                  std::vector<int>& tlast, uint64_t first_cycle);
  void resolve_cell(Cell* cell);
  void pair_enq(int port);
  void sel_file(int port, Cell* cell, int queue);
  void decision_take(const ScRecord& rec);
  void check_match(const ScRecord& prev, const ScRecord& rec);
  bool limit_followed() const;
  void limit_apply();
  void limit_follow(const ScRecord& rec);
  void model_sc(const ScRecord& rec);
  void switch_model_sc(const ScRecord& rec);
  void switch_model_reset();
  void switch_model_flush(int port);
  void reserve_reset();
  void model_use_checks();
  void model_case(const std::string& what);
  void idle_sc(const ScRecord& rec);
  void idle_check();
  void latency_mark(Cell* cell);
  void core_state_lost();
  void port_observe();
  void port_delivered(const Cell* cell, int port);
  void drivers_abort();
  void hold_cut(int port);
  void check_xoff();
  int mask_sc(int phase) const;
  void age_sc(const ScRecord& rec);
  void age_summary() const;
  Cell* bad_frame_cell(int port, const std::vector<Beat>& beats);

  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vjx_top> top_;
  std::string name_;
  int errors_ = 0;
  int match_errors_ = 0;

  // Clocks, picoseconds
  uint64_t time_ps_ = 0;
  uint64_t next_clk_ = 0;
  uint64_t next_pclk_ = 0;
  bool clk_level_ = false;
  bool pclk_level_ = false;
  uint64_t cycle_ = 0;
  uint64_t pcycle_ = 0;
  static constexpr uint64_t kClkHalf  = 833;   // 600 MHz core
  static constexpr uint64_t kPclkHalf = 5003;  // about 100 MHz APB, unrelated to the core

  // Resets
  bool rst_n_ = false;
  bool presetn_ = false;
  bool mon_in_reset_ = true;
  bool seen_reset_ = false;
  int port_release_cycles_ = 0;
  uint32_t port_credit_value_ = 0;

  // PORT_CFG.class_map per port, followed through accepted writes and core resets
  static std::array<uint32_t, 32> reset_class_maps() {
    std::array<uint32_t, 32> maps;
    maps.fill(0x0Fu);
    return maps;
  }
  void track_class_map(uint32_t addr, uint32_t data);
  std::array<uint32_t, 32> class_map_ = reset_class_maps();

  // Ingress drivers
  struct Driver {
    std::deque<Cell*> queue;
    Cell* current = nullptr;
    std::vector<Beat> image;
    int beat = 0;
    int nbeats = kBeats;
    bool valid = false;
    std::deque<Cell*> sent;         // waiting for the ingress result
    std::deque<Cell*> admitted;     // waiting for the enqueue report
    std::deque<EnqReport> enq;      // enqueue reports not yet paired
    std::deque<uint64_t> sel_cycles;  // selector enqueue reports not yet paired
    std::deque<int> sel_queues;       // their queues
    std::deque<Cell*> sel_wait;       // admitted cells waiting for that report
  };
  std::array<Driver, 32> drivers_;
  uint32_t s_valid_ = 0;
  uint32_t s_fire_ = 0;
  uint32_t ingress_held_ = 0;

  // Egress monitors and downstream
  struct Sink {
    std::vector<Beat> beats;
    std::vector<int> tuser;
    std::vector<int> tlast;
    uint64_t first_cycle = 0;
    bool expect_close = true;
    bool closed_once = false;
    std::deque<std::pair<uint64_t, int>> returns;  // (cycle, class)
    int credit[2] = {0, 0};          // downstream credit count as the egress holds it
    bool presented = false;          // first beat of the next cell presented, credit taken
    int bad_armed = 0;               // double-bit output-buffer injections not yet seen
    Beat held{};                     // tdata while tvalid is 0
    bool held_known = false;         // false while no rule gives the held tdata
    bool held_reset = false;         // held tdata is the 0 of a core reset
    bool held_reported = false;      // mismatch of this idle run already reported
  };
  std::array<Sink, 32> sinks_;

  // Cell starts of each egress port
  struct Spacing {
    bool started = false;
    uint64_t last_start = 0;
    bool backlog = false;                 // the last cell was held up, or followed one closely
    bool held = false;                    // a beat since the last start waited for m_axis_tready
    std::array<bool, 2> no_credit{};      // class had no usable credit in the previous cycle
    std::array<int, 2> wait_left{};       // starts that may follow a credit wait since a short load
  };
  std::array<Spacing, 32> spacing_;
  uint64_t last_stretch_cycle_ = 0;  // SC boundary that ended the last stretch
  bool stretched_ = false;
  bool hold_window_ = true;        // from the fall of rst_n until the core has left reset
  bool hold_window_reset_ = false;  // the core was seen in reset within that window
  uint32_t m_ready_ = 0;
  uint32_t m_fire_ = 0;
  std::array<Beat, 32> m_data_{};
  uint32_t m_last_ = 0;
  uint32_t m_user_ = 0;
  uint32_t credit_now_ = 0;
  std::array<int, 32> take_class_{};       // class whose credit a first beat takes at this edge, -1 none
  uint32_t load_now_ = 0;                  // EG_CREDIT loads at this edge
  std::array<uint32_t, 32> load_value_{};
  uint32_t load_next_ = 0;
  std::array<uint32_t, 32> load_value_next_{};
  int load_check_port_ = -1;               // EG_CREDIT write whose load edge is checked
  int load_check_edges_ = 0;
  uint64_t last_pready_ps_ = 0;

  // OUT_LIMIT write whose first match is not yet known
  static constexpr uint64_t kLimitFollow = 2 * kSc;
  bool limit_pending_ = false;
  std::array<int, 2> limit_next_{};
  uint64_t limit_until_ = 0;  // 0 while the write is in flight

  // Slot sync
  int slot_sync_left_ = 0;

  // Timed OUT_LIMIT write: launched, then taken by the checks
  bool limit_timed_ = false;
  bool timed_pending_ = false;
  uint32_t timed_value_ = 0;
  uint64_t timed_effect_ = 0;  // first cycle that holds the new value
  void timed_take();

  // APB
  int apb_state_ = 0;  // 0 idle, 1 setup, 2 access
  bool apb_pending_ = false;
  bool apb_req_write_ = false;
  uint32_t apb_req_addr_ = 0;
  uint32_t apb_req_data_ = 0;
  bool apb_err_ = false;
  uint32_t apb_rdata_ = 0;
  int apb_cycles_ = 0;
  bool apb_done_ = false;

  // Scoreboard
  std::unordered_map<uint64_t, std::unique_ptr<Cell>> cells_;
  std::array<uint32_t, 32> serial_{};
  std::map<std::tuple<int, int, int>, int64_t> last_serial_;  // (input, output, class)
  std::map<std::tuple<int, int, int>, int64_t> last_dec_sc_;  // (input, output, class)
  std::vector<std::deque<Cell*>> sel_queue_;    // [input * kQueues + queue], cells in selector order
  std::vector<std::deque<std::pair<int64_t, uint64_t>>> sel_early_;  // decisions ahead of their cell
  bool order_undefined_ = false;  // a fatal event since the last core reset
  std::map<int, uint32_t> groups_;
  uint64_t outstanding_ = 0;
  uint64_t last_progress_ = 0;
  std::array<std::array<uint64_t, 2>, 32> exp_admit_{}, exp_drop_{}, exp_tx_{};
  std::array<uint64_t, 32> exp_drop_err_{};
  std::vector<Cell*> latency_probe_;

  // Scheduling observer state
  bool have_prev_sc_ = false;
  ScRecord prev_sc_;
  uint64_t last_sc_cycle_ = 0;
  std::vector<std::pair<int, int>> sel_enq_sc_;  // enqueues of the current SC
  uint32_t cr_sc_valid_[2][32] = {};             // returns per SC bucket count [bucket][o*2+c]
  std::array<std::array<int, 2>, 32> credit_shared_{};   // shared slots held per output, class
  std::array<std::array<int, 2>, 32> credit_reserve_{};  // reserve in use per output, class
  std::vector<int> voq_;                                 // (mb, output, class)
  std::vector<int> cr_this_sc_;                          // (output, class) returns in this SC
  std::vector<int> check_ptr_;                           // reserve pointer per queue
  std::array<std::vector<int>, 2> check_pick_;           // picks loaded in the last two SCs, oldest first
  std::deque<uint64_t> recent_sc_;
  bool match_primed_ = false;
  int sc_since_reset_ = 0;
  uint32_t xoff_now_ = 0;
  uint64_t last_slot_cycle_ = 0;
  bool hold_this_sc_ = false;
  std::array<std::array<uint64_t, 2>, 32> stored_above_{}, stored_below_{};
  std::array<std::array<uint64_t, 2>, 32> xoff_late_since_{};
  // Idle bookkeeping of copies, grants and output credits
  std::vector<int64_t> idle_voq_;                        // (mb, output, class) ungranted copies
  std::array<std::array<int64_t, 2>, 32> idle_held_{};   // output slots held per output, class
  bool idle_have_prev_ = false;
  ScRecord idle_prev_;
  int idle_errors_ = 0;

  // Age stamps of the queue heads
  std::unique_ptr<AgeCheck> age_;
  int age_errors_ = 0;

#ifdef JX_HAVE_SWITCH_MODEL
  std::unique_ptr<jx::SwitchModel> sw_model_;
  bool sw_started_ = false;
  std::vector<int> sw_offsets_;                          // start diagonal offsets still possible
  std::array<std::deque<int>, 32> sw_sel_pending_;       // enqueue reports ahead of the admission
  std::array<int, 32> sw_admitted_{};                    // admitted cells not yet reported enqueued
  uint32_t sw_anon_ = 0;                                 // delivery flags of this SC per middle buffer
  uint32_t sw_kill_ = 0;
  uint32_t sw_fatal_ = 0;
  // Port-only build: copies seen at egress, by the cycle they leave every
  // pruning mask, and the verdicts left to timing
  std::deque<std::tuple<uint64_t, int, int>> port_copies_;  // (cycle, output, class)
  uint64_t port_timed_verdicts_ = 0;
  int port_held_max_ = 0;

  // Reserved-slot flags against the model's VOQ heads
  struct ReserveHead {
    bool valid = false;
    int input = 0;
    int seq = 0;
    uint64_t tag = 0;
    uint64_t loaded = 0;     // cycle by which the buffer holds it as its head
    std::string note;        // reserve_ok seen while it was ahead, must be anonymous
    bool reported = false;   // missing flag already reported
  };
  void reserve_check(const ScRecord& rec, const jx::ScResult& res);
  void age_flag_check(const ScRecord& rec);
  std::vector<ReserveHead> reserve_heads_;                // (mb, class, output)
  std::vector<int> reserve_expected_;                     // (output, class, input), model
  std::vector<uint64_t> reserve_settled_;                 // cycle from which the design holds it
  std::array<std::string, 32> reserve_anon_due_;          // per buffer, flagged head delivered in this SC
  uint32_t sw_anon_closed_ = 0;                           // anonymous flags of the SC just closed
  uint32_t sw_fatal_closed_ = 0;                          // fatal flags of the SC just closed
  uint32_t reserve_broken_ = 0;                           // buffers with a fatal error since the last reset
#endif
#ifdef JX_HAVE_SEL_MODEL
  std::unique_ptr<jx::SelectorModel> sel_model_;
  bool have_prediction_ = false;
  jx::SelDecision prediction_;
  uint32_t release_prev_ = 0;
  int release_prev_count_[32] = {};
#endif
};

// ----------------------------------------------------------------------------
// Register snapshots of the ECC and loss tests
// ----------------------------------------------------------------------------
struct EccView {
  uint32_t corr = 0;
  uint32_t uncorr = 0;
  uint32_t log = 0;
  uint32_t status = 0;
};

inline EccView ecc_view(Env& env) {
  EccView v;
  v.corr = env.apb_read(kRegCntEccCorr);
  v.uncorr = env.apb_read(kRegCntEccUncorr);
  v.log = env.apb_read(kRegEccLog);
  v.status = env.apb_read(kRegIntStatus);
  return v;
}

inline std::array<uint32_t, 32> read_loss(Env& env) {
  std::array<uint32_t, 32> loss{};
  for (int p = 0; p < kPorts; ++p) loss[p] = env.apb_read(port_reg(p, kCntLoss));
  return loss;
}

}  // namespace tb

#endif
