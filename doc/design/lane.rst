Correlator lane
===============

The lane (``msl_corr_lane``) correlates one block of one channel per job: 64 ring
words of 16 samples, read through the ring port, for early, prompt and late taps
at once. It takes the channel context from the scheduler with the job and writes
it back when the block is done, together with the flags the scheduler needs for
the next block. With immediate ring grants a block takes 69 cycles from one job
acceptance to the next, because the next job is taken while the last words of the
current one are still in the pipeline.

Modules
-------

The lane is split at the S0 output registers (``s1_*``). The front runs the job
and the word sequencer, and the datapath turns each registered word into tap sums,
records and the latch slot. ``msl_corr_lane`` keeps the lane ports and only
connects the two, and the types that cross between them are in ``msl_lane_pkg``.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``msl_lane_front``
     - job intake, prep and load, ring requests, S0 and its registers, code
       generator and memory, carrier NCO, write-back, spacing refusal, ``busy_o``
   * - ``msl_lane_datapath``
     - S1 to S5, the latch slot, and the accumulators of S6
   * - ``msl_lane_accum``
     - tap accumulators and records
   * - ``msl_code_gen``, ``msl_code_mem``
     - code window and code memory
   * - ``msl_carrier_nco``
     - carrier phase and octants

Pipeline
--------

Every stage moves one ring word per cycle and never stalls. A word enters when its
ring data arrive, so gaps in the grants simply leave bubbles.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - prep, load
     - increments in force (a carried rate copy wins), 3x and 15x multiples,
       legality of ``cfg_host``, latch hit, load of the sequencer, NCO and code
       generator
   * - S0 (sequencer)
     - code phase plus 16 increments modulo L, prompt boundary in the word,
       rate switch, chip advance for the code generator, carrier word phase
   * - S1
     - fraction plus 0 to 3 increments, chips left to the end of the code, code
       window of the word
   * - S2
     - 16 sample phases (plus 0, 4, 8 or 12 increments), carrier octants
   * - S3
     - boundary sample, spacing per sample, window offset of every tap, wipe-off,
       latch slot
   * - S4
     - tap epoch of every sample, before and after masks, chips and products
   * - S5
     - split sums, each a balanced tree of 16 masked products
   * - S6
     - accumulators (``msl_lane_accum``) and records
   * - write-back
     - context image, ``next_has_epoch`` and ``next_epoch``

The sequencer recurrence is a 32-bit fraction add with carry-select on the 10-bit
chip, so it stays one add deep. The carrier carries into ``carr_cycles`` one word
late for the same reason.

The masks and the sums sit in separate stages because together they form a
path of about 40 cells, too deep to keep its setup margin once routed. The
lane has not been routed in full, but with the split its global routing met
setup at WC (:doc:`../synthesis`). S4 registers
the masks and products (``s5_*``), and S5 adds them up in trees of depth four
(``s6_before_q`` and ``s6_after_q``). The side-band fields of a word (tag,
crossing flags, discard, record epoch, latch flags and the write-back tap
epochs) move along with it. The write-back fires one cycle after the last word
leaves S5. That extra cycle does not lengthen the block, because the next job
is taken while those words drain.

Code window
-----------

``msl_code_gen`` keeps its state at chip ``floor(p) - 1``, where p is the prompt
phase at the first sample of the word, and presents six consecutive chips from
there (the slot after chip L-1 is chip 0 again). Every tap of the word falls in
this window whenever the legality rule holds, even across a spacing change, and
the window base only moves forward, by at most five chips a word. The LFSRs are
reloaded from the seeds when the base passes L-1.

The next base and LFSR state are formed for every step count from 0 to 5 in
parallel, each with its own wrap test against L. The step count (``advance_q``
from the sequencer, or the slew step) only drives the final select, so it never
sits in series with the five chained LFSR steps. A memory code is read through
a two-word buffer and a copy of the slot's first word, so only one RAM read per
64 chips is needed.

A fresh context (``fresh`` set by ``context_init``) carries no LFSR state. The
lane loads the seeds and steps to the start chip at five chips per cycle before
it requests the first word, so the first block of a channel can take up to about
200 extra cycles.

Tap epochs and the split
------------------------

For sample k of a word the lane forms ``x = frac + k * inc`` and adds one chip
plus or minus the spacing d for each tap, all in sixteenths of a chip. The integer
part is the offset into the window. Comparing it with the chips left to the end
of the code gives the tap's epoch relative to the word's prompt epoch (-1, 0 or
+1), so no per-sample compare against L is needed.

Each tap keeps the epoch of its running sum relative to the prompt epoch. Samples
in that epoch go to the "before" sum and later samples to the "after" sum. For
example with d = 4/16 chip the early tap can cross at sample 3, the prompt at
sample 7 and the late tap at sample 11 of the same word. At a crossing the before
sum completes the dump and the after sum starts the next epoch. Each running sum
is a 10-bit adder with a 10-bit up/down counter above it that moves only on a
carry or borrow. When the late tap crosses, the record is posted with the early
and prompt dumps. A late crossing out of epoch -1 posts nothing.

Between blocks the context holds the epoch of the prompt and late sums relative
to ``epoch_count`` and the epoch of the early sum relative to the prompt sum. The
early sum cannot be tied to ``epoch_count`` because early and prompt can cross on
the same sample, and when that sample is the first of the next block both sums
are still one epoch behind ``epoch_count`` at the write-back. At 4.092 MHz with
d = 1/16 chip this happens whenever the prompt phase at the block start lies less
than 3/16 chip past the epoch start.

Configuration, rates and the latch
----------------------------------

The configuration read with the job is applied at the boundary sample for all
three taps. It is checked against the increment in force at block start, and a
refused change strobes ``spacing_refused_o.valid`` at the boundary. The configuration,
its changed flag and the latch marker of each prompt epoch move into the dump at
the next boundary and go out with the record.

The job's rates switch at the word after the boundary word. When the boundary is
in word 63 they are written back as ``rates_next`` with ``rates_pending`` and
take effect at the next block's first sample.

When the latch sample lies in the block, the slot is written from S3 with the
prompt phase, prompt epoch, carrier phase and cycles and both increments of that
sample. The marker goes to the first boundary strictly after it. The slot also
carries the low 32 bits of the latch sample, its sequence number and its id,
which the front took with the latch at the start of the job, so the record
keeps its latch when a load or advance arrives while the job runs. The front
takes the latch only when the measurement unit shows no slot held for the
job's channel and generation (``hold_i``), so a block whose channel still holds
an earlier latch's slot neither marks a record nor writes a slot.

Context fields
--------------

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``code_phase``, ``epoch_count``
     - prompt phase and epoch at the first sample of the next block
   * - ``prompt_behind``
     - that first sample is itself a prompt boundary
   * - ``early_ahead``
     - the early running sum is one epoch ahead of the prompt running sum
   * - ``late_behind``
     - epoch of the late running sum relative to ``epoch_count``
   * - ``late_discard``
     - the late tap is still in epoch -1
   * - ``lfsr1``, ``lfsr2``, ``fresh``
     - LFSR state at chip ``code_phase.chip - 1``, or none yet
   * - ``reslew``
     - the LFSR state is stale after a rescale: the generator is slewed from
       the seeds as for a fresh context, but the tap epochs come from the
       context
   * - ``cfg``, ``cfg_changed``, ``latch_marker``
     - flags of the current prompt epoch
   * - ``dump_cfg``, ``dump_cfg_changed``, ``dump_latch_marker``
     - flags of the dumped prompt epoch, waiting for the late crossing

Limits
------

The lane assumes at most one prompt boundary per block and a code long enough
that no tap crosses twice in a word (L of a few tens of chips or more at the
usual rates). An assertion checks the first.

``next_has_epoch`` is exact. It is set when the next block's first sample is a
boundary or when the prompt phase plus 1,023 increments reaches L.

Testbench
---------

``dv/unit/lane`` drives several channels round robin through ``tb_lane_top`` with
random ring grant gaps and compares every record with a per-sample computation
written in the testbench from the numerics rules. The cases cover the three formats, blanking,
every spacing and run-time spacing changes, a refused spacing, rate changes with
the boundary in word 63, memory and short LFSR codes, the latch slot and marker,
and throughput with immediate grants. A directed case places the crossings of
early alone, early and prompt, prompt and late, all three taps, and late alone on
the first sample of a block, at sample rates from 4.092 to 16 MHz and spacings
0 to 2 wherever the pattern can occur. The testbench also checks that every tap
crosses at every sample of a word somewhere in the run.

The latch cases change the latch bus and ``hold_i`` while jobs run, between a
job's first and last ring word, and one of them runs above 2^32 samples so that
the low half differs from the sample. Every slot must carry the low half of the
sample, the sequence number and the id of the latch on the bus when its job
started. A channel held with the job's generation must write no slot and post
no marked record for that latch, while a hold of another generation must not
stop it. Run the testbench with ``dv/unit/lane/run.sh``.
