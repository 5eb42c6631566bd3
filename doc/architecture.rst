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
6. A commit names the window slot and the output. The packet waits in the
   commit queues of its input and output until it heads both, then the read
   engine streams its cells through the crossbar, one a cycle, behind the
   writer.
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
and the replay is stored in the spare cells. A packet that the buffer refused
at admission has no spare cells. Its credit is owed instead, and the next
grants of its VL pay it off before they raise the limit. A link restart clears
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

Starts are elastic. A packet starts when it heads the commit queue of its input
and of its output and both have issued the last beat of their previous packet.
A stall, a wait for an unwritten cell or a wait for a tail verdict delays the
packets behind it instead of colliding with them.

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
Buffer read and ECC                        4
Crossbar                                   3
Staging                                    1
TX rewrite, CRC and output register        4
Total                                      30
========================================== ======

The requirement is 40 cycles from first beat in to first beat out for an
uncontended packet.
