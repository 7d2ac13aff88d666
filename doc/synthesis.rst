Synthesis and timing
====================

We synthesize the design hierarchically with OpenROAD-flow-scripts (ORFS) on
the ASAP7 PDK. Every unit instantiated in ``msl_top`` gets its own ORFS
synthesis run, the glue of ``msl_top`` is synthesized with those units as
black boxes, and OpenSTA links the unit netlists under the glue netlist and
times the whole design at the slow corner. Paths that cross unit boundaries
are timed exactly as they are in the chip, without the port budgets a unit
run has to assume. The same configuration takes the units through placement
and routing. All ASAP7 figures are in picoseconds and square micrometres.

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

Everything else in ``msl_top`` stays in the glue: ``msl_clock_ctrl`` (the core
reset synchronizer, the clock gates of the units and their clock requests),
``msl_fe_stats``, ``msl_stream_monitor``, ``msl_acq_cm_arb`` and
``msl_meas_wake``. ``msl_clock_ctrl`` is kept in the glue on purpose. Its reset
output is the ``core_rst_n`` net that ``syn/constraint_top.sdc`` finds by name
in the glue netlist, and its clock gates are the roots of the gated clock
trees, which only the linked top times. Flattened into the glue, its cells
keep names such as ``u_clock_ctrl.u_ring_clock_gate.u_icg``. No unit in ``msl_top`` is instantiated with parameters
other than its defaults, so each unit run elaborates the unit as its own top.
The target fails if ``msl_top`` overrides a parameter of a unit, because the
unit run would not apply it. Such a unit needs the values in
``VERILOG_TOP_PARAMS`` for its run and its own netlist name. A new unit must
be added to ``SYN_UNITS`` or it is flattened into the glue.

``make synth UNIT=<top module>`` runs one unit alone and prints one line per
clock and one for the clock-crossing bound, for example::

   msl_fe_port clock core_clk: worst setup slack 744.7 ps, failing endpoints 0, reg-to-reg 1688.1 ps, cells 9388
   msl_fe_port clock fe_clk: worst setup slack 21562.8 ps, failing endpoints 0, reg-to-reg 29591.1 ps, cells 9388
   msl_fe_port clock-crossing bound (group path delay): worst setup slack 1304.3 ps, failing endpoints 0, cells 9388
   msl_fe_port flops on the free-running core clock: 31

The first slack of a clock covers every path captured on that clock,
including the ports, with the port budgets of ``syn/constraint.sdc``. The
reg-to-reg figure leaves the ports out. OpenSTA puts the crossings, which
``set_max_delay`` bounds, into a path group of their own named ``path delay``
and leaves them out of both clock groups, so they get a line of their own. A
unit without ``fe_clk_i`` prints no constrained path there.

The last line counts the flops whose clock pin sits on the net of the core
clock port itself rather than behind a clock gate. OpenSTA follows the port's
net through the hierarchy to its leaf loads (``free_running_flops`` in
``syn/sta_common.tcl``). Each load must be a register clock pin, the clock
input of an ``ICGx1_ASAP7_75t_R`` or the clock of a fakeram macro. Any other
load, such as a buffer, stops the run with an error instead of hiding the
flops behind it, and so does a port without loads. In a unit run the clock
port is the unit's ``clk_i``, so a unit whose gate sits in ``msl_clock_ctrl``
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
flop count that cannot be made. It also fails, in a unit run and in the top,
on negative slack in the ``path delay`` group, and when a design with
``fe_clk_i`` has no path in that group. Negative slack on a clock is printed
but does not fail it.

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
``build/pnr/<unit>/``       place and route of ``make pnr``: ORFS tree,
                            ``orfs_pnr.log``, ``pnr_report.log`` and the
                            summary lines in ``summary.txt``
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
fakeram7_2048x39     ``msl_sample_ring``,          4, 2
                     ``msl_acq`` (maximum table)
fakeram7_64x256      ``msl_sched``, ``msl_host``,  2, 2, 1, 4, 1, 2
                     ``msl_meas``,
                     ``msl_loop_engine``,
                     ``msl_data``,
                     ``msl_dma_writer``
fakeram_256x128      ``msl_acq`` (snapshot and     7
                     hypothesis stores)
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

The two clocks are asynchronous, and every crossing between them ends in a
synchronizer: the Gray pointers and clear counts of the sample FIFO, the
rate-switch event with its target, and the lost-sample count of the
front-end port. These are not cut. A Gray code is read correctly only while
the skew between its bits stays under one core period, and a bus that a
synchronized flag qualifies must settle within that period too, so every
path between the clocks has a maximum delay of one core period (2,220 ps)
without the clock latencies (``set_max_delay -ignore_clock_latency``). Their
hold checks are dropped, because a hold time has no meaning between these
clocks. The FIFO's storage is written on ``fe_clk`` and read on the core
side, so the path from a storage register to the ring's word input is bound
the same way.

Every input and output gets its own ``-max`` and ``-min`` delay, both taken
from the clock arrival at one register of the unit on the port's clock (the
first by name, given as ``-reference_pin``). A neighbouring unit hangs on the
same clock tree, so its registers see the clock about as late as ours, at
every corner. The maximum is 30 % of the period of the clock that owns the
port and the minimum is zero. Ports whose names start with ``fe_`` belong to
``fe_clk`` when that clock exists, all others to ``core_clk``. A
combinational path straight from an input to an output (for example a grant)
therefore has 40 % of the cycle in a unit run. In the top these budgets apply
only to the chip ports, and a path between two units is timed through both.
With ideal clocks the reference arrival is zero, so the synthesis figures
below are the same as with plain port delays.

The lane showed why the reference is needed. With a fixed minimum input
delay of 10 % of the period (222 ps) against the ideal clock, the inputs
arrived 150 to 230 ps before the clock reached the lane's registers at WC
(insertion delay 370 to 450 ps at WC and 240 to 320 ps at BC after CTS), and
CTS inserted 5,205 hold buffers on 935 endpoints fed from the ports. A zero
minimum against the ideal clock had asked for 12,120 and stopped CTS at the
resizer's buffer limit.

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

In a place and route run the reset ports are timed once the design is
placed. ``syn/pnr_resets.tcl`` lifts their false path before the resizer
that follows global placement and again before CTS (``PRE_RESIZE_TCL`` and
``PRE_CTS_TCL``), so the timing repairs from there on see their recovery and
removal checks. Note that the timing-driven global placement has already
buffered the reset nets by then, with the path still cut. In the reproduced
lane run, with the reset still cut, the resizer had buffered ``rst_ni`` as a
chain of 15 buffers about 2 ns deep at WC, which fails recovery by 472 ps
once it is timed with the present port delays (OpenSTA on the lane's CTS
database).

The same script sets ``test_mode_i`` to 0 by case analysis, so the placed
design is timed in operation with the scan bypass of every reset
synchronizer off, and a reset pin behind a synchronizer is timed from its
last stage. It adds one exception as well. The taken count of the sample
FIFO has its own two reset stages (``taken_rst_q``) on the core clock,
cleared by the write reset, which in ``msl_fe_port`` comes from the
``fe_clk`` synchronizer. Their release is what these stages resynchronize,
so their recovery and removal from ``fe_clk`` are false paths. The taken
count behind them is reset from the second stage on the core clock and stays
timed. The stages are found by name among the core-clock flops, and the
script stops with an error when a design with ``fe_clk`` has none. Every
other reset check stays as it is. CTS writes these constraints into
``4_cts.sdc`` for routing, and the routed-design report sources the script
again. Without them, ``fe_rst_ni`` (input delay 9,375 ps on ``fe_clk``)
reached both stages and the taken count through the bypass muxes, and those
13 endpoints failed the clock-crossing bound by about 7.4 ns.

Results
-------

Run on the current RTL
~~~~~~~~~~~~~~~~~~~~~~

``make synth`` of the whole top ran on revision a5e095c (``SYN_JOBS=3``,
``SYN_CORES=2``), whose RTL and SDC are those of the current revision. The
run took about 35 minutes of wall time beside two layouts. The linked top
has 756,895 cells and meets the core clock with 397.5 ps of slack at WC with
ideal clocks. Its worst path between two instances runs from the loop
engine's update stage into the scheduler's ``asleep_o`` flop. The sample
clock has 21,493.0 ps of slack. Every clock crossing meets its bound of one
core period, with 1,835.7 ps of slack and no failing endpoint in the ``path
delay`` group. The worst crossing runs from the write state of the sample
FIFO in the front-end port into its acknowledge synchronizer. The linked top
has 51 flops on the free-running core clock (front-end port 33, glue 10, host
4, power controller 4). The two more than on revision 7f9c252 are the reset
stages of the sample FIFO's taken count. The per-unit counts of ``make synth
UNIT=...`` count every flop of a unit that is clocked from outside as
free-running, so only the linked count is meaningful. In the front-end port's
own run the worst crossing is the FIFO storage to the ``word_o`` port, with
1,304.3 ps of slack against its output budget.

The scheduler alone misses its own port budget by 48.9 ps on a path from
``write_block_i`` through the sleep hold to ``clk_req_o``. The path meets in
the linked top, where the scheduler's worst ending path has 397.5 ps of slack.
An earlier run on the same RTL reported -7,273.2 ps on ``fe_enable_o``,
because the SDC timed that port on the sample clock by its name, although a
core flop drives it (:doc:`interface`). The SDC now times it on the core
clock.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (µm²)
     - Slack alone (ps)
     - Slack in the top, ending in the unit (ps)
     - Slack in the top, leaving the unit (ps)
     - Free-running flops
   * - ``msl_acq``
     - 342,251
     - 62,111
     - 218.6
     - 669.8
     - 1496.5
     - 0
   * - ``msl_corr_lane``
     - 53,156
     - 7,852
     - 364.3
     - 863.1
     - 756.6
     - 0
   * - ``msl_data``
     - 33,444
     - 6,496
     - 591.0
     - 1111.9
     - 1210.5
     - 0
   * - ``msl_dma_writer``
     - 14,143
     - 5,086
     - 506.0
     - 669.1
     - 1183.5
     - 0
   * - ``msl_fe_port``
     - 9,534
     - 1,364
     - 770.2
     - 1676.6
     - 957.3
     - 33
   * - ``msl_host``
     - 31,722
     - 7,234
     - 461.3
     - 898.5
     - 901.6
     - 4
   * - ``msl_loop_engine``
     - 104,798
     - 22,195
     - 330.1
     - 730.7
     - 397.5
     - 0
   * - ``msl_meas``
     - 21,552
     - 4,552
     - 385.9
     - 781.3
     - 1138.8
     - 0
   * - ``msl_pwr``
     - 11,912
     - 1,762
     - 198.3
     - 1012.9
     - 550.7
     - 4
   * - ``msl_rate_switch``
     - 11,022
     - 1,511
     - 633.9
     - 942.1
     - 672.8
     - 0
   * - ``msl_sample_ring``
     - 1,956
     - 13,681
     - 724.1
     - 784.9
     - 504.5
     - 0
   * - ``msl_sched``
     - 117,674
     - 17,089
     - -48.9
     - 397.5
     - 443.3
     - 0
   * - glue
     - 3,743
     - 528
     - -
     - -
     - -
     - 10

Earlier run
~~~~~~~~~~~

The figures below come from one ``make synth`` of the whole top on the RTL of
revision d479bd7 (``SYN_JOBS=3``, ``SYN_CORES=2``). Later revisions rename
constants, add assertions, reorder the DMA writer's staging priority and let
the acquisition engine's busy flag cover its done pulse. A run on the landed
RTL is given below if it finished. The figures in parentheses are those of the
previous whole-top run, on the RTL before the clock gates, the window RAM, the
shared record RAM, the slot-based loop engine and the channel RAM went in.
Cell counts are Yosys counts and include the macros. Area is the Yosys cell
area in µm², macros included. Slack is core-clock setup slack at WC with ideal
clocks.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (µm²)
     - Slack alone (ps)
     - Slack in the top, ending in the unit (ps)
     - Slack in the top, leaving the unit (ps)
   * - ``msl_acq``
     - 345,970 (342,678)
     - 62,570 (62,103)
     - 203.8 (234.2)
     - 542.9 (513.8)
     - 1433.5 (1223.4)
   * - ``msl_loop_engine``
     - 96,016 (200,375)
     - 20,926 (35,750)
     - 203.5 (401.7)
     - 824.7 (740.1)
     - 197.3 (193.2)
   * - ``msl_sched``
     - 111,813 (127,552)
     - 16,374 (17,707)
     - -4.9 (-555.0)
     - 147.2 (193.2)
     - 147.2 (445.1)
   * - ``msl_corr_lane``
     - 51,656 (51,656)
     - 7,636 (7,636)
     - 459.8 (459.8)
     - 833.8 (921.2)
     - 729.4 (775.6)
   * - ``msl_data``
     - 32,921 (32,997)
     - 6,378 (6,385)
     - 582.6 (584.1)
     - 1095.6 (1127.0)
     - 1222.8 (1309.6)
   * - ``msl_host``
     - 30,890 (134,168)
     - 7,059 (19,217)
     - 422.5 (551.1)
     - 735.9 (1154.2)
     - 935.6 (932.1)
   * - ``msl_meas``
     - 19,663 (19,703)
     - 4,256 (4,257)
     - 455.8 (354.9)
     - 834.9 (710.4)
     - 1225.3 (1256.7)
   * - ``msl_dma_writer``
     - 12,413 (75,789)
     - 4,775 (10,594)
     - 502.3 (495.0)
     - 754.6 (802.4)
     - 1183.5 (1183.5)
   * - ``msl_pwr``
     - 11,857 (12,009 alone after its gates)
     - 1,766 (1,771)
     - 153.3 (247.9)
     - 794.3 (271.1)
     - 247.1 (422.1)
   * - ``msl_rate_switch``
     - 11,240 (10,999)
     - 1,529 (1,506)
     - 641.3 (793.5)
     - 1020.8 (913.7)
     - 678.8 (531.1)
   * - ``msl_fe_port``
     - 9,387 (9,416)
     - 1,342 (1,341)
     - 744.7 core, 21562.8 fe (1139.7, 21573.3)
     - 1688.1 (1641.4)
     - 1037.2 (938.3)
   * - ``msl_sample_ring``
     - 1,736 (1,736)
     - 13,641 (13,641)
     - 711.8 (711.8)
     - 752.5 (864.8)
     - 540.5 (513.8)
   * - glue of ``msl_top``
     - 3,880 (3,621)
     - 554 (536)
     - not timed alone
     - see below
     - see below
   * - ``msl_top`` linked
     - 739,430 (1,022,020)
     - 148,807 (182,409)
     - 147.2 core, 21562.8 fe (193.2, 21573.3)
     - 147.2 (193.2)
     - 147.2 between instances (193.2)

The linked top meets 450 MHz with no failing endpoint. Its worst path stays
inside the scheduler, from a channel state register of ``u_sched/u_chan`` to
the registered ``asleep_o`` in ``u_sched/u_power``, with 147.2 ps to spare. The
worst path between two instances leaves the loop engine with 197.3 ps to spare.

The scheduler alone misses its own port budgets by 4.9 ps on one path, from
``pwr_i`` to ``clk_req_o``. That path runs from a register of the power
controller through the scheduler's clock request into the enable of its clock
gate, and the unit run gives each end 30 % of the cycle. In the linked top the
same path has its real delays and meets timing.

The loop engine's worst path alone is the port budget of the scheduler's
combinational rate-table read, from ``rate_rd_chan_i`` to ``rate_rd_data_o``.
The netlist has 14,491 flops (21,121 with the flop arrays) and four
``fakeram7_64x256``. It is still far above the architecture's estimate of
about 50,000 cells. A Yosys ``synth`` of the same RTL with the hierarchy kept
(generic cells, not ASAP7) puts 25,353 of its 76,450 cells in
``msl_loop_update``, most of them the rate table with its 4,096 flops and two
64-way read multiplexers of 64 bits. The table stays in flops as long as the
scheduler reads it combinationally. The datapath arithmetic takes about 35,000
of those cells (``msl_loop_rate_mul`` 7,096, ``msl_loop_disc`` 6,249,
``msl_loop_window`` 4,925, ``msl_loop_divider`` 4,642, three
``msl_loop_mul16`` 5,961 together).

The synchronized core reset ``core_rst_n`` is one unbuffered net of about
46,000 loads until placement builds its tree. ``syn/constraint_top.sdc`` cuts
it as a false path and disables its driver, so that its slew of tens of
nanoseconds does not reach the data paths it feeds, for example the clock
enables that ``msl_pwr`` holds open during reset.

An earlier run with the scheduler, ring and host windows gated failed by
163.1 ps on nine endpoints. Every one was a power counter, reached from a
level that ``msl_pwr`` sends to the scheduler, through the scheduler's clock
request and back into the enable of the counter's adder. Each counter now sits
behind its own clock gate, so the request ends at a gate enable as it does for
the unit itself, and no adder lies on that path. ``asleep_o`` and
``prop_done_o`` of the scheduler are registered for the same reason.

The whole run took about 50 minutes of wall time on a shared machine with a
load of 15 to 20. ``msl_acq`` took about 35 of them, the scheduler about 25
and the loop engine about 11. With every netlist up to date, ``make synth``
takes about ten minutes for the unit timing runs and the linked top. The flat
synthesis of the whole top did not finish in ABC within three hours, which is
why the top is built this way.

Free-running flops
~~~~~~~~~~~~~~~~~~

``make synth`` counts the flops on the free-running core clock of the linked
top by following the net of ``core_clk_i`` to its leaf loads. The same run
gives 52 in all, against the limit of 100. The code-memory arbiter's owner has
moved behind its own clock gate since that run, so 49 remain, counted from the
RTL.

=====================  =====  ==============================================
Instance               Flops  What they are
=====================  =====  ==============================================
``u_fe_port``          31     the synchronizers of the write pointer and
                              clear handshake, and the rate-switch event
glue of ``msl_top``    13     the reset synchronizer of ``u_clock_ctrl``
                              (2), the stream monitor's stall prescaler
                              (8) and the owner of the code-memory arbiter
                              (3)
``u_host``             4      the ``CYCLES`` prescaler
``u_pwr``              4      the core-cycle prescaler
every other unit       0      behind their clock gates
=====================  =====  ==============================================

No place and route was run on the top and nothing was run at the typical
corner, so none of these figures is sign-off timing.

Place and route
---------------

``make pnr`` takes every unit of ``SYN_UNITS`` in turn through the ORFS flow
to the end of detailed routing, one unit at a time. ``make pnr UNIT=<unit>``
runs one unit and ``make pnr PNR_UNITS="<units>"`` a list. The lane is routed
as its three sub-units (``PNR_PARTS_msl_corr_lane`` in the Makefile), so
``make pnr UNIT=msl_corr_lane`` runs ``msl_lane_front``,
``msl_lane_datapath`` and ``msl_lane_accum``. Each unit runs in
``build/pnr/<unit>`` with its own synthesis, apart from the netlists of
``make synth``, because a unit may run at a reduced size there. ORFS gets
``PNR_CORES`` threads (default 4). The detailed router needs about 0.4 to
0.45 GB per thousand cells with two threads as with four (see the lane
below), so only one unit should run at a time on a shared machine.

Every unit uses ``syn/config.mk`` and ``syn/constraint.sdc``. The lines a
unit needs are set in ``syn/config.mk`` by unit name: the core edge
(``PNR_CORE_<unit>``, in µm, the die adding a 10 µm ring for the pins), the
placement density (``PNR_DENSITY_<unit>``, default 0.60), the pin spacing in
tracks (``PNR_PIN_TRACKS_<unit>``, default 2) and the parameters of a reduced
size (``PNR_PARAMS_<unit>``, passed as ``VERILOG_TOP_PARAMS``). A unit past
40,000 cells runs at a reduced size. The macro halo is 2 µm on every unit.

Hold is repaired to a margin of 20 ps (``HOLD_SLACK_MARGIN``) in CTS and after
global routing. With a margin of zero, ``msl_fe_port`` came out of detailed
routing clean at WC but 4.1 ps short at BC, on the removal checks of its
reset port. The port is timed from the clock pin of one register on the
gated branch of the tree (73.9 ps at BC), and the failing synchronizer sits
on the free-running branch, which arrives 10.8 ps later. The routed wires
moved the repaired paths by a few picoseconds, which a margin of zero does
not cover.

===========================  =========================  ===========  ==========================
Unit                         Size                       Core (µm)    Status
===========================  =========================  ===========  ==========================
``msl_fe_port``              full (9,387 cells)         65 x 65      routed, meets every check
``msl_rate_switch``          full (11,240)              70 x 70      routed, meets every check
``msl_pwr``                  full (12,009)              70 x 70      not run
``msl_sample_ring``          full (1,736 and four       120 x 190    stopped at 20 % of the
                             2048x39 macros)                         first routing iteration
``msl_dma_writer``           full (12,438)              100 x 100    routed, meets every check
``msl_meas``                 full (19,703)              110 x 110    routed, meets every check
``msl_data``                 full (32,997)              130 x 130    not run
``msl_host``                 full (31,114)              140 x 140    not run
``msl_corr_lane``            three parts, full size     see below    ``msl_lane_*`` not run
``msl_sched``                seven parts, see below     see below    ``msl_sched_power`` routed,
                                                                     meets every check
``msl_loop_engine``          nine parts, see below      see below    not run
``msl_acq``                  fourteen parts, see below  see below    ``msl_acq_rotator`` and
                                                                     ``msl_acq_code_fill``
                                                                     routed, meet every check
===========================  =========================  ===========  ==========================

The cores of the units and parts not yet run are estimates from their
synthesis area at about 30 to 40 % utilization. The lane's parts keep their
pins three tracks apart, because ``msl_lane_front`` has 3,563 port bits and
``msl_lane_datapath`` 2,396. ``make pnr UNIT=<unit>`` on a unit with parts
runs the parts in turn, and ``syn/config.mk`` refuses the whole unit. Note
that ORFS reuses the synthesis in ``build/pnr/<part>`` when only
``PNR_PARAMS_<part>`` changes, so that folder must be removed first.

After routing, ``syn/pnr_report.tcl`` loads ``5_route.odb`` in OpenROAD,
extracts the routed parasitics with the platform's OpenRCX rules and prints
two lines per corner in this form::

   <unit> <corner> cells <count> area <µm²> utilization <%> setup <ps> hold <ps> drc <count> unrouted <count> wall <min> min peak <GB> GB
   <unit> bound <corner> slack <ps> failing <count>

Setup and hold are the worst slack over every path group, so the recovery
and removal checks of the resets and the clock crossings count too. The
second line is the clock-crossing bound of ``make synth`` on the routed
design, the worst slack and the number of failing endpoints of the
``path delay`` group. A unit without ``fe_clk`` prints
``<unit> bound <corner> none``, and a unit with ``fe_clk`` but no path in
that group is an error.

The cell count leaves out fillers and tap cells. Area (µm²) and utilization
(%) come from the router's own log (``5_2_route.log``), and the DRC count
from ``5_route_drc.rpt``. A net is unrouted when it has two or more pins and
no wire. One extraction corner serves both timing corners, so only the cell
libraries differ between WC and BC. Wall time and peak memory come from the
closing line of every stage log (``1_1`` to ``5_3``), so a stage that was run
again counts with its last run. The script fails on a missing report or
stage log, a missing area line, a stage log without its closing line, or a
line of the DRC report or a closing line it cannot read, and the target fails
on any DRC violation, unrouted net or negative slack, the bound's included.
The lines are kept in ``build/pnr/<unit>/summary.txt``.

Results
~~~~~~~

Each row is the summary of ``make pnr UNIT=<unit>`` (or the part's name) on
revision 17c35cf, whose RTL is that of a5e095c, with ``PNR_CORES=3``, two
or three layouts at a time beside other jobs (``msl_dma_writer`` alone with
``PNR_CORES=8``). Every
row ran with the 20 ps hold margin and the constraints of
``syn/pnr_resets.tcl``. Bound is the clock-crossing bound, worst slack in ps
and failing endpoints, or none for a unit without ``fe_clk``.

The reports of earlier layouts took the first path group that OpenSTA
returned, which holds the reset recovery and removal checks, so the setup and
hold they gave were those of the resets. Read
again with the present script, the layouts of revision bdb4386 had 177.2 to
766.0 ps of core-clock setup at WC, and ``msl_fe_port`` failed the bound
until the constraints above were added.

.. list-table::
   :header-rows: 1

   * - Unit
     - Corner
     - Cells
     - Area (µm²)
     - Util. (%)
     - Setup (ps)
     - Hold (ps)
     - Bound (ps / failing)
     - DRC
     - Unrouted
     - Wall (min)
     - Peak (GB)
   * - ``msl_fe_port``
     - WC
     - 10,009
     - 1,453
     - 35
     - 399.3
     - 47.7
     - 1180.7 / 0
     - 0
     - 0
     - 16
     - 4.2
   * - ``msl_fe_port``
     - BC
     - 10,009
     - 1,453
     - 35
     - 665.3
     - 20.2
     - 1386.6 / 0
     - 0
     - 0
     - 16
     - 4.2
   * - ``msl_rate_switch``
     - WC
     - 11,687
     - 1,604
     - 33
     - 258.3
     - 44.0
     - none
     - 0
     - 0
     - 20
     - 4.3
   * - ``msl_rate_switch``
     - BC
     - 11,687
     - 1,604
     - 33
     - 584.5
     - 18.2
     - none
     - 0
     - 0
     - 20
     - 4.3
   * - ``msl_meas``
     - WC
     - 24,373
     - 4,905
     - 41
     - 54.6
     - 41.4
     - none
     - 0
     - 0
     - 45
     - 9.0
   * - ``msl_meas``
     - BC
     - 24,373
     - 4,905
     - 41
     - 503.7
     - 7.2
     - none
     - 0
     - 0
     - 45
     - 9.0
   * - ``msl_dma_writer``
     - WC
     - 19,215
     - 5,614
     - 56
     - 264.5
     - 35.5
     - none
     - 0
     - 0
     - 15
     - 8.6
   * - ``msl_dma_writer``
     - BC
     - 19,215
     - 5,614
     - 56
     - 639.9
     - 14.3
     - none
     - 0
     - 0
     - 15
     - 8.6
   * - ``msl_acq_rotator``
     - WC
     - 1,088
     - 137
     - 15
     - 766.0
     - 38.3
     - none
     - 0
     - 0
     - 3
     - 3.3
   * - ``msl_acq_rotator``
     - BC
     - 1,088
     - 137
     - 15
     - 1196.5
     - 18.1
     - none
     - 0
     - 0
     - 3
     - 3.3
   * - ``msl_acq_code_fill``
     - WC
     - 1,150
     - 147
     - 17
     - 177.2
     - 32.0
     - none
     - 0
     - 0
     - 3
     - 1.9
   * - ``msl_acq_code_fill``
     - BC
     - 1,150
     - 147
     - 17
     - 564.7
     - 14.4
     - none
     - 0
     - 0
     - 3
     - 1.9
   * - ``msl_sched_power``
     - WC
     - 2,317
     - 219
     - 14
     - 297.2
     - 46.8
     - none
     - 0
     - 0
     - 5
     - 2.3
   * - ``msl_sched_power``
     - BC
     - 2,317
     - 219
     - 14
     - 620.7
     - 18.6
     - none
     - 0
     - 0
     - 5
     - 2.3

``msl_sample_ring`` (``PNR_CORES=4``) was stopped for time in its first
detailed routing iteration on an earlier revision, at 20 % of the work with
no violation open and 3.9 GB in use. Its floorplan has 61 % utilization with
the four macros, its global route has no overflow, and CTS and the repair
after global routing added 381 and 66 hold buffers.

The detailed router of ``msl_fe_port`` left 2,039, 183, 50 and 0 violations
after its successive iterations, that of ``msl_rate_switch`` 1,817, 143, 50
and 0, and that of ``msl_meas`` 5,132, 558, 330, 2, 1, 1 and 0.
``msl_meas`` has the least margin of the routed units: 54.6 ps of setup at
WC and 7.2 ps of hold at BC, under the repair margin.

The correlator lane
~~~~~~~~~~~~~~~~~~~

The lane whole (58,092 cells after synthesis in the flow, one
``fakeram_256x64``, core 140 x 140 µm, density 0.60) stopped twice in
earlier runs, once in CTS at the resizer's buffer limit and once in detailed
routing with half of the first iteration done and 2,274 violations open.
The logs of those runs were not kept. A reproduction showed no overflow
after global routing (M2 25.8 %, M3 22.4 %, M4 7.8 %, M5 and above under
3 %), no pin without an access point at the macro, and the macro's pins
facing open core, so layer capacity, layer limits, the halo and macro pin
access are not the cause. Two local problems were found and fixed. The
minimum input delay of 10 % of the period fell 150 to 230 ps short of the
lane's insertion delay and asked CTS for 5,205 hold buffers, which the
placer put in the strip behind the input pins (72 to 84 % local density).
The ports are now timed from a register's clock pin (see Constraints), and
the lane's pins keep four tracks apart, which halved the densest pin
clusters. With both fixes CTS added 756 hold buffers, the densest 10 µm bin
fell from 84 % to 63 %, and global routing again had no overflow and no
setup or hold violation at WC. The reset recovery of
``u_front.u_code_gen.word_next_q[17]`` was then the lane's worst check, with
0.3 ps to spare, and it may fail once the routed wires are extracted.

What stops the lane is the detailed router's memory. With four threads the
rerun grew through its first iteration as 5.7 GB at 10 %, 11.1 GB at 20 %
and 12.7 GB at 30 % of the work, and it was stopped there to protect the
shared 23 GB machine. The routed units show that the thread count is not what sets this. With
two threads and 9,811 cells the router of ``msl_fe_port`` used 2.7 GB at 30 %
of the first iteration and peaked at 4.4 GB, and with four threads and
11,901 cells that of ``msl_rate_switch`` peaked at 4.8 GB. Memory therefore
follows the size of the unit at about 0.4 to 0.45 GB per thousand cells, and
the lane whole would need over 20 GB. Its open violations were normal as well.
``msl_fe_port`` had 1,917 after its first iteration and none after its fifth.

The lane is therefore routed as its three sub-units, each of which fits the
machine by that estimate (about 11 GB for ``msl_lane_front`` and 13 GB for
``msl_lane_datapath``). They carry many more port bits than the lane, so
their cores are sized for the pins rather than for the cells.

Large units
~~~~~~~~~~~

About 60,000 ASAP7 cells take 18 GB through routing here, and about 30,000
route in an hour, so the large units go by their sub-units (``PNR_PARTS_<unit>``
in the Makefile), each under about 21,000 cells. Cell counts below are from
the flow's own synthesis of each part.

=========================  =======================  =======  ================================
Part                       Size                     Cells    Core (µm)
=========================  =======================  =======  ================================
``msl_sched_power``        full                     967      40 x 40
``msl_sched_pick``         full                     3,371    40 x 40
``msl_sched_prop_issue``   full                     3,805    90 x 90 (3,456 port bits)
``msl_sched_job``          full                     12,735   150 x 150 (5,181 port bits)
``msl_sched_prop``         full                     13,461   75 x 75
``msl_sched_elig``         ``NumChannels`` 32       17,512   75 x 75
``msl_sched_chan``         ``NumChannels`` 32       15,490   80 x 80
``msl_loop_state``         full, 2 macros           1,983    90 x 90
``msl_loop_intake``        full, 1 macro            2,453    70 x 70
``msl_loop_lock``          full                     2,710    40 x 40
``msl_loop_start``         full                     3,961    50 x 50
``msl_loop_regs``          full                     3,546    45 x 45
``msl_loop_window``        full                     8,905    60 x 60
``msl_loop_filter``        full                     14,756   80 x 80
``msl_loop_disc``          full                     15,848   85 x 85
``msl_loop_update``        ``NumChannels`` 8        20,982   95 x 95
``msl_acq_max_table``      full, 2 macros           120      80 x 180
``msl_acq_rotator``        full                     951      30 x 30
``msl_acq_code_fill``      full                     1,018    30 x 30
``msl_acq_snapshot``       full, 5 macros           1,089    130 x 100
``msl_acq_stream``         full                     1,736    35 x 35
``msl_acq_regs``           full                     2,426    40 x 40
``msl_acq_scan``           full                     3,268    40 x 40
``msl_acq_handoff``        full                     3,874    40 x 40
``msl_acq_drain``          full, 2 macros           6,611    100 x 100
``msl_acq_code_line``      full                     9,462    60 x 60
``msl_acq_ctrl``           full                     9,997    65 x 65
``msl_acq_corr``           ``CorrCount`` 32         20,493   85 x 85
``msl_acq_decim``          full                     15,859   85 x 85
``msl_acq_capture``        full                     18,696   85 x 85
=========================  =======================  =======  ================================

The scheduler's channel count barely changes its size (53,280 cells at 8
channels), because much of it is sized by the package (for example
``TreeInputs``). ``msl_sched_elig`` is 33,079 cells at 64 channels. The loop
engine at 8 channels is still about 80,000 cells, so it goes by its parts
too. ``msl_acq_corr`` at its default of 512 correlators is about 280,000 of
the acquisition engine's cells, and every correlator is the same cell, so 32
stand for the bank. Some logic is in no part: the top level of
``msl_sched``, ``msl_loop_engine`` and ``msl_acq`` (clock gates and wiring),
``msl_sched_store`` (32,000 to 42,000 cells estimated at 64 channels, and
at 16 channels its contexts become 8,192 flops, while 32 channels did not
elaborate until the RAM wrapper's address fix and have not been tried since),
and the three ``msl_loop_delay`` rings of the loop
datapath with their 26 macros. ``msl_host`` is 31,114 cells and runs whole.

Gate-level simulation
---------------------

Three targets simulate the netlists that ``make synth`` leaves in the
synthesis folder ``GATE_SYN`` (default ``build/syn``). None of them is part of
CI.

``make gate-test`` builds the top-level testbench of ``dv/tb`` with
Verilator, with the units named in ``GATE_UNITS`` replaced by their netlists,
and runs one test (``GATE_TEST``, default ``track_4ch``) against the
reference model. By default ``GATE_UNITS`` holds the glue (``msl_top``) and
all twelve units, so the whole top runs as gates. Any subset can be given and
the rest stays RTL, for example::

   make gate-test GATE_UNITS=msl_rate_switch GATE_TEST=rs_switch

The cell models come from the Liberty functions of the synthesis libraries
(``dv/gate/cells.py``), one ``assign`` per output and one process per flop
or latch, and the clock gate and the macros from ``dv/gate/asap7_extra.v``.
By default ``make gate-test`` writes every cell of a netlist out in place
(``syn/gate_flatten.sh``), keeping the macros, clock gates and unit
instances, and merges flops with one event control into one process.
``GATE_FLATTEN=0`` keeps the cell instances. ``make power`` builds that way
with ``MSL_TB_SAIF=1``, because OpenSTA reads activity by cell pin, so the two
targets no longer share a build. Gate-level builds have no coverage and leave out the checkers of
``dv/tb/checkers``, with one exception. While the glue stays RTL, the build
keeps ``msl_top_checker`` and its bind, unless a netlist replaces a unit whose
inner signals the bind reads (``msl_host``, ``msl_pwr``, ``msl_fe_port`` or
``msl_rate_switch``), because a netlist does not keep them.

``make power`` runs the use-case-4 power analysis of :doc:`power` on the same
netlists. ``POWER_GROUPS`` splits ``GATE_UNITS`` into groups separated by
commas, each built and simulated on its own with the other units as RTL
(``POWER_JOBS`` builds at a time, in ``build/gate/tb_<first unit>``), because
the whole top could not be built in one Verilator run (below). It prints the
ratio of duty-cycled to continuous dynamic power and fails when that ratio
is not below 40 % or when any unit ran as RTL, so with the default
``POWER_UNITS``, which leave five units as RTL, it fails and a whole-top
``make pnr`` fails with it.

``make gate-reset`` compiles the netlist of ``GATE_RESET_TOP`` (default
``msl_top``, linked from the glue and every unit netlist) in Icarus with its
testbench ``dv/gate/reset_<name>.v``, where ``<name>`` is the top without
``msl_``. The netlists are flattened with their flops and latches kept as
instances, and the clocks and resets of those instances are split into
branches of at most 256 loads. Icarus looks up events, signals and net
connections one by one within a scope. Before these steps the whole top had
not finished compiling after 50 minutes, and after them it compiles in about
seven. Every flop
starts unknown. The inputs are held idle, and from the
last cycle of reset to 256 core cycles after it every checked output must be
0 or 1. A unit needs its own testbench to be checked this way.

=====================  ======================================================
Top                    Checked outputs
=====================  ======================================================
``msl_top``            ``fe_enable_o``, ``fe_rate_switch_o``, ``irq_o``, the
                       AXI4-Lite ``awready``, ``wready``, ``bvalid``,
                       ``arready`` and ``rvalid``, the AXI4 ``awvalid``,
                       ``wvalid``, ``wlast`` and ``bready``
``msl_rate_switch``    ``reg_rsp_valid_o``, ``clk_en_o``, the arm level of
                       ``fe_arm_o``, the commit, armed and irq flags of
                       ``host_o``, the armed and go flags of ``sched_o`` and
                       the go flag of ``meas_o``
=====================  ======================================================

The clock gate and the fakeram macros have no function in the Liberty files,
so their models are in ``dv/gate/asap7_extra.v``. The RAM models behave as
the ORFS fakeram models do: every selected cycle loads the output with the
word at the address, a write included, and the output goes unknown in a
cycle without select. ``msl_ram_1p`` keeps the read word in a register of
its own in the macro build. Netlists from before revision c338482 lack that
register and were run with an earlier model, whose word held through writes
and idle cycles, so a gate-level run of those netlists needs that model
back. The clock-gate model gave the same gated clock as the RTL latch
over 200 random enable cycles (Verilator and Icarus).

The first runs were on the rate switch, and the later ones on the netlists of
the current RTL in groups (``GATE_SYN`` pointing at a folder with every
netlist of one ``make synth``):

=====================================================  ==========================================
Run                                                    Result
=====================================================  ==========================================
``make gate-test GATE_UNITS=msl_rate_switch``          PASS, 948 epoch and 36 measurement
with ``GATE_TEST=rs_switch``, the rest RTL             records matched over 12 channels and
                                                       3 switches, 3,992,560 core cycles
``make gate-test GATE_UNITS=msl_rate_switch``          PASS, 28 epoch records matched over
(``track_4ch``), the rest RTL                          4 channel runs, 591,553 core cycles
``make gate-reset GATE_RESET_TOP=msl_rate_switch``     PASS, no checked output unknown
``uc4_power`` and ``track_4ch`` with the glue,         PASS, 42 and 28 epoch records matched,
``msl_pwr``, ``msl_fe_port``, ``msl_rate_switch``,     1,994,239 and 591,597 core cycles
``msl_sample_ring`` and ``msl_dma_writer`` as gates
``uc4_power`` and ``track_4ch`` with ``msl_host`` as   PASS, 42 and 28 epoch records matched,
gates, the rest RTL                                    1,994,239 and 591,597 core cycles
``uc4_power`` and ``track_4ch`` with                   PASS, 42 and 28 epoch records matched,
``msl_corr_lane`` as gates, the rest RTL               1,994,239 and 591,597 core cycles
=====================================================  ==========================================

The group with the glue contains the clock-gate cells and the sample-ring
macros, so these runs exercise both models of ``dv/gate/asap7_extra.v``. Its
Verilator build took 29 minutes on a loaded machine with two compile jobs, its
largest process used 2.1 GB, and ``uc4_power`` ran in 126 seconds.

These runs used the cell models that Yosys wrote before ``dv/gate/cells.py``
replaced them. With the present models and flattened netlists, ``track_4ch``
passes with the glue, ``msl_pwr`` and ``msl_rate_switch`` as gates (28 epoch
records matched, 591,597 core cycles, built in 277 s with its largest process
at 536 MB), on the netlists of revision acdb58c. The ``uc4_power`` runs of
``make power`` on revision 35cca87 pass in the three groups above with the
present models and the netlists of revision 7f9c252, each with 56 epoch
records matched over 5,146,535 core cycles. Their builds took 403 to 563 s
with one compile job each, the largest process at 1.5 GB.

``make gate-reset`` passes on the whole top, the glue and the twelve unit
netlists of revision acdb58c: every checked output is known from the last
reset cycle to 256 cycles after it. Icarus compiled it in 415 s with a peak
of 4.8 GB and ran it in 127 s. The reset testbench was also run once by hand
with reset never asserted on the rate switch, and it failed on every cycle,
as it should.

``make gate-test`` on the whole top has not been run to the end. Verilator
5.052 stays for more than ten minutes in its inlining step on the loop engine
netlist (160,072 cells) and on any group of about 186,000 cells when the
cells are instances. With the cells written out in place, the conversion of
the whole top used 10 minutes of CPU and 5.4 GB in 44 minutes of wall time
at low priority on a loaded machine, and was stopped unfinished.
