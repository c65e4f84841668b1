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
  on SG13G2 two-port SRAM macros, SECDED on data, descriptors and pointers.
- Input queues: eight detection queues and four SAQs with a longest-prefix CAM, commit at
  lookup, allocation on detection and on internal XOFF, markers (nested parents included),
  upstream XOFF/XON with refresh, release, 40-cell reserves and the 1,280 B bound enforced by
  a busy NAK.
- Allocator and crossbar: separable input-first allocator, 8 inputs by 12 queues to 8 outputs,
  round robin, exact output allowance, parking, 128-bit registered crossbar, speedup 2.
- Output queues: normal queue and four SAQs, allocation on an unmatched link XOFF, overflow
  table, Xoff ageing, markers in grant order, internal XOFF/XON to the inputs.
- RAS and registers: first-error capture, per-port error counters, fencing, port soft reset,
  per-port traffic counters, isolation status, interrupt status and enable.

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
make lint elab test mutants
```

- `make lint`: Verilator `-Wall` and slang on the design, with and without the checkers.
- `make elab`: the synthesis tool reads the whole design and refuses latches, combinational
  loops, undriven and multiply driven nets.
- `make test`: the unit testbenches and the top-level scenarios of `dv/tests.list`, with
  assertions on. The harness is built as `obj/pc_fabric` and takes a topology and a scenario:

  ```
  ./obj/pc_fabric --topo single --scenario idle-latency
  ./obj/pc_fabric --topo leaf4spine2 --scenario hotspot --seed 11
  ./obj/pc_fabric --topo leaf4spine2 --scenario linkerr --packets 200000 --seed 4
  ./obj/pc_fabric --topo single --scenario port-reset --port 5 --seed 2
  ```

- `make mutants`: the deliberate one-line faults of `dv/mutants/table.tsv`, each applied to a
  copy of the tree and run against its test.
- Outside CI: `make formal` (SymbiYosys), `make model` (the rumur protocol models),
  `make synth`, `make synth-BLOCK`, `make pnr`.

## Measured results

Figures from the runs of this tree. Each names the make target or command that measured it.

| Item | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Idle switch, header in to header out | at most 24 cycles | 15 cycles on every switch | `make test` (`fabric-idle-single`, `fabric-idle-fabric`) |
| Hot spot, throughput to other destinations during the window | within 10% of before | 98.5% of before | `make test` (`fabric-hotspot`) |
| Hot spot, every SAQ free after the last hot-spot delivery | within 1,000 cycles | 111 cycles | `make test` (`fabric-hotspot`) |
| Link errors, default packet counts | none lost, duplicated or reordered, goodput at least 90% | none lost, goodput 99.8% (single) and 91.2% (fabric) of error-free | `make test` (`fabric-linkerr-single`, `fabric-linkerr-fabric`) |
| Link errors, 200,000 packets | as above | all 200,000 delivered once and in order; 10.98 payload words per cycle against 10.29 in the error-free reference run of 50,000 packets | `./obj/pc_fabric --topo leaf4spine2 --scenario linkerr --packets 200000 --seed 4` |
| Allocator, one queue, minimum packets | one grant per 2 cycles per input | 0.500 grants per cycle, crossbar busy every cycle | `make test` (`unit-alloc`) |
| Protocol models | no error | `link.m` 4,017,666 states, `port.m` 37,153 states, no error | `make model` |
| Formal proofs | proved | 7 of 7 (six unbounded, the crossbar bounded at depth 8) | `make formal` |
| Mutants | every row killed, proved equivalent or waived (at most two) | 25 killed, 3 equivalent, 2 waived | `make mutants` |
| Clock, whole switch at the slow corner | 96 MHz | missed (see known issues) | `make synth` |

Synthesis and layout figures per unit are in `doc/implementation.rst`.

## Known issues

Each line is a failing test, a missed target or a part not built yet, with its reason.

- Clock: the whole switch misses 96 MHz at the slow corner in synthesis by 3.54 ns
  (`make synth`, down from 7.84 ns). The worst path is the commit in the lookup cycle of
  `pc_inq`, from its CAM into the queue counts of its cell buffer. `make synth` and `make pnr`
  fail until the paths are fixed in the RTL. Details in `doc/implementation.rst`.
- Layout: eight units were laid out and proved equal to their RTL before the timing fixes;
  `pc_alloc` (now +0.11 ns in synthesis, -0.92 ns after its last layout), `pc_inq`,
  `pc_outq`, the input cell buffer and the whole switch have not passed `make pnr`. The
  synthesized netlist has not been simulated from unknown values.
- One grant every two cycles from a single input queue (review finding R10) holds in the
  allocator's own testbench, but `pc_inq` hides a queue's next head for two cycles after a
  dequeue, so in the switch one queue reaches one grant every four cycles.
- Not built: the head-of-queue timeout (its register exists), the background CAM parity scrub
  and the parity outcome at the outputs (a parity error is reported only), the port flush and
  free-list rebuild after an uncorrectable pointer error (the port is fenced), the background
  cell audit of `pc_cbuf`, and `make coverage`.
- The four-state simulation of the cell-buffer testbench fails 3 of its 10 tests: a bit flip
  that the testbench writes into a flop RAM, which an `always_ff` block also writes, is lost.
  This is a fault of the injection method, not of the design. The other unit testbenches
  pass in that simulator where they were run (link, allocator, crossbar, output queues).
- The top-level reference model does not check each packet's queue choice against the CAM,
  because no register shows the CAM prefixes (`ISO_STATUS` shows only which entries are in
  use).
- An input SAQ allocation asks for 40 cells plus the credit window of available space, more
  than the specification's rule, because `pc_inq` cannot see the cells promised to the
  upstream.
- The restart without resume after a double error in the replay buffer is tested with a
  flow-control model only, not with `pc_fc`; the busy NAK is not in the link testbench.
- Mutants: two rows are waived with their reasons in `dv/mutants/table.tsv` (M16, M31), three
  are proved equivalent by eqy, and four rows left the table (three lines gone, one not legal
  SystemVerilog).
