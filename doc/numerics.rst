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

Each LFSR has N stages (``CODE_LFSR.STAGES1`` and ``STAGES2``, 2 to 10) held as a
vector whose bit k-1 is stage k. Its output is stage N. One chip step computes
the feedback as the XOR of every stage k whose tap bit k-1 is set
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

with blanked pairs contributing zero. The sums are 20-bit signed. The legality
rule bounds an epoch to fewer than 58,000 samples, so a sum cannot overflow.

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
