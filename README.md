# Palmchat-SW

Palmchat-SW is an eight-port lossless cut-through packet switch written in SystemVerilog. Each
port runs 6.144 Gb/s in each direction (one 64-bit word per cycle at 96 MHz), 49 Gb/s for the
switch. It isolates congestion trees as they form: detection queues per output at every input,
four CAM-managed isolation queues (SAQs) per input and per output keyed by a route prefix,
ordering markers, and congestion notification carried in the Xon/Xoff flow-control words. A
SAQ is released as soon as it is empty, unblocked and in Xon. Links have credits, go-back-N
retry and nullification of cut-through packets; buffers are SECDED protected; management is
an APB4 slave with one interrupt. The target is IHP SG13G2 at 96 MHz with one clock.

```
 rx p -> pc_lrx -> pc_inq --(heads)--> pc_alloc <--(CAM, room)-- pc_outq -> pc_ltx -> tx p
            |        pc_cbuf 8 KiB        | grants               pc_cbuf 4 KiB    ^
            |           +---- 128 b ---> pc_xbar ----- 128 b -------+              |
            +- ACK/NAK, CREDIT, CHARGE, INIT -> pc_fc <- free cells, Xoff requests |
            +- XOFF/XON --------------------------------> pc_outq                 |
                                          pc_fc --- control words to send ---------+
            pc_outq -> pc_notify -> every pc_inq (internal XOFF/XON)
            pc_csr (APB4, irq) <-> pc_ras <- error events of every unit
```

The specification of the ports and registers is `doc/interface.rst` (with the register map in
`doc/registers.rst` and the C header `include/pc_switch_regs.h`). The design notes are
`doc/architecture.rst`, the review of the plan is `doc/design_review.rst`, the test plan is
`doc/verification.rst` and the synthesis and layout results are `doc/implementation.rst`.

## Features

- Link receiver and transmitter: framing, header CRC-16 before routing, route consumption
  with CRC regeneration, payload CRC-32, link sequence with cumulative ACK and NAK,
  go-back-N replay from a 1 KiB SECDED replay buffer, END_NULL for packets that went bad
  after cut-through, CHARGE resynchronization, retrain request after repeated replays.
- Flow control: INIT bring-up with resume after a retrain, cumulative credits in cells with
  the charge carried in START, ACK and CREDIT at most once per 16 cycles. The transmitter
  takes packet words and control words into skid buffers against a registered ready, and
  offers its credit and replay rooms from flops. Flow control acknowledges each XOFF or XON
  request of the input queues from a flop, one every second cycle.
- Cell buffers: 32-byte payload cells in linked lists, 8 KiB per input and 4 KiB per output
  on SG13G2 two-port SRAM macros, SECDED on data, descriptors, links and free-list entries.
  Cells are reserved by count and taken one at a time from a free list on a RAM. A background
  scrub corrects data rows, link and free-list entries in idle RAM slots, an ownership bit per cell catches a double pop
  or push at once, and a sweep finds a lost cell. A tag per cell catches a followed link that
  leaves its packet before any wrong cell is freed, and the sweep reports a cell owned past
  the residency limit (`RESIDENCY`). A pointer error or an audit failure
  flushes that buffer and rebuilds its free list while the port's other side runs on.
- Input queues: eight detection queues and four SAQs with a longest-prefix CAM, a two-cycle
  lookup that commits in its second cycle, allocation on detection and on internal XOFF,
  markers (nested parents included), upstream XOFF/XON with refresh, release, 40-cell
  reserves taken from space not promised to the upstream, and the 1,280 B bound enforced by
  a busy NAK. A SAQ allocation takes two cycles, and the SAQ reserve and the credit raise to
  the upstream are decided in one place. The queues keep the port reset in a flop of their
  own, loaded with the next state that the register block sends beside it. A queue offers its next head in the cycle after a grant. A head whose trailer
  arrived bad is dropped before it is granted.
- Allocator and crossbar: separable input-first allocator, 8 inputs by 12 queues to 8 outputs,
  round robin, exact output allowance, parking, 128-bit registered crossbar, speedup 2. A
  head with a request in the allocator is never discarded, and a grant into an output fenced
  meanwhile becomes a discard. Every grant is decided on flops, with the fence, port reset and
  CAM change of the cycle before.
- Output queues: normal queue and four SAQs, allocation on an unmatched link XOFF, overflow
  table, Xoff ageing, markers in grant order, internal XOFF/XON to the inputs, packets handed
  to the transmitter back to back. A release is announced to the allocator a cycle before it
  takes effect, and an offered header is never withdrawn. A port reset applies a cycle after
  the register block sets it.
- RAS and registers: head-of-queue timeout on every input and output queue, CAM and overflow
  entries in two parity-checked copies with repair and a drain-then-free outcome when both
  fail, first-error capture, per-port error, timeout, repair, flush and audit counters,
  fencing, port soft reset, per-port traffic counters, isolation status, interrupt status and
  enable. Every APB transfer takes one wait state, because the register block registers its
  inputs.

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, file lists `pc_switch.f` (design) and `pc_sva.f` (bound checkers in `rtl/sva/`), lint waivers `lint.vlt` |
| `dv/` | unit testbenches (`dv/tb/`), the top-level harness `pc_fabric` (`dv/fabric/`), SRAM models (`dv/sram/`), formal proofs (`dv/formal/`), protocol models (`dv/model/`), mutants (`dv/mutants/`), the test list |
| `doc/` | specification and design notes |
| `syn/` | constraints and layout settings |
| `tools/` | commands of the synthesis, layout, simulation and equivalence tools, with their versions (`tools/README.rst`) |
| `include/` | register header |

## Building and testing

CI runs `.ci/run` on a clean clone. It installs the packages it needs, stops if a tool is
missing, and runs the steps below on every core that the run may use (`nproc`). Lint, elab
and build run one after the other, and a step that fails stops the run. Test, formal and
mutants then start together, and the run fails if any of the three fails. Each step prints
its output and its time.

| Step | Command | Checks |
| --- | --- | --- |
| lint | `make -j lint` | Verilator `-Wall` and slang on the design, with and without the checkers |
| elab | `make elab` | synthesis reads the whole design and refuses latches, combinational loops, undriven and multiply driven nets |
| build | `make -j fabric units` | every unit testbench and the harness `obj/pc_fabric`, all at once |
| test | `make test` | the unit testbenches and top-level scenarios of `dv/tests.list`, one per core |
| formal | `make formal` | the SymbiYosys proofs of `dv/formal/` |
| mutants | `make mutants` | every row of `dv/mutants/table.tsv`, run against its test or proved equivalent by its config |

The harness takes a topology and a scenario:

```
./obj/pc_fabric --topo single --scenario idle-latency
./obj/pc_fabric --topo leaf4spine2 --scenario hotspot --seed 11
./obj/pc_fabric --topo leaf4spine2 --scenario linkerr --packets 200000 --seed 4
./obj/pc_fabric --topo single --scenario port-reset --port 5 --seed 2
```

Notes on the steps:

- The testbenches and the harness are compiled at `-O1` (`SIM_OPT`), and their set-up code
  that runs once at `-O0` (`SIM_OPT_SLOW`), by one `make -j`. It runs Verilator for each of
  them and shares its job slots with their C++ builds. The output-queue testbench is
  compiled at `-O0`, because its initial process is one 7.5 MB function. The unit
  testbenches are built without Verilator's data-flow optimizer, so that a mutant changes
  only a few generated files.
- The tests of the list start in list order, longest first, and each fails after 1,800 s
  (`TEST_TIMEOUT`). A test with status `known` is a listed known issue and may fail. The
  runner ends with one line, `N passed, N failed`, and keeps a log per test in
  `build/test-logs/`. No scenario is shortened for CI.
- Formal and the mutant rows run beside the test step at a lower priority (`nice`), because
  after its short tests the test step holds only the cores of its long fabric scenarios.
  Each of the three writes its log to `build/ci/` and the log is printed when the step ends.
- Every C++ compile goes through the object cache of `dv/mutants/run.py`, so a mutant build
  compiles only the generated files that its line changes and takes the rest from the build
  step. The mutant step waits for the end of the test step and takes its results for the
  unmutated tests when its sources are the same, so it builds no unmutated copy.
- The mutant step runs `nproc` rows at once, the costliest testbenches first. Each row's test
  stops at its first failed check. The step prints a line per row as it ends and one count
  line, `mutants: N killed, N proved equivalent, N waived, N survived (N rows)`. It fails
  unless no row survives and at most two are waived. A build error, a line gone, a run into
  the wall-clock limit, a test that fails unmutated and a row argued equivalent without a
  passing proof all count as survived. The rules are in `doc/verification.rst` (Mutants).
- `dv/mutants/run.py --check` builds nothing. It confirms that every row names the line
  that holds its text.

CI time of the whole `.ci/run` on a clean clone with an empty HOME, in seconds per step. On
four cores or more, test, formal and mutants run side by side, so the total is less than
the sum of the steps.

| Cores | lint | elab | build | test | formal | mutants | Total | Result | Commit |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| 6 (`taskset -c 2-7`) | 87 | 3 | 318 | 1,072 | 1,097 | 1,077 | 1,505 (25 min) | passed, 69 tests and 2 known failing, mutants 105 killed, 20 proved, 2 waived, 0 survived | a85648b |
| 6 (`taskset -c 2-7`) | 94 | 2 | 312 | 901 | 962 | 901 | 1,370 (23 min) | failed, `fabric-hotspot-noiso` ran past the then 900 s limit; mutants as above | 9232454 |
| 2 (`taskset -c 0,1`) | 95 | 3 | 844 | 739 | 189 | 1,998 | 3,868 (64 min) | passed, 69 tests and 2 known failing, mutants 105 killed, 20 proved, 2 waived, 0 survived | 9232454 |

The limits are 30 minutes on 8 cores and 100 minutes on 2. The 6-core runs were pinned with
`taskset -c 2-7` while a 2-core run held the other two cores, so they are an upper bound
for 8 cores alone. On 2 cores the three steps run one after the other, because
run side by side there the two hot-spot scenarios ran past their time limit. On 6 cores the
hot-spot scenarios took 965 s and about 1,000 s beside the formal and mutant steps, against
250 to 430 s alone, and formal took 1,097 s against 189 s alone, so the test step now allows
each test 1,800 s. The commits after 9232454 change only that limit, the priority of the
side steps and the documents.

CI does not run the checks below. Each is a make target, listed with its last result.

| Check | Command | Last result | Commit |
| --- | --- | --- | --- |
| Line and branch coverage | `make coverage` | passes over every row: 98.4% of lines, 97.1% of branches, every unit at 90% or more, 35 of 35 cover points (`fabric-hotspot-noiso` ran past the then 30-minute run limit and passed alone on the same build) | b7e89b7 |
| Link errors, 200,000 packets | `make linkerr-200k` | passes, every packet delivered once, no mismatch in either part, 97.9% of the error-free goodput | b7e89b7 |
| Protocol models | `make model` | passes, `port.m` in 173 s and its slowest variant in 192 s of the 300 s limit | 9c9670e |
| Synthesis of every unit | `make synth-BLOCK` | 12 of 12 meet 96 MHz | per unit, `doc/implementation.rst` |
| Synthesis of the whole switch | `make synth` | fails, 96 MHz missed by 1.13 ns at the slow corner (1,246,755 cells) | RTL of 2704cf1 |
| Layout of every unit | `make pnr-BLOCK` | 12 of 12 meet the clock at both corners with no router DRC and proved equal, seven of them on older RTL (see known issues) | per unit, `doc/implementation.rst` |
| Layout of the whole switch | `make layout-pc_switch` | stopped in clock tree synthesis when the shared machine ran short of memory | b7e89b7 |
| PDK DRC | `make drc-BLOCK` | `pc_fc`: the eight density minimums only; `pc_cbuf_out`: 12 of 37 rule tables clean, the rest not finished | c2a2169, 1642d43 |
| Gate-level simulation from X | `make gls` | passes for `pc_fc`, `pc_alloc`, `pc_xbar`, `pc_ras`, `pc_csr`, `pc_ltx` and `pc_notify` (earlier trees) and `pc_lrx` (340,025 checks) | c2a2169, e337e4a, 3d3d2e4, b7e89b7 |
| Whole switch netlist from X | `make gls-switch` | passes with seeds 1, 2 and 3 (456, 1,056 and 3,056 packets), idle latency 17 cycles header to header, no unknown output after reset | 4e8b492, d67939f, 4f31d80 (RTL of b7e89b7) |

Other targets are `make sim4-NAME` (a unit testbench in four-state simulation),
`make sim4-switch` (the whole-switch testbench of `make gls-switch` on the RTL),
`make equiv-BLOCK` (the proofs of a layout that missed the clock) and `make synth-BLOCK`. The tools that run each step and their versions are listed in
`tools/README.rst`.

## Measured results

Figures from the runs of this tree. Each names the make target or command that measured it.

| Item | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Idle switch, header in to header out | at most 24 cycles | 18 cycles at worst, single and leaf4spine2 | `make test` (`fabric-idle-single`, `fabric-idle-fabric`) |
| Hot spot, throughput to other destinations during the window | within 10% of before | 98.6% of before | `make test` (`fabric-hotspot`) |
| Hot spot with isolation off (`--iso off`) | shows that the scenario needs isolation | 81.8% of before | `make test` (`fabric-hotspot-noiso`) |
| Hot spot, every SAQ free after the last hot-spot delivery | within 1,000 cycles | 34 cycles | `make test` (`fabric-hotspot`) |
| Link errors, same seed, packets and load as the error-free run | none lost, duplicated or reordered, goodput at least 90% | none lost, goodput 99.2% (single) and 99.1% (fabric) | `make test` (`fabric-linkerr-single`, `fabric-linkerr-fabric`) |
| Link errors, 200,000 packets | as above | 200,000 delivered, none lost, no reference-model mismatch, goodput 97.9% (b7e89b7) | `make linkerr-200k` |
| Line rate, 1-word packets, every output | 0.219 payload words per cycle (1.34 Gb/s) | 0.219 at the lowest output | `make test` (`fabric-line-rate`) |
| Line rate, 32-word packets | 0.800 words per cycle (4.92 Gb/s) | 0.865 (5.31 Gb/s) | `make test` (`fabric-line-rate`) |
| Line rate, 1 to 32 words | 0.731 and 0.739 words per cycle for the two mixes | 0.763 and 0.768 | `make test` (`fabric-line-rate`) |
| One input queue of 1-word packets into an empty output | one grant per 2 cycles | 0.500 packets per cycle | `make test` (`fabric-one-queue`, also `unit-inq`, `unit-alloc`) |
| Pointer error in an input buffer | port recovers, other ports lose nothing | `PTR_DBE` 100 cycles after the flip, headers taken again 296 cycles after the error (limit 320); a leaked cell found by the audit after 408 cycles (one sweep is 1,024); a rewritten link found as `AUDIT_LINK` 468 cycles after the rewrite, no loss elsewhere | `make test` (`fabric-pointer-error`) |
| Fenced port | every arriving packet refused with a NAK without the busy bit and counted | 8 STARTs, 8 NAKs, `RX_DISCARDS` 8, packets taken again 76 cycles after the clear | `make test` (`fabric-fence`) |
| XOFF round trip | within 64 cycles | 64 cycles by the specification's table at its 14-cycle PHY bound, 52 with the harness's 8-cycle PHY; at a leaf input fed by a spine, 36 cycles, and 39 at worst with the XOFF queued behind the XOFFs of the three other SAQs of its input (the table's worst row, XOFF on `tx_data_o` 16 cycles after the START of P0) | specification (Input SAQ), `make test` (`fabric-xoff-round-trip`, `fabric-xoff-round-trip-queued`, `unit-link`) |
| Protocol models | no error | `link.m` 4,017,666 states, `port.m` 193,092 states with lost entries and registered drops, no error; each rule switched off fails | `make model` on 9c9670e |
| Formal proofs | proved | 7 of 7 (six unbounded, the crossbar bounded at depth 8) | `make formal` |
| Mutants, whole table | every row killed or proved equivalent by a tool, at most two waived | 127 rows: 105 killed, 20 proved equivalent by a tool, 2 waived (M31, M116), 0 survived, in 901 s | `make mutants` in `.ci/run` on 9232454 (6 cores) |
| Line and branch coverage | 90% of lines and branches in every unit, every cover point hit | 98.4% of lines, 97.1% of branches, lowest unit `pc_lrx` at 95.5% of lines and 90.4% of branches, 35 of 35 cover points | `make coverage` on b7e89b7 |
| Clock, every unit alone at the slow corner | 96 MHz | 12 of 12 meet | `make synth-BLOCK` (commits in `doc/implementation.rst`) |
| Clock, every unit laid out alone, both corners | 96 MHz, hold met | 12 of 12 meet, seven on older RTL, `pc_cbuf_in` (+0.102 ns) on 15d4570 | `make pnr-BLOCK` (commits in `doc/implementation.rst`) |
| Clock, whole switch at the slow corner | 96 MHz | missed by 1.13 ns (see known issues) | `make synth` with the RTL of 2704cf1 |
| Switch netlist from X, idle latency and uniform traffic | no unknown output, every packet once and in order | 3,056 packets with seed 3, 17 cycles header to header | `make gls-switch` on 4f31d80 |

Each `make test` figure is from the CI run of a85648b on 6 cores. The line-rate, one-queue, pointer-error and fence figures are from the CI run of 9c9670e and were not read again from the later run, which passed the same rows.

The line-rate targets are the link rate less START, header and END per packet and one ACK
and one CREDIT per 16 cycles (the specification, Line rate). Synthesis and layout figures
per unit are in `doc/implementation.rst`, and the results of every scenario are in
`doc/verification.rst`.

## Known issues

Each line is a failing test, a missed target, a check not run or a part not built yet, with
its reason.

- Clock: the whole switch misses 96 MHz at the slow corner, by 1.13 ns in the synthesis
  estimate (`make synth` with the RTL of 2704cf1, 0.83 ns on 9c9670e). Every unit meets the
  clock alone with the budgets it has in the switch. The overflow table of the output queues
  has left the worst endpoints. The queue scrub of an input cell buffer leads again (-2.33 ns
  in the timing of the whole), then the held-cell count of a transmitter, the flush count of
  an output queue, the CAM compares of an input queue into its shorter-prefix request and the
  registered source copy of the input CAM repair (-2.02 ns), all inside units that meet alone
  (Implementation notes, Timing closure). `make synth` and a layout of the switch fail until
  these are shortened in the RTL.
- A unit laid out alone reaches its flops through a clock tree of 1.5 to 2.4 ns at the slow
  corner, and its registered outputs are timed from an ideal edge, so they must come from
  flops with little logic behind them. `pc_inq` meets with a setup repair margin of its own
  (`syn/config.mk`).
- The layouts of `pc_outq`, `pc_inq`, `pc_cbuf_out`, `pc_lrx`, `pc_ltx`, `pc_xbar` and
  `pc_csr` predate their last RTL changes (among them the overflow table decided a cycle
  ahead, the CAM repair from the checked source, the tag SECDED and head flops of the cell
  buffer, the receiver's framing fixes and the split of the transmitter and queue files).
  `pc_cbuf_in` was laid out on the RTL of this tree and meets both corners.
- `pc_cbuf_in` meets 96 MHz in synthesis by only 0.006 ns (`enq_valid` through the bypass
  into the head copy), and `pc_ltx` by 0.004 ns after its split.
- The flat layout of the whole switch was stopped twice on the shared machine when its free
  memory fell below 2 GB, once in detailed placement and once in clock tree synthesis. The
  layout itself peaked at 5.8 GB. The clock tree, routing, the corner timing and the
  equivalence proof of the whole switch have not run. Its reset tree took 5.9 ns to cross the
  die after placement.
- The PDK's DRC found only the eight density minimums on `pc_fc` (`make drc-pc_fc`), which
  are left to the chip's fill. On `pc_cbuf_out`, a block with macros, 12 of its 37 rule
  tables ran and are clean. The other tables, the density check and the remaining rules did
  not finish on the loaded machine.
- Gate-level simulation: `pc_cbuf`, `pc_inq` and `pc_outq` have no run on a netlist, because
  their testbenches read internal nets that synthesis removes (`pc_inq` needs five of them
  on its `obs` port). The whole-switch run (`make gls-switch`) is of the synthesized netlist,
  not a routed one, and once the simulator restarted itself in a slow mode on it and ran out
  of memory beside another run, while the same command passed on every other run. Unit data
  outputs are checked only by the testbenches' own compares, and a compare with `==` lets an
  unknown value pass.
- XOFF round trip: the specification's table fits the 64 cycles of the budget only with a
  PHY delay of at most 14 cycles each way (the harness uses 8, which gives 52 cycles). Three
  of its cycles come from the registered XOFF acknowledge, which takes one request every
  second cycle, and a request per SAQ that carries its value would give them back.
  `fabric-xoff-round-trip-queued` drives the table's worst row, an XOFF
  that waits behind the XOFFs of three other SAQs of its input, and measures 38 to 39 cycles.
  A NAK, ACK and CREDIT ahead of that XOFF and the seven control words ahead of the
  upstream's last START are not forced in the same round.
- Mutants: M31 and M116 are waived, and M116 is a real difference: it delays by one cycle a
  buffer flush or head discard that falls in the cycle after a flush, which the specification
  does not bound. M27 repeats the line and fault of M24. Two proofs rest on reduced sizes or
  on a tie of undefined values: M91 is proved on the free list at 16 cells (128 did not
  finish), and M118 with undefined bits tied to zero, where synthesis may take either value.
  M130 is killed only in four-state simulation (`unit-outq-ovf-4state`).
- The common cycle body of the cell-buffer testbench flushes in the fault cycle, a cycle
  before the specification's parent does, so the audit events that the free list sends a
  cycle after a fault (`AUDIT_POP`, `AUDIT_PUSH`, `AUDIT_LOST`, `AUDIT_AGE`) are flushed
  away before they reach the port, and the audit and residency tests count faults without
  checking these events. Only `unit-cbuf-lost` checks `AUDIT_LOST` with the specified
  timing.
- `make sim4-link` failed on `a_seq_flags` in the first cycles after reset, because the
  ACK flags follow a body that is unknown until the first control word. The checker now
  compares them only when an ACK is read, and the four-state run passes (340,025 checks).
  The other unit testbenches have not been run in four-state simulation on this tree.
- Coverage ran on b7e89b7, before the latest RTL and model changes. `pc_lrx` was one branch
  over the target (47 of 52). The framing rows `unit-link-start-*`, `unit-link-end-*` and
  `unit-link-null-*` now drive the five framing branches it missed (52 of 52 with every link
  row, measured on the link testbench alone), but `make coverage` has not run since, and a
  failing row stops before the simulator writes its coverage data.
- `unit-link-null-outside` and `unit-link-null-in-header` fail. The receiver reports
  `FRAMING` and sends the NAK carrying E that the specification asks for after an END_NULL
  out of frame. The testbench sends the next packets as soon as the NAK leaves, so the NAK
  reaches the sender after it has reused the sequence and starts a replay (two `SEQ_DUP`
  events and two more discards) that the cases do not expect. Whether the cases or the rule
  change is open.
- An XOFF that matches an overflow entry exactly only restarts the age of that entry, also
  when a CAM entry is free, where the specification (Queue choice and isolation, Allocation)
  has it allocate the entry and free the overflow entry.
- The reference model reports a packet lost in a transfer during a flush of empty input
  queues as lost rather than flushed, because no observation output shows such a flush.
- The reference model leaves the whole switch unchecked while a port is held in soft reset
  and for 130 cycles after, allows 24 cycles from a changed CAM prefix to the lost flag and 64
  cycles of transfer after an input flush, and allows a SAQ grant picked in the cycle its Xoff
  flag rose, because the specification gives no figure for those steps or for the timing of
  the observation outputs.
- The register block does not enforce the rules that tie `RESIDENCY` to `HOL_TIMEOUT` (at least (`HOL_TIMEOUT` + 64) / 16, and 0
  while `HOL_TIMEOUT` is 0), so software must keep them.
- A discard holds the reader for up to nine cycles. When every read waits behind one
  discard of eight cells, 32-word packets still leave at 1.26 words per cycle, but 1-word
  packets get 0.10 words per cycle, below the link rate (`unit-cbuf-discard`).
- The input keeps records of eight queued packets with a bad trailer. A ninth is passed on
  and dropped or nullified by the output, as the specification states.
- `fabric-hotspot` and `fabric-hotspot-noiso` take 250 to 430 s alone, but on a loaded
  machine they have run past 900 s (1,052 s at a load of 25, and `fabric-hotspot-noiso`
  beside the formal and mutant steps of a 6-core CI run), so `TEST_TIMEOUT` is 1,800 s and
  formal and the mutant rows run at the lowest priority beside the test step.
