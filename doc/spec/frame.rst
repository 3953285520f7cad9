Framing
=======

``mk_frame`` finds the sync mark of each read gate in the equalizer's
tentative bits, aligns the stream so that codeword bit 0 sits in lane 0, and
hands the line detector one beat per eight codeword bits, followed by one pad
beat. It also reports the outcome of each gate: sync found, no sync, or
truncated.

Bit positions
-------------

Framing numbers the bits of a gate from the beat that carries the gate's
start marker, lane 0 of that beat being position 0. Timing recovery places
the gate's first baud sample in any lane of that beat, so position 0 can lie
up to seven bits before the gate, and software sets ``SYNC_START`` with that
in mind. Positions saturate at 65,535.

Preamble qualification
----------------------

Framing searches for a sync mark only once the gate's tentative bits look
like the 2T preamble. A bit at position *p* breaks the preamble when it equals
the bit at *p* − 2. For positions 0 and 1 that bit is one of the last two bits
of the input beat before the gate's start beat, whichever gate it belonged to.
Before the first input beat after reset these two bits read as 0.

Qualification looks at windows of *W* = 32 + ``QUAL_EXT`` consecutive bits
that lie wholly inside the gate. The window that ends at position *p* exists
for *p* ≥ *W* − 1, holds positions *p* − *W* + 1 to *p*, and passes when it
contains at most ``QUAL_BREAKS`` breaks. The preamble is qualified from the
input beat after the first beat that holds the last position of a passing
window, and it stays qualified for the rest of the gate. No match is accepted
in a beat before the preamble is qualified.

With ``QUAL_BREAKS`` and ``QUAL_EXT`` both 0 a passing window is a run of 32
bits with no break, so the preamble is qualified from the beat after the one
in which such a run first ends.

The fields are taken with the rest of rows 2 and 3 at the gate's start beat,
so back-to-back gates each use the tolerance of their own zone set. A gate
start clears the qualification, and no break or window of an earlier gate
counts in the new one. Only the two bits compared at positions 0 and 1 come
from before the gate.

Sync mark search
----------------

For every bit position *p* of a beat, framing counts the mismatches between
SM1 and the bits ending at *p*, mark bit *i* against the bit at
*p* − ``SM1_LEN`` + 1 + *i*, for the last 32 mark bits only
(*i* ≥ ``SM1_LEN`` − 32). The same is done for SM2 when ``SM2_EN`` is set.
A mark matches at *p* when its count is at most its tolerance and *p* lies in
its window.

.. list-table::
   :header-rows: 1

   * - Mark
     - Window of *p*
     - Codeword bit 0 at
   * - SM1
     - ``SYNC_START`` ≤ *p* < ``SYNC_START`` + ``SYNC_LEN``
     - *p* + 1 + ``GAP_LEN`` + ``SM2_LEN`` (the last term only with
       ``SM2_EN``)
   * - SM2
     - the SM1 window moved by ``GAP_LEN`` + ``SM2_LEN``
     - *p* + 1

In one beat the match with the fewest mismatches wins, and the lowest lane
wins a tie. An SM1 match in a beat is preferred to an SM2 match in the same
beat.

The first match of a gate is the candidate and is reported as sync found. It
is tentative up to and including position *p*\ :sub:`0` + ``SYNC_MARGIN`` +
*L*, where *p*\ :sub:`0` is its position and *L* the length of its mark.
Within that span a later match of the same mark with strictly fewer
mismatches replaces it. Codeword beats then start again from the new
codeword bit 0, with the first-beat flag set once more, so the slot write
restarts at address 0. Software sets ``SYNC_START`` a margin before the
nominal end of SM1 and ``SYNC_MARGIN`` to that margin, so a false match
inside the preamble is always followed, within the tentative span, by the
true mark.

Codeword beats
--------------

From codeword bit 0 framing emits 4,100 + 32 · *MB* codeword beats and then
one pad beat, which carries the first eight pad bits and the last-beat flag.
Each beat carries the equalized samples, the erasure flags and the input
samples of its eight bits. A beat leaves as soon as the input beat that holds
its last bit has been searched, so beats follow the input's valid pattern.

Outcomes
--------

.. list-table::
   :header-rows: 1

   * - Case
     - Event
   * - First match of the gate
     - ``o_sync``
   * - Pad beat emitted
     - ``o_done``
   * - Both windows passed with no match, or the gate ended before a match
     - ``o_nosync``
   * - The gate ended after a match and before the pad beat
     - ``o_trunc``

A sector that sync found is always closed toward the line detector, because
the scheduler frees a truncated sector's slot only at its line end. When the
gate ends after a match and before the pad beat, framing therefore emits, in
the cycles right after the truncation event, a stop beat (last-beat flag set)
if codeword beats of the current candidate were already sent, or a start beat
followed by a stop beat in the next cycle if none was. A replaced match
counts as a new candidate, so a gate that ends after a replacement and before
the new candidate's first codeword beat is closed with a start beat and a stop
beat. The lanes of these closing beats carry no
meaning. They follow the truncation event by one and two cycles and need no
input beat.

An event carries the gate's tag in ``o_tag``. The beat that carries the
gate's stop marker ends the gate, and no codeword beat is emitted from it or
after it, so the gate must cover the pad beat and the beat that follows.
A beat that carries both markers starts and ends its gate, which yields
``o_nosync`` with its own tag.

Timing
------

Framing takes the fields of rows 2 and 3 at the beat that carries the gate's
start marker, and the code's *MB* at the same beat. A codeword beat, and any
event, leaves five cycles after the input beat that completes it is
presented. The windows have passed with the first beat whose lane 0 lies
beyond both of them, so a no-sync event for closed windows leaves five
cycles after that beat.

Verification
------------

``make test-frame_qual`` drives ``mk_frame`` alone. Each gate's tentative
bits are built from a list of break positions, and the 4-bit SM1 (1, 1, 0, 0)
is searched from position 0, so the first match falls in the first qualified
beat and its event cycle and codeword alignment show that beat. The testbench
computes the expected qualified beat from the rule above and checks that the
zero fields give the same beat as a run of 32 bits. The 15 directed gates
cover the first gate after reset, breaks below, at and above the tolerance,
breaks on both edges of a window, breaks leaving the window, the recommended
48-bit window, the widest window, valid gaps, a preamble that never
qualifies, and two back-to-back gates that differ only in their tolerance.
Each directed gate that qualifies also has a match in the beat before its
qualified beat, so a qualification one beat early or late is seen. 60 more
gates draw the fields, the break density and the gaps from a fixed seed.

``make test-frame_replace`` drives ``mk_frame`` alone with the input beats of
each gate on consecutive cycles. Its 12 gates hold copies of a 32-bit SM1 or
SM2 that repeats every eight bits, so copies in consecutive beats overlap,
and the testbench flips bits to give each copy its mismatch count. It redraws
the data until the matches it finds by the rules above are exactly the
planted ones, and derives the expected candidates from that list. The gates
cover later matches with as many or more mismatches, in the next beat and
some beats later, which leave the candidate in place. They also cover a match
with fewer mismatches in the next beat, which replaces it, and chains in which
an equal count after a replacement is ignored and a lower one replaces again,
for both marks. Two more gates put a better SM1 on the last position of the
tentative span and one position past it. The testbench checks every event
cycle and every codeword beat's cycle, flags and positions. It accepts either
outcome for a replaced candidate's codeword beat whose last bit lies in the
replacing input beat, because this section does not define it.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
   * - ``make test-frame_qual``
     - Pass, 75 gates, every event cycle and first codeword beat as expected
   * - ``make test-frame_replace``
     - Pass, 12 gates, every event cycle and codeword beat as expected
   * - ``make test-front_chain``, ``make test-front_chain_tdmr``
     - Pass against the C model, including its four qualification gates
