Write status
~~~~~~~~~~~~

Not yet specified.

