.. _zone-back:

Back end (rows 24 and 25)
~~~~~~~~~~~~~~~~~~~~~~~~~

Not yet specified.

