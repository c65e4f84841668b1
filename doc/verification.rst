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
- ``model``: the reference model, its queue model and the check tally.
- ``pc_fabric_monitor`` and ``monitor``: the monitor bound into every switch
  and its DPI-C side.
- ``fabric`` and ``main``: topologies, the cycle loop, the APB master,
  traffic sources and the scenarios.
- ``selftest``: a second program that runs two endnodes back to back and
  feeds the reference model by hand, with no RTL. Its monitor event streams
  include one for every queue model check that breaks that check's rule.

PHY
~~~

A link is two delay lines of 8 cycles, counted from ``tx_data_o`` to the
partner's ``rx_data_i``, which is within the 14 cycles that the round-trip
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

At the pins, order inside a switch is checked only between packets with the
same input and route, which every lookup sends to the same queue or whose
markers keep in order. The queue model below checks the rest.

Queue model
~~~~~~~~~~~

A monitor, ``pc_fabric_monitor``, is bound into every ``pc_switch``. It reads
only the interface instances of the switch top (``obs``, ``req``, ``room``,
``notify_req``, ``notify_bcast`` and ``cfg``) and reports to the model by
DPI-C. The switch is found from the DPI scope, whose name begins with the
harness's name for the instance. Pulses are reported in their own cycle. A
change of an entry, flag or SAQ count is reported in the next cycle, with the
flags and counts of the cycle that decided it. Entry changes of a cycle are
handed over before its commits and grants, so every commit and grant is
checked against the CAMs as they stood at the start of its cycle.

For every switch the model keeps:

- a mirror of every input CAM, output CAM and overflow table, with the blocked
  and Xoff flags,
- the packets of every input queue in commit order and of every output queue
  in grant order,
- for every SAQ, the packets that its marker waits for: those of its parent
  queue at the allocation, and those its parent's own marker waits for,
- the cells granted into every output queue and not yet freed, and the
  internal Xoff state and owed XON of every output SAQ, which follow the SAQ
  count of the observation interface, so a grant and a free in one cycle
  count together,
- the pending allocation triggers, that is detection requests per DQ and
  internal XOFFs that name each input,
- the last XOFF or XON received and sent for every prefix on every link, and
  the credit limits and charges seen in both directions.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Event
     - Check
   * - Commit
     - The queue is the longest matching valid entry that is not lost, or
       DQ[turn 0]. The header was accepted at the port's pins at most four
       cycles before the commit, the receiver decode and the first lookup
       cycle of the XOFF round-trip table. An input SAQ stays within 40
       cells. A DQ that reaches ``IN_XOFF`` raises a detection request. No
       commit is made while an entry of the port is lost.
   * - Input grant
     - The queue holds a packet. A SAQ is valid, not blocked, every packet
       ahead of its marker has gone, and its Xoff flag was clear when the
       request was picked, the cycle before ``head_busy`` rose. A discard
       names a fenced, reset or faulty output.
   * - Output grant
     - It pairs with an input grant from ``grant_src``. The queue is the
       output CAM's longest match for the route after this switch's turn, the
       cells are the packet's, and the queue stays within 64 cells (normal)
       or 16 cells (SAQ). No grant is made while an entry of the output is
       lost.
   * - New START on a link
     - The packet leaves its output queue in grant order, and a SAQ packet
       only after every packet ahead of its marker.
   * - Input allocation
     - ``ISO_EN`` is set, no other entry holds the prefix, one allocation per
       cycle. A prefix of one turn needs a pending detection request and
       starts in Xon, a longer one needs an internal XOFF that named this
       input and starts in Xoff. At least 40 cells are left after the DQ
       cells, the other reserves and the credit promised upstream. The entry
       starts blocked while packets of its parent queue are queued.
   * - Output allocation, overflow entry
     - The last link XOFF or XON for the prefix that was decoded by the cycle
       before the entry shows (on the pins five or more cycles before) is an
       XOFF, and an output entry starts in Xoff.
   * - Release
     - No packet in the mirror, a count of 0, unblocked and Xoff flag clear.
       At an input, an XOFF sent upstream is followed by its XON on the
       transmit pins at most 5 cycles after the release shows. Flow control
       takes the XON in the release cycle at the latest, and the XOFF
       round-trip table gives 6 cycles from the take to the pins behind a
       NAK, an ACK and a CREDIT. At an output, the SAQ is out of
       internal Xoff and owes no XON.
   * - Lost entry
     - The prefix shown for a valid entry changes only when both copies
       fail, so the lost flag must follow within 24 cycles. The entry keeps
       the prefix it was allocated with, stops matching, and its Xoff flag
       may clear without an XON. It is released by the rules above once its
       SAQ has drained.
   * - Marker cleared
     - At an input, every packet ahead of the marker has gone. At an output,
       the marker is gone in the cycle after the header of the last packet
       ahead of it was on the transmit pins, or three cycles after the entry
       shows if that is later.
   * - Xoff flag
     - At an input, set or cleared only by an internal XOFF or XON for the
       prefix, or cleared while its output is reset, fenced or faulty. At an
       output, set only when the last word decoded for the prefix is a link
       XOFF, and cleared by XON or more than two refresh periods after the
       last XOFF that was decoded before the clear.
       A flag or overflow entry must be gone three refresh periods after the
       decode of its last XOFF.
   * - SAQ count
     - An input SAQ never passes 40 cells and an output SAQ never passes 16.
   * - Drop
     - The packet is in the queue. A copy whose END was not seen intact
       (a bad trailer) may be dropped. A copy whose END arrived intact may be
       dropped only while its input or output is fenced or in reset, once its
       head timer has run out, or when a flush of its input buffer may lose
       it, and it is then written off.
   * - Input buffer flush
     - The drops name only the queue and take its oldest packets. A packet
       granted from that input within 64 cycles before the first drop may
       still be crossing to its output, so it may be lost.
   * - Credit word, START
     - A switch never lowers the limit it advertises, and a START's charge
       plus its cells never passes the last limit that the switch received.

The design's available cells and its promised credit are not visible, so the
reserve check uses bounds. The free space is taken as 256 cells less the DQ
cells of the lower of the last two cycles and 40 per other SAQ, and the
promised credit as the last limit sent less the charges received at the
pins. A legal allocation is never flagged, but an allocation just short of
its reserve can pass.

The model takes a link XOFF or XON on the receive pins in cycle a as decoded
into the output flags at the end of cycle a + 4, the figure of the Xoff state
section of the interface specification (``xoff-age`` measures it). A tick
in cycle a + 4 does not see the word. The Xoff age runs from the last XOFF
decoded before the clear, and an XOFF that reaches the pins in the cycle of
the clear does not count.

An output marker has to clear by the bound in the Markers section of the
interface specification, the cycle after the header of the last packet ahead
of it is on ``tx_data_o``. The Markers section derives that bound from the
dequeue, but the tag is taken only two cycles after the allocation
(Simultaneous requests), so the marker cannot clear before the fourth cycle
after the allocation cycle, and the model takes the later of the two. An
entry shows on the observation interface in the cycle after its allocation,
so that is three cycles after the entry shows. The 200,000-packet ``linkerr``
run hit this case, where the last packet ahead left in the cycle after the
allocation and the marker cleared in the fourth. The model sets the deadline
when the first payload word of that packet shows, and only when the packet
left by the link. A marker whose parent SAQ is still blocked is timed from
the parent's clear. A marker whose last packet was dropped is not timed. A
late marker is reported when it clears, with the cycle of the clear, or
1,000 cycles after its deadline if it is still shown then. Each run prints,
per switch, how many output markers were checked this way. An early clear
shows as a SAQ packet leaving ahead of the packets of its marker, which the
departure check reports.

The settling windows after a chip reset, a fence and a lost flag are gone.
A chip reset, a fence and the end of a fence or port reset are judged by the
configuration of their own cycle, and a lost flag applies from the cycle in
which it shows. These windows remain, each with its reason:

- A grant of a SAQ is allowed when its Xoff flag rose in the cycle of the
  pick itself, a margin of one cycle for the flag's report.
- While a port is held in soft reset the switch is not checked, and for 130
  cycles after the reset ends, the time by which its output buffer must be
  ready again (Port soft reset in the interface specification). The whole
  switch is left unchecked because the reset flushes the port without
  reporting each packet, and the model does not yet follow the other ports
  through it.
- A drop names no source, and packets from different sources can share a
  route and a flow sequence at one queue. Among such copies the model takes
  one that may be dropped.
- Between a changed prefix and the lost flag, at most 24 cycles, a commit
  may go to the entry or past it. The specification gives the 16-cycle scrub
  but no figure from the failed check to the flag, so 8 cycles of margin are
  added. From the cycle in which the lost flag shows, no commit or grant may
  use the entry.
- After the first drop of an input buffer flush, packets granted from that
  input in the 64 cycles before may be lost in transfer. The specification
  bounds no transfer in cycles.
- A flush whose input queues held no packet reports no drop, and the
  observation interface has no flush signal, so the model does not see it. A
  packet that such a flush loses in transfer is reported lost, not written
  off. The flush is visible only as ``FLUSH_DROP`` in the register block,
  which holds the first error alone. No scenario flushes an input buffer that
  is empty while a transfer runs, so this stricter check has not fired.

Corner cases
~~~~~~~~~~~~

The model counts the corner cases that it sees on the observation interface,
so that a scenario can fail when its case did not happen. A SAQ meets the
release conditions at the start of a cycle when its entry is valid, not lost,
unblocked and out of Xoff, and its count and its queue in the model are
empty. At an output it must also be out of internal Xoff and owe no XON, and
an XON that the bus takes in that cycle is still owed. At an input, no
granted packet of the SAQ may still be crossing (its ``xfer_done`` not yet
seen), and only SAQs that never reached ``IN_XOFF`` are counted, because link
Xoff is not visible. An input SAQ meets the conditions in the cycle in which
the last beat of its last packet leaves, and in the ``release-race`` rounds
that is the cycle in which the switch releases it. The monitor reports that
beat after the notification bus of the same cycle, so the internal XOFF case
is counted at the end of the cycle, once every observation is in. The header
case is counted at the commit when the SAQ met the conditions in the cycle
before, which is the header's first lookup cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Count
     - Event
   * - ``out_release_vs_grant``
     - A grant into an output SAQ that meets the release conditions
   * - ``out_release_vs_xoff``
     - An output Xoff flag set on an entry that met the release conditions
       in the cycle of the decision
   * - ``in_release_vs_packet``
     - A commit into an input SAQ that met the release conditions in the
       cycle before (the first lookup cycle)
   * - ``in_release_vs_xoff``
     - An internal XOFF for the prefix of an input SAQ that meets the release
       conditions
   * - ``in_nested``, ``out_nested``
     - An allocation whose parent is a SAQ that holds packets matching the
       new prefix
   * - ``overflow_cam_full``, ``overflow_freed``
     - An overflow entry set while every output entry is valid, and an
       overflow entry freed
   * - ``in_xoff_cam_full``
     - An internal XOFF naming an input whose four entries are valid and none
       holds its prefix

The model also fails a release that the specification says a request wins:
an input SAQ released in the cycle of an internal XOFF for its prefix, and any
SAQ released with a packet committed or granted to it.

The model starts checking the input side of a switch at its first commit
that matches a header received at its pins, so an observation interface that
is not driven stays silent, and the run says that those checks did not run.
Until then the output side runs from what the allocator sees. The output CAM
is taken from ``room.cam_valid`` and ``room.cam_entry``, each granted packet
from the head that its input offers on ``req``, and a grant counts only when
the output grant names the same input in the same or the next cycle. The
output checks above then run, except those that need the flags and counts of
the observation interface.

The header latency per switch pairs the header in of the intact copy with the
next header out at or after it. The header of an earlier copy that a replay
has replaced can leave before the intact copy arrives, and it is not
measured.

A reset excuses packets that it may lose. A chip reset excuses everything the
switch holds, and a packet of that set may still leave only while its words
are already on the wire, that is within 16 cycles of the reset (the PHY delay
bound of 14 cycles, the transmit flop and the decode of its END). The
specification resets every control state, so the model checks the switch
from the first cycle after the reset with an empty mirror and no settling
time.

A fence or a port reset allows the drops and input Xoff clears of its port
while the configuration that the monitor sees holds it, and in the cycle in
which it ends. The specification makes a fence take effect from the cycle
after its write and end the same way, and transfers that were running when
it was set complete, so there is no other window. ``fence`` runs it under
traffic. A port reset also stops the checks of the switch while it is held
and for 130 cycles after it.

A link that comes up without resume excuses what is in flight through that
port and what the endnode held in its replay buffer. An excused packet may be
lost, but never duplicated or reordered.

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
     - Uniform traffic, chip reset of switch 0 (``single``) or spine 4. On
       ``single`` every endnode restarts its link during the reset, so that an
       INIT reaches every port in the first cycle after it. On
       ``leaf4spine2`` the reset is held until a START reaches the spine in
       that cycle. An APB read of ``ID`` starts in the same cycle.
     - The read returns the ID, every port answers its INIT with reply 1
       (``single``), links come up, nothing duplicated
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
   * - ``hotspot --iso off``
     - As ``hotspot``, with ``CTRL.ISO_EN`` cleared in every switch after
       bring-up
     - Throughput to the other destinations falls by more than 10% during
       the window, which shows that the isolated run needs its SAQs
   * - ``linkerr``
     - Full load, one word in 10,000 damaged and one control word in 1,000
       dropped on every link, ``--packets`` packets (200,000 for the full
       figure), after an error-free reference run with the same seed, packet
       count and load
     - None lost, duplicated or reordered, goodput at least 90% of the
       reference run. Both are measured between the delivery of the first
       tenth and of the last tenth of the packets, so start-up and drain are
       left out.
   * - ``port-reset``
     - Uniform traffic, then four endnodes at full rate to the endnode on port
       ``--port`` of switch 0 for 1,000 cycles, so that the other inputs hold
       SAQs with markers, then a soft reset of that port for 200 cycles
     - SAQs in use at the reset, ``ISO_STATUS`` of the port 0 while it is
       held, the port comes up without resume, other ports lose nothing, every
       SAQ released after the drain. The release is timed so that the first
       cycle after the reset carries an INIT on the port (answered with reply
       1), a word on every other port (their endnodes at full rate) and an APB
       read of ``PORT_CTRL`` that returns 0.
   * - ``sram``
     - Uniform traffic. The endnode after port ``--port`` holds its credit
       limit and the endnode on that port sends only to it, so packets wait
       in the port's input buffer. Then one bit is flipped in both SECDED
       words of every row of that input data RAM.
     - No loss and no END_NULL, ``ERRORS`` of the port counts the corrected
       errors, the first error captured is ``DATA_SBE`` of its input queues
   * - ``line-rate``
     - Every endnode keeps eight packets queued to its partner in a
       permutation (p to p + 1, then a seeded derangement), with 1-word,
       32-word and mixed packets, 4,000 cycles (``--cycles``) per phase after
       the previous phase has drained
     - Payload words per cycle on every output at least
       (1 - 2/16) L / (L + 3) for the packets it carried (START, header and
       END per packet, ACK and CREDIT each at most once per 16 cycles),
       counted over every cycle of the phase, including those the
       isolation samples spend in APB reads. No IDLE word between packets
       while a packet has waited whole for more than 24 cycles and the
       credits and replay room (followed from the words at the pins) cover
       it, and none inside a packet that was whole at its input more than
       24 cycles before its START.
   * - ``pointer-error``
     - Uniform traffic. Isolation is cleared, the endnode after ``--port``
       holds its credit and the endnode on that port sends only to it, so
       the port's input buffer fills. Two bits are flipped in cell link
       entry 64 of that buffer (the next entry if the buffer answers
       ``FREE_LINK``), then the credit resumes. Next, a free-list slot of the
       input buffer of port ``--port`` + 2, whose endnode has sent nothing
       since reset, is flipped to hold another free cell. Last, the port's
       buffer fills again and the cell link of a waiting packet is rewritten
       to the valid codeword of a cell that another packet holds.
     - ``PTR_DBE`` of the port's input queues captured, ``ERRORS``,
       ``IN_DROPS`` and ``FLUSHES`` count it, the port commits packets again
       within 320 cycles. Only packets held by that input buffer at the flush
       may be lost. Nothing is duplicated or reordered and the other ports
       lose nothing. The leaked cell is reported by the audit within one
       sweep (1,088 cycles), counted in ``AUDIT_FAILS`` and ``FLUSHES``, and
       the port takes packets again. The rewritten link is captured in
       ``ERR_CAP`` as ``AUDIT_LINK`` at that cell with no audit event of a
       wrong free before it, counted in ``AUDIT_FAILS`` and ``FLUSHES``, and
       the port takes packets again without a fence.
   * - ``hol-timeout``
     - Uniform traffic with ``HOL_TIMEOUT`` at 2,000 cycles. The endnode on
       ``--port`` stops returning credit for good.
     - ``HOL_TIMEOUT`` captured no earlier than 2,000 cycles after the
       credit stopped, the discards counted in ``IN_DROPS`` or
       ``OUT_DROPS``, throughput to the other destinations within 10% of
       before. Packets for the frozen endnode are written off, every other
       packet arrives.
   * - ``hol-timeout-xoff``
     - As ``hol-timeout``, with three endnodes at full rate to the endnode on
       ``--port``, which holds an XOFF for prefix 0 of length 1 (every packet
       to it) instead of holding its credit
     - Inputs hold SAQs, and ``HOL_TIMEOUT`` of an input queue 8 to 11 (a
       SAQ in Xoff) is captured
   * - ``cam-parity``
     - Uniform traffic and four endnodes at full rate to endnode 0. One copy
       of an input CAM entry in use is flipped. Endnode 0 then holds an XOFF
       so that output 0 allocates a SAQ, and one copy of that output entry
       is flipped. Last, both copies of an input entry in use are flipped.
     - One copy: ``CAM_PARITY`` captured and counted, the copy rewritten, no
       NAK and no discard on the port. Both copies: ``CAM_LOST`` captured,
       the entry freed after it drains, the port commits packets again.
       Every packet is delivered once and in order.
   * - ``one-queue``
     - Isolation cleared and ``CREDIT_WINDOW`` at 255. Output ``--port`` +
       4 is held in soft reset while endnode ``--port`` sends it 160 one-word
       packets, which wait in one detection queue. Then the reset is
       cleared. No packet for that output arrived before the reset, so its
       buffer is empty when the drain starts.
     - All 160 committed and none sent on the output before the drain.
       With the window above the free cells, the limit that the input
       advertises is R + A, so it rises by one for every freed cell and not
       for arrivals. Timed by those limits on the input's transmit link,
       from the 8th freed cell to the last limit within the first 64 (which
       the output's normal queue takes without waiting for its link), the
       input frees at least one packet every two cycles, one cell short
       allowed for the sampling instant. The limit rises by exactly the
       freed cells up to the window (159).
   * - ``shared-route-drop``
     - Endnodes 1 and 2 send twelve 32-word packets each to endnode 0, which
       holds its credit for 800 cycles, so output 0 queues both flows with
       equal routes and flow sequences. One payload word of endnode 2's
       fourth packet is damaged on the wire after its header was granted.
     - The bad copy is dropped or nullified once, and every packet of both
       flows arrives in order, the damaged one by its replay
   * - ``saq-threshold``
     - Endnode 0 holds an XOFF for all its traffic while endnode 1 sends a
       7-cell packet into the SAQ that output 0 allocates. After the XON,
       endnode 2 sends a 4-cell packet, one cycle later in each of 64
       rounds, so that its grant meets the free of the first packet in one
       cycle.
     - A SAQ in every round and all released at the end, all delivered, no
       model mismatch
   * - ``xoff-cam-full``
     - Endnode 0 holds XOFFs for four prefixes that no packet to it matches,
       which fill the CAM of output 0, while endnodes 1 to 3 send to it at
       25%. Then an XOFF for 0/1, its XON, eight more unmatched prefixes and
       a ninth. Last, endnodes 3 to 7 hold 0/1, and endnode 1 sends a
       32-word packet to each of 3 to 6 and then to 7.
     - The 0/1 XOFF enters the overflow table with every entry valid, no
       START to endnode 0 while it holds, the XON frees it and the packets
       drain. With the overflow table full the ninth XOFF stops every START
       of output 0 until an overflow entry frees. Input 1 holds four SAQs,
       output 7's internal XOFF finds its CAM full and ``ALLOC_REFUSED`` of
       input 1 is captured. Every entry released at the end.
   * - ``nested-prefix``
     - Endnode 3 holds its credit while endnodes 1 and 2 (and, on
       leaf4spine2, 5 and 9 across the spines) send to it at full rate, until
       an input holds packets in a SAQ for 3/1. Endnode 3 then holds XOFF 0/1,
       takes its credit back, and after 800 cycles holds XOFF 0/2 as well.
     - An input SAQ and an output SAQ are each allocated under a
       shorter-prefix SAQ that holds packets of the new prefix. After the
       XONs every packet is delivered in order and every SAQ is released.
   * - ``release-race``
     - Rounds on output 0 and input 1 with isolation queues that become
       empty and unblocked in a known cycle: an empty output SAQ whose XON
       meets a grant, its XON followed at once by an XOFF, and an input SAQ
       for 0/2 that drains when output 0's SAQ sends its internal XON, met by
       a header from endnode 1 or by an internal XOFF caused by a 4-cell
       packet from endnode 2. The meeting header moves by one cycle per
       round, up to 40 rounds, after a calibration round. The XOFF is aimed
       instead. A calibration round for each length of the input SAQ's last
       packet (four words down to one) gives the cycle in which the SAQ meets
       the release conditions, and a round with the output still held gives
       the delay from endnode 2 queueing its packet to the XOFF on the bus.
       Offsets up to two cycles either side of the aim are tried for each
       length, because the grants of the last packet and of the 4-cell
       packet cannot share a cycle of the output.
     - Each of the four cases seen by the queue model (``Corner cases``), the
       SAQ kept, all delivered and every SAQ released at the end
   * - ``null-after-header``
     - One 32-word packet from endnode 1 to endnode 2 (single) or 14
       (leaf4spine2). Payload word 28 is damaged on the wire into the first
       switch.
     - The header had left the first switch before the damaged word arrived,
       every switch on the path ends the packet once with END_NULL, and the
       replay delivers it once
   * - ``port-reset-markers``
     - Endnodes on three other ports send to the endnode on ``--port`` at 50%,
       which holds its credit and an XOFF for 0/1. The port is reset for 200
       cycles once the model's mirror shows markers outstanding on both
       sides.
     - Markers outstanding at inputs and at the output at the reset, the
       link comes up again, only packets of the port are excused, every SAQ
       released after the drain
   * - ``xoff-age``
     - ``REFRESH`` at 64. Single XOFFs from endnode 0 for prefix 1/1, which
       no packet matches. The first gives the decode cycles and the tick
       phase. Nine rounds then send a second XOFF whose decode falls from
       three cycles before to five cycles after the third tick after the
       first. In the last round the XOFF is on the pins in the cycle in which
       the clear shows, as in the 200,000-packet ``linkerr`` run.
     - A round whose XOFF is decoded in the cycle of the tick, and the flag
       cleared at that tick only in the rounds that decoded the XOFF after it
   * - ``fence``
     - Uniform traffic, and three endnodes send to the endnode on ``--port``
       at half rate. That endnode holds an XOFF for 0/1, so input SAQs for
       its output are in Xoff. The port is fenced for 400 cycles, then the
       fence is cleared, the XOFF let go and 1,000 more uniform packets sent.
     - Packets discarded during the fence, each drop and input Xoff clear
       judged by the fence of its own cycle with no settling window, every
       packet that the endnode starts during the fence refused with a NAK,
       the port commits packets again after the clear, ``IN_DROPS`` and
       ``OUT_DROPS`` of every port add up to the drops on the observation
       interface, every other packet delivered
   * - ``xoff-round-trip``
     - ``leaf4spine2`` only. Endnode 0 holds its credit while the endnodes
       of other leaves whose flows share the most used spine downlink to
       leaf 0 send to it, each kept at four queued packets, so the leaf 0
       input on that link allocates a SAQ for 0/1 and fills it from the
       spine. Eight rounds (``--packets``) with packets of 1 word, 32 words,
       1 to 4 words and 1 to 32 words in turn, each after a random delay.
       In the last four rounds endnodes 1 to 3 also send to the other leaves
       at full rate, so ACK and CREDIT words queue ahead of the XOFF and of
       the spine's STARTs. The sink stays frozen for 400 cycles after P0,
       then the round drains and every SAQ is released.
     - In every round the SAQ crosses ``IN_XOFF`` and sends its XOFF on
       ``tx_data_o`` within 19 cycles of the START of P0. The round trip,
       from the START of P0 to the START of the last packet for 0/1 on the
       same ``rx_data_i``, is at most 36 + 2d cycles for the harness PHY
       delay d (52) and at most 64. The SAQ holds at most 40 cells and the
       input sends no busy NAK.
   * - ``xoff-round-trip-queued``
     - ``leaf4spine2`` only, switch 0 with ``REFRESH`` at 80 and
       ``CREDIT_WINDOW`` at 16. The leaf 0 input that carries flows to all
       four endnodes of leaf 0 is used. The smaller window leaves the fourth
       SAQ its 40-cell reserve beside four DQs at ``IN_XOFF``. Endnodes 0 to
       2 hold their credit, and one sender each fills the DQ, then the SAQ,
       of its prefix in batches of 1-word packets that never pass the
       target. The packet that crosses ``IN_XOFF`` is then the last one
       sent, and the spine queues none behind it. These three SAQs stay in link Xoff and resend
       their XOFF together at every refresh tick. In each of six rounds
       (``--packets``) endnode 3 holds its credit, its SAQ is filled the same
       way to 15 cells, and P0 is sent so that its START arrives 7 to 12
       cycles before the first XOFF of a tick on ``tx_data_o``, one cycle
       earlier per round, with the sender's latency taken from the packet
       before. Packets for endnode 3 follow P0 for 400 cycles, then the
       endnode takes its credit back and the SAQ is released.
     - In some round the XOFF of P0 waits behind the XOFFs of all three
       other SAQs. In every round the XOFF is on ``tx_data_o`` within
       19 - 2m cycles of the START of P0 and the round trip is at most
       36 + 2d - 2m cycles, where m is the number of the three owed words
       that did not go ahead. The SAQ holds at most 40 cells and the input
       sends no busy NAK. At the end every packet is delivered and every SAQ
       released.

Common checks in every run: the reference model reports no mismatch, no packet
is lost, the watchdog never fires, no CRC fails on a word the PHY left
intact, the switch never passes an endnode's credit limit, and no assertion
fires. The error-free reference run of ``linkerr`` fails on a model mismatch,
a lost packet or an assertion as well.

In ``xoff-round-trip`` P0 is the packet whose commit, as the observation
interface reports it, takes the SAQ from below ``IN_XOFF`` to ``IN_XOFF`` or
more while the SAQ is not in link Xoff, that is with no XOFF since its last
XON on the pins. Its START is the one that the port monitor saw ahead of the
committed header. The first XOFF for the prefix on ``tx_data_o`` after that
commit must follow, and the STARTs for the prefix are counted up to 2d
cycles after an XON, because the upstream cannot have acted on the XON
before then.

In ``xoff-round-trip-queued`` a word counts as ahead of the XOFF of P0 when
it is an XOFF or XON of another prefix on the same ``tx_data_o``, at least
three cycles after the request (the commit of P0 plus one) and before the
XOFF. Flow control takes such a word in the cycle of the request or later.
The run prints each of these words with its cycle from the START of P0.
``REFRESH`` is 80 because at 40 the resent XOFFs of one tick reached the
spine while P0 was crossing it and held P0 back by up to six cycles, so no
round could place it just before the next tick.

The isolation queues in use are read from ``ISO_STATUS`` of every port of
every switch, every 1,000 cycles (500 in ``hotspot`` and ``port-reset``, and
50 while ``hotspot`` waits for the release). A sample reads one port per
switch at a time and takes about 24 cycles.

SRAM faults are injected through the RAM wrappers' DPI-C entry
(``pc_ram_flip``), which ``Fabric::flip_ram_bit`` calls by instance path,
such as ``g_port[2].u_inq.u_cbuf.u_data`` below ``pc_switch``.

CAM faults are written into the two copies of an entry (``copy_q`` of
``u_cam`` in a port's input or output queues), which ``faults.vlt`` makes
public to the harness. A buffer link or free-list entry is turned into the
entry of another cell by flipping the bits of the XOR of the two codewords,
which ``pc_fault_code`` (bound into every switch) computes with the design's
SECDED code. A packet that the input queues refuse after it has
crossed the pins whole (the port sends a NAK at or behind it) is taken back
from the reference model, so its replay counts as its arrival.

Unit testbenches
----------------

Most units have a testbench of their own in ``dv/tb``, run by the rows
``unit-*`` of the test list on two or more seeds. The notification bus got
one when the mutants reached it.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and checks
   * - ``unit-notify``, ``unit-notify-s2``
     - Eight request sources, each holding its owed events in order and its
       oldest on the bus until it is taken, in a cycle with ``valid`` and
       the registered ``ready`` both high. All eight requesting at once,
       single requests with idle gaps, random load at 20%, 40% and 70%, and
       a chip reset under traffic with requests in the first cycle after
       it. The model keeps the one-entry hold of each output: ``ready`` is
       low exactly while the hold is full, and one event is broadcast
       whenever a request is held or arrives. The winner is the first
       output after the last winner among the held and arriving requests
       (counting upwards and wrapping), so no output is passed over eight
       times, and its event is broadcast with its prefix, XON or XOFF and
       sender in the next cycle. The first winner after a reset is free and
       is read back from its broadcast.
   * - ``unit-fc`` test ``restart_on_credit``
     - One side's INIT reply is lost in a bring-up without resume, so the
       other side comes up on the CREDIT that follows while its old charge is
       not zero. The limit in that word must land on the restarted charge:
       after the bring-up the charge is zero and the transmit room equals the
       limit of the testbench's credit model.
   * - ``unit-link-s4``
     - The link testbench on seed 4, whose random error phase reaches the
       receiver's link-down or fence path in the header cycle of a packet,
       a branch that seeds 1 and 2 do not reach. Checked as the other seeds are.
   * - ``unit-outq-release-xoff``
     - An empty output SAQ for flow F's prefix gets its XON, and an XOFF for
       the same prefix follows one to six cycles later, one round per gap.
       After every round the prefix must have an entry, kept or allocated
       again, and at least one round must keep it without a free, because
       the XOFF wins against the release. Each round ends with an XON, after
       which the SAQ must be released. The testbench's own checks of frees
       and change flags run throughout.
   * - ``unit-outq-notify-together``
     - Link XOFFs for the prefixes of two flows arrive in consecutive
       cycles, and while the notification bus takes nothing both SAQs are
       filled past ``OUT_XOFF`` and then sent one more packet from a second
       input. In a second round four SAQs are allocated by XOFFs in four
       consecutive cycles. One of them enters internal Xoff and sends its
       XOFFs first, then the bus is held while the other three fill and the
       first drains to ``OUT_XON`` after its link XON, so six XOFFs and one
       XON are owed together. When the bus opens, every owed event must be
       taken within 200 cycles with the extended link prefix and the input
       of its grant, exactly once, and no other event may appear. The
       specification gives no bound for the bus, so 200 cycles is a
       generous limit for seven owed events.
   * - ``unit-link-start-in-header``
     - The header, payload and END of packet 3 are cut, so START 4 arrives
       while the receiver waits for a header. The receiver must report one
       ``FRAMING`` and no sequence event, show no trailer and count two
       discards. Packets 3 and 4 are then delivered once after one replay.
   * - ``unit-link-start-ahead``
     - Packet 3 is cut whole, so START 4 arrives ahead of E with no packet
       open and nothing owed. The receiver must report one ``SEQ_GAP`` and
       count one discard. Packets 3 and 4 are then delivered once after one
       replay.
   * - ``unit-link-start-dup-open``
     - The END of packet 3 is replaced by a START of sequence 2, as a replay
       after a lost END and a lost ACK would send it. The receiver must
       report one ``FRAMING`` and no ``SEQ_DUP``, close packet 3 bad, count
       one discard and send no ACK carrying 3. Packet 3 is then delivered
       once after one replay.
   * - ``unit-link-end-outside``
     - START, header and payload of packet 3 are cut, so its END arrives
       with no packet open. The receiver must report one ``FRAMING``, pass
       nothing on and count no discard. Packet 3 is then delivered once after
       one replay.
   * - ``unit-link-null-outside``
     - As ``unit-link-end-outside`` for a nullified packet 3, whose END_NULL
       arrives with no packet open. The receiver must report one
       ``FRAMING`` and send a NAK, which starts no replay because it carries
       the sender's next sequence. Two more packets are then sent under
       sequences 3 and 4 and delivered once.
   * - ``unit-link-end-in-header``
     - The header and payload of packet 3 are cut, so its END arrives while
       the receiver waits for a header. The receiver must report one
       ``FRAMING``, show no trailer and count the START as one discard.
       Packet 3 is then delivered once after one replay.
   * - ``unit-link-null-in-header``
     - As ``unit-link-end-in-header`` for a nullified packet 3, whose
       END_NULL arrives while the receiver waits for a header. The outcome
       is that of ``unit-link-null-outside`` with one discard for the START.

The seven receiver framing rows share one frame. Packets 0 to 2 pass first,
so E is 3 and no ACK or NAK is owed. In each case we check:

- the error events and the discards counted by the receiver,
- exactly one NAK, carrying 3, without the busy bit and at most 4 cycles
  after the word that caused it reached ``rx_data_i``,
- that the first ACK after the fault carries the E of a delivered packet,
- the headers and bad trailers shown to the input queues and the packets
  delivered, with none lost and no ACK timeout,
- and that eight more packets then pass with no error, NAK or replay.

``unit-link-null-outside`` and ``unit-link-null-in-header`` fail and are
listed as known issues. The receiver reports one ``FRAMING`` and sends the
NAK carrying 3 in time, and in the in-header case it counts the START as one
discard. The testbench then sends the next two packets as soon as the NAK
has left, so the NAK arrives at the sender about 24 cycles later, when it
has already sent packets 3 and 4. The sender replays both, and the receiver
skips them as duplicates. We see one replay, two ``SEQ_DUP`` events and two
more discards where the cases expect none. The same happens on any link
whose sender has traffic waiting, because the nullified packet leaves the
replay buffer at once.

Requirements and review cases
-----------------------------

The table names the test that covers each corner case and invariant of the
requirements, each reset alone in mid-traffic, and each case of the design
review. Unit tests are the rows ``unit-*`` of the test list, and a fabric
scenario is run by the row ``fabric-*`` of the same name.

.. list-table::
   :header-rows: 1
   :widths: 26 36 38

   * - Case
     - Test
     - Note
   * - Xoff arrives with the CAM full
     - ``unit-outq`` (CAM and overflow table full), ``xoff-cam-full``
     - At the output the overflow table is used, drained and filled. At the
       input an internal XOFF finds the CAM full and is refused.
   * - Longer prefix allocated while its packets sit in a shorter-prefix
       queue
     - ``unit-inq`` and ``unit-outq`` nested-marker tests, ``port.m`` (M6),
       ``nested-prefix`` on ``leaf4spine2``
     - At an input and at an output, with packets of the new prefix in the
       parent SAQ
   * - Release coincides with a matching packet or Xoff
     - ``unit-inq`` release-cycle tests (M5), ``release-race``
     - A grant and a link XOFF at an output, a header and an internal XOFF at
       an input
   * - Packet nullified after its header has left the switch
     - ``unit-link`` (packets marked bad after their START), ``linkerr``
       on ``leaf4spine2``, ``null-after-header`` on ``single`` and
       ``leaf4spine2``
     - The header had left before the damaged word arrived, and every switch
       on the path nullifies the packet once.
   * - XOFF round trip with three other owed words ahead of the XOFF
     - ``xoff-round-trip-queued``, ``unit-link``
     - The worst row of the table in Isolation queue bounds. The unit test
       times flow control and the transmitter alone, the fabric run the
       whole loop through a spine.
   * - Link XOFF meets the two-cycle release of an empty output SAQ
     - ``unit-outq-release-xoff``
     - Hits ``c_out_release_vs_xoff``, which no other row reached.
   * - Output Xoff ageing meets a refreshing XOFF
     - ``xoff-age``, self test
     - The XOFF decoded in the cycle of the third tick keeps the flag.
   * - Bad trailer known at an input head before the grant
     - ``unit-inq`` bad-trailer test, ``linkerr`` on ``single`` and
       ``leaf4spine2``
     - The unit test covers a trailer known before the request, while the
       request is in flight (then refused, then granted), after the grant,
       and with every record in use.
   * - Port reset under traffic with markers outstanding
     - ``port-reset``, ``port-reset-markers``
     - ``port-reset-markers`` reads the markers at the reset from the
       observation interface, at inputs and at the output.
   * - Exactly-once, in-order delivery per flow
     - Reference model in every fabric scenario
     -
   * - Cells conserved every cycle
     - Buffer checker assertions in ``unit-cbuf`` and in every fabric
       scenario
     -
   * - Cell link rewritten to another valid codeword
     - ``unit-cbuf-chain``, ``pointer-error``
     - The unit test aims the link at a cell of another packet, a free cell
       and a later cell of the same packet, each with the packet read and
       discarded, and checks that no cell outside the true chain is freed
       before the flush. The fabric run aims it at a cell of another packet.
   * - Upset in a chain tag
     - ``unit-cbuf-tag``
     - One flipped bit in the tag of a cell in use, on a data bit or a
       check bit, with the packet read and discarded, must give ``PTR_SBE``
       on RAM 3 and no flush. A flipped tag behind a rewritten link, and two
       flips in the tag of a good link, must still give ``AUDIT_LINK`` and
       no wrong free.
   * - Cell left owned with no packet
     - ``unit-cbuf-residency``
     - The free of one cell is suppressed in the testbench. With
       ``RESIDENCY`` at 1 the report must come after 4,096 cycles and within
       8,192 cycles and one sweep of the cell's pop.
   * - Free-list entry with a single error taken by the prefetch
     - ``unit-cbuf-sweep``
     - The buffer is idle after the prefetch, so the RAM output keeps the
       corrected entry. A second single error deeper in the list must still
       be reported within 4 x C cycles and written back, in eight rounds at
       different phases of the sweep.
   * - Discards of timed-out heads beside a read stream
     - ``unit-cbuf-discard``
     - Every read of 32 words waits behind one discard of eight cells, and
       the reader must still give one word per cycle. The figure for
       1-word reads is printed, not checked.
   * - No isolation queue beyond its bound
     - Queue checker assertions, ``unit-inq`` bound test, every fabric
       scenario
     -
   * - Chip reset alone in mid-traffic, access in the first cycle after
     - ``reset`` and ``random-init`` on ``single``
     - INIT on every port and an APB read of ``ID`` in that cycle. On
       ``leaf4spine2`` the first cycle carries a START and the APB read.
   * - Port reset alone in mid-traffic, access in the first cycle after
     - ``port-reset``
     - INIT on the port, a word on every other port and an APB read in that
       cycle.
   * - START before the header of the open packet
     - ``unit-link-start-in-header``
     -
   * - START ahead of E with no packet open and no NAK owed
     - ``unit-link-start-ahead``
     -
   * - Duplicate START inside an open packet
     - ``unit-link-start-dup-open``
     -
   * - END with no packet open
     - ``unit-link-end-outside``
     -
   * - END_NULL with no packet open
     - ``unit-link-null-outside``
     - Fails because the NAK reaches the sender after it has reused
       sequence 3, so it starts a replay that the case does not expect.
   * - END before the header of the open packet
     - ``unit-link-end-in-header``
     -
   * - END_NULL before the header of the open packet
     - ``unit-link-null-in-header``
     - Fails for the same reason as ``unit-link-null-outside``.
   * - Receiver of a fenced port
     - ``unit-link`` fence step, ``fence``
     - The fence is set during the payload of an accepted packet, which
       must end good and advance E. Every later packet is refused, NAKed
       with E without the busy bit and counted as a discard.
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
     - ``unit-outq`` (free entry that cannot be used goes to the overflow
       table)
     - The allowance is fixed, so the unit test makes the entry unusable
       through an owed XON instead.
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
     - ``unit-inq``, ``unit-alloc``, ``hol-timeout``, ``port.m``
       (``BUSY_HOLDS_DISCARD``)
     - Timeout, fence and bad trailer, each in both orders, at the unit
       level.
   * - C3 allocation in the commit cycle
     - ``unit-inq``
     -
   * - C4 null codewords after reset and rebuild
     - ``unit-cbuf``, ``random-init``
     -
   * - C5 CAM copies and the lost entry
     - ``unit-inq`` repair and lost-entry tests, ``cam-parity``, ``port.m``
       (``LOST_REFUSES_HEADERS``)
     -
   * - T1 output changes in two phases against grants
     - ``unit-outq`` test ``grant_release``, ``unit-alloc``, formal proof
       ``alloc``
     - Release, new SAQ and buffer flush at the output, with grants also in
       the ``cam_change`` cycle of a release, which must keep the entry.
       Fence and port reset are covered in ``unit-alloc``.
   * - T2 rooms lag only on returns
     - ``unit-link`` own-room test
     - Checked every cycle of that test against the model's limit and the
       ACKs seen. The transmitter checker asserts that no START follows
       another directly.
   * - T3 one spender of the free cells
     - ``unit-inq`` one-spender test
     - The testbench plays flow control with a 255-cell window and checks
       every cycle that the cells promised fit in the cells that are neither
       committed nor reserved.
   * - T4 events meeting a two-stage allocation
     - ``unit-inq`` allocation events test, ``port.m`` (M12, M13)
     -
   * - T5 the taker decides, level requests carry values
     - ``unit-link`` level-value test, ``unit-fc``, ``unit-outq`` test
       ``offer_hold`` and the hold assertion of the output queue checker
     - The link test checks the last ACK and credit limit after each
       burst, well before the ACK timeout or the refresh could hide a
       lost value.
   * - M1 to M6
     - As listed with their review rows
     - Each model counterexample is a unit test.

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
``--port P`` (the port of ``port-reset``, ``sram``, ``pointer-error`` and
the timeout scenarios), ``--iso off`` (isolation cleared in ``hotspot``) and
``--trace S:P``, which prints every control word other than IDLE that port P
of switch S sends and receives and the queue events that the model sees at
that port (entries, flags, grants, frees and departures). ``--reference
off`` runs only the link-error part of ``linkerr`` and ``--reference only``
only its error-free part, so that the two parts of a long run can go in
parallel and their goodputs be compared by hand.

Self test
---------

The self test needs no RTL. It checks the CRCs against their check values and
the reference words of the interface specification, feeds the model
hand-made arrivals and departures (in order, overtaken, duplicated, lost,
misrouted, changed, excused by a reset), and runs two endnodes back to back
through PHY channels. It also feeds the queue model monitor streams, one
clean and one that breaks a rule for each check of the queue model table.
Among them are a lost CAM entry at an input and at an output, an allocation
whose parent is released in the same cycle, a grant of a SAQ in Xoff, a grant
and a free of one output SAQ in one cycle, a buffer flush and a copy with a
bad trailer dropped at its input head. One puts an internal XOFF on the bus
in the cycle in which the last beat of an input SAQ's only packet leaves,
reported ahead of that beat as the monitor does, and the model must count
the release case there and not for an XOFF a cycle earlier. It fails on the
model that counted the case when the bus was reported. Three more cover the
output Xoff age and markers: a flag that ages out at a tick while a
refreshing XOFF is on the pins but not yet decoded (clean) or decoded in the
cycle of the tick (flagged), a flag still set past three refresh periods, and an output marker
still shown after its bound. The first of these fails when the age is taken
from the pins, as the model did before. Three streams hold the model to the
figures that replaced its settling windows: a packet held at a chip reset may
leave 16 cycles after it and not 17, a fenced drop is allowed in the cycle in
which the fence is seen to end and flagged in the next, and an output marker
whose last packet left before its tag was taken may clear as late as three
cycles after the entry shows and no later. Two more hold it to the XOFF
round-trip table: the XON of a released input SAQ may reach the pins five
cycles after the release shows and not six, and a commit four cycles after
its header is taken while one five cycles after is flagged. One holds it to
the decode figure: an output entry may show five cycles after its link XOFF
on the pins but not four, and not once an XON has been decoded after it. A broken stream must raise the
model's mismatch count, which every fabric run checks, the error-free
reference run of ``linkerr`` included.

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

The fabric lines of the test list were run with two jobs on the harness of
commit b4d50e9 and the RTL of 1e7c8b6 (unchanged since), on a machine shared
with other builds. Every line passed except ``fence``, a known issue.
``fence`` was run again on e43f4a6, which adds its NAK check, and passes on
5ce1bcc, where the fenced receiver keeps its framing and NAKs each refusal.
On the shared machine ``fabric-hotspot`` took 778 s and
``fabric-hotspot-noiso`` 1,052 s, past the 900 s of ``TEST_TIMEOUT``, so the
list was run with ``TEST_TIMEOUT=3000``.

.. list-table::
   :header-rows: 1
   :widths: 34 10 56

   * - Run
     - Result
     - Figures
   * - ``idle-latency``, single and leaf4spine2
     - pass
     - Header in to header out 18 cycles at worst at every switch on both
       topologies (limit 24)
   * - ``uniform``, single seed 1 and leaf4spine2 seed 2
     - pass
     - 2,000 and 3,000 packets delivered, register counters exact
   * - ``backpressure``, single
     - pass
     - The held endnode took no more than its window
   * - ``reset``, single seed 1 and leaf4spine2 seed 4, ``random-init``
     - pass
     - An APB read in the first cycle after reset, with an INIT on every
       port (single, answered with reply 1 six cycles later) or a START
       (leaf4spine2), nothing duplicated. The model checked the switch from
       the first cycle after the reset.
   * - ``apb``, single
     - pass
     - Register map, strobes, errors, counters and the interrupt
   * - ``linkerr``, single seed 1 and leaf4spine2 seed 4
     - pass
     - Goodput 98.7% (single, 5.886 against 5.965 payload words per cycle)
       and 98.1% (leaf4spine2, 11.390 against 11.607) of the error-free
       run with the same seed, packets and load
   * - ``port-reset``, single, port 5
     - pass
     - SAQs in use at the reset, all released after. INIT on the port, a
       word on each of the seven others and an APB read in the first cycle
       after the reset.
   * - ``hotspot``, leaf4spine2, seed 11
     - pass
     - Throughput to other destinations 98.0% of before (6.616 against
       6.750 words per cycle). Every SAQ free 38 cycles after the last
       hot-spot delivery, at the first sample after it. The last SAQ of the
       hot-spot tree was released 5 cycles before that delivery.
   * - ``sram``, single, port 2
     - pass
     - Single-bit flips in every row of the input data RAM corrected and
       counted, ``DATA_SBE`` captured, no loss
   * - ``hotspot --iso off``, leaf4spine2, seed 11
     - pass
     - Throughput to other destinations 83.6% of before (5.646 words per
       cycle), against 98.0% with isolation
   * - ``line-rate``, single
     - pass
     - Lowest output goodput 0.219 payload words per cycle for 1-word
       packets (target 0.219), 0.865 for 32 words (target 0.800), 0.768
       and 0.763 for 1 to 32 words in the two permutations (targets 0.739
       and 0.731). No IDLE word between packets or inside a whole packet on
       any output.
   * - ``one-queue``, single, port 3
     - pass
     - 51 packets freed in 102 cycles of the steady drain (0.500 per
       cycle), the limit 159 cells higher after the drain
   * - ``shared-route-drop``, single
     - pass
     - One output drop, both flows delivered in order
   * - ``saq-threshold``, single
     - pass
     - A SAQ at output 0 in all 64 rounds, every packet delivered, no model
       mismatch
   * - ``pointer-error``, single, port 2
     - pass
     - ``PTR_DBE`` captured 100 cycles after the flip, 58 packets dropped
       and counted in ``IN_DROPS``, one flush in ``FLUSHES``,
       ``PORT_CTRL.FENCE`` clear, headers committed again 296 cycles after
       the error (limit 320). The leaked free-list cell of port 4 was
       reported by the audit 404 cycles after the rewrite (bound 1,024). The
       cell link of cell 174 of port 2, rewritten to the first cell of
       another packet, was captured as ``AUDIT_LINK`` 268 cycles after the
       rewrite with no audit event of a wrong free before it, one flush, no
       fence, and the port committed again 427 cycles later. The model
       delivered 3,938 packets and wrote off 62, with no mismatch.
   * - ``hol-timeout``, single, port 5
     - pass
     - First ``HOL_TIMEOUT`` 2,256 cycles after the credit stopped, 72 heads
       discarded (65 at inputs, 7 at outputs) and counted, throughput to
       the other destinations 101.8% of before
   * - ``hol-timeout-xoff``, single, port 5
     - pass
     - ``HOL_TIMEOUT`` of an input SAQ head in Xoff captured, every packet
       for the other endnodes delivered, no model mismatch
   * - ``cam-parity``, single
     - pass
     - Input and output copies repaired and counted, both input copies
       reported as ``CAM_LOST`` once, 16 headers refused while the entry
       was lost, the entry freed 525 cycles after the flip and its packets
       delivered after their replay, no model mismatch
   * - ``xoff-cam-full``, single
     - pass
     - The 0/1 XOFF entered the overflow table with all four entries valid.
       No START to endnode 0 in 1,000 cycles of its hold, 27 in the 500
       cycles after its XON. With the overflow table full the ninth XOFF
       stopped every START for 600 cycles. Input 1 held four SAQs and
       reported ``ALLOC_REFUSED`` for the fifth XOFF.
   * - ``nested-prefix``, leaf4spine2
     - pass
     - Three input SAQs and one output SAQ allocated under a shorter-prefix
       SAQ that held packets of their prefix, all delivered in order, every
       SAQ released
   * - ``release-race``, single
     - pass
     - The output grant case came in round 22 of its sweep, the output XOFF
       case in round 1, the input header case in round 18 and the input
       XOFF case in round 8 of the aimed rounds, with a last packet of three
       words and endnode 2 queueing its packet 45 cycles after the XON. The
       XOFF reached the bus 20 cycles after endnode 2 queued its packet,
       and the input SAQ met the release conditions 65 cycles after the
       XON. The SAQ stayed in Xoff and was released after the next internal
       XON. Seed 2 also reaches it in round 8. The command of
       ``fabric-release-race`` was run on 2464173, whose RTL is that of
       b7e89b7.
   * - ``null-after-header``, single and leaf4spine2
     - pass
     - Header out of switch 0 15 cycles before the damaged word arrived
       (single), one END_NULL at each switch on the path, delivered once by
       the replay
   * - ``port-reset-markers``, single, port 5
     - pass
     - Three input markers and one output marker outstanding at the reset,
       every SAQ released after the drain, no model mismatch
   * - ``xoff-age``, single
     - pass
     - Link XOFF on the pins to the flag in 4 cycles. The flag stayed at the
       third tick in the rounds that decoded the refreshing XOFF 3, 2 and 1
       cycles before it and in the cycle of the tick, and cleared at the
       tick in the rounds that decoded it 1 to 5 cycles after. The clear
       took 193 cycles after the pins with ``REFRESH`` at 64.
   * - ``fence``, single, port 5
     - pass
     - Fence from cycle 2,377 to 2,783. 114 packets for or from port 5
       discarded, each drop judged with no settling window and counted in
       ``IN_DROPS`` or ``OUT_DROPS``. Endnode 5 started 8 packets during the
       fence and port 5 refused each with a NAK without the busy bit
       (8 NAKs, ``RX_DISCARDS`` 8). No model mismatch, and every packet was
       delivered or written off by a drop. Run on commit 5ce1bcc.
   * - ``xoff-round-trip``, leaf4spine2, seeds 1, 3, 4 and 5
     - pass
     - The SAQ for 0/1 at input 7 of switch 0, fed by spine 5 from six
       senders, sent its XOFF 10 cycles after the START of P0 in all 32
       rounds. The worst round trip was 36 cycles for seeds 1, 4 and 5 and
       37 for seed 3 (budget 52 at the 8-cycle PHY, 64 at 14 cycles), on
       ``make fabric`` of commit c28357c. The SAQ peaked at 26 cells and no
       busy NAK was sent. Seeds 1 and 2 without the leaf 0 traffic (commit
       20db2ad) gave 36. ``nested-prefix`` still passes on c28357c.
   * - ``xoff-round-trip-queued``, leaf4spine2, seed 1
     - pass
     - Input 4 of switch 0 held SAQs 0 to 2 for 0/1, 1/1 and 2/1 in link
       Xoff, and SAQ 3 for 3/1 was measured. In four of the six rounds (P0
       aimed 8 to 11 cycles before a tick) the XOFF of P0 went out behind
       the XOFFs of all three, 14 to 16 cycles after the START of P0, and
       the round trip was 38 or 39 cycles (budget 52 at the 8-cycle PHY).
       Behind two words it was 34 cycles, and with none ahead the XOFF went
       out after 10 cycles and the round trip was 34. The SAQ peaked at 25
       cells and no busy NAK was sent. The run took 348 s and 377 s on the
       shared machine.

The model's windows were replaced by the figures of the Queue model section
on 0a12b6f and 5bc46a3. On 5bc46a3 the self test passes (65 checks), and
these rows pass, three at a time on a shared machine: ``xoff-round-trip``
(317 s), ``xoff-round-trip-queued`` (377 s), ``hotspot`` (502 s),
``reset`` on both topologies, ``release-race``, ``port-reset``,
``port-reset-markers``, ``fence``, ``xoff-cam-full``, ``xoff-age``,
``hol-timeout-xoff``, ``cam-parity``, ``nested-prefix``, ``saq-threshold``,
``uniform`` on leaf4spine2 and ``linkerr`` on both topologies. The other
fabric rows of the test list pass on the same build as well, among them
``hotspot --iso off`` (413 s) and ``pointer-error``.

The old sweep of ``release-race`` still reached the input XOFF case, and the
model did not count it. In its 41st round (a last packet of four words,
endnode 2 queueing 45 cycles after the XON) the internal XOFF for 0/2 was on
the bus in the cycle in which the last beat of the SAQ's last packet left.
Rounds without that XOFF release the SAQ in exactly that cycle, and in this
round it stayed in Xoff until the next XON, as the specification asks. The
model counted the case when it took the bus from the monitor, which reports
the bus ahead of the transfers of the same cycle, so the SAQ still had a
packet crossing there, and it also asked for the conditions in the cycle
before. It now counts the case at the end of the cycle, and the rounds aim
the XOFF at the release.

The hot-spot release order comes from the model's release log, which the
``hotspot`` run prints. The hot-spot tree collapses while its backlog drains:
its last twelve SAQs were released between 867 and 5 cycles before the last
hot-spot delivery, the last one an input SAQ of switch 2 for turns 6, 1, 0
(endnode 10 to endnode 0 through spine 1), 32 cycles after it emptied and 98
after its XON went upstream. A run with ``--trace 2:2`` shows that release
two cycles after the END of a 32-word packet that the port had been
receiving since the SAQ emptied, while the other releases of the tree came
10 to 12 cycles after the last condition that the model sees. The model does
not time releases, so the cause of the 32 cycles was not traced further. The 38 cycles are therefore the time to the
next ``ISO_STATUS`` sample, which comes every 50 cycles and takes 24. The
uniform traffic allocates SAQs of its own after the hot spot (four in this
run, the first 632 cycles after the last delivery, each released within 550
cycles), and the check counts them too, as the requirement asks. A run in
which one of them is allocated before the tree has gone reports its release
instead.

The 200,000-packet ``linkerr`` run on leaf4spine2 (seed 4, ``make
linkerr-200k``, outside the test list) passes on b7e89b7. We ran its two parts
in parallel as separate processes (``--reference only`` and ``--reference
off``) on a machine whose load average was about 22 on 8 cores. Each part
got 39% of a core and used about 2,350 s of CPU time.

.. list-table::
   :header-rows: 1
   :widths: 24 22 30 10 14

   * - Part
     - Packets
     - Goodput (payload words per cycle)
     - Mismatches
     - Wall time
   * - Error free
     - 200,000 delivered, none lost
     - 11.641 (cycles 28,426 to 255,382)
     - 0
     - 6,006 s
   * - Link errors
     - 200,000 delivered, none lost, duplicated or reordered
     - 11.391 (cycles 29,047 to 261,025), 97.9% of error free
     - 0
     - 6,030 s

With link errors the PHYs damaged 1,998 words and dropped 6,711 control
words, the endnodes saw 778 replays and 204 END_NULL, and no assertion fired.

Earlier runs of the long target went as follows. A run started on 1e7c8b6
reported three output-marker mismatches in the first 20,000 cycles of its
error-free part (switch 4 output 2 in cycles 2,587 and 10,640, switch 5
output 4 in 19,508) before it was stopped. We traced the first with
``--trace 4:2``. The XOFF for 2/1 was on the receive pins in cycle 2,580,
the entry was allocated in 2,584 and shown in 2,585, the header of the last
normal-queue packet ahead of it left in 2,586, and the marker cleared in
2,588. The tag is taken in 2,586, so 2,587 is the first cycle that can start
with the dequeue count equal to it, and the clear in 2,588 follows the
specification. The model, which asked for 2,587, was wrong and now takes
the tag's cycle into account. The first 11,000 cycles of the same run are
clean with it, and so is ``fabric-linkerr-fabric``, which shares the seed and
fails on the old bound. A run of the link-error part alone on b4d50e9 was
stopped after 17 minutes without a mismatch to free its core for the test
list.

A run of 50,000 packets with the same seed on e43f4a6, its two parts in
parallel (``--reference only`` and ``--reference off``), passed both: no
model mismatch, no packet lost, duplicated or reordered, and 11.646 payload
words per cycle with link errors against 11.736 without (99.2%). The PHYs
damaged 556 words and dropped 1,943 control words, and the endnodes saw 209
replays and 49 END_NULL.

The earlier history of the long run: on an older RTL it passed both parts
with no mismatch, 200,000 packets delivered and 97.6% of the error-free
goodput. On 1e7c8b6 before this round its link-error part reported one
mismatch, an output Xoff flag that the switch had aged out at the third
refresh tick while an XOFF for the prefix was on the receive pins and not yet
decoded. The model then took the age from the pins, and now takes it from the
last XOFF decoded before the clear (``xoff-age`` drives that cycle on
purpose). The corrected model passes the whole run, as the table above shows.

Mutants
-------

The mutants are deliberate test bugs. Each row of ``dv/mutants/table.tsv``
is one line of a unit with one fault from a fixed list of operators: the old
text, the new text and the test that must catch it. ``dv/mutants/run.py``
applies every row to a copy of the tree, never to the design, builds the
copy (a copy that slang refuses counts as no build) and runs the row's test.
A build error or a run into the wall-clock limit never counts as a kill.

Draws
~~~~~

Rows are drawn with ``shuf`` by ``dv/mutants/draw.py``. ``--unit`` and
``--file`` aim a draw at one unit or one part of it, ``--seed`` sets the
random source and ``--kind`` draws lines of one kind only. Lines already in
the table are never drawn again, and each draw writes its command into the
header comment of the table, so that it can be repeated on the tree it was
drawn from.

- The first thirty rows (M00 to M42, with gaps) were drawn across the units
  before seeds were recorded. A row leaves the table only when its line is
  gone or it does not build. M27 stays, although it repeats the line and
  fault of M24, because that draw picked the line twice.
- Seeds 101 to 118 gave every unit five rows and every part at least one
  (M43 to M84).
- Seeds 119 to 132 brought every part of the transmitter, cell buffer,
  input queues and output queues to five rows (M85 to M137). Seed 133
  added a fifth row to the transmitter core and seed 134 three rows in
  ``pc_notify.sv`` itself, whose earlier rows were all in the arbiter it
  instantiates (M138 to M141). These 57 rows hold 26 control and 31 data
  lines. With the four rows restored below, the table holds 58 control and
  69 data rows.
- The rows of ``pc_notify`` run against ``unit-notify`` and those of
  ``pc_ras`` against ``unit-csr``, whose testbench holds the RAS block.
- The rows of ``pc_fc``, ``pc_lrx`` and ``pc_notify`` ran again with
  ``dv/mutants/run.py --rows`` after the XOFF acknowledge, the CRC-32 and
  the notification select changed, M43 to M56 on 53275ba and the receiver
  rows and M57 on 2d3deaa. Every one of them was killed except M47. M57
  runs against ``unit-outq``, because the bus now selects with the
  one-hot grant of its arbiter and leaves the index open.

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

Survivors
~~~~~~~~~

A row that survives its test gets a case that kills it, a tool proof that
it is equivalent, or a waiver with its reason in the table. At most two rows
are waived. An argument in words is not a disposition: a row whose test
column begins with "equivalent" has a config in ``dv/mutants/equivalence``,
named by the row id, and counts only when its proof passes.

- Killed by a new case: M124 (``pc_outq``) holds the pick arbiter in reset,
  which turns the round robin of the architecture into a fixed priority. The
  new ``unit-outq`` test ``pick_round_robin`` fills the normal queue and an
  isolation queue with four packets each while the transmitter has no room,
  and requires both queues among the first four packets sent. The mutant
  sends the four normal-queue packets first.
- Killed by a new case: M89 (``pc_cbuf`` free list) sets the correction
  flag on every sweep read and also whenever the RAM output holds an entry
  with a single error. The extra write-backs of clean entries are harmless.
  The hazard is a prefetch that takes an entry with a single error while
  the buffer is otherwise idle. The RAM output then keeps that entry, the
  flag is set again every cycle, and the flag holds off every sweep read, so
  the sweep stops until the next pop. ``unit-cbuf`` plants its free-list
  errors deeper in the list, where the sweep reads them first, so it never
  met this case. The new test ``unit-cbuf-sweep`` plants a single error in
  the entry of the next prefetch and takes one cell. It then plants a
  second single error eight entries deeper and requires its ``PTR_SBE``
  within 4 x C + 64 cycles and its write-back, the bound that Cell buffer
  checks in the specification gives for the sweep. It repeats this in eight
  rounds, each at another phase of the sweep.
- Killed by a new case: M10 (``pc_outq`` notification) clears the owed
  XOFF of a queue's current sender whenever any queue's event is picked, not
  only when that queue's own XOFF is picked. It survived ``unit-outq`` on
  b7e89b7, where no two isolation queues owed XOFFs at once. The new row
  ``unit-outq-notify-together`` has two and then three SAQs owe XOFFs to
  two inputs each, with an XON owed by a fourth, and requires each event on
  the bus exactly once. Against the mutant, three of the four XOFFs of the
  first round and five of the six of the second never appear.
- Proved equivalent with eqy: M65, M81, M84, M117, M137, M16 and M26, each
  a loop that runs one step past the last element and writes nothing there.
  M16 is proved on ``pc_inq_room``, which holds the grant counts since the
  input queues were split, and M26 (``pc_marker``) with the parameters of
  both the output and the input queues. M117 and M137 run SAT
  induction at depth 1 with a solver limit of 20 s per partition, and a
  partition that reaches the limit goes on to PDR.
- Proved equivalent by a sequential miter: M21, M47, M52, M61, M77, M107,
  M120, M125 and M139. These change a reset value or a default that no
  reader takes, which only a proof over time can show.
- Killed by a new case: M94 (``pc_cbuf`` queues) loses the next packet of
  a queue when it is enqueued in the cycle that fetches the last waiting
  packet, so that packet's header is fetched again later. ``unit-cbuf``
  never enqueued in that cycle. The new test ``unit-cbuf-refill`` holds
  three one-cell packets in a queue, dequeues one and enqueues a fourth
  zero to three cycles later, and compares every head with the model. It
  also requires at least one enqueue in the fetch cycle.
- Proved equivalent with eqy: M95 (``pc_cbuf`` queues) widens the cast of
  the cell number in the header error address. The header space code is
  zero, so the bits that replace it are zero too. Only ``hdr_err`` is
  compared, because the line assigns nothing else, and the RAMs are black
  boxes on both sides. The config refuses M94.
- Proved equivalent with eqy: M118 (``pc_inq_head``) starts the discard loop
  two steps past the last queue. Those steps read ``droppable`` out of
  range. The simulator reads that as zero, and an if on an unknown
  condition takes no branch, so the steps write nothing. The front end of
  the prover leaves such a read undefined and the prover would take either
  value, so the config ties undefined bits to zero on both sides. Note that
  synthesis may also take the undefined bit as either value. The config
  refuses M115.
- Killed by a new case: M142 (``pc_cbuf`` free list) breaks the lowest-bit
  search, so every ``AUDIT_LOST`` and ``AUDIT_AGE`` event carries cell 0.
  It survived because no test of ``unit-cbuf`` ever sees these events. The
  free list sends them a cycle after the fault, and the common cycle body
  of the testbench flushes in the fault cycle itself, which resets the event
  away. The specification flushes in the cycle after the fault. The new test
  ``unit-cbuf-lost`` plants a lost cell as the audit test does, runs idle
  cycles of its own, flushes in the cycle after the fault and requires
  ``AUDIT_LOST`` with the planted cell, in four rounds.
- Proved equivalent by a sequential miter: M91 (``pc_cbuf`` free list)
  marks held slot 2 at the start of a sweep only while ``held_count`` is 3,
  which the fetch rule never allows while pops come only with an offered
  cell. A first miter at 128 cells was still in PDR after 30 minutes, and
  at 8 cells PDR found why: with its inputs free the list can be popped
  while empty, and ``held_count`` wraps to 3. The config now puts the free
  list behind ``pc_cbuf_free_legal``, which grants it the two handshake
  rules that the cell buffer's checker asserts (a pop only while a cell is
  offered, a push only while the list has room). At 16 cells, with the RAM
  in flops, PDR proves it in 5 s and refuses M90 in 187 s. At 128 cells it
  did not finish within 10 minutes. The held-cell logic does not depend on
  the size.
- Killed by a new case: M130 (``pc_outq_iso``) runs the overflow hit and
  free-slot loop a ninth time. The two-state simulator takes the index
  modulo 8, so that pass repeats entry 0 and changes nothing, and no test
  built by it can kill the row. By the language rules the ninth pass reads
  unknown values, which make the overflow hit unknown. The new row
  ``unit-outq-ovf-4state`` runs the back-to-back overflow case
  (``ovf_back_to_back``) of the output-queue testbench in four-state
  simulation (``make sim4-outq``), where it takes under a second. The
  unmutated design passes it with 35 checks, and M130 fails 11 of them.
- Proved equivalent by a sequential miter: M97 (``pc_cbuf`` reader) resets
  ``link_landing`` to 1, so in the cycle after every reset cycle the link
  decoder sees the link RAM output and ``link_held`` loads it. Every output
  that follows the link there is taken only with a valid: the RAM read
  addresses with their read enables, ``free_cell`` with ``free_valid``, and
  the chain and link error events with their valid bit. The mask names bit
  34, the valid bit of an error event.

A config with a ``[miter]`` section is run by
``dv/mutants/equivalence/prove.py`` as follows:

- The unit named by ``top`` is read twice, unmutated and mutated, and the
  two copies are joined in a miter with shared inputs.
- Both copies power up in the same arbitrary state. The resets named by
  ``reset`` are asserted in the first cycle, and the outputs must agree in
  every cycle after it. Every other input is free in every cycle.
- A ``mask`` entry compares an output only while its qualifier holds. It is
  used only where every reader of the output takes it together with that
  qualifier.
- Where the fault needs the unit's neighbours, a small wrapper in the same
  folder puts in front of it the registers that the design has there, and
  nothing more.
- A flop of the mutated copy whose next state is built exactly as its
  twin's in the unmutated copy is merged into the twin before the proof, so
  the prover sees only the flops that the fault can reach. SymbiYosys PDR
  (``abc pdr``) proves the rest, which is an unbounded proof.
- PDR had not finished M47 in two runs of about 15 minutes each. The timer
  feeds the state machine, so only 21 of its 528 flop bits merge. Its config therefore
  states an invariant: the timers of the two copies may differ outside
  ``LINK_INIT``, and every other flop agrees in every cycle after the
  first. With these checks added the miter is inductive, and SymbiYosys
  k-induction (``smtbmc``, depth 2) proves it.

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
     - none, k-induction with an invariant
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
     - ``deq_hdr`` with ``deq_valid``, ``stream_rst`` with ``unit_rst``
     - M123
     - 359 s
   * - M139
     - ``pc_notify``
     - request registers of the eight output queues in front
     - M140
     - 28 s
   * - M97
     - ``pc_cbuf_read``
     - read addresses with their enables, ``free_cell`` with
       ``free_valid``, ``chain_err`` and ``link_err`` with their valid bit
     - M143
     - 633 s

The times are wall-clock times of ``prove.py`` on ae48bd7, on a machine
shared with other builds (load average 30 to 40 on 8 cores). The eqy
configs took 137 s (M16, 5 s on ``pc_inq_room`` alone), 58 s (M26), 79 s
(M65), 14 s (M81), 43 s (M84), 52 s (M117) and 10 s (M137).

Every config was shown able to fail. Run as ``prove.py ID --fault OTHER``,
it refuses the fault of a killed row of its own file (the column Refuses
above). Of the eqy configs, M16 refuses M22, M26 refuses M31, M65 refuses
M66, M81 refuses M54, M84 refuses M13, M117 refuses M115 and M137 refuses
M134. ``pc_marker.sv`` has no killed row, and the default of M31 does reach
the outputs of the marker unit.

As a cross-check, every row of the miter list, M16, M26, M31 and M116 ran
against its unit test (``unit-csr``, ``unit-inq``, ``unit-outq``,
``unit-notify``, ``unit-fc`` or ``unit-xbar``) with ``dv/mutants/run.py
--rows`` on this tree, and every one survived. For the proved rows this is
what the proof requires.

The runner sees the proofs: ``dv/mutants/run.py --rows`` over M16, M21,
M26, M47, M52, M61, M77, M107, M120, M125, M139, M31 and M116 counted 11
rows equivalent and 2 waived in 410 s with two jobs.

Two findings of the miters are worth noting:

- M52's written argument was that the beat of a cancelled grant always
  carries sop. The miter found a counterexample: when the port reset of the
  source rises in the cycle in which the first beat of its packet moves,
  the slot is cancelled in the next cycle, and the cancel beat carries eop
  and bad without sop. The proof rests on the bad
  flag instead. A packet whose trailer is bad ends with END_NULL, which
  carries no CRC-32. Whether the input queues can raise that timing in the
  whole switch was not checked.
- M125 is proved with ``stream_rst`` asserted along with ``unit_rst`` in
  the first cycle, as the output queue always does. With ``unit_rst`` alone
  the proof fails, because ``sel_valid`` is cleared by ``stream_rst`` only.

Waived, with the reason in the table:

- M31 (``pc_marker``) changes a default used only for a queue number that
  grants never carry. A proof would need the grant path of the output queue
  in front of the marker.
- M116 (``pc_inq_head``) holds ``quiet`` and ``candidate`` low in the cycle
  after a flush, so a buffer fault or a head discard that falls in that
  cycle is acted on one cycle later. This is not equivalent, and no check
  from the specification can see it, because the specification bounds
  neither to the cycle.

Restored rows
~~~~~~~~~~~~~

Five rows that had survived had left the table. M16, M21, M26 and M116 are
back with their ids and faults, on the lines that do their job today:

- M16 left in 46a7305 as "line gone", although its loop was still in
  ``pc_inq.sv``. Today the grant count update is split into a select of
  registered outcomes and the register loop, and the row is on the register
  loop, the loop that writes ``granted_cells``. That loop has since moved
  with the cell accounting into ``pc_inq_room.sv``.
- M21 left in 46a7305 as "line gone" while ``out_sop`` still had its reset
  in ``pc_outq.sv``, together with its eqy config. The word stream now sits
  in ``pc_outq_stream.sv``, and the row is on the reset of ``out_sop`` there
  (line 92).
- M26 left in 46a7305 as "line gone" while the marker loop was still in
  ``pc_outq_iso.sv``, together with its eqy config. The markers now sit in
  the shared ``pc_marker.sv``, and the row is on the loop that forms the
  reached tags and the unblock of each marker (line 193), which is the job
  of the old loop. The parent hold that the old loop formed as well has a
  loop of its own today.
- M116 was waived in 0c1ab15 and left in the merge 0f5afda, after 4a03c53
  wrote its line ``if (flush) eligible_before <= '0;`` as a block. The row
  is on the clear of ``eligible_before`` in that block (line 73).
- M32 stays out. 46a7305 replaced its eqy proof by a waiver, and 733bfd0
  made the release index a register that holds its value, so the default of
  the free index is gone. The row left in the merge 31c4955.

A merge had also put unit tests back into the test column of M47, M52, M77
and M84, and the rows got their dispositions back afterwards. M77 then kept
``unit-outq``, which it survives on this tree, and it is now proved.

Results
~~~~~~~

The mutant step of a CI run on commit 9232454 (``.ci/run`` on a clean clone,
pinned to six cores with ``taskset -c 2-7``, beside a two-core run on the
other two) ran all 127 rows in 901 s and ended with::

    mutants: 105 killed, 20 proved equivalent, 2 waived, 0 survived (127 rows)

The two waived rows are M31 and M116. The 20 proofs are M16, M21, M26, M47,
M52, M61, M65, M77, M81, M84, M91, M95, M97, M107, M117, M118, M120, M125,
M137 and M139. The run before it, on 3c7cfd5, counted M52 as failed,
because a change of the proof script had read the index in
``beat_out[0].valid`` as a bit of an output named ``beat_out``. 9232454
fixes that.

The earlier whole-table run below predates the dispositions of Survivors.
It ran with ``dv/mutants/run.py --jobs 3`` on commit c1e5623,
whose RTL and testbenches are those of ae48bd7, on a machine shared with
other builds (load average 12 to 38 on 8 cores). The tree had no test-step
results, so the runner first built the nine testbenches and ran the eleven
tests of the table unmutated, in 186 s. All of them passed and printed no
failure line. The whole run took 2,820 s and ended with::

   mutants: 102 killed, 5 proved equivalent, 1 waived, 15 survived (123 rows)

.. list-table::
   :header-rows: 1
   :widths: 12 10 10 10 10 30

   * - Unit
     - Killed
     - Proved equivalent
     - Waived
     - Survived
     - Rows not killed
   * - ``pc_lrx``
     - 10
     - 0
     - 0
     - 0
     -
   * - ``pc_ltx``
     - 10
     - 0
     - 0
     - 0
     -
   * - ``pc_fc``
     - 4
     - 0
     - 0
     - 1
     - M47 (no proof)
   * - ``pc_cbuf``
     - 15
     - 0
     - 0
     - 5
     - M91, M94, M95, M97, M142 (``unit-cbuf``)
   * - ``pc_inq``
     - 20
     - 1
     - 0
     - 2
     - M117 (proved), M107 (no proof), M118 (``unit-inq``)
   * - ``pc_outq``
     - 21
     - 1
     - 1
     - 4
     - M137 (proved), M31 (waived), M120 and M125 (no proof), M77 and
       M130 (``unit-outq``)
   * - ``pc_alloc``
     - 4
     - 1
     - 0
     - 0
     - M84 (proved)
   * - ``pc_xbar``
     - 4
     - 0
     - 0
     - 1
     - M52 (no proof)
   * - ``pc_notify``
     - 6
     - 1
     - 0
     - 1
     - M81 (proved), M139 (no proof)
   * - ``pc_ras``
     - 4
     - 0
     - 0
     - 1
     - M61 (no proof)
   * - ``pc_csr``
     - 4
     - 1
     - 0
     - 0
     - M65 (proved)
   * - Total
     - 102
     - 5
     - 1
     - 15
     -

Eight rows survived their test and seven are argued equivalent with no
config, so they now count as survived. Every row built, and no test ran
into the wall-clock limit. M95 leaves the C++ that Verilator generates for
the cell-buffer testbench unchanged, so no test of that testbench can kill
it.

The seven argued rows of this run (M47, M52, M61, M107, M120, M125 and
M139) have since been proved on the RTL of ae48bd7, and M77 as well, as
Survivors describes.

Cost of a row by testbench, from the same run. A row's CPU time covers
slang, Verilator, the compiles that missed the object cache and the test.
The machine was heavily loaded, so the times are high for an idle machine.
A full compile is a row whose line changed the model header.

.. list-table::
   :header-rows: 1
   :widths: 14 8 14 14 24

   * - Testbench
     - Rows
     - Mean wall time
     - Mean CPU time
     - Full compiles (CPU each)
   * - cbuf
     - 20
     - 76 s
     - 60 s
     - 4 (159 s)
   * - inq
     - 21
     - 103 s
     - 80 s
     - 10 (134 s)
   * - outq
     - 24
     - 76 s
     - 59 s
     - 2 (353 s)
   * - link
     - 20
     - 55 s
     - 41 s
     - 3 (107 s)
   * - csr
     - 8
     - 60 s
     - 45 s
     - 2 (123 s)
   * - alloc
     - 4
     - 46 s
     - 33 s
     - 0
   * - xbar
     - 4
     - 34 s
     - 25 s
     - 1 (39 s)
   * - fc
     - 4
     - 25 s
     - 18 s
     - 1 (39 s)
   * - notify
     - 5
     - 8 s
     - 6 s
     - 0

A row that compiles only its changed files costs 30 to 35 s of CPU in the
cbuf, inq, outq and link testbenches. Verilator alone takes 5 to 18 s of
it (link 5 s, inq 9 s, outq 14 s and cbuf 18 s, measured apart). The five
proofs took 334 s of wall time (176 s of CPU), M84 the longest at 76 s. The
whole table took 5,988 s of CPU. The 23 full compiles took 3,327 s of it, and the two in
the output-queue testbench (M128 and M130) took 353 s each, most of it in
the 7.5 MB file of its initial process at ``-O1``.

Runner
~~~~~~

``make mutants`` runs every row of the table, ``NPROC`` rows at once, and
is the mutant step of CI. Each row gets its own copy of the tree, in which
its line is replaced and which slang must accept. Then:

- a waived row ends there;
- a row whose test column begins with "equivalent" runs its config in
  ``dv/mutants/equivalence`` through ``prove.py``, timed like a test;
- any other row builds the testbench of its test and runs the test, which
  is stopped at the first line that reports a failed check.

Every testbench reports a failed check on a line that begins with ``FAIL``
or ``ERROR`` (``[cycle] FAIL`` in the input queue testbench), and the
simulator reports a failed assertion with ``%Error``. The test's output is
line-buffered, so the runner sees such a line when it is printed. Such a
stop counts as a kill only if the unmutated run of the same test printed no
such line. Otherwise the row counts as survived, and the testbench must be
fixed. The testbench's own cycle watchdog reports a failed check, so it
kills. The wall-clock limit of a test or proof is 900 s and that of a build
3,600 s.

Every test must pass on the unmutated tree. The runner takes the result of
the test step when its sources are the same (the tree digest that
``dv/run_tests.sh`` records), and builds and runs the others on an
unmutated copy before the rows. In CI the mutant step starts together with
the test step, after the build step has filled the object cache, and takes
its results when it ends (``--after`` with the process id of the test
step). A row whose test fails unmutated then survives.

The outcome of each row is printed when the row ends, with its wall and
CPU time and the number of files it compiled.

.. list-table::
   :header-rows: 1
   :widths: 40 20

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
   * - ``test fails unmutated``, ``test times out unmutated``,
       ``test does not build unmutated``, ``test not in the list``
     - survived
   * - ``equivalent without proof``, ``proof fails``, ``proof time-out``
     - survived
   * - ``stopped, test prints failures``
     - survived

The run ends with the rows counted as survived and one count line::

   mutants: N killed, N proved equivalent, N waived, N survived (N rows)

It exits non-zero unless no row survives and at most two rows are waived.

Every compiler call goes through an object cache in the runner, keyed on
its arguments, its source, the files that the source includes by quoted
name and the headers of the object folder. Verilator's grouping of .cpp
files is turned off for these builds, so a mutant compiles only the
generated files that its line changes and takes the rest from the build of
the test step. We checked on an earlier tree that a mutant built through
the cache is byte-identical to the same mutant built from scratch.
``--no-cache`` and ``--opt`` give the plain build, and ``--units`` and
``--rows`` choose rows. Rows start in order of an estimated cost per
testbench, the longest first.

A row whose line changes the set of model variables changes the model's
class header. Every generated file includes that header, so such a row
compiles its whole testbench again. In the run above the usual cause was
the numbering of the temporaries that Verilator's data-flow optimizer adds,
which runs across the whole model. The unit testbenches are therefore built
with ``-fno-dfg``, in the test step and in the mutant builds alike. With it,
M14, M38, M40, M104 and M109 (input queues) and M37 and M73 (cell buffer)
change two or three generated files and no header, while M91, a loop one
step longer, still changes the header. Random initial values are seeded per
variable name, so the option leaves them as they were, and the cell-buffer
test ran in 7.2 s of CPU against 7.8 s with the optimizer.

The output-queue testbench is compiled at ``-O0``. Its initial process,
with every task inlined, is one function in a 7.5 MB file, which took 28 s
of CPU at ``-O0`` and was stopped after 132 s at ``-O1`` on the loaded
machine. A full compile of that testbench (M128, M130) took 353 s of CPU
per row in the run above. Its tests run slower at ``-O0`` (``unit-outq``
in 12.0 s of CPU against 1.1 s), which costs a row less than a full
compile at ``-O1``. All 26 unit tests of the list pass with both changes.

``dv/mutants/run.py --check`` builds nothing. It confirms that every row
names a line holding its old text, prints the nearest line that holds it
(or "line gone") for every row that does not, and exits non-zero if any row
is off. It is run before ``make mutants``.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL over the
whole test list. It copies the tree, builds every testbench and the harness
with Verilator's line coverage and with the cover modules of
``dv/coverage``, runs every row of the test list but the self test, which
has no RTL, and merges the counts of all runs.

- We count a line as covered when any instance of its module executes it in
  any run. A branch is one arm of an ``if``, ``case`` or ``?:`` and is
  counted the same way. Verilator gives continuous assignments no line of
  their own, so they are not in the figures.
- The checkers in ``rtl/sva``, the testbenches and the RAM models are not
  counted.
- The target is 90% of the lines and 90% of the branches in every unit,
  after the exclusions below. Files split from a unit count with it, and
  the pieces that several units share (FIFO, arbiter, SECDED, RAM wrapper,
  markers, event pick, the top) form one more row, ``common``. The run
  fails when any row is under the target, when a cover point is never hit,
  and when a row of the test list that must pass fails. A row listed as a
  known issue may fail, and its counts are still merged.
- ``build/coverage/missed.txt`` lists every line and branch that no run
  reached, and ``build/coverage/data`` keeps the log of every run.
- The report lists, for every cover point, its hits and the rows that hit
  it.

The coverage build takes the C++ options of the plain build: one ``make -j``
over the harness and every testbench, ``-O1`` for the hot files
(``SIM_OPT``), ``-O0`` for the set-up files (``SIM_OPT_SLOW``), and ``-O0``
for the whole cell-buffer testbench. The counters are plain increments in
the generated code, so the optimization level does not change them. The
harness and the cell-buffer testbench start first, because they take
longest. Every compile goes through the object cache, which is kept in
``build/coverage/objects`` between runs, so a later run compiles only the
C++ that changed. The runs start with the two hot-spot rows and the other
``leaf4spine2`` rows, ``NPROC`` at a time, each stopped after
``COVERAGE_TIMEOUT`` seconds (an hour by default).

Before the build, Verilator lints the switch with the cover modules and
fails on an implicit net. A cover module that names a signal its unit no
longer has would otherwise get a net that is always zero, and the coverage
build, which runs without lint warnings, would not say so. Two input cover
points had lost their signals in this way when the allocation became two
stages.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.tsv`` has one row per excluded range: the file,
the first line, the number of lines, the text of the first line and the
reason. The report stops when the first line no longer reads as recorded,
so a row cannot slide onto other code after an edit. We exclude only:

- a default arm or a guard that no input can reach, such as the default of a
  case over every value of its state type,
- a line that exists only for an assertion,
- a tie-off.

Cover points
~~~~~~~~~~~~

The cover points are the events of the corner cases and review cases
above. Each is a ``cover property`` in a module of ``dv/coverage`` that is
bound into the unit in coverage builds only, and the report lists the hits
of each.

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
     - Input SAQ allocated under a shorter-prefix SAQ that is not empty
       (the RTL cannot tell which of its packets match the new prefix)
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
     - Input SAQ kept by a matching header in the cycle it would be
       released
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

Verilator 5.052 miscounts functions that return from inside an ``if`` or a
``case``: the arms after the return show as never run although the calls
are made, as in ``severity`` of ``pc_cbuf`` and ``is_kind`` of ``pc_ras``.
We keep those lines in the figures.

Coverage results
~~~~~~~~~~~~~~~~

``make coverage NPROC=3`` ran to its end on commit b7e89b7. The machine was
shared with other builds, and its load average was mostly between 18 and
33 on 8 cores. The build took 4,344 s and the runs 2,465 s, so the target took
6,912 s (1 h 55 min) of wall time. The longest compiles were the two largest
files of the cell-buffer testbench at ``-O0`` (83 and 87 MB, about 26 and
33 minutes, one after the other) and the largest file of the output-queue
testbench (6.8 MB at ``-O1``, 8 to 15 minutes). The 198 files of the
harness finished at about the same time as the cell-buffer testbench. Both
took the options of the plain build, and no step needed a change.

Every row of the test list passed but two:

- ``fabric-release-race`` failed on its input XOFF case, as in the plain
  build, where it is listed as a known issue. Its counts are merged.
- ``fabric-hotspot-noiso`` was stopped by the run limit, then 30 minutes,
  after its throughput check had passed (81.8% of before) and before it
  ended, so it wrote no counts. ``fabric-hotspot`` took 1,617 s in the same
  run. We raised the limit to an hour (``COVERAGE_TIMEOUT``).

The target therefore failed on the time-out alone. We then ran
``fabric-hotspot-noiso`` by itself on the same coverage build, with the row's
own command and an hour's limit. It passed in 902 s at a load average of 10
to 13. ``dv/coverage/report.py`` over the data of every row, that run
included, passes with the figures below, which are the same as without it.
They count the four exclusions out. Every unit is at 90% or more of its
lines and branches, and all 35 cover points are hit.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Unit
     - Lines
     - Branches
   * - pc_alloc
     - 177 of 177 (100.0%)
     - 34 of 34 (100.0%)
   * - pc_cam
     - 56 of 56 (100.0%)
     - 22 of 22 (100.0%)
   * - pc_cbuf
     - 548 of 555 (98.7%)
     - 237 of 240 (98.8%)
   * - common
     - 167 of 172 (97.1%)
     - 73 of 78 (93.6%)
   * - pc_csr
     - 234 of 234 (100.0%)
     - 46 of 46 (100.0%)
   * - pc_fc
     - 249 of 249 (100.0%)
     - 87 of 88 (98.9%)
   * - pc_inq
     - 610 of 610 (100.0%)
     - 223 of 224 (99.6%)
   * - pc_lrx
     - 213 of 223 (95.5%)
     - 47 of 52 (90.4%)
   * - pc_ltx
     - 248 of 249 (99.6%)
     - 123 of 128 (96.1%)
   * - pc_notify
     - 34 of 34 (100.0%)
     - 14 of 14 (100.0%)
   * - pc_outq
     - 618 of 644 (96.0%)
     - 250 of 266 (94.0%)
   * - pc_ras
     - 57 of 63 (90.5%)
     - 22 of 22 (100.0%)
   * - pc_xbar
     - 125 of 125 (100.0%)
     - 46 of 46 (100.0%)
   * - Total
     - 3336 of 3391 (98.4%)
     - 1224 of 1260 (97.1%)

No test case or exclusion was added for this run, because no unit was under
the target and no cover point was missed.

Release cover points
^^^^^^^^^^^^^^^^^^^^

``fabric-release-race`` hits both output release points once, as its queue
model counts say: ``c_out_release_vs_grant`` in the grant sweep and
``c_out_release_vs_xoff`` in the first XOFF round. The grant point is also
hit by ``fabric-saq-threshold`` and the unit rows ``unit-outq`` and
``unit-outq-s2``. The XOFF point is also hit by ``fabric-hotspot``,
``fabric-linkerr-fabric``, ``fabric-nested-prefix``, ``fabric-xoff-age`` and
``unit-outq-release-xoff``.

The same run also hits ``c_in_release_vs_xoff`` once, although its model
counts no input XOFF case and the row fails on that check. The cover point
takes any cycle in which an internal XOFF names an entry that is valid,
empty, unblocked, in Xon and owes no XON or XOFF, while the model counts the
XOFF only in the first cycle in which the SAQ meets the release conditions
as the model sees them. Which of the two
matches the case of the requirements has not been traced.

What is not reached
^^^^^^^^^^^^^^^^^^^

- ``pc_lrx`` keeps the five branches and the lines of an END in the idle
  state that the unit rows left. The fabric ``linkerr`` rows, which drop
  one control word in 1,000, add none of them, so the unit is one branch
  over the target. The branches come from these cases:

  - a START while the previous packet is still in its header cycle,
  - a START ahead of the expected sequence with no NAK pending, which needs
    every word of a packet lost,
  - a duplicate START that also closes an open packet,
  - an END or END_NULL with no packet open, or straight after a START.

- ``pc_outq`` misses most of the sinking path of its output stream
  (the rows of a packet dropped by the head-of-queue timeout, which are read
  and thrown away, and a fault flush while sinking), 14 lines
  and 8 branches of ``pc_outq_stream``, and 8 lines of ``pc_outq_purge``.
- ``common`` misses most of ``pc_ram_flip``, the fault-injection function
  of the RAM wrapper.
- ``pc_ras`` misses the arms of ``is_kind`` after its first return, which
  are the Verilator miscount above.
