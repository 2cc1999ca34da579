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
- SEC-DED on every buffer and table, error injection, ECC log and interrupts;
  slot-sync lock with a two-flop synchronizer; APB register file in its own
  clock domain.

The specification is in doc/ (interface.rst, architecture.rst,
design_review.rst, test_plan.rst). The software register header is
sw/jx_regs.h.

## Building and testing

The tools are those of the rtl-flow machine image: Verilator 5.052, slang,
Yosys 0.69 with read_slang, SymbiYosys, g++ and GNU make. `make model` also
needs rumur (Debian package rumur), and `make synth` the OpenROAD flow
scripts in `$FLOW_HOME`.

The test command is `make lint elab test formal`, which `.ci/run` calls. The
targets are listed in the table below.

| command | what it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the full and reduced builds |
| `make elab` | Yosys structural checks (no latch, loop, undriven or multiply driven net) on both builds |
| `make test` | model self-tests with the reference paper's worked example, the copy selector and output testbenches, and the top-level tests |
| `make formal` | SymbiYosys proofs of the FIFO, slot timer, matcher, copy selector, middle buffer, input buffer and resequencer at small sizes |
| `make coverage` | line, branch and cover-point coverage (not in CI yet) |
| `make mutants` | the 30 deliberate one-line faults of dv/mutants/mutants.tsv (not in CI yet) |
| `make model` | Murphi models of the ordering and credit protocol (not in CI) |
| `make synth`, `make pnr` | ASAP7 synthesis with timing, and layout of the reduced build unit by unit (not in CI) |
| `make pnr-report` | the sign-off figures of every finished unit layout (syn/pnr_report.py) |
| `make gate` | the reduced netlist in the top-level harness and in the Icarus reset check (not in CI) |

The reduced build sets `JX_NUM_PORTS` to 4 through rtl/jx_reduced.f.

## Measured results

The figures below were measured in this tree on the full 16-port build with
the commands named in each row. The targets are the customer's.

| figure | target | measured | measured by |
|---|---|---|---|
| delivered / offered, Uniform pattern (mean FCN 8), load 0.95, 200,000 cycles | no drop, within 1% | 0.9991, no drop | `make tb-run-tput_uniform` |
| delivered / offered, Two Ports pattern, load 0.95, 200,000 cycles | no drop, within 1% | 0.9997, no drop | `make tb-run-tput_two_ports` |
| scheduling cycles not 6 cycles long, or without a decision and a match, over both runs | 0 | 0 of 74,590 | the same two targets |
| uncontended unicast latency, first SC boundary after the enqueue to the first egress beat | equal for all, at most 48 cycles | 38 cycles for all 200 cells | `make tb-run-latency` |
| broadcast skew of first egress beats | at most 12 cycles | 0 cycles over 40 cells | `make tb-run-bcast_skew` |
| worst setup slack at 600 MHz, slow corner, before placement, copy selector | at least 0 | -606.6 ps | `make synth SYN_TOP=jx_copy_sel SYN_SIZE=full` |
| the same, stage-two matcher | at least 0 | +262.0 ps | `make synth SYN_TOP=jx_matcher SYN_SIZE=full` |

The enqueue of a cell is the cycle in which its input buffer links it into its
queue. The full jx_top has not been synthesized.

### Layout of the reduced build

The 4-port build is laid out unit by unit with `make pnr`, from one
syn/config.mk and one syn/constraints.sdc. The clock is 600 MHz (1,667 ps) at
the ASAP7 WC and BC corners, the APB ports are timed in their own pclk domain,
and every port has separate minimum and maximum delays. The whole reduced
jx_top is past 40,000 cells, which is why it is not laid out in one piece. Its
small memories, each below the 4,096-bit limit for a RAM macro (FIFOs, queue
tables, output and egress buffers, about 98,000 bits in all), are built from
flip-flops, and the flattened design reaches ABC as about 460,000 generic
gates. The layout below was run on commit 2ac0dde, and its figures are
printed by `make pnr-report`. The sign-off report of jx_matcher was written
again from its final database after the corner lookup in syn/signoff.tcl was
fixed (commit 42d0e35), and it agrees with the flow's own final report.

| unit | standard cells | cell area (um2) | WC setup / hold slack (ps) | BC setup / hold slack (ps) | router DRC | unrouted nets |
|---|---|---|---|---|---|---|
| jx_matcher | 4,643 | 597.1 | +316.6 / +14.8 | +483.6 / +27.0 | 0 | 0 |
| jx_copy_sel | 4,651 | 618.0 | +273.3 / +8.4 | +819.3 / +24.1 | 0 | 0 |
| jx_slot_timer | 331 | 41.9 | +858.7 / +7.4 | +1,028.7 / +33.3 | 0 | 0 |
| jx_cong | 2,351 | 335.8 | +742.9 / +11.1 | +986.6 / +24.8 | 0 | 0 |

No unit in the table has a macro. The allocator's first layout stopped at pin
placement, because its 4,759 pins did not fit the die perimeter at 40%
utilization. Its die is now sized for the pins (commit 584679e).

### Netlist tests

`make gate` takes the synthesized netlist of the reduced jx_top
(`make synth SYN_TOP=jx_top SYN_SIZE=reduced`) with the ASAP7 cell models and
the fakeram models of syn/. It has two parts, as follows.

| target | what it runs | checks kept |
|---|---|---|
| `make gate-tb` | the `unicast` and `multicast` top-level tests in Verilator at 4 ports | cell data, exactly-once delivery within the fanout, per-flow order, downstream credits, the port counters read over APB, and each cell's ingress verdict from the switch model |
| `make gate-reset` | an Icarus testbench that starts from X, holds both resets for 64 cycles and runs 2,000 cycles after release | every control output (s_axis_tready, m_axis_tvalid, m_axis_tlast, m_axis_tuser, xoff, pready, pslverr, irq) known in late reset and in every cycle after it |

A netlist has no internal signals, so the gate-level build leaves out the
scheduling monitor and the bound SVA checkers, and the harness runs on its
ports alone (`JX_TB_PORT_ONLY`). The decision-by-decision model comparison,
the idle credit check, the XOFF timing check and the EG_CREDIT load timing
need the monitor and are not run there. Both tests pass this port-only
harness on the reduced RTL, and the reset testbench passes on it in Icarus.
The netlist run has not completed, because the synthesis of the reduced jx_top
had not finished.

## Known issues

Each line is a test that fails, a target that is missed or a part that is
not built yet, with its reason. Failing top-level tests are listed in
`TB_KNOWN_FAIL` (dv/tb/tb.mk), so they run in `make test` without failing it.

- The copy selector misses 600 MHz: -606.6 ps worst setup slack at the slow
  corner before placement (`make synth SYN_TOP=jx_copy_sel SYN_SIZE=full`).
  Two attempts were made. The next step is a rank-based segment (per-level
  capacity sums instead of the pairwise FCN order and adder tree) with segment
  0 spread over two phases and segments 2 and 3 sharing the last phase.
- `ecc_kill` fails after its input-buffer 9 injection: ECC_LOG reads
  0x80000129 (middle buffer 9) and CNT_ECC_UNCORR rises by 2, so the poisoned
  copy seems to be logged again at the middle buffer (cycle 33823, 16 ports).
  The test also leaves the two cells with killed copies outstanding at its
  end. The match comparison of mixed traffic now agrees with the model.
- `anon_timeout` fails because its descriptor corruption does not take effect
  (scope `jx_top.g_mid[3].u_mid_buf` not found), so the loss timeout after an
  anonymous kill is exercised only by `make output-test`. Its model
  comparison agrees with the RTL.
- The broadcast part of `stall_output` never reached an age hold, so the
  stuck-buffer case of the second review is not yet shown at the top level.
- `make coverage` and `make mutants` are not run in CI. Neither completed a
  top-level run in this tree: the last `make coverage` built everything, but
  its top-level runs left no coverage data, so its report step failed.
  Coverage was measured on the unit testbenches only (98.5% of lines and 98.4%
  of branches of the seven unit-tested files), and 12 of the 25 cover points
  have no measurement. Of the 30 mutant rows, m03
  and m05 were killed, m01 timed out and the other 27 have not run.
- The proofs of `make formal` other than the FIFO and slot timer are bounded:
  matcher and copy selector at depth 15, middle buffer at 15, input buffer at
  8 (starting after the reset sweep) and resequencer at 17. These runs move
  only one or two cells or tags and never reuse a cell from a free ring. The
  inductive forms of the last three (`JX_FV_INDUCTION` in their wrappers) did
  not finish within ten minutes, so cell ownership and resequencer order are
  not proved beyond those depths. The release bound of a held copy is checked
  formally only to depth 17 (12 cycles) and otherwise in simulation (30
  cycles).
- The top-level harness runs at 16 ports only. At 4 ports it fails `errors`,
  `xoff`, `slot_sync` and `latency`, and `ptr_wrap` crashes.
- Only the copy selector and the matcher have a timing figure. The other
  units (jx_alloc, jx_mid_buf, jx_output, jx_group_table, jx_cong, jx_ctrl,
  jx_ingress, jx_ibm, jx_egress, jx_slot_timer) have not been synthesized at
  full size with `make synth SYN_TOP=<unit> SYN_SIZE=full`, so no figure
  stands for them or for the whole jx_top.
- The whole full-size jx_top has not been synthesized. Flattened synthesis of
  the reduced jx_top was stopped after 45 minutes on a loaded machine, 38 of
  them in ABC's mapping of its 460,000 generic gates, so its cell count and
  slack are not known.
  `make synth SYN_TOP=jx_top SYN_SIZE=reduced SYN_HIER=1` maps each unit
  instance on its own instead.
- `make pnr` has laid out only the units in the layout table. The others in
  `PNR_UNITS` (syn/syn.mk) have not been laid out yet, and the pins of the
  units with wide buses may not fit their dies at 40% utilization, as
  happened to jx_alloc.
- jx_egress (22,654 cells after synthesis) stopped at clock tree synthesis.
  Hold repair reached the flow's buffer limit after inserting 4,732 buffers,
  with 4,153 endpoints in hold violation and -119.1 ps worst hold slack
  (endpoint token_reg). The paths have not been analysed yet. A minimum input
  delay of 50 ps below the unit's clock insertion delay would give this
  pattern, and a change to it must be made for every unit and the units laid
  out again.
- `make gate` has not run on a netlist. The hierarchical synthesis of the
  reduced jx_top (`SYN_HIER=1`) was still mapping its per-port units.
- The netlist build of `make gate` runs the harness on the ports alone, so the
  scheduling monitor, its decision-by-decision model comparison, the idle
  credit check, the XOFF timing check and the bound SVA checkers are not part
  of it. Each cell's ingress verdict is taken from the switch model, and the
  egress, order, data and counter checks are kept.
- The pipeline model of `make model` leaves out the staleness of the
  expected-number broadcast. One of its planted-fault runs (a freed slot
  returned to the shared pool before the reserve) reported a liveness
  violation that could not be confirmed by hand.
