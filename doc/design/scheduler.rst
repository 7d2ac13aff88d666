Scheduler
=========

``msl_sched`` decides which channel the lane works on next and owns the
channel contexts. Control state is kept in flops for all 64 channels, so every
eligibility check is a parallel one. The 512-bit contexts are held in two
``msl_ram_1p`` instances of 64 x 256 (``fakeram7_64x256``), and the scheduler
is their only writer: Init commands and lane write-backs go in, and jobs come
out. The settings that go with a job (CH_TRACK and the code selection) are not
kept here. They are read from the host's window RAM at every pick.

The RTL follows the stages of a pick:

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``msl_sched``
     - wiring of the stages, status outputs, the assertions that span stages
       and the proof's pick history
   * - ``msl_sched_chan``
     - per-channel state flops, the generation check of events and every
       state update
   * - ``msl_sched_elig``
     - ages, sleep and rescale holds, eligibility and overrun flags
   * - ``msl_sched_pick``
     - the pick tree
   * - ``msl_sched_job``
     - live check of the winner, commit, settings read and job register
   * - ``msl_sched_store``
     - context RAM port, write-back buffer, command stage and the
       propagation candidates, with ``msl_sched_prop_issue`` and
       ``msl_sched_prop`` below it
   * - ``msl_sched_power``
     - ``asleep_o``, ``prop_done_o``, ``rs_done_o``, ``ring_wake_o`` and the
       clock request

Per-channel state
-----------------

.. list-table::
   :header-rows: 1

   * - flop
     - meaning
   * - ``state_q``
     - idle, active, stopping or sleeping (``chan_state_e``)
   * - ``gen_q``
     - 2-bit generation, advanced by every accepted start
   * - ``next_block_q``
     - the next block to hand out. It advances when a block is committed to
       the job register, not when the write-back arrives.
   * - ``has_epoch_q``
     - the next block holds a prompt boundary (from the last write-back, or
       from the start command)
   * - ``outstanding_q``
     - an epoch record of this generation waits for its acknowledgement
   * - ``in_flight_q``, ``prefetched_q``
     - the lane holds a block of the channel, or the job register does
   * - ``cause_q``, ``refused_q``, ``spacing_refused_q``
     - status bits for ``CH_STATUS``
   * - ``prop_busy_q``
     - the context is in ``msl_sched_prop``, from its read until the answer
   * - ``woken_q``
     - a sleeping channel has been propagated to the wake block
   * - ``rescaled_q``, ``loop_told_q``
     - the context has been rescaled, and the loop engine has taken the
       channel's rescale request. Both together mean switched. They clear when
       ``rs_i.go`` falls.

Write-backs, records and acknowledgements are dropped unless their generation
matches ``gen_q``. A write-back must also find the channel in flight.

Eligibility and the pick
------------------------

Each cycle we compute the age ``write_block - next_block`` of every channel
and register, per channel, whether it is eligible. A channel is eligible when
it is active, its age is 1 to 62, it is not in the job register, it is not
held for sleep or a rescale (below), and its next block either holds no prompt
boundary or has no record outstanding. With one
mailbox slot per channel, "no record outstanding" is the same as "record m-2
acknowledged" in the numerics spec. For example, a channel whose next block
is block 1000 while the ring writes block 1010 has age 10 and waits behind any
channel with a larger age.

The registered eligibility and the low 6 bits of the age feed
``msl_sched_pick``, three registered levels of 4:1 comparisons. Equal ages go
to the lower channel. The winner is four cycles old when it comes out, so it
is checked once more against the live flops before use. A winner that was
stopped, taken or blocked by a new record in the meantime is simply skipped,
and the tree offers the next one a cycle later.

A winner that was started in the last four cycles is skipped as well. A
channel can be stopped, go idle and be started again while its old entry is
still in the tree, and it would then win with the age of its old block. We
keep the channel numbers of the last four accepted starts for this check.

The channel in the lane stays a candidate. Its ``next_block_q`` already points
past the block in flight, so its age is exact, and only the record rule has to
wait for the write-back.

Job register
------------

The job register has four states.

.. list-table::
   :header-rows: 1

   * - state
     - what happens
   * - empty
     - A live winner is committed. The rate table entry (``rate_rd_chan_o`` is
       the winner) is captured in this cycle, and the settings read goes out
       in the next (``set_rd_valid_o``, ``set_rd_chan_o``).
   * - read
     - The context RAM returns the context, one cycle after the read.
   * - wait
     - The winner is the channel in the lane. We wait for its write-back,
       apply the record rule with ``wb.next_has_epoch`` and take the context
       straight from ``wb_i``. If the rule fails, or the channel was stopped,
       the job is dropped and its block is handed back.
   * - full
     - ``job_valid_o`` is high, once the settings are in, until the lane takes
       the job.

The host answers the settings read in the second cycle after the commit
(``set_rd_data_i``, ``chan_settings_t``), whatever the job register's state is
then, and ``cfg_host``, the pending setting and ``code_cfg`` are captured from
it. This holds for every commit, so a channel picked for two blocks in a row,
whose context comes from the write-back buffer or from its write-back, still
gets the settings as they are at its pick. The host serves the read in the
cycle it is asked, ahead of any host access, and the rule it keeps against
host writes is given in the interface specification under "Where requests
meet".

After the lane takes a job, or a wait ends in a drop, we hold off the next
commit for 8 cycles. This is longer than the tree latency, so every state
change made by the previous job has reached the winner before the next slot
is decided. The lane needs 64 cycles for a block, so the hold-off costs
nothing.

A normal pick is therefore shown 3 cycles after the commit, long before the
lane finishes its current block. When the same channel goes again, the job is
shown one cycle after the write-back, because its settings were read at the
commit. This is the whole context swap seen from the scheduler, well inside the
8-cycle budget.

Context RAM and forwarding
--------------------------

The RAM has one port. An answer of ``msl_sched_prop`` is written in the cycle
it arrives and comes first, then a commit read, the write-back buffer, an Init
and last a propagation read. Every access waits until the power controller's
settled-awake level of the tracking group (``awake_i``) is high, that is while
``mem_sleep_i`` is high and for ``MemWakeCycles`` cycles after it falls, and so
does ``cmd_ready_o``. Write-backs are held in a one-entry buffer until the port is
free, and a read of the channel in that buffer takes its context from the
buffer instead. Init commands are registered first and applied when the port
is free, so the state change and the RAM write happen in the same cycle, and
``cmd_ready_o`` is low while one is pending.

In simulation a shadow copy of the RAM contents is kept, and every job shown
to the lane must carry exactly the shadow context of its channel. This covers
both the RAM path and the two forwarding paths.


Clock request
-------------

The scheduler runs on its own gated clock, and ``clk_req_o`` asks for it. The
request is the OR of three things. Event inputs (command, stop, write-back,
record, acknowledgement, spacing refusal, stream break) raise it in the cycle
they arrive. Level inputs that a flop here samples (``write_block_i``,
``stream_start_block_i``, ``stream_break_i``, sleep and propagate of ``pwr_i``,
armed and go of ``rs_i``, ``mem_sleep_i`` and ``awake_i``) raise it while they
differ from the copy taken at the last clocked edge. The blocks of ``pwr_i``
and ``rs_i`` are not compared, because every channel reads them and their
fanout leaves no time for a compare in front of the request. The sequencer
moves its blocks only in the cycle in which sleep rises, and the rate switch
moves its block only while go is low, when nothing reads it, so the rise of
the level brings the clock. The hold edge in
``msl_sched_elig`` already blocks a commit in that cycle, which covers the
copies of the blocks that were left stale while the clock was stopped. The
writer's block has the same fanout, and since it only ever steps by one, only
its lowest bit is compared (``WriteBlockSteps`` checks the step in simulation).
Pending work raises it: the job register and its settings read, the settling
count, the command and write-back buffers, any eligible or overrun channel, a
start inside the pick latency, propagation and rescale candidates, requests and
answers, stop and refusal pulses, and a channel about to sleep, wake or become
idle. The candidates and the channels about to sleep, wake or become idle
compare every channel with the blocks of ``pwr_i`` and ``rs_i``, which is too
deep to feed the request in the same cycle, so they come from a flop one cycle
late. That is safe because a change of those inputs raises the request by
itself and a change of channel state keeps it up for the linger time, so the
flop is current before the clock can stop. After the last of these the request
stays up for ``LingerCycles`` (8) cycles, which is more than the eligibility
stage and the three tree levels need to drain.

With the request low, every flop would keep its value on a running clock, so
the gate changes no cycle of the behaviour. The unit testbench runs the
scheduler behind a gate driven by ``clk_req_o`` and fails when the clock was
stopped on less than a tenth of the cycles.

Starting and stopping
---------------------

An Init is refused (``refused_o`` strobe, ``CH_STATUS.REFUSED`` set) when its
``refuse`` bit is set, the channel is not idle, a stream break is present
(``stream_break_i`` or ``break_i``), or a rate switch is armed
(``rs_i.armed``). Otherwise the generation advances, the
channel goes active at ``start_block`` and the context from
``msl_pkg::context_init`` is written. The first block holds a prompt boundary
when ``code_phase + 1024 * code_inc >= L`` in units of 2^-32 chip, with L from
``code_length_i``. A start block that is already overrun is caught by the
normal overrun check before the channel can be picked.

Stops move an active or sleeping channel to stopping. If several arrive together, the
cause is taken in this order: stream break, overrun, host. A stream break
also stops channels that are already stopping and gives them its own cause.
Overrun and stream-break stops pulse the channel's bit in ``stopped_o`` one
cycle later. A stopping channel goes idle once it has no block in flight or
in the job register, no record outstanding and no context in
``msl_sched_prop``. The loop engine acknowledges
every record of the current generation, so this always happens.

``active_o`` is high for every channel that is not idle.

Sleep and propagation
---------------------

While ``pwr_i.sleep`` is high, an active channel is held (not eligible and
never overrun) once its next block n satisfies ``n - off_block >= 0`` as a
signed 32-bit difference. A held channel with nothing in flight, nothing in
the job register, no record outstanding and no context in ``msl_sched_prop``
becomes sleeping. A channel started during the off interval follows the same
rule. A host stop or a stream break of a sleeping channel moves it to stopping
as for an active one.

While ``pwr_i.propagate`` is high, every sleeping channel that has not been
propagated is a candidate. ``msl_sched_prop_issue`` keeps the lowest
candidate in a register, leaving out the one read in the current cycle. A
read goes out when the RAM port is free, ``msl_sched_prop`` is ready and no
request is on its way to it. The context read in cycle t goes to
``msl_sched_prop`` in cycle t+1 as a ``PropWake`` request with
``blocks = wake_block - n``, and the unit takes it in that cycle, because its
ready falls only after a handshake. The unit works on one request at a time
(47 cycles per wake and 21 per rescale, :doc:`propagation`), so its answers
hold off the write-back buffer for at most one cycle in that time. An answer is written only while the channel is
still sleeping with the same generation, and it sets the next block to
``wake_block`` and ``has_epoch_q`` to the answer's ``has_epoch``. A sleeping
channel already at or after ``wake_block`` is marked propagated without a
request. When ``pwr_i.sleep`` falls, every propagated sleeping channel becomes
active.

For example, with ``off_block`` 1000 and ``wake_block`` 1900, a channel that
finished block 999 sleeps with next block 1000 and is sent with 900 blocks. A
channel whose next block was 997 when sleep rose first runs blocks 997 to 999.

The hold does not end with sleep. While ``pwr_i.sleep`` is low, an active
channel whose next block lies from ``off_block`` to ``wake_block - 1`` is held
in the same way, becomes sleeping and is propagated with the RAM port and
``msl_sched_prop`` as in WAKE, and it becomes active again in the cycle after
its answer is written. The sequencer keeps both blocks of the interval decided
last until the next one is taken, and moves them only as sleep rises. This
catches a start taken after WAKE has ended and a channel started in WAKE with
blocks before ``off_block`` that reaches ``off_block`` only after the end of
WAKE. In the example, a channel started in ON with start block 1005 sleeps at
once and is sent with 895 blocks. Before the first interval both blocks are 0,
so no channel is held.

Such a channel reads ``wake_block`` first, so its overrun is judged on the age
of ``wake_block`` instead of its own. It is overrun when the writer is 63 or
more blocks past ``wake_block``, and it then does not go to sleep first.
While sleep is high a held channel is never overrun.

A start with its first block before ``off_block`` that is taken while sleep is
high pulses ``ring_wake_o`` in the next cycle. In OFF the sequencer then wakes
the ring group for the rest of the interval, and the channel runs its blocks
before ``off_block`` out of the ring as it would have in SLEEP. The pulse is a
flop, and it keeps the clock request up for the cycle that clears it.

Rate switch
-----------

While ``rs_i.go`` is high, an active channel that has not been switched is held
once ``n - rs_i.block >= 0``. When it has nothing in flight, nothing in the job
register and no record outstanding, its context is read like a propagation
(``PropRescale``, with ``dead_advance`` set when n equals the switch block) and
in the same cycle ``msl_sched_prop_issue`` loads its ``rescale_req_t`` into the
register behind ``rescale_valid_o``. A read waits while that register holds a
request the loop engine has not taken. The channel is switched, and eligible again, once the
answer is written and the loop engine has taken the request. The winner check
also refuses a channel whose request was taken in this or the previous cycle,
so no job block is committed before the handshake is two cycles old.
``rs_done_o`` is high while ``rs_i.go`` is high and every active channel is
switched.

A sleeping channel is never rescaled, because the rate switch waits for the
sequencer to be on with no channel asleep.

Epoch-timed tracking settings
-----------------------------

The settings read carries the channel's pending CH_TRACK setting and its epoch
e beside the one in force. Once the job's context is known, a block that
holds a prompt boundary gets the pending setting when its boundary epoch m
satisfies ``(m - e) mod 2^16 < 2^15``, and every other block gets the setting
in force. m is ``epoch_count`` when ``prompt_behind`` is set and
``epoch_count + 1`` otherwise, as in the lane. The choice is made on the way
out of the job register, so the commit path is unchanged. For example, with
e = 120 a block whose boundary is epoch 119 gets the setting in force, and the
block with boundary 120 and every later one get the pending setting until the
host puts it in force.

Status outputs
--------------

.. list-table::
   :header-rows: 1

   * - output
     - high when
   * - ``asleep_o``
     - every channel is idle or sleeping and stays so in the next cycle,
       nothing is in the lane or the job register, no write-back, command or
       propagation is pending, and no command is offered
   * - ``prop_done_o``
     - no sleeping channel waits for propagation, none is in
       ``msl_sched_prop``, no active channel is held for sleep (such as one
       started during the propagation), and no command is offered or pending
   * - ``rs_done_o``
     - ``rs_i.go`` is high and every active channel is switched

``asleep_o`` and ``prop_done_o`` are registered, so they show the state of the
cycle before. The sequencer in ``msl_pwr`` uses them to leave SLEEP and WAKE
and to put the tracking memories to sleep, and in ON ``prop_done_o`` holds
back the rate switch while a channel waits to be propagated. A late rise only
delays it by a cycle. A late fall needs care. The only events that end either
state are a start and, for ``asleep_o``, a sleeping channel that becomes
active. So no command is taken while ``asleep_o`` is high, ``prop_done_o`` is
held low while a command is offered or pending, and ``asleep_o`` also
requires that no channel becomes active at the next edge. With that, the memories can only go
to sleep in a cycle in which the scheduler itself is asleep, as before. A
command offered while ``asleep_o`` is high waits one cycle.

Parameters and ports beyond the unit list
-----------------------------------------

``NumChannels`` defaults to the package's 64, and the top level never sets it.
A smaller value is used by the proof only. The pick tree is always built for
64 inputs, and the inputs above ``NumChannels`` are tied invalid, so a small
build picks with the same latency as the full one.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - use
   * - ``code_length_i`` (``chip_t``)
     - in
     - code length L for the first-block boundary test and for
       ``msl_sched_prop``. It can be tied to ``code_gen_cfg.length``.
   * - ``pwr_i`` (``pwr_sched_t``)
     - in
     - sleep, propagate, ``off_block`` and ``wake_block`` from the sequencer
   * - ``asleep_o``, ``prop_done_o``
     - out
     - to the sequencer (status outputs above)
   * - ``ring_wake_o``
     - out
     - to the sequencer, a start before ``off_block`` was taken while sleep
       was high (under Sleep and propagation)
   * - ``mem_sleep_i``
     - in
     - the tracking memories sleep. It also drives ``sleep_i`` of both context
       RAMs.
   * - ``rs_i`` (``rs_sched_t``)
     - in
     - armed, go, switch block and the scale (``rs_i.scale`` goes to
       ``msl_sched_prop``)
   * - ``rs_done_o``
     - out
     - to the rate switch
   * - ``rescale_valid_o``, ``rescale_ready_i``, ``rescale_o``
       (``rescale_req_t``)
     - out, in, out
     - rescale request to the loop engine
   * - ``set_rd_valid_o``, ``set_rd_chan_o``, ``set_rd_data_i``
       (``chan_settings_t``)
     - out, out, in
     - settings read of the host's window RAM, answered two cycles after the
       commit

Verification
------------

``dv/unit/sched/run.sh`` builds the testbench with Verilator and runs it over
fixed seeds. It uses the RTL ``msl_sched_prop``, and with ``SCHED_PROP=model``
a stand-in from the testbench that applies the testbench's own propagation and
rescale arithmetic one request at a time at a fixed latency. The testbench contains a lane model, which returns a write-back
64 to 70 cycles after taking a job and posts a record in every block that
holds a boundary, and a loop-engine model, which acknowledges records in order
after a random delay. Its own reference state of every channel is used to
check the following.

.. list-table::
   :header-rows: 1

   * - check
     - rule
   * - earliest deadline
     - no channel that was eligible for the whole slot has an older next
       block than the job (equal blocks go to the lower channel)
   * - job contents
     - generation, block, context (the start values on the first block, then
       the last write-back), host and code settings and the rate entry
   * - record rule
     - no job for a block with a boundary while a record is outstanding
   * - starvation
     - no channel stays eligible for more than 8,000 cycles
   * - overrun
     - every strobe matches an age of 63 or more, and every such age ends in
       a strobe within 120 cycles
   * - swap
     - with a single channel behind, the lane waits at most 2 cycles for a job
   * - restart
     - a channel stopped with a record pending restarts with a new generation,
       and write-backs, records and acknowledgements of the old one are ignored
   * - stream break
     - every non-idle channel is strobed, sleeping ones included, and starts
       are refused while the level is set
   * - sleep
     - no job at or after ``off_block`` once sleep has been high for 3 cycles,
       every channel sleeps when its rule says so, ``asleep_o`` is never high
       while a channel is active or in the lane, and no command is taken while
       the memories sleep or wake
   * - propagation
     - each request has the channel's generation, its full context, the right
       mode and ``blocks``, and comes only for a sleeping channel that is not
       yet propagated. The first job after the wake is for ``wake_block`` and
       carries the context that the testbench computes from the power
       specification. ``prop_done_o`` never rises early. Stops during the off
       interval and during propagation, and starts during sleep, the off
       interval and the propagation are included. After every wake a channel
       is started inside the interval just ended, and it must be held, sleep
       and be propagated in ON, with no job inside the interval.
   * - ring wake
     - one ``ring_wake_o`` pulse for every start taken while sleep is high
       with its first block before ``off_block``, and no other
   * - rescale
     - a request comes only for a quiet, held, unswitched channel, with
       ``dead_advance`` exactly when its next block is the switch block. No
       job at or after the switch block before the channel is switched, and
       none within 3 cycles of its loop-engine handshake. Contexts after the
       switch match the testbench's rescale. Records held open across the
       switch block are included, and a start while armed is refused.
   * - AT_EPOCH
     - ``cfg_host`` is the pending setting exactly for a block with a
       boundary at or after the pending epoch
   * - settings
     - ``cfg_host``, the pending setting and ``code_cfg`` of every job are the
       settings as they were at some point between the lane's previous take
       and the job. The testbench's host answers the settings read from its
       own arrays, which it changes at random.

The concurrent assertions in ``msl_sched`` and its submodules run in this
testbench at 64 channels, including the ones listed below for the proof.

Proof
~~~~~

``formal/sched`` proves the pick rules by k-induction at depth 8 (about 20
seconds) with the scheduler built at 4 channels. Host commands, stops, records,
acknowledgements, stream breaks, the lane's ready signal, the sequencer and
rate-switch inputs, the memory sleep, the loop engine's rescale ready and the
answer of the settings read are free in every cycle. The harness assumes that
every channel number is in range, that the write block advances by at most one
per cycle and that reset is asserted only in the first cycle. It also assumes
that the blocks in ``pwr_i`` and ``rs_i`` are stable while they are in use,
that propagate is high only during sleep, that go is high only while armed and
falls only after ``rs_done_o`` or with a stream break, and that the memories go to
sleep only while ``asleep_o`` is high. ``msl_sched_prop`` is replaced by a
stand-in that takes one request at a time and answers it two cycles later
with a free ``has_epoch``. Its lane model can hold blocks of several channels for any
time, and a write-back comes only for a block the lane holds, with that
block's generation.

.. list-table::
   :header-rows: 1

   * - assertion
     - property
   * - ``PickOnlyActive``, ``PickStaysActive``
     - a channel is committed only while it is active, and it is not stopped
       in the same cycle, so an idle, stopping or sleeping channel is never
       picked
   * - ``ReadOnlyActive``, ``WaitOnlyActive``
     - the context RAM is read, and a waiting job takes its context from the
       write-back, only for such a channel
   * - ``NoDoubleCommit``, ``OneJobPerChannel``
     - a channel in the job register is never committed again, and the lane
       never takes a job of a channel whose block it holds
   * - ``PickWasSeen``
     - the winner was eligible when the tree sampled it, with the age the tree
       reports, and its next block has not moved since
   * - ``PickOldest``
     - every other channel that was eligible in each of the last five cycles
       still has the next block the tree saw, and that block was younger than
       the winner's, or as old with a higher channel number
   * - ``NeverPickSleeping``, ``NeverPickHeld``, ``RescaleAged``
     - a sleeping channel is never committed, nor a channel held for sleep or
       a rescale, nor one whose loop-engine rescale is less than two cycles old
   * - ``PropReadOnlyParked``
     - a propagation read is only for a sleeping channel while propagate is
       high or sleep is low, or for a quiet active channel held for a rescale
   * - ``JobOwner``, ``JobCurrent``, ``JobWaitsForLane``, ``SettleBound``,
       ``SleepingNotInLane``, ``InFlightNotIdle``
     - the job register belongs to one channel of the current generation,
       holds the block before its next block and waits exactly when that
       channel is in the lane. The hold-off count stays within 8, a sleeping
       channel has no block in the lane or the job register, and no idle
       channel has a block in the lane.

Each of these is written once as an immediate assertion under ``FORMAL`` for
SymbiYosys and once as a concurrent assertion for simulation. The history that
``PickWasSeen`` and ``PickOldest`` compare against (eligibility, age and next
block over the four cycles of tree latency) is kept in ``msl_sched`` in both
builds and is left out of synthesis. The harness adds its own lane view: the
lane never receives a second block of a channel, and its blocks match
``in_flight_q`` and the channel's generation. The same lane view runs in every
top-level test as a checker bound into ``msl_top`` (see :doc:`../test_plan`,
Proofs), together with the harness's rules on the sequencer and rate-switch
inputs. A cover task
reaches a commit that passes over two lower channels with younger blocks, a
commit of the channel in the lane, a wait that ends in a job and one that ends
in a drop, a context taken from the write-back buffer, a propagation written
back, a rescale written back after its loop-engine handshake, and a second
propagation written back after a first one.

The proof found the restart case described under the pick. Without that
check ``PickWasSeen`` fails, and with ties sent to the higher channel in the
tree ``PickOldest`` can no longer be proved.

Not proved
~~~~~~~~~~

Nothing is proved at 64 channels. The larger tree is the same three levels of
4:1 comparisons with more groups, and its ordering is checked in simulation
(``PickIsOldest`` in ``msl_sched_pick``). A channel that becomes eligible
during the four cycles of tree latency is outside the ordering claim, because
the tree has not seen it yet. The job's context, configuration and rate entry,
the record rule, overrun timing and starvation are checked in simulation only,
and so are the request fields and results of propagation and rescale, the
status outputs and the AT_EPOCH choice.

