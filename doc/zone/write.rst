.. _zone-write:

Write path (rows 26 and 27)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Not yet specified.

