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
The target fails if ``msl_top`` overrides a parameter of a unit, because the
unit run would not apply it. Such a unit needs the values in
``VERILOG_TOP_PARAMS`` for its run and its own netlist name. A new unit must
be added to ``SYN_UNITS`` or it is flattened into the glue.

``make synth UNIT=<top module>`` runs one unit alone and prints one line per
clock, for example::

   msl_sched clock core_clk: worst setup slack 524.3 ps, failing endpoints 0, reg-to-reg 1069.6 ps, cells 66436

   msl_pwr flops on the free-running core clock: 4

The first slack covers every path including the ports, with the port budgets
of ``syn/constraint.sdc``. The reg-to-reg figure leaves them out.

The last line counts the flops whose clock pin sits on the net of the core
clock port itself rather than behind a clock gate. OpenSTA follows the port's
net through the hierarchy to its leaf loads (``free_running_flops`` in
``syn/sta_common.tcl``). Each load must be a register clock pin, the clock
input of an ``ICGx1_ASAP7_75t_R`` or the clock of a fakeram macro. Any other
load, such as a buffer, stops the run with an error instead of hiding the
flops behind it, and so does a port without loads. In a unit run the clock
port is the unit's ``clk_i``, so a unit that ``msl_top`` clocks through a gate
(the lane, loop engine, data extraction, measurement, DMA writer, scheduler
and sample ring) counts all of its flops there. The figure that matters for
those units is their column in the top's ``units.tsv``, which follows the real
nets.

For the top, the target prints a table with one row per unit, the per-clock
summary of the linked design, its worst path between two instances and the
number of flops on the free-running core clock, which is also given per
instance and for the glue in ``units.tsv``. The
target fails on a failed synthesis run, a missing netlist or synthesis
report, a link error, an instance that is left as a black box after linking
(OpenSTA only warns about these), a unit of ``SYN_UNITS`` that is missing
from the linked top, a timing report that cannot be read, or a free-running
flop count that cannot be made. Negative slack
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
``units.tsv``               top only: cells, area, slack and free-running
                            flops of every unit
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
them. ORFS also takes the clock period from ``syn/constraint.sdc`` and
rebuilds every netlist when that file is newer, so constraints that only the
top needs go into ``syn/constraint_top.sdc``, which only OpenSTA reads.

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
glue netlist holds ``msl_top`` with one instance per unit. Yosys writes the
default parameter values on every black-box instance, which the OpenSTA
Verilog reader rejects, so ``syn/sta_top.sh`` links a copy
(``build/syn/msl_top/glue.v``) with those values removed. Packed-struct ports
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
fakeram7_64x256      ``msl_sched``, ``msl_host``,  2, 2, 1, 1, 1, 2
                     ``msl_meas``,
                     ``msl_loop_engine``,
                     ``msl_data``,
                     ``msl_dma_writer``
fakeram_256x64       ``msl_corr_lane`` (code       1
                     memory)
fakeram_32x46        ``msl_loop_engine`` (delay    26
                     rings)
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

The reset ports and ``test_mode_i`` are false paths. In the top the core
reset reaches the units from the synchronizer as the net ``core_rst_n``, so
``syn/constraint_top.sdc`` cuts every path through that net as well. Part of
it is data, because ``msl_pwr`` holds every clock enable open during reset,
and those paths have to be timed once the reset tree exists. We also turn off
recovery and removal checks in the synthesis timing run. The reset nets are
unbuffered until placement, and their slew would otherwise hide the data
paths. Clocks are ideal with no uncertainty, and ASAP7 has no wire-load
model, so synthesis slack is optimistic. A unit that only just meets timing
here will probably fail once it is placed.

Results
-------

The netlists below were built from the RTL as committed with this page, and
the timing figures come from one ``make synth`` over those netlists, except
that ``msl_pwr`` and ``msl_host`` were synthesized again alone after their
clock gates went in, with their run times from those runs. Their slack in the
top, and the figures of the linked top, are from the run before. Cell
counts are Yosys counts and include the macros. Area is the Yosys cell area in
µm², macros included. Slack is core-clock setup slack at WC with ideal clocks.
The run times are the wall time of each unit's Yosys step in the first run of
the flow, on the RTL of revision 1561565 under a machine load of 20 to 35.
Units whose RTL has not changed since were not synthesized again.
``msl_fe_port`` and ``msl_rate_switch`` were synthesized again alone with
their clock gates (``make synth UNIT=msl_fe_port`` and ``make synth
UNIT=msl_rate_switch``, ``SYN_CORES=2``). Their rows give the new figures with
the earlier ones in parentheses, and the linked top was not rerun, so their
slack in the top is that of the earlier RTL. The worst path of the port alone
now runs from ``clk_force_i`` to ``clk_en_o``, through both port budgets, and
that of the rate switch is still the add of four to ``write_block_i`` into
``block_q``, which Yosys now builds as a longer carry chain.

The rows of ``msl_sched`` and ``msl_host`` give the figures of ``make synth
UNIT=msl_sched`` and ``make synth UNIT=msl_host`` on the RTL with the channel
windows in RAM, before the host's front, registers and window port were put
behind their gates (the host alone with those gates and its windows still in
flops gave 134,598 cells, 19,246 µm² and 568.7 ps), the new figure first and the one of the full run in
parentheses. The top was not linked again with those two netlists, so its
figures and the two in-top columns of these rows are those of the full run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (µm²)
     - Slack alone (ps)
     - Slack in the top, ending in the unit (ps)
     - Slack in the top, leaving the unit (ps)
     - Synthesis (min)
   * - ``msl_acq``
     - 342,678
     - 62,103
     - 234.2
     - 513.8
     - 1223.4
     - 73
   * - ``msl_loop_engine``
     - 160,072 (200,375 before the slot datapath)
     - 26,786 (35,750)
     - 353.7, reg-to-reg 770.5 (401.7)
     - 740.1 (previous RTL, not run again)
     - 193.2 (previous RTL, not run again)
     - 65 at a load of about 20 to 30 (47 before the trim)
   * - ``msl_sched``
     - 111,343 (127,552)
     - 16,279 (17,707)
     - 55.0 (-555.0)
     - not rerun (193.2)
     - not rerun (445.1)
     - 22 (58 before the serial propagation unit)
   * - ``msl_host``
     - 31,114 (134,168)
     - 7,103 (19,217)
     - 458.9 (551.1)
     - not rerun (1154.2)
     - not rerun (932.1)
     - 17 (26)
   * - ``msl_dma_writer``
     - 12,438 (75,789 with flop FIFOs)
     - 4,776 (10,594)
     - 399.1 (495.0)
     - 802.4 (flop FIFOs)
     - 1183.5 (flop FIFOs)
     - 8 (4)
   * - ``msl_corr_lane``
     - 51,656
     - 7,636
     - 459.8
     - 921.2
     - 775.6
     - 10
   * - ``msl_data``
     - 32,997
     - 6,385
     - 584.1
     - 1127.0
     - 1309.6
     - 5
   * - ``msl_meas``
     - 19,703
     - 4,257
     - 354.9
     - 710.4
     - 1256.7
     - 4
   * - ``msl_rate_switch``
     - 11,240 (10,999 before its clock gate)
     - 1,529 (1,506)
     - 641.3 (793.5)
     - 913.7 (before the gate, not rerun)
     - 531.1 (before the gate, not rerun)
     - 1 (4)
   * - ``msl_pwr``
     - 12,009
     - 1,771
     - 247.9
     - 271.1 (before its gates)
     - 422.1 (before its gates)
     - 1
   * - ``msl_fe_port``
     - 9,387 (9,416 before its core-side clock gate)
     - 1,342 (1,341)
     - 744.7 (core), 21562.8 (fe); before the gate 1139.7 and 21573.3
     - 1641.4 (before the gate, not rerun)
     - 938.3 (before the gate, not rerun)
     - 0.5 (1)
   * - ``msl_sample_ring``
     - 1,736
     - 13,641
     - 711.8
     - 864.8
     - 513.8
     - 0.5
   * - glue of ``msl_top``
     - 3,621 (12 of them the unit instances)
     - 536
     - not timed alone
     - see below
     - see below
     - 1
   * - ``msl_top`` linked
     - 1,022,020
     - 182,409
     - 193.2 (core), 21573.3 (fe)
     - 193.2
     - 193.2 (worst path between instances)
     - about 10 for the unit timing runs and the linked top

The ``msl_dma_writer`` row was measured again with ``make synth
UNIT=msl_dma_writer`` after its three flop FIFOs moved into one shared RAM, and
the figures of the flop FIFOs are given in parentheses. The top was not
synthesized again, so both top columns of that row and the ``msl_top`` rows
still describe the flop FIFOs. The Yosys step took 22 s of CPU time, and its
wall time of 8 minutes reflects the machine load of that run.

The loop engine was synthesized again alone with
``make synth UNIT=msl_loop_engine`` after its datapath moved to one grant per
8-cycle slot, and its row gives the new figures with the old ones in
parentheses. The linked top was not run again, so its two columns still come
from the previous RTL. The worst path of the unit run is the port budget from
``start_i`` to ``start_ready_o`` (the pending and busy look-up of the start's
channel). The netlist has 21,121 flops. Counted from the RTL, 12,160 of them
are per-channel state (rate table 4,096, armed open-loop updates 5,120, flags
1,536, armed bit-sync reports 1,408), each with a write enable and behind
64-way read multiplexers. We did not measure how much of the logic these take,
but with them the engine stays far above the target of about 50,000 cells. The acquisition unit's instance of the rate multiplier
gained a tag and a rounding input, which it ties off, so its logic is the same
and it was not synthesized again.

The linked top meets 450 MHz with no failing endpoint. Its worst path runs
from the loop engine's result register (``u_loop_engine/loop_result_q``) into
the scheduler's issue stage (``u_sched/u_issue.read_chan_o``) with 193.2 ps to
spare.

The synchronized core reset ``core_rst_n`` is one unbuffered net of about
46,000 loads until placement builds its tree. ``syn/constraint_top.sdc`` cuts
it as a false path and disables its driver, so that its slew of tens of
nanoseconds does not reach the data paths it feeds, for example the clock
enables that ``msl_pwr`` holds open during reset.

A first run with the scheduler, ring and host windows gated failed by
163.1 ps on nine endpoints. Every one was a power counter, reached from a
level that ``msl_pwr`` sends to the scheduler, through the scheduler's clock
request (a compare of that level with its own copy, then an OR over the
channels) and back into the enable of the counter's adder. The counters then
took registered enables and ran one cycle behind. Each counter now sits behind
its own clock gate, so the request ends at a gate enable as it does for the
unit itself, and no adder lies on that path.

``msl_sched`` failed its own run with three endpoints, all fed from the
``pwr_i`` port, the worst at -555.0 ps, because ``asleep_o``, ``prop_done_o``
and ``clk_req_o`` were reached through the compare of every channel with the
sequencer's blocks. The unit run gives each side of such a path 30 % of the
cycle. ``asleep_o`` and ``prop_done_o`` are now registered, and the clock
request no longer compares the blocks of ``pwr_i`` and ``rs_i`` and looks only
at the lowest bit of the writer's block (:doc:`design/scheduler`). Two runs on
the way failed on the clock request alone, by 239.5 ps from
``pwr_i.wake_block`` and by 108.4 ps from ``write_block_i``, each through the
buffer chain that synthesis puts on an input every channel reads. The last run
meets the unit's budgets with 55.0 ps to spare, and its worst path runs from
``write_block_i`` into the eligibility flags.

With the channel windows in two ``fakeram7_64x256`` macros ``msl_host`` has a
quarter of its former cells. Its worst path, with 458.9 ps to spare, runs from
``ack_i`` through the choice of the CH_TRACK slot into the write data of the
window RAM.

``msl_acq``, ``msl_loop_engine`` and ``msl_sched`` dominate the run time.
With every netlist up to date, ``make synth`` takes about ten minutes for the
unit timing runs and the linked top. The syntheses above ran three at a time
on a shared machine with a load of 20 to 35, so each took about three times
its CPU time. The flat synthesis of the whole top did not finish in ABC
within three hours, which is why the top is now built this way.

Free-running flops
~~~~~~~~~~~~~~~~~~

The count of flops on the free-running core clock comes from ``make synth
UNIT=<unit>`` on the RTL as committed with this page. The linked top was not
run again, so there is no top-level count yet.

.. list-table::
   :header-rows: 1

   * - Unit
     - Flops on the free-running clock
     - Cells
     - Slack alone (ps)
     - Note
   * - ``msl_pwr``
     - 4 (2,082 before its gates)
     - 12,009
     - 247.9
     - the core-cycle prescaler, 14 clock gates
   * - ``msl_host``
     - 4
     - 134,598
     - 568.7
     - the ``CYCLES`` prescaler, 6 clock gates
   * - ``msl_fe_port``
     - 88
     - 9,416
     - 1139.7 (core)
     - core side not gated yet
   * - ``msl_sample_ring``
     - 258
     - 1,736
     - 711.8
     - every flop, because the unit run sees the ring's gated clock as its
       port. In the top they sit behind ``u_ring_clock_gate``

The worst path of ``msl_pwr`` alone runs from ``write_block_i`` to
``ring_write_hold_o``, the one port-to-port path of the unit, with both port
budgets. OpenSTA times the enable pin of every ICG. The sequencer's gate
request, an OR of about twenty terms that include the next state, reaches its
gate with 842.7 ps to spare, and the counter gates, fed from the
``clk_req_i`` port with its input budget, with at least 1134.8 ps. The
``msl_host`` run took 15 minutes and the ``msl_pwr`` run 1, with the machine
shared at a load of 25 to 30.

No place and route was run on the top and nothing was run at the typical
corner, so none of these figures is sign-off timing.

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
