Host port and DMA writer
========================

``msl_host`` is the AXI4-Lite slave that holds every register of the
interface specification, and ``msl_dma_writer`` is the AXI4 write master that
places records in the epoch and measurement rings. Both run on the core clock.

Register port
-------------

We handle one AXI4-Lite request at a time. A request is captured in one cycle,
decoded into flops in the next, and then applied or read. Address bits 1:0 are
captured as zero, so every register and unit sees a word address. When a write and a
read wait together the port alternates between them, and the first such
contest after reset goes to the write. The readies come from flops, so no
handshake can happen in reset or in the first cycle after it.

The request sequencer, the decode flops and the two read stages of the channel
windows run on the front's own gate (``u_front_clock_gate``). It opens in the
cycle in which ``AWVALID``, ``WVALID``, ``ARVALID`` or an acquisition hand-off
arrives, stays open while the sequencer is out of idle, which lasts until the
response has been taken or while a unit owes a late answer, and opens for the
one edge that ends each strobe the front drives (stop, open-loop update, unit
request, hand-off done). The AXI
readies (``AWREADY``, ``WREADY``, ``ARREADY``) are their flops ANDed with
``front_busy``, the registered part of the request (the sequencer out of
idle), so each ready implies an open gate and no path runs from a valid pin to
a ready pin. The hand-off ready is ANDed with the gate's enable itself. The
readies are only ever set while the gate is open anyway, but the AND makes it
impossible for a handshake to complete on an edge that the front does not
see. Because the request is formed from the
valids in the cycle they arrive, the first edge of an access is the same edge
as with a free-running clock, and no register read takes longer than before.

The design is split over six files:

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``msl_host``
     - wiring, the front, window port and window flop gates
   * - ``msl_host_front``
     - request sequencer, channel commands, the code memory window, unit
       forwarding and the acquisition hand-off
   * - ``msl_host_decode``
     - address decode, the decode flops and the SLVERR checks
   * - ``msl_host_regs``
     - global and ring registers, IRQ_STATUS, CH_STOPPED, UNIT_TIMEOUT, the
       cycle counters and the high-half capture of 64-bit quantities
   * - ``msl_host_chan``
     - the 64 channel windows in the window RAM, the scheduler's settings read,
       the AT_EPOCH flops, CH_EPOCH and CH_DATA

The window fields of a channel are one row of the window RAM, two
``msl_ram_1p`` instances of 64 x 256 (``fakeram7_64x256``) with a shared
address. The low half holds CH_CFG, CH_SEEDS, the start fields and two
CH_TRACK slots, and the high half the three open-loop fields. The row layout
is ``win_low_t`` and ``win_high_t`` in ``msl_host_pkg``. After reset every row
is written with zeros, which takes 64 cycles, and no access is served before
that.

The RAM has one port and no write mask. The scheduler reads a channel's row at
every pick and always gets the port in the cycle it asks. ``msl_host_front`` sends
every window access to ``msl_host_chan`` as one request (``chan_op_e``) and
waits for the answer:

.. list-table::
   :header-rows: 1

   * - request
     - what happens
   * - read
     - The row is read in the first cycle the port is free. One cycle later
       the field is selected into ``rd_data_o``, and the start and open-loop
       fields of the row go out with it. CH_STATUS, CH_EPOCH and CH_DATA are
       taken from flops in the cycle of the RAM read.
   * - write
     - The row is read, the field is merged in, and the row is written back in
       the next cycle the port is free. The answer follows the write.
   * - hand-off
     - As a write, with every hand-off field merged in one go.

A window read without a scheduler read in its way is answered exactly as fast
as a global read, and one that meets a scheduler read waits one cycle, because
the scheduler never reads in two cycles in a row. A write answer comes three
cycles after the request, and each scheduler read in its way adds one. The
write response (BVALID) goes out in the cycle after the answer, so every
scheduler read from the cycle of the answer on sees the new row, and no read
before the request does. The RAM write is one row, so a read sees either the
whole old or the whole new register.

A start (CH_CMD = 1) is a read request, and ``loop_o.start`` of the answer carries
the start fields and the latest CH_TRACK setting. The host then holds
``loop_o.start_valid`` until ``start_ready_i``, and the write response waits for
that handshake. A write of CH_OL_EPOCH is a write request, and its answer
brings the two open-loop increments of the new row for the ``loop_o.ol_valid``
strobe.

A code memory access holds ``cm_req_o.req`` until ``cm_ack_o`` of the lane. A low
half write only fills the staging register. A high half write sends the full
word (``{high, staging}``) and a read returns the half that was addressed.

Note that the idle check for static channel fields and the code memory busy
flag are registered. A channel that has just gone idle can therefore still be
refused for one cycle, which is harmless because the host retries. The busy
flag needs CH_CFG.CODE_SOURCE of every channel at once, so ``msl_host_chan``
keeps a copy of those 64 bits in flops, written with the row. OPEN_LOOP has no
copy here. Every CH_CFG row write sends it with its channel to the loop engine
(``open_loop_valid``, ``open_loop_chan`` and ``open_loop`` of ``loop_o``), which
keeps it.

CH_TRACK keeps two settings per channel in the two slots of the row, the one
in force and a pending one written with AT_EPOCH. Per channel, flops hold which
slot is in force (``sel_q``), whether the other one is pending (``pending_q``)
and the pending epoch e (``pend_epoch_q``). A plain write goes to the slot in
force and clears the pending flag, and an AT_EPOCH write goes to the other slot
and sets it. The pending setting is put in force by flipping ``sel_q`` when an
acknowledgement of the channel's current generation carries an epoch a with
``(a - e) mod 2^16 < 2^15``, or when the channel's generation in ``status_i``
changes, because a start takes the latest setting written. Putting a setting in
force therefore never writes the RAM. A write that meets such a flip in the
same cycle picks its slot after the flip. Reads of CH_TRACK, and so a start,
return the pending setting while there is one.

The scheduler's read (``set_rd_valid_i``, ``set_rd_chan_i``) samples the three
flops of the channel in the cycle of the RAM read, and in the next cycle
``set_rd_data_o`` (``chan_settings_t``) holds the setting in force, the pending
setting with its flag and epoch, and the code selection. The scheduler chooses
between the two settings per block. For example, with both slots written and
slot 1 in force, an acknowledgement that flips ``sel_q`` in the cycle after
the read does not change what that read returns.

The flops beside the RAM (the AT_EPOCH state, CH_EPOCH and the copy of
CODE_SOURCE) run on their own clock gate (``u_chan_clock_gate``,
``PWR_COUNT`` 10). ``msl_host_chan`` asks for that clock with ``clk_req_o`` in
the cycle of a row write or an acknowledgement, and while a channel's
generation in ``status_i`` differs from the copy the flops took at their last
clocked edge. Nothing else changes them. The RAM, its port and the answer
registers run on a second gate (``u_win_clock_gate``), which is open while the
front is open and whenever ``port_req_o`` asks for it: in the cycle of a
scheduler read or a host request, while a host access holds the port, while
the rows are being cleared after reset, and in the cycle of an answer. A
scheduler read needs only the edge that takes its address, because the row
stays on the RAM's outputs until the next access. The status and data fields
that a read selects are taken two edges after the field is set, as before.
The unit testbench drives the store gate from the request, as the power
controller does.

CH_DATA is not stored in the host. Data extraction drives ``chan_data_i`` (eight
bits per channel) and a read selects it as it does CH_STATUS.

The global and ring registers, with the read register and the high-half
captures, run on a gate opened by a write or read strobe, a rate-switch
commit, and the edge after a one-cycle output strobe (AGC restart, stream
clear, ``MEAS_CTRL`` enable, ring sync, restart and drops clear).

Interrupts are set by the event strobes and cleared by a write of one. The
status is updated as ``(status & ~clear) | event``, so an event in the cycle of
its clear keeps the bit. ``irq_o`` is a flop of ``|(status & enable)``.
``IRQ_STATUS``, ``irq_o``, ``CH_STOPPED`` and ``UNIT_TIMEOUT.COUNT`` run on
the event gate, which opens
in the cycle of any event, of any register write, and while ``irq_o`` differs
from ``|(status & enable)``. Every event is a strobe that opens the gate in
its own cycle, so it is taken on that edge and no source has to hold it.

``CYCLES`` keeps its low four bits in a prescaler on the free-running clock.
The other 60 bits run on a gate that opens when the prescaler is all ones, so
both parts step on the same edge. The high half steps when the 28-bit part
below it is all ones, a reduce-AND that selects an increment computed beside
it. ``LANE_CYCLES`` runs on a gate opened by the lane's enable, with the carry
into its high half a flag computed one edge ahead, so both halves change on
the same edge and a low read always captures a matching high half.

All host gates take ``PWR_CTRL.FORCE_CLOCKS`` (``force_clocks_i``) and the core
reset, except the two counter gates, whose enable is their count. The four
prescaler flops are the only host flops on the free-running clock. The
assertions ``HandshakeOnOpenEdge``, ``StrobeOnOpenEdge``, ``EventOnOpenEdge``
and ``CountOnOpenEdge`` check that every handshake, strobe, event and count
lands on an open edge.

Unit register ports
-------------------

The registers of the rate switch, the loop filters, acquisition, power control
and data extraction live in those units. ``reg_unit_of`` in ``msl_pkg`` maps an
address to its unit, and the decode stage turns a hit into a unit access. The
host still owns the strobe check, so a write with a partial ``wstrb`` gets
SLVERR in the apply cycle and the unit never sees it.

For an access that passes, the host raises ``unit_req_valid_o[u]`` for one
cycle with the captured write flag, address and data on the shared
``unit_req_o``. It then waits for ``unit_rsp_valid_i[u]`` and turns the
response into OKAY or SLVERR. The read data is forced to 0 on an error, so a
unit does not have to clear it. A unit must answer exactly once, one to
``RegUnitTimeout`` (15) cycles after the request, and every unit of the top
level answers after one cycle. Slot ``UnitNone`` (index 0) is never requested and is
tied off in the top level.

A unit that never answers would hold the port for good, so the front counts
the wait in ``unit_wait_q``, which is cleared by the request and steps once
per cycle in ``StUnitWait``. When it reaches ``UnitWaitLimit`` (64, in
``msl_host_pkg``) with no answer in that cycle, the front ends the access with
SLVERR and read data 0, sends nothing anywhere else, and pulses
``unit_timeout_o`` for one cycle beside BVALID or RVALID. ``msl_host_regs``
counts that pulse in ``UNIT_TIMEOUT.COUNT`` and takes it as the event of IRQ
bit 13 (UNIT_TIMEOUT), both on the event gate. The limit is well clear of the
unit rule. A unit's gate opens with the request, the memory wake is done in
the decode stage before the request goes out, and no unit answers from a RAM.

The answer is still owed after a timeout, and we must not take it for a later
access. The front sets the unit's bit of ``unit_owed_q`` on the timeout and
clears it on any answer of that unit, which is then dropped. While the bit is
set, ``msl_host_decode`` counts an access to that unit among the SLVERR
checks, so the access is answered like a hole and never sent. An answer of an
owed unit can therefore only be the late one. The front's gate is held open
while any bit is set, because the late answer can come at any time. Only the
late answer or a core reset clears the bit. ``OWED`` in ``UNIT_TIMEOUT`` shows
the bits.

For example, say the loop engine is requested in cycle r and stays silent. In
cycle r + 64 the wait ends, and RVALID with SLVERR follows in r + 65 together
with ``unit_timeout_o``. ``IRQ_STATUS.UNIT_TIMEOUT`` and the count show from
r + 66. An access to acquisition after that runs as usual, and an access to
the loop range is refused in its launch cycle until the loop engine's answer
arrives and clears bit 2 of ``unit_owed_q``.

``UnitResponseAsked`` checks that every answer belongs to the access in
``StUnitWait`` or to an owed unit, and ``UnitWaitBounded`` that no wait goes
past the limit. The 15-cycle rule is checked by ``UnitResponseInTime`` in
simulation, except in a build with ``MSL_UNIT_FAULTS`` defined, which the host
testbench uses to make a unit fall silent.

Acquisition hand-off
--------------------

Acquisition hands a found satellite to a channel through a valid/ready port
(``valid`` and ``handoff`` of ``acq_handoff_req_i``, ``acq_handoff_rsp_o.ready``).
Ready is
high only while the sequencer is idle, so a hand-off never splits an AXI
request. When both wait in the same cycle, the hand-off goes first. This is
safe because acquisition cannot issue a second hand-off without host writes.

A hand-off enters the decode stage as a CH_CMD access of its channel, so the
idle check and the generation capture are the ones a host start uses. In the
next cycle the host sends a hand-off request if the channel is idle, and
``msl_host_chan`` writes every hand-off field into the row in one go (CH_CFG
code source and slot, CH_SEEDS, CH_START_BLOCK, CH_CODE_CHIP, CH_CODE_FRAC,
CH_CARR_PHASE = 0, CH_CARR_FREQ and CH_CODE_FREQ). CH_TRACK and OPEN_LOOP are
left alone. A busy channel gets a read request instead. The answer carries the
start fields, and the sequencer then runs the same ``loop_o.start_valid``
handshake as a CH_CMD start.

We send the start even when the channel is busy and nothing was written. The
scheduler then refuses it and sets CH_STATUS.REFUSED and the REFUSED interrupt
exactly as for a host start, with no extra path in the host.

``start_done_i`` only says that the scheduler has taken the command, not what
it decided, so the hand-off waits one step further. It ends when either
``sched_i.refused`` pulses or the channel's generation differs from the one
captured at decode, whichever comes first. Then ``acq_handoff_rsp_o.done``
pulses for one cycle with ``acq_handoff_rsp_o.refused`` valid beside it.
Refused is reported when the host found the channel busy or the scheduler
refused the start (for example on a stream break or the legality rule).

A channel found busy can go idle before the start reaches the scheduler. The
start therefore carries ``refuse`` (``loop_start_t``), and the loop engine
passes it on as a refused Init, so the scheduler refuses it whatever the
channel's state is by then.

Power control and the rate switch
---------------------------------

Some accesses reach memories that may be asleep: CH_CMD, the code memory
window, the loop, acquisition and data-extraction ranges, and every
acquisition hand-off. Such an access waits in the decode stage with
``mem_wake_req_o`` high until the power controller answers with
``mem_awake_i``, and then goes on as usual. The decode flops are loaded again
in every waiting cycle, so the idle check of a static field sees the channel
as it is when the access is applied. Every other access passes at once.

While ``rs_i.armed`` is high a CH_CMD start goes out with ``refuse`` set and a
hand-off writes nothing and is refused, so both end exactly like a start of a
busy channel. When the switch completes, ``rs_i.commit`` loads FE_RATE_K,
MEAS_PERIOD_INT and MEAS_PERIOD_FRAC from ``rs_i.rate_k``,
``rs_i.period_int`` and ``rs_i.period_frac``. It wins over a host write of the
same register in that cycle. A MEAS_PERIOD_INT write sets
``meas_cfg_o.period_held``, and the next MEAS_PERIOD_FRAC write or the commit
clears it, so the measurement latch never copies half of a period change.
``rs_i.irq`` and ``wake_irq_i`` are the events of
IRQ bits 11 (RATE_SWITCH) and 12 (WAKE).

``cfg_o.fe_enable`` of the host is FE_CFG.FE_ENABLE. The top-level ``fe_enable_o``
is the power controller's version of it, which is low while the front end is
switched off, and the stall detector counts only while that one is high.

DMA writer
----------

Epoch records feed ring 0, measurement records ring 1 and navigation-bit
records ring 2, each through an 8-record FIFO. The three FIFOs share one
24 x 512 ``msl_ram_1p`` (two ``fakeram7_64x256`` side by side in the ASAP7
build), in which source s owns rows 8s to 8s + 7. Pointers and full flags are
kept per source, so a record that finds its FIFO full is dropped and counted in
RING_DROPS exactly as with three separate FIFOs.

The RAM has one port and a source is never stalled, so an accepted record goes
into its source's staging register first and reaches the RAM in a later cycle.
Staged records take the port ahead of the W fetch, one per cycle, epoch before
measurement before navigation. The W fetch reads the RAM only in a cycle in
which every staging register is empty, so it never finds its row still
waiting to be written.

Record spacing
~~~~~~~~~~~~~~

One staging register per source is enough because no producer offers two
records close together. The writer's inputs must keep these spacings, counted
from one record of a source to the next record of the same source:

.. list-table::
   :header-rows: 1

   * - input
     - producer
     - closest spacing (cycles)
     - assertion
   * - ``epoch_valid_i``
     - data extraction ``out_valid_o``
     - 8
     - ``EpochSpacingKept``
   * - ``meas_valid_i``
     - measurement unit ``rec_valid_o``
     - 7
     - ``MeasSpacingKept``
   * - ``nav_valid_i``
     - data extraction ``nav_valid_o``
     - 8
     - ``NavSpacingKept``

The sources are free in phase against each other, and all three may offer in
the same cycle.

The figures come from the loop engine. Its intake reads a mailbox at most once
every 8 cycles (``GrantInterval``), and every later stage of the loop engine
and of data extraction has a fixed latency, so epoch records leave data
extraction at least 8 cycles apart. A navigation-bit record always comes in the
same cycle as an epoch record. The measurement unit claims its slot in the
cycle of the marked epoch record and sends the measurement record 3 cycles
later, or 4 when a slot write holds the slot RAM in that cycle. Slot writes
come at most once per lane job of 64 words, so of two neighbouring measurement
records only one can be late, and they are at least 7 cycles apart.

These are closest spacings, not rates. On average the lane posts at most one
epoch record per job, and a job takes at least 64 cycles. The W channel carries
one record per 10 cycles (fetch, load and eight beats), so a long train at the
closest spacing would fill the 8-record buffers, which then drop and count
records as described above.

Here is why no staged record is overwritten. Say a record is accepted in cycle
c, so it is staged from c + 1. While it waits, the port writes a staged record
in every cycle, and only records of a lower-numbered source can go first. Each
of those sources offers at most once in any 7 cycles, so each takes at most one
cycle ahead of ours, and our record is in the RAM by the end of cycle c + 3. An
epoch, a measurement and a navigation record that arrive together, for example,
are written in c + 1, c + 2 and c + 3. The next record of the same source comes
in c + 7 or later and finds the register empty, which leaves three cycles to
spare (the argument holds down to a spacing of 5). The W fetch waits at most
three cycles, because four writes in a row would need four records accepted
within 6 cycles, and with 7 cycles per source there are at most three.

The writer counts the spacing in its own clock cycles. Its clock may stop when
it has been at rest (no work) for two cycles, so a record that finds it at rest
starts the count afresh. Such a record cannot overwrite anything, since every
staging register is then empty. ``StagingNoOverflow`` catches an overwrite,
``StagedForThreeCycles`` checks the bound of c + 3, and ``FetchAfterWrite``
checks against a per-row written flag that no record is fetched before it
reaches the RAM.

An arbiter visits the three FIFOs round-robin. For the oldest record not yet
issued it either reserves a slot and sends the AW request, or drops the record
when the ring is disabled, halted or full. A drop waits until every earlier
record of that FIFO has sent its W beats, because the FIFO is popped in order.
The burst address is ``base + 64 * ((write index + live bursts) mod size)``,
where the live bursts are those of the current generation in flight (see
below). It is computed over two cycles, one 32-bit add each.

Ring occupancy (write index plus live bursts minus read index) is also
pipelined over two cycles. Only our own issue can make a ring fuller, and the
next decision waits until the AW handshake, so the pipelined value is always
current when it is used. A ring sync is different, because it moves the write
index from outside. The ring is passed over in the cycle of the sync and in the
two cycles after it, until both stages have caught up. Without this wait, a
record right behind the sync would be written to the slot of the old write
index.

W beats follow AW order through a four-entry queue of ring numbers. Write
responses are matched by ``bid``. OKAY advances the ring's write index unless
the ring is halted. SLVERR or DECERR sets HALTED and the response code and
raises RING_ERROR, and later records for the ring are dropped until HALTED is
written with one.

Each ring keeps two counts of bursts in flight, from the issue decision to the
write response: ``live_q`` for bursts of the current enable generation and
``stale_q`` for bursts issued before the last enable. A sync moves every live
burst to the stale count (less a response taken in the same cycle) and clears
the live count. We need no tag per burst, because the responses of one ring
come back in order, so the next ``stale_q`` responses of the ring are exactly
the old ones. An old OKAY only decrements ``stale_q``. An old error halts the
ring like any other. Only ``live_q`` enters the occupancy and the slot
address, so the first record after a sync goes to the slot of the read index.
RING_STATUS.BUSY is the OR of the two counts being non-zero. The arbiter never
issues for a ring in the cycle of its sync (the ring is settling), so a sync
and an issue never meet on the counts.

While a ring is halted no response moves its write index, so the index stops
at the slot of the first record that failed, and the slots below it hold only
records whose OKAY was counted. A live burst answered while halted, and the
failed one itself, adds one to RING_DROPS as its response is taken. An enable
while halted turns the live bursts still in flight into old ones, so they are
added to RING_DROPS all at once in the cycle of the sync. Once BUSY reads 0 the
drops therefore hold every record of the generation that was in flight at the
error. For example, with read index 32, bursts for slots 32 to 35 in flight and
a SLVERR for slot 32, the write index stays at 32 and RING_DROPS grows by one
at each of the four responses.

A restart strobe is taken only while the ring's BUSY is 0, otherwise it is
ignored. Then ``live_q`` is zero, and the next burst gets the slot of the write
index, which is the failed slot. The second occupancy stage can still hold the
last response of the halt in the cycle after the restart, and would count one
slot too many, so the ring is passed over in that cycle as after a sync.

The writer sits behind its own clock gate. ``busy_o`` is high while a record
waits in a FIFO or staging register, a burst is being issued, written or
answered, a RING_FULL or RING_ERROR strobe is up, or a ring register strobe
arrives, and for two cycles after the last of these, because the occupancy
pipeline needs two edges to catch up. The top level adds the three record
valids to the gate's request.

BREADY is a flop that is set while a burst is outstanding (from the issue
until its response) and low otherwise. An outstanding burst keeps the gate
open, so a response can only be taken on an edge that the writer sees. A
BREADY held high between bursts would take a stray response on a stopped
clock without counting it. The writer gives no ready to its record sources,
which are never stalled. Assertions in ``msl_top_checker``, which the
top-level testbench binds into ``msl_top``, check, on the free-running
clock, that no record valid, BVALID or ring register strobe arrives while the
gate is closed, that no output of the writer moves, and that BREADY is never
high with the gate closed.

Ports added for the top
-----------------------

These ``msl_host`` ports connect the units around it:

.. list-table::
   :header-rows: 1

   * - port
     - type
     - meaning
   * - ``chan_data_i``
     - ``logic [NumChannels-1:0][ChanDataW-1:0]``
     - CH_DATA image of each channel, from data extraction
   * - ``acq_done_i``
     - ``logic``
     - event of IRQ bit 6 (ACQ_DONE)
   * - ``loss_of_lock_i``
     - ``logic``
     - event of IRQ bit 7 (LOSS_OF_LOCK)
   * - ``frame_sync_i``
     - ``logic``
     - event of IRQ bit 9 (FRAME_SYNC)
   * - ``frame_loss_i``
     - ``logic``
     - event of IRQ bit 10 (FRAME_LOSS)
   * - ``acq_handoff_req_i``
     - ``acq_handoff_req_t``
     - a hand-off is offered (``valid``) with its channel, code selection,
       start block, code phase and both frequencies (``handoff``)
   * - ``acq_handoff_rsp_o``
     - ``acq_handoff_rsp_t``
     - ``ready`` takes the hand-off in a cycle with valid and ready high,
       ``done`` is a one-cycle strobe when the scheduler has taken or refused
       the start, and ``refused`` is valid with it, high when the hand-off was
       refused
   * - ``unit_req_valid_o``
     - ``logic [NumRegUnits-1:0]``
     - one-cycle request strobe, indexed by ``reg_unit_e``
   * - ``unit_req_o``
     - ``unit_reg_req_t``
     - write flag, address and write data, shared by all units
   * - ``unit_rsp_valid_i``
     - ``logic [NumRegUnits-1:0]``
     - one-cycle response strobe of each unit
   * - ``unit_rsp_i``
     - ``unit_reg_rsp_t [NumRegUnits-1:0]``
     - error flag and read data of each unit

The ring registers pass from the host to the DMA writer in one
``dma_ring_ctrl_t`` (``ring_ctrl_o`` to ``ring_ctrl_i``), and the writer
returns its ring status in one ``dma_ring_status_t`` (``ring_status_o`` to
``ring_status_i``). Both are defined in ``msl_host_pkg``, and every field
except the two strobes of the status is an array indexed by ring:

.. list-table::
   :header-rows: 1

   * - struct
     - field
     - meaning
   * - ``dma_ring_ctrl_t``
     - ``enable``
     - RING_CFG.ENABLE
   * - ``dma_ring_ctrl_t``
     - ``base``
     - 40-bit base, bits 5:0 zero
   * - ``dma_ring_ctrl_t``
     - ``size_log2``
     - RING_CFG.SIZE_LOG2, values above 16 are used as 16
   * - ``dma_ring_ctrl_t``
     - ``read_index``
     - RING_READ_INDEX
   * - ``dma_ring_ctrl_t``
     - ``sync``
     - strobe, RING_CFG written with ENABLE set
   * - ``dma_ring_ctrl_t``
     - ``restart``
     - strobe, one written to RING_STATUS.HALTED
   * - ``dma_ring_ctrl_t``
     - ``drops_clear``
     - strobe, any write of RING_DROPS
   * - ``dma_ring_status_t``
     - ``write_index``
     - RING_WRITE_INDEX
   * - ``dma_ring_status_t``
     - ``drops``
     - RING_DROPS
   * - ``dma_ring_status_t``
     - ``halted``, ``resp``
     - RING_STATUS.HALTED and the response code that halted the ring
   * - ``dma_ring_status_t``
     - ``busy``
     - RING_STATUS bit 3
   * - ``dma_ring_status_t``
     - ``full``, ``error``
     - one-cycle strobes behind the RING_FULL and RING_ERROR events

Tests
-----

``dv/unit/host/run.sh`` builds the three unit testbenches with Verilator
(assertions on) and runs them over three seeds. The DMA testbench drives an
AXI slave model with random backpressure, random response delays across IDs
and injected SLVERR and DECERR responses. It checks memory contents against
the records sent, the slot of every burst, no overwrite of an unconsumed
record, drops when full, disabled or halted, the restart, the four-burst
limit and the 4 KB rule. Its records keep the spacing of the writer's inputs.
Directed cases hold the responses back until an error burst and two or three
later bursts have been written, and check the write index, RING_DROPS and the
memory between read and write index before and after the restart, as well as
a restart ignored while BUSY is 1 and one taken in the first cycle BUSY reads 0
with a record right behind it.

The flood testbench (``tb_dma_flood.cpp``) offers every source at its closest
spacing, with all three starting in the same cycle, and then at random slower
spacings. Because measurement records come every 7 cycles and the others every
8, every phase between them occurs. It runs under random AW, W and B
backpressure, with a ready bus, a stalled AW channel that fills the buffers,
disabled rings, ring syncs just ahead of records, error responses and full
rings, and it checks every burst and every drop against a model of each ring's
buffer. The model also dates each burst's issue from its AWVALID (three cycles
later), so it knows which bursts an enable made old. It checks the write index
in every cycle, BUSY two cycles back, the slot of every burst and, for each
counted OKAY, that memory holds the record. The last phases disable and
re-enable rings under a B channel that waits up to 150 cycles. Two of them do
not wait for BUSY, one with responses forced into the cycle of the enable and
one with 10% error responses, and the third keeps the documented order, which
waits for BUSY 0 and then moves base and size. The error phases restart a
halted ring whether or not it is busy, and the model takes the restart only
when no burst of the ring is in flight. ``+spacing=E,M,N`` brings
the sources closer than the rules allow. The spacing assertions then fail, and
with assertions off (``+verilator+noassert``) the ring models report lost
records from a spacing of 2 down.

The host testbench checks reset values against ``include/msl_regs.h``, read
back of RW registers, every SLVERR case, the start and open-loop payloads, the
code memory window, W1C with an event in the same cycle, 64-bit capture and the
write/read alternation. It also plays the scheduler. It reads random channels'
settings in about one cycle in three, never in two cycles in a row, so that
window accesses meet those reads throughout, and it reads the settings of a
channel after a write to check CH_TRACK, the AT_EPOCH state and the hand-off
code selection. Register and window reads must be answered five cycles after
the address handshake, or six for a window read behind a scheduler read, and
both cases must occur.

For the unit ports the host testbench has its own behavioural units. They hold
the registers named in ``msl_regs.h``, treat every other address of their range
as a hole, and answer after a random 1 to 15 cycles with a random error on
about one access in five. Junk read data comes with every error answer. The
testbench checks 400 random reads and writes against that model, partial
strobes, CH_DATA, the four unit interrupt events (with a clear in the same
cycle), and the hand-off: an idle channel written and started, a busy channel
refused, a channel that goes idle behind a refused hand-off, and a hand-off
that arrives during a unit read, during a host start or together with a read.

A bench unit can also be made silent. It then takes requests and does not
answer until it is told to, and then answers once for the oldest request it
holds, as a slow unit would. With a silent unit the testbench checks that a
read and a write end with SLVERR exactly 65 cycles after the request, that the
read returns 0, the count, the OWED bit and the interrupt, that accesses to
another unit and to a global register go on as usual while the answer is owed,
that an access to the silent unit is refused without a request, and that
after the late answer (dropped, as ``UnitResponseAsked`` and the model's
checks show) the unit is served again with its own answer. An answer in the
64th cycle is still taken. Two units can owe at once, and a write of
``UNIT_TIMEOUT`` clears the count but not OWED.
A small scheduler model in the testbench decides each start one to four
cycles after ``start_done_i``.
