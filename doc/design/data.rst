Data extraction
===============

``msl_data`` sits on the record path between the loop engine and both the DMA
writer and ``msl_meas``. Every record the loop engine sends out passes through
it with a fixed latency and leaves with its ``data_status_t`` fields. On the
way the unit reads the channel's state word from a 64 x 256 ``msl_ram_1p``
(one ``fakeram7_64x256``), applies the rules of :doc:`../navigation`, and
writes the word back. Bit-sync reports go to the loop engine, navigation-bit
records to ring 2 of the DMA writer.

Pipeline
--------

The loop engine sends at most one record every other cycle, and each record
needs one read and one write of the single-port RAM. We give the port a fixed
rhythm: a free-running phase bit allows reads in even cycles and writes in odd
ones. A record that arrives in an odd cycle waits one cycle in a holding
register, so every record is read in an even cycle and written back seven
cycles later, in an odd one. Records of different channels can therefore
follow each other every other cycle without ever meeting at the port.

.. list-table::
   :header-rows: 1

   * - stage
     - cycle
     - work
   * - read
     - r
     - RAM read of the channel's word, record and ``DE_CTRL.ENABLE`` registered
   * - select
     - r + 1
     - fresh-state decision (live flag, generation, loss of lock), distance d,
       nibble sum of n
   * - position
     - r + 2
     - x = position + d, ``n mod 20``, nibble sum of x
   * - divide
     - r + 3
     - ``x mod 20``, q = (x * 3,277) >> 16, new-bit and contiguity flags
   * - update
     - r + 4
     - histogram bin and threshold, bit sum, run, frame state moved by q
   * - decide
     - r + 5
     - bit-sync compare over the 20 bins, parity, preamble and TOW checks,
       search
   * - pack
     - r + 6
     - buffer, record rules, new state word, output fields
   * - write
     - r + 7
     - RAM write, outputs registered

The select, position and divide stages are in ``msl_data_place``, which hands
the flops of the divide stage to ``msl_data_step``. The later stages and the
write stage are in ``msl_data_step`` itself.

The mod 20 uses the fact that 16 is 1 modulo 5. The sum of the hex digits of a
number has the same remainder modulo 5, and a 6-bit remainder table with the
two low bits gives the remainder modulo 20 as ``(5a + 16b) mod 20`` for the
remainders a modulo 4 and b modulo 5. The quotient by 20 is only needed for
x below 6,020 (a synced channel with d below 6,000), where the constant
multiply is exact. We checked that it is exact for every x below 8,192.

A record that was read without waiting (it arrived in an even cycle) is held
one extra cycle at the output, so every record leaves exactly 9 cycles after
``in_i.valid``. The bit-sync report, the navigation-bit record, the interrupt
strobes and the ``CH_DATA`` update leave in the same cycle as the record. Since
records arrive at least two cycles apart, their outputs are at least two cycles
apart as well.

Two records of one channel are never in the pipeline together: the lane posts
a channel's next record only after the loop engine has acknowledged the last
one, and a block of samples lies between them. An assertion checks that two
records of one channel arrive at least eight cycles apart, which is what the
seven-cycle read-to-write distance needs. No forwarding path is built.

Nothing in the unit can stall. The DMA writer takes navigation-bit records into
its own 8-record buffer for ring 2 and drops and counts them when it is full.

The unit runs on its own gated clock. ``busy_o`` is high while any channel has
a record between ``in_i.valid`` and ``out_valid_o``, while an output strobe or a
register response is up, and while a channel that is idle (or every channel,
with ``DE_CTRL.ENABLE`` clear) still has its live flag or ``CH_DATA`` set,
because those are cleared by the clock and no record may come to do it. The
state RAM sleeps with the tracking group (``mem_sleep_i``).

Channel state
-------------

Per channel we keep a live flag and ``CH_DATA`` in flops, and the rest in the
RAM word. The live flag is cleared in reset, while the channel is idle and
while ``DE_CTRL.ENABLE`` is 0, and set when a record's word is written back.
A record whose channel is not live, or whose generation differs from the
stored one, starts from a fresh state, so the RAM never needs clearing.

The histogram is only needed before bit sync and the bit fields only after it,
so the two share bits 204:26 of the word.

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - width
   * - 1:0
     - generation
     - 2
   * - 17:2
     - epoch number of the last record
     - 16
   * - 22:18
     - position s before bit sync, j after it
     - 5
   * - 23
     - sign of the last prompt I
     - 1
   * - 24
     - lock of the last record
     - 1
   * - 25
     - bit synced
     - 1
   * - 185:26
     - before bit sync: bins 0 to 19, 8 bits each, bin 0 lowest
     - 160
   * - 50:26
     - after bit sync: bit sum, signed
     - 25
   * - 56:51
     - run of contiguous bits
     - 6
   * - 88:57
     - last 32 raw bits, newest lowest
     - 32
   * - 90:89
     - frame state (0 search, 1 candidate, 2 synced)
     - 2
   * - 91
     - polarity
     - 1
   * - 100:92
     - bit number k
     - 9
   * - 117:101
     - TOW count
     - 17
   * - 181:118
     - bit buffer, earliest bit lowest
     - 64
   * - 188:182
     - bits in the buffer
     - 7
   * - 204:189
     - epoch of the buffer's first bit
     - 16
   * - 255:205
     - unused, written as 0
     - 51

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
   * - ``in_i``
     - in
     - ``loop_out_write_t``
     - records from the loop engine, at most one every other cycle
   * - ``status_i``
     - in
     - ``chan_status_t [64]``
     - channel states and generations from the scheduler
   * - ``reg_req_valid_i``, ``reg_req_i``
     - in
     - ``unit_reg_req_t``
     - register request in 0x0600 to 0x06FF
   * - ``reg_rsp_valid_o``, ``reg_rsp_o``
     - out
     - ``unit_reg_rsp_t``
     - response, one cycle after the request
   * - ``out_valid_o``, ``out_o``
     - out
     - ``data_out_t``
     - the record with its data-extraction fields, 9 cycles after the input
   * - ``nav_valid_o``, ``nav_rec_o``
     - out
     - ``record_t``
     - navigation-bit record for ring 2
   * - ``bit_sync_valid_o``, ``bit_sync_o``
     - out
     - ``bit_sync_t``
     - bit-sync report to the loop engine
   * - ``chan_data_o``
     - out
     - ``logic [64][8]``
     - ``CH_DATA`` of every channel, for the host's channel windows
   * - ``frame_sync_o``, ``frame_loss_o``
     - out
     - 
     - one-cycle interrupt events (``IRQ_STATUS`` bits 9 and 10)
   * - ``in_flight_o``
     - out
     - ``logic [64]``
     - channels with a record between ``in_i`` and ``out_o``, for
       ``msl_meas``

All outputs come from flops.

Top level
---------

In ``msl_top`` the loop engine's ``out_o`` now feeds
``msl_data`` only. Ring 0 gets ``encode_epoch_record`` of the record that
leaves it, and ``msl_meas`` takes ``data_out_t`` and fills beats 6 and 7 of the
measurement record from the marked record's fields.

A channel can become idle while its last record is still in our pipeline,
because the loop engine acknowledges a record in the cycle it hands it to us.
``msl_meas`` therefore keeps a channel's latch slot while ``in_flight_o`` is set
for it, so a marked record that was on its way at a stop still finds its
slot. The register port, ``chan_data_o`` and the two
interrupt events go to ``msl_host``.

Verification
------------

.. list-table::
   :header-rows: 1

   * - check
     - where
   * - back-to-back records of different channels, records of one channel at
       the minimum spacing, fixed latency, histogram and bit-sync report, bit
       sums across an edge, both preamble polarities, a false preamble, a
       slip, gaps not a multiple of 20 ms, resets on loss of lock, stop and
       generation change, registers
     - ``dv/unit/data``, against an independent C++ implementation of
       :doc:`../navigation`
   * - ring 2 buffer and drops when full
     - ``dv/unit/host`` (``tb_dma_writer``)
   * - measurement beats 6 and 7
     - ``dv/unit/loop`` (``tb_msl_meas``)
