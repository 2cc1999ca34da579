=====================================
Jiuhua-XBAR Design Review Record
=====================================

The architecture was reviewed before design work by working concrete cases
through it: operations that meet on the same state, full queues, errors and
resets in mid-operation, and the budgets. Every finding below came with a case
that failed on the plan, and the plan was changed before the RTL was written.
A second set of cases was worked through the fixed plan later, and the
ordering and credit protocol was then model-checked (``make model``). This
record keeps the failing case, its severity, the fix and the test or run that
covers it. Test names are top-level tests of ``make test`` unless another
target is named.


1. Findings on the Plan
=======================

The findings on the plan are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A VOQ holding one copy is granted in SC 20, read in SC 21 and requested
       again at the SC 21 boundary, so it is granted twice and a credit leaks.
       At 0.95 load the shared credits leak away.
     - critical
     - The matcher keeps VOQ counts net of its own grants, and a grant clears
       the in-order flag of the head.
     - the end-of-test credit and VOQ-grant check of every top-level
       test, ``tput_uniform``, the matcher checker, ``make formal``
       (matcher), ``make model`` (pipeline model)
   * - DR-02
     - A queue of two cells is taken twice and then read as nonempty, or a
       queue of three reads empty after two. The new head's aged flag was taken
       from the old head.
     - critical
     - The selector keeps an occupancy count per queue. The age stamp is the
       SC at which a cell became head.
     - ``make copy-sel-check`` (queue-count case), decisions compared with the
       model in every top-level test
   * - DR-03
     - With C = 16, input 0 holding an FCN-10 cell and input 1 holding FCN-10
       and FCN-6 cells, one candidate per input sends 10 copies where the
       reference loop sends 16.
     - major
     - The full walk with per-input fallback, computed exactly in at most four
       capacity-halving segments.
     - ``make copy-sel-check`` (fallback case), ``model-check``
       (``test_sel_model``)
   * - DR-04
     - Group 4,000 gains output 9 in the shadow during the post-commit copy,
       the copy writes the old bitmap back, and the next commit drops output 9.
     - major
     - Shadow writes and commits are refused with PSLVERR while the copy or
       the post-reset initialization runs.
     - ``group_commit``
   * - DR-05
     - A low-class copy held behind a high-class burst for 360 cycles is
       skipped by a blind loss timer, then arrives and is discarded.
     - major
     - Killed copies arrive as tokens that keep their number. The timer runs
       only for a pair with a recorded loss (section 2, M-1 to M-3).
     - ``make output-test``, ``make model``
   * - DR-06
     - With outputs 5 and 6 stalled and a static limit of 1,024 per (output,
       class), stuck copies exceed the 2,048 middle-buffer cells and C falls
       to 0. One full buffer also starved every FCN-16 cell.
     - critical
     - A dynamic admission threshold, and an aged head that does not fit holds
       the decision until the buffers drain.
     - ``stall_output``
   * - DR-07
     - A poisoned copy discarded at the middle-buffer read took an output
       credit, possibly the reserved slot, and never returned it.
     - critical
     - Every killed copy crosses the delivery crossbar as a token, so its slot
       and credit come back.
     - ``ecc_kill``
   * - DR-08
     - A core reset alone reloaded the egress credits while downstream still
       held cells, so downstream overflowed.
     - critical
     - Egress credits are zero after a core reset until software loads them.
       The cell cut off by the reset is closed as a bad frame.
     - ``core_reset``
   * - DR-09
     - A slot-sync edge inside the synchronizer's sampling window is seen at
       phase 0 or 1, and realignment stretches SCs by 1 and 11 cycles while
       locked.
     - major
     - A pulse within one cycle of the slot start counts as aligned.
     - ``slot_sync``
   * - DR-10
     - Two realignment stretches inside one cell's path take it to 52 cycles.
     - critical
     - Once locked the grid runs free. Realignment happens only on a lock
       request or with automatic realignment, as a counted stretch of one SC.
     - ``slot_sync``, ``tput_uniform`` (no SC other than 6 cycles)
   * - DR-11
     - A buffer at 127 cells takes a copy from decision k, and decision k+1
       still counts it available and selects a broadcast that cannot be
       placed.
     - major
     - The selector counts middle-buffer occupancy itself, and a buffer is
       available only at 126 cells or fewer.
     - ``make copy-sel-check`` (buffers at 126 and 127 cells)
   * - DR-12
     - The 512 sequence counters (6,144 bits) fell under the rule that puts
       every array over 4,096 bits in single-port RAM, and one decision needs
       16 read-modify-writes.
     - major
     - Sequence counters, queue counts and expected numbers are flops on
       purpose, each listed with its reason in the microarchitecture.
     - ``make lint``, ``make elab``
   * - DR-13
     - At full AXI rate the two group-table replicas were busy with lookups
       every cycle, so the post-commit copy never ran.
     - minor
     - A port gets at most one lookup per slot, which leaves four cycles per
       slot per replica.
     - group-table checker (one lookup per port per slot),
       ``group_commit``


2. Cases on the Fixed Plan
==========================

The cases worked through the fixed plan, and the findings of the protocol
model, are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1
     - Broadcast-only traffic places output 5's copies in the same middle
       buffer every decision. Output 5 stalls, that buffer reaches 127 cells,
       and every aged FCN-16 head holds the decision, so all outputs stop.
     - critical
     - The allocation pointer takes an extra step after every fourth
       decision, of a size drawn from an LFSR, so a buffer takes output 5's
       copies in turns of four decisions. The congestion threshold is taken
       from a budget of ``96 * P`` cells and capped at 128 copies per pair,
       so output 5 holds at most 256 copies and all stalled pairs fewer than
       96 per buffer on average (architecture section 16.1). An age hold
       ends after ``hold_limit`` SCs.
     - ``bcast_stall``, ``bcast_stall_pinned``
   * - R2-2
     - A low-class copy whose descriptor is destroyed waits at a VOQ head while
       126 later copies from its input fill the shared slots. It is never in
       order, so it cannot take the reserved slot, and the class hangs.
     - critical
     - A head with a destroyed descriptor, or with a number behind the
       expected one, may take its class's reserved slot.
     - ``desc_reserve``
   * - R2-3
     - With outputs 0 to 3 stalled and a factor of 1/2, 1,024 admitted copies
       still wait in input buffers when the threshold closes, and they later
       fill every middle buffer.
     - critical
     - The threshold counts every admitted copy not yet delivered, including
       those in input buffers.
     - ``stall_output``
   * - R2-4
     - One destroyed descriptor keeps a per-class lost count at 1, and every
       later long pause lets the loss timer skip a good copy on any input.
     - major
     - The lost count is kept per (input, class), and the timer runs only
       while no VOQ head of the class can move in order (M-1).
     - ``anon_timeout``, ``make model``
   * - R2-5
     - Cell A of a flow is pruned to FCN 7 and cell B, one slot later, is not
       (FCN 8). B is copied first, so healthy outputs 0 to 6 send B before A.
     - major
     - A pruned cell is queued at the FCN of its unpruned fanout, the selector
       counts that FCN, and the unused reserved buffers are returned.
     - ``prune_order``
   * - R2-6
     - An egress port is cut off after 3 beats by a core reset. Its next cell
       is merged by downstream into one 11-beat frame and lost uncounted.
     - major
     - After a core reset each egress port sends one beat with tlast and tuser
       set before its first cell.
     - ``core_reset``, ``make output-test`` (egress closing beat)
   * - R2-7
     - At a fully loaded output, arrivals keep pairs 0 to 30 pending, and the
       release engine serves the lowest pending pair first. Pair 31 then
       holds an in-order tag for as long as the load lasts.
     - major
     - Pending pairs are served in rotating order, which bounds the wait to
       ``2P - 1`` issues of other pairs (architecture section 10.5).
     - the wait-bound checker in every top-level test
   * - R2-8
     - With an extra pointer step only every NUM_PORTS decisions, a buffer
       takes the copies for output 5 from 16 decisions in a row. At the
       largest congestion factor the two classes of output 5 hold 1,710
       copies in the middle buffers, 107 per buffer, and one buffer holds
       127 of them. It never drains, no FCN-16 cell fits again, and no
       output sends for 40,000 cycles.
     - critical
     - The extra step comes after every fourth decision, so under broadcast
       traffic a buffer takes the copies of one output in turns of four
       decisions. Its size is drawn from an LFSR, because periodic traffic
       cancels a fixed step and pins the copies to one buffer. The threshold
       budget of ``96 * P`` cells and the cap of 128 per pair hold the copies
       for stalled pairs at ``S = (B - O) * k * f / (1 + k * f)`` or
       ``128 * k``, whichever is less, under 96 per buffer on average for
       every ``k`` and ``f``. No bound on one buffer's excess over that
       mean is proved. Where a buffer still reaches 127 cells (one seed of
       ``bcast_stall`` at 16 ports, or traffic aimed at the pointer), the
       hold limit keeps every cell of FCN up to ``C`` moving (architecture
       section 16).
     - ``bcast_stall`` at 16 ports, ``bcast_stall_pinned``
   * - M-1
     - Input 0's copy 0 loses its descriptor, input 1's copy 0 waits behind
       input 0's copy 1 in one buffer, and input 1's copy 1 is a head of
       another buffer. With a per-class lost count the timer of input 1 runs
       and skips its intact copy 0.
     - critical
     - An anonymous token still names its input, kept in a second protected
       array. Lost counts and timers are per (input, class).
     - ``make model``, ``model-check`` (``test_reseq_model``,
       ``test_model``)
   * - M-2
     - Copy 1 is held, copy 2 arrives as an anonymous token, copy 0 arrives in
       order. The timer fires before the chain releases copy 1 and skips it.
     - critical
     - A pair with a held tag equal to its expected number is not waiting.
     - ``make model``, ``model-check`` (``test_reseq_model``)
   * - M-3
     - A head that became head just before the timer expires has not yet been
       compared with the current expected number, so the timer sees no
       in-order head and skips a good copy.
     - major
     - The timer restarts on every step of the expected number, and its
       minimum is 8 x NUM_PORTS cycles, two full broadcast rounds.
     - ``make model``, ``make output-test``
   * - M-4
     - An early kill token that frees its slot on arrival lets held tags
       outnumber credits, so the tag array overflows.
     - major
     - An early token keeps its slot until its number is reached.
     - ``make model``, ``make output-test``


3. Status of the Covering Tests
===============================

Every fix above is in the RTL. The top-level tests run at 16 and at 4 ports.
``group_commit`` (DR-04), ``stall_output`` (R2-3), ``prune_order`` (R2-5) and
``core_reset`` (R2-6) pass at both sizes. The tests that still fail run in
``make test`` and are listed with their reasons among the known issues of the
README. The state of the three cases that need a stalled output or a destroyed
descriptor is as follows.

- R2-1 and R2-8 (``bcast_stall``, ``bcast_stall_pinned``). The hold counter
  of the copy selector counts held SCs over all inputs, so a run of holds
  from alternating inputs also ends after ``hold_limit`` SCs, and the
  allocation pointer takes an extra step of LFSR size after every fourth
  decision. Broadcast traffic with output 5 stalled seldom fills a middle
  buffer under the budget of the threshold, so ``bcast_stall`` reaches its
  age holds in a phase of its own. The highest output is stopped, unicast
  cells fill its output buffer, and each further cell takes the group in
  which that output's copy lands in buffer 0, from the pointer and LFSR of
  the selector model, one cell at a time. With seeds 125 to 128 at 16 ports
  every aimed decision took the predicted pointer, buffer 0 passed 126
  cells, and that phase made 220 to 234 age holds in runs of at most 4 SCs
  with ``hold_limit`` 4, some of them reaching it. The slowest other output
  sent at least 99% of the offered cells before and after the holds. At the
  end of the stall one middle buffer held at most 117 copies for output 5
  (seeds 125 and 127), where 126 is checked. In the overload phase a
  buffer also passed 126 cells with seeds 125, 127 and 128, and those holds
  ended at the limit as well. ``bcast_stall_pinned`` sends one cell of FCN
  ``P - 1`` every 4 SCs from one input. With a fixed step of one this
  brought the pointer back after every turn, one buffer took 127 copies for
  the stalled output and no broadcast cell was placed until it resumed.
  With the LFSR step it passes at both sizes, with at most 63 copies in one
  buffer at 16 ports (seed 129, 70 with seed 130).
- R2-2 (``desc_reserve``). ``OUT_LIMIT.low`` is 0 at first, so only the
  in-order copy of one input moves, on the reserved slot, while its later
  copies queue in every middle buffer. The input holds back while 120 of its
  copies wait, below the cap of 128 copies per pair of interface section
  4.4, so none of its cells is pruned. One descriptor is then destroyed
  through ``ECC_INJECT`` while the input pauses, and the monitor names its
  copy. No other input sends low-class cells to the output. The later copies
  keep queuing while the earlier ones leave in number order, and when at
  most 4 copies wait ahead of the one just before the destroyed copy in its
  buffer, a burst of high-class cells holds the output while
  ``OUT_LIMIT.low`` is raised to 126, so that no match depends on the SC in
  which the write takes effect. From then on the test plans each match. A
  high-class sweep cell takes the destroyed copy's buffer in every match that
  could give that copy the output: a match in which the buffer and the output
  have first priority (architecture section 9.3), once the copy can be the
  head of its VOQ, and any other match in which the buffers ahead of it in
  the wavefront may have no copy for the output left, or in which a
  high-class copy holds a shared slot while the slots run short. The copies
  ahead of the destroyed one therefore leave only in the first-priority
  matches left open. The sweeps come from four other inputs in turn (three
  at 4 ports), because an input sends one cell per slot. A sweep that ends
  at the buffer leaves the pointer one past it, so a sweep in the next
  decision would need every output. Unless a cell of the input follows the
  sweep in its decision, another input therefore sends a low-class cell to
  the next output in the same SC, which moves the pointer on. The decision that
  takes a sweep, and the FCN that puts its last copy in the buffer, come from
  a copy of the selector model run over the cells in flight (architecture
  sections 6.2 and 6.5). Once the descriptor is destroyed, a cell of the
  input that the model would place in that buffer waits an SC. The output is
  never the highest port, because a sweep to every output places its copy for
  that port in the destroyed copy's buffer, and near the end that copy would
  find no free slot.

  With the earlier stimulus the test failed at 16 ports. The burst went out
  as soon as the destroyed copy was 3 or fewer deep, which at 16 ports was
  at once, so no later copies were queued when the output opened, and the
  ones that followed at line rate left the buffers ahead of the destroyed
  copy empty. With seeds 1 and 2 it took a shared slot in a match in which
  the only buffer ahead of it in the wavefront, the next one up, held no
  copy for the output (matches 677 and 623). With seed 123 a sweep aimed
  from a wrong pointer missed the buffer in a first-priority match.

  At 16 ports with seed 7 of the simulator the test now passes with its own
  seed and with seeds 1 to 13, and with its own seed under seeds 1 and 2 of
  the simulator. With seeds 123 and 1 to 4, 69 to 104 later copies were
  queued when the output opened, every sweep decision was predicted and
  every sweep took the buffer in its match (16 to 20 sweeps), and the
  destroyed copy spent 133 to 172 matches at the head of its VOQ. Then 126
  later copies had reached the output buffer, and the destroyed copy took
  the reserved slot of its class with all 126 shared slots held by them and
  ``reserve_ok`` 1. It was lost exactly once, the loss timer skipped its
  number, and the class went on. At 4 ports the test passes with its own
  seed and with 59 of the seeds 1 to 60. With seed 28 the destroyed copy
  took the reserved slot after 125 later copies, with a high-class copy in
  the last shared slot. A sweep to every output leaves the pointer where it
  was and has no room for a low-class cell after it, so near the end three
  such sweeps followed one another. Their copies for the output filled the
  last shared slot, and the copies of the sweeps that every match then
  needed took each slot that came free. Without the low-class cell after a
  sweep, seeds 9, 21, 25, 28, 43 and 59 failed in the same way at 4 ports.

  Near the end of the run the test now sends no sweep to every output while
  another input is free. A low-class cell of larger FCN to the other outputs
  is taken first in the sweep's decision (section 6.2), so a shorter sweep
  reaches the buffer. With this the test passes at 4 ports with its own seed
  and seeds 1 to 100, and at 16 ports with its own seed and seeds 1 to 20.
- R2-4 (``anon_timeout``). The test destroys one descriptor through
  ``ECC_INJECT``, and the monitor names the copy it lands on. Exactly that
  copy is lost, the loss timer skips its number, and a later downstream
  pause longer than the loss timeout, at the output that lost it and with
  cells of every input in both classes, loses no good copy. At 16 ports the
  arm fires only after the egress resumes, because the stopped egress closes
  admission first. The test passes at both sizes.


4. Findings on the List Register Files and Port Budgets
=======================================================

The list register files of the input, middle and output buffers, the port
budgets, the registered outputs of the egress, ingress, group table and
matcher, the matcher's own mask of the VOQ it has just granted and
``STATUS.fatal`` were reviewed after they were built, on the RTL of commit
df9b241. The registered corrected words of the middle and output buffers were
reviewed on the same terms on commit fcefb63 (R3-10 to R3-13). Cases were
worked through the RTL against the microarchitecture and the interface
specification, and the list mechanics were run in standalone iverilog
simulations of ``jx_ibm``, ``jx_mid_buf``, ``jx_output_list`` and
``jx_egress`` with random SC stretches, reference queues and the RAM
read-during-write check, and of ``jx_output`` for the kill of each delivered word.
These testbenches are not part of the repository, and no top-level test,
synthesis or proof was run for the review. No case lost, duplicated or
corrupted a cell in a sound list. The findings are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R3-1
     - Queue 0 of an input buffer holds one cell, and the link array is armed
       through ``ECC_INJECT``. The decision takes that cell in phase 1 while
       the ingress enqueues the next cell into queue 0. The link of the
       leaving cell is written with the pattern and the arm is used up, but
       that entry is never read, so no event is raised
       (``rtl/jx_ibm.v`` lines 229, 266 and 675). The output buffer leaves
       out exactly this write, and the middle buffer unlinks before it links.
     - minor
     - the link write of a tail that leaves in the same cycle no longer
       uses up the arm (interface section 9.3)
     - none
   * - R3-2
     - Section 3.12 gives ``inj_ob_arm`` a width of ``P``, but the bus has one
       arm per array, ``P x 4`` (``rtl/jx_top.v``, ``rtl/jx_defs.vh``).
     - minor
     - section 3.12 gives ``P x 4``
     - none
   * - R3-3
     - Section 3.4 says that ``ib_free_take`` takes the slot at the first
       beat. The take is registered, so it comes one cycle later, the buffer
       offers the same slot in that cycle, and the ingress holds a first beat
       that follows directly (``rtl/jx_ingress.v`` lines 184 to 197). The bound
       of section 5.2 needs the take to reach the buffer before any release
       of the cell, and this is not stated.
     - minor
     - sections 3.4 and 5.2 state the registered take and the cycle in which
       the ingress starts no cell
     - ``a_rel_held`` in the input buffer ownership checker
   * - R3-4
     - Section 2.4 and the SDC say that every buffer corrects its word in
       the cycle that it drives it. The input buffer drives ``rd_word`` from
       flops (``rtl/jx_ibm.v`` lines 691 to 707), so the allocator is held to
       the 400 ps receiver budget without need, and the README expects the
       input buffer to miss the word budget in layout for a reason it does
       not have.
     - minor
     - removed with the corrected-word budget (section 2.4 and the SDC)
     - none
   * - R3-5
     - An output raises ``evt_fatal`` for an allocation without a free slot and
       for an egress request on an empty class queue
       (``rtl/jx_output.v`` line 602). Both are logged as fatal ECC events,
       counted in ``CNT_ECC_UNCORR`` and set ``STATUS.fatal``, but interface
       sections 9.2 and 9.3 define cause 2 and ``STATUS.fatal`` by ECC events
       only.
     - minor
     - interface section 9.2 lists the broken-list event of an output buffer
     - none
   * - R3-6
     - The arm pulse of a second ``ECC_INJECT`` write to an array lands in
       the cycle in which the first arm is used. The array is flipped at that
       write and stays armed, so its next write is flipped as well
       (``rtl/jx_ibm.v`` line 199, ``rtl/jx_mid_buf.v`` line 445,
       ``rtl/jx_output.v`` line 203). Interface section 9.3 does not cover
       that cycle.
     - minor
     - interface section 9.3 states that such an arm also arms the next write
     - none
   * - R3-7
     - The minimum port delays give the driver 40 ps after its own clock and
       the receiver 40 ps after its own clock, from different clock pins, so
       any skew between the two units comes out of the receiver's hold with
       no margin (``syn/constraints.sdc``). The budget list checks setup only.
     - minor
     - a driver holds its outputs for the 40 ps budget plus a clock skew
       margin of 50 ps, the flop clock spread of the routed ``jx_mid_buf``
       rounded up (architecture section 2.4). The skew between two units
       is shown only by a layout of the whole design
     - the hold lines of the ``make synth`` budget lists, and ``make
       pnr-report``, where 8 of the 12 units are laid out under the margin
       with no negative hold slack (implementation section 3.2)
   * - R3-8
     - A single-bit error in a middle-buffer link entry and one in word 1 of
       the cell being delivered are both checked in phase 2 and give one
       ``evt_ecc_corr`` pulse, so ``CNT_ECC_CORR`` counts one of two errors
       (``rtl/jx_mid_buf.v`` lines 468 to 472). The input buffer ORs its
       phase-1 checks and its free-list check the same way
       (``rtl/jx_ibm.v`` lines 724 to 728). Section 14 says that every error
       is counted, and section 10.6 keeps the output buffer's checks apart
       for that reason.
     - minor
     - the input and middle buffers report the errors of each kind found in
       a cycle as counts (sections 5.3 and 8.3), and the control unit adds
       their uncorrectable and fatal counts separately
     - ``a_evt_corr_count``, ``a_evt_uncorr_count`` and
       ``a_evt_fatal_count`` in the input and middle buffer checkers,
       ``a_list_checks_apart`` in the middle buffer checker,
       ``a_ecc_corr_total`` and ``a_ecc_uncorr_total`` in the control
       checker
   * - R3-9
     - The release of the core reset leaves one synchronizer flop and reaches
       every control flop of the chip, while each unit takes ``rst`` as a
       core input 500 ps after the clock. ``syn/sta.tcl`` declares paths from
       the synchronizer false and the unit layouts see an ideal port, so the
       release is timed nowhere. The ORs that form ``head_ok_any`` and
       ``head_ahead_any`` in ``jx_top`` are likewise left to the 100 ps wire
       margin and not timed.
     - minor
     - the head-report ORs are timed in the whole-design run of ``make
       synth-top``. Each unit takes ``rst`` from a stage flop of its own in
       ``jx_top`` (section 2.5), so the release has a full cycle from the
       synchronizer to the stage and one flop behind each unit input, and
       every unit leaves reset one cycle later, in the same cycle as the
       others (interface section 12)
     - the release lines of ``make synth-top``, which time the synchronizer
       to the stage flops and each stage flop to its unit input against the
       input budget, the checker ``dv/sva/jx_top_reset_sva.sv``, core_reset
       and reset_ports
   * - R3-10
     - With the corrected words registered, the first egress beat comes in
       phase 3 of SC ``n+6`` (section 2.2), but the stage table of section
       2.2 still gives 3 cycles from the read to the first beat and a total
       of 39.
     - minor
     - no change: with the first beat in phase 3 the stage table's 3 cycles and
       39 in total hold, and ``make tb-run-latency`` measures 39. Before the
       change the table was one cycle over the measured 38
     - none
   * - R3-11
     - Section 2.3 now says that each store corrects a word in the cycle
       after its read and drives it in the cycle after that, while its
       input-buffer row gives the read in phase ``b`` and the word out in
       phase ``b+1``. The input buffer reads bank ``b`` in phase ``b-1``
       (bank 0 in phase 5 of the allocation SC, ``rtl/jx_ibm.v`` lines 644
       to 650), so the read column, and the same phrase in section 2.2, are
       one phase late.
     - minor
     - sections 2.2 and 2.3 give the read of bank ``b`` in phase ``b-1``
     - none
   * - R3-12
     - The output buffer writes each delivered word into its bank straight
       from the ``mb_dl_word`` input ports through the delivery multiplexer,
       and the kill of word 3 runs from ``mb_dl_word_kill`` into the write
       enables of the list register files in phase 5. The middle buffer has
       the same structure for ``cp_word``, and its first layout stopped on
       3,785 hold buffers at the macros' write-data pins. With the macro
       clock about 140 ps after the flops' clock, a 40 ps input hold budget
       and a 50 ps macro hold time, each of the 2,304 write-data pins of an
       output would need up to about 150 ps of hold repair. ``make synth``
       checks setup only, so no run shows it.
     - minor
     - open. The first layout of ``jx_output`` needed 765 hold buffers
       (-31.5 ps at worst) and placed them, and it was not routed
     - none
   * - R3-13
     - Section 2.4 gives the macro clock arrival after clock tree synthesis
       as about 140 ps without the make target that measured it.
     - minor
     - section 2.4 names the layout that measured it
     - none

The cases below were worked through the same RTL and held.

- No list RAM reads the address it writes in a sound list. The middle buffer
  reads in phases 0, 1 and 3 and writes in phases 4 and 5. The input buffer
  bypasses the link of a head written in phase 0 and hands the head to the
  arriving cell in phase 1. The output buffer leaves out the link write of a
  tail that leaves in the same cycle, and a ring read meets a ring write only
  with 128 slots in the ring.
- Every list RAM word is used in the cycle after its read, with no write to
  that address in between, and every use is gated by a valid that implies a
  defined read, so the undefined word of the model cannot reach state.
- A slot freed in SC ``k`` is in ``spare_reg`` by phase 0 of SC ``k+2`` for
  every phase of the free, and its credit reaches ``M_(k+1)`` at the
  earliest, so an allocation always finds a slot. The random simulation
  filled the output buffer to 128 slots in every seed without an allocation
  that found none.
- At ``sc_start`` of SC ``g`` the matcher's result registers hold
  ``M_(g-1)``, so its mask names exactly the VOQ that the middle buffer
  starts to deliver in that SC and still shows as ungranted. Stretched SCs
  change nothing, because every user samples the match and ``reserve_ok`` at
  ``sc_start``, and the loss timers of the granted output and class are
  stopped by the arrival kept from ``sc_start``.
- An ``EG_CREDIT`` write takes effect in the second cycle after its execute
  cycle, and the first-beat check follows the count rule of interface
  section 5.3 around the load. The egress pick in phase 4 uses the values
  that its registers take in phase 5.
- The registered group-table grant keeps one lookup per port per slot across
  ``slot_start``, and the registered ingress ``tready`` follows the FIFO
  level exactly.


5. Findings on the Egress, Control, Matcher and Group Table
===========================================================

The egress, the output-buffer lists, the control unit, the matcher and the
group table were reviewed whole on the RTL of commit 03de685, because the
earlier reviews read only their registered outputs and the list mechanics.
The files read in full were ``rtl/jx_egress.v`` (lines 1 to 340),
``rtl/jx_output_list.v`` (1 to 270), ``rtl/jx_ctrl.v`` (1 to 238),
``rtl/jx_ctrl_apb.v`` (1 to 158), ``rtl/jx_ctrl_regs.v`` (1 to 670),
``rtl/jx_ctrl_evt.v`` (1 to 355), ``rtl/jx_matcher.v`` (1 to 364),
``rtl/jx_group_table.v`` (1 to 536), ``rtl/jx_sync_bit.v`` (1 to 24) and
``rtl/jx_reset_sync.v`` (1 to 25). They were read against interface sections
1, 2, 5 and 8 to 12 and architecture sections 2.4, 3.1 to 3.3, 3.8 to 3.11,
4, 9, 10.4, 11, 13 and 14. Cases were worked through the RTL by hand, and the
two faults that a test can show were run as the top-level tests
``core_reset_response`` and ``group_ecc_rate`` at 4 and at 16 ports. No
synthesis, layout or proof was run, so the timing findings come from reading
the logic and the SDC. The findings are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R4-1
     - A read of ``ID`` is launched, the core executes it and raises
       ``hs_ack``, and ``rst_n`` falls before the APB side has taken the
       response. The core reset clears ``rsp_rdata_reg`` and ``rsp_err_reg``
       (``rtl/jx_ctrl_regs.v`` lines 293 and 294) while the acknowledge is
       still in the synchronizer, and the APB side samples them at the
       response (``rtl/jx_ctrl_apb.v`` lines 135 to 138). The read completes
       with ``prdata`` 0 and ``pslverr`` 0, where sections 8.1 and 12.1 allow
       only ``ID`` without error or ``pslverr`` with ``prdata`` 0. A refused
       write (to ``ID``) completes without ``pslverr`` in the same way. At 4
       and at 16 ports this happened with ``rst_n`` falling 18 to 29 ``clk``
       cycles after the start of the access, for 12 of 41 reads and 12 of 41
       writes. In silicon the APB flops can also capture a word that changes
       at their sampling edge.
     - major
     - ``rsp_rdata_reg`` and ``rsp_err_reg`` are loaded only with the rise of
       ``hs_ack`` and are left out of the core reset, because the APB side
       can still take the response after the reset has cleared the
       acknowledge. The APB side samples them only after ``hs_ack`` has
       risen, and that rise loads them. The handshake checker asserts that
       ``hs_rdata`` and ``hs_err`` are stable from the rise of ``hs_ack``
       until the request falls, across a core reset as well
       (``a_rsp_held``). A core reset in the middle of a request and an APB
       reset while the core holds an acknowledge needed no change. In the
       first the core drops its acknowledge and stays in its reset state
       until the APB side has failed the access with ``pslverr`` and dropped
       its request. In the second the request runs to its end, its response
       is dropped, and the next access is launched only when the handshake
       is idle again, so it never takes the old word. Interface section 12.1
       and architecture section 13 state it (corrected)
     - ``core_reset_response`` at both sizes in ``make tb-test
       TB_SIZES=4`` and ``make tb-test TB_SIZES=16``. At each size 23 of 41
       reads returned ``ID`` and 18 failed with ``pslverr``, none was wrong,
       and all 41 writes of ``ID`` failed. ``core_reset`` and ``apb_reset``
       pass at both sizes. A 4-port build with the core reset put back on
       the two registers failed ``a_rsp_held`` in ``core_reset_response``
   * - R4-2
     - ``rst_n`` falls between two ``clk`` edges with ``irq`` or ``xoff``
       high. Both keep their level until the next ``clk`` edge, and for the
       whole reset when ``clk`` is stopped, because ``irq_reg``
       (``rtl/jx_ctrl_regs.v`` line 462) and ``xoff_reg``
       (``rtl/jx_ingress.v`` lines 615 to 631) have a synchronous reset and
       no gate. Interface section 12 required both to be 0 while the core
       domain is in reset, and architecture section 2.4 gates
       ``m_axis_tvalid`` and ``s_axis_tready`` for that reason, while
       interface section 1.2 lets an assertion take effect a few cycles
       later. ``reset_ports`` leaves out the cycle in which ``rst_n`` falls.
     - minor
     - section 12 states that ``xoff`` and ``irq`` fall at edge ``A``
       (corrected). Gating them like the AXI valid and ready outputs would
       also clear them with ``clk`` stopped
     - none
   * - R4-3
     - A high-class cell is requested with the last credit, and before its
       first beat software loads ``EG_CREDIT`` with a high count of 0 (a
       reload of section 5.3). The cell waits at its first beat
       (``rtl/jx_egress.v`` lines 143 and 144). Two returns arrive in
       consecutive cycles, so the cell starts and the pick requests the next
       one (lines 216 and 222). Its words arrive while the first cell is
       still sending, and it starts 8 to 11 cycles after the first, where
       section 5.1 said that cell starts are at least 12 cycles apart. The
       requests keep their spacing.
     - minor
     - section 5.1 states the spacing of the requests and the case of a cell
       held for a credit (corrected)
     - none, ``a_req_spacing`` checks the requests
   * - R4-4
     - At 16 ports every port sends one multicast cell per slot to a group
       whose entry holds a single-bit error. Each replica serves 8 lookups
       per 12-cycle slot, so the decoders find 16 corrected errors per slot,
       but the table sends at most one event per cycle from a pending count
       that saturates at 15 (``rtl/jx_group_table.v`` lines 515 to 534). The
       count rises by 4 per slot, fills after 4 slots and then loses 4
       events per slot, so ``CNT_ECC_CORR`` misses them, while architecture
       section 14 counts every error and the test plan one event per read.
       In ``group_ecc_rate`` 960 lookups raised ``CNT_ECC_CORR`` by 731.
       A queued event also reaches the counters and ``ECC_LOG`` later than
       the lag of interface section 9.7, which two replicas that both read a
       corrupted entry in one cycle cause at 4 ports too, and ``ECC_LOG``
       can then end on a group-table event older than the last event of
       another source.
     - minor
     - the group table registers the number of corrected and of
       uncorrectable reads of each cycle (0 to 3 each, from two lookups and a
       software read) on ``evt_ecc_corr`` and ``evt_ecc_uncorr``, and
       ``jx_ctrl_evt`` adds them into the counters as it adds the counts of
       the input and middle buffers. No event waits, so every group-table
       event follows the lags of interface section 9.7, and ``ECC_LOG``
       takes the group table as one source per cycle under the rule of
       section 9.3. The group table checker asserts each count against the
       decoders of the cycle before. Interface section 9.4 and architecture
       sections 3.3, 3.12 and 14 state it (corrected). ``make synth
       SYN_TOP=jx_group_table SYN_SIZE=full`` gave +265.5 ps setup and
       +43.7 ps hold slack with an empty port budget list
     - ``group_ecc_rate`` at both sizes in ``make tb-test``, where
       ``CNT_ECC_CORR`` rose by 240 for 240 lookups at 4 ports and by 960
       for 960 at 16 ports, with ``group_ecc``, ``word_ecc_single`` and
       ``ecc_arrays``
   * - R4-5
     - ``syn/constraints.sdc`` declares ``clk`` and ``pclk`` asynchronous
       (lines 18 to 22), so the 49 bundled request wires (``hs_addr``,
       ``hs_wdata``, ``hs_write``) and the 33 response wires (``hs_rdata``,
       ``hs_err``) are timed nowhere. The handshake needs each of them to
       settle before its synchronized flag, about two cycles of the receiving
       clock, and no run bounds their delay against the flag. The comment
       there also says that the response is held until the far side has
       sampled it, which R4-1 shows is not so across a core reset.
     - minor
     - ``syn/constraints.sdc`` bounds the request and response words to one
       ``clk`` period from their launching flops with ``set_max_delay
       -ignore_clock_latency`` in every run that has ``pclk``. OpenSTA keeps
       a path between asynchronous clock groups out of every check, a
       maximum delay included, so the added lines lift the clock group and
       declare every other path between the two clocks false again (the
       synchronizer inputs, the ports and every hold check). The lines
       before them are unchanged, and the response is now held until the far
       side has sampled it (R4-1). The group is created and lifted by the name
       ``core_apb_async`` that ``syn/constraints.sdc`` gives it
     - ``make synth SYN_TOP=jx_ctrl SYN_SIZE=full``, whose worst setup slack
       of +264.4 ps includes these paths. A report of the paths between the
       two clocks on the netlist of that run found 96 request endpoints with
       at worst +1,102.7 ps (``hs_addr[1]`` to ``write_ok_reg``, 541.1 ps)
       and 33 response endpoints with at worst +1,517.2 ps (``hs_err`` to
       ``pslverr``), and no other path. The run fails its port budget list
       exactly as the same run of commit c883176 does, with a hold
       slack of -12.2 ps at ``prdata``, ``pready`` and ``pslverr`` and 16
       constant ``inj_ob_arm`` outputs that the feed-through check cannot
       time. No layout or ``make synth-top`` was run
   * - R4-6
     - After the closing beat, an egress port without a cell reloads its
       output register in every cycle from a buffer entry that has never been
       written (``rtl/jx_egress.v`` lines 162 to 166, ``out_load`` with
       ``beat_ok`` 0). ``m_axis_tdata`` is then undefined in simulation and
       random in silicon while ``m_axis_tvalid`` is 0. AXI4-Stream allows
       this, but a gate-level run carries X to the pins, and the interface
       specification does not say what ``tdata`` holds.
     - minor
     - ``out_data_reg`` is loaded only with a beat (``beat_load``), so
       ``tdata`` holds the last beat, or 0 after a reset. The AXI outputs
       still come straight from their flops, and only the enable of the data
       register now depends on ``beat_ok``, which the valid flop already
       used. Interface section 5.1 states what ``tdata`` holds (corrected).
       ``make synth SYN_TOP=jx_egress SYN_SIZE=full`` gave +266.4 ps setup
       and +47.8 ps hold slack with an empty port budget list
     - the top-level suites at both sizes in ``make tb-test``. No test
       checks ``tdata`` while ``m_axis_tvalid`` is 0
   * - R4-7
     - ``rtl/jx_ctrl_regs.v`` places the register fields with literal bit
       ranges and fillers (lines 396 to 413, 549 to 570 and 609 to 626, for
       example ``wdata_reg[27:16]`` for ``AGE.hold_limit``) and gives the
       reset values as literals, where the house style asks for named fields.
       ``rtl/jx_egress.v`` compares ``cells_next`` and ``wr_word_reg`` with
       ``2'd2`` and ``2'd3`` instead of ``ENTRIES`` and ``WORDS - 1`` (lines
       222 and 299), and ``rtl/jx_group_table.v`` declares the temporary
       ``k`` of its RAM port loop at module level (line 62).
     - style
     - local parameters for the field ranges and reset values of
       ``rtl/jx_ctrl_regs.v``, ``CELLS_FULL`` and ``WORD_LAST`` with named
       widths in the egress, and ``k`` declared in the ``ram_ports`` block
     - a Yosys equivalence check (``equiv_make``, ``equiv_simple`` and
       ``equiv_induct``, outside the make targets) of each changed module
       against its version before the change proved every compared cell at
       4 ports, and at 16 ports for ``jx_ctrl_regs``. ``make lint`` and the
       suites at both sizes pass

The cases below were worked through the same RTL and held.

- The address decode gives ``pslverr`` for exactly the unmapped addresses of
  interface section 8.2 at both sizes, including the wrap of the port index
  inside the port range, and for writes to every read-only register and to
  the active window. Write-only fields and ``SLOT_CTRL.lock_req`` read 0, and
  every reset value matches sections 9.1 to 9.5.
- The execute cycle ends at the fourth ``clk`` edge after the launch, an
  ``EG_CREDIT`` load reaches the egress count in the second cycle after it,
  and the lags of section 9.7 (2, 3 and 4 cycles) hold for every source
  except the queued group-table events of R4-4.
- ``ECC_LOG`` keeps a fatal event over an uncorrectable one over a corrected
  one and then the lowest of the 49 source ids at 16 ports, and each ECC
  counter adds one per reporting source and cycle. ``ECC_INJECT`` refuses
  exactly the targets and arrays of section 9.3.
- A commit raises the group table's busy flag in the cycle after the commit
  pulse, not at the bank swap, so a shadow write between the commit and the
  swap is refused. The copy ends only after both replicas have written their
  last entry. The RAM sources of one bank and replica never meet in a cycle,
  and no read word is overwritten before it is used.
- The matcher's phase-0 view holds the copies of SC ``g-1``, the grants of
  ``M_(g-1)`` and every return up to the last cycle of SC ``g-1``. The
  rotation makes ``M_j`` start at diagonal ``j mod P``, the shared total
  never passes 126, so its 7-bit sum does not wrap, and a return in the
  ``sc_start`` cycle of a reserved grant refills that slot.
- The egress count follows ``count' = min(255, base + return) - take``
  through loads, returns and charges in one cycle, and the pick reserves a
  credit for every cell it requests, so only a lower load makes a requested
  cell wait (R4-3). A buffer entry is never written while it is sent, and the
  closing beat takes no credit and no count.
- The output lists keep head, tail and count right when a pop and an append
  of one class meet at 0, 1 and 2 cells, and the link check in phase 0 and
  the free-list check in phase 5 never give one event for two errors.
- Every output of these units comes from a flop or from one or two gates
  after a flop. The longest input paths found (``credit_return`` to the beat
  load of the egress, ``reserve_ok`` through the 16-way rotation to the
  request register of the matcher, and ``lk_group`` to the macro address of
  the group table) look well inside the 1,167 ps receiver budget, but no
  synthesis was run to confirm it.


6. Findings on the Unit Phase Registers, ECC Flags and Test Stimuli
===================================================================

Two architecture changes were reviewed from their plans before their RTL
landed: the slot timer computing the grid a cycle ahead with a phase
register in every unit, and the ECC check results leaving the units as one
flag per check to be added in ``jx_ctrl``. The review read the plans, the
interface and architecture specifications and the RTL of commit d913912, and
ran the new tests of the branches at 4 ports and standalone Icarus benches of
both slot timers. The first rows come from the layouts and test runs that
led to the changes. The findings are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R5-1
     - In the first layout of the reduced ``jx_ibm`` the path from the
       ``sc_phase`` input (500 ps after the clock) through the bank select of
       the read word and the SEC-DED decoder into the corrected-event count
       missed setup by 327.6 ps after clock tree synthesis, on 597 of 604
       endpoints.
     - major
     - every unit loads the grid of the next cycle into a phase register of
       its own (``jx_sc_grid``, architecture section 2.4), and the input
       buffer, middle buffer and group table report one flag per check,
       added in ``jx_ctrl`` (section 14)
     - ``make synth SYN_TOP=jx_ibm``, the suites at both sizes and the
       ``jx_ibm`` and ``jx_mid_buf`` proofs
   * - R5-2
     - In the second layout of the reduced ``jx_output`` the path from
       ``rd_pipe_bank_reg`` through the bank read multiplexer and the
       decoder into ``evt_ecc_corr`` failed by 16.1 ps after global routing.
     - minor
     - the decoder's corrected flag is registered beside the corrected word,
       so every ECC event of the output leaves two cycles after its check
     - the event checks of the ``jx_reseq`` proof and ``make
       output-test``. The fix has not been laid out
   * - R5-3
     - ``make synth SYN_TOP=jx_ctrl SYN_SIZE=full`` failed its budget list.
       ``prdata``, ``pready`` and ``pslverr`` had -12.2 ps hold against the
       100 ps minimum APB output delay, and 16 constant ``inj_ob_arm``
       outputs could not be timed.
     - minor
     - the APB completion outputs come from flops on the falling ``pclk``
       edge (interface section 2), and the unused descriptor arm of the
       output buffers left the port
     - ``make synth SYN_TOP=jx_ctrl SYN_SIZE=full``: +264.4 ps setup,
       +4,992.4 ps hold at the APB outputs, an empty budget list
   * - R5-4
     - In the reduced netlist, three flops of the ``jx_matcher`` VOQ counts
       took their synchronous reset through logic of the form Q & ~Q, which
       stays X in Icarus, and ``make gate-reset`` reported unknown macro
       enables behind them.
     - minor
     - the next values of the matcher counts and of the counters of the
       output buffer and its lists are kept nets, so the reset is applied
       after them
     - an Icarus run of the reduced ``jx_matcher`` netlist from X with the
       ASAP7 models (0 of 480 flops unknown after reset, 3 before), and
       ``make gate-reset`` on the netlist of 9dd3f8e with no macro access
       report
   * - R5-5
     - The throughput tests drew each arrival with a probability, so the
       offered load only averaged 0.95. At 16 ports seed 1001 offered
       0.9374, and at 4 ports 20 seeds offered 0.9435 to 0.9586.
     - major
     - arrivals, fanout sizes and fanouts are dealt from shuffled decks, and
       the tests fail outside 0.95 +- 0.005 for the switch and 0.95 +- 0.02
       for any output
     - ``tput_uniform`` and ``tput_two_ports`` at both sizes
   * - R5-6
     - No test looked a group up while its banks swapped, and the interface
       did not say which cells see the old table.
     - minor
     - interface section 10 gives the swap boundary by the ``pclk`` edges of
       the commit write and the cells that must see each side
     - ``group_swap`` at both sizes
   * - R5-7
     - Every unit ran for one ``clk`` edge after ``rst_n`` fell while the pins
       already showed ``s_axis_tready`` and ``m_axis_tvalid`` low, so an
       ingress could take a beat that its source never saw accepted.
     - minor
     - ``jx_top`` gates the valid into every ingress and the ready into every
       egress with the same reset term as the pins (interface section 12)
     - ``reset_ports`` and ``core_reset_hold`` at both sizes
   * - R5-8
     - No test checked ``m_axis_tdata`` while ``m_axis_tvalid`` is 0 (R4-6).
     - minor
     - none needed in the RTL
     - the egress monitor of every top-level test
   * - R5-9
     - ``ecc_same_cycle`` planted only corrected pairs, so an uncorrectable
       pair found in one cycle was not counted by any test.
     - minor
     - none needed in the RTL
     - ``ecc_same_cycle`` at both sizes
   * - R5-10
     - No test checked the delay from the ``slot_sync`` pin to detection. The
       slot-sync tests placed their edges relative to their own lock pulse,
       so a timer one flop deeper or shallower passed the whole suite.
     - major
     - none needed in the RTL
     - ``sync_pin_delay`` at both sizes, which fails by one cycle on the RTL
       before the grid change
   * - R5-11
     - The rule first written for architecture section 2.4, that no unit
       input drives a RAM address, a bank select, a decoder enable or a
       counter through logic, is broken by inputs that must act in the cycle
       they arrive (``credit_return`` into the egress credit count, the copy
       into the middle-buffer free list and occupancy, and others).
     - major
     - section 2.4 states the rule for the grid, which is what failed, and
       lists the other inputs that drive an address or a counter with their
       reasons
     - ``make synth`` budget lists
   * - R5-12
     - With the grid a cycle ahead, a lock request no longer took an edge
       detected in the cycle after its execute cycle. Such an edge was
       counted as misaligned and the lock waited for the next edge.
     - minor
     - an edge seen in the cycle of the request is the lock edge, which
       restores the relation before the change
     - ``sync_lock_first`` and ``a_lock_with_request`` in the slot timer
       checker
   * - R5-13
     - No check compares the phase register of each unit with the grid of
       the slot timer. An egress fed an inverted ``sc_second_next`` would
       gain its weight in the wrong SC and pass every test.
     - minor
     - a checker bound to ``jx_top`` (``dv/sva/jx_grid_sva.sv``) compares the
       phase register of every unit with the slot timer outputs in every
       cycle
     - every top-level test. With the egress of port 3 fed an inverted
       ``sc_second_next`` in a copy of the RTL, ``unicast`` failed at
       ``a_egress_grid`` in cycle 245
   * - R5-14
     - The new gates put the core reset synchronizer on the valid and ready
       inputs of every ingress and egress, and ``make synth-top`` times that
       path in one cycle across the die, which the stage flops of section 2.5
       exist to avoid.
     - minor
     - syn/sta_top.tcl gives the paths from the synchronizer through the
       gated unit inputs two cycles (setup 2, hold 1), because the units are
       still in reset in the cycle in which the gates open. It finds the
       gated pins in the netlist and fails unless there is exactly one on
       every ingress and egress. No run with the exception has been made yet
     - ``make synth-top``, on its line ``rst   release to reset-gated unit
       inputs``
   * - R5-15
     - A ``slot_sync`` input that rises during a core reset and is still high
       at its end gave a misaligned event and interrupt 6 after the reset,
       because the synchronizer and the edge detector reset low.
     - minor
     - both reset high, and interface section 12 states that an edge is
       detected only after the input was sampled low
     - ``sync_reset_high`` at both sizes
   * - R5-16
     - A source that holds its next beat across a core reset has it taken as
       a first beat, and the interface did not say what follows.
     - minor
     - interface section 12.1 states the LENGTH drop of the rest of the cell
     - ``core_reset_hold`` at both sizes
   * - R5-17
     - The concurrent-requests table of interface section 11 said that each
       ECC counter adds one per source, against section 9.4, which adds one
       per error.
     - style
     - the row now adds one per error
     - ``ecc_same_cycle``
   * - R5-18
     - An uncorrectable word of an input buffer poisons its cell, and the
       middle buffer does not report the word again. If the copy's
       middle-buffer descriptor is also uncorrectable, the copy is anonymous
       and its word is counted again.
     - minor
     - interface section 9.3 states the exception. Keeping the poison mark
       in the middle buffer's second descriptor copy would remove it
     - none
   * - R5-19
     - Three population counts remain: ``jx_popcount`` in ``jx_ctrl`` and the
       functions of ``jx_cong`` and ``jx_ingress``.
     - style
     - fixed, ``jx_cong`` and ``jx_ingress`` instantiate ``jx_popcount``
       before their layout
     - ``make test`` at 4 ports, 59 of 59


7. Findings of the Release Review
=================================

Before release the RTL was read unit by unit against the interface and
architecture specifications, looking for data corruption, cell loss or
duplication, hangs, counter overflow, reset and ECC cases that leave state
inconsistent, and departures from the house style. Each finding was worked
through the RTL of commit 0aaaec3 by hand, cycle by cycle where needed. The
requirements were also compared with the top-level tests, one check at a
time. The findings are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R6-1
     - A destroyed middle-buffer descriptor of pair (1, high) at output 0
       sets ``lost[1][0]``, and the later copies of input 1 are held. Input 2
       sends one high-class cell to output 0 every 1,000 cycles. Every
       arrival restarts the loss timer (section 10.3 of the architecture),
       so with ``LOSS_TIMEOUT`` at 4,096 the number is never skipped and the
       held copies wait as long as input 2 keeps sending.
     - major
     - fixed. The timer restarts only when the pair's own expected number
       steps, and the skip waits until a drain shows the missing copy gone
       from the middle buffers (architecture section 10.3, review section 8).
       The quiet-class rule was then kept only for a class with a loss on two
       or more pairs, and the write-SC stamps of section 10 removed it
     - ``anon_trickle``, ``loss_bound``, the trickle case of ``make
       output-test``, the checker ``jx_drain_sva`` and the pipeline model of
       ``make model``
   * - R6-2
     - With ``AGE.age_limit`` at 0 or 1, a head that changed in phase 5 of
       an SC showed aged one SC late, because the flag was forced to 0 in the
       cycle of the change.
     - minor
     - fixed, the flag of a new head is set at once when the limit is 0. The
       checker ``a_head_aged`` compares every flag with its stamp
     - the ``queue_aged`` check of every test, ``make formal`` of the input
       buffer
   * - R6-3
     - A commit swapped the group-table banks at the end of phase 0, so a
       lookup granted in phase 0 of the swap SC read the old bitmap.
     - minor
     - fixed, the bank select takes the pending swap from ``sc_start``
     - ``group_swap``, ``a_bank_swap_at_start``
   * - R6-4
     - A middle-buffer head exactly 2,048 numbers from the expected number
       got neither the behind nor the ahead flag.
     - minor
     - fixed, 2,048 to 4,095 is behind, as section 8.2 states. The case is
       outside the sequence window, and no test reaches it
     - none
   * - R6-5
     - ``presetn`` falling at the edge that ends an APB setup cycle could
       launch a request whose address, data and write bits came partly from
       the new access and partly from the old one.
     - minor
     - fixed, the request word loads without a reset term and only the
       request flag depends on ``presetn``. ``a_req_word_held`` checks that the
       word stays while the request is up
     - ``a_req_word_held`` in every test. The race itself is not simulated
   * - R6-6
     - A second short core reset within about one ``pclk`` of the end of the
       first took the APB side's echo of the first reset as its own, left its
       reset state early and carried out a write that software was told had
       failed.
     - minor
     - fixed, a four-phase handshake: the level sent to the APB side rises
       only after the echo of the reset before has fallen (interface section
       12.1, edge R). The level flop has no reset value, because either value
       leads to the level that the echo asks for
     - ``core_reset_response``, which fails on the earlier handshake. The
       sweep runs at the testbench's 10 ns ``pclk`` only
   * - R6-7
     - ``jx_sp_ram`` selected its tile row with a divide, and a depth below
       128 selected past the top address bit.
     - style
     - fixed, bit slices and a zero-extended address, and the checker
       ``jx_sp_ram_sva``
     - every test, ``make elab``
   * - R6-8
     - The egress charges the low-class token at the request, before the
       slot's gain, and starts cells back to back after ``m_axis_tready``
       stalls or a stretch. Interface section 5 said that the token is
       charged at the start and that starts are 12 cycles apart.
     - minor
     - interface sections 5.1 and 5.2 now state what the design does
     - the egress spacing check of every test, ``line_rate``, ``make
       output-test``
   * - R6-9
     - Interface section 5.1 promised that the cells of one (input, class)
       leave in the order in which they entered. Largest-FCN-first selection
       can decide a later cell of larger FCN first.
     - minor
     - section 5.1 gives the order of the copy decisions, and entry order for
       cells of one FCN
     - the per-flow order check of every test
   * - R6-10
     - The top-level tests did not check ``reserve_ok``, the age flags, a
       class map other than the reset value, a nonzero class limit, a NO_SLOT
       drop, full line rate, the register map and reset values, or three rows
       of interface section 11, and a missing model source left the model
       checks out of the build without an error.
     - major
     - new checks in every test and new tests. Every model source is a
       prerequisite of the build, and a test fails when a model is not linked
     - ``reserve_ok`` and ``queue_aged`` checks, ``age_starve``,
       ``class_map``, ``class_limit``, ``no_slot``, ``line_rate``,
       ``reg_map``, ``w1c_event``, ``ecc_sources``, ``sync_pending``
   * - R6-11
     - Literal widths and control registers without a reset in several
       units.
     - style
     - fixed in jx_output, jx_output_list, jx_ibm, jx_group_table, jx_mid_buf
       and the jx_ctrl files. Literals remain in jx_ingress, jx_copy_sel,
       jx_matcher, jx_egress and jx_cong, and unreset registers qualified by
       a reset valid remain in jx_ingress and jx_alloc
     - ``make lint``
   * - R6-12
     - Section 2.4 of the architecture listed only part of the inputs that
       reach a register through logic, and no APB budget.
     - style
     - the table lists every such input of every unit, and the APB row is
       given
     - ``make synth``, ``make pnr``


8. Findings on the Loss-Timer Drain
===================================

The loss timer of architecture section 10.3 is to be replaced by a drain.
Every middle-buffer VOQ is first in, first out, and the copies of a pair are
written in decision order, so the copy that a waiting pair expects was
written before any later copy of the pair. Each output counts, per class and
middle buffer, its copies written and not yet matched (``occ``). A drain of a
class takes a snapshot ``snap`` of these counts when a pair of the class
waits with a recorded loss and no drain of the class runs, and each match
from a buffer counts the snapshot down. The pairs then waiting are covered
by the drain until their expected number steps. A buffer is clear for a
covered pair when its snapshot is 0, or when the broadcast reports its head
as a copy of the pair ahead of the expected number (answers from before the
pair's last step are ignored). The pair's timer restarts only on its own
step, and the number is skipped when the timer has expired and every buffer
is clear. The quiet-class rule of section 10.3 may remain as a second path.

The cases were worked at 2 inputs, 2 middle buffers and 1 output, with the
class limited to one shared slot, and then checked with the pipeline model of
architecture section 17. In the cases, pair A is (input 0, high) and pair B
is (input 1, high), ``Xk`` is copy ``k`` of pair X and ``Xk*`` has a
destroyed descriptor. A class is stuck when its shared slots are held and no
VOQ head of it is in order, behind or anonymous. The findings are listed in
the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D-1
     - A0 to buffer 0, A1* and A2 to buffer 1. A1* arrives and A2 is held.
       The egress is stopped with the reserved slot of the class held, so
       A0 waits in order at its head past the timeout, covered by a drain
       with ``snap`` 1 in buffer 0. When the egress resumes, A0 is matched
       in SC g, the snapshot reaches 0 and A skips number 0 in SC g+1, while
       A0 is being read. A0 is filed as late and discarded.
     - major
     - no skip while a copy of the pair is between its match and its
       filing, on either path. The output learns the input of a matched
       copy from ``dl_input`` in the delivery SC, so a skip is decided
       after that or held for any copy of the class in delivery
     - ``make model``, which finds the case when the condition is left
       to the head path. Proposed test ``anon_stalled_head``: the second
       copy of a high-class burst from input 1 to output 0 destroyed while
       downstream credits of output 0 are withheld for two
       ``LOSS_TIMEOUT`` periods with the first copy at a VOQ head, then
       returned. No ``evt_late``, one ``CNT_LOSS``
   * - D-2
     - A0* and A2 to buffer 0, A1 to buffer 1, then B0 to buffer 0 and B1 to
       buffer 1. A0* arrives and A1 takes the shared slot. Buffer 0 holds
       A2 then B0, and buffer 1 holds B1, which is ahead for B. The class
       is stuck. Buffer 1 is never clear for A, because its head belongs to
       B and its snapshot stays at 1, and B has lost nothing.
     - critical
     - the quiet-class path must stay while the drain has no other way to
       clear a buffer whose head belongs to another waiting pair (D-4)
     - ``make model``, which stops in this state when the quiet-class path
       is removed
   * - D-3
     - B0 is delivered and B1* arrives, and buffer 0 holds B2 with A0
       behind it. A1 takes the shared slot and A2* arrives. B2 is ahead for
       B, so the class is stuck, and the quiet-class timers of A and B
       expire together. A skips number 0 while A0 is intact. This is the
       rule of section 10.3 as built. Under the drain the case needs 4
       buffers: B0* in buffer 0, B1 then A0 in buffer 1, A1* in buffer 2
       and A2 in buffer 3. A1* arrives and A2 is reported ahead, so A's
       drain starts first and B, which loses B0* later, is never covered.
     - major
     - fixed by the write-SC stamps of section 10. B1 was written before
       A0 and A2, so buffer 3 is clear for B, which skips number 0 first,
       and buffer 1 stays closed to A until A0 has left
     - proposed test ``anon_cross``: the 4-buffer case at 4 ports, copies
       aimed as in ``desc_reserve``, with B skipping first and no
       ``evt_late`` (section 10)
   * - D-4
     - The state of D-2 at 4 ports, and input 2 sends a high-class cell to
       output 0 every few hundred cycles whose copy goes to buffer 2 or 3.
       Each such copy is in order at an empty VOQ, takes the reserved slot
       and arrives, which restarts the quiet-class timer. The drain never
       completes for A, so A and B wait as long as input 2 sends.
     - major
     - fixed by the write-SC stamps of section 10. Every trickle copy is
       written after the evidence of both pairs, so it clears its buffer
       and never delays a skip, and the quiet-class rule is removed
     - proposed test ``anon_cross_trickle``: the case above at 4 ports,
       the trickle copies aimed from the selector model as in
       ``desc_reserve``, with both pairs skipping and no ``evt_late``
       (section 10). The 2-buffer model cannot reach it
   * - D-5
     - The class is held to its reserved slot, with A0 in order at the head
       of buffer 0 and B's trickle in order at the head of buffer 1.
       Downstream returns credit so that the reserved slot is free only in
       SCs in which the wavefront favours buffer 1, and A0 never moves.
       First priority once in ``P`` SCs (architecture section 16, item 6)
       does not help when the slot is not free in that SC.
     - minor
     - open. The reserved slot of an output and class could be granted
       from a pointer that moves only on reserved grants
     - the pipeline model, whose skip bound counts only SCs since the last
       egress stall for this reason
   * - D-6
     - A0 is the only copy counted in buffer 0 and is matched in the cycle
       in which a drain starts. The snapshot takes the count net of that
       match and the match also counts it down, so buffer 0 shows 0 while
       A0 is still in it, and A's number 0 is skipped.
     - major
     - the snapshot takes the counts after the match of its cycle, and
       that match does not count it down
     - ``make model``, which finds the case when the match is counted
       twice

With the conditions of D-1 and D-6 and the quiet-class path kept, the
pipeline model (``make model``, architecture section 17) finds no fault, and
the pair that lost a copy steps within 7 SCs of unbroken egress service while
input 1 keeps sending. The same model was run with single changes that are
not kept in it. With the rule of section 10.3 as built (the quiet-class path
alone) it exceeds the bound: each trickle copy that arrives restarts the
timer, which is R6-1. Without the quiet-class path it stops in the state of
D-2. With the delivery condition only on the head path it gives D-1, and with
the match of the snapshot cycle counted twice it gives D-6. Without the rule
that ignores answers from before a step it finds no fault, because the timer
restarts on the step and a broadcast round passes before it can expire. A
core reset in mid-drain clears the counts, snapshots and covers together with
the middle buffers, so no copy counted before it remains. A second loss of
the same pair during a drain adds to ``lost`` and needs a second drain after
the step of the first skip.

The pipeline model was then brought to the rule as built (architecture
section 10.3). The counts and snapshots keep a copy until it is filed, a new
drain starts for any waiting pair with a loss that is neither drained nor
covered, a head ahead for a settled pair without a loss clears its buffer,
the delivery condition of D-1 is replaced by the count, and the quiet-class
rule applies only with two pairs of the class short of a copy. With one
destroyed copy, on input 0, the model finds no fault of safety, order,
exactly-once delivery, credits or deadlock, and no late copy. The lossy pair
then steps within 8 SCs of unbroken egress service rather than 7. At 7 the
bound fails when the snapshot of the buffer that the pair needs cleared holds
two trickle copies, each filed one SC after its match. With the snapshot
counted down at the match and the counts net of the match, and no delivery
condition, the model skips a copy between its match and its filing, which is
D-1 again. The results are listed in the table below.

==========================================================  ===========  ========  ==============================
Configuration                                               States       Time      Result
==========================================================  ===========  ========  ==============================
one lossy input, wait bound 7                               787,869      41 s      wait bound exceeded (8 SCs)
one lossy input, wait bound 8 (``make model``)              1,090,600    80 s      no error
one lossy input, count-down at the match                    817,978      43 s      skip of a copy in delivery
two lossy inputs, wait bound 8                              4,556,405    264 s     wait bound exceeded (9 SCs)
==========================================================  ===========  ========  ==============================

With a destroyed copy on each input the model does not complete within 5
minutes. In the states it explored before the bound failed there was no fault
of safety, order, credits or deadlock, and no late copy outside the excused
quiet-class skips. The failing case has both pairs of the high class short of
a copy, with the later copy of input 1 at the head of the buffer that input 0
needs cleared. The third case of the rule does not take that head while input
1 has a loss, and the quiet-class rule is barred once input 1 is drained, so
input 0 waits for input 1 to skip and for that head to be filed. It drains in
its 9th SC of waiting and skips in the 10th. Whether the wait is bounded in
general with two losses is not established by the model.


9. Findings on the Ingress Slot Hand-Over
=========================================

The ingress port keeps the slot of a dropped cell in a spare register and
gives it to the next first beat of the port, and a first beat that finds no
slot waits for the verdict of an earlier cell of the port (architecture
section 4.1). The hand-over was worked cycle by cycle from architecture
sections 4.1 and 5 and interface sections 4.1 to 4.5, 9 and 12, with the
verdict of a unicast cell 11 cycles after its first beat leaves the beat FIFO
and the verdict of a multicast cell up to 10 cycles later at 16 ports. Two
drops in a row in a full buffer, a drop while the spare is full, a drop in the
cycle in which a first beat takes the spare, a core reset with the spare held,
a disabled port whose buffer has a free slot, and ``PORT_LIMIT`` writes
between cells all gave the outcome that the plan states. The spare holds no
cell, so the XOFF, port, class and congestion counts are right without it. The
wait on a release less than three cycles old never decides a case alone,
because the first beat that emptied the spare holds a slot without a verdict
until the released slot is offered. The findings are listed in the table
below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H-1
     - At 16 ports, broadcast cells of inputs 8 to 15 take every decision,
       input 0 holds 127 cells and ``PORT_LIMIT.port`` of port 0 is 127.
       Port 0 receives multicast cells at one cell per slot while ports 1 to
       7, which share its group-table replica, send multicast cells at
       random times. Every cell of port 0 takes the spare, is dropped as
       ADMIT and returns its slot to the spare, and the next first beat
       leaves the FIFO in the cycle after that verdict. Verdicts are then
       exactly 12 cycles apart for a lookup that does not wait, and up to 10
       cycles more when it waits for the other seven ports (15 instead of 5
       cycles after the last beat, interface section 4.4). No later cell
       takes a wait back while every cell drops. With every second lookup
       waiting 10 cycles, the port takes one cell per 17 cycles, ``tready``
       is low once the FIFO fills and the source falls behind without bound,
       against the sustained rate of one cell per slot of interface section
       4.1. The same holds at a disabled port with a full buffer, which
       section 4.1 says keeps accepting beats. The 4-port build does not
       show it, because a multicast cell is decided within 5 cycles there.
     - major
     - fixed. The wait ends when the beat FIFO is full, and the cell then
       goes on without a slot and is dropped as NO_SLOT. A cell without a
       slot leaves nothing for the next first beat to wait on, so a backlog
       drains, and the port keeps one cell per slot (interface section 4.1).
       A disabled port takes no slot and never waits, so the case does not
       arise there
     - the bound checker ``a_no_slot_none_due`` of ``jx_ingress_sva``.
       No test drives slow lookups into a full buffer. Proposed test
       ``slot_wait_rate`` at 16 ports: the case above for 1,000 slots, every
       cell accepted within 4 cycles of its slot
   * - H-2
     - At 16 ports, input 0 holds 127 cells at the reset limits while
       broadcast cells of inputs 8 to 15 take every decision. A multicast
       cell M to an empty group, last beat accepted in cycle ``L``, waits
       the full time for its lookup and is dropped as EMPTY in cycle
       ``L+15``. The unicast cell U right behind it has its first beat
       accepted in ``L+5``. That beat waits in the FIFO, takes the spare in
       ``L+16``, and U is admitted in ``L+27``, 15 cycles after its last
       beat and 12 after the verdict of M. Interface section 4.4 gives
       ``D`` only while no first beat waits, and up to 7 cycles for a
       unicast cell right behind a slow multicast cell. ``D`` of U lies 8
       cycles past that bound, in a later SC, so the mask and the counts
       that decide its pruned fanout are not given, and a model written
       from the interface cannot check the verdict.
     - minor
     - interface section 4.4 states that a first beat that waited leaves
       the FIFO in the cycle after the verdict it waited for, and that a
       unicast cell so delayed is decided 12 cycles after that verdict (a
       multicast cell no earlier). The sentence on 7 cycles names an
       admitted multicast cell
     - none. ``slot_reuse`` covers the EMPTY drop at lookup waits of a few
       cycles only
   * - H-3
     - After a core reset, the free list of input buffer 3 is armed with a
       two-bit pattern (array 3 of interface section 9.3), and port 3
       receives 200 cells with a header error at one cell per slot. That
       section names the release of a cell number as a free-list write, and
       section 4.3 frees the slot of a dropped cell, so a model arms the
       write of the first slot and expects the fatal event and interrupt bit
       2 when that entry is offered again after the other 127. The first slot
       goes to the spare instead, every later cell takes the spare and gives
       it back, the ring is neither written nor read, and no event comes.
     - minor
     - fixed in the specification. Interface section 9.3 names the read-out
       of a cell and the slot of a dropped cell while the port still holds
       the slot of an earlier dropped cell. Any other dropped slot goes to
       the next cell of the port without a free-list write
     - ``ib_free_fatal``, which failed on the hand-over while it walked the
       free list with bad cells alone, and now walks it with pairs of a bad
       and a good cell
   * - H-4
     - Input 0 holds 128 cells at limits of 255, as in ``no_slot``, so
       later cells are dropped as NO_SLOT and none holds a slot. A cell of
       input 0 read in SC ``n+2`` leaves the counts from phase 4 (interface
       section 4.4), and its slot is pushed on the empty ring in phase 3
       (architecture section 5) and offered three cycles later, in phase 0
       of SC ``n+3``. A cell whose first beat leaves the FIFO in phase 4 or
       5 of SC ``n+2`` finds no spare and no offer, no cell of the port holds
       a slot and no release is pending, so it is dropped as NO_SLOT while
       127 cells are held and a slot is free (interface section 4.3). The
       three-cycle wait covers a release, not a read-out. The gap is older
       than the hand-over.
     - minor
     - interface section 4.3 states that a slot freed by a read-out in SC
       ``n+2`` is free for a first beat from phase 0 of SC ``n+3``. Waiting
       on a read-out less than three cycles old, as on a release, would
       need a pulse from the buffer and is not proposed
     - none. ``no_slot`` sends no cell while the held cells are read out.
       Proposed test ``no_slot_readout``: first beats in every phase of the
       SC of the first read-out



10. Findings on the Write-SC Stamps
===================================

The drain of architecture section 10.3 is to learn the write order of the
copies across the middle buffers, and the quiet-class rule is to go. Every
copy carries the SC count of its write SC as a 20-bit stamp and an epoch age
of 2 bits, which counts the ticks of an epoch of 2^17 SCs since the write and
saturates at 3. Each output keeps per pair the oldest later copy of the pair
reported ahead at a VOQ head since the pair's last step, its evidence. A
buffer is also clear for a pair when a report showed its head written no
earlier than the evidence. Two stamps are ordered by their signed difference
when both ages are at most 2, and a stamp of age 3 is older than one of age 1
or less. Any other order is unknown and clears nothing. The cases below
were worked on this plan with 2-bit ages, and S-1 changed the ages to 4 bits.
The evidence search was later spread over three cycles for timing, with the
newer flags compared against the evidence held before each answer and the
answers of skip candidates dropped (architecture section 10.3). Those changes
were not worked through as cases here. They are exercised by the resequencer
unit testbench and its model, the bounded resequencer proof and the top-level
tests with their drain checker.

The cases were worked SC by SC from architecture sections 2, 8, 9, 10 and 16,
interface section 6.2 and the middle buffer and loss unit as built, at 4 ports
with output 0 and the high class, in the notation of section 8, with pair C on
input 2 and pair D on input 3. Stamps rise strictly along every VOQ and the
missing copy of a pair is older than its evidence, so while that copy is
queued or in delivery the oldest copy of the class is a head at which no clear
case can hold. No case steps over a queued copy, and a late copy now follows
only a fatal event. D-3 and D-4 are fixed, as their rows in section 8 now
state. A granted head, a head compared in phase 0 of its own delivery SC and
the report of the cycle after a delivery start all carry the stamp of the copy
still at the head, which is older than the evidence when it is the missing
copy. Its successor is first reported in the cycle after the filing, so D-1
and D-6 do not return. A second stage at 16 ports is safe when a step in the
cycle of its write also drops its result and clears the pair. An evidence with
the next number would otherwise outlive the step that makes it the expected
copy and clear its own buffer.

The signed compare is exact below age 3, because the true ages then differ by
less than three epochs, short of the 2^19 SCs at which a 20-bit difference
turns over, and age 3 against age 1 or less is certain. A copy written in the
SC of a tick takes the stamp and the age after the tick of phase 0, a head
loaded at the unlink in phase 4 takes the ticked cell age, and no link or
unlink meets a tick. A core reset clears the counts, stamps, ages and evidence
of both units in the same cycle, and a stretch moves no count. A second loss
of a pair during a drain only adds to ``lost`` and needs new evidence after
the first skip.

The widths of the plan are right. The descriptor grows to 37 bits at 16 ports
and 35 at 4, each with 7 check bits, so the entry word is 52 and 48 bits and
fits one 64-bit tile. The answer adds 23 bits per buffer and output, 368 per
buffer at 16 ports and 92 at 4, which is 5,888 new wires in ``jx_top`` at 16
ports and 368 at 4. These inputs reach the evidence registers through compare
logic and need a row in the table of architecture section 2.4. The findings
are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S-1
     - The copies of D-3 are placed with ``OUT_LIMIT.high`` at 1, A3 behind
       A1* in buffer 2, and a copy D0 of input 3, written before B1, ahead of
       A2 in buffer 3. Output 0 is then stalled downstream for 5 ms, more than
       three epochs, with its buffer full of released cells. When it resumes,
       B0*, A1* and D0 are delivered, A3 takes the shared slot and A2 first
       becomes a head, with age 3 like B's evidence B1. Their order is
       unknown, A has a loss and ``snap`` of buffer 3 holds A2, so buffer 3 is
       never clear for B. A rightly waits for A0, and the class stays stuck
       until a core reset. The quiet-class rule resolved this case with one
       late copy (A0). An evidence of age 3 against a head of age 2, written
       only one epoch (1.3 ms) before, is unknown as well, so the stated limit
       of heads all older than 2^18 SCs is too narrow.
     - major
     - fixed. The epoch ages are 4 bits (``JX_EPOCH_AGE_W``), saturating at
       15, with this compare (architecture sections 8.2 and 10.3). The order
       is lost only when both ages are 14 or more and one is 15, and
       architecture section 10.3 and interface section 6.2 state the limit
       with that condition. No pair skips on an unknown order
     - none for the ages. ``anon_cross`` and ``anon_cross_trickle`` cross the
       pairs with young stamps, and no test holds the copies of a class for
       13 epochs
   * - S-2
     - D has lost D0* and owns the oldest head D1 in buffer 0, with C0* behind
       it. Buffer 1 holds C1 then B0*, buffer 2 holds B1 then A0*, and later
       copies of A fill the 126 shared slots as held tags. Only D has a
       counted loss, and it skips after ``LOSS_TIMEOUT``. D1 takes the
       reserved slot, and C0* follows when that slot returns, so C counts its
       loss about 52 cycles after the skip and only then starts its timer. B
       and A follow in the same way. With the buffers and the egress otherwise
       idle, A skips four times ``LOSS_TIMEOUT`` plus about 171 cycles after D
       counted its loss, which is 16,555 cycles at the reset value and 262,311
       cycles (0.44 ms) at 65,535. The condition of the plan holds at every
       step, but the plan gives no time for several pairs, and the bound of
       interface section 6.2 does not carry over.
     - minor
     - fixed in the text, with no timer change. Architecture section 10.3
       and interface section 6.2 give about ``k`` times ``LOSS_TIMEOUT`` for
       a chain of ``k`` pairs
     - ``anon_cross`` (``dv/tb/jx_tb_test_cross.cpp``), in which the second
       skip waits for the first, and the two-lossy configuration of ``make
       model``, a chain of two pairs (architecture section 17.2). The
       four-pair variant is not written
   * - S-3
     - A and B have lost A0* and B0* and hold A1 and B1 as tags when a drain
       covers both. B2 is then written into buffer 0 and A2 into buffer 2, and
       the class is stuck once the copies of the snapshot are filed. B2 is the
       oldest head, but buffer 0 holds no copy of the snapshot, so A is
       drained as well as B, and A, the lower pair, skips first when the
       timers expire together. Both skips are right, but the plan states that
       the pair owning the oldest head skips first.
     - minor
     - fixed in the text. Architecture sections 10.3 and 16 and interface
       section 6.2 state that the pair owning the oldest head always drains,
       and that another pair whose snapshot holds no copy in the buffer of
       that head may skip before it
     - ``anon_cross``, whose placement forces the order of its skips, and
       ``make model``, which checks that every skip is drained and that the
       wait of a lossy pair is bounded, not the order of the skips
   * - S-4
     - A has lost A0*, its evidence A2 is the head of buffer 1 and A1 holds
       the only shared slot (``OUT_LIMIT.high`` at 1). C4 and then C5*, both
       written after A2, were in buffer 2 when the drain started. C4 holds the
       reserved slot, released but not sent while the egress credits of output
       0 are 0. C5* is now the head of buffer 2, and its destroyed descriptor
       keeps ``head_known`` at 0, so buffer 2 is not clear for A until the
       credits return and C5* is delivered. The plan states that copies
       written after the evidence never delay the skip.
     - minor
     - fixed in the text. A head with an uncorrectable descriptor clears no
       buffer by order and delays the skip until it has been delivered, as
       architecture section 10.3 and interface section 6.2 state. The
       departing head's stamp is not kept for it
     - the two-lossy configuration of ``make model``, in which an anonymous
       head answers no stamp. No top-level test destroys a trickle copy
   * - S-5
     - A0* waits behind 20 copies of C in buffer 0. A1 and A2 are written into
       empty VOQs of buffers 1 and 2 and matched at once. Such a copy is an
       ungranted head for 7 cycles, fewer than the broadcast round of 8 at 4
       ports (32 at 16), and here neither is reported for A. Both are held,
       and A has no evidence. D then writes 30 copies into buffer 3, still
       queued when A0* is filed. The snapshot holds them, and A skips only
       after all 30 are filed, although they were written after A1 and A2. The
       bound of the plan names no copy for a pair without evidence.
     - minor
     - fixed in the text, with no stamp on the delivery bus. Architecture
       section 10.3 and interface section 6.2 state that a pair without a
       reported later copy waits for every copy of its snapshot
     - none. In ``anon_cross`` and ``anon_cross_trickle`` a later copy of
       each pair is reported at a head, and the variant with the later copies
       sent into idle buffers is not written
   * - S-6
     - The plan applies the tick of a loading cycle only to values that cross
       the unit boundary. The evidence of a pair is rewritten at each fresh
       answer, and an epoch of 786,432 cycles is a multiple of the broadcast
       round at both sizes, so without stretches one pair's answers fall on
       the tick cycle in every epoch. If the evidence register loads without
       that tick, its age stays at the value it had when first loaded. An
       evidence four epochs old can then read age 0, its stamp difference to a
       young head can read negative, and the buffer is not cleared by order.
       An evidence that reads too young only loses orders, so this costs
       liveness only.
     - minor
     - fixed in the RTL. Every register that loads an epoch age, in either
       unit and at every pipeline stage, loads it with the tick of the loading
       cycle (architecture section 8.2)
     - the middle-buffer proof of ``make formal``, with an epoch of 2 SCs,
       asserts every cell, head and reported age against the epochs since the
       link, and ``jx_output_loss_sva`` the evidence age between loads. No
       check compares the age loaded into the evidence with a shadow count


11. Class-SC stamps
===================

The write stamps and epoch ages of section 10 are to count class SCs instead
of SCs, so that a stalled output no longer ages its copies. A class SC of
(output ``o``, class ``c``) is an SC in which some middle buffer takes a copy
of class ``c`` for output ``o``. Each output keeps a 20-bit class count per
class, stepped in phase 1 of every class SC, and drives it to every middle
buffer on ``order_count``. It pulses ``order_tick`` in phase 2 of the class SC
whose step clears the low 17 bits of the count. Every unit registers the tick
and applies it in phase 3. The buffer takes the stamp of its copy from the
count of (``cp_class``, ``cp_output``) in phase 3 and keeps the VOQ of every
cell in flops (``cell_voq_reg``) to pick the tick of its cell. The plan and
its RTL in ``jx_output_loss``, ``jx_output``, ``jx_mid_buf`` and ``jx_top``
were worked cycle by cycle from architecture sections 2.1, 2.2, 8.1 to 8.3,
10.1 to 10.5 and 16 and interface section 6.2, in the notation of section 8.

The stalled case with two destroyed descriptors was worked at 4 ports with
``OUT_LIMIT.high`` at 1, ``LOSS_TIMEOUT`` at 400 and the egress credits of
output 3 at 0. Inputs 0 and 1 write 32 high-class copies for output 3 in 32
SCs, so the class count of (3, high) runs from 1 to 32 and the stamps rise
with the writes. One copy of each input is granted a slot and released, and
the other 30 wait in the middle buffers. No class SC and no tick comes in the
11,953,764 cycles of the stall, so every age stays 0. When the credits
return, the copies before the lost numbers leave in order and the two
anonymous tokens set ``lost`` of both pairs. A later copy of each pair is then
held in the shared slot or reported ahead at a head, and the class is stuck.
The owner of the oldest stuck head has the oldest evidence, every other head
of the class carries a stamp no smaller, and with both ages at 0 the signed
difference orders them, so that pair drains and skips once its timer has
expired. Its later copy is then in order and leaves, which clears its buffer
for the other pair, and that pair skips next. Both skips come within the bound
of interface section 6.2 for a chain of two pairs, about ``2 x LOSS_TIMEOUT``
after the first loss is counted. In a 4-port top-level run of this case,
written for this review and kept out of the suite, the skips came 506 and 538
cycles after the credit load, the other 30 copies left in order, ``CNT_LOSS`` of port 3 rose by 2, interrupt bits 1 and 4
were set and no copy was late. The same run on the RTL before the change sent
4 copies of input 0 and 3 of input 1 and then nothing for 70,000 cycles, with
``CNT_LOSS`` at 0 and no bit 4. The testbench destroyed copy 3 of input 1 and
copy 4 of input 0, the mirror image of the case, because its beat timing
places the copies in other buffers.

The following cases found no fault.

- A copy written in the class SC that starts an epoch is stamped in phase 3
  with the count stepped in phase 1, whose low 17 bits are 0, and is linked in
  phase 5 with age 0. Every older copy of its (output, class), as cell, head,
  report or evidence, has taken the tick in phase 3 in the buffers and the
  output alike.
- Two copies of one (output, class) written in one SC into different buffers
  carry the same stamp and age, and each compares as written no later than the
  other. This is safe because the copies of one pair are at least one SC apart,
  so a missing copy has a smaller stamp than every later copy of its pair.
- A copy that becomes the head at its link takes the registered stamp and age
  0 in phase 5. A head loaded at the unlink in phase 4 takes the stamp from the
  checked descriptor and the cell age after the tick of phase 3.
- A report compared in phase 2 leaves without the tick, and the output applies
  it in phase 3 when it loads the first search stage. A report compared in
  phase 3 carries the tick, and the output applies none in phase 4. A tick in
  any of the three cycles of the search reaches the candidates and the
  evidence of the pair in the same cycle, with the class of the answered pair.
- A stretch adds idle cycles in which no count, stamp or tick moves. A core
  reset clears the counts, stamps, ticks, ages and cell VOQ indexes of every
  unit in the same cycle.
- The two classes tick in different SCs, and every cell, head and evidence
  steps only with the tick of its own (output, class). A copy written for
  output ``o`` while output ``o'`` ticks is linked with age 0 and never steps
  with the tick of ``o'``.
- Every order compare (the halving in the answer cycle, the second stage, the
  merge with the evidence and the newer flags) is between heads of VOQ
  (``bc_class``, ``o``) of one answer and the evidence of the answered pair,
  all of one (output, class). No compare mixes classes or outputs, so counts
  per (output, class) are enough.
- The drain counts and snapshots take the same registered writes as the class
  count and are unchanged, and so are the head flags.

The chain bound of the plan holds for one loss per pair. At 16 ports, ``P``
pairs of one class at ``LOSS_TIMEOUT`` 65,535, each with the release bound,
the ``2P`` drain cycles and the 8 cycles of the skip, take at most 16 x 66,129
= 1,058,064 cycles, so at most 176,344 class SCs at one per SC. That is a
tenth of the 1,703,936 class SCs (13 epochs) after which the order of two
copies can be lost. A class stays stuck on an unknown order only when its
older deciding copy is more than 14 epochs (1,835,008 class SCs) old and the
other more than 13. The output sends at most one cell per slot, so without
tokens that takes at least 22.0 million cycles (37 ms) of traffic in the class
while both copies wait. T-3 gives a case.

Each cell adds a VOQ index of 5 bits at 16 ports and 3 bits at 4 ports, which
is 10,240 flops at 16 ports and 1,536 at 4, with a tick select per cell. The
cell row of architecture section 15 grows from 8,192 to 18,432 bits at 16
ports. ``jx_top`` carries 640 count wires and 32 ticks to each of the 16 middle
buffers. On the RTL as reviewed, before the checkers, proofs, unit testbench
and specification followed it, ``make lint`` passed, ``make tb-build
TB_PORTS=4`` and ``make formal FORMAL_PROOFS=jx_mid_buf`` failed (T-1), ``make
formal FORMAL_PROOFS=jx_reseq`` and ``make output-reseq-test OUTPUT_SIZES=4``
passed and ``make output-epoch-test`` failed (T-2). The review ran no 16-port
build and no synthesis. The findings are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T-1
     - The checkers and the middle-buffer proof still name ``sc_count_reg``
       and ``age_tick``, which the change removes. ``jx_drain_sva`` compares
       them across the units by hierarchical name, so every top-level
       testbench build stops (``make tb-build TB_PORTS=4``, three errors).
       The binds of ``jx_mid_buf_sva`` and ``jx_output_loss_sva`` connect them
       by name, and Verilator creates 1-bit implicit nets behind the lint
       waivers of the build. Once the drain checker builds,
       ``a_sc_count_step`` fails in the first SC and ``a_head_first`` at the
       first link, and the age assertions compare every cell, head, report
       and evidence age with a tick that never comes, so they fail at the
       first class tick and check no tick.
       ``jx_mid_buf_fv`` stops at elaboration on ``u_dut.sc_count_reg``
       and leaves ``order_count`` and ``order_tick`` undriven, which
       ``setundef -zero`` would make a count that never steps and a tick that
       never comes.
     - major
     - the checkers and the proof follow the class counts. The drain
       checker compares the stamp of every linked copy with the count of its
       (output, class) and each buffer tick with the tick of its output. The
       middle-buffer checker asserts the tick per VOQ and the stamp against
       ``order_count`` of phase 3. The proof drives ``order_count`` and
       ``order_tick`` from a class count of its own, with a short epoch
     - every top-level test (``jx_drain_sva``, ``jx_mid_buf_sva``,
       ``jx_output_loss_sva``), ``make formal`` (``jx_mid_buf`` and
       ``jx_reseq`` to depth 18)
   * - T-2
     - The resequencer unit testbench and its model still stamp every copy
       with the SC count and tick every 2^17 SCs, whatever the class writes.
       ``make output-epoch-test`` at 4 ports fails with 4 mismatches: pair
       (0, 0) is drained with evidence age 15 and not skipped within 645
       cycles, and the two skips come in the other order. The same case
       passes on the RTL before the change. Interface section 6.2 and
       architecture sections 8.1, 8.2, 10.3, 15 and 16 item 3 still give
       epochs of SCs, about 17 ms, and an output stalled downstream as the
       example, so a model written from them predicts the old ages.
     - major
     - the specification is brought to class SCs first (stamp, count,
       ``order_tick`` in phase 2 and the tick in phase 3, the window in class
       SCs, the cell VOQ row of section 15). The model and the unit testbench
       then take stamps and ticks from the copies written per (output,
       class), and the epoch case writes a copy of its class in every SC
     - ``make output-epoch-test``, and ``make output-stall-test`` with a
       stall of 15.5 epochs of SCs and a case in which one class ticks alone
   * - T-3
     - The copies of S-1 at 4 ports, with ``OUT_LIMIT.high`` at 1 and
       output 0 not stalled. B0* and A1* are delivered and A3 takes the shared
       slot, so A and B have ``lost`` at 1 and B1 waits ahead at the head of
       buffer 1. D0, in order at the head of buffer 3 ahead of A2, is kept
       from the reserved slot by the credit timing of D-5, while input 2
       sends high-class cells to output 0 whose copies are aimed into
       buffers 0 and 2, as in ``desc_reserve``, and take the reserved slot
       whenever the wavefront favours them. Each of their copies is a class
       SC, and the slot comes back at most once per 4 SCs. After 1,966,080 of
       them (15 epochs, 47 million cycles, 79 ms) D0 is matched, and A2 first becomes a head with age 14 or 15 against B's
       evidence B1 at 15. The order is unknown, buffer 3 is never clear for
       B, A rightly waits for A0, and the class stays stuck until a core
       reset. The same holds for a low-class head held by class priority
       (architecture section 16, item 6). Without a held head the window
       needs losses in series. A pair whose consecutive numbers are lost
       skips one per ``LOSS_TIMEOUT``, so the wait grows with the losses and
       not with the pairs, and at 65,535 cycles about 336 skips in series
       reach it. The plan states that the window is no longer reached.
     - major
     - none in the RTL. Architecture sections 10.3 and 16 and interface
       section 6.2 state the window in class SCs and the cases that reach it,
       and the README lists it as a known issue. A bound on how long a VOQ
       head can be held while its class moves, for example a matcher
       priority for heads whose epoch age passes a threshold, would keep the
       deciding copies inside the window
     - none. No test writes 13 epochs of class SCs
   * - T-4
     - In ``jx_mid_buf`` the input ``order_count`` reaches ``cp_stamp_reg``
       through a select of one of ``2P`` 20-bit counts by the inputs
       ``cp_output`` and ``cp_class`` in phase 3. Architecture section 2.4
       lists every input path that reaches a register through logic, and
       this one is missing, so ``make synth`` times it against the receiver
       budget without a written reason.
     - minor
     - a row of the table of architecture section 2.4 for ``order_count``,
       a 32:1 select of 20 bits at 16 ports, taken in phase 3 because the
       count has stepped in phase 1
     - ``make synth SYN_TOP=jx_mid_buf SYN_SIZE=full`` (+30.9 ps, its
       worst path elsewhere) and the layout of jx_mid_buf
   * - T-5
     - Found while running the case above, and present before the change.
       The top-level testbench learns a loss skip only from ``evt_loss`` of
       its output, and the switch model then steps the lowest pair whose
       expected copy was destroyed. When B (input 1) drains first and skips
       number 3, the model steps A instead, and the ``reserve_ok`` check
       reports the head B4 of buffer 0 as flagged while ahead, 11 cycles
       after the skip. The run fails on this check with and without the
       change.
     - minor
     - none yet. The monitor should pass the skipped pair (``fire_hot``)
       and the model step that pair with ``loss_timeout(output, input,
       class)``. The README lists it as a known issue
     - none. In ``anon_cross`` the higher pair skips first, but the
       destroyed copy of the lower pair arrives only after that skip, so the
       model has one candidate. No kept test skips a higher pair while a
       lower pair of its output also waits on a destroyed copy


12. Reserve Pick, Aged Heads and Order Hold
===========================================

Two faults remained after the class-SC stamps of section 11, both from legal
input at 4 ports. The reserved slot of an (output, class) went to any
eligible VOQ head in wavefront order. When downstream returns credits so that
the slot comes free only in matches of one start diagonal, the buffer that
this diagonal visits last never takes it, and an in-order high-class head
waited 47.3 million cycles while 1,970,008 copies of another input passed it
(U-1, the case of D-5). A head held that long passes 14 epochs of class SCs,
and two lossy pairs whose deciding copies are both that old stay stuck until
a core reset (U-2, the case of T-3).

The mend has three parts, each in architecture sections 9.1 to 9.3, 10.3 and
12 and interface sections 4.4 and 6.2.

- The matcher keeps a reserve pointer per (output, class) and grants the
  reserved slot only to the reserve pick, the first eligible buffer at or
  after the pointer. The pointer steps past the buffer that takes a reserved
  grant. The pick is loaded in phase 0 of SC g and serves ``M_(g+1)``, so the
  search sits beside the requests and adds one gate to their path.
- A middle buffer flags every ungranted head of epoch age 2 or more on
  ``head_aged``. An aged low-class request joins the first wavefront pass,
  and it takes a pair from a high-class request whose head is not aged.
- A middle buffer flags every head of epoch age 12 or more on ``head_hold``.
  ``jx_top`` ORs the flags of all buffers into ``order_hold``, and the
  congestion unit prunes that (output, class) at ingress while the hold
  lasts. Only the copies already admitted are written after it, fewer than an
  epoch, so no queued copy passes age 13 and the order of every compare of
  section 10.3 is known.

The output units, the loss rule and the stamps are unchanged. The cases
below were worked through the RTL of ``jx_matcher``, ``jx_mid_buf``,
``jx_cong`` and ``jx_top`` against the sections named above, in the notation
of section 8. None of them found a fault.

- A pick is taken from ``reserve_ok`` with the VOQ granted by ``M_(g-1)``
  masked, and the pointer already stepped past a reserved grant of
  ``M_(g-1)``. A head that ``M_(g-1)`` granted a shared slot is masked for one
  pick, so the slot may stay unused for one match. A slot taken by ``M_(g-1)``
  is not free for ``M_g``, and a behind copy or token that frees it on arrival
  in phase 5 of SC g returns it for ``M_(g+1)``, whose pick is taken with the
  pointer already past that grant, so the delay of the pick costs no reserved
  turn.
- After a core reset the pointer is 0 and there is no pick, so ``M_0`` and
  ``M_1`` grant no reserved slot. Every output then has 126 shared slots
  free. A stretch adds idle cycles in which the pick holds.
- A behind head and a head whose descriptor is uncorrectable are eligible,
  take the slot when picked and free it on arrival, so the pointer passes
  them in one turn each.
- A head that stays eligible is passed over by at most ``P - 1`` reserved
  grants, because each moves the pointer nearer to its buffer and none past
  it, also when new heads become eligible between the pointer and its
  buffer. Once it is picked no other buffer can take the slot.
- An aged low-class copy that takes a pair from a fresh high-class request
  delays that request by at most ``P`` SCs, once per aged copy of that VOQ.
  The second pass still offers every low-class request, so a promoted
  request that lost its pair in the first pass can be granted in the second.
  A promoted grant takes a low-class credit, shared or reserved, by the rule
  of section 9.2.
- ``head_aged`` and ``head_hold`` are gates on the head flops, as
  ``reserve_ok`` is. ``head_hold`` keeps a granted head, which is still
  queued until its unlink. A head whose descriptor is uncorrectable has its
  age in flops, so it holds its class like any other.
- ``order_hold`` is registered in ``jx_cong`` in phase 2, with the count
  snapshot, and the mask loaded at the next ``sc_start`` prunes the class.
  The copies written after a hold starts are those admitted before the mask
  took it, at most the cap of 128 per (output, class) and the decisions of
  the mask delay, fewer than 2^8 class SCs, so the short epoch of the
  short-epoch build keeps the argument.
- A hold that starts while the class has no counted loss, for example behind
  a long run of serial losses or a low-class head kept back before it is
  aged, stops only new copies of that class at that output. Copies already
  queued still move, and every skip, drain and reserved turn goes on without
  new writes, so the hold cannot deadlock.

Findings of this review are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - U-1
     - The case of D-5 at the top level: 4 ports, ``OUT_LIMIT`` 0x7E00,
       output 3's high class stalled while E2 holds the reserved slot, D0 of
       input 2 in order at the head of buffer 0, and input 3 aimed at buffer
       3 every fourth SC. Downstream returns the credit that frees the slot
       for ``M_h`` with ``h`` a multiple of 4, which starts at diagonal 0 and
       visits buffer 3 first. Every reserved grant goes to input 3 until it
       stops.
     - major
     - the reserve pick. D0 is granted 4 SCs after the slot first comes
       free, after one reserved grant to buffer 3
     - ``reserve_starve`` (4 ports)
   * - U-2
     - The case of T-3: two lossy pairs A and B whose later copies wait
       while D0 of U-1 is held, until all are 15 epochs old. The order of
       their copies is unknown, neither pair drains, and the class is stuck
       until a core reset.
     - major
     - the reserve pick ends the wait, and the order hold bounds every
       other wait, so no queued copy passes age 13. Where serial losses hold
       a copy that long, the hold prunes new copies of its class until it
       leaves
     - ``held_two_lossy`` and ``hold_two_lossy`` in the short-epoch build
       (epochs of 2^8 class SCs)
   * - U-3
     - A low-class head held by high-class traffic on its buffer waited for
       as long as that traffic lasted while its class moved through the other
       buffers, so it could age past the order window.
     - major
     - aged low-class requests join the first pass
     - ``aged_low`` in the short-epoch build
   * - U-4
     - Found while running ``held_two_lossy``, the form of T-5 that the
       suite now reaches. The design skips B first, because A cannot drain
       until B1 and B2 have left, and the switch model, which took the lowest
       waiting pair on ``evt_loss``, stepped A and then expected A's next copy.
     - minor
     - the model steps the pair that has waited longest for its skip, the
       lowest on a tie, because its timer expires first. A test in which
       another waiting pair skips first would still fail on the model
     - ``held_two_lossy``, ``make model-check``
   * - U-5
     - The bound checker ``jx_formal_props_sva`` and the matcher checker
       asserted that the high-class pass is maximal over the high-class
       requests. With the pick, a buffer with an in-order head that is not
       the pick has no request, and with the promotion the first pass also
       holds low-class requests, so ``reserve_return``, ``desc_reserve`` and
       ``low_share`` failed on the checkers.
     - minor
     - both checkers keep a pointer, pick and promotion of their own and
       assert that each pass is maximal over its requests, that a reserved
       grant goes only to the pick and the pointer rule. The matcher proof
       runs to depth 32, the first at which a pointer that stays on the
       winner fails
     - every top-level test, ``make formal`` (``jx_matcher``)

D-5 and T-3 are closed by U-1 and U-2. The middle-buffer proof does not reach
an epoch age of 2 within its depth of 18, so only the cleared side of
``head_aged`` and ``head_hold`` is proved there, and the top-level checkers
compare both flags with the ages of the switch model in every test.
