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
  the upstream are decided in one place. A queue offers its next head in the cycle after a grant. A head whose trailer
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
| 8, alone on the machine | 94 | 4 | 558 | 367 | 205 | 168 | 1,396 (23 min) | 3d3d2e4 |
| 2 (`taskset -c 0,1`) | 81 | 3 | 1,248 | 619 | 193 | 323 | 2,467 (41 min) | 3d3d2e4 |

Both runs passed, with 55 tests passing and the known `fabric-release-race` failing. The
2-core run had the other six cores to itself but for a few minutes of two unit
syntheses and a four-state run.

The limits are 30 minutes on 8 cores and 100 minutes on 2. The build step is most of the
run. The cell-buffer testbench alone is 164 MB of generated C++, more than the harness,
because its cycle task is inlined at every call, so it is compiled at `-O0`. The longest
test is `fabric-hotspot-noiso` (366 s on 8 cores), which bounds the test step on many
cores. A new testbench adds its build to the build step, and a new CI mutant row adds one
mutant build and one test run (the eleven rows took 168 s on 8 cores).

CI does not run the checks below. Each is a make target, listed with its last result.

| Check | Command | Last result | Commit |
| --- | --- | --- | --- |
| Every mutant row, `full` and `ci` | `make mutants` | not run in full on this tree; the rows run with `dv/mutants/run.py --rows` gave 44 killed, 3 proved and 10 argued equivalent, 1 waived, 1 survived (M89), 63 not run | RTL of 1e7c8b6 |
| Line and branch coverage | `make coverage` | not completed (the harness build did not finish on a loaded machine); unit rows alone 98.0% of lines, 96.3% of branches, 35 of 35 cover points | 0f8247b (RTL of 1e7c8b6) |
| Link errors, 200,000 packets | `make linkerr-200k` | not completed on this tree; 50,000 packets with seed 4 pass with no mismatch | e43f4a6 |
| Protocol models | `make model` | passes (`port.m` not yet updated for this round's input queues) | e769f24 |
| Synthesis of every unit | `make synth-BLOCK` | 11 of 12 meet 96 MHz, `pc_inq` misses by 1.03 ns | per unit, `doc/implementation.rst` |
| Synthesis of the whole switch | `make synth` | fails, 96 MHz missed by 1.26 ns at the slow corner | e3a1786 |
| Layout | `make pnr` | fails, `pnr-BLOCK` passes for `pc_lrx`, `pc_ltx`, `pc_xbar`, `pc_notify`, `pc_ras`, `pc_csr` | b6cfd88, db3cd4d, c2a2169 (RTL of 1e7c8b6) |
| PDK DRC | `make drc-pc_fc` | the eight density minimums only | c2a2169 |
| Gate-level simulation from X | `make gls` | passes for `pc_fc`, `pc_alloc`, `pc_xbar`, `pc_ras`, `pc_csr` and `pc_ltx` (RTL of 1e7c8b6) and `pc_notify`; `pc_lrx` not run again | c2a2169, e337e4a, 3d3d2e4 |

Other targets are `make sim4-NAME` (a unit testbench in four-state simulation) and
`make synth-BLOCK`. The tools that run each step and their versions are listed in
`tools/README.rst`.

## Measured results

Figures from the runs of this tree. Each names the make target or command that measured it.

| Item | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Idle switch, header in to header out | at most 24 cycles | 18 cycles at worst, single and leaf4spine2 | `make test` (`fabric-idle-single`, `fabric-idle-fabric`) |
| Hot spot, throughput to other destinations during the window | within 10% of before | 98.6% of before | `make test` (`fabric-hotspot`) |
| Hot spot with isolation off (`--iso off`) | shows that the scenario needs isolation | 81.8% of before | `make test` (`fabric-hotspot-noiso`) |
| Hot spot, every SAQ free after the last hot-spot delivery | within 1,000 cycles | 34 cycles | `make test` (`fabric-hotspot`) |
| Link errors, same seed, packets and load as the error-free run | none lost, duplicated or reordered, goodput at least 90% | none lost, goodput 98.8% (single) and 98.9% (fabric) | `make test` (`fabric-linkerr-single`, `fabric-linkerr-fabric`) |
| Link errors, 200,000 packets | as above | not completed on this tree; 50,000 packets with seed 4 delivered with no mismatch at 99.2% (e43f4a6) | `make linkerr-200k` |
| Line rate, 1-word packets, every output | 0.219 payload words per cycle (1.34 Gb/s) | 0.219 at the lowest output | `make test` (`fabric-line-rate`) |
| Line rate, 32-word packets | 0.800 words per cycle (4.92 Gb/s) | 0.865 (5.31 Gb/s) | `make test` (`fabric-line-rate`) |
| Line rate, 1 to 32 words | 0.731 and 0.739 words per cycle for the two mixes | 0.763 and 0.768 | `make test` (`fabric-line-rate`) |
| One input queue of 1-word packets into an empty output | one grant per 2 cycles | 0.500 packets per cycle | `make test` (`fabric-one-queue`, also `unit-inq`, `unit-alloc`) |
| Pointer error in an input buffer | port recovers, other ports lose nothing | `PTR_DBE` 100 cycles after the flip, headers taken again 296 cycles after the error (limit 320); a leaked cell found by the audit after 408 cycles (one sweep is 1,024); a rewritten link found as `AUDIT_LINK` 468 cycles after the rewrite, no loss elsewhere | `make test` (`fabric-pointer-error`) |
| Fenced port | every arriving packet refused with a NAK without the busy bit and counted | 8 STARTs, 8 NAKs, `RX_DISCARDS` 8, packets taken again 76 cycles after the clear | `make test` (`fabric-fence`) |
| XOFF round trip | within 64 cycles | 64 cycles by the specification's table at its 14-cycle PHY bound, 52 with the harness's 8-cycle PHY; request to XOFF on `tx_data_o` 4 cycles alone, 10 as the fourth of four | specification (Input SAQ), `make test` (`unit-link`) |
| Protocol models | no error | `link.m` 4,017,666 states, `port.m` 133,412 states, no error; each rule switched off fails (`port.m` predates this round's input-queue changes) | `make model` on e769f24 |
| Formal proofs | proved | 7 of 7 (six unbounded, the crossbar bounded at depth 8) | `make formal` |
| Mutants, CI share | every row killed | 11 of 11 killed | `make mutants-ci` |
| Mutants, whole table | every row killed or waived (at most two) | not run in full on this tree (see known issues) | `make mutants` |
| Line and branch coverage | 90% of lines and branches in every unit, every cover point hit | unit rows only: 98.0% of lines, 96.3% of branches, 35 of 35 cover points (see known issues) | `make coverage` on 0f8247b |
| Clock, every unit alone at the slow corner | 96 MHz | 11 of 12 meet, `pc_inq` misses by 1.03 ns | `make synth-BLOCK` (commits in `doc/implementation.rst`) |
| Clock, whole switch at the slow corner | 96 MHz | missed by 1.26 ns (see known issues) | `make synth` on e3a1786 |

Each `make test` figure is from the CI run of this tree on 8 cores (commit 3d3d2e4).

The line-rate targets are the link rate less START, header and END per packet and one ACK
and one CREDIT per 16 cycles (the specification, Line rate). Synthesis and layout figures
per unit are in `doc/implementation.rst`, and the results of every scenario are in
`doc/verification.rst`.

## Known issues

Each line is a failing test, a missed target, a check not run or a part not built yet, with
its reason.

- Clock: the whole switch misses 96 MHz at the slow corner by 1.26 ns (`make synth` on
  e3a1786, from 1.67 ns on 7200bfd). Eleven of the twelve units meet the clock alone with
  the budgets they have in the switch. The three paths that hold the switch lie inside units
  that meet alone: the CAM of an output queue into the parent marks of its marker unit, the
  parity repair of an input queue's CAM copies, and the transmitter's sequence number into
  the CRC-16 of its word (Implementation notes, Every unit after the second round).
  `make synth` and `make pnr` fail until these are shortened in the RTL.
- `fabric-release-race` fails and is listed as known: since this round's timing changes the
  reference model never sees an internal XOFF in the first cycle an input SAQ meets the
  release conditions, also in a sweep widened to 248 rounds. The other three release cases
  are still driven and checked, and no SAQ is lost or released wrongly. A model that also
  counted the XOFF one cycle either side found none, so the rounds no longer bring the
  XOFF near the release. Why is not traced.
- `pc_inq` misses alone by 1.03 ns (`make synth-pc_inq` on e3a1786) on its last path from an
  input port to an output port, `cfg.port_rst` into the beat outputs. The crossbar keeps a
  transfer in the reset cycle only if a beat of it has moved, so the input must decide in
  that cycle. Removing the path needs a registered flag from the register block that a
  port reset comes in the next cycle, or a crossbar that takes the reset a cycle later.
- XOFF round trip: the specification's table fits the 64 cycles of the budget only with a
  PHY delay of at most 14 cycles each way (the harness uses 8, which gives 52 cycles). At
  20 cycles it would take 76. Three of its cycles come from the registered XOFF
  acknowledge, which takes one request every second cycle, and a request per SAQ that
  carries its value would give them back. No top-level test measures the round trip. The
  link testbench checks the flow-control and link rows of the table.
- Layout: `make pnr-BLOCK` passes for `pc_lrx`, `pc_ltx`, `pc_xbar`, `pc_notify`, `pc_ras`
  and `pc_csr`, with the RTL of 1e7c8b6 (commits b6cfd88, db3cd4d, c2a2169). The RTL of
  `pc_lrx`, `pc_notify` and `pc_xbar` has changed since. `pc_fc` was laid out on that RTL
  and missed by 0.59 ns on a path that has since been registered. `pc_inq`, `pc_outq`, the
  cell buffers, `pc_alloc` and the whole switch have not been laid out on this round's
  RTL, and the settings for a second flat attempt at the switch in `syn/config.mk` are
  untried.
- The PDK's DRC found only the eight density minimums on `pc_fc` (`make drc-pc_fc`), which
  are left to the chip's fill. The DRC of a block with macros (`pc_ltx`) did not finish.
- Gate-level simulation from unknown values (`make gls`) passes for `pc_fc`, `pc_alloc`,
  `pc_xbar`, `pc_ras` and `pc_csr` on c2a2169 and `pc_ltx` on e337e4a, on the RTL of
  1e7c8b6, and for `pc_notify` on 3d3d2e4. `pc_lrx` last passed on a5ca8dc, and has not
  run on this tree because the link testbench takes over two hours there. The testbenches
  of the cell
  buffer and the queues force or read internal signals and cannot drive a netlist, nor can
  the top-level harness. Data outputs are checked only by the testbenches' own compares,
  and a compare with `==` lets an unknown value pass.
- Coverage: `make coverage` has not completed on this tree, because the harness build did
  not finish on the loaded machine. Over the 22 unit rows alone it gives 98.0% of lines and
  96.3% of branches, every unit at 90% or more except `pc_notify` (no counts then, its
  testbench failed), and 35 of 35 cover points (commit 0f8247b, RTL of 1e7c8b6). Whether
  `fabric-release-race` hits the two output release cover points is not known.
- Mutants: the table has 123 rows, at least five in every unit and part. The rows run on
  the RTL of 1e7c8b6 gave 44 killed, 3 proved equivalent, 10 equivalent by a written
  argument only, 1 waived (M31) and 1 survivor (M89, `pc_cbuf` free list, open), and 63 rows
  were not run there. M142 to M146 replace five rows whose lines went with the timing
  changes and have not run. The equivalence proofs of M117 and M137 have not finished. M27
  repeats the line and fault of M24. `make mutants` has not been run in full on this tree.
- The 200,000-packet link-error run has not completed on this tree (about five hours on the
  loaded machine). 50,000 packets with the same seed delivered every packet with no
  reference-model mismatch, at 99.2% of the error-free goodput (e43f4a6).
- The protocol model `port.m` does not yet follow the input queues' registered drops and
  lost-entry refusal of this round, and `make model` last ran on e769f24.
- The reference model reports a packet lost in a transfer during a flush of empty input
  queues as lost rather than flushed, because no observation output shows such a flush.
- The chain tags of the cell buffer have no ECC. The register block does not enforce the
  rules that tie `RESIDENCY` to `HOL_TIMEOUT` (at least (`HOL_TIMEOUT` + 64) / 16, and 0
  while `HOL_TIMEOUT` is 0), so software must keep them.
- A discard holds the reader for up to nine cycles. When every read waits behind one
  discard of eight cells, 32-word packets still leave at 1.26 words per cycle, but 1-word
  packets get 0.10 words per cycle, below the link rate (`unit-cbuf-discard`).
- The input keeps records of eight queued packets with a bad trailer. A ninth is passed on
  and dropped or nullified by the output, as the specification states.
- On a loaded machine `fabric-hotspot` and `fabric-hotspot-noiso` can run past the 900 s of
  `TEST_TIMEOUT` (778 s and 1,052 s seen at a load of 25).
