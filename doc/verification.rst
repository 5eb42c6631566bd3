Iwate-SW verification
=====================

The switch is verified at its top level by ``tb_switch``, a SystemVerilog
testbench that surrounds ``iw_switch`` with models of the outside world. Every
port has a host adapter joined to it by a link channel. A subnet-manager model
computes the routes and programs the switch over APB. A transaction-level
reference model predicts what the switch must do with every packet, and a
scoreboard compares that with what the hosts receive and with the counters the
switch reports. The testbench and its model are written from the interface
specification alone. Where the two disagree, the specification decides.

Testbench
---------

The testbench is plain classes, mailboxes and tasks in the package
``tb_switch_pkg``. One process advances every channel and host once a cycle,
so the testbench has one order of events for a given seed.

========================= =====================================================================
Part                      Job
========================= =====================================================================
``tb_switch``             Top module. Clock, reset, the switch, a hold check on every transmit
                          port, the cycle watchdog and the choice of test by ``+test``.
``tb_host``               Host adapter. Runs the link init handshake (quiet time, INIT,
                          CONFIRM, ACTIVE) and flow control toward the switch (control beats
                          with limits, resynchronization counts and, with retry, ACK and
                          go-back-N replay), sends packets within the switch's credit and
                          checks everything it receives. A test can make it a congested
                          receiver that frees a number of blocks of each VL per period and
                          returns credit only for freed blocks, and can have it put CRC
                          errors on its new packets at a rate, higher right behind a largest
                          packet or a damaged one.
``tb_channel``            Link channel. Delays each direction, drives ``i_link_up``, drives
                          random ``i_tx_ready`` back-pressure and puts receive faults on the
                          packets a test marks, and with retry CRC errors on replayed copies
                          at a rate.
``tb_packet``             A packet or control beat with its beats, header and CRC.
``tb_traffic`` and kin    Traffic sources: a fixed list, or random destinations, sizes and SLs.
``tb_subnet_manager``     Up*/down* routes for the test topology and the register writes that
                          program them.
``tb_apb_driver``         APB3 master.
``tb_ref_model``          Reference model of forwarding.
``tb_scoreboard``         Delivery, content and order checks, and the expected discards.
``tb_env``                Builds the above, brings the switch up and reconciles the counters.
``tb_test_*``             One class per test.
========================= =====================================================================

Every packet carries its own identifier in bytes 8 to 11 and its flow sequence
number in bytes 12 to 15, so the receiving host finds the injected packet
whatever the switch rewrote. Payloads come from ``$urandom`` on the test's
seed. The CRC of every packet is computed and checked with zlib through the
DPI-C function ``iw_dpi_crc32``.

Topology and routes
~~~~~~~~~~~~~~~~~~~

Host ``p`` is an endpoint at port ``p`` with the LID block ``4(p+1)`` to
``4(p+1)+3``. A test may add endpoints that are reached over several ports.
The subnet manager numbers the switches by their distance from switch 0, lets
a packet go up any number of hops and then only down, and writes the four
entries of each block over the shortest legal next hops in turn. With one
switch this sends each host's block to its own port and spreads a multi-port
endpoint's block over its ports, so a DLID with nonzero low bits has several
candidates when ``CFG.ADAPTIVE`` is 2.

Reference model
~~~~~~~~~~~~~~~

For each packet the model gives the legal output set, the VL on each legal
output, the order class and the discard reasons, from the table, ``CFG``,
``SL2VL``, ``VL_ENABLE`` and the link state that the testbench itself wrote.
It follows the interface specification's sections Forwarding, VL mapping and
Discards and counters: header checks, the DLID range, the aligned block of
2^A entries (A taken as 0 without adaptive routing), removal of invalid
entries, down ports and disabled or unmapped VLs, the local port for data, and
the reason of the first candidate in table order when none is left.

Table writes are kept with the cycle of their access phase. A packet whose
first beat reaches the switch at cycle ``t`` may see the entry as it was at
``t - 8`` or any value written up to ``t + 8``. The first bound is the
specification's. The second is the testbench's own: the specification does
not say how late a write can still reach a lookup, and 8 cycles is well past
the lookup of the latency budget.

A port reset is logged as a link change 8 cycles after the access phase of
the write that sets its ``PORT_RESET`` bit, and again 8 cycles after the write
that clears it, so a packet that arrives within 8 cycles of either write may
see the port in either state.

At a link drop, every packet that can no longer leave is counted once. A
packet that was committed to the port is counted as DISC_FLUSH at the port,
and one still queued at its input is counted there as DISC_STRANDED or
DISC_HOQ once the port drains. An input never counts DISC_FLUSH for a packet
bound elsewhere. The model cannot tell a committed packet from a queued one,
so a packet that may be either is allowed under both, and the discards summed
over all ports must still match the lost packets. With retry, the port's
restart at link init then flushes its replay buffer and counts each packet
sent and not acknowledged at the drop once more as DISC_FLUSH. That count
must be at least the packets sent after the last ACK that reached the port
before the drop, less the packet cut short on the wire, and at most the
packets sent after the last ACK that reached it 32 cycles before the drop.

A host can also restart its link while the link stays up, as a reset of the
host would. The port restarts when it takes the host's INIT, so a packet that
arrived before the host's restart, or up to 64 cycles after it, may still
leave after the handshake or be counted as DISC_FLUSH at the port.

The beat on a host's pins when its link drops is for the next edge, at which
the switch already sees the link down and must ignore it. The packet that the
port was receiving is cut short if that beat continues it or the pins idle
inside it, and it may be counted as a receive error. A packet that would have
started on that beat never arrives.

Checks
------

================================== ==============================================================
Check                              How
================================== ==============================================================
No loss or duplication             Every injected packet is delivered exactly once or discarded.
                                   A packet that arrives twice, arrives unsent or never arrives
                                   fails. At the end, ``DISC_COUNT`` of every port and reason is
                                   read and must equal the model's count exactly. Packets that the
                                   test allows to be lost (a reset) only widen the range.
Content                            Length, KIND, SL, LEN, DLID, SLID and every payload byte are
                                   compared; VL must be the model's VL for the output taken.
Deterministic order                Per input, VL, destination block and output, no packet may
                                   leave after a newer deterministic packet.
Adaptive options                   Every packet leaves on a port of its legal output set.
Credit                             Each host counts received blocks per VL from LEN and fails when
                                   they pass the highest limit it has advertised. At the end
                                   ``CREDIT`` of each output must equal the host's last limit minus
                                   the blocks it received.
Link protocol at each host         Beat framing and byte counts, CRC through zlib (a stomped CRC
                                   only where a fault was put on the packet, its input was cut or
                                   reset, or it was sent with more than MAX_RX_IDLE idle cycles,
                                   and then no more beats than LEN allows), LEN against length,
                                   LSN zero without retry and
                                   in sequence with retry, control beat header, reserved bits and
                                   EPOCH zero, LIMIT on every beat, INIT or INIT_ACK on every beat,
                                   RESYNC (and ACK with retry) on every active beat and never on a
                                   beat flagged INIT, no ACK or NAK without retry, ACKs inside the
                                   window of outstanding packets, limits of an active partner that
                                   never move back, data only on an active link and only after the
                                   partner's first active control beat.
APB timing                         A register access other than ``FT_DATA`` completes within 3
                                   wait states, also in the first cycle after reset. The first
                                   access over the limit fails the test, later ones are counted.
Control beat spacing               Where ``i_tx_ready`` stays high, no more than
                                   ``CTL_INTERVAL`` + 33 + 8 cycles between control beats of an
                                   active port. A gap that ends with the INIT beat of a restart
                                   is not timed, because a port in DOWN sends nothing.
Transmit hold                      While ``o_tx_valid`` is high and ``i_tx_ready`` low, every
                                   ``o_tx_*`` output holds.
Receive errors                     ``ERR_COUNT`` must count each fault once, under one of the
                                   classes the fault allows (see below), and ``DISC_BAD_PKT`` must
                                   count exactly the faulted packets that were not forwarded
                                   stomped.
Lane counters                      ``TX_PKTS`` of every output and lane equals what its host
                                   received. ``RX_PKTS`` of every input and lane lies between the
                                   packets delivered from it with a good CRC and the packets it
                                   sent.
Watchdog                           A test that passes its cycle budget stops with ``$fatal``.
================================== ==============================================================

A port in DOWN ignores every beat, so a port that leaves DOWN inside a host
packet sees the rest of that packet as beats outside a packet, each a framing
error. After a global reset the testbench logs the beats each port takes and
allows FRAMING up to the most such beats that one packet could leave, for an
exit from DOWN between the last read of ``STATUS`` with INIT_DONE low and 8
cycles after the port's first INIT beat.

The specification does not say which counter takes a packet with more than one
receive error. The testbench therefore accepts, for each fault, any of the
counters below and checks that the total equals the number of faults.

======================== ====================================== ================================
Fault                    Damage                                 Counters accepted
======================== ====================================== ================================
CRC                      One bit flipped past byte 15           CRC
Length                   Packet one beat shorter or 32 bytes    LEN
                         longer, CRC recomputed
Runt                     32 bytes, CRC recomputed               RUNT, LEN
Giant                    A 4,160-byte packet one beat longer,   GIANT, LEN
                         CRC recomputed
Byte count               128 - 4 bytes on the first of several  FRAMING, LEN, CRC
                         beats
Cut                      End flag removed, next packet starts   FRAMING, LEN, CRC
                         inside it
Stray beat               A beat without start between packets   FRAMING
Length beat              A packet of at most 4,160 bytes one    LEN
                         beat longer than its LEN, CRC
                         recomputed
Stomp                    CRC sent stomped                       STOMP_RCVD
Control beat             One CRC bit of a control beat flipped  CTL_BAD
Control flags            A control beat with a good CRC and     CTL_BAD
                         neither INIT nor INIT_ACK
======================== ====================================== ================================

Tests
-----

Every test takes ``+test=<name>`` and ``+seed=<n>`` (1 when omitted), prints
its progress, and ends with ``TEST <name> PASSED`` only when no check failed.
The first failure stops the run unless the simulator is told to go on (in
Verilator, ``+verilator+error+limit+N``). Tests run at 8 ports unless marked.

==================== ===== ======================================================== ===========================
Test                 Ports What it checks                                           Cover points printed
==================== ===== ======================================================== ===========================
single_packet        8     One packet of every size from 64 to 4,160 bytes in       All 1,025 sizes delivered
                           steps of 4, each alone from its input, to rotating
                           outputs.
random_mixed         8     Random sizes (70% up to 512 bytes), all 16 SLs on all    Adaptive blocks spread over
                           eight VLs, a different SL-to-VL map on every output,     2 and 4 ports
                           adaptive blocks over several ports (A = 2 where built),
                           ``i_tx_ready`` high 75% of cycles, idle cycles in 15% of
                           beat slots inside received packets, at most
                           MAX_RX_IDLE in one packet.
single_beat          8     A lone 64-byte packet on the idle switch, a burst of     Each packet once
                           256 back to back from one input to one output, and 256
                           to rotating outputs on every VL.
rx_errors            8     Every fault of the table above but the control flags on  Faulted packets forwarded
                           every input, short and long packets, between good ones:  stomped
                           dropped and counted, or forwarded stomped once
                           cut-through began. A 3,072-byte packet gets the
                           length-beat fault in place of the giant one, so it
                           counts as LEN only, and a stomped copy must end at LEN.
no_route             8     DLIDs of 16,384 and above, invalid and unwritten         Each discard reason of the
                           entries, a disabled VL, the local port for data, and     lookup
                           adaptive blocks mixing usable and unusable candidates.
vl_blocked           8     VL 1 of an output without credit while VL 0 streams to   VL 0 bytes a cycle and the
                           it, the input using all its VL 1 credit: no discard.     data beats in and out
                           Over 4,000 cycles the input never waits for VL 0         while VL 1 is blocked
                           credit, the output sends every data beat that the
                           input sent less 64 in flight, with no cycle without a
                           beat inside a packet, and VL 1 drains once released.
vl_burst             8     Two inputs each using all their credit on all eight VLs  Packets held at full credit
                           toward outputs that return none: no discard, then a
                           full drain.
table_rewrite        8     Continuous table writes over APB during single-beat      Packets at each of the two
                           line-rate traffic from four inputs: every packet on the  ports of the moving block
                           old or the new entry, none lost.
reset_traffic        8     Global reset in mid-traffic, an APB read in the first    Packets delivered after the
                           cycle after it (two-cycle access, reset values), the     reset
                           hosts restarting exactly once through the init
                           handshake, traffic resuming.
strand_four          8     About 300 single-beat adaptive packets on one VL of one  Cycles from the drop to the
                           input whose candidates are exactly four outputs without  last count
                           credit; the four links drop together. Every packet is
                           counted (DISC_STRANDED, at most one DISC_HOQ) within
                           HOQ_LIMIT plus 64 cycles.
strand_masks         8     As ``strand_four`` with all 56 candidate sets of one to  Cycles from the drop to the
                           four of six outputs, past the eight that are counted in  last count
                           one step.
hoq_discard          8     Three packets at the head of a VL for an output without  Cycles from arrival to each
                           credit are counted as DISC_HOQ, none before HOQ_LIMIT,   discard
                           and the eight packets behind them leave.
lifetime             8     Packets for an output without credit from two inputs     Cycles from arrival to each
                           are counted as DISC_LIFETIME after LIFETIME, and the     discard
                           packets behind them leave.
link_flap            8     One link drops five times during all-to-all traffic,     Packets sent to the port
                           for 40 to 1,500 cycles against a HOQ_LIMIT of 1,024:     after each return
                           the port returns through the init handshake, traffic
                           to it resumes, and no credit leaks.
link_rejoin          8     One drop past HOQ_LIMIT and the return.                  As ``link_flap``
drop_unsent          8     Single-beat packets from one input fill the transmit     Cycles from the drop to the
                           pipeline of an output whose PCS holds ``i_tx_ready``     last count
                           low, then its link drops and stays down past the
                           deadline. Every packet for it is counted (DISC_FLUSH
                           at the output, DISC_STRANDED, DISC_HOQ or DISC_FLUSH at
                           the input) within HOQ_LIMIT plus 64 cycles, no other
                           discard counter moves, and with retry the flush at the
                           next link init counts none of them again.
port_reset_input     8     PORT_RESET of an input whose packets wait in a busy      Packets cut short at the
                           output's queue, others at full load: the port's lost     port's output
                           packets are counted as DISC_RESET, its registers and
                           counters survive, an APB access in the first cycle
                           after the reset completes at once, and traffic resumes.
port_reset_output    8     As above for an output carrying long cut-through         As above
                           packets, reset in the first beats of a packet of 16
                           beats or more leaving it.
port_reset_both      8     As above for a port that is input and output.            As above
                           On the default build each then fills the port's replay
                           room with single-beat packets while its host's ACKs are
                           lost for 3,000 cycles: exactly 511 must leave, and the
                           reset may count as DISC_FLUSH at most the packets sent
                           since the last ACK the port took 32 cycles before it.
mgmt_local           8     Twelve management packets for the local port: eight in   None
                           order through MRX_STATUS, MRX_DATA and MRX_POP, four
                           counted as DISC_LOCAL_FULL.
mgmt_send            8     Management packets from MTX_DATA and MTX_CTRL reach      None
                           their ports with a good CRC, and GO clears.
mgmt_output          8     Management packets pass an output without data credit,   Data packets beside a
                           are dropped and counted at a stalled output, and do not  management flood
                           stall data from the same input.
mgmt_flood           8     Eight management packets fill the local receive queue,   Data per input alone and
                           and six more sent 150 cycles apart are each counted      beside the flood, drops by
                           DISC_LOCAL_FULL. One input then floods the full queue at reason
                           line rate for 3,000 cycles: the data of two other inputs
                           keeps within 10% of its rate alone. Beside a slower
                           flood the input's own data lanes deliver the data they
                           offer in the same share as alone, within 10%. Every
                           flooded packet is counted DISC_LOCAL_FULL or
                           DISC_MGMT_FULL.
irq_causes           8     Causes 3 to 7 of IRQ_STATUS: raised by their event,      Causes checked
                           masked by IRQ_ENABLE, cleared by a write of 1, driving
                           ``o_irq``. CRC_LOG and its clear. The counters of a
                           port held in PORT_RESET keep their values, and a global
                           reset returns every counter, the logs and the
                           registers the test changed to their reset values.
ecc_buffer           8     Bits flipped in the input buffer's RAM array: a single   None
                           error corrected and counted, a double error in the last
                           cell (found after the start) or in the first cell stomps
                           the packet, which leaves exactly once. ECC_LOG and
                           causes 0 and 1, each masked, enabled and cleared as in
                           irq_causes.
ecc_table            8     A single error in a table entry corrected (FT_DATA       ECC_SINGLE count of an APB
                           CORRECTED), a double one makes the entry invalid in      read and a lookup
                           that copy only until it is rewritten.
ecc_pointer          8     A single error in a lane-queue descriptor of eight       Writes seen per RAM
                           waiting packets and one in a next pointer corrected, a
                           double one in a next pointer sets FATAL and cause 2, and
                           a port reset recovers the port while the others run.
ecc_replay           8     Port 2 holds a packet for replay while its host's        How each replay ended
                           control beats are lost and its first copy is damaged on
                           the wire. A single error in the packet's replay buffer
                           word is corrected on the replay, a double one in the
                           payload stomps the replayed packet, which the host
                           accepts in sequence, and a double one in the header word
                           restarts the link with one DISC_FLUSH. ERR_COUNT,
                           ECC_LOG source 2 and causes 0 and 1 are checked. The
                           base build has no replay buffer and only sends a packet
                           through the port.
ecc_mgmt             8     Single errors in a cell and a next pointer of management Packets sent before the
                           packets for the local port: each corrected, counted and  descriptor write
                           logged, and every packet delivered intact. One-beat
                           management packets are then sent one at a time to a
                           stalled output until the first lane-queue descriptor is
                           written. A single error in it is corrected, counted and
                           logged as source 3, every packet is delivered intact
                           once the output resumes, and none is counted
                           DISC_MGMT_FULL.
vl_arb               8     Every VL of one output backlogged from five inputs:      Bytes per VL in each phase
                           byte shares follow the arbitration model within one
                           packet per table pass, on the low table with
                           single-beat, 4,160-byte and mixed packets; one low
                           packet per 4 KB of the high table under HIGH_LIMIT 1,
                           counted in 64-byte units, a turn overrunning by at
                           most one packet; two high VLs under HIGH_LIMIT 2
                           beside six low ones with mixed packets; new weights
                           take effect in mid-traffic. A pass carries at least
                           its table's weight, so each table's passes in the
                           window are at most its charged bytes over that weight,
                           two more are allowed for the cut ends, and each cut
                           pass may leave a VL off by its own weight.
dep_order            8     On three VLs, a 4,160-byte packet held by an output      Packets of the other block
                           that grants 8 blocks of credit, between single-beat      that left while the packet
                           packets of one input to that output: one ahead of it     was held
                           in another block, and up to six behind it in its own
                           block and the other. Nothing of its block leaves ahead
                           of it while it is held, the packet ahead leaves, and
                           once credit returns its block leaves in order.
early_end_link       8     Two inputs send 4,160-byte packets to one output, which  Cut packets stomped and
                           must idle in at most 1% of 4,000 cycles. Then 30 such    dropped
                           packets, each alone, are cut at their input by a link
                           drop after 14 to 32 beats. Each leaves short with a
                           stomped CRC or is counted DISC_BAD_PKT at its input,
                           nothing else is discarded, each stomped one is counted
                           at its input as a receive error or in RD_UNDERRUN, and
                           the output then carries largest packets back to back
                           again within the same 1%.
early_end_reset      8     As ``early_end_link`` with a PORT_RESET of the input     As above
                           for 100 cycles. A dropped packet is counted DISC_RESET,
                           and the input counts no receive error or underrun.
rx_idle_limit        8     Packets of one input, each alone, with idle cycles       Latency and outcome of each
                           inside. Within MAX_RX_IDLE, spread or in one stretch:    packet
                           sent whole. Past it, in a stretch after the header
                           beat or in two short gaps: sent whole after its last
                           beat came in. A stretch of 120 cycles after 31 of 33
                           beats, or before the last beat: sent cut short (or
                           ended) with a stomped CRC and counted once in
                           RD_UNDERRUN. No other counter moves, and a packet
                           behind each leaves whole.
bank_pressure        8     One input reserves 440 of its 896 cells for VL 1 (300    VL 0 Gb/s beside the held VL
                           with retry, which keeps 140 for drops at the verdict),
                           which its output never credits, and 300 for VL 0, and
                           sends VL 1 to its full credit while VL 0 runs at 400
                           Gb/s to another output with packets of 128 to 4,160
                           bytes.
                           VL 0 must carry 400 Gb/s within 1% and its pacing,
                           with no discard anywhere, no stomped packet and
                           RD_UNDERRUN at 0.
pcs_stall            8     A 4,160-byte packet of one input crosses another         Latency of each stretched
                           input's stream of largest packets to the same output,    packet, the output's idle
                           with a stretch of 8 or 2 idle cycles before beat 1, 8,   share
                           16, 24 or 31. It leaves whole, RD_UNDERRUN stays 0 and
                           the output leaves no cycle without a beat inside a
                           packet. Then the output's PCS is held for 1 to 1,000
                           cycles inside a packet with three more committed
                           behind it. All leave whole, and the output idles in at
                           most 1% of 2,000 cycles before and after.
replay_in_flight     8     Two inputs keep one output busy with packets of 64 to    Damaged packets, bad copies
                           4,160 bytes on four VLs, and 12 times a packet a few     and replayed packets seen
                           LSNs ahead is damaged toward the output's host, so the   by the host
                           replay meets the packets committed behind it. Every
                           packet leaves once, in order and unstomped. The base
                           build has no retry and holds the output's PCS for 300
                           cycles in place of each replay.
reset_committed      8     One input sends a 4,160-byte packet and three 64-byte    Phases with the long packet
                           packets to four outputs, and its PORT_RESET lands 20     under way and the three
                           to 64 cycles after the long packet's first beat came     behind it taken
                           in, in steps of 3. Only the long packet may leave cut
                           and stomped, and then none behind it leaves. Lost
                           packets taken whole are counted DISC_RESET, nothing
                           else is counted, and the four outputs then take
                           largest packets with their credit intact. At least one
                           phase must reset the input with the long packet under
                           way and the three behind it taken.
output_drop          8     Three inputs send packets of 64 to 4,160 bytes to one    DISC_FLUSH at the output
                           output, whose link drops seven times for 1 to 600        after each drop
                           cycles. Its transmit side offers nothing while down,
                           committed packets are counted DISC_FLUSH at the output
                           and never at an input, and the output then carries
                           largest packets back to back within 1% again.
alternate_outputs    8     2,000 single-beat packets from one input to two          Cycles from first in to
                           outputs in turn, on one VL and on a VL per output.       last out, worst latency
                           Each leaves once in order, no packet takes more than
                           40 cycles and the input never waits for credit.
dep_fail             8     An output grants no credit on VL 2 while one input       Order in which the packets
                           queues a 64- or 128-byte packet and another a chain of   left
                           three 64-byte packets for it. The output then grants
                           credit for the first input's packet and, 0 to 6 cycles
                           later, one more credit, so one packet takes credit that
                           another was matched for. Something leaves, nothing
                           leaves beyond credit, and the chain leaves in order.
credit_backed        8     Inputs 0 to 3 each send three packets of 300 to 4,160    Bad packets cut through,
                           bytes with a CRC error on random VLs, each with a        credit left on each VL
                           64-byte packet right behind it on another VL, to the
                           idle outputs 4 to 7, which cut them through with a
                           stomped CRC. With retry they are replayed. Outputs 4 to
                           7 then hold ``i_tx_ready`` low while the inputs queue
                           packets of 64 to 4,160 bytes on all eight VLs until
                           every VL is out of credit. No input may count
                           DISC_NO_CREDIT, after the bad packets or with every VL
                           full, and every packet leaves once the outputs run.
credit_backed_32     32    ``credit_backed`` with the lower half of the ports       Bad packets cut through,
                           sending to the upper half, inputs 0 to 15 to outputs     credit left on each VL
                           16 to 31.
window_fourth        8     Output 7 gives no credit on VL 2. Input 1 sends back to  Cycle the last of the
                           back on VL 2 three 64-byte packets for output 7, then    twelve left
                           twelve for outputs 2 to 5. The twelve must leave within
                           480 cycles of the first one's arrival while the three
                           wait, and the three then leave in order once credit
                           returns. The twelve pass the fourth window slot one at a
                           time, and each is then uncontended, so 480 cycles is 12
                           times the 40-cycle latency target.
window_reset         8     As ``window_fourth``, and then 24 more packets for       Packets of the stream lost
                           outputs 2 to 5 pass the same three. Input 1's PORT_RESET at each reset, departures
                           lands at 18 points spread over 400 cycles, from while    of each batch
                           most of that stream still waits to after all of it has
                           left, and is held for 64 cycles each time. Every packet
                           that did not leave is counted once as DISC_RESET at the
                           input and nothing else is counted, and no packet for
                           output 7 leaves without credit. After each reset the
                           twelve of a new batch must again pass three new packets
                           for output 7 within 480 cycles. At least half of the
                           resets must discard two or more packets of the stream.
                           After the last reset the three leave in order once
                           credit returns.
credit_starve        8     Output 7's partner offers 80 blocks of credit on VL 0    Cycles the large packet
                           and frees 8 blocks every 16 cycles. Inputs 1 and 2 send  waited, small packets
                           64-byte packets to output 7 on VL 0 without pause, and   meanwhile
                           800 cycles later input 0 sends one 4,160-byte packet
                           there, with HOQ_LIMIT and LIFETIME at 0. The large
                           packet must leave within 1,000 cycles of its arrival,
                           the bound of the interface specification's credit
                           starvation rules with margin, while small packets keep
                           leaving, and the small flows must continue after it.
rewind_storm         8     Every host sends to every other at full credit on all    CRC errors, replays,
                           eight VLs, 35% of its packets of 64 bytes and 35% of     stalled outputs and
                           4,160. CRC errors hit 6% of first transmissions, 25%     withheld VLs every 4,000
                           right behind a largest packet and 30% right behind a     cycles
                           bad one, and with retry 4% of replayed copies. For
                           80,000 cycles each output's PCS stops for 100 to 2,500
                           cycles at a time, and up to six output VLs return no
                           credit for 2,000 to 8,000 cycles, so dropped packets
                           sit behind held lanes. No input may count
                           DISC_NO_CREDIT, and every packet leaves once and in
                           order, after its replays. No limit may move back, and
                           no input may offer more than 2,047 blocks on a VL,
                           more than its RESERVED and SHARED_MAX cells (208), or
                           more over all VLs than the cells that back credit less
                           MGMT_CELLS (740 with retry, 880 without). Once
                           drained, every input offers all of those cells.
rewind_pair          8     Four rounds on inputs 0 to 3, each round with its own    Refusals by input and round,
                           output of 4 to 7, whose partner gives no credit on any   credit left and the next
                           VL until the round ends, and a new pairing of the eight  packet's need by VL, replays
                           VLs, one pair per input. Each input queues six 64-byte
                           packets for that output on its first VL, and in even
                           rounds on its second, so the lane's window slots and
                           its queue head wait, and fills the held lanes until one
                           to two largest packets of credit are left. It then
                           sends a 4,160-byte packet with a CRC error on the first
                           VL and, at most 3 cycles after its last beat, another
                           on the second, leaving less than a largest packet of
                           credit on the first VL. From then on every lane of the
                           input is kept queued. After 2,000 cycles the output's
                           partner gives credit. No input may count
                           DISC_NO_CREDIT, every packet leaves once and in order
                           per flow, and the counters reconcile. Without retry the
                           bad packets are dropped at their verdicts.
held_reserve         8     Four rounds on inputs 0 to 3. The partners of outputs 0  Refusals by input and round,
                           to 3 offer 80 blocks a VL and free 8 every 16 cycles,    packets of the flowing VL
                           and in each round one output of 4 to 7 gives no credit   delivered while held
                           on one VL of each input. Each input queues six 64-byte
                           packets for it on that VL, then twice sends a packet
                           with a CRC error there, of the VL's credit up to 4,160
                           bytes, with a 64-byte packet on a third VL right behind
                           it, and waits for the replays. It uses its credit on a
                           fourth, flowing VL and waits until a largest packet's
                           worth is back, then sends a 64-byte packet with a CRC
                           error on the third VL and, at most 3 cycles after it,
                           a 4,160-byte packet on the flowing VL. Every lane is
                           then kept queued for 2,000 cycles. No input may count
                           DISC_NO_CREDIT, the 4,160-byte packet and at least one
                           more of its VL must leave while the other VL is held,
                           and every packet leaves once the output gives credit.
rewind_periodic      8     Inputs 0 to 3 each send a batch on the VL with the most  Batch period, replay round
                           credit to outputs 4 to 7 over channels without delay: a  trip, bad copies counted
                           4,160-byte packet with a CRC error, two 64-byte packets  and left stomped, control
                           and a 4,160-byte one, back to back. With retry the bad   beats and limits seen
                           packet's next 47 replays are damaged too, so the batch
                           comes again every 68 cycles with a rewind in each, 48
                           times, before a good replay. The outputs take every
                           beat. Each batch must take 68 cycles (69 if the sender
                           sent a control beat), each replay round trip must be
                           under 35 cycles, no input may count DISC_NO_CREDIT, no
                           limit may move back, no input may offer more credit on a
                           VL than its RESERVED and SHARED_MAX cells (208) or more
                           over all VLs than the cells that back credit less
                           MGMT_CELLS (740 with retry, 880 without), each input
                           counts 3 DISC_SEQ a batch and each bad copy once as
                           DISC_BAD_PKT or left stomped, and every packet leaves
                           once and in order. Once drained every input offers all
                           of those cells again. Without retry each batch is new
                           packets, sent as credit allows, with no DISC_SEQ.
rewind_periodic_held 8     As ``rewind_periodic``, with outputs 4 to 7 giving no    As above
                           credit for the first 1,632 cycles (24 batches) and then
                           holding ``i_tx_ready`` low for as long, so that most bad
                           copies wait in their lane and are dropped with the three
                           packets behind them.
retire_pre_verdict   8     For 24,000 cycles inputs 0 to 3 each send batches within Bad packets forwarded
                           their credit: up to four packets, each a 64-byte packet  stomped and seen committed
                           for an unwritten entry or a 64- to 512-byte packet on VL before their verdicts, on
                           4 to 6 for another of ports 0 to 3, then a packet of     VL 7 too, good long packets
                           2,000 to 4,160 bytes cut through to the input's own idle seen so, replays on VL 7
                           output of 4 to 7, with a CRC error in 40%, and up to two after its credit was used,
                           short packets right behind it. Behind 30% of the good    lookup and lifetime
                           long packets comes a short packet with a CRC error. With discards
                           retry a batch waits for the replay of its input's last
                           bad packet. VL 7 carries 512-byte packets to an output
                           without credit on it, discarded at a LIFETIME of 600
                           cycles. The long packet goes on VL 0 to 3, or in about
                           one batch of five on VL 7 once the input's packets there
                           have timed out, and they then use the rest of that VL's
                           credit, so that with retry its replay needs the credit
                           promised at its rewind. At least 20 bad packets, 5 of
                           them on VL 7, must be seen committed before their
                           verdicts. DISC_BAD_PKT of each input must equal its bad
                           packets less those forwarded stomped, ERR_COUNT[CRC] its
                           bad packets and DISC_LIFETIME the timed-out packets.
                           Outputs 4 to 7 then stall while the inputs use every
                           credit of every VL. No input may count DISC_NO_CREDIT,
                           no limit may move back, every good packet and replay
                           leaves once, and once drained every input offers all the
                           cells that back credit.
recovery             32    Three inputs flood one output on four VLs with           Cycles from the drop to the
                           deterministic and adaptive packets, then its link        last count
                           drops. Its transmit side offers nothing, every packet
                           for it alone is counted (DISC_STRANDED or DISC_HOQ at
                           its input, DISC_FLUSH at the port, never DISC_FLUSH at
                           an input) within HOQ_LIMIT plus 64 cycles, read at
                           that deadline, and adaptive packets leave on their live
                           candidates. The last commit to the port must come
                           less than 4 cycles after its link fell.
random_mixed_a0      8     The traffic of random_mixed with A = 0.                  As random_mixed
random_mixed_a1      8     The traffic of random_mixed with A = 1.                  As random_mixed
adaptive_rewrite     8     An adaptive block rewritten over APB while its packets   Adaptive packets of the new
                           wait for credit: the waiting packets leave only on the   block that passed the old
                           old options, new ones on the new options, and no
                           deterministic packet of the new block passes them.
adaptive_no_credit   8     Every adaptive candidate without credit and the          Cycles to leave after the
                           deterministic port's link down: no discard while         credit returns, DISC_HOQ at
                           ``HOQ_LIMIT`` is off, all leave when credit returns;     each input
                           with the limit on, none discarded before it and each
                           counted once as DISC_HOQ.
adaptive_pass        8     A 4,160-byte adaptive packet that fits no candidate's    Cycles at which each packet
                           credit, then 64-byte deterministic packets of its        left
                           block: they wait until it has left. Then a 64-byte
                           adaptive packet passes a waiting deterministic one.
bad_hdr_seq          8     A one-beat data packet on VL 9 from one input and a      DISC_BAD_HDR, NAKs and
                           400-byte management packet (LEN 100) from another, each  replays per input
                           in sequence with a good CRC and five good single-beat
                           packets right behind it to an idle output. Each bad
                           packet is counted once as DISC_BAD_HDR, the good packets
                           leave once and in order within 3,000 cycles, and with
                           retry no NAK is sent and nothing is replayed.
restart_flush        8     An output's PCS holds ``i_tx_ready`` low while one input Data beats before ACTIVE,
                           sends it 150 single-beat packets. The output's host then packets delivered and
                           restarts its link with the link up, and ``i_tx_ready``   flushed
                           rises 150 cycles later. From the restart to the output's
                           first control beat of ACTIVE no data beat may leave but
                           the one offered before the restart, which the host
                           drops. Every packet not delivered after the handshake is
                           counted once as DISC_FLUSH, with retry the offered one
                           too.
init_ack_answer      8     Right after an idle ACTIVE port's interval control beat, Cycles to each answer
                           its host sends INIT with INIT_ACK, a late copy of its
                           CONFIRM beat, on four ports, alone and beside traffic on
                           other ports. The port must answer with a control beat of
                           ACTIVE within 48 cycles of taking the beat (32 for the
                           beat to take effect and 16 for the transmit path) and
                           must not restart.
len_short            8     Single packets of 400, 4,160 and 256 bytes whose LEN is  Counters moved by each
                           one beat short of their bytes, with the CRC good over    packet
                           the bytes sent and a good packet behind each. Each moves
                           ERR_COUNT[LEN] by 1 and no other receive error counter.
ctl_neither          8     A control beat with a good CRC and neither INIT nor      Blocks and packets sent
                           INIT_ACK moves CTL_BAD by 1, and its port stays ACTIVE.  against the credit
                           Then a host that grants 100 blocks on VL 0 sends such a
                           beat with every limit 1,500 blocks higher and no other
                           control beat for 1,500 cycles, while twelve 4,160-byte
                           packets are sent to it. The port must send at most 100
                           blocks, and every packet leaves once credit returns.
seq_after_write      8     On three VLs that an output does not credit, an input    Counts and replays per pair
                           takes a single-beat packet with a CRC error and a good
                           one right behind it for that output, so both are written
                           and neither is committed. With retry DISC_BAD_PKT and
                           DISC_SEQ each move by 1 and nothing else is counted, and
                           without retry only DISC_BAD_PKT moves. Once credit
                           returns the good packet leaves, after the replayed one
                           with retry.
flush_count          8     511 single-beat packets go to a host whose control beats Cycles to the last count
                           are all lost, then its link drops with HOQ_LIMIT 100 and
                           TIME_PRESCALE 0. With retry all 511 are counted as
                           DISC_FLUSH within 164 cycles (HOQ_LIMIT ticks plus 64),
                           no more while the link stays down and none at the next
                           link init. The base build holds none of them and counts
                           none.
latency              32    First beat in to first beat out of an uncontended        Each figure and the worst
                           packet, five port pairs, 64 to 4,160 bytes, and
                           4,160-byte packets with idle cycles inside as a
                           400 Gb/s PCS leaves them (5): at most 40 cycles.
latency_idle         32    As latency for 4,160-byte packets with MAX_RX_IDLE idle  Each figure and the worst
                           cycles in one stretch after the first beat and spread
                           through the packet: at most 40 cycles.
throughput           32    256-byte packets to uniform random other ports on eight  Every output and the
                           VLs, hosts paced at 400 Gb/s: every output at least      minimum, cycle accounting
                           90% of 400 Gb/s over 50,000 cycles after a 2,000-cycle   per output and input,
                           warm-up, and the weakest output at least the README's    mean output
                           figure for the build.
throughput_saturated 32    As throughput with the hosts at the full beat rate: no   As throughput
                           loss or hang, every counter reconciled.
line_rate            32    A permutation of 128-byte packets on one VL at 400 Gb/s  Gb/s per flow, cycle
                           with no input to itself: every output within 1% of its   accounting per output and
                           input's offer over 20,000 cycles, and no host waits for  input
                           credit. Then one flow alone with 128-, 256-, 384- and
                           4,160-byte packets, each within 1% of 400 Gb/s.
==================== ===== ======================================================== ===========================

The target tests fail when their figure misses the requirement and when they
run at any other port count than 32. The throughput test also fails, with a
message of its own, when its weakest output carries less than the figure that
the README gives for the build, so that a slowdown fails it while the target
is a known failure.

The hosts of the throughput and line-rate tests are paced to 400 Gb/s of
packet bytes, header and CRC included, and each prints the share of its beat
slots taken by data and by control beats. Both tests set ``CTL_THRESHOLD`` to
32 blocks in the switch and in every host. The throughput test then sets its
hosts to 200 blocks, and every host advertises 1,500 blocks on each VL. At the reset value of 8 blocks,
128-byte packets at 400 Gb/s need a control beat every fifth packet in each
direction, so data and control beats would need 104% of the beat slots and a
link could carry only 384 Gb/s. A host fails the test when it offers more than
400 Gb/s, or less without having waited for credit, by more than its pacing
allows (the largest packet and one of its own packets over the window).
``+line_bytes=N`` and ``+line_vls=N`` run ``line_rate`` with other packet
sizes and with each flow spread over VLs 0 to N-1, to check the pacing where
the switch can carry it, and such a run then fails its size check.
The saturated throughput run lets the hosts send at the full beat rate.

Rewinds back to back
~~~~~~~~~~~~~~~~~~~~

``rewind_periodic`` drives the design review's case T1 on its own. Each
sender's channel has no delay in either direction, which is the least the
channel allows, so the switch's NAK reaches the host while the last packet of
the batch is still on the wire, and the host starts the replay at the next
packet boundary. The test takes the round trip as the cycles from the switch
taking the bad packet's last beat to the first edge at which it could take a
replay started by the NAK. It was 13 cycles in every batch of both tests on
the default build (``make top-rewind_periodic.default`` and ``make
top-rewind_periodic_held.default``, seeds 1 to 3). The seed changes only the
payloads, so every seed gives the same cycles. The senders send their own
control beats every 4,096 cycles and time out a replay after 16,384 during the
batches, which a partner's ``CTL_INTERVAL`` and ``REPLAY_TIMEOUT`` allow, so
that no control beat or timeout lengthens a batch.

With the outputs taking every beat, each bad copy is committed before its
verdict and leaves stomped, so by the architecture the read engine frees the
bad packet and the freer takes only the three behind it.
``rewind_periodic_held`` holds the outputs, because the specification's rule
that a sender within its credit never causes a drop holds whatever the outputs
do. There the bad copies wait in their lanes, and 46 of the 48 are counted as
DISC_BAD_PKT with the three packets behind them as DISC_SEQ, so the freer
takes all four packets of those batches as in the review's case. The other two
are committed when the outputs' credit returns and leave stomped once
``i_tx_ready`` rises.

The base build has no retry, so there is no rewind and no replay. The tests
run there with their own expectations: every batch is four new packets sent
as credit allows (a bad packet every 68 to 104 cycles with the outputs
running, ``make top-rewind_periodic.base``), every bad packet is counted once as DISC_BAD_PKT or left stomped,
nothing is counted as DISC_SEQ or DISC_NO_CREDIT, and the rest leave.

Two switches
~~~~~~~~~~~~

``tb_fabric`` joins two switches of 20 ports by four link channels on ports 16
to 19, with 16 hosts on ports 0 to 15 of each. Twenty ports is the smallest
size that holds 16 hosts and the four links. The subnet manager computes
up*/down* routes for the pair and programs each switch through its own APB
port. Each switch has its own reference model, and the scoreboard checks every
packet at each hop: the legal output set and VL of that switch, the
deterministic order per input, VL, block and output of that switch, and the
payload. At the end, the discard, error, ``TX_PKTS`` and ``RX_PKTS`` counters
of every port of both switches are reconciled. Credit is reconciled only by the
single-switch tests.

The reference model of each switch must be told when each of its outputs goes
up, through its link log, because a lookup takes an output as up only from
that log.

The routes place the first entry of every block, the deterministic one, on
link 0, so deterministic traffic between the switches overloads that link.

================= ========================================================================
Test              What it checks
================= ========================================================================
fabric_mixed      Every host sends random sizes on all 16 SLs to every LID of every other
                  host, with a different SL-to-VL map on every output of both switches,
                  ``i_tx_ready`` high 80% of cycles and receive gaps.
fabric_spread     The 16 hosts of switch 0 send 256-byte packets to uniform random hosts of
                  switch 1 at full load, first to the deterministic LIDs, then (A = 2) to
                  the adaptive ones. With adaptive LIDs the four links together must carry
                  at least 3.6 times 400 Gb/s, and every link must be within 10% of their
                  mean, over 3,000 cycles after a 1,500-cycle warm-up.
fabric_periodic   As fabric_spread, but every host repeats one 2,048-byte packet and three
                  64-byte ones in step, the period of a tie-break pointer over four
                  candidates. The same targets apply.
================= ========================================================================

Each test prints the Gb/s of every link in each phase. ``+warmup=N`` and
``+window=N`` change the measured window. The base build runs the
deterministic phase only.

Running
-------

``make test`` builds ``tb_switch`` once per build (default and base) and runs
every test named in ``TOP_TESTS`` of ``dv/tb/tests.mk`` with ``SEED`` (1 when
not given). ``TOP_TESTS_32`` names the target tests, which need a build with
``TOP_PARAMS_32`` (``NUM_PORTS=32``). ``make top-<test>.<build>`` runs one
top-level test with its summary, for example ``make top-random_mixed.base``,
and ``make unit-<name>`` one unit test.

To run one test by hand in Verilator, from the repository root::

    verilator --binary --timing --assert -Wno-fatal -LDFLAGS -lz \
        -Mdir build/tb/obj --top-module tb_switch \
        -f rtl/macros/models.f -f rtl/iw_switch.f -f dv/tb/files.f -GNUM_PORTS=8
    build/tb/obj/Vtb_switch +test=random_mixed +seed=1

Add ``-GADAPTIVE_EN=0 -GRETRY_EN=0`` for the base build.

What runs in CI
---------------

``.ci/run`` installs the packages it needs, checks the tools and runs
``make -k ci``, which runs the steps of ``make lint test elab mutants formal`` from
one pool of job slots. Make starts the steps in the order they are listed
whenever a slot is free: the team simulator's tests first, because they hold
the longest runs, then the mutant table, each lint, the formal proofs,
Verilator's tests and each elab. Within each simulator the longest tests start first, so the lints and
the mutant table run beside the tests and not after them. The output of the
steps is printed line by line as they run. The ``-k`` lets every step run and report
even when an earlier one fails, and the run ends with the test totals of each
simulator.

The mutant table runs ``MUTANT_JOBS`` rows at once in its one slot, each
chain of rows one after another, and ``.ci/run`` gives the pool that many
slots fewer, less the one the table takes. The table gets about three eighths
of the cores and at least two chains, so below 8 cores the cores are
oversubscribed on purpose, because a single chain would finish long after the
rest. ``.ci/run`` counts a cgroup's CPU quota as well as the cores that
``nproc`` reports.

=======  ==============  ===================
Cores    ``JOBS`` slots  ``MUTANT_JOBS``
=======  ==============  ===================
2        2               2
4        3               2
8        6               3
=======  ==============  ===================

=============  =============================================================
Target         What it runs
=============  =============================================================
``lint``       Verilator ``-Wall`` and slang on the default and base builds
               at 32 ports, in the caller's job slots
``test``       The team simulator and Verilator at once, sharing ``JOBS``
               slots. The team simulator runs every unit test,
               ``TOP_TESTS`` on both builds at 8 ports, ``FABRIC_TESTS`` on
               two 20-port switches and ``TOP_TESTS_32`` at 32 ports on both
               builds. Verilator runs
               every unit test but the three allocator testbenches.
``elab``       The synthesis lint with the chip rules on both builds
``mutants``    Every row of the mutant table, then the count of each verdict
=============  =============================================================

Within each simulator the allocator's unit tests and the 32-port tests start
first and the top-level tests next, because they take longest, so the other
unit tests fill the slots that are left. Each testbench is built once per
simulator and build, and every test of that build shares it.

Every test runs on one seed. A test that passes in one simulator and fails in
the other is a race in the testbench or the RTL until shown otherwise.
Verilator starts every run from random values (``+verilator+rand+reset+2``),
and the team simulator runs in four states, so a design that reads a register
before its reset fails in one or the other. A test that fails in one simulator
alone is listed in ``dv/tests/known_failing.txt`` as ``<sim>:<test>`` with its
reason.

Each line of ``dv/tests/known_failing.txt`` names a test, gives the pattern of
its known failure (``match="..."``, an extended regular expression) and the
reason. A failure counts as known only when every error line of the test's
log, other than the testbench's closing count, matches the pattern, and at
least one of them or the run's result (for example a time-out) does. Any
other failed check or assertion of the same test fails the target, and so
does a listed test whose line has no pattern. The simulator's marker of an
error line is set per simulator, and the summary fails a listed test in a
simulator that has none.

The hosts run link-level retry on the default build and not on the
base build. Other seeds are run by hand and not in CI.

CI cost
~~~~~~~

Every step of CI writes its CPU time (user and system), wall time and peak
memory to a ``.time`` file: a test run beside its result, a testbench build
in its build folder, a mutant row in its own folder, and each lint and elab
in ``build/cost/``. ``scripts/ci_cost`` adds them up by group, and
``.ci/run`` prints that table before the test totals. You list every step,
costliest first, with ``scripts/ci_cost --steps``. A time file without its
figures fails the report, because its step would otherwise count as free.
The formal proofs write no time file, so the table leaves them out (about
two and a half minutes in all in the last CI run, 109 s of them the lane's
proof).

Every step of CI that can hold 1 GB or more (a Verilator lint or build, the
synthesis lint, and a top-level or allocator run in the team simulator, the
mutant rows' runs included) waits in ``scripts/admit`` until its ticket is the
oldest one waiting and its estimate (a peak of CI runs rounded up, in the
Makefile's ``MEM_`` variables) fits beside those of the running steps. The
budget is the machine's memory or its cgroup's limit (``memory.max``),
whichever is smaller, less 3 GB, unless you set ``MEM_BUDGET_GB``, and a step
larger than the whole budget runs alone. A waiting step keeps its job slot,
which cannot deadlock, because the admitted steps wait for nothing.

The figures below were taken one job at a time on the shared 8-core build
machine while other work loaded it (a load average of 20 to 34), so only the
CPU times are compared. "Before" is the flow as it was and "after" includes
the changes described below the table. Each unit build ran with
``SIM_BUILD_JOBS=2``.

=========================================  ==========  ==========  =======  =============================================
Step                                       CPU before  CPU after   Peak GB  Target
=========================================  ==========  ==========  =======  =============================================
Verilator lint, default build              521 s       332 s       4.8      ``make lint-default``
slang lint, default build                  not timed   8.5 s       0.56     ``make lint-default``
Verilator lint, base build                 not timed   309 s       4.4      ``make lint-base``
slang lint, base build                     not timed   10.3 s      0.52     ``make lint-base``
Synthesis lint, default build              not timed   22.0 s      0.87     ``make elab-default``
Synthesis lint, base build                 not timed   19.5 s      0.68     ``make elab-base``
``single_packet.default``, team sim.       46 s        24 s        1.0      ``make top-single_packet.default``
``random_mixed.default``, team sim.        not timed   42 s        0.91     ``make top-random_mixed.default``
``random_mixed.base``, team sim.           89 s        43 s        1.1      ``make top-random_mixed.base``
``credit_wrap.default``, team sim.         158 s       89 s        1.4      ``make top-credit_wrap.default``
``vl_arb.default``, team sim.              149 s       127 s       1.6      ``make top-vl_arb.default``
52 8-port tests, default build, team sim.  not timed   25.7 min    1.6      ``make top-<test>.default``, each test
``tb_switch`` build, team simulator        0.3 s       0.3 s       0.08     ``make top-random_mixed.base``, its build
``tb_switch`` build, Verilator, 8 ports    not timed   790 s       1.3      ``make top-single_packet.default``
                                                                            ``SIM=verilator TOP_IN_VERILATOR=1``
                                                                            ``SIM_BUILD_JOBS=2``, its build
``single_packet.default``, Verilator       not run     16 s        0.03     ``make top-single_packet.default``
                                                                            ``SIM=verilator TOP_IN_VERILATOR=1``
``random_mixed.default``, Verilator        not run     22 s        0.03     ``make top-random_mixed.default``
                                                                            ``SIM=verilator TOP_IN_VERILATOR=1``
52 8-port tests, default build, Verilator  not run     19.2 min    0.04     ``make top-<test>.default``, each test
                                                                            ``SIM=verilator TOP_IN_VERILATOR=1``
``tb_secded`` build, Verilator             116 s       72 s        0.66     ``make unit-secded SIM=verilator``
``tb_link_pair`` build, Verilator          141 s       63 s        0.70     ``make unit-link_pair SIM=verilator``
``tb_link_retry`` build, Verilator         85 s        not timed   0.32     ``make unit-link_retry SIM=verilator``
``tb_rx_link`` build, Verilator            48 s        38 s        0.44     ``make unit-rx_link SIM=verilator``
``tb_lookup`` build, Verilator             40 s        27 s        0.37     ``make unit-lookup SIM=verilator``
=========================================  ==========  ==========  =======  =============================================

Each row is one job alone. The "before" figures of the Verilator unit
builds are those of the same builds with a file per class, and the team
simulator's "before" runs are the same command lines with the simulator's
build threads left at their default.

The team simulator compiles the design inside every run, and by default it
keeps a thread per core for that build and its output beside the one
simulation thread. Each run is now held to one build thread as well, which
took 15% to 52% off the CPU time of the four pairs of runs above and gave
the same traffic signatures. Each pair was run back to back, so both saw
about the same load. The 52 tests of the default build then took 25.7
CPU-minutes together (17 minutes one after another), 29.6 s a test on
average, with ``vl_arb`` (112 s) and ``credit_wrap`` (81 s) the longest.
Four of them failed, each as ``dv/tests/known_failing.txt`` lists it. The
mutant rows run through the same command and were not timed.

Runs cannot share one compile in the team simulator, because it has no compiled
image that a later run can load, and the compile is small beside the run:
``tb_switch`` at 8 ports stopped after one tick took 3.4 s of CPU time, so
compiling once per build would save about 6 CPU-minutes over the 104 8-port
runs. The build step stays a parse and elaboration, which reports a compile
error once per testbench. The simulator's notes in ``tools/`` say what was
tried.

Verilator's ``--lint-only`` runs the whole conversion to C++ without writing
it, and for the default build at 32 ports its DFG optimization took 184 s of
the 527 s in Verilator's stage report. The lint now runs with ``-fno-dfg``.
Both builds gave no message with it, as the default build did without it.
On a small module with a false loop through a bit slice it gave one more
warning (``UNOPTFLAT``) than without it, because DFG had taken the loop
apart. The other large stages were the emit stage (62 s), although a lint
writes no C++, and the unrolling of loops (29 s).

A Verilator unit testbench is compiled as one file. With a file per class,
each of about a hundred small files loaded a precompiled header of about
190 MB, which cost more than the code itself.

The receive link layer (with its framing and verdict) and the lookup take
their port as an input (``i_port``) in place of the parameter ``PORT``, which
only their assertion messages read, so their copies in the ports are alike.
The port itself, the input buffer and the transmit link layer still take
``PORT``, so Verilator still copies the port once per position, and the
effect of this change alone on the lint was not measured apart from
``-fno-dfg``.

The mutant table was not changed. Each row runs exactly the test that the
table names and ends at its first error, and every test named runs once
without a mutant first. The rows that name ``sw_alloc`` pay for a 32-port
allocator, and the waived row m19 runs that whole test.

These were not timed one at a time: the 8-port tests of the base build, the
32-port and two-switch tests, the allocator's unit tests, the other unit
tests, the other Verilator unit builds and the mutant table by row. The
whole of ``.ci/run`` took 311 CPU-minutes before these changes, and earlier
figures of this section, taken at a load of 24 to 50 and partly estimated,
put the team simulator's runs (tests and mutant rows) at about 200 of them.
If those runs lose a third of their CPU time, about the middle of the
runs above, and with the savings in lint and in the Verilator unit builds,
CI needs about 230 CPU-minutes, which is about 115 minutes on 2 cores with
both kept busy the whole time. That is an estimate and not a run. CI has not been run on 2 cores, nor whole on 8 cores
since these changes, so it has not been shown to meet its aims of under 100
minutes on 2 cores and at most 30 on 8.

The 52 tests of the default build were run in Verilator too, one after
another on one build. They took 19.2 CPU-minutes, 22 s a test on average,
and gave the same verdicts as in the team simulator: 48 passed, and
``early_end_link``, ``early_end_reset``, ``rx_idle_limit`` and
``bank_pressure`` failed at the same first check. Adding the 8-port
top-level tests in Verilator on both builds would cost two builds of about
13 CPU-minutes each and about 40 CPU-minutes of runs, about 65 CPU-minutes
more, which would take CI further past 100 minutes on 2 cores, so
``TOP_IN_VERILATOR`` stays 0 in CI.

Verilator builds
~~~~~~~~~~~~~~~~

Verilator writes the code of every process once per instance, even with
``-fno-inline``, so the C++ of a testbench grows with the number of instances
and not with the number of modules. The 8-port ``tb_switch`` of the default
build, as ``make build/sim/verilator/switch-default/build.status SIM=verilator
SIM_BUILD_JOBS=2`` builds it with the receive link layer and lookup taking
their port as an input, gives 168 MB of C++ in 830 files by Verilator's own
report. Its Verilator step took 112 s of CPU time and 1.3 GB, and the whole
build, with two compile jobs, 790 s of CPU time and 12 minutes at a load of
about 30 on 8 cores. The largest parts are these:

=====================  ===========  ================================================
Module                 C++ (MB)     Instances at 8 ports
=====================  ===========  ================================================
``iw_order_lane``      27.7         72 (9 lanes in each port)
``iw_alloc_req``       25.4         8 (one per input, 33 outputs each at 32 ports)
``iw_alloc_round``     21.5         1
``iw_crc32``           8.9          2 per port
``iw_vl_arb``          7.4          8 (one per output)
``iw_alloc_commit``    6.5          1
``iw_ibuf_laneq``      5.3          1 per port
``iw_ibuf_free``       4.7          1 per port
``iw_secded_dec``      4.6          41 per port (buffer, lane queues, table, replay)
``iw_alloc_queues``    4.4          1
=====================  ===========  ================================================

The SECDED decoder gave 29.5 MB of the 197 MB of an earlier build, before
the rewrite below.

On that build, two 8-port tests ran at these speeds, each alone at a load of
20 to 34 on 8 cores. The cycle count is the testbench's own at the end of the
test. The team simulator's CPU time includes its compile of about 3 s, and
Verilator's leaves out its build.

===========================  ===============  =======  =====  ======  =====================
Test                         Simulator        Cycles   CPU s  Wall s  Cycles per CPU second
===========================  ===============  =======  =====  ======  =====================
``single_packet.default``    team simulator   15,255   24     12      640
``single_packet.default``    Verilator        15,255   16     17      960
``random_mixed.default``     team simulator   14,041   24     15      590
``random_mixed.default``     Verilator        14,091   22     24      650
===========================  ===============  =======  =====  ======  =====================

The targets are ``make top-<test>.default`` and ``make top-<test>.default
SIM=verilator TOP_IN_VERILATOR=1``. An earlier run of ``random_mixed`` in the
team simulator, at a higher load, took 42 s of CPU time, so the load moves
these figures by up to a factor of two.

Three constructs were rewritten so that Verilator writes less per instance.
The SECDED decoder used to compare the syndrome with the position of each data
bit, which Verilator wrote out as one expression per bit. It now decodes the
syndrome once to a one-hot position and takes the data positions from it as
slices, because the data bits between two powers of two sit in one run. Both
coders read their masks from a constant table that ``scripts/secded_table``
writes into them, and the encoder takes its overall parity from the data
alone. The flop FIFO writes its entries by pointer in place of a compare for
each entry, and reads by pointer too when its depth is a power of two. Other
depths keep the compare on the read, because an index past the array reads an
undefined value in synthesis. Built alone with the Verilator flags of ``make test``
(``verilator --cc`` with ``--top-module`` set to the module), the decoder at
64 data bits gives 47 KB of C++ where it gave 103 KB, and a FIFO of 8 entries
of 1,045 bits gives 79 KB where it gave 144 KB.

The ordering window and its lanes take their port as an input (``i_port``),
which the switch ties, and a lane checks its order rule with one assertion per
slot over a mask of the other slots. Built alone as above at
``NUM_PORTS=8``, a lane gives 0.54 MB of C++ where it gave 0.58 MB, and the
window with its nine lanes 4.1 MB where it gave 4.4 MB.

With dependent requests the lane selects its request and the predecessor with
one-hot AND-OR terms, judges a refilled descriptor beside its slots, and checks
its commits, requests and order with one assertion each rather than one for
every slot. Built alone as above, the window with its nine lanes now gives
3.05 MB of C++ where the release with express requests gave 4.1 MB, and the
Verilator build of ``make unit-order_window SIM=verilator`` 5.3 MB where it
gave 7.8 MB. Verilator still writes the lane's logic once for each of its nine
instances, because each instance reads its own slice of the lane queues.

The models of the register-file macros write a masked word whole, because a
write bit by bit gave another 26 MB. A testbench flip made while the clock is
high waits for the falling edge, so a masked write beside it cannot undo it.

Verilator joins the C++ of ``tb_switch`` and ``tb_fabric`` into
``SIM_BUILD_GROUPS`` (32) files of about 6 MB, which ``SIM_BUILD_JOBS`` (4)
compile jobs take at ``-O1``, each in about 400 MB. A compile of two files of
about 100 MB each never finished on the build machine, and a compile of every
small file alone pays again for the precompiled header of the whole design,
which costs about 11 s of CPU time where the code of a 1 MB file costs 3 s at
``-O0``. Verilator's own step took 2 to 12 minutes and up to 1.7 GB for the
8-port ``tb_switch``, as the load of the build machine varied. A unit
testbench is small enough to compile as one file without the header
(``VERILATOR_UNIT_MAKE``).

A module placed many times could be compiled once as a Verilator hierarchical
block, but two things prevent it today. First, the port and most of its units take their position as a parameter
(``PORT``), so no two ports are alike. The ordering window, the receive link
layer and the lookup take it as an input, and the port itself, the input
buffer and the transmit link layer do not yet. These
parameters also
make Verilator copy and check the port once for each port, in lint and in
every build. On a copy that left them at their defaults, Verilator's own step
for the 8-port ``tb_switch`` spent 193 s in its stages, where the design as it
is took 362 s on the same loaded machine. The 32-port Verilator lint of
``make lint`` takes about 5 CPU-minutes and 4.8 GB for each build ("CI
cost" above).
Second, Verilator 5.052 refuses a hierarchical block (``Unsupported: --lib-create
with --timing and delays``) when any package in the file list has a delay.
The testbench package has one, the 1 ps wait of ``change_link`` in the
environment class, and no RTL package has any.

These checks are not in CI:

- The 8-port top-level tests in Verilator (``make test
  TOP_IN_VERILATOR=1``). On this release's sources before the lane queue's
  refill mask, the 142 result targets of both builds were run by hand at seed
  1 with ``SIM=verilator TOP_IN_VERILATOR=1`` and two jobs, and all 71 tests
  passed on both builds. On the final sources, the 17 tests that the release
  touches passed on both builds. The default build's ``tb_switch`` took 527 CPU-s
  and 1.51 GB with one compile job, the base build's 497 CPU-s, and the runs
  32.4 and 26.2 CPU-minutes, 75.7 CPU-minutes in all, which would take CI past
  its time on 2 cores. Their runs used to stop at time 0, because the
  allocator's grant checks fired on the random start values before reset, and
  they now wait for reset.
- The 32-port and two-switch tests in Verilator. A 32-port build holds four
  times the port logic of the 8-port one and sixteen times the allocator's
  request stages, so its C++ would be several times the 168 MB above.
- The allocator's three unit testbenches in Verilator. The Makefile still
  leaves them out. ``tb_sw_alloc_rate``, which holds one 32-port allocator,
  was built twice by hand with the Makefile's Verilator commands and two
  compile jobs, on two versions of the allocator. Verilator's own step took
  2.8 to 3.1 minutes and 2.2 GB and left 262 to 274 MB of C++ in 283 to 289
  files, and the compile took 7.4 to 12.6 minutes (at most 0.74 GB). A run of
  11,000 cycles took 3.3 to 3.7 minutes, where the team simulator took 6.4 on
  the same sources. ``tb_sw_alloc`` holds a 32-port and two 8-port
  allocators and ``tb_sw_alloc_flow`` two 32-port ones, and neither was
  built.
- The target measurements of ``make targets``: ``throughput``,
  ``throughput_saturated`` and ``line_rate`` at 32 ports, and
  ``fabric_spread`` and ``fabric_periodic`` on two switches. A 32-port
  throughput run takes over an hour in the team simulator, and
  ``fabric_spread`` on the default build about 45 minutes.
- Line and branch coverage (``make coverage``), described below.

Coverage
~~~~~~~~

``make coverage`` builds every Verilator testbench of ``make test`` again with
``--coverage-line``, runs the unit tests and the 8-port top-level tests on
both builds at ``SEED`` (1 when not given), and then runs ``make
coverage-report``. That target merges the counts of every run with
``verilator_coverage`` into ``build/coverage/coverage.dat``, writes the
annotated sources to ``build/coverage/annotated/``, lists every line and
branch that was never hit in ``build/coverage/missed.txt``, and prints the
figures of each file of ``rtl/``. It names every test result that left no
counts, for example a run that crashed. You can run ``make coverage-report``
again on the counts of earlier runs. ``make coverage`` fails when a test fails
other than as ``dv/tests/known_failing.txt`` lists it, and when the lines or
the branches of the whole RTL are below 90%. It leaves out the allocator's
three unit testbenches, as ``make test`` does in Verilator.

Verilator's ``--coverage-line`` places a counter in every block of procedural
code (a line point) and on each arm of every ``if`` and ``?:`` (a branch
point). The arm of an ``if`` without ``else`` has its own point. Each point
names the source lines of its block. ``scripts/coverage_report`` reads the
merged points and counts two figures per file:

- Lines are the source lines that the points name. A line is hit when any
  point that names it counted. A line that holds a whole one-line ``if`` is
  hit when the condition was evaluated, so an arm on that line that never ran
  shows only in the branches.
- Branches are the arms of every ``if`` and ``?:`` and every case item.
  Verilator files case items as line points, and so is the arm of an ``if``
  whose other arm has no point of its own (the first arm of an ``else if``
  chain, for example), and the report counts them as branches. A case
  without ``default`` has no arm for no match.

Points are merged over instances, testbenches and builds by their place in
the source, so an arm counts as hit when any instance took it in any run. A
continuous assignment without ``?:`` has no point and is in neither figure.
Verilator places no point in an assertion or in an arm that calls ``$error``,
``$fatal`` or ``$stop``, so the failure arms of the RTL's own checks are not
counted. Verilator 5.052 does not count an ``if`` arm that returns from a
function, even when it runs (seen on a module of a few lines), so such an arm
and the lines that only it names read as never hit. ``missed.txt`` marks
every missed arm that holds a ``return``. Code that no testbench elaborates,
such as a generate arm of a parameter value that no build or unit test uses,
has no point either. The lcov
file of ``verilator_coverage --write-info`` is not used, because it gives
branch records to every line with several points, blocks included, and none
to a case item alone on its line.

Every exclusion is listed here.

=======================================  ======================================================
What is left out                         Reason
=======================================  ======================================================
``rtl/macros/``                          Simulation models of the PDK's memory macros, which
                                         synthesis replaces by the macros themselves.
Code between ```ifndef SYNTHESIS`` and   Checkers that watch the design in simulation and that
its ```endif``                           synthesis drops.
The functions ``shift_forward``,         Only the elaborator runs them, to compute the constant
``shift_back``, ``data_row``,            tables ``DATA_ROWS`` and ``SHIFT_ROWS``, so they leave
``data_matrix``, ``square_columns`` and  no logic behind.
``shift_matrices`` of ``iw_crc32``
=======================================  ======================================================

The figures below are those of ``make coverage-report`` over the runs of
``make coverage`` at seed 1, on sources digest ``9a231c4ee1c4`` (the digest
that synthesis prints for the files of ``rtl/iw_switch.f``). The runs were
the 17 Verilator unit tests, the 71 8-port top-level tests on the default
build and the 71 on the base build, and every run passed. The allocator's
three unit testbenches were not run, so the allocator's files were measured
by the top-level tests alone.

=========================  =========  ======  =========  ======  ========
File                       Lines      %       Branches   %       Left out
=========================  =========  ======  =========  ======  ========
``iw_alloc_accept.sv``     23/23      100.0%  4/4        100.0%  0
``iw_alloc_commit.sv``     221/224    98.7%   42/44      95.5%   0
``iw_alloc_grant.sv``      4/4        100.0%  2/2        100.0%  0
``iw_alloc_pick.sv``       8/8        100.0%  2/2        100.0%  0
``iw_alloc_refund.sv``     35/35      100.0%  8/8        100.0%  0
``iw_alloc_req.sv``        90/90      100.0%  12/12      100.0%  0
``iw_alloc_round.sv``      122/122    100.0%  22/22      100.0%  0
``iw_alloc_starve.sv``     135/135    100.0%  28/28      100.0%  0
``iw_crc32.sv``            64/64      100.0%  23/23      100.0%  19
``iw_err_mon.sv``          201/201    100.0%  66/67      98.5%   0
``iw_err_mon_port.sv``     30/30      100.0%  12/13      92.3%   1
``iw_fifo.sv``             25/25      100.0%  17/17      100.0%  0
``iw_fwd_table.sv``        60/60      100.0%  22/22      100.0%  0
``iw_ibuf.sv``             99/99      100.0%  39/39      100.0%  7
``iw_ibuf_cmdq.sv``        34/34      100.0%  7/7        100.0%  0
``iw_ibuf_credit.sv``      194/194    100.0%  88/89      98.9%   12
``iw_ibuf_free.sv``        49/49      100.0%  8/8        100.0%  1
``iw_ibuf_held.sv``        53/53      100.0%  16/16      100.0%  18
``iw_ibuf_laneq.sv``       209/209    100.0%  53/53      100.0%  11
``iw_ibuf_rd.sv``          143/143    100.0%  41/41      100.0%  0
``iw_ibuf_release.sv``     27/31      87.1%   8/10       80.0%   10
``iw_ibuf_strand.sv``      116/116    100.0%  32/32      100.0%  0
``iw_ibuf_walk.sv``        91/91      100.0%  25/25      100.0%  4
``iw_ibuf_wr.sv``          203/203    100.0%  72/72      100.0%  0
``iw_lookup.sv``           132/132    100.0%  47/47      100.0%  0
``iw_order_lane.sv``       245/245    100.0%  45/45      100.0%  0
``iw_order_window.sv``     84/84      100.0%  28/28      100.0%  0
``iw_port.sv``             22/22      100.0%  4/4        100.0%  0
``iw_ram_1r1w.sv``         19/19      100.0%  8/8        100.0%  17
``iw_ram_1rw.sv``          10/10      100.0%  6/6        100.0%  6
``iw_regs.sv``             117/120    97.5%   82/84      97.6%   0
``iw_regs_ft.sv``          31/31      100.0%  9/9        100.0%  0
``iw_regs_global.sv``      86/86      100.0%  49/49      100.0%  0
``iw_regs_mrx.sv``         96/96      100.0%  36/37      97.3%   0
``iw_regs_mtx.sv``         56/56      100.0%  20/20      100.0%  0
``iw_regs_port.sv``        102/102    100.0%  51/53      96.2%   2
``iw_rr_arb.sv``           11/11      100.0%  7/7        100.0%  0
``iw_rx_frame.sv``         161/161    100.0%  78/78      100.0%  0
``iw_rx_link.sv``          0/0        n/a     0/0        n/a     11
``iw_rx_verdict.sv``       113/113    100.0%  42/42      100.0%  0
``iw_secded_dec.sv``       4/4        100.0%  2/2        100.0%  0
``iw_secded_enc.sv``       3/3        100.0%  0/0        n/a     0
``iw_stage.sv``            83/83      100.0%  39/39      100.0%  0
``iw_sw_alloc.sv``         25/25      100.0%  10/10      100.0%  0
``iw_tx_credit.sv``        50/50      100.0%  24/24      100.0%  0
``iw_tx_ctl.sv``           109/109    100.0%  56/57      98.2%   0
``iw_tx_link.sv``          171/171    100.0%  82/83      98.8%   0
``iw_tx_out.sv``           64/64      100.0%  31/31      100.0%  4
``iw_tx_replay.sv``        178/178    100.0%  91/92      98.9%   0
``iw_tx_replay_store.sv``  27/27      100.0%  5/5        100.0%  0
``iw_vl_arb.sv``           256/256    100.0%  76/79      96.2%   0
``iw_xbar.sv``             33/33      100.0%  4/4        100.0%  0
Total                      4524/4534  99.8%   1581/1599  98.9%   123
=========================  =========  ======  =========  ======  ========

"Left out" counts each file's points under the exclusions above.

The lines and the branches of the whole RTL are above the required 90%.
Only ``iw_ibuf_release.sv`` is below 90%, with 27 of 31 lines and 8 of 10
branches. Verilator's own summary in ``build/coverage/annotate.log`` gives
lower figures (91.9% of lines and 80.1% of branches), because it counts the
points of every instance apart and includes the testbench.

Every line and branch that no run hit is listed below.

===========================  ================  ============================================================
File                         Lines             What never ran
===========================  ================  ============================================================
``iw_ibuf_release.sv``       88 to 91          A retired head whose verdict is still to come arriving in a
                                               cycle in which the first urgent slot is taken, so that it
                                               goes to the second
``iw_alloc_commit.sv``       126 to 129        The two arms of ``weight_ok`` that return, which Verilator
                                               does not count. The function ran 196.8 million times and
                                               passed both arms in only 214,148 of them.
``iw_regs.sv``               167 to 173        The two arms of ``mon_address`` that return. The function's
                                               own counts show that the first ran 168,832 times.
``iw_vl_arb.sv``             285, 409, 411     The high table's count saturating, and a remaining weight
                                               larger than its register holds
``iw_tx_ctl.sv``             205               The control beat timer at all ones
``iw_tx_replay.sv``          374               The replay timer at all ones
``iw_regs_port.sv``          186, 189          A read of RX_PKTS or TX_PKTS past the last lane
``iw_err_mon_port.sv``       83                A read of a counter past the last one
``iw_err_mon.sv``            463               A global register read that the decode refuses
``iw_ibuf_credit.sv``        241               A dropped packet with more cells of its own than the
                                               verdict reserve has left
``iw_regs_mrx.sv``           171               A beat between the first and the last of a management
                                               packet, which needs a packet over 256 bytes
``iw_tx_link.sv``            570               A first beat whose header gives a length of no beats
===========================  ================  ============================================================

The testbenches have no covergroup and no cover property. The cover points
of the test plan are counts that each test prints in its log, and four of
them print a note when they were missed. In this run the note of
``port_reset_both`` on the default build reported that no packet was leaving
port 2 at its reset, and the notes of ``rx_errors``, ``retry_room`` and
``link_pair`` did not appear.

The full run cost is given so that you can weigh it against CI's budget.
The run was taken with three jobs on the shared 8-core build machine, whose
load average stood at 13 to 25 from other work, so the CPU times are the
figures to compare.

==============================================  ========  =======
Step                                            CPU       Peak GB
==============================================  ========  =======
``tb_switch`` build, default build              803 s     2.2
``tb_switch`` build, base build                 718 s     2.0
17 unit testbench builds                        25.8 min  2.2
71 top-level runs, default build                87.9 min  0.08
71 top-level runs, base build                   55.8 min  0.08
17 unit test runs                               1.2 min   0.04
``make coverage-report``                        7.0 s     0.02
Total                                           196 min
==============================================  ========  =======

The whole run took about 84 minutes of wall time, and on CI's 2 cores it would
take at least 98 minutes by its CPU time alone. Counting made the top-level
runs 2.7 times as costly on the default build and 2.1 times on the base
build as the Verilator runs without it, which took 32.4 and 26.2
CPU-minutes.

Retry at the top level
----------------------

=================== ==========================================================
Test                Stimulus and checks
=================== ==========================================================
``retry_errors``    Random mixed traffic with CRC errors on about one packet
                    in thirty toward the switch, 2% of data packets damaged
                    toward the hosts and damaged control beats. Every packet
                    arrives once, in order, and every retransmission of a host
                    shows in its port's RX_PKTS, DISC_BAD_PKT, DISC_SEQ and
                    DISC_NO_CREDIT. No packet sent within the advertised
                    credit, replays included, may be counted DISC_NO_CREDIT.
``retry_wrap``      4,300 small packets from host 0 to host 1. LSN 4,095 is
                    damaged in both directions while every NAK is lost, so the
                    replay timeouts recover across the LSN wrap.
``retry_room``      Large packets from six hosts and small ones from a
                    seventh to one output whose host's ACKs are withheld for
                    3,000 cycles. The output may send at most 512 data beats
                    in that time.
``retry_link_drop`` A link drop of 400 cycles in mid-traffic. Packets lost to
                    the dropped port must not outnumber DISC_FLUSH.
=================== ==========================================================

Without retry (the base build) the same tests run without the faults toward
the hosts and without the NAK losses.

Mutants
~~~~~~~

``dv/mutants/table.tsv`` holds single-line faults in the RTL. Most of them
are a fixed draw in both classes, control and data, and ten (m44 to m53)
were written by hand for the lane choice of the ordering window and for the
window's copies of the port reset. They are
deliberate test bugs: each is applied to a copy of the RTL and never to the
design itself. ``make mutants`` copies the RTL once per row, applies the row's
one line to its copy and runs the row's test on it in the team simulator.
The test is a unit test, or for the port and switch files an 8-port top-level
test of ``tb_switch`` on the default build, named as ``<test>.default`` (for example
``link_flap.default``), which costs one build and one run. A row is killed
when the test fails on its own checks, an assertion or its cycle watchdog,
and the run ends at its first error. A build error or a wall-clock time-out
is not a kill. Every test named in the table first runs once without a
mutant and must pass, or its rows are not decided.

A row whose status is ``equivalent`` is proved instead. Both copies are read
by Yosys at the parameters that the status names and in the module that it
names, or else in the module of the row's file (for example ``equivalent in
<module> at NUM_PORTS=2: <reason>``). The proof starts both designs from
the same all-zero state with the reset as a free input. ABC's ``dsec`` tries
first for two minutes. If it does not decide, signal correspondence
(``scorr``) reduces the miter of the two designs by induction, and a SAT check
(``iprove``) of what is left must find the miter's output never set. A miter
that keeps registers is not decided. The row passes only when the proof ends
with the two equivalent. These are ABC's proofs, not eqy's or mcy's. At most
two rows may be waived, each with its reason in the table.

``make mutants`` prints one line per row and closes with the count of each
verdict, in the form ``mutants: <n> rows, <n> killed, <n> survived, <n>
equivalent, <n> waived, <n> known, <n> undecided``.

It fails when a row survives or is not decided (a build error, a time-out, a
failed baseline or an unfinished proof), unless the row is listed in
``dv/tests/known_failing.txt`` as ``mutant:<id>`` with its reason. It also
fails when the table holds fewer than 15 rows of either class. You run some
rows with ``make mutants MUTANT_IDS="m02 m07" MUTANT_JOBS=2``, and
``scripts/mutants_run --record`` writes the results into the table.

Keeping the table current
^^^^^^^^^^^^^^^^^^^^^^^^^

A row follows its line when the line moves, as long as its text occurs once in
the file. Where the text occurs more than once, you set the row's line number
by hand to the place it meant. A row whose line is gone leaves the table, and
a replacement is drawn in the same file so that a rebuilt unit keeps its
rows::

    scripts/mutants_draw --top-up --only rtl/iw_alloc_round.sv --need data=2

The draw drops the rows whose lines are gone, updates the moved ones and
appends the new rows with status ``drawn``. Its comment line in the table
records the seed and the files it drew from, so the draw can be repeated.
A row written by hand is not replaced by a draw. Where its line is gone, you
rewrite it on the line that took over its function.

History of the table
^^^^^^^^^^^^^^^^^^^^

These rows have left the table, and none of them had been shown to survive on
the design they left:

====  =====================================  ======================================
Row   Fault                                  Why it left
====  =====================================  ======================================
m05   ``o_upd_valid[o]`` set to 0 in the     Its line in ``iw_alloc_commit.sv`` went
      commit stage                           when the allocator's commit was
                                             registered. It had never run to a
                                             verdict, because the allocator's unit
                                             test did not finish in that run.
m12   ``o_commit[i].valid`` inverted         As m05
m16   ``o_evt_gen[i]`` inverted              As m05
m28   ``o_vrd`` of the receive link          It does not build: the simulator
      inverted                               refuses the inverted verdict without a
                                             cast to its enum type. Its line is still
                                             in the design, so the row was taken
                                             back and run again, and left again when
                                             its build failed.
m08   Reset value of ``exp_pend_r`` in the   The rebuilt ordering window has no
      ordering window set to 1               express requests. The row had been
                                             proved equivalent at two ports.
m19   The OR of ``force_col`` in the         The rebuilt allocator rounds place no
      allocator rounds inverted              forced matches. The row had been
                                             waived on an argument.
m27   ``force_col`` reset to ones            As m19. It had been killed.
m33   The room compare of an input's         The rebuilt allocator keeps no input
      queue in ``iw_sw_alloc.sv`` swapped    queues. It had been killed.
====  =====================================  ======================================

A third draw added m32, m33 and m34 for m05, m12 and m16. Draws 4 to 8 were
made for the rebuilt start path (allocator, ordering window, input buffer,
crossbar and transmit link), each from one file and in the class of the row it
replaced: m35 in ``iw_order_window.sv`` for m08, m37 in ``iw_sw_alloc.sv`` for
m33, and m38 and m39 in ``iw_alloc_round.sv`` for m19 and m27. m36 in
``iw_alloc_req.sv`` and m40 in ``iw_ibuf_walk.sv`` were drawn for m03 and m25,
whose faults were then found on new lines, so the two stay as added rows and
the table holds 16 rows of each class.

The rebuilt lane choice moved the lines of m06 and m42 in
``iw_order_lane.sv`` (to 254 and 353), and their line numbers were updated.

These rows were rewritten, each with the same operator on the line that took
over its function:

====  ====================================================================
Row   Change
====  ====================================================================
m01   The crossbar was rebuilt without its row select register. The row
      sets the reset value of the group valid register to ones and runs the
      crossbar's unit test ``xbar``.
m03   The candidate level compare of the allocator's request stage moved to
      a shorter line of its own, where the row swaps the same ``>``.
m07   Its line changed when ``{NUM_PORTS{init_done}}`` became
      ``port_init_done``, with the operator at the same place.
m15   The clear of the input buffer's halt register now reads the same as
      other clears of ``iw_ibuf.sv``, so its line number is set by hand.
m25   The walker's beat index went to the read engine, and the row inverts
      ``l_index_r`` in ``iw_ibuf_rd.sv``.
====  ====================================================================

Every other row of the rebuilt units kept its fault on its moved line. The
tests of some rows changed:

- m06 was waived on the argument that its line acts only with
  ``ADAPTIVE_EN=0`` and cannot reach the outputs. The argument was wrong: it
  runs ``order_window_base``, the window's unit test on the base build.
- m07 had been out of scope without a unit test. It ran ``link_flap.default``
  until that test failed on the design without a mutant, at port 3's
  DISC_HOQ count. It now runs ``drop_unsent.default``, which with the fault
  counts none of its 40 lost packets. ``single_packet.default`` does not kill
  m07.
- The allocator's rows run ``sw_alloc``, which holds every phase but the
  32-port throughput phase. That phase is ``sw_alloc_rate``.

Rows of the lane choice
^^^^^^^^^^^^^^^^^^^^^^^

The lane chooses its packet over the registered priority matrix ``prio_r`` (see
the architecture document, Dependent requests). These rows were written by
hand against the keys of that choice, each a single line of
``iw_order_lane.sv``, and each runs ``order_window``. The operator ``const``
of m44 ties a condition to ``1'b0``, which the draw's ``const`` does not do,
and the draw has no ``drop`` or ``reverse``.

====  ========================================================================
Row   Fault
====  ========================================================================
m44   The branch of ``prio_nxt`` for the due slot (``shown_prev_r``) is never
      taken, so the due slot is ordered by age. The other slots still yield
      to it, so the due slot and an older slot that can bid block each other
      and neither is chosen.
m45   ``!pick[j]`` is dropped from ``urgent_nxt``, so a chosen slot stays
      urgent until its slot empties, and a packet refilled into it in the
      cycle of the commit takes the flag over.
m46   The urgent slots are ordered back to front. The slot that became urgent
      last goes first, and slots that became urgent together go youngest
      first.
====  ========================================================================

Rows of the port reset copies
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The lane choice's pass counts, urgent flags, order of urgency and priority
are cleared by the chip reset alone. After a port reset or a discard, an
empty slot clears its count and its urgent flag, and the order of urgency
and the priority are formed again from the live slots. The window's
requests and live flags are gated by one copy of the port reset for each
lane (``i_offer_rst``), and its frees and discard events by one more
(``i_free_rst``). These rows were written by hand against those lines, and
each runs ``order_window``. The operator ``index`` ties a lane's bit select
of ``i_offer_rst`` to bit 0.

====  ========================================================================
Row   Fault
====  ========================================================================
m47   ``!live_r[j]`` is dropped from the clear of ``passes_nxt``, so a slot
      emptied by a port reset or a discard keeps its pass count for the
      packet that refills it.
m48   ``live_r[j]`` is dropped from ``urgent_nxt``, so an emptied slot stays
      urgent and its refill takes the flag over.
m49   ``o_free_valid`` is not gated by ``i_free_rst``, so a discard decided
      in the cycle before a port reset leaves the window in the reset's first
      cycle.
m50   As m49 for ``o_disc_evt``.
m51   Every lane's request is gated by bit 0 of ``i_offer_rst`` in place of
      its own bit.
m52   The requests are not gated by ``i_offer_rst``.
m53   The live flags are not gated by ``i_offer_rst``.
====  ========================================================================

Results
^^^^^^^

``make mutants MUTANT_JOBS=2`` (team simulator) ran all 32 rows of the
previous release and closed with::

    mutants: 32 rows, 29 killed, 0 survived, 1 equivalent, 0 waived, 2 known, 0 undecided

With the three rows drawn since, CI's ``.ci/run`` on the previous release
closed with::

    mutants: 35 rows, 32 killed, 0 survived, 1 equivalent, 0 waived, 2 known, 0 undecided

The run took 10 minutes on the loaded build machine and 26 minutes of CPU
time. Every test passed without a mutant first. Five rows stopped first
at an assertion in the RTL and not at a check of the testbench: m09, m30, m34,
m35 and m39. The run does not show whether the testbench would have failed on
its own.

The three rows drawn after that run (m41, m42 and m43) were run on their own
with ``scripts/mutants_run --record m41 m42 m43`` and were all killed. m41 and
m43 stopped first at an assertion in the RTL. For m41 a run of ``ibuf`` that
does not stop at the first error also fails the testbench's check of returned
cells two cycles later, and m43 was not run that way.

After the window testbench's reference was rewritten for the rebuilt lane
choice, the five rows of ``iw_order_lane.sv`` were run with ``make mutants
MUTANT_IDS="m06 m42 m44 m45 m46" MUTANT_JOBS=2`` (team simulator, seed 1),
which closed with::

    mutants: 5 rows, 5 killed, 0 survived, 0 equivalent, 0 waived, 0 known, 0 undecided

``order_window`` and ``order_window_base`` passed without a mutant first. m06
and m42 failed a check of the testbench first. m44 stopped first at the
assertion ``a_prio_total`` in the RTL, and m45 and m46 at ``a_prio_keys``. The
three rows were then run again with ``SIM_FIRST_ERROR=`` on the make command
line, so that the run does not stop at its first error, and each also failed
the testbench's own request check, as follows:

=====  =======================  ============================================
Row    First RTL assertion      First check of the testbench
=====  =======================  ============================================
m44    ``a_prio_total``,        No request where packet 786 was expected on
       cycle 1025               lane 1, cycle 1418
m45    ``a_prio_keys``,         Request for the wrong slot on lane 2, cycle
       cycle 1033               1036
m46    ``a_prio_keys``,         Request for the wrong slot on lane 5, cycle
       cycle 1750               1751
=====  =======================  ============================================

m35, whose test is also ``order_window``, was run again on its own and was
killed at the assertion ``a_fill_rotation`` in the RTL. The other 30 rows were
not run again on their own after the rebuilt lane choice. The table then
held 38 rows, 21 control and 17 data, and CI's ``.ci/run`` on the sources
before the window's copies of the port reset ran them all and closed with::

    mutants: 38 rows, 35 killed, 0 survived, 1 equivalent, 0 waived, 2 known, 0 undecided

The table now holds 45 rows, 28 control and 17 data. The rows written for
the lane choice's state and the window's copies of the port reset, and m35 on
the window's refill rotation, were run with ``make mutants MUTANT_IDS="m35
m47 m48 m49 m50 m51 m52 m53" MUTANT_JOBS=4`` (team simulator, seed 1), with
the testbench's port reset rounds in place, which closed with::

    mutants: 8 rows, 7 killed, 0 survived, 0 equivalent, 1 waived, 0 known, 0 undecided

m49 and m50 failed the testbench's check that the window is quiet during a
port reset, in the reset rounds (cycle 2,296). Before those rounds were
added, the test's three fixed resets killed them only at seeds 2, 5 and 7 of
1 to 13.

When the window's pop became one bit a lane and the lane queues' front FIFOs
took read pointers, m43 moved to the line that now writes a refill's tag at
the FIFO's tail, with the same fault, and m15, m24, m35 and m49 to m53
followed their lines. ``make mutants MUTANT_IDS="m15 m24 m35 m43 m49 m50 m51
m52 m53" MUTANT_JOBS=1`` (team simulator, seed 1) closed with::

    mutants: 9 rows, 8 killed, 0 survived, 0 equivalent, 1 waived, 0 known, 0 undecided

The same rebuild was checked against the sources before it outside the
repository. A monitor added to copies of the testbenches recorded every
output of the window over ``order_window`` at seeds 1 to 20 and
``order_window_base`` at seeds 1 to 5, and every output of the input buffer,
with the outputs of its lane queues and stranded-packet groups, over
``ibuf`` at seeds 1 to 4, one cycle before each rising edge. The window's and
the input buffer's records were identical. The lane queues' retired head and
tag (``o_dead_head``, ``o_dead_tag``) differ in cycles where ``o_dead_valid``
is low, and the groups' ``o_retire_count`` in cycles where
``o_retire_valid`` is low, because the rebuilt FIFOs keep other stale
entries. The input buffer's records were repeated at the same seeds after
the lane queues took each head's group as a one-hot vector (sources digest
``01527d8e9493``), with the same outcome against main's sources, and they
were byte for byte those of the rebuild before that change. No SymbiYosys
miter was built.

=====  ==========================================================================
Row    Why it is not killed
=====  ==========================================================================
m20    Proved equivalent at ``NUM_PORTS=4``. The reset value of
       ``hoq_limit_r`` differs only in the cycle after a reset, when every
       port's down-time count is at most 1, so the drain compare is false
       either way, and nothing else reads the register.
m03    Survives ``sw_alloc``, a known issue. The fault reverses the credit
       ranking of an adaptive packet's candidates, so an input that holds
       grants for several candidates takes the one with the least credit.
       The fault acts: at seed 1 the 32-port random phase makes 22,312
       commits (6,250 adaptive) in place of 23,894 (6,882), while the 8-port
       phase without adaptive packets is unchanged. ``sw_alloc`` checks that
       every commit is legal, not which candidate was taken.
m37    Survives ``sw_alloc``, a known issue. The fault reads the credits of
       the round in flight as zero, so an output's VL arbiter ranks a VL as
       able to start a pass even when the round ahead will use up its
       weight. ``vl_arb.default`` also passes with the fault, although its
       traffic signature differs, because its checks bound each VL's share
       and not the order of service. ``sw_alloc`` has no check of that order.
m51    Waived. The port loads every copy of the port reset from the same
       input in the same cycle, and the window asserts that the copies agree
       (``a_reset_copies``), so no legal stimulus tells bit 0 from a lane's
       own bit. m52 and m53, which drop the gates, are killed.
=====  ==========================================================================

Formal proofs
-------------

``make formal`` runs the proofs in ``dv/formal`` with SymbiYosys, two at a
time (``FORMAL_JOBS``), prints each result as it finishes and ends with a line
``N passed, N failed``. A proof counts only when the prover finishes with a
pass. A counterexample, an error, an undecided proof or a time-out
(``FORMAL_TIMEOUT``, 600 s) fails the target, and a failed proof names its
trace (``build/formal/<proof>/engine_0/trace.vcd``). CI runs the target as one
of its steps.

Each proof reads a harness, ``formal_<unit>``, which holds the unit and the
registered history that the properties need, and a checker,
``formal_<unit>_checks``, which holds the assumptions on the unit's inputs
and the properties. Every property is a clocked assertion of one expression,
so the prover and both simulators read the same text. The prover reads the
unit with its own assertions left out, because Yosys does not take their
implications. The unit tests ``formal_cmdq``, ``formal_fifo``,
``formal_rr_arb`` and ``formal_stage`` run each harness for 20,000 cycles of
random stimulus within the assumptions, with a reset every 200 to 1,000
cycles, in both simulators as part of ``make test``. There the unit's own assertions run too, and the
assumptions are checked as assertions.

Order and loss are proved with a followed token. The harness takes a tag,
which is assumed to be pushed at most once after each reset, and counts the
entries pushed ahead of it that are still held. The tag must be popped
exactly when that count is zero, and must not be offered at any other time.
The tag is free, so this holds for every entry: nothing is lost, duplicated
or reordered.

The lane proof runs one ``iw_order_lane`` of the window at the switch's
``SLOTS`` and ``PASS_LIMIT``. Its time base and both age limits are held at
zero, which turns the head-of-queue and lifetime discards off, so a slot is
discarded there only for a bad verdict or drained outputs. The checker
assumes that a commit names the request whose outcome is due, on one of that
request's candidates, while its slot is live with the same generation. It
also assumes that at most one slot is discarded in a cycle and only one that
requests it, and that a refill comes only with a free slot or a commit and
carries the lane's own number. The lane has no port that shows which packets
can bid, so the checker reads the lane's ``offer_ok`` and ``urgent_r`` by
name. It counts a pass for a slot in each cycle in which the slot could bid
and the request that followed named another slot. The count is cleared when a
request names the slot, when the slot's generation steps at a refill and at a
reset. Because the bid flags are the lane's own, a fault that keeps a packet
from bidding at all is not found by this proof. The tasks ``lane.bound9`` and
``lane.urgent1`` tighten the bounds to 9 and 1 passes, and ``make formal``
does not run them. Both fail, ``lane.bound9`` at step 63 after 35 s and
``lane.urgent1`` at step 43 after 26 s. Two faults planted in
copies of the lane outside the repository were also found. With urgent slots
ordered by age, ``a_passed_bound`` and ``a_urgent_passed`` failed after 46 s,
and with a slot flagged urgent after 7 passes, ``a_urgent_flag`` failed after
36 s. The lane harness is not yet run in simulation, so its assumptions have
not been checked as assertions.

=================  ==========================================  ===============  =========  ==================
Unit               Properties                                  Size             Engine     Result
=================  ==========================================  ===============  =========  ==================
``iw_ibuf_cmdq``   ``a_token_in_order``, ``a_token_alone``     ``NUM_CELLS``    abc pdr    proved, unbounded,
                   (order, nothing lost or duplicated),        4, ``CELL_W``               22 to 32 s
                   ``a_slots_kept``, ``a_fetch_room``,         2
                   ``a_held_count`` (no overflow, every head
                   held is counted), ``a_code_clean`` (no
                   check bit event), ``a_offer_bound`` (a
                   held head is offered within 2 cycles)
``iw_fifo``        ``a_token_in_order``, ``a_token_alone``,    ``DEPTH`` 3 and  abc pdr    proved, unbounded,
                   ``a_count_held``, ``a_empty_count``,        4, ``WIDTH`` 3              2 to 4 s and 6 to 8 s
                   ``a_full_count`` (count, empty and full
                   match the words held)
``iw_order_lane``  ``a_passed_bound`` (a packet that can bid   ``SLOTS`` 4,     abc pdr    proved, unbounded,
                   is passed over in at most 10 cycles in      ``NUM_PORTS``               60 to 69 s
                   which it can bid), ``a_urgent_passed``      4, ``CELL_W`` 2
                   (at most 2 of them while urgent),
                   ``a_urgent_flag`` (urgent exactly from
                   the cycle after its count reaches
                   ``PASS_LIMIT``)
``iw_rr_arb``      ``a_grant_onehot``, ``a_grant_requested``,  ``N`` 3 and 4    abc pdr    proved, unbounded,
                   ``a_grant_when_requested``,                                             under 2 s each
                   ``a_grant_index``, ``a_wait_bound`` (a
                   requester that keeps requesting is granted
                   within N-1 grants that others take with
                   ``i_update``)
``iw_stage``       ``a_token_in_order``, ``a_token_alone``     ``DEPTH`` 4,     smtbmc     bounded, depth 12,
                   (order past the RAM and its bypass),        ``BEAT_W`` 64    yices      8 to 13 s
                   ``a_occ_held`` (``o_occ`` counts the beats
                   held), ``a_code_clean``, ``a_offer_bound``
                   (a held beat is offered within 2 cycles)
=================  ==========================================  ===============  =========  ==================

The results and times are those of ``make formal``. Its last run, of all
seven proofs, took 69 s on two cores. A bounded proof finds every failure within its
depth in cycles from reset, and none past it.

The assumptions are the units' own rules of use. A reset is asserted in the
first cycle. The command queue is popped only while it offers a head, and it
holds at most ``NUM_CELLS`` heads, because each names a packet that holds
cells, and the tag is never pushed on both of its ports at once. The FIFO is
popped only while not empty and pushed while full only with a pop. The
staging FIFO is popped only while it offers a beat and holds at most
``DEPTH`` beats, because the allocator admits a beat only with room for it.
Its beats carry a free word in their low 3 bits and zeros above, with a free
sideband.

The command queue takes its size from ``NUM_CELLS`` and ``CELL_W`` in the
package, not from a parameter. ``make formal`` writes a copy of the package
with 4 cells of 2-bit index to ``build/formal/iw_pkg_cells4.sv``, and the
proof and ``formal_cmdq`` read it. At that size each of the two RAMs holds two
slots, and the output FIFO of three entries fills while a fetch is in flight.
The same proof at 8 cells was stopped undecided after 4 minutes.

The staging FIFO takes its beat width from ``BEAT_W`` in the package, and at
1,024 bits its RAM goes to memory macros. ``make formal`` writes a copy of the
package with 64-bit beats (one check word) to ``build/formal/iw_pkg_beat64.sv``
for its proof and for ``formal_stage``. At ``DEPTH`` 4 the head holds three
beats and the fourth goes through the RAM, so a beat can meet a RAM that
still holds an older one. ABC's pdr did not decide this proof in 7 minutes,
so it is bounded. A longer bounded run found no failure up to step 14 and was
stopped while solving step 15.

Each proof was shown to fail on a copy of the sources with one planted fault,
with a trace. Each fault also failed the harness's unit test in both
simulators, at the checker's assertion or at the unit's own:

========================================  ================  ======================
Fault                                     Proof             Failed property
========================================  ================  ======================
Arbiter pointer stays on the grant        ``rr_arb.n4``     ``a_wait_bound``
Arbiter grants every picked request       ``rr_arb.n4``     ``a_grant_onehot``
FIFO read pointer wraps to 1              ``fifo.depth3``   ``a_token_in_order``
FIFO full one entry early                 ``fifo.depth4``   ``a_full_count``
Queue puts port 1 ahead of port 0         ``cmdq``          ``a_token_alone``
Queue fetches into a full output FIFO     ``cmdq``          ``a_fetch_room``
Queue read slot never advances            ``cmdq``          ``a_token_in_order``
Staging beat bypasses an occupied RAM     ``stage.depth4``  ``a_token_in_order``
========================================  ================  ======================

These are not proved: the staging FIFO past depth 12 and at full beat
width, its handling of check bit errors, the ordering window's lane
(``iw_order_lane``), whose harness would need its descriptors, commits,
discards and time base, and the freer's choice between its urgent and
ordinary queues.

Limits
------

The tests leave these parts of the specification out:

- A packet that a port in reset was receiving, except in ``reset_committed``
  and ``early_end_reset``. The other tests hold the port's host before the
  reset, so no packet is cut short on its way in. A packet whose first beat
  came in before the reset and whose last beat did not may be counted
  DISC_RESET or not at all, because the specification does not say whether
  it was queued.
- Counter wrap at 2^32, which no test reaches. Counters are read-only and have
  no clear of their own. Only their return to 0 at a global reset is checked
  (``irq_causes``).
- ECC in the management receive and transmit queues of the registers, which
  the specification does not protect, and in the commit queues of the input
  buffer. The management lane's cells, descriptors and next pointers in the
  input buffer are covered by ``ecc_mgmt``.
- The lane-queue list RAM, which no ECC test has been seen to write: eight
  packets waiting on one lane write one descriptor and no list word.
- The cycle of the last commit to a downed output. The ports show only that
  its transmit side offers nothing while the link is down, and that adaptive
  packets that arrive after the drop leave on their live candidates.

ECC errors are made by flipping bits through the RAM wrappers' simulation task
(``flip_bit``), called by instance path. The tests log the
wrappers' write ports to find the word that holds a waiting packet's cell,
descriptor, next pointer or table entry, and flip bit 0 for a single error or
bits 0 and 1 for a double one, which share a check word in any layout of the
code words. The management cases of ``ecc_mgmt`` flip bit 3 for their single
error.

With retry, the final counter check bounds DISC_BAD_PKT and DISC_SEQ from
below only, because the bad copies of damaged packets and the packets
dropped behind them are not predicted one by one.

``retire_pre_verdict`` counts DISC_BAD_PKT exactly on both builds. With retry
it sends a bad packet or a lookup discard only after its input's last bad
packet has been replayed and acknowledged, so every bad packet is in sequence
at its first beat and no lookup discard is dropped at a rewind and counted
again at its replay. With retry at least 5 bad packets on VL 7 must be
replayed after their input's credit on VL 7 fell below one 512-byte packet. A
copy counts as committed before its verdict when its first beat reached the
output's pins less than 12 cycles after the verdict, which comes ``VRD_LAT``
cycles after the packet's last beat in. The architecture's fewest cycles from
a commit to the pins are 13, and one is left as a margin on the testbench's
cycle stamps. The test prints the first three stomped copies of each input
that left later, because it cannot tell whether such a copy waited at its
output or was committed after its verdict, which the specification does not
allow. Nor can the test tell which of the freer's queues a retired head took.
A head in the ordinary queue only returns its cell later, which moves no limit
and no counter, so such a fault would fail the test only through a refusal or
a cell missing from the credit offered at the end. By reasoning, one bad
packet at a time on each input keeps the dropped cells in a buffer far below
the 140 of the verdict reserve, so the test does not bring the reserve near a
refusal.

The final counter check reads RD_UNDERRUN of every port. The hosts count the
idle cycles they leave inside each packet, replays included. RD_UNDERRUN must
be at least the packets sent with more than MAX_RX_IDLE idle cycles that left
stomped, and at most all packets sent with more than MAX_RX_IDLE idle cycles.
The scoreboard takes such a packet's stomped copy as final, also with retry,
because its input received it whole.

``rx_idle_limit`` places each stretch where the specification leaves one
outcome. A stretch past MAX_RX_IDLE that starts after the header beat is
taken to come before the packet's commit, because the header must be looked up
first. A stretch of 120 cycles after 31 beats without a gap is taken to come
after it, because the latency target has the first beat out within 40 cycles,
and every later beat is then due long before it arrives. The specification
does not say by when a beat must arrive to be in time.

Allocator testbench
-------------------

``dv/unit/sw_alloc`` drives the allocator from a model of the windows and a
model of the transmit side, and checks every commit against rules taken from
the Iwate-SW architecture. The window model keeps four slots per lane, each
with a generation, and presents at most one request per lane a cycle. It
chooses normal and dependent requests by the order rule, builds chains of any
depth, paces a dependent request by its predecessor's beats and refills a slot
in the cycle its commit arrives. The transmit side model keeps credit per
output and VL and replay room per output. It charges them from ``o_charge``,
so the allocator sees a charge from the next cycle, and returns them after a
random delay. It puts beat k of every start in S on its crossbar row in
S + ``START_LAT`` + k, writes it into the output's staging FIFO ``XBAR_LAT``
cycles later, and drives ``i_stage_occ`` from the FIFOs, which it pops at a
random rate or not at all. You run it with ``make unit-sw_alloc``.

A commit in cycle S is checked as follows:

=============================== ==================================================
Rule                            Check
=============================== ==================================================
Slot                            The commit names the lane and slot presented in
                                S - 2, the slot still holds that packet with its
                                generation, and the packet has not committed before.
Dependent request               Its predecessor committed in an earlier cycle.
Bookings                        At most one commit to an output in a cycle, and
                                none while its input or its output is still booked
                                by an earlier commit of B beats.
Credit and replay room          The credit of the mapped VL in S - 1, less a charge
                                to the same output and VL in S - 1, covers the
                                packet. Replay room is checked the same way when
                                ``RETRY_EN`` is set.
Staging admission               Occupancy in S - 1, plus the beats booked and not
                                yet counted in it, plus B is at most
                                ``STAGE_DEPTH``. No FIFO of the model ever holds
                                more.
Resets and downed outputs       Neither port was in reset in S - 1, and the
                                output's ``i_link_up`` or ``i_out_ready`` did not
                                fall more than 4 cycles before S.
Start and charge                ``o_start`` and ``o_charge`` match the request,
                                and neither comes without a commit.
Refunds                         At a reset of input i in cycle R, exactly the
                                starts of i with S + ``START_LAT`` at or after R
                                are refunded on ``o_refund`` within 32 cycles,
                                summed per output and VL.
Order                           Deterministic packets of one lane and destination
                                block commit in lane order.
No starvation                   Every phase ends with a drain, in which no packet
                                is added and every obstacle is removed, and every
                                packet must commit within 4,000 cycles.
Credit starvation               Output 1's partner frees 8 of 80 blocks every 16
                                cycles and returns them in steps of 16, inputs 2
                                and 3 keep single-credit packets queued for it,
                                and inputs 0 and 4 each add a 4,160-byte packet.
                                The first large packet commits within 476 cycles
                                of its entry and the second within 204 cycles of
                                the first, no small packet commits from 276 cycles
                                after the entry until the first large one, and at
                                least 20 commit after it. With a 60-block window
                                the large packet never commits, and small packets
                                commit again within 256 cycles of the
                                reservation's limit.
=============================== ==================================================

The testbench runs three cases at once:

========================= ========================================================
Case                      Phases
========================= ========================================================
32 ports, default build   Directed phases, 4,000 cycles of random traffic, 2,000
                          cycles of random traffic with port resets
8 ports, base build       Directed phases, 12,000 and 6,000 cycles of the same
8 ports, default build    Directed phases, 12,000 and 6,000 cycles of the same
========================= ========================================================

The directed phases hold a packet at one credit block or one replay beat
short of its size, present two single-beat packets to one output in
consecutive rounds with credit or room for one, fill a blocked output and the
management column to their last packet, put a 33-beat packet without credit
between two single-beat packets of its block, starve two 4,160-byte packets
of credit behind two flows of single-credit packets, run single flows of 1 to 3
beats beside an input that alternates outputs, drop the link of an output
that streams are bound for, and reset an input at every offset of its
stream. The random phases mix normal, adaptive and management packets of 1
to 33 beats at an offered load between 0.3 and 1.1 beat a cycle per input,
with link drops, replays, held credit and stalled FIFOs at random.

``dv/unit/sw_alloc_flow`` (``make unit-sw_alloc_flow``) runs one flow from
input 0 to output 1 with nothing else in the way. A flow of single-beat
packets must commit in every one of 2,000 cycles after 200 cycles of warm-up,
and a flow of 2-beat packets in every other cycle.

``dv/unit/sw_alloc_rate`` (``make unit-sw_alloc_rate``) offers 256-byte
packets (2 beats, 4 credits) to uniform random outputs other than the source,
on eight VLs with the tables as they reset, from every one of 32 inputs at
400 Gb/s (0.868 beat a cycle, paced as in the start path model). Credit and
replay room never limit the traffic, because the model leaves them out, and
the staging FIFOs are popped every cycle. After 1,000 cycles of warm-up, every
output must carry at least 0.78 beat a cycle over 10,000 cycles, which is the
requirement's figure. The test prints each output's figure and, beside the
least, the start path model's 0.829 to 0.835 for the same traffic over
50,000 cycles.

All three take ``+seed=N``. To follow a case, add ``+trace_until=C`` with
``+trace_input=I`` and ``+trace_output=O`` to the simulator command in the
test's log. The testbench then prints input I's requests and commits and
output O's credit, replay room, staging occupancy and state in every cycle up
to C.

To compare two versions of the allocator, add ``+record=PATH``. Each case
then writes every output of its allocator in every cycle to ``PATH.caseN``,
and two versions that behave alike give the same files on the same seed.
``scripts/alloc_equiv REF`` checks the grant, the accept, the picks, the
request stage and the VL arbiter against commit REF formally (Iwate-SW
synthesis, "Allocator restructuring").

On the allocator's current sources, with seed 1 in the team simulator, the
three testbenches give the results below. Verilator leaves them out (see
below). Each run gave the same outputs in every cycle, recorded with
``+record``, as the sources before the loop's restructuring.

==================================  ========================================================
Make target                         Result
==================================  ========================================================
``make unit-sw_alloc``              Passes. 25,469, 18,517 and 18,355 commits in the three
                                    cases, 635 starts cancelled and 576 refunds
``make unit-sw_alloc_flow``         Passes. One flow of single-beat packets commits 2,000
                                    times in 2,000 cycles, and one flow of 2-beat packets
                                    1,000 times
``make unit-sw_alloc_rate``         Fails (a known failure). The least output carries 0.630
                                    beat a cycle and the mean 0.644, against 0.78
==================================  ========================================================

The reset edges phase resets ports at random under full load, so that round
commits decided in the cycle before a reset reach the queues in its first
cycle, and needs at least 20 of them. Each must be cancelled and refunded,
never started. The discard edges phase discards half the slots in the first
cycle that their hold allows, with express flows on four lanes, and needs 100
such discards and 100 express commits. No commit may name a discarded slot.

Link pair testbench
-------------------

``dv/unit/link_pair`` joins two ports' receive and transmit link layers back
to back, wired as ``iw_port`` wires them, through channels that delay, drop
and corrupt single beats. An allocator model commits packets of random size
and VL within ``o_credit`` and ``o_replay_room``, and a buffer model
advertises limits from ``o_blocks_rcvd`` and drains at random. You run it
with ``make unit-link_pair``. ``+only=<test>`` runs one test and ``+trace``
prints verdicts, control beats taken, NAKs and commits.

The protocol model is written from the interface specification. It follows
each port's handshake from the control beats it receives, each sender's
window from the ACKs and NAKs it receives, and each receiver's expected LSN
and blocks received from its verdicts. It checks:

* every accepted packet is the next one of its sender, with its staged
  content, and a packet is lost only at a restart of its sender, with at
  least as many DISC_FLUSH counts as losses,
* new packets carry the next LSN, replays keep theirs and go back to the
  oldest outstanding packet only after a NAK or a replay timeout, and a new
  packet never skips an unreplayed one,
* control-beat flags match a handshake state, SENT and RESYNC_TAG match the
  wire exactly, ACK_LSN matches the expected LSN, each bad or refused packet
  gets a NAK at once (two bad packets a few cycles apart get two), and a NAK
  for an out-of-sequence packet repeats at most once per ``CTL_INTERVAL``.
  A NAK beat answers only the requests made before the cycle in which its
  port assembled it, which the testbench takes from the transmit link,
  because a beat assembled before a bad verdict can reach the wire after it,
* replay room, blocks received and the link state agree with the model once
  it has been quiet for 36 cycles, and credit never exceeds the partner's
  free cells. The receive link's ``o_blocks_rcvd`` also holds the blocks of
  packets written to the buffer and still waiting for their verdict, so the
  model adds those, and counts such a packet as in flight rather than in the
  cells used until it is accepted.

The buffer model keeps a packet's cells until its verdict before it drains
them. The receive link withdraws the blocks of a packet with a bad verdict,
and a model that returned their credit earlier would move the advertised
limit back, which the testbench now reports as its own error.

The model takes beats as they cross the wire, and the ports act on them a
few cycles later, so a state may be off by up to 36 cycles before it counts
as a failure. Management packets and refunds are not driven.

A sender's window takes a new packet at its first beat on the wire, because
the port has given it its LSN and holds it outstanding from then on, and an
ACK or NAK that arrives while the packet's other beats are still being sent
must count it. A NAK whose LSN no packet has yet carried onto the wire can
name a packet that waits in the port's transmit pipeline. The model then
allows one replay pass from the packet that next carries that LSN, before
any later new packet, but cannot require it.

The directed tests are the sixteen of the interface specification's table
(Link-level retry, directed tests), run in that order, then ``nak_on_wire``,
then a random run of 9,000 packets per direction with errors both ways, which
wraps each LSN twice. ``nak_on_wire`` sends port 0 a NAK for its next LSN
while the 33-beat packet that carries it is on the wire, and requires that
the NAK reach port 0 before the packet's last beat and that exactly one
replay pass follow. Each test starts from a global reset and stops at its
own cycle budget or after ten errors. These readings were taken where the
table cannot be followed word for word:

* ``init_lost`` drops every beat with INIT set from port 0 for six control
  intervals. Port 0 must stay in CONFIRM, resending INIT with INIT_ACK,
  neither port may become ACTIVE, and both must be ACTIVE afterwards.
* ``quiet_time`` resets port 0 while port 1 is still in CONFIRM and port 0's
  first control beat and data packet are in flight, as in the models'
  counterexample, because no port sends data in CONFIRM.
* ``bad_verdict_same_cycle`` sweeps the gap between the bad last beat and the
  next first beat from 1 to 10 cycles, so one of them meets the verdict.

With ``-GRETRY_EN=0`` the testbench checks the same links without retry,
where damaged packets are lost and counted instead of replayed.

The review cases also need top-level tests that are not written yet: one flow
of 128-byte packets at line rate, the recovery target with hundreds of queued
packets for a downed port, a per-port reset with committed packets, and
output VL arbitration weights with single-beat packets.

Receive link testbenches
------------------------

``dv/unit/rx_link`` (``make unit-rx_link``) drives the receive link layer
without retry from a model of the wire format and the receive errors. It
runs a sweep of every length, restarts with counts in flight, stretches of
idle cycles right after the first beat, packets a whole beat past their LEN,
and a random mix of errors, link drops, state changes and resets. It checks
every buffer write, the idle count passed with each start beat, every
verdict and its latency, every control beat passed on, the error and
discard counts and blocks received at each checkpoint.

``dv/unit/rx_retry`` (``make unit-rx_retry``) drives the receive link layer
with retry through a directed sequence, with every expected count taken from
the interface specification's rules by hand. It sends packets that fail the
header checks with good, bad and stomped CRCs, in sequence, ahead of E, as
runts and as giants, and one while the port is not ACTIVE. It also sends
packets a whole beat past their LEN within and past 4,160 bytes, and a
control beat with neither INIT nor INIT_ACK that carries a RESYNC. After each
group it checks E, the buffer writes and verdicts, packets received, each
discard and error count, the control beats passed on, the NAKs with their
LSNs and blocks received.

Crossbar testbench
------------------

``dv/unit/xbar`` drives the 32-port crossbar with random rows and pops and
checks every staging FIFO against a reference written from the architecture
document. You run it with ``make unit-xbar``. Each cycle every row is valid
with the load of the phase and selects a random column that no other row has
taken in that cycle. A row is sent only while its column holds fewer than
``STAGE_DEPTH`` beats counted from the row to the pop, as the allocator admits
packets. Rows that are not valid carry random data and selects. The sideband
is random, with start and last forming packets in each column and stomp set
on some last beats. Data bits 31:0 carry a serial number of the beat.

The phases run at 90, 60, 100, 90, 40 and 0 percent of the rows, with pops
asserted at random in 50, 90, 100, 0, 70 and 100 percent of the cycles, and
a drain of 200 cycles follows. The phase without pops fills most columns to
64 beats, and the run fails if none is filled. The testbench checks:

* every beat leaves its column's FIFO in row order with its data and
  sideband,
* ``o_stage_occ`` of every column in every cycle, counted as the architecture
  document's section "Staging" gives it,
* a beat is never shown before the cycle after its write, a beat written into
  an empty FIFO is shown in the cycle after its write, and any beat is shown
  within three cycles of its write or of the pop ahead of it,
* no column ever holds more than 64 beats, and every FIFO is empty after the
  drain.

While the phases run, each column has a chance of 4 in 1,000 per cycle of a
bit flip in a beat that is stored in its RAM and not yet read. The flips go
through the RAM wrapper's ``flip_bit`` task. One in twenty flips two bits of
the sideband word, while no earlier such flip of the column is still open.
Of the rest, seven in ten flip one bit anywhere in the stored word, and the
beat must come out unchanged with one ``o_ecc_single`` pulse, and three in ten
flip two bits of one data word, and the beat must come out with those data
bits flipped, one ``o_ecc_double`` pulse, and stomp set on the last beat of
its packet. A beat with a bad sideband must come out as the architecture
document's section "Staging" gives it, and the reference drops the beats up to
the next start. Until the beat after it is popped, the testbench checks only
that the occupancy does not exceed the count without drops, and it does not
require the head to be shown in time, because the drop cycles are not
modelled. A beat may not leave before its event has been seen, and the event
totals must match the flips. The run fails if no single flip, data double
flip, sideband double flip or forced stomp happened or no column filled.

Input buffer testbench
----------------------

``dv/unit/ibuf`` drives one port's input buffer from models of the receive
link, the lookup, the window and the allocator, and it checks every beat on
the crossbar row, every descriptor that a lane queue shows, the credit limit,
the bank of every write and every discard count against its own model. You run
it with ``make unit-ibuf``, and ``make unit-ibuf_retry`` runs it with retry,
where the model also rewinds and replays. Each phase ends with a drain, after
which every cell must be free and every count must match.

The model drops packets as the Iwate-SW architecture describes under Dropped
packets. A stored packet whose bad verdict or rewind comes by its lookup
result is never queued and is counted at once or at its verdict, and a queued
one judged bad must be the last of its lane and is counted at its removal.
No lane queue may show the head of a dropped packet before the buffer frees
it. Five directed cases on a lane that the window does not take follow the
random phases: a bad 8-beat packet that is the last entry of the lane's list,
one read from the list in the cycle of its verdict, one in the front FIFO, a
bad single-beat packet that is never queued, and a bad packet judged while
the window's frees of four 10-beat packets wait in the ordinary queue. Each
bad packet's head must come back within its cells plus 8 cycles of its
verdict, or also the 10 cycles of the walk under way in the last case, in
which at least two of the ordinary heads must still be queued. Two more cases
have the window free a bad packet that it holds in the cycle in which a bad
packet is removed from lane 4, once from the front FIFO and once from the
list, so that both heads enter the urgent queue together, and both heads must
come back within the cells of the two packets plus 8 cycles of the verdict.
In every phase each cell must return exactly once for each write of it. A
lookup result can never come in the cycle of a removal, because its packet's
first beat would fall within the removed packet, so the second case sends a
discarded packet right behind the removed one instead, and the wait of a
removal for the urgent queue is not reached. The run fails if no packet was
removed from a list, a refill or a front FIFO, if no removal came in the
cycle of an urgent free from the window, or if fewer than 100 packets were
dropped before they were queued, and with retry if fewer than 11 were dropped
at a rewind before their verdicts.

Ordering window testbench
-------------------------

``dv/unit/order_window`` drives one port's window from a model of the lane
queues and of the allocator, and it checks every request against a reference
of the window written from the architecture document. You run it with ``make
unit-order_window``, and ``make unit-order_window_base`` runs it on the base
build. The reference walks each lane in arrival order to find the packets
that can bid under the order rule, the chains, pacing, slow marks, discard
reasons and output availability. It then expects the lane choice of the
architecture document (Dependent requests). Urgent packets go first, in the
order in which they became urgent and the older first among those urgent from
the same cycle. The failed packet whose outcome is due goes next, and the
oldest packet last. The reference counts for each packet the cycles in which
it could bid and another packet of its lane was chosen, up to ``PASS_LIMIT``,
takes the packet as urgent from the cycle after its count reaches
``PASS_LIMIT``, and clears the count when the packet is chosen. The allocator
model commits a random request of ``RESOLVE_LAT`` cycles before, a dependent
only after its predecessor, and in some phases it gives one output of the
phase no credit, so that its requests always fail.

Apart from the choice, the testbench counts for each packet the cycles in
which the reference finds that it could bid and the request seen at the port
in the next cycle does not name it, since its refill or its last
presentation. The run fails when a count exceeds ``PASS_LIMIT`` + ``SLOTS`` -
2 (10).

The run starts with single flows of 1-beat and 2-beat packets, which must
commit one packet a cycle and one every other cycle. The directed cases below
follow, with every request checked against the reference as elsewhere, then
random phases with port resets, bad verdicts for every kind of
slot, for packets that the buffer removes from its lane queues and for cells
that hold no packet, and a final flush.

.. list-table::
   :header-rows: 1
   :widths: 18 44 38

   * - Case
     - Stimulus
     - Expected result
   * - Stuck head
     - Three packets for outputs without credit at the head of lane 2, then
       12 for idle outputs. The three are 1-beat packets of one flow, 1-beat
       packets for three outputs, or 2-beat packets of one flow, one case
       each.
     - Packet k of the 12 commits within 3 + 14k cycles of the start of the
       case. The 14 cycles are one for the refill, 10 passes, the
       presentation and ``RESOLVE_LAT``.
   * - Urgent
     - Three 1-beat packets of one flow and a fourth packet on lane 1, all
       without credit.
     - The fourth packet is presented within 11 cycles of reaching the
       window and then at most 13 cycles after each presentation, and at
       least one urgent packet is chosen ahead of an older packet.
   * - Held verdicts
     - 12 packets for an output without credit fill lane 4 and its queue.
       The buffer model sends a bad verdict, one cycle after its own, for a
       waiting slot, a shown slot and a slot filled in the cycle before, in
       turn.
     - All 12 are discarded within 400 cycles.
   * - Steered availability
     - Four packets without credit on lane 5. The three older packets'
       output is available only while two of them can bid, and the youngest
       packet's output only in cycles in which an older packet goes ahead of
       it, for 300 cycles.
     - No packet exceeds the bound on passes.
   * - Sparse availability
     - Four packets without credit for four outputs on lane 6, whose
       availability follows a fixed table of 47 cycles. With urgent packets
       taken oldest first, the table passes the youngest packet over in 12
       cycles in which it can bid.
     - No packet exceeds the bound on passes, and at least one choice goes
       to an urgent packet that is not the oldest urgent one.
   * - Due packet
     - An older packet whose output is closed and a younger packet without
       credit on lane 7. The older packet's output opens in a cycle in which
       the younger packet's outcome is due.
     - The request of the next cycle names the younger packet.
   * - Port resets
     - 90 rounds, each filling two to four lanes with packets without credit
       under sparse availability. The port is reset for one to three cycles
       when a slot becomes urgent, a count is one short of ``PASS_LIMIT``,
       an outcome is due, discards wait, or two slots are urgent, in turn,
       and the lanes are refilled in the first cycle after the reset.
     - Every request matches the reference, which starts each refilled
       packet with no passes and not urgent, and no packet exceeds the
       bound on passes. The run fails if a trigger was never met.

The table of the sparse case is printed by ``sparse_pattern.py`` in the
testbench folder, which searches every availability of the four outputs for
the shortest table that breaks the bound with urgent packets taken oldest
first. The script fails if the order of urgency decides no choice on the
table it finds.

In some random phases the availability of every output is redrawn in each
cycle, and in half of those about half of the phase's outputs have no credit.
Even so, the choices in which the order of urgency differs from age come
almost only from the steered and sparse cases, which make 13 in every run.
Random phases made one such choice in the 24 runs of seeds 1 to 6 on both
builds and in both simulators (``make unit-order_window`` and ``make
unit-order_window_base``), because random availability seldom makes a
younger packet urgent before an older one that bids with it.

Besides the requests, the testbench checks the discard reasons (DISC_SEQ for
a bad packet dropped for sequence), that a slot named by a verdict is never
shown again and commits only if it was shown before, that no slot with
another reason is discarded while a bad slot could be, that every packet with
a discard reason leaves within 42 cycles plus one for each bad slot discarded
meanwhile, and that the lane queues are popped in rotation. The run fails if
one of its paths was never taken, for example a failed request for an output
without credit, a packet passed over, a choice by the order of urgency or by
the due packet, a committed packet shown before its verdict or a bad slot
discarded ahead of another reason.

Transmit link tests
-------------------

The ``tx_link`` and ``link_retry`` unit tests model the allocator and the
staging FIFO of scheduled starts. Every commit reaches the staging FIFO at
its booked time, link up or not, unless a refund cancels it, and the
allocator sees the ready flag three cycles late. Beyond their random traffic,
they run these phases:

=====================  ====================================================================
Phase                  Stimulus and expected result
=====================  ====================================================================
Link bounce            The PCS holds ready low until the staging FIFO holds 56 beats, then
                       the link drops for one cycle, with ``LINK_QUIET`` 48 and again with
                       8. No packet committed before the drop may be sent after it, INIT
                       may not come before 48 cycles, and every packet not sent is counted
                       once as DISC_FLUSH (``tx_link``).
Fast partner restarts  The partner restarts and confirms at once, so that packets committed
                       before the port's restart reach its staging head after it is ACTIVE
                       again. Such packets must arrive, and none may be sent (``tx_link``).
Stalled restart        The PCS holds ready low until the staging FIFO is half full, the
                       partner restarts, and ready returns 150 cycles later, four times.
                       Outside ACTIVE no beat may leave but a control beat and the beat
                       offered before the restart, and every packet not sent is counted
                       once as DISC_FLUSH (``tx_link``).
Late CONFIRM copy      An idle ACTIVE port with ``CTL_INTERVAL`` 3,000 receives a control
                       beat with INIT and INIT_ACK, five times. It must send a control beat
                       within 20 cycles and must not restart (``tx_link``).
Drop after NAK         One packet is corrupted, and both links drop while the sender holds
                       the replay that its NAK requested, for 1,064 cycles. Every packet
                       lost must be counted within 64 cycles of the fall (``HOQ_LIMIT`` is
                       0), and the restart must count none of them again (``link_retry``).
Full window drop       Every control beat of the partner is lost while one-beat packets
                       fill the replay window to 511 packets, then both links drop. The
                       DISC_FLUSH count within 64 cycles of the fall must cover every
                       packet seen on the wire, and exceed it by no more than the 8 beats
                       that the transmit pipeline holds (``link_retry``).
=====================  ====================================================================

Netlist checks
--------------

Before a release, the netlists of the laid-out blocks are checked against the
RTL in three ways. The equivalence checker proves each block's synthesized and
routed netlists equal to its RTL. Each block's synthesized netlist, and its
routed netlist where the layout has written one, is run from unknown values
through reset in the team simulator. The 8-port switch, with every unit
replaced by its synthesized netlist, passes one top-level test. The blocks are
those of ``PNR_BLOCKS``, each with its module (``PNR_TOP_<block>``) and
parameters (``PNR_PARAMS_<block>``). The checks read the netlists that
``make pnr`` leaves in ``build/pnr/<block>/syn/<module>.v`` and
``build/pnr/<block>/final.v``.

=================================  ==========================================================
Make target                        Check
=================================  ==========================================================
``make pnr-eq BLOCK=<block>``      Equivalence of the block's synthesized and routed netlists
                                   with its RTL
``make pnr-eq-all``                The same for every block, then a table of the results
``make gate-reset``                Reset from unknown values, every block's netlists
``make gate-test``                 ``single_packet`` on the 8-port switch built from the
                                   units' synthesized netlists
=================================  ==========================================================

Every target fails when a netlist, a tool, a testbench or a report line is
missing, when a run times out and when the equivalence checker gives no
answer. Only the reset check of a routed netlist that the layout has not
written yet is left out, and its table says so.

Equivalence
~~~~~~~~~~~

The checker compares every output of the block in every cycle. Registers may
be merged, copied or dropped by synthesis, so they are not paired one to one.
Every state in which the netlist can power up must act as some power-up state
of the RTL. Where the RTL gives x, such as a read past the end of an array,
the netlist may hold any value. The memory macros are compared at their pins.
The routed netlist keeps the buffers of the layout, which are checked like any
other cell. The taps, fillers and decaps of the layout have no pins and are
left out, and a wired instance of one of them fails the check.

The check is given ``EQ_BUDGET`` seconds (3,600). You can give it the inner
stages of synthesis as hints, which it reads in
``build/pnr/<block>/syn/stages`` when synthesis ran with ``SYN_STAGES=1``.
Its work folder is ``build/eq/<block>/<syn or final>``, where
``summary.txt`` gives the result, the compare points, the time and the peak
memory. The reference is written again by each run.

Reset
~~~~~

Each block's netlist runs at zero delay with the PDK's cell models. Every
register and memory starts at x. The block is held in reset for one cycle,
the specification's minimum, with every input at 0: no beat, links down,
the bus idle, the PCS not ready and every configuration at 0. Its outputs are
then sampled on each falling edge, from the first one after reset ends, for
5,000 cycles, which covers the sweep of the forwarding tables. An output
checked in every cycle must never hold x or z. A data output is checked only
in the cycles in which its valid is high, because it is ignored otherwise.
You can change the two figures with ``GATE_RESET_CYCLES`` and
``GATE_CHECK_CYCLES``. Each block's testbench is
``dv/gate/tb_reset_<module>.sv``, and its log lists the samples and unknown
values of every output group.

=====================  =============================================  ===================================================
Module                 Checked in every cycle                         Checked while the valid named is high
=====================  =============================================  ===================================================
``iw_port``            ``o_port_rst``, ``o_tx_valid``,                ``o_tx_bytes``, ``o_tx_data`` (``o_tx_valid``);
                       ``o_tx_start``, ``o_tx_end``,                  ``o_ft_rd_entry`` (``o_ft_rd_ack``);
                       ``o_link_state``, ``o_ft_rd_ack``,             ``o_xb_data``, ``o_xb_sb``, ``o_xb_sel``
                       ``o_ft_rd_single``, ``o_ft_rd_double``,        (``o_xb_valid``); the rest of ``o_req[l]``
                       ``o_init_done``, ``o_req[l].valid``,           (``o_req[l].valid``); ``o_rx_pkt_lane``
                       ``o_slot_gen``, ``o_slot_live``,               (``o_rx_pkt``); ``o_tx_pkt_lane`` (``o_tx_pkt``);
                       ``o_credit``, ``o_replay_room``,               ``o_strand_count`` (``o_strand_valid``)
                       ``o_out_ready``, ``o_xb_valid``,
                       ``o_st_pop``, ``o_mtx_done``, ``o_disc_evt``,
                       ``o_flush_count``, ``o_rx_err``, ``o_ecc``,
                       ``o_rx_pkt``, ``o_tx_pkt``,
                       ``o_strand_valid``, ``o_underrun``
``iw_sw_alloc``        ``o_out_avail``, ``o_commit[p].valid``,        the rest of each record (its own valid)
                       ``o_charge[p].valid``, ``o_refund[p].valid``,
                       ``o_start[p].valid``
``iw_xbar``            ``o_col_valid``, ``o_stage_occ``,              ``o_col_data[c]``, ``o_col_sb[c]``
                       ``o_ecc_single``, ``o_ecc_double``             (``o_col_valid[c]``)
``iw_regs``            ``o_pready``, ``o_pslverr``, ``o_cfg``,        ``o_ft_wr_index``, ``o_ft_wr_entry``
                       ``o_port_cfg``, ``o_port_rst``,                (``o_ft_wr_en``); ``o_ft_rd_index`` (any
                       ``o_ft_wr_en``, ``o_ft_rd_req``,               ``o_ft_rd_req``); ``o_mrx_drop_port``
                       ``o_mrx_pop``, ``o_mrx_drop``,                 (``o_mrx_drop``); ``o_mtx_data``,
                       ``o_mrx_nonempty``, ``o_mtx_valid``,           ``o_mtx_bytes`` (any ``o_mtx_valid``);
                       ``o_mtx_done_evt``, ``o_mon_req``              ``o_mon_write``, ``o_mon_addr``,
                                                                      ``o_mon_wdata`` (``o_mon_req``)
``iw_err_mon``         ``o_time``, ``o_drain``, ``o_fatal``,          ``o_reg_rdata`` (``o_reg_ack``)
                       ``o_reg_ack``, ``o_reg_err``, ``o_irq``
``iw_tx_link``         ``o_st_pop``, ``o_tx_valid``,                  ``o_tx_bytes``, ``o_tx_data`` (``o_tx_valid``);
                       ``o_tx_start``, ``o_tx_end``, ``o_credit``,    ``o_tx_pkt_lane`` (``o_tx_pkt``)
                       ``o_replay_room``, ``o_ready``,
                       ``o_link_state``, ``o_link_confirm``,
                       ``o_link_active_nxt``, ``o_link_restart``,
                       ``o_mtx_done``, ``o_flush_count``, ``o_ecc``,
                       ``o_ctl_bad``, ``o_tx_pkt``
``iw_lookup``          ``o_tbl_rd_en``, ``o_lkp_valid``,              ``o_tbl_rd_row`` (``o_tbl_rd_en``); ``o_lkp``
                       ``o_disc_evt``                                 (``o_lkp_valid``)
``iw_fwd_table``       ``o_cpu_rd_ack``, ``o_init_done``,             ``o_cpu_rd_entry``, ``o_cpu_rd_single``,
                       ``o_ecc_single``, ``o_ecc_double``             ``o_cpu_rd_double`` (``o_cpu_rd_ack``)
``iw_ibuf``            ``o_wr_refused``, ``o_limit``, ``o_q_valid``,  ``o_q_desc[l]`` (``o_q_valid[l]``); ``o_bad_seq``,
                       ``o_bad_valid``, ``o_xb_valid``,               ``o_bad_head`` (``o_bad_valid``); ``o_xb_data``,
                       ``o_slow_valid``, ``o_underrun``,              ``o_xb_sb``, ``o_xb_sel`` (``o_xb_valid``);
                       ``o_strand_valid``, ``o_disc_evt``,            ``o_slow_head`` (``o_slow_valid``);
                       ``o_ecc``, ``o_init_done``                     ``o_strand_count`` (``o_strand_valid``)
``iw_order_window``    ``o_q_pop``, ``o_slot_gen``,                   ``o_q_pop_lane`` (``o_q_pop``); ``o_free_head``
                       ``o_slot_live``, ``o_free_valid``,             (``o_free_valid``); the rest of ``o_req[l]``
                       ``o_disc_evt``, ``o_req[l].valid``             (``o_req[l].valid``)
``iw_rx_link``         ``o_wr_valid``, ``o_hdr_valid``,               ``o_wr_start``, ``o_wr_last``, ``o_wr_bytes``,
                       ``o_vrd_valid``, ``o_blocks_rcvd``,            ``o_wr_data``, ``o_wr_lane``, ``o_wr_credits``,
                       ``o_ctl_valid``, ``o_ack_lsn``,                ``o_wr_idle`` (``o_wr_valid``); ``o_hdr``
                       ``o_nak_req``, ``o_rx_err``, ``o_disc_evt``,   (``o_hdr_valid``); ``o_vrd``, ``o_vrd_rewind``
                       ``o_rx_pkt``                                   (``o_vrd_valid``); ``o_ctl`` (``o_ctl_valid``);
                                                                      ``o_nak_lsn`` (``o_nak_req``);
                                                                      ``o_rx_pkt_lane`` (``o_rx_pkt``)
=====================  =============================================  ===================================================

These outputs are left out of the check or narrowed, for these reasons:

- ``o_prdata`` of ``iw_regs`` counts only in an access phase, which the idle
  bus never has, so it is not checked.
- ``o_rd_entry``, ``o_rd_single`` and ``o_rd_double`` of ``iw_fwd_table``
  answer the lookup's read of the cycle before and have no valid of their
  own. The idle lookup reads nothing, so they are not checked.
- ``o_wr_start`` and ``o_wr_last`` of ``iw_rx_link`` carry the beat rule of
  the PCS interface, under which start and end are ignored while valid is
  low. They hold x after reset in the RTL as well.
- A row's select (``o_xb_sel``) and a column's sideband are ignored while
  their valid is low, by the crossbar's rule in the Iwate-SW architecture.

``o_tx_start`` and ``o_tx_end`` of ``iw_port`` and ``iw_tx_link`` are kept
in the every-cycle check, because the specification gives no such rule for
the transmit pins.

Top-level test on netlists
~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-test`` synthesizes ``iw_port``, ``iw_sw_alloc``, ``iw_xbar``,
``iw_regs`` and ``iw_err_mon`` at 8 ports on the default build
(``GATE_TEST_PARAMS``) into ``build/gate/test/syn``, and runs the 8-port
``single_packet`` test on ``iw_switch`` with those netlists in place of the
units' RTL. Every port is the same netlist, because the ports differ only by
their ``i_port`` input. The copy of each netlist gets a header of the three
parameters, so that the switch's overrides land, and the netlists take no
other notice of them. The testbench is built with ``TB_NETLIST``, which leaves
out its RAM backdoor and its commit probe, because the netlists keep neither
the RAM wrappers nor the allocator's typed ports. Tests that damage RAM
contents or read the commit probe can therefore not run on netlists. You can
choose another test with ``GATE_TEST``.

Results
~~~~~~~

These figures were taken on the shared 8-core machine beside other jobs, on
sources digest 1866a3f9cf8b. The layout's netlists are those of ``make pnr``
on the blocks named. The other runs took netlists of ``make synth-unit``.

=============================================  =============================================  ==========================================
Check                                          Result                                         Make target
=============================================  =============================================  ==========================================
Equivalence, ``iw_order_window``, layout's     proved, 190 s and 0.6 GB; routed (50,177       ``make pnr-eq BLOCK=iw_order_window``
synthesized (39,231 cells) and routed          instances) proved, 156 s and 0.6 GB
Equivalence, ``iw_rx_link``, layout's          proved, 76 s and 0.6 GB; routed (33,618        ``make pnr-eq BLOCK=iw_rx_link``
synthesized (22,003 cells) and routed          instances) proved, 91 s and 0.7 GB
Equivalence, ``iw_regs``, layout's             proved, 142 s and 1.5 GB; routed               ``make pnr-eq BLOCK=iw_regs``
synthesized (185,363 cells) and routed         (341,316 instances) proved, 145 s, 1.6 GB
Equivalence, ``iw_err_mon``, layout's          proved, 48 s and 0.9 GB; routed                ``make pnr-eq BLOCK=iw_err_mon``
synthesized (142,582 cells) and routed         (167,474 instances) proved, 53 s, 1.0 GB
Equivalence, ``iw_tx_link``, layout's          proved, 220 s and 0.7 GB; routed               ``make pnr-eq BLOCK=iw_tx_link``
synthesized (64,295 cells) and routed          (108,520 instances) proved, 239 s, 0.8 GB
Equivalence, ``iw_lookup``, layout's           proved, 5 s and 0.2 GB; routed (8,541          ``make pnr-eq BLOCK=iw_lookup``
synthesized (3,430 cells) and routed           instances) proved, 5 s and 0.2 GB
Equivalence, ``iw_fwd_table``, layout's        proved, 3 s and 0.2 GB; fails on the           ``make pnr-eq BLOCK=iw_fwd_table``
synthesized (1,534 cells) and routed           routed netlist, which the layout had not
                                               written
Equivalence, ``iw_port`` whole, synthesized    no answer within 2,400 s without hints         ``make pnr-eq BLOCK=iw_port``
(233,376 cells)                                (3.0 GB, 1,196 compare points at the input
                                               buffer's RAM macros undecided); with the
                                               stages as hints it passed 6.5 GB in three
                                               minutes and was stopped
Reset, layout's netlists                       synthesized: ``iw_regs``, ``iw_err_mon``,      ``make gate-reset``
                                               ``iw_rx_link``, ``iw_lookup``,
                                               ``iw_fwd_table``, ``iw_ibuf``,
                                               ``iw_order_window``, ``iw_xbar`` and
                                               ``iw_sw_alloc`` at 8 ports pass, in 0.5 to
                                               24 s and up to 0.5 GB; ``iw_tx_link`` fails.
                                               Routed: ``iw_regs``, ``iw_err_mon``,
                                               ``iw_rx_link``, ``iw_lookup`` and
                                               ``iw_order_window`` pass, in 0.4 to 16 s;
                                               ``iw_tx_link`` fails
Reset, ``iw_port`` whole at 8 and 32 ports     fails, 40 s and 0.7 GB                         ``make gate-reset``
Top-level test on netlists                     ``single_packet`` passed in 213 s and 3.7 GB   ``make gate-test``
                                               (2,454,954 cells), with the traffic
                                               signature of the RTL run (45 s, 0.8 GB);
                                               the five syntheses at 8 ports took 9 to
                                               173 s each and up to 1.0 GB
=============================================  =============================================  ==========================================

The equivalence check of ``iw_ibuf`` (103,937 cells) was stopped without a
result after 40 minutes on the loaded machine, and that of
``iw_xbar`` and ``iw_sw_alloc`` at 8 ports was not run, so for these three
blocks no result is given. The reset checks of routed netlists that the
layout had not written (``iw_fwd_table``, ``iw_ibuf``, ``iw_xbar`` and
``iw_sw_alloc``) were not run.

Known issues of the netlist checks:

- ``iw_tx_link``, and so ``iw_port``, left reset with ``o_tx_start`` and
  ``o_tx_end`` unknown in every cycle while ``o_tx_valid`` was low, in its
  netlist and in its RTL. Both flags are now cleared at reset, and the
  synthesized netlist of ``iw_tx_link`` on this release's sources passes
  ``make gate-reset-one BLOCK=iw_tx_link GATE_NETLIST=syn``. Its routed
  netlist and the whole port were not run again, and the table above gives
  the runs before the fix.
- The equivalence of the whole ``iw_port`` was not decided within 2,400 s
  without hints, and with hints it needs more memory than was free.
- The reference writer notes that a function in ``iw_ibuf_walk.sv`` (line 99
  and 100) reads ``i_open_valid``, ``i_open_head``, ``i_open_count`` and their
  registers inside its body and not through its arguments. The netlist follows
  such a read at once, and a simulator may not, so the RTL's simulation and the
  netlist can differ there. The equivalence check compares against the
  netlist's reading.
- In a run of the RTL of ``iw_rx_link`` from unknown values, the assertion
  ``a_crc_for_items`` of ``iw_rx_verdict`` fails at the first clock edge,
  while reset is low.
- ``tb_switch`` declares its half period as a ``time`` of 1111ps. A
  ``time`` holds whole time units, so in a module whose unit is 1 ns it
  becomes 1 ns, as a first draft of the reset testbench showed. The reset
  testbenches use ``realtime``. The clock period of ``tb_switch`` itself was
  not measured.
