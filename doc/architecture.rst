Architecture
============

Palmchat-SW is an eight-port switch with buffers at both ends of the
crossbar. Each port has a link receiver (``pc_lrx``), a link transmitter
(``pc_ltx``), flow control (``pc_fc``), input queues (``pc_inq``) and output
queues (``pc_outq``), and each queue unit has its own cell buffer
(``pc_cbuf``). The allocator (``pc_alloc``), the crossbar (``pc_xbar``), the
notification bus (``pc_notify``), the RAS block (``pc_ras``) and the register
block (``pc_csr``) are shared. There is one clock and one synchronous reset,
and a soft reset per port. The crossbar moves 128 bits per cycle per port,
twice the link rate.

::

   rx p --> pc_lrx --> pc_inq ---(heads)---> pc_alloc <---(CAM, room)--- pc_outq --> pc_ltx --> tx p
               |          | pc_cbuf 8 KiB       | grants                  | pc_cbuf 4 KiB  ^
               |          +------ 128 b ----> pc_xbar ------ 128 b -------+                |
               |                                                                          |
               +-- ACK/NAK, CREDIT, CHARGE, INIT --> pc_fc <-- Xoff requests, free cells   |
               +-- XOFF/XON ------------------------------------> pc_outq                 |
                                                      pc_fc --- words to send -------------+
               pc_outq --> pc_notify --> every pc_inq (internal XOFF/XON)
               pc_csr (APB4, irq) <--> pc_ras <-- error events of every unit

The behaviour seen at the pins is specified in the interface specification.
These notes describe how the units share the work.

Units and pipelines
-------------------

``pc_lrx``
  Three stages from the header word to ``hdr_valid``. Stage 1 registers the
  word, stage 2 checks the CRC-16 and decodes the type, and stage 3 runs the
  receive state machine (sequence, framing, discard), shifts the route and
  writes the new CRC-16. The CRC-32 runs over payload words as they pass and
  is compared at END. Control words other than IDLE, START, END and END_NULL
  are passed on once, with a good CRC.

``pc_ltx``
  One output word per cycle, chosen in the order NAK, ACK, flow-control
  words, packet words. The START, END, END_NULL and CHARGE words are built
  here from ``tx_charge`` and the sequence counters, with the CRC-16 in the last stage before the output flop. Header and
  payload words are written to the replay buffer as they are sent. On a NAK
  or an ACK timeout the replay pointer goes back to the oldest
  unacknowledged packet after the current packet ends. The transmitter keeps
  the 16-cycle gaps for ACK, NAK and credit limits, the ACK timer and the
  count of replays without progress.

``pc_fc``
  The link state machine (down, INIT exchange, up) and the four credit
  counters: the charge and the limit of the transmit side, and the received
  count and the advertised limit of the receive side. It queues up to four
  XOFF and XON requests from ``pc_inq`` and sends CREDIT and INIT through
  ``pc_ltx``.

``pc_inq``
  The lookup cycle reads the CAM, picks the queue, checks the bound and the
  buffer room, and commits the packet. The response to ``pc_lrx`` is
  registered in the next cycle. The allocation unit serves one request per
  cycle (internal XOFF, then detection) in two stages. The first picks the
  request and compares it with the CAM, and the second, from registers,
  corrects for the CAM writes of the first cycle, chooses the free entry and
  writes the entry, the marker and the reserve. Markers and release are evaluated
  every cycle against the registered state. The marker table is the shared
  ``pc_marker`` unit, which the output queues use as well. Granted packets
  join a transfer queue of up to four and are read out to the crossbar in
  grant order, one 128-bit row per cycle.

``pc_outq``
  Beats from the crossbar are written one row per cycle, with a bypass to
  the read side for cut-through. The output CAM, the overflow table, the
  markers and the owed internal notifications live here. Head select takes
  two cycles. It picks one of the five queues round robin among those whose
  head is not held and fits the transmitter's room, and it checks the Xoff
  hold on the header word until the transmitter takes it.

  The markers are a second instance of ``pc_marker``. Its counts are kept in
  grant order, and a cancelled grant is taken out of them, with the tags that
  counted it. We find a new entry's parent from the CAM registers in the
  cycle after the allocation, which keeps the Xoff decode and the
  exact-prefix test off the parent search, and take its tag in the cycle
  after that. The allocator makes no grant into the port in those two
  cycles. Unlike the input side, a tag that the parent
  count has met is not remembered while the parent is still blocked.

``pc_alloc``
  Three stages, with the grant registered. Stage 1 picks one eligible queue
  per input, round robin over its twelve queues, and registers only the
  queue number. Stage 2 reads that queue's head as it is shown in this
  cycle. Every output matches the routes of all eight inputs against its own
  CAM, and picks one input, round robin, among the requests that fit the
  output queue's allowance against the exact count. The decision is
  registered, and stage 3 gives it to the input, the crossbar and the output
  in the same cycle.

  A queue may be picked again in the cycle its grant is shown, for the head
  that follows, so one queue can be granted every second cycle. Each input
  has one pick in stage 2 at a time. The counts hold the grants shown, and
  stage 2 adds the held grant to them from registers. A pick refused for
  room is parked until that output's room changes.

  Stage 3 withdraws the held grant when either port was blocked, or the
  output was not ready or showed a CAM change, in the cycle before. It reads
  only flops, so no input of the cycle reaches a grant output. The output
  queues apply a port reset a cycle after the register block shows it, and
  an output release a cycle after ``cam_change``, so a grant decided on the
  state of the cycle before never lands in either.

``pc_xbar``
  A registered 8 x 8 crossbar of 128-bit beats. Each output has a FIFO of
  four granted sources, and an input sees ``ready`` only while its
  destination output is connected to it.

``pc_notify``
  A round-robin arbiter over the eight outputs that broadcasts one internal
  XOFF or XON per cycle to every input, registered.

``pc_cbuf``
  One parameterized buffer for both sides: 32-byte cells on linked lists,
  a free list, descriptors indexed by the first cell of a packet, SECDED on
  data, descriptors and pointers, and a background audit in idle read slots.
  Cells are conserved every cycle: free cells, queued cells and cells in
  flight add up to the buffer size. A tag per cell lets the reader check
  every link it follows, and the audit reports a cell owned past the
  residency limit.

``pc_ras`` and ``pc_csr``
  First-error capture, error counts and fencing, and the APB4 register block
  with the interrupt.

Unit boundaries
---------------

The units talk through SystemVerilog interfaces with modports. The widths and
encodings are in ``pc_pkg``. These are the rules that each side may rely on.

Reset. Every per-port unit treats ``!rst_n`` or its port's soft reset as its
synchronous reset. The shared units treat a port in soft reset as absent and
make no new grant to or from it. Control state is reset and datapath
registers are not.

Receive path (``pc_rxpkt_if``, ``pc_lrx`` to ``pc_inq``):

- ``hdr_valid`` pulses once per packet that passed the header CRC, the
  sequence check and framing. It carries the stored header (route shifted,
  CRC-16 rewritten), the received route and the output port.
- ``pc_inq`` answers exactly one cycle later on ``hdr_resp_valid`` with
  ``hdr_accept``. A refused packet gets no more data or end from
  ``pc_lrx``, which discards the rest and owes a NAK. A data beat in the
  response cycle of a refused packet is ignored.
- Then come exactly ``length`` data beats, one per cycle at most, and one
  ``end_valid`` with ``end_bad`` and ``end_crc``, never in the cycle of a
  data beat. An aborted packet ends early with ``end_bad``, and ``pc_inq``
  still passes on ``length`` words with the packet marked bad.
- The next header never comes before ``end_valid`` of the previous packet.
- There is no backpressure. ``pc_inq`` refuses a header only when the
  buffer cannot hold it, the port is fenced, a CAM entry has a parity fault,
  or the isolation queue bound says so.

Link events (``pc_linkctl_if``, from ``pc_lrx``):

- ``cw_valid`` pulses once per good ACK, NAK, CREDIT, XOFF, XON, INIT or
  CHARGE, with its type and body. ``pc_ltx`` takes ACK and NAK, ``pc_fc``
  takes CREDIT, the ACK credit field, INIT and CHARGE, and ``pc_outq`` takes
  XOFF and XON.
- ``start_valid`` pulses with ``hdr_valid`` and carries the charge from the
  START and the packet's cells. ``pc_fc`` sets the received count from them.
- ``ack_seq`` is the next expected sequence. ``ack_req`` and ``nak_req`` are
  levels that say a word is owed (NAK first). ``pc_ltx`` pulses ``ack_sent``
  or ``nak_sent`` from a flop in the cycle after the word was chosen, with
  the sequence (``sent_seq``) and busy bit (``sent_busy``) it carried.
  ``pc_lrx`` drops an ACK request only if that sequence is still E, and a NAK
  request if the busy bit is still the one owed and no new NAK reason came
  in the report cycle, so a change made while the report was on its way is
  not lost. A NAK reported with an older E leaves the ACK of the new E owed.
  The busy flag of a NAK goes with ``nak_req``.

Link state and credits (``pc_fclink_if``, ``pc_fc`` with ``pc_ltx`` and
``pc_lrx``):

- ``link_up`` is high once the INIT exchange is done. ``seq_restart`` pulses
  when the link comes up without resume, and ``resume`` when it comes up with
  resume.
- ``tx_room`` is the limit minus ``tx_charge``, clamped at 0. ``pc_ltx``
  pulses ``charge_valid`` with ``charge_cells`` from a flop while the START
  is on ``tx_data_o``, and ``tx_room`` reflects it in the next cycle, two
  cycles after the START was chosen. ``pc_ltx`` therefore never chooses a
  START in the cycle after another. START and CHARGE carry ``tx_charge`` as
  sampled in the cycle they are chosen. A received limit is registered in
  ``pc_fc`` before it reaches the room.
- ``pc_fc`` offers CREDIT, XOFF, XON and INIT words with ``cw_req``. The
  word is taken in a cycle in which ``cw_req`` and ``cw_ready`` are both high,
  and ``cw_ready`` is a flop of ``pc_ltx`` that says its two-word skid
  buffer has room. The body is taken as it stands in that cycle.
- ``retrain_req`` from ``pc_ltx`` makes ``pc_fc`` raise ``phy_retrain_o``
  until the PHY link falls. ``pc_fc`` registers ``phy_link_up_i`` before
  any use.

Buffer state (``pc_bufstat_if``, ``pc_inq`` to ``pc_fc``):

- ``avail_cells`` counts input cells that are in the buffer's free list, are
  not committed to a packet and are not reserved for a SAQ. A cell read out
  or passed over in a discard counts as free, also in its SAQ's count and
  reserve, from the cycle in which the buffer returns it to the free list. A packet counts as committed from
  the cycle after its lookup, and ``pc_fc`` moves the received count in that
  same cycle, so that the two are always sampled together. While an
  allocation is in its write cycle the figure is 40 cells lower, and the
  allocation checks its reserve against what ``pc_fc`` may have promised from
  the figures of the two cycles before, so the input decides both spenders of
  its free cells in one place.
- ``xoff_req`` asks ``pc_fc`` to send XOFF or XON with a prefix, and
  ``xoff_ack`` says it was taken.

Queue heads and grants (``pc_req_if``, ``pc_inq`` with ``pc_alloc``):

- Queues 0 to 7 are the DQs and 8 to 11 the SAQs. For each queue
  ``pc_inq`` shows whether a head is present, its output, its route after
  this switch's turn, its length, and whether it is eligible.
- A grant is also the dequeue. The queue's counts drop in the grant cycle
  and the next head shows from the next cycle. Granted packets go to the
  crossbar strictly in grant order, and ``xfer_done`` pulses when the last
  beat of one has been taken.
- ``pc_alloc`` never picks a queue again while a pick of its head is
  unresolved, and keeps at most four granted packets per input.

Crossbar (``pc_conn_if`` and ``pc_beat_if``):

- A grant goes to the input, the crossbar and the output in the same cycle,
  at most one per input and one per output.
- A packet is a header beat (``sop``), then its payload rows in order, the
  last with ``eop``, ``bad`` and ``crc``. A row is sent when it is complete
  or holds the last word, so cut-through works at row granularity, and gaps
  are allowed.
- The output side has no ``ready`` and ``pc_outq`` takes a beat every cycle.
  Outputs receive packets one at a time in grant order. A grant cancelled by
  a port reset reaches the output as a single beat with ``sop``, ``eop`` and
  ``bad``, which the output counts as a packet that entered and left its
  queue.

Output queues and the allocator (``pc_room_if``):

- ``pc_outq`` shows its CAM (entry k is output queue k + 1) from flops and
  raises ``cam_change`` in the cycle at whose end a release frees an entry,
  in every cycle that takes a link XOFF, and in the first cycle that a new
  entry is visible. ``pc_alloc`` reads the flag a cycle later, then cancels
  its lookups in flight and grants nothing from them.
- ``pc_alloc`` counts the cells granted into each output queue and not yet
  freed, and ``pc_outq`` gives them back with ``free_valid``. A sent packet's
  cells go back together after its last word. A discarded packet's cells go
  back one at a time, as the cell buffer counts each of them free and names
  its queue (``release_valid``, ``release_q``). The output names that queue
  with the read start of a discard (``rd_q``), and a read that is sent names
  no queue.

Output queues to the transmitter (``pc_txpkt_if``):

- ``pc_ltx`` offers the credit room and the free replay words, both from
  flops. They leave out every header that ``pc_ltx`` has taken and not yet
  charged or written to the replay buffer, a replayed header waiting for
  its START, and every START whose charge ``tx_room`` does not show yet, so
  ``pc_outq`` only needs to count its own packets up to the cycle their
  header is taken. ``pc_outq`` starts a
  packet only if it fits both.
- ``ready`` is a flop of ``pc_ltx``: its two-word skid buffer has room. A
  word is taken in every cycle with ``valid`` and ``ready``, and ``pc_ltx``
  sends START once the header is at the head of the skid buffer. The header
  word comes first with ``sop`` and the packet's cells, then exactly
  ``length`` payload words, the last with ``eop``, ``bad`` and ``crc``.
  ``pc_outq`` applies an Xoff hold before a header enters its output
  register and never withdraws a word it has offered. Payload words may
  come late, and ``pc_ltx`` then sends IDLE inside the packet.
- A packet that is known bad before its header is taken is dropped by
  ``pc_outq``.

Internal notification (``pc_notify_if``):

- An output raises ``valid`` with the extended prefix, XON or XOFF and the
  sender. ``ready`` is a flop of ``pc_notify`` and a request is taken in a
  cycle with both high. ``pc_notify`` picks one request per cycle, among
  the held ones and those arriving, and broadcasts the event for one cycle
  in the next. A request that loses waits in a one-entry hold of its
  output, and ``ready`` stays low while the hold is full.

Errors and statistics (``pc_err_if``, ``pc_stat_if``): each unit instance
reports at most one error event per cycle (the more severe one if two meet)
and pulses its traffic events for the register block to count.

Latency
-------

The idle latency from the header word on ``rx_data_i`` to the header word on
``tx_data_o`` is at most 24 cycles.

===================================== ======
Unit and step                         Cycles
===================================== ======
``pc_lrx`` decode and CRC-16          3
``pc_inq`` lookup and enqueue         2
``pc_alloc`` pipeline                 3
Input RAM read                        2
``pc_xbar``, grant register and beat  2
Output write, bypass to the read side 2
``pc_outq`` head select               2
Output RAM read                       2
``pc_ltx`` skid, START, then header   3
Margin                                3
Total                                 24
===================================== ======

RAMs
----

Every RAM sits behind a ``pc_ram_*`` wrapper. Arrays above 4,096 bits map
onto the SG13G2 two-port SRAM macros, and smaller ones stay in flops. The
macros have no read-write conflict handling, so the callers never read and
write one address in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 18 14 46

   * - Array
     - Words x bits
     - Per port
     - Use and mapping
   * - Input data
     - 512 x 144
     - 1
     - Two SECDED (72,64) words a row. The link writes a row every two
       cycles, the crossbar reads a row per cycle. Four 512 x 32 and one
       512 x 16 macros.
   * - Input descriptors
     - 256 x 113
     - 1
     - Header (72 bits) at commit, trailer (CRC-32, bad, poison, 41 bits) at
       END, with bit-masked writes. Macros.
   * - Output data
     - 256 x 144
     - 1
     - The crossbar writes a row per cycle, the transmitter reads a row every
       two cycles. Four 256 x 32 and one 256 x 16 macros.
   * - Output descriptors
     - 128 x 113
     - 1
     - As at the input, on 256-deep macros.
   * - Replay
     - 128 x 72
     - 1
     - One word per cycle, written when sent, read when replayed. Macros.
   * - Next-cell pointers and free list
     - 256 x 13 and 128 x 12
     - 1 each
     - Flops, SECDED per entry, one link and one unlink per cycle.
   * - Chain tags
     - 256 x 13 and 128 x 12
     - 1 each
     - Flops, SECDED per entry. Written at every pop with the cell that
       links to the new cell, read when the reader follows a link.

Protocol models
---------------

Two Murphi models were checked with rumur (v2025.02.02) before the link and
queue RTL. ``make model`` runs both through ``dv/model/run.sh``. Each model
checks its safety properties as assertions and invariants, and checks
progress as a rumur liveness property: from every reachable state, a state
in which every packet has been delivered can still be reached. That also
rules out deadlock. Each model carries constants that turn off one design
rule at a time, and each of those runs finds the case that the rule fixes.
``make model`` also runs every ``port.m`` variant and fails if one of them
passes, times out or stops on a modelling error.

``link.m`` models one sender and one receiver joined by two FIFO channels of
two words each, with START, header, END, END_NULL, CHARGE, ACK, NAK and
CREDIT words. Four packets of one cell each cross a 4-value sequence space
that starts at 2, with a replay buffer of two packets, so sequence numbers
wrap and a duplicate can lie two behind. The receiver
has two cells and a credit window of two. The faults are at most two lost or
corrupted words in any position of either channel, one nullified packet,
one refusal for the isolation queue bound, and one retrain with resume. It
checks exactly-once in-order delivery, that the promised cells always fit the
free cells, that the sender's charge stays within the limit, that no ACK,
NAK, CREDIT or count moves backwards, and progress.

``port.m`` models the input side of one port with one rule per clock cycle.
A header takes two cycles through the lookup. Stage 1 registers the match of
every CAM entry, and stage 2 selects the longest match, checks queue room and
the SAQ bound, and commits the packet or refuses it. The model has these
bypasses, which the specification gives for this pipeline, and no others:

- stage 2 recomputes the match of an entry allocated in the stage-1 cycle,
- a marker allocated in the commit cycle counts that cycle's commit to its
  parent, both in its tag and in its empty test,
- an entry that the header in either stage matches is not released.

Around the lookup it keeps allocation on detection and on internal XOFF,
markers and blocking, Xoff flags, link Xoff with the owed XON, and an upstream
that stops sending a prefix some cycles after its XOFF. Each cycle the
allocator may pick one eligible head and resolve the request in flight by a
grant, a grant to a fenced output or a refusal. A head-of-queue timeout
holds the head out of the pick for two cycles. The drop is decided in a cycle
in which no request for the head is in flight and the head is not dequeued,
and it is made in the next cycle if the head is still held back. A lost CAM
entry stops matching and its Xoff flag clears. Every header whose first
lookup stage falls in or after the cycle of the loss is refused until the
lost SAQ is empty, and the entry is freed by the release rules once its XON
has gone.

The size is the smallest at which these requests collide: a two-entry CAM,
the DQ of one output, and two flows of two packets whose routes o.x and o.y
share turn 0, with the nested prefixes o (by detection) and o.x (by internal
XOFF). A packet of o.x takes 2 cells and one of o.y takes 1. A queue holds 3
packets, the SAQ bound is 3 cells with XOFF at 2 and XON at 1, detection
fires at 2 cells, two granted packets can still be leaving, and at most one
fault happens per run: a timeout, a grant to a fenced output, or the loss of
an entry whose SAQ holds a packet. The model checks per-flow order at the
grant (transfers leave in grant order), that no packet is committed to a
freed entry and no stage-2 match names one, that every packet in a SAQ
matches its entry's prefix, that no two entries hold one prefix unless one
of them is lost, that no SAQ passes its bound, that a grant finds the head it
was requested for, that a marker's parent is not released while the marker
waits, and progress.

.. list-table:: Results on a shared machine
   :header-rows: 1
   :widths: 32 12 13 8 35

   * - Run
     - States
     - Rules fired
     - Time
     - Result
   * - ``link.m``
     - 4,017,666
     - 17,386,868
     - 291 s
     - No error
   * - ``link.m``, no ACK for a duplicate
     - 2,917,928
     - 12,524,048
     - 101 s
     - Liveness violated, endless replay (D3)
   * - ``link.m``, no resynchronization by CHARGE
     - 3,580,220
     - 15,433,567
     - 150 s
     - Liveness violated, no credits for the replay (D2)
   * - ``link.m``, no resynchronization by START
     - 4,247,834
     - 18,309,166
     - 166 s
     - No error, because CHARGE before each replay also writes off the
       charges (R7)
   * - ``port.m``
     - 193,092
     - 3,018,145
     - 461 s
     - No error
   * - ``port.m``, counts raised a cycle after the commit
       (``COMMIT_AT_LOOKUP``)
     - 2,641
     - 11,465
     - 1 s
     - Packet committed to a freed entry (R1)
   * - ``port.m``, no recompute of an entry allocated in the stage-1 cycle
       (``RECOMPUTE_NEW_ENTRY``)
     - 53,744
     - 469,322
     - 20 s
     - Flow reordered, the header goes to the parent on its stale match
   * - ``port.m``, marker without the commit of its own cycle
       (``TAG_SEES_COMMIT``)
     - 47,968
     - 372,617
     - 18 s
     - Flow reordered (C3)
   * - ``port.m``, release of an entry the stage-1 header matches
       (``STAGE1_HOLDS_ENTRY``)
     - 25
     - 64
     - < 1 s
     - Stage-2 match names a freed entry
   * - ``port.m``, release wins over the stage-2 header
       (``HIT_WINS_RELEASE``)
     - 27
     - 81
     - < 1 s
     - Packet committed to a freed entry
   * - ``port.m``, new SAQ unblocked under a blocked parent
       (``PARENT_UNBLOCKED``)
     - 45,579
     - 440,407
     - 23 s
     - Flow reordered (D1)
   * - ``port.m``, release with an XON owed (``XON_BEFORE_RELEASE``)
     - 236,866
     - 3,558,279
     - 593 s
     - Liveness violated, the XON is lost and the upstream holds the
       prefix for good
   * - ``port.m``, discard of a head with a request in flight
       (``BUSY_HOLDS_DISCARD``)
     - 2,345
     - 9,010
     - < 1 s
     - The grant finds no head (C2)
   * - ``port.m``, no second exact-prefix test in the allocation's write
       cycle (``REQUEST_RECHECKED``)
     - 25
     - 52
     - < 1 s
     - Two entries hold one prefix (M12)
   * - ``port.m``, no XOFF or XON applied to the entry being written
       (``EVENTS_MEET_REQUEST``)
     - 8
     - 12
     - < 1 s
     - An entry stays in Xoff after its XON (M13)
   * - ``port.m``, headers taken while a lost entry's SAQ drains
       (``LOST_REFUSES_HEADERS``)
     - 59,400
     - 549,325
     - 32 s
     - Flow reordered, a header after the loss goes to the DQ and is
       granted ahead of the packets left in the lost SAQ

The ``port.m`` rows and the ``link.m`` row were measured by ``make model``
on 31b5def, with two threads per verifier, on a machine whose load average
was about 25 on 8 cores. There ``link.m`` took 291 s, and ``port.m`` and its
``XON_BEFORE_RELEASE`` variant ran past the 300 s limit, so ``make model``
failed. Their rows come from runs by hand of the same verifiers with a
longer limit. ``port.m`` used 3.5 minutes of CPU time on its two threads.
The ``port.m`` of b7e89b7, without the lost entry and the registered drop,
took 302 s for 133,412 states on the same machine, so neither fits the
limit under that load. ``make model`` on 9c9670e, whose models are those
of 31b5def, passed on a machine that ran one synthesis beside it for its
first four minutes: ``link.m`` in 100 s, ``port.m`` in 173 s (193,092
states), the ``XON_BEFORE_RELEASE`` variant in 192 s, and every other
variant failed as it must. The ``link.m`` variants were run by hand
with one thread on an earlier tree. A run that stops on an error reports
the states it had explored by then, which vary from run to run with two
threads.

A loss is allowed only for an entry whose SAQ holds a packet. A run of
``port.m`` that let any valid entry be lost found no error in 250,478
states, but took 757 s on the same machine.

We also ran two looser forms of the release rule by hand. When stage 2 masks
its registered match vector with the current valid bits and the stage-1
header holds no entry, the model finds no error, and the same holds when the
stage-2 header holds only the entry it commits to. The specification keeps
the stricter rule. With three packets per flow the run had not finished
after seven minutes, so the model has two.

The first version of the receiver rules took the words that follow a skipped
duplicate START as data outside a packet. The run without the duplicate ACK
then still passed, because every duplicate raised a framing error and a NAK
that did the ACK's work. The receiver now skips a duplicate up to its END
without an error, and the test for this is M1 in the design review. We keep
the resynchronization by START although the model passes without it,
because it returns the credits at once instead of at the next replay or
refresh period.

What the models leave out:

- ``link.m`` has packets of one cell and one payload word, so length
  mismatches other than a missing header, and multi-cell credit sums, are
  not covered. Timers (ACK timeout, NAK resend, CREDIT refresh and the
  periodic CHARGE) fire only when both channels are empty, because they are
  far longer than the round trip. The INIT exchange is one atomic step, and
  a retrain does not meet a nullification. Reset without resume, rate limits
  and the ACK credit field are not modelled.
- ``port.m`` covers the input side only. The output side uses the same
  marker rule with counts in grant order and is not modelled. Counts are
  kept as the number of parent packets ahead of a marker instead of wrapping
  counters.
- In ``port.m`` at most one header is in the lookup at a time, because a
  packet takes at least four link words. One request is in the allocator at
  a time, and it can be resolved from the cycle after its pick. The
  two-cycle hold before a discard also applies to a head that was already
  ineligible, and a discarded packet frees its cells at once.
- ``port.m`` leaves out reserves, buffer room other than the queue capacity
  (a refusal can come in any commit cycle instead), CAM parity repairs, the
  loss of an entry whose SAQ is empty, flushes, fencing other than a grant to a fenced output, isolation
  enable, XOFF resends and the aging of Xoff at the upstream output. Without
  the aging, a lost XON shows as a deadlock.
