The register block is a 32-bit APB4 slave with a 12-bit byte address. Every
register is one aligned 32-bit word, and ``paddr[1:0]`` are ignored. The APB
inputs are registered before any decode, so the slave inserts exactly one
wait state: a transfer takes its setup cycle and two access cycles, and
``pready`` is high in the second access cycle only. ``pready``,
``prdata`` and ``pslverr`` come from flops. ``pready`` is low while the
register block is in reset (see Chip reset), so no transfer completes in
reset. A transfer still pending when the register block leaves reset
completes with ``pready`` in the fourth cycle after ``rst_n`` rises, like one
whose setup cycle is the second cycle after ``rst_n`` rises, and a write then
takes effect after the reset.

Bus behaviour
~~~~~~~~~~~~~

- A write takes effect at the clock edge that ends its second access
  cycle. Byte
  lanes whose ``pstrb`` bit is low are left unchanged, and a write with no
  strobe bit set changes nothing.
- A read returns the value that the register held just before the edge
  that ends the first access cycle. A later change is seen by the next read.
- ``pslverr`` is asserted with ``pready`` for a transfer to an address that
  is not in the map, and for a write to a read-only register. Such a write has
  no effect, and such a read returns zero.
- Reserved bits read as zero and ignore writes, without an error.
- ``pprot`` is ignored, and so is ``pstrb`` on reads.
- Every register is reset by ``rst_n`` only. A port soft reset
  (``PORT_CTRL.RESET``) leaves the registers, counters included, unchanged.

Access types used in the tables:

==== =================================================================
Type Meaning
==== =================================================================
RO   Read only, a write is refused with ``pslverr``
RW   Read and write
W1C  Read, and a written 1 clears the bit, a written 0 has no effect
WC   Read, and any write with a strobe bit set clears the field
==== =================================================================

Address map
~~~~~~~~~~~

=============== ================= ===========================================
Offset          Name              Contents
=============== ================= ===========================================
0x000           ``ID``            Block identification
0x004           ``VERSION``       Register map version
0x008           ``CTRL``          Global enables
0x010           ``IN_XOFF``       Input isolation queue Xoff threshold
0x014           ``IN_XON``        Input isolation queue Xon threshold
0x018           ``OUT_XOFF``      Output isolation queue Xoff threshold
0x01C           ``OUT_XON``       Output isolation queue Xon threshold
0x020           ``CREDIT_WINDOW`` Credit window
0x024           ``REFRESH``       Credit and Xoff refresh period
0x028           ``ACK_TIMEOUT``   Replay timeout
0x02C           ``HOL_TIMEOUT``   Head-of-queue timeout
0x030           ``RETRAIN_LIMIT`` Retrains before a link is declared failed
0x034           ``RESIDENCY``     Cell residency limit of the cell buffers
0x040           ``IRQ_STATUS``    Interrupt status
0x044           ``IRQ_ENABLE``    Interrupt enable
0x048           ``LINK_STATUS``   Link state of every port
0x050           ``ERR_CAP``       First-error capture, code and source
0x054           ``ERR_INFO``      First-error capture, address and syndrome
0x080 + 4 p     ``PORT_CTRL``     Soft reset and fence of port p (0 to 7)
0x100 + 0x40 p  Port counters     Nine counters and ``ISO_STATUS`` of port p, listed below
0x300 + 0x20 p  RAS counts        Five RAS event counts of port p, listed below
=============== ================= ===========================================

Every other offset is unmapped. That includes 0x128 to 0x13C inside each
port's counter block and offsets 0x14 to 0x1C of each port's RAS block.

Identification and configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The thresholds are in 32-byte cells. Configuration registers take effect in
the cycle after the write and can be changed under traffic, with the
restrictions given for each one.

============= ======= ====== ============= =====================================
Register      Bits    Access Reset         Field
============= ======= ====== ============= =====================================
ID            31:0    RO     0x5043_5357   ASCII "PCSW"
VERSION       31:16   RO     0x0001        Major version
VERSION       15:0    RO     0x0000        Minor version
CTRL          0       RW     1             ``ISO_EN``, isolation queue allocation
IN_XOFF       8:0     RW     16            Input SAQ Xoff threshold, also the detection threshold
IN_XON        8:0     RW     8             Input SAQ Xon threshold
OUT_XOFF      8:0     RW     8             Output SAQ Xoff threshold
OUT_XON       8:0     RW     4             Output SAQ Xon threshold
CREDIT_WINDOW 7:0     RW     32            Cells advertised beyond the cells received
REFRESH       15:0    RW     256           Refresh period in cycles
ACK_TIMEOUT   15:0    RW     512           Cycles without an ACK before a replay
HOL_TIMEOUT   15:0    RW     65535         Cycles a queue head may wait before it is discarded, 0 for never
RETRAIN_LIMIT 3:0     RW     4             Replays in a row before a retrain, retrains in a row before a fence
RESIDENCY     15:0    RW     4100          Cycles a cell may stay owned, in units of 4,096, 0 for never
============= ======= ====== ============= =====================================

Notes on the values:

- Clearing ``ISO_EN`` stops new isolation queue allocations only. Queues that
  are in use keep classifying until they are released.
- Each Xon threshold must be below its Xoff threshold. The block does not
  check this.
- ``CREDIT_WINDOW`` must be at least 8 (one packet of the largest size), or
  the largest packets never get credit.
- A ``REFRESH`` of 0 turns the periodic refresh off, which leaves a lost
  CREDIT or XON to the next change of state. CREDIT words keep their
  16-cycle gap whatever the period. ``REFRESH`` must be 0 or at least 16.
- ``ACK_TIMEOUT`` must be at least 64, the ACK round trip at the 14-cycle
  PHY bound. Smaller values, 0 included, replay packets that were not lost.
- A ``RETRAIN_LIMIT`` of 0 turns off both the retrain request and the
  failed-link fence.
- A ``HOL_TIMEOUT`` of 0 turns the head-of-queue timeout off.
- Programming rule: software must keep ``RESIDENCY`` at least
  (``HOL_TIMEOUT`` + 64) / 16, rounded up, and must keep it 0 while
  ``HOL_TIMEOUT`` is 0 (see Residency limit). The register block does not
  enforce this and accepts any pair of values. With a smaller ``RESIDENCY``
  the residency check can report the cells of a legal packet as
  ``AUDIT_AGE`` and flush the buffer. The reset values (65,535 and 4,100)
  keep the rule. A change of ``RESIDENCY`` takes effect from the next age
  check.

Port control
~~~~~~~~~~~~

``PORT_CTRL`` at 0x080 + 4 p controls port p.

===== ====== ===== ===========================================================
Bits  Access Reset Field
===== ====== ===== ===========================================================
0     RW     0     ``RESET``, the port is held in soft reset while this is 1
1     RW     0     ``FENCE``, the port is fenced while this is 1
===== ====== ===== ===========================================================

A soft reset flushes the port's queues, CAM, markers, replay buffer and link
state. When ``RESET`` is cleared the port starts the INIT exchange again, and
the link comes up without resume.

The RAS block sets ``FENCE`` by itself on a failed retrain of port p. An
uncorrectable pointer error sets no fence, because the buffer that found it
is flushed and rebuilt while its side of the port refuses traffic. The bit then stays set until software writes 0. A
fence raised by the RAS block in the same cycle as a write of 0 wins, so the
bit stays 1.

Interrupts
~~~~~~~~~~

``irq_o`` is a level interrupt, high while any bit is set in both
``IRQ_STATUS`` and ``IRQ_ENABLE``. It comes from a flop that is loaded with
the next values of both registers, so it changes at the clock edge at which
they change. Status bits are set by their event whatever the enable, so software
can poll them.

``IRQ_STATUS`` (W1C, reset 0) and ``IRQ_ENABLE`` (RW, reset 0) share one
layout:

====== ================ ======================================================
Bits   Field            Set when
====== ================ ======================================================
0      ``ERR_CAPTURED`` One cycle after the first-error capture (``ERR_CAP``) takes an error
1      ``ERROR``        Any unit reports an error event
15:8   ``FENCE``        The RAS block fences port p (bit 8 + p), at the edge that sets ``PORT_CTRL.FENCE``
23:16  ``LINK_DOWN``    The link of port p leaves the up state (bit 16 + p)
====== ================ ======================================================

If an event sets a status bit in the same cycle as a write of 1 clears it, the
event wins and the bit stays set.

``LINK_STATUS`` (RO) holds in bits 7:0 a 1 for every port whose link is up,
that is, whose INIT exchange has completed. ``LINK_DOWN`` is set at the same
clock edge at which the corresponding ``LINK_STATUS`` bit falls. That happens
on a loss of the PHY link, a retrain, a soft reset of the port, and an INIT
with reply 0 from the link partner while the link is up.

First-error capture
~~~~~~~~~~~~~~~~~~~

The RAS block keeps the first error event after the capture was last cleared.
Later events are counted but not captured. When several units report an error
in the same cycle, the one with the lowest source number is captured. Source
5 p + k is unit k of port p, where k counts the receiver (0), the transmitter
(1), flow control (2), the input queues (3) and the output queues (4). Source
40 is the allocator and source 41 the crossbar.

======== ===== ====== ================================================================
Register Bits  Access Field
======== ===== ====== ================================================================
ERR_CAP  0     W1C    ``VALID``, an error is held. Writing 1 clears the capture
ERR_CAP  13:8  RO     ``CODE``, error code
ERR_CAP  19:16 RO     ``UNIT``, unit code
ERR_CAP  26:24 RO     ``PORT``, port of the source, 0 for the allocator and crossbar
ERR_INFO 15:0  RO     ``ADDR``, unit-specific address (RAM address, sequence, count)
ERR_INFO 23:16 RO     ``SYNDROME``, SECDED syndrome or unit-specific detail
======== ===== ====== ================================================================

All fields other than ``VALID`` read as zero while ``VALID`` is 0. For codes
whose address and syndrome the Errors section does not give, ``ERR_INFO`` is
free. An error
that arrives in the cycle in which a write clears the capture is captured, so
``VALID`` stays 1 with the new error and ``ERR_CAPTURED`` is set again.

Error codes:

==== ==================== ==== ====================
Code Name                 Code Name
==== ==================== ==== ====================
1    ``CW_CRC``           18   ``RETRAIN``
2    ``CW_TYPE``          19   ``RETRAIN_FAIL``
3    ``HDR_CRC``          20   ``CREDIT``
4    ``PAY_CRC``          21   ``BOUND``
5    ``FRAMING``          22   ``ALLOC_REFUSED``
6    ``SEQ_GAP``          23   ``FENCED_DROP``
7    ``SEQ_DUP``          24   ``REPLAY_SBE``
8    ``DATA_SBE``         25   ``REPLAY_DBE``
9    ``DATA_DBE``         26   ``CAM_LOST``
10   ``PTR_SBE``          27   ``AUDIT_POP``
11   ``PTR_DBE``          28   ``AUDIT_PUSH``
12   ``DESC_SBE``         29   ``AUDIT_LOST``
13   ``DESC_DBE``         30   ``FREE_LINK``
14   ``CAM_PARITY``       31   ``FLUSH_DROP``
15   ``HOL_TIMEOUT``      32   ``AUDIT_LINK``
16   ``ACK_TIMEOUT``      33   ``AUDIT_AGE``
17   ``NAK_RX``
==== ==================== ==== ====================

Unit codes: 0 receiver, 1 transmitter, 2 flow control, 3 input queues,
4 output queues, 5 allocator, 6 crossbar.

Port counters
~~~~~~~~~~~~~

Each port has a block of counters at 0x100 + 0x40 p. The traffic counters are
32 bits wide and wrap. Byte counts are 8 bytes per payload word, so headers,
control words and CRCs are not counted.

====== ================ ====== =========================================================
Offset Name             Access Counts
====== ================ ====== =========================================================
0x00   ``RX_PKTS``      RW     Packets accepted by the receiver
0x04   ``RX_BYTES``     RW     Payload bytes of the packets in ``RX_PKTS``
0x08   ``TX_PKTS``      RW     Packets ended on the link, by END or END_NULL
0x0C   ``TX_BYTES``     RW     Payload bytes of the packets in ``TX_PKTS``
0x10   ``RX_DISCARDS``  RW     Packets discarded by the receiver
0x14   ``IN_DROPS``     RW     Packets dropped by the input queues
0x18   ``OUT_DROPS``    RW     Packets dropped by the output queues
0x1C   ``TX_REPLAYS``   RW     Replays started, by NAK, by ACK timeout or by a resume
0x20   ``ERRORS``       WC     Error events of the port's five units, bits 15:0
0x24   ``ISO_STATUS``   RO     Isolation queues in use, see below
====== ================ ====== =========================================================

A counter counts an event in the cycle after the unit reports it. The rules
where a write meets an event are:

- A write to a traffic counter stores the written bytes, and an event counted
  in the same cycle is added to the written value. Writing 0 therefore clears
  the counter without losing an event.
- ``ERRORS`` saturates at 0xFFFF and up to five events can count in one
  cycle. A write clears it, and if events count in the same cycle the result
  is their number.
- Errors of the allocator and the crossbar are counted in no port.

RAS counts
~~~~~~~~~~

Each port has five RAS event counts at 0x300 + 0x20 p. Each counts the
events of its codes from the port's five units, so such an event is counted
there and in ``ERRORS``. The counts are 16 bits wide and follow the rules of
``ERRORS``: they saturate at 0xFFFF, up to five events count in one cycle, and
a write with a strobe bit set clears the count, leaving the number of events
counted in the same cycle.

====== ================ ====== =========================================================
Offset Name             Access Counts
====== ================ ====== =========================================================
0x00   ``HOL_TIMEOUTS`` WC     ``HOL_TIMEOUT``, queue heads discarded by the timeout
0x04   ``CAM_REPAIRS``  WC     ``CAM_PARITY``, CAM entry copies repaired
0x08   ``CAM_LOST``     WC     ``CAM_LOST``, CAM entries with both copies failed
0x0C   ``FLUSHES``      WC     ``FLUSH_DROP``, buffer flushes
0x10   ``AUDIT_FAILS``  WC     ``AUDIT_POP``, ``AUDIT_PUSH``, ``AUDIT_LOST``, ``AUDIT_LINK`` and ``AUDIT_AGE``
====== ================ ====== =========================================================

``FREE_LINK`` is counted in ``ERRORS`` only, because a rewritten link entry of
a free cell does not disturb traffic.

Isolation status
~~~~~~~~~~~~~~~~

``ISO_STATUS`` at 0x124 + 0x40 p shows which CAM entries of port p are in use.
Bit k of a field is set while entry k (SAQ k) is valid, from the cycle after
its allocation to the cycle of its release. A port soft reset clears both
fields, because it frees every entry.

===== ====== ===== =============================================================
Bits  Access Reset Field
===== ====== ===== =============================================================
3:0   RO     0     ``IN_SAQ``, input SAQs in use (input queues 8 to 11)
11:8  RO     0     ``OUT_SAQ``, output SAQs in use (output queues 1 to 4)
===== ====== ===== =============================================================
