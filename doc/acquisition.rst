Acquisition
===========

The acquisition engine finds the code phase and Doppler of one PRN so that a
tracking channel can start on it. It copies a snapshot of up to 20 ms out of
the sample ring, wipes off the search centre frequency, decimates it to two
samples per chip and keeps it as 2-bit I and Q. It then correlates the snapshot
against all 2,046 half-chip code phases in up to 64 Doppler bins, reports the
strongest cell and the strongest one more than a chip away, and can hand the
result to a channel. This chapter gives every number the engine computes, so
that a model can match the result registers bit for bit. The registers are in
:doc:`interface` and the hardware in :doc:`design/acquisition`.

All arithmetic is two's complement. Unless a rule says otherwise, a value
wraps at its stated width, and the widths below are chosen so that no sum
ever wraps.

A search
--------

The host writes the settings and then ``ACQ_CTRL.START``. The settings are:

- ``ACQ_CODE``: the code, from the LFSRs with seeds ``SEED1`` and ``SEED2`` or
  from code-memory slot ``CODE_SLOT`` (``CODE_SOURCE`` = 1). Taps and stages
  come from ``CODE_LFSR``, exactly as for a tracking channel.
- ``ACQ_CENTER_FREQ``: the carrier frequency at the centre of the search, IF
  plus the expected Doppler, signed, in 1/256 Hz.
- ``ACQ_BIN_STEP``: the bin spacing, unsigned, in 1/256 Hz.
- ``ACQ_SEARCH``: the number of bins NB (1 to 64), the coherent length C in
  milliseconds and the number of non-coherent dwells D, with C × D at most 20.
- ``ACQ_SNAPSHOT``: the sample index S0 at which the snapshot starts.
- ``ACQ_THRESHOLD``, ``ACQ_REQUANT``, ``ACQ_CODE_FREQ`` and
  ``ACQ_HANDOFF_CHAN``, used by the steps below.

A cold search uses a centre at the IF and up to 64 bins. An assisted search is
the same search with a centre and PRN supplied by the host, a few bins and
``ACQ_CTRL.HANDOFF`` set, so that a result over the threshold starts a channel
at once. The engine makes no other difference between the two.

The snapshot is M = C × D milliseconds long, which is Ns = 2,046 × M decimated
samples. Bin b (0 to NB-1) has the frequency offset ``k_b × BIN_STEP`` from the
centre, with ``k_b = b - floor(NB / 2)``. With NB = 64 the bins run from -32 to
+31 steps, and with NB = 5 from -2 to +2.

A search runs through these phases, reported by ``ACQ_CTRL.BUSY`` while they
last: capture, search, scan and, when enabled, hand-off. At the end
``ACQ_STATUS.DONE`` is set and the ``ACQ_DONE`` interrupt event is raised.

Capture
-------

Snapshot start
~~~~~~~~~~~~~~

S0 is ``{ACQ_SNAPSHOT_HI, ACQ_SNAPSHOT_LO}`` with bits 3:0 cleared, so the
snapshot starts at the first sample of a ring word. When that value is 0,
S0 is the first sample of the block after the one being written when the start
is accepted, that is ``(floor(SAMPLE_INDEX / 1024) + 1) × 1024``. Since bits
3:0 are not stored, a value below 16 also starts at the next block. The S0 in use
is readable in ``ACQ_START_LO`` and ``ACQ_START_HI``.

Capture reads ring word ``S0 / 16`` and the words after it in order, one word
per cycle while the ring port grants. A word that has not been written yet is
waited for. So a snapshot whose samples are all in the ring (up to about 2 ms
at 32 MHz) is read straight from history, and a later or longer one follows
the writer in real time.

Input sample i of the snapshot is sample ``S0 + i``. Its values I and Q come
from the slot as in the sample-values table of :doc:`numerics` for the format
in ``FE_CFG.FORMAT`` (Q is 0 in the real formats). The slot bits already carry
the front end's swap and inversion.

Carrier wipe-off
~~~~~~~~~~~~~~~~

The centre frequency is turned into an increment as for a channel start::

    carr_inc = (ACQ_CENTER_FREQ * FE_RATE_K + 2^27) >>> 28     (signed, 64-bit product, low 32 bits)

The carrier phase of input sample i is ``theta_i = (i * carr_inc) mod 2^32``,
so it is 0 at S0. The octant ``theta_i[31:29]`` selects cos and sin from the
3-bit table of :doc:`numerics`, and the wiped values are::

    I'_i = I * cos + Q * sin
    Q'_i = Q * cos - I * sin

A sample of a blanked pair has ``I'_i = Q'_i = 0``.

Decimation
~~~~~~~~~~

The decimation increment is the code increment of a 2.046 MHz rate::

    dec_inc = (523,776,000 * FE_RATE_K + 2^27) >> 28     (unsigned, 64-bit product, low 32 bits)

523,776,000 is 2 × 1.023 MHz in 1/256 Hz. At 32 MHz (``FE_RATE_K`` =
0x08637BD0) it gives ``dec_inc`` = 274,609,471.

Input sample i belongs to decimated sample ``n(i) = floor(i * dec_inc / 2^32)``,
with the product taken exactly. The decimated sample is the plain sum of its
input samples::

    DI_n = sum of I'_i over every i with n(i) = n
    DQ_n = sum of Q'_i over every i with n(i) = n

A search needs ``2^25 <= dec_inc <= 2^31``, which is a sample rate from 4.092
MHz to about 262 MHz. Every decimated sample then has between 2 and 128 input
samples, and ``DI_n`` and ``DQ_n`` fit in 12 bits. At 32 MHz a decimated sample
has 15 or 16 input samples. A start with ``dec_inc`` outside that range ends
with error ``BAD_CONFIG``.

Requantization
~~~~~~~~~~~~~~

Each of ``DI_n`` and ``DQ_n`` becomes a 2-bit value with the threshold T in
``ACQ_REQUANT``. For a sum v, the sign bit is set when v < 0 and the magnitude
bit is set when ``|v| >= T``. The value is -1 or +1 with the magnitude bit
clear and -3 or +3 with it set, as for front-end samples. A sum of 0 becomes
+1, or +3 when T is 0.

T should sit near one standard deviation of the noise in a decimated sample.
For example at 32 MHz a 2-bit real front end with a third of its samples at
magnitude 3 gives about 11.5, and the reset value 12 suits it. A 1-bit real
front end at 32 MHz wants about 6, and a 2-bit complex one about 16.

The snapshot holds decimated samples 0 to Ns-1. Capture ends when decimated
sample Ns-1 is complete, and any later input sample is not used.

Capture errors
~~~~~~~~~~~~~~

A capture never leaves a short snapshot. It ends the search with an error
instead:

.. list-table::
   :header-rows: 1

   * - error (``ACQ_STATUS.ERROR``)
     - raised when
   * - 2, ``STREAM_BREAK``
     - ``FE_STATUS.STREAM_BREAK`` is set, or the sample FIFO is clearing, in any
       cycle from the accepted start to the end of capture. A start while the
       flag is set therefore ends at once with this error.
   * - 3, ``OVERRUN``
     - a word about to be read lies in block b with ``W - b >= 63``, where W is
       the writer's current block, or b is older than the first block written
       since the last FIFO clear. This is the channel rule of :doc:`interface`.

A stream break or a FIFO clear after the capture has ended does not affect the
search, because the snapshot is complete by then.

Search
------

Code
~~~~

The search uses a code of 1,023 chips, so a start with ``CODE_LENGTH`` other
than 1,023 ends with error ``BAD_CONFIG``. Chip n (0 to 1,022) of the code is
chip n of an epoch in :doc:`numerics`: the LFSR output after n steps from the
seeds, or bit ``(s × 1024 + n) mod 64`` of code-memory word
``(s × 1024 + n) / 64`` for slot s. The half-chip code is::

    c(k) = +1 when the code bit of chip floor(k / 2) is 0, -1 when it is 1      (k = 0 to 2,045)

Residual-Doppler rotator
~~~~~~~~~~~~~~~~~~~~~~~~

The bin step becomes an increment at the nominal decimated rate of 2.046 MHz::

    step_inc = (ACQ_BIN_STEP * 2,201,172,838 + 2^27) >> 28     (unsigned, 64-bit product, low 32 bits)
    rot_inc_b = (k_b * step_inc) mod 2^32

2,201,172,838 (0x83333B66) is round(2^52 / 2,046,000), the ``FE_RATE_K`` of that
rate. For bin b the rotator phase of decimated sample n is
``psi_n = (n * rot_inc_b) mod 2^32``, counted from the first snapshot sample
over the whole snapshot. Its octant ``psi_n[31:29]`` selects cos and sin from
the same 3-bit table, and the rotated values are::

    RI_n = QI_n * cos + QQ_n * sin
    RQ_n = QQ_n * cos - QI_n * sin

where ``QI_n`` and ``QQ_n`` are the 2-bit snapshot values (±1 or ±3). Each
rotated value lies within ±9.

Correlation and sums
~~~~~~~~~~~~~~~~~~~~

A hypothesis is a code phase h in half chips (0 to 2,045) and a bin b. It says
that snapshot sample n lines up with half chip ``(n + h) mod 2046`` of the
code. Millisecond m of the snapshot holds samples 2,046m to 2,046m + 2,045,
and its correlation is::

    AI(h, b, m) = sum over those n of c((n + h) mod 2046) * RI_n
    AQ(h, b, m) = sum over those n of c((n + h) mod 2046) * RQ_n

Dwell d (0 to D-1) adds milliseconds dC to dC + C - 1 coherently, and the
dwells add up in power::

    CI(h, b, d) = sum of AI(h, b, m) over the C milliseconds of dwell d
    CQ(h, b, d) = likewise
    P(h, b, d)  = CI^2 + CQ^2
    NC(h, b)    = sum of P(h, b, d) over d = 0 to D-1

.. list-table::
   :header-rows: 1

   * - quantity
     - width
     - largest magnitude
   * - ``AI``, ``AQ``
     - 16-bit signed
     - 2,046 × 9 = 18,414
   * - ``CI``, ``CQ``
     - 20-bit signed
     - 40,920 × 9 = 368,280
   * - ``P``, ``NC``
     - 40-bit unsigned
     - 40,920² × 90 = 150,700,176,000, below 2^38

The bound on ``NC`` uses ``RI^2 + RQ^2 <= 90`` for every sample and C × D at
most 20, so neither sum can wrap whatever the input, and a full-scale snapshot
with 20 dwells stays below 2^38.

Result
------

Per-phase maximum
~~~~~~~~~~~~~~~~~

For each code phase h the engine keeps the largest ``NC`` over the bins and the
lowest bin that reaches it::

    MAXV(h) = max over b of NC(h, b)
    MAXB(h) = lowest b with NC(h, b) = MAXV(h)

Peak, second peak and threshold
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The peak is the lowest h1 with the largest ``MAXV``. Its value ``MAXV(h1)``,
phase h1 and bin ``MAXB(h1)`` go to ``ACQ_PEAK_*``.

The second peak is taken over the phases more than one chip from h1, that is
every h whose circular distance ``min(|h - h1|, 2046 - |h - h1|)`` is greater
than 2 half chips. It is the lowest such h2 with the largest ``MAXV``, and its
value, phase and bin go to ``ACQ_SECOND_*``. The second peak stands for the
noise floor of the search, and it is the figure the threshold test uses.

The threshold T8 is ``ACQ_THRESHOLD[15:0]``, a ratio with 8 fraction bits. The
result is found when::

    MAXV(h1) * 256 > MAXV(h2) * T8      (exact, 56-bit products)

For example T8 = 0x0180 asks for a peak more than 1.5 times the second peak.

Hand-off
--------

When ``ACQ_CTRL.HANDOFF`` is set and the result is found, the engine asks the
host to start channel ``ACQ_HANDOFF_CHAN`` on it. The host writes the fields
below into the channel's window and starts it exactly as a write of 1 to
``CH_CMD`` would, with the channel's own ``CH_TRACK`` and ``CH_CFG.OPEN_LOOP``.
The channel then pulls in with its FLL. When the channel is not idle or a
rate switch is armed at the moment the host takes the hand-off, nothing is
written into the window and the hand-off is refused. A start that the host
refuses for any other reason (a stream break, for example) refuses the
hand-off too, after the window has been written. The channel gets
``CH_STATUS.REFUSED`` as for a host start, and the search ends with
``ACQ_STATUS.HANDOFF_REFUSED``. A hand-off that is taken sets
``ACQ_STATUS.HANDED_OFF``.

.. list-table::
   :header-rows: 1

   * - channel field
     - value
   * - ``CH_CFG.CODE_SOURCE``, ``CODE_SLOT``
     - ``ACQ_CODE.CODE_SOURCE``, ``CODE_SLOT``
   * - ``CH_SEEDS``
     - ``ACQ_CODE.SEED1``, ``SEED2``
   * - ``CH_START_BLOCK``
     - B, the writer's current block plus one when the hand-off is formed
       (readable in ``ACQ_HANDOFF_BLOCK``)
   * - ``CH_CODE_CHIP``, ``CH_CODE_FRAC``
     - the acquired phase carried to the first sample of B, below
   * - ``CH_CARR_PHASE``
     - 0
   * - ``CH_CARR_FREQ``
     - ``(ACQ_CENTER_FREQ + k_b1 * ACQ_BIN_STEP) mod 2^32``, with b1 the peak bin
   * - ``CH_CODE_FREQ``
     - ``ACQ_CODE_FREQ``

The code phase is carried from S0 to the first sample of block B at the
decimation rate. With ``Delta = B * 1024 - S0`` (below 2^32 in every search)
and the exact 64-bit product::

    H    = (h1 * 2^32 + Delta * dec_inc) mod (2046 * 2^32)     (half chips, 32 fraction bits)
    chip = floor(H / 2^33)
    frac = floor(H / 2) mod 2^32

For example with h1 = 100, S0 = 0, B = 2 and ``dec_inc`` = 274,609,471, Delta
is 2,048 and ``Delta * dec_inc`` is 562,400,196,608, which is 130.944 half
chips. H is then 230.944 half chips, so the channel starts at chip 115 with
``frac`` = 0x78D4FC00 (0.472 of a chip).

Host control
------------

.. list-table::
   :header-rows: 1

   * - event
     - what happens
   * - start while idle
     - The settings are checked and the search begins. ``ACQ_STATUS`` is
       cleared, and ``ACQ_CTRL.BUSY`` reads 1 from the write's response on.
   * - start while busy
     - Refused. The running search carries on, and
       ``ACQ_STATUS.START_REFUSED`` is set. It clears at the next accepted
       start.
   * - abort while busy
     - The search stops. ``BUSY`` is 0, ``DONE`` is set with error 1
       (``ABORTED``) and ``ACQ_DONE`` is raised, all at most 8 cycles after
       the abort reaches the unit. The result registers keep their old values.
       Once the hand-off has been offered to the host the abort is ignored and
       the channel start goes ahead. The search then ends with the host's
       answer. The host takes the hand-off only after the AXI4-Lite request in
       progress has been answered, so a master that holds back a response
       also holds back the end of the search.
   * - abort while idle
     - Nothing happens.
   * - illegal settings
     - The search ends at once with error 4 (``BAD_CONFIG``): NB of 0 or above
       64, C or D of 0, C × D above 20, ``CODE_LENGTH`` other than 1,023, or
       ``dec_inc`` outside the range of the decimation.

Every search that was accepted ends with ``DONE`` and one ``ACQ_DONE`` event,
whether it found a result, found none, or ended with an error. A search that
ended with an error leaves the peak and second-peak registers as they were.
``ACQ_CYCLES`` counts the core cycles from the cycle in which the start
reaches the unit to the cycle in which the ``ACQ_DONE`` event is raised, and
the status register shows ``DONE`` from the next cycle on. ``ACQ_CYCLES`` and
``ACQ_START`` always describe the last accepted search, whatever its outcome.
``ACQ_HANDOFF_BLOCK`` changes only when the host answers a hand-off.

Reset
~~~~~

``core_rst_ni`` returns the engine to idle with every register at its reset
value. A front-end reset alone raises a stream break, which ends a search in
capture with ``STREAM_BREAK`` and leaves a search past capture running.

Cycle budget
------------

A cold search of one PRN over 64 bins with C = 1 and D = 1, from a 1 ms
snapshot already in the ring at 32 MHz, finishes within 560,000 core cycles
from start to ``DONE`` while 64 channels track. The terms are:

.. list-table::
   :header-rows: 1

   * - term
     - cycles
   * - capture of 2,000 words, yielding to the writer, with the code fill
       alongside
     - at most 2,300
   * - search, 4 code-phase groups × 64 bins × 2,046 samples
     - 523,776
   * - restart between groups, 256 × at most 16
     - at most 4,096
   * - last drain of 512 hypotheses and its pipeline
     - at most 540
   * - scan of 2,046 phases and threshold test
     - at most 2,120
   * - total
     - at most 532,832

The search term scales with C × D, so only the search at 1 ms × 1 dwell fits
the budget of 560,000 core cycles. The acceptance trials at 1 ms × 20 dwells
take 10,475,520 search cycles each.
