Interface
=========

Mesolite-GNSS is seen from outside through its pins, an AXI4-Lite register
port, an AXI4 write master that fills three record rings in system memory, and
one interrupt. This document gives everything at those points that software or
a testbench can observe. The arithmetic behind the records is in
:doc:`numerics`.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - clock
     - meaning
   * - ``fe_clk_i``
     - in
     - 1
     - 
     - sample clock, up to 32 MHz; must keep running while ``fe_enable_o`` is low
   * - ``fe_rst_ni``
     - in
     - 1
     - async
     - active-low reset of the sample-clock domain
   * - ``fe_data_i``
     - in
     - 4
     - fe
     - I sign, I magnitude, Q sign, Q magnitude (bit 3 down to bit 0)
   * - ``fe_valid_i``
     - in
     - 1
     - fe
     - ``fe_data_i`` holds a sample in this cycle
   * - ``fe_blank_i``
     - in
     - 1
     - fe
     - blank this sample's pair, aligned with ``fe_data_i``
   * - ``fe_enable_o``
     - out
     - 1
     - core
     - RF front-end power enable: ``FE_CFG.FE_ENABLE``, held low by the
       duty-cycle sequencer during off intervals (:doc:`power`)
   * - ``fe_rate_switch_o``
     - out
     - 1
     - fe
     - one cycle high after the last sample before a sample-rate switch
       (:doc:`power`)
   * - ``core_clk_i``
     - in
     - 1
     - 
     - core clock, 450 MHz
   * - ``core_rst_ni``
     - in
     - 1
     - async
     - active-low reset of the core domain
   * - ``test_mode_i``
     - in
     - 1
     - static
     - forces every clock gate open and bypasses reset synchronizers
   * - ``s_axil_*``
     - slave
     - 
     - core
     - AXI4-Lite, 16-bit address, 32-bit data, full AW/W/B/AR/R channels with
       ``awprot``/``arprot`` (ignored) and ``wstrb``
   * - ``m_axi_*``
     - master
     - 
     - core
     - AXI4 write channels only (AW, W, B), 40-bit address, 64-bit data, 2-bit ID
   * - ``irq_o``
     - out
     - 1
     - core
     - level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``

Both resets are asserted asynchronously and released synchronously inside the
block. All outputs in the core domain are driven from flops.

Samples
-------

A sample is taken on each rising edge of ``fe_clk_i`` with ``fe_valid_i`` high.
The front-end port applies the format, swap and inversion of :doc:`numerics`,
marks blanked pairs, and packs 16 samples into a ring word. Sample 0 of a word
is the earliest. A pair is samples 2p and 2p+1 of a word.

Pulse blanking
~~~~~~~~~~~~~~

A pair is blanked when ``FE_CFG.BLANK_PIN`` is set and ``fe_blank_i`` was high
with either of its samples, or when ``FE_CFG.BLANK_DET`` is set and the
detector fires on a window that holds the pair.

The detector counts magnitude bits per pair (I and Q, both samples, 0 to 4)
over a sliding window of W = ``FE_BLANK.WINDOW`` + 1 pairs (1 to 16). If the
count over the window that ends at pair t reaches T = ``FE_BLANK.THRESHOLD``
(1 to 64), every pair from t-W+1 to t is blanked. Pairs before the first pair
after a FIFO clear count as zero. Samples pass through a delay line of 16 pairs
before packing so that the whole window is blanked, including the pairs that
arrived before the detector fired. The line advances with samples, not clock
cycles, so the last 32 samples stay in it until more samples arrive. A
threshold of 0 disables the detector.

Lost samples
~~~~~~~~~~~~

A sample that cannot enter the FIFO, because it is full or because either
domain is in reset or clearing, is counted in ``FE_LOST`` and dropped. Packing
restarts at sample 0 of a fresh word when the FIFO leaves its clear, so every
sample that has not yet entered the FIFO in a word at that time (the partial
word and the blanking delay line) is dropped and counted too. A clear also
empties the FIFO, and the samples of the words it finds there are counted.
The write side stops taking words within three sample clocks of a core reset,
and the words that enter before then are counted at the clear too, so the
sample taken after all those counted is sample index 0.

AGC statistics
~~~~~~~~~~~~~~

The core side counts over windows of ``AGC_WINDOW`` ring words (1 to 65,535;
0 stops counting). Over a window it counts set I magnitude bits, set Q
magnitude bits, set I sign bits and set Q sign bits of samples in pairs that
are not blanked, and blanked samples (two per blanked pair). At the end of each
window the five counts are copied to ``AGC_I_MAG``, ``AGC_Q_MAG``,
``AGC_I_NEG``, ``AGC_Q_NEG`` and ``AGC_BLANKED``, ``AGC_SEQ`` increments and
``IRQ_STATUS.AGC`` is set. Counting starts with the first word after
``AGC_WINDOW`` is written, and a write restarts the window. A write in the
cycle in which a window closes drops that window, so ``AGC_SEQ``, the five
counts and ``IRQ_STATUS.AGC`` keep their values.

Time base and ring
------------------

The sample index counts every sample written into the ring since the core left
reset, 16 per ring word. The ring holds 4,096 words, and word w of the stream
goes to ring address ``w mod 4096``. Block b is samples 1,024b to 1,024b+1,023.

When the sample FIFO leaves a clear (after a reset of either domain), the core
rounds the sample index up to a multiple of 1,024 (an index on a block
boundary is kept) before it writes the first new word, so the first sample
after the clear starts a block. The skipped indices are never written, and any channel whose next block lies in
that gap is stopped by the stream break that the clear raised.

Block b is readable when the writer has written its last word and the writer's
current block W satisfies ``W - b <= 62``. A channel whose next block has
``W - b >= 63``, or whose next block was written before the last FIFO clear
(it lies before the block at which the index was rounded up), is overrun: it
stops with cause ``OVERRUN``. A sample is never
skipped or used twice within a channel.

Latency from the last sample of a word at ``fe_data_i`` to that word being
readable in the ring is at most 40 sample-clock cycles plus 10 core cycles,
including the 16-pair blanking delay line.

Stream break
~~~~~~~~~~~~

A stream break is raised when:

- ``fe_rst_ni`` is asserted (the core keeps a sticky synchronized copy), or
- the sample FIFO enters a clear for any other reason while the core is out of
  reset (a clear that began during a core reset raises none, even when the
  front-end reset outlasts the core's), or
- ``FE_STALL_LIMIT`` is not 0, ``fe_enable_o`` is high, and no ring word has
  arrived for ``FE_STALL_LIMIT`` core cycles. The count restarts when
  ``fe_enable_o`` rises. When ``FE_STALL_LIMIT`` is written below the count
  that a running gap has already reached, the break is raised at once. The
  count runs only while ``FE_STALL_LIMIT`` is not 0, so a limit written from
  0 counts the gap from the write.

A stream break sets ``FE_STATUS.STREAM_BREAK`` and ``IRQ_STATUS.STREAM_BREAK``
and stops every channel that is active or sleeping with cause
``STREAM_BREAK``. The flag stays set until the host clears it, and starts are
refused while it is set.

Each cause raises one break: a FIFO clear when it begins, however long
``fe_rst_ni`` stays low or the clear lasts, and a stall once per gap. So a
W1C of ``FE_STATUS.STREAM_BREAK`` or of an ``IRQ_STATUS`` bit that the break
set takes effect even while the cause is still present (``fe_rst_ni`` low,
``FIFO_CLEARING`` set or the gap still running), and that cause does not set
the bit again. Nothing on the register port waits for a FIFO clear.

Minimum clock ratio
~~~~~~~~~~~~~~~~~~~

The core must run at least 1.5 times as fast as ``fe_clk_i`` (ratio of
frequencies), so that the ring writer, which needs one core cycle per word,
never backs up. At 32 MHz this leaves the core with a large margin, and the
testbench runs ratios down to 1.5.

Channels
--------

Every channel is idle, active, stopping or sleeping (``CH_STATUS.STATE``).

- A start (``CH_CMD`` = 1) of an idle channel advances its 2-bit generation
  and makes it active. The channel's first block is ``CH_START_BLOCK``, at whose
  first sample the code and carrier phases are the programmed ones. The start
  block must not yet be overrun when the start reaches the scheduler, or the
  channel stops at once with cause ``OVERRUN``. A start block inside an off
  interval of the duty cycle is never read, and block W is checked in its
  place (:doc:`power`).
- A start of a channel that is not idle, a start while
  ``FE_STATUS.STREAM_BREAK`` is set, or a start whose initial code increment and
  spacing break the legality rule of :doc:`numerics`, is refused. The channel
  keeps its state, ``CH_STATUS.REFUSED`` and ``IRQ_STATUS.REFUSED`` are set.
- A stop (``CH_CMD`` = 2) of an active or sleeping channel makes it
  ineligible at once and moves it to stopping with cause ``HOST``. It becomes
  idle once its block in flight or prefetched has been written back and its
  outstanding epoch record has been acknowledged. A sleeping channel has
  neither and becomes idle within a few cycles, or after the answer of a
  propagation that is under way, which is then discarded. A stop of an idle
  or stopping channel does nothing. A read of ``CH_STATUS`` issued after the write response of a stop
  shows the stop.
- Overrun and stream break stop a channel in the same way with their own cause.
  Every stop that is not a host stop sets the channel's bit in ``CH_STOPPED``
  and ``IRQ_STATUS.CHAN_STOP``. Like a host stop, they do nothing to a channel
  that is already stopping, so the cause of its first stop stays and
  ``CH_STOPPED`` and ``CHAN_STOP`` are set only if that first stop set them.

The write response of a start is returned once the start has been taken or
refused, so a read of ``CH_STATUS`` after it shows the outcome.

Acquisition can also start a channel when its search succeeds (an acquisition
hand-off). The hand-off fills the channel's window with the search result and
then starts the channel exactly as ``CH_CMD`` = 1 does, under the same rules.
It writes ``CH_CFG.CODE_SOURCE`` and ``CODE_SLOT``, ``CH_SEEDS``,
``CH_START_BLOCK``, ``CH_CODE_CHIP``, ``CH_CODE_FRAC``, ``CH_CARR_FREQ`` and
``CH_CODE_FREQ`` and sets ``CH_CARR_PHASE`` to 0. ``CH_CFG.OPEN_LOOP`` and
``CH_TRACK`` keep the values the host gave them. A hand-off is taken only
between two AXI4-Lite requests. When the channel is not idle or a rate switch
is armed (``RS_CTRL.ARMED``) at that point, nothing is written into the window
and the hand-off is refused. ``CH_STATUS.REFUSED`` and ``IRQ_STATUS.REFUSED``
are then set as for a refused host start, and the search ends with
``ACQ_STATUS.HANDOFF_REFUSED``. The refusal holds even when the channel becomes
idle, or the switch completes, before the start reaches the scheduler.

Write-backs, records, acknowledgements and measurement slots carry the
generation. Any of them with a generation other than the channel's current one
is dropped, so nothing from before a restart reaches the new channel or the
host.

A closed-loop channel (``CH_CFG.OPEN_LOOP`` clear) runs the tracking loops of
:doc:`numerics` from its first record. Every accepted start clears the
channel's loop state, so nothing of an earlier run or generation reaches the
new one. A stop freezes the state, which is never read again before the next
start.

Idle and stopping channels are never scheduled and their contexts are not read.
Sleeping is entered only through the duty-cycle sequencer, and a sleeping
channel's context is read only to propagate it (:doc:`power`). A start while a
rate switch is armed (``RS_CTRL.ARMED``) is refused like a start of a channel
that is not idle.

Scheduling order is free and invisible: the records depend only on the samples,
the configuration and the host's timing of commands relative to sample time.

Measurements
------------

``MEAS_CTRL.ENABLE`` arms the latch. The first latch sample is
``MEAS_FIRST``, and each later one adds ``MEAS_PERIOD`` (32 integer bits and 16
fraction bits of samples; the latch sample is the integer part of the running
sum, which is kept as 64 integer and 16 fraction bits). The period must be at
least 131,072 samples. The default is
32,000,000 samples, which is 1 s at 32 MHz.

The latch advances to the next sample once the writer is 67,584 samples past
it; by then every active channel has either passed it or been overrun. A
latch is complete when it has advanced and every measurement record that it
started has been written or dropped. Completion sets ``MEAS_STATUS`` and
``IRQ_STATUS.MEAS_DONE``.

Latches are numbered from 0 at the load, as in ``MEAS_STATUS``, and the latch
waiting to advance is the one ``MEAS_NEXT`` shows. The unit works from its own
copy of ``MEAS_PERIOD_INT`` and ``MEAS_PERIOD_FRAC``, taken whole in the cycle
in which the latch is loaded or advances. The running sum of latch n + 1 is
that of latch n plus the period copied when latch n was loaded or advanced
to, so a period write first moves the latch after the next one. For
example, while ``MEAS_NEXT`` shows latch 3, a write leaves latch 4 at latch 3
plus the old period and is copied when the latch advances to 4, so latch 5 is
latch 4 plus the new period. A
write applied in the same cycle as a load or advance is not in that copy. The
latch then gets the old period whole, and the new one is copied at the next
advance.

While ``MEAS_CTRL.ENABLE`` is set, software changes the period by writing
``MEAS_PERIOD_INT`` and then ``MEAS_PERIOD_FRAC``, also when one half keeps its
value. A write of ``MEAS_PERIOD_INT`` holds the copy back until the next write
of ``MEAS_PERIOD_FRAC``. An advance in that time keeps the period it already
had, and the pair is copied at the first advance after the ``MEAS_PERIOD_FRAC``
write. So every step between two latches is one whole period, the old or the
new. A load copies both registers as they stand whatever the order of earlier
writes, so writes made while ENABLE is 0 need no order. Reads of either
register return the value written at once.

To tell which latch a change reaches, software reads ``MEAS_NEXT`` before the
``MEAS_PERIOD_INT`` write and again after the response to the
``MEAS_PERIOD_FRAC`` write. When both reads show the same latch n, the step
from latch n + 1 to latch n + 2 is the first with the new period. When the
second read shows latch n + 1, the first new step is either that one or the
step from latch n + 2 to n + 3.

A rate switch replaces the copy. The latch it converts (:doc:`power`) is
followed by ``RS_PERIOD_INT`` and ``RS_PERIOD_FRAC`` as held at the ARM, and
every advance from the conversion until the commit takes that period in place
of ``MEAS_PERIOD``. The commit writes the same period to ``MEAS_PERIOD_INT``
and ``MEAS_PERIOD_FRAC`` in one cycle and ends a hold left by a lone
``MEAS_PERIOD_INT`` write, so the advances after it copy the new period from
the registers. When the conversion waits for the next advance, because the
current latch lies before the switch block, it replaces the period that this
advance copied. A host write made after the commit and before such a
conversion is copied at the advance that follows the converted latch.

Registers
---------

All registers are 32 bits at 4-byte aligned addresses, and address bits 1:0
are ignored. ``wstrb`` must be all
ones; a write with any other strobe is answered with SLVERR and changes
nothing. A read or write of an address that holds no register is answered
with SLVERR. Every read answered with SLVERR returns 0. Reserved bits read as 0 and ignore writes.
Access types are RO (read only, writes answered with SLVERR), RW, W1C (write
one to clear) and WO (reads return 0).

Registers that read a 64-bit quantity hold it in two words; reading the low
word captures the high word, which the next read of the high word returns.

A read of a global, ring or channel window register is answered (RVALID) five
core cycles after its address handshake: with the address handshake at rising
edge t, RVALID is first high at edge t + 5 (t + 6 when the read meets the
scheduler's read of the window RAM). Reads in a
unit's range take as long as the unit needs, up to the timeout below, and
reads in the code memory window as long as the lane needs. The window rows are cleared during the first 64 core cycles after
a core reset, and a channel window access in that time waits for the clear to
finish. During an off interval, an access to ``CH_CMD``, to the code memory
window or to the loop, acquisition or data-extraction range waits until the
memories it needs have woken (:doc:`power`).

The register port and the register blocks behind it are clock-gated. Each gate
opens in the cycle in which ``AWVALID``, ``WVALID``, ``ARVALID`` or the unit
request arrives, so gating adds no cycle to any access, and every read and
write is answered as many cycles after its valid as with the clocks forced
open (``PWR_CTRL.FORCE_CLOCKS``). ``AWREADY``, ``WREADY`` and ``ARREADY`` are
low in every cycle in which the port's gate is shut.

Unit register ranges
~~~~~~~~~~~~~~~~~~~~

The registers of the rate switch, the loop filters, acquisition, power control
and data extraction are held in the units themselves. The host forwards every
access in a unit's range to that unit and answers with the unit's response.
The wstrb rule above is checked by the host, so a partial write never reaches
a unit. An address in a unit's range that holds no register is answered with
SLVERR.

.. list-table::
   :header-rows: 1

   * - range
     - unit
     - unit number u
   * - 0x00C0 to 0x00FF
     - rate switch
     - 1
   * - 0x0200 to 0x03FF
     - loop filters
     - 2
   * - 0x0400 to 0x04FF
     - acquisition
     - 3
   * - 0x0500 to 0x05FF
     - power control
     - 4
   * - 0x0600 to 0x06FF
     - data extraction
     - 5

The host sends a forwarded access to its unit as one request and waits for
the unit's one answer. Every unit answers one cycle after the request, and a
unit must answer within 15 cycles. The host gives up after 64 cycles. If the
unit has not answered by the 64th cycle after the request, the access is
answered with SLVERR in the next cycle, a read returns 0,
``UNIT_TIMEOUT.COUNT`` counts the access and ``IRQ_STATUS.UNIT_TIMEOUT`` is
set. Nothing that the host holds is changed by such a write. The unit itself
may still apply the write if it answers late.

The request leaves the host three cycles after the address handshake, or
later when the access waits for a memory wake, so without a wake the RVALID or
BVALID of a timed-out access comes 68 cycles after the handshake.

The limit of 64 is far above anything a working unit can take. The request
opens the unit's clock gate in its own cycle, so the gate adds nothing. An
access that needs a sleeping memory group waits for the wake (``WakeCycles``
= 4 cycles and the handshake, :doc:`power`) before the request is sent, so the
wake is not counted either. No unit reads a RAM to answer a register access,
so no busy RAM port can hold an answer back. The 15-cycle rule leaves room for
a unit that would, and 64 is more than four times that rule.

After a timeout the unit still owes its answer, and ``UNIT_TIMEOUT.OWED``
bit 16 + u shows it for unit u. The host drops that answer when it arrives
and clears the bit, so a late answer is never taken for a later access.
While the bit is set, every access to that unit is answered with SLVERR
(reads return 0) as fast as a global register, and is not sent to the unit. It is not counted and
does not set the interrupt. Accesses to the other units and to the rest of
the map go on as usual. Only the late answer or a core reset clears the bit,
so a unit that never answers again stays refused until the next core reset.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields and side effects
   * - 0x0000
     - ID
     - RO
     - 0x4D534C31
     - block identifier
   * - 0x0004
     - VERSION
     - RO
     - 0x01000000
     - 31:24 MAJOR, 15:0 MINOR (release 1.0)
   * - 0x0010
     - FE_CFG
     - RW
     - 0
     - 1:0 FORMAT, 2 IQ_SWAP, 3 SPECTRAL_INV, 4 FE_ENABLE, 5 BLANK_PIN,
       6 BLANK_DET. Crossed to the sample clock as quasi-static levels; change
       1:0, 2, 3 only while no channel is active.
   * - 0x0014
     - FE_BLANK
     - RW
     - 0
     - 3:0 WINDOW (W-1), 14:8 THRESHOLD (T). Change only while BLANK_DET is 0.
   * - 0x0018
     - FE_RATE_K
     - RW
     - 0x08637BD0
     - 2^32/fs, UQ12.20 (the reset value is 32 MHz)
   * - 0x001C
     - FE_STALL_LIMIT
     - RW
     - 0
     - stall detection limit in core cycles, 0 disables
   * - 0x0020
     - FE_STATUS
     - W1C/RO
     - 0
     - 0 STREAM_BREAK (W1C), 1 FIFO_CLEARING (RO)
   * - 0x0024
     - FE_LOST
     - RO
     - 0
     - samples lost at the front end, saturating. It is cleared by the
       front-end reset only, so it survives a core reset.
   * - 0x0028
     - SAMPLE_INDEX_LO
     - RO
     - 0
     - sample index of the next word to be written, low half
   * - 0x002C
     - SAMPLE_INDEX_HI
     - RO
     - 0
     - high half captured by the last low read
   * - 0x0030
     - AGC_WINDOW
     - RW
     - 0
     - 15:0 words per window; a write restarts the window
   * - 0x0034
     - AGC_SEQ
     - RO
     - 0
     - completed windows
   * - 0x0038
     - AGC_I_MAG
     - RO
     - 0
     - last window's count
   * - 0x003C
     - AGC_Q_MAG
     - RO
     - 0
     - last window's count
   * - 0x0040
     - AGC_I_NEG
     - RO
     - 0
     - last window's count
   * - 0x0044
     - AGC_Q_NEG
     - RO
     - 0
     - last window's count
   * - 0x0048
     - AGC_BLANKED
     - RO
     - 0
     - last window's count
   * - 0x0060
     - CODE_LFSR
     - RW
     - 0x0AAE9A04
     - 9:0 TAPS1 (reset 0x204), 19:10 TAPS2 (reset 0x3A6), 23:20 STAGES1
       (reset 10), 27:24 STAGES2 (reset 10). A write stores each STAGES field
       clamped to 2 to 10 (0 and 1 store 2, 11 to 15 store 10), and a read
       returns the stored value. Change only while no channel is active.
   * - 0x0064
     - CODE_LENGTH
     - RW
     - 1023
     - 9:0 code length L (1 to 1,023, within the epoch limits of numerics).
       Change only while no channel is active.
   * - 0x0080
     - MEAS_CTRL
     - RW
     - 0
     - 0 ENABLE. Setting it loads the latch sample from MEAS_FIRST.
   * - 0x0084
     - MEAS_PERIOD_INT
     - RW
     - 32,000,000
     - integer samples per period. While ENABLE is set, a write takes effect
       with the next MEAS_PERIOD_FRAC write (see Measurements).
   * - 0x0088
     - MEAS_PERIOD_FRAC
     - RW
     - 0
     - 15:0 fraction of a sample, in 2^-16
   * - 0x008C
     - MEAS_FIRST_LO
     - RW
     - 0
     - first latch sample, low half
   * - 0x0090
     - MEAS_FIRST_HI
     - RW
     - 0
     - first latch sample, high half
   * - 0x0094
     - MEAS_STATUS
     - RO
     - 0
     - 15:0 sequence number of the last completed latch, 22:16 measurement
       records made for it, including those that the DMA writer drops
   * - 0x0098
     - MEAS_NEXT_LO
     - RO
     - 0
     - current latch sample, low half
   * - 0x009C
     - MEAS_NEXT_HI
     - RO
     - 0
     - high half captured by the last low read
   * - 0x0100 + 0x20r
     - RING_BASE_LO
     - RW
     - 0
     - base address of ring r, 31:6 (5:0 ignored, records are 64-byte aligned)
   * - 0x0104 + 0x20r
     - RING_BASE_HI
     - RW
     - 0
     - 7:0 address bits 39:32
   * - 0x0108 + 0x20r
     - RING_CFG
     - RW
     - 0
     - 0 ENABLE, 12:8 SIZE_LOG2 (ring holds 2^SIZE_LOG2 records, 0 to 16).
       Writing it with ENABLE set copies the read index into the write index
       and starts a new enable generation (see the DMA writer). Change base
       and size only while ENABLE is 0 and BUSY is 0. SIZE_LOG2 values 17 to
       31 act as 16.
   * - 0x010C + 0x20r
     - RING_WRITE_INDEX
     - RO
     - 0
     - free-running count of records whose write response was OKAY, counted
       from the read index copied by the last enable and held from an error
       response until the restart
   * - 0x0110 + 0x20r
     - RING_READ_INDEX
     - RW
     - 0
     - free-running count of records the host has consumed
   * - 0x0114 + 0x20r
     - RING_DROPS
     - W1C
     - 0
     - records dropped because the ring was full, disabled or halted, and
       records in flight at an error response (see the DMA writer)
       (saturating; any write clears it, and a drop in the cycle of the write
       is counted after the clear)
   * - 0x0118 + 0x20r
     - RING_STATUS
     - W1C
     - 0
     - 0 HALTED (W1C restarts the ring and clears 2:1, ignored while BUSY
       is 1), 2:1 the error
       response seen, 3 BUSY (RO, a burst of the ring has been issued and not
       yet answered)
   * - 0x0180
     - IRQ_STATUS
     - W1C
     - 0
     - one bit per event, see below
   * - 0x0184
     - IRQ_ENABLE
     - RW
     - 0
     - same bits
   * - 0x01A0
     - CYCLES_LO
     - RO
     - 0
     - core cycles since reset, low half
   * - 0x01A4
     - CYCLES_HI
     - RO
     - 0
     - high half captured by the last low read
   * - 0x01A8
     - LANE_CYCLES_LO
     - RO
     - 0
     - cycles with the correlator lane's clock enabled, low half
   * - 0x01AC
     - LANE_CYCLES_HI
     - RO
     - 0
     - high half captured by the last low read
   * - 0x01C0
     - CH_ACTIVE_LO
     - RO
     - 0
     - channels 31:0 that are not idle (active, stopping or sleeping)
   * - 0x01C4
     - CH_ACTIVE_HI
     - RO
     - 0
     - channels 63:32 that are not idle
   * - 0x01C8
     - CH_STOPPED_LO
     - W1C
     - 0
     - channels 31:0 stopped by overrun or stream break
   * - 0x01CC
     - CH_STOPPED_HI
     - W1C
     - 0
     - channels 63:32 likewise
   * - 0x01D0
     - UNIT_TIMEOUT
     - W1C/RO
     - 0
     - 15:0 COUNT, unit accesses ended by the timeout (saturating, any write
       clears it), 21:17 OWED (RO), bit 16 + u set while unit u owes a late
       answer
   * - 0x0600
     - DE_CTRL
     - RW
     - 0
     - 0 ENABLE (data extraction), 13:8 MON_CHAN (channel shown in DE_MON).
       A write clears DE_MON.
   * - 0x0604
     - DE_BIT_SYNC
     - RW
     - 0x00000810
     - 7:0 COUNT, 15:8 MARGIN of the bit-sync histogram. Change only while
       DE_CTRL.ENABLE is 0.
   * - 0x0608
     - DE_MON
     - RO
     - 0
     - last complete bit of channel MON_CHAN since DE_CTRL was written:
       23:0 magnitude of the bit sum, 24 raw bit, 31 VALID
   * - 0x060C
     - DE_NAV_COUNT
     - RO
     - 0
     - navigation-bit records handed to the DMA writer, wrapping, including
       those the writer then drops

The rings are r = 0 (epoch records), 1 (measurement records) and 2 (navigation
bits).

Loop registers
~~~~~~~~~~~~~~

The loop engine answers 0x0200 to 0x03FF. Each of the four profiles p has a
block at ``0x0200 + 0x40 p``, and a channel uses the profile named by
``CH_TRACK.PROFILE`` in each record. Gains are unsigned UQ5.10. Every other
address in the range is a hole and is answered with SLVERR. The reset values
give a usable profile for 1 ms windows.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x0200 + 0x40p
     - LOOP_DLL_GAIN
     - RW
     - 2,048
     - 14:0 KD, chip/s per unit of ``tau``
   * - 0x0204 + 0x40p
     - LOOP_PLL_K1
     - RW
     - 6,523
     - 14:0 K1, Hz per unit of ``phi``
   * - 0x0208 + 0x40p
     - LOOP_PLL_K2
     - RW
     - 131
     - 14:0 K2, Hz per unit of ``phi`` and update
   * - 0x020C + 0x40p
     - LOOP_FLL_GAIN
     - RW
     - 6,523
     - 14:0 KF, Hz per unit of ``nu`` and update. 16 ASSIST: the FLL also
       drives D in PLL mode.
   * - 0x0210 + 0x40p
     - LOOP_HANDOFF_MS
     - RW
     - 0x00320190
     - 15:0 START, FLL time in ms before the handoff after a start or a loss
       of lock (reset 400). 31:16 WAKE, the same after a wake (reset 50).
   * - 0x0214 + 0x40p
     - LOOP_LOCK
     - RW
     - 0x00146060
     - 7:0 PLL_THRESHOLD, 15:8 FLL_THRESHOLD (both in units of 2^-8 of
       ``|phi|`` and ``|nu|``, reset 96), 20:16 COUNT (reset 20)
   * - 0x0218 + 0x40p
     - LOOP_CN0
     - RW
     - 3
     - 2:0 SHIFT, smoothing of the C/N0 estimate
   * - 0x0300
     - LOOP_IF
     - RW
     - 0
     - intermediate frequency, signed, 1/256 Hz
   * - 0x0304
     - LOOP_CODE_FREQ
     - RW
     - 261,888,000
     - nominal code frequency, unsigned, 1/256 chip/s (reset 1.023 MHz)
   * - 0x0308
     - LOOP_LOL_LO
     - W1C
     - 0
     - channels 31:0 that lost PLL lock
   * - 0x030C
     - LOOP_LOL_HI
     - W1C
     - 0
     - channels 63:32 likewise

A register write takes effect for records that reach the loop filters after
it, and which record in flight sees it first is not defined. So change a
profile only while no closed-loop channel uses it, and ``LOOP_IF`` and
``LOOP_CODE_FREQ`` only while no closed-loop channel is active.
``LOOP_IF`` is also read when a channel starts (see :doc:`numerics`). A
channel's ``LOOP_LOL`` bit is cleared when the channel is started, and a loss
of lock in the same cycle as a host write of one to its bit leaves it set.
A start never meets a loss of lock of the previous run, because a channel
becomes idle only after its last record has been acknowledged, which is after
that record has set ``LOOP_LOL``.

The data-extraction registers 0x0600 to 0x06FF are described in
:doc:`navigation`. Every other address in that range holds no register, and
``DE_CTRL.ENABLE`` applies to records that reach the unit after the write
response.

Acquisition registers
~~~~~~~~~~~~~~~~~~~~~

The acquisition engine of :doc:`acquisition` has its registers at 0x0400 to
0x04FF, and an address in that range that holds no register is answered with
SLVERR. The settings at 0x0404 to 0x0428 are static: a write to one of them
while ``ACQ_CTRL.BUSY`` is set is answered with SLVERR and changes nothing.
Results stay as they are until the next search that sets them.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields and side effects
   * - 0x0400
     - ACQ_CTRL
     - see fields
     - 0
     - 0 START (WO, write 1 to start a search), 1 BUSY (RO), 3 HANDOFF (RW,
       kept as it was by a write while busy), 4 ABORT (WO, write 1 to abort).
       When START and ABORT are written together, only ABORT acts.
   * - 0x0404
     - ACQ_CODE
     - RW
     - 0
     - 9:0 SEED1, 19:10 SEED2, 20 CODE_SOURCE (0 LFSR, 1 code memory),
       24:21 CODE_SLOT
   * - 0x0408
     - ACQ_CENTER_FREQ
     - RW
     - 0
     - carrier frequency of the search centre (IF plus Doppler), signed,
       1/256 Hz
   * - 0x040C
     - ACQ_BIN_STEP
     - RW
     - 128,000
     - bin spacing, unsigned, 1/256 Hz (the reset value is 500 Hz)
   * - 0x0410
     - ACQ_SEARCH
     - RW
     - 0x00010140
     - 6:0 BINS (1 to 64), 12:8 COHERENT in ms (1 to 20), 20:16 DWELLS
       (1 to 20), with COHERENT × DWELLS at most 20
   * - 0x0414
     - ACQ_SNAPSHOT_LO
     - RW
     - 0
     - snapshot start sample, low half, 31:4 (3:0 read as 0). 0 in both
       halves starts at the next block.
   * - 0x0418
     - ACQ_SNAPSHOT_HI
     - RW
     - 0
     - snapshot start sample, high half
   * - 0x041C
     - ACQ_THRESHOLD
     - RW
     - 0x0180
     - 15:0 peak-to-second-peak ratio, 8 fraction bits
   * - 0x0420
     - ACQ_HANDOFF_CHAN
     - RW
     - 0
     - 5:0 channel started by a hand-off
   * - 0x0424
     - ACQ_CODE_FREQ
     - RW
     - 261,888,000
     - code frequency written into the channel by a hand-off, unsigned,
       1/256 chip/s (the reset value is 1.023 MHz)
   * - 0x0428
     - ACQ_REQUANT
     - RW
     - 12
     - 11:0 magnitude threshold T of the 2-bit requantizer
   * - 0x042C
     - ACQ_HANDOFF_BLOCK
     - RO
     - 0
     - start block B of the last hand-off, taken or refused, low 32 bits
   * - 0x0430
     - ACQ_PEAK_LO
     - RO
     - 0
     - peak value, bits 31:0
   * - 0x0434
     - ACQ_PEAK_HI
     - RO
     - 0
     - 7:0 peak value bits 39:32, captured by the last read of ACQ_PEAK_LO
   * - 0x0438
     - ACQ_PEAK_PHASE
     - RO
     - 0
     - 10:0 code phase of the peak in half chips, 26:16 code phase of the
       second peak
   * - 0x043C
     - ACQ_PEAK_BIN
     - RO
     - 0
     - 5:0 bin of the peak, 21:16 bin of the second peak
   * - 0x0440
     - ACQ_SECOND_LO
     - RO
     - 0
     - second peak value, bits 31:0
   * - 0x0444
     - ACQ_SECOND_HI
     - RO
     - 0
     - 7:0 second peak value bits 39:32, captured by the last read of
       ACQ_SECOND_LO
   * - 0x0448
     - ACQ_STATUS
     - RO
     - 0
     - 0 DONE, 1 FOUND, 2 HANDED_OFF, 3 HANDOFF_REFUSED, 4 START_REFUSED,
       7:5 ERROR (0 none, 1 ABORTED, 2 STREAM_BREAK, 3 OVERRUN, 4 BAD_CONFIG).
       An accepted start clears every bit.
   * - 0x044C
     - ACQ_CYCLES
     - RO
     - 0
     - core cycles of the last search, from the start to DONE
   * - 0x0450
     - ACQ_START_LO
     - RO
     - 0
     - snapshot start sample S0 of the last search, low half
   * - 0x0454
     - ACQ_START_HI
     - RO
     - 0
     - high half, captured by the last read of ACQ_START_LO

A register request reaches the unit one or more cycles after the AXI4-Lite
access is accepted, and the unit answers in the next cycle. The abort bound of
:doc:`acquisition` counts from the cycle in which the request reaches the
unit.

Rate switch and power registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rate switch and power control are described in :doc:`power`. Every other
address in their ranges holds no register. Limits given with a field are the
caller's to keep; the hardware does not check them.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields and side effects
   * - 0x00C0
     - RS_CTRL
     - RW
     - 0
     - 0 ARM (write 1 to arm, SLVERR while ARMED), 1 ARMED (RO), 2 DONE
       (W1C), 3 CANCELLED (W1C), 4 STROBED (RO, the front end was told to
       switch and the switch has not completed)
   * - 0x00C4
     - RS_RATE_K
     - RW
     - 0
     - 2^32/fs of the new rate, UQ12.20
   * - 0x00C8
     - RS_RATIO
     - RW
     - 0
     - new rate over old rate, UQ8.24
   * - 0x00CC
     - RS_PERIOD_INT
     - RW
     - 0
     - measurement period at the new rate, integer samples
   * - 0x00D0
     - RS_PERIOD_FRAC
     - RW
     - 0
     - 15:0 its fraction in 2^-16
   * - 0x00D4
     - RS_CORE_RATIO
     - RW
     - 0
     - new-rate samples per core cycle, UQ0.32
   * - 0x00D8
     - RS_BLOCK
     - RO
     - 0
     - switch block B of the last switch, low 32 bits
   * - 0x00DC
     - RS_DEAD
     - RO
     - 0
     - dead interval D of the last switch in new-rate samples, UQ24.8
   * - 0x00E0
     - RS_INC_SCALE
     - RW
     - 0
     - old rate over new rate, UQ8.24, applied to every increment
   * - 0x00E4
     - RS_CYCLES
     - RO
     - 0
     - core cycles M between the last old and the first new sample

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields and side effects
   * - 0x0500
     - PWR_CTRL
     - RW
     - 0
     - 0 DUTY_ENABLE, 1 FORCE_CLOCKS, 2 STATS_CLEAR (write 1 clears the
       statistics, reads 0)
   * - 0x0504
     - PWR_ON_BLOCKS
     - RW
     - 100
     - 20:0 on time in blocks, 1 to 2^20
   * - 0x0508
     - PWR_OFF_BLOCKS
     - RW
     - 890
     - 20:0 front-end off time in blocks, 1 to 2^20
   * - 0x050C
     - PWR_STATUS
     - RO
     - 0
     - 1:0 STATE (0 on, 1 sleep, 2 off, 3 wake)
   * - 0x0510
     - PWR_WAKE_BLOCKS
     - RW
     - 10
     - 7:0 front-end settling time in blocks, 1 to 255
   * - 0x0514
     - PWR_LATCH_GUARD
     - RW
     - 67,584
     - guard G around each off interval, samples
   * - 0x0518
     - PWR_OFF_BLOCK
     - RO
     - 0
     - Boff of the last off interval decided
   * - 0x051C
     - PWR_WAKE_BLOCK
     - RO
     - 0
     - W of the last off interval decided
   * - 0x0520 + 8u (u = 0 to 6), 0x0528 + 8u (u = 7 to 10)
     - PWR_COUNT_LO
     - RO
     - 0
     - counter u, low half: 0 core cycles, 1 lane, 2 acquisition,
       3 loop engine, 4 data extraction, 5 measurement, 6 DMA writer,
       7 scheduler, 8 sample ring, 9 AGC statistics, 10 host channel windows
       (cycles with the unit's clock enabled)
   * - 0x0524 + 8u (u = 0 to 6), 0x052C + 8u (u = 7 to 10)
     - PWR_COUNT_HI
     - RO
     - 0
     - high half captured by the last low read
   * - 0x0558
     - PWR_ON_COUNT
     - RO
     - 0
     - blocks started with ``fe_enable_o`` high
   * - 0x055C
     - PWR_OFF_COUNT
     - RO
     - 0
     - blocks started with ``fe_enable_o`` low

``CODE_LFSR`` resets to the GPS C/A generator.

Interrupts
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bit
     - name
     - set when
   * - 0
     - CHAN_STOP
     - a channel stops for any cause other than a host stop
   * - 1
     - STREAM_BREAK
     - a stream break is raised
   * - 2
     - MEAS_DONE
     - a measurement latch completes
   * - 3
     - RING_FULL
     - a record is dropped because its ring is full
   * - 4
     - RING_ERROR
     - a ring halts on an error response
   * - 5
     - AGC
     - an AGC window completes
   * - 6
     - ACQ_DONE
     - an acquisition search ends (``ACQ_STATUS.DONE`` is set)
   * - 7
     - LOSS_OF_LOCK
     - a closed-loop channel loses PLL lock (see ``LOOP_LOL``)
   * - 8
     - REFUSED
     - a start is refused
   * - 9
     - FRAME_SYNC
     - a channel's frame sync is declared (see :doc:`navigation`)
   * - 10
     - FRAME_LOSS
     - a channel's frame sync is lost while it runs (see :doc:`navigation`)
   * - 11
     - RATE_SWITCH
     - a rate switch completes (``RS_CTRL.DONE`` is set)
   * - 12
     - WAKE
     - an off interval ends: every sleeping channel has been propagated
   * - 13
     - UNIT_TIMEOUT
     - a unit access is ended by the timeout (see ``UNIT_TIMEOUT``)

An event in the same cycle as a write of one to its bit leaves the bit set.
``irq_o`` is a flop behind ``IRQ_STATUS`` and ``IRQ_ENABLE``. It follows a
write of either register in the cycle after the write's BVALID is first
asserted, and an event one cycle after the event has set its status bit.

Channel windows
~~~~~~~~~~~~~~~

Channel c has 64 bytes at ``0x1000 + 0x40 * c``, and every field resets to 0.
Fields marked static can only be written while the channel is idle; a write to
a static field of a channel that is not idle is answered with SLVERR and
changes nothing.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields and side effects
   * - 0x00
     - CH_CMD
     - WO
     - 1:0 command: 1 start, 2 stop, 0 and 3 do nothing
   * - 0x04
     - CH_STATUS
     - RO
     - 1:0 STATE, 3:2 GEN, 6:4 CAUSE of the last stop (0 none, 1 host,
       2 overrun, 3 stream break), 7 REFUSED, 8 SPACING_REFUSED. Bits 7 and 8
       clear at the next accepted start.
   * - 0x08
     - CH_CFG
     - RW static
     - 0 CODE_SOURCE (0 LFSR, 1 code memory), 4:1 CODE_SLOT, 5 OPEN_LOOP
   * - 0x0C
     - CH_TRACK
     - RW
     - 2:0 SPACING, 7:3 INT_LEN (milliseconds minus 1), 9:8 PROFILE,
       15 AT_EPOCH, 31:16 APPLY_EPOCH. Without AT_EPOCH the setting is read
       when the scheduler picks a block, which is after all the block's
       samples are written, and applied at the next prompt boundary. With
       AT_EPOCH it applies at prompt boundary APPLY_EPOCH (see below).
   * - 0x10
     - CH_SEEDS
     - RW static
     - 9:0 SEED1, 19:10 SEED2
   * - 0x14
     - CH_START_BLOCK
     - RW static
     - first block of the channel (low 32 bits of the block number)
   * - 0x18
     - CH_CODE_CHIP
     - RW static
     - 9:0 start chip index
   * - 0x1C
     - CH_CODE_FRAC
     - RW static
     - start chip fraction
   * - 0x20
     - CH_CARR_PHASE
     - RW static
     - start carrier phase
   * - 0x24
     - CH_CARR_FREQ
     - RW static
     - carrier frequency, signed, 1/256 Hz (IF plus Doppler)
   * - 0x28
     - CH_CODE_FREQ
     - RW static
     - code frequency, unsigned, 1/256 chip/s
   * - 0x2C
     - CH_OL_CODE_INC
     - RW
     - open-loop code increment
   * - 0x30
     - CH_OL_CARR_INC
     - RW
     - open-loop carrier increment
   * - 0x34
     - CH_OL_EPOCH
     - RW
     - 15:0 epoch from which the open-loop increments apply. A write arms
       the update with CH_OL_CODE_INC and CH_OL_CARR_INC as they stand at the
       write, and later writes of those two wait for the next CH_OL_EPOCH
       write.
   * - 0x38
     - CH_EPOCH
     - RO
     - 15:0 last acknowledged epoch of the current generation. After a
       start it keeps the value of the previous run until the first
       acknowledgement of the new one.
   * - 0x3C
     - CH_DATA
     - RO
     - 0 BIT_SYNC, 5:1 EDGE (bit edge position in ms, ``edge_pos`` of the
       latest record), 6 FRAME_SYNC, 7 INVERTED. Reads 0 while the channel is
       idle.

A ``CH_TRACK`` write with AT_EPOCH set leaves the setting in force unchanged
and holds the new one as pending with its epoch e. A block whose prompt
boundary m has ``(m - e) mod 2^16 < 2^15`` takes the pending setting, and any
earlier block the one in force. When the loop engine acknowledges a record with
an epoch at or after e, the pending setting becomes the one in force. So the
change takes effect exactly at boundary e, provided the write is answered before
the channel's block holding boundary e starts. Tests write at least three
epochs ahead. A later write of either kind replaces a pending setting that has
not yet been put in force, so software writes the next setting of a channel
only after ``CH_EPOCH`` has reached e. A start takes the latest written setting
as the one in force. A read of ``CH_TRACK`` returns the latest setting written in bits 9:0,
and AT_EPOCH and APPLY_EPOCH read as 0.

The code memory window is 0x2000 to 0x27FF: 256 words of 64 bits, each as a
low half at ``0x2000 + 8w`` and a high half at ``+4``. A write of the low half
is held in a staging register, and a write of the high half writes the whole
word with the last accepted low half. Reads return the stored word. Any
access while a channel with ``CODE_SOURCE`` = 1 is not idle is answered with
SLVERR. A refused write of either half leaves the staging register as it was,
so when a hand-off or a start makes the high half of a word fail, a later
high-half write stores the low half written before it. Software writes both
halves again after a refusal.

Where requests meet
~~~~~~~~~~~~~~~~~~~

Where two requests can meet on one register or resource, the outcome is given
below. "In no fixed order" means that either outcome can be seen and both are
correct.

Status bits and counters
^^^^^^^^^^^^^^^^^^^^^^^^

- When a host write and a hardware update meet on one register in one cycle,
  the hardware event wins for W1C status bits, so the bit stays set. Only the
  host writes ``RING_READ_INDEX``.
- A read of a 32-bit counter that the host cannot write, in the cycle in which
  it steps, returns the old or the new value, in no fixed order.
- A count in the cycle of a ``PWR_CTRL.STATS_CLEAR`` write is lost, so every
  statistics counter reads from 0 after the clear. The clear also empties the
  captured high halves, so a ``PWR_COUNT_HI`` read after it returns 0 even
  when the low half was read before the clear.
- A bit of channel ``MON_CHAN`` that completes in the cycle of a ``DE_CTRL`` write is
  not shown in ``DE_MON``.

Record rings
^^^^^^^^^^^^

- A record that meets a ``RING_READ_INDEX`` write which frees a slot of a full
  ring is written or dropped, in no fixed order.
- ``RING_READ_INDEX`` must lie between ``RING_WRITE_INDEX`` - 2^SIZE_LOG2 and
  ``RING_WRITE_INDEX`` (modulo 2^32). The full test compares for equality, so
  with any other value the ring is never seen as full and records overwrite
  slots that the host has not read.
- Software writes ``RING_BASE_LO``, ``RING_BASE_HI`` and a new SIZE_LOG2 only
  while ENABLE is 0 and BUSY is 0. The ``RING_CFG`` write that sets ENABLE may
  carry the new SIZE_LOG2 when it is written in that state. A burst reads base
  and size during the cycles after it is issued, so a change while BUSY is 1
  can send a burst to an address of neither layout.
- Clearing ``RING_CFG.ENABLE`` does not recall bursts already issued. Their
  OKAY responses still advance the write index until an error response halts
  the ring.
- Writing ``RING_CFG`` with ENABLE set while BUSY is 1 is allowed and keeps
  the write index exact. Every burst of the ring in flight at the write
  becomes an old burst, and a response in the cycle of the write is the
  response of an old burst. Old bursts complete as described under the DMA
  writer: their records reach memory, their OKAY responses do not move the
  write index, and an error response halts the ring. BUSY stays 1 until the
  last old and new burst has been answered.
- A response in the cycle of a ``RING_STATUS`` write that would restart the
  ring finds BUSY at 1, so the write is ignored. An error response there sets
  bits 2:1 to the new response and sets ``IRQ_STATUS.RING_ERROR`` again.

Channel commands and windows
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

- Start and stop of one channel arrive one at a time through ``CH_CMD``, so they
  are ordered by the AXI4-Lite port. A stop in the same cycle as an overrun of
  that channel gives cause ``OVERRUN``.
- A host stop and a stream break in one cycle give cause ``STREAM_BREAK``, and
  so do an overrun and a stream break in one cycle.
- ``CH_STATUS.CAUSE`` keeps the cause of the last stop until the next stop.
- A start that reaches the scheduler in the cycle in which a stream break is
  raised is refused.
- A start that meets the cycle in which its channel becomes idle is taken or
  refused, in no fixed order.
- A start that meets the cycle in which ``RS_CTRL.ARMED`` clears is taken or
  refused, in no fixed order.
- A start with its first block before W that meets the end of WAKE, or the
  entry to OFF, gives the same records on either side of it (:doc:`power`).
- A static window write that meets the cycle in which its channel becomes
  idle is applied (OKAY) or refused (SLVERR, nothing changed), in no fixed
  order.
- A ``CH_TRACK`` write that meets the acknowledgement which puts the pending
  setting in force is applied after it. The pending setting goes in force, and
  the write then replaces it (AT_EPOCH clear) or becomes the new pending
  setting (AT_EPOCH set).
- A ``CH_OL_EPOCH`` write replaces an armed update that has not yet been
  applied, so only the later increments and epoch are used. An epoch that has
  already passed, by less than 2^15 epochs, applies at the next boundary whose
  block has not started (:doc:`numerics`).
- A ``CH_OL_EPOCH`` write that meets the acknowledgement which applies the
  armed update either replaces that update or is armed after it has applied,
  in no fixed order.
- A channel that is stopped while it waits for its rescale no longer holds the
  rate switch, which completes without it. Its context is not used again
  before its next start.
- The scheduler reads a channel's window (``CH_CFG``, ``CH_SEEDS`` and
  ``CH_TRACK``) once for every block it picks. A window write is seen by every
  pick whose read comes after the write's response (BVALID) is sent, and by no
  pick whose read came before the write's address and data handshake. A pick
  whose read falls between the two sees either the old or the new value of
  the register, in no fixed order, but never part of each. For example, a
  ``CH_TRACK`` write answered in cycle t is taken by every block picked from
  cycle t on, even when the same channel is picked for two blocks in a row.
  A read of a window register returns the latest value written, and
  ``CH_TRACK`` reads as described under the channel windows.

Acquisition requests
^^^^^^^^^^^^^^^^^^^^

- An acquisition hand-off waits for the request in progress to be answered.
  A hand-off and a request waiting together are served hand-off first.
- An ``ACQ_CTRL`` ABORT that meets the end of a search, or the offer of its
  hand-off, either ends the search with ``ABORTED`` or is ignored, in no fixed
  order. Either way the search ends with exactly one ``DONE`` and one
  ``ACQ_DONE``, and a hand-off once offered goes ahead.
- A START that meets the end of a search is refused (``START_REFUSED``) or
  taken, in no fixed order. A START that is taken clears ``ACQ_STATUS`` as
  every accepted start does, also in the cycle in which the search before it
  ends.
- A static setting write that meets the end of a search is applied or
  answered with SLVERR, in no fixed order.

Rate switch, measurement and power
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

- A switch uses the ``RS_*`` constants held when its ARM is written. A write
  while ``ARMED`` is set is kept for the next switch and changes nothing in
  the running one.
- An ARM that reaches the unit in the cycle in which the switch completes or
  is cancelled is answered with SLVERR, because ``ARMED`` is still set in that
  cycle.
- A stream break in the cycle of the commit leaves the switch committed.
  ``DONE`` is set and ``CANCELLED`` is not, and the break stops the channels as
  usual.
- The commit writes ``FE_RATE_K``, ``MEAS_PERIOD_INT`` and
  ``MEAS_PERIOD_FRAC`` even over a host write in the same cycle, so the
  committed values are kept, and it ends a hold left by a ``MEAS_PERIOD_INT``
  write. Software must not write these registers while ``ARMED`` is set.
- A write that sets ``MEAS_CTRL.ENABLE`` loads the latch from ``MEAS_FIRST``
  also while the latch runs and in the cycle in which it advances. A latch that
  has advanced and not yet completed is then abandoned. It never sets
  ``MEAS_STATUS`` or ``MEAS_DONE``, although its records can still reach
  ring 1. Channels that took a latch before the load still write its
  measurement records to ring 1, with that latch's sample and sequence
  number, and no latch counts them, however many loads and advances come
  between a channel's latch sample and its record. A load leaves
  ``MEAS_STATUS`` as it is, and a latch that completes in the cycle of the
  load still sets ``MEAS_STATUS`` and ``MEAS_DONE``.
- A channel holds at most one pending measurement record, from the latch sample
  it passes until its marked record has been joined into the measurement
  record. Software must not load the latch so that any of its latch samples,
  ``MEAS_FIRST`` or one that it advances to, lies less than 131,072 samples
  (the minimum period) after the sample of an earlier latch that the writer has
  reached (``SAMPLE_INDEX``). This matters also when ``MEAS_FIRST`` lies before
  such a sample: a ``MEAS_FIRST`` that the writer is already 67,584 samples
  past advances at once, so the first latch sample that channels can take is a
  later one. The latch samples of one load lie at least the minimum period
  apart, so only the first of them at or after an earlier latch sample can
  break the rule. Then no channel reaches a latch sample while it holds a
  record. If a load breaks the rule, a channel that reaches the new latch
  sample while it holds a record does not take the new latch: no epoch record
  of the channel carries ``LATCH_MARKER`` for it, the channel writes no
  measurement record of it, and the latch completes without it. That is always
  so when the channel reaches the new latch sample in or before the block in
  which the lane posts the marked record of the latch it holds. In a later
  block it depends on how long that record takes through the loop engine and
  data extraction. An epoch record carries ``LATCH_MARKER`` exactly when a
  measurement record is joined from it.
- Clearing ``MEAS_CTRL.ENABLE`` stops the latch where it is. It no longer
  advances and no further channel takes it. A latch that has already advanced
  still completes and sets ``MEAS_STATUS`` and ``MEAS_DONE``. Channels that
  took the current latch before the clear still write their measurement
  records to ring 1, but that latch never completes.
- ``MEAS_FIRST`` is read only when ENABLE is set. ``MEAS_PERIOD_INT`` and
  ``MEAS_PERIOD_FRAC`` are copied together in the cycle of every load and
  advance (see Measurements). A write applied in that cycle is not copied, so
  that latch gets the old period whole and the new one is copied at the next
  advance. This holds for a ``MEAS_PERIOD_FRAC`` write that ends a hold too.
- ``PWR_ON_BLOCKS`` is read when an on interval begins, and
  ``PWR_OFF_BLOCKS``, ``PWR_WAKE_BLOCKS`` and ``PWR_LATCH_GUARD`` when an off
  interval is decided. A write takes effect from the next such point, and a
  write that meets one gives the old or the new value, in no fixed order.
- Setting ``PWR_CTRL.DUTY_ENABLE`` again before a running off interval has
  ended changes nothing in that interval. It runs to its end, and the next on
  interval starts at its wake block W as after any off interval.
- Clearing ``DUTY_ENABLE`` also lets a running off interval run to its end. A
  clear that meets the decision at ``Bc`` either lets that off interval start
  or keeps the sequencer in ON, in no fixed order.

Register port
^^^^^^^^^^^^^

- The AXI4-Lite port handles one request at a time. Write and read requests
  waiting together are taken alternately, starting with the write after a
  core reset. The alternation belongs to these contests alone and is kept
  across idle periods and single requests, so after a contest won by the
  write, the next contest goes to the read however late it comes.
- A unit answer in the 64th cycle after its request is taken as usual. The
  timeout ends the access only when that cycle has passed without one.
- The late answer of a unit may arrive while another access is in progress,
  including an access to another unit that answers in the same cycle. It is
  dropped, and the other access is answered as usual.
- An access to a unit that meets the cycle in which that unit's late answer
  arrives is refused (SLVERR, not sent) or sent to the unit, in no fixed
  order. Either way the late answer is dropped, and an access that is sent is
  answered by its own answer.
- Several units can owe an answer at the same time, each with its own
  ``OWED`` bit.

Records
-------

Every record is 64 bytes, eight little-endian 64-bit beats. Beat 0 bits 7:0 is
the record type. Unused bits are 0.

Epoch record (ring 0, type 1)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - beat
     - bits
     - field
   * - 0
     - 7:0
     - type = 1
   * - 0
     - 13:8
     - channel
   * - 0
     - 17:16
     - generation
   * - 0
     - 18
     - CFG_CHANGED
   * - 0
     - 19
     - LATCH_MARKER
   * - 0
     - 21:20
     - loop mode (0 open loop, 1 FLL, 2 PLL)
   * - 0
     - 22
     - lock
   * - 0
     - 47:32
     - epoch number n
   * - 0
     - 63:48
     - C/N0 estimate ``mu`` of :doc:`numerics` (0 in open loop and until the
       first complete cell)
   * - 1
     - 31:0, 63:32
     - early I, early Q (sign-extended 20-bit sums)
   * - 2
     - 31:0, 63:32
     - prompt I, prompt Q
   * - 3
     - 31:0, 63:32
     - late I, late Q
   * - 4
     - 2:0, 7:3, 9:8
     - spacing, integration length, profile in force for this epoch's prompt tap
   * - 4
     - 10
     - UPDATE: this record ended a window and wrote the rate table
   * - 4
     - 11
     - NU_VALID: the FLL discriminator of this window is valid
   * - 4
     - 12, 13
     - FLL and PLL lock flags after this record
   * - 4
     - 14
     - LOSS_OF_LOCK: this record lost PLL lock
   * - 4
     - 15
     - BIT_SYNC: bit sync is in force after this record
   * - 4
     - 20:16
     - grid position b
   * - 4
     - 25:21, 30:26
     - PLL and FLL lock counters after this record
   * - 4
     - 31
     - wake flag after this record
   * - 4
     - 63:32
     - carrier frequency of the update (1/256 Hz), 0 without UPDATE
   * - 5
     - 31:0
     - code increment in the rate table after this record
   * - 5
     - 63:32
     - carrier increment in the rate table after this record
   * - 6
     - 15:0, 31:16
     - DLL ``tau`` and PLL ``phi`` of the update, 0 without UPDATE
   * - 6
     - 47:32
     - FLL ``nu``, 0 unless NU_VALID
   * - 6
     - 63:48
     - C/N0 ratio ``q`` of the cell that this record completed, 0 otherwise
   * - 7
     - 31:0
     - Doppler state D after this record (Q16.16 Hz)
   * - 7
     - 63:32
     - code frequency of the update (1/256 chip/s), 0 without UPDATE

The loop fields are defined in :doc:`numerics`. In open loop every field of
beat 0 bits 22:20 and 63:48, beat 4 bits 63:10, and beats 6 and 7 is 0.

Measurement record (ring 1, type 2)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - beat
     - bits
     - field
   * - 0
     - 7:0
     - type = 2
   * - 0
     - 13:8
     - channel
   * - 0
     - 17:16
     - generation
   * - 0
     - 21:20
     - loop mode of the marked record
   * - 0
     - 22
     - lock of the marked record
   * - 0
     - 47:32
     - latch sequence number (0 for the first latch after enable)
   * - 0
     - 63:48
     - C/N0 of the marked record
   * - 1
     - 63:0
     - latch sample index S
   * - 2
     - 9:0, 63:32
     - code chip index and code fraction at S
   * - 3
     - 15:0
     - prompt epoch index at S
   * - 3
     - 47:32
     - epoch number of the marked record
   * - 4
     - 31:0, 63:32
     - carrier phase and carrier cycles at S
   * - 5
     - 31:0, 63:32
     - code increment and carrier increment in force at S
   * - 6, 7
     - 
     - data-extraction fields of the marked record, as in the table below

Data-extraction fields of the measurement record
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These are the fields that data extraction holds for the channel after the
record's epoch (see :doc:`navigation`). All are 0 while ``DE_CTRL.ENABLE`` is
0.

.. list-table::
   :header-rows: 1

   * - beat
     - bits
     - field
   * - 6
     - 15:0
     - BIT_COUNT, bit number k within the subframe (0 to 299) with frame sync,
       else 0
   * - 6
     - 20:16
     - BIT_EPOCH, epoch j within the bit (0 to 19) with bit sync, else 0
   * - 6
     - 24
     - BIT_SYNC
   * - 6
     - 25
     - FRAME_SYNC
   * - 6
     - 26
     - INVERTED (frame sync found the preamble inverted)
   * - 7
     - 16:0
     - TOW count of the HOW word of the record's subframe with frame sync,
       else 0

Navigation-bit record (ring 2, type 3)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Data extraction writes these records when ``DE_CTRL.ENABLE`` is set. When a
record is written and which bits it holds is described in :doc:`navigation`.

.. list-table::
   :header-rows: 1

   * - beat
     - bits
     - field
   * - 0
     - 7:0
     - type = 3
   * - 0
     - 13:8
     - channel
   * - 0
     - 17:16
     - generation
   * - 0
     - 18
     - bit sync
   * - 0
     - 19
     - frame sync
   * - 0
     - 20
     - inverted polarity
   * - 0
     - 30:24
     - number of bits in beat 1 (1 to 64)
   * - 0
     - 47:32
     - epoch number of the first bit's first epoch
   * - 1
     - 63:0
     - navigation bits, the earliest in bit 0, polarity already corrected
   * - 2
     - 16:0
     - TOW count of the subframe of the last bit with frame sync, else 0
   * - 3 to 7
     - 
     - 0

DMA writer
----------

Each record is written as one INCR burst of eight 64-bit beats (``awlen`` 7,
``awsize`` 3, ``awburst`` 1, all strobes set, ``awcache`` 0b0011, ``awprot`` 0)
to ``base + 64 * (write index mod size)``, which is 64-byte aligned and never
crosses 4 KB. Up to four bursts are outstanding. ``bready`` is low except while
a burst is pending, from a few cycles before its AW handshake until its write
response. ``awid`` is the ring number.
Records of one ring are written and completed in order; rings are served
round-robin.

- A ring's write index advances when the write response of its record is OKAY,
  the record was issued after the last enable, and the ring is not halted.
- A record for a ring that is disabled, halted, or full (write index plus
  bursts of the current generation in flight minus read index equal to the
  size) is dropped and counted, and a full ring sets ``IRQ_STATUS.RING_FULL``.
- A SLVERR or DECERR response halts the ring: ``RING_STATUS.HALTED`` and the
  response code are set, ``IRQ_STATUS.RING_ERROR`` is set, and later records
  for the ring are dropped until the host restarts it. The write index stays
  where it is until the restart, so it ends at the slot of the first record
  that failed. Bursts already issued complete normally and write their
  records, but no response moves the write index while the ring is halted.
  Every record of the current generation in flight at the error, the failed
  one included, is counted in ``RING_DROPS`` when its response arrives, or at
  an enable written before that, because the write index never covers it.
  Every error response, also one while the ring is halted, sets bits 2:1 of
  ``RING_STATUS`` to its response and sets ``IRQ_STATUS.RING_ERROR``.
- Writing 1 to ``HALTED`` restarts the ring only while ``BUSY`` reads 0. A
  write while a burst of the ring is in flight is ignored, so software drains
  the ring before it restarts it. The first record after the restart goes to
  the slot of the write index, which is the slot of the failed record.

For example, with read index 32 and bursts for slots 32 to 35 in flight, a
SLVERR for slot 32 followed by three OKAY responses leaves ``RING_WRITE_INDEX``
at 32 and has added 4 to ``RING_DROPS`` by the time BUSY reads 0. Slots 33 to 35 hold records that the write
index never covers. After BUSY reads 0 the host restarts the ring, and the
next record goes to slot 32. So the slots from the read index up to the write
index always hold records whose writes were OKAY, and no restart sends a
record to a slot whose burst is still in flight.

A burst is in flight from the cycle in which the writer decides to write its
record, at least two cycles before the AW handshake, until its write response
is taken (BVALID and BREADY). ``RING_STATUS.BUSY`` is 1 while any burst of the
ring is in flight and 0 from the cycle after the last write response.

Enabling and disabling a ring
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every write of ``RING_CFG`` with ENABLE set starts a new enable generation of
the ring. The write index takes the value of ``RING_READ_INDEX``, and the next
record of the ring goes to ``base + 64 * (read index mod size)``. Bursts
issued before the write are old bursts. They are not recalled: each one still
writes its record to the slot chosen when it was issued, but its OKAY response
never moves the write index, and it does not count toward the full test of the
new generation. An error response of an old burst halts the ring as any other
error response does (HALTED, the response code and ``IRQ_STATUS.RING_ERROR``
are set, and the write index is unchanged), because the fault is likely to
hit the new generation too.

After an enable, ``RING_WRITE_INDEX`` therefore reads the read index that was
copied plus the number of OKAY responses of records issued after the enable
and before any error response, whether or not bursts were in flight at the
write. For example, with read
index 10 and two bursts in flight at the enable, the write index reads 10 until
the first record issued after the enable is answered, and then 11, whatever
the two old bursts return.

Old and new bursts can write the same slot, since the new generation starts at
the read index. The writer issues them on one AW channel with the same
``awid``, old first, so the interconnect, which keeps writes of one ID in
order, leaves the new record in memory.

A ring whose ENABLE is cleared drops and counts every later record. The
bursts in flight at the disable write their records to memory, and their OKAY
responses advance the write index as long as no enable has been written since.
To drain a ring, software clears ENABLE, waits until BUSY reads 0, and then
reads ``RING_WRITE_INDEX``, which now covers every record that reached memory
before the first error response, if any.
If it enables the ring again before BUSY reads 0, the records still in flight
reach memory but are never counted.

Ring 0 takes every epoch record, ring 1 every measurement record and ring 2
every navigation-bit record. Records come from a bounded buffer per ring in
front of the writer. When the buffer is
full a new record is dropped and counted in the drops of its ring, so the
tracking path never stalls. Such a drop does not set ``IRQ_STATUS.RING_FULL``,
and neither does a drop for a disabled or halted ring.

Resets
------

``core_rst_ni`` alone resets every core unit: all channels become idle, the
sample index and counters return to zero, registers to their reset values, and
the sample FIFO is held clear. No AXI port accepts or issues a transfer while
the core is in reset or in the first cycle after it, and every AXI valid and
ready output is low during reset. Outstanding DMA bursts are abandoned, and the interconnect must
be reset with the core. The front-end port counts the samples it cannot pass
as lost.

``fe_rst_ni`` alone resets capture and, through a handshake between the two
sides, clears the sample FIFO. The core side never sees the front-end reset
asynchronously; it takes the clear synchronously, so the ring pointer and the
sample index keep their relation. The core raises a stream break, which stops
every channel. When both sides have acknowledged the clear and both resets
have ended, the FIFO restarts with empty pointers on both sides, the front end
starts packing a new word, and the core starts a new block (see the time base).
