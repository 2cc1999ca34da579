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
``build/tb4``) and runs every test at each size. One test runs alone as
``make [TB_PORTS=4] tb-run-NAME``. Every test ends by draining the switch and
checking that each admitted cell left every output of its fanout exactly once,
in order per input. Port numbers are those of the 16-port build. The 4-port
build folds them onto its ports and uses FCNs and fanouts that fit.

Each size has its own list of known failures (``TB_KNOWN_FAIL_16`` and
``TB_KNOWN_FAIL_4``), and the summary gives the run time of every test. At 4
ports the whole suite took 106 s of wall clock and 309 s of run time with three
runs at a time (``make TB_SIZES=4 TB_JOBS=3 tb-test``).

====================  ===============================================================
Test                  What it covers
====================  ===============================================================
unicast               One unicast cell per input per round, four rounds
multicast             Random FCN 2 to 15 from balanced groups, six rounds
broadcast             FCN-16 cells from every input, so each decision takes 16 copies
ptr_wrap              FCN 3, 5, 7 and 11 mixed (2 and 3 at 4 ports), so reservations
                      wrap past the last buffer
bcast_vs_unicast      One broadcast cell and 15 unicast cells in each slot
errors                Every header and length fault, tuser, disabled port, admission
                      and empty-group drops, drop counters and interrupt, PSLVERR
xoff                  Queues pushed past ``cfg_xoff_on`` and drained below
                      ``cfg_xoff_off`` on every port, XOFF timing within two slots
random_mixed          Random unicast and multicast of both classes with tready
                      stalls and scarce downstream credits
credit_exhaust        One output held at three credits per class while the others
                      run
core_reset            Core reset in mid-traffic, APB access during and right after it,
                      the closing beat of every egress port
apb_reset             APB reset alone in mid-traffic, core registers kept
slot_sync             Lock to a slot-sync pulse in mid-slot with one stretched SC,
                      misaligned pulses, automatic realignment
tput_uniform          Uniform pattern at output load 0.95 for 200,000 cycles
tput_two_ports        Two Ports pattern at output load 0.95 for 200,000 cycles
latency               Fixed latency of uncontended unicast cells (limit 48 cycles)
bcast_skew            Start skew of the 16 copies of a broadcast cell (limit 12 cycles)
group_commit          Shadow writes and commits under traffic, refused accesses during
                      the commit copy, cells admitted before a rewrite keep their fanout
ecc_kill              Single-bit errors corrected in the input, middle and output
                      buffers, double-bit errors that kill copies, log and counters
anon_timeout          One descriptor destroyed through ``ECC_INJECT``, the loss timer
                      skips its number, and a later downstream pause longer than the
                      timeout loses no good copy (R2-4)
ecc_log               One double-bit error in middle buffer 2: ``ECC_LOG``, the
                      uncorrectable counter, interrupt bits 1 and 3 without bit 2,
                      and the one killed copy counted in ``CNT_LOSS``
stall_output          Outputs 0 to 3 stalled under FCN-4 traffic, pruning by the
                      threshold, the other outputs at their offered rate (R2-3)
prune_order           Order of a multicast flow while one output of its group is
                      pruned and unpruned (R2-5)
bcast_stall           Broadcast from every input with output 5 stalled: other outputs
                      at their offered rate, the copies for output 5 spread over every
                      middle buffer, age holds reached and ended by ``hold_limit``
                      (R2-1)
desc_reserve          A low-class copy with a destroyed descriptor behind which 126
                      later copies of its input fill the shared output slots: it takes
                      the reserved slot and the class does not hang (R2-2)
====================  ===============================================================

1.2 Unit tests
--------------

The unit testbenches are listed below. The copy selector testbench runs at 16
and at 4 ports and compares every decision, pointer and count with the model.
The resequencer testbench drives ``jx_output`` with deliveries from a scripted
middle-buffer stand-in and compares every release with the resequencer model.

=====================  ================  ====================================================
Testbench              Make target       What it covers
=====================  ================  ====================================================
copy selector          copy-sel-check    Random and sparse traffic with and without ageing,
                                         hold limits 0, 4 and 64, every queue full, buffers
                                         held at 126 and 127, the worked example at 4 ports
resequencer            output-test       In-order traffic, a chain of 30 held cells
                                         released in reverse, kill tokens in order and
                                         early, anonymous token with loss timeout, late
                                         copy after a skip, full buffer with the reserve
                                         in use, both ends of the sequence window, random
                                         traffic with a reset in the middle
egress port            output-test       Strict priority and low-class share, credits,
                                         tready stalls, stretched SCs, bad words
model self-tests       model-check       Selector, resequencer and switch models, and the
                                         worked example decision for decision
=====================  ================  ====================================================


2. Coverage
===========

2.1 Method
----------

``make coverage`` builds the top-level testbench and the copy selector,
resequencer and egress testbenches with Verilator ``--coverage-line`` and
``--coverage-user``, runs every top-level test and every unit testbench eight
at a time, and merges the data with ``verilator_coverage``. Data of a run that
fails its own checks is still counted, and the run is listed in the summary.
The check reads the coverage data files only, because covergroup results are
not available from ``get_coverage()`` in Verilator. The build folder is
``build/cover``, and the merged data is also annotated onto the sources in
``build/cover/annotate``.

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

Exclusions are listed in ``dv/cover/exclusions.txt``, one line range per
entry with its reason. Code that is not compiled for simulation places no
points and needs no exclusion, which holds for the ASAP7 macro tiling of
``jx_sp_ram`` (``JX_ASAP7_MACROS``). Assertions sit in the bound checkers of
``dv/sva`` and are not counted.

2.3 Cover points
----------------

The cover points of ``dv/sva/jx_cover.sv`` are listed below with the test
expected to hit each. They are bound into every build above, so a unit
testbench can hit a point as well. A point that no run hits is reported as a
gap.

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
cp_mb_126_cells             mid_buf      A middle buffer holds 126 cells                    credit_exhaust
cp_mb_127_cells             mid_buf      A middle buffer holds 127 cells                    credit_exhaust
cp_voq_granted_twice        matcher      One VOQ granted in two consecutive SCs             tput_two_ports
cp_reserved_slot            matcher      A grant takes the reserved output slot             credit_exhaust
cp_chain_3                  output       A chain release of 3 or more held tags             resequencer
cp_kill_token               output       Kill token filed (``evt_kill``)                    resequencer
cp_anon_token               output       Anonymous token filed                              resequencer
cp_loss_timeout             output       Loss timer expires (``evt_loss``)                  resequencer
cp_late_copy                output       Late copy discarded (``evt_late``)                 resequencer
cp_commit_with_lookups      group_table  A lookup accepted during the commit copy           none
cp_xoff_raise               ingress      XOFF rises                                         xoff
cp_xoff_drop                ingress      XOFF falls                                         xoff
cp_tready_stall             egress       ``m_axis_tvalid`` with ``m_axis_tready`` low       random_mixed
cp_zero_credit              egress       A class has a cell but no downstream credit        credit_exhaust
cp_sync_mid_slot            slot_timer   Slot-sync pulse more than one cycle off the        slot_sync
                                         slot start
cp_stretched_sc             slot_timer   An idle phase of a stretched SC                    slot_sync
cp_reset_in_flight          top          Core reset asserted with cells in the input or     core_reset
                                         middle buffers
cp_group_rewritten_queued   top          Group table commit after a write, with cells       none
                                         queued in the input buffers
==========================  ===========  ================================================  ========================

A broadcast cell reserves all 16 middle buffers, so no unicast cell can share
its decision. The requirement of a broadcast cell against 15 unicast cells in
one slot is therefore covered by consecutive decisions. The input buffers do
not keep the group of a queued cell, so the rewritten-group point covers a
commit of written entries while any cells are queued, which includes the case
of cells of the rewritten group.

2.4 Results
-----------

The figures below come from the copy selector (16 and 4 ports), resequencer
and egress testbenches alone. The top-level tests have not yet been run with
coverage, so the units that only the top level builds (ingress, group table,
input buffer, allocator, middle buffer, matcher, congestion, control and slot
timer) have no figures yet, and the check fails until they run.

=======================  =======  =======  ========  ==========
File                     Lines    Hit      Line %    Branch %
=======================  =======  =======  ========  ==========
jx_copy_sel.v            241      241      100.0     100.0
jx_copy_sel_seg.v        69       69       100.0     100.0
jx_egress.v              68       68       100.0     100.0
jx_output.v              197      196      99.5      99.0
jx_secded_dec.v          19       11       57.9      57.1
jx_secded_enc.v          3        3        100.0     100.0
jx_sp_ram.v              4        4        100.0     100.0
Total of these files     601      592      98.5      98.4
=======================  =======  =======  ========  ==========

The decoder misses are the corrections of a single error in a check bit and
the uncorrectable syndrome that points past the codeword, which the
testbenches do not inject. The unit testbenches hit the cover points listed
below. The other points are bound only in the top level, and the two
commit points have no test yet.

==========================  =======  ======================
Cover point                 Hits     Run
==========================  =======  ======================
cp_ptr_wrap_mid_cell        15642    copy selector, 16 ports
cp_bcast_beside_unicast     611      copy selector, 16 ports
cp_sixteen_copies           16495    copy selector, 16 ports
cp_age_hold                 1361     copy selector, 16 ports
cp_sel_mb_126               4410     copy selector, 16 ports
cp_sel_mb_127               4373     copy selector, 16 ports
cp_chain_3                  51       resequencer
cp_kill_token               75       resequencer
cp_anon_token               21       resequencer
cp_loss_timeout             412      resequencer
cp_late_copy                621      resequencer
cp_tready_stall             3586     egress
cp_zero_credit              3612     egress
==========================  =======  ======================
