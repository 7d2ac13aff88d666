Numerics
========

This document fixes every number that the tracking path computes, so that the
reference model and the RTL agree bit for bit. Sample time is counted by the
sample index, a 64-bit count of samples written into the ring since the core
left reset (see the time base in :doc:`interface`). All arithmetic is two's
complement and wraps unless a rule says otherwise.

Sample values
-------------

Each sample occupies a 4-bit slot: I sign, I magnitude, Q sign and Q magnitude,
from the most significant bit down. A set sign bit means a negative value.

.. list-table::
   :header-rows: 1

   * - format (``FE_CFG.FORMAT``)
     - I value
     - Q value
   * - 0, 1-bit real
     - +1 or -1 from the sign bit; the magnitude bit is stored as 0
     - 0
   * - 1, 2-bit real
     - ±1 with the magnitude bit clear, ±3 with it set
     - 0
   * - 2, 2-bit complex
     - ±1 or ±3 as for 2-bit real
     - ±1 or ±3 from the Q bits

Format 3 is reserved and behaves as format 2. In the real formats the Q bits
of the slot are stored as 0, so neither the blanking detector nor the AGC
counts see them.

The front-end port applies two transforms before packing, both on the slot bits:

- I/Q swap (complex only) exchanges the I and Q bit pairs.
- Spectral inversion negates Q in the complex format (the slot's Q sign bit is
  inverted). In the real formats it negates every odd-numbered sample, counted
  from the first sample after the sample FIFO leaves its clear, which is always
  the first sample of a block. Swap is applied before inversion.

A blanked pair contributes zero to every sum. Blanking never changes the slot
bits written to the ring, only the blank mask.

Carrier NCO and wipe-off
------------------------

The carrier phase is a 64-bit accumulator, ``{carr_cycles[31:0], carr_phase[31:0]}``.
It advances by the 32-bit carrier increment, sign-extended to 64 bits, once per
sample. The phase used for sample ``k`` is the value before that sample's
advance, so the first sample of a channel uses the initial phase.

The octant ``o = carr_phase[31:29]`` indexes a 3-bit cosine and sine table:

.. list-table::
   :header-rows: 1

   * - o
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - cos
     - 2
     - 1
     - -1
     - -2
     - -2
     - -1
     - 1
     - 2
   * - sin
     - 1
     - 2
     - 2
     - 1
     - -1
     - -2
     - -2
     - -1

The entries are the cosine and sine at the centre of each octant scaled by two
and rounded, so the table has no bias. Wipe-off multiplies the sample by
``cos - j sin``::

    I' = I * cos + Q * sin
    Q' = Q * cos - I * sin

In the real formats Q is zero, so ``I' = I * cos`` and ``Q' = -I * sin``. The
largest magnitude of ``I'`` or ``Q'`` is 9.

Code NCO and taps
-----------------

The code phase is a chip index (10 bits, 0 to L-1, with L = ``CODE_LENGTH``) and
a 32-bit fraction of a chip. It advances by the 32-bit code increment once per
sample, in units of 2^-32 chip, and wraps at L chips. As for the carrier, sample
``k`` uses the phase before its own advance.

Think of an unwrapped prompt phase U (chips, growing without bound) of which the
code phase is U modulo L. The spacing d is ``(SPACING + 1) / 16`` chip, with
``SPACING`` from 0 to 7. For sample k:

- the prompt tap uses phase U, the early tap U + d, the late tap U - d;
- each tap's chip index is ``floor(tap phase) mod L``, so the early tap of the
  last chip reads chip 0 and the late tap of chip 0 reads chip L-1;
- each tap's epoch index is ``floor(tap phase / L)``.

The early tap therefore enters each epoch first and the late tap last. The chip
value is +1 for a code bit of 0 and -1 for a code bit of 1.

An increment that takes effect at a sample is used for that sample's own
advance, so the sample itself still uses the phase reached with the old
increment.

A channel starts with U equal to the programmed start phase, which lies in
[0, L), so its prompt epoch index is 0. At that point the early tap may already
be in epoch 1 and the late tap may still be in epoch -1. Late-tap samples of
epoch -1 are discarded.

A setting is legal only when the 16-sample word fits the five-chip window::

    15 * code_inc + (SPACING + 1) * 2^29 < 2^34

This is the rule 15 x (chips per sample) + 2 x spacing < 4 chips. The largest
legal spacing for some rates, with the nominal chip rate of 1.023 MHz:

.. list-table::
   :header-rows: 1

   * - sample rate
     - largest SPACING (d)
   * - 4.092 MHz
     - 0 (1/16 chip)
   * - 5.000 MHz
     - 6 (7/16 chip)
   * - 5.714 MHz (40/7)
     - 7 (1/2 chip)
   * - 8 MHz and above
     - 7 (1/2 chip)

A start whose initial code increment and spacing break the rule is refused (see
channel commands). A spacing change to a running channel that breaks it is
ignored, the channel keeps its spacing, and ``CH_STATUS.SPACING_REFUSED`` is set.

Code generator
--------------

Codes come from two Fibonacci LFSRs or from the code memory, chosen per channel
by ``CH_CFG.CODE_SOURCE``.

Each LFSR has N stages (the stored ``CODE_LFSR.STAGES1`` and ``STAGES2``, 2 to
10) held as a vector whose bit k-1 is stage k. Its output is stage N. One chip
step computes the feedback as the XOR of every stage k whose tap bit k-1 is set
(``CODE_LFSR.TAPS1``, ``TAPS2``), shifts stage k-1 into stage k for k = N down
to 2, and puts the feedback into stage 1. The code bit of chip n is the XOR of
the two outputs before the nth step. Both LFSRs are loaded with the channel's
seeds (``CH_SEEDS``) at chip 0 of every epoch, so chip n of an epoch is the
output after n steps from the seeds.

For example the GPS C/A code uses taps 0x204 (stages 3 and 10) and 0x3A6 (stages
2, 3, 6, 8, 9 and 10), both with 10 stages and L = 1,023. The first LFSR's seed
is all ones. The PRN is chosen by the second seed, which is the all-ones state
advanced by 1,023 minus the PRN's G2 delay, so that stage 10 gives the delayed
sequence that the phase selector would.

From the code memory, chip n of slot s is bit ``(s * 1024 + n) mod 64`` of
64-bit word ``(s * 1024 + n) / 64``, with bit 0 the least significant.

Accumulation and epochs
-----------------------

For each tap and for I and Q the lane forms the sum over the samples of one
epoch of that tap::

    sum_I = sum of I' * chip    sum_Q = sum of Q' * chip

with blanked pairs contributing zero. The sums are 20-bit signed. Every code
increment in use must give epochs of at least 1,024 and fewer than 58,000
samples (1,024 x code_inc <= L x 2^32 < 58,000 x code_inc), so that a block
holds at most one prompt boundary and no sum overflows. Software keeps to
this, and the hardware does not check it.

Epoch record n holds the early, prompt and late sums of epoch n. It is complete
when the late tap enters epoch n+1 and is posted then. Records start at n = 0,
and the 16-bit epoch number wraps.

The prompt boundary m is the first sample whose prompt epoch index is m. Three
things happen around it:

- The tracking configuration (``CH_TRACK``: spacing, integration length and
  profile) read at the start of the block that contains boundary m takes effect
  at boundary m itself. Samples from m on use the new spacing for all three
  taps. The record of epoch m carries the flag ``CFG_CHANGED`` when the setting
  differs from the one before (record 0 never carries it). Applying the spacing exactly at the prompt
  boundary is what keeps every tap's epoch index from going backwards.
  A setting written with ``AT_EPOCH`` is chosen per block by the epoch of the
  block's boundary, as :doc:`interface` describes, and applied at that boundary
  in the same way.
- The code and carrier increments of the channel's rate-table entry, read at the
  start of the block that contains boundary m, take effect from the first
  sample of the word after the word that holds boundary m. When that word is
  the last of its block, they take effect at the start of the next block.
- Before the block that contains boundary m may start, the loop engine must
  have acknowledged record m-2. This is what makes each loop update land one
  code period after the epoch it was computed from, whatever the scheduling.

Legality is checked with the code increment in force at the start of the
block. A ``CH_TRACK`` setting that is not legal is ignored whole (spacing,
integration length and profile), and the record carries no flag.

Measurement latch
-----------------

At each latch sample S (see the time base) the lane stores, for every channel
whose samples include S, the state it uses for sample S: the code phase, the
prompt epoch index of S, the carrier phase and cycles and both increments in
force. A channel's samples include S when S is at or after the channel's start
and the channel is active when the lane reaches S.

The record that carries ``LATCH_MARKER`` is the record of epoch m, where m is the
first prompt boundary strictly after S. Its loop-engine and data-extraction
fields, joined with the stored state, form the measurement record. The marker is
held in the context until boundary m, so it is never set in a record of an
epoch that began before the latch.

Initialization arithmetic
-------------------------

A host start gives frequencies, and the loop engine turns them into increments
with ``FE_RATE_K``, which holds 2^32 / fs as an unsigned fixed-point number with
20 fraction bits (UQ12.20)::

    code_inc = (CH_CODE_FREQ * FE_RATE_K + 2^27) >> 28      (unsigned, 64-bit product)
    carr_inc = (CH_CARR_FREQ * FE_RATE_K + 2^27) >>> 28     (signed, 64-bit product)

Both keep the low 32 bits of the shifted result. ``CH_CODE_FREQ`` is unsigned and
``CH_CARR_FREQ`` signed, each with 8 fraction bits (1/256 Hz or chip/s). For
example at fs = 40/7 MHz, ``FE_RATE_K`` = round(2^52 / fs) = 788,129,935 and
1.023 MHz gives ``code_inc`` = 768,906,520.

In open-loop mode the host writes increments directly (``CH_OL_CODE_INC``,
``CH_OL_CARR_INC``) together with the epoch at which they take effect
(``CH_OL_EPOCH``). The loop engine writes them into the rate table when it
acknowledges record ``CH_OL_EPOCH - 2`` or any later record, so they apply from
the word after prompt boundary ``CH_OL_EPOCH`` provided the write reaches the
block in time. A write that arrives after record ``CH_OL_EPOCH - 2`` has been
acknowledged applies at the next boundary whose block has not yet started.
Tests write them at least two epochs early.

Tracking loops
--------------

A channel in closed loop (``CH_CFG.OPEN_LOOP`` clear) runs a delay-locked loop
on the code and a frequency- or phase-locked loop on the carrier. Every epoch
record passes through the loop engine, but the loops only update at the end of
a coherent window of 1 to 20 records. The new rates go into the rate table
before the record is acknowledged, so an update computed from record n applies
from prompt boundary n+2, as in open loop.

In this section ``x >>> k`` is an arithmetic shift right (rounding towards minus
infinity), ``|x|`` is the absolute value, and ``sat`` clamps to the range of the
named width. ``d`` and every difference of epoch numbers are taken modulo 2^16.
The loop state of a channel is cleared at every start (see `Start and mode
control`_), and an open-loop channel never touches it. Its records carry zero in
every loop field, exactly as before the loops existed.

Record terms
~~~~~~~~~~~~

Each record of epoch n contributes these terms, computed from its 20-bit sums
(E = early, P = prompt, L = late)::

    env(I, Q) = max(|I|, |Q|) + (min(|I|, |Q|) >> 2)
    ae = env(EI, EQ)                 al = env(LI, LQ)
    ci = sat11(PI >>> 3)             cq = sat11(PQ >>> 3)     (clamped to -1024..1023)
    cw = ci * ci + cq * cq

``env`` is the Robertson magnitude approximation (between 12% low and 3% high). The early
and late envelopes are summed non-coherently, so a data bit edge never cancels
them. ``ci``, ``cq`` and ``cw`` feed the C/N0 estimate only.

Bit grid and coherent windows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every record gets a grid position ``b`` from 0 to 19. Before bit sync the grid
starts at the first record of the channel, and after bit sync it starts at the
first epoch of every navigation bit. With ``last`` the epoch of the channel's
previous record and ``d = n - last``:

- The first record after a start has ``b = 0``.
- The record at which bit sync takes effect (see `Bit sync`_) has
  ``b = (S.epoch + 20 - S.edge + (n - S.epoch)) mod 20``, with S the bit-sync
  report and ``n - S.epoch`` taken modulo 2^16 before the sum.
- Any other record has ``b = (b_last + d) mod 20``.

The sums in these rules are unsigned and at most 18 bits wide, and the modulo
is exact. Note that epoch numbers wrap at 65,536, which is not a multiple of 20,
so the grid is carried from record to record and never recomputed from n alone.

Each 20-epoch grid cell is split into coherent windows of N epochs, with N the
integration length (``INT_LEN`` + 1) in the record's own configuration. The
windows start at positions 0, N, 2N and so on, and the last window of a cell is
cut short at position 19 when N does not divide 20. An integration length above
20 behaves as 20. For example N = 6 gives
windows of 6, 6, 6 and 2 epochs. So once bit sync is in force no window spans a
bit edge, and before bit sync a window of more than 1 ms may span one. A record
has the window position ``w = b mod N`` and ends its window when ``w = N - 1``
or ``b = 19``.

A record starts new sums (a restart) when any of these holds:

- it is the first record after a start,
- bit sync takes effect at it,
- it carries ``CFG_CHANGED``,
- ``d > w``, which means the previous record belongs to an earlier window.

In the normal case ``d = 1``, so the last rule restarts the sums exactly at
``w = 0``. On a restart the window sums become the record's own terms and the
window is complete when ``w = 0``. Otherwise the terms are added and the window
stays complete only when ``d = 1``. A window that loses records to a gap simply
ends at its grid position with fewer terms. When its last epoch is skipped it
never ends, and the next record restarts the sums.

The window sums are::

    SE = sum of ae      SL = sum of al      (24-bit unsigned)
    SI = sum of PI      SQ = sum of PQ      (24-bit signed)

They wrap at 24 bits, which cannot happen at sample rates up to 32 MHz.

Discriminators
~~~~~~~~~~~~~~

Every ratio goes through one quotient rule, which the divider computes
exactly::

    div(num, den) = 0                                        when den = 0
                  = s * min(floor(|num| * 2^15 / den), 32767)  otherwise

with ``s = -1`` when ``num < 0`` and ``s = 1`` otherwise. The result is a signed
16-bit value in units of 2^-15. At the end of every window, in FLL and PLL mode
alike, we compute:

.. list-table::
   :header-rows: 1

   * - output
     - definition
   * - DLL ``tau``
     - ``div(SE - SL, SE + SL)``
   * - PLL ``phi``
     - ``div(SI < 0 ? -SQ : SQ, |SI| + |SQ|)``
   * - FLL ``nu``
     - ``div(dot < 0 ? -cross : cross, |cross| + |dot|)``, only when valid

Both the PLL and the FLL use a pseudo-angle, ``sin / (|sin| + |cos|)`` of the
phase angle or of the phase change, which is close to the angle in radians for
small angles and never exceeds one. Taking the sign of I (or of ``dot``) makes
both insensitive to a data bit flip, as in a Costas loop.

The FLL compares the prompt of this window (2) with the prompt of the previous
window (1), each reduced to 10 bits with its own shift::

    v = (SI < 0 ? ~SI : SI) | (SQ < 0 ? ~SQ : SQ)      (bitwise, 24 bits)
    k = max(0, bitlength(v) - 9)                      (bitlength(0) = 0)
    i = SI >>> k        q = SQ >>> k                  (both in -512..511)

    cross = i1 * q2 - q1 * i2        dot = i1 * i2 + q1 * q2

The ratio does not depend on the shifts, so only the reduced values of the
previous window are kept. ``nu`` is valid when this window is complete and the
channel holds a previous prompt. The previous prompt is dropped by the first
record, by a restart for bit sync or ``CFG_CHANGED``, and by any record with
``d`` other than 1. At every window end the reduced prompt is kept as the
previous one when the window was complete, and dropped otherwise. So the first
window after a start, a gap or a change never has a valid ``nu``. Two
consecutive windows on either side of a bit edge still give the right sign,
because of ``sign(dot)``.

Loop filters
~~~~~~~~~~~~

The carrier state is the Doppler ``D`` (signed 32 bits, Q16.16 Hz, so from
-32,768 Hz to just below 32,768 Hz). The code loop keeps no state. Gains come
from the profile in the window's last record (``PROFILE``), are unsigned
UQ5.10 (0 to just below 32) and are applied per update. Thresholds, counts,
handoff times and the C/N0 smoothing likewise come from the profile of the
record being processed::

    t1 = (K1 * phi) >>> 9      t2 = (K2 * phi) >>> 9      (Hz, Q16.16)
    tf = (KF * nu)  >>> 9                                  (Hz, Q16.16)
    td = (KD * tau) >>> 17                                 (1/256 chip/s)

In FLL mode::

    D' = sat32(D + tf)          when nu is valid, else D' = D
    F  = D'

In PLL mode::

    D1 = sat32(D + t2)
    D' = sat32(D1 + tf)         when ASSIST is set and nu is valid, else D' = D1
    F  = sat32(D' + t1)

``sat32`` clamps to the signed 32-bit range. The new frequencies are::

    carrier (1/256 Hz)   = LOOP_IF + (F >>> 8)                       (wraps at 32 bits)
    aid (1/256 chip/s)   = ((D'[31:16] * 10894) + ((D'[15:0] * 10894) >> 16)) >>> 16
    code (1/256 chip/s)  = LOOP_CODE_FREQ + aid + td                 (wraps at 32 bits)

``D'[31:16]`` is signed and ``D'[15:0]`` unsigned, so ``aid`` equals
``floor(D' * 10894 / 2^32)``, the Doppler divided by 1,540 (the ratio of the L1
carrier to the C/A chip rate) in code units. Both frequencies become increments
by the start rule of `Initialization arithmetic`_, with ``FE_RATE_K`` as it is
when the record passes::

    code_inc = (code * FE_RATE_K + 2^27) >> 28
    carr_inc = (carrier * FE_RATE_K + 2^27) >>> 28

A window end in closed loop always writes both increments into the rate table.
Records that end no window leave the table alone.

For a feel of the numbers with 1 ms windows: KD = 2.0 gives a DLL of about
1 Hz with half-chip spacing, K1 = 6.37 and K2 = 0.128 a PLL of about 15 Hz
(damping 0.7), and KF = 6.37 an FLL of about 10 Hz. K2 scales with the window
length, while K1, KF and KD do not.

Lock detectors
~~~~~~~~~~~~~~

Both detectors are up-down counters from 0 to ``COUNT`` with a flag. A window
passes the PLL test when ``|phi| <= PLL_THRESHOLD * 128`` and the FLL test when
``nu`` is valid and ``|nu| <= FLL_THRESHOLD * 128``. For each test that is
evaluated::

    c' = pass ? min(c + 1, COUNT) : max(c - 1, 0)
    lock' = (c' == COUNT) ? 1 : (c' == 0) ? 0 : lock

The FLL test runs at every window end with a valid ``nu``, in either mode. The
PLL test runs at every window end in PLL mode only.

C/N0 estimate
~~~~~~~~~~~~~

The estimate uses the narrow-wide power ratio over the 20-epoch grid cells.
Cell sums ``NI``, ``NQ`` (sums of ``ci``, ``cq``) and ``W`` (sum of ``cw``)
restart like the window sums, except that ``CFG_CHANGED`` does not restart
them and the cell position ``b`` takes the place of ``w``: a record restarts
them when it is the first, when bit sync takes effect at it, or when
``d > b``. A cell is complete when it restarted at ``b = 0`` and every later
record had ``d = 1``. At ``b = 19`` of a complete cell::

    q = div(NI * NI + NQ * NQ, 32 * W)

``q`` is the ratio NP of narrow to wide power in units of 2^-10 (0 to 20,480).
The estimate ``mu`` is smoothed with ``a = LOOP_CN0.SHIFT``::

    mu' = q                          at the first complete cell after a start
    mu' = mu + ((q - mu) >>> a)      after that

The record carries ``mu`` as its 16-bit C/N0 field (0 until the first complete
cell). With M = 20 and T = 1 ms the host converts it as::

    C/N0 (dB-Hz) = 10 log10((mu/1024 - 1) / (20 - mu/1024) / 0.001)

.. list-table::
   :header-rows: 1

   * - C/N0
     - mu / 1024
     - field
   * - 25 dB-Hz
     - 5.56
     - about 5,690
   * - 35 dB-Hz
     - 15.43
     - about 15,800
   * - 45 dB-Hz
     - 19.42
     - about 19,890

Note that ``ci`` and ``cq`` clamp above about 8,190 per millisecond, which
limits the estimate on very strong signals.

Start and mode control
~~~~~~~~~~~~~~~~~~~~~~

A start of a closed-loop channel clears the loop state and sets::

    D = sat32(clamp(CH_CARR_FREQ - LOOP_IF, -2^23, 2^23 - 1) << 8)

The difference is taken in 33 bits. The channel starts in FLL mode with
``entry = 0``, both lock counters and flags at 0, no previous prompt, no bit
sync, no bit-sync report waiting and no C/N0 estimate. ``entry`` is the epoch at which the channel last
entered FLL, and ``wake`` selects which handoff time applies.

Mode changes follow these rules, in this order for each record:

#. Wake. A record other than the first with ``d >= 2`` (a duty-cycle gap or any
   other skip) puts the
   channel in FLL with ``entry = n`` and ``wake = 1``. The PLL counter and flag
   are cleared, and the FLL counter and flag are kept.
#. At a window end the filters run in the mode then in force, and the FLL test
   and (in PLL mode) the PLL test are evaluated.
#. Handoff. At a window end in FLL mode, when ``n - entry >= H`` and the FLL
   flag is set, the channel moves to PLL. H is ``LOOP_HANDOFF_MS.WAKE`` when
   ``wake`` is set and ``LOOP_HANDOFF_MS.START`` otherwise. The PLL counter is
   set to ``COUNT`` and its flag to 1, and ``wake`` is cleared.
#. Loss of lock. At a window end in PLL mode where the PLL flag goes from 1 to
   0, the channel moves to FLL with ``entry = n`` and ``wake = 0``, both the FLL
   counter and flag are cleared, the channel's bit in ``LOOP_LOL`` is set and
   ``IRQ_STATUS.LOSS_OF_LOCK`` is raised.

The window of a record is filtered in the mode in force after step 1, and a
handoff or loss of lock applies from the next window. Since ``n - entry`` is
taken modulo 2^16, an FLL that has not locked within 65.5 s starts its wait
again.

A record reports the state after all four steps: the mode, the lock flag of
that mode (FLL flag in FLL mode, PLL flag in PLL mode) and ``mu``.

The FLL pulls in from a start whose Doppler error is below 1 / (4T) of the
window length T, which is 250 Hz with 1 ms windows, because ``sign(dot)`` folds
larger phase changes.

Bit sync
~~~~~~~~

Data extraction reports bit sync with the epoch n of the record that completed
it and the edge position e. The position of record n in its bit is
``(n - e) mod 20``, with n the 16-bit epoch number. The loop engine applies the
report at the first record of the channel whose epoch m satisfies
``(m - (n + 2)) mod 2^16 < 2^15``, so the result does not depend on how long
data extraction took. Data extraction must deliver the report before record
n+2 of that channel reaches the loop engine. A later report overrides one that
has not yet taken effect, and a report for another generation is ignored.
