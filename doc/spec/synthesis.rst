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
     - LDPC decoder, branch metric lane and slot store on their own (two at
       a time), then the detector around its lanes, then the engine around
       its decoder and detector, which also writes the engine's boundary
       model, then the rest of the channel around the detector, the slot
       store and that model
   * - ``make synth-<unit>``
     - One unit: ``engine``, ``ldpc``, ``det``, ``det_lane``, ``sched``,
       ``slot``, ``commit``, ``cond``, ``itr``, ``eq``, ``frame``, ``wpath``,
       ``regs``, ``servo``, ``recovery``, ``servo_tb`` (the servo
       demodulator at the parameters of its unit testbench, for the
       gate-level check), and the layout sizes and modules of the section
       "Layout"
   * - ``make synth-units``
     - Every unit, two at a time
   * - ``make synth-range``
     - The corner with four engines and 16 slots: its slot store, its
       engine, which writes its own boundary model, and then its channel,
       taking the other parts from ``make synth`` in the same build folder

Each run writes to ``build/syn/<unit>``. Its ``summary.txt`` gives the cell
count, the area, the macros, the worst slack before and after fanout repair,
and the cells, area and worst path of each instance group, ``paths.txt``
gives the 20 worst paths in full and ``endpoints.txt`` the slack of every
endpoint. An instance group holds the first two levels of ``u_`` and ``g_``
instances (``u_read.u_back`` in the channel, ``u_pes`` in the servo
demodulator). The netlist is flat, and synthesis names only the flops and the
cells it keeps, so a gate that it left unnamed is counted in the group of the
nearest named cell that it feeds. A unit taken whole from its own run counts
that run's cells and area, with its own parts, in the group of its instance. You can set
``FLOW_HOME`` (``/opt/orfs/flow``), ``NUM_CORES`` and ``SYN_MEMORY``, the
address-space limit of one Yosys run (12 GB).

The channel is not synthesized flat. A flat run of the SR build stopped in
technology mapping at the 12 GB limit (10.2 GB resident), and a flat run of
the detector was killed by the kernel at 6.6 GB while other builds shared the
machine. ``make synth`` therefore takes ``mk_engine``, ``mk_det`` and
``mk_slot_store`` as black boxes and links their own netlists in for timing.
The engine run in turn takes its LDPC decoder (``synth-ldpc``) and its
detector (``synth-det``) whole, and the detector run takes one branch metric
lane (``synth-det_lane``), which has no parameters and serves all eight
lanes. The line detector and the detectors of both engines use one netlist,
and so do both engines, because their parameters are identical. Note that no
optimization crosses these boundaries.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Item
     - Setting
   * - Clock
     - ``i_clk``, 2,778 ps, ideal
   * - Inputs and outputs
     - 556 ps (20% of the period) maximum and 278 ps (10%) minimum delay.
       Every port meets a flop of the same clock tree in a neighbouring unit,
       so the earliest change arrives one insertion delay and one clock to
       output after the edge, which the minimum stands for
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
   * - LDPC write FIFO
     - 64 x 2,586
     - 2
     - 64 x 64
     - 41
   * - LDPC check messages
     - 24 x 4,352
     - 2
     - 32 x 46
     - 95
   * - LDPC signs
     - 768 x 256
     - 2
     - 128 x 64
     - 24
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
engine. Until the tiled path lost its hold registers it kept every mapped word
in flops, one per data bit of each copy in this table. The word widths times
the copies sum to 115,680 flops in the SR build, and each of these flops also
had a 2:1 multiplexer on the wrapper output.

Results
-------

The table gives each unit run at the SR sizes, with the unit's ports
constrained as above. The worst slack is taken after fanout repair, and the
raw column is the worst slack of the netlist as Yosys wrote it. Area
includes the macros.

The rows of ``make synth-det_lane`` and ``make synth-slot`` come from the
first runs of a ``make synth`` on this RTL, after the tiled path lost its
hold registers. That run was stopped in the detector's Yosys step, so the
detector, engine and channel figures were not repeated. The row of
``make synth-ldpc`` and the decoder's rows of the table of long paths come
from a run of its own after the decoder's APP read port moved to registers.
Every other row, in this table and in the table of long paths below, was
measured while the tiled path still kept its hold registers and has not been
repeated. The ``make synth-ldpc`` netlist of that earlier RTL held 9,259 hold
flops, the sum of the decoder's mapped word widths, all of them
``DFFHQx4_ASAP7_75t_R`` cells of 0.3645 um2, which is 3,375 um2 of flops.
For the SR build the 115,680 flops of the mapping table come to 42,165 um2 at
the same cell area. Both figures leave out the two multiplexers per bit that
went with each flop. The decoder's netlist now has 256,218 cells (26,511 of
them flops) and 73,928 um2. The APP read port registers and the list entry
registers added 104 flops to the 26,407 of the run before them. The branch
metric lane has no RAM wrapper and gives the same figures as before. The slot
store has 25,933 cells and 4,771 um2 more than in its earlier run, and the
difference has not been broken down.

.. list-table:: Units at 2,778 ps, slow corner, before placement
   :header-rows: 1

   * - Target
     - Cells
     - Area (um2)
     - Macros
     - Raw worst slack (ps)
     - Worst slack (ps)
     - Worst path
   * - ``make synth-ldpc``
     - 256,218
     - 73,928
     - 230
     - -1,264.1
     - 404.3
     - Block position in the write phase to the write enable of the 95
       check-message tiles
   * - ``make synth-engine`` (with the decoder and the detector)
     - 2,153,386
     - 386,138
     - 841
     - -1,015.6
     - 394.5
     - The decoder's own worst path (code store output to the APP memory's
       read row register)
   * - ``make synth-det_lane`` (one of eight)
     - 102,578
     - 12,763
     - 0
     - 942.0
     - 942.0
     - Condition weight to the weighted squared error
   * - ``make synth-det`` (with eight lanes)
     - 1,695,427
     - 268,853
     - 512
     - 411.7
     - 411.7
     - Input stage's level register into a branch metric lane
   * - ``make synth-slot``
     - 201,428
     - 420,153
     - 130
     - 970.5
     - 970.5
     - Owner map (``i_owner``) to ``o_dropped``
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
     - 107,320
     - 13,528
     - 4
     - 128.3
     - 128.3
     - Slicer threshold through the Mueller-Muller sum and the phase gain to
       the phase correction
   * - ``make synth-frame``
     - 14,952
     - 2,173
     - 0
     - 1,165.6
     - 1,165.6
     - Sync-mark position to the candidate's distance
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
     - 1,456.4
   * - LDPC APP read port, from the port request to the read address and
       enable of the APP tiles
     - ``make synth-ldpc``
     - 1,812.5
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
     - 128.3
   * - Timing loop, phase correction into the interpolator's position stage
     - ``make synth-itr``
     - 485.5
   * - Slot store, owner map to the drop flag
     - ``make synth-slot``
     - 970.5
   * - Slot store, owner records to the macro enables
     - ``make synth-slot``
     - 1,247.8
   * - Detector branch metric lane
     - ``make synth-det_lane``
     - 942.0
   * - Detector branch metrics in the detector, level register into a lane
     - ``make synth-det``
     - 411.7
   * - Detector add-compare-select, forward and backward units
     - ``make synth-det``
     - 1,429.6 and 1,453.8
   * - Detector LLR trees
     - ``make synth-det``
     - 1,584.3
   * - Detector store port registers to the store macro pins
     - ``make synth-det``
     - 2,156.2

Failing paths
-------------

Every unit in the table meets 2,778 ps after fanout repair in its own run.
The LDPC decoder failed by 232.0 ps at the read address pins of its 64 APP
tiles once the tiled path lost its hold registers, because the code store's
output reached those pins through the issue logic and one gate (320 fF,
4.4 ns slew) that ``repair_design`` did not buffer before placement. The
decoder now keeps the list entry at its pointer in a register and splits the
APP memory into eight memories of 32 lanes, each with its own read address
and enable registers, and it meets timing with 404.3 ps. The worst read
address pin of the APP tiles has 1,859.9 ps of slack and starts at the
``i_app_re`` port. Synthesis merged the list entry register's column with
the same bits of one of the eight group registers, because both take the
same value, so that group register also feeds the hazard check (1,919.1 ps
in ``u_hazard``). The detector's store ports had the same kind of fault, and
giving every store its own port registers fixed it, as described below.
Before repair the decoder also fails on other nets that drive many macro pins,
and buffering alone closes them. The decoder's worst path after repair is
such a net, the check-message write enable, which one AND3x2 gate drives at
all 95 tiles (475 fF, 3.4 ns slew). Note that the figures carry no wire
delay, so that net, the detector's 411.7 ps and the equalizer's 536.0 ps in
the channel are the margins most at risk after placement.

The detector meets timing with 411.7 ps of slack before and after repair, on
the path from the input stage's level register into a branch metric lane.
Two earlier cuts failed on the store port registers, which the schedule keeps
as one copy per store. In the first, Yosys merged the eight write address copies, which decode to the same
value, despite a keep attribute on the signals, so one flop drove 471 macro
pins (2.3 pF) and the detector failed by 1,105.2 ps at 1,857 endpoints. In
the second, each write address copy loaded only with its own store's write,
which kept those copies apart, but every store is read in the same phases.
Five read enable copies were merged into one flop with 295 loads (1.45 pF),
and one wrapper read register failed by 137.5 ps behind a 5.2 ns slew.
``repair_design`` only resized that driver and inserted no buffers before
placement. The store port registers now sit in one always block per store
with a keep attribute, which Yosys passes to the flops, so that every store
has its own ten port flops (and the write address copies still load only
with their own store's write). Each enable and address net then drives one
store's 58 tiles, with at least 2,090.6 ps of slack.

The sub-detectors' own copies of the slot counter are still merged into the
schedule's counter and pass with at least 1,347.2 ps of slack, so they are
left as they are.

The engine run links in the netlists of its decoder and its detector, and it
now meets 2,778 ps with 394.5 ps of slack, which is the decoder's own worst
path. Two earlier cuts failed at one endpoint, the read register of the
extrinsic store wrapper. The first failed by 226.4 ps from the ``i_code_mb``
input port, and registering the word, column and beat counts derived from the
code left a failure of 68.7 ps from the pass counter. That path decoded the
column's last beat from the counter and drove the read enable of all 51 tiles
(255 fF) from one AND5 gate, which ``repair_design`` could not buffer before
placement. The read enable, the read address and the pass's end flag are now
decoded a cycle early and come from flops, and the enable's tiles have
2,214.8 ps of slack. The engine's own logic has at least 963.1 ps (the FIR's
products from the sample port), the extrinsic store at least 1,203.4 ps, and
the detector inside the engine keeps its 411.7 ps.

Channel
-------

The channel's own netlist (the Yosys step of ``make synth-channel``, with the
engines, the detector and the slot store as black boxes) has 797,134 cells,
110,280 um2 and 38 macros. With its parts counted as often as they are
instantiated (two engines, each with its decoder, three detectors and the slot
store), the SR build has 7,088,940 cells, 1,583,612 um2 including macros and
2,362 macros (60 of 2048 x 39, 70 of 256 x 256, 312 of 128 x 64, 82 of
64 x 64 and 1,838 of 32 x 46).

The timing step of ``make synth-channel``, which links every part's netlist,
was killed by the kernel when the 24 GB machine ran out of memory, at 20.8 GB
resident while it read and linked the design, so the channel has not been
timed whole. Before the boundary model below, it was timed instead, on the
channel RTL before the late-close and checksum changes,
with each engine replaced by an empty module with the engine's ports and the
detector and slot store netlists linked in. Paths into and out of the engine
ports are therefore not timed at the channel level, and the engine's own run
above times its side of them against the 20% port budget. With that
substitution the channel meets 2,778 ps at every one of 360,585 endpoints,
before and after fanout repair. Inside the channel, where the unit ports are
driven by registers of the neighbouring units and not by the 20% input delay,
the smallest margins are these.

.. list-table:: Channel with the engines as empty modules, worst slack per unit
   :header-rows: 1

   * - Instance
     - Worst slack (ps)
     - Worst path
   * - ``u_read.u_line.u_det``
     - 411.7
     - Input stage's level register into a branch metric lane
   * - ``u_read.u_line.u_eq``
     - 536.0
     - Target tap g2 to the error energy sum
   * - ``u_read.u_line.u_itr``
     - 542.6
     - Interpolator window to the NCO's fractional interval (timing loop
       before its phase correction moved onto the laid positions, see
       ``make synth-itr`` for the present unit)
   * - ``u_read.u_line.u_frame``
     - 550.6
     - Second sync-mark position
   * - ``u_read.u_line.g_reader[0]`` (conditioning)
     - 577.9
     - AGC output sample to the AGC gain
   * - ``u_read.u_servo``
     - 629.4
     - Held zone rows to the window end
   * - ``u_read.u_back.u_sched``
     - 676.9
     - Engine state to the credit pool
   * - ``u_wpath.u_media_rate``
     - 707.1
     - Rate multiple to the media position
   * - ``u_read.u_line.u_det_adapt``
     - 726.5
     - Adaptation control to the condition power sums
   * - ``u_read.u_back.u_commit``
     - 877.1
     - Corrected-bit count
   * - ``u_regs.u_loader``
     - 926.4
     - Loader checksum
   * - ``u_read.u_back.u_recovery``
     - 1,160.2
     - APB address to the recovery taps
   * - ``u_read.u_area``
     - 1,889.1
     - Equalizer capture store output
   * - ``u_read.u_back.u_slots``
     - 1,654.7
     - Parameter write valid to a buffer's parameter area

That substitution was run by hand, and the stub, which holds only the port
declarations of the engine's netlist, is not in the repository.

``make synth-channel`` now links the detector, branch metric lane and slot
store netlists and takes each engine as one cell of a boundary model. The
engine's own run writes the model (``build/syn/engine/model_engine.lib``,
OpenSTA's ``write_timing_model`` after fanout repair), which gives every
input port's setup and hold against the clock and every output port's delay
from the clock. Paths inside the engine are timed in the engine's run, and
the channel run times the paths between the engine ports and the rest of the
channel. OpenROAD links a cell only with a LEF view, so ``syn/model_lef.py``
writes an abstract view of the model's pins, which timing before placement
does not read.

Timed this way on this RTL, the channel meets 2,778 ps with 411.7 ps of
slack, 0 of 364,709 endpoints failing, before and after fanout repair. The
worst path is the line detector's own (input stage's level register into a
branch metric lane). Of the 3,938 endpoints at or behind the engine ports,
the closest is the scheduler's abort into an engine with 1,014.5 ps, then the
slot store's sample word into an engine with 1,419.5 ps, and the first path
from an engine output (the sample read valid to the slot store's macro
enables) has 1,838.4 ps. The SR build then counts 7,094,517 cells,
1,584,335 um2 and 2,362 macros with its parts counted per instance. These
figures come from ``make synth-channel``'s steps run one at a time on the
engine, detector, branch metric lane and slot store netlists of the same RTL
(the engine's run was repeated to write its model).

Four engines and 16 slots
-------------------------

``make synth-range`` synthesizes the largest corner of the size range (one
reader, four engines, 16 slots, two recovery slots, Z = 256) in the same way
as the SR build. With 32 records the record number is five bits wide, so the
slot store (18 buffers, ``make synth-slot_e4s16``) and the engine
(``REC_W`` = 5, ``make synth-engine_s16``) are synthesized again at the
corner's sizes. The engine's run writes the boundary model that the channel's
run (``make synth-channel_e4s16``) takes for each of its four engines. The
decoder, the detector and the branch metric lane are the same in every
build, so their netlists come from ``make synth``, which must have run in the
same build folder. The corner's totals count the engine's own netlist and the
decoder four times, the detector five times (the line detector and one per
engine) and the branch metric lane 40 times.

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
cell count and the nets without a wire. A report that is missing or a line
that it cannot parse fails the script. The cell count leaves out taps and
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
     - 14,952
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
     - 14,908
     - 41.9%
     - +757.3 / 0
     - +1,837.1 / 0
     - +98.5 / 0
     - +49.3 / 0
     - 0 / 0
     - 4.68 / 7.71
     - Pass, at the second attempt. All 15,366 nets routed. The run took
       1 h 53 min with 4 cores on a machine shared with other builds
   * - ``make pnr UNIT=servo``
     - 29,213
     - 40.4%
     - +627.1 / 0
     - +1,754.7 / 0
     - +59.4 / 0
     - +27.1 / 0
     - 0 / 0
     - 3.51 / 5.63
     - Pass, at the first run that finished (an earlier run was stopped in
       detailed routing). All 29,207 nets routed. The run took 2 h 35 min
       with 3 cores on a machine shared with other builds, 93 min of it in
       detailed routing (peak 8.9 GB) and 36 min in global routing

The commit unit's first attempt stopped in clock tree synthesis. With a
minimum input delay of 0 ps, 2,210 endpoints fed from the input ports (the
response buffer ``u_rsp``) missed hold at the fast corner by up to 167 ps,
which is the unit's own clock insertion delay, and hold repair reached the
flow's limit of buffers. A port of a unit is driven by a flop of the same
clock tree, so the minimum input delay is now 10% of the period (see
"Constraints"), and the second attempt needed no hold buffer at all.

The framing unit (``make pnr UNIT=frame``, on two threads) and the recovery
unit (``make pnr UNIT=recovery``, on three threads) were in detailed routing
when this table was written, so no figure is given for them yet.

Not laid out
~~~~~~~~~~~~

Every unit below except the slot store, timing recovery and the channel has
a layout target that fits one run. The layout runs were limited
by time on a machine shared with other builds, where the framing unit's
run (14,952 cells on two threads) was still in detailed routing after two
and a half hours, so these targets were not started or not finished.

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
       (the flow's global routing metrics, ``5_1_grt.json``)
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
