Power control, duty cycle and rate switch
=========================================

The core runs in bursts. Every unit that works on records or blocks has its own
clock gate, which is open only while the unit has work, and the duty-cycle
sequencer can switch the RF front end off between short on intervals, putting
every channel to sleep and every tracking memory into its sleep state. When the
front end comes back, each channel is moved forward to the first block written
after the wake, as if it had tracked through the gap. The same arithmetic moves
every channel across a change of sample rate, so firmware can switch the front
end to another rate while channels keep tracking.

The registers are listed in :doc:`interface` (power control at 0x0500, rate
switch at 0x00C0). All times here are in ring blocks of 1,024 samples unless a
unit is given. "The writer reaches block b" means that the ring writer's current
block w satisfies ``w - b >= 0`` as a signed 32-bit difference, so a block that
the writer skips at a FIFO clear is still reached.

Clock gates
-----------

Each of these units sits behind its own ``msl_clock_gate``, inside the unit or
in ``msl_clock_ctrl`` next to the power controller. Its enable is the OR of the
unit's own clock request and ``PWR_CTRL.FORCE_CLOCKS``, and it is also
open while the core is in reset, so that the unit's checkers see the reset at a
clock edge. A request is formed from the unit's inputs in the cycle they
arrive, so a unit is never handed a request, a handshake or a RAM access on a
stopped clock.

.. list-table::
   :header-rows: 1

   * - unit (``PWR_COUNT`` index)
     - enable
   * - correlator lane (1)
     - a job is offered, a block is in flight, the host reaches the code
       memory, or the tracking memories are settling after a wake
   * - acquisition engine (2)
     - a search is running, a register access is in progress, a code-memory
       read is outstanding, or a capture word returns from the ring
   * - loop engine (3)
     - an epoch record, start, open-loop update, rescale or register access
       arrives, or a record is in the pipeline
   * - data extraction (4)
     - a loop-engine output or register access arrives, or a record is in its
       pipeline
   * - measurement (5)
     - the latch is enabled and the latch watch finds the writer near the
       latch sample or past it, the latch watch is taking in a moved latch, the
       writer writes the first word of a block, or a slot, record or
       configuration change arrives. The latch watch runs behind this gate and
       is clocked at least once per block, so its window opens 69,632 samples
       (68 blocks) before the latch sample, two blocks earlier than the 67,584
       samples that a watch on the free-running clock would need.
   * - DMA writer (6)
     - a record is offered, a record waits in a FIFO or staging register, a
       burst is being issued, written or answered, a RING_FULL or RING_ERROR
       strobe is up, or a ring register strobe arrives, and then for two more
       cycles. BREADY is high only while a burst is outstanding, so the writer
       takes no response on a stopped clock.
   * - scheduler (7)
     - a command, stop, write-back, record, acknowledgement, spacing refusal or
       stream break arrives, or a level it samples has moved (below), or work
       is pending, and then for 8 more cycles
   * - sample ring (8)
     - a word arrives from the FIFO or is being written, a capture or lane read
       is requested or returning, the FIFO clear begins or ends, the ring's
       sleep changes, or the ring memories are settling after a wake
   * - AGC statistics (9)
     - a word is written, a window closes, or a restart arrives
   * - host channel windows (10)
     - a row written back to the window RAM (a channel-window write or an
       acquisition hand-off), an acknowledgement, or a new generation of any
       channel
   * - front-end port, core side (no counter)
     - the FIFO holds a word, its clear handshake runs, the clear level differs
       from the copy that finds its rising edge, the clear-start pulse is high,
       or a lost-count snapshot waits to be taken
   * - stream monitor (no counter)
     - a clear starts, the host clears the flag, the stall prescaler wraps, a
       stall count has to restart, the limit is reached, or the break strobe is
       high
   * - rate switch (no counter)
     - from the ARM write until D is known, and otherwise a register access or
       its response, a commit, a stream break while armed, or a change of the
       FIFO clear level
   * - code-memory arbiter (no counter)
     - the host window or the acquisition engine requests the code memory, or
       the lane acknowledges

The scheduler's levels are the writer's block, the stream start block, the
stream-break level, the sequencer's sleep and propagate, the rate switch's
armed and go, and the tracking group's sleep and settled-awake levels. Each is
compared with the copy the scheduler took at its last clocked edge, so a change
opens the gate in the cycle it arrives. Boff, W and B change only while sleep
or go is low and are not compared. The writer's block steps by one, so only its
lowest bit is compared. Work pending means a job in the job register or the
settling count after it, a command or write-back in its buffer, an eligible or
overrun channel, a start still inside the pick tree's latency, a propagation or
rescale candidate or answer, or a channel about to go to sleep, wake or become
idle. The candidates and the channels about to sleep, wake or become idle are
taken from a flop one cycle late, which the level compare and the 8 further
cycles make safe (see :doc:`design/scheduler`). The 8 further cycles let the
eligibility flops and the four-stage pick tree drain, so that a stopped
scheduler holds exactly the state it would reach with a running clock. Between
the last job of one block and the first of the next the scheduler is gated, and
during an off interval it wakes only for host commands.

The last three units form their enables themselves, from their own request,
``FORCE_CLOCKS`` and the core reset, and have no ``PWR_COUNT`` counter. Each
of them holds to two rules. An event that arrives while its gate is shut
raises the request in the same cycle, which opens the gate at once, so the
unit takes the event at the next edge, and a level event (such as the
scheduler's done) is held at its source until then. None is lost and none is
taken twice. Every ready or accept output is qualified by the unit's own
enable: the FIFO is popped, a word is offered to the ring and a switch is
committed only while the gate is open.

The power controller and the host are gated the same way, on gates that
have no ``PWR_COUNT`` counter of their own.

.. list-table::
   :header-rows: 1

   * - gate
     - open when
   * - power registers
     - a request addresses the power registers, and for the edge that ends
       its response
   * - duty-cycle sequencer
     - a flop of the sequencer or of the settled-awake counts would change,
       for example at a ``DUTY_ENABLE`` set, the writer reaching the
       candidate or Bon, a decision in the pipeline, a state's exit
       condition, or a host wake request (:doc:`design/power` lists every
       term)
   * - ``PWR_COUNT`` counter u (u = 1 to 10)
     - the enable of unit u, or a statistics clear
   * - core-cycle counter, upper part
     - the prescaler wraps, or a statistics clear
   * - block counts
     - the writer's block changes, or a statistics clear
   * - host AXI4-Lite front, decode and channel-window read stages
     - ``AWVALID``, ``WVALID``, ``ARVALID`` or an acquisition hand-off is
       high, until the response has been taken, for the edge that ends
       each one-cycle strobe the front drives, and while a unit owes a late
       answer after a timeout
   * - host global and ring registers
     - a register write or read strobe, a rate-switch commit, and the edge
       that ends each one-cycle strobe they drive
   * - host window RAM port and answer registers
     - the front is open, or the scheduler reads a channel's settings, a host
       access holds the port, the rows are cleared after reset, or an answer
       is sent
   * - interrupt status and ``CH_STOPPED``
     - an event, a register write, or ``irq_o`` about to follow a new status
   * - ``CYCLES`` upper part
     - the prescaler wraps
   * - ``LANE_CYCLES``
     - the lane's enable

Every gate takes ``PWR_CTRL.FORCE_CLOCKS`` and the core reset like the unit
gates above, except the counter gates, whose enable is their count. The
``CYCLES`` and ``PWR_COUNT`` 0 counters each keep a four-bit prescaler on the
free-running clock, and their upper part moves on the edge on which the
prescaler wraps, so the count reads as one binary number.

Three rules hold for every gated unit:

* A request is formed from the unit's inputs in the cycle they arrive, so
  the event is taken on the edge at the end of that cycle. An event that
  cannot be taken then (a valid waiting for a ready) is held at its source
  until the unit has taken it, so no event is lost and none is taken twice.
* Every ready or accept a gated unit drives is qualified by its own gate
  enable, or by a registered term that implies it, so no handshake completes
  on an edge the unit does not see.
* While its gate is shut, a unit's registered outputs keep their value.
  The checker ``msl_top_checker``, which the top-level testbench binds into
  ``msl_top``, checks this and the quiet inputs of every gated unit with one
  assertion per unit, in every top-level test.

The design allows at most 100 flops on the free-running core clock. These
are all that stay there:

* the core reset synchronizer in ``msl_clock_ctrl``,
* the front-end port's synchronizers into the core and the compares on them:
  the FIFO's write pointer (15 flops) with its not-empty compare, the write
  side's acknowledgement and serve count (10), the lost-count request (2) and
  the rate-switch event code (4),
* the stream monitor's stall prescaler (8 flops), so a stopped ``fe_clk_i``
  is found with every gate shut,
* the four-bit prescalers of the ``CYCLES`` and ``PWR_COUNT`` 0 counters.

``make synth`` counts them in the netlist of the linked top (:doc:`synthesis`).
The run on revision d479bd7 gave 52: 31 in the front-end port, 4 each in the
power controller and the host, and 13 in the glue of ``msl_top``. Three of
the glue's were the owner register of the code-memory arbiter between the
host and the acquisition engine, which has since moved behind a gate of its
own, open while either side requests the port or the lane acknowledges. That
leaves 49, counted from the RTL.

Gating is invisible at the ports and in the records, so every test passes with
``FORCE_CLOCKS`` set or clear.

Statistics
----------

The power controller counts, in 64-bit counters, the core cycles and the cycles
in which each unit gate of the first table was enabled. It also counts the blocks that the writer
starts while ``fe_enable_o`` is high (on blocks) and while it is low (off
blocks). Writing 1 to ``PWR_CTRL.STATS_CLEAR`` clears them all in the same
cycle. From these counters software can estimate the dynamic power of
duty-cycled tracking as ``F + (1 - F) x D``, with D the fraction of blocks that
are on blocks and F the share of power that does not scale with the duty cycle.
This is an estimate, not a power analysis, which the next section gives.

Power analysis
--------------

The use-case-4 figure comes from OpenSTA ``report_power`` on the synthesis
netlists of ``make synth`` (``1_2_yosys.v`` of every unit and the glue),
with the switching activity of every cell pin taken from a gate-level
simulation of the same scenario. ``make power`` runs it, and a whole-top
``make pnr`` runs it at the end. OpenSTA reads the typical-corner ASAP7
libraries and the fakeram views. Its two clocks have the simulated periods
(450 MHz core, 8 MHz samples) but no source pin, because OpenSTA gives every
pin of a clock network the full clock rate and ignores its annotation, which
would clock every gated flop on every edge. The ratio is taken on dynamic
power (internal and switching). Leakage is printed but left out.

Activity
~~~~~~~~

The simulation is the ``uc4_power`` test of :doc:`test_plan`, built as in
``make gate-test`` with netlists in place of the RTL and checked against the
reference model as usual: twelve closed-loop channels, 2-bit complex samples at
8 MHz and the core at 450 MHz. Verilator writes one SAIF file per window. A
window starts and ends on a block boundary while the stimulus keeps running.
Verilator traces the ports of every cell instance, so OpenSTA annotates the
pins of every cell from the file, including the output of each clock-gate cell
and the clock pins behind it. A gated flop is therefore clocked in the analysis
exactly as often as its gate opened in the simulation. The simulation has no
delays, so glitches are not counted.

The power run uses the use-case-4 times of the test plan, 5 on, 44 off and
1 wake block, and sets ``DUTY_ENABLE`` at block 26 (plusargs ``+on_blocks``,
``+off_blocks``, ``+wake_blocks`` and ``+enable_block``), so a run covers 86
blocks, about 11 ms of signal and five million core cycles. The off, wake and
on windows together are exactly one period from ``Boff``, so the off window
holds the SLEEP entry once, as every off interval does in operation. The
continuous window is 20 blocks long (``+saif_blocks=20``). The stimulus leaves
a gap on 2 % of the sample clock edges, so every window is about 2 % longer
than its blocks.

==========  ===========================================  ======
Window      Blocks of the run                            Weight
==========  ===========================================  ======
continuous  5 to 25, before ``DUTY_ENABLE``              \-
off         31 to 75, ``Boff`` to ``Bon`` (SLEEP, OFF)   44
wake        75 to 76, ``Bon`` to ``W``                   1
on          76 to 81, ``W`` to the next ``Boff``         5
==========  ===========================================  ======

The continuous power is the power of the continuous window. The duty-cycled
power is the mean of the on, off and wake windows weighted by their lengths,
which are the uc4 times, and ``syn/power.sh`` fails if a window is not as long
as its weight. The statistics read at the end of the duty-cycled part falls
inside the on window, so in the power run it is made without draining the
stream.

Unit groups
~~~~~~~~~~~

The whole top (about 800,000 cells) could not be built in one Verilator run on
the 23 GB build machine. Verilation of the loop engine netlist alone passed
5.5 GB, and the inlining step stalled for more than ten minutes on every
netlist group of 160,000 cells or more. ``POWER_GROUPS`` therefore splits the
units into groups. Each
group is built and simulated on its own with the other units as RTL, and
OpenSTA reads each group's netlists with the SAIF of its own run. A group with
the glue is read as ``msl_top``, with the other units as empty black boxes. The
scenario is the same in every run (same seed, same stimulus), and the run fails
unless every window starts and ends at the same picosecond in every run. The
powers of the groups are added window by window.

The run also fails when a SAIF file or a netlist is missing, when the test
fails, when a report cannot be read, or when fewer than 99.9 % of the pins of a
design are annotated from the simulation in any window. Every cell pin is
traced, so the share is 100 % when the names match. The floor lies well below
that and well above the share of the smallest unit in a group (the sample
ring, about 3 % of its group), so a netlist whose names do not match the
simulation fails the run instead of taking default activity.

The run prints the ratio of the duty-cycled to the continuous dynamic power
and passes only when that ratio is below 40 % and every unit and the glue
were simulated as gates. A run that leaves a unit as RTL prints its figure
for the units it covers and then fails, as it does on a ratio of 40 % or
more or on a summary it cannot read back.

Results
~~~~~~~

The figures below come from ``make power`` on revision 35cca87 with the
netlists of ``make synth`` on revision 7f9c252, in three groups: the glue
with the power controller, the front-end port, the rate switch, the sample
ring and the DMA writer (about 52,000 cells), the correlator lane (51,907
cells) and the host (31,722 cells). All three ``uc4_power`` runs passed with
56 epoch records matched over 5,146,535 core cycles, their windows started
and ended at the same times, and every pin of the three designs took its
activity from the simulation in every window. The run took 13 minutes 42
seconds with the three groups side by side and one compile job each, and
failed because five units ran as RTL.

===============  ==========  =========  =========  =========
Dynamic (mW)     continuous  on         off        wake
===============  ==========  =========  =========  =========
glue group       0.1519      0.1362     0.0706     0.0698
correlator lane  0.1173      0.1214     0.0027     0.0005
host             0.0263      0.0136     0.0265     0.0089
total            0.2955      0.2712     0.0998     0.0792
===============  ==========  =========  =========  =========

=================================  ============  =======================
Figure (these three groups)        Value         Target
=================================  ============  =======================
continuous tracking, dynamic       0.2955 mW
duty-cycled tracking, dynamic      0.1165 mW
duty-cycled over continuous        39.4 %        below 40 %
=================================  ============  =======================

The other units (``msl_data``, ``msl_meas``, ``msl_sched``,
``msl_loop_engine`` and ``msl_acq``) ran as RTL and have no figure, so these
numbers are not the power of the whole design, and they do not show that the
design meets the target. Verilator 5.052 spent more than ten minutes in its
inlining step on the loop engine netlist (160,072 cells) and on a group of
186,000 cells without finishing, and the acquisition engine (345,970 cells)
was not attempted. The data-extraction, measurement and scheduler netlists
have not been simulated as gates either. ``make power`` therefore runs only the
three groups above, prints the units it leaves out and fails, and
``make power POWER_UNITS=all`` runs every group.

Off interval
~~~~~~~~~~~~

In the off interval only the free-running parts should draw power, yet the
off window still takes a third of the continuous power. ``syn/power_detail.tcl``
splits one window by unit, by cell kind and by clock domain. It finds the
share of the clock pins by setting the clock pin of every flop, clock gate and
macro to no activity and taking the power again. ``make power`` writes it for
the off window of every design. The table gives the off window of an earlier
run, on the netlists of revision 9ccc121.

=========================================================  ============  ====
Term                                                       Kind          uW
=========================================================  ============  ====
front-end port, 32 synchronizer flops on the core clock    clock pins    17.4
front-end port, 1,708 flops on ``fe_clk_i``                clock pins    16.1
front-end port, sample path flops and logic                data nets     3.5
sample ring, four ``fakeram7_2048x39`` macros              macro         12.0
sample ring, flops and logic                               mixed         0.9
glue, 592 flops on the core clock and 9 clock gates        clock pins    9.7
power controller                                           mixed         10.7
DMA writer and rate switch                                 mixed         1.3
host, two channel-window macros                            macro         8.2
host, cycle prescaler and other flops, gates and logic     mixed         15.5
correlator lane                                            mixed         2.7
=========================================================  ============  ====

The front-end port has no ``fe_enable`` input and keeps capturing, formatting
and packing samples in the off interval, because the ring writer counts the
words to find ``Bon``. Its core-side synchronizers run on the ungated core
clock in every window. The ring's clock gate opens for every word the port
delivers (``clk_req_o`` includes ``word_i.valid``), about 1.1 million edges per
second in the off window, and the macros sit on that clock. Their ``ce_in`` is
high for only 15 accesses in the whole off window, but the ``fakeram`` Liberty
model charges 1.345 pJ on every clock edge with no condition on ``ce_in``, so
the macros cost 12.0 uW while asleep. The same model makes the two macros of
the second row, which this test never selects, cost as much as the two it
uses. In the host, the channel-window macros are clocked whenever the front
clock gate is open, which is on every AXI4-Lite access. Their power follows
the polling rate of the testbench, which is higher in the off window than in
the on window.

The front-end driver of the testbench does not look at ``fe_enable_o``. It
keeps ``fe_valid_i`` high and drives the synthesized signal and noise on
``fe_data_i`` through the off interval (3.5 to 4.0 transitions per us on each
data bit, against 16 on ``fe_clk_i``). The test plan says nothing about the
pins in the off interval. The 3.5 uW of the port's sample path therefore
depends on the stimulus, while the clock-pin terms do not.

Memory sleep
------------

Every RAM wrapper has a ``sleep_i`` input from the power controller. While it is
high the contents are kept, no access may arrive, and read data are zero. After
``sleep_i`` falls, no access may arrive for ``WakeCycles`` = 4 core cycles. The
wrappers assert both rules with their own counters. The power controller counts
the same cycles once per group behind the sequencer's gate, which stays open
while a count runs, and gives each group a settled-awake level, which the ring, the scheduler and the wake windows of the
gated tracking units use, so that no gated unit needs a running clock to count
them. The ASAP7 ``fakeram`` macros have no sleep pin, so
the wrappers keep this behaviour in their model only and the macro sees no
access.

The loop engine's channel RAM is the one exception to the group level. A
``CH_OL_EPOCH`` write does not wake the tracking group, so the engine keeps that
RAM awake while an open-loop update waits for it, counts the ``WakeCycles``
itself and lets it sleep again once the write is in (:doc:`design/loop`).

There are three sleep groups.

.. list-table::
   :header-rows: 1

   * - group
     - memories
     - asleep while
   * - ring
     - the four sample-ring macros
     - the sequencer is off, the writer has not reached the on block, and no
       start with its first block before ``Boff`` has been taken in this off
       interval
   * - tracking
     - contexts, mailboxes, both loop-state copies, the loop engine's channel
       RAM, data-extraction state, measurement slots, code memory
     - the sequencer is off, every channel that is not idle is asleep, and
       the writer has not reached the on block
   * - acquisition
     - snapshot, hypothesis stores, per-phase maximum
     - no search is running and no acquisition register access has been seen
       for 16 cycles

The writer keeps counting words and the sample index keeps advancing, but from
the entry to OFF until the writer reaches ``Bon + 1`` it writes nothing, so the
first write after the ring wakes comes a whole block later. Those samples are
never used. The acquisition capture is not granted the ring port while the ring
sleeps.

A host access that needs a sleeping memory wakes it. An access to ``CH_CMD``,
the code memory window, or the loop, acquisition or data-extraction register
range, and every acquisition hand-off, wakes the tracking group and the
acquisition group for the rest of the off interval, and the host forwards the
access ``WakeCycles`` cycles later. A start with its first block before
``Boff`` also wakes the ring group (see Starts near an off interval below).
Other accesses are answered as usual.

Duty-cycle sequencer
--------------------

With ``PWR_CTRL.DUTY_ENABLE`` set the sequencer repeats an on interval of
``PWR_ON_BLOCKS`` blocks and an off interval. During the off interval the front
end is switched off for ``PWR_OFF_BLOCKS`` blocks and then given
``PWR_WAKE_BLOCKS`` blocks to settle. The samples of both parts are never used.
For example with 100 on, 890 off and 10 wake blocks at 32 MHz, the front end is
on for about 3.5 ms in every 32.0 ms and the channels track about 3.2 ms of it.

States
~~~~~~

.. list-table::
   :header-rows: 1

   * - state (``PWR_STATUS.STATE``)
     - what happens
   * - 0 ON
     - The front end is enabled and channels track. When the writer reaches
       the candidate block ``Bc``, the sequencer decides the next off interval
       (below).
   * - 1 SLEEP
     - ``fe_enable_o`` is low. Channels finish their blocks before ``Boff``
       and then sleep. When every channel that is not idle is asleep and the
       lane, loop engine, data extraction, measurement and DMA writer have no
       work left, the state moves to OFF.
   * - 2 OFF
     - The ring and tracking memories sleep. When the writer reaches ``Bon``,
       the memories wake, and after ``WakeCycles`` the state moves to WAKE.
   * - 3 WAKE
     - Every sleeping channel is propagated to ``W`` (below). When the last
       propagation has been written back, the channels are active again and
       the state returns to ON with ``Bc = W + PWR_ON_BLOCKS``.

Setting ``DUTY_ENABLE`` while it is clear starts an on interval at the writer's
current block w, so ``Bc = w + PWR_ON_BLOCKS``. Clearing it lets a running off
interval finish, and the sequencer then stays in ON. ``fe_enable_o`` is
``FE_CFG.FE_ENABLE`` while the sequencer is in ON or WAKE, and in SLEEP and
OFF once the writer has reached ``Bon``. Before that it is low, so the front
end always gets ``PWR_WAKE_BLOCKS`` blocks to settle, even when SLEEP lasts
past ``Bon``. A SLEEP entered while every channel is already idle goes to OFF in
the next cycle.

Deciding an off interval
~~~~~~~~~~~~~~~~~~~~~~~~

When the writer reaches ``Bc`` in ON and ``DUTY_ENABLE`` is set, the sequencer
postpones by one block (``Bc = Bc + 1``) while an acquisition search is running
or a rate switch is armed. Otherwise it takes ``Boff = Bc`` and
``W = Boff + PWR_OFF_BLOCKS + PWR_WAKE_BLOCKS``, and checks the measurement
latch against the guarded window::

    [Boff x 1,024 - G,  W x 1,024 + G)        G = PWR_LATCH_GUARD samples

When ``MEAS_CTRL.ENABLE`` is set, the latch checked is S, the current latch
sample (``MEAS_NEXT``), when ``S >= Boff x 1,024 - G``, and otherwise S', the
latch after it (the integer part of the running sum plus the period that the
measurement unit copied for S, see :doc:`interface`). When
that latch lies inside the window, the interval is cut so that it ends before
the latch::

    W' = floor((latch - G) / 1,024)        off blocks = W' - PWR_WAKE_BLOCKS - Boff

If at least one off block is left, the interval runs with ``W = W'``.
Otherwise no off interval is taken, and the next candidate is the first block
that starts at or after ``latch + G``, that is ``Bc = floor((latch + G) /
1,024) + 1``. Then ``Bon = W - PWR_WAKE_BLOCKS``. ``PWR_OFF_BLOCK`` and
``PWR_WAKE_BLOCK`` show ``Boff`` and ``W`` of the interval decided last.

The guard keeps every latch at least G samples from either end of an off
interval, so the lane passes every latch sample and posts the marked record
while the channel is awake. G must be at least two code periods plus 2,048
samples. The reset value, 67,584 samples, is enough at every rate up to
32 MHz.

Software keeps two limits that the sequencer does not check. An off interval
with its settling time must span at least two code periods, so that the gap
always shows in the epoch number, and it must stay below 2^15 code periods
(about 32 s), because the loop engine and data extraction take epoch distances
modulo 2^16. A search must not be started while the sequencer is outside ON,
because its snapshot would hold samples of the switched-off front end.

Channels
~~~~~~~~

While the sequencer is in SLEEP, OFF or WAKE, an active channel is eligible
only for blocks before ``Boff``. A channel whose next block is ``Boff`` or later
and which has no block in flight or in the job register and no record
outstanding becomes sleeping (``CH_STATUS.STATE`` = 3). A channel started in this
time joins the others in the same way. A channel started in this time with its
first block at ``Boff`` or later becomes sleeping within a few cycles, so
``CH_STATUS`` reads 1 or 3 after the start's response, in no fixed order.
Starts with their first block
before W are described under Starts near an off interval below.

A stop of a sleeping channel makes it idle, after its propagation if one is
running. A stream break stops sleeping channels like active ones. Sleeping
channels are never overrun, and their contexts are read only by propagation.

Propagation
~~~~~~~~~~~

In WAKE the scheduler reads the context of every sleeping channel, moves it to
the first sample of block W and writes it back. For a channel whose next block
is n, the skipped sample count is ``N = 1,024 x (W - n)``. The increments in
force at the first sample of block n are the context's ``rates_next`` when
``rates_pending`` is set and its ``code_inc`` and ``carr_inc`` otherwise. With
the code phase P in units of 2^-32 chip (chip times 2^32 plus fraction) and L
the code length::

    T  = P + code_inc x N
    C  = floor(T / 2^32)                  E = floor(C / L)
    code_phase'  = (C - E x L, T mod 2^32)
    epoch_count' = epoch_count + E        (modulo 2^16)
    Q  = carr_phase + carr_inc x N        (carr_inc signed, exact)
    carr_phase'  = Q mod 2^32
    carr_cycles' = carr_cycles + floor(Q / 2^32)    (modulo 2^32)

Every other field becomes what ``context_init`` gives a new start. The
increments in force move into ``code_inc`` and ``carr_inc``, ``fresh`` is set so
that the lane slews the code generator from the seeds, and the running sums,
dumps, tap epoch flags, pending rates, configuration-change flags and latch
flags are cleared. The configuration of the current prompt epoch (``cfg``) is
kept. The channel's next block becomes W, and its next block holds a prompt
boundary when ``code_phase' + 1,024 x code_inc >= L x 2^32``, the rule of a new
start.

A channel whose next block is already at or after W (a start block beyond
the interval) is not propagated and wakes with its context unchanged.

The first record after the wake is therefore epoch ``epoch_count'``, and it
covers the samples from W to the next prompt boundary. Records in between are
never posted. The loop engine and data extraction see the jump in the epoch
number and take it as a gap (:doc:`numerics`, :doc:`navigation`). ``W - n`` must
be below 2^24.

Starts near an off interval
~~~~~~~~~~~~~~~~~~~~~~~~~~~

No channel processes a block from ``Boff`` to ``W - 1``, and a channel gives
the same records whichever state the sequencer is in when its start is taken.
This holds for a ``CH_CMD`` start and for an acquisition hand-off, which starts
the channel in the same way. With n the start block:

.. list-table::
   :header-rows: 1

   * - start block
     - outcome
   * - before ``Boff``
     - The channel processes blocks n to ``Boff - 1`` and then sleeps until
       it is propagated from ``Boff`` to W.
   * - ``Boff`` to ``W - 1``
     - The channel sleeps at once and is propagated from n to W. Its start
       block is never overrun, because none of its samples is read.
   * - W or later
     - The channel waits for block n with its context unchanged.

The overrun rule of :doc:`interface` applies to the first block that the
channel reads, which is n, or W for a start block inside the interval. A
start block before ``Boff`` that the writer is already 63 or more blocks past
stops the channel at once with cause ``OVERRUN``, as at any other time. A
start inside the interval taken when the writer is 63 or more blocks past W
stops the same way.

Two starts need a rule of their own, because the ring sleeps in OFF and the
propagation of WAKE is over in ON.

A start taken in OFF with its first block before ``Boff`` wakes the ring group,
with the tracking and acquisition groups, for the rest of the off interval.
The writer still writes nothing until ``Bon + 1``, so blocks n to ``Boff - 1``
still hold the samples written in ON, and the channel processes them as it
would have in SLEEP. The sequencer stays in OFF and ``fe_enable_o`` stays
low.

A start with its first block before W that meets the end of WAKE is
propagated on either side of it. After the sequencer has returned to ON, a
channel whose next block lies from ``Boff`` to ``W - 1`` is held as in
SLEEP. It becomes sleeping (``CH_STATUS.STATE`` = 3) and is propagated to W
before it is eligible again. This catches a start taken after the last
propagation, and a channel started in WAKE that reaches ``Boff`` only after
the end of WAKE. ``Boff`` and W are those of the interval decided last
(``PWR_OFF_BLOCK`` and ``PWR_WAKE_BLOCK``). Software keeps start blocks out of
earlier intervals. With on intervals of 63 blocks or more such a start block
is always overrun.

For example, with ``Boff`` = 200, 80 off blocks and 4 wake blocks (``Bon`` =
280, W = 284), a start taken in OFF with the writer in block 202 and n = 197
processes blocks 197 to 199 out of the woken ring, sleeps with next block 200,
and is propagated across ``N = 1,024 x 84`` samples. With the writer in block
265 the same start block is overrun. A start with n = 205 is propagated
across ``1,024 x 79`` samples, whether it is taken in OFF, in WAKE or in ON
with the writer in block 281, and its first record is epoch
``epoch_count'``, which covers the samples from block 284 to the next prompt
boundary.

Rate switch
-----------

Firmware changes the sample rate in four steps. It writes the new constants
(``RS_RATE_K``, ``RS_RATIO``, ``RS_INC_SCALE``, ``RS_PERIOD_INT``,
``RS_PERIOD_FRAC``, ``RS_CORE_RATIO``), writes ``RS_CTRL.ARM``, waits for
``RS_CTRL.DONE`` or the ``RATE_SWITCH`` interrupt, and meanwhile switches the
front-end clock when ``fe_rate_switch_o`` strobes.

Arming and the switch block
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A write of ``ARM`` while ``ARMED`` is set is answered with SLVERR. Otherwise
``ARMED`` is set, and the switch waits until the sequencer is in ON with no
channel sleeping and no acquisition search running. In the first such cycle the
switch block is ``B = w + 4``, with w the writer's current block, and B is
shown in ``RS_BLOCK``. Block B is the first block at the new rate.

The front-end port counts the samples it takes since the last FIFO clear, in
the same alignment as the words it packs, and so knows the core block of every
sample. It asserts ``fe_rate_switch_o`` for one ``fe_clk_i`` cycle, in the
cycle after it takes sample ``1,024 x B - 1``. The clock source may switch
after that cycle. The front end must go on delivering samples across the
switch, and the first sample it delivers afterwards is sample ``1,024 x B``.
A sample taken at the edge that ends the strobe cycle is already sample
``1,024 x B``, so a front end that switches on the strobe holds ``fe_valid_i``
low in that cycle.

Dead interval
~~~~~~~~~~~~~

The front-end port reports two events to the core through synchronizers: the
last sample at the old rate was taken, and the first sample at the new rate was
taken. The core counts the core cycles M from the first event to the second
(both pass the same synchronizer, so M is exact to one cycle). The dead
interval, the time by which the first new sample comes later than one old
sample period after the last old one, is then in new-rate samples::

    X = M x RS_CORE_RATIO                 (units of 2^-32 sample)
    Y = RS_RATIO x 2^8                    (units of 2^-32 sample)
    D = (X - Y) >> 24  when X > Y, else 0 (units of 2^-8 sample, RS_DEAD)

``RS_CORE_RATIO`` is new-rate samples per core cycle (UQ0.32) and ``RS_RATIO``
is the new rate over the old rate (UQ8.24). For example a switch from 16 to
32 MHz with no dead time gives M of about 28 cycles at 450 MHz and X close to
Y, so D is 0 or a small fraction. ``RS_CYCLES`` shows M.

Rescale
~~~~~~~

Once D is known, each active channel is rescaled when its next block is B and
it has no block in flight or in the job register and no record outstanding.
The scheduler holds the channel until then. With R = ``RS_INC_SCALE`` (the old
rate over the new rate, UQ8.24) every increment is scaled::

    scale(x) = (x x R + 2^23) >> 24      (code unsigned, carrier signed, 32 bits)

The in-use ``code_inc`` and ``carr_inc`` are scaled, and so is ``rates_next``
when ``rates_pending`` is set, each exactly once. The channel's rate-table entry
in the loop engine is scaled in the same way, and the loop engine converts
frequencies with ``RS_RATE_K`` for this channel from then on. The phases are
then advanced over the dead interval with the scaled in-use increments::

    A_code = (code_inc' x D) >> 8         A_carr = (carr_inc' x D) >>> 8
    T = P + A_code
    carr_phase', carr_cycles' as in propagation with Q = carr_phase + A_carr

When ``T >= L x 2^32`` the prompt boundary fell inside the dead interval. Then
``code_phase' = T - L x 2^32``, ``epoch_count`` and ``late_behind`` each go up
by one and ``prompt_behind`` is set, so the lane ends the prompt epoch at the
first sample of block B. Otherwise ``code_phase' = T`` and the flags are kept.
Running sums, dumps and the other fields are kept, so the records on both
sides of the switch are continuous and the loops keep their lock. The code
generator's LFSR state no longer matches the moved chip, so a rescale with the
phase advance sets ``reslew`` in the context, and the lane reloads the
generator from the seeds and steps it to the new chip at the start of block B
(as for a new start, but with the tap epochs kept). ``A_code``
must stay below half a code period, which holds for dead intervals up to 10 µs
with the C/A code at every rate of the specification. Software keeps the dead
interval below 10 µs and below half a code period for short codes, sets
``FE_STALL_LIMIT`` above the dead interval or to 0, and arms a switch only when
the spacing of every active channel is legal at the new rate (the spacing
table of :doc:`numerics`), because the rescale does not check it. Open-loop
increments are written in the units of the rate in force at ``CH_OL_EPOCH``.

A channel whose next block lies after B (a start block beyond B) has only its
increments and rate-table entry scaled, with no phase advance. A channel
started while ``ARMED`` is set is refused, and so is an acquisition hand-off.

The measurement latch is moved at the same time. When the current latch S lies
at or after sample ``1,024 x B``, its running sum (64 integer and 16 fraction
bits) is converted to the new time line::

    S_new = 1,024 x B + ((S - 1,024 x B) x RS_RATIO >> 24) - D x 2^8
                                          (all in units of 2^-16 sample)

and when S lies before, the same conversion is applied to the next latch when
the latch advances. A converted latch below ``1,024 x B`` is taken as
``1,024 x B``. Later latches add the new period, which the measurement unit
takes from ``RS_PERIOD`` until the commit writes it to ``MEAS_PERIOD``
(:doc:`interface`, Measurements).

The acquisition engine has no part in the switch. Software must not start a
search while ``ARMED`` is set, because a snapshot with samples on both sides of
B mixes two rates.

Completion
~~~~~~~~~~

The switch is complete when every active channel has been rescaled. Then
``FE_RATE_K`` takes ``RS_RATE_K``, ``MEAS_PERIOD_INT`` and ``MEAS_PERIOD_FRAC``
take ``RS_PERIOD_INT`` and ``RS_PERIOD_FRAC``, ``ARMED`` clears, ``DONE`` is set
and the ``RATE_SWITCH`` interrupt is raised. A stream break while ``ARMED`` is
set cancels the switch: ``ARMED`` clears, ``CANCELLED`` is set and nothing is
rescaled. The sequencer takes no off interval while ``ARMED`` is set.

``RS_CTRL.STROBED`` tells software whether the front end was told to switch.
It is set when the core sees the port's last-old event, which follows the
strobe by a few core cycles, and it is cleared by the commit and by the next
ARM. A cancel leaves it as it is. After a cancel with ``STROBED`` set, the
front end runs at the new rate, and software loads ``FE_RATE_K`` and
``MEAS_PERIOD`` itself before it restarts channels. With ``STROBED`` clear the
front end was not told to switch, with two exceptions. A front-end reset that
lands in the core cycle after the strobe edge can clear the port's event
before the core has seen it. A stall that cancels the switch less than three
sample clocks before the port takes sample ``1,024 x B - 1`` can still let
the strobe out, because the port sees the arm level fall only three sample
clocks after the cancel, and the core no longer watches for the event.

Resets
------

A core reset returns the sequencer to ON with ``DUTY_ENABLE`` clear, wakes every
memory, clears the statistics and cancels a switch without a trace, so
``STROBED`` reads 0 afterwards even when the front end has switched. Software
that resets the core during a switch takes the rate from the clock source,
which lies outside the block. A front-end reset alone during an off interval
raises a stream break as at any other time, which stops every channel, and the
sequencer goes on counting blocks from the writer. A front-end reset during a
switch cancels it.
