Propagation unit
================

``msl_sched_prop`` does the arithmetic of :doc:`../power` on one channel context
at a time for the scheduler. A wake (``PropWake``) moves a sleeping channel to
the first sample of block W, and a rescale (``PropRescale``) scales the
increments at a rate switch and advances the phases over the dead interval.
This work is needed only at a wake or a rate switch, so the unit is a small
serial datapath. It takes a request into one context register, sends its
products through one shared ``msl_mul32`` and divides by the code length one
quotient bit per cycle. A request taken in cycle t is answered in cycle t + 45
(wake) or t + 19 (rescale), and ``req_ready_o`` is low from the cycle after the
handshake to the end of the response cycle.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``req_valid_i``, ``req_i``
     - in
     - request (``prop_req_t``): mode, channel, generation, context, W - n
       in ``blocks`` for a wake, ``dead_advance`` for a rescale at block B
   * - ``req_ready_o``
     - out
     - the unit takes a request in this cycle. It falls only after a
       handshake, so a source may commit to a request one cycle ahead.
   * - ``code_length_i``
     - in
     - code length L in chips, 1 to 1,023
   * - ``scale_i``
     - in
     - ``RS_INC_SCALE`` (R) and ``RS_DEAD`` (D) of the rate switch
   * - ``rsp_valid_o``, ``rsp_o``
     - out
     - response (``prop_rsp_t``): channel, generation, new context and
       ``has_epoch``, valid for one cycle

``code_length_i`` and ``scale_i`` are sampled with the request, so they may
change between requests. ``scale_i`` is not read for a wake. The response has
no ready, because the scheduler writes it in the cycle it arrives.

What is computed
----------------

For a wake the increments in force (``rates_next`` when ``rates_pending`` is
set) are multiplied by ``blocks``, and the shift by ten bits makes that N
samples. The code product is added to the phase, and the whole-chip part C
(below 2^35) is divided by L. The remainder is the new chip and the low 16
bits of the quotient are added to ``epoch_count``. The carrier product is
added to ``carr_phase``, and the bits above 32 go into ``carr_cycles``. The
response holds the fields of a new start, with the increments in force in
``code_inc`` and ``carr_inc``, ``fresh`` set and ``cfg`` kept. ``has_epoch``
is the new-start rule ``code_phase' + 1,024 x code_inc >= L x 2^32``.

For a rescale all four increments are scaled as
``(x x R + 2^23) >> 24``. Bit 23 of the product is the rounding bit, so
the rounded value is bits 55 to 24 plus bit 23. ``rates_next`` takes its
scaled value only when ``rates_pending`` is set. With ``dead_advance`` set
the scaled in-use ``code_inc'`` and ``carr_inc'`` are multiplied by D, the
products are shifted right by eight (the carrier one arithmetically), and
added to the phases. If the code phase then reaches L chips, L is taken off,
``epoch_count`` and ``late_behind`` go up by one and ``prompt_behind`` is set.
Without ``dead_advance`` the unit multiplies by zero, so the phases are
unchanged and no wrap is checked. ``has_epoch`` is the lane's rule for the
rescaled context: ``prompt_behind``, or the phase plus 1,023 times the
increment in force reaches L chips.

Schedule
--------

The unit counts steps from the cycle after the handshake (step 0). Every
action happens at a fixed step, and the multiplier's latency of six cycles and
the divider's 35 cycles are built into the step numbers. In simulation the unit
checks that every product and the quotient arrive exactly on the step that
reads them. No step holds more than one carry chain of about 32 bits.

.. list-table::
   :header-rows: 1

   * - step
     - wake
     - rescale
   * - 0, 1
     - multiply ``code_inc`` and ``carr_inc`` (in force) by ``blocks``
     - multiply the in-use ``code_inc`` and ``carr_inc`` by R
   * - 2, 3
     -
     - multiply ``rates_next`` by R
   * - 6
     - code fraction plus the low product word, whole-chip part kept
     - rounded ``code_inc'``
   * - 7
     - carrier fraction, boundary carry, divider starts with C
     - rounded ``carr_inc'``, multiply ``code_inc'`` by D
   * - 8
     - ``carr_cycles'``
     - rounded ``rates_next`` code increment, multiply ``carr_inc'`` by D
   * - 9
     -
     - rounded ``rates_next`` carrier increment, multiply the scaled
       increment in force by 1,023
   * - 13
     -
     - code fraction plus the advance, whole-chip part kept
   * - 14
     -
     - carrier fraction, whole chips of T
   * - 15
     -
     - wrap (subtract L, epoch and flags), ``carr_cycles'``, span kept
   * - 16
     -
     - carry of the boundary test
   * - 17
     -
     - ``has_epoch``
   * - 43
     - remainder, ``epoch_count'`` and ``has_epoch``
     -
   * - 44
     - response
     -
   * - 18
     -
     - response

The fields that are not computed stay in the context register from the
request to the response. For a wake the register is loaded with the fields of
a new start and the increments in force, and for a rescale with the request's
context and ``reslew`` already set.

Throughput
----------

The scheduler reads the next context in the cycle after a response, because the
response takes the RAM port in its own cycle, and the request follows one cycle
later. A wake therefore costs 47 cycles and a rescale 21 cycles per channel.
We design for these worst cases:

.. list-table::
   :header-rows: 1

   * - case
     - cycles per request
     - 64 channels
     - time allowed
   * - wake
     - 47
     - 3,008 (6.7 µs)
     - ``PWR_WAKE_BLOCKS`` of at least one block, 14,400 cycles at 32 MHz
   * - rescale
     - 21
     - 1,344 (3.0 µs)
     - block B, 14,400 cycles at 32 MHz, shared with the lane's 64 blocks of
       at most 72 cycles each (4,608)

So 64 wakes use about a fifth of the shortest settling time, and the channels
are active again well before the writer reaches W. A rescale holds only its
own channel, and the lane works on channels already rescaled in the meantime.
RAM port contention and loop-engine handshakes add a few cycles per request.

Multiplier and divider
----------------------

``msl_mul32`` (``rtl/common``) is the 32 x 32 multiplier that the scheduler
shares with the rate switch and the measurement unit. The loop engine and
acquisition use ``msl_loop_rate_mul`` instead, which rounds its product to an
NCO increment. ``msl_mul32`` takes an operand pair in
every cycle and gives the 64-bit product six cycles later with ``valid_o``. The
low half of a is multiplied in the first two stages and the high half in the
next two, each 16 x 16 partial product as two 8 x 16 products summed a stage
later, so no stage holds more than two 16 x 16 partial products. With
``a_signed_i`` set, b is taken off the upper product word, which gives the
signed product modulo 2^64. That is all the carrier needs, because only the
low 64 bits of Q reach the context. b is always unsigned.

``msl_sched_prop_div`` is an iterative restoring divider. The 35-bit dividend
and the quotient share one shift register, and each cycle makes one 11-bit
compare and subtract. The number of quotient bits per cycle is the parameter
``StepsPerCycle`` (``PropDivSteps`` in ``msl_sched_prop_pkg``). We keep one,
because the wake already fits its time with a wide margin and each further bit
per cycle adds another compare and subtract to the longest path.

Synthesis
---------

``make synth UNIT=msl_sched_prop`` (ASAP7, slow corner, 2,220 ps, ideal
clocks) gave the figures below. Flops are the ``DFFHQx4`` and ``DFFASRHQNx1``
cells of the Yosys statistics.

.. list-table::
   :header-rows: 1

   * - design
     - cells
     - flops
     - area (µm²)
     - worst setup slack (ps)
   * - serial, one quotient bit per cycle
     - 13,461
     - 1,538
     - 1,858.8
     - 870.9
   * - pipelined, for comparison
     - 109,154
     - 14,598
     - 14,991
     - 580.0

The multiplier holds 697 of the flops and the context register 512, and the
divider 61. The worst paths run from the step counter through the
operand select into the first 8 x 16 products of the multiplier.

Checks
------

The module asserts that ``req_valid_i`` is known, that a request it takes
has a known context, code length and (for a rescale) scale, with L not zero,
and that ``req_ready_o`` stays high until a handshake. For a rescale with
``dead_advance`` the advance ``(code_inc' x D) >> 8`` must be below L x 2^31
(half a code period), and a wrap requires ``late_behind`` clear before it.
Products and the quotient must arrive on their steps, and ``msl_mul32``
compares every product with a plain multiplication in simulation.

Testbench
---------

``dv/unit/prop/run.sh`` builds ``tb_msl_sched_prop`` with Verilator and runs
seeds 1 to 4, each with 40,000 random requests after a few directed ones. The
expected context comes from ``tb_prop_ref.cpp``, a separate implementation of
the two formulas in 128-bit integers, and the testbench fills in the kept and
new-start fields. Every field of the response is compared, as well as the
whole response and its cycle (45 cycles after the handshake for a wake, 19
for a rescale).

The testbench holds each request until ``req_ready_o`` takes it, and most
requests wait behind the one before. The requests mix both modes, with
``blocks`` from 0 to 2^24 - 1, code lengths 1 to 1,023 with many short codes,
negative carrier increments, ``rates_pending`` set and clear, D from 0 to
large values, and phases just short of the epoch end so that a rescale wraps
(about 5,800 wraps per seed), also from epoch 0xFFFF. When the random D would
break the half-period limit, the testbench halves it until it fits, and it
clears ``late_behind`` before a wrap. Halfway through, the unit is reset with
one request inside and the next one waiting, and neither may come out. The log lists how
often each case was reached, and a case that was never reached fails the
seed. The test prints ``N passed, N failed`` last.

``dv/unit/mul/run.sh`` checks ``msl_mul32`` on its own over seeds 1 and 2,
each with 200,000 operand pairs (random, with random widths, and the corners 0,
1, 2^31 - 1, 2^31, 2^32 - 1 and 2^16 - 1) in both signed and unsigned mode,
issued in most cycles with random gaps. Each product is compared with the
simulator's own 64-bit product and must come exactly six cycles after its
``valid_i``.
