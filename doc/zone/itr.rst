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
     - ``KP``, phase gain 2\ :sup:`−KP` samples per error unit
     - Unsigned
   * - 57:53
     - ``KI``, frequency gain 2\ :sup:`−KI` samples per bit per error unit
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
     - ``READER_DELAY``, reader 1 sampling delay behind reader 0, in samples
     - Q3.5 two's complement

The write path uses ``RATIO`` as well, so a sector is written and read at the
same nominal bit rate. Software must write ``PRE_FREQ`` to match ``RATIO``,
rounded to nearest, because the channel has no divider. The recommended gains
are ``KP`` = 12 and ``KI`` = 20 below a ratio of 1.35, and 11 and 19 from 1.35
up, with ``HANDOVER`` = 48, ``TAP`` = −25 and
``THRESHOLD`` = 18 for a conditioned signal whose isolated transition peaks
at 96.
