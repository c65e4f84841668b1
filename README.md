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
  the charge carried in START, ACK and CREDIT at most once per 16 cycles.
- Cell buffers: 32-byte payload cells in linked lists, 8 KiB per input and 4 KiB per output
  on SG13G2 two-port SRAM macros, SECDED on data, descriptors, links and free-list entries.
  Cells are reserved by count and taken one at a time from a free list on a RAM. A background
  scrub corrects link and free-list entries, an ownership bit per cell catches a double pop
  or push at once, and a sweep finds a lost cell. A pointer error or an audit failure
  flushes that buffer and rebuilds its free list while the port's other side runs on.
- Input queues: eight detection queues and four SAQs with a longest-prefix CAM, a two-cycle
  lookup that commits in its second cycle, allocation on detection and on internal XOFF,
  markers (nested parents included), upstream XOFF/XON with refresh, release, 40-cell
  reserves taken from space not promised to the upstream, and the 1,280 B bound enforced by
  a busy NAK. A queue offers its next head in the cycle after a grant.
- Allocator and crossbar: separable input-first allocator, 8 inputs by 12 queues to 8 outputs,
  round robin, exact output allowance, parking, 128-bit registered crossbar, speedup 2. A
  head with a request in the allocator is never discarded, and a grant into an output fenced
  meanwhile becomes a discard.
- Output queues: normal queue and four SAQs, allocation on an unmatched link XOFF, overflow
  table, Xoff ageing, markers in grant order, internal XOFF/XON to the inputs, packets handed
  to the transmitter back to back.
- RAS and registers: head-of-queue timeout on every input and output queue, CAM and overflow
  entries in two parity-checked copies with repair and a drain-then-free outcome when both
  fail, first-error capture, per-port error, timeout, repair, flush and audit counters,
  fencing, port soft reset, per-port traffic counters, isolation status, interrupt status and
  enable.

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

The test command, which CI runs on a clean clone, is:

```
make lint elab test formal mutants
```

- `make lint`: Verilator `-Wall` and slang on the design, with and without the checkers.
- `make elab`: the synthesis tool reads the whole design and refuses latches, combinational
  loops, undriven and multiply driven nets.
- `make test`: the unit testbenches and the top-level scenarios of `dv/tests.list`, with
  assertions on and the reference model checking every queue, CAM and credit event. The
  harness is built as `obj/pc_fabric` and takes a topology and a scenario:

  ```
  ./obj/pc_fabric --topo single --scenario idle-latency
  ./obj/pc_fabric --topo leaf4spine2 --scenario hotspot --seed 11
  ./obj/pc_fabric --topo leaf4spine2 --scenario linkerr --packets 200000 --seed 4
  ./obj/pc_fabric --topo single --scenario port-reset --port 5 --seed 2
  ```

- `make formal`: the SymbiYosys proofs of `dv/formal/`.
- `make mutants`: the deliberate one-line faults of `dv/mutants/table.tsv`, each applied to a
  copy of the tree and run against its test.
- Outside CI: `make coverage` (line and branch coverage of the RTL over the whole test list),
  `make model` (the rumur protocol models), `make sim4-NAME` (a unit testbench in four-state
  simulation), `make synth`, `make synth-BLOCK`, `make pnr`.

The tools that run each step and their versions are listed in `tools/README.rst`.

## Measured results

Figures from the runs of this tree. Each names the make target or command that measured it.

| Item | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Idle switch, header in to header out | at most 24 cycles | 16 cycles at worst | `make test` (`fabric-idle-single`) |
| Hot spot, throughput to other destinations during the window | within 10% of before | 98.0% of before | `make test` (`fabric-hotspot`) |
| Hot spot with isolation off (`--iso off`) | shows that the scenario needs isolation | 81.0% of before | `make test` (`fabric-hotspot-noiso`) |
| Hot spot, every SAQ free after the last hot-spot delivery | within 1,000 cycles | 178 cycles | `make test` (`fabric-hotspot`) |
| Link errors, same seed, packets and load as the error-free run | none lost, duplicated or reordered, goodput at least 90% | none lost, goodput 99.5% (single) and 98.7% (fabric) | `make test` (`fabric-linkerr-single`, `fabric-linkerr-fabric`) |
| Link errors, 200,000 packets | as above | all 200,000 delivered, none lost, 97.6% of the error-free goodput; the run fails on three reference-model mismatches (see known issues) | `./obj/pc_fabric --topo leaf4spine2 --scenario linkerr --packets 200000 --seed 4` |
| Line rate, 1-word packets, every output | 0.219 payload words per cycle (1.34 Gb/s) | 0.215 | `make test` (`fabric-line-rate`) |
| Line rate, 32-word packets | 0.802 words per cycle (4.93 Gb/s) | 0.852 (5.24 Gb/s) | `make test` (`fabric-line-rate`) |
| Line rate, 1 to 32 words | 0.726 to 0.733 words per cycle | 0.745 to 0.750 | `make test` (`fabric-line-rate`) |
| Pointer error in an input buffer | port recovers, other ports lose nothing | flush and rebuild, headers taken again 292 cycles after the error, no loss elsewhere; a leaked cell found by the audit after 411 cycles (one sweep is 1,024) | `make test` (`fabric-pointer-error`) |
| One input queue, minimum packets | one grant per 2 cycles | 0.500 grants per cycle in the unit testbenches; not measured at the top level | `make test` (`unit-inq`, `unit-alloc`) |
| Protocol models | no error | `link.m` 4,017,666 states, `port.m` 91,384 states, no error; each rule switched off fails | `make model` |
| Formal proofs | proved | 7 of 7 (six unbounded, the crossbar bounded at depth 8) | `make formal` |
| Mutants | every row killed or waived (at most two) | 22 killed and 2 waived; 6 link-receiver rows, whose lines had moved by one, were corrected after the last full run and not rerun (see known issues) | `make mutants`, and `dv/mutants/run.py --units cbuf` for M37 |
| Clock, whole switch at the slow corner | 96 MHz | missed by 1.79 ns (see known issues) | `make synth` |

The line-rate targets are the link rate less START, header and END per packet and one ACK
and one CREDIT per 16 cycles (the specification, Line rate). Synthesis and layout figures
per unit are in `doc/implementation.rst`, and the results of every scenario are in
`doc/verification.rst`.

## Known issues

Each line is a failing test, a missed target or a part not built yet, with its reason.

- Clock: after two rounds of fixes in the RTL, the whole switch still misses 96 MHz at the
  slow corner by 1.79 ns (`make synth`, from 7.84 ns and then 3.54 ns). The worst paths are
  the port counters of `pc_csr`, whose per-port write-mask copies synthesis merges into one
  flop, and the available-cell count of `pc_inq`. Each unit met the clock alone in its last
  `make synth-BLOCK` run of this round (`doc/implementation.rst`). `make synth` and
  `make pnr` fail until these paths are fixed.
- Layout: `pc_alloc`, `pc_xbar` and `pc_notify` were laid out after this round's changes and
  proved equal to their RTL. `pc_inq`, `pc_outq`, the cell buffers and the whole switch have
  not passed `make pnr`, and the other units' layouts predate this round. The synthesized
  netlist has not been simulated from unknown values.
- `fabric-line-rate` fails for 1-word packets: the lowest output carries 0.215 payload words
  per cycle against 0.219, and mixed sizes leave an output idle for one word while a whole
  packet waits. 32-word and mixed packets reach their goodput.
- One grant every two cycles from a single input queue (review finding R10) is measured and
  asserted in the input-queue and allocator testbenches only. No top-level scenario drains a
  backlog of minimum-size packets from one input queue yet.
- `fabric-cam-parity` fails in the reference model only. When both copies of an input CAM
  entry fail, the monitor shows the failing copy's prefix, and the model takes the change as
  a release and a new allocation. The run also reports one credit-limit mismatch that has
  not been traced. The design's outcome (repair, one `CAM_LOST`, refusals, drain, free, no
  loss or reorder) is as specified.
- The 200,000-packet link-error run (outside the test list) ends with three reference-model
  mismatches that have not been traced: an output SAQ released before its internal XON went
  out (twice, on switches 0 and 2) and one output drop that the model matched to an intact
  copy of the packet. Its error-free reference run reports the first kind once, and the
  harness does not yet fail the reference run on a mismatch.
- Coverage: `make coverage` is built but has not been run on this tree, so the 90% line and
  branch target is not shown and coverage is not in CI.
- The cell audit does not find a cell that stays owned after its packet has gone (a cell
  link rewritten to another valid codeword whose target is in use); it finds it only when
  that cell is freed twice. Discards of a packet run in the reader's place, up to about ten
  cycles per packet. Data rows are checked only when read, not scrubbed.
- A packet whose trailer is known bad is not dropped at an input queue head; it is passed on
  and nullified downstream.
- In four-state simulation (`make sim4-inq`), the cell buffer's held-row assertion fires once
  per buffer flush; the two-state runs do not report it. The other unit testbenches pass in
  four-state simulation where they were run (cell buffer, output queues, link, flow control,
  registers).
- The reference model does not check marker clearing at the outputs, allows 400 cycles after
  a reset or fence before it reports a missing packet, and excuses every packet of an input
  in flight during a flush.
- `pc_outq.sv` holds about 850 lines of logic, above the size at which we split a file. The
  marker logic is written twice, in `pc_inq_iso` and `pc_outq_iso`.
- Mutants: two rows are waived with their reasons in `dv/mutants/table.tsv` (M31, M32). Nine
  rows left the table because their lines are gone, and nine were drawn to replace them. M37
  (the start of a discard in the cell buffer) survived the last full run and is killed by a
  test added after it. Six link-receiver rows reported their lines gone in that run because
  they had moved by one line; their line numbers were corrected and they were not rerun.
