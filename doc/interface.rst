=====================================
Jiuhua-XBAR Interface Specification
=====================================

Jiuhua-XBAR is a two-stage multicast cell switch with 16 ingress and 16 egress
ports. It carries 256-byte cells at one cell per 12-cycle slot per port, which
is 102.4 Gb/s at a 600 MHz core clock. A copy crossbar turns every multicast
cell into unicast copies in one scheduling cycle, and a combined input-output
queued crossbar with an internal speedup of two delivers them. The switch has
two traffic classes, 4,096 multicast groups and SEC-DED on every RAM.

This document specifies what is seen at the ports and registers. The internal
design is described in the Jiuhua-XBAR Microarchitecture.


1. Overview
===========

1.1 Parameters
--------------

The build parameters and fixed sizes are listed in the table below. The port
count is set by the ``JX_NUM_PORTS`` define, and every per-port figure scales
with it.

==============================  ===========  ==================================
Parameter                       Value        Note
==============================  ===========  ==================================
Ports (``NUM_PORTS``)           16           4 in the reduced build
Cell size                       256 bytes    16-byte header, 240-byte payload
AXI4-Stream data width          256 bits     8 beats per cell
Core clock (``clk``)            600 MHz      ASAP7 target
Slot                            12 cycles    one cell time per port
Scheduling cycle (SC)           6 cycles     two per slot
Traffic classes                 2            class 0 high, class 1 low
Multicast groups                4,096        12-bit group number
Input buffer per port           128 cells
Middle buffers                  16           128 cells each
Output buffer per port          128 cells
Sequence number                 12 bits      per (input, output, class)
==============================  ===========  ==================================

1.2 Clocks and resets
---------------------

The block has two clock domains. The core domain (``clk``, reset ``rst_n``)
contains all traffic logic, the registers, the counters and the interrupt. The
APB domain (``pclk``, reset ``presetn``) contains only the APB slave. Register
accesses cross between the domains through a request and acknowledge
handshake, so ``pclk`` and ``clk`` may be unrelated. ``pclk`` may have any
period of 3.6 ns (278 MHz) or longer, with the duty cycle given in section 2.
The APB domain is timed at 3.6 ns by ``make synth SYN_TOP=jx_ctrl`` and in the
layout of ``make pnr PNR_UNITS=jx_ctrl``.

Both resets are active low and asynchronous at the pins. Each is synchronized
into its own domain, so assertion and release take effect a few cycles of that
domain later. Either reset may be applied alone, with the outcome given in
section 12.


2. Ports
========

The top-level ports of ``jx_top`` are listed in the table below. Per-port
buses are packed, so element ``k`` of a bus of width ``W`` is
``bus[k*W +: W]``. Flow-control buses carry bit ``port*2 + class``. All
core-domain ports are synchronous to the rising edge of ``clk``, and all APB
ports to the rising edge of ``pclk``. ``prdata``, ``pready`` and ``pslverr``
change half a ``pclk`` period after that edge, from registers on the falling
edge, so ``pclk`` must have a duty cycle of 40% to 60%. Widths are given for
16 ports.

==================  =====  =========  ======  ===============  ===================================================
Port                Dir    Width      Domain  Timing           Description
==================  =====  =========  ======  ===============  ===================================================
``clk``             in     1          core    clock            core clock, 600 MHz
``rst_n``           in     1          core    asynchronous     core reset, active low
``pclk``            in     1          APB     clock            APB clock
``presetn``         in     1          APB     asynchronous     APB reset, active low
``s_axis_tdata``    in     16 x 256   core    AXI4-Stream      ingress data, beat 0 of a cell carries the header
``s_axis_tvalid``   in     16         core    AXI4-Stream      ingress beat valid
``s_axis_tready``   out    16         core    AXI4-Stream      ingress beat accepted
``s_axis_tlast``    in     16         core    AXI4-Stream      last beat of a cell (beat 7)
``s_axis_tuser``    in     16         core    AXI4-Stream      bad cell, significant on the last beat only
``m_axis_tdata``    out    16 x 256   core    AXI4-Stream      egress data
``m_axis_tvalid``   out    16         core    AXI4-Stream      egress beat valid
``m_axis_tready``   in     16         core    AXI4-Stream      egress beat accepted
``m_axis_tlast``    out    16         core    AXI4-Stream      last beat of a cell (beat 7)
``m_axis_tuser``    out    16         core    AXI4-Stream      bad cell, set on the last beat only
``xoff``            out    16 x 2     core    level            per port and class, stop sending
``credit_return``   in     16 x 2     core    one-cycle pulse  per port and class, one downstream credit
``slot_sync``       in     1          none    asynchronous     slot-sync pulse shared by parallel fabric planes
``psel``            in     1          APB     APB              select
``penable``         in     1          APB     APB              access phase
``pwrite``          in     1          APB     APB              1 = write
``paddr``           in     16         APB     APB              byte address
``pwdata``          in     32         APB     APB              write data
``prdata``          out    32         APB     APB              read data, 0 while ``pready`` is 0
``pready``          out    1          APB     APB              transfer done
``pslverr``         out    1          APB     APB              transfer failed, valid with ``pready``
``irq``             out    1          core    level            interrupt, active high
==================  =====  =========  ======  ===============  ===================================================


3. Cell Format
==============

3.1 Cell layout
---------------

A cell is 256 bytes and crosses an AXI4-Stream port as 8 beats of 32 bytes.
Byte ``k`` of a beat is ``tdata[8k+7:8k]``. The 16-byte header is bytes 0 to
15 of beat 0 (``tdata[127:0]``). The payload is the rest of beat 0 and beats 1
to 7. The switch does not modify a cell, so the egress port sends the same 256
bytes that the ingress port received, header included.

3.2 Header
----------

The header fields are listed in the table below. Bit ``n`` is bit ``n`` of
``tdata`` in beat 0.

=========  =======  ============  =========================================================
Bits       Byte     Field         Rule
=========  =======  ============  =========================================================
2:0        0        priority      0 to 7, mapped to a class by ``PORT_CFG.class_map``
3          0        multicast     1 = multicast (group), 0 = unicast (port)
7:4        0        version       must be 1
19:8       1, 2     destination   egress port (unicast), must be below ``NUM_PORTS``,
                                  or group number 0 to 4,095 (multicast)
23:20      2        reserved      must be 0
111:24     3 to 13  opaque        carried unchanged
119:112    14       reserved      must be 0
127:120    15       CRC-8         check over bytes 0 to 14
=========  =======  ============  =========================================================

A header is valid when the version is 1, both reserved fields are 0, a unicast
destination is below ``NUM_PORTS`` and the CRC-8 matches. Any other header is
a header error (section 4.3).

The CRC-8 uses the polynomial x^8 + x^2 + x + 1 (0x07), an initial value of
0x00, no reflection and no final XOR (the CRC-8/SMBUS parameters, check value
0xF4 over the ASCII string ``123456789``). It is computed over bytes 0 to 14,
byte 0 first and each byte most significant bit first. The result is placed
in byte 15.

3.3 Class
---------

The class of a cell is bit ``priority`` of the class map of its ingress port
(``PORT_CFG[15:8]``), where 0 is the high class and 1 the low class. The reset
value 0x0F maps priorities 0 to 3 to the low class and 4 to 7 to the high
class.


4. Ingress
==========

4.1 AXI4-Stream sink
--------------------

Each ingress port is an AXI4-Stream sink that follows the AXI4-Stream
handshake. A cell is exactly 8 beats, with ``tlast`` on beat 7 and on no
other. ``tuser`` marks a bad cell and is examined on the last beat only.

The port accepts one beat per cycle into a small beat FIFO. ``s_axis_tready``
is low only while that FIFO is full, while the core domain is in reset, and
while the group table is being initialized after a core reset
(``STATUS.init_busy``). The sustained rate is one cell per slot. A source that
sends faster can see ``tready`` low until the port has caught up. A disabled
port keeps accepting beats and drops the cells.

When the input buffer has no free slot, the first beat of a cell waits in the
FIFO while an earlier cell of the port that holds a slot has no verdict yet
(section 4.4), because a cell that is not admitted frees its slot for it
(section 4.3). The wait ends when the FIFO is full, and the cell is then
dropped as NO_SLOT. At one cell per slot the FIFO fills only behind a cell of
the port that is decided more than 7 cycles after its last beat, as a
multicast cell can be, so a slow verdict can cost the next cell its slot but
never holds the port below one cell per slot.

4.2 Fanout and admission
------------------------

The fanout of a unicast cell is the destination port alone. The fanout of a
multicast cell is the active group-table entry of its group, read once while
the cell is received. The FCN of a cell is the number of ports in its fanout.

The pruned fanout is the fanout without the (output, class) pairs that are
congested (section 4.4). The cell is admitted when the cells held in the input
buffer of its port, both classes together, are below ``PORT_LIMIT.port`` and
the cells of its class held there are below the class limit of that register.
An admitted cell is copied to the outputs of its pruned fanout only. Its
fanout is fixed at admission, so a later change of its group does not affect
it.

4.3 Drop rules
--------------

A cell that is not admitted is dropped at its last beat and its input-buffer
slot is freed. When several reasons apply, the first in the table below is
reported. The reason code is the value used by the design, and the counter
column names the per-port counter that counts the drop (section 9.6). Every
drop also sets interrupt bit 9.

=====  ===========  ===============================================================  ==================
Order  Reason code  Condition                                                        Counter
=====  ===========  ===============================================================  ==================
1      7 DISABLED   the port is disabled (``PORT_CFG.enable`` = 0)                   ``CNT_DROP_ERR``
2      3 NO_SLOT    no free input-buffer slot at the first beat                      ``CNT_DROP_ERR``
3      1 LENGTH     ``tlast`` before beat 7, or no ``tlast`` on beat 7               ``CNT_DROP_ERR``
4      2 TUSER      ``tuser`` set on the last beat                                   ``CNT_DROP_ERR``
5      0 HEADER     header not valid (section 3.2)                                   ``CNT_DROP_ERR``
6      6 GROUP_ECC  uncorrectable group-table entry                                  ``CNT_DROP_H`` / ``_L``
7      5 EMPTY      multicast group with an empty bitmap                             ``CNT_DROP_H`` / ``_L``
8      4 ADMIT      pruned fanout empty, or port or class limit reached              ``CNT_DROP_H`` / ``_L``
=====  ===========  ===============================================================  ==================

A cell with no ``tlast`` on beat 7 is dropped, and the port discards every
further beat up to and including the next ``tlast``. The beat after that
``tlast`` starts a new cell. A cell with an early ``tlast`` ends at that beat.
The per-class counters count by the class resolved from the header.

4.4 Congestion pruning
----------------------

The switch counts, for every (output, class), the admitted copies not yet
delivered to the output buffer, including those still in input buffers. Let
``A[o][c]`` be that count and ``A_total`` the sum over all pairs. The
threshold is

    ``T = min(128, floor(max(0, 96 * NUM_PORTS - A_total) * 2^(s - 3)))``

where ``s`` is ``CTRL.cong_shift`` (0 to 5, values 6 and 7 act as 5). The
budget of ``96 * NUM_PORTS`` cells is three quarters of the middle-buffer
cells. It keeps the copies held for outputs that are stalled downstream below
96 per middle buffer on average, whatever the number of stalled outputs and
the factor (Jiuhua-XBAR Microarchitecture, section 16). Pairs that stop
draining keep their copies. The cap of 128 copies per pair therefore leaves
the other pairs at least ``96 * NUM_PORTS - 128 * k`` of the budget while
``k`` pairs are stopped. Output
``o`` is pruned from the fanouts of class ``c`` while ``A[o][c] >= T``, and
while the order hold of section 6.2 lasts for (``o``, ``c``). The
counts step up at each admission, by one for every port of the pruned fanout,
and step down when a copy is delivered to the output buffer. The copies of a
cell lost with its input-buffer descriptor (section 6.2) leave the counts
together at its dequeue.

The verdict of a cell is taken in one cycle, its decision cycle ``D``. It
follows the last beat after the beat FIFO and, for a multicast cell, the
group lookup, and it is the cycle before the admission is reported to the
input buffer (``ib_enq_valid`` in the Jiuhua-XBAR Microarchitecture). At one
cell per slot, while no first beat of the port waits for a slot (section
4.1), ``D`` of a unicast cell is 5 cycles after the cycle in which its last
beat is accepted. ``D`` of a multicast cell is up to 15 cycles after that beat
when its lookup waits for the lookups of the other ports of its group-table
replica (``NUM_PORTS - 1``, and 5 at 4 ports), and a unicast cell right behind
such a cell that is admitted is decided up to 7 cycles after its own last
beat. The
pruning mask is recomputed once per SC, as listed in the table below, where
SC ``k`` is the SC that contains ``D``, counting the idle cycles of a
stretch with the SC they follow.

==================================  ==============================================================
Input of the verdict                Value used in cycle ``D``
==================================  ==============================================================
mask in phases 1 to 5 of SC ``k``   counts after the admissions decided up to the second-to-last
                                    cycle of SC ``k-2`` and the copies delivered in SC ``k-2``
                                    and earlier, with ``A_total`` and ``T`` from the same counts
mask in phase 0 of SC ``k``         the mask of phases 1 to 5 of SC ``k-1``
order hold in phases 1 to 5 of SC   a VOQ head of the (output, class) with epoch age 12 or more
``k``                               in any middle buffer in phase 2 of SC ``k-1`` (section 6.2)
port and class counts (4.2)         the cells of the port admitted at earlier decisions and not
                                    yet read for their copies
==================================  ==============================================================

A copy is delivered in the SC in which its output buffer allocates its slot,
the SC after its match. The cell being decided is never in the counts, so it
does not prune itself and does not count against the limits of section 4.2.
Only its own port's cells count against those limits, so cells decided in
the same cycle at other ports do not. A cell chosen by copy decision ``n``
(SC ``n``) is read for its copies in SC ``n+2`` and leaves the port and
class counts, and the XOFF counts of section 4.5, from phase 4 of SC ``n+2``.
A cell admitted in cycle ``D`` is in those counts from cycle ``D+3``, and the
next decision of the same port comes no earlier than ``D+4``. At a load that
the outputs can carry, no output is pruned.

4.5 XOFF
--------

``xoff[p*2+c]`` asks the line card to stop sending class ``c`` to ingress port
``p``. It rises when the cells of that class held in the input buffer of port
``p`` reach the on threshold of ``XOFF_THRESH`` and falls when they drop to the
off threshold. When the on threshold is at or below the off threshold, XOFF
is high while the count is at or above the on threshold. Either edge appears
within two slots (24 cycles) of the admission or departure that crosses the
threshold. XOFF is advisory, so cells
that arrive while it is high are still admitted under the rules of section
4.2. ``PORT_STATUS[1:0]`` shows the two bits.


5. Egress
=========

5.1 AXI4-Stream source
----------------------

Each egress port is an AXI4-Stream source that follows the AXI4-Stream
handshake and honors ``m_axis_tready`` on every beat. A cell is 8 beats with
``tlast`` on beat 7. While ``m_axis_tvalid`` is 0, ``m_axis_tdata`` holds the
last beat sent, or 0 after a core reset until the first beat of a cell. ``tuser`` is set on beat 7 when an uncorrectable error was
found in any word of the cell in the output buffer. Such a cell is still sent
in full. A port requests its cells from the output buffer at least 12 cycles
apart, which is the line rate, and its cell starts are at least 12 cycles
apart as well unless the previous cell was held up. A cell can wait at its
first beat for a credit, which happens only after a load of ``EG_CREDIT``
below the number of cells requested and not yet started (section 5.3),
``m_axis_tready`` can hold its beats, or a stretch of the slot grid (section
7.3) can delay its read from the output buffer. The next cell can then start
right after the last beat of the one before, and so can the cells after it
until the starts are back on the requests.

At each output the cells of one (input, class) leave in the order of their
copy decisions, and every admitted cell leaves exactly once at every output
of its pruned fanout, unless it is lost as listed in section 6.2. Cells of one
(input, class) with the same FCN leave in the order in which they entered the
switch, so the unicast cells of one (input, output, class) keep their order.
A cell of larger FCN can be decided before an earlier cell of smaller FCN.
The order between different inputs, and between the two classes, is set by
the scheduling below.

5.2 Class scheduling
--------------------

The high class has strict priority over the low class, except that the low
class goes first while its token count is at least 256 and it has a cell
ready. The token count gains ``EG_WEIGHT`` in the first cycle of every slot
of the slot grid (section 7), is capped at 512, and loses 256 (not below 0)
whenever a low-class cell is requested from the output buffer. With a weight
``w`` the low class gets at least ``w/256`` of the cell starts while it has
cells and credits. A weight of 0 gives strict priority once the tokens held
at the write are spent, so after a write of 0 the low class can still go
first on those tokens, for at most two cells.

5.3 Downstream credits
----------------------

Each port has an 8-bit downstream credit count per class. A cell takes one
credit of its class in the first cycle in which its first beat is presented
(``m_axis_tvalid`` 1 on beat 0), and its first beat is presented only while
that count is above 0. A one-cycle pulse on ``credit_return[p*2+c]`` adds one.
A write of ``EG_CREDIT`` loads both counts of its port at once, in the second
``clk`` cycle after the execute cycle of the write (section 8.1), because the
egress registers the load ahead of its registered AXI outputs. The counts are 0
after a core reset, so software must load them before the port can send a
cell, because downstream may still hold cells sent before the reset.

The count of one class after a ``clk`` cycle is given by the rule below, where
``base`` is the loaded value in the cycle of a load and the count otherwise.

    ``count' = min(255, base + return) - take``

``return`` is 1 when a pulse arrives in the cycle and ``take`` is 1 when a
cell of the class presents its first beat in the cycle. A cell presents its
first beat in the cycle of a load only when the loaded value is above 0, so
the count never goes below 0. A pulse lets a first beat be presented from the
next cycle on. A pulse that finds the count at 255 is lost.

A load replaces the count and does not cancel the returns still owed for
cells sent before it. Each of them adds one when it arrives, as any other
pulse does. Software that reloads a port while cells are outstanding must
therefore load the credits of the empty downstream buffer minus the cells
outstanding, and a load of 0 stops the port only until the next return. The
loaded value plus the returns still owed must never exceed 255.

5.4 Closing beat after a core reset
-----------------------------------

After a core reset and before its first cell, each egress port sends one beat
with ``tdata`` 0, ``tlast`` 1 and ``tuser`` 1. It closes a frame that the reset
cut off, so downstream discards that frame as bad. The closing beat uses no
credit, is not counted, and waits for ``tready`` like any other beat.


6. Performance and Loss
=======================

6.1 Targets
-----------

The switch meets the targets in the table below in locked slot operation.
Latency is measured from the first SC boundary after a cell is enqueued, that
is linked into its queue in the input buffer, to its first egress beat.

==================================  ==============================================================
Quantity                            Value
==================================  ==============================================================
Copy decisions and matches          one each every SC, none skipped
Uncontended unicast latency         constant, at most 48 cycles
Uncontended broadcast skew          all copies start egress within 12 cycles (0 by design)
Throughput at 0.95 output load      no drop, delivered rate within 1% of offered, Uniform and
                                    Two Ports patterns of "Achieving 100% Throughput in a
                                    Two-Stage Multicast Switch", section IV.A
==================================  ==============================================================

6.2 Loss points
---------------

Once admitted, a cell is never dropped for lack of room. Flow control holds it
back instead. Copies are lost only in the cases of the table below, and each
is counted.

==================================  ====================  ===========================================================
Uncorrectable error or event        Record                Effect
==================================  ====================  ===========================================================
input-buffer data at the copy read  ``CNT_LOSS``, bit 3   every copy of the cell is killed and never sent
input-buffer descriptor             bit 1                 the cell is lost at its dequeue and no copy is sent,
                                                          its copies leave the counts of section 4.4
middle-buffer data at the read      ``CNT_LOSS``, bit 3   the copy is killed and never sent
middle-buffer descriptor            ``CNT_LOSS``, bit 4   the copy is lost, and its sequence number is skipped by the
                                                          loss timer
copy behind a skipped number        bit 5                 the copy is discarded
output-buffer data                  ECC counters          the cell is sent with ``tuser`` set
==================================  ====================  ===========================================================

Bit numbers are interrupt causes (section 9.3). Ingress drops are listed in
section 4.3.

An output learns which (input, class) pair lost a copy, but not its number.
The pair starts to wait for that number in the first cycle in which the
output has counted the loss and a later copy of the pair has been delivered
to it (at the end of its delivery SC), or has been at the head of a VOQ for
``2 * NUM_PORTS + 3`` cycles. The number is skipped only when its copy has
left every middle buffer, which the output follows from the copies written
and delivered for it (architecture section 10.3). Copies of other inputs
written after the pair started to wait never delay the skip. When the pair is
the only one of its class at that output with a counted loss, the skip
(interrupt bit 4) comes at most 8 cycles after the latest of the following.

- The cycle in which the pair has waited ``LOSS_TIMEOUT`` cycles, or
  ``8 * NUM_PORTS`` if the register is smaller, counting the cycles in which
  it holds a later copy or has one at a VOQ head. The count restarts only
  when the pair's expected number steps.
- ``2 * NUM_PORTS`` cycles after every copy of the class for that output that
  the middle buffers held when the pair started to wait has been delivered,
  or stands behind a VOQ head that is either a later copy of the pair or a
  copy ahead of the expected number of another pair of the class. That other
  pair has no counted loss, and none of its copies has been delivered in the
  last 554 cycles (381 at 4 ports).
- 554 cycles (381 at 4 ports) after the last delivery of a copy of the pair,
  the release bound of architecture section 10.5.

Every copy also carries a stamp of its write into its middle buffer (see
below), and the output takes a buffer as clear for a waiting pair once its VOQ
head was written no earlier than the pair's oldest later copy seen at a VOQ
head. Copies of the class written after that later copy therefore never delay
the pair's skip, whatever input sends them, with two exceptions. A VOQ head
whose descriptor is uncorrectable never clears its buffer by its stamp, so
it can delay the skip until it has been delivered. A pair may have no later
copy seen at a VOQ head when none of its later copies has been at a head for
``2 * NUM_PORTS + 3`` cycles, and it then waits for every copy of the second
item above, whatever its stamp.

With counted losses on two or more pairs of a class at one output, a copy of
the class written before the pair's later copy can be a later copy of another
pair with a counted loss, and such a copy moves only after that pair's skip.
The pair's skip may therefore wait for the skips of the other pairs whose
missing copies were written before its own later copy. A drain started for
another pair of the class also takes a new snapshot for the pairs that it
covers, so copies written after a pair started to wait can then delay its
skip until they are delivered or stand behind a stuck head. In a chain of ``k``
such pairs, each of which counts its loss only after the skip before it, the
last skip can come about ``k * LOSS_TIMEOUT`` cycles after the first loss was
counted. When the shared slots of the class are full of held copies and no VOQ
head of the class is in order, the pair that owns the oldest head always
skips, and the others follow. Another pair may skip before it when none of the
copies that it waits for is in the middle buffer of that head.

No skip ever steps over a copy that is still queued, in delivery or not yet
written. A copy behind a skipped number (bit 5) is therefore seen only after
a fatal event or a fault that ECC did not detect. A core reset discards every
copy and restarts the sequence numbers, so it causes none.

The write order is kept per output and class in class SCs. A class SC of an
output and class is an SC in which at least one copy of that class is written
into a middle buffer for that output. The stamp of a copy is the number of
class SCs of its output and class since the core reset, up to and including
its write, modulo 2^20. Its epoch age is the number of epochs of 2^17 class
SCs of its output and class that have begun after its write, and stops at 15.
The output knows the write order of two copies of a class whose ages differ by
two or more, or by at most one while both are below 15, so it always knows
the order when one of them is 13 or younger. Time alone ages no copy.

Two rules keep a VOQ head from waiting while its class moves. The reserved
slot of an output and class goes round robin to the middle buffers whose
heads may take it, so a head that is in order gets it after at most
``NUM_PORTS - 1`` turns of the slot to other buffers. A turn ends when the
copy that holds the slot leaves the output buffer. A low-class head is aged
once its epoch age is 2, more than one epoch of its class after its write,
and it then takes first priority in the match like a high-class head. A
high-class head, or an aged low-class head, that holds the turn is granted
within ``NUM_PORTS`` SCs, plus ``NUM_PORTS`` SCs for each aged low-class
copy of the same middle buffer and output that goes first (Jiuhua-XBAR
Microarchitecture, sections 9.2 and 9.3). Until it is aged, a low-class head
can wait for high-class traffic on its middle buffer or output.

The order hold bounds every other wait. While a copy of an output and class
whose epoch age is 12 or more waits at the head of a VOQ, that output is
pruned from the fanouts of that class at ingress (section 4.4), so new cells
of the class for that output are dropped at admission (reason ADMIT of
section 4.3) or lose that copy. The copies already admitted are still
written, fewer than an epoch of class SCs, so no queued copy passes age 13,
the write order of every pair of copies that a skip compares is known, and
every counted loss is skipped within the bounds above. The hold ends when the
old copy leaves. It is reached only when a copy waits for more than 11 epochs
of its class (1.44 million class SCs), for example behind a pair that
loses hundreds of copies in a row, whose skips come one per
``LOSS_TIMEOUT``. ``NUM_PORTS`` pairs with one counted loss each, at the
largest ``LOSS_TIMEOUT``, skip within 1,058,064 cycles at 16 ports, at most
176,344 class SCs.

An uncorrectable link-array or free-list entry, or a descriptor
whose second copy (the fanout in an input buffer, the input number in a middle
buffer) is also uncorrectable, is fatal (interrupt bit 2), and the switch then
needs a core reset. After a fatal input-buffer descriptor the counts of
section 4.4 keep the copies of the lost cell. Between a fatal event and the
core reset the behaviour of the buffer that raised it is undefined. Cells
that pass through it may be lost, sent twice or sent with wrong data, and the
other ports may stall behind it. Only the register file keeps its specified
behaviour, so software must treat interrupt bit 2 as a request for a core
reset and should not rely on traffic until then.


7. Slot Sync
============

The slot grid runs free from reset. The first cycle after a core reset starts
SC 0, which is the first SC of a slot. ``slot_sync`` aligns the grid of this
switch with the other fabric planes.

``slot_sync`` passes a two-flop synchronizer, a rising-edge detector and the
output stage of the slot timer. The detection cycle of an edge is the cycle in
which the grid seen by the units shows it, 3 to 4 cycles after the input
rises. The input must stay high for more than one ``clk`` cycle and low for
more than one ``clk`` cycle. The position of a detected edge is
``p = 6 * second + phase`` in the detection cycle, where ``second`` is 1 in
the second SC of a slot and ``phase`` is the cycle within the SC (0 to 5). An
edge is aligned when ``p`` is 11, 0 or 1.

7.1 Lock
--------

A write of 1 to ``SLOT_CTRL.lock_req`` clears the locked bit and the
misaligned run, then waits for the next edge. If that edge has ``p`` = 0 the
grid is locked at once. Otherwise ``p`` idle cycles are inserted after phase 5
of the SC in progress, so the next slot starts exactly 12 cycles after the
detection cycle, and the locked bit (``STATUS[0]``) is set when the stretch
ends. Lock is exact, so an edge at ``p`` = 1 or 11 also stretches. The lock
edge is never counted as misaligned.

7.2 Misaligned pulses and realignment
-------------------------------------

Every other edge is checked, locked or not. A misaligned edge pulses the
misaligned event one cycle after detection (``CNT_MISALIGN``, interrupt bit
6) and adds one to the misaligned run, which saturates at 15. An aligned edge
clears the run. The grid does not move on a misaligned edge unless
``SLOT_CTRL.auto_realign`` is 1 and the run, counting this edge, has reached
``SLOT_CTRL.realign_count`` (0 acts as 1). The grid then realigns with a
stretch of ``p`` cycles, the run clears, and the locked bit is set when the
stretch ends. A run built up before automatic realignment was enabled counts.
A misaligned edge never clears the locked bit. Only a core reset and a lock
request clear it.

7.3 Stretch
-----------

A stretch lasts 1 to 11 idle cycles after phase 5 of an SC. The stretch event
pulses in its first idle cycle (``CNT_STRETCH``, interrupt bit 7). Slots are
only lengthened, and no SC is shortened or skipped. Edges detected during a
stretch, or while one is pending, are ignored. A stretch delays the cells in
flight across it by its length. The decision rate and the fixed latency of
section 6.1 hold for every SC that is not stretched.


8. APB Interface
================

8.1 Protocol and timing
-----------------------

The register interface is an AMBA APB slave with ``pready`` and ``pslverr``,
a 16-bit byte address and 32-bit data. Byte strobes are not supported, so
every write is a whole register. The request is sent to the core domain in
the setup cycle. ``pready``, ``pslverr`` and ``prdata`` are registered, are high
for one cycle at the end of the access, and ``prdata`` is 0 whenever
``pready`` is 0.

An access takes about 3 ``pclk`` plus 4 ``clk`` cycles plus synchronization. A
group-table access adds the time that the table takes to serve it. A new
access waits until the handshake of the previous one has finished. The read
wait states measured with a 600 MHz ``clk`` are listed in the table below.

===========  =============
pclk period  Wait states
===========  =============
10 ns        3
5 ns         4
3.6 ns       4
===========  =============

An access is launched at the ``pclk`` edge that ends its setup cycle, or, when
the handshake of the previous access has not yet returned to idle, at the
first later edge at which it has. The handshake is idle again at most 3
``pclk`` plus 4 ``clk`` cycles after the ``pready`` cycle of the previous
access. The execute cycle of a register access is the ``clk`` cycle that ends
at the fourth rising ``clk`` edge after the launch edge, counting only edges
strictly after it. A write takes effect at the ``clk`` edge that ends its
execute cycle, at least 2 ``pclk`` cycles before ``pready``. A read returns
the values of that execute cycle. W1P fields give a pulse of one ``clk`` cycle.

8.2 Error response
------------------

An access that fails completes with ``pslverr`` 1 and ``prdata`` 0 and changes
nothing. ``pslverr`` is returned in the cases below.

- The core domain is in reset (section 12.1).
- The address is not mapped. The unmapped addresses are those not word
  aligned, 0x044 to 0x0FC, offsets 0x18 and 0x1C of a port block, the port
  blocks at or above ``NUM_PORTS`` up to 0x3FFC, and 0xC000 and above.
- A write to a read-only register or to the active group-table window.
- A write of ``ECC_INJECT`` with an unknown target, or an array that the
  target does not have.
- A write of 1 to ``GT_COMMIT`` while the commit is busy (``STATUS[1]``) or
  the table is initializing (``STATUS[2]``).
- A shadow group-table write while the commit copy or the initialization runs.

Reads of write-only registers and of ``SLOT_CTRL.lock_req`` return 0 without
error. Unused bits read 0 and ignore writes.


9. Registers
============

Registers are 32 bits wide at word-aligned byte addresses. The access types
are RW (read and write), RO (read only, a write fails), WO (write only, reads
0), W1P (write 1 to pulse, reads 0) and W1C (write 1 to clear). Every register
returns to its reset value on a core reset. An APB reset leaves them
unchanged.

9.1 Identification and configuration
------------------------------------

The global configuration registers are listed in the table below.

=======  ================  =====  ===============  ======  ==========  ==================================================
Address  Register          Bits   Field            Access  Reset       Description
=======  ================  =====  ===============  ======  ==========  ==================================================
0x000    ``ID``            31:0   id               RO      0x4A580110  0x4A580100 + ``NUM_PORTS`` (0x4A580104 reduced)
0x004    ``CTRL``          0      age_enable       RW      0           enable the age override of the copy selector
0x004    ``CTRL``          6:4    cong_shift       RW      2           congestion factor 2^(v-3), section 4.4
0x008    ``AGE``           11:0   age_limit        RW      256         SCs a queue head waits before it is aged
0x008    ``AGE``           27:16  hold_limit       RW      64          consecutive age holds before the input is passed
0x00C    ``OUT_LIMIT``     6:0    high             RW      126         shared output-buffer slots the high class may hold
0x00C    ``OUT_LIMIT``     14:8   low              RW      126         shared output-buffer slots the low class may hold
0x010    ``LOSS_TIMEOUT``  15:0   cycles           RW      4096        loss timer, values below 8 x ``NUM_PORTS`` act as
                                                                       8 x ``NUM_PORTS`` (section 6.2)
=======  ================  =====  ===============  ======  ==========  ==================================================

9.2 Slot and status
-------------------

The slot control and status registers are listed in the table below.

=======  ================  =====  ===============  ======  ==========  ==================================================
Address  Register          Bits   Field            Access  Reset       Description
=======  ================  =====  ===============  ======  ==========  ==================================================
0x014    ``SLOT_CTRL``     0      lock_req         W1P     0           lock to the next slot-sync edge (section 7.1)
0x014    ``SLOT_CTRL``     1      auto_realign     RW      0           realign after a run of misaligned edges
0x014    ``SLOT_CTRL``     7:4    realign_count    RW      2           misaligned run that realigns, 0 acts as 1
0x018    ``STATUS``        0      locked           RO      0           slot grid locked
0x018    ``STATUS``        1      commit_busy      RO      varies      group-table commit in progress
0x018    ``STATUS``        2      init_busy        RO      varies      group table initializing after a core reset
0x018    ``STATUS``        3      fatal            RO      0           a fatal ECC event since the last core reset
0x01C    ``GT_COMMIT``     0      commit           W1P     0           commit the shadow group table (section 10)
=======  ================  =====  ===============  ======  ==========  ==================================================

``STATUS.commit_busy`` is 1 from the commit write until the copy of section
10 has finished. ``STATUS.init_busy`` is 1 from a core reset until both banks
of the group table hold 0. ``STATUS.fatal`` is set together with interrupt
cause 2, and only a core reset clears it, so it still shows that a reset is needed after ``INT_STATUS`` has been cleared and
``ECC_LOG`` has taken later events.

An output buffer also reports a fatal event, with its ECC source id, when its
list is found broken: an allocation finds no free slot, or the egress
requests a cell from an empty class queue. Neither can happen while the list
is sound (architecture section 10.6), so either follows an earlier
uncorrectable entry or a fault that ECC did not detect.

9.3 Interrupts and ECC
----------------------

The interrupt and ECC registers are listed in the table below.

=======  ================  =====  ===============  ======  ==========  ==================================================
Address  Register          Bits   Field            Access  Reset       Description
=======  ================  =====  ===============  ======  ==========  ==================================================
0x020    ``INT_STATUS``    9:0    causes           W1C     0           interrupt causes, table below
0x024    ``INT_ENABLE``    9:0    enables          RW      0           ``irq`` = OR of (``INT_STATUS`` & ``INT_ENABLE``)
0x028    ``ECC_LOG``       7:0    source           RO      0           source id of the last ECC event
0x028    ``ECC_LOG``       8      uncorr           RO      0           last event was uncorrectable
0x028    ``ECC_LOG``       9      fatal            RO      0           last event was fatal
0x028    ``ECC_LOG``       31     valid            RO      0           an ECC event has been logged
0x02C    ``ECC_INJECT``    7:0    target           WO      0           target id of the injection (unit and port)
0x02C    ``ECC_INJECT``    8      double           WO      0           with pattern 0: 1 = flip bits 1:0, 0 = flip bit 0
0x02C    ``ECC_INJECT``    11:9   array            WO      0           array of the target, table below
0x02C    ``ECC_INJECT``    23:16  pattern          WO      0           code bits 7:0 to flip, 0 = use ``double``
=======  ================  =====  ===============  ======  ==========  ==================================================

The interrupt causes are listed in the table below. A cause bit is set by its
event and cleared by a write of 1. ``irq`` is a level.

===  =====================  ==========================================================
Bit  Cause                  Event
===  =====================  ==========================================================
0    ECC corrected          a single-bit error was corrected, any source
1    ECC uncorrectable      an uncorrectable error, any source, fatal included
2    fatal                  an uncorrectable link or free-list entry, a descriptor and its second copy, or a broken output list
3    copy killed            a copy was killed by an uncorrectable data error
4    loss timeout           the loss timer skipped a sequence number
5    late copy              a copy arrived behind its expected number and was discarded
6    slot-sync misaligned   a misaligned slot-sync edge
7    SC stretched           a stretch started
8    age hold               the copy selector held a decision for an aged cell
9    ingress drop           a cell was dropped at ingress, any reason
===  =====================  ==========================================================

The ECC source and injection target ids are listed in the table below.

===============  ===========================
Id               Source or target
===============  ===========================
0x00             group table
0x10 + p         input buffer of port p
0x20 + m         middle buffer m
0x30 + o         output buffer of port o
===============  ===========================

Every error is reported once, by the source whose RAM holds it. The words of
a cell poisoned by an uncorrectable word at its input buffer are therefore
not reported again by the middle buffer that holds its copy. The poison mark
travels in the copy's descriptor, so if that descriptor is also
uncorrectable, the middle buffer cannot tell the poisoned words from its own
errors and reports them again.

``ECC_LOG`` holds the last ECC event. When several sources report in one
cycle, or one source reports several errors, the log keeps a fatal event over
an uncorrectable one over a corrected one, and then the lowest id. A fatal event sets ``ECC_LOG`` bits 8 and 9 and
interrupt bits 1 and 2.

The arrays that ``ECC_INJECT`` can reach are listed in the table below. A
write that names an array its target does not have fails with ``pslverr``.

=====  ==============  ======================  ===============================================
Array  Name            Targets                 Code word
=====  ==============  ======================  ===============================================
0      cell data       all                     one cell word, bits 7:0 are lane 0 data bits 7:0
                                               (group table: one entry, data bits first)
1      descriptor      input and middle buf.   fanout (input buffer), or write stamp, poison,
                                               input and sequence number (middle buffer), data
                                               bits first
2      link            input, middle and       next-cell pointer of a queue, data bits first
                       output buffers
3      free list       input, middle and       free cell number, data bits first
                       output buffers
4      second copy     input and middle buf.   fanout (input buffer), or input number (middle
                                               buffer), data bits first
=====  ==============  ======================  ===============================================

A second copy is checked only when its descriptor is uncorrectable, so an
error in the second copy alone is never reported.

A write of ``ECC_INJECT`` arms one array of one target. The next write of that
array stores its code word with the bits of ``pattern`` inverted in code bits
7:0, and the arm is then used up. When ``pattern`` is 0, bit 0 is inverted, or
bits 1 and 0 when ``double`` is 1. A pattern of one bit gives a corrected
error and a pattern of two bits an uncorrectable one when the entry is read.
Pattern bits above the width of the code word are ignored (the second copy of
a middle buffer is 6 bits wide in the reduced build). The write of the data
array is the cell word that is written first, and in the group table it is the
next software write of the shadow window, not the commit copy. In a middle
buffer the descriptor and second-copy arrays fire on the next copy that is
queued behind the head of its VOQ, because a copy that becomes the head at
once keeps its descriptor in flops and its entry is never read. In the input
buffer the free-list write is the read-out of a cell number, the release of
the slot of a dropped cell while the port already holds the slot of an
earlier dropped cell (section 4.1), or the sweep that fills the free list
after a core reset, and the entry is read when its cell is offered to ingress
again. Any other dropped slot goes to the next cell of the port without a
free-list write. Its link write is an enqueue behind the
tail of a nonempty queue, unless that tail leaves the queue in the same
cycle. In a middle buffer the free-list write is
the unlink of a delivered cell, and the entry is read when a copy is allocated
from it, which happens only after the first 128 cells since the core reset
have been handed out in ascending order (architecture section 8.1). In an
output buffer the
link write is the append of a cell behind the tail of a nonempty class queue,
unless that tail leaves the queue in the same cycle, and the free-list write is the return of a freed slot to the free ring. The
output buffer reads that link entry when the cell before it leaves the head of
its queue. It reads that free-list entry when the entry is at the head of the
free ring and no slot is waiting to be handed out, in phase 4 of an SC ahead of
the allocation that takes the slot. Ring entries are read only after the first
128 slots since the core reset have been handed out in ascending order
(architecture section 10.6). An array stays armed until
it is written, and arming it again before that has no further effect. An arm
that arrives in the cycle of that write arms the next write as well. Every
armed array uses the pattern of the last ``ECC_INJECT`` write, so software
should let one injection fire before it arms another array with a different
pattern.

9.4 Global counters
-------------------

The global counters are listed in the table below.

=======  ==================  =====  ======  =====  ====================================================
Address  Register            Bits   Access  Reset  Counts
=======  ==================  =====  ======  =====  ====================================================
0x030    ``CNT_MISALIGN``    31:0   RO      0      misaligned slot-sync edges
0x034    ``CNT_STRETCH``     31:0   RO      0      stretched SCs
0x038    ``CNT_HOLD``        31:0   RO      0      age holds of the copy selector
0x03C    ``CNT_ECC_CORR``    31:0   RO      0      corrected ECC errors, all sources
0x040    ``CNT_ECC_UNCORR``  31:0   RO      0      uncorrectable and fatal ECC errors, all sources
=======  ==================  =====  ======  =====  ====================================================

The group table and every input or middle buffer add one for every error
that they find, also when they find several in the same cycle. The group
table can find up to three in a cycle, in two lookups and a software read.
An uncorrectable link or free-list entry of an input or middle buffer is one
fatal error and adds one. A descriptor that is lost with its second copy adds
two, one for the uncorrectable descriptor and one for the fatal event. An
output buffer adds at most one per cycle to ``CNT_ECC_CORR``. An
uncorrectable list entry of an output buffer raises both its uncorrectable and
its fatal event, and it adds one. A broken output list (section 9.2) adds one
more, also when it is found in the same cycle as an uncorrectable entry.

9.5 Per-port configuration
--------------------------

The register block of port ``p`` starts at ``0x100 + 0x40 * p``. Its
configuration and status registers are listed in the table below.

======  =================  =====  ===============  ======  ==========  ================================================
Offset  Register           Bits   Field            Access  Reset       Description
======  =================  =====  ===============  ======  ==========  ================================================
0x00    ``PORT_CFG``       0      enable           RW      1           ingress port enable
0x00    ``PORT_CFG``       15:8   class_map        RW      0x0F        bit k is the class of priority k (1 = low)
0x04    ``PORT_LIMIT``     7:0    port             RW      128         input-buffer cells of the port, both classes
0x04    ``PORT_LIMIT``     15:8   high             RW      128         input-buffer cells of the high class
0x04    ``PORT_LIMIT``     23:16  low              RW      128         input-buffer cells of the low class
0x08    ``XOFF_THRESH``    7:0    high_on          RW      96          XOFF of the high class rises at this count
0x08    ``XOFF_THRESH``    15:8   high_off         RW      64          XOFF of the high class falls at this count
0x08    ``XOFF_THRESH``    23:16  low_on           RW      96          XOFF of the low class rises at this count
0x08    ``XOFF_THRESH``    31:24  low_off          RW      64          XOFF of the low class falls at this count
0x0C    ``EG_WEIGHT``      7:0    weight           RW      32          low-class minimum-share weight (section 5.2)
0x10    ``EG_CREDIT``      7:0    high             WO      0           high-class downstream credits to load
0x10    ``EG_CREDIT``      15:8   low              WO      0           low-class downstream credits to load
0x14    ``PORT_STATUS``    1:0    xoff             RO      0           XOFF per class, bit 0 high, bit 1 low
======  =================  =====  ===============  ======  ==========  ================================================

One write of ``EG_CREDIT`` loads both credit counts of the port. A cell whose
first beat is accepted before a write of ``PORT_CFG`` takes effect may take
the old or the new class map and enable bit, and every later cell takes the
new ones.

9.6 Per-port counters
---------------------

The per-port counters are listed in the table below. The ingress counters
count at ingress port ``p`` and the egress and loss counters at output ``p``.

======  =================  =====  ======  =====  =============================================================
Offset  Register           Bits   Access  Reset  Counts
======  =================  =====  ======  =====  =============================================================
0x20    ``CNT_ADMIT_H``    31:0   RO      0      admitted cells, high class
0x24    ``CNT_ADMIT_L``    31:0   RO      0      admitted cells, low class
0x28    ``CNT_DROP_H``     31:0   RO      0      high-class drops for ADMIT, EMPTY and GROUP_ECC
0x2C    ``CNT_DROP_L``     31:0   RO      0      low-class drops for ADMIT, EMPTY and GROUP_ECC
0x30    ``CNT_DROP_ERR``   31:0   RO      0      drops for HEADER, LENGTH, TUSER, NO_SLOT and DISABLED
0x34    ``CNT_TX_H``       31:0   RO      0      high-class cells sent at egress, bad ones included
0x38    ``CNT_TX_L``       31:0   RO      0      low-class cells sent at egress, bad ones included
0x3C    ``CNT_LOSS``       31:0   RO      0      copies killed plus numbers skipped by the loss timer
======  =================  =====  ======  =====  =============================================================

9.7 Counter behavior
--------------------

All counters are 32 bits, wrap, and are cleared by a core reset only. A read
does not clear them. A counter or status bit follows its event after the lag
given in the table below. A read whose execute cycle (section 8.1) is the
event cycle plus the lag, or later, sees the change, and ``irq`` changes in
the event cycle plus its lag.

=========  ==========================================================================
Lag (clk)  Register
=========  ==========================================================================
2          per-port counters, ``CNT_MISALIGN``, ``CNT_STRETCH``, ``CNT_HOLD``
3          ``CNT_ECC_CORR``, ``CNT_ECC_UNCORR``, ``ECC_LOG``, ``INT_STATUS``
4          ``irq``
=========  ==========================================================================

9.8 Group table windows
-----------------------

The group table is reached through the two windows in the table below. Entry
bits ``NUM_PORTS-1:0`` hold the fanout bitmap, where bit ``o`` selects output
``o``.

==========================  ======  ==============================================
Address                     Access  Content
==========================  ======  ==============================================
0x4000 + 4g, g < 4,096      RW      shadow entry of group ``g``
0x8000 + 4g, g < 4,096      RO      active entry of group ``g``
==========================  ======  ==============================================


10. Group Table Updates
=======================

Lookups always read the active bank, and software writes the shadow bank.
After a core reset both banks are initialized to 0 (``STATUS.init_busy``), so
every multicast cell is dropped as EMPTY until a group is written and
committed. To change groups, software writes the new bitmaps into the shadow
window and then writes 1 to ``GT_COMMIT``.

The commit swaps the banks at the next SC boundary, and every lookup sees
either the whole old table or the whole new one. The switch then copies the
new active bank into the new shadow, so the shadow again holds the active
contents.

The swap boundary is the first SC boundary after the commit write reaches
the core, which happens before the core acknowledges the access. It falls
after the ``pclk`` edge that starts the setup cycle of the ``GT_COMMIT``
write and at most one SC after the ``pclk`` edge that samples ``pready`` of
that write, unless a stretch lies between them. Each multicast cell is
looked up once, after its first beat is accepted and before its verdict cycle
``D`` (section 4.4), and the lookups of one port are made in the order of its
cells. A lookup made
before the swap boundary reads the old bitmap, and one made at or after it
reads the new bitmap. So for a committed rewrite of a group:

- a cell whose verdict cycle is before the setup cycle of the commit write
  has the old fanout,
- a cell whose first beat is accepted at least one SC after the ``pclk`` edge
  that samples ``pready`` of the commit write has the new fanout,
- every cell in between has the whole old or the whole new fanout, and once
  a cell of a port has the new fanout every later cell of that port has it.

``STATUS.commit_busy`` is 1 from the commit write until that copy
ends. The shadow cannot be written and no commit is taken while the copy or
the initialization runs (section 8.2), because the copy would overwrite the
write. Software waits for ``STATUS[2:1]`` to read 0 before it writes the
shadow.


11. Concurrent Requests
=======================

The outcome of every pair of requests that can meet on one address or
resource is given in the table below.

==========================================================  =========================================================
Requests                                                    Outcome
==========================================================  =========================================================
two ports look up one group in the same slot                both get the same bitmap, the order of service is free
lookup during a commit                                      the lookup sees the whole old or the whole new table,
                                                            split at the SC boundary where the banks swap
group rewritten and committed while its cells are queued    queued cells keep the fanout fixed at their admission,
                                                            later lookups use the new bitmap
shadow write during the commit copy or initialization       refused with ``pslverr``, the shadow is unchanged
commit during the commit copy or initialization             refused with ``pslverr``, no swap
APB access during a core reset                              completes at once with ``pslverr`` and ``prdata`` 0
credit pulse in the cycle a first beat takes a credit       both take effect, the count is unchanged
credit load and credit pulse in one cycle                   the count becomes the loaded value + 1
credit load and a first beat in one cycle                   the first beat is presented only if the loaded value
                                                            is above 0, and the count becomes the loaded value - 1
credit load while returns are owed                          every later pulse adds one to the loaded count
                                                            (section 5.3)
W1C clear and a new event of that bit in one cycle          the event wins, the bit stays 1
ECC events of several sources in one cycle                  each counter adds one per error as section 9.4 states,
                                                            ``ECC_LOG`` keeps the event chosen by the rule of section 9.3
slot-sync edge during a stretch or while one is pending     ignored
cells of several inputs for one output                      the order between inputs and between classes is free,
                                                            the order within one (input, class) is that of the
                                                            copy decisions (section 5.1)
==========================================================  =========================================================


12. Resets
==========

No port accepts a transfer while the logic behind it is in reset. When
``rst_n`` is 0 for at least two ``clk`` edges, the core domain is in reset
from the second ``clk`` edge at which ``rst_n`` is 0 to the fourth ``clk``
edge at which it is 1 again, and the cycle after that edge is the first cycle
of SC 0. ``s_axis_tready`` and ``m_axis_tvalid`` are 0 from
the moment ``rst_n`` falls until the core domain has left reset.
``s_axis_tvalid`` and ``m_axis_tready`` are ignored over the same interval, so
no beat is taken, sent or counted at a ``clk`` edge at which the port shows
``s_axis_tready`` or ``m_axis_tvalid`` as 0. While the
core domain is in reset ``xoff`` and ``irq`` are 0, ``credit_return`` and
``slot_sync`` are ignored, and APB accesses fail. An edge of ``slot_sync`` is
detected only after the input has been sampled low after the reset, so an
input that is high when the reset ends gives no edge until it falls and
rises again. ``xoff`` and ``irq`` fall
at edge ``A`` of section 12.1, so they keep their level while ``clk`` is
stopped. While the APB domain is in reset ``pready``, ``pslverr`` and
``prdata`` stay 0.

12.1 Core reset alone
---------------------

A core reset clears every queue, buffer and pointer, so every cell in the
switch is discarded without being counted. All registers and counters return
to their reset values. After the reset the following holds.

- The group table is re-initialized to 0 in both banks. ``s_axis_tready``
  stays low until that ends (``STATUS.init_busy``).
- Every egress credit count is 0 until software loads ``EG_CREDIT``.
- A cell in flight at an egress port is cut off. The port then sends the
  closing beat of section 5.4 before its first cell.
- A cell in flight at an ingress port is cut off as well. The first beat that
  the port accepts after the reset starts a new cell, so the rest of a cut
  cell whose source holds its next beat is dropped as LENGTH (section 4.3),
  and a source that holds beat 0 of a whole cell has that cell admitted.
- The slot grid restarts at SC 0 and is not locked.
- Sequence numbers restart at 0 on every (input, output, class).

The APB side follows the core reset through a two-flop synchronizer and a
four-phase handshake that holds the core in its reset state until the APB side
has seen it. The core domain therefore leaves a reset only after the APB side
has seen it, so ``pclk`` must run and ``presetn`` must be high for the core to
leave reset. The reset level sent to the APB side rises only after the echo of
the previous core reset has fallen, so every core reset is seen there on its
own. The edges that bound the failing window are given in the table below.
Edges are rising edges, and each is counted strictly after the event before
it.

======  ===============================================================================
Edge    Definition
======  ===============================================================================
``A``   second ``clk`` edge at which ``rst_n`` is 0
``R``   third ``clk`` edge after the third ``pclk`` edge after ``E`` of the previous
        core reset
``F``   third ``pclk`` edge after ``A``, or after ``R`` when ``R`` comes later
``E``   seventh ``clk`` edge at which ``rst_n`` is 1 again
``L``   second ``pclk`` edge after ``E``
======  ===============================================================================

An access whose setup cycle ends at ``F``, at ``L`` or at any ``pclk`` edge
between them completes with no wait state, ``pslverr`` 1 and ``prdata`` 0. An
access that is still waiting at ``F`` ends the same way at ``F``. An access
that completes before ``F`` returns the response of its execute cycle, also
when ``rst_n`` has fallen since, because the core keeps its response through
the reset. A write in
flight can land before ``A``, never after it, and no request from before a
core reset is carried out after it. The first access whose setup cycle ends
after ``L`` is launched normally, with the wait states of section 8.1, and
fails only for a reason of section 8.2. While the group table initializes,
that reason can be a shadow write or a commit.

``R`` comes after ``A`` only when ``rst_n`` falls again within about 3
``pclk`` plus 1 ``clk`` cycles of ``E`` of the previous reset. The APB side
then sees the end of the previous reset before the new one, and an access
launched in between waits and fails at ``F``.

``E`` holds when ``rst_n`` stays 0 for at least 4 ``pclk`` cycles after
``A``, and after ``R`` when ``R`` comes later. After a shorter pulse the core
leaves its reset state 3 ``clk`` cycles after the APB side has seen the pulse,
so ``E`` can come later. ``E`` lies 6 to 7 ``clk``
cycles after the release, and the first edge after ``L`` lies 2 to 3
``pclk`` cycles after ``E``. The time from the release of ``rst_n`` to the
first ``pclk`` edge at which a setup cycle can end with a working access is
therefore 6 to 7 ``clk`` plus 2 to 3 ``pclk`` cycles, for any clock ratio. The
table below gives it for the ratios of section 8.1.

===========  ==================
pclk period  time after release
===========  ==================
10 ns        30 to 41.7 ns
5 ns         20 to 26.7 ns
3.6 ns       17.2 to 22.5 ns
===========  ==================

In a simulation with ideal clocks the rule is exact. In silicon a
synchronizer that samples an edge within its settling time can resolve one
cycle late, so an access whose setup cycle ends at the ``pclk`` edge after
``L`` can still fail, ``A`` and ``E`` can move by one ``clk`` cycle, and
``R`` can move by one cycle of either clock.

12.2 APB reset alone
--------------------

An APB reset leaves the traffic, the registers, the counters and the
interrupt untouched. While it lasts no access is launched and ``pready``
stays 0. It ends at the third ``pclk`` edge at which ``presetn`` is 1, so the
first access can be launched at the fourth.

An access in flight gets no ``pready``. It is carried out exactly once when it
was launched (section 8.1) before ``presetn`` fell, and not at all otherwise.
Its launch is certain when its setup cycle ended before ``presetn`` fell and
started at least 3 ``pclk`` plus 4 ``clk`` cycles after the ``pready`` cycle of
the access before it. Its launch is excluded when ``presetn`` fell before the
end of its setup cycle. Between the two, software reads the register back to
learn the outcome.

The first access after the reset works and fails only for a reason of
section 8.2. It is launched at the fourth ``pclk`` edge at which ``presetn``
is 1, or later while the handshake of the abandoned access is still running.
That handshake is idle at most 6 ``pclk`` plus 8 ``clk`` cycles after
``presetn`` falls, plus the group-table service time when the abandoned
access was a group-table access. From its launch the access takes the wait
states of section 8.1.
