.. _zone-det:

Detector (rows 12 to 22)
~~~~~~~~~~~~~~~~~~~~~~~~

Not yet specified.

