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

## 1. Features

- 16 ingress and 16 egress AXI4-Stream ports of 256 bits, 8 beats per cell, a
  16-byte header with CRC-8 and a class map per port.
- Unicast or 4,096 multicast groups with hitless shadow-and-commit updates.
- Input buffers of 128 cells per port in 32 linked queues (16 FCN levels by 2
  classes) with age stamps.
- Largest-FCN-first copy selection with a fallback per input, exact in at most
  four capacity-halving segments, one decision every 6 cycles.
- Uniform middle-buffer allocation with 12-bit sequence numbers per (input,
  output, class) and a 16 x 16 replicating crossbar of 576-bit words.
- 16 middle buffers of 128 cells in 32 VOQs, one write and one read per
  scheduling cycle from single-port RAM.
- Wrapped-wavefront matching (maximal by construction) with class priority,
  output-buffer credits and one reserved slot per class for in-order copies,
  granted round robin over the middle buffers, and first priority for a
  low-class head held back for more than an epoch of its class.
- A resequencer per output with a 128-cell buffer, kill tokens and a loss
  timer that skips a lost copy once the middle buffers have drained of it,
  judged by the write stamp that every middle-buffer copy carries, counted in
  the SCs that write its output and class, and egress with strict priority, a
  low-class minimum share and downstream credits.
- Buffer descriptors, links and free lists in two-port register files
  (`jx_tp_ram`), and SEC-DED on every buffer, list entry and table, with error
  injection, an ECC log, interrupts and a fatal flag kept until core reset.
- Slot-sync lock with a two-flop synchronizer, and an APB register file in its
  own clock domain.

## 2. Building and testing

The tools are those of the rtl-flow machine image: Verilator 5.052, slang,
Yosys 0.69 with read_slang, SymbiYosys, g++ and GNU make. `make model` also
needs the Debian package rumur, and `make synth` the OpenROAD flow scripts in
`$FLOW_HOME`. The reduced build sets `JX_NUM_PORTS` to 4 (rtl/jx_reduced.f).

The test command is `make lint elab test formal coverage mutants`. `.ci/run`
runs these targets side by side and ends with one line that counts the passed
and failed targets (doc/implementation.rst section 5). The make targets are
listed in the table below.

| command | what it runs | in CI |
|---|---|---|
| `make lint` | Verilator -Wall and slang on the full and reduced builds | yes |
| `make elab` | Yosys structural checks (no latch, loop, undriven or multiply driven net) on both builds | yes |
| `make test` | model self-tests with the reference paper's worked example, the copy selector and output testbenches, and the top-level tests at 16 and 4 ports and in the short-epoch 4-port build | yes |
| `make formal` | SymbiYosys proofs of the FIFO, slot timer, matcher, copy selector and its tail, middle buffer, input buffer and resequencer at small sizes | yes |
| `make coverage` | line, branch and cover-point coverage of the 4-port top level and the unit testbenches | yes |
| `make mutants` | the deliberate one-line faults of dv/mutants/mutants.tsv against their tests | yes, every row |
| `make model` | Murphi models of the ordering and credit protocol | no |
| `make synth`, `make synth-top`, `make pnr`, `make pnr-report` | ASAP7 synthesis with timing of one unit or of the whole jx_top, layout of the reduced build unit by unit, and its sign-off figures | no |
| `make gate` | the reduced netlist in the top-level harness and in the Icarus reset check | no |

## 3. Measured results

The measured figures are listed in the table below, on the full 16-port build
unless a row says otherwise. The targets are the customer's.

| figure | target | measured | measured by |
|---|---|---|---|
| delivered / offered, Uniform pattern (mean FCN 8), load 0.95, 200,000 cycles | no drop, within 1% | 0.9993 at an offered load of 0.9502 (outputs 0.9501 to 0.9503), no drop | `make tb-run-tput_uniform` |
| delivered / offered, Two Ports pattern, load 0.95, 200,000 cycles | no drop, within 1% | 0.9997 at an offered load of 0.9500 (every output 0.9500), no drop | `make tb-run-tput_two_ports` |
| scheduling cycles not 6 cycles long, or without a decision and a match, over both runs | 0 | 0 of 74,652 | the same two targets |
| uncontended unicast latency, first SC boundary after the enqueue to the first egress beat | equal for all, at most 48 cycles | 39 cycles for all 200 cells | `make tb-run-latency` |
| broadcast skew of first egress beats | at most 12 cycles | 0 cycles over 40 cells | `make tb-run-bcast_skew` |
| top-level tests, 16 ports | all pass | 75 of 75 pass | `make tb-test TB_SIZES=16` |
| top-level tests, 4 ports | all pass | 77 of 77 pass | `make tb-test TB_SIZES=4` |
| top-level tests, short-epoch 4-port build | all pass | 3 of 3 pass | `make tb-test TB_SIZES=4e` |
| worst setup slack at 600 MHz, slow corner, before placement, every unit on its own under the port budgets | at least 0 | +39.2 ps (jx_mid_buf) at worst, per unit in doc/implementation.rst section 1.4, jx_matcher, jx_mid_buf, jx_cong, jx_output, jx_ingress and jx_ctrl on their present RTL and the other units on older RTL | `make synth SYN_TOP=<unit> SYN_SIZE=full` |
| layout of the reduced build unit by unit at 600 MHz: every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | all 12 units | 12 of 12 on their present sources, 7 of them (jx_ctrl, jx_ingress, jx_ibm, jx_mid_buf, jx_output, jx_matcher, jx_cong) under the present constraints and 5 before an APB constraint change that acts on no port of theirs; worst WC setup +2.5 ps (jx_mid_buf) | `make pnr`, `make pnr-report` |
| worst setup slack at 600 MHz, slow corner, ideal clocks, the whole full-size jx_top | at least 0 | +111.6 ps, 0 failing endpoints, on RTL older than the present | `make synth-top` |
| worst setup slack at 600 MHz, slow corner, ideal clocks, the whole reduced jx_top, core reset release included | at least 0 | +239.6 ps, 0 failing endpoints, on RTL older than the present and before the two-cycle exception of R5-14 | `make synth-top SYN_SIZE=reduced` |
| line coverage of rtl/*.v, 4-port top level and unit testbenches | at least 90% | 99.1% (2,674 of 2,697) | `make coverage` |
| branch coverage, the same runs | at least 90% | 98.9% (1,047 of 1,059) | `make coverage` |
| test plan cover points hit | all 26 | 26 | `make coverage` |
| mutant rows of dv/mutants/mutants.tsv caught | all 30, at most 2 waived | 30 killed, and the 6 rows chosen by hand for the reserve pick, aged heads and order hold killed | `make mutants` |

The enqueue of a cell is the cycle in which its input buffer links it into its
queue. Every figure except the synthesis and layout rows comes from the
clean-clone CI run of commit 537e3c2, which passed all six targets in 2,470 s
with nothing else running. Its longest part is `stall_two_lossy` (1,760 s at
4 ports).

The specification is in doc/, the implementation results, each with its
commit, in doc/implementation.rst and the register header in sw/jx_regs.h.

## 4. Known issues

Each item is a failing test, a missed target or a part not yet built, with its
reason. A test that fails on a known issue is listed in `TB_KNOWN_FAIL_16` and
`TB_KNOWN_FAIL_4` of dv/tb/tb.mk, so that `make test` reports it without
failing. The block is not ready for release, because the whole-design timing
and netlist runs are older than the present RTL.

- A VOQ head that waits more than 11 epochs of 2^17 class SCs of its (output,
  class), which a pair that loses hundreds of copies in a row can cause
  because its skips come one per `LOSS_TIMEOUT`, starts the order hold. New
  cells of that class for that output are then dropped at admission (reason
  ADMIT) until the head leaves (interface section 6.2). The hold keeps the
  write order known, so every counted loss is still skipped. It and the
  promotion of aged heads are reached only in the short-epoch build (epochs of
  2^8 class SCs, `hold_two_lossy` and `aged_low` at 4 ports).
- Until it is aged (more than one epoch of its class after its write), a
  low-class VOQ head can wait for high-class traffic on its middle buffer or
  output, and while it is the reserve pick the reserved slot of its class
  stays unused (architecture section 9.2).
- The pipeline model of `make model` checks the drain with a destroyed copy
  on one input, and on each of two inputs without low-class copies. The
  configuration with a destroyed copy on each input and low-class copies did
  not finish within five minutes, so it is not part of `make model`
  (doc/architecture.rst section 17.3). With the reserve pick the run with one
  lossy input took 154 s to 293 s on the loaded machine, close to that limit.
  The pipeline model has two buffers, so the bound of `P - 1` reserved
  grants before a waiting head is checked there for `P` = 2 only, and it has
  no epoch ages, so the aged heads and the order hold are not modelled. The
  message model has a loss rule of its own, which skips a waiting pair once
  nothing of its class can move, not the drain.
- The layout digest of `make pnr` lives in the build folder, which is not part
  of the repository. Of the 12 layouts of doc/implementation.rst section 3.2,
  jx_ctrl, jx_ingress, jx_ibm, jx_mid_buf, jx_output, jx_matcher and jx_cong
  were made under the present constraints. The other five were made before the APB constraints
  changed, in lines that act on no port of theirs, and the digest covers the
  whole constraints file, so `make pnr-report` fails them as changed even
  where their digests are kept.
- The clock skew margin makes unit outputs hold for 90 ps, about 40 ps more than
  a flop gives at the fast corner, so every layout buffers them for hold (5,617
  hold buffers in jx_alloc), and jx_slot_timer, jx_alloc, jx_ingress and
  jx_ibm need the flow's buffer limit lifted (doc/implementation.rst section
  3.1).
- The margin does not cover the words written straight into the RAM macros of
  the middle and output buffers (74 ps macro clock spread), nor the skew between
  the clock trees of two units (doc/implementation.rst section 3.4).
- The full-size jx_top is timed whole only with ideal clocks and no wires, by a
  run older than the phase registers, ECC flags, reset stage, drain and APB
  constraints (release timed at 4 ports only). The two-cycle exception for the
  paths through its reset gates (R5-14) has not been run yet, and the gates add
  25.8 ps to two outputs (doc/implementation.rst section 2).
- A flat or hierarchical synthesis of the reduced jx_top does not finish, so it
  is synthesized unit by unit and timed whole with ideal clocks and no wires
  (doc/implementation.rst section 4.1).
- `ecc_arrays` fails in `make gate-tb` and `make gate-rtl`, because its flush
  check needs the scheduling monitor that the port-only build lacks. The
  netlist checks were last run on RTL older than the present.
- The netlist tests check the ports only, with no scheduling monitor, decision
  and match comparison or bound checkers, and check the fakeram7 rules only in
  the traffic-free `make gate-reset` (doc/implementation.rst section 4.2).
- No bound on one middle buffer's share of the copies held for stalled outputs
  is proved. Traffic aimed by the allocation pointer and its LFSR can fill one
  buffer, as in `bcast_stall`, and cells of larger FCN wait in age holds until
  the output resumes, while other cells keep moving and none is lost
  (doc/architecture.rst section 16).
- Every proof of `make formal` except those of the FIFO, slot timer and copy
  selector tail is bounded (depths 10 to 18), and the inductive forms did not
  finish, so cell ownership and resequencer order are not proved beyond those
  depths (doc/test_plan.rst section 3).
- An input-buffer word is counted twice if it and the copy's middle-buffer
  descriptor are both uncorrectable (doc/interface.rst section 9.3).
- `m_axis_tdata` is not checked from the fall of `rst_n` until the core has left
  reset, because the interface does not say what it holds there.
- Limits of single tests, each detailed in doc/test_plan.rst section 1.4:
  - The throughput tests deal their traffic from shuffled decks, so the offered
    load is exact over the run but varies over windows of a few hundred slots.
  - `group_swap` does not check the exact SC of the swap, which the pins do not
    show, and `sync_pin_delay` cannot show a late synchronizer.
  - After the input-buffer case of `ecc_copy_corr` the switch model cannot
    follow the lost cell, so later traffic there is checked without it.
  - An input buffer stays near full only until copies are pruned, because its
    unicast cells wait only while other inputs load every output at twice the
    egress line rate, so `ib_ring_laps` fills its buffers in rounds.
  - `desc_reserve` (R2-2) passes on seeds 1 to 20 at 16 ports and 1 to 100 at 4
    ports, but near its end a sweep to every output can still take the last
    shared slot and fail it on another seed.
  - No test drives slow group-table lookups into a full input buffer, so the
    end of an ingress slot wait at a full beat FIFO is checked only by the
    bound checker (review H-1).
  - The full-epoch builds write too few copies of one output and class to
    reach an epoch tick (2^17 class SCs). Epoch ages, aged heads, the order
    hold and the order window are reached only by the resequencer unit
    testbench and the two proofs, and at the top level by the three tests of
    the short-epoch 4-port build (`held_two_lossy`, `hold_two_lossy`,
    `aged_low`). `reserve_starve` runs at 4 ports only, because its credit
    timing matches the 4-SC cycle of start diagonals there. `stall_two_lossy`
    runs at 4 ports only (about 20 minutes, and about 3 hours at 16 ports),
    and `stall_two_lossy_trickle` only by name, outside `make test`. At 16
    ports the same case has been run only with a stall of 100,000 cycles. No
    test destroys a trickle copy or builds a pair whose later copies never
    stood at a head long enough to be answered (review S-4 and S-5), and no
    check compares the ages loaded into the evidence registers with a
    full-width count (S-6).
  - The switch model learns of a loss skip only from `evt_loss` and, when
    more than one pair of that output waits on a destroyed copy, steps the
    pair that has waited longest. A test in which another of them skips first
    would fail on the model rather than the design (review T-5).
  - An `OUT_LIMIT` write under traffic is checked from the first match that
    only the new limit gives, because the interface does not say which match
    first uses the write. The timed writes of `limit_lower` take it from the
    match after the execute cycle.
- Mutant rows whose lines are gone left dv/mutants/mutants.tsv, and new rows
  were drawn in their place (doc/test_plan.rst section 4.2).
- One planted-fault run of an earlier pipeline model (a freed slot returned to
  the shared pool before the reserve) gave a liveness violation not confirmed
  by hand.
- Literal widths remain in jx_ingress, jx_copy_sel, jx_matcher, jx_egress and
  jx_cong, and registers without a reset, each read only behind a valid that
  is reset, remain in jx_ingress and jx_alloc (doc/design_review.rst, R6-11).
  They were kept out of the slot hand-over of jx_ingress, to hold that change
  to its fault.
- Checks that the release audit asked for and that are not built: throughput
  runs with the independent Bernoulli arrivals of the reference paper beside the
  shuffled decks, the XOFF pins and the input-buffer counts compared with the
  switch model, and the reset-handshake sweep of `core_reset_response` at a
  `pclk` other than the testbench's 10 ns.
- Copies removed by congestion pruning are not counted by any register, so
  software sees a pruned multicast copy only as a missing cell downstream.
- The specification does not yet say whether raising `AGE.age_limit` clears a
  head that is already aged (it does not), how long after a broadcast of
  expected numbers `reserve_ok` follows it, the verdict cycle of a cell whose
  first beat waited for a slot (review H-2), or the cycle from which a slot
  freed by a read-out is offered again (review H-4).
