Top-level verification
======================

The top-level testbench is a C++ harness, ``pc_fabric``, built by Verilator
around one or more ``pc_switch`` instances. Every switch pin is driven or
watched by the harness. Endnode models speak the full link protocol, PHY
models join every pair of link ends, and one transaction-level reference
model follows every packet from its source to its destination. Expected
values come from the model and from the interface specification, never from
the design.

Structure
---------

The harness is built from these pieces, all in ``dv/fabric``:

- ``proto``: word layouts, CRC-16 and CRC-32, prefix matching.
- ``link``: the PHY channel, the link receiver, the endnode and the switch
  port monitor.
- ``model``: the reference model and the check tally.
- ``fabric`` and ``main``: topologies, the cycle loop, the APB master,
  traffic sources and the scenarios.
- ``selftest``: a second program that runs two endnodes back to back and
  feeds the reference model by hand, with no RTL.

PHY
~~~

A link is two delay lines of 8 cycles, counted from ``tx_data_o`` to the
partner's ``rx_data_i``, which is within the 20 cycles that the round-trip
budget allows. A channel can flip one random bit of a word at a set rate and
can drop a control word (``rx_valid_i`` low) at a set rate. It marks the
words it damaged, so a receiver can tell a link error from a design error.
A retrain request from either end (``phy_retrain_o`` or the endnode's own)
takes ``phy_link_up_i`` low at both ends for 48 cycles and empties both
delay lines. A chip or port reset does not take the PHY down.

Endnode
~~~~~~~

The endnode implements both sides of the link layer as the interface
specification gives them:

- Bring-up: INIT as soon as the PHY is up and every 64 cycles after it, with
  the reply bit set once the partner's INIT has been heard in this bring-up,
  and the first INIT heard answered at once. The link comes up when the
  endnode has sent INIT with reply 1 and then receives INIT with reply 1 or
  any of ACK, NAK, CREDIT, XOFF, XON and CHARGE, and that word is then taken
  as usual. Until then only INIT and IDLE are sent and only INIT is taken.
- The resume flag is 1 once the link has been up since the endnode's last
  reset, and the link resumes only when its own flag and the partner's last
  flag are both 1. INIT with reply 0 while up starts a new bring-up with the
  partner already heard. CREDIT goes out as soon as the link is up. Packets
  wait 16 cycles more, because on a resumed link the old credit limit still
  holds and a word that brings the partner up must go ahead of the first
  START.
- Framing, link sequence numbers, cumulative ACK, NAK with discarding until
  the expected START, NAK resend after ``ACK_TIMEOUT``, and duplicate
  STARTs that owe the ACK again.
- A 128-word replay buffer with go-back-N on NAK and on ACK timeout, CHARGE
  before every replay and while it waits for credits, and a retrain request
  after four replays without progress.
- Credits with the cumulative charge in START, CREDIT words and ACKs with a
  credit field, each credit limit at most once per 16 cycles.
- XOFF and XON honoured by prefix. A new packet whose route matches a prefix
  in Xoff is not started, and an Xoff entry ages out after three refresh
  periods. Replays are never held.
- One injection queue per destination, served round robin.

A receiving endnode checks the header CRC-16, the payload CRC-32, every
payload word against the sender's pattern, that the route is fully consumed,
and that no START ever passes the credit limit it advertised. The payload's
first word carries the packet number, so every hop can find the packet in the
model.

Port monitor
~~~~~~~~~~~~

Every switch port has a monitor at its pins. It runs the same receiver as the
endnode on what the port receives, and it follows the port's link state by
the bring-up rules from the INIT words in both directions, so it knows which
packets the port accepted. While a chip or port reset holds the port, the
monitor ignores what the port receives. On what the port sends it checks:

- every control word and header has a good CRC-16, and unused body bits are
  zero,
- the INIT reply bit says whether the partner's INIT has been heard, and the
  resume flag whether the link has been up since the port's last reset,
- only INIT and IDLE go out while the link is not up, allowing 5 cycles for
  the receiver decode and the output flop after the port leaves the up state,
- link sequence numbers of new packets have no gap (a replay or the reuse
  after END_NULL is allowed),
- no NAK without the busy bit names a packet that arrived intact more than
  8 cycles earlier,
- ACKs and credit limits are at least 16 cycles apart,
- the credit limit never decreases and never passes the cells received plus
  ``CREDIT_WINDOW``,
- no new packet whose route matches a prefix in Xoff starts more than 16
  cycles after the XOFF arrived, while less than two refresh periods have
  passed since the last XOFF for that prefix (the port may age it out at the
  third refresh tick). After a replay, the next new packet's header may have
  been taken before the replay, so it counts as started at the END of the
  last new packet.

Reference model
~~~~~~~~~~~~~~~

The model keeps every packet with its path, expected route at each hop and
flow sequence. Monitors report an arrival when a switch input accepts a
packet and a departure when the next receiver accepts it. It checks:

- a packet arrives only on its path, with the expected route and an unchanged
  payload, and is accepted once at each hop,
- it leaves on the output named by its turn,
- packets that share an input and a route leave a switch in the order they
  arrived,
- each flow is delivered exactly once and in order,
- at the end every packet is delivered or was excused by a reset.

The CAMs are not visible at the pins. ``ISO_STATUS`` shows which entries are
valid but not their prefixes, so the model does not check each packet's queue
choice. Order inside a switch is therefore checked only between packets with
the same input and route, which every lookup sends to the same queue or whose
markers keep in order. Packets of different routes may pass each other when
one of them is isolated.

A reset excuses packets that it may lose. A chip reset excuses everything the
switch holds, and a packet of that set may still leave only while its words
are already on the wire. A link that comes up without resume excuses what is
in flight through that port and what the endnode held in its replay buffer.
An excused packet may be lost, but never duplicated or reordered.

Invariants checked every cycle
------------------------------

- Exactly-once, in-order delivery per flow.
- No switch START passes the credit limit its partner advertised.
- The link rules above at every switch transmitter.
- No Verilator assertion fires. A failure is counted and printed with its
  cycle, and the run ends after 200 of them.
- A watchdog ends the run when no packet has been delivered for 20,000
  cycles while packets are pending, and the run also ends after 200
  reference model mismatches.

Cell conservation and the isolation queue bounds are checked by the bound
checker modules inside the RTL, and fire as assertions here.

Topologies
----------

``single`` is one switch with endnode p on port p.

``leaf4spine2`` has six switches and sixteen endnodes. Leaves are switches 0
to 3 and spines are switches 4 and 5. Endnode n sits on port n mod 4 of leaf
n / 4. Ports 4 and 5 of leaf l go to spine 0 and ports 6 and 7 to spine 1,
on spine ports 2l and 2l + 1. A flow between leaves takes uplink
4 + (h mod 4) and spine downlink 2d + ((h / 4) mod 2) to destination leaf d,
where h is a fixed 64-bit hash of source and destination, so a flow keeps one
path.

Scenarios
---------

All scenarios run from a fixed seed. Packet payloads are 1 to 32 words,
uniformly distributed. Offered load counts START, header, payload and END
words against one word per cycle.

.. list-table::
   :header-rows: 1
   :widths: 16 50 34

   * - Scenario
     - Stimulus
     - Checks beyond the common ones
   * - ``idle-latency``
     - 24 single packets (1, 32 and random lengths) on an idle fabric, each
       delivered within 1,000 cycles
     - Header in to header out at most 24 cycles at every switch crossed
   * - ``uniform``
     - Every endnode at ``--load`` (default 0.6) to random destinations,
       2,000 packets (``single``) or 3,000 (``leaf4spine2``)
     - All delivered, register counters equal the monitors' counts
   * - ``backpressure``
     - Uniform traffic, endnode 0 holds its credit limit for 4,000 cycles
     - It receives at most its window meanwhile, all delivered after
   * - ``reset``
     - Uniform traffic, chip reset of switch 0 (``single``) or spine 4, held
       until a START reaches the switch in the first cycle after it, with an
       APB read of ``ID`` in that cycle
     - The read returns the ID, links come up, nothing duplicated
   * - ``random-init``
     - As ``reset``, with every flop and memory starting from random values
       (seeded) and a two-cycle reset
     - As ``reset``
   * - ``apb``
     - Register reset values, strobes, unmapped addresses, writes to read-only
       ``ID`` and ``ISO_STATUS``, a counter write, the ``LINK_DOWN``
       interrupt, then 1,000 packets
     - Register map as in the register description, counters exact
   * - ``hotspot``
     - Every endnode but four uniform at 70%, and those four at full rate to
       endnode 0 for 30,000 cycles (``--cycles``), each with at most 16
       packets queued. The uniform traffic goes on until 1,500 cycles after
       the last hot-spot delivery.
     - Throughput to the other destinations within 10% of before, every SAQ
       free within 1,000 cycles of the last hot-spot delivery
   * - ``linkerr``
     - Full load, one word in 10,000 damaged and one control word in 1,000
       dropped on every link, ``--packets`` packets (200,000 for the full
       figure), after an error-free reference run
     - None lost, duplicated or reordered, goodput at least 90% of the
       reference run
   * - ``port-reset``
     - Uniform traffic, then four endnodes at full rate to the endnode on port
       ``--port`` of switch 0 for 1,000 cycles, so that the other inputs hold
       SAQs with markers, then a soft reset of that port for 200 cycles
     - SAQs in use at the reset, ``ISO_STATUS`` of the port 0 while it is
       held, the port comes up without resume, other ports lose nothing, every
       SAQ released after the drain
   * - ``sram``
     - Uniform traffic. The endnode after port ``--port`` holds its credit
       limit and the endnode on that port sends only to it, so packets wait
       in the port's input buffer. Then one bit is flipped in both SECDED
       words of every row of that input data RAM.
     - No loss and no END_NULL, ``ERRORS`` of the port counts the corrected
       errors, the first error captured is ``DATA_SBE`` of its input queues

Common checks in every run: the reference model reports no mismatch, no packet
is lost, the watchdog never fires, no CRC fails on a word the PHY left
intact, the switch never passes an endnode's credit limit, and no assertion
fires.

The isolation queues in use are read from ``ISO_STATUS`` of every port of
every switch, every 1,000 cycles (500 in ``hotspot`` and ``port-reset``, and
50 while ``hotspot`` waits for the release). A sample reads one port per
switch at a time and takes about 24 cycles.

SRAM faults are injected through the RAM wrappers' DPI-C entry
(``pc_ram_flip``), which ``Fabric::flip_ram_bit`` calls by instance path,
such as ``g_port[2].u_inq.u_cbuf.u_data`` below ``pc_switch``.

Output
------

Each run prints the payload throughput per destination, the isolation
queues in use per port whenever they change and their peak per port (or the
reason they are not shown), the endnode retry and
error counters, every switch port's counters read over APB, the first
reference model mismatches, the latency per switch, one line per check and
the final line ``N passed, N failed``. The exit code is nonzero when any
check failed.

Running
-------

The harness is built by ``make fabric`` into ``obj/pc_fabric``, and the self
test with a plain C++ compiler:

.. code-block:: sh

   ./obj/pc_fabric --topo single --scenario idle-latency
   ./obj/pc_fabric --topo leaf4spine2 --scenario hotspot --seed 11
   ./obj/pc_fabric --topo leaf4spine2 --scenario linkerr --packets 200000 --seed 4
   ./obj/pc_fabric --topo single --scenario port-reset --port 5 --seed 2
   ./obj/fabric_selftest

Other options are ``--cycles N`` (run length or hot-spot window),
``--load F`` (offered load of ``uniform`` and the reset scenarios),
``--port P`` (the port of ``port-reset`` and ``sram``) and
``--trace S:P``, which prints every control word other than IDLE that port P
of switch S sends and receives.

Self test
---------

The self test needs no RTL. It checks the CRCs against their check values and
the reference words of the interface specification, feeds the model
hand-made arrivals and departures (in order, overtaken, duplicated, lost,
misrouted, changed, excused by a reset), and runs two endnodes back to back
through PHY channels:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Run (3,000 packets each way)
     - Checks
   * - Error free
     - All delivered, no replay
   * - One word in 10,000 damaged, one control word in 1,000 dropped
     - All delivered, goodput at least 90% of error free
   * - One word in 333 damaged, one control word in 50 dropped
     - All delivered by replay and retrain
   * - Link reset of one end mid-traffic, with and without errors
     - Only excused packets lost, nothing duplicated or reordered
   * - A PHY retrain mid-traffic
     - Both ends resume, nothing lost

Results
-------

The fabric lines of the test list were run on the RTL of this tree from a
clean checkout:

.. list-table::
   :header-rows: 1
   :widths: 34 10 56

   * - Run
     - Result
     - Figures
   * - ``idle-latency``, single and leaf4spine2
     - pass
     - Header in to header out 15 cycles at every switch (limit 24)
   * - ``uniform``, single seed 1 and leaf4spine2 seed 2
     - pass
     - 2,000 and 3,000 packets delivered, register counters exact
   * - ``backpressure``, single
     - pass
     - The held endnode took no more than its window
   * - ``reset``, single seed 1 and leaf4spine2 seed 4, ``random-init``
     - pass
     - An APB read and a START in the first cycle after reset, nothing
       duplicated
   * - ``apb``, single
     - pass
     - 39 register and counter checks
   * - ``linkerr``, single seed 1 and leaf4spine2 seed 4
     - pass
     - Goodput 99.8% and 91.2% of error free
   * - ``port-reset``, single, port 5
     - pass
     - SAQs in use at the reset, all released after
   * - ``hotspot``, leaf4spine2, seed 11
     - pass
     - Throughput to other destinations 98.5% of before, every SAQ free
       111 cycles after the last hot-spot delivery
   * - ``sram``, single, port 2
     - pass
     - Single-bit flips in every row of the input data RAM corrected and
       counted, ``DATA_SBE`` captured, no loss

The figures of this table come from the run logs of ``make test``. One
``linkerr`` run of 200,000 packets on leaf4spine2 (seed 4, outside the test
list) delivered every packet once and in order through 1,958 damaged words
and 6,550 dropped control words, at 10.98 payload words per cycle against
10.29 in its error-free reference run of 50,000 packets.

Mutants
-------

The mutants are deliberate test bugs. Each row of ``dv/mutants/table.tsv``
is one line of a unit, drawn with ``shuf`` by ``dv/mutants/draw.py``, with
its fault taken from a fixed list of operators: the old text, the new text
and the test that must catch it. ``dv/mutants/run.py`` applies every row to
a copy of the tree, never to the design, builds the copy (a copy that
slang refuses counts as no build) and runs the row's test. Thirty rows were
drawn across the units, half in control logic, and committed before the
first run.

- Four rows have left the table: three whose line went away when the design
  changed (M15, M18, M20) and one that is not legal SystemVerilog (M29, a
  generate loop past the last queue). Four data rows were drawn to replace
  them (M30 to M33).
- Three rows are proved equivalent with eqy (M21, M26, M32). Their configs
  are in ``dv/mutants/equivalence``, each with the reason in its header.
- Two rows are waived, with the reason in the table: M16 writes one entry
  past the end of an array, and M31 changes a default that is used only for
  a queue number that grants never carry.
- Every other row is killed by its test. ``make mutants`` runs them all.
