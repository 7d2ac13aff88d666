Power controller
================

``msl_pwr`` runs the duty cycle of :doc:`../power`. It decides when the front
end goes off, tells the scheduler when channels must sleep and be propagated,
drives the sleep inputs of the three memory groups with a settled-awake level
for each, and holds the power registers and statistics. Only the four-bit
prescaler of the core-cycle counter sees every core clock edge. The sequencer,
the registers and every counter run behind gates of their own, which open in
the cycles in which they have something to do. The registers themselves are
listed in :doc:`../interface`.

The unit has three files besides its package ``msl_pwr_pkg``:

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``msl_pwr``
     - top, clock enables and the port assertions
   * - ``msl_pwr_seq``
     - sequencer state, decision pipeline, sleep groups, settled-awake counts,
       host wake handshake, ring write hold, and the sequencer's clock gate
   * - ``msl_pwr_regs``
     - settings, status reads, the 64-bit counters and the block counts, each
       with its clock gate

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``test_mode_i``
     - in
     - opens every gate for scan
   * - ``reg_req_valid_i``, ``reg_req_i``, ``reg_rsp_valid_o``, ``reg_rsp_o``
     - in/out
     - unit register port (``UnitPower``), answered in the next cycle
   * - ``write_block_i``
     - in
     - the writer's current block w
   * - ``fe_enable_cfg_i``
     - in
     - ``FE_CFG.FE_ENABLE``
   * - ``fe_enable_o``
     - out
     - front-end enable, a flop
   * - ``meas_enable_i``, ``latch_sample_i``, ``latch_after_i``
     - in
     - ``MEAS_CTRL.ENABLE``, the current latch S and the one after it S'
   * - ``acq_busy_i``, ``acq_access_i``
     - in
     - a search is running, an acquisition register request in this cycle
   * - ``rs_armed_i``
     - in
     - ``RS_CTRL.ARMED``
   * - ``sched_o``
     - out
     - ``pwr_sched_t``: sleep, propagate, Boff and W
   * - ``sched_asleep_i``, ``sched_prop_done_i``
     - in
     - every channel that is not idle sleeps, no channel waits for propagation
   * - ``sched_ring_wake_i``
     - in
     - one-cycle pulse, a start with its first block before Boff was taken
       while the sequencer was outside ON
   * - ``clk_req_i``, ``clk_en_o``
     - in/out
     - per unit, indexed by ``pwr_count_e`` from 1
   * - ``force_clocks_o``
     - out
     - ``PWR_CTRL.FORCE_CLOCKS``, for the host's own gates
   * - ``mem_sleep_o``
     - out
     - ``mem_sleep_t``: ring, tracking and acquisition groups, flops
   * - ``mem_settled_o``
     - out
     - ``mem_awake_t``: per group, asleep no longer and awake for at least
       ``MemWakeCycles`` cycles
   * - ``mem_wake_req_i``, ``mem_awake_o``
     - in/out
     - host wake handshake
   * - ``ring_write_hold_o``
     - out
     - the ring writer must write nothing
   * - ``wake_irq_o``
     - out
     - one-cycle pulse when WAKE returns to ON (IRQ bit 12)
   * - ``on_o``
     - out
     - the sequencer is in ON, no decision is under way and
       ``sched_prop_done_i`` is high, for the rate switch

Sequencer
---------

The state flop holds the four states of the specification. Every block
comparison is the sign of a 32-bit difference, so "w reaches b" is
``!(w - b)[31]``.

.. list-table::
   :header-rows: 1

   * - state
     - outputs
     - leaves when
   * - ON
     - ``fe_enable_o`` follows ``FE_CFG.FE_ENABLE``
     - a decision takes an off interval (to SLEEP)
   * - SLEEP
     - ``fe_enable_o`` low until w reaches Bon, ``sched_o.sleep`` high
     - ``sched_asleep_i`` and ``units_idle_i`` are high (to OFF in the next
       cycle)
   * - OFF
     - ring and tracking groups asleep until w reaches Bon
     - ``MemWakeCycles`` cycles after w reaches Bon (to WAKE)
   * - WAKE
     - ``fe_enable_o`` follows ``FE_CFG.FE_ENABLE``, ``sched_o.propagate``
       high
     - ``sched_prop_done_i`` is high (to ON, with ``Bc = W + PWR_ON_BLOCKS``)

When the writer reaches Bon in OFF, both groups wake in the next cycle and we
count ``MemWakeCycles`` (4) cycles before entering WAKE, so the scheduler may
read contexts in the first cycle of WAKE. ``fe_enable_o`` rises in the cycle
after the writer reaches Bon, in SLEEP or OFF, so the front end gets its whole
settling time even when the channels were slow to fall asleep.

A write of ``PWR_CTRL`` with ``DUTY_ENABLE`` set while the bit is clear loads
``Bc = w + PWR_ON_BLOCKS``. A WAKE that ends in the same cycle overrides it.
Clearing the bit only stops new decisions.

In ON, ``sched_prop_done_i`` stays low while a channel held inside the last
off interval waits to be propagated (:doc:`scheduler`), and ``on_o`` follows
it one cycle later. The rate switch takes its switch block only while
``on_o`` is high, so no channel is asleep when it does. ``sched_prop_done_i``
also falls for a cycle or two at every command in ON, which only delays the
rate switch.

Deciding an off interval
~~~~~~~~~~~~~~~~~~~~~~~~

In ON with ``DUTY_ENABLE`` set, the cycle in which w reaches Bc either
postpones (``Bc + 1``, when ``acq_busy_i`` or ``rs_armed_i`` is high) or
captures Bc, S, S', ``MEAS_CTRL.ENABLE`` and the settings of that cycle into a
three-stage pipeline. No stage has more than one add in series, and none is
wider than 44 bits:

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - capture
     - block leads of both latches over Boff (``S[41:10] - Bc``, 32 bits),
       ``span = PWR_OFF_BLOCKS + PWR_WAKE_BLOCKS``
   * - 1
     - ``d + G`` and ``d - G`` for both latches, where d is the lead with the
       low 10 bits of the latch appended
   * - 2
     - pick S when ``dS + G >= 0`` and S' otherwise, test
       ``d - G < span x 1,024``, and form ``cut = (d - G) >>> 10``,
       ``cut - PWR_WAKE_BLOCKS`` and ``((d + G) >>> 10) + 1``
   * - 3
     - take or not, then W, Bon (``W - PWR_WAKE_BLOCKS``) or the next Bc, each
       as Boff plus a relative value

Everything after the capture is relative to Boff, so the divisions by 1,024
are arithmetic shifts of the offsets and no 64-bit add is needed. The offset d
is taken modulo 2^42, the range of sample indices that 32-bit block numbers
cover, in the same way as the block comparisons. A latch more than 2^41
samples (about 19 hours at 32 MHz) from Boff is therefore seen at its
nearest alias.

For example, with Boff = 1,000, 10 off blocks, 2 wake blocks, G = 4,096 and
S = 1,010,000, we get d = -14,000, so S lies before the window start
(``d + G < 0``) and S' is checked. With S' = 1,030,000, d = 6,000 lies in the
window (``6,000 - 4,096 < 12 x 1,024``), ``cut = 1`` and ``cut - 2 < 1``, so no
interval is taken and the next candidate is ``1,000 + (10,096 >>> 10) + 1 =
1,010``.

The outcome is applied in the fourth cycle after the capture, so
``fe_enable_o`` falls and ``PWR_STATUS`` shows SLEEP three cycles later than
a zero-latency sequencer. Except at a FIFO clear the writer needs 64 words for
a block, so the decision lands in block Boff. Because every value is captured in
the reach cycle, the latency changes nothing else that can be seen outside:
writes and latch moves in the following cycles do not affect the decision.
While a decision is in the pipeline, ``on_o`` is low and no other candidate
is checked. A candidate that the writer has already reached when a decision
without an interval comes out is checked in the next cycle, on that cycle's
values. This needs the writer to move on by a block within those cycles,
which only a FIFO clear right after a block boundary can do.

Two things can arrive while a decision is in the pipeline. A ``DUTY_ENABLE``
set keeps its Bc against a decision without an interval. A host wake request
in the capture cycle or later is remembered and counts from the outcome when
an interval is taken, as it would have in SLEEP.

Normally the writer reaching Bon puts the sequencer back in step. When the
writer has already passed Bon as OFF begins (a very short interval and slow
sleeping channels), the three cycles carry on through WAKE and ON. A block
start that falls inside them is then counted on the other side of the
``fe_enable_o`` edge than a zero-latency sequencer would count it.

Memory sleep groups
-------------------

The three ``mem_sleep_o`` bits are flops computed from the next state:

.. list-table::
   :header-rows: 1

   * - group
     - asleep while
   * - ring
     - OFF, the writer has not reached Bon, the wake count has not started
       and no ring wake has been seen in this OFF
   * - tracking
     - the ring condition, ``sched_asleep_i`` and no host wake in this off
       interval
   * - acquisition
     - no search, no acquisition register request in the last 16 cycles
       (asleep in the 17th cycle after the last one), and no host wake in
       this off interval

The tracking group follows ``sched_asleep_i``, so it also wakes when the
scheduler has a command or write-back pending during OFF.

Each group has a saturating count of the cycles since its sleep bit was last
high, and ``mem_settled_o`` is high for a group whose sleep bit is low and
whose count has reached ``MemWakeCycles``. With the sleep bit falling at the
edge that starts cycle t, the level rises at the edge that starts cycle
t + 4, the first cycle in which a RAM wrapper accepts an access. The ring
grants its port, and the scheduler reads and writes contexts, only while the
level of their group is high. ``msl_clock_ctrl`` keeps the lane, loop engine, data
extraction and measurement gates open while the tracking group is awake but
not settled, and the acquisition gate likewise for its group, so that the
wrappers' own counters run down in step.

A ``sched_ring_wake_i`` pulse that arrives in OFF sets a flag that keeps the
ring group awake until the sequencer leaves OFF. It counts as a host wake as
well, so the tracking and acquisition groups stay awake with it. The ring
wakes in the cycle after the pulse and is settled four cycles later. The lane
waits for the ring's settled level like any other reader, so a channel started
in OFF with blocks before Boff reads them as it would have in SLEEP. The
writer stays held, so those blocks still hold the samples written in ON. A
pulse in SLEEP or WAKE is ignored, because the ring is awake there anyway.

A host access that needs the memories raises ``mem_wake_req_i`` and holds it
until ``mem_awake_o``. Outside ON a request sets a flag that keeps the
tracking and acquisition groups awake until the sequencer is back in ON.
``mem_awake_o`` is high when the tracking group, and outside ON also the
acquisition group, has been awake for at least ``MemWakeCycles`` cycles. In
ON no host access needs the acquisition memories, so the grant does not wait
for them. From a sleeping off interval the grant comes five cycles after the
request.

The ring write hold is set on entry to OFF and cleared when the writer reaches
``Bon + 1``. The output compares the live ``write_block_i`` with a registered
``Bon + 1`` so that the first word of block ``Bon + 1`` is written even when it
arrives in the cycle in which the block number changes. This is the only path
from a port to a port. It is a 32-bit compare and an AND.

Registers and statistics
------------------------

The settings are stored in their field widths: ``PWR_ON_BLOCKS`` and
``PWR_OFF_BLOCKS`` in 21 bits, ``PWR_WAKE_BLOCKS`` in 8 and
``PWR_LATCH_GUARD`` in 32. Higher bits read as 0. ``PWR_OFF_BLOCK`` and
``PWR_WAKE_BLOCK`` change only when an interval is taken, so a decision
without an interval leaves them showing the last interval.

Each 64-bit counter is a 32-bit low half, a carry flop and a 32-bit high half.
The carry is set on the edge on which the low half wraps and added to the high
half on the counter's next edge, so the true value is
``(high + carry) x 2^32 + low``. A read of a low half captures ``high + carry``
into that counter's own capture register, which the next read of its high
half returns. ``STATS_CLEAR`` zeroes the counters, carries, captures and block
counts on the edge of the write.

Counter u (1 to 10) sits behind its own ``msl_clock_gate``, opened by
``clk_en_o[u]`` or a statistics clear, and adds one on every edge it sees. It
therefore counts the same edges as the unit it measures, and the enable has no
path into an adder. The clock request reaches the counter's gate as late as it
reaches the unit's own gate, so this is no harder to time than the unit. A
read returns every enabled cycle up to the edge before the read.

Counter 0 must count every cycle. Its low four bits are a prescaler on the
free-running clock, and its other 60 bits (a 28-bit part, the carry and the
high half) run on a gate that opens in the cycle in which the prescaler is all
ones, so the prescaler wraps and the upper part steps on the same edge. The
four prescaler flops are the only flops of ``msl_pwr`` on the free-running
clock, and the upper part sees one edge in 16.

The block counts run on a gate that opens when ``write_block_i`` differs from
the copy taken at the last block edge, so they move only at a block tick.

A block start is a cycle in which ``write_block_i`` differs from its value in
the cycle before. It counts as an on block when ``fe_enable_o`` is high in that
cycle. Because the decision is taken as the writer enters Boff, block Boff
counts as an on block and block Bon as an off block, which gives exactly
``PWR_OFF_BLOCKS`` off blocks per uncut interval.

``clk_en_o`` is ``clk_req_i | FORCE_CLOCKS``, and all ones while ``rst_ni`` is
low so that every gated unit sees its reset at a clock edge.

The register block's gate opens for a request and for the edge after it,
which ends the response. The sequencer's gate opens in every cycle in which
one of its flops would take a new value. The terms are the ``DUTY_ENABLE`` set,
the writer reaching the candidate in ON, a decision in the pipeline, the
delayed load of the ring-hold end, a ring wake pulse, SLEEP with
``sched_asleep_i`` and
``units_idle_i``, OFF with the writer at Bon or the wake count running, WAKE
with ``sched_prop_done_i``, a host wake request, a pending ``wake_irq_o``, a
move of the acquisition idle count, a change of any sleep bit or of
``fe_enable_o`` or ``on_o``, a settle or settled-awake count still running,
and the ring hold ending. In a long ON or OFF the gate stays shut between the block ticks
that matter to it. The assertion ``SeqQuietWhenGated`` checks on the
free-running clock that no next-state value differs from its flop while the
gate is shut. The sequencer counts settled-awake cycles behind this gate as
well, since a running count is itself one of the terms.

Counters 0 to 6 sit at offsets 0x20 to 0x57 and counters 7 and up at 0x60
onward, so that ``PWR_ON_COUNT`` and ``PWR_OFF_COUNT`` keep their addresses. For
example the scheduler's counter (7) is read at 0x0560 and 0x0564.

Clock control
-------------

``msl_clock_ctrl`` (``rtl/pwr/msl_clock_ctrl.sv``) sits beside ``msl_pwr`` in
``msl_top``. It holds the core reset synchronizer and the clock gates of the
eight units that ``msl_top`` clocks from outside, forms every unit's clock
request and hands the whole vector to ``msl_pwr`` as ``clk_req_i``. The enables
that come back as ``clk_en_o`` open the gates. The acquisition engine and the
host's channel windows keep their gates inside, so only their requests pass
through here. The front-end port, the stream monitor, the rate switch and the
code-memory arbiter form their own enables and do not appear at all.

.. list-table::
   :header-rows: 1

   * - request (``PWR_COUNT`` index)
     - terms
     - gate
   * - lane (1)
     - a job offered, the lane busy, a code-memory access from the host or the
       acquisition fill, tracking waking
     - ``u_lane_clock_gate``
   * - acquisition (2)
     - the engine's own request, acquisition waking
     - inside ``msl_acq``
   * - loop engine (3)
     - the engine busy, an epoch record, a start, an open-loop update or flag
       write, a bit-sync report, a register request, a rescale, a rate-switch
       commit, tracking waking
     - ``u_loop_clock_gate``
   * - data extraction (4)
     - the unit busy, a loop-engine output, a register request, tracking
       waking
     - ``u_data_clock_gate``
   * - measurement (5)
     - the unit busy, the latch watch near the latch or still settling, the
       first word of a block, a slot, a data-extraction output, a
       ``MEAS_CTRL.ENABLE`` set, a rate-switch go, tracking waking
     - ``u_meas_clock_gate``
   * - DMA writer (6)
     - the writer busy, an epoch, measurement or navigation record offered
     - ``u_dma_clock_gate``
   * - scheduler (7), ring (8), AGC statistics (9)
     - the unit's own ``clk_req_o``
     - ``u_sched_clock_gate``, ``u_ring_clock_gate``,
       ``u_fe_stats_clock_gate``
   * - host channel windows (10)
     - the host's ``chan_clk_req_o``
     - inside ``msl_host``

Tracking waking is the window in which the tracking group's sleep bit is low
but ``mem_settled_o.track`` is not yet high, and acquisition waking the same
for its group. The gates stay open through it so that the wake counters in the
RAM wrappers run down in step with the core.

Three other small pieces of logic between units sit here as well, so that
``msl_top`` holds only instances and nets. ``units_idle_o`` tells the
sequencer that no job is offered and the lane, loop engine, data extraction,
measurement unit and DMA writer are idle. ``ring_write_enable_o`` is the
inverse of the ring write hold. ``start_done_o`` tells the host that the
scheduler has taken or refused the Init command of a start.

The reset synchronizer is ``msl_sync_reset`` with two stages, so the core
leaves reset on the second core clock edge after ``core_rst_ni`` rises. In test
mode the pin drives the core reset directly. Because ``msl_pwr`` holds every
enable high while the core is in reset, every gated unit sees the end of its
reset on a clock edge.

Assertions
----------

``msl_pwr`` checks that ``mem_awake_o`` and ``sched_o.propagate`` never come
before the groups have been awake for ``MemWakeCycles`` cycles, that
``fe_enable_o`` is low only in SLEEP and OFF (given the enable was set) and
low on entry to SLEEP, that
every state change is one of the four legal ones, and that ``sched_o`` and
``wake_irq_o`` agree with the state. ``msl_pwr_regs`` checks one response per
request and that every request, enable and block change finds its gate open,
and ``msl_pwr_seq`` the internal invariants of the pipeline and the groups
and that its shut gate loses no update.

``msl_clock_ctrl`` checks its gates and its reset:

.. list-table::
   :header-rows: 1

   * - assertion
     - rule
   * - ``GateOpenOnRequest``
     - every requested gate is open
   * - ``GateShutWithoutRequest``
     - a gate without a request is shut unless the clocks are forced (by
       ``FORCE_CLOCKS`` or the core reset)
   * - ``GatesOpenInReset``
     - between the release of ``core_rst_ni`` and the release of the core,
       every gate is open and the clocks are forced
   * - ``CoreResetTwoEdgesLate``
     - after the pin rises, the core stays in reset for two more edges
   * - ``CoreReleaseHeld``
     - the core leaves reset only after the pin has been high for two edges

The reset assertions do not apply in test mode.

Unit test
---------

``dv/unit/pwr/run.sh`` builds ``tb_msl_pwr`` with Verilator and runs eight
seeds of 1.5 million cycles (about ten seconds each). Blocks last 6 to 30
cycles, so the testbench sees far more intervals than real time would give. The testbench has its own reference of the
sequencer, written from :doc:`../power` with 64-bit sample indices and 64-bit
block numbers. The stimulus is a writer that skips blocks now and then, latch
positions placed at the start, middle and end of the next guarded window and
just outside it, for S and for S', acquisition searches and armed rate
switches, a scheduler stand-in that answers on ``sched_o`` after random
delays or at once, host wake requests, random register traffic including
holes and writes of read-only registers, ``STATS_CLEAR``, ring wake pulses
from the scheduler stand-in outside ON, and core resets aimed at each state.

The state, ``fe_enable_o``, the ring and tracking sleep bits, ``sched_o``,
``wake_irq_o`` and the ring hold must match the reference within the three
cycles of the decision latency, and ``PWR_STATUS``, ``PWR_OFF_BLOCK`` and
``PWR_WAKE_BLOCK`` reads the same way. ``fe_enable_o``, the acquisition sleep
bit and ``wake_irq_o`` each have their own window, because they mix delayed
and undelayed inputs. A block that starts while the reference enable is not
the same over that window may count as on or off. Every other register read,
the counters and the clock enables must match exactly, with each counter
counting the enabled cycles up to the edge before its read. ``mem_awake_o`` is checked
against the sleep bits seen at the ports. The counter carry is reached by
forcing a low half close to its wrap and then reading the pair. A run fails
unless it saw cut and uncut intervals, decisions without an interval, a
candidate reached by a skip, postponements for a search and for a rate switch,
latches at the start, middle and end of the window, a latch found through S', a
``DUTY_ENABLE`` cleared in an interval, host wakes and ring wakes in OFF, SLVERR,
``STATS_CLEAR``, the carry and resets.
