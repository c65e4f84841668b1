Verification
============

The switch is verified against the interface specification at three levels. The hardest units
have testbenches of their own, the whole switch runs in a C++ harness with a transaction-level
reference model, and the ordering and handshake rules that simulation reaches least easily
are proved. Every expected value comes from the reference model, from the specification or
from an independent model in a testbench, never from the design.

- Unit testbenches (``dv/tb``) drive one unit with a model of its neighbours, directed cases
  and seeded random traffic, and compare every output with the testbench's own model.
- The fabric harness ``pc_fabric`` (``dv/fabric``) builds one or six switches with Verilator,
  joins them to endnode and PHY models and follows every packet in the reference model.
- Bound checker modules (``rtl/sva``) hold the assertions of every unit, including cell
  conservation and the isolation queue bounds. They are bound in every simulation, unit and
  fabric alike.
- Formal proofs (``dv/formal``) cover the allocator, the crossbar, the CAM lookup, the FIFO and
  the round-robin arbiter at small sizes.
- Two protocol models (``dv/model``) checked the link and the input pipeline before their RTL.
- Mutants (``dv/mutants``) plant one-line faults in copies of the tree and require a test to
  catch each.
- Coverage (``dv/coverage``) measures lines, branches and the cover points of the test plan over
  the whole test list.
- Four-state runs of the unit testbenches and gate-level runs of the netlists check that
  nothing depends on initial values.

============================  =====================  ========================================================  =================
Check                         Make target            Last result                                               Commit
============================  =====================  ========================================================  =================
Unit and fabric tests         ``make test``          169 passed, 1 known failing                               c41a2a7
Formal proofs                 ``make formal``        7 of 7 pass                                               c41a2a7
Mutants                       ``make mutants``       105 killed, 20 proved equivalent, 2 waived, 0 survived    c41a2a7
Line and branch coverage      ``make coverage``      99.7% of lines, 99.4% of branches, 35 of 35 cover points  8f1ee1a
Four-state unit runs          ``make sim4-NAME``     9 of 9 pass                                               c41a2a7
Protocol models               ``make model``         no error, every rule switched off fails                   9c9670e
Link errors, 200,000 packets  ``make linkerr-200k``  none lost, 98.8% of the error-free goodput                abf3c6a
============================  =====================  ========================================================  =================

Fabric harness
--------------

The harness wraps one or more ``pc_switch`` instances, and every switch pin is driven or
watched by it. It is built from these parts:

- ``proto``: word layouts, CRC-16 and CRC-32, prefix matching.
- ``link``: the PHY channel, the link receiver, the endnode and the switch port monitor.
- ``model``: the reference model, its queue model and the check tally.
- ``pc_fabric_monitor`` and ``monitor``: the monitor bound into every switch and its DPI-C side.
- ``fabric`` and ``main``: topologies, the cycle loop, the APB master, traffic sources and the
  scenarios.
- ``selftest``: a second program that runs two endnodes back to back and feeds the reference
  model by hand, with no RTL.

Topologies
~~~~~~~~~~

``single`` is one switch with endnode p on port p.

``leaf4spine2`` has six switches and sixteen endnodes. Leaves are switches 0 to 3 and spines
are switches 4 and 5. Endnode n sits on port n mod 4 of leaf n / 4. Ports 4 and 5 of leaf l go
to spine 0 and ports 6 and 7 to spine 1, on spine ports 2l and 2l + 1. A flow between leaves
takes uplink 4 + (h mod 4) and spine downlink 2d + ((h / 4) mod 2) to destination leaf d,
where h is a fixed 64-bit hash of source and destination, so a flow keeps one path.

PHY
~~~

A link is two delay lines of 8 cycles, counted from ``tx_data_o`` to the partner's
``rx_data_i``, within the 14 cycles that the round-trip budget allows. A channel can flip one
random bit of a word at a set rate and drop a control word (``rx_valid_i`` low) at a set rate,
and it marks the words it damaged, so a receiver can tell a link error from a design error. A
retrain request from either end takes ``phy_link_up_i`` low at both ends for 48 cycles and
empties both delay lines. A scenario can keep the link up for a set number of cycles after the
request, take a PHY down for a set time, and place words on a switch's ``rx_data_i`` that the
port monitor does not see. A chip or port reset does not take the PHY down.

Endnode
~~~~~~~

The endnode implements both sides of the link layer as the specification gives them:

- Bring-up: INIT as soon as the PHY is up and every 64 cycles after, with the reply bit set
  once the partner's INIT has been heard in this bring-up, and the first INIT heard answered at
  once. The link comes up when the endnode has sent INIT with reply 1 and then receives INIT
  with reply 1 or any of ACK, NAK, CREDIT, XOFF, XON and CHARGE. Until then only INIT and IDLE
  are sent and only INIT is taken.
- Resume: the flag is 1 once the link has been up since the endnode's last reset, and the link
  resumes only when both flags are 1. INIT with reply 0 while up starts a new bring-up with the
  partner already heard. CREDIT goes out as soon as the link is up, and packets wait 16 cycles
  more, because a word that brings the partner up must go ahead of the first START.
- Framing, link sequence numbers, cumulative ACK, NAK with discarding until the expected START,
  NAK resend after ``ACK_TIMEOUT``, and duplicate STARTs that owe the ACK again.
- A 128-word replay buffer with go-back-N on NAK and on ACK timeout, CHARGE before every replay
  and while it waits for credits, and a retrain request after four replays without progress.
- Credits with the cumulative charge in START, CREDIT words and ACKs with a credit field, each
  credit limit at most once per 16 cycles. A scenario can slow the endnode's buffer to one cell
  freed per period, and the limit then runs the window ahead of the cells freed instead of the
  cells received.
- XOFF and XON honoured by prefix. A new packet whose route matches a prefix in Xoff is not
  started, and an Xoff entry ages out after three refresh periods. Replays are never held.
- One injection queue per destination, served round robin.

A receiving endnode checks the header CRC-16, the payload CRC-32, every payload word against
the sender's pattern, that the route is fully consumed, and that no START passes the credit
limit it advertised. The first payload word carries the packet number, so every hop can find
the packet in the model.

Port monitor
~~~~~~~~~~~~

Every switch port has a monitor at its pins. It runs the endnode's receiver on what the port
receives and follows the port's link state from the INIT words in both directions, so it
knows which packets the port accepted. It leaves the up state in the cycle in which
``phy_retrain_o`` rises, and takes no received word while ``phy_retrain_o`` is high or
``phy_link_up_i`` is low. While a chip or port reset holds the port, it ignores what the port
receives. On what the port sends it checks that:

- every control word and header has a good CRC-16, and unused body bits are zero,
- the INIT reply bit says whether the partner's INIT has been heard, and the resume flag
  whether the link has been up since the port's last reset,
- only INIT and IDLE go out while the link is not up, allowing 5 cycles for the receiver decode
  and the output flop after the port leaves the up state or its PHY drops,
- packets are framed, with no data word, END or END_NULL outside a packet, no START inside one,
  no payload word past the header's length and no END before it. END_NULL may end a packet
  early, as after an output buffer flush. Framing is not checked while a reset holds the port,
  because the word in the output flop at the reset still goes out,
- link sequence numbers of new packets have no gap (a replay or the reuse after END_NULL is
  allowed),
- no NAK without the busy bit names a packet that arrived intact more than 8 cycles earlier,
- ACKs and credit limits are at least 16 cycles apart,
- the credit limit never decreases and never passes the cells received plus ``CREDIT_WINDOW``,
- no new packet whose route matches a prefix in Xoff starts more than 16 cycles after the
  XOFF arrived, while less than two refresh periods have passed since the last XOFF for that
  prefix. After a replay the next new packet's header may have been taken before the replay,
  so it counts as started at the END of the last new packet.

Fault injection
~~~~~~~~~~~~~~~

SRAM faults go through the DPI-C entry of the RAM wrappers (``pc_ram_flip``), which
``Fabric::flip_ram_bit`` calls by instance path, such as ``g_port[2].u_inq.u_cbuf.u_data``
below ``pc_switch``. CAM faults are written into the two copies of an entry (``copy_q`` of
``u_cam`` in a port's input or output queues), which ``faults.vlt`` makes public to the harness.
A buffer link or free-list entry is turned into the entry of another cell by flipping the bits
of the XOR of the two codewords, which ``pc_fault_code`` (bound into every switch) computes
with the design's SECDED code. A packet that the input queues refuse after it has crossed the
pins whole (the port sends a NAK at or behind it) is taken back from the reference model, so
its replay counts as its arrival.

Running
~~~~~~~

``make fabric`` builds the harness into ``obj/pc_fabric`` and the self test into
``obj/fabric_selftest``:

.. code-block:: sh

   ./obj/pc_fabric --topo single --scenario idle-latency
   ./obj/pc_fabric --topo leaf4spine2 --scenario hotspot --seed 11
   ./obj/pc_fabric --topo leaf4spine2 --scenario linkerr --packets 200000 --seed 4
   ./obj/pc_fabric --topo single --scenario port-reset --port 5 --seed 2
   ./obj/fabric_selftest

Other options are ``--cycles N`` (run length or hot-spot window), ``--load F`` (offered load
of ``uniform`` and the reset scenarios), ``--port P`` (the port of the port-reset, SRAM,
pointer-error and timeout scenarios), ``--iso off`` (isolation cleared in ``hotspot``) and
``--trace S:P``, which prints every control word other than IDLE that port P of switch S sends
and receives and the queue events that the model sees at that port. ``--reference off`` runs
only the link-error part of ``linkerr`` and ``--reference only`` only its error-free part, so
that the two parts of a long run can go in parallel.

Each run prints the payload throughput per destination, the isolation queues in use per port
whenever they change and their peak per port, the endnode retry and error counters, every
switch port's counters read over APB, the first reference model mismatches, the latency per
switch, one line per check and the final line ``N passed, N failed``. It exits nonzero when
any check failed.

The isolation queues in use are read from ``ISO_STATUS`` of every port of every switch every
1,000 cycles (500 in ``hotspot`` and ``port-reset``, and 50 while ``hotspot`` waits for the
release). A sample reads one port per switch at a time and takes about 24 cycles, so a release
time is known to the next sample.

Reference model
---------------

The model keeps every packet with its path, expected route at each hop and flow sequence.
Monitors report an arrival when a switch input accepts a packet and a departure when the next
receiver accepts it. The model checks that:

- a packet arrives only on its path, with the expected route and an unchanged payload, and is
  accepted once at each hop,
- it leaves on the output named by its turn,
- packets that share an input and a route leave a switch in the order they arrived,
- each flow is delivered exactly once and in order,
- at the end every packet is delivered or was excused by a reset.

At the pins, order inside a switch is checked only between packets with the same input and
route, which every lookup sends to the same queue or whose markers keep in order. The queue
model checks the rest.

Queue model
~~~~~~~~~~~

A monitor, ``pc_fabric_monitor``, is bound into every ``pc_switch``. It reads only the
interface instances of the switch top (``obs``, ``req``, ``room``, ``notify_req``,
``notify_bcast`` and ``cfg``) and reports to the model by DPI-C. Pulses are reported in their
own cycle. A change of an entry, flag or SAQ count is reported in the next cycle with the flags
and counts of the cycle that decided it. Entry changes of a cycle are handed over before its
commits and grants, so every commit and grant is checked against the CAMs as they stood at the
start of its cycle.

For every switch the model keeps:

- a mirror of every input CAM, output CAM and overflow table, with the blocked and Xoff flags,
- the packets of every input queue in commit order and of every output queue in grant order,
- for every SAQ, the packets that its marker waits for: those of its parent queue at the
  allocation, and those its parent's own marker waits for,
- the cells granted into every output queue and not yet freed, and the internal Xoff state and
  owed XON of every output SAQ, which follow the SAQ count of the observation interface, so a
  grant and a free in one cycle count together,
- the pending allocation triggers: detection requests per DQ and internal XOFFs that name each
  input,
- the last XOFF or XON received and sent for every prefix on every link, and the credit limits
  and charges seen in both directions.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Event
     - Check
   * - Commit
     - The queue is the longest matching valid entry that is not lost, or DQ[turn 0]. The
       header was accepted at the port's pins at most four cycles before the commit, the
       receiver decode and the first lookup cycle of the XOFF round-trip table. An input SAQ
       stays within 40 cells. A DQ that reaches ``IN_XOFF`` raises a detection request. No
       commit is made while an entry of the port is lost, except in the first cycle in which
       its lost flag shows. A header committed then was matched in the cycle before, so its
       queue is taken from the entries of that cycle, in which the lost entry still matched.
   * - Input grant
     - The queue holds a packet. A SAQ is valid, not blocked, every packet ahead of its marker
       has gone, and its Xoff flag was clear when the request was picked, the cycle before
       ``head_busy`` rose. A discard names a reset or faulty output, or one fenced in the
       cycle before.
   * - Output grant
     - It pairs with an input grant from ``grant_src``. The queue is the output CAM's longest
       match for the route after this switch's turn, the cells are the packet's, and the queue
       stays within 64 cells (normal) or 16 cells (SAQ). No grant is made while an entry of the
       output is lost.
   * - New START on a link
     - The packet leaves its output queue in grant order, and a SAQ packet only after every
       packet ahead of its marker.
   * - Input allocation
     - ``ISO_EN`` is set, no other entry holds the prefix, one allocation per cycle. A prefix
       of one turn needs a pending detection request and starts in Xon, a longer one needs an
       internal XOFF that named this input and starts in Xoff. At least 40 cells are left after
       the DQ cells, the other reserves and the credit promised upstream. The entry starts
       blocked while packets of its parent queue are queued.
   * - Output allocation, overflow entry
     - The last link XOFF or XON for the prefix that was decoded by the cycle before the entry
       shows (on the pins five or more cycles before) is an XOFF, and an output entry starts in
       Xoff.
   * - Release
     - No packet in the mirror, a count of 0, unblocked and Xoff flag clear. At an input, an
       XOFF sent upstream is followed by its XON on the transmit pins at most 5 cycles after
       the release shows. Flow control takes the XON in the release cycle at the latest, and
       the XOFF round-trip table gives 6 cycles from the take to the pins behind a NAK, an ACK
       and a CREDIT. At an output, the SAQ is out of internal Xoff and owes no XON.
   * - Lost entry
     - The prefix shown for a valid entry changes only when both copies fail, so the lost flag
       must follow within 17 cycles. The entry keeps the prefix it was allocated with, stops
       matching, and its Xoff flag may clear without an XON. It is released by the rules above
       once its SAQ has drained.
   * - Marker cleared
     - At an input, every packet ahead of the marker has gone. At an output, the marker is
       gone in the cycle after the header of the last packet ahead of it was on the transmit
       pins, or three cycles after the entry shows if that is later.
   * - Xoff flag
     - At an input, set or cleared only by an internal XOFF or XON for the prefix, or cleared
       while its output is reset, fenced or faulty. At an output, set only when the last word
       decoded for the prefix is a link XOFF, and cleared by XON or more than two refresh
       periods after the last XOFF decoded before the clear. A flag or overflow entry must be
       gone three refresh periods after the decode of its last XOFF.
   * - SAQ count
     - An input SAQ never passes 40 cells and an output SAQ never passes 16.
   * - Drop
     - The packet is in the queue. A copy whose END was not seen intact (a bad trailer) may be
       dropped. A copy whose END arrived intact may be dropped only while its input or output
       is in reset, within the fence timing below, once its head timer has run out, or when a
       flush of its input buffer or a failed chain check there may lose it, and it is then
       written off.
   * - Input buffer flush
     - Every packet queued at the input leaves at the first drop, because the flush drops them
       all in one cycle, so markers may clear and SAQs be freed from the next cycle. The drops
       that follow are reported one per cycle, name only the queue and take its oldest flushed
       packets, and every flushed packet must be reported.
   * - Credit word, START
     - A switch never lowers the limit it advertises, and a START's charge plus its cells never
       passes the last limit that the switch received.

The design's available cells and promised credit are not visible, so the reserve check uses
bounds. The free space is taken as 256 cells less the DQ cells of the lower of the last two
cycles and 40 per other SAQ, and the promised credit as the last limit sent less the charges
received at the pins. A legal allocation is never flagged, but an allocation just short of its
reserve can pass.

The model takes a link XOFF or XON on the receive pins in cycle a as decoded into the output
flags at the end of cycle a + 4, the figure of the specification (Xoff state), which
``xoff-age`` measures. A tick in cycle a + 4 does not see the word. The Xoff age runs from the
last XOFF decoded before the clear, and an XOFF that reaches the pins in the cycle of the clear
does not count.

An output marker must clear by the bound of the specification (Markers), the cycle after the
header of the last packet ahead of it is on ``tx_data_o``. The tag is taken only two cycles
after the allocation (specification, Simultaneous requests), so the marker cannot clear before
the fourth cycle after the allocation cycle, three cycles after the entry shows, and the model
takes the later of the two. It sets the deadline when the first payload word of that packet
shows, and only when the packet left by the link. A marker whose parent SAQ is still blocked
is timed from the parent's clear, and a marker whose last packet was dropped is not timed. A
late marker is reported when it clears, or 1,000 cycles after its deadline if it is still shown
then. An early clear shows as a SAQ packet leaving ahead of the packets of its marker, which
the departure check reports.

Resets and lost entries are judged by the configuration of their own cycle, with no settling
window apart from the commit allowance for a lost entry below. A chip reset excuses everything
the switch holds, and a packet of that set may still leave only while its words are on the
wire, within 16 cycles of the reset (the PHY delay bound of 14 cycles, the transmit flop and
the decode of its END). The model then checks the switch from the first cycle after the reset
with an empty mirror. A port reset allows the drops and input Xoff clears of its port while the
configuration that the monitor sees holds it, and in the cycle in which it ends. A link that
comes up without resume excuses what is in flight through that port and what the endnode held
in its replay buffer. An excused packet may be lost, but never duplicated or reordered.

A fence is timed as in the specification (Fencing), from the register as the monitor reports
it in its own cycle. F is the first cycle in which ``PORT_CTRL.FENCE`` holds 1 and C the first
in which it holds 0 again.

- An input drops a packet for a fence of its own port or of the packet's output from F + 2 to
  C + 1. The input queues see the register a cycle late and drop for the reason of the cycle
  before.
- A grant with the discard flag comes from F + 1 to C.
- An input Xoff flag whose turn 0 is the fenced port may clear from F + 1 to C + 1, in the
  first cycle in which the input queues see the fence or in the next.
- An output reports a fenced drop at least three cycles after its pick. The pick falls from F
  to C - 1, and not before the cycle in which the packet's last beat left its input.
- A report after C comes by C + 2, or later only while the reader may still be busy with
  earlier work. That is up to the previous drop report at the output plus the cells of its
  discard and one cycle, or up to the cycle after the END on the pins of a packet that was
  queued at the output before F and sent ahead of the discards.

The model starts checking the input side of a switch at its first commit that matches a header
received at its pins, so an observation interface that is not driven stays silent and the run
says that those checks did not run. Until then the output side runs from what the allocator
sees (``room.cam_valid``, ``room.cam_entry`` and the heads on ``req``).

Allowances
~~~~~~~~~~

These allowances remain. Each follows a figure of the specification, or stands because the
specification gives no figure for the step or for the timing of the observation outputs:

- A grant of a SAQ is allowed when its Xoff flag rose in the cycle of the pick itself, a margin
  of one cycle for the flag's report.
- While a port is held in soft reset its own events are not checked, nor in the one cycle
  after, in which its output queues are still in reset. The reset flushes the port without
  reporting each packet. The other ports stay checked throughout.
- A drop names no source, and packets from different sources can share a route and a flow
  sequence at one queue. Among such copies the model takes one that may be dropped.
- A packet counts as fully arrived at its output from the cycle in which its last beat left
  its input, because the specification gives no figure for the crossbar. A fenced pick at the
  output can only come later.
- A fenced drop at an output after C may wait for a packet that was queued there before F and
  is still being sent, and then comes by the cycle after that packet's END on the pins. The
  dequeue is not visible, so every such packet is taken as read ahead of the discards. The END
  stands for the reader's last cycle because the specification gives no figure from the read
  to the pins. The model does not check that one queue's fenced drops are reported head first.
- Between a changed prefix and the lost flag, at most 17 cycles, the entry still matches by
  the prefix it was allocated with. This is the 16-cycle scrub and the cycle of the flag that
  the specification gives (Errors).
- A header that commits in the first cycle in which the lost flag shows had its first lookup
  in the cycle before, when the entry still matched (specification, Simultaneous requests).
  Its queue is therefore checked against the entries of that cycle, and it may join the lost
  entry's SAQ and drain with it. From the next cycle no commit is made while the entry is lost.
  Grants have no such allowance, and no grant is made into an output from the cycle in which
  one of its entries shows lost.
- An input buffer flush writes off the packets queued at its input and the transfers of its
  input still running at its first drop, and also one whose last beat was reported in the
  cycle before, because the first drop may show in the cycle after the flush.
- ``AUDIT_LINK`` of an input buffer shows at the error output of the input queues two cycles
  after the failed check, and the model writes off the oldest transfer of that input still
  running then, which is the packet being read. The event does not say whether the reader was
  discarding, in which case no packet ends bad, so that transfer is written off either way.
- A flush whose input queues held no packet reports no drop, and the observation interface has
  no flush signal, so the model does not see it. A packet that such a flush loses in transfer
  is reported lost, not written off. The flush is visible only as ``FLUSH_DROP`` in the
  register block, which holds the first error alone. No scenario flushes an empty input buffer
  while a transfer runs.

Corner case counts
~~~~~~~~~~~~~~~~~~

The model counts the corner cases that it sees on the observation interface, so that a
scenario fails when its case did not happen. A SAQ meets the release conditions at the start of
a cycle when its entry is valid, not lost, unblocked and out of Xoff, and its count and its
queue in the model are empty. At an output it must also be out of internal Xoff and owe no
XON, and an XON that the bus takes in that cycle is still owed. At an input, no granted packet
of the SAQ may still be crossing (its ``xfer_done`` not yet seen), and only SAQs that never
reached ``IN_XOFF`` are counted, because link Xoff is not visible. The monitor reports the bus
ahead of the transfers of the same cycle, so the internal XOFF case is counted at the end of
the cycle, once every observation is in. The header case is counted at the commit when the SAQ
met the conditions in the cycle before, the header's first lookup cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Count
     - Event
   * - ``out_release_vs_grant``
     - A grant into an output SAQ that meets the release conditions
   * - ``out_release_vs_xoff``
     - An output Xoff flag set on an entry that met the release conditions in the cycle of the
       decision
   * - ``in_release_vs_packet``
     - A commit into an input SAQ that met the release conditions in the cycle before
   * - ``in_release_vs_xoff``
     - An internal XOFF for the prefix of an input SAQ that meets the release conditions
   * - ``in_nested``, ``out_nested``
     - An allocation whose parent is a SAQ that holds packets matching the new prefix
   * - ``overflow_cam_full``, ``overflow_freed``
     - An overflow entry set while every output entry is valid, and an overflow entry freed
   * - ``in_xoff_cam_full``
     - An internal XOFF naming an input whose four entries are valid and none holds its prefix

The model also fails a release that the specification says a request wins: an input SAQ
released in the cycle of an internal XOFF for its prefix, and any SAQ released with a packet
committed or granted to it.

Invariants
~~~~~~~~~~

Every fabric run checks these in every cycle:

- exactly-once, in-order delivery per flow,
- no switch START passes the credit limit its partner advertised,
- the link rules of the port monitor at every switch transmitter,
- no assertion of a bound checker fires, among them cell conservation and the isolation queue
  bounds. A failure is printed with its cycle, and the run ends after 200 of them.

A watchdog ends the run when no packet has been delivered for 20,000 cycles while packets are
pending, and the run also ends after 200 reference model mismatches. Every run also checks
that no packet is lost and that no CRC fails on a word the PHY left intact. The error-free
reference part of ``linkerr`` fails on a mismatch, a lost packet or an assertion as well.

Self test
~~~~~~~~~

The self test needs no RTL. It checks the CRCs against their check values and the reference
words of the specification, feeds the model hand-made arrivals and departures (in order,
overtaken, duplicated, lost, misrouted, changed, excused by a reset) and runs two endnodes back
to back through PHY channels. It also feeds the queue model monitor streams, one clean and one
that breaks each check of the queue model table. Some streams hold the model to its figures:

- an internal XOFF on the bus in the cycle in which the last beat of an input SAQ's only packet
  leaves, reported ahead of that beat, must be counted as the release case, and an XOFF a cycle
  earlier must not,
- an output flag that ages out at a tick while a refreshing XOFF is on the pins but not yet
  decoded is clean, and one decoded in the cycle of the tick is flagged,
- a flag still set past three refresh periods and an output marker still shown after its bound
  are flagged,
- a packet held at a chip reset may leave 16 cycles after it and not 17,
- a fenced input drop is allowed from the second cycle of the fence to the cycle after the
  clear and flagged a cycle earlier or later. A grant with the discard flag is allowed from
  the cycle after the set to the clear, and an input Xoff clear for the fenced output from the
  cycle after the set to the cycle after the clear, and each is flagged a cycle outside,
- a fenced output drop is flagged two cycles after the first cycle in which it could be picked
  and allowed three cycles after. At an idle output it is allowed in C + 2 and flagged in
  C + 3, and a packet whose last beat left its input in C is flagged. Behind a discard of 8
  cells, or a packet queued before the fence whose END is on the pins after C, the drop is
  allowed 9 cycles after that discard's report or a cycle after that END, and flagged a cycle
  later,
- an output marker whose last packet left before its tag was taken may clear three cycles after
  the entry shows and no later,
- the XON of a released input SAQ may reach the pins five cycles after the release shows and
  not six, and a commit four cycles after its header is taken passes while five is flagged,
- an output entry may show five cycles after its link XOFF on the pins but not four, and not
  once an XON has been decoded after it,
- a header committed to a lost input entry's SAQ in the first cycle in which the lost flag
  shows passes and drains with the SAQ, the same header committed to its DQ in that cycle is
  flagged, and one committed to the SAQ a cycle later is flagged.

A broken stream must raise the model's mismatch count. The link runs of the self test are:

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

Test plan
---------

``make test`` runs every row of ``dv/tests.list``. Every scenario runs from a fixed seed.
Packet payloads are 1 to 32 words, uniformly distributed, and offered load counts START,
header, payload and END words against one word per cycle. Besides the checks of its row, every
fabric row makes the common checks of Invariants. A row with status ``known`` is a listed known
issue and may fail.

The CI run of ``c41a2a7`` passed every row of the list except ``fabric-hotspot-s5``. The Result column gives the figures that a row prints, with the commit
of the run that recorded them. A row whose figures were not recorded gives its status in the
list.

Fabric rows
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 17 31 30 22

   * - Row
     - Drives
     - Checks
     - Result
   * - ``fabric-hotspot``
     - ``leaf4spine2``, seed 11. Every endnode but four uniform at 70%, and those four at full
       rate to endnode 0 for 30,000 cycles, each with at most 16 packets queued. The uniform
       traffic goes on until 1,500 cycles after the last hot-spot delivery.
     - Throughput to the other destinations within 10% of before, every SAQ free within 1,000
       cycles of the last hot-spot delivery. SAQs that the uniform traffic allocates after the
       hot spot count too.
     - 96.6% of before, every SAQ free 46 cycles after the last hot-spot delivery (c41a2a7)
   * - ``fabric-hotspot-noiso``
     - As ``fabric-hotspot``, with ``CTRL.ISO_EN`` cleared in every switch after bring-up
     - Throughput to the other destinations falls by more than 10% during the window, which
       shows that the isolated run needs its SAQs
     - 86.1% of before (c41a2a7)
   * - ``fabric-hotspot-s5``
     - As ``fabric-hotspot`` with seed 5
     - As ``fabric-hotspot``
     - known, fails (see below)
   * - ``fabric-xoff-round-trip-queued``
     - ``leaf4spine2``, seed 1, switch 0 with ``REFRESH`` at 80 and ``CREDIT_WINDOW`` at 16.
       At the leaf 0 input that carries flows to all four endnodes of leaf 0, endnodes 0 to 2
       hold their credit and one sender each fills the DQ, then the SAQ, of its prefix in
       batches of 1-word packets that never pass the target, so the packet that crosses
       ``IN_XOFF`` is the last one sent and the spine queues none behind it. These three SAQs
       stay in link Xoff and resend their XOFF together at every refresh tick. The smaller
       window leaves the fourth SAQ its 40-cell reserve beside four DQs at ``IN_XOFF``. In
       each of six rounds endnode 3 holds its credit, its SAQ is filled the same way to 15
       cells, and P0 is sent so that its START arrives 7 to 12 cycles before the first XOFF of
       a tick, one cycle earlier per round, with the sender's latency taken from the packet
       before. Packets for endnode 3 follow P0 for 400 cycles, then the endnode takes its
       credit back and the SAQ is released.
     - In some round the XOFF of P0 waits behind the XOFFs of all three other SAQs. In every
       round the XOFF is on ``tx_data_o`` within 19 - 2m cycles of the START of P0 and the
       round trip is at most 36 + 2d - 2m cycles, where m is the number of the three owed words
       that did not go ahead and d the PHY delay. The SAQ holds at most 40 cells, the input
       sends no busy NAK, every packet is delivered and every SAQ released.
     - Round trip 39 cycles at worst, the XOFF 16 cycles after the START of P0 behind the other
       three (a85648b). The SAQ peaked at 25 cells and no busy NAK was sent (5bc46a3).
   * - ``fabric-nested-prefix``
     - ``leaf4spine2``, seed 1. Endnode 3 holds its credit while endnodes 1, 2, 5 and 9 send
       to it at full rate, until an input holds packets in a SAQ for 3/1. Endnode 3 then holds
       XOFF 0/1, takes its credit back, and after 800 cycles holds XOFF 0/2 as well.
     - An input SAQ and an output SAQ are each allocated under a shorter-prefix SAQ that holds
       packets of the new prefix. After the XONs every packet is delivered in order and every
       SAQ is released.
     - Three input SAQs and one output SAQ allocated under a shorter-prefix SAQ that held
       packets of their prefix (b4d50e9)
   * - ``fabric-xoff-round-trip``
     - ``leaf4spine2``, seed 1. Endnode 0 holds its credit while the endnodes of other leaves
       whose flows share the most used spine downlink to leaf 0 send to it, each kept at four
       queued packets, so the leaf 0 input on that link allocates a SAQ for 0/1 and fills it
       from the spine. Eight rounds of 1-word, 32-word, 1 to 4-word and 1 to 32-word packets,
       each after a random delay. In the last four, endnodes 1 to 3 also send to the other
       leaves at full rate, so ACK and CREDIT words queue ahead of the XOFF and of the spine's
       STARTs. The sink stays frozen for 400 cycles after P0, then the round drains and every
       SAQ is released.
     - In every round the SAQ crosses ``IN_XOFF`` and sends its XOFF within 19 cycles of the
       START of P0. The round trip, from the START of P0 to the START of the last packet for
       0/1 on the same ``rx_data_i``, is at most 36 + 2d cycles (52 at the harness's 8-cycle
       PHY) and at most 64. The SAQ holds at most 40 cells and the input sends no busy NAK.
     - Round trip 36 cycles at worst (a85648b). Seeds 3, 4 and 5 gave 37, 36 and 36, with the
       XOFF 10 cycles after the START of P0 in all 32 rounds and a peak of 26 cells (c28357c).
   * - ``fabric-release-race``
     - ``single``, seed 1. Rounds on output 0 and input 1 with SAQs that become empty and
       unblocked in a known cycle: an empty output SAQ whose XON meets a grant, its XON
       followed at once by an XOFF, and an input SAQ for 0/2 that drains when output 0's SAQ
       sends its internal XON, met by a header from endnode 1 or by an internal XOFF caused by a
       4-cell packet from endnode 2. The header moves by one cycle per round, up to 40 rounds,
       after a calibration round. The XOFF is aimed instead: a calibration round for each
       length of the SAQ's last packet (four words down to one) gives the cycle in which the
       SAQ meets the release conditions, and a round with the output still held gives the
       delay from endnode 2 queueing its packet to the XOFF on the bus. Offsets up to two
       cycles either side of the aim are tried for each length, because the grants of the last
       packet and of the 4-cell packet cannot share a cycle of the output.
     - Each of the four release cases counted by the queue model, the SAQ kept, all delivered
       and every SAQ released at the end
     - Output grant case in round 22, output XOFF case in round 1, input header case in round
       18, input XOFF case in round 8 (2464173, RTL of b7e89b7)
   * - ``fabric-null-header-fabric``
     - ``leaf4spine2``, seed 1. One 32-word packet from endnode 1 to endnode 14. Payload word
       28 is damaged on the wire into the first switch.
     - The header had left the first switch before the damaged word arrived, every switch on
       the path ends the packet once with END_NULL, and the replay delivers it once
     - One END_NULL at each switch on the path, delivered once by the replay (b4d50e9)
   * - ``fabric-linkerr-fabric``
     - ``leaf4spine2``, seed 4. Full load, one word in 10,000 damaged and one control word in
       1,000 dropped on every link, after an error-free reference run with the same seed,
       packet count and load
     - None lost, duplicated or reordered, goodput at least 90% of the reference run, both
       measured between the delivery of the first tenth and of the last tenth of the packets
     - 99.1% of the error-free goodput (a85648b)
   * - ``fabric-uniform-fabric``
     - ``leaf4spine2``, seed 2. Every endnode at load 0.6 to random destinations, 3,000
       packets.
     - All delivered, register counters equal the monitors' counts
     - 3,000 delivered, counters exact (b4d50e9)
   * - ``fabric-reset-fabric``
     - ``leaf4spine2``, seed 4. Uniform traffic and a chip reset of spine 4, released so that
       a START reaches the spine in its first cycle out of reset, the second cycle after
       ``rst_n`` rises. An APB read of ``ID`` starts in the same cycle.
     - The read returns the ID, links come up, nothing duplicated. The model checks the switch
       from the first cycle after the reset.
     - pass
   * - ``fabric-idle-fabric``
     - ``leaf4spine2``, seed 1. 24 single packets (1, 32 and random lengths) on an idle fabric,
       each delivered within 1,000 cycles
     - Header in to header out at most 24 cycles at every switch crossed
     - 18 cycles at worst (a85648b)
   * - ``fabric-idle-single``
     - As ``fabric-idle-fabric`` on ``single``
     - As ``fabric-idle-fabric``
     - 18 cycles at worst (a85648b)
   * - ``fabric-uniform-single``
     - ``single``, seed 1. Every endnode at load 0.6 to random destinations, 2,000 packets.
     - All delivered, register counters equal the monitors' counts
     - 2,000 delivered, counters exact (b4d50e9)
   * - ``fabric-backpressure``
     - ``single``, seed 1. Uniform traffic, endnode 0 holds its credit limit for 4,000 cycles.
     - It receives at most its window meanwhile, and everything is delivered after
     - The held endnode took no more than its window (b4d50e9)
   * - ``fabric-reset-single``
     - ``single``, seed 1. Uniform traffic and a chip reset of the switch. Every endnode
       restarts its link during the reset, so that an INIT reaches every port in the first
       cycle out of reset, the second cycle after ``rst_n`` rises, and an APB read of ``ID``
       starts in that cycle.
     - The read returns the ID, every port answers its INIT with reply 1, links come up,
       nothing duplicated
     - INIT answered with reply 1 six cycles after the reset (b4d50e9)
   * - ``fabric-random-init``
     - As ``fabric-reset-single`` with seed 3 and a two-cycle reset
     - As ``fabric-reset-single``
     - pass
   * - ``fabric-apb``
     - ``single``, seed 1. Register reset values, strobes, unmapped addresses, writes to
       read-only ``ID`` and ``ISO_STATUS``, a counter write, the ``LINK_DOWN`` interrupt, then
       1,000 packets
     - Register map as the specification gives it, counters exact
     - pass
   * - ``fabric-linkerr-single``
     - As ``fabric-linkerr-fabric`` on ``single``, seed 1
     - As ``fabric-linkerr-fabric``
     - 99.2% of the error-free goodput (a85648b)
   * - ``fabric-port-reset``
     - ``single``, port 5, seed 2. Uniform traffic, then four endnodes at full rate to the
       endnode on port 5 for 1,000 cycles, so that the other inputs hold SAQs with markers,
       then a soft reset of that port for 200 cycles. The first cycle after the reset carries
       an INIT on the port, a word on every other port and an APB read of ``PORT_CTRL``.
     - SAQs in use at the reset, ``ISO_STATUS`` of the port 0 while it is held, the INIT
       answered with reply 1, the read returns 0, the port comes up without resume, the other
       ports lose nothing, every SAQ released after the drain
     - SAQs in use at the reset and all released after (b4d50e9)
   * - ``fabric-sram``
     - ``single``, port 2, seed 1. Uniform traffic. The endnode after port 2 holds its credit
       and the endnode on port 2 sends only to it, so packets wait in the port's input buffer.
       Then one bit is flipped in both SECDED words of every row of that input data RAM.
     - No loss and no END_NULL, ``ERRORS`` of the port counts the corrected errors, the first
       error captured is ``DATA_SBE`` of its input queues
     - Every flip corrected and counted, ``DATA_SBE`` captured, no loss (b4d50e9)
   * - ``fabric-line-rate``
     - ``single``, seed 1. Every endnode keeps eight packets queued to its partner in a
       permutation (p to p + 1, then a seeded derangement), with 1-word, 32-word and mixed
       packets, 4,000 cycles per phase after the previous phase has drained
     - Payload words per cycle on every output at least (1 - 2/16) L / (L + 3) for the packets
       it carried (START, header and END per packet, ACK and CREDIT each at most once per 16
       cycles, the specification's Line rate), counted over every cycle of the phase,
       including those the isolation samples spend in APB reads. No
       IDLE word between packets while a packet has waited whole for more than 24 cycles and
       the credits and replay room cover it, and none inside a packet that was whole at its
       input more than 24 cycles before its START.
     - Lowest output 0.219 words per cycle for 1-word packets (target 0.219), 0.865 for 32
       words (0.800), 0.768 and 0.763 for 1 to 32 words (0.739 and 0.731) (9c9670e)
   * - ``fabric-one-queue``
     - ``single``, port 3, seed 1. Isolation cleared and ``CREDIT_WINDOW`` at 255. Output 7 is
       held in soft reset while endnode 3 sends it 160 one-word packets, which wait in one
       detection queue. Then the reset is cleared. No packet for that output arrived before
       the reset, so its buffer is empty when the drain starts.
     - All 160 committed and none sent before the drain. Timed by the credit limits that the
       input advertises (R + A, one more for every freed cell and none for arrivals), from the
       8th freed cell to the last limit within the first 64 (which the output's normal queue
       takes without waiting for its link), the input frees at least one packet every two cycles,
       one cell short allowed for the sampling instant. The limit rises by exactly the freed
       cells up to the window (159).
     - 0.500 packets per cycle (9c9670e)
   * - ``fabric-shared-route-drop``
     - ``single``, seed 1. Endnodes 1 and 2 send twelve 32-word packets each to endnode 0,
       which holds its credit for 800 cycles, so output 0 queues both flows with equal routes
       and flow sequences. One payload word of endnode 2's fourth packet is damaged on the wire
       after its header was granted.
     - The bad copy is dropped or nullified once, and every packet of both flows arrives in
       order, the damaged one by its replay
     - One output drop, both flows in order (b4d50e9)
   * - ``fabric-saq-threshold``
     - ``single``, seed 1. Endnode 0 holds an XOFF for all its traffic while endnode 1 sends a
       7-cell packet into the SAQ that output 0 allocates. After the XON, endnode 2 sends a
       4-cell packet, one cycle later in each of 64 rounds, so that its grant meets the free of
       the first packet in one cycle.
     - A SAQ in every round and all released at the end, all delivered, no model mismatch
     - A SAQ at output 0 in all 64 rounds (b4d50e9)
   * - ``fabric-pointer-error``
     - ``single``, port 2, seed 1. Uniform traffic with isolation cleared. The endnode after
       port 2 holds its credit and the endnode on port 2 sends only to it, so the port's input
       buffer fills. Two bits are flipped in cell link entry 64 of that buffer (the next entry
       if the buffer answers ``FREE_LINK``), then the credit resumes. Next, a free-list slot
       of the input buffer of port 4, whose endnode has sent nothing since reset, is flipped to
       hold another free cell. Last, the port's buffer fills again and the cell link of a
       waiting packet is rewritten to the valid codeword of a cell that another packet holds.
     - ``PTR_DBE`` of the port's input queues captured, ``ERRORS``, ``IN_DROPS`` and
       ``FLUSHES`` count it, the port commits packets again within 320 cycles. Only packets
       held by that input buffer at the flush may be lost, and the other ports lose nothing.
       The leaked cell is reported by the audit within one sweep (1,088 cycles) and counted in
       ``AUDIT_FAILS`` and ``FLUSHES``. The rewritten link is captured in ``ERR_CAP`` as
       ``AUDIT_LINK`` at that cell with no audit event of a wrong free before it, and the port
       takes packets again without a fence.
     - ``PTR_DBE`` 100 cycles after the flip, headers taken again 296 cycles after the error,
       the leaked cell found 408 cycles after the rewrite, ``AUDIT_LINK`` 468 cycles after the
       rewrite, no loss elsewhere (9c9670e)
   * - ``fabric-pointer-error-link-loss``
     - As ``fabric-pointer-error`` with seed 8, where the packet read through the rewritten
       link ends its transfer three cycles before the first drop of the flush
     - As ``fabric-pointer-error``. The model writes the packet off by ``AUDIT_LINK``, not by
       the flush.
     - pass
   * - ``fabric-pointer-error-flush-release``
     - As ``fabric-pointer-error`` on port 4 with seed 5, where the flush after ``AUDIT_LINK``
       empties a SAQ whose marker waits behind two packets of a DQ
     - As ``fabric-pointer-error``. The SAQ is unblocked and released while the flush drops are
       still reported one per cycle, and the model writes off every queued packet of the input
       at the first drop.
     - pass
   * - ``fabric-hol-timeout``
     - ``single``, port 5, seed 1. Uniform traffic with ``HOL_TIMEOUT`` at 2,000 cycles. The
       endnode on port 5 stops returning credit for good.
     - ``HOL_TIMEOUT`` captured no earlier than 2,000 cycles after the credit stopped, the
       discards counted in ``IN_DROPS`` or ``OUT_DROPS``, throughput to the other destinations
       within 10% of before. Packets for the frozen endnode are written off, every other packet
       arrives.
     - First timeout 2,256 cycles after the credit stopped, 72 heads discarded (65 at inputs,
       7 at outputs), other destinations at 101.8% of before (b4d50e9)
   * - ``fabric-hol-timeout-xoff``
     - As ``fabric-hol-timeout``, with three endnodes at full rate to the endnode on port 5,
       which holds an XOFF for prefix 0 of length 1 instead of holding its credit
     - Inputs hold SAQs, and ``HOL_TIMEOUT`` of an input queue 8 to 11 (a SAQ in Xoff) is
       captured
     - Timeout of an input SAQ head in Xoff captured (b4d50e9)
   * - ``fabric-cam-parity``
     - ``single``, seed 1. Uniform traffic and four endnodes at full rate to endnode 0. One
       copy of an input CAM entry in use is flipped. Endnode 0 then holds an XOFF so that
       output 0 allocates a SAQ, and one copy of that output entry is flipped. Last, both
       copies of an input entry in use are flipped.
     - One copy: ``CAM_PARITY`` captured and counted, and as soon as it is read both copies
       hold the old entry and the SAQ is still in use, no NAK and no discard on the port. Both
       copies: ``CAM_LOST`` captured, the entry freed after it drains, the port commits packets
       again. Every packet delivered once and in order.
     - One copy checked 12 cycles after the flip, 3 headers refused while the entry was lost,
       the entry freed 316 cycles after the flip (7540c77)
   * - ``fabric-cam-parity-s7``
     - As ``fabric-cam-parity`` with seed 7, where the SAQ of the flipped input entry drains
       and is released 119 cycles after the flip, inside the 200 cycles over which the errors
       are collected
     - As ``fabric-cam-parity``. The repair is checked when ``CAM_PARITY`` is read, because a
       check at the end of the window would see a SAQ released by the rules.
     - pass (7540c77)
   * - ``fabric-xoff-cam-full``
     - ``single``, seed 1. Endnode 0 holds XOFFs for four prefixes that no packet to it
       matches, which fill the CAM of output 0, while endnodes 1 to 3 send to it at 25%. Then
       an XOFF for 0/1, its XON, eight more unmatched prefixes and a ninth. Last, endnodes 3 to
       7 hold 0/1, and endnode 1 sends a 32-word packet to each of 3 to 6 and then to 7.
     - The 0/1 XOFF enters the overflow table with every entry valid, no START to endnode 0
       while it holds, and the XON frees it and the packets drain. With the overflow table full the ninth XOFF stops
       every START of output 0 until an overflow entry frees. Input 1 holds four SAQs, output
       7's internal XOFF finds its CAM full and ``ALLOC_REFUSED`` of input 1 is captured.
       Every entry released at the end.
     - No START to endnode 0 in 1,000 cycles of its hold, 27 in the 500 after its XON, every
       START of output 0 stopped for 600 cycles by the ninth XOFF (b4d50e9)
   * - ``fabric-xoff-ovf-match``
     - ``single``, seed 1. Output 0 allocates four SAQs for prefixes that no packet matches,
       then the XOFF for 0/1 enters the overflow table. The XON for 1/1 frees one CAM entry
       and a second XOFF for 0/1 follows, then its XON.
     - No START to endnode 0 while the overflow entry holds. The second XOFF takes the free
       entry in Xoff and frees the overflow entry in its decision cycle, as the queue model
       sees it. Packets to endnode 0 held while 0/1 is in Xoff and released by its XON, every
       entry released at the end.
     - 0 STARTs in 500 cycles of each hold, 26 in the 500 after the XON
   * - ``fabric-null-after-header``
     - As ``fabric-null-header-fabric`` on ``single``, to endnode 2
     - As ``fabric-null-header-fabric``
     - Header out of the switch 15 cycles before the damaged word arrived (b4d50e9)
   * - ``fabric-port-reset-markers``
     - ``single``, port 5, seed 1. Endnodes on three other ports send to the endnode on port 5
       at 50%, which holds its credit and an XOFF for 0/1. The port is reset for 200 cycles
       once the model's mirror shows markers outstanding on both sides.
     - Markers outstanding at inputs and at the output at the reset, the link comes up again,
       only packets of the port are excused, every SAQ released after the drain
     - Three input markers and one output marker outstanding at the reset (b4d50e9)
   * - ``fabric-xoff-age``
     - ``single``, seed 1, ``REFRESH`` at 64. Single XOFFs from endnode 0 for prefix 1/1, which
       no packet matches. The first gives the decode cycles and the tick phase. Nine rounds
       then send a second XOFF whose decode falls from three cycles before to five cycles after
       the third tick after the first. In the last round the XOFF is on the pins in the cycle
       in which the clear shows.
     - A round whose XOFF is decoded in the cycle of the tick, and the flag cleared at that
       tick only in the rounds that decoded the XOFF after it
     - XOFF on the pins to the flag in 4 cycles, the clear 193 cycles after the pins
       (b4d50e9)
   * - ``fabric-fence``
     - ``single``, port 5, seed 1. Uniform traffic, and three endnodes send to the endnode on
       port 5 at half rate. That endnode holds an XOFF for 0/1, so input SAQs for its output
       are in Xoff. The port is fenced for 400 cycles, then the fence is cleared, the XOFF let
       go and 1,000 more uniform packets sent.
     - Packets discarded during the fence, each drop, discard grant and input Xoff clear judged
       by the fence timing of the queue model, every packet that the endnode starts during the
       fence refused with a NAK without the busy bit, the port commits again after the clear,
       ``IN_DROPS`` and ``OUT_DROPS`` of every port add up to the drops on the observation
       interface, every other packet delivered
     - 8 STARTs during the fence, 8 NAKs, ``RX_DISCARDS`` 8, packets taken again 76 cycles
       after the clear (9c9670e)
   * - ``fabric-retrain-limit``
     - ``single``, port 3, seed 1, with the 14-cycle PHY on the port. Six rounds each send one
       packet to the endnode on the port, with ``RETRAIN_LIMIT`` at 2 and 1 in turn. Every copy
       is damaged on the wire until the port asks for a retrain. From then on the link is clean
       and software clears the fence whenever it is set.
     - In every round the port asks for exactly one retrain and the endnode for none, the
       replay of the resume delivers the packet and the link stays up for 3,000 cycles after
       it. With ``RETRAIN_LIMIT`` at 1 the request fails and fences the port, with 2 no fence is
       set.
     - pass
   * - ``fabric-down-init``
     - ``single``, port 3, seed 1. In eight rounds the PHY of the port drops for 30 to 60
       cycles, and an INIT with reply 0 is placed on ``rx_data_i`` one or two cycles before
       ``phy_link_up_i`` rises.
     - The stray INIT does not count. The port's first INIT goes out 4 cycles after the rise
       with reply 0, its first INIT with reply 1 goes out 6 cycles after the endnode's first
       INIT arrives, and the link comes up with no retrain request.
     - pass
   * - ``fabric-down-error``
     - ``single``, port 3, seed 1. In ten rounds the PHY of the port drops, and 1 to 20 cycles
       later a control word with a bad CRC-16 or with a type of 11 to 15 is placed on
       ``rx_data_i``.
     - The fall is the port's one event. ``ERRORS`` counts one and ``ERR_CAP`` holds
       ``RETRAIN``. The link comes back and the traffic is delivered.
     - pass
   * - ``fabric-retrain-ack``
     - ``single``, port 3, seed 1, ``ACK_TIMEOUT`` at 150. The endnode withholds its ACKs, so
       the port replays on the ACK timeout and asks for a retrain, and the PHY stays up for 12
       cycles after ``phy_retrain_o`` rises. In six rounds an ACK for every outstanding packet
       is placed on ``rx_data_i`` 1 to 8 cycles after the rise (none in the first round). A run
       from reset on a fabric of its own finds the cycle of the rise, and two more identical
       runs place the ACK two cycles and one cycle before it.
     - The ACK does not count. The request rises in the same cycle as without it, the resume
       replays from the first outstanding packet and starts with CHARGE, each round makes one
       retrain request, and every packet is delivered once.
     - pass
   * - ``fabric-cut-resume``
     - ``single``, port 3, seed 1, with a 2-cycle PHY on the port, so the link is back before
       the packet has been taken whole. In 16 rounds a 32-word packet to the endnode on the
       port is cut 1 to 30 cycles after its START is on ``tx_data_o``, in turn by a PHY drop of
       3 to 30 cycles and by an INIT with reply 0 from the endnode, which keeps its session.
     - The link comes up with resume and no word of the cut packet goes out of frame after the
       cut. The replay starts with CHARGE and delivers the packet once. The endnode sees no
       framing error and no retrain is asked for.
     - pass
   * - ``fabric-cut-restart``
     - As ``fabric-cut-resume``, with the endnode restarting its link from scratch at the cut
     - No word of the cut packet goes out of frame after the cut, and the packet is delivered
       once or written off by the restart. The endnode sees no framing error.
     - pass
   * - ``fabric-resume-discard``
     - ``single``, port 3, seed 1, ``ACK_TIMEOUT`` at 150. In five rounds the endnode sends a
       START ahead of E, then the PHY drops for 10 to 60 cycles and the link comes up with
       resume, with no packet from the endnode. A second START ahead follows.
     - The first START ahead is reported as ``SEQ_GAP`` and NAKed within 4 cycles. No NAK goes
       out for three ``ACK_TIMEOUT`` periods after the resume. The second START ahead is NAKed
       within 4 cycles and is the port's one event, ``SEQ_GAP``. The next packet of the
       endnode is delivered.
     - pass
   * - ``fabric-fence-clear-drop``
     - ``single``, port 5, seed 1. In each trial one 32-word packet from endnode 5 crosses the
       idle switch, and ``PORT_CTRL.FENCE`` of port 5 is 1 from cycle S + f to S + c - 1, where
       S is the cycle of its START on ``rx_data_i``. f is 3, 5, 6 and 7, and c runs from 24 to
       52 for each. Then 500 packets of uniform traffic.
     - Each write takes effect at its planned edge, and the monitor sees the register set in
       S + f and clear in S + c. Each packet is delivered with no error event, or discarded
       once, counted in ``IN_DROPS`` and ``ERRORS`` of port 5, captured as ``FENCED_DROP`` of
       the input queues with its DQ as the address, and shown in ``IRQ_STATUS.ERROR`` and
       ``irq_o``. Every input drop falls from S + f + 2 to C + 1, and one falls in C + 1. All
       input drops keep one latency from the END on ``rx_data_i``, and a delivered packet that
       waited at its input through the fence must be due after C + 1 by that latency. The
       sweep sees both outcomes, and the model checks stay on throughout.
     - 6 cycles from the END to the input drop on seeds 1 to 5
   * - ``fabric-out-fence-clear-drop``
     - As ``fabric-fence-clear-drop``, with the packet sent to port 5 from a random other
       endnode and the fence on port 5 as its output. f is 3, 6, 9 and 12, so the fence meets
       the packet at its input head, at its grant and in the output queues.
     - As ``fabric-fence-clear-drop``. A discard at the output is counted in ``OUT_DROPS`` and
       ``ERRORS`` of port 5 and captured as ``FENCED_DROP`` of the output queues with address 0.
       Every output drop is reported from S + f + 3 to C + 2, and one in C + 2. All output drops
       keep one latency from the cycle in which the packet's last beat left its input, and a
       delivered packet that reached the output queues before the fence must be due after
       C + 2 by that latency.
     - 6 cycles from the END to the input drop and 4 from the last beat to the output report
       on seeds 1 to 5
   * - ``fabric-xoff-gap``
     - ``single``, port 5, seed 1. One endnode sends to the endnode on port 5 at full load and
       hears the switch 1 to 14 cycles after it sends. The sink takes its credit once per 14 to
       20 cycles with a window of one or two cells. Four rounds of 5,000 cycles each set
       ``IN_XON`` one cell below an ``IN_XOFF`` of 2 to 8, so the SAQ for the sink's output
       moves in and out of link Xoff.
     - The SAQ leaves link Xoff at least 20 times. Two XOFFs for one prefix with no XON
       between them are at least 13 cycles apart on ``tx_data_o``, the 16-cycle gap less three
       cycles for the NAK, ACK and credit limit that may go ahead of the first. Every packet is
       delivered.
     - pass
   * - ``fabric-out-fence-drop``
     - ``single``, port 5, seed 1. In 24 trials one packet of 13 or 32 words crosses the idle
       switch to output 5, which is fenced 8 to 13 cycles after its START reached the input,
       often while the packet is in the output queues. The fence is cleared 200 cycles later.
       Then 500 packets of uniform traffic.
     - ``PORT_CTRL.FENCE`` reads back every write. The fence catches the packet in the output
       queues in some trials. Each packet is delivered or discarded once, and each discard is
       counted once in ``OUT_DROPS`` or ``IN_DROPS`` and in ``ERRORS``, and captured as
       ``FENCED_DROP`` with the unit and port that made it. A delivered packet raises no event.
     - pass
   * - ``fabric-out-hol-report``
     - ``single``, port 5, seed 2. ``HOL_TIMEOUT`` at 3 and ``RESIDENCY`` at 5. The sink on
       port 5 has a window of 2 to 4 cells and raises its limit once per 4 to 10 cycles. Every
       other endnode sends it mostly 1-word packets at 80% load, in three rounds of 2,000
       cycles, and the sink now and then holds an XOFF for one of six prefixes. Each source
       keeps its flow sequences apart from the others.
     - Heads are discarded at output 5. At every port ``HOL_TIMEOUTS`` equals its drops
       (``OUT_DROPS`` at port 5, ``IN_DROPS`` at the others) and ``ERRORS`` is at least as
       large. ``IN_DROPS`` and ``OUT_DROPS`` together count every packet that the model wrote
       off, and every other packet is delivered.
     - pass
   * - ``fabric-fence-clear-race``
     - ``single``, port 5, seed 1. ``RETRAIN_LIMIT`` at 1, ``ACK_TIMEOUT`` at 60 and every ACK
       and NAK to the port damaged on the wire, so the first retrain request fails and the RAS
       block fences the port. For each of two start delays a probe run finds the edge at which
       ``IRQ_STATUS.FENCE`` is set, and seven more runs from reset write 0 to
       ``PORT_CTRL.FENCE`` so that the write takes effect from three edges before to three
       edges after it.
     - ``PORT_CTRL.FENCE`` reads 1 after the fence. A write at or before the fence edge leaves
       the bit 1, a later one clears it. The sweep includes the fence edge and the edge after
       it, and no assertion fires in any run.
     - pass
   * - ``fabric-retrain-idle``
     - The probe runs of ``fabric-fence-clear-race``, with no write
     - The failed retrain fences the port, and the port monitor and the model find no
       violation around it. The port must send only IDLE while ``phy_retrain_o`` is high.
     - pass
   * - ``fabric-reset-pulse``
     - ``single``, seed 1. Uniform traffic, and ``rst_n`` low for exactly one cycle, three
       times at random points. The port monitors ignore the pins from the pulse until two
       cycles after it, and the model is reset after the cycle that follows the pulse, because
       the switch acts on ``rst_n`` a cycle late.
     - Every link comes up again after each pulse, no checker fires, and the 1,500 packets
       created after the pulses are delivered.
     - pass
   * - ``fabric-nak-advance``
     - ``single``, port 5, seed 1, with the PHY of the port at 9 cycles to the switch and 10
       back. Four packets from the endnode on the port bring E to 4. The endnode then sends
       START 4 and END 4, seven IDLE words, START 4 and END 4 again, one IDLE word and a
       4-word packet, so that the good END is on ``rx_data_i`` three cycles before the second
       NAK leaves on its 16-cycle gap. The first NAK makes the endnode replay the packet, which
       arrives as a duplicate.
     - NAK 4 four cycles after the first END and again 16 cycles later, then no NAK for the
       rest of the run, and ACK 5 within the ACK gap after the good END. Over the whole run the
       ACKs and NAKs on ``tx_data_o`` are settled against what the port's receiver owes (see
       below).
     - pass
   * - ``fabric-nak-advance-s1`` to ``fabric-nak-advance-s14``, ``fabric-nak-advance-s16``
     - ``single``, port 5, seeds 1 to 14 and 16, with a 2-cycle PHY on the port. Eight rounds
       each send a pair of receiver errors and then a good packet of 1 to 4 words, whose END
       is aimed from seven cycles before to two cycles after the NAK that waits for its gap.
       The errors are drawn from a CRC-32 error on a real packet, a bad header CRC-16, END or
       END_NULL before the header, a START ahead of E and, first in a pair only, an END outside
       a packet. When the pair holds the CRC-32 error, the replay that the first NAK starts is
       the good packet.
     - The receiver owes a NAK for each error of every pair, every good END lands where it was
       laid out, the ACKs and NAKs settle as in ``fabric-nak-advance``, and every packet is
       delivered once
     - pass
   * - ``fabric-credit-room``
     - ``single``, seed 2. ``IN_XOFF`` at 511, so input SAQs come only from internal XOFFs,
       ``OUT_XOFF`` at 1 to 4 and ``OUT_XON`` at 0. Every endnode sends at 40% to 90% of the
       link rate, packets of 1 to 32 words, half of them to two sinks that free one cell every 4
       to 10 cycles, in three rounds of 1,500 cycles. The DQs for the sinks fill the input
       buffers. The other six endnodes hold an XOFF for 0/1 for 200 to 1,500 cycles at a time
       with 50 to 350 cycles between, so the inputs hold SAQs for their outputs, which drain
       while headers commit. ``ERR_CAP`` is read and cleared throughout.
     - A port advertises limits set by its free cells while it holds two input SAQs. Every
       START on ``rx_data_i`` is within the highest limit that its port had sent before it. No
       NAK goes out without the busy bit, and ``ERR_CAP`` never holds ``CREDIT``. The switch
       replays nothing, and every endnode replay follows a busy NAK. Busy NAKs of the SAQ bound
       are expected, because no XOFF goes upstream below 511 cells. ``IRQ_STATUS.ERROR`` is set
       exactly when ``ERRORS`` counts events, and every packet is delivered after the
       congestion.
     - pass
   * - ``fabric-credit-room-s1``, ``-s3``, ``-s20``, ``-s27``, ``-s42``, ``-s44``, ``-s49``,
       ``-s53``, ``-s54``, ``-s57``, ``-s58``
     - As ``fabric-credit-room`` with seeds 1, 3, 20, 27, 42, 44, 49, 53, 54, 57 and 58
     - As ``fabric-credit-room``
     - pass
   * - ``fabric-selftest``
     - The self test (Self test)
     - Every stream and link run as listed there
     - 65 checks (5bc46a3)

In ``fabric-xoff-round-trip`` P0 is the packet whose commit takes the SAQ from below
``IN_XOFF`` to ``IN_XOFF`` or more while the SAQ is not in link Xoff. Its START is the one that
the port monitor saw ahead of the committed header. The first XOFF for the prefix after that
commit must follow, and the STARTs for the prefix are counted up to 2d cycles after an XON,
because the upstream cannot have acted on the XON before then.

In ``fabric-xoff-round-trip-queued`` a word counts as ahead of the XOFF of P0 when it is an XOFF
or XON of another prefix on the same ``tx_data_o``, at least three cycles after the request
(the commit of P0 plus one) and before the XOFF. The run prints each of these words with its
cycle from the START of P0. ``REFRESH`` is 80 because at 40 the resent XOFFs of one tick reached
the spine while P0 was crossing it and held P0 back by up to six cycles.

In the ``fabric-nak-advance`` rows a NAK is owed for every CRC, framing or sequence error that
the port monitor's receiver finds while the port is not discarding, and an ACK for every good
END and every duplicate START. A reason on ``rx_data_i`` in cycle a may be carried by the word of
cycle a + 3 or later (the rule for a reason that meets the owed word), and every ACK and NAK
must carry E as it stood after the words up to four cycles earlier. A NAK that pays no owed
error fails the row, and so does a NAK with the busy bit or an owed NAK that has not gone by the
later of 4 cycles after its error and 16 cycles after the last NAK. An owed ACK must go within
two cycles of the later of 4 cycles after its reason and 16 cycles after the last ACK, or be
carried by a NAK, and it may wait for a NAK that is owed.

One fabric row is known to fail, ``fabric-hotspot-s5``. On ``c41a2a7`` the last SAQ in use at
the last hot-spot delivery is free 1,004 cycles later, and the background traffic at 70%
allocates six new SAQs after it, the last released 1,098 cycles after the delivery, so every
SAQ is free only after 1,134 cycles.

Unit rows
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 17 31 30 22

   * - Row
     - Drives
     - Checks
     - Result
   * - ``unit-alloc``, ``unit-alloc-s2``
     - ``pc_alloc`` on seeds 1 and 2: idle latency, one and many queues at minimum size, the
       largest packets, fairness for 1- and 32-word packets, the SAQ allowance with two inputs
       racing for one SAQ, full outputs, CAM changes a cycle ahead of the write, busy heads,
       refusals, fences with a request in flight, eligibility withdrawn before a discard, port
       resets, blocking toggled, changing heads and random traffic
     - Every grant against the testbench's allocator model, one grant per two cycles per input
       from one queue and from twelve, exact allowance, round robin, parked picks
     - pass
   * - ``unit-xbar``
     - ``pc_xbar``: back-to-back packets, random traffic and input resets
     - Every beat against the testbench's model of the granted packets, the rate of
       back-to-back packets, and the dropped and closed transfers of an input in reset
     - pass
   * - ``unit-cbuf``, ``unit-cbuf-s2``
     - ``pc_cbuf`` at both sizes on seeds 1 and 2: idle latency, dequeue every two cycles from
       one queue, the read rate over back-to-back packets, a whole-packet discard, the first
       cell reused while its packet is read (C1), reset and rebuild from random macro contents
       (C4), the audit with each planted fault, the data scrub under traffic and beside the
       writer, and the chain check and tag cases
     - Every head, row and event against the testbench model, cells conserved, the first row two
       cycles after ``rd_start``, and every released cell named with the queue of its read
     - 36 tests each (15d4570)
   * - ``unit-cbuf-chain``
     - A cell link rewritten to another valid codeword, aimed at a cell of another packet, a
       free cell and a later cell of the same packet, each with the packet read and discarded
     - No cell outside the true chain is freed before the flush
     - pass
   * - ``unit-cbuf-tag``
     - One flipped bit in the tag of a cell in use (data or check bit) with the packet read and
       discarded, a flipped tag behind a rewritten link, and two flips in the tag of a good link
     - One flip gives ``PTR_SBE`` on RAM 3 and no flush. The other two still give
       ``AUDIT_LINK`` and no wrong free.
     - pass
   * - ``unit-cbuf-residency``
     - The free of one cell is suppressed, with ``RESIDENCY`` at 1
     - The report comes after 4,096 cycles and within 8,192 cycles and one sweep of the cell's
       pop
     - pass
   * - ``unit-cbuf-discard``
     - Every read of 32 words waits behind one discard of eight cells
     - The reader still gives one word per cycle. The figure for 1-word reads is printed, not
       checked.
     - 1.26 words per cycle for 32-word packets and 0.10 for 1-word packets
   * - ``unit-cbuf-sweep``
     - A single error planted in the free-list entry of the next prefetch and one cell taken,
       so the RAM output keeps the corrected entry while the buffer is idle. Then a second
       single error eight entries deeper, in eight rounds at different phases of the sweep.
     - The second error is reported as ``PTR_SBE`` within 4 x C + 64 cycles and written back,
       the bound of the specification (Cell buffer checks)
     - pass
   * - ``unit-cbuf-refill``
     - Three one-cell packets in a queue, one dequeued and a fourth enqueued zero to three
       cycles later
     - Every head against the model, and at least one enqueue in the cycle that fetches the
       last waiting packet
     - pass
   * - ``unit-cbuf-lost``
     - A lost cell planted as in the audit test, idle cycles, and the flush in the cycle after
       the fault, in four rounds
     - ``AUDIT_LOST`` with the planted cell
     - pass
   * - ``unit-cbuf-ptr-dbe-twice``
     - The cell-buffer testbench on seed 14, where a double error planted in the link entry of
       a dequeued first cell is found by the scrub in the cycle in which the reader starts the
       packet and reads the same entry
     - ``PTR_DBE`` from the scrub, and the second ``PTR_DBE`` of the reader accepted only in the
       flush cycle, as the specification (Cell buffer checks) allows
     - pass
   * - ``unit-cbuf-ptr-sbe-rewritten``
     - The cell-buffer testbench on seed 60, where a second single flip lands in a link entry
       between the scrub's read and its write-back
     - The flip is overwritten and not reported, and the entry holds a valid codeword once the
       write-back is done. The testbench reads the scrub's state to see the window.
     - pass
   * - ``unit-cbuf-audit-short-packet``
     - The cell-buffer testbench on seed 104, where the packet chosen for the planted link to
       a free cell used to be aborted after its first cell
     - As ``unit-cbuf``. The audit case now writes its packet whole.
     - pass
   * - ``unit-inq``, ``unit-inq-s2``, ``unit-inq-s4``
     - ``pc_inq`` on seeds 1, 2 and 4: the CAM alone and its repair from the checked source,
       latency, streaming, credits, fences, then the isolation tests (allocation, nested
       markers, XOFF and XON, release, the SAQ bound, credit reserve, repair, lost entry,
       allocation in the lookup and commit cycles, the protocol model cases, reserve
       boundaries, events meeting a two-stage allocation, one spender of the free cells, the
       head timeout, bad trailers, rate, flush) and random isolation traffic with isolation
       enable toggled
     - Every header response, head, beat and event against the testbench model, flow order at
       every grant, the SAQ bound (peak 40 cells), the XON before every release, and every
       XOFF taken at least 16 cycles after the last one for its prefix unless an XON came
       between
     - 1,679,153, 1,716,476 and 1,723,270 checks (42efc66)
   * - ``unit-inq-xoff-reentry``
     - The input-queue testbench on seed 1 with ``IN_XON`` one cell below ``IN_XOFF``. A SAQ
       enters link Xoff and its XOFF is taken, one packet leaves while the XON is held back,
       and the next packet takes the SAQ back to ``IN_XOFF`` inside the 16-cycle gap. Random
       isolation traffic follows with ``IN_XOFF`` at 2 to 8 and ``IN_XON`` one below, so SAQs
       move in and out of link Xoff.
     - The SAQ is back in link Xoff with its XON dropped, and two XOFFs and no XON go out, the
       second after the gap. The testbench's own checks run throughout.
     - pass
   * - ``unit-inq-xoff-flap-late``
     - The input-queue testbench on seed 1. One SAQ flaps around ``IN_XOFF`` with ``IN_XON`` one
       cell lower, for ``IN_XOFF`` of 2 to 8, while the flow-control model acknowledges a
       request from a flop one cycle after it sees it, never in two cycles running, in a
       quarter of the cycles.
     - An XOFF or XON request stays up and unchanged until it is acknowledged, no acknowledge
       comes without a request, two XOFFs of the SAQ with no XON between are 16 cycles apart,
       and the SAQ returns to ``IN_XOFF`` while its XON is under the request.
     - pass
   * - ``unit-inq-drop-events``
     - The input-queue testbench on seed 1. The buffer reports ``DATA_SBE`` in every cycle while
       four heads of queue 2 time out one after another (``HOL_TIMEOUT`` at 4) and four heads
       of queue 4 go to a fenced output. Random traffic follows.
     - Every head is discarded, every buffer event goes out, and each discard gives exactly one
       ``HOL_TIMEOUT`` or ``FENCED_DROP`` event naming its queue. At the end the timeout and
       fenced drop events equal the model's.
     - pass
   * - ``unit-inq-promised-room``
     - The input-queue testbench on seed 1, ten rounds. A SAQ holds two one-cell packets and
       the rest of its reserve, and a DQ fills the buffer to one cell that is neither committed
       nor reserved, so the testbench's flow control promises exactly that cell. The SAQ's
       first packet is granted and freed while a one-cell header spends the promise, 0 to 9
       cycles after the grant.
     - Every header is accepted with no ``CREDIT`` event, and the cells promised never pass the
       model's free cells.
     - pass
   * - ``unit-inq-clear-race``
     - The input-queue testbench on seed 1, with no grants. One head at a time is held by a
       fence of its output, a fence of the own port or an expired timeout (``HOL_TIMEOUT`` set
       to 1 after the packet is written), and the reason is lifted after 1 to 12 cycles, one
       trial each. Random traffic follows.
     - Each head is either kept and then delivered, or dropped, counted in ``in_drop`` and
       reported by one ``FENCED_DROP`` or ``HOL_TIMEOUT`` event naming its queue. For each
       reason at least one drop falls in the cycle after the reason was lifted, and it still
       gives the event of that reason. The model takes a drop's reason from two cycles before
       it, so a fenced drop any later fails.
     - pass
   * - ``unit-inq-lost-commit``
     - The input-queue testbench on seed 1. An entry holds one packet of its flow, and both
       copies are flipped so that the loss falls in the commit cycle of the next header of the
       flow. Then, on a new entry, the loss falls in the first lookup cycle of that header.
     - In the first case the header is accepted and committed to the lost entry's SAQ in the
       cycle in which the lost flag first shows, and in the second it is refused busy. Either
       way the SAQ drains in flow order, the entry is freed, ``CAM_LOST`` is reported once and
       the next header of the flow goes to its DQ. A refusal one cycle early or late fails.
     - pass
   * - ``unit-outq``, ``unit-outq-s2``
     - ``pc_outq`` on seeds 1 and 2: idle latency, random traffic with backpressure, room limits,
       bad packets and cancels, then directed tests (cancels, nested markers, repeated
       notification, reset mid-packet, room, pick round robin, line rate, back-to-back packets,
       head timeouts, CAM repair and loss, overflow parity and repair, a free entry that cannot
       be used, flush, grants around a release, an XOFF while a header is offered)
     - Every packet, free, change flag and notification against the testbench model, every
       free announced a cycle ahead, the hold of an offered header, and one ``FENCED_DROP``
       event for every drop report of the fence phase
     - 76,480 and 77,310 checks (98c5a0a)
   * - ``unit-outq-release-xoff``
     - An empty output SAQ for flow F's prefix gets its XON, and an XOFF for the same prefix
       follows one to six cycles later, one round per gap. Each round ends with an XON.
     - After every round the prefix has an entry, kept or allocated again, at least one round
       keeps it without a free because the XOFF wins against the release, and the SAQ is
       released after the last XON. The testbench's own checks of frees and change flags run
       throughout.
     - pass
   * - ``unit-outq-notify-together``
     - Link XOFFs for the prefixes of two flows in consecutive cycles, both SAQs filled past
       ``OUT_XOFF`` while the bus takes nothing, then one more packet from a second input. In
       a second round four SAQs allocated by XOFFs in four consecutive cycles. One of them
       enters internal Xoff and sends its XOFFs first, then the bus is held while the other
       three fill and the first drains to ``OUT_XON`` after its link XON, so six XOFFs and one
       XON are owed together.
     - When the bus opens, every owed event is taken within 200 cycles with the extended link
       prefix and the input of its grant, exactly once, and no other event appears. The
       specification gives no bound for the bus, so 200 cycles is a generous limit.
     - pass
   * - ``unit-outq-grant-meets-free``
     - An output SAQ holds a four-cell and a two-cell packet behind a link XOFF. After its XON
       a grant into the SAQ lands in the cycle in which the four-cell packet is freed. In the
       first round the grant takes the count to ``OUT_XOFF`` only within the cycle, with the
       bus held. In the second it leaves ``OUT_XOFF`` cells after the free, with the bus open.
     - The first round owes nothing, so the SAQ is released with the bus held and no event
       appears when it opens. The second sends one XOFF naming the grant's input and one XON
       before the release.
     - pass
   * - ``unit-outq-notify-grant-free``
     - The output-queue testbench on seed 16, where a random grant into a SAQ meets the free
       of an older packet of that SAQ
     - As ``unit-outq``, with the thresholds compared after the free of the grant's cycle
     - pass
   * - ``unit-outq-notify-stale-xoff``
     - The output-queue testbench with seed 19. In its isolation phase an XOFF naming input 1
       waits for the bus when a free takes its SAQ to ``OUT_XON``, and a grant from input 2
       takes the SAQ back into internal Xoff before the bus is ready again.
     - Every internal XOFF names an input that sent into the SAQ since it last entered internal
       Xoff, so the waiting XOFF is dropped and input 2 alone is named.
     - pass
   * - ``unit-outq-ovf-4state``
     - The back-to-back overflow case (``ovf_back_to_back``) of the output-queue testbench in
       four-state simulation (``make sim4-outq``)
     - The checks of the two-state run, where an unknown overflow hit fails them
     - 35 checks (0329237)
   * - ``unit-outq-ovf-move``
     - With the CAM full an XOFF enters the overflow table, one CAM entry is then freed and
       the next XOFF for that prefix follows
     - The XOFF takes the free entry in Xoff and frees the overflow entry in the same cycle,
       is not reported as refused, and the entry ages from that XOFF
     - pass
   * - ``unit-outq-ovf-restart``
     - With the CAM full, an XOFF for a prefix held in the overflow table
     - Only the age of the overflow entry restarts, and the entry ages out one period later
     - pass
   * - ``unit-outq-ovf-release``
     - An XON frees a CAM entry by its release while an XOFF for a prefix in the overflow
       table follows zero to a few cycles later
     - The XOFF takes the entry only if it was free at the start of the deciding cycle,
       otherwise it restarts the age of its overflow entry. The checker ``a_ovf_apart`` holds
       throughout.
     - pass
   * - ``unit-outq-fence-drop``
     - Six packets of two flows wait in output SAQs held by link XOFFs, so none has started,
       and the port is then fenced
     - All six are dropped at the fence, each drop report is counted, and each gives one
       ``FENCED_DROP`` event naming its queue
     - pass
   * - ``unit-outq-fence-clear``
     - One 32-word packet at a time at an idle output. A written head held by the credit room
       meets fences of 1 to 3 cycles. A written head is let go by the room 0 to 4 cycles before
       a fence, and a packet granted just before a fence sees it cleared 8 to 32 cycles later,
       one trial each.
     - A held head is reported three cycles after the first fenced cycle. The head picked to be
       sent in the cycle before a fence is dropped, and ``a_fenced_no_send`` holds. In the
       clear sweep every trial up to some fence length sends the packet and every longer one
       drops it in the same cycle, the first of them reported two cycles after the clear. Each
       report is counted and gives ``FENCED_DROP`` in its cycle.
     - pass
   * - ``unit-outq-drop-pair``
     - ``HOL_TIMEOUT`` at 3, 1- and 32-word packets at a high rate, a partner that frees one
       cell every 4 to 10 cycles of a buffer of 8 to 24 cells, and link XOFFs every 5 to 40
       cycles, for 1,500 rounds
     - A head discarded in the buffer meets the end of a timed-out packet whose rows are thrown
       away in some cycle. Every drop report is counted and gives one ``HOL_TIMEOUT`` event.
     - pass
   * - ``unit-outq-discard-full``
     - Every output allowance is full (64 cells in the normal queue and 16 in each of four
       SAQs, all 128 cells of the buffer), no head can start, and the eight-cell head of the
       normal queue times out. In each of eleven rounds an eight-cell grant into the normal
       queue follows the start of the discard by 0 to 10 cycles, or in the first cycle that
       its allowance allows, with its header beat two cycles after the grant.
     - The head's cells are freed one at a time, 5 and 7 to 13 cycles after the discard
       starts. Every commit fits the buffer's free count (``a_enqueue_room``), the allowances
       never run ahead of it (``a_allowance_behind_buffer``), and every packet but the
       discarded head arrives once, intact and in order.
     - pass
   * - ``unit-outq-sink-slow``
     - A 32-word packet A and a 31-word packet B in the normal queue, B's rows arriving with
       85% to 94% of the beat cycles idle. Once B's read has started the link stops, B times
       out in its start slot, and its rows are read and thrown away as they arrive. Four
       rounds.
     - B's last row, of one word, is thrown away two cycles after the reader issues it. B's
       cells are freed two cycles after that, no earlier than the cycle in which the buffer
       counts its last cell free (``a_allowance_behind_buffer``). B is reported and A is
       delivered.
     - pass
   * - ``unit-link``, ``unit-link-s2``, ``unit-link-s4``
     - Two link ends (``pc_lrx`` and ``pc_ltx`` each) joined through PHY models, with
       ``pc_fc`` in the loop for the later phases, on seeds 1, 2 and 4: CRC package values, END sequences, header CRC, framing NAKs, unknown types,
       charge write-off, a lost ACK, retrain, replay-buffer single and double errors, busy NAK,
       the fence, line rate, the own room of the transmitter, flow control in the loop, level
       values and the XOFF latency. The random error phase of seed 4 reaches the receiver's
       link-down or fence path in the header cycle of a packet, which seeds 1 and 2 do not.
     - Delivery, order, ACK and NAK timing, the CRC-16 of every control word with the
       testbench's own CRC function, rooms against the model's limit every cycle, the last ACK
       and credit limit after each burst
     - 340,774 checks on seed 1 (38c56dc)
   * - ``unit-link-flagflip``
     - The flag-flip case alone: a flip on the wire gives the type field of a packet header the
       code of an XOFF, among five 4-word packets
     - The header is not taken as an XOFF, and all five packets are delivered with none lost
     - pass
   * - ``unit-link-start-in-header``
     - The header, payload and END of packet 3 are cut, so START 4 arrives while the receiver
       waits for a header
     - One ``FRAMING`` and no sequence event, no trailer, two discards. Packets 3 and 4 are
       delivered once after one replay.
     - pass
   * - ``unit-link-start-ahead``
     - Packet 3 is cut whole, so START 4 arrives ahead of E with no packet open and nothing owed
     - One ``SEQ_GAP`` and one discard. Packets 3 and 4 are delivered once after one replay.
     - pass
   * - ``unit-link-start-dup-open``
     - The END of packet 3 is replaced by a START of sequence 2, as a replay after a lost END
       and a lost ACK would send it
     - One ``FRAMING`` and no ``SEQ_DUP``, packet 3 closed bad, one discard, no ACK carrying 3.
       Packet 3 is delivered once after one replay.
     - pass
   * - ``unit-link-end-outside``
     - START, header and payload of packet 3 are cut, so its END arrives with no packet open
     - One ``FRAMING``, nothing passed on, no discard. Packet 3 is delivered once after one
       replay.
     - pass
   * - ``unit-link-null-outside``
     - As ``unit-link-end-outside`` for a nullified packet 3, whose END_NULL arrives with no
       packet open. Two more packets follow under the reused sequences 3 and 4.
     - One ``FRAMING``. The packets that the sender holds under the reused sequences when the
       NAK reaches it are replayed once, starting with CHARGE, and each copy is one
       ``SEQ_DUP`` and one discard. Both packets are delivered once.
     - pass
   * - ``unit-link-end-in-header``
     - The header and payload of packet 3 are cut, so its END arrives while the receiver waits
       for a header
     - One ``FRAMING``, no trailer, the START counted as one discard. Packet 3 is delivered once
       after one replay.
     - pass
   * - ``unit-link-null-in-header``
     - As ``unit-link-end-in-header`` for a nullified packet 3
     - As ``unit-link-null-outside``, with one more discard for the START
     - pass
   * - ``unit-link-nak-start-twice``
     - START 0, then a second START 0 in place of the header
     - One ``FRAMING`` and exactly one NAK carrying 0, at most 4 cycles after the second START
     - pass
   * - ``unit-link-nak-lost-null``
     - START 0, a header of length 1 and one payload word, then START 0 again three cycles
       later, as when the END_NULL of a nullified packet is lost
     - The packet is closed bad, one ``FRAMING`` and no other receiver event, exactly one NAK
       carrying 0, at most 4 cycles after the second START
     - pass
   * - ``unit-link-nak-gap-start``
     - START 0 with a header CRC error, then START 0, a header of length 2 and an END inside the
       NAK's 16-cycle gap, then START 0
     - Two NAKs carrying 0. The first is at most 4 cycles after the bad header, and the second
       at most 4 cycles after the END or 16 cycles after the first NAK, whichever is later.
     - pass
   * - ``unit-link-nak-e-moves``
     - With E at 4: START 4 and END 4, seven idle cycles, START 4 and END 4 inside the first
       NAK's gap, one idle cycle, then packet 4 with four payload words, whose good END is on
       ``rx_data_i`` 3 cycles before the second NAK goes out. CHARGE and a replay of packet 4
       follow, as the partner sends them after the first NAK.
     - Exactly two NAKs, both carrying 4, the first at most 4 cycles after the first END and
       the second at most 16 cycles after the first. ACK 5 for the good END and again for the
       duplicate, each within the ACK bound of the rate limits. Two ``FRAMING``, one
       ``SEQ_DUP``, and packet 4 delivered once.
     - pass
   * - ``unit-link-nak-e-moves-random-s1``, ``unit-link-nak-e-moves-random-s5``,
       ``unit-link-nak-e-moves-random-s17``
     - 16 trials on each of seeds 1, 5 and 17. A trial puts one receiver error (header CRC,
       length 0, END in the header, payload CRC, a refused header with or without the busy
       bit, or a START ahead) and waits for its NAK. A second error of these kinds, less the
       START ahead, and a good packet of 1 to 8 payload words follow, timed so that the good END
       moves E from 3 cycles before to 1 cycle after the cycle in which the second NAK is
       chosen. Half the trials end with a replay of the good packet.
     - Exactly two NAKs in each trial, each within its bound unless it is for a refusal, with the
       busy bit of a busy refusal. The first carries E, and the second E + 1 if it goes out 4
       or more cycles after the good END and E otherwise. Every ACK owed by the good END or the
       duplicate goes out within the ACK bound of the rate limits, or as the second NAK. The good
       packet is delivered and nothing is owed at the end.
     - pass
   * - ``unit-link-discard-hdr-crc``
     - A packet with a header CRC error and its END, then one stray data word, END or END_NULL
       1 to 24 cycles after the END, each of the 72 steps after a link restart
     - One ``HDR_CRC`` and no other receiver event, exactly one NAK carrying 0, at most 4 cycles
       after the END. The stray word is dropped.
     - pass
   * - ``unit-link-discard-pay-crc``
     - As ``unit-link-discard-hdr-crc`` with a payload CRC error in the END
     - As ``unit-link-discard-hdr-crc``, with one ``PAY_CRC``
     - pass
   * - ``unit-link-discard-ahead``
     - As ``unit-link-discard-hdr-crc`` with a packet whose START is 1 ahead of E
     - As ``unit-link-discard-hdr-crc``, with one ``SEQ_GAP``
     - pass
   * - ``unit-link-discard-short``
     - As ``unit-link-discard-hdr-crc`` with a header of length 2 and one payload word
     - As ``unit-link-discard-hdr-crc``, with one ``FRAMING``
     - pass
   * - ``unit-link-discard-resume``
     - With ``pc_fc`` in the loop, a START 1 ahead of E, then both PHYs down for 10, 35 or 60
       cycles and the link up with resume while the partner sends nothing, then a second START
       ahead
     - One NAK within 4 cycles before the drop, no NAK for two ``ACK_TIMEOUT`` periods and 100
       cycles after the resume, then a second ``SEQ_GAP`` and one NAK within 4 cycles
     - pass
   * - ``unit-link-init-before-up``
     - After a 40-cycle PHY drop, an INIT with reply 0 or a control word with a bad CRC-16 on
       ``rx_data_i`` two cycles before, one cycle before or in the first cycle with
       ``phy_link_up_i`` high
     - Only the word of the first cycle up counts. An INIT with reply 1 follows within 40
       cycles only then, and the bad CRC-16 is reported only then.
     - pass
   * - ``unit-link-noise-after-drop``
     - ``phy_link_up_i`` of both sides falls in cycle F. A control word with a bad CRC-16 in
       cycle F - 1, and a bad CRC-16 or a type of 11 to 15 in each cycle from F to F + 20.
     - Only the word of cycle F - 1 is reported, and the link comes up again after each step
     - pass
   * - ``unit-link-ack-after-retrain``
     - One side sends packets 0 to 2 and hears nothing back, so it replays them until it asks
       for a retrain. Its PHY keeps the link up for ten cycles after ``phy_retrain_o`` rises. A
       probe run finds the rise, and each later run puts an ACK carrying 2 on ``rx_data_i``
       3 or 2 cycles before it or 1 to 8 cycles after it.
     - The request rises in the same cycle in every run. The ACK 3 cycles before the rise
       counts, so the replay after the resume starts at sequence 2, and every later ACK is
       ignored, so the replay starts at 0.
     - pass
   * - ``unit-link-retrain-limit-1``
     - ``RETRAIN_LIMIT`` at 1 with ``pc_fc`` in the loop. Every word of one 4-word packet and
       its replies is dropped on the line until the retrain request.
     - One retrain request after exactly 1 replay, the link up with resume, exactly one replay
       after the resume and no further retrain, the packet delivered once with none lost
     - pass
   * - ``unit-link-retrain-limit-2``
     - As ``unit-link-retrain-limit-1`` with ``RETRAIN_LIMIT`` at 2
     - As ``unit-link-retrain-limit-1``, the request after exactly 2 replays
     - pass
   * - ``unit-link-retrain-limit-3``
     - As ``unit-link-retrain-limit-1`` with ``RETRAIN_LIMIT`` at 3
     - As ``unit-link-retrain-limit-1``, the request after exactly 3 replays
     - pass
   * - ``unit-link-cut-phy-drop``
     - With ``pc_fc`` in the loop, a 32-word packet trickles in from the output queue, and both
       PHYs drop 1, 7, 18 and 30 cycles after its START is on the wire, for 3, 30, 12 and 6
       cycles, before the packet has been taken whole
     - The link comes up with resume, no word goes out of frame and the far receiver reports
       no ``FRAMING``. The replay starts with CHARGE, runs once and delivers the packet once.
     - pass
   * - ``unit-link-cut-peer-init``
     - As ``unit-link-cut-phy-drop`` with the far PHY alone dropping, so the near side sees
       INIT with reply 0
     - As ``unit-link-cut-phy-drop``
     - pass
   * - ``unit-link-cut-peer-reset``
     - As ``unit-link-cut-phy-drop`` with a port reset of the far side, so the near side sees
       INIT with resume 0 and reply 0
     - No word goes out of frame and the far receiver reports no ``FRAMING``. The link comes
       up without resume, the cut packet is lost and the next one delivered.
     - pass
   * - ``unit-link-retrain-idle-timeout-1``, ``unit-link-retrain-idle-timeout-2``,
       ``unit-link-retrain-idle-nak-1``, ``unit-link-retrain-idle-nak-2``
     - With ``pc_fc`` in the loop, ``RETRAIN_LIMIT`` 1 and 2, the replays caused by ACK timeouts
       (ACKs withheld) or by NAKs injected at side A, until the port asks for a retrain
     - No word but IDLE goes out while ``phy_retrain_o`` is high, the request comes after
       ``RETRAIN_LIMIT`` replays, and the resume replays once and delivers the packet
     - pass
   * - ``unit-link-reset-pulse``
     - With ``pc_fc`` in the loop, ``rst_n`` low for exactly one cycle under traffic in both
       directions
     - Both sides come up once without resume and deliver more than 100 packets each after the
       reset. Packets sent before it may be lost, and none is delivered twice or out of order.
     - pass
   * - ``unit-link-first-init``
     - A chip reset with the PHY up, and one with ``phy_link_up_i`` rising 20 cycles after
       ``rst_n``
     - The first INIT has reply 0 and goes out 5 cycles after the first cycle with ``rst_n``
       high, and 4 cycles after the first cycle with ``phy_link_up_i`` high
     - pass
   * - ``unit-fc``, ``unit-fc-s2``
     - ``pc_fc`` of two sides on seeds 1 and 2: INIT, traffic, a full buffer, refresh, XOFF,
       retrains and failed retrains, soft reset, lost INITs, a partner restart, ACK and credit
       words, lossy links, the promised-count wrap, a bad credit word, short and disabled
       refresh, a CHARGE ahead, restart requests, a restart on a CREDIT (one side's INIT reply
       lost, so the other comes up on the CREDIT that follows with its old charge not zero),
       a retrain during INIT, a held transmitter, STARTs ahead and behind
     - Rooms, limits and words against the testbench's credit model. After the restart on a
       CREDIT the charge is zero and the transmit room equals the model's limit.
     - pass
   * - ``unit-fc-credit-at-retrain``
     - As ``unit-fc`` on seed 33, where a CREDIT reaches side 1 in the cycle in which side 1
       asks for a retrain
     - The limit counts, and the transmit room after the resume equals the model's
     - pass
   * - ``unit-fc-credit-interval``
     - As ``unit-fc`` on seed 14, where the transmitter model holds a refresh CREDIT back for
       several cycles while the refresh period is 4
     - No more than 24 cycles pass from a CREDIT taken to the request for the next one
     - pass
   * - ``unit-fc-reset-pulse``
     - ``pc_fc`` of two sides at 60% traffic, and ``rst_n`` low for exactly one cycle, twice,
       each followed by 2,000 cycles of traffic
     - Both links are still up one clock edge after ``rst_n`` falls and down after the next.
       They come up again with INIT, each side restarts once without resume, the charges restart,
       and the first nonzero CREDIT goes out in time (513 cycles after ``rst_n`` rises).
     - pass
   * - ``unit-csr``, ``unit-csr-s2``
     - ``pc_csr`` with ``pc_ras`` on seeds 1 and 2: reset values, reads and writes, bus errors,
       counters (a carry through every nibble, a strobed write meeting a carry), capture,
       interrupts, port reset, ``ISO_STATUS``, RAS capture and counts, head timeouts, random
       accesses, a chip reset in mid-traffic with an access in the first cycle out of reset
     - Every register against the register map of the specification
     - 150,253 checks each (RTL of 2704cf1)
   * - ``unit-csr-fence-sweep``
     - A ``RETRAIN_FAIL`` event on a random port makes the RAS block fence it. A write of 0 to
       ``PORT_CTRL.FENCE``, a write of 1 to ``IRQ_STATUS.FENCE`` and a read of ``PORT_CTRL``
       are each swept across the fence at ten delays.
     - ``PORT_CTRL.FENCE`` and ``IRQ_STATUS.FENCE`` are set at the same edge. A write that
       takes effect at or before the fence edge leaves the bit set, and a later one clears it.
       A read returns the bit as it stood before the edge that ends its first access cycle.
       The sweep covers every edge from two before the fence to two after it.
     - pass
   * - ``unit-notify``, ``unit-notify-s2``
     - ``pc_notify`` on seeds 1 and 2: eight request sources, each holding its owed events in
       order and its oldest on the bus until taken (``valid`` and the registered ``ready`` both
       high). All eight at once, single requests with idle gaps, random load at 20%, 40% and
       70%, and a chip reset under traffic with requests in the first cycle out of reset, the
       second cycle after ``rst_n`` rises.
     - ``ready`` low exactly while the output's one-entry hold is full, one event broadcast
       whenever a request is held or arrives, the winner the first output after the last
       winner among held and arriving requests (so none is passed over eight times), and its
       event broadcast with its prefix, XON or XOFF and sender in the next cycle. The first
       winner after a reset is free and is read back from its broadcast.
     - pass

The seven receiver framing rows share one frame. Packets 0 to 2 pass first, so E is 3 and no
ACK or NAK is owed. Each case checks the error events and discards counted by the receiver,
exactly one NAK carrying 3 without the busy bit at most 4 cycles after the word that caused it
reached ``rx_data_i``, that the first ACK after the fault carries the E of a delivered packet,
the headers and bad trailers shown to the input queues and the packets delivered with none lost
and no ACK timeout, and that eight more packets then pass with no error, NAK or replay.

After an END_NULL the sender reuses the sequence of the nullified packet at once, so the
packets sent under sequence 3 and on before the NAK arrives are delivered first, and their
copies in the replay arrive as duplicates.

The receiver discarding and link state rows, from ``unit-link-nak-start-twice`` to
``unit-link-ack-after-retrain``, put their words on ``rx_data_i`` directly in the last stage
of the channel, so that each word lands in a known cycle relative to ``phy_link_up_i`` and
``phy_retrain_o``.

The common cycle body of the cell-buffer testbench flushes in the fault cycle, a cycle before
the specification's parent does. The audit events that the free list sends a cycle after a
fault (``AUDIT_POP``, ``AUDIT_PUSH``, ``AUDIT_LOST``, ``AUDIT_AGE``) are then flushed away
before they reach the port, so the audit and residency tests count faults without checking
these events. Only ``unit-cbuf-lost`` checks ``AUDIT_LOST`` with the specified timing.

Link errors at full length
~~~~~~~~~~~~~~~~~~~~~~~~~~

``make linkerr-200k`` runs ``linkerr`` on ``leaf4spine2`` with seed 4 and 200,000 packets,
outside the test list. On ``abf3c6a`` it ran as one process on one core in 34.6 minutes and
passed with no mismatch: 200,000 packets delivered with none lost, duplicated or reordered, and
a goodput of 11.503 payload words per cycle against 11.641 for the error-free run of the same
seed, packets and load (98.8%). The PHYs damaged 1,943 words and dropped 6,372 control words,
the endnodes saw 808 replays and 207 END_NULL, and no assertion fired.

Requirements and corner cases
-----------------------------

Each corner case of the requirements is driven by a scenario and by a unit test, and is seen
by a cover point and, where the observation interface shows it, by a count of the queue model.

.. list-table::
   :header-rows: 1
   :widths: 20 30 26 24

   * - Corner case
     - Scenario that drives it
     - Unit tests and models
     - Seen by
   * - An Xoff arrives with the CAM full
     - ``fabric-xoff-cam-full``: four unmatched XOFFs fill the CAM of output 0, then 0/1
       enters the overflow table, eight more fill the table and a ninth stops the output.
       Five XOFFs at input 1 find its CAM full.
     - ``unit-outq`` (CAM and overflow table full, ``free_entry_unusable``)
     - ``c_out_xoff_cam_full``, ``c_out_xoff_no_entry``, counts ``overflow_cam_full`` and
       ``in_xoff_cam_full``
   * - A longer prefix is allocated while its packets sit in a shorter-prefix queue
     - ``fabric-nested-prefix``: XOFF 0/2 after 0/1 while input SAQs for 0/1 and 3/1 hold
       packets of the new prefix, across the spines
     - ``unit-inq`` and ``unit-outq`` nested-marker tests, ``port.m`` (M6)
     - ``c_in_alloc_nested``, ``c_out_alloc_nested``, counts ``in_nested`` and ``out_nested``
   * - Release coincides with a matching packet or Xoff
     - ``fabric-release-race``: a grant and a link XOFF at an output, a header and an internal
       XOFF at an input, each swept across the release cycle
     - ``unit-inq`` release test, ``unit-outq-release-xoff``, ``port.m`` (M5)
     - ``c_in_release_vs_packet``, ``c_in_release_vs_xoff``, ``c_out_release_vs_grant``,
       ``c_out_release_vs_xoff`` and the four counts of the same names
   * - A packet is nullified after its header has left the switch
     - ``fabric-null-after-header`` and ``fabric-null-header-fabric``: payload word 28 of a
       32-word packet damaged on the wire into the first switch. ``fabric-linkerr-fabric``
       meets the case at random.
     - ``unit-link`` (packets marked bad after their START)
     - ``c_ltx_null_after_start``
   * - A port is reset under traffic with markers outstanding
     - ``fabric-port-reset-markers``: the reset lands once the model's mirror shows markers at
       inputs and at the output. ``fabric-port-reset`` resets a port whose inputs hold SAQs
       with markers.
     - ``unit-inq`` and ``unit-outq`` port resets under traffic
     - ``c_in_port_reset_markers``

The invariants of the requirements are checked in every fabric row (Invariants): exactly-once
in-order delivery per flow by the reference model, cells conserved by the buffer checker in
every cycle, and no isolation queue beyond its bound by the queue checkers and the SAQ count
check of the queue model. The resets of the requirements run alone in mid-traffic, with an
access in the first cycle out of each: the chip reset in ``fabric-reset-single``,
``fabric-reset-fabric`` and ``fabric-random-init``, the port reset in ``fabric-port-reset``, and
the register block's own reset in ``unit-csr``. Every unit registers ``rst_n``, so the switch
leaves a chip reset in the second cycle after ``rst_n`` rises. ``fabric-reset-pulse``,
``unit-link-reset-pulse`` and ``unit-fc-reset-pulse`` hold ``rst_n`` low for exactly one cycle
under traffic.

Review cases
~~~~~~~~~~~~

The cases of the design review are covered by these tests. A fabric scenario is run by the row
``fabric-*`` of the same name.

.. list-table::
   :header-rows: 1
   :widths: 26 36 38

   * - Case
     - Test
     - Note
   * - XOFF round trip with three other owed words ahead of the XOFF
     - ``xoff-round-trip-queued``, ``unit-link``
     - The worst row of the table in the specification (Isolation queue bounds). The unit test
       times flow control and the transmitter alone, the fabric run the whole loop through a
       spine.
   * - Output Xoff ageing meets a refreshing XOFF
     - ``xoff-age``, self test
     - The XOFF decoded in the cycle of the third tick keeps the flag.
   * - Bad trailer known at an input head before the grant
     - ``unit-inq`` bad-trailer test, ``linkerr`` on ``single`` and ``leaf4spine2``
     - Known before the request, while the request is in flight (then refused, then granted),
       after the grant, and with every record in use.
   * - Cell left owned with no packet, chain tag upsets, free-list error under the prefetch,
       discards beside a read stream
     - ``unit-cbuf-residency``, ``unit-cbuf-tag``, ``unit-cbuf-sweep``, ``unit-cbuf-discard``
     - As in the unit rows
   * - Cell link rewritten to another valid codeword
     - ``unit-cbuf-chain``, ``pointer-error``
     - The fabric run aims the link at a cell of another packet.
   * - Receiver of a fenced port
     - ``unit-link`` fence step, ``fence``
     - The fence is set during the payload of an accepted packet, which must end good and
       advance E. Every later packet is refused, NAKed with E without the busy bit and counted
       as a discard.
   * - Receiver framing (START or END out of place)
     - the seven ``unit-link-start-*``, ``unit-link-end-*`` and ``unit-link-null-*`` rows
     - The two END_NULL rows expect the replay of the packets sent under the reused sequence.
   * - R1 commit at lookup
     - ``unit-inq``, ``port.m`` (M4, M5)
     -
   * - R2 XON before release
     - ``unit-inq``, ``unit-outq``
     -
   * - R3 exact allowance
     - ``unit-alloc``, formal proof ``alloc``
     -
   * - R4 XOFF with a free entry and no allowance
     - ``unit-outq`` (``free_entry_unusable``)
     - The allowance is fixed, so the unit test makes the entry unusable through an owed XON.
   * - R5 dropped XOFF
     - ``unit-inq`` (XOFF resent with accepted headers, bound test)
     -
   * - R6 parked picks
     - ``unit-alloc``
     -
   * - R7 charge in START
     - ``unit-link``, ``unit-fc``, ``linkerr`` single and fabric
     -
   * - R8 isolation enable cleared
     - ``unit-inq``
     -
   * - R9 payload-only cells
     - ``unit-cbuf``, ``unit-inq`` bound test
     -
   * - R10 one grant every two cycles per input
     - ``unit-alloc``, ``one-queue``, ``line-rate`` (1-word packets)
     -
   * - R11 ACK and CREDIT rate
     - ``unit-link``, ``unit-fc``, port monitor in every fabric scenario
     -
   * - D1 parent unblocked
     - ``unit-inq``, ``unit-outq``, ``port.m`` (M6)
     -
   * - D2 CHARGE before replay
     - ``unit-link``, ``link.m`` (M3)
     -
   * - D3 ACK owed on a duplicate
     - ``unit-link``, ``link.m`` (M1, M2)
     -
   * - D4 port reset during a transfer
     - ``unit-inq``, ``unit-outq``, formal proof ``xbar``, ``port-reset``
     -
   * - D5 internal XOFF per input
     - ``unit-outq``
     -
   * - D6 busy NAK at the SAQ bound
     - ``unit-inq`` bound test, ``unit-link`` busy NAK
     -
   * - C1 first cell freed after the trailer
     - ``unit-cbuf``
     -
   * - C2 no discard of a head with a request in flight
     - ``unit-inq``, ``unit-alloc``, ``hol-timeout``, ``port.m`` (``BUSY_HOLDS_DISCARD``)
     - Timeout, fence and bad trailer, each in both orders, at the unit level.
   * - C3 allocation in the commit cycle
     - ``unit-inq``
     -
   * - C4 null codewords after reset and rebuild
     - ``unit-cbuf``, ``random-init``
     -
   * - C5 CAM copies and the lost entry
     - ``unit-inq`` repair and lost-entry tests, ``unit-inq-lost-commit``, ``cam-parity``,
       ``port.m`` (``LOST_REFUSES_HEADERS``)
     -
   * - T1 output changes in two phases against grants
     - ``unit-outq`` test ``grant_release``, ``unit-alloc``, formal proof ``alloc``
     - Release, new SAQ and buffer flush at the output, with grants also in the
       ``cam_change`` cycle of a release, which must keep the entry. Fence and port reset are
       covered in ``unit-alloc``.
   * - T2 rooms lag only on returns
     - ``unit-link`` own-room test
     - Checked every cycle against the model's limit and the ACKs seen. The transmitter
       checker asserts that no START follows another directly.
   * - T3 one spender of the free cells
     - ``unit-inq`` one-spender test
     - The testbench plays flow control with a 255-cell window and checks every cycle that the
       cells promised fit in the cells that are neither committed nor reserved.
   * - T4 events meeting a two-stage allocation
     - ``unit-inq`` allocation events test, ``port.m`` (M12, M13)
     -
   * - T5 the taker decides, level requests carry values
     - ``unit-link`` level-value test, ``unit-fc``, ``unit-outq`` test ``offer_hold`` and the
       hold assertion of the output queue checker
     - The link test checks the last ACK and credit limit after each burst, well before the
       ACK timeout or the refresh could hide a lost value.
   * - M1 to M13
     - As listed with their review rows
     - Each model counterexample is a unit test.

Formal proofs
-------------

``make formal`` runs every proof of ``dv/formal`` with SymbiYosys and prints one line per proof
with its kind, result and time. Each harness binds the unit at a small size, drives its inputs
freely under the rules that its neighbours keep, asserts the reset in the first cycle and
checks its properties as concurrent assertions in every cycle after.

.. list-table::
   :header-rows: 1
   :widths: 12 14 40 18 16

   * - Proof
     - Size
     - Properties
     - Kind
     - Last result
   * - ``alloc``
     - 3 inputs, 3 queues, 2 outputs in use
     - One grant per input, told to the input, never into or from a port in reset or fenced
       the cycle before, on the head's output with its cells, into the queue that the CAM of
       the cycle before gives the route, a discard only towards a fenced output, the exact
       allowance of every queue, the pending transfers of every input and output within their
       bounds, held grants and counts equal to shadow counts
     - unbounded, k-induction at depth 3
     - pass (a85648b)
   * - ``cam``
     - 4 entries
     - The lookup hits when any valid, usable entry covers the route, returns exactly the
       matching entries and the longest of them
     - unbounded (PDR)
     - pass (a85648b)
   * - ``fifo_depth3``, ``fifo_depth4``
     - depth 3 and 4, 4 bits
     - Exact count, full and empty, and no loss, duplication or reordering of one tracked
       entry
     - unbounded (PDR)
     - pass (a85648b)
   * - ``rr_arb_n8``, ``rr_arb_n12``
     - 8 and 12 requesters
     - A one-hot grant to a requester, valid exactly when any request is up, the index names
       the grant, and every held request waits a bounded number of grants
     - unbounded (PDR)
     - pass (a85648b)
   * - ``xbar``
     - 2 inputs, 2 outputs, packets of up to four beats
     - Every beat at an output was granted to it, packets do not interleave, they leave in
       grant order, a transfer of an input reset is aborted, each transfer is done once, every
       beat has its owner and the owner sees ready
     - bounded, depth 8
     - pass (a85648b)

``make formal`` took 189 s alone in the two-core CI run of ``9232454`` and 1,097 s beside the
test and mutant steps in the six-core run of ``a85648b``.

Protocol models
---------------

The link protocol (``link.m``) and the input pipeline of one port (``port.m``) were checked with
rumur before their RTL, as the architecture notes describe (Protocol models). ``make model``
runs both and every ``port.m`` variant that turns one design rule off, and fails if a variant
passes, a run takes more than 300 s or stops on a modelling error. Each counterexample is a
unit test (the M cases of the design review).

On ``9c9670e`` ``make model`` passes. ``link.m`` explores 4,017,666 states and ``port.m``
193,092 states with no error, ``port.m`` in 173 s and its slowest variant in 192 s, and each
variant fails.

Four-state and gate-level runs
------------------------------

Every two-state run, of a unit testbench or of the harness, starts every flop and memory word
that has no reset from a random value drawn from the run's own seed (``+seed``, 1 when absent,
or ``--seed``). A failing row therefore reruns from the same state. Every unit registers
``rst_n``, so the first clock edge after power-up acts on each unit's own reset flop at its
random start value, and the assertions and outputs of that edge are not checked. The test
runner fails a unit or harness row whose log does not report such a start. ``make sim4-NAME``
runs a unit testbench in four-state simulation from unknown values, and ``make sim4-switch``
the whole-switch testbench on the RTL. A run fails on a check of the testbench or on an assertion
that sees an unknown value.

``unit-outq-ovf-4state`` runs in every ``make test`` and is the one row that starts from
unknown values rather than random ones. Every unit testbench passed in four-state simulation
with seed 1 on ``c41a2a7``, whose RTL is that of this tree. A probe of seeds 2 to 7 of every
unit in four-state simulation on ``abf3c6a`` failed two runs, output-queue seed 3 and
flow-control seed 6, which are the cases of ``unit-outq-notify-grant-free`` and
``unit-fc-credit-at-retrain``.

On ``39826a8`` every row of ``make test`` passed from random state except the known
``fabric-hotspot-s5``, which misses its target as before, and no figure of the test plan
changed. Seeds 3 and 5 to 20 of every unit testbench passed from random state as well, and so
did 49 harness runs on seeds that the list does not use: ``random-init`` on seeds 1, 2 and 4
to 9, eleven ``single`` scenarios on seeds 2 to 4, and ``port-reset``, ``pointer-error``,
``hol-timeout`` and the ``leaf4spine2`` reset on seeds 2 and 3. The CI run of ``c41a2a7``
passed every row from random state except ``fabric-hotspot-s5``.

===============  =========  =======  ====
Target           Checks     Commit   Time
===============  =========  =======  ====
``sim4-inq``     1,976,228  c41a2a7  239 s
``sim4-cbuf``    36 tests   c41a2a7  252 s
``sim4-outq``    83,670     c41a2a7  110 s
``sim4-link``    340,908    c41a2a7  209 s
``sim4-fc``      1,927,371  c41a2a7  13 s
``sim4-csr``     153,853    c41a2a7  10 s
``sim4-alloc``   56 tests   c41a2a7  46 s
``sim4-xbar``    6 tests    c41a2a7  1 s
``sim4-notify``  6 tests    c41a2a7  0 s
===============  =========  =======  ====

The times of ``c41a2a7`` are of the whole make call, compile included, on a loaded machine.

The transmitter checker compares the ACK flags only when an ACK is read, because they follow a
body that is unknown until the first control word.

The gate-level runs of the unit netlists and of the switch netlist, and the units that cannot
run on a netlist, are described in the implementation notes (Gate-level simulation).

Mutants
-------

The mutants are deliberate test bugs. Each row of ``dv/mutants/table.tsv`` is one line of a unit
with one fault from a fixed list of operators: the old text, the new text and the test that
must catch it. ``dv/mutants/run.py`` applies every row to a copy of the tree, never to the
design, builds the copy (a copy that slang refuses counts as no build) and runs the row's test.

Rules
~~~~~

- Rows are drawn with ``shuf`` by ``dv/mutants/draw.py``. ``--unit`` and ``--file`` aim a draw at
  one unit or one part of it, ``--seed`` sets the random source and ``--kind`` draws lines of
  one kind only. Lines already in the table are never drawn again, and each draw writes its
  command into the header of the table, so that it can be repeated on the tree it was drawn
  from.
- A row leaves the table only when its line is gone or it does not build. Later draws only add
  rows. A row follows its line when the line moves, with the same fault.
- A row that survives its test gets a case that kills it, a tool proof that it is equivalent,
  or a waiver with its reason in the table. At most two rows are waived. An argument in words
  is not a disposition: a row whose test column begins with "equivalent" has a config in
  ``dv/mutants/equivalence`` named by the row id, and counts only when its proof passes.
- Every test must pass on the unmutated tree. A run stopped by a failure line counts as a kill
  only if the unmutated run of the same test printed no such line.
- ``dv/mutants/run.py --check`` builds nothing. It confirms that every row names a line holding
  its old text, prints the nearest line that holds it (or "line gone") for any that does not,
  and exits nonzero if any row is off.

The table holds 127 rows, 58 on control lines and 69 on data lines. The first thirty (M00 to
M42, with gaps) were drawn across the units before seeds were recorded, and seeds 101 to 134
brought every unit to at least five rows and every part of the transmitter, cell buffer and
queue units to five. M27 repeats the line and fault of M24, because that draw picked the line
twice, and stays in the table. The later split of the transmitter and queue files moved rows
with their lines: the transmitter's draw now sits four rows in ``pc_ltx`` and one (M69) in
``pc_ltx_out``, and the new files ``pc_ltx_skid``, ``pc_ltx_ack``, ``pc_ltx_room``,
``pc_outq_saq`` and ``pc_outq_dequeue`` have no rows of their own.

.. list-table::
   :header-rows: 1
   :widths: 16 50 10

   * - Unit
     - Rows per part
     - Rows
   * - ``pc_lrx``
     -
     - 10
   * - ``pc_ltx``
     - replay buffer 5, transmitter 5
     - 10
   * - ``pc_fc``
     -
     - 5
   * - ``pc_cbuf``
     - free list 5, queue 5, read 5, scrub 5
     - 20
   * - ``pc_inq``
     - head 6, isolation 5, lookup 5, top level 4, transfer 5
     - 25
   * - ``pc_outq``
     - arrival 5, isolation 5, markers 2, notification 5, pick 5, purge 5, stream 2
     - 29
   * - ``pc_alloc``
     - input stage 1, output stage 2, top level 2
     - 5
   * - ``pc_xbar``
     -
     - 5
   * - ``pc_notify``
     - arbiter 5, merge 3
     - 8
   * - ``pc_ras``
     -
     - 5
   * - ``pc_csr``
     - port counters 2, registers 3
     - 5
   * - Total
     -
     - 127

The rows of ``pc_notify`` run against ``unit-notify`` and those of ``pc_ras`` against
``unit-csr``, whose testbench holds the RAS block. M57 runs against ``unit-outq``, because the
bus selects with the one-hot grant of its arbiter and leaves the index open.

Runner
~~~~~~

``make mutants`` runs every row, ``NPROC`` rows at once, the costliest testbenches first, and is
the mutant step of CI. Each row gets its own copy of the tree, in which its line is replaced
and which slang must accept. A waived row ends there. A row whose test column begins with
"equivalent" runs its config through ``prove.py``, timed like a test. Any other row builds the
testbench of its test and runs it, and the test stops at the first line that reports a failed
check.

Every testbench reports a failed check on a line that begins with ``FAIL`` or ``ERROR``
(``[cycle] FAIL`` in the input queue testbench), and the simulator reports a failed assertion
with ``%Error``. The test's output is line-buffered, so the runner sees such a line when it is
printed. The testbench's own cycle watchdog reports a failed check, so it kills. The wall-clock
limit of a test or proof is 900 s and that of a build 3,600 s.

The runner takes the result of the test step for the unmutated tests when its sources are the
same (the tree digest that ``dv/run_tests.sh`` records), and builds and runs the others on an
unmutated copy before the rows. In CI it starts with the test step and takes its results when
that step ends.

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Outcome
     - Counted as
   * - ``killed``, ``killed at its first failure``
     - killed
   * - ``proved equivalent``
     - proved equivalent
   * - ``waived``
     - waived
   * - ``survived``, ``time-out``
     - survived
   * - ``no build``, ``build time-out``, ``line gone``
     - survived
   * - ``test fails unmutated``, ``test times out unmutated``, ``test does not build
       unmutated``, ``test not in the list``
     - survived
   * - ``equivalent without proof``, ``proof fails``, ``proof time-out``
     - survived
   * - ``stopped, test prints failures``
     - survived

The run ends with one count line and exits nonzero unless no row survives and at most two rows
are waived::

   mutants: N killed, N proved equivalent, N waived, N survived (N rows)

Every compiler call goes through an object cache in the runner, keyed on its arguments, its
source, the files that the source includes by quoted name and the headers of the object folder.
Verilator's grouping of .cpp files is turned off for these builds, so a mutant compiles only the
generated files that its line changes. A mutant built through the cache was byte-identical to
the same mutant built from scratch. The unit testbenches are built without Verilator's data-flow
optimizer (``-fno-dfg``), because its numbering of temporaries runs across the whole model and
made most rows change the model's class header, which every generated file includes. The
output-queue testbench is compiled at ``-O0``, because its initial process is one function in a
7.5 MB file.

Result
~~~~~~

The mutant step of the CI run of ``c41a2a7`` on eight cores ended with::

   mutants: 105 killed, 20 proved equivalent, 2 waived, 0 survived (127 rows)

It took 484 s beside the test step.

Rows not killed by the first test of their unit got these dispositions.

Killed by a new case:

- M124 (``pc_outq`` pick) holds the pick arbiter in reset, which turns the round robin into a
  fixed priority. The ``unit-outq`` test ``pick_round_robin`` fills the normal queue and a SAQ
  with four packets each while the transmitter has no room, and requires both queues among the
  first four packets sent.
- M89 (``pc_cbuf`` free list) sets the correction flag whenever the RAM output holds an entry
  with a single error. After a prefetch takes such an entry on an idle buffer, the flag holds
  off every sweep read until the next pop. ``unit-cbuf-sweep`` kills it.
- M10 (``pc_outq`` notification) clears the owed XOFF of a queue's current sender whenever any
  queue's event is picked. ``unit-outq-notify-together`` has several SAQs owe XOFFs at once,
  and against the mutant most of them never appear.
- M94 (``pc_cbuf`` queues) loses the next packet of a queue when it is enqueued in the cycle
  that fetches the last waiting packet. ``unit-cbuf-refill`` kills it.
- M142 (``pc_cbuf`` free list) breaks the lowest-bit search, so every ``AUDIT_LOST`` and
  ``AUDIT_AGE`` event carries cell 0. ``unit-cbuf-lost`` kills it.
- M130 (``pc_outq_iso``) runs the overflow hit and free-slot loop a ninth time. The two-state
  simulator takes the index modulo 8, so that pass repeats entry 0 and changes nothing. By the
  language rules it reads unknown values, which make the hit unknown, and
  ``unit-outq-ovf-4state`` fails 11 of its 35 checks against it.

Proved equivalent with eqy, each config also refusing the fault of a killed row of its own
file:

.. list-table::
   :header-rows: 1
   :widths: 8 18 54 10 10

   * - Row
     - Unit proved
     - Why it is equivalent
     - Refuses
     - Time
   * - M16
     - ``pc_inq_room``
     - The loop runs one step past the last SAQ, which writes nothing.
     - M22
     - 5 s
   * - M26
     - ``pc_marker``
     - One step past the last entry, proved with the parameters of the output and the input
       queues.
     - M31
     - 58 s
   * - M65
     - ``pc_csr_port``
     - One step past the last nibble.
     - M66
     - 79 s
   * - M81
     - ``pc_rr_arb`` of ``pc_notify``, at its sizes
     - The added doubling shifts by N and adds nothing.
     - M54
     - 14 s
   * - M84
     - ``pc_alloc_output``
     - One step past the last queue.
     - M13
     - 43 s
   * - M117
     - ``pc_inq_head``
     - One step past the last slot, by SAT induction at depth 1 and PDR.
     - M115
     - 52 s
   * - M137
     - ``pc_outq_purge``
     - One step past the last queue, by SAT induction at depth 1 and PDR.
     - M134
     - 10 s
   * - M95
     - ``pc_cbuf`` queues
     - The header space code is zero, so the wider cast puts the same zeros above the cell
       number. Only ``hdr_err`` is compared, with the RAMs as black boxes.
     - M94
     -
   * - M118
     - ``pc_inq_head``
     - The two extra steps read ``droppable`` past its last bit. The simulator reads zero and
       writes nothing. The prover's front end leaves the read undefined, so the config ties
       undefined bits to zero on both sides.
     - M115
     -

Proved equivalent by a sequential miter (``prove.py``). Both copies power up in the same
arbitrary state, the resets named by the config are asserted in the first cycle, and the
outputs must agree in every cycle after, with every other input free. A ``mask`` compares an
output only while its qualifier holds, and is used only where every reader takes the output
with that qualifier. Where the fault needs the unit's neighbours, a small wrapper puts in front
of it the registers that the design has there. Flops that the fault cannot reach are merged
before the proof, and PDR proves the rest, which is unbounded.

.. list-table::
   :header-rows: 1
   :widths: 8 18 44 10 10

   * - Row
     - Unit proved
     - Mask or neighbours
     - Refuses
     - Time
   * - M21
     - ``pc_outq_stream``
     - ``pkt_sop`` with ``pkt_valid``, ``out_sop`` with ``out_valid``
     - M42
     - 4 s
   * - M47
     - ``pc_fc``
     - none, k-induction at depth 2 with an invariant (the timers of the two copies may differ
       outside ``LINK_INIT``), because PDR did not finish
     - M45
     - 36 s
   * - M52
     - ``pc_xbar``
     - CRC of each output beat with valid and without bad
     - M51
     - 32 s
   * - M61
     - ``pc_ras``
     - ``cap_port`` with ``cap_valid``
     - M62
     - 10 s
   * - M77
     - ``pc_outq_purge``
     - registered port reset and buffer fault in front
     - M134
     - 11 s
   * - M107
     - ``pc_inq_lookup``
     - ``bound_index`` with ``bound_refused``
     - M104
     - 4 s
   * - M120
     - ``pc_outq_arrive``
     - none
     - M33
     - 4 s
   * - M125
     - ``pc_outq_pick``
     - ``deq_hdr`` with ``deq_valid``, ``stream_rst`` asserted with ``unit_rst``
     - M123
     - 359 s
   * - M139
     - ``pc_notify``
     - request registers of the eight output queues in front
     - M140
     - 28 s
   * - M97
     - ``pc_cbuf_read``
     - read addresses with their enables, ``free_cell`` with ``free_valid``, ``chain_err`` and
       ``link_err`` with their valid bit
     - M143
     - 633 s
   * - M91
     - ``pc_cbuf_free`` at 16 cells
     - the two handshake rules of the buffer checker in front (``pc_cbuf_free_legal``)
     - M90
     - 5 s

The times are wall-clock times of ``prove.py`` or eqy on ``ae48bd7`` at a load of 30 to 40, with
M91 from its own run. A blank time was not recorded. Three proofs deserve a note:

- M52 was first argued from the beat of a cancelled grant always carrying sop. The miter found
  that when the port reset of the source rises in the cycle in which the first beat moves, the
  cancel beat carries eop and bad without sop. The proof rests on the bad flag instead, because
  a packet with a bad trailer ends with END_NULL, which carries no CRC-32.
- M125 fails with ``unit_rst`` alone, because ``sel_valid`` is cleared by ``stream_rst`` only.
  The output queue always asserts both.
- M91 marks held slot 2 at the start of a sweep only while ``held_count`` is 3, which the fetch
  rule never allows while pops come only with an offered cell. With free inputs the list can
  be popped while empty, so the config grants it the checker's handshake rules. At 128 cells
  the proof did not finish within 10 minutes, and the held-cell logic does not depend on the
  size.

Waived, with the reason in the table:

- M31 (``pc_marker``) changes a default used only for a queue number that grants never carry.
  A proof would need the grant path of the output queue in front of the marker.
- M116 (``pc_inq_head``) holds ``quiet`` and ``candidate`` low in the cycle after a flush, so a
  buffer fault or a head discard that falls in that cycle is acted on one cycle later. It is
  not equivalent, and no check from the specification can see it, because the specification
  bounds neither to the cycle.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL over the whole test list. It
copies the tree, builds every testbench and the harness with Verilator's line coverage and with
the cover modules of ``dv/coverage``, runs every row of the test list but the self test, and
merges the counts of all runs.

- A line counts as covered when any instance of its module executes it in any run. A branch is
  one arm of an ``if``, ``case`` or ``?:`` and is counted the same way. Verilator gives
  continuous assignments no line of their own, so they are not in the figures.
- The checkers in ``rtl/sva``, the testbenches and the RAM models are not counted.
- The target is 90% of the lines and 90% of the branches in every unit, after the exclusions.
  Files split from a unit count with it, and the pieces that several units share (FIFO,
  arbiter, SECDED, RAM wrapper, markers, event pick, the top) form one more row, ``common``.
- The run fails when a row is under the target, when a cover point is never hit, or when a row
  of the test list that must pass fails. A ``known`` row may fail, and its counts are still
  merged. A failing row stops before the simulator writes its counts.
- ``build/coverage/missed.txt`` lists every line and branch that no run reached, and the report
  lists the hits of every cover point and the rows that hit it.

Before the build, Verilator lints the switch with the cover modules and fails on an implicit
net, so a cover module that names a signal its unit no longer has cannot leave a net that is
always zero. The runs are stopped after ``COVERAGE_TIMEOUT`` seconds (an hour by default).

``dv/coverage/exclusions.tsv`` has one row per excluded range: the file, the first line, the
number of lines, the text of the first line and the reason. The report stops when the first
line no longer reads as recorded, so a row cannot slide onto other code. We exclude only a
default arm or guard that no input can reach, a line that exists only for an assertion, and a
tie-off.

Verilator 5.052 miscounts functions that return from inside an ``if`` or a ``case``: the arms
after the return show as never run although the calls are made, as in ``severity`` of
``pc_cbuf`` and ``is_kind`` of ``pc_ras``. We keep those lines in the figures.

Cover points
~~~~~~~~~~~~

Each cover point is a ``cover property`` in a module of ``dv/coverage`` that is bound into its
unit in coverage builds only.

.. list-table::
   :header-rows: 1
   :widths: 30 46 24

   * - Cover point
     - Event
     - Case
   * - ``c_in_alloc_detect``
     - Input SAQ allocated on detection
     - Input allocation
   * - ``c_in_alloc_notify``
     - Input SAQ allocated on an internal XOFF that names the port
     - D5
   * - ``c_in_alloc_nested``
     - Input SAQ allocated under a shorter-prefix SAQ that is not empty (the RTL cannot tell
       which of its packets match the new prefix)
     - Longer prefix allocated
   * - ``c_in_alloc_commit_cycle``
     - Input allocation in the cycle a header commits to its parent queue
     - C3
   * - ``c_in_alloc_refused``
     - Input allocation refused (no free entry or no 40-cell reserve)
     - Input allocation
   * - ``c_in_release``
     - Input SAQ released
     - Release
   * - ``c_in_release_vs_packet``
     - Input SAQ kept by a matching header in the cycle it would be released
     - Release coincides, R1
   * - ``c_in_release_vs_xoff``
     - Input SAQ kept by an internal XOFF in the cycle it would be released
     - Release coincides
   * - ``c_in_xoff_resend_header``
     - XOFF resent for a header accepted by a SAQ in Xoff
     - R5
   * - ``c_in_iso_off_live``
     - Isolation enable clear while input entries are valid
     - R8
   * - ``c_in_timeout_waits_request``
     - Timed-out head kept while its request is in the allocator
     - C2
   * - ``c_in_fence_waits_request``
     - Head for a fenced output kept while its request is in the allocator
     - C2
   * - ``c_in_timeout_discard``
     - Input head discarded by the head-of-queue timeout
     - C2
   * - ``c_in_port_reset_markers``
     - A port in reset while an input marker is outstanding
     - Port reset with markers
   * - ``c_out_xoff_cam_full``
     - Unmatched link XOFF while every output entry is valid
     - Xoff with the CAM full
   * - ``c_out_xoff_no_entry``
     - Unmatched link XOFF with no free entry and no overflow entry
     - R4
   * - ``c_out_alloc``
     - Output SAQ allocated
     - Output allocation
   * - ``c_out_alloc_nested``
     - Output SAQ allocated under a shorter-prefix SAQ
     - Longer prefix allocated
   * - ``c_out_xoff_aged``
     - Output Xoff cleared at the third refresh tick
     - Xoff flag
   * - ``c_out_release``
     - Output SAQ released
     - Release
   * - ``c_out_release_vs_grant``
     - Output SAQ kept by a grant in the cycle it would be released
     - Release coincides
   * - ``c_out_release_vs_xoff``
     - Output SAQ kept by a link XOFF in the cycle it would be released
     - Release coincides
   * - ``c_ltx_null_after_start``
     - END_NULL after the packet's START
     - Nullified after the header left
   * - ``c_ltx_replay_nak``
     - Go-back-N on a NAK
     - R7
   * - ``c_ltx_replay_timeout``
     - Go-back-N on the ACK timeout
     - R7
   * - ``c_ltx_retrain_request``
     - Retrain requested by the transmitter
     - Link errors
   * - ``c_fc_link_resume``
     - Link up with resume
     - D2
   * - ``c_fc_link_restart``
     - Link up without resume
     - Resets
   * - ``c_alloc_parked``
     - A pick refused for room is parked
     - R6
   * - ``c_alloc_grant_discard``
     - Grant into an output fenced since the request, shown as a discard
     - C2
   * - ``c_cam_repair``
     - One CAM copy rewritten from the other
     - C5
   * - ``c_cam_lost``
     - Both copies of a CAM entry failed
     - C5
   * - ``c_cbuf_fault``
     - Buffer fault, answered by a flush
     - Pointer error
   * - ``c_cbuf_free_link``
     - Double error in a free cell's link entry rewritten
     - C4
   * - ``c_cbuf_free_list_empty``
     - Free list empty while the buffer is in use
     - Cells conserved

The cover point ``c_in_release_vs_xoff`` takes any cycle in which an internal XOFF names an entry
that is valid, empty, unblocked, in Xon and owes no XON or XOFF. The queue model counts the
XOFF only in the first cycle in which the SAQ meets the release conditions as it sees them, so
the two can differ by a cycle.

Coverage result
~~~~~~~~~~~~~~~

Coverage has not been run since the receiver, input-queue, output-queue and cell-buffer
mends (``297caaa`` to ``8bff2c1``), so the figures below are of the RTL before them.

``make coverage NPROC=5`` ran on ``8f1ee1a`` in 10 minutes, pinned to six cores beside a CI
run, and every row of the test list passed on the coverage build but the known
``fabric-hotspot-s5``. Every unit is at 90% or more of its lines and branches, after the four
exclusions, and all 35 cover points are hit.

=========  ======================  ======================
Unit       Lines                   Branches
=========  ======================  ======================
common     160 of 160 (100.0%)     60 of 60 (100.0%)
pc_alloc   178 of 178 (100.0%)     34 of 34 (100.0%)
pc_cam     79 of 79 (100.0%)       26 of 26 (100.0%)
pc_cbuf    632 of 639 (98.9%)      261 of 262 (99.6%)
pc_csr     240 of 240 (100.0%)     50 of 50 (100.0%)
pc_fc      250 of 250 (100.0%)     88 of 88 (100.0%)
pc_inq     775 of 775 (100.0%)     279 of 280 (99.6%)
pc_lrx     235 of 235 (100.0%)     56 of 56 (100.0%)
pc_ltx     345 of 345 (100.0%)     151 of 154 (98.1%)
pc_notify  35 of 35 (100.0%)       14 of 14 (100.0%)
pc_outq    746 of 746 (100.0%)     296 of 300 (98.7%)
pc_ras     70 of 76 (92.1%)        34 of 34 (100.0%)
pc_xbar    126 of 126 (100.0%)     46 of 46 (100.0%)
Total      3,871 of 3,884 (99.7%)  1,395 of 1,404 (99.4%)
=========  ======================  ======================

What the run did not reach:

- ``pc_cbuf``: 7 lines and 1 branch of ``pc_cbuf.sv``.
- ``pc_ltx``: 3 branches of ``pc_ltx_room``.
- ``pc_outq``: one branch each of ``pc_outq_hol``, ``pc_outq_notify``, ``pc_outq_pick`` and
  ``pc_outq_stream``.
- ``pc_inq``: one branch of ``pc_inq_head``.
- ``pc_ras``: the arms of ``is_kind`` after its first return.

The sink path matters beyond its count. A fault planted in a copy in the stream's last-word
flag on that path passed every output-queue test and the fabric head-timeout and port-reset
rows, while the same fault on the payload path fails ``a_last_word_flag`` in ``unit-outq``.
The output-queue testbench also accepts an XOFF after its SAQ leaves internal Xoff, and an
XON after it enters again, without checking that the bus took the event in that very cycle,
because its model sees the enter and leave a cycle before the design.

