Iwate-SW synthesis
==================

The switch runs on one clock, ``i_clk`` at 450 MHz (2,222 ps), and its units
are synthesized one at a time against that clock with the slow-corner cells of
the ASAP7 PDK. A run gives the area, the cell count and the worst setup slack
of one unit, and lists every path that misses the clock. The figures of
synthesis are estimates made before layout. The blocks are then placed and
routed one at a time, and the section Layout gives the figures of the routed
blocks.

Running synthesis
-----------------

``make synth`` synthesizes the whole switch at its full size of 32 ports, one
unit after another: the registers (``iw_regs``), the error monitor
(``iw_err_mon``), the crossbar (``iw_xbar``), one port (``iw_port``) and the
allocator (``iw_sw_alloc``) with its repeated modules kept. The switch is not
synthesized flat, because the allocator alone took 8.3 GB with its modules
kept and was stopped at 19.8 GB flat, and the crossbar took 3.6 GB, so the
32-port switch would not fit in the build machine's 24 GB. The 32 ports are
copies of one module that differ only in their port number (``PORT``), so
port 0 stands for all of them. The target prints the worst slack of each
unit, and it fails when a unit fails.

You synthesize one unit with ``make synth-unit``, naming the module in
``UNIT`` and, if you want other sizes, its parameters in ``UNIT_PARAMS``::

    make synth-unit UNIT=iw_xbar
    make synth-unit UNIT=iw_sw_alloc UNIT_PARAMS=NUM_PORTS=8

The sources are those of ``rtl/iw_switch.f``, and the constraints are
the unit's file in ``syn/`` or, for a unit without one,
``syn/iw_switch.sdc``. The results go to ``build/syn/<unit>/``, or to a folder
that names the parameters, such as ``build/syn/iw_sw_alloc.NUM_PORTS-8/``.
Synthesis runs on four threads (``SYN_THREADS``). The folder holds these
files:

========================  =======================================================
File                      Contents
========================  =======================================================
``summary.txt``           The figures below, and the failing paths by group
``<unit>.v``              Gate netlist
``results.rpt``           Cells, registers, area, slacks, CPU time and memory
``critical_path.rpt``     The path with the worst setup slack, cell by cell
``violations.rpt``        Every failing endpoint with its slack and start
``violation_groups.rpt``  Failing endpoints grouped by start and end bus
``group_paths.rpt``       The worst path of each of the 12 worst groups
``cell_usage.rpt``        Count and area of each cell
``estimate.rpt``          The latest paths by the estimate of the layout
``design_rules.rpt``      Nets over the slew, capacitance and fan-out limits
``synth.log``             The log of the run
========================  =======================================================

The target fails when synthesis fails, when a report is missing or a figure
cannot be read from it, when two reports disagree on the area, the cell count
or the worst slack, and when setup timing is not met. In the last case the
reports and the summary are still written, so you can read the failing paths.

Each summary gives two slacks, and both must be zero or more:

- The worst slack times the netlist with an ideal clock and wire loads by
  fan-out.
- The estimated slack adds the wires of placement, the clock tree and the port
  buffers that layout will add.

Hold is not timed before layout. Nets over the slew limit are counted but do
not fail the target, because layout buffers them.

Cells and settings
------------------

The cells are the regular-threshold (RVT) cells of the platform in
``$FLOW_HOME/platforms/asap7``, at the slow corner (SS, 0.63 V, 100 C). The
Liberty files, in ``lib/NLDM``, are read in this order, and the first gives
the units (ps, fF):

================================================  ================================
Liberty file                                      Cells
================================================  ================================
``asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz``      AND-OR gates
``asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz``  Inverters and buffers
``asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz``      OR-AND gates
``asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz``  Simple gates and adders
``asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib``        Flip-flops, latches, clock gates
================================================  ================================

The technology LEF and the RVT cell LEF (``asap7sc7p5t_28_R_1x_220121a.lef``)
and the platform's wire resistance and capacitance (``setRC.tcl``) feed the
wire estimate. The platform's do-not-use cells are barred, as in layout
(``*x1p*_ASAP7*``, ``*xp*_ASAP7*``, ``SDF*``, ``ICG*``). Every register keeps
the polarity of its source, so that an equivalence check can pair registers.

Memory macros
~~~~~~~~~~~~~

Every RAM wrapper over 4,096 bits is built from the platform's memory
macros, which the wrappers instantiate themselves, so synthesis finds no
array to map. The macros are named in the Makefile (``SYN_MACROS``), which
reads their Liberty files (``lib/NLDM``) after the cells' and their LEF
files with the cell LEF. Their timing is that of the platform's macros,
which are placeholders (``fakeram``) and not a real memory compiler's.

=================================  ===========================  ===================
Wrapper                            Macro                        Tiling
=================================  ===========================  ===================
``iw_ram_1rw``                     ``fakeram7_256x256``         rows of 256 words,
                                   (one port, no write mask)    columns of 256 bits
``iw_ram_1r1w``, up to 64 words    ``fakeregfile_64x64``        columns of 64 bits
``iw_ram_1r1w``, more words        ``fakeregfile_128x64``       rows of 128 words,
                                   (one read, one write port)   columns of 64 bits
=================================  ===========================  ===================

A two-port wrapper whose entries are 32 bits or narrower packs two, four or
eight of them into one 64-bit macro word and writes one of them under the
macro's write mask, so that the forwarding table's 12-bit entries fill 48 of
the 64 bits. Only the addressed row of macros is enabled, so the other rows
keep their outputs, and a register of the row last read picks the output.
Every wrapper of the switch at its default sizes is over 4,096 bits, so each
one maps to macros:

==============================  ===============  ======================================
Memory                          Words x bits     Macros
==============================  ===============  ======================================
Input buffer cells, 8 banks     128 x 1,152      8 x 5 ``fakeram7_256x256``
Replay buffer beats             512 x 1,165      10 ``fakeram7_256x256``
Forwarding table, 4 banks       4,096 x 12       4 x 8 ``fakeregfile_128x64``
Lane descriptors                1,024 x 110      16 ``fakeregfile_128x64``
Lane links                      1,024 x 15       2 ``fakeregfile_128x64``
Walk links, 2 copies            1,024 x 29       2 x 4 ``fakeregfile_128x64``
Freer queues, 2 of 2 banks      512 x 15         4 x 1 ``fakeregfile_128x64``
Replay start table              512 x 33         4 ``fakeregfile_128x64``
Management receive queue        16 x 1,024       16 ``fakeregfile_64x64``
Staging FIFOs, 33               64 x 1,179       33 x 19 ``fakeregfile_64x64``
==============================  ===============  ======================================

All but the last two are in each port, so one port holds 50
``fakeram7_256x256`` and 66 ``fakeregfile_128x64``, and the whole switch
1,600 ``fakeram7_256x256``, 2,112 ``fakeregfile_128x64`` and 643
``fakeregfile_64x64``. The port's counts are those of the netlist of ``make
synth-unit UNIT=iw_port`` on sources digest ``c1faad932a5b``, and they agree
with the tiling above. The walk links are kept twice, once for the read
engine and once for the freer. The counts of this release's other runs agree
for the management receive queue (16 in ``make synth-unit UNIT=iw_regs``)
and for the staging FIFOs (627 in ``make synth-unit UNIT=iw_xbar``). The
staging FIFOs' size was read from the crossbar's sources.

The FIFOs (``iw_fifo``) and the heads of the staging FIFOs stay in flops. Each one puts its oldest entry on its
output straight from the array, without a read cycle, which a macro's
registered read port cannot do, and none is deeper than 16 entries, while
the smallest macro has 64 words. Synthesis
expects an array over 4,096 bits to be a macro, so the units that hold a
larger FIFO raise that limit (see below). These arrays stay in flops:

===================================  ==============  ======  ================================
FIFO                                 Entries x bits  Bits    Units
===================================  ==============  ======  ================================
Staging heads, 33 columns            3 x 1,045       3,135   ``iw_xbar``
Transmit beats                       6 x 1,044       6,264   ``iw_tx_link``, ``iw_port``
Replay prefetch                      3 x 1,036       3,108   ``iw_tx_link``, ``iw_port``
Transmit CRCs                        6 x 32          192     ``iw_tx_link``, ``iw_port``
Read engine rests                    8 x 26          208     ``iw_ibuf``, ``iw_port``
Freer queue outputs, 2               3 x 10          30      ``iw_ibuf``, ``iw_port``
===================================  ==============  ======  ================================

The platform gives the macros no behavior, so the models in ``rtl/macros/``
are the team's own. They assume that a read port keeps its output until the
next read and that a read of the word being written returns the old word, as
the wrappers promise. Both must be checked against the memory that replaces
the placeholders. The RAM unit test runs the wrappers at sizes that take
several rows, columns and packed entries, and every unit test that flips
stored bits does so through the wrappers' ``flip_bit`` task, which reaches the
bit in whichever macro holds it.

Other settings
~~~~~~~~~~~~~~

Three units need settings of their own, in the Makefile. The crossbar and
the input buffer need none, because their largest arrays in flops stay under
the 4,096-bit limit (the head of each staging FIFO holds 3 beats of 1,045
bits, 3,135 bits).

- The transmit link layer of each port keeps a FIFO of 6 beats of 1,044 bits
  in flops, so the limit is raised to 6,264 bits for ``iw_port`` and
  ``iw_tx_link`` (``SYN_MEMORY_BITS_iw_port``, ``SYN_MEMORY_BITS_iw_tx_link``).
- The allocator's repeated modules (``iw_alloc_req``, ``iw_alloc_grant``,
  ``iw_alloc_accept`` and ``iw_vl_arb``) are each built once for all their
  places, and logic is not optimized across their ports
  (``SYN_KEEP_iw_sw_alloc``). A flat build of the 32-port allocator was
  stopped after it had used 19.8 GB of memory, which the build machine does
  not have to spare.

Constraints
-----------

``syn/iw_switch.sdc`` holds the clock and the port budget, and it serves the
top level and every unit without a file of its own. A unit that has one,
``syn/<unit>.sdc``, reads ``iw_switch.sdc`` first and then gives some of its
ports the delays of the unit on the other side. ``make synth-unit`` takes the
unit's file when there is one (``SYN_SDC``). The files use only commands that
OpenROAD reads, so layout can take them too.

==================  =========================  ======================================
Constraint          Value                      Ports
==================  =========================  ======================================
Clock ``i_clk``     2,222 ps                   ``i_clk``
Input delay, max    1,111 ps                   Every input but ``i_clk``, unless a
                                               unit file sets it
Input delay, min    20 ps                      Every input but ``i_clk``
Driving cell        ``BUFx2_ASAP7_75t_R``      Every input but ``i_clk``
Output delay, max   1,111 ps                   Every output, unless a unit file
                                               sets it
Output delay, min   -20 ps                     Every output
Load                3.9 fF                     Every output
==================  =========================  ======================================

Port budget
~~~~~~~~~~~

The switch's own ports (the PCS, ``i_link_up`` and the APB) keep the budget
of half the cycle on each side, and a signal never changes within 20 ps of
the edge, which the clock-to-output time of the launching register covers.
A port of a unit whose neighbour is not yet known keeps the same budget. A
path between two units is then timed in two halves, each in its own unit,
and counts as met when both halves meet. A path that runs from an input to
an output without a register has no time left under the budget, so such a
path must be given real delays at both ends or be timed in the top level.

Unit boundaries
~~~~~~~~~~~~~~~

A unit synthesized alone gets most of its inputs from registers of another
unit, and under the budget such an input would arrive half a cycle late. The
unit files therefore give each traced boundary the delay of its neighbour,
built from the named figures of ``iw_switch.sdc``:

========================  ========  ==================================================
Figure                    Value     Meaning
========================  ========  ==================================================
``register_delay``        450 ps    Output driven straight from a register
``register_logic_delay``  600 ps    Output driven from a register through a short
                                    decode or a compare with a constant
``crossing_delay``        250 ps    Wire between two units of the switch, outside a
                                    port, until layout gives a figure
``gating_delay``          60 ps     The top level's AND of ``i_link_up`` with the
                                    port's init flag and the fatal flag
``staging_pop_delay``     650 ps    Time the crossbar needs from a column's pop to
                                    its staging FIFO
========================  ========  ==================================================

The register figures must hold for both slacks of a run. The layout estimate
launches every register after the clock tree's latency, which it puts at
253 ps in the register file, and times a port against the edge at the port.
A registered output is thus given that latency, the register's
clock-to-output time (about 100 ps for ``DFFHQNx1`` at the slow corner), an
inverter and a port buffer. The unit that reads the signal gets the same
latency back at its own registers. The crossbar's pop steps the read pointer
and the count of a staging FIFO's head and its occupancy. It reaches no write
enable, because the head is never refilled when full. A crossbar run whose
head queue still took a push into a full queue beside a pop failed by 149.9 ps
on the pop's fan-out to its 3 x 1,045 write enables.

Both ends of a boundary use the same figure. The unit that drives the signal
gets an output delay of the cycle less the figure, and the unit that reads it
gets the figure as its input delay, plus the crossing where the signal
leaves the port. Each set port is listed below.

===================  ==================================================  ==================================
Unit                 Ports                                               Delay, max
===================  ==================================================  ==================================
``iw_tx_link``       ``i_port_rst``, ``i_ctl_valid``, ``i_ctl``,         ``register_delay`` (input)
                     ``i_ack_lsn``, ``i_nak_req``, ``i_nak_lsn``,
                     ``i_limit``
``iw_tx_link``       ``i_charge``, ``i_refund``, ``i_mtx_valid``,        ``register_delay`` +
                     ``i_mtx_data``, ``i_mtx_bytes``                     ``crossing_delay`` (input)
``iw_tx_link``       ``i_cfg``                                           ``register_logic_delay`` +
                                                                         ``crossing_delay`` (input)
``iw_tx_link``       ``i_link_up``                                       1,111 ps + ``gating_delay``
                                                                         (input)
``iw_tx_link``       ``o_st_pop``                                        ``staging_pop_delay`` +
                                                                         ``crossing_delay`` (output)
``iw_tx_link``       ``o_link_state``, ``o_link_confirm``,               cycle - ``register_logic_delay``
                     ``o_link_restart``                                  (output)
``iw_rx_link``       ``i_port_rst``                                      ``register_delay`` (input)
``iw_rx_link``       ``i_link_state``, ``i_link_confirm``,               ``register_logic_delay`` (input)
                     ``i_link_restart``
``iw_rx_link``       ``i_cfg``, ``i_link_up``                            as for ``iw_tx_link``
``iw_rx_link``       ``o_ctl_valid``, ``o_ctl``, ``o_ack_lsn``,          cycle - ``register_delay``
                     ``o_nak_req``, ``o_nak_lsn``                        (output)
``iw_port``          ``i_charge``, ``i_refund``, ``i_mtx_*``,            as for ``iw_tx_link``
                     ``i_cfg``, ``i_link_up``, ``o_st_pop``
``iw_port``          ``i_commit``, ``i_out_avail``, ``i_start``,         ``register_delay`` +
                     ``i_time``, ``i_drain``, ``i_port_rst``,            ``crossing_delay`` (input)
                     ``i_port_cfg``, ``i_own_cfg``
``iw_port``          ``o_slot_gen``                                      cycle - ``register_delay``
                                                                         (output)
``iw_port``          ``o_req``, ``o_slot_live``                          cycle - ``register_logic_delay``
                                                                         (output)
``iw_order_window``  ``i_port_rst``, ``i_offer_rst``, ``i_free_rst``,    ``register_delay`` (input)
                     ``i_slow_valid``, ``i_slow_head``,
                     ``i_bad_valid``, ``i_bad_seq``, ``i_bad_head``
``iw_order_window``  ``i_q_valid``, ``i_q_desc``                         ``register_logic_delay`` (input)
``iw_order_window``  ``i_commit``, ``i_out_avail``, ``i_time``,          ``register_delay`` +
                     ``i_drain``                                         ``crossing_delay`` (input)
``iw_order_window``  ``i_cfg``                                           ``register_logic_delay`` +
                                                                         ``crossing_delay`` (input)
``iw_order_window``  ``o_slot_gen``, ``o_free_head``                     cycle - ``register_delay``
                                                                         (output)
``iw_order_window``  ``o_req``, ``o_slot_live``, ``o_free_valid``,       cycle - ``register_logic_delay``
                     ``o_disc_evt``                                      (output)
``iw_regs``          ``o_mtx_valid``, ``o_mtx_data``, ``o_mtx_bytes``    cycle - ``register_delay``
                                                                         (output)
``iw_regs``          ``o_cfg``                                           cycle - ``register_logic_delay``
                                                                         (output)
``iw_xbar``          ``i_col_pop``                                       cycle - ``staging_pop_delay``
                                                                         (input)
``iw_sw_alloc``      ``o_commit``, ``o_start``, ``o_charge``,            cycle - ``register_delay``
                     ``o_refund``, ``o_out_avail``                       (output)
``iw_sw_alloc``      ``i_slot_gen``, ``i_credit``, ``i_replay_room``,    ``register_delay`` +
                     ``i_port_rst``, ``i_stage_occ``, ``i_port_cfg``     ``crossing_delay`` (input)
``iw_sw_alloc``      ``i_req``, ``i_slot_live``, ``i_out_ready``         ``register_logic_delay`` +
                                                                         ``crossing_delay`` (input)
``iw_sw_alloc``      ``i_link_up``                                       1,111 ps + ``gating_delay``
                                                                         (input)
===================  ==================================================  ==================================

Every other port keeps the budget. The head beat of a staging FIFO
(``i_st_valid``, ``i_st_data``, ``i_st_sb``) comes through the crossbar's read
multiplexer, so it keeps the budget, and the transmit link's
``o_link_active_nxt`` and the input buffer's ``o_wr_refused`` are logic. The
window's pop (``o_q_pop``, one bit a lane) keeps the budget as well, because
the input buffer's own run reads it there. The other ports of the port, the
input buffer, the allocator and the monitor have not been traced, so their budget is pessimistic where the neighbour is a
register. Note that the top level's link-up gating is counted in the figures
but not synthesized.

The reset is synchronous and reaches the registers only through their data
pins, so ``i_rst_n`` is timed as data, with the budget of every other
external input. Before placement only data pins are timed, and the design has
no asynchronous set or clear pin that would be left out. Synthesis builds the
reset's buffer tree, which layout builds again after placement.

The files hold no timing exception. One that is added must carry its reason.

Results
-------

``make synth`` on this release's sources (digest ``18cc93e92481`` in
``summary.txt``) gave the first five rows below, and ``make synth-unit`` on
the same sources the other four, with ``SYN_THREADS=2``. The whole
``make synth`` took 11 minutes of wall time on 8 cores, and the allocator
3.1 GB at its peak. The target fails, on the allocator and the port.

==============================================================  ==========  ==========  =========  ==========
Make target                                                     Worst       Estimated   Failing    Cells
                                                                slack (ps)  slack (ps)  endpoints
==============================================================  ==========  ==========  =========  ==========
``make synth-unit UNIT=iw_regs``                                +284.4      +1          0          184,364
``make synth-unit UNIT=iw_err_mon``                             +234.8      +10         0          142,582
``make synth-unit UNIT=iw_xbar``                                +98.3       +1          0          1,652,801
``make synth-unit UNIT=iw_port``                                -238.2      -46         857        243,777
``make synth-unit UNIT=iw_sw_alloc``                            -1,735.8    -1,322      34,967     2,996,558
``make synth-unit UNIT=iw_order_window``                        +39.1       -7          0          39,156
``make synth-unit UNIT=iw_rx_link``                             -118.3      +6          97         25,134
``make synth-unit UNIT=iw_tx_link``                             -115.2      -52         10         65,166
``make synth-unit UNIT=iw_tx_link UNIT_PARAMS=RETRY_EN=0``      -108.7      -39         2          42,264
==============================================================  ==========  ==========  =========  ==========

The allocator's worst paths run from the commit's update of the VL arbiters
through the first cycle of the allocation loop into the round's lane
pointers, and no path of the credit starvation guard fails. The port's worst
paths run from the input buffer's write tail through the verdict reserve's
adders into its debt count. The register file decodes a port register's
read word in the decode step, so its read path meets with 284.4 ps to spare.
The receive link alone misses by 118.3 ps from ``i_rst_n`` into the
verdict's block counts, through a reset gating that synthesis merged with
the counts' enables. That logic is unchanged, and the same unit gave
+12.8 ps on the previous release's sources, so the miss comes from a
different netlist structure rather than from a longer path. The transmit link misses on
``i_link_up`` to ``o_tx_valid`` and ``o_link_active_nxt`` (see Transmit
link layer) and from the replay buffer's slot rows into its room register
(-58.3 ps). The sections below describe the earlier runs of each unit and
the changes of this release.

Each unit was synthesized under the make target in the first column. The
worst slack is that of the timing report, with an ideal clock and nets not yet
buffered, and the estimated slack adds the wires, clock tree and buffers of
layout. The column "Sources" says whether the run read the sources of this
release or earlier ones. The rows of this release were run one at a time
with ``SYN_THREADS=2``, on sources whose digest in ``summary.txt`` is
``bb54d9662446`` (the receive link already split), and under the unit files
of the constraints above. The rows of the port and the window were run the
same way on the sources that remove dropped packets from their lanes and
give the freer two queues (digest ``c1faad932a5b``), with the boundary
figures of the table above. The rows of the two link layers were run the
same way on sources digest ``df8f6b13c37e``, which add the transmit link's
and the forwarding table's changes to ``1866a3f9cf8b``. The receive link's
logic is the same in both, and ``1866a3f9cf8b`` gives it the same figures.
The other rows were timed under the port budget at every port.

==================================================================  ==========  ==========  ============  ===========
Make target                                                         Worst       Estimated   Cells         Sources
                                                                    slack (ps)  slack (ps)
==================================================================  ==========  ==========  ============  ===========
``make synth-unit UNIT=iw_regs``                                    +163.7      +3          185,985       this release
``make synth-unit UNIT=iw_err_mon``                                 +234.8      +10         142,582       digest 42606ffe4b58
``make synth-unit UNIT=iw_rx_link``                                 +12.8       +2          22,003        digest df8f6b13c37e
``make synth-unit UNIT=iw_xbar``                                    +98.3       +1          1,652,801     this release
``make synth-unit UNIT=iw_tx_link``                                 -110.6      -37         65,503        digest df8f6b13c37e
``make synth-unit UNIT=iw_port``                                    -477.6      -154        228,209       digest c1faad932a5b
``make synth-unit UNIT=iw_order_window``                            -38.3       -71         37,798        digest c1faad932a5b
``make synth-unit UNIT=iw_ibuf``                                    -2,244.9    -402        79,391        before the last lane queue and credit changes
``make synth-unit UNIT=iw_sw_alloc``                                -3,105.7    -2,225      2,854,475     digest 36b038602d72
``make synth-unit UNIT=iw_tx_link UNIT_PARAMS=RETRY_EN=0``          -108.5      -37         41,627        digest df8f6b13c37e
==================================================================  ==========  ==========  ============  ===========

The worst paths of the runs of this release are these. Each run's
``critical_path.rpt`` and ``estimate.rpt`` hold them cell by cell.

==============  =======================================  =============================================  =====================================
Unit            Start                                    End                                            Latest path by the estimate
==============  =======================================  =============================================  =====================================
``iw_regs``     ``i_mtx_done[4]``                        ``u_mtx.valid_r[15]``, 12 cells                ``u_global.ctl_interval_r`` to
                                                                                                        ``o_cfg``
``iw_err_mon``  ``i_rst_n``                              ``g_port[25].u_port.rdata_r[31]``, 11 cells    not read
``iw_rx_link``  ``i_link_up``                            ``u_frame.s_r[1]``, 11 cells                   ``u_verdict.u_crc.s1_partial_r[66]``
                                                                                                        to ``s2_state_r[25]``, +2 ps
``iw_xbar``     ``g_col[0].u_stage.ram_count_r[4]``      ``g_col[0].u_stage.ram_count_r[6]``, 14 cells  ``g_col[18].u_stage.head_rd_r[1]``
                                                                                                        to ``o_col_sb[384]``, +1 ps
``iw_tx_link``  ``i_link_up``                            ``o_tx_valid``, 1 cell                         ``i_link_up`` to ``o_link_active_nxt``,
                                                                                                        -37 ps
==============  =======================================  =============================================  =====================================

The runs were made on a shared machine with a load of about 40 on 8 cores.
Each unit other than the crossbar took under 80 s and 700 MB. The crossbar
was run with ``SYN_THREADS=2`` on sources whose digest in ``summary.txt`` is
``2a3fa224ccd5``, and it took 183 s and 3.6 GB. It meets the clock by both
slacks, with 316,602 registers and 627 ``fakeregfile_64x64``. Its estimate
leaves 1 ps on the head's read pointer to the sideband output, which the
transmit link reads under the budget of half a cycle, and 7 ps on the read of
a staging RAM through the sideband's check into the head. The register file meets
the clock by 3 ps on its estimate, on the clamped control interval of
``o_cfg``, which the ports read after ``register_logic_delay``.

Transmit link layer
~~~~~~~~~~~~~~~~~~~

With its inputs at their neighbours' delays, the transmit link layer with
retry misses the clock by 110.6 ps by the timing report and by 37 ps by the
estimate, with 65,503 cells (``make synth-unit UNIT=iw_tx_link``,
``SYN_THREADS=2``, sources digest ``df8f6b13c37e``). Its two failing endpoints
are ``o_tx_valid`` and ``o_link_active_nxt``, both from ``i_link_up`` at
-110.6 ps, and the estimate's latest paths are the same two (-37 ps). Without
retry (``UNIT_PARAMS=RETRY_EN=0``, 41,627 cells) the same two paths are the
only ones that fail, at -108.5 ps, -37 ps by the estimate. Neither can meet
the clock under the port budget (see below).

The allocator's charge (``i_charge``) arrives after ``register_delay`` and
``crossing_delay``, 700 ps into the cycle, and meets only short logic. The
room register and the credit counters take the charge off its own low bits
(6 bits of beats, 7 of credits). The upper bits are formed ahead from the
other terms, as they are and less one, and the borrow of the low bits picks
one of them. The room's compare of the room with the free entries is done the
same way. The held charge enters the room's sums as its two ends, the
cumulative count and the tail that the ACK picks, once as they are and once
with the tail wrapped, and the compare of the two ends picks one after the
sums. The management grant, the flush and that compare pick the room at the
end. The window count's sums with the ACK's LSN are formed apart, so the
staging sideband's issue only picks one of them. These sums are held as kept
nets (``keep``), because synthesis otherwise folds a choice between sums into
one adder whose carry chain starts at the late choice, or shares one
subtractor behind a choice of its operand.

The management packet's length reaches the room's sums from a register,
because the byte count comes late from the register block. The length holds
while a request waits, and the grant and the pending charge come at least a
cycle after the request rises, so they see the copy. The hide in the
request's cycles takes the largest management packet (2 beats). The window
count and the outstanding count each keep a copy of themselves plus one, so
the sender's issue picks between registers or between differences of
different registers.

The transmit CRC queue writes an arriving CRC at its write pointer whether
the CRC is kept or bypasses the queue, so the PCS's ready (``i_tx_ready``),
which keeps the budget, reaches only the queue's pointers and count and not
the enables of its 6 x 32 flops. The entry written is free or leaves in the
same cycle, because the queue never overflows.

Link up to the transmit valid
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The path from ``i_link_up`` to ``o_tx_valid`` cannot meet the clock. While
``i_link_up`` is low the transmit side must offer nothing (see Link up in the
interface specification), and a beat is offered in every cycle in which
``o_tx_valid`` is high, so ``o_tx_valid`` must fall in the cycle in which
``i_link_up`` falls. The path therefore holds no register, and it runs from
a chip input to a chip output of ``iw_switch``. Under the port budget the
input arrives 1,111 ps after the edge and the output must leave 1,111 ps
before the next edge:

=========================================  ============  =============  ==========  ===================
Where the path is timed                    Input         Output         Time left   Slack by the timing
                                           arrives (ps)  needed (ps)    (ps)        report (ps)
=========================================  ============  =============  ==========  ===================
Switch pins, ``iw_switch``                 1,111         1,111          0           not synthesized
``make synth-unit UNIT=iw_port``           1,171         1,111          -60         -106.2
``make synth-unit UNIT=iw_tx_link``        1,171         1,111          -60         -110.6
=========================================  ============  =============  ==========  ===================

At the switch's pins the whole cycle of 2,222 ps is spent by the two halves of
the budget, so the path has 0 ps for its logic. That logic holds at least
the top level's gating of ``i_link_up`` with the port's init flag and the
fatal flag (``gating_delay``, 60 ps) and the port's AND gate with the PCS
register's valid flag, which took 37.6 ps to 39.1 ps in these runs. The path
thus misses by at least 100 ps, whatever the logic. Inside a unit the input
delay already includes the gating (1,111 ps plus 60 ps), so the path starts
60 ps late, and the one AND gate and the port's wire make up the rest. The
estimate gives -46 ps in the port run and -37 ps in the unit run. The miss
follows from the specification's rule that nothing is offered in a cycle in
which ``i_link_up`` is low, together with the port budget. It can only be met
if the specification lets the transmit side stop one cycle after the fall,
so that the fall can be registered, or if the PCS gives ``i_link_up`` earlier
than the budget allows a chip input. Neither has been changed.

``o_link_active_nxt`` goes to the receive link inside the port, and it fails
in the unit run only because a path from an input to an output without a
register has no time left under the budget. In the port run that logic ends
at the receive link's registers, and every path from ``i_link_up`` other than
the one to ``o_tx_valid`` meets the clock, the closest with 223.6 ps to
spare.

Inside the port
^^^^^^^^^^^^^^^

In ``make synth-unit UNIT=iw_port`` on the same sources, two groups of the
transmit link fail: ``i_link_up`` to ``o_tx_valid`` (-106.2 ps, -46 ps by the
estimate) and the refund register (``u_tx_link.refund_r``) to the room
register (``g_replay.u_replay.room_r``, -74.1 ps, 11 endpoints). The room's
path runs 36 cells deep through two carry chains in series, because
synthesis builds the sum of a case with the held charge on the kept sum of
the flushed case, which holds a subset of its terms. On sources that differ
from these only in the CRC queue (digest ``a0abb39c3b10``), the same path
missed by 20.6 ps on 5 endpoints, and the unit run missed the room register
by 15.5 ps from the start table's read row, which shows how far these paths
move between runs of nearly equal sources. This miss is a known
issue. The window count meets the clock, and no path from the staging
sideband (``i_st_sb``) has less than 84.8 ps to spare. No path from the
charge has less than 285.1 ps.

The transmit link and the forwarding table give the same outputs in every
cycle as on sources ``1866a3f9cf8b``. This was checked outside the
repository, and the checks are not part of ``make test``. A monitor bound to ``iw_tx_link``,
``iw_tx_replay`` and ``iw_fwd_table`` recorded their outputs in every cycle
of the unit tests ``lookup``, ``tx_link``, ``link_pair`` and ``link_retry``
at seeds 1 to 5, and of the top-level tests ``retry_errors``,
``table_rewrite`` and ``link_flap`` on the default build at seed 1, in the
team simulator. The records of both sources were identical. A SAT proof in Yosys showed the room's
next values (``room_r`` and ``room_now_r``) and the credit counters' sums
equal to those of the earlier expressions for every value of their inputs.

Allocator
~~~~~~~~~

The allocator was synthesized at 32 ports with its repeated modules kept, on
sources whose digest in ``summary.txt`` is ``e6f61400a96d``, with every input
at its driver's figure in the table of set ports above. ``make synth-unit
UNIT=iw_sw_alloc`` misses the 2,222 ps clock by 1,690.5 ps by the timing
report and by 1,348 ps by the estimate, with 35,367 failing endpoints,
3,026,554 cells, 112,738 registers and 356,719.8 µm² of cell area. The run
took 496 s of CPU time and 3.1 GB at its peak (1,133 s of wall time beside
other jobs). The worst groups are these:

=========================================  ==================================  ==========
Start                                      End                                 Slack (ps)
=========================================  ==================================  ==========
``i_link_up``                              ``u_round.lane_ptr_r``              -1,690.5
``i_link_up``                              ``u_round.o_ahead``                 -1,688.5
``i_link_up``                              ``u_round.accept_ptr_r``            -1,678.6
``i_link_up``                              ``u_commit.charge_r``               -1,648.9
``i_link_up``                              ``u_round.o_infl``                  -1,631.8
``u_commit.o_upd_credits``                 ``g_vl_arb.u_vl_arb.o_class``       -903.8
``u_commit.o_upd_credits``                 ``u_round.round_r``                 -468.3
``i_req``                                  ``u_round.round_r``                 -422.2
``g_vl_arb.u_vl_arb.allow_low_r``          ``g_vl_arb.u_vl_arb.bal_low_r``     -379.8
``g_vl_arb.u_vl_arb.allow_high_r``         ``g_vl_arb.u_vl_arb.bal_high_r``    -361.9
``i_slot_live``                            ``u_starve.res_in_r``               -243.1
=========================================  ==================================  ==========

Both cycles of the allocation loop are still too long. The worst path enters
at ``i_link_up``, which arrives 1,171 ps into the cycle, and clears the
output's VL arbiter. The clear selects the arbiter's weight check at its
end, which is ready at 1,922 ps, and the request stage, the grant, the
accept and the lane pointer follow (2,447, 2,857, 3,427 and 3,883 ps). The
same chain, from the grant of iteration 2 through the accept into the
commit, fails by up to 1,648.9 ps. The clear of a falling link must reach
the weight check in its own cycle to keep the allocator's behaviour, so
only a change of the architecture takes it out of the loop.

The run before it, on the same restructuring with the in-flight credits
still decoded from the registered matches and the clear still inside the
arbiter's balances (digest ``c05c1426f149``), missed by 1,958.8 ps (1,340 ps
estimated, 36,408 failing endpoints, 2,973,183 cells). Its worst path ran
from the registered matches through the in-flight credits (1,029 ps) and
the weight check's compare (2,141 ps) into the request stage. The sources
before the restructuring (digest ``36b038602d72``) missed by 3,105.7 ps
(2,225 ps estimated, 30,365 failing endpoints, 2,854,475 cells), worst from
the commit's update of the arbiter (``u_commit.o_upd_cls``) into the
favoured-lane pick. The restructuring keeps the allocator's outputs in every
cycle, as described in Allocator restructuring below.

The VL arbiters' balance registers fail from the table sums by up to
379.8 ps, which they did not before the restructuring. Their logic is
unchanged, but it now shares the refill's sum with the weight check's
compares. The paths into ``round_r`` from ``i_req`` fail by 422.2 ps, where
they failed by 149.9 ps before. The credit starvation guard's paths failed
by up to 243.1 ps on these sources, before the guard was rebuilt. Each
tracker now works out from registered state which claims are ahead of its
own, so the commit only masks that set, and the discard, reset and link
inputs only clear the tracker. On this release's sources no path of the
guard fails (see the first table of Results). Taking the clear out of the weight check, reading the
request stage's lane choice as one-hot through the grant, and splitting the
refill's sum from the compares are the next steps.

Allocator restructuring
~~~~~~~~~~~~~~~~~~~~~~~

The changes below shorten the loop without changing any output in any
cycle:

================================  ==============================================================
Block                             Change
================================  ==============================================================
VL arbiter (``iw_vl_arb``)        Every outcome of the commit's update (refilled or not, charged
                                  or not) is compared from registers, and the decoded update only
                                  selects among them. A refilled balance is the smaller of the sum
                                  and the cap, so it exceeds a figure exactly when both do. The
                                  clear selects the outputs at the end.
Round (``iw_alloc_round``)        The credits of each output's iteration-1 match per VL are
                                  gathered from the one-hot accepts ahead of the register
                                  (``o_infl``). The favoured-lane pick runs after the registers,
                                  on the lanes shown and the pointer of the cycle before. The
                                  pointers and the packet of iteration 1 come from the one-hot
                                  accepts.
Request stage (``iw_alloc_req``)  Each request's class match and accept tier are found per lane
                                  ahead of the lane choice and handed to the grant and the accept.
Grant, accept, pick               The first request of every set (above the pointer or not, per
                                  tier or class) is found in parallel, then the first non-empty
                                  set is taken.
================================  ==============================================================

You check the equivalence with ``scripts/alloc_equiv REF``, which compares the
grant, the accept and the pick combinationally at 8 and 32 ports, the request
stage at 8 ports and the VL arbiter sequentially against commit REF, with
SymbiYosys and Yosys's equivalence passes. It passes against the sources
before the restructuring. The round and the whole allocator were not proven
equivalent, because the sequential check of the round at 4 ports did not
finish in 20 minutes, and a bounded check of the whole allocator at 2 ports
had not finished its sixth cycle after 7 minutes and was stopped. They were
compared by simulation instead. With ``+record=PATH`` the allocator's unit
testbenches write every output in every cycle, and ``make unit-sw_alloc``,
``make unit-sw_alloc_flow`` and ``make unit-sw_alloc_rate`` at seed 1 gave the
same records on these sources as on the sources before the restructuring. The
top-level tests ``single_beat``, ``random_mixed``, ``dep_order``,
``dep_fail``, ``window_fourth``, ``vl_arb``, ``credit_starve``,
``adaptive_pass`` and ``recovery`` pass on both builds in the team simulator,
``recovery`` at 32 ports and the rest at 8. No other test and no layout was
run again on these sources.

One port
~~~~~~~~

One port is synthesized as port 0 with the defaults of ``iw_port``, which
are those of the 32-port switch. On sources whose digest in ``summary.txt``
is ``1866a3f9cf8b``, and with the boundary figures above, ``make synth-unit
UNIT=iw_port`` misses the clock by 344.8 ps by the timing report and by 48 ps
by the estimate, with 4,707 failing endpoints, 233,376 cells, 39,049
registers and 188,391.2 µm² of cell area. The run took 42 s and 1,280 MB.
Its worst path runs from the receive link's data register
(``u_rx_link.u_frame.r_data``) through the SECDED encoder to the write data
of the input buffer's cell macros, 8 cells deep. Its last full adder drives
eight macro pins before any buffer is placed and takes 1,375 ps. Of the
failing endpoints, 3,779 start at ``i_commit`` and pass through the window's
pop into the lane queues (``u_laneq.count_r`` -319.0 ps, ``last_r``
-310.0 ps, ``front_r`` -278.2 ps at 2,862 endpoints) and the stranded-packet
state (``u_strand.count_r`` -173.1 ps). Those paths no longer fail (see Pop into
the lane queues below). The verdict reserve's counters fail
from the pool count (``u_credit.pool_used_r`` to ``limit_part_r``,
-315.3 ps) and from the free counts (``u_free.count_vis_r`` to ``lent_r``,
-293.9 ps). In the window, 8 endpoints fail from ``i_cfg`` into the expiry
flags (``expired_r``, -48.5 ps). The estimate's latest path is ``i_link_up`` to ``o_tx_valid``
(see Transmit link layer). The changes behind the earlier figures are listed
after the table of earlier runs below.

On sources digest ``df8f6b13c37e``, which add the transmit link's and the
forwarding table's changes to ``1866a3f9cf8b``, the same target misses by
349.0 ps by the timing report and by 46 ps by the estimate, with
1,568 failing endpoints and 236,452 cells. Its worst path runs from the
lane queue's counts (``u_ibuf.u_laneq.count_r``) to the refill pick
(``fill_head_r``), and the estimate's latest is still ``i_link_up`` to
``o_tx_valid``. Of the failing endpoints 12 lie in the transmit link (see
Transmit link layer) and none in the forwarding table. The paths from the
staging sideband (``i_st_sb``) to the window count (``win_count_r`` and
``win_inc_r``) meet the clock, where they missed by 206.7 ps on 10
endpoints on ``1866a3f9cf8b``. The table's index
inputs (``i_ft_rd_index`` and ``i_ft_wr_index``) come from the register file
and keep the budget, because they have not been traced. Each bank of the table
now takes its own copy of the read and write rows, so the paths from the index
inputs meet the clock with 731.1 ps and 453.6 ps to spare, where one cell
drove all 32 address pins of a row before any buffer was placed and missed by
87.8 ps on 448 endpoints. The other groups of the port lie in logic that these
sources do not change, and they moved between the two runs as runs of nearly
equal sources do, so the figures given for them above are those of
``1866a3f9cf8b``.

Pop into the lane queues
^^^^^^^^^^^^^^^^^^^^^^^^

The window's refill grant and the input buffer's lane queues were rebuilt so
that the commit, which arrives after ``register_delay`` and
``crossing_delay``, meets little logic and small fan-outs. Every output of
both units keeps its cycle:

- The window selects its refill grant by the commit's lane number and then
  by its valid flag, without decoding the commit first, and passes the pop
  to the buffer as one bit a lane (``o_q_pop``).
- Each front FIFO of the lane queues is read at a pointer and holds one
  entry more than its depth. A write goes to the entry after the last one
  held whether or not the head leaves, so a pop moves only the pointer and
  the count, where it used to shift every entry.
- Each lane forms its list and FIFO next state with and without its own pop,
  and the pop picks one. The list write registers load at every push and are
  read only under their write flags.
- The tag, cell and bad flag of each head are kept in registers of their
  own, so the retire check does not wait for the pointer's read.
- Each head's group is also kept as a one-hot vector, decoded from both
  entries that can become the head before the pop picks one. The retire
  check reads the group epochs through it with an AND-OR, where it used a
  40-way select by group number, and the first retired lane is picked as a
  one-hot vector.
- The stranded-packet groups take the popped head's group as a one-hot
  vector from the lane queues and form their counts, used flags and the
  retiring group's count with and without a pop.
- The window keeps only its own five discard reasons in its event register,
  so ``i_free_rst`` gates six outputs where it gated fourteen.

The same target gave these figures on the sources along the way:

==================  ==========  ==========  =========  ==============================================
Sources (digest)    Worst       Estimated   Failing    Worst failing path through this logic
                    slack (ps)  slack (ps)  endpoints
==================  ==========  ==========  =========  ==============================================
``1866a3f9cf8b``    -344.8      -48         4,707      ``i_commit`` to ``u_laneq.count_r``, -319.0 ps
``1baa40940b86``    -322.3      -45         1,130      ``u_laneq.desc_stored_r`` to
                                                       ``u_strand.used_r``, -194.0 ps
``db99e39dc7de``    -241.1      -40         911        ``i_commit`` to ``u_strand.used_r``, -101.6 ps
``c89b06ccc78f``    -275.0      -48         909        ``i_commit`` to
                                                       ``g_lane[*].u_lane.req_r``, -19.3 ps
``519f50e1160e``    -303.5      -46         1,118      ``u_laneq.head_tag_r`` to ``u_strand.dead_r``,
                                                       -177.7 ps
``01527d8e9493``    -325.9      -45         1,251      ``i_commit`` to ``u_strand.dead_r``, -115.1 ps
==================  ==========  ==========  =========  ==============================================

The first row is main's sources before the change. ``1baa40940b86`` holds the
one-hot pop, the FIFO pointers and the per-lane next state, and its paths
from the front FIFO pointers through the heads' retire check still failed.
``db99e39dc7de`` adds the head registers and the retiring group's count with
and without a pop, ``c89b06ccc78f`` the strand's used flags with and without
a pop, ``519f50e1160e`` the window's discard reasons, and
``01527d8e9493`` the one-hot head groups, which is this release. On
``519f50e1160e`` the paths from the head registers through the retire
check, the window's refill and the pop failed into the strand's retired
counts (``dead_r``, -177.7 ps at 219 endpoints), the release queues
(``u_release``, -127.4 ps), the strand's used flags (-88.8 ps) and the list
counts (-68.0 ps). On ``c89b06ccc78f``, which differs only in the window's
event register, none of them failed, which shows again how far a group moves
between nearly equal sources. On ``01527d8e9493`` no path from the head
registers or the group epochs fails. The retired counts still miss, by
115.1 ps at 333 endpoints, on paths from ``i_commit`` through the window's
pop and the retiring group's count. Inside this logic only the refill read
(``fill_head_r``, -12.8 ps) and the descriptor RAM's write data
(-8.6 ps) fail besides. A version that also passed the retired head's group
to the strand as a one-hot vector gave -314.6 ps, -49 ps estimated and
1,385 failing endpoints (``eb499f6abe84``), with ``i_commit`` to ``dead_r``
at -148.2 ps and the strand's counts from the push at -113.4 ps, so it was
not kept. The worst paths of the port on
``01527d8e9493`` start in the input buffer's write and read sides
(``u_wr``, ``u_rd``) and end in the verdict reserve (``u_credit``), outside
this logic.

The receive data and the input buffer's credit and free counts were changed
after that run, and every change keeps the buffer's and the receive link's
outputs cycle for cycle. The receive link encodes the held beat and registers
its check bits beside the data, so the cell macros take their write data from
a register. The free cell total is registered in the free maps, and the bank
ranking compares each pair of banks once. The verdict reserve settles its
offers in the phase before the grant. The counts that a rewind's decision
reaches are worked out for both decisions, and the judged packet's hold, take
and fit for every data VL, so the decision and the judged VL pick last. On
sources digest ``7118cc698bbf``, which hold these changes and none of the
lane queue's or the transmit link's made beside them, ``make synth-unit
UNIT=iw_port`` misses by 218.1 ps (46 ps estimated) with 1,474 failing
endpoints, worst from ``i_commit`` into the stranded-packet state. The write
data, the pool count and the free counts no longer fail, and 124 endpoints
fail in the verdict reserve's counters:

============================  =========================  =========  ==========
Start                         End                        Endpoints  Slack (ps)
============================  =========================  =========  ==========
``u_ibuf.u_wr.tail_r``        ``u_credit.lent_r``        9          -127.0
``u_credit.free_lane_r``      ``u_credit.promised_r``    23         -121.3
``u_credit.free_lane_r``      ``u_credit.debt_r``        66         -103.6
``u_credit.lent_r``           ``u_credit.promised_r``    3          -89.0
``u_credit.phase_r``          ``u_credit.limit_part_r``  10         -75.3
``u_rx_link.u_frame.r_lane``  ``u_credit.short_r``       2          -14.4
``u_credit.lent_r``           ``u_credit.debt_r``        11         -13.2
============================  =========================  =========  ==========

These paths run through ripple adders of the returned cells, the debt and the
short credit, and they moved by up to 190 ps between runs of nearly equal
sources. Three further changes that keep every cycle were synthesized on top
of these sources and not kept, because their runs gave worse figures in these
groups:

==================================================  ================  ==========
Change                                              Sources digest    Worst in
                                                                      these
                                                                      groups (ps)
==================================================  ================  ==========
The credit check of every VL made ahead of the      ``6e522297de87``  -250.4
lane's pick, and the cells set aside taken from
the store that a stored packet would make
The shared grant picked in the phase before the     ``9024516617a9``  -286.3
grant
The shared grant picked ahead, and the promise      ``940179816a88``  -331.0
summed with either payment of short credit
==================================================  ================  ==========

The port reset is registered in 15 copies (``port_rst_r``), which carry the
attribute ``keep``, and the netlist holds every copy as a register of its
own. Their leaf loads, counted in the netlist behind the inverters and
buffers of each copy, are these:

========================  ==========  ==============================================
Copy                      Leaf loads  Loads
========================  ==========  ==============================================
``RST_RX`` (bit 0)        6           Reset of the receive link, and ``o_port_rst``
                                      for the allocator and the error monitor
``RST_LOOKUP`` (1)        10          Reset of the lookup, and its discard events
``RST_BUF`` (2)           1,048       The gates of ``o_xb_data``, ``o_xb_sb`` and
                                      ``o_xb_valid`` (1,035), and the reset of the
                                      input buffer
``RST_WINDOW`` (3)        300         Reset of the window's registers, and its pop
``RST_TX`` (4)            6           Reset of the transmit link, and ``o_tx_valid``
``RST_FREE`` (5)          10          The window's discard events, and its free to
                                      the input buffer's release queues
``RST_OFFER`` (6 to 14)   5 each      One lane's request valid flag in ``o_req`` and
                                      its four bits of ``o_slot_live``
========================  ==========  ==============================================

The paths from the copies to ``o_req`` and ``o_slot_live`` meet the clock
with 404.7 ps to spare by the timing report. None of them is among the
estimate's latest paths from a register to an output, the latest of which
leaves 29.8 ps (``o_slot_gen``).

The table of units
and the paths below come from the run on ``c1faad932a5b``, which lacks the
lane queue's refill mask during a removal and the urgent queue for retired
heads whose verdicts are still to come. That run missed by 477.6 ps (154 ps estimated, 5,403 failing
endpoints, 228,209 cells). Its failing endpoints fall into these units:

==================  =========  ==========  ==================================================
Unit                Failing    Worst       Worst group
                    endpoints  slack (ps)
==================  =========  ==========  ==================================================
``u_ibuf``          4,788      -477.6      ``u_wr.tail_r`` to ``u_credit.lent_r``
``u_tx_link``       28         -382.9      ``g_replay.u_replay.cum_add_r`` to
                                           ``g_replay.u_replay.cum_tail_r``
Port outputs        1          -104.2      ``i_link_up`` to ``o_tx_valid``
``u_rx_link``       25         -102.9      ``i_cfg`` to ``u_verdict.nak_timer_r``
``u_fwd_table``     448        -87.8       ``i_ft_rd_index`` and ``i_ft_wr_index`` to the
                                           address pins of the table macros
``u_order_window``  113        -83.9       ``i_commit`` to ``g_lane[1].u_lane.req_r``
==================  =========  ==========  ==================================================

The worst path runs from the writer's verdict pipeline (``u_wr.tail_r``) into
the verdict reserve's count of lent cells (``u_credit.lent_r``), 61 cells
deep, through the debt of each data VL, the cells that pay it and the sum
over the VLs. The estimate's latest path ends there too (-154 ps, from
``u_credit.free_lane_r``). The reserve's other counters fail from the pool
count (``short_r`` -360.0 ps, ``limit_part_r`` -323.0 ps) and from the global
reset (-322.4 ps). These paths do not pass through the logic that removes
dropped packets, and the run on the sources before that logic (digest
``175a28e5292a``) gave -454.8 ps on the same group.

Of the input buffer's endpoints, 3,887 start at ``i_commit`` and pass through
the window's pop into the lane queues (``u_laneq.count_r`` -351.3 ps,
``last_r`` -264.1 ps, ``front_r`` -191.9 ps) and the stranded-packet state
(``u_strand.count_r`` -341.4 ps). The removal also writes the lane counts and
list tails. On the sources before it, the same start reached ``count_r`` at
-62.2 ps and ``last_r`` met the clock. A window run with a tight output delay
on the pop, made only for this measurement on sources digest
``0f9e074f4511``, gave the pop by about 564 ps and the pop lane by about
1,012 ps, inside the budget that the buffer's own run assumes. The other
groups of the buffer start at the receive link's data for the cell macros
(-257.5 ps), at the free counts (``u_free.count_vis_r`` to ``u_wr.best_r``,
-236.6 ps) and at the global reset (-203.2 ps into the write masks of the
freer queues' macros). The forwarding table's address inputs come from the
register file and keep the budget, because they have not been traced.

Paths through the dropped-packet logic
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The paths of the removal from a lane's tail, the freer's take and its two
queues, and the window's marks were reported from and to their registers and
macros, in a run of the same synthesis with added path reports whose netlist
is identical to that of the target. Names are those inside ``u_ibuf``, and
the window's registers are inside ``u_order_window``. The worst paths are
these:

============================  ===================================  =====================================  ==========
Logic                         Start                                End                                    Slack (ps)
============================  ===================================  =====================================  ==========
Removal from a lane's tail    ``u_laneq.last_lane_r``              ``u_laneq.fill_head_r``                -322.1
Removal from a lane's tail    ``u_laneq.last_lane_r``              read slot register of the list         -263.1
                                                                   macros
Removal from a lane's tail    ``u_laneq.last_lane_r``              ``u_laneq.count_r``                    -160.4
Removal from a lane's tail    ``u_laneq.last_lane_r``              read address of the descriptor and     -140.5
                                                                   list macros
Freer queues                  ``i_rst_n``                          write masks of the queue macros        -203.2
Freer queues                  ``u_wr.arrival_r``                   urgent queue macros                    -76.9
Freer queues                  window's ``free_head_r``             ordinary queue macros                  -64.0
Freer frees                   read row of the walk link macros     ``u_free.count_r``                     -5.2
Freer take                    read row of the walk link macros     ``u_walk.fr_cell_r``                   +330.2
Window marks                  ``i_commit``                         ``g_lane[*].u_lane.bad_r``             +160.6
Window marks                  ``bad_head_r``                       ``g_lane[*].u_lane.req_r``             +376.5
============================  ===================================  =====================================  ==========

The removal tests the list count of the removed packet's lane, which a
16-way select by ``last_lane_r`` picks, and keeps that lane out of the
refill pick. The refill's read address then drives the list macros' pins
before layout buffers them, and the last cell takes 656 ps. In the same run
the refill's own lane register (``fill_lane_r``) reaches ``fill_head_r`` at
-27.5 ps, so the removal's test adds about 300 ps to this path. 131
endpoints fail from ``last_lane_r``.

The freer queues' macros are written under a decode of the pushes whose last
cell drives 15 macro pins and takes 572 ps. The window's free goes to the
urgent or the ordinary queue by its head's bad flag, which ``free_head_r``
selects from 1,024 bits, and by whether its verdict is still to come. 186
endpoints of the freer queues fail, 150 of them from the global reset. The
freer takes its next packet with 330.2 ps to spare, and no path into its
registers has less than +104.9 ps. The window's marks add no failing
endpoint, and the window's own run on those sources was as before. The
estimate lists none of these paths among its latest.

After the verdict reserve's paths, the estimate's latest ran from the
port's reset register to the window's requests and live flags (-116.6 ps).
Synthesis joined the five copies of the port reset register into one,
because they always hold the same value, so one register drove every reset
of the port. A run with the copies kept apart by the attribute ``keep``
still missed these outputs by 108 ps by the estimate, because the window's
own copy also resets all of the window's registers. The next were
``i_link_up`` to ``o_tx_valid`` (-44.7 ps), the global reset into the
reserve's limits (-37.3 ps) and ``i_st_sb`` to ``o_st_pop`` (-35.6 ps).

Earlier runs of the same target give the changes:

========================  ===========================  ==========  ==========  =========  ==========
Sources (digest)          Port constraints             Worst       Estimated   Failing    Cells
                                                       slack (ps)  slack (ps)  endpoints
========================  ===========================  ==========  ==========  =========  ==========
``fe6eee70f8bd``          earlier file                 -454.2      -42         6,435      203,097
``fe6eee70f8bd``          boundary figures above       -620.5      -104        5,468      201,645
``0f9e074f4511``          boundary figures above       -385.2      -142        3,453      201,528
``46fa53672792``          boundary figures above       -396.6      -93         1,629      200,599
``b6d21eb4ad8a``          boundary figures above       -407.4      -105        2,888      201,364
``175a28e5292a``          boundary figures above       -589.3      -124        5,232      226,081
``0d7ec68865eb``          boundary figures above       -445.4      -124        5,178      224,530
``f2ffbb4fffe3``          boundary figures above       -427.0      -111        4,925      226,365
``02859bd51c4e``          boundary figures above       -487.5      -133        5,785      230,037
``c1faad932a5b``          boundary figures above       -477.6      -154        5,403      228,209
``3dae30295d9b``          boundary figures above       -465.4      -119        4,929      230,504
``9a231c4ee1c4``          boundary figures above       -499.0      -162        4,561      229,291
``82dfa979fd46``          boundary figures above       -385.1      -103        4,216      230,467
``4546bc88938b``          boundary figures above       -359.8      -103        4,380      231,830
``fe4c6c59e7da``          boundary figures above       -319.6      -117        2,755      230,704
``7484aab4f44f``          boundary figures above       -448.8      -41         1,769      230,526
``25677569f90f``          boundary figures above       -282.6      -48         1,261      232,937
``1866a3f9cf8b``          boundary figures above       -344.8      -48         4,707      233,376
``df8f6b13c37e``          boundary figures above       -349.0      -46         1,568      236,452
========================  ===========================  ==========  ==========  =========  ==========

The rows ``46fa53672792`` and ``b6d21eb4ad8a`` are the sources with the
whole start path merged, before and after the transmit link's changes to the
management length and the window counts (see Transmit link layer). The
target gives the same figures again on ``b6d21eb4ad8a``, with 35,790
registers and 183,930.3 µm² of cell area, so runs of the same sources repeat
exactly. Its worst path runs from the receive link's data into the buffer's
cell macros.

The rows from ``175a28e5292a`` to ``9a231c4ee1c4`` add the dropped-packet
changes one at a time. The sources ``175a28e5292a`` hold the window's marks, ``0d7ec68865eb`` add the freer's
take without a gap and its two queues, ``f2ffbb4fffe3`` double the verdict
reserve to 140 cells and pay its debt in the cycle of the drop,
``02859bd51c4e`` add the removal from a lane's tail and the writer's drop
decision at the lookup result, and ``c1faad932a5b`` pass the buffer's DISC_SEQ
through the port's owed count, and ``3dae30295d9b`` mask a lane's refill
in the cycle of any removal from registers alone, which takes the removal's
path into the refill pick from -322.1 ps to -92.8 ps, and ``9a231c4ee1c4``
send retired heads whose verdicts are still to come to the urgent queue. The
rows ``3dae30295d9b`` and ``9a231c4ee1c4`` differ by 33.6 ps at the worst path, which moved from the
writer's verdict pipeline to the global reset, about as much as runs of
nearly equal sources moved before. Against ``175a28e5292a``, the changes add 2,128
cells, 172 registers (34 in the lane queues, 87 in the second freer queue, 36
in the held packet count and 15 in the writer and the buffer), 672.8 µm² of
cell area (0.4%) and the second queue's two ``fakeregfile_128x64``. Most of
the growth since ``b6d21eb4ad8a`` came before them. The run on
``175a28e5292a`` missed worst from the global reset into the single freer
queue's macros (-589.3 ps), and with the freer's changes that path gave
-118.6 ps. The sources ``02859bd51c4e`` and ``c1faad932a5b`` differ only in
the port's DISC_SEQ merge, yet
``last_lane_r`` to ``u_laneq.first_r`` went from -291.7 ps to over +50 ps and
the walk's frees into the free counts from -211.1 ps to -5.2 ps. A group can
thus move by about 300 ps between nearly equal sources, and the figures of the
table of paths above are only a guide.

The rows from ``82dfa979fd46`` on take the worst paths of ``9a231c4ee1c4``
one change at a time, and the last two change the window:

- On ``9a231c4ee1c4`` the worst path started at the global reset
  ``i_rst_n``, which is timed at half the cycle as a chip input, and not at
  the port's registered copy. The input buffer gated the writer's beats, the
  window's pops and frees, the lane removals and the starts by its run flag,
  the global reset together with the registered port reset, so the reset
  stood at the head of the paths through the writer's admission and the
  never-written cells into the credit counters. In ``82dfa979fd46`` the buffer
  gates these events by the registered port reset alone, and the global
  reset only clears registers. Its paths into the credit counters no longer
  fail. Its paths into registers whose load logic it reaches, as a clear
  beside an enable, still fail in some runs: into the writer's bad and
  sequence flags by 104.3 ps on ``4546bc88938b``, and into the walker's
  ready flag by 8.4 ps on ``7484aab4f44f``.
- ``4546bc88938b`` sums the verdict reserve's payments for either decision of
  a rewind and without the judged packet's take, and adds both last. The
  worst path into the count of lent cells went from -374.5 ps, from the
  writer's verdict pipeline, to -325.2 ps, from the read engine, and other
  paths into the reserve's counters moved by up to 204 ps the other way, as
  on nearly equal sources before.
- ``fe4c6c59e7da`` writes the freer queues' RAMs from a register in the cycle
  after each push. The paths from the lane queues' group tags into the queue
  macros (-290.4 ps) no longer fail.
- ``7484aab4f44f`` gives the window's requests and live flags a sixth copy of
  the port reset register, and all six copies carry the attribute ``keep``,
  so synthesis no longer joins them. The estimate's paths from the reset
  register to the requests and live flags went from -116.8 ps to -23.2 ps.
  The worst path of
  the timing report moved from -319.6 ps to -448.8 ps in the verdict
  reserve's logic, which this change does not touch.
- ``25677569f90f`` chooses each lane's packet by urgency, the due slot and
  age in place of the rank.
- ``1866a3f9cf8b`` gives each lane's requests and live flags, and the
  window's discard events and free, copies of the port reset register of
  their own, and clears the lane choice's state by the chip reset alone. The
  estimate's path from the copy to the live flags (-8.5 ps on
  ``25677569f90f``) is no longer among its latest. The paths from
  ``i_commit`` through the window's pop into the lane queues' counts, which
  this change does not touch, went from -99.5 ps to -319.0 ps, and the
  failing endpoints that start at ``i_commit`` from 354 to 3,779.

The earlier file left the commit, the start, the output state, the time base,
the drain flags and the port reset at half the cycle.

On the earlier window, with the commit at half the cycle, the commit's paths
through the window's refill into the buffer's lane queues missed by 367.9 ps
and into the window's head-of-queue stamps by 318.3 ps. With the commit at
its real delay the stamps still missed by 441.5 ps, and 880 window endpoints
failed. A group's slack can move by several hundred ps between runs whose
constraints or sources differ in one unit only, as the global reset's path
into ``u_release.u_cmdq`` shows (-620.5 ps in the second run, -155.3 ps in
the third), so a figure of another unit taken from a port run is only a
guide.

No path into the write data of the input buffer's link, lane list or
descriptor macros fails any more. Three changes removed them:

- The walk link is written from a register a cycle after the writer gives it,
  so the writer's tail flag, which selects every field of a link write, and
  the link encoder end at that register. Readers wait a cycle longer for the
  links of a packet that is still being written. The 32-port latency test of
  ``make test`` (``latency.default``) still gives every packet the latency it
  had before, at most 33 cycles, where 40 are allowed.
- The lane list link is encoded ahead of its register, which changes no cycle.
- The descriptor's check bits are computed ahead of its register from every
  field but the group tag, and the tag's share is added in the write cycle,
  which changes no cycle either.

Before these changes the same target on this release's sources missed by
891.4 ps (222 ps estimated, 209,810 cells). Its worst path then ran from the
walker's item FIFO read pointer through the writer's bank choice and the link
encoder to the walk link macros, and the paths from the tail flag
(``u_ibuf.u_wr.tail_pend_r``) missed by 472.0 ps. With the first change alone
the port missed by 764.0 ps, from the lane list's registered link into the
list macros, and with the first two by 464.3 ps, from the registered
descriptor into the descriptor macros. In each of these paths the last cell
drives eight macro pins before any buffer is placed and takes about 1,400 ps.
An earlier run, on the sources before the replay and credit changes, missed
by 2,709.2 ps on the tail flag's path. The run before that, described below,
missed by 4,010.4 ps (205 ps estimated).

On the earlier sources, one port misses the clock. Its 6,722 failing endpoints
fall into 61 groups by start and end, and the worst are these:

=============================================  ============================  ==========
Start                                          End                           Slack (ps)
=============================================  ============================  ==========
``u_ibuf.arrival_r``                           write data of the lane        -1,218.3
                                               descriptor macros
``u_ibuf.arrival_r``                           write data of the lane link   -721.0
                                               macros
``u_lookup.s6_lkp_r``                          ``u_ibuf.u_strand.used_r``    -715.6
``i_port_rst``                                 write data of the walk link   -558.5
                                               macros
``i_drain``                                    ``u_ibuf.live_r``             -531.8
``i_cfg``                                      ``u_tx_link.u_credit``        -443.5
``i_xb_ready``                                 ``o_rd_done``                 -385.1
=============================================  ============================  ==========

The worst path runs from ``arrival_r`` through an inverter with a fan-out
of 32, three full adders and the SECDED encoder to the write data of the
eight rows of descriptor macros, in one cycle. On those sources the port reset
``i_port_rst`` reached most registers of the port without a register of its
own, and it and ``i_xb_ready`` reached outputs without a register, for which
the budget leaves no time. The port now registers the reset before any of its
units uses it, which no synthesis run has measured yet. The estimate, which
buffers the large fan-outs, misses the clock by 219 ps, on the path from
``i_cfg`` to ``o_st_pop``. These paths are known issues.

Ordering window
~~~~~~~~~~~~~~~

The window is timed alone with ``make synth-unit UNIT=iw_order_window``, under
``syn/iw_order_window.sdc``, which gives its ports the figures of its
neighbours (see the table of unit boundaries). On sources whose digest in
``summary.txt`` is ``519f50e1160e``, it meets the clock with 39.1 ps to spare
by the timing report and misses it by 7 ps by the estimate, with no failing
endpoint, 39,156 cells and 6,484 registers. The worst path of the timing
report runs from ``i_rst_n`` to the discard rotation (``bad_upper_r``), 8
cells deep. The estimate's latest path runs from ``i_offer_rst[2]`` through
one ``NOR2x1`` to ``o_slot_live[11]``. On ``db99e39dc7de``, before the window
kept only its own discard reasons, the run gave +68.7 ps and -18 ps, the
latter from ``i_free_rst`` to ``o_disc_evt``. On ``1866a3f9cf8b``, before the
one-hot pop, it gave +15.0 ps and -12 ps, with the worst path from
``i_commit`` through the refill choice to the encoded pop lane.

The outputs that the port reset clears in the cycle of a reset are gated by
copies of the port reset register that reach no register of the window. Each
lane's request valid flag in ``o_req`` and its four bits of ``o_slot_live``
take that lane's bit of ``i_offer_rst``, and ``o_free_valid`` and
``o_disc_evt`` take ``i_free_rst``. The reset arrives after
``register_delay`` and these outputs must leave by ``register_logic_delay``,
so 150 ps are left for one gate and the buffers of the reset's net. On
``1866a3f9cf8b`` the netlist built the three nets as follows. These counts
were not taken again on this release's sources, where ``i_free_rst`` gates
``o_free_valid`` and the five bits of ``o_disc_evt`` that the window owns.

========================  ==========  =============================  ==========
Input                     Leaf loads  Buffers                        Worst
                                                                     slack (ps)
========================  ==========  =============================  ==========
Each ``i_offer_rst`` bit  5           none, or one inverter before   +70.2
                                      one to four of the gates
``i_free_rst``            14          one ``INVx6``                  +70.6
``i_port_rst``            338         one ``INVx2`` before a         +63.8
                                      ``BUFx24``, and a ``BUFx8``
========================  ==========  =============================  ==========

The slacks are those of the timing report. The leaf loads of ``i_free_rst``
are the AND gates of ``o_free_valid`` and of 13 bits of ``o_disc_evt``, whose
other three bits are constant. Those of ``i_port_rst`` lead to the window's
registers and to the pop (``o_q_pop``), the only outputs
that it reaches. By the estimate, the path from ``i_free_rst`` through the
port buffer, the inverter and an AND gate takes 117 ps where 105 ps are left.
No path from ``i_offer_rst`` is among the estimate's latest paths between
ports. The lane choice's counts, urgent flags, order of urgency and priority
matrix (396 registers in the netlist) are cleared by the chip reset alone.

On ``7484aab4f44f``, with the rank in place of the lane choice, the window
missed by 1.2 ps, only on ``o_req`` and ``o_slot_live``.

On ``c1faad932a5b``, before the outputs had their own copy, the window missed
by 38.3 ps by the timing report and by 71 ps by the estimate, with 49 failing
endpoints, 37,798 cells and 6,215 registers. Its failing endpoints were
``o_req``, ``o_slot_live``, ``o_free_valid`` and ``o_disc_evt``, which the
window's one copy of the port reset cleared, on a net that also resets every
register of the window. Neither the lanes' rank of that time nor the
verdict's marks added a failing endpoint.

========================  ===========================  ==========  ==========  =========  ==========
Sources (digest)          Window constraints           Worst       Estimated   Failing    Cells
                                                       slack (ps)  slack (ps)  endpoints
========================  ===========================  ==========  ==========  =========  ==========
``ee5735874bf3``          ``iw_switch.sdc`` alone      -435.3      -377        2,005      35,693
``fe6eee70f8bd``          ``iw_order_window.sdc``      -77.8       -59         254        35,370
``0f9e074f4511``          ``iw_order_window.sdc``      -55.0       -79         36         36,290
``211733688c55``          ``iw_order_window.sdc``      -34.5       -72         58         37,020
``175a28e5292a``          ``iw_order_window.sdc``      -38.3       -71         49         37,798
``c1faad932a5b``          ``iw_order_window.sdc``      -38.3       -71         49         37,798
``7484aab4f44f``          ``iw_order_window.sdc``      -1.2        -49         26         37,933
``25677569f90f``          ``iw_order_window.sdc``      -21.1       -61         40         39,172
``1866a3f9cf8b``          ``iw_order_window.sdc``      +15.0       -12         0          39,231
``db99e39dc7de``          ``iw_order_window.sdc``      +68.7       -18         0          39,104
``519f50e1160e``          ``iw_order_window.sdc``      +39.1       -7          0          39,156
========================  ===========================  ==========  ==========  =========  ==========

With the port budget at every input, the first run missed mostly from the
port reset, the lane queue heads and the commit, which come from registers
inside the port or cross from the allocator after ``register_delay``. With
their real delays, 254 head-of-queue stamps (``head_time_r``) still missed
from ``i_commit``, through the refill rotation and the choice of the slot to
refill. The window was then rebuilt so that the logic is shorter while every
output keeps its cycle:

- A lane's free flag leaves out the commit of the cycle. The refill rotation
  is worked out without the commit and once for each lane that the commit
  could add, and the commit's lane picks the answer last.
- Every free slot takes the time stamp, refilled or not, and the next head is
  found among the slots that keep their packet, so the stamp enables do not
  wait for the refill. The stamp of an empty slot is never read.
- The refill's lifetime check forms now - arrival - lifetime in carry-save
  form and takes the carries of that sum, and of the wrap test, from prefix
  trees. Synthesis had built the difference and compare of ``age()`` as one
  ripple chain from the lane queue head, which missed by 29.8 ps. A form that
  took the difference and the compare each through its own prefix tree was
  turned back into such chains and missed by 108.4 ps, so it was not kept.
- Each lane takes its slots of the one-hot discard grant in place of an
  encoded lane and slot.
- The refill and discard rotations mark the indices at or above the grant
  with a prefix tree, and the grant and the next pointer both come from those
  marks. The shared round-robin arbiter's carry chain over the 36 discard
  requests had been built link by link.

The unit tests ``order_window`` and ``order_window_base`` pass on these
sources in both simulators (``make unit-order_window`` and the same with
``SIM=verilator``, seed 1). Two checks were run outside
the repository and are not part of ``make test``. For seeds 1 to 20 of both
testbenches, a monitor bound to the window recorded every output in every
cycle, and the records of the earlier and the rebuilt window were identical.
A SAT proof in Yosys showed the refill's lifetime check equal to
``age(now, arrival) >= lifetime`` for all 20-bit values.

Input buffer
~~~~~~~~~~~~

The input buffer (``make synth-unit UNIT=iw_ibuf``) was synthesized alone on
the sources of this release, before the last change to its lane queues. It misses the clock by 2,244.9 ps by the timing
report and by 402 ps by the estimate. Since the earlier port run, its lane
list writes are registered and encoded in the next cycle, its link RAM takes
its fields from a registered flag, the port reset reaches it from a register
of its own in the port, and the drain state is registered before the
stranded-packet groups.

The worst path of the timing report now runs from the registered descriptor
(``u_laneq.desc_stored_r``) through the SECDED encoder to the eight rows of
descriptor macros. Its cells are full adders that each drive eight macro pins
before any buffer is placed, and the estimate, which buffers them, does not
list it. The estimate's worst paths are these:

==========================================  ==============================  ==========
Start                                       End                             Slack (ps)
==========================================  ==============================  ==========
``i_wr_credits``                            ``o_wr_refused``                -401.8
``i_port_rst``                              ``o_xb_data``                   -276.8
``i_port_rst``                              ``reset_pend_r``                -242.4
``i_lkp``                                   ``u_strand.used_r``             -238.1
``halt_r``                                  ``u_credit.limit_part_r``       -219.8
``u_credit.pool_used_r``                    ``u_credit.limit_part_r``       -208.2
``u_laneq.front_tag_r``                     ``o_q_desc``                    -207.0
==========================================  ==============================  ==========

The paths from inputs are timed from half the cycle. In the port they start
at registers of the receive link, the lookup and the port's own reset, so the
unit figure is pessimistic for them. After the run the retire check was taken
off the descriptor output, which leaves it out of the path from
``front_tag_r`` to ``o_q_desc``. No run has measured that change. The paths
into the credit limits are not changed.

Registers
~~~~~~~~~

The registers meet the clock, with 284.4 ps to spare by the timing report and
1 ps by the estimate, on this release's sources. Each port's register block
works out its read select in the decode step from the registered address,
which holds between decode and read, so a read answers with the same data in
the same cycle as before. The previous release's sources missed by 2.9 ps
from the address register into the ports' read data (``rdata_r``). The
latest path by the estimate runs from the transmit queue's data register
through one inverter to ``o_mtx_data``. The paths from the registered APB address (``addr_r``) into the
management receive queue's slot registers and macros are gone, because the
queue applies ``MRX_POP`` in the cycle after its write.

Layout
------

Every block of the switch is placed and routed on its own, from the netlist
of its synthesis, by the team's router under the stock
OpenROAD-flow-scripts of ``$FLOW_HOME`` on the platform ``asap7``. A layout
meets the requirements when every net is routed, the router leaves no
violation, and no setup or hold slack is negative at the slow corner (``WC``,
SS, 0.63 V, 100 C) or the fast corner (``BC``, FF, 0.77 V, 25 C) at 2,222 ps,
with a minimum and a maximum delay on every port bit. The constraints are
those of synthesis, so a layout eases nothing that synthesis was held to.

Running the layouts
~~~~~~~~~~~~~~~~~~~

``make pnr`` lays out every block of ``PNR_BLOCKS`` one after another, then
runs the checks of the routed netlists (``PNR_CHECKS``), prints a table of
all blocks and fails if any block or check failed. You lay out one block
with ``make pnr-block``::

    make pnr-block BLOCK=iw_regs

Each block is first synthesized again into ``build/pnr/<block>/syn/``, with
the settings and the SDC file of ``make synth-unit`` for its module. A block
that misses its timing in synthesis is still laid out, because the layout's
own checks decide. The layout then runs on 4 threads (``PNR_CORES``), waits
for memory like the tests, and is stopped after 3,600 s (``PNR_TIMEOUT``).
The block's folder holds these files:

====================  ========================================================
File                  Contents
====================  ========================================================
``summary.txt``       The figures of the table below, the result, and each
                      reason for a failure
``final.v``           Routed netlist, for the equivalence and gate-level
                      checks
``flow.log``          Log of the whole flow
``time.txt``          Wall time, CPU time and peak memory of the flow
``flow/``             The flow's results, logs and reports
``syn/``              The synthesis run, as in ``make synth-unit``
====================  ========================================================

A block fails when the flow stops with an error or at the time-out, when a
report is missing or a figure cannot be read from it, when a net has no
wire, when the router leaves a violation, when a port bit lacks a minimum or
a maximum delay, and when a setup or hold slack is negative at either
corner. The slacks are read after routing, from the parasitics that the flow
extracts from the routed wires.

Blocks
~~~~~~

The requirements let a block of over 40,000 cells be laid out at a reduced
size or unit by unit, as long as every unit is laid out. The register file
and the monitor are laid out whole at 32 ports, the port unit by unit, and
the crossbar and the allocator at 8 ports:

=======================  ===================  ========  =====================================
Block                    Module               Ports     Why this size
=======================  ===================  ========  =====================================
``iw_regs``              ``iw_regs``          32        Whole
``iw_err_mon``           ``iw_err_mon``       32        Whole
``iw_rx_link``           ``iw_rx_link``       (one)     Unit of the port
``iw_tx_link``           ``iw_tx_link``       (one)     Unit of the port
``iw_lookup``            ``iw_lookup``        32        Unit of the port
``iw_fwd_table``         ``iw_fwd_table``     (one)     Unit of the port
``iw_ibuf``              ``iw_ibuf``          32        Unit of the port
``iw_order_window``      ``iw_order_window``  32        Unit of the port
``iw_xbar_8port``        ``iw_xbar``          8         1.65 million cells at 32 ports
``iw_sw_alloc_8port``    ``iw_sw_alloc``      8         2.85 million cells at 32 ports
=======================  ===================  ========  =====================================

The port is laid out unit by unit, because whole, with 233,376 cells and 116
memory macros, it ran for 36 minutes at 5.8 GB and the router left 6,141
violations, most of them at the macros' pins. Its units hold the same macros
and show the same fault in minutes. A path between two units of the port is
then timed in two halves under the boundary figures above, as in synthesis,
and not as one path. The worst path of the port's synthesis, from the
receive link's data register into the input buffer's cell macros
(-344.8 ps), is such a path. You can still lay out the whole port with
``make pnr-block BLOCK=iw_port``.

The crossbar and the allocator keep every kind of path at 8 ports, but their
selects and arbiters over all ports are narrower than at 32, so a pass at 8
ports does not show that 32 would pass. The allocator misses the clock by
1,836.8 ps in synthesis even at 8 ports.

Floorplan and flow settings
~~~~~~~~~~~~~~~~~~~~~~~~~~~

One configuration, ``syn/layout/config.mk``, serves every block, and it
changes a setting for a named block only where the default cannot work. The
OpenROAD commands of the checks are in ``syn/layout/checks.tcl``, which the
flow runs after its final report.

==============================  ==============  ==============================================
Setting                         Value           Reason
==============================  ==============  ==============================================
``CORNERS``                     ``WC BC``       Setup and hold at both corners
``CORE_UTILIZATION``            45%             Room for the buffers of timing repair and the
                                                clock tree, and for routing
``PLACE_DENSITY_LB_ADDON``      0.20            Cells are spread above the least density, so
                                                repair finds room beside its paths
``MACRO_PLACE_HALO``            2 um            No standard cell within 2 um of a macro
``PLACE_PINS_ARGS``             a pin a track   The crossbar and the port have over 28,000
                                                port bits, more than every second track of
                                                their die holds
``HOLD_SLACK_MARGIN``           10 ps           Repair works on the wires of global routing,
                                                and the routed wires differ from them
``SETUP_SLACK_MARGIN``          0 ps            Repair aims for no negative setup slack
``CORE_UTILIZATION``,           18%             The die is sized by the 27,639 port bits,
``iw_regs``                                     which need a perimeter of 1,327 um
``DIE_AREA``, ``iw_lookup``     310 x 310 um    The die is sized by the 20,644 port bits,
                                                which need a perimeter of 991 um, where the
                                                cells alone make a die of 36 um
``TNS_END_PERCENT``,            5%              Repair takes the worst path and the worst 5%
``iw_xbar_8port``,                              of the failing endpoints, because the repair
``iw_sw_alloc_8port``                           of all 9,203 in the crossbar was still running
                                                after 40 minutes
==============================  ==============  ==============================================

The settings ease no constraint. A die that is sized by its pins makes the
wires and the clock tree of its block longer, so it can only cost slack.

Checks of the routed netlists
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The equivalence and gate-level checks of each routed netlist plug into
``make pnr`` through these Makefile variables:

=========================  ===================================================
Variable                   Meaning
=========================  ===================================================
``PNR_BLOCKS``             Names of the blocks, in the order they run
``PNR_TOP_<block>``        Module of the block
``PNR_PARAMS_<block>``     Parameters of the block (``NAME=VALUE``), empty at
                           full size
``PNR_CHECKS``             Make targets that run after every layout:
                           ``pnr-eq-all``, ``gate-reset`` and ``gate-test``
=========================  ===================================================

Each block's routed netlist is ``build/pnr/<block>/final.v``, with the
module named in ``PNR_TOP_<block>`` at the top. ``make pnr`` runs the targets
of ``PNR_CHECKS`` with ``make -k`` once every block has been laid out, and
fails if one of them fails.

Results
~~~~~~~

Each row is the layout of ``make pnr-block BLOCK=<block>`` on sources
digest ``1866a3f9cf8b``, the previous release's, with the settings above, on
a shared 8-core machine. None was run again on this release's sources.
Slacks are in ps, the worst path of each corner after routing, and the
memory is the peak of the largest process of the flow.

=====================  =======  =======  ==========  ======  ======  ======  ======  =====  =====  =====
Block                  Result   Cells    Router      Setup   Setup   Hold    Hold    Wall   CPU    Peak
                                         violations  WC      BC      WC      BC      (s)    (s)    MB
=====================  =======  =======  ==========  ======  ======  ======  ======  =====  =====  =====
``iw_regs``            failed   357,813  0           -206.0  +67.2   +47.2   -8.5    1,112  1,559  4,210
``iw_err_mon``         passed   172,012  0           +177.2  +641.3  +67.9   +29.2   335    483    2,027
``iw_rx_link``         passed   34,730   0           +125.1  +273.9  +54.2   +19.7   126    153    603
``iw_tx_link``         failed   116,655  251         -146.2  -101.4  +51.8   +9.6    610    638    2,080
``iw_lookup``          failed   17,609   0           -89.8   -45.0   +72.2   +28.7   146    161    941
``iw_fwd_table``       failed   -        4,069       -       -       -       -       147    161    549
``iw_ibuf``            failed   -        2,971       -       -       -       -       2,081  2,563  3,532
``iw_order_window``    passed   51,793   0           +24.7   +87.5   +67.7   +19.6   285    294    835
``iw_xbar_8port``      failed   542,282  0           -158.7  +374.3  -330.4  -222.8  3,537  4,491  6,719
``iw_sw_alloc_8port``  not run  -        -           -       -       -       -       -      -      -
=====================  =======  =======  ==========  ======  ======  ======  ======  =====  =====  =====

The port's memory macros are the one fault of routing. Every pin of the
platform's macros is on M4 along the macro's left edge, 0.144 um apart, and
the flow's macro placer set the macros 1.5 to 4 um apart. The router's
violations lie at those pins, and it reports them as pins hemmed in by
obstructions or supply wires. In the forwarding table a halo of 10 um left
the placer's spacing as it was (3,421 violations against 4,069), and rows of
macros placed with a channel of 10 um on their pin side left 4,258, so
neither is in the configuration.

Every block that reached the end of the flow has every net routed. The
failures are these:

- ``iw_regs`` misses setup at the slow corner by 206.0 ps, from the
  management transmit queue's data registers to ``o_mtx_data``. The clock
  tree reaches those registers 444 ps after the clock port, where
  ``register_delay`` allows for 253 ps, so the ports would see the output
  late. The die that its pins need (415 um) makes the tree deeper than the
  estimate of synthesis. Hold misses at the fast corner by 8.5 ps, from
  ``u_mrx.beat_data_r`` into a macro of the management receive queue, which
  the repair left because its buffers cost setup that it could not win back.
- ``iw_tx_link`` keeps 251 routing violations at the pins of its replay
  macros, and misses setup by 146.2 ps at the slow corner and 101.4 ps at
  the fast one, from ``i_link_up`` to ``o_link_active_nxt``, the path that
  cannot meet its budgets (see Transmit link layer).
- ``iw_lookup`` misses setup by 89.8 ps at the slow corner and 45.0 ps at
  the fast one, from ``i_port_rst`` to ``o_lkp_valid``. The path has no
  register, and the lookup has no unit file of constraints, so both ends
  take half of the cycle and leave it no time.
- ``iw_fwd_table`` stopped at the extraction of parasitics, which refuses a
  layout with shorts (273 faults), after the router left 4,069 violations at
  the macros' pins, so no slack was read.
- ``iw_ibuf`` stopped at the extraction of parasitics (339 faults) after the
  router left 2,971 violations at the macros' pins, so no slack was read. It
  misses the clock by 1,088.9 ps in synthesis, from ``i_wr_data`` into the
  cell macros.
- ``iw_xbar_8port`` routes every net with no violation, but misses setup
  at the slow corner by 158.7 ps, from the staging heads' read pointer
  (``head_rd_r``) to ``o_col_data``, where the clock tree's latency is not in
  the estimate of synthesis. Hold misses by 330.4 ps at the slow corner and
  222.8 ps at the fast one, from ``i_row_sel`` to ``group_lane_r``, because
  the repair took back the buffers that cost setup. The run took 3,537 s of
  the time-out of 3,600 s.
- ``iw_sw_alloc_8port`` was not laid out to the end on this release, for
  want of time on the shared machine. It misses the clock by 1,836.8 ps in synthesis at
  8 ports, so ``make pnr`` fails on it.

What was not run
----------------

- The layouts of the Layout section were made on the previous release's
  sources (digest ``1866a3f9cf8b``) and were not run again on this
  release's, which change the allocator, the input buffer, the window, both
  link layers, the forwarding table and the registers. ``make pnr`` has
  never been run whole. Its blocks were laid out one at a time with
  ``make pnr-block``, and the 8-port allocator was stopped before the end.
- The netlist checks (Iwate-SW verification, "Netlist checks") ran on the
  netlists of those layouts and on syntheses made before this release's
  last RTL changes. Only the transmit link's synthesized netlist was run
  from unknown values again after its start and end flags were cleared at
  reset.
- The input buffer has not been synthesized alone since the changes to its
  lane queues, writer, free maps and credit counts.
- The ports of the port, the input buffer, the allocator and the monitor
  that are not in the table of unit boundaries have not been traced, and the
  crossing and gating figures are allowances until layout gives figures.
  The lookup has no unit file of constraints.
- The top level (``iw_switch``) has not been synthesized, so the link-up
  gating between the units is timed only through the figures above.
- Hold timing is not checked before layout.
