.. _zone-eq:

Equalizer (rows 4 to 8)
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Row
     - Bits
     - Field
     - Format
   * - 7
     - 7:0
     - ``G1``, target tap 1
     - Q1.6 two's complement
   * - 7
     - 15:8
     - ``G2``, target tap 2
     - Q1.6 two's complement

The tap rows and the control row are not yet specified.
