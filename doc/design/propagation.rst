Propagation unit
================

``msl_sched_prop`` does the arithmetic of :doc:`../power` on one channel context
at a time for the scheduler. A wake (``PropWake``) moves a sleeping channel to
the first sample of block W, and a rescale (``PropRescale``) scales the
increments at a rate switch and advances the phases over the dead interval.
The unit is a plain pipeline: it takes a request in every cycle, answers every
request exactly ``Latency`` = 18 cycles later, in order, and has no
backpressure. A request in cycle t gives ``rsp_valid_o`` in cycle t + 18.

The scheduler sends the whole context and gets the whole context back, but
only a few fields are computed. The rest wait in delay rings (below), so the
wide part of the context is written once and read once instead of moving
through 18 stages.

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
   * - ``code_length_i``
     - in
     - code length L in chips, 1 to 1,023
   * - ``scale_i``
     - in
     - ``RS_INC_SCALE`` (R) and ``RS_DEAD`` (D) of the rate switch
   * - ``rsp_valid_o``, ``rsp_o``
     - out
     - response (``prop_rsp_t``): channel, generation, new context and
       ``has_epoch``

``code_length_i`` and ``scale_i`` are sampled with the request and carried
along, so they may change between requests. ``scale_i`` is not read for a
wake.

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

Pipeline
--------

The cycle numbers count from the request (cycle 0). Each stage holds at most
one carry chain of about 32 bits, or one level of 8 x 16 partial products.

.. list-table::
   :header-rows: 1

   * - cycle
     - wake
     - rescale
   * - 1
     - operands: increments in force, blocks
     - operands: in-use increments, ``rates_next``, R
   * - 2 to 6
     - ``msl_sched_prop_mul``: code and carrier products
     - four products by R (two of them shared with the wake)
   * - 7
     - phase fractions plus the low product words
     - rounded, scaled increments
   * - 8
     - C, ``carr_cycles'``, carry of the boundary test
     - 1,023 x increment in force, low word
   * - 9
     - ``msl_sched_prop_div`` starts, four quotient bits per stage
     - 1,023 x increment in force, high word
   * - 8 to 12
     -
     - ``msl_sched_prop_mul``: advance products by D
   * - 13
     -
     - phase fractions plus the low words of the advance
   * - 14
     -
     - whole chips, ``carr_cycles'``, carry of the boundary test
   * - 15
     -
     - wrap: subtract L, epoch and flags
   * - 16
     -
     - ``has_epoch``
   * - 17
     - quotient and remainder out of the divider
     - results held one cycle
   * - 18
     - ``epoch_count'``, ``has_epoch``, response register
     - response register

The multiplier builds a 32 x 32 product from eight 8 x 16 products, then four
16 x 16 sums, the middle sum, the low word with its carry, and the high word.
A signed x is multiplied as unsigned and y is subtracted from the high word,
which gives the signed product modulo 2^64. That is all the carrier needs,
because only the low 64 bits of Q reach the context. There are six
multipliers in all.

The divider is restoring, with the dividend and the quotient sharing one shift
register. The dividend is 35 bits, so it takes nine stages of four steps.
Each step is an 11-bit compare and subtract, and the four steps in a row are
the longest path of the unit. The number of steps per stage is the localparam
``DivStepsPerStage``, and ``Latency`` follows from it. With three steps the
unit needs 12 stages and a latency of 21. The rescale path ends in cycle 16,
so five steps per stage would make it the longer path, and an elaboration check
rejects that.

Delay rings
-----------

``msl_sched_prop_delay`` holds values that are only waiting. It is a ring of
``Depth - 1`` slots in ``msl_ram_1r1w`` flop RAM, split into banks of at most
4,096 bits. One free-running pointer is both the write and the read address.
A slot is read in the cycle in which the next request writes it again, and the
RAM returns the old word, which appears at the output ``Depth`` cycles after it
went in. A delay of one or two cycles is a plain register chain that moves
with its valid. We chose the ring over carrying the fields stage by stage because
each value is then written once and read once, so the wide, untouched part of
the context does not switch through 18 stages.

.. list-table::
   :header-rows: 1

   * - ring
     - depth
     - contents
   * - keep
     - 17
     - channel, generation, mode, untouched context fields (new-start values
       for a wake), and the increments in force (wake) or ``rates_next``
       (rescale)
   * - state
     - 5
     - phases, epoch and flags until the first products
   * - rescale state
     - 6
     - the same until the advance products
   * - scaled increments
     - 10
     - the four scaled increments until the response
   * - span
     - 4
     - 1,023 x increment in force until the boundary test
   * - wake results
     - 9
     - fractions, carrier and epoch while the divider runs
   * - rescale results
     - 1
     - finished rescale fields until cycle 17

Synthesis
---------

``make synth UNIT=msl_sched_prop`` (ASAP7, slow corner, 2,220 ps) gave the
figures below. The second row is the same RTL with ``DivStepsPerStage`` = 3.
Flops are counted as ``DFFHQx4`` cells in the Yosys statistics.

.. list-table::
   :header-rows: 1

   * - divider steps per stage
     - latency
     - cells
     - flops
     - area (µm²)
     - worst setup slack (ps)
   * - 4
     - 18
     - 109,154
     - 14,598
     - 14,991
     - 580.0
   * - 3
     - 21
     - 122,215
     - 16,695
     - 16,707
     - 798.2

The worst paths with four steps are all in the divider. With three steps the
divider and the first multiplier stage are about level. We use four steps,
because they save three cycles and about 2,100 flops of rings. Most of the area
is the rings and the six multipliers.

Checks
------

The module asserts that ``req_valid_i`` is known and that a valid request,
its code length and (for a rescale) its scale are known, with L not zero.
For a rescale with ``dead_advance`` the advance ``(code_inc' x D) >> 8`` must
be below L x 2^31 (half a code period), and a wrap requires ``late_behind``
clear before it. Every ring carries a valid bit, which is checked against the
valid of the stage that reads it. Each multiplier compares its product with a
plain multiplication in simulation.

Testbench
---------

``dv/unit/prop/run.sh`` builds ``tb_msl_sched_prop`` with Verilator and runs
seeds 1 to 4, each with 40,000 random requests after a few directed ones. The
expected context comes from ``tb_prop_ref.cpp``, a separate implementation of
the two formulas in 128-bit integers, and the testbench fills in the kept and
new-start fields. Every field of the response is compared, as well as the
whole response and its cycle.

The requests mix both modes, mostly back to back with short gaps, with
``blocks`` from 0 to 2^24 - 1, code lengths 1 to 1,023 with many short codes,
negative carrier increments, ``rates_pending`` set and clear, D from 0 to
large values, and phases just short of the epoch end so that a rescale wraps
(about 5,800 wraps per seed), also from epoch 0xFFFF. When the random D would
break the half-period limit, the testbench halves it until it fits, and it
clears ``late_behind`` before a wrap. Halfway through, the unit is reset with
ten requests in flight, and none of them may come out. The log lists how
often each case was reached, and a case that was never reached fails the
seed. The test prints ``N passed, N failed`` last.
