.. _zone-cond:

Conditioning (row 1)
~~~~~~~~~~~~~~~~~~~~

Not yet specified.

