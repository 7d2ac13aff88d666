Synthesis and timing
====================

We synthesize the design hierarchically with OpenROAD-flow-scripts (ORFS) on
the ASAP7 PDK. Every unit instantiated in ``msl_top`` gets its own ORFS
synthesis run, the glue of ``msl_top`` is synthesized with those units as
black boxes, and OpenSTA links the unit netlists under the glue netlist and
times the whole design at the slow corner. Paths that cross unit boundaries
are timed exactly as they are in the chip, without the port budgets a unit
run has to assume. The same configuration takes one unit (the correlator
lane) through placement and routing. All ASAP7 figures are in picoseconds and
square micrometres.

Running it
----------

``make synth`` builds the whole top. It runs the unit syntheses and the glue
``SYN_JOBS`` at a time (default 3), each ORFS run with ``SYN_CORES`` threads
(default 2) under ``nice``. After every unit run it times that unit alone,
and when all runs are done it links and times the top. The unit list is
``SYN_UNITS`` in the Makefile:

=====================  =====================  =====================
``msl_acq``            ``msl_loop_engine``    ``msl_host``
``msl_sched``          ``msl_corr_lane``      ``msl_dma_writer``
``msl_data``           ``msl_pwr``            ``msl_fe_port``
``msl_meas``           ``msl_rate_switch``    ``msl_sample_ring``
=====================  =====================  =====================

Everything else in ``msl_top`` stays in the glue: the reset synchronizer, the
clock gates, ``msl_fe_stats``, ``msl_stream_monitor``, ``msl_acq_cm_arb`` and
``msl_meas_wake``. No unit in ``msl_top`` is instantiated with parameters
other than its defaults, so each unit run elaborates the unit as its own top.
A unit that is added to ``msl_top`` with parameter overrides needs them in
``VERILOG_TOP_PARAMS`` for its run, and a new unit must be added to
``SYN_UNITS`` or it is flattened into the glue.

``make synth UNIT=<top module>`` runs one unit alone and prints one line per
clock, for example::

   msl_sched clock core_clk: worst setup slack 524.3 ps, failing endpoints 0, reg-to-reg 1069.6 ps, cells 66436

The first slack covers every path including the ports, with the port budgets
of ``syn/constraint.sdc``. The reg-to-reg figure leaves them out.

For the top, the target prints a table with one row per unit, the per-clock
summary of the linked design and its worst path between two instances. The
target fails on a failed synthesis run, a missing netlist or synthesis
report, a link error, an instance that is left as a black box after linking
(OpenSTA only warns about these), a unit of ``SYN_UNITS`` that is missing
from the linked top, or a timing report that cannot be read. Negative slack
is printed but does not fail it.

Everything is written under ``build/syn/<unit>/``, and the top's files are
in ``build/syn/msl_top/``:

==========================  ==================================================
File                        Contents
==========================  ==================================================
``timing.rpt``              five worst setup paths per clock, three worst
                            hold paths, slew and capacitance violators, and
                            for the top the worst path between instances
``worst_paths.tsv``         worst endpoints (ten for a unit, twenty for the
                            top): slack, logic depth (cells), start point,
                            end point
``units.tsv``               top only: cells, area and slack of every unit
``sta.log``                 OpenSTA log with the summary lines
``orfs_synth.log``          ORFS make output, the Yosys logs are under
                            ``orfs/logs/asap7/<unit>/base``
``orfs/results/...``        netlist ``1_2_yosys.v``
``orfs/reports/...``        Yosys cell statistics ``synth_stat.txt``
``pnr_report.log``          the routed-design summary of ``make pnr``
==========================  ==================================================

In ``units.tsv`` the slack alone is the unit's own run with port budgets. In
the top, inside is the worst path that ends in the instance, wherever it
starts, and leaving is the worst path that starts in the instance and ends in
another instance, in the glue or at an output port.

ORFS rebuilds a netlist only when one of its sources, libraries or the clock
period changes, so a second ``make synth`` after an RTL change in one unit
repeats that unit and the timing runs only. Note that every unit reads
``rtl/msl_pkg.sv`` and ``rtl/common.f``, so a change there repeats all of
them.

Flow setup
----------

The configuration is ``syn/config.mk``. It selects the slang front end. With
``SYNTH_ARGS = -noabc`` the generic Yosys script skips ABC, and ORFS maps the
netlist with its own ABC pass at the end. ``ADDER_MAP_FILE`` is empty, so
adders are mapped by ABC as ordinary logic. The sources for a unit come from
``syn/files.sh``, which expands the unit's file list after
``rtl/msl_pkg.sv`` and ``rtl/common.f``. A new top needs one line in its
``case`` table. The glue run passes the unit list as ``MSL_BLACKBOXES``,
which ``syn/config.mk`` hands to ORFS as ``SYNTH_BLACKBOXES``. The slang front
end then keeps only the port lists of those modules.

Each unit netlist is flat and holds one module named after the unit, and the
glue netlist holds ``msl_top`` with one instance per unit. Packed-struct ports
become plain vectors of the same width on both sides, so the netlists link by
port name. ``syn/sta_top.sh`` and ``syn/sta_top.tcl`` do the linking and the
reports.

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
===================  ============================  =========================

Two corners are defined for place and route: WC (slow, the default for
optimization) and BC (fast, for hold). Each corner reads the standard-cell
NLDM libraries plus the macro libraries. ``make synth`` times at WC only.

Note that Yosys ABC can hang when ``TMPDIR`` is a long path, so every ORFS run
has ``TMPDIR=/tmp``.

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
is 30 % of the period of the clock that owns the port and the minimum is 10 %
of it on core-clock ports and zero on sample-clock ports. Ports whose names
start with ``fe_`` belong to ``fe_clk`` when that clock exists, all others to
``core_clk``. A combinational path straight from an input to an output (for
example a grant) therefore has 40 % of the cycle in a unit run. In the top
these budgets apply only to the chip ports, and a path between two units is
timed through both.

The reset ports and ``test_mode_i`` are false paths. We also turn off
recovery and removal checks in the synthesis timing run. The reset nets are
unbuffered until placement, and their slew would otherwise hide the data
paths. Clocks are ideal with no uncertainty, and ASAP7 has no wire-load
model, so synthesis slack is optimistic. A unit that only just meets timing
here will probably fail once it is placed.

Results
-------

RESULTS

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

``make pnr UNIT=msl_corr_lane`` was run on the lane with its stage 5 split
and with the minimum port delays of ``syn/constraint.sdc``. The figures below
are from the ORFS stage logs under ``build/syn/msl_corr_lane/orfs/logs``, at
WC. Parasitics are estimated from placement before global routing and from
the global routes after it.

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
slack at either corner yet. ``make pnr`` takes the lane from its own
``1_synth.odb`` and does not use the hierarchical flow.
