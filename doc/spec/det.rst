Soft detector
=============

``mk_det`` is a max-log-MAP detector on a 16-state trellis with 32
data-dependent noise conditions. It takes eight equalized samples per cycle
and returns eight extrinsic LLRs per cycle after a fixed latency of 128
cycles, whatever the valid pattern. Eight sub-detectors work on overlapping
windows of the stream. Each one takes one trellis step per cycle in each of
its four recursion units (forward warm-up, forward, backward warm-up and
backward), so together they carry 8 bits per cycle and never stall.

The line instance runs the first pass with a zero a priori input. Each engine
holds another instance, fed from the slot's samples with the LDPC extrinsics
as a priori input.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1, 1
     - Clock, synchronous reset active low
   * - ``i_valid``
     - in
     - 1
     - The beat on the inputs is valid
   * - ``i_start``
     - in
     - 1
     - The beat holds codeword bit 0 in lane 0
   * - ``i_stop``
     - in
     - 1
     - Last beat of the sector, holding the first eight pad bits
   * - ``i_y``
     - in
     - 8 x 8
     - Equalized samples, Q3.4, lane 0 first in time
   * - ``i_erase``
     - in
     - 8
     - Erasure flag per lane
   * - ``i_apriori``
     - in
     - 8 x 6
     - A priori LLR per lane
   * - ``i_param``
     - in
     - ``det_param_t``
     - Detector parameters, sampled with a valid start beat
   * - ``o_valid``
     - out
     - 1
     - The beat on the outputs is valid
   * - ``o_start``, ``o_stop``
     - out
     - 1, 1
     - Markers of the input beat, delayed
   * - ``o_llr``
     - out
     - 8 x 6
     - Extrinsic LLR per lane, lane 0 first in time

Lane *l* of a packed port sits at the low end, so ``i_y[l]`` holds bits
8\ *l* + 7 to 8\ *l* of the vector. Every output is driven from a register.
``i_start``, ``i_stop``, ``i_erase``, ``i_y``, ``i_apriori`` and ``i_param``
are ignored in a cycle with ``i_valid`` low.

A sector enters as a run of beats from a start beat to a stop beat. Its
codeword is always a whole number of beats long (*MB* · 256 + 32,800 bits is
a multiple of 32), so the stop beat carries only the first eight pad bits and
no lane count is needed. The detector uses the samples of these pad bits to
terminate the trellis. Beats may come back to back, and a start beat may
follow a stop beat in the next cycle. Valid beats between a stop beat and the
next start beat are processed with the last sector's parameters and produce
LLRs that have no use.

Parameters
----------

``i_param`` is sampled at the clock edge that samples a valid start beat, and
the sampled values apply to every bit from that beat up to the next start
beat. The line instance builds it from the zone set and an engine from its
slot's parameter area. ``cond`` is rows 21 down to 12 concatenated, so it
takes the rows unchanged. ``head`` holds the last four bits written before
the codeword (the end of SM2, or of SM1 when SM2 is off), and ``pad`` is
``PAD_PATTERN`` bits 7 to 0. You must clear ``pad_known`` when ``PAD_LEN`` is
below 8, because the stop beat then holds bits that are not pad.

.. list-table:: ``det_param_t`` (``mk_det_pkg``), from the most significant end
   :header-rows: 1

   * - Field
     - Width
     - Content
   * - ``g2``, ``g1``
     - 8, 8
     - Target taps *G2*, *G1*, Q1.6 two's complement (zone row 7)
   * - ``head_known``
     - 1
     - Start the trellis in the state ``head`` (zone row 22 bit 0)
   * - ``pad_known``
     - 1
     - Force the stop beat's bits to ``pad`` (zone row 22 bit 1)
   * - ``head``
     - 4
     - The four transmitted bits just before codeword bit 0, bit 0 the most
       recent
   * - ``pad``
     - 8
     - The first eight pad bits, bit *l* in lane *l* of the stop beat
   * - ``cond``
     - 32 x 40
     - Condition fields, condition *c* at bits 40\ *c* + 39 to 40\ *c*
       (``det_cond_t``, zone rows 12 to 21)

.. list-table:: ``det_cond_t``
   :header-rows: 1

   * - Bits
     - Field
     - Format
   * - 6:0
     - *P1*, predictor tap 1
     - Two's complement, LSB 1/64
   * - 13:7
     - *P2*, predictor tap 2
     - Two's complement, LSB 1/64
   * - 20:14
     - *P3*, predictor tap 3
     - Two's complement, LSB 1/64
   * - 26:21
     - *BIAS*, mean offset of the sample
     - Two's complement, Q3.4 (one LSB of *y*)
   * - 34:27
     - *W*, weight
     - Unsigned
   * - 39:35
     - *O*, metric offset
     - Unsigned, metric LSBs

Trellis
-------

Bit *b* has the symbol *a* = 2\ *b* − 1. The state after bit *k* is
*s*\ :sub:`k` = 8\ *b*\ :sub:`k−3` + 4\ *b*\ :sub:`k−2` + 2\ *b*\ :sub:`k−1` +
*b*\ :sub:`k`. A branch into bit *k* carries five bits, and its condition
index is *c* = 16\ *b*\ :sub:`k−4` + 8\ *b*\ :sub:`k−3` + 4\ *b*\ :sub:`k−2` +
2\ *b*\ :sub:`k−1` + *b*\ :sub:`k`. The branch leaves state *c* >> 1 and
enters state *c* mod 16. Each of the 32 branches of a trellis step is its own
noise condition.

Branch metric
-------------

For bit *k* and condition *c* the unit forms target levels in quarter LSBs of
*y* (1/64 of an ideal bit amplitude) from the branch's own bits:

.. list-table::
   :header-rows: 1

   * - Level
     - Value
   * - *X*\ :sub:`0`
     - 64\ *a*\ :sub:`k` + *G1* · *a*\ :sub:`k−1` + *G2* · *a*\ :sub:`k−2` +
       4 · *BIAS*
   * - *X*\ :sub:`1`
     - 64\ *a*\ :sub:`k−1` + *G1* · *a*\ :sub:`k−2` + *G2* · *a*\ :sub:`k−3`
   * - *X*\ :sub:`2`
     - 64\ *a*\ :sub:`k−2` + *G1* · *a*\ :sub:`k−3` + *G2* · *a*\ :sub:`k−4`
   * - *X*\ :sub:`3`
     - 64\ *a*\ :sub:`k−3` + *G1* · *a*\ :sub:`k−4`

*BIAS*, *P1* to *P3*, *W* and *O* are the fields of condition *c*. The third
predictor tap needs the noise of sample *k* − 3, whose level depends on
*b*\ :sub:`k−5`. That bit is not on a 5-bit branch, so *X*\ :sub:`3` leaves out
its *G2* term. Past samples use the target levels without a bias because their
own conditions reach beyond the branch.

The noise samples are *n*\ :sub:`j` = 4\ *y*\ :sub:`k−j` − *X*\ :sub:`j` for
*j* = 0 to 3, where *y*\ :sub:`k−j` is the sample of the *j*-th valid bit
before bit *k*. A past sample (*j* ≥ 1) counts as zero noise when it is
erased or lies before the sector's codeword bit 0. The branch metric is then:

.. list-table::
   :header-rows: 1

   * - Step
     - Value
     - Width
   * - Prediction
     - *p* = (*P1* · *n*\ :sub:`1` + *P2* · *n*\ :sub:`2` + *P3* · *n*\ :sub:`3` + 32) >> 6
     - 19-bit sum, 13-bit result
   * - Error
     - *e* = clamp(*n*\ :sub:`0` − *p*, −511, 511)
     - 10-bit signed
   * - Square
     - *e*\ :sup:`2` · *W*
     - 26-bit unsigned
   * - Metric
     - Γ = min(((*e*\ :sup:`2` · *W* + 2048) >> 12) + *O*, 1023)
     - 10-bit unsigned

Every *n*\ :sub:`j` fits 11 bits and every product 17 bits, so nothing else
saturates. The shift of *p* is arithmetic. An erased bit has Γ = 0 for every
condition, so its sample adds no information.

Metric units are a quarter of an LLR LSB. If you want one LLR LSB to be half
a nat, program *W* = 16,384 / σ\ :sup:`2`, with σ the rms prediction error of
the condition in quarter LSBs, and *O* = 8 · ln(σ / σ\ :sub:`min`), with
σ\ :sub:`min` the smallest σ of the 32 conditions.

The recursions add the a priori term and the pad penalty per branch:
γ(*c*) = Γ(*c*) + *A*\ (*b*\ :sub:`k`) + *K*\ (*b*\ :sub:`k`), with
*A*\ (1) = 4 · max(*L*\ :sub:`a`, 0) and *A*\ (0) = 4 · max(−\ *L*\ :sub:`a`, 0)
for the a priori LLR *L*\ :sub:`a` of bit *k*, erased or not. *K* is 1024
for the bit value that contradicts a known pad bit and 0 otherwise. A bit is a
known pad bit when it is in a stop beat and ``pad_known`` is set. γ never
exceeds 2,175.

Recursions
----------

The forward metric α and the backward metric β are 16-entry vectors, and a
smaller metric is more likely. A forward step over bit *k* computes, for every
state *s*, α'(*s*) = min over the two branches *c* with *c* mod 16 = *s* of
α(*c* >> 1) + γ(*c*). A backward step over bit *k* computes, for every state
*s*, β(*s*) = min over the two branches *c* with *c* >> 1 = *s* of
γ(*c*) + β'(*c* mod 16).

Two bits restart a recursion:

* at codeword bit 0 (lane 0 of a start beat) the forward step first replaces
  α by the start vector, which is 0 for state ``head`` and 1024 for every
  other state, or 0 for every state when ``head_known`` is clear;
* at the last bit of a sector (lane 7 of a stop beat) the backward step first
  replaces β' by zeros.

The LLR of bit *k* is

Λ\ :sub:`k` = min over *c* with *b*\ :sub:`k` = 1 of (α(*c* >> 1) + Γ(*c*) + β'(*c* mod 16))
− min over *c* with *b*\ :sub:`k` = 0 of the same sum,

with α and β' the vectors the two steps over bit *k* use, after any restart.
It leaves out the bit's own a priori term and pad penalty, so it is
extrinsic. The output is *L*\ :sub:`e` = clamp((Λ\ :sub:`k` + 2) >> 2, −31,
31), and it is 0 for an erased bit and for a known pad bit. Positive values
decide 0, as in the data formats.

The RTL keeps α and β modulo 2\ :sup:`16`. The spread of α or β over the
states never exceeds 4 · 2,175, because every state is reached from every
other in four steps, and the spread of the LLR sums never exceeds
2 · 8,700 + 2,175 = 19,575. Every compared difference is below 2\ :sup:`15`,
so the results equal those of exact integer arithmetic, and a model may use
plain integers.

Windows
-------

The detector counts slots, one per clock edge, from 0 at the second edge
after reset at which ``i_rst_n`` is high. Slot *t* holds positions 8\ *t* to
8\ *t* + 7, lane *l* at position 8\ *t* + *l*. A position in a slot with
``i_valid`` low is a hole, and a step over a hole leaves α or β unchanged.

Segment σ is slots 4σ to 4σ + 3 (positions 32σ to 32σ + 31), and
sub-detector σ mod 8 handles it. Its metrics come from these recursions:

.. list-table::
   :header-rows: 1

   * - Unit
     - Positions, in step order
     - Start value
     - Result
   * - Forward warm-up
     - 32σ − 32 up to 32σ − 1
     - α = 0
     - α before position 32σ
   * - Forward
     - 32σ up to 32σ + 31
     - warm-up result
     - α for each bit
   * - Backward warm-up
     - 32σ + 63 down to 32σ + 32
     - β = 0
     - β after position 32σ + 31
   * - Backward
     - 32σ + 31 down to 32σ
     - warm-up result
     - β' and the LLR for each bit

The restarts apply in every unit, warm-up units included. Positions before
slot 0 are holes, and slots with ``i_valid`` low shorten the warm-up windows
that contain them. The restarts replace whatever a warm-up carried across a
sector boundary, so the LLRs of a sector that ends with a stop beat do not
depend on the bits of its neighbours.

The noise history of the branch metric runs over valid bits only, skipping
holes. It is cleared at every start beat and at no other time, so valid beats
between a stop beat and the next start beat continue it.

Timing
------

The output registers take the LLRs of a valid beat sampled at clock edge *t*
at edge *t* + 128, with ``o_valid``, ``o_start`` and ``o_stop`` copied from
the input.
In every other cycle ``o_valid``, ``o_start``, ``o_stop`` and ``o_llr`` are
zero. Valid gaps change neither the latency nor the output order.

While ``i_rst_n`` is low, and in the cycle it rises, the outputs are zero and
the inputs are ignored, so the first edge that can sample a beat is the second
edge with ``i_rst_n`` high. Reset drops every beat in flight, so no beat sampled
before a reset leaves after it. Slot counting restarts at 0. The first valid
beat after reset must be a start beat, because the parameters and the noise
history are not reset.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``mk_det_bmu``
     - Input stage, noise history, target levels and the per-stage copies of
       the condition fields
   * - ``mk_det_bm_lane``
     - Branch metrics of one lane, 32 conditions, stages 3 to 9
   * - ``mk_det_sched``
     - Slot counter and the read and write schedule of the stores, with a
       register per store for its enables and addresses
   * - ``mk_det_sub``
     - One sub-detector: four feeds, four recursion units, the forward metric
       store, the LLR tree and the segment's LLRs
   * - ``mk_det_feed``
     - Holds one store word for eight steps and adds the a priori term and pad
       penalty
   * - ``mk_det_fwd``, ``mk_det_bwd``
     - One add-compare-select step per cycle over 16 states
   * - ``mk_det_llr``
     - Path sums, two 16-way minimum trees and the output rounding

The branch metrics of a slot (32 metrics of 10 bits per lane with the lane's
flags, 2,654 bits) are written once into the store of the segment's
sub-detector. Each of the eight stores is a ``mk_ram_1r1w`` of 16 words, and
its read port serves four units in fixed phases: the forward and backward
units of its own sub-detector, the forward warm-up of the next one and the
backward warm-up of the previous one. Each unit reads one word every eight
cycles. The forward unit writes the α it uses for every bit into a 32-word
store of 256 bits, and the backward unit reads it back in reverse order. The
store's address order flips every eight segments, so the forward unit of the
next segment writes exactly the word that the backward unit reads in the same
cycle, and the read returns the old word.

The schedule decodes each store's enables and addresses from the next value
of the slot counter and registers them beside the store, one copy per store,
and every sub-detector keeps its own copy of the counter. The registers take
at each edge exactly the values that the counter decodes to in the following
cycle, so no instant in the table below moves. Each store's port registers sit in
an always block of their own with a keep attribute, because every store is
read in the same phases and synthesis would otherwise merge copies that
decode to the same value into one register that drives several stores. A
write address copy also loads only at an edge where its own store is
written and holds its value otherwise.

.. list-table:: Schedule of segment σ, in edges after the edge that samples slot 4σ
   :header-rows: 1

   * - Event
     - Edges
   * - Branch metrics of slots 4σ to 4σ + 3 written
     - 9 to 12
   * - Forward warm-up steps (segment σ − 1)
     - 27 to 58
   * - Forward steps
     - 59 to 90
   * - Backward warm-up steps (segment σ + 1)
     - 60 to 91
   * - Backward steps and LLR tree inputs
     - 92 to 123
   * - Last LLR of the segment collected
     - 127
   * - Slots 4σ to 4σ + 3 on the outputs
     - 128 to 131

The add-compare-select loop is one 16-bit add, one 16-bit compare and two
multiplexers. Every multiplier in the branch metric path has registers on both
sides, and the rounding constants are folded into the sums ahead of the
shifts.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Target
     - Check
     - Result
   * - ``make test-det_model``
     - Every output LLR, marker and the latency of every beat against the
       model's vectors, with a reset under traffic and an ignored beat in the
       edge where reset ends before each case
     - 9 cases, 1,608 beats, all equal, latency 128 on every beat
   * - ``make test-det_ideal``
     - Bit decisions on noiseless sectors with integer target levels, valid
       gaps, erasures and agreeing a priori LLRs, with zero LLRs on erased
       and known pad bits
     - 12 sectors, 1,313 beats, all decisions correct
   * - ``make formal`` (``det_sched.sby``)
     - Proof for every slot phase that each store serves at most one reader
       per cycle and that no read meets the write of its own word
     - Proved (unbounded, abc pdr)
   * - ``make lint``
     - Verilator ``-Wall`` and slang on ``mk_det``
     - Clean

In simulation the RTL also checks, once every unit has run a full window
after reset, that the spread of every forward and backward metric vector
stays within 8,700. The datapath modules carry the following checks.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_alpha_survivor`` (``mk_det_fwd``)
     - Every new forward metric of state *s* is no larger than either path
       arriving from states *s*/2 and *s*/2 + 8 on branches *s* and *s* + 16
   * - ``a_beta_survivor`` (``mk_det_bwd``)
     - Every new backward metric of state *s* is no larger than either path
       leaving for states 2\ *s* and 2\ *s* + 1 (modulo 16) on branches
       2\ *s* and 2\ *s* + 1
   * - ``a_tree_minimum`` (``mk_det_llr``)
     - From 128 edges after reset, each bit value's minimum equals one of its
       16 path sums of two edges earlier and is no larger than any of them
   * - ``a_load_spacing``, ``a_lane_after_load`` (``mk_det_feed``)
     - From the first load at least four edges after reset, a store word is
       taken exactly every eight edges, and the edge after a load uses lane 0
   * - ``a_llr_order`` (``mk_det_sub``)
     - Eight edges after reset, the LLR tree fills the segment from its last
       bit down, one position per edge

The stores of the detector and of its adaptation are neither written nor read
while ``i_rst_n`` is low.

Test vectors
------------

The model tool ``det_vectors`` takes one argument, an output folder, and
writes a list of cases to ``cases.txt`` in it, one case name per line. For
each case it writes three text files. Lines that begin with ``#`` are
comments, and the first line of each file names the tool that wrote it. Every
other line holds hex fields separated by one space, with exactly the digits
given below.

.. list-table:: ``<case>.par``, one line per start beat in order
   :header-rows: 1

   * - Field
     - Digits
     - Content
   * - param
     - 328
     - ``det_param_t``, 1,310 bits, most significant digit first

.. list-table:: ``<case>.in``, one line per slot from slot 0
   :header-rows: 1

   * - Field
     - Digits
     - Content
   * - valid
     - 1
     - ``i_valid``
   * - start
     - 1
     - ``i_start``
   * - stop
     - 1
     - ``i_stop``
   * - erase
     - 2
     - ``i_erase``, bit *l* for lane *l*
   * - y
     - 16
     - ``i_y``, lane *l* at bits 8\ *l* + 7 to 8\ *l*
   * - apriori
     - 12
     - ``i_apriori``, lane *l* at bits 6\ *l* + 5 to 6\ *l*

.. list-table:: ``<case>.out``, one line per valid output beat in order
   :header-rows: 1

   * - Field
     - Digits
     - Content
   * - start
     - 1
     - ``o_start``
   * - stop
     - 1
     - ``o_stop``
   * - llr
     - 12
     - ``o_llr``, lane *l* at bits 6\ *l* + 5 to 6\ *l*

The testbench resets the detector before each case, drives line *t* of the
``.in`` file as slot *t*, applies the next ``.par`` line with each start
beat, and compares every valid output beat with the next ``.out`` line. Slots
with valid low carry random fields, which the detector must ignore. The cases
cover full-rate input, random valid gaps, random a priori LLRs and erasures,
back-to-back sectors with different parameters, ``head_known`` and
``pad_known`` both set and clear, on the ideal target with noise and on
equalized channel samples.

Not built
---------

The detector takes its parameters as they are given. ``mk_det_adapt`` adapts
the predictors, biases, weights and offsets from the line decisions (see the
detector adaptation specification).

Valid gaps inside a sector shorten the warm-up windows that contain them, by
eight bits per empty slot. At the fastest zone the line input has about one
empty slot in 60, so about one warm-up window in 15 runs over 24 bits instead
of 32. The resulting loss has not been measured.
