Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and
reported the faults they could show. A second review of the revised plan
found six more (D1 to D6), a review of the timing rule found the T
cases, and a review of the register on ``rst_n`` at the top of every unit
found the RS cases. The cases listed as M come from the protocol
models.
Every case below has been fixed in the plan and in the interface
specification. The last column names the protocol model runs and the tests
of ``make test`` that cover each case.

.. list-table::
   :header-rows: 1
   :widths: 5 37 11 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A header hits an empty input SAQ, but its first cell is written two
       cycles later. The SAQ still looks empty in the next cycle and is
       released, so the packet lands in a freed entry. A marker tag taken in
       that window misses a packet already looked up into the parent queue.
     - loss, ordering
     - The input lookup is the commit point. Counts rise in the lookup cycle,
       and a tag counts a commit made in its own cycle.
     - ``port.m`` (M4, M5); ``unit-inq``: commit-cycle assertion in
       ``pc_inq_chk`` and the release-cycle tests; ``fabric-release-race``
       (a header keeps an input SAQ that meets the release conditions)
   * - R2
     - An output SAQ drains while its internal XON waits on the bus behind
       other outputs. It is released, its entry reused, and the XON is lost,
       so an input SAQ stays in Xoff for good.
     - deadlock
     - A SAQ that sent XOFF is released only after its XON has gone out.
       Owed events carry their own prefix.
     - ``unit-inq`` (XON before release), ``unit-outq`` (owed XON reaches
       the bus)
   * - R3
     - Two 9-cell packets from two inputs both pass the allowance check of an
       output SAQ holding 7 cells before either is granted. The SAQ reaches
       25 cells and the output buffer can run out during a crossbar write.
     - bound, loss
     - The allowance is checked in the output stage against the exact count,
       with one admission per output per cycle.
     - ``unit-alloc`` (two inputs race for one SAQ), formal proof
       ``alloc``
   * - R4
     - A spine output gets XOFF p with a free CAM entry but no allowance. The
       allocation is refused and p is recorded nowhere, so packets for p keep
       flowing and the downstream SAQ passes its bound on every refresh.
     - bound
     - An XOFF that cannot get a CAM entry, for any reason, goes to the
       overflow table.
     - ``unit-outq`` (CAM and overflow table full), and
       ``unit-outq`` test ``free_entry_unusable``. An output SAQ's 16-cell
       allowance is fixed, so here a free entry is unusable while its slot
       still owes an internal XON after a port reset. The XOFF goes to the
       overflow table and holds its packets. The test passed on the design
       as it stood. ``fabric-xoff-cam-full`` (an XOFF with the CAM full
       enters the overflow table, and with the table full too the output
       holds every queue until an entry frees)
   * - R5
     - The PHY drops an XOFF. The upstream keeps sending for up to a refresh
       period and the downstream SAQ passes its bound.
     - bound
     - XOFF is also resent with each header that a SAQ in Xoff accepts. The
       excess is now refused at lookup (D6), so the bound holds.
     - ``unit-inq`` (XOFF resent with accepted headers), ``unit-inq``
       bound test (D6)
   * - R6
     - Input 0's pointer sits on DQ[3] while output 3 is full. Stage 1 picks
       DQ[3] every cycle, stage 2 refuses it, and DQ[5] starves.
     - throughput
     - A refused or losing pick moves the pointer past it. A pick refused for
       room is parked until that output's room changes.
     - ``unit-alloc`` (four outputs full, a fifth still served at one
       grant per two cycles)
   * - R7
     - A corrupted header makes the receiver discard three packets that the
       sender has already charged. The replay charges them again, credits
       leak on every such event and the links stall.
     - deadlock
     - START carries the sender's cumulative charge, and the receiver sets its
       received count from every accepted START.
     - ``link.m``; ``unit-link`` (START charge checked, restart after a
       replay double error with flow control in the loop), ``unit-fc``,
       ``fabric-linkerr-single``, ``fabric-linkerr-fabric``
   * - R8
     - Isolation enable is cleared while SAQ k holds packets of flow F. F's
       next packet goes to its DQ and overtakes them.
     - ordering
     - Clearing isolation enable stops new allocations only. Entries in use
       classify until released.
     - ``unit-inq`` (random isolation traffic with isolation enable
       toggled, flow order checked at every grant)
   * - R9
     - Header and trailer stored in cells make a 256 B packet 9 cells. The
       512 B threshold and 64-cycle round trip then give 47 cells, not 40.
     - bound
     - Cells hold payload only, and header and trailer go to a descriptor.
       Then 15 + 16 + 8 = 39 cells.
     - ``unit-cbuf`` (payload-only cells), ``unit-inq`` bound test (peak
       40 cells)
   * - R10
     - With a four-stage allocator, pointers that move only on a grant and
       one pending grant, an input gets one grant per four cycles. For
       one-word payloads that is a speedup of 1.
     - throughput
     - Several requests in flight per input and pending-grant queues at
       inputs and outputs give one grant every two cycles per input.
     - ``unit-alloc`` (0.500 grants per cycle per input from one queue whose
       next head is shown in the cycle after the grant, and from twelve,
       crossbar busy every cycle), ``fabric-one-queue`` (a backlog of
       one-word packets drains from one input queue into an empty output
       at 0.500 packets per cycle, timed by the credit limits at the pins)
   * - R11
     - ACK and CREDIT sent on every change take a word per packet end and
       per cell on the reverse link, which needs more than 100% at 70% load
       with small packets.
     - throughput
     - ACK and CREDIT at most once per 16 cycles each, and they may share a
       word. The replay buffer still covers 64 + 16 + 35 = 115 of 128 words.
     - ``unit-link`` (at least 16 cycles between ACKs and between NAKs, line
       rate with both directions loaded), ``unit-fc`` (CREDIT gap)
   * - D1
     - A new input SAQ k is allocated under SAQ Q, which is empty but still
       blocked behind its own marker. k starts unblocked and its packets
       overtake older packets of the same flow that wait in Q's parent.
     - ordering
     - k starts unblocked only if Q is both empty and unblocked. Otherwise k
       waits until Q is unblocked and Q's dequeue count reaches the tag. The
       output CAM uses the same rule.
     - ``port.m`` (M6); ``unit-inq`` and ``unit-outq`` nested-marker
       tests; ``fabric-nested-prefix``
   * - D2
     - Two link errors in a row. The copies discarded after the first use up
       the credits, so the replay after the second cannot start and the port
       deadlocks.
     - deadlock
     - Before a replay, and every refresh period while it waits for credits,
       the sender sends CHARGE, which needs no credits. The receiver closes
       any open packet as bad and moves its received count forward to the
       charge.
     - ``link.m`` (M3); ``unit-link`` directed test of two lost STARTs
   * - D3
     - The ACK for the last packets of a burst is lost. The sender replays
       on timeout, the receiver discards the duplicates silently, and the
       replay repeats for ever.
     - livelock
     - A discarded duplicate START makes the receiver send its cumulative ACK
       again, within the ACK rate limit.
     - ``link.m`` (M1, M2); ``unit-link`` directed test of a lost last
       ACK
   * - D4
     - A port is reset while one of its inputs is sending a packet into
       another port, which is left holding half a packet.
     - corruption
     - Transfers from the reset input end with end-of-packet and bad, its
       pending grants are cancelled with their counts, transfers into the
       reset output are drained and discarded, and only ungranted packets
       for it are held.
     - ``unit-inq`` and ``unit-outq`` port resets under traffic,
       ``unit-outq`` cancelled grants, formal proof ``xbar``,
       ``fabric-port-reset``, ``fabric-port-reset-markers`` (markers
       outstanding at inputs and at the output)
   * - D5
     - An output SAQ sends its internal XOFF once, naming the last sender.
       Another input that also feeds it is never named and keeps the queue
       full.
     - target miss
     - While an output SAQ is in Xoff, every packet it admits owes the
       internal XOFF again, naming that packet's input. Owed XOFFs are
       merged per input.
     - ``unit-outq`` test of two inputs feeding one output SAQ
   * - D6
     - A replay brings the good copy of a packet whose bad copy still holds
       cells in the input SAQ, which passes 1,280 B with no XOFF lost.
     - bound
     - A packet that would take its input SAQ past 40 cells is refused before
       enqueue and NAKed with the busy bit. It stays in the upstream replay
       buffer. Busy NAKs do not count towards a retrain.
     - ``unit-inq`` bound test (the SAQ peaks at 40 cells)
   * - C2
     - Head H of DQ[5] has a request in the allocator when its head-of-queue
       timeout expires, or output 5 is fenced. H is discarded and the next
       head takes its place, so the grant for H sends a packet charged at
       the wrong size or reads freed cells.
     - bound, loss, reorder
     - An input drops a head only after it has been ineligible for two
       cycles with no request in flight. A grant that comes first wins, and
       a grant to an output fenced meanwhile carries a discard flag, so the
       input drops that head and the allocator returns its cells.
     - ``unit-inq`` (timeout with a request in flight that is then refused
       or granted, grant in the timeout cycle, grant to a fenced output),
       ``unit-alloc`` (busy heads at every grant, drops marked around the
       request, fence with a request in flight, eligibility withdrawn before
       a fence, exact fill afterwards)
   * - C3
     - Header H of flow F commits to an empty DQ[3] in the second lookup
       cycle, in the cycle in which SAQ k, whose prefix matches F, is
       allocated. The marker's empty test misses H, k starts unblocked, and
       F's next packet leaves from k before H.
     - reorder
     - An allocation in the commit cycle counts that cycle's commit to the
       parent in its tag and its empty test, so k starts blocked. An entry
       set or freed in the first lookup cycle is folded into the registered
       match vector.
     - ``unit-inq`` lookup allocation test (allocation in the commit cycle
       and in the first cycle)
   * - C5
     - A parity error hits a prefix bit of input SAQ 2 while it is in Xoff.
       The entry stops matching, its internal XON finds nothing, and every
       header on the port is refused until the head-of-queue timeout throws
       the SAQ's packets away.
     - hang, loss, target miss
     - Each entry is held in two parity-checked copies, and a failing copy
       is rewritten from the other. If both fail, the entry stops matching
       and leaves Xoff, headers are refused busy while its SAQ drains, its
       owed XON goes out with the prefix that its XOFF carried, and it is
       freed.
     - ``unit-inq`` repair test (one copy flipped, then the other) and lost
       entry test (both copies flipped)
   * - C1
     - An output buffer is full. The first cell c of packet A is read and
       freed while A's later cells are still being sent. Packet B commits,
       takes c and writes its trailer into descriptor c, so A ends with B's
       CRC-32 on every replay.
     - loss
     - The reader takes the trailer from the descriptor RAM at the read
       start, before cell 0 can be freed. A packet read behind its writer
       takes the trailer from the writer at END, and no other packet can
       commit into cell 0 before that END.
     - ``unit-cbuf`` C1 test at both sizes (B is checked to take A's first
       cell). It passed on the buffer as it stood before the free list moved
       to a RAM.
   * - C4
     - A link entry holds a double error from random power-up contents or an
       upset. The port is flushed and rebuilt, but nothing rewrites the
       entry, so every audit sweep flushes the port again while the cell is
       free.
     - repeated loss
     - Reset and every rebuild write the null codeword into every cell-link
       and packet-link entry. The scrub rewrites a double error in a free
       cell's entry and reports ``FREE_LINK``, which is not a fault.
     - ``unit-cbuf`` C4 test at both sizes, from random macro contents. It
       failed on the buffer as it stood (invalid entries after the rebuild,
       no ``FREE_LINK``).
   * - T1
     - Output SAQ 2 is empty. The allocator checks a grant for it in cycle
       t. If the grant is registered on its way, the output sees nothing in
       t+1 and releases SAQ 2, and the grant lands in a freed or reused
       entry. A SAQ allocated in t+1 takes its marker tag without that
       packet. A grant checked just before a flush, fence or reset lands
       inside it.
     - loss, reorder
     - Grants keep their cycle against the output. An output release is
       decided from registers, shown as ``cam_change`` in the next cycle,
       in which the allocator makes no grant into that output, and applied
       at the end of that cycle only if the SAQ is still empty, so a grant
       of the decision cycle keeps it. A new entry's parent and tag are
       taken in the two cycles after its allocation, in which no grant is
       made. A flush drops ``ready`` in its own cycle and the grant of the
       cycle before is moved to the flush count. Since the allocator
       decides on the output state of the cycle before, a grant in the
       ``cam_change`` cycle also cancels the free, ``ready`` falls in the
       fault cycle ahead of the flush, and the output queues apply a port
       reset a cycle after the register block.
     - ``unit-outq`` test ``grant_release`` (grants at every offset
       around a release, a new SAQ and a buffer flush, with a check that
       every free is announced a cycle ahead and leaves nothing owed).
       On the output queues as they stood it found every release
       unannounced, because the release was decided with the grant of
       its own cycle. ``unit-alloc`` (CAM change a cycle ahead of the
       write, fence in flight), formal proof ``alloc``
   * - T2
     - A link has a room of one cell. The transmitter starts A, but the room
       that reflects A's charge reaches the output a few registers later,
       and the head select offers B on the old room. B starts on credits it
       does not have, and the replay room can lag the same way.
     - protocol error, retrain
     - A room may lag on returns, never on its spender's own charges. The
       transmitter offers both rooms from flops, less the header it holds
       and the charges that ``tx_room`` does not show yet, and never chooses
       a START in the cycle after another.
     - ``unit-link`` own-room test: an output model that picks its next
       head in the cycle after a header is taken, on scarce credits, with a
       check every cycle that neither room counts a taken header as free.
       It passed on the transmitter as it stood, which took the header only
       after its START.
   * - T3
     - An input has 8 free cells and 8 promised. A SAQ release returns 40
       cells, and an internal XOFF asks for a new entry in the same cycle in
       which flow control raises its limit from the new figure. Both spend
       the same 40 cells, so the upstream is promised cells that are
       reserved.
     - loss of credit, port fenced
     - The received count and the available cells move in the same cycle.
       The input decides both spenders. Flow control is shown 40 cells
       fewer in the write cycle of an allocation, and the reserve is checked
       against the promised cells and against what flow control may have
       promised from the figures of the two cycles before.
     - ``unit-inq`` one-spender test (a release into a nearly full buffer,
       an internal XOFF 0 to 5 cycles later, a flow-control model with a
       255-cell window). It failed on the single-cycle allocation at offsets
       2 and 3, with 40 cells promised beyond the free cells.
   * - T4
     - An internal XOFF names input 3 at t and the matching XON follows at
       t+1. With a two-stage allocation the entry is written only at the end
       of t+1, the XON finds nothing, and the SAQ and its reserve are never
       freed.
     - hang
     - The write cycle matches the request against the internal XOFF and
       XON of its own cycle and checks the CAM again, which already holds
       the entry written in the cycle before. Reserve and marker tag are
       taken in the write cycle. ``port.m`` models the second cycle (M12,
       M13).
     - ``unit-inq`` allocation events test (XON and a repeated XOFF in the
       cycle after the allocating XOFF, two prefixes in consecutive cycles,
       room for one reserve, a header of the flow 1 cycle before to 2
       cycles after the XOFF). It passed on the single-cycle allocation.
   * - T5
     - The transmitter takes header H in the cycle in which the output,
       seeing an Xoff on H's prefix, withdraws it, so H is started and
       charged and also held at its queue head, padded with IDLE for the
       whole Xoff, and may go out twice. Level requests cleared by a done
       pulse lose a change made in the cycle the word went out (the last
       ACK, the final credit limit).
     - duplicate, stall
     - The taker decides. The output applies the Xoff hold before a header
       is offered and never withdraws an offered header. The transmitter
       takes packet words and flow-control words into skid buffers against
       a registered ready. It reports each ACK and NAK with the value it
       carried, and the receiver clears its request only if the value is
       still the one owed. A CREDIT keeps the limit of the cycle it was
       taken.
     - ``unit-outq`` test ``offer_hold`` (XOFF while a header is offered
       and not taken) and the output checker's hold assertion, which the
       output queues as they stood passed. ``unit-link`` level-value test:
       150 bursts in both directions with the ports' own flow control, then
       the last ACK and credit limit on each wire against the packets ended
       and the received count. It passed on the design as it stood, where
       the done pulse came in the same cycle.
   * - RS1
     - The PHY is up and ``rst_n`` rises, or ``PORT_CTRL.RESET`` is cleared.
       The rule "4 cycles after the first cycle with ``phy_link_up_i``
       high" puts the first INIT a cycle or more before the units, which
       still ignore the PHY, can send it.
     - spec gap
     - The port ignores ``phy_link_up_i`` while ``rst_n`` is low, in the
       first cycle after it rises and while ``PORT_CTRL.RESET`` is set. The
       first INIT follows 4 cycles after the first cycle in which the PHY
       is up and not ignored.
     - ``unit-link-first-init`` (from ``rst_n`` and from
       ``phy_link_up_i``). The port soft reset case is not run.
   * - RS2
     - An APB transfer is pending across a chip reset. "Completes in the
       second cycle after its first access cycle out of reset" reads as one
       cycle later than the register block, which takes the transfer as new
       when it leaves reset.
     - spec gap
     - Such a transfer completes with ``pready`` in the fourth cycle after
       ``rst_n`` rises, like one whose setup cycle is the second.
     - No test drives a transfer across a chip reset.
   * - RS3
     - The partner stays in reset, or the PHY stays down, for 600 cycles
       after ``rst_n`` rises. No credit limit can go out within the 513
       cycles that Chip reset states, and a partner that missed a one-cycle
       reset still sends on its old limit.
     - spec gap
     - The first nonzero limit goes out within 513 cycles or with the
       CREDIT sent when the link comes up, if that is later, and words sent
       on the old limit are ignored until the link is up.
     - ``fabric-reset-pulse`` (a one-cycle reset under traffic from
       partners that stay up). The late PHY is not run.

Model counterexamples
---------------------

Each protocol model has constants that turn off one design rule, and each
such run must fail. The traces below are the shortest the models found. They
are written as tests so that the testbenches check the same cases on the
RTL. M1 was found against the first version of the receiver rules, which
took the words after a skipped duplicate START as framing errors.

.. list-table::
   :header-rows: 1
   :widths: 5 30 35 30

   * - #
     - Failing case and rule
     - Stimulus
     - Expected outcome
   * - M1
     - The header and payload of a discarded duplicate are data outside a
       packet, so every duplicate raises a framing error, a NAK and a
       discard. Rule: a duplicate is skipped up to its END (Link layer,
       Receiver). Model: ``link.m``.
     - Link test. Send packets 0 to 3 and drop the ACK that covers packet 3,
       so the sender replays packet 3 after its ACK timeout.
     - The receiver reports ``SEQ_DUP`` once, no ``FRAMING`` and no NAK, and
       sends ACK 4 within 16 cycles of the replayed START. Packet 3 is
       delivered once.
   * - M2
     - Without the ACK owed for a duplicate, a lost ACK at the end of a
       burst makes the sender replay for ever (D3). Model: ``link.m`` with
       ``DUP_ACK`` off fails its liveness property.
     - As M1, and drop the first ACK 4 as well.
     - A second ACK 4 follows the next replayed START. The replays stop and
       the retrain counter does not reach ``RETRAIN_LIMIT``.
   * - M3
     - Without CHARGE before a replay, two lost words leave the sender with
       no credits for its own replay (D2). Model: ``link.m`` with
       ``CHARGE_RESYNC`` off fails its liveness property.
     - Link test with ``CREDIT_WINDOW`` 8. Send 8-cell packets and drop the
       START of packet n and then the START of its first replay.
     - Every replay begins with CHARGE carrying the sender's charge, the
       receiver's next CREDIT covers the replay, and every packet is
       delivered once in order.
   * - M4
     - Counts that rise a cycle after the commit let an empty SAQ be
       released while a packet is on its way to it (R1). Model: ``port.m``
       with ``COMMIT_AT_LOOKUP`` off.
     - ``pc_inq`` test (``unit-inq``, model cases). Cycle 0: internal XOFF
       for o.x naming this input (a new SAQ in Xoff). Cycle 1: internal XON
       for o.x, and a header of route o.x in lookup stage 1. Cycle 2: the
       header in stage 2. Cycles 3 and 4: idle.
     - The header is committed to the new SAQ in cycle 2, and the SAQ stays
       allocated until that packet has left the input.
   * - M5
     - A release that wins over a lookup hit in the commit cycle commits the
       packet to a freed entry. Model: ``port.m`` with
       ``HIT_WINS_RELEASE`` off.
     - ``pc_inq`` test (``unit-inq``, release test). Cycle 0: internal XOFF
       for o.x naming this input. Cycle 1: internal XON for o.x, and a
       header of route o.x in stage 1. Cycle 2: the header in stage 2, in
       the cycle in which the empty SAQ meets every release condition.
     - The packet is committed to the SAQ, the SAQ is not released in cycle
       2, and it is released only after the packet has left.
   * - M6
     - A new SAQ that starts unblocked because its parent is empty, while
       the parent is still blocked, overtakes older packets of its flow (D1).
       Model: ``port.m`` with ``PARENT_UNBLOCKED`` off.
     - ``pc_inq`` test with the allocator held off. A packet of route o.x
       into DQ[o]. Detection on DQ[o] (SAQ for o, blocked behind DQ[o]).
       Internal XOFF for o.x naming this input (SAQ for o.x under the empty,
       blocked SAQ for o). Internal XON for o.x and a second packet of route
       o.x. Then let the allocator grant freely.
     - The SAQ for o.x stays blocked until the first packet has been
       granted from DQ[o] and the SAQ for o is unblocked. The two packets
       leave in order.
   * - M7
     - A SAQ allocated while a header is in lookup stage 1 is missed by the
       stale match vector, so the header goes to DQ[o] and the flow's next
       packet in the new SAQ overtakes it. Model: ``port.m`` with
       ``RECOMPUTE_NEW_ENTRY`` off.
     - ``pc_inq`` test (``unit-inq``, model cases). Cycle t: a header of
       flow F (route o.x) in stage 1 and an internal XOFF for o.x naming
       this input. Cycle t+2: internal XON. Cycle t+4: the next header of F.
     - The first header is committed to the new SAQ in cycle t+1, and the two
       packets leave in order.
   * - M8
     - An allocation in the commit cycle of a matching header takes a tag
       and an empty test without that commit, so the new SAQ starts
       unblocked and reorders the flow (C3). Model: ``port.m`` with
       ``TAG_SEES_COMMIT`` off.
     - ``pc_inq`` test (``unit-inq``, lookup allocation test). Cycle t: a
       header of F in stage 1. Cycle t+1: it commits to DQ[o] while an
       internal XOFF for o.x allocates a SAQ. Cycle t+2: internal XON.
       Cycle t+3: the next header of F.
     - The new SAQ starts blocked with a tag that counts the first packet,
       and it is unblocked only after that packet has been granted.
   * - M9
     - A SAQ released while a header in stage 1 matches it leaves stage 2
       with a match bit for a freed entry. Model: ``port.m`` with
       ``STAGE1_HOLDS_ENTRY`` off.
     - ``pc_inq`` test (``unit-inq``, release test). Cycle 0: internal XOFF
       for o.x. Cycle 1: internal XON. Cycle 2: a header of route o.x in
       stage 1 while the empty SAQ meets every release condition.
     - The SAQ is not released in cycles 2 and 3, the header commits to it
       in cycle 3, and the SAQ is released after the packet has left.
   * - M10
     - A SAQ released while its link XON is still owed loses the XON, and
       the upstream holds the prefix in Xoff for good. Model: ``port.m``
       with ``XON_BEFORE_RELEASE`` off fails its liveness property.
     - ``pc_inq`` test (``unit-inq``, XON test). Fill a SAQ to the Xoff
       threshold, hold off flow control, then drain the SAQ to empty.
     - The SAQ is released only in a cycle after flow control has taken
       its XON.
   * - M11
     - A head discarded by its timeout while its request is in the
       allocator lets the grant find no head, or the next head (C2). Model:
       ``port.m`` with ``BUSY_HOLDS_DISCARD`` off.
     - ``pc_inq`` test (``unit-inq``, timeout test) and ``unit-alloc``.
       The timeout expires in the cycle in which the allocator picks the
       head, and the grant is held for three cycles, then made (second
       run: refused).
     - No discard while ``head_busy`` is high. On the grant the packet is
       transferred and no timeout is counted. On the refusal the head is
       discarded once, no earlier than the next cycle.
   * - M12
     - An internal XOFF for o.x arrives in the write cycle of an allocation
       for o.x. Its first cycle saw no entry, so it makes a second request,
       and without a second check the next write cycle gives o.x two entries.
       Model: ``port.m`` with ``REQUEST_RECHECKED`` off.
     - ``pc_inq`` test (``unit-inq``, allocation events test). Internal XOFF
       for a new prefix in two consecutive cycles.
     - One entry holds the prefix, in Xoff.
   * - M13
     - An internal XON for o.x arrives in the write cycle of the allocation
       that its XOFF started. The new entry starts in Xoff with no XON left
       to clear it. Model: ``port.m`` with ``EVENTS_MEET_REQUEST`` off.
     - ``pc_inq`` test (``unit-inq``, allocation events test). Internal XOFF
       for a new prefix, internal XON for it in the next cycle.
     - The new entry is never shown in Xoff after the XON's cycle, and it is
       released with its reserve.
