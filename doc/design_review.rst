Design review
=============

The plan was worked through with concrete cases that collide on shared state,
fill queues, or reset in mid-operation. Each row below is a fault that such a
case showed, the change made, and the test or run that covers it. A row whose
test does not exist or does not pass yet says so, and the same item stands in
the known-issues list of the README.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - id
     - failing case
     - sev.
     - fix
     - covered by
   * - R1
     - A channel stopped while its block is in the lane and restarted on a new
       PRN. The old write-back overwrites the new context and the old mailbox
       record seeds the new loop state.
     - high
     - Stopping state. A channel becomes idle only after its write-back and
       mailbox acknowledgement, and a start of a channel that is not idle is
       refused. A 2-bit generation tags contexts, records, acknowledgements and
       slots, and stale ones are dropped.
     - ``dv/unit/sched`` (stop and restart with a record pending);
       top-level ``stop_restart``
   * - R2
     - Latch sample 19 cycles after record n is posted. The one-slot mailbox is
       full, so the marker is lost or displaces record n.
     - high
     - The lane writes the latched NCO state into a per-channel slot in the
       measurement unit, and the marker rides as a bit in an epoch record.
     - top-level ``latch``
   * - R3
     - Sample-rate switch while record n is pending. The rescale races the
       record and can scale a rate twice.
     - high
     - Switched bit per channel, and a rescale only when the next block is the
       switch block and the mailbox is empty.
     - top-level ``rs_switch`` (12 channels, three switches, epochs in blocks
       B-1 and B, every record bit-exact); ``dv/unit/sched`` (rescale held with
       a record outstanding, counted on every seed)
   * - R4
     - Latch sample in duty-cycle off time. No lane passes it, so the
       measurement is missing or the unit waits for ever.
     - high
     - Off intervals end so that every latch falls at least one code period
       into on time.
     - top-level ``duty_latch`` (latches at the start, middle and end of the
       guarded window); ``dv/unit/pwr``
   * - R5
     - Prompt epoch in a block's last word. The loop engine overwrites the rate
       entry before the next block applies it, so results depend on scheduling.
     - medium
     - The rate-table entry is copied into the context at the start of the
       block that holds the prompt boundary and carried across the block
       boundary. The rate table is read nowhere else.
     - ``dv/unit/lane`` (prompt boundary in word 63); top-level
       ``epoch_offsets``
   * - R6
     - ``fe_rst_ni`` alone mid-traffic makes the write pointer jump, and a
       short core reset reads stale words as new samples.
     - high
     - Each FIFO side is cleared by its own reset or through a clear handshake,
       and both restart together. The stream break is the core's sticky copy.
     - ``dv/unit/fifo``; ``formal/fifo``; top-level ``resets``
   * - R7
     - A stop or command races a record already granted in the loop engine, so
       an update is lost or a stale record is acknowledged for a new channel.
     - high
     - Busy bit per channel from grant to write-back, commands wait behind the
       channel's pending record, and generation tags.
     - ``formal/loop`` (no two grants of one channel in flight);
       ``dv/unit/loop`` (commands the cycle after a record posts)
   * - R8
     - The sample-rate switch had no hardware boundary and the clock mux's dead
       time was never counted.
     - high
     - ``fe_rate_switch_o`` strobe at the boundary, the dead interval timed and
       propagated, the latch distance rescaled.
     - top-level ``rs_switch`` (dead intervals of 0, 0.3 and 5 µs, records and
       latch bit-exact, ``RS_CYCLES`` and ``RS_DEAD`` against the testbench's
       gap, PLL lock held through every switch against the true carrier);
       ``dv/unit/rs``
   * - R9
     - Wake inside a block reads old words, and channels are flagged as overrun
       at every wake.
     - high
     - On and off time in whole blocks, propagation to the first block written
       after wake, and a channel sleeps until its own propagation is written
       back.
     - top-level ``duty_12ch`` (12 channels over several off intervals, every
       record bit-exact, no overrun); ``dv/unit/sched``; ``dv/unit/prop``
   * - R10
     - Spacing changed at an early or late epoch makes a tap cross its boundary
       backwards. The lowest rate for each spacing was unstated.
     - medium
     - Configuration applies at the prompt boundary sample only. The legal
       spacing per rate is tabulated, and an illegal setting is refused with
       status.
     - ``dv/unit/lane``; top-level ``spacing``, ``spacing_refused`` and
       ``track_cfg``
   * - R11
     - One 1 ms dwell at 40 dB-Hz finds the right cell a third of the time, so
       95% is out of reach.
     - high
     - The 40-trial run uses 1 ms coherent and 20 non-coherent dwells.
     - ``make uc2`` outside CI (40 trials on ``dv/unit/acq_trials``, misses
       printed); two trials over 8 bins in ``make test``
   * - R12
     - Non-coherent sums overflow the per-phase table field, and the hypothesis
       stores had no macro.
     - medium
     - Two 39-bit macros side by side, two hypothesis-store macros.
     - top-level ``acq_full_scale`` (20 x 1 and 1 x 20 ms at full scale
       against the model)
   * - R13
     - The duty-cycle power target fails if wake reuses the start-up FLL delay,
       and a 1 s VCD is too long for the flow.
     - medium
     - Separate short FLL re-entry time, and power from short weighted
       activity windows.
     - ``dv/unit/loop`` (wake after an epoch gap, handoff after the wake
       time); ``make power`` (OpenSTA on the synthesis netlists with SAIF
       windows of a gate-level ``uc4_power`` run, off, wake and on weighted
       by their lengths, :doc:`power`). It was run on the netlists of
       revision 9ccc121 with data extraction, measurement, scheduler, loop
       engine and acquisition engine left as RTL, so it gives no figure for
       the whole design
   * - R14
     - A front end whose clock stops freezes the sample count and the
       sequencer never wakes.
     - medium
     - ``fe_clk_i`` must run while ``fe_enable_o`` is low, and a stalled sample
       count while enabled is a stream break.
     - top-level ``resets`` (stopped ``fe_clk_i`` with ``FE_STALL_LIMIT``)
   * - R15
     - The mailboxes exceed the flop limit.
     - low
     - Mailboxes in one 64 x 256 macro.
     - ``make elab`` elaborates the loop engine with the ASAP7 macros and
       fails unless its mailbox instance holds exactly one
       ``fakeram7_64x256`` and no memory of its own (``scripts/macros.tcl``,
       macro list in ``build/elab/macros.log``)
   * - R16
     - Capture behind a 64-channel lane burst overruns the acquisition budget.
     - low
     - Capture outranks the lane on the ring port, and the budget counts every
       term.
     - ring arbitration in ``dv/unit/ring``; top-level ``acq_cold_64ch``
       (cycle count with 64 channels tracking at 32 MHz)
   * - R17
     - With the tracking path clocked on about 1.5 % of cycles, every flop on
       the free-running core clock costs as much clock power as about 70 flops
       of the lane, so the power controller, the host and the front-end port
       keep duty-cycled tracking far above the use-case-4 target.
     - high
     - Only the reset and clock-crossing synchronizers and short prescalers
       for the stream monitor's stall count and the two core-cycle counters
       stay on the free-running clock, at most 100 flops in the whole design. Every other part runs behind a
       clock gate that its own request opens.
     - ``make synth`` counts the flops on the free-running clock in the
       netlist of the linked top. It gave 52 on revision d479bd7, and 49
       remain by the RTL since the code-memory arbiter's owner moved behind a
       gate. It has not been run on the current revision. ``make power``
       splits the off window by unit and clock domain (:doc:`power`), for the
       units simulated as gates only
   * - R18
     - A gated AXI4-Lite slave left with ``AWREADY`` and ``WREADY`` at 1
       completes a handshake on the edge that opens its gate, so the write is
       lost and ``BVALID`` never comes. With ``BREADY`` left at 1 between
       bursts, write responses are taken but never counted.
     - medium
     - Every ready or accept is qualified by its own gate enable, and the DMA
       writer stays open while a burst is outstanding.
     - one assertion per gated interface (for example
       ``HandshakeOnOpenEdge`` in ``msl_host_front``); top-level ``gates_regs`` and
       ``gates_events``
   * - R19
     - The stall watchdog and the dead-interval timer stop when the front-end
       core side closes with an empty FIFO, so a stopped ``fe_clk_i`` hangs
       every channel and a rate switch propagates across a dead interval of
       zero.
     - high
     - The stall count runs from a free-running 8-bit prescaler, exact to the
       cycle, and the rest of the stream monitor has its own gate. The rate
       switch has its own gate, open from the ARM write until the dead
       interval is known, so rescales wait for the converted interval.
     - top-level ``gates_stall`` (``fe_clk_i`` stopped with every gate
       closed) and ``gates_rs`` (rate switches with 0.3 and 5 µs dead
       intervals, every gate closed before the 0.3 µs one, and every gate but
       the measurement unit's, which its latch keeps open, before the 5 µs
       one); ``dv/unit/ring`` (exact stall count with the monitor and the
       port's core side gated); ``dv/unit/rs`` (M and D with the rate switch
       gated)
   * - R20
     - A lone channel picked twice in a row takes its context forwarded from
       the block before and loads no settings, so a change of its spacing or
       integration length never applies.
     - medium
     - Settings are read from the window RAM at every pick, forwarded context
       or not, and a window write is ordered against those reads as given
       under "Where requests meet" in :doc:`interface`.
     - ``dv/unit/sched`` (settings of every job), ``dv/unit/host`` (settings
       read after writes, against random scheduler reads in about one cycle
       of three).
       Top-level ``win_lone`` (one active channel whose spacing and
       integration length change with and without ``AT_EPOCH``) and
       ``win_race`` (window writes stepped across the picks of a block)
   * - R21
     - A rule that a grant comes at least once in 8 cycles while a channel is
       pending fails for a lone channel whose command waits behind its own
       record in flight.
     - low
     - The grant bound applies to a channel that is pending and not busy.
     - ``formal/loop``: the bound of 8N cycles is proved on the arbiter
       alone at 8 and 64 channels and with the whole engine at 4 and 8
       channels in ``make formal``, and with the engine at 16 channels in
       ``make formal-long``.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - id
     - failing case
     - sev.
     - fix
     - covered by
   * - S1
     - Epochs skipped by a propagation are not counted, so bit timing and loop
       windows resume a few milliseconds off the true bit edge, and partial
       sums from before a gap are combined with samples after it.
     - high
     - Propagation and rescale return the number of skipped epochs with the
       advance. The lane discards partial sums and pending dumps and advances
       its epoch counter, and the loop engine and data extraction take bit
       position from the epoch number in each record.
     - ``dv/unit/loop`` (loop windows and C/N0 cells after gaps of up to 60
       epochs); ``dv/unit/prop``; top-level ``duty_12ch`` (propagated
       channels bit-exact with the model after every wake)
   * - S2
     - A rate switch taken in duty-cycle off time is never applied to sleeping
       channels.
     - high
     - An armed switch is held until every channel has woken and been
       propagated, and the next off interval waits until every active channel
       has been rescaled.
     - top-level ``rs_off`` (B taken after the wake, the strobe after sample
       1,024 B - 1, ``RS_CYCLES`` and ``RS_DEAD`` against the testbench's
       clock, the next off interval after the completion); top-level
       ``rs_off_records`` (the same case with every epoch record after the
       wake, after B and after the next off interval against the model)
   * - S3
     - A rescale converts the rate table and the increments in use but not the
       copy carried in the context, so old-rate increments return at block B.
     - high
     - The rescale also converts the carried rates whenever a copy is waiting.
     - top-level ``rs_carried`` (prompt epochs spanning B, records bit-exact);
       ``dv/unit/prop``
   * - S4
     - Front-end and core block boundaries disagree unless both resets end
       together, so a switch block mixes two rates.
     - high
     - Packing restarts when the FIFO leaves its clear, and the core rounds the
       sample index up to a block boundary before the first new word, so
       block boundaries agree after any reset.
     - top-level ``resets`` (staggered releases, channels bit-exact after
       restart)
   * - S5
     - A latch between the prompt and the late crossing of an epoch marks a
       record whose fields belong to the epoch before the latch.
     - medium
     - The marker is held in the context until the first prompt boundary
       strictly after the latch and set only in that epoch's record.
     - top-level ``latch`` (latch between prompt and late crossings)
   * - S6
     - A front-end reset clears core-side FIFO state asynchronously, so the
       time base and ring pointer can take a partial update.
     - high
     - The other domain's reset never reaches a side asynchronously. Each side
       clears synchronously through a four-phase handshake, and both leave the
       clear only after each has acknowledged it.
     - ``dv/unit/fifo`` (random resets of either side); ``formal/fifo``

Found during design
-------------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - id
     - failing case
     - sev.
     - fix
     - covered by
   * - D1
     - A channel started on a block written before the last FIFO clear reads
       words of the old stream across the sample-index gap.
     - medium
     - The ring reports the first block of the current stream, and the
       scheduler treats any older block as overrun.
     - top-level ``stream_gap``
   * - D2
     - A read-side reset in the middle of a FIFO clear handshake takes an
       acknowledge still in flight for the answer to its new request, and the
       write side's short clear is missed (found by the FIFO proof).
     - high
     - Requests and acknowledges carry 2-bit Gray numbers, a new request is
       two steps past the acknowledge it was made from, and the write side
       publishes a serve count and an open flag.
     - ``formal/fifo``; ``dv/unit/fifo``
   * - D3
     - The latch compare included the block number's upper bits, so no latch
       would hit after 2^42 samples (about 38 hours at 32 MHz).
     - medium
     - The lane compares the low 32 bits of the block number, which cannot
       alias within the ring's reach.
     - not covered by a test (needs a 38-hour sample index)
   * - D4
     - The loop state is read at grant and written back at the end of the
       pipeline. On one single-port RAM a write-back of one channel meets the
       read of another, so either grants wait and the grant bound no longer
       holds, or a write-back is lost.
     - high
     - Each of the two state macros holds a full copy, a flop per channel
       names the current one, and the write-back goes to the macro that the
       read does not use.
     - ``formal/loop`` (no read and write on one macro in a cycle);
       ``dv/unit/loop``
   * - D5
     - Epoch numbers wrap at 65,536, which is not a multiple of 20, so a bit
       position taken as the epoch number modulo 20 slips by 16 epochs at
       every wrap.
     - medium
     - The grid position is carried from record to record, and a bit-sync
       report is placed by its own epoch number.
     - ``dv/unit/loop`` (epoch wraps with bit sync in force, counted but not
       required, reached on all four seeds)
   * - D6
     - A channel stopped, idled and started again within four cycles is still
       in the pick tree with the age of its old block, and wins over older
       channels (found by the scheduler proof).
     - low
     - The scheduler skips a winner started in the last four cycles.
     - ``formal/sched``
   * - D7
     - Data extraction adds nine cycles after the loop engine, so a channel can
       go idle while its marked record is still inside it. The measurement
       unit then discards the latch slot before the record arrives, and the
       measurement record is lost.
     - medium
     - Data extraction reports the channels with a record in flight, and the
       measurement unit keeps a slot while its channel's bit is set.
     - ``dv/unit/loop`` (``tb_msl_meas``, a stop while the marked record is in
       data extraction)
   * - D8
     - Random data holds the preamble about twice per subframe. With one
       frame-sync candidate at a time, a false candidate with a plausible TOW
       blocks the search for 300 bits, so frame sync comes several subframes
       late.
     - medium
     - A candidate also fails when the parity of its TLM or HOW word does not
       hold.
     - ``dv/unit/data`` (false preambles rejected); ``nav_false_preamble`` in
       ``make test-long``, which passed on revision 1561565 and has not been
       run since

Power and rate-switch review
----------------------------

The plan for power control, duty cycling, propagation, the rate switch and
epoch-timed ``CH_TRACK`` (:doc:`power`) was worked through in the same way.
Rows whose fix is a rule for software name the rule's place in :doc:`power` or
:doc:`interface`. The hardware does not check those rules, and no test breaks
them on purpose.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - id
     - failing case
     - sev.
     - fix
     - covered by
   * - P1
     - The last channel falls asleep while its last record is still in data
       extraction, and OFF puts the data-extraction state to sleep under the
       record's write.
     - high
     - OFF is entered only when the lane, loop engine, data extraction,
       measurement and DMA writer are idle as well.
     - top-level ``duty_12ch`` (records of the last blocks before ``Boff``
       written while the sequencer is in SLEEP, every write response before
       ``PWR_STATUS`` reads OFF, no write from then until ``Bon``); the RAM
       wrappers' sleep assertions in every duty-cycle test. Whether a record
       is inside data extraction itself at that moment cannot be seen at the
       ports
   * - P2
     - An off interval of 2^15 code periods or more makes the 16-bit epoch
       distance alias, so frame sync and bit position survive a gap they
       should not.
     - high
     - Rule for software: an off interval stays below 2^15 code periods.
     - not covered
   * - P3
     - A switch to a lower rate leaves a spacing in force that is illegal at
       the new rate, because only changes of spacing are checked.
     - high
     - Rule for software: every active channel's spacing is legal at the new
       rate before ``ARM``.
     - not covered
   * - P4
     - SLEEP lasts past ``Bon`` (a channel started late), and the front end is
       enabled only at WAKE, so block W is sampled before it settles.
     - medium
     - ``fe_enable_o`` rises when the writer reaches ``Bon`` in SLEEP or OFF.
     - ``dv/unit/pwr``
   * - P5
     - A channel whose next block lies at or after W would be moved backwards.
     - medium
     - Such a channel wakes unchanged, now stated in the specification.
     - ``dv/unit/sched`` (start after the wake block)
   * - P6
     - A search started outside ON captures samples of the switched-off front
       end without an error.
     - medium
     - Rule for software: searches start in ON only.
     - not covered
   * - P7
     - An armed open-loop update applied after the rescale runs at the old
       rate's units.
     - medium
     - Rule for software: open-loop increments are in the units of the rate in
       force at ``CH_OL_EPOCH``.
     - not covered
   * - P8
     - A long dead interval or a short code moves the code phase past a whole
       code period in the rescale.
     - medium
     - Rule for software: dead interval below 10 µs and half a code period,
       ``FE_STALL_LIMIT`` above it. The propagation unit asserts the bound.
     - ``dv/unit/prop`` (assertion on the advance)
   * - P9
     - A latch just before B advances after the switch and may take the new
       period instead of the old one before its conversion.
     - medium
     - None needed in the specification, which converts the old latch plus the
       old period, and the measurement unit does so. A latch that converts to a
       sample before B is taken as ``1,024 x B``.
     - top-level ``rs_latch`` (a latch in the last word of B - 1, after
       ``ARM``, advancing in block B - 1 and in B + 1, and a switch down, every
       measurement record against the model and the conversion rule);
       ``dv/unit/loop`` (``tb_msl_meas_switch``); top-level
       ``rs_latch_floor`` (a latch two samples into B that converts to a
       sample before it)
   * - P10
     - A second ``AT_EPOCH`` write before the first is acknowledged drops a
       setting that boundaries already use.
     - medium
     - Rule for software: the next setting is written after ``CH_EPOCH`` has
       reached the pending epoch.
     - not covered
   * - P11
     - A reset after the strobe cancels the switch, and software cannot tell
       whether the front end switched.
     - medium
     - ``RS_CTRL.STROBED`` shows a strobe that was issued for a switch that
       did not complete, and a cancel keeps it. A core reset clears it, so
       after a core reset software takes the rate from the clock source.
     - ``dv/unit/rs`` (cancels before and after the last-old event, the
       event's return through ``RsEventLast``); top-level ``rs_resets``
       (front-end reset in the dead interval)
   * - P12
     - The guard's reset value is 512 samples short of two code periods plus
       2,048 samples at 32 MHz.
     - low
     - Reset value 67,584.
     - ``pwr_regs`` (reset values)
   * - P13
     - A one-block gap may skip no prompt boundary, so the gap does not show
       in the epoch number.
     - low
     - Rule for software: an off interval with its settling time spans at
       least two code periods.
     - not covered
