Detector adaptation
===================

``mk_det_adapt`` adapts the three predictor taps and the bias of each of the
32 noise conditions from the line detector's first-pass decisions. When row
23 enables it, the unit also adapts each condition's weight *W* and offset
*O*. It takes the detector's output beats, eight bits per cycle, and pairs
them with the equalized samples of the same beats, which entered the
detector 129 cycles earlier and are kept in a ``mk_ram_1r1w`` of 128 words.

The weight and the offset depend on the inverse and the logarithm of the
condition's prediction-error variance. The unit therefore adapts a running
estimate of that variance, the power estimate, and maps it to *W* and *O*
through constant tables when the sector ends, so no divider or logarithm is
built.

Number the detector's output beats *q* in order from reset, counting every
cycle with ``o_valid`` high. Every stage of the unit moves only at these
beats, so the results do not depend on gaps.

Decisions and noise
-------------------

Bit *k* of a beat is decided *b*\ :sub:`k` = 1 when its output LLR is
negative and 0 otherwise, with symbol *a* = 2\ *b* − 1. The decision history
runs across beats and is cleared at every start beat. For every bit the unit
forms the condition index *c*, the levels *X*\ :sub:`0` to *X*\ :sub:`3` and
the noise samples *n*\ :sub:`0` to *n*\ :sub:`3` exactly as the branch
metric of the soft detector does for the branch of the decided bits, with
*G1* and *G2* of the sector's detector parameters and *BIAS* of condition
*c*. A past sample counts as zero noise when it is erased or before codeword
bit 0. Then

* *p* = (*P1* · *n*\ :sub:`1` + *P2* · *n*\ :sub:`2` + *P3* · *n*\ :sub:`3` + 32) >> 6,
* *e* = clamp(*n*\ :sub:`0` − *p*, −511, 511),

with *P1* to *P3* of condition *c*.

A bit is eligible when its beat lies between the sector's start beat and its
stop beat (the start beat included, the stop beat excluded), the bit is not
erased, and it is not among the first four bits of the codeword.

Updates
-------

The working values carry eight extra fraction bits:

.. list-table::
   :header-rows: 1

   * - Value
     - Width
     - Value in use
     - Range
   * - *A*\ :sub:`c,j`, predictor tap *j* of condition *c*
     - 15-bit signed
     - *Pj* = *A*\ :sub:`c,j` >> 8
     - −64 · 256 to 63 · 256 + 255
   * - *B*\ :sub:`c`, bias of condition *c*
     - 14-bit signed
     - *BIAS* = *B*\ :sub:`c` >> 8
     - −32 · 256 to 31 · 256 + 255
   * - *M*\ :sub:`c`, power estimate of condition *c*
     - 24-bit unsigned
     - *m*\ :sub:`c` = *M*\ :sub:`c` >> 8
     - 0 to 2\ :sup:`24` − 1

A load sets *A*\ :sub:`c,j` = *Pj* · 256, *B*\ :sub:`c` = *BIAS* · 256 and
*M*\ :sub:`c` = 256 · *m*\ :sub:`0`\ (*W*), with *W* the condition's loaded
weight and *m*\ :sub:`0` given in `Weights and offsets`_. The gradients of
beat *b* for condition *c* are summed over the eligible bits *k* of the beat
whose condition is *c*:

* *D*\ :sub:`c,j`\ (*b*) = Σ *e*\ :sub:`k` · *n*\ :sub:`j,k`, 23-bit signed,
* *E*\ :sub:`c`\ (*b*) = Σ *e*\ :sub:`k`, 13-bit signed,
* *F*\ :sub:`c`\ (*b*) = Σ (*e*\ :sub:`k`\ :sup:`2` − *m*\ :sub:`c`), 24-bit
  signed.

*m*\ :sub:`c` in *F* comes from the same working values as the predictor taps
and the bias that formed *e*\ :sub:`k`. With rs(*v*, *s*) the rounding shift
of the equalizer specification, *S*\ :sub:`P` = 15 − ``MU_PRED``,
*S*\ :sub:`B` = 15 − ``MU_BIAS`` and *S*\ :sub:`W` = 15 − ``MU_WEIGHT``, an
update is

* *A*\ :sub:`c,j` ← clamp(*A*\ :sub:`c,j` + rs(*D*\ :sub:`c,j`, *S*\ :sub:`P`)),
  unless ``FREEZE_PRED`` is set,
* *B*\ :sub:`c` ← clamp(*B*\ :sub:`c` + rs(*E*\ :sub:`c`, *S*\ :sub:`B`)),
  unless ``FREEZE_BIAS`` is set,
* *M*\ :sub:`c` ← clamp(*M*\ :sub:`c` + rs(*F*\ :sub:`c`, *S*\ :sub:`W`)),
  only when ``WEIGHT_ADAPT`` is set,

to the ranges above, for all 32 conditions at once. The shift of a negative
sum is arithmetic. The power estimate is an average of *e*\ :sup:`2` with a
weight of 2\ :sup:`−(8+S_W)` per bit of its condition. Each condition sees
about one bit in 32, so ``MU_WEIGHT`` = 15 averages over roughly the last 256
bits of the condition, and each step down doubles that.

Weights and offsets
-------------------

For a value *v* from 0 to 65,535, let *E*\ (*v*) be the position of the
leading one of max(*v*, 1), from 0 to 15, and *F*\ (*v*) the four bits below
it, *F* = ⌊16 · max(*v*, 1) / 2\ :sup:`E`⌋ mod 16, with zeros below bit 0.
With *h*\ (*E*) = 2\ :sup:`E−1` for *E* ≥ 1 and 0 for *E* = 0, the maps are

* *W*\ (*m*) = clamp((*RW*\ [*F*] + *h*\ (*E*)) >> *E*, 1, 255),
* *L*\ (*m*) = *LE*\ [*E*] + *LF*\ [*F*],
* *m*\ :sub:`0`\ (*W*) = (*RW*\ [*F*] + *h*\ (*E*)) >> *E*, with *E* and *F*
  formed from the weight *W*,

and the captured fields of condition *c* are *W*\ (*m*\ :sub:`c`) and
*O*\ :sub:`c` = clamp((*L*\ (*m*\ :sub:`c`) − *L*\ :sub:`min` + 2) >> 2, 0, 31),
where *L*\ :sub:`min` is the smallest *L*\ (*m*\ :sub:`c`) of the 32
conditions.

.. list-table:: Constant tables
   :header-rows: 1

   * - Index
     - *RW*
     - *LF*
     - *LE*
   * - 0
     - 15,888
     - 0
     - 0
   * - 1
     - 14,980
     - 1
     - 11
   * - 2
     - 14,170
     - 2
     - 22
   * - 3
     - 13,443
     - 3
     - 33
   * - 4
     - 12,788
     - 4
     - 44
   * - 5
     - 12,193
     - 5
     - 55
   * - 6
     - 11,651
     - 5
     - 67
   * - 7
     - 11,155
     - 6
     - 78
   * - 8
     - 10,700
     - 7
     - 89
   * - 9
     - 10,280
     - 7
     - 100
   * - 10
     - 9,892
     - 8
     - 111
   * - 11
     - 9,533
     - 9
     - 122
   * - 12
     - 9,198
     - 9
     - 133
   * - 13
     - 8,886
     - 10
     - 144
   * - 14
     - 8,595
     - 10
     - 155
   * - 15
     - 8,322
     - 11
     - 166

The table values are the ones that count. They were formed as
*RW*\ [*F*] = round(2\ :sup:`19` / (33 + 2\ *F*)),
*LF*\ [*F*] = round(16 ln((33 + 2\ *F*) / 32)) and
*LE*\ [*E*] = round(16 ln 2 · *E*), so *W*\ (*m*) approximates 16,384 / *m*
and *O*\ :sub:`c` approximates 8 ln(σ / σ\ :sub:`min`) with σ\ :sup:`2` = *m*,
the programming rule of the soft detector specification. *m*\ :sub:`0` is
the same reciprocal read the other way, so a load starts the estimate near
16,384 / *W*. Below *m* = 64 the weight saturates at 255, which is the
smallest variance the weight field can express.

Update instants
---------------

Let *V*\ (*q*) be the working values after beat *q*'s action. Beat *q*'s
action is one of

* a load, when beat *q* is a start beat,
* none, when beat *q* is a stop beat, and the sector closes with the values
  *V*\ (*q* − 1),
* an update with the gradients of beat *q* − 7, when the sector is open and
  *q* − 7 is at or after its start beat,
* none otherwise.

The errors of beat *r* are computed with *V*\ (*r* + 1). Gradients of beats
close to a load are therefore computed with the new sector's values, but they
are never applied, because an update needs *q* − 7 at or after the start beat.
The last seven beats before the stop beat never update.

*M*\ :sub:`c` has the same update instants as the predictor taps. The step,
freeze and weight fields come from row 23 and the enable from
``ADAPT_CTRL.DET``, all taken at the load. With the enable clear the values
stay as loaded and nothing is written back.

``WEIGHT_ADAPT`` is an enable rather than a freeze bit, so a row 23 that
leaves bit 14 clear keeps the loaded weights and offsets. With
``WEIGHT_ADAPT`` clear the power estimates do not move, and the captured
weights and offsets are the live ones.

Besides the working values, the unit keeps live weights and offsets. A load
sets them from the rows, and keeping the live values keeps them too. A
capture of a sector whose weight adaptation was on (``ADAPT_CTRL.DET`` and
``WEIGHT_ADAPT`` both set at its load) sets them to the captured weights and
offsets, unless the unit has loaded another sector's rows since the sector's
stop beat without keeping the live values, in which case the loaded values
stay.

Loading and write-back
----------------------

The unit takes rows 12 to 21 and row 7 from the line detector's copy of the
gate's broadcast, and keeps its own copy of row 23 and of the flag that says
which copy each of rows 12 to 21 came from. All of them switch to the gate's
rows when the gate's start marker leaves the equalizer, and the unit loads
them at the sector's start beat. It keeps its live values instead when
all ten rows 12 to 21 came from the working copy and its live values belong
to the same set. After reset it holds no live values.

A start beat that arrives while the sector is open comes from a later sync
match with fewer errors, which restarts the sector's codeword. It is a load
like any other, except that the unit always loads the rows, because the live
values may already hold updates from the abandoned start.

Let the stop beat leave the detector in cycle *e*. In cycle *e* + 3 the unit
presents the 32 conditions' fields of *V*\ (*q* − 1) as rows 12 to 21, with
the sector's record number (``o_cap_valid`` one cycle high,
``o_cap_record``, ``o_cap_rows``), and holds them until the next capture.
The predictor taps and biases are those of *V*\ (*q* − 1). The weights and
offsets are mapped from the power estimates of *V*\ (*q* − 1) when the
sector's weight adaptation was on, and are the live weights and offsets
otherwise. The three cycles are the mapping's pipeline (table look-up, then
the smallest *L*, then the offsets).

If ``ADAPT_CTRL.DET`` was set, the ten rows are queued for write-back at the
stop beat, in order 12 to 21, in the same queue module as the equalizer's
(``mk_wb_queue``) and under the same rules: queued
rows are dropped, or never queued, once row 12 of a later broadcast of the
same set, for a gate of any kind, has reached the unit after the sector's
load. The first row leaves no earlier than cycle *e* + 3, when the rows are
complete. In
back-to-back reading on one set the next gate's broadcast comes before the
stop beat leaves the detector, so the write-back is dropped and the next
sector keeps the live values. A sector loads from the copy that is current when its start beat leaves the
line detector. If its gate falls so soon after the sync mark that the next
read gate's start marker leaves the equalizer first (within about 130 cycles),
the sector loads the next gate's rows, although the line detector used its
own. These are the values that the sector's parameter area
receives, and they reach the line detector at the next gate on the set whose
broadcast follows the write-back.

Pipeline
--------

.. list-table:: Stages, in detector output beats after beat *r*
   :header-rows: 1

   * - Beat
     - Work on beat *r*
   * - *r*
     - Decisions, samples and flags registered
   * - *r* + 1
     - Condition index, levels and noise samples without the bias
   * - *r* + 2
     - Condition fields selected, predictor products, bias removed
   * - *r* + 3
     - Prediction and error
   * - *r* + 4
     - Gradient products and *e*\ :sup:`2` − *m*
   * - *r* + 5
     - Sums of lanes 0 to 3 and 4 to 7 for every condition
   * - *r* + 6
     - Full sums with the rounding constant
   * - *r* + 7
     - Update of all 32 conditions

The sample store is written every cycle and read 127 cycles later into a
register, so the samples of a detector input beat meet its LLRs 129 cycles
after the beat was presented.

.. list-table:: Capture stages, in cycles after the stop beat's cycle *e*
   :header-rows: 1

   * - Cycle
     - Work
   * - *e* + 1
     - *E*, *RW*\ [*F*] and *L* of every condition registered from
       *V*\ (*q* − 1), predictor taps and biases registered as rows
   * - *e* + 2
     - Weights registered, *L*\ :sub:`min` registered
   * - *e* + 3
     - Offsets in the rows, ``o_cap_valid``, live weights and offsets
       updated

Verification
------------

``make test-det_adapt`` runs the line detector and ``mk_det_adapt`` together
on equalized samples from ``dv/gen/det_adapt_case.py``: target [1, 0.5, 0],
condition-dependent biases and first-order autoregressive noise (coefficient
0.5), so the best first predictor tap is near 32 LSB. The decisions are the
line detector's own. NumPy fits each condition's bias and predictor taps by
least squares from the same samples and the sent bits. Two more sectors,
drawn from their own generator, check reset. Two last sectors, also from
their own generator, check the weights: ideal target [1, 0, 0], white noise
whose rms is 2.0, 2.5, 3.0 or 3.5 LSB of *y* depending on the last two
transitions, frozen predictors and biases at their true values, and
``MU_WEIGHT`` = 14. NumPy computes each condition's mean squared error over
the sector's last 2,048 beats, and from it the reference weight 16,384 / *m*
and offset 4 ln(*m* / *m*\ :sub:`min`). No bit-exact model of the adaptation
is used by these tests. The tolerances were fixed before the first run.

.. list-table::
   :header-rows: 1

   * - Target
     - Check
     - Result
   * - ``make test-det_adapt``
     - From zero predictors and biases, every condition's predictor taps end
       at most half as far from the fit as they began, after 8,192 beats.
       The next sector on the set, back to back, supersedes the first's
       write-back and keeps the live values. A sector sent from the
       programmed copy reloads it, freeze holds every value, write-back sends
       rows 12 to 21 in order, a sector with ``ADAPT_CTRL.DET`` clear
       changes nothing and writes nothing back, a reset in mid-sector leaves
       no capture and no write-back, and the next sector on the set loads
       its rows although they came from the working copy. After 8,192
       beats every weight is within 15% and every offset within 1.5 LSB of
       the reference, the frozen predictors and biases are unchanged, the
       rows written back carry the adapted weights and offsets, and the next
       sector on the set, with ``WEIGHT_ADAPT`` clear, keeps them
     - Pass, 169 checks, 50 write-back rows, largest weight difference
       12.5%, largest offset difference 0.95 LSB
   * - ``make test-det_adapt_fit``
     - Every condition ends within 4 LSB (predictor taps) and 1.5 LSB (bias)
       of the fit
     - Known failure: largest predictor difference 5.57 LSB, largest bias
       difference 0.87 LSB

The bit-exact comparison with the C model (see the testbench specification)
runs ``make test-det_adapt_model`` and ``make test-det_adapt_model_seed7`` with
``WEIGHT_ADAPT`` clear, and ``make test-det_adapt_model_weights`` with every
sector adapting its weights and offsets at ``MU_WEIGHT`` 15 and 14 in turn.

The predictor taps follow the fit with a jitter of a few LSB at the step
used (``MU_PRED`` = 13), which is larger than the tolerance. A
floating-point LMS at the same step gives a jitter of 4.68 LSB.

Predictor jitter
~~~~~~~~~~~~~~~~

``make test-det_adapt_jitter`` measures how far the predictor taps wander
around their mean once the loop has settled, on the bit-exact C model alone
(``adapt_bounds det``). The line detector is not involved, so every decision
is the sent bit. The samples follow the target [1, 0.5, 0] with zero biases
and first-order autoregressive noise (coefficient 0.5, innovation rms 3 LSB of
*y*, as in ``det_adapt``). Every condition starts from its ideal predictor
(*P1* = 32, *P2* = *P3* = 0) and bias 0, with ``MU_BIAS`` equal to
``MU_PRED``. One sector adapts for 2\ :sup:`27 − MU_PRED` beats, and the
working value *A*\ :sub:`c,j` / 256 of every tap is then sampled at every beat
of the next 2\ :sup:`29 − MU_PRED` beats. A tap's jitter is the rms of its
samples about their mean.

The bound is the steady-state weight-error covariance of LMS with a small
step, μ · *J*\ :sub:`min` / 2 per tap. In units of *n* the predictor is
*w* = *P* / 64, and the update is *w* ← *w* + μ · *e* · *n* per eligible bit of
the condition with μ = 2\ :sup:`−(29 − MU_PRED)`. *J*\ :sub:`min` is the
innovation power, 12\ :sup:`2` = 144, plus the rounding of *y* through the
prediction-error filter, 16/12 · 1.25 = 1.67, so 145.7 in units of
*n*\ :sup:`2`. The predicted rms jitter in LSBs of *P* is therefore
σ\ :sub:`P` = (4,096 · μ · 145.7 / 2)\ :sup:`1/2`. The input power of the
predictor is 144 / 0.75 + 1.33 = 193.3 per tap, so μ times the trace of its
correlation matrix stays below 0.01 and the small-step result applies. The
check requires the rms over all 96 taps to stay within 1.25 · σ\ :sub:`P`
and every tap within 2 · σ\ :sub:`P`.

.. list-table::
   :header-rows: 1

   * - ``MU_PRED``
     - σ\ :sub:`P`
     - Bound, all taps and every tap
     - Result
   * - 13 (the unit tests)
     - 2.13 LSB
     - 2.67 and 4.27 LSB
     - Pass, 2.09 LSB over all taps, 2.67 LSB on the largest
       (condition 31, *P2*)
   * - 10 (the round-trip adaptation cases)
     - 0.754 LSB
     - 0.943 and 1.51 LSB
     - Pass, 0.773 LSB over all taps, 0.993 LSB on the largest
       (condition 21, *P1*)

At ``MU_PRED`` = 13 the jitter alone explains the known failure of
``make test-det_adapt_fit``, whose 4 LSB tolerance is below 2 · σ\ :sub:`P`.
The jitter check does not replace that test, which stays listed, because it
uses sent bits instead of the line detector's decisions and starts at the
ideal predictor instead of converging to the fit.
