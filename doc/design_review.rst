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
     - Elastic starts from per-input and per-output commit queues in one commit order. Each beat carries its source and the column follows it.
     - ``random_mixed``; assertion that a column is fed by one input per packet
     - ``random_mixed`` passes on both builds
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
     - A write takes the read's bank when the other bank is full, and the read waits a cycle. Writes prefer the emptier bank.
     - ``vl_blocked``; the buffer's own test
     - ``vl_blocked`` and the buffer's test pass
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
     - open: a registered commit makes one flow commit every other cycle; ``line_rate`` not run
   * - Small packets keep a large packet's credit below its size until it is discarded at the HOQ limit.
     - high
     - A request refused for credit for long enough reserves its output and VL until credit covers it.
     - allocator test
     - allocator test (its starvation phase) passes
   * - A reset input port leaves its committed packets at the head of other outputs' queues.
     - high
     - An input reset cancels its matches, removes its unstarted commits from both queues and refunds their credit.
     - allocator test; ``port_reset_input``, ``port_reset_output``, ``port_reset_both``
     - allocator test passes; the per-port reset tests are known failures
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
fixes below is built into this release (Iwate-SW architecture, Commit queues,
Starts and Column turns). The 8-port throughput run rose from 114 to 210 Gb/s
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
cycle. The window presents two express requests for two cycles after each
commit of a lane, and the commit stage takes the second only when its previous
decision committed the first. It was reviewed from the specification and the
architecture text alone, by hand, and a trial build made one flow commit every
cycle and left the 8-port throughput unchanged (210.1 Gb/s). It was taken out
because a chaining lane locked the input's other lanes out of round commits.

The reworked change lets rounds and express commits share every entry of the
input queue, lets only a held round match block an express request, and states
the rules that the first review found unclear. It was reviewed twice more from
the specification and the architecture text alone, by reviewers who had no part
in it, and their findings were taken into the design or are listed open below.
It is in this release (Iwate-SW architecture, Express commits). The status
column gives the tests as run on this release. ``sw_alloc_flow`` is ``make
unit-sw_alloc_flow`` at 32 ports, ``order_window`` is ``make
unit-order_window`` and ``sw_alloc`` is ``make unit-sw_alloc``, all in the team
simulator, and ``order_window`` also in Verilator.

Cases of the first review:

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 20 12

   * - Case
     - Severity
     - Fix taken
     - Covering test or run
     - Status
   * - While one lane of an input chains single-beat packets at full rate, every round match of the input's other lanes and of its management lane is refused for input queue room, so a packet of another VL for an idle output waits until the chain pauses or is discarded as DISC_HOQ.
     - medium
     - Rounds and express commits may fill all three entries of the input queue, and the request stage offers the input to rounds while its count, pushes and matches in flight are below three. A flow holds one entry at the check, so a round match of another lane finds room and, having priority, commits.
     - ``sw_alloc_flow``, phase "flow with other lanes": packets of another VL and of the management lane of the chaining input commit within 64 cycles
     - fixed, built; passes
   * - Stale round matches for packets already committed by the chain block its express requests, so the flow commits 7 packets in 15 cycles.
     - medium
     - Only a round match whose slot is still held and whose class the VL arbiter lets go blocks an express request. While a lane has express requests, its packets for the express output are held out of rounds.
     - ``sw_alloc_flow``, phases "flow" and "adaptive flow"
     - fixed, built; passes (one flow commits 4,993 of 4,994 packets as express and carries every beat slot)
   * - The rule for taking the second request, read as "the previous decision took the previous cycle's first request", halves the chain's rate.
     - low
     - The second is taken when the previous decision committed the slot and generation now offered as the first.
     - ``sw_alloc_flow`` and ``sw_alloc``: the testbench fails a second request taken without the first just before it
     - fixed, built; ``sw_alloc_flow`` passes, ``sw_alloc`` not run on this build
   * - An adaptive flow chains to one candidate while another with more credit sits idle, against the selection rule.
     - low
     - An adaptive packet is taken as express only while its credit level on the followed output is at least that of every other available candidate.
     - ``sw_alloc_flow``, phase "adaptive flow": no express commit trails another candidate by more than 48 credits, and the flow uses both candidates
     - fixed, built; passes
   * - The credit check of the second request, read literally, uses the head's VL, and the first request's check uses state two cycles old.
     - low
     - An express request must have the followed decision's class, and is checked against the exact credit of that VL and the replay room after every earlier decision at the output.
     - ``sw_alloc_flow`` and ``sw_alloc`` (credit and replay room against the testbench's model); the commit stage's credit and room assertions
     - fixed, built; ``sw_alloc_flow`` passes, ``sw_alloc`` not run on this build
   * - A commit taken from an input in the first cycle of its reset is pushed after the queue clear and never starts, so its column hangs.
     - low
     - None needed: the commit stage takes nothing from an input in reset or in the cycle its reset rises, and the input queue is cleared and the input's output entries marked cancelled on every cycle of the reset, so a push in the first reset cycle is cancelled and refunded.
     - ``sw_alloc``, random phase with port resets; no test aims at the first reset cycle
     - holds in the design; exercised at random only
   * - A window discard (HOQ or lifetime) of a slot in the cycle the commit stage takes it counts the packet as discarded and sends it.
     - low
     - None needed: the window never offers a slot marked for discard as express, and holds back the discard of an offered slot until its commit could have returned.
     - ``order_window`` (random discards beside express commits, and the window's assertion that no slot is committed and discarded together); no directed test
     - holds in the design; exercised at random only
   * - A single flow at full rate, alternating outputs, the head committed by a round in the same cycle, credit for the head only, the output queue at EXP_DEPTH, an output going down, a generation change between the two cycles, two lanes chaining, VL weights and HIGH_LIMIT during a chain: no double commit, no passing, no grant beyond credit, replay room or queue room.
     - none
     - none
     - ``sw_alloc``, ``sw_alloc_flow``, ``order_window``
     - holds

Cases of the second review, of the reworked text. Cases that hold are
gathered in the last row.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 20 12

   * - Case
     - Severity
     - Fix taken
     - Covering test or run
     - Status
   * - A high-table flow chains to an output where low-table packets arrive in rounds almost every cycle. Express commits are not requests, so the low table is let through on every match and each match ends the chain, or, if the matches are held back, they still block it.
     - high
     - The VL arbiter counts the class of every commit as requested at its output, and a round match blocks express requests only while the arbiter state lets its class commit. An express request that follows an older decision at an output is refused only when another input chains there, not after any commit there.
     - ``sw_alloc_flow``, phase "flow under the high limit": one low-table packet per turn, at most 64 credits of high table plus the rounds in flight between them, and most of the flow chained.
     - fixed, built; passes
   * - A packet of another flow at the head of a lane, with no candidate on the flow's output, stops the express requests of the flow behind it, which then runs at one packet per round trip until the head leaves.
     - medium
     - The first request is the oldest eligible packet of the lane with a candidate on the output, and the second the next such packet, its order rule checked as if the first were gone.
     - ``order_window``: every express request is compared with the testbench's choice; no directed test with a foreign head
     - fixed, built; passes
   * - A round match for another lane of a chaining input costs the chain two cycles, not one as the text said, because the window then presents the express requests of the other lane.
     - medium
     - The text states the two lost cycles. Keeping the requests of the earlier lane offered was not taken.
     - ``sw_alloc_flow``, phase "flow with other lanes" (the flow is not measured against a rate there)
     - open: rate cost stated, not removed
   * - The chain's own later packets of an adaptive flow enter rounds, come back stale and hold the input's one place in the rounds.
     - low
     - For two cycles after each commit of a lane, its packets for the same output and VL are held out of rounds.
     - ``order_window`` and ``sw_alloc``: the testbenches expect no such request
     - fixed, built; passes
   * - How the commit stage chooses between express requests of two inputs for one output is not stated.
     - low
     - Stated: the input chaining on its commit of the previous cycle wins, and the other input returns through rounds.
     - ``sw_alloc`` (the assertion that an output is booked once a cycle)
     - fixed, built; ``sw_alloc_flow`` passes, ``sw_alloc`` not run on this build
   * - On a tie in credit level an adaptive chain keeps the followed output, where the specification sends ties to a rotating pointer.
     - low
     - Taken with the third review's case below.
     - see below
     - see below
   * - One flow at full rate, alternating outputs, a packet behind the head of the same block or adaptive, a round commit of the offered packet, credit for the first only, the output queue at EXP_DEPTH, input reset and output down in a chain, a generation change between the two cycles, two lanes chaining, the room of a round match beside a chain, a PCS stall and a receive gap in a chain, and replay room under a chain. No slot is committed twice, which the reviewer also checked with 20,000 random runs of the follow rule.
     - none
     - none
     - ``sw_alloc``, ``sw_alloc_flow``, ``order_window``
     - holds. Not worked by the reviewer: the rate of alternating outputs, the tail verdict during a receive gap, and whether the 511-packet limit is part of the charged replay room.


Cases of the third review, of the text with the second review's fixes:

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 20 12

   * - Case
     - Severity
     - Fix taken
     - Covering test or run
     - Status
   * - When another lane of the input commits, a chaining lane loses its express requests for a cycle, and its next packet is offered to a round, whose match comes back stale and holds the input's round place for seven cycles.
     - medium
     - The hold out of rounds follows each lane's own latest commit for two cycles, whatever lane made the input's latest commit.
     - ``order_window`` (the testbench expects the hold per lane); ``sw_alloc_flow``, phase "flow with other lanes"
     - fixed, built; passes
   * - An adaptive chain keeps the followed output on a tie in credit level, and the rotating pointer of the specification is never consulted.
     - medium
     - On a tie the express request is taken only when the followed output is the tied candidate nearest the input's output pointer, the pointer that breaks ties in the rounds. The pointer moves on round accepts only, so a chain keeps the output that a round would choose in that cycle.
     - ``sw_alloc_flow``, phase "adaptive flow" (credit margin and both candidates used); no test aims at ties
     - fixed, built; passes
   * - A packet ahead of the flow with a candidate on the flow's output that cannot be taken, such as one whose SL maps to another VL there, or an adaptive one with more credit elsewhere, becomes the first request, is refused, and ends the chain.
     - low
     - The first and second requests are chosen among packets whose candidate on the output has the followed VL. The credit level check is not made in the window, so the adaptive case stays.
     - ``order_window`` (the testbench's express choice matches on VL)
     - VL part fixed, built; adaptive part open
   * - The VL arbiter's four-cycle request history misses a VL whose only request is in a seven-cycle round, so a chain starts a new pass while another VL waits with weight left, and a refused input's VL still makes the chain wait.
     - medium
     - None taken. The cause is the history that the VL arbitration known issue names, and counting every class held by a window was not designed.
     - ``vl_arb`` (known failure)
     - open
   * - A round match for another input that blocks the chain's first express cycle ends the chain, where the text said it resumes.
     - low
     - The text now says so. Following the decision three cycles back was not taken.
     - none
     - open: rate cost stated, not removed
   * - The specification's Order section says both that a deterministic packet never passes an older packet of either class and that adaptive packets may be passed by any packet. The design follows the first sentence.
     - low
     - None in the design. The specification's owner must say which sentence wins.
     - none
     - open
   * - A round match beside a chain, HIGH_LIMIT during a chain, two inputs at one output, a foreign head with another block, a lifetime expiry in the cycle of the second commit, input reset and output fall in a chain, holds out of rounds ending when the chain stops, and waiting without bound.
     - none
     - none
     - ``sw_alloc``, ``sw_alloc_flow``, ``order_window``
     - holds


Review of the stranded-packet groups
------------------------------------

The input buffer's groups were written up (Iwate-SW architecture, Stranded
packets) after the folding of candidate sets past the eighth shared group had
been built, and then reviewed from the specification and that text alone by a
reviewer who had no part in it. The text does not say when a packet leaves its
group's count, so several cases below are open questions about the text that
have not yet been checked against the RTL or tested. ``H`` is ``HOQ_LIMIT``
ticks in cycles.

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
     - ``strand_four``, ``recovery`` (counts reconciled with the scoreboard; neither aims at the retire cycle)
     - open, not checked against the RTL; the tests' reconciliations pass
   * - Output 5 drains and its group retires while 200 counted packets wait behind a blocked head. Output 5 comes up, falls and drains again before they reach the head. The second retire flips the epoch back, so the 200 look live again and are counted again or sent.
     - high
     - Retire once per drain episode, keep a count of counted packets still queued per epoch value, and never flip an epoch or reuse a group while packets of the other value remain.
     - none (``link_flap`` drops one port repeatedly, without a blocked head)
     - open, not checked against the RTL, no test
   * - Packets of the set {1, 2} in a group widened to {1, 2, 3} are counted by the window as they reach it while 3 is up. When 3 drains later, the group retires with a count that still holds them.
     - medium
     - Let the window's stranded discard take the packet off its group's count.
     - none
     - open
   * - A packet for output 5 alone is queued after its group has retired in this drain, and only the window counts it, after the limit if its lane head is blocked.
     - medium
     - Count a packet queued with all its candidates drained at once and queue it as removed.
     - none
     - open
   * - The allocator may still commit to output 5 up to 4 cycles after its link falls, so a packet can be committed in the cycle its group retires, and counted both as stranded and as DISC_FLUSH.
     - medium
     - Take a packet off its group at commit and report the retire net of that cycle's commits, or retire only after the drain state has held for 4 cycles.
     - none
     - open
   * - A long packet for output 5 is still arriving when its group retires, then fails its CRC and is also counted as DISC_BAD_PKT, and with retry the packet behind it as DISC_SEQ.
     - medium
     - Count nothing at the verdict drop of a packet whose group has retired.
     - none
     - open
   * - PORT_RESET of an input that holds counted packets not yet removed counts them again as DISC_RESET. A fatal ECC stop leaves the same question open.
     - medium
     - Leave counted packets out of the DISC_RESET count, clear the groups with the port reset, and allow no retire in reset or after a stop.
     - ``port_reset_input`` (does not drop a port during the reset)
     - open
   * - A shared group keeps a widened mask while it is not empty, so packets of an exact set can miss the limit after the ninth set has left.
     - low
     - Say when a shared group becomes free and its mask clears, and phrase the known issue for covering and widened groups.
     - none
     - open
   * - All 32 outputs fall together, and every input retires up to 40 groups in one cycle.
     - low
     - Give the cycles from the drain state to the counters against the 64-cycle margin.
     - ``recovery`` drops one port
     - open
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
