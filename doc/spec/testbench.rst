Testbenches
===========

Top-level harness
-----------------

``mk_tb_harness`` (``dv/tb/top/``) instantiates ``mk_channel`` with its
parameters, drives every input pin and records the outputs. A top-level test
is a module that instantiates it as ``h`` and calls its tasks hierarchically
from one ``initial`` block. List ``-f dv/tb/top/mk_tb_top.f`` and the test
file in the test's ``.f``, and pass ``--timescale 1ns/1ps`` as the extra
Verilator flag when you register the test with ``vtest``. The package
``mk_tb_pkg`` holds the code class ``mk_tb_code``.

The harness drives inputs with non-blocking assignments at the rising clock
edge, so the DUT sees a value during the cycle that begins at that edge, and
it samples outputs at the falling edge. ``h.cycle`` counts rising edges and
is read at a falling edge. Assertions are switched on after the first reset
edge, because nothing holds a defined value before it.

.. list-table:: Harness tasks and state
   :header-rows: 1

   * - Name
     - Use
   * - ``reset(cycles)``
     - Holds ``i_rst_n`` low for ``cycles`` cycles and returns in the cycle
       reset rises, so the next access or gate starts in the first cycle
       after reset
   * - ``apb_write(addr, data, err, strb)``, ``apb_read(addr, data, err)``
     - One APB4 access, failing the test unless it has exactly one wait
       state, returning ``o_pslverr`` in ``err``
   * - ``write_ok``, ``write_err``, ``read_ok``, ``read_err``,
       ``read_expect(addr, value, mask)``
     - Accesses that fail the test on the wrong response or data
   * - ``load_code(code, status)``
     - Loads an ``mk_tb_code`` (``LOAD``, ``CODE_SHAPE``, both lists,
       ``COMMIT``) and returns ``CODE_STATUS`` after the checks
   * - ``mk_tb_code.read(base)``
     - Reads ``<base>.txt``, ``<base>_dec.hex`` and ``<base>_enc.hex`` from
       ``dv/tests/cases/codes``
   * - ``gate_rise(kind, set, tag)``, ``gate_fall(kind)``,
       ``gate_pulse(kind, set, tag, length)``
     - Gate levels (``h.GATE_READ``, ``h.GATE_WRITE``, ``h.GATE_SERVO``).
       ``last_rise_cycle`` is the cycle of the rising edge and
       ``last_fall_cycle`` the first cycle the gate is low again. Set and tag
       are inverted after the edge cycle, because they are sampled only there.
   * - ``ws_send(tag, beats, mode, period, seed)``
     - Sends one packet with ``tdata`` from ``beats``, ``tuser`` = ``tag`` on
       the first beat and ``tlast`` on the last. Mode 0 sends back to back,
       mode 1 leaves a gap before a beat with probability 1/4 from an LCG on
       ``seed``, and mode 2 leaves a gap before every ``period``-th beat.
   * - ``ws_auto``
     - When set, the harness sends one packet of 512 counting beats for every
       accepted, ignored or refused write gate
   * - ``wait_write_idle(limit)``
     - Waits until the write path and the automatic packets are done
   * - ``wr_log``
     - Every cycle with ``o_wr_enable`` high or ``o_wr_count`` not zero, with
       its cycle, bits, count and precompensation codes
   * - ``rs_ready_mode``, ``rs_ready_period``, ``rs_ready_seed``, ``rs_log``
     - ``i_rs_tready`` always high (0), random from an LCG (1), or high one
       cycle in ``rs_ready_period`` (2), and every read-stream beat taken
   * - ``adc_load(path)``
     - Queues ADC words from a text file with one line per cycle of
       ``READERS`` x 8 signed decimal samples, reader 0 lane 0 first. Each
       cycle drives the next word, and zeros once the queue is empty.
   * - ``watchdog_limit``, ``+watchdog=N``
     - Fails the test when ``h.cycle`` reaches the limit (200,000 by default)
   * - ``note(text)``, ``fail(text)``
     - Progress line with the cycle, and ``$fatal`` with the cycle

The harness also asserts the AXI4-Stream rule on the read stream.
