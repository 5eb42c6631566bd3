Link protocol models
====================

The link-level retry protocol and the link init handshake are checked with two
Murphi models before the retry logic is built. ``model/link_msgs.m`` follows
the messages between two ports over lossy channels. ``model/link_pipe.m``
follows the receive and transmit pipelines of one link cycle by cycle. Both
are explicit-state models for rumur (Debian package ``rumur``, version
2025.02.02 was used).

You run both with ``make model``, which calls ``model/run.sh``. The script
generates each verifier with rumur, compiles it with ``cc -O2 -mcx16``, runs it
for at most five minutes and prints its progress, its verdict and its state
count. It exits non-zero if rumur is missing, if a verifier does not build, if
a property fails, if a cover is never reached or if a run times out. Its
outputs go to ``build/model/``. The target runs outside CI.

Messages model
--------------

Port 0 sends data and port 1 receives it. Both ports run the link init
handshake, and control beats flow in both directions. Every step of the model
is one atomic event, taken in any order:

* the sender sends a new packet within its window and credit, replays the next
  packet of a go-back-N pass, or sends a control beat,
* the replay timeout restarts the pass while packets are outstanding,
* either port takes the beat at the head of its incoming channel,
* a channel loses its head beat, or corrupts a data packet as it is taken,
* a receive buffer cell drains,
* either port is reset, and a port in DOWN ends its quiet time.

A new packet may be stomped. A stomped packet stands for the hardest case, a
packet cut short with a stomped CRC. A corrupted control beat is ignored by
the receiver, which has the same effect as a lost one, so the loss rule covers
it. The quiet time is modelled by its purpose. A port leaves DOWN only when
both channels have drained, so that no beat sent before the reset, and no beat
the partner sent before it took those, is still in flight.

Ghost variables, which the ports never read, number the packets modulo 8 and
the sessions of each port (a session starts at every entry to INIT). They let
the properties tell a packet from an older packet with the same LSN and a
beat from an older session of its sender.

================= ===== =====================================================
Constant          Value Meaning
================= ===== =====================================================
``WINDOW``        2     Packets outstanding at the sender.
``LSN_MOD``       4     LSN modulus. The smallest that keeps two outstanding
                        packets within half the LSN space, which the
                        receiver's ahead or behind rule needs.
``NUMBER_MOD``    8     Ghost packet numbers, twice the LSN modulus.
``CELLS``         2     Receive buffer cells. A packet is one block.
``BLOCK_MOD``     4     Modulus of limits, SENT and blocks received.
``FORWARD_DEPTH`` 3     Beats in flight from port 0 (data and control).
``REVERSE_DEPTH`` 1     Control beats in flight from port 1.
``RESETS``        2     Port resets in one run, of either port, at any step,
                        after the global reset that starts every run.
================= ===== =====================================================

One stomped packet may be in the window at a time. The LSN wraps every four
packets and the credit counters every four blocks, and both wraps are covered.

The model checks the following.

========================================= ==============================================
Property                                  Meaning
========================================= ==============================================
packet accepted out of order              Every accepted packet is the next packet of
                                          the sender session that the receiver is
                                          paired with. So nothing is lost, duplicated
                                          or reordered, except packets flushed at a
                                          restart.
ACK covers a packet not accepted          An ACK or NAK releases only accepted packets.
ACK or NAK outside the outstanding window An ACK_LSN or NAK_LSN always lies between the
                                          oldest outstanding LSN and the next LSN.
accepted packet found no free cell        No packet arrives without a cell.
sender credit never exceeds receiver room Credit plus packets in flight never exceeds
                                          the free cells, also across resynchronization.
resynchronization changed blocks received With intact counters, an applied
                                          resynchronization is a no-op.
credit beyond the receive buffer          No limit gives more credit than the buffer.
port restarted without a partner reset    A port restarts on a partner's INIT only once
                                          for each reset of the partner.
both active means mutually paired         Two ACTIVE ports are paired with each other's
                                          current session.
paired sender faces a receiver past INIT  A sender paired with the receiver's current
                                          session finds it in CONFIRM or ACTIVE.
receiver expects a packet inside the      The receiver's expected packet lies inside
window                                    the paired sender's window.
active ... used a beat from an unpaired   An ACTIVE port acts only on beats of the
session                                   partner session it paired with.
control beat with neither INIT nor        Such a beat is never sent.
INIT_ACK
link can return to idle with full credit  Liveness, see below.
========================================= ==============================================

Every message that a state receives is either acted on, dropped by a rule
of the specification, or an error. Each dropping rule has a cover, and every
cover must be reached, so none of them is dead. Progress is checked with a
rumur ``liveness`` property. From every reachable state a state must be
reachable in which both ports are ACTIVE and paired, nothing is outstanding,
the buffer is empty and the sender holds full credit. Resets are bounded, so
once they are used up the link must recover without one. rumur's deadlock
check (a state with no rule that leads elsewhere) is also on.

The model leaves out data from port 1 to port 0, more than one VL, packets
larger than one block, the management lane, the build without retry, link-down
as distinct from a reset, the control-beat interval and threshold (beats are
sent at any step) and the rate limit of repeated NAKs (a suppressed NAK is a
lost one). Counters use the small moduli above instead of 4,096.

Pipeline model
--------------

One rule is one clock cycle of the transmit link layer of port 0 and the
receive link layer of port 1. In each cycle the environment chooses a commit
(none, a 1-beat or a 2-beat packet), a PCS stall, a fault on the beat on the
wire (a bad CRC, or a bad CRC that also garbles the LSN of a first beat), a
control beat at a packet boundary, a replay timeout while the sender is idle,
and the receiver's reply (none, sent or lost).

The sender charges a commit's beats against the replay room and keeps the
packet in staging. A packet gets its LSN at its first beat, when it moves into
the replay buffer. An ACK returns its beats. A NAK or a timeout starts a
go-back-N replay at the next packet boundary. The receiver checks the LSN at a
packet's first beat against its speculative LSN, which assumes every pending
packet good. The verdict comes ``VERDICT`` cycles after the last beat. A good
in-sequence packet is accepted at its verdict. A bad one sends a NAK, marks
every pending data packet bad and returns the speculative LSN to the committed
one. A control beat applies RESYNC at its own verdict.

=========== ======= ========================================================
Constant    Value   Meaning
=========== ======= ========================================================
``ROOM``    3       Replay room in beats.
``STAGE``   2       Committed packets waiting for their first beat.
``VERDICT`` 3       Cycles from a packet's last beat to its verdict.
``LSN_MOD`` 4       LSN modulus, more than the packets the room holds.
=========== ======= ========================================================

Where neither the architecture nor the interface specification fixed the
timing, the model takes the following decisions, which the interface
specification now states.

* A commit sees the replay room at the start of its cycle. Beats released by
  an ACK in that cycle can be charged from the next cycle.
* A packet committed in a cycle can send its first beat in the next cycle.
* A replay starts only between packets. A control beat may go between any two
  packets, also between replayed ones.
* A bad verdict also marks the packet whose first beat arrives in the same
  cycle.
* A control beat takes effect at its own verdict, in order with the data
  verdicts. RESYNC compares RESYNC_TAG with the committed expected LSN.
* A reply carries the committed expected LSN at the start of its cycle.
* The PCS stall holds the beat inside a packet. A stall between packets only
  delays the next packet and is not modelled.

The model checks that packets are accepted in order, that an ACK releases
only accepted packets and stays inside the window, that the replay room
accounts for every charged beat, that the replay buffer never overflows, that
the speculative LSN is the committed one plus the pending in-sequence packets,
that resynchronization is a no-op, that no packet starts inside another, and
(liveness) that from every state every committed packet can still be delivered
and acknowledged.

The model leaves out credit, the handshake, stomped packets and whole lost
packets (the messages model has them), faults on control beats, more than one
VL and packets longer than two beats. The receive link layer delivers its
verdict 4 cycles after the last beat. The model uses 3, because an earlier
revision at 4 reached 2.1 million states and ran for 697 s, past the
five-minute limit.

Results
-------

The figures are from ``make model`` on the shared 8-core machine while other
jobs kept its load average between 13 and 17. The whole target, with
generation and compilation, took 2 min 52 s. An idle machine is faster.

============ ========== ======== =======
Model        States     Time     Verdict
============ ========== ======== =======
link_msgs    3,821,140  74 s     pass
link_pipe    414,440    88 s     pass
============ ========== ======== =======

Other sizes of the messages model were run once by hand. Two resets with
``FORWARD_DEPTH`` 2 and ``REVERSE_DEPTH`` 2 passed (5,956,282 states, at most
141 s). An earlier revision, which also carried a ghost flag for the wrap
witness below, passed two resets with ``FORWARD_DEPTH`` 3 and
``REVERSE_DEPTH`` 2 (21,271,063 states, 677 s, past the limit). ``LSN_MOD``
3, below what the ahead or behind rule needs, passed at the sizes of the table
(5,700,270 states). With ``LSN_MOD`` 2 resynchronization fails (see below),
which shows that the ghost checks catch aliased LSNs.

NAK lost during sequence wrap
-----------------------------

The cover ``NAK lost while the window spans the LSN wrap`` is reached in every
run. It fires when a NAK is lost while the sender's window holds LSN 3 and
LSN 0. To see a whole trace, a copy of the model was given a ghost flag. The
flag is set by that loss when no copy of the NAKed packet is still in flight,
and again by a later replay timeout, and the copy stops with an error where the
NAKed packet is then accepted. rumur stopped on it after 45 steps. Packets 3
and 4 (LSNs 3 and 0) are in the window, packet 3 is corrupted, packet 4 is
dropped as out of sequence, the NAK for LSN 3 is lost, the replay timeout
replays from LSN 3, and packet 3 is accepted. The liveness property shows that
recovery is possible from every such state, and the safety properties hold on
every path. The directed test ``nak_lost_wrap`` repeats the case on the
retry logic.

Counterexamples
---------------

Each row was found by rumur. The rows marked *variant* come from a copy of the
model, at the sizes above, with the one change in the first column, which is
the alternative that was considered and rejected. The fix is what the
specification now says. The tests are listed under Link-level retry in the
interface specification. The first run of the messages model also stopped on
a read of an undefined replay slot in the model's own shift loop. That was a
fault of the model and was fixed there.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Change tried
     - What failed
     - Fix taken
   * - Model as first written
     - A packet in flight when its sender was reset was accepted by the
       partner, which had not yet seen the reset. The same packet is counted
       as flushed. The property was too strict, and the count is an upper
       bound.
     - The order check now follows the sender session that the receiver is
       paired with. The specification says that DISC_FLUSH may count a packet
       the partner accepted. Test ``flush_in_flight``.
   * - *Variant*: a port in INIT goes ACTIVE on any beat with INIT or
       INIT_ACK
     - 13 steps. Port 0 sends packet 0 and is reset. Port 1 accepts it, and
       port 0 leaves DOWN and goes ACTIVE on port 1's next ordinary beat.
       Port 1 never restarted, and its ACK 1 falls outside port 0's empty
       window.
     - A port in INIT ignores beats without INIT. Test ``init_ignores_active``.
   * - *Variant*: the fix above, with two states only (INIT goes straight to
       ACTIVE on an INIT beat)
     - Liveness fails. After port 1 is reset, port 0 restarts on its INIT and
       goes ACTIVE at once, so it never sends INIT again. Port 1 waits in INIT
       for ever.
     - The CONFIRM state, which keeps sending INIT with INIT_ACK until the
       partner is ACTIVE. Test ``init_lost``.
   * - *Variant*: no quiet time (DOWN ends at once)
     - 17 steps. Port 0 is reset with packet 0 and a control beat in flight.
       Port 1 in CONFIRM takes them and goes ACTIVE expecting LSN 1, while
       port 0 goes ACTIVE on an INIT with INIT_ACK that port 1 sent before it
       took them. Port 1 now expects a packet outside port 0's window, and
       its next ACK would fall outside it.
     - A port leaves DOWN only after a quiet time of at least a round trip of
       the link. Test ``quiet_time``.
   * - *Variant*: an ACTIVE port restarts on every INIT
     - 9 steps. Port 1 in CONFIRM sends two INIT beats with INIT_ACK. The
       first makes port 0 ACTIVE and the second restarts it, with no partner
       reset.
     - An ACTIVE port restarts only on INIT without INIT_ACK. Test
       ``init_copy``.
   * - *Variant*: a stomped CRC does not take priority over the length error
       of a truncated packet
     - Liveness fails. A truncated stomped packet is NAKed on every replay,
       and the link never returns to idle.
     - Stomp priority. Test ``stomp_truncated``.
   * - *Variant*: RESYNC applied on every beat, as without retry
     - 13 steps. Port 1 in CONFIRM drops packet 0, then takes the RESYNC
       beat behind it and sets blocks received to 1. Its next limit gives
       port 0 two credits with packet 0 still to be replayed into a
       two-cell buffer.
     - RESYNC only when the committed expected LSN equals RESYNC_TAG. Test
       ``resync_behind_drop``.
   * - *Variant*: ``LSN_MOD`` 2, equal to the window (model sanity run)
     - 15 steps. A RESYNC_TAG aliases a committed LSN two packets behind and
       resynchronization changes blocks received.
     - None needed, the link uses 4,096 LSNs and fewer than 512 outstanding.
   * - *Variant* (pipeline): a bad verdict does not mark the pending packets
     - 7 cycles. A 2-beat packet ends with a bad CRC and a 1-beat packet
       follows. The second is accepted ahead of the first.
     - A bad verdict marks every pending data packet bad. Test
       ``bad_then_good``.
   * - *Variant* (pipeline): the verdict is applied before the LSN check of a
       first beat in the same cycle
     - 9 cycles. The next packet's first beat arrives in the cycle of the bad
       verdict, passes the LSN check against the old speculative LSN, escapes
       the marking and is accepted out of order.
     - The marking includes the packet whose first beat arrives in the
       verdict cycle. Test ``bad_verdict_same_cycle``.
   * - *Variant* (pipeline): replies carry the speculative LSN
     - 3 cycles. An ACK releases a packet whose verdict is still pending.
     - ACK_LSN and NAK_LSN carry the committed expected LSN. Test
       ``ack_before_verdict``.
   * - *Variant* (pipeline): RESYNC compared with the speculative LSN
     - 9 cycles. A RESYNC beat sent behind a bad packet reaches its verdict
       in the cycle in which the replayed packet passes its LSN check. The
       speculative LSN then equals RESYNC_TAG, so blocks received counts the
       packet before it is accepted, and again when it is.
     - Compare with the committed expected LSN at the beat's verdict. Test
       ``resync_after_bad``.
   * - *Variant* (pipeline): a NAK or timeout starts the replay at once
     - 9 cycles. The replay's first beat cuts into a 2-beat packet.
     - Replay starts after the current packet ends. Test
       ``replay_mid_packet``.
   * - *Variant* (pipeline): replay room charged at the first beat instead of
       at commit
     - 5 cycles. Three commits pass against the room left by sent packets
       only, and the third overflows the replay buffer at its first beat.
     - Charge at commit with the packet's beats. Test ``room_at_commit``.
