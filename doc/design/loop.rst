Loop engine and measurements
============================

The loop engine (``msl_loop_engine``) takes every epoch record that the lane
posts, runs the tracking loops of :doc:`../numerics` for closed-loop channels,
acknowledges the record to the scheduler and sends it on to the host with the
channel's rate-table entry and loop fields. It also owns the rate table and the
loop registers, and turns host starts into Init commands. The measurement unit
(``msl_meas``) runs the latch sequence and joins the NCO state that the lane
stores at each latch with the record that carries the latch marker.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - 
     - core clock and reset
   * - ``rate_k_i``
     - in
     - 32
     - ``FE_RATE_K``
   * - ``rs_rate_k_i``, ``rs_scale_i``
     - in
     - 32, ``rs_scale_t``
     - ``RS_RATE_K`` for switched channels, increment scale of a rate switch
   * - ``rescale_i``, ``rescale_ready_o``
     - in/out
     - ``rescale_write_t``, 1
     - scale a channel's rate-table entry and mark it switched, valid-ready
       (:doc:`rate_switch`)
   * - ``rs_commit_i``
     - in
     - 1
     - the rate switch committed, every switched bit clears
   * - ``host_i``
     - in
     - ``host_loop_t``
     - host start (``start_valid``, ``start``), open-loop rate update
       (``ol_valid``, ``ol``) and ``CH_CFG.OPEN_LOOP`` of one channel
       (``open_loop_valid``, ``open_loop_chan``, ``open_loop``), sent by the
       host with every ``CH_CFG`` write
   * - ``start_ready_o``
     - out
     - 1
     - ready of the host start, which is valid-ready
   * - ``rec_valid_i``, ``rec_i``
     - in
     - ``epoch_rec_t``
     - lane record
   * - ``status_i``
     - in
     - ``chan_status_t`` x 64
     - channel state and generation
   * - ``cmd_o``, ``cmd_ready_i``
     - out/in
     - ``sched_cmd_write_t``, 1
     - Init command to the scheduler
   * - ``ack_o``
     - out
     - ``epoch_ack_write_t``
     - record acknowledgement
   * - ``rate_rd_chan_i``, ``rate_rd_data_o``
     - in/out
     - ``rates_t``
     - combinational rate-table read
   * - ``out_o``
     - out
     - ``loop_out_write_t``
     - record with loop fields
   * - ``reg_req_valid_i``, ``reg_req_i``
     - in
     - ``unit_reg_req_t``
     - register request from the host (``UnitLoop``)
   * - ``reg_rsp_valid_o``, ``reg_rsp_o``
     - out
     - ``unit_reg_rsp_t``
     - register response, one cycle after the request
   * - ``bit_sync_valid_i``, ``bit_sync_i``
     - in
     - ``bit_sync_t``
     - bit sync from data extraction
   * - ``loss_of_lock_o``
     - out
     - 1
     - strobe for ``IRQ_STATUS.LOSS_OF_LOCK``
   * - ``mem_sleep_i``
     - in
     - 1
     - tracking sleep group, to the mailboxes, both loop-state copies and the
       channel RAM
   * - ``busy_o``
     - out
     - 1
     - work inside the engine, see Clock gating

Records through the loop engine
-------------------------------

A record enters an intake register and is then written into its channel's
mailbox, a 64 x 256 ``msl_ram_1p`` (one ``fakeram7_64x256``). The record is
dropped at the intake if its generation is not the one in ``status_i``. A
written record sets the channel's pending flag. The lane has at most one record
per channel outstanding, and an assertion checks that the channel of a new
record is neither pending nor busy.

``msl_loop_arbiter`` grants channels that are pending and not busy, round
robin, at most once per slot of ``GrantInterval`` (8) cycles. Every cycle it
registers the requests, the requests above the last grant and one any-bit per
group of eight channels. Once seven cycles have passed since the last grant, a
pick finds the first group of that snapshot and then the first channel in it.
While any channel is pending and not busy, the engine therefore grants once
every 8 cycles. The snapshot is a cycle old, but a slot is longer, so it never
holds a channel that was granted since.

The mailbox read of a grant is issued in the next cycle and always has the RAM
port, so mailbox reads, and with them records entering the datapath, are
exactly a slot apart. A record write that meets a read waits one cycle in the
intake register and goes in the cycle after, which is never a read cycle. For
this the lane must post at most one record every other cycle, which an
assertion checks. The lane posts at most one record per block and spends the
flush, prep and load cycles of the next job between the last word of one block
and the first word of the next, so it keeps this rule with room to spare. No
record is lost or reordered, and writes never delay a grant.

A grant sets the channel's busy flag and clears pending. The record then moves
through these stages:

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - read
     - mailbox and loop-state read requests, in the cycle after the grant
   * - data
     - mailbox data, loop state, the channel's flags and bit-sync report (from
       the channel RAM) and its open-loop flag go into the datapath
   * - datapath
     - ``msl_loop_datapath``, a fixed-latency pipeline (see below)
   * - loop
     - open-loop decision, rate-table write, loop-state write, flags written
       to the channel RAM, busy cleared
   * - out
     - ``ack_o.valid`` and ``out_o.valid`` from flops in the same cycle

Nothing downstream can stall the pipeline, and a channel has at most one record
in it, so records leave in order per channel. The table is written at the edge
before the acknowledgement goes out, so the scheduler never starts a block with
the old entry.

A channel that is pending and not busy is granted within 8N cycles for N
channels (512 cycles for 64 channels). At most N - 1 other grants come first
because of the round robin, each a slot after the one before, and the channel
can just miss the pick of a slot because the snapshot is a cycle old. A busy
channel is never pending, because the lane has at most one record per channel
outstanding, so the datapath latency does not enter the bound. The worst case
for the arbiter is a wait of 8N - 1 cycles, for a channel that requests again
in the cycle after its own grant while every other channel requests. For 64
channels the bound meets the specification's limit of 64 x 8 cycles plus the
pipeline latency (569 cycles).

The latency does enter the time from the record strobe to the acknowledgement,
which is at most 8N + 7 + 57 cycles (576 for 64 channels). The 7 cycles are
the intake register, one cycle held behind a read, the pending flag, the read
and data stages, the loop stage and the output register, and 57 is the
datapath. The unit testbench checks every acknowledgement against that figure,
and an assertion in ``msl_loop_intake`` checks the loop stage one cycle earlier
in every simulation.

A start for a channel waits until the channel's own record has left the
pipeline, which the bound does not cover and need not, since the start is not
a grant.

The engine is split along these stages:

.. list-table::
   :header-rows: 1

   * - module
     - work
   * - ``msl_loop_intake``
     - intake register, mailboxes, pending and busy flags, arbiter, read and
       data stages
   * - ``msl_loop_state``
     - both loop-state copies and the cleared state of a start
   * - ``msl_loop_datapath``
     - the closed-loop arithmetic (see Datapath)
   * - ``msl_loop_update``
     - loop stage, rate table, the one-bit flags per channel (open loop,
       armed update, armed bit-sync report), record and acknowledgement out
   * - ``msl_loop_chan``
     - channel RAM with armed open-loop updates, flags and bit-sync reports,
       its write queues (``msl_loop_chan_queue``) and the two read views
   * - ``msl_loop_start``
     - starts, Init commands, rescales and the switched flags
   * - ``msl_loop_regs``
     - unit registers

Loop state
----------

Each channel has 256 bits of loop state. Two ``msl_ram_1p`` of 64 x 256
(``fakeram7_64x256``) each hold a full copy, and a flop per channel names the
copy that is current. The read at grant goes to the current copy. The write at
the loop stage goes to the other macro when a read happens in the same cycle,
and otherwise to the macro that is not current, and that macro becomes
current. So a read and a write never meet on one port and a grant never waits
for the state. A start writes the cleared state from a one-entry register in
the next cycle in which a macro is free, and a new start waits until that
write is done. The first record of a channel comes at least a block later.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 24 each
     - window sums SE, SL (unsigned), SI, SQ (signed)
   * - 1
     - window complete
   * - 10 each, 1
     - previous prompt i1, q1 and its valid flag
   * - 16 each, 26, 1
     - cell sums NI, NQ, W and cell complete
   * - 32
     - Doppler D
   * - 5 each
     - PLL and FLL lock counters
   * - 5
     - grid position b of the last record
   * - 16
     - epoch of the last record
   * - 16
     - ``entry``, epoch of the last FLL entry

Channel RAM
-----------

The rest of a channel's loop data is one 125-bit word in the channel RAM
(``msl_loop_chan``), a 64 x 125 ``msl_ram_1p`` on one ``fakeram7_64x256``.

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - written by
   * - 64, 16
     - armed open-loop update, both increments and the first epoch ``E - 2``
     - ``host_i.ol_valid``
   * - 24
     - mode, PLL and FLL lock, ``wake``, started, bit sync in force, C/N0
       estimate ``mu`` and its valid flag
     - loop stage of a closed-loop record, and a start (cleared flags)
   * - 16, 5
     - epoch and edge of the last bit-sync report
     - ``bit_sync_valid_i`` of the current generation

Flags of one bit per channel stay in flops in ``msl_loop_update``: the armed
flags of open-loop updates and of bit-sync reports, and ``OPEN_LOOP``. Several
sources set and clear them in one cycle, and their read multiplexers are one
bit wide.

Each record reads its channel's word twice, into a view register each time.
The data-stage read goes out in the first cycle of the mailbox read request and
supplies the flags and the bit-sync report. The loop-stage read goes out two
cycles before the record leaves the datapath and supplies the armed update and
the bit-sync report that the disarm compares. Reads of one kind are a slot
apart, so the two kinds meet at most once in a slot, and the loop-stage read
then goes one cycle later.

A write changes one field. It waits in a four-entry queue of its field, or a
start's cleared flags in their own register, and a read-modify-write moves the
oldest one into the RAM: the word is read in a cycle that no view needs, the
field replaced, and the word written in the next such cycle. The start's flags
go in only while the flags queue is empty, so they land after any older
loop-stage write of the channel. The two view reads take two cycles of a slot,
which leaves three read-modify-writes per slot against at most one flags write
and one bit-sync report per record. Assertions check that no queue overflows.

When a write and a view read of the same channel meet, the read takes, field by
field, the newest of: the write arriving in the cycle of the read, the
channel's newest queue entry, the field of the read-modify-write under way, and
the RAM data. From the next cycle on the view register takes every write to its
channel itself. The data stage therefore sees every write up to the cycle before
it, and the loop stage every write up to the cycle before the record leaves the
datapath, the same timing as a flop array with a combinational read. For
example, a bit-sync report that arrives in the cycle before the data stage is
still seen there, although the RAM read went out earlier. An open-loop update
that arrives in the cycle in which the record leaves the datapath is not seen
by that record, but it stays armed for the next one.

The channel RAM belongs to the tracking sleep group, but a ``CH_OL_EPOCH``
write does not wake the group, so an open-loop update can arrive while the
memories sleep. The channel RAM's own sleep input is the group's level only
while no write waits. A waiting write wakes the RAM, the first access comes
``WakeCycles`` later, and ``busy_o`` stays high until the write is in.

Datapath
--------

``msl_loop_datapath`` takes at most one record with its state per slot and
returns it 57 cycles later. It is still a pipeline, with a new record every 8
cycles and up to eight records in it, but each record passes through
stage registers that are a slot long. Every cycle of a record's way (a stage)
holds at most one 32-bit add or one half of a 16 x 16 multiply. Open-loop
records go through the same stages, and the loop stage then ignores the
results.

Each section below keeps its own stage word (``window_work_t``,
``disc_work_t``, ``lock_work_t``, ``filter_work_t`` in ``msl_loop_pkg``) and
hands the next section only what it reads. A one-bit valid shift register per
section says in which stage a record is. Stage k of a section works in the
cycle in which that record is there, and it writes its results into slot
register k / 8 of the section. The first stage of a slot copies the word of
the previous slot and the other seven update their fields in place. Because
records enter at least 8 cycles apart, a slot register never holds two
records, and the next record overwrites it only after the last stage of the
slot has read it. For example, the window section spans 10 stages in two slot
registers, and the discriminators span 29 stages in four.

The latency of each section, of the divider and of the rate multiplier is a
constant of ``msl_loop_pkg`` (``WindowLatency``, ``DiscLatency``,
``LockLatency``, ``FilterLatency``, ``DividerLatency``, ``RateMulLatency``),
and ``DatapathLatency`` is the sum of the four sections. The discriminators,
the filter and the divider stop elaboration with an error when their stages do
not add up to their constant. The acquisition engine takes ``RateMulLatency``
from there too.

The shared units take their operands from different stages of the same record,
no more than 8 stages apart, so two records never meet on a unit:

.. list-table::
   :header-rows: 1

   * - unit
     - stages (of the section)
   * - ``msl_loop_divider``
     - discriminators 7 (DLL), 8 (PLL), 9 (FLL), 10 (C/N0), quotients 18
       cycles later
   * - ``msl_loop_mul16`` of the discriminators
     - 0 (I power) and 1 (Q power)
   * - ``msl_loop_mul16`` of the filter
     - 0 (PLL K2), 1 (FLL), 2 (PLL K1), 3 (DLL), 4 and 5 (code aiding high and
       low half)
   * - ``msl_loop_rate_mul``
     - filter 6 (carrier) and 9 (code), and any other cycle for the increments
       of a start or rescale

The grid multiply of the window has a constant operand and keeps its own
``msl_loop_mul16``. Words that would pass many stages unchanged wait in three
delay rings (``msl_loop_delay``) instead:

.. list-table::
   :header-rows: 1

   * - ring
     - written
     - read
     - contents
     - bits
   * - record
     - datapath entry
     - 57 cycles later, at the datapath output
     - the lane record and the armed bit-sync report
     - 178
   * - window
     - window output, 10 cycles after entry
     - 47 cycles later, at the datapath output
     - window and cell sums with their complete flags, grid position, epoch
       of the record
     - 177
   * - settings
     - datapath entry
     - 39 cycles later, at the discriminator output
     - the profile of the record, ``LOOP_IF``, ``LOOP_CODE_FREQ`` and the
       rate constant
     - 213

A ring is two single-port banks of 32 words, built from ``fakeram_32x46``
macros in the ASAP7 build. Slots follow a free-running cycle count, with even
slots in one bank and odd slots in the other. Every delay is odd, so the write
and the read of a cycle always fall in different banks and the pipeline never
waits. Read data appear in the cycle after the read. The record and window
rings therefore deliver in the loop stage itself, and the settings ring one
cycle after the record enters the lock section. The settings are still the
values of the data stage, so a register write while a record is in flight
takes effect with the channel's next record, as before. The rings belong to the
tracking sleep group and are only accessed while a record is in flight, which
never happens while that group sleeps.

.. list-table::
   :header-rows: 1

   * - module
     - work
   * - ``msl_loop_window``
     - ``d``, bit-sync decision, grid position by a multiply with
       ``ceil(2^20 / 20)``, window position, restarts, record terms, window and
       cell sums
   * - ``msl_loop_disc``
     - DLL and PLL numerators and denominators, FLL reduction, products and
       cross and dot, C/N0 powers, then the four quotients on one
       ``msl_loop_divider``
   * - ``msl_loop_divider``
     - restoring divider, one quotient bit per stage, sign and saturation
   * - ``msl_loop_lock``
     - wake, lock counters, handoff, loss of lock, C/N0 smoothing
   * - ``msl_loop_filter``
     - gain products, Doppler updates with saturation, code aiding, code and
       carrier frequencies, and the one ``msl_loop_rate_mul`` of the engine
   * - ``msl_loop_mul16``
     - signed 17 x 17 multiply over two stages, so that unsigned 16-bit
       operands (the grid sum, the low half of the Doppler) fit as positive
       values

The filter adds the DLL term to the nominal code rate before the code aiding
is ready and the aiding afterwards, which gives the same 32-bit sum as the
order of :doc:`../numerics`. The grid position uses
``x mod 20 = x - 20 * ((x * 52429) >> 20)``, which is exact for every x below
2^18. The divider handles ``|num| >= den`` in its first
stage, so the restoring steps only ever see a remainder below ``den``.

Registers
---------

``msl_loop_regs`` answers the unit register port one cycle after each request,
so it never comes near the 15 cycles a unit may take. It holds the four
profiles, ``LOOP_IF``, ``LOOP_CODE_FREQ`` and the loss-of-lock bits. A loss of
lock sets the channel's bit and raises ``loss_of_lock_o`` for one cycle.

Bit sync
--------

A report from data extraction is armed when its generation is current, and a
newer report replaces it. The armed flag is a flop per channel, and the epoch
and edge go into the channel RAM. The data stage reads the
armed report with the record, and the loop stage disarms it when it took
effect. An assertion checks that a report for epoch n arrives before record
n+2 of its channel reaches the intake, which is the latency bound of
:doc:`../numerics`. Data extraction sees record n at ``out_o.valid`` and record
n+2 can only be posted after record n has been acknowledged and a further
epoch of samples, so the bound leaves it about a millisecond.

Rate table and open loop
------------------------

The rate table is 64 entries of 64 bits in flops. It is not a RAM behind a
wrapper, because the scheduler reads an entry combinationally in the cycle in
which it builds a job, and the wrapper has a registered read.

The table has one write port, which the loop stage has first. A start or
rescale that finds it taken waits in a register of its own and is written in
the next free cycle. Every read takes a waiting entry ahead of the array, and a
newer write of the same channel cancels it, so the scheduler sees each write
from the cycle after it as before. The rescale's entry read and the loop
stage's read share one read multiplexer. The loop stage reads two cycles before
its record leaves the datapath, or one when the rescale reads in that cycle,
and the entry then follows every write to the channel.

An open-loop update (``host_i.ol_valid``) is armed, with a flag per channel in flops
and the increments and epoch in the channel RAM, and a newer update replaces an
armed one. When a record of epoch n of an open-loop channel
reaches the loop stage with an update armed for epoch E, the update is applied
if ``n - (E - 2)`` taken modulo 2^16 is below 2^15. For example, an update for
E = 0x0001 lands with the record of epoch 0xFFFF. An update that arrives while a
record of its channel is in flight is not lost. It simply waits for the
channel's next record. A start of an idle channel clears an update left armed
from the channel's last run. Closed-loop channels keep their updates armed, and their table entry changes
only at window ends.

Starts
------

A start is taken when no record of the channel is pending or in flight. Both
increments go through ``msl_loop_rate_mul``, a six-stage 32 x 32 multiplier
that computes ``(freq * FE_RATE_K + 2^27) >> 28``. It is the filter's
multiplier, which takes a start or rescale operation in every cycle in which no
record is at its carrier or code stage, so an operation waits at most two
cycles. A start goes ahead of a rescale, and a tag brings each result back to
its owner. A rescale rounds at bit 24 instead of bit 28. Each 16 x 16 partial product
is built from two 8 x 16 products in one stage and their sum in the next. The
signed carrier frequency is multiplied as unsigned, and FE_RATE_K is then
subtracted from the high word when the frequency is negative. The spacing rule
is checked as ``15 * code_inc < (31 - SPACING) * 2^29`` over two more stages, and
the Init command goes out with ``refuse`` set when it fails.

The engine writes the initial increments into the table in the handshake cycle
of the Init command, when the start is legal and ``status_i[chan].state`` is
idle in that cycle. The scheduler must accept an Init on the same condition.
When it refuses the start for any other reason while the channel is idle (a
stream break), the table entry of that idle channel is overwritten, which is
harmless because the next accepted start writes it again.

Measurement latch
-----------------

``msl_meas`` holds two modules. ``msl_meas_latch`` keeps the latch sequence,
its rate-switch conversion, the nearness towards the lane and the latch after
the current one. ``msl_meas_slots`` holds the slots, the join
queue, the record assembly and the completion count. Each reports its own work, and
``msl_meas`` raises ``busy_o`` when either does.

``enable_set_i`` loads the latch with ``MEAS_FIRST`` and sequence 0, and
``latch_o.valid`` stays high while ``MEAS_CTRL.ENABLE`` is set. Besides the
sequence number, which restarts at every load, each latch gets a 16-bit id that
steps by one at every load and every advance. The lane takes the sample,
sequence number and id of the latch together at the start of a job
(``latch_o``) and hands the low 32 bits of the sample, the sequence number and
the id back with the slot. The latch is
kept as 64 integer and 16 fraction bits. Every load or advance copies
``MEAS_PERIOD_INT`` and ``MEAS_PERIOD_FRAC`` into the unit in that cycle, and
we then build the next latch from the copy and the advance threshold (latch
plus 67,584) one 32-bit slice per cycle. The compare of the sample index
against the threshold is split into registered 32-bit halves, so the latch
advances two cycles after the sample index reaches the threshold.

An advance leaves the copy alone while ``cfg_i.period_held`` is set. The host
sets that flag with a ``MEAS_PERIOD_INT`` write and clears it with the next
``MEAS_PERIOD_FRAC`` write or the rate-switch commit, so an advance between the
two halves of a change keeps the old pair. A load ignores the flag.

A rate switch (``rs_i``) moves the latch to the new time line and loads the
copy with the new period, as described in :doc:`rate_switch`.

Slots and records
-----------------

Slot writes of the current generation are registered and written into a
64 x 256 ``msl_ram_1p``. Per channel we keep a valid flag, a live flag, the
generation and a flag for a slot of the current latch in flops. A valid slot is
discarded when its channel becomes idle or changes generation, because its
marked record can no longer come, unless a record of the channel is still in
data extraction (``in_flight_i``).

An output record of the loop engine with ``latch_marker`` set claims the slot of
its channel when the slot is valid and of the same generation. The claim goes
into a two-entry queue, because a slot write has the RAM port first. The record
is assembled from the slot and the marked record, and is encoded as in the
measurement record of the interface document. The marked record arrives as
``data_out_t`` from data extraction, and its data-extraction fields fill beats
6 and 7.

Every slot carries its own latch: the low 32 bits of the latch sample and the
sequence number, which the lane took with the latch at the start of its job.
So a slot is never refused because loads or advances came while its job ran,
and its record keeps its latch across any number of them. The upper 32 bits of
the sample are rebuilt when the record is assembled, from the writer index: the
lane takes a latch only in a block the writer has completed, and the record is
joined about two epochs later, so the sample lies less than 2^32 samples behind
the writer and the upper half is the writer's, less one when the low half of the
sample is above the writer's low half. The slot's 256 bits hold exactly the
lane's ``meas_slot_t``. The id serves the count alone: a slot whose id is the
current one counts towards the current latch. A slot of an older id comes only
from a job that took its latch before a load (assertion
``LateSlotOnlyAcrossLoad``), and no latch counts it.

A channel holds one slot, from the slot write until its record is assembled.
``hold_o`` shows the live flag and generation of every channel's slot to the
lane, and the lane does not take a latch for a job whose channel holds a slot
of the job's generation. The lane's marker and the slot therefore always go
together: an epoch record carries ``latch_marker`` exactly when a slot waits
for it. A slot reaches the unit at least two cycles before the next job of its
channel starts, because that job waits for the write-back of the job that
wrote it, so the flag is in place in time (assertion ``SlotNeverHeld``).

Under the interface rule that no latch sample of a load, ``MEAS_FIRST`` or one
that it advances to, lies less than 131,072 samples after a latch sample the
writer has reached, a channel never meets a latch while it holds a slot. The
latch S of a held slot is one the writer has reached, because the lane takes a
latch only in a block the writer has completed. Every latch sample the channel
can meet afterwards, of the same load (one period or more after S) or of a
later one, lies either in or before the block of S, which the channel has
already run, or at least 131,072 samples after S. The marked record of a latch
at S is the record of the epoch that begins at the first boundary after S, and
the lane posts it at the late crossing at the end of that epoch, less than two
code periods and one block after S: under 66,560 samples (65 blocks) at 32 MHz,
with a margin of over 1,000 samples for the code Doppler. The remaining 64,512
samples or more are at least 63 blocks of the same channel, at least 63 x 64
lane cycles, before the lane reaches the new latch, against the 8N + 64 cycles
(576 at 64 channels) that the loop engine takes to acknowledge the record and
the few cycles of data extraction and the join.

A latch completes once it has advanced and every slot that took it has been
joined or discarded. The record count counts every record of that latch,
including the ones joined before the advance, and only those. A load clears the
completion state, so slots taken before it, and a latch that had advanced but
not completed, are counted by no latch. ``done_o.done`` is a strobe, and
``done_o.seq`` and ``done_o.count`` hold until the next completion.

The latch after the current one (S', the integer part of the running sum
plus the period) is shown on ``latch_o.after`` for the power controller. It is
taken whole in the last preparation cycle, so during the three cycles after a
load or advance it still shows the previous value.

The unit relies on three rules of the lane and scheduler, all checked by
assertions:

- Without a load in between, a channel's next slot is written at least a few
  cycles after the marked record of the previous one, and a slot of a latch is
  written before that latch advances.
- Every slot of a latch is resolved before the next latch advances, which the
  minimum period of 131,072 samples provides.
- Marked records arrive at most every other cycle, as the loop engine sends
  them.

Clock gating
------------

Both units run on their own gated clocks, and every strobe they send is a flop
that clears on the next edge. Each ``busy_o`` therefore covers the cycles in
which such a strobe is high as well as the work inside. The top level adds the
input valids and the register request of the unit to the gate's request, and
the power controller adds ``FORCE_CLOCKS`` and reset.

The loop engine is busy while a record sits in the intake register, a channel
is pending or granted, an output record, acknowledgement or loss-of-lock
strobe is up, a start is being converted or its Init command waits, a cleared
loop state waits for a free state RAM, a write waits for the channel RAM or
the rate table, or a register response is due. The rate
table is read combinationally from flops, so the scheduler sees it with the
clock stopped.

The measurement unit is busy while the next latch is being prepared, for three
cycles after a load or advance (the nearness pipeline restarts there), while a
slot write, join, record or completion is under way, while a slot waits to be
discarded, and when ``MEAS_CTRL.ENABLE`` has been cleared but the latch is
still on. The compare against the advance threshold only runs with the clock,
so the latch watch ``msl_meas_wake`` keeps the gate open from before the latch
sample until the latch advances. It compares the sample index with the window
start in registered 32-bit halves, four stages behind.

The latch watch runs behind the measurement gate too. The top level opens the
gate in the cycle in which the ring writer writes the first word of a block,
so the watch sees the sample index at least once per block. Its window
therefore starts 69,632 samples before the latch, two blocks ahead of the
67,584 samples that a watch on the free-running clock would use. The compare
at the first word of block k - 2 then already passes for any window start up
to 1,024k, and the window opens one edge later, before the writer reaches the
start. When the latch sample moves, ``busy_o`` of the watch keeps the gate open
until the new latch has passed all four stages, so a latch loaded inside its
window opens the gate at once, as before.

In the top level, assertions on the free-running clock check that no slot,
record, enable or rate-switch strobe and no block start arrives while the gate
is closed, and that no latch output or measurement record moves.

Grant proof
-----------

The grant bound is proved on ``msl_loop_arbiter`` alone with free requests, so
it holds whatever the intake, the datapath and the lane do. For each channel c
we track a potential, the sum of three terms:

- the cycles that c has requested without a grant (``wait_q``),
- 8 for every channel strictly between the last grant and c in round-robin
  order,
- the cycles left before the next pick (``slot_q``).

While c requests, no cycle raises the potential. A cycle inside a slot adds one
to the wait and takes one from the slot count. A grant of another channel adds
one to the wait and 7 to the slot count, and takes at least 8 away, because the
granted channel lies between the last grant and c. A pick cycle without a grant
can only come in the first cycle of a request, since the snapshot holds every
channel that requested in the cycle before. The potential therefore stays below
8N, and so does the wait. For example, with N = 4, the last grant on channel 1
and a new request of channel 0 at a pick cycle, the potential starts at 16
(channels 2 and 3 lie between). When both of them request too, channel 0 is
granted at the third pick, 16 cycles later.

The arbiter checks the potential of every channel, and three more invariants
tie the snapshot to the requests and the last grant (``SnapshotHoldsWaiting``,
``SnapshotAboveLast``, ``SnapshotGroups``). With them the bound is inductive at
depth 2. k-induction proves it in a few seconds at 8 channels, and in 36 s at
64 on an idle machine (146 s in a loaded ``make formal`` run). The cover task
shows that the bound is tight.

Verification
------------

.. list-table::
   :header-rows: 1

   * - check
     - where
   * - record order, generation and contents of acknowledgements and output
       records, stale records dropped, grant latency limit
     - ``dv/unit/loop`` (``tb_msl_loop_engine``)
   * - Init arithmetic against 64-bit C++ reference, numerics example
       (FE_RATE_K 788,129,935 gives 768,906,520), legality, refusals of running
       channels leaving the table alone
     - ``dv/unit/loop`` (``tb_msl_loop_engine``)
   * - open-loop epoch rule including wrap, late and far updates, rate-table
       read port every cycle
     - ``dv/unit/loop`` (``tb_msl_loop_engine``)
   * - latch sequence with fractional periods, joins before and after the
       advance, discards, stale slots, completion count and order
     - ``dv/unit/loop`` (``tb_msl_meas``)
   * - loads while slots of an unadvanced latch are pending, a clear followed by
       a set, a load while an advanced latch has slots pending, a slot written
       after the load that its lane job straddled, old records before and after
       the new latch advances, every record and completion against the bench's
       latch list
     - ``dv/unit/loop`` (``tb_msl_meas_load``)
   * - rescale of rate-table entries against the scale formula, switched
       channels filtered and started with ``RS_RATE_K``, commit
     - ``dv/unit/loop`` (``tb_msl_loop_engine``)
   * - latch conversion at go and at the next advance, new period before and
       after the commit, borrows through every word, period writes while the
       latch runs (between advances, in the advance cycle, a held
       ``MEAS_PERIOD_INT``, a load with the hold set)
     - ``dv/unit/loop`` (``tb_msl_meas_switch``)
   * - closed loops record by record against a C++ implementation of
       :doc:`../numerics` (window sums, grid after gaps and bit sync, every
       discriminator, filter state, lock counters, handoff, wake, loss of lock,
       C/N0, increments), random profiles through the register port, register
       holes, ``LOOP_LOL`` and the loss-of-lock strobe, extreme sums for divider
       and Doppler saturation
     - ``dv/unit/loop`` (``tb_msl_loop_engine``, ``tb_loop_dpi.cpp``)
   * - divider, multiplier and grid reciprocal against plain arithmetic on
       every result
     - assertions in ``msl_loop_divider``, ``msl_loop_mul16``,
       ``msl_loop_window``
   * - every delay-ring read comes exactly its delay after a write
     - assertion in ``msl_loop_delay``
   * - grant within 8N cycles of a channel that is pending and not busy
     - ``formal/loop/arbiter.sby``, on ``msl_loop_arbiter`` alone with free
       requests, by k-induction at depth 2 (see Grant proof). Tasks ``eight``
       and ``sixtyfour`` prove it at N = 8 and N = 64, and task ``cover``
       reaches a wait of 8N - 1 at N = 4
   * - one record per channel in flight, busy flags match the pipeline
       including every datapath stage, no read and write on one state macro
       in a cycle, completions only for channels past the data stage, and the
       grant bound again with the whole engine around the arbiter
     - ``formal/loop/loop.sby`` by property-directed reachability (``abc
       pdr``), so unbounded and without a depth. Tasks ``four`` and ``eight``
       prove every property at N = 4 and N = 8, and task ``sixteen`` (``make
       formal-long``, 623 s) at N = 16. The datapath arithmetic, the
       stored loop state and the registers are left out, and a 4-stage delay
       stands in for the 57 datapath stages, because no property depends on
       them. The slot timing of the grants and
       the mailbox writes are those of the RTL. The proof assumes that a record
       comes only for a channel that is not idle, that a channel goes idle only
       after its last acknowledgement, and that records are at least two
       cycles apart. The same properties run as concurrent assertions in every
       simulation, with the real datapath, and the top-level tests check the
       three assumptions (``RecordForLiveChannel``,
       ``IdleChannelHoldsNoRecord`` and ``RecordsApart``).
   * - mailbox reads at least 8 cycles apart, records at least two cycles
       apart, a held record never overwritten, loop stage within
       8N + 6 + 57 cycles of the record, records entering each datapath
       section at least 8 cycles apart
     - assertions in ``msl_loop_intake`` and the datapath sections
   * - channel-RAM queues never full, the two view reads never in one cycle,
       no channel-RAM access while it sleeps or wakes, at most one waiting
       start and one waiting rescale for the rate table
     - assertions in ``msl_loop_chan``, ``msl_loop_chan_queue``,
       ``msl_ram_1p`` and ``msl_loop_update``

The top-level checker ``msl_top_checker`` carries one more assertion
(``LoopUpdateWithinCodePeriod``), run in every top-level test: each
acknowledgement of a record comes before the sample index has advanced one
code period (``CODE_LENGTH * 2^32 / code_inc`` samples, with the channel's
table entry) past the sample index at which the lane posted the record.

Both testbenches draw their stimulus from a seeded C++ generator and print
``N passed, N failed``.
