================================
Jiuhua-XBAR Microarchitecture
================================

Jiuhua-XBAR is built as the two-stage multicast switch of "Achieving 100%
Throughput in a Two-Stage Multicast Switch" (section II.B), extended with two
classes, overload control, order restoration, ECC and exact slot timing. The
first stage is a copy crossbar. Every scheduling cycle (SC) the copy selector
picks at most one cell per input, largest fanout cardinal number (FCN) first,
and the allocator writes the copies of the picked cells into consecutive
middle buffers. The second stage is a combined input-output queued crossbar.
Every SC the matcher computes a maximal match between middle buffers and
outputs, and the delivery crossbar moves one copy per matched pair into the
output buffer, where the resequencer restores the order of each input.

The ports and registers are specified in the Jiuhua-XBAR Interface
Specification. Section numbers of that document are written as "interface
section N" below.


1. Overview
===========

1.1 Block diagram
-----------------

The data path and the main control paths are shown below. Double lines carry
cell words, and single lines carry control.

::

               +---------+    +--------+    +-----------+    +--------+    +-------------+    +--------+
   s_axis ---->| ingress |===>| input  |===>| allocator |===>| middle |===>| output      |===>| egress |---> m_axis
               |   x16   |    | buffer |    | and copy  |    | buffer |    | resequencer |    |  x16   |
               +---------+    |  x16   |    | crossbar  |    |  x16   |    | and buffer  |    +--------+
                 |     ^      +--------+    +-----------+    +--------+    |  x16        |        ^
          lookup |     | mask   |    ^            ^            ^   ^       +-------------+        |
                 v     |        |    |            |            |   |   bc_*  |         |     credit_return
            +-------+  +------+ |    | dec_*      | dec_*      |   +---------+         | cr_*
            | group |  | cong | |    |            |            | reserve_ok,           |
            | table |  +------+ |    |            |            | gnt_*                 |
            +-------+     ^     v    |            |            v                       v
                          |   +--------------------------+   +-------------------------------+
                          |   | copy selector            |<--| matcher                       |
                          |   +--------------------------+   +-------------------------------+
                          |                                     mb_release        |
                          +---------------------- out_* --------------------------+

The input buffers report every enqueue and every aged queue head to the copy
selector, whose decision dequeues the cells and drives the allocator. The
congestion monitor counts copies admitted at ingress and copies delivered by
the matcher, and masks congested outputs at admission.

1.2 Units
---------

The units are listed in the table below. Every cell store and table over
4,096 bits, except the flop arrays of section 15, is a single-port RAM behind
the ``jx_sp_ram`` wrapper, and every list array is a two-port register file
behind ``jx_tp_ram``. Every cell store holds 128 cells in four banks of 128 x 576 bits, one
bank per 512-bit word of the cell.

=====================  =====  ==================  ====================================================================
Unit                   Count  Module              Job
=====================  =====  ==================  ====================================================================
ingress port           16     ``jx_ingress``      AXI sink, header check, class and fanout, admission, XOFF
group table            1      ``jx_group_table``  4,096 fanout bitmaps, lookups for all ports, shadow and commit
congestion monitor     1      ``jx_cong``         admitted copies per (output, class), dynamic threshold
input buffer manager   16     ``jx_ibm``          cell store, free list, 32 linked queues, head age stamps
copy selector          1      ``jx_copy_sel``     one copy decision per SC
allocator              1      ``jx_alloc``        buffer mapping, sequence stamps, 16 x 16 replicating crossbar
middle buffer          16     ``jx_mid_buf``      cell store, 32 VOQs, one write and one read per SC, head flags
matcher                1      ``jx_matcher``      maximal match per SC, class priority, output-buffer credits
output                 16     ``jx_output``       delivery leg, resequencer, output buffer, loss timer
egress port            16     ``jx_egress``       class scheduling, downstream credits, AXI source
slot timer             1      ``jx_slot_timer``   slot and SC grid, slot-sync lock and realignment
control                1      ``jx_ctrl``         APB slave, clock crossing, registers, counters, ECC log, interrupt
=====================  =====  ==================  ====================================================================

The leaf modules are the RAM wrappers (``jx_sp_ram``, ``jx_tp_ram``), the
SEC-DED encoder and decoder (``jx_secded_enc``, ``jx_secded_dec``), the
576-bit word encoder and decoder (``jx_word_enc``, ``jx_word_dec``), the flop
FIFO (``jx_fifo``), the bit synchronizer (``jx_sync_bit``), the reset
synchronizer (``jx_reset_sync``) and the unit phase register
(``jx_sc_grid``). A RAM read returns its data in the cycle after the read and
holds it until the next read.

``jx_tp_ram`` has one read port and one write port with their own addresses
on the core clock. It holds the list arrays of the input, middle and output
buffers (descriptors, second copies, links and free lists), so those arrays
are register files rather than flops. With ``JX_ASAP7_MACROS`` it maps to
``fakeregfile_128x64`` macros side by side in width, and elsewhere it is a
behavioural array. A read of the address that is written in the same cycle
returns an undefined word. No user issues such a read, and the bound checker
``jx_tp_ram_sva`` asserts it. A user that needs the word being written takes
it from its own write data.


2. Timing
=========

2.1 Grid
--------

One slot is 12 cycles and holds two SCs of 6 cycles. The grid seen by every
unit has ``sc_start`` in the first cycle of every SC and ``sc_phase`` (0 to 5)
in every cycle. The slot timer computes it a cycle ahead and every unit loads
it into a phase register of its own (section 2.4). ``sc_second`` is 1 in the second SC of a slot, ``slot_start`` is
``sc_start`` of the first SC, and ``sc_count`` counts SCs and wraps. A stretched
SC (interface section 7.3) adds idle cycles after phase 5 with ``sc_phase`` =
6, in which no unit does phase work. No unit assumes that the next
``sc_start`` comes exactly 6 cycles after the last one.

A value "updated at ``sc_start`` and held for SC k" is a register that takes
its new value on the clock edge that begins SC k, so it is valid in the cycle
where ``sc_start`` is 1, and keeps it to the end of SC k.

2.2 Cell path
-------------

The table below follows one decision ``D_n``, made in SC ``n``, through the
switch. The match that moves its copies is ``M_g`` with ``g = n + 3``.

=======  =========================================================================================================
SC       Work
=======  =========================================================================================================
n        The copy selector computes ``D_n``.
n+1      ``dec_*`` holds ``D_n``. Each selected input buffer dequeues that queue head and presents its pruned fanout
         on ``head_fanout`` in phases 2 to 5. The allocator maps copies to buffers and stamps sequence numbers.
n+2      ``cp_*`` and ``alloc_unused`` hold the copies. Input buffer ``i`` reads word ``b`` of the cell from bank
         ``b`` in phase ``b-1`` (bank 0 in phase 5 of SC n+1), corrects it in phase ``b`` and presents it from a
         register in phase ``b+1``. The allocator registers the crossbar, so word ``b`` reaches middle buffer ``m``
         in phase ``b+2``, where it is written into bank ``b``. The copy is linked into its VOQ by the end of the
         SC.
g        The matcher computes ``M_g``, counting the copies that ``cp_*`` held in SC ``g-1``.
g+1      ``gnt_*`` and ``out_*`` hold ``M_g``. A granted middle buffer reads word ``b`` of its VOQ head from bank
         ``b`` in phase ``b``, corrects and registers it in phase ``b+1`` and drives ``dl_word`` in phase ``b+2``,
         with ``dl_valid`` and the descriptor in phases 1 to 5. The output writes word ``b`` into its bank ``b`` in
         the phase it arrives and files the copy at the end of the SC.
g+2      ``eg_avail`` shows released cells from phase 0. The egress requests one cell with ``ob_req`` in phase 5.
g+3      The output reads word ``b`` of that cell in phase ``b``, corrects and registers it in phase ``b+1`` and
         presents it in phase ``b+2``. The egress sends beats ``2b`` and ``2b+1``, the first beat as early as
         phase 3.
=======  =========================================================================================================

Every stage has a fixed latency, so the latency of an uncontended unicast
cell is constant. The budget from the start of SC ``n`` to the first egress
beat is listed in the table below.

====================================  ======
Stage                                 Cycles
====================================  ======
decision, SC n                        6
allocation, SC n+1                    6
copy, SC n+2                          6
match, SC n+3                         6
delivery, SC n+4                      6
release and egress request, SC n+5    6
read to first beat, SC n+6            3
total (specified limit 48)            39
====================================  ======

The copies of an uncontended broadcast cell sit in 16 different middle
buffers for 16 different outputs, so one match grants them all and every copy
starts egress in the same cycle.

2.3 Bank phases
---------------

Every cell store is built from single-port banks, and the phases in the table
below keep every bank to one access per cycle. Each store asserts that no
bank sees two accesses in one cycle. Each store corrects a word in the cycle
after its read and drives it from a register in the cycle after that, in the
phase given in the last column.

==============  ==============================  ===================  ===================
Store           Write of word b                 Read of word b       Corrected word out
==============  ==============================  ===================  ===================
input buffer    free cycles of bank b, through  phase b-1 (copy      phase b+1
                a small skid per bank           path)
middle buffer   phase b+2                       phase b              phase b+2
output buffer   phase b+2                       phase b              phase b+2
==============  ==============================  ===================  ===================

2.4 Port budgets
----------------

Every unit is synthesized and timed on its own against a 1,667 ps clock
(600 MHz), so each connection between two units is split into a budget for
the driver and a budget for the receiver. The two budgets of a connection add
up to the clock period less a wire margin of 100 ps, which covers the wire
and the small gathering logic in ``jx_top`` between the units.

A unit output must be valid within its driver budget after the clock edge.
It is therefore driven by a flop or a RAM macro output with at most that much
logic behind it, and no output may be reached from an input through logic
alone. A value that depends on an input is registered first or computed a
cycle earlier from registered state. The budgets of the two port groups are
listed in the table below, in ps. The APB ports of ``jx_ctrl`` are pins of the
switch, timed against the 3,600 ps period of ``pclk`` with 1,080 ps left
outside the switch on each side, so they have no wire margin of their own.
The synchronized APB reset ``prst`` is timed with them.

=====================  ======  ============  ===========  ===========  ==============
Port group             Driver  Output delay  Wire margin  Input delay  Receiver logic
=====================  ======  ============  ===========  ===========  ==============
core                   400     1,267         100          500          1,167
APB                    2,520   1,080         none         1,080        2,520
=====================  ======  ============  ===========  ===========  ==============

The timing grid never reaches a select through logic from a unit input. In
the first layout of the input buffer manager, the path from the ``sc_phase``
input through the bank select of the read word and the SEC-DED decoder into a
counter missed setup by 327.6 ps after clock tree synthesis. Every unit
therefore decodes its phase selects, the bank selects of its cell stores and
the enables of its word checks from a phase register of its own
(``jx_sc_grid``), loaded from ``sc_phase_next`` and ``sc_second_next``, the
grid of the next cycle (section 13). The register gives ``sc_phase``,
``sc_start``, ``sc_second`` and ``slot_start`` from flops, equal in every
cycle to the grid at the slot timer outputs. The ECC check results leave
each unit as one flag per check and are added in ``jx_ctrl`` (section 14), so
no count sits behind a decoder.

Other inputs still reach a register, a RAM port or a counter through logic in
the cycle they arrive. Most of them must act in that cycle, because a register
would add a cycle that the interface or the pipeline does not have. The rest
pass only a gate, a select, a compare or a short add, which fits the receiver
budget. These paths are timed against the receiver budget by ``make synth``
and are listed in the table below.

===============  ====================================  ========================================  ===================================================
Unit             Input                                 Drives                                    Reason
===============  ====================================  ========================================  ===================================================
jx_ingress       ``s_axis_tvalid``, ``init_busy``      beat FIFO count, ``ready_reg``            ready falls in the cycle after the beat that fills
                                                                                                 the FIFO
jx_ingress       ``m_ibw_ready``, ``m_lookup_ready``,  beat pop, word stages, lookup and         one-cycle handshakes with the input buffer and the
                 ``s_lookup_rsp_valid``,               response FIFOs, free-slot take            group table
                 ``ib_free_valid``, ``cfg_enable``
jx_ingress       ``ib_free_cell``, ``cfg_class_map``,  cell and class of the first beat, XOFF    a 2:1 or 8:1 select, or an 8-bit compare with the
                 ``cfg_xoff_on``, ``cfg_xoff_off``     flags                                     registered count
jx_ingress       ``ib_count``, ``cong_mask``,          admission verdict, enqueue, release and   a 9-bit add, two compares and the test of the
                 ``cfg_port_limit``,                   event registers                           pruned fanout
                 ``cfg_class_limit``
jx_group_table   ``lk_valid``                          round-robin picks, ``grant_reg``          a request is granted in the next cycle, and
                                                                                                 ``lk_ready`` leaves from a flop
jx_group_table   ``lk_group``, ``sw_group``            RAM address of the picked request         the lookup grant is registered, the group is not
jx_group_table   ``sw_req``, ``sw_write``,             access state, RAM enables and write       a software access takes its RAM port in the cycle
                 ``sw_active``, ``sw_wdata``,          word, copy reads, commit request          of its request, through the SEC-DED encoder
                 ``sw_commit``
jx_group_table   ``inj_arm``, ``inj_pattern``          armed flag, shadow write word             one gate
jx_cong          ``dlv_valid``, ``dlv_class``          delivery decrements                       one AND per (output, class)
jx_cong          ``cfg_shift``                         congestion threshold                      a clamp, a shift of up to three places and a
                                                                                                 compare
jx_ibm           ``dec_valid``, ``dec_queue``          descriptor and link read in phase 0       the head is unlinked in the SC after its decision
jx_ibm           free take, release, ``ibw`` words     free ring, skid FIFO counts               one-cycle handshakes with the ingress and output
jx_ibm           ``sc_count``, ``cfg_age_limit``       head age flags                            a 16-bit subtract and compare per queue, 32 at 16
                                                                                                 ports
jx_ibm           ``enq_fcn``                           queue number of the enqueue               a decrement of the FCN
jx_ibm           ``inj_arm``, ``inj_pattern``          armed flags, RAM write words              one gate
jx_copy_sel      ``enq_*``, ``mb_release``,            queue and buffer counts                   decision k+1 sees the state that decision k left
                 ``alloc_unused``
jx_copy_sel      ``queue_aged``                        age candidate in phase 0                  the flags are exact in the first cycle of the SC,
                                                                                                 where the candidate is picked
jx_alloc         ``dec_ptr``, ``dec_avail``            rotation and first prefix levels in       the allocation fills all six phases of SC n+1
                                                       phase 0
jx_alloc         ``dec_ptr``, ``dec_avail``,           rank and reserved mask in phase 2         a 16:1 select and a compare
                 ``dec_total``
jx_alloc         ``head_fanout``                       fanout prefix counts in phase 2           a prefix count over the fanout of each input
jx_alloc         ``dec_valid``, ``dec_offset``,        owner and copy number per buffer in       an add, two compares and a subtract per buffer
                 ``dec_queue``                         phase 3                                   and input
jx_alloc         ``dec_queue``                         sequence counter enables, class and       the copies are stamped in the SC of the decision
                                                       number of each copy
jx_alloc         ``ib_word``, ``ib_word_valid``,       16:1 copy crossbar into ``cp_word*``      a register ahead of it would move the
                 ``ib_word_poison``                                                              middle-buffer write past phase b+2 (section 2.3)
jx_mid_buf       ``gnt_*`` of the match                cell-store address, head descriptor and   one read per SC, in the SC of the grant
                                                       last-cell flag in phase 0
jx_mid_buf       ``cp_valid``, ``cp_voq``              link write in phase 5, free list,         one write per SC, in the SC of the copy
                                                       occupancy
jx_mid_buf       ``order_count``, ``cp_voq``           stamp register in phase 3                 a 32:1 select by the VOQ of the copy
jx_mid_buf       ``cp_input``, ``cp_seq``,             entry check bits, head fields,            each word is written in the phase it arrives, and
                 ``cp_word*``                          cell-store write word                     the entry in phase 5 with the poison of word 3,
                                                                                                 which arrives in that phase
jx_mid_buf       ``bc_*`` of every output              in-order, behind and ahead flags, head    a head found ahead shows on ``head_ahead``, and
                                                       report registers                          every head on the report ports, in the next cycle
                                                                                                 (section 8.2)
jx_mid_buf       ``inj_arm``, ``inj_pattern``          armed flags, RAM write words              one gate
jx_matcher       ``reserve_ok``, ``cfg_class_limit``,  requests, first-pass class, shared-slot   requests take ``reserve_ok`` and ``head_aged`` of
                 ``head_aged``                         flags and reserve pick at ``sc_start``    phase 0 of SC g (sections 9.1 and 9.2)
jx_matcher       ``cr_valid``, ``cr_class``            credit counts                             a return refills its slot in the next match
jx_output        ``in_valid``, ``in_class``            slot allocation, sorting and filing,      a delivery is filed in the SC it arrives
                                                       held and lost counts, loss timers
jx_output        ``in_src``, ``mb_dl_*``               16:1 delivery leg into the bank write     each word is written into its bank in the phase
                                                       word, descriptor and kill registers       it arrives (section 2.3)
jx_output        ``head_ahead``, ``head_known``,       report and drain flags, search            an answer is taken in the cycle it arrives, and
                 ``head_stamp``, ``head_age``          registers                                 its heads are reduced to the candidates of the
                                                                                                 search stage in that cycle (section 10.3)
jx_output        ``mb_cp_valid``, ``mb_cp_class``      write flags at ``sc_start``               the occupancy and class counts take them in
                                                                                                 phase 1
jx_output        ``eg_req``, ``eg_req_class``          class-queue pop, link read, read slot     the request of phase 5 is read from phase 0 of the
                                                                                                 next SC (section 2.2)
jx_output        ``cfg_loss_timeout``                  timer limit                               a 16-bit compare and decrement
jx_output        ``inj_arm``, ``inj_pattern``          armed flags, RAM write words              one gate
jx_egress        ``m_axis_tready``, ``credit_return``  beat and credit counts                    AXI handshake, and interface section 5.3
jx_egress        ``ob_word_valid``, ``ob_word``,       first beat into the AXI output            the first beat is loaded in the cycle its word
                 ``ob_word_bad``                       register, word flags and pointers         arrives (section 11)
jx_egress        ``ob_avail``, ``cfg_weight``          class pick into ``ob_req``, low-class     the pick in phase 4 uses ``eg_avail`` of phase 4
                                                       tokens                                    and the tokens of phase 5 (section 11)
jx_egress        ``cfg_credit_load``,                  credit check of the first beat            the count loads in the second cycle after the
                 ``cfg_credit_value``                                                            write executes (interface section 5.3)
jx_slot_timer    ``cfg_lock_req``,                     lock, realignment and stretch state       an edge seen with the lock request is the next
                 ``cfg_auto_realign``,                                                           edge at the outputs (interface section 7.1)
                 ``cfg_realign_count``
jx_ctrl          ``gt_ack``, ``gt_err``, ``gt_rdata``  access state, response word               the response is loaded with the rise of the
                                                                                                 acknowledge (section 13)
jx_ctrl          ``gt_commit_busy``,                   commit refusal and pulse, status reads    an access sees the state of its execute cycle
                 ``gt_init_busy``, ``xoff``,
                 ``slot_locked``
===============  ====================================  ========================================  ===================================================

Every unit output is driven by a flop, the corrected cell words of the input,
middle and output buffers (``rd_word*``, ``dl_word*`` and ``eg_word*``)
included. Each buffer reads a word from a RAM macro, corrects it in the next
cycle and registers it, and drives it one cycle later. The decoder takes most
of a cycle, and in the first layout of the middle buffer (``make pnr
PNR_UNITS=jx_mid_buf``) the clock of the cell-store macros arrived up to
140 ps later than that of the flops after clock tree synthesis, so a word driven straight
from the decoder cannot meet a budget that also leaves the receiver time to
write it into its own bank.

The AXI valid and ready outputs of the ports (``m_axis_tvalid`` and
``s_axis_tready``) are gated with the unit reset in the ingress and egress
ports, and again in ``jx_top`` with the output of the core reset synchronizer
(section 2.5), because the core reset asserts asynchronously and interface
section 12 requires both to be 0 while it is asserted. ``s_axis_tvalid`` into
every ingress port and ``m_axis_tready`` into every egress port are gated with
the same term, because the units still take the first ``clk`` edge after
``rst_n`` falls, and a port must not take or count a beat at that edge. The
flops behind the gates are cleared before the reset is released, so the path
from the reset to these outputs is not timed. Every other path from an input
or to an output is timed with the budgets above.

The minimum delays protect the hold side of each connection. A receiving
unit assumes that its inputs hold for the hold budget after its own clock
arrives, and a driving unit holds its outputs for the hold budget plus a
clock skew margin after its own clock arrives. The clock of the receiving
unit can therefore arrive up to the margin later than that of the driving
unit. Both delays are taken from the clock arrival at one flop of the unit
(``-reference_pin`` in ``syn/constraints.sdc``), so the spread of the clock
tree inside each unit is timed by the layout of that unit. The minimum delays
of the core ports are listed in the table below, in ps.

==========  ===========  =================  ====================  ===================
Port group  Hold budget  Clock skew margin  Minimum output delay  Minimum input delay
==========  ===========  =================  ====================  ===================
core        40           50                 -90                   40
==========  ===========  =================  ====================  ===================

The margin is the spread of the flop clocks in the routed layout of the
reduced ``jx_mid_buf`` (298 to 343 ps after the clock input at WC, 45 ps),
rounded up. It applies to a port that is launched from a flop and captured by
a flop. Every unit output is launched from a flop, but the copy words of
``jx_mid_buf`` (``cp_word``) and the delivered words of ``jx_output``
(``mb_dl_word``) are written straight into RAM macros, whose clocks arrive 244
to 318 ps after the clock input (a spread of 74 ps), and the margin does not
cover them. It does not cover a skew between two units larger than the spread
inside one unit either, because only a layout of the whole design can show
that skew. The margin applies where the clocks are propagated, in every
stage of ``make pnr``. The unit runs of ``make synth`` time ideal clocks, with
no skew between units, so they check the minimum output delay of the hold
budget alone. The core ports of ``jx_top`` face other chips or blocks, and
``make synth-top`` assumes the hold budget at its core inputs and the hold
budget plus the margin at its core outputs.

``make synth`` checks the rule at the slow corner. It writes every output
that misses its output delay, and every output that an input reaches through
logic alone, to ``build/syn/<unit>_<size>_budget.txt``, and it fails when
that list is not empty or the worst setup slack is negative.

2.5 Core reset
--------------

``rst_n`` enters ``jx_top`` through the three-flop synchronizer
``jx_reset_sync``, which sets its flops as soon as ``rst_n`` falls and
releases on ``clk``. Its output drives the data inputs of the unit reset
stage, one flop per unit instance (87 at 16 ports, 27 at 4 ports), and each
stage flop drives the ``rst`` input of its own unit. The release from the
synchronizer therefore has a full cycle to reach the stage, and each unit
sees ``rst`` as an ordinary core input from one flop, within the 500 ps
input budget of section 2.4. The distribution of ``rst`` inside a unit is
timed by the layout of that unit. The stage flops are kept in synthesis, so
that they are not merged into one.

Every unit enters and leaves reset one cycle after the synchronizer, and all
units do so in the same cycle. The gates of ``m_axis_tvalid`` and
``s_axis_tready`` in ``jx_top`` stay on the synchronizer output, so both
outputs fall as soon as ``rst_n`` falls. The gates open one cycle before the
units leave reset, while the flops behind them are still cleared, so the
release never changes these outputs. The edges of a core reset are listed in
the table below, counted as ``clk`` edges at which ``rst_n`` is 0 for the
assertion and at which it is 1 again for the release.

================================  ===================================
Event                             ``clk`` edge
================================  ===================================
valid and ready gated to 0        none, when ``rst_n`` falls
first edge that resets the units  second edge at which ``rst_n`` is 0
synchronizer output falls         third edge at which ``rst_n`` is 1
last edge that resets the units   fourth edge at which ``rst_n`` is 1
================================  ===================================

The cycle after the last edge that resets the units is the first cycle of
SC 0 (section 13), so the units take their first step at the fifth edge at
which ``rst_n`` is 1.

``make synth-top`` times the release from the synchronizer to the stage flops
with a full cycle and from each stage flop to the ``rst`` input of its unit
against the input budget.


3. Unit Boundaries
==================

The signals between the units are listed below in the groups of ``jx_top``.
Widths use ``P`` = ``NUM_PORTS``, ``NQ`` = 2P, ``PW`` = log2(P), ``FW`` =
``QW`` = log2(P) + 1, ``SW`` = 12, ``CW`` = 7 and ``WW`` = 576. A per-port bus
of element width ``W`` is written ``P x W``. A queue index is
``{class, fcn-1}``, and a class-indexed vector of outputs uses bit
``class*P + output``.

3.1 Timing grid
---------------

The slot timer drives the signals in the table below. The group table,
congestion monitor, input buffers, copy selector, allocator, matcher, middle
buffers, outputs and egress ports take ``sc_phase_next`` and
``sc_second_next`` and rebuild ``sc_start``, ``sc_phase``, ``sc_second`` and
``slot_start`` in their own phase registers (section 2.4), so those names keep
their meaning inside the units. The visible grid is kept at the top level for
the testbench monitor.

=======================  =====  ===============  ========================================================
Signal                   Width  To               Meaning
=======================  =====  ===============  ========================================================
``sc_phase_next``        3      grid units       ``sc_phase`` of the next cycle
``sc_second_next``       1      grid units       ``sc_second`` of the next cycle
``sc_start``             1      monitor only     first cycle of an SC
``sc_phase``             3      monitor only     0 to 5, 6 in the idle cycles of a stretch
``sc_second``            1      monitor only     second SC of a slot
``slot_start``           1      monitor only     ``sc_start`` of the first SC of a slot
``sc_count``             16     input buffers    SC count, wraps
``slot_locked``          1      control          slot grid locked
``slot_evt_misaligned``  1      control          one-cycle pulse per misaligned edge
``slot_evt_stretch``     1      control          one-cycle pulse in the first idle cycle of a stretch
=======================  =====  ===============  ========================================================

3.2 Configuration
-----------------

The control unit drives the configuration signals in the table below from
its registers. Pulses are one ``clk`` cycle long.

=========================  =======  ==============  ==========================================
Signal                     Width    To              Register field
=========================  =======  ==============  ==========================================
``cfg_port_enable``        P        ingress         ``PORT_CFG.enable``
``cfg_class_map``          P x 8    ingress         ``PORT_CFG.class_map``
``cfg_port_limit``         P x 8    ingress         ``PORT_LIMIT.port``
``cfg_class_limit``        P x 16   ingress         ``PORT_LIMIT`` {low, high}
``cfg_xoff_on``            P x 16   ingress         ``XOFF_THRESH`` {low_on, high_on}
``cfg_xoff_off``           P x 16   ingress         ``XOFF_THRESH`` {low_off, high_off}
``cfg_eg_weight``          P x 8    egress          ``EG_WEIGHT``
``cfg_credit_load``        P        egress          pulse on a write of ``EG_CREDIT``
``cfg_credit_value``       P x 16   egress          ``EG_CREDIT`` {low, high}
``cfg_age_enable``         1        copy selector   ``CTRL.age_enable``
``cfg_age_limit``          12       input buffers   ``AGE.age_limit``
``cfg_hold_limit``         12       copy selector   ``AGE.hold_limit``
``cfg_cong_shift``         3        congestion      ``CTRL.cong_shift``
``cfg_out_class_limit``    14       matcher         ``OUT_LIMIT`` {low, high}, 7 bits each
``cfg_loss_timeout``       16       outputs         ``LOSS_TIMEOUT``
``cfg_lock_req``           1        slot timer      pulse on a write of ``SLOT_CTRL.lock_req``
``cfg_auto_realign``       1        slot timer      ``SLOT_CTRL.auto_realign``
``cfg_realign_count``      4        slot timer      ``SLOT_CTRL.realign_count``
=========================  =======  ==============  ==========================================

3.3 Group table
---------------

The group-table signals are listed in the table below. Lookups use a
valid-ready handshake per port. A software request is held until its
one-cycle acknowledge.

=====================  ===========  ================  ===============================================================
Signal                 Width        From, to          Meaning
=====================  ===========  ================  ===============================================================
``lk_valid``           P            ingress, table    lookup request
``lk_ready``           P            table, ingress    lookup accepted
``lk_group``           P x 12       ingress, table    group number
``lk_rsp_valid``       P            table, ingress    response valid
``lk_rsp_fanout``      P x P        table, ingress    corrected bitmap
``lk_rsp_uncorr``      P            table, ingress    entry uncorrectable
``gt_req``             1            control, table    software request, held until ``gt_ack``
``gt_write``           1            control, table    1 = write the shadow bank
``gt_active``          1            control, table    read the active bank instead of the shadow
``gt_group``           12           control, table    group number
``gt_wdata``           P            control, table    bitmap to write
``gt_ack``             1            table, control    request done, one cycle
``gt_err``             1            table, control    request refused
``gt_rdata``           P            table, control    bitmap read, valid with ``gt_ack``
``gt_commit``          1            control, table    commit pulse
``gt_commit_busy``     1            table, control    commit copy in progress
``gt_init_busy``       1            table, all ports  initialization after reset in progress
``gt_corr_hit``        3            table, control    corrected error, one flag per lookup and the software read
``gt_uncorr_hit``      3            table, control    uncorrectable error, one flag per lookup and the software read
=====================  ===========  ================  ===============================================================

3.4 Ingress to input buffer
---------------------------

The signals between an ingress port and the input buffer of its port are
listed in the table below, together with the congestion mask.

=====================  ===========  ==================  ==========================================================
Signal                 Width        From, to            Meaning
=====================  ===========  ==================  ==========================================================
``ib_free_valid``      P x 1        buffer, ingress     a free cell slot is offered
``ib_free_cell``       P x CW       buffer, ingress     offered slot
``ib_free_take``       P x 1        ingress, buffer     slot taken, registered after the first beat of a cell
``ibw_valid``          P x 1        ingress, buffer     word write request
``ibw_ready``          P x 1        buffer, ingress     word write accepted
``ibw_cell``           P x CW       ingress, buffer     cell slot
``ibw_word``           P x 2        ingress, buffer     word index, two AXI beats per word
``ibw_data``           P x WW       ingress, buffer     encoded word
``ib_enq_valid``       P x 1        ingress, buffer     admit the cell, one-cycle pulse
``ib_enq_cell``        P x CW       ingress, buffer     cell slot
``ib_enq_class``       P x 1        ingress, buffer     class
``ib_enq_fcn``         P x FW       ingress, buffer     FCN of the unpruned fanout
``ib_enq_fanout``      P x P        ingress, buffer     pruned fanout (also to congestion)
``ib_rel_valid``       P x 1        ingress, buffer     free the slot of a dropped cell
``ib_rel_cell``        P x CW       ingress, buffer     slot to free
``ib_count``           P x 16       buffer, ingress     stored cells {low, high}, 8 bits each
``cong_mask``          NQ           congestion, all     (output, class) pairs to prune
=====================  ===========  ==================  ==========================================================

3.5 Input buffer to selector and allocator
------------------------------------------

The input buffers report to the copy selector and feed the allocator through
the signals in the table below.

=====================  ===========  ==================  ==========================================================
Signal                 Width        From, to            Meaning
=====================  ===========  ==================  ==========================================================
``sel_enq_valid``      P x 1        buffer, selector    one enqueue, reported exactly once
``sel_enq_queue``      P x QW       buffer, selector    queue of that enqueue
``queue_aged``         P x NQ       buffer, selector    queue head has waited ``age_limit`` SCs
``head_fanout``        P x P        buffer, allocator   pruned fanout of the dequeued head, phases 2 to 5
``ib_rd_valid``        P x 1        buffer, allocator   word of the dequeued cell, phase b+1
``ib_rd_word``         P x WW       buffer, allocator   corrected word
``ib_rd_poison``       P x 1        buffer, allocator   word had an uncorrectable error
=====================  ===========  ==================  ==========================================================

3.6 Copy decision
-----------------

The copy selector drives the decision signals in the table below, updated at
``sc_start`` of SC n+1 and held for that SC.

=====================  ===========  ==================  ==========================================================
Signal                 Width        From, to            Meaning
=====================  ===========  ==================  ==========================================================
``dec_valid``          P            selector, buffers   input selected (dequeue at the input buffer)
``dec_queue``          P x QW       selector, buffers   queue selected at that input
``dec_offset``         P x FW       selector, alloc     FCN sum of the cells selected before this input
``dec_ptr``            PW           selector, alloc     allocation pointer used by the decision
``dec_avail``          P            selector, alloc     available middle buffers
``dec_total``          FW           selector, alloc     reserved middle buffers, sum of selected FCNs
``sel_evt_hold``       1            selector, control   age hold event
``alloc_unused``       P            alloc, selector     reserved buffers left without a copy, held in SC n+2
=====================  ===========  ==================  ==========================================================

3.7 Copies into the middle buffers
----------------------------------

The allocator drives one copy per middle buffer through the signals in the
table below. The descriptor fields change on the clock edge that ends phase 5
of SC n+1 and are held through SC n+2. When SC n+1 is stretched they already
hold the new copies in its idle cycles, where no unit samples them.

=====================  ===========  ==================  ==========================================================
Signal                 Width        From, to            Meaning
=====================  ===========  ==================  ==========================================================
``cp_valid``           P            alloc, MB, matcher  a copy for this middle buffer
``cp_output``          P x PW       alloc, MB, matcher  its output
``cp_class``           P            alloc, MB, matcher  its class
``cp_input``           P x PW       alloc, MB           its input
``cp_seq``             P x SW       alloc, MB           its sequence number
``cp_word_valid``      P            alloc, MB           word b in phase b+2
``cp_word``            P x WW       alloc, MB           encoded word
``cp_word_poison``     P            alloc, MB           the cell was poisoned at the input buffer read
=====================  ===========  ==================  ==========================================================

``jx_top`` also decodes ``cp_valid`` and ``cp_output`` into ``mb_cp_valid`` of
each output, one bit per middle buffer, which the output samples at
``sc_start`` with ``cp_class`` to count the copies written for it and its
class SCs (sections 8.2 and 10.3).

3.8 Match
---------

The matcher drives the match through the signals in the table below, straight
from its result registers. They change on the clock edge that ends phase 5
of SC g and hold ``M_g`` through phases 0 to 5 of SC g+1. When SC g is
stretched they already hold ``M_g`` in its idle cycles. The middle buffers,
the copy selector and the congestion monitor sample them at ``sc_start`` only.

=====================  ===========  ==================  ==========================================================
Signal                 Width        From, to            Meaning
=====================  ===========  ==================  ==========================================================
``gnt_valid``          P            matcher, MB, sel    middle buffer granted (also ``mb_release`` of the selector)
``gnt_output``         P x PW       matcher, MB         granted output
``gnt_class``          P            matcher, MB         granted class
``out_valid``          P            matcher, out, cong  output receives a copy
``out_src``            P x PW       matcher, outputs    source middle buffer
``out_class``          P            matcher, out, cong  class of the copy
=====================  ===========  ==================  ==========================================================

3.9 Delivery
------------

Every middle buffer drives the delivery signals in the table below to every
output, and the output named by ``out_src`` takes them.

=====================  ===========  ==================  ==========================================================
Signal                 Width        From, to            Meaning
=====================  ===========  ==================  ==========================================================
``dl_valid``           P            MB, outputs         descriptor valid, phases 1 to 5
``dl_input``           P x PW       MB, outputs         input of the copy
``dl_class``           P            MB, outputs         class of the copy
``dl_seq``             P x SW       MB, outputs         sequence number, don't care when ``dl_anon``
``dl_anon``            P            MB, outputs         descriptor uncorrectable
``dl_word_valid``      P            MB, outputs         word b in phase b+2
``dl_word``            P x WW       MB, outputs         corrected word
``dl_word_kill``       P            MB, outputs         word uncorrectable or cell poisoned
=====================  ===========  ==================  ==========================================================

3.10 Ordering and credits
-------------------------

The signals of the in-order check, the head report, the write order and the
credit loop are listed in the table below. Each output takes its column of
``head_ahead``, ``head_known``, ``head_stamp`` and ``head_age``, one field per
middle buffer. Beside ``head_ahead`` the answer carries 25 bits per buffer and
output (1 + 20 + 4). Every middle buffer takes the class counts and ticks of
all outputs. ``order_count`` and ``order_tick`` are driven from flops in
``jx_output_loss`` and registered in ``jx_mid_buf``, the count after the
select listed in section 2.4.

=====================  ===========  ==================  ==========================================================
Signal                 Width        From, to            Meaning
=====================  ===========  ==================  ==========================================================
``bc_valid``           P            outputs, MB         broadcast valid, every cycle
``bc_input``           P x PW       outputs, MB         input of the broadcast pair
``bc_class``           P            outputs, MB         class of the broadcast pair
``bc_expected``        P x SW       outputs, MB         expected number of that pair
``reserve_ok``         P x NQ       MB, matcher         VOQ head may use the reserved slot
``head_ahead``         P x P        MB, outputs         VOQ head of the last broadcast pair is ahead, registered,
                                                        bit ``m * P + o``
``head_known``         P x P        MB, outputs         that VOQ has a head whose descriptor is not uncorrectable,
                                                        registered, bit ``m * P + o``
``head_stamp``         P x P x 20   MB, outputs         write stamp of that head
``head_age``           P x P x 4    MB, outputs         epoch age of that head
``order_count``        NQ x 20      outputs, MB         class count of every (output, class), field
                                                        ``class * P + o``
``order_tick``         NQ           outputs, MB         first class SC of an epoch of that (output, class),
                                                        phase 2, bit ``class * P + o``
``cr_valid``           P            outputs, matcher    one output-buffer slot freed
``cr_class``           P            outputs, matcher    class of the freed slot
=====================  ===========  ==================  ==========================================================

3.11 Output buffer to egress
----------------------------

Each output serves its egress port through the signals in the table below.
Inside ``jx_output`` they are named ``eg_avail``, ``eg_req``, ``eg_word`` and
so on.

=====================  ===========  ==================  ==========================================================
Signal                 Width        From, to            Meaning
=====================  ===========  ==================  ==========================================================
``ob_avail``           P x 2        output, egress      class queue nonempty
``ob_req``             P            egress, output      request one cell, phase 5 only
``ob_req_class``       P            egress, output      class of the request
``ob_word_valid``      P            output, egress      word b in phase b+2 of the next SC
``ob_word``            P x 512      output, egress      corrected data
``ob_word_bad``        P            output, egress      word uncorrectable
=====================  ===========  ==================  ==========================================================

3.12 Events and ECC injection
-----------------------------

The units report events to the control unit as one-cycle pulses. The group
table and the input and middle buffers report their ECC errors on flags, one
for each check that can find an error in a cycle, set one cycle after the
check. The signals are listed in the table below. The control unit arms error
injection with one-cycle pulses per array of each store.

=================================================  ===========  ======================================================
Signal                                             Width        Meaning
=================================================  ===========  ======================================================
``ing_evt_valid``, ``_class``, ``_drop``           P each       cell admitted or dropped, with its class
``ing_evt_reason``                                 P x 3        drop reason
``ing_evt_pruned``                                 P            admitted with some outputs pruned
``eg_evt_valid``, ``_class``, ``_bad``             P each       cell sent, with class and bad mark
``out_evt_kill``, ``_loss``, ``_late``             P each       kill token, loss skip, late copy discarded
``ib_corr_hit``                                    P x 5        corrected error per check of an input buffer
``ib_uncorr_hit``                                  P x 2        uncorrectable error per check of an input buffer
``ib_fatal_hit``                                   P x 3        fatal error per check of an input buffer
``mb_corr_hit``, ``mb_uncorr_hit``                 P x 2 each   corrected and uncorrectable error per check of a middle buffer
``mb_fatal``                                       P            fatal error per middle buffer
``ob_ecc_corr``, ``_uncorr``, ``ob_fatal``         P each       corrected, uncorrectable and fatal error per store
``mb_occupancy``                                   P x 8        cells held per middle buffer, for observation
``inj_gt_arm``, ``inj_ob_arm``                     1, P x 3     arm the group table, or the data, link or free array of one output
``inj_ib_arm``, ``inj_mb_arm``                     P x 5 each   arm one array of one store
``inj_pattern``                                    8            code bits 7:0 to flip, held until the next arm
``ib_ret_valid``, ``_class``, ``_fanout``          P, P, P x P  counts of a cell lost with its descriptor
=================================================  ===========  ======================================================


4. Ingress and Group Table
==========================

4.1 Ingress port
----------------

The ingress port takes beats into a small FIFO, takes an input-buffer slot at
the first beat and writes the cell as four encoded words while the header is
checked and the fanout resolved. In its verdict cycle (interface section 4.4)
the port either enqueues the cell (``ib_enq_*``) or drops it and reports the
drop reason.
The enqueue carries the FCN of the unpruned fanout and the pruned fanout, so
the selector reserves buffers for the whole fanout and the allocator copies
only to the remaining outputs (section 7). XOFF is computed from
``ib_count``.

A dropped cell leaves its slot in a spare register of the port, and the next
first beat takes the spare before a slot offered by the buffer. The slot goes
back to the buffer (``ib_rel_*``) only when the spare already holds one, and
three cycles after such a release the buffer offers a slot. A first beat
that finds no slot waits in the FIFO while a cell of the port holds a slot
and has no verdict yet, or while a release is less than three cycles old.
The wait also ends when the beat FIFO is full. When neither holds, or the
FIFO is full, the cell goes on without a slot and is dropped as NO_SLOT. A
disabled port takes no slot and never waits. The verdict of a unicast cell
sent at one cell per slot comes in the cycle before the first beat of the next
cell can leave the FIFO, so the spare is filled in time and that beat does not
wait. A later verdict can cost the next cell its slot, but the FIFO bound
keeps a slow verdict from holding the port below one cell per slot, because a
cell without a slot leaves nothing for the cell behind it to wait on.

4.2 Group table
---------------

The table has an active and a shadow bank. Each bank has two replicas of
4,096 entries of 16 data and 6 check bits, and each replica is a single-port
RAM that serves eight ports (ports 0 to 7 and 8 to 15, or 0 to 1 and 2 to 3 in
the reduced build). A port gets at most one lookup per slot, granted round
robin inside its replica. Eight lookups per slot leave four cycles in twelve
for software access and the commit copy.

Software reads select the bank with ``gt_active``, and writes always go to the
shadow bank, both replicas. A commit pulse swaps the banks on the clock edge
that begins the next SC, so every lookup and software read in the cycle with
``sc_start`` = 1 already uses the new banks. The new active bank is then
copied into the new shadow bank in replica cycles that no lookup uses, with
``commit_busy`` high. After reset both banks are written to 0 with
``init_busy`` high, which holds ``tready`` of every ingress port low. A write
or commit that arrives during the copy or the initialization is refused with
``gt_err``.


5. Input Buffer Manager
=======================

Each input buffer holds 128 cells in four banks, with a free list and 32
linked queues indexed ``{class, fcn-1}``. Each queue records the SC at which
its head became head. ``queue_aged`` is 1 for a queue whose head has waited
``age_limit`` SCs, so a dequeue clears it and the new head starts its own
wait. In phase 0 of SC n the flag of a nonempty queue is 1 when ``n`` minus
the stamp, modulo 2^16, is at least ``age_limit``. A head that arrived in any
cycle of SC n-1, including its last, has therefore waited one SC. The flag
stays 1 while the head stays, so a head that has waited a whole wrap of
``sc_count`` is still aged. Every enqueue is reported once on ``sel_enq_*``,
and a cell that enters an empty queue becomes its head in the cycle of that
report, which can fall in the SC after its ``ib_enq_valid``.

On ``dec_valid`` the buffer unlinks the head of ``dec_queue`` in SC n+1 and
drives its pruned fanout on ``head_fanout``. It reads bank 0 of that cell in
phase 5 of SC n+1 and banks 1 to 3 in phases 0 to 2 of SC n+2, presents word
``b`` from a register in phase ``b+1`` of SC n+2 and frees the slot in phase 3.
A word with an uncorrectable error poisons the cell, so all its copies are
killed (section 8.3). Ingress writes use the cycles in which a bank is not
read.

5.1 List arrays
---------------

The descriptors, links and free ring are register files behind
``jx_tp_ram``, and every entry carries its own SEC-DED. Heads, tails, counts
and age stamps of the queues stay in flops. The arrays are listed in the
table below, where ``CW`` is 7 and the fanout code is ``P`` data and 6 check
bits (4 at 4 ports).

===================  ===========  ==============  ========================  ==========================
RAM                  Words        Word            Written                   Read
===================  ===========  ==============  ========================  ==========================
``u_desc_ram``       128          descriptor and  enqueue, at the cell      phase 0 of SC n+1, at the
                                  second copy                               head of ``dec_queue``
``u_link_ram``       128          next cell,      enqueue behind a          phase 0 of SC n+1, at the
                                  CW + 5 bits     nonempty queue, at its    head of ``dec_queue``
                                                  tail
``u_ring_ram`` x 2   64 each      free cell,      release, read-out and     fetch stage, one entry
                                  CW + 5 bits     reset sweep               ahead of the offer
===================  ===========  ==============  ========================  ==========================

A RAM read returns its word in the next cycle, so the descriptor and link
reads are issued in phase 0, when ``dec_queue`` names the head, and the
words are decoded for the unlink in phase 1. ``head_fanout`` and
``ib_ret_*`` therefore keep the timing of section 3.5.

An enqueue behind a one-cell queue in phase 0 writes the link of the head
that is read in the same cycle. The buffer then drops the link read and
keeps the written word in a register for phase 1, because a RAM read of the
word being written is undefined. The descriptor needs no such bypass, since
the cell being enqueued is never a queue head.

5.2 Free list
-------------

The free list is a ring of 128 encoded cell numbers. A release and a
read-out can meet in one cycle, so the ring takes two pushes per cycle, and
it is split by the low bit of the ring position into two RAMs of 64 words.
The two pushes of a cycle always land in different RAMs.

After a core reset a sweep pushes every cell, two per cycle, in 64 cycles.
No entry is fetched before the sweep ends, so no cell is offered and no
release can meet the sweep. After it, a fetch stage reads the entry at the
head of the ring whenever the stage is empty or is being emptied, and the
output stage behind it drives ``ib_free_valid`` and ``ib_free_cell`` from
flops. The ingress registers ``ib_free_take``, so it reaches the buffer in
the cycle after the first beat of the cell. The buffer still offers the taken
slot in that cycle, and the ingress does not take it again. A taken slot is
replaced in the next cycle whenever the fetch stage holds a cell. A ring position is never read and
written in one cycle, because the ring and the two stages together never
hold more than 128 cells.

5.3 Errors
----------

The fanout is also written into a second copy with its own SEC-DED, in the
same RAM word as the descriptor. When the descriptor of the head is
uncorrectable, the cell is dropped with an empty ``head_fanout``, and the
second copy, read in the same cycle, drives ``ib_ret_*`` one cycle later.
The congestion counter then takes the cell's copies off its counts, as if
they had been delivered. When the second copy is uncorrectable as well, the
counts stay and the buffer raises ``evt_fatal_hit``.

The events of the list arrays are raised when an entry is used, not when it
is read. The events are listed in the table below, each one cycle after the
cycle given.

==============  ==============================================  ====================
Array           Used                                            Uncorrectable
==============  ==============================================  ====================
descriptor      unlink in phase 1                               ``evt_uncorr_hit``
second copy     unlink in phase 1, descriptor uncorrectable     ``evt_fatal_hit``
link            unlink in phase 1 of a queue of two or more     ``evt_fatal_hit``
free list       move from the fetch stage to the output stage   ``evt_fatal_hit``
==============  ==============================================  ====================

A corrected entry raises ``evt_corr_hit`` at the same point. Injection
(array ids 1 to 4 of interface section 9.3) flips the pattern into the next
write of the armed array. For the free list that is the first of the two
pushes of a cycle.

Phase 1 can check a cell word, the descriptor or its second copy, a link and
a free-list entry in the same cycle, and a free-list entry can be checked in
any cycle. Each event output therefore has one flag per check, registered
straight behind the decoders one cycle after the checks, and the buffer does
not add them. Every error sets exactly one flag, and no error waits for a
later cycle. The flags are listed in the table below, from the highest bit.

=====================  ====  ===========================================================
Output                 Bits  Checks
=====================  ====  ===========================================================
``evt_corr_hit``       5     word, descriptor, second copy, link, free-list entry
``evt_uncorr_hit``     2     word, descriptor
``evt_fatal_hit``      3     second copy with the descriptor lost, link, free-list entry
=====================  ====  ===========================================================


6. Copy Selector
================

6.1 State and visibility
------------------------

The selector keeps all its state in flops. It holds an 8-bit occupancy count per
(input, queue), an 8-bit occupancy count per middle buffer, a rotation pointer
per (FCN level, class), the aged pointer, the allocation pointer, the decision
counter and the hold counter. Decision ``D_n`` sees exactly the following.

- An enqueue reported in any cycle of SC n-1 is counted in ``D_n``. An
  enqueue reported during SC n counts from ``D_{n+1}``.
- ``D_n`` sees the dequeues and buffer reservations of ``D_{n-1}``.
- A grant (``mb_release``) or an ``alloc_unused`` bit held during SC k
  lowers the count of that middle buffer by one from ``D_{k+1}``.
- ``queue_aged`` is sampled in phase 0 of SC n. It is ignored for the queue
  that ``D_{n-1}`` dequeued at that input and for queues whose count is 0.

6.2 Decision
------------

A decision takes the following steps.

1. A middle buffer is available when its count is at most 126, which leaves
   room for a copy that the previous decision may still be placing. ``C`` is
   the number of available buffers and the remaining capacity ``R`` starts at
   ``C``.
2. With ``age_enable`` set, the age override looks for an input with an aged
   queue, starting at the aged pointer in rotation. The first such input is
   picked at its largest aged FCN, high class first at equal FCN, and the aged
   pointer moves past it in every case. If that FCN is at most ``C``, the cell
   is selected first and ``R = C - FCN``. Otherwise the decision selects
   nothing (an age hold, ``sel_evt_hold``), so the middle buffers drain until
   the cell fits.
3. The walk of "Achieving 100% Throughput in a Two-Stage Multicast Switch"
   (section II.B, Figure 2) runs over the inputs not yet selected, from level
   ``P`` down to 1. At level ``f`` an input is a candidate if it has a
   nonempty queue of FCN ``f``, and its high-class queue is taken before its
   low-class one. The high-class candidates are visited in rotation from the
   (f, high) pointer, then the low-class candidates from the (f, low) pointer.
   A visited candidate is selected if ``f <= R``, and then ``R`` drops by
   ``f``. An input whose cell did not fit stays a candidate at lower levels.
   The pointer of a (level, class) moves to one past the last input selected
   at it and stays put if none was.

The hold counter counts age holds in consecutive SCs, whichever input holds.
It returns to 0 on any SC without a hold. When an SC would hold while the
counter equals ``hold_limit``, that SC passes over the input instead. It makes
no age pick, the walk runs over all inputs with ``R = C``, and the counter
returns to 0. A hold limit of 0 therefore never holds. The aged pointer moves
past every held input. The age pick moves no (level, class) pointer, and the
age-picked input takes no part in the walk.

The selection order is the visiting order, with the age pick first.
``dec_offset[i]`` is the sum of the FCNs selected before input ``i`` in that
order, and ``dec_total`` is the sum of all selected FCNs.

6.3 Segmented walk
------------------

The walk of section 6.2 cannot run level by level in six cycles, but it is
computed exactly in at most four segments. A segment starts with a remaining
capacity ``R``, and nothing above level ``R`` can fit.

1. Every unselected input offers its largest nonempty FCN not above ``R``,
   high class first at that FCN.
2. The demand of a level is the level times the number of inputs offering
   it. Going down from ``R``, inputs are selected at their offered level
   until the first level ``b`` at which the cumulative demand exceeds ``R``.
   Every input offering a level above ``b`` is selected.
3. At the binding level ``b`` the capacity left is ``R_left``, and the first
   ``floor(R_left / b)`` candidates in visiting order are selected (high class
   in rotation, then low class in rotation).
4. The next segment starts with ``R' = R_left - b * floor(R_left / b)``, which
   is below ``b``, so the inputs not selected re-offer below ``b``. If no
   level binds, every offer is selected and the walk ends.

The result equals the level-by-level walk, because levels between ``R'`` and
``b`` can select nothing and every level falls in exactly one segment, so the
pointer of each (level, class) moves once. A segment that selects at ``b``
leaves ``R' = R_left mod b < R_left / 2``, and one that selects nothing at
``b`` had more than ``R_left`` selected above it, so ``R_left < R / 2``. Either
way ``R' < R / 2``, and from 16 the capacity falls to at most 7, 3, 1 and 0.

In hardware a segment orders its offers pairwise (larger FCN first, then high
class, then rotation) and sums, for every offer, the FCNs of the offers ahead
of it. An offer is selected when that sum plus its own FCN is at most ``R``,
which selects the walk up to the first cell that does not fit. The first two
segments are computed by ``jx_copy_sel_seg`` in two stages each. Once ``R``
is at most 3 the rest of the walk is short. A capacity of 3 takes the first
level-3 candidate. Otherwise a capacity of 2 or more takes the first level-2
candidate, and level 1 fills what is left in visiting order, passing over the
input taken at level 2. This tail (``jx_copy_sel_tail``) stands for the third
and fourth segments and takes one phase.

6.4 Pipeline
------------

A decision is computed in the six phases of its SC as listed in the table
below. Every phase ends in registers, and the decision outputs are loaded at
the end of phase 5, so the decision made in SC n is held in SC n+1.

=====  ========================================================================
Phase  Work
=====  ========================================================================
0      The previous decision is committed (queue counts, buffer counts,
       rotation and allocation pointers). ``queue_aged`` is sampled and the
       first aged input from the aged pointer is found with its FCN and class.
1      That input is checked against ``C`` and the hold counter, which gives
       ``R`` and the open inputs of the first segment. The first segment
       orders its offers. The buffer ranks from the allocation pointer are
       formed.
2      The first segment sums and selects.
3      The second segment, with ``R`` at most 7, orders its offers.
4      The second segment sums and selects.
5      The tail selects, the selections are merged with their offsets, and the
       reserved buffers are marked.
=====  ========================================================================

At 4 ports the segments start with at most 4 and 1, and no tail is built.

6.5 Buffer reservation
----------------------

The ``k``-th reserved buffer (``k`` = 0 to ``dec_total - 1``) is the ``k``-th
available buffer at or after ``dec_ptr`` in ascending order, with wrap. The
selector adds one to the count of every reserved buffer. The new pointer is
one past the last reserved buffer, or unchanged if none was reserved. Then the
decision counter steps. It counts modulo 4, and when it wraps to 0, that is
after ``D_3``, ``D_7`` and so on, the pointer moves an extra step (mod ``P``)
whether or not anything was selected.

The size of the extra step is taken from a 16-bit Galois LFSR ``v``, which
is set to ``0xACE1`` by reset. At each wrap the pointer moves by the low
``log2(P)`` bits of ``v`` (0 to ``P - 1``), and then ``v`` advances once to
``(v >> 1) XOR (v[0] ? 0xB400 : 0)``, the polynomial
``x^16 + x^14 + x^13 + x^11 + 1`` with a period of 65,535. The sequence of
step sizes at 16 ports therefore starts 1, 0, 8, 12, 14, 7.

Under broadcast traffic the pointer would otherwise stay put, so the copies
for one output would all go to the same buffer. With the extra step a buffer
takes them in turns of four decisions. A fixed step size would not be enough,
because traffic that repeats every four SCs with FCN totals summing to
``-1`` modulo ``P`` cancels it and again sends a stalled output's copies to
one buffer (section 16.2). One decision is made every SC and none is
skipped.

6.6 Worked example
------------------

With 2 inputs and 4 outputs, ageing off, empty middle buffers and pointer 0,
the example of "Achieving 100% Throughput in a Two-Stage Multicast Switch"
(section II.B, Figure 4) gives the decisions in the table below. The paper
numbers inputs, outputs and buffers from 1, and this table from 0.

========  ==============================================  ===============  =======
Decision  Cell                                            Buffers          Pointer
========  ==============================================  ===============  =======
D_0       input 0, FCN 3, outputs {0, 2, 3}               0, 1, 2          3
D_1       input 0, FCN 2, outputs {0, 1}                  3, 0             3
D_1       input 1, FCN 2, outputs {0, 2}                  1, 2             3
========  ==============================================  ===============  =======


7. Allocator and Copy Crossbar
==============================

The copies of a selected cell go to the outputs of its pruned fanout in
ascending order. Copy ``t`` of input ``i`` goes to reserved buffer number
``dec_offset[i] + t``. Reserved buffers ``dec_offset[i] + popcount(pruned)``
to ``dec_offset[i] + fcn - 1`` receive no copy and are flagged in
``alloc_unused``, which returns them to the selector.

Each copy is stamped with the sequence number held by the counter of its
(input, output, class). The counters are 12 bits, reset to 0, and step by one
per copy. Every input sends at most one cell per decision, so each counter
steps at most once per SC. The allocator registers the crossbar, so word ``b``
of each copy reaches its middle buffer in phase ``b+2``, with the poison flag
of the input-buffer read. The bound checkers assert that no middle buffer
receives two copies in one SC and that the selected FCNs sum to at most
``P``.


8. Middle Buffer
================

8.1 Storage and VOQs
--------------------

Each middle buffer holds 128 cells in four banks of ``jx_sp_ram``, with a free
list and 32 VOQs (index ``class*P + output``) kept as linked lists. Each cell
has a descriptor {stamp, poisoned, input, sequence number}, a second copy of
its input number and a link. The stamp is the class count of the copy's output
and class in its write SC (section 8.2), 20 bits in the top bits of the
descriptor, so code bits 7:0, which injection flips, hold sequence-number
bits. The descriptor, the input copy, the link and the free list each have
their own SEC-DED, so a destroyed descriptor leaves the lists intact. The head
descriptor of every VOQ, with its stamp and epoch age, is also kept in flops
for the in-order check and the head report. A copy is written in phases 2 to 5
of SC n+2 and linked into its VOQ by the end of that SC.

The list arrays are three ``jx_tp_ram`` register files of 128 entries, listed
in the table below. The descriptor and the input copy are written together
when a copy is linked and read together when the cell ahead of it leaves the
head of its VOQ, so they share one word, each with its own check bits.

==========  ==========================  ================================  ====================================
RAM         Word                        Written                           Read
==========  ==========================  ================================  ====================================
entry       input copy and descriptor   phase 5, every linked copy, at    phase 3 of SC g+1 at the next cell,
            codes (48 bits at 4 ports,  its cell                          when the granted head is not the
            52 bits at 16)                                                tail
link        next cell code (12 bits)    phase 5, a copy linked behind a   phase 1 of SC g+1 at the granted
                                        nonempty VOQ, at the old tail     head, when it is not the tail
free ring   free cell code (12 bits)    phase 4 of SC g+1, the unlinked   phase 0, a copy allocated from the
                                        cell, at the ring tail            ring, at the ring head
==========  ==========================  ================================  ====================================

Each word is checked in the phase after its read, and the RAM holds it until
the next read of that array. Reads fall in phases 0, 1 and 3 and writes in
phases 4 and 5, so no entry is read in the cycle it is written. After a core
reset the buffer hands out cells 0 to 127 in ascending order from a counter,
so no sweep of the free ring is needed. Every unlinked cell is written to the
tail of the ring, and once the counter has handed out all 128 cells every
allocation takes the entry at the head of the ring.

8.2 Head flags
--------------

Every cycle each output ``o`` broadcasts one pair (``bc_input``,
``bc_class``) with its expected number ``bc_expected``, cycling through all
``2P`` pairs. Every middle buffer compares the broadcast with the head of VOQ
(``bc_class``, ``o``) if that head is not granted and comes from
``bc_input``. The result depends on ``d = (seq - expected) mod 4096`` as
follows.

- ``d = 0`` sets the in-order flag of the head.
- ``d`` in 2,048 to 4,095 sets its behind flag.
- ``d`` in 1 to 2,047 makes the head ahead, which sets ``head_ahead[o]`` in
  the next cycle.

The flags clear when the head changes or is granted. A sequence number is
unique within the window and stays in order until it is delivered, so a stale
broadcast cannot set a wrong flag. ``reserve_ok[class*P + o]`` is 1 when the
VOQ has an ungranted head that is in order, behind, or has an uncorrectable
descriptor. ``reserve_ok`` is driven from flops. The grant of an SC reaches
the buffer only in phase 0 of that SC, so in phase 0 the head granted for the
SC still shows as ungranted, and from phase 1 on it does not. The matcher
therefore masks the VOQ it granted itself (section 9.1). The ahead report of
the cycle after a delivery start for a buffer and class answers a compare
with the granted head. An output does not take that report as a head ahead
for another pair (section 10.3), because the head is leaving. It keeps the
report for the broadcast pair itself, because the granted head is then a
later copy of that pair, and the pair's missing copy cannot be behind it.

Every copy carries a stamp of its write, so that the outputs can order heads
across the buffers (section 10.3). A class SC of (output ``o``, class ``c``)
is an SC in which at least one middle buffer takes a copy of class ``c`` for
output ``o`` (the copy SC n+2 of section 2.2). ``jx_output_loss`` keeps a
class count ``order_count_reg`` per class of its output, 20 bits
(``JX_STAMP_W``) and reset to 0. The count steps by one in phase 1 of every
class SC, from ``mb_cp_valid`` and ``cp_class`` sampled at ``sc_start``, and
holds the new value from phase 2 on. The buffer takes the count of the VOQ of
its copy from ``order_count`` into a register in phase 3 and writes it at the
link in phase 5, into the descriptor and, when the copy becomes the head at
once, into the head flops. The stamp of a copy is therefore the class count of
its output and class after the step of its write SC. The copies of one class
SC share a stamp, and the copies of a later class SC carry a larger one,
modulo 2^20.

Ages are kept in epochs of 2^17 class SCs (``JX_EPOCH_W`` = 17). The tick
``order_tick[c]`` of an output is a one-cycle pulse in phase 2 of the class SC
whose step takes the count of class ``c`` to a value with its low 17 bits all
zero, the first class SC of an epoch. Every middle buffer registers the ticks
of all outputs and each output registers its own, so every unit applies a
tick in phase 3 of its SC. Unlinks fall in phase 4 and links in phase 5, so
neither meets a tick. The epoch age of a copy is the number of ticks of its own
(output, class) since its write, 4 bits (``JX_EPOCH_AGE_W``) saturating at 15.
The three widths are defined in ``rtl/jx_order_defs.vh``. Every epoch age held
in a register, in a middle buffer or an output, gains one in a cycle with the
tick of its (output, class), and every register that loads an age, at any
pipeline stage, loads it with the tick of that cycle applied. The copies
linked in a class SC that ticks are the first of the new epoch and take age 0,
and every copy of an earlier class SC has taken the tick. The age of a copy is
therefore exactly the number of epochs of its (output, class) begun after its
write SC, saturated at 15. A copy of age ``e`` below 15 was written more than
(e - 1) x 2^17 and fewer than (e + 1) x 2^17 class SCs before, and a copy of
age 15 more than 14 x 2^17 class SCs before. Only copies of one (output,
class) are compared, and two of them whose ages are below 15 and at most one
apart were written fewer than 3 x 2^17 class SCs apart, short of the 2^19 at
which a 20-bit difference turns over, so the signed difference of their stamps
is exact.

Each cell has its epoch age (``cell_age_reg``) and its VOQ (``cell_voq_reg``)
in flops, both set when the cell is linked in phase 5. The age starts at 0 and
steps with the tick that the VOQ selects. Each VOQ keeps the stamp and age of
its head beside the head descriptor (``head_stamp_reg``, ``head_age_reg``),
and the head age steps with the tick of the VOQ. A copy that becomes the head
at its link takes the stamp from the register of phase 3 and age 0. A head
loaded at the unlink in phase 4 takes the stamp from the checked descriptor
and the age from ``cell_age_reg`` of its cell.

With each ahead flag the buffer reports the head of VOQ (``bc_class``, ``o``)
that it compared for output ``o``, from any input and granted or not, on
``head_known``, ``head_stamp`` and ``head_age``. They are registered in the
cycle that registers ``head_ahead``. The age is registered with the tick of
its VOQ in that cycle included, so the output holds the present age and
applies later ticks itself. The write-order ports of the buffer are listed in
the table below.

================  =========  ========  ====================================================================
Port              Direction  Bits      Content
================  =========  ========  ====================================================================
``order_count``   input      NQ x 20   class count of every (output, class), field ``class * P + output``
``order_tick``    input      NQ        tick of every (output, class) in phase 2, same index
``head_known``    output     P         ``bc_valid[o]``, and the VOQ has a head whose descriptor is not
                                       uncorrectable
``head_stamp``    output     P x 20    stamp of that head
``head_age``      output     P x 4     epoch age of that head
``head_aged``     output     NQ        VOQ has an ungranted head of epoch age ``JX_AGED_AGE`` (2) or more
``head_hold``     output     NQ        VOQ has a head of epoch age ``JX_HOLD_AGE`` (12) or more
================  =========  ========  ====================================================================

``head_aged`` and ``head_hold`` are formed from the head flops like
``reserve_ok``. The matcher takes ``head_aged`` (section 9.1), and
``jx_top`` gathers ``head_hold`` of every buffer into ``order_hold`` for the
congestion unit (section 12). The two ages are defined in
``rtl/jx_order_defs.vh``.

8.3 Delivery and errors
-----------------------

A granted middle buffer reads the head of VOQ (``gnt_output``,
``gnt_class``) in SC g+1 and unlinks it, in the phases of the table below.

=====  =====================================================================
Phase  Delivery work
=====  =====================================================================
0      bank 0 read at the head, head descriptor registered for ``dl_*``
1      bank 1 read, link read at the head
2      bank 2 read, link checked, next cell registered
3      bank 3 read, entry read at the next cell
4      entry checked, next head and its descriptor loaded, flags cleared,
       head cell written to the free ring
=====  =====================================================================

A poisoned cell, or a data word that is uncorrectable at this read, is
delivered with ``dl_word_kill`` on the affected words, which turns the copy
into a kill token. An uncorrectable descriptor sets ``dl_anon``, and
``dl_input`` then comes from the input copy, so the output knows which pair
lost the copy. If the input copy is uncorrectable as well, the buffer raises
``evt_fatal`` and delivers the token with ``dl_anon`` = 1 and ``dl_input`` =
0, which the output counts as a loss of input 0 so that it does not wait on
it. An uncorrectable link or free-list entry raises ``evt_fatal``.

The free-list entry is checked in phase 1, the link in phase 2 and the entry
in phase 4, and each cell word in the phase after its read, phases 1 to 4. A
cycle therefore checks at most one list entry and one word, and no list entry
meets another. ``evt_corr_hit`` and ``evt_uncorr_hit`` have one flag for the
word and one for the list entry, registered one cycle after the checks, and
``evt_fatal`` stays a pulse. Every error sets exactly one flag. The event
outputs are listed in the table below, from the highest bit.

=====================  ====  ====================================================================
Output                 Bits  Checks
=====================  ====  ====================================================================
``evt_corr_hit``       2     word, and one of free-list entry, link, descriptor, input copy
``evt_uncorr_hit``     2     word, descriptor
``evt_fatal``          1     one of free-list entry, link, input copy with the descriptor lost
=====================  ====  ====================================================================

A corrected word is counted only where the cell is not already poisoned at its
input buffer, which has reported that error.


9. Stage-Two Matcher
====================

9.1 Requests
------------

The matcher keeps its own VOQ count per (middle buffer, output, class). It
adds one for each copy held on ``cp_*`` during SC g-1, sampled once per SC,
and subtracts one per grant. A granted copy is read only in the next SC, so
counting net of grants keeps it from being requested twice.

A request (m, o, c) exists when the count is above 0 and either a shared slot
of output ``o`` is free and class ``c`` holds fewer shared slots than its
limit, or the reserved slot of class ``c`` is free, ``reserve_ok[m*NQ + c*P +
o]`` was 1 in phase 0 of SC g, (m, o, c) is not the VOQ that ``M_(g-1)``
granted to buffer ``m``, and ``m`` is the reserve pick of (``o``, ``c``) for
``M_g`` (section 9.2).

A VOQ head is aged when its epoch age (section 8.2) is ``JX_AGED_AGE`` (2) or
more, so it was written more than one epoch of class SCs before. Each middle
buffer reports its aged heads on ``head_aged``, index ``c*P + o``, from flops
and without the head granted for the SC, and the matcher samples the flags in
phase 0 of SC g with the VOQ that ``M_(g-1)`` granted to the buffer masked, as
it does ``reserve_ok``. An aged low-class request joins the first pass of the
wavefront (section 9.3).

9.2 Credits
-----------

Each output buffer has 128 slots, which the matcher holds as credits. They
form a shared pool of 126 and one reserved slot per class. The shared slots held by
class ``c`` are limited by its ``OUT_LIMIT`` field. A grant takes a shared slot
if the request qualifies for one, and the reserved slot otherwise. Only a VOQ
head that is in order, behind its expected number, or has an uncorrectable
descriptor may take the reserved slot. Such a copy is released to egress,
freed as a token or discarded as late on arrival, so the reserved slot
always comes back.

The reserved slot of (``o``, ``c``) goes to one buffer at a time, the reserve
pick, chosen round robin. The matcher keeps a pointer per (output, class),
reset to buffer 0. In phase 0 of SC g the pointer steps to the buffer after
the one that ``M_(g-1)`` granted the reserved slot of (``o``, ``c``), if it
did. In the same phase the pick is loaded with the first buffer at or after
the pointer, in ascending order modulo ``P``, whose ``reserve_ok`` for
(``o``, ``c``) is 1 and whose VOQ (``o``, ``c``) was not granted by
``M_(g-1)``, or with no buffer. That pick serves ``M_(g+1)``. Its SC of
delay keeps the search out of the request path. It costs no reserved turn,
because the slot that ``M_(g-1)`` takes is not free for ``M_g``, and the pick
for ``M_(g+1)`` is taken with the pointer already past that grant.

A head that stays eligible (``reserve_ok`` at 1) is therefore passed over by
at most ``P - 1`` reserved grants of its (output, class) to other buffers,
because each of them moves the pointer nearer to its buffer and none moves it
past. Once the head is the pick no other buffer can take the slot, and when
the slot is free a high-class head, or an aged low-class head, is granted at
the latest in the match whose start diagonal puts its buffer and output on
diagonal 0, within ``P`` SCs. Only an aged low-class head of the same buffer
and output can take that match from a high-class head that is not aged, and
each such copy does so once, so it adds ``P`` SCs per copy. The oldest copy of each (output, class) is such
a head (section 16), so it takes the reserved slot after at most ``P - 1``
turns of the slot, each of which ends when the copy that holds the slot
leaves the output buffer. Shared slots are granted in wavefront order as
before, and the pick does not restrict them.

Each ``cr_valid`` pulse returns one slot of class ``cr_class``. It refills the
reserved slot of that class first if that slot is in use, and the shared pool
otherwise. A return in any cycle of SC g-1 is usable by ``M_g``, including the
idle cycles of a stretch, and a return in phase 0 of SC g is not.

``M_g`` sees every credit in one view, taken in phase 0 of SC g. It holds the
returns up to the last cycle of SC g-1 and every grant of ``M_(g-1)``, which
takes its slot at the start of SC g. A grant of ``M_g`` takes the reserved
slot of class ``c`` at output ``o`` only when, in that view, the shared pool
cannot take it (126 shared slots held, or class ``c`` at its limit), the
reserved slot of class ``c`` is free, and ``reserve_ok`` of the granted pair
was 1 in phase 0 of SC g. The slot kind is fixed by that view and does not
change with returns that arrive while ``M_g`` is computed.

9.3 Wavefront
-------------

The match is a wrapped wavefront. Diagonal ``d`` pairs buffer ``m`` with
output ``(m + d) mod P``. The first pass runs over the ``P`` diagonals in
order from the start diagonal ``s`` and grants every requesting pair whose
buffer and output are still free. A diagonal holds each buffer and each output
once, so no arbiter is needed. The second pass then runs the same way over
the buffers and outputs left free. Match ``M_j`` starts at diagonal ``j mod
P``, counting SC 0 as the first SC after reset, so every pair has first
priority once in ``P`` SCs.

The first pass takes the high-class requests and the aged low-class requests
(section 9.1), and the second pass the low-class requests. Where both classes
request one pair in the first pass, the pair is granted to the low class when
its head is aged and the high-class head is not, and to the high class
otherwise. A low-class head held back by high-class traffic on its buffer or
output therefore waits at most until it is aged, and then gets first priority
once in ``P`` SCs like a high-class head. Each pass is maximal over its
requests, which the matcher asserts.
Iterative round-robin matching would need up to 16 iterations of about one
cycle each to be maximal, which does not fit in six cycles.

9.4 Pipeline
------------

A match is computed in the six phases of its SC as listed in the table
below. The wavefront takes ``2P`` steps, one diagonal of one class each, and
a quarter of them runs in each of phases 1 to 4.

=====  ========================================================================
Phase  Work
=====  ========================================================================
0      The VOQ counts, credits and reserve pointers take the copies and
       grants of SC g-1, the requests are registered in rotated output order,
       and the reserve pick for ``M_(g+1)`` is loaded.
1, 2   The first pass runs over diagonals 0 to ``P/2 - 1``, then over the rest.
3, 4   The second pass runs the same way over what the first pass left free.
5      The match is formed per buffer and per output and loaded into the
       result registers.
=====  ========================================================================

The result registers drive ``gnt_*`` and ``out_*`` directly, so every port
of the matcher comes from a flop. The match therefore changes on the clock
edge that ends phase 5, and in the idle cycles of a stretched SC the ports
already show the next match.


10. Output Resequencer and Buffer
=================================

10.1 Arrival
------------

The output buffer holds 128 cells in four banks, with a free list and one
linked queue per class. A held-tag array of 128 entries {valid, input, class,
sequence number, slot, token} and an expected number per (input, class), 12
bits and reset to 0, are kept in flops. A copy from (input ``i``, class ``c``,
number ``s``) is filed at the end of its delivery SC with ``d = (s -
expected[i][c]) mod 4096``.

- With ``d = 0`` (in order) the copy is appended to class queue ``c``, the
  expected number steps, and held tags of (i, c) with the next number are
  released one per cycle in a chain.
- With ``d`` in 1 to 2,047 (ahead) the copy is held with its tag.
- With ``d`` in 2,048 to 4,095 (behind) the copy is discarded, its slot is
  freed, ``evt_late`` is raised and ``lost[i][c]`` gains one (section 10.3).

10.2 Tokens
-----------

A copy with any ``dl_word_kill`` is a kill token. Its data is dropped, but its
number is still consumed and ``evt_kill`` is raised, also when the token is
late. An in-order kill token steps the expected number and frees its slot at
once. An early kill token is held as a token tag and keeps its slot, and its
credit, until its number is reached. It then frees the slot and steps the
expected number like a released cell. Keeping the slot bounds the held tags by
the credits, so the tag array cannot overflow.

A copy with ``dl_anon`` is an anonymous token. Its slot is freed and
``lost[dl_input][class]`` gains one.

10.3 Loss timer
---------------

Each (input, class) pair of an output has a lost-copy count ``lost[i][c]``, a
loss timer and a drain state, kept in ``jx_output_loss``. A pair holds
evidence of a later copy when it holds a tag, or when a head report answered
against its present expected number showed a copy of the pair ahead of that
number at a VOQ head. A report is dropped if the pair's expected number
may have stepped after it was read for the broadcast, that is if the pair
stepped in order or was a skip candidate (drained with its timer expired) in
any cycle from that read to the answer, whether or not it was picked. The
evidence from reports clears whenever the number steps. A pair is settled when the release engine
neither holds it pending nor searches for it, so none of its tags carries the
expected number, and it is waiting when it is settled and holds evidence.

The timer of a pair counts the cycles in which ``lost[i][c]`` is above 0 and
the pair holds evidence. It restarts only when the pair's expected number
steps, so arrivals of other pairs never clear it. It expires after
``LOSS_TIMEOUT`` cycles, or after ``8 * P`` cycles if the register is
smaller, which covers four broadcast rounds.

A skip also needs proof that the copy of the expected number has left the
middle buffers. Every copy of a pair is written in decision order, one per SC
and middle buffer, and every VOQ is first in, first out. When a pair holds
evidence of a later copy, the copy of its expected number was written in an
earlier SC, so it is in a middle buffer, in delivery or lost. The output
therefore counts, per class ``c`` and middle buffer ``m``, the copies written
for it that are not yet filed. The count ``occ[c][m]`` gains one in phase 1
of the SC in which ``cp_valid[m]`` carries a copy for this output, and loses
one when a copy from ``m`` of class ``c`` is filed in phase 5, also as a kill
token, an anonymous token or a late copy. A copy in delivery is still
counted. A buffer holds 128 cells, so each count has 8 bits. The drain
registers of an output are listed in the table below.

=====================  =======  ==============================================================
Register               Bits     Content
=====================  =======  ==============================================================
``occ_reg[c][m]``      8        copies of class ``c`` written into buffer ``m`` and not filed
``snap_reg[c][m]``     8        copies of the drain snapshot still in buffer ``m`` or delivery
``own_seen_reg[p]``    P        buffers whose head was a later copy of pair ``p``
``other_valid_reg``    2P       head of (``m``, ``c``) reported ahead for another pair
``other_input_reg``    2P x PW  input of that pair
``ev_valid_reg``       2P       pair holds an evidence copy
``ev_stamp_reg``       2P x 20  stamp of the evidence copy
``ev_age_reg``         2P x 4   epoch age of the evidence copy
``newer_reg[p]``       P        buffers whose head was written no earlier than the evidence
                                copy of pair ``p``
``cover_reg``          2P       pair covered by the drain of its class
``done_reg``           2P       pair drained for its present expected number
=====================  =======  ==============================================================

The evidence copy of a pair is the oldest later copy of the pair that a report
has shown ahead at a VOQ head since the pair's expected number last stepped.
Copies are ordered by their stamps and epoch ages (section 8.2). Copy ``a`` is
known to be written no later than copy ``b`` in the following cases.

- The age of ``b`` is below 15 and the age of ``a`` is at least two above
  it, so ``a`` was written more than (b + 1) x 2^17 class SCs before and
  ``b`` fewer.
- Both ages are below 15 and at most one apart, and the stamp of ``b`` less
  the stamp of ``a``, taken as a signed 20-bit number, is 0 or more.

In every other case the order is unknown, and every use takes it as not
known. The order of two copies is therefore known, one way or the other,
unless both ages are 14 or more and one of them is 15. It is lost only when
both copies were written more than 13 x 2^17 class SCs before the compare
(1,703,936 class SCs, at least 17 ms at 600 MHz) and one of them more than
14 x 2^17 class SCs before (1,835,008). The order hold at the end of this
section keeps every queued copy at age 13 or less, so no compare reaches
that case.

A fresh report for a pair, one that is not dropped by the rule above, updates
its evidence copy and its newer flags. Buffer ``m`` is set in ``newer_reg``
when ``head_known[m]`` is 1 and the evidence copy that the pair held before
the report is known to be written no later than that head, so a new evidence
copy sets flags from the next report of the pair on. The buffers with
``head_ahead`` are the candidates for the evidence copy. The oldest of them,
or either one where their order is unknown, is compared with the present
evidence copy in the same way, and the older of the two becomes the new
evidence copy. This search takes three cycles, with at most two order compares
in series in each. The cycle of the report halves the candidates, the next
cycle leaves two, and the third compares them with each other and with the
evidence copy and writes the result at its end. The result is dropped if the
pair may have stepped in the second cycle, and a step in the third cycle
clears the pair instead. The evidence copy and the newer flags clear when the
pair's expected number steps, and the evidence age gains one at every tick of
its class. A flag that is set stays true after its head has left, because
every later head of the VOQ was written later still.

A drain of class ``c`` starts when some pair of the class has ``lost`` above
0, holds evidence and is neither drained nor covered. It loads ``snap[c][m]``
with ``occ[c][m]`` for every buffer and covers every such pair. Pairs that
an earlier drain covered stay covered and take the new snapshot, which is
safe because their missing copies were written earlier still. A pair that
starts to wait therefore never waits for another pair's drain to end.
A snapshot count loses one with each filing from its buffer and class until
it reaches 0, so at 0 every copy that the buffer held at the start has been
filed. Buffer ``m`` is clear for a covered pair (``i``, ``c``) in a cycle in
which one of the following holds.

- ``snap[c][m]`` is 0.
- Since the pair's expected number last stepped, a report showed a copy of
  the pair ahead at the head of VOQ (``m``, ``c``). The missing copy was
  written earlier, so it was not behind that head and cannot join the buffer
  later.
- The head of VOQ (``m``, ``c``) is ahead for another pair (``j``, ``c``)
  that has ``lost`` at 0 and is settled. The flag is set by a report for
  (``j``, ``c``) and clears when ``j`` steps or a delivery from ``m`` of
  class ``c`` starts. The report of the cycle after that start is not taken,
  because a compare in phase 0 still sees the granted head.
- ``newer_reg[p][m]`` is set for the pair. The missing copy was written in an
  earlier SC than every later copy of the pair, so it was not behind that head
  and cannot join the buffer later.

A covered pair for which every buffer is clear in one cycle is drained, and
it stays drained until its expected number steps, which also ends its cover.
The pair is skipped when its timer has expired, it is waiting and it is drained, outside
phases 4 and 5 of an SC with a delivery, in which the arrival is sorted and
filed. On a skip the expected number steps by one, ``lost[i][c]`` drops by
one, ``evt_loss`` is raised and held tags chain out as after an in-order
arrival. One pair is skipped per cycle, the lowest first.

The third and fourth cases need the age order of the buffers. Suppose the
copy of the expected number were still queued or in delivery when the pair
drains. The oldest copy of the class for this output that is queued or in
delivery was then written before the snapshot, so its buffer has a snapshot
count above 0 and must be clear by one of the other cases. The second case
cannot hold, because the pair's later copy is younger and was reported at that
head only after the oldest copy had been filed. The fourth case cannot hold
either. The oldest copy was written no later than the missing copy, so before
the evidence copy, and every copy of its VOQ written no earlier than the
evidence copy stands behind it. While the oldest copy is queued such a copy is
not the head, and while it is in delivery the head behind it is not yet
reported. That head is loaded at the unlink in phase 4 of the delivery SC and
first compared in phase 5, so its report reaches the output in the cycle after
the copy is filed in phase 5. In the third case the oldest copy is the head
and is ahead for a settled pair with ``lost`` at 0. Every earlier copy of that
pair is older still, so it has been filed. The copy with that pair's expected
number was not filed in order and is not held, because the pair is settled, so
it can only have been anonymous, which contradicts ``lost`` at 0. A copy in
delivery is covered by its count until it is filed, and the flag of its buffer
is cleared at the start of its delivery, so it never makes a buffer clear by
the third case.

The fourth case also keeps the class live, however many of its pairs have a
loss. When the shared slots of the class are full of held tags and no head is
in order, the oldest copy of the class still queued for this output is an
ahead head. Its pair has lost its expected copy, which was written earlier, is
not queued and was neither filed in order nor held, so it was anonymous and
the pair has ``lost`` above 0. That head is reported ahead for its pair, so
the pair's evidence copy was written no later than it, and every other head of
the class was written no earlier. That order is known (see the order hold at
the end of this section), so every buffer is clear for the owner of the oldest
stuck head, by the fourth case or by a snapshot
count of 0 where its VOQ is empty, and that pair drains and skips once its
timer has expired, whatever the other inputs send. Another covered pair whose
snapshot holds no copy in the buffer of the oldest head can be drained at the
same time and may skip first. Both skips are safe. After the skip of the
oldest owner its held tags chain out, and the owner of the next oldest stuck
head follows in the same way. When the missing copy of each pair waits behind
the stuck head of the pair before it, each pair counts its loss, and starts
its timer, only after that skip, so in a chain of ``k`` pairs the last skip
can come about ``k`` x ``LOSS_TIMEOUT`` after the first loss was counted. With
a loss on one pair of the class the second and third cases already clear every
buffer, whatever the age of the heads.

A head whose descriptor is uncorrectable is reported with ``head_known`` at
0, so it never sets a newer flag and clears no buffer by the order. Its token
uses the reserved slot and leaves, so such a head delays a drain until it has
been delivered but never stops it. A later copy that is a head for fewer than
``2P + 3`` cycles can leave before a report shows it ahead. A pair whose later
copies have all done so holds evidence only by its tags and has no evidence
copy, so its buffers clear only by the first three cases of the list above,
and it waits for every copy of its snapshot.

Ages count class SCs and not time, so a stalled output ages none of its
copies. Every VOQ is first in, first out, so the oldest queued copy of an
(output, class) is a VOQ head. While a head of (``o``, ``c``) has epoch age
``JX_HOLD_AGE`` (12) or more, the order hold prunes (``o``, ``c``) from the
fanouts at ingress (section 12). From then on only the copies already
admitted can still be written, at most the cap of 128 of interface section
4.4 and the admissions of the mask delay, so fewer than an epoch of class
SCs follows, at most one more tick comes, and no queued copy of the class
passes age 13. Every order compare reads a queued head, and the evidence copy
of a pair was one when it was taken, so one side of every compare has age 13
or less, and the order of the two copies is always known. The drain
therefore always finishes, and the chain argument above holds however long a
head is held. The short epoch of the proofs and of the short-epoch testbench
build (2^8 class SCs at least) still exceeds those late writes.

Three things can hold a head while its class moves. The reserve pick bounds
the wait of an in-order head for the reserved slot (section 9.2), and an aged
low-class head takes priority over fresh high-class traffic (section 9.3),
so in both cases the copy leaves long before the hold. A pair that loses
hundreds of copies in a row skips them one per ``LOSS_TIMEOUT``, and its
later copy can reach the hold, which then stops new copies of its class at
that output until the copy leaves. The hold is kept as the bound for that
case and for any other that the arguments above miss.

A late copy is discarded and adds one back to ``lost[i][c]``, without a cap,
because the real loss is then still outstanding. A drained skip never steps
over a copy that is queued, in delivery or not yet written, so a late copy
follows only a fatal event or a fault that ECC did not detect. Without a
recorded loss the timer never runs, so ordinary reordering, however slow, never
causes a skip. The checker ``dv/sva/jx_drain_sva.sv`` follows every VOQ at the
top level and asserts in every top-level test that each count equals the copies
of its VOQ and delivery, and that no skip of a drained pair steps over a copy
that is queued, in delivery or not yet written.

10.4 Slots and credits
----------------------

``eg_avail[c]`` is 1 while class queue ``c`` is nonempty. A released cell
frees its slot after the egress has read its last word. A word that is
uncorrectable at that read sets ``eg_word_bad``. Every freed slot gives one
``cr_valid`` pulse with its class. The three sources of a free never meet in
one cycle. Filing frees a slot in phase 5, an egress read frees it in phase 4
after the read of its last word, and the release engine halts in phases 4 and 5 of an SC
with a delivery and for one cycle where a token release meets an egress read
(section 10.5). At most one pulse therefore leaves per cycle, and the bound
checker asserts it.

10.5 Release engine
-------------------

A pair is marked pending when its expected number steps, by an in-order
arrival or a loss skip, or when it files a held tag. The release engine takes
one pending pair at a time, searches the tag array for its expected number
and releases the matching tag, then searches for the next number, one release
per cycle, until a search misses. A search that releases ``k`` tags takes
``k + 3`` cycles. The engine halts in phases 4 and 5 of an SC with a
delivery, while the arrival is sorted and filed, and for one cycle where a
token release meets an egress slot return.

Pending pairs are served in rotating order. After pair ``q`` is issued, the
next pick starts at pair ``q + 1``, so a pending pair is issued after at most
``2P - 1`` issues of other pairs. At most one tag is filed per SC, the halts
take at most 2 cycles per SC and 1 cycle per egress read, and egress reads
are at least 12 cycles apart. With at most 128 tags held when the wait
starts, a pending pair is therefore issued within
``floor(12 * (6P + 132) / 5) + 1`` cycles, which is 548 cycles at 16 ports
and 375 cycles at 4 ports. Both bounds are asserted in every top-level build
by the checker ``dv/sva/jx_reseq_fair_sva.sv``. A held tag that is in order
is released within 6 cycles after its pair is issued, 3 for the search that
finds it and at most 3 halted cycles, so within 554 cycles at 16 ports and
381 at 4 ports. The checker ``dv/sva/jx_reseq_order_sva.sv`` asserts that
bound. Many pairs are pending at once while an output drains after a long
stall, so tags in order then wait for tens of cycles.


10.6 Link array and free list
-----------------------------

The links of both class queues and the free list of the output buffer are
two ``jx_tp_ram`` arrays of 128 entries, kept with the class queues in
``jx_output_list``. Each entry is a 7-bit cell number with its own 5 SEC-DED
check bits, data bits first. After a core reset the buffer hands out slots 0
to 127 in ascending order from a counter, so no sweep is needed, and every
freed slot is written to the tail of the free ring. Once the counter has
handed out all 128 slots, every allocation takes the entry at the head of the
ring. The list registers are listed in the table below.

=====================  ====  ====================================================
Register               Bits  Content
=====================  ====  ====================================================
``head_reg[c]``        7     head slot of class queue ``c``
``tail_reg[c]``        7     tail slot of class queue ``c``
``count_reg[c]``       8     cells in class queue ``c``
``fill_reg``           8     slots handed out by the counter, 0 to 128
``ring_wr_reg``        8     free ring write pointer with its wrap bit
``ring_rd_reg``        8     free ring read pointer with its wrap bit
``spare_reg``          7     slot read from the ring, valid with ``spare_valid_reg``
=====================  ====  ====================================================

A link entry is written when a cell is appended behind the tail of a
nonempty class queue, unless that tail leaves the queue in the same cycle. It
is read in phase 5, when the cell before it leaves the head of a queue of two
or more cells, and the new head is loaded in the next cycle. No request reads
the head in that cycle, because requests are an SC apart.

Allocation in phase 0 takes its slot from a register. Once the counter has
run out, the head entry of the ring is read in phase 4 of every SC in which
``spare_reg`` is empty, and it is loaded in phase 5. When the
buffer is full, a slot freed in SC ``k`` is therefore ready for an allocation
in SC ``k+2``, and the credit timing of section 9.2 grants it no earlier.

A link entry is checked in the cycle after its read, which is phase 0 or an
idle cycle, and a free-list entry in phase 5. Neither meets the cell word
checks of phases 1 to 4, so every check has a cycle of its own. A corrected
entry is used as corrected and raises ``evt_ecc_corr``. An uncorrectable link
or free-list entry raises ``evt_ecc_uncorr`` and ``evt_fatal``, and the entry
is used as read. A sound list never reads the entry that it writes in the
same cycle. A list broken by an uncorrectable entry may, and the write data is
then taken in place of the read.

The list is found broken when an allocation in phase 0 finds no free slot, or
when the egress requests a cell from an empty class queue in phase 5. Both
raise ``evt_fatal`` and ``evt_list_broken``. A broken list can be found in the
same cycle as an uncorrectable link or free-list entry, and it is then a
second error, so the control unit counts ``evt_ecc_uncorr`` and
``evt_list_broken`` of an output separately. The check results of a cell word
are registered with the corrected word, and every ECC event of the output
leaves two cycles after the check that found it. The events are listed in the
table below.

=====================  ======================================================
Event                  Raised for
=====================  ======================================================
``evt_ecc_corr``       corrected word, link entry or free-list entry
``evt_ecc_uncorr``     uncorrectable word, link entry or free-list entry
``evt_fatal``          uncorrectable link or free-list entry, or a broken list
``evt_list_broken``    broken list
=====================  ======================================================

11. Egress
==========

The egress port picks a class with the rules of interface section 5.2, checks
its downstream credit, and requests one cell with ``ob_req`` in phase 5 of an
SC in which ``eg_avail`` of that class was 1 in phase 4. The pick is made in
phase 4 and registered, so ``ob_req`` comes from a flop. A class queue only
grows between phases 4 and 5, because this port is its only reader, so a
request never names an empty class. Requests are at least 12 cycles apart.
The AXI outputs are registered, and the first beat of a word is loaded into
them straight from ``ob_word`` in the cycle that the word arrives. It sends the two beats of word ``b`` as the word arrives and sets
``tuser`` on the last beat if any word was bad. The closing beat after reset
is sent before the first request is served.


12. Congestion Control
======================

``jx_cong`` keeps the admitted copies not yet delivered per (output, class).
A count steps up by one per pruned-fanout bit at each ``ib_enq`` and down by
one for each ``out_valid`` of its output and class, counted once per SC at
``sc_start``. The counts include copies still in the input buffers, because a
copy admitted there will need a middle-buffer cell. The threshold and mask
follow interface section 4.4.

The threshold shrinks as the middle buffers fill, so stalled outputs cannot
take all of them, and the cap of 128 copies per (output, class) keeps a
stalled pair from taking the share of the pairs that drain (section 16.1).
The cap plus the admissions in flight while the mask updates keeps the
copies of one (input, output, class) well inside the 2,047-number sequence
window, so numbers always compare without ambiguity.

The mask also prunes (``o``, ``c``) while the order hold of section 10.3
lasts. ``jx_top`` ORs ``head_hold`` of every middle buffer into
``order_hold``, and ``jx_cong`` registers it in phase 2 of SC k, with the
count snapshot. The mask loaded at the start of SC k+1 prunes (``o``, ``c``)
when ``order_hold`` of that queue was 1 then.


13. Slot Timer and Control
==========================

The grid state of the slot timer runs one cycle ahead of the grid at its
outputs. The state drives ``sc_phase_next`` and ``sc_second_next`` to the
phase registers of the units (section 2.4). Every grid output (``sc_start``,
``sc_phase``, ``sc_second``, ``slot_start`` and ``sc_count``) and every status
and event output passes one more register stage, so the outputs keep their
relation to each other and match the phase register of every unit.

During reset the output stage holds phase 0 with ``sc_start`` = 1, and the
state holds phase 1 of the same SC. The first cycle after reset therefore
starts SC 0, the first SC of a slot, with ``sc_count`` 0, at the outputs and in
every unit. Lock and realignment are decided on the state, so the output
stage adds one cycle between the slot-sync input and the detection cycle. The
rules are those of interface section 7.

The control unit has an APB side in the ``pclk`` domain (``jx_ctrl_apb``), a
register file (``jx_ctrl_regs``) and an event block (``jx_ctrl_evt``) in the
core domain. An access crosses as a four-phase request and acknowledge
handshake with synchronized flags. The core reset crosses as a four-phase
handshake of its own. The core side raises its reset level only once the echo
of the previous reset has fallen, lowers it once the echo of this reset has
risen, and holds its reset state until then. Even a short core reset is
therefore seen by the APB side, and the core never leaves a reset on the echo
of an earlier one, which would let it take a request launched between the
two. The APB side loads the request word with an enable that has no APB reset
term and gates only the request flag with it, so a ``presetn`` that falls
close to a ``pclk`` edge can only decide whether the request goes out. The
response word and error flag are loaded with the rise of the acknowledge and
are not cleared by the core reset, so the APB side, which can still take a
response in the cycles after the reset has cleared the acknowledge, always
takes the one that the core produced. The bundled request and response words are
bounded to one ``clk`` period from their launching flops in
``syn/constraints.sdc``, so that they settle well before the synchronized flag
that qualifies them, which comes two cycles of the receiving clock later. Events reach
the counters, the ECC log and the interrupt logic with the lags of interface
section 9.7.

The APB side registers its completion (``prdata``, ``pready`` and
``pslverr``) on the rising edge of ``pclk`` and drives the ports from a second
register on the falling edge. The minimum APB output delay of
``syn/constraints.sdc`` is longer than the clock-to-output of a flop at the
slow corner, and the falling edge holds the outputs for half a period instead.
They are still valid half a period before the next rising edge, where the master
samples them, so the APB timing of interface section 8.1 is unchanged. The
core outputs of ``jx_ctrl`` all leave from flops, and none is constant.


14. ECC
=======

Every RAM carries SEC-DED, and every error is counted per source. The group
table and the input and middle buffers report each check that finds an error
on a flag of its own (sections 3.3, 5.3 and 8.3), so two errors found together
are counted twice. An output buffer reports a broken list on an event of its
own (section 10.6), so a broken list found with an uncorrectable entry is
counted twice as well. The units do not add their flags, because the sum of a
cycle lay on the path from the read word through the decoder, which is the
longest in the input buffer. The control unit registers every flag at its
input, counts the set flags of each counter with a balanced adder tree
(``jx_popcount``) and registers the sum, which it adds to ``CNT_ECC_CORR`` or
``CNT_ECC_UNCORR`` in the next cycle. The lag of interface section 9.7 is
unchanged by this. The sums cover the flags in the table below.

==================  ==========================================================  =============
Counter             Flags                                                       At 16 ports
==================  ==========================================================  =============
``CNT_ECC_CORR``    group table 3, input buffer 5, middle buffer 2, output 1     3 + 16 x 8
``CNT_ECC_UNCORR``  group table 3, input buffer 2 + 3 fatal, middle buffer 2    3 + 16 x 10
                    + 1 fatal, output 1 (uncorrectable or fatal) + 1 broken
                    list
==================  ==========================================================  =============

The cell words of all stores use eight (72,64) lanes per 576-bit word, where lane
``l`` covers data bits ``64l+63:64l`` and check bits ``8l+7:8l``. The table
below lists what an error does in each array.

==============================  ========================  =================================================
Array                           Corrected                 Uncorrectable
==============================  ========================  =================================================
group table entry               corrected bitmap used     cell dropped (GROUP_ECC)
input buffer cell word          corrected word copied     cell poisoned, every copy a kill token
input buffer descriptor         corrected                 cell lost, counts returned from the second copy
input buffer fanout copy        corrected                 fatal if the descriptor is also uncorrectable
input buffer links, free list   corrected                 fatal
middle buffer cell word         corrected word sent       kill token
middle buffer descriptor        corrected                 anonymous token, input from the second array
middle buffer input copy        corrected                 fatal if the descriptor is also uncorrectable
middle buffer links, free list  corrected                 fatal
output buffer cell word         corrected word sent       ``tuser`` on the last beat
output buffer links, free list  corrected                 fatal
==============================  ========================  =================================================

A fatal error leaves a list that cannot be trusted, so the switch needs a
core reset. Injection (``inj_*``) flips the bits of ``inj_pattern`` in code
bits 7:0 at the next write of the armed array. State kept in flops (section 15) has no
ECC.


15. State Kept in Flops
=======================

State that many requesters read or update in one cycle is kept in flops, even
where it exceeds the 4,096-bit RAM threshold, because one single-port RAM
cannot serve it. Every such array is listed with its reason in the table
below.

===========================================  =============================  =====================================================
Array                                        Size                           Reason
===========================================  =============================  =====================================================
sequence counters (allocator)                16 x 16 x 2 x 12 = 6,144 bits  16 read-modify-writes per SC
queue counts (selector)                      16 x 32 x 8 = 4,096 bits       read in every cycle of the decision
middle-buffer counts (selector)              16 x 8 = 128 bits              read in every cycle of the decision
expected numbers (outputs)                   16 x 32 x 12 = 6,144 bits      broadcast and compared every cycle
held-tag arrays (outputs)                    16 x 128 x 26 = 53,248 bits    searched in parallel
VOQ counts (matcher)                         16 x 16 x 2 x 8 = 4,096 bits   all read every SC
output credits (matcher)                     16 outputs                     all read every SC
reserve picks and pointers (matcher)         32 x (16 + 4) = 640 bits       all searched and read every SC
congestion counters                          16 x 2 x 12 = 384 bits         up to 16 updates per cycle
VOQ head descriptors (middle buffers)        16 x 32 entries                compared with the broadcast every cycle
cell epoch ages (middle buffers)             16 x 128 x 4 = 8,192 bits      all stepped in one cycle by the ticks of their VOQs
cell VOQs (middle buffers)                   16 x 128 x 5 = 10,240 bits     all read every cycle to pick the tick of each cell
drain counts (outputs)                       16 x 2 x 32 x 8 = 8,192 bits   one write and one filing per cycle, all compared with 0
own-ahead flags (outputs)                    16 x 32 x 16 = 8,192 bits      all read for the drain of every pair
evidence copies (outputs)                    16 x 32 x 25 = 12,800 bits     all aged in one cycle by the ticks of their classes
newer flags (outputs)                        16 x 32 x 16 = 8,192 bits      all read for the drain of every pair
===========================================  =============================  =====================================================


16. Deadlock Freedom
====================

The switch cannot deadlock, for the reasons below.

1. For each (output, class), the oldest copy still in a middle buffer is at
   the head of its VOQ, because every VOQ is first in, first out and copies
   enter in decision order.
2. That copy is in order for its resequencer, because every earlier copy of
   its (input, output, class) is older and so has already arrived, as a cell
   or as a kill token that keeps its number.
3. The only exception follows a destroyed descriptor. The anonymous token
   names its input, so ``lost[i][c]`` of the right pair is set, and that pair
   skips the missing number once its timer has expired and its drain shows
   the copy gone from the middle buffers (section 10.3). However many pairs
   of the class have a loss, the pair that owns the oldest stuck head always
   drains and skips, because every other head of the class was written no
   earlier than its evidence copy. Another pair may skip before it. The order
   hold keeps every queued copy young enough for that order to be known
   (section 10.3). It stops only new admissions of the class, so it adds no
   wait to any copy already admitted.
4. The in-order head may use the reserved slot of its class. That slot is
   held only by a copy that was in order, behind or anonymous when granted,
   and such a copy leaves the output buffer or is freed on arrival, so the
   slot returns and refills the reserve first. The reserve pick gives the
   slot to the in-order head after at most ``P - 1`` turns of the slot to
   other buffers (section 9.2).
5. Released cells drain, because the egress serves the low class with a
   minimum share and downstream returns its credits.
6. The wavefront gives every requesting pair first priority once in ``P``
   SCs, and a high-class pair then wins its buffer and output. A low-class
   pair can be held back by high-class traffic on its buffer or output until
   its head is aged, and then wins in the same way (section 9.3).

So the oldest copy of every (output, class) always moves, and no cycle of
waits can form.

On the copy side a cell is placed only when ``C`` is at least its FCN, and a
broadcast cell needs every buffer. A buffer is available at 126 cells or
fewer. A buffer whose cells hold copies for outputs that are stalled
downstream stays out until those outputs resume, and while it is out no cell
of FCN above ``C`` is placed. The copies held for stalled outputs are bounded
in total by the congestion threshold and spread over the buffers by the
allocation pointer, as described below.

16.1 Held copies
----------------

The threshold of interface section 4.4 is taken from a budget of
``B = 96 * P`` cells. With ``k`` stalled (output, class) pairs, the factor
``f`` and ``O`` copies of the other pairs not yet delivered, each stalled pair
stops at ``T = f * (B - A_total)``, so the copies held for the stalled pairs
settle at

    ``S = (B - O) * k * f / (1 + k * f)``

which is below ``B`` for every ``k`` and ``f``. The copies in the middle
buffers are part of ``A_total``, and every output is pruned once ``A_total``
reaches ``B``, so the middle buffers hold fewer than ``B`` cells in all,
fewer than 96 per buffer on average. Only cells decided before the pruning
mask reflects the counts (interface section 4.4) can take ``A_total`` past
``B``. Apart from those, at most ``floor(96 * P / 127)`` buffers can be out
at once, so ``C`` stays at 4 or more at 16 ports and at 1 or more at 4
ports, and a cell of that FCN or smaller is always placed.

Each pair also stops at the cap of 128 on ``T``, so ``S`` is at most
``128 * k`` as well, which is the smaller bound at 16 ports for up to 11
stalled pairs at the factor of 4 and up to 10 at 1/2. The mean held per
buffer at 16 ports with ``O`` = 0 is given in the table below.

======  ======  ============  ===============
``k``   ``f``   ``S``         ``S / P``
======  ======  ============  ===============
1       1/2     128 (cap)     8.0
2       1/2     256 (cap)     16.0
2       4       256 (cap)     16.0
6       4       768 (cap)     48.0
12      4       1,505         94.0
any     any     below 1,536   below 96
======  ======  ============  ===============

The stalled pairs keep their copies until their outputs resume, so the other
pairs share what is left of the budget. Without the cap that was
``B / (1 + k * f)``, 62 copies at 16 ports with ``k * f`` = 24, fewer than
the free outputs have in flight at load, and in ``multi_stall`` (three
outputs stalled, both classes, factor 4) the worst free output sent 91.1% of
its offered cells. With the cap the six stalled pairs hold at most 768
copies, and the same test sent 99.6% at the worst free output with no drop
(``make tb-run-multi_stall``). The cap did not change the figures of
``tput_uniform`` and ``tput_two_ports`` at 16 ports (0.9994 and 0.9997 of
the offered copies delivered, no drop).

16.2 Spread over the buffers
----------------------------

While every buffer is available a decision moves the pointer by its FCN
total, and the extra step after every fourth decision adds the LFSR step of
section 6.5. Under broadcast traffic every selected cell has FCN ``P`` and
takes every buffer, so only the extra steps move the pointer. The copy for
output ``o`` then goes to buffer ``p + r + E_j`` (mod ``P``) in every
decision of turn ``j``, where ``p`` is the pointer at turn 0, ``r`` is the
rank of ``o`` in the pruned fanout and ``E_j`` is the sum of the first ``j``
step sizes. Each turn of four decisions therefore puts the copies of a
stalled output into one buffer, and the buffer of a turn follows the running
sum of the LFSR steps. No bound is proved on how far one buffer's share of
the held copies exceeds the mean ``S / P``. The spread depends on the step
sequence alone when every turn carries the same number of copies, and the
table below gives it as computed from that sequence. It lists the most turns
that one buffer takes within a window of ``N`` turns, above the mean
``N / P``, over every window of the LFSR period and over the window that
starts at reset.

=========  ============  ======================  =======================
Ports      ``N``         Worst window            Window from reset
=========  ============  ======================  =======================
16         64            +14                     +2
16         256           +19                     +9
16         1,024         +35                     +9
4          64            +19                     +1
4          256           +36                     +4
4          1,024         +52                     +13
=========  ============  ======================  =======================

The copies held for the stalled output at the end of the 1.25 load phase of
``bcast_stall`` (output 5 folded into the port count, both classes, factor
4, before the test's aimed phase was added) are given in the table below.
These runs were made with a cap of 1,024 on ``T``, so the held copies
approach ``S`` of the formula and show the spread of the LFSR step. With the
cap of 128 the output holds at most 256 copies.
They are the copies placed for that output less those granted to it, read
from the scheduling monitor in runs of ``tb-run-bcast_stall`` with
``+seed=<seed>``. The last two columns give the largest count of any middle
buffer during the run and the number of SCs in which a buffer was out.

=====  =====  ======  ======  ======  =============  ===============
Ports  Seed   Held    Mean    Most    Largest count  SCs with C < P
=====  =====  ======  ======  ======  =============  ===============
16     125    1,342   83.9    108     122            0
16     126    1,315   82.2    114     127            232
16     127    1,268   79.2    105     125            0
16     128    1,326   82.9    107     122            0
4      125    343     85.8    93      107            0
4      127    342     85.5    96      109            0
=====  =====  ======  ======  ======  =============  ===============

With seed 126 a buffer reached 127 cells, and the run made 76 age holds in
runs of at most 3 SCs. In every run the other outputs sent at least 99% of
their offered cells during the stall.

The worst windows come from runs of small steps. Consecutive LFSR values
share all but one bit, so the longest run of step 0 is 12 turns at 16 ports
and 14 at 4 ports. A fixed step of one would spread broadcast traffic
evenly, but traffic that repeats every four SCs with FCN totals summing to
``-1`` modulo ``P`` cancels it, and then every copy of a stalled output at a
fixed rank goes to one buffer. One input sending a cell to ``P - 1``
outputs every four SCs is such traffic. Its stalled pair then holds up to
the cap of 128 copies, enough to fill one buffer. The LFSR step breaks that
pattern for any traffic that does not follow the LFSR.

16.3 Age hold
-------------

An age hold needs an aged head whose FCN is above ``C``, so it is reached
only while a buffer holds 127 cells or more. No bound keeps traffic that
is not aimed at the pointer below that, and one of the broadcast runs of
section 16.2 reached it. A stimulus that follows the decisions and the LFSR can
still choose fanouts that send a stalled output's copies to one buffer, and
it then reaches the hold at the top level. In that case the hold limit
passes over the held input after ``hold_limit`` SCs, so every cell of FCN
up to ``C`` keeps moving, and the cells of larger FCN wait until the
stalled output resumes. The hold and its limit stay in the design as the
protection against such imbalance. The copy selector testbench
(``make copy-sel-check``) also reaches holds and the hold limit directly.

Earlier forms of the design failed in ``bcast_stall``. With a fixed extra
step only every ``P`` decisions, one buffer took the copies of 16 decisions
in a row, held 127 copies for the stalled output (107 per buffer on average)
and never became available again. With a fixed step after every fourth
decision but the threshold taken from all ``128 * P`` cells, ``S / P`` was
114 for two stalled pairs at the factor 4, and with three of four seeds the
other outputs nearly stopped during the stall.


17. Ordering Protocol Model
===========================

The ordering and credit protocol of sections 8 to 10 is checked by two Murphi
models, both run by ``make model`` with Rumur and deadlock detection. The
first steps one message at a time and the second one SC at a time.

17.1 Message-level model
------------------------

In the model ``dv/formal/murphi/jx_order_msg.m`` every step is one message or
one local action, taken in any order. Its size is listed in the table below.

===========================  =====================================================
Item                         Size
===========================  =====================================================
inputs                       2
middle buffers               2, VOQs 2 deep
outputs                      1
classes                      2
output buffer                1 shared slot and 1 reserved slot per class
copies, high class           3 from input 0, 2 from input 1
copies, low class            1 from input 1
destroyed copies             at most 1, data (kill token) or descriptor (anonymous)
===========================  =====================================================

The model checks that the credits always equal the occupied output-buffer
slots, that the output buffer and its tag array never overflow, that no copy
is delivered twice or out of order, that the loss timer never skips a good
copy, that no good copy is discarded as late, that every credit returned was
taken, and that from every state all copies can be delivered or accounted for
(no deadlock).

The model leaves out the timing inside an SC (its interleavings cover every
order of the messages), more than one destroyed copy, sequence-number wrap
(numbers run from 0 to 2), more than three copies per (input, class), the
copy selector, admission and congestion. The rules of sections 8.2, 8.3 and
10.2 are those under which the model passes, and each counterexample that the
model gives without them is a directed test of the reference model
(``dv/model``). Its loss rule is not the drain of section 10.3. A pair with a
recorded loss is skipped when it waits, no head of its class can move in
order and nothing of the class is in flight, which is safe with one destroyed
copy. The drain is checked by the second model below and by
``dv/sva/jx_drain_sva.sv`` in the top-level tests.

17.2 Pipeline model
-------------------

The model ``dv/formal/murphi/jx_order_pipe.m`` steps the whole of stage two
one SC at a time: the matcher's counts net of grants, the credit view with
the returns of the previous SC, ``reserve_ok`` sampled at the start of the
SC, the reserve pick of section 9.2 with its pointer per class and its SC of
delay, delivery and filing in the next SC, and the loss skip with the drain
of section 10.3. Aged heads and the order hold need epoch ages, which the
model does not have, so they are not modelled. The output counts per class and middle buffer the
copies written and not yet filed, so a granted copy counts until the end of
its delivery SC. A drain starts whenever a pair with a loss and evidence is
neither drained nor covered, takes the snapshot from these counts and keeps
earlier covers, and each filing counts the snapshot down.

Every copy carries the stamp of its write SC. The model has no wrap, so the
stamp is kept as the exact rank of its write SC among the stamps still held.
Copies written in one SC share a rank, a new write ranks above every stamp
held, and the ranks are renumbered after each SC. The compares read only ranks
of one class at the one output, and those are in the order of the class counts
of section 8.2, because the class count steps in every SC that writes a copy
of the class. Only the order of two stamps is read, as the order compare of
section 10.3 gives it while the order is known.
Every SC the expected number of each pair is compared with every VOQ head of
its class.
A head of the pair ahead of that number marks its buffer as seen and gives
the pair's evidence stamp, the oldest such head since the pair's last step.
Every head with a good descriptor, granted or not, answers with its stamp,
and its buffer joins the pair's newer set when that stamp is no earlier than
the evidence stamp. A VOQ in delivery answers with its next head, as a
compare after the unlink would. The evidence stamp, the seen buffers and the
newer set clear when the pair steps.

A buffer is clear for a covered pair by its snapshot, by a copy of the pair
seen ahead at its head, by its place in the newer set, or by a head that is
ahead for another settled pair without a loss. A drained pair is skipped when
its timer has expired and it is waiting. The skip is decided on the state at
the start of the SC and taken ahead of the filing of that SC, which stands for
phases 0 to 3. There is no other path to a skip.

The model is run in two configurations, set by the constant ``LOSSY_IN``.
``make model`` runs the file as it stands (one lossy input) and a copy with
``LOSSY_IN`` set to 2 (``jx_order_pipe_lossy2``). Their sizes are listed in
the table below.

===========================  ==============================  ==============================
Item                         One lossy input                 Two lossy inputs
===========================  ==============================  ==============================
inputs                       2                               2
middle buffers               2, 2 cells each, shared by      2, 2 cells each
                             the classes
outputs                      1                               1
classes                      2, class limit of 1 shared      2, class limit of 1 shared
                             slot                            slot, no low-class copies
output buffer                1 shared slot and 1 reserved    1 shared slot and 1 reserved
                             slot per class                  slot per class
input 0                      3 high-class copies and 1       3 high-class copies
                             low-class copy
input 1                      1 low-class copy and an         an endless high-class
                             endless high-class trickle,     trickle, at most 2 of its
                             at most 2 of its copies         copies between write and
                             between write and filing        filing
destroyed copies             at most 1, on input 0, data     at most 1 per input, data
                             or descriptor                   or descriptor
loss timer                   2 SCs                           2 SCs
wait bound                   10 SCs                          11 SCs
===========================  ==============================  ==============================

The two-lossy configuration has no low-class copies, so that it completes
within five minutes (with them it does not, section 17.3). It keeps the crossing of review D-2 and D-3 reachable.
Both pairs of the high class are short of a copy, each holds a later copy at
the head of the buffer that the other needs cleared, and the shared slot is
held by a tag.

The model checks the no-double-grant rule of review DR-01, the credit
balance, no overflow, and order and exactly-once delivery. Every skip must
take a number whose descriptor was destroyed and of which no copy is queued,
in delivery or still to be written, and no copy may be filed as late. Two
bounded counters stand for the progress properties. No run of more than 3
SCs passes without a match, a delivery, a skip or an egress read while copies
are outstanding, unless the egress stalls. A pair that lost a descriptor
steps within the wait bound while the trickle runs. The wait is counted from
the pair's last step, once it has a counted loss and evidence, over the SCs
in which the egress does not stall. Without the reserve pick this wait has
no bound: one stall in every turn of four SCs frees the reserved slot only
when the wavefront favours the trickle's buffer (review D-5).

Both bounds are the smallest that hold. With one lossy input the wait exceeds
9 SCs when the pointer stands at the trickle's buffer, so that the trickle
takes the reserved slot once ahead of the pair's in-order copy, and the
egress then reads two low-class cells before the high-class cell that holds
that slot. With two lossy inputs it exceeds 10 SCs when the other pair's
later copy is older than the pair's own and heads the buffer it needs
cleared. The pair then waits while the other pair files its anonymous copy,
runs its own timer, skips and has that head filed, and the head that this
skip puts in order is granted one SC after its flags allow, which is the
delay of the pick.

To keep the state space small, the model drops the evidence of a pair that
has no loss and can lose no more copies, and the stamps of a class in which
no such pair with more than one copy remains and of anonymous copies. None of
these is read again, so no step changes. The two buffers are stored in a
canonical order, and a pick that the next match cannot read is dropped.

17.3 Runs
---------

The runs are listed in the table below. Each was built and run with the
commands of ``make model`` on the shared 8-core machine, at a load average
of 9 to 11, and the runs outside ``make model`` differ from its files only in
the constants named. The last two rows are the model without the reserve
pick and without the canonical buffer order. The run of ``jx_order_pipe``
took 154 s to 293 s under that load, close to the five-minute limit.

=======================================================  ===========  =======  ================================
Run                                                      States       Time     Result
=======================================================  ===========  =======  ================================
``jx_order_msg``                                         950,748      37 s     no error
``jx_order_pipe``, wait bound 10                         2,811,721    243 s    no error
``jx_order_pipe``, wait bound 9                          2,783,313    117 s    wait bound exceeded (10 SCs)
``jx_order_pipe_lossy2``, wait bound 11                  315,665      14 s     no error
``jx_order_pipe_lossy2``, wait bound 10                  206,261      10 s     wait bound exceeded (11 SCs)
two lossy inputs with low-class copies, wait bound 13    8,120,000    300 s    no error, unfinished at 300 s
no reserve pick, one lossy input, wait bound 20          854,783      85 s     wait bound exceeded
no reserve pick, two lossy inputs, wait bound 20         197,260      9 s      wait bound exceeded
=======================================================  ===========  =======  ================================

The pipeline model leaves out the broadcast rotation (every head is compared
with the expected number of the SC once per SC, and an answer from before a
step of its pair is not used), the extra cycle of the evidence compare, the copy selector
and its lagging buffer counts (a copy may go to any buffer with a free cell),
the order of cycles inside an SC (a chain release completes in the SC of its
arrival, so every pair is settled between SCs, and the new head of a granted
VOQ is first compared for its flags in the SC after its delivery), the pick of
one skip per cycle, egress priority and line rate (any class, at most one
cell per SC), class limits below the shared pool, sequence and stamp wrap and
the epoch ages with the aged heads and the order hold (every stamp order is
known), a descriptor destroyed after its copy was
written, more than one destroyed copy per input, more than
2 trickle copies in flight, and low-class copies with two lossy inputs. It cannot reach
review D-4, which needs a third input and buffer, nor the 4-buffer form of
review D-3.
