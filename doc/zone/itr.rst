.. _zone-itr:

Timing recovery (row 0)
~~~~~~~~~~~~~~~~~~~~~~~

Not yet specified.

