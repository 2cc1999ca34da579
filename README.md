# Jiuhua-XBAR

Jiuhua-XBAR is a 16-by-16 multicast cell switch element for 256-byte cells at
102.4 Gb/s per port, with an internal speedup of two, 4,096 multicast groups and
two traffic classes. It is built as two stages after "Achieving 100% Throughput
in a Two-Stage Multicast Switch": a copy crossbar that turns each multicast cell
into unicast copies in one scheduling cycle, and a combined input-output queued
crossbar that delivers them. The RTL is hand-written Verilog-2005.

```
            +-----------+   +-----+   +---------+          +--------+   +------------+   +--------+
 s_axis x16 | ingress   |-->| IBM |-->|  copy   |--------->| middle |-->|  delivery  |-->| egress |--> m_axis x16
 ---------->| hdr check |   | x16 |   | crossbar|  16 x 16 | buffer |   |  crossbar, |   |  x16   |
            | admission |   | FCN |   | 16x16   |  copies  |  x16   |   | resequencer|   | strict |
            +-----+-----+   |queue|   +----^----+          | 32 VOQ |   |  + out buf |   | + share|
                  |         +--+--+        |               +---+----+   +-----+------+   +---+----+
            +-----v-----+      |     +-----+------+            |              |              |
            |group table|      +---->|copy selector|        +---v-----+        |         credits, XOFF
            | shadow    |            | LFCNF +     |        | matcher |<-------+ credits
            | + commit  |            | allocator   |        |wavefront|
            +-----------+            +-------------+        +---------+
   slot timer (12-cycle slot, two 6-cycle scheduling cycles)   APB registers, counters, ECC log, interrupts
```

## Features

- 16 ingress and 16 egress AXI4-Stream ports of 256 bits, 8 beats per cell, a
  16-byte header with CRC-8, per-port class map, unicast or 4,096 multicast
  groups with hitless shadow-and-commit updates.
- Input buffers of 128 cells per port with 32 linked queues (16 FCN levels by 2
  classes) and age stamps.
- Largest-FCN-first copy selection with per-input fallback, computed exactly in
  at most four capacity-halving segments, one decision every 6 cycles.
- Uniform middle-buffer allocation with 12-bit sequence numbers per (input,
  output, class) and a 16 x 16 replicating crossbar of 576-bit words.
- 16 middle buffers of 128 cells in 32 virtual output queues, one write and one
  read per scheduling cycle from single-port RAM.
- Wrapped-wavefront stage-two matching (maximal by construction) with class
  priority and output-buffer credits, one reserved slot per class for in-order
  copies.
- Per-output resequencer with a 128-cell output buffer, kill tokens and a loss
  timer; egress with strict priority, a low-class minimum share and downstream
  credits.
- Descriptors, links and free lists of the input, middle and output buffers in
  two-port register files (`jx_tp_ram`), each entry with its own SEC-DED.
- SEC-DED on every buffer, list and table, error injection, ECC log,
  interrupts and a fatal flag kept until the core reset;
  slot-sync lock with a two-flop synchronizer; APB register file in its own
  clock domain.

The specification is in doc/ (interface.rst, architecture.rst,
design_review.rst, test_plan.rst). The software register header is
sw/jx_regs.h.

## Building and testing

The tools are those of the rtl-flow machine image: Verilator 5.052, slang,
Yosys 0.69 with read_slang, SymbiYosys, g++ and GNU make. `.ci/run` installs
the Debian package ccache where it is missing. `make model` also needs rumur
(Debian package rumur), and `make synth` the OpenROAD flow scripts in
`$FLOW_HOME`.

The test command is `make lint elab test formal coverage mutants`. `.ci/run`
runs these targets side by side, each with its own log, result and time, and
then prints the logs in that order and one line that counts the passed and
failed targets. The targets are listed in the table below.

| command | what it does | in CI |
|---|---|---|
| `make lint` | Verilator -Wall and slang on the full and reduced builds | yes |
| `make elab` | Yosys structural checks (no latch, loop, undriven or multiply driven net) on both builds | yes |
| `make test` | model self-tests with the reference paper's worked example, the copy selector and output testbenches, and the top-level tests at 16 and 4 ports | yes |
| `make formal` | SymbiYosys proofs of the FIFO, slot timer, matcher, copy selector and its tail, middle buffer, input buffer and resequencer at small sizes | yes |
| `make coverage` | line, branch and cover-point coverage of the 4-port top level and the unit testbenches | yes |
| `make mutants` | the deliberate one-line faults of dv/mutants/mutants.tsv against their tests | yes, every row |
| `make model` | Murphi models of the ordering and credit protocol | no |
| `make synth`, `make synth-top`, `make pnr`, `make pnr-report` | ASAP7 synthesis with timing of one unit or of the whole jx_top, layout of the reduced build unit by unit, and its sign-off figures | no |
| `make gate` | the reduced netlist in the top-level harness and in the Icarus reset check | no |

In CI, `make test` builds the 16-port top level first and starts its runs,
longest first, as soon as the build is done, while the model, unit and 4-port
tests run beside them at a lower priority. Lint, elab, formal and coverage
start at the same time, and the mutant builds start when lint and elab are
done. The 16-port build of `make test` is the only full-size Verilator build,
and every Verilator build compiles through ccache, so a mutant recompiles only
the files that its line changes. The mutant run takes its baseline (the
unmutated design passing each named test) from the coverage runs, which are
the same tests on the same seeds, and waits for them at its end.
The last clean-clone run of `.ci/run` (commit f95e8f7, empty HOME) passed
all six targets in 1,466 s on the 8-core machine with nothing else running.
The run of commit 8a6a9e5 (six tests fewer) took 1,738 s, while a layout of
jx_output ran beside it for its first 21 minutes. Each target's time, side
by side, is given below.

| target | time (s), f95e8f7 idle | time (s), 8a6a9e5 beside a layout |
|---|---|---|
| `make lint` | 123 | 102 |
| `make elab` | 309 | 331 |
| `make test` | 1,409 | 1,590 |
| `make formal` | 513 | 599 |
| `make coverage` | 1,118 | 1,431 |
| `make mutants` | 1,157 | 1,407 |

The reduced build sets `JX_NUM_PORTS` to 4 through rtl/jx_reduced.f.

## Measured results

The figures below were measured in this tree with the commands named in each
row, on the full 16-port build unless a row says otherwise. The targets are
the customer's.

| figure | target | measured | measured by |
|---|---|---|---|
| delivered / offered, Uniform pattern (mean FCN 8), load 0.95, 200,000 cycles | no drop, within 1% | 0.9994, no drop | `make tb-run-tput_uniform` |
| delivered / offered, Two Ports pattern, load 0.95, 200,000 cycles | no drop, within 1% | 0.9997, no drop | `make tb-run-tput_two_ports` |
| scheduling cycles not 6 cycles long, or without a decision and a match, over both runs | 0 | 0 of 74,682 | the same two targets |
| uncontended unicast latency, first SC boundary after the enqueue to the first egress beat | equal for all, at most 48 cycles | 39 cycles for all 200 cells | `make tb-run-latency` |
| broadcast skew of first egress beats | at most 12 cycles | 0 cycles over 40 cells | `make tb-run-bcast_skew` |
| top-level tests, 16 ports | all pass | 54 of 54 pass | `make tb-test TB_SIZES=16` |
| top-level tests, 4 ports | all pass | 54 of 54 pass | `make tb-test TB_SIZES=4` |
| worst setup slack at 600 MHz, slow corner, before placement, every unit on its own under the port budgets | at least 0 | +26.1 ps (jx_mid_buf) at worst, per unit below | `make synth SYN_TOP=<unit> SYN_SIZE=full` |
| worst setup slack at 600 MHz, slow corner, ideal clocks, the whole full-size jx_top | at least 0 | +111.6 ps, 0 failing endpoints | `make synth-top` |
| worst setup slack at 600 MHz, slow corner, ideal clocks, the whole reduced jx_top, core reset release included | at least 0 | +239.6 ps, 0 failing endpoints | `make synth-top SYN_SIZE=reduced` |
| line coverage of rtl/*.v, 4-port top level and unit testbenches | at least 90% | 98.9% (2,335 of 2,361) | `make coverage` |
| branch coverage, the same runs | at least 90% | 98.4% (930 of 945) | `make coverage` |
| test plan cover points hit | all 25 | 25 | `make coverage` |
| mutant rows of dv/mutants/mutants.tsv caught | all 30, at most 2 waived | 30 killed | `make mutants` |

The enqueue of a cell is the cycle in which its input buffer links it into its
queue. Every figure of the table except the synthesis rows comes from the
clean-clone CI run of commit f95e8f7. There every one of the 30 mutant rows
was killed, m36 by `ib_ring_laps`.

### Synthesis of the full build

Every unit of the 16-port build is synthesized on its own by `make synth
SYN_TOP=<unit> SYN_SIZE=full SYN_CORES=2`, from the one syn/config.mk and
syn/constraints.sdc of the layout. The clock is 600 MHz (1,667 ps). The RAM
wrappers map every cell store and table over 4,096 bits to fakeram7 macros
and every list array to fakeregfile_128x64 macros. Slack is taken at the
slow (SS) corner with ideal clocks before placement, and only data paths are
timed, because the reset net is not yet buffered.

The port delays are budgets that add up to the clock, so a path that crosses
from one unit into the next is timed in full by the two unit runs. Every unit
output must be valid 400 ps after the clock (output delay 1,267 ps), and every
unit input arrives 500 ps after the clock (input delay 500 ps), which leaves
100 ps for the wire and the small OR of the head reports at the top level.
Every unit output comes from a flop, the corrected cell words of the three
buffers (`rd_word*`, `dl_word*` and `eg_word*`) included, so these budgets
hold for every port. doc/architecture.rst section 2.4 gives the rule. `make synth` writes the worst setup and hold slack to
build/syn/<unit>_full_slack.txt and lists in build/syn/<unit>_full_budget.txt,
with its setup and hold slack, every output port that misses its budget or
its minimum delay or is reached from an input through logic. Feed-throughs
are found in the netlist, so one that the SDC declares false (the reset gate
of `m_axis_tvalid` and `s_axis_tready`) is listed as well, marked `false`
with its slack once the exception is lifted, and is not counted. The target
fails on negative setup slack, on a counted row and on a missing report
line. No row below except jx_ctrl has a counted row. The results
are listed in the following table.

| unit | worst setup slack (ps) | standard cells | RAM macros | budget list | measured by |
|---|---|---|---|---|---|
| jx_copy_sel | +241.2 | 76,735 | 0 | 0 | `make synth SYN_TOP=jx_copy_sel SYN_SIZE=full` |
| jx_matcher | +291.4 | 58,246 | 0 | 0 | `make synth SYN_TOP=jx_matcher SYN_SIZE=full` |
| jx_alloc | +205.2 | 249,571 | 0 | 0 | `make synth SYN_TOP=jx_alloc SYN_SIZE=full` |
| jx_mid_buf | +26.1 | 18,675 | 39 | 0 | `make synth SYN_TOP=jx_mid_buf SYN_SIZE=full` |
| jx_output | +73.8 | 56,001 | 38 | 0 | `make synth SYN_TOP=jx_output SYN_SIZE=full` |
| jx_ibm | +37.0 | 41,665 | 40 | 0 | `make synth SYN_TOP=jx_ibm SYN_SIZE=full` |
| jx_group_table | +265.5 | 3,148 | 8 | 0 | `make synth SYN_TOP=jx_group_table SYN_SIZE=full` |
| jx_egress | +266.4 | 24,120 | 0 | 0 | `make synth SYN_TOP=jx_egress SYN_SIZE=full` |
| jx_ingress | +202.3 | 13,631 | 0 | 0 | `make synth SYN_TOP=jx_ingress SYN_SIZE=full` |
| jx_ctrl | +264.4 | 32,833 | 0 | 34 | `make synth SYN_TOP=jx_ctrl SYN_SIZE=full` |
| jx_cong | +300.8 | 15,235 | 0 | 0 | `make synth SYN_TOP=jx_cong SYN_SIZE=full` |
| jx_slot_timer | +212.0 | 308 | 0 | 0 | `make synth SYN_TOP=jx_slot_timer SYN_SIZE=full` |

Three units were timed again with the hold figures, with the setup slack and
cell counts of the table above. Their results are listed in the following
table.

| unit | worst hold slack (ps) | false rows | measured by |
|---|---|---|---|
| jx_slot_timer | +47.8 | none | `make synth SYN_TOP=jx_slot_timer SYN_SIZE=full` |
| jx_ingress | +47.8 | `s_axis_tready` from `rst`, -230.9 ps setup, +112.6 ps hold | `make synth SYN_TOP=jx_ingress SYN_SIZE=full` |
| jx_egress | +47.8 | `m_axis_tvalid` from `rst`, -327.8 ps setup, +184.0 ps hold | `make synth SYN_TOP=jx_egress SYN_SIZE=full` |

The ECC event counts of the input and middle buffers (doc/architecture.rst
section 14) changed both units after the table above was measured. On that
RTL `make synth SYN_SIZE=full` gave +20.6 ps for jx_ibm (41,929 cells, sc_phase
to the macro address of bank 2, a path the change did not touch, which gave
+53.0 ps on commit 03de685 in the same run conditions), +41.1 ps for jx_mid_buf
and +264.4 ps for jx_ctrl (32,814 cells). The rows of jx_group_table, jx_egress
and jx_ctrl above were measured after the fixes of review section 5, and the
hold slack of jx_group_table is +43.7 ps.

Under the budgets four units needed changes. The egress now drives its AXI
outputs and `ob_req` from flops, the ingress registers `s_axis_tready` and its
take of a free slot, the group table registers its lookup grant, and the
matcher drives the match straight from its result registers. Each of these
had a path from an input port to an output port, which no budget can time.
The middle buffer drives `reserve_ok` from flops and leaves the VOQ granted
in the current SC to the matcher's own mask, and it takes the phase of its
word outputs from a register. These changes added no stage to the cell
path. A write of `EG_CREDIT` now takes effect one cycle later (interface
section 5.3).

The middle and output buffers register their corrected words (`dl_word*` and
`eg_word*`) behind the SEC-DED decoder, as the input buffer already did, and
drive word b in phase b+2. After clock tree synthesis the macro clock arrives
about 140 ps after the clock of the flops, and the first layout of the
reduced jx_mid_buf showed that a word driven straight from the decoder misses
its budget there. The output buffer writes each delivered word into its bank
in the cycle it arrives, so its bank phases are unchanged, and it decodes the
address select of each bank from a phase register. The register adds one
cycle to the cell path, so the unicast latency is 39 cycles and the
broadcast skew stays at 0 (`make tb-run-latency` and
`make tb-run-bcast_skew`). In the rows above, the worst path of jx_mid_buf is
`reserve_ok` and that of jx_output is `eg_avail`, both core outputs that
these changes did not touch.

The list arrays of the input, middle and output buffers are in register
files, which took the standard cells of jx_ibm from 80,479 to 41,665, of
jx_mid_buf from 58,554 to 18,942 and of jx_output from 64,010 to 55,782.
Before the change the four arrays (flops, write enables and read
multiplexers) were 47% of the cells of the input buffer at 16 ports and 45%
at 4, so most of that unit is its ingress skid FIFOs, its read register and
decoder and its queue state. In the middle buffer they were 69% at 16 ports
and 76% at 4. These shares were measured with Yosys, mapped to ASAP7 cells,
on the unit and on the same array code in a module of its own.

The whole 16-port jx_top is synthesized in parts and timed whole by
`make synth-top SYN_CORES=2`. Each of the twelve distinct units is
synthesized once on its own, as by `make synth`, and jx_top is synthesized
with the units as black boxes. The netlists are joined into
build/syn/jx_top_full_hier.v, in which the 87 unit instances refer to the
twelve unit modules. A unit netlist is reused when the digest of its sources
in build/syn/<unit>_full_rtl.txt is unchanged. OpenSTA times the joined
netlist at the slow corner with ideal clocks under syn/constraints_top.sdc,
whose delays apply at the ports of jx_top only, so every path between two
units, the head-report ORs of jx_top included, is timed in full. The AXI,
flow-control and interrupt ports take the core budget of
doc/architecture.rst section 2.4, and the APB ports keep the values of the
unit runs in the pclk domain. The target fails on negative slack, on an
unlinked cell or port and on a missing report line. The run was made on the
RTL of commit fcefb63, before the change to the input buffer's link
injection arm (9c8a875), and its results are listed in the table below.

| figure | value |
|---|---|
| standard cells and macros | 2,908,087, of them 1,880 RAM macros |
| worst setup slack, clk | +111.6 ps (sc_phase of the slot timer to the macro address of an input buffer) |
| total negative slack and failing endpoints, clk | 0.0 ps, 0 |
| worst setup slack, pclk | +6,740.0 ps |
| peak memory and run time of the timing run | 9,654 MB, 3 min 50 s |
| synthesis of all 13 parts | about 46 minutes, jx_alloc the longest (16 minutes, 1.9 GB) |

The reduced jx_top was timed in the same way by `make synth-top
SYN_SIZE=reduced SYN_CORES=2`. The run also times the release of the core
reset. jx_top drives the `rst` input of every unit instance from a flop of
its own (doc/architecture.rst section 2.5), so the release is timed from
the synchronizer to these stage flops with a full cycle, from each stage
flop to its unit's `rst` input against the 500 ps input budget of the unit
runs, and on to every flop behind it. Its paths to the
reset-gated valid and ready outputs are reported on their own line and not
counted, because syn/constraints.sdc declares them false. The results are
listed in the table below.

| figure | value |
|---|---|
| standard cells and macros | 491,989, of them 476 RAM macros |
| worst setup slack, clk | +239.6 ps (`out_valid_reg` of an egress through the reset gate of jx_top to `m_axis_tvalid`) |
| total negative slack and failing endpoints, clk | 0.0 ps, 0 |
| release from the synchronizer to the 27 stage flops | 206.6 ps after the clock, +1,430.1 ps setup slack, 145.4 ps slew, one INVx1 for the 27 D pins |
| release from the stage flops to the unit `rst` inputs | 94.9 ps after the clock, +405.1 ps against the 500 ps budget, 82 loads in the units, at most 6 behind one input |
| worst setup slack of the release to every flop in the units | +999.7 ps, 0 failing endpoints |
| release to the 8 reset-gated outputs, declared false | +47.1 ps |
| peak memory and run time of the timing run | 1,771 MB, 1 min 18 s |

Before the stage flops (commit 5598cb2, RTL of 03de685) the same run gave
+266.4 ps at clk, and one INVx1 drove the `rst` inputs of all 27 units
(82 loads) with 317.0 ps arrival and 474.6 ps slew. Synthesis of all 13
parts took 14 min 31 s, and a run that reuses them takes under 2 minutes.

The full-size run above was made before the release was timed and before
the stage flops.

The timing run needs about 10 GB free, and `SYN_STA_MEM_GB` (12 by default)
stops it before the machine swaps. An earlier flat synthesis of the whole
jx_top (`make synth SYN_TOP=jx_top`), made before the register files, was
stopped by the kernel at 9.4 GB after 54 minutes in Yosys.

### Layout of the reduced build

The 4-port build is laid out unit by unit with `make pnr`, from one
syn/config.mk and one syn/constraints.sdc. The whole reduced jx_top is past
40,000 cells, which is why it is not laid out in one piece. The clock is
600 MHz (1,667 ps) at the ASAP7 WC and BC corners, the APB ports are timed in
their own pclk domain, and every port has separate minimum and maximum
delays.

Each port of a unit faces a flop of a neighbouring unit on the same clock
tree, so the port delays are taken from the clock arrival at one of the
unit's own flops (`-reference_pin`). The minimum delays are one budget. A
driving unit holds its outputs for 40 ps after its clock arrives (minimum
output delay -40 ps), and a receiving unit assumes the same (minimum input
delay 40 ps). The maximum delays follow the port budgets of the synthesis
section below. The rows of this table on commits e39a133 and a8eb416 were laid
out under the earlier maximum delays of 500 ps on both sides, and have not
been laid out again under the budgets. jx_slot_timer was laid out again
under the budgets on commit 03de685, in 12 minutes. The earlier
constraints took a 50 ps minimum input delay from the ideal clock edge, so
after clock tree synthesis every input path had to cover the unit's whole
insertion delay (125 to 150 ps at WC in jx_matcher and 229 to 261 ps in
jx_egress). The hold repair of jx_egress then stopped at the flow's buffer
limit of a fifth of the instance count, with 4,153 endpoints failing and
-119.1 ps worst hold slack.

`make pnr` runs OpenROAD with three threads (`PNR_CORES`), and the
router's memory and times below are taken from its step logs. In the units
without macros, the memory of the detailed router grows with the cell
count. Its peak was 1.3 GB for jx_slot_timer (329 cells) and 2.5 GB for
jx_matcher (4,605 cells), which is about 1.2 GB plus 0.3 MB per cell. The
6.9 GB that jx_egress (22,654 cells) had reached in its first routing
iteration lies on the same line, so its memory is that of its size and not
a fault of its layout. A large die costs memory and time as well. The die
of jx_group_table is sized by its eight RAM macros (265 um on a side for
1,819 cells), and its detailed routing needed 6.9 GB and 44 minutes.

The run time of jx_egress was the problem. The earlier layouts ran the
router with four threads on the shared machine, but it got only 1.0 to 1.8
cores of CPU time. Run at nice 5 with three threads, jx_matcher got 1.9
cores, its detailed routing step took 12.8 minutes instead of 26.6, and its
whole flow 26 minutes. Most of the routing time is spent in the router's
first two iterations (8.9 of 10.8 minutes). At the same rate per cell,
jx_egress needs about two hours and 8 GB, so it must be started with that
much time and memory free. Its clock tree synthesis and global routing
passed with the present constraints (commit 24834bf), with no setup or hold
violation at either corner, +148.6 ps worst setup slack (WC) and +25.2 ps
worst hold slack (BC).

The figures below are printed by `make pnr-report`, which also checks that
every port other than a clock has both a minimum and a maximum delay in the
final constraints. The first layout of jx_ctrl (commit e39a133) missed the BC
hold figure by 3.8 ps. syn/config.mk now repairs hold to 20 ps above zero
(`HOLD_SLACK_MARGIN`), and the second layout, under the port budgets, met it
with +18.6 ps. Each row names the commit its unit was laid out on. The
jx_copy_sel row has the LFSR of the pointer step, and the jx_cong row has
the budget and the cap of the present threshold.

| unit | commit | standard cells | macros | cell area (um2) | WC setup / hold slack (ps) | BC setup / hold slack (ps) | router DRC | unrouted nets |
|---|---|---|---|---|---|---|---|---|
| jx_slot_timer | 03de685 | 330 | 0 | 41.8 | +175.2 / +46.3 | +300.3 / +21.1 | 0 | 0 |
| jx_matcher | e39a133 | 4,605 | 0 | 594.3 | +343.8 / +56.1 | +505.3 / +32.1 | 0 | 0 |
| jx_group_table | e39a133 | 1,819 | 8 | 27,308.1 | +201.2 / +85.3 | +449.3 / +20.3 | 0 | 0 |
| jx_ctrl | cd2349d | 10,600 | 0 | 1,673.1 | +181.7 / +49.8 | +297.3 / +18.6 | 0 | 0 |
| jx_copy_sel | a8eb416 | 4,776 | 0 | 646.1 | +430.1 / +55.5 | +821.7 / +17.1 | 0 | 0 |
| jx_cong | a8eb416 | 2,608 | 0 | 377.0 | +600.5 / +25.2 | +911.0 / +17.7 | 0 | 0 |
| jx_ingress | 729d0ba | 13,844 | 0 | 2,123.8 | +137.0 / +62.2 | +279.1 / +18.2 | 0 | 0 |
| jx_mid_buf | fcefb63 | 17,630 | 39 | 16,086.9 | +51.9 / +78.0 | +257.5 / +13.2 | 0 | 0 |

The allocator has 4,759 pins on about 2,200 um2 of cells, so its die is
sized for the pin perimeter (15% utilization) rather than for its cells. Its
second layout (the first stopped at pin placement) ran on commit cd2349d
under the port budgets. It passed clock tree synthesis and global routing
with no setup violation (+201.5 ps at WC after global routing), but its
detailed routing left 11,177 violations after the first of up to 64
iterations, at 9.7 GB, and was stopped after 47 minutes in the router so
that the middle buffer could be laid out. It is listed as a miss.

Before their list arrays moved into register files, jx_ibm (about 64,000
cells per port) and jx_mid_buf (about 50,000) were past what this machine
could route beside other work. With the arrays in `jx_tp_ram` macros the
full-size units synthesize to 41,665 and 18,675 standard cells (see the
synthesis table). The first layout of the reduced jx_mid_buf (commit
be17c01, 16,749 standard cells and 39 macros on a 198 um die at 41%
utilization) stopped in clock tree synthesis. Its corrected words, driven
straight from the decoder, missed their budget at WC by 425.6 ps after
repair, because the macro clock arrived up to 140 ps after that of the flops
and the wires crossed the die. The hold repair then put 3,785 buffers on the
write-data pins of the cell-store macros, and detailed placement could not
place them (DPL-0036), because with a 2 um halo the rows stop at the pin edge
of every macro.

The middle and output buffers now register their corrected words
(doc/architecture.rst section 2.4), and syn/config.mk gives every macro a
4 um halo, which leaves rows between neighbouring macros for the clock and
hold buffers of their pins. With these, the second layout of jx_mid_buf
(commit fcefb63 with the halo of 729d0ba) meets every figure, as listed in
the table above. Clock tree synthesis put 1,527 hold buffers in place, and
the detailed router reached 0 violations in its fourth iteration after 67
minutes, at a peak of 13.9 GB. After routing the macro clocks arrive 244 to
318 ps after the clock input at WC and the flop clocks 298 to 343 ps.
TritonCTS builds only one level of tree over the macros, so their clocks
are not balanced. Clock tree settings were tried on the unit before its
words were registered (cluster size and diameter, buffer distance, routing
layers and a 5 um halo), and only the 4 um halo was kept, because detailed
placement passed with it and the stock clock tree. The whole flow took 88
minutes.

jx_output and jx_ibm have not been laid out to the end with their register
files. The first layout of jx_output (commit fcefb63 with the 4 um halo) was
stopped after clock tree synthesis, so that the CI run had the machine to
itself. Its delivered words are written into its banks straight from the
input ports, like the copies of the middle buffer (doc/design_review.rst,
R3-12). After the clock tree, 14 setup endpoints were repaired to 0
violations, and 272 hold endpoints (-31.5 ps at worst, at the macro address
and write-data pins) took 765 hold buffers, which detailed placement placed
with 33,485 cells in all. The same layout was then resumed from its
placement (jx_output is unchanged since fcefb63). After global routing one
endpoint failed setup at WC, the corrected-event flop `evt_ecc_corr` from
`rd_pipe_bank_reg` (-16.1 ps). Its detailed routing had 8,099 violations
after the first iteration, which took 83 minutes on the shared machine at a
peak of 17.6 GB, and it was stopped in the second iteration so that the CI
run had the memory. This is the second attempt, and jx_output is listed as
a miss.

The first layout of jx_ibm (the RTL of the ECC event counts, before the
control-unit changes that followed it) passed placement with 39,685 cells
on a 222 um die and missed setup after clock tree synthesis. Repair left
597 of 604 setup endpoints failing, with -327.6 ps worst and -70,003.7 ps
total negative slack at WC. The worst path starts at the `sc_phase` input
(500 ps after the clock) and runs through the bank select and the SEC-DED
decoder of the read word into the new corrected-event count
(`evt_ecc_corr`). The path from the macro output to the same flop has
+116.9 ps. Hold repair put 7,065 buffers on 1,546 endpoints and placed
them. Repair after global routing left -353.0 ps on 608 endpoints, and the
run was stopped there. The middle and output buffers decode
their bank select one cycle ahead from a phase register, and the input
buffer does not, so the redesign is to take its bank select and check
enables from a register in the same way, and to pass the one-bit results
of its checks to the control unit, which adds them, instead of adding them
behind the decoder.

### Netlist tests

`make gate` takes the netlist of the reduced jx_top with the ASAP7 cell models
and the fakeram models of syn/. The flat synthesis of the reduced jx_top was
stopped after 45 minutes in ABC, and the hierarchical one (`SYN_HIER=1`) did
not finish either, because its small memories are built from flip-flops
(each is below the 4,096-bit limit for a RAM macro). `make gate-netlist`
therefore synthesizes each of the 12 units on its own, and jx_top with the
units as black boxes, and concatenates the 13 netlists into one hierarchical
netlist. On commit 03de685 it holds 491,478 standard cells and 476 macros,
432 of them fakeram7_128x64, 8 fakeram7_2048x39 and 36 fakeregfile_128x64,
counting every unit instance, and took 14 minutes with `SYN_CORES=2` beside
other work. The target fails on a missing unit netlist, on
a module set other than the 12 units and jx_top, and on a RAM model without
an instance.

As in `make synth-top`, each part is kept with its digest (`syn_digest` of
syn/syn.mk), which covers the sources the part reaches, the defines of the
file list, syn/config.mk, the clock period and the synthesis options, and a
part whose digest is unchanged is reused. On commit 03de685 a second `make
gate-netlist` with nothing changed reused all 13 parts in 7 s and wrote the
same netlist. After a comment-only change in jx_mid_buf it synthesized
jx_mid_buf and jx_top again in 113 s. The digest does not cover the flow and
its tools, so build/gate/syn must be removed after a flow update. The
netlist tests have two parts, as follows.

| target | what it runs | checks kept |
|---|---|---|
| `make gate-tb` | the 23 top-level tests of `GATE_TESTS` whose checks need only the ports, `unicast` and `multicast` among them, in Verilator at 4 ports | cell data, exactly-once delivery within the fanout, per-flow order, downstream credits, the port counters read over APB, each cell's ingress verdict from the switch model, and no read of a register-file address in the cycle it is written (a checker bound to every fakeregfile_128x64) |
| `make gate-reset` | an Icarus testbench that starts from X, holds both resets for 64 cycles and runs 2,000 cycles after release, after a self-test of the macro checkers | every control output (s_axis_tready, m_axis_tvalid, m_axis_tlast, m_axis_tuser, xoff, pready, pslverr, irq) known in late reset and in every cycle after it, and from late reset on, no read of a register-file address in the cycle it is written, no unknown enable at any fakeram7, and no unknown write enable or address at an enabled fakeram7 |

A netlist has no internal signals, so the gate-level build leaves out the
scheduling monitor and the bound SVA checkers, and the harness runs on its
ports alone (`JX_TB_PORT_ONLY`). The decision-by-decision model comparison,
the idle credit check, the XOFF timing check and the EG_CREDIT load timing
need the monitor and are not run there. `make gate-rtl` runs the same
harness and tests on the reduced RTL, so that a failure can be placed in the
netlist or in the harness. All 23 tests pass it on commit fcefb63.

Icarus has no `bind`, so `make gate-reset` copies each RAM model of syn/
into build/gate/ivl with its checker instantiated inside
(dv/gate/gate_ivl_model.awk), and the checkers start with the output checks
late in reset. The fakeram7 checker (dv/gate/jx_gate_sram_check.v) holds the
rules that the model itself makes necessary, because its if statements and
its array index hide an unknown enable, write enable or address instead of
passing it on. The rules need X, so they are not part of `make gate-tb`,
where Verilator has two states. Before the netlist is compiled, the target
runs the checkers on a small case (dv/gate/jx_gate_check_selftest_tb.v) with
legal accesses and one violation of each rule, and fails unless each
violation is reported exactly once and nothing else is reported.

The Verilator build of `make gate-tb` verilates each unit netlist on its own
as a hierarchical block (`hier_block` and `--hierarchical`), so each per-port
unit is built once for its four instances. The largest module was the 63,427
cells of jx_ibm when the figures below were measured, and it is 33,734 cells
since its lists moved into register files. Verilator's inlining of the cell instances into
their module grows much faster than the cell count. With `make gate-profile
GATE_UNIT=jx_ctrl` the inline step takes 1.5 s of the 18.7 s for 9,935
cells, and with `GATE_UNIT=jx_ibm` 125 s of the 210 s for 63,427 cells, so
the earlier build of the whole netlist as one module was still in Verilator
after 55 minutes. The top-level Verilator run verilates the blocks one after
another and stays resident at 3.3 GB meanwhile, and each block's run reads
the whole netlist again (about 1.5 GB at first). The C++ is therefore
compiled by a separate make, two jobs at a time (`GATE_JOBS`), after that run
has exited.

`make gate-fault` copies the netlist with bit 7 of the egress data inverted
in jx_egress, builds it in the same way and passes only if `unicast` fails on
it with a data mismatch, which shows that the harness sees the netlist's
outputs.

The results on the netlist are given below. The commit is the one whose
rtl/ the netlist was synthesized from with `make gate-netlist`.

| target | result | commit |
|---|---|---|
| `make gate-tb` | pass, the 23 tests of `GATE_TESTS`, `unicast` in 6,297 cycles (3 s) and `multicast` in 11,835 cycles (6 s), `tput_uniform` 0.9997 and `tput_two_ports` 0.9993 with no drop, `bcast_skew` 0 cycles over 40 cells, after a build of 21 minutes beside other work | 03de685 |
| `make gate-reset` | fail, 27 control outputs known in all 2,004 checks after 64 reset cycles and each of the 4 self-test violations reported once, but 72,976 macro access reports on the netlist, 71,676 of them an unknown enable at the cell-store macros of two middle buffers and all four outputs and 1,300 a register-file read during a write in the output lists (28 minutes with the Icarus compile) | 03de685 |
| `make gate-fault` | pass, `unicast` fails on the faulty netlist with 40 errors, the first "data differs in beat 0" at egress port 0 in cycle 4,914, after a build of 9 minutes | 03de685 |
| `make gate-tb` | pass, the 23 tests of `GATE_TESTS` with the cycle counts of `make gate-rtl`, `unicast` in 6,297 cycles (3 s) and `multicast` in 11,835 cycles (6 s), after a build of 8 minutes (7.5 in Verilator) | fcefb63 |
| `make gate-reset` | pass, 27 control outputs known in all 2,004 checks after 64 reset cycles (13 minutes with the Icarus compile) | fcefb63 |
| `make gate-fault` | pass, `unicast` fails on the faulty netlist with 40 errors, the first "data differs in beat 0" at egress port 0 in cycle 4,914, after a build of 8 minutes | fcefb63 |
| `make gate-tb` | pass, the same 23 tests, before the register-file access check, after a build of 15 minutes | df9b241 |
| `make gate-reset` | pass, 27 control outputs known in all 2,004 checks (24 minutes) | df9b241 |
| `make gate-tb` | pass, `unicast` in 6,297 cycles (4 s) and `multicast` in 11,835 cycles (8 s), the same cycle counts as `make gate-rtl`, after a build of 18 minutes (12 in Verilator, 6 in the C++ compiler) | e39a133 |
| `make gate-tb` | pass, `unicast` in 6,297 cycles and `multicast` in 11,835 cycles, after a build of 39 minutes beside other work | f36c8a4 |
| `make gate-reset` | pass, 27 control outputs known in all 2,004 checks after 64 reset cycles (23 minutes with the Icarus compile) | f36c8a4 |
| `make gate-reset` | pass, 27 control outputs known in all 2,004 checks after 64 reset cycles (22 minutes with the Icarus compile) | e39a133 |
| `make gate-fault` | pass, `unicast` fails on the faulty netlist with 40 errors, the first "data differs in beat 0" at egress port 0 in cycle 4,913, after a build of 18 minutes | e39a133 |

On commits e39a133, df9b241 and fcefb63, `unicast` and `multicast` of
`make gate-tb` also pass with `TB_SEED` set to 1, 2, 3, 4 and 5, which start
the flip-flops and RAMs of the netlist from other random values. On the
fcefb63 netlist `tput_uniform` gives 0.9997 and `tput_two_ports` 0.9993 at
4 ports with no drop, and `bcast_skew` 0 cycles over 40 cells. The
`make gate-profile` figures above were not measured again.

## Known issues

Each line is a test that fails, a target that is missed or a part that is
not built yet, with its reason. Failing top-level tests are listed per size
in `TB_KNOWN_FAIL_16` and `TB_KNOWN_FAIL_4` (dv/tb/tb.mk), so they run in
`make test` without failing it. The block is not ready for release, because
its layout is not complete (see the `make pnr` line).

- No bound on one middle buffer's share of the copies held for outputs
  stalled downstream is proved (doc/architecture.rst section 16). The budget
  of 96 x NUM_PORTS cells and the cap of 128 copies per (output, class) in
  the congestion threshold keep the held copies below 96 per buffer on
  average for any number of stalled outputs and any factor, and below 256
  for one output, and the LFSR step of the allocation pointer spreads them
  over the buffers. Traffic that follows the pointer and its LFSR can still
  fill one buffer, as `bcast_stall` does on purpose, and one undirected run
  (seed 126 at 16 ports, cap 1,024) reached 127 cells for 232 SCs. Cells of
  FCN above the available buffers then wait until the stalled output
  resumes, in age holds ended by `hold_limit`, while every other cell keeps
  moving and nothing is lost.
- The proofs of `make formal` other than the FIFO, slot timer and copy
  selector tail are bounded: matcher and copy selector at depth 15, middle
  buffer at 18, input buffer at 10 (starting after the reset sweep) and
  resequencer at 18. These runs move only a few cells or tags and never
  reuse a cell from a free ring. The output buffer hands out its first 128
  slots from a counter, so the resequencer proof never reaches its free
  ring, which is checked by simulation and the bound checkers only. The inductive forms (`JX_FV_INDUCTION` in
  the wrappers) did not finish within ten minutes, also with the cell sums
  left out or with 32 cells (doc/test_plan.rst, section 3.1), so cell
  ownership and resequencer order are not proved beyond those depths.
- The full-size jx_top is timed whole only with ideal clocks and no wires
  (`make synth-top`, +111.6 ps). The tightest unit paths under the port
  budgets are `reserve_ok` of the middle buffer (+26.1 ps), sc_phase to the
  macro address of the input buffer (+37.0 ps) and `eg_avail` of the output
  buffer (+73.8 ps). No unit of the full build has been timed after
  placement, and the full-size whole-design run was not repeated after the
  change of the input buffer's link injection arm and the ECC event counts,
  nor with the timing of the core reset release that it now includes.
- The flat synthesis of the reduced jx_top was stopped after 45 minutes, 38
  of them in ABC's mapping of about 460,000 generic gates, and the
  hierarchical one (`SYN_HIER=1`) did not finish either. The unit-by-unit
  netlist of `make gate-netlist` has about 490,000 cells, and it is timed
  whole by `make synth-top SYN_SIZE=reduced` (+239.6 ps), with ideal clocks
  and no wires.
- `make pnr` has not laid out every unit of the reduced build on its
  present RTL, so no release is tagged. jx_ingress (commit 729d0ba) and
  jx_slot_timer (commit 03de685) meet every figure under the port budgets on
  their present RTL. jx_mid_buf meets every figure on commit fcefb63 (second
  attempt), before its ECC event counts. jx_ctrl does on commit cd2349d,
  whose RTL predates the STATUS fatal flag, the injection arms of the
  output-buffer lists, the ECC event counts and the fixes of review section
  5. jx_matcher and jx_group_table meet every figure on commit e39a133, and
  jx_cong and jx_copy_sel on commit a8eb416, under the earlier port delays of
  500 ps and the 2 um macro halo, and the RTL of jx_matcher and
  jx_group_table has changed since. jx_egress passed clock tree synthesis
  and global routing on commit 24834bf, but its detailed routing did not
  finish in two attempts (out of memory at 6.9 GB, then out of time), and
  its outputs and its word input have changed since. jx_alloc reached
  detailed routing on its second attempt with 11,177 violations after the
  first iteration and was stopped. Both are misses after two attempts.
  jx_output is a miss after two attempts as well. Both were stopped for
  machine time, the first after clock tree synthesis and the second in
  detailed routing. Its best figures are 0 setup and hold violations after
  clock tree synthesis, -16.1 ps worst setup slack on one endpoint
  (`evt_ecc_corr`) after global routing, and 8,099 router violations after
  the first of up to 64 detailed-routing iterations, at a peak of 17.6 GB.
  Its routing needs the machine to itself for about three hours. The first
  layout of jx_ibm missed setup after clock tree synthesis (-327.6 ps, 597
  endpoints, from the `sc_phase` input through the bank select and decoder
  into the corrected-event count), and repair after global routing left
  -353.0 ps. The proposed redesign is given in the layout section.
- One finding of the review of the list register files, port budgets and
  registered outputs is open (doc/design_review.rst section 4). The minimum
  port delays leave no margin for clock skew between two units (R3-7). The
  release of the core reset passes through one stage flop per unit in
  jx_top (R3-9, fixed) and has been timed at 4 ports only, before placement
  with ideal wires (`make synth-top SYN_SIZE=reduced`). At 16 ports the
  synchronizer drives 87 stage flops, and that run has not been made. The
  units keep running for one `clk` edge after `rst_n` falls, while ready
  and valid are already 0 at the pins, so at that edge an ingress can take
  a beat that the source never saw accepted and an egress can count a beat
  that the sink never saw. Both are cleared at the next edge. The gate of
  jx_top adds 25.8 ps to `s_axis_tready` and `m_axis_tvalid`, which the unit
  runs of `make synth` do not see.
- An ECC error of an input or middle buffer is reported as a count of the
  errors found in the cycle (R3-8, fixed). The output buffer raises both its
  uncorrectable and its fatal pulse for one broken list entry, so a word
  error and a broken-list entry of one output in the same cycle still count
  once. In jx_ibm the flop behind the corrected-event count has +50.6 ps
  before placement (it had +120.0 ps before the count), below the +128.5 ps
  of `rd_word`, so a late macro clock in layout would reach it first.
  `ecc_same_cycle` tests only corrected pairs, and after the input-buffer
  case of `ecc_copy_corr` the switch model cannot follow the lost cell, so
  later traffic there is checked by the scoreboard, the counters and the
  selector model only, as in `ib_desc_loss`.
- `make synth SYN_TOP=jx_ctrl SYN_SIZE=full` fails its port budget list,
  on the RTL before the fixes of review section 5 and after them. `prdata`,
  `pready` and `pslverr` have a hold slack of -12.2 ps against the minimum
  APB output delay, and the feed-through check cannot time the 16 constant
  `inj_ob_arm` outputs. The hold and feed-through checks had not been run
  on jx_ctrl before.
- The register-handshake constraint of syn/constraints.sdc (R4-5) lifts the
  clock group between clk and pclk by the name `group1` that OpenSTA gives
  it, so that group must stay the first unnamed one, or the handshake words
  go untimed again. It has not been run in `make synth-top` or a layout.
  No test checks `m_axis_tdata` while `m_axis_tvalid` is 0 (R4-6).
- `tput_uniform` does not check the load it offered. Its random stimulus
  averages 0.95, but at 16 ports seed 1001 offered 0.9374, and at 4 ports
  20 seeds offered 0.9435 to 0.9586, so on some seeds the test passes
  without running at the load point of interface section 6.1.
- No test looks up a group while its banks swap, so the promise of
  interface section 10 that each lookup sees the whole old or the whole new
  table is not checked. `commit_lookups` and `stress_backpressure` keep the
  rewritten group out of use during its commit.
- The netlist tests were last run on commit 03de685, before the ECC event
  counts of the input and middle buffers and the later changes. On that
  netlist `make gate-reset` fails. Three bits of the VOQ counters in the
  jx_matcher netlist (`count_reg[1][13]`, `count_reg[1][23]` and
  `count_reg[4][13]`) take their synchronous reset through logic of the
  form Q & ~Q, which is 0 in hardware but stays X in Icarus. The X reaches
  the grants of middle buffers 0 and 2 and from there the cell-store
  enables of the middle and output buffers and the output lists, where the
  macro checkers report it. The reduced RTL with the same models and
  checkers gives no report, and holding those three flop inputs at 0 in
  reset removed every report in a diagnostic run. The control outputs are
  known in every check. The fakeram7 rules are checked only in this run,
  which sends no traffic, because Verilator has two states, and the
  register-file rule does not catch an unknown write enable while the read
  enable is low. In the port-only runs the harness places the EG_CREDIT
  load edge itself, so a netlist that loads at another edge is caught only
  when credits are in flight.
- The netlist tests compare with the model at the ports only. A netlist has
  no internal signals, so `make gate-tb` leaves out the scheduling monitor,
  the comparison of each selector decision and match with the model, and the
  bound checkers.
- An input buffer stays near full only for a while. A unicast cell is held
  back only in an SC whose copy capacity other inputs take up, which puts
  one copy on every output, twice the egress line rate. The excess is taken
  up by the output buffers and the congestion budget until copies are
  pruned. `ib_ring_laps` therefore holds its buffers just below a port
  limit of 120 in rounds that end at the first pruned copy. With seed 146
  its buffers held 112 cells or more in 12% of the SCs at 4 ports (3.9 of
  41 ring laps) and in 13% to 14% at 16 ports (0.6 to 0.9 of about 9
  laps).
- Row m02, the earlier waived mutant row, left dv/mutants/mutants.tsv
  because its line is gone with the receive register of the output buffer,
  and m36 was drawn in its place. Row
  m23 left the table because its line is gone with the old copy selector
  segment, and m31 was drawn in its place. Rows m09 (matcher hold register),
  m20 (middle-buffer link read) and m17 (middle-buffer word-out phase) left
  it because their lines are gone with the registered match, the register
  files and the registered word-out phase, and m33, m34 and m35 were drawn
  in their place.
- The pipeline model of `make model` leaves out the staleness of the
  expected-number broadcast. One of its planted-fault runs (a freed slot
  returned to the shared pool before the reserve) reported a liveness
  violation that could not be confirmed by hand.
- `desc_reserve` (R2-2) passes at 16 ports with its own seed and seeds 1
  to 20, and at 4 ports with its own seed and seeds 1 to 100. A seed other
  than the test's own is given as `+seed=N`, because `TB_SEED` sets only the
  simulator seed. Near the end, 20 of the 101 runs at 4 ports still sent one
  sweep to every output, because no input was free to send the leading
  cell, and that sweep's copy for the output could take the last shared
  slot. The test then fails and names the high-class copies held in the
  shared slots (doc/design_review.rst section 3).
