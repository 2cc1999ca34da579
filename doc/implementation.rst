======================================
Jiuhua-XBAR Implementation Results
======================================

Jiuhua-XBAR is implemented in the ASAP7 PDK at 600 MHz (1,667 ps) with Yosys
and the OpenROAD flow scripts. The full 16-port build is synthesized unit by
unit and timed as a whole before placement. The reduced 4-port build, which
sets ``JX_NUM_PORTS`` to 4 through rtl/jx_reduced.f, is laid out unit by unit,
and its netlist is run in the top-level testbench. No unit of the full build
has been placed.

Every figure names the commit it was measured on and the make target that
produced it. Where a run did not record its commit, the figure carries the
commit that first recorded it. Those commits change only documents and tests,
so the RTL measured is that of their parent.

Section numbers of the Jiuhua-XBAR Microarchitecture Specification are written
as "architecture section N", those of the Interface Specification as
"interface section N" and those of the Design Review Record as "review
section N".


1. Synthesis of the Full Build
==============================

1.1 Flow
--------

Every unit of the 16-port build is synthesized on its own by ``make synth
SYN_TOP=<unit> SYN_SIZE=full SYN_CORES=2``, from the syn/config.mk and
syn/constraints.sdc that the layout uses as well. The RAM wrappers map every
cell store and table over 4,096 bits to fakeram7 macros and every list array
to fakeregfile_128x64 macros. Slack is taken at the slow (SS) corner with ideal
clocks before placement. The reset inputs of a unit (``rst``, and ``prst`` of
jx_ctrl) are timed like its other inputs, and the release of the core reset
inside jx_top is timed by ``make synth-top`` (section 2.3).

The list arrays of the input, middle and output buffers were moved into
two-port register files (``jx_tp_ram``), because as flops they were a large
share of their units. Before the change they were 47% of the cells of the input
buffer at 16 ports and 45% at 4, and 69% and 76% of the middle buffer, as
measured with Yosys mapped to ASAP7 cells on each unit and on the same array
code in a module of its own (recorded in 4944d87). The change took jx_ibm from
80,479 standard cells to 41,665, jx_mid_buf from 58,554 to 18,942 and jx_output
from 64,010 to 55,782.

1.2 Port budgets
----------------

The port delays are budgets that add up to the clock, so a path that crosses
from one unit into the next is timed in full by the two unit runs. The budgets
are listed in the table below, and architecture section 2.4 gives the rule.

==================  ===================  ===========================================
Port                Delay in the SDC     Meaning
==================  ===================  ===========================================
unit output         1,267 ps output      valid 400 ps after the clock
unit input          500 ps input         arrives 500 ps after the clock
top-level wiring    (none)               100 ps left for the wire and the head-report OR
==================  ===================  ===========================================

The APB ports of jx_ctrl are timed on ``pclk`` at 3,600 ps, the fastest period
of interface section 8.1. The synchronized APB reset ``prst``, which jx_top
drives from its APB reset synchronizer, is timed with them. The logic outside
jx_ctrl is given 30% of the period on each side, as listed in the table below,
and the paths between the rising and the falling edge of ``pclk`` are timed
with 360 ps of clock uncertainty, for the duty cycle of 40% to 60% of interface
section 2.

=======================  =======================  ======================================
Port                     Delay in the SDC         Meaning
=======================  =======================  ======================================
APB input, ``prst``      1,080 ps input           arrives 1,080 ps after ``pclk`` rises
APB output               1,080 ps output          valid 1,080 ps before ``pclk`` rises
minimum                  100 ps in, -100 ps out   held 100 ps after ``pclk`` rises
=======================  =======================  ======================================

No path between ``clk`` and ``pclk`` is timed, except the request and response
words of the register handshake, which are bounded to one ``clk`` period from
their launching flop. The paths into the synchronizers of the handshake are
declared false by the instance names of jx_ctrl.

Every unit output comes from a flop, including the corrected cell words of the
three buffers (``rd_word*``, ``dl_word*`` and ``eg_word*``), so the budgets
hold for every port. A path from an input port to an output port cannot be
timed by any budget, and four units were changed to remove theirs. The egress
drives its AXI outputs and ``ob_req`` from flops, the ingress registers
``s_axis_tready`` and its take of a free slot, the group table registers its
lookup grant, and the matcher drives the match straight from its result
registers. The middle buffer drives ``reserve_ok`` from flops, leaves the VOQ
granted in the current SC to the matcher's own mask and takes the phase of its
word outputs from a register. None of these changes added a stage to the cell
path. A write of ``EG_CREDIT`` takes effect one cycle later (interface section
5.3).

The middle and output buffers register their corrected words behind the
SEC-DED decoder, as the input buffer does, and drive word b in phase b+2.
After clock tree synthesis the macro clock arrives about 140 ps after the
clock of the flops, and a word driven straight from the decoder missed its
budget in the first layout of the reduced jx_mid_buf (section 3.4). The output
buffer writes each delivered word into its bank in the cycle it arrives, so
its bank phases are unchanged, and decodes the address select of each bank
from a phase register. The register adds one cycle to the cell path. The
unicast latency is 39 cycles (``make tb-run-latency``) and the broadcast skew
stays at 0 (``make tb-run-bcast_skew``).

1.3 Budget list
---------------

``make synth`` writes the worst setup and hold slack, overall and for each
clock, to build/syn/<unit>_full_slack.txt. It lists in
build/syn/<unit>_full_budget.txt, with setup and hold slack, every output port
that misses its budget or its minimum delay or is reached from an input through
logic. Feed-throughs are found in the netlist, so one that the SDC declares
false (the reset gate of ``m_axis_tvalid`` and ``s_axis_tready``) is listed as
well. It is marked ``false`` with its slack once the exception is lifted, and
is not counted. The target fails on negative setup slack, on a counted row and
on a missing report line.

1.4 Results
-----------

The results of ``make synth SYN_TOP=<unit> SYN_SIZE=full`` are listed in the
table below. The budget list column gives the counted rows.

==============  ========  ===========  ============  ============  ============
Unit            Commit    Worst setup  Standard      RAM macros    Budget list
                          slack (ps)   cells
==============  ========  ===========  ============  ============  ============
jx_copy_sel     4944d87   +241.2       76,735        0             0
jx_matcher      283465c   +291.2       69,048        0             0
jx_alloc        4944d87   +205.2       249,571       0             0
jx_mid_buf      283465c   +39.2        40,339        39            0
jx_output       3867d11   +88.4        76,934        38            0
jx_ibm          9dd3f8e   +163.6       41,470        40            0
jx_group_table  f95e8f7   +265.5       3,148         8             0
jx_egress       f95e8f7   +266.4       24,120        0             0
jx_ingress      9fb39cc   +188.3       13,622        0             0
jx_ctrl         02ecf68   +209.2       33,586        0             0
jx_cong         283465c   +300.8       15,463        0             0
jx_slot_timer   4944d87   +212.0       308           0             0
==============  ========  ===========  ============  ============  ============

The rows of jx_matcher, jx_mid_buf and jx_cong are on the RTL of the reserve
pick, the aged heads and the order hold (architecture sections 9.2, 9.3 and
10.3), and the row of jx_output on the RTL of the class-SC stamps. The
matcher grows by about 13,400 cells over the same flow on the RTL before the
pick (55,617), for about 900 new flops, 32 pick searches and the rotation of
the aged flags. Its worst path is still its output budget, and its worst
register path (+323.4 ps, +408.7 ps before) runs from ``cfg_class_limit``
through the shared-slot flags and the promotion to ``promote_reg``. The worst path of jx_output runs from the class
queue counts of its output buffer to the ``eg_avail`` output, and its worst
hold slack is +45.4 ps. The worst path of jx_mid_buf runs from the delivery
flag ``rd_active_reg`` to the ``head_aged`` and ``reserve_ok`` outputs, which
share the decode of the granted VOQ. The class-SC stamps add
11,881 standard cells to jx_mid_buf at full size (28,484 on the write-SC
stamps of 735a17a), mostly the VOQ index of each of the 128 cells and the
32:1 select of the tick of each cell age. The worst hold slack of jx_mid_buf is
-10.0 ps, at the copy words that go straight from the ``cp_word`` input to the
data pins of the cell-store macros (a 40 ps minimum input delay against the
50 ps macro hold time), which the layout repairs with hold buffers (section
3.4). The row of jx_ingress on the RTL of
the slot hand-over with its bounded wait, with +47.8 ps. The row of jx_ibm is on the RTL of the
unit phase registers and the ECC check flags (architecture sections 2.4 and
14). Its netlist was made by ``make synth`` on commit 9dd3f8e and timed again
by ``syn/sta.tcl`` with the constraints of commit 721dc64, which leave the
clock skew margin out of the ideal-clock runs (architecture section 2.4), and
its worst hold slack is +22.6 ps. Under the first constraints
with the margin, every unit output of jx_ibm, jx_output and jx_ctrl missed its
minimum delay by 1.4 to 2.2 ps before placement. Before the phase registers the
worst path of jx_ibm ran from the ``sc_phase`` input to the macro address of
bank 2 (+20.6 ps on 9c0f119, +37.0 ps on 4944d87). The hold slack of jx_group_table on f95e8f7 is +43.7 ps.

The row of jx_ctrl times ``pclk`` at 3,600 ps with ``prst`` in the APB group
(section 1.2). Its worst path runs from ``prst`` to a falling-edge ``prdata``
flop, with the 360 ps of the duty cycle taken off. The worst slack of each
clock is listed in the table below. All 71 loads of ``prst`` are timed for
setup and hold, the worst at +209.2 ps and +117.4 ps. The reduced jx_ctrl
(10,225 cells) has the same pclk figures and +265.9 ps setup slack on clk.

=====  ========================  ==============================================
Clock  Setup / hold slack (ps)   Worst setup path
=====  ========================  ==============================================
clk    +264.4 / +22.6            ``wdata_reg`` of the registers to ``gt_wdata``
pclk   +209.2 / +73.8            ``prst`` to a falling-edge ``prdata`` flop
=====  ========================  ==============================================

Three units were also timed for hold with the setup slack and cell counts
above. Their results, recorded in 9c0f119, are listed in the table below. The
egress has changed since that run.

==================  ==============  ====================================================
Unit                Worst hold      False rows
                    slack (ps)
==================  ==============  ====================================================
jx_slot_timer       +47.8           none
jx_ingress          +47.8           ``s_axis_tready`` from ``rst``, -230.9 ps setup, +112.6 ps hold
jx_egress           +47.8           ``m_axis_tvalid`` from ``rst``, -327.8 ps setup, +184.0 ps hold
==================  ==============  ====================================================


2. Whole-Design Timing
======================

2.1 Flow
--------

``make synth-top SYN_CORES=2`` synthesizes each of the twelve distinct units
once on its own, as ``make synth`` does, and jx_top with the units as black
boxes. The netlists are joined into build/syn/jx_top_full_hier.v, in which the
87 unit instances refer to the twelve unit modules. A unit netlist is reused
when the digest of its sources in build/syn/<unit>_full_rtl.txt is unchanged.

OpenSTA times the joined netlist at the slow corner with ideal clocks under
syn/constraints_top.sdc. Its delays apply at the ports of jx_top only, so every
path between two units, including the head-report ORs of jx_top, is timed in
full. The AXI, flow-control and interrupt ports take the core budget of
architecture section 2.4, and the APB ports keep the values of the unit runs
in the pclk domain. The target fails on negative slack, on an unlinked cell or
port and on a missing report line.

The timing run needs about 10 GB free, and ``SYN_STA_MEM_GB`` (12 by default)
stops it before the machine swaps. A flat synthesis of the whole full-size
jx_top (``make synth SYN_TOP=jx_top``), made before the register files, was
stopped by the kernel at 9.4 GB after 54 minutes in Yosys.

2.2 Full build
--------------

The full build was timed on the RTL of fcefb63 by ``make synth-top``. The run
predates the change to the input buffer's link injection arm (9c8a875), the
ECC event counts, the unit phase registers, the ECC check flags, the unit
reset stage and the timing of the core reset release, and has not been
repeated. It uses ideal clocks and no wires. Its results are listed in the
table below.

=========================================  ==============================================
Figure                                     Value
=========================================  ==============================================
standard cells and macros                  2,908,087, of them 1,880 RAM macros
worst setup slack, clk                     +111.6 ps (``sc_phase`` of the slot timer to
                                           the macro address of an input buffer)
total negative slack, failing endpoints    0.0 ps, 0
worst setup slack, pclk                    +6,740.0 ps at a 10,000 ps period
peak memory and run time of timing         9,654 MB, 3 min 50 s
synthesis of all 13 parts                  about 46 minutes, jx_alloc the longest
                                           (16 minutes, 1.9 GB)
=========================================  ==============================================

2.3 Reduced build and core reset release
----------------------------------------

``make synth-top SYN_SIZE=reduced SYN_CORES=2`` also times the release of the
core reset. jx_top drives the ``rst`` input of every unit instance from a
stage flop of its own (architecture section 2.5). The release is timed from
the synchronizer to these stage flops with a full cycle, from each stage flop
to its unit's ``rst`` input against the 500 ps input budget of the unit runs,
and on to every flop behind it. Its paths to the reset-gated valid and ready
outputs are reported on their own line and not counted, because
syn/constraints.sdc declares them false.

jx_top also gates the valid input of every ingress and the ready input of
every egress with the synchronizer output. The paths from the synchronizer
through these unit inputs are given two cycles (setup multiplier 2, hold
multiplier 1), because the units are still in reset at the first edge after
the gates open. syn/sta_top.tcl finds the gated pins by following the
synchronizer output through the cells of jx_top to the unit inputs it reaches,
and it fails unless there is exactly one on every ingress and egress. Their
worst slack and the pin count are reported on a line of their own.

The results, recorded in 2e6b265, are listed in the table below. That run
predates the two-cycle exception, and no run with it has been made.

==============================================  =============================================
Figure                                          Value
==============================================  =============================================
standard cells and macros                       491,989, of them 476 RAM macros
worst setup slack, clk                          +239.6 ps (``out_valid_reg`` of an egress
                                                through the reset gate of jx_top to
                                                ``m_axis_tvalid``)
total negative slack, failing endpoints         0.0 ps, 0
release, synchronizer to the 27 stage flops     206.6 ps after the clock, +1,430.1 ps setup
                                                slack, 145.4 ps slew, one INVx1 for the 27 D
                                                pins
release, stage flops to unit ``rst`` inputs     94.9 ps after the clock, +405.1 ps against
                                                the 500 ps budget, 82 loads, at most 6 behind
                                                one input
release to every flop in the units              +999.7 ps worst setup slack, 0 failing
                                                endpoints
release to the 8 reset-gated outputs (false)    +47.1 ps
peak memory and run time of timing              1,771 MB, 1 min 18 s
==============================================  =============================================

Before the stage flops, in the run of 5598cb2, one INVx1 drove the ``rst``
inputs of all 27 units (82 loads) with 317.0 ps arrival and 474.6 ps slew.
Synthesis of all 13 parts of the reduced build took 14 min 31 s in that run,
and a run that reuses them takes under 2 minutes. At 16 ports the synchronizer
drives 87 stage flops, and that release has not been timed.

In the run of 2e6b265 the gates of jx_top on ``s_axis_tvalid`` and
``m_axis_tready`` put the synchronizer on a one-cycle path across the die into
every ingress and egress port, which the stage flops exist to avoid. The
two-cycle exception above was added for these paths (review R5-14). The gate
of jx_top also adds 25.8 ps to
``s_axis_tready`` and ``m_axis_tvalid``, which the unit runs of ``make synth``
do not see.


3. Layout of the Reduced Build
==============================

3.1 Flow and constraints
------------------------

The 4-port build is laid out unit by unit with ``make pnr``, from
syn/config.mk and syn/constraints.sdc. The whole reduced jx_top is past
40,000 cells, too large to lay out in one piece. The clock is 600 MHz at the
ASAP7 WC and BC corners, the APB ports and ``prst`` are timed in their own
pclk domain at 3,600 ps (section 1.2), and every port has separate minimum and
maximum delays.

Each port of a unit faces a flop of a neighbouring unit on the same clock
tree, so the port delays are taken from the clock arrival at one of the unit's
own flops (``-reference_pin``). A receiving unit assumes that its inputs hold
for 40 ps after its clock arrives (minimum input delay 40 ps), and a driving
unit holds its outputs for 40 ps plus the 50 ps clock skew margin of
architecture section 2.4 (minimum output delay -90 ps). The maximum delays are
the budgets of section 1.2. The earlier constraints took a 50 ps minimum input
delay from the ideal clock edge. After clock tree synthesis every input path
then had to cover the unit's whole insertion delay (125 to 150 ps at WC in
jx_matcher and 229 to 261 ps in jx_egress), and the hold repair of jx_egress
stopped at the flow's buffer limit of a fifth of the instance count, with
4,153 endpoints failing at -119.1 ps.

A flop holds its output for about 50 ps after its clock at the fast corner,
so every layout buffers its outputs for hold to reach the 90 ps, from 40 hold
buffers in jx_cong to 6,180 in jx_ibm (section 3.2). jx_slot_timer and
jx_alloc need the buffer limit of the flow lifted for this (table below). The unit runs of
``make synth`` time ideal clocks and check the 40 ps hold budget alone
(architecture section 2.4).

syn/config.mk repairs hold to 20 ps above zero (``HOLD_SLACK_MARGIN``) and
gives every macro a 4 um halo, which leaves rows between neighbouring macros
for the clock and hold buffers of their pins. A file syn/config_<unit>.mk
holds the settings of one unit, so that changing them leaves the other rows
standing. Five units have one:

==============  ==============================================================
Unit            Settings
==============  ==============================================================
jx_alloc        15% utilization, so that the die is sized by its pins, pins
                on M4 and M6 across and on M5 and M7 up and down, and hold
                repair without the buffer limit, for its 2,400 or so output
                bits
jx_group_table  hold repaired with 50 ps to spare, because detailed routing
                made the path of its output ``lk_ready[2]`` 22 ps faster than
                global routing had estimated
jx_ibm          hold repair without the buffer limit, for the data words
                written into its bit-sliced cell-store macros
jx_ingress      hold repair without the buffer limit, for its input-buffer
                word outputs
jx_slot_timer   hold repair without the buffer limit (syn/hold_repair.tcl),
                because the hold buffers of its outputs outnumber a fifth of
                its 330 cells. The stock repair stopped at 103 buffers with
                -5.6 ps left
==============  ==============================================================

``make pnr`` writes beside each finished layout the digest of the unit's
sources, syn/config.mk, its own settings file and every file under syn/ that
it names, syn/constraints.sdc and syn/signoff.tcl. The digest fails when a
named file is missing. Every layout starts a new build/syn/pnr_<unit>.log, and
with ``PNR_CLEAN=0`` the previous log is kept as pnr_<unit>.log.old.
``make pnr-report`` prints a row for each of the 12 units. A row fails when a
sign-off figure misses, when a report section or the digest is missing, or
when the digest differs from the present files. It also checks that every port
other than a clock has both a minimum and a maximum delay in the final
constraints.

3.2 Results
-----------

The units with a layout of their present sources are listed in the table below.
``make pnr-report`` reports each of them with every figure met: every net
routed, no router DRC violation, and no negative setup or hold slack at WC or
BC. Slack is given as setup / hold, and the hold buffers are those of clock
tree synthesis and global routing.

==============  ==============  ======  ===============  ==============  ==============  ============
Unit            Standard cells  Macros  Cell area (um2)  WC slack (ps)   BC slack (ps)   Hold buffers
==============  ==============  ======  ===============  ==============  ==============  ============
jx_slot_timer   518             0       64.4             +131.1 / +64.9  +275.7 / +23.2  141
jx_matcher      5,281           0       679.2            +125.2 / +58.2  +270.1 / +20.7  146
jx_copy_sel     4,889           0       651.4            +133.1 / +54.0  +276.0 / +16.8  172
jx_cong         2,741           0       393.6            +136.1 / +25.9  +277.2 / +26.4  40
jx_ingress      16,649          0       2,334.7          +29.7 / +56.0   +228.1 / +12.2  2,835
jx_egress       25,554          0       3,577.3          +94.7 / +55.0   +261.6 / +16.3  259
jx_alloc        27,873          0       3,397.5          +40.1 / +54.9   +233.0 / +8.9   5,617
jx_group_table  2,072           8       27,323.8         +48.5 / +78.5   +236.9 / +31.6  283
jx_ctrl         13,054          0       1,894.0          +116.9 / +50.9  +261.1 / +17.3  1,546
jx_ibm          52,398          40      20,611.0         +37.2 / +44.7   +258.2 / +2.7   14,533
jx_output       40,488          38      18,832.1         +31.0 / +58.3   +230.5 / +4.1   3,389
jx_mid_buf      30,931          39      17,571.1         +2.5 / +44.1    +217.2 / +8.5   5,942
==============  ==============  ======  ===============  ==============  ==============  ============

jx_egress had two earlier attempts, stopped for memory and machine time, and
its third, the first with the machine to itself, met every figure. jx_alloc
had two attempts stopped for machine time on older sources. Of the two
attempts on its present sources, the first stopped in clock tree synthesis at
the flow's buffer limit, with 3,602 hold buffers placed and -25.0 ps left,
because each of its 2,400 or so output bits holds for the skew margin. With
the limit lifted (syn/hold_repair.tcl), the second met every figure. Its
detailed router reached 0 violations in 55 minutes (12,797, 4,413, 3,755,
400 and 37 after the first iterations, then 13 until the stubborn-tile
iteration). jx_group_table missed BC hold by 1.4 ps in its first attempt on
the sources before the bank-swap fix (R6-3), at the output ``lk_ready[2]``,
which held with 22.4 ps to spare after global routing. With hold repaired to
50 ps above zero in its settings file, its second attempt met every figure.

jx_ctrl was laid out on 02ecf68, with ``prst`` among the APB inputs and
``pclk`` at 3,600 ps. Its worst WC setup path in the pclk domain runs from
``prst`` to a falling-edge ``prdata`` flop (+157.1 ps), and its worst BC setup
path also starts at ``prst``. All 71 loads of ``prst`` are timed at both
corners, with hold slack of +231.8 ps at WC and +161.8 ps at BC. Clock tree
synthesis placed 1,542 hold buffers and global routing 4, and the detailed
router reached 0 violations in its fifth iteration (3,153, 431, 289 and 6
before), 19 minutes after it started.

jx_ingress was laid out with the slot hand-over of its dropped cells and the
wait that ends at a full beat FIFO (9fb39cc). The first attempt on the
hand-over without that bound stopped in clock tree synthesis at the flow's
buffer limit, with 2,914 hold buffers on the input-buffer word outputs and
the worst hold slack at +17.6 ps, short of the 20 ps repair margin. Its
settings file now lifts the limit (syn/config_jx_ingress.mk). With it, the
second attempt met every figure on those sources, and the third met every
figure on the present ones. In the third, clock tree synthesis placed 2,804
hold buffers and global routing 31, and the detailed router reached 0
violations in its sixth iteration (2,560, 236, 90, 3 and 3 before) in 11
minutes.

jx_ibm was laid out on 0a2966a, with the age-flag fix (R6-2) and the
bit-sliced RAM wrapper (R6-7). Its first attempt stopped in clock tree
synthesis at the flow's buffer limit, with 9,822 hold buffers placed and
-63.0 ps left at the data pins of the cell-store macros. Its settings file now
lifts the limit (syn/config_jx_ibm.mk), and the second attempt, resumed from
the placement of the first, met every figure. Clock tree synthesis placed
14,195 hold buffers and global routing 338, and the detailed router reached 0
violations in its seventh iteration (10,231, 1,278, 726, 14, 11 and 11 before)
in 60 minutes.

jx_output was laid out on the class-SC stamps (3867d11), in its first
attempt on these sources. Clock tree synthesis placed 2,904 hold buffers and
global routing 485, and the detailed router reached 0 violations in its fifth
iteration (9,105, 886, 448 and 14 before) in 36 minutes. Its worst WC setup
path runs from the class queue counts of its output buffer to the
``eg_avail`` output.

jx_mid_buf was laid out on the reserve pick, the aged heads and the order
hold (283465c), in its first attempt on these sources. Clock tree synthesis
placed 5,678 hold buffers and global routing 264, and the detailed router
reached 0 violations in its fifth iteration (5,187, 962, 519 and 11 before)
in 23 minutes. Its worst WC setup path runs from ``rd_voq_reg`` through the
decode of the granted VOQ to the ``reserve_ok`` output, which ``head_aged``
now shares, and meets the output budget with 2.5 ps to spare, against 13.7
ps before the two flags.

jx_matcher and jx_cong were laid out on the same sources, in their first
attempts on them. Their worst WC setup paths run to their output budgets, as
before.

The rows other than jx_ctrl, jx_ingress, jx_ibm, jx_output, jx_mid_buf, jx_matcher and jx_cong were laid out before 02ecf68,
which changed syn/constraints.sdc only in lines that act on ``pclk``, ``prst``
and the APB ports. Among the units only jx_ctrl has such ports, so those rows
were laid out under the constraints that apply to them now. The digest covers
the whole file, however, so ``make pnr-report`` reports their sources as
changed since layout and fails them.

Every unit has a layout of its present sources.

3.3 Run time and memory
-----------------------

The router's memory and times are taken from the step logs of the flow. A
large layout (more than about 15,000 cells, or macros) runs with the machine
otherwise free and as many threads as its 8 cores allow (``PNR_CORES=8``). Two
small units may run side by side with 4 threads each. jx_ingress was taken
for a small unit and came to about 16,800 cells. The peak
memory is the resident size of the detailed routing step. The runs of the
present rows are listed in the table below.

==============  =====================  ============  ==================
Unit            Threads, beside        Whole flow    Router peak memory
==============  =====================  ============  ==================
jx_egress       8, alone               28 min        9.6 GB
jx_ingress      4, beside the CI run   26 min        7.1 GB
jx_ctrl         4, beside 4-port       29 min        5.0 GB
                builds
jx_matcher      2, beside 4-port       12 min        3.6 GB
                builds and tests
jx_copy_sel     4, beside jx_matcher   9 min         2.8 GB
jx_cong         2, beside 4-port       7 min         1.8 GB
                builds and tests
jx_slot_timer   8, alone               2.4 min       1.5 GB
jx_ibm          6, beside 4-port       85 min        22.3 GB
                builds, tests and
                proofs
jx_output       6, beside unit and     55 min        21.2 GB
                top-level tests
jx_mid_buf      6, beside 4-port       37 min        18.0 GB
                tests
jx_alloc        6, beside 4-port       90 min        13.3 GB
                builds and tests
jx_group_table  2, beside the CI run   62 min        9.5 GB
==============  =====================  ============  ==================

The detailed router of jx_egress reached 0 violations in its fourth
iteration (4,576, 306 and 124 before), 16 minutes after it started. The
whole flow of jx_ibm adds its two attempts, the second resumed from the
placement of the first. Its router peak of 22.3 GB and the 21.2 GB of
jx_output are close to all the 23.5 GB of the machine, so neither can run
beside another layout or a 16-port build in detailed routing. The die of jx_alloc is sized for its 4,759 pins
rather than for its 3,400 um2 of cells, and its settings file lifts the hold
buffer limit as that of jx_slot_timer does.

3.4 Buffers with RAM macros
---------------------------

With their list arrays as flops, jx_ibm (about 64,000 cells per port) and
jx_mid_buf (about 50,000) were past what this machine could route beside other
work. The first layout of the reduced jx_mid_buf (be17c01, 16,749 standard
cells and 39 macros on a 198 um die at 41% utilization) stopped in clock tree
synthesis. Its corrected words, driven straight from the decoder, missed
their budget at WC by 425.6 ps after repair, because the macro clock arrived
up to 140 ps after that of the flops and the wires crossed the die. The hold
repair put 3,785 buffers on the write-data pins of the cell-store macros, and
detailed placement could not place them (DPL-0036), because with a 2 um halo
the rows stop at the pin edge of every macro.

The second layout of jx_mid_buf (fcefb63), with registered words and the 4 um halo, met
every figure. Clock tree synthesis placed 1,527 hold buffers, and the detailed
router reached 0 violations in its fourth iteration after 67 minutes, at a
peak of 13.9 GB. The whole flow took 88 minutes. After routing the macro
clocks arrive 244 to 318 ps after the clock input at WC and the flop clocks
298 to 343 ps. TritonCTS builds only one level of tree over the macros, so
their clocks are not balanced. Cluster size and diameter, buffer distance,
routing layers and a 5 um halo were tried on the unit before its words were
registered, and only the 4 um halo was kept, because detailed placement passed
with it and the stock clock tree.

The delivered words of jx_output are written into its banks straight from the
input ports, like the copies of the middle buffer (review R3-12). Its worst WC
setup path ends at such a data pin (section 3.2).

The copy words that jx_mid_buf writes straight into its cell-store macros,
and the delivered words that jx_output writes into its banks, are captured on
macro clocks. Their spread of 74 ps in the jx_mid_buf layout is not covered
by the clock skew margin (architecture section 2.4). The skew between the
clock trees of two units is shown only by a layout of the whole design, which
has not been made.

An earlier layout of jx_ibm (070ffa6, 39,685 cells on a 222 um die) missed
setup by 327.6 ps after clock tree synthesis. Its worst path started at the
``sc_phase`` input (500 ps after the clock) and ran through the bank select
and the SEC-DED decoder of the read word into the corrected-event count. Hold
repair placed 7,065 buffers on 1,546 endpoints. The input buffer now decodes
its bank select and check enables one cycle ahead from its own phase register,
as the middle and output buffers do, and sends one flag per check to jx_ctrl,
which adds them. With the bit-sliced RAM wrapper its present layout holds
52,398 cells, 14,533 of them hold buffers. The worst hold endpoints of its
repair were the data pins of the cell-store macros, which capture on the late
macro clock.


4. Netlist Tests
================

4.1 Netlist
-----------

``make gate`` runs the netlist of the reduced jx_top with the ASAP7 cell
models and the fakeram models of syn/. A flat synthesis of the reduced jx_top
was stopped after 45 minutes, 38 of them in ABC's mapping of about 460,000
generic gates. The hierarchical one (``SYN_HIER=1``) did not finish either,
because its small memories are built from flip-flops (each is below the
4,096-bit limit for a RAM macro). ``make gate-netlist`` therefore synthesizes
each of the 12 units on its own and jx_top with the units as black boxes, and
concatenates the 13 netlists into one hierarchical netlist. The target fails
on a missing unit netlist, on a module set other than the 12 units and jx_top,
and on a RAM model without an instance.

On 03de685 the netlist holds 491,478 standard cells and 476 macros (432
fakeram7_128x64, 8 fakeram7_2048x39 and 36 fakeregfile_128x64), counting every
unit instance, and took 14 minutes with ``SYN_CORES=2`` beside other work.
Each part is kept with its digest (``syn_digest`` of syn/syn.mk), which covers
the sources the part reaches, the defines of the file list, syn/config.mk, the
clock period and the synthesis options. On 03de685 a second run with nothing
changed reused all 13 parts in 7 s and wrote the same netlist, and after a
comment-only change in jx_mid_buf it synthesized jx_mid_buf and jx_top again
in 113 s. The digest does not cover the flow and its tools, so build/gate/syn
must be removed after a flow update.

4.2 Tests
---------

The netlist tests have two parts, listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 14 36 50

   * - Target
     - Run
     - Checks
   * - ``make gate-tb``
     - the 23 top-level tests of ``GATE_TESTS`` whose checks need only the
       ports, ``unicast`` and ``multicast`` among them, in Verilator at 4
       ports
     - cell data, exactly-once delivery within the fanout, per-flow order,
       downstream credits, the port counters read over APB, each cell's
       ingress verdict from the switch model, and no read of a register-file
       address in the cycle it is written (a checker bound to every
       fakeregfile_128x64)
   * - ``make gate-reset``
     - an Icarus testbench that starts from X, holds both resets for 64
       cycles and runs 2,000 cycles after release, after a self-test of the
       macro checkers
     - every control output (``s_axis_tready``, ``m_axis_tvalid``,
       ``m_axis_tlast``, ``m_axis_tuser``, ``xoff``, ``pready``,
       ``pslverr``, ``irq``) known in late reset and in every cycle after
       it, and from late reset on, no read of a register-file address in
       the cycle it is written, no unknown enable at any fakeram7, and no
       unknown write enable or address at an enabled fakeram7

A netlist has no internal signals, so the gate-level build leaves out the
scheduling monitor and the bound SVA checkers, and the harness runs on the
ports alone (``JX_TB_PORT_ONLY``). The decision-by-decision comparison with
the model, the ``reserve_ok``, age-flag and decision-order checks, the corner
case of ``bcast_vs_unicast``, the idle credit check, the XOFF timing check and
the ``EG_CREDIT`` load timing need the monitor and are not run. In the port-only runs the
harness places the ``EG_CREDIT`` load edge itself, so a netlist that loads at
another edge is caught only when credits are in flight. ``make gate-rtl`` runs
the same harness and tests on the reduced RTL, so that a failure can be placed
in the netlist or in the harness. All 23 tests pass it on fcefb63.

Each cell takes its ingress verdict from the switch model in the cycle its
last beat is accepted. Without the monitor the model sees no enqueue report
and no decision, so it runs at port level. A cell then counts as possibly
held in its input buffer until a copy of it leaves an egress port, and a copy
counts toward congestion until 51 cycles after its frame. A copy seen at
egress reached its output buffer in that SC or earlier, and three SCs with the
longest stretch (11 idle cycles) end within 51 cycles, after which no pruning
mask can hold it. No cell is certainly held, so NO_SLOT, a limit above 0 and
pruning are never exact at port level. A verdict that the possible counts
leave to timing is taken as an admission with the whole fanout, except a drop
for LENGTH, TUSER, HEADER or GROUP_ECC, which holds at any slot count. A cell that the
switch drops inside that window is reported missing, so the test fails rather
than passes. Every port-only run prints how many verdicts were left to timing
and the most cells possibly held at one port.

Icarus has no ``bind``, so ``make gate-reset`` copies each RAM model of syn/
into build/gate/ivl with its checker instantiated inside
(dv/gate/gate_ivl_model.awk). The checkers start with the output checks late
in reset. The fakeram7 checker (dv/gate/jx_gate_sram_check.v) holds the rules
that the model itself makes necessary, because its if statements and its array
index hide an unknown enable, write enable or address instead of passing it
on. The rules need X, so they are checked only in this run, which sends no
traffic, and not in ``make gate-tb``, where Verilator has two states. The
register-file rule does not catch an unknown write enable while the read
enable is low. Before the netlist is compiled, the target runs the checkers on
a small case (dv/gate/jx_gate_check_selftest_tb.v) with legal accesses and one
violation of each rule, and fails unless each violation is reported exactly
once and nothing else is reported.

``make gate-fault`` copies the netlist with bit 7 of the egress data inverted
in jx_egress, builds it in the same way and passes only if ``unicast`` fails
on it with a data mismatch, which shows that the harness sees the netlist's
outputs.

4.3 Verilator build
-------------------

The Verilator build of ``make gate-tb`` verilates each unit netlist on its own
as a hierarchical block (``hier_block`` and ``--hierarchical``), so each
per-port unit is built once for its four instances. Verilator's inlining of
the cell instances into their module grows much faster than the cell count.
The figures of ``make gate-profile`` below were recorded in 6fe37dc, when the
largest module was the 63,427 cells of jx_ibm (33,734 since its lists moved
into register files), and have not been measured again.

==============================  ==========  ===============  ==============
``make gate-profile``           Cells       Inline step (s)  Total (s)
==============================  ==========  ===============  ==============
``GATE_UNIT=jx_ctrl``           9,935       1.5              18.7
``GATE_UNIT=jx_ibm``            63,427      125              210
==============================  ==========  ===============  ==============

An earlier build of the whole netlist as one module was still in Verilator
after 55 minutes. The top-level Verilator run verilates the blocks one after
another and stays resident at 3.3 GB meanwhile, and each block's run reads the
whole netlist again (about 1.5 GB at first). The C++ is therefore compiled by
a separate make, two jobs at a time (``GATE_JOBS``), after that run has
exited.

4.4 Results
-----------

The results on the netlist synthesized by ``make gate-netlist`` from the rtl/
of 9dd3f8e are listed in the table below. The netlist has 484,872 standard
cells and 476 macros (432 fakeram7_128x64, 8 fakeram7_2048x39 and 36
fakeregfile_128x64) and took 14 minutes to synthesize with ``SYN_CORES=2``.

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - Target
     - Result
     - Detail
   * - ``make gate-reset``
     - pass
     - each violation of the checker self-test reported once, 27 control
       outputs known in all 2,004 checks after 64 reset cycles, and no macro
       access report (16 minutes with the Icarus compile)
   * - ``make gate-tb``
     - fail
     - 22 of the 23 tests of ``GATE_TESTS`` pass, ``unicast`` in 6,303
       cycles and ``multicast`` in 11,835, ``tput_uniform`` 0.9996 at an
       offered load of 0.9499 and ``tput_two_ports`` 0.9998 at 0.9499 with
       no drop, and ``bcast_skew`` (24 minutes with the build). ``ecc_arrays``
       fails with 201 errors, cells of port 3 taken as dropped for lack of a
       slot and then delivered. ``make gate-rtl GATE_TESTS=ecc_arrays`` on
       the RTL of 3effc1a fails in the same way, so the fault lies in the
       port-only harness and not in the netlist
   * - ``make gate-fault``
     - pass
     - ``unicast`` fails on the faulty netlist, the first error "data differs
       in beat 0" at egress port 0 in cycle 4,915 (10 minutes with the build)

The ``ecc_arrays`` failure came from the harness. Before 61644d3 the model
of the port-only build never took a cell out of its input-buffer count,
because it saw no decision, so the 130th cell at port 3 took an exact NO_SLOT
verdict. The test sends no ``slot_sync`` edge and no lock request, and it
drains the switch between its windows. In the monitor build its verdicts all
agree with the model.

On 61644d3 ``make gate-rtl`` passes 22 of the 23 tests, with no verdict left
to timing and at most 22 cells possibly held at one port (``link_fatal``).
The runs take 39 s, and the build of the reduced RTL took 73 s with two
compile jobs. ``ecc_arrays`` passes its ingress, delivery, ECC and counter
checks with the same ECC counts as the monitor build, and fails one check.
Since 0fd59a8 the flush after its middle-buffer free-list window counts the
copies into middle buffer 2 from the monitor's SC records, which the
port-only build does not have, so it reports 0 of the 256 entries after its
limit of 60,000 cycles. No port or register gives that count, so the test
stays in ``GATE_TESTS`` and fails. ``make gate-tb`` has not been run again on
a new netlist.

The ``reset_ports`` of this run predates its reset-edge probes, which need
the monitor and are left out of the port-only build since 3effc1a. On the
netlist of 03de685 ``make gate-reset`` had reported 72,976 macro access
reports, because three bits of the jx_matcher VOQ counts took their
synchronous reset through logic of the form Q & ~Q, which stays X in Icarus
(doc/design_review.rst, R5-4). On e39a133, df9b241 and fcefb63, ``unicast``
and ``multicast`` of ``make gate-tb`` also passed with ``TB_SEED`` set to 1 to
5, which start the flip-flops and RAMs of the netlist from other random
values.


5. Continuous Integration
=========================

The test command is ``make lint elab test formal coverage mutants``. .ci/run
runs these targets side by side, each with its own log, result and time, then
prints the logs in that order and one line that counts the passed and failed
targets. It installs the Debian package ccache where it is missing.

``make test`` builds the 16-port top level first and starts its runs, longest
first, as soon as the build is done, while the model, unit and 4-port tests
run beside them at a lower priority. Lint, elab, formal and coverage start at
the same time, and the mutant builds start when lint and elab are done. The
16-port build of ``make test`` is the only full-size Verilator build. Every
Verilator build compiles through ccache, so a mutant recompiles only the files
that its line changes. The mutant run takes its baseline (the unmutated design
passing each named test) from the coverage runs, which are the same tests on
the same seeds, and waits for them at its end.

The clean-clone run of 9c312ac (empty HOME) passed all six targets in
1,304 s on the 8-core machine with nothing else running. The run of ff097df,
with 10 more top-level tests and the new checks of every test, passed in
2,154 s, with the layout of jx_group_table on two threads beside it for its
first 8 minutes. The run of 9fb39cc, with 72 top-level tests, passed in
1,077 s, with the layout of jx_ingress on four threads beside it. The run of
37b3212, with 75 top-level tests, the resequencer epoch case and the larger
mid-buffer proof, passed in 1,381 s with nothing else running. The run of
957ec98, with the 20-minute ``stall_two_lossy`` among 76 tests at 4 ports and
the resequencer stall case, passed in 2,404 s, with one 4-port test run
beside it in its first 6 minutes. The run of 537e3c2, with the reserve pick,
77 tests at 4 ports, the three tests of the short-epoch build, the matcher
proof at depth 32 and 36 mutant rows, passed in 2,470 s with nothing else
running. The time of each target is listed in the table below.

==================  ===================  ===========  ===========  ===========  ===========  ===========
Target              9c312ac, idle (s)    ff097df (s)  9fb39cc (s)  37b3212 (s)  957ec98 (s)  537e3c2 (s)
==================  ===================  ===========  ===========  ===========  ===========  ===========
``make lint``       91                   164          95           100          125          87
``make elab``       209                  343          202          215          269          210
``make test``       1,304                2,154        1,077        1,381        2,404        2,470
``make formal``     363                  615          353          566          867          914
``make coverage``   838                  1,457        687          933          1,422        1,505
``make mutants``    1,034                1,564        832          1,060        1,562        1,856
==================  ===================  ===========  ===========  ===========  ===========  ===========
