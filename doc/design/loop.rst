Loop engine and measurements
============================

The loop engine (``msl_loop_engine``) takes every epoch record that the lane
posts, acknowledges it to the scheduler and sends it on to the host with the
channel's rate-table entry. It also owns the rate table and turns host starts
into Init commands. The measurement unit (``msl_meas``) runs the latch sequence
and joins the NCO state that the lane stores at each latch with the record that
carries the latch marker. No port was added to either unit.

Records through the loop engine
-------------------------------

A record enters a one-cycle intake register and is then written into its
channel's mailbox, a 64 x 256 ``msl_ram_1p`` (one ``fakeram7_64x256``). The
record is dropped at the intake if its generation is not the one in
``status_i``. A written record sets the channel's pending flag. The lane has at
most one record per channel outstanding, so the write never has to wait and an
assertion checks that the channel is neither pending nor busy.

``msl_loop_arbiter`` grants pending channels round robin. It alternates a
snapshot cycle, which registers the requests, the requests above the last
grant and one any-bit per group of eight channels, with a pick cycle that
finds the first group and then the first channel in it. We grant at most every
other cycle, which keeps both halves of the find-first short and means a
snapshot never holds a channel that was granted a cycle earlier.

A grant sets the channel's busy flag and clears pending. The record then moves
through these stages:

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - read
     - mailbox read request; waits one cycle when the intake write takes the
       RAM port
   * - data
     - mailbox data, armed update, open-loop flag and table entry of the
       channel are registered
   * - loop
     - open-loop decision, rate-table write, busy cleared
   * - out
     - ``ack_valid_o`` and ``out_valid_o`` from flops in the same cycle

The discriminators and loop filters will go between the data and loop stages.
Nothing downstream can stall the pipeline, and a channel has at most one record
in it, so records leave in order per channel. The table is written at the edge
before the acknowledgement goes out, so the scheduler never starts a block with
the old entry.

A pending channel is granted within 4N + 4 cycles for N channels. The argument
is that at most N - 1 other grants of two cycles come first, and each of them
can lose at most two cycles to mailbox writes. The proof covers N = 4 (20
cycles). The 64-channel testbench sees at most about 136 cycles from the record
strobe to the acknowledgement, against its limit of 266.

Rate table and open loop
------------------------

The rate table is 64 entries of 64 bits in flops. It is not an
``msl_ram_1r1w`` because the scheduler reads an entry combinationally in the
cycle in which it builds a job, and that wrapper has a registered read.

An open-loop update (``ol_valid_i``) is armed in flops per channel, and a newer
update replaces an armed one. When a record of epoch n of an open-loop channel
reaches the loop stage with an update armed for epoch E, the update is applied
if ``n - (E - 2)`` taken modulo 2^16 is below 2^15. For example, an update for
E = 0x0001 lands with the record of epoch 0xFFFF. An update that arrives while a
record of its channel is in flight is not lost. It simply waits for the
channel's next record. A start of an idle channel clears an update left armed
from the channel's last run. Closed-loop channels keep their updates armed and
get the table entry unchanged.

Starts
------

A start is taken when no record of the channel is pending or in flight. Both
increments go through ``msl_loop_rate_mul``, a six-stage 32 x 32 multiplier
that computes ``(freq * FE_RATE_K + 2^27) >> 28``. Each 16 x 16 partial product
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

``enable_set_i`` loads the latch with ``MEAS_FIRST`` and sequence 0, and
``latch_valid_o`` stays high while ``MEAS_CTRL.ENABLE`` is set. The latch is
kept as 64 integer and 16 fraction bits. After every load or advance we build
the next latch and the advance threshold (latch plus 67,584) one 32-bit slice
per cycle, and the compare of the sample index against the threshold is split
into registered 32-bit halves. The latch therefore advances two cycles after
the sample index reaches the threshold.

Slots and records
-----------------

Slot writes of the current generation are registered and written into a
64 x 256 ``msl_ram_1p``. Per channel we keep a valid flag, a live flag and the
generation in flops. A valid slot is discarded when its channel becomes idle or
changes generation, because its marked record can no longer come.

An output record of the loop engine with ``latch_marker`` set claims the slot of
its channel when the slot is valid and of the same generation. The claim goes
into a two-entry queue, because a slot write has the RAM port first. The record
is assembled from the slot, the marked record and the latch sample of the
slot's sequence (the current or the previous latch), and is encoded as in the
measurement record of the interface document. The marked record arrives as
``data_out_t`` from data extraction, and its data-extraction fields fill beats
6 and 7.

A latch completes once it has advanced and every slot that was live at the
advance has been joined or discarded. The record count counts every record
of that sequence, including the ones joined before the advance. ``done_o``
is a strobe, and ``done_seq_o`` and ``done_count_o`` hold until the next
completion.

The unit relies on three rules of the lane and scheduler, all checked by
assertions:

- A channel has at most one live slot, and its next slot is written at least a
  few cycles after the marked record of the previous one.
- Every slot of a latch is resolved before the next latch advances, which the
  minimum period of 131,072 samples provides.
- Marked records arrive at most every other cycle, as the loop engine sends
  them.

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
   * - grant within 4N + 4 cycles, one record per channel in flight, busy flags
       match the pipeline
     - ``formal/loop`` (k-induction at N = 4)

Both testbenches draw their stimulus from a seeded C++ generator and print
``N passed, N failed``.
