Test plan
=========

The block is checked at three levels. The hardest units have testbenches of
their own, the top level is driven through its pins against the C++ reference
model, and the properties that simulation reaches least easily are proved with
SymbiYosys. Every test is listed in ``dv/tests.list`` and run by ``make test``
with a fixed seed, ``+verilator+rand+reset+2`` and assertions on.

Reference model
---------------

``dv/model`` is a transaction-level model written from :doc:`interface` and
:doc:`numerics` alone. It takes the register settings and the pin samples and
produces the ring words, AGC counts, epoch records and measurement records bit
for bit. A double-precision mode replaces the 3-bit carrier table and integer
sums with exact arithmetic. ``dv/synth`` synthesizes front-end samples with a
chosen code phase, Doppler, code Doppler, navigation data, C/N0, quantization
and pulses. ``dv/unit/model`` checks the model against independent
computations (the C/A code table, the phase-selector form of the code, the
start arithmetic example, a per-sample recomputation of the sums).

The tracking loops of :doc:`numerics` are modelled in ``dv/model/msl_loops.cpp``,
which runs as the loop-engine hook of the model and fills in every loop field of
the epoch record. The same grid, window, lock and mode rules also run in double
precision, with exact magnitudes, unreduced FLL products and no rounding or
clamping, on the sums of the double-precision channel, so that the loops close
through that channel. Bit sync enters both as a callback that data extraction
answers. ``dv/unit/model`` also checks the loops against hand-worked records
(division rule, first updates, windows across gaps, bit sync, handoff, loss of
lock, C/N0) and a synthesized signal on which both arithmetics pull in and lock.

The model applies the overrun rule of :doc:`interface` to a start when the test
gives it the host's timing, which is ``SAMPLE_INDEX`` when the start was taken
and the number of FIFO clears before it. We take the lane to keep up with every
channel, so a running channel never falls behind in the model. An overrun
caused by lane load depends on scheduling. ``overrun_load`` creates such
overruns and checks them only against what scheduling cannot change.

A rate switch (:doc:`power`) enters the model as the switch block B, the
register values and D as the design reports it in ``RS_DEAD``. D is a
measurement, like a time stamp the host reads, so the test first checks it
against the gap the testbench made and then hands it to the model. At the first
sample of block B the model scales the increments in use, the carried rate copy
when a prompt boundary fell in the last word of block B - 1, and the rate-table
entry, and advances both phases over D. A channel that starts after B has only
its increments scaled. The loop model converts the frequencies of every record
posted at or after sample 1,024 x B with ``RS_RATE_K``, and the first latch at
or after B is moved to the new time line. ``dv/unit/model`` checks the
arithmetic against worked values and carries an open-loop channel across a
switch of the synthesizer from 8 to 16 MHz with 5 µs of dead time, where it
must stay on the code and carrier, and must lose the code when D is left out.

A period written while the latch runs enters the model as a copy at latch
k, the first latch whose step to the next one adds the new period. The test
finds k from ``MEAS_NEXT`` read before the ``MEAS_PERIOD_INT`` write and after
the ``MEAS_PERIOD_FRAC`` write, as :doc:`interface` describes. When the two
reads straddle an advance, three outcomes are allowed, and the test takes the
one that the next ``MEAS_NEXT`` shows. With both writes before the advance,
the advance copies the new period. With the INT write before it and the FRAC
write after it, the advance keeps the period it had, so an earlier write that
was waiting for that copy is never copied. With both writes after it, the
advance copies what the registers held before the change. In the last two
cases the new period is copied at the following advance.

A ``MEAS_CTRL`` write while the latch runs enters the model as the settings it
loads and ``SAMPLE_INDEX`` when it landed. The test writes with the samples
paused and the lane drained, at least 64 samples into a block, so that the
channels have processed every readable block and the write reaches them at the
next one. The model then gives each channel's latches span by span and the
latches that complete, with the ``MEAS_STATUS`` each one leaves. A channel
holds one latch at a time. It passes over any latch that it reaches in or
before the block in which the marked record of the held latch posts, and takes
a latch in any later block. The interface leaves the few blocks after that post
to timing, so tests keep every latch out of them. ``meas_load_close`` also
loads while the lane is still on the block that holds the old latch. It writes
only once the last job of that block has started, so every channel has taken
the old latch when the load lands, as the model assumes.

Data extraction has its own model in ``dv/model/msl_data.*``, written from
:doc:`navigation` alone. It takes a channel's epoch records in the order they
leave the loop engine and gives the data-extraction fields of every record,
``CH_DATA``, the bit-sync report, the navigation-bit records and beats 6 and 7
of the measurement records. Its self-test feeds it prompt sums made straight
from the synthesizer's navigation bits and checks bit edges, bits, bit counts
and TOW against those bits, across gaps, slips, the epoch-number wrap and
false preambles that fail the parity, the TOW or the 300-bit confirmation.

The duty cycle is modelled in ``dv/model/msl_power.*`` from :doc:`power`. The
sequencer part takes the host's writes of ``DUTY_ENABLE``, each placed by the
writer's block when it landed, the power settings and the latch settings, and
gives every candidate block with its outcome (taken, cut by a latch or skipped)
and each off interval as ``Boff``, ``Bon`` and ``W``. Every decision of
:doc:`power` depends only on block numbers, except where a latch advances
within about a block of the candidate, because the advance is sample-exact. The
model flags such decisions and the tests are placed so that none occurs. The
channel part lets a channel process every block before ``Boff`` and post the
records whose late tap enters the next epoch inside those blocks, which is the
rule the model already applies at a host stop. It then moves the phases to the
first sample of ``W`` with the closed form of :doc:`power` and goes on as after
a new start, with the epoch count moved on and the configuration kept, so the
loop and data-extraction models see the gap in the epoch numbers. The
self-test (``power_test``) checks the closed form against a sample-by-sample
advance, the sequencer against hand-worked cases, and that an open-loop channel
with a gap gives the continuous channel's records except the first one after
each wake.

The acquisition model (``msl_acq.h``) follows :doc:`acquisition` from the ring
words to the result registers and the hand-off fields. It correlates each
millisecond through a 4,096-point transform, which is exact here because every
sum is an integer far below 2^50. Its self-test (``acq_model_test``) recomputes
the capture sample by sample and a set of hypotheses straight from the
definitions, checks the scan by brute force, the hand-off example of the
specification, the full-scale bound and every ``BAD_CONFIG`` case.

Top-level tests
---------------

The harness in ``dv/tb`` runs both clocks at any ratio, drives each reset alone
at any phase, answers the DMA master from a memory model with random
backpressure and injected SLVERR and DECERR, and reads the record rings as
software would. Each record is compared field for field with the model.

At the end of every top-level test the harness also pairs latch markers with
measurement records, without the model (``dv/tb/marker_check.cpp``). Every
epoch record on ring 0 with ``LATCH_MARKER`` set must have exactly one
measurement record on ring 1 with the same channel, generation and marked
epoch, and every measurement record must have its marked epoch record. We take
the records from the bursts the DMA master wrote, so the pairing holds whether
or not the test reads the rings. A record without its partner is accepted only
where the interface lets the partner go: a core reset or a restart of the
channel while it was in flight, a disabled ring, or a drop that ``RING_DROPS``
counts. The test output lists such records by channel and epoch and says so
when the drop count cannot settle the case, because the test or a core reset
cleared it. Any other unpaired record fails the test.

Every evaluation of the Verilated design copies all sampled values for the
assertions, so the harness evaluates once per clock edge. The inputs that the
agents drive after a rising edge are settled by the next evaluation, at the
latest the falling edge of the same clock. An agent reads only the outputs of
its own clock domain, and test code that reads a pin through ``Tb::top()`` gets
a settled design.

.. list-table::
   :header-rows: 1

   * - test
     - what it covers
   * - ``smoke``
     - reset values, SLVERR cases, W1C, static-field lock, refused starts,
       code-memory staging, an access in the first cycle after reset
   * - ``track_1ch``, ``track_4ch``, ``track_64ch``
     - open-loop tracking with code Doppler, bit-exact epoch records under AXI
       backpressure, 64 channels at 32 MHz without overrun
   * - ``formats``
     - every sample format, I/Q swap and spectral inversion, AGC counts
   * - ``spacing``, ``spacing_refused``
     - every spacing, a spacing change on one channel, the legality rule
   * - ``track_cfg``
     - spacing, integration length and profile changed on one channel while
       the others stay bit-exact, ``CFG_CHANGED``
   * - ``epoch_offsets``
     - prompt boundaries at block offsets 1,008 to 1,023 with every spacing
   * - ``latch``
     - latch samples 0 to 40 samples after a prompt boundary and after a late
       crossing, between the two, and on a block boundary during a context
       swap, with measurement records and markers
   * - ``meas_period_live``
     - ``MEAS_PERIOD_INT`` and ``MEAS_PERIOD_FRAC`` written while the latch
       runs: just after an advance, in mid-period, a few dozen samples before
       an advance, INT before an advance and FRAC after it, two changes in one
       period, and five changes swept over 20 cycles up to the one in which
       ``irq_o`` is due to show the advance. ``MEAS_NEXT`` at every advance,
       ``MEAS_STATUS`` at every completion, and epoch and measurement records
       against the model
   * - ``meas_reload``
     - ``MEAS_CTRL`` loads while channels hold slots of the latch they took:
       seven loads 100 to 6,300 samples after latches 0 and 1 with the new
       latch 20,000 to 30,000 samples ahead (one of them before any channel
       reached the latch), a clear and a set in one action, a clear followed
       by a set once the old records are written and the advance point has
       passed, and a load after an advance while a channel at a fifth of the
       code rate still holds its slot. Every measurement record, and
       ``MEAS_STATUS``, ``MEAS_DONE`` and ``MEAS_NEXT`` at each action,
       against the model
   * - ``meas_load_close``
     - sixteen loads while the lane runs the three jobs of the block that
       holds latch A, with ``MEAS_FIRST`` 100,000 to 120,000 samples behind
       the writer so that the loaded latch advances at once, to about 20,000
       to 40,000 samples after A, which breaks the load rule of "Where
       requests meet" in :doc:`interface`. The loads are
       timed by ``LANE_CYCLES`` from just after the last job starts until
       after the lane is done. Besides, B loaded while every channel holds its
       record of A: on the marked boundary, and just after the last marked
       record of A in the same block, with no channel taking B, and 131,072
       samples after A, where every channel takes it. Every epoch and
       measurement record against the model, every ``LATCH_MARKER`` paired
       with a measurement record, and ``MEAS_STATUS``, ``MEAS_DONE`` and
       ``MEAS_NEXT`` at each drained action
   * - ``stop_restart``
     - stop and restart in the same block slot with a record pending
   * - ``overrun``
     - starts 69, 63 and 62 blocks behind the writer with the samples paused,
       and 62 and 63 behind while they flow, then a restart of an overrun
       channel. ``CH_STATUS``, ``CH_STOPPED``, ``IRQ_STATUS.CHAN_STOP`` and
       records are compared with the model, so a channel 62 blocks behind must
       catch up bit-exact
   * - ``overrun_load``
     - 64 channels at 32 MHz with the core at 1.5 times the sample clock, more
       than the lane can serve. Every stopped channel must show ``OVERRUN`` and
       its ``CH_STOPPED`` bit, and its records must be a prefix of the model's.
       Every channel still running must have all records of the complete
       blocks. Which channels overrun, how many and at which block depends on
       scheduling, which the model does not have, so the test asks only for at
       least one overrun
   * - ``stream_gap``
     - starts on blocks written before the last FIFO clear (the block the reset
       cut, one written whole before it, and the cut block again while the new
       stream flows) are overrun, and the stream-break stops, against the model
   * - ``resets``
     - each reset alone in mid-traffic from one core cycle to three sample
       periods, staggered releases, an access in the first cycle after each
       reset, stream break, stopped sample clock
   * - ``fe_core_reset``
     - core resets alone of 4 to 43 core cycles with a sample on every sample
       clock (300 MHz against a 450 MHz core), each asserted fewer than 16
       samples after a 200-cycle pause that empties the FIFO. Five power-ups
       release the front end three sample clocks before the core, and three
       core resets follow each one. After each reset, sample index 0 must be
       the first pin sample after those written before it and those counted
       in ``FE_LOST``, which ``SAMPLE_INDEX`` at the next pause and the
       records of a channel started at block 0 check against the model
   * - ``reset_dma``
     - a core reset with DMA bursts in flight on every AXI channel, reset
       values after it, rings and channels restarted bit-exact
   * - ``blanking``
     - pin and detector blanking with pulses across pair, word and block
       boundaries, AGC counts
   * - ``ratios``
     - core-to-sample clock ratios from 1.5 up, with no lost sample
   * - ``ring_latency``
     - time from the last sample of a word at ``fe_data_i`` to
       ``SAMPLE_INDEX`` passing the word, with a sample on every sample clock
       at ratios from 1.5 to 14 and with pin and detector blanking on in two
       runs, against 40 sample clocks plus 10 core clocks. No word may be
       written before 16 pairs have followed it
   * - ``loop_real1``, ``loop_real2``, ``loop_complex2``
     - closed loops on each sample format, with windows of 1, 2, 5 and 20 ms on
       four profiles, FLL-to-PLL handoffs and losses of lock, every loop field
       bit-exact
   * - ``loop_bit_edge``
     - 20 ms windows spanning a bit edge before bit sync, and 7 and 6 ms windows
       cut short at grid position 19
   * - ``loop_bit_sync``
     - bit sync from data extraction moves the grid onto the true bit edges, so
       no 20 ms window spans one. The reports come from the bit-sync rule of
       :doc:`navigation`, kept in the test, and ``CH_DATA`` must show the same
       edge
   * - ``loop_loss``
     - a satellite that disappears: loss of PLL lock, ``LOOP_LOL``,
       ``IRQ_STATUS.LOSS_OF_LOCK`` and ``irq_o``, while a channel on a satellite
       that stays keeps its lock
   * - ``loop_pull_in``
     - FLL pull-in from a start 240 Hz off and the handoff after the programmed
       FLL time
   * - ``loop_64ch``
     - 64 closed-loop channels at 32 MHz with the core at 450 MHz, where each
       update must land within a code period of its record
   * - ``loop_restart``
     - a closed-loop channel stopped three times while its last block may be in
       the lane or its record in the loop engine, and restarted each time with
       no loop state from before
   * - ``uc1_short``, ``uc1``
     - use case 1, below
   * - ``irq``
     - an interrupt event in the same cycle as its clear, enable masking
   * - ``dma``
     - full rings with drops, SLVERR and DECERR halting a ring, restart
   * - ``ring_reenable``
     - the epoch ring disabled with four bursts waiting for their write
       responses, then enabled again once ``RING_STATUS.BUSY`` reads 0 and
       while it reads 1, ENABLE written again while the ring is still enabled
       and busy, with an old burst answered with SLVERR after the
       enable, with the enable swept over 16 cycles around the last old
       response, and a ring of two records that must take two new bursts
       while two old ones are in flight. ``RING_WRITE_INDEX``, BUSY, the slot
       of every burst and ``RING_DROPS`` follow the rules of :doc:`interface`,
       and every record on the bus and every record the host reads is
       compared with the model
   * - ``ring_error_inflight``
     - six channels on a 64-record epoch ring whose write responses come
       5,000 cycles after their bursts. SLVERR for the burst at index 32 with
       three later bursts in flight, then DECERR with two and with three. The
       write index must stay at the failed slot once BUSY reads 0, a restart
       written while BUSY reads 1 must be ignored, the first record after the
       restart must go to the failed slot, and ``RING_DROPS`` must count the
       records in flight at each error. The slots from the read index up to
       the write index are compared with the bursts on the bus at every host
       poll, and every record with the model
   * - ``code_memory``
     - channels on code-memory codes next to LFSR channels, window refusal
   * - ``code_stages``
     - every ``CODE_LFSR.STAGES`` value written to both fields and read back,
       and channels on LFSRs of 7 and 9 stages and on fields written as 1 and
       12 (stored as 2 and 10)
   * - ``prn_sweep``
     - all 32 C/A PRNs from seed settings
   * - ``lane_duty``
     - lane-enable share for 12 channels at 8 MHz complex
   * - ``nav_bits``
     - bit sync on two channels whose bit edge falls inside a 20 ms coherent
       sum, one with the carrier half a cycle off, navigation-bit and
       measurement records, ``CH_DATA``, ``DE_MON`` and ``DE_NAV_COUNT``
   * - ``nav_ring_full``
     - ring 2 of one record never read, drops counted, epoch records of four
       channels unaffected (``make test-long``, below)
   * - ``nav_resets``
     - each reset alone after bit sync with a data-extraction access in the
       first cycle after it, reset values, bit sync found again on the
       restarted channels
   * - ``nav_duty``
     - bit sync across duty-cycle gaps: two channels, one of them inverted,
       reach bit sync over four on intervals and keep their bit edges through
       four more off intervals of 54 to 105 epochs, some cut by a latch.
       Measurement and navigation-bit records after each wake, ``PWR_STATUS``
       and sleeping channels in OFF, on and off block counts

Rate switch
~~~~~~~~~~~

The synthesizer places every sample k at a time t(k) that is piecewise linear,
with a jump of the dead interval at sample 1,024 x B, and evaluates code phase,
carrier phase and data bits at t(k). The amplitude follows the rate so that
C/N0 is kept. The front-end driver behaves as a glitch-free clock mux. It keeps
the old period through the cycle in which ``fe_rate_switch_o`` must be high,
which is the cycle after sample 1,024 x B - 1 is taken. With no dead time the
edge that ends that cycle takes sample 1,024 x B and the new period starts
there. Otherwise that edge carries no sample, the clock is held low, and the
first edge of the new clock comes the dead time later and takes sample
1,024 x B. The driver counts the strobes in that cycle and anywhere else.
The driver's sample k is the ring's sample k only when no sample reaches the
pins before the bring-up clear has ended, because samples taken during the
clear are dropped. Every rate-switch test therefore starts its stream after
the bring-up, and ``rs_off`` checks ``SAMPLE_INDEX`` against the driver's
count before it arms.

The test arms each switch with the stream paused in the middle of a block, so
the writer's block w, and with it B = w + 4, is exact and the samples can be
synthesized before the run. It then checks ``RS_BLOCK`` against B,
``RS_CYCLES`` against the core edges counted between the two samples (within
one), and ``RS_DEAD`` against the gap in new samples, within two core cycles
times ``RS_CORE_RATIO`` plus 2/256. Records are collected during the run and
compared with the model once every D is known.

Lock through a switch is judged as in use case 1, in three ways. Every epoch
record the design writes from two blocks before the first switch must be in
PLL mode with its lock flag set and no ``LOSS_OF_LOCK``, and ``LOOP_LOL`` must
stay 0. The model's carrier NCO, which matches every record bit for bit, is
compared with the synthesizer's true carrier, taken on the switched time line,
at the first sample of every epoch, and the error may never move a quarter
cycle from where it stood two blocks before the first switch. Finally the carrier phase that the design latched in its measurement
records is compared with the true carrier at the latch sample, and it may move
by less than a quarter cycle from one latch to the next. In ``rs_switch`` the
three latches fall 5 ms before the first switch, between the first and the
second, and between the second and the third, so this last check spans the
first two switches.

.. list-table::
   :header-rows: 1

   * - test
     - what it covers
   * - ``rs_switch``
     - 12 closed-loop channels locked at 16 MHz, switched to 32 MHz, back to
       16 MHz and to 32 MHz again with dead times of 0, 0.3 and 5 µs, the core
       at 50 MHz. Prompt boundaries lie in blocks B - 2 to B of the first
       switch. Every epoch and measurement record bit-exact, ``MEAS_NEXT`` at
       each arm, ``FE_RATE_K``, ``MEAS_PERIOD``, ``DONE``,
       ``IRQ_STATUS.RATE_SWITCH`` and ``irq_o``. PLL lock held, below
   * - ``rs_switch_450``
     - the same with the core at 450 MHz (long list)
   * - ``rs_latch``
     - one switch per case, with the latch sequence placed against B: a latch
       in the last word of B - 1, one after ``ARM``, one that advances in
       block B - 1 (so the latch current at the switch is already past B), one
       that advances in block B + 1 while the switch may still be running, and
       a switch down with a latch in the last word of B - 1. Besides the
       model, every latch sample in the design's measurement records is
       checked against the old sequence before B and the conversion rule of
       :doc:`power` from B on
   * - ``rs_latch_floor``
     - a latch two samples into B with 5 µs of dead time, which converts to a
       sample before B and must be taken as ``1,024 x B``
   * - ``rs_carried``
     - open-loop channels with prompt boundaries in the word before the last of
       block B - 1, at the first, middle and last sample of the last word (the
       carried rate copy is scaled), at the first samples of B, and inside a
       5 µs dead interval, plus starts at B and at B + 2, with the core at
       200 MHz so that the check of ``RS_DEAD`` is tighter than one sample
   * - ``rs_off``
     - a switch armed in an off interval decides B only when the sequencer is
       back in ON with every channel awake, and the candidate block that falls
       while it is armed is postponed until it completes. The test reads no
       record ring
   * - ``rs_off_records``
     - the case of ``rs_off`` with the epoch ring read: two open-loop channels
       through an off interval, a switch to 32 MHz armed in it, and a second
       off interval after the switch. Every epoch record, before the first
       interval, after B and after the second wake, is compared with the
       model run on both intervals and the switch as the design reports them
   * - ``rs_resets``
     - core and front-end reset alone after ARM and in the dead interval after
       the strobe, with a read of ``RS_CTRL`` at the release. A core reset
       leaves no trace, a front-end reset sets ``CANCELLED`` and stops the
       channels, ``STROBED`` is set after a front-end reset in the dead
       interval only, and nothing completes afterwards
   * - ``rs_clock``
     - the driver's clock switch alone, with no switch armed: first new edge
       one old period plus the dead time after the last old sample, the new
       period after it, no lost sample and no strobe
   * - ``rs_regs``
     - reset values, read-write and read-only registers, holes, ``ARM`` while
       ``ARMED`` (SLVERR), a start refused while armed, a cancel by a
       front-end reset

The data-extraction tests run at 4.092 MHz complex with the core at 1.5 times
the sample clock, open loop with the synthesizer's frequencies and carrier
phase. Before any simulation they check that the model run gives the planned
case (bit edge, frame sync at the planned bit, the false candidate and its
failure), and they compare the model with the synthesizer's bits, bit counts
and TOW.

The duty-cycle data tests (``nav_duty``, ``nav_duty_frame``) take their off
intervals from the sequencer model, with a latch guard of 12,288 samples, and
hand them to the channel model. The records after a wake jump in epoch number,
so the comparison with the synthesizer places every record by its epoch number
with the 16-bit wrap undone. Before simulating, these tests also require that
no gap is a whole number of bits, that bit sync comes only after at least two
gaps, and that BIT_EPOCH of every record with bit sync is the synthesizer's
epoch within its bit.

Long runs
---------

Frame sync needs two preambles 300 bits apart, so the navigation tests need 7
to 20 s of signal and 20 to 40 minutes of simulation each (``make test-long``
on revision 1342df1, all nine tests in parallel at the lowest priority beside CI,
``make uc1`` and ``make uc2``, 44 minutes in all). It runs them from ``dv/tests_long.list``,
outside CI.

``nav_ring_full`` also runs there, although it needs only 1.5 s of signal,
because it was the slowest test of CI and shorter CI tests reach its case. A
full ring that drops and counts records is reached by ``dma`` on ring 0, and
the DMA writer handles its three rings alike. Navigation-bit records are
checked by ``nav_bits`` and ``nav_duty``, and ``DE_NAV_COUNT`` by ``nav_bits``. With it removed,
``make coverage`` loses no line, branch or cover point.

.. list-table::
   :header-rows: 1

   * - test
     - what it covers
   * - ``nav_frame``
     - frame sync on a channel in phase and on one half a cycle off (inverted),
       epoch, measurement and navigation-bit records with BIT_COUNT and TOW
   * - ``nav_slip``
     - a 180-degree carrier jump while the first candidate is open, and one
       after frame sync, which is lost at the next preamble and found again
       inverted one subframe later
   * - ``nav_false_preamble``
     - a false preamble at the start of a data word, which passes the parity
       and fails the 300-bit confirmation, so that the true preamble after it
       is confirmed one subframe later
   * - ``nav_duty_frame``
     - bit sync across the gaps of a periodic duty cycle, frame sync in both
       polarities after 7 s of continuous tracking from the first preamble,
       then on intervals of 1,200 blocks and off intervals of 733 blocks
       (about 183 ms) with frame sync held across three gaps. BIT_COUNT,
       BIT_EPOCH and TOW after each wake against the model and the
       synthesizer, about 9.2 s of signal. No gap holds a subframe boundary,
       because that needs more than 12 s
   * - ``nav_frame_short``
     - use case 3 with the least signal the frame-sync rules allow: one
       channel, bit sync after 0.18 s, the first preamble right after it and
       frame sync 347 bits later, about 7.2 s of signal. Epoch, measurement
       and navigation-bit records by DMA against the model, and a measurement
       record with BIT_COUNT and TOW after frame sync
   * - ``uc4_power_long``
     - use case 4 with the reset on, off and wake times, about 130 ms of signal
   * - ``uc5_mixed_long``
     - the seeded mix of ``uc5_mixed`` over 1.5 s of signal on another seed,
       with several hundred commands

Power control and duty cycle
----------------------------

The power tests run twelve or fewer closed-loop channels at 8 MHz complex and
compare every epoch record with the model, which is told the off intervals that
its own sequencer predicts. The host enables the sequencer and reads the
statistics at pauses in the middle of a block, where the writer's block is
known, so ``PWR_ON_COUNT`` and ``PWR_OFF_COUNT`` are compared with the model
exactly. ``PWR_OFF_BLOCK`` and ``PWR_WAKE_BLOCK`` are read in every off
interval.

.. list-table::
   :header-rows: 1

   * - test
     - what it covers
   * - ``pwr_regs``
     - reset values, RW and RO behaviour, SLVERR on every hole and on a partial
       strobe, ``STATS_CLEAR``, counter 0 against the core clock, monotonic
       counters, idle units gated, ``FORCE_CLOCKS`` opening every gate, on
       blocks counted, an off interval with no channel, ``WAKE`` as W1C and on
       ``irq_o``
   * - ``duty_12ch``
     - twelve channels with the core at 450 MHz through three off intervals,
       one cut by a latch, and a skipped candidate; ``PWR_STATUS`` watched
       through ON, SLEEP, OFF, WAKE and ON, every channel sleeping in OFF,
       ``IRQ_STATUS.WAKE`` after each wake, records of the last blocks
       before the first ``Boff`` written while the sequencer is in SLEEP with
       every write response before ``PWR_STATUS`` reads OFF and no write
       from then until ``Bon``, epoch and measurement records
       with data extraction on (no channel reaches bit sync in 12 ms, so the
       navigation-bit ring must stay empty), on and off block counts, the
       lane share (at most 3 %), and the measurement unit's enable count,
       which must equal the core cycles since the statistics clear because
       the latch watch keeps that gate open for the whole run
   * - ``duty_latch``
     - latches at the start, in the middle and at the end of the guarded
       window of a candidate (postponed by one block, skipped, cut by one
       block) and a case where the next latch S' is the one checked; every
       measurement record and each latch completing on time
   * - ``duty_resets``
     - a core reset and a front-end reset, each in OFF and in WAKE, with an
       access in the first cycle after the reset; the core reset returns the
       sequencer to ON with the statistics cleared, the front-end reset stops
       sleeping channels with ``STREAM_BREAK``; restarted channels (one set
       started while the sequencer is in OFF) track bit-exact through the
       next off interval
   * - ``duty_start_wake_end``
     - open-loop starts with their first block before W around the end of
       WAKE: taken while ``PWR_STATUS`` reads WAKE and as soon as it reads ON
       again, inside the interval and before ``Boff``, one in the settling
       blocks just before W, and one at ``Boff`` taken 64 blocks behind the
       writer; every record, ``CH_STATUS`` after each start, after the wake
       and at the end
   * - ``duty_start_off_early``
     - open-loop starts taken in OFF with their first block before ``Boff``,
       one 3 blocks before ``Boff`` and one 62 blocks behind the writer, which
       run from the woken ring and then sleep, one 63 blocks behind, which is overrun at once with
       ``CH_STOPPED`` and ``CHAN_STOP``, and one inside the interval; the
       sequencer stays in OFF, every record and ``CH_STATUS``
   * - ``uc4_power``
     - use case 4, below

Use case 4
----------

``uc4_power`` runs twelve closed-loop channels at 8 MHz complex with the core at
450 MHz, first continuously for 12 blocks and then duty-cycled with 5 on,
44 off and 1 wake block, a tenth of the reset times. ``uc4_power_long``
(``make test-long``) runs the reset times of 100, 890 and 10 blocks. The test
reads ``PWR_COUNT`` over each part and prints the share of cycles in which each
unit's clock was enabled. The lane share must be at most 3 % in both parts, as
the requirements ask.

Every test that prints these shares reads the core-cycle count after the unit
counts and fails when a unit shows more enabled cycles than the core count.
Read the other way round, a unit that is open on every cycle shows slightly
more than 100 %, because its counter keeps running during the reads before
its own (about 0.001 % in ``duty_12ch``).

It also prints the estimate ``F + (1 - F) x D`` of :doc:`power`. D is
``PWR_ON_COUNT`` over the blocks of the duty-cycled part. For F we weigh every
unit by its cell count from :doc:`synthesis`. The front-end port's core side
counts on every cycle, and each unit with a ``PWR_COUNT`` counter counts its
cells times its share of enabled cycles in the continuous part. The host
without its channel windows and the power controller are gated as well but
have no counter, so the test prints the estimate twice, once with them taken
as always shut and once as always open. F is the weight that does not scale
with the duty cycle over the total. The test also prints the weighted load of
the duty-cycled part over that of the continuous part, for both cases. All of
these are estimates from enable counts, not a power analysis, and the test
does not check them against a limit.

Use case 1
----------

``make uc1`` runs the full case outside CI, and ``uc1_short`` a shortened one in
CI. Four channels start from an assisted code phase and Doppler (up to 0.2 chip
and 40 Hz off) on satellites at 35 dB-Hz, with 1-bit real samples at an IF of
1.25 MHz and 40/7 MHz, and the core at 1.5 times the sample clock. The profile
has 2 ms windows, a PLL of about 20 Hz, a DLL of about 1 Hz and an FLL of about
0.8 Hz with 1,500 ms of FLL time. Every record is compared with the model, and
then the model's NCO phases, which match the design's records bit for bit, are
judged against the synthesizer's truth at the first sample of every epoch:

- from the handoff on, each channel stays in PLL mode with its lock flag set;
- from 200 ms after the handoff, for 2 s, the carrier phase error never moves
  more than a quarter cycle from where it stood, so no half-cycle slip occurs;
- over the same 2 s, the rms code-phase error of the fixed-point channels is at
  most 1.1 times that of the double-precision channels on the same samples.

The last figure is taken over all four channels together, because a 1 Hz DLL
gives only a handful of independent errors per channel in 2 s. The short case
uses 150 ms of FLL time, starts 5 Hz and 0.1 chip off, and holds for 200 ms
from 80 ms after the handoff.

On revision 1342df1 ``make uc1`` kept every channel in PLL lock from its
handoff at 1,501 ms, with a largest carrier excursion of 0.083 cycle and a
code-phase ratio of 1.098 over the four channels, and all 14,998 records
matched the model. ``make uc2`` on the same revision found 39 of 40 trials in
the right bin within half a chip and 40 within one bin, every trial bit-exact
with the model. The miss (seed 22) lies 12 Hz from a bin edge.

   * - ``acq_real1``, ``acq_real2``, ``acq_complex2``
     - acquisition result registers against the model for each sample
       format, with IF, spectral inversion, pin blanking and a snapshot at
       the next block
   * - ``code_stages_acq``
     - acquisition searches on LFSRs of 7 and 9 stages and on fields written
       as 1 and 12, result registers against the model
   * - ``acq_full_scale``
     - a full-scale snapshot at 20 x 1 and 1 x 20 ms, sums at the width
       bound
   * - ``acq_cold_64ch``
     - cold search over 64 bins at 1 ms with 64 channels tracking at 32 MHz,
       start to done against 560,000 cycles, tracking records unchanged
   * - ``acq_assist``
     - assisted search handing off to an open-loop channel whose records
       follow the model, and a hand-off refused by a busy channel
   * - ``acq_control``
     - abort, start while busy, static settings, bad settings, overrun,
       stream break during capture and a search after it
   * - ``acq_resets``
     - each reset alone during a search with an access in the first cycle
       after it, reset values, and a search after the core reset
   * - ``acq_abort_capture``
     - a search with a hand-off aimed at a running channel, aborted 400
       words into its capture 32 times with the abort one cycle later each
       time, so that one abort meets the grant of a ring word, while the
       epoch ring's B channel is held. Status and kept results after every
       abort, a refused search before and after against the model, and the
       running channel's records

Run-time change
---------------

Use case 5 asks that adding or dropping channels, or changing spacing or
integration length, leaves the accumulations of every untouched channel
bit-exact. These tests never pause the samples. Host commands go out over
AXI4-Lite while the front-end driver keeps feeding the pins, and each command
fires either at a sample count or right after a given record of its channel
has been read from the ring, so that the channel's next record is in flight.

The model places each command where the specification puts it. A start begins
at its start block. A ``CH_TRACK`` write with AT_EPOCH is held pending and
taken by the block whose prompt boundary reaches APPLY_EPOCH, and it goes in
force when the record of that epoch is acknowledged. An open-loop update lands
with the acknowledgement of record ``CH_OL_EPOCH - 2``. ``dv/unit/model``
checks the timed rules on one channel: a timed write lands at its epoch
whichever block it was written in, a late one at the next boundary whose block
reads it, a plain write cancels a pending one, and an illegal spacing is
refused at its epoch. The test then checks
that each command was in time, from ``SAMPLE_INDEX`` read after the write
response: a timed ``CH_TRACK`` must be answered before the block holding its
boundary is complete, and an open-loop update before record ``CH_OL_EPOCH - 2``
is posted. A late command is reported as a test fault and not as a design
fault. After each timed write ``CH_TRACK`` must read back bits 9:0 of the
setting with AT_EPOCH and APPLY_EPOCH at 0.

A stop lands at a block that scheduling decides, so the model runs the stopped
channel on to the end of the stream and the design's records of that run must
be a prefix of the model's. The specification also lets us check the
following:

- no record comes from a block at or after the writer's block when the stop
  was answered, plus one block for a record posted at the first sample of a
  block;
- the channel becomes idle with cause ``HOST``, its own generation and no
  ``REFUSED``, and neither ``CH_STOPPED`` nor ``IRQ_STATUS.CHAN_STOP`` is set;
- ``CH_EPOCH`` shows the last record of the run that reached the ring;
- records of a later run of the channel carry the next generation and are
  bit-exact from its start block, and no record of the earlier run follows
  them.

A ``CH_TRACK`` write without AT_EPOCH is read when the scheduler picks a block,
which is some time after the block's samples are written. If record n of the
channel was on the ring before the write was issued, the block holding
boundary n + 1 had already started, so the change cannot come before epoch
n + 2. Every block from the writer's block at the write response on was still
incomplete then, so the change comes at the latest at the first boundary in
those blocks. The test takes the boundaries from a model run without the
write, which agrees with the design up to two epochs after the change. It
requires ``CFG_CHANGED`` inside that window, and then reruns the model with the
write placed in the block of the observed boundary and compares the rest of the
run with it.

.. list-table::
   :header-rows: 1

   * - test
     - what it covers
   * - ``uc5_add_drop``
     - eight closed-loop channels at 40/7 MHz. Three drops and two adds in one
       go at 30 ms, then a drop, an add and a restart back to back, a second
       wave at 60 ms, a channel dropped shortly after its add, channel 1
       restarted twice, and one ``CH_TRACK`` write without AT_EPOCH on
       channel 7
   * - ``uc5_spacing``
     - at 4.092, 5.0, 40/7, 8 and 16 MHz, one channel narrowed, widened and
       set halfway, another widened to the largest legal spacing and, at
       4.092 and 5.0 MHz, twice past it, all with AT_EPOCH. Refused settings
       set ``SPACING_REFUSED`` and change no record
   * - ``uc5_int_len``
     - seven length changes with AT_EPOCH on each of two closed-loop channels
       (1, 20, 1, 5, 20, 2, 10 and 1 ms, and 20, 1, 10, 20, 2, 5, 20 and 1 ms),
       each length with its own profile, then a pending 5 ms setting replaced
       by a 2 ms one before its epoch, next to four channels that keep their
       windows
   * - ``uc5_mixed``
     - sixteen channels, two in open loop, over 350 ms under a seeded mix of
       adds, drops, spacing and length changes and open-loop updates, each
       issued right after a record of its channel was read

In every test the untouched channels are compared record for record, added
channels from their start block, and changed channels across the change. The
tests also require no ring drop, no lost sample and no stopped channel.

Gated clocks and window races
-----------------------------

Every unit that works on records or blocks runs behind its own clock gate
(:doc:`power`), so a request, record or register access may reach a unit whose
clock is stopped. Nothing may be lost or taken twice on the way, and the
records must not change. The ``PWR_COUNT`` counters tell the tests when a gate
was closed. A helper reads the counters of every gated unit, waits a few
hundred cycles and reads them again, and repeats until none has moved. Only
then is the next event sent. The ``gates_`` tests need
``PWR_CTRL.FORCE_CLOCKS`` clear and fail when ``+force_clocks`` is given. The measurement gate stays open by its
own rule while the writer is within 67,584 samples of the latch, so it is left
out of the check there.

A ``CH_TRACK`` write without AT_EPOCH is read by the pick of some block, which
scheduling decides. The window tests therefore write while the samples flow,
collect every record, and then place each write in the model themselves. The
first record whose ``CH_TRACK`` field shows the new setting names the boundary,
and the model is rerun with the write in that boundary's block. The boundary
must come no earlier than two after the last record on the ring when the write
went out, and no later than the first boundary in a block still incomplete at
the write response. When no record shows the setting (the run was stopped
first, or the change reaches only the late tap of the last record) and for
timed writes, the model is rerun with the write in every block from two
before the write to the response, and the earliest block that agrees longest
with the records is kept. A timed write must give the same records in every one
of those blocks. Then every record of every run is compared bit for bit, so a
setting mixed from the old and the new value cannot pass. Each write is read
back at once, and one other channel's ``CH_TRACK`` with it.

.. list-table::
   :header-rows: 1

   * - test
     - what it covers
   * - ``gates_regs``
     - every register of every block (global, power, rate switch, acquisition,
       loop, data extraction, all 64 channel windows and all 256 code words)
       with every gate seen closed before each block and a random gap of 0 to
       47 cycles before each access: reset values, SLVERR for read-only
       registers, written values, staging of the code memory. The sweep runs
       after bring-up and again after a core reset. Then one register of each
       block is read and written in the first core cycle after a core reset and
       after a front-end reset
   * - ``gates_events``
     - two tracking channels at 8 MHz, paused every 2 ms until every gate has
       closed, then sent one event each: a refused start, three starts and
       stops of an idle channel (the generation moves by one per start),
       writes to every gated unit read back, a start 70 blocks behind
       (``OVERRUN``, ``CH_STOPPED``, one ``CHAN_STOP``), and a search of a
       snapshot already in the ring (``ACQ_STATUS`` and results against the
       model, one ``ACQ_DONE``). Two latches feed a measurement ring of one
       record that is not read before the first completes, so one record is
       written (and compared with the model) and one dropped with
       ``RING_FULL``. The next burst on that ring is answered with SLVERR,
       which halts it with ``RING_ERROR``, and the other record of the second
       latch is dropped without ``RING_FULL``. Each interrupt is cleared and
       must not come back. At every pause ``SAMPLE_INDEX`` is checked against
       the samples taken, ``RING_WRITE_INDEX`` against the records read,
       ``AGC_SEQ`` and ``IRQ_STATUS.AGC`` against the model's windows and the
       ``MEAS_DONE`` count against the latches the writer has passed. The memory model raises ``bvalid`` in 3 % of cycles,
       so write responses come long after their bursts, and every epoch record
       is compared with the model
   * - ``gates_stall``
     - a tracking channel and one waiting for a far block, the samples paused
       until every gate has closed, then the sample clock stopped. The stream
       break must come one stall limit (30,000 cycles) after the last whole
       word, with ``STREAM_BREAK`` and ``CHAN_STOP``, both channels stopped by
       it, no gate opened before it, and the stream resumed without loss
   * - ``gates_rs``
     - ``rs_switch`` with the switches up taking 0.3 and 5 µs of dead time,
       each armed with the stream paused once every gate has been seen closed.
       The strobe must come once, and every record, ``RS_DEAD`` and the lock
       checks are those of ``rs_switch``
   * - ``win_lone``
     - one closed-loop channel alone, restarted six times 24 to 56 blocks
       behind the writer so that the scheduler picks it block after block while
       it catches up. Spacing and integration length change during each
       catch-up (the write steps by 37 cycles from run to run) and later, with
       and without AT_EPOCH
   * - ``win_race``
     - four channels at 8 MHz, two in open loop, with a ``CH_TRACK`` write 0
       to 239 core cycles (one more per write) after the pins took the last
       sample of a block, so that the writes step cycle by cycle across the
       picks of that block. One channel takes timed writes two epochs ahead,
       the others plain ones. Eight starts of new channels step across the
       same picks, and one channel is stopped and restarted as soon as
       ``CH_STATUS`` reads idle
   * - ``loop_worst``
     - 64 closed-loop channels on eight satellites with one code phase, so that
       every record of an epoch reaches the loop engine from one block. First
       a switch from 16 to 32 MHz with 0.3 µs of dead time rescales all 64
       channels at block B, then at 32 MHz an off interval of 66 blocks ends
       with 64 propagations. ``CH_EPOCH`` of every channel is read 200 samples
       before each boundary and must show the record before it, the top's
       assertion checks that each update lands within a code period, and
       every record is compared with the model

Where requests meet
-------------------

These tests make two requests meet in one cycle, or sweep one across the
other cycle by cycle, and check the outcome that :doc:`interface` states for
that meeting. Each runs in well under a minute.

.. list-table::
   :header-rows: 1

   * - test
     - what meets what
   * - ``meet_break_w1c``
     - W1C of ``IRQ_STATUS`` bits (STREAM_BREAK, CHAN_STOP, ACQ_DONE) against
       the front-end reset that sets them, from 4 cycles before to 4 after,
       and the clears of ``FE_STATUS`` and ``CH_STOPPED`` swept over 21 cycles
   * - ``meet_latch_w1c``, ``meet_wake_w1c``, ``meet_full_w1c``,
       ``meet_error_w1c``, ``meet_switch_w1c``
     - W1C of MEAS_DONE, WAKE, RING_FULL, RING_ERROR and RATE_SWITCH aimed at
       events that repeat on an exact cycle grid, and the clear of
       ``RS_CTRL.DONE`` swept over 21 cycles
   * - ``meet_stop_break``
     - host stop against a stream break, from 12 cycles before to 30 after
   * - ``meet_stopping_break``
     - a stream break that finds a channel already stopping keeps its first
       cause
   * - ``meet_stop_overrun``
     - stop 0 to 12 cycles after a start whose first block is already overrun
   * - ``meet_start_break``
     - channel start against a stream break, from 16 cycles before to 24 after
   * - ``meet_rw_order``
     - a write and a read offered together, 13 times, the first in the first
       cycle after a core reset
   * - ``meet_window_read``
     - channel-window reads and ``CH_TRACK`` writes against the scheduler's
       reads of the window RAM
   * - ``meet_handoff``
     - back-to-back static window writes against an acquisition hand-off to
       that channel
   * - ``meet_handoff_armed``
     - a hand-off while a rate switch is armed is refused and leaves the
       window as it was
   * - ``meet_start_at_end``
     - a START swept across the end of a search is refused or starts a new
       search with a clear status
   * - ``meet_code_staging``
     - code-memory staging across a channel start between the two halves
   * - ``meet_ol_replace``
     - a second ``CH_OL_EPOCH`` write replaces an update not yet applied
   * - ``meet_switch_constants``
     - rate-switch constants written while a switch is armed, and the commit
       of ``FE_RATE_K`` and ``MEAS_PERIOD``
   * - ``meet_duty_writes``
     - power settings and ``DUTY_ENABLE`` written during an off interval
   * - ``meet_stop_sleep``
     - stop and start during an off interval, and a stop while the sequencer
       shows WAKE
   * - ``meet_irq_latency``
     - ``irq_o`` after ``IRQ_ENABLE`` and ``IRQ_STATUS`` writes and after an
       event
   * - ``stall_limit_lowered``
     - ``FE_STALL_LIMIT`` written below the length of a running gap gives the
       stream break within a few cycles of the write

Stress tests
------------

``stress_host`` and ``stress_power`` drive the block as firmware would under
load, with every choice drawn from the seed (``+seed=``, 1 by default). The
stream is 2-bit complex at 8 MHz with six satellites. Ten channels spread over
the 64 are started, stopped and started again while the samples keep coming,
six of them before the first sample. Each step of the host draws one action,
then waits between 0 and 6,000 core cycles and reads both record rings. The
DMA memory changes its AW, W and B readiness every few thousand cycles, and
now and then holds all three (2,000 to 12,000 cycles) or one of them. The
AXI4-Lite ready probability changes with it.

.. list-table::
   :header-rows: 1

   * - action
     - what is checked
   * - channel start, open or closed loop, random satellite, spacing and
       integration length
     - ``CH_STATUS`` right after the start, with the new generation
   * - late start (``stress_host`` only), first block up to 40 blocks behind
       the writer
     - as for a start. The channel catches up on blocks still in the ring
   * - host stop
     - the channel is idle within 200,000 cycles (longer than an off interval
       in ``stress_power``) with cause HOST, and
       ``CH_EPOCH`` then equals the last record on the ring
   * - start of a running channel
     - refused, state kept, ``CH_STATUS.REFUSED`` and ``IRQ_STATUS.REFUSED``
   * - static window write
     - SLVERR and no change while the channel runs, OKAY and the new value
       while it is idle
   * - window read
     - static fields and ``CH_TRACK`` read the last value written, by the host
       or by a hand-off, and ``CH_STATUS`` the state the host expects
   * - ``CH_TRACK`` written again with its own value
     - no record changes
   * - ``CH_ACTIVE`` read
     - every running channel set, every idle channel clear
   * - ``IRQ_ENABLE`` written, ``IRQ_STATUS`` bits cleared at random
     - ``irq_o`` high whenever a set bit is enabled. A bit whose event the
       host has seen is set unless it was cleared after the event, and no bit
       is set whose event the test never causes
   * - search (``stress_host`` only), 1 to 6 bins, 1 or 2 ms, 1 or 2 dwells,
       with hand-off to an idle channel, to a running one or off, and an abort
       at a random time in a third of the searches
     - ``ACQ_START`` within the host's timing of START, every result register
       against the model, an aborted search keeps the earlier results, a
       hand-off only when the model finds the satellite and refused when the
       channel runs, the window and ``ACQ_HANDOFF_BLOCK`` after a hand-off,
       and the handed-off channel's records
   * - ``MEAS_STATUS`` read
     - the sequence moves by at most one between reads and raises MEAS_DONE

``stress_power`` takes no searches and adds duty-cycle phases and rate switches
in turn, planned before the stream starts. A phase sets ``DUTY_ENABLE`` and
clears it 80 to 240 blocks later, with on, off and wake times drawn per seed.
A switch to another of the rates 5, 8, 10 and 16 MHz is armed outside the
phases, 6 to 20 blocks after the last off interval of a phase has ended, with a
dead interval of 0 or 0.3 to 5 µs, so no off interval meets an armed switch. Channels are started
in every sequencer state, but their first block always lies ahead of the
writer, and no start goes out from about 10 blocks before an ARM until
``DONE``.
Spacings are those legal at every rate of the plan. The latch period is 400,000 to
700,000 samples, so that some off intervals are cut or skipped, and a plan whose
decisions would depend on the cycle in which a latch advances is drawn again.
At the end the test checks ``RS_BLOCK``, ``RS_CYCLES`` against the testbench's
own count, ``RS_DEAD`` against ``RS_CYCLES``, ``FE_RATE_K`` and
``MEAS_PERIOD_INT`` after each switch, ``PWR_OFF_BLOCK``, ``PWR_WAKE_BLOCK``,
``PWR_ON_COUNT`` and ``PWR_OFF_COUNT`` against the duty-cycle model, and the
WAKE and RATE_SWITCH interrupts.

Every record read from rings 0 and 1 is kept with its run, found by channel
and generation. Once the stream has ended, each run is modelled on its own
from the rate in force at its start, with the switches and off intervals that
came after it, and its records must be the model's in order. A record that is
missing counts against ``RING_DROPS``, because a long stall fills the record
buffers in front of the writer. A run that the host stopped gives a prefix of
the model and no record from beyond the block the writer was in when the stop
was answered. The other runs must deliver every record of their complete
blocks. ``LOOP_LOL``, the last latch in ``MEAS_STATUS`` and its record count,
``FE_LOST``, ``CH_STOPPED`` and ``RING_STATUS`` are read at the end.

A mismatch prints the run's setup, the model record's samples, its sleeps and
the switches. ``+verbose`` adds the host's starts, stops and searches as they go
out, and ``+ms=`` changes the length of the stream for a quick look.

A hang shows as no record or write response for 2,000,000 core cycles (the
watchdog), an AXI4-Lite access unanswered for 200,000 cycles, a stop not idle
in time, a search without ``DONE`` after 6,000,000 cycles or a switch without
``DONE`` 12 blocks after its switch block.

The tests leave out what the specification does not settle or forbids:
resets, stream breaks, overruns and error responses (``resets``,
``reset_dma`` and the ``meet_*`` tests take them), searches while the
sequencer is outside ON or a switch is armed, a switch armed while an off
interval may be decided, starts while ``ARMED`` is set, a start during an off
interval whose first block lies before ``Boff``, and timed ``CH_TRACK`` and
open-loop updates (``uc5_mixed``). A start answered around the end of WAKE
with its first block before ``W`` is moved to ``W``, because the channel is
propagated when the start comes in WAKE and tracks the settling samples when
it comes in ON. The testbench's clock mux needs a dead
interval past the old clock's next falling edge, so none falls between 0 and
0.3 µs.

Unit testbenches
----------------

.. list-table::
   :header-rows: 1

   * - testbench
     - what it covers
   * - ``dv/unit/fifo``
     - sample FIFO under random resets of either side, backpressure and clock
       ratios, with a scoreboard that rejects stale, lost or repeated words,
       and the words of every write epoch kept by the reader or reported
       dropped
   * - ``dv/unit/ring``
     - front-end port, ring and AGC against a front-end model written in the
       testbench, read back through the lane and capture ports, and after
       core resets alone from handshake number 0 and from another, the first
       ring sample against the lost count
   * - ``dv/unit/lane``
     - every tap crossing at every offset in a word, rate carry across a block,
       refused spacing, code memory, latch slots taken at job start while the
       latch bus moves, and held slots of the job's and of another generation,
       against a per-sample reference in the testbench
   * - ``dv/unit/sched``
     - earliest-deadline order, forwarding, record rule, overrun, stream break,
       stop and restart with stale events
   * - ``dv/unit/loop``
     - grant bound, acknowledgements, start arithmetic, open-loop epochs,
       latch sequence and record join, and an open-loop update, a start and a
       stale record arriving the cycle after a record posts. The latch
       conversion of a rate switch runs on the measurement unit alone
       (``tb_msl_meas_switch``), with the host's period load after the latch
       advances. Loads while slots of an earlier latch are pending run on the
       measurement unit alone too (``tb_msl_meas_load``)
   * - ``dv/unit/host``
     - register access rules and the DMA writer against an AXI slave model,
       and the DMA writer with every source at its closest spacing, the three
       lined up in every phase, random AXI backpressure, full and disabled
       rings, error responses and ring syncs, every burst and drop against a
       model of each ring's buffer (``tb_dma_flood``). Both DMA benches also
       run on the ASAP7 macro build of the record RAM for the first seed,
       with macro models whose output changes on every cycle that is not a
       read
   * - ``dv/unit/pwr``
     - duty-cycle decisions with the latch at either end and inside the guarded
       window, postponements, skipped blocks, sleep groups, host wakes, power
       registers, statistics with the counter carry, and core resets in every
       state, against a sequencer reference in the testbench
   * - ``dv/unit/acq_trials``
     - seeded acquisition trials at 40 dB-Hz on the engine alone, results and
       hand-off fields against the model, hits against the synthesizer's
       truth (two trials over 8 bins here, 40 over 64 bins in ``make uc2``)

Proofs
------

.. list-table::
   :header-rows: 1

   * - proof
     - property
   * - ``formal/fifo``
     - after a reset of either side, no word written before the clear is read,
       and words are read in order without loss or repetition. The handshake
       that a reset of one side starts ends with the reader at the first word
       written after it. A close of the write side reports as dropped exactly
       the words of its epoch that the reader did not keep, and no word is
       written from the third write edge inside a read reset.
   * - ``formal/ring``
     - a reader that follows the readiness rule never reads a word that is
       overwritten or not yet written, and reads its stream in order
   * - ``formal/loop``
     - every channel that is pending and not busy is granted within 8N cycles
       (on the arbiter alone at N = 8 and N = 64, with the engine around it at
       N = 4, 8 and 16), and no channel has two grants in flight (N = 4, 8 and
       16)
   * - ``formal/sched``
     - at N = 4, the pick is the oldest of the channels eligible over the whole
       tree latency (ties to the lower channel), an idle, stopping or sleeping
       channel is never picked and its context never read, and no channel has
       two blocks in the job register and the lane

The sample-FIFO check is bounded. ``make formal`` checks it from reset to
depth 48 with free clocks, which holds the first handshake after both resets
and a reset in the middle of a handshake. The handshake that a reset of one
side of a running FIFO starts first ends at step 53 (read side) or 61 (write
side), which a free-clock check from reset cannot reach. ``make formal-long``
therefore checks it from a running FIFO to depth 32 with free clocks
(``running``, and ``running_gated`` with the gated read side of the top
level), where that handshake ends at step 22 or 28. It also keeps the checks
from reset with one clock at its fastest (depth 58) and with both at their
slowest (depth 140). :doc:`design/frontend` describes the models and the step
counts.

The scheduler proof orders only channels that were eligible over the whole tree
latency. A channel that becomes eligible inside those four cycles is not seen by
the pick in flight, so a younger channel can win the commit, and the cover
``late_older`` in ``formal/sched`` shows that this happens. No ordering property
holds for that commit. What matters for such a channel is that it is picked
before its block is overrun, which depends on the lane load over many blocks
and is left to simulation (``track_64ch``, ``loop_64ch``, ``overrun_load``).

Every property of the four proofs also runs as a concurrent assertion in every
top-level test, with the exceptions listed below. The properties that the RTL carries
under ``FORMAL`` run as its own assertions. Those written in the harnesses run
in checkers under ``dv/tb/checkers``, which ``dv/tb/build.sh`` binds into the
RTL of the top-level testbench. Netlist builds leave these checkers out, and
they carry no coverage points.

.. list-table::
   :header-rows: 1

   * - checker, bound to
     - proof
     - assertions
   * - ``msl_async_fifo_checker``, ``msl_async_fifo``
     - ``formal/fifo``
     - ``FreshReadStartsEpoch``, ``FreshReadAfterClear``, ``ReadInOrder``,
       ``ReadSameEpoch``, ``ReadDataAsWritten``, ``HandshakeEndsUnread``,
       ``HandshakeEndsAtNewWord``, ``DropsMatchWords``,
       ``NoPushIntoReadReset``
   * - ``msl_ring_read_checker``, ``msl_top``
     - ``formal/ring``
     - ``LaneReadsWritten``, ``LaneReadsNotOverwritten``,
       ``LaneReadsItsWord``, ``LaneDataAsWritten``, and the same four for
       capture (``CapReadsWritten`` and so on)
   * - ``msl_sched_lane_checker``, ``msl_top``
     - ``formal/sched``
     - ``JobForFreeChannel``, ``WritebackOfHeldBlock``,
       ``LaneMatchesInFlight``, ``LaneGenCurrent``, and the harness's rules on
       the sequencer and rate-switch inputs (``PropagateOnlyAsleep``,
       ``SleepBlocksHeld``, ``PropagateHeld``, ``GoOnlyArmed``,
       ``GoHeldUntilDone``, ``GoBlockHeld``, ``ContextsSleepWhenAsleep``)
   * - ``msl_loop_record_checker``, ``msl_loop_engine``
     - ``formal/loop``
     - ``RecordForLiveChannel``, ``IdleChannelHoldsNoRecord``

The samples of a top-level test cannot carry the tags of the FIFO harness, so
the FIFO checker keeps each tag beside the FIFO word, written at the FIFO's own
write address. A tag holds the clear generation of each side at the push, a
first-of-epoch flag and the push count, and every pop is checked against the
tag at the read address. The write generation of each popped word also tells
which epoch a kept word belongs to, so the checker can match every close
against the words pushed, kept and reported dropped in its epoch. The one-side
reset handshake is followed on the read clock, which in the top is the faster
one. The ring checker mirrors the ring
RAM with the word index of the word last written at each address. A lane read
names its word by the job's block and the lane's word count, and a capture read
by the capture's word counter, so a read that the readiness rule should not
have allowed fails even where the address alone would look right.

The loop-engine properties are carried by the RTL, which runs them at 64
channels: the grant bound of 8N cycles as ``GrantInBound`` in
``msl_loop_arbiter``, and the single grant in flight as ``OneRecordInFlight``,
``BusyMatchesPipeline`` and ``GrantNotBusy``. The engine proof assumes that
records are at least two cycles apart, that a record comes only for a channel
that is not idle and holds no other record, and that a channel goes idle only
after its last acknowledgement. ``RecordsApart`` and ``OneRecordPerChannel`` in
``msl_loop_intake`` check the first two in part, and the checker adds the
rest. The scheduler proof's rule on the write block runs as
``WriteBlockSteps`` in ``msl_sched_power``. The exceptions are these.

* The harnesses' environments are their own stimulus and have no concurrent
  form: the FIFO clocks within a factor of three and the running start, the
  ring's free cycle after every word and idle capture, and the scheduler's
  stand-in for ``msl_sched_prop``. Most top-level tests run the core clock
  four to eight times as fast as the sample clock, so the FIFO checker covers
  ratios the proof does not, and the ring checker sees lane and capture reads
  together.
* The earliest-deadline check of ``msl_sched`` compares ages both truncated
  and at full width under ``FORMAL``, and only the full-width comparison runs
  in simulation (``PickOldest``).
* The channel-number bounds that ``msl_sched`` and the ``formal/sched``
  harness assert at four channels (``job_chan``, ``cmd_chan`` and
  ``wb_pending_chan`` below the channel count) have no concurrent form, because
  at 64 channels they hold by the width of ``chan_t``.
* The ring's check that the capture and lane ports are never granted together
  is not one assertion in simulation, but it follows from
  ``CapGrantNeedsRequest`` and ``CapOutranksLane``.
* The harnesses' cover points show that the proofs reach their cases and are
  not run in simulation.

A fifth checker, ``msl_top_checker``, is bound into ``msl_top`` the same way
but has no proof behind it. It watches the units from outside on the
free-running core clock. For every gated unit it checks that nothing the unit
would have to take on an edge arrives while its gate is shut and that the
unit's registered outputs hold (``LaneGated``, ``AcqGated``, ``LoopGated``,
``DataGated``, ``SchedGated``, ``RingGated``, ``FeStatsGated``,
``HostChanGated``, ``WindowPortGated``, ``PwrRegsGated``, ``PwrSeqGated``,
``HostFrontGated``, ``HostRegsGated``, ``HostEventsGated``,
``FeCoreQuietWhenGated``, ``MonitorQuietWhenGated``,
``RateSwitchQuietWhenGated``, ``MeasQuietWhenClosed``, ``DmaQuietWhenClosed``
and the shorter strobe checks). It also carries ``LoopUpdateWithinCodePeriod``
of :doc:`design/loop`. A gate-level build keeps it while the glue is RTL
(:doc:`synthesis`).

Cover points
------------

Every cover point in the RTL is listed here. ``make coverage`` fails when one is
neither hit by the top-level tests nor excluded with its reason in
``lint/coverage_exclusions``, and when this table and the RTL differ.

.. list-table::
   :header-rows: 1

   * - cover point
     - hit by, or the reason it is not hit
   * - ``CaptureWordAfterSearch``
     - a capture word that returns from the ring after an abort has ended the
       search, hit by ``acq_abort_capture``
   * - ``HostWaitsForPort``
     - a channel-window access that arrives while the window RAM's port is
       taken by a scheduler read or by the row clear after reset, hit by
       ``gates_regs`` (accesses in the first cycles after a reset) and the
       window tests
   * - ``WorstWait``
     - the loop arbiter's grant wait at its bound of 8N - 1 cycles. Not hit in
       simulation, because in the engine a channel stays busy through the
       datapath after each grant, so no request pattern of the lane reaches
       the bound. The arbiter's formal cover (``formal/loop/arbiter.sby``,
       task ``cover``) reaches it at step 34 with free requests, which shows
       the bound is tight

Cases set down before power control
-----------------------------------

Two cases were set down before the power controller and the rate switch were
built. They are now covered as follows.

.. list-table::
   :header-rows: 1

   * - case
     - tests
   * - propagation across a duty-cycle gap skips epochs, and 20 ms sums start
       on the true bit edge after it
     - ``duty_12ch`` (every record after each wake bit-exact, epoch numbers
       included), ``nav_duty`` and ``nav_duty_frame`` (bit edges, BIT_COUNT
       and TOW after each gap against the synthesizer, ``nav_duty_frame`` in
       ``make test-long``), ``dv/unit/loop`` (windows and grid after gaps of
       up to 60 epochs, with bit sync)
   * - latch in off time, rescale racing a record
     - the design review rows R3, R4 and R8

The duty-cycle tests with bit sync run their channels in open loop, so the
20 ms windows of a closed-loop channel after a wake are checked on the loop
engine alone.
