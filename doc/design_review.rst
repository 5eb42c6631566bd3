Design review
=============

The plan was reviewed before design work began, and again later on a second
reading. Each row is a case that a reviewer worked through the plan and showed
to fail, with the fix taken and the test or run that covers it. The status
column says whether that test exists and passes today (measured by
``make test`` unless it names another target).

Findings of the first review
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 20 10

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
     - Status
   * - Overlapping allocation rounds match a single-beat packet in two rounds, so it is sent twice and charged twice.
     - high
     - Every window slot has a generation number. The commit stage drops a match whose slot is empty, already committed or of another generation.
     - ``single_beat``; assertion that a slot commits at most once
     - ``single_beat`` passes on both builds
   * - Column selection fixed at commit and start times predicted from length collide when a PCS stall or a receive gap stretches a packet.
     - high
     - Answered by scheduled starts (see the review of the scheduled-start change). The staging FIFO, with admission counted at commit, absorbs transmit stalls. Reads never wait, because the PCS leaves at most ``MAX_RX_IDLE`` idle cycles in a packet and a packet whose writer falls behind its reader ends with a stomped CRC.
     - ``random_mixed``; ``rx_idle_limit``; ``pcs_stall``; assertions that no column is selected by two rows, that every booked beat is on its row in its cycle and that no staging FIFO overflows
     - built; ``random_mixed`` and ``pcs_stall`` pass on both builds, ``rx_idle_limit`` fails only on a stretch right after the header, which the receive link's framer hides (listed)
   * - Replay room checked against one largest packet lets two committed packets overrun the replay buffer.
     - high
     - Replay room is charged at commit with the packet's beats and returned on ACK.
     - ``retry_room``; the link retry testbench's long-link phase and the replay-room assertion
     - ``retry_room`` and ``link_retry`` pass
   * - One request per input matches only about 66% of output slots under uniform 256-byte traffic.
     - high
     - Every input requests the available candidates of all its lane heads. Two iterations, pointers move on first-iteration accepts.
     - ``throughput`` (``make targets``)
     - open: not run at 32 ports on this release, and missed at 8 ports
   * - One allocator iteration does not fit a 2,222 ps cycle.
     - high
     - Each iteration takes up to two stages, six cycles from request to commit. Credit checks use registered counts and the commit re-checks.
     - ``make synth-unit UNIT=iw_sw_alloc``
     - open: misses by 853.6 ps at 8 ports, not run at 32 ports
   * - Bank-steered writes run one buffer bank out of cells while the other has hundreds free, and a credited packet is dropped.
     - high
     - Answered by the bank rule of the scheduled-start design. The buffer has eight banks of 128 cells, and cells held plus credit promised never exceed seven banks' worth (896 cells), so a write always finds a free cell in a bank that is not being read, and reads never wait.
     - ``bank_pressure``; ``vl_blocked`` (VL 0 leaves as fast as its input sends it, with no cycle without a beat inside a packet); assertions that every write finds a free cell outside the bank being read and that cells held plus credit promised never exceed 896
     - built; ``bank_pressure`` (398.4 Gb/s on the default build) and ``vl_blocked`` pass on both builds
   * - One-port table banks let software writes steal lookup cycles under single-beat line-rate traffic.
     - high
     - Table banks are one-read, one-write RAMs. A lookup in the cycle of a write sees each entry old or new.
     - ``table_rewrite``
     - ``table_rewrite`` passes on both builds
   * - Stranded packets discarded one a cycle miss the limit of HOQ plus 64 cycles.
     - high
     - Stranded packets are counted in one step when their port enters the drain state.
     - ``recovery``; ``strand_four``
     - ``recovery`` and ``strand_four`` pass
   * - A reset of one end restarts its LSNs while the partner continues, and the link hangs.
     - high
     - A link init handshake on link-up, on reset and on an init beat from a partner believed active.
     - link protocol model (``make model``); ``reset_traffic``; ``link_pair``
     - ``make model`` passes; ``reset_traffic`` passes on the base build and is a known failure on the default build
   * - Management delivery over a private bus collides with a data packet committed for the same read port.
     - high
     - The local management port is an allocator output and a crossbar column of its own.
     - ``mgmt_local``; ``mgmt_output``
     - both pass
   * - The shared pool is promised to every VL at once, and credited packets find no cell.
     - high
     - Shared cells leave the pool when they are promised upstream.
     - ``vl_burst``; the buffer's own test
     - ``vl_burst`` and the buffer's test pass
   * - VL arbiter state a round old lets a weight-1 entry take two single-beat packets per turn.
     - medium
     - The arbiter state is updated at commit and the commit keeps an entry within its weight.
     - ``vl_arb``; the allocator's single-beat weight phase
     - allocator test passes; ``vl_arb`` is a known failure

Cases of the second review
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 20 10

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
     - Status
   * - A truncated, stomped packet is also a length error, is NAKed and replayed for ever, and blocks the link.
     - high
     - A stomped CRC has priority over length, runt and framing errors. The packet is accepted in sequence as bad. Both ends charge credit from LEN.
     - receive link test; link protocol model; ``link_pair``
     - receive link test and ``make model`` pass
   * - A stale match from an earlier round sends a refilled slot's new packet to the old packet's output.
     - high
     - Slot generation numbers, checked at commit.
     - allocator test; ``single_beat``
     - allocator test and ``single_beat`` pass
   * - One flow of short packets reaches a fraction of line rate because its next packet waits for the previous start.
     - high
     - Slots are freed at commit, and after a commit the window offers an express request for the lane's next packet to the same output, committed one a cycle.
     - ``sw_alloc_flow``; ``line_rate`` (``make targets``)
     - open: a registered commit makes one flow commit every other cycle (``sw_alloc_flow`` is a known failure); ``line_rate`` at 32 ports misses
   * - Small packets keep a large packet's credit below its size until it is discarded at the HOQ limit.
     - high
     - A packet held back for credit for ``STARVE_CYCLES`` reserves its output and VL for at most ``RESERVE_CYCLES``, and no other data packet commits there on that VL meanwhile. Reservations of one output and VL rotate over the inputs (Iwate-SW architecture, Credit starvation).
     - start path model (``make model-start``, credit cases); allocator test (its starvation phases); ``credit_starve``
     - built; ``credit_starve`` passes on both builds (the largest packet leaves 409 cycles after it came in, limit 1,000), the allocator test passes, and the model commits the large packet 373 cycles after its first refusal, where it starves without the guard
   * - A reset input port leaves its committed packets at the head of other outputs' queues.
     - high
     - An input reset cancels its matches, removes its unstarted commits from both queues and refunds their credit.
     - allocator test; ``port_reset_input``, ``port_reset_output``, ``port_reset_both``
     - allocator test and the per-port reset tests pass
   * - Adaptive packets whose candidates all go down together are discarded one at a time and miss HOQ plus 64 cycles.
     - high
     - The input buffer keeps a count per candidate-output group of its queued packets and reports a whole group as stranded in one step when every output of the group is drained. Candidate sets past the eighth shared group join a covering group or widen the last one (Iwate-SW architecture, Stranded packets, reviewed below).
     - ``strand_four``; ``strand_masks``; ``ibuf`` unit test
     - ``strand_four`` and ``strand_masks`` pass (300 packets of 56 sets counted 1,063 cycles after the drop, limit 1,088); the review of the groups below has open cases

Review of the commit-order start proposal
-----------------------------------------

The throughput test's cycle accounting showed that outputs spend most of their
time between packets, waiting for the next packet to start. A change was
proposed in which inputs start packets in commit order without waiting for
their outputs, read ahead into the read engine, and pass each crossbar column
from one input to the next on the last beat. It was reviewed from the
specification and the proposed architecture text alone. The proposal with the
fixes below is what the RTL of this release builds, and the scheduled-start
design (reviewed below) replaces it in the architecture. The 8-port throughput run rose from 114 to 210 Gb/s
at the weakest output and the 32-port run from 105.2 to 160.1 Gb/s (the
latter measured with express chaining, below, which left the 8-port figure
unchanged), still short of the target. The allocator's own test checks every
refund, quiet closes included, against its model and drops packets for
downed outputs. No row below has a test written for it alone.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 20 10

   * - Failing case
     - Severity
     - Fix taken into the proposal
     - Covering test or run
     - Status
   * - A dropped packet for a downed output is freed while its input is still writing its tail, which corrupts the free list.
     - high
     - The buffer frees a dropped packet's cells only once its tail verdict is in.
     - none
     - fixed, built
   * - A started packet for an output that went down waits behind other packets, leaves after the output restarts and is sent without credit in the new session.
     - high
     - The crossbar takes the column's flush state with the start beat and discards the whole packet, however long the link has been back, and reports it to its input for DISC_FLUSH.
     - none
     - fixed, built
   * - An input reset closes started packets that never sent a beat without refunding their credit and replay room.
     - high
     - A close without a beat returns the entry to the cancelled ones, whose credit and replay room are refunded.
     - none
     - fixed, built
   * - A PCS stall with a not-full flag as column room lets up to four beats in flight reach a full staging FIFO.
     - medium
     - Column room counts the beats in the crossbar and in the 8-beat staging FIFO.
     - none
     - fixed, built
   * - The read engine's FIFO depth is not given, and a depth below the start-to-FIFO time limits a single-beat flow.
     - medium
     - A four-beat FIFO whose reads reserve a place when issued, two cycles before the beat arrives.
     - none
     - fixed, built
   * - A packet cut short on its link with no end beat holds the read engine and its column for ever.
     - medium
     - The receive link closes a cut packet with a last beat and a bad verdict, so it ends stomped.
     - none
     - fixed, built
   * - Packets started and discarded at a flushed column are counted nowhere.
     - medium
     - The crossbar reports each to its input, which counts it as DISC_FLUSH.
     - none
     - fixed, built
   * - The read engine's closes under a held port reset cannot drain a column toward the reset port.
     - medium
     - The close path runs under the port reset, the transmit link of a port in reset discards its staging FIFO, and PORT_RESET must be held for at least 8 cycles.
     - none
     - fixed, built
   * - A full management receive queue stalls the management column and every packet behind it at the input.
     - medium
     - The management column never holds its owner; the queue drops a packet it has no room for as DISC_LOCAL_FULL.
     - none
     - fixed, built
   * - The column handover runs from the centre to a port and back in one cycle.
     - medium
     - None yet. A last-beat flag a cycle ahead, or one bubble per change of source, was proposed.
     - none
     - open
   * - Budgets: queue sizing rests on a model whose figures were not given, and the latency table was not updated.
     - low
     - The sizing table gives the model's minimum output per input queue depth, and the latency rows were updated.
     - none
     - fixed, built

Review of express chaining
--------------------------

A change was proposed to let one flow of single-beat packets commit every
cycle. The window would present two express requests for two cycles after each
commit of a lane, the head and the packet behind it, and the commit stage would
take the second only when its previous decision took the first. The input queue
would hold three entries, of which rounds may fill two. It was reviewed from the
specification and the architecture text alone, by hand, with the cases below.
A trial build made one flow commit every cycle and left the 8-port throughput
unchanged (210.1 Gb/s), but because of case 14 the change is not in this
release, and one flow of single-beat packets still commits every other cycle.

A reworked change, in which rounds and express commits share every entry of
the input queue and only a held round match blocks a chain, was written up,
reviewed twice more from the specification and its text alone, and built. On
its own branch one flow commits a packet every cycle at 32 ports and the
8-port top-level tests pass, and the 32-port permutation of 128-byte packets
carried 341.7 Gb/s on every output. Merged with this release's other changes,
the allocator's 32-port throughput phase fell from 0.34 to 0.27 of the beat
slots and ended with 80 committed packets not started after its 40,000-cycle
drain, and ``link_flap`` and ``link_rejoin`` counted framing errors at the
dropped port on both builds, so the rework is not in this release either, and
its review cases stay with it.

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Case
     - Severity
     - Proposed fix
     - Status
   * - While one lane of an input chains single-beat packets at full rate, every round match of the input's other lanes and of its management lane is refused for input queue room, so a packet of another VL for an idle output waits until the chain pauses or is discarded as DISC_HOQ.
     - medium
     - Count the entry that starts in the same cycle as gone, or let a round match use the third entry, so a round match of another lane takes the cycle and the chain resumes behind it.
     - open, change not built
   * - Stale round matches for packets already committed by the chain block its express requests if a match that fails its re-check still counts as using the input, so the flow commits 7 packets in 15 cycles.
     - medium
     - Only a round match that passes its re-check blocks an express request, and a lane's head is not offered to rounds while the lane has express requests.
     - open, change not built
   * - The rule for taking the second request, read as "the previous decision took the previous cycle's first request", halves the chain's rate.
     - low
     - Take the second when the previous decision committed the slot and generation now offered as the first.
     - open, change not built
   * - An adaptive flow chains to one candidate while another with more credit sits idle, against the selection rule.
     - low
     - Offer an adaptive packet as express only while the chained output has the most credit of its candidates.
     - open, change not built
   * - The credit check of the second request, read literally, uses the head's VL, and the first request's check uses state two cycles old.
     - low
     - Check every express request against the exact credit of its own VL, the replay room and the arbiter state; only the output queue fill lags.
     - open, change not built
   * - A commit taken from an input in the first cycle of its reset is pushed after the queue clear and never starts, so its column hangs.
     - low
     - Refuse commits from an input in reset and cancel entries pushed during the reset.
     - open; the same race for round matches is in this release and untested
   * - A window discard (HOQ or lifetime) of a slot in the cycle the commit stage takes it counts the packet as discarded and sends it.
     - low
     - Hold back a window discard for a slot offered in that cycle, or feed the discard to the commit stage in the same cycle.
     - open; not specific to chaining, in this release and untested
   * - A single flow at full rate, alternating outputs, the head committed by a round in the same cycle, credit for the head only, the output queue at EXP_DEPTH, an output going down, a generation change between the two cycles, two lanes chaining, VL weights and HIGH_LIMIT during a chain: no double commit, no passing, no grant beyond credit, replay room or queue room.
     - none
     - none
     - holds


Review of the stranded-packet groups
------------------------------------

The input buffer's groups were written up (Iwate-SW architecture, Stranded
packets) after the folding of candidate sets past the eighth shared group had
been built, and then reviewed from the specification and that text alone by a
reviewer who had no part in it. The text does not say when a packet leaves its
group's count, so several cases below are open questions about the text that
have not been checked against the RTL. Each has a directed top-level test that
aims at the cycle it names from the ports and reconciles every discard counter
with the packets lost in each phase. ``H`` is ``HOQ_LIMIT`` ticks in cycles.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 20 12

   * - Case
     - Severity
     - Proposed fix
     - Covering test or run
     - Status
   * - Output 5 drains with 10 packets for it alone on input 2, 4 of them in window slots. The retire reports every queued packet, and the window's per-slot check also discards the 4 in slots as DISC_STRANDED, or a lane head reaching HOQ_LIMIT in the retire cycle is also counted as DISC_HOQ.
     - high
     - State when a packet leaves its group's count (window entry, commit, HOQ, lifetime or verdict drop), report the retire net of that cycle's exits, and let the window drop a slot of a flipped epoch silently.
     - ``strand_retire_cycle`` drops output 5 at 4 to 15 cycles after the first of 10 packets reaches input 2, so the drain begins on either side of the cycle in which the lane head reaches ``H``; also ``strand_four``, ``recovery``
     - test written, passes on both builds: each of the 10 packets is counted once in every phase, at most one as DISC_HOQ, and within ``H`` plus 64 cycles (make test); not checked against the RTL
   * - Output 5 drains and its group retires while 200 counted packets wait behind a blocked head. Output 5 comes up, falls and drains again before they reach the head. The second retire flips the epoch back, so the 200 look live again and are counted again or sent.
     - high
     - Retire once per drain episode, keep a count of counted packets still queued per epoch value, and never flip an epoch or reuse a group while packets of the other value remain.
     - ``strand_retire_twice``: 40 packets for output 5 wait on input 2 behind 8 blockers that hold the window, output 5 drains, comes up for 100 cycles and drains again while 6 blockers remain, with output 5 down, then up, when the counted packets reach the head, and a phase with 10 fresh packets queued between the drains
     - test written, passes on both builds: the counted packets are counted once and never sent, and only the fresh packets are counted by the second retire (make test)
   * - Packets of the set {1, 2} in a group widened to {1, 2, 3} are counted by the window as they reach it while 3 is up. When 3 drains later, the group retires with a count that still holds them.
     - medium
     - Let the window's stranded discard take the packet off its group's count.
     - ``strand_widened``: seven sets and {1, 2, 3} (covering), or seven sets and {3, 4} (widened), fill the eight shared groups on input 0, then 10 packets of {1, 2} queue; 1 and 2 drain, the window counts the 10, and the rest of the group drains later
     - test written, passes on the default build: the 10 are counted once, and the later retire adds nothing; the test cannot see which group a packet joined (make test). The base build has no adaptive routing, so there it checks single-output groups only
   * - A packet for output 5 alone is queued after its group has retired in this drain, and only the window counts it, after the limit if its lane head is blocked.
     - medium
     - Count a packet queued with all its candidates drained at once and queue it as removed.
     - ``strand_late``: input 2 streams 64-byte packets to output 5 behind 4 blockers, and output 5 falls 0 to 3 cycles after ``HOQ_LIMIT`` is set to 2 to 16 ticks, so packets looked up before the fall are queued after the retire
     - test written, passes on both builds: every packet is counted once, the last within ``H`` plus 64 cycles plus one limit per blocker (make test)
   * - The allocator may still commit to output 5 up to 4 cycles after its link falls, so a packet can be committed in the cycle its group retires, and counted both as stranded and as DISC_FLUSH.
     - medium
     - Take a packet off its group at commit and report the retire net of that cycle's commits, or retire only after the drain state has held for 4 cycles.
     - ``strand_commit``: inputs 2 and 3 stream 256-byte packets to output 5, which falls 0 to 3 cycles after ``HOQ_LIMIT`` is set to 1 to 6 ticks, so the retire comes while the allocator may still commit
     - test written, passes on both builds: the 48 packets of each of the 20 phases are counted once (make test). The extra count that the test first found in 10 phases was at output 5 and not at the retire. With retry, a first transmission cut by the drop was counted as DISC_FLUSH when its closing beat was dropped at the PCS register, and again by the replay flush at the next link init. The transmit link now counts such a packet at the drop and leaves it out of the flush. A commit takes a packet only from a window slot, and the packet left its group's count when it entered the window, so the commit and the retire cannot both count it (read in the RTL, not aimed at by a test)
   * - A long packet for output 5 is still arriving when its group retires, then fails its CRC and is also counted as DISC_BAD_PKT, and with retry the packet behind it as DISC_SEQ.
     - medium
     - Count nothing at the verdict drop of a packet whose group has retired.
     - ``strand_verdict``: a 4,160-byte packet for output 5 with a CRC error arrives over about 300 cycles behind 24 blockers, output 5 falls 16, 64 or 160 cycles after its first beat with ``H`` of 16 ticks, with and without a packet behind it
     - test written, every phase passes on both builds: the bad packet is counted once, as DISC_STRANDED before its last beat, and the packet behind it, looked up after the fall, once as DISC_DOWN (make test). The end-of-test check with retry takes a bad copy counted as DISC_STRANDED in place of DISC_BAD_PKT or DISC_SEQ, and allows each replayed copy one more DISC_DOWN at lookup, so the default build also passes it (make test). The variant in which the packet behind is in the retired group was not aimed at, because it is looked up only after the bad packet's last beat
   * - PORT_RESET of an input that holds counted packets not yet removed counts them again as DISC_RESET. A fatal ECC stop leaves the same question open.
     - medium
     - Leave counted packets out of the DISC_RESET count, clear the groups with the port reset, and allow no retire in reset or after a stop.
     - ``strand_port_reset``: input 2 is reset after its group for output 5 retired with the 40 counted packets still queued, and at -6 to 6 cycles from the drain's first cycle; output 5 is also held in reset past the limit; also ``port_reset_input``
     - test written, passes on both builds: every packet is counted once, as DISC_STRANDED, DISC_HOQ or DISC_RESET (make test). The fatal ECC stop is not tested
   * - A shared group keeps a widened mask while it is not empty, so packets of an exact set can miss the limit after the ninth set has left.
     - low
     - Say when a shared group becomes free and its mask clears, and phrase the known issue for covering and widened groups.
     - none
     - open
   * - All 32 outputs fall together, and every input retires up to 40 groups in one cycle.
     - low
     - Give the cycles from the drain state to the counters against the 64-cycle margin.
     - ``strand_all_32`` drops all 32 links in one cycle with 8 packets queued at every input for 8 other outputs; also ``recovery``
     - test written, passes on both builds: all 256 packets are counted once (make test). A read of input 21 in the cycle of the limit, 464 cycles after the first edge that samples the links low with ``H`` of 400, shows its count, but an earlier version of the test saw it only in a read 6 cycles later, so the count lands in about the last cycle of the 64-cycle margin. The other 31 inputs are read after the limit, so only their counts are checked
   * - The specification's limit covers every packet queued for a drained port alone, and the text does not say whether packets of several candidates that miss it deviate from the specification.
     - low
     - Say that single-output groups always meet the limit and state the deviation.
     - none
     - open
   * - One output drains with deterministic and adaptive packets for it on three inputs; four outputs fall with 300 adaptive packets of one set; a port that returns within ``H``; an adaptive packet with a live candidate.
     - none
     - none
     - ``recovery``, ``strand_four``, ``strand_masks``, ``hoq_discard``
     - holds


Review of the scheduled-start change
------------------------------------

With commit queues, each packet waited for the slower of its input and its
output, and the start path model (``make model-start``) gave at most 0.55
beats a cycle at the weakest output against the 0.78 that the throughput
target needs. The start path was therefore designed again, with scheduled
starts, a two-cycle allocation loop, reads that never wait, and staging FIFOs
with admission at commit (Iwate-SW architecture, Allocation, Reads never wait
and Crossbar and staging). One reviewer who had only the requirements and the
architecture plan worked cases through the change, with the results below.
It also answers rows 2 and 6 of the first review differently.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 20 10

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
     - Status
   * - One flow of 256-byte packets from one input to one output. The order rule holds the next packet until the window hears of the previous commit, which comes after the request stages, so each packet commits a cycle late and the flow carries 2 beats in 3 cycles (307 Gb/s).
     - high
     - Dependent requests. The packets behind a pending packet bid at once as dependent on it. The booking holds them until the predecessor's booking ends, and the commit takes one only if its predecessor committed in an earlier cycle. Chains may be deeper than one, because a flow of single-beat packets cannot reach line rate otherwise.
     - ``line_rate`` at 32 ports with 128-, 256-, 384- and 4,160-byte packets, each within 1% of the offered 400 Gb/s (``make targets``); ``make model-start``
     - built; ``sw_alloc_flow`` commits a single-beat flow every cycle and a 2-beat flow every other cycle, and in ``make model-start`` every such flow carries all of the offered load; ``line_rate`` missed its permutation phase (384.2 Gb/s, buffers full) and did not reach its single-flow phase (listed)
   * - Two full grant and accept iterations with VL ranking, candidate ranking and commit checks do not fit a two-cycle loop at 450 MHz (about 2.8 and 3.5 ns estimated against 2.22 ns).
     - high
     - The loop holds bare arbitration: one rotating pick per grant and per accept, over a VL class and priority tiers set in earlier stages. The commit checks are computed for every request in parallel and selected by the match. The loop is built and timed first.
     - ``make synth-unit UNIT=iw_sw_alloc`` at 450 MHz at the slow corner with the loop intact; ``make model-start`` at 32 ports
     - built, clock missed: ``make synth-unit UNIT=iw_sw_alloc`` misses 450 MHz by 1,575.7 ps with the loop intact; in ``make model-start`` over 50,000 cycles the loop as first planned gives 0.778 beat a cycle at the weakest output with 256-byte packets (seed 1), below the 0.78 needed, and with the round using the registered matches of the round just ahead 0.829 to 0.835 (Iwate-SW architecture, Sizing)
   * - A 400 Gb/s PCS leaves about 5 idle cycles inside a 33-beat packet. Sending every packet with an idle cycle through store-and-forward raises its latency to about 56 cycles against 40.
     - high
     - The PCS may leave at most ``MAX_RX_IDLE`` (8) idle cycles in a packet, which the distance from first write to first read covers, so cut-through is always safe. Only a packet past the limit before its commit waits for its tail. A committed packet whose writer falls behind its reader ends with a stomped CRC and is counted as RD_UNDERRUN.
     - ``latency`` with 33-beat packets arriving at 400 Gb/s with idle cycles; ``rx_idle_limit`` (past the limit before and after the commit); ``pcs_stall`` (within the limit, crossing another input's stream)
     - built; ``latency`` passes on both builds (29 cycles for 33-beat packets at 400 Gb/s with idle cycles), and ``pcs_stall`` passes
   * - A successor offered as the next packet of its lane to the same output can pass an older packet of its own destination block in that lane that is bound elsewhere or waits without credit, so its flow leaves out of order.
     - high
     - A dependent request names a packet whose older packets of its destination block are all committed or pending in its chain. Any other older packet of the block keeps it out.
     - ``dep_order`` (a long packet without credit between two single-beat packets of one lane to one output); ``dep_fail`` (a chain behind a predecessor whose credit another input takes); the scoreboard's order check
     - built; ``dep_order`` and ``dep_fail`` pass on both builds
   * - A packet that ends early (a link drop or reset at its input) leaks staging admission and replay room, so its output can never again take a largest packet. An input in reset sends no final beat and leaves its output inside a packet. A stomped short packet may be NAKed as a length error and replayed for ever.
     - high
     - Staging admission counts booked beats out in their booked cycles. The transmit link returns the replay room of unsent beats at the last beat. A reset input's read engine closes its packet with a short stomped beat in the first cycle of the reset. The receive link checks a stomped CRC before the length checks.
     - ``early_end_link`` and ``early_end_reset`` (a drop and a reset at an input in the middle of a 33-beat packet, then back-to-back largest packets to the same output at full rate); ``reset_committed``; assertion that admission counts return to zero when the output is idle
     - built; ``early_end_link``, ``early_end_reset`` and ``reset_committed`` pass on both builds
   * - A discarded packet's credit promised again before its cells are back on a free list lets cells held plus credit promised exceed 896 during a drain, and a write can then find no cell outside the bank being read.
     - medium
     - A discarded packet's cells count as held until they are back on a free list. With retry, the credit of a packet dropped at its verdict comes back in step with its cells, and blocks received with it.
     - assertion on the input buffer that cells held plus credit promised never exceed 896; ``recovery``; ``bank_pressure``
     - built; the assertion runs in every test, and ``recovery`` and ``bank_pressure`` pass on both builds

Review of the scheduled-start architecture document
---------------------------------------------------

A second reviewer, who had only the requirements, the interface specification
and the architecture document, worked the scheduled-start design through six
given cases (a PCS stall inside a 33-beat packet, a replay with committed
packets in flight, an input reset with three packets committed and one under
way, a link drop at an output, single-beat packets from one input to
alternating outputs, and a dependent request whose predecessor fails its
commit) and recomputed the latency, staging, read-behind-write and pool
budgets. Those cases hold except where a row below says otherwise. The
reviewer did not read the RTL, the start path model, the stranded-packet
groups, the retry receiver or the loop's timing. The six cases are run by
``pcs_stall``, ``replay_in_flight``, ``reset_committed``, ``output_drop``,
``alternate_outputs`` and ``dep_fail``, in that order.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 20 10

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
     - Status
   * - An output's PCS holds ``i_tx_ready`` low and admission fills its staging FIFO to 64 beats. The link drops for one cycle with ``LINK_QUIET`` 48. The transmit link discards one beat a cycle, so DOWN ends with about 16 beats of an old-session packet still queued, and they are sent in the new session uncharged.
     - high
     - The transmit link leaves DOWN only once the quiet time has passed, its staging FIFO is empty and no committed packet is still due at it. An assertion checks that a port leaving DOWN has an empty FIFO and no packet due.
     - ``output_drop`` (first drop) and the link bounce phase of the ``tx_link`` unit test
     - built, the test passes in both simulators
   * - A packet with a bad tail verdict is presented, its verdict lands in the presentation cycle or the next, the buffer drops it and frees its cells, and the commit decided in the next cycle still sees the old slot generation. The packet is sent and counted, and its cells are freed twice. HOQ, lifetime and stranded discards of a pending slot race the same way.
     - high
     - A pending packet is never discarded. The window holds the discard until the outcome of the presentation is known, and a packet that committed is sent (stomped if its verdict was bad) and not counted. An assertion checks that no packet is both started and discarded.
     - ``verdict_at_commit`` (to be written); ``order_window`` unit test
     - built in the window, which discards no slot whose packet is pending or whose outcome is due, checked by the ``order_window`` unit test; ``verdict_at_commit`` not written
   * - Booked beats that leave the admission count in their row cycle are counted nowhere for the crossbar pipeline and the occupancy register, so a blocked output can be admitted 4 beats too many and its FIFO overflows.
     - high
     - A booked beat leaves the allocator's booked term only in the cycle in which the occupancy the allocator reads first includes its write.
     - ``sw_alloc`` unit test (a phase with a blocked output); the staging overflow assertion
     - built; ``sw_alloc`` drives the occupancy as the architecture's start path signals give it and checks admission and overflow, and passes
   * - A committed 33-beat packet underruns after beat 10. Its later beats are written into cells that nothing frees, so a few such packets use up a VL's reserved cells.
     - medium
     - After an early close the buffer frees the unread rest of the packet, and its credit returns at the verdict.
     - ``rx_idle_limit`` extended; ``ibuf`` unit test
     - built; the ``ibuf`` unit test checks underruns and the freeing of the rest, and passes in both simulators
   * - A packet marked slow in the cycles between its presentation and its commit is still committed and may underrun.
     - low
     - The specification allows either outcome: a packet that becomes slow within ``RESOLVE_LAT`` of its presentation may still commit, end stomped and be counted as RD_UNDERRUN.
     - ``rx_idle_limit``
     - built as the fix states, and written into the architecture (Reads never wait)
   * - A double-bit error in a staged beat has no defined action, and one in its end bit can merge two packets.
     - medium
     - A double-bit error in staged data stomps its packet. One in the sideband ends the packet there with a stomped CRC and drops the beats up to the next start. Both count as ECC_DOUBLE with their own ECC_LOG source.
     - ``stage_ecc`` (to be written); crossbar unit test
     - built in the crossbar (its unit test ``xbar`` flips one and two bits of stored beats, in data and sideband), ``stage_ecc`` not written
   * - Packets cancelled by an input reset keep the VL arbiter weight they were charged, so a VL can lose up to five packets in one table pass.
     - low
     - Stated as an exception of the arbitration rules: cancelled packets are not returned to the pass.
     - ``vl_arb`` with an input reset (not written)
     - open
   * - The read-behind-write figure of 13 cycles cannot be recomputed from the document, which gives neither VRD_LAT nor the cycle of the first read inside ``START_LAT``.
     - low
     - Give VRD_LAT, LKP_LAT and the cycle of the first read in Sizing.
     - assertion in the input buffer that every read is at least 13 cycles behind its packet's first write
     - assertion ``a_read_lead`` built in the input buffer and runs in every top-level test; Sizing not yet extended
   * - At the reset ``CTL_THRESHOLD`` of 8 blocks, one-VL traffic in both directions needs about 444 Gb/s of a 400 Gb/s wire for its control beats.
     - low
     - Known (see the README's known issues). The target tests run with 32 blocks.
     - ``line_rate``
     - open
   * - Column ``NUM_PORTS`` must carry the source input so that the management queue can fill ``MRX_STATUS`` and count DISC_LOCAL_FULL at the right input.
     - low
     - The beat sideband keeps the source port (``src``) through the crossbar.
     - ``mgmt_local``
     - built (the sideband carries ``src``)

Review of the window's rank order
---------------------------------

The rank described here has since been replaced by the lane choice of the
next section. The first case below still holds under it.

A reviewer who had only the interface specification and the architecture
document worked through the rank that a lane uses to choose among its packets
that can bid (Iwate-SW architecture, Dependent requests). The reviewer read the
forwarding, order, arbitration, discard, failover, reset and register sections
of the specification, traced the single flows, chains, broken chains, the
bound of three cycles passed over and the cases with packets without credit by
hand, and did not rerun the start path model or read the RTL. The cases below
failed on the document, and every other traced case held.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 20 10

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
     - Status
   * - A packet without credit that its lane presents every third cycle is always pending or has its outcome due, so it is never discarded at its head-of-queue or lifetime limit, and a lane with three such packets keeps its head for as long as credit is withheld.
     - high
     - No change to the design, which already keeps a packet with a discard reason from bidding from the cycle its reason is registered. The rule is now written in the architecture (Dependent requests): its slot is free of presentations within three cycles and then waits only for the discard arbiter. Assertions check both steps.
     - ``order_window`` unit test (phases with an output without credit under head-of-queue and lifetime limits, and every packet with a reason must leave within 42 cycles); assertions ``a_doomed_stops`` in ``iw_order_lane`` and ``a_disc_served`` in ``iw_order_window``
     - built; the assertions run in every test, and ``order_window`` and ``order_window_base`` pass in both simulators
   * - The bound's assertion is said to be in ``iw_order_lane``, which the units table does not list.
     - low
     - The text names ``iw_order_lane`` as the window's lane block, one for each lane of ``iw_order_window``.
     - none (document)
     - fixed in the architecture
   * - The gain of the rank, given as about 0.01, is at the top of what the figures support, because the design's seed-1 figure is not given.
     - low
     - The text gives both seed-1 figures, 0.835 with the rank and 0.825 with the oldest packet first.
     - ``make model-start``
     - fixed in the architecture

Review of the lane choice
-------------------------

The rank order was replaced by the lane choice of urgent packets, the packet
whose outcome is due, and age (Iwate-SW architecture, Dependent requests).
Two reviewers who had only the interface specification and the architecture
document, and no part in the change, traced it by hand. The first reviewed a
proposal that presented the oldest packet first and ordered urgent packets by
age, with a bound of 11 passes. The second reviewed the text as changed for
the first review's cases. Neither ran a model or read the RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 20 10

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
     - Status
   * - With urgent packets ordered by age, an older packet that was chosen can become urgent again before a younger one can bid, because outputs are available only in sparse cycles. The younger packet is then passed over without limit, although it could commit in each cycle in which it can bid.
     - high
     - Urgent packets go in the order in which they became urgent, with age breaking ties.
     - ``order_window`` unit test, case of outputs available in sparse cycles; assertions ``a_passed_bound`` and ``a_urgent_passed`` in ``iw_order_lane``
     - built; ``order_window`` passes in both simulators, and the lane proof of ``make formal`` holds the bound of 10 passes and fails with the urgent packets ordered by age in a copy of the RTL
   * - Sizing and Credit starvation still described the rank and gave its model figures as this design's.
     - high
     - The start path model runs the new choice, and Sizing and Credit starvation give its figures.
     - ``make model-start``
     - fixed; the model runs the lane choice as its design, and Sizing and Credit starvation give its figures
   * - Credit starvation said that the window presents the reserved packet at least every fourth cycle, which no longer holds beside other packets of its lane.
     - medium
     - The text gives the new rhythm: every third cycle while it is the only packet of its lane that can bid, and within the bound of Dependent requests beside others.
     - none (document)
     - fixed in the architecture
   * - The text said neither when urgency takes effect nor whether the count saturates.
     - medium
     - The count saturates at ``PASS_LIMIT``, and the packet is urgent from the cycle after the count reaches it until it is chosen.
     - ``order_window`` unit test (the reference counts passes and urgency from the ports)
     - fixed in the architecture; built
   * - "Can bid" was not defined, and the cycle in which a packet whose outcome is due can bid again was stated two ways.
     - medium
     - One definition, with the due cycle and the cycle after a refill.
     - ``order_window`` unit test
     - fixed in the architecture
   * - The directed case of three packets without credit at the head of a lane had no expected rate, and it carries fewer packets for other outputs than under the rank.
     - medium
     - The fourth slot is chosen in the ninth cycle in which it can bid. The unit test gives each of the 12 packets behind a deadline derived from the bound. The slower rate under a head without credit is the price of presenting failed packets again at once, and is listed in the README.
     - ``window_fourth`` (both builds), ``order_window`` stuck-head cases
     - built; ``window_fourth`` passes on both builds, its 12 packets leaving within 168 cycles (72 under the rank), and the README lists the slower rate
   * - ``PASS_LIMIT`` was missing from the Sizing table, the rule was stated twice, and the bound had no starting point.
     - low
     - Added to the table, the rule stated once, the bound counted from a refill or the last presentation.
     - none (document)
     - fixed in the architecture
   * - A port reset's effect on the counts and flags was not stated.
     - low
     - A port reset clears every count, flag and place in the order of urgency.
     - ``port_reset_input``
     - fixed in the architecture; built
   * - The interface's commit bound for a reserved packet fails when a younger packet of its own input VL for another output commits and books the input ahead of it. The old bound of 8 cycles had the same gap.
     - medium
     - The bound of 8 cycles now holds when P is the only packet waiting at its input.
     - none (document)
     - fixed in the interface specification
   * - The bound of 11 passes is one too loose, because the packet chosen in the cycle of the last pass before urgency is no longer urgent.
     - low
     - The bound is ``PASS_LIMIT`` + ``SLOTS`` - 2 (10), and the assertions check 10 passes and 2 passes while urgent.
     - assertions ``a_passed_bound`` and ``a_urgent_passed``; ``order_window``
     - built; the lane proof holds 10 and 2 and fails at 9 and 1
   * - Refill and reset were said to clear only the count, so a refilled slot could seem to inherit its old packet's urgency.
     - low
     - They clear the count, the urgency and the place in the order of urgency.
     - ``order_window``
     - fixed in the architecture; built
   * - Whether a refilled packet can bid or be passed over in its refill cycle was not stated.
     - low
     - It can bid from the next cycle, and the refill takes precedence over a pass.
     - ``order_window``
     - fixed in the architecture
   * - The fourth slot was said to be presented in the ninth cycle in which it can bid, where it is chosen then and presented in the next, and a failed packet was said to stay before its output in successive rounds, where it does so in every third round.
     - low
     - Both wordings corrected.
     - none (document)
     - fixed in the architecture
   * - A packet that loses its due cycle can go 10 to 11 cycles without being presented, while the output's VL arbiter counts a VL as requested only over the last four cycles. Other VLs can then start new passes. Not traced to a breach of the weighting tolerance.
     - low
     - None yet.
     - ``vl_arb`` (does not exercise this case)
     - open, in the README's known issues

Review of the credit starvation guard
-------------------------------------

The guard (Iwate-SW architecture, Credit starvation) was written up and run in
the start path model before it was built, and then reviewed from the
specification and that text alone by a reviewer who had no part in it. The
reviewer ran no model. The plan was changed for the cases below before the
RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 20 12

   * - Case
     - Severity
     - Fix
     - Covering test or run
     - Status
   * - A dependent request, tracked behind an older short packet of its own block, reserves the VL and masks that older packet, so neither ever commits and the VL is closed for good.
     - high
     - Only a normal request is marked short, so a tracked packet has no older uncommitted packet of its block. An assertion checks that a tracker starts only on a normal request.
     - start path model (a 256-byte and a 4,160-byte packet of one block, both short); assertion ``a_track_normal``
     - built; ``a_track_normal`` holds in the allocator test and the top-level tests run; the model commits both packets, 24 and 407 cycles after their arrival
   * - A reservation whose packet the partner's credit can never cover (for example 60 blocks for 65 credits) closes the VL for good.
     - high
     - A reservation lasts at most ``RESERVE_CYCLES`` (512). The claim pointer has moved past the input, and the packet must wait ``STARVE_CYCLES`` again. The specification states that such a packet is never sent and how long it can close its VL.
     - start path model (a 60-block window: output 7 carries 0.222 beat a cycle with the guard, 0.501 without); allocator test (its starvation phase, reservation limit)
     - built; the allocator test's starvation limit phase passes in all three cases (166 small packets commit in the 256 cycles after the limit)
   * - With one reservation per output, a low-table packet that the high table keeps out holds the output's only reservation, and a high-table packet waits behind it for good.
     - high
     - One reservation per output and VL, each with its own claim pointer, and the reservation limit.
     - start path model (three large packets in turn); allocator test (its starvation phase)
     - built; no test has a low-table reservation that the high table keeps out
   * - The window presents the reserved packet at least every third cycle only while it is the oldest packet of its lane that can bid. Behind older packets for another output it may never be presented.
     - high
     - The interface's bounds require no older packet of the input VL, the architecture says "at least every fourth cycle" for the oldest packet that can bid, and the reservation limit bounds the other case.
     - none beyond the reservation limit; the model's window always presents the oldest packet that can bid
     - open: not tested, listed in the README's known issues
   * - A tracker held by a packet that cannot leave (its partner stopped returning credit) keeps the input's other VLs from being tracked.
     - high
     - The reservation limit ends the tracking too, and the track pointer has moved past the lane. A tracker that waits for its claim waits at most ``NUM_PORTS`` - 1 reservations of at most ``RESERVE_CYCLES`` each.
     - allocator test (its starvation phase, reservation limit)
     - built; no test has a tracker held by a packet that cannot leave
   * - The 17-cycle bound on the start of tracking fails when the output is busy or unavailable, or when another lane of the input is short in the same cycle.
     - medium
     - The interface's bounds require the candidates' outputs to stay available and no other packet of the input to be short or tracked.
     - ``credit_starve`` (top level, bound of 1,000 cycles from arrival to departure)
     - stated in the specification; ``credit_starve`` passes on both builds (409 cycles)
   * - The 8-cycle commit bound misses the output's class choice, which lags the requests, and the input's favoured lane.
     - medium
     - The bound is stated for a reserved VL that is the only VL with packets waiting at its output and at P's input. Otherwise the reservation limit bounds the wait.
     - ``credit_starve``
     - stated in the specification and listed in the README's known issues; ``credit_starve`` passes on both builds
   * - The masking assertion as worded starts one cycle before the rule it checks.
     - medium
     - Worded as "from the third cycle of a reservation (R + 2)", and built that way.
     - assertion ``a_reserved_commit``
     - built; ``a_reserved_commit`` holds in the allocator test and the top-level tests run
   * - The specification does not say which candidate an adaptive packet reserves.
     - low
     - The first candidate in table order whose output was up, ACTIVE, not replaying and not busy when tracking began.
     - none (no top-level test of an adaptive reservation)
     - stated in the specification, not tested
   * - The model covers none of the failing cases, and its table labels its own figures as requirements.
     - low
     - The model has the cases of a tracked block with two short packets and of a partner window under the packet's credits, per output and VL reservations and the reservation limit. The column is titled "Model target". The case of a reserved packet that the window does not present is not modelled, because the model's window always presents the oldest packet that can bid.
     - ``make model-start``
     - done

Cases of the review of credit across drops at the verdict
---------------------------------------------------------

A reviewer who had only the interface specification and the architecture
worked these cases by hand against the input buffer's credit with retry, as
planned with early cells, debts and the verdict reserve. The status column
gives the runs named in it, in the team simulator unless it names
Verilator.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 20 10

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
     - Status
   * - With a round trip under about 30 cycles, the replay of a 65-credit packet put out of sequence by an earlier bad packet arrives before its own verdict and finds no credit, because only that verdict promised its credit again.
     - high
     - A rewind (a bad packet, or a refused packet still in sequence) drops every written packet still waiting for its verdict together and promises their whole credit at once. The verdict reserve takes over the cells they hold or will write, and their own verdicts only raise the limit.
     - ``ibuf_retry`` (verdict-drop phase, with short bad packets followed by 4,160-byte ones whose replays come before their own verdicts); ``credit_backed``
     - built; ``ibuf_retry`` passes in both simulators, ``credit_backed`` and ``retry_errors`` (which no longer allow a refused replay) pass on both builds
   * - Two bad packets on a VL whose dropped packets wait in their lane use up the verdict reserve, and the fallback then leaves credit in the limit that no cell backs.
     - high
     - Built later with the rules for dropped packets: a dropped packet is never queued, or is removed from its lane's tail at its verdict, or is discarded by the window at once, and the freer takes it ahead of other work, so a held lane keeps none of its cells. The reserve is 140 cells, for a bound of 109 (see the cases of the review of dropped packets below).
     - ``rewind_pair``; ``rewind_storm``; ``ibuf_retry``
     - built; the three pass on the default build
   * - Once the fallback applies on a VL whose head is blocked downstream, every replay of the refused packet is refused again, and the link sends nothing new on any VL.
     - high
     - Follows from the row above, built with it.
     - ``rewind_pair``; ``held_reserve``
     - built; both pass on the default build
   * - RESYNC sets blocks received to SENT, and the architecture did not say how packets still waiting for their verdicts are kept in it.
     - medium
     - Written into the architecture: blocks received is set to SENT plus the blocks of the packets written after the beat and still waiting for their verdicts, as the receive link already does.
     - ``credit_wrap``; ``retry_errors``
     - written; both pass on both builds
   * - The fallback's credit was neither a counter nor a row of the table.
     - medium
     - The short credit is a counter with its rows, and it is left out of the use that grants see.
     - ``ibuf_retry``; assertion that the limit holds only promised, short and in-flight credit
     - built; ``ibuf_retry`` passes in both simulators with the assertion
   * - The early-cell text named only cut-through packets, where the freer returns cells of discarded packets early too.
     - low
     - The architecture lists every source of early cells and applies the 11-beat figure to cut-through packets only.
     - assertion that only one packet of a port has early cells at a time
     - built; the assertion holds in ``ibuf_retry`` and in the top-level tests run
   * - "A second bad verdict comes no earlier than the replay" is wrong when the packet still arriving is itself bad.
     - low
     - Reworded: a rewind that drops further written packets comes no earlier than the replay.
     - none (wording)
     - built

Cases of the second review of credit across drops at the verdict
----------------------------------------------------------------

A second reviewer, who had only the interface specification, the architecture
and the first review, worked these cases by hand against the revised plan
with rewinds. The reviewer found R1 and R4 to R7 fixed, and R2 and R3 standing
as stated.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 20 10

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
     - Status
   * - The architecture gave the limit as blocks received plus promised credit, so the credit promised at a rewind would raise the limit until the dropped packet's own verdict took it back.
     - high
     - The credit promised at a rewind is counted as ahead and left out of the limit until the packet's own verdict, as the buffer already does, because its limit adds a dropped packet's credit only at the packet's own verdict. Written into the architecture.
     - assertion that the limit's credit equals promised plus short plus in-flight credit less ahead; ``ibuf_retry``; ``credit_backed``
     - built; the assertion holds in ``ibuf_retry`` in both simulators and in the top-level tests run
   * - A packet whose first beat comes in the cycle of the rewind was neither in the rewind nor left unwritten.
     - medium
     - Such a packet is out of sequence and not written (the receive link's framing already does this, and an assertion in the buffer checks it), so one rewind drops at most 68 cells, which ``VERDICT_CELLS`` covers.
     - assertion that no first beat is written in the cycle of a rewind
     - built; the assertion holds in the runs above
   * - Two bad packets back to back, the first waiting a few cycles in its lane, leave too little of the reserve for the replay written before the second rewind, which is deferred, and its own replay is refused. With the lane held it stays short.
     - high
     - Built later with the rules for dropped packets: a dropped packet is never queued, or is removed from its lane's tail at its verdict, or is discarded by the window at once, and the freer takes it ahead of other work, so a held lane keeps none of its cells. The reserve is 140 cells, for a bound of 109 (see the cases of the review of dropped packets below).
     - ``rewind_pair``
     - built; passes on both builds
   * - A VL held downstream keeps part of the reserve, and a drop on another VL is then deferred and its replay refused.
     - high
     - Built with the row above.
     - ``held_reserve``; ``rewind_storm``
     - built; both pass on both builds
   * - The reserve was described as being for packets dropped at their verdicts, where most are dropped at a rewind.
     - low
     - Reworded in the interface and the Sizing table.
     - none (wording)
     - built

Cases of the review of dropped packets that never wait for their lanes
----------------------------------------------------------------------

A reviewer who had only the interface specification, the architecture with
the planned rules for dropped packets and the change to it worked these cases
by hand against the plan before it was built. The plan was amended on every
case but T13 and T16, and the architecture's "Dropped packets" and "Credit"
describe the result. The status column gives the runs named in it, in the team
simulator unless it names Verilator.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 20 10

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
     - Status
   * - T1: rewinds back to back (a 33-beat bad packet, two 1-beat packets and a 33-beat one every 68 cycles, with a replay round trip under about 35 cycles) cost the freer one cycle a packet more than the cells written, so the dropped cells grow past the reserve after about 19 batches.
     - high
     - The freer takes the next packet in the cycle in which the last link of the one before returns, so a packet costs it no cycle beyond its cells, and dropped packets go ahead of ordinary work. The bound was worked again with the freer's stops: 36 + 68 + 5 = 109 cells within the 140 kept. An assertion reports a drop that finds too little of the reserve free.
     - ``rewind_periodic_held`` (48 batches every 68 cycles on four inputs, a replay round trip of 13 cycles, 46 batches dropped whole with the outputs held); ``rewind_periodic`` (the same with the outputs running, where every bad copy is cut through); ``rewind_storm``; ``ibuf_retry`` (at most 48 of 140 cells lent at seed 1); the freer's rate measured once at 1.0 head a cycle over 1-beat discards (a run outside the repository)
     - built; ``rewind_periodic`` and ``rewind_periodic_held`` pass on both builds at seeds 1 to 3
   * - T2: a packet already in the freer's ordinary queue (a lookup discard, or a window discard before its verdict) that is then dropped keeps its cells behind every ordinary head.
     - high
     - Lookup discards, the window's discards of packets that are bad or unjudged, and retired heads whose verdicts are still to come go into the urgent queue.
     - ``ibuf`` (a bad packet judged while ordinary frees are queued is freed first); ``strand_verdict``; ``retire_pre_verdict`` (bad packets committed before their verdicts beside lookup and lifetime discards)
     - built; ``retire_pre_verdict`` passes on both builds at seeds 1 to 3, and at seed 1 in Verilator, and it sees the retired head's queue only through a refusal or a cell missing from the credit offered at the end
   * - T3: a drop queue of 16 heads overflows under 1-beat bad or stomped packets at line rate, which the freer served one every two cycles.
     - high
     - Two command queues of ``NUM_CELLS`` heads each, urgent and ordinary, in which a head can be only once, so neither overflows. Assertions check that a head is queued once and that neither queue overflows.
     - ``ibuf``; ``ibuf_retry``; the top-level tests run
     - built
   * - T4: the lane queue's removal could meet the window's pop of the same packet in the cycle after the verdict, or a refill landing after it, so the packet was freed or counted twice, or reached a slot unmarked.
     - high
     - A front entry marked bad is never valid towards the window. The window marks only the slots that hold the packet named by the verdict, which covers a pop in the verdict's own cycle.
     - ``ibuf`` (no dropped head is shown); ``order_window`` (a slot popped in the verdict's cycle is marked)
     - built; both pass in both simulators
   * - T5: a packet dropped for sequence whose own verdict is bad was to be counted as DISC_SEQ, where the specification counts DISC_BAD_PKT.
     - high
     - Every dropped packet is counted by its own verdict: DISC_BAD_PKT if it is bad, DISC_SEQ if it is good or stomped.
     - ``ibuf``; ``ibuf_retry``; ``seq_after_write``; ``retry_errors``
     - built
   * - T6: dropped packets still waiting for the freer at a port reset or a fatal stop were never counted.
     - high
     - A packet never queued is counted at its lookup result if its verdict has come, otherwise at its verdict, and a removed packet at its removal, so none waits for the freer. A port reset that cuts a verdict off counts the packet as DISC_SEQ.
     - ``ibuf`` (port reset with packets waiting for their verdicts); ``port_reset_input``
     - built
   * - T7: a bad slot waited behind the window's discard arbiter for up to 35 cycles.
     - medium
     - Bad slots go ahead of every other discard reason, in a rotation of their own.
     - ``order_window``; ``order_window_base``
     - built; both pass in both simulators
   * - T8: the drop queue could take three pushes in one cycle.
     - medium
     - The urgent queue takes the window's free and the lookup discard in every cycle, a removal takes a slot that neither uses, and a retired head whose verdict is still to come takes a slot left after that. A lookup result never comes in the cycle of a removal (asserted), so a removal always finds a slot. An assertion checks that it waits at most 4 cycles.
     - ``ibuf`` (a removal in the cycle of an urgent window free, which mutant m41 needs to be killed); the assertions in the unit and top-level tests run
     - built
   * - T9: a dropped packet with a lookup discard reason had no rule for which count wins.
     - medium
     - The lookup's reason wins whatever the verdict, as before. The rules for dropped packets apply to packets that the lookup would queue.
     - ``no_route``; ``rx_errors``
     - built
   * - T10: restoring the list's last entry was undefined when that entry leaves the list by a refill in the same cycle.
     - medium
     - The count alone says whether a list is empty, and the kept entry is used only if the count after the removal is at least one. An assertion checks that a refill never reads past the count.
     - ``ibuf`` (removal from the list, from a refill in flight and from the front FIFO)
     - built
   * - T11: the timing premise rested on ``LKP_LAT``, ``VRD_LAT`` and ``MAX_PKT_BEATS``, which the documents did not give.
     - medium
     - The three are in the Sizing table, and a static check enforces ``LKP_LAT`` >= ``VRD_LAT`` + 1.
     - the static check, at every build
     - built
   * - T12: the freer's start ignored rests, which were not defined.
     - low
     - Rests are defined, and the bound names them.
     - none (wording)
     - written
   * - T13: a slot shown in the cycle of its verdict, or the one before, can commit after the verdict, and its packet is then forwarded stomped.
     - low
     - None. The window keeps a slot that is shown until its outcome is due, so that a commit never meets a discard. Listed as a known issue.
     - ``order_window`` (such a slot may commit only if it was shown before)
     - open
   * - T14: a removal in the cycle in which its strand group retires had no rule.
     - low
     - It counts as a pop in that cycle.
     - none reaches it
     - built, not tested
   * - T15: a packet caught in a link restart whose verdict is bad had no row in the credit table.
     - low
     - It takes the row of a good or stomped verdict and no debt, as the buffer already does (read in the RTL).
     - none
     - written
   * - T16: the limit for ``RESERVED`` and ``MGMT_CELLS`` with retry falls from 826 to 756 cells.
     - low
     - Stated in the interface specification. A larger sum is cut as before.
     - ``bank_pressure`` (split of 736 cells with retry)
     - written
