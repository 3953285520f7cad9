Servo demodulator
=================

``mk_servo`` reads the servo field of a wedge from reader 0's conditioned
samples at the ADC rate, with no timing recovery. It finds the servo address
mark (SAM), decodes the Gray-coded track number and the sector number with a
two-state Viterbi detector, measures four amplitude bursts A, B, C and D with
a single-bin DFT and a CORDIC magnitude, and normalizes the position error
with a reciprocal table.
Each frame is stamped with a free-running word counter at the mark and leaves
on the servo stream as six 32-bit words.

The demodulator runs whenever a servo gate is open and never waits on the
servo stream. Finished frames wait in a two-frame FIFO, and a frame that finds
the FIFO full is dropped whole and counted.

Servo field on the media
------------------------

The servo field is written at a fixed rate of one cell per eight ADC
samples, that is one cell per clock cycle, independent of the zone's data
rate. A cell has one NRZ level, 1 being the positive write current. The
servo assumes that a change from level 0 to level 1 reads back as a positive
pulse at the conditioning output. Because there is no timing loop, the
written cell rate must match eight samples per cell to within about 0.2%
over one wedge, so that every burst window stays inside its burst when each
burst is written two cells longer than its window at both ends.

.. list-table:: Servo field
   :header-rows: 1

   * - Field
     - Cells
     - Written levels
   * - Preamble
     - enough to cover the acquisition window and the start of the mark
       search
     - 1, 0, 1, 0, ... (a transition at every cell boundary)
   * - Servo address mark
     - 16
     - any cell sequence whose transition flags (below) equal
       ``SAM_PATTERN``
   * - Track and sector
     - 48
     - 24 Manchester bits, bit *b* written as two cells *b*, 1 − *b*
   * - Gap and bursts
     - software layout, at least one gap cell
     - DC (level 0) except inside the bursts
   * - Burst A, B, C, D
     - ``BURST_LEN`` + 4 or more
     - 1, 0, 1, 0, ... written on the burst's own radial band

The 24 Manchester bits are, in order of writing, the 16 bits of the Gray
code *G* of the track number *T* from bit 15 down to bit 0, where
*G* = *T* XOR (*T* >> 1), and then the 8-bit sector number from bit 7 down to
bit 0.

The noise in a burst window falls only with the square root of its length,
so the bursts must be long for the position error to stay within a few
hundredths of a track. The wedge that the testbenches use
(``dv/gen/servo.py``) writes four bursts of 132 cells, each starting two
cells after the end of the previous one and the first at cell *m* + 51, and
measures the 128 words that start two cells into each burst, so the last
burst ends 584 cells after the mark.

Burst bands are laid out in track units, track *k* being centred at radial
position *k*. Burst A covers [2 *n*, 2 *n* + 1), burst B covers
[2 *n* − 1, 2 *n*), burst C covers [2 *n* − 0.5, 2 *n* + 0.5) and burst D
covers [2 *n* + 0.5, 2 *n* + 1.5) for every integer *n*. A reader of one
track's width centred at *k* + *p* on an even track *k* reads A with the
weight 0.5 + *p* and B with the weight 0.5 − *p* for \|\ *p*\ \| ≤ 0.5, so
(A − B) / (A + B) = 2 *p*. On an odd track the sign is reversed. Both
signs are left to the servo controller.

Word numbering
--------------

The servo works on words, a word being one cycle's eight conditioned samples
*x*\ :sub:`g`\ [0] to *x*\ :sub:`g`\ [7] (8-bit two's complement, lane 0
first in time). Word *g* = 0 is the gate's first sample, the ADC word of the
cycle in which the servo gate rises, and word *g* = *G*\ :sub:`END` is the
first word after the gate. In ``mk_channel`` the ADC word of pin cycle *n*
reaches the servo input in pin cycle *n* + 11, so word *g* is at the servo
input in pin cycle *t* + 11 + *g*, where *t* is the gate's rising edge.

The conditioning unit runs continuously, so the servo sees reader 0 under the
conditioning fields of the last read gate (after reset, unity gain with the
loops off). Its gain and baseline loops keep running if the last read zone
enabled them. Software that needs burst ratios free of gain drift between
bursts must give the zones used before servo gates a slow or disabled AGC.

The servo takes its own zone rows (rows 28 and 29, :ref:`zone-servo`) from the
broadcast of its gate. They arrive at words 19 and 20 and are put into use at
word 24. Nothing before word 24 is used.

Timing phase
------------

For every word *g* and phase *P* from 0 to 7, the servo forms the filtered
sample

   *f*\ :sub:`P`\ (*g*) = *w*\ [*P* + 3] + 2 *w*\ [*P* + 4] + *w*\ [*P* + 5],

where *w*\ [0..7] is word *g* − 1 and *w*\ [8..15] is word *g*. The result is
11-bit two's complement. The acquisition window is the 32 words
*A*\ :sub:`0` ≤ *g* < *A*\ :sub:`0` + 32, with
*A*\ :sub:`0` = 24 + ``ACQ_DELAY``. Over the window the servo sums
*E*\ :sub:`P` = Σ \|\ *f*\ :sub:`P`\ (*g*)\ \| for each phase, and the cell phase
*P*\ :sup:`*` is the phase with the largest sum, the lowest *P* winning a
tie.

From word *B*\ :sub:`0` = *A*\ :sub:`0` + 36 on, each word yields one
boundary sample *y*\ (*g*) = *f*\ :sub:`P*`\ (*g*), which is taken to sit on
the boundary into cell *g*, and one transition flag
*s*\ (*g*) = 1 if \|\ *y*\ (*g*)\ \| ≥ ``THRESHOLD``, else 0.

Servo address mark
------------------

The mark is tested at every word *g* with
*B*\ :sub:`0` + 15 ≤ *g* ≤ ``SAM_LIMIT`` and *g* < *G*\ :sub:`END`. The
mismatch count at *g* is the number of bits *i* from 0 to 15 for which
``SAM_PATTERN`` bit *i* differs from *s*\ (*g* − 15 + *i*). The mark is found
at the first word with a count of at most ``SAM_TOL``, and that word is
called *m*. No later word is tested in the gate, so a gate yields at most one
frame however long it stays open.

A gate in which no word matches produces no frame and counts one missed mark
in ``SERVO_MISS``. The count is taken when the last word that could have been
tested has passed, or at the gate's end if that comes first.

Track and sector number
-----------------------

Manchester bit *i*, *i* = 0 to 23, has two boundary samples,
*u*\ :sub:`i` = *y*\ (*m* + 1 + 2 *i*) on the boundary into its first cell
and *v*\ :sub:`i` = *y*\ (*m* + 2 + 2 *i*) between its two cells. The
detector treats the conditioned channel as dicode, a boundary sample being
``REFERENCE`` · (*a*\ :sub:`after` − *a*\ :sub:`before`) with cell levels
*a* in {0, 1}. The trellis has two states, the level *s* of the cell before
the bit. Bit *b* from state *s* expects *u* = (*b* − *s*) · ``REFERENCE`` and
*v* = (1 − 2 *b*) · ``REFERENCE``, and leads to state 1 − *b*.

Branch metrics are absolute errors. The path metrics start from the mark's
last boundary sample, with the level before it left free, so that the state
before bit 0 is not a blind guess:

   Γ(0) = min( \| *y*\ (*m*) \|, \| *y*\ (*m*) + ``REFERENCE`` \| ),
   Γ(1) = min( \| *y*\ (*m*) \|, \| *y*\ (*m*) − ``REFERENCE`` \| ).

For bit *i* and each next state *n*, with *b* = 1 − *n*:

* cand(*s*) = Γ(*s*) + \| *u*\ :sub:`i` − (*b* − *s*) · ``REFERENCE`` \| for
  *s* = 0 and 1;
* the survivor comes from *s* = 0 if cand(0) ≤ cand(1), else from *s* = 1;
* Γ'(*n*) = cand(survivor) + \| *v*\ :sub:`i` − (1 − 2 *b*) · ``REFERENCE`` \|,
  and the path of *n* is the survivor's path with *b* appended.

The cell after the field is written at level 0, so the boundary sample
*y*\ (*m* + 49) closes the trellis. Each state *n* adds
\| *y*\ (*m* + 49) + *n* · ``REFERENCE`` \|, then the state with the smaller Γ
wins, state 0 on a tie, and its path gives the 24 decoded bits. Metrics are
exact (17 bits are enough), so no normalization takes place.

The first 16 decoded bits are the Gray code, first bit as bit 15, and the
track number is its binary value,
*T*\ [15] = *G*\ [15] and *T*\ [*k*] = *T*\ [*k* + 1] XOR *G*\ [*k*]. The last
8 bits are the sector number, first bit as bit 7.

Bursts
------

Burst *X* (A, B, C or D) is measured over the ``BURST_LEN`` words
*m* + ``X_OFFSET`` + *j*, *j* = 0 to ``BURST_LEN`` − 1. Windows may overlap
each other and the track field. The burst frequency is one cycle per two
cells (16 samples), so the DFT coefficients of a word repeat with a sign that
alternates from word to word:

   *I*\ :sub:`X` = Σ\ :sub:`j` (−1)\ :sup:`j` Σ\ :sub:`i` *x*\ [*i*] · COS[*i*],
   *Q*\ :sub:`X` = Σ\ :sub:`j` (−1)\ :sup:`j` Σ\ :sub:`i` *x*\ [*i*] · SIN[*i*],

summed over the window's words *x* and lanes *i* = 0 to 7, with

.. list-table:: DFT coefficients
   :header-rows: 1

   * - Lane *i*
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - COS[*i*]
     - 127
     - 117
     - 90
     - 49
     - 0
     - −49
     - −90
     - −117
   * - SIN[*i*]
     - 0
     - 49
     - 90
     - 117
     - 127
     - 117
     - 90
     - 49

These are round(127 · cos(π *i* / 8)) and round(127 · sin(π *i* / 8)). The
sums are exact in 27-bit two's complement.

The magnitude comes from ten CORDIC vectoring steps. Start with
*x*\ :sub:`0` = \|\ *I*\ :sub:`X`\ \| and *y*\ :sub:`0` = \|\ *Q*\ :sub:`X`\ \|, and for
*k* = 0 to 9:

* if *y*\ :sub:`k` ≥ 0, *x*\ :sub:`k+1` = *x*\ :sub:`k` + (*y*\ :sub:`k` >> *k*)
  and *y*\ :sub:`k+1` = *y*\ :sub:`k` − (*x*\ :sub:`k` >> *k*);
* otherwise *x*\ :sub:`k+1` = *x*\ :sub:`k` − (*y*\ :sub:`k` >> *k*) and
  *y*\ :sub:`k+1` = *y*\ :sub:`k` + (*x*\ :sub:`k` >> *k*),

where >> is an arithmetic shift (rounding toward minus infinity) and the
values are exact in 30-bit two's complement. The magnitude is
*M* = *x*\ :sub:`10`, which is 1.6468 times the true magnitude to within
2 · 10\ :sup:`−6` plus a few units from the shifts, whatever the burst's
phase. The burst amplitude is min(65,535, *M* >> ``BURST_SHIFT``). Because
the gain does not depend on the phase, a cell rate error that turns into a
phase step between bursts does not reach the ratio. An even ``BURST_LEN``
cancels a DC offset exactly.

Position error
--------------

The servo reports two normalized differences in Q1.14, PES = (A − B) /
(A + B) and QPES = (C − D) / (C + D), without a divider. For a pair (*p*,
*q*) of amplitudes:

1. *S* = *p* + *q* (17 bits) and *D* = *p* − *q* (17-bit two's complement).
2. If *S* = 0, the result is 0.
3. *L* is the position of the leading one of *S* (0 to 16), and the mantissa
   is *N* = *S* >> (*L* − 8) for *L* ≥ 8, or *S* << (8 − *L*) otherwise, so
   256 ≤ *N* ≤ 511.
4. *R* = REC[*N* − 256], where REC[*k*] = round(2\ :sup:`25` / (513 + 2 *k*)),
   the reciprocal of the middle of the mantissa's interval times
   2\ :sup:`24`, rounding halves up (REC[0] = 65,408, REC[255] = 32,800).
5. The result is (*D* · *R* + 2\ :sup:`L+1`) >> (*L* + 2), an arithmetic
   shift, as 16-bit two's complement.

A result of 16,384 means *p* = *S*, that is a reader entirely over the first
burst. The table's relative error is at most 0.2%, so the result is within
0.002 · \|\ PES\ \| of the exact ratio of the two amplitudes. The table is
generated by ``rtl/servo/mk_servo_rec.py`` into ``mk_servo_rec_pkg.sv``.

Frame and time stamp
--------------------

The frame's last word is *L* = *m* + *E* − 1 with
*E* = max(50, ``A_OFFSET`` + ``BURST_LEN``, ``B_OFFSET`` + ``BURST_LEN``,
``C_OFFSET`` + ``BURST_LEN``, ``D_OFFSET`` + ``BURST_LEN``). If the gate ends
with *G*\ :sub:`END` ≤ *L*, the frame is abandoned and counted as truncated
in ``SERVO_MISS``. Otherwise the frame is offered to the FIFO in the cycle in
which word *L* + 32 is at the servo input.

The time stamp is a 32-bit count of ADC words. Word *n* of the stamp is the
ADC word at the ``mk_channel`` pins *n* cycles after the cycle in which reset
rises, modulo 2\ :sup:`32`. A frame carries the stamp of its word *m*.

.. list-table:: Servo frame
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 15:0
     - Tag of the servo gate
   * - 0
     - 19:16
     - Set of the servo gate
   * - 0
     - 31:20
     - Zero
   * - 1
     - 31:0
     - Time stamp at the mark
   * - 2
     - 15:0
     - Track number *T*
   * - 2
     - 23:16
     - Sector number
   * - 2
     - 31:24
     - Zero
   * - 3
     - 15:0, 31:16
     - Amplitudes A, B
   * - 4
     - 15:0, 31:16
     - Amplitudes C, D
   * - 5
     - 15:0, 31:16
     - PES, QPES (Q1.14), ``o_ss_tlast`` high

Servo stream
------------

The FIFO holds two frames. A frame offered while the FIFO holds two frames is
dropped whole and counted in ``SERVO_DROP``. A frame leaving the FIFO in the
same cycle does not make room for it. The output register holds one word. In
every cycle in which it is empty or its word is accepted (``o_ss_tvalid`` and
``i_ss_tready`` both high), it loads the next word of the frame being sent,
or word 0 of the frame at the head of the FIFO. The head frame leaves the
FIFO in the cycle its word 5 is loaded. A frame offered to an empty FIFO is
therefore valid at the output two cycles later. ``o_ss_tdata`` and
``o_ss_tlast`` hold their values while ``o_ss_tvalid`` is high and
``i_ss_tready`` is low.

Reset clears the FIFO, the output register, the counters and the demodulator.
``o_ss_tvalid`` is low from the first reset cycle up to and including the
cycle in which reset rises. A servo gate that is high in the first cycle
after reset is handled like any other gate.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_x``
     - in
     - 8 x 8
     - Reader 0's conditioned samples, one word per cycle
   * - ``i_start``
     - in
     - 1
     - Accepted servo gate, ``GATE_LAG`` cycles before its word 0 is on
       ``i_x``
   * - ``i_stop``
     - in
     - 1
     - Servo gate fell, ``GATE_LAG`` cycles before word *G*\ :sub:`END`
       is on ``i_x``
   * - ``i_set``, ``i_tag``
     - in
     - 4, 16
     - Set and tag, valid with ``i_start``
   * - ``i_zrow``
     - in
     - ``zrow_t``
     - Zone row broadcast
   * - ``o_ss_*``
     - out
     -
     - Servo stream, equal to the ``mk_channel`` pins
   * - ``o_drop_count``, ``o_miss_count``, ``o_trunc_count``
     - out
     - 16 each
     - Saturating counters for ``SERVO_DROP`` and ``SERVO_MISS``

.. list-table::
   :header-rows: 1

   * - Parameter
     - ``mk_channel``
     - Meaning
   * - ``GATE_LAG``
     - 10
     - Cycles from ``i_start`` to word 0 at ``i_x``
   * - ``STAMP_LAG``
     - 11
     - Cycles from the pins to ``i_x``, so that the stamp counts pin words
   * - ``FRAMES``
     - 2
     - Frames held by the FIFO

Every output comes from a register.

Verification
------------

``mk_servo_tb`` runs the generator's wedges through ``mk_servo`` and checks
every frame against the values the generator wrote: track, sector, stamp,
frame timing, the counters, and PES and QPES within 0.03 of the true offset.
The ``test-servo_model_*`` cases compare every stream word with the servo
model. The table gives the largest position error against the true offset
in each ``mk_servo_tb`` case. The RTL stays within 0.001 of an exact
floating-point DFT of the same samples in every case.

.. list-table::
   :header-rows: 1

   * - Test
     - PES and QPES values
     - Largest error
   * - ``make test-servo_tracks``
     - 16
     - 0.0069
   * - ``make test-servo_offsets``
     - 16
     - 0.0086
   * - ``make test-servo_viterbi``
     - 12
     - 0.0066
   * - ``make test-servo_missed``
     - 6
     - 0.0073
   * - ``make test-servo_full``
     - 10
     - 0.0073
   * - ``make test-servo_drift``
     - 12
     - 0.0115
   * - ``make test-servo_reset``
     - 10
     - 0.0112
   * - ``make test-servo_reset_edge``
     - 12
     - 0.0063
   * - ``make test-servo_mark``
     - 8
     - 0.0085
