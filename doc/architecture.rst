Iwate-SW architecture
=====================

Iwate-SW is an input-buffered, cut-through switch with a central allocator.
Every port owns its receive link layer, lookup, forwarding-table copy, input
buffer, ordering window and transmit link layer. A packet is written into the
input buffer as it arrives and looked up from its first beat. Its descriptor
joins a lane queue, enters the ordering window and bids in the central
allocator. A commit fixes the cycle of every beat of the packet, and the beats
cross a pipelined crossbar into a staging FIFO of the output, from which its
transmit link layer sends them. Nothing waits for a packet's tail except a
packet whose PCS left it too many idle cycles.

The ports and registers are specified in the Iwate-SW interface
specification. This document describes how the block is built.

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
``iw_ibuf``         per port   1,024 cells of one beat in eight one-port banks,
                               lane queues, free lists, credit, the idle count and
                               slow flag, the read engine.
``iw_order_window`` per port   The four oldest packets of each lane, the order
                               rule, normal and dependent requests, window
                               discards.
``iw_sw_alloc``     one        Booking counts, the two-cycle allocation loop,
                               commit checks, staging admission, starts,
                               refunds and credit starvation reservations.
``iw_vl_arb``       per output Weighted high and low tables with the high limit,
                               inside the allocator.
``iw_xbar``         one        Crossbar with one-hot column selects and a fixed
                               pipeline, one staging FIFO per column.
``iw_tx_link``      per port   Header rewrite, CRC regeneration and stomp, credit
                               counters, control beats, link init handshake,
                               discard of packets for a port that is down.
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
2. ``iw_ibuf`` writes each beat into a free cell of a bank that is not being
   read and links the packet's cells. The first cell names the packet.
3. ``iw_lookup`` reads one table row, which returns the whole aligned block of
   four entries, and returns ``LKP_LAT`` cycles after the header up to four
   candidates (output and mapped VL), the order class, the destination block and
   a discard reason.
4. The buffer pairs the lookup result with the packet's first cell and queues
   the descriptor on its lane.
5. The window takes descriptors in arrival order and presents up to one
   request per lane to the allocator every cycle, normal or dependent.
6. A commit names the window slot and the output and fixes the packet's start
   cycle. From its start the read engine reads one cell a cycle and puts each
   beat on the input's crossbar row in its booked cycle, with a one-hot select
   of the output's column.
7. The crossbar writes the beat into the output's staging FIFO a fixed number
   of cycles later.
8. ``iw_tx_link`` pops the FIFO, rewrites VL and LSN, recomputes the CRC,
   stomps it if the sideband says the packet is bad, and drives the PCS.

Input buffer
------------

Each port's buffer has 1,024 cells of one beat in eight one-port RAM banks of
128 cells (``NUM_BANKS`` and ``BANK_CELLS``), each bank with its own free list.
Every cycle the buffer must take one write and one read, and the read is never
refused or late, because the crossbar's schedule depends on it. A read uses
the bank that holds its cell. A write goes to a bank that is not being read in
that cycle, and it prefers the one with the most free cells.

A rule on the credit pool guarantees that the write finds a cell. The pool
holds the reserved and shared cells of every data VL, the management region
and, with retry, the verdict reserve (``VERDICT_CELLS``). The buffer keeps the
cells charged to the data VLs, the credit promised, the management region and
the verdict reserve at or below seven banks' worth (``POOL_CELLS``), where the
cells that the reserve has lent out count once, as cells held. The management
region and the verdict reserve count in full because they have no credit. An
arriving beat was charged when its packet was admitted, so at most
``POOL_CELLS`` - 1 cells are held when it is written, and the seven banks that
are not being read then have at least one free cell. The rule is global and
static. A VL held without credit downstream never takes another VL's reserved
cells, and no credit is withheld because of where cells happen to sit. A
dropped packet never waits for its lane (see Dropped packets), so a VL held
downstream keeps none of the verdict reserve for longer than the freer takes
to reach the dropped packet's cells. A
discarded packet's cells stay charged at least until they are back on a free
list. Assertions check the rule and that every write finds a free cell outside
the bank being read.

The write takes the bank with the most free cells as counted in the cycle
before, among the seven that are not being read, so that the choice comes from
registers. If that bank has just run out, the write takes the lowest other bank
with a free cell. The read engine and the freer each have their own copy of
the link RAM, written together, because the read engine uses its read port in
every cycle of a booked packet.

Credit
~~~~~~

The buffer promises credit per data VL from its reserved cells and from the
shared pool, one cell for every 64-byte credit, and advertises blocks received
plus the credit promised and not yet seen used. Every promised credit is
charged against a cell of the pool. An admission moves a packet's credit from
promised to blocks received in one step, because the receive link counts the
packet at its first beat and takes it back out if it drops the packet. A packet of C credits is charged C cells when it is
admitted. It occupies only ceil(C/2) of them, and the other floor(C/2) are its
spare cells. Without retry the spare cells and the cells that a truncated
packet never writes are charged off at once, and a packet's cells are charged
off as they return to a free list.

With retry a packet stays charged with all C cells until its verdict or until
it is dropped, whichever comes first. The spare cells and the cells it never
writes are set aside until then. Cells of the packet can return to a free list
before that, and they are then counted as early cells of the VL, which stay
charged, so that no grant can give them to another VL. Early cells come from
the read engine, which frees each cell of a cut-through packet as it reads it,
and from the freer, which frees the cells of a packet discarded at its lookup
or in the window (for example DISC_HOQ or DISC_STRANDED) as they are linked.
The head cell is always freed after the verdict, and so is the last cell of a
packet that the read engine reads. Only one
packet of a port has early cells at a time, because no cell of a packet
returns sooner than 8 cycles after its first beat, and every earlier packet's
verdict has come by then. The counters of each data VL are listed below.

=========== ==============================================================
Counter     Cells or credits
=========== ==============================================================
held        Cells of the VL's packets that are in the buffer or still to be
            written.
promised    Credit promised and not yet used.
spare       Cells set aside until the verdict: the spare cells and the cells
            never written of packets that are neither judged nor dropped.
early       Cells returned to a free list before their packet's verdict.
debt        Cells that the verdict reserve has lent to the VL's dropped
            packets.
short       Credit of dropped packets that is in the advertised limit but
            not yet promised, because the verdict reserve was lent out.
ahead       Credit promised at a rewind for packets whose own verdicts have
            not come. It is left out of the advertised limit.
=========== ==============================================================

A verdict that puts later packets out of sequence (a bad packet, or a refused
packet still in sequence) is a rewind. The receive link takes every packet
that it drops back out of blocks received at the packet's own verdict, and the
buffer then raises the limit by the packet's credit, so that the advertised
limit never moves back. The buffer promises the credit of every dropped packet
earlier, at the rewind, so that a replay finds its credit however early it
arrives. At a rewind the buffer drops the packet judged and every packet
written before the rewind whose verdict is still to come, together. A packet
whose first beat comes in the cycle of the rewind is out of sequence and is
not written. The credit promised at a rewind is also counted as ahead, because
blocks received still holds the packet until its own verdict. The advertised
limit is blocks received plus the promised and short credit, less the credit
ahead, so it does not move at the rewind. At the packet's own verdict blocks
received falls by its credit and ahead falls with it. A dropped
packet's credit is promised whole, and the cells it still holds or will still
write are taken over by the verdict reserve as a debt of its VL. The
promise is made from the packet's own charge. Its spare and early cells are
already free of data, and the reserve stands in for the rest. At its own
verdict a packet dropped at a rewind only raises the limit.

The table below gives the change of each counter with retry, for a stored
packet of C credits that has written w cells. The cells it holds or will
still write are h, which is w - e once its last beat has come and
ceil(C/2) - e before, and e is its early cells.

.. list-table::
   :header-rows: 1
   :widths: 30 12 11 14 9 12 12

   * - Event
     - held
     - promised
     - spare
     - early
     - debt
     - short
   * - Admission
     - + ceil(C/2)
     - - C
     - + floor(C/2)
     -
     -
     -
   * - Last beat, ceil(C/2) - w cells never written, packet not dropped
     - - (ceil(C/2) - w)
     -
     - + (ceil(C/2) - w)
     -
     -
     -
   * - Last beat, packet dropped
     - - (ceil(C/2) - w)
     -
     -
     -
     - as a return
     - as a return
   * - Cell returned before the verdict, packet not dropped
     - - 1
     -
     -
     - + 1
     -
     -
   * - Other cell returned
     - - 1
     - + 1 while short
     -
     -
     - - 1 while not short and debt
     - - 1 while short
   * - Grant of g cells
     -
     - + g
     -
     -
     -
     - - min(g, short)
   * - Good or stomped verdict
     -
     -
     - - (C - w)
     - - e
     -
     -
   * - Drop with the reserve free
     -
     - + C
     - - (C - w) or - floor(C/2)
     - - e
     - + h
     -
   * - Drop with x cells of the reserve missing
     -
     - + C - x
     - - (C - w) or - floor(C/2)
     - - e
     - + h - x
     - + x

The spare cells released at a drop are C - w after the last beat and
floor(C/2) before it. A drop never changes held plus promised plus spare plus
early minus debt, which is the VL's use as the grants see it, so the grants
and the VL's ``RESERVED`` and ``SHARED_MAX`` see the packet's charge move to
its promise and nothing else. Grants keep each VL's use within its
``RESERVED`` and ``SHARED_MAX`` and the shared pool as they do without retry.
A grant to a VL with short credit promises that credit first and raises the
limit only by the rest. The shared pool is ``POOL_CELLS`` less the management
region, the reserved cells and the verdict reserve. The pool rule above then
holds as long as the debts of all VLs together stay within ``VERDICT_CELLS``.

``VERDICT_CELLS`` (140) bounds the cells of dropped packets that are still in
the buffer, so a drop finds enough of the reserve free and promises its whole
credit at once. The bound has three parts.

* One rewind drops at most 68 cells in at most four packets: the packet
  judged, of at most 33 cells, and the packets whose first beats were written
  in the ``VRD_LAT`` - 1 cycles after its last beat and before the rewind. The
  last of these can still be arriving and writes up to 33 cells, so together
  33 + 2 + 33 = 68, of which at most 36 are written at the rewind. A rewind
  drops only packets written since the rewind before it, because every packet
  written before that was judged or dropped then, and packets that arrive
  after a rewind are out of sequence until the replay.
* A dropped packet's cells return without waiting for its lane (see Dropped
  packets). A committed one is read out at one cell a cycle. Every other one
  goes into the freer's urgent queue with the packets discarded at their
  lookups, and the freer frees one urgent cell a cycle, following the writer
  where a packet is still arriving. When urgent work comes, the freer first
  finishes the packet that it is walking and at most one more that it has
  already taken from the ordinary queue, each of at most ``MAX_PKT_BEATS``
  cells and one cycle more. It also stops for rests, and for a verdict still
  to come at a packet's last link, which can happen only when it has caught
  up with the writer, for at most ``VRD_LAT`` + 1 cycles.
* Cells are written at most one a cycle, so once the freer is on urgent work
  the urgent cells in the buffer grow only by what is written while it
  stops. A rest of a packet that is still arriving follows its writer, and
  no other packet, so no dropped cell, is written then. Starting from an
  empty urgent queue, the urgent cells are therefore at most the 36 written
  at the first rewind, the 68 written while the freer finishes two ordinary
  packets, and 5 written during a verdict wait.

The dropped cells in the buffer are thus at most 36 + 68 + 5 = 109, within the
140 kept. At a rewind the packet judged takes the reserve first, and the
other packets are dropped with it only if what is left covers all of their
cells. Otherwise each of them is dropped at its own verdict. If a drop still
finds too little of the reserve free, the pool rule comes first: the drop
promises what its charge and the free reserve back, and the rest of its credit
is in the limit with no cell behind it until cells of the VL return or grants
give the VL room (short credit). A packet sent within the limit could then be
refused, so assertions report as an error every drop that finds too little of
the reserve free and every rewind that leaves its other packets to their own
verdicts. The debt is paid by the next cells of the VL that return after their
packets are judged or dropped, which are the dropped packets' own cells. A
packet caught in a link restart takes the row of a good or stomped verdict
whatever its verdict, so it takes no debt.

A packet that the buffer refuses at admission is left out of blocks received,
so it uses no credit and gives none back, and the sender replays it. Counting
it would raise the limit by blocks that no cell backs. At a control beat with
RESYNC, blocks received on each VL is set to SENT plus the blocks of the
packets written after the beat that are still waiting for their verdicts,
because an admission has already moved their credit from promised to blocks
received. A link restart clears blocks received. A packet caught in the
restart releases its charge at its verdict as a good one does, and a packet
dropped at a rewind before the restart takes its promise back at its verdict,
because the limit will not include it. The restart also takes short credit
out of the limit and forgets it, so the limit sent after a restart is backed
by promised credit alone. Debts survive a restart, because the cells that they
stand for stay in the buffer. A port reset clears every counter.

The verdict reserve costs the default build 140 of the 896 cells, so the
default configuration (``RESERVED`` of 80 per VL and ``MGMT_CELLS`` of 16)
leaves a shared pool of 100 cells instead of 240. Early cells are kept only
until their packet's verdict. A packet's first read trails its first write by
``MAX_RX_IDLE`` + ``VRD_LAT`` + 1 cycles and its verdict follows its last beat
by ``VRD_LAT`` cycles, so a cut-through packet without idle cycles has early
cells only if it has more than 11 beats, and then at most ceil(C/2) - 11. The
freer can return cells of a shorter packet early, but only for a packet that
is discarded. Each early cell is held back for less than the packet's beats
plus ``MAX_RX_IDLE`` cycles. The 256-byte packets of the throughput target (2
beats) are never read before their verdicts, so they have no early cells. The
allocator, the starts and the lane queues do not change, and a VL still holds
at least its ``RESERVED`` cells (80, or 40 such packets), many more than the
four window slots of its lane need. Neither the reserve nor the early cells
therefore reach the start path or the throughput target, which is why the
start path model leaves out credit and the buffer's cells.

Dropped packets
~~~~~~~~~~~~~~~

A packet dropped at its verdict, or with retry at a rewind, never waits for
its lane. Its cells are lent by the verdict reserve until they return (see
Credit), and a queued packet behind a lane that does not drain would keep them
for as long as the lane is held. The rules below rest on the relation
``LKP_LAT`` >= ``VRD_LAT`` + 1 (6 and 4), which a static assertion checks.

#. A descriptor is queued ``LKP_LAT`` + 1 cycles after its packet's first
   beat. The packets that a rewind drops besides the one judged have their
   first beats in the ``VRD_LAT`` - 1 cycles before the rewind, so none of them
   is queued yet. A packet that the lookup would queue and that is known to be
   dropped at its lookup result, by its verdict or by a rewind, is never
   queued. It goes to the freer as a packet discarded at its lookup does, and
   it joins no strand group. A verdict in the next cycle finds the descriptor
   being queued, and rule 2 removes it. A packet that the lookup discards is
   counted with the lookup's reason whatever its verdict, as before.
#. Every packet after the judged one in arrival order is at most
   ``VRD_LAT`` - 1 cycles old at the verdict, and its descriptor is queued no
   earlier than ``LKP_LAT`` + 2 cycles after the judged packet's last beat. A
   judged packet whose descriptor is in a lane queue is therefore the youngest
   packet of its lane until at least two cycles after the verdict, and it is
   the latest descriptor queued on any lane. The lane queues keep the latest
   push, with its lane, its group tag and the list's last entry from before
   it. A verdict that names its head removes it from the tail of its lane in
   the cycle after the verdict: from the list in RAM if the list is not empty,
   from a refill in flight, which then never lands, if the list's last entry
   was read in the cycle of the verdict, and otherwise from the front FIFO,
   whose last entry it is. The lane is not refilled in the cycle of a removal,
   wherever the descriptor is. The kept entry becomes the list's last one again if the
   count after the removal is at least one. The count alone says whether a
   list is empty, so a push into an empty list writes its first entry, and the
   link written towards the removed descriptor is never followed. A removed
   descriptor leaves its strand group as a pop in that cycle does, and one
   whose group has retired is not counted again. Assertions check that a
   removed descriptor is the tail of its lane, that a bad verdict never names
   a queued descriptor other than the latest push, and that no descriptor
   whose verdict is bad stays in a lane queue after the cycle of its removal.
#. A front FIFO entry marked bad is never valid towards the window, so the
   window never takes a packet after its bad verdict and the lane queue alone
   removes it. A descriptor that the window pops in the cycle of the verdict
   reaches a slot unmarked. The buffer registers the verdict towards the
   window, which takes it a cycle later and marks as bad the slot whose head
   it names. That slot is left out of the choice made in that cycle, so a
   packet that has not been shown by then is never committed. A bad slot is
   discarded as soon as it is neither shown nor waiting for its outcome,
   ahead of the slots with other discard reasons, and the bad slots have a
   rotation of their own. A slot shown in the cycle in which the window takes
   the verdict, or in the cycle before, can still commit ``RESOLVE_LAT``
   cycles after it was shown, and its packet is then read out with a stomped
   CRC, within ``START_LAT`` + ``MAX_PKT_BEATS`` cycles of its commit. The
   specification forwards a packet stomped only if it was committed before
   its verdict, so this is listed as a known issue.
#. The freer has two command queues of ``NUM_CELLS`` heads each, so neither
   can overflow, because a head is in at most one of them and at most once.
   The urgent queue takes every packet sent to the freer before its verdict
   or dropped at it: the packets of rules 1 and 2, the packets discarded at
   their lookups, and the window's discards of packets that are bad or whose
   verdicts are still to come, and the retired heads whose verdicts are still
   to come, each in a push slot left over by the others. The ordinary queue
   takes the window's other discards and the other retired heads. The freer takes the read engine's rests
   first, then the urgent queue and then the ordinary one, and it takes the
   next packet in the cycle in which the last link of the one before comes
   back, so a packet costs it no cycle beyond its cells. A rest is the unread
   end of a packet that the read engine ended early (an underrun, a cut at the
   booked length or a verdict still to come at the last beat). Ordinary heads
   wait while urgent ones come, which only delays the return of cells that
   stay charged to their VLs.
#. The buffer counts each packet of rules 1 and 2 once, by its own verdict:
   DISC_SEQ if it is a good or stomped packet out of sequence, and
   DISC_BAD_PKT if it is bad, or stomped or cut at its LEN in sequence. A
   packet of rule 2 is counted at its removal, which follows its own bad
   verdict. A packet of rule 1 is counted at its lookup result if its verdict
   has come by then, and otherwise at its verdict. A port reset that comes
   before that verdict counts it as DISC_SEQ, because it was dropped for
   sequence first. The window counts the packets that it discards, by the
   same rule. The window counts its discards in the cycles of its frees, and
   the buffer's counts wait for a cycle without a free, so that the two never
   raise one reason together.

The same rules hold without retry, where a dropped packet is a bad one and
they only return its cells sooner. The start path is unchanged, because a
dropped packet is never offered to the allocator, and the start path model,
whose packets are never dropped, applies as before.

Allocation
----------

The allocator is separable, with two iterations per round, and a new round
starts every cycle. The local management port is a 33rd output that needs no
credit. Each cycle every window presents one request per lane. An input
requests, for every lane it presents, each candidate whose output is
available and passes the prechecks. Where two lanes of one input request the
same output, the input's VL pointer decides which request the output sees.
Each output grants one input, and each input accepts one grant. Iteration 2
repeats this for the inputs and outputs left unmatched. Pointers move only on
grants accepted in iteration 1.

A deterministic packet is eligible only when no older packet of its lane in
the window has the same destination block. A committed packet counts as gone
for this rule, because it starts a fixed time after its commit and commits are
in order. An adaptive packet is always eligible.

Scheduled starts
~~~~~~~~~~~~~~~~

A commit fixes the cycle in which each beat of the packet crosses the
crossbar. The allocator registers the commit towards the window
(``o_commit``), the input buffer (``o_start``) and the output's transmit link
(``o_charge``) in the same cycle, and that cycle at the buffer is the start
cycle S. Beat k of the packet is on the input's crossbar row in cycle
S + ``START_LAT`` + k, on every input alike. Nothing waits after a commit. The
buffer never refuses or delays a start, and no column is handed from one
input to another.

The allocator books every input and every output, the management column
included, with a count of the cycles until it is free. A commit of a packet
of B beats sets the counts of its input and of its output to B, and each count
falls by one every cycle. B is the packet's booked beats, taken from its LEN.
A request is masked unless its input and its output are both free by the
cycle in which its packet would start. Because every start follows its commit
by the same delay, booking the commit books the crossbar. Two packets of one
column or of one input never overlap, and two starts of one input are never
closer than the first one's beats. An output that changes source loses no
cycle, and an input sends packets to different outputs back to back.

The allocation loop
~~~~~~~~~~~~~~~~~~~

A round runs iteration 1 in the cycle t in which the window presents its
requests, and iteration 2 and the commit decision in t + 1. The commit is
registered into t + 2 (``RESOLVE_LAT``). A round therefore reads booking state
that holds every commit up to the cycle before it started, and it is blind
only to the commit of the round just ahead. A packet matched in iteration 1 of
the round just ahead is kept out of the next round's requests, so no slot
generation commits twice.

The round does not wait for the commit of the round just ahead, but it uses
the half of it that is already known. Iteration 1 of the round just ahead ran
in the cycle before and its matches are registered. A match whose input and
output are free by its commit cycle in the booking counts will pass the
commit's booking check, so the next round treats that input and that output as
booked from that commit for the matched packet's beats. A match that would
fail its booking check masks nothing. Only the matches of iteration 2 of the
round just ahead, which runs in the same cycle, stay unseen. Without this
step, more than half of all matches with 2-beat packets fail at commit, and
the loop misses the throughput target (see Sizing).

This two-cycle loop, from the booking counts through the mask, the two
iterations and the commit back into the counts, is the critical timing path of
the design. It holds bare arbitration only. Each output's grant is one
rotating pick over the inputs that request it on the VL class that its
``iw_vl_arb`` chose in an earlier stage, or on any class if none of those
inputs requests it. Each input's accept is one rotating pick over its grants
within a priority tier set in an earlier stage: the lane its VL pointer
favours first, then the management lane, then each packet's candidates in order
of credit. The commit checks are computed for every request in parallel with the
arbitration, from registered state, and the match only selects them.

Everything else is prepared outside the loop. The window registers its
requests with their candidates, and iteration 1 reads that register directly,
with no allocator register in between. The VL classes, the tiers and the
credit, replay-room, staging-room, VL-weight and reservation prechecks come
from registered state. The candidates of each request are ranked by credit, from
registered credit, in parallel with the grant of iteration 1 and in time for
the accept. The window does not rank candidates.

Where two lanes of one input request the same output, the lane first at or
after the input's lane pointer is taken, over all nine lanes. The accept's
tiers are the lane the pointer favours, the management lane, the candidates
that rank first by credit, and then the rest, and candidates with equal credit
levels rank alike. The favoured lane goes ahead of the management lane because
a management lane that bids every cycle would otherwise keep the input's data
lanes out for good. The favoured lane is the first lane at or after the
pointer, as moved by iteration 1, among the lanes the window presented. The
output's class is the best-ranked class among the requests it saw after the
mask in the round before. The local port has no ``iw_vl_arb``, and its grant
takes any class.

The length of the loop sets the throughput, and it is the reason the loop
holds nothing but arbitration (see Sizing for the start path model).

Dependent requests
~~~~~~~~~~~~~~~~~~

A flow of short packets from one input to one output needs its next packet to
bid in the round that commits as the previous packet's booking ends. The
window hears of a commit only ``RESOLVE_LAT`` cycles after it presented the
packet, so it offers the packets behind a pending packet as dependent on it. A
packet is pending from the cycle it is presented until the window knows the
outcome of that presentation.

A predecessor counts as committed from the cycle its commit is registered
until the cycle after, whatever its slot holds by then, and after that for as
long as its slot holds it. The window refills a slot in the cycle its commit
arrives, and the requests that it presents in that cycle and the next can
still name the committed packet.

A normal request names a packet that is eligible under the order rule with
committed packets counted as gone. A dependent request names a packet N whose
older packets of the same destination block in its lane are all committed or
pending, and it names the youngest of them, its predecessor, by its slot
(``pred_slot``). The pending ones must form one chain that ends at the
predecessor, each depending on the one before it. An adaptive packet bids on
its own, so it can be the predecessor only when no uncommitted packet of the
block is older than it. An older packet of N's block that is not in the chain,
for example one held without credit, keeps N out, so a dependent request never
passes a packet of its own block.

Chains can be deeper than one. N2 can depend on N1 while N1 depends on a
pending packet H. The commit takes a dependent request only if its predecessor
committed in an earlier cycle, so each packet of a chain commits after the one
ahead of it, in lane order. If a predecessor does not commit, the requests that
depend on it fail as well, no new request chains on them, and their packets bid
again. Adaptive packets are always eligible and never need to be dependent.

A dependent request can commit only once its predecessor's booking of the
input ends, and the allocator masks it until then. It also masks a dependent
request whose predecessor is neither committed nor matched in iteration 1 of
the round just ahead, because such a request can only fail, and its grant would
keep another input from the output. The window therefore paces
it by its predecessor's length. It presents N no earlier than the predecessor's
latest presentation cycle plus the predecessor's beats, which is the first
round whose commit can start N right after the predecessor.

A chain one deep, which counts only the predecessor as gone, is not enough.
One flow of single-beat packets must present a new packet every cycle while
the two packets ahead of it are still pending, so the design allows chains of
any depth. With four slots per lane and the slot refilled in the cycle its
commit arrives, one flow of single-beat packets commits every cycle, and one
flow of 2-beat packets every other cycle.

A lane presents at most one request a cycle, so at most two of its packets are
pending at once, those presented in the current and in the previous cycle. The
window learns the outcome of a presentation from ``o_commit`` in the cycle
``RESOLVE_LAT`` after it, and a presentation without a commit in that cycle
has failed. A committed packet leaves its slot in that cycle, and the slot can
take the lane's next descriptor in the same cycle, so the pop towards the
buffer depends on the commit of that cycle. A slot is never discarded while
its packet is pending or its outcome is due, so a commit never meets a
discard. A packet with a discard reason (bad, stranded, past its lifetime or
past the head-of-queue limit) stops bidding from the cycle in which its reason
is registered. Its slot is then neither pending nor due within three cycles,
and it waits only for the window's discard arbiter, which takes one slot a
cycle in rotation over the 36 slots of the window, bad slots first (see
Dropped packets). Any other slot waits for at most 35 discards of its own
group besides the bad slots discarded meanwhile. A packet without credit that
its lane presents again and again is therefore still discarded at its limit.
Because the slot of a committed predecessor can hold a new packet
from the next cycle, the allocator must judge a dependent's predecessor by its
own record of the commit and not by the slot's live flag.

Because the outcome is known two cycles after a presentation, pacing lets a
dependent request follow a predecessor of one beat presented in the cycle
before, or one of at most two beats presented two cycles before. A packet
behind a longer predecessor waits for the predecessor's commit and then bids as
a normal request. The packets of an unbroken chain were presented in lane
order, so the predecessor is the pending packet of the block presented last.
When a predecessor fails, the window marks the dependent that was presented
after it as broken. A broken packet ends every chain until its own outcome is
due, even if the failed predecessor is presented again in the meantime.

In each cycle a lane chooses the packet that it presents in the next cycle,
among its packets that can bid. A packet can bid when it is live, neither
pending nor committed, has no discard reason, bad verdict or slow mark, has a
candidate whose output is available, and is eligible under the order rule as a
normal request or as a dependent within its pacing. A packet whose outcome is
due and that did not commit can bid in that cycle, so a packet presented in
cycle t can be presented again in t + 3. A refilled packet can bid from the
cycle after its refill.

The lane chooses by three keys, each applied among the packets that the keys
before it leave equal:

#. An urgent packet goes first, and urgent packets go in the order in which
   they became urgent, the older first where two became urgent together.
#. The packet whose outcome is due goes next. A packet whose presentation
   failed is therefore presented again at once, in every third round for as
   long as it fails.
#. The oldest packet goes last.

Each slot counts the cycles in which its packet could bid and another packet
of its lane was chosen. The count saturates at ``PASS_LIMIT`` (8). The packet
is urgent from the cycle after the one in which its count reached
``PASS_LIMIT`` until it is chosen. Choosing the slot, refilling it or
resetting its port clears its count, its urgency and its place in the order of
urgency, and a refill takes precedence over a pass in the same cycle. The keys decide only which of the packets that can bid goes
first, so the order rule, the chains and their pacing stay as above, and a
flow whose packets all commit keeps its rate. The urgent flags, the order of
urgency and the priority that the keys give among the slots are registered,
so the choice is one pick over a registered priority matrix and adds no logic
after the late availability and commit inputs. Orders that present the oldest
packet first, or that move a failed packet behind the others, carried less in
the 32-port throughput test (``make top-throughput.default``).

Urgency keeps packets that cannot commit from holding out the rest of their
lane. Credit is not part of an output's availability, so a packet without
credit can bid whenever it is not pending. Three one-beat packets of one flow
without credit are presented in three cycles in a row, the first as a normal
request and the others as dependents, and each can bid again when its outcome
is due, so without urgency the fourth slot would never be presented. With it,
the fourth slot is chosen in the ninth cycle in which it can bid and presented
in the next.

A packet that can bid is passed over at most ``PASS_LIMIT`` times before it
is urgent. The packet chosen in the cycle of its last such pass is then no
longer urgent, so at most ``SLOTS`` - 2 urgent packets go ahead of it. Each of
them is chosen at most once before it stops being urgent, and a packet that
becomes urgent later goes behind it. A packet that can bid is therefore passed
over in at most ``PASS_LIMIT`` + ``SLOTS`` - 2 (10) cycles in which it can
bid, counted from its refill or its last presentation, whether or not any
packet of the lane can commit. An assertion in the window's lane block
(``iw_order_lane``, one for each lane of ``iw_order_window``) checks this
bound.

The window registers the time base before its head-of-queue and lifetime
checks, so every stamp and age in the window lags ``i_time`` by one cycle.

Commit
~~~~~~

The commit is one stage for the whole switch, so commits have one global
order, and it takes at most one commit per input and per output in a cycle.
Each match is checked again against exact state, and a match that fails a
check is dropped, leaving its packet in the window to bid again:

* The input and the output are free for the start, and neither port is in
  reset.
* The window slot still holds the same packet (its generation number is
  unchanged) and is not committed, and a dependent request's predecessor
  committed in an earlier cycle.
* Credit on the mapped VL covers the packet, including a commit to the same
  output and VL in the cycle before. The management column needs none.
* The output's replay buffer has room for the packet's beats beyond everything
  already committed to it.
* The output's staging FIFO has room for the packet (see Staging).
* The VL arbiter entry has weight left for the packet (see Output VL
  arbitration).

A commit to output o charges o's credit and replay room in its own cycle
(``o_charge``), books the input and the output, sends the start to the input's
read engine, frees the window slot and updates the VL arbiter state. The
management column takes no credit and no replay room.

An output is unavailable while its link is down, its port is in reset or not
ACTIVE, it is replaying, or its staging FIFO lacks room. The allocator
registers this as ``o_out_avail``, with room meaning room for one beat. An
output also counts as unavailable while its booking count exceeds 4, because a
request presented then would reach the round while the booking still masks it.
The window then presents a packet for a booked output in the last cycle that
can start it right after the booking. The
round masks a request whose beats exceed its output's staging room. The round
takes that room from the cycle before, to keep the staging count out of the
loop, and the commit checks the exact room. An input is
unavailable while its port is in reset. An assertion in the allocator checks
that it stops committing to a port within 4 cycles of the port's
``i_link_up`` falling. The same bound of 4 cycles holds after
``i_out_ready`` falls.

Credit starvation
~~~~~~~~~~~~~~~~~

A request is masked unless the credit of its VL covers the whole packet, so
small packets from other inputs can take every credit that a congested partner
returns and hold a large packet back until it is discarded. The allocator
guards against this with one starvation tracker per input and one reservation
per output and VL, both in ``iw_alloc_starve``. They are registered and read
by the request stage like the credit precheck, and nothing is added to the
allocation loop. The behaviour seen at the ports, with its bounds, is given in
the Iwate-SW interface specification (Output arbitration, Credit starvation).

The request stage marks a lane short when its request is a normal request for a
data packet and no candidate's credit level covers the packet. A dependent
request is never marked short, because its packet cannot commit before the
older packets of its block, and a reservation held for it would mask them. The
short flags and the requests of the data lanes reach the guard late in the
cycle, so they are registered in ``iw_alloc_starve`` first, together with each
lane's first valid candidate. A lane whose slot the registered commit names in
that cycle is not registered as short. An input whose tracker is free takes the
first registered short lane at or after its track pointer, which then moves
past that lane, unless the registered commit of the current cycle names that
lane and slot. Tracking therefore starts one cycle after the request that was
short. The tracker keeps the lane, the packet's slot and generation, the output
and VL of the request's first valid candidate, and a count of cycles. It keeps
the packet until the packet commits or leaves its slot, even through cycles in
which credit covers it, because the small packets can take that credit before
the large packet wins a round.

Once the count reaches ``STARVE_CYCLES``, the tracker claims its output and VL.
Each output and VL without a reservation grants one claim a cycle, the first at
or after its claim pointer over the inputs, and the pointer moves past the
winner. A discard of the tracked packet, a reset of its input or output and a
fall of the output's link are seen late in the cycle, so they are left out of
the claim and cancel the winner's grant instead, and the pointer then stays
where it was. After a discard or an input reset the output's other claims wait
one cycle, because the winner's tracker lets go in that cycle. The tracker then
counts the cycles of its reservation. A registered mask per output and class is
handed to the request stage, and there every request at that output on that
class is masked except the tracked packet's own, which the request stage knows
by its lane, slot and generation. A masked request does not count as waiting at
the output's ``iw_vl_arb``, as a request short of credit does not, so the
reserved VL holds no pass open while its credit builds. The management lane and
the output's other VLs are not masked.

The claim is decided from registered trackers and reservations, and the request
stage sees the reservation in the next cycle, R. The rounds that started
before R can still commit other packets on the reserved VL, registered in R
and R + 1, so none is registered from R + 2 on. The reserved packet itself
needs nothing but credit. While it is the only packet of its lane that can
bid, its lane presents it again in the cycle after its outcome is due, every
third cycle. Beside other packets of its lane it is presented within the bound
of Dependent requests. It commits in the round after the credit level
covers it when its output grants its VL and its input accepts its lane, as for
any request.

A tracker lets go, and releases its reservation, in the cycle after any of the
following:

* The registered commit names its lane and slot, on whichever candidate.
* Its slot is no longer live or holds another generation, because the window
  discarded the packet (HOQ, lifetime, stranded) or the input was reset.
* Its input is in reset.
* The link of its output is down or the output is in reset. The reservations
  of that output are cleared in the same cycle.
* Its reservation has lasted ``RESERVE_CYCLES``. The claim pointer has already
  moved past its input, so every other input that waits for the same output
  and VL is served before it can reserve again, and it must first wait
  ``STARVE_CYCLES`` again.

The last rule bounds the time that one packet can close a VL. A packet that
its partner's credit can never cover, for example one larger than the
partner's reserved and shared cells of its VL, is reserved for
``RESERVE_CYCLES`` of every ``STARVE_CYCLES`` + ``RESERVE_CYCLES`` cycles at
the most, until it is discarded. It also bounds the tracking of a packet that
cannot leave, so that the track pointer reaches the input's other short
lanes. A tracker that waits for its claim is not limited, because each
reservation ahead of it ends within ``RESERVE_CYCLES`` and the claim pointer
serves it after at most ``NUM_PORTS`` - 1 of them.

A packet whose tracker let go restarts with a count of zero when it is next
tracked. An adaptive packet is tracked on the first valid candidate of its
request, which the window has limited to the candidates whose output is
available, and it can still commit on any other candidate that has credit,
which also ends the reservation. The reservation never forces a commit and
only masks requests, so the stop within 4 cycles of a link drop is unchanged.
Assertions in the allocator check that a tracker starts only on a normal
request, that each reservation has exactly one tracker holding it, that from
the third cycle of a reservation (R + 2) its output commits on the reserved VL
only the tracked packet, that a claim comes only from a tracker whose count
has reached ``STARVE_CYCLES``, and that a reservation is gone within 2 cycles
of its packet's commit, of its output's link falling and of its limit.

The start path model (see Sizing) runs the guard with credit, and the figures
below are those that ``make model-start`` prints. Each output's partner there
holds a window of credit per VL, takes a committed packet's blocks 13 cycles
after its commit, frees them as its drain allows, and returns freed blocks 20
cycles after it has more than 8 of them or 256 cycles have passed. With 256
blocks per VL freed at once, no request is ever short of credit in uniform
traffic and no reservation is made. In the congested cases, output 7's partner
frees 8 blocks of an 80-block window every 16 cycles, inputs 1 and 2 send
64-byte packets to output 7 on VL 0 at full rate, and packets arrive at cycle
800 on VL 0 for output 7. The figures are cycles from the first request short
of credit to the commit, seed 1, over 20,000 cycles. The model's target for
each large packet is ``STARVE_CYCLES`` plus 244 cycles for itself and for
every large packet served before it, which is the time the partner takes to
free its whole window (160 cycles) and return it (20 cycles), with 64 cycles
to spare. These runs have no VL weights, adaptive routing, discards or resets.
Their window uses the lane choice described in Dependent requests, which raises the
uniform case to the figures given in Sizing. Every packet of a lane in the
congested cases is for output 7, so a lane there never has more than one packet
that can bid, and the lane choice leaves those cases as they were.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Traffic at 32 ports
     - Model target
     - Guard
     - No guard
   * - 256-byte packets to uniform outputs on 8 VLs, 400 Gb/s offered, 256 blocks of credit per VL: least output, beats a cycle
     - at least 0.78 (requirement)
     - 0.841 to 0.847 (mean 0.854 to 0.855), no reservation made
     - 0.841 to 0.847 without credit
   * - One 4,160-byte packet from input 0, congested output: cycles to its commit
     - at most 500
     - 373
     - never
   * - 4,160-byte packets from inputs 0, 3 and 4, congested output: cycles to their commits
     - at most 500, 744 and 988
     - 373, 532, 676
     - never
   * - A 256-byte packet and a 4,160-byte packet behind it in one block from input 0, congested output: cycles from arrival to their commits
     - at most 500 for the large packet
     - 24, 407
     -
   * - One 4,160-byte packet from input 0, the partner's window 60 blocks: output 7, beats a cycle
     -
     - 0.222, the packet never commits, 24 reservations expire
     - 0.501, the packet never commits

Reads never wait
~~~~~~~~~~~~~~~~

The read engine reads one cell a cycle and puts every beat on its crossbar
row in its booked cycle. Nothing on the input side can delay it. Reads and
writes never meet on a bank, because the write always finds a free cell in a
bank that is not being read (see Input buffer).

The PCS may leave at most ``MAX_RX_IDLE`` idle cycles inside one packet,
counted from its first beat to its last. That is more than a 400 Gb/s PCS on
this 460.8 Gb/s interface needs for the largest packet. The lookup, the window
and the allocation put the first read of a packet at least 13 cycles behind
its first write, which is ``MAX_RX_IDLE`` plus ``VRD_LAT`` plus one. The
buffer holds each descriptor for one cycle before its lane queue takes it, so
that a start comes at least 12 cycles after the packet's first write, and an
assertion in the buffer checks this lead at every start. A packet
that keeps the rule is therefore read only where it has been written, and its
last beat is read after its tail verdict. Cut-through is always safe for such
a packet, and the uncontended latency holds for every length.

The buffer counts the idle cycles inside the packet it is writing. Once they
exceed ``MAX_RX_IDLE``, it marks the packet slow (``o_slow_valid`` with the
head cell in ``o_slow_head``) until the packet's tail verdict. The window
presents no request for a slow packet, so a slow packet that is not yet
committed waits for its tail and is then forwarded from the buffer.

The receive link holds each beat until the next one arrives, so the buffer
writes a packet's first beat only when its second beat is in. The idle
cycles between the two are therefore counted in the receive link, which
passes their count with the start beat (``o_wr_idle``, saturated at
``MAX_RX_IDLE`` plus one), and the buffer's count starts from it. The idle
cycles between later beats reach the buffer as cycles without a write, one
beat later. A packet with more than ``MAX_RX_IDLE`` idle cycles before its
second beat is marked slow at its first write, before its lookup is done.

The window compares the head cell of every slot with ``o_slow_head`` in the
cycle in which it chooses the request that it registers, so the mark holds back
every request registered from the cycle in which it first appears. A request
registered before the mark is not withdrawn. If it commits, the packet is read
like any committed packet whose writer falls behind, as described below. A
slow packet that is pending still counts as a link of its block's chain.

The writer of a committed packet can still fall behind its reader. If the cell
due in a booked cycle has not been written, or the packet's last beat is due
before its tail verdict, the read engine ends the packet in that cycle with a
short final beat and stomp set. The buffer keeps a flag per head for such a
packet and pulses ``o_underrun`` in the cycle after its tail verdict, which
is counted per input port as RD_UNDERRUN. It pulses only for a good verdict
that is not cut at LEN, because a packet truncated on its link always
underruns before the receive link closes it, and its bad verdict is already
counted as a receive error. A port reset clears the flags, so an underrun
whose verdict the reset cuts off is not counted. A packet that ends at its
head cell, by an underrun, a halt or a double-bit error in the head cell's
link, sends that cell whole (128 bytes, stomp set) in place of the short
beat, because every first beat must carry its header for the transmit link
to settle the packet's credit and replay room.

The read engine works on beat k of a start in S in five steps, one a cycle: it
reads the cell's link in S + k, reads the cell from its bank in S + k + 1,
picks the bank's word in S + k + 2, corrects it in S + k + 3 and registers the
row in S + k + 4. The link read in S + k decides the beat. The link of cell k
is written in the cycle after the buffer takes beat k + 1, or two cycles after
the packet's last beat, so beat k underruns unless beat k + 1 was taken by
S + k - 2 or the last beat by S + k - 3. The last beat also underruns unless
its verdict came by S + k. A packet that keeps ``MAX_RX_IDLE`` and starts at
least 12 cycles after its first write, as every start does, therefore never
underruns. A packet with exactly ``MAX_RX_IDLE`` idle cycles has no margin,
because its last beat is read in the cycle after its verdict. The short final
beat carries 4 bytes of zeros. The freer then takes the packet's cells from the one that underran,
and frees the head once the verdict is in.

The slow flag rises in the cycle after the packet's ninth idle cycle, or after
its first write when the count passed with the start beat is already past
``MAX_RX_IDLE``, and falls after the cycle of its verdict. A packet past its LEN is known to be cut once
its last link is written, so its final beat goes out with stomp set without
waiting for the verdict, and the freer frees its head after the verdict.

A packet is never read for more beats than were booked. The buffer writes no
more beats than LEN allows, so a packet longer than its header's length is
cut at that length with stomp set. A packet can also end before its booked
beats, when it was truncated on its link (the receive link closes it with a
last beat and a bad verdict), when its input is reset, or when it underran.
It then ends with a stomped CRC. The rest of its booking stays idle, and every
count kept by booking treats the missing beats as gone in their booked
cycles, so nothing leaks. The transmit link returns the replay room of the
beats that it did not send in the cycle after it sends the packet's last beat.
It takes the packet's LEN from the header of the first beat, so a packet that
ends at its first beat must still send that beat with its header, as the head
cell alone.
The credit charged at commit stays charged, because both ends count credit
from LEN.

The replay room shown to the allocator is a register, and it leaves out the
packet whose first beat leaves the staging FIFO in that cycle. That start
moves the packet's beats from pending to held, which leaves the room
unchanged, and a packet discarded at its start gives its room back one cycle
late. The staging head therefore does not reach the room register. The
transmit link also takes a refund a cycle after the allocator sends it, so
the refunded credit and replay room come back a cycle late.

A management packet that waits for its replay room is hidden from the room
shown to the allocator before it is charged. The hidden amount is two beats,
the largest management packet, whatever the packet's length, because the
length from the register block arrives too late for the room's sums. The
charge itself is the packet's length, taken from a register a cycle after the
request rises.

Crossbar and staging
--------------------

``iw_xbar`` has ``NUM_PORTS`` rows and ``NUM_PORTS`` + 1 columns of 1,024 data
bits plus sideband (start, end, byte count, mapped VL and stomp). Column
``NUM_PORTS`` feeds the management receive queue. Each read engine registers
its row with a one-hot column select, and each column is an AND-OR of the rows
that select it. The schedule lets at most one row select a column in a cycle,
and an assertion checks it. The crossbar is a fixed pipeline of ``XBAR_LAT``
cycles from the row to the staging FIFO write, and it never stalls.

The rows of each column are gathered in groups of eight in the first cycle
and the groups in the second. The third cycle computes the check bits, and
the beat is written into the staging FIFO in cycle n + ``XBAR_LAT`` for a beat
on its row in cycle n. A row whose valid is low is ignored whatever its select
holds, and a valid row must select exactly one column.

The stomp bit travels with the last beat. It is set when the tail verdict is
bad, when any beat of the packet had an uncorrectable ECC error, when the
packet underran, when it was cut at its LEN, or when it was cut short by a
reset of its input.

Staging
~~~~~~~

Each column has a staging FIFO of ``STAGE_DEPTH`` beats, a RAM behind
``iw_ram_1r1w`` with SECDED over data and sideband. The FIFO takes every beat
its column delivers. The transmit link pops it when the PCS is ready and no
control beat, management packet or replay is being sent. The management
receive queue pops its column's FIFO every cycle and drops a packet it has no
room for, counting it as DISC_LOCAL_FULL.

Each beat is stored as 16 words of 64 data bits and one word of the 21
sideband bits, each with its own SECDED check bits, in a RAM of 64 words of
1,179 bits. Data word w takes bits 72w to 72w + 71 of the RAM word (data
first, then the check bits), and the sideband word takes bits 1,152 to
1,178. The head of the FIFO is a queue of three beats in flops, which shows
its oldest beat on ``o_col_valid``, ``o_col_data`` and ``o_col_sb``. A beat
written while the RAM and its read are empty goes straight into this queue
when it has room, so a beat written into an empty FIFO in cycle w is at the
head in w + 1. Otherwise the beat goes into the RAM, and the queue is refilled
from the RAM whenever it and the read under way leave room, which keeps one
beat a cycle flowing with the pop asserted every cycle. The refill does not
look at the pop of its own cycle, so the pop reaches no RAM pin and no write
enable of the queue. Unless beats
ahead of it are dropped (see below), a beat reaches the head at most three
cycles after its write or after the pop of the beat ahead of it, whichever is
later. A pop while ``o_col_valid`` is low is
ignored.

The beats read from the RAM are checked and corrected on their way into the
queue. A beat with a single-bit error in any of its words pulses
``o_ecc_single`` of its column once, and a beat with an uncorrectable word
pulses ``o_ecc_double`` once instead, two cycles after the read. An
uncorrectable data word sets stomp on the last beat of its packet, which can be
the beat itself. An uncorrectable sideband word leaves the beat's framing
unknown, so the beat is shown as the last beat of the open packet, with stomp
set, a full byte count, and the VL and source of the packet's first beat. If
no packet is open, it is shown as a packet of one beat with its sideband as
read. The FIFO then drops every beat up to the next beat with start set,
because those beats belong to the packet that was closed. A beat that bypasses
the RAM is never stored and is not checked.

The FIFO's occupancy ``o_stage_occ`` is registered. In cycle t it counts the
beats that were on a row for the column in cycles up to t - ``XBAR_LAT``,
less the pops taken (``i_col_pop`` with ``o_col_valid``) and the beats
dropped in cycles up to t - 1. A beat on a row in cycle n is therefore counted
from n + ``XBAR_LAT``, and a pop in cycle n leaves the count from n + 1. A
dropped beat leaves the count in the same way, one cycle after it reaches the
head queue, which it never enters.

The allocator admits a packet of B beats to output o only if the FIFO's
registered occupancy, plus the beats booked to o and not yet written into its
FIFO, plus B is at most ``STAGE_DEPTH``. Booked beats leave this count in
their booked cycle whether or not a beat came, so a packet that ends early
leaks nothing. The allocator sees the pops a few cycles late, which only makes
it cautious, so no beat ever finds the FIFO full. Assertions check that no
staging FIFO overflows and that the admission count of an idle output returns
to zero.

Downed outputs
~~~~~~~~~~~~~~

When an output's link falls, the allocator stops committing to it within 4
cycles. Packets committed to it before then are read and cross the crossbar
on schedule. While its port is in the DOWN state (link down, port
in reset, or quiet time not yet passed), the transmit link pops and discards
every beat that its staging FIFO holds or receives, and it counts each
discarded packet as DISC_FLUSH at its own port. A packet that it was sending
when the link fell is aborted and counted in the same way.

The last beat committed before the stop reaches the FIFO at most 45 cycles
after the link falls (4 cycles to stop, then ``START_LAT``, 33 beats and
``XBAR_LAT``). A port stays DOWN for its quiet time after the link comes back
up or its reset ends, and the quiet time must be at least 48 cycles, so every
packet committed in one link session is discarded before the next session
begins. The transmit link takes a ``LINK_QUIET`` below 48 as 48. It also
counts the packets committed to it whose first beat has not yet reached its
staging head (charges, less refunds, less first beats taken), and DOWN lasts
until that count is zero.

A restart from ACTIVE does not pass through DOWN. The packets still due when
the port leaves ACTIVE belong to the session that ends, and their credit was
charged in it. The transmit link keeps their number, and it discards each of
them when its first beat reaches the staging head, also after the port is
ACTIVE again, counting it as DISC_FLUSH. A refund comes within a few cycles
of its commit, long before the handshake can make the port ACTIVE again, so
a refund in ACTIVE always belongs to the new session.

The restart also drops the beats that the transmit link issued before it and
still holds in its pipeline register, its beat FIFO and its PCS register. A
beat that the PCS register already offers stays until the PCS takes it,
because an offered beat must hold. At the restart the link records how many
beats the pipeline holds, and each of them is dropped at the PCS register as
it arrives there, one a cycle and without waiting for the PCS. The sender then
closes the packet it was issuing with one closing beat, pops the rest of that
packet from the staging FIFO and discards it. The closing beat, or the second
beat of a management packet, joins the count, because the sender issues it
before any control beat of INIT or CONFIRM. The dropped beats still pass
through the CRC, and the first control beat of the new session leaves the PCS
register behind them. A packet whose last beat is
dropped is counted there as DISC_FLUSH, unless it holds an LSN, which the
replay buffer's flush counts.

The credit that the transmit link shows is valid only while the port is
ACTIVE. The restart pulse that clears the counters is registered, which keeps
``i_link_up`` off their paths. A partner's INIT that restarts an ACTIVE port
zeroes the shown credit from the beat itself, so no credit of the session
that ends is shown after it.

With retry, the transmit link flushes its replay buffer in the first cycle of
DOWN and counts every outstanding packet then. Nothing is stored or
acknowledged while the port is DOWN, so the restart that ends DOWN flushes an
empty buffer.

The transmit link adds the packets of a flush, a packet discarded at the
staging head and one dropped at the PCS register into one registered count
(``o_flush_count`` of the port). The error monitor registers the count and
adds it to the port's DISC_FLUSH counter in one step, as it adds the stranded
packets of the input buffer, so a flush of 511 packets reaches the counter as
soon as a single packet would.

Input and output resets
~~~~~~~~~~~~~~~~~~~~~~~

The port reset is registered once in ``iw_port``, and the input buffer and the
allocator both see that register. Let R be its first cycle. In R the read
engine closes the packet under way, if its first beat is already out, with a
short final beat and stomp set in place of the beat booked for R. It sends
nothing for any start whose first beat would reach the crossbar row in R or
later.

The allocator commits nothing from or to a port in reset, allowing for its
own register of the reset, and it cancels exactly the packets that the buffer
does not send: those whose start S has S + ``START_LAT`` at or after R. The
booked cycles of a cancelled packet stay idle. Its credit and replay room go
back to its output (``o_refund``), and its booked beats leave the staging count
in their booked cycles like any others. A commit is registered in cycle S only if
neither of its ports was in reset in S - 1, so the commit registered in R,
which was decided before the reset was seen, is allowed and then cancelled. The
refunds of a reset in R are on ``o_refund`` within 32 cycles of R. Refunds of
one output and VL may be summed into one cycle, and refunds of different VLs
take a cycle each. The buffer counts cancelled packets
with its queued packets as DISC_RESET. The closed packet is not counted at this
switch. Its output sends it with a stomped CRC, so the next hop counts it.

The allocator keeps each output's commits of the last ``START_LAT`` + 3
cycles, and the first cycle of an input's reset marks that input's commits
among them with S + ``START_LAT`` at or after R. Each output gives back one
marked commit a cycle on ``o_refund``, the oldest first, and a later one waits.
At most ``START_LAT`` + 1 commits of one output fall in the cycles that one
reset cancels, so every refund leaves by ``START_LAT`` + 2 cycles after its
start, and an assertion checks that none is left behind.

The port reset reaches the buffer in R itself, after the row has been
registered, so in R the read engine replaces the registered beat after its
register. A beat that continues a packet becomes the short final beat, and a
first beat is dropped, since its start is one of those cancelled. The
cancelled starts are the ones taken in the ``START_LAT`` cycles before R, and
the buffer adds their number to the queued packets counted in R.

An output in reset takes no commits. Its transmit link discards what its
staging FIFO holds and receives and counts it as DISC_FLUSH, as for a downed
output, and the packet that it was sending is cut short. When the reset ends,
the port runs the link init handshake with its partner.

A port that stops on a fatal ECC error is not in reset, so the allocator
cancels nothing. Its read engine no longer follows its lists. It ends the
packet under way with a short final beat and stomp set, and it sends every
later start as the packet's first cell alone, read from its head cell with
stomp set, in that beat's booked cycle. That beat carries 128 bytes, since the
engine no longer reads the link that holds the byte count. Every committed
packet thus ends at its output, and credit and replay room are settled as for
any packet cut short. A double-bit error in a link that the read engine reads
ends its packet at that beat. A packet started after the halt no longer
counts as held, but its cells stay out of the free lists until the port reset.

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

Output VL arbitration
---------------------

Each output's ``iw_vl_arb`` keeps, per table and VL, the weight left in the
current pass in 64-byte credits. In a stage ahead of the allocation loop it
ranks the classes from registered state: the management lane first, then the
VLs whose weight outlasts the packets already committed, then the VLs that
would start a new pass, each group in a rotating order. The grant follows the
chosen class, and it takes any class only when no input requests the chosen
one. The commit decides exactly, with arbiter state that includes the commit
of the cycle before at that output:

- A packet commits on a VL with weight left in the pass of its table, and is
  charged to that pass.
- A packet whose VL has no weight left commits only if its grant was ranked
  for the next pass and no other VL of its table with weight left has been
  requested at the output in the last four cycles. It then starts the new
  pass. A new pass adds each VL's weight to what it has left, up to twice its
  weight, so a VL carries at most one pass over. The tag that a grant carries
  names the pass it was ranked for, and only a grant whose tag is within one
  pass of the current one can start a new pass. The ranking runs up to two
  cycles behind the commits, and a flow on a VL whose weight covers one or two
  packets would otherwise miss commits.
- A low-table packet commits only while no high-table VL has been requested in
  the last four cycles, or once the high table has sent ``HIGH_LIMIT`` times
  4 KB since the last low-table packet. Exactly one low-table packet then goes
  per turn.

The round holds back a request whose class the commit will refuse for its
weight, because its grant would keep the output from a class that can go. The
ranking lags the commits by several cycles, so this check repeats the commit's
weight check on the arbiter state of the round's own cycle rather than on the
ranking. Iteration 1 takes the match of the round just ahead as committed, and
iteration 2 uses exactly the state its commit will see. A held-back request
still counts as requested at the output, whether or not the booking masks it.
A dependent request whose predecessor has neither committed nor been matched
in iteration 1 of the round just ahead does not count, because it can only
fail. Counted, it could keep an output's pass open for a class whose packets
wait behind their predecessors at a second output, while the second output
kept its own pass open in the same way, and neither output would commit again.
A VL with no request does not hold up the others, and a VL that runs past its
weight waits for the next pass, so with every VL backlogged the bytes sent per
VL follow the weights.

Sizing
------

================== ===== =======================================================
Constant           Value Sets
================== ===== =======================================================
``START_LAT``      5     Cycles from a start to the packet's first beat on its
                         crossbar row.
``RESOLVE_LAT``    2     Cycles from a request to its registered commit.
``XBAR_LAT``       3     Cycles from a crossbar row to the staging FIFO write.
``STAGE_DEPTH``    64    Beats in each staging FIFO.
``POOL_CELLS``     896   Most cells charged plus credit promised at one input.
``VERDICT_CELLS``  140   Cells kept, with retry, for packets dropped at a
                         rewind or at their verdicts.
``VRD_LAT``        4     Cycles from a packet's last beat to its verdict.
``LKP_LAT``        6     Cycles from a packet's first beat to its lookup
                         result.
``MAX_PKT_BEATS``  33    Beats of the largest packet (4,160 bytes).
``MAX_RX_IDLE``    8     Most idle cycles the PCS may leave inside one packet.
``SLOTS``          4     Window slots per lane.
``PASS_LIMIT``     8     Cycles a packet that can bid is passed over before it
                         is urgent.
``STARVE_CYCLES``  256   Cycles a tracked packet waits before it claims a
                         reservation.
``RESERVE_CYCLES`` 512   Cycles a reservation lasts at the most.
================== ===== =======================================================

A back-to-back stream of largest packets at full rate needs a staging FIFO
that holds one largest packet plus the beats in flight from commit to FIFO and
the lag of the registered occupancy, about 48 beats. ``STAGE_DEPTH`` rounds
this up to the next power of two.

The start path model (``make model-start``) plays packets through the
allocation loop, the booking counts, the window's lane choice, dependent requests and
broken chains, simple VL classes and lane tiers, and the staging admission at
32 ports, one cycle at a time, for 50,000 cycles after 1,000 cycles of
warm-up, as long as the throughput test measures. Credit is an option, used
for the starvation guard (see Credit starvation), and the uniform figures below
are without it. An output can also be given no credit on a VL, which masks
every request for it in the round. The output VL arbiter's weights and pass
rules (see Output VL arbitration) are another option (``weight=N``), without
pass tags, the high table or its limit. The model leaves out candidate ranking,
replay room, adaptive routing, management traffic,
discards, resets, slow packets, output availability, the input buffer's banks,
control beats and latency. The figures below are those that
``make model-start`` prints for the design described here, with the round
using the registered matches of the round just ahead, beside the loop exactly
as first planned. Figures for uniform traffic are ranges over seeds 1 to 3
unless a single seed is named.

.. list-table::
   :header-rows: 1
   :widths: 48 16 18 18

   * - Traffic at 32 ports, 400 Gb/s offered unless stated
     - Requirement
     - This design
     - Loop as first planned
   * - 256-byte packets to uniform outputs on 8 VLs: least output, beats a cycle
     - at least 0.78
     - 0.841 to 0.847 (mean 0.854 to 0.855)
     - 0.778 (seed 1)
   * - The same with a weight of 4 on every VL, as the reset VL tables give
     - at least 0.78
     - 0.656 to 0.662 (mean 0.668 to 0.669)
     -
   * - The same, offered at full load: least output, beats a cycle
     -
     - 0.837 to 0.847
     - 0.772 (seed 1)
   * - The same with a three-cycle loop (seeds 1 and 2)
     -
     - 0.735 to 0.739
     -
   * - The same with each lane presenting its oldest packet that can bid, or moving a failed packet behind the others: least output without weights, and with a weight of 4
     -
     - oldest first 0.818 to 0.825 and 0.643 to 0.650, failed packet last 0.829 to 0.835 and 0.626 to 0.630
     -
   * - 128-byte packets to uniform outputs on 8 VLs, seed 1: least output, beats a cycle
     -
     - 0.846
     - 0.823 (with the dependent mask)
   * - One flow of 128-, 256-, 384- or 4,160-byte packets: fraction of the offered load carried
     - at least 0.99
     - 1.0000
     -
   * - 32 flows in a permutation of 128-byte packets on one VL: least flow, fraction of the offered load
     - at least 0.99
     - 1.0000
     -
   * - One input lane with three 128-byte packets for an output without credit on its VL, then 12 for idle outputs: packets for idle outputs committed in 1,500 cycles
     -
     - 12, the last 146 cycles after the first packet arrives
     -

The design meets the requirement's 0.78 on every seed in the model without
weights, and the 0.80 that leaves margin for what the model leaves out. The
mean output stays below the offered 0.868, so in the switch credit holds the
senders at about 0.85 beat a cycle. A round that ignored the round just ahead
would lose more than half of its matches with 2-beat packets at commit, which
is why the round uses the registered iteration-1 matches.

With a weight of 4 on every VL the least output falls to 0.656 to 0.662,
which is close to the switch's 0.659 beat a cycle (303.7 Gb/s) at its weakest
output in the throughput test (``make top-throughput.default``). A VL without
weight left can start a new pass only when no other VL with weight left has
waited at the output in the last four cycles, and a request counts as waiting
even while its input's booking masks it, so the weights, and not the loop,
set the throughput there. They also decide the lane
choice. Without weights moving a failed packet behind the others carries more
than the oldest packet first, and with them less, because the lane's rotation
keeps more booked requests waiting at more VLs. Presenting a failed packet
again at once carries the most in both cases, in the model and in the switch.

Behind three 1-beat packets without credit, the 12 packets for idle outputs
in the last row commit within 146 cycles, because each waits for its urgent
turn. The failed packet last order committed them within 50 cycles, and the
oldest packet first not at all. With three packets of two beats, pacing leaves
gaps, and all three orders commit the 12 within 50 to 73 cycles. Steering each
input's lanes to different outputs in the window would add little (0.851 on
seed 1), but it puts a chain across the nine lanes into the window's
one-cycle request path, so it is not built. Four slots per lane are exactly
enough for single flows. If the window saw each commit one cycle later, one
flow of 128-byte packets would carry 0.92 of its offered load. The staging
FIFOs never overflowed in these runs. They did not overflow either with the
transmit side not ready one cycle in eight, which ``make model-start`` does
not run (``python3 model/start/start_path.py --design ahead=passing
dependents=matched window=due_urgent stall=0.125 --seeds 1``).

Start path signals
------------------

The units of the start path meet at the signals below. Cycle t is the cycle in
which the window presents a request, and S = t + ``RESOLVE_LAT`` is the cycle
in which its commit, start and charge are visible, all three registered by the
allocator.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Signal
     - Path
     - Meaning
   * - ``o_req[lane]``
     - window to allocator
     - One registered request per lane (``req_t``). ``dep`` marks a dependent request and ``pred_slot`` names its predecessor in the same lane. Iteration 1 reads it directly.
   * - ``o_slot_gen``, ``o_slot_live``
     - window to allocator
     - Generation and live flag of every slot, for the commit's slot check.
   * - ``o_commit``
     - allocator to window
     - Lane, slot and candidate of a commit (``commit_t``), in S.
   * - ``o_start``
     - allocator to buffer
     - Head cell, booked beats, output (``NUM_PORTS`` for the management column) and mapped VL, in S.
   * - ``o_charge``, ``o_refund``
     - allocator to transmit link
     - Credit and replay room charged at a commit, and given back for a packet cancelled by its input's reset.
   * - ``o_xb_valid``, ``o_xb_data``, ``o_xb_sb``, ``o_xb_sel``
     - buffer to crossbar
     - Beat k of a start in S, registered, in cycle S + ``START_LAT`` + k, with a one-hot column select of ``NUM_PORTS`` + 1 bits.
   * - ``o_stage_occ``
     - crossbar to allocator
     - Registered occupancy of each staging FIFO. A beat on a row in cycle n is counted from n + ``XBAR_LAT``, and a pop in cycle n leaves it from n + 1.
   * - ``o_col_valid``, ``o_col_data``, ``o_col_sb``, ``i_col_pop``
     - crossbar to transmit link
     - Head beat of the staging FIFO, shown ahead, and its pop.
   * - ``o_out_ready``
     - transmit link to allocator
     - The output is ACTIVE and not replaying.
   * - ``o_slow_valid``, ``o_slow_head``
     - buffer to window
     - A packet past ``MAX_RX_IDLE`` idle cycles, held until its tail verdict.
   * - ``o_underrun``
     - buffer to monitor
     - One pulse per packet cut short by an underrun, in the cycle after its good tail verdict, counted as RD_UNDERRUN.

Both the buffer and the allocator see the port's registered reset in the same
cycle R. The allocator cancels the starts S with S + ``START_LAT`` at or after
R, and the buffer sends nothing for exactly those starts and counts them with
its queued packets as DISC_RESET.

Latency budget
--------------

========================================== ======
Step                                       Cycles
========================================== ======
RX register and header extract             2
Lookup                                     6
Descriptor to window and request           4
Allocation loop and commit                 2
Start to the first beat on the crossbar    5
Crossbar                                   3
Staging                                    1
TX rewrite, CRC and output register        4
Total                                      27
========================================== ======

The requirement is 40 cycles from first beat in to first beat out for an
uncontended packet.
