Iwate-SW interface specification
================================

Iwate-SW is a 32-port lossless cut-through fabric switch. Each port has a
1,024-bit beat interface to its PCS for each direction and a link-up input.
Packets are forwarded from unicast forwarding tables that can return up to four
options per destination, buffered at the input, and sent on eight data virtual
lanes (VLs) and one management lane. You manage the switch through a 32-bit
APB3 port. Everything runs on one clock, ``i_clk``, at 450 MHz. The PCS
interfaces and APB are synchronous to it.

This document says what you see at the ports and registers. The internal
organization is described in the Iwate-SW architecture document.

Build options
-------------

The top module ``iw_switch`` has three parameters.

=============== ======= ===========================================================
Parameter       Default Meaning
=============== ======= ===========================================================
``NUM_PORTS``   32      Number of external ports, 2 to 32.
``ADAPTIVE_EN`` 1       0 removes adaptive routing. Every packet then uses its own
                        table entry only and is deterministic.
``RETRY_EN``    1       0 removes link-level retry. LSNs are sent as zero, no ACK or
                        NAK is sent or acted on, and a packet with a CRC error is
                        dropped and counted.
=============== ======= ===========================================================

The shipped builds are the default build and the base build with
``ADAPTIVE_EN = 0`` and ``RETRY_EN = 0``.

Ports
-----

Per-port signals are packed arrays indexed by port number, for example
``i_rx_data[p]`` is the 1,024-bit data of port ``p``.

=================== ====== ================ ==========================================
Port                Dir    Width            Description
=================== ====== ================ ==========================================
``i_clk``           in     1                Core clock, 450 MHz.
``i_rst_n``         in     1                Synchronous active-low reset of the
                                            whole block.
``i_rx_valid``      in     P                A beat is present.
``i_rx_start``      in     P                First beat of a packet.
``i_rx_end``        in     P                Last beat of a packet.
``i_rx_bytes``      in     P x 8            Valid bytes in the beat, from byte 0.
``i_rx_data``       in     P x 1024         Beat data. Byte k is ``data[8k+7:8k]``.
``i_link_up``       in     P                The PCS has a link.
``o_tx_valid``      out    P                A beat is offered.
``o_tx_start``      out    P                First beat of a packet.
``o_tx_end``        out    P                Last beat of a packet.
``o_tx_bytes``      out    P x 8            Valid bytes in the beat, from byte 0.
``o_tx_data``       out    P x 1024         Beat data.
``i_tx_ready``      in     P                The PCS takes the offered beat.
``i_psel``          in     1                APB select.
``i_penable``       in     1                APB enable.
``i_pwrite``        in     1                APB write.
``i_paddr``         in     20               APB byte address. Bits 1:0 are ignored.
``i_pwdata``        in     32               APB write data.
``o_prdata``        out    32               APB read data.
``o_pready``        out    1                APB ready.
``o_pslverr``       out    1                APB error.
``o_irq``           out    1                Level interrupt.
=================== ====== ================ ==========================================

Receive beat interface
~~~~~~~~~~~~~~~~~~~~~~

A beat is taken in every cycle in which ``i_rx_valid`` is high. The receive
side has no back-pressure. A packet starts on a beat with ``i_rx_start`` and
ends on a beat with ``i_rx_end``. Both are high on a single-beat packet. Idle
cycles (``i_rx_valid`` low) may occur inside a packet and between packets.
``i_rx_bytes`` must be 128 on every beat but the last, and 4 to 128 in steps of
4 on the last. Any other pattern is a framing error (see `Receive errors`_).
``i_rx_start``, ``i_rx_end``, ``i_rx_bytes`` and ``i_rx_data`` are ignored
while ``i_rx_valid`` is low.

The PCS may leave at most ``MAX_RX_IDLE`` (8) idle cycles inside one packet,
counted in total from its first beat to its last. A packet that keeps this
rule can be forwarded by cut-through, and its timing never causes the switch to
end it early. A packet with more idle cycles is still received, and one of two
things happens to it:

* If the switch has not yet committed it to an output, it waits for its last
  beat and is then forwarded whole. Its latency grows accordingly.
* If it was already committed, it is forwarded whole if every beat arrives in
  time. Otherwise the switch ends it on its output with a short final beat and
  a stomped CRC, and counts it once in ``RD_UNDERRUN`` of its input port.

Transmit beat interface
~~~~~~~~~~~~~~~~~~~~~~~

A beat is transferred in a cycle in which ``o_tx_valid`` and ``i_tx_ready``
are both high. While ``o_tx_valid`` is high and ``i_tx_ready`` is low, every
``o_tx_*`` output holds its value. The switch may leave idle cycles inside a
packet. ``o_tx_bytes`` follows the same rule as ``i_rx_bytes``.

Link up
~~~~~~~

``i_link_up`` low means the PCS has no link. While it is low, the port's
transmit side offers nothing and its receive side ignores ``i_rx_valid``.
A packet in progress when it falls is truncated (see `Failover and lifetime`_). When it
rises, the port runs the link init handshake before it carries data.

APB
~~~

The APB port follows the AMBA APB3 protocol. Every access takes at least two
cycles. A register access completes after at most 3 wait states (``o_pready``
low in the access phase). Forwarding-table accesses can hold ``o_pready`` low
longer (see `Forwarding-table access`_). An access to an unmapped address, a write to a
read-only register or a read of a write-only register completes with
``o_pslverr`` high and has no effect. Read data of an unmapped address is 0.

Wire format
-----------

Packets
~~~~~~~

A packet is 64 to 4,160 bytes long, a multiple of 4, and occupies 1 to 33
beats. It starts on a beat boundary. Every packet begins with an 8-byte local
header in bytes 0 to 7 and ends with a 4-byte CRC. The header is read as a
64-bit value ``H`` from bytes 0 to 7, least significant byte first, so
``H = data[63:0]`` of the first beat.

========== ======= ===================================================================
Field      Bits    Meaning
========== ======= ===================================================================
KIND       0       0 data packet, 1 link control beat.
VL         4:1     Virtual lane: 0 to 7 data, 15 management. Others are invalid.
SL         8:5     Service level.
LEN        19:9    Packet length in 4-byte words, header and CRC included (16 to
                   1,040).
LSN        31:20   Link sequence number, modulo 4,096. Zero without retry.
DLID       47:32   Destination local identifier.
SLID       63:48   Source local identifier.
========== ======= ===================================================================

The CRC is CRC-32 with the IEEE 802.3 polynomial as zlib computes it
(reflected, initial value and final XOR all ones) over every byte of the packet
before the CRC. It is stored in the last 4 bytes, least significant byte
first. The CRC is recomputed on every hop because VL and LSN are rewritten.
A stomped CRC is the correct CRC XOR ``0xFFFFFFFF``. A packet with a stomped
CRC is known bad and is never delivered as good.

A packet of L bytes costs ``ceil(L / 64)`` credits (blocks of 64 bytes), so
1 to 65. Both ends charge credit from LEN, not from the bytes that arrive.

Management packets travel on VL 15, are at most 256 bytes (LEN up to 64), are
not flow controlled and are always routed deterministically.

Link control beats
~~~~~~~~~~~~~~~~~~

A link control beat is one 64-byte packet with KIND = 1. Its header has VL 0,
SL 0, LEN 16, LSN 0, DLID 0 and SLID 0. Its body is a 244-bit value ``C`` at
bits 307:64 of the beat (``C = data[307:64]``). Every other bit before the CRC
is zero. The CRC is in bytes 60 to 63. Control beats are not sequenced, not
replayed and not charged against credit. A control beat with a bad CRC is
ignored and counted.

============== ========= ============================================================
Field          Bits of C Meaning
============== ========= ============================================================
INIT           0         The sender is in INIT or CONFIRM.
INIT_ACK       1         The sender has received the partner's INIT (CONFIRM or ACTIVE).
ACK_VLD        2         ACK_LSN is valid.
NAK_VLD        3         NAK_LSN is valid.
LIMIT_VLD      4         LIMIT is valid.
RESYNC_VLD     5         SENT and RESYNC_TAG are valid.
(reserved)     7:6       Zero.
EPOCH          15:8      Zero, ignored on receipt.
ACK_LSN        27:16     The receiver's next expected LSN: every data packet before it
                         was accepted.
NAK_LSN        39:28     The receiver's next expected LSN, asking for replay from it.
RESYNC_TAG     51:40     The LSN the sender will give its next new data packet.
LIMIT[v]       63+12v:   Absolute credit limit of data VL v (v = 0 to 7), 12 bits,
               52+12v    modulo 4,096.
SENT[v]        159+12v:  Blocks sent on data VL v, 12 bits, modulo 4,096.
               148+12v
============== ========= ============================================================

Flow control
------------

Each data VL is flow controlled with absolute credit limits in 64-byte
blocks. The receiver advertises LIMIT[v] = blocks received on VL v plus the
credit it has promised on VL v and not yet seen used. The sender keeps, per
VL, the last limit received and the blocks it has charged, and sends a packet
only if the packet's credits fit within limit minus charged, all modulo 4,096.
A credit is always backed by a whole 128-byte buffer cell, so a sender that
uses all of its credit never causes a drop. A receiver offers at most 2,047
blocks of credit on one VL. The management lane has no credit and is dropped
when its receive region is full.

The switch counts blocks received on a VL from LEN: without retry on every
data packet that passes the header checks, with retry on every packet that
passes the header checks and is accepted in sequence with a good CRC. A packet
that fails the header checks adds nothing to blocks received, also when it is
accepted in sequence, because it is never written and uses no credit.
Resynchronization corrects the blocks that its sender charged for it.

Control beats are sent between packets: at least every ``CTL_INTERVAL``
cycles, as soon as an advertised limit has moved by more than
``CTL_THRESHOLD`` blocks since the last control beat, and, with retry, at once
for a NAK. Every control beat of an active port carries LIMIT and RESYNC.

Resynchronization corrects blocks that were charged by the sender and never
counted by the receiver, for example for a packet whose header was corrupted.
SENT[v] is the number of blocks of data packets sent on VL v before the control
beat, first transmissions only. Without retry, a receiver sets its blocks
received on VL v to SENT[v] on every control beat with RESYNC_VLD. With retry,
it does so only when its committed expected LSN equals RESYNC_TAG (see
`Link-level retry`_).

Link init handshake
-------------------

Every port runs a link init handshake, with and without retry. A reset of one
end restarts both ends exactly once: the reset end through its own DOWN state,
and its partner on the first INIT beat without INIT_ACK that it receives while
ACTIVE. The rules below were checked by the link protocol models (see Link
protocol models) with either end reset at any point, over channels that keep
beats in order but lose or corrupt any of them. The models let control beats
go at any time, so they hold for any control-beat interval and NAK rate limit,
but they do not check those timings.

A port is in one of four states. ``LINK_STATE`` shows CONFIRM as INIT.

======= ======================== =====================================================
State   Control beats sent       Behaviour
======= ======================== =====================================================
DOWN    none                     ``i_link_up`` is low, the port or the block is in
                                 reset, ``PORT_RESET`` is set, or the quiet time has
                                 not passed. Nothing is sent. While ``i_link_up`` is
                                 low, or the port or the block is in reset, every
                                 received beat is ignored. In the quiet time a data
                                 packet is dropped and counted as DISC_BAD_HDR, a
                                 control beat is not acted on, and receive errors
                                 are counted.
INIT    INIT = 1, INIT_ACK = 0   The port restarted and has not yet received the
                                 partner's INIT. It sends no data.
CONFIRM INIT = 1, INIT_ACK = 1   The port has received the partner's INIT and waits
                                 for the partner to confirm its own. It sends no data.
ACTIVE  INIT = 0, INIT_ACK = 1   The port sends data within its credit.
======= ======================== =====================================================

A port restarts when it enters INIT, from DOWN or from ACTIVE. It then flushes
its replay buffer (counted as DISC_FLUSH), sets its next LSN and its committed
and speculative expected LSNs to zero, zeroes its credit, its blocks received
and its SENT counts, and leaves the NAK state. The input buffer keeps its
packets on a restart from ACTIVE, and they drain as usual. A reset discards
them (DISC_RESET). Packets committed to the port before it left ACTIVE still
reach its transmit side after the restart. Each of them is discarded there and
counted as DISC_FLUSH, also when the port is ACTIVE again by then, because
their credit was charged in the session that ended.

A restart also drops every beat that the transmit side issued before it and
has not yet sent. The only exception is a beat already offered on
``o_tx_valid`` and waiting for ``i_tx_ready``, which holds and is sent (see
`Transmit beat interface`_). A packet cut this way ends without its end beat,
as at a reset, and the partner, which has restarted, drops it. Every packet
that loses a beat at a restart is counted once as DISC_FLUSH, by the replay
buffer's flush if it holds an LSN.

A port leaves DOWN for INIT once ``i_link_up`` has been high, and the reset
released, for the quiet time. The quiet time must be at least the round trip
of the link: the time from this port's transmit pipeline to the partner's
receive logic, plus the partner's time to answer with a control beat, plus
that beat's time back to this port's receive logic. Every beat sent before the
reset, and every beat that the partner sent before it took those, has then
arrived or been lost. The quiet time is therefore a per-link value that
software must be able to raise for long links. It must also be at least 48
cycles, so that every packet committed to the port before it went DOWN has
reached it and been discarded (see `Failover and lifetime`_). The port takes a
``LINK_QUIET`` below 48 as 48, and it also stays DOWN until every packet
committed to it has reached its transmit side.

Control beats are sent in INIT and CONFIRM at least every ``CTL_INTERVAL``
cycles, and in ACTIVE as described under Flow control. A port that enters
ACTIVE sends a control beat before its first data packet, and it starts no
data packet, management packet or replay until that beat has been sent. An ACTIVE port that
receives INIT with INIT_ACK sends a control beat at the next packet boundary,
so that a partner in CONFIRM becomes ACTIVE without waiting for the interval.

A control beat with a good CRC moves the port as follows. The beat takes effect
at its own tail verdict, in order with the data packets before it.

======== ================= ==========================================================
State    Beat received     Action
======== ================= ==========================================================
DOWN     any               Ignored.
INIT     INIT_ACK only     Ignored. It is a beat of the partner's previous session.
INIT     INIT              Take LIMIT. Go to CONFIRM.
INIT     INIT and INIT_ACK Take LIMIT. Go to ACTIVE.
CONFIRM  INIT_ACK only     Go to ACTIVE, then apply the beat as an ACTIVE port does.
CONFIRM  INIT              Take LIMIT and stay. It is a copy of the partner's INIT.
CONFIRM  INIT and INIT_ACK Take LIMIT. Go to ACTIVE.
ACTIVE   INIT_ACK only     Apply LIMIT, and with retry ACK, NAK and RESYNC.
ACTIVE   INIT and INIT_ACK Take LIMIT and stay. It is a late copy of the partner's
                           CONFIRM.
ACTIVE   INIT              The partner has restarted. Restart, take LIMIT and go to
                           CONFIRM.
any      neither           Ignored and counted as CTL_BAD. A correct partner never
                           sends it.
======== ================= ==========================================================

Data packets received in INIT, in CONFIRM or in the quiet time of DOWN are
dropped and counted as DISC_BAD_HDR. This drops every packet of the partner's previous session,
because the partner sends its new INIT beats before its new data on the same
in-order link.

A control beat reaches the link state only after its verdict, so the data
packet right behind the beat that makes a port ACTIVE would otherwise be
judged in the old state. A data packet whose first beat arrives outside
ACTIVE while a control beat ahead of it, with INIT and INIT_ACK or with
INIT_ACK in CONFIRM, still waits to take effect is therefore written into the
input buffer and judged at its own verdict. It is kept if the port is ACTIVE
after the control beats ahead of it. Otherwise it is dropped as a bad packet
and counted as DISC_BAD_PKT.

The handshake needs no epoch. A port sends INIT without INIT_ACK only before
it has received the partner's INIT, and the link keeps beats in order, so
after a port has received INIT_ACK from a partner, a later INIT without
INIT_ACK always comes from a new restart. The quiet time removes the beats of
the session before a reset. A counter of finite width could not replace the
quiet time, because a reset port forgets its own counter. EPOCH is sent as
zero and ignored.

Link-level retry
----------------

With ``RETRY_EN = 1``, every data packet, management packets included, gets an
LSN modulo 4,096 and a copy of it is kept in a 64 KB replay buffer of 512
beats until it is acknowledged. Fewer than 512 packets are ever outstanding,
less than half the LSN space.

Sender
~~~~~~

#. Replay room is charged when a packet is committed, with the packet's
   beats, and when a management packet is queued. A commit is made only if
   its beats fit in the room free at the start of its cycle. Beats returned
   by an ACK in a cycle can be charged from the next cycle. A packet is
   charged for the beats of its LEN. When a packet is cut short, the room of
   the beats it did not send is returned in the cycle after its last beat is
   sent, and its credit stays charged. A management
   packet from ``MTX_DATA`` is charged for the beats of its ``MTX_CTRL``
   length while it waits to be sent. The start of each outstanding packet is
   kept in a table of 512 entries indexed by LSN, so the room offered to the
   allocator is never more than 511 minus the packets charged or outstanding,
   and it is zero while 511 are. The allocator can make several commits
   against one value of the room, and each takes at least one beat of it.
#. A data packet gets the next LSN at its first transmission, when its first
   beat is written into the replay buffer. A replayed packet keeps its LSN.
#. A beat with ACK_VLD acknowledges every outstanding packet before ACK_LSN.
   The distance from the oldest outstanding LSN to ACK_LSN, modulo 4,096, must
   not exceed the number of outstanding packets. The ACK releases that many
   packets and returns their beats to the replay room. A beat with NAK_VLD
   does the same with NAK_LSN and then requests a replay. An ACK_LSN or
   NAK_LSN outside the window is ignored and counted as CTL_BAD. A correct
   partner never sends one.
#. A replay is also requested when no ACK has released a packet for
   ``REPLAY_TIMEOUT`` cycles while packets are outstanding.
#. A requested replay starts at the next packet boundary, never inside a
   packet. It sends every outstanding packet from the oldest one, in order,
   and then continues with new packets. A request during a replay restarts it
   at the next packet boundary. A control beat may be sent between any two
   packets, also between replayed ones. From the request to the end of the
   replay no new packet is started, management packets included, and the
   output is unavailable to the allocator. A ``REPLAY_TIMEOUT`` of 0 disables
   the timeout.
#. The replay buffer is a one-port RAM. Beats of first transmissions are
   written as they are sent, and a replay only reads it, so the two never
   meet because new packets wait while a replay runs.
#. A replayed beat with a single-bit error is corrected. A double-bit error in
   the data of a replayed beat stomps that packet, which the receiver then
   accepts in sequence as bad, so the link moves on without it. A double-bit
   error in the header word of a packet's first beat, or in the stored start,
   end, byte count or stomp of any beat, leaves no LSN, LEN or framing to send,
   so the port restarts its link as after a reset: it goes to DOWN, waits the
   quiet time and runs the link init handshake. Its outstanding packets are
   counted as DISC_FLUSH.
#. The credit of a VL is its last LIMIT minus the blocks charged since the
   port restarted, modulo 4,096. A packet is committed only with credit for
   all its blocks. LIMIT is taken from every control beat that the handshake
   table accepts.
#. SENT[v] counts the blocks of first transmissions on VL v since the port
   restarted, up to the control beat. RESYNC_TAG is the LSN that the next new
   data packet will get.
#. A restart, a ``PORT_RESET`` and the first cycle of DOWN flush the replay
   buffer. Every packet that was outstanding is counted once as DISC_FLUSH,
   and ``DISC_COUNT`` takes the whole flush in one step, however many packets
   it holds. Nothing is stored or acknowledged while the port is DOWN, so the
   flush at the restart that ends DOWN finds the buffer empty (see `Failover
   and lifetime`_).

Receiver
~~~~~~~~

The receiver keeps a committed expected LSN E (every packet before it was
accepted) and a speculative expected LSN S, which assumes that every packet
still waiting for its verdict is good.

#. At a data packet's first beat, the packet is in sequence if its LSN equals
   S, and S then advances by one. Otherwise it is out of sequence, and it is
   not written into the input buffer.
#. The tail verdict is known ``VRD_LAT`` cycles after the last beat, in the
   order of arrival. A stomped CRC takes priority over length, runt, giant and
   framing errors, so a stomped packet is never bad, even when truncated.
#. At its verdict, an in-sequence packet that is good or stomped is accepted.
   E advances by one and blocks received by the packet's blocks. A stomped
   packet is forwarded as bad or dropped as described under Receive errors.
#. At its verdict, a bad packet, in sequence or not, is dropped. Every data
   packet whose first beat arrived before or in that cycle and whose verdict
   is still pending becomes out of sequence. S is set to E. A NAK is sent at
   once and the receiver enters the NAK state. A bad packet that was out of
   sequence at its first beat is counted as DISC_SEQ. One that was written is
   counted as DISC_BAD_PKT, or forwarded with a stomped CRC if it was already
   committed.
#. At its verdict, a good or stomped packet that is out of sequence is dropped
   and counted as DISC_SEQ. One that was written into the input buffer before
   it became out of sequence is dropped there, or forwarded with a stomped
   CRC if it was already committed. It is ahead if its LSN minus E, modulo
   4,096, is 1 to 2,047, and behind otherwise. An ahead packet starts the NAK
   state with a NAK if the receiver is not in it, and otherwise repeats the
   NAK, at most once every ``CTL_INTERVAL`` cycles. A behind packet is a
   duplicate of an accepted one and causes no NAK.
#. The input buffer can refuse a data packet at its first beat, when the
   packet's VL has no credit for it or the buffer is being reset, and it then
   counts the packet as DISC_NO_CREDIT or DISC_RESET. A refused packet that is
   still in sequence at its verdict is not accepted, and it is handled as a bad
   packet for the sequence: every packet still waiting for its verdict becomes
   out of sequence, S is set to E, and a NAK is sent at once. It is not
   counted again. A management packet dropped because the management region is
   full (DISC_MGMT_FULL) is accepted in sequence and lost, because the
   management lane has no credit and a replay would meet the same full region.
#. The receiver leaves the NAK state when it accepts a packet.
#. Every control beat of an ACTIVE port has ACK_VLD set, with ACK_LSN equal to
   E at the start of the cycle in which the beat is assembled. A NAK is the
   same beat with NAK_VLD set and NAK_LSN equal to ACK_LSN. A NAK requested in
   the cycle a beat is assembled is carried by that beat, so one bad packet
   never causes two NAK beats.
#. At the verdict of a control beat with RESYNC_VLD, blocks received on VL v
   is set to SENT[v] if E equals RESYNC_TAG. No other condition applies.
   Packets still waiting for their verdict arrived after the control beat,
   so they carry RESYNC_TAG or later and are not in SENT. A control beat with
   a bad CRC is ignored and does not change the sequence of data packets.
#. A data packet that fails the header checks (VL or LEN invalid, or a
   management packet over 256 bytes) while the port is ACTIVE takes its place
   in the sequence like any other data packet. It is never written into the
   input buffer or forwarded, it adds nothing to blocks received, and it is
   counted once, as DISC_BAD_HDR at its first beat, whatever its verdict. Its
   verdict does not check LEN, so with a good or stomped CRC and no framing,
   runt or giant error it is accepted in sequence and no NAK is sent. A data
   packet whose first beat arrives while the port is not ACTIVE stays outside
   the sequence, unless it follows a control beat that makes the port ACTIVE
   (see `Link init handshake`_).

Without retry, LSN is sent as zero, ACK_VLD and NAK_VLD are zero, every data
packet that passes the header checks is counted, and RESYNC applies on every
control beat with RESYNC_VLD that an ACTIVE port takes.

Control beat fields
~~~~~~~~~~~~~~~~~~~

============== ===================================================================
Field          Meaning
============== ===================================================================
INIT           The sender is in INIT or CONFIRM and sends no data.
INIT_ACK       The sender has received an INIT beat from this partner since it
               last restarted, so it is in CONFIRM or ACTIVE.
ACK_VLD        Set on every beat of an ACTIVE port with retry. ACK_LSN is valid.
NAK_VLD        A NAK. NAK_LSN is valid. Only set together with ACK_VLD.
LIMIT_VLD      Set on every beat in INIT, CONFIRM and ACTIVE.
RESYNC_VLD     Set on every beat of an ACTIVE port. SENT and RESYNC_TAG are valid.
EPOCH          Zero. Ignored on receipt.
ACK_LSN        The receiver's committed expected LSN. Every data packet before it
               was accepted.
NAK_LSN        Equal to ACK_LSN. The sender replays go-back-N from this LSN.
RESYNC_TAG     The LSN that the sender will give its next new data packet.
LIMIT[v]       Blocks received on VL v since the receiver restarted, plus the
               credit it has promised on VL v and not yet seen used, modulo 4,096.
               In INIT and CONFIRM, blocks received is zero.
SENT[v]        Blocks of first transmissions on VL v since the sender restarted,
               up to this beat, modulo 4,096.
============== ===================================================================

Notes for verification
~~~~~~~~~~~~~~~~~~~~~~

DISC_FLUSH counts every packet flushed from the replay buffer at a restart or
when the port enters DOWN. Some of them may have been accepted by the
partner, when the packet or its ACK was in flight at the flush, so DISC_FLUSH is an upper bound on the
packets lost at a restart. No packet is lost without being counted there.
DISC_FLUSH also counts the packets discarded at a port that is DOWN (see
`Failover and lifetime`_), and each of those is lost.

Directed tests for the retry logic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each test runs two ports back to back through link channels that can delay,
drop and corrupt single beats. Each test checks that the packets accepted at
the receiving port are, per sender session, in order without gaps or
duplicates, that every packet not delivered was counted, that no packet finds
its input without credit, that a port sends no data after its INIT beats until
it has sent a control beat of ACTIVE, and that both ports end ACTIVE.

=========================== ================================================================
Test                        Stimulus and expected result
=========================== ================================================================
``init_ignores_active``     Reset one port right after it sends its first data packet while
                            the partner keeps sending ACTIVE beats. The reset port must stay
                            in INIT until it takes the partner's INIT, and the partner must
                            restart exactly once.
``init_lost``               Drop, for a few control intervals, every beat with INIT that one
                            port sends after it has entered CONFIRM. That port must stay in
                            CONFIRM, sending INIT with INIT_ACK, neither port may become
                            ACTIVE, and both must become ACTIVE once the beats pass.
``init_copy``               Deliver several INIT beats with INIT_ACK after a port went
                            ACTIVE. It must not restart.
``quiet_time``              With one port ACTIVE and its partner in CONFIRM, reset the ACTIVE
                            port while its first data packet and a control beat are in flight,
                            on a link whose round trip equals the quiet time. No ACK may fall
                            outside a window, and each port restarts once.
``flush_in_flight``         Reset the sending port with packets in flight. Every packet is
                            either accepted once or counted as DISC_FLUSH, and possibly
                            both.
``stomp_truncated``         Send a packet cut short with a stomped CRC. It must be accepted
                            in sequence as bad, and later packets must flow.
``resync_behind_drop``      Drop a data packet that the receiver, still in CONFIRM, does
                            not accept, and deliver the RESYNC beat behind it. Blocks
                            received must not change, and credit must never exceed the free
                            cells.
``bad_then_good``           Corrupt the last beat of a 2-beat packet and follow it back to
                            back with a 1-beat packet. The second packet must be dropped as
                            DISC_SEQ and accepted after the replay.
``bad_verdict_same_cycle``  Time the next packet's first beat to arrive in the cycle of a
                            bad verdict. That packet must be dropped and replayed.
``ack_before_verdict``      Force a control beat while a packet waits for its verdict, then
                            corrupt that packet. ACK_LSN must not cover it.
``resync_after_bad``        Send a RESYNC beat right behind a corrupted packet so that its
                            verdict meets the replay's first beat. Blocks received must not
                            change.
``replay_mid_packet``       Deliver a NAK, and separately let the replay timeout expire,
                            while a 2-beat packet is on the wire. The replay must start
                            after its last beat.
``refused_at_admission``    Let the receiving port's input buffer refuse about one start
                            beat in 25. No refused packet may be accepted, and every packet
                            must be accepted once and in order after its replay.
``small_no_ack``            Commit one-beat packets while every ACK is dropped. The sender
                            must stop at 511 packets outstanding, with no replay room shown.
``room_at_commit``          Commit two 2-beat packets in consecutive cycles with 3 beats of
                            room free. The second commit must wait for an ACK, and the
                            replay buffer must never overflow.
``nak_lost_wrap``           Let the window span LSN 4,095 and LSN 0, corrupt LSN 4,095 and
                            drop its NAK. The replay timeout must recover, and every packet
                            must be accepted once and in order.
=========================== ================================================================

Forwarding
----------

The forwarding table has 16,384 entries for LIDs 0 to 16,383. Each entry holds
a valid bit and an output port, 0 to ``NUM_PORTS - 1``, or ``NUM_PORTS`` for the
local management port. A data packet whose DLID is 16,384 or above is
discarded as having no route.

Adaptivity
~~~~~~~~~~

The global setting A (``CFG.ADAPTIVE``, 0, 1 or 2) divides the LID space into
aligned blocks of 2^A identifiers. A DLID whose low A bits are zero is routed
deterministically on its own entry. Any other DLID is routed adaptively over
all 2^A entries of its block, which are its candidates. Management packets
always use their own entry. With ``ADAPTIVE_EN = 0``, A is taken as 0
whatever the register holds. The destination block of a packet is its DLID with
the low A bits cleared.

Candidate removal
~~~~~~~~~~~~~~~~~

At lookup, a candidate is removed when its entry is invalid or has an
uncorrectable ECC error, its output port has ``i_link_up`` low or is held in
per-port reset, or its mapped VL is not enabled on that output. If no candidate
is left, the packet is discarded with the reason of the first candidate in
table order (DISC_INVALID, DISC_DOWN or DISC_LOCAL_DATA). For a data packet, a
candidate that names the local port is removed, with the reason
DISC_LOCAL_DATA. A packet keeps the candidates read
at its lookup. A table block rewritten later does not change packets already
looked up.

VL mapping
~~~~~~~~~~

A data packet leaves on the VL given by its output port's SL-to-VL table
(``SL2VL``) for its SL. Each candidate is mapped with its own output's table.
A mapped VL of 8 to 15, or a VL whose bit is clear in the output's
``VL_ENABLE``, removes the candidate. Management packets stay on VL 15.

Selection
~~~~~~~~~

An adaptive packet leaves on one of its candidates. The switch chooses among
the candidates whose output is up, is not replaying, and has enough credit on
the candidate's mapped VL for the whole packet, and prefers the one with the
most credit. Ties go to a rotating pointer. Which candidate is taken is
otherwise free.

Local management port
~~~~~~~~~~~~~~~~~~~~~

Management packets whose entry names port ``NUM_PORTS`` are delivered to the
management receive queue, which holds eight packets. A packet that finds the
queue full is dropped and counted as DISC_LOCAL_FULL at its input port.

Order
-----

A deterministic packet never passes an older packet from the same input port,
VL and destination block, of either class. Deterministic packets of one flow
(source, destination and SL) therefore leave in order. Adaptive packets may
pass and be passed by any other packet. Packets from different inputs, or on
different VLs of one input, have no order between them.

Output arbitration
------------------

Each output chooses among the packets granted to it by VL. The management lane
goes first. Then the high-priority table and the low-priority table are served
in the usual weighted round-robin scheme. Each table has 16 entries of (VL,
weight), with the weight in 64-byte units. An entry of weight 0 is skipped.
After the high-priority table has sent ``HIGH_LIMIT`` times 4 KB while
low-priority packets wait, one low-priority packet is sent. A ``HIGH_LIMIT``
of 255 means no limit, and a ``HIGH_LIMIT`` of 0 lets one low-priority packet
go after every high-priority packet. A data VL in neither table is sent only
when no VL of either table can send. The weights and the limit count each packet as its
length rounded up to whole 64-byte units, so a 65-byte packet counts as
128 bytes.

Over any period in which every VL in the tables has packets waiting, the
64-byte units each VL receives follow the table weights within one largest
packet of the period per table pass. For VLs with the same mix of packet sizes
their bytes follow the weights just as closely. A pass of a table carries at
least the sum of its weights, and the passes of the two tables are counted
apart. A pass cut by the start or the end of the period can leave a VL short or
ahead by up to its own weight, so each end adds the VL's weight to the
tolerance.

Credit starvation
~~~~~~~~~~~~~~~~~

A packet is committed to an output only when the credit of its VL there covers
the whole packet. Smaller packets from other inputs could otherwise take every
credit that the partner returns and keep a larger packet waiting until it is
discarded. The switch prevents this with reservations.

Each input tracks one data packet at a time that none of its candidates has
credit for and that has no older packet of its input VL and destination block
left to send, taking its VLs in turn. Once the tracked packet has been held
back for ``STARVE_CYCLES`` (256) cycles, it reserves the output and mapped VL
of its first candidate in table order among those whose output was up,
ACTIVE, not replaying and not busy sending when tracking began. For a
deterministic packet that is its only candidate. While the reservation holds,
no other data packet is committed to that output on that VL, so the VL's
credit grows as the partner returns it, and the reserved packet is committed
once the credit covers it. The other VLs of the output and the management
lane are served as before, under the rules above. Each output and VL holds
one reservation at a time, and packets that wait for it take it in turn over
the input ports.

A reservation ends when its packet is committed, on any of its candidates, or
discarded, when its input or output port is reset, when the output's link
goes down, and after ``RESERVE_CYCLES`` (512) cycles. Tracking ends on the
same events. A packet whose reservation ran out is tracked again only after
the input's other VLs that wait for credit have had their turn, and it can
reserve again only after every other input that waits for the same output and
VL has reserved it. A packet that the partner's credit can never cover, for
example one larger than the cells the partner's input buffer can hold for its
VL, is never sent, and until it is discarded it closes its VL at the output
for up to ``RESERVE_CYCLES`` of every ``STARVE_CYCLES`` + ``RESERVE_CYCLES``
cycles.

For a data packet P with no older packet of its input VL in the switch, whose
candidates' outputs stay available and on whose input no other packet is
short of credit or tracked, the bounds below hold. They count cycles of
``i_clk``.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Event
     - Bound
   * - Tracking of P starts, if no candidate has credit for it
     - 17 cycles after P's first beat arrives
   * - P reserves its output and VL
     - ``STARVE_CYCLES`` + 2 cycles after tracking starts, if no other input holds or waits for that output and VL
   * - Other data packets on the reserved VL
     - None is committed to the output from 2 cycles after the reservation until P is or the reservation ends.
   * - P is committed
     - 8 cycles after the first cycle in which the VL's credit (its last LIMIT minus the blocks charged, see `Flow control`_) covers P, if no other VL of the output has packets waiting, P is the only packet waiting at its input, and the reservation still holds
   * - The reservation ends
     - 2 cycles after P's commit or discard, a reset of either port, the output's link falling, or ``RESERVE_CYCLES`` after it began

A packet that waits for an output and VL that other inputs hold or wait for is
served after at most ``NUM_PORTS`` - 1 reservations of others, each lasting
at most ``RESERVE_CYCLES``.

Discards and counters
---------------------

Every packet the switch takes in is either sent once on an output, delivered
once to the management receive queue, or discarded and counted once. A packet
forwarded with a stomped CRC is also counted at its input, as a receive error
or in ``RD_UNDERRUN``, unless a reset or a fatal error of its input cut it
short.
Each port counts discards by reason in ``DISC_COUNT[reason]``.

====== ================== ==================================================================
Reason Name               Event
====== ================== ==================================================================
1      DISC_BAD_PKT       The packet's tail verdict was bad (CRC, length, runt, giant,
                          framing or truncation) and it had not been committed to an output.
                          A packet committed before its verdict is forwarded with a stomped
                          CRC instead.
2      DISC_BAD_HDR       KIND, VL or LEN invalid, a management packet over 256 bytes, or
                          a data packet received while the link is not ACTIVE.
3      DISC_SEQ           With retry, a data packet out of sequence or after a bad one.
4      DISC_NO_ROUTE      DLID of 16,384 or above.
5      DISC_INVALID       The entry is invalid or uncorrectable.
6      DISC_DOWN          Every candidate was removed for a down port, a port in reset or a
                          disabled VL.
7      DISC_LOCAL_DATA    A data packet routed to the local port.
8      DISC_NO_CREDIT     A packet arrived without credit or found no free cell.
9      DISC_MGMT_FULL     The management region of the input buffer was full.
10     DISC_HOQ           The packet was head of its lane for longer than ``HOQ_LIMIT``.
11     DISC_LIFETIME      The packet was in the switch for longer than ``LIFETIME``.
12     DISC_STRANDED      Every candidate of the packet is in the drain state.
13     DISC_FLUSH         A packet flushed at an output: aborted in flight by a link drop or a
                          restart, flushed from the replay buffer at a link drop or a restart, or
                          committed to the output and discarded there because the port was
                          DOWN when it arrived or had restarted since the commit. Counted at
                          the output port.
14     DISC_RESET         A queued or committed packet discarded by a reset of its input
                          port before its first beat left the input.
15     DISC_LOCAL_FULL    The management receive queue was full.
====== ================== ==================================================================

Receive errors
~~~~~~~~~~~~~~

====================== ===========================================================
Error                  Action
====================== ===========================================================
CRC error              Without retry, drop and count. With retry, NAK and drop.
                       If the packet had been committed, it is forwarded with a
                       stomped CRC instead.
Stomped CRC received   Count as STOMP_RCVD and treat as a bad packet. With retry
                       it is accepted in sequence. The stomped CRC is checked
                       before the length, runt, giant and framing checks, so a
                       stomped packet that is also short counts only as
                       STOMP_RCVD and is never NAKed.
Length error           LEN does not match the bytes received. As a CRC error.
Runt, giant            Fewer than 64 or more than 4,160 bytes. As a CRC error.
Framing error          A start inside a packet, a beat outside a packet, a
                       byte count that breaks the rule above, or a packet cut
                       short by a link drop. As a CRC error. A beat outside a
                       packet is ignored.
Bad KIND, VL or LEN    Drop and count DISC_BAD_HDR. With retry the packet keeps
                       its place in the sequence (see `Link-level retry`_).
Control beat bad CRC   Ignore and count as CTL_BAD.
====================== ===========================================================

A bad packet counts once, in the first that applies of STOMP_RCVD, FRAMING,
GIANT, RUNT, LEN and CRC.

The switch never writes more beats of a packet into its buffer than LEN
allows. Beats beyond that are dropped and the packet is bad. Its tail verdict
follows the last beat written, and its error is counted once its last beat
has arrived: as a framing error if its beats break the framing rules, as a
giant if it is over 4,160 bytes, and otherwise as a length error.

ECC
~~~

Forwarding-table entries, input-buffer cells, next pointers, descriptors,
replay-buffer beats and staging-FIFO beats carry SECDED check bits. A
single-bit error is corrected, counted and logged. A double-bit error in a
table entry removes that candidate. A double-bit error in buffer, staging or
replay data stomps the packet, except in the parts of a replayed beat that
carry its header or framing, which restart the link (see `Link-level retry`_).

Each output has a staging FIFO between the crossbar and its transmit side, and
the local management port has one more. A beat read from a staging FIFO with
errors is counted once, as ECC_SINGLE or ECC_DOUBLE of the output port, and
logged with SOURCE 4. The management port's FIFO has no counters, so its
errors are logged with PORT ``NUM_PORTS`` and raise the interrupt causes
without being counted. A double-bit error in a staging FIFO stomps the
packet. If it falls in the bits that carry the beat's framing, length, VL or
source, the packet ends at that beat with a stomped CRC, and the rest of it is
not sent.

A double-bit error in a next pointer, free list or descriptor is fatal for the
port, because its buffer can no longer trust its lists. The pointer read with
the error is never followed. From the next cycle the port's buffer admits no
packet, offers no queued packet to the allocator and frees no cell. A packet
it is sending through the crossbar ends with a short final beat and a stomped
CRC. Every packet committed on it whose first beat has not yet left is sent as
its first beat alone, ended with a stomped CRC, so its output's credit and
replay room are settled as for any packet cut short. The port sets its bit in
``FATAL``, raises interrupt cause 2 and holds its link down, so the other ports
handle it as a link down. The error is counted once, as ECC_DOUBLE. A packet
that still reaches the buffer is dropped and counted as DISC_NO_CREDIT. To
recover, set and then clear the port's bit in ``PORT_RESET``. The packets it
still holds are then discarded and counted as DISC_RESET, ``FATAL`` clears,
the free lists are rebuilt and the link init handshake runs. The other ports
are not affected.

Failover and lifetime
---------------------

When ``i_link_up`` of a port falls, the switch stops allocating packets to it
within 4 cycles. Its transmit side offers nothing while the port is DOWN. It
drops the packet in flight, so the partner sees a packet cut short, which it
treats as a framing error. Packets that were committed to the port before
allocation stopped still reach its transmit side, which discards each of them.
Every packet dropped or discarded this way is counted once as DISC_FLUSH at
this port, and none of them is sent after the link comes back. Adaptive
packets keep their other candidates.

With retry, the replay buffer is flushed in the first cycle of DOWN, and
every packet that holds an LSN is counted then: a first transmission cut
short by the drop, a packet that left whole and waits for its ACK, and a
packet whose replay was requested or running. Each of them is counted within
``HOQ_LIMIT`` ticks plus 64 cycles of the link going down, whether or not the
link returns. The flush at the next link init finds the buffer empty and
counts nothing, so every packet lost at the drop is counted exactly once. A
packet that the partner accepted but whose ACK had not arrived is counted as
well, as at any flush.

The time base counts ticks of ``TIME_PRESCALE + 1`` cycles. A port whose link
has been down for ``HOQ_LIMIT`` ticks enters the drain state. Every packet
queued for a drained port alone is discarded and counted as DISC_STRANDED
within ``HOQ_LIMIT`` ticks plus 64 cycles of the link going down, however many
are queued. New arrivals for it are discarded at lookup as DISC_DOWN. A packet
that has been head of its lane for ``HOQ_LIMIT`` ticks is discarded as
DISC_HOQ, and one that has been in the switch for ``LIFETIME`` ticks and is not
yet committed as DISC_LIFETIME. A limit of 0 disables it. When the link comes
up, the drain state ends and the link init handshake runs.

Reset and initialization
------------------------

``i_rst_n`` low for at least one cycle resets all control state. After it
rises, the forwarding tables are swept to invalid (4,096 cycles) and the
buffer free lists are built (at most 512 cycles). ``STATUS.INIT_DONE`` rises
when both are finished. Until then every port treats its link as down and an
access to ``FT_DATA`` holds ``o_pready`` low. Every other register answers in
the first cycle after reset. Register contents return to their reset values.

A bit of ``PORT_RESET`` holds that port's receive link, lookup, buffer, ordering
window and transmit link in reset. Its configuration registers and counters are
not reset. While the bit is set, the port accepts nothing from its PCS and
sends nothing. When the bit is cleared, the free lists are rebuilt and the port
runs the link init handshake with its partner.

As an input, the reset port keeps none of its packets. Depending on how far
each packet had gone when the reset took hold, it has one of these outcomes:

* A packet whose last beat had already left the input is sent whole.
* A packet whose first beat had left the input and whose last beat had not ends
  at its output with a short final beat and a stomped CRC. It is not counted at
  this switch, and the next hop counts it as a stomped packet.
* A packet committed to an output whose first beat had not left the input is
  cancelled. Nothing of it is sent, its output gets back the credit and replay
  room charged for it, and it is counted as DISC_RESET.
* A queued packet that was not committed is discarded and counted as
  DISC_RESET.

As an output, the reset port takes no new packets. Packets committed to it
before the reset, from any input, still reach its transmit side, which
discards each of them and counts it as DISC_FLUSH at this port. The packet it
was sending is cut short without an end beat. Packets queued for it at other
inputs are handled as for a link down.

Other ports see the reset port as down from the write that sets its bit until
the write that clears it. A packet whose
first beat arrives 8 or more cycles after the access phase of the setting
write has the port removed as a candidate, and one that arrives 8 or more
cycles after the clearing write keeps it. From then on the port is handled as
a link that has just come up. Packets for it wait in their queues while the
handshake runs and leave once it is ACTIVE. With retry, the packets held in
its replay buffer are flushed and counted as DISC_FLUSH at the port, as at any
link init, so a packet that the partner had already taken may be both
delivered and counted.

Concurrent requests
-------------------

=============================================== ====================================================
Requests that meet                              Outcome
=============================================== ====================================================
A table write and a lookup of the same entry     The lookup sees the whole entry, old or new. A
                                                 packet whose first beat arrives 8 or more cycles
                                                 after the write's access phase sees the new entry.
A table block rewritten while its packets wait   The packets keep the candidates read at lookup.
Two inputs for one output                        One is granted. The order between them is free.
Two VLs of one input for one output              One is granted, in VL arbitration order.
A counter read while it counts                   The value includes every event counted before the
                                                 access phase. An event in the same cycle may or may
                                                 not be included. An event that counts several
                                                 packets at once, such as a replay-buffer flush, is
                                                 included whole or not at all.
An ``IRQ_STATUS`` clear as a cause is raised    A cause raised in the access phase of the
                                                 clearing write or later stays set. An event that
                                                 counts several packets at once raises its cause
                                                 once, as a single event does.
A reset during a transfer                        A packet that a port in reset was receiving is
                                                 dropped. A packet that a port in reset was sending
                                                 is cut short without an end beat, and the partner
                                                 treats it as a framing error. A packet whose input
                                                 is reset while it crosses the crossbar ends at its
                                                 output with a short final beat and a stomped CRC. A
                                                 packet committed from the port whose first beat had
                                                 not left is cancelled and counted as DISC_RESET. A
                                                 packet committed to the port is discarded there and
                                                 counted as DISC_FLUSH at the port.
A link drop at an output with packets for it     Each packet committed to the output before
                                                 allocation stopped is discarded there and counted
                                                 once as DISC_FLUSH at that port. None of them is
                                                 sent after the link comes back.
A link drop at the input of a committed packet   The packet is truncated and ends at its output with
                                                 a short final beat and a stomped CRC. Later packets
                                                 to that output are sent at full rate.
A packet read before its beats have arrived      Only possible with more than MAX_RX_IDLE idle cycles
                                                 in the packet. The packet ends at its output with a
                                                 short final beat and a stomped CRC and is counted in
                                                 RD_UNDERRUN at its input.
An access in the first cycle after reset         Completes normally with reset values.
``PORT_RESET`` set while the port transfers      As a reset during a transfer.
``MTX_CTRL.GO`` written while busy               Ignored, ``o_pslverr`` high.
``MTX_DATA`` written while GO is set             Ignored, ``o_pslverr`` high.
``ECC_LOG`` or ``CRC_LOG`` clear and an error    The new error is logged.
``MTX_CTRL.CANCEL`` as the port comes up         The packet is withdrawn or sent whole, never in
                                                 part. ``CANCELLED`` tells which.
``MRX_POP`` while the queue is empty             No effect.
A packet for the full management queue           Dropped and counted as DISC_LOCAL_FULL.
=============================================== ====================================================

Registers
---------

Addresses are byte addresses. Every register is 32 bits. Reserved bits read
as 0 and ignore writes. Global registers start at 0x00000. The registers of
port ``p`` start at ``0x10000 + 0x800 * p``. The C header ``sw/iw_regs.h``
defines every address and field.

Global registers
~~~~~~~~~~~~~~~~

======= ================= ===== ============ =======================================================
Offset  Name              Type  Reset        Fields
======= ================= ===== ============ =======================================================
0x000   ID                RO    0x49575357   Block identifier.
0x004   BUILD             RO    build        [7:0] NUM_PORTS, [8] ADAPTIVE_EN, [9] RETRY_EN.
0x008   STATUS            RO    0            [0] INIT_DONE.
0x010   CFG               RW    0            [1:0] ADAPTIVE (A; 3 is taken as 2).
0x014   TIME_PRESCALE     RW    0            [15:0] cycles per time-base tick, minus 1.
0x018   HOQ_LIMIT         RW    0            [19:0] ticks; 0 disables.
0x01C   LIFETIME          RW    0            [19:0] ticks; 0 disables.
0x020   CTL_INTERVAL      RW    256          [15:0] cycles between control beats (16 or more).
0x024   CTL_THRESHOLD     RW    8            [11:0] blocks.
0x028   REPLAY_TIMEOUT    RW    4096         [15:0] cycles.
0x02C   LINK_QUIET        RW    64           [15:0] quiet time in cycles before INIT, 48 or
                                             more.
0x030   IRQ_STATUS        W1C   0            Interrupt causes, see below.
0x034   IRQ_ENABLE        RW    0            Same bits. ``o_irq`` = OR of status AND enable.
0x040   PORT_RESET        RW    0            Bit p holds port p in reset.
0x044   LINK_STATE_LO     RO    0            2 bits per port for ports 0 to 15 (0 DOWN, 1 INIT,
                                             2 ACTIVE).
0x048   LINK_STATE_HI     RO    0            Ports 16 to 31.
0x04C   DRAIN             RO    0            Bit p: port p is in the drain state.
0x050   FATAL             RO    0            Bit p: port p stopped on a fatal ECC error.
0x100   FT_INDEX          RW    0            [13:0] entry index, [21:16] copy to read (port).
0x104   FT_DATA           RW    0            Write: entry ``{[31] VALID, [5:0] PORT}`` to
                                             FT_INDEX in every copy. Read: the entry at FT_INDEX
                                             of the selected copy, with [8] CORRECTED and
                                             [9] UNCORRECTABLE.
0x200   ECC_LOG           W1C   0            First ECC error: [31] VALID (write 1 to clear),
                                             [30] DOUBLE, [18:16] SOURCE (0 table, 1 buffer,
                                             2 replay, 3 pointer or descriptor, 4 staging),
                                             [5:0] PORT.
0x210   CRC_LOG           W1C   0            First receive CRC error: [31] VALID (write 1 to
                                             clear), [5:0] PORT.
0x300   MRX_STATUS        RO    0            [3:0] packets queued, [24:16] length in bytes of
                                             the head packet, [15:10] its input port,
                                             [31] STOMPED (it arrived with a stomped CRC).
0x304   MRX_POP           WO    n/a          Writing any value removes the head packet.
0x308   MTX_CTRL          RW    0            [5:0] PORT, [24:16] LENGTH in bytes (64 to 256),
                                             [31] GO (reads 1 while the packet waits),
                                             [30] CANCEL (write 1 to withdraw it, reads 0),
                                             [29] CANCELLED (the last packet was withdrawn).
0x400   MRX_DATA[64]      RO    0            Head packet bytes 4w to 4w+3 at offset 0x400+4w,
                                             least significant byte first.
0x500   MTX_DATA[64]      RW    0            Transmit packet bytes, same layout.
======= ================= ===== ============ =======================================================

When several ECC errors arrive in one cycle, ``ECC_LOG`` takes the lowest
port, and within a port a double-bit error before a single-bit one and the
sources in the order pointer, table, buffer, replay, staging. An error of the
management port's staging FIFO comes after those of every port. When several
ports log a CRC error in one cycle, ``CRC_LOG`` takes the lowest port.
``ECC_LOG`` and ``CRC_LOG`` take writes only to VALID.

Interrupt causes (``IRQ_STATUS`` and ``IRQ_ENABLE``): [0] ECC single-bit error,
[1] ECC double-bit error, [2] fatal port error, [3] receive CRC error, [4] a
link went down (its ``i_link_up`` fell, its ``PORT_RESET`` bit was set, or it
stopped on a fatal ECC error), [5] management receive queue not empty, [6] management transmit
done, [7] any discard.

Per-port registers
~~~~~~~~~~~~~~~~~~

====== ================== ===== =========== =======================================================
Offset Name               Type  Reset       Fields
====== ================== ===== =========== =======================================================
0x000  SL2VL_LO           RW    0x76543210  VL of SL s in bits [4s+3:4s], s = 0 to 7.
0x004  SL2VL_HI           RW    0x76543210  SL 8 to 15, same layout.
0x008  VL_ENABLE          RW    0xFF        [7:0] data VLs enabled on this output.
0x00C  HIGH_LIMIT         RW    0           [7:0] high-priority limit in 4 KB units; 255 no
                                            limit.
0x040  ARB_HIGH[16]       RW    0           Entry e at 0x040+4e: [3:0] VL, [15:8] WEIGHT.
0x080  ARB_LOW[16]        RW    see text    Entry e at 0x080+4e, same layout.
0x0C0  RESERVED[8]        RW    80          Cells reserved for data VL v at 0x0C0+4v, [9:0].
0x0E0  SHARED_MAX[8]      RW    128         Most shared cells VL v may hold, [9:0].
0x100  MGMT_CELLS         RW    16          [9:0] cells of the management region.
0x180  DISC_COUNT[16]     RO    0           Discards of reason r at 0x180+4r, 32 bits,
                                            wrapping.
0x1C0  ERR_COUNT[10]      RO    0           At 0x1C0+4i: CRC, LEN, RUNT, GIANT, FRAMING,
                                            STOMP_RCVD, CTL_BAD, ECC_SINGLE, ECC_DOUBLE,
                                            RD_UNDERRUN (0x1E4). 32 bits, wrapping.
0x200  RX_PKTS[9]         RO    0           Packets accepted on lane l (0 to 7 data, 8
                                            management) at 0x200+4l. With retry, those
                                            accepted in sequence. Without retry, every
                                            packet that passes the header checks,
                                            whatever its CRC. Packets discarded later are
                                            included.
0x240  TX_PKTS[9]         RO    0           Packets sent on lane l at 0x240+4l, replayed
                                            packets included, counted when the PCS takes
                                            a packet's last beat.
0x280  CREDIT[8]          RO    0           Credit available on data VL v of this output at
                                            0x280+4v, [11:0].
====== ================== ===== =========== =======================================================

``ARB_LOW`` entries 0 to 7 reset to VL e with weight 4, so all eight data VLs
share an output equally after reset. Other entries reset to weight 0.

The buffer configuration (``RESERVED``, ``SHARED_MAX`` and ``MGMT_CELLS``) takes
effect at the next reset of the port or of the block. Of the buffer's 1,024
cells, 896 back credit. With retry, 140 of the 896 are kept for the cells of
dropped packets, and 756 are left for the configuration. The sum of ``RESERVED`` and
``MGMT_CELLS`` must not exceed the cells left (896, or 756 with retry), and
the rest of them form the shared pool. If the sum is larger, the port takes
``MGMT_CELLS`` first and then ``RESERVED`` of VL 0 upward, each cut to what is
left of those cells. A VL needs at least 65 reserved cells to pass a 4,160-byte
packet. Each data VL is promised its reserved cells. Shared cells are promised
to one VL at a time in rotation, each up to its ``SHARED_MAX``, among the VLs
whose reserved cells are all held or promised. A promise is never taken back,
so a VL that is idle keeps its shared credit.

Forwarding-table access
~~~~~~~~~~~~~~~~~~~~~~~

To write an entry, write ``FT_INDEX`` and then ``FT_DATA``. The entry is written
atomically into every port's copy in the same cycle. To read, write
``FT_INDEX`` with the index and the copy, then read ``FT_DATA``. The read holds
``o_pready`` low until the selected copy has a cycle without a lookup, and while
the tables initialize. A read of a copy at or above ``NUM_PORTS`` completes with
``o_pslverr`` high and data 0.

Management queues
~~~~~~~~~~~~~~~~~

To send a management packet, write its bytes (header included, CRC bytes
ignored) to ``MTX_DATA``, then write ``MTX_CTRL`` with the port, the length and
GO set. The switch sends it on VL 15 of that port between data packets when
the link is ACTIVE, computes its CRC, and clears GO when it has been sent. To
receive, poll ``MRX_STATUS`` or enable interrupt cause 5, read ``MRX_DATA``
and write ``MRX_POP``.

A management packet that arrived with a stomped CRC is still delivered, with
``MRX_STATUS.STOMPED`` set while it is the head packet. Its input port cut it
short or forwarded it before its CRC error was known, so you should not trust
its contents. A management packet with a bad or stomped CRC reaches the queue,
with STOMPED set, only if it was committed before its verdict. Otherwise it is
counted as DISC_BAD_PKT. Words of ``MRX_DATA`` beyond the head packet's length
read as 0.

A packet waits while its port is not ACTIVE. To withdraw it, for example when
the port never comes up, write ``MTX_CTRL`` with CANCEL set. Such a write never
fails and changes no other field. A port can begin a management packet only
while its link is ACTIVE, which gives two outcomes:

* If the port has not been ACTIVE since GO was written, the packet is
  withdrawn. GO reads 0 from the second cycle after the write, CANCELLED reads
  1, and no done interrupt is raised. You may then write a new packet.
* Otherwise the port may have begun the packet, and the cancel is refused.
  The packet is sent whole, GO clears when it has been sent, and CANCELLED
  reads 0.

CANCELLED clears at the next write of ``MTX_CTRL`` without CANCEL. A packet
cut short by a link drop is not sent again, and GO clears.
