.. _zone-frame:

Framing and sector format (rows 2 and 3)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Not yet specified.

