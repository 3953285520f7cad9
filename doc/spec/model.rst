Reference model
===============

Write path model
----------------

The write path model is a C library that turns write gates and write-stream
transfers into the exact ``o_wr_*`` pin values of every cycle, the
``o_ws_tready`` value of every cycle and the write status of every gate. It
is written from the interface description and the write path
specification, and it shares no code with the RTL. The top-level write tests
call it through DPI-C and compare the pins cycle by cycle.

You build the library and its tools with ``make model``. The sources are
``dv/model/src/wr_*.c`` with the header ``dv/model/include/mk_model_w.h``.

.. list-table::
   :header-rows: 1

   * - Function
     - Purpose
   * - ``mkw_code_read``
     - Reads a code from its decoder list, encoder list and shape file
   * - ``mkw_code_check``
     - Runs loader checks 1 to 9 in order and returns the first failing
       number, or 0. It also finds the parity shift *x* and the middle
       layer *m*
   * - ``mkw_crc32``, ``mkw_scramble``, ``mkw_payload``
     - Sector CRC, scrambler and the 32,800 payload bits of 4,096 bytes
   * - ``mkw_encode``
     - Systematic encoder that walks the encoder list column by column
   * - ``mkw_sector_bits``
     - Transmitted codeword of one sector, shortened bits removed
   * - ``mkw_zone_from_rows``
     - Write path fields of a zone set from its 32 rows
   * - ``mkw_run``
     - Evaluates every gate of a recorded run
   * - ``mkw_pins_at``, ``mkw_tready_at``
     - Expected pins and ``o_ws_tready`` in one cycle after ``mkw_run``

A run is a list of write gates and a list of transfers. A gate gives its
rising-edge cycle *t*, its falling cycle *f* (if it fell), its tag, whether
``mk_gates`` accepts it, the zone fields broadcast at its edge and the code
that was valid. A transfer gives the cycle in which ``i_ws_tvalid`` and
``o_ws_tready`` were both high, with the data, ``i_ws_tuser`` and
``i_ws_tlast``. The model cuts the transfers into packets at each
``i_ws_tlast`` and gives the packets to the gates in order. Then it applies
the rules of the write path specification to each gate.

* A word is data if its beat was transferred before its due cycle
  *D*\ :sub:`k`. It is zero without ``UNDERRUN`` if it lies past a short
  packet whose last beat came before *D*\ :sub:`k`, and zero with
  ``UNDERRUN`` otherwise.
* The CRC is inverted when any word was replaced by zeros, then the payload
  is scrambled and encoded.
* The sector is laid out as preamble, SM1, gap, SM2, codeword and pad, the
  pad continuing to the end of the last cycle, and bit *b* is placed in
  sector cycle ⌊\ *b* · *R* / 2\ :sup:`25`\ ⌋ with *T*\ :sub:`0` = *t* + 94.
* Precompensation codes come from the pattern index of the current bit and
  the three before it, with zeros before sector bit 0.
* The status is pushed in cycle max(*a*, *e*) + 2.
* ``o_ws_tready`` is high when a gate is queued, its packet is not complete,
  and the head is not a sector being written or the intake FIFO holds fewer
  than 16 words.

The model also reports a stream rule violation if a packet's first beat is
transferred before its gate is queued (*t* + 2) or before the previous
gate's status is pushed.

Where the write path specification leaves a case open, the model takes the
following reading, and the tests avoid the case unless stated.

.. list-table::
   :header-rows: 1

   * - Case
     - Reading in the model
   * - Gate falls in cycle *f* with *f* < *T*\ :sub:`0`
     - Nothing is written. Otherwise cycles *T*\ :sub:`0` to *f* + 1 are
       written
   * - A word due after an early end (*D*\ :sub:`k` > *f* + 1)
     - Not judged, so it never sets ``UNDERRUN``
   * - TREADY after the end of a sector
     - The FIFO limit no longer applies, so only the packet end stops it
   * - TREADY during a sector that ends early
     - A beat taken on time before the end stays in the FIFO even if its
       word is due after the end, so it counts against the limit

``wpath_vectors`` writes the payload and the expected pins of one sector
from a code, the zone fields on its command line and a payload seed, with
every word on time. Its output files start with a comment line, and the
pin file has one line per written cycle (cycle after the gate edge, count,
bits, precompensation codes).

Parity check
~~~~~~~~~~~~

``parity_check`` reads a decoder list and a codeword, and reports every
check of *H* · *c* that fails. It has its own list reader and shares no code
with the encoder. The codeword file holds one 64-bit hex word per line, bit
0 first, and a line that begins with ``//`` is skipped. With ``-t`` the file
holds the transmitted bits and the tool puts the shortened zeros back. The
tool exits with 1 when a check fails and 2 when it cannot read its input.

Target codes
~~~~~~~~~~~~

``dv/gen/make_codes.py`` writes the two target codes into
``dv/tests/cases/codes/``. Run it with ``make codes``, which also prints the
figures in the table below. Each code has a decoder list (``_dec.hex``), an
encoder list (``_enc.hex``) and a shape file (``.txt``) of ``KEY value``
lines. The generator uses its own seeded
generator (splitmix64) and named seeds, so its output does not depend on the
Python version.

The information column weights are 3 to 5. The layers of a column are never
adjacent, counting the last layer and the first as adjacent, so consecutive
layers share only the one parity column that the dual-diagonal structure
requires. Shifts are chosen column by column, heaviest columns first, by a
search of the lifted graph that rejects any shift closing a cycle of length
4 or 6. Within a layer the decoder list puts first the columns that the next
layer uses and last those that the previous layer used.

The base graph with every shift taken as zero cannot avoid 4-cycles at these
sizes. The 23 x 152 code has 253 layer pairs, but its 129 information
columns of weight 3 or more cover at least 387 pairs, so some pair repeats.
The 17 x 152 code has 136 layer pairs against at least 405.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``code_23x152``
     - ``code_17x152``
   * - *MB*, *K*
     - 23, 129
     - 17, 135
   * - Parity shift *x*, middle layer *m*
     - 53, 11
     - 205, 8
   * - Blocks (decoder list entries)
     - 563
     - 555
   * - Encoder list entries
     - 516
     - 520
   * - Information columns of weight 3, 4, 5
     - 30, 69, 30
     - 45, 65, 25
   * - Blocks per layer
     - 24 to 25
     - 32 to 34
   * - Girth of the lifted graph
     - 8
     - 8
   * - Girth of the base graph
     - 4
     - 4
   * - Transmitted codeword bits
     - 38,688
     - 37,152

Top-level write tests
~~~~~~~~~~~~~~~~~~~~~

The tests drive ``mk_channel`` through the top-level harness and link the
model through DPI-C (``dv/tb/top/write_model_dpi.cpp``). At every falling
clock edge after reset the testbench records the writer pins,
``o_ws_tready``, every transfer and every write gate edge. After each sector
the model is run on everything recorded so far, and every cycle is compared:
``o_wr_enable``, ``o_wr_count``, ``o_wr_bits``, ``o_wr_precomp`` and
``o_ws_tready``. The test stops with ``$fatal`` at the first mismatch and
prints the cycle, the expected and seen values, and the last twelve cycles
of TREADY. It then pops the write status from ``WSTAT`` and compares it, and
for every sector written to the end it writes the codeword taken from
``o_wr_bits`` to a file and runs ``parity_check`` on it. Payloads and
random choices come from named seeds in each test.

Gates are ignored in the cycle in which reset rises, so the testbench
records a gate held through reset as rising in the cycle after that. The
first cycle with reset low still shows the outputs of the cycle before,
because reset is synchronous, so the reset check starts one cycle later.

.. list-table::
   :header-rows: 1

   * - Target
     - Contents
   * - ``make test-model_w``
     - CRC check value, scrambler recurrence and period, zero seed, loader
       checks of both codes, an encoder entry with each of bits 7:5 set
       failing check 5, one encoded sector per code through
       ``parity_check``, one flipped bit that ``parity_check`` must catch,
       and the committed codes compared with a fresh run of the generator
   * - ``make test-write_basic``
     - Both codes at the fastest, slowest and a middle rate, SM2 longer than
       32 bits, no pad, random and periodic TVALID gaps, a full FIFO, words
       kept 120 cycles ahead, every word sent one cycle before it is due,
       one payload under two tags, six sets with drawn fields (ratios
       below and above the clamp, a 4,095-bit preamble, a zero seed), a set
       rewritten while its gate runs, and a set switch between back-to-back
       gates
   * - ``make test-write_errors``
     - A write gate refused without a code and during a code load, a write
       gate inside a read gate and inside a servo gate, write and read gates
       rising together, a gate ignored by the 64-cycle rule with a long
       packet and a wrong tag, early falls in the preamble, the data and the parity, falls at
       *T*\ :sub:`last` − 1 and − 2, late words at the start, in the middle,
       in a burst and at the end, a stream 100 cycles late, TLAST at beats
       0, 99 (with a late last beat) and 299 and past 511, a tag mismatch,
       a packet that ends after the next gate rises, gates 63 and 64 cycles
       after a short accepted gate, code loads refused during a write and
       while an ignored gate's packet drains, a reset in mid-sector with the
       gate held high, and a reset while idle with an APB read in the first
       cycle after it
   * - ``make test-write_random``
     - Sixteen sectors with drawn rate, pacing, late words, packet length,
       tag and gate fall, a code change halfway, then sixteen gates driven
       in their own thread so that packets queue behind earlier gates

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Cycles simulated
   * - ``make test-model_w``
     - pass
     - none
   * - ``make test-write_basic``
     - pass
     - 167,296
   * - ``make test-write_errors``
     - pass
     - 196,993
   * - ``make test-write_random``
     - pass
     - 190,739

The write status push cycle is defined at the ``mk_wpath`` port. The tests
see it through ``o_irq`` with only ``WSTAT_READY`` enabled. A push in cycle
*P* into an empty FIFO sets ``WSTAT_READY`` in cycle *P* + 1, and ``o_irq``
follows one cycle later, so the tests expect ``o_irq`` to rise in cycle
*P* + 2. When an earlier entry is still in the FIFO, ``o_irq`` is already
high and the push cycle is not checked. The queued phase of
``write_random`` reads the status entries late, so it checks their order
and contents only. The Verilator build of each test
takes about 45 s of one core and the run a few seconds. You can explore
other seeds with ``+random_seed=<hex>`` and ``+random_sectors=<n>`` on the
``write_random`` simulator. Runs with seeds 1 to 8 and 24 sectors in each
phase passed, but they are not part of ``make test``.

Front-end model
---------------

The front-end model is a C library for the bit-exact paths of ``mk_cond``,
``mk_eq`` and ``mk_frame``, written from their specifications, the data
formats and the interface description. It shares no code with the RTL. The
sources are ``dv/model/src/front_*.c`` with the header
``dv/model/include/mk_model_front.h``, and ``make model`` builds them into
the model library together with the tool ``front_vectors``.

Each unit is a state record with a reset function, a row function that
takes the zone rows of the broadcast into the next copy, and a step
function. The next copy becomes current at the start marker, as the units
do.

.. list-table::
   :header-rows: 1

   * - Function
     - Step
   * - ``front_cond_word``
     - One ADC word of eight samples in, eight conditioned samples out. The
       baseline step is applied two words late and the gain step three words
       late, and both restart at a start marker. It also runs the asperity
       and drop-out detectors with their loop holds, and gives the erasure
       flag of the word three words back, because a flag looks three words
       ahead
   * - ``front_eq_beat``
     - One valid input beat in. It returns the output beat of the previous
       input beat (samples, tentative bits, input samples, erasure flags and
       marker) and any energy report that closes with it
   * - ``front_eq_request``
     - A capture request for a record. The caller applies a request of cycle
       *t* before the first input beat presented in cycle *t* − 1 or later,
       whose FIR event is the first in cycle *t* or later, and gets the values
       in use if the open gate has that record and its capture was not taken
   * - ``front_frame_beat``
     - One equalizer beat in. It returns the codeword beat whose last bit lies
       in this beat, if any, and the events of this beat. At a truncation it
       returns the closing beats instead, each with its delay after the event
       and with zero lanes

The equalizer model keeps a known flag for every output sample and decision.
The taps of the current copy are undefined after reset, so every sample
before the first start marker is unknown. The samples before the first input
beat after reset are zero, so a gate whose start marker rides on that beat
has a known output beat 0. A decision is known when every
history that the unknown decisions allow gives the same bit, and an energy
report is known when every error in its window is. A testbench compares only
known values.

The model applies the latencies of the specifications, so the tool can give
each expected output its cycle. An equalizer beat leaves 6 cycles after the
input beat that completes it, a codeword beat and every event 5 cycles after
the framing input beat that completes or causes them, and a conditioned word
7 cycles after its ADC word. The closing beats of a truncated sector leave
one and two cycles after the truncation event. An input in cycle *c* is
sampled at the edge that ends cycle *c*, so a single register has a latency
of one.

Where the specifications leave a case open, the model takes the following
reading.

.. list-table::
   :header-rows: 1

   * - Case
     - Reading in the model
   * - Preamble run at positions 0 and 1 of a gate
     - The bit two positions before comes from the previous beat. A second
       copy of framing runs with the other reading (the run starts at
       position 2), and ``front_vectors`` fails if the two disagree
   * - Tentative span after a replacement
     - The span of the first match holds, and a replacing match must lie in
       its mark's window
   * - A replacement found in beat *j*
     - The old candidate's codeword beat whose last bit is in beat *j* is not
       emitted
   * - A loop disabled at a gate's start
     - It restarts at 0 or at 64 · ``AGC_GAIN0`` and then holds
   * - Marker fields on a beat without start or stop
     - Not defined, so not compared
   * - Record of an energy report
     - The record of the gate's start marker
   * - Truncation after a replacement and before the new candidate's first
       codeword beat
     - Beats of the old candidate count as sent, so a stop beat alone closes
       the sector
   * - A detector switched off at a gate start while its trailing count or
       lead runs
     - Its state keeps running with no hits, so the words still covered are
       flagged and the baseline stays held, also with both detectors off
   * - Reset in mid-traffic
     - Every output still in the pipeline is dropped, a gate open at the
       reset ends with no event and no energy report, and the taps and the
       conditioning fields are undefined until the next gate. The testbench
       drives zero ADC words until then and compares nothing while reset is
       low

Front-end tests
~~~~~~~~~~~~~~~

``front_vectors cond`` also writes ``cond_flags.txt``, the output cycle and
erasure flag of every word (−1 where the model does not know it). Its gates
keep both detectors off.

``front_vectors cond_erase <folder>`` writes the same three files for ten
gates with both loops running and the detectors on. Each word is written from four
positive and four negative bits, so it sums to near zero, and asperities (a step added to
every sample) and drop-outs (the written signal scaled down, the noise left)
are placed by word. They are 1 to 40 words long and lie at the start and the
end of gates, across a gate start and across a stop marker, some shorter than
the count. The gates cover ``TA_COUNT``, ``DROP_COUNT`` and ``ERASE_PRE`` over
0 to 3, a cut lead, ``ERASE_POST`` of 0 and 255, each detector alone, and a
gate with both detectors off that starts while a trailing count runs, and a
reset while a trailing count of 255 runs, followed by a gate. One
asperity across a gate start is partly below the threshold, so the baseline
loop follows part of it and is then held for the rest of the gate by the hits
that its own offset causes. The tool reports whether each event is flagged at
its last word and fails when an event does not show the case it was placed
for. With the gain hold or the baseline hold removed from a copy of the model,
4,041 or 2,701 of the 6,283 conditioned words change.

``front_vectors chain <folder> <codes> [readers]`` and
``front_vectors cond <folder>`` write the stimulus of one run, one line per
cycle, and the expected outputs into the folder. Every sector follows the
sector format after four lead bits (0, 1, 0, 1) that stand for the gate
opening ahead of the preamble. Its codeword comes from a random payload
through the write path model's ``mkw_sector_bits`` with a target code from
``dv/tests/cases/codes``, and the sector passes through an ideal
partial-response channel [1, *g1*, *g2*] with white noise. The tool checks
that every gate shows the case it was built for (the mark found, its
position, the replacement count, a rival or tied match in the same beat,
the outcome and the energy saturation) and fails otherwise, so a case cannot silently turn into another.

The chain testbench ``mk_front_chain_tb`` drives ``mk_eq`` and feeds its
output beats to ``mk_frame``. It gives the zone rows on the ``zrow_t`` bus as
the registers do, row *k* in cycle *t* + 2 + *k* after a gate edge *t*, and
the gate's first beat reaches ``mk_eq`` in cycle *t* + 40. It compares every
equalizer beat in its cycle, every energy report in order, every codeword
beat in its cycle and every event in its cycle. It compares only the first
and last flags of a closing beat, because its lanes carry no meaning, and
the fourth column of ``chain_frame.txt`` marks the beats whose lanes are
compared. ``mk_front_cond_tb`` does the
same for ``mk_cond`` alone on ADC words. Both stand in for top-level
front-end tests until the read path runs at the top level. The chain
testbench takes the reader count as its ``READERS`` parameter. Timing
recovery sits between the two and is not modelled.

.. list-table::
   :header-rows: 1

   * - Target
     - Gates
   * - ``make test-front_chain``
     - A short gate that ends before the window opens, a clean sector, a
       back-to-back gate on another zone set (other taps, target and marks,
       a gap but no SM2) with valid gaps, a false SM1 with one error before the window
       and one inside the window that the true mark replaces, no sync mark, SM2
       only with SM1 eight errors off, marks longer than 32 bits with MB = 23,
       a gate that falls inside the codeword (closed by a stop beat) followed
       by a back-to-back clean sector, SM1 with errors at the tolerance, gates
       that end in the beat of the last pad bit (closed by a stop beat) and one
       beat later, a true mark at the last position
       of a false mark's tentative span and one position beyond it, an SM1
       match preferred to a better SM2 match in the same beat, two SM1
       matches with no error in one beat (the lower lane wins), a reset in the
       middle of a codeword followed by a clean sector, a preamble with one
       bit flipped in every 16 on a set with no qualification tolerance (no
       sync) and on sets whose 48-bit window accepts 6 breaks (sync found) and
       5 breaks (no sync), a set with the widest window and tolerance, three
       sets with 48, 49 and 50-bit windows whose 4-bit SM1 repeats in the
       preamble, so the mark is found in the beat in which the preamble
       qualifies, overdriven samples that saturate the equalizer output and the energy
       report, and a false SM1 that ends in lane 0 of the beat in which the
       window opens, too early to be taken, with the true mark beyond its
       tentative span
   * - ``make test-front_chain_tdmr``
     - The same gates with two readers, each with its own noise and taps
   * - ``make test-front_cond_erase``
     - The ten gates of ``front_vectors cond_erase``, compared word by word
       and flag by flag
   * - ``make test-front_cond``
     - Two tracking gates on different sets, one with both loops held, one
       where every clamp and saturation occurs at once, the gain clamped low,
       the asymmetry sum saturated in each direction, the baseline clamped with
       the gain held, the gain clamped high with the baseline held, a reset
       in the middle of a gate followed by a tracking gate, and the baseline
       clamped at its low limit with the gain held

With the window made one bit longer or shorter in a copy of the model, the
mark of one of the last three sets moves by a beat and both chain tests fail
against the RTL.

No gate of ``make test-front_chain`` ends between a match and the first
codeword beat, so the start beat that leads a closing stop beat is not
compared there.

The chain testbench accepts ``+eq_skew=N`` and ``+frame_skew=N`` to shift
the expected cycles when you diagnose a latency difference. A run with either
set always ends in a failure.

Timing recovery model
---------------------

The timing recovery model is a C library that follows ``mk_itr`` cycle by
cycle, bit for bit. It is written from the timing recovery specification, its
zone row and the interface description, and it shares no code with the RTL.
The sources are ``dv/model/src/itrx_*.c`` with the header
``dv/model/include/mk_model_itrx.h``, and ``make model`` builds them into the
model library together with the tool ``itrx_vectors``.

You call ``itrx_step`` once per clock cycle with that cycle's inputs (reset,
both readers' words and erasure flags, the gate marker and the row bus). It
updates the state as the clock edge at the end of the cycle would and leaves
the output register in the record, so the outputs of the call for cycle *n*
are the ones the testbench sees after that edge. The word of cycle *n* is the
NCO's window *n* + 35, and every other instant follows the specification's
timing table: the interpolator's entries reach the elastic buffer four cycles
after their window, the Mueller-Muller error six cycles after, and the phase
and frequency updates seven cycles after.

.. list-table::
   :header-rows: 1

   * - Function
     - Purpose
   * - ``itrx_init``
     - Clears the record for one or two readers. Nothing is known until the
       first reset cycle
   * - ``itrx_step``
     - One clock cycle
   * - ``itrx_tables_init``
     - Interpolator coefficients, reference sine, Hann window and arctangent
       table from their defining formulas
   * - ``itrx_cordic``
     - Estimator angle of one of the six windows, 16 iterations on 26-bit
       values
   * - ``itrx_row_decode``
     - Fields of zone row 0

The tables are computed from their formulas, not read from the RTL package.
They were compared once with ``mk_itr_coef_pkg.sv`` when the model was
written and agree in all 336 entries. That comparison is not part of a test.

The model keeps a known flag for every baud sample and erasure flag. The
delay line is a RAM that reset does not clear, and the words leaving it in the
33 cycles after a reset are stale. A sample is therefore known only when all
six of its taps (two for the erasure flag) come from words presented in the
last cycle of the latest reset or later. The testbench compares only known
values.

The model follows the timing recovery specification's gate start, the cycle
in which each stage reads each zone field, the saturation of *F* and *φ* and
the one-cycle reset. A row 0 in the same cycle as a start marker is kept for
the next gate.

The estimator sums reader 0's samples into the six windows of 16 nominal
bits, leaves out every sample whose registered erasure flag is set, counts
them per window, and fits the frequency and the phase at bit 48 through the
windows with at most four erased samples, as the timing recovery
specification's "Acquisition estimator" and "Combined correction" give them.
The fit's reciprocal ``FIT_RECIP`` is computed from its formula for the mask
of the windows used, not read from the RTL package. The tracking loop takes
erased samples as before. ``itrx_vectors`` prints each gate's mask, and
``--erase-head WORDS`` flags every sample of reader 0 in the first words of
each gate.

The combined correction is applied only while its gate is open at the NCO.
With *L* the cycle in which the frequency is issued and *s* the cycle in which
the NCO lays the window of the stop word, the model loads the frequency into
*F* at the end of *L* only when *L* < *s*, and it adds the step into ``mu``
in *L* + 6 only when *L* + 6 < *s*. A gate that stops earlier drops the
frequency, the step or both, and it never reaches tracking because its
tracked windows would start at *L* + 7.

The model registers the end of the acquisition span *A* in the cycle in which
it adds the step into ``mu``, from that window's bit count and the row's
``ACQ_LEN``, and flags every later window of the gate that is laid before *s*
with a bit count below *A*. The flag is kept with the window's error, so the
phase correction and the integrator update formed from that error both take
the acquisition pair of the row in use in their own cycle. *A* and the flags
in flight are cleared by reset only. With ``ACQ_LEN`` = 0 the model gives
the same instants as before these fields. Rerun on the 448 gates of each of
``make itrx-acq-sr`` and ``make itrx-acq-tdmr`` as generated before the
fields existed, it gave every gate's rms unchanged. ``itrx_vectors`` prints each gate's ``ACQ_LEN``, its
number of acquisition windows and whether the span ended inside the gate or
was still open at the stop, and it counts the three kinds at the end.

In a two-reader model whose row in cycle *c* + 4 has ``BOTH_READERS`` = 1 and
``WEIGHT0`` or ``WEIGHT1`` nonzero, the baud sample of window *c* enters
reader 0's short path as the weighted stream
(*w*\ :sub:`0` *x*\ :sub:`0` + *w*\ :sub:`1` *x*\ :sub:`1` + 2) >> 2 of
the timing recovery specification's "Tracking", each weight limited to 4.
Reader 1's terms join *E* only when the row in cycle *c* + 5 has
``BOTH_READERS`` = 1 and both weights at 0. With both weights at 0 in every
row the model gives the same vectors as before the weights, byte for byte, on
the inputs of ``make test-itr_model``. ``itrx_vectors`` counts the baud
samples that entered the short path as the weighted stream.

*F* saturates to 24 bits on the integrator update and *φ* to 27 bits. The
limit of *φ* cannot be seen at the ports, because the clamp of ``mu`` gives
the same result without it. A run at ``KP`` 0 to 5 (``lownoise``, seed 6130,
*φ* saturated in 344 cycles) gives the same vectors with and without the
limit in the model, and they match the RTL. The step and *z* are not
limited, and the estimator accumulators wrap at 24 bits.

Where the specification leaves a case open, the model takes the following
reading.

.. list-table::
   :header-rows: 1

   * - Case
     - Reading in the model
   * - First tracked window
     - The window laid in cycle *L* + 7, the first after the one that takes
       the step
   * - Stop flag
     - On the first instant laid in the window of the stop word or later
   * - Marker fields
     - ``set``, ``tag`` and ``record`` are compared on the start beat only,
       and each lane only with its flag. Nothing is compared on a cycle
       without ``o_valid``
   * - Reader 1's short path while the weighted stream runs
     - It keeps taking reader 1's baud samples and forming *z* and *d*, and
       only its terms are left out, so a later row that sums both readers'
       terms finds reader 1's history current. The specification does not
       say whether reader 1's path holds or runs on

Timing recovery tests
~~~~~~~~~~~~~~~~~~~~~

``itrx_vectors --readers N --out FILE CASE...`` writes one line per cycle
with the inputs of the cycle and the model's output register after its edge,
with the known masks. A case is the prefix of a channel case from
``dv/gen/channel.py`` (its ``.samples`` and ``.zone`` files), or
``noise:SEED:GATES[:GAP]`` for random full-scale samples on both readers
under random zone rows (ratios 1.02 to 2.4, ``KP`` 10 to 12, ``KI`` 18 to 20,
``TAP`` −64 to 63, ``THRESHOLD`` 0 to 60, and ``HANDOVER`` and
``READER_DELAY`` over their whole range), with gates of 64 to 400 cycles that open *GAP* to 40 cycles
after the previous stop. ``KP_ACQ`` and ``KI_ACQ`` are drawn from the same
ranges as ``KP`` and ``KI``, the four mantissas from 0 to 3, and ``ACQ_LEN``
is 0 in about a quarter of the gates and 1 to 255 in the others, so that
spans end both inside the gate and after its stop. The acquisition fields
come from a second generator of the seed, which leaves the draws of the other
fields as they were. ``widenoise`` draws ``KP`` from 6 to 14 and ``KI``
from 10 to 22 instead, and ``lownoise`` draws ``KP`` from 0 to 5 and ``KI``
from 0 to 9. ``weightnoise`` keeps the recommended ranges and, from a third
generator of the seed, sets ``BOTH_READERS`` on three gates in four and on
three of four of those draws ``WEIGHT0`` and ``WEIGHT1`` from 0 to 7 each.
``--field LOW:WIDTH:VALUE`` sets a row 0 field in every gate of the channel
cases, and a case written as ``PREFIX,GATE:LOW:WIDTH:VALUE,...`` then sets
fields of single gates of that case. Every case starts with a reset of four cycles
(``--reset-cycles`` changes it), and ``PREFIX@ABORT`` resets the block at
that case cycle and ends the case there. Erasure flags, about one sample in
32, come from the named seed ``SEED_ERASE_FLAGS``. Row 0 of each gate goes out
38 cycles before the gate's first word (or in the first cycle after reset
when the gate opens earlier), followed by 31 filler rows. The tool prints
each gate's issue cycle and stop window (both counted from *g*), the bit count
it sampled for the step, the estimated frequency, the step, the number of
tracking terms and whether the frequency or the step was dropped. It fails
when a complete gate never reaches tracking, unless ``--skip-model-checks``
is given for gates that are meant to stop early. At the end it counts the
windows by their number of instants and the cycles in which ``mu`` was clamped
at zero, the period was clamped, *F* or *φ* saturated and the elastic buffer
held 15 entries, and the laid instants of each reader whose interpolator base
*m* was clamped at 12. ``--trace`` prints the NCO state of every cycle and
the windows of every beat.

``mk_itr_model_tb`` drives ``mk_itr`` through its ports from such a file and
compares ``o_valid`` in every cycle. On every beat it compares each known
baud sample and erasure flag of every reader, the start and stop flags, their
lanes, and ``set``, ``tag`` and ``record`` on the start beat. It fails on any
difference, when nothing was compared, and on a watchdog of 200,000 cycles.
``+dump`` prints every beat of the RTL.

.. list-table::
   :header-rows: 1

   * - Target
     - Gates
     - Result
   * - ``make test-itr_model``
     - Ratio 1.02 with +0.3% reset inside the gate, 1.5 with −0.3% opening
       in the second cycle after that reset, 1.02 with +0.3%, 2.4 with
       −0.3%, 1.7 with +0.3%, a zone switch from 2.4 to 1.02 twelve cycles
       after the stop, 1.2 with −0.3% and ``HANDOVER`` = 100, a whole sector
       of 39,100 bits at 1.02 with +0.3% (elastic level 7 to 15), a switch
       from 1.5 to 1.02 one cycle after the stop, and 24 random gates
       (``noise``, with 170 cycles at the period clamp)
     - Pass, 35 gates, 83,514 baud samples
   * - ``make test-itr_model_tdmr``
     - Two readers, the committed case at 2.4 with −0.3% and a reader delay
       of 1.5, then 1.02 with +0.3% and a delay of −1.25 with a reset inside
       the gate, and 12 random gates
     - Pass, 16 gates, 39,692 baud samples
   * - ``make test-itr_model_wide``
     - 12 random gates with ``widenoise`` gains and 12 with ``lownoise``
       gains, whose phase corrections carry the interpolator base *m* of
       laid instants past 12
     - Pass, 24 gates, 28,892 baud samples, *F* saturated in 983 cycles,
       *m* clamped at 12 on 1,675 laid instants
   * - ``make test-itr_model_clamp``
     - Channel gates at 2.4 with −0.3% and ``KP`` = 0 and at 1.02 with
       +0.3% and ``KP`` = 2 (``KI`` = 20 in both), which carry *m* of laid
       instants past 12
     - Pass, 2 gates, 2,932 baud samples, *m* clamped at 12 on 361 laid
       instants
   * - ``make test-itr_model_short``
     - A gate of 52 bits at 2.4 that stops after the frequency load and
       before the step, one of 20 bits that stops before the frequency load,
       each followed by a short gate at 1.02 that stops before its step, then
       a normal gate at 1.7
     - Pass, 5 gates, 3,530 baud samples
   * - ``make test-itr_model_erased``
     - The first four words of every gate erased: single gates at 1.02, 1.7
       and 2.4 and 12 random gates, which leave windows 0 and 1 or window 0
       out of the fit (masks 0x3C and 0x3E, and 0x1C where a random flag
       also drops window 5)
     - Pass, 15 gates, 21,816 baud samples
   * - ``make test-itr_model_edge``
     - Gates at 2.4 and 1.7 whose stop window is *s* = *L*, *L* + 1,
       *L* + 6 and *L* + 7, and gates at 1.02 with *s* = *L* + 6 and
       *L* + 7, each followed by a short gate at 1.02
     - Pass, 20 gates, 10,548 baud samples
   * - ``make test-itr_model_shared``
     - Pairs of gates at 2.4 and 2.0 whose stop falls one or two cycles
       before the next start, so that the stop shares the start beat at or
       before the start lane, and one-cycle gates at 2.4 and 2.0 whose start
       beat carries their own stop
     - Pass, 10 gates, 3,838 baud samples, 10 start and 7 stop markers
   * - ``make test-itr_model_reset``
     - The two-reader run with one-cycle resets
     - Pass, 3 gates, 8,276 baud samples
   * - ``make test-itr_model_weights``
     - Two readers as one weighted stream: the two-reader gates at 1.02 and
       1.5 with ``BOTH_READERS`` = 1, both weights at 4 and ``THRESHOLD`` =
       36, a two-reader switch from 1.5 to 1.02 one cycle after the stop
       from the weighted stream to summed terms (both weights 0,
       ``THRESHOLD`` 18) and one the other way, then 16 ``weightnoise``
       gates (seed 6161) that open one to 40 cycles after the previous stop.
       The first switch gives different vectors when reader 1's short path
       holds during the weighted stream, so it decides the reading in the
       table above. The vector step fails when no sample takes the weighted
       stream
     - Pass, 22 gates, 59,276 baud samples, with the RTL of the weighted
       stream. It fails on an ``mk_itr`` that does not build the weighted
       stream, which then gives the vectors of summed terms, so it is listed
       as a known issue until that RTL is merged

Each test builds in about 20 s of Verilator and runs in well under a second.
The seeds are named in ``dv/mk/itr_model.mk``. The figures above are from
the six-window estimator and the loop with acquisition gains, which the
channel cases of ``high``, ``switch``, ``late``, ``tight``, ``both`` and
``pair`` and every random gate program (``ACQ_LEN`` = 0 in about a quarter of
the random gates). With the earlier three-window estimator, and not
run again since, random runs with 12 gates each on seeds 1 to 12 passed for
one and for two readers, ``widenoise`` on seeds 1 to 3 and ``lownoise`` on
seeds 1 to 5 and 6130 passed for one reader, ``itr_model_reset`` passed on
simulator seeds 1 to 8, and single gates whose stop window falls from six
cycles before *L* to ten cycles after *L* + 6 matched the RTL. These
tests do not measure the rms timing error, which the timing recovery
testbench measures against the generator's true bit centres.

Acquisition on the bit-exact model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make itrx-acq-sr`` runs the bit-exact model on the channel of the
acquisition target (see the timing recovery specification, "Acquisition
performance"), with the generator seeds and the recommended gains of
``make itr-acq-rtl``: 32 gates per point at seven ratios and both offsets,
each gate judged on its own rms over bits 96 to 1,119. It prints every gate,
then the worst gate, the gates at or above 4% and the pooled rms of each
point, and it gives figures only. The gates are generated two at a time
(``ITRX_ACQ_JOBS``), and the run takes about five minutes. On the loop
before the acquisition gains, with the RTL sweep's rows, it gave the same
worst gate and pooled rms at all 14 points as the RTL sweep with the erasure
flags clear.

.. list-table:: Bit-exact model with the acquisition gains (``make itrx-acq-sr``, 32 gates per point)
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

One of the 14 points misses the target (2.4 with +0.3%), with 1 of the 448
gates at or above 4%. The loop before the acquisition gains missed 2 points
on the same gates (5.09% on this gate and 4.54% at 1.02 with −0.3%). The gate
that misses starts tracking with a frequency error of about 0.07% from the
preamble fit.

The same target on the RTL sweep's second set of generator seeds
(``make itrx-acq-sr ITRX_ACQ_SR_SEED=250000``, the gates of ``make
itr-acq-rtl ITR_RTL_SEED_BASE=250000`` without erasure flags) also misses
one point: the worst gate is 4.51% (1.20 with −0.3%), 1 of 448 gates is at
or above 4%, and every other point's worst gate is at or below 3.90%. Both
runs were repeated with the model that has the reader weights, which a
one-reader build ignores, and gave every gate's rms unchanged.

``make itrx-acq-tdmr`` runs the same 448 gate positions on a two-reader
channel with the cross-track offsets and side reading of the TDMR round trips
(offsets of +0.15 and −0.15 pitch, side reading of 0.05, reader delay of
0.75 samples) at the target's electronics SNR of 26 dB, from the seed base
400000. It runs reader 0 alone with the
recommended gains, then both readers with every gain exponent one higher,
as the zone description recommends, and then both readers as one weighted
stream (``WEIGHT0`` = ``WEIGHT1`` = 4, ``THRESHOLD`` 36, the same
exponents), in about ten minutes. The logs give
each gate's estimate against the truth (``--detail``, below). Every point
misses the target in all three runs.

.. list-table:: Bit-exact model on the two-reader channel (``make itrx-acq-tdmr``, 448 gates)
   :header-rows: 1

   * - Loop
     - Readers
     - Worst gate
     - Gates at or above 4%
   * - Before the acquisition gains
     - Reader 0 alone
     - 34.86%
     - 262
   * - Before the acquisition gains
     - Both
     - 35.61%
     - 183
   * - With the acquisition gains
     - Reader 0 alone
     - 35.47%
     - 235
   * - With the acquisition gains
     - Both
     - 35.21%
     - 155
   * - With the acquisition gains
     - Both, one weighted stream
     - 32.15%
     - 88

On the two rows of the two-reader acquisition channel of the timing recovery
specification (sweep seeds 420000 and 440000), the model with both readers as
one weighted stream (``WEIGHT0`` = ``WEIGHT1`` = 4, ``THRESHOLD`` 36) gives
the worst gate, the gates at or above 4% and the slipped gates of the RTL run
``make itr-acq-rtl-tdmr`` at every one of the 28 points: 29.94%, 198 gates
and 10 slips on the sector row, and 31.69%, 71 gates and 1 slip on the data
row. The model was run with ``itrx_acq --readers 2 --both 1 --field
116:3:4 --field 119:3:4 --threshold 36`` on the gates that ``make
itrx-acq-tdmr-rows`` generates.

The gates that miss are misacquisitions. Their rms is near 30%, about the
value of instants spread evenly over a bit. With both readers (``both.log``), the 25 gates
at or above 20% start from an estimated frequency 0.141% off on average
(0.034% on the gates under 4%), and the loop's frequency at the end of the
gate is still 0.092% off on average (0.005% on the gates under 4%).

``make itrx-acq-tdmr-probe`` separates the causes. It runs the first eight
seeds of each point at ratios of 1.02, 1.5 and 2.4 (48 gates, from the same
seed base) and changes one impairment or one setting at a time. It takes
about eight minutes. Its tool options change what the model sees and leave
the model's algorithm alone:

.. list-table::
   :header-rows: 1

   * - Option
     - Effect
   * - ``--gain X``
     - Scales every sample by *X* ahead of the model, saturating to 8 bits
   * - ``--threshold T``, ``--tap T``, ``--field L:W:V``
     - Rewrite fields of row 0 after ``--both``
   * - ``--oracle frequency``, ``phase`` or ``both``
     - Replaces the estimator's *D* and *F*, its *e*, or all three by the
       truth in the cycle in which the estimate is formed, so the loop runs
       alone
   * - ``--oracle-bias P``
     - Adds *P*\% of the bit rate to the true frequency
   * - ``--detail``
     - Prints each gate's estimate against the truth and the rms of four
       spans of 256 bits, and then the rms of the estimator's frequency error

.. list-table:: Probe of the two-reader channel (``make itrx-acq-tdmr-probe``, 48 gates, worst gate and gates at or above 4%)
   :header-rows: 1

   * - Channel and options
     - Reader 0 alone
     - Both readers
     - Estimator frequency error, rms (reader 0, both)
   * - No offset or side reading
     - 3.65%, 0
     - 3.21%, 0
     - 0.039%, 0.029%
   * - Offsets alone
     - 32.24%, 21
     - 28.66%, 10
     - 0.086%, 0.065%
   * - Side reading alone
     - 5.23%, 1
     - 4.47%, 1
     - 0.050%, 0.043%
   * - Offsets and side reading (the channel of ``make itrx-acq-tdmr``)
     - 37.20%, 31
     - 32.25%, 28
     - 0.106%, 0.090%
   * - The same without reader delay
     - 37.20%, 31
     - 33.30%, 28
     - 0.106%, 0.088%
   * - The same at 30 dB
     - 33.92%, 25
     - 35.52%, 16
     - 0.100%, 0.085%
   * - No offset or side reading at 20 dB
     - 32.07%, 33
     - 33.88%, 15
     - 0.068%, 0.048%
   * - No offset or side reading, ``--gain 0.85``
     - 4.79%, 1
     - 2.99%, 0
     - 0.039%, 0.030%
   * - Offsets and side reading, ``--gain 1.17647``
     - 35.05%, 34
     - 33.71%, 18
     - 0.106%, 0.089%
   * - Offsets and side reading, ``--threshold 15``
     - 34.30%, 31
     - 32.42%, 21
     - 0.106%, 0.090%
   * - Offsets and side reading, ``--oracle frequency``
     - 10.84%, 14
     - 5.82%, 8
     - (replaced)
   * - Offsets and side reading, ``--oracle phase``
     - 37.20%, 31
     - 32.06%, 24
     - 0.106%, 0.090%
   * - Offsets and side reading, ``--oracle both``
     - 10.84%, 11
     - 7.24%, 5
     - (replaced)
   * - No offset or side reading at 20 dB, ``--oracle both``
     - 10.59%, 25
     - 7.45%, 4
     - (replaced)

The signal amplitude is not the cause. At an offset of 0.15 pitch a reader
sees 0.85 of its track, and that scale alone (``--gain 0.85`` on the clean
channel) leaves every gate but one under 4%. Restoring the amplitude as AGC
would (``--gain 1.17647``) or scaling ``THRESHOLD`` to the reader's peak of 82
(``--threshold 15``) leaves the misacquisitions in place. On the 448 gates of
``make itrx-acq-tdmr``, ``make itrx-acq-tdmr-check`` runs the same options,
and the gain gives 254 gates over with reader 0 alone and 135 with both
readers (worst gates 37.32% and 33.70%), while the threshold gives 154 with
both readers. The
tool passes the samples without conditioning, as the TDMR round trips
program it (gain 1.0, loops off), so it shows the loop the amplitude that
those tests do. The reader delay plays no part either.

The cause is the adjacent tracks' read-back. With the offsets each reader
sees 0.15 of its near track (0.20 with the side reading), and this random
data lies in the band of the preamble's fundamental. The estimator's
frequency error grows from 0.03% to 0.04% rms on the clean channel to about
0.09% to 0.11%, more than on the clean channel at 20 dB, and a higher SNR
does not bring it back. Summing the readers helps little, because the near
track of reader 0 is the far track of reader 1. On the 448 gates the rms
error is 0.080% with reader 0 alone and 0.067% with both readers, with a
worst gate of 0.297% and 0.224%.

The loop with the recommended acquisition gains cannot pull in such an
error. With the true phase and a known frequency error added, the clean
channel gives these results for reader 0 alone:

.. list-table:: Pull-in of the loop (``make itrx-acq-tdmr-probe``, clean channel, reader 0 alone, 48 gates)
   :header-rows: 1

   * - Frequency error
     - Worst gate
     - Gates at or above 4%
   * - +0.10%
     - 3.25%
     - 0
   * - +0.15%
     - 5.29%
     - 2
   * - +0.20%
     - 28.54%
     - 18
   * - −0.20%
     - 7.39%
     - 20
   * - +0.30%
     - 30.82%
     - 42

With the true frequency in place of the estimate no gate with both readers
misacquires. On the 448 gates (``make itrx-acq-tdmr-check``), ``--oracle
both`` leaves 23 gates over with both readers (worst 10.03%, 8 of 14 points
missed) and 118 with reader 0 alone (worst 31.72%). The true phase alone
changes little. The
misacquisitions therefore come from the preamble fit's frequency error on
this channel, and the gates that remain over come from the side reading in
the tracking detector, which hurts reader 0 alone most. Both are limits of
the algorithm on this channel, not of the test setup, and the timing
recovery specification lists them with the changes that would address them
("Known limitations").

The zone's gains do not get around them. ``make itrx-acq-tdmr-gains`` runs
the same channel on 48 tuning gates (seed base 700000, apart from both
sweeps) with both readers, changing one gain at a time by an octave or two
from the recommended two-reader row. None of these rows was chosen as a
setting, and they show only the direction:

.. list-table:: Two-reader gains on tuning seeds (``make itrx-acq-tdmr-gains``, both readers, 48 gates)
   :header-rows: 1

   * - Row 0 after ``--both 1``
     - Worst gate
     - Gates at or above 4%
   * - Recommended (``KI_ACQ`` 20)
     - 25.40%
     - 17
   * - True frequency in place of the estimate
     - 9.01%
     - 2
   * - ``KI_ACQ`` 19
     - 13.58%
     - 16
   * - ``KI_ACQ`` 19, ``ACQ_LEN`` 48
     - 27.68%
     - 22
   * - ``KI_ACQ`` 18, ``ACQ_LEN`` 48
     - 33.47%
     - 38
   * - ``KI_ACQ`` 18, ``KI_ACQ_FRAC`` 0, ``ACQ_LEN`` 64
     - 32.74%
     - 25
   * - ``KI_ACQ`` 21
     - 29.47%
     - 22
   * - ``ACQ_LEN`` 0 (no acquisition gains)
     - 29.86%
     - 26
   * - ``KP`` 14
     - 29.11%
     - 22
   * - ``KP`` 14, ``KP_ACQ`` 14
     - 31.21%
     - 34

A faster frequency gain during acquisition lowers the worst gate but not the
count, because the detector's terms carry the side reading as well, and
slower gains leave more gates over. The estimate has to improve before the
loop takes over.

LDPC and detector model
-----------------------

The LDPC decoder and the soft detector have a C model with two paths. The
fixed-point path follows the LDPC decoder and soft detector specifications
bit for bit, cycle counts of the decoder included, and its vectors drive the
unit testbenches of ``mk_ldpc`` and ``mk_det``. The double-precision path
runs the same algorithms without quantization and is held to theory. Both
are written from the specifications and share no code with the RTL.

You build them with ``make model``. The sources are
``dv/model/src/ldpc_*.c``, ``det_*.c`` and ``chan_*.c`` with the headers
``mk_model_ldpc.h``, ``mk_model_det.h`` and ``mk_model_chan.h``.

.. list-table::
   :header-rows: 1

   * - Function
     - Purpose
   * - ``ldpc_code_read``, ``ldpc_code_check``
     - Reads a decoder list in processing order and finds *MB*, *NB*, the
       parity shift *x* and the middle layer *m*
   * - ``ldpc_code_random``
     - Makes a small code of the same shape at any *Z*, for quick tests
   * - ``ldpc_encode``, ``ldpc_syndrome_weight``
     - Own encoder by back-substitution down the dual diagonal, and *H* · *c*
   * - ``ldpc_decode_fixed``
     - Bit-exact decoder from channel LLRs: values, iterations, stop rule
       and the cycle of ``o_done`` or ``o_abort_done``
   * - ``ldpc_fixed_load``, ``ldpc_fixed_write_app``, ``ldpc_fixed_run``
     - The same decoder on a kept state (APP values and check messages), so
       that you can write the APP values and start again with ``i_resume``
   * - ``ldpc_decode_double``
     - Layered normalized min-sum or layered sum-product in double precision
   * - ``det_fixed_run``
     - Bit-exact detector over a slot stream, windows and holes included
   * - ``det_fixed_fit``
     - Condition fields (*P1* to *P3*, *BIAS*, *W*, *O*) fitted to a training
       run with known bits
   * - ``det_double_run``, ``det_viterbi``
     - Max-log-MAP or log-MAP BCJR with noise prediction, and a Viterbi
       detector on the same metrics
   * - ``chan_pr_run``, ``ldpc_awgn_llr``
     - Partial-response channel and BPSK over white Gaussian noise

Channels
~~~~~~~~

Every tool draws from its own seeded splitmix64 generator. For the decoder
alone, bit *b* is sent as *a* = 2 · *b* − 1 with white Gaussian noise of
variance σ², and the channel LLR is −2 · *y* / σ². Eb/N0 counts the 32,800
payload bits against the transmitted bits, so the rate is 0.8829 for the 17
x 152 code and 0.8478 for the 23 x 152 code. Shortened bits get a large
positive LLR. The fixed-point decoder takes these LLRs scaled by 2 (one LSB
is half a nat, as the soft detector specification suggests), rounded half up
and saturated to ±31.

The partial-response channel forms *a*\ :sub:`k` + *g1* · *a*\ :sub:`k−1` +
*g2* · *a*\ :sub:`k−2` and adds two kinds of noise: white noise coloured by
a first-order recursion with coefficient ρ (scaled to keep its variance),
and transition noise, which is (*a*\ :sub:`k` − *a*\ :sub:`k−1`) / 2 times a
Gaussian of the given rms on sample *k*, with 0.6 of it carried to sample
*k* + 1. The sum is scaled by 16, rounded half up and saturated to the 8-bit
Q3.4 sample.

Fixed-point decoder
~~~~~~~~~~~~~~~~~~~

The model first runs the values of the sequential layered schedule, which is
what the hazard logic guarantees, up to the layer at which the stop rule or
the limit ends the decode. The run count of satisfied layers is updated after
every layer, so a decode can end in the middle of an iteration. It then
places every read at its earliest cycle under the pipeline rules of the
decoder specification, with the stopping layer now known, and takes
``o_done`` or ``o_abort_done`` from the last write. The state keeps the
messages of every written layer and a kept flag per layer, which a start
without resume clears. The vector tool fails when a converged stop leaves a
non-zero syndrome, which ``ldpc_syndrome_weight`` checks on its own. Where
the specification leaves a case open, the model reads it as follows.

.. list-table::
   :header-rows: 1

   * - Case
     - Reading in the model
   * - A layer's first read falls in the stop cycle *T*\ :sub:`i` or in the
       abort cycle *A*
     - It is made, and the layer is read to its end. Only later reads that
       begin a layer are dropped
   * - Spacing rule at an iteration boundary
     - Layer 0 of the next iteration is bounded by the last layer of the
       previous one
   * - ``INFO_BITS`` at or above *K* · *Z* (small test codes)
     - Nothing is shortened
   * - Abort at or after the cycle of ``o_done``
     - Not generated

Fixed-point detector
~~~~~~~~~~~~~~~~~~~~

The model forms every branch metric in stream order, with the noise history
running over valid bits and cleared at each start beat. It then runs the
four recursions of every segment over absolute positions, so holes, restarts
and warm-up windows fall exactly where the specification puts them. It adds
the a priori term to erased bits as well, because only Γ is zero for them.
Slots after the last line of a ``.in`` file are holes.

``det_fixed_fit`` fits the three predictor taps and the bias of each
condition by least squares on the noise of a training run, then measures the
prediction error σ with the quantized fields and sets *W* = 16,384 / σ² and
*O* = 8 · ln(σ / σ\ :sub:`min`), each clamped to its field.

Double-precision paths
~~~~~~~~~~~~~~~~~~~~~~

The double-precision decoder uses the same layered schedule and the same
normalization of 0.75 as the fixed-point one, and the same stop rule: it
counts the satisfied layers since the last unsatisfied one, and stops when
*MB* layers in a row are satisfied and all but the first of them flipped no
decision. Its sum-product variant replaces the
minimum by Gallager's φ function and serves as the reference for the
min-sum loss.

The double-precision detector runs the full BCJR recursion over the sector
without windows, in max-log or exact log form. It has 2\ :sup:`M` states and
2\ :sup:`M+1` conditions, each with its own predictor, mean and variance,
fitted by least squares on a training run. A predictor tap whose target
level needs a bit older than the branch leaves out the *g2* term, as the
fixed-point detector does for its third tap. The branch metric is the
Gaussian log-likelihood of the whitened error, so the LLRs are in nats.

Vector tools
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Tool
     - Arguments
     - Output
   * - ``ldpc_vectors``
     - ``--code FILE`` or ``--random MB NB --z Z``, ``--out FILE``,
       optional ``--cases N``, ``--seed S``, ``--reverse``, ``--no-resume``
     - One vector file in the format of the decoder specification, and one
       progress line per case with the model's iterations, cycles, stalls
       and bypass reads
   * - ``det_vectors``
     - Output folder
     - ``cases.txt`` and the ``.par``, ``.in`` and ``.out`` files of the
       detector specification

The third and sixth case of every group of twelve (limits 6 and 1) continue
with a resume: the tool draws new channel LLRs of the same codeword at 3.3 dB
(3.6 dB for a second resume), writes APP − old LLR + new LLR, clamped to
±127, as ``p`` lines and expects the ``d``, ``v`` and ``r`` lines of a resumed
decode with a limit of 20. The case with a limit of 1 resumes twice. These
cases also carry the ``v`` lines of their first decode.

``--reverse`` reverses the order of the blocks inside every layer, which
forces stalls and bypass reads. The decoder cases repeat in groups of
twelve: Eb/N0 of 4.2, 3.7 and 3.5 dB with a limit of 20, 2.8 dB with a limit
of 6, 3.6 dB with a limit of 20, limits of 1 and 0, plain noise over the full
range −32 to 31 with a limit of 3, and four aborts. The aborts fall on a
random cycle, on a layer's first read, one cycle before it, and in cycle 1.
Shortened positions always carry random LLRs, which the decoder must ignore.

.. list-table:: Detector cases
   :header-rows: 1

   * - Case
     - Contents
   * - ``ideal_full``
     - Three sectors at full rate on the target [1, 0.5, 0.125] with white
       noise, known head and pad
   * - ``ideal_gaps``
     - The same with 30 % holes, a priori LLRs and 3 % erasures
   * - ``params_b2b``
     - Four back-to-back sectors with different targets and fitted fields,
       every combination of ``head_known`` and ``pad_known``, and valid
       beats between a stop and the next start
   * - ``channel_dd``
     - Coloured and data-dependent noise with fitted fields
   * - ``random_fields``
     - Random fields, samples and a priori values that reach every clamp
   * - ``short_sectors``
     - Eight sectors of one to three beats, so several restarts fall into
       one segment
   * - ``long_sector``
     - One sector of 600 beats at full rate
   * - ``ideal_noisy``, ``channel_noisy``
     - Noise near the decoder threshold, where few LLRs saturate

Theory checks
~~~~~~~~~~~~~

``make model-det-sanity`` and ``make model-ldpc-sanity`` hold the
double-precision paths to theory, and ``make test-model_d`` runs a short
version of both in the test suite. Each check fails the target.

.. list-table:: Detector checks, ``make model-det-sanity`` (200,000 bits each)
   :header-rows: 1

   * - Check
     - Result
   * - Memoryless channel: max-log and log-MAP LLR equal −2 · *y* / σ² plus
       the a priori LLR
     - Largest difference 1.4e-14
   * - Noiseless target [1, 0.5, 0.125], 4 and 16 states: no decision error
     - 0 errors
   * - Max-log-MAP decisions equal the Viterbi sequence
     - 0 of 200,000 differ
   * - Noise prediction on coloured, data-dependent noise beats the plain
       detector
     - BER 8.5e-5 against 4.4e-3
   * - Log-MAP no worse than max-log, white noise of σ = 0.5
     - 3,784 errors against 3,868
   * - Log-MAP no worse than max-log, the coloured noise above
     - Both 8.5e-5
   * - Bit-exact detector within 1.5 times the double-precision BER on the
       same quantized samples
     - 3.0e-4 against 3.2e-4, 99.996 % equal decisions

The decoder checks compare the raw BER with Q(1/σ) within five standard
deviations, the LLR mean and variance with 2/σ² and twice the mean, and
require a FER of at least 0.99 below the BPSK capacity limit of the rate,
a FER that does not rise with Eb/N0, no frame that converges to a wrong
codeword, and sum-product no worse than min-sum.

.. list-table:: Decoder checks, ``make model-ldpc-sanity`` (17 x 152 code, 200 frames per point, limit 20)
   :header-rows: 1

   * - Eb/N0 (dB)
     - Raw BER
     - Q(1/σ)
     - Min-sum FER
     - Sum-product FER
     - Mean iterations (min-sum, sum-product)
   * - 2.80
     - 3.339e-2
     - 3.331e-2
     - 1.000
     - 1.000
     - 20.0, 20.0
   * - 3.40
     - 2.470e-2
     - 2.468e-2
     - 0.615
     - 0.305
     - 18.1, 15.2
   * - 3.60
     - 2.210e-2
     - 2.215e-2
     - 0
     - 0
     - 7.9, 6.8
   * - 3.80
     - 1.979e-2
     - 1.979e-2
     - 0
     - 0
     - 5.4, 5.0
   * - 4.00
     - 1.760e-2
     - 1.760e-2
     - 0
     - 0
     - 4.3, 4.0

The BPSK capacity limit at rate 0.8829 is 2.95 dB. No frame of 200 fails
0.65 dB above it, and sum-product halves the min-sum FER at 3.40 dB.

Fixed point against double precision
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The accuracy target compares the bit-exact path with a double-precision
model of the same algorithms at a sector failure rate of 1e-2, over 2,000
sectors per point, for both target codes. Two measurements run here, and each
takes the crossing of the failure rate by log-linear interpolation between
the two points around it.

``make model-ldpc-gap`` runs the decoder alone over BPSK with white noise.
The double-precision min-sum decoder gets the unquantized LLRs, and the
fixed-point decoder gets them scaled, rounded and saturated to 6 bits.

``make model-chain-gap`` sends whole sectors through the partial-response
channel with the target [1, 38/64, 12/64], noise colour 0.5 and transition
noise of the same rms as the white noise. It compares the bit-exact detector
and decoder with the double-precision detector (16 states, three predictor
taps, max-log, no windows) and min-sum decoder, first pass only. Its SNR is
−20 · log\ :sub:`10` σ of the white noise. Both detectors are fitted on the
same training run at every point. By default it runs 300 sectors per point at
a failure rate of 1e-1, which is smaller than the target asks for. The 1e-2
row below comes from::

   make model-chain-gap MODELD_CHAIN_SECTORS=1000 MODELD_CHAIN_FAILURE=0.01 \
     MODELD_CHAIN_17=6.90,6.95,7.00,7.05 MODELD_CHAIN_23=6.35,6.40,6.45,6.50

Every run uses an iteration limit of 20, except one decoder run with a limit
of 8, close to the sector budget::

   make model-ldpc-gap-17 MODELD_ITERATIONS=8 MODELD_GAP_FRAMES=1000 \
     MODELD_GAP_17=3.55,3.60,3.65,3.70,3.75,3.80,3.85

.. list-table::
   :header-rows: 1

   * - Target
     - Code
     - Per point
     - Failure rate
     - Double (dB)
     - Fixed (dB)
     - Gap (dB)
   * - ``model-ldpc-gap``
     - 23 x 152
     - 2,000 frames
     - 1e-2
     - 3.173
     - 3.220
     - 0.047
   * - ``model-ldpc-gap``
     - 17 x 152
     - 2,000 frames
     - 1e-2
     - 3.555
     - 3.602
     - 0.047
   * - ``model-ldpc-gap-17``, limit 8
     - 17 x 152
     - 1,000 frames
     - 1e-2
     - 3.683
     - 3.727
     - 0.045
   * - ``model-chain-gap``
     - 23 x 152
     - 300 sectors
     - 1e-1
     - 6.336
     - 6.401
     - 0.064
   * - ``model-chain-gap``
     - 17 x 152
     - 300 sectors
     - 1e-1
     - 6.878
     - 6.926
     - 0.048
   * - ``model-chain-gap``, sizes above
     - 23 x 152
     - 1,000 sectors
     - 1e-2
     - 6.411
     - 6.445
     - 0.034
   * - ``model-chain-gap``, sizes above
     - 17 x 152
     - 1,000 sectors
     - 1e-2
     - 6.935
     - 7.004
     - 0.069

Every gap is below the 0.25 dB of the target, but only the two decoder rows
with a limit of 20 have the 2,000 frames per point that the target asks for.
The other rows have 1,000 frames or sectors or fewer, and a point with no
failure enters the interpolation as one tenth of the target rate, which
matters only for the fixed-point 17 x 152 chain row at 7.05 dB. Global
iterations and equalized read path samples were not run.

The two ``model-ldpc-gap`` rows were run again with the per-layer stop rule
of both decoders and give the same crossings, 3.220 and 3.173 dB for the
23 x 152 code and 3.602 and 3.555 dB for the 17 x 152 code. The other rows
were measured with the earlier rule, which waited for a whole iteration
without a flipped decision, and were not run again. With the present rule the
fixed-point decoder runs 0.5 to 1.5 iterations more than the double-precision
one near the crossing (11.6 against 10.0 at 3.20 dB for the 23 x 152 code,
9.9 against 9.0 at 3.60 dB for the 17 x 152 code).

Model against RTL
~~~~~~~~~~~~~~~~~

``make test-ldpc_codes``, ``make test-ldpc_small`` and ``make test-det_model``
run the vectors of ``ldpc_vectors`` and ``det_vectors`` through the unit
testbenches, which compare every decision, iteration count, ``o_done`` and
``o_abort_done`` cycle, and every detector LLR.

``make test-det_chain`` runs ``mk_det_tb`` on samples from the channel
generator instead of the partial-response channel. ``dv/gen/rt_run.py``
writes two sectors of the 23 x 152 code at the design SNR of 19 dB and a
ratio of 1.5, ``read_chain --det-in`` takes them through conditioning, timing
recovery, the equalizer with taps fitted by ``dv/gen/rt_eq_fit.py`` and
framing, and writes each gate's detector fields and codeword beats, and
``det_chain_vectors`` makes three cases of them. ``chain_full`` sends both
sectors back to back at full rate with the line's own erasure flags and no a
priori. ``chain_gaps`` puts a hole before three beats in ten, draws the a
priori from −32 to 31 and erases three percent more bits. ``chain_apriori``
sends the first sector with a hole before one beat in ten, an a priori whose
sign is the full-rate decision (one in ten flipped) and a burst of 400 erased
bits. Every output LLR is compared, 24,185 beats in all, and the run passes.
The generator's sectors carry no asperity or drop-out, so every erasure
flag of ``chain_full`` is zero.

Accuracy
--------

``make accuracy`` measures the accuracy target over the whole read chain. Every
sector is read by the bit-exact chain and by a double-precision chain of the
same algorithms from the same ADC words, and the SNR at which each chain
reaches a sector failure rate of 1e-2 is compared. The target is met when the
bit-exact chain needs at most 0.25 dB more than the double-precision chain,
for both target codes. The target runs outside CI.

The driver is ``dv/model/tools/accuracy.c``, and the double-precision stages
that the model did not have are ``dv/model/src/cond_double.c`` and
``dv/model/src/chain_double.c`` with the header ``mk_model_acc.h``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Bit-exact chain
     - Double-precision chain
   * - Conditioning
     - ``front_cond_word``
     - ``cond_double_word``: the baseline and gain loops with their steps
       applied two and three words late, on real values with no rounding,
       floor or clamp
   * - Timing recovery
     - ``itrx_step``
     - ``itr_chain_double``: the loop of the timing recovery study
       (``itr_double.c``) on the conditioned samples of the gate. It
       estimates phase and frequency from six Hann-weighted preamble
       windows, loads the frequency in the cycle in which the bit-exact path
       issues it, takes the phase step six cycles later and then tracks with
       the Mueller-Muller detector and the row's ``KP``, ``KI``, their
       ``FRAC`` mantissas, ``TAP``, ``THRESHOLD`` and ``HANDOVER``. For the
       first 8 · ``ACQ_LEN`` bits from the first bit of the window that takes
       the step it uses ``KP_ACQ``, ``KI_ACQ`` and their mantissas instead,
       chosen per window as in the bit-exact loop. As in
       the bit-exact loop, the phase correction of window *c* moves the
       instants of windows *c* + 5 and *c* + 6 and enters ``mu`` for window
       *c* + 7, and the frequency correction shapes window *c* + 8. It
       interpolates at the exact fraction
   * - Equalizer
     - ``front_eq_beat`` with ``ADAPT_CTRL.EQ`` set
     - ``lms_eq_double_beat``
   * - Framing
     - ``front_frame_beat``
     - ``front_frame_beat`` on the double-precision slicer decisions. Framing
       does no arithmetic on samples, so the sample index is passed through
       it in place of the sample
   * - Line detector
     - ``det_fixed_run`` on the slots, first beat at phase 0
     - ``det_real_run``: max-log BCJR over the whole sector with the branch
       metric, a priori term and start and pad penalties of the bit-exact
       detector, and no rounding, clamp, saturation or windows
   * - Detector adaptation
     - ``dadapt_beat`` with ``ADAPT_CTRL.DET`` set
     - ``det_adapt_real_sector``: the same errors, eligibility and update
       instants on real values
   * - Engine
     - ``eng_run`` with the parameter area taken from both captures
     - ``eng_real_run``: layered min-sum with a normalization of 0.75, the
       same stop rule and kept check messages (the loop of
       ``ldpc_decode_double``), and global iterations that
       equalize the kept samples with the captured taps and run the detector
       with the captured target, predictors and biases

Both chains end with the commit checks: the decoder must converge, the
descrambled payload must pass its CRC, and the payload must equal the
written one.

Definition
~~~~~~~~~~

The definition below was written and committed before the first measurement
run, and the results further down were measured with it unchanged.

Each sector is read on its own, from a reset chain, in a gate of its own, with
the rows of set 0 loaded from the programmed copy. Both adaptive loops
therefore start from the programmed values, and keep-live between sectors is
not exercised.

The sector is written by the write path model (``mkw_run``) with a payload of
512 words from the named seed, the zone fields of the rows below (preamble of
200 bits, SM1 of 24 bits, no gap or SM2, pad of 32 bits, scrambler seed
0x1D2C) and no precompensation. The driver renders it with the read-back
model of ``dv/gen/channel.py``, coded in C with the model's own splitmix64
generator, as ``dv/gen/rt_run.py`` lays it out.

.. list-table:: Channel
   :header-rows: 1

   * - Setting
     - Value
   * - Ratio and bit-rate offset
     - 1.02 samples per bit, +0.3 %
   * - Lorentzian PW50, transition jitter
     - 2.5 bits, 0.02 bits rms
   * - MR asymmetry
     - 0.05
   * - First bit centre after the gate
     - 0.5 bits
   * - SNR
     - Transition peak over electronics noise rms, as the generator defines it
   * - ADC
     - 6 bits, 24 codes per transition peak
   * - Layout
     - 48 preamble bits before the gate, which opens at word 8 and closes
       24 words after the word of the last written sample

The rows are those of ``dv/gen/rt_rows.py`` (set 0, ratio 1.02, scrambler seed
0x1D2C, iteration limit 4, global limit 1, and the timing loop gains that the
zone description recommends below a ratio of 1.35: ``KP`` 12, ``KP_FRAC`` 1,
``KI`` 21, ``KI_FRAC`` 3, and for acquisition ``KP_ACQ`` 12,
``KP_ACQ_FRAC`` 3, ``KI_ACQ`` 19, ``KI_ACQ_FRAC`` 3 and ``ACQ_LEN`` 16)
with the equalizer and detector rows
of ``dv/gen/rt_eq_fit.py`` at the SNR of the point. The driver then sets the
fields below, and ``ADAPT_CTRL.EQ`` and ``ADAPT_CTRL.DET`` are set.

.. list-table:: Zone fields set by the driver
   :header-rows: 1

   * - Row
     - Fields
   * - 1
     - ``BLR_EN`` 1, ``BLR_SHIFT`` 6, ``AGC_EN`` 1, ``AGC_TARGET`` 30,
       ``AGC_SHIFT`` 10, ``TA_EN`` and ``DROP_EN`` 0, ``ASYM`` and
       ``AGC_GAIN0`` as programmed (−9 and 64)
   * - 3
     - ``SM1_TOL`` 6, ``QUAL_BREAKS`` 4, ``QUAL_EXT`` 16
   * - 8
     - ``MU_FIR`` 8, ``MU_TARGET`` 8, no freeze, ``G1_LIMIT`` and
       ``G2_LIMIT`` 127
   * - 23
     - ``MU_PRED`` 10, ``MU_BIAS`` 10, no freeze

``AGC_TARGET`` is the mean magnitude of the conditioned samples at unit gain
at the design SNR of 19 dB. The loop shifts are small because both specified
steps are floors, so each loop settles where its mean step is half an LSB
rather than zero. For the gain loop that leaves the mean magnitude
2\ :sup:`AGC_SHIFT − 12` below the target, 8 at ``AGC_SHIFT`` 15. With
``BLR_SHIFT`` 12 and ``AGC_SHIFT`` 15, the bit-exact chain made about 1.5
times as many line-detector errors as the double-precision chain on three
sectors at 20 dB. ``QUAL_BREAKS`` and ``QUAL_EXT`` take the values that the zone description
recommends near the design SNR. They were added to the definition after every
result below was measured with a qualification window of 32 bits and no
break, and only ``make accuracy-kinds`` has been run with them.
``SM1_TOL`` is 6 rather than the 2 of the round-trip rows,
because at 20 to 22 dB the tentative decisions missed SM1 by three or more
errors in a tenth to a quarter of 30 sectors. Every window that overlaps the
preamble differs from SM1 in at least 8 bits. These settings were chosen from
probes of 12 to 100 sectors at 20 to 25 dB before the definition was
committed, and those probes are not part of the measurement.

The two-engine budget is applied as a fixed allowance that is the same for
every sector and both chains: each decoder run stops after 4 iterations, and
a sector that does not converge in its first run gets exactly one global
iteration. The requirement states that two engines afford about one global
iteration per sector beyond the first pass, and at the fastest zone the
``BUDGET`` of the throughput target (9,902 cycles, twice ``SECTOR_TIME``)
holds a first run of 4 iterations and one ``GLOBAL_COST`` of 7,300 cycles.
Borrowing between sectors is not modelled.

A sector fails when it is not delivered with status OK: no sync mark, a
codeword cut short or of the wrong length, a decoder that does not converge,
a CRC failure, or a payload that differs from the written one. A missed sync
mark counts as a failure. As a second figure, the driver also gives the
crossings over the sectors in which both chains found the sync mark.

Sector *i* of a point uses the seed 1000 + *i* for its payload and for its
channel (jitter and noise), at every point and for both chains. The channel's
generator is seeded from the seed and then started at its own first draw, so
that every sector draws its own noise. Before that start was added, the
generator's constant step made sector *i* + 1 draw the noise of sector *i*
shifted by one draw, so the sectors of a point were far from independent and
failures came in neighbouring pairs. Every result below that predates the
timing redesign was measured that way. The grid has
points every 0.5 dB from 19.5 to 22.0 dB for both codes, with 2,000 sectors
per point, as `Grid with the recommended gains`_ explains. For each chain the crossing is found between the first pair of
neighbouring points, in increasing SNR, whose failure rates lie at or above
1e-2 and below it. The SNR is interpolated linearly in log\ :sub:`10` of the
failure rate. A point with no failure enters as half a failure. When no pair
brackets the rate for a chain, or a point has fewer than 2,000 sectors, the
target fails. The gap is the bit-exact crossing minus the double-precision
crossing.

The first grid, from 22.0 to 25.0 dB, was placed from the probes above. In
100 sectors at 22, 23 and 24 dB the bit-exact chain failed 5, 3 and 1 sectors
of the 23 x 152 code, and in 87 sectors at 22 dB it failed 6 of the
17 x 152 code.

Grid with the recommended gains
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The run with the recommended tracking and acquisition gains uses the grid and
rules below. They were fixed from the earlier results, before that run
started. With ``ACQ_LEN`` = 0 and the earlier tracking gains, both chains of
both codes crossed 1e-2 between 20.5 and 21.0 dB (20.61 to 20.84 dB), so
the grid puts three points of 0.5 dB on either side of that interval:
19.5, 20.0, 20.5, 21.0, 21.5 and 22.0 dB for both codes. Every crossing
from 20.0 to 21.5 dB then has at least two points on either side.

The merge fails when a chain's crossing over every sector has fewer than two
points below it or above it. The run takes the points in the order of
``ACC_SNR_23`` and ``ACC_SNR_17`` (20.5, 21.0, 20.0, 21.5, 19.5, 22.0), the
two codes alternating point by point, three processes at most.

A short run gave the run time: 20 sectors per code at 20.5 dB took 10 s per
process for both chains, about 0.5 s a sector, so the 24,000 sectors take
about 100 minutes as two processes. If the run cannot end by its time limit,
points are cut by this rule and no other: the last points of the order
(first 22.0 dB, then 19.5 dB) are left out of both codes, and only while each
chain's crossing keeps two points on either side, judged from the points
already finished. The number of sectors per point is never cut, and a point
that is left out is named with the results.

Running
~~~~~~~

``make accuracy`` builds the driver, writes the rows of every point into
``build/accuracy`` and runs ``make accuracy-check``. Then it runs the points
in chunks of 500 sectors as three parallel processes (``ACC_JOBS``), and
``make accuracy-merge`` prints the failure counts of every point, both
crossings and the gap of each code. The merge fails when a gap is above
0.25 dB or cannot be found.

``make accuracy-check`` holds the new double-precision stages to the model's
references. For each code it decodes 20 frames of BPSK at 3.0 and 4.0 dB
with the resumable min-sum and with ``ldpc_decode_double``, which must give
the same iterations and decisions. Both run the same layered loop
(``ldpc_layers_double``), so this check holds the kept state of the resumable
decoder to the one-shot decoder, and ``make model-ldpc-sanity`` holds the loop
itself to theory. It runs the real-valued detector and
``det_fixed_run`` on 40,000 quantized samples of the partial-response
channel of ``make model-chain-gap`` (white noise of rms 0.4, colour 0.5, as
much transition noise) with fitted fields. Their bit errors must lie within a
factor of 1.5 of each other, and at least 99 % of the bit-exact LLRs must lie
within 1 of the real-valued LLR clamped to ±31 (99.5 % do for both codes).
Finally both chains must deliver 10 sectors at 30 dB. With the offset term
left out of the real-valued branch metric in a copy, only 57.5 % of the LLRs
agree, and with the check messages of the previous frame left in the kept
state in a copy, 19 of the 20 frames differ for either code, so both checks
fail.

You can rerun the merge alone on the result files in
``build/accuracy/parts``. ``ACC_SECTORS``, ``ACC_SNR_23`` and ``ACC_SNR_17``
change the size and the grid, and a run with fewer than 2,000 sectors per
point fails the merge as partial. With ``--verbose`` the driver also prints
the framing outcome, the line-detector bit errors and the mean LLR magnitude
of both chains for every sector.

Results
~~~~~~~

With the recommended tracking and acquisition gains in both chains, on the
grid of 19.5 to 22.0 dB fixed before the run, the target is met for both
codes (``make accuracy ACC_JOBS=2``, 24,000 sectors in about 2 h 25 min).
Every crossing has at least two points on either side, and no point was cut.

.. list-table:: Recommended gains, 2,000 sectors per point
   :header-rows: 1

   * - Target
     - Code
     - Double (dB)
     - Bit-exact (dB)
     - Gap (dB)
     - Spread (dB)
   * - ``make accuracy``
     - 23 x 152
     - 21.312
     - 21.073
     - −0.240
     - 0.191
   * - ``make accuracy``
     - 17 x 152
     - 20.939
     - 21.060
     - 0.121
     - 0.178

.. list-table:: Failed sectors of 2,000 with the recommended gains, bit-exact and double precision
   :header-rows: 1

   * - SNR (dB)
     - 23 x 152
     - 17 x 152
   * - 19.5
     - 91 and 85
     - 104 and 89
   * - 20.0
     - 56 and 50
     - 55 and 53
   * - 20.5
     - 42 and 30
     - 29 and 29
   * - 21.0
     - 21 and 29
     - 22 and 19
   * - 21.5
     - 15 and 16
     - 10 and 10
   * - 22.0
     - 12 and 7
     - 8 and 11

Three sync marks were missed (bit-exact 2 and double 1 at 19.5 dB, bit-exact 1
at 20.5 dB, 23 x 152), and the crossings over the synced sectors are the same.
The 5% to 95% range of the gap is −0.472 to 0.164 dB (23 x 152) and −0.206
to 0.389 dB (17 x 152), so both results lie within the sampling noise of the
limit. With these gains the failure rate falls more slowly with SNR than with
the earlier gains (21 and 29 failures at 21.0 dB for the 23 x 152 code,
against 16 and 7), so a small change in a count near 1e-2 moves the crossing
by a few tenths of a dB. The failures were not broken down by kind.

The results below were measured with ``KP`` 12, ``KP_FRAC`` 3, ``KI`` 20,
``KI_FRAC`` 3 and ``ACQ_LEN`` = 0, on the grids they name.

With the redesigned timing loop (phase correction on the laid positions,
gains with a mantissa), those timing gains and each sector
drawing its own noise, the target is met for both codes. The bit-exact chain
needs 0.228 dB more than the double-precision chain for the 23 x 152 code,
and 0.053 dB less for the 17 x 152 code, at a sector failure rate of 1e-2
over every sector.

.. list-table:: Redesigned timing loop, 2,000 sectors per point
   :header-rows: 1

   * - Target
     - Code
     - Double (dB)
     - Bit-exact (dB)
     - Gap (dB)
     - Spread (dB)
   * - ``make accuracy``
     - 23 x 152
     - 20.611
     - 20.839
     - 0.228
     - 0.105
   * - ``make accuracy``
     - 17 x 152
     - 20.773
     - 20.720
     - −0.053
     - 0.112

.. list-table:: Failed sectors of 2,000, bit-exact and double precision
   :header-rows: 1

   * - SNR (dB)
     - 23 x 152
     - 17 x 152
   * - 19.5
     - not run
     - 306 and 291
   * - 20.0
     - 102 and 90
     - 111 and 109
   * - 20.5
     - 32 and 27
     - 32 and 37
   * - 21.0
     - 16 and 7
     - 11 and 12

One sync mark was missed in all these sectors (bit-exact chain, 23 x 152 at
20.5 dB). The crossings over the synced sectors alone differ by less than
0.01 dB. The spread is the standard deviation of the gap over 1,000
resamples of the sectors, and the 5% to 95% range of the gap is 0.013 to
0.357 dB for the 23 x 152 code and −0.247 to 0.124 dB for the 17 x 152 code,
so the 23 x 152 result lies within the sampling noise of the limit. The run
was started on a grid of 20.0 to 23.0 dB for both codes with
``make accuracy ACC_JOBS=4 ACC_SNR_23=... ACC_SNR_17=...``. The 23 x 152 code
was stopped after its first three points, which already bracket both of its
crossings, and the 17 x 152 code was then run on 19.5 to 21.0 dB
(``make accuracy-run ACC_PARTS=build/accuracy/parts17 ACC_SNR_23=
ACC_SNR_17="19.5 20.0 20.5 21.0"``) to fit the time available. The
crossing rule takes the first pair of neighbouring points that brackets the
rate, so the points left out above 21.0 dB cannot change either gap. The
merge was run per code on its own result folder
(``accuracy merge 0.01 0.25 2000 FILES``, as ``make accuracy-merge`` does).

The results below were measured with the earlier loops, the plain gains of
the round-trip rows and the shared noise of the earlier seeding.

With the six-window acquisition estimator and the earlier tracking path, the target is missed for the 23 x 152 code and met for the
17 x 152 code. The bit-exact chain needs 0.286 dB more than the
double-precision chain for the 23 x 152 code and 0.200 dB more for the
17 x 152 code, at a sector failure rate of 1e-2 over every sector.

.. list-table:: Six-window estimator, grid 20.0 to 25.0 dB
   :header-rows: 1

   * - Target
     - Code
     - Double (dB)
     - Bit-exact (dB)
     - Gap (dB)
     - Spread (dB)
   * - ``make accuracy``
     - 23 x 152
     - 21.132
     - 21.417
     - 0.286
     - 0.085
   * - ``make accuracy``
     - 17 x 152
     - 20.584
     - 20.784
     - 0.200
     - 0.086

The crossings over the sectors in which both chains found the sync mark are
the same. With this estimator neither chain reaches a failure rate of 1e-2
on the grid of the definition (8 and 7 failed sectors of 2,000 at 22.0 dB for
the 23 x 152 code, 1 and 0 for the 17 x 152 code), so the run as defined
finds no crossing and fails. The points 20.0, 20.5, 21.0 and 21.5 dB were
then run with the same sectors, seeds and rules and merged with the first
seven. That extension of the grid was chosen after the defined grid failed,
and ``make accuracy`` now runs the extended grid. The failed sectors of 2,000
per point, bit-exact and double precision, were as follows.

.. list-table::
   :header-rows: 1

   * - SNR (dB)
     - 23 x 152
     - 17 x 152
   * - 20.0
     - 106, 82
     - 73, 52
   * - 20.5
     - 55, 47
     - 32, 23
   * - 21.0
     - 34, 24
     - 14, 10
   * - 21.5
     - 18, 12
     - 6, 6
   * - 22.0
     - 8, 7
     - 1, 0
   * - 22.5
     - 4, 3
     - 2, 1
   * - 23.0
     - 1, 0
     - 0, 0

No sector failed at 23.5 dB or above. The spread of the 23 x 152 gap puts
its 5 % and 95 % points at 0.134 and 0.409 dB, so the miss is within the
sampling noise of 2,000 sectors per point, and so is the pass of the
17 x 152 code (0.063 to 0.354 dB).

Three-window estimator
~~~~~~~~~~~~~~~~~~~~~~

The first measurement used the three-window acquisition estimator that the
model followed before. The target was missed for both codes, with gaps of
0.483 dB (23 x 152) and 0.449 dB (17 x 152).

.. list-table::
   :header-rows: 1

   * - Target
     - Code
     - Sectors
     - Double (dB)
     - Bit-exact (dB)
     - Gap (dB)
     - Spread (dB)
   * - ``make accuracy``
     - 23 x 152
     - Every sector
     - 22.394
     - 22.877
     - 0.483
     - 0.099
   * - ``make accuracy``
     - 17 x 152
     - Every sector
     - 22.231
     - 22.680
     - 0.449
     - 0.088
   * - ``make accuracy``
     - 23 x 152
     - Both chains synced
     - 22.354
     - 22.839
     - 0.485
     - 0.092
   * - ``make accuracy``
     - 17 x 152
     - Both chains synced
     - 22.212
     - 22.596
     - 0.384
     - 0.091

The spread is the standard deviation of the gap over 1,000 draws of 2,000
sectors with replacement, the same draw at every point. The merge prints it
with the 5 % and 95 % points (0.337 to 0.653 dB and 0.291 to 0.578 dB over
every sector). It was added after the first run, so it is not part of the
definition.

The figures come from two runs of the whole grid with 2,000 sectors at every
point. The first ran both chains, 28,000 sectors, in 64 minutes as three
processes on a shared machine (about 0.1 to 0.17 s of one core per sector for
both chains). It showed a defect in the double-precision timing loop, which
loaded the frequency estimate one window earlier than the bit-exact loop, so
the specification's instant was not followed. With the defect the
double-precision chain missed the sync mark in 20 of 2,000 sectors of the
23 x 152 code at 22 dB, against 8 for the bit-exact chain, and the gaps over
every sector came out as 0.159 and −0.038 dB. Those figures are withdrawn.
After the fix the double-precision chain alone was run again over the whole
grid (``make accuracy-run ACC_ONLY=double ACC_PARTS=build/accuracy/parts_double``,
19 minutes), and the merge took its outcomes from that run
(``make accuracy-merge ACC_MERGE_DIRS="build/accuracy/parts build/accuracy/parts_double"``).
The bit-exact chain was not changed, and 12 of its sectors run again gave the
same result lines. ``make accuracy-check`` was added after the first run
started, and it was run on its own after each run and passed.

.. list-table:: Failed sectors of 2,000 (missed sync marks in parentheses)
   :header-rows: 1

   * - SNR (dB)
     - 23 x 152 bit-exact
     - 23 x 152 double
     - 17 x 152 bit-exact
     - 17 x 152 double
   * - 22.0
     - 61 (8)
     - 46 (2)
     - 40 (2)
     - 31 (2)
   * - 22.5
     - 33 (1)
     - 16 (1)
     - 28 (5)
     - 12 (0)
   * - 23.0
     - 17 (1)
     - 8 (0)
     - 11 (0)
     - 5 (0)
   * - 23.5
     - 10 (2)
     - 2 (1)
     - 4 (1)
     - 2 (0)
   * - 24.0
     - 3 (0)
     - 1 (0)
     - 2 (0)
     - 0 (0)
   * - 24.5
     - 2 (0)
     - 1 (0)
     - 0 (0)
     - 0 (0)
   * - 25.0
     - 1 (0)
     - 1 (0)
     - 0 (0)
     - 0 (0)

Near the crossings almost every failure is a bit slip of the timing loop, and
a few are missed sync marks. The failing sectors at the two points around
each crossing were read again with ``--verbose``, and a sector counts as
slipped when its line detector gets more than 5,000 bits wrong.

.. list-table:: Failures by kind at the points around each crossing
   :header-rows: 1

   * - Code and chain
     - SNR (dB)
     - Slip
     - Missed sync
     - Other
   * - 23 x 152 bit-exact
     - 22.5, 23.0
     - 32, 15
     - 1, 1
     - 0, 1 (wrong codeword length)
   * - 23 x 152 double
     - 22.0, 22.5
     - 43, 15
     - 2, 1
     - 1 (wrong codeword length), 0
   * - 17 x 152 bit-exact
     - 22.5, 23.0
     - 22, 11
     - 5, 0
     - 1 (decoder), 0
   * - 17 x 152 double
     - 22.0, 22.5
     - 29, 12
     - 2, 0
     - 0, 0

At 22.5 dB the bit-exact chain fails about twice as often as the
double-precision chain for both codes. Slips make up 17 of the 17 extra
failures for the 23 x 152 code and 10 of the 16 for the 17 x 152 code, where
5 more are missed sync marks. The gap therefore measures the timing loop far
more than the detector and the decoder. Which of its quantizations (the 32
interpolator phases, the 8-bit interpolator output and coefficients, or the
rounded loop terms) causes the extra slips was not found. In a probe made
before the definition was fixed, rounding the double-precision loop's
fraction to 1/32 or its output to 8 bits changed the equalizer error of one
sector at 20 dB by less than 0.5 %, but slips are too rare for one sector to
show them. Only 4 of the 56,000 outcomes (28,000 sectors in each chain) were
deliveries after a global iteration, all at 22.0 and 22.5 dB, so the global
path hardly enters the crossing.

``make accuracy-kinds`` gives the same breakdown for both chains. It runs
2,000 sectors (``ACC_SECTORS``) at the two points around each code's crossing
(``ACC_KIND_SNR_23``, 21.0 and 21.5 dB, and ``ACC_KIND_SNR_17``, 20.5 and
21.0 dB) with ``--verbose``, with the seeds and rows of ``make accuracy``, and
``accuracy kinds`` counts every failed sector once. A sector with no sync mark
is a missed sync, a sector whose line detector gets more than 5,000 bits wrong
is a slip, and any other failure is listed by its status. Missed sync marks
are also counted when the chain never qualified the preamble. A point with fewer
sectors than ``ACC_SECTORS`` fails the target. The points and the rule were
fixed before the target was first run.

With the six-window estimator every failure at these points is a slip, apart
from one decoder failure of the double-precision chain, and no sync mark is
missed. ``make accuracy-kinds`` was run twice with the same sectors, first
with a qualification window of 32 bits and no break, then with ``QUAL_BREAKS``
4 and ``QUAL_EXT`` 16. Every one of the 8,000 sectors had the same outcome in
both chains in both runs, and the wider window only qualified the preamble
about one beat later on average (beat 13.2 against 12.3).

.. list-table:: Failures by kind, six-window estimator, 2,000 sectors per point
   :header-rows: 1

   * - Code and chain
     - SNR (dB)
     - Failed
     - Slip
     - Missed sync
     - Other
   * - 23 x 152 bit-exact
     - 21.0, 21.5
     - 34, 18
     - 34, 18
     - 0, 0
     - 0, 0
   * - 23 x 152 double
     - 21.0, 21.5
     - 24, 12
     - 23, 12
     - 0, 0
     - 1 (decoder), 0
   * - 17 x 152 bit-exact
     - 20.5, 21.0
     - 32, 14
     - 32, 14
     - 0, 0
     - 0, 0
   * - 17 x 152 double
     - 20.5, 21.0
     - 23, 10
     - 23, 10
     - 0, 0
     - 0, 0

The runs took 22 and 40 minutes as two processes on a shared machine.

The tolerance does act where the preamble is hard to qualify. In a probe of
the first 400 sectors of the 23 x 152 code at 18 dB, outside the target, the
bit-exact chain missed 3 sync marks with a window of 32 bits and no break,
all three with the preamble never qualified, and 1 with ``QUAL_BREAKS`` 4 and
``QUAL_EXT`` 16. The two sectors that it then synced still failed in the
decoder, and the double-precision chain missed no sync mark in either run.

The double-precision loop switches to the six-window estimator when the
model header defines ``ITRX_WINDOWS``, as it does now. The six-window runs
took both chains over all eleven points (the first seven in 40 minutes and
the four lower points in 12 minutes, three processes each on a shared
machine).

Engine and back-end model
-------------------------

The engine and back-end model follows the engine, slot store and scheduler
specifications and shares no code with the RTL. You build it with
``make model``. The sources are ``dv/model/src/eng_model.c`` and
``dv/model/src/be_*.c`` with the headers ``mk_model_eng.h`` and
``mk_model_be.h``.

.. list-table::
   :header-rows: 1

   * - Function or tool
     - Purpose
   * - ``eng_run``
     - One dispatch of an engine, bit-exact and cycle-counted: load or
       dispatch from samples, decoder runs, global passes, write-back, the
       offsets of every decoder start, grant decision and ``o_done``, and the
       ``o_abort_done`` offset of an abort
   * - ``eng_area_pack``
     - The eight parameter area words of a sector
   * - ``be_run``
     - The scheduler's rules cycle by cycle over a run of sectors, with the
       engines of ``eng_run`` and a commit unit, giving each sector's status,
       counts, dispatch, completion, deadline and commit cycles
   * - ``backend_run``
     - ``be_run`` on a run file of sectors with AWGN or stored LLRs, and
       optionally kept samples, with an event trace
   * - ``read_chain``
     - ADC words through conditioning, timing recovery, equalizer, framing,
       line detector, slot store, engines and commit, with or without the
       scheduler
   * - ``dv/gen/rt_run.py``
     - Back-to-back sectors written by the write path model and rendered by
       the channel generator, with their gate list and payloads
   * - ``dv/gen/rt_rows.py``
     - The zone rows of a round-trip set, as the top-level tests program them

A global pass equalizes the kept samples with the area's taps, taking the
samples before the codeword and after the pad beat as zero. The detector runs
the sector as one case from slot 0, with the a priori clamp(*P* − *L*, −32,
31) of the APP and channel values at the end of the previous decoder run and
0 on the pad beat. Every transmitted column then takes clamp(*P* − *L* +
*L'*, −127, 127), lanes that no beat covers take +31, and the decoder resumes
with the area's iteration limit.

``be_run`` advances one cycle at a time. Each decision reads the registered
state of the cycle and writes the state of the next, as the scheduler's
timing convention states. An engine's plan holds every decoder run it can
make, and in the cycle of each decoder ``o_done`` the engine reads the grant
that the scheduler computed in the cycle before. The commit unit follows the
commit specification's timing. A record with data queues beat *k* (the status
beat being beat 512) six cycles plus *k* after ``o_commit_valid``, so
``i_commit_done`` comes 518 cycles after it, and a status-only record reports
in the next cycle. Under backpressure a beat waits while four beats are
queued.

Where the specifications leave a case open, the model takes the following
reading.

.. list-table::
   :header-rows: 1

   * - Case
     - Reading in the model
   * - Cycle of ``o_global_start``
     - The engine samples the grant in the cycle *D* of the decoder's
       ``o_done`` and the start counts from *D* + 1. The engine
       specification puts the pulse in *D*, the scheduler specification in
       *D* + 1, and the count is not seen at the ports before the next
       decision, so the readings give the same outputs
   * - Restarted sync mark
     - Re-arms the deadline and the global fields but adds no budget
   * - Commit timing under backpressure
     - Not stated. The queue of four beats above stands for it
   * - Recovery
     - Slots, commands and jobs as in "Recovery model" below. Without
       commands a buffer passed to recovery is released after a fixed hold

A ``backend_run`` file can give its sectors kept samples, so that the engines
of the run make global iterations. A ``samples SNR SEED`` line switches them
on for the sectors that follow (0 switches them off). Each sector's codeword
then also passes through the partial-response channel of ``chan_pr_run``
(target 1, 38/64, 12/64, colouring 0.5, transition noise equal to the white
noise) at SNR dB, one 8-lane word per transmitted beat. The area holds an
identity equalizer (tap 8 of reader 0 at 256) and a detector that
``det_fixed_fit`` fits on 100,000 training bits of the same channel. The
first decode still takes the sector's AWGN LLRs of the same codeword. An
``area GLOBAL_LIMIT`` line gives the area a global limit apart from the zone
field that the scheduler latches, and −1 makes it follow the zone again.

With ``--trace`` the tool prints, before its sector table, one ``be: sector``
line per sector with the line end and the zone fields, and during the run one
line per event, each with the cycle *t* of the decision. ``read_chain
--backend ... --trace`` prints the same event lines ahead of its gate lines.

.. list-table::
   :header-rows: 1

   * - Line
     - Event
   * - ``be: cycle t pool P``
     - Pool after a cycle with a commit start or a force-end
   * - ``be: cycle t abort E KIND PHASE pass G offset A done T``
     - Engine *E* aborted (``o_abort`` in *t* + 1) for a ``deadline``, a
       ``force``-end or a ``job`` abort, in the phase ``load``, ``ldpc``,
       ``detector`` or ``writeback`` of run *G*, at offset *A* from its
       dispatch, with ``o_abort_done`` in *T*
   * - ``be: cycle t abort_done E``
     - Engine *E* is idle from *t* + 1
   * - ``be: cycle t global E [job] grant|refuse [pool] [deadline] [limit]``
     - Engine *E* decides on a global iteration, with the grant it reads and
       every condition that holds the grant back
   * - ``be: cycle t global_start E``
     - Engine *E* starts a global iteration (``i_global_start`` in *t* + 1)
   * - ``be: cycle t job dispatch|abort|done E buffer B``
     - A recovery job on engine *E*
   * - ``be: cycle t request B``, ``be: cycle t release B [ignored]``
     - Job request and release pulses of recovery, and whether the
       scheduler ignores the release
   * - ``be: cycle t command slot K op O code C``
     - A recovery command and its outcome

An abort meets the ``load`` phase before the first decoder start (the
detector pass of a dispatch from samples included), the ``detector`` phase
between a global iteration's decision and its decoder start, the ``ldpc``
phase from a decoder start up to its ``o_done``, and the ``writeback`` phase
after the last ``o_done``.

``read_chain`` follows the read path timing of the slot store specification.
Each step of the tool takes one ADC word, which is at the pins in cycle *p*.
The conditioned word enters timing recovery in *p* + 11, the timing recovery
output register holds the step's beat in *p* + 12, and a codeword beat or a
framing event of the step leaves framing in *p* + 23. The scheduler sees the
sync, no-sync and truncation events in that cycle, and the line end 129
cycles after framing presents the stop beat (the closing stop beat of a
truncation included). The line detector places the beat that framing
presents in cycle *c* at slot *c* − *R* − 1, where *R* is the cycle in which
reset rises, with a hole for every cycle without a beat. Zone row 0 reaches
timing recovery with the gate's first word at conditioning.

The tool needs *R* relative to the words. ``--reset-lead CYCLES`` says that
word 0 is at the pins CYCLES cycles after the reset rise (0 by default). The
tool then runs conditioning on the zero words that the pins carry after
reset, and lets timing recovery leave reset in the step whose word is at its
input in cycle *R*. The tests give the lead that they played: a run of
``rt_model_env`` starts its first word ``+run_lead`` cycles after reset, and a
single-gate round trip passes the cycle of its read gate's rising edge.

A ``--backend`` run ends with two summary lines. The first gives the back
end's cycles, the committed, forced and refused sectors, the status counts
and the pool's range, and the second the number of buffers passed to
recovery.

``read_chain`` does not model the following, so a run that needs them cannot
be checked with it yet: recovery commands in a ``--backend`` run
(``--rec-jobs`` gives each job's result alone), SM2 and a
gap after SM1, software writes of a zone set during the run, ``RESTORE``, and detector
adaptation over a truncated sector (the tool fails on it). Conditioning's
asperity and drop-out flags are modeled, and so are two readers (see `Two
readers`_) and adaptation (see `Adaptation in the read chain`_). With
``--readers 2`` the engines of a ``--backend`` run and every ``--rec-jobs`` job
take both readers' kept samples and taps, because the slot store keeps the
samples of every reader.

Engine vectors
~~~~~~~~~~~~~~

``make engine-vectors`` writes ``build/engine_vectors/engine.vec`` from 16
sectors at 19 dB through ``read_chain``, with an iteration limit of 4 and a
global limit of 2. Each case holds the area words (``a``), the slot's LLR
words (``l``), the sample words (``s``), and then the decoded words (``d``)
and ``r STATUS ITERATIONS GLOBALS CYCLES``, or ``x CYCLES`` for an abort. The
case line ``case INDEX FROM_SAMPLES GRANT ABORT`` tells the testbench to
dispatch from samples or not, to allow ``GRANT`` global iterations and to
abort in cycle ``ABORT`` after the dispatch. Cases cycle through all grants,
no grant, a dispatch from samples and an abort.

Design SNR
~~~~~~~~~~

The throughput target runs 48 back-to-back sectors at the design SNR. The
design SNR is 19 dB in the channel generator's definition (transition peak
over noise rms). It was chosen from the model before any top-level run of
the target, because at it at least a quarter of the sectors need a global
iteration, so the run borrows engine time between sectors. A sector needs a
global iteration when its first decode does not converge within the zone's
iteration limit.

The study ran ``read_chain`` on 24 sectors per point (``dv/gen/rt_run.py``
with seed 1000, the 23 x 152 code, ratio 1.02 with +0.3%, equalizer and
detector rows from ``dv/gen/rt_eq_fit.py`` at each SNR) with the zone of the
throughput target: an iteration limit of 4, a global limit of 2,
``BUDGET`` 9,902, ``SECTOR_TIME`` 4,951, ``COMMIT_TIME`` 600 and
``GLOBAL_COST`` 7,300, with two engines and eight slots.

.. list-table::
   :header-rows: 1

   * - SNR (dB)
     - Sectors with a sync mark
     - Need a global iteration
     - Decoded in the budget
   * - 22
     - 24
     - 0
     - 24
   * - 20
     - 23
     - 0
     - 23
   * - 19.5
     - 23
     - 2
     - 21
   * - 19
     - 23
     - 14
     - 22
   * - 18
     - 22
     - 22
     - 3
   * - 17
     - 20
     - 20
     - 0

The target's own 48 sectors (seed 4800) at 19 dB give 45 sync marks, 34 of
them need a global iteration, and the model decodes 35 within the budget
with 8,440 engine cycles per sector on average. The iteration limit of 4 and
the global cost are zone settings of the test, chosen from the budget
figures of the architecture (about one global iteration per sector beyond
the first pass), not from results.

Two-reader and weight-adapting runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two more tests of runs are registered in ``dv/mk/tdmr_back.mk`` and checked
with ``rt_model_env``. Each record must equal the model in status, LDPC and
global iterations, corrected bits and, where the model knows it, error
energy, and a record with status ``OK`` must carry its payload.

``make test-rt_tdmr_back_global`` plays two runs of 12 back-to-back sectors
of both readers (seed 6,100, reader 1 lagging by 0.75 samples) on the TDMR
build, each after a reset, with the zone of the throughput target, an
iteration limit of 4 and a global limit of 2, against ``read_chain --readers 2
--backend 8 2 2``. ``dv/gen/rt_run.py --readers 2`` renders the runs and
``dv/gen/rt_rows.py --reader-delay`` sets ``READER_DELAY``. The test fails
unless some sector of each run takes a global iteration in the model and,
in the second run, some sector is decoded after one, and the force-end
count of each run must equal the model's. Both operating points were chosen
with the model before the runs first ran in RTL.

Both runs drive timing recovery from both readers (``BOTH_READERS`` = 1), with
``KP`` 13 and ``KI`` 21, no mantissa and no acquisition gains (``ACQ_LEN``
0), which is the loop of the plain gains 12 and 20 on one reader. The first run uses the channel of ``TDMR_CHANNEL``
(``--cross 0.15 -0.15 --iti 0.05``) at 22 dB, where the model decodes 11 of
the 12 sectors in 3 iterations and gives the twelfth (tag ``0x6106``) two
global iterations, which end ``ITER``. With timing recovery on reader 0
alone the same run lost 6 of the 12 sectors to slips of the timing loop,
which a global iteration cannot repair.

The second run uses offsets of ±0.05 pitch and no side reading. Its SNR and
first seed are chosen by ``make tdmr-rescue-search`` (see the testbench
description), which picks 17 dB and seed 6,100. There the model decodes 9
sectors, one of them (tag ``0x6100``) after one global iteration in 5 LDPC
iterations with 671 corrected bits, and ends 3 sectors ``ITER`` after two
global iterations each. No sector is force-ended. The earlier point of this
run (18 dB, seed 6,100) decodes 11 sectors on the first pass and ends the
twelfth ``ITER``, so it shows no rescue.

``make test-rt_weight_adapt`` plays 8 sectors at 21 dB on the SR build (seed
5,500, 1,500 words between sectors) on a set with ``MU_WEIGHT`` 12 and
``WEIGHT_ADAPT`` set, besides the equalizer and detector steps of the other
adaptation runs, and with ``ADAPT_CTRL`` at 3 from the second gate. After
every gate it reads the working copy of rows 4 to 7 and 12 to 21, weights and
offsets among them, and compares it with the model's write-back rows. The
test fails unless the model's write-backs move the weight or offset of some
condition. In the model all 32 conditions move.

The results below were measured with ``make test-NAME VJOBS=2`` at
simulator seed 1. The SR build held only these tests and the recovery tests,
and the TDMR build only the two TDMR tests of ``dv/mk/tdmr_back.mk``
(``TOP_ONLY``).

.. list-table:: Results of the two-reader and weight-adapting runs
   :header-rows: 1

   * - Target
     - Cycles simulated
     - Result
   * - ``make test-rt_tdmr_back_global``
     - 161,621
     - Pass. First run: 11 records ``OK`` with their payloads and one
       ``ITER`` after two global iterations (2 in all, as in the model).
       Second run: 9 records ``OK``, one of them (``0x6100``) after one
       global iteration, and 3 ``ITER`` (7 global iterations, as in the
       model). No force-end, every status beat equal to the model
   * - ``make test-rt_weight_adapt``
     - 70,604
     - Pass. 8 records ``OK``, equal to the model, and 112 working-copy rows
       equal to the model's write-backs, weights and offsets included

Adaptation model
----------------

The equalizer LMS is part of the front-end model (``front_eq.c``), and the
detector adaptation is ``dv/model/src/det_adapt.c`` with the header
``mk_model_dadapt.h``. Both follow the adaptation sections of the equalizer
and detector adaptation specifications: working values with extra fraction
bits, gradients per beat, rounding shifts, saturation and limits, update
instants, keep-live loading, capture and write-back. Neither shares code with
the RTL.

For the equalizer, ``front_eq_row_from`` takes a broadcast row with its set
and copy flag, and the caller sets ``adapt_enable`` before each beat. After a
beat whose FIR event sees a close marker, ``eq.cap`` holds the final taps and
target, and the four write-back rows when they are queued. A row 4 of the
loaded set after the load marks the gate as superseded. With
``adapt_enable`` clear and no copy flags the model behaves as before, and the
front-end vectors are unchanged.

For the detector, ``dadapt_row`` takes the broadcast (rows 12 to 21 with
their copy flags, row 23), ``dadapt_mark`` switches to the gate's rows when
its start marker leaves the equalizer, and ``dadapt_beat`` takes one valid
detector output beat with the samples and erasure flags of the same beat.
The errors of beat *r* are computed after beat *r* + 1's action, as the
specification states.

The detector model also adapts the weights and offsets. It keeps a power
estimate per condition with eight fraction bits, started at a load from the
reciprocal table read from the loaded weight, and adds the rounded sum of
*e*\ :sup:`2` − *m* at the predictors' update instants when ``WEIGHT_ADAPT``
and ``ADAPT_CTRL.DET`` were set at the load. At the stop beat the capture
maps every estimate through the constant tables of the specification to a
weight and a level, and takes each offset from its level against the
smallest of the 32. It keeps live weights and offsets beside the working
values: a load sets them from the rows, keeping the live values keeps them,
and the capture of a weight-adapting sector replaces them. A capture without
weight adaptation carries the live ones. The model works on beats, so it
updates the live weights at the stop beat rather than three cycles later.

.. list-table:: Readings where the specifications leave a case open
   :header-rows: 1

   * - Case
     - Reading in the model
   * - Start marker on the first equalizer beat after reset, with no FIR
       event of an earlier beat
     - The gate loads at its start beat
   * - Decisions and samples before a gate's first load
     - Unknown, and the vector tool fails if a capture depends on them

``eq_adapt_vectors <folder> <readers> <seed> [lead beats [one_beat]]`` writes
``eq_adapt_stim.txt``, one line per cycle with the input beat, marker, zone
row, copy flag and ``i_adapt``, and ``eq_adapt_expect.txt`` with every output
beat (cycle, samples, bits, known masks), every capture, every write-back row
and every energy report. Its ten gates cover a load from the programmed copy,
keep-live back to back, restore, keep-live after a write-back, freeze,
adaptation off, target limits, a working copy of another set with
``i_adapt`` dropped after the load, and fast steps. With ``one_beat`` it runs
seven gates instead, three of whose start beats carry their own stop: one
that closes one FIR event after the adapting gate that its start ends, so
its write-back rows wait behind that gate's rows, one after a closed gate on
the same set, and one without adaptation.
``det_adapt_vectors <folder> <seed>`` writes ``det_adapt_stim.txt`` as events
(broadcast rows, gate marks, ``i_adapt`` levels, line input beats, detector
output beats) and ``det_adapt_expect.txt`` with every capture and write-back
row, each capture in the cycle three after its stop beat leaves the detector.
Its nine sectors cover flat predictors, keep-live back to back,
restore, freeze, adaptation off, a working copy of another set with
``i_adapt`` dropped after the load, erasure bursts, fast steps and a restart
by a better sync match, which always loads. With a third argument
``weights`` every sector also sets ``WEIGHT_ADAPT``, with ``MU_WEIGHT`` 15
and 14 in turn, so the same plan covers weight adaptation with keep-live,
restore, freeze of the other fields, adaptation off and a restart.

The double-precision path of the equalizer LMS (``dv/model/src/lms_double.c``,
``mk_model_lms.h``) runs the same gradients, update instants, loads and
target limits on real values, with no rounding shift, floor or saturation.
``eq_adapt_vectors`` runs it beside the fixed-point path on the same samples
and prints the final values of every gate from both paths, for information only. The detector
adaptation has its double-precision path in
``dv/model/src/det_adapt_double.c``, on real predictor taps, biases and power
estimates with no rounding, floor or error clamp. Its weights are
16,384 / *m* and its offsets 8 ln(σ / σ\ :sub:`min`) with σ\ :sup:`2` = *m*,
clamped to the field ranges, and ``det_adapt_vectors`` prints it beside the
fixed-point values in the same way. Neither path is used by an accuracy
measurement yet.

Adaptation in the read chain
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``--adapt ADAPT_CTRL FROM_GATE`` the read chain runs both adaptive units.
``ADAPT_CTRL`` applies to the gates from ``FROM_GATE`` on and is 0 before, so
a test can leave the first gate after reset unadapted, whose equalizer history
is unknown. The tool fails when an equalizer capture that reaches an area or
a write-back depends on unknown state.

The tool keeps the working copy and the software-write marks of rows 4 to 7
and 12 to 21 of every set, as the interface description states them. Reset
marks every adaptive row, so the first gate on a set sends and loads its
programmed copy, which also enters the working copy. Each gate's broadcast
takes every other adaptive row from the working copy with its copy flag, and
the equalizer model (``front_eq_row_from``) and the detector adaptation model
(``dadapt_row``, ``dadapt_mark``) decide from the flags whether the gate keeps
the live values. The line detector runs each sector with the detector rows and
the target row of its own broadcast. The equalizer's capture gives the area's
taps and target, and the detector adaptation's capture at the stop beat gives
the area's predictors, biases, weights and offsets, so a global iteration runs
on the sector's own values even when the next gate selected another set.

Every stop beat that framing presents, the closing stop beat of a truncation
included, sends a capture request with the sector's record to the equalizer
model 127 cycles later. The area takes the values of the request when the
gate is still open then, and those of the gate's close otherwise. The
write-back rows always hold the values of the close. The tool prints
``eqcap GATE request`` or ``eqcap GATE close`` for every gate that has a
capture, after the gate lines, followed by ``margin M`` when the gate has a
request, *M* being the cycles from the request to the close event (the FIR
event that sees the close marker). The request takes the capture when *M* is
0 or more. The tool fails when a request comes after the last beat it models.

A write-back row lands in the working copy when it reaches the registers
before the next broadcast of its rows, and it is dropped when a broadcast of
the same set comes first, because the unit has then seen the later gate. The
tool prints every row that lands as ``wb GATE SET ROW HEX`` after the gate
lines, under the gate that wrote it.

.. list-table:: Cycles of the adaptation events in the read chain
   :header-rows: 1

   * - Event
     - Cycle in the tool
   * - Row *k* of the broadcast of a gate that rises in cycle *t*
     - *t* + 2 + *k*, as the interface description states
   * - Equalizer capture, from the input beat that carries the close marker
       in cycle *c*
     - *c* + 2, and write-back row 4 + *k* in *c* + 3 + *k*
   * - Detector adaptation capture, from the line end *e*
     - *e* + 3, and write-back row 12 + *k* in *e* + 3 + *k*

The capture cycles are the specified ones. The specifications give no cycle
for the write-back rows at the registers beyond the first detector row (no
earlier than *e* + 3), so the tool takes one row per cycle after the
capture. This matters only when a write-back and the next broadcast of its
set come within a few cycles of each other. In
back-to-back reading on one set the next gate keeps the live values either
way, and only the working copy between the two gates differs, which the tests
do not read.

Two readers
-----------

The TDMR build reads one track with two readers that sit at different
cross-track positions and, along the track, a few samples apart. The channel
generator renders both readers from the same written transitions, and
``read_chain`` runs the whole read chain on both, so the top-level tests of
the TDMR build compare every record with the model as the SR tests do.

Channel of each reader
~~~~~~~~~~~~~~~~~~~~~~

Reader *r* sits *o*\ :sub:`r` track pitches off the centre of the written
track, positive towards track +1. It reads the written track with a gain of
1 − \|\ *o*\ :sub:`r`\ \| and each adjacent track with a side reading of
*ι* + max(−\ *o*\ :sub:`r`, 0) for track −1 and *ι* + max(*o*\ :sub:`r`, 0)
for track +1, where *ι* is the side reading at zero offset. Before the noise
is added its read-back is therefore

*v*\ :sub:`r`\ (*t*) = (1 − \|\ *o*\ :sub:`r`\ \|) *s*\ :sub:`0`\ (*t* − *d*\ :sub:`r`)
+ (*ι* + max(−\ *o*\ :sub:`r`, 0)) *s*\ :sub:`−1`\ (*t* − *d*\ :sub:`r`)
+ (*ι* + max(*o*\ :sub:`r`, 0)) *s*\ :sub:`+1`\ (*t* − *d*\ :sub:`r`)

with *t* in ADC samples, *d*\ :sub:`0` = 0 and *d*\ :sub:`1` the reader
delay. *s*\ :sub:`0` is the written sector as the one-reader generator renders
it, and both readers see the same transition jitter, because jitter belongs to
the written transitions. Each adjacent track *s*\ :sub:`±1` carries its own
random data with its own jitter and a random bit phase. Within the samples
of each gate it is written at that gate's bit period, because the tracks of
one zone share its rate, so a zone switch changes the adjacent tracks too.
Asymmetry, drop-outs and asperities then act on each reader as in the
one-reader generator, and each reader gets its own electronics noise. A
drop-out or an asperity acts on every reader unless its option names the
readers in a last field (``--dropout 1:12176:150:0.9:1`` fades reader 1 only,
``0``, ``1`` and ``01`` are accepted). The ``.events`` file of a two-reader
run names each event's readers in a last column.

Reader 0 draws its jitter and noise from the generator's seeded stream in the
same order as a one-reader run, and the adjacent tracks and reader 1's noise
come from streams of their own. A run without ``--readers 2``, ``--cross`` or
``--iti`` is therefore bit for bit the output of the one-reader generator,
and with two readers reader 0's word is that output too when both offsets and
*ι* are zero.

.. list-table:: Generator options of the second reader
   :header-rows: 1

   * - Option
     - Meaning
     - Default
   * - ``--readers 2``
     - Writes reader 1's word after reader 0's on every line of ``.samples``
     - 1
   * - ``--reader-delay D``
     - Reader 1 lags reader 0 by *D* samples in the first gate
     - 0
   * - ``--next-reader-delay D``
     - The same for a second gate
     - As the first gate
   * - ``--cross O0 O1``
     - Offsets *o*\ :sub:`0` and *o*\ :sub:`1` in track pitches, each inside
       one pitch
     - 0, 0
   * - ``--iti I``
     - Side reading *ι* of each adjacent track at zero offset
     - 0
   * - ``--snr1 S``
     - Reader 1's SNR in dB, in the generator's definition
     - ``--snr``

The zone row that the generator writes for each gate carries its delay in
``READER_DELAY``, rounded to 1/32 sample, so timing recovery samples reader 1
on reader 0's bit instants.

Equalizer fit
~~~~~~~~~~~~~

``dv/gen/tdmr_eq_fit.py`` writes the equalizer and detector rows of the
TDMR tests as ``rt_eq_fit.py`` does for one reader. It renders both readers
with the generator's own functions at one sample per bit, sampled on the bit
centres (the delay being compensated), and fits all 32 taps and the monic
target jointly by least squares. With ``--alone`` it fits reader 0's 16 taps
and the target to reader 0's samples alone and leaves reader 1's taps zero.
Without offsets or side reading, the ``--alone`` fit gives the one-reader
fit's target (*G1* = 3, *G2* = −52 at 30 dB).

Read chain with two readers
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``read_chain --readers 2`` reads both words of each line. Reader 1 passes
through a conditioning unit of its own on the same rows, timing recovery
takes both readers, the equalizer sums both readers' taps, and the engines
get both readers' kept samples and taps. The erasure flag of a baud sample at
the equalizer is the OR of both readers' flags, as the slot store
specification gives it, so a codeword bit counts once in ``ERASE_STAT`` when
either reader flagged it. With ``--readers 1`` the tool reads only the first
word of each line.

Reader 0 alone
~~~~~~~~~~~~~~

A sector that "reader 0 alone" fails is read in the same TDMR build from the
same sample file on a set whose reader 1 taps are all zero and whose reader 0
taps, target and detector weight come from ``tdmr_eq_fit.py --alone``.
Timing recovery runs on reader 0 in both cases. The combined case uses the
joint fit on another set. ``rt_tdmr_combine`` requires that the model
decodes the sector on the combined set and fails it on the reader 0 set, and
both gain tests require that ``read_chain --readers 1`` gives the same status
beat as ``read_chain --readers 2`` on the reader 0 set.

Top-level tests
~~~~~~~~~~~~~~~

The TDMR tests run in the ``tdmr`` configuration and are registered in
``dv/mk/tdmr.mk``. They use the round-trip tasks for the zone set, the code
and the write, and the environment ``rt_tdmr_env`` (``dv/tb/top/``, as
``td``) for the rest. It renders both readers with the channel options of
``TDMR_CHANNEL`` (commas for spaces), programs row 0 of a set from the
generator's zone file so that ``READER_DELAY`` matches the rendered delay,
plays both readers' words with the read gates, and runs
``read_chain --readers 2`` on the gates of the file with the programmed rows
and the reset lead of the run. Every record's status beat must equal the
model's in status, LDPC iterations, global iterations and corrected bits,
and in error energy where the model knows it. A record with status ``OK``
must also carry the written payload.

.. list-table::
   :header-rows: 1

   * - Target
     - Contents
   * - ``make test-rt_tdmr_write_read``
     - Both codes at a ratio of 1.5 (reader delays 1.25 and 2.5 samples), then
       the 23 x 152 code at 1.02 with reader 1 ahead by 0.75 samples, at
       30 dB with offsets of ±0.15 pitch and a side reading of 0.05
   * - ``make test-rt_tdmr_switch``
     - One sector read by two gates 80 cycles apart, on a set at 1.5 with a
       delay of 1.5 samples and then on a set at 1.02 with −1.0, both compared
       with the model
   * - ``make test-rt_tdmr_reset``
     - Reset 3,000 cycles into a read gate while both readers' words go on.
       The gate that is still high after reset is refused (``GATE_REFUSED``
       alone) and no record follows. The code is reloaded and the sector is
       read again, compared with the model
   * - ``make test-rt_tdmr_gain``
     - The 23 x 152 code at 1.02, 19.5 dB, offsets of ±0.1 pitch, no side
       reading, channel seed 1, read on the combined set and on the reader 0
       set. Each record must equal the model, and a record that the model
       decodes must carry the payload
   * - ``make test-rt_tdmr_combine``
     - The same sector at channel seed 2. The sector must be ``OK`` on the
       combined set and fail on the reader 0 set, in the RTL and in the model
   * - ``make test-rt_tdmr_erase``
     - One sector at 1.5 with the drop-out and asperity detectors on, read
       four times with a drop-out and an asperity on reader 0, on reader 1,
       on both, and the drop-out on reader 0 with the asperity on reader 1.
       Every record and every ``ERASE_STAT`` entry must equal the model
   * - ``make test-rt_tdmr_adapt``
     - Six back-to-back sectors at 1.02 in one file, from reader 0's taps
       scaled by 0.7 and a target moved by (−16, 16), with equalizer and
       detector adaptation on from the second gate. Every record and the
       working copy of every adaptive row after each gate must equal the model
   * - ``make test-rt_tdmr_servo``
     - A servo gate between two read gates of one sector, with another wedge
       (another track and sector) under reader 1. Both records must equal the
       model and the servo frame must equal the servo model of reader 0's
       wedge word for word

The first gain case (channel seed 1) was chosen with the model's earlier
three-window acquisition. With the six-window estimator the model fails that
sector with both readers too (``ITER`` after 20 iterations), so
``rt_tdmr_gain`` keeps the case as a comparison with the model and requires
no gain. The combining case of ``rt_tdmr_combine`` was chosen by
``make tdmr-gain-search``, which runs the model alone on the sector that the
test writes (the write path model gives the same bits). It reads every point
of a grid of SNR (19.5, 20 and 20.5 dB) and channel seed (1 to 8) on the
combined set with two readers and on the reader 0 set with two readers and
with one. A point qualifies when the combined set gives ``OK`` in at most 5
iterations and the reader 0 set gives ``ITER`` in both runs. The lowest
qualifying SNR is taken, then the lowest seed. The rule and the grid are
written in ``dv/mk/tdmr.mk`` and were fixed before any RTL run of the case.

.. list-table:: Model results of the gain search (status and iterations)
   :header-rows: 1

   * - SNR
     - Combined set, seeds 1 to 8
     - Reader 0 set, seeds 1 to 8
   * - 19.5 dB
     - ITER, OK 3, ITER, OK 3, OK 3, ITER, OK 3, OK 3
     - ITER, ITER, ITER, ITER, OK 13, ITER, ITER, ITER
   * - 20 dB
     - ITER, OK 3, ITER, OK 3, OK 2, ITER, OK 2, ITER
     - ITER, OK 6, ITER, OK 8, OK 6, ITER, OK 5, ITER
   * - 20.5 dB
     - OK 2, OK 2, OK 3, OK 2, OK 2, ITER, OK 2, OK 2
     - OK 5, OK 5, OK 5, OK 5, OK 4, ITER, OK 4, OK 4

Seed 2 at 19.5 dB is taken. The one-reader and two-reader runs of the reader
0 set agree at every point. Timing recovery runs on reader 0 in both sets, so
the gain shown is that of the equalizer and the detector. Note that seeds 1,
3 and 6 fail on the combined set at 19.5 dB while their neighbours decode in
3 iterations, and seed 6 still fails at 20.5 dB.

The results below were measured with ``make test-NAME JOBS=2 VJOBS=2`` on
the full build of the ``tdmr`` configuration at simulator seed 1. Each run
took 20 to 68 s of simulator wall time. The model compares energy only where
it knows the equalizer's history, which in these runs is the second gate of
``rt_tdmr_switch`` and of ``rt_tdmr_servo`` and every gate of
``rt_tdmr_adapt`` after the first. Every other gate is the first that the
model runs after its reset, so its energy is not compared.

.. list-table:: Results of the TDMR tests
   :header-rows: 1

   * - Target
     - Cycles simulated
     - Result
   * - ``make test-rt_tdmr_write_read``
     - 61,157
     - Pass. Three records ``OK`` with their payloads, each status beat
       equal to the model (2 iterations, 19, 44 and 10 corrected bits)
   * - ``make test-rt_tdmr_switch``
     - 29,070
     - Pass. Both records ``OK`` and equal to the model, the second with its
       energy (521)
   * - ``make test-rt_tdmr_reset``
     - 37,400
     - Pass. ``GATE_REFUSED`` alone after the reset, no record, then the
       sector ``OK`` and equal to the model
   * - ``make test-rt_tdmr_gain``
     - 47,029
     - Pass. Combined set ``ITER`` after 20 iterations with 959 corrected
       bits, reader 0 set ``ITER`` after 20 with 1,115, both equal to the
       model (the reader 0 set with one and with two readers)
   * - ``make test-rt_tdmr_combine``
     - 36,912
     - Pass. Combined set ``OK`` in 3 iterations with 284 corrected bits and
       the payload. Reader 0 set ``ITER`` after 20 iterations with 948
       corrected bits and 318 of 512 data beats wrong, equal to the model
       with one and with two readers
   * - ``make test-rt_tdmr_erase``
     - 51,856
     - Pass. Four records ``OK`` in 2 iterations with their payloads. Erased
       bits 236 (events on reader 0), 236 (reader 1), 243 (both) and 241
       (drop-out on reader 0, asperity on reader 1), each record and
       ``ERASE_STAT`` entry equal to the model
   * - ``make test-rt_tdmr_adapt``
     - 81,291
     - Pass. The model's energy falls from 691 to 493 over the run and 70
       adapted rows are written back. Records ``ITER``, ``OK``, ``OK``,
       ``ITER``, ``ITER``, ``OK`` (13, 2 and 2 iterations for the ``OK``
       ones), all equal to the model with their energies, and 84 rows of the
       working copy equal to the model
   * - ``make test-rt_tdmr_servo``
     - 32,092
     - Pass. Both records ``OK`` (12 and 20 corrected bits) with the payload
       and equal to the model. One frame, track 1234 and sector 17, equal to
       the servo model of reader 0's wedge word for word

Note that in ``rt_tdmr_adapt`` the model itself leaves three of the six
sectors ``ITER`` at 30 dB, two of them after the adapted taps have brought
the energy down, so the run shows that the RTL follows the model and not that
adaptation from mistuned taps decodes every sector. The SNR of 30 dB was
taken after model runs of the same six sectors at 22 dB (five ``ITER``, one
``NOSYNC``) and at 25 and 26 dB (four ``ITER``, one ``OK``, one
``NOSYNC``). At 22 dB the same sectors
fail on the fitted taps with adaptation off too, all but the first. In a
model probe of the second sector at 22 dB, channel seeds 4500, 4502, 4503 and
4504 all decode with both readers on the track centre, while seeds 4500 and
4502 fail with offsets of ±0.15 pitch and no side reading, so the losses come
from the channel and not from adaptation.

The losses at 30 dB point to timing recovery, which runs on reader 0 alone,
although no slip was observed directly because the model gives no phase trace.
With offsets of +0.15 and −0.15 pitch and a side reading of 0.05, reader 0
reads track +1 at 0.20 against 0.85 of its own track. The model was run on
the test's six sectors, rebuilt from the write path model and the channel
generator with the test's settings, from the fitted rows with adaptation off.
Sectors 3 and 4 then fail and sector 5 finds no sync mark, so adaptation does
not cause the losses. With no side reading, or with both readers on the track
centre, every sector decodes with at most one corrected bit. With the side
reading moved onto reader 1 alone (offsets 0 and −0.15) every sector decodes,
and adaptation from the test's mistuned taps decodes every sector from the
second on. With it on reader 0 alone (offsets +0.15 and 0) sectors 3 and 4
fail although the equalizer has a clean reader 1. On the test's channel with
the fitted rows, the two failed sectors end with 710 and 801 corrected bits
and energies of 568 and 636, against 14 to 22 bits and about 460 for the
decoded ones. Gate 0 is read with the mistuned taps before adaptation
is enabled, so it fails in every one of these runs.

Servo model
-----------

The servo model (``dv/model/src/servo_demod.c``, ``mk_model_servo.h``)
follows the servo specification and the servo rows of the zone tables. It
demodulates one gate at a time from its words (phase pick, boundary samples,
mark search, two-state Viterbi, burst DFTs, ten-step CORDIC magnitude,
normalization by the 256-entry reciprocal table) and packs the six stream
words. It reads the burst window offsets and ``BURST_LEN`` from the 10-bit and
8-bit fields of row 29, and it offers a frame when word *L* + 32 is at the
servo input. ``mks_stream`` runs the two-frame FIFO and the
output register cycle by cycle for a given ready pattern, with the drop rule
and the two-cycle latency of the specification. ``mks_exact_ratios`` gives
the burst ratios from an exact floating-point DFT of the same samples, for
comparison only.

``servo_vectors <prefix> [always|hold=CYCLE|random]`` reads the ``.samples``,
``.truth`` and ``.zone`` files of ``dv/gen/servo.py`` and writes
``<prefix>.expect``: each gate's outcome, every frame that leaves with the
cycle of its first word, and the drop, miss and truncation counts. Cycle 0 is
the reset rise and the gate lag is zero, as in the unit testbench. Gate *f*
has set *f* mod 16 and tag 0x5000 + *f*. With random ready the tool gives no
cycles and refuses frames offered less than 64 cycles apart, so no drop can
depend on the ready pattern.

``make test-servo_model_<case>`` runs the unit testbench against the tool's
expectations for eleven generator cases (track and sector numbers at their
range ends, offsets across the track, Viterbi errors, missed marks and a short
gate, a held stream, cell rate drift, mark errors, low SNR, a weak signal,
gate ends at *m*, *m* + 1, *L* and *L* + 1, and twenty random wedges). All
eleven pass with the 132-cell bursts and 128-word windows of
``dv/gen/servo.py``. The held stream of ``servo_model_full`` is released in
cycle 3,900, so three of its eight frames are dropped. At the top, ``make test-rt_servo`` compares its
servo frame word for word with ``servo_chain_vectors`` and passes with this
model.

Recovery model
--------------

The recovery unit and the scheduler's recovery jobs are part of ``be_run``
(``dv/model/src/be_sched.c``), written from the recovery and scheduler
specifications and the interface description. You give the run a list of
``RCMD`` writes, each with its cycle, slot, operation, ``SET_*`` bits and the
slot's settings registers as they stand at the write. The run returns the
outcome code of every command and one result per accepted re-decode.

.. list-table::
   :header-rows: 1

   * - Function or tool
     - Purpose
   * - ``be_job_area``
     - The buffer's parameter area after a command: every field whose
       ``SET_*`` bit is set is taken from the settings, the others keep the
       value of the previous command or of the line pass
   * - ``be_job_request_offset``
     - Cycles from the start *q* of an area rewrite to ``o_rjob_request``:
       1 with no bit set, 3 for ``SET_FIR`` alone, 5 for word 0 alone and 7
       for both
   * - ``be_run`` with ``rec_cmd`` and ``rec_result``
     - Handovers, commands, rewrites, job requests, dispatches, aborts,
       completions, result records on the read stream and releases, cycle
       by cycle
   * - ``backend_run`` ``rec`` lines
     - Commands in a run file, with ``expect_rec`` for the number of results,
       the least number of dispatches and of aborts
   * - ``read_chain --rec-jobs FILE PREFIX``
     - Re-decodes a gate's kept samples for each line of ``FILE`` (``job
       GATE SET_BITS ITER_LIMIT GLOBAL_LIMIT ERASE_MODE ERASE_START
       ERASE_LENGTH G1 G2 TAPS``, the 32 taps as 96 hex digits with tap 0
       of reader 0 lowest), prints ``rec job`` lines with the status,
       iterations, global iterations, corrected bits and engine cycles, and
       writes the 512 descrambled data words of a result with data to
       ``PREFIX<N>.data``

A handover in cycle *t* at the scheduler reaches the lowest empty slot in
*t* + 1, and the slot is held from *t* + 2. A command is decided from the
slot's state in its cycle: ``EMPTY``, then ``BUSY``, then ``CODE`` and then
``OP``. An accepted release empties the slot, and the scheduler frees the
buffer from the release in the next cycle. An accepted re-decode starts its
area rewrite in the next cycle, or when the other slot's rewrite raises its
request, the lower slot first. The scheduler keeps the request as a pending
job while the buffer belongs to recovery. A pending job is dispatched to the
lowest idle engine from the kept samples, with the job's area and with every
global iteration granted, in a cycle with no force-end and no ready record
whose deadline has not expired. In a cycle in which such a record waits, no
engine is idle and none is aborting, the lowest engine on a job is aborted,
its buffer returns to recovery with the job still pending, and the engine is
busy until its ``o_abort_done``. A completion moves the slot to ``RESULT``
two cycles later. Jobs are left out of the pool's busy count and of the
engines' cycle counts.

The job's status is ``OK`` when its last decoder run converged and ``ITER``
otherwise, the iterations are summed over its runs and saturate at 255, and
the global iterations are the runs less one. ``read_chain`` checks the CRC
of a converged job, so a failing CRC gives ``CRC`` with data, and it counts
the corrected bits against the first-pass signs of the line pass, or gives
zero for a result without data, as the interface description states.

Where the specifications leave a case open, the model takes the following
reading.

.. list-table::
   :header-rows: 1

   * - Case
     - Reading in the model
   * - Start of a result record
     - Only when no record is in the ring, no commit runs and no gate is
       open (up to ``gate_last``, or up to the line end when that is not
       given). This is at least as strict as the interface description
   * - Two results waiting
     - The earlier completion goes first, the lower slot on a tie
   * - A normal commit started while a result is on the stream
     - Its first beat waits until the result's status beat is queued
   * - Settings written while a slot is in ``SETUP``
     - Not modelled. The area takes the settings of the command's cycle
   * - A job on a sector of a ``backend_run`` file that has no kept samples
     - The engine decodes the slot LLRs without global iterations in place
       of a dispatch from samples
   * - A force-end in the cycle of a job abort
     - The abort still takes place, because the specification names no
       exception

``make test-model_rec`` runs ``dv/tests/cases/backend/recovery.run``: two
sectors at 3.3 dB fail to recovery, a command to the empty slot 1 is refused
with ``EMPTY``, both slots are commanded in cycles 9,000 and 9,001 while
twelve sectors arrive 1,500 cycles apart, and a repeated command and an
``OP`` of 0 are refused with ``BUSY``. Both jobs are aborted once for a
ready sector and run again, and both results leave after the last normal
record. A release, a re-decode of the released slot (``EMPTY``) and a
re-decode of slot 1 with no ``SET_*`` bit follow. The test fails unless the
outcomes and the request cycles (9,006, 9,011 and 40,004) are those that the
rules above give, no result is on the stream while a gate is open, and the
run ends with three results, at least four dispatches and one abort. The run
without commands of ``make test-model_be`` and of the scheduler replays
gives the same output as before the recovery model.

Recovery tests at the top
~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/tb/top/rec_env.sv`` holds the setup that the recovery tests share: the
starved set, the starved sector, the record reader, commands and a copy of
each slot's settings registers as the test writes them. After each accepted
re-decode it runs ``read_chain --rec-jobs`` on the played gate with every
job since the handover, and each result record must then equal the model's
job in status, LDPC iterations, global iterations, corrected bits and every
data beat. The model is run with the reset lead at which the held copy was
played, so its first-pass signs are those of the line pass. ``make
test-rec_redecode`` compares its four results,
``make test-rec_b2b`` its two results (one model job for each slot, because
the two held copies were played at different leads) and ``make
test-rec_reset`` the result after the reset. Each line record of the starved
sector is compared with the model's first pass of the same gate in status,
LDPC iterations and corrected bits, and each normal record of ``rec_b2b``
with the model's status and corrected bits of its gate, besides the written
payload and the gate order.

The tests do not check the cycle in which a result leaves. The interface
description states when a result may start (no gate open, no sector on its
way to the stream, no record waiting) but not how many cycles after the
job's completion it starts, so no cycle can be derived from the
specifications.

``make test-rt_tdmr_rec_redecode`` runs the same starved sector on the TDMR
build with both readers rendered (``--cross 0.15 -0.15 --iti 0.05``, reader 1
lagging by 1.25 samples, 27 dB, channel seed 7,301) and the model run with
``--readers 2``. Timing recovery of the starved set runs on both readers with
the tracking and acquisition gains that the zone description recommends for
a ratio of 1.5, ``KP``, ``KI``, ``KP_ACQ`` and ``KI_ACQ`` one step higher.
The line decode must fail with one LDPC iteration. Slot 0 is then re-decoded
with the line pass's area, with reader 0's taps zero and reader 1's taps and
the target from the fit to reader 0 alone (``tdmr_eq_fit.py --alone``), and
with the same taps on reader 0 and reader 1's taps zero. Every result must
equal the model and carry the payload, and the model must decode each of
them, so that each reader's kept samples alone decide a result. The SNR was
chosen with the model on a sector of the same rate and channel before the
test first ran: at 23 dB none of the three jobs decoded, and at 27 dB the
line decode fails and all three jobs decode in two iterations. With timing
recovery on reader 0 alone and the gains of the round-trip rows, the
redesigned loop left the re-decode from both readers ``ITER`` after 20
iterations. ``make tdmr-rec-search`` checks the case on the model with both
readers driving timing (see the testbench description) and keeps it. The results
below were measured on the same builds as those of `Two-reader and
weight-adapting runs`_.

.. list-table:: Results of the recovery tests at the top
   :header-rows: 1

   * - Target
     - Cycles simulated
     - Result
   * - ``make test-rec_redecode``
     - 77,855
     - Pass. Line record ``ITER`` with 17 corrected bits, four results equal
       to the model: three ``OK`` with 17 corrected bits and the zero-tap
       result ``ITER`` with none
   * - ``make test-rec_b2b``
     - 98,107
     - Pass. Six normal records and both results equal to the model, one job
       abort
   * - ``make test-rec_reset``
     - 83,085
     - Pass. The result after the reset equal to the model (17 corrected
       bits)
   * - ``make test-rt_tdmr_rec_redecode``
     - 62,120
     - Pass. Line record ``ITER`` with 8 corrected bits, then both readers
       ``OK`` in 2 iterations, reader 1 alone in 2 and reader 0 alone in 3,
       all with 8 corrected bits and equal to the model

Erased-bit count
~~~~~~~~~~~~~~~~

``read_chain`` prints ``erase gate G tag T count N`` for every gate whose
pad beat passed framing: the number of codeword bits ahead of the pad beat
whose erasure flag is set on the beat that framing hands to the line
detector, saturated at 32,767. A replaced sync candidate starts the count
again, because the gate's beats restart with its first beat.

``make test-rt_erase_stat`` reads a sector with a drop-out of 150 bits and an
asperity of 60 bits inside its codeword and a clean sector, and compares
each ``ERASE_STAT`` entry (``VALID``, tag, count) with ``read_chain`` on the
same samples and rows. It checks ``ERASE_LEVEL``, ``ERASE_READY`` in
``IRQ_STATUS``, a read of the empty FIFO, a write to ``ERASE_LEVEL``, that a
gate falling inside the codeword makes no entry, that seventeen sectors
without a read leave 16 entries in gate order and set ``ERASE_OVERFLOW``, and
that reset empties the FIFO. It passes with the erasure FIFO of the register
block, the model counting 241 erased bits in the sector with events and none
in the clean one.

