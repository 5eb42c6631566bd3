Iwate-SW synthesis
==================

The switch runs on one clock, ``i_clk`` at 450 MHz (2,222 ps), and its units
are synthesized one at a time against that clock with the slow-corner cells of
the ASAP7 PDK. A run gives the area, the cell count and the worst setup slack
of one unit, and lists every path that misses the clock. Nothing has been
placed or routed yet, so every figure here is an estimate made before layout.

Running synthesis
-----------------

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

Two units need settings of their own, in the Makefile:

- The crossbar keeps each staging FIFO (8 beats of 1,045 bits) in flops. That
  is past the 4,096 bits above which synthesis expects an array to be a RAM
  macro, so the limit is raised to 8,360 bits for ``iw_xbar``
  (``SYN_MEMORY_BITS_iw_xbar``).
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

The reset is synchronous and reaches the registers only through their data
pins, so ``i_rst_n`` is timed as data, with the same delays as every other
input. Before placement only data pins are timed, and the design has no
asynchronous set or clear pin that would be left out. Synthesis builds the
reset's buffer tree, which layout builds again after placement.

The file holds no timing exception. One that is added must carry its reason.

Results
-------

The crossbar was synthesized alone at its full size with
``make synth-unit UNIT=iw_xbar``.

=========================== ====================================================
Figure                      ``iw_xbar``, ``NUM_PORTS`` = 32
=========================== ====================================================
Timing at 2,222 ps          met
Worst slack                 +127.7 ps (ideal clock)
Estimated slack             +7 ps (with layout wires, clock tree and port buffers)
Critical path               ``i_row_valid[31]`` to the column occupancy counter,
                            14 cells
Cells                       1,891,762, of which 448,910 registers
Area                        292,795 um2
Run time                    170 s wall, 4.6 GB peak memory
=========================== ====================================================

Most of the crossbar's area is its 33 staging FIFOs of 8 beats in flops and
the two register stages of the column multiplexers.

What was not run
----------------

- The allocator (``iw_sw_alloc``) has not been timed on the sources of this
  release. A 32-port run with its repeated modules kept did not finish within
  the time available. An earlier revision of ``iw_vl_arb``, synthesized
  alone, missed the clock by 117 ps on the paths from its low-priority table
  to its ordering outputs. The module has changed since and was not run again.
- No other unit, and not the top level, has been synthesized with this flow.
- Nothing has been placed or routed, and no equivalence check has been run.
- Hold timing is not checked before layout.
