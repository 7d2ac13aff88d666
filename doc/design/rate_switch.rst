Rate switch
===========

The rate switch (``msl_rate_switch``) moves the receiver from one sample rate to
another while channels keep tracking, as :doc:`../power` describes. It holds the
rate-switch registers, picks the switch block B, arms the front-end port, times
the dead interval between the last old and the first new sample, and hands B
and the scale to the scheduler. The scheduler rescales each channel and tells us
when it is done, and we then commit the new constants to the host. Three other
units take part: the front-end port, which strobes ``fe_rate_switch_o`` and
reports the two sample events, the loop engine, which scales its rate table and
switches to the new rate constant per channel, and the measurement unit, which
moves the latch to the new time line.

Sequence
--------

.. list-table::
   :header-rows: 1

   * - state
     - ``RS_CTRL.ARMED``
     - leaves when
   * - ``StIdle``
     - 0
     - ARM is written
   * - ``StWaitOn``
     - 1
     - ``pwr_on_i`` is high and ``acq_busy_i`` is low, then B = w + 4
   * - ``StWaitStream``
     - 1
     - the stream runs (``clearing_i`` low for two cycles) and the port shows no
       event, then the target is set
   * - ``StWaitLast``
     - 1
     - the port reports the last old sample
   * - ``StTiming``
     - 1
     - the port reports the first new sample, then M is known
   * - ``StCompute``
     - 1
     - D is known (8 cycles)
   * - ``StGo``
     - 1
     - ``sched_done_i`` is high, which commits the switch

A stream break (``stream_break_i``, the one-cycle break strobe) in any state
but ``StIdle`` cancels the switch and sets ``CANCELLED``, unless the scheduler
reports done in the same cycle, in which case the switch commits. A core reset
returns to ``StIdle`` with every register at its reset value.

``STROBED`` is set when ``fe_event_i`` shows ``RsEventLast`` in
``StWaitLast``, also in a cycle that cancels. We set it in no other state,
because the port's return from ``RsEventFirst`` to ``RsEventNone`` changes
both bits at once and may show ``RsEventLast`` for a cycle in the
synchronizer. The commit and the next ARM clear it, and a cancel keeps it.

An ARM write copies ``RS_RATE_K``, ``RS_RATIO``, ``RS_PERIOD_*``,
``RS_CORE_RATIO`` and ``RS_INC_SCALE`` into working registers, and the switch
runs on those copies. Firmware can therefore write the registers for the next
switch at any time, and the scale that the scheduler sees stays constant while
go is high. A write of ARM while ``ARMED`` is set is answered with SLVERR and
changes nothing, including the W1C bits of the same write. Every register
access is answered in the next cycle.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``test_mode_i``, ``clk_force_i``, ``clk_en_o``
     - in/in/out
     - 1
     - scan mode, gate forced open (``FORCE_CLOCKS``), our gate's enable
   * - ``reg_req_valid_i``, ``reg_req_i``, ``reg_rsp_valid_o``, ``reg_rsp_o``
     - in/in/out/out
     - unit port
     - registers 0x00C0 to 0x00FF
   * - ``write_block_i``, ``stream_start_block_i``, ``clearing_i``
     - in
     - ``block_t``, 1
     - ring writer's block, first block of the stream, FIFO clear
   * - ``stream_break_i``
     - in
     - 1
     - stream-break strobe
   * - ``pwr_on_i``, ``acq_busy_i``
     - in
     - 1
     - sequencer in ON with no channel sleeping, acquisition search running
   * - ``fe_arm_o``
     - out
     - ``rs_fe_arm_t``
     - arm level (``arm``) and target block (``target``) to the front-end port
   * - ``fe_event_i``
     - in
     - ``rs_event_e``
     - synchronized event code from the front-end port
   * - ``sched_o``, ``sched_done_i``
     - out/in
     - ``rs_sched_t``, 1
     - switch block and scale to the scheduler, every channel rescaled
   * - ``host_o``
     - out
     - ``rs_host_t``
     - ``armed`` is ``RS_CTRL.ARMED``, and ``irq`` the ``RATE_SWITCH``
       interrupt pulse. The host loads ``FE_RATE_K`` and ``MEAS_PERIOD`` from
       ``rate_k``, ``period_int`` and ``period_frac`` while ``commit`` is high
   * - ``meas_o``
     - out
     - ``rs_meas_t``
     - go, B, ``RS_RATIO``, D and the new period to the measurement latch

``sched_o.armed`` is ``RS_CTRL.ARMED``. ``sched_o.block`` holds B from the
cycle after it is taken until the next ARM, so it is stable while go is high.
No channel can reach block B before go rises, because block B is complete only
about 1,024 new-rate samples after the first new sample, while D is known a few
dozen core cycles after it. ``sched_o.go`` rises once
D is known. ``host_o.commit`` and ``host_o.irq`` are high in the cycle in which
``sched_done_i`` is seen during go, and go falls at the end of it. The host,
the loop engine and the measurement unit therefore all change to the new
constants at the same edge.

Clock gate
----------

We run on our own gated clock. From the ARM write until D is known
(``StWaitOn`` to ``StCompute``) the gate stays open, because the switch block
is taken from the writer's block in the first cycle that allows it and the
dead-interval count ``cycles_q`` must see every core cycle between the port's
two events. Outside that span the gate opens only for:

* a register request and the cycle of its response,
* ``sched_done_i`` during go (the commit),
* ``stream_break_i`` while armed (the cancel),
* a change of ``clearing_i`` against our copy ``clearing_q``,
* a product still in the multiplier after a cancel, and the two subtract
  stages behind it.

So in ``StIdle`` and in ``StGo`` the unit is stopped. A request opens the gate
in the cycle it rises, so every register access is still answered in the next
cycle and ``host_o.commit`` comes in the cycle in which the scheduler reports done.
``host_o.commit`` is qualified by our enable. ``sched_done_i`` is the scheduler's
level and stays high until go falls. An assertion on the free-running clock
checks that the state, the arm level, the status bits and the response do not
change in a cycle without a request.

Switch block and the crossing
-----------------------------

We take ``B = w + 4`` in the first cycle of ``StWaitOn`` in which the sequencer
is on and no search runs, with w the writer's current block. The front-end
port does not know the core's block numbers. It counts the samples it has
accepted since the last clear, and sample k of that count is sample k after
the first sample of block ``S0`` (``stream_start_block_i``). We therefore send
the target ``(B - S0) mod 256``. The port and its side of the crossing are
described in :doc:`frontend`.

B must lie far enough ahead that the port is armed before it takes sample
``1,024 x B - 1``. When B is taken, the samples that the port has accepted but
the ring has not yet counted are at most these:

.. list-table::
   :header-rows: 1

   * - where
     - samples
   * - half pair, delay line, packer and finished word
     - 63
   * - FIFO (16 words)
     - 256
   * - ring input register
     - 16

The writer's block w holds at most 1,024 counted samples, so the port has
accepted at most ``1,024 x (w - S0) + 1,023 + 335`` samples at that point. From
then on we need 3 core cycles to raise the arm level, and the port needs up to
5 sample cycles (three synchronizer stages, one cycle of metastability and
the arming cycle). The core runs at least 1.5 times as fast as the sample
clock at every rate, so this takes at most 7 samples, and the port is armed
after at most ``1,024 x (w - S0) + 1,365`` samples. The last old sample is
``1,024 x (w - S0) + 4,095``, so the margin is at least 2,730 samples, more
than two blocks, at every sample rate and core ratio. The same bound shows that
the port's block count is at most 4 blocks behind the target when it arms, far
inside the 256 blocks of the target's range.

If the ARM comes during a clear, B is still taken as above, but we wait until
the stream runs before we send the target, because ``S0`` is set when the ring
leaves the clear. The writer's block then becomes ``S0`` or ``S0 - 1``, so the
target is 3 or 4 and the port's count starts from zero. We also wait for the
port's event code to return to ``RsEventNone``, which it does a few cycles after
the arm level of the previous switch fell.

The dead interval
-----------------

The port moves its event code from 00 to 01 at the edge that takes the last
old sample, and from 01 to 11 at the edge that takes the first new one. Both
steps cross through the same two-stage synchronizer, so the core sees them with
the same latency, and M (``RS_CYCLES``) is the time between the two edges,
exact to one core cycle. Had the port registered each event one sample cycle
after its sample, M would be off by the difference of the old and the new
sample period.
``cycles_q`` is set to 1 in the cycle after the first step is seen and counts
up to the cycle in which the second step is seen. It saturates at 2^32-1.

D is then computed over 8 cycles. The 32 x 32 product ``X = M x RS_CORE_RATIO``
comes from ``msl_mul32`` after 6 cycles, and ``X - RS_RATIO x 2^8`` is taken
in two 32-bit halves. A borrow out of the high half means X < Y, and D is 0.
Otherwise D is bits 55:24 of the difference, saturated at 2^32-1, which only a
dead interval of more than 2^24 samples reaches. For example, a switch from 16
to 32 MHz at 450 MHz has ``RS_CORE_RATIO`` = 305,419,897 and ``RS_RATIO`` =
0x0200_0000. M = 28 gives X < Y and D = 0, and M = 29 gives
``(8,857,177,013 - 8,589,934,592) >> 24`` = 15, that is 15/256 of a sample.

Loop engine
-----------

The loop engine keeps a switched bit per channel. A rescale request
(``rescale_i``) reads the channel's rate-table entry, and
both increments go through a second ``msl_loop_rate_mul`` with a rounding
shift of 24, which computes ``(x x RS_INC_SCALE + 2^23) >> 24`` on 32 bits
(code unsigned, carrier signed). ``rescale_ready_o`` rises only when both
results are ready, about 9 cycles after the request, and the table takes the
scaled entry at the handshake edge, so a read sees it from the next cycle on.
A table write to the same channel between the read and the handshake makes the
result stale, and it is computed again. The scheduler never lets that happen,
because it rescales a channel only when nothing of it is in flight. The
handshake sets the switched bit, unless the request's generation is no longer
the channel's.

While its bit is set, a channel's closed-loop records are filtered with
``rs_rate_k_i`` instead of ``rate_k_i``, and a start of the channel converts its
frequencies with it too. ``rs_commit_i`` clears every bit, in the cycle in which
the host loads ``FE_RATE_K`` with the same value, so no record sees a mix of the
two. A start that the scheduler takes clears the channel's bit.

Measurement latch
-----------------

When ``rs_i.go`` rises and the latch is enabled, ``msl_meas`` checks the
current latch S against ``1,024 x B``. B carries only 32 bits, so we take its
upper bits from the writer's block, corrected by one where the low 32 bits wrap
between the two. When S lies at or after ``1,024 x B`` the running sum is
converted at once::

    S_new = 1,024 B + ((S - 1,024 B) x RS_RATIO >> 24) - D x 2^8

in units of 2^-16 sample over all 80 bits. When the dead interval carries the
latch back before B, the subtraction of ``D x 2^8`` borrows out of the top
word, and we then load ``1,024 x B`` with a zero fraction instead. For
example, a latch two samples into B at a ratio of 2 with a dead interval of
159.9 samples lands at B's first sample.

When S lies before ``1,024 x B``, the conversion is applied to the next latch
right after the latch advances. If that latch still lies
before ``1,024 x B`` it waits for the next advance again, which never happens
with a legal period, because a period of at least 131,072 samples carries S
past the switch block. The difference ``S - 1,024 x B`` must be below 2^48
samples, and an assertion checks it.

The conversion takes 15 cycles, with one 32-bit add or subtract per cycle and
the two partial products of the difference and ``RS_RATIO`` through one
``msl_mul32``. While it runs the latch is not offered to the lane and does
not advance. Afterwards the latch unit's period copy is loaded with
``RS_PERIOD_INT`` and ``RS_PERIOD_FRAC`` as they were at go, the next latch is
prepared again, and every advance until go falls copies that period in place
of ``MEAS_PERIOD``. After the commit ``MEAS_PERIOD`` holds the same values. A cancel drops a pending
conversion, and a write that enables the latch does too.
