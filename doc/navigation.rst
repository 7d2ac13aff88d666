Navigation data
===============

Data extraction turns the stream of epoch records of each channel into
navigation bits. It sits between the loop engine and the record writer, sees
every record the loop engine sends out, and keeps one state word per channel.
From the prompt I sums it finds the bit edge (bit sync), adds up the 20 prompt
values of each bit, searches the bits for the subframe preamble in both
polarities (frame sync), and packs the bits into navigation-bit records on
ring 2. Each epoch record leaves with the channel's data-extraction fields
appended, and so does the measurement record that it joins.

The bit sync and the preamble check with the time of week follow the
dissertation *Exploiting Asynchrony in GPS Receiver Systems to Enable
Ultra-Low-Power Operation*, section 3.3 (Data Extraction). The unit works from
the record alone: its prompt I sum, its epoch number, its
generation and the loop engine's mode and lock. Bit position is always taken
from the epoch number, so records that never arrive (a duty-cycle gap, a rate
switch) leave histograms, sums and bit counts aligned.

Epochs and positions
--------------------

Every record of a channel carries its 16-bit epoch number n. We call
``d = (n - n_prev) mod 2^16`` the distance from the channel's previous record.
A distance of 1 means no epoch was skipped.

Before bit sync the unit keeps a position ``s`` from 0 to 19 for each record.
The first record after a reset of the channel's state (see below) gets
``s = n mod 20``, and every later one ``s = (s_prev + d) mod 20``. Because the
position is carried from record to record, it stays right when the 16-bit
epoch number wraps (65,536 is not a multiple of 20).

After bit sync the same field holds ``j``, the epoch's place within its bit
(0 for a bit's first epoch, 19 for its last), again as ``j = (j_prev + d) mod
20``. The number of bit edges crossed since the previous record is
``q = floor((j_prev + d) / 20)``.

For example, when records 1,203 to 1,226 of a bit-synced channel are lost in
a gap, record 1,227 has d = 25. If record 1,202 had j = 15, record 1,227 gets
j = (15 + 25) mod 20 = 0 and q = 2. The bits of epochs 1,187 to 1,206 and
1,207 to 1,226 never see their last epoch, and record 1,227 begins a bit.

Bit sync
--------

The sign of a record is bit 19 of its 20-bit prompt I sum, so a sum of 0
counts as positive. A sign change is counted when all of these hold:

- the channel is not yet bit synced,
- the record is not the first after a reset of the channel's state,
- d = 1,
- the record's loop mode is not FLL (open loop and PLL records count),
- its sign differs from the sign of the channel's previous record.

The change is counted in bin ``s`` of the record, which is the place where a
bit would begin. Each of the 20 bins is 8 bits wide and saturates at 255.

After a bin is incremented to b (or stays at 255), bit sync is declared when
``b >= COUNT`` and ``b >= h_i + MARGIN`` for the value h_i of every other
bin, with COUNT
and MARGIN from ``DE_BIT_SYNC``. The comparison is on integers, so it cannot
wrap. With the reset values (COUNT 16, MARGIN 8) a clean signal with random data
syncs after 16 transitions, about 0.6 s.

The record that completes bit sync is the first epoch of a bit. Its own prompt
I starts the first bit sum, and from it on the field holds j (0 for this
record). The unit sends the loop engine one report, ``bit_sync_t`` of
``msl_pkg``, with:

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``chan``, ``gen``
     - channel and generation of the record
   * - ``epoch``
     - epoch number n of the record that completed bit sync
   * - ``edge_pos``
     - ``n mod 20``, where n is taken as the 16-bit epoch number

Bits therefore begin at epochs n + 20i (mod 2^16) for every integer i. The
report leaves the unit at most 100 core cycles after the record left the loop
engine, which is well inside the two epochs before record n + 2. The histogram
is not kept after bit sync, and the channel stays bit synced until its state
is reset.

Bit sums
--------

After bit sync the prompt I sums of a bit's records are added into a 25-bit
signed bit sum. A record with q = 0 adds its prompt I to the sum, and a record
with q >= 1 starts a new sum with its own prompt I. Twenty 20-bit values need
exactly 25 bits, so the sum never wraps.

A bit is complete, and the unit takes its value, at the record with j = 19.
The raw bit is 1 when the bit sum is negative and 0 otherwise, and the
magnitude is the absolute value of the sum (24 bits). A bit whose last epoch
is never seen is lost, while a bit that misses earlier epochs is still taken
from the records it has.

Consecutive complete bits are contiguous when no bit between them was lost.
The unit tracks this with a run count, the number of contiguous complete bits
ending at the current bit (saturating at 63):

- A record with q >= 1 sets the run to 0, unless the previous record had
  j = 19 and d <= 20 (then exactly the previous bit was complete, and the new
  one follows it).
- Each complete bit then adds 1 to the run.

Frame sync
----------

Every subframe of 300 bits begins with the preamble 10001011 in the TLM word.
Because the carrier loop can settle on either half cycle, the raw bits may be
inverted throughout, so the unit searches for 10001011 (normal polarity) and
01110100 (inverted). The unit keeps the last 32 raw bits in a shift register
``r`` (newest bit in ``r[0]``).

Bits are numbered k within a subframe, from 0 for the first preamble bit to
299, so the preamble ends at k = 7. The TOW count of the HOW word is bits 30 to
46, sent most significant first, and each of these bits is inverted when bit 29
(the last bit of the TLM word) is 1. Inverting the whole stream inverts bit 29
too, so the decoded TOW does not depend on polarity::

    tow(r) = r[16:0] XOR (r[17] ? 0x1FFFF : 0)     (taken when bit 46 is in r[0])

The next TOW count is ``next(t) = 0`` for t = 100,799 and ``t + 1`` otherwise.

Random data holds the preamble pattern about twice per subframe, so a
candidate is also checked against the parity of its TLM and HOW words, which
rejects almost every false one within 22 bits. A word ends at k = 29 (TLM) and
k = 59 (HOW). When its last bit is in ``r[0]``, the word's bits are
``D_i = r[30 - i]`` for i = 1 to 30, the last two bits of the word before are
``D29* = r[31]`` and ``D30* = r[30]``, and the data bits are
``d_i = D_i XOR D30*``. The parity holds when each parity bit equals the XOR
of its list:

.. list-table::
   :header-rows: 1

   * - parity bit
     - XOR of
   * - D25
     - D29*, d1 d2 d3 d5 d6 d10 d11 d12 d13 d14 d17 d18 d20 d23
   * - D26
     - D30*, d2 d3 d4 d6 d7 d11 d12 d13 d14 d15 d18 d19 d21 d24
   * - D27
     - D29*, d1 d3 d4 d5 d7 d8 d12 d13 d14 d15 d16 d19 d20 d22
   * - D28
     - D30*, d2 d4 d5 d6 d8 d9 d13 d14 d15 d16 d17 d20 d21 d23
   * - D29
     - D30*, d1 d3 d5 d6 d7 d9 d10 d14 d15 d16 d17 d18 d21 d22 d24
   * - D30
     - D29*, d3 d5 d6 d8 d9 d10 d11 d13 d15 d19 d22 d23 d24

Inverting every bit leaves the parity intact, so the check needs no polarity.

A channel's frame state is search, candidate or synced, with a polarity p
(0 normal, 1 inverted), the bit number k and a TOW count.

.. list-table::
   :header-rows: 1

   * - state
     - at a complete bit
   * - search
     - when the run is at least 8 and ``r[7:0]`` is 0x8B, a candidate of
       polarity 0 begins with k = 7, and when it is 0x74, one of polarity 1
   * - candidate
     - at k = 29 and k = 59, when the run is at least 32, the candidate fails
       unless the word's parity holds. At k = 46 the TOW is stored, and the
       candidate fails if it is above 100,799. At k = 307 it fails unless ``r[7:0]`` is the preamble of
       polarity p. At k = 346 the channel becomes synced with k = 46 and the
       TOW just decoded when that TOW equals next(stored TOW), and fails
       otherwise.
   * - synced
     - at k = 7, when the run is at least 8, frame sync is lost unless
       ``r[7:0]`` is the preamble of polarity p. At k = 46, when the run is at
       least 18, frame sync is lost unless the decoded TOW equals the TOW count
       held.

A failed candidate or a lost frame sync returns to search, and the same bit
is then examined as in the search state. This is how the polarity is found
afresh after a 180-degree slip: the next preamble arrives inverted, the synced
check at k = 7 fails, and that same preamble begins a candidate of the other
polarity, which is confirmed one subframe later.

A false preamble in the data becomes a candidate too. It almost always fails
the TLM parity at k = 29, and one that passes both parity checks (a copy of a
TLM and HOW inside the data, for example) fails 300 bits later, because the
bits there are not the preamble of its polarity or the TOW is not the next
count. The search then goes on. While a candidate
is open no other candidate is started, so a true preamble inside those 300
bits is found one subframe later.

The bit number is kept from the epoch numbers, not from the bits seen. At each
record the unit first moves the frame state by q:

- synced: k becomes k + q, and when that reaches 300 it wraps by 300 and the
  TOW count steps to next(TOW). A record with d >= 6,000 loses frame sync
  instead, because a gap of a subframe or more is not bridged.
- candidate: k becomes k + q, but a record that sets the run to 0 fails the
  candidate, because the candidate needs every bit of both preambles and both
  TOW words.

So in the synced state the TOW count always belongs to the subframe that holds
bit k (it is the HOW's count, the start time of the next subframe in units of
6 s). A check whose bits were partly lost in a gap is skipped, which is what
the run conditions above are for.

Navigation-bit records
----------------------

Complete bits go into a per-channel buffer of up to 64 bits with the epoch
number of its first bit's first epoch (the epoch of the bit's j = 19 record
minus 19, mod 2^16). The buffer holds raw bits, and they are corrected for
polarity only when a record is written.

At a complete bit:

1. When the buffer is not empty and the run is 1, the new bit does not follow
   the buffered ones. The buffer is written as a record, and the new bit starts
   a fresh buffer.
2. Otherwise the bit is appended. The buffer is written as a record when it
   then holds 64 bits, or when FRAME_SYNC or INVERTED (see the fields below)
   after this record differs from its value before the record. Opening or
   failing a candidate therefore writes no record.

A written record carries the bit sync, frame sync and polarity flags and the
TOW count that hold after the record that completed the bit (TOW 0 without
frame sync). Its bits are XORed with the polarity flag, so they are the
message bits whenever frame sync holds. Bits above the count are 0. The format
is the navigation-bit record in :doc:`interface`. At most one navigation-bit
record is written per epoch record.

A buffer that is not full when the channel's state is reset is discarded.

One record, step by step
------------------------

The rules above are applied to each record in this order. S is the channel's
state, and a record has epoch n, prompt I value p, lock and mode::

    if S is to be reset (see below):
        S = {epoch n, sign p < 0, lock, position n mod 20, bins 0, no bit sync}
        done
    d = (n - S.epoch) mod 2^16;  x = S.position + d
    position = x mod 20;  q = floor(x / 20)
    if not bit synced:
        count a sign change in bin position and maybe declare bit sync
        (declaring sets position 0, sum p, run 0, r 0, search, k 0, TOW 0,
        empty buffer, and sends the report)
    else:
        sum = (x >= 20) ? p : sum + p
        if x >= 20 and not (S.position == 19 and d <= 20): run = 0
        move the frame state by q (synced, candidate)
        if position == 19:
            run = min(run + 1, 63);  r = (r << 1 | (sum < 0)) mod 2^32
            candidate and synced checks, then the search on a failure or in search
            buffer and record rules 1 and 2
    S.epoch = n;  S.sign = p < 0;  S.lock = lock;  S.position = position

The checks and the search look at k after it was moved by this record's q.
A complete bit at the record that declares bit sync cannot occur, since that
record has j = 0.

Data-extraction fields
----------------------

After each record the unit appends these fields (``data_status_t``) to it on
its way to the measurement join, which puts the fields of the marked record
into beats 6 and 7 of the measurement record. The epoch record does not carry
them.

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - BIT_SYNC
     - the channel is bit synced
   * - FRAME_SYNC
     - the channel's frame state is synced
   * - INVERTED
     - frame sync with polarity 1
   * - BIT_COUNT
     - k, the record's bit within its subframe, with frame sync, else 0
   * - BIT_EPOCH
     - j, the record's epoch within its bit, with bit sync, else 0
   * - TOW
     - the TOW count of the record's subframe with frame sync, else 0

The GPS time at the start of the record's epoch is thus
``(TOW - 1) * 6 s + BIT_COUNT * 20 ms + BIT_EPOCH * 1 ms``.

``CH_DATA`` holds BIT_SYNC, FRAME_SYNC, INVERTED and EDGE of the channel's
latest record. EDGE is the edge position ``(n mod 20 - j) mod 20``, which is
the ``edge_pos`` of a bit-sync report made at that record, and 0 without bit
sync.

Resets of a channel's state
---------------------------

A channel's state is reset, and the record is then taken as the first record
of a fresh state, when:

- ``DE_CTRL.ENABLE`` has been clear since the channel's previous record,
- the channel has been idle since its previous record (a stop, an overrun or a
  stream break), or its generation differs from the stored one,
- the record's lock is 0 while the channel's previous record had lock 1 (loss
  of lock).

The first record of a fresh state sets its position, sign and lock, counts no
sign change and leaves every data-extraction field 0. Records that reach the
unit while ``DE_CTRL.ENABLE`` is 0 are passed on with every data-extraction
field 0, change no state and send no report. A channel that becomes idle reads
``CH_DATA`` = 0 at once.

Interrupts and registers
------------------------

FRAME_SYNC (``IRQ_STATUS`` bit 9) is raised when a channel's frame state
becomes synced. FRAME_LOSS (bit 10) is raised when a channel's frame sync is
lost while one of its records is processed, which is a failed check, a record
with d >= 6,000 or a loss of lock. A loss of lock raises it only when the
channel was frame synced before that record. A channel that stops, or ``DE_CTRL.ENABLE``
being cleared, raises neither.

The registers ``DE_CTRL``, ``DE_BIT_SYNC``, ``DE_MON`` and ``DE_NAV_COUNT`` are
listed with the register map in :doc:`interface`. ``DE_MON`` shows the bit sum
of one channel, so that a test can see the magnitudes that the records do not
carry.
