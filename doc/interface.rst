pc_switch interface
===================

``pc_switch`` is an eight-port lossless cut-through packet switch. Each port
has a receive and a transmit link that carry one 64-bit word and a control
flag per cycle, so a port runs 6.144 Gb/s in each direction at 96 MHz.
Packets are source-routed. The switch keeps detection queues per output at
each input and four isolation queues (SAQs) per input and per output, and it
moves congested traffic into SAQs keyed by a route prefix. Links are
lossless through credits and go-back-N retry. Management is an APB4 slave
with one interrupt.

This document specifies what is seen at the pins and in the registers. It is
the reference for the testbenches and the transaction-level model. Where it
says that an order is free, a testbench must accept every order.

Ports
-----

There is one clock and one reset. Every input is sampled on the rising edge
of ``clk`` and every output changes only after it. Every input goes into a
flop before any logic, and every output is driven from a flop.

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 96 MHz
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low, resets the whole switch a cycle
       later (see Chip reset)
   * - ``rx_data_i[p]``
     - in
     - 8 x 64
     - Receive word of port p
   * - ``rx_ctrl_i[p]``
     - in
     - 8 x 1
     - 1 for a control word, 0 for a data word
   * - ``rx_valid_i[p]``
     - in
     - 8 x 1
     - The receive word is present. A cycle with this low carries nothing.
   * - ``tx_data_o[p]``
     - out
     - 8 x 64
     - Transmit word of port p, one every cycle
   * - ``tx_ctrl_o[p]``
     - out
     - 8 x 1
     - 1 for a control word
   * - ``phy_link_up_i[p]``
     - in
     - 8 x 1
     - The PHY of port p is trained and passes words
   * - ``phy_retrain_o[p]``
     - out
     - 8 x 1
     - Retrain request, held until two cycles after ``phy_link_up_i[p]``
       falls
   * - ``psel_i``
     - in
     - 1
     - APB4 select
   * - ``penable_i``
     - in
     - 1
     - APB4 enable
   * - ``pwrite_i``
     - in
     - 1
     - APB4 write
   * - ``paddr_i``
     - in
     - 12
     - APB4 byte address
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection, ignored
   * - ``pready_o``
     - out
     - 1
     - APB4 ready, high in the second access cycle of every transfer
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data
   * - ``pslverr_o``
     - out
     - 1
     - APB4 error
   * - ``irq_o``
     - out
     - 1
     - Level interrupt

The transmitter sends a word in every cycle. When it has nothing else to send
it sends IDLE, which is a control word like any other. The receive side may
see cycles with ``rx_valid_i`` low, which the PHY model uses to drop words. A
word with ``rx_valid_i`` low is ignored, whatever ``rx_data_i`` and
``rx_ctrl_i`` hold.

Packet format
-------------

A packet is a 64-bit header, 1 to 32 payload words of 64 bits, and a CRC-32
that travels in the END control word.

.. list-table:: Header
   :header-rows: 1
   :widths: 15 12 73

   * - Field
     - Bits
     - Use
   * - CRC-16
     - [63:48]
     - Over header bits [47:0]
   * - flow sequence
     - [47:36]
     - End to end, never read or changed by the switch
   * - length
     - [35:30]
     - Payload words, 1 to 32
   * - route
     - [29:0]
     - Ten 3-bit turns, turn 0 in [2:0]. A turn is the output port at that
       switch.

The switch takes turn 0 of the received route as the output port. Before the
header is stored it shifts the route right by one turn, which moves turn 1
into [2:0] and fills turn 9 with zero, and it writes a new CRC-16. The
payload and its CRC-32 leave the switch unchanged. A route with a turn equal
to the input port is legal and sends the packet back on its own link.

Payload is kept in cells of 32 bytes (four words), so a packet of length L
takes ceil(L / 4) cells, 1 to 8. Credits, queue counts, thresholds and bounds
are all counted in these cells. The header and trailer are not stored in
cells.

Link words
----------

A control word has ``tx_ctrl_o`` (or ``rx_ctrl_i``) set and this layout:

========= ======= ============================
Bits      Field   Use
========= ======= ============================
[63:48]   CRC-16  Over bits [47:0]
[47:44]   type    See the table below
[43:0]    body    Type-specific, unused bits 0
========= ======= ============================

.. list-table:: Control words
   :header-rows: 1
   :widths: 12 6 82

   * - Type
     - Code
     - Body
   * - IDLE
     - 0
     - All zero
   * - START
     - 1
     - [43:36] link sequence of the packet that follows, [35:20] the
       sender's cumulative charge before this packet
   * - END
     - 2
     - [43:36] link sequence of the packet it ends, [31:0] CRC-32 of the
       payload
   * - END_NULL
     - 3
     - [43:36] link sequence of the packet it ends, [31:0] zero. Ends a
       nullified packet.
   * - ACK
     - 4
     - [43:36] next expected sequence, [16] credit field valid, [15:0]
       cumulative credit limit
   * - NAK
     - 5
     - [43:36] first sequence to resend, [17] busy (the packet was refused
       for an isolation queue bound)
   * - CREDIT
     - 6
     - [15:0] cumulative credit limit
   * - XOFF
     - 7
     - [33:30] prefix length in turns (1 to 10), [29:0] prefix
   * - XON
     - 8
     - As XOFF
   * - INIT
     - 9
     - [0] resume, [1] reply
   * - CHARGE
     - 10
     - [35:20] the sender's cumulative charge

The switch sends unused body bits as zero and ignores them on receive. A
control word with a type of 11 to 15 is dropped and reported as
``CW_TYPE``. A control word whose CRC-16 fails is dropped and reported as
``CW_CRC``. Both are treated as lost words.

A prefix has the layout of a route. Its turns at and above its length are
zero, and a route matches a prefix when its low ``length`` turns equal those
of the prefix. A word received with bits set above the prefix length is
taken with those bits cleared.

CRCs
~~~~

The CRC-16 of a header uses the CCITT polynomial 0x1021, starts from 0xFFFF,
is not reflected and has no final XOR. It covers the 48 bits [47:0] as six
bytes, most significant first, that is [47:40] first and [7:0] last. Its
check value for the ASCII string "123456789" is 0x29B1. A control word
carries the same CRC-16 inverted (final XOR 0xFFFF). A header whose control
flag is flipped on the line therefore fails as a control word, and a control
word whose flag is flipped fails as a header.

The CRC-32 is the IEEE 802.3 CRC (reflected polynomial 0xEDB88320, initial
value 0xFFFFFFFF, final XOR 0xFFFFFFFF). It covers the payload bytes in
order, and each 64-bit payload word gives its bytes [7:0] first and [63:56]
last. Its check value for "123456789" is 0xCBF43926.

Reference words for the testbenches:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Content
     - Word
   * - IDLE
     - 0xF1EF_0000_0000_0000
   * - INIT, resume 0, reply 0
     - 0x3F4B_9000_0000_0000
   * - START, sequence 5, charge 0x123
     - 0xCD33_1050_1230_0000
   * - Header, flow sequence 0xABC, length 3, route turns 5, 2, 7
     - 0x046F_ABC0_C000_01D5
   * - The same header as it leaves the switch (route turns 2, 7)
     - 0x3B9F_ABC0_C000_003A
   * - END of sequence 5 after the payload 0x0706050403020100,
       0x0F0E0D0C0B0A0908, 0x1716151413121110 (CRC-32 0x8295A696)
     - 0x26EB_2050_8295_A696

Framing
~~~~~~~

A packet on the link is START, the header, exactly ``length`` payload words
and END or END_NULL. Any other control word (IDLE, ACK, NAK, CREDIT, XOFF,
XON, INIT) may appear between two words of a packet, so flow
control does not wait for a packet to end. The transmitter sends IDLE
inside a packet when a cut-through packet runs dry.

Outside the skipping and discarding states, the receiver calls the
following a framing error:

- a data word outside a packet,
- a START inside a packet,
- END or END_NULL before ``length`` payload words, or a data word after
  them,
- END or END_NULL outside a packet,
- END or END_NULL whose sequence differs from the START of its packet.
  Without this check, words lost from one packet's header up to a later
  packet's START would let the later packet be taken under the earlier
  sequence,
- a header whose CRC-16 is good but whose length is 0 or above 32.

The receiver handles the framing error first and then takes the word that
caused it as in the discarding state. A START with sequence E therefore
opens a packet at once, and any other START is dropped. This gives the
following outcomes:

- A START, END or END_NULL that arrives before the header of the open
  packet closes that packet. No header has been passed on, so no trailer is
  shown for it.
- A START behind E inside a packet closes the open packet with its trailer
  marked bad and is then dropped. The ACK that the duplicate owes is dropped
  because the NAK is owed as well.
- END or END_NULL with no packet open passes nothing on and leaves E
  unchanged.
- An END_NULL that arrives before the header or with no packet open owes a
  NAK like every other framing error, although the packet it ends is never
  resent. A sender that has started packets under the reused sequence by
  the time the NAK arrives resends all of them in one replay. The receiver
  has already taken them, so it skips each copy as a duplicate, which is
  reported as ``SEQ_DUP`` and counted in ``RX_DISCARDS``.

A START that closes an open packet is reported as ``FRAMING`` only, with no
``SEQ_GAP`` or ``SEQ_DUP`` event for its own sequence. Every START that does
not lead to a committed packet is counted once in ``RX_DISCARDS``, including
a START whose packet is closed before its header arrives. A START that
arrives before the header of the open packet and is itself dropped
therefore adds two discards.

Link layer
----------

Each link carries packets under 8-bit link sequence numbers with go-back-N
retry. The sender keeps every packet it sent in a replay buffer of 128
words (header and payload words) until it is acknowledged. All comparisons
of sequence numbers are modular. With E the receiver's next expected
sequence and d = (s - E) mod 256, a START with sequence s is expected when d
is 0, ahead (a gap) when d is 1 to 127, and behind (a duplicate) when d is
128 to 255.

Receiver
~~~~~~~~

The receiver is in one of four states: waiting for a START, inside a
packet, skipping a duplicate, or discarding after an error.

- A START with the expected sequence opens a packet. The header is checked
  before the packet is routed, and the packet is cut through as soon as it is
  accepted.
- A good END closes the packet. E advances by one and an ACK is owed.
- A START that is ahead is discarded, a NAK carrying E is owed, and the
  receiver starts discarding.
- A START that is behind is a duplicate. The receiver skips it and the rest
  of its packet, up to its END or END_NULL or the next START, with no NAK.
  It reports ``SEQ_DUP``, counts the packet in ``RX_DISCARDS`` and owes its
  current ACK again, so that one lost ACK at the end
  of a burst cannot cause endless replay. The ACK is owed in every state, and
  a receiver that is discarding stays in that state.
- A header whose CRC-16 fails is discarded before it is routed. A NAK is
  owed and the receiver starts discarding.
- An END whose CRC-32 fails closes the packet with its trailer marked bad
  (it has already been cut through). E does not advance, a NAK is owed and
  the receiver starts discarding.
- A framing error closes any open packet with its trailer marked bad. A NAK
  is owed and the receiver starts discarding.
- END_NULL closes the packet with its trailer marked bad. E does not
  advance and nothing is owed.
- While discarding, every word is dropped until a START with sequence E
  arrives, which opens a packet and ends the discarding. Ahead STARTs owe no
  new NAK. If no START with sequence E has arrived ``ACK_TIMEOUT`` cycles
  after the last NAK went out, the NAK is owed again.

An ACK carrying E acknowledges every packet before E. ACKs are cumulative,
so several owed ACKs go out as one. A NAK carrying E also acknowledges every
packet before E and asks the sender to resend from E. When both are owed,
the NAK goes first and the ACK is dropped. A good END that moves E while
the NAK goes out leaves the ACK of the new E owed (see Simultaneous
requests).

A packet whose trailer is marked bad has been cut through, so it is still
passed on inside the switch. It is dropped at the first queue head (input or
output) that holds it once the bad trailer is known, and it is nullified on
the output link if its header has already left.

At an input the head of such a packet stops being eligible two cycles after
the receiver shows the bad END (``end_valid`` with ``end_bad``). It is then
dropped under the rule for a head whose request may be in the allocator (see
Fencing), so a grant that comes first wins and the packet is transferred
with its bad trailer, like a packet granted before its END arrived. The drop
is counted in ``IN_DROPS`` and shown to the monitor (``in_drop``). It raises
no error event, because the receiver has already reported the bad END. The
input keeps a record of up to eight queued packets with a bad trailer. A
packet whose trailer arrives bad while all eight records are in use is not
recorded and is transferred when granted, and the output then drops or
nullifies it.

A packet can also be refused after a good header check, by the input queues,
for one of three reasons: it would take its input SAQ past 40 cells, the
input buffer cannot hold it, or the port is fenced. The receiver then
discards the rest of the packet, owes a NAK carrying E and starts
discarding. The NAK for an isolation queue bound has the busy bit set, and so
has a NAK that is owed again after ``ACK_TIMEOUT`` for the same refusal.

Transmitter
~~~~~~~~~~~

The transmitter numbers packets in the order it starts them and keeps the
sequence U of the oldest unacknowledged packet.

- A new packet starts only when the credits cover all its cells and the
  replay buffer has room for its header and payload words.
- Control words go ahead of packet words. The order is NAK, ACK, the flow
  control words (CREDIT, XOFF, XON, INIT, CHARGE), then packet words.
- An ACK or NAK carrying n is accepted when n is in [U, next] (modular) and
  retires every packet before n. Other values are stale and ignored.
- A NAK carrying n, with n not equal to next, starts a replay from n. The
  transmitter first finishes the packet it is sending (with END or END_NULL),
  then sends CHARGE, then resends packets from n in order. Each replayed
  packet needs credits for its cells like a new one, and its START carries
  the charge at that moment.
- A NAK that arrives during a replay starts the replay again from its
  sequence.
- When the ACK timer reaches ``ACK_TIMEOUT`` cycles, the transmitter
  replays from U. The timer runs while a packet whose END has gone out is
  unacknowledged and no replay waits to start. A replay starts after the
  packet in progress has ended, and the timer restarts
  when U advances and when a replay starts.
- The transmitter counts replays in a row without U advancing. The replay
  that brings the count to ``RETRAIN_LIMIT`` asks for a retrain instead, and
  none of its words is sent. Replays started by a NAK with the busy bit
  set are not counted, unless an ACK timeout or a NAK without the busy bit
  also asked for the same replay. The replay that a resume starts is not
  counted either, so a retrain always gets one replay on the link. The count
  restarts when U advances and when the link goes down.

Nullification
~~~~~~~~~~~~~

A packet whose trailer turns out bad after its START went out (its upstream
copy failed its CRC-32, or its payload had an uncorrectable error) ends with
END_NULL instead of END. It leaves the replay buffer, and the next packet
reuses its sequence. A packet that is known to be bad before its START is
dropped and never sent. The receiver of END_NULL does not advance E, so the
reused sequence is the expected one. If the END_NULL is lost, the START of
the next packet arrives inside the open packet, which is a framing error, and
that START is then taken as the expected one.

Link bring-up and retrain
~~~~~~~~~~~~~~~~~~~~~~~~~

A port's link is down while ``phy_link_up_i`` is low or the port is in
reset. A down link sends IDLE and ignores every received word. When the link
goes down, the receiver closes any open packet with its trailer marked bad,
stops discarding and drops a NAK that it owes.
A packet that the transmitter was sending is still taken from the output
queues into the replay buffer, and none of its remaining words is sent, even
when the link comes up again before the packet has been taken whole.

The port registers ``phy_link_up_i`` before it uses it, so the link state
follows the PHY one cycle late. A word counts only if ``phy_link_up_i`` is
high in the cycle in which it is on ``rx_data_i``. A bring-up begins in the
cycle after
``phy_link_up_i`` is first high while the link is down, and an INIT received
in that cycle already counts. The port
then sends INIT, and again whenever 64 cycles have passed since its last INIT. The
port ignores ``phy_link_up_i`` while ``rst_n`` is low and in the first cycle
after it rises, and while ``PORT_CTRL.RESET`` is set. The first INIT is on
``tx_data_o`` 4 cycles after the first cycle in which ``phy_link_up_i`` is
high and not ignored, so never earlier than 5 cycles after the first cycle
with ``rst_n`` high. The reply bit of an INIT says whether the port
has heard an INIT from the partner in this bring-up, and the first INIT
heard is answered 6 cycles after it was on ``rx_data_i``.
The link comes up when the port has sent INIT with reply 1 and then receives
INIT with reply 1 or any of ACK, NAK, CREDIT, XOFF, XON and CHARGE. The
second case covers a lost INIT, because a partner that is up sends CREDIT as
soon as it comes up and at least once per refresh period.

Until the link is up, the port sends only INIT and IDLE, and of the words it
receives it takes only INIT and the word that brings the link up. A credit
limit or charge in that word is taken after the counters restart, so it
counts. XOFF and XON that the input queues ask for meanwhile are sent once
the link is up.

Note that a port sends reply 1, and CREDIT, only after it has heard the
partner, so its INITs with reply 0 reach the partner ahead of every word that
could bring the partner up. A resent INIT therefore cannot restart a link
that has just come up, even when the round trip is longer than 64 cycles.

The resume flag of a port's INIT is 1 if the link has been up since the
port's last reset, and 0 otherwise. The link comes up with resume when its
own flag and the partner's flag are both 1.

- Up without resume: sequences, charges, received counts and credit limits
  restart at 0 on both sides, and the replay buffer is emptied. Packets may
  be lost, but none is duplicated.
- Up with resume (a retrain): both sides keep sequences and credit counters.
  The transmitter takes the rest of any packet that the drop cut off and
  then replays from U once, starting with CHARGE, and the receiver sends
  CREDIT with its current limit. The receiver starts waiting for a START with
  sequence E.

A port that is up ignores INIT with reply 1. INIT with reply 0 means the
partner has begun a new bring-up, so the port leaves the up state and begins
one too, with the partner already heard. It answers with reply 1 at once and
comes up again with or without resume by the same rules.

A retrain is asked for by raising ``phy_retrain_o``, which stays high until
two cycles after ``phy_link_up_i`` falls. While it is high the link is not up, and the port
sends IDLE and ignores every received word. Words on ``rx_data_i`` from two
cycles before ``phy_retrain_o`` rises are ignored. Each retrain request is reported
as ``RETRAIN``, and so is a fall of ``phy_link_up_i`` while the link is up.

A port counts its own retrain requests. The count restarts when an ACK or NAK
advances U, when the link comes up without resume, and after a failure. The
request that brings the count to ``RETRAIN_LIMIT`` is a failed retrain. It is
reported as ``RETRAIN_FAIL`` instead of ``RETRAIN``, the RAS block fences the
port, and the retrain still takes place. Flow control follows U from the
received words, and an ACK or NAK advances U when its sequence is 1 to 127
ahead of U. This equals the transmitter's rule for every word that a correct
partner sends, because the replay buffer never holds more than 64 packets.
With ``RETRAIN_LIMIT`` at 0 the transmitter never asks for a retrain and no
link is declared failed.

Rate limits
~~~~~~~~~~~

A link partner must be able to rely on the control word rate, so the
transmitter keeps these gaps, counted from one word's cycle to the next
word's cycle:

- ACK at most once per 16 cycles,
- NAK at most once per 16 cycles,
- credit limits (CREDIT, or ACK with the credit field valid) at most once per
  16 cycles.

An ACK and a credit limit that are both due go out as one ACK with the
credit field valid. An ACK or NAK that is held back by a gap carries the
latest value when it goes. Flow control hands CREDIT, XOFF, XON and INIT to
the transmitter one cycle before they can go out, and such a word carries
the value of the cycle in which it was handed over. Other control words
have no gap of their own.

A NAK owed for a received word (a CRC, framing or sequence error) goes out
on ``tx_data_o`` at most 4 cycles after that word was on ``rx_data_i``
(three cycles of receiver decode and one of transmitter output), or 16 cycles
after the previous NAK if that is later. A NAK for a refused header follows
the answer of the input queues and comes later.

An ACK owed for a received word goes out on ``tx_data_o`` at most 4 cycles
after that word was on ``rx_data_i``, or 16 cycles after the previous ACK if
that is later. A NAK on ``tx_data_o`` in that cycle or the cycle before adds
one cycle. An ACK that is dropped beside an owed NAK goes out as that NAK.

Line rate
~~~~~~~~~

The transmitter sends packets back to back. When the output queues offer a
packet and the credits and replay room cover it, its START goes out in the
cycle after the END of the previous packet, unless a control word takes that
cycle. Inside a packet, a word goes out in every cycle in which the output
queues offer one. On a loaded link every cycle therefore carries a packet
word or a control word, and IDLE is sent only when nothing is offered.

A packet of n payload words takes n + 3 link cycles (START, header, payload
and END). With both directions loaded and no isolation queue changing state,
the only control words are ACK and CREDIT, each at most once per 16 cycles.
At least 14 of every 16 cycles then carry packet words, so the goodput in
payload words per link cycle is at least

.. math::

   G = \left(1 - \frac{2}{16}\right) \frac{n}{n + 3}

where n is the mean payload length of the packets sent. XOFF and XON words
come on top of this. Long packets do better than the bound, because an ACK is
owed only once a packet has ended. One link word per cycle at 96 MHz is
6.144 Gb/s.

We measure G in the link testbench over 20,000 cycles with both directions at
full load, a channel latency of 24 cycles each way and the ports' own flow
control units:

============================== ========= ============ ========= =============
Payload                        Bound G   Bound Gb/s   Measured  Measured Gb/s
============================== ========= ============ ========= =============
1 word                         0.219     1.34         0.221     1.36
32 words                       0.800     4.92         0.865     5.31
1 and 32 words alternately     0.740     4.55         0.767     4.72
============================== ========= ============ ========= =============

No IDLE word was sent in any of these runs.

The output queues keep up with the transmitter. While packets wait in the
output buffer and the credits and replay room cover them, the header of the
next packet is offered in the cycle after the last word of the previous one,
and a payload word in every cycle after the header. The head select runs a
few words ahead of the word stream and starts the buffer read of the next
packet before its header is offered.

At an input, a queue offers its next head in the cycle after a grant. A
single queue of one-word packets whose output has room is therefore granted
once every two cycles, the rate at which the allocator can grant one input.

Idle latency
~~~~~~~~~~~~

On an idle switch with credits available, the header word leaves on
``tx_data_o`` at most 24 cycles after it arrived on ``rx_data_i``.

Credits
-------

Every link is flow controlled by credits in cells. The sender's cumulative
charge C, the receiver's received count R and its credit limit L are 16-bit
counters that wrap, and they are compared modulo 2^16 as signed differences.
All three start at 0 when the link comes up without resume.

Sender:

- A START adds the packet's cells to C. The START carries C as it was before
  the add. Replayed packets are charged again.
- The sender's room is L - C, or 0 if that is negative. A packet starts only
  when its cells fit in the room.
- L is taken from every CREDIT and every ACK with the credit field valid,
  forward only. A limit behind L is ignored and reported as ``CREDIT``. The
  received limit is registered first, so the room shows it two cycles after
  the receiver decoded the word. A limit decoded in the last cycle of the up
  state, as a retrain is asked for or the PHY drops, still counts.
- Before every replay, and once per refresh period while it waits for credits
  for its next packet, the sender sends CHARGE with C. CHARGE needs no
  credits.

Receiver:

- On every START it accepts, the receiver sets R to the START's charge plus
  the packet's cells, also when the input queues then refuse the packet. On
  CHARGE it sets R to the carried charge. Both move R forward only. In this
  way the charges of copies that were discarded or lost are written off, and
  so are the charges that the sender spent on replays. A START whose charge
  is behind R is reported as ``CREDIT``.
- CHARGE that arrives inside a packet closes that packet as a framing error
  (its END was lost).
- The receiver advertises L = max(L, R + min(``CREDIT_WINDOW``, A')), where
  A is the number of input buffer cells that are in the buffer's free list,
  are not committed to an accepted packet and are not reserved for a SAQ, and
  A' is the figure that flow control is shown (``avail_cells``). A' equals A,
  except in the second cycle of an input SAQ allocation (see Allocation),
  where it is A - 40, or 0 if A is smaller. L never decreases. A cell that the
  buffer has read out, or passed over in a discard, is freed a few cycles
  later, in the cycle in which the buffer returns it to its free list. A and
  A' are registered, so freed cells raise L one cycle later. The cells of a
  header leave A and A' in the cycle after the header, the same cycle in which
  R moves.
- CREDIT is sent when L moves, when the link comes up, and whenever
  ``REFRESH`` cycles have passed since the last credit limit went out, within
  the rate limit. It carries L as it stands in the cycle the transmitter
  takes it, and flow control keeps that value as the last L sent. A CREDIT
  is owed again whenever L differs from it. Cycles in which the transmitter
  holds a requested CREDIT back, behind NAK or ACK, come on top of the
  refresh period.

These rules keep L - R no larger than A, so the cells that the receiver has
promised always fit. A START beyond L can only come from a faulty sender. It
is reported as ``CREDIT``, and its packet is refused if the input buffer
cannot hold it.

SAQ reserves. Every input SAQ in use holds a reserve of 40 cells, taken from
the free space when it is allocated. A packet that lands in a SAQ takes its
cells from that reserve and not from A, so its credits come back at once. The
cells go back to the reserve when they are freed, and the whole reserve goes
back to A when the SAQ is released. A SAQ allocation takes 40 cells of free
space that is neither promised nor reserved, so it needs A - P >= 40, and it
is refused otherwise. P is the largest of ``promised_cells`` of the cycle
before and min(``CREDIT_WINDOW``, A') of each of the two cycles before,
because flow control may have raised L in each of those cycles by up to that
much, and ``promised_cells`` does not show those raises yet. Together with
the 40 cells held back from A' in the allocation cycle, this gives the free
cells one spender per cycle: a cell is either promised to the upstream or
reserved for a SAQ, never both.

Flow control gives the input queues the promised cells L - R as an unsigned
count (``promised_cells``), which is 0 once R has passed L. The figure is
registered, and it is formed from L and the value that R had six cycles
earlier. A packet's cells therefore stay promised until the commit of its
header has taken them out of A, so the figure can run above the true L - R
for a few cycles. It is 0 from the cycle after the link comes up without
resume.

The credit window default of 32 cells covers the 64-cycle round trip (16
cells) and one packet (8 cells). The credit round trip runs from the cycle in
which input cells are freed (cycle 0) to the START that spends them, back on
``rx_data_i``. The PHY delay is 14 cycles each way, as for the XOFF round
trip.

.. list-table::
   :header-rows: 1
   :widths: 58 12 14

   * - Step
     - Cycles
     - Ends at
   * - A registered, L moves
     - 1
     - 1
   * - Flow control loads the CREDIT word
     - 1
     - 2
   * - Transmitter takes it into its skid buffer
     - 1
     - 3
   * - Transmitter CRC-16 and output flop, CREDIT on ``tx_data_o``
     - 1
     - 4
   * - PHY to the upstream ``rx_data_i``
     - 14
     - 18
   * - Upstream receiver decode and CRC-16
     - 3
     - 21
   * - Upstream flow control registers the limit, then the room
     - 2
     - 23
   * - Upstream transmitter registers the room offered to the output
     - 1
     - 24
   * - Upstream head select and output RAM read, header offered
     - 4
     - 28
   * - Upstream START from the skid buffer on ``tx_data_o``
     - 2
     - 30
   * - PHY back to ``rx_data_i``
     - 14
     - 44
   * - Margin
     - 20
     - 64

The CREDIT can also wait up to 15 cycles for its rate limit and 6 more behind
other control words. The 8 cells of the window above the round trip and one
packet cover 32 cycles, so the window still covers that wait. Output queues use no credits. The
allocator admits a packet into an output queue only within that queue's
allowance (see Isolation queue bounds).

Queue choice and isolation
--------------------------

Queues
~~~~~~

Every input has eight detection queues DQ[0] to DQ[7], one per output, and
four SAQs. Every output has a normal queue and four SAQs. Each side has a
four-entry CAM. An entry holds a prefix and its length, and the flags
blocked and Xoff, and entry k names SAQ k.

The key spaces differ by one turn:

- An input CAM is keyed on the route as received, whose turn 0 is this
  switch's output.
- An output CAM is keyed on the route after this switch's turn is consumed,
  which is the route as the next switch receives it.
- XOFF and XON on a link carry a prefix unchanged from the downstream input
  to the upstream output.
- An internal notification from output o to the inputs extends the output
  prefix P of length n to (P << 3) | o with length n + 1. A prefix of ten
  turns is extended to ten turns, and the turn that falls off is always zero
  for any route that can match.
- Detection on DQ[o] names prefix o with length 1.

Classification
~~~~~~~~~~~~~~

At an input, every header is looked up in two cycles. In the first, the
cycle in which the receiver presents the header, its route is matched
against every CAM entry. In the second, the commit cycle, the longest
matching valid entry gives the SAQ, and if none matches the packet goes to
DQ[turn 0]. The commit cycle uses the CAM as it stands at the start of that
cycle, so an entry written in the first cycle already takes the header.
The commit cycle is the commit point. The packet is counted in its queue's
packet count, cell count and enqueue count in that cycle, before any payload
is written, so that a release or a marker tag in any later cycle already
sees it. The input also decides in that cycle whether it refuses the packet,
and answers the receiver, one cycle after the header. A refused packet is
never committed.

At an output, the allocator looks the packet up in the output CAM before it
grants it, and the grant names the output queue. The grant is the commit
point at the output. Grants into an output are made in its enqueue order.

Entries in use keep classifying whatever their flags. Clearing ``ISO_EN``
stops new allocations only, so no flow is reordered. Once every entry has
been released, every packet goes to its DQ or the normal queue.

Allocation
~~~~~~~~~~

An entry is allocated only while ``ISO_EN`` is set, and each side of a port
allocates at most one entry per cycle.

Input triggers:

- Detection. A packet committed to DQ[o] that leaves it at or above the
  ``IN_XOFF`` threshold raises a detection request for prefix o of length 1,
  unless an entry holds exactly that prefix. The request is served in a
  later cycle, and dropped if it is refused.
- Internal XOFF. An internal XOFF whose prefix no entry holds exactly, and
  whose sender is this input, allocates an entry for that prefix. Any other
  internal XOFF with no exact entry is ignored.

When both are present in one cycle, the internal XOFF is served and the
detection request waits for the next cycle. Pending detection requests are
served lowest output first.

An input allocation takes two cycles. In the first, the request is picked
(internal XOFF, else detection) as above, against the CAM as it stands in
that cycle. In the second, the write cycle, the request is checked again
against the CAM as it stands at the start of the write cycle, which already
holds an entry written in the first cycle. A request whose prefix an entry
then holds exactly is dropped and not reported. Otherwise the free entry is
chosen and the reserve checked (see Credits), and the entry, its marker tag
and its reserve are taken in the write cycle. An internal XOFF or XON in the
write cycle whose prefix equals the request's, whatever its sender, sets or
clears the new entry's Xoff flag as it would for an existing entry. No
packet can be committed to the new entry before the cycle after the write
cycle, so its link Xoff state starts clear. The second cycle lies on no path
of the idle-latency and XOFF round-trip budgets. The count compared with the threshold is the
DQ's cell count at the start of the commit cycle plus the packet's cells, and
a DQ's count drops when a packet is granted from it. While ``ISO_EN`` is
clear no detection request is raised and an internal XOFF allocates nothing,
and neither is reported.

Output trigger:

- Link XOFF. An XOFF received on this port's link whose prefix no entry holds
  exactly allocates an entry for that prefix. An XOFF that matches an
  overflow entry exactly also allocates an entry if it can, and frees the
  overflow entry in the same cycle. An XOFF that cannot get an entry, for
  any reason (CAM full, ``ISO_EN`` clear, or free entries whose slots still
  owe an internal XON after a port reset), goes to the overflow table.

An entry is free for a link XOFF only if it is free at the start of the
cycle that decides the XOFF. An entry that a release frees at the end of
that cycle is not, so the XOFF then restarts the age of its overflow entry,
and the next XOFF for the prefix (at the latest its refresh) takes the
entry. An XOFF that moves a prefix from the overflow table into the CAM is
not reported as ``ALLOC_REFUSED``. Its new entry starts in Xoff and ages
from that XOFF, as after any XOFF, and the age of the overflow entry is not
carried over. An XOFF that gets no CAM entry and whose prefix is in neither
the CAM nor the overflow table is reported as ``ALLOC_REFUSED``, also while
``ISO_EN`` is clear. One whose prefix is already in the overflow table only
restarts its age and is not reported.

An entry made from a notification (internal or link XOFF) starts in Xoff. A
detection entry starts in Xon. An input allocation also needs its 40-cell
reserve (see Credits). A refused allocation is reported as
``ALLOC_REFUSED`` and changes nothing, and packets keep going where the
lookup sends them. At an input the event carries prefix bits [15:0] as its
address and the prefix length as its syndrome.

Markers
~~~~~~~

A new entry k takes traffic from the queue Q that the lookup would give for
k's prefix without k. Q is the longest other valid entry whose prefix is a
prefix of k's, or otherwise DQ[turn 0] at an input and the normal queue at an
output. To keep flow order, k is blocked until Q has sent every packet that
was committed to it before k existed. Each side of a port has a marker
table with one entry {Q, tag} per SAQ. The tag is Q's enqueue count,
including every packet committed to Q in the allocation cycle. At an input
the allocation cycle is the write cycle, and Q is found from the entries
valid at its start.

- k starts unblocked only if, at the start of the allocation cycle, Q is
  unblocked and its dequeue count already equals the tag. A packet committed
  to Q in that cycle therefore blocks k, and so does a packet that is granted
  from Q in that cycle.
- Otherwise k starts blocked. It is unblocked from the cycle after the first
  cycle that starts with Q unblocked and Q's dequeue count equal to the tag.
  At an input, Q's dequeue count can pass the tag while Q is blocked, when
  heads for a fenced output are discarded. The input then remembers that the
  tag was reached, and k is unblocked once Q is unblocked.

A blocked SAQ is not eligible for the allocator. A queue's dequeue count
rises when its head packet is granted or discarded. At an output, enqueue and
dequeue counts follow grant order, and a grant cancelled by a port reset
(see Reset) counts as both. Markers occupy no cells.

At an output a packet is dequeued before its header is on ``tx_data_o``,
because the link outputs are driven from flops, so the dequeue is in the
cycle before the header at the latest. By the rule above, an output SAQ whose
tag is reached by a packet that is sent is therefore unblocked at the latest
in the cycle after the header of that packet is on ``tx_data_o``, or in cycle
A + 4 for an SAQ allocated in cycle A if that is later, because the tag is
taken in cycle A + 2. A packet
that is dropped at the output advances the dequeue count in the cycle of its
drop.

Note that Q may itself be a blocked SAQ. A new SAQ that started unblocked
because its parent was empty but still blocked would overtake the packets
that wait in the queue before the parent, so the rule asks for both.

Xoff state
~~~~~~~~~~

Input SAQ, towards the upstream switch:

- When a commit brings the SAQ to ``IN_XOFF`` cells or more, the input sends
  XOFF with the SAQ's prefix upstream, and the SAQ is in link Xoff.
- When the SAQ falls to ``IN_XON`` cells or fewer while in link Xoff, the
  input sends XON and the SAQ leaves link Xoff.
- While in link Xoff, the XOFF is sent again every refresh period, for every
  header that the SAQ accepts and for every packet refused for its bound,
  at most once per 16 cycles per SAQ.

A SAQ's cell count includes packets that have been granted but whose cells
are still in the buffer. Both thresholds are compared with the count at the
start of the cycle, and the commit adds the packet's cells to it. A SAQ that
falls to ``IN_XON`` in the cycle in which a commit brings it to ``IN_XOFF``
stays in link Xoff and owes no XON. A SAQ that reaches ``IN_XOFF`` again
while its XON is still owed drops the owed XON and stays in link Xoff, and
its next XOFF keeps the gap.

The 16-cycle gap of a SAQ is counted from the cycle in which flow control
took its last XOFF, also while the SAQ is out of link Xoff. A resend that
falls inside the gap is kept and goes out when the gap ends, and the first
XOFF after entering link Xoff does not wait for the gap. An owed XON also
waits for the end of its SAQ's gap, so that an XOFF that replaces it while
the request is up can go at once. The input asks
flow control for one word at a time: an owed XON before an owed XOFF, and
the lowest SAQ first. The request
(``xoff_req``) stays up until flow control takes it, and the word it names
may change while it waits. Flow control raises ``xoff_ack`` from a flop in
the cycle after it sees the request, and takes the word shown in that
cycle, so it takes at most one word every second cycle.

Input SAQ, from its own outputs:

- An internal XOFF or XON sets or clears the Xoff flag of the entry that
  holds exactly its prefix, whatever its sender.
- A SAQ with the Xoff flag set is not eligible for the allocator.
- While output o is in reset, fenced or has reported a CAM parity error, every
  input clears the Xoff flag of each SAQ whose prefix has turn 0 equal to o.
  Only output o can set those flags, so none is left set by a notification
  that can no longer come.

Output SAQ, from the downstream switch:

- An XOFF or XON with exactly the entry's prefix sets or clears its Xoff
  flag. A word that is on ``rx_data_i`` in cycle a sets or clears the flag
  or the overflow entry at the end of cycle a + 4. A refresh tick in cycle
  a + 4 or earlier does not see it, and headers offered from cycle a + 5 on
  are held.
- The Xoff flag is soft state. It is cleared at the third refresh tick after
  the last XOFF for its prefix, that is two to three refresh periods after
  it, so a lost XON cannot stall the queue. Refresh ticks come from one
  free-running counter of ``REFRESH`` cycles. With ``REFRESH`` at 0 there are
  no ticks, so nothing is refreshed and Xoff flags do not age.
- The overflow table holds eight prefixes that are in Xoff without a CAM
  entry. An entry is set by XOFF, cleared by XON with exactly its prefix,
  and ages like a CAM entry. If an XOFF finds both the CAM and the overflow
  table full, the output holds every queue until an overflow entry frees.
- Each XOFF or XON is decided on the CAM and the overflow table as the word
  before it left them, also when the two arrive in consecutive cycles. An
  entry with one failing copy still takes the word, because its other copy
  holds the prefix.
- A queue head (normal queue or SAQ) is held while its route matches a
  prefix in Xoff in the CAM or the overflow table. The check is made before
  the header is offered to the transmitter. An offered header is never
  withdrawn, and it goes out when the transmitter takes it, so the
  transmitter alone decides each take. This holds back packets queued ahead
  of a marker and covers the full CAM.

Output SAQ, towards the inputs of this switch:

- When a grant brings the SAQ to ``OUT_XOFF`` cells or more, it enters
  internal Xoff and owes an internal XOFF naming the input of that grant.
- While in internal Xoff, every packet it admits owes the internal XOFF again,
  naming that packet's input. Owed XOFFs are merged per input, so each input
  is named once however many packets it sent.
- When it falls to ``OUT_XON`` cells or fewer, it leaves internal Xoff, the
  owed XOFFs are dropped and one internal XON is owed. If it enters internal
  Xoff again before the XON is sent, the XON is dropped.
- An event waiting for the bus is owed until the bus takes it. A waiting
  XOFF is therefore dropped when its SAQ leaves internal Xoff, and a waiting
  XON when it enters again, unless the bus takes it in that cycle.
- The cell count of an output SAQ is its cells granted and not yet freed.

Internal notification bus
~~~~~~~~~~~~~~~~~~~~~~~~~

Internal XOFF and XON events travel on one bus that carries one event per
cycle to every input. Outputs take turns round robin. An event carries its
own prefix (already extended), XON or XOFF, and the sender input. An
output's owed events keep their prefix, so they are still correct if the
SAQ is released and its entry reused.

Release
~~~~~~~

A SAQ is released in the cycle in which all of these hold:

- it is empty: no packet committed, no cell in the buffer and, at an output,
  nothing granted and not yet freed,
- it is unblocked,
- its Xoff flag is clear,
- at an input, it is not in link Xoff, and an XOFF that it sent upstream has
  been followed by its XON,
- at an output, it is not in internal Xoff and no XON is owed,
- no header in either lookup cycle matches it, no lookup commits a packet
  to it and no XOFF names it in that cycle.

There are no tokens or timers. When two entries of one side meet the
conditions in one cycle, the lowest is released and the other can go in a
later cycle. The entry is invalid from the next cycle, and
at an input its reserve returns to the free space.

At an output the release takes two cycles, because a grant must see it
before it happens. The release is decided in cycle t from the state at the
start of t, without the grants of t. In cycle t+1 the output raises
``cam_change`` towards the allocator, and the entry is freed at the end of
t+1 if the conditions still hold then and no grant into the SAQ arrives in
t+1. The allocator decides its grants on the ``cam_change`` of the cycle
before, so it makes no grant into that output in t+2 and t+3, and a grant
in t+1 is still possible. A grant made in t has made the SAQ busy by t+1,
and a grant made in t+1 cancels the free, so either keeps the entry. An
output releases at most one entry every two cycles.

Isolation queue bounds
----------------------

Input SAQ
~~~~~~~~~

An input SAQ never holds more than 40 cells (1,280 bytes). The rule that
enforces this is simple: a packet that would take its SAQ past 40 cells is
refused in its commit cycle, discarded, and NAKed with the busy bit set. It
stays in the upstream replay buffer and comes back with the replay. The bound
therefore has no exception, and the 40-cell reserve of a SAQ always covers
its cells.

Without link errors the rule never fires. The XOFF threshold, the round trip
and one packet add up to the bound:

- Before the packet P0 that crosses the threshold, the SAQ holds at most 15
  cells.
- The upstream stops starting matching packets within 64 cycles of the START
  of P0 on ``rx_data_i``. Every packet takes at least four link words per
  cell (START, header and END fill a short last cell), so the packets that
  start and end in those 64 cycles, P0 included, hold at most 16 cells.
- The packet whose START falls last in that window holds at most 8 cells.

That gives 15 + 16 + 8 = 39 cells. A link error breaks the argument in two
ways. A dropped XOFF lets the upstream go on sending, and a replay can bring a
good copy of a packet whose bad copy still holds cells. The refusal rule
covers both, and the resent XOFF stops the upstream.

The round trip of this table runs from the START of P0 on ``rx_data_i``
(cycle 0) to the START of the last matching packet back on ``rx_data_i``. It
contains the round trip of the architecture, which runs from the decision to
send XOFF (the commit of P0, cycle 5) to the last START that the upstream
sends, because the cell count needs the cells of P0 and the arrival of that
START. Each row is a worst case, and "Ends at" is the cycle in which the
step's result is visible. The PHY model's delay from one switch's
``tx_data_o`` to its partner's ``rx_data_i`` must be at most 14 cycles.

.. list-table::
   :header-rows: 1
   :widths: 58 12 14

   * - Step
     - Cycles
     - Ends at
   * - START and header of P0 on ``rx_data_i``
     - 2
     - 1
   * - Receiver decode and CRC-16, header shown to the input queues
     - 3
     - 4
   * - Lookup, commit and threshold compare, ``xoff_req`` up
     - 2
     - 6
   * - Three other owed words taken first, one every second cycle, then
       this XOFF (``xoff_ack``)
     - 7
     - 13
   * - Flow-control word register, transmitter skid buffer, CRC-16 and
       output flop, XOFF on ``tx_data_o``
     - 3
     - 16
   * - Behind a NAK, an ACK and a CREDIT already handed over
     - 3
     - 19
   * - PHY to the upstream ``rx_data_i``
     - 14
     - 33
   * - Upstream receiver decode and CRC-16
     - 3
     - 36
   * - Upstream output queues register the XOFF and set the Xoff flag
     - 2
     - 38
   * - Head hold register, the last header offered without it
     - 1
     - 39
   * - Two payload words and END of the packet before it in the skid
       buffer, then its START on ``tx_data_o``
     - 4
     - 43
   * - Behind up to seven control words (NAK, ACK, CREDIT and four XOFF or
       XON)
     - 7
     - 50
   * - PHY back to ``rx_data_i``
     - 14
     - 64

A header offered before the Xoff flag is never withdrawn, so the upstream's
share ends with the START of that header. With the 8-cycle PHY of the
top-level harness the round trip takes 52 cycles. With a PHY delay of d
cycles it takes 36 + 2d, so 20 cycles would give 76, and the refusal rule
would then also fire without link errors. The link testbench checks the
flow-control and link rows (request to XOFF on ``tx_data_o`` in 4 cycles
alone and in 10 as the fourth of four, decode in 3).

Output SAQ
~~~~~~~~~~

The allocator admits a packet into an output queue only if the cells
granted into that queue and not yet freed, plus the packet's cells, fit the
queue's allowance: 64 cells for the normal queue and 16 cells for each SAQ
in use. The count is exact because the allocator admits at most one packet
per output per cycle and counts its own grants in the cycle it makes them. An
output SAQ therefore never holds more than 16 cells, which is the default
``OUT_XOFF`` threshold of 8 cells plus one packet, and the four SAQs and the
normal queue together never need more than the 128 cells of the output
buffer. A packet refused for room waits at its input and nothing is lost.

A cell is freed when the output gives it back to the allocator's count
with ``room.free_valid``. No cell is freed before the cycle at whose end the
output buffer counts it in its own free count, so the allocator's count
never runs ahead of the buffer and every packet that it admits finds its
cells free at its commit. A buffer flush or a port reset is the exception.
It frees every cell still counted while the buffer rebuilds its free list,
and the output takes no grant until the rebuild is done. The output frees
cells as follows:

- A packet that is sent frees all its cells in the cycle after the
  transmitter takes its last word.
- A packet whose rows are read and thrown away after a timeout frees all its
  cells two cycles after its last word is thrown away.
- A discarded packet frees its cells one at a time, each in the cycle after
  the buffer counts it free. When the packet's trailer is in the buffer as
  its discard starts, cell 0 is freed 5 cycles after the start and cell k,
  for k of 1 or more, k + 6 cycles after it. The eighth cell of a 32-word
  packet is therefore freed 13 cycles after the discard starts.
- A cancelled grant frees its cells in the cycle after its beat.

One free goes out per cycle, taken in the order of this list. The cells of
the other frees of that cycle wait, and they go out with those of a flush,
up to eight cells of one queue at a time, in later cycles with no other
free.

Errors
------

Every error is reported as an event with a code, unit, port, address and
syndrome. The register block captures the first one and counts them per port
(see Registers). The outcomes are:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Code
     - Outcome
   * - ``CW_CRC``
     - Control word dropped. Treated as a lost word.
   * - ``CW_TYPE``
     - Control word dropped. Treated as a lost word.
   * - ``HDR_CRC``
     - Packet discarded before routing, NAK, receiver discards until the
       expected START.
   * - ``PAY_CRC``
     - Trailer marked bad, so the packet is nullified downstream. NAK.
   * - ``FRAMING``
     - Open packet closed with a bad trailer. NAK.
   * - ``SEQ_GAP``
     - START ahead of E discarded and NAKed. While discarding, a START ahead
       is dropped with no event.
   * - ``SEQ_DUP``
     - START behind E discarded, ACK owed again.
   * - ``DATA_SBE``, ``DESC_SBE``, ``PTR_SBE``, ``REPLAY_SBE``
     - Corrected and counted. Traffic is unaffected.
   * - ``DATA_DBE``
     - Packet poisoned. Dropped if its header has not left, otherwise
       nullified.
   * - ``DESC_DBE``
     - The packet whose descriptor failed is poisoned like ``DATA_DBE``.
   * - ``REPLAY_DBE``
     - The link is retrained without replaying further, and then comes up
       without resume (sequences restart, the replay buffer is emptied).
   * - ``PTR_DBE``
     - Double error in a cell-link, packet-link or free-list entry of a cell
       in use. That buffer is flushed and rebuilds its free list, one cell
       per cycle, and the side of the port is fenced only while this runs
       (see Buffer flush at an input and at an output).
   * - ``CAM_PARITY``
     - One copy of a CAM entry failed its parity and was rewritten from the
       other copy. Traffic is unaffected. The address is the entry.
   * - ``CAM_LOST``
     - Both copies of a CAM entry failed. The entry stops matching and its
       Xoff flag is cleared. At an input, every header whose lookup stage 1
       falls in or after the first cycle of the loss is refused with a busy
       NAK, and at an output the allocator grants nothing into the output,
       until the entry is freed. The entry is freed once its SAQ is empty and
       an owed XON has gone out, and a header whose lookup stage 1 falls in
       the cycle of the free is the first taken again. No flow is reordered.
       Reported once per entry.
   * - ``HOL_TIMEOUT``
     - A queue head that has waited ``HOL_TIMEOUT`` cycles without a grant
       (input) or a start on the link (output), Xoff and blocked time
       included, is discarded and counted. The address is the queue. A value
       of 0 turns the timeout off. At an input the head first stops being
       eligible, and it is discarded once it has been ineligible for two
       cycles with no request for it in the allocator. A grant that comes
       first wins and the head leaves normally. Input queues are numbered 0
       to 7 for DQ[0] to DQ[7] and 8 to 11 for SAQ 0 to 3, and a discarded
       SAQ head counts as dequeued for markers and release.
   * - ``AUDIT_POP``, ``AUDIT_PUSH``, ``AUDIT_LOST``
     - The cell audit found a cell popped while owned, pushed while free, or
       neither free nor owned. The buffer is flushed and its free list
       rebuilt as for ``PTR_DBE``, but the RAS block sets no fence.
   * - ``AUDIT_LINK``
     - A cell link that the reader followed names a cell outside the
       packet's chain, or the chain tag of the cell it names has a double
       error. The buffer frees no cell from then on, the packet
       being read ends with a bad trailer, and the buffer is flushed and
       rebuilt as for ``AUDIT_LOST``. The address is the cell whose link
       failed and the syndrome is the cell it named.
   * - ``AUDIT_AGE``
     - A cell has stayed owned past the residency limit (``RESIDENCY``).
       The buffer is flushed and rebuilt as for ``AUDIT_LOST``. The address
       is the lowest such cell.
   * - ``FREE_LINK``
     - Double error in the link entry of a free cell. The entry is rewritten.
       Traffic is unaffected.
   * - ``FLUSH_DROP``
     - A buffer flush dropped every packet in that buffer. Reported once per
       flush.
   * - ``ACK_TIMEOUT``
     - Replay from U.
   * - ``NAK_RX``
     - Replay from the NAK's sequence (reported for every accepted NAK).
   * - ``RETRAIN``
     - ``phy_retrain_o`` raised.
   * - ``RETRAIN_FAIL``
     - Port fenced.
   * - ``CREDIT``
     - Reported by flow control for a limit behind L and for a START behind R
       or beyond L, and by the input queues for a packet refused because the
       input buffer cannot hold it. Only a faulty sender causes it.
   * - ``BOUND``
     - A queue count passed its bound. The design never allows it, so this
       reports a design or RAM fault.
   * - ``ALLOC_REFUSED``
     - Allocation not made. Packets go where the lookup sends them.
   * - ``FENCED_DROP``
     - A packet for a fenced output was discarded at its queue head, by the
       fence rule or by a grant that the allocator made with the discard
       flag. The address is the queue number. An output numbers its normal
       queue 0 and SAQ 0 to 3 as 1 to 4.

The CAM parity of every entry is checked on each lookup and by a background
scrub that visits every entry at least once per 16 cycles. An input entry
whose two copies have both failed from cycle x on is therefore checked by
cycle x + 15 and lost at the latest in cycle x + 16, the rewrite cycle of
that check.

At an output, both copies of every CAM entry and of every overflow table
entry are checked in every cycle, and one failing copy is chosen per cycle
and reported as ``CAM_PARITY``. Two copies that both pass their parity but
differ count as both failing, in every CAM and in the overflow table, because
an even number of flips in one copy escapes its parity.

In every CAM and in the overflow table, the failing copy is rewritten at the
end of the cycle after its check, with the value that the other copy (the
source) had at the check. In that rewrite cycle the source is compared with
that value. If it has changed, by one flip or by two that its parity cannot
see, the entry is lost in the rewrite cycle and reported as ``CAM_LOST``
then. The rewrite still stores the checked value, so the two copies never
end with one wrong prefix. An output reports CAM entry k at
address k and overflow entry i at address 8 + i. An overflow entry whose two
copies both fail is retired at once and reported as ``CAM_LOST``. Its prefix
is no longer held, and the next XOFF for it from the downstream enters it
again. While an output CAM
entry is lost, the output takes no grant and its SAQ is not held by any
Xoff, so it drains. The entry is freed once its SAQ is empty, unblocked and
owes no internal XON.

At an output, a queue head is the oldest packet of the queue that has not
started on the link, whether still in the buffer or already dequeued. Its
timer runs while it waits, also in Xoff, behind a marker or for credits and
replay room, and restarts when the head is dequeued to be sent, starts or is
discarded. A head that times out in the buffer is discarded like a known-bad
head. A head that times out after its dequeue is dropped there, and if its
payload read has begun the rows are read and thrown away. Either way its
cells are freed (see Output SAQ) and its queue's dequeue count advances.
Discards at an output that fall in the same cycle are counted and reported
one per cycle, in the cycles that follow.

Every event is counted in the ``ERRORS`` count of its port. An input or an
output reports its ``HOL_TIMEOUT`` and ``FENCED_DROP`` events beside its other
events, so it can report two in one cycle, and then the other event is
captured. The
``HOL_TIMEOUT``, ``CAM_PARITY``, ``CAM_LOST`` and ``FLUSH_DROP`` events and the
five audit codes are also counted per port in the RAS counts (see Registers).

The traffic counters of the register block count these events:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Counter
     - Counts
   * - ``RX_PKTS``
     - Packets committed by the input queues, with their payload bytes
   * - ``RX_DISCARDS``
     - STARTs whose packet was not committed: duplicates, STARTs ahead of E,
       STARTs dropped while discarding, failed header CRCs and packets
       refused by the input queues
   * - ``TX_PKTS``
     - Packets ended on the link with END or END_NULL, replays included,
       with their payload bytes
   * - ``TX_REPLAYS``
     - Replays started, by NAK, by ACK timeout or by a resume
   * - ``IN_DROPS``
     - Packets discarded at an input queue head (fenced port, head-of-queue
       timeout, a bad trailer known before the grant, a grant with the
       discard flag) and packets dropped by an input buffer flush
   * - ``OUT_DROPS``
     - Packets discarded by the output queues: known bad or poisoned before
       the header left, fenced port, head-of-queue timeout, and packets
       dropped by an output buffer flush

Packets lost to a port reset are not counted.

Cell buffer checks
~~~~~~~~~~~~~~~~~~

Every cell buffer keeps its cell links, packet links and free list in RAMs
with SECDED on each entry, and checks every entry it reads. Pointer events
carry the RAM in the top two address bits and the entry below them: 0 for a
cell link (entry = cell), 1 for a packet link (entry = first cell of the
packet before), 2 for the free list (entry = FIFO slot), 3 for a chain tag
(entry = cell). Audit events carry the cell.

- One ownership bit per cell is set when the cell is taken and cleared when
  it is freed. Taking an owned cell is ``AUDIT_POP`` and freeing a free cell
  is ``AUDIT_PUSH``, both in the cycle they happen.
- A sweep reads every free-list entry still in the RAM and then checks that
  each cell is either in the free list or owned, and not both. A failure is
  ``AUDIT_LOST`` with the lowest such cell.
- A scrub reads every cell-link and packet-link entry in turn. A single
  error is corrected, written back and reported as ``PTR_SBE``. A double
  error is ``FREE_LINK`` if the cell is free, and the entry gets the null
  codeword, or ``PTR_DBE`` if it is owned. A bit that flips in an entry
  between the scrub's read and its write-back is overwritten and not
  reported. A double error in an owned entry that the scrub and the reader
  or the queue fetch both read is reported by each of them, the second time
  after the fault and before the flush.
- Every cell records, when it is taken, the cell whose link names it, and a
  first cell records itself. This chain tag has SECDED of its own. When the
  reader follows the link of cell X to cell Y, Y must be owned, must record
  X and must not be X. Otherwise the buffer reports ``AUDIT_LINK`` in the
  next cycle. Each free waits one cycle for this check, and after a failed
  check the buffer frees no cell until the flush, so the wrong cell is never
  freed.
- The tag of Y is corrected before it is compared, so a single error in it
  never fails a good link and never passes a bad one. When the check passes
  on a corrected tag, the buffer reports ``PTR_SBE`` with RAM 3 and entry Y
  in the next cycle instead, and the packet goes on unharmed. When it fails,
  only ``AUDIT_LINK`` is reported. A double error in the tag fails the
  check. Tags are not scrubbed or written back. Each is written anew when
  its cell is next taken.
- The sweep also ages the cells, as described under Residency limit below.
  A cell owned for longer than the limit is ``AUDIT_AGE``.
- ``PTR_DBE`` and the five audit events raise the buffer's fault. A single
  error in a free-list entry is corrected in the same way as a link.
- A data scrub reads every data row that the writer has filled since its
  cell was taken. A single error is corrected, written back and reported as
  ``DATA_SBE``. A double error is reported as ``DATA_DBE`` and the row is
  left as it is, so the read poisons the packet and reports it again. The
  scrub does not report that row a second time. Rows of free cells and rows
  not yet written are not checked, because they still hold whatever the
  cell held before. Data events carry the row (cell times two plus the row
  in the cell), as for a read.

Each RAM has one read and one write port, shared by a fixed priority. The
rebuild comes first. The free list then serves the prefetch and pushes, the
cell links serve the writer (one write per cell) and the reader (one read
per cell), and the packet links serve the commit and the head fetch. The
sweep and the scrub take only the slots left. The writer takes at most one
cell per two rows and the commit one cell per packet, never in the same
cycle, and the reader or a discard frees at most one cell per cycle, so the
owners never need more than one access per port per cycle. A discard runs in
the reader's place and frees one cell per cycle. With a row every cycle in
and out, the reader reads a cell link at most every other cycle, so the
cell-link scrub visits every entry at least once per 4 x C cycles (C = 256
at an input, 128 at an output). The packet-link scrub and the sweep give the
same bound while at most one cycle in two dequeues a packet or takes a free
cell.

The data scrub never delays the writer or the reader. It reads a row only in
a cycle in which the reader reads none, and never the row that the writer
writes in that cycle. It writes a row back only in a cycle in which the
writer writes no row and the reader does not read that row. A write-back is
dropped if, after the scrub read the row, the writer wrote it or its cell
was freed or taken, so a write that races the write-back always wins. A bit
that flips in the row between the read and the write-back is overwritten by
the corrected row and not reported. The scrub needs three cycles and a free
read slot for each row it checks and one cycle for any other row, so with no
reads it visits every row within 6 x C cycles. The reader of an input buffer can only read rows that the link has
written, one every other cycle, and the reader of an output buffer follows
its link. Under any traffic every row in use is therefore checked at least
once per 16 x C cycles, not counting the time that a write-back or an event
waits. At an input the writer leaves every other cycle free, so a write-back
waits at most one cycle. An event of the data scrub ranks below every other
event of the buffer and waits for a cycle in which no other goes out.

Residency limit
^^^^^^^^^^^^^^^

A timer counts ``RESIDENCY`` units of 4,096 cycles from the last age check,
and the first sweep compare after it runs out is the next age check. A cell
that was owned at one age check and is still owned at the next, with no pop
in between, is reported at that check. Checks are at least the limit apart,
and a sweep takes at most 4 x C cycles, so a cell owned for R cycles is
never reported while R <= 4,096 x ``RESIDENCY`` and is always reported once
R > 2 x 4,096 x ``RESIDENCY`` + 4 x C. A ``RESIDENCY`` of 0 turns the check
off.

The limit must cover the longest time that a legal packet holds a cell. A
packet's cells are owned from its commit until the reader frees them. Each
packet ahead of it in its queue leaves the head within ``HOL_TIMEOUT``
cycles and a few more for the grant or the discard, and at most C packets
are ahead of it. We allow 64 cycles per packet beyond the timeout, which
covers the two ineligible cycles, a request still in the allocator, the read
of a 32-word packet that arrives at link rate and the reader's backlog. A
legal cell is therefore owned for at most C x (``HOL_TIMEOUT`` + 64) cycles,
and with C = 256 for both sides the rule is:

- ``RESIDENCY`` >= (``HOL_TIMEOUT`` + 64) / 16, rounded up.

The default of 4,100 covers the default ``HOL_TIMEOUT`` of 65,535, so a
leaked cell is found within about 350 ms at 96 MHz. Software that lowers
``HOL_TIMEOUT`` may lower ``RESIDENCY`` by the same rule. It must set
``RESIDENCY`` to 0 whenever ``HOL_TIMEOUT`` is 0, because a head that never
times out may hold its cells for any time. Note that a sender that stops
inside a packet while its link stays up keeps that packet's cells owned, and
the check then reports them and flushes the buffer.

Discard cost
^^^^^^^^^^^^

A discard holds the reader for at most cells + 1 cycles, 9 for a packet of
eight cells. The input queues start a granted read ahead of any discard, so
a discard delays a read start by at most 9 cycles however many heads time
out. With ``HOL_TIMEOUT`` at its shortest setting (1), a queue of timed-out
heads keeps the reader discarding whenever no read waits, and in the worst
case every read start then waits behind one discard of eight cells. A
32-word packet then takes 16 + 9 cycles of the reader, 1.28 words per cycle,
which is above the one word per cycle of the output link. One-word packets
get one packet per 10 cycles in the same case, well below the link rate.
``unit-cbuf-discard`` measures 1.26 and 0.10 words per cycle for the two
cases over six packets each.

Reset and every flush write the null codeword into every cell-link and
packet-link entry and each cell's index into the free list, one cell per
cycle, so a buffer is ready C + 1 cycles after ``rst_n`` rises or C cycles
after its flush ends. Random power-up contents of the RAMs have no effect.
A flush loses every packet in that buffer and no other. A packet whose
payload is being read ends with a bad trailer.

Reset and fencing
-----------------

Chip reset
~~~~~~~~~~

Every unit registers ``rst_n`` before any logic, so the switch acts on it a
cycle late. ``rst_n`` has no minimum width. From the second clock edge after
``rst_n`` falls to the second edge after it rises, every control state holds
its reset value. The transmitters then send IDLE, ``phy_retrain_o`` and
``irq_o`` are low and the register block reads its reset values. No APB
access may start while ``rst_n`` is low or in the first cycle after it
rises. In the second cycle after ``rst_n`` rises:

- An APB access may start, and it sees the reset values.
- ``phy_link_up_i`` and the words on ``rx_data_i`` count from this cycle on,
  so a port whose PHY is up starts the INIT exchange, and a received INIT is
  taken and answered.
- The input buffers may still be building their free lists. The limit that a
  port advertises stays 0 until its input buffer is ready, and its first
  nonzero limit goes out at most 513 cycles after ``rst_n`` rises, or with
  the CREDIT sent when the link comes up if that is later. No packet is
  accepted before then, and the words that the partner sent on its old limit
  are ignored until the link is up.

Port soft reset
~~~~~~~~~~~~~~~

While ``PORT_CTRL.RESET`` of port p is set, the receiver, transmitter, flow
control and both queue units of port p are held in reset. Port p sends IDLE,
ignores its receive link and raises no retrain. Its queues, CAMs, markers,
replay buffer and link state are flushed. The registers, counters included,
are not changed. The other ports are affected only where they meet port p:

- Transfers already running from input p end with end-of-packet and a bad
  trailer, so their outputs nullify or drop them.
- Grants from input p that have not started are cancelled. Their cells leave
  the output allowance, and at the output each counts as a packet that
  entered and left its queue at its place in grant order.
- Transfers already granted into output p are drained from their inputs and
  discarded.
- Packets for output p that have not been granted wait at their input queue
  heads, and the allocator grants nothing to or from port p from the second
  cycle of the reset on.
- The output queues of port p enter the reset a cycle after the other units
  of the port and leave it a cycle after them. A packet whose last word the
  transmitter took in the first cycle of the reset is lost with the
  transmitter's state.
- Every input clears the Xoff flag of its SAQs whose turn 0 is p.

The queue heads of input p are shown to the allocator until the end of the
first reset cycle, because they come from flops. The allocator grants
nothing from input p in that cycle or the next, so none of them is taken.

In the first cycle after ``RESET`` is cleared, port p starts the INIT
exchange with resume 0, so its partner restarts its sequences too. The
allocator may grant from input p at once, and into output p as soon as its
output buffer has rebuilt its free list, at most 130 cycles later. A long port reset looks like a dead
link to the partner, which may retrain and, after ``RETRAIN_LIMIT``
retrains, fence its own port.

Fencing
~~~~~~~

While ``PORT_CTRL.FENCE`` of port p is set:

- The receiver of port p refuses every packet (discarded and NAKed without
  the busy bit), so its partner keeps them, and after repeated replays
  retrains and fences its own side. Control words are still taken.
- The allocator grants nothing from input p. Packets in input p's queues are
  discarded at their queue heads.
- Packets at any input for output p are discarded at their queue heads, and
  so are the packets already in output p's queues.
- Every input clears the Xoff flag of its SAQs whose turn 0 is p.

Transfers that were running when the fence was set complete. Every discard
is counted and reported as ``FENCED_DROP``. A packet that a fenced receiver
refuses is counted in ``RX_DISCARDS`` and raises no event. Clearing the
fence needs no link restart.

The cycles below are counted from the register. A fence is set in the first
cycle in which ``PORT_CTRL.FENCE`` holds 1, and it is cleared in cycle C, the
first cycle in which it holds 0 again. A software write changes the bit at
the edge that ends the second access cycle of its APB transfer, so either
cycle is the one after that access cycle. A drop decided before a unit takes
the clear may still be made and reported after C.

The input queues take a fence, of their own port or of an output, and its
clear a cycle late, from the cycle after it is set or cleared, because their
head and header outputs come from flops. A header whose response falls in
the first fenced cycle of its own port is still accepted, and its packet is
discarded at its queue head.

A head whose request is in the allocator is never discarded at once. The
allocator marks a queue busy (``head_busy``) from the cycle after it picks
the queue's head until the cycle of its grant or refusal. An input drops a
head without a transfer only in the cycle after one in which the head was
not busy, not dequeued and shown ineligible, as it was in the cycle before,
and only if the head is still ineligible. The allocator cannot pick the head
in either cycle, so no grant can name it. The drop is reported for the reason
that the head had in the cycle before the drop. A head dropped in cycle C + 1
therefore still raises ``FENCED_DROP``. This is the last cycle in which an
input drops a packet for a cleared fence, whether the fence was of its own
port or of the head's output. A head dropped in the cycle after
``HOL_TIMEOUT`` is set to 0 or raised still raises ``HOL_TIMEOUT``. If output
p is fenced after the allocator has taken a request for it, the allocator
sends the grant to the input with the discard flag (``grant_discard``), from
the cycle after the fence is set up to cycle C. The input drops the packet as
a fenced discard, output p sees no grant, and the packet's cells are taken
back out of the allowance count of their output queue in the same cycle. A
grant into an output that was in reset or not ready in the cycle before is
withdrawn instead, and the packet waits at its head.

The output queues of port p read the register itself, so they take a fence
and its clear with no lag and act on it in exactly the cycles in which
``PORT_CTRL.FENCE`` holds 1. In those cycles no head is picked to be sent,
and a head picked to be sent in the cycle before the fence is set is not
dequeued, so no packet leaves its queue to be sent while the fence holds. A
packet dequeued before then is still sent. Each head whose packet has fully
arrived is picked for a fenced discard in turn, and a head that is still
arriving waits for its end. From cycle C on, heads are picked to be sent
again and none is picked for the fence.

A head picked for a fenced discard is dropped in the next cycle, even if that
is cycle C, and still raises ``FENCED_DROP``. Its discard starts in the cycle
after the drop, or once the buffer's reader is free if it is still reading or
discarding a packet ahead (see Discard cost). The drop is counted in
``OUT_DROPS`` and reported in the cycle after its discard starts, one cycle
later for each drop report that waits ahead of it. At an output with nothing
ahead, a drop is therefore reported in the third cycle after its pick. A head
picked in the last fenced cycle is then dropped in cycle C and reported in
cycle C + 2.

Buffer flush at an input
~~~~~~~~~~~~~~~~~~~~~~~~

When the input buffer of port p reports a fault, the input side of port p
is fenced and flushed. Other ports are not affected.

- From the cycle after the fault, every header is refused with a busy NAK
  and no input queue head of port p is eligible. Requests already in the
  allocator are still granted.
- In the cycle after one in which no request of port p was left in the
  allocator and no head had been eligible for two cycles, the buffer is
  flushed in one cycle. Every packet committed and not yet granted is dropped and
  counted in ``IN_DROPS``, and one ``FLUSH_DROP`` event is reported.
- Packets granted before the flush still send their header beat and end
  with a bad trailer, so the output nullifies or drops them.
- Queue dequeue counts advance as for discards, so markers are reached and
  SAQs drain and are released as usual. CAM entries, Xoff flags and link
  Xoff state are kept, and owed XONs still go out.
- The buffer then rebuilds its free list, one cell per cycle. The available
  cells read 0 until it is ready, and headers are taken again from then on.

Buffer flush at an output
~~~~~~~~~~~~~~~~~~~~~~~~~

When the output buffer of port p reports a fault, the output side of port p
is flushed in the next cycle. Other ports are not affected.

- ``room.ready`` is low from the fault cycle, the cycle before the flush,
  until the buffer has rebuilt its free list and every lost packet has been
  reported. The allocator decides on ``ready`` of the cycle before, so it
  grants nothing into output p from the flush cycle on.
- Every packet in the output is dropped: those in the queues, those dequeued
  and not yet started, and those granted whose beats have not yet arrived.
  The beats of the last are taken and thrown away. Each is reported and
  counted in ``OUT_DROPS``, one per cycle, and one ``FLUSH_DROP`` event is
  reported.
- A packet whose payload is still being read ends with zero words and a bad
  trailer, so the transmitter sends ``END_NULL``. It counts as dropped. A
  packet whose last word had already been read is sent normally.
- Every cell still counted for a packet granted before the flush is freed,
  up to eight cells of one queue in each cycle with no other free (see
  Output SAQ).
- Enqueue and dequeue counts advance for every dropped packet as for a
  discard, so markers are reached and SAQs drain and are released as usual.
  CAM entries, overflow entries, Xoff flags and internal Xoff state are
  kept, and owed internal XONs still go out.

Simultaneous requests
---------------------

Where two requests meet on one entry, count or resource in the same cycle,
the outcome is as follows. The input CAM, the output CAM and the marker table
are written at the end of the cycle, and every decision in a cycle uses the
state at its start together with the bypasses named here.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests in one cycle
     - Outcome
   * - A header in either input lookup cycle matches entry k, and k meets
       the release conditions
     - The header wins. k stays, and a packet committed to k in that cycle
       is counted in it.
   * - First input lookup cycle of a header, and allocation of entry j whose
       prefix the header matches
     - The commit cycle sees j, so the packet goes to j if j is its longest
       match.
   * - Commit cycle of a header, and allocation of entry j whose prefix the
       header matches
     - The packet goes where the old CAM sends it (queue Q) and is counted
       in j's tag, so j starts blocked. Packets committed from the next cycle
       go to j.
   * - Commit into Q, and allocation of j with parent Q
     - Q counts as not empty, so j starts blocked with the tag including
       that packet.
   * - Release of Q, and allocation of j with parent Q
     - j starts unblocked (Q was empty and unblocked), and Q is released.
   * - Q becomes unblocked, and allocation of j with parent Q
     - j uses Q's state at the start of the cycle, so it starts blocked and
       waits for Q.
   * - Internal XOFF names entry k, and k meets the release conditions
     - The XOFF wins. k stays, in Xoff.
   * - A header enters input lookup stage 1 while the previous header is in
       its commit cycle
     - Cannot happen. A packet takes at least four link words, so a header
       enters the lookup only after the previous one has left its commit
       cycle, and a refusal reaches the receiver before it accepts the next
       START.
   * - The allocator picks the head of SAQ k, and k's xoff flag is set in
       the same or a later cycle
     - Eligibility is sampled at the pick, so that request may still be
       granted. Later picks see the flag.
   * - Link XOFF names output entry k, and k meets the release conditions
     - The XOFF wins. k stays, in Xoff.
   * - Two allocations in one input (internal XOFF and detection, or two
       detections)
     - The internal XOFF first, then the lowest output. The others wait a
       cycle.
   * - Output CAM change (allocation, release) and a grant into that output
     - The output shows ``cam_change`` in the cycle at whose end a release
       frees its entry, in every cycle in which it takes a link XOFF (which
       may allocate an entry at its end) and in the cycle after an
       allocation. The allocator makes no grant into that output in the two
       cycles after a cycle with ``cam_change``, which cancels every lookup
       made before the change. Every grant therefore uses the CAM of its own
       cycle, which is also that of the cycle before. A grant in the cycle
       of a release keeps the entry, and one in the cycle of an allocation
       is counted in the new entry's tag.
   * - Grant into output SAQ k, and k meets the release conditions
     - The grant wins. k stays, because the release decided in that cycle
       is checked again in the next one, where the grant makes k busy, and
       a grant into k in that next cycle cancels the free.
   * - Allocation of output entry j, and the marker of j
     - j's parent is found from the CAM in the cycle after the allocation
       and its tag is taken in the cycle after that. No grant goes into the
       output in the three cycles after the allocation, so the tag counts
       every grant made up to the allocation cycle. An entry freed in the
       allocation cycle is not taken as parent, and its own parent serves
       instead.
   * - Grant into output SAQ k, and the free of cells of an earlier packet
       of k
     - ``OUT_XOFF`` and ``OUT_XON`` are compared with the count after both,
       so a count that passes ``OUT_XOFF`` only within the cycle does not
       enter internal Xoff and owes neither an internal XOFF nor an XON.
   * - Release of entry k, and an allocation that needs a free entry
     - k is free only from the next cycle, so the allocation cannot take it
       in the release cycle.
   * - Link XOFF for prefix P, and a grant into that output of a packet that
       matches P
     - The packet enters the queue the old CAM gives and is held at its head
       by the Xoff.
   * - Two inputs pass the allowance check for one output queue
     - Only one is admitted per output per cycle, checked against the count
       that includes every earlier grant.
   * - Grant and head-of-queue timeout on one head
     - The grant wins and the timer restarts.
   * - Output head that can start, and its head-of-queue timeout
     - The start wins. The packet leaves its queue and the timer restarts
       for the next head.
   * - Known-bad head whose head-of-queue timer has run out, with no fence
     - At an input the drop raises ``HOL_TIMEOUT``. At an output it raises
       no event, as for any known-bad head, unless the head waits in an SAQ
       blocked by its marker. There a known-bad head is kept until the SAQ
       is unblocked, so the timeout drops it and raises ``HOL_TIMEOUT``.
       Both sides take the reasons of the cycle before the drop. A fence
       that applies to the head wins over both, and the drop then raises
       ``FENCED_DROP``.
   * - Head-of-queue timeout or fence of an input head whose request is in
       the allocator
     - The head stops being eligible and stays until the request resolves.
       A grant takes it (a grant with the discard flag drops it), and after
       a refusal it is discarded.
   * - Fence of output p, and a grant into p that the allocator has decided
     - From the cycle after the fence is set, the grant goes to the input
       with the discard flag and output p sees no grant. Its cells leave the
       allowance count in that cycle.
   * - Grant of queue q and commit into q
     - Both apply. A packet committed in the cycle cannot be granted in it.
   * - Link XOFF and the third refresh tick of the same output entry or
       overflow entry
     - The XOFF wins and the age restarts.
   * - Link XOFF and link XON for one prefix
     - They cannot meet. Control words arrive one per cycle and are taken in
       order, each on the entries as the word before it left them.
   * - Link XOFF or XON for prefix P, and a flip of one copy of the output
       entry or overflow entry that holds P
     - The other copy holds P, so the word acts on that entry as usual and
       the flipped copy is repaired. An XOFF is not refused and takes no
       other entry.
   * - Link XOFF or XON for prefix P, decided in the cycle in which the
       output entry or overflow entry that holds P is found lost
     - The decision sees the copies as they stood a cycle earlier, so the
       word is taken by that entry and given up with it. The entry is
       reported as ``CAM_LOST``, and the next XOFF for P (at the latest the
       refresh) allocates an entry or enters the overflow table again. An
       XOFF that finds a lost overflow entry and a free CAM entry takes the
       CAM entry, as for any overflow entry.
   * - Commit cycle of a header, and the cycle in which input entry k is
       found lost
     - The header is not refused, because its lookup stage 1 came before
       the loss (see ``CAM_LOST`` in Errors), and it commits on the match of
       stage 1, which saw the copies as they stood a cycle earlier. If that
       match gave k, the packet enters k's SAQ and leaves with it as the SAQ
       drains.
   * - Link XOFF for a prefix in the overflow table, and the release of an
       output entry
     - The XOFF takes the released entry only if the entry was freed before
       the cycle that decides the XOFF. Otherwise the overflow entry keeps
       the prefix and its age restarts.
   * - Rewrite of a failing CAM or overflow copy, and a flip of its source
       copy in the rewrite cycle
     - The entry is lost and reported as ``CAM_LOST`` in that cycle. The
       failing copy takes the value that the source had at the check.
   * - SAQ leaves internal Xoff with an XOFF still owed
     - The XOFF is dropped and the XON is owed.
   * - Input SAQ owes XON while a refresh XOFF is owed
     - The XOFF is dropped and only the XON is sent.
   * - ACK and NAK owed
     - The NAK goes, the ACK is dropped (the NAK acknowledges the same
       packets).
   * - A new ACK or NAK reason in the cycle in which the transmitter chooses
       the owed word, or in the next cycle. A received word gives its reason
       in these cycles when it was on ``rx_data_i`` 3 or 2 cycles before the
       owed word is on ``tx_data_o``.
     - The transmitter reports the word in the next cycle with the sequence
       and busy bit it carried. A reason in the choosing cycle is served by
       the word if the word carried its value. A good END is not served,
       because the word took E before the END moved it, and neither is a
       NAK reason with the other busy bit. A reason in the next cycle is
       never served. Each reason that is not served owes its ACK or NAK
       again, within the rate limits.
   * - An owed NAK goes out while a good END moves E
     - The NAK carries the older E, and the ACK of the new E is owed as
       above. The report ends the owed NAK whatever E it carried, unless a
       NAK reason that the NAK did not serve came.
   * - CHARGE or START sets R in the cycle the transmitter takes a CREDIT
     - The CREDIT carries L computed before the change. The next CREDIT
       carries the new L.
   * - APB write to a counter that is counting
     - See Port counters in Registers: the written value plus the event.
   * - Write of 1 to clear and a new event on the same status bit
     - The event wins and the bit stays set.
   * - Two error events in one cycle
     - The lowest source is captured, and both are counted.
   * - Capture clear and a new error
     - The new error is captured.
   * - Fence set by the RAS block and a software write of 0
     - The fence stays set.
   * - Port reset and a transfer in progress
     - See Port soft reset.
   * - Fence or port reset written, and a grant in the same cycle
     - Both take effect at the ports from the cycle after the APB write. The
       allocator decides on the fence and reset of the cycle before, so a
       grant made in the write's cycle or the next stands and is treated as
       already running. The output queues of the port apply a reset a cycle
       after the other units, so such a grant into the port lands before its
       reset, and a grant from the port is cancelled by its input like one
       made before the reset.
   * - Buffer flush at an output, and a grant into it
     - The output drops ``ready`` in the fault cycle, the cycle before the
       flush, and the allocator makes no grant in the flush cycle. A grant
       made in the fault cycle is already owed and moves to the flush count.
   * - XOFF on the prefix of a header that the output offers to the
       transmitter
     - The header stays offered until the transmitter takes it. The Xoff
       holds only headers not yet offered.
   * - NAK and ACK timeout in the same cycle
     - One replay, from the NAK's sequence.

Timing at unit boundaries
-------------------------

The switch runs on one clock of 10.417 ns (96 MHz) with 0.25 ns of
uncertainty, timed at the slow corner. There is no false path and no
multicycle path. Every port of every unit is in exactly one of three
classes, and a unit synthesized alone is given the budget of its class at
each port.

Signals between units are registered by default. The sending unit drives
such a signal from a register, or through a little logic behind its
registers, and the receiving unit may use the rest of the period. Every
top-level input goes into a register before any logic, and every top-level
output comes from a register. ``rst_n`` is registered in every unit, and
``pc_cbuf`` takes the registered reset of its queue unit, so its ``rst_n`` is
a registered port.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Class
     - Ports
     - Share of the period
   * - Registered
     - Every port between units that is not named below
     - 30% to the sender, 70% to the receiver
   * - Top level
     - Ports of ``pc_switch`` and the unit ports that carry them
     - 33% outside the switch, 67% inside, in either direction
   * - Same cycle
     - The handshakes of the table below
     - As listed

Signals are named as ports of the unit (interface port, then member). At
``pc_alloc`` the ``room`` and ``req`` ports are arrays with one element per
port of the switch.

A same-cycle signal is used by both units in the cycle in which it is
driven, and it is never retimed on one side only. Only the signals of this
table may cross a unit boundary that way, and any other must be added here
with its shares and the reason. The shares are of the period,
and the two shares of a signal add up to 100%. Each side meets its share
less the clock uncertainty.

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 8 8 32

   * - Signals
     - Sender
     - Receiver
     - Sender share
     - Receiver share
     - Reason
   * - ``room.grant_valid``, ``grant_q``, ``grant_src``, ``grant_cells``
     - ``pc_alloc``
     - ``pc_outq``
     - 25%
     - 75%
     - A grant in the cycle in which its output frees an entry keeps that
       entry, and the output counts every grant in the cycle it arrives
       (see Simultaneous requests).
   * - ``req.head_valid``, ``head_eligible``, ``head_out``,
       ``head_route``, ``head_len``
     - ``pc_inq``
     - ``pc_alloc``
     - 35%
     - 65%
     - One queue gets a grant every second cycle, so the next head is
       shown in the cycle after a grant.
   * - ``req.head_busy``, ``grant_valid``, ``grant_q``, ``grant_discard``
     - ``pc_alloc``
     - ``pc_inq``
     - 25%
     - 75%
     - The same rate. The input replaces a granted head from the next
       cycle.
   * - ``pkt.valid``, ``sop``, ``cells`` of ``pc_txpkt_if``
     - ``pc_outq``
     - ``pc_ltx``
     - 30%
     - 70%
     - The transmitter decides a START on the offered header and its
       cells against its room in that cycle.
   * - ``pkt.ready`` of ``pc_txpkt_if``
     - ``pc_ltx``
     - ``pc_outq``
     - 30%
     - 70%
     - A word moves when valid and ready are both high, and both units
       take that decision on the same state.
   * - ``bufstat.avail_cells``
     - ``pc_inq``
     - ``pc_fc``
     - 25%
     - 75%
     - The received count and the free cells of an input buffer move in
       the same cycle.
   * - ``bufstat.promised_cells``
     - ``pc_fc``
     - ``pc_inq``
     - 30%
     - 70%
     - The same pair, seen from the input queues.

The register block drives the port resets (``cfg.port_rst``) from its
``PORT_CTRL`` registers, and beside them the value that each register takes
at the next clock edge (``cfg.port_rst_next``), decoded from the registered
APB write. Both are registered signals. A unit that needs the port reset at
one of its outputs in the reset cycle itself loads ``port_rst_next`` into a
flop of its own, which then equals ``port_rst`` in every cycle. The input
queues do so for their beats to the crossbar, which close a running transfer
and start none in the first cycle of a port reset (see Port soft reset).

The cell buffer ``pc_cbuf`` is a unit of its own inside ``pc_inq`` and
``pc_outq``, and every port of it is registered. Its read outputs
(``rd_valid``, ``rd_row``, ``rd_wmask``, ``rd_last``, ``rd_bad``,
``rd_crc``) come from the head of its output FIFO, which holds rows already
corrected by SECDED, so a queue unit may pass them on to a registered port of
its own in the same cycle. ``rd_bad`` adds one gate for the poison of the
packet's earlier rows. On an idle buffer the first row is offered two cycles
after ``rd_start``.

Registers
---------

.. include:: registers.rst
