Front end and sample ring
=========================

The front end takes samples on ``fe_clk_i``, packs them into 72-bit ring words
and hands them to the core through the asynchronous FIFO. In the core the ring
writer stores one word per cycle in a 4,096-word RAM and keeps the sample index,
which is the time base for every channel. The AGC statistics and the stream
monitor watch the words as they are written.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - clock
     - job
   * - ``msl_fe_port``
     - sample and core
     - capture, format, blanking, packing, FIFO write side, lost-sample count,
       rate-switch strobe and events
   * - ``msl_sample_ring``
     - core
     - ring RAM, write pointer, sample index, port arbitration
   * - ``msl_fe_stats``
     - core
     - AGC window counts
   * - ``msl_stream_monitor``
     - core, with a free-running prescaler
     - stall count, sticky stream-break flag and the break strobe

Sample pipeline
---------------

Each sample goes through these stages in the sample clock:

1. The pins are registered (``capture_*_q``).
2. The slot is formatted. The 1-bit real format stores the I magnitude as 0,
   both real formats store the Q bits as 0, then the I/Q swap (complex only)
   and the spectral inversion are applied. In the real formats we negate the
   second sample of every pair, which is the odd sample because pairing
   restarts after every clear.
3. The first sample of a pair waits in ``half_slot_q``. When the second one
   arrives the pair enters the blanking delay line.
4. A pair that leaves the delay line is packed. The eighth pair of a word
   completes it, and the word is offered to the FIFO in the next cycle.

A sample arriving while the FIFO write side is clearing is counted as lost and
dropped. The whole pipeline is flushed on every clear, so packing, the odd
sample count and the detector history restart with the first sample after the
clear.

Blanking delay line
-------------------

The delay line holds the 16 newest pairs, with entry 0 the newest. Each entry
carries both slots, a blank mark and the pair's magnitude count (set I and Q
magnitude bits of both samples, 0 to 4). It shifts only when a pair completes,
so its length is 16 pairs and not a fixed number of cycles.

When a pair enters, the detector adds the counts of entries 0 to W-1 after the
shift. If the sum reaches T, the blank mark is set on all of those W entries.
Because W is at most 16, every pair of a firing window is still in the line, so
the pairs that arrived before the detector fired are blanked as well. The pin
mark (``fe_blank_i`` with either sample, while ``BLANK_PIN`` is set) is stored
when the pair enters. Entries are zeroed on a clear, so pairs from before the
clear count as zero.

For example, with W = 4 and T = 6, pairs with counts 0, 2, 1, 3 fire on the
fourth pair (sum 6), and all four pairs are blanked, although the first two
entered the line before the fourth arrived.

Lost samples
------------

``in_flight_q`` counts the accepted samples that have not yet been offered to
the FIFO (half pair, delay line, packer and the finished word). On the first
cycle of a clear this count and the sample being judged are added to the lost
counter, and every later sample in the clear adds one. A finished word that
the FIFO does not take adds 16. The counter saturates at 2^32-1 and is cleared
only by the front-end reset.

A clear also empties the FIFO, and the words it finds there are counted as
well. The write side counts the words it pushes against a count of the words
the read side has taken, and in the cycle after it closes it reports the
difference on ``wr_dropped_o``. That cycle lies inside the clear, so the port
adds 16 samples per word there together with the flush. The taken count lives
on the read side and crosses in Gray code through two stages, the same as the
request number, so it has settled one cycle after the request that closed the
write side. Only the front-end reset clears it, through its own synchronizer
on the core clock, because it must outlive a core reset. A word counts as
taken one core cycle after its pop. The ring registers the word and writes it
in the next cycle, and a core reset in between loses it there, so the FIFO
counts such a word as dropped.

The write side takes no word while the read side is in reset. The read side
publishes an up level, low from its reset until it leaves its boot state, and
the write side's ready needs it. The level crosses in two stages, so up to two
words (three with a metastable stage) can still be taken after a core reset
asserts, and the clear counts them with the others. A clear can therefore
find up to 20 words (16 in the FIFO, one in the ring's register and three
taken after the reset), more than the pointers can count, so the counts are
one bit wider.

For example, a core reset that finds one word in the FIFO and one in the
ring's input register adds 32 samples for the two words to the pipeline's
samples, and the first sample after all of them is sample index 0.

The count crosses to the core as a snapshot with a toggle handshake, because a
clear can add up to 64 in one cycle, which a Gray-coded counter cannot carry.
The sample side sends a snapshot only when the count has changed since the
last one, and once more after every clear, so the handshake is quiet in steady
flow and does not hold the core side's gate open. A core reset always starts a
clear, so after it ``lost_count_o`` reads 0 until that clear has sent the count
again, a few cycles after the clear handshake begins.

Clear and stream break
----------------------

The FIFO's read side requests a clear on a core reset or when it sees the write
side clearing after a front-end reset. ``clear_start_o`` pulses one cycle after
the rising edge of the core side's ``clearing_o``. The flop that holds the
previous value resets to 1, so the clear that a core reset starts never shows
an edge and raises no stream break. A front-end reset, or any other clear while
the core runs, raises one.

Core-side clock gate
--------------------

The core side of the port (the FIFO's read side, the clear-start detector and
the core half of the lost-count handshake) runs on its own gated clock. The
synchronizers stay on the free-running clock, and the request is formed from
their outputs and the gated flops, which hold still while the gate is shut.
The port asks for its clock while:

* the synchronized write pointer differs from the read pointer (a word waits),
* a word was popped in the last cycle, so that the taken count follows it,
* the read side is not running or the write side is no longer serving it
  (closed, another acknowledgement, or another serve count), which covers the
  whole clear handshake from either reset,
* the FIFO's clear level differs from the copy that finds its rising edge, or
  ``clear_start_o`` is high,
* a lost-count snapshot has been requested and not yet taken.

The request opens the gate in the cycle it rises, so a word is offered to the
ring in the same cycle as without gating and the latency table below is
unchanged. ``word_o.valid`` and the FIFO's pop are qualified by the enable.
In steady flow the gate opens for two core cycles per word (the pop and the
taken count), that is in every 16 samples. Each gated flop group carries an assertion, on the
free-running clock, that it would not change in a cycle without a request,
so a missing term shows up whenever the gate is held open for another reason
(``FORCE_CLOCKS``, the reset or another term). ``msl_async_fifo`` has the
parameter ``RD_GATED`` for this, and with it clear the read side runs on the
free-running clock as before, which the FIFO unit testbench and the formal
``bmc`` and ``cover`` tasks use, and the same assertion then checks the request
in every cycle.

Rate-switch strobe
------------------

The port counts the samples it accepts since the last clear in ``taken_q``
(18 bits). These are exactly the samples that the ring places from the first
block of the stream on, because packing restarts with the first sample after a
clear and the ring rounds the index up to a block boundary at the same point.
Sample k of the count is therefore sample k of block ``S0`` onwards, where
``S0`` is the ring's ``stream_start_block_o``. A finished word that finds the
FIFO full never reaches the ring, so its 16 samples are taken off the count
again.

The rate switch sends its target as ``rs_arm_i.target``, which is ``(B - S0)
mod 256``, and raises ``rs_arm_i.arm`` one core cycle later. The target passes a
two-stage synchronizer and the arm level a three-stage one, so the target has
settled when the port sees the level. The port then waits for the sample whose
count is ``1,024 x target - 1`` (modulo 2^18). The compare is made against
``fe_valid_i`` at the pins and the count of the samples accepted before it, so
the edge that takes this sample also sets ``fe_rate_switch_o``, which is high
until the next edge, and moves the event code to ``RsEventLast``. The next edge
that takes a sample moves the code to ``RsEventFirst``. Both events are thus
registered by the edge that takes their sample, whatever the old and new clock
periods are. The code is Gray coded (00, 01, 11) and crosses to the core
through one two-stage synchronizer, so both events see the same latency. It
returns to 00 when the arm level falls.

For example, with the last old sample taken at edge c, the strobe is high from
c to c+1. The clock mux may switch after edge c+1, which then takes no sample
(``fe_valid_i`` low), and the first edge of the new clock takes sample
``1,024 x B``.

Any clear returns the port to idle and zeroes the count. After a clear the arm
level must be seen low before the port arms again, so a level left over from
the old stream never arms the new one. A front-end reset starts a clear, so it
cancels the port's side as well, and the core cancels its side on the stream
break that the clear raises. The design note :doc:`rate_switch` shows why
``B = w + 4`` is always far enough ahead of the port.

Ring writer and time base
-------------------------

The ring registers the FIFO output and writes it in the next cycle at
``pointer_q``. The sample index advances by 16 per word. While ``clearing_i``
is high the writer remembers that a clear happened, and in the first cycle
after it rounds the index and the pointer up to the next multiple of 1,024
samples (64 words). Nothing changes when they are already aligned. The pointer
always equals bits 15:4 of the index, and an assertion checks it.

With ``write_enable_i`` low a word still advances the index and pulses
``word_strobe_o``, but nothing is written and the RAM port stays free. The top
level drives it low with the power controller's ``ring_write_hold``, from the
entry to OFF until the writer reaches the block after the on block.

The RAM port is given to a word write first, then to capture, then to the lane.
Grants are combinational in the request cycle. Until the power controller's
settled-awake level of the ring group (``awake_i``) rises, which is while
``sleep_i`` is high and for ``MemWakeCycles`` (4) cycles after it falls, the
port is closed: no word is written and neither capture nor the lane is
granted.

The ring and the AGC statistics each run on a gated clock and raise
``clk_req_o`` for it. The ring asks while a word arrives or waits in its input
register, a capture or lane read is requested or on its way back, the FIFO's
clear level differs from the ring's registered copy, ``sleep_i`` differs from
its copy, or the ring memories are awake but not settled. The statistics ask
while a word is written, its counts are in the second stage, a window has just
closed, or a restart arrives. The time base only moves on a word or at the end
of a clear, so the sample index and the writer's block are correct on a
stopped clock. Read data comes back exactly
``RingReadLatency`` (2) cycles after the grant from an output register that
both read ports share.

.. list-table::
   :header-rows: 1

   * - path
     - latency
   * - pin to delay line
     - 2 sample cycles for the pair's last sample
   * - delay line
     - 16 pairs (32 samples)
   * - packer to FIFO
     - 1 sample cycle
   * - FIFO crossing
     - 3 core cycles (pointer synchronizer)
   * - ring input register to RAM
     - 1 core cycle, then readable

AGC statistics
--------------

``msl_fe_stats`` reduces each written word to five counts in one stage and adds
them to the window totals in the next. Blanked pairs add two to the blanked
count and nothing else. A write of ``AGC_WINDOW`` (``restart_i``) clears the
totals and drops a word that is still in the first stage, so counting starts
with the first word after the write. A window of 0 holds counting.

Stream monitor
--------------

The flag is set by ``clear_start_i`` or by a stall, which is
``stall_limit_i`` consecutive cycles without ``word_strobe_i`` while
``fe_enable_i`` is set and the limit is not 0. A stall fires once per gap.
``host_clear_i`` clears the flag unless an event arrives in the same cycle.
``break_o`` pulses one cycle after every event, also when the flag is already
set.

The idle count is split so that the monitor can sit behind its own gate and
still find a stopped ``fe_clk_i`` when every other gate is shut. Its low 8
bits are a prescaler on the free-running clock and its high 24 bits are
gated. The count includes the current cycle, so it restarts at 1, and the stall
fires in the cycle in which it equals the limit, exact to the cycle as before.
The gate opens when the prescaler wraps, when a word or a falling
``fe_enable_i`` ends a gap whose high bits are not zero or that has fired,
when the count reaches the limit, on ``clear_start_i`` and ``host_clear_i``,
and while ``break_o`` is high. For example, with words every 225 core cycles
(32 MHz at 450 MHz) the prescaler never wraps and the gate stays shut, and a
stalled stream opens it for one cycle in 256 until the limit is reached.

Verification
------------

``dv/unit/ring/run.sh`` runs the port, ring, AGC and monitor together over
eight seeds, with the port's core side and the monitor on their own gates
(open only on their requests). The testbench formats and blanks the pin
samples itself from the specification and checks every written word, every
lane and capture read, the sample index, the AGC windows, the monitor outputs
and the lost count. Each seed draws a clock ratio between 1.5 and 3.5 (every
third seed runs at 1.5) and resets one or both domains in mid-traffic between
phases. After a core reset alone the stream number of the first sample of the
new segment, less the samples written to the ring before it and the lost
count, must be the same as before the reset. Every run ends with core resets
alone from handshake number 0 and from another number. Number 0 follows only
some releases of both resets, so the testbench releases both with the front
end 0 to 7 sample clocks first until it finds 0.

``dv/unit/fifo`` keeps the word accounts of every write epoch. Its reader
registers every word it pops, as the ring does, and keeps it if the next read
edge is out of reset. When the write side closes, the words it pushed in the
epoch must equal the words kept plus ``wr_dropped_o``, and no word may be
written from the third write edge inside a read reset.

``formal/ring`` proves by k-induction (depth 12, a few seconds) that a reader
following the readiness rule reads only words that are written and not
overwritten, and that every read returns the word it asked for, in stream
order. The ring is built at 16 words in blocks of 4 with a 12-bit sample index,
so the rule is W - b <= 2 and all comparisons are modular. The reader may wait
for any time between blocks, reads a block without gaps, and stops at a clear.
The environment gives the ring a free cycle after every word, leaves capture
idle, and starts the reader at or after the first word written since the last
clear. The invariants that make the induction work reach the ring memory by
hierarchy. A cover task shows full-block reads, also after a round-up.

``formal/fifo`` checks the sample FIFO at 4 words, with resets of either side
at any step and each clock holding a level for one to three steps, so neither
clock runs more than three times as fast as the other. Every word carries the
clear generation it was written in and a sequence number. After each of its
own clears the reader must take the first word of a write epoch that began no
earlier than that clear, and then every following word in order. Each side
must also start from address zero after a clear. In every task the read side
must also stay still in a step without its clock request. When the write side
closes without a reset, it must report as dropped exactly the words of its
epoch that the reader has not kept, where the reader keeps a word it takes if
its next edge comes no later than the step in which a read reset asserts. No
word may be written from the third write edge inside a read reset, because
the model has no metastable stage. The ``gated`` task
builds the FIFO with ``RD_GATED`` and clocks the read side through a gate that
the harness opens on the request, or at any step the solver forces it open,
and the reader pops only while it is open. A copy whose request left out the
states before ``RdRun`` failed that task at step 25.

The harness also follows the handshake that a reset of one side starts in a
running FIFO, from the step that side's reset asserts while both sides are open
and the other side is out of reset, to the first step at which both sides are
open again after each has closed. A further reset drops it. When it ends, the
reader must not have taken a word since its own clear, and it may offer a word
only if the write side has written one since it last reopened. Cover points
mark the end of this handshake for a reset of either side.

The handshake is long in solver steps. From reset with free clocks it first
ends at step 53 after a read-side reset and at step 61 after a write-side
reset, and about 30 of those steps are the first handshake after both resets.
From the step the reset asserts, it takes as little as 21 steps (read side)
and 27 steps (write side) with both clocks at their fastest. With both at their
slowest the shortest found take 61 and 74 steps after the reset is released,
and the longest found take 90 and 109 steps. In the longest write-side case
the write side's first acknowledge after its reset is not the number the read
side asked for, so the read side asks again. No upper bound has been searched
for. A check from reset with both clocks free must therefore reach step 61,
and ``abc bmc3`` takes about 1.3 times as long for each step past step 40
(step 45 after 146 s), so it cannot get there.

The ``running`` task avoids the first handshake by starting in a running FIFO.
Both sides are open, the FIFO is empty at any address, every synchronizer has
settled, and the request number and serve count take any value. We take each
of these states to be reachable, because traffic moves the address and every
clear steps the request number and serve count, and a start state that cannot
be reached could only add failures, never hide one. The harness sets them
through wires that the sby script joins to the flattened FIFO registers,
because Yosys has no hierarchical references. One reset pulse of one side is
allowed, at any step and of any length, and clocks, traffic and reads stay
free. The memory starts as all ones, a word that fails the read checks if it
is ever read. In this model the handshake ends at step 22 after a read-side
reset and at step 28 after a write-side reset, and the first reads after them
come at steps 32 and 38 (``running_cover``). ``running_gated`` is the same
check with the read side built with ``RD_GATED`` behind the modelled gate, as
in the top level.

The history flops of the RTL checks against ``$past`` would start at any value
in a running start. The one that holds the read reset starts at 0, which keeps
the still check idle until the first read edge has loaded the others. The
one-bit check of the write pointer has no such guard, so it is left out of the
running tasks, and ``bmc`` and ``gated`` check it from reset.

.. list-table::
   :header-rows: 1

   * - task
     - start and clocks
     - depth
     - handshakes of a single-side reset completed in it
   * - ``bmc`` (``make formal``)
     - reset, free within the 3:1 limit
     - 48 steps
     - none (first at steps 53 and 61)
   * - ``gated`` (``make formal``)
     - as ``bmc``, read side built with ``RD_GATED`` behind a modelled gate
     - 48 steps
     - none
   * - ``fast_read`` (``make formal-long``)
     - reset, read clock at its fastest
     - 58 steps
     - none (first at steps 64 and 66)
   * - ``fast_write`` (``make formal-long``)
     - reset, write clock at its fastest
     - 58 steps
     - read-side reset (ends at step 53, write side at 61)
   * - ``slow`` (``make formal-long``)
     - reset, both at their slowest (6-step period)
     - 140 steps
     - none (the first read after both resets comes at step 104)
   * - ``running`` (``make formal-long``)
     - running FIFO, one reset pulse, free within the 3:1 limit
     - 32 steps
     - both (end at steps 22 and 28)
   * - ``running_gated`` (``make formal-long``)
     - as ``running``, read side built with ``RD_GATED`` behind a modelled gate
     - 32 steps
     - both

A depth of N holds steps 0 to N - 1. In the running tasks a write-side
handshake therefore completes only if its reset asserts by step 4, and a
read-side one by step 10. ``running`` and ``running_gated`` pass in 72 and
94 minutes (70 and 92 minutes of CPU) on a shared machine. The copy whose
request left out the states before ``RdRun`` fails ``running_gated`` at step
13.

The cover tasks (``cover`` to depth 64 and ``running_cover`` to depth 40, both
in ``make formal``) check that every case above stays reachable. From reset
the cover task also reaches the first read after both resets (step 33) and a
read after a reset in the middle of a handshake (step 35). A close of the
write side that drops words comes at step 22 from reset and at step 6 from a
running FIFO. Every task is bounded, not a proof. A k-induction proof would
need invariants over the synchronizer contents, the Gray pointers, the request
and acknowledge numbers of both sides and the tagged words in the memory, and
these have not been written. An IC3 run (``abc pdr``) on the free-clock harness without them was
stopped after 45 minutes with no result.

Blocks before a clear
---------------------

A start block that lies before the first block written after a clear would
pass the readiness rule and read words from before the clear, because the
words skipped by the round-up are never written. The ring therefore reports
the first block of the current stream (``stream_start_block_o``), and the
scheduler stops any channel whose next block is older with cause ``OVERRUN``.
