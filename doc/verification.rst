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
                          checks everything it receives.
``tb_channel``            Link channel. Delays each direction, drives ``i_link_up``, drives
                          random ``i_tx_ready`` back-pressure and puts receive faults on the
                          packets a test marks.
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
                                   only where a fault was put on the packet, and then no more beats
                                   than LEN allows), LEN against length, LSN zero without retry and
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
                                   active port.
Transmit hold                      While ``o_tx_valid`` is high and ``i_tx_ready`` low, every
                                   ``o_tx_*`` output holds.
Receive errors                     ``ERR_COUNT`` must count each fault once, under one of the
                                   classes the fault allows (see below), and ``DISC_BAD_PKT`` must
                                   count exactly the faulted packets that were not forwarded
                                   stomped.
Lane counters                      ``TX_PKTS`` of every output and lane equals what its host
                                   received. ``RX_PKTS`` of every input and lane lies between the
                                   packets delivered from it and the packets it sent.
Watchdog                           A test that passes its cycle budget stops with ``$fatal``.
================================== ==============================================================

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
Stomp                    CRC sent stomped                       STOMP_RCVD
Control beat             One CRC bit of a control beat flipped  CTL_BAD
======================== ====================================== ================================

Tests
-----

Every test takes ``+test=<name>`` and ``+seed=<n>`` (1 when omitted), prints
its progress, and ends with ``TEST <name> PASSED`` only when no check failed.
The first failure stops the run unless the simulator is told to go on (in
Verilator, ``+verilator+error+limit+N``). Tests run at 8 ports unless marked.

================= ===== ======================================================== ===========================
Test              Ports What it checks                                           Cover points printed
================= ===== ======================================================== ===========================
single_packet     8     One packet of every size from 64 to 4,160 bytes in       All 1,025 sizes delivered
                        steps of 4, each alone from its input, to rotating
                        outputs.
random_mixed      8     Random sizes (70% up to 512 bytes), all 16 SLs on all    Adaptive blocks spread over
                        eight VLs, a different SL-to-VL map on every output,     2 and 4 ports
                        adaptive blocks over several ports (A = 2 where built),
                        ``i_tx_ready`` high 75% of cycles, idle cycles in 15% of
                        beat slots inside received packets.
single_beat       8     A lone 64-byte packet on the idle switch, a burst of     Each packet once
                        256 back to back from one input to one output, and 256
                        to rotating outputs on every VL.
rx_errors         8     Every fault of the table above on every input, short     Faulted packets forwarded
                        and long packets, between good ones: dropped and         stomped
                        counted, or forwarded stomped once cut-through began.
no_route          8     DLIDs of 16,384 and above, invalid and unwritten         Each discard reason of the
                        entries, a disabled VL, the local port for data, and     lookup
                        adaptive blocks mixing usable and unusable candidates.
vl_blocked        8     VL 1 of an output without credit while VL 0 streams to   VL 0 bytes a cycle while
                        it, the input using all its VL 1 credit: no discard,     VL 1 is blocked
                        VL 0 keeps flowing, VL 1 drains once released.
vl_burst          8     Two inputs each using all their credit on all eight VLs  Packets held at full credit
                        toward outputs that return none: no discard, then a
                        full drain.
table_rewrite     8     Continuous table writes over APB during single-beat      Packets at each of the two
                        line-rate traffic from four inputs: every packet on the  ports of the moving block
                        old or the new entry, none lost.
reset_traffic     8     Global reset in mid-traffic, an APB read in the first    Packets delivered after the
                        cycle after it (two-cycle access, reset values), the     reset
                        hosts restarting exactly once through the init
                        handshake, traffic resuming.
random_mixed_a0   8     The traffic of random_mixed with A = 0.                  As random_mixed
random_mixed_a1   8     The traffic of random_mixed with A = 1.                  As random_mixed
adaptive_rewrite  8     An adaptive block rewritten over APB while its packets   Adaptive packets of the new
                        wait for credit: the waiting packets leave only on the   block that passed the old
                        old options, new ones on the new options, and no
                        deterministic packet of the new block passes them.
adaptive_no_credit 8    Every adaptive candidate without credit and the          Cycles to leave after the
                        deterministic port's link down: no discard while         credit returns, DISC_HOQ at
                        ``HOQ_LIMIT`` is off, all leave when credit returns;     each input
                        with the limit on, none discarded before it and each
                        counted once as DISC_HOQ.
adaptive_pass     8     A 4,160-byte adaptive packet that fits no candidate's    Cycles at which each packet
                        credit, then 64-byte deterministic packets of its        left
                        block: they wait until it has left. Then a 64-byte
                        adaptive packet passes a waiting deterministic one.
latency           32    First beat in to first beat out of an uncontended        Each figure and the worst
                        packet, five port pairs, 64 to 4,160 bytes: at most 40
                        cycles.
throughput        32    256-byte packets to uniform random other ports on eight  Every output and the
                        VLs at full offered load: every output at least 90% of   minimum
                        400 Gb/s over 50,000 cycles after a 5,000-cycle warm-up.
================= ===== ======================================================== ===========================

The target tests fail when their figure misses the requirement and when they
run at any other port count than 32.

Two switches
~~~~~~~~~~~~

``tb_fabric`` joins two switches of 20 ports by four link channels on ports 16
to 19, with 16 hosts on ports 0 to 15 of each. Twenty ports is the smallest
size that holds 16 hosts and the four links. The subnet manager computes
up*/down* routes for the pair and programs each switch through its own APB
port. Each switch has its own reference model, and the scoreboard checks every
packet at each hop: the legal output set and VL of that switch, the
deterministic order per input, VL, block and output of that switch, and the
payload. At the end, the discard, error and ``TX_PKTS`` counters of every port
of both switches are reconciled. Credit and ``RX_PKTS`` are reconciled only by
the single-switch tests.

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
``TOP_PARAMS_32`` (``NUM_PORTS=32``).

To run one test by hand in Verilator, from the repository root::

    verilator --binary --timing --assert -Wno-fatal -LDFLAGS -lz \
        -Mdir build/tb/obj --top-module tb_switch \
        -f rtl/iw_switch.f -f dv/tb/files.f -GNUM_PORTS=8
    build/tb/obj/Vtb_switch +test=random_mixed +seed=1

Add ``-GADAPTIVE_EN=0 -GRETRY_EN=0`` for the base build.

What runs in CI
---------------

The ``test`` target runs ``TOP_TESTS`` on both builds at 8 ports, each on one
seed. The target tests in ``TOP_TESTS_32`` need a 32-port build of the
testbench, which the ``test`` target does not make, so they do not run in CI.
The throughput test is also the longest, with about 60,000 cycles of a full
32-port switch. On the default build, CI runs the hosts with
``+host_retry=0`` (``TOP_PLUSARGS_default`` in ``dv/tb/tests.mk``), because
retry is not built yet. Other seeds are run by hand and not in CI.

Limits
------

These parts of the specification are not exercised at the top level yet:
management packets and the management queues, link drops and failover, the
lifetime limit, per-port reset, ECC errors and the output VL arbitration
weights. The HOQ limit is tested only for packets whose every candidate lacks
credit (``adaptive_no_credit``). The host adapters
replay go-back-N on NAK and on timeout and send NAKs for packets ahead of
sequence, but retry is not built in the switch yet (see the known issues in
the README), so no test forces a NAK, and on the retry build the hosts expect
LSNs that the switch does not yet send. ``+host_retry=0`` runs the hosts
without retry on that build, so that its adaptive routing can be exercised
until retry is built. CI uses it on the default build.

Tests still to be written
-------------------------

The link protocol models found the cases below. Each becomes a directed test
of the retry logic once retry is built. The interface specification describes
the stimulus and the expected result of each (section Link-level retry,
directed tests).

=============================== ==================================================
Test                            Case
=============================== ==================================================
``init_ignores_active``         A port in INIT ignores ACTIVE beats of the
                                partner's previous session.
``init_lost``                   Every INIT beat of one port is lost.
``init_copy``                   Late INIT with INIT_ACK beats after ACTIVE.
``quiet_time``                  A reset while both ports are in CONFIRM.
``flush_in_flight``             A sender reset with packets in flight.
``stomp_truncated``             A truncated packet with a stomped CRC.
``resync_behind_drop``          RESYNC behind a packet that was not accepted.
``bad_then_good``               A bad packet followed back to back by a good one.
``bad_verdict_same_cycle``      A first beat in the cycle of a bad verdict.
``ack_before_verdict``          A control beat while a packet waits for its
                                verdict.
``resync_after_bad``            RESYNC right behind a corrupted packet.
``replay_mid_packet``           A NAK or timeout while a packet is on the wire.
``room_at_commit``              Two commits against three beats of replay room.
``nak_lost_wrap``               A NAK lost while the window spans the LSN wrap.
=============================== ==================================================

The review cases also need top-level tests that are not written yet: one flow
of 128-byte packets at line rate, the recovery target with hundreds of queued
packets for a downed port, management packets interleaved with data, a
per-port reset with committed packets, and output VL arbitration weights with
single-beat packets.
