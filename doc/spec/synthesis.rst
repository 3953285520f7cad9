Synthesis
=========

The full-size SR build (one reader, two engines, eight slots, two recovery
slots, Z = 256) is synthesized for ASAP7 at 360 MHz with the stock OpenROAD
flow's Yosys step and the slang frontend, and the netlist is timed with
OpenROAD at the slow corner. One config (``syn/config.mk``) and one SDC
(``syn/constraint.sdc``) serve the whole channel and every unit. Neither run
is part of ``make ci``.

Running
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Run
   * - ``make synth``
     - The SR build. The LDPC decoder, the branch metric lane, the
       sub-detector and the slot store on their own, then the detector, the
       engine and the rest of the channel, each around the boundary models
       of its parts
   * - ``make synth-tdmr``
     - The TDMR build. Its slot store and engine, then its channel, taking
       the decoder and the detector from ``make synth``
   * - ``make synth-range``
     - The corner with four engines and 16 slots. Its slot store and engine,
       then its channel, taking the decoder and the detector from
       ``make synth``
   * - ``make synth-<unit>``
     - One unit: ``engine``, ``ldpc``, ``det``, ``det_lane``, ``det_sub``,
       ``sched``, ``slot``, ``commit``, ``cond``, ``itr``, ``eq``,
       ``frame``, ``wpath``, ``regs``, ``servo``, ``recovery``,
       ``itr_tdmr`` (timing recovery with two readers), ``servo_tb`` (the
       servo demodulator at the parameters of its unit testbench, for the
       gate-level check), and the layout sizes and modules of the section
       "Layout"
   * - ``make synth-units``
     - Every unit, two at a time

``make synth-tdmr`` and ``make synth-range`` read the models of
``make synth`` from the same build folder, so you run ``make synth`` first.
Each run writes to ``build/syn/<unit>``. Its ``summary.txt`` gives the cell
count, the flop count, the area, the macros, the worst slack before and after
fanout repair, the cells, flops, area, macros and worst path of each instance
group, and the nets that drive more than 16 macro pins. ``paths.txt`` gives
the 20 worst paths in full, ``endpoints.txt`` the slack of every endpoint and
``times.txt`` the wall and processor time of the Yosys and OpenROAD steps.
An instance group holds the first two levels of ``u_`` and ``g_`` instances
(``u_read.u_back`` in the channel, ``u_pes`` in the servo demodulator). The
netlist is flat, and synthesis names only the flops and the cells it keeps,
so a gate that it left unnamed is counted in the group of the nearest named
cell that it feeds. A part taken from its own run counts that run's totals
in the group of its instance.

You can set ``FLOW_HOME`` (``/opt/orfs/flow``), ``NUM_CORES`` (the threads
of one run), ``SYN_JOBS`` (runs at a time where the order allows, 2) and
``SYN_MEMORY``, the address-space limit of one Yosys or OpenROAD run (12 GB).
Two runs at a time need the whole memory of a 24 GB machine, so set
``SYN_JOBS=1`` when other builds share it.

Boundary models
---------------

The channel is not synthesized flat. A flat run of the SR build stopped in
technology mapping at the 12 GB limit (10.2 GB resident), and a channel run
that linked the netlists of all its parts was killed by the kernel at
20.8 GB. The blocks that repeat (the engine, the decoder, the detector, its
branch metric lane and its sub-detector) and the slot store are therefore
synthesized once each, in runs of their own, and the run above takes each as
a black box. After fanout repair, a part's own
run writes its boundary model with OpenSTA's ``write_timing_model``, which
gives every input port's setup and hold against the clock, every output
port's delay from the clock and every path from an input to an output. The
run above reads the model as a library cell, and ``syn/model_lef.py`` writes
an abstract view of the cell's pins, because OpenROAD links a cell only with
a LEF view. Timing before placement does not read that view.

.. list-table:: What each run of ``make synth`` times
   :header-rows: 1

   * - Run
     - Parts taken as models
     - Paths timed
   * - ``synth-ldpc``
     - None
     - Every path of the decoder, with its ports at the port budget
   * - ``synth-det_lane``
     - None
     - Every path of one branch metric lane
   * - ``synth-det_sub``
     - None
     - Every path of the first sub-detector
   * - ``synth-slot``
     - None
     - Every path of the slot store
   * - ``synth-det``
     - Eight lanes, eight sub-detectors
     - The schedule, the input stage, the stores and the output, and every
       path into and out of the lanes and the sub-detectors
   * - ``synth-engine``
     - Decoder, detector
     - The engine's own logic and stores, and every path into and out of
       the decoder and the detector
   * - ``synth-channel``
     - Two engines, the line detector, the slot store
     - Every other unit of the channel, and every path into and out of the
       engines, the line detector and the slot store

A path that stays inside a part is timed only in the part's own run, where
the part's ports have the budget of the constraints below, and a path that
crosses a part's ports is timed in the run above it. The TDMR build and the
corner of the size range are cut in the same way, with their own slot store
and engine. The line detector and the detectors of the engines use one
model, and so do the engines of one build, because their parameters are
identical. Note that no optimization crosses these boundaries.

The eight sub-detectors are not identical. Each subtracts its own constant
(eight slots times its index) from the slot counter in its step counters,
and the flow synthesizes only the first (``SUB`` = 0). Its model stands for
all eight in the detector's run, and its cells, flops and area are counted
eight times. The other seven are not synthesized or timed on their own. The
subtraction sits between the sub-detector's own slot counter register and
its four step counters.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Item
     - Setting
   * - Clock
     - ``i_clk``, 2,778 ps, ideal
   * - Inputs
     - 556 ps (20% of the period) maximum and 62 ps minimum delay. Every
       input comes from a flop of the same clock tree in a neighbouring
       unit, so its earliest change arrives one insertion delay and one
       clock to output after the edge. The minimum adds the earliest routed
       clock sink of the laid-out units at BC (33.5 ps, the gate inputs,
       taken as 30 ps) and the smallest clock to output of
       ``DFFHQNx1_ASAP7_75t_R`` in the FF library (32 ps). At WC the same
       figures are larger, but the SDC takes one minimum for both corners,
       so WC is checked with 62 ps. ``make pnr`` fails a unit whose
       earliest clock sink at BC lies under 30 ps
   * - Outputs
     - 556 ps maximum and 0 ps minimum delay. Hold across a boundary is
       checked at the receiving unit's inputs
   * - Reset
     - No path is timed from ``i_rst_n`` in synthesis, because the reset net
       is not buffered before placement. Layout times it as any other input
   * - Cells
     - RVT, slow corner (SS NLDM, 0.63 V, 100 C)
   * - Macros
     - The platform's single-corner views: 218 ps clock to output, 50 ps
       setup, 5 fF per input pin

Yosys does not buffer for the load of macro pins, and a net that drives many
of them carries hundreds of femtofarads. Before the slack is reported,
OpenROAD's ``repair_design`` therefore buffers and sizes the nets that break
the library's slew and capacitance limits, as placement will, but with no
wire load. The summary also gives the worst slack of the netlist as Yosys wrote
it. The figures are pre-placement figures without wires and clock skew.

RAM macros
----------

The RAM wrappers (``mk_ram_1p``, ``mk_ram_1r1w``) keep their behavioural
arrays in simulation. When ``MK_RAM_MACROS`` is defined, as the synthesis
config does, an array over 4,096 bits is tiled in width and depth over one
macro shape, and smaller arrays stay in flops. The shape is the one whose
tiles take the least footprint, counting a 2 um halo on every side. Single
port arrays go to the platform's fakeram (no write mask) and 1R1W arrays to
its fakeregfile (write mask tied high).

Yosys also infers memories from register arrays outside the wrappers, and the
flow refuses any inferred memory over ``SYNTH_MEMORY_MAX_BITS``. The config
sets it to 8,192 bits so that two register arrays of the channel stay in
flops: the read path's parameter capture FIFO (``mk_read_area``, four entries
of 1,502 bits after optimization) and the detector adaptation's stage-6 sums
(``mk_det_adapt_grad``, 2 x 2,304 bits), which are pipeline registers written
in every cycle. A four-entry FIFO in flops takes less area than the 33 tiles
it would need as a register file. Every array over 4,096 bits inside a RAM
wrapper still goes to macros.

.. list-table:: Macro shapes
   :header-rows: 1

   * - Wrapper
     - Shapes (words x bits)
   * - ``mk_ram_1r1w``
     - 32 x 46, 64 x 64, 128 x 64
   * - ``mk_ram_1p``
     - 2048 x 39, 256 x 256, 64 x 256, 256 x 32, 512 x 8

The read latency at the wrapper ports is one cycle, and ``o_rdata`` is
defined only in the cycle after a read. The upper address bits pick the tile
row, and a register of the row of the last read steers the output, so the
tiled path adds no register on the data. Every user takes the word in the
cycle after its read, or keeps the part it needs for longer in its own
register. The LDPC decoder reads its code store in every cycle one entry
ahead of the entry at its list pointer, which it keeps in a register, and it
reads a layer's check message again for every block of the layer. The read path keeps the
equalizer capture that it reads at a line end in a register for the whole
parameter area write.

Both wrappers take ``i_rst_n``, which clears the register that marks the
cycle after a read. In simulation a wrapper drives a changing pattern on
``o_rdata`` in every cycle that does not follow a read, on the behavioural
array as well as on the macro models, so a user that samples the word late
fails its tests. Synthesis of the behavioural array keeps the output register
with its read enable, as a flop memory has it anyway.

The macro simulation models are in ``dv/macros``. Each named macro is a thin
wrapper with the platform's port names around one parameterized model per
kind, ``mk_fakeram_model`` for the single-port RAMs and
``mk_fakeregfile_model`` for the register files. The models drive the same
kind of pattern on a cycle without a read, starting from the simulator's
initial value because a macro has no reset. You run any test on them with
``RAM_MACROS=1``, for example ``make test-ldpc_codes RAM_MACROS=1
BUILD=build/macros``.

.. list-table:: Mapping of the SR build
   :header-rows: 1

   * - Memory
     - Words x bits
     - Copies
     - Shape
     - Tiles per copy
   * - LDPC APP, one memory per group of 32 lanes
     - 152 x 256
     - 16
     - 128 x 64
     - 8
   * - LDPC code store
     - 768 x 17
     - 2
     - 128 x 64
     - 6
   * - LDPC write FIFO, one memory per group of 32 lanes
     - 64 x 320, and 64 x 346 for the first group
     - 16
     - 64 x 64
     - 5, and 6 for the first group
   * - LDPC check messages, one memory per group of 32 lanes
     - 24 x 544
     - 16
     - 32 x 46
     - 12
   * - LDPC signs, one memory per group of 64 lanes
     - 768 x 64
     - 8
     - 128 x 64
     - 6
   * - Engine channel LLRs
     - 152 x 1,536
     - 2
     - 128 x 64
     - 48
   * - Engine extrinsic LLRs
     - 8 x 2,304
     - 2
     - 32 x 46
     - 51
   * - Detector store
     - 16 x 2,654
     - 24
     - 32 x 46
     - 58
   * - Detector forward store
     - 32 x 256
     - 24
     - 32 x 46
     - 6
   * - Detector adaptation samples
     - 128 x 74
     - 1
     - 128 x 64
     - 2
   * - Timing recovery line
     - 32 x 146
     - 1
     - 32 x 46
     - 4
   * - Slot samples
     - 4,837 x 72
     - 10
     - 2048 x 39
     - 6
   * - Slot LLRs
     - 152 x 1,536
     - 10
     - 256 x 256
     - 6
   * - Slot decoded bits
     - 129 x 256
     - 10
     - 256 x 256
     - 1
   * - Zone table, programmed
     - 256 x 32
     - 8
     - 128 x 64
     - 2
   * - Zone table, working
     - 112 x 128
     - 2
     - 128 x 64
     - 2
   * - Encoder layer parities
     - 24 x 256
     - 1
     - 32 x 46
     - 6
   * - Encoder list
     - 768 x 14
     - 1
     - 128 x 64
     - 6

The detector rows count three detectors, the line detector and one in each
engine.

Results
-------

The figures below come from one run of ``make synth SYN_JOBS=1 NUM_CORES=4``
on the SR build. That run used the RTL from before the decoder's RAM ports
moved to registers per lane group (LDPC decoder, "Store port registers") and
before timing recovery took the weighted two-reader stream. The decoder's row
comes from ``make synth-ldpc`` run again on the present RTL, and the other
rows are those of the earlier RTL. The worst slack is taken after fanout
repair, and the raw column is the worst slack of the netlist as Yosys wrote
it. Area includes the macros, and a run's totals include its parts as often
as they are instantiated.

.. list-table:: Runs of ``make synth``, 2,778 ps, slow corner, before placement
   :header-rows: 1

   * - Target
     - Cells
     - Flops
     - Area (um2)
     - Macros
     - Raw worst slack (ps)
     - Worst slack (ps)
     - Failing endpoints
   * - ``make synth-ldpc``
     - 256,357
     - 26,895
     - 74,111
     - 231
     - 1,335.5
     - 1,335.5
     - 0
   * - ``make synth-det_lane``
     - 102,578
     - 4,962
     - 12,763
     - 0
     - 942.0
     - 942.0
     - 0
   * - ``make synth-det_sub``
     - 95,103
     - 14,950
     - 13,758
     - 6
     - 1,449.7
     - 1,449.7
     - 0
   * - ``make synth-slot``
     - 201,428
     - 29,313
     - 420,153
     - 130
     - 970.5
     - 970.5
     - 0
   * - ``make synth-det``
     - 1,623,227
     - 171,430
     - 257,379
     - 512
     - 921.2
     - 921.2
     - 0
   * - ``make synth-engine``
     - 2,027,380
     - 206,197
     - 367,016
     - 841
     - 620.7
     - 978.9
     - 0

.. list-table:: Worst path of each run
   :header-rows: 1

   * - Target
     - Worst path
   * - ``make synth-ldpc``
     - Block FIFO output through the stop decision to the iteration count
   * - ``make synth-det_lane``
     - Condition weight port to the weighted squared error
   * - ``make synth-det_sub``
     - Own slot counter register through the step counter to the read
       address of the forward store
   * - ``make synth-slot``
     - Owner map (``i_owner``) to ``o_dropped``
   * - ``make synth-det``
     - Input stage's level register into a branch metric lane
   * - ``make synth-engine``
     - Sample read port to the FIR's products

The channel's run (``make synth-channel``), which gives the SR build's
totals and its figures per unit instance, had not finished when these tables
were written, so they have no channel row. Its Yosys step had run for 35
minutes.

Run time
~~~~~~~~

The steps before the channel's took 120.1 minutes of wall time and 90.4
minutes of processor time, on cores 2 to 7 of an 8-core machine with one run
at a time (``SYN_JOBS=1``, ``NUM_CORES=4``) and an address-space limit of
10 GB. The run from start to end has not been timed yet. The machine was
shared the whole time. Two layout runs of the stock flow, Yosys runs of other
branches, Verilator builds and simulations of a CI run, C model runs and
formal proofs ran beside it, and the one-minute load average, sampled every
five minutes, ranged from 13 to 45. The processor time is user
plus system time of the step and all its child processes.

.. list-table:: Steps of ``make synth``
   :header-rows: 1

   * - Step
     - Wall time (min)
     - Processor time (min)
     - Peak resident memory (GB)
   * - ``ldpc``, yosys
     - 20.4
     - 15.3
     - 1.5
   * - ``ldpc``, openroad
     - 4.3
     - 3.0
     - 1.5
   * - ``det_lane``, yosys
     - 18.2
     - 12.6
     - 0.6
   * - ``det_lane``, openroad
     - 4.3
     - 3.0
     - 0.7
   * - ``det_sub``, yosys
     - 7.1
     - 5.3
     - 0.4
   * - ``det_sub``, openroad
     - 3.7
     - 2.9
     - 0.7
   * - ``slot``, yosys
     - 13.1
     - 10.0
     - 0.8
   * - ``slot``, openroad
     - 19.3
     - 14.5
     - 1.4
   * - ``det``, yosys
     - 1.7
     - 1.1
     - 0.3
   * - ``det``, openroad
     - 1.4
     - 0.9
     - 0.8
   * - ``engine``, yosys
     - 24.5
     - 19.8
     - 1.3
   * - ``engine``, openroad
     - 2.2
     - 2.0
     - 1.0
   * - ``channel``, yosys
     - Not finished
     -
     -

The runs of the parts (decoder, lane, sub-detector and slot store) have no
order among them, so ``SYN_JOBS=2`` runs two of them at a time where the
memory allows. The slot store's OpenROAD step took longer than its Yosys
step. Fanout repair and the model's write took 18 of its 19 minutes, while
the whole OpenROAD step of the decoder, with more cells, took 4 minutes. The
slot store is not a repeated block, so its netlist could be linked into the
channel's run in place of its model, which would save that time at the cost
of a larger channel run. That has not been tried.

Macro-pin fan-out
-----------------

Yosys does not buffer a net for the load of macro pins, and ``repair_design``
buffers such a net before placement only when it breaks the library's slew or
capacitance limit, with no wire load. Every run therefore lists the nets of
its netlist as Yosys wrote it that drive more than 16 macro pins, with their
driver, in ``summary.txt`` (``fanout`` lines). A driver is a register, a
macro output, an input port of the unit or logic. Clock pins and the nets of
the tie cells are left out. A net that drives many macro pins should come
from a register of its own tile group, as the APP read address does (one
register per group of 32 lanes). The table gives the nets of the SR runs of
``make synth`` above. A bus is one row. The decoder is left out, because
every one of its RAM ports is now driven from registers per lane group
(LDPC decoder, "Store port registers"). Its largest net drives 12 macro pins
in ``make synth-ldpc`` on the present RTL, against 49 nets over 16 pins and
95 pins on the largest before the change.

.. list-table:: Nets that drive more than 16 macro pins
   :header-rows: 1

   * - Unit
     - Net
     - Macro pins
     - Driver
   * - Detector
     - Store write and read enables, two per store
     - 58 (16 nets)
     - Logic (the schedule's enable register gated with ``i_rst_n``, one
       AND2 gate per net)
   * - Detector
     - Store read and write addresses, per store (64 nets)
     - 58
     - The store's own port register
   * - Detector
     - One bit of the metric word (``bm_word[2561]``), 8 pins in each store
     - 64
     - One register
   * - Slot store
     - Sample word and erasure flags (``i_smp_x``, ``i_smp_erase``, 72
       bits), three tiles in each of ten buffers
     - 30
     - Input port
   * - Engine
     - Extrinsic store write address (3 bits) and write enable
     - 51
     - Logic (one XOR, XNOR or buffer per net)
   * - Engine
     - Extrinsic store read address (3 bits) and read enable
     - 51
     - One register each
   * - Engine
     - Channel LLR store read and write addresses (7 bits each)
     - 48
     - Logic (one gate per bit)
   * - Engine
     - Channel LLR store write and read enables (four nets)
     - 24
     - Logic (one gate each)

The sub-detector and the branch metric lane have no such net. The channel's
own nets are not listed, because its run had not finished. The sample word
of the slot store comes from the channel, and its driver there has not been
looked up. The enables that logic drives are the nets most at risk once
wires are added.

Hold registers
--------------

Until the tiled path lost its hold registers, every mapped word was kept in
flops, one per data bit of each copy in the mapping table, and each of these
flops had a 2:1 multiplexer on the wrapper output. Computed from the mapping
table, that is 115,680 flops in the SR build, or 42,165 um2 at the area of
the ``DFFHQx4_ASAP7_75t_R`` cells (0.3645 um2) that held them in the
decoder, without the multiplexers. An earlier ``make synth-ldpc`` netlist
held 9,259 such flops.

The saving has not been measured on this RTL. A measurement needs the
affected parts synthesized with this flow on the commit before that change.
The detector, the sub-detector, the slot store and the engine's own logic
have not changed for synthesis since then, so a Yosys run of each on that
commit compares one to one with the runs above. The decoder and the rest of
the channel have changed in other ways as well, and would need a run on the
commit of the change itself.

Failing paths
-------------

No endpoint of the runs above misses 2,778 ps after fanout repair. On the
earlier RTL the decoder failed before repair (raw worst slack −1,264.1 ps,
worst slack +404.3 ps after repair), on the write enable of the 95
check-message tiles, which one gate drove. Its RAM ports now come from
registers per lane group, and the decoder meets 2,778 ps with +1,335.5 ps
before and after repair. Note that the figures carry no wire delay, so the
detector's lane inputs are the margin most at risk after placement.

Earlier cuts of the RTL failed on such nets, and each was fixed in the RTL.
The decoder's APP read address and enable now come from one register per
group of 32 lanes, after one gate drove the read address of 64 APP tiles
(320 fF, 4.4 ns slew) and failed by 232.0 ps. Every detector store has its
own port registers, in one always block per store with a keep attribute,
after Yosys merged the copies of the eight stores into one flop with 471
loads (1,105.2 ps short at 1,857 endpoints). The engine decodes the read
enable, address and pass end of its extrinsic store a cycle early into
flops, after one AND5 gate drove the enable of all 51 tiles and failed by
68.7 ps.

The boundary models change where a path is timed, and with it the slack of
some paths. The detector's worst path, from the input stage's level register
into a branch metric lane, had 411.7 ps in the last run that linked the
lanes' netlists into the detector's run, and it has 921.2 ps against the
lane's model. The input stage and the lane have not changed for synthesis
since that run.
One level register drives the same input of all eight lanes, and the model
gives the setup time of each lane input as the lane's own run found it, where
the port has no driving cell. The difference has not been broken down, so take
the 411.7 ps of the linked run as the margin of the lane inputs.

Units outside ``make synth``
----------------------------

The other units are synthesized in the channel's own run and appear in its
table above. The table below gives the last run of each on its own, with the
unit's ports constrained as above. Only the framing row comes from the
present RTL. The other runs were not repeated on it.

.. list-table:: Units on their own at 2,778 ps, slow corner, before placement
   :header-rows: 1

   * - Target
     - Cells
     - Area (um2)
     - Macros
     - Raw worst slack (ps)
     - Worst slack (ps)
     - Worst path
   * - ``make synth-sched``
     - 16,084
     - 1,982
     - 0
     - 957.0
     - 957.0
     - Budget input to the credit pool
   * - ``make synth-commit``
     - 14,824
     - 2,073
     - 0
     - 1,364.2
     - 1,364.2
     - Corrected-bit count
   * - ``make synth-cond``
     - 19,428
     - 2,442
     - 0
     - 1,164.7
     - 1,164.7
     - AGC output sample to the AGC gain update
   * - ``make synth-itr``
     - 108,486
     - 13,604
     - 4
     - 313.6
     - 313.6
     - Slicer threshold through the Mueller-Muller sum and the phase gain to
       the phase correction
   * - ``make synth-itr_tdmr``
     - 182,908
     - 22,518
     - 4
     - −148.7
     - −148.7
     - Slicer threshold through the combined stream's Mueller-Muller sum
       and the phase gain to the phase correction (26 endpoints fail)
   * - ``make synth-frame``
     - 15,063
     - 2,178
     - 0
     - 1,205.3
     - 1,205.3
     - Beat position through the SM2 window compare to the SM2 match position
   * - ``make synth-eq``
     - 97,305
     - 12,455
     - 0
     - 372.7
     - 372.7
     - Target tap g1 to the error energy sum
   * - ``make synth-wpath``
     - 49,207
     - 8,742
     - 12
     - 1,668.8
     - 1,668.8
     - Write gate ignore to the write stream ready
   * - ``make synth-regs``
     - 28,226
     - 9,317
     - 20
     - 1,257.6
     - 1,257.6
     - APB address to the code loader's column counts
   * - ``make synth-servo``
     - 30,578
     - 3,984
     - 0
     - 1,104.7
     - 1,104.7
     - Position error step to the burst sample register

.. list-table:: Paths that were expected to be long
   :header-rows: 1

   * - Path
     - Target
     - Worst slack (ps)
   * - LDPC circulant rotation, read and write rotators
     - ``make synth-ldpc``
     - 2,193.0 and 2,229.9
   * - LDPC minimum search over 256 lanes
     - ``make synth-ldpc``
     - 2,089.0
   * - LDPC stop decision, block FIFO output through the layer check into
       the control registers
     - ``make synth-ldpc``
     - 1,335.5
   * - LDPC APP read enable of a lane group, issue stage to the APP tiles
     - ``make synth-ldpc``
     - 1,821.0
   * - Slot store, owner map to the drop flag
     - ``make synth-slot``
     - 970.5
   * - Slot store, owner records to the macro enables
     - ``make synth-slot``
     - 1,247.8
   * - Detector branch metric lane
     - ``make synth-det_lane``
     - 942.0
   * - Detector branch metrics, level register into a lane model
     - ``make synth-det``
     - 921.2
   * - Detector forward and backward units (worst paths start at the
       sub-detector's slot counter)
     - ``make synth-det_sub``
     - 1,505.6 and 1,540.9
   * - Detector LLR tree
     - ``make synth-det_sub``
     - 1,640.9
   * - Detector store ports, schedule registers to the store macro pins
       (read enable and write address)
     - ``make synth-det``
     - 1,671.0 and 2,158.5
   * - Scheduler, every path including the two pickers over 16 records
     - ``make synth-sched``
     - 957.0
   * - Timing loop, NCO phase register around its loop (worst path from
       the gate restart flag)
     - ``make synth-itr``
     - 355.2
   * - Timing loop, error register through the frequency gain to the
       frequency word (worst path from the acquisition flag)
     - ``make synth-itr``
     - 453.7
   * - Timing loop, short equalizer output through the detector and the
       phase gain to the phase correction
     - ``make synth-itr``
     - 313.6
   * - Timing loop, phase correction into the interpolator's position stage
     - ``make synth-itr``
     - 485.5

TDMR build
----------

``make synth-tdmr`` synthesizes the TDMR build (two readers, two engines,
eight slots, two recovery slots, Z = 256) in the same way as the SR build.
Its slot store keeps both readers' samples and its engines equalize both, so
the slot store (``make synth-slot_tdmr``) and the engine
(``make synth-engine_tdmr``) are synthesized again with ``READERS`` = 2, and
the channel's run (``make synth-channel_tdmr``) takes their models. The
decoder, the detector, its lane and its sub-detector are the same in every
build and come from ``make synth``.

The TDMR build has not been synthesized yet, so no figure is given for it.

Four engines and 16 slots
-------------------------

``make synth-range`` synthesizes the largest corner of the size range (one
reader, four engines, 16 slots, two recovery slots, Z = 256) in the same way.
With 32 records the record number is five bits wide, so the slot store
(18 buffers, ``make synth-slot_e4s16``) and the engine (``REC_W`` = 5,
``make synth-engine_s16``) are synthesized again at the corner's sizes, and
the channel's run (``make synth-channel_e4s16``) takes their models for its
four engines. The corner's totals count the engine and the decoder four
times, the detector five times (the line detector and one per engine), and
the lane and the sub-detector 40 times each.

The corner has not been synthesized yet, so no figure is given for it.

Layout
------

Units are taken from Verilog to routed layout with the stock OpenROAD flow
on ASAP7, one unit per run, outside ``make ci``. ``make pnr`` lays out the
targets in the order of the table of layout targets below and stops at the
first that fails, and ``make pnr UNIT=<unit>`` lays out one. Each run resynthesizes its
unit from the RTL and writes to ``build/pnr/<unit>`` (the flow's log in
``flow.log``, the summary in ``pnr.txt``). You can set ``PNR_CORES`` (4) and
``FLOW_HOME``.

A unit passes when every net is routed, the detailed router leaves no DRC
violation and no net with an antenna violation, and neither setup nor hold
slack is negative at the slow (WC) or the fast (BC) corner. The run then
fails when the summary says ``FAIL``. A unit that fails timing after
placement gets its RTL fixed, and after two attempts a miss is listed with
its best figure.

Config
~~~~~~

``syn/pnr.mk`` includes the synthesis config (``syn/config.mk``), so a unit
is synthesized for layout exactly as by ``make synth-<unit>``, with the same
RAM macros, the corners WC and BC with the macros' views, and a 2 um halo
around each macro. The SDC is ``syn/constraint.sdc``. A layout run sets
``MK_LAYOUT`` in the environment, and the SDC then times ``i_rst_n`` like any
other input, because the flow buffers the reset net at placement.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``CORE_UTILIZATION``
     - 40%
     - Room for hold buffers and the repair of long nets
   * - ``PLACE_DENSITY``
     - 0.60
     - The platform's default
   * - ``TNS_END_PERCENT``
     - 100
     - Every violating endpoint is repaired, not only the worst
   * - ``HOLD_SLACK_MARGIN``
     - 20 ps
     - Hold is repaired with a margin for the clock skew after routing
   * - ``SETUP_SLACK_MARGIN``
     - 0 ps
     - Setup is repaired to zero slack
   * - ``NUM_CORES``
     - 4 (``PNR_CORES``)
     - Half the machine

``syn/pnr_report.py`` writes the summary. It reads the router's log
(``5_2_route.log``, the last violation count and the antenna check), the
final metrics (``6_report.json``, utilization), the final report's presence
and the elapsed time and peak memory that every step's log ends with, and it
queries the final database in the flow's own open step
(``open_6_final.odb`` with the extracted parasitics) for the worst and total
negative setup and hold slack of each corner, the power of each corner, the
clock latency range of each corner (``report_clock_latency``), the cell count
and the nets without a wire. A report that is missing or a line that it
cannot parse fails the script. The run also fails when the unit's earliest
clock sink at BC lies under the insertion delay that the minimum input delay
assumes (``io_insertion`` in the SDC), because the unit's own tree would then
show that figure too long. The cell count leaves out taps and
fillers and includes the buffers that the flow inserted. The run time is the
sum of the steps' elapsed times, and the peak memory is the largest resident
size of any one step.

Sizes
~~~~~

The servo demodulator's 29,213 cells took 2 h 35 min on three threads and
8.9 GB, and about 60,000 cells take 18 GB, so a unit is laid out whole up to
about 30,000 cells. A larger unit is laid out at a reduced size where its RTL has
a size parameter that keeps the structure, or else by its largest module
that fits, at the parameters its parent gives it. Each layout target has a
``make synth-<target>`` of its own, which gives the cell count before
placement.

No module holds exactly the scheduler and the commit unit. ``mk_read_back``
connects them through its own commit arbitration between records and
recovery results, so a layout top of the two alone would have to copy that
logic. They are therefore laid out as two runs (``sched`` and ``commit``).

.. list-table:: Layout targets
   :header-rows: 1

   * - Target
     - Module
     - Size
     - Cells before placement
   * - ``commit``
     - ``mk_commit``
     - Whole
     - 14,824
   * - ``servo``
     - ``mk_servo``
     - Whole
     - 30,578
   * - ``sched``
     - ``mk_sched``
     - Whole (eight slots, two recovery slots, two engines)
     - 16,084
   * - ``frame``
     - ``mk_frame``
     - Whole
     - 15,063
   * - ``cond``
     - ``mk_cond``
     - Whole (one reader)
     - 19,428
   * - ``recovery``
     - ``mk_recovery``
     - Whole (two recovery slots, ten buffers, two engines)
     - 8,740
   * - ``regs``
     - ``mk_regs``
     - Whole, with the zone RAM and the code loader (20 macros)
     - 28,226
   * - ``ldpc_small``
     - ``mk_ldpc``
     - *Z* = 8, 16 columns, 4 layers, 64 list entries, ``DEG_MAX`` = 16
     - 30,004
   * - ``eq_fir4``
     - ``mk_fir``
     - Four taps, one group of four (16 taps and four groups in the
       equalizer)
     - 22,226
   * - ``det_llr``
     - ``mk_det_llr``
     - The LLR tree of one sub-detector
     - 10,818
   * - ``engine_update``
     - ``mk_engine_update``
     - The engine's channel and APP update stage (*Z* = 256)
     - 26,074
   * - ``wpath``
     - ``mk_wpath``
     - Whole (*Z* = 256)
     - 48,921

The decoder's layout size keeps the two-stage log shifter over *Z* and the
per-lane minimum search of *Z* = 256, whose structure does not depend on
``DEG_MAX``, and ``make test-ldpc_z8`` tests it against the C model. Its
arrays fall under the macro threshold and stay in flops. At the sizes of
``make test-ldpc_small`` (*Z* = 16, 32 columns, 8 layers) it had 81,439
cells. The FIR at four taps keeps the equalizer FIR's three stages (the
products, the sums of four, and the rounded and saturated total), and only
the last stage is shorter, because it adds one group instead of four.

Results
~~~~~~~

.. list-table:: Layout results
   :header-rows: 1

   * - Target
     - Cells
     - Utilization
     - Setup WNS / TNS, WC (ps)
     - Setup WNS / TNS, BC (ps)
     - Hold WNS / TNS, WC (ps)
     - Hold WNS / TNS, BC (ps)
     - DRC / antenna
     - Power WC / BC (mW)
     - Result
   * - ``make pnr UNIT=commit``
     - 17,394
     - 45.4%
     - +758.7 / 0
     - +1,842.9 / 0
     - +51.4 / 0
     - +49.1 / 0
     - 0 / 0
     - 4.74 / 7.81
     - Pass. All 17,852 nets routed. Earliest clock sink at BC 88.1 ps.
       33 min with 2 cores (peak 5.4 GB)
   * - ``make pnr UNIT=servo``
     - 30,566
     - 41.4%
     - +628.8 / 0
     - +1,758.8 / 0
     - +58.6 / 0
     - +26.3 / 0
     - 0 / 0
     - 3.55 / 5.68
     - Pass. All 30,560 nets routed. Earliest clock sink at BC 103.5 ps.
       51 min with 2 cores (peak 9.0 GB)
   * - ``make pnr UNIT=frame``
     - 15,882
     - 43.0%
     - +888.2 / 0
     - +1,926.9 / 0
     - +55.7 / 0
     - +27.5 / 0
     - 0 / 0
     - 2.79 / 4.48
     - Pass. All 16,055 nets routed. Earliest clock sink at BC 85.9 ps.
       36 min with 2 cores (peak 5.3 GB)
   * - ``make pnr UNIT=recovery``
     - 9,234
     - 44.0%
     - +1,470.9 / 0
     - +1,899.2 / 0
     - +40.3 / 0
     - +51.7 / 0
     - 0 / 0
     - 1.02 / 1.60
     - Pass. All 9,536 nets routed. Earliest clock sink at BC 69.6 ps.
       21 min with 2 cores (peak 3.4 GB)

The four runs above used the 97 ps minimum input delay and ran on an 8-core
machine shared with other builds. The framing run is of the present RTL, and
the other three are of the RTL of their units at the time, which has not
changed since. Hold repair inserted 2,486
buffers in the commit unit, 1,432 in the servo demodulator, 1,093 in the
framing unit and 519 in the recovery unit (``4_1_cts.log``). An earlier
minimum of 133 ps, taken from the trees before routing, failed the clock
latency check in the commit and recovery runs, because the routed trees are
shorter.

Not laid out
~~~~~~~~~~~~

Every unit below except the slot store, timing recovery and the channel has
a layout target that fits one run. The layout runs were limited
by time on a machine shared with other builds, where the framing unit's
run (14,701 cells on two threads) took 3 h 06 min, so these targets were
not started or not finished.

.. list-table::
   :header-rows: 1

   * - Unit
     - Reason
   * - Scheduler (``sched``)
     - Not finished. Its one run was stopped in detailed routing, in the
       router's second iteration, after about two hours, and a second run
       could not end in the time left
   * - LDPC decoder (``ldpc_small``)
     - Not finished. Its run was stopped in detailed routing, before the
       router's first iteration, after 2 h 15 min on three threads, because
       it could not end in the time left. After global routing it had
       30,114 cells and 41.1% utilization, with a worst setup slack of
       +1,397.0 ps and a worst hold slack of +32.8 ps and no negative slack
       (the flow's global routing metrics, ``5_1_grt.json``), with the
       earlier minimum input delay of 278 ps
   * - Conditioning (``cond``) and registers (``regs``)
     - Not started, for time
   * - Write path (``wpath``)
     - Not started. It has 48,921 cells (``make synth-wpath``), which need
       about 15 GB and three to four hours in one run, and the shared
       machine had neither beside the other layouts
   * - Slot store at four slots (``slot4``)
     - Too large for one run. With four slots and its two recovery buffers
       (six buffers, eight records, two engines, one reader) it keeps its
       macro tiling, owner map and reader ports, and it has 124,119 cells,
       253,146 um2 and 78 macros (``make synth-slot4``). Four slots is the
       smallest size of the range, so no smaller size keeps its structure
   * - Equalizer
     - Not started, for time. Its layout target is its FIR at four taps
       (``eq_fir4``). The whole unit has
       97,305 cells (``make synth-eq``), its FIR at 16 taps 91,249
       (``make synth-eq_fir``) and its LMS on its own 109,778
       (``make synth-eq_lms``, with every input a free port)
   * - Timing recovery
     - No module fits and meets the port budget. The whole unit has 107,320
       cells (``make synth-itr``), its estimator 49,637
       (``make synth-itr_est``) and its interpolator for one reader 46,629
       (``make synth-itr_interp``), and it has no size parameter that keeps
       its structure. Its tracking loop filter has 11,070 cells but fails
       by 313.6 ps at 50 endpoints before placement
       (``make synth-itr_track``), from ``i_threshold`` through the
       Mueller-Muller sum to ``o_phase``, because the port's 20% input
       delay stands where the unit has a held zone register. These runs
       are on the RTL before the unit's redesign
   * - Detector
     - Not started, for time. Its layout target is the LLR tree of one
       sub-detector (``det_llr``). The
       whole detector has 1,695,427 cells (``make synth-det``), its branch
       metric lane 102,578 (``make synth-det_lane``) and one sub-detector
       95,103 (``make synth-det_sub``), and the detector has no size
       parameter. The forward recursion unit has 6,274 cells
       (``make synth-det_fwd``)
   * - Engine
     - The whole engine has 2,153,386 cells with its decoder and detector
       (``make synth-engine``). Its detector pass feed did not synthesize
       on its own within an 8 GB limit (``make synth-engine_pass`` stopped
       at 7.1 GB), and its channel and APP update stage has 26,074 cells
       (``make synth-engine_update``), which is its layout target. That
       run was not started, for time
   * - Channel
     - Not planned. It is far past what one run routes on these machines
