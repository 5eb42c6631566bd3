Iwate-SW synthesis
==================

The switch runs on one clock, ``i_clk`` at 450 MHz (2,222 ps), and its units
are synthesized one at a time against that clock with the slow-corner cells of
the ASAP7 PDK. A run gives the area, the cell count and the worst setup slack
of one unit, and lists every path that misses the clock. Nothing has been
placed or routed yet, so every figure here is an estimate made before layout.

Running synthesis
-----------------

``make synth`` synthesizes the whole switch at its full size of 32 ports, one
unit after another: the registers (``iw_regs``), the error monitor
(``iw_err_mon``), the crossbar (``iw_xbar``), one port (``iw_port``) and the
allocator (``iw_sw_alloc``) with its repeated modules kept. The switch is not
synthesized flat, because the allocator alone took 8.3 GB with its modules
kept and was stopped at 19.8 GB flat, and the crossbar took 4.6 GB, so the
32-port switch would not fit in the build machine's 24 GB. The 32 ports are
copies of one module that differ only in their port number (``PORT``), so
port 0 stands for all of them. The target prints the worst slack of each
unit, and it fails when a unit fails.

You synthesize one unit with ``make synth-unit``, naming the module in
``UNIT`` and, if you want other sizes, its parameters in ``UNIT_PARAMS``::

    make synth-unit UNIT=iw_xbar
    make synth-unit UNIT=iw_sw_alloc UNIT_PARAMS=NUM_PORTS=8

The sources are those of ``rtl/iw_switch.f``, and the constraints are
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
array to map. The macros' Liberty files (``lib/NLDM``) are read after the
cells', and their LEF files with the cell LEF. Their timing is that of the
platform's macros, which are placeholders (``fakeram``) and not a real
memory compiler's.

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
One port uses these macros:

=============================  ===============  ==============================
Memory                         Words x bits     Macros
=============================  ===============  ==============================
Input buffer cells, 2 banks    512 x 1,152      2 x 10 ``fakeram7_256x256``
Forwarding table, 4 banks      4,096 x 12       4 x 8 ``fakeregfile_128x64``
Lane descriptors               1,024 x 110      16 ``fakeregfile_128x64``
Lane links                     1,024 x 15       2 ``fakeregfile_128x64``
Walk links                     1,024 x 29       4 ``fakeregfile_128x64``
Start commands, 2 banks        512 x 15         2 x 1 ``fakeregfile_128x64``
=============================  ===============  ==============================

The registers' management receive queue (16 x 1,024 bits) takes 16
``fakeregfile_64x64``. The whole switch thus has 640 ``fakeram7_256x256``,
1,792 ``fakeregfile_128x64`` and 16 ``fakeregfile_64x64``.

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

Three units need settings of their own, in the Makefile:

- The crossbar keeps each staging FIFO (8 beats of 1,045 bits) in flops. That
  is past the 4,096 bits above which synthesis expects an array to be a RAM
  macro, so the limit is raised to 8,360 bits for ``iw_xbar``
  (``SYN_MEMORY_BITS_iw_xbar``).
- The transmit link layer of each port keeps a FIFO of 6 beats of 1,040 bits
  in flops, so the limit is raised to 6,240 bits for ``iw_port``
  (``SYN_MEMORY_BITS_iw_port``).
- The allocator's repeated modules (``iw_alloc_req``, ``iw_alloc_grant``,
  ``iw_alloc_accept`` and ``iw_vl_arb``) are each built once for all their
  places, and logic is not optimized across their ports
  (``SYN_KEEP_iw_sw_alloc``). A flat build of the 32-port allocator was
  stopped after it had used 19.8 GB of memory, which the build machine does
  not have to spare.

Constraints
-----------

``syn/iw_switch.sdc`` serves the top level and any unit that is synthesized
alone, because every unit has the ports ``i_clk`` and ``i_rst_n``. It uses
only commands that OpenROAD reads, so layout can take the same file.

==================  =========================  ======================================
Constraint          Value                      Ports
==================  =========================  ======================================
Clock ``i_clk``     2,222 ps                   ``i_clk``
Input delay, max    1,111 ps                   Every input but ``i_clk``
Input delay, min    20 ps                      Every input but ``i_clk``
Driving cell        ``BUFx2_ASAP7_75t_R``      Every input but ``i_clk``
Output delay, max   1,111 ps                   Every output
Output delay, min   -20 ps                     Every output
Load                3.9 fF                     Every output
==================  =========================  ======================================

The port delays are a budget. A signal that crosses from one unit to another
gets half the cycle in each, and it never changes within 20 ps of the edge,
which the clock-to-output time of the launching register covers. Note that a
path that runs from an input to an output without a register has no time
left under this budget. Such a path must be timed where both its ends are, in
the synthesis of the top level.

Because the switch is synthesized unit by unit, a path between two units is
timed in two halves, each in its own unit, from a register to the boundary
and from the boundary to a register. It counts as met when both halves meet
under the budget. The top level (``iw_switch``) adds only the link-up gating
between the units (an AND of the ports' init flags with ``i_link_up``, the
fatal flags and the port resets), which no unit run times. A unit whose output is driven
straight from a register leaves the rest of the cycle to the unit that reads
it, so the budget is pessimistic for such a path but never optimistic.

The reset is synchronous and reaches the registers only through their data
pins, so ``i_rst_n`` is timed as data, with the same delays as every other
input. Before placement only data pins are timed, and the design has no
asynchronous set or clear pin that would be left out. Synthesis builds the
reset's buffer tree, which layout builds again after placement.

The file holds no timing exception. One that is added must carry its reason.

Results
-------

Each unit was synthesized under the make target in the first column. The
worst slack is that of the timing report, with an ideal clock and nets not yet
buffered, and the estimated slack adds the wires, clock tree and buffers of
layout. The column "Sources" says whether the run read the sources of this
release or earlier ones.

==================================================================  ==========  ==========  ============  ===========
Make target                                                         Worst       Estimated   Cells         Sources
                                                                    slack (ps)  slack (ps)
==================================================================  ==========  ==========  ============  ===========
``make synth-unit UNIT=iw_regs``                                    +235.4      +31         191,370       this release
``make synth-unit UNIT=iw_alloc_queues UNIT_PARAMS=NUM_PORTS=8``    -165.9      -53                       this release
``make synth-unit UNIT=iw_port``                                    -396.7      -246        210,352       this release
``make synth-unit UNIT=iw_ibuf``                                    -2,244.9    -402        79,391        before the last lane queue and credit changes
``make synth-unit UNIT=iw_xbar``                                    +127.7      +7          1,891,762     before the commit-order starts
``make synth-unit UNIT=iw_err_mon``                                 +258.9      +51         134,928       previous release
``make synth-unit UNIT=iw_sw_alloc``                                -747.3      -554        3,330,511     before express chaining
``make synth-unit UNIT=iw_rx_link``                                 +138.0      +7          21,806        previous release
``make synth-unit UNIT=iw_tx_link UNIT_PARAMS=RETRY_EN=0``          -129.3      -86                       previous release
``make synth-unit UNIT=iw_tx_link``                                 -453.3      -166        62,489        this release
==================================================================  ==========  ==========  ============  ===========

The runs were made on a shared machine with a load of 40 to 75 on 8 cores.
``make synth`` was started on the sources of this release and ran the
registers and the monitor. Its crossbar run was stopped by the machine's lack
of memory, and the port and the 32-port allocator were then not run. The
crossbar was then synthesized alone, with a peak of 4.6 GB and 410 s of CPU
time. In that run the make target was stopped after synthesis had written
every report but before the summary, so its figures are read from the
reports (``results.rpt`` and the estimate). Its latest path by the estimate
runs from a staging FIFO's read pointer to a column's output data.

Allocator
~~~~~~~~~

The whole allocator was synthesized at 32 ports with its repeated modules
kept, on the sources before express chaining. It took 3,355 s and 5.4 GB at its peak, so it fits the build machine. Its 18,500
failing endpoints fall into 95 groups, and the worst are these:

=========================================  ===============================  ==========
Start                                      End                              Slack (ps)
=========================================  ===============================  ==========
``i_port_rst``                             ``u_queues.owner_r``             -747.3
``i_port_rst``                             ``u_queues.hold_r``              -725.5
``u_round.force_out_r``                    ``u_round.r1_rank``              -704.5
``i_port_rst``                             ``u_queues.in_cnt_r``            -697.9
``in_avail_r``                             ``u_round.r1_rank``              -619.4
``u_round.lane_ptr_r``                     ``u_round.r5_match``             -602.5
``i_exp_lane``                             ``u_commit.out_take_r``          -558.3
=========================================  ===============================  ==========

The port reset reaches the start and drop logic of the commit queues as it
arrives, and the forced matches decode their outputs in front of the request
stage. Driving the queues from the registered reset and registering the
forced outputs is the next step. The request stage and the two accept stages,
which miss by about 600 ps, have not been split.

One port
~~~~~~~~

On the sources of this release, one port misses the clock by 396.7 ps by the
timing report and by 246 ps by the estimate, with 2,078 failing endpoints and
210,352 cells. The worst groups by start and end are these:

=============================================  ============================  ==========
Start                                          End                           Slack (ps)
=============================================  ============================  ==========
``i_time``                                     ``u_order_window.g_lane[*]``  -396.7
                                               ``.u_lane.hoq_r``
``i_cfg``                                      ``u_tx_link.g_replay``        -383.7
                                               ``.u_replay.room_r``
``u_ibuf.u_laneq.front_tag_r``                 ``u_order_window.g_lane[*]``  -361.8
                                               ``.u_lane.expired_r``
``i_time``                                     ``u_order_window.g_lane[*]``  -328.5
                                               ``.u_lane.expired_r``
``i_xb_ready``                                 ``o_rd_done``                 -266.0
=============================================  ============================  ==========

The worst path runs from the time input, which the unit run times from half
the cycle, through the order window's adders to its head-of-queue timers. The
estimate's worst path runs from ``i_xb_ready`` to ``o_rd_done`` (-246.4 ps)
without a register.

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
``i_cfg`` to ``o_st_pop``. These paths are known issues. The port holds 20 ``fakeram7_256x256`` and 56 ``fakeregfile_128x64``,
as the table of macros above gives.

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

The registers meet the clock, with 235.4 ps to spare by the timing report and
31 ps by the estimate. The worst path now runs from ``i_mtx_done`` to the
valid flags of the management transmit queue (``u_mtx.valid_r``), 12 cells
deep. The paths from the registered APB address (``addr_r``) into the
management receive queue's slot registers and macros are gone, because the
queue applies ``MRX_POP`` in the cycle after its write.

What was not run
----------------

- ``make synth`` has not been run whole on the sources of this release, and
  the allocator, the crossbar, the monitor and the receive link layer have
  figures only from earlier sources (see the table).
- The transmit link layer with retry misses the clock only on paths from its
  input ports, which the unit run times from half the cycle. It has not been
  timed inside the port on this release's sources.
- The top level (``iw_switch``) has not been synthesized, so the link-up
  gating between the units is not timed.
- Nothing has been placed or routed, and no equivalence check has been run.
- Hold timing is not checked before layout.
