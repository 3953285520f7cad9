Testbenches
===========

Top-level harness
-----------------

``mk_tb_harness`` (``dv/tb/top/``) instantiates ``mk_channel`` with its
parameters, drives every input pin and records the outputs. The top module
``mk_tb_top`` holds one harness as ``h`` and the shared environments
``rt_env`` (as ``rt``) and ``write_env`` (as ``wr``). Every top-level test is
a module of its own that is bound into ``mk_tb_top`` and reaches these
instances by their names, so one Verilator build of a configuration holds
every test, and the simulator runs the test that ``+test=NAME`` selects. The
package ``mk_tb_pkg`` holds the code class ``mk_tb_code`` and the gate kinds.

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

The harness also asserts the AXI4-Stream rule on the read stream, and it
fails the simulation when ``+test`` is missing or names no test of the build.

Adding a top-level test
-----------------------

A test named ``NAME`` is one file, ``dv/tb/top/tests/NAME_tb.sv``, holding
the module ``NAME_tb``. It ends with a bind line after ``endmodule``, and it
registers itself with the harness at time zero. Nothing happens in the module
until the harness reports it selected, so every ``initial`` block waits on
``active`` and every monitor is qualified with it:

.. code-block:: systemverilog

   module rt_example_tb;
     import mk_pkg::*;

     bit active = 1'b0;
     initial begin
       active = h.selected("rt_example");
       if (active) rt.active = 1'b1;
     end

     always @(negedge h.clk iff active) begin
       // checks that run in every cycle
     end

     initial begin
       wait (active);
       h.reset(8);
       // stimulus and checks
       h.note("rt_example: PASS");
       $finish;
     end

   endmodule

   bind mk_tb_top rt_example_tb test_rt_example ();

Set ``rt.active`` or ``wr.active`` only when your test uses that environment,
because it switches on the environment's own monitors and plusarg checks.

You register the test in a fragment under ``dv/mk/`` with
``$(eval $(call toptest,NAME,CONFIG,ARGS))``. ``CONFIG`` names the
configuration, and ``ARGS`` are the plusargs of the run. A rule such as
``build-NAME: $(BUILD)/NAME/input.txt`` adds a file that the test reads from
its own folder. ``make test-NAME`` builds the configuration once into
``$(BUILD)/top_CONFIG`` (or finds it up to date) and runs the test in
``$(BUILD)/NAME``, so tests of one build can run side by side. ``make test``
builds every configuration that a test uses before it starts any test.

.. list-table:: Configurations
   :header-rows: 1

   * - Configuration
     - Parameters of ``mk_tb_top``
     - Build folder
   * - ``sr``
     - Defaults: ``READERS`` 1, ``ENGINES`` 2, ``SLOTS`` 8,
       ``RECOVERY_SLOTS`` 2, ``Z`` 256
     - ``$(BUILD)/top_sr``
   * - ``tdmr``
     - ``READERS`` 2
     - ``$(BUILD)/top_tdmr``
   * - ``e4s16``
     - ``ENGINES`` 4, ``SLOTS`` 16
     - ``$(BUILD)/top_e4s16``
   * - ``e1s4``
     - ``ENGINES`` 1, ``SLOTS`` 4
     - ``$(BUILD)/top_e1s4``

For a new parameter set, add its name to ``TOP_CONFIGS`` in the Makefile and
its overrides to ``TOP_P_<config>``. Add one only when no existing configuration
can run the test, because each costs a full build of the channel. A
configuration with ``TOP_SV_<config>`` compiles only the test files listed
there, and those files are left out of every other configuration. Every other
test file is compiled into ``sr`` and ``tdmr``, so such a test must compile for
both, even where it runs in one only. ``rt_env`` assumes one reader.

The write-side build (``$(BUILD)/top_wside``, ``dv/mk/wside.mk``) compiles
``mk_tb_top`` with the SR parameters, but with the idle read path of
``dv/tb/wside/mk_read_path.sv`` in place of the real one, and holds only the
tests in ``WSIDE_TESTS``. It builds and runs in a small part of the time of
``sr``, so the mutant rows of the write path and the registers run their
tests there first. The idle read path starts nothing on a read or servo gate,
keeps its streams and events low and answers a recovery region access with an
error, so a test that needs any of these cannot run in it. Each
test keeps its run in ``sr``, and its write-side run is registered as
``wside_NAME`` (for example ``make test-wside_write_drop``).

.. list-table:: Write-side tests
   :header-rows: 1

   * - Test
     - Runs
   * - ``wside_write_basic``, ``wside_write_errors``, ``wside_write_random``,
       ``wside_write_drop``
     - The write tests of the same name, compared with the write path model
   * - ``wside_top_loader``
     - ``top_loader``, the code loader checks, refusals and resets

The top-level tests include two shared pieces from ``dv/tb/top``:
``rt_record.svh`` finds a record's beats on the read stream for ``rt_env``
and ``rt_tdmr_env``, and ``model_result.svh`` reads the model's gate lines
and hex-word files. ``adapt_follow.svh`` holds the per-gate working-copy
check of the adaptation runs. ``mk_tb_top.f`` adds ``+incdir+dv/tb/top``,
because Verilator does not search the including file's folder.

Unit tests registered with ``vtest`` that have the same top module, file list
and flags share one build in ``$(BUILD)/vbuild``, and each runs in its own
``$(BUILD)/NAME``.

Continuous integration
----------------------

``make ci`` runs four stages side by side and fails when any of them fails.
The top-level configurations gate the longest tests, so the test stage runs
at normal priority and the others at a lower one (``nice``).

.. list-table:: Stages of make ci
   :header-rows: 1

   * - Stage
     - Target
     - Priority
     - Jobs
   * - lint
     - ``make lint``
     - nice 10
     - ``nproc``
   * - elab
     - ``make elab``
     - nice 5
     - one build at a time
   * - formal
     - ``make formal``
     - nice 5
     - ``nproc`` proofs
   * - test
     - ``make test`` with the mutants
     - normal, unit and write-side tests at nice 10
     - ``nproc`` slots, plus one per top-level configuration

Inside ``make test`` the ``sr`` and ``tdmr`` configurations start first.
Each compiles ``TEST_TOP_VJOBS`` files at a time (``nproc`` by default) in a
slot of its own, outside the jobserver of ``make test``, so the unit builds
and the test data of the top-level tests cannot hold it back. The test data
of the top-level tests is queued next, then the unit builds and the mutants
that wait for them, then the unit tests, because ``make`` starts runnable
jobs in the order of its goals. The tests in ``TEST_FIRST`` start as soon as their
configuration is built, because they run longest, and the other top-level
tests follow. The mutants start once every unit build and the write-side
build are done, so that the copies find the unchanged objects in the
compiler cache. These builds and the mutants run at normal priority, because
each test run of a mutant has a wall-clock limit of 1,200 s, and a run that
passes it fails the row. The unit tests take what is left at nice 10.

Every machine runs the same checks, and only the job counts follow
``nproc``. The bounded stop-rule proof is the one check that runs outside CI
(``make formal-long``, see "Proofs").

The generated code that runs once (constructors, random initial values and
settling) is compiled at the compiler's default level, and the code that runs
in every cycle at ``-O1``. The code that runs once is about a sixth of the
generated code of a top-level configuration (20 of 126 MB in ``sr``).

At the end ``make ci`` repeats the test and mutant summaries and prints the
wall-clock and processor time (user plus system, from GNU time) of each stage.
The test stage is split into the ``sr``, ``tdmr`` and write-side builds, the
unit builds together, the mutants, and the test runs with their data. Each
build adds its time to ``build.time`` in its folder, one line per run (a unit
build runs again, and finds its sources unchanged, for every test that shares
it), and each stage writes ``$(BUILD)/ci/<stage>.time``.

Mutant rows
-----------

Each row of ``dv/mutants/mutants.tsv`` is a deliberate test bug: one RTL line
with one fault, applied by ``dv/mutants/run.py`` to a copy of the tree and
never to the tree itself. ``make mutants`` classifies every row of the table,
both draws, and ``make ci`` runs it beside the tests. It ends with one line of
counts, for example ``mutants: 50 rows, 41 killed, 9 proved equivalent, 0
waived, 0 known, 0 failed``, and fails when any row fails.

.. list-table:: Classes of a row
   :header-rows: 1

   * - Class
     - Rule
   * - Killed
     - One of the row's tests fails on the copy, on a check against the
       model, on a concurrent assertion or on the testbench's cycle watchdog
   * - Proved equivalent
     - The row is listed in ``equivalent.txt``, and the proof target named
       there passes in the same run. The row's tests are not run
   * - Waived
     - The row is listed in ``waived.txt`` with a reason and survives every
       test. At most two rows of the whole table may be waived
   * - Known
     - The row is listed in ``known.txt``, survives every test and is a
       known issue in the README
   * - Failed
     - Anything else: a survivor that no list names, a proof that fails or
       ends undecided, a build error, a wall-clock time-out of a test run
       (1,200 s) or of a proof (3,600 s), or a line that no longer holds the
       row's old text

The run stops before anything starts when a list names a row that the table
does not hold, when a row is listed twice, when more than two rows are waived,
or when a row's unit is missing from ``active.txt``. Today no row is waived or
known.

A row can name several tests, separated by commas. The runner runs them in the
row's order until one fails, and builds each test just before it runs.
``TOP_ONLY`` limits the copy's top-level configuration to the row's own
top-level tests. The copies share the compiler cache in ``$(BUILD)/ccache``
when ccache is installed, and without it every object is compiled afresh. Each
configuration that a row's tests use is built once in the copy. A row that must
exercise the two-reader build names ``rt_tdmr_write_read`` among its tests.

The runner starts the slowest rows first: a row that builds the ``tdmr``
configuration, then one that builds ``sr``, then a proof, then a row of unit
tests or of the write-side build. Within each group the waived and known rows start first, because a
surviving row runs every test to its end, while a killed row is placed by the
configuration of its first test alone. ``run.py`` prints the start order and
each row's result and time. A row names a unit or write-side test
first wherever one kills it, because a copy of a top-level configuration takes
about half an hour to build in a loaded CI. Row M05 runs ``wside_write_drop``
first. The mutated intake drops ``o_ws_tready`` after the first beat of a
packet, so every write test stalls in its first packet and ends on its cycle
watchdog, which ``write_drop`` sets at 200,000 cycles and ``write_random`` at
660,000.

``run.py --list`` prints every row with the configuration of each of its tests,
or its proof target, and runs nothing. ``--rows M05,M14`` runs the listed rows
only, and ``--table FILE`` runs the rows of a scratch copy of the table.

Proofs of surviving rows
------------------------

A row that survives its tests and is equivalent to the original is proved so
by a tool, and ``make mutants`` reruns the proof in every run. The proof
target writes the mutated file into ``$(BUILD)/eqy_ID`` or
``$(BUILD)/miter_ID`` and points the row's script in ``dv/formal/eqy`` at it.
You can run one proof with ``make eqy-M10`` or ``make miter-M24``, and all of
them with ``make eqy-mutants miter-mutants``. Each target prints its run time
and fails on a counterexample, on a time-out and on any other undecided end.

``make eqy-ID`` runs eqy on the mutated file and the original at the module's
default parameters. ``make miter-ID`` renames the mutated module and
instantiates it beside the original with the same inputs (for example in
``dv/formal/eqy/mk_commit_miter.sv``). Both copies power up in the same
arbitrary state and are reset in the first cycle. The proof must then show
that every handshake and flag output matches, that every payload matches while
it is valid, and a helper invariant that names the registers in which the
copies may differ.

.. list-table:: Proofs of surviving rows
   :header-rows: 1

   * - Row
     - Target
     - Engine and depth
     - Sizes
     - Time
   * - M02
     - ``make eqy-M02``
     - eqy, SAT strategy of depth 10
     - ``mk_sched_credit`` at 10 buffers
     - 75 s
   * - M10
     - ``make eqy-M10``
     - eqy, SAT strategy of depth 10, then abc pdr
     - ``mk_cond`` at its defaults
     - 225 s
   * - M16
     - ``make eqy-M16``
     - eqy, SAT strategy of depth 10, then abc pdr
     - ``mk_ldpc_rotate`` at Z = 256 and 8-bit words, the sizes of both
       rotators of the decoder
     - 313 s
   * - M32
     - ``make eqy-M32``
     - eqy, SAT strategy of depth 10
     - ``mk_det_bm_lane`` at its defaults
     - 459 s
   * - M06
     - ``make miter-M06``
     - smtbmc yices, k-induction of length 2
     - ``mk_wpath_intake`` at its defaults, FIFO array included
     - 262 s
   * - M21
     - ``make miter-M21``
     - smtbmc yices, k-induction of length 2
     - Slot store at two buffers and one engine
     - 285 s
   * - M22
     - ``make miter-M22``
     - smtbmc bitwuzla, k-induction of length 4
     - Slot store at two buffers and one engine
     - 137 s
   * - M24
     - ``make miter-M24``
     - smtbmc yices, k-induction of length 2
     - Commit unit at its defaults
     - 240 s
   * - M47
     - ``make miter-M47``
     - smtbmc bitwuzla, k-induction of length 2
     - Engine at its defaults
     - 33 s

The times are wall-clock times of single runs on 8 cores shared with other
builds at a load of about 25. The SAT strategy of eqy had not decided the
2,048-bit rotation partitions of M16 (``coarse``, which holds the mutated loop,
and ``fine``) after 25 minutes, nor the gain update partition of M10
(``g_nxt``) after 17 minutes. In ``M10.eqy`` and ``M16.eqy`` a partition that
SAT leaves undecided for 60 s of solver time goes on to abc pdr, which proves
each of them in under a minute. A partition is proved by whichever strategy
proves it, so neither proof is weaker than before.

A miter can replace the submodules that the mutated line does not touch by
stand-ins whose outputs are registers loaded with free values. The miter then
asserts that both copies feed each stand-in equal inputs in every cycle and
assumes that the stand-ins return equal outputs, which the real module gives,
because it is the same logic on the same inputs. This keeps wide XOR networks
and RAMs out of the solver. abc pdr on the whole commit unit stayed undecided.
M22 and M47 run on bitwuzla. For M47, yices had not finished the base case
after 15 minutes. Each miter was also run against a copy that is not
equivalent, with the result in the last column.

.. list-table:: Miters of surviving rows
   :header-rows: 1

   * - Target
     - Stand-ins and size
     - Helper invariant
     - Check that it can fail
   * - ``make miter-M06``
     - None. The whole intake and its FIFO array, with ``o_word`` compared
       while ``o_word_valid`` is high and ``o_status`` while
       ``o_status_valid`` is high, and every other output in every cycle
     - Every register matches except ``fill_r``, which differs only while
       ``o_word_valid`` is low
     - A copy with ``fill_r <= pop_word`` fails the induction step
   * - ``make miter-M21``
     - ``mk_ram_1p_free.sv`` for every RAM of the slot store. The RAM read
       word is free in each copy, so the miter compares the RAM transactions
       instead (enables always, the address while enabled, the word while
       written), the other outputs and the registered buffer selects of the
       read data
     - Every register matches, and the staging addresses differ only while
       no column is written
     - M22 fails in its first cycles, because it reads buffers that no
       reader owns
   * - ``make miter-M22``
     - ``mk_ram_1p_read.sv`` for every RAM, in
       ``mk_slot_store_read_miter.sv``. Each RAM keeps its last read, and
       equal reads in both copies return equal words. Writes must match
       exactly, and a data output must match in the cycle in which its
       reader takes the word of its own read (two cycles after an engine
       read, with ``o_com_rsp_valid`` for commit). The inputs are assumed to
       keep the reader rules that ``mk_slot_store`` asserts
     - Every register matches
     - A copy whose engine reads go to address zero fails at step 3
   * - ``make miter-M24``
     - ``mk_commit_free.sv`` for the descrambler and the CRC
     - Every register matches, and ``req_done_r`` differs only while idle
     - M23 fails at step 3
   * - ``make miter-M47``
     - ``mk_engine_free.sv`` for the decoder, the detector pass, the update
       stage and both RAMs. Every output of the engine is compared in every
       cycle
     - Every register matches, and ``ldpc_aborted_r`` differs only outside
       the abort state
     - M46 fails at step 3

The reader rules that M22 assumes are concurrent assertions at the end of
``mk_slot_store``. Commit and every engine hold at most one buffer each
(``a_one_commit_buffer``, ``a_one_engine_buffer``), commit reads only while
it holds one (``a_commit_owns``), an engine reads only while it holds one
(``a_engine_owns``), and result reads and recovery area reads and writes meet
a recovery buffer (``a_result_owned``, ``a_rec_read_owned``,
``a_rec_area_owned``). Planted bugs P14 and P15 show that ``a_rec_read_owned``
and ``a_engine_owns`` can fail.

The eqy proofs of M02 and M10 rest on the rule that a write to an index
outside an array is ignored, and M16 on a rotation by Z lanes of a Z-lane
word, which leaves it unchanged. A copy of M02's file whose loop stops one
buffer early fails ``make eqy-M02``.

Framing row M14
---------------

Row M14 lets the stage-3 search of ``mk_frame`` run one lane past the last.
The extra lane tests position ``s2_base_r + 8`` against the window but reads
``s2_dist1_r[8]``, outside the array. A small Verilator 5.052 check shows that
Verilator cuts the constant index to the array's index width, so the extra
lane reads lane 0's distance, and ``--x-assign`` does not change that. The
mutant therefore takes a mark that ends in lane 0 of the beat in which the
window opens, one beat early and outside the window, if no lane inside the
window matches better. ``test-front_chain`` holds such a gate (zone D,
``false_end`` 96, window from position 103) whose true mark lies beyond the
false mark's tentative span, so the mutant synchronizes on the false mark and
its codeword beats differ from the model's. The product and the model ignore
the false mark.

History of the table
--------------------

The table's history (``git log -p dv/mutants/mutants.tsv``) holds 54 different
(file, old text, new text) triples against the 50 rows of today. Every fault
that was ever drawn is still in the table, and no row was dropped, redrawn or
given another fault. The four other triples are earlier places of present
faults. M01 followed its logic from ``mk_sched.sv`` into ``mk_sched_out.sv``
and M07 from ``mk_itr_track.sv`` into ``mk_itr_detect.sv``, with the same old
and new text, and M27 moved with its logic from an
``end else if (close && ...)`` line to ``assign wb_push = close && ...``, with
the same change of the first ``&&`` to ``||``. M50 moved the same way when
``o_close`` in ``mk_eq_lms.sv`` gained the close of a gate whose start beat
carries its own stop. IDs M25 and M26 were drawn on two
branches at once, for the servo and the detector adaptation, and renumbered
at the merges to M27 to M30 with their faults unchanged. The test columns of
several rows grew as new tests came (M05, M08, M09, M11, M12, M13, M17 and
M39 among them). No row comes back, because none was dropped.

The following changed in the classification. The second draw (M31 to M50)
ran only under ``make mutants-extra`` outside CI and now runs in
``make mutants``, and ``extra.txt`` is gone. The rows of ``equivalent.txt``
used to pass as survivors without their proofs and are now classified by
their proofs. M02 and M06 were waived and are now proved (``make eqy-M02``,
``make miter-M06``). M14 was a known issue, argued but neither killed nor
proved, and is now killed. M16 was proved before the LDPC read change and is
proved again on the present rotator.

.. list-table:: Second draw
   :header-rows: 1

   * - Rows
     - Result
   * - M31, M33, M34, M35
     - Killed by ``det_model``
   * - M32
     - Survives ``det_model`` and ``det_ideal``, proved equivalent by
       ``make eqy-M32``
   * - M36, M37, M38, M40
     - Killed by ``ldpc_small``
   * - M39
     - Killed by ``ldpc_resume_rule``, which drives illegal resumes that the
       mutated checker lets pass (the row survives ``ldpc_small`` and
       ``ldpc_codes``)
   * - M41
     - Killed by ``servo_offsets``
   * - M42, M44
     - Killed by ``servo_full``
   * - M43
     - Killed by ``servo_missed``
   * - M45, M46
     - Killed by ``ldpc_engine``
   * - M47
     - Survives ``ldpc_engine`` and ``engine_global``, proved equivalent by
       ``make miter-M47``
   * - M48, M49, M50
     - Killed by ``eq_model``

Each killed row fails its test on a check against the model, on a concurrent
assertion or on a cycle watchdog, never on a build error or a wall-clock
time-out. The last ``make mutants`` ran two rows at a time on 8 cores at a
load of 16 to 24 and took 3,569 s. The six rows whose first test is a
top-level test took 336 s (M09) to 1,433 s (M05), the nine proofs 28 s to
272 s, and the other rows 7 s to 92 s each.

Size-range configurations
-------------------------

The ``e4s16`` and ``e1s4`` configurations build the channel at two corners of
the scheduler's range (``dv/mk/rt_range.mk``). Each compiles one test file,
and the file of ``e4s16`` serves two tests. Both
tests follow the model-checked runs of ``rt_model_env``: the generator
renders back-to-back sectors at the fastest zone, ``read_chain`` runs the
same gates with ``--backend SLOTS ENGINES 2`` and a budget of 4,951 cycles per
engine, and every record is compared with the model's gate line. A gate that
the model refuses (status -1) has no record and is passed over.

At the design SNR the model never has more than three engines busy at once,
so ``rt_range_wide`` cannot see four engines in a global iteration at once and
is listed in ``KNOWN_FAIL``. ``rt_range_global`` lowers the SNR and raises the
global limit until the model has all four engines in a global iteration at
once.

A seed of the same run that has all four engines in a global iteration at
once was searched for on the model. The candidates keep everything of
``rt_range_wide`` except the channel seed and the first tag (``0x4C00``):
48 back-to-back sectors at the design SNR of 19 dB in the fastest zone (ratio
1.02 with +0.3%), an iteration limit of 4, a global limit of 2, a budget of
one sector time (4,951 cycles) per engine, 16 slots, four engines and the read
stream always ready. The chosen seed was to be played by a test
``rt_range_wide_busy`` on the ``e4s16`` build. The rule was fixed before any
candidate was run:

1. The candidates are the first channel seeds 10,000 + 48\ *k* for *k* = 0
   to 39. Sector *i* of a run takes seed *s* + *i*, so no two candidates
   share a sector.
2. Each candidate is run through the model alone, with the rows and
   equalizer of ``rt_range_wide`` and ``read_chain --backend 16 4 2
   --trace``.
3. In the trace an engine is in a global iteration from the cycle of its
   ``i_global_start`` (the cycle of the ``global_start`` line plus one) up to
   the cycle before its ``o_done``, its ``o_abort`` or its next dispatch.
   ``rt_range_wide`` counts the same span in the RTL.
4. The seed is the lowest candidate whose run has all four engines in a
   global iteration in one cycle.
5. If no candidate qualifies, the test is not added. The SNR, the zone, the
   limits and the bound stay as stated here whatever the candidates give.

``make range-wide-search`` runs the rule on the model only and prints each
candidate's greatest number of engines in a global iteration at once. Two
candidates run at a time in seed order, and the search stops once the lowest
qualifying candidate is known. It exits with status 3 when no candidate
qualifies.

No candidate qualifies, so ``rt_range_wide_busy`` is not added and four
engines in a global iteration at once at the design SNR remain unshown. Every
candidate run commits all 48 sectors with no force-end, and the model decodes
35 to 45 of them ``OK`` with 24 to 41 global starts. Every candidate was
run. To finish in time on a loaded machine, candidates 27 to 39 ran in a
second call of ``dv/gen/range_search.py`` beside the make target, which was
stopped after candidate 27. Both calls gave candidate 27 the same figures.

.. list-table:: Most engines in a global iteration at once, 40 candidates
   :header-rows: 1

   * - Engines
     - Candidates
     - First seeds
   * - 4
     - 0
     -
   * - 3
     - 30
     - The others
   * - 2
     - 10
     - 10,000, 10,432, 10,720, 10,864, 10,912, 10,960, 11,392, 11,440,
       11,584, 11,728

The measure can reach four. On the stimulus of ``rt_range_global`` (24
sectors at 18 dB, seed 4800, global limit 3) it finds all four engines in a
global iteration for 64,612 cycles in 15 spans, and on that of
``rt_range_wide`` (seed 4800) it finds at most two.

.. list-table::
   :header-rows: 1

   * - Test
     - Run
     - Checks
   * - ``rt_range_wide``
     - 48 sectors at the design SNR (19 dB), seed 4800, iteration limit 4,
       global limit 2, read stream always ready
     - Every sector that the model decodes is delivered ``OK`` in order, no
       force-end, every status and field equals the model, and at least one
       cycle has all four engines between an ``o_global_start`` and the end
       of their run
   * - ``rt_range_global``
     - 24 sectors at 18 dB, seed 4800, iteration limit 4, global limit 3,
       read stream always ready
     - The checks of ``rt_range_wide``
   * - ``rt_range_forced``
     - 16 sectors at 18 dB, seed 1100, iteration limit 40, read stream held
       off for the first 47,443 words (``--ready 3`` in the model)
     - The model force-ends at least one sector, and ``FORCED``, the
       ``OVERRUN`` count, every status and the buffers passed to recovery
       (pulses of the scheduler's ``o_recovery_valid``) equal the model's

Planted assertion bugs
----------------------

The rows of ``dv/planted/bugs.tsv`` are deliberate test bugs. Each breaks one
line of a copy of the tree, never of the tree itself, and names the
assertion that must then fail.
``make planted`` (outside CI) copies the tree for each row into
``$(BUILD)/planted/ID``, replaces the line, runs the row's proof or test and
passes the row only when it fails on that assertion. The scheduler rows use
proofs rather than the scheduler testbench, because the testbench compares
every output with its model one cycle before an assertion on the output
registers is sampled, and would stop first.

.. list-table:: Deliberate test bugs
   :header-rows: 1

   * - Row
     - Bug in the copy
     - Proof or test
     - Assertion that must fail
   * - P01
     - Picker valid only for requests at or after the head
     - ``sched_e1``
     - ``pick_valid``
   * - P02
     - Every request at or after the head kept, not the first
     - ``sched_e1``
     - ``pick_onehot``
   * - P03
     - Lowest clear bit taken instead of the lowest request
     - ``sched_e1``
     - ``pick_requested``
   * - P04
     - Index encoded one too high
     - ``sched_e1``
     - ``pick_index``
   * - P05
     - Lowest-numbered request wins whatever the head
     - ``sched_e1``
     - ``pick_oldest``
   * - P06
     - Refusal also raised on an admitted gate
     - ``sched_e1``
     - ``out_gate_one``
   * - P07
     - Every engine dispatched at once
     - ``sched_e3``
     - ``out_dispatch_one``
   * - P08
     - Engine 0 aborted at every dispatch
     - ``sched_e1``
     - ``out_dispatch_not_aborted``
   * - P09
     - Recovery job dispatched with record 1
     - ``sched_e1``
     - ``out_dispatch_job_record``
   * - P10
     - Commit start held high
     - ``sched_e1``
     - ``out_commit_spaced``
   * - P11
     - ``OK`` passed to recovery on a CRC failure
     - ``sched_e1``
     - ``out_recovery_failed``
   * - P12
     - ``o_forced`` left low for a sector ended at its own sync mark
     - ``sched_e1``
     - ``out_self_forced``
   * - P13
     - ``o_busy`` only while a record is open
     - ``sched_e1``
     - ``out_busy``
   * - P14
     - Recovery area reads sent to the next buffer, in the slot store's
       port connection in ``mk_read_back``
     - ``rec_redecode``
     - ``a_rec_read_owned``
   * - P15
     - Engine 0's area read strobe held high, in the same place
     - ``rt_write_read``
     - ``a_engine_owns``

P14 and P15 break the slot store's inputs in a copy of the top level and run
a top-level test instead of a proof, because the slot store's reader rules
are concurrent assertions that only simulation checks.

Write-read round trips
----------------------

The round-trip tests write sectors through the write stream, render what
``o_wr_bits`` wrote into ADC samples and read them back through the whole
read path. Each test drives ``mk_channel`` through the top-level harness
and calls the shared tasks of ``rt_env`` (``dv/tb/top/rt_env.sv``) as
``rt``. Expected data are the payloads the test sent, and no value is taken
from the RTL.

A test runs one simulation in these steps:

1. It programs a zone set and loads a code, then writes a sector with a
   splitmix64 payload from a named seed and requires a clean write status.
2. It saves the bits of every cycle with a non-zero ``o_wr_count`` and runs
   ``dv/gen/channel.py`` on them from inside the simulation (``$system``). A
   failing generator fails the test.
3. It divides each sample of the generator's file by 4 to get the 6-bit ADC
   code and drives one word per cycle. The read gate rises in the cycle that
   drives the file's gate word, which the test checks at the edge, and falls
   24 words after the last written bit.
4. It takes the read stream and requires one record per admitted read gate,
   in gate order, with 512 data beats equal to the payload and a status beat
   that has ``TUSER`` and ``TLAST``, the gate's tag and the expected status.
   No beat may follow the last record.
5. For a record whose gate was played alone, it writes the rows it
   programmed for the set and runs the model tool ``read_chain`` on the same
   sample file and gate, with the lead from the reset rise to word 0 of the
   file that the gate's rising edge gives. The status code, LDPC iterations,
   global iterations and corrected bits of the status beat must equal the
   model's, and so must the error energy when the model knows it (not for
   the first gate after reset, whose equalizer history is unknown). The
   check is on by default and ``RT_MODEL_STATUS=`` on the make command line
   leaves it out. It is skipped with a note when software has set
   ``ADAPT_CTRL``, because a single gate cannot bring the adapted state of
   earlier gates into the model.

The zone set uses the sector format and back end below. The generator starts
the read gate 48 bits into the written preamble, so the sync window opens 16
bits before position 175, the nominal end of SM1.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``PRE_LEN``, ``SM1_LEN``, ``GAP_LEN``, ``PAD_LEN``
     - 200, 24, 0, 32
   * - ``SM1_PATTERN``, ``SM2_EN``
     - ``0x6D9C37``, 0
   * - ``SYNC_START``, ``SYNC_LEN``, ``SYNC_MARGIN``, ``SM1_TOL``
     - 159, 32, 16, 2
   * - ``RATIO`` and gains
     - 1.5, 1.02 or 2.4 with the recommended ``KP``, ``KI``, ``HANDOVER``,
       ``TAP`` and ``THRESHOLD``
   * - ``AGC_GAIN0``, ``ASYM``, loops
     - 64, −9, off
   * - ``ITER_LIMIT``, ``BUDGET``, ``SECTOR_TIME``, ``COMMIT_TIME``
     - 20, 200,000, 20,000, 1,000
   * - ``GLOBAL_COST``, ``GLOBAL_LIMIT``
     - 60,000, 0
   * - ``HEAD_KNOWN``, ``PAD_KNOWN``
     - 1, 1

``dv/gen/rt_eq_fit.py`` writes the equalizer and detector rows into each
test's build folder. It fits the 16 taps and a monic target [1, *G1*, *G2*]
by least squares to the generator's Lorentzian read-back (PW50 2.5 bits,
0.02-bit jitter) sampled at the bit centres, at the test's SNR. The detector
gets predictor taps, biases and offsets of zero and one weight
*W* = 16,384 / σ\ :sup:`2` for every condition, with σ the fitted error in
quarter LSBs, so its metric is the plain Euclidean distance. At 30 dB the fit
gives *G1* = 3, *G2* = −52 and *W* = 106, and at 23 dB *G1* = 10,
*G2* = −39 and *W* = 36.

.. list-table::
   :header-rows: 1

   * - Target
     - Contents
   * - ``make test-rt_write_read``
     - Both codes at a ratio of 1.5, then the 23 x 152 code at 1.02, at 30 dB
   * - ``make test-rt_offset``
     - The 23 x 152 code at 1.02 with the read-back 0.3% fast, then at 2.4
       with it 0.3% slow
   * - ``make test-rt_noisy``
     - Both codes at 1.5 and 23 dB, requiring corrected bits in each record
   * - ``make test-rt_nosync``
     - A preamble-only gate through both windows, a gate that falls before
       the window opens, then a written sector read back
   * - ``make test-rt_trunc``
     - A gate that falls a third of the way into the codeword (``TRUNC``),
       then the same sector read whole
   * - ``make test-rt_false_sync``
     - A false SM1 with one error written in the preamble, once ending before
       the window opens (ignored) and once inside a widened window before the
       true mark (replaced). Each case has a control run in which the true
       mark carries three errors, which shows NOSYNC for the first and a
       misframed sector for the second, so the passing cases prove that the
       false mark was ignored or replaced
   * - ``make test-rt_backpressure``
     - One sector read under random ``TREADY``, then under ``TREADY`` one
       cycle in three
   * - ``make test-rt_b2b``
     - One sector read by two gates 80 cycles apart, then by a gate at 1.5
       followed by a gate on another set at 1.02
   * - ``make test-rt_reset``
     - Reset after 100 beats of a record, a read gate in the first cycle
       after reset (refused, ``GATE_REFUSED`` alone, no record), a code
       reload and the sector read again
   * - ``make test-rt_servo``
     - One sector read by two gates 900 cycles apart with a servo wedge from
       the servo generator spliced into the gap and read by a servo gate on
       its own set. Both records must be ``OK``, and the servo frame must
       carry the gate's tag and set, the stamp of the mark word counted from
       the reset rise, the generator's track and sector, and PES and QPES
       within 0.03 of the true offset. All six words must also equal the
       servo model's frame, computed by ``servo_chain_vectors`` from the
       wedge's ADC codes through the conditioning model under the read set's
       row 1
   * - ``make test-rt_write_model``
     - Both codes at 1.5, each at 30 dB and at 23 dB, one sector per gate.
       Every cycle that ``o_wr_bits`` writes must equal the pins of
       ``wpath_vectors`` for the same zone fields and payload seed (count,
       bits and precompensation codes, in order), and every status beat must
       equal ``read_chain`` on the rendered samples, whatever
       ``RT_MODEL_STATUS`` says
   * - ``make test-rt_ratio_bands``
     - One sector written on a set at 1.5 and read back alone four times,
       each time on a set of the same format and scrambler seed: at 1.02
       with the read-back 0.3% slow, at 1.5 with it 0.3% slow and 0.3% fast,
       and at 2.4 with it 0.3% fast. These are the ratio band and offset
       pairs that ``rt_offset`` leaves out
   * - ``make test-rt_nosync_held``
     - A preamble-only gate of 300 words read while ``TREADY`` stays low
       until 2,000 cycles after the file has been played. No beat may be
       taken while ``TREADY`` is low, the status beat must be offered in that
       time, and the ``NOSYNC`` record must follow once ``TREADY`` is high
   * - ``make test-rt_gate_short_sector``
     - A sector at 2.0 and one at 2.4, each read whole (``OK``) and then by
       eight one-cycle gates on the first eight words of its preamble, 1,001
       cycles apart. Every gate must give a status-only ``NOSYNC`` record
       with its own tag. From the rising edges and ``RATIO`` the testbench
       shows that some gate's start and stop share a beat at each ratio,
       whatever lane the first start takes
   * - ``make test-rt_gate_short_gap``
     - Read gates of 63 cycles on silence at 2.4 with the window past their
       ends, in eight pairs with one low cycle between the gates and eight
       with two, a pair every 1,065 cycles. Every gate must give its own
       ``NOSYNC`` record in gate order, as the model does. Because each gate
       takes its combined correction, the lanes are not predicted, and at
       least one start beat at the framing input must carry ``prior_stop``
   * - ``make test-rt_servo_offset``
     - ``rt_servo`` with the reader 0.7 track off centre
       (``RT_SERVO_OFFSET``), where PES is negative and QPES positive. The
       same file serves both tests

   * - ``make test-rt_adapt_rules``
     - Set 5 with adaptation of both units on. One gate alone must bring
       adapted equalizer and detector rows back into the working copy. Then
       two pairs of back-to-back gates: in the first gate of one pair
       software sets ``RESTORE`` and the freeze bits of rows 8 and 23, and
       the working copy must equal the programmed copy afterwards; in the
       first gate of the other pair software writes row 4, and afterwards
       the working copy must hold that row and the programmed copy of every
       other adaptive row, with no software-write mark left. Every record
       must be ``OK``
   * - ``make test-rt_adapt_switch``
     - Sets 7 and 9 with adaptation on, set 9 frozen, read by back-to-back
       gates that switch from set 7 to set 9. Both records must be ``OK``,
       set 7's adapted rows must reach its working copy, and set 9's working
       copy must equal its programmed copy, which shows that the second gate
       loaded its own set

You can change the SNR with ``RT_SNR`` (all tests but ``rt_noisy``) and
``RT_SNR_rt_noisy``.

The comparison with the model was run on every round trip. A record is
compared when its gate was played alone and ``ADAPT_CTRL`` is 0. The error
energy is never compared there, because the model runs the gate alone from
reset, so the equalizer history before it is unknown. The model runs of the
next sections compare the energy of every sector but the first.

.. list-table:: Status beats of single-gate round trips against the model
   :header-rows: 1

   * - Target
     - Records compared
     - Result
   * - ``make test-rt_write_read``, ``make test-rt_offset``
     - 3 and 2
     - Pass, no corrected bits
   * - ``make test-rt_noisy``, ``make test-rt_global``
     - 2 each
     - Pass, 27 and 17 corrected bits in the two records of each, one global
       iteration per record in ``rt_global``
   * - ``make test-rt_nosync``, ``make test-rt_trunc``
     - 3 and 2
     - Pass, including the two ``NOSYNC`` and the ``TRUNC`` records
   * - ``make test-rt_false_sync``
     - 3
     - Pass
   * - ``make test-rt_backpressure``, ``make test-rt_reset``
     - 2 and 1
     - Pass
   * - ``make test-rt_dropout``
     - 1
     - Pass, 78 corrected bits with erasure flags from the conditioning
       model
   * - ``make test-rt_write_model``
     - 4
     - Pass, and every written cycle equal to the write path model
   * - ``make test-rt_ratio_bands``, ``make test-rt_nosync_held``
     - 4 and 1
     - Pass, no corrected bits, one LDPC iteration in each ``OK`` record
   * - ``make test-rt_gate_short_sector``
     - 18
     - Pass, the two whole gates ``OK`` and the 16 one-cycle gates
       ``NOSYNC``
   * - ``make test-rt_b2b``, ``make test-rt_servo``, ``make test-rt_adapt_switch``,
       ``make test-rt_servo_offset``
     - None, every gate is played in a pair
     - Pass without the comparison
   * - ``make test-rt_adapt_rules``
     - None, pairs and one gate under ``ADAPT_CTRL``
     - Pass without the comparison
   * - ``make test-rt_asperity``
     - None, the first gate is played in a pair
     - Failed on the second record's data in this run, and passed in the
       last CI run (Release notes, "Continuous integration")

Recovery and credit tests
-------------------------

These tests use the round-trip tasks at 23 dB, except the result-order pair,
which sets up its own case as its row describes. A sector fails at the line on
a set whose back-end row limits the decoder to one LDPC iteration, and the
test requires the failure, since otherwise it shows nothing. A re-decode then
runs with ``RLIMITS`` set to 20 iterations and ``SET_LIMITS``. The expected
result is the written payload with ``OK``, the recovery flag and an energy of
zero. Statuses and register values follow the recovery specification and the
interface description. Every result record is also compared with the read
chain model's re-decode of the same kept samples and area (status, LDPC and
global iterations, every data beat), as the reference model specification
describes in "Recovery tests at the top". The shared setup is in
``dv/tb/top/rec_env.sv``.

.. list-table::
   :header-rows: 1

   * - Target
     - Contents
   * - ``make test-rec_redecode``
     - The empty region, unmapped words, settings registers, a refused code
       load while a slot is held, ``OP``, ``EMPTY`` and ``BUSY`` outcomes, two
       re-decodes of one slot, a re-decode with every tap at zero (which must
       fail), one with the set's own taps and target written to ``RTAP`` and
       ``RTARGET`` (which must decode), a release and a release of the empty
       slot
   * - ``make test-rec_b2b``
     - Two held sectors re-decoded, commanded 4,000 cycles into the first of
       three back-to-back pairs on another set, so that both engines run jobs
       when its first sector becomes ready. At least one job must be aborted
       and run again, every normal record comes out ``OK`` in gate order, each
       result exactly once, and ``FORCED`` stays zero
   * - ``make test-rec_reset``
     - Reset while the job runs, every slot register read from the first
       cycle after reset, no result on the stream, then a new failure held
       and re-decoded
   * - ``make test-rec_result_order``, ``make test-rec_tdmr_result_order``
     - Two sectors at ratio 1.02 and 30 dB on a set with ``SECTOR_TIME`` 1
       and ``COMMIT_TIME`` 0, so both end ``DEADLINE`` and are held in slot
       0 (tag ``0xA100``) and slot 1 (``0xA101``). Slot 1 is re-decoded with
       ``RLIMITS`` 12 and slot 0 400 cycles later, while ``i_rs_tready`` is
       high one cycle in five, so that slot 0's job ends while slot 1's result
       is on the stream. The test fails when it sees no such overlap. Exactly
       two results must come, slot 1's then slot 0's, each ``OK`` with the
       recovery flag, its own tag and payload, an energy of zero and corrected
       bits within 32 of its line record's differences from the payload.
       ``RSTATUS`` of both slots is read throughout, and each slot must read
       ``RESULT`` until its own data beat 504 is taken and ``HELD`` from two
       cycles after its own status beat is taken. ``RFIRST`` must agree with
       the slot's own result. The second test runs the same on the two-reader
       build. Neither compares with the model
   * - ``make test-top_credit``
     - ``CREDIT_CAP`` and ``CREDIT`` reset values and access types, the pool
       polled during a read under a cap of 64 (never above the cap, below
       zero once the engine runs) and under the default cap, an idle pool
       lowered to a new cap, and reset

Read runs checked against the model
-----------------------------------

These tests read runs of back-to-back sectors that the model has already
evaluated, and compare every record with the model. Before the simulation,
``make build-<test>`` writes the run into the test's build folder:
``dv/gen/rt_run.py`` writes each sector with the write path model, renders it
with the channel generator at the test's SNR and joins the sample words, with
one read gate per sector from its gate word to 24 words after its last
written bit. ``dv/gen/rt_rows.py`` writes the zone rows of set 0, and
``read_chain`` runs the read chain, the scheduler and the engines on the
same words and writes ``expect.txt``, one line per gate. The test programs
the rows, loads the 23 x 152 code, plays the words with the read stream
always ready, and checks each record against its line.

* Records arrive in gate order, one per gate, with ``TUSER`` and ``TLAST``
  on the status beat and the gate's tag.
* The status code equals the model's. A difference is listed with the
  record and counted.
* A record with status ``OK`` carries the sector's payload in its 512 data
  beats.
* When the status codes agree on a decoded record (``OK``, ``ITER`` or
  ``CRC``), the LDPC iterations, global iterations and corrected bits equal
  the model's, and so does the error energy when the model knows it.
* ``FORCED`` reads 0 at the end, except in ``rt_held``.

``rt_deadline`` fails on a status difference but only lists differences of
the iteration and corrected-bit fields, because its subject is the deadline
rule. The other three tests fail on either.

The model follows the read path timing of the slot store specification. Its
cycles count from the pin cycle of the run's first word, which the test
drives ``+run_lead`` cycles after reset rises (16,000, ``MTOP_RUN_LEAD``), the
lead that the model was given. The test fails if its setup takes longer.

.. list-table::
   :header-rows: 1

   * - Target
     - Run
     - Checks beyond the list above
   * - ``make test-rt_throughput``
     - 48 sectors at the design SNR (19 dB), ratio 1.02 with +0.3%,
       iteration limit 4, global limit 2, seed 4800
     - Every sector that the model decodes is delivered ``OK``. The test
       prints the sectors decoded and the global iterations of the RTL and
       the model, and fails on a force-end
   * - ``make test-rt_deadline``
     - 32 sectors at 18 dB with an iteration limit of 40, seed 7000, so
       the engines cannot keep up. The model ends 26 of them at their
       deadline
     - The model must end at least one sector at its deadline, and the RTL
       must show no force-end
   * - ``make test-rt_zone_write``
     - 12 sectors at the design SNR, seed 3300. After each gate's broadcast
       the test rewrites the set's equalizer, detector and back-end rows with
       other values, and writes the programmed values back 400 cycles before
       the next gate
     - Every record equals the model, which uses the programmed values
       throughout, so no sector in flight may see a rewritten field
   * - ``make test-rt_held``
     - 16 sectors at 22 dB, seed 1100, with ``TREADY`` low from the run's
       first word for nine and a half sector times (47,443 words)
     - The model force-ends the two oldest sectors past their line pass
       (the second and third), and ``FORCED`` must equal the model's count
   * - ``make test-rt_global_limit``
     - 6 sectors at 18 dB, seed 5300, iteration limit 4, global limit 3
       (``COVER_SEED_GLOBAL``)
     - The model must run at least one sector up to the limit (it runs
       two), and the RTL must show no force-end
   * - ``make test-rt_held_full``
     - 12 sectors at 22 dB, seed 1100, with ``TREADY`` low from the run's
       first word for ten and a half sector times (52,394 words,
       ``COVER_HELD_WORDS``)
     - The model force-ends three sectors and passes two buffers to
       recovery, so the third force-end finds both recovery slots taken and
       hands its buffer to the new sector. The test fails unless the model
       shows this. ``FORCED`` and the count of the scheduler's
       ``o_recovery_valid`` pulses must equal the model's

.. list-table:: Results before global iterations in the RTL
   :header-rows: 1

   * - Target
     - Cycles simulated
     - Run time (one core, loaded machine)
     - Result
   * - ``make test-rt_throughput``
     - 247,700
     - 2 min 15 s
     - Fails (known issue). No force-end, every record in order, 10 of the
       35 sectors that the model decodes delivered ``OK``. The engines run
       no global iteration (0 against the model's 45), so 24 sectors that
       the model decodes after one come out ``ITER``, and one sector that the
       model decodes in its fourth iteration needs a fifth under the earlier
       stop rule of ``mk_ldpc``
   * - ``make test-rt_deadline``
     - 189,215
     - 50 s
     - Pass. All 32 statuses equal the model's, 23 of them ``DEADLINE``, no
       force-end. One record's corrected-bit count differs (1,258 against
       1,249)
   * - ``make test-rt_zone_write``
     - 67,916
     - 18 s
     - Fails (known issue) on the same two causes as the throughput run, 8
       status differences, all on sectors that need a global iteration or
       converge in the fourth iteration. No record shows a rewritten field
       (every decode ran the programmed limit of 4 iterations)
   * - ``make test-rt_held``
     - 87,374
     - 26 s
     - Fails (known issue). Both force-ends and all 16 statuses equal the
       model's, and one record has 3 LDPC iterations against the model's 2

With global iterations in the engines, the decoder's per-layer stop rule and
the scheduler's two-engine rules added to the RTL, the four tests pass.

.. list-table:: Results with global iterations in the RTL
   :header-rows: 1

   * - Target
     - Cycles simulated
     - Simulator wall time
     - Result
   * - ``make test-rt_throughput``
     - 253,778
     - 81 s
     - Pass. 35 of the 35 sectors that the model decodes within the budget
       delivered ``OK`` in order, 45 global iterations (the model's 45),
       no force-end, every status field equal to the model's. The model
       averages 8,440 engine cycles per sector against a budget of 9,902
   * - ``make test-rt_deadline``
     - 189,215
     - 64 s
     - Pass, as above, with the same corrected-bit difference on one record
   * - ``make test-rt_zone_write``
     - 73,549
     - 24 s
     - Pass. 11 of 11 decodable sectors ``OK``, every field equal to the
       model's after 12 overwrites of the set
   * - ``make test-rt_held``
     - 86,983
     - 27 s
     - Pass. Two force-ends as in the model, every field equal

With the model on the specified read path timing and each run started
16,000 cycles after reset, the four tests were run again on the same RTL.
The corrected-bit difference of ``rt_deadline`` is gone. The wall times are
those of two simulations side by side on a machine shared with other builds.

.. list-table:: Results with the specified read path timing
   :header-rows: 1

   * - Target
     - Cycles simulated
     - Simulator wall time
     - Result
   * - ``make test-rt_throughput``
     - 267,073
     - 190 s
     - Pass. 35 of 35 decoded sectors delivered ``OK`` in order, 45 global
       iterations (the model's 45), no force-end, no field difference
   * - ``make test-rt_deadline``
     - 202,510
     - 161 s
     - Pass. All 32 statuses equal, 23 at the deadline, no field difference
   * - ``make test-rt_zone_write``
     - 86,844
     - 124 s
     - Pass. 11 of 11 decodable sectors ``OK``, no field difference
   * - ``make test-rt_held``
     - 100,278
     - 138 s
     - Pass. Two force-ends as in the model, no field difference

The three tables were run with an earlier timing loop. With
the present loop ``rt_throughput`` delivers 38 of 38 sectors with 33 global
iterations and ``rt_deadline`` ends 26 of 32 sectors at their deadline, both
as the model does (the README's measured results).

The Verilator build of the ``sr`` configuration compiles each generated file
on its own and takes 682 processor seconds, 13 minutes with two threads on a
loaded machine, at 0.75 GB peak (``make build-top-sr``). It is shared with
every other top-level test.

Adaptation runs checked against the model
-----------------------------------------

These runs are read runs as above with equalizer and detector adaptation on,
and ``read_chain`` runs with ``--adapt 3 1``. ``ADAPT_CTRL`` is 0 for the
first gate, whose equalizer history after reset is unknown, and the test
sets it to 3 when that gate falls. Rows 8 and 23 of both sets give
``MU_FIR`` and ``MU_TARGET`` 9, target limits of 127, and ``MU_PRED`` and
``MU_BIAS`` 10. A mistuned set has every fitted FIR tap scaled by 0.7 and the
target moved by (−16, +16) in 1/64, and every set starts from the fit's zero
predictors and biases. ``dv/gen/rt_rows.py`` writes both sets, and
``dv/gen/rt_run.py --sets`` gives the gates their sets in turn. Besides every
record, the tests compare the working copy of rows 4 to 7 and 12 to 21 with
the rows that the model writes back (its ``wb`` lines), starting from the
programmed copy.

.. list-table::
   :header-rows: 1

   * - Target
     - Run
     - Checks beyond the records
   * - ``make test-rt_adapt_converge``
     - 8 sectors at 21 dB on the mistuned set 0, ratio 1.02 with +0.3%,
       1,500 extra words between gates, iteration limit 20, no global
       iteration, seed 5100
     - After each gate falls and 700 cycles pass, the 14 adaptive rows of
       the working copy must equal the model's, read before the next gate
       rises. The model's error energy must fall from the first adapted
       sector to the last, or the run shows nothing
   * - ``make test-rt_adapt_global``
     - 12 back-to-back sectors at 20 dB alternating between the fitted set 0
       and the mistuned set 1, the fastest zone of the throughput run
       (iteration limit 4, global limit 2), seed 5300
     - The model must hold a sector decoded ``OK`` after a global iteration
       whose next gate selects the other set, so its global pass runs while
       the line equalizer works on another set's taps. The working copies
       of both sets must equal the model's at the end

.. list-table:: Results
   :header-rows: 1

   * - Target
     - Cycles simulated
     - Result
   * - ``make test-rt_adapt_converge``
     - 70,506
     - Pass. All 8 records equal the model (two ``ITER`` before the taps
       converge, one ``NOSYNC``, five ``OK``), and 112 working-copy rows
       after 8 gates. The model's error energy falls from 902 to 669
   * - ``make test-rt_adapt_global``
     - 83,173
     - Pass. All 12 records ``OK`` and equal the model, sector 1 (mistuned
       set 1) after two global iterations with sector 2 on set 0, and the
       28 rows of both working copies

A probe with a copy of the model that gave sector 1's area the taps and
target of the other set changed its record to one global iteration and 8
LDPC iterations (against 2 and 9), so the record comparison of
``rt_adapt_global`` fails on a global pass with another set's taps. The
probe is not part of the tests.

Late gate close runs
--------------------

These read runs hold the read gate past the sector's pad, so that the
equalizer's capture is taken by the request two cycles before the line end
rather than by the close. Both use the design SNR of 19 dB, alternate a fitted
and a mistuned set at the fastest zone, and run the model with ``--adapt 1 1``.
Before it plays the run, each test checks from the model's ``eqcap`` lines
that its stimulus reaches the case it is named for.

.. list-table::
   :header-rows: 1

   * - Target
     - Stimulus
     - Cycles simulated
     - Result
   * - ``make test-rt_eq_late_close``
     - 12 sectors, gates held 200 to 400 words past the pad, seed 5500
     - 95,941
     - Pass. 12 records and 28 working rows equal the model, 8 of the 11
       adapted sectors take global iterations on taps captured at the request
   * - ``make test-rt_eq_late_close_edge``
     - 24 sectors, gates held 126 to 137 words past the pad, close events
       from 8 cycles before to 4 cycles after the request, seed 5600
     - 163,020
     - Pass. 24 records equal the model

The area is checked through the records of sectors that take global
iterations. A copy of the test fed with the expected values of the old close
rule failed on two records, which shows that the comparison reaches the
captured taps. Moving the request by one cycle changes no record, so the
request's exact cycle is checked by ``test-eq_model_request`` only.

Two-reader runs
---------------

The two-reader tests run on the ``tdmr`` configuration and compare every
record with ``read_chain --readers 2``. The channel generator places an
erasure event on reader 0, reader 1 or both when ``--dropout`` or
``--asperity`` names the readers.

.. list-table::
   :header-rows: 1

   * - Target
     - Cycles simulated
     - Result
   * - ``make test-rt_tdmr_write_read``, ``_switch``, ``_reset``
     - 61,157, 29,070, 37,400
     - Pass
   * - ``make test-rt_tdmr_combine``
     - 36,912
     - Pass. Both readers ``OK`` in 3 iterations with the payload, reader 0
       alone ``ITER`` after 20, as in the model
   * - ``make test-rt_tdmr_gain``
     - 47,029
     - Pass. Both sets ``ITER``, equal to the model
   * - ``make test-rt_tdmr_erase``
     - 51,856
     - Pass. 4 records ``OK``, erased bits 236 (reader 0), 236 (reader 1),
       243 (both) and 241 (drop-out on reader 0, asperity on reader 1), each
       ``ERASE_STAT`` entry equal to the model
   * - ``make test-rt_tdmr_adapt``
     - 81,291
     - Pass. 6 back-to-back sectors at 30 dB, 84 working rows and every
       field equal to the model (3 of the 6 sectors ``ITER`` in the model too)
   * - ``make test-rt_tdmr_servo``
     - 32,092
     - Pass. Both records ``OK``, the frame equal to the servo model of
       reader 0's wedge
   * - ``make test-rt_tdmr_back_global``
     - 161,621
     - Pass. 12 back-to-back sectors on two engines at 22 dB (11 ``OK``, 2
       global iterations) and at 17 dB with small offsets (9 ``OK``, one of
       them after a global iteration), no force-end
   * - ``make test-rt_tdmr_rec_redecode``
     - 62,120
     - Pass. Line ``ITER``, re-decodes ``OK`` from both readers and from each
       reader alone
   * - ``make test-rt_tdmr_gate_short_sector``, ``_gap``
     - 70,434, 23,007
     - Pass. Every one-cycle gate and every gate of a pair ``NOSYNC`` with
       its own tag, 8 start beats carrying their own stop and 8 carrying
       ``prior_stop`` at the framing input

The combining case of ``rt_tdmr_combine`` is chosen by ``make
tdmr-gain-search`` on the model only: SNR 19.5, 20 and 20.5 dB by channel
seeds 1 to 8, both readers ``OK`` in at most 5 iterations and reader 0 alone
``ITER``, lowest SNR first, then lowest seed. It picks 19.5 dB, seed 2.
Seeds 1 and 2 at 19.5 dB were run on the model by hand before the rule was
written; the rule picks seed 2 either way. ``rt_tdmr_gain`` keeps the first
combining case (seed 1), which the model decoded with both readers before the
six-window acquisition and no longer does, as a comparison with the model.

``rt_tdmr_back_global`` and ``rt_tdmr_rec_redecode`` drive timing recovery
from both readers (``BOTH_READERS`` = 1) with the gains one step higher than
for one reader. ``rt_tdmr_rec_redecode`` takes the zone description's
tracking and acquisition gains, and ``rt_tdmr_back_global`` keeps the plain
gains and no acquisition. The other two-reader tests keep timing on reader 0.
The cases of both tests are chosen on the model by the targets below, whose
rules are written in ``dv/mk/tdmr_back.mk`` and were fixed before their
first run. Each target renders its samples once and runs the model again
when the model changes.

``make tdmr-rescue-search`` chooses the rescue run of
``rt_tdmr_back_global``. A point is that run as the test makes it (12 sectors,
offsets of ±0.05 pitch, no side reading, the joint fit at the point's SNR)
at one SNR and first seed. It qualifies when some sector fails its first pass
and is committed ``OK`` after a global iteration. The points are taken from
the highest SNR down, then from the lowest seed up, and the first that
qualifies is chosen. It picks 17 dB with seed 6,100.

.. list-table:: Rescue search, sectors ``OK`` and rescued of 12
   :header-rows: 1

   * - SNR (dB)
     - Seed 6,100
     - Seed 6,200
     - Seed 6,300
   * - 18
     - 11, 0
     - 11, 0
     - 10, 0
   * - 17.5
     - 11, 0
     - 9, 0
     - 9, 0
   * - 17
     - 9, 1
     - 6, 2
     - 4, 0
   * - 16.5
     - 5, 5
     - 2, 2
     - 3, 3
   * - 16
     - 0, 0
     - 0, 0
     - 0, 0

``make tdmr-rec-search`` checks the starved sector of
``rt_tdmr_rec_redecode`` at 27 to 30 dB with channel seeds 7,301 to 7,306. A
point qualifies when the line decode of one LDPC iteration fails and the
three jobs of the test (both readers, reader 1 alone, reader 0 alone) all
end ``OK``. The lowest SNR is taken first, then the lowest seed. It picks the
test's earlier case, 27 dB with seed 7,301, where the jobs decode in 2, 2
and 3 iterations. Every point of the grid decodes all three jobs, and the
line decode fails at every point but seed 7,306 at 29 and 30 dB. The model
runs of this search use a reset lead of 30,000 cycles, and the test's own
model runs, at the lead the test played, gave the same outcomes.

The variants of ``make tdmr-gain-search`` (``make tdmr-gain-search-NAME``)
read the samples of every point of the search again with other timing rows,
and no test uses their choice. ``plain`` has the search's own gains (``KP``
12 and ``KI`` 20 with no mantissa) and gives the same statuses as the search.
``reader0`` has the gains recommended below a ratio of 1.35 before the
acquisition gains were added (12, 3, 20 and 3) on reader 0, and
``reader0-acq`` the zone description's tracking and acquisition gains below
1.35. ``both`` and ``both-acq`` drive timing from both readers, with ``KP``,
``KI``, ``KP_ACQ`` and ``KI_ACQ`` of the matching reader 0 variant one step
higher in the runs of two readers, and keep that variant's row for the run of
reader 0 alone. Each also compares the line detector's first-pass decisions with the
written sector (``dv/gen/line_errors.py`` on ``read_chain --llr-out``), and a
failed sector with more than 5,000 wrong bits counts as slipped, as in
``make accuracy-kinds``.

.. list-table:: Failed and slipped sectors of the 24 points of the gain search
   :header-rows: 1

   * - Target
     - Joint set, two readers
     - Reader 0 set, two readers
     - Reader 0 alone
     - Rule's choice
   * - ``tdmr-gain-search-plain``
     - 7, 6 slipped
     - 9, 6 slipped
     - 9, 6 slipped
     - 19.5 dB, seed 2
   * - ``tdmr-gain-search-reader0``
     - 13, 6 slipped
     - 17, 6 slipped
     - 17, 6 slipped
     - 19.5 dB, seed 2
   * - ``tdmr-gain-search-both``
     - 0
     - 3, none slipped
     - 17, 6 slipped
     - 19.5 dB, seed 1
   * - ``tdmr-gain-search-reader0-acq``
     - 6, 4 slipped
     - 8, 4 slipped
     - 8, 4 slipped
     - 19.5 dB, seed 4
   * - ``tdmr-gain-search-both-acq``
     - 1, 1 slipped
     - 2, 1 slipped
     - 8, 4 slipped
     - None

With both readers driving timing at the earlier gains no sector of the joint
set slips or fails. At the zone description's gains the joint set slips on
the sector of ``rt_tdmr_gain`` (19.5 dB, seed 1), which the earlier
both-reader gains decode in 2 iterations. No point qualifies there, because
the reader 0 set read with both readers driving timing decodes every point
but two: seed 1 at 19.5 dB, where the joint set fails too, and seed 2, where
it finds no sync mark.
In the ``reader0`` runs 7 of the 13 failures of the joint set are not slips,
and four of them have fewer than 1,000 wrong bits in the first pass but still
end ``ITER`` after 20 iterations. In ``reader0`` and ``both`` one of the
failures of each reader 0 run is a sector that finds no sync mark.

Model comparison benches
------------------------

Four unit testbenches compare an RTL unit with the reference model, value
for value. Each reads a stimulus and an expected file written by a model
tool (see the reference model description) and fails on the first line it
cannot parse.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Unit
     - Compared
   * - ``dv/tb/servo/mk_servo_model_tb.sv``
     - ``mk_servo``
     - Every stream word in order, the cycle of each frame's first word when
       ``TREADY`` is always high or held, ``TLAST``, words held while
       stalled, and the drop, miss and truncation counters
   * - ``dv/tb/eq/mk_eq_model_tb.sv``
     - ``mk_eq``, SR and TDMR
     - Every output beat's cycle, samples and known bits, every capture
       (cycle, record, set, taps, target), every write-back row and every
       energy report
   * - ``dv/tb/det/mk_det_adapt_model_tb.sv``
     - ``mk_det_adapt``
     - Every capture (cycle, record, all 32 conditions) and every write-back
       row. The detector output beats are driven 129 cycles after their
       input beats, with decisions from the vector tool rather than from a
       detector
   * - ``dv/tb/sched/mk_sched_replay_tb.sv``
     - ``mk_sched``
     - Every dispatch (cycle, engine, record or job buffer), every
       ``o_abort``, the grant at every engine decision, every job result, the
       deadline of every sync mark, the pool at every commit start and
       force-end, the owner after every release, and the commit order, tags
       and status. ``backend_run --trace`` gives the events that it drives

The conditioning bench ``mk_front_cond_tb`` (see the reference model
description) works the same way. With ``+erase_model``, as in
``make test-front_cond_erase``, it also compares the erasure flag of every
output word with ``cond_flags.txt`` and fails when the model's flags are all
set or all clear.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
   * - ``make test-servo_model_tracks``, ``_offsets``, ``_viterbi``,
       ``_missed``, ``_full``, ``_drift``, ``_mark``, ``_noisy``, ``_weak``,
       ``_edge``, ``_random``
     - Pass, all eleven
   * - ``make test-eq_model``, ``make test-eq_model_tdmr``,
       ``make test-eq_model_seed7``
     - Pass, 114,304, 114,464 and 114,314 checks
   * - ``make test-eq_model_first_beat``
     - Pass, 114,297 checks. A start marker on the first beat after reset
       loads the gate in the cycle after that beat
   * - ``make test-eq_model_request``, ``make test-eq_model_request_tdmr``
     - Pass, 114,304 and 114,464 checks, 8 capture requests of which 6 take
       the capture
   * - ``make test-det_adapt_model``, ``make test-det_adapt_model_seed7``
     - Pass, 368 checks each (nine sectors)
   * - ``make test-front_cond_erase``
     - Pass, 6,283 words and 6,280 known flags (1,910 set) over ten gates
   * - ``make test-sched_replay``, ``make test-sched_replay_held``
     - Pass, 40 and 48 sectors (2 force-ends), 18 and 15 releases
   * - ``make test-sched_replay_abort``
     - Pass, 4 sectors, one deadline abort in each of the load, LDPC,
       detector and write-back phases, 1 grant
   * - ``make test-sched_replay_global``
     - Pass, 5 sectors, 3 grants and one refusal each by the pool, the
       deadline and the limit
   * - ``make test-sched_replay_rjob``
     - Pass, 14 sectors, 2 job requests, 5 job dispatches of which 3 follow
       an abort in the job's load phase, 4 grants on jobs, 2 job results and
       2 releases

Functional coverage
-------------------

``make coverage-func`` builds both top-level configurations again with
``+define+MK_FUNC_COVER`` and ``--coverage-user`` in ``build/cov-func``,
runs every top-level test of CI there, merges the ``coverage.dat`` files of
both builds with ``verilator_coverage`` and prints every bin with its count
(``dv/cover_report.py``). The target fails when no coverage file is left,
when the merge cannot be read, on a line of the merged file that it cannot
parse, and when its count of hit bins differs from the summary of
``verilator_coverage``. A test that fails leaves no coverage file, and the
target names every such test. The normal builds compile
``dv/tb/top/mk_tb_cover.sv`` as an empty file, so the covergroups cost CI
nothing. ``make coverage-func-report`` prints the report of the files that
are already there.

The covergroups sit in ``mk_tb_cover`` (instance ``cov`` of ``mk_tb_top``).
Most bins are sampled from the harness's pins: the gate levels, the APB
writes (a shadow of the programmed copy of zone rows 0 to 3 and of
``CODE_SHAPE``), the read stream and the servo stream. Accepted gate starts
and stops are the ``mk_gates`` outputs that the other tests already use.
Three small probes are bound by module name to the ports that the
specifications list, and they report to ``cov``:

* ``mk_tb_cover_sched`` on ``mk_sched`` mirrors the deadline, cost and limit
  that each buffer latches at its sync mark, and keeps, for each engine and
  cycle, the conditions of the credit pool rules that hold the grant back.
  A completion that is not ``OK`` and that followed a cycle with
  ``o_global_ok`` low 133 cycles earlier (the engine's write phase) counts as
  a refused decision, by the condition that held in the cycle before it. A
  refusal for which the mirror finds no condition is left out of the bins
  and counted in the log. It also sorts every ``o_forced``.
* ``mk_tb_cover_recovery`` on ``mk_recovery`` takes each write to ``RCMD``
  and its outcome by the order of checks of the recovery specification.
* ``mk_tb_cover_cond`` on each ``mk_cond`` counts each run of flagged words,
  as an asperity when the last row 1 enabled only ``TA_EN`` and as a drop-out
  when it enabled only ``DROP_EN``. The reader is the index in the instance
  path, which the probe prints at time zero.
* ``mk_tb_cover_frame`` on ``mk_frame`` is the only probe that reads internal
  registers, because no specified signal shows which mark framing matched or
  when it qualified the preamble. It counts the mark of each gate's first
  candidate (``take1`` or ``take2`` while the state is ``ST_HUNT``), and it
  sorts the first qualified beat of each gate (``s2_qual_r`` set) as late when
  the SM1 window had already opened before that beat (``start1_r`` below
  ``s2_base_r``). You must update its connections when those registers are
  renamed.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Bins
     - Sampled at
   * - ``cg_gate``
     - Read, write and servo gates
     - Each accepted gate start
   * - ``cg_zone``
     - Gate kind crossed with the same or another set than the previous
       gate, and the set change crossed with a start fewer than 256 cycles
       after the previous gate fell (back to back)
     - Each accepted gate start after the first
   * - ``cg_overlap``
     - A read, write or servo gate rising while another gate is high, and
       two gates rising in one cycle
     - Each rising edge at the pins
   * - ``cg_code``
     - Read and write gates crossed with the 17 x 152 and 23 x 152 codes
       (``MB`` of the last ``CODE_SHAPE`` write)
     - Each accepted read or write gate start
   * - ``cg_ratio``
     - ``RATIO`` of the gate's set in 1.02 to 1.2, above 1.2 to 1.5 and
       above 1.5 to 2.4, crossed with a negative and a positive bit-rate
       offset of the words being played
     - Each accepted read gate start
   * - ``cg_sync``
     - Sync found with ``SM2_EN`` clear (SM1), sync found with ``SM2_EN``
       set, no sync
     - Each status beat of a normal record
   * - ``cg_globals``
     - 0, 1, 2, and 3 or more global iterations
     - Each status beat of a normal record with data
   * - ``cg_grant``
     - Granted, refused by the pool, the deadline or the limit alone, and
       refused by several conditions
     - Each ``i_global_start`` of a normal sector, and each refused decision
   * - ``cg_forced``
     - Victim's buffer to a free recovery slot, to the new sector (no free
       slot), and a sector ended at its own sync mark
     - Each ``o_forced``
   * - ``cg_recovery``
     - Re-decode, release and a bad ``OP``, and each ``RERROR`` code
     - Each write to ``RCMD``
   * - ``cg_commit``
     - Records with and without data, crossed with read-stream backpressure
       (``o_rs_tvalid`` high with ``i_rs_tready`` low) inside the record
     - Each status beat
   * - ``cg_servo``, ``cg_servo_sign``
     - Each of the six words of a servo frame, and the sign of PES and of
       QPES
     - Each servo stream word
   * - ``cg_erase``
     - Asperity and drop-out flags of reader 0 and reader 1
     - Each run of flagged words at a conditioning output
   * - ``cg_mark``
     - First candidate of a gate on SM1 and on SM2
     - Each first candidate in ``mk_frame``
   * - ``cg_qual``
     - Preamble qualified before the SM1 window opened, and late (the window
       opened in an earlier beat)
     - The first qualified beat of each gate in ``mk_frame``

The bit-rate offset is not seen at the pins. ``rt_env`` records the
``--offset`` that it gives the channel generator in ``h.adc_offset``, and
runs that do not go through ``rt.render`` play at the nominal rate.
``cg_sync`` separates SM1 from SM2 by ``SM2_EN`` of the record's set, while
``cg_mark`` counts the mark that framing actually matched.

``make coverage`` gives the same bins from its own run, merged over the
top-level tests that it ran (see "Coverage"), and ``make coverage-func``
remains for a run of the bins alone.

The last full run was ``make coverage``. Its ``sr`` build ran all 37 ``sr``
top-level tests of CI, and all passed. The ``tdmr`` build was stopped
unfinished to leave time for the tests, so the 10 ``tdmr`` tests did not run
with coverage. The 37 tests hit 78 of the 96 bins. No refusal was left
without a mirrored reason, and the conditioning probe found only reader 0,
as the ``sr`` build has one reader.

Six ``sr`` tests were then added for the bins that a channel user can reach
in ``sr``. They ran in the ``sr`` build of ``make coverage-func``, built
alone, with the results below. All six pass, and together they hit 65 of the
96 bins, 11 of them among the 18 that the 37 tests had missed. The generator
gives a positive QPES only for an offset between 0.5 and 1.5 track, so
``rt_servo_offset`` reads its wedge 0.7 track off centre.

.. list-table::
   :header-rows: 1

   * - Test
     - Cycles
     - Simulator CPU time
     - Bins among the 18 missed
   * - ``make test-rt_ratio_bands``
     - 53,231
     - 60 s
     - ``cg_ratio`` 1.02 to 1.2 with a negative offset, 1.2 to 1.5 with
       either offset, 1.5 to 2.4 with a positive offset
   * - ``make test-rt_nosync_held``
     - 9,170
     - 13 s
     - ``cg_commit`` status-only record under backpressure
   * - ``make test-rt_servo_offset``
     - 31,712
     - 39 s
     - ``cg_servo_sign`` negative PES and positive QPES
   * - ``make test-top_gate_servo``
     - 5,329
     - 5 s
     - ``cg_overlap`` servo gate rising in an open gate (twice)
   * - ``make test-rt_global_limit``
     - 59,157
     - 73 s
     - ``cg_globals`` three or more (two records), ``cg_grant`` refused by
       several conditions (two decisions)
   * - ``make test-rt_held_full``
     - 80,031
     - 94 s
     - ``cg_forced`` with no free recovery slot (one force-end)

The CPU times are those of the simulator on a machine loaded to about 25,
where the wall times were about twice as long. The ``sr`` build of the bins
alone took 43 minutes with two threads on that machine.

The 37 older ``sr`` tests were then run again in the same build, and the run
was stopped after 13 of them had passed (``top_gates``, ``rt_servo``,
``top_loader``, ``rt_throughput``, ``rt_deadline``, ``rt_zone_write``,
``rt_held``, ``write_basic``, ``write_errors``, ``write_drop``,
``rec_redecode``, ``write_random`` and ``rec_reset``). ``top_credit`` and
``rec_b2b`` were cut short while running and left no data, and the other 22
did not start. Merged with the six new tests, the 19 tests that passed hit
81 of the 96 bins, and no refusal was left without a mirrored reason. Apart
from the seven bins below, every bin that the 19 tests miss was hit by the
37 tests of the last full run (the five ``cg_erase`` bins that reader 0
reaches, the two ``cg_ratio`` crosses of ``rt_offset`` and a servo gate on
the set of the gate before it). Counted over both runs,
the CI set therefore hits 89 of the 96 bins. No single run has measured that
figure.

.. list-table::
   :header-rows: 1

   * - Bins not hit
     - Test that needs to hit them
   * - ``cg_erase`` of reader 1 (three bins)
     - A ``tdmr`` round trip with one erasure detector enabled. The ``tdmr``
       tests did not run with coverage, and ``test-rt_tdmr_erase`` enables
       both detectors, which the probe does not count
   * - ``cg_forced`` at the sector's own sync mark
     - More than ``SLOTS`` - 2 sectors in their line pass at once, which
       needs several short gates with sync marks within one detector latency
       while every slot is held. No top-level test. The scheduler benches
       show it (``test-sched_random``, ``test-sched_odd``)
   * - ``cg_mark`` on SM2 and ``cg_sync`` with ``SM2_EN`` set
     - A top-level read with SM2 enabled and a damaged SM1. ``read_chain``
       does not model SM2 yet, so the expected values would come from the
       framing vectors of ``test-front_chain``
   * - ``cg_recovery`` error ``CODE``
     - Cannot occur at the channel, because a code load is refused while a
       slot holds a buffer. ``test-recovery`` shows it on the unit

Gate-level checks
-----------------

The synthesized netlists of the servo demodulator, the write path and the
commit unit are run in simulation on the ASAP7 cell functions, outside
``make ci``. ``make gate`` synthesizes them and runs every check below in
turn, and each check also has a target of its own. The netlists are those of
``make synth-<unit>`` in ``build/syn``, so you rerun the synthesis after an
RTL change.

Icarus reads the netlists with the platform's cell models (the RVT files and
``empty.v`` of ``$FLOW_HOME/platforms/asap7/verilog/stdcell``), whose flops
start unknown. Verilator cannot read the models' primitives, so for the
Verilator runs Yosys first rewrites each netlist in generic gates from the
cells' Liberty functions (``build/gate/<unit>/netlist.v``). The macros stay
as instances of the models in ``dv/macros``. Assertions inside the units are
not in a netlist, so the unit tests check only what their testbenches
compare.

The reset check (``dv/tb/gate/<module>_x_tb.v``) holds ``i_rst_n`` low for
16 cycles from an unknown state with every other input idle, releases it,
and then checks for 64 cycles that every control output is known and idle.
Data outputs are printed and not checked.

.. list-table::
   :header-rows: 1

   * - Target
     - Netlist
     - Control outputs checked
   * - ``make gate-x-servo``
     - ``mk_servo`` of ``make synth-servo``
     - ``o_ss_tvalid``, ``o_ss_tlast``, the drop, miss and truncation
       counters
   * - ``make gate-x-wpath``
     - ``mk_wpath`` of ``make synth-wpath``
     - ``o_ws_tready``, ``o_wr_enable``, ``o_wr_count``,
       ``o_status_valid``, ``o_busy``, ``o_dropped``
   * - ``make gate-x-commit``
     - ``mk_commit`` of ``make synth-commit``
     - ``o_job_ready``, ``o_rd_valid``, ``o_done``, ``o_stat_valid``,
       ``o_rs_tvalid``, ``o_rs_tuser``, ``o_rs_tlast``

The servo unit tests (``make gate-servo``, or ``make gate-servo_tracks`` and
so on) run ``mk_servo_tb`` on a netlist synthesized at the testbench's
parameters (``make synth-servo_tb``, with ``GATE_LAG`` and ``STAMP_LAG`` 0),
with the same wedges and plusargs as the RTL runs. The rewritten netlist
declares the parameters it was synthesized with and stops the simulation
when an instance asks for others.

The SR round trips ``rt_write_model`` and ``rt_write_read``
(``make gate-top``, or ``make gate-rt_write_model``) run on one top-level
build in which ``mk_wpath`` and ``mk_commit`` are their rewritten netlists
and the rest of the channel is RTL. The write path's tests ``write_basic``,
``write_errors``, ``write_random`` and ``write_drop`` (``make gate-wpath``,
or ``make gate-write_basic`` and so on) run on the same build with the
arguments of their RTL runs. The build (``build/gate/top_sr``) costs as much
as a top-level configuration, and it took 72 minutes at ``TOP_VJOBS=2`` on a
machine shared with other builds, so you run no other top-level build beside
it. The write path netlist is the full-size unit (``Z`` 256) with 48,921
cells and 12 register-file macros, and the commit netlist has 14,970 cells.

.. list-table:: Gate-level results
   :header-rows: 1

   * - Target
     - Result
   * - ``make gate-x-servo``, ``make gate-x-wpath``, ``make gate-x-commit``
     - Pass, every control output known and idle for 64 cycles after reset.
       The commit netlist failed before its stream sideband was held low
       between beats (``o_rs_tuser`` and ``o_rs_tlast`` came from the
       output queue's storage, which is not reset)
   * - ``make gate-servo`` (all nine servo tests)
     - Pass, with the same wedges and seeds as the RTL runs
   * - ``make gate-x-wpath``, ``make gate-x-commit`` on the current RTL
     - Pass (rerun on the netlists of the gate-level top-level build below)
   * - ``make gate-top``
     - Pass. ``rt_write_read`` commits its three sectors with status beats
       equal to the model, and ``rt_write_model`` writes four sectors whose
       bits equal the write path model and commits them with status beats
       equal to the model. An earlier version of the target passed an empty
       SNR to both tests, because the round-trip fragment that defines it is
       read after the gate-level one
   * - ``make gate-wpath``
     - Pass, all four tests. The write path model's comparison covered 21
       writes in ``write_basic``, 36 in ``write_errors`` (with 50 error
       cases reported as expected), 18 in ``write_random`` (16 random
       sectors, seed 0x4a4d00017eaff1c0) and 4 in ``write_drop``

The gate-level top-level runs took 1 to 9 minutes each on that machine.

Planted datapath assertion bugs
------------------------------

The bugs in this section are deliberate test bugs. Each one is applied with
``sed`` to a copy of the tree, never to the tree itself, to show that an
assertion of the LDPC read stage, the rotators or the detector datapath can
fail. ``make planted-datapath`` copies the tree into ``build/planted_datapath/<id>`` once per
row of ``dv/planted/datapath.tsv``, applies the row's expression, builds and runs
the row's unit test, and passes the row only when the simulation log reports
the named assertion as failed. A row whose expression changes nothing, whose
copy does not build, or whose run ends without that assertion failing, fails.
``make planted-datapath PLANTED_ROWS="D01 D04"`` runs the listed rows only.

.. list-table:: Deliberate test bugs
   :header-rows: 1

   * - Row
     - Deliberate bug
     - Test
     - Assertion that fails
   * - D01
     - ``mk_ldpc_rotate`` drops the fine rotation (``low_r`` held at zero)
     - ``ldpc_small``
     - ``a_rotation``
   * - D02
     - ``mk_ldpc_ctrl`` marks every layer's message as kept at the first
       message write
     - ``ldpc_small``
     - ``a_message_written``
   * - D03
     - ``mk_ldpc_read`` connects the write enable of the first lane group's
       sign RAM to that RAM's read enable register
     - ``ldpc_small``
     - ``a_signs_written``
   * - D04
     - ``mk_det_fwd`` adds branch *s* instead of *s* + 16 on the path from
       state *s*/2 + 8
     - ``det_model``
     - ``a_alpha_survivor``
   * - D05
     - ``mk_det_bwd`` takes state 2\ *s* instead of 2\ *s* + 1 on branch
       2\ *s* + 1
     - ``det_model``
     - ``a_beta_survivor``
   * - D06
     - ``mk_det_llr`` compares path sum 4\ *g* + 2 with itself instead of
       with 4\ *g* + 3
     - ``det_model``
     - ``a_tree_minimum``
   * - D07
     - ``mk_det_sub`` loads the forward unit's feed every sixteen steps
     - ``det_model``
     - ``a_load_spacing``
   * - D08
     - ``mk_det_sub`` gives the forward warm-up feed the lane of one step
       later
     - ``det_model``
     - ``a_lane_after_load``
   * - D09
     - ``mk_det_sub`` gives the LLR tree the step instead of the bit
       position
     - ``det_model``
     - ``a_llr_order``

Each row was caught by its own assertion, as it stands, when
``make planted-datapath`` last ran it.

Proofs
------

``make formal`` runs every proof of ``FORMAL`` side by side and prints one
line per proof with its result, what the proof covers and its wall-clock time
from the SymbiYosys log (``formal: PASS ldpc_hazard unbounded (k-induction
length 8) in 283 s``). A proof with abc pdr is unbounded. A proof with ``smtbmc`` in
prove mode is unbounded by k-induction of the stated length. A proof in bmc
mode holds only to its depth. ``dv/formal/report.py`` writes the line, and a
log without a result or a run time fails the target.

.. list-table:: Proofs in CI
   :header-rows: 1

   * - Proof
     - Engine
     - Depth or induction length
     - Time
   * - ``det_sched``
     - abc pdr
     - Unbounded
     - 7 s
   * - ``elastic``
     - abc pdr
     - Unbounded
     - 103 s
   * - ``gates``
     - abc pdr
     - Unbounded
     - 25 s
   * - ``ldpc_hazard``
     - smtbmc bitwuzla
     - k-induction, length 8
     - 56 s
   * - ``ldpc_hazard_cover``
     - smtbmc yices
     - Cover, depth 24
     - 100 s
   * - ``sched_e1``, ``sched_e2``, ``sched_e3``
     - smtbmc bitwuzla
     - k-induction, length 6
     - 101 s, 144 s, 112 s
   * - ``sched_live``
     - smtbmc bitwuzla
     - k-induction, length 1
     - 59 s
   * - ``wpath_intake``
     - abc pdr
     - Unbounded
     - 18 s
   * - ``wpath_rate``
     - smtbmc yices
     - k-induction, length 3
     - 18 s

The times are wall-clock times of the ``make formal`` step of a whole
``.ci/run`` on 8 cores, with the lint, elaboration and test builds of that
run beside it.

The stop-rule assertions ``a_stop_syndrome`` and ``a_shortened_positive``
stay bounded at depth 32. An abc pdr run of the same harness in prove mode
ended undecided at its time-out of 20 min, and a k-induction attempt of
length 8 at Z = 4 fails its step (see the LDPC decoder specification).
This bounded proof (``ldpc_stop``, ``abc bmc3``) needs about 20 minutes of
one core, longer than any other step of CI, so it runs outside CI under
``make formal-long`` (or ``make proof-ldpc_stop``). It passed to depth 32 in
1,242 s in the last CI that held it, and ``make formal-long`` on the present
RTL passed to depth 32 with 1,272 s of processor time (97 minutes of
wall-clock time on a shared machine). The simulation tests of the decoder
still check both assertions as concurrent assertions.

Commit in time is proved by ``sched_live`` (the scheduler specification,
"Commit in time"), and ``test-sched_live`` and ``test-sched_live_wide`` run
the same property as a concurrent assertion.

Coverage
--------

``make coverage`` runs outside CI, because it rebuilds every test and takes
well over the time of CI. In ``build/cov`` it builds each unit test of CI
that has a Verilator build with ``--coverage-line --coverage-toggle``, and
both top-level configurations (``sr`` and ``tdmr``) once each with
``--coverage-line``, ``--coverage-user`` and ``+define+MK_FUNC_COVER``. The
top-level builds leave out toggle coverage to keep their build time down, so
the toggle figure of a unit comes from its unit tests alone. The
unit tests run on ``COV_UNIT_JOBS`` jobs (1 by default) beside the top-level
builds and tests on ``COV_TOP_JOBS`` jobs (2), and each top-level test starts
as soon as its configuration is built. The steps have targets of their own:
``make coverage-run`` runs the tests (``COV_TESTS`` narrows it and clears only
the data of the tests named), and ``make coverage-report`` merges whatever
the runs left.

The report merges every ``coverage.dat`` with ``verilator_coverage``, lists
each test with its result (``no-data`` where a test left no file, as a
test that stops on ``$fatal`` does, and ``not-run`` where it never started),
and
prints line, branch and toggle coverage for each folder under ``rtl/``
(``dv/coverage.py``). Line and branch figures are given twice, with every
point and with the points of ``dv/coverage_waivers.tsv`` left out. The toggle
figure counts source lines as ``verilator_coverage`` writes them to lcov, not
single bits. The target is 90% line coverage in every unit after the waivers,
and a unit without data fails it. The same merge gives the functional
coverage report of the top-level tests (see "Functional coverage"), so one
run gives both figures. Uncovered lines and branches that are not waived go
to ``build/cov/merged_line_missed.txt`` and
``build/cov/merged_branch_missed.txt``.

Each row of the waiver table names a file, a line range, the text of the
first line and the reason. The report fails when the first line no longer
holds that text, so a waiver never drifts onto other code after an edit. A
waiver is only for code that cannot run in any build that is shipped or
tested (an elaboration-time check or constant function, the ``default`` arm of
a case that lists every state), never for code that a test could reach.

The figures below come from one run on a machine shared with other builds
(load 20 to 35 on 8 cores). The ``sr`` top-level build with coverage took
about 48 minutes with two threads. The ``tdmr`` build was stopped unfinished
so that the ``sr`` tests and the unit tests could run in the time left, so
the 10 ``tdmr`` top-level tests are not in the figures. The unit tests ran
through their ``result-NAME`` targets with the coverage flags, with the
two-reader and parameter variants first, and ``test-front_cond`` ran again
after its twelfth gate was added. ``make coverage-report`` then merged 107
of the 121 tests: all 37 ``sr`` top-level tests (all passing) and 70 of the
74 unit tests (all passing). The other four unit tests (``det_adapt_fit``,
``eq_lms_tdmr``, ``eq_lms_joint`` and ``itr_erase_head``) failed on the RTL of
that run, stopped on ``$fatal`` and left no data. ``itr_erase_head`` has
passed since the second timing loop design.

The figures were not measured again after the six tests of "Functional
coverage" were added. A later ``tdmr`` build with coverage was stopped after
compiling 36 of its 252 files in about 20 minutes on a machine loaded to 25,
because at that rate it needed about two hours, so the ``tdmr`` tests have
still not run with coverage.

.. list-table::
   :header-rows: 1

   * - Unit
     - Line
     - Line, waived
     - Branch
     - Branch, waived
     - Toggle (lines)
   * - ``commit``
     - 36 of 37, 97.3%
     - 100.0%
     - 96.3%
     - 96.3%
     - 94.4%
   * - ``common``
     - 33 of 59, 55.9%
     - 100.0%
     - 87.2%
     - 98.4%
     - 100.0%
   * - ``cond``
     - 129 of 129, 100.0%
     - 100.0%
     - 100.0%
     - 100.0%
     - 100.0%
   * - ``det``
     - 473 of 475, 99.6%
     - 99.6%
     - 98.1%
     - 98.1%
     - 100.0%
   * - ``engine``
     - 134 of 134, 100.0%
     - 100.0%
     - 95.1%
     - 95.1%
     - 100.0%
   * - ``eq``
     - 217 of 217, 100.0%
     - 100.0%
     - 95.9%
     - 95.9%
     - 100.0%
   * - ``frame``
     - 128 of 128, 100.0%
     - 100.0%
     - 92.6%
     - 92.6%
     - 100.0%
   * - ``itr``
     - 409 of 409, 100.0%
     - 100.0%
     - 95.7%
     - 95.7%
     - 100.0%
   * - ``ldpc``
     - 285 of 285, 100.0%
     - 100.0%
     - 97.3%
     - 97.3%
     - 99.3%
   * - ``recovery``
     - 118 of 118, 100.0%
     - 100.0%
     - 100.0%
     - 100.0%
     - 100.0%
   * - ``regs``
     - 343 of 343, 100.0%
     - 100.0%
     - 99.4%
     - 99.4%
     - not measured
   * - ``sched``
     - 250 of 251, 99.6%
     - 99.6%
     - 96.3%
     - 96.3%
     - 99.8%
   * - ``servo``
     - 237 of 237, 100.0%
     - 100.0%
     - 99.2%
     - 99.2%
     - 100.0%
   * - ``slot``
     - 94 of 94, 100.0%
     - 100.0%
     - 100.0%
     - 100.0%
     - not measured
   * - ``top``
     - 124 of 126, 98.4%
     - 98.4%
     - 96.0%
     - 96.0%
     - not measured
   * - ``wpath``
     - 258 of 287, 89.9%
     - 100.0%
     - 95.3%
     - 99.6%
     - 100.0%
   * - All units
     - 3,268 of 3,329, 98.2%
     - 99.8%
     - 95.2%
     - 96.9%
     - 99.7%

Every unit meets the target after the waivers. ``common`` and ``wpath`` are
below it without them, because their waived lines are constant functions
that only elaboration evaluates. ``regs``, ``slot`` and ``top`` have no unit
test, so they have no toggle figure. ``rtl/itr`` is being redesigned, so its
figure will change with the new timing loop.

The waiver table holds five rows: the shape functions of ``mk_ram_1p`` and
``mk_ram_1r1w``, the network functions of ``mk_wpath_crc`` and
``mk_wpath_scrambler``, and the ``default`` arm of the state case of
``mk_commit``, which lists all four states of a two-bit state register. That
arm is dead code in the RTL.

The lines left uncovered after the waivers are listed below. None of them
puts its unit below the target.

.. list-table::
   :header-rows: 1

   * - Lines
     - What they do
     - Test that needs to reach them
   * - ``mk_det_bm_lane.sv`` 67 to 68
     - Prediction error clamped at +511
     - A detector vector whose noise sample lies more than 511 above its
       prediction (``test-det_model``). Whether the ranges of the detector's
       input and predictor allow such an error has not been worked out. If
       they do not, the clamp is dead code
   * - ``mk_sched_credit.sv`` 100
     - Credit pool saturated at its negative limit (−2\ :sup:`23`)
     - A scheduler case with a small ``BUDGET`` that keeps the engines busy
       for about 8.4 million cycles more than the budgets added
   * - ``mk_read_back.sv`` 516 to 517
     - A normal record's commit held while the commit unit is not ready
     - A recovery result committed in the cycles in which a normal record
       becomes ready. ``test-rec_b2b`` does not meet it

Elaboration check
-----------------

``make elab`` reads every shipped build into Yosys with the slang frontend
and fails on any combinational loop, undriven or multiply driven net
(``check -assert``) and on any latch. The builds are ``sr`` and ``tdmr`` and
the three corners of the size range, ``sr_e1s4`` (one engine, four slots),
``sr_e4s16`` (four engines, 16 slots) and ``tdmr_e4`` (two readers, four
engines), all at full size (Z = 256). ``make ci`` runs them one after another,
and ``make elab-range`` runs the corners alone. Each build writes its log to
``build/elab/<build>.log``.

The frontend reads unpacked arrays as registers (``--no-implicit-memories``),
which is how synthesis maps every array outside the RAM wrappers. The
behavioural arrays of ``mk_ram_1p`` and ``mk_ram_1r1w`` carry a ``ram_style``
attribute, so they stay memories. Read as memories, the other arrays cost
far more. Every element write in a loop, such as the equalizer's LMS
products, became a multiplexer over the whole array, and the check pass
spends time in proportion to the square of a cell's width. The SR build
then took 9 min 39 s (525 s of CPU time) and 5.0 GB, the one-engine,
four-slot corner took 7.5 minutes and 3.5 GB even at Z = 32, and a run of
the 16-slot corner at Z = 32 was stopped in the check pass after 22 minutes
at 6.2 GB. The circulant size was not the cause, because the widest cells
sit in the equalizer's LMS and in the FIRs of the line equalizer and of
every engine, which do not depend on Z.

The table gives one run of each build under ``make elab-<build>``, one after
another, on a machine shared with a synthesis run and other builds (load 25
to 36 on 8 cores). Wall time under that load was up to 1.4 times the CPU
time.

.. list-table:: Elaboration check, one build at a time
   :header-rows: 1

   * - Target
     - Wall time
     - CPU time
     - Peak memory
   * - ``make elab-sr``
     - 3 min 12 s
     - 164 s
     - 4.0 GB
   * - ``make elab-tdmr``
     - 3 min 30 s
     - 175 s
     - 4.1 GB
   * - ``make elab-sr_e1s4``
     - 2 min 6 s
     - 95 s
     - 2.8 GB
   * - ``make elab-sr_e4s16``
     - 5 min 1 s
     - 222 s
     - 5.8 GB
   * - ``make elab-tdmr_e4``
     - 4 min 26 s
     - 224 s
     - 5.6 GB

Note that the two four-engine corners need close to 6 GB each, so ``make elab``
runs the builds one at a time unless you set ``ELAB_JOBS``. For the 16-slot
corner, reading the design takes 1.5 GB, ``proc`` raises that to 4.1 GB and
the check pass to 5.8 GB. Reducing the circulant size does not help much,
because the 16-slot corner at Z = 32 still peaked at 5.2 GB.

The check still finds faults with arrays read this way. In a copy of the
tree, a combinational loop through the credit pool (``pool_sum`` computed
from ``pool_nxt`` in ``mk_sched_credit``) failed the ``sr_e1s4`` check with
74 loop reports. Removing the default assignment of ``o_free`` in
``mk_sched_engines`` failed it with one, which Yosys reported as a loop
through ``o_free`` and not as a latch, so the latch selection itself was not
exercised by these runs.

Register map from the documents
-------------------------------

``make test-top_regmap`` checks the register map as the interface
description ("Register map", "Control register map" and "Write status") and
the recovery specification ("Registers" and "Commands") give it, in the
``sr`` configuration. It is written from those documents alone, without the
RTL or ``sw/mk_regs.h``, so it is independent of ``top_regs``, which reads
its register list from the header. The expected table was typed by hand into
``dv/tb/top/tests/top_regmap_tb.sv``, one entry per register with its
address, access type, reset value and field mask, and no parser generates
it. ``CONFIG`` is formed from its documented fields and the build
parameters, and the test stops at once if that value differs from the
documented SR value ``0x08020821``. The test logs every mismatch and carries
on, so one run lists all of them, and it fails at the end if there was any.

.. list-table:: ``top_regmap`` checks
   :header-rows: 1

   * - Part
     - Checks
   * - Reset values
     - Every control register and every register of both recovery slots,
       read before any write. ``VERSION`` must read 1.0 (``0x00010000``).
   * - RW registers
     - All ones, all zeros, a walking one and a walking zero, with bits
       outside the fields reading zero, then a value of its own left in
       each register. This covers both readers' 16 ``RTAP`` words per slot.
   * - RO and RC registers
     - Writes of ones and zeros complete with ``o_pslverr`` and change
       nothing. An RC register reads zero while its FIFO is empty.
   * - ``ERRORS`` (W1C)
     - Ones and zeros with no cause pending leave it at zero. With
       ``GATE_REFUSED`` set, zeros and every other bit leave the bit set,
       and its own bit clears it.
   * - WO registers
     - A read completes with ``o_pslverr``. ``CODE_CTRL`` takes zero, and
       ``COMMIT`` outside a load completes with ``o_pslverr`` and leaves
       ``CODE_STATUS`` at zero. ``RCMD`` with ``OP`` 0 and with ``OP`` 3 on
       an empty slot completes without ``o_pslverr``, ``RERROR`` then reads
       ``EMPTY``, and the slot stays empty.
   * - ``CODE_SHAPE``
     - Writes outside a load complete with ``o_pslverr``, and it reads zero.
   * - Zone sets
     - All ones and all zeros in each of the 2,048 programmed words, a
       walking one and a walking zero through the four words of rows 0 and
       1 of set 15, and a distinct pattern in every word, read back after
       the fill, after the refused accesses and after reset. Fixed rows of
       the working copy read as the programmed copy, and writes to the
       working copy complete with ``o_pslverr``. ``SW_WRITTEN`` stays
       ``0x0000FFFF``.
   * - Code lists
     - Reads and writes of the first, second and last entry of both lists
       complete with ``o_pslverr`` outside a load, and ``CODE_STATUS`` stays
       zero.
   * - Refused accesses
     - The 37 gaps of the control block and every gap of both slots, read
       and written. Sample words of the unmapped regions (``0x0100`` to
       ``0x0FFF``, slots 2 to 15, ``0x6000`` to ``0x7FFF``, list entries 768
       and above, and ``0xAC00`` upward), unaligned addresses in every
       region, and the 15 partial strobes on four writable words. Every
       register and every programmed zone word is read again afterwards. An
       access with ``i_pprot`` at 7 behaves as one at 0.
   * - Causes and interrupt
     - A refused read gate, a refused write gate and a read and write gate
       rising together, with the code not valid after reset. ``ERRORS``,
       ``IRQ_STATUS``, ``o_irq``, the ``WSTAT`` entry with ``REFUSED`` and
       ``WSTAT_LEVEL`` are checked, and ``OVERRUN`` stays zero.
   * - Reset
     - Every register returns to its reset value, and the zone sets keep
       their contents.

Every access must complete with one wait state, because the harness fails
the test otherwise. The test also counts the write-stream beats of every
packet at the pins and fails unless ``i_ws_tlast`` comes on beat 511, so a
wrong write status entry can be told from a wrong packet.

Some parts of the map are left out on purpose, because writing them would
start something. ``CODE_CTRL.LOAD`` would start a code load, so
``CODE_SHAPE`` is never written inside a load here, and ``RCMD`` is never
written with ``OP`` 1 (re-decode) or 2 (release). ``top_loader`` and
``rec_redecode`` write these. The working copy of an adaptive row holds no
defined value before the first broadcast of its set, and a broadcast needs
an accepted gate, so only the response to those reads is checked. The
statistics and erasure FIFOs, ``OVERRUN``, ``FORCED``, ``SERVO_DROP``,
``SERVO_MISS`` and ``CREDIT`` are seen only empty or at zero, and the
``ERRORS`` bits other than ``GATE_OVERLAP`` and ``GATE_REFUSED`` are never
set, because they need sectors on the media.
