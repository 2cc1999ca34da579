// ============================================================================
// jx_model.h : whole-switch transaction-level reference model
// ============================================================================

#ifndef JX_MODEL_H
#define JX_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "jx_alloc_model.h"
#include "jx_reseq_model.h"
#include "jx_sel_model.h"

namespace jx {

// Drop reasons, as in jx_defs.vh
constexpr int kDropHeader   = 0;
constexpr int kDropLength   = 1;
constexpr int kDropTuser    = 2;
constexpr int kDropNoSlot   = 3;
constexpr int kDropAdmit    = 4;
constexpr int kDropEmpty    = 5;
constexpr int kDropGroupEcc = 6;
constexpr int kDropDisabled = 7;
constexpr int kDropNone     = -1;

constexpr int kCellsPerStore   = 128;
constexpr int kCongBudget      = 96;   // threshold budget per port, interface 4.4
constexpr int kOutSharedSlots  = 126;
constexpr int kCongCap         = 128;
constexpr int kGroups          = 4096;
constexpr int kMaskScUnknown   = -1000000;
constexpr int kCongShiftMax    = 5;
constexpr int kFreedWindow     = 64;   // SCs a freed input-buffer slot is kept for the NO_SLOT bound
constexpr int kEpochW          = 17;   // JX_EPOCH_W, class SCs per epoch as a power of 2
constexpr int kEpochAgeMax     = 15;   // epoch ages saturate here
constexpr int kAgedAge         = 2;    // JX_AGED_AGE, a head this old is promoted into the first pass
constexpr int kHoldAge         = 12;   // JX_HOLD_AGE, a head this old holds its (output, class)

// Congestion threshold of interface section 4.4 for A_total copies, a budget
// of budget_total cells and CTRL.cong_shift
inline int cong_threshold_for(int total, int budget_total, int cong_shift) {
  int free_cells = budget_total - total > 0 ? budget_total - total : 0;
  int shift = cong_shift < kCongShiftMax ? cong_shift : kCongShiftMax;
  int scaled = shift >= 3 ? free_cells << (shift - 3) : free_cells >> (3 - shift);
  return scaled < kCongCap ? scaled : kCongCap;
}

// Header check byte over bytes 0..14
uint8_t header_crc8(const uint8_t* data, int length);

// Register values the model uses, reset values of the register map
struct ModelConfig {
  std::vector<bool> port_enable;           // per port
  std::vector<uint8_t> class_map;          // per port, bit k = class of priority k
  std::vector<int> port_limit;             // per port, stored cells
  std::vector<std::array<int, 2>> class_limit;  // per port and class, stored cells
  bool age_enable = false;
  int hold_limit = 64;
  int cong_shift = 2;                      // factor 2^(cong_shift-3)
  int cong_total = 0;                      // cell budget of the threshold, 96 * ports
  std::array<int, 2> out_class_limit = {126, 126};
  int diagonal_offset = 0;                 // start diagonal of M_j is (j + offset) mod ports
  std::vector<std::array<int, 2>> xoff_on;   // per port and class, stored cells
  std::vector<std::array<int, 2>> xoff_off;
  int loss_timeout = 4096;                 // cfg_loss_timeout, cycles
  int epoch_w = kEpochW;                   // JX_EPOCH_W of the design
};

// One cell at the ingress, as the AXI sink saw it
struct CellIn {
  int port = 0;
  std::array<uint8_t, 16> header{};        // beat 0 bytes 0..15
  int beats = 8;                           // beats up to and including the first tlast, or
                                           // up to the next tlast for a cell past 8 beats
  bool tuser_last = false;                 // tuser on that last beat
  bool no_slot_seen = false;               // the RTL found no input-buffer slot at the first beat
  bool group_uncorr = false;               // the group lookup returned rsp_uncorr
  int mask_sc = kMaskScUnknown;            // SC whose counts build the pruning mask of the
                                           // decision cycle, kMaskScUnknown if not known
  int first_beat_sc = kMaskScUnknown;      // SC in which the first beat was accepted,
                                           // kMaskScUnknown if not known
  uint64_t tag = 0;                        // harness identifier, returned on delivery
};

struct IngressVerdict {
  bool drop = false;
  int reason = kDropNone;
  int cls = 0;
  uint32_t fanout = 0;                     // unpruned
  uint32_t pruned = 0;                     // enq_fanout
  int fcn = 0;                             // popcount(fanout)
  bool pruned_some = false;                // evt_pruned
  bool exact = true;                       // false: timing inside the SC decides
  bool mismatch = false;                   // observed verdict given, exact, and different
  uint64_t cell = 0;                       // model cell id when admitted
};

// Copy crossbar of one SC, indexed by middle buffer
struct CopyBus {
  std::vector<bool> valid;
  std::vector<int> output, cls, input, seq;
  std::vector<uint64_t> tag;               // harness tag of the cell
  uint32_t alloc_unused = 0;
};

// Match of one SC
struct MatchBus {
  std::vector<bool> gnt_valid;             // per middle buffer
  std::vector<int> gnt_output, gnt_class;
  std::vector<bool> out_valid;             // per output
  std::vector<int> out_src, out_class;
  int start_diagonal = 0;
  std::vector<bool> request;               // (mb, class, output) as the match saw it
  std::vector<bool> aged;                  // (mb, class, output) head_aged as the match saw it
  std::vector<int> reserve_pick;           // (class * ports + output) buffer the reserve term allowed, -1 none
  std::vector<bool> gnt_reserved;          // per middle buffer, the grant takes the reserved slot
};

// Reserve pick of one (output, class): the first buffer m with eligible[m]
// in the order pointer, pointer + 1, ... (mod the buffer count), -1 if none
int reserve_pick_of(const std::vector<bool>& eligible, int pointer);

// Wrapped wavefront from a start diagonal. The first pass takes a pair with a
// high request or an aged low request, and grants the low class there when
// the low head is aged and the high head is not both requesting and aged. The
// second pass takes low requests over what the first left free. Requests and
// aged flags are indexed (mb, class, output), an empty aged vector is all 0.
void wavefront(int ports, const std::vector<bool>& request, const std::vector<bool>& aged, int start,
               MatchBus& match);

// Copy delivered at an output and what it released
struct Released {
  int output;
  int cls;
  int input;
  int seq;
  bool token;                              // kill token, no cell to egress
  uint64_t tag;
};

// Output-buffer slot the resequencer freed without an egress read (kill
// token reached, anonymous token, late copy). Each owes one credit return.
struct FreedSlot {
  int output;
  int cls;
};

struct ScResult {
  int sc = 0;
  SelDecision dec;                         // D_sc
  std::vector<int> dec_queue;              // per input {class, fcn-1}, -1 if not valid
  CopyBus copies;                          // allocation of D_sc-1
  MatchBus match;                          // M_sc
  std::vector<Released> released;          // in release order per output
  std::vector<FreedSlot> freed;            // slots freed by the resequencers in this SC
  std::vector<std::string> errors;         // inconsistencies the model saw in the inputs
};

// The model runs at scheduling-cycle (SC) granularity. SC 0 is the first SC
// after the core reset; the harness numbers SCs by counting sc_start pulses
// from there. While the RTL is in SC j, the harness reports what it observed
// in SC j, then calls end_sc() once, at or after the last cycle of SC j and
// before reporting anything of SC j+1:
//
//   SC j, any order inside the group:
//     set_aged(...)          queue_aged sampled in phase 0 of SC j     -> D_j
//     set_reserve_ok(...)    reserve_ok sampled in phase 0 of SC j     -> M_j, and the
//                            reserve pick loaded in SC j for M_j+1
//     set_head_aged(...)     head_aged sampled in phase 0 of SC j      -> M_j
//     set_order_hold(...)    order_hold sampled in phase 2 of SC j     -> pruning mask loaded
//                            at the start of SC j+1
//     ingress(...)           each cell decided at its last beat in SC j
//                            (ing_evt_valid; call in cycle order, ports of
//                            one cycle in ascending order), before the
//                            enqueue_seen() of the same cell
//     enqueue_seen(p, q)     each sel_enq_valid of port p in SC j      -> D_{j+1}
//                            (q = sel_enq_queue; cells of a port in order)
//     credit_return(o, c)    each cr_valid pulse of output o in SC j   -> M_{j+1}
//     delivery_flags(o, ..)  dl_word_kill / dl_anon seen at output o in SC j
//                            (input_lost: dl_anon with the input array also
//                            uncorrectable, so the token names input 0)
//     loss_timeout(o, ...)   each loss timer expiry at output o in SC j
//     group_write / group_commit  as the group table accepts them in SC j
//     group_commit_launch    the GT_COMMIT write enters its setup cycle
//     group_commit_refused   that write completed with pslverr
//   end_sc() -> ScResult for SC j:
//     dec      D_j              compare with dec_*           held in SC j+1
//     copies   allocation D_j-1 compare with cp_*, alloc_unused held in SC j+1
//     match    M_j              compare with gnt_*, out_*    held in SC j+1
//     released cells released by the resequencers from the copies delivered
//              in SC j (the grants of M_j-1)
//     freed    slots freed by the resequencers in SC j without an egress read
//
// The model masks the VOQ that M_j-1 granted to each buffer in the phase-0
// samples itself (architecture 8.2), so they may be passed unmasked.
//
// Admission verdicts that depend on timing inside an SC (limits, congestion
// thresholds, group commits, a full input buffer) are returned with exact =
// false. The harness passes the verdict it observed to ingress() (drop and
// reason from ing_evt_*, class, fcn and pruned fanout from ib_enq_*); the
// model adopts it where exact is false and flags a mismatch where exact is
// true. Every inconsistency of the inputs is also listed in ScResult.errors.
//
// A multicast lookup near a commit may read either bank (interface section
// 10). From the launch of the commit write to the swap, and after the swap for
// a cell whose first beat was accepted before it, the model accepts the
// verdict of the old or of the new bitmap, each taken whole. Any other
// fanout is a mismatch unless the verdict is inexact for another reason.
// Without first_beat_sc the old bitmap is accepted for 3 SCs after the swap.
//
// Credit returns of an output class may never run ahead of the slots freed
// so far: the freed slots plus the released cells (each read once by the
// egress). A kill token held ahead of expected keeps its slot until reached.
//
// A loss timeout may skip only the number of a copy that arrived as an
// anonymous token; skipping any other number is listed as an error, and so is
// a copy that arrives behind its expected number. A token that named input 0
// for want of its input number excuses both at its output (a fatal event).
//
// Release order across inputs of one class may differ from the RTL when a
// chain of held cells is still releasing (one per cycle) as the next copy
// arrives. Compare released cells per (output, class, input).
//
// Port-level use (set_port_level) serves a harness that sees the ports
// alone, with no enqueue report, decision or grant. The model then cannot
// tell when a cell leaves its input buffer or when a copy reaches its output
// buffer, so its counts become upper bounds and the lower bounds are 0:
//   - an admitted cell may be held until cell_read() reports a copy of it at
//     an egress port, and counts against the slots and limits until then
//   - a copy counts in A[o][c] until copy_delivered(), which the harness
//     calls once the copy can no longer be in any pruning mask
//   - a cell whose admission the model cannot decide counts in both as if
//     admitted with its whole fanout
// NO_SLOT, a limit above 0 and pruning are then never exact. An admission
// is exact while the upper bounds stay below every limit and threshold, and
// while the run is too short for any head to reach the order hold, which the
// ports do not show.
class SwitchModel {
 public:
  explicit SwitchModel(int ports);
  void reset();
  void reset_config();

  ModelConfig& config() { return config_; }
  int ports() const { return ports_; }
  int sc() const { return sc_; }

  // Group table
  void group_write(int group, uint32_t bitmap);   // shadow bank
  void group_commit();                            // swaps at the next sc_start
  void group_commit_launch();                     // commit write in flight, not yet accepted
  void group_commit_refused();                    // that write failed, no swap
  uint32_t group_active(int group) const;
  uint32_t group_shadow(int group) const;

  // Inputs of the current SC
  IngressVerdict ingress(const CellIn& cell, const IngressVerdict* observed = nullptr);
  bool enqueue_seen(int port, int queue);
  void set_aged(int input, int cls, int fcn, bool aged);
  void set_reserve_ok(int mb, int cls, int output, bool ok);
  void set_head_aged(int mb, int cls, int output, bool aged);
  void set_order_hold(int output, int cls, bool hold);
  void credit_return(int output, int cls);
  void delivery_flags(int output, bool kill, bool anon);
  void delivery_flags(int output, bool kill, bool anon, bool input_lost);
  std::vector<Released> loss_timeout(int output, int input, int cls);
  std::vector<Released> loss_timeout(int output);   // picks the waiting pair whose expected copy was destroyed
  int wait_since(int output, int input, int cls) const { return wait_since_[(output * 2 + cls) * ports_ + input]; }

  // Close the current SC
  ScResult end_sc();

  // Port-level use
  void set_port_level(bool on) { port_level_ = on; }
  bool port_level() const { return port_level_; }
  void cell_read(uint64_t tag);
  void copy_delivered(int output, int cls);

  // State views
  const SelectorModel& selector() const { return sel_; }
  const ReseqModel& reseq(int output) const { return reseq_[output]; }
  int cong_count(int output, int cls) const { return cong_[output * 2 + cls]; }
  bool cong_mask(int output, int cls) const;
  int cong_threshold() const;
  int stored(int port, int cls) const;
  int voq_count(int mb, int output, int cls) const;
  int shared_used(int output) const { return out_[output].shared_total; }
  int shared_held(int output, int cls) const { return out_[output].shared[cls]; }
  bool reserve_used(int output, int cls) const { return out_[output].reserve[cls]; }
  // Pointer and pick loaded in the last closed SC j. The pointer has stepped
  // past a reserved grant of M_j-1, and the pick serves M_j+1.
  int reserve_pointer(int output, int cls) const { return rsv_ptr_[cls * ports_ + output]; }
  int reserve_pick(int output, int cls) const { return rsv_pick_[cls * ports_ + output]; }
  bool waiting(int output, int input, int cls) const;
  bool head_ahead(int output, int input, int cls) const;
  bool loss_possible(int output, int input, int cls) const;
  int loss_timer_cycles() const { return jx::loss_timer_cycles(config_.loss_timeout, ports_); }
  int credits_returned(int output, int cls) const { return returned_[output][cls]; }

  // XOFF as the stored cells set it, and the SC of its last change. The RTL
  // follows within two slots, so compare once the value is 4 SCs old.
  bool xoff(int port, int cls) const { return xoff_[port][cls]; }
  int xoff_since(int port, int cls) const { return xoff_since_[port][cls]; }

  // reserve_ok as defined for the middle buffer: an ungranted head that is in
  // order or behind its expected number. The RTL flag follows the broadcast,
  // so it may be 0 for a few cycles where this is 1.
  bool reserve_expected(int mb, int cls, int output) const;

  // Head of a VOQ as the match of the current SC sees it, false while the
  // VOQ holds no copy visible to that match
  bool voq_head(int mb, int cls, int output, int* input, int* seq, uint64_t* tag) const;

  // Epoch ages from the copies written so far (architecture 8.2). The class
  // count of each (output, class) counts its class SCs up to the last closed
  // SC, so the ages are those that the heads hold from phase 4 of that SC to
  // phase 3 of the current SC.
  int head_age(int mb, int cls, int output) const;   // -1 while the VOQ has no visible head
  // head_aged of phase 0 of the current SC, for a VOQ the last match did not grant
  bool head_aged_expected(int mb, int cls, int output) const;
  // head_hold and order_hold of phase 2 of the current SC, with the heads
  // that the last match granted
  bool head_hold_expected(int mb, int cls, int output) const;
  bool order_hold_expected(int output, int cls) const;
  uint64_t class_count(int output, int cls) const { return class_count_[cls * ports_ + output]; }

 private:
  struct Cell {
    uint64_t id;
    uint64_t tag;
    int port;
    int cls;
    int fcn;
    uint32_t pruned;
    int dequeue_sc;                        // decision that took it, -1 while queued
  };
  struct Copy {
    uint64_t tag;
    int input;
    int output;
    int cls;
    int seq;
    int visible_sc;                        // first match that counts it
    uint64_t stamp;                        // class count after the step of its write SC
  };
  struct OutputCredit {
    int shared_total = 0;
    std::array<int, 2> shared{};
    std::array<bool, 2> reserve{};
  };
  struct Delivery {
    int mb;
    int output;
    Copy copy;
  };

  IngressVerdict classify(const CellIn& cell, const uint32_t* bitmap = nullptr) const;
  bool lookup_either(const CellIn& cell, uint32_t* other) const;
  std::vector<int> cong_snapshot(int sc) const;
  int threshold_for(int total) const;
  void classify_pruning_band(IngressVerdict& v) const;
  IngressVerdict classify_limits(const CellIn& cell, IngressVerdict v, int stored_lo, int stored_hi) const;
  void update_xoff(int port);
  bool request(int mb, int output, int cls, const std::vector<bool>& eligible) const;
  int age_of(const Copy& copy) const;
  bool hold_at(int sc, int output, int cls) const;
  bool shared_free(int output, int cls) const;
  void take_credit(int output, int cls, bool shared);
  void apply_credit_returns(int sc);
  int voq(int mb, int output, int cls) const { return (mb * ports_ + output) * 2 + cls; }
  void collect(int output, const std::vector<ReseqOut>& out, const std::array<int, 2>& freed_before,
               std::vector<Released>& released, std::vector<FreedSlot>& freed);

  int ports_;
  ModelConfig config_;
  int sc_ = 0;
  uint64_t next_cell_ = 1;
  std::vector<std::string> errors_;

  // Group table
  std::vector<uint32_t> active_, shadow_, previous_active_;
  bool commit_pending_ = false;
  bool commit_launched_ = false;
  int last_commit_sc_ = -100;

  // Ingress and input buffers
  std::vector<Cell> cells_;                                // every admitted cell, by id - 1
  std::vector<std::array<int, 2>> queued_;                 // per port and class, not yet dequeued
  std::vector<std::deque<uint64_t>> admitted_;             // per port, awaiting enqueue_seen
  std::vector<std::vector<std::deque<uint64_t>>> queues_;  // per input and queue index
  std::vector<std::deque<uint64_t>> in_flight_;            // per port, dequeued, release time unknown
  std::vector<std::deque<int>> freed_sc_;                  // per port, decisions of cells freed lately
  std::vector<std::pair<int, int>> enq_pending_;           // (input, queue) seen in this SC

  // Port-level bookkeeping, kept across reset()
  bool port_level_ = false;
  std::map<uint64_t, std::pair<int, int>> unread_;         // tag -> (port, class), may be held
  std::vector<std::array<int, 2>> unread_count_;           // per port and class

  // Selector, allocation and release pipeline
  SelectorModel sel_;
  AllocModel alloc_;
  SelDecision prev_dec_;
  std::vector<uint64_t> prev_cell_;                        // per input, cell taken by the previous decision
  std::map<int, std::vector<int>> releases_;               // decision index -> buffers released from it

  // Middle buffers and matcher
  std::vector<std::deque<Copy>> voq_;                      // (mb, output, class)
  std::vector<bool> reserve_ok_;                           // (mb, class, output)
  std::vector<bool> head_aged_;                            // (mb, class, output)
  std::vector<int> last_grant_;                            // per buffer, queue granted by the last match, -1 none
  std::vector<int> last_reserve_src_;                      // per queue, buffer of the last match's reserved grant
  std::vector<int> rsv_ptr_;                               // per queue, reserve pointer
  std::vector<int> rsv_pick_;                              // per queue, pick for the next match, -1 none
  std::vector<OutputCredit> out_;
  std::vector<std::pair<int, int>> credit_pending_;        // returns of this SC

  // Delivery and resequencers
  std::vector<Delivery> delivering_;                       // grants of the previous match
  std::vector<std::array<bool, 3>> dl_flags_;              // per output {kill, anon, input lost}
  std::vector<ReseqModel> reseq_;
  std::vector<std::map<int, uint64_t>> out_tags_;          // per output, (input, class, seq) -> tag
  std::vector<Released> released_pending_;
  std::vector<FreedSlot> freed_pending_;
  std::vector<std::set<int>> anon_keys_;                   // per output, destroyed copies not yet skipped
  std::vector<bool> input_lost_seen_;                      // per output, a token named input 0 for want of better
  std::vector<int> wait_since_;                            // (output, class, input) first SC of the present wait, -1 none
  std::vector<int> wait_expected_;                         // same index, expected number of that wait
  std::vector<std::array<int, 2>> returned_;               // credit returns since reset

  // Congestion and flow control
  std::vector<int> cong_;                                  // (output, class)
  std::map<int, std::vector<int>> cong_at_sc_;             // counts at the end of recent SCs
  std::vector<bool> order_hold_;                           // (output, class), last phase-2 sample
  std::map<int, std::vector<bool>> hold_at_sc_;            // phase-2 samples of recent SCs

  // Write order
  std::vector<uint64_t> class_count_;                      // per queue, class SCs up to the last closed SC
  std::vector<bool> class_step_;                           // per queue, copies written in the current SC
  std::vector<std::array<bool, 2>> xoff_;
  std::vector<std::array<int, 2>> xoff_since_;
};

}  // namespace jx

#endif
