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
  scrub corrects data rows, link and free-list entries in idle RAM slots, an ownership bit per cell catches a double pop
  or push at once, and a sweep finds a lost cell. A pointer error or an audit failure
  flushes that buffer and rebuilds its free list while the port's other side runs on.
- Input queues: eight detection queues and four SAQs with a longest-prefix CAM, a two-cycle
  lookup that commits in its second cycle, allocation on detection and on internal XOFF,
  markers (nested parents included), upstream XOFF/XON with refresh, release, 40-cell
  reserves taken from space not promised to the upstream, and the 1,280 B bound enforced by
  a busy NAK. A queue offers its next head in the cycle after a grant. A head whose trailer
  arrived bad is dropped before it is granted.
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
  copy of the tree and run against its test. `dv/mutants/run.py --check` builds nothing and
  confirms that every row names the line that holds its text.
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
| Link errors, 200,000 packets | as above | all 200,000 delivered, none lost, 97.9% of the error-free goodput; the error-free reference run has no mismatch, the link-error run fails on one reference-model mismatch (see known issues) | `./obj/pc_fabric --topo leaf4spine2 --scenario linkerr --packets 200000 --seed 4` |
| Line rate, 1-word packets, every output | 0.219 payload words per cycle (1.34 Gb/s) | 0.219 | `make test` (`fabric-line-rate`) |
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
- The cell audit does not find a cell that stays owned after its packet has gone (a cell
  link rewritten to another valid codeword whose target is in use); it finds it only when
  that cell is freed twice. Discards of a packet run in the reader's place, up to about ten
  cycles per packet.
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
- The output queues still keep their own copy of the marker logic in `pc_outq_iso`. The input
  queues use the shared `pc_marker`, which has a mode for the output side that has not yet
  been simulated there.
- Mutants: two rows are waived with their reasons in `dv/mutants/table.tsv` (M31, M32). M27
  repeats the line and fault of M24, because the draw picked that line twice. Rows leave the
  table only when their line is gone, and three output-queue rows followed their lines into
  the files split from `pc_outq.sv`.
- CI took 89 minutes on 8 cores in its last run, which shared the machine with a layout and
  a 200,000-packet run, far above the half hour aimed at. The mutant step took 49 minutes
  of it.
