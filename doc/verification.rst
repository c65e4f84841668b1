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

- INIT every 64 cycles until an INIT reply arrives, a reply to every INIT
  request, resume only when both flags are set, and a restart when an INIT
  request arrives while the link is up.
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
endnode on what the port receives, with the link state mirrored from the
INIT words, so it knows which packets the port accepted. On what the port
sends it checks:

- every control word and header has a good CRC-16,
- link sequence numbers of new packets have no gap (a replay or the reuse
  after END_NULL is allowed),
- no NAK without the busy bit names a packet that arrived intact more than
  8 cycles earlier,
- ACKs and credit limits are at least 16 cycles apart,
- the credit limit never decreases and never passes the cells received plus
  ``CREDIT_WINDOW``,
- no new packet whose route matches a prefix in Xoff leaves more than 16
  cycles after the XOFF arrived.

Reference model
~~~~~~~~~~~~~~~

The model keeps every packet with its path, expected route at each hop and
flow sequence. Monitors report an arrival when a switch input accepts a
packet and a departure when the next receiver accepts it. For every switch
the model keeps the packets in flight with their input queue and output queue,
chosen by a longest-prefix lookup in its copy of each CAM. It checks:

- a packet arrives only on its path, with the expected route and an unchanged
  payload, and is accepted once at each hop,
- it leaves on the output named by its turn,
- packets that share an input, a detection queue and the normal queue of one
  output leave in the order they arrived,
- each flow is delivered exactly once and in order,
- at the end every packet is delivered or was excused by a reset.

Isolation is not in the design yet, so the CAM copies stay empty and every
packet goes to its DQ and the normal queue. The CAM copies are where entries
made from observed XOFF words and detections will go.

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
- No Verilator assertion fires (``$error`` is counted, not fatal).
- A watchdog ends the run when no packet has been delivered for 20,000
  cycles while packets are pending.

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
     - 24 single packets (1, 32 and random lengths) on an idle fabric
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
     - Register reset values, strobes, unmapped addresses, a read-only
       write, a counter write, the ``LINK_DOWN`` interrupt, then 1,000
       packets
     - Register map as in the register description, counters exact
   * - ``hotspot``
     - Twelve endnodes uniform at 70% and four at full rate to endnode 0 for
       30,000 cycles (``--cycles``)
     - Throughput to the other destinations within 10% of before, every SAQ
       free within 1,000 cycles of the last hot-spot delivery
   * - ``linkerr``
     - Full load, one word in 10,000 damaged and one control word in 1,000
       dropped on every link, ``--packets`` packets (200,000 for the full
       figure), after an error-free reference run
     - None lost, duplicated or reordered, goodput at least 90% of the
       reference run
   * - ``port-reset``
     - Uniform traffic, soft reset of port ``--port`` of switch 0 for 200
       cycles
     - Port comes up without resume, other ports lose nothing

Common checks in every run: the reference model reports no mismatch, no packet
is lost, the watchdog never fires, no CRC fails on a word the PHY left
intact, the switch never passes an endnode's credit limit, and no assertion
fires.

The SAQ release check of ``hotspot`` and the marker check of ``port-reset``
need the isolation queue state, which no register shows. Until one does,
they fail, and each run prints "n/a" for the isolation queues in use.

SRAM faults are injected through the RAM wrappers' DPI-C entry (``pc_ram_flip``), which
``Fabric::flip_ram_bit`` calls by instance path. No scenario uses it yet.

Output
------

Each run prints the payload throughput per destination, the isolation
queues in use (or the reason they are not shown), the endnode retry and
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
``--load F`` (offered load of ``uniform`` and the reset scenarios) and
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
