Conditioning
============

Each reader has its own ``mk_cond``. It takes the eight ADC samples of a cycle
(one word), removes the baseline, corrects MR asymmetry and scales the word
with a gain that holds the mean absolute output at a programmed target. Both
loops update once per cycle from one whole word. They restart at the first
word of every gate and run freely between gates.

Datapath
--------

For word *n* with ADC samples *d*\ :sub:`i` (lane *i*, 6-bit) the unit
computes, lane by lane:

.. list-table::
   :header-rows: 1

   * - Step
     - Value
     - Width
   * - Scale
     - *s*\ :sub:`i` = 4 · *d*\ :sub:`i`
     - 8-bit signed
   * - Baseline
     - *x*\ :sub:`i` = *s*\ :sub:`i` − ((*B*\ (*n*) + 32) >> 6)
     - 10-bit signed
   * - Square
     - *q*\ :sub:`i` = *x*\ :sub:`i` · *x*\ :sub:`i`
     - 16-bit unsigned
   * - Asymmetry
     - *y*\ :sub:`i` = sat10(*x*\ :sub:`i` + ((*A* · *q*\ :sub:`i` + 2\ :sup:`13`) >> 14))
     - 10-bit signed
   * - Gain
     - *z*\ :sub:`i` = sat8((*y*\ :sub:`i` · *G*\ (*n*) + 2\ :sup:`11`) >> 12)
     - 8-bit signed

All shifts are arithmetic. sat10 and sat8 clamp to the two's complement range
of 10 and 8 bits. *B* is the baseline estimate in Q8.6 (14-bit signed, the
integer part in output LSBs of *s*), and *G* is the gain in Q4.12 (16-bit
unsigned). *z* leaves as the conditioned sample.

Loops
-----

The baseline step of word *n* is
Δ\ *B*\ (*n*) = (64 · Σ\ :sub:`i` *x*\ :sub:`i`) >> (3 + ``BLR_SHIFT``),
and the gain step is
Δ\ *G*\ (*n*) = (256 · Σ\ :sub:`i` (``AGC_TARGET`` − \|\ *z*\ :sub:`i`\ \|)) >> ``AGC_SHIFT``.
The baseline loop has a latency of two words and the gain loop of three:

* *B*\ (*n*) = clamp(*B*\ (*n* − 1) + Δ\ *B*\ (*n* − 2), −8192, 8191)
* *G*\ (*n*) = clamp(*G*\ (*n* − 1) + Δ\ *G*\ (*n* − 3), 0, 65535)

A disabled loop (``BLR_EN`` or ``AGC_EN`` clear) holds its value. At a gate's
first word *g* the loops restart with *B*\ (*g*) = 0 and
*G*\ (*g*) = 64 · ``AGC_GAIN0``, and steps of words before *g* are dropped, so
*B*\ (*g* + 1) = *B*\ (*g*) and *G*\ (*g* + 1) = *G*\ (*g* + 2) = *G*\ (*g*).
The fields of the gate's set take effect at word *g*. After reset, and until
the first gate, *B* is 0 and *G* is 4096 (a gain of 1.0) with both loops
held.

Timing
------

Word *n* presented on the unit's input in cycle *c* leaves on its output in
cycle *c* + 7, with the gate marker that entered with it. The output is valid
in every cycle after reset.

Erasure flags
-------------

Two detectors mark thermal asperities and drop-outs. Both work on whole
words, so the eight flags of a word are always equal, and both read each word
near the entry of the datapath. The flag of word *n* leaves with word *n* in
cycle *c* + 7, so the seven-cycle datapath is the delay that makes the leading
extension possible. This delay is the same for every gate and with the
detectors on or off.

For word *n* the detectors form, from the values of the datapath table:

.. list-table::
   :header-rows: 1

   * - Value
     - Definition
   * - Excursion
     - *E*\ (*n*) = \|Σ\ :sub:`i` *x*\ :sub:`i`\ \|
   * - Amplitude
     - *M*\ (*n*) = Σ\ :sub:`i` \|\ *x*\ :sub:`i`\ \|
   * - Asperity hit
     - *h*\ :sub:`TA`\ (*n*) = ``TA_EN`` and *E*\ (*n*) > 8 · ``TA_THRESHOLD``
   * - Drop-out hit
     - *h*\ :sub:`DO`\ (*n*) = ``DROP_EN`` and
       *M*\ (*n*) · *G*\ (*n* − 3) < 128 · ``AGC_TARGET`` · ``DROP_THRESHOLD``

The drop-out test compares the pre-gain amplitude, scaled by the gain that
was applied to word *n* − 3, with ``DROP_THRESHOLD``/256 of the target. At a
gate's first word *g* the fields of the new set are used from word *g* on,
but *G*\ (*g* − 3) to *G*\ (*g* − 1) are still the gains of the words before
the gate.

Each detector keeps its own state. With *C* = ``TA_COUNT`` + 1 (or
``DROP_COUNT`` + 1) the state of word *n* is:

* run length *r*\ (*n*) = min(*r*\ (*n* − 1) + 1, 4) if *h*\ (*n*), else 0
* window end *w*\ (*n*) = (*r*\ (*n*) ≥ *C*)
* trailing count *t*\ (*n*) = ``ERASE_POST`` if *w*\ (*n*), else
  max(*t*\ (*n* − 1) − 1, 0)

so *w*\ (*n*) marks the last word of *C* consecutive hits. The lead of a
detector is *S* = min(``ERASE_PRE`` + *C* − 1, 3) words. The detector's flag
of word *n* is

  *f*\ (*n*) = *w*\ (*n*) or *w*\ (*n* + 1) … or *w*\ (*n* + *S*) or
  *t*\ (*n* − 1) > 0

and the word's erasure flag is the OR of both detectors' flags. An event of
*C* or more hit words is therefore flagged from ``ERASE_PRE`` words before
its first hit word to ``ERASE_POST`` words after its last hit word, provided
``ERASE_PRE`` + *C* ≤ 4. A larger sum shortens the leading extension to
4 − *C* words. The count, lead and ``ERASE_POST`` used for *w*\ (*n*),
*t*\ (*n*) and *f*\ (*n* − 3) are the fields in effect at word *n*.

The state runs across gates and between them. It is not cleared at a gate
edge, so an event that spans the end of one gate and the start of the next is
flagged in both. After reset *r*, *t* and every *w* are 0 and both detectors
are off until the first gate loads its fields.

Loop hold
~~~~~~~~~

Both loops stand still while an event is seen, so they do not follow it:

* The baseline step of word *n* is dropped, that is *B*\ (*n* + 2) =
  *B*\ (*n* + 1), when *h*\ :sub:`TA`\ (*n*) or *h*\ :sub:`DO`\ (*n*) is set
  or when either detector's *t*\ (*n* − 1) is above 0.
* The gain step of word *n* is dropped, that is *G*\ (*n* + 3) =
  *G*\ (*n* + 2), when the erasure flag of word *n* is set.

A gate restart takes precedence over a hold. With both ``TA_EN`` and
``DROP_EN`` clear, every flag is 0 and the loops behave exactly as described
under Loops.

Erased-bit count
~~~~~~~~~~~~~~~~

Timing recovery carries the flags to the baud samples (see the timing
recovery specification, section Interpolator). The detector sets the channel
metric of every flagged bit to zero on the first pass, and the engines apply
the flags kept in the slot on every global iteration.

The number of flagged bits among a sector's codeword bits is its erased-bit
count. The read line chain counts it on the beats that framing hands to the
line detector, and you read it from the ``ERASE_STAT`` register (see Control
and status registers, and the registers specification, Erasure statistics).

Verification
------------

``test-front_cond`` compares every conditioned word, marker and flag with the
C model with both detectors off, and ``test-front_cond_erase`` does the same
with them on. The tests below check the detectors without a model. Their
expected flags and counts come from where each event was placed.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``test-cond_erase``
     - ``mk_cond`` alone with words that sum to zero, and asperities and
       drop-outs of 1 to 40 words on word boundaries, one of them across a
       gate start, then the same events with both detectors off
     - The flag of every output word against the extension rule, including a
       cut lead and events shorter than the count, and the baseline and gain
       before and after each event (equal with the detectors on, changed with
       them off)
   * - ``test-rt_dropout``
     - Round trip at ratio 1.5 with a 150-bit drop-out of depth 0.9 at
       codeword bit 20,000
     - Sector decodes with status ``OK``, and the flagged codeword bits at the
       slot write lie between the bits inside the event shrunk by one word at
       each end and the bits inside the event grown by ``ERASE_PRE`` + 1 words
       before and ``ERASE_POST`` + 1 words after, plus one sample either side
   * - ``test-rt_asperity``
     - Two back-to-back gates at ratio 1.5, 40 cycles apart, with a saturating
       asperity from 400 bits before the second gate to its bit 7
     - Both sectors decode with status ``OK`` and each sector's flagged
       codeword bits lie in the same range as above

``test-rt_asperity`` passed in the last CI run (Release notes, "Continuous
integration"). With an earlier timing loop its second sector ended with status
``ITER`` with the detectors on or off, because the asperity covers the first
eight bits of its gate and with them the first window of the acquisition
estimator. Run with ``+ta_bits=390`` (a diagnosis option that never passes),
the asperity ends ten bits before the gate and both sectors decode.

The top-level tests above count flags on the framed codeword beats
(``cw_erase`` inside ``mk_read_path``), which give the position of every
flag, where ``ERASE_STAT`` gives only the sector's total.

The channel generator places events by bit index. ``--asperity
GATE:BIT:BITS:HEIGHT:DECAY`` adds a pulse of ``HEIGHT`` transition peaks at
the centre of bit ``BIT`` of gate ``GATE`` (counted from 1), which decays with
a time constant of ``DECAY`` bits and ends after ``BITS`` bits. ``BIT`` can be
negative, so an event can start in the previous gate. ``--dropout
GATE:BIT:BITS:DEPTH`` scales the written signal by 1 − ``DEPTH`` over the
same kind of span, and the noise is left as it is. Both options can be
repeated, and the sample span of every event is written to
``<out>.events``.
