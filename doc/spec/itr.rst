Timing recovery
===============

``mk_itr`` resamples the free-running conditioned samples at the bit instants.
An NCO lays every bit instant of an eight-sample window in one cycle, a
polyphase interpolator per reader computes the baud samples at those instants,
and a 16-entry elastic buffer packs them into eight-sample beats. The loop
starts each gate with one combined phase and frequency correction from a
preamble estimator that reads the samples 34 cycles before the interpolator
does, then a Mueller-Muller detector on a short path drives a second-order
loop for the rest of the gate. For a programmed number of bits after the
combined correction the loop runs on a pair of acquisition gains, which
remove the frequency error that the preamble fit leaves, and then on its
tracking gains. The loop's phase correction reaches the
interpolator's position stage as an offset on instants that are already laid,
so it acts on the samples that leave the interpolator two cycles after the
detector has formed it.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_data``
     - in
     - READERS x 8 x 8
     - Conditioned samples, lane 0 first in time
   * - ``i_erase``
     - in
     - READERS x 8
     - Erasure flag per sample
   * - ``i_mark``
     - in
     - ``mark_t``
     - ``start`` with the gate's first word, ``stop`` with the first word after
       the gate, ``set``, ``tag`` and ``record`` valid with ``start``
   * - ``i_zrow``
     - in
     - ``zrow_t``
     - Zone row bus, row 0 is taken
   * - ``o_valid``
     - out
     - 1
     - A beat of eight baud samples is present
   * - ``o_data``
     - out
     - READERS x 8 x 8
     - Baud samples, lane 0 first in time
   * - ``o_erase``
     - out
     - READERS x 8
     - Erasure flag per baud sample
   * - ``o_mark``
     - out
     - ``mark_t``
     - ``start`` on the beat that holds the gate's first baud sample, ``stop``
       on the beat that holds the first baud sample after the gate, ``set``,
       ``tag`` and ``record`` valid with ``start``
   * - ``o_start_lane``, ``o_stop_lane``
     - out
     - 3, 3
     - Lane of the marked baud sample within its beat, the last stop when a
       beat holds two

``o_valid``, ``o_data`` and ``o_erase`` come straight from registers, and the
markers are decoded from registered flags. Baud samples flow in every cycle,
inside and outside gates, and downstream never pushes back. The parameter
``READERS`` is 1 or 2, and ``ELASTIC_DEPTH`` is 16.

On a beat that holds a start, ``stop`` is set only by a stop in a later lane,
which ends the gate that starts in that beat, because a stop at or before the
start lane belongs to the previous gate and the start ends that gate
downstream. Such an earlier stop sets ``prior_stop`` instead, which only the
framing unit's assertions read.

Timing
------

Cycle *c* below is the cycle in which the NCO lays the instants of window
*c*, the eight samples of the ADC word that entered ``i_data`` in cycle
*c* − 35. Every latency in the table is fixed.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - Word enters ``i_data``
     - *c* − 35
   * - Word registered, seen by the estimator
     - *c* − 34
   * - Word leaves the delay line (the next window of cycle *c* − 1)
     - *c* − 1
   * - Instants of window *c* laid, ``mu`` and the bit count updated
     - *c*
   * - Interpolator stages (positions, taps, products)
     - *c* + 1 to *c* + 3
   * - Baud samples of window *c* enter the elastic buffer and the short path
     - *c* + 4
   * - Short equalizer output registered
     - *c* + 5
   * - Acquisition flag of window *c* chooses the phase gain pair
     - *c* + 5
   * - Phase correction *φ* and error *E* registered
     - *c* + 6
   * - Acquisition flag of window *c* chooses the frequency gain pair
     - *c* + 6
   * - *φ* offsets the positions of windows *c* + 5 and *c* + 6, and enters
       ``mu`` for window *c* + 7
     - *c* + 6
   * - Frequency register *F* updated, period multiples formed from it
     - *c* + 7
   * - Frequency correction first used
     - *c* + 8
   * - Earliest beat holding a sample of window *c*
     - *c* + 6

A row gives the first cycle in which a registered value is seen. The phase
correction formed from window *c* thus moves every instant from window
*c* + 5 on, and the frequency correction every window from *c* + 8 on.

NCO
---

Positions are in samples from lane 0 of the current window, unsigned with 22
fraction bits in 28 bits, which holds ``mu`` + 8\ *P* at the largest ``mu``
and period. ``mu`` (26 bits, Q4.22) is the position of the first instant
of the window. The period is

  *P* = clamp(``RATIO`` + *F*, 1.0, 4 − 2\ :sup:`−22`)

where *F* is the loop's frequency register (24-bit signed Q2.22). In cycle
*c* the multiples *M*\ :sub:`k` = *k* · *P* for *k* = 0 to 8 are registered
for use in cycle *c* + 1. The instants of the window are
*p*\ :sub:`k` = ``mu`` + *M*\ :sub:`k`, and the window yields
*n* = the number of *k* < 8 with *p*\ :sub:`k` < 8, so no window yields more
than 8. The recursion is

  ``mu`` ← clamp(*p*\ :sub:`n` − 8 + *φ* + *s*, 0, 2\ :sup:`26` − 1)

with *φ* the loop's phase correction of that cycle and *s* the acquisition
step in the one cycle it is issued. The bit count *b* of the window's first
instant advances by *n* each cycle and saturates at 65,535.

Each window normally yields 3 to 8 instants. The window that takes the
acquisition step can yield 2 at ratios above 2.0, because the step adds up to
one bit of delay. A phase gain far above the recommended one can carry ``mu``
to 8 samples or more. Such a window yields no instant, and a stop marker that
falls in it moves to the first instant laid after it, which can be the next
gate's first instant.

Gate start
~~~~~~~~~~

The gate's first word is marked *g*. In cycle *g* − 1 the multiples are
formed from the gate's ``RATIO`` with *F* = 0. At the end of that cycle the
NCO side loads the gate's zone row and the loop clears *F*, *φ* and the
error register *E*, so all three are zero in cycle *g*. The loop updates
formed in cycle *g* − 1 are discarded, because the clear wins. In cycle *g*
the NCO uses ``mu`` = 0 and *b* = 0, so the first instant sits on lane 0 of
the gate's first word (zero-phase start) and the NCO runs at the nominal
``RATIO`` until the combined correction.

From cycle *g* every stage reads the new row in the cycle in which it
computes, whichever window it is working on. For window *c* these cycles are:

.. list-table::
   :header-rows: 1

   * - Field
     - Used in cycle
   * - ``RATIO`` (period multiples)
     - *c* − 1
   * - ``HANDOVER`` (tracked flag)
     - *c*
   * - ``ACQ_LEN`` (end of the acquisition gains, in the step cycle only)
     - *c*
   * - ``READER_DELAY`` (interpolator positions)
     - *c* + 1
   * - ``TAP`` (short equalizer)
     - *c* + 4
   * - ``WEIGHT0``, ``WEIGHT1``, ``BOTH_READERS`` (combined stream)
     - *c* + 4
   * - ``THRESHOLD`` (slicer), ``BOTH_READERS`` (sum of the terms)
     - *c* + 5
   * - ``KP``, ``KP_FRAC``, ``KP_ACQ``, ``KP_ACQ_FRAC`` (phase correction,
       registered at *c* + 6)
     - *c* + 5
   * - ``KI``, ``KI_FRAC``, ``KI_ACQ``, ``KI_ACQ_FRAC`` (frequency update,
       registered at *c* + 7)
     - *c* + 6

Windows of the previous gate that are still in the pipeline at *g* therefore
use the new ``READER_DELAY``, ``TAP``, ``THRESHOLD`` and gains, each window
with the pair that its own acquisition flag chooses. Their tracked
terms are not dropped either. With *s* the cycle of the previous gate's stop
window (see "Combined correction"), its last tracked window is *s* − 1, its
last *φ* and *E* are registered at cycle *s* + 5 and its last *F* update at
*s* + 6. The clear wins only over the values registered at *g*, so the
updates registered from *g* + 1 to *s* + 6 change *φ* and *F* of the new
gate. The combined correction replaces *F* later, but the phase moves of
these updates are not undone.

Row 0 of the gate's set must arrive on the row bus after the previous gate's
start marker and at least one cycle before this gate's marker. After a reset
it must arrive again, because the row holder's set is cleared by reset. The
interface broadcasts the rows at every accepted gate, so both rules hold at
the top. A row in the same cycle as the marker is kept for the next gate, and
``mk_zone_hold`` reports it with an assertion.

Interpolator
------------

Each instant of window *c* is rounded to 1/32 sample in cycle *c* + 1 after
adding the loop's phase offset and the reader's delay (0 for reader 0,
``READER_DELAY`` for reader 1):

  *q* = *p* + *φ*\ :sub:`c` + *φ*\ :sub:`c+1` + ``READER_DELAY`` ·
  2\ :sup:`17` + 2\ :sup:`16`

in signed units of 2\ :sup:`−22`, where *φ*\ :sub:`t` is the value of the
loop's phase register *φ* in cycle *t* (see "Tracking"). *φ*\ :sub:`c` is
the correction that the ``mu`` of window *c* has not yet taken, and
*φ*\ :sub:`c+1` the one that only the next ``mu`` takes, so consecutive
windows stay contiguous. The offset never changes the window's count *n*, its
bit count or its markers. The base is *m* = ⌊\ *q* / 2\ :sup:`22`\ ⌋,
clamped to −6 to 12, and the phase is *r* = ⌊\ *q* / 2\ :sup:`17`\ ⌋ mod 32
(taken before the clamp). The taps are the samples *m* − 2 to *m* + 3 with
the clamped *m*, where samples −8 to −1 belong to the previous window and 8
to 15 to the next. The clamp only acts on lanes at or past the count, or
under a phase gain far above the recommended one. The output is

  *y* = sat8((Σ\ :sub:`t` *x*\ :sub:`m−2+t` · *h*\ :sub:`r,t` + 128) >> 8)

with the 10-bit coefficients

  *h*\ :sub:`r,t` = ⌊256 · *w*\ (*d*) / Σ\ :sub:`u` *w*\ (*d*\ :sub:`u`) + 0.5⌋,
  *w*\ (*d*) = sinc(*d*) · (1 + cos(π *d* / 3)) / 2,
  *d* = *t* − 2 − *r* / 32

which ``rtl/itr/mk_itr_coef.py`` writes into ``mk_itr_coef_pkg.sv``. The
erasure flag of a baud sample is the OR of the flags of samples *m* and
*m* + 1 (clamped *m*).

Acquisition estimator
---------------------

The estimator reads reader 0's words and erasure flags as they are
registered, 34 cycles ahead of the NCO, and reader 1's as well when both
readers are used (see the end of this section). It correlates the preamble's
fundamental (period 4 bits) in six contiguous windows of 16 nominal bits,
which together cover bits 0 to 95 of the gate. Counting the gate's first
sample as *i* = 0, window *k* (0 to 5) holds the samples

  ⌈16\ *k* · ``RATIO``\ ⌉ ≤ *i* < ⌈16 (*k* + 1) · ``RATIO``\ ⌉

with ``RATIO`` taken as its Q2.22 value. The limits and the sample count are
held in 8 bits, so the estimator supports ratios up to 2.5.

The reference phase of sample *i* is *θ* = *i* · *f* mod 4 turns, 24 bits
with 22 fraction bits, where *f* = ⌊\ ``PRE_FREQ`` / 4⌋ and the phase of lane
*l* of word *w* is formed as 8 · *w* · *f* + *l* · *f*. With
*s* = ⌊(*θ* + 2\ :sup:`15`) / 2\ :sup:`16`\ ⌋ mod 64 and
*h* = ⌊(*θ* + 2\ :sup:`17`) / 2\ :sup:`18`\ ⌋ mod 64 each sample contributes
to the sums *C*\ :sub:`k` and *S*\ :sub:`k` of its window

  *v* = (*x* · ``HANN``\ [*h*] + 128) >> 8,
  *C*\ :sub:`k` += *v* · ``SINE``\ [(*s* + 16) mod 64],
  *S*\ :sub:`k` += *v* · ``SINE``\ [*s*]

with ``SINE``\ [*j*] = round(127 sin(2π *j* / 64)) and
``HANN``\ [*j*] = round(255 sin²(π *j* / 64)). The Hann table has a period of
16 bits and starts at *i* = 0, so it rises and falls once inside every window.
A sample at or beyond ⌈96 · ``RATIO``\ ⌉ contributes nothing.

A sample whose erasure flag is set contributes nothing either (*v* = 0), and
each window counts its erased samples. A window with more than 4 erased
samples is left out of the fit below. Real erasure flags cover whole words,
so an asperity at the start of the gate removes the windows that it touches,
and the fit uses the windows after it. A window with 1 to 4 erased samples
is kept without them. The windows and the timing below do not change.

In a two-reader build with ``BOTH_READERS`` = 1, reader 1's words enter the
estimator in the same cycle as reader 0's, and every reader-1 sample adds to
the sums of the same window as the reader-0 sample of the same index *i*.
Its reference phase is *θ*\ :sub:`1` = (*θ* − *δ*) mod 2\ :sup:`24` with

  *δ* = ⌊\ ``READER_DELAY`` · *f* / 32⌋

(``READER_DELAY`` as its signed integer, arithmetic shift), which is reader
1's delay in the same units, and its *s* and *h* are formed from
*θ*\ :sub:`1`. Its erasure flag removes it the same way. The window's count
of erased samples then covers both readers, and the window is left out of the
fit when more than 8 of them are erased. With ``BOTH_READERS`` = 0, or with
one reader, reader 1 contributes nothing and the limit stays at 4. The sums
stay within 24 bits with both readers.

Window *k*'s angle *a*\ :sub:`k` (18 bits, turns) is the arctangent of
(*C*\ :sub:`k`, *S*\ :sub:`k`) from 16 CORDIC iterations: when
*C*\ :sub:`k` < 0 both are negated and *a*\ :sub:`k` starts at one half turn,
then iteration *j* = 0 to 15 adds ``ATAN``\ [*j*] = round(2\ :sup:`18`
atan(2\ :sup:`−j`) / 2π) to *a*\ :sub:`k` and rotates by −atan(2\ :sup:`−j`)
while *S*\ :sub:`k` ≥ 0, and the reverse otherwise, with arithmetic shifts on
26-bit values. Read as bits with 16 fraction bits, *a*\ :sub:`k` is the
position of a peak of the fundamental on the nominal bit grid, modulo 4 bits.
The sums are 24 bits wide and cannot overflow.

Combined correction
~~~~~~~~~~~~~~~~~~~

A straight line is fitted through the angles of the windows used, at times
*t*\ :sub:`k` = 2\ *k* − 5 (units of 8 bits from bit 48). The first window
used is the reference *a*\ :sub:`ref`, and every sum runs over the windows
used:

* *r*\ :sub:`k` = (*a*\ :sub:`k` − *a*\ :sub:`ref`) mod 2\ :sup:`18`, read
  as two's complement
* *N* = Σ 1, *T* = Σ *t*\ :sub:`k`, *Q* = Σ *t*\ :sub:`k`\ :sup:`2`,
  *P* = Σ *r*\ :sub:`k` and *A* = Σ *t*\ :sub:`k` *r*\ :sub:`k`
* *W* = ``FIT_RECIP``\ [*u*], with *u* the 6-bit mask of the windows used
  (bit *k* for window *k*) and ``FIT_RECIP``\ [*u*] =
  ⌊2\ :sup:`20` / (*NQ* − *T*\ :sup:`2`) + 0.5⌋ when *N* ≥ 2, else 0
* *D* = ⌊(8 (*NA* − *TP*) *W* + 2\ :sup:`19`) / 2\ :sup:`20`\ ⌋, so the
  frequency error is *D* · 2\ :sup:`−22` bits per bit
* *e* = (*a*\ :sub:`ref` + 2\ :sup:`15` + ⌊((*QP* − *TA*) *W* +
  2\ :sup:`19`) / 2\ :sup:`20`\ ⌋) mod 2\ :sup:`16`, the phase error at bit
  48 in Q0.16 bits, and *e* = 0 when no window is used
* *F* ← round(*R* · *D* / 2\ :sup:`14`) with *R* = ⌊\ ``RATIO`` / 2\ :sup:`8`\ ⌋

The floors are arithmetic shifts of the exact products, and the rounding of
*F* adds 2\ :sup:`13` before an arithmetic shift by 14. ``FIT_RECIP`` is a
constant table that ``rtl/itr/mk_itr_coef.py`` writes. With one window used
*D* = 0 and *e* is that window's phase, and with none the correction is
*F* = 0 and a step of 0, which still starts tracking.

The frequency is issued 21 cycles after the word that holds window 5's last
sample is seen, but never before cycle *g* + 1. It replaces the loop's *F* at
the end of the cycle *L* in which it is issued. The NCO samples its bit count
*b*\ :sub:`f` in cycle *L* + 2, the first window laid with the new period,
and the step

  *s* = round(*R* · ((64 · *e* + *D* · (*b*\ :sub:`f` − 48)) mod 2\ :sup:`22`)
  / 2\ :sup:`14`)

in samples (Q.22) is added into ``mu`` in cycle *L* + 6. The step lies
within one bit of delay, so the period clamp never slows it. At every ratio
the step lands before bit 72 (bit 56 at a ratio of 1.02).

A correction is applied only while its gate is open at the NCO. Let *s* be the
cycle in which the NCO lays the window of the stop word (the first word after
the gate). The frequency replaces *F* only when *L* < *s*, and the step is
added into ``mu`` only when *L* + 6 < *s*. Otherwise the frequency or the
step is dropped. Such a gate is shorter than the
preamble, and a correction that landed after the stop would disturb the idle
loop or the next gate.

Tracking
--------

Tracking uses reader 0, and in a two-reader build with ``BOTH_READERS`` = 1
reader 1 as well. A baud sample is tracked when it lies inside the gate,
after the cycle that took the step, and its bit count is at least
``HANDOVER``. Samples before that point never reach the loop. Over the
compacted stream *x* the short path computes, one sample late,

  *z*\ :sub:`i` = *x*\ :sub:`i` + ((``TAP`` · (*x*\ :sub:`i−1` +
  *x*\ :sub:`i+1`) + 32) >> 6)

*d*\ :sub:`i` = +1 when *z*\ :sub:`i` > ``THRESHOLD``, −1 when
*z*\ :sub:`i` < −``THRESHOLD``, else 0, and the Mueller-Muller term
*z*\ :sub:`i` · *d*\ :sub:`i−1` − *z*\ :sub:`i−1` · *d*\ :sub:`i`, which
counts only when *x*\ :sub:`i−2` to *x*\ :sub:`i+1` are all tracked. The
terms completed by the samples of window *c* are summed into the 16-bit error
*E*. With ``BOTH_READERS`` = 1 each reader's baud samples form their own *z*,
*d* and terms in the same way, with reader 0's tracked flags, and *E* is the
sum of both readers' terms. *E* cannot overflow with 8-bit samples and at most
16 terms.

A zone can instead combine the two readers ahead of one short path. In a
two-reader build with ``BOTH_READERS`` = 1 and ``WEIGHT0`` or ``WEIGHT1``
nonzero, the short path takes the single stream

  *y*\ :sub:`i` = (*w*\ :sub:`0` · *x*\ :sub:`0,i` + *w*\ :sub:`1` ·
  *x*\ :sub:`1,i` + 2) >> 2,  *w*\ :sub:`r` = min(``WEIGHTr``, 4)

(arithmetic shift, 9-bit result) in place of the two readers' streams. Its
*z*, *d* and terms are formed as above from *y* with reader 0's tracked
flags, and *E* is the sum of its terms alone. *y* is formed in the cycle in
which the baud samples enter the short path (*c* + 4), from that cycle's
row, so every latency of the timing table stays as it is. Reader 1's terms
join *E* at *c* + 5 only when that cycle's row has ``BOTH_READERS`` = 1 and
both weights at 0. A row change between the two cycles therefore gives a
window the terms that each cycle's row selects, and the short path's stream
takes each sample as the row of its own cycle formed it. A weight of 4 is one, so ``WEIGHT0`` = ``WEIGHT1`` = 4
sums the two readers, and ``THRESHOLD`` is then compared with a *z* of twice
one reader's amplitude. The estimator is not affected by the weights. In a
one-reader build, or with ``BOTH_READERS`` = 0, the weights are ignored.
Because \|\ *y*\ \| ≤ 256, *E* stays within the bound of two readers below.

Each gain
is a mantissa of 1, 1.25, 1.5 or 1.75 times a power of two:

  *G*\ (*E*, *K*, *M*) = ((*E* · (4 + *M*)) · 2\ :sup:`22` +
  2\ :sup:`K+1`) >> (*K* + 2)

The loop then registers

* *φ* = sat\ :sub:`27`\ (*G*\ (*E*, *K*\ :sub:`P`, *M*\ :sub:`P`)) and *E*
  itself at cycle *c* + 6,
* *F* ← sat\ :sub:`24`\ (*F* + *G*\ (*E*, *K*\ :sub:`I`, *M*\ :sub:`I`)) at
  cycle *c* + 7, from the registered *E*,

where (*K*\ :sub:`P`, *M*\ :sub:`P`, *K*\ :sub:`I`, *M*\ :sub:`I`) is
(``KP_ACQ``, ``KP_ACQ_FRAC``, ``KI_ACQ``, ``KI_ACQ_FRAC``) when window *c* is
an acquisition window (see "Acquisition gains") and (``KP``, ``KP_FRAC``,
``KI``, ``KI_FRAC``) otherwise. Both gains of the terms of one window follow
that window's flag, so the frequency update at *c* + 7 uses the pair of
window *c* even when window *c* + 1 has the other one.

The shift is arithmetic on the exact product, and sat\ :sub:`w` saturates to
*w*-bit two's complement, so *F* stays within −2\ :sup:`23` to
2\ :sup:`23` − 1. *φ* and *E* are registered in every cycle, and a cycle with
no counted term registers zero. *φ* therefore holds a correction for one
cycle, in which it enters the ``mu`` recursion and the position stages of two
windows (see "Interpolator"). A frequency load from the estimator wins over
the integrator update in its cycle, and the clear at a gate start wins over
both.

With 8-bit samples the magnitude of *E* stays below 10,240 with one reader
and 20,480 with two, so *φ* cannot reach its limit at a phase exponent
(``KP`` or ``KP_ACQ``) of 11 or more (12 with two readers), which includes
every recommended gain. Smaller exponents
are legal and can reach both limits, and the saturation above then applies. The other
terms of the ``mu`` recursion lie between 0 and 2\ :sup:`25` + 2\ :sup:`24`,
so the clamp of ``mu`` gives the same result with the 27-bit *φ* as with an
unlimited one. With both ``FRAC`` fields at 0 the gains are
2\ :sup:`−KP` and 2\ :sup:`−KI`, as in earlier rows.

Acquisition gains
~~~~~~~~~~~~~~~~~

Let *t* be the cycle in which the NCO adds the combined step into ``mu``
(cycle *L* + 6, when the step is not dropped) and *b*\ :sub:`t` the bit count
of the window laid in that cycle. At the end of cycle *t* the loop registers
the end of the acquisition span

  *A* = *b*\ :sub:`t` + 8 · ``ACQ_LEN``

as a 17-bit unsigned value, with ``ACQ_LEN`` read from the row in cycle *t*.
Window *c* is an acquisition window when it is laid after cycle *t* and
before the cycle *s* of its gate's stop window, and its bit count
*b*\ :sub:`c` (that of its first instant) is below *A*. These are the same
cycles in which samples can be tracked, so the span counts from the first bit
of the window that took the step, and ``HANDOVER`` does not move it. The flag
travels with the window's samples and chooses the gain pair at *c* + 5 and
*c* + 6 as the timing table gives.

*A* is cleared by reset only. A gate start leaves it alone, and no window of
the new gate is an acquisition window before that gate's own step. The bit
count saturates at 65,535 and *A* holds up to 67,575, so the comparison never
wraps. A gate without a step (a gate too short for its correction) has no
acquisition window. With ``ACQ_LEN`` = 0 no window is an acquisition window,
because *b*\ :sub:`c` ≥ *b*\ :sub:`t` after the step, and the loop behaves
exactly as the first redesigned loop with the same ``KP``, ``KP_FRAC``,
``KI`` and ``KI_FRAC``.

Elastic buffer
--------------

The buffer holds ``ELASTIC_DEPTH`` = 16 baud entries (both readers' samples,
erasures and marker flags). Each cycle it appends the *n* entries of the
window leaving the interpolator, and when it holds 8 or more at the start of
the cycle it reads the oldest 8 into the output register. The level after a
cycle is below 8 + 8, so the buffer never overflows, and it reads only when
it holds 8, so it never underflows. ``make formal`` proves both
(``dv/formal/elastic.sby``, unbounded, abc pdr) together with the level bound
and the pointer invariant, and the same properties run as assertions in
every simulation. The proof harness also numbers the written entries and
proves that every beat carries the next eight in write order, so nothing is
lost, repeated or reordered. In simulation the testbench's sample-by-sample
comparison covers that property. The depth must be a power of two.

Zone fields and reset
---------------------

Row 0 is captured from the row bus into a next copy by ``mk_zone_hold`` and
becomes current at the gate's first word. The estimator uses it from that
word and the NCO side as described in "Gate start". Gates must be more than
34 cycles apart, which the 64-cycle gate rule guarantees.

A reset of one cycle is enough. Reset clears the loop (*φ*, *E*, *F*, the
end of the acquisition span *A* and the acquisition flags in flight),
the counters, the buffer, the NCO side's copy of the row, the period
multiples and the valid flags of the interpolator, short path and estimator pipelines. The next copy
of the row keeps its value. Until the first gate the NCO runs at a period of
1.0 and lays 8 instants per cycle. The first window after reset is laid in
the cycle after reset is released, at ``mu`` = 0 and *b* = 0, and the timing
table applies to it. The delay line is a RAM that reset does not clear, so for
33 cycles after reset the words leaving it are stale. Their markers are
ignored, and the baud samples formed from them carry no meaning.

Acquisition performance
-----------------------

The rms timing error of a gate is the rms, over every NCO instant whose
nearest true bit centre has an index from 96 to 1,119 (counted from the gate),
of the instant's distance to that centre in bits. The channel for the target
is a Lorentzian read-back with PW50 of 2.5 bits, 0.02-bit rms transition
jitter, electronics noise at 26 dB below the isolated transition peak, MR
asymmetry 0.05 and 6-bit quantization, with a 96-bit preamble followed by
random data. The target is the specification's 4% of a bit at ratios 1.02 to
2.4 and offsets of ±0.3%, and it binds every gate. A point is 32 gates, each
with its own channel seed, first bit centre ((*k* + 0.5) / 32 of a bit for
gate *k*) and preamble phase (*k* mod 4), and it meets the target only when
every one of its gates does. The tables give the worst gate of each point
and the number of gates at or above 4%. The rms pooled over the 32 gates is
shown for reference only and decides nothing.

.. list-table:: Double-precision model (``make itr-acq-model``, 32 gates per point)
   :header-rows: 1

   * - Ratio
     - Worst gate +0.3%
     - Worst gate −0.3%
     - Gates over 4%
     - Pooled +0.3%
     - Pooled −0.3%
   * - 1.02
     - 3.76%
     - 4.23%
     - 0 and 1
     - 2.27%
     - 2.19%
   * - 1.20
     - 2.65%
     - 2.73%
     - 0 and 0
     - 1.80%
     - 1.79%
   * - 1.35
     - 3.31%
     - 2.47%
     - 0 and 0
     - 2.04%
     - 1.79%
   * - 1.50
     - 2.72%
     - 2.89%
     - 0 and 0
     - 1.75%
     - 1.80%
   * - 1.80
     - 2.35%
     - 2.44%
     - 0 and 0
     - 1.43%
     - 1.60%
   * - 2.10
     - 2.25%
     - 1.92%
     - 0 and 0
     - 1.47%
     - 1.32%
   * - 2.40
     - 2.01%
     - 2.22%
     - 0 and 0
     - 1.32%
     - 1.42%


One of the 14 points misses the target (1.02 with −0.3%), with 1 of the 448
gates at or above 4%, and the worst gate is 4.23%. The first redesigned loop,
with one pair of gains per zone, had a worst gate of 4.55% and 3 gates over on
the same seeds. The model places the phase correction as the hardware does,
on the positions of the two windows already laid and then in ``mu``, with the
frequency correction at its cycle and the acquisition gains for the windows
that the hardware flags. It is not bit-exact, but it uses the RTL's
latencies, the 32-phase interpolator and the same estimator and loop.

The structure and the gains in the zone field table were chosen on a
separate set of seeds (``itr_acq --seed-base 70000``, with 96 gates per point
for the search), by a rule fixed before any held-out run: among the
structures that meet the clock, take the lowest worst gate over the 1,344
tuning gates, and take a structure with more fields only when it improves the
worst gate by at least 0.1% of a bit. On the usual 32 gates per point of that
set every gate is under 4% (worst gate 3.39%, 1.02 with +0.3%, against 3.87%
with one pair of gains), and on the 96 gates per point the worst gate is
3.46% (3.92% before). The seeds of this sweep (``200000 + 1000 *
round(100 * ratio) + 100 * offset index + gate`` for the generator, ``100000
+ ...`` in the model) were not part of that choice, and neither was a second
set (``itr_acq --seed-base 50000``), where every gate is under 4% (worst
gate 3.70%, 1.02 with +0.3%, against 4.05% with one gate over before).

The gates that fail start tracking with a frequency error of 0.05% to 0.12%
that the fit of the preamble leaves, and the fit is already within 1.2 to 1.4
times the Cramér-Rao bound (see "Estimator bound"). The loop has to remove
that error quickly, and a loop fast enough for that adds phase noise over the
rest of the gate. The acquisition gains separate the two: on the tuning
seeds a higher frequency gain (about 2\ :sup:`−18.2`) for the first 128 to
256 bits removes the fit's error, and lower tracking gains than before then
hold the phase. The phase gain is raised during acquisition as well, by
half an octave below 1.35 and by one octave from 1.35.
At ratios below 1.35 the worst tuning gate moved by up to 0.4% when
``ACQ_LEN`` changed by 4 (32 bits) either way, so the optimum there is
narrow.

Two other structures were tried on the tuning seeds and not taken. The short
equalizer, detector and gains in one cycle instead of two (one window
sooner) reached 3.74% with one pair of gains. It was not synthesized. It
would put the equalizer's
``TAP`` multiply and add in front of the slicer, the Mueller-Muller sum and
the phase gain, which already form the unit's worst path (128.3 ps of slack
in ``make synth-itr``, 214.8 ps before the acquisition gains), so it cannot
meet 360 MHz without a new pipeline stage, which would undo it. A frequency re-estimate through the integrator
alone (acquisition gains with the tracking phase gain) reached 3.78% below
1.35 and 3.34% from 1.35 with the first redesigned loop's tracking gains, and
it is the same hardware as the chosen structure with ``KP_ACQ`` equal to
``KP``. Earlier on the same seeds, placing the correction on the positions
of the laid windows took the plain gains 2\ :sup:`−11` and 2\ :sup:`−19`
from 9.88% to 4.64%, and the mantissa brought the worst gate to 3.87%.

.. list-table:: RTL with erasure flags clear (``make itr-acq-rtl ITR_RTL_FLAGS=+clean``, 32 gates per point)
   :header-rows: 1

   * - Ratio
     - Worst gate +0.3%
     - Worst gate −0.3%
     - Gates over 4%
     - Pooled +0.3%
     - Pooled −0.3%
   * - 1.02
     - 3.07%
     - 3.87%
     - 0 and 0
     - 2.20%
     - 2.34%
   * - 1.20
     - 3.60%
     - 3.10%
     - 0 and 0
     - 1.70%
     - 1.68%
   * - 1.35
     - 2.49%
     - 2.51%
     - 0 and 0
     - 1.90%
     - 1.76%
   * - 1.50
     - 2.59%
     - 2.64%
     - 0 and 0
     - 1.74%
     - 1.80%
   * - 1.80
     - 2.35%
     - 2.41%
     - 0 and 0
     - 1.56%
     - 1.49%
   * - 2.10
     - 2.14%
     - 2.65%
     - 0 and 0
     - 1.40%
     - 1.38%
   * - 2.40
     - 4.83%
     - 2.40%
     - 1 and 0
     - 1.53%
     - 1.44%


The RTL sweep uses channels from ``dv/gen/channel.py`` with the recommended
gains, and the target is judged on this run, whose channel has no erasure
flags as the target states. One of its 14 points misses the target (2.4 with
+0.3%, worst gate 4.83%), with 1 of the 448 gates at or above 4%. The first
redesigned loop missed 2 points on the same gates (5.09% at 2.4 with +0.3%
and 4.54% at 1.02 with −0.3%), with 2 gates over. The gate that still misses is
gate 6 of its point (peak error 10.19%), traced in "The gate that misses at
2.4".

The same gates with the testbench's erasure flags (about one sample in 32,
see "Tests") are an extra figure. The estimator leaves an erased sample out of
its window, and an isolated missing sample upsets the balance of a window of
only 17 samples at a ratio of 1.02.

.. list-table:: RTL with the testbench's erasure flags (``make itr-acq-rtl``, 32 gates per point)
   :header-rows: 1

   * - Ratio
     - Worst gate +0.3%
     - Worst gate −0.3%
     - Gates over 4%
     - Pooled +0.3%
     - Pooled −0.3%
   * - 1.02
     - 3.53%
     - 4.69%
     - 0 and 1
     - 2.35%
     - 2.49%
   * - 1.20
     - 3.50%
     - 3.37%
     - 0 and 0
     - 1.87%
     - 1.80%
   * - 1.35
     - 3.09%
     - 2.52%
     - 0 and 0
     - 1.99%
     - 1.79%
   * - 1.50
     - 3.11%
     - 2.73%
     - 0 and 0
     - 1.76%
     - 1.83%
   * - 1.80
     - 2.67%
     - 2.78%
     - 0 and 0
     - 1.59%
     - 1.57%
   * - 2.10
     - 1.94%
     - 2.68%
     - 0 and 0
     - 1.38%
     - 1.49%
   * - 2.40
     - 2.92%
     - 3.26%
     - 0 and 0
     - 1.49%
     - 1.59%


With the flags, one of the 14 points misses the target (1.02 with −0.3% at
4.69%), and 1 of the 448 gates is at or above 4%, against 2 points and 3
gates (worst 4.98%) with the first redesigned loop. ``make test-itr_acq``
runs one gate per point at six ratios in CI, and each of its twelve gates is
under 4% (worst 2.50%).

A second set of RTL gates (generator seeds from 250000 instead of 200000,
never used to tune or choose anything) gives the table below, with the
erasure flags clear as the target states.

.. list-table:: RTL, second set (``make itr-acq-rtl ITR_RTL_FLAGS=+clean ITR_RTL_SEED_BASE=250000``, 32 gates per point)
   :header-rows: 1

   * - Ratio
     - Worst gate +0.3%
     - Worst gate −0.3%
     - Gates over 4%
     - Pooled +0.3%
     - Pooled −0.3%
   * - 1.02
     - 3.90%
     - 3.16%
     - 0 and 0
     - 2.23%
     - 2.21%
   * - 1.20
     - 3.23%
     - 4.51%
     - 0 and 1
     - 1.73%
     - 1.92%
   * - 1.35
     - 2.59%
     - 2.76%
     - 0 and 0
     - 1.86%
     - 1.86%
   * - 1.50
     - 2.64%
     - 3.30%
     - 0 and 0
     - 1.71%
     - 1.87%
   * - 1.80
     - 2.45%
     - 2.32%
     - 0 and 0
     - 1.56%
     - 1.49%
   * - 2.10
     - 1.83%
     - 2.20%
     - 0 and 0
     - 1.37%
     - 1.40%
   * - 2.40
     - 2.33%
     - 2.40%
     - 0 and 0
     - 1.32%
     - 1.32%


One of its 14 points misses the target (1.20 with −0.3%), with 1 of the 448
gates at or above 4% (gate 20, 4.51%). It is the same kind of tail as the
gate traced below. The fit leaves a frequency error of 0.119%, 3.5 times the
rms at 1.20, the first span of 256 bits measures 7.85%, no word reaches a
limit, and with the true frequency the gate measures 2.89% in the bit-exact
model.

The whole-sector run at a ratio of 1.02 with +0.3% (``make test-itr_sector``,
39,100 bits in a gate of 4,971 cycles) measures 2.27% over bits 96 to 1,119
and 1.93% from bit 96 to the end of the gate, with the elastic buffer level
between 7 and 15 throughout. Back-to-back gates (``make test-itr_b2b``)
measure 1.59% at a ratio of 1.5 and 1.68% at 1.02 after the switch. Two
readers (``make test-itr_tdmr``) measure 1.23% on the committed case at 2.4
with −0.3% (reader 0 alone and the gains that its case file carries, with
``ACQ_LEN`` = 0, the same figure as with the first redesigned loop), and
2.37%, 0.84% and 1.31% on the gates that use both readers at 1.02, 1.5 and
2.4. The sector and back-to-back runs use the recommended gains. The
testbench measures the instants, with the loop's offset, against the true bit
centres that ``dv/gen/channel.py`` writes, never against the RTL.

The gate that misses at 2.4
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The bit-exact model (``make itrx-acq-sr``, the same channels as the RTL sweep
without erasure flags) gives the RTL's figures for every gate, 4.83% for gate
6 of 2.4 with +0.3% (generator seed 440006). The table follows that gate
through the estimator and the loop. Cycles count from the gate's first NCO
window, and the loop words are in units of 2\ :sup:`−22` sample.

.. list-table:: Gate 6 at 2.4 with +0.3% in the bit-exact model
   :header-rows: 1

   * - Step
     - Value
   * - Window angles less the true line, windows 0 to 5
     - −0.030, −0.039, −0.046, +0.007, −0.006 and +0.036 bit
   * - Fit (*D*, *e*)
     - *D* = −8,931, a period 0.087% of a bit too long; *e* = 2,998, 0.013
       bit early at bit 48
   * - Frequency load (cycle 15)
     - *F* = −21,434 against −30,109 for the true period, 8,675 short
   * - Step (sampled at bit 57, added in cycle 21)
     - 267,579 (0.064 sample), the first acquisition window at bit 74,
       *A* = 327
   * - Timing error
     - +3.2% at bit 96, rising to the peak of +10.19% at bit 293, +7.8% at
       bit 351, +2.1% at bit 600 and under 1% from bit 720
   * - *F* at the end of the acquisition span (cycle 104, bit 351)
     - −27,182, so the acquisition gains removed 5,748 of the 8,675
   * - *F* later
     - −28,580 at bit 405, −30,098 at bit 552, −30,512 at bit 636
   * - Words at their limits
     - none: *E* stays within ±53, *φ* within ±73,728, *F* and *φ* never
       saturate, the period and the interpolator base never clamp. ``mu``
       clamps at 0 once (cycle 96), which drops less than 33,792 (0.008
       sample) of that cycle's correction

The spans of 256 bits from bit 96 measure 7.97%, 5.19%, 1.40% and 0.95%, so
the first span alone would make an rms of 3.99% over the 1,024 bits. The
peak is the top of a drift of 200 bits, not a single error. With the true frequency in place of
the fit's the gate measures 1.72%, with the true phase alone 4.55%, and with
both 1.61% (``itrx_acq --oracle``).

The miss is the tail of two random errors that point the same way, and no
word misbehaves. The first is the fit's frequency error. Over the 448 gates
the fit's frequency errors, each divided by the rms of its ratio, have 7
beyond 2.5 times the rms (5.6 expected for a Gaussian), 2 beyond 3 (1.2
expected) and a kurtosis of 3.4. This gate's 0.087% is the largest of the 64
at 2.4, where the rms is 0.030%, and its angles show a tilt spread over all
six windows rather than one bad window or a wrapped angle. The gate does not
start near the detector's null (3% of a bit at bit 96), and it comes nowhere
near a slip. The second is the loop's own phase wander on this channel. With
the true frequency and phase the gate still drifts to +4.4% near bit 192,
and with an error of +0.09% forced on every gate of the point (``itrx_acq
--oracle both --oracle-bias 0.09``) the other 31 gates stay at or below 3.03%
while this one gives 4.62%. Regenerated without noise and jitter, the same
bits give 1.97% under that error, with the noise alone 3.23% and the jitter
alone 2.35%, so the wander comes from this gate's noise and jitter and not
from its data.

Neither error alone misses the target. On 512 further bit-exact gates at 2.4
(256 at each offset, generator seeds 800000 and 810000, used for this
diagnosis only) the worst gate is 2.70%, and the gate among them with the
same fit error as this one (+0.086% at +0.3%) measures 2.03%. The
double-precision model gives the same picture: 1,000 gates at 2.4 with
+0.3% (``itr_acq --seed-base 900000 --gates 1000``) have a worst gate of 3.22%,
and forcing +0.09% on the sweep's 32 gates at 2.4 gives a worst gate of
3.24%, against 3.03% for the 31 ordinary gates of the bit-exact point. The
bit-exact loop therefore pulls in as fast as the double-precision one, and
the miss is rare, but it is the same loop at 2.4, whose gains are set in
samples and so are the lowest of the band in bits, that lets the two errors
add up over 200 bits. A peak of 7% to 12% is also common in the
double-precision model, whose peak column reaches 11.55%, so the peak alone
does not mark an event. On this gate alone, raising the acquisition frequency
gain by up to 0.8 octave (``KI_ACQ`` 18 with ``KI_ACQ_FRAC`` 2) or lengthening
the acquisition span by 128 bits lowers it to 4.06% to 4.46%, so no gain
change of that size rescues it. These runs are a diagnosis of a held-out
gate, and nothing was chosen on them.

Frequency re-estimate
~~~~~~~~~~~~~~~~~~~~~

The candidate named in "Known limitations" sums the error *E* of every
acquisition window into *S* and adds *G*\ (*S*, *K*\ :sub:`R`,
*M*\ :sub:`R`) to *F* once, with the frequency update of the first window
after the acquisition span. When the loop holds the phase over the span, the
summed phase corrections divided by the span's length in bits are the
frequency error that *F* still carries, which makes *G*\ (*S*, ``KP_ACQ`` +
log\ :sub:`2` (8 ``ACQ_LEN``), ``KP_ACQ_FRAC``) its natural size. The
integrator has already taken part of that error during the span, so the gain
is searched instead.

The candidate is judged by the following rule, fixed before any run that it
judges. It runs in the double-precision model (``itr_acq --reest``) on the
tuning seeds (``itr_acq --seed-base 70000 --gates 96``) with the recommended
tracking and acquisition gains unchanged, separately for the two gain bands
(1.02 and 1.20, and 1.35 to 2.4), over *K*\ :sub:`R` = 17 to 21 and
*M*\ :sub:`R` = 0 to 3. Each band takes the pair with the lowest worst gate
over its tuning gates (the lower pooled rms breaks a tie), and it takes the
re-estimate only when that worst gate is at least 0.1% of a bit below the
band's worst tuning gate without it. The re-estimate is built when at least
one band takes it and the unit still meets 360 MHz in ``make synth-itr``.
The sweep seeds of ``make itr-acq-model``, the second set
(``itr_acq --seed-base 50000``), the RTL sweep and the RTL's second set
(``make itr-acq-rtl ITR_RTL_SEED_BASE=250000``) are run only after the choice
has been committed.

.. list-table:: Frequency re-estimate on the tuning seeds (``make itr-acq-reest-search``, 96 gates per point)
   :header-rows: 1

   * - Band
     - Without it, worst gate
     - Best pair
     - Best pair, worst gate
     - At the natural size
   * - 1.02 and 1.20
     - 3.46%
     - 21, 0
     - 3.72%
     - 7.52% (19, 3)
   * - 1.35 to 2.4
     - 3.11%
     - 21, 0
     - 3.14%
     - 4.04% (19, 2)

No pair lowers either band's worst gate, so the rule takes the re-estimate in
neither band, and it is not built. The pooled rms rises with the gain as
well. At the smallest gain it is 2.00% against 1.97% below 1.35 and 1.56%
with or without it from 1.35, and at the natural size 2.59% and 1.70%. The
sum over the span holds the integrator's own pull-in and the phase that the
loop still carries at the end of the span, so a re-estimate large enough to
matter overshoots on the gates that the loop has already pulled in. At
*K*\ :sub:`R` of 18 the worst gates reach 5% to 31%, and at 17 gates
misacquire in both bands (worst gates of 28% to 31%).

Estimator bound
~~~~~~~~~~~~~~~

The six-window fit comes close to the Cramér-Rao bound of the preamble. For a
real tone of amplitude *A* in white Gaussian noise of variance σ\ :sup:`2` per
sample, observed over *N* samples, the bound is var(*ω*) ≥ 12 / (*η* *N*
(*N*\ :sup:`2` − 1)) for the frequency in radians per sample and var(*φ*) ≥
1 / (*η* *N*) for the phase at the centre of the record (bit 48), with *η* =
*A*\ :sup:`2` / (2σ\ :sup:`2`). The preamble's fundamental has *A* = 96 · (π
PW50 / 2) · exp(−π PW50 / 4) = 52.9 in units of the 8-bit samples, and the
asymmetry adds nothing to it. The noise, measured as the generated samples
less the noise-free read-back over the estimator's span, is σ = 5.05 to 5.08
(electronics noise, jitter and quantization), so *η* is 17.4 dB. The table
gives the bound with *N* = ⌈96 · ``RATIO``⌉ as a relative frequency error
(σ\ :sub:`ω` · 4 ``RATIO`` / 2π) and a phase error in bits (σ\ :sub:`φ` · 4 / 2π),
beside the rms error of the bit-exact fit over 128 gates per ratio, 64 at each
offset.

.. list-table:: Estimator against the bound (``make itr-est-bound``, 128 gates per ratio)
   :header-rows: 1

   * - Ratio
     - *N*
     - Frequency bound
     - Frequency, fit
     - Phase bound
     - Phase, fit
   * - 1.02
     - 98
     - 0.031%
     - 0.038%
     - 0.87%
     - 1.27%
   * - 1.20
     - 116
     - 0.029%
     - 0.035%
     - 0.80%
     - 1.03%
   * - 1.35
     - 130
     - 0.027%
     - 0.038%
     - 0.76%
     - 0.99%
   * - 1.50
     - 144
     - 0.026%
     - 0.035%
     - 0.72%
     - 1.24%
   * - 1.80
     - 173
     - 0.024%
     - 0.032%
     - 0.65%
     - 0.82%
   * - 2.10
     - 202
     - 0.022%
     - 0.029%
     - 0.60%
     - 0.90%
   * - 2.40
     - 231
     - 0.020%
     - 0.028%
     - 0.57%
     - 0.77%

The fit's frequency error is 1.2 to 1.4 times the bound at every ratio and its
phase error 1.3 to 1.7 times, so no estimator over the same 96 bits can lower
the frequency error by more than 17% to 29%. Even at the bound, the 0.031%
left at a ratio of 1.02 moves the phase by 3% of a bit every 100 bits, so the
tracking loop has to remove it. Each measured rms carries about 6% sampling
error.

Loop slips of the bit-exact model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Near the accuracy crossing the bit-exact chain failed more sectors than the
double-precision chain, and almost every failure was a slip of the timing
loop. ``make itr-slip`` renders the accuracy run's sectors (23 x 152 code,
ratio 1.02 with +0.3%) and counts slips of the bit-exact loop, of the
double-precision chain and of the double-precision loop on the bit-exact
conditioning. A sector slips when the number of instants laid before a word
boundary, less the number of true bit centres before it, changes between the
first boundary after bit 256 and the last boundary 16 bits before the written
bits end, both boundaries at least a quarter bit from every centre. The
definition was fixed in the tool before any count was made.

To find the quantization behind the extra slips, each word of the earlier
bit-exact loop was widened in turn in a study build outside the repository,
over the first 4,000 sectors of the 22.5 dB point with the accuracy run's
noise.

.. list-table:: Slipped sectors of 4,000 at 22.5 dB, earlier loop
   :header-rows: 1

   * - Variant
     - Slipped
   * - As specified
     - 11
   * - Double-precision chain
     - 6
   * - Double-precision loop on the bit-exact conditioning
     - 6
   * - NCO position, ``mu``, period, *F*, phase and step with 16 more
       fraction bits, full ``RATIO`` in the frequency load and the step
     - 11
   * - 4,096 interpolator phases instead of 32
     - 10
   * - Interpolator coefficients unrounded
     - 11
   * - Interpolator output unrounded and unsaturated into the loop
     - 9
   * - Short path without rounding
     - 7
   * - Estimator in real arithmetic (angles, fit, *F* and step)
     - 10
   * - 4,096 phases and the short path unrounded
     - 6
   * - Phases, short path and interpolator output unrounded
     - 6 (the double chain's six)
   * - Every word above widened
     - 6 (the double chain's six)

*E* cannot overflow and the loop terms are exact at the gains of that run, so
widening *E* changed none of the eleven slipped sectors, and the full run was
not made. The five extra slips disappear only when the interpolator phase,
its output rounding and the short path's rounding are widened together, and
each alone moves 0 to 4 of them and adds others. Five discordant sectors in
one direction give p = 0.06 (exact McNemar test, two-sided), so no single word
is shown to be the cause, and no word width or rounding was changed.

The same study found that the accuracy run's sectors shared one noise
sequence (see the reference model specification, "Accuracy"). With each
sector drawing its own noise (``make itr-slip`` with ``--fresh-noise``, 6,000
sectors at 22.5 dB) the bit-exact loop slipped once, the double-precision
chain once and the double-precision loop on the bit-exact conditioning twice,
so the bit-exact loop does not slip measurably more often. The earlier
"twice as often" came from the shared noise. With the redesigned loop and the
accuracy run's noise and the plain gains of the earlier rows (``KP`` 12,
``KI`` 20) the bit-exact loop slips in 7 of the 4,000 sectors against 11
before, and the double-precision chain's count is unchanged at 6
(``make itr-slip ITR_SLIP_SECTORS=4000 ITR_SLIP_CHUNK=1000``, run before the
accuracy rows took the recommended gains and each sector its own noise).

Tests
-----

The testbench drives generated read-back with about one sample in 32 flagged
as erased, so the estimator also drops some samples in every case. It checks every baud sample against its own floating-point
interpolator (within 2 LSBs, because the table rounds each coefficient to
1/256) and every erasure flag against the flags of the samples around the
instant. It also checks that every sample written into the elastic buffer
leaves it, checks the markers' lanes, set, tag and record, and measures the
rms timing error of every gate against the generator's true bit centres. A
gate above 4% fails the test.

.. list-table::
   :header-rows: 1

   * - Target
     - Content
   * - ``make test-itr_acq``
     - Twelve cases, ratios 1.02 to 2.4 at both offsets, with a reset inside
       the first gate and between cases
   * - ``make test-itr_sector``
     - A whole sector at a ratio of 1.02 with +0.3%
   * - ``make test-itr_b2b``
     - Back-to-back gates one cycle apart, switching from a ratio of 1.5 to
       1.02
   * - ``make test-itr_tdmr``
     - Two readers: the committed case
       ``dv/tests/cases/channel/r240n_tdmr_seed_kestrel`` (reader delay of 1.5
       samples, reader 0 alone), then three gates at 1.02, 1.5 and 2.4 with
       ``BOTH_READERS`` = 1 and reader delays of −1.25, 1.5 and 2.75 samples
   * - ``make test-itr_acq_tail``
     - Gate 6 of the RTL sweep at 2.4 with +0.3%, without erasure flags
       (see "The gate that misses at 2.4"). It measures 4.83% and fails, and
       it is listed as a known issue
   * - ``make test-itr_tdmr_combine``
     - Three gates of the sector row of the two-reader channel (1.02 with
       +0.3%, 1.5 with −0.3%, 2.4 with +0.3%, seed base 460000) with the
       combined stream (both weights 4, ``THRESHOLD`` 36) and no erasure
       flags. It is a known failure: 5.83%, 3.44% and 3.61%
   * - ``make test-itr_erase_head``
     - Three gates (1.02, 1.5 and 2.4) whose first 32 samples are saturated
       and erased (``+erase_head=32``), so the fit leaves out the first windows
   * - ``make test-itr_model``, ``make test-itr_model_tdmr``
     - Cycle-by-cycle comparison with the bit-exact model (one and two
       readers, zone switches, resets, random gates)
   * - ``make test-itr_model_wide``
     - Random samples under gains far above the recommended ones, which
       saturate *F*, reach the period clamp and clamp the interpolator base
       of laid instants at 12
   * - ``make test-itr_model_clamp``
     - Channel gates at 2.4 with −0.3% and ``KP`` = 0 and at 1.02 with
       +0.3% and ``KP`` = 2, whose phase corrections carry the interpolator
       base of laid instants past 12. The vector step fails when the model
       reports no such instant
   * - ``make test-itr_model_reset``
     - Two readers with resets of one cycle
   * - ``make test-itr_model_short``
     - Gates that stop before their combined correction
   * - ``make test-itr_track``
     - The tracking path of a two-reader build alone against a loop model,
       with random gains, mantissas, acquisition flags and ``BOTH_READERS``
   * - ``make formal``
     - Elastic buffer overflow, underflow, level and pointer invariants, and
       beat order (about 30 seconds)
   * - ``make itr-acq-model``
     - Double-precision acquisition sweep, 32 gates per point, fails if any
       gate misses 4%
   * - ``make itr-acq-review``
     - The interpolator-fed variant, figures only
   * - ``make itr-acq-reest-search``
     - The frequency re-estimate gains on the tuning seeds, figures only (see
       "Frequency re-estimate")
   * - ``make itr-acq-rtl``
     - 448 RTL gates, 32 per point at seven ratios and both offsets, each
       judged on its own rms (outside CI). ``ITR_RTL_FLAGS=+clean`` runs the
       same gates with every erasure flag clear, and ``ITR_RTL_SEED_BASE=250000``
       the second set
   * - ``make itrx-acq-tdmr-rows``
     - Both rows of the two-reader channel on the bit-exact model, 448 gates
       each (outside CI)
   * - ``make itr-acq-rtl-tdmr``
     - The same gates in RTL with the combined stream, after
       ``make itrx-acq-tdmr-rows`` (outside CI)
   * - ``make itrx-tdmr-candidates``
     - The two-reader candidates in the double-precision model on the tuning
       gates (outside CI)

Two-reader acquisition
----------------------

The two-reader build is held to the same target as the single-reader build,
on every gate of the channel below at ratios 1.02 to 2.4 and offsets of
±0.3%. Reader 0 sits 0.15 track pitch towards track +1 and reader 1 0.15
pitch towards track −1, as in the TDMR round trips, with a reader delay of
0.75 samples. A reader sees 1 − \|offset\| of the read track, 0.05 of each
adjacent track as side reading, and the offset again of the track it leans
towards (0.20 of the near track and 0.05 of the far one). Every other
property (PW50, jitter, 26 dB, asymmetry, quantization, the 96-bit preamble)
is that of the single-reader channel in "Acquisition performance", and each
reader has its own electronics noise.

Each adjacent track is written in the read track's sector format at its own
bit-rate offset, drawn uniformly within ±0.3% and independent of the read
track's. Its preamble starts beside the read track's, displaced by a skew
drawn uniformly within ±8 bits, and has its own pattern phase (0 to 3). Its
data after the preamble is its own. The harder row writes random data on the
adjacent tracks throughout, with the same offsets, so that only data lies
beside the read track's preamble.

.. list-table:: Two-reader acquisition channel
   :header-rows: 1

   * - Row
     - Beside the read track's preamble
     - Target
     - Generator options
   * - Sector
     - Preambles within ±8 bits, own offsets within ±0.3%
     - Every gate under 4%
     - ``--adjacent-format sector --adjacent-offset 0.003
       --adjacent-skew 8``
   * - Data
     - Random data, own offsets within ±0.3%
     - No gate slips a bit
     - ``--adjacent-format data --adjacent-offset 0.003``

Both rows also take ``--readers 2 --cross 0.15 -0.15 --iti 0.05
--reader-delay 0.75``. The generator writes each adjacent track's draws into
a ``.adjacent`` file beside the samples. A gate slips when, over the
instants whose nearest true centre has an index from 96 to 1,119, the index
of an instant less the index of its nearest centre changes between two
consecutive instants. The rms is measured as in "Acquisition performance".

The seeds are named by a base, and gate *g* at ratio *r* and offset index *o*
(0 for +0.3%) uses base + 1,000 · round(100\ *r*) + 100\ *o* + *g*:

.. list-table::
   :header-rows: 1

   * - Set
     - Sector row
     - Data row
     - Gates per point
   * - Sweep (``make itrx-acq-tdmr-rows``)
     - 420000
     - 440000
     - 32
   * - Tuning (candidate choice only)
     - 720000
     - 740000
     - 16

Present design on the channel
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make itrx-acq-tdmr-rows`` generates both rows' sweep gates and runs the
bit-exact model with both readers and the two-reader gains (every exponent
one higher than in the zone field table). The generation takes about ten
minutes per row with one job and each model run about four. The logs
(``both.log`` of each row) give every gate's rms, slips and estimate.

.. list-table:: Present design, sector row, bit-exact model (``make itrx-acq-tdmr-rows``, 32 gates per point)
   :header-rows: 1

   * - Ratio
     - Worst gate +0.3%
     - Worst gate −0.3%
     - Gates over 4%
     - Slipped gates
   * - 1.02
     - 36.59%
     - 32.43%
     - 26 and 23
     - 4 and 6
   * - 1.20
     - 29.59%
     - 31.24%
     - 26 and 21
     - 1 and 5
   * - 1.35
     - 22.91%
     - 31.00%
     - 19 and 19
     - 0 and 2
   * - 1.50
     - 6.84%
     - 34.34%
     - 15 and 15
     - 0 and 2
   * - 1.80
     - 29.08%
     - 31.41%
     - 18 and 21
     - 2 and 3
   * - 2.10
     - 29.95%
     - 30.47%
     - 17 and 20
     - 4 and 4
   * - 2.40
     - 27.97%
     - 34.08%
     - 16 and 15
     - 1 and 3

.. list-table:: Present design, data row, bit-exact model (``make itrx-acq-tdmr-rows``, 32 gates per point)
   :header-rows: 1

   * - Ratio
     - Worst gate +0.3%
     - Worst gate −0.3%
     - Gates over 4%
     - Slipped gates
   * - 1.02
     - 17.22%
     - 16.68%
     - 16 and 17
     - 0 and 0
   * - 1.20
     - 31.26%
     - 27.55%
     - 13 and 13
     - 1 and 1
   * - 1.35
     - 6.81%
     - 27.98%
     - 6 and 12
     - 0 and 1
   * - 1.50
     - 6.43%
     - 28.25%
     - 6 and 13
     - 0 and 1
   * - 1.80
     - 14.06%
     - 27.07%
     - 15 and 4
     - 0 and 1
   * - 2.10
     - 30.50%
     - 30.65%
     - 11 and 6
     - 2 and 1
   * - 2.40
     - 33.51%
     - 15.29%
     - 11 and 5
     - 4 and 0


The present design misses the target at all 14 points of the sector row,
with 271 of 448 gates at or above 4% (worst 36.59%) and 37 gates that slip,
and the data row with 148 gates at or above 4% (worst 33.51%) and 12 that
slip. The preamble fit's frequency error is 0.060% rms (worst 0.197%) on the
sector row and 0.066% rms (worst 0.224%) on the data row. The sector row is
the harder one for this loop although its fit is no worse. A likely cause,
not probed, is that the adjacent preambles also pull the detector while the
loop acquires on the preamble's last bits with its acquisition gains.

Choice of the two-reader loop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two-reader loop is chosen among the candidates below by this rule, which
was fixed before any run on the channel. Each candidate runs in the
double-precision two-reader model on the tuning seeds of both rows, never on
the sweep seeds:

0. the present design, which sums the detector terms of both readers and fits
   both readers' samples;
1. (a) both readers combined into one stream, *w*\ :sub:`0` *x*\ :sub:`0` +
   *w*\ :sub:`1` *x*\ :sub:`1` with weights from the zone, ahead of the
   estimator and of one short path and detector;
2. (b) the tracking detector fed from the main equalizer's output and
   decisions, with that path's extra loop latency;
3. (c) the frequency re-estimate, a second frequency from the detector terms
   summed over the first acquisition span, added to *F* once at its end;
4. (c) together with the better of (a) and (b) by the order below.

Candidates are ranked by the number of sector-row gates at or above 4%, then
the number of data-row gates that slip, then the worst sector-row gate. A
candidate that adds hardware to the present design is taken only when it
lowers one of the two counts, or lowers the worst gate by at least 0.1% of a
bit at equal counts. Candidates with equal counts whose worst gates lie within
0.1% of a bit are ranked by hardware, least first, in the order (a), (c),
(b). The weights of (a) are 1 and 1 on this channel, because its readers sit
symmetrically about the track, and they are not tuned on it. The chosen loop
is specified here in full before its RTL, and the sweep seeds judge it on the
bit-exact model and in RTL.

The model (``dv/gen/tdmr_acq_model.py``, ``make itrx-tdmr-candidates``)
keeps the timing table's latencies, the six-window fit on both readers, the
step, the acquisition span and the recommended gains with every exponent one
higher, and replaces every word by a double. Its interpolator uses the
unrounded coefficients at the exact fraction. It models the candidates as
follows, fixed before their first run:

.. list-table::
   :header-rows: 1

   * - Candidate
     - Model
   * - (a)
     - *x*\ :sub:`0` + *x*\ :sub:`1` feeds one short path, with
       ``THRESHOLD`` doubled to 36 for the doubled amplitude. The
       estimator already sums both readers and is unchanged
   * - (b)
     - The detector terms take their decisions from the noiseless read-back
       of the read track alone, so they carry no decision error and no side
       reading, and reach *φ* and *F* 9 cycles later than the short path's
       (the next beat, the equalizer's six cycles and the elastic buffer's
       beat). This bounds (b) from the optimistic side
   * - (c)
     - The phase corrections *K*\ :sub:`P` *E* of the acquisition windows
       are summed, and in the cycle that applies the frequency update of the
       first tracked window after the span, the sum divided by the span in
       bits (8 · ``ACQ_LEN``) is added to *F* once

.. list-table:: Candidates on the tuning gates (``make itrx-tdmr-candidates``, 224 gates per row)
   :header-rows: 1

   * - Candidate
     - Sector row, gates at or above 4%
     - Sector row, worst gate
     - Sector row, slipped
     - Data row, gates at or above 4%
     - Data row, slipped
   * - Present design, bit-exact model
     - 146
     - 36.92%
     - 14
     - 76
     - 10
   * - Present design
     - 153
     - 37.29%
     - 15
     - 81
     - 13
   * - (a)
     - 106
     - 39.24%
     - 12
     - 38
     - 4
   * - (b), optimistic
     - 155
     - 33.87%
     - 25
     - 104
     - 0
   * - (c)
     - 163
     - 38.13%
     - 33
     - 104
     - 7
   * - (c) with (a)
     - 130
     - 39.35%
     - 35
     - 64
     - 2
   * - (c) with (b), not ranked
     - 175
     - 38.63%
     - 63
     - 141
     - 19

The first row runs the bit-exact model (``itrx_acq``) on the same gates and
shows how closely the double-precision model follows it. The rule takes (a),
which leaves 106 of the 224 sector-row gates at or above 4% against 153, so
no candidate comes near the target on the tuning gates. The adjacent
preambles lie in the band of the read track's fundamental at almost its
frequency, and the three tracks' cross-track signatures seen by the two
readers are linearly dependent (0.85 and 0.85 for the read track against 0.20
and 0.05, and 0.05 and 0.20), so no weighting of the two readers separates
the read track's preamble from the sum of the adjacent ones. (b) leaves more
gates over than the present design even with no decision error, and (c) as
modelled raises the count as well.

Combined stream on the sweep gates
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make itr-acq-rtl-tdmr`` runs the sweep gates of both rows in the RTL of the
two-reader build with the combined stream (both weights 4, ``THRESHOLD`` 36,
the two-reader gains) and no erasure flags. The bit-exact model does not
implement the weights yet, so this run is the figure of record. On the three
gates of ``make test-itr_tdmr_combine`` the RTL and the double-precision
model agree within 0.4% of a bit (5.83%, 3.44% and 3.61% against 6.17%, 3.25%
and 3.62%).

.. list-table:: Combined stream, sector row, RTL (``make itr-acq-rtl-tdmr``, 32 gates per point)
   :header-rows: 1

   * - Ratio
     - Worst gate +0.3%
     - Worst gate −0.3%
     - Gates over 4%
     - Slipped gates
   * - 1.02
     - 14.81%
     - 29.32%
     - 24 and 18
     - 0 and 3
   * - 1.20
     - 29.13%
     - 29.94%
     - 22 and 18
     - 1 and 3
   * - 1.35
     - 13.39%
     - 10.51%
     - 13 and 16
     - 0 and 0
   * - 1.50
     - 5.01%
     - 29.87%
     - 7 and 11
     - 0 and 1
   * - 1.80
     - 7.79%
     - 6.64%
     - 12 and 11
     - 0 and 0
   * - 2.10
     - 9.00%
     - 26.10%
     - 9 and 15
     - 0 and 1
   * - 2.40
     - 12.71%
     - 25.10%
     - 8 and 14
     - 0 and 1

.. list-table:: Combined stream, data row, RTL (``make itr-acq-rtl-tdmr``, 32 gates per point)
   :header-rows: 1

   * - Ratio
     - Worst gate +0.3%
     - Worst gate −0.3%
     - Gates over 4%
     - Slipped gates
   * - 1.02
     - 5.61%
     - 9.61%
     - 7 and 8
     - 0 and 0
   * - 1.20
     - 6.87%
     - 8.07%
     - 7 and 7
     - 0 and 0
   * - 1.35
     - 4.25%
     - 7.06%
     - 2 and 6
     - 0 and 0
   * - 1.50
     - 5.39%
     - 8.31%
     - 4 and 7
     - 0 and 0
   * - 1.80
     - 4.76%
     - 6.12%
     - 3 and 3
     - 0 and 0
   * - 2.10
     - 4.70%
     - 8.84%
     - 3 and 4
     - 0 and 0
   * - 2.40
     - 31.69%
     - 5.01%
     - 6 and 4
     - 1 and 0


The combined stream misses the target at all 14 points of the sector row,
with 198 of 448 gates at or above 4% (worst 29.94%) and 10 gates that slip,
against 271 and 37 for the present design. On the data row 71 gates are at
or above 4% (worst 31.69%) and 1 slips, against 148 and 12. The target of
both rows is missed, and the combined stream gives the best figures of the
two-reader build. This was the first of the two attempts at the loop that
are allowed. No second attempt was made, because no candidate came near the
target on the tuning gates and the read track's preamble cannot be separated
from the adjacent ones with two readers, so the miss stands with these
figures.

Acquisition latency review
--------------------------

A review of the plan argued that an estimator fed from the interpolator
output, with a first phase step after a window at bits 0 to 15, cannot meet
the target: at a ratio of 1.02 the combined correction lands after bit 96, and
at 2.4 the first step lands inside the second window (bits 32 to 47) and
corrupts the frequency estimate. The case
holds. ``make itr-acq-review`` runs that scheme in the model with 4 cycles of
interpolator and 3 of estimator latency. Its combined correction lands at bit
95 at a ratio of 1.02, which leaves the tracking loop no time before bit 96,
and with the present gains the worst gate is 30% to 48% at every point
(pooled 21% to 27%), with the seeds whose first step is large failing at 2.4
as the review predicted.
The design now feeds the estimator from the conditioned samples ahead of a
34-cycle delay, removes the first step and applies one combined correction,
which lands by bit 72 at every ratio. The delay lets the estimator see the
whole preamble before the correction is due, even at a ratio of 2.4. Two
16-bit windows at bits 0 and 32 were too coarse for the frequency, because a
16-bit window gives about 0.02 to 0.03 bit of phase noise at this SNR. A third
window at bit 64, with the frequency taken from the outer two, still missed 6
points with a worst gate of 15.49% under the earlier gains. The six contiguous windows and the line
fit give the figures above (``itr_acq --windows 2`` and ``--windows 3`` run
the earlier fits in the model).

Known limitations
-----------------

* The acquisition target is not met after the second loop design. Judged
  per gate over 32 gates per point, the RTL with the erasure flags clear
  misses 1 of 14 points (worst gate 4.83% at 2.4 with +0.3%), with 1 of 448
  gates at or above 4%. With the testbench's erasure flags it misses 1 point
  (worst gate 4.69% at 1.02 with −0.3%) with 1 gate over. The model misses 1
  point on the sweep seeds (worst gate 4.23%, 1 gate over) and none on the
  second set (worst gate 3.70%). The RTL's second set misses 1 point (worst
  gate 4.51% at 1.20 with −0.3%, 1 gate over). The first redesigned loop gave 5.09% (RTL)
  and 4.55% (model). The gates that miss start tracking with a frequency
  error of up to about 0.1% from the preamble fit. The RTL's gate at 2.4 is
  the joint tail of the fit's frequency error and the loop's wander on its
  channel (see "The gate that misses at 2.4"), and ``make
  test-itr_acq_tail`` keeps it as a known issue. The frequency re-estimate
  over the acquisition span was measured on the tuning seeds and rejected
  in both gain bands (see "Frequency re-estimate").
* The estimator leaves isolated erased samples out of their windows, which
  costs accuracy at low ratios (see "Acquisition performance").
* An asperity at the start of the gate shortens the fit to the windows after
  it, and the frequency error grows with it. ``make test-itr_erase_head``
  erases and saturates the first 32 samples of three gates. With the
  acquisition gains its gates measure 2.50%, 3.15% and 1.37% (1.02, 1.5 and
  2.4), against 5.05% at 1.5 with the first redesigned loop. Three gates are
  no sweep, so the margin of a longer asperity is not known.
* Erased samples still reach the tracking detector. Leaving them out with the
  testbench's one flag in 32 raised ``make test-itr_acq`` at 1.8 with +0.3%
  from 3.45% to 4.49%, so the tracking path was left unchanged.
* The tracking detector uses a fixed three-tap short equalizer and a ternary
  slicer of its own, not the equalizer's taps and decisions.
* The two-reader target is not met (see "Two-reader acquisition"). On the
  stated channel the present design leaves 271 of 448 sector-row gates and
  148 data-row gates at or above 4% on the bit-exact model, with 37 and 12
  gates that slip. Of the three candidates the rule took the weighted stream
  (a), which lowers the counts on the tuning gates (106 of 224 sector-row
  gates over against 153) but stays far from the target. The three tracks'
  signatures at the two readers are linearly dependent, so no weighting of
  two readers removes both adjacent tracks, and the adjacent preambles lie
  beside the read track's at almost its frequency. The earlier channel of
  the TDMR round trips (adjacent data at the gate's own rate,
  ``make itrx-acq-tdmr``) still gives the figures of the model specification
  ("Acquisition on the bit-exact model"). Further changes, none of them
  specified or measured: a fit over more of the preamble where the format
  writes more than 96 bits (which moves the step past bit 96), or a third
  reader, which the requirements list as later work.
* The two-reader build of the unit misses 360 MHz (``make synth-itr_tdmr``,
  worst slack −148.7 ps, 26 endpoints) on the path from ``THRESHOLD``
  through the slicer, the Mueller-Muller terms of the wider combined stream,
  the sum and the phase gain to *φ*. The one-reader build meets it
  (116.2 ps, ``make synth-itr``). The same target on the RTL before the
  weights gave +42.8 ps on the same path, so the combined stream, whose extra bit widens
  the slicer, the terms and the sum, causes the miss. A register for the
  combined-stream select, loaded with the zone row, was tried and did not
  close it (−254.9 ps, the same path), so it was not kept. Closing it needs
  the slicer's decision formed a cycle earlier from the next row's
  ``THRESHOLD``, which keeps the timing table, or the detector sum split
  over a register, which moves *φ* a cycle later and changes it.
* The weights act on the short path only. The estimator sums both readers
  with equal weight whenever ``BOTH_READERS`` = 1, and a reader with a much
  worse signal-to-noise ratio can be left out of it only by clearing the
  flag.
* ``make test-itr_model_tdmr`` draws both weights as 0. The combined stream
  is compared with the bit-exact model by ``make test-itr_model_weights``,
  with drawn weights and zone switches between the combined stream and the
  summed terms.
* The acquisition gains were chosen on the tuning seeds, where the worst
  gate below a ratio of 1.35 moved by up to 0.4% when ``ACQ_LEN`` changed by
  32 bits, so that optimum is narrow and a different channel may want a
  different length.
* A gate that opens by cycle *s* + 5 of the previous gate's stop window takes
  that gate's last loop updates (see "Gate start").
* The acquisition model behind the figures above is double precision. The
  bit-exact model of this specification is checked against the RTL by the
  ``itr_model`` tests.
