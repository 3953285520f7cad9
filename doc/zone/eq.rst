.. _zone-eq:

Equalizer (rows 4 to 8)
~~~~~~~~~~~~~~~~~~~~~~~

Not yet specified.

