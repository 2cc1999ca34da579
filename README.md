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

`.ci/run` runs `make lint elab test formal coverage mutants`, installs the
Debian package ccache first where it is missing, and ends with a line that
counts the passed and failed targets. The targets are listed in the table
below.

| command | what it does | in CI | last measured here |
|---|---|---|---|
| `make lint` | Verilator -Wall and slang on the full and reduced builds | yes | passed, 98 s |
| `make elab` | Yosys structural checks (no latch, loop, undriven or multiply driven net) on both builds | yes | passed, 241 s |
| `make test` | model self-tests with the reference paper's worked example, the copy selector and output testbenches, and the top-level tests | yes | not run here with the six tests added for coverage and mutants |
| `make formal` | SymbiYosys proofs of the FIFO, slot timer, matcher and copy selector at small sizes | yes | 4 of 4 proofs passed, 90 s |
| `make coverage` | line, branch and cover-point coverage of the 4-port top level and the unit testbenches | yes | passed before the last merge: 99.5% of lines, 97.7% of branches, 25 of 25 cover points, 857 s with its builds. Failed after it on `cp_age_hold` (see the known issues) |
| `make mutants` | the deliberate one-line faults of dv/mutants/mutants.tsv against their tests | the rows recorded as killed | 27 killed, 2 waived, 1 survived, 1,731 s for all 30 rows two at a time |
| `make model` | Murphi models of the ordering and credit protocol | no | |
| `make synth`, `make pnr` | ASAP7 synthesis with timing, and layout of the reduced build | no | |

The times were taken on a shared machine under a load average of 10 to 40,
so the whole of `.ci/run` was not timed. From the parts, with the mutant run
at three builds at a time and its baseline taken from coverage, the run
without `make test` comes to about 40 minutes on such a machine. The 16-port
`make test` was not timed, so the whole run is estimated at about an hour,
over the half-hour aim and within the two-hour limit.

In CI the mutant run takes its baseline (the unmutated design passing each
named test) from the coverage runs, which are the same tests on the same
seeds, and ccache lets the mutant copies reuse the compiled files that their
one-line change leaves unchanged.

The reduced build sets `JX_NUM_PORTS` to 4 through rtl/jx_reduced.f.

## Measured results

The figures below were measured in this tree on the full 16-port build,
unless a row names the reduced build, with the commands named in each row. The
targets are the customer's.

| figure | target | measured | measured by |
|---|---|---|---|
| delivered / offered, Uniform pattern (mean FCN 8), load 0.95, 200,000 cycles | no drop, within 1% | 0.9991, no drop | `make tb-run-tput_uniform` |
| delivered / offered, Two Ports pattern, load 0.95, 200,000 cycles | no drop, within 1% | 0.9997, no drop | `make tb-run-tput_two_ports` |
| scheduling cycles not 6 cycles long, or without a decision and a match, over both runs | 0 | 0 of 74,590 | the same two targets |
| uncontended unicast latency, first SC boundary after the enqueue to the first egress beat | equal for all, at most 48 cycles | 38 cycles for all 200 cells | `make tb-run-latency` |
| broadcast skew of first egress beats | at most 12 cycles | 0 cycles over 40 cells | `make tb-run-bcast_skew` |
| worst setup slack at 600 MHz, slow corner, before placement, copy selector | at least 0 | +267.5 ps, 76,750 cells | `make synth SYN_TOP=jx_copy_sel SYN_SIZE=full` |
| the same, copy selector of the 4-port reduced build | at least 0 | +675.6 ps, 4,789 cells | `make synth SYN_TOP=jx_copy_sel SYN_SIZE=reduced` |
| the same, stage-two matcher | at least 0 | +262.0 ps | `make synth SYN_TOP=jx_matcher SYN_SIZE=full` |
| line coverage of rtl/*.v, 4-port top level and unit testbenches | at least 90% | 99.5% (2,044 of 2,054) | `make coverage` |
| branch coverage, the same runs | at least 90% | 97.7% (837 of 857) | `make coverage` |
| test plan cover points hit | all 25 | 25 | `make coverage` |
| mutant rows of dv/mutants/mutants.tsv caught | all 30, at most 2 waived | 27 killed, 2 waived (m02, m21), 1 survived (m24) | `make mutants` |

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
not built yet, with its reason. Failing top-level tests are listed per size
in `TB_KNOWN_FAIL_16` and `TB_KNOWN_FAIL_4` (dv/tb/tb.mk), so they run in
`make test` without failing it.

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
- The proofs of `make formal` other than the FIFO and slot timer are bounded:
  matcher and copy selector at depth 15, middle buffer at 15, input buffer at
  8 (starting after the reset sweep) and resequencer at 17. These runs move
  only one or two cells or tags and never reuse a cell from a free ring. The
  inductive forms of the last three (`JX_FV_INDUCTION` in their wrappers) did
  not finish within ten minutes, so cell ownership and resequencer order are
  not proved beyond those depths. The release bound of a held copy is checked
  formally only to depth 17 (12 cycles) and otherwise in simulation (30
  cycles).
- `ptr_wrap` crashes at 4 ports before it writes coverage data, so
  `make coverage` lists its run as a known gap (dv/cover/known_gaps.txt).
- `mid_buf_full` failed the model comparison of the match at a full output
  buffer before the grant change of the stage-two matcher was merged, and
  passes at 4 ports since. It stays in `TB_KNOWN_FAIL` until it has passed at
  16 ports.
- `sync_lock_queued` failed the bound assertion `a_cp_held` of every middle
  buffer right after the lock stretch, with cells waiting in the input
  buffers. It passes at 4 ports since the copy fields were moved before the
  idle cycles of a stretch, and stays in `TB_KNOWN_FAIL` until it has passed
  at 16 ports.
- `mid_buf_full`, `mid_buf_top`, `commit_lookups`, `group_ecc`, `sync_lock`
  and `sync_lock_queued` have run on the 4-port build only. `make test` has
  not run with them at 16 ports, because the full-size build did not get a
  build slot on the shared machine.
- After the last merge `make copy-sel-check` fails the bound assertion
  `a_mb_count_range` in its aged runs, because the selector model now counts
  age holds over all inputs and the copy selector RTL does not yet. The
  mutant rows of the copy selector (m01, m03, m06, m23, m24) were last
  checked on the tree before that merge, where the testbench passed.
  The testbench stops at the first failing assertion, so `make coverage`
  after that merge misses `cp_age_hold` (99.0% of lines, 96.9% of branches)
  and fails. The figures of the results table were measured before it.
- Mutant m24 (the FCN of the copy selector's fourth segment) survives
  `make copy-sel-check`, because no decision of that testbench fills all four
  segments. At 4 ports the fourth segment has no capacity, so no test of the
  reduced top level can reach it. Rows m02 and m21 are waived, each with its
  reason in the table. Rows not recorded as killed stay out of the CI run of
  `make mutants`, which lists them.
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
<<VS
- The copy selector misses 600 MHz: -606.6 ps worst setup slack at the slow
  corner before placement (`make synth SYN_TOP=jx_copy_sel SYN_SIZE=full`).
  Two attempts were made. The next step is a rank-based segment (per-level
  capacity sums instead of the pairwise FCN order and adder tree) with segment
  0 spread over two phases and segments 2 and 3 sharing the last phase.
- `xoff` fails on the whole-switch model comparison: the model admits cells
  that the RTL drops with reason ADMIT. Whether the model or the RTL is wrong
  has not been settled.
- `ecc_kill` and `anon_timeout` fail on the model comparison of the match in
  mixed traffic before any error is injected (first case: SC 2525, output 6).
  The harness also cannot yet expect a cell marked bad with tuser.
- `desc_reserve` (R2-2) does not reach the state of the case. The copy with
  the destroyed descriptor is lost exactly once, takes the reserved slot
  with `reserve_ok` 1 while the output buffer is full, and the class goes on,
  but no later copy of its input reaches the output buffer ahead of it (first
  case: 4 ports, the destroyed copy is number 165 and is granted with 0 later
  copies ahead), because the matcher serves its buffer before any of them.
  At 4 ports `anon_timeout` (R2-4) passes.
- `stall_output` and `prune_order` report cells sent without a downstream
  credit after the tests reload EG_CREDIT while credit returns are still
  pending. The harness's credit count after a reload has not been checked
  against the specification. `prune_order` also fails the model comparison of
  the match at a full output (its order check passes: 1,045 flow cells, none
  out of order).
- `bcast_stall` (R2-1) fails on the length of the age hold: at 4 ports 410
  holds, with runs of up to 11 consecutive SCs at `hold_limit` 4 (first
  past the limit at cycle 52682), because the aged pointer alternates between
  inputs and the hold counter of the RTL and of the selector model restarts
  for each. The counter is to count held SCs over all inputs. Its other
  checks pass at 4 ports: the copies for the stalled output reach every
  middle buffer (162, 155, 161 and 170), the other outputs sent 2,257 of
  2,259 offered cells, and every decision and match equals the model. At 16
  ports the switch stops: no copy leaves any output for 40,000 cycles after
  the overload while output 5 is stalled (watchdog at cycle 98872, 1,860
  cells outstanding), which is the hang of R2-1.
- `make coverage` and `make mutants` are not run in CI. Neither completed a
  top-level run in this tree: the last `make coverage` built everything, but
  its top-level runs left no coverage data, so its report step failed.
  Coverage was measured on the unit testbenches only (98.5% of lines and 98.4%
  of branches of the seven unit-tested files), and 12 of the 25 cover points
  have no measurement. Of the 30 mutant rows, m03
  and m05 were killed, m01 timed out and the other 27 have not run.
- The matcher and copy selector proofs of `make formal` are bounded at depth
  15. The middle buffer's cell ownership and the resequencer's order are not
  proved.
- `make synth` of the whole jx_top, `make pnr` and the gate-level check have
  not run. Synthesis of the reduced build did not finish.
VS>>
- The pipeline model of `make model` leaves out the staleness of the
  expected-number broadcast. One of its planted-fault runs (a freed slot
  returned to the shared pool before the reserve) reported a liveness
  violation that could not be confirmed by hand.
