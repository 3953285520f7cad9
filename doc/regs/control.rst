Control and status registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Not yet specified.

