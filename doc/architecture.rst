Architecture
============

Mesolite-GNSS writes raw L1 samples once into a 2 ms ring in SRAM and lets a
single correlator lane work through that ring one 1,024-sample block at a time.
For each block the scheduler swaps in the context of the channel with the
earliest deadline, so 64 channels share one lane. Every 1 ms code epoch the
lane posts the channel's early, prompt and late sums to a shared loop engine,
which closes the code and carrier loops and writes the channel's new NCO rates
into a rate table that the lane reads at a later prompt epoch. Data extraction
follows every record for bit and frame sync, and an acquisition engine
searches a snapshot of the same ring. Records leave through a DMA writer into
rings in system memory. Everything after the sample capture runs on the core
clock.

::

   fe_clk domain            core_clk domain (450 MHz)
  +-----------+  async   +--------+  word/cycle  +-----------+  16 samples/cycle  +-------------+
  | msl_fe_   |==FIFO===>| msl_   |=============>| msl_sched |====== job =======>| msl_corr_   |
  | port      |  72-bit  | sample |              | contexts  |<=== write-back ===| lane        |
  +-----------+  words   | _ring  |              +-----------+                   | code gen,   |
   blanking,             +--------+                   ^  init, ack               | carrier NCO |
   packing                 |  time base               |                          +------+------+
                           v                   +------+--------+   epoch records        |
                   +---------------+           | msl_loop_     |<-----------------------+
                   | msl_fe_stats, |           | engine        |   latch slots  +----------+
                   | stream monitor|           | rate table    |--------------->| msl_meas |
                   +---------------+           +------+--------+   records      +----+-----+
                                                      | epoch records               | meas records
                                                      v                             v
                            +---------------------------------------------------------------+
                            | msl_host: AXI4-Lite registers, interrupts | msl_dma_writer: AXI4 |
                            +---------------------------------------------------------------+

Background
----------

Several ideas come from the dissertation *Exploiting Asynchrony in GPS Receiver
Systems to Enable Ultra-Low-Power Operation* (B. Z. X. Tang, Cornell
University, 2014), rebuilt here as synchronous, clock-enabled logic:

- Each accumulator adds small products in a narrow adder and keeps its upper
  bits in an up/down counter that moves only on a carry or borrow (section
  4.2, Adder and Increment-Decrement Accumulators).
- One loop engine serves every channel, and the rates computed from epoch n
  are applied one code period later, which is what lets the engine be slow,
  shared and scheduling-independent (section 4.5, Optimized Tracking Loops).
- Units run only as often as their data demands (section 4.1, Natural
  Frequency Operation of All Sub-systems). Here that becomes per-unit clock
  enables, with the lane enabled only while a block is in flight.
- Assisted acquisition, FLL-to-PLL handoff, and bit and frame sync on the
  preamble follow sections 3.1 to 3.3 (Acquisition, Tracking, Data
  Extraction).

The asynchronous circuits, the channel count and the process figures of the
dissertation are not used.

Clocks and resets
-----------------

The sample clock only clocks capture, blanking, packing and the write side of
the sample FIFO. Configuration reaches it as quasi-static levels through bit
synchronizers, and the lost-sample count comes back the same way. Each clock
domain has its own reset synchronizer (the core's is in ``msl_clock_ctrl``).
The FIFO is the only crossing that
carries data, and its clear handshake is what lets either domain be reset
alone (see :doc:`interface`).

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - job
   * - ``msl_fe_port``
     - capture, format, swap and inversion, blanking detector and delay line,
       packing, FIFO write side, lost-sample count
   * - ``msl_sample_ring``
     - ring RAM, write pointer and 64-bit sample index, port arbitration
       (writer, then capture, then lane)
   * - ``msl_fe_stats``, ``msl_stream_monitor``
     - AGC windows, stream break from FIFO clears and stalls
   * - ``msl_sched``
     - channel states and generations, context RAM, earliest-deadline pick,
       prefetch and forwarding, overrun
   * - ``msl_corr_lane``
     - code generator, carrier NCO, wipe-off, per-tap epoch split,
       accumulation, rate and configuration carry, measurement latch
   * - ``msl_loop_engine``
     - mailboxes, round-robin grant, acknowledgements, loop state, coherent
       windows, discriminators, filters, lock detectors, C/N0, mode control,
       rate table, start arithmetic, open loop
   * - ``msl_acq``
     - capture, decimation, snapshot, 512 correlators, sums, per-phase
       maximum, scan, hand-off (:doc:`acquisition`)
   * - ``msl_data``
     - bit sync, bit sums, frame sync, navigation-bit records and the
       data-extraction fields of every record (:doc:`navigation`)
   * - ``msl_meas``
     - latch sequence, per-channel slots, join with the marked record
   * - ``msl_host``, ``msl_dma_writer``
     - registers, interrupts, counters, record rings over AXI4
   * - ``msl_pwr``
     - duty-cycle sequencer, memory sleep groups, per-unit clock enables,
       power registers and statistics (:doc:`power`)
   * - ``msl_clock_ctrl``
     - core reset synchronizer, clock requests and clock gates of the units
       that ``msl_top`` clocks from outside, and the other small logic
       between units
   * - ``msl_rate_switch``
     - timing of a sample-rate change (:doc:`power`)

Each unit has a design note in ``doc/design``. ``msl_top`` itself holds only
the unit instances and the nets between them. The checks that watch the units
from outside, such as the quiet rule of every gated unit, are in
``msl_top_checker``, which the top-level testbench binds into ``msl_top``
(:doc:`test_plan`).

Memories
--------

.. list-table::
   :header-rows: 1

   * - memory
     - size
     - macro (ASAP7)
   * - sample ring
     - 4,096 x 72
     - 4 x fakeram7_2048x39
   * - channel contexts
     - 64 x 512
     - 2 x fakeram7_64x256
   * - loop-engine mailboxes
     - 64 x 256
     - 1 x fakeram7_64x256
   * - measurement latch slots
     - 64 x 256
     - 1 x fakeram7_64x256
   * - loop state (two full copies)
     - 2 x 64 x 256
     - 2 x fakeram7_64x256
   * - loop-engine channel words
     - 64 x 125
     - 1 x fakeram7_64x256
   * - loop-engine delay rings (two banks each)
     - 2 x 32 x 178, 2 x 32 x 177, 2 x 32 x 213
     - 26 x fakeram_32x46
   * - data-extraction state
     - 64 x 256
     - 1 x fakeram7_64x256
   * - acquisition snapshot
     - 1,280 x 128
     - 5 x fakeram_256x128
   * - acquisition hypothesis stores
     - 2 x 256 x 128
     - 2 x fakeram_256x128
   * - per-phase maximum
     - 2,048 x 78
     - 2 x fakeram7_2048x39
   * - code memory
     - 256 x 64
     - 1 x fakeram_256x64

Arrays of 4,096 bits or fewer (rate table, FIFOs, record buffers) are flops.
Every RAM sits behind ``msl_ram_1p``, which carries the behavioural model and
the macro tiling. Its read word appears in the cycle after the read and holds
until the next read, which the DMA writer and the acquisition search rely on.
A fakeram macro drives its word only in the cycle after a read (a write loads
the old word, and a cycle without select leaves the output unknown), so the
macro build keeps the word in a register of the wrapper. ``dv/unit/host``
runs the DMA writer benches a second time on that build, with macro models
that behave this way (``dv/gate/asap7_extra.v``), and ``make elab``
elaborates the macro build of the whole top.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - figure
     - budget
   * - lane, 64 channels at 32 MHz
     - 2,000 blocks/ms x at most 72 cycles = 144,000 of 450,000 cycles/ms
   * - lane enable, 12 channels at 8 MHz complex
     - 93.75 blocks/ms x at most 72 = 6,750 cycles/ms, 1.5% (target 3%)
   * - loop-engine grant
     - at most 64 x 8 cycles plus latency, against 450,000 cycles per epoch
   * - logic depth
     - one 32-bit add per 2.22 ns stage, multipliers of 16 x 16 and wider over
       two stages

Power control, duty cycle and rate switch
-----------------------------------------

The power controller (``msl_pwr``) owns the per-unit clock enables, the sleep
inputs of the memories and the duty-cycle sequencer. ``msl_clock_ctrl`` forms
the clock requests that reach it and holds the gates its enables open. The
rate-switch unit
(``msl_rate_switch``) times a change of sample rate. Both move every channel at
once through one arithmetic unit in the scheduler (``msl_sched_prop``), which
propagates a context across a gap or rescales it across a rate change and
reports the number of code epochs skipped in the epoch number. The loop engine
and data extraction derive bit position from the epoch number carried in every
record, so they need no part in it. The rules are in :doc:`power`.
