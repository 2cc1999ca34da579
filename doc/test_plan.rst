========================
Jiuhua-XBAR Test Plan
========================

Jiuhua-XBAR is verified at two levels. The top-level testbench drives
``jx_top`` at 16 ports and in the reduced 4-port build through its
AXI4-Stream, credit, slot-sync and APB ports, checks every copy decision and match against the transaction-level
model every scheduling cycle (SC), and checks the cells delivered at each
output. The copy selector and the output resequencer, the two hardest units,
also have testbenches of their own against the model, and the egress port has
a small testbench against a reference scheduler. Every run starts from random
initial state with assertions on (``+verilator+rand+reset+2`` and a fixed
``+verilator+seed``). The bound checkers of ``dv/sva`` run in every build.

The ports and registers are specified in the Jiuhua-XBAR Interface
Specification, and the units in the Jiuhua-XBAR Microarchitecture
Specification.


1. Tests
========

1.1 Top-level tests
-------------------

The top-level tests are listed below. ``make tb-test`` builds the testbench at
every size of ``TB_SIZES`` (16 and 4 ports, into ``build/tb16`` and
``build/tb4``, and the short-epoch build ``4e`` below) and runs every test of
the list at 16 and 4 ports, and the tests of its own list at each size. One test runs alone as
``make [TB_PORTS=4] tb-run-NAME``. Every test ends by draining the switch and
checking that each admitted cell left every output of its fanout exactly once,
in order per input. Port numbers are those of the 16-port build. The 4-port
build folds them onto its ports and uses FCNs and fanouts that fit.

In every build with the monitor the order is checked at every output. The
cells of one (input, class) must leave in the order of the copy decisions
that took them, and those of one (input, class, FCN) in the order in which
they entered (interface section 5.1). The testbench files each admitted cell
in its selector queue at the enqueue report and gives it the SC of the
decision that takes it from the head of that queue. Cells lost as the
interface allows are never delivered, so they drop out of the check, and
the check stops from a fatal event to the next core reset.

An ``OUT_LIMIT`` write takes effect before its ``pready``, and the interface
does not say which match first uses the new limit. From the setup cycle of
the write to two SCs after its ``pready``, the match checks and the switch model
keep the old limit until a match comes out as only the new limit gives it,
and use the new limit from that match on. A match that grants the same copies
under both limits but on different slots cannot show the limit in use, and
it fails the test.

Each size has its own list of known failures (``TB_KNOWN_FAIL_16`` and
``TB_KNOWN_FAIL_4``), and the summary gives the run time of every test. At 4
ports the whole suite of 77 tests took 2,764 s of run time inside ``make
test`` of the CI run of commit 537e3c2, 1,760 s of them in stall_two_lossy,
the 75 tests at 16 ports 3,685 s, and the three tests of the short-epoch
build 80 s.

====================  ===============================================================
Test                  What it covers
====================  ===============================================================
unicast               One unicast cell per input per round, four rounds
multicast             Random FCN 2 to 15 from balanced groups, six rounds
broadcast             FCN-16 cells from every input, so each decision takes 16 copies
ptr_wrap              FCN 3, 5, 7 and 11 mixed (2 and 3 at 4 ports), so reservations
                      wrap past the last buffer
bcast_vs_unicast      One broadcast cell and 15 unicast cells in each slot. At least
                      one slot has a decision of the broadcast cell alone and a
                      decision of 15 unicast cells or more (3 at 4 ports)
errors                Every header and length fault, tuser, disabled port, admission
                      and empty-group drops, drop counters and interrupt, PSLVERR
xoff                  Queues pushed past ``cfg_xoff_on`` and drained below
                      ``cfg_xoff_off`` on every port, XOFF timing within two slots
random_mixed          Random unicast and multicast of both classes with tready
                      stalls and scarce downstream credits
credit_exhaust        One output held at three credits per class while the others
                      run
mid_buf_full          Every output held at one credit per class, unicast cells of both
                      classes in turn until the middle buffers fill and admission prunes
mid_buf_top           As mid_buf_full, with the high class sent first and the low class
                      after it
commit_lookups        Group table commit while multicast lookups run and cells wait in
                      the input buffers, then cells of the rewritten group
group_ecc             No ECC event in clean traffic, then a corrected and an
                      uncorrectable group table entry, counters, ``ECC_LOG`` and drops
sync_lock             Lock to a slot-sync pulse three cycles into a slot in traffic,
                      with the next slot 12 cycles after the detection cycle
sync_lock_queued      As sync_lock, with broadcast cells waiting in every input at the
                      stretch. At 16 ports the burst fills the congestion budget, so
                      cells decided while it drains may be dropped as ADMIT, each as
                      the switch model predicts
core_reset            Core reset in mid-traffic, APB access during and right after it,
                      the closing beat of every egress port
apb_reset             APB reset alone in mid-traffic, core registers kept
slot_sync             Lock to a slot-sync pulse in mid-slot with one stretched SC,
                      misaligned pulses, automatic realignment. After the lock and
                      the realigning edge the next slot starts 12 cycles after the
                      detection cycle, timed from the rise of ``slot_sync``
tput_uniform          Uniform pattern for 200,000 cycles at an offered output load of
                      0.95, within 0.005 for the switch and 0.02 for each output.
                      Arrivals, FCNs and fanouts are dealt from shuffled decks, so
                      the offered load cannot drift over the run
tput_two_ports        Two Ports pattern, offered and checked as in tput_uniform
latency               Fixed latency of uncontended unicast cells (limit 48 cycles)
bcast_skew            Start skew of the 16 copies of a broadcast cell (limit 12 cycles)
reserve_return        Four inputs overload one output, so grants take the reserved
                      slot in SCs that also return a credit of that output and class
group_commit          Shadow writes and commits under traffic, refused accesses during
                      the commit copy, cells admitted before a rewrite keep their fanout
ecc_kill              Single-bit errors corrected in the input, middle and output
                      buffers, double-bit errors that kill one copy (middle buffer)
                      or every copy of a cell (input buffer), counted in
                      ``CNT_LOSS`` at each output and then written off, log,
                      counters and an idle switch at the end
anon_timeout          One descriptor destroyed through ``ECC_INJECT``, the lost copy
                      matched with the one the monitor names, the loss timer skips
                      its number, and a later downstream pause longer than the
                      timeout at that output, with cells of every input in both
                      classes, loses no good copy (R2-4)
anon_trickle          One high-class descriptor of a burst from input 1 to output 0
                      destroyed through ``ECC_INJECT`` while the output is stopped at
                      a shared limit of 2 x ``NUM_PORTS`` + 8, then one high-class
                      cell from input 2 to output 0 about every 1,000 cycles until
                      two ``LOSS_TIMEOUT`` periods (2,048 cycles) past the bound. The
                      number is skipped once, with interrupt bit 4 and one
                      ``CNT_LOSS`` at output 0. The middle buffers drain within 12
                      cycles per cell stored at the output, plus 48, plus 96 cycles
                      for every copy still in a middle buffer at the release and
                      every trickle cell sent by then, and the skip is due 8 cycles
                      after the largest of ``LOSS_TIMEOUT``, 2 x ``NUM_PORTS`` and
                      the release bound past that drain (interface section 6.2). The
                      copies held behind it leave in order within the issue bound of
                      the release engine + 6 + 96 x (held copies + 2) cycles of that
                      bound, and every trickle cell is delivered
loss_bound            A burst of 35 high-class unicast cells from input 0 to output
                      3, one per slot, held by an ``OUT_LIMIT`` of 0x7E02 and no
                      downstream credits, with the descriptor array of a middle
                      buffer that holds a waiting copy armed with a two-bit pattern.
                      After the release (``OUT_LIMIT`` 0x7E7E, credits loaded) input
                      1 sends one high-class cell to output 3 every 200 cycles, 20 in
                      all, with a ``LOSS_TIMEOUT`` of 400. The lost copy is the one
                      the arm names, and its number is skipped once, with interrupt
                      bit 4 and one ``CNT_LOSS`` at output 3 and without bit 5. The
                      middle buffers drain within 24 cycles + 6 cycles for every copy
                      queued there at the release and every trickle cell sent by
                      then, and the skip is due 8 cycles after the largest of
                      ``LOSS_TIMEOUT``, 2 x ``NUM_PORTS`` and the release bound (554
                      cycles, 381 at 4 ports) past that drain. The rule of interface
                      section 6.2 is also checked from the deliveries that the
                      monitor sees, and ``CNT_LOSS`` is read back to back to see the
                      skip at the APB. The copy behind the lost number starts egress
                      within the release bound of the skip + 48 cycles, plus 12
                      cycles for every cell that can be ahead of it, and the held
                      copies leave in order
anon_cross            Two pairs of one class at one output each lose a copy and block
                      each other with later copies at the VOQ heads that the other
                      waits on, with the copies aimed at 4 middle buffers: both
                      numbers skipped, no late copy and one ``CNT_LOSS`` per pair
                      (D-3)
anon_cross_trickle    As anon_cross with a third input trickling the class: the skips
                      still come within the bound of interface section 6.2, which the
                      trickle copies do not delay (D-4)
anon_stalled_head     An in-order head held at its VOQ past the timeout by withheld
                      downstream credits is not skipped (D-1)
ecc_log               One double-bit error in middle buffer 2: ``ECC_LOG``, the
                      uncorrectable counter, interrupt bits 1 and 3 without bit 2,
                      and the one killed copy counted in ``CNT_LOSS``
stall_output          Outputs 0 to 3 stalled under FCN-4 traffic, pruning by the
                      threshold, the other outputs at their offered rate (R2-3)
prune_order           Order of a multicast flow while one output of its group is
                      pruned and unpruned (R2-5)
bcast_stall           Broadcast from every input with output 5 stalled: other outputs
                      at their offered rate before and after the overload, copies of
                      the highest output, stopped for a while, aimed at one middle
                      buffer from the pointer and LFSR of the selector model until it
                      passes 126 cells, so aged broadcast heads hold, runs of holds
                      reaching ``hold_limit`` and ended by it, and at most 126 copies
                      held for output 5 in any middle buffer at the end of the stall
                      (R2-1)
bcast_stall_seed127   The same with seed 127 (R2-8)
bcast_stall_pinned    Output 5 stalled under one FCN-15 cell every 4 SCs from one
                      input, which a fixed extra step of the pointer would send to one
                      buffer, then the same flow beside broadcast cells: the other
                      outputs at their offered rate and at most 126 copies held for
                      output 5 in any middle buffer (R2-1)
desc_reserve          A low-class copy with a destroyed descriptor held at the head of
                      its VOQ by timed high-class sweeps, aimed at its middle buffer
                      from a copy of the selector model run over the cells in flight,
                      in every match that could give it the output, while 126 later
                      copies of its input fill the shared output slots: it takes the
                      reserved slot with ``reserve_ok``, is lost once, and the class
                      does not hang (R2-2)
multi_stall           Broadcast and multicast cells at 0.8 load with three outputs
                      (two at 4 ports) stalled downstream in both classes at the
                      largest congestion factor: the other outputs at their offered
                      rate, stalled pairs gaining copies only below the threshold
                      that the switch model computes (capped at 128 copies per
                      pair), the held copies within the budget and the caps of
                      interface section 4.4 and no middle buffer filled by them,
                      then a full drain
irq_pin               ``irq`` against ``INT_STATUS`` and ``INT_ENABLE`` through
                      enables, masks, clears, an APB reset alone (``irq`` and the
                      APB outputs) and a core reset
reset_ports           Core reset in mid-traffic: no ``s_axis_tready``,
                      ``m_axis_tvalid``, ``xoff`` or ``irq`` in any cycle of the
                      reset, and no ``s_axis_tready`` while ``STATUS.init_busy`` reads 1.
                      ``rst_n`` falls while every ingress port is in mid-cell and
                      an egress unit offers a beat, and every ingress port keeps a
                      valid beat and every egress port stays ready until the
                      synchronized core reset falls. The monitor's probes of the
                      unit handshakes show no beat taken by an ingress unit or sent
                      by an egress unit in any cycle of that reset, the ``clk``
                      edge after the fall of ``rst_n`` included. A netlist has no
                      such probes, so the test fails there
low_share             One output overloaded in both classes: no low-class start with
                      ``EG_WEIGHT`` 0, at least a quarter of the starts with 64, and
                      at most (512 + 64 x (G + 1)) / 256 low-class cells in a window
                      of G slots. The token count starts the window at 512 or less,
                      gains at most the weight per slot and loses 256 at every
                      low-class request while high-class cells wait. The extra slot
                      covers the shift from requests to completed cells
ecc_arrays            Single-bit errors injected again and again into the link and
                      free-list arrays of an input and a middle buffer: counted as
                      corrected, ``ECC_LOG`` and interrupt bit 0, no loss. Bursts to
                      one output queue copies behind the VOQ heads while the
                      middle-buffer link is armed. Each free-list window is followed
                      by unarmed traffic that takes every ring entry twice. The
                      second copies are then armed under intact descriptors and
                      raise no event
ib_desc_loss          A double-bit error in an input-buffer descriptor: the one cell
                      lost with no copy sent, ``ECC_LOG``, interrupt bit 1, no
                      ``CNT_LOSS``, traffic going on after it
ib_desc_fatal         As ib_desc_loss with the second copy of the descriptor destroyed
                      as well: ``ECC_LOG`` and interrupt bits of a fatal error, a core
                      reset and traffic after it
link_fatal            A double-bit error in a link entry of a middle buffer with the
                      egress stopped: ``ECC_LOG`` and interrupt bits of a fatal error,
                      a core reset and traffic after it
inject_refused        ``ECC_INJECT`` writes naming an array that the target does not
                      have (1 and 4 of an output buffer, 1 to 4 of the group table,
                      5 to 7 of every unit) or an unknown target: each refused with
                      ``pslverr``, and a single-bit word armed before them still
                      corrected under traffic that reuses every list entry
ob_link_ecc           The link array of output buffer 5, written behind a queue held
                      at zero credits: a single-bit entry corrected with every cell
                      delivered in order, then a double-bit entry read as the head
                      leaves on one credit, with ``ECC_LOG`` bits 8 and 9, interrupt
                      bits 1 and 2 and ``irq``, a core reset and traffic after it
ob_free_ecc           The free list of output buffer 6: a single-bit entry armed at
                      the core reset, unread during the first 128 slots and corrected
                      after them, then a double-bit entry read once the output is
                      stalled, the fatal event and ``irq``, a core reset and traffic
                      after it
ib_free_fatal         A double-bit free-list entry of input buffer 3, written by the
                      read-out of one cell and read by cells with a bad header: the
                      fatal event and ``irq``, registers answering and the causes kept
                      until cleared, a later corrected group-table entry taking
                      ``ECC_LOG``, a core reset and traffic after it
mb_free_fatal         A double-bit free-list entry of middle buffer 2 under one
                      broadcast cell every two slots: the fatal event and ``irq``,
                      registers answering, the egress stopped from the event to a core
                      reset, and traffic after it
word_ecc_single       A single-bit flip put by the testbench backdoor into word 0, 1,
                      2 or 3 of one cell in an input, a middle and an output buffer,
                      twice with the switch otherwise empty and once under mixed
                      traffic: one corrected event of that source per read of the
                      word in ``CNT_ECC_CORR`` and ``ECC_LOG``, interrupt bit 0
                      alone, every copy delivered intact and no ``CNT_LOSS``, then
                      two words of one cell counted as two events
word_ecc_double       As word_ecc_single with two bits of one lane: an input-buffer
                      word kills every copy of its cell, a middle-buffer word the
                      copy of that buffer alone, each counted in ``CNT_LOSS`` at its
                      output with interrupt bits 1 and 3, and an output-buffer word
                      leaves with ``tuser`` and interrupt bit 1 alone. The next cell
                      of the input follows without the loss timer. A corrected word
                      read after the broken one in the same cell leaves these effects
                      as they are.
core_reset_response   A read of ``ID`` and a write of ``ID`` with ``rst_n`` falling 0
                      to 40 ``clk`` cycles after the start of the access: each read
                      returns ``ID`` without error or fails with ``prdata`` 0, and
                      each write fails
group_ecc_rate        One multicast cell per slot from every port to a group of its
                      own with a single-bit entry error: ``CNT_ECC_CORR`` rises by one
                      per lookup
ib_ring_laps          Input buffers 0, 6 and 11 (0 at 4 ports) held just below a
                      port limit of 120 by broadcast cells from the other inputs, in
                      rounds that end at the first pruned copy, while their cells
                      with a fault or at the limit are dropped in SCs that read out
                      other cells: at least 7 laps of each free ring (24 at 4 ports),
                      every fault reported with its own reason, every admitted cell
                      read out and delivered once, no ECC event, loss or XOFF at the
                      end
ecc_copy_corr         In an input buffer and, after a core reset, in a middle
                      buffer, the descriptor of one cell or copy destroyed through
                      ``ECC_INJECT`` and one bit of its second copy flipped by the
                      backdoor in the same entry: one corrected and one
                      uncorrectable event of that source, ``ECC_LOG`` of the
                      uncorrectable one, no fatal event and no ``STATUS.fatal``. The
                      input buffer loses the cell with no copy sent and no
                      ``CNT_LOSS`` and returns the counts of its fanout, and the
                      middle buffer sends one anonymous token naming the copy's
                      input, whose number is skipped once in ``CNT_LOSS``. The bit is
                      placed by a first injection into the second copy alone, which
                      raises no event. Traffic goes on at every port (input buffer
                      with the switch model off)
ecc_same_cycle        Two single-bit errors that one buffer checks in one cycle,
                      twice per buffer: an input-buffer descriptor checked in phase
                      1 of the unlink while a flipped free-list entry moves to the
                      output stage, and a middle-buffer link and word 1 of the copy
                      being delivered, both read in phase 1 (R3-8). Each pair counts
                      two in ``CNT_ECC_CORR`` with ``ECC_LOG`` of that source and
                      interrupt bit 0 alone. Then two double-bit errors per buffer
                      in one cycle: word 3 of the copy being delivered and the
                      descriptor of the copy behind it in a middle buffer, both read
                      in phase 3, and word 1 of one cell and the descriptor of the
                      cell of the next SC in an input buffer, both read in phase 0.
                      Each of these pairs counts two in ``CNT_ECC_UNCORR`` with
                      ``ECC_LOG`` of an uncorrectable event of that source, no fatal
                      event, interrupt bits 1 and 3 (and 4 for the number that the
                      middle buffer's output skips), and one ``CNT_LOSS`` per killed
                      or skipped copy. The input-buffer pair loses both cells and
                      turns the switch model off. The test fails when the
                      descriptor read, the move, the link write or the reads of a
                      pair miss their cycles
stress_backpressure   Every input kept two cells deep in unicast and multicast cells of
                      both classes, with ``m_axis_tready`` low half the time at every
                      egress, three downstream credits per class, XOFF at 3 and 1
                      cells honored by the line card, ageing on at an age limit of
                      4 SCs, and one of four groups at a time rewritten and
                      committed while the others are looked up, for at least 36,000
                      cycles and 10 commits, then a full drain
sync_pin_delay        Slot-sync edges on the free-running grid after a core reset,
                      placed so that the detection delay of 3 cycles decides each
                      outcome: p = 1 and 11 aligned, p = 2 and 10 counted in
                      ``CNT_MISALIGN`` with interrupt bit 6 and ``irq`` 5 cycles
                      after detection, then two locks whose next slot starts 12
                      cycles after detection, after a stretch of ``p`` cycles
sync_lock_first       A ``lock_req`` write and one slot-sync edge detected from 4
                      cycles before to 4 cycles after the end of its execute cycle:
                      edges detected up to the execute cycle are ordinary edges,
                      counted when misaligned, and edges detected after the cycle
                      that follows it lock without being counted
sync_reset_high       ``slot_sync`` rising during a core reset, before it, or two
                      cycles before the core leaves it, and still high when the
                      reset ends: no misaligned event after the reset, then a
                      misaligned edge counted once the pin has fallen and risen
core_reset_hold       Every port cut in mid-cell by a core reset while its source
                      holds the next beat valid: the rest of the cell dropped as
                      LENGTH in ``CNT_DROP_ERR`` with interrupt bit 9, a whole cell
                      admitted after a held beat 0, and no cell admitted before the
                      reset delivered after it
group_swap            One multicast cell per input per slot to one group, at the
                      largest congestion factor, while the group is rewritten and
                      committed, a second commit at once, refused with ``pslverr``
                      during the copy and swapping nothing, and then another rewrite
                      committed once the copy is done. Every cell has the whole old
                      or the whole new fanout with no copy pruned, the old one when
                      its verdict comes before the setup cycle of the commit write
                      and the new one when its first beat is accepted one SC after
                      ``pready``. No input goes back to the old fanout, and no cell
                      with its first beat after the enqueue of a cell with the new
                      fanout has the old one. At least one cell with the old fanout
                      is decided in an SC that starts after the first enqueue with
                      the new one, so it was still queued when the swap took effect
line_rate             Every input at one unicast cell per slot for 2,000 slots, input
                      ``i`` to output ``(i + s) mod N`` with ``s`` stepped every 100
                      slots, ``m_axis_tready`` at 1 and 255 credits: no cell waits
                      at a driver behind the one of its slot, every output starts a
                      cell exactly every 12 cycles after its first 8, and every cell
                      is delivered with no drop and no XOFF
no_slot               Input buffer 0 filled with 128 unicast cells at port and class
                      limits of 255 while broadcast cells of the other inputs take
                      every decision: the next cell dropped as NO_SLOT with
                      ``CNT_DROP_ERR`` and interrupt bit 9, and the 128 held cells
                      delivered once the broadcast cells stop
reg_map               Every register and sampled group-table entry at its reset value
                      after a power-on reset, a core reset alone and an APB reset
                      after it, and unchanged by an APB reset after writes, traffic
                      and a corrected group-table error. Every unmapped class of
                      interface section 8.2 (0x044 to 0x0FC, unaligned addresses,
                      offsets 0x18 and 0x1C of a port block, the blocks from
                      ``NUM_PORTS`` up to 0x3FFC, 0xC000 and above) and writes of
                      read-only registers and of the active window fail with
                      ``pslverr`` and ``prdata`` 0 and change no register, as do a
                      shadow write and a commit while the group table initializes
                      after the core reset. Write-only and pulse fields read 0, and
                      every RW register reads back its field bits alone
class_map             ``PORT_CFG.class_map`` 0xA5 on the odd ports under random
                      unicast and multicast of every priority with ``tready`` stalls
                      and two credits per class, so the class of every enqueue,
                      credit and counter follows the map of its ingress port, then
                      the reset map back after a core reset
class_limit           High-class broadcast cells at three other ports keep the cells
                      of one port in its input buffer: with class limits of 4 and 2
                      the first four high and the first two low cells are admitted
                      and the later ones dropped as ADMIT, then a port limit of 3,
                      with every verdict also against the switch model
w1c_event             A clear of ``INT_STATUS`` bit 9 taking effect 2 cycles before to
                      2 cycles after the cycle in which a header drop sets the bit,
                      timed from the execute cycle of interface section 8.1 and the
                      lag of section 9.7: the bit stays 1 up to the set cycle and
                      reads 0 after it
ecc_sources           Backdoor flips in one word of the copies of a broadcast cell in
                      two middle buffers, read in one cycle: one corrected and one
                      uncorrectable (either order of the ids), two corrected and two
                      uncorrectable. Each error counts one, and ``ECC_LOG`` keeps the
                      uncorrectable error and then the lower id. The test fails when
                      the two reads miss one cycle
sync_pending          With automatic realignment at a count of 1, a second
                      slot-sync edge detected while a lock stretch is pending, during
                      a lock stretch and while a realignment stretch is pending: one
                      stretch of ``p`` cycles, the next slot 12 cycles after the first
                      detection and no count for the second edge
age_starve            Twelve bursts of 100 slots of broadcast cells of both classes at
                      the line rate of every input but input 0, with a port limit of
                      16 cells (3 at 16 ports), 100 quiet slots after each burst,
                      and low-class unicast cells from input 0 at 0.1 cells per
                      slot in the bursts, with ageing on at an age limit of 16 SCs, a
                      hold limit of 4 and the largest congestion factor. The walk
                      takes a broadcast cell while any input holds one, so the age
                      override must move the unicast cells, and every one is decided
                      within ``age_limit + P - 1`` SCs of becoming head, with at least
                      three quarters of them waiting the age limit and a middle
                      buffer available in every decision
slot_reuse            Input 0 at line rate (8 beats and 4 idle cycles per cell)
                      while broadcast cells of inputs 1 and 2 take every decision,
                      so its cells stay in its input buffer. Each round holds 127
                      cells and then drops one, whose slot the cell right behind
                      it must take. At a high limit of 100, after 100 high and 27
                      low cells, six cells of both classes in turn give one ADMIT
                      drop in ``CNT_DROP_H``, one admission in ``CNT_ADMIT_L`` and
                      four NO_SLOT drops in ``CNT_DROP_ERR``. At a port limit of
                      127, thirteen cells of both classes in turn are all ADMIT
                      drops in ``CNT_DROP_H`` and ``CNT_DROP_L``. At the reset
                      limits a cell with a header error, an early ``tlast``,
                      ``tuser`` or an empty group is dropped with its reason, the
                      next cell is admitted and the one after it is NO_SLOT. The
                      switch model checks every verdict as well
limit_lower           Output 0 stopped with ``EG_CREDIT`` at 0 while it holds 30
                      low-class cells, then ``OUT_LIMIT`` written to 0x057E: the
                      low class takes no shared slot while 10 low and 10 high
                      cells more arrive, the high class takes 10, and every cell
                      leaves once and in order after the credits are loaded
                      again. Then random unicast and multicast traffic with
                      ``m_axis_tready`` low 40% of the time, outputs stopped in
                      turn and 12 ``OUT_LIMIT`` writes above and below the shared
                      slots that each class holds. Every write is launched on an
                      idle handshake with its execute cycle in phases 2 to 4 of
                      an SC, so the match checks and the switch model take the
                      new limits from the same match as the design
anon_cross            Two high-class pairs at output 0 with a destroyed descriptor
                      each, their copies aimed at buffers 0 to 3 from the selector
                      model with the output stopped and ``OUT_LIMIT.high`` at 0, so
                      that after the egress runs a later copy of each pair stands
                      at the head of the buffer the other waits on. The limit is
                      then raised to 2 and two ahead heads are held in the shared
                      slots. The pair with the oldest head is skipped first, as
                      the other pair's blocked copy waits behind it, and the
                      other after its blocked copy arrives, each within the
                      bound of interface section 6.2 taken from the deliveries, one
                      ``CNT_LOSS`` per pair, no interrupt bit 5 and no late copy in
                      the switch model, and every good copy delivered once and in
                      order
anon_cross_trickle    The same, with input 3 sending a high-class cell to output 0
                      every 300 cycles or so, aimed at the buffers the tokens left
                      empty, for eight ``LOSS_TIMEOUT`` periods. The first skip is
                      due by a bound taken from the copies written before the
                      trickle, and the second within the release bound and 96
                      cycles for every copy that can be ahead of the blocked copy
                      after the first
anon_stalled_head     The second copy of a high-class burst from input 1 to output 0
                      destroyed. An ``OUT_LIMIT`` write timed to the start
                      diagonals of the matches after it lets the token and a copy
                      of another input through first, so the first copy waits in
                      order at its VOQ head with every slot held and downstream
                      credits withheld for two ``LOSS_TIMEOUT`` periods. When the
                      credits return it is filed before the skip, with no interrupt
                      bit 5 and one ``CNT_LOSS``
====================  ===============================================================

``ECC_INJECT`` reaches only the first word written of a cell, so the two word
tests flip bits through a testbench backdoor (``dv/tb/jx_tb_backdoor.cpp``).
It watches the ports of one bank of the behavioral ``jx_sp_ram`` and flips the
chosen bits in the entry of the next write of that bank, in the cycle after
the write, through the ``mem`` array that ``dv/tb/jx_tb_backdoor.vlt`` makes
public. The two ECC tests above use the same backdoor on the ``jx_tp_ram``
list arrays, where it also flips a stored entry at once and logs reads and
writes, and read the free-list offer and returned counts of the input buffers
and the delivery ports of the middle buffers. ecc_sources uses it on the cell
words of two middle buffers. A build with the RAM macros or the netlist has no
such arrays, so these five tests fail there.

The two tests in the table below hold an output stalled for 11,953,764 cycles
(15.2 epochs of 2^17 SCs) with every check and bound checker on. A run took
1,227 s to 1,256 s at 4 ports on the shared machine, and at 16 ports a stall
of 100,000 cycles took 95 s, so a whole run there would take about 3 hours.
``make test`` runs stall_two_lossy at 4 ports only (``TB_TESTS_4`` in
``dv/tb/tb.mk``), ahead of the other tests of that size, and the coverage runs
leave it out. stall_two_lossy_trickle is run only by name (``make
tb-run-stall_two_lossy_trickle TB_PORTS=4``), because a second 20-minute run
does not fit the time of ``make test``. It passed at 4 ports on the present
RTL, with the skips in the same cycles as stall_two_lossy. At 16
ports the allocation pointer does not come back to a buffer within the first
six copies of the burst at any start in the 4,096 slots that the test
searches, so the test there takes the first start at which a cell of input 0
and a later cell of input 1 can be aimed in the same way (cells 8 and 10). At
that size it has been run only with a stall shortened by ``+cycles=N``.

========================  ===========================================================
Test                      What it covers
========================  ===========================================================
stall_two_lossy           Inputs 0 and 1 send 16 high-class unicast cells each to
                          output 3, one per slot and input 1 six cycles after input
                          0, with a ``LOSS_TIMEOUT`` of 400, ``OUT_LIMIT`` 0x7E01
                          and ``EG_CREDIT`` of output 3 at 0. The first copy and
                          an in-order head take the two slots of the class, and
                          the other 30 copies wait in the middle buffers. The start
                          of the burst is taken from the selector model, so that
                          the descriptor arm of buffer 1 (pattern 0x0A, written
                          before the burst) takes cell 3 of input 0, and the arm
                          of buffer 0 (pattern 0x48, written once that copy is in)
                          takes cell 4 of input 1. Output 3 stays stalled for
                          11,953,764 cycles from the last copy, and ``EG_CREDIT``
                          is then loaded with 0x4040. Both numbers are skipped,
                          each within the rule of interface section 6.2 taken from
                          the deliveries and both within a bound from the release,
                          with ``CNT_ECC_UNCORR`` +2, ``CNT_LOSS`` of output 3 +2,
                          interrupt bit 4 and without bits 2, 3 and 5. The numbers
                          missing are the two aimed at, and every other copy leaves
                          once and in order. An epoch age that counts time instead
                          of the writes of the class leaves the class stuck after
                          3 cells of input 0 and 4 of input 1
stall_two_lossy_trickle   The same, with input 2 sending a high-class cell to output
                          3 every 2^17 SCs of the stall, 15 in all, written behind
                          the waiting copies. The same skips and counts, and every
                          cell of input 2 delivered once and in order
========================  ===========================================================

``reserve_starve`` runs at 4 ports only (``TB_TESTS_4``), where the 4-SC
turn-around of the reserved slot matches the cycle of start diagonals. It is
listed in the table below.

========================  ===========================================================
Test                      What it covers
========================  ===========================================================
reserve_starve            Input 1 first sends nine high-class cells to output 3
                          whose credits downstream keeps. ``OUT_LIMIT`` is then
                          0x7E00, ``EG_CREDIT`` of output 3 0x4000 and
                          ``LOSS_TIMEOUT`` 400. E2 of input 3 takes the reserved
                          slot from buffer 2 and waits in the output buffer, and D0
                          of input 2 waits in order at the head of buffer 0. Input
                          3 then sends a high-class cell to output 3 every fourth
                          SC, each decided with the allocation pointer at buffer 3,
                          and low-class fillers of inputs 0 to 2, counted with the
                          selector model, bring the pointer back in the SCs between.
                          Downstream returns one credit in phase 1 of SC h-2, with
                          h a multiple of 4, and every later credit 4 to 40 cycles
                          after the last beat of its cell, so the slot is free only
                          for matches that start at diagonal 0. Every copy must land
                          in its aimed buffer and the slot must first be granted in
                          ``M_h``. D0 must send its first beat within 180 cycles of
                          SC h, three reserved turns to other buffers and the wait
                          of the pick with one slot of margin, while input 3 keeps
                          sending for 40,000 cycles, and every cell of input 3 must
                          leave once and in order
========================  ===========================================================

The short-epoch build (size ``4e``, ``build/tb4e``) is the 4-port build made
with ``JX_EPOCH_W`` = 8, so an epoch is 256 class SCs, a head is aged after
more than 256 class SCs and the order hold starts after more than 2,816.
``make tb-test`` runs only the tests of ``TB_TESTS_4e`` in it, and ``make
test`` builds it beside the 4-port size. Its tests are listed in the table
below.

========================  ===========================================================
Test                      What it covers
========================  ===========================================================
held_two_lossy            The start of reserve_starve, with input 3 aimed at buffer
                          3 through multicast groups. Two descriptor arms of buffer
                          3 (``ECC_INJECT`` 0x00110223) destroy A0 of input 0 and
                          B0 of input 1, and their tokens pass the reserved slot.
                          With E2 in the slot, D0, B1, B2, A1, A2 and five cells of
                          input 3 are queued in buffers 0, 1, 1, 0, 2 and 3.
                          Input 3 sends a cell into buffer 3 every fourth SC until
                          15 epochs have begun after A2. B must be skipped first
                          and A after B2 has left, each within the rule of
                          interface section 6.2 taken from the deliveries, with
                          ``CNT_LOSS`` of output 3 +2, interrupt bit 4, no late copy
                          and every other copy delivered once and in order
hold_two_lossy            Output 3, high class, ``OUT_LIMIT.high`` 0 and
                          ``LOSS_TIMEOUT`` 0xFFFF. With the output stopped, pairs B
                          and A are queued so that A's destroyed copy waits behind
                          B's later copy, and A's copy a2 stays queued for two loss
                          timers while input 2 sends a cell every 4 SCs into the
                          other buffers. Both skips must meet the rule of interface
                          section 6.2, no queued copy may pass epoch age 13, and the
                          cells of input 2 must be dropped at admission
                          (``CNT_DROP_H``) exactly while a head of age 12 or more
                          is queued, within 3 SCs, and admitted after it leaves
aged_low                  Inputs 0 and 1 keep middle buffer Z matched to the high
                          class in every SC, aimed with the selector model, while a
                          low-class cell D to output 0 waits in Z and input 3 keeps
                          the low class of output 0 moving through other buffers.
                          D must not be granted before its epoch age is 2, and it
                          must be delivered by SC k2 + P + 1, where k2 is the SC
                          whose class count makes it aged
========================  ===========================================================

1.2 Unit tests
--------------

The unit testbenches are listed below. The copy selector testbench runs at 16
and at 4 ports and compares every decision, pointer and count with the model.
The resequencer testbench drives ``jx_output`` with deliveries from a scripted
middle-buffer stand-in and compares every release with the resequencer model.
The stand-in keeps one first-in, first-out VOQ per (buffer, class), writes
the copies in decision order with ``mb_cp_valid`` and answers each broadcast
per buffer, so the model can refuse a skip of a copy that is still queued.

=====================  ================  ====================================================
Testbench              Make target       What it covers
=====================  ================  ====================================================
copy selector          copy-sel-check    Random and sparse traffic with and without ageing,
                                         hold limits 0, 4 and 64, every queue full, buffers
                                         held at 126 and 127, the worked example at 4 ports
resequencer            output-test       In-order traffic, a chain of 30 held cells
                                         released in reverse, kill tokens in order and
                                         early, anonymous token with loss timeout, a slow
                                         copy that is not skipped, a skip under a trickle
                                         of the class from another input, full buffer with
                                         the reserve in use, both ends of the sequence
                                         window, random traffic with a reset in the middle,
                                         two lossy pairs blocking each other with and
                                         without a trickle, a step between an answer and
                                         its use, the granted-head report, the order
                                         counts and ticks of both classes against the
                                         model in every cycle, the epoch case (15 ticks of
                                         each class), the stall case (two lossy pairs
                                         after 15.5 epochs of SCs without a class SC) and
                                         a class that ticks alone. The epoch and stall
                                         cases run at 4 ports only, because at 16 they
                                         take about 25 and 14 minutes
egress port            output-test       Strict priority and low-class share, credits,
                                         tready stalls, stretched SCs, bad words
model self-tests       model-check       Selector, resequencer and switch models, the
                                         port-level bounds of the switch model, the
                                         input-buffer slots of a dropped and a read-out
                                         cell, the worked example decision for decision,
                                         and the addresses, fields and reset values of
                                         ``sw/jx_regs.h`` against the testbench map
=====================  ================  ====================================================


1.3 Requirements
----------------

Every feature, invariant, target, corner case and reset rule of the
customer's requirements is listed below with the top-level test that
exercises it and what that test checks. The checks that every top-level test
makes in every run are named "every test". They are the comparison of each
copy decision (queues, offsets, pointer, available buffers and total) with
the selector model and of each copy and match with the switch model in every
SC, the ``reserve_ok`` flag of every VOQ against the head of the switch
model's VOQ, the legality and maximality of each match against the output
credits, the data, fanout and per-input order of every cell at every output,
the downstream credit count, the spacing of egress cell starts and the held
``m_axis_tdata`` in every cycle, the XOFF edges, the age flag of every queue
head in every SC, the counters read at the end of the test and an idle switch
after the drain. The bound SVA checkers run in every test as well. A test
fails when either model is not linked, or when the SCs compared with the
switch model fall short of the SCs seen with the comparison on by more than
one SC per start of the model and two more.

The features are listed in the following table.

================================  ========================  ======================================================
Requirement                       Top-level test            What it checks
================================  ========================  ======================================================
Header check, class, destination  errors, unicast,          every header, length, ``tuser`` and disabled-port
                                  multicast, class_map      fault dropped with its reason and counter, and the
                                                            class, FCN and pruned fanout of every admitted cell
                                                            against the switch model at its enqueue
Port and class admission limits   errors                    port limit 0 and low-class limit 0 drop with ADMIT,
                                                            ``CNT_DROP_*`` and interrupt bit 9
Full input buffer                 no_slot                   a cell arriving at 128 held cells dropped as NO_SLOT
                                                            ahead of the admission limit, ``CNT_DROP_ERR``,
                                                            interrupt bit 9, the held cells delivered
Slot of a dropped cell            slot_reuse                the slot of a cell dropped at 127 held cells taken by
                                                            the next cell at line rate, for ADMIT, HEADER, LENGTH,
                                                            TUSER and EMPTY drops, with the counters of each round
                                                            against the switch model at its enqueue, with the
                                                            class map of each ingress port
Port and class admission limits   errors, class_limit       port limit 0 and low-class limit 0 drop with ADMIT,
                                                            ``CNT_DROP_*`` and interrupt bit 9, class limits of
                                                            4 and 2 and a port limit of 3 reached exactly
Register map                      reg_map, every test       reset values after each reset, field bits, failing
                                                            accesses of interface section 8.2, write-only reads
XOFF within two slots             xoff, every test          both edges on every port, each within 24 cycles of the
                                                            count crossing its threshold
Group table with SEC-DED          group_ecc                 corrected entry used, uncorrectable entry drops its
                                                            cells as GROUP_ECC, counters and ``ECC_LOG``
Shadow-and-commit, fixed fanout   group_commit,             shadow writes invisible before a commit, refused
                                  commit_lookups            accesses during the copy, cells admitted before a
                                                            rewrite keep their fanout, lookups during the copy
Input queues and age stamps       every test, bcast_stall,  the queue of every enqueue, ``queue_aged`` of every
                                  stress_backpressure       nonempty queue in phase 0 of every SC against the SC
                                                            at which its head became head and ``age_limit``,
                                                            aged heads reaching age holds and ``CNT_HOLD``
Largest-FCN-first selection       every test,               rotation within a level, class order and one decision
                                  tput_uniform,             per SC, every decision against the selector model,
                                  tput_two_ports            which takes the enqueues and releases of the previous
                                                            SC, and no SC other than 6 cycles long
Age override                      bcast_stall, age_starve   age holds, runs ended by ``hold_limit``, interrupt bit
                                                            8, every age pick against the selector model, and
                                                            unicast cells starved by broadcast cells decided
                                                            within ``age_limit + P - 1`` SCs of becoming head
Allocation and sequence numbers   every test, ptr_wrap      middle buffer, output, class, input and sequence
                                                            number of every copy against the switch model
Middle buffers                    mid_buf_full,             one write and one read per SC, buffers filled behind
                                  mid_buf_top               held outputs (the cover points of 126 and 127 cells),
                                                            egress stopping exactly at its credits, full drain
Maximal match with credits        every test,               maximality, class priority through the model, one
                                  credit_exhaust,           grant per output, output-buffer credits and the
                                  reserve_return            reserved slot in every SC
Output limit written in traffic   limit_lower               a class above a lowered ``OUT_LIMIT`` takes no shared
                                                            slot until it drains below it, every match and copy
                                                            against the switch model across each write, every
                                                            cell delivered once and in order
Resequencer and loss timeout      every test,               per-input order at every output, a destroyed
                                  anon_timeout,             descriptor skipped after the timeout, also under a
                                  anon_trickle,             trickle of the same class from another input, kill
                                  loss_bound, ecc_kill,     tokens counted in ``CNT_LOSS``, two pairs of a class
                                  anon_cross,               that block each other both skipped without a late
                                  anon_cross_trickle,       copy, and no skip while the expected copy waits
                                  anon_stalled_head         at a stalled head or is in delivery
Egress priority and low share     low_share                 no low-class start beside a backlogged high class at
                                                            weight 0, at least a quarter of the starts at 64 and
                                                            no more than the token count allows
Downstream credits                credit_exhaust, every     egress stops exactly at its credits, the count rule of
                                  test                      interface section 5.3 in every cycle
Egress cell spacing               every test, line_rate     cell starts of a port at least 12 cycles apart, and
                                                            at least 8 only behind cells that waited at their
                                                            first beat for a credit after a short ``EG_CREDIT``
                                                            load (interface section 5.1), exactly 12 at line rate
AXI4-Stream backpressure          random_mixed              ``m_axis_tready`` low in 30% of the cycles, ingress
                                                            gaps
Slot-sync lock                    slot_sync, sync_lock,     lock with one stretched SC, the next slot 12 cycles
                                  sync_lock_queued          after the detection cycle, misaligned edges counted,
                                                            automatic realignment, ``STATUS`` and counters
Slot-sync pin timing              sync_pin_delay,           detection 3 cycles after the input rises, aligned and
                                  sync_lock_first           misaligned edges decided by that delay, the next slot
                                                            12 cycles after a lock edge, the first edge that a
                                                            lock request takes
Counters                          every test                every per-port counter against the scoreboard
ECC log and counters              ecc_log, ecc_kill,        ``ECC_LOG`` source and kind, corrected and
                                  group_ecc, ecc_arrays,    uncorrectable counters, a later event replacing a
                                  ib_free_fatal,            fatal one in ``ECC_LOG``, two corrected and two
                                  ecc_copy_corr,            uncorrectable errors of one source checked in one
                                  ecc_same_cycle            cycle counted as two
Interrupts                        irq_pin, errors,          ``irq`` against ``INT_STATUS`` and ``INT_ENABLE``, the
                                  ecc_log, slot_sync,       causes of ingress drops, ECC and slot sync, ``irq``
                                  ib_free_fatal,            on a fatal event until its causes are cleared
                                  mb_free_fatal
SEC-DED on every RAM              ecc_kill, group_ecc,      cell words of the input, middle and output buffers,
                                  anon_timeout,             each of the four words by backdoor flips,
                                  ecc_arrays,               middle-buffer descriptors, group table entries, the
                                  ob_link_ecc,              link, free-list and second-copy arrays of the input
                                  ob_free_ecc,              and middle buffers, and the link array and free list
                                  word_ecc_single,          of the output buffers
                                  word_ecc_double,
                                  ecc_copy_corr
Second copy of a descriptor       ecc_copy_corr,            an uncorrectable descriptor handled from a corrected
                                  ecc_arrays                second copy in an input and a middle buffer, and no
                                                            event from a second copy under an intact descriptor
Error injection                   inject_refused            ``pslverr`` for an array that the target does not have
                                                            and for an unknown target, and no injection armed by
                                                            a refused write
Input-buffer descriptor loss      ib_desc_loss              the first cell after the arm lost alone with no copy
                                                            sent, ``ECC_LOG``, interrupt bit 1 alone, no
                                                            ``CNT_LOSS``, traffic going on (switch model off)
Fatal descriptor error            ib_desc_fatal             an input-buffer descriptor and its second copy both
                                                            uncorrectable: the one cell lost, ``ECC_LOG`` bits 8
                                                            and 9, interrupt bits 1 and 2, a core reset and
                                                            traffic after it (switch model off)
Fatal list errors                 link_fatal,               uncorrectable link entries of a middle and an output
                                  ob_link_ecc,              buffer and free-list entries of an input, a middle
                                  ob_free_ecc,              and an output buffer: ``ECC_LOG`` bits 8 and 9 with
                                  ib_free_fatal,            the source, interrupt bits 1 and 2, ``irq``,
                                  mb_free_fatal             ``CNT_ECC_UNCORR``, nothing sent from the broken list,
                                                            a core reset and traffic after it
Output-buffer list ECC            ob_link_ecc, ob_free_ecc  a corrected link and free-list entry used as corrected,
                                                            the free list unread during the first 128 slots after
                                                            a core reset (Microarchitecture Specification, 10.6)
No deadlock, reserved room        bcast_stall,              other outputs at their rate with outputs stalled, the
                                  multi_stall,              reserved slot taken with ``reserve_ok``, an idle
                                  desc_reserve,             switch after every drain, and ``reserve_ok`` at 1 only
                                  reserve_return,           for a head in order, behind or delivered as an
                                  every test                anonymous token, and at 1 for a head in order within
                                                            2P + 6 cycles of its load and of the output reaching
                                                            its number (Microarchitecture Specification, 8.2 and
                                                            10.5), in every buffer without a fatal error since
                                                            the last core reset
Overload and pruning              stall_output,             pruning by the threshold, order of a pruned flow, held
                                  prune_order, multi_stall  copies within the budget
================================  ========================  ======================================================

The age flags are checked in ``dv/tb/jx_tb_age.cpp``. A head becomes head in
the SC of its enqueue when its queue is empty, and otherwise in the SC that
holds the decision unlinking the cell before it (SC n+1 for ``D_n``). In
phase 0 of SC k the flag of a queue must be 1 exactly when k minus that SC is
at least ``age_limit``. The queue that ``dec_*`` names in SC k and the queues
that the selector counts as empty are not checked (Microarchitecture
Specification, 6.1). When ``ib_enq_valid`` and ``sel_enq_valid`` of one
enqueue fall in different SCs, either SC is taken as the enqueue SC, and a
flag that the two SCs decide differently is left open. While an ``AGE`` write
is in flight the old and the new limit are both accepted, and the queues of an
input buffer that raised a fatal event are not checked until the core reset
(Interface Specification, 6.2).

The invariants and targets are listed in the following table.

================================  ========================  ======================================================
Requirement                       Top-level test            What it checks
================================  ========================  ======================================================
One cell per input per SC         every test                one queue per input in each decision record, and every
                                                            decision against the selector model
Fanouts sum to at most 16         every test                ``dec_total`` at most ``NUM_PORTS`` (monitor
                                                            assertion) and equal to the model's total
One copy per middle buffer        every test                one copy per buffer in each record, every copy against
                                                            the switch model
Exactly once, in input order      every test                every admitted cell at every output of its pruned
                                                            fanout once, in copy-decision order per input and
                                                            class and in entry order per input, class and FCN
Maximal match                     every test                no requesting buffer and free output left unmatched
Throughput at 0.95 load           tput_uniform,             offered load of the switch and of each output, no drop
                                  tput_two_ports            and no pruning, delivered within 1% of offered over
                                                            200,000 cycles
Line rate                         line_rate                 one cell per slot on every input taken without
                                                            backlog, one cell start per slot at every output,
                                                            no drop, no XOFF
Decision timing                   tput_uniform,             every SC 6 cycles long, one decision compared and one
                                  tput_two_ports            match checked per SC
Fixed latency                     latency                   the same latency for all 200 cells, at most 48 cycles
Broadcast skew                    bcast_skew                first beats of all copies within 12 cycles
Model checks every SC             every test                decisions and matches compared in every SC at 16 ports
Worked example                    none (``model-check``)    the model's two-cycle example at two inputs and four
                                                            outputs, a model self-test
================================  ========================  ======================================================

The corner cases and reset rules are listed in the following table.

================================  ========================  ======================================================
Requirement                       Top-level test            What it checks
================================  ========================  ======================================================
Pointer wrap inside a cell        ptr_wrap                  at least one decision wraps past the last buffer
Group rewritten, cells queued     group_commit,             cells admitted before the rewrite keep their fanout,
                                  commit_lookups            later cells take the new one
Lookup across a bank swap         group_swap                the whole old or the whole new bitmap for every cell
                                                            at the line rate, the bounds of interface section 10,
                                                            one swap boundary for all ports, a commit during the
                                                            copy refused without a swap, and an old-fanout cell
                                                            still queued at the swap
Broadcast and 15 unicast cells    bcast_vs_unicast          one broadcast and 15 unicast cells in each slot, and
                                                            a slot whose decisions are the broadcast cell alone
                                                            and 15 unicast cells or more
Timeout after an ECC loss         anon_timeout,             the lost copy skipped once by the loss timer, no good
                                  anon_trickle,             copy lost in a later pause longer than the timeout,
                                  loss_bound, anon_cross,   the skip delayed but not restarted by cells of the
                                  anon_cross_trickle,       class from another input, and due within the bound
                                  anon_stalled_head,        of interface section 6.2 after the middle buffers
                                  stall_two_lossy,          drain, two pairs of a class that block each other
                                  stall_two_lossy_trickle   both skipped without a late copy, also after a
                                                            downstream stall of 15.2 epochs, and an in-order
                                                            head stalled past the timeout never skipped
Oldest copy can always move       reserve_starve,           the in-order head gets the reserved slot within its
                                  held_two_lossy,           bound whatever the credit timing, two lossy pairs
                                  hold_two_lossy,           behind a held head both skipped, no queued copy past
                                  aged_low                  epoch age 13 with the class pruned during the hold,
                                                            and an aged low-class head granted ahead of the high
                                                            class
Slot sync mid-slot                slot_sync                 a mid-slot pulse counted without moving the grid, a
                                                            lock from mid-slot with one stretch
Core reset alone                  core_reset, reset_ports   in mid-traffic, APB accesses fail inside the window
                                                            and the first one after it works, closing beat on
                                                            every egress port
APB reset alone                   apb_reset, irq_pin        in mid-traffic, core registers and traffic kept,
                                                            ``irq`` held, APB outputs 0 during the reset
No transfer in reset              reset_ports, irq_pin      no ``s_axis_tready``, ``m_axis_tvalid``, ``xoff`` or
                                                            ``irq`` in core reset, no beat taken or sent by a unit
                                                            in a cycle of the synchronized core reset, the edge
                                                            after the fall of ``rst_n`` included, no
                                                            ``s_axis_tready`` during the group-table
                                                            initialization, no ``pready`` in APB reset
Access right after a reset        core_reset, apb_reset     the first access after each reset window completes
                                                            normally
W1C clear and its event at once   w1c_event                 the event wins when the clear takes effect in the
                                                            cycle that sets the bit
ECC events of several sources     ecc_sources               one count per error and the ``ECC_LOG`` priority of
                                                            interface section 9.3 for two middle buffers in one
                                                            cycle
Slot-sync edge near a stretch     sync_pending              edges detected while a lock or realignment stretch is
                                                            pending or running are ignored
Slot sync high at a core reset    sync_reset_high           no misaligned event after the reset for a pin that
                                                            rose before it ended and is still high
Beat held across a core reset     core_reset_hold           the held beat starts a new cell after the reset, the
                                                            rest of the cut cell dropped as LENGTH, no cell from
                                                            before the reset delivered
Egress data held while idle       every test                ``m_axis_tdata`` at every port in every cycle with
                                                            ``m_axis_tvalid`` 0: the last beat sent, and 0 from
                                                            the end of a core reset to the first cell. It is not
                                                            checked from the fall of ``rst_n`` to the end of the
                                                            core reset, for which the interface gives no value
Random initial state              every test                ``+verilator+rand+reset+2`` with a fixed seed
================================  ========================  ======================================================

1.4 Limits of the tests
-----------------------

The limits of some top-level tests, in what they check or in the seeds on
which they have passed, are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Limit
   * - tput_uniform, tput_two_ports
     - Arrivals, FCNs and fanouts are dealt from shuffled decks, so the
       offered load is exact over the run, but it still varies over windows
       of a few hundred slots. For Uniform at 16 ports it ranges from about 0.88
       to 1.035 over 300 slots, as computed from a copy of the deck scheme
       outside the testbench.
   * - group_swap
     - The bounds of interface section 10 are checked on each side of the
       swap, and each port is checked to switch once. The exact SC of the
       swap is not checked, because the pins do not show it.
   * - sync_pin_delay
     - The outcomes rely on the detection 3 cycles after the rise of
       ``slot_sync``, which an ideal simulation gives. A late synchronizer
       that detects in the fourth cycle cannot be shown.
   * - ecc_copy_corr
     - After the input-buffer case the switch model cannot follow the lost
       cell, so later traffic there is checked by the scoreboard, the
       counters and the selector model only, as in ib_desc_loss.
   * - ib_ring_laps
     - An input buffer stays near full only for a while. A unicast cell is
       held back only in an SC whose copy capacity other inputs take up,
       which puts one copy on every output, twice the egress line rate, and
       the output buffers and the congestion budget take up the excess until
       copies are pruned. The test therefore holds its buffers just below
       the port limit of 120 in rounds that end at the first pruned copy.
       With seed 146 its buffers held 112 cells or more in 12% of the SCs at
       4 ports (3.9 of 41 ring laps) and in 13% to 14% at 16 ports (0.6 to
       0.9 of about 9 laps).
   * - reserve_starve
     - Only buffer 3 competes with the waiting head, so the test passes over
       it once, not ``P - 1`` times, and its bound of 180 cycles is loose
       (45 cycles seen). Downstream returns only credits it owes, so input 1
       first sends nine cells whose credits it keeps, and the eight credits
       after the first come as one pulse per cycle.
   * - hold_two_lossy
     - Two single losses do not stick on the design before the order hold,
       because each pair sets its newer flags while the ages are small, and
       one loss timer at ``OUT_LIMIT.high`` 0 leaves time for about 11
       epochs only. The test therefore chains the pairs so that one copy
       waits two timers, and on the design before the hold it fails on its
       hold checks (a queued copy at age 15, the third input never pruned),
       not on a stuck class. The hold is checked within 3 SCs of its start
       and end, and the exact verdicts are left to the switch model.
   * - aged_low
     - At 4 ports one buffer can be kept matched to the high class for only
       about 1,700 SCs, because every output drains 0.5 cells per SC. The
       test places D near the end of an epoch, so the design before the
       promotion fails 449 SCs past the bound. The results of
       held_two_lossy, hold_two_lossy and aged_low do not change with the
       seed, so each covers one path.
   * - desc_reserve
     - Passes at 16 ports with its own seed and seeds 1 to 20, and at 4
       ports with its own seed and seeds 1 to 100 (R2-2). Another seed is
       given as ``+seed=N``, because ``TB_SEED`` sets only the simulator
       seed. In 20 of the 101 runs at 4 ports one sweep near the end still
       went to every output, because no input was free to send the leading
       cell, and its copy for the output could take the last shared slot.
       Where it does, the test fails and names the high-class copies held in
       the shared slots.


2. Coverage
===========

2.1 Method
----------

``make coverage`` builds the top-level testbench on the 4-port build
(``rtl/jx_reduced.f``) and the copy selector (16 and 4 ports), resequencer
and egress testbenches with Verilator ``--coverage-line`` and
``--coverage-user``. It runs every top-level test except the long-stall
tests and every unit testbench,
the resequencer testbench without its epoch and stall cases, ``COVER_JOBS`` at a time (3 by default), and merges the data with
``verilator_coverage``. Data of a run that fails its own checks is still
counted, and the run is listed in the summary. A run that leaves no data,
for example one that crashes, fails the check unless it is listed with its
reason in ``dv/cover/known_gaps.txt``. The check reads the coverage
data files only, because covergroup results are not available from
``get_coverage()`` in Verilator. The build folder is ``build/cover``, and the
merged data is also annotated onto the sources in ``build/cover/annotate``.

The top level is measured at 4 ports because that build has a quarter of
the port logic and builds and runs much faster, and the RTL is the same code
at either size. The cover points are written in terms of ``NUM_PORTS``, so
at 4 ports ``cp_sixteen_copies`` is a decision that reserves all 4 middle
buffers and ``cp_bcast_beside_15_unicast`` a broadcast cell beside 3 unicast
cells. The copy selector testbench at 16 ports hits the 16-port forms of the
selector points except ``cp_bcast_beside_15_unicast``.

The figures count ``rtl/*.v`` only. Verilator places one point per statement
block and one per branch arm, each with the source lines of its statements.
The two figures are defined from those points as follows:

- A line is a source line that holds a statement of some point. It is hit
  when a point holding it has counted at least once.
- A branch is one arm of an ``if``, an ``else`` (also an empty one), a
  ``case`` item or one side of a ``?:`` operator, named by file, line and
  column. It is hit when it has counted at least once.

Every instance of a module and every build of it count as one point, so a
line or arm is hit when any instance in any run reaches it. The target is 90%
of the lines and 90% of the branches over all files. The check fails below
either target and fails on any cover point that no run hits.

2.2 Exclusions
--------------

Exclusions are listed in ``dv/cover/exclusions.txt``, one function or line
range per entry with its reason. Only constant functions, which are evaluated
at elaboration, are excluded. Code that is not compiled for simulation places no
points and needs no exclusion, which holds for the ASAP7 macro tiling of
``jx_sp_ram`` (``JX_ASAP7_MACROS``). Assertions sit in the bound checkers of
``dv/sva`` and are not counted.

2.3 Cover points
----------------

The cover points of ``dv/sva/jx_cover.sv`` are listed below with the test
expected to hit each. They are bound into every build above, so a unit
testbench can hit a point as well. A point that no run hits is reported as a
gap. The aged heads and the order hold have no cover point, because the
coverage runs use the 4-port build with epochs of 2^17 class SCs, in which
no head ages. They are reached by the tests of the short-epoch build, which
check them directly.

==========================  ===========  ================================================  ========================
Cover point                 Unit         Condition                                         Expected test
==========================  ===========  ================================================  ========================
cp_ptr_wrap_mid_cell        copy_sel     A selected cell's reserved buffers wrap from       ptr_wrap
                                         the last buffer to buffer 0
cp_bcast_beside_unicast     copy_sel     A broadcast cell and unicast cells in              bcast_vs_unicast
                                         consecutive decisions
cp_bcast_beside_15_unicast  copy_sel     As above, with 15 unicast cells                    bcast_vs_unicast
cp_sixteen_copies           copy_sel     A decision reserves 16 buffers                     broadcast
cp_age_hold                 copy_sel     Age hold (``evt_hold``)                            copy selector, aged runs
cp_sel_mb_126               copy_sel     The selector counts 126 cells in a middle          copy selector, dr11
                                         buffer, which is still available
cp_sel_mb_127               copy_sel     The selector counts 127 cells in a middle          copy selector, dr11
                                         buffer, which is not available
cp_mb_126_cells             mid_buf      A middle buffer holds 126 cells                    mid_buf_top
cp_mb_127_cells             mid_buf      A middle buffer holds 127 cells                    mid_buf_top
cp_voq_granted_twice        matcher      One VOQ granted in two consecutive SCs             tput_two_ports
cp_reserved_slot            matcher      A grant takes the reserved output slot             credit_exhaust
cp_chain_3                  output       A chain release of 3 or more held tags             resequencer
cp_kill_token               output       Kill token filed (``evt_kill``)                    resequencer
cp_anon_token               output       Anonymous token filed                              resequencer
cp_loss_timeout             output       Loss timer expires (``evt_loss``)                  resequencer
cp_late_copy                output       Late copy discarded (``evt_late``)                 resequencer
cp_commit_with_lookups      group_table  A lookup accepted during the commit copy           commit_lookups
cp_xoff_raise               ingress      XOFF rises                                         xoff
cp_xoff_drop                ingress      XOFF falls                                         xoff
cp_tready_stall             egress       ``m_axis_tvalid`` with ``m_axis_tready`` low       random_mixed
cp_zero_credit              egress       A class has a cell but no downstream credit        credit_exhaust
cp_sync_mid_slot            slot_timer   Slot-sync pulse more than one cycle off the        slot_sync
                                         slot start
cp_stretched_sc             slot_timer   An idle phase of a stretched SC                    slot_sync
cp_reset_in_flight          top          Core reset asserted with cells in the input or     core_reset
                                         middle buffers
cp_group_rewritten_queued   top          Group table commit after a write, with cells       commit_lookups
                                         queued in the input buffers
cp_no_slot_drop             top          A cell dropped as NO_SLOT                          no_slot
==========================  ===========  ================================================  ========================

A broadcast cell reserves all 16 middle buffers, so no unicast cell can share
its decision. The requirement of a broadcast cell against 15 unicast cells in
one slot is therefore covered by consecutive decisions. The input buffers do
not keep the group of a queued cell, so the rewritten-group point covers a
commit of written entries while any cells are queued, which includes the case
of cells of the rewritten group.

2.4 Results
-----------

The figures below were measured with ``make coverage`` on the 4-port top
level and the unit testbenches. Files in which every line and branch
was hit are left out of the table.

=========================  =======  =======  ========  ==========  ==========
File                       Lines    Hit      Line %    Branches    Branch %
=========================  =======  =======  ========  ==========  ==========
jx_cong.v                  111      111      100.0     23          95.7
jx_copy_sel_tail.v         84       84       100.0     35          97.1
jx_ctrl_regs.v             210      203      96.7      111         92.8
jx_group_table.v           176      175      99.4      77          96.1
jx_ibm.v                   143      141      98.6      82          97.6
jx_ingress.v               163      146      89.6      75          100.0
jx_slot_timer.v            86       85       98.8      29          89.7
All files                  2202     2174     98.7      901         98.0
=========================  =======  =======  ========  ==========  ==========

Every cover point of section 2.3 is hit. ``cp_mb_126_cells`` and
``cp_mb_127_cells`` are hit by ``mid_buf_top`` and ``bcast_stall``.
``cp_age_hold`` is hit by the copy selector testbench and by ``bcast_stall``,
the only top-level test that runs with ageing. Every run passed its own
checks in the last ``make coverage`` (commit bec83db).


3. Formal Proofs
================

3.1 Method
----------

``make formal`` runs the SymbiYosys proofs of ``dv/formal/sby``, two at a time
by default and three in CI (``FORMAL_JOBS``), each with a limit of 1,200 s
(``FORMAL_TIMEOUT``). The limit was 600 s until the input and middle buffer
proofs took close to 10 minutes beside the other CI targets. A proof passes only when SymbiYosys reports PASS. A counterexample, an error, an
unknown result or the time limit fails it. Each unit is placed in a wrapper
(``*_fv.sv``) that resets it in the first cycle, drives ``sc_start`` and
``sc_phase`` from a phase walk that may stretch an SC by idle cycles
(``jx_fv_phase.sv``, shared by the wrappers of the SC-driven units), leaves
every other input free and adds only the assumptions listed in section 3.3.
The cell data RAMs of the middle buffer, input buffer and output buffer are
cut at their read data, which is then free in every cycle, because no property
below reads cell data. A bounded proof checks every trace from reset up to its
depth in cycles. An induction proof holds in every reachable state.

The ownership proofs keep a ghost owner for each of the 128 cells, moved by
the unit's own allocation, enqueue, dequeue and free events. A queued cell
carries its queue and a ticket (the enqueue count of that queue when it was
linked), and a cell on a free ring carries its ring position. The properties
are checked where the events happen, and the counts are checked in every
cycle.

The cell counts are fixed by ``JX_CELLS`` in ``rtl/jx_defs.vh`` and are not
parameters, so every proof below runs with 128 cells. The port count is set
to 4 (``JX_NUM_PORTS``), which gives 8 queues in the middle and input buffers
and 8 (input, class) pairs at the output. This is the smallest configuration
that the RTL builds. With 128 cells a bounded run from reset never reuses a
middle-buffer cell from the free ring, which first happens after 128
allocations. The bounded runs move only a few cells or tags and reuse no cell
from any free ring. The output buffer hands out its first 128 slots from a
counter, so its free ring is checked only in simulation, by the bound
checkers of section 3.4.

The input buffer fills its free ring after reset with a sweep of 64 cycles,
which is longer than a bounded run can afford. ``jx_ibm`` therefore starts in
a state that reset and the sweep reach, at an SC boundary: the sweep
finished, every cell on the ring at its own position, the ring full, no cell
offered, staged, queued or being copied, and every other register free. The
sweep itself is checked only by the simulation checker.

Each of the three newer wrappers also holds the inductive invariants that tie
the free ring, heads, tails, links and the release engine to the ghost state
(every cell against the ring and the lists, no two queued cells with one
ticket, no two held tags with one number). They are compiled with
``JX_FV_INDUCTION``. A k-induction run (``smtbmc yices``, depth 1) of the
middle buffer passed its base case and had not finished its induction step
after 9 minutes, and one of the resequencer had not finished after 10
minutes. The ``abc pdr`` runs of these forms needed more than 4 GB to write
their netlists, and one was stopped by the out-of-memory killer.

Two more forms of the middle buffer were run later, each stopped after at
most 13 minutes. The first left out the cell sums, which follow from the
one-to-one map of ring positions and cells but make a SAT solver count. Its
induction step had not finished after 7 minutes with yices or 13 minutes with
bitwuzla. The second ran that form with 32 cells, from a copy of
``rtl/jx_defs.vh`` with ``JX_CELLS`` lowered, and had not finished after 6
minutes with yices, 10 minutes with bitwuzla or 13 minutes with ``abc pdr``,
which had proved 1 of its assertions by then. So the proofs in ``make
formal`` are bounded, and cell ownership and resequencer order are not proved
beyond the depths of section 3.2. Their depths were then raised at a cost of 25 to 81 s
of processor time each: the middle buffer from 15 to 18, the input buffer
from 8 to 9 and the resequencer from 17 to 18.

3.2 Proofs
----------

The proofs are listed below. The time is the wall-clock time of the last
``make formal`` run (``FORMAL_JOBS=3``, as in CI) on the shared 8-core machine
under a load of about 19. The processor times of the same run were 3 s, 1 s,
21 s, 25 s, 63 s, 119 s, 206 s and 161 s in the order of the table, and the
whole target took 401 s. The input buffer proof was then raised to depth 10,
which covers the fetch stage of its free ring, and its row gives the
processor time of that proof run on its own. The matcher, middle buffer and
resequencer proofs were run again, each on its own, after the list arrays
moved into register files and the match outputs came straight from their
registers. They passed at the depths of the table, whose times are still
those of the earlier run. After the stamps and ages moved to class SCs
(3867d11), the middle-buffer and resequencer proofs passed again at depth 18,
in 408 s and 194 s beside other work. Both set an epoch of two class SCs
(``JX_EPOCH_W`` = 1), and the middle-buffer proof takes the class counts and
ticks of the outputs as free inputs that step and tick as the outputs drive
them. With the reserve pick, the aged heads and the order hold, the matcher
proof was raised to depth 32, the first at which a pointer that stays on the
buffer it granted fails, and passed in 278 s, and the middle-buffer proof
passed again at depth 18 in 390 s, each on its own under a load of 11 to 15.
The matcher proof takes ``head_aged`` as a free input, keeps a pointer, pick
and promotion of its own and asserts that a reserved grant goes only to the
pick.

================  ==================  ============================  =================  ======  =====
Proof             Unit                Size                          Method             Result  Time
================  ==================  ============================  =================  ======  =====
jx_fifo           FIFO                4 entries of 8 bits           induction          PASS    7 s
jx_slot_timer     slot timer          full                          induction          PASS    3 s
jx_copy_sel_tail  copy selector tail  4 ports                       induction          PASS    27 s
jx_matcher        matcher             4 ports                       bounded, depth 32  PASS    278 s
jx_copy_sel       copy selector       4 ports                       bounded, depth 15  PASS    127 s
jx_mid_buf        middle buffer       4 ports, 128 cells, 8 VOQs    bounded, depth 18  PASS    262 s
jx_ibm            input buffer        4 ports, 128 cells, 8 queues  bounded, depth 10  PASS    245 s
jx_reseq          resequencer         4 ports, 128 tags, 8 pairs    bounded, depth 18  PASS    259 s
================  ==================  ============================  =================  ======  =====

The properties of the three newer proofs are the following.

- ``jx_mid_buf``: every cell is exactly one of fresh, on the free ring,
  allocated to the copy of the current SC, or queued in one VOQ, where the cell
  being read stays queued until its unlink in phase 4. An allocated cell was
  fresh or at the ring's read position. A grant reads the oldest cell of its
  VOQ, and the unlink returns that cell to the ring. The occupancy equals the
  allocated and queued cells, and the free count the ring cells, so no cell is
  lost or duplicated when a write and a read meet in one SC.
- ``jx_ibm``: every cell is exactly one of not yet swept, on the free ring, in
  the free output stage, held by the ingress, in the enqueue stage, queued in
  one of the queues, being unlinked, or in the copy stage. A cell handed to the
  ingress was on the ring at its read position. A dequeue unlinks the oldest
  cell of its queue, also when an enqueue of the same queue meets it, and the
  cell read out in the copy cycle is the one copied. The ring count matches
  the ring cells.
- ``jx_reseq``: a copy appended to a class queue in order carries the expected
  number of its (input, class) pair, and a chain release takes exactly one
  held tag, whose pair and number are those searched and whose number is
  expected. The expected number then steps by one, so copies of one pair leave
  in sequence order and none twice. An arrival is never given the slot of a
  held tag. For a held tag chosen freely by the solver (so for every tag), the
  tag is never behind its expected number, it is being searched for once its
  predecessor is in or was declared lost (its pair is pending, or the release
  engine holds its number), and it is released within 12 cycles of that
  point. Every ECC check of the output (a cell word, link or free-list entry,
  or a broken list) gives exactly one event two cycles later, and no word
  check meets a list check in one cycle. The bound checker
  ``jx_output_sva`` asserts the same event timing in every simulation.

3.3 Assumptions
---------------

Every assumption of the newer proofs is listed below with its reason.

==========  ============================================================  ====================================================
Proof       Assumption                                                    Reason
==========  ============================================================  ====================================================
all         Reset in the first cycle (``jx_ibm``: see below)              Control state is reset, nothing relies on initial
                                                                          values
mid_buf     ``cp_*`` and ``gnt_*`` change only at ``sc_start``            The allocator and the matcher hold them for the SC
mid_buf     A copy arrives only while ``occupancy`` is below 128          The copy selector counts the buffer and offers at
                                                                          most 126 cells
mid_buf     A grant names a VOQ that held a copy before its SC, counted   The matcher counts copies of earlier SCs net of
            from ``cp_*`` and ``gnt_*`` at the ports                      grants (Microarchitecture Specification, 9.1)
ibm         Start after reset and the sweep, as described in 3.1          The sweep is longer than the bounded run
ibm         ``free_take`` only while ``free_valid``                       Handshake of the free list
ibm         ``enq_cell`` and ``rel_cell`` name a cell that the ingress    The ingress owns a taken cell until it enqueues or
            took and has not yet enqueued or released, and not one cell   releases it
            in both
ibm         A dequeue names a queue that held a cell before its SC,       The copy selector sees the enqueues of SC n-1 and
            counted from ``sel_enq_*`` and the dequeues                   the dequeues of D(n-1) in D(n)
reseq       ``in_*`` change only at ``sc_start``                          The match is held for the delivery SC
reseq       A copy arrives only on a credit, and a returned credit is     The matcher's credits (Microarchitecture
            usable six cycles after its ``cr_valid`` at the earliest      Specification, 9.2)
reseq       An arriving (input, class, number) matches no held tag        A number is unique within the window
                                                                          (Microarchitecture Specification, 8.2)
==========  ============================================================  ====================================================

The inductive form of ``jx_reseq`` also assumes that an arrival is never
given the slot of a held tag, which the bounded form asserts, because the
output buffer's slot lists are not part of that form.

3.4 Simulation forms
--------------------

Each formal property is also written as a concurrent assertion in a checker
bound into the unit, so it runs in every top-level build. The checkers of the
newer proofs are listed below.

=================================  ==========
Checker                            Unit
=================================  ==========
``dv/sva/jx_mid_buf_own_sva.sv``   jx_mid_buf
``dv/sva/jx_ibm_own_sva.sv``       jx_ibm
``dv/sva/jx_reseq_order_sva.sv``   jx_output
=================================  ==========

All three ran without firing in the top-level tests unicast, multicast,
broadcast, random_mixed, ptr_wrap, bcast_vs_unicast, credit_exhaust,
core_reset, tput_uniform and tput_two_ports at 16 ports with ``TB_SEED`` 7.

The checkers keep their own reference owners and a reference queue per VOQ
or queue, so they check the same properties by a second route over whole
runs, including the reuse of cells from the free rings. They stop at the
first ``evt_fatal`` until the next reset, because an uncorrectable link or
free-list entry loses cells by design. The resequencer checker asserts the
release bound of 30 cycles from the moment a held copy becomes in
order, and also checks the uniqueness of arriving numbers that the proof
assumes.



4. Mutants
==========

4.1 Method
----------

The mutant table ``dv/mutants/mutants.tsv`` holds 30 deliberate one-line
faults, drawn by ``dv/mutants/draw.py`` with ``shuf`` from a fixed random
source over the RTL lines that read a signal, half of them in control logic.
Each row names its file, the old and new text of the line and the test that
must catch it. ``make mutants`` (``dv/mutants/run.sh``) copies ``rtl/`` and
``dv/`` under ``build/mutants/``, applies one row to the copy and runs the
row's test there. The line is found by its old text, and where the text
occurs more than once, by the occurrence nearest the drawn line number, so
edits elsewhere in a file do not move a row.

The unmutated design is built once for each kind of testbench and must pass
every test of the table. Where the coverage runs of the same tree passed
those tests on the same seeds, they stand for it. These baseline jobs run
after the mutants, and in CI they wait for the coverage runs, which run at
the same time (``MUTANT_BASE_WAIT``). ``MUTANT_JOBS`` copies build at a time
(two by default, three in CI), and the top-level and resequencer copies
compile their C++ without optimization, because their build takes far longer
than their test. Where ccache is installed, every copy compiles through it,
and a copy recompiles only the generated files that its line changes.

A row is killed when its test reports the failure itself: its failure
verdict, a bound assertion or the cycle watchdog of the harness. A build
error, a crash without a verdict and a wall-clock time-out are no kill. A
survivor gets a new test that kills it or an equivalence proof, and at most
two rows are waived, each with its reason in the table. A row leaves the
table only when it does not build or its line is gone, and ``draw.py draw``
then adds rows, so the table keeps 30 live drawn rows.

Rows m37 to m42 are not drawn. They were chosen by hand for the reserve pick,
the aged heads and the order hold, whose lines did not exist when the table
was drawn, and they count apart from the 30. A row whose test is named
``top4e:NAME`` runs ``+test=NAME`` on the short-epoch 4-port build
(``TB_PORTS=4e``). The coverage runs leave that build out, so its unmutated
baseline is always built and run.

4.2 Results
-----------

The outcome of the 36 rows under ``make mutants`` is summarized in the table
below. The result of each row, and the reason of each waiver, is in the
table itself. Row m23 left the table when the copy selector was pipelined,
because its line is gone, and row m31 was drawn in its place
(``draw.py draw --count 1 --seed jx-mutants-2``). Row m08 left it when the
allocator's sequence counters became one flat vector, and row m32 was drawn
in its place (``draw.py draw --count 1 --seed jx-mutants-3``). A draw of an
odd count gives its extra row to the class that the table has fewer of, so
the table keeps 15 control and 15 datapath rows.
Row m21 was waived, because its test ``random_mixed`` did not catch it.
It now names ``slot_sync``, whose bound checker of the slot timer fails
on it, and ``make mutants MUTANT_ARGS=m21`` reports it killed. Rows m09 and
m20 left the table when the match came straight from the matcher's result
registers and the list arrays moved into register files, and row m17 when
the middle buffer took its word-out phase from a register. Rows m33, m34
and m35 were drawn in their places, one row at a time with
``draw.py draw --count 1`` and its default seed, so each went to the
control class that the table then had fewer of. All three are killed.
Row m02, the waived row on the receive register of the output buffer, left
the table when its line was gone, and row m36 was drawn in its place.
Row m36 was waived, because ``random_mixed``, ``errors`` and
``multi_stall`` pass with it. It now names ``ib_ring_laps``, whose drops at
the port limit and for faults free slots in the SCs in which the input
buffer reads cells out. The cell ownership checker of the input buffer
fails on it, and ``make mutants MUTANT_ARGS=m36`` reports it killed.

=========  ====  ============================================================
Outcome    Rows  Rows and tests
=========  ====  ============================================================
killed     30    unit testbenches: m01, m03 to m06, m14, m24, m25; 4-port top
                 level: 22 rows by ``random_mixed``, ``apb_reset``,
                 ``group_ecc``, ``sync_lock``, ``slot_sync``, ``mid_buf_top``,
                 ``mid_buf_full`` and ``ib_ring_laps``
killed     6     hand-chosen rows m37 to m42: m37 to m39 by ``reserve_return``
                 at 4 ports, m40 and m42 by ``aged_low`` and m41 by
                 ``hold_two_lossy`` in the short-epoch build
waived     0
=========  ====  ============================================================

In CI every row runs. A row recorded as killed that survives fails the run,
and a waived row may survive. The unmutated design passes every named test.
