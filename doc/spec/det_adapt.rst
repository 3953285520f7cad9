Detector adaptation
===================

``mk_det_adapt`` adapts the three predictor taps and the bias of each of the
32 noise conditions from the line detector's first-pass decisions. It takes
the detector's output beats, eight bits per cycle, and pairs them with the
equalized samples that entered the detector 128 cycles earlier, kept in a
``mk_ram_1r1w`` of 128 words. The weights *W* and offsets *O* are not adapted
and keep their loaded values, because they need the inverse of a variance.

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

A load sets *A*\ :sub:`c,j` = *Pj* · 256 and *B*\ :sub:`c` = *BIAS* · 256.
The gradients of beat *b* for condition *c* are summed over the eligible bits
*k* of the beat whose condition is *c*:

* *D*\ :sub:`c,j`\ (*b*) = Σ *e*\ :sub:`k` · *n*\ :sub:`j,k`, 23-bit signed,
* *E*\ :sub:`c`\ (*b*) = Σ *e*\ :sub:`k`, 13-bit signed.

With rs(*v*, *s*) the rounding shift of the equalizer specification,
*S*\ :sub:`P` = 15 − ``MU_PRED`` and *S*\ :sub:`B` = 15 − ``MU_BIAS``, an
update is

* *A*\ :sub:`c,j` ← clamp(*A*\ :sub:`c,j` + rs(*D*\ :sub:`c,j`, *S*\ :sub:`P`)),
  unless ``FREEZE_PRED`` is set,
* *B*\ :sub:`c` ← clamp(*B*\ :sub:`c` + rs(*E*\ :sub:`c`, *S*\ :sub:`B`)),
  unless ``FREEZE_BIAS`` is set,

to the ranges above, for all 32 conditions at once.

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

The step and freeze fields come from row 23 and the enable from
``ADAPT_CTRL.DET``, all taken at the load. With the enable clear the values
stay as loaded and nothing is written back.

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

In the cycle after the stop beat the unit presents the 32 conditions' fields
of *V*\ (*q* − 1) as rows 12 to 21, with the sector's record number
(``o_cap_valid`` one cycle high, ``o_cap_record``, ``o_cap_rows``). The weights and offsets
in the captured rows are the loaded ones. If ``ADAPT_CTRL.DET`` was set, the
ten rows are queued for write-back in order 12 to 21 under the same rules as
the equalizer's: queued rows are dropped, or never queued, once row 12 of a later
broadcast of the same set, for a gate of any kind, has reached the unit after
the sector's load. In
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
     - Gradient products
   * - *r* + 5
     - Sums of lanes 0 to 3 and 4 to 7 for every condition
   * - *r* + 6
     - Full sums with the rounding constant
   * - *r* + 7
     - Update of all 32 conditions

The sample store is written every cycle and read 127 cycles later into a
register, so the samples of a detector input beat meet its LLRs 129 cycles
after the beat was presented.

Verification
------------

``make test-det_adapt`` runs the line detector and ``mk_det_adapt`` together
on equalized samples from ``dv/gen/det_adapt_case.py``: target [1, 0.5, 0],
condition-dependent biases and first-order autoregressive noise (coefficient
0.5), so the best first predictor tap is near 32 LSB. The decisions are the
line detector's own. NumPy fits each condition's bias and predictor taps by
least squares from the same samples and the sent bits. Two more sectors,
drawn from their own generator, check reset. No bit-exact model of the
adaptation is used by these tests. The tolerances were fixed before the
first run.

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
       its rows although they came from the working copy
     - Pass, 102 checks, 30 write-back rows
   * - ``make test-det_adapt_fit``
     - Every condition ends within 4 LSB (predictor taps) and 1.5 LSB (bias)
       of the fit
     - Known failure: largest predictor difference 5.57 LSB, largest bias
       difference 0.87 LSB

The predictor taps follow the fit with a jitter of a few LSB at the step
used (``MU_PRED`` = 13), which is larger than the tolerance.
