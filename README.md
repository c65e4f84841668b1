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
  offers its credit and replay rooms from flops.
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
  the upstream are decided in one place. A queue offers its next head in the cycle after a grant. A head whose trailer
  arrived bad is dropped before it is granted.
- Allocator and crossbar: separable input-first allocator, 8 inputs by 12 queues to 8 outputs,
  round robin, exact output allowance, parking, 128-bit registered crossbar, speedup 2. A
  head with a request in the allocator is never discarded, and a grant into an output fenced
  meanwhile becomes a discard.
- Output queues: normal queue and four SAQs, allocation on an unmatched link XOFF, overflow
  table, Xoff ageing, markers in grant order, internal XOFF/XON to the inputs, packets handed
  to the transmitter back to back. A release is announced to the allocator a cycle before it
  takes effect, and an offered header is never withdrawn.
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
missing, and runs the steps below in order, each on every core that the run may use (`nproc`).
A step that fails stops the run, and each step prints its time.

| Step | Command | Checks |
| --- | --- | --- |
| lint | `make -j lint` | Verilator `-Wall` and slang on the design, with and without the checkers |
| elab | `make elab` | synthesis reads the whole design and refuses latches, combinational loops, undriven and multiply driven nets |
| build | `make -j fabric units` | every unit testbench and the harness `obj/pc_fabric`, all at once |
| test | `make test` | the unit testbenches and top-level scenarios of `dv/tests.list`, one per core |
| formal | `make formal` | the SymbiYosys proofs of `dv/formal/` |
| mutants | `make mutants-ci` | the rows of `dv/mutants/table.tsv` marked `ci` |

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
  them and shares its job slots with their C++ builds.
- The tests of the list start in list order, longest first, and each fails after 900 s
  (`TEST_TIMEOUT`). A test with status `known` is a listed known issue and may fail. The
  runner ends with one line, `N passed, N failed`, and keeps a log per test in
  `build/test-logs/`. No scenario is shortened for CI.
- Every C++ compile goes through the object cache of `dv/mutants/run.py`. The mutant step
  takes the test results of the test step when its sources are the same, so it builds no
  unmutated copy, and a mutant build compiles only the files that its line changes.
- `dv/mutants/run.py --check` builds nothing. It confirms that every row names the line
  that holds its text and that every unit has a row in the CI share.

CI time of the whole `.ci/run` on a clean clone with an empty HOME, in seconds per step:

| Cores | lint | elab | build | test | formal | mutants | Total | Commit |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| 2 (`taskset -c 0,1`) | 79 | 2 | 1,824 | 302 | 166 | 169 | 2,542 (42 min) | a51d073 |
| 2 (`taskset -c 0,1`) | 95 | 3 | 2,039 | 311 | 173 | 164 | 2,785 (46 min) | 19a1a06 |
| 8 | not measured on this tree | | | | | | | |

Both 2-core runs shared the machine with builds on the other six cores. The second used
3% less CPU time (4,029 s against 4,166 s of user time) after the set-up code went to
`-O0`, but got less of its two cores (153% against 173%), so its longer wall time does not
measure that change.

The limits are 30 minutes on 8 cores and 100 minutes on 2. The build step is most of the
run. The cell-buffer testbench alone is 164 MB of generated C++, more than the harness,
because its cycle task is inlined at every call, and on 2 cores its compile ran for 25 of
the 30 minutes of the build step. The longest test is `fabric-hotspot-noiso` (206 s), which
bounds the test step on many cores. A new testbench adds its build to the build step, and a
new CI mutant row adds one mutant build and one test run (the six rows on unit testbenches
took 169 s on 2 cores).

CI does not run the checks below. Each is a make target, listed with its last result.

| Check | Command | Last result | Commit |
| --- | --- | --- | --- |
| Every mutant row, `full` and `ci` | `make mutants` | 28 killed and 2 waived | RTL of 830b519, input-queue rows again on d1524a4 |
| Line and branch coverage | `make coverage` | fails, 97.8% of lines and 96.9% of branches without the two hot-spot runs, 33 of 35 cover points | 81832ea |
| Link errors, 200,000 packets | `make linkerr-200k` | fails on one reference-model mismatch, all 200,000 packets delivered at 97.9% of the error-free goodput | fc8af72 (RTL and harness unchanged since) |
| Protocol models | `make model` | passes | e769f24 (models unchanged since) |
| Synthesis of the whole switch | `make synth` | fails, 96 MHz missed by 1.12 ns at the slow corner | fc8af72 |
| Layout | `make pnr` | fails, only `pnr-pc_alloc` and `pnr-pc_xbar` pass on this RTL | 3fd2166 |

Other targets are `make sim4-NAME` (a unit testbench in four-state simulation) and
`make synth-BLOCK`. The tools that run each step and their versions are listed in
`tools/README.rst`.

## Measured results

Figures from the runs of this tree. Each names the make target or command that measured it.

| Item | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Idle switch, header in to header out | at most 24 cycles | 17 cycles at worst | `make test` (`fabric-idle-single`) |
| Hot spot, throughput to other destinations during the window | within 10% of before | 98.7% of before | `make test` (`fabric-hotspot`) |
| Hot spot with isolation off (`--iso off`) | shows that the scenario needs isolation | 81.0% of before | `make test` (`fabric-hotspot-noiso`) |
| Hot spot, every SAQ free after the last hot-spot delivery | within 1,000 cycles | 214 cycles | `make test` (`fabric-hotspot`) |
| Link errors, same seed, packets and load as the error-free run | none lost, duplicated or reordered, goodput at least 90% | none lost, goodput 99.5% (single) and 98.7% (fabric) | `make test` (`fabric-linkerr-single`, `fabric-linkerr-fabric`) |
| Link errors, 200,000 packets | as above | all 200,000 delivered, none lost, 97.9% of the error-free goodput; the error-free reference run has no mismatch, the link-error run fails on one reference-model mismatch (see known issues) | `./obj/pc_fabric --topo leaf4spine2 --scenario linkerr --packets 200000 --seed 4` |
| Line rate, 1-word packets, every output | 0.219 payload words per cycle (1.34 Gb/s) | 0.221 | `make test` (`fabric-line-rate`) |
| Line rate, 32-word packets | 0.800 words per cycle (4.92 Gb/s) | 0.865 (5.31 Gb/s) | `make test` (`fabric-line-rate`) |
| Line rate, 1 to 32 words | 0.728 to 0.735 words per cycle | 0.758 to 0.763 | `make test` (`fabric-line-rate`) |
| One input queue of 1-word packets into an empty output | one grant per 2 cycles | 0.500 packets per cycle | `make test` (`fabric-one-queue`, also `unit-inq`, `unit-alloc`) |
| Pointer error in an input buffer | port recovers, other ports lose nothing | flush and rebuild, headers taken again 292 cycles after the error, no loss elsewhere; a leaked cell found by the audit after 411 cycles (one sweep is 1,024) | `make test` (`fabric-pointer-error`) |
| Protocol models | no error | `link.m` 4,017,666 states, `port.m` 133,412 states (in 633 s on a loaded machine), no error; each rule switched off fails | `make model` |
| Formal proofs | proved | 7 of 7 (six unbounded, the crossbar bounded at depth 8) | `make formal` |
| Mutants | every row killed or waived (at most two) | 28 killed and 2 waived (the RTL of this tree; the 7 input-queue rows also after the last testbench fix) | `make mutants` |
| Line and branch coverage | 90% of lines and branches, every cover point hit | 97.8% of lines and 96.9% of branches on an earlier tree, without the two hot-spot runs, 33 of 35 cover points hit (see known issues) | `dv/coverage/report.py` over the runs listed in `doc/verification.rst` |
| Clock, whole switch at the slow corner | 96 MHz | missed by 1.12 ns (see known issues) | `make synth` |

The line-rate targets are the link rate less START, header and END per packet and one ACK
and one CREDIT per 16 cycles (the specification, Line rate). Synthesis and layout figures
per unit are in `doc/implementation.rst`, and the results of every scenario are in
`doc/verification.rst`.

## Known issues

Each line is a failing test, a missed target, a check not run or a part not built yet, with
its reason.

- Clock: after three rounds of fixes in the RTL, the whole switch still misses 96 MHz at
  the slow corner by 1.12 ns (`make synth`, from 7.84, 3.54 and 1.79 ns). The worst paths
  are the transmit room and START charge of `pc_fc`, the CAM marks and the flush count of
  `pc_outq`. Each unit but `pc_inq` met the clock alone in its last `make synth-BLOCK` run
  (`doc/implementation.rst`). `pc_inq` alone misses by 6.87 ns in the estimate (the
  script of `make synth-pc_inq`), first on paths of its cell buffer, then on paths from the
  port reset and fence inputs, and its isolation logic by 3.2 ns on the enqueue into the
  marker. `make synth` and
  `make pnr` fail until these paths are fixed.
- `pc_inq` still has combinational paths from input ports to output ports. Timing the
  synthesized unit from every input to every output found these:
  - `cfg.port_rst` to the beat outputs (the close of a transfer cut by a port reset),
    `hdr_accept`, `hdr_busy`, `head_valid` and `xfer_done`,
  - `cfg.port_fence` to `head_eligible`,
  - `req.head_busy` to `head_valid`, through the start of a buffer flush,
  - the grant, port reset and fence inputs to the observation outputs.

  The RTL also has `beat.ready` to `xfer_done`. Each needs a register, or a row in the
  specification's table of same-cycle signals.
- Layout: `make pnr-pc_alloc` and `make pnr-pc_xbar` pass on this tree (allocator +0.50 ns
  slow and +2.37 ns fast, crossbar +2.23 ns and +2.86 ns, no router DRC, both proved equal).
  The layouts of the other small units predate this round. `pc_inq`, `pc_outq`, the cell buffers and the whole switch have not passed
  `make pnr`. The
  synthesized netlist has not been simulated from unknown values.
- Coverage is not in CI. `make coverage` builds the harness with coverage and without
  optimization, in which the two hot-spot runs take far too long, and two cover points of
  the output queues (a release meeting a grant, a release meeting an XOFF) are never hit,
  so the report fails. The figures above were merged from runs of an earlier tree
  (`doc/verification.rst`, Coverage) and have not been repeated on this one.
- The chain check covers cell links only. A packet link rewritten to another valid codeword
  is not found when it is followed, and the cells of the packets it skips are found by the
  residency check, within twice the limit (about 350 ms at the default `RESIDENCY`).
- The chain check, the residency check and the registered buffer ports have been run in
  the unit testbenches of the cell buffer, the queue units and the register block in the
  four-state simulator only, and `pointer-error`, `sram`, `hol-timeout`, `random-init` and
  `uniform` on `single` in a harness built by that simulator's Verilator-compatible front
  end. The Verilator builds of the cell-buffer testbench and the harness did not finish on
  the loaded machine, and the other fabric scenarios have not been run on this change.
- A discard holds the reader for up to nine cycles. When every read waits behind one
  discard of eight cells, 32-word packets still leave at 1.26 words per cycle, but 1-word
  packets get 0.10 words per cycle, below the link rate (`unit-cbuf-discard`).
- The input keeps records of eight queued packets with a bad trailer. A ninth is passed on
  and dropped or nullified by the output, as the specification states.
- The reference model does not check marker clearing at the outputs (the specification
  gives no bound), allows 400 cycles after a reset or fence before it reports a missing
  packet, allows two cycles between a changed CAM prefix and the lost flag, and reports a
  packet lost in a transfer during a flush of empty input queues as lost rather than
  flushed.
- The 200,000-packet link-error run (outside the test list) delivers every packet, but its
  link-error half reports one reference-model mismatch that has not been traced: an output
  SAQ of switch 0 whose Xoff flag cleared in the cycle of its last XOFF without an XON.
- Mutants: two rows are waived with their reasons in `dv/mutants/table.tsv` (M31, M32). M27
  repeats the line and fault of M24, because the draw picked that line twice. Rows leave the
  table only when their line is gone, and three output-queue rows followed their lines into
  the files split from `pc_outq.sv`.
- CI took 89 minutes on 8 cores in its last run, which shared the machine with a layout and
  a 200,000-packet run, far above the half hour aimed at. The mutant step took 49 minutes
  of it.
