Scheduler
=========

``msl_sched`` decides which channel the lane works on next and owns the
channel contexts. Control state is kept in flops for all 64 channels, so every
eligibility check is a parallel one. The 512-bit contexts are held in two
``msl_ram_1p`` instances of 64 x 256 (``fakeram7_64x256``), and the scheduler
is their only writer: Init commands and lane write-backs go in, and jobs come
out.

Per-channel state
-----------------

.. list-table::
   :header-rows: 1

   * - flop
     - meaning
   * - ``state_q``
     - idle, active or stopping (``chan_state_e``)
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

Write-backs, records and acknowledgements are dropped unless their generation
matches ``gen_q``. A write-back must also find the channel in flight.

Eligibility and the pick
------------------------

Each cycle we compute the age ``write_block - next_block`` of every channel
and register, per channel, whether it is eligible. A channel is eligible when
it is active, its age is 1 to 62, it is not in the job register, and its next
block either holds no prompt boundary or has no record outstanding. With one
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
     - A live winner is committed. ``cfg_host``, ``code_cfg`` and the rate
       table entry (``rate_rd_chan_o`` is the winner) are captured in this
       cycle.
   * - read
     - The context RAM returns the context, one cycle after the read.
   * - wait
     - The winner is the channel in the lane. We wait for its write-back,
       apply the record rule with ``wb.next_has_epoch`` and take the context
       straight from ``wb_i``. If the rule fails, or the channel was stopped,
       the job is dropped and its block is handed back.
   * - full
     - ``job_valid_o`` is high until the lane takes the job.

After the lane takes a job, or a wait ends in a drop, we hold off the next
commit for 8 cycles. This is longer than the tree latency, so every state
change made by the previous job has reached the winner before the next slot
is decided. The lane needs 64 cycles for a block, so the hold-off costs
nothing.

A normal pick is therefore in the job register 2 cycles after the commit,
long before the lane finishes its current block. When the same channel goes
again, the job is shown one cycle after the write-back. This is the whole
context swap seen from the scheduler, well inside the 8-cycle budget.

Context RAM and forwarding
--------------------------

The RAM has one port. A commit read has priority, then the write-back buffer,
then an Init. Write-backs are held in a one-entry buffer until the port is
free, and a read of the channel in that buffer takes its context from the
buffer instead. Init commands are registered first and applied when the port
is free, so the state change and the RAM write happen in the same cycle, and
``cmd_ready_o`` is low while one is pending.

In simulation a shadow copy of the RAM contents is kept, and every job shown
to the lane must carry exactly the shadow context of its channel. This covers
both the RAM path and the two forwarding paths.

Starting and stopping
---------------------

An Init is refused (``refused_o`` strobe, ``CH_STATUS.REFUSED`` set) when its
``refuse`` bit is set, the channel is not idle, or a stream break is present
(``stream_break_i`` or ``break_i``). Otherwise the generation advances, the
channel goes active at ``start_block`` and the context from
``msl_pkg::context_init`` is written. The first block holds a prompt boundary
when ``code_phase + 1024 * code_inc >= L`` in units of 2^-32 chip, with L from
``code_length_i``. A start block that is already overrun is caught by the
normal overrun check before the channel can be picked.

Stops move an active channel to stopping. If several arrive together, the
cause is taken in this order: stream break, overrun, host. A stream break
also stops channels that are already stopping and gives them its own cause.
Overrun and stream-break stops pulse the channel's bit in ``stopped_o`` one
cycle later. A stopping channel goes idle once it has no block in flight or
in the job register and no record outstanding. The loop engine acknowledges
every record of the current generation, so this always happens.

``active_o`` is high for every channel that is not idle.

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
     - code length L for the first-block boundary test. It can be tied to
       ``code_gen_cfg.length``.

Verification
------------

``dv/unit/sched/run.sh`` builds the testbench with Verilator and runs it over
fixed seeds. The testbench contains a lane model, which returns a write-back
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
     - every non-idle channel is strobed, and starts are refused while the
       level is set

The concurrent assertions in ``msl_sched`` run in this testbench at 64
channels, including the ones listed below for the proof.

Proof
~~~~~

``formal/sched`` proves the pick rules by k-induction at depth 8 (about a
minute) with the scheduler built at 4 channels. Host commands, stops, records,
acknowledgements, stream breaks and the lane's ready signal are free in every
cycle. The harness assumes that every channel number is in range, that the
write block advances by at most one per cycle and that reset is asserted only
in the first cycle. Its lane model can hold blocks of several channels for any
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
   * - ``JobOwner``, ``JobCurrent``, ``JobWaitsForLane``, ``SettleBound``,
       ``NeverSleeping``, ``InFlightNotIdle``
     - the job register belongs to one channel of the current generation,
       holds the block before its next block and waits exactly when that
       channel is in the lane. The hold-off count stays within 8, no channel
       is ever sleeping, and no idle channel has a block in the lane.

Each of these is written once as an immediate assertion under ``FORMAL`` for
SymbiYosys and once as a concurrent assertion for simulation. The history that
``PickWasSeen`` and ``PickOldest`` compare against (eligibility, age and next
block over the four cycles of tree latency) is kept in ``msl_sched`` in both
builds and is left out of synthesis. The harness adds its own lane view, which
only the proof checks: the lane never receives a second block of a channel,
and its blocks match ``in_flight_q`` and the channel's generation. A cover task
reaches a commit that passes over two lower channels with younger blocks, a
commit of the channel in the lane, a wait that ends in a job and one that ends
in a drop, and a context taken from the write-back buffer (steps 11 to 19).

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
the record rule, overrun timing and starvation are checked in simulation only.

