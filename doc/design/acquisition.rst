Acquisition engine
==================

``msl_acq`` sits beside the tracking path on its own gated clock. Capture
reads the ring through the second read port, turns 16 samples a cycle into
decimated 2-bit samples and writes them into the snapshot memory. The search
then streams one snapshot sample a cycle through a rotator into 512 complex
correlators, and a drain pipeline folds each millisecond of results into the
hypothesis stores and the per-phase maximum table. A final scan reads that
table once. The numbers it computes are fixed in :doc:`../acquisition`.

::

            ring capture port                     code memory / LFSRs
                   |                                      |
            +------v-------+   +-----------+        +-----v------+
            | capture:     |   | decimator |        | code fill  |
            | wipe-off     |==>| requant,  |        | 1,023 bits |
            | (16 / cycle) |   | packer    |        +-----+------+
            +--------------+   +-----+-----+              |
                                     v                    v
                              +------+------+     +-------+------+
                              |  snapshot   |---->| stream,      |
                              | 1,280 x 128 |     | rotator,     |
                              +-------------+     | delay line   |
                                                  +-------+------+
                                                          v
                                                  +-------+------+
                                                  | 512 corr. +  |
                                                  | result bank  |
                                                  +-------+------+
                                                          v  one per cycle
        +---------+   +----------+   +------------+  +----+-------+
        | handoff |<--|  scan    |<--| max table  |<-| drain,     |
        | regs    |   | (1 pass) |   | 2,048 x 78 |  | hyp. stores|
        +---------+   +----------+   +------------+  +------------+

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type or width
     - meaning
   * - ``clk_i``
     - in
     - 1
     - core clock, ungated; the unit gates it itself
   * - ``rst_ni``
     - in
     - 1
     - core reset, active low, synchronized
   * - ``test_mode_i``
     - in
     - 1
     - forces the unit's clock gate open
   * - ``mem_sleep_i``
     - in
     - 1
     - acquisition sleep group, to the snapshot, hypothesis and maximum RAMs
   * - ``clk_req_o``
     - out
     - 1
     - the unit needs its clock in this cycle
   * - ``clk_en_i``
     - in
     - 1
     - enable of the unit's clock gate, from the power controller
   * - ``busy_o``
     - out
     - 1
     - a search is running
   * - ``format_i``
     - in
     - ``sample_fmt_e``
     - ``FE_CFG.FORMAT``
   * - ``rate_k_i``
     - in
     - 32
     - ``FE_RATE_K``
   * - ``code_gen_cfg_i``
     - in
     - ``code_gen_cfg_t``
     - ``CODE_LFSR`` and ``CODE_LENGTH``
   * - ``sample_index_i``
     - in
     - ``sample_index_t``
     - sample index of the next ring word to be written
   * - ``write_block_i``
     - in
     - ``block_t``
     - block the writer is in
   * - ``stream_start_block_i``
     - in
     - ``block_t``
     - first block written since the last FIFO clear
   * - ``stream_break_i``
     - in
     - 1
     - ``FE_STATUS.STREAM_BREAK`` level
   * - ``clearing_i``
     - in
     - 1
     - the sample FIFO is clearing
   * - ``cap_req_o``
     - out
     - ``ring_read_req_t``
     - ring read request (``req``, ``addr``); the address may change after any
       cycle with a grant
   * - ``cap_rsp_i``
     - in
     - ``ring_read_rsp_t``
     - ``gnt`` takes the request in this cycle, and ``valid`` with ``data``
       brings the read data ``RingReadLatency`` cycles after each grant, in
       order
   * - ``cm_req_o``, ``cm_addr_o``
     - out
     - 1, 8
     - code-memory read; request and address hold until the acknowledge
   * - ``cm_ack_i``, ``cm_rdata_i``
     - in
     - 1, 64
     - acknowledge strobe with the word
   * - ``reg_req_valid_i``, ``reg_req_i``
     - in
     - 1, ``unit_reg_req_t``
     - register request strobe from the host
   * - ``reg_rsp_valid_o``, ``reg_rsp_o``
     - out
     - 1, ``unit_reg_rsp_t``
     - response strobe, always in the cycle after the request
   * - ``handoff_req_o``
     - out
     - ``acq_handoff_req_t``
     - hand-off offered (``valid``, ``handoff``); both hold until
       ``handoff_rsp_i.ready``
   * - ``handoff_rsp_i``
     - in
     - ``acq_handoff_rsp_t``
     - ``ready`` takes the hand-off, and ``done`` with ``refused`` says that the
       host has taken or refused the channel start (strobe, flag with it)
   * - ``done_o``
     - out
     - 1
     - ``ACQ_DONE`` event, one cycle at the end of each accepted search

In ``msl_top`` the capture port replaces the tied-off one of the ring, the
register port and the hand-off go to ``msl_host``, and ``done_o`` drives
``IRQ_STATUS.ACQ_DONE``. The code-memory read shares the lane's host port
through ``msl_acq_cm_arb``, which serves one requester at a time and gives the
engine the first turn when both wait.

Clock and power
---------------

The unit asks for its clock (``clk_req_o``) while a search is busy, a
register request or response is in flight, a code-memory read is
outstanding, or a capture word returns from the ring (``cap_valid_i``). The
power controller opens the gate on that request, when
``PWR_CTRL.FORCE_CLOCKS`` is set, and during reset, so that the checkers see
the reset at a clock edge. The snapshot, hypothesis and maximum RAMs sleep
with the acquisition group of the power controller, which keeps them awake
while a search runs and for 16 cycles after an acquisition register access.

The returning word is part of the request because a ring read can outlive
the search. When an abort or a stream break stops capture in the cycle in
which the ring grants it a word, ``ACQ_DONE`` pulses in the next cycle and
busy falls after it, but the word comes back two cycles after the grant, when
nothing else holds the gate open. Capture is no longer active, so the word is
dropped, but it must still arrive on a running clock.

Capture
-------

``msl_acq_capture`` keeps the word address and asks for a word only when the
word is already written (``sample_index_i / 16`` is past it) and passes the
block rule. A word that fails the rule stops capture with ``OVERRUN`` before
it is requested. The availability test compares the low 32 bits of the two
word indices as a signed difference, so a snapshot start more than 2^31 words
(about 1,070 s at 32 MHz) ahead of the writer is not supported.

Each returned word moves through this pipeline:

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - C0
     - the 16 carrier phases ``theta + k * carr_inc`` and decimation positions
       ``x + k * dec_inc`` (k = 0 to 16) from per-search multiples; octants,
       decimated offsets 0 to 8 and the completion count of the word
   * - C1
     - sample values for the format, wipe-off, blanking
   * - C2
     - per offset, four masked sums of four samples
   * - C3
     - per offset, the segment sum
   * - C4
     - carry-in from the last word added to offset 0, carry-out kept
   * - C5
     - requantization of each completed decimated sample
   * - C6
     - packer: up to 8 codes appended, a 128-bit snapshot word written when 32
       are ready

The multiples are built one add per cycle while the search sets up, so the
word recurrences are one 32-bit add each. The carry is the only loop through
the sums, a 12-bit add.

Snapshot memory
---------------

Decimated sample n sits in word ``n / 32``, bits ``4 * (n mod 32) + 3`` down to
``4 * (n mod 32)``, as ``{I sign, I magnitude, Q sign, Q magnitude}``. The
memory is one ``msl_ram_1p`` of 1,280 x 128, five ``fakeram_256x128`` deep.
20 ms is 40,920 samples in 1,279 words.

Search
------

The search goes through four code-phase groups p (hypotheses 512p to 512p +
511), and for each group through the bins in order. For one group and bin the
stream sequencer (``msl_acq_stream``) reads the whole snapshot once, one sample
per cycle, and tags each sample with its first and last millisecond flags. A
word is read every 32 samples and the RAM output holds it meanwhile.

``msl_acq_rotator`` restarts its phase at the first sample of each bin and
rotates each sample by the octant of ``psi``. The rotated pair is registered and
fanned out to the correlators.

``msl_acq_code_line`` holds the 1,023-chip code register, filled by
``msl_acq_code_fill`` at four LFSR chips a cycle or one code-memory word per
read. The delay line has 512 stages. At the first sample of each group and bin
it is loaded with ``c(512p + j)`` for stage j, which is a fixed 4-to-1 choice
per stage. After every sample it shifts down by one, and stage 511 takes the
next half chip from a pointer into the code register. So correlator j always
sees ``c((n + 512p + j) mod 2046)``.

``msl_acq_corr`` holds 512 pairs of 16-bit accumulators. At the last sample of
each millisecond all of them are copied into the result bank and restart from
the next sample. Hypotheses of group 3 above 2,045 are computed and dropped
by the drain.

Drain and hypothesis stores
---------------------------

``msl_acq_drain`` shifts the result bank out one hypothesis a cycle, so a
millisecond drains in 512 cycles, well inside the next one. Each hypothesis
has a 128-bit entry: coherent I and Q (20 bits each), the non-coherent sum
(40 bits) and the running maximum over bins (40 bits and a 6-bit bin). The
entries sit in two ``fakeram_256x128`` banks, even and odd hypotheses.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - D0
     - bank output, entry read request
   * - D1
     - entry data registered
   * - D2
     - coherent add, restarted at the first millisecond of a dwell
   * - D3
     - absolute values
   * - D4
     - 10 x 10 partial products of both squares
   * - D5
     - squares
   * - D6
     - power
   * - D7
     - non-coherent add at the last millisecond of a dwell
   * - D8
     - maximum over bins at the last dwell
   * - D9
     - entry write; maximum-table write at the last bin

A read and its write are nine cycles apart. Because that is odd, the read and
the write of any cycle go to different banks, so one single-port macro per
bank carries one hypothesis a cycle. Entries hold data of the current group
only. Each field is ignored where a flag restarts it, so nothing is cleared
between groups.

Maximum table and scan
----------------------

The maximum table is one ``msl_ram_1p`` of 2,048 x 78 (two
``fakeram7_2048x39`` side by side), with the 40-bit value and the 6-bit bin of
each code phase. It is written once per phase, at the last bin of its group,
and read only by the scan.

``msl_acq_scan`` reads phases 0 to 2,045 in order, one a cycle. It keeps the
peak, the second-peak candidate, and three running maxima of the phases at
least three behind the current one (from phase 0, 1 and 2 on). A new peak takes
the running maximum that excludes its own neighbourhood as the second-peak
candidate, which covers every phase before it. Later phases more than two half
chips from the peak compete directly. This gives the exact second peak of
:doc:`../acquisition` in one pass without a second read of the table.

Threshold and hand-off
----------------------

``msl_acq_handoff`` forms ``MAXV(h2) * T8`` by shift and add in 16 cycles and
compares it with the peak. For a hand-off it computes Delta, the 64-bit
product with ``dec_inc`` in 32 shift-and-add steps of one 32-bit add, the fold
of the half-chip count modulo 2,046 by 23 conditional subtractions, and the
carrier frequency by a 7-step signed shift and add. None of these is on a
throughput path.

Control
-------

``msl_acq_ctrl`` runs the phases. At a start it sends the three increment
products (carrier, decimation and bin step) through one ``msl_loop_rate_mul``,
checks the settings, and runs capture and the code fill side by side. The
search starts when both are done. An abort or a capture error returns every
sequencer to idle within three cycles. A code-memory read in flight still
completes in the background, and its word is dropped.

Registers
---------

``msl_acq_regs`` answers every request in the next cycle. The settings are
held there and read directly by the engine, which is safe because they are
static while busy. A start or an abort is passed to the control as a strobe.

Cycle budget
------------

The stream runs from one group or bin into the next without a gap, because
the rotator restarts and the delay line reloads on the tag of the first
sample. The budget of :doc:`../acquisition` allows 16 cycles there. The rest of
the overhead is capture (about 2,150 cycles for 2,000 words behind a 32 MHz
writer), the settle and last drain (about 530) and the scan (about 2,060). The
unit testbench measures 528,439 cycles for the cold search.
