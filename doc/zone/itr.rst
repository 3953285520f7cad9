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

The write path uses ``RATIO`` as well, so a sector is written and read at the
same nominal bit rate. The loop fields are not yet specified.
