Synthesis and timing
====================

We synthesize every unit on its own with OpenROAD-flow-scripts (ORFS) on the
ASAP7 PDK and time the netlist with OpenSTA at the slow corner. The same
configuration takes one unit (the correlator lane) through placement and
routing. All ASAP7 figures are in picoseconds and square micrometres.

Running it
----------

``make synth UNIT=<top module>`` runs the ORFS synthesis step for that top and
then OpenSTA on the netlist. Without ``UNIT`` it builds ``msl_top``. It prints
one line per clock, for example::

   msl_sched clock core_clk: worst setup slack 524.3 ps, failing endpoints 0, reg-to-reg 1069.6 ps, cells 66436

The first slack covers every path including the ports. The reg-to-reg figure
leaves the port budgets out, because those are estimates until the top is
closed. The target fails if synthesis fails or if no timing report can be
read. Negative slack is printed but does not fail it.

``make pnr UNIT=msl_corr_lane`` runs the full ORFS flow to detailed route and
then prints whether the design routed, the DRC count, and WNS, TNS and the
number of failing endpoints for setup and hold at both corners. Parasitics
come from RC extraction of the routed wires.

Everything is written under ``build/syn/<unit>/``:

==========================  ==================================================
File                        Contents
==========================  ==================================================
``timing.rpt``              five worst setup paths per clock, three worst
                            hold paths, slew and capacitance violators
``worst_paths.tsv``         ten worst endpoints: slack, logic depth (cells),
                            start point, end point
``sta.log``                 OpenSTA log with the summary lines
``orfs_synth.log``          ORFS make output, the Yosys logs are under
                            ``orfs/logs/asap7/<unit>/base``
``orfs/results/...``        netlist ``1_2_yosys.v`` and the ORFS databases
``pnr_report.log``          the routed-design summary of ``make pnr``
==========================  ==================================================

Most of the synthesis time is spent in ABC. On a shared eight-core machine a
unit took from under a minute (``msl_sample_ring``) to about eleven minutes
(``msl_host``, 116,000 cells), and the top took about 24 minutes. The place-and-route steps use two threads,
which ``SYN_CORES`` can change.

Flow setup
----------

The configuration is ``syn/config.mk``. It selects the slang front end. With
``SYNTH_ARGS = -noabc`` the generic Yosys script skips ABC, and ORFS maps the
netlist with its own ABC pass at the end. ``ADDER_MAP_FILE`` is empty, so
adders are mapped by ABC as ordinary logic. The sources for a unit come from ``syn/files.sh``,
which expands the unit's file list after ``rtl/msl_pkg.sv`` and
``rtl/common.f``. A new top needs one line in its ``case`` table.

``MSL_ASAP7`` and ``SYNTHESIS`` are passed in ``VERILOG_DEFINES``. With
``MSL_ASAP7`` the RAM wrapper tiles the fakeram macros and the clock-gate
wrapper instantiates ``ICGx1_ASAP7_75t_R``. The macros are listed in
``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``, and ORFS blackboxes them in the
front end from their Liberty views.

===================  ============================  =========================
Macro                Used by                       Instances per unit
===================  ============================  =========================
fakeram7_2048x39     ``msl_sample_ring``           4
fakeram7_64x256      ``msl_sched``, ``msl_meas``,  2, 1, 1, 1
                     ``msl_loop_engine``,
                     ``msl_data``
fakeram_256x64       ``msl_corr_lane`` (code       1
                     memory)
fakeram_32x46        ``msl_loop_engine`` (delay    26
                     rings)
===================  ============================  =========================

Two corners are defined for place and route: WC (slow, the default for
optimization) and BC (fast, for hold). Each corner reads the standard-cell
NLDM libraries plus the macro libraries. ``make synth`` times at WC only.

Note that Yosys ABC can hang when ``TMPDIR`` is a long path, so both targets
run ORFS with ``TMPDIR=/tmp``.

Constraints
-----------

``syn/constraint.sdc`` serves every unit and the top.

=================  ==========  ===============  ==============================
Clock              Period      Port             Notes
=================  ==========  ===============  ==============================
``core_clk``       2220 ps     ``clk_i`` or     450 MHz
                               ``core_clk_i``
``fe_clk``         31250 ps    ``fe_clk_i``     32 MHz, only where the port
                                                exists
=================  ==========  ===============  ==============================

The two clocks are asynchronous (``set_clock_groups -asynchronous``). The only
crossing is the sample FIFO with its synchronizers, so no path between the
domains is timed.

Every input and output gets its own ``-max`` and ``-min`` delay. The maximum
is 30 % of the period of the clock that owns the port and the minimum is zero.
Ports whose names start with ``fe_`` belong to ``fe_clk`` when that clock
exists, all others to ``core_clk``. A combinational path straight from an
input to an output (for example a grant) therefore has 40 % of the cycle.

The reset ports and ``test_mode_i`` are false paths. We also turn off
recovery and removal checks in the synthesis timing run. The reset nets are
unbuffered until placement, and their slew would otherwise hide the data
paths. Clocks are ideal with no uncertainty, and ASAP7 has no wire-load
model, so synthesis slack is optimistic. A unit that only just meets timing
here will probably fail once it is placed.

Place and route
---------------

Only the lane has a floorplan so far.

====================  ==============================
Setting               Value
====================  ==============================
``DIE_AREA``          0 0 160 160
``CORE_AREA``         10 10 150 150
``PLACE_DENSITY``     0.60
``MACRO_PLACE_HALO``  2 2
====================  ==============================

The core is about 19,500 µm² against 7,720 µm² of cells and macro, so
utilization starts near 40 % and leaves room for the buffers that timing
repair adds. ``GDS_ALLOW_EMPTY`` matches the fakeram macros, which have no
layout.

Results
-------

All figures below were measured on the RTL as committed when the run was
made. Cell counts include the macros. Slack is at WC with ideal clocks.

.. list-table::
   :header-rows: 1

   * - Unit
     - Make target
     - Cells
     - Area (µm²)
     - Worst setup slack (ps)
     - Reg-to-reg slack (ps)
     - Failing endpoints
   * - ``msl_corr_lane``
     - ``make synth UNIT=msl_corr_lane``
     - 51,738
     - not recorded
     - 397.1
     - 892.1
     - 0
   * - ``msl_sched``
     - ``make synth UNIT=msl_sched``
     - 66,436
     - 10,935
     - 524.3
     - 1069.6
     - 0
   * - ``msl_loop_engine``
     - ``make synth UNIT=msl_loop_engine``
     - 200,375
     - 35,750
     - 401.7
     - 740.1
     - 0
   * - ``msl_meas``
     - ``make synth UNIT=msl_meas``
     - 7,363
     - 2,564
     - 890.7
     - 1442.0
     - 0
   * - ``msl_data``
     - ``make synth UNIT=msl_data``
     - 25,614
     - 5,229
     - 1038.3
     - 1126.6
     - 0
   * - ``msl_acq``
     - ``make synth UNIT=msl_acq``
     - 341,314
     - 62,424
     - 366.6
     - 819.6
     - 0
   * - ``msl_sample_ring``
     - ``make synth UNIT=msl_sample_ring``
     - 1,522
     - 13,612
     - 752.7
     - 1499.7
     - 0
   * - ``msl_fe_port``
     - ``make synth UNIT=msl_fe_port``
     - 9,115
     - 1,296
     - 1139.6 (core), 21845.0 (fe)
     - 1641.4 (core), 29556.8 (fe)
     - 0
   * - ``msl_dma_writer``
     - ``make synth UNIT=msl_dma_writer``
     - 51,426
     - 7,160
     - 542.1
     - 1169.6
     - 0
   * - ``msl_host``
     - ``make synth UNIT=msl_host``
     - 116,074
     - 16,271
     - 829.1
     - 1380.6
     - 0
   * - ``msl_pwr``
     - ``make synth UNIT=msl_pwr``
     - 9,925
     - not recorded
     - 43.4
     - 1002.7
     - 0
   * - ``msl_sched_prop``
     - ``make synth UNIT=msl_sched_prop``
     - 109,154
     - 14,991
     - 580.0
     - 580.0
     - 0
   * - ``msl_top``
     - ``make synth``
     - 345,813
     - 66,899
     - 41.0 (core), 21845.0 (fe)
     - 41.0 (core), 29432.8 (fe)
     - 0

The lane row is from the RTL after its stage-5 split (masks and products
registered ahead of tree-shaped sums, code-generator step selected last). Its
worst path now runs from the ``code_gen_cfg_i`` port to the code-memory
address. Before that change the lane had 56.4 ps (53,187 cells), and the
``msl_top`` row and the place-and-route figures below were measured on that
earlier lane, before the loop filters, acquisition and data extraction were
added, and the top has not been synthesized with them. Every unit meets
450 MHz at synthesis. The top then contained the nine macros and the lane
clock gate (``ICGx1_ASAP7_75t_R``), and its ten worst paths were all inside
the lane.

The ``msl_pwr`` row was measured before the last sequencer changes (the
wake-request fixes, the front-end enable at ``Bon`` and the drain check before
OFF). Its worst path is a deliberate combinational one from ``write_block_i``
to ``ring_write_hold_o``, so that the first word of block ``Bon + 1`` is
written, and at the top it joins the ring's own paths, which has not been
timed. The ``msl_sched_prop`` row is for four quotient bits per divider stage
(latency 18). Most of its area is the delay rings that carry the untouched
context fields and its six multipliers, which is large for a unit that works
only at a wake or a rate switch. ``msl_rate_switch`` has not been synthesized.

The loop-engine row is from the closed-loop engine. Its pipeline registers were
first written as unpacked arrays, which Yosys inferred as memories above the
flow's 4,096-bit limit, so they are now packed arrays and synthesize as
flops.

The lane is the one to watch. Its worst path runs from the stage 4 word registers (``s4_q``, the chip offsets
and ``s4_to_end_q``) through the tap epoch compare (``rel``), the before and
after masks and the 16-term masked sum of wiped products into
``s5_before_q``. It has about 40 cells of logic depth and only 56 ps to spare
before any wire or clock skew is added. In the top the same stage is worst,
from ``s4_q`` to ``s5_after_q`` (41 ps) and from a context field of
``job_q``, which seeds ``acc_rel`` on the first word, to ``s5_before_q``.
Splitting the mask compare from the masked sum, or summing the 16 products as
two registered halves, would give the placed design its margin back.

In the other units the worst paths start or end at ports, for example
``start_i`` to ``start_ready_o`` in the loop engine, a combinational
feed-through that uses two port budgets at the top.

What has been run
~~~~~~~~~~~~~~~~~

The README should describe the implementation status in these terms. Each of
the eight unit tops was synthesized on its own with ``syn/config.mk`` and
``syn/constraint.sdc`` as committed (slang front end, ASAP7 RVT cells, WC
timing at 450 MHz) and met timing with ideal clocks. The full top
(``rtl/msl_top.f``) was synthesized flat the same way and also met timing,
before the loop filters, acquisition and data extraction were added.
Only the lane has been taken further, through CTS and global routing, and its
detailed routing has not finished. None of these figures
is sign-off timing, and nothing was run at the typical corner.

Lane place and route
~~~~~~~~~~~~~~~~~~~~

``make pnr UNIT=msl_corr_lane`` was run on the lane with its stage 5 split
and with the minimum port delays of ``syn/constraint.sdc`` (10% of the period
on core-clock ports). The figures below are from the ORFS stage logs under
``build/syn/msl_corr_lane/orfs/logs``, at WC. Parasitics are estimated from
placement before global routing and from the global routes after it.

=============================  ====================================================
Stage                          Result
=============================  ====================================================
CTS and repair                 no setup violation; 878 hold endpoints repaired
                               with 5,179 buffers
Global route and repair        no setup or hold violation, core_clk slack 422.8 ps,
                               no antenna violation
Detailed route                 not finished (half of the work done, 2,274
                               violations still open at that point)
=============================  ====================================================

An earlier run with a zero minimum port delay stopped in CTS, because the
resizer hit its buffer limit after inserting 12,120 hold buffers on inputs.
With an ideal clock at the port and about six buffer levels of insertion delay
at the flops, a zero minimum delay asks for a hold buffer on nearly every
input, which no neighbouring unit on the same clock tree would need.

Detailed routing has not finished, so there is no DRC count and no routed
slack at either corner yet.
