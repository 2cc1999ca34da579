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
| `make test` | model self-tests with the reference paper's worked example, the copy selector and output testbenches, and the top-level tests at 16 and 4 ports |
| `make formal` | SymbiYosys proofs of the FIFO, slot timer, matcher and copy selector at small sizes |
| `make coverage` | line, branch and cover-point coverage (not in CI yet) |
| `make mutants` | the 30 deliberate one-line faults of dv/mutants/mutants.tsv (not in CI yet) |
| `make model` | Murphi models of the ordering and credit protocol (not in CI) |
| `make synth`, `make pnr` | ASAP7 synthesis with timing, and layout of the reduced build (not in CI) |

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
queue. The full jx_top has not been synthesized, and no layout has been run.

## Known issues

Each line is a test that fails, a target that is missed or a part that is
not built yet, with its reason. Failing top-level tests are listed per size
in `TB_KNOWN_FAIL_16` and `TB_KNOWN_FAIL_4` (dv/tb/tb.mk), so they run in
`make test` without failing it.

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
- The pipeline model of `make model` leaves out the staleness of the
  expected-number broadcast. One of its planted-fault runs (a freed slot
  returned to the shared pool before the reserve) reported a liveness
  violation that could not be confirmed by hand.
- The harness does not pass the kill and anonymous delivery flags to the
  model, so model comparisons after an ECC injection can diverge.
