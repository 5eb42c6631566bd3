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
     - retry tests (retry not built yet)
     - open: retry not built
   * - One request per input matches only about 66% of output slots under uniform 256-byte traffic.
     - high
     - Every input requests the available candidates of all its lane heads. Two iterations, pointers move on first-iteration accepts.
     - ``throughput``
     - open: not measured
   * - One allocator iteration does not fit a 2,222 ps cycle.
     - high
     - Each iteration takes up to two stages, six cycles from request to commit. Credit checks use registered counts and the commit re-checks.
     - synthesis and timing of the allocator at the slow corner
     - open: not timed on this release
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
     - recovery test (failover not built yet)
     - open: recovery test not written
   * - A reset of one end restarts its LSNs while the partner continues, and the link hangs.
     - high
     - A link init handshake on link-up, on reset and on an init beat from a partner believed active.
     - link protocol model (``make model``); ``reset_traffic``
     - ``make model`` passes; ``reset_traffic`` is a known failing test
   * - Management delivery over a private bus collides with a data packet committed for the same read port.
     - high
     - The local management port is an allocator output and a crossbar column of its own.
     - management queue test (not written yet)
     - open: test not written
   * - The shared pool is promised to every VL at once, and credited packets find no cell.
     - high
     - Shared cells leave the pool when they are promised upstream.
     - ``vl_burst``; the buffer's own test
     - ``vl_burst`` and the buffer's test pass
   * - VL arbiter state a round old lets a weight-1 entry take two single-beat packets per turn.
     - medium
     - The arbiter state is updated at commit and the commit keeps an entry within its weight.
     - output arbitration test (not written yet)
     - open: test not written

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
     - receive link test; link protocol model
     - receive link test and ``make model`` pass; retry not built
   * - A stale match from an earlier round sends a refilled slot's new packet to the old packet's output.
     - high
     - Slot generation numbers, checked at commit.
     - allocator test; ``single_beat``
     - allocator test and ``single_beat`` pass
   * - One flow of short packets reaches a fraction of line rate because its next packet waits for the previous start.
     - high
     - Slots are freed at commit, and after a commit the window offers an express request for the lane's next packet to the same output, committed one a cycle.
     - single-flow line-rate test (not written yet)
     - open: express commits built, line-rate test not written
   * - Small packets keep a large packet's credit below its size until it is discarded at the HOQ limit.
     - high
     - A request refused for credit for long enough reserves its output and VL until credit covers it.
     - allocator test
     - allocator test (its starvation phase) passes
   * - A reset input port leaves its committed packets at the head of other outputs' queues.
     - high
     - An input reset cancels its matches, removes its unstarted commits from both queues and refunds their credit.
     - allocator test; per-port reset test (not written yet)
     - allocator test passes; top-level per-port reset test not written
   * - Adaptive packets whose candidates all go down together are discarded one at a time and miss HOQ plus 64 cycles.
     - high
     - The input buffer keeps a count per candidate-output group of its queued packets and reports a whole group as stranded in one step when every output of the group is drained. More than eight distinct groups fall back to one discard a cycle.
     - recovery test (not written yet)
     - buffer test passes; recovery test not written
