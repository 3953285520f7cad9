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
unit's ports constrained as above. Only the framing and timing recovery rows
come from the present RTL. The other runs were not repeated on it.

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
     - 108,882
     - 13,633
     - 4
     - 116.2
     - 116.2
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
   * - Timing loop, slicer threshold through the detector and the phase
       gain to the phase correction
     - ``make synth-itr``
     - 116.2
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
on ASAP7, one unit per run, outside ``make ci``. The design is far past
40,000 cells, so it is laid out unit by unit, and a unit that is itself too
large for one run is laid out at a reduced size or by its modules (see
"Sizes"). ``make pnr`` runs every target in the table of layout targets
below, the largest first, and goes on after a target fails. It then prints
one result line per target and one ``not laid out`` line per module in
``PNR_NOT_LAID_OUT``, and it fails when any target fails or that list is not
empty. ``make pnr UNIT="<unit> ..."`` or ``make pnr-<unit>`` lays out only the
targets named, and then only their results decide. Each run resynthesizes
its unit from the RTL and writes to ``build/pnr/<unit>`` (the flow's log in
``flow.log``, the summary in ``pnr.txt``). You can set ``PNR_CORES`` (4),
``PNR_JOBS`` (1) and ``FLOW_HOME``. A run peaks at about 0.3 GB per thousand
cells after hold repair, so keep ``PNR_JOBS`` at 1 on a 24 GB machine unless
the targets running together are small.

A unit passes when every net is routed, the detailed router leaves no DRC
violation and no net with an antenna violation, and neither setup nor hold
slack is negative at the slow (WC) or the fast (BC) corner. The run also
fails when the query of the final database sees a clock other than ``clk``
or a period other than the SDC's, when an input other than the clock or an
output lacks a minimum or a maximum delay on ``clk``, when the constraints
hold a timing exception, when ``check_setup`` reports an unconstrained
endpoint, an unclocked register pin or a port without a delay, or when the
query did not read the extracted parasitics (``6_final.spef``). A unit that
fails timing after placement gets its RTL fixed, and after two attempts a
miss is listed with its best figure.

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
     - 40%, the engine's update stage 8% and the detector's input feed 25%
     - Room for hold buffers and the repair of long nets. A unit with more
       port bits than the edge of its die holds at 40% gets a larger die.
       Pins sit two tracks apart on M4 and M5, about ten per um of edge,
       and the update stage's 7,543 port bits failed pin placement at 40%
       (PPL-0024)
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
   * - ``MK_REPAIR_BUFFER_PERCENT``
     - 100
     - Timing repair after clock tree synthesis and after global routing
       may insert buffers up to the instance count (``syn/pnr_repair.tcl``,
       through the flow's ``PRE_CTS_TCL`` and ``PRE_GLOBAL_ROUTE_TCL``
       hooks). The flow's own cap is 20%
   * - ``NUM_CORES``
     - 4 (``PNR_CORES``)
     - Half the machine

The buffer cap is the cause of the LLR tree's earlier failure. Its 908 inputs
enter flops directly, and at WC the clock reaches those flops 182 to 214 ps
after the port, while the SDC lets an input change 62 ps after the edge
(97 ps then). Each such input therefore needs well over 100 ps of hold
buffers at WC. With the 97 ps minimum, repair reached the flow's cap at
2,435 buffers with hold at -57.3 ps and stopped the run (RSZ-0060). With the
cap raised and still the 97 ps minimum, the same run inserted 4,669 buffers
and met hold. A unit with
many registered inputs thus grows by its hold buffers, for example the read
path's parameter area from 27,034 cells to 31,078.

``syn/pnr_report.py`` writes the summary. It reads the router's log
(``5_2_route.log``, the last violation count and the antenna check), the
final metrics (``6_report.json``, utilization), the final report's presence
and the elapsed time and peak memory that every step's log ends with, and it
queries the final database in the flow's own open step
(``open_6_final.odb`` with the extracted parasitics) for the worst and total
negative setup and hold slack of each corner, the power of each corner, the
clock latency range of each corner (``report_clock_latency``), the cell
count, the nets without a wire, the clocks, the delays of every port (from
``write_sdc``) and four ``check_setup`` checks. A report that is missing or a
line that it cannot parse fails the script. The run also fails when the
unit's earliest clock sink at BC lies under the insertion delay that the
minimum input delay assumes (``io_insertion`` in the SDC), because the
unit's own tree would then show that figure too long. The cell count leaves
out taps and fillers and includes the buffers that the flow inserted. The
run time is the sum of the steps' elapsed times, and the peak memory is the
largest resident size of any one step.

Sizes
~~~~~

A unit is laid out whole up to about 50,000 cells. A larger unit is laid out
at a reduced size where its RTL has a size parameter that keeps the
structure, or else by its modules that fit, each at the parameters its
parent gives it. Each layout target has a ``make synth-<target>`` of its
own, which gives the cell count before placement. The detector's input feed
is laid out in its forward form (``REVERSE`` = 0). The reverse form differs
only in a constant subtraction from the lane index.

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
   * - ``wpath``
     - ``mk_wpath``
     - Whole (*Z* = 256)
     - 48,921
   * - ``det_adapt_weight``
     - ``mk_det_adapt_weight``
     - The detector adaptation's weight and offset update
     - 43,395
   * - ``ldpc_small``
     - ``mk_ldpc``
     - *Z* = 8, 16 columns, 4 layers, 64 list entries, ``DEG_MAX`` = 16
     - 30,004
   * - ``servo``
     - ``mk_servo``
     - Whole
     - 30,578
   * - ``regs``
     - ``mk_regs``
     - Whole, with the zone RAM and the code loader (20 macros)
     - 28,226
   * - ``engine_update``
     - ``mk_engine_update``
     - The engine's channel and APP update stage (*Z* = 256)
     - 26,074
   * - ``eq_fir4``
     - ``mk_fir``
     - Four taps, one group of four (16 taps and four groups in the
       equalizer)
     - 22,226
   * - ``cond``
     - ``mk_cond``
     - Whole (one reader)
     - 19,428
   * - ``sched``
     - ``mk_sched``
     - Whole (eight slots, two recovery slots, two engines)
     - 16,084
   * - ``det_feed``
     - ``mk_det_feed``
     - One input feed of a sub-detector
     - 15,289
   * - ``frame``
     - ``mk_frame``
     - Whole
     - 15,063
   * - ``commit``
     - ``mk_commit``
     - Whole
     - 14,824
   * - ``det_llr``
     - ``mk_det_llr``
     - The LLR tree of one sub-detector
     - 10,818
   * - ``recovery``
     - ``mk_recovery``
     - Whole (two recovery slots, ten buffers, two engines)
     - 8,514
   * - ``read_area``
     - ``mk_read_area``
     - The read path's parameter area (one reader, 16 records, ten buffers)
     - 27,034
   * - ``det_fwd``
     - ``mk_det_fwd``
     - One forward recursion unit of a sub-detector
     - 6,274
   * - ``det_bwd``
     - ``mk_det_bwd``
     - One backward recursion unit of a sub-detector
     - 6,336
   * - ``itr_track``
     - ``mk_itr_track``
     - The timing loop's detector and filter (one reader)
     - 11,161
   * - ``itr_nco``
     - ``mk_itr_nco``
     - The timing loop's NCO
     - 4,918
   * - ``itr_elastic``
     - ``mk_elastic``
     - The elastic buffer (16 entries of 20 bits, eight lanes)
     - 5,071
   * - ``det_sched``
     - ``mk_det_sched``
     - The detector's window schedule
     - 552
   * - ``gates``
     - ``mk_gates``
     - The gate inputs
     - 190

The decoder's layout size keeps the two-stage log shifter over *Z* and the
per-lane minimum search of *Z* = 256, whose structure does not depend on
``DEG_MAX``, and ``make test-ldpc_z8`` tests it against the C model. Its
arrays fall under the macro threshold and stay in flops. The FIR at four
taps keeps the equalizer FIR's three stages (the products, the sums of four,
and the rounded and saturated total), and only the last stage is shorter,
because it adds one group instead of four.

The timing loop's tracking filter keeps its own copy of the slicer
threshold, loaded with the NCO's zone copy. With the threshold taken from
the port, the module's cut put the port's 556 ps input delay at the start of
the loop's longest path, and ``make synth-itr_track`` failed by 132.9 ps on
26 endpoints. With the copy it gives +54.0 ps before placement.

Results
~~~~~~~

The runs below used the present flow settings and the 62 ps minimum input
delay, on commit 5a6489b, whose RTL is that of this release. They ran on an
8-core machine, several at a time, with one or two threads each.

.. list-table:: Layout results
   :header-rows: 1

   * - Target
     - Cells
     - Utilization
     - Setup WNS, WC / BC (ps)
     - Hold WNS, WC / BC (ps)
     - Earliest clock sink, BC (ps)
     - Power WC / BC (mW)
     - Run
   * - ``make pnr-servo``
     - 31,045
     - 41.8%
     - +636.5 / +1,762.5
     - +59.4 / +27.0
     - 102.7
     - 3.56 / 5.70
     - Pass. 81 min on 2 threads, peak 9.0 GB
   * - ``make pnr-frame``
     - 16,655
     - 44.0%
     - +887.8 / +1,921.8
     - +57.9 / +24.9
     - 85.0
     - 2.81 / 4.51
     - Pass. 85 min on 1 thread, peak 6.0 GB
   * - ``make pnr-det_llr``
     - 18,462
     - 55.8%
     - +1,047.2 / +1,667.4
     - +65.7 / +33.0
     - 85.8
     - 4.34 / 6.98
     - Pass. 91 min on 1 thread, peak 4.9 GB
   * - ``make pnr-commit``
     - 19,151
     - 47.9%
     - +746.4 / +1,832.5
     - +67.4 / +45.9
     - 88.2
     - 4.80 / 7.91
     - Pass. 94 min on 1 thread, peak 5.3 GB
   * - ``make pnr-read_area``
     - 31,078
     - 45.2%
     - +508.0 / +1,079.5
     - +89.5 / +50.9
     - 101.7
     - 5.43 / 8.65
     - Pass. 112 min on 2 threads, peak 9.6 GB
   * - ``make pnr-recovery``
     - 9,892
     - 45.8%
     - +1,469.5 / +1,894.4
     - +42.3 / +40.8
     - 69.5
     - 1.03 / 1.63
     - Pass. 34 min on 2 threads, peak 3.5 GB
   * - ``make pnr-itr_track``
     - 11,011
     - 40.7%
     - +91.4 / +1,266.0
     - +35.9 / +36.3
     - 57.8
     - 5.25 / 8.75
     - Pass. 50 min on 1 thread, peak 3.5 GB
   * - ``make pnr-det_fwd``
     - 7,273
     - 45.4%
     - +840.0 / +1,349.0
     - +26.7 / +34.4
     - 58.1
     - 1.18 / 1.89
     - Pass. 22 min on 2 threads, peak 2.7 GB
   * - ``make pnr-det_bwd``
     - 7,357
     - 45.1%
     - +848.7 / +1,309.7
     - +30.8 / +36.6
     - 57.7
     - 1.22 / 1.95
     - Pass. 22 min on 2 threads, peak 2.8 GB
   * - ``make pnr-itr_nco``
     - 4,718
     - 40.5%
     - +78.5 / +1,204.7
     - +47.1 / +49.0
     - 52.1
     - 1.74 / 2.82
     - Pass. 30 min on 1 thread, peak 1.9 GB
   * - ``make pnr-itr_elastic``
     - 4,922
     - 41.1%
     - +1,467.9 / +1,882.6
     - +27.0 / +37.4
     - 65.4
     - 1.17 / 1.87
     - Pass. 59 min on 1 thread, peak 3.7 GB
   * - ``make pnr-det_sched``
     - 627
     - 46.3%
     - +1,262.9 / +1,485.5
     - +46.1 / +51.4
     - 43.7
     - 0.07 / 0.11
     - Pass. 7 min on 1 thread, peak 1.0 GB
   * - ``make pnr-gates``
     - 249
     - 50.4%
     - +1,371.5 / +1,534.0
     - +28.9 / +46.6
     - 33.5
     - 0.03 / 0.05
     - Pass. 3 min on 1 thread, peak 1.0 GB

Every run above routed every net with 0 DRC and 0 antenna violations, 0 total
negative slack, both delays on every port, no timing exception and no
``check_setup`` report. The run time is the sum of the steps on the threads
given, on a shared machine.

Not laid out
~~~~~~~~~~~~

The targets below were not run to the end on the present flow and the 62 ps
minimum input delay, so ``make pnr`` has not passed them.

.. list-table::
   :header-rows: 1

   * - Target
     - State
   * - ``wpath``
     - Ended by the kernel in detailed routing, when the machine ran out of memory with several runs at once (peak 12.0 GB). No earlier run finished
   * - ``det_adapt_weight``
     - Not started, for time
   * - ``ldpc_small``
     - Its run was spoiled by a second run started in the same folder and was discarded. No run has finished
   * - ``regs``
     - Not started, for time
   * - ``engine_update``
     - Ended by the kernel in detailed routing in the same way (peak 13.3 GB). Its first run failed pin placement and led to its lower utilization
   * - ``eq_fir4``
     - Not started, for time
   * - ``cond``
     - Not started, for time
   * - ``sched``
     - Stopped in detailed routing to free memory for the elaboration that
       the CI run had lost
   * - ``det_feed``
     - Not started, for time

The logic of the modules below is in no layout target, and ``make pnr``
fails for each of them.

.. list-table::
   :header-rows: 1

   * - Module
     - Reason
   * - ``mk_slot_store``
     - Too large for one run at any size of the range. At four slots and one
       engine (six buffers, eight records, one reader) it has 99,965 cells,
       250,416 um2 and 78 macros (``fakeram7_2048x39`` 36,
       ``fakeram7_256x256`` 42), and with two engines 124,119 cells. Four
       slots is the smallest size of the range
   * - ``mk_itr_est``, ``mk_itr_interp``
     - The timing recovery's estimator (49,637 cells) and interpolator
       (46,629 cells) would fit one run each, but were not run, for time
   * - ``mk_eq_lms``
     - 109,778 cells on its own, and it has no size parameter
   * - ``mk_det_bm_lane``, ``mk_det_bmu``
     - One branch metric lane has 102,578 cells, and the detector has eight
   * - ``mk_det_adapt_grad``
     - 202,760 cells on its own
   * - ``mk_engine_pass``
     - It holds a whole detector and the engine's FIR, and it did not
       synthesize on its own within an 8 GB limit
   * - ``mk_itr``, ``mk_eq``, ``mk_det``, ``mk_det_sub``, ``mk_det_adapt``,
       ``mk_engine``, ``mk_read_line``, ``mk_read_back``, ``mk_read_path``,
       ``mk_channel``
     - The logic of these modules outside their children. Each is laid out
       only with its children, and every one of them, with its children, is
       far past one run on these machines. The whole detector has 1,695,427
       cells (``make synth-det``) and the engine 2,153,386
       (``make synth-engine``)
