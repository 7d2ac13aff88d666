Host port and DMA writer
========================

``msl_host`` is the AXI4-Lite slave that holds every register of the
interface specification, and ``msl_dma_writer`` is the AXI4 write master that
places records in the epoch and measurement rings. Both run on the core clock.

Register port
-------------

We handle one AXI4-Lite request at a time. A request is captured in one cycle,
decoded into flops in the next, and then applied or read. When a write and a
read wait together the port alternates between them, and the first such
contest after reset goes to the write. The readies come from flops, so no
handshake can happen in reset or in the first cycle after it.

The design is split over three files:

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``msl_host``
     - request sequencer, address decode, SLVERR checks, channel commands and
       the code memory window
   * - ``msl_host_regs``
     - global and ring registers, IRQ_STATUS, CH_STOPPED, the cycle counters and
       the high-half capture of 64-bit quantities
   * - ``msl_host_chan``
     - the 64 channel windows in flops, the parallel settings for the scheduler
       and CH_EPOCH

Channel windows are read through a two-stage mux. The first stage picks the
field within each group of eight channels and the second picks the group, so a
channel read takes two cycles more than a global one. A start (CH_CMD = 1)
reads its seven fields through the same mux, one per cycle, and then holds
``start_valid_o`` until ``start_ready_i``. The write response waits for that
handshake. A write of CH_OL_EPOCH reads the two open-loop increments the same
way and then sends one ``ol_valid_o`` strobe.

A code memory access holds ``cm_req_o`` until ``cm_ack_o`` of the lane. A low
half write only fills the staging register. A high half write sends the full
word (``{high, staging}``) and a read returns the half that was addressed.

Note that the idle check for static channel fields and the code memory busy
flag are registered. A channel that has just gone idle can therefore still be
refused for one cycle, which is harmless because the host retries.

Interrupts are set by the event strobes and cleared by a write of one. The
status is updated as ``(status & ~clear) | event``, so an event in the cycle of
its clear keeps the bit. ``irq_o`` is a flop of ``|(status & enable)``.

The 64-bit cycle counters are two 32-bit incrementers. The carry into the high
half is a flag computed one cycle ahead, so both halves change on the same
edge and a low read always captures a matching high half.

DMA writer
----------

Epoch records feed ring 0 and measurement records ring 1, each through an
8-record FIFO (``msl_ram_1r1w``, 8 x 512 bits). A record that finds its FIFO
full is dropped and counted in RING_DROPS. Ring 2 has no source yet.

An arbiter visits the two FIFOs round-robin. For the oldest record not yet
issued it either reserves a slot and sends the AW request, or drops the record
when the ring is disabled, halted or full. A drop waits until every earlier
record of that FIFO has sent its W beats, because the FIFO is popped in order.
The burst address is ``base + 64 * ((write index + in flight) mod size)``. It is
computed over two cycles, one 32-bit add each.

Ring occupancy (write index plus bursts in flight minus read index) is also
pipelined over two cycles. Only our own issue can make a ring fuller, and the
next decision waits until the AW handshake, so the pipelined value is always
current when it is used.

W beats follow AW order through a four-entry queue of ring numbers. Write
responses are matched by ``bid``. OKAY advances the ring's write index. SLVERR
or DECERR sets HALTED and the response code and raises RING_ERROR, and later
records for the ring are dropped until HALTED is written with one.

Ports added for the top
-----------------------

The ring registers pass between the two units as arrays indexed by ring:

.. list-table::
   :header-rows: 1

   * - host output
     - writer input
     - meaning
   * - ``ring_enable_o``
     - ``ring_enable_i``
     - RING_CFG.ENABLE
   * - ``ring_base_o``
     - ``ring_base_i``
     - 40-bit base, bits 5:0 zero
   * - ``ring_size_log2_o``
     - ``ring_size_log2_i``
     - RING_CFG.SIZE_LOG2, values above 16 are used as 16
   * - ``ring_read_index_o``
     - ``ring_read_index_i``
     - RING_READ_INDEX
   * - ``ring_sync_o``
     - ``ring_sync_i``
     - strobe, RING_CFG written with ENABLE set
   * - ``ring_restart_o``
     - ``ring_restart_i``
     - strobe, one written to RING_STATUS.HALTED
   * - ``ring_drops_clear_o``
     - ``ring_drops_clear_i``
     - strobe, any write of RING_DROPS

Tests
-----

``dv/unit/host/run.sh`` builds both unit testbenches with Verilator
(assertions on) and runs them over three seeds. The DMA testbench drives an
AXI slave model with random backpressure, random response delays across IDs
and injected SLVERR and DECERR responses. It checks memory contents against
the records sent, the slot of every burst, no overwrite of an unconsumed
record, drops when full, disabled or halted, the restart, the four-burst
limit and the 4 KB rule. The host testbench checks reset values against
``include/msl_regs.h``, read back of RW registers, every SLVERR case, the start
and open-loop payloads, the code memory window, W1C with an event in the same
cycle, 64-bit capture and the write/read alternation.
