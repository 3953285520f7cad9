Equalizer
=========

``mk_eq`` filters each beat of eight baud samples with a 16-tap FIR, decides
the eight bits with a decision-feedback slicer on the monic target
[1, *g1*, *g2*], and measures the slicer error energy of every gate. The FIR
datapath is ``mk_fir``, which the engines share. Downstream units take the
equalized samples, the tentative bits, the input samples of the same beat and
the erasure flags from one output beat.

FIR
---

Beats arrive with ``i_valid``. Number the baud samples of one reader *x*\ (*n*)
across beats, lane *l* of beat *b* being *n* = 8 · *b* + *l*. The output for
sample *n* is

*y*\ (*n*) = sat8((Σ\ :sub:`r` Σ\ :sub:`j=0..15` *h*\ :sub:`r,j` · *x*\ :sub:`r`\ (*n* + 8 − *j*) + 128) >> 8)

with the taps of :ref:`zone-eq`, so tap 8 is the centre and the filter looks
eight samples ahead. Output beat *b* therefore needs input beat *b* + 1. It
leaves six cycles after the cycle in which input beat *b* + 1 is presented,
whatever the gaps between input beats. Beats are numbered from the first input
beat after reset, and the samples before it (*n* < 0) are taken as zero, so
output beat 0 and its gradients never depend on what the unit held before
reset.

Slicer
------

Bit *k* is decided 1 (symbol *a*\ :sub:`k` = +1) when
4 · *y*\ (*k*) ≥ *g1* · *a*\ :sub:`k−1` + *g2* · *a*\ :sub:`k−2`, with *g1* and
*g2* as the integers of row 7. The comparison is exact, so no rounding is
involved. Lane 0 of a beat uses the last two decisions of the previous output
beat. After reset both are 0 (symbol −1). The decisions never restart at a
gate.

Error energy
------------

The slicer error of bit *k* in 1/64 of the bit amplitude is
*e*\ (*k*) = 4 · *y*\ (*k*) − 64 · *a*\ :sub:`k` − *g1* · *a*\ :sub:`k−1` − *g2* · *a*\ :sub:`k−2`.
From the output beat that carries a gate's start marker, the unit sums
*e*\ (*k*)\ :sup:`2` over 4,096 beats, or until the beat that carries the
gate's stop marker (that beat excluded), or until the next start marker.
A start beat that also carries a stop marker is a window of that beat alone,
and its report comes one cycle after the report of any window that its start
marker ends.
It then reports ``o_energy`` = min(65,535, Σ *e*\ :sup:`2` >> 15) with the
tag and the record number of the gate's start marker, one cycle after the
last counted beat's error is squared. For a full window the report is the mean squared error times 4,096, relative to a
bit amplitude of 1.0.

Fields and timing
-----------------

Number the output beats *m* in order from reset, every beat counted whether a
gate is open or not. The FIR event of beat *m* is the cycle in which its
three-beat window enters the FIR. Beat *m* is filtered with the taps *W*\ (*m*)
and sliced with the target of *W*\ (*m*), where *W*\ (*m*) is the set of
working values described under `Adaptation`_. Without adaptation *W* holds
the gate's loaded values from the gate's start beat on, so every beat of a
sector is equalized and sliced with its own set.

Adaptation
----------

LMS adapts the 16 taps of each reader and the two free taps of the monic
target [1, *g1*, *g2*] once per beat, from the slicer errors *e*\ (*k*) and
decisions *a*\ (*k*) defined above. It runs only while a read gate is open and
``ADAPT_CTRL.EQ`` was set when the gate was loaded.

The working values are kept with extra fraction bits:

.. list-table::
   :header-rows: 1

   * - Value
     - Width
     - Value in use
     - Loaded from the row
   * - *H*\ :sub:`r,j`, tap *j* of reader *r*
     - 24-bit signed
     - *h*\ :sub:`r,j` = *H*\ :sub:`r,j` >> 12
     - *H* = ``TAP`` · 4,096
   * - *Q*\ :sub:`1`, *Q*\ :sub:`2`
     - 18-bit signed
     - *g*\ :sub:`i` = *Q*\ :sub:`i` >> 10
     - *Q*\ :sub:`i` = ``G``\ *i* · 1,024

Every shift is arithmetic, so the value in use is the floor. The gradients of
output beat *b* are

* *G*\ :sub:`r,j`\ (*b*) = Σ\ :sub:`l=0..7` *e*\ (8\ *b* + *l*) · *x*\ :sub:`r`\ (8\ *b* + *l* + 8 − *j*), 21-bit signed,
* *T*\ :sub:`1`\ (*b*) = Σ\ :sub:`l=0..7` *e*\ (8\ *b* + *l*) · *a*\ (8\ *b* + *l* − 1), 14-bit signed,
* *T*\ :sub:`2`\ (*b*) = Σ\ :sub:`l=0..7` *e*\ (8\ *b* + *l*) · *a*\ (8\ *b* + *l* − 2), 14-bit signed,

with the samples *x* of the FIR formula and the decisions as the slicer made
them. A step is a rounding shift, rs(*v*, *s*) = (*v* + 2\ :sup:`s−1`) >> *s*
for *s* ≥ 1 and rs(*v*, 0) = *v*. With *S*\ :sub:`F` = 15 − ``MU_FIR`` and
*S*\ :sub:`T` = 15 − ``MU_TARGET`` an update is

* *H*\ :sub:`r,j` ← sat24(*H*\ :sub:`r,j` − rs(*G*\ :sub:`r,j`, *S*\ :sub:`F`)),
  unless ``FREEZE_FIR`` is set,
* *Q*\ :sub:`i` ← clamp(*Q*\ :sub:`i` + rs(*T*\ :sub:`i`, *S*\ :sub:`T`),
  −1,024 · ``G``\ *i*\ ``_LIMIT``, 1,024 · ``G``\ *i*\ ``_LIMIT`` + 1,023),
  unless ``FREEZE_TARGET`` is set,

where sat24 saturates to the 24-bit range. The target's leading tap is fixed
at 1 (64 in the error formula), so the loop cannot reach the all-zero
solution, and the limits keep *g1* and *g2* inside
[−``G``\ *i*\ ``_LIMIT``, ``G``\ *i*\ ``_LIMIT``]. A loaded value outside its
limit stays until the first update clamps it. The FIR taps have no constraint
besides saturation.

Update instants
~~~~~~~~~~~~~~~

Let *s* be the gate's start beat, the output beat that carries its start
marker, and *c* its close beat, the next beat after *s* that carries a stop
marker or a start marker. When beat *s* carries a stop marker as well, the
gate lies within that beat and *c* is *s* + 1. Then

* *W*\ (*s*) is the loaded set (see `Loading and write-back`_),
* for *s* ≤ *m* and *m* + 1 < *c*, *W*\ (*m* + 1) is *W*\ (*m*) updated with
  the gradients of beat *m* − 9 when *m* − 9 ≥ *s*, and *W*\ (*m*) otherwise,
* *W*\ (*m*) = *W*\ (*c* − 1) for every *m* from *c* − 1 until the next
  start beat.

So a beat's gradients first act on the beat ten beats later, and the last
nine beats before the close beat never update. The beat numbering holds
whatever the gaps between input beats, because every adaptation stage moves
only at FIR events. The final values of the gate, *W*\ (*c* − 1), are the ones
captured and written back.

Loading and write-back
~~~~~~~~~~~~~~~~~~~~~~

In the cycle after input beat *s* is presented with the start marker, the unit
loads the taps from rows 4 to 6 and the target from row 7 of the gate's
broadcast, and the step, freeze and limit fields from row 8. The rows must
therefore have arrived by the cycle in which input beat *s* is presented. For
*s* ≥ 1 the load cycle is the FIR event of beat *s* − 1. A gate whose start
marker rides on the first input beat after reset (*s* = 0) loads in the cycle
after that beat, although no FIR event takes place there, and adapts from then
on like any other gate. The registers send each adaptive row either from the
working copy or from the programmed copy (see the interface description, Zone
sets), and say which. The taps keep their live values instead of loading when
all three rows 4 to 6 came from the working copy and the unit's live values
belong to the same set, that is, the last gate the unit loaded selected the
same set. The target does the same with row 7 alone. After reset the unit
holds no live values, so the first gate always loads.

The FIR event of output beat *b* is the cycle after the cycle in which input
beat *b* + 1 is presented, because the unit registers the input beat and its
marker first. The unit sees the close beat's marker at the FIR event of beat
*c* − 1. In the next cycle it presents its final values with the gate's record
number and set (``o_cap_*``, ``o_cap_valid`` one cycle high), unless a request
has already taken the gate's capture (see `Capture outputs`_), and, if
``ADAPT_CTRL.EQ`` was set at the load, it has queued rows 4 to 7 for
write-back. A gate writes back at its close even when it made no update. A
queued row holds the final tap or target fields, and every other bit of the
row as the gate loaded it. Rows go out in order 4, 5, 6, 7 on the write-back
port. The queue is ``mk_wb_queue``, which the detector adaptation
also uses.

The gate's values are superseded once row 4 of a later broadcast of the same
set, for a gate of any kind, reaches the unit after the load, because the next
gate on the set then either keeps the live values or loads the programmed
copy. The unit drops every queued row of a superseded gate, and queues nothing
if the gate is already superseded at its close. The registers drop a row that
software wrote after its broadcast (see the register specification), so
together a software write is never overwritten. A short gate can close while
the rows of the gate before it are still queued. Its rows are then queued as
soon as the queue is empty, with the values held since the close, and they
must have left before the next gate loads.

Capture outputs
~~~~~~~~~~~~~~~

A gate presents one capture, unless a reset cuts it. Without a request the
capture is taken at the close, as described above. A request (``i_cap_req``
with ``i_cap_req_record``) in cycle *t* takes it earlier when the gate of that
record loaded in a cycle before *t* and its capture has not been taken yet.
The unit then presents in cycle *t* + 1 the values that it holds in cycle *t*.
These are *W*\ (*n*) for the first output beat *n* whose FIR event comes in
cycle *t* or later, so a request in the cycle of the close event gives the
same values as the close. Adaptation and the write-back at the close go on
unchanged, and the close presents no second capture. A request that names
another record, or that comes after the gate's capture, is ignored.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Function
   * - ``i_cap_req``, ``i_cap_req_record``
     - 1, 5
     - Request for the capture of the gate with this record number
   * - ``o_cap_valid``
     - 1
     - One cycle pulse, the gate's capture is presented
   * - ``o_cap_record``, ``o_cap_set``
     - 5, 4
     - Record number and set of the gate's start marker
   * - ``o_cap_taps``
     - *READERS* x 16 x 12
     - Taps *h* of the captured set
   * - ``o_cap_g1``, ``o_cap_g2``
     - 8, 8
     - Target *g1*, *g2* of the captured set

The capture outputs hold their values until the next capture. The equalizer
does not see where the codeword ends. The read path requests each sector's
capture two cycles before the sector's line end (see the slot store
specification, Adapted captures), so the sector's parameter area receives the
values of its gate's close, or the values at the request when the gate is
still open then. Either way the capture includes adaptation over the pad and
over the part of the gate's tail that has passed by then.

Pipeline
~~~~~~~~

The errors of an output beat enter an eight-entry FIFO in the cycle the beat
leaves. From the seventh FIR event after reset on, every FIR event takes the
oldest entry, which is the beat six events back, and moves it through four
stages that advance only at FIR events: the products *e* · *x*, two partial
sums of four lanes, the full sum with the rounding constant, and the shift
with the update. The target is used by the slicer through a three-cycle delay
that matches the FIR's own latency, so the slicer of beat *m* sees the target
of *W*\ (*m*).

Verification
------------

``make test-eq_lms`` drives ``mk_eq`` alone with samples from
``dv/gen/eq_lms_case.py``: a known five-tap channel with noise, seven read
gates with random input gaps, and least-squares fits that NumPy computes from
the same samples and the sent bits. Two more gates, drawn from their own
generator, check reset. No bit-exact model of the adaptation is used by these
tests. The tolerances were fixed before the first run.

.. list-table::
   :header-rows: 1

   * - Target
     - Check
     - Result
   * - ``make test-eq_lms``
     - Taps adapted over 6,000 beats from a single centre tap (at least
       32 LSB from the fit) end within 6 LSB of the least-squares fit for the
       frozen target, a back-to-back gate on the same set keeps the live
       values, a gate sent from the programmed copy reloads it, freeze holds
       every value, ``G1_LIMIT`` holds *g1* at the limit, write-back sends
       rows 4 to 7 in order with the reserved bits as loaded, a later
       broadcast of the same set drops a pending write-back, a gate with
       ``ADAPT_CTRL.EQ`` clear changes nothing and writes nothing back, a
       reset in mid-gate leaves no capture and no write-back, and the next
       gate on the set loads its rows although they came from the working
       copy
     - Pass, 87 checks, 24 write-back rows, largest tap difference 1.08 LSB
   * - ``make test-eq_lms_joint``
     - Taps and target adapted together over 8,000 beats end within 6 LSB
       and 3 LSB of the joint least-squares fit
     - Known failure: taps 66.46 LSB and target (34, 10) against
       (55.40, 23.91) from the fit
   * - ``make test-eq_lms_tdmr``
     - The checks of ``eq_lms`` with two readers, the start being a single
       centre tap on reader 0
     - Known failure: the sum of the two readers' taps reaches the fit, but
       the split between the readers does not (centre taps 183 and 20
       against 101.4 and 102.3); the other checks pass

The last two failures come from directions of the cost that are nearly flat:
the joint fit differs from nearby targets only by noise enhancement, and the
split of a TDMR tap between two readers that see the same signal is set only
by their independent noise. LMS moves along these directions far more slowly
than the gate lasts at the steps used.
A floating-point LMS with the same steps ends at the same places, so neither
the update precision nor the error normalization changes either failure. That
comparison was made outside the repository and has no make target. The
starting taps of ``eq_lms_tdmr`` were changed once after a run, because the
first start failed the test's own distance precondition, and the tolerance
was not changed.

Error energy after convergence
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests above check the taps against a fit, which is weak along the flat
directions of the cost. ``make test-eq_lms_energy`` checks what the loop must
deliver instead, the slicer error energy, on the bit-exact C model alone
(``adapt_bounds eq``). One reader sees the five-tap channel of ``eq_lms``
(amplitude 24, noise rms 1 LSB), the target is frozen at [1, 38/64, 13/64]
and the taps start from a single centre tap of 171. The gate adapts for
2\ :sup:`27 − MU_FIR` beats, and the error energy *J* is the mean of
*e*\ (*k*)\ :sup:`2` over the next 4,096 beats, each error formed with the
decisions and the target that the model's slicer used. *J*\ :sub:`min` is the
least-squares minimum over the same 32,768 bits, with real taps, the sent
bits and the same target.

The bound follows from the LMS misadjustment. In units of *e* the tap update
is *w* ← *w* − μ · *e* · *x* per bit with μ = 2\ :sup:`−(33 − MU_FIR)`. The input
power is *P*\ :sub:`x` = 24\ :sup:`2` · 1.465 + 1 + 1/12 = 844.9 LSB\ :sup:`2`,
so the misadjustment is *M* = μ · 16 · *P*\ :sub:`x` / 2. The ten-beat delay of the
update is left out, because μ times the largest input power times the delay
stays below 0.2 even at ``MU_FIR`` = 13. A least-squares fit
over *N* = 32,768 bits with *p* = 16 taps lies *p* / *N* below the expected
minimum. The fixed-point path adds the rounding of *y* (16/12 in units of
*e*\ :sup:`2`) and the floor of the taps (16 · *P*\ :sub:`x` / (12 · 4,096) =
0.275). The check allows each predicted excess twice:

*J* ≤ (1 + 2\ *M* + *p* / *N*) · *J*\ :sub:`min` + 2 · (1.333 + 0.275)

.. list-table::
   :header-rows: 1

   * - ``MU_FIR``
     - *M*
     - Bound
     - Result
   * - 13 (the unit tests)
     - 0.00645
     - 1.0134 · *J*\ :sub:`min` + 3.217
     - Pass, *J* = 13.29 against *J*\ :sub:`min` = 11.50 (bound 14.88),
       no wrong decision in the window
   * - 9 (the round-trip adaptation cases)
     - 0.00040
     - 1.0013 · *J*\ :sub:`min` + 3.217
     - Pass, *J* = 13.40 against *J*\ :sub:`min` = 11.60 (bound 14.83),
       no wrong decision in the window

``make test-eq_lms_joint_energy`` repeats the check with the target adapting
too (``adapt_bounds joint``), from [1, 30/64, 8/64] as in ``eq_lms_joint``,
at the step pairs of the unit tests and of the round-trip adaptation cases.
*J*\ :sub:`min` is then the joint
least-squares minimum over the taps, *g1* and *g2*, with *p* = 18. The target
update is *g* ← *g* + μ\ :sub:`g` · *e* · *a* with
μ\ :sub:`g` = 2\ :sup:`−(25 − MU_TARGET)` on regressors of power 1, which
adds μ\ :sub:`g` to *M*, and the floor of *g1* and *g2* adds 2/12 to the
rounding term, so the bound is

*J* ≤ (1 + 2\ *M* + *p* / *N*) · *J*\ :sub:`min` + 2 · (1.333 + 0.275 + 0.167)

.. list-table::
   :header-rows: 1

   * - ``MU_FIR``, ``MU_TARGET``
     - *M*
     - Bound
     - Result
   * - 13, 12 (the unit tests)
     - 0.00657
     - 1.0137 · *J*\ :sub:`min` + 3.550
     - Pass, *J* = 13.70 against *J*\ :sub:`min` = 10.73 (bound 14.42),
       target (37, 12) against the fit's (54.9, 24.1)
   * - 9, 9 (the round-trip adaptation cases)
     - 0.00042
     - 1.0014 · *J*\ :sub:`min` + 3.550
     - Pass, *J* = 13.81 against *J*\ :sub:`min` = 10.75 (bound 14.32),
       target (34, 9) against the fit's (55.1, 23.7)

The target ends far from the joint fit while the error energy stays within
its bound, which is the flat direction that ``eq_lms_joint`` runs into. These
checks do not replace ``eq_lms_joint`` and ``eq_lms_tdmr``, which stay listed
as known failures, and no TDMR case of the energy check is built.

``make test-front_chain`` and ``make test-front_chain_tdmr`` compare the
equalizer with adaptation disabled against the C model, and
``make test-eq_energy`` checks the energy windows, one-beat windows included.

``make test-eq_one_beat_gate`` drives gates whose start beat carries their
stop marker, one after a closed gate on the same set and one while an
adapting gate on another set is still open. Every output beat whose taps and
target follow from the rules alone is compared with the FIR formula and the
slicer rule, and the captures and write-back rows with the rows that were
sent. It passes with 10,347 checks.

The ``eq_model`` tests compare every output beat, capture, write-back row and
energy report of ten gates with the C model, with adaptation on, random input
gaps and the gate plan of ``eq_adapt_vectors``. The request tests place one
capture request in most gates (early in the gate, one cycle before the close
event, in the cycle of the close event, after the close, or naming the next
gate's record) and take the expected captures from the model's values at the
request's cycle.

.. list-table::
   :header-rows: 1

   * - Target
     - Case
     - Result
   * - ``make test-eq_model``, ``test-eq_model_tdmr``, ``test-eq_model_seed7``
     - One and two readers, two seeds
     - Pass, 114,304, 114,464 and 114,314 checks
   * - ``make test-eq_model_first_beat``
     - The first gate's start marker on the first beat after reset
     - Pass, 114,297 checks
   * - ``make test-eq_model_request``, ``test-eq_model_request_tdmr``
     - Eight requests, six of which take the capture
     - Pass, 114,304 and 114,464 checks
   * - ``make test-eq_model_one_beat``
     - The ``one_beat`` plan of ``eq_adapt_vectors``, whose start beats carry
       their own stop
     - Pass, 12,790 checks
