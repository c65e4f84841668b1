# Palmchat-SW

Palmchat-SW is an eight-port lossless cut-through packet switch written in SystemVerilog. Each
port runs 6.144 Gb/s in each direction (one 64-bit word per cycle at 96 MHz), 49 Gb/s for the
switch. It isolates congestion trees as they form: detection queues per output at every input,
four CAM-managed isolation queues (SAQs) per input and per output keyed by a route prefix,
ordering markers, and congestion notification carried in the Xon/Xoff flow-control words. A
SAQ is released as soon as it is empty, unblocked and in Xon. Links have credits, go-back-N
retry and nullification of cut-through packets, buffers are SECDED protected, and management
is an APB4 slave with one interrupt. The target is IHP SG13G2 at 96 MHz with one clock.

This is release 1.0 of Palmchat-SW (`VERSION`).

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
  parity-checked copies with repair from a checked source and a drain-then-free outcome when
  both fail, first-error capture, per-port error, timeout, repair, flush, audit and traffic
  counters, fencing, port soft reset, isolation status, interrupt status and enable. Every
  APB transfer takes one wait state.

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
| `dv/` | unit testbenches (`dv/tb/`), the top-level harness `pc_fabric` (`dv/fabric/`), SRAM models and the fault module bound into testbench builds, formal proofs, protocol models, mutants, coverage, the test list `dv/tests.list` |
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
missing, and runs lint (`make -j lint`), elaboration (`make elab`), the build (`make -j
fabric units`), the test list (`make test`), the formal proofs (`make formal`) and every row
of the mutant table (`make mutants`). On four cores or more formal and the mutant rows run
beside the test step at the lowest priority. Its time on a clean clone with an empty HOME:

| Cores | lint | elab | build | test | formal | mutants | Total | Result | Commit |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| 8 | 58 | 2 | 261 | 1,100 | 1,113 | 1,105 | 1,434 (24 min) | passed | c41a2a7 |
| 2 (`taskset -c 0,1`) | 57 | 2 | 806 | 1,150 | 330 | 1,953 | 4,298 (72 min) | passed | 83d1abc |

Times are in seconds. The limits are 30 minutes on 8 cores and 100 minutes on 2. The two runs
shared the machine with each other, with a gate-level run of the switch netlist, synthesis,
layouts, test runs and four-state runs, at a load of up to 19, so both are upper bounds
(01a3754 took 734 s on 8 cores and 2,502 s on 2 beside one other run). The two-core run is of
83d1abc, whose test list lacks two output-queue rows of this tree and whose output queues
precede their allowance mend. The commits after c41a2a7 change documents and, without
changing behaviour, two pieces of testbench code (one shared topology guard of the harness and
one test tail of the input-queue testbench), whose rows pass on 9c0de45.

The switch is laid out unit by unit: `make pnr` takes every unit and both cell buffers alone
through synthesis, layout and the equivalence proofs, from one config (`syn/config.mk`) and
one SDC (`syn/pc_unit.sdc`) that gives each unit the budgets of its ports in the switch. The
whole switch, about 1.4 million cells, is synthesized and timed whole by `make synth` with
`syn/pc_switch.sdc`, and its netlist is simulated by `make gls-switch`. The tools that run each
step, and their versions, are listed in `tools/README.rst`.

## Checks and their last results

| Check | Make target | In CI | Last result | Commit |
| --- | --- | --- | --- | --- |
| Lint | `make lint` | yes | passes | c41a2a7 |
| Elaboration | `make elab` | yes | passes | c41a2a7 |
| Unit and fabric tests | `make test` | yes | 169 passed, 1 known failing (`fabric-hotspot-s5`), every two-state row from seeded random state | c41a2a7 |
| Formal proofs | `make formal` | yes | 7 of 7 (six unbounded, the crossbar bounded at depth 8) | c41a2a7 |
| Mutants (deliberate test bugs) | `make mutants` | yes | 127 rows: 105 killed, 20 proved equivalent by a tool, 2 waived, 0 survived | c41a2a7 |
| Line and branch coverage | `make coverage` | no | 99.7% of lines, 99.4% of branches, every unit at 90% or more, 35 of 35 cover points, in 10 minutes with `NPROC=5`, not run since the mends of the receiver, queues and cell buffer | 8f1ee1a |
| Four-state run of every unit testbench | `make sim4-NAME` | no | 9 of 9 pass with seed 1 | c41a2a7 |
| Link errors, 200,000 packets | `make linkerr-200k` | no | every packet delivered once, no mismatch, 98.8% of the error-free goodput, 35 minutes, not run on this tree | abf3c6a |
| Protocol models | `make model` | no | no error, each rule switched off fails | 9c9670e |
| Synthesis of every unit | `make synth-BLOCK` (the first step of `make pnr-BLOCK`) | no | 12 of 12 meet 96 MHz | per block, 7963542 to 8bff2c1 |
| Synthesis of the whole switch | `make synth` | no | fails, 96 MHz missed by 0.21 ns at the slow corner, the best figure so far | 01ece46 |
| Layout of every unit | `make pnr-BLOCK` | no | 12 of 12 meet both corners, every net routed, no router DRC, proved equal | per block, 7963542 to 8bff2c1 (implementation notes) |
| PDK DRC | `make drc-BLOCK` | no | not run on the layouts of this tree. On older layouts `pc_fc` only the density minimums left to the chip's fill, `pc_cbuf_out` and `pc_ltx` 37 of 37 rule tables clean and their remaining rules unfinished after an hour | abf3c6a, d1363e7 |
| Unit netlists from X | `make gls-UNIT` | no | 8 of 8 pass (`pc_fc`, `pc_lrx`, `pc_ltx`, `pc_alloc`, `pc_xbar`, `pc_notify`, `pc_ras`, `pc_csr`) | per unit, 2c4969c, 99209d5 and f1ebd91 (implementation notes) |
| Switch netlist from X | `make gls-switch` | no | passes with seed 1, no unknown output after reset (seeds 1 to 3 on abf3c6a) | 01ece46 |

The implementation notes give the figure and commit of every synthesis, layout, DRC,
equivalence and gate-level run, and the verification notes the result of every test row,
proof and mutant.

## Measured results

Each figure names the make target that measured it. Figures of `make test` are from the CI
run of c41a2a7.

| Item | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Idle switch, header in to header out | at most 24 cycles | 18 cycles at worst, single and leaf4spine2 | `make test` (`fabric-idle-single`, `fabric-idle-fabric`) |
| Hot spot, throughput to the other destinations during the window | within 10% of before | 96.6% of before | `make test` (`fabric-hotspot`) |
| Hot spot with isolation off | shows that the scenario needs isolation | 86.1% of before | `make test` (`fabric-hotspot-noiso`) |
| Hot spot, every SAQ free after the last hot-spot delivery | within 1,000 cycles | 46 cycles with seed 11, missed with seed 5 (known issues) | `make test` (`fabric-hotspot`, `fabric-hotspot-s5`) |
| Link errors, same seed, packets and load as the error-free run | none lost, duplicated or reordered, goodput at least 90% | none lost, 98.8% (single) and 99.4% (leaf4spine2) | `make test` (`fabric-linkerr-single`, `fabric-linkerr-fabric`) |
| Link errors, 200,000 packets | as above | 200,000 delivered, none lost, no mismatch, 98.8% | `make linkerr-200k` on abf3c6a |
| Line rate, 1-word packets, every output | 0.219 payload words per cycle (1.34 Gb/s) | 0.219 at the lowest output | `make test` (`fabric-line-rate`) |
| Line rate, 32-word packets | 0.800 words per cycle (4.92 Gb/s) | 0.865 (5.31 Gb/s) | `make test` (`fabric-line-rate`) |
| Line rate, 1 to 32 words | 0.739 and 0.735 words per cycle for the mixes of the two permutations | 0.768 and 0.763 | `make test` (`fabric-line-rate`) |
| One input queue of 1-word packets into an empty output | one grant per 2 cycles | 0.500 packets per cycle | `make test` (`fabric-one-queue`) |
| Pointer error in an input buffer | port recovers within 320 cycles, other ports lose nothing | headers taken again 291 cycles after the error, a leaked cell found after 408 cycles, a rewritten link found as `AUDIT_LINK` 72 cycles after it was written, no loss elsewhere | `make test` (`fabric-pointer-error`) |
| Fenced port | every arriving packet refused with a NAK without the busy bit and counted | 8 STARTs, 8 NAKs, `RX_DISCARDS` 8 | `make test` (`fabric-fence`) |
| XOFF round trip | within 64 cycles | 37 cycles at a leaf input fed by a spine, 39 with the XOFF behind the XOFFs of the three other SAQs of its input, with the harness's 8-cycle PHY (the specification's table gives 52 at 8 cycles and 64 at its 14-cycle PHY bound) | `make test` (`fabric-xoff-round-trip`, `fabric-xoff-round-trip-queued`) |
| Clock, every unit alone at the slow corner | 96 MHz | 12 of 12 meet 96 MHz | `make synth-BLOCK` within `make pnr-BLOCK` (implementation notes) |
| Clock, every unit laid out alone, both corners | 96 MHz, hold met | 12 of 12 meet | `make pnr-BLOCK` (implementation notes) |
| Clock, whole switch at the slow corner | 96 MHz | missed by 0.21 ns, the best figure so far | `make synth` on 01ece46 |
| Switch netlist from X | no unknown output, every packet once and in order | 456 packets with seed 1, each once and in order, 17 cycles header to header when idle | `make gls-switch` on 01ece46 |

The line-rate targets are the link rate less START, header and END per packet and one ACK and
one CREDIT per 16 cycles (the specification, Line rate).

## Known issues

Each line is a failing test, a missed target, a check not run or a limit of the design, with
its reason. None is a known loss, corruption or duplication of data or a hang.

Timing and layout:

- The whole switch misses 96 MHz at the slow corner in the synthesis estimate of `make synth`,
  by 0.21 ns on this tree (01ece46), its best figure so far. Every unit meets the clock alone
  with the budgets it has in the switch, and every worst path of the whole netlist lies inside
  a unit that meets alone, where synthesis of the whole switch leaves a wide select less well
  buffered. Three rounds of shorter RTL forms moved the worst paths from unit to unit. The
  worst now run from the lookup of an input queue through its SAQ reserve check into the
  allocation's Xoff prefix register (implementation notes, Timing closure). The switch has no
  layout of its own, because it is laid out unit by unit.
- Several units meet 96 MHz in synthesis by less than the 0.1 ns that a figure moves from run
  to run, and `pc_inq`, `pc_outq` and both cell buffers meet in layout only with a setup
  repair margin of their own (`syn/config.mk`). `pc_outq` meets by 0.058 ns at the slow
  corner, on the path from the input `ctl.cw_body` into the overflow match register.
- A unit laid out alone reaches its flops through a clock tree of 1.5 to 2.4 ns at the slow
  corner while its registered outputs are timed from an ideal edge, so they must come from
  flops with little logic behind them.
- The PDK's DRC has not been run on the layouts of this tree, and none of the six blocks laid
  out again for the receiver, queue and buffer mends has had it. On the layouts of abf3c6a and
  d1363e7 it found only the eight density minimums on `pc_fc`, which are left to the chip's
  fill, and on `pc_cbuf_out` and `pc_ltx`, blocks with macros, all 37 rule tables were clean,
  the density check gave the global minimums and the 800 um window coverage of the metals,
  and the remaining rules did not finish in about an hour. The other blocks have no DRC run.
- The RAS block is laid out with the 58 event inputs of the switch, and its netlist runs
  under the register testbench (`make gls-pc_ras`) at the 42 inputs that the testbench drives.

Gate-level and four-state simulation:

- The unit testbenches of `pc_cbuf`, `pc_inq` and `pc_outq` do not run on a netlist, because
  they read or force internal nets that synthesis removes. These units run at gate level only
  inside the switch netlist (`make gls-switch`).
- The switch netlist run is of the synthesized netlist, not a routed one, since the switch
  has no layout of its own.
- Data outputs of a unit netlist are checked only by the testbench's own compares, and a
  compare with `==` lets an unknown value pass.

Tests:

- `fabric-hotspot-s5` fails. With seed 5 the last SAQ in use at the last hot-spot delivery is
  free 1,004 cycles later, and the background traffic at 70% of link rate allocates new SAQs
  after it, so every SAQ is free only 1,134 cycles after the delivery, where the target asks
  for 1,000. Seed 11 (`fabric-hotspot`) meets it.
- The 200,000-packet link-error run and the protocol models have not run on this tree (their
  last runs were on abf3c6a and 9c9670e).
- `fabric-out-hol-report` drives the case of two discards at one output in one cycle, but it
  also passed on the output queues before their mend, since in one switch every packet to an
  output carries the same route. `unit-outq-drop-pair` fails on that RTL and passes now.
- No test drives an APB transfer that is pending across a chip reset, a port soft reset
  released with the PHY up, or a PHY that comes up long after a chip reset (design review
  RS1 to RS3).
- `fabric-hotspot`, `fabric-hotspot-s5` and `fabric-hotspot-noiso` take 2.5 to 3.5 minutes on
  a core of their own and about 10 minutes beside the formal and mutant steps of a 6-core CI
  run, and have run past 15 minutes on a loaded machine, so `TEST_TIMEOUT` is 1,800 s.
- No test drives the sink of a packet that timed out at the head after it started, with three
  words or more left: a planted fault in the output stream's last-word flag on that path
  passed every test, while the same fault on the payload path fails the checker's
  `a_last_word_flag` in `unit-outq`.
- The output-queue testbench accepts an XOFF after its SAQ leaves internal Xoff, and an XON
  after it enters again, without checking that the bus took the event in that very cycle.
- The cell-buffer checker does not check its three cell-account sums from a fault until the
  flush, because a fault reports accounts that no longer add up. The cell-buffer testbench
  reads the scrub's state to know which planted flips the scrub's write-back overwrites.

Reference model:

- The model allows a SAQ grant picked in the cycle its Xoff flag rose, and it leaves a port
  unchecked while the port is held in soft reset and one cycle after, because the
  specification gives no figure for the timing of the observation outputs.
- `AUDIT_LINK` writes off the oldest running transfer of its input even when the reader was
  discarding, because the event does not say so.
- The registers cannot tell a `CREDIT` event from `ALLOC_REFUSED`, which congested traffic
  raises legitimately, since both count in `ERRORS` and set `IRQ_STATUS.ERROR`, and
  `ERR_CAP` keeps only the first. `fabric-credit-room` therefore judges a refusal for room by
  the NAK without the busy bit on the pins.
- The specification gives no bound for the NAK of a refused header ("comes later"), so the
  link tests check only the count and busy bit of such NAKs.
- An allocation in its second stage in the cycle an input entry is found lost takes the lost
  flags of the cycle before, so the lost entry can become the new entry's marker parent. The
  lost SAQ drains, so we read it as harmless, but no test drives it.
- A packet lost in a transfer during a flush of empty input queues would be reported as lost
  rather than flushed, because no observation output shows such a flush. No scenario does it.
- The port monitors of the harness take the words on `rx_data_i` up to the cycle in which
  `phy_retrain_o` rises, while the port ignores them from two cycles before. An END or XOFF
  in those two cycles would give a false mismatch. `fabric-retrain-ack` places its early
  words past the monitor.

Mutants:

- M31 and M116 are waived. M116 is a real difference: it delays by one cycle a buffer flush or
  head discard that falls in the cycle after a flush, which the specification does not bound.
- M27 repeats the line and fault of M24.
- Two proofs rest on reduced sizes or on a tie of undefined values: M91 is proved on the free
  list at 16 cells (128 did not finish), and M118 with undefined bits tied to zero, where
  synthesis may take either value.
- M130 is killed only in four-state simulation (`unit-outq-ovf-4state`).

Design behaviour:

- Every unit acts on `rst_n` a cycle late, because each registers it before any logic. The
  first cycle of the first-cycle rules of Chip reset is the second after `rst_n` rises.
- An event source that is already waiting in a unit's event picker is merged with a new event
  of the same source, so a `CAM_PARITY` of one entry repeated while the first waits behind
  other events is counted once in `ERRORS`. Discard events (`HOL_TIMEOUT`, `FENCED_DROP`)
  have channels of their own and are never merged. This was found by reading the RTL and has
  no test.
- Flow control applies the CREDIT, CHARGE and INIT words three cycles after they are on
  `rx_data_i`, judged by its own link state then, so such a word counts only if
  `phy_link_up_i` is high in its own cycle and the next.
- An owed XON of an input SAQ waits for the 16-cycle gap after the SAQ's last XOFF, which
  can delay its release by as much.
- A cell of an input SAQ counts as freed only when the buffer returns it to its free list, a
  few cycles after it is read, so an XON and a SAQ release can come that much later.
- A known-bad head whose head-of-queue timer has also run out raises `HOL_TIMEOUT` at an input
  and no event at an output (unless it waits behind its SAQ's marker), as the specification
  states. The two units differ.
- An output drop for a fence can be reported after the fence is cleared, at an idle output in
  the second cycle after, and later by the reader's work on a packet ahead. The specification
  gives the dependency, not a fixed bound.

- XOFF round trip: the specification's table fits the 64 cycles of the budget only with a PHY
  delay of at most 14 cycles each way (the harness uses 8, which gives 52). A NAK, ACK and
  CREDIT ahead of the XOFF and the seven control words ahead of the upstream's last START are
  not forced in the same round by any test.
- The register block does not enforce the rule that ties `RESIDENCY` to `HOL_TIMEOUT`, so
  software must keep it (the register map states it as a programming rule).
- A discard holds the reader for up to nine cycles. When every read waits behind one discard
  of eight cells, 32-word packets still leave at 1.26 words per cycle, but 1-word packets get
  0.10 words per cycle, below the link rate (`unit-cbuf-discard`).
- The input keeps records of eight queued packets with a bad trailer. A ninth is passed on and
  dropped or nullified by the output, as the specification states.
- Flow control asks for a refresh CREDIT two cycles after its period ends, so CREDIT words go
  at least 17 cycles apart where the rule allows 16.
