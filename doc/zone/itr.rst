.. _zone-itr:

Timing recovery (row 0)
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Format
   * - 23:0
     - ``RATIO``, nominal ADC samples per bit, 1.02 to 2.4
     - Unsigned Q2.22
   * - 47:24
     - ``PRE_FREQ``, preamble frequency 1 / (4 · ``RATIO``) in turns per sample
     - Unsigned Q0.24
   * - 52:48
     - ``KP``, phase gain exponent, gain (4 + ``KP_FRAC``) · 2\ :sup:`−KP−2`
       samples per error unit
     - Unsigned
   * - 57:53
     - ``KI``, frequency gain exponent, gain (4 + ``KI_FRAC``) ·
       2\ :sup:`−KI−2` samples per bit per error unit
     - Unsigned
   * - 64:58
     - ``HANDOVER``, bit count from the gate at which tracking may start
     - Unsigned
   * - 72:65
     - ``TAP``, outer taps of the short equalizer
     - Q1.6 two's complement
   * - 80:73
     - ``THRESHOLD``, slicer threshold of the short equalizer output
     - Unsigned
   * - 88:81
     - ``READER_DELAY``, reader 1 sampling delay behind reader 0
     - Two's complement, LSB 1/32 sample
   * - 90:89
     - ``KP_FRAC``, phase gain mantissa
     - Unsigned
   * - 92:91
     - ``KI_FRAC``, frequency gain mantissa
     - Unsigned
   * - 93
     - ``BOTH_READERS``, estimator and tracking loop use both readers
       (two-reader build only)
     - Flag
   * - 98:94
     - ``KP_ACQ``, phase gain exponent during acquisition
     - Unsigned
   * - 103:99
     - ``KI_ACQ``, frequency gain exponent during acquisition
     - Unsigned
   * - 105:104
     - ``KP_ACQ_FRAC``, phase gain mantissa during acquisition
     - Unsigned
   * - 107:106
     - ``KI_ACQ_FRAC``, frequency gain mantissa during acquisition
     - Unsigned
   * - 115:108
     - ``ACQ_LEN``, length of acquisition from the step, in units of 8 bits
     - Unsigned
   * - 118:116
     - ``WEIGHT0``, reader 0's weight in the combined stream of the short
       path, in quarters, values above 4 taken as 4 (two-reader build only)
     - Unsigned
   * - 121:119
     - ``WEIGHT1``, reader 1's weight in the same stream
     - Unsigned

The write path uses ``RATIO`` as well, so a sector is written and read at the
same nominal bit rate. Software must write ``PRE_FREQ`` to match ``RATIO``,
rounded to nearest, because the channel has no divider. Bits 127:122 are
reserved and must be written as 0. With both ``FRAC`` fields at 0 the gains
are 2\ :sup:`−KP` and 2\ :sup:`−KI`. The acquisition gains have the same
form as the tracking gains. They apply to the windows laid after the combined
step, for the first 8 · ``ACQ_LEN`` bits counted from the first bit of the
window that took the step (see the timing recovery specification,
"Acquisition gains"). ``ACQ_LEN`` = 0 turns them off, so the tracking gains
apply throughout. The recommended values are below, with ``HANDOVER`` = 48,
``TAP`` = −25 and ``THRESHOLD`` = 18 for a conditioned signal whose isolated
transition peaks at 96.

.. list-table::
   :header-rows: 1

   * - Ratio
     - ``KP``, ``KP_FRAC``
     - ``KI``, ``KI_FRAC``
     - ``KP_ACQ``, ``KP_ACQ_FRAC``
     - ``KI_ACQ``, ``KI_ACQ_FRAC``
     - ``ACQ_LEN``
   * - Below 1.35
     - 12, 1 (2\ :sup:`−11.68`)
     - 21, 3 (2\ :sup:`−20.19`)
     - 12, 3 (2\ :sup:`−11.19`)
     - 19, 3 (2\ :sup:`−18.19`)
     - 16 (128 bits)
   * - 1.35 and up
     - 12, 2 (2\ :sup:`−11.42`)
     - 20, 2 (2\ :sup:`−19.42`)
     - 11, 2 (2\ :sup:`−10.42`)
     - 19, 3 (2\ :sup:`−18.19`)
     - 32 (256 bits)

With ``BOTH_READERS`` = 1 the detector sums the terms of both readers, which
doubles the loop gain, so ``KP``, ``KI``, ``KP_ACQ`` and ``KI_ACQ`` are set one
higher than in the table to keep the same loop. The two-reader figures in the timing
specification use that setting. With ``WEIGHT0`` or ``WEIGHT1`` nonzero the
short path takes one weighted stream of both readers instead of summing their
terms (see the timing recovery specification, "Tracking"). Both weights at 4
with ``THRESHOLD`` = 36 and the same raised exponents keep that loop's gain,
and the timing recovery specification ("Two-reader acquisition") gives its
figures. With both weights at 0 the terms are summed as before.
