# Palmchat-SW

Palmchat-SW is an eight-port lossless cut-through packet switch written in SystemVerilog. Each
port runs 6.144 Gb/s in each direction (one 64-bit word per cycle at 96 MHz), 49 Gb/s for the
switch. It isolates congestion trees as they form: detection queues per output at every input,
four CAM-managed isolation queues (SAQs) per input and per output keyed by a route prefix,
ordering markers, and congestion notification carried in the Xon/Xoff flow-control words. A
SAQ is released as soon as it is empty, unblocked and in Xon. Links have credits, go-back-N
retry and nullification of cut-through packets, buffers are SECDED protected, and management
is an APB4 slave with one interrupt. The target is IHP SG13G2 at 96 MHz with one clock.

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

## Features

- Link receiver and transmitter: framing, header CRC-16 before routing, route consumption
  with CRC regeneration, payload CRC-32, link sequence with cumulative ACK and NAK, go-back-N
  replay from a 1 KiB SECDED replay buffer, END_NULL for packets that went bad after
  cut-through, CHARGE resynchronization, retrain request after repeated replays.
- Flow control: INIT bring-up with resume after a retrain, cumulative credits in cells with
  the charge carried in START, ACK and CREDIT at most once per 16 cycles. The transmitter
  takes packet and control words into skid buffers against a registered ready and offers its
  credit and replay rooms from flops. Each XOFF or XON request of the input queues is
  acknowledged from a flop, one every second cycle.
- Cell buffers: 32-byte payload cells in linked lists, 8 KiB per input and 4 KiB per output
  on SG13G2 two-port SRAM macros, SECDED on data, descriptors, links, free-list entries and
  chain tags. Cells are reserved by count and taken one at a time from a free list on a RAM.
  A background scrub corrects data rows, links and free-list entries in idle RAM slots. An
  ownership bit per cell catches a double pop or push, a sweep finds a lost cell or one owned
  past the residency limit (`RESIDENCY`), and a tag per cell catches a followed link that
  leaves its packet before any wrong cell is freed. A pointer error or an audit failure
  flushes that buffer and rebuilds its free list while the port's other side runs on.
- Input queues: eight detection queues and four SAQs with a longest-prefix CAM, a two-cycle
  lookup that commits in its second cycle, allocation on detection and on internal XOFF in
  two cycles, markers (nested parents included), upstream XOFF/XON with refresh, release,
  40-cell reserves taken from space not promised upstream, and the 1,280 B bound enforced by
  a busy NAK. A queue offers its next head in the cycle after a grant, and a head whose
  trailer arrived bad is dropped before it is granted.
- Allocator and crossbar: separable input-first allocator, 8 inputs by 12 queues to 8
  outputs, round robin, exact output allowance, parking, every grant decided on flops,
  128-bit registered crossbar, speedup 2. A head with a request in the allocator is never
  discarded, and a grant into an output fenced meanwhile becomes a discard.
- Output queues: normal queue and four SAQs, allocation on an unmatched link XOFF, overflow
  table, Xoff ageing, markers in grant order, internal XOFF/XON to the inputs, packets handed
  to the transmitter back to back. A release is announced to the allocator a cycle before it
  takes effect, and an offered header is never withdrawn.
- RAS and registers: head-of-queue timeout on every queue, CAM and overflow entries in two
  parity-checked copies with repair and a drain-then-free outcome when both fail, first-error
  capture, per-port error, timeout, repair, flush, audit and traffic counters, fencing, port
  soft reset, isolation status, interrupt status and enable. Every APB transfer takes one
  wait state.

Each input SAQ is bounded at 40 cells (1,280 B): the 512 B Xoff threshold (`IN_XOFF`, 16
cells), the 512 B that arrive in the 64-cycle Xoff round trip (16 cells at four link words per
cell at least) and one 256 B packet (8 cells). Before the packet that crosses the threshold
the SAQ holds at most 15 cells, so the sum is 39 cells without link errors. The specification
(Isolation queue bounds) gives the round-trip table. Every SAQ in use holds a reserve of 40
cells, and an allocation is refused when the reserve is not free.

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, file lists `pc_switch.f` (design) and `pc_sva.f` (bound checkers in `rtl/sva/`), lint waivers `lint.vlt` |
| `dv/` | unit testbenches (`dv/tb/`), the top-level harness `pc_fabric` (`dv/fabric/`), SRAM models, formal proofs, protocol models, mutants, coverage, the test list `dv/tests.list` |
| `doc/` | specification `interface.rst` with the register map `registers.rst`, architecture, design review, verification and implementation notes |
| `syn/` | constraints and layout settings |
| `include/` | register header `pc_switch_regs.h` |
| `tools/` | commands of the synthesis, layout, simulation and equivalence tools, with their versions (`tools/README.rst`) |

## Building and testing

`make test` builds every unit testbench and the harness and runs every row of `dv/tests.list`,
one per core. A test fails after 1,800 s (`TEST_TIMEOUT`), and a row with status `known` is a
listed known issue and may fail. The runner ends with `N passed, N failed` and keeps a log per
test in `build/test-logs/`. The harness takes a topology and a scenario:

```
./obj/pc_fabric --topo single --scenario idle-latency
./obj/pc_fabric --topo leaf4spine2 --scenario hotspot --seed 11
./obj/pc_fabric --topo leaf4spine2 --scenario linkerr --packets 200000 --seed 4
./obj/pc_fabric --topo single --scenario port-reset --port 5 --seed 2
```

CI runs `.ci/run` on a clean clone. It installs the packages it needs, stops if a tool is
missing, and runs these steps on the cores that the run may use (`nproc`):

| Step | Command | Checks |
| --- | --- | --- |
| lint | `make -j lint` | Verilator `-Wall` and slang on the design, with and without the checkers |
| elab | `make elab` | synthesis reads the whole design and refuses latches, combinational loops, undriven and multiply driven nets |
| build | `make -j fabric units` | every unit testbench and the harness |
| test | `make test` | every row of the test list |
| formal | `make formal` | the proofs of `dv/formal/` |
| mutants | `make mutants` | every row of the mutant table, against its test or by its proof |

Lint, elab and build run one after the other, and a step that fails stops the run. On four
cores or more, formal and mutants then run beside the test step at the lowest priority and the
mutant step takes the test results when that step ends. On fewer cores the three run one after
the other, because beside each other the long fabric scenarios ran past their time limit. The
run fails if any of the three fails.

CI time of the whole `.ci/run` on a clean clone with an empty HOME, in seconds per step:

| Cores | lint | elab | build | test | formal | mutants | Total | Result | Commit |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| 6 (`taskset -c 2-7`) | 87 | 3 | 318 | 1,072 | 1,097 | 1,077 | 1,505 (25 min) | passed | a85648b |
| 2 (`taskset -c 0,1`) | 95 | 3 | 844 | 739 | 189 | 1,998 | 3,868 (64 min) | passed | 9232454 |

The limits are 30 minutes on 8 cores and 100 minutes on 2. The 6-core run shared the machine
with a 2-core run, so it is an upper bound for 8 cores alone. The commits after 9232454
change only the test time limit, the priority of the side steps and the documents.

`make pnr` lays out every unit and both cell buffers alone, from one config (`syn/config.mk`)
and one SDC (`syn/pc_unit.sdc`) that gives each unit the budgets of its ports in the switch.
The whole switch, about 1.2 million cells, is synthesized and timed whole by `make synth` with
`syn/pc_switch.sdc`. The tools that run each step, and their versions, are listed in
`tools/README.rst`.

## Checks and their last results

| Check | Make target | In CI | Last result | Commit |
| --- | --- | --- | --- | --- |
| Lint | `make lint` | yes | passes | a85648b |
| Elaboration | `make elab` | yes | passes | a85648b |
| Unit and fabric tests | `make test` | yes | 69 passed, 2 known failing | a85648b |
| Formal proofs | `make formal` | yes | 7 of 7 (six unbounded, the crossbar bounded at depth 8) | a85648b |
| Mutants | `make mutants` | yes | 127 rows: 105 killed, 20 proved equivalent, 2 waived, 0 survived | a85648b |
| Line and branch coverage | `make coverage` | no | 98.4% of lines, 97.1% of branches, every unit at 90% or more, 35 of 35 cover points | b7e89b7 |
| Link errors, 200,000 packets | `make linkerr-200k` | no | every packet delivered once, no mismatch, 97.9% of the error-free goodput | b7e89b7 |
| Protocol models | `make model` | no | no error, each rule switched off fails, `port.m` in 173 s and its slowest variant in 192 s of 300 s | 9c9670e |
| Synthesis of every unit | `make synth-BLOCK` | no | 12 of 12 meet 96 MHz | per unit, implementation notes |
| Synthesis of the whole switch | `make synth` | no | fails, 96 MHz missed by 1.13 ns at the slow corner | RTL of 2704cf1 |
| Layout of every unit | `make pnr-BLOCK` | no | 12 of 12 meet both corners, no router DRC, proved equal, seven on older RTL | per unit, implementation notes |
| Layout of the whole switch | `make layout-pc_switch` | no | stopped in clock tree synthesis when the machine ran short of memory | b7e89b7 |
| PDK DRC | `make drc-BLOCK` | no | `pc_fc` only the density minimums, `pc_cbuf_out` 12 of 37 rule tables clean and the rest unfinished | c2a2169, 1642d43 |
| Unit netlists from X | `make gls` | no | pass for `pc_fc`, `pc_lrx`, `pc_ltx`, `pc_alloc`, `pc_xbar`, `pc_notify`, `pc_ras` and `pc_csr` | c2a2169, e337e4a, 3d3d2e4, b7e89b7 |
| Switch netlist from X | `make gls-switch` | no | passes with seeds 1, 2 and 3, no unknown output after reset | 4e8b492, d67939f, 4f31d80 (RTL of b7e89b7) |
| Link testbench in four-state simulation | `make sim4-link` | no | passes, 340,025 checks | checker of 1565f51 |

The implementation notes give the figure and commit of every synthesis, layout, DRC,
equivalence and gate-level run, and the verification notes the result of every test row,
proof and mutant.

## Measured results

Each figure names the make target that measured it. Figures of `make test` are from the CI run
of a85648b unless another commit is named.

| Item | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Idle switch, header in to header out | at most 24 cycles | 18 cycles at worst, single and leaf4spine2 | `make test` (`fabric-idle-single`, `fabric-idle-fabric`) |
| Hot spot, throughput to the other destinations during the window | within 10% of before | 98.6% of before | `make test` (`fabric-hotspot`) |
| Hot spot with isolation off | shows that the scenario needs isolation | 81.8% of before | `make test` (`fabric-hotspot-noiso`) |
| Hot spot, every SAQ free after the last hot-spot delivery | within 1,000 cycles | 34 cycles | `make test` (`fabric-hotspot`) |
| Link errors, same seed, packets and load as the error-free run | none lost, duplicated or reordered, goodput at least 90% | none lost, 99.2% (single) and 99.1% (leaf4spine2) | `make test` (`fabric-linkerr-single`, `fabric-linkerr-fabric`) |
| Link errors, 200,000 packets | as above | 200,000 delivered, none lost, no mismatch, 97.9% | `make linkerr-200k` on b7e89b7 |
| Line rate, 1-word packets, every output | 0.219 payload words per cycle (1.34 Gb/s) | 0.219 at the lowest output | `make test` (`fabric-line-rate`) on 9c9670e |
| Line rate, 32-word packets | 0.800 words per cycle (4.92 Gb/s) | 0.865 (5.31 Gb/s) | `make test` (`fabric-line-rate`) on 9c9670e |
| Line rate, 1 to 32 words | 0.731 and 0.739 words per cycle for the two mixes | 0.763 and 0.768 | `make test` (`fabric-line-rate`) on 9c9670e |
| One input queue of 1-word packets into an empty output | one grant per 2 cycles | 0.500 packets per cycle | `make test` (`fabric-one-queue`) on 9c9670e |
| Pointer error in an input buffer | port recovers within 320 cycles, other ports lose nothing | headers taken again 296 cycles after the error, a leaked cell found after 408 cycles, a rewritten link found as `AUDIT_LINK` after 468 cycles, no loss elsewhere | `make test` (`fabric-pointer-error`) on 9c9670e |
| Fenced port | every arriving packet refused with a NAK without the busy bit and counted | 8 STARTs, 8 NAKs, `RX_DISCARDS` 8 | `make test` (`fabric-fence`) on 9c9670e |
| XOFF round trip | within 64 cycles | 36 cycles at a leaf input fed by a spine, 39 with the XOFF behind the XOFFs of the three other SAQs of its input, with the harness's 8-cycle PHY (the specification's table gives 52 at 8 cycles and 64 at its 14-cycle PHY bound) | `make test` (`fabric-xoff-round-trip`, `fabric-xoff-round-trip-queued`) |
| Clock, every unit alone at the slow corner | 96 MHz | 12 of 12 meet | `make synth-BLOCK` |
| Clock, every unit laid out alone, both corners | 96 MHz, hold met | 12 of 12 meet, seven on older RTL | `make pnr-BLOCK` |
| Clock, whole switch at the slow corner | 96 MHz | missed by 1.13 ns | `make synth` with the RTL of 2704cf1 |
| Switch netlist from X | no unknown output, every packet once and in order | 3,056 packets with seed 3, 17 cycles header to header | `make gls-switch` on 4f31d80 |

The line-rate targets are the link rate less START, header and END per packet and one ACK and
one CREDIT per 16 cycles (the specification, Line rate).

## Known issues

Each line is a failing test, a missed target, a check not run or a part not built yet, with
its reason.

Timing and layout:

- The whole switch misses 96 MHz at the slow corner by 1.13 ns in the synthesis estimate
  (RTL of 2704cf1), so `make synth` and `make pnr` fail. Every unit meets the clock alone
  with the budgets it has in the switch. The worst paths lie inside units that meet alone:
  the queue scrub of an input cell buffer (-2.33 ns in the timing of the whole netlist), the
  held-cell count of a transmitter, the flush count of an output queue, the CAM compares of
  an input queue into its shorter-prefix request and the registered source copy of the input
  CAM repair (-2.02 ns). Each needs a shorter form in the RTL.
- The whole switch has not been synthesized on this tree, whose cell buffers, receiver and
  split transmitter and queue files are newer than the run.
- The flat layout of the whole switch was stopped twice when the shared machine's free memory
  fell below 2 GB, in detailed placement and in clock tree synthesis, while the layout held at
  most 5.8 GB. Its clock tree, routing, corner timing and equivalence proofs have not run, and
  its reset tree took 5.9 ns to cross the die after placement.
- The layouts of `pc_lrx`, `pc_ltx`, `pc_inq`, `pc_outq`, `pc_cbuf_out`, `pc_xbar` and
  `pc_csr` predate their last RTL changes (among them the overflow table decided a cycle
  ahead, the CAM repair from the checked source, the tag SECDED and head flops of the cell
  buffer, the receiver's framing fixes and the split of the transmitter and queue files).
- A unit laid out alone reaches its flops through a clock tree of 1.5 to 2.4 ns at the slow
  corner while its registered outputs are timed from an ideal edge, so they must come from
  flops with little logic behind them. `pc_inq` meets only with a setup repair margin of its
  own (`syn/config.mk`).
- Several units meet 96 MHz in synthesis by less than the 0.1 ns that a figure moves from
  run to run: `pc_csr` by 0.003 ns, `pc_ltx` by 0.004 ns after its split, `pc_cbuf_in` by
  0.006 ns (`enq_valid` through the bypass into the head copy) and `pc_alloc` by 0.007 ns.
- The PDK's DRC found only the eight density minimums on `pc_fc`, which are left to the chip's
  fill. On `pc_cbuf_out`, a block with macros, 12 of its 37 rule tables ran and are clean, and
  the other tables, the density check and the remaining rules did not finish on the loaded
  machine. The other blocks have no DRC run.

Gate-level and four-state simulation:

- `pc_cbuf`, `pc_inq` and `pc_outq` have no run on a netlist, because their testbenches read
  or force internal nets that synthesis removes (`pc_inq` would need five of them on its
  `obs` port).
- The unit netlist runs of `pc_fc`, `pc_lrx`, `pc_ltx`, `pc_alloc`, `pc_xbar` and `pc_csr` and
  the switch netlist runs are of older RTL. The switch run is of the synthesized netlist, not a
  routed one. Once the simulator restarted itself in a slow mode on it and ran out of memory
  beside another run, while the same command passed on every other run.
- Data outputs of a unit netlist are checked only by the testbench's own compares, and a
  compare with `==` lets an unknown value pass.
- Only the link and output-queue testbenches have run in four-state simulation on this tree.

Tests and coverage:

- `unit-link-null-outside` and `unit-link-null-in-header` fail. The receiver reports
  `FRAMING` and sends the NAK carrying E that the specification asks for after an END_NULL
  out of frame. The testbench sends the next packets as soon as the NAK leaves, so the NAK
  reaches the sender after it has reused the sequence and starts a replay (two `SEQ_DUP`
  events and two more discards) that the cases do not expect. Whether the cases or the rule
  change is open.
- The cell-buffer testbench flushes in the fault cycle, a cycle before the specification's
  parent does, so the audit events that the free list sends a cycle after a fault
  (`AUDIT_POP`, `AUDIT_PUSH`, `AUDIT_LOST`, `AUDIT_AGE`) are flushed away before they reach
  the port. The audit and residency tests count faults without checking these events, and
  only `unit-cbuf-lost` checks `AUDIT_LOST` with the specified timing.
- Coverage ran on b7e89b7, before the latest RTL and tests. `pc_lrx` was then one branch over
  the target (47 of 52). The receiver framing rows drive its five missed branches (52 of 52
  on the link testbench alone), but `make coverage` has not run since, and a failing row stops
  before the simulator writes its counts.
- `fabric-hotspot` and `fabric-hotspot-noiso` take 250 to 430 s alone, but have run past 900 s
  on a loaded machine (1,052 s at a load of 25, and beside the formal and mutant steps of a
  6-core CI run), so `TEST_TIMEOUT` is 1,800 s and formal and the mutant rows run at the
  lowest priority beside the test step.

Reference model:

- The model leaves the whole switch unchecked while a port is held in soft reset and for 130
  cycles after, allows 24 cycles from a changed CAM prefix to the lost flag and 64 cycles of
  transfer after an input flush, and allows a SAQ grant picked in the cycle its Xoff flag
  rose, because the specification gives no figure for those steps or for the timing of the
  observation outputs.
- A packet lost in a transfer during a flush of empty input queues is reported as lost rather
  than flushed, because no observation output shows such a flush.

Mutants:

- M31 and M116 are waived. M116 is a real difference: it delays by one cycle a buffer flush or
  head discard that falls in the cycle after a flush, which the specification does not bound.
- M27 repeats the line and fault of M24.
- Two proofs rest on reduced sizes or on a tie of undefined values: M91 is proved on the free
  list at 16 cells (128 did not finish), and M118 with undefined bits tied to zero, where
  synthesis may take either value.
- M130 is killed only in four-state simulation (`unit-outq-ovf-4state`).

Design behaviour:

- XOFF round trip: the specification's table fits the 64 cycles of the budget only with a PHY
  delay of at most 14 cycles each way (the harness uses 8, which gives 52). Three of its cycles
  come from the registered XOFF acknowledge, which takes one request every second cycle, and a
  request per SAQ that carries its value would give them back. A NAK, ACK and CREDIT ahead of
  the XOFF and the seven control words ahead of the upstream's last START are not forced in
  the same round by any test.
- An XOFF that matches an overflow entry exactly only restarts the age of that entry, also
  when a CAM entry is free, where the specification (Queue choice and isolation, Allocation)
  has it allocate the entry and free the overflow entry.
- The register block does not enforce the rule that ties `RESIDENCY` to `HOL_TIMEOUT` (at
  least (`HOL_TIMEOUT` + 64) / 16, and 0 while `HOL_TIMEOUT` is 0), so software must keep it
  (specification, Registers, Identification and configuration).
- A discard holds the reader for up to nine cycles. When every read waits behind one discard
  of eight cells, 32-word packets still leave at 1.26 words per cycle, but 1-word packets get
  0.10 words per cycle, below the link rate (`unit-cbuf-discard`).
- The input keeps records of eight queued packets with a bad trailer. A ninth is passed on and
  dropped or nullified by the output, as the specification states.
