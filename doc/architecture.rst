Iwate-SW architecture
=====================

Iwate-SW is an input-buffered, cut-through switch with a central allocator.
Every port owns its receive link layer, lookup, forwarding-table copy, input
buffer, ordering window and transmit link layer. A packet is written into the
input buffer as it arrives and looked up from its first beat. Its descriptor
joins a lane queue, enters the ordering window, bids in the central allocator,
and is read out through a pipelined crossbar into the transmit link layer of
the output it was granted. Nothing waits for a packet's tail unless the packet
must be stopped.

The ports and registers are specified in ``doc/interface.rst``. This document
describes how the block is built.

Units
-----

=================== ========== ===================================================
Module              Instances  Job
=================== ========== ===================================================
``iw_rx_link``      per port   Deframing, CRC check, length, runt and framing
                               checks, control-beat parsing, blocks received,
                               the tail verdict.
``iw_lookup``       per port   DLID range check, table read, deterministic or
                               adaptive decision, SL-to-VL mapping per candidate,
                               candidate removal, discard reason.
``iw_fwd_table``    per port   16,384 entries in four interleaved one-read,
                               one-write banks with SECDED.
``iw_ibuf``         per port   1,024 cells of one beat in two one-port banks, lane
                               queues, free lists, credit, the read engine.
``iw_order_window`` per port   The four oldest packets of each lane, the order
                               rule, requests, express requests, window discards.
``iw_sw_alloc``     one        Separable allocator with two iterations, commit
                               stage, commit queues and elastic starts.
``iw_vl_arb``       per output Weighted high and low tables with the high limit.
``iw_xbar``         one        Pipelined crossbar with one staging FIFO per column.
``iw_tx_link``      per port   Header rewrite, CRC regeneration and stomp, credit
                               counters, control beats, link init handshake.
``iw_err_mon``      one        Time base, drain state, discard and error counters,
                               error logs, interrupts.
``iw_regs``         one        APB decode, configuration, table access, lane
                               counters, management queues.
``iw_port``         per port   Groups the per-port units.
``iw_switch``       top        Instantiates the ports and the central units.
=================== ========== ===================================================

Shared blocks are ``iw_pkg`` (types and constants), ``iw_crc32`` (one beat a
cycle, any last-beat length), ``iw_secded_enc`` and ``iw_secded_dec``, the RAM
wrappers ``iw_ram_1rw`` and ``iw_ram_1r1w``, ``iw_fifo`` and ``iw_rr_arb``.

Data path
---------

1. ``iw_rx_link`` registers each beat and passes it to ``iw_ibuf``, and the
   header to ``iw_lookup`` in the same cycle. Its tail verdict (good, bad or
   stomped) follows the last beat by exactly ``VRD_LAT`` cycles.
2. ``iw_ibuf`` writes each beat into a free cell and links the packet's cells.
   The first cell names the packet.
3. ``iw_lookup`` reads one table row, which returns the whole aligned block of
   four entries, and returns ``LKP_LAT`` cycles after the header up to four
   candidates (output and mapped VL), the order class, the destination block and
   a discard reason.
4. The buffer pairs the lookup result with the packet's first cell and queues
   the descriptor on its lane.
5. The window takes descriptors in arrival order and offers one request per
   lane to the allocator every cycle.
6. A commit names the window slot and the output and queues the packet at
   both. The packet starts when it heads its input's queue, and the read
   engine reads its cells ahead, one a cycle, behind the writer. Its beats
   enter the crossbar once its input owns the output's column.
7. ``iw_tx_link`` rewrites VL and LSN, recomputes the CRC, stomps it if the
   sideband says the packet is bad, and drives the PCS.

Input buffer credit
-------------------

The buffer promises credit per data VL from its reserved cells and from the
shared pool, one cell for every 64-byte credit, and advertises blocks received
plus the credit promised and not yet seen used. A stored packet occupies one
cell per two credits, so the rest of its promise comes back as spare cells.
Without retry they are promised again at once. With retry they stay set aside
until the packet's verdict.

With retry the receive link takes a packet that it drops at the verdict (bad,
or out of sequence) back out of blocks received. In the same cycle the buffer
promises that packet's credit again, so the advertised limit never moves back,
and the replay is stored in the spare cells. A packet that the buffer refuses
at admission is left out of blocks received, so it uses no credit and gives
none back, and the sender replays it. Counting it would raise the limit by
blocks that no cell backs. A link restart clears
blocks received, and a drop at the verdict of a packet caught in the restart
promises nothing.

Note that until a dropped packet's own cells are freed, the credit promised on
its VL can exceed the cells that are free by those cells. A sender that fills
that window with one-cell packets can then find the buffer full, and the packet
is dropped as ``DISC_NO_CREDIT``. No such drop was seen in
``make unit-ibuf_retry``, which replays every bad packet.

Allocation
----------

Each cycle every window presents, per lane, the oldest eligible packet that is
not already in flight in an earlier round and has an available candidate. A
deterministic packet is eligible only when no older packet of its lane in the
window has the same destination block. Requests go through two separable
iterations of request, grant and accept, each in up to two pipeline stages,
and the commit decision is registered before it reaches the windows, so a
round takes ``ROUND_LAT`` (7) cycles. A new round starts every cycle.

One commit stage serves the whole switch and re-checks each match against
exact state: the slot still holds the same packet (its generation number is
unchanged and it is not committed), the commit queues have room, and credit and
replay room cover the packet. A commit charges credit and replay room, frees
the window slot and appends the packet to both commit queues. The slot
generation number removes the stale matches that overlapping rounds produce.

Short packets of one flow would leave only one per round if every packet went
through a full round. After a commit, the window therefore presents an express
request for the next packet of the same lane to the same output. The commit
stage takes it when no round match uses that input or output in the cycle.
Because the commit is registered and the window answers it in the next cycle,
one flow commits a packet every other cycle, which is line rate for packets of
two beats and more. A flow of single-beat packets reaches half the beat rate.

Stranded packets
----------------

Each input buffer counts its queued packets in groups by their candidate
outputs, so that it can count a whole group as stranded in one step. Groups 0
to ``NUM_PORTS``-1 hold the packets whose candidates name one output. Eight
shared groups hold packets with more than one candidate output, each under a
mask of outputs. A packet joins the shared group whose mask equals its set, or
else a free group, which takes its set as the mask. With every shared group in
use, it joins the first group whose mask covers its set, and failing that the
last shared group, whose mask is widened by the packet's set. Packets with the
local port as a candidate join no group.

A group retires when every output of its mask is in the drain state. Its
count is then reported as stranded in one step, its epoch flips, and its
queued packets are removed as they reach the head of their lane. A packet
queued in the cycle of the retire takes the new epoch. Because a packet's set
always lies inside its group's mask, no packet is counted before all its
candidates drain. A packet in a covering or widened group can be counted
later than that: for example, packets of the set {1, 2} in a group widened to
{1, 2, 3} are not retired while output 3 is up. They are discarded as
DISC_STRANDED by the window when they reach it, one a cycle, so they meet the
limit of ``HOQ_LIMIT`` ticks plus 64 cycles only if they reach the head of
their lane in time. This needs more than eight distinct sets of two or more
outputs among the queued packets of one input, with only part of a widened
mask drained, and it is a known issue.

The buffer registers the drain state before the groups, and the group and its
epoch are chosen as one-hot vectors, so that the lookup result reaches the
counts and the lane queue tags without an encoder.

Commit queues
-------------

Every input has a commit queue for packets that are committed and not yet
started, and every output, the local port included, one for packets that are
committed and not yet fully issued into the crossbar. A commit appends the
packet to both. The commit stage takes at most one packet per input and one
per output in a cycle, so each queue is in commit order and any two queues
agree on the order of the packets they share. This keeps the start path free
of deadlock, because the oldest unfinished packet of the whole switch heads
the queues of its input and of its output and can always go.

An input entry leaves its queue when the packet starts. An output entry stays
until the last beat of its packet has been issued, so the oldest entry of an
output queue always names the packet that owns the column.

Starts
------

An input starts its packets in commit order without waiting for their
outputs. Its read engine may hold up to ``RD_STARTS`` packets that have
started and not issued their last beat. The allocator starts the oldest entry
of the input queue whenever the engine holds fewer, counting a packet whose
last beat issues in the same cycle as gone. The start is registered and goes to
the buffer, whose walker and read engine read the packet's cells, correct them
and queue the beats in the engine's output FIFO, one a cycle, as far ahead as
that FIFO has room. An input therefore sends packets to different outputs back
to back, because the first beat of the next packet is already in its FIFO when
the last beat of the previous one leaves.

The start of a packet whose output is being flushed is held back, and the
input starts its next entry instead while the drop is pending (see below).

It takes five cycles from a start to the first beat in the engine's FIFO
(register, link read, cell read, correction, FIFO). ``RD_STARTS`` is 6, so a
flow of single-beat packets keeps one packet a cycle in the read engine: the
start freed by one packet's last beat reaches the FIFO before the five started
ahead of it have gone. The engine's FIFO holds four beats, and a cell read
reserves its place when it is issued. A read reaches the FIFO two cycles later,
so the FIFO sustains one beat a cycle and holds the next packet's first beat
while the previous packet is still issuing.

The head beat of an engine's FIFO always belongs to the engine's oldest
unfinished packet. If that packet goes to output ``o``, it is also the oldest
entry of its input in the queue of ``o``, because the two queues agree on
commit order.

Column turns
------------

Each crossbar column carries one packet at a time. The column belongs to the
input named by the oldest entry of its output queue. The allocator registers
this owner for every column as a one-hot vector over the inputs, and a read
engine issues a beat to a column only while it owns the column and the column
has room. When the owner issues the last beat of its packet, the entry leaves
the output queue and the owner register takes the source of the next entry at
the same clock edge. That input issues its first beat in the next cycle if the
beat is already in its FIFO. A column thus passes from one input to the next in
commit order with no cycle lost and no round through the allocator.

The owner changes only on a last beat, so a stall inside a packet cannot
collide with the next packet. Column room is a count of the beats in the
crossbar pipeline and in the 8-beat staging FIFO, so a PCS that is not ready
stops the column before any beat can find the FIFO full, and a column runs at
one beat a cycle while the PCS takes them. A cell not yet written by the
receive side, or a last beat waiting for its tail verdict, holds the read
engine. A packet cut short on its link is closed by the receive link with a
last beat and a bad verdict, so it ends with a stomped CRC and releases the
column. In each case the column stays with its owner, and the next input keeps
its beats until the last one has gone. The management column never holds its
owner: the management receive queue pops every beat and drops a packet it has
no room for, counting it as DISC_LOCAL_FULL. These cases must hold:

* Two 2-beat packets to one output, the first from input A and the second from
  input B, leave the output in four consecutive cycles when B's packet started
  at least five cycles before A's last beat.
* An input that owns two columns sends single-beat packets to them
  alternately in consecutive cycles.
* A column is fed by one input from the first beat of a packet to its last.

Downed outputs and input resets
-------------------------------

While an output is down, and until its queue is empty, the allocator flushes
it and commits nothing new to it, so every entry of a flushing output is from
before the fall. Entries that no input has started are dropped, the oldest
first, and each input takes one drop a cycle. The buffer frees a dropped
packet's cells once its tail verdict is in, so a packet still being received
is not freed under the writer. Packets already started still pass through
the column in turn, because they may wait behind other packets of their input
for any time. The crossbar takes the flush state of the column in the cycle a
start beat is issued and carries it with the beat, and the column discards a
whole packet whose start beat was issued while the column was flushed, however
long the link has been back up. The crossbar reports each discarded packet to
its input, where it is counted as DISC_FLUSH with the drops. Only a packet
whose first beat went out before the fall reaches the transmit link, which
aborts it as a packet in flight.

When an input is reset, its queue is cleared and its entries in the output
queues are marked cancelled. The read engine, whose close path runs under the
port reset, closes every packet it has started: the packet whose first beat
has gone out ends with a short stomped beat, and each other started packet
reports done without a beat, one a cycle and in start order. The transmit
link of a port in reset discards what its staging FIFO holds, so a column
toward a reset port keeps draining, and it leaves DOWN only once that FIFO is
empty, so that no packet committed before the reset is sent after it. The allocator keeps the output and queue
slot of every started packet in start order. A done with a beat removes the
entry and passes the column on. A done without a beat returns the entry to the
cancelled ones that never started. A cancelled entry that never started is
removed, one per output a cycle, and its credit and replay room are refunded
to its output. A start registered in the cycle before the reset is ignored by
the buffer, so the allocator counts a start as taken only in the cycle the
buffer receives it without a reset. The closes take one cycle per started
packet, so ``PORT_RESET`` must be held for at least ``RD_STARTS`` + 2 cycles.

Sizing
------

The throughput test prints where every output and input spends its cycles.
Before starts were decoupled from the outputs, each 2-beat packet took eight
output cycles at 8 ports: two sending, two inside the packet while the
transmit link waited for the CRC of the last beat, and four with the next
packet started but its first beat not yet out. The read engines were busy
three quarters of the time and issued a beat in one third of it. Starting
packets ahead of their turn and passing the column on the last beat removes
the four cycles between packets. The two cycles inside each packet must be
removed in the transmit link, by holding every beat until the CRC of its
packet can be ready when the last beat reaches the head.

Queues in commit order make a packet wait for the slower of its input and its
output, and a long queue lets these waits add up along chains of packets. The
start path queue model (``make model-start``) plays 2-beat packets to uniform
random outputs at 400 Gb/s on 32 ports through the allocator's rounds, the
commit queues, the starts and the column turns. It ignores credit and the
transmit link. Its minimum output, in beats a cycle, peaks with two or three
committed packets per input waiting to start, and ``IN_DEPTH`` is 2:

============ ==============
``IN_DEPTH`` Minimum output
============ ==============
1            0.25
2            0.54
3            0.55
4            0.46
6            0.36
8            0.36
============ ==============

An output queue holds the packets started toward it and those committed
during the allocator's round trip. A single flow of single-beat packets keeps
seven or eight of them, because the commit stage sees the queue fill a cycle
late, so express commits continue until nine entries are used and two more
are kept for round commits.

================ ====== ========================================================
Constant         Value  Sets
================ ====== ========================================================
``IN_DEPTH``     2      Packets committed at an input and not started.
``OUT_DEPTH``    12     Packets committed to an output and not fully issued.
``EXP_DEPTH``    9      Output queue fill at which express commits stop.
``RD_STARTS``    6      Packets started at an input and not fully issued.
================ ====== ========================================================

Output VL arbitration
---------------------

Each output's ``iw_vl_arb`` keeps, per table and VL, the weight left in the
current pass in 64-byte credits. It ranks the classes for the grant stages:
the management lane first, then the VLs whose weight outlasts the packets
already in flight, then the VLs that would start a new pass, each group in a
rotating order. The ranking works from registered state and only steers the
grants. The commit stage decides exactly, with the arbiter state that includes
the commit of the previous cycle at that output:

- A packet commits on a VL with weight left in the pass of its table, and is
  charged to that pass.
- A packet whose VL has no weight left commits only if its grant was ranked
  for the next pass, and it starts that pass. A new pass adds each VL's weight
  to what it has left, up to twice its weight, so a VL carries at most one
  pass over. The tag that a grant carries names the pass it was ranked for,
  so two matches ranked for the same new pass in overlapping rounds cannot
  both start one.
- A low-table packet commits only while no high-table VL has been requested in
  the last four cycles, or once the high table has sent ``HIGH_LIMIT`` times
  4 KB since the last low-table packet. Exactly one low-table packet then goes
  per turn.
- An express commit that would start a new pass waits while another VL of its
  table with weight left has been requested in the last four cycles, so an
  express flow cannot renew its own pass ahead of the other VLs.

A pass can start while another VL still has weight left, when no grant for
that VL reaches the commit stage in time. Holding the output idle for it
would cost throughput under uniform traffic, so the design lets the pass
start, and the weight the other VL had left carries over into the new pass.

Latency budget
--------------

========================================== ======
Step                                       Cycles
========================================== ======
RX register and header extract             2
Lookup                                     6
Descriptor to window and request           3
Allocation and commit                      7
Start, buffer read and ECC                 6
Crossbar                                   3
Staging                                    1
TX rewrite, CRC and output register        4
Total                                      32
========================================== ======

The requirement is 40 cycles from first beat in to first beat out for an
uncontended packet.
