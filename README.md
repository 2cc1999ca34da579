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
- Input buffers of 128 cells per port with 32 linked queues (16 FCN levels by 2
  classes) and age stamps.
- Largest-FCN-first copy selection with a fallback per input, computed exactly
  in at most four capacity-halving segments, one decision every 6 cycles.
- Uniform middle-buffer allocation with 12-bit sequence numbers per (input,
  output, class) and a 16 x 16 replicating crossbar of 576-bit words.
- 16 middle buffers of 128 cells in 32 VOQs, one write and one read per
  scheduling cycle from single-port RAM.
- Wrapped-wavefront matching (maximal by construction) with class priority,
  output-buffer credits and one reserved slot per class for in-order copies.
- A resequencer per output with a 128-cell buffer, kill tokens and a loss
  timer, and egress with strict priority, a low-class minimum share and
  downstream credits.
- Buffer descriptors, links and free lists in two-port register files
  (`jx_tp_ram`), and SEC-DED on every buffer, list entry and table, with error
  injection, an ECC log, interrupts and a fatal flag kept until core reset.
- Slot-sync lock with a two-flop synchronizer, and an APB register file in its
  own clock domain.

## 2. Building and testing

The tools are those of the rtl-flow machine image: Verilator 5.052, slang,
Yosys 0.69 with read_slang, SymbiYosys, g++ and GNU make. `make model` also
needs rumur (Debian package rumur), and `make synth` the OpenROAD flow scripts
in `$FLOW_HOME`. The reduced build sets `JX_NUM_PORTS` to 4 through
rtl/jx_reduced.f.

The test command is `make lint elab test formal coverage mutants`. `.ci/run`
runs these targets side by side, installs ccache where it is missing, and ends
with one line that counts the passed and failed targets. The make targets are
listed in the table below.

| command | what it runs | in CI |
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

The order and times of the CI run are given in doc/implementation.rst
section 5.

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
| top-level tests, 16 ports | all pass | 59 of 59 pass | `make tb-test TB_SIZES=16` |
| top-level tests, 4 ports | all pass | 59 of 59 pass | `make tb-test TB_SIZES=4` |
| worst setup slack at 600 MHz, slow corner, before placement, every unit on its own under the port budgets | at least 0 | +41.1 ps (jx_mid_buf) at worst, per unit in doc/implementation.rst section 1.4, where only jx_ibm, jx_output and jx_ctrl are on the present RTL | `make synth SYN_TOP=<unit> SYN_SIZE=full` |
| layout of the reduced build unit by unit at 600 MHz: every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | all 12 units | 8 of 12 on their present sources (jx_group_table misses BC hold by 1.4 ps, jx_mid_buf, jx_output and jx_alloc not laid out again) | `make pnr-report` |
| worst setup slack at 600 MHz, slow corner, ideal clocks, the whole full-size jx_top | at least 0 | +111.6 ps, 0 failing endpoints | `make synth-top` |
| worst setup slack at 600 MHz, slow corner, ideal clocks, the whole reduced jx_top, core reset release included | at least 0 | +239.6 ps, 0 failing endpoints | `make synth-top SYN_SIZE=reduced` |
| line coverage of rtl/*.v, 4-port top level and unit testbenches | at least 90% | 98.9% (2,349 of 2,375) | `make coverage` |
| branch coverage, the same runs | at least 90% | 98.4% (926 of 941) | `make coverage` |
| test plan cover points hit | all 25 | 25 | `make coverage` |
| mutant rows of dv/mutants/mutants.tsv caught | all 30, at most 2 waived | 30 killed | `make mutants` |

The enqueue of a cell is the cycle in which its input buffer links it into its
queue. Every figure except the synthesis and layout rows comes from the
clean-clone CI run of commit 9c312ac, which passed all six targets in 1,304 s
and killed all 30 mutant rows. The synthesis, whole-design timing, layout and netlist results,
each with its commit, are given in doc/implementation.rst.

## 4. Documents

The specification is in doc/ (interface.rst, architecture.rst,
design_review.rst and test_plan.rst), the implementation results in
doc/implementation.rst and the register header in sw/jx_regs.h.

## 5. Known issues

Each item is a test that fails, a target that is missed or a part that is not
built yet, with its reason. Failing top-level tests are listed per size in
`TB_KNOWN_FAIL_16` and `TB_KNOWN_FAIL_4` (dv/tb/tb.mk), so they run in
`make test` without failing it. Both lists are empty. The block is not ready
for release, because four units have no passing layout of their present sources and
the whole-design timing and netlist checks are older than them.

- `make pnr-report` reports 8 of the 12 units laid out on their present
  sources with every figure met (doc/implementation.rst section 3).
  jx_group_table, jx_mid_buf, jx_output and jx_alloc have no such row, and
  the target fails on them. jx_group_table, laid out once on its present
  sources, misses BC hold by 1.4 ps at the output `lk_ready[2]`. The earlier
  layouts of the others, on older sources and constraints, are listed there:
  jx_mid_buf met every figure, and the two attempts of jx_output and of
  jx_alloc were stopped for machine time. Each of the four needs the machine to itself (jx_ibm peaked
  at 22.6 GB in detailed routing), and none was started beside the CI run.
- The clock skew margin makes every unit output hold for 90 ps after its clock,
  where a flop gives about 50 ps at the fast corner, so the layouts buffer the
  outputs for hold (from 40 hold buffers in jx_cong to 6,180 in jx_ibm), and
  jx_slot_timer needs the flow's buffer limit lifted. jx_alloc, with 4,759
  pins at 4 ports, is not laid out with the margin yet. The ideal-clock runs of
  `make synth` check the 40 ps hold budget alone (architecture section 2.4).
- The clock skew margin covers a port launched from a flop and captured by a
  flop. The copy words written straight into the middle-buffer macros and the
  delivered words written into the output-buffer macros see a macro clock
  spread of 74 ps in the jx_mid_buf layout, and the skew between the clock
  trees of two units is shown only by a layout of the whole design.
- The full-size jx_top is timed whole only with ideal clocks and no wires
  (`make synth-top`), and that run is older than the unit phase registers,
  the ECC flags and the timed core reset release. The release through one
  stage flop per unit (R3-9) is timed at 4 ports only. At 16 ports the
  synchronizer drives 87 stage flops. The reset gates on the valid and ready
  inputs of the AXI units put the synchronizer on a one-cycle path into every
  ingress and egress in that run, where a multicycle exception is proposed
  (doc/design_review.rst, R5-14). The gate of jx_top adds 25.8 ps to
  `s_axis_tready` and `m_axis_tvalid`, which the unit runs of `make synth` do
  not see.
- The flat synthesis of the reduced jx_top was stopped after 45 minutes, 38 in
  ABC's mapping of about 460,000 generic gates, and `SYN_HIER=1` did not finish
  either. It is synthesized unit by unit (about 490,000 cells) and timed whole
  with ideal clocks and no wires.
- `make gate-tb` fails in `ecc_arrays`, on the netlist of 9dd3f8e and in
  `make gate-rtl` on the RTL of 61644d3, where the other 22 tests pass. The
  port-only harness now runs the switch model at port level, which removed the
  wrong NO_SLOT verdicts at port 3. One check still fails there: the flush
  after the middle-buffer free-list window counts the copies into middle
  buffer 2 from the scheduling monitor, which the port-only build lacks, and
  no port or register gives that count. The test stays in `GATE_TESTS` and
  fails. `make gate-reset` and `make gate-fault` pass on the netlist of
  9dd3f8e (doc/implementation.rst section 4.4).
- The netlist tests compare with the model at the ports only, without the
  scheduling monitor, the decision and match comparison or the bound checkers.
  The fakeram7 rules are checked only in `make gate-reset`, which sends no
  traffic, because Verilator has two states. The register-file rule misses an
  unknown write enable while the read enable is low, and the harness places the
  `EG_CREDIT` load edge itself, so a netlist that loads at another edge is
  caught only when credits are in flight.
- No bound on one middle buffer's share of the copies held for outputs stalled
  downstream is proved (doc/architecture.rst section 16). The budget of 96 x
  NUM_PORTS cells and the cap of 128 copies per (output, class) keep the held
  copies below 96 per buffer on average for any number of stalled outputs and
  any factor, and below 256 for one output, and the LFSR step of the allocation
  pointer spreads them. Traffic that follows the pointer and its LFSR can still
  fill one buffer, as `bcast_stall` does on purpose, and one undirected run
  (seed 126 at 16 ports, cap 1,024) reached 127 cells for 232 SCs. Cells of FCN
  above the available buffers then wait in age holds (ended by `hold_limit`)
  until the output resumes, while every other cell keeps moving and nothing is
  lost.
- The proofs of `make formal` other than the FIFO, slot timer and copy selector
  tail are bounded: matcher and copy selector at depth 15, middle buffer and
  resequencer at 18, input buffer at 10 (after the reset sweep). These runs
  move only a few cells or tags and never reuse a cell from a free ring. The
  output buffer hands out its first 128 slots from a counter, so its free ring
  is checked by simulation and the bound checkers only. The inductive forms
  (`JX_FV_INDUCTION`) did not finish within ten minutes, also with the cell
  sums left out or with 32 cells (doc/test_plan.rst section 3.1), so cell
  ownership and resequencer order are not proved beyond those depths. The
  input and middle buffer proofs took close to 10 minutes beside other jobs,
  so each proof now has 20 minutes.
- An uncorrectable word of an input buffer poisons its cell, and its copies'
  words are not reported again, unless the copy's middle-buffer descriptor is
  also uncorrectable. The word is then counted a second time (interface
  section 9.3). After the input-buffer case of `ecc_copy_corr` the switch model
  cannot follow the lost cell, so later traffic there is checked by the
  scoreboard, the counters and the selector model only, as in `ib_desc_loss`.
- The throughput tests deal their arrivals and fanouts from shuffled decks, so
  the offered load is exact over the run, but it still varies over windows of a
  few hundred slots (about 0.88 to 1.035 over 300 slots for Uniform at 16
  ports, from a copy of the deck scheme outside the testbench).
- `group_swap` checks the bounds of interface section 10 on each side of the
  swap and that each port switches once, not the exact SC of the swap, which
  the pins do not show. `sync_pin_delay` relies on the detection 3 cycles after
  the rise of `slot_sync`, which is what an ideal simulation gives, and cannot
  show the fourth cycle of a late synchronizer.
- `m_axis_tdata` is not checked from the fall of `rst_n` until the core has
  left reset, because the interface does not say what it holds there.
- An input buffer stays near full only for a while. A unicast cell is held back
  only in an SC whose copy capacity other inputs take up, which puts one copy
  on every output, twice the egress line rate. The output buffers and the
  congestion budget take up the excess until copies are pruned. `ib_ring_laps`
  therefore holds its buffers just below a port limit of 120 in rounds that end
  at the first pruned copy. With seed 146 its buffers held 112 cells or more in
  12% of the SCs at 4 ports (3.9 of 41 ring laps) and in 13% to 14% at 16 ports
  (0.6 to 0.9 of about 9 laps).
- Mutant rows whose lines are gone left dv/mutants/mutants.tsv, and new rows
  were drawn in their place: m02, the earlier waived row (receive register of
  the output buffer), by m36, m23 (old copy selector segment) by m31, and m09
  (matcher hold register), m20 (middle-buffer link read) and m17 (middle-buffer
  word-out phase) by m33, m34 and m35.
- The pipeline model of `make model` leaves out the staleness of the
  expected-number broadcast. One of its planted-fault runs (a freed slot
  returned to the shared pool before the reserve) reported a liveness violation
  that could not be confirmed by hand.
- `desc_reserve` (R2-2) passes at 16 ports with its own seed and seeds 1 to 20,
  and at 4 ports with its own seed and seeds 1 to 100. Another seed is given as
  `+seed=N`, because `TB_SEED` sets only the simulator seed. In 20 of the 101
  runs at 4 ports one sweep near the end still went to every output, because no
  input was free to send the leading cell, and its copy for the output could
  take the last shared slot. The test then fails and names the high-class
  copies held in the shared slots (doc/design_review.rst section 3).
