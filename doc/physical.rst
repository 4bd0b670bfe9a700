Physical design
===============

The receiver is built on ASAP7 with the stock OpenROAD flow. One flow
configuration (``syn/config.mk``) and one constraint file
(``syn/constraint.sdc``) serve every block. The variable ``DESIGN`` names the
top module of the run, and the block size is set through the top parameters:
``SYMS`` for ``kb_ctl`` and ``kb_rx``, ``NPTS`` for ``kb_fft`` and
``VECTORING`` for ``kb_cordic``. ``kb_cmul`` runs at 16 by 16 bits with a
shift of 15. Results, logs and reports go to ``build/syn`` and are never
committed.

The full receiver is far past 40,000 cells at either build, so layouts are
run block by block at the small build. The full-size design (``SYMS_PER_CLK``
= 128) is synthesized and timed unit by unit, one flow run per unit of
``kb_rx``.

Memories
--------

Every RAM is instantiated through ``kb_ram_1r1w``, which has one write port
and one read port on ``clk`` and returns the read word one clock after
``re``. An array of up to 4,096 bits is built from flops by the behavioural
model ``kb_ram_1r1w_model``. A larger array is tiled from the platform's
register file macros, chosen by depth: ``fakeregfile_32x46`` up to 32 words,
``fakeregfile_64x64`` at 64 words and ``fakeregfile_128x64`` at 128 words.
Deeper arrays are split into rows of 128 words, and the row address is
registered with the read to select the output word. Unused macro columns are
written with zeros. The write mask is tied high, because every write covers
the whole word.

The register file is used rather than the one-port ``fakeram``, because all
three buffers write and read in the same clock. A one-port macro would need
two banks in ping-pong and twice the area.

.. list-table::
   :header-rows: 1

   * - Instance
     - Depth
     - Width, small build
     - Width, large build
     - Ports
     - Macros, small build
     - Macros, large build
   * - ``kb_ea`` ``u_xdly.u_ram`` (spectrum delay)
     - 128
     - 4,096
     - 16,384
     - 1R1W
     - 64 x ``fakeregfile_128x64``
     - 256 x ``fakeregfile_128x64``
   * - ``kb_ea`` ``u_dd.g_group[*].u_ram`` (equalizer output and block
       number delay)
     - 128
     - 1,543, in 3 groups
     - 6,151, in 12 groups
     - 1R1W
     - 25 x ``fakeregfile_128x64``
     - 97 x ``fakeregfile_128x64``
   * - ``kb_cpr`` ``u_slip_buf.u_ram`` (slip buffer)
     - 128 (small), 32 (large)
     - 1,742
     - 6,924
     - 1R1W
     - 28 x ``fakeregfile_128x64``
     - 151 x ``fakeregfile_32x46``

The DD store of ``kb_ea_dd`` is split into groups of 512 bits, eight macro
columns each, and the last group also takes the remainder of the word. Every
group has its own write and read address counters. Both count every clock
from reset, the read counter starting ``RETURN`` - 1 words behind the write
counter, so every copy holds the same address on every clock and the store
behaves as one array.

The simulation models of the three macros are in ``rtl/common`` under the
macro names and are listed in ``rtl/macros.f``. Every simulation and the
lint and elaboration checks read that list. The layout flow does not, and
takes the macros from their LEF and Liberty views (``ADDITIONAL_LEFS`` and
``ADDITIONAL_LIBS`` in ``syn/config.mk``). A model writes on ``wclk`` when
``wen_in`` is high and reads on ``rclk`` when ``ren_in`` is high. A read of
the word being written returns the old word, as the behavioural model does.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - ``clk``
     - 2,604 ps (384 MHz)
   * - ``pclk``
     - 3,000 ps (333 MHz), asynchronous to ``clk``
   * - Input and output delay on core ports
     - 781.2 ps maximum, 130.2 ps minimum, relative to ``clk``
   * - Input and output delay on APB ports and ``irq``
     - 900 ps maximum, 150 ps minimum, relative to ``pclk``
   * - Slow corner
     - WC, ASAP7 SS libraries
   * - Fast corner
     - BC, ASAP7 FF libraries

The ``pclk`` period is set by the combinational paths of ``kb_ctl`` from
its APB inputs to its outputs. The longest runs from ``paddr`` through the
address decode and the field range checks to ``pslverr``, and the read
multiplexer into ``prdata`` has 199 ps more slack. Each port delay takes
30 % of the period, and the path took 995 ps after synthesis and 1,153 ps at
global route. At 2,000 ps (500 MHz) the synthesized block misses setup by
194.9 ps at the slow corner, and at 2,500 ps it meets by only 5.1 ps before
any wire is placed (``make synth SYNTH_UNITS=kb_ctl:SYMS_PER_CLK=32`` with
``SDC_FILE`` pointing at a copy of the SDC with that period). The SDC
therefore times ``pclk`` at 3,000 ps, the rate that the interface chapter
states.

Setup and hold are both checked at both corners. The reset ports are not
excluded. ``rst_n`` and ``presetn`` carry the same port delays as the data
ports of their domain, so recovery and removal are checked at every flop
that they reach. Before placement the reset nets are not yet buffered, so
``syn/slack.tcl`` turns the recovery and removal checks off before placement
and judges the netlist on its data pins only. For the same reason it leaves
out, before placement, the paths launched at ``rst_n``, ``presetn`` or a
reset synchronizer output (``rst_n_out`` of ``kb_rst_sync``). Such a path
reaches its whole domain through one net of a thousand loads or more, which
the flow buffers only during placement. The worst setup slack with these
paths included is printed beside the data figure as the raw slack.

Clock crossings
~~~~~~~~~~~~~~~

``clk`` and ``pclk`` are asynchronous and meet only inside the crossing
wrappers of ``kb_ctl`` (common blocks chapter). Every path that starts on
one clock and ends at a register of a wrapper on the other clock is a
crossing path. Its delay is bounded to one period of the capturing clock,
measured from the launching register's clock pin without clock latency
(``set_max_delay -ignore_clock_latency``), and its hold check is removed
(``set_false_path -hold``). These are the only timing exceptions.

The bound is what the bundle crossing relies on. The destination loads its
data register on the second destination edge after the request toggle has
been captured, so data that arrives within one destination period of its
launch is settled at least one period before it is loaded. Each synchronizer input, the crossing
resets included, gets a full period of its clock to settle in the same way.
OpenSTA lets ``set_clock_groups`` override every other exception, so no
clock group is set.

.. list-table::
   :header-rows: 1

   * - Wrapper in ``kb_ctl``
     - Bounded into ``clk`` (2,604 ps)
     - Bounded into ``pclk`` (3,000 ps)
   * - ``u_cfg_cdc`` (``kb_bundle_cdc``, 768 bits)
     - Committed set into the shadow data register, request, crossing reset
     - Acknowledgment, crossing reset
   * - ``u_snap_cdc`` (``kb_bundle_cdc``, 480 bits)
     - Acknowledgment, crossing reset
     - Monitor snapshot into the register side, request, crossing reset
   * - ``u_event_cdc`` (``kb_pulse_cdc``)
     - Acknowledgment, crossing reset
     - Cause events, request, crossing reset
   * - ``u_ctrl_cdc`` (``kb_pulse_cdc``)
     - RESTART and MON_CLEAR, request, crossing reset
     - Acknowledgment, crossing reset
   * - ``u_enable_sync`` (``kb_bit_sync``)
     - CTRL.ENABLE
     -
   * - ``u_loaded_sync`` (``kb_bit_sync``)
     -
     - Loaded flag of the shadow set
   * - ``u_core_rst_pclk`` (``kb_rst_sync``)
     -
     - ``rst_n`` into the register side

The exceptions are written per wrapper from its instance name, and match
the flat netlist as well as one with the hierarchy kept. In a block that
has ``pclk`` (``kb_ctl`` and ``kb_rx``), a wrapper that has no register on
its capturing clock stops the run with an error in the SDC, so a renamed or
missing crossing cannot leave its paths without a bound.

In the ``kb_rx`` entry, ``kb_ctl`` is a box, and every wrapper lies inside
its timing model. The bounds are then checked by the ``kb_ctl`` entry. A
box with a pin on each clock lets the SDC pass over the wrappers that it
holds, and ``syn/slack.tcl`` names the box in place of the crossing
figures. A path between the two clocks outside such a box still fails the
run.

The four handshake crossings share one crossing reset (``presetn`` and the
core reset), so Yosys merges their crossing reset synchronizers into one
pair per clock, and those endpoints are counted under ``u_ctrl_cdc``.

``syn/slack.tcl`` prints, at each corner, the worst bound slack and the
number of bounded endpoints of every wrapper and capturing clock. It fails
when a bound is missed, when any path between the two clocks lacks a bound
or ends outside a wrapper, and when any such path still has a hold check.
A block without ``pclk`` prints that it has no crossings. The synthesis and
layout reports fail when this section is missing from the timing log.

Running the flow
----------------

``FLOW_HOME`` must point at the flow directory of the OpenROAD flow
scripts.

.. list-table::
   :header-rows: 1

   * - Target
     - Action
   * - ``make synth``
     - Synthesizes every entry of ``syn/synth_large.txt`` at the large build,
       children before their parents, times each at both corners with data
       pins only, and prints one line per entry
   * - ``make pnr``
     - Takes every block of ``syn/layout_small.txt`` through detailed route,
       times it at both corners on the extracted layout, runs the routed
       netlist from X through reset and through its unit test in Icarus, and
       prints the layout report

Each flow run uses ``SYN_CORES`` threads (2 by default).

Entry tables
~~~~~~~~~~~~

The whole receiver is far past 40,000 cells at either build, so neither
target runs it in one piece. Each line of ``syn/synth_large.txt`` names an
entry and the modules that it holds as boxes, for example::

   kb_rx kb_ic kb_tr kb_cd kb_eq kb_ea kb_fs kb_fr kb_cpr kb_dm kb_ctl
   kb_fs_corr:SYMS_PER_CLK=128,CORR_LEN=32,TAG_WORD_W=12,LANE_W=7,METRIC_W=27 kb_fs_corr_chunk kb_fs_corr_lane

An entry is a module name, which may be followed by a colon and parameter
settings separated by commas. A module without settings gets
``SYMS_PER_CLK`` = ``SYNTH_SYMS`` (128), or the sizes that
``syn/config.mk`` gives it. Every boxed module must have an entry of its
own, so the large build is synthesized bottom up, one level of hierarchy at
a time, up to ``kb_rx``, which holds every unit as a box.

Each line of ``syn/layout_small.txt`` has five columns, with ``-`` for an
empty one.

.. list-table::
   :header-rows: 1

   * - Column
     - Contents
   * - Unit
     - The unit of ``kb_rx`` that the block belongs to (``kb_ic`` to
       ``kb_ctl``)
   * - Block
     - An entry as above, at the small build (``SYMS_PER_CLK`` = 32) or at
       a reduced size
   * - Boxes
     - Modules held as boxes, separated by commas
   * - Unit test
     - The test in ``dv/unit`` that runs on the routed netlist
   * - Flow settings
     - Flow variables of the block, separated by commas, for example
       ``CORE_UTILIZATION=30``. ``PNR_MEMORY_KB`` sets the memory limit
       of its layout run.

Every unit is laid out this way at the small build, unit by unit, and a
unit past what one layout run can route is split into blocks of its
submodules or taken at a reduced size.

Boxes and timing models
~~~~~~~~~~~~~~~~~~~~~~~

A boxed module is left unelaborated by the frontend, and every instance of
it is kept as a cell of the Liberty timing model that its own entry wrote.
The entry of a module that another entry boxes writes, after its timing
run, one model per corner with ``write_timing_model`` and an abstract with
``write_abstract_lef``, under a cell name made of the module name and its
sizes (``kb_cmul_A_W16_B_W16_P_W16_SHIFT15``). ``make synth`` writes the
models at the synthesized stage, and ``make pnr`` at the extracted layout.
The parent reads the model of each corner, so a path from the parent's
logic through the child's input logic to the child's first register is
timed by STA in the parent run, as is every path out of the child and every
path through it.

``syn/black_box.tcl`` picks for each instance the model whose parameter
settings it carries. It fails the run when no model or more than one
matches, when a port differs in width from the model, when a model input
is left open, and when the entry contains none of the modules that it
boxes. With the table, the report also fails an entry that does not
contain every module it lists. The check tells two parameter sets of one module apart
only by the settings that their entries name and by the ports, so two
entries of one module must differ in a named setting, and a setting that
an entry leaves at its default is not compared. The models are kept in
``build/syn/models``. A run of either table clears the models of its
target before it starts.

The mechanism was checked on the 16-point twiddle stage with ``kb_cmul``
boxed. Its worst path runs from the ``in_data`` port through the model to
the first product register of ``g_point[10].g_multiply.u_cmul``, with
593.8 ps of slack at the slow corner, the figure that the ``kb_cmul`` run
gives for its own input. A copy of ``kb_cmul`` with three more products
ahead of its first register, made for this check and synthesized with the
area script, gives -893.9 ps in its own run and the same -893.9 ps in the
parent, which then fails. These runs were made by hand with the flow's
``synth`` and ``run`` targets and the settings that ``make synth`` passes.
In a layout a box is a macro with the abstract of its routed block. The
power grid is ``syn/pdn.tcl``, the platform's grid of M1 and M2 rails and
M5 and M6 stripes with two changes. A block that another block holds as a
box stops at M5 and brings its power out on its M5 stripes, and the
parent's M6 stripes drop onto them over the box. The register file macros
keep their M4 pins and the platform's M4 to M5 connection. A block with a
box inside therefore cannot itself be a box, and ``syn/pdn.tcl`` stops such
a run. A block of a 16 by 8 bit ``kb_ram_1r1w`` holding its
``kb_ram_1r1w_model`` as a box was routed this way with no violation and
leaves reset from X with its output known.

Running and limits
~~~~~~~~~~~~~~~~~~

Both targets write a makefile into ``build/syn/runs`` with one rule per
entry, in which an entry depends on every entry of the modules that it
boxes, and run it with ``SYN_JOBS`` or ``PNR_JOBS`` entries at a time (2
for both). Every synthesis and every timing run is held under a virtual
memory limit of ``SYN_MEMORY_KB`` (8,000,000 kB) and is stopped after
``SYN_TIMEOUT`` (30 minutes), because the machine is shared with other
builds. A layout run is held under ``PNR_MEMORY_KB`` (8,000,000 kB) or the
figure in its flow settings (13,000,000 kB for ``kb_ctl``). An entry that
fails is recorded and the others go on. A table entry whose box has no
model stops before synthesis with that reason, and an ad hoc entry fails
in ``syn/black_box.tcl``.

Ad hoc entries run the same way. ``SYNTH_UNITS`` and ``PNR_BLOCKS`` take
entries in place of the tables, and ``BLACK_BOX_MODULES`` the modules that
every one of them boxes, except its own module. The boxes take the models
of this run and those left in ``build/syn/models`` by earlier runs, for
example::

   make synth SYNTH_UNITS="kb_cmul:A_W=16,B_W=16,P_W=16,SHIFT=15 kb_fft_twiddle:NPTS=16" BLACK_BOX_MODULES=kb_cmul
   make pnr PNR_BLOCKS=kb_ram_1r1w:AW=7,DW=64 CORE_UTILIZATION=15

``PNR_TESTS`` names the unit test of an ad hoc block (``kb_ctl:regmap``),
and an ad hoc block that is also a line of the layout table takes the flow
settings of that line, its memory limit included.
The results of an entry go under the name of the module and its sizes,
with the suffix ``_own`` when it holds boxes.

``syn/synth_report.py`` then reads each run's statistics and slack report.
The peak memory is the largest resident set of any process of the
synthesis, as measured by ``time``. A run that stopped is listed as not
finished, with the reason and the peak memory, and a run whose report lacks
the cell count, the area, one of the four slacks, the crossing section or
the list of its boxes is listed as incomplete. A timing run that reached
the time limit is listed as incomplete for that reason. An entry with boxes
counts each box as one cell with the area of its model, and its line ends
with the model and instance count of every box. The worst crossing bound slack
at each corner has a column of its own. The target fails when an entry did
not finish, when any slack is negative, when a crossing path has no bound,
and when the table has no entry of ``kb_rx``. The table is also written to
``build/syn/runs/summary.txt``.

The frontend's loop unrolling limit is raised to 100,000 in
``syn/config.mk``, because the large build unrolls loops over 4,096 lane and
angle cells (``kb_cpr_window``), past the default of 4,000.

One block can be run by hand, for example::

   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk DESIGN=kb_fft NPTS=64 NUM_CORES=4 floorplan

``syn/slack.tcl`` runs through the flow's ``run`` target and takes the stage
to report in ``STAGE`` (``6_final`` by default). It prints the worst setup
and hold slack at each corner, the start and end of the worst path and the
worst endpoints. With ``SLACK_PREFIXES`` set to a list
of instance name prefixes it prints the worst endpoint under each prefix. On
a finished layout it states whether the parasitics were extracted and counts
the nets with two or more pins that have no routed wire. It fails when any
slack is negative, when a net is left unrouted, or when the router left a
DRC violation.

After the layouts, ``make pnr`` runs the layout report
(``syn/synth_report.py --layout``). For each block it reads the router log
and its DRC report, the antenna check and the design area from the flow,
the slacks, net count and crossing bounds from ``syn/slack.tcl``, the wall
time and peak resident memory of the detailed route and of all flow steps
together from the flow's step logs, and the results of the two Icarus runs
below, and writes ``build/syn/runs/layout.txt``. A missing section, a line
it cannot parse, or a DRC count that differs between the router log and its
report fails the target, as do an unrouted net, a DRC or antenna violation,
a negative slack, a crossing path without a bound and a failed Icarus run.

With the table, the report also checks coverage. It fails when a line of
the table does not have five columns, when a unit instance of ``kb_rx``
(``u_ic`` to ``u_ctl``) has no block of its unit, and when a module of
``rtl/kb_rx.f`` is synthesized in no block, a box not counting. The
register file models and ``kb_ram_1r1w_model`` are left out, because the
flow replaces them, and so is ``kb_rx``, which holds no register and no
logic, only the connections between its units. Its unit-to-unit paths are
timed at the large build by the ``kb_rx`` entry of ``make synth``.

``syn/reset_x.py`` builds a testbench around the routed netlist
(``6_final.v``) and runs it in Icarus with the ASAP7 cell models
(``*RVT*.v`` and ``empty.v`` from ``$FLOW_HOME/platforms/asap7/verilog/stdcell``)
and the macro models. Every flop starts at X. The data inputs are held at
zero, ``rst_n`` and ``presetn`` are asserted for 8 periods of the slower
clock and released, and after 16 more periods every output port must be 0
or 1. Any output with an X or Z bit fails the check. The read data of
``kb_ram_1r1w`` is left out, because it returns the array contents, which
no reset clears.

A box runs in both Icarus runs as the routed netlist of its own block,
renamed to its model cell.

``syn/netlist_unit.py`` then runs the unit test of the block in Icarus,
with the routed netlist in place of the RTL.
The netlist has no parameters, so the script puts a module of the RTL name
in front of it, with the RTL ports and parameters. An instance whose
parameters equal those of the layout runs the netlist, and any other
instance runs the RTL under a new name. Checkers are left out, because they
are bound to signals inside the module. The test passes when its own
verdict and check script pass and at least one instance ran the netlist.

.. list-table::
   :header-rows: 1

   * - Block
     - Unit test
     - Instance on the netlist
   * - ``kb_ctl``
     - ``regmap``
     - the only instance, read and written through APB
   * - ``kb_cordic``
     - ``cordic``
     - the rotation instance
   * - ``kb_fft``
     - ``fft``
     - the 8-point engine
   * - ``kb_ram_1r1w``
     - ``ram``
     - the 128 x 64 array
   * - ``kb_dm_llr``
     - ``dm_llr``
     - four lanes of the 32-lane instance

The ``ctl`` test reads signals inside ``kb_ctl``, so the netlist runs the
``regmap`` test instead, which checks the reset value and write mask of
every shadowed register against the C header through the ports alone.
The ``cmul`` testbench does not compile in Icarus 13 and is not listed.

A block whose lanes are independent can be routed as a slice of one lane.
``PNR_SLICES`` names such a block with its lane parameter and a copy count
(``kb_dm_llr:LANES:4``). An instance of the unit test with more lanes then
takes that many copies of the routed slice on its lowest lanes and the RTL
on the remaining lanes. A port is cut per copy when its width doubles with
the lane parameter, and passed whole to every copy when its width does not
change. Any other port fails the script. The copies are limited because
Icarus 13 ran out of memory at 6 GB while compiling 32 copies of the
26,000-cell slice of ``kb_dm_llr``.

Small build layouts
-------------------

Slacks are in picoseconds, cell counts and areas are from synthesis, and
areas are in square micrometres. Setup is the worst over all path groups,
including recovery, and hold includes removal. The floorplan figures are
taken with ideal clocks and no wire load. The global route figures use
propagated clocks and parasitics estimated from placement, and the routed
figures use the parasitics extracted from the detailed route. The first
detailed routes of ``kb_ctl`` and ``kb_cordic`` were started on a heavily
loaded machine and stopped in their first iteration, with 906 to 1,955
violations still open. ``kb_cordic``, ``kb_cmul``, the 8-point ``kb_fft``
and ``kb_ram_1r1w`` with one register file macro were routed and meet every
check of ``make pnr``, and so was ``kb_ctl``, under a limit of 13 GB.
``kb_fr_fine``
and the one-lane slice of ``kb_dm_llr`` pass global route, but each has
25,000 to 31,000 nets, and their detailed routes need more memory than the
8 GB that one layout run may take on the shared machine (Router memory).

The blocks of ``kb_fs`` and ``kb_fr`` in ``syn/layout_small.txt`` lay out
every module of the two units once, and every box of a block is a block of
its own without boxes at the same parameters. ``kb_fs`` does not elaborate
below 32 symbols per clock, because the correlator window of two words
must hold 32 training products. Its block therefore holds the own logic of
``kb_fs``, ``kb_fs_inv`` and both ``kb_fs_corr`` at 32 symbols per clock,
with the correlator lanes and position blocks, the rotations, the frame
and the trackers as boxes. ``kb_fr`` runs at 16 symbols per clock, where its
data delay holds half the flops and ``kb_fr_fine`` has one pilot slot. Its
block holds the own logic of ``kb_fr``, ``kb_fr_est``, ``kb_fr_fine`` and
``kb_fr_derotate``, with the products, the phasors, the oscillator and the
CORDIC of ``kb_fr_est`` as boxes. The delay line and partner select of
``kb_fr_est`` keep 128 symbols of history at any lane count, so both own
logic blocks are expected to be past the 20,000 cells that one layout can
route, and so is ``kb_fs_corr_chunk`` at its eight positions. None of them
has been run.

.. list-table::
   :header-rows: 1

   * - Block
     - Size
     - Cells
     - Area
     - Stage
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Routed
     - DRC
   * - ``kb_cmul``
     - 16 x 16
     - 7,799
     - 945
     - floorplan
     - 593.8
     - 139.8
     - 1,238.9
     - 66.9
     - no
     - not run
   * - ``kb_cmul``
     - 16 x 16
     - 7,799
     - 945
     - routed, extracted
     - 452.4
     - 111.1
     - 1,208.9
     - 58.4
     - yes
     - 0
   * - ``kb_ram_1r1w``
     - AW = 7, DW = 64, one macro
     - 2
     - 275
     - routed, extracted
     - 1,500.7
     - 58.8
     - 1,548.4
     - 65.8
     - yes
     - 0
   * - ``kb_fft``
     - NPTS = 8, W = 16
     - 16,090
     - 2,121
     - routed, extracted
     - 841.3
     - 40.7
     - 1,391.3
     - 23.1
     - yes
     - 0
   * - ``kb_dm_llr``
     - LANES = 1
     - 25,997
     - 2,939
     - global route
     - 87.1
     - 47.0
     - not reported
     - not reported
     - not run
     - not run
   * - ``kb_dm_llr``
     - LANES = 4
     - 95,650
     - 10,834
     - synthesis
     - not run
     - not run
     - not run
     - not run
     - no
     - not run
   * - ``kb_cordic``
     - W = PW = 16, rotation
     - 15,551
     - 1,871
     - floorplan
     - 1,112.3
     - 67.2
     - 1,490.7
     - 30.8
     - no
     - not run
   * - ``kb_cordic``
     - W = PW = 16, rotation
     - 15,551
     - 1,871
     - global route
     - 873.3
     - 1.0
     - 1,550.0
     - 31.3
     - not finished
     - not finished
   * - ``kb_cordic``
     - W = PW = 16, rotation
     - 15,551
     - 1,871
     - routed, extracted
     - 862.9
     - 44.2
     - 1,529.4
     - 30.5
     - yes
     - 0
   * - ``kb_cordic``
     - W = PW = 16, vectoring
     - 14,981
     - 1,824
     - floorplan
     - 1,124.1
     - 67.2
     - 1,581.4
     - 30.8
     - no
     - not run
   * - ``kb_ctl``
     - S = 32
     - 26,758
     - 3,968
     - global route, former constraints
     - 378.7
     - not reported
     - not reported
     - 19.6
     - not finished
     - not finished
   * - ``kb_ctl``
     - S = 32
     - 26,758
     - 3,968
     - routed, extracted, former constraints
     - 414.6
     - 54.4
     - 1,190.3
     - 17.6
     - yes
     - 0
   * - ``kb_ctl``
     - S = 32
     - 28,272
     - 4,149
     - global route
     - 46.6
     - -0.5
     - 643.7
     - 1.5
     - stopped
     - not run
   * - ``kb_ctl``
     - S = 32
     - 37,934
     - 5,373
     - routed, extracted
     - 26.7
     - 39.7
     - 647.4
     - 14.2
     - yes
     - 0
   * - ``kb_fr_fine``
     - S = 32
     - 27,438
     - 3,311
     - global route
     - 696.2
     - 47.4
     - not reported
     - 32.2
     - not finished
     - not finished
   * - ``kb_fft``
     - NPTS = 16, W = 16
     - 49,368
     - 6,394
     - floorplan
     - 735.5
     - 67.2
     - 1,303.3
     - 30.8
     - no
     - not run

Every path of these units meets 2,604 ps at the slow corner with at least
378 ps to spare. At floorplan the worst path in ``kb_cmul`` runs from the
``a_re`` port through the partial products into the product register. In
``kb_cordic`` it is a pair of micro-rotations within one stage. In
``kb_fft`` the worst path runs from ``in_data`` through the first butterfly
stage into its saturation flag. After clock tree synthesis the hold margin
of ``kb_cordic`` is small at the slow corner (1.0 ps), and on its extracted
layout it is 44.2 ps.

``make pnr PNR_BLOCKS=kb_ctl SYN_CORES=2``, under an address-space limit of
13 GB, routed ``kb_ctl`` with the phase slope pipeline of the sign trial,
every crossing path bounded and ``pclk`` at 3,000 ps. Synthesis gave 37,934
cells and 5,373 um^2. All 42,664 nets were routed with 0 DRC and 0 antenna
violations, at 44 % utilization and 5,830 um^2. The detailed route took 59
minutes at a resident peak of 12.5 GB. A first attempt was killed by the
machine's out-of-memory handler at 10.4 GB, halfway through the first
routing iteration, and the run was resumed from global route. The extracted
layout meets setup with 26.7 ps and hold with 39.7 ps at the slow corner,
and 647.4 ps and 14.2 ps at the fast corner. The worst setup path runs from
``paddr[2]`` through the field range checks to ``pslverr``, between the two
port delays of 900 ps. The worst path in the ``clk`` domain had 313.6 ps to
spare at global route. Every crossing bound is met, with at least 1,605.9 ps
(slow) and 1,646.3 ps (fast), both on the crossing reset of ``u_ctrl_cdc``
into ``clk``. Its routed netlist leaves reset from X with all 57 outputs
known and passes the ``regmap`` unit test in Icarus, both
run by ``make pnr``. The figures that follow are from the netlist after
global route of an earlier run under the former constraints. The netlist
after global route was written from the flow's database with
``write_verilog`` and run by hand with ``syn/reset_x.py`` and
``syn/netlist_unit.py``. It leaves reset from X with all 57 outputs known
and passes the ``regmap`` unit test (23 registers, 348 header names). A
copy of that netlist with ``prdata[3]`` driven from ``prdata[2]`` fails the
same test with 12 errors.

The ``kb_fr_fine`` run (``make pnr PNR_BLOCKS=kb_fr_fine``) placed 30,067
instances and 30,568 nets at 42 % utilization (3,489 um^2) and passed
global route. Its detailed route stopped out of memory twice in its first
iteration. Under a limit of 5 GB it stopped after 17 minutes at a resident
peak of 4.7 GB. Under 8 GB it reached 90 % of the iteration in 9 minutes,
at 7.3 GB with 3,182 violations open, and stopped at a resident peak of
7.8 GB. The block therefore has no routed layout and no extracted timing.
Its global route figures are those of the flow's own report, which gives
the worst setup slack at the slow corner only. The worst setup path starts
at the ``neg_x`` port and ends in ``err_im``, the sign turn of the inverted
polarization into the pilot error sum, as at the large build. No unit test
drives ``kb_fr_fine`` alone. The netlist after global route, written as for
``kb_ctl``, leaves reset from X with all 3 outputs known. The ``fr_acq``
test drives ``kb_fr_fine`` inside ``kb_fr``, and was run by hand with that
netlist in place of ``kb_fr_fine`` through ``syn/netlist_unit.py``. In 40
minutes 58 of its 96 trials ran, none of them failing, and the run was then
stopped at its time limit, so the test gave no verdict. ``make pnr`` does
not run this test, because the whole of it would take over an hour in
Icarus.

The routed ``kb_cordic`` was made by ``make pnr PNR_BLOCKS=kb_cordic``
with ``SYN_CORES`` = 2, which passes, and gives this layout report. An
earlier run with ``SYN_CORES`` = 4 gave the same figures.

.. list-table::
   :header-rows: 1

   * - Item
     - Result
   * - Nets routed
     - 14,929 of 14,929
   * - Router DRC violations
     - 0, after four iterations (273, 122, 3, 0)
   * - Antenna violations
     - 0 nets, 0 pins
   * - Design area
     - 1,873 um^2
   * - Utilization
     - 40 %
   * - Setup and hold, slow corner
     - 862.9 ps and 44.2 ps
   * - Setup and hold, fast corner
     - 1,529.4 ps and 30.5 ps
   * - Routed netlist from X through reset in Icarus
     - 4 of 4 outputs known
   * - ``cordic`` unit test on the routed netlist in Icarus
     - pass, 19,984 rotations, largest error 1.189 LSB (0.332 LSB rms)
   * - Detailed route time and peak memory
     - 15 minutes, 4.8 GB (5.4 GB with four threads)

Its worst setup path runs from the last micro-rotation register
(``g_iter[17].g_reg.x_q``) into the gain product ``cordic_mul_x``, and its
worst hold endpoint at the slow corner is the input stage register
``cordic_s0_z``.

The routed ``kb_cmul`` was made by ``make pnr PNR_BLOCKS=kb_cmul`` with
``SYN_CORES`` = 2 and gives this layout report:

.. list-table::
   :header-rows: 1

   * - Item
     - Result
   * - Nets routed
     - 7,720 of 7,720
   * - Router DRC violations
     - 0, after four iterations (1,123, 57, 20, 0)
   * - Antenna violations
     - 0 nets, 0 pins
   * - Design area
     - 956 um^2
   * - Utilization
     - 41 %
   * - Setup and hold, slow corner
     - 452.4 ps and 111.1 ps
   * - Setup and hold, fast corner
     - 1,208.9 ps and 58.4 ps
   * - Routed netlist from X through reset in Icarus
     - 3 of 3 outputs known
   * - Wall time and peak memory
     - 18 minutes, 2.8 GB (detailed route)

Its worst setup path starts at the ``b_im`` port, with the port's input
delay, and ends in the partial product register ``cmul_s1_ri``. Its worst
hold endpoint at the fast corner is the output register of ``p_im``.
``kb_cmul`` has no reset, so the Icarus run checks only that the outputs
are known once the pipeline has filled with the zero inputs.
The ``cmul`` unit test was run by hand in Icarus on the routed netlist
(``6_final.v``) with the ASAP7 cell models. The run used a copy of the
testbench that keeps only the 16-bit parameter set of the layout, because
the netlist has no parameters. Icarus 13 does not take an ``inout``
function argument or an initialized declaration in an automatic function,
so the copy returns the saturation flag through a module variable and
assigns its locals after their declarations. It passed all 101,296 checks,
7,379 of them saturated, in 20 minutes. ``make pnr`` does not run this
test.

The routed ``kb_ram_1r1w`` was made by ``make pnr
PNR_BLOCKS=kb_ram_1r1w:AW=7,DW=64 CORE_UTILIZATION=15`` with ``SYN_CORES``
= 2. At 128 words of 64 bits it holds exactly one ``fakeregfile_128x64``
and a tie cell. The utilization is lowered from 40 % on the command line,
because the die that 40 % gives is 26.5 um on a side and the macro is
33.6 um tall. The run gives this layout report:

.. list-table::
   :header-rows: 1

   * - Item
     - Result
   * - Nets routed
     - 356 of 356
   * - Router DRC violations
     - 0, after six iterations (48, 15, 4, 1, 1, 0)
   * - Antenna violations
     - 0 nets, 0 pins
   * - Design area
     - 307 um^2
   * - Utilization
     - 17 %
   * - Setup and hold, slow corner
     - 1,500.7 ps and 58.8 ps
   * - Setup and hold, fast corner
     - 1,548.4 ps and 65.8 ps
   * - Routed netlist from X through reset in Icarus
     - no output checked, ``rdata`` holds the unwritten array
   * - ``ram`` unit test on the routed netlist in Icarus
     - pass, 20,000 reads of the 128 x 64 array without error
   * - Wall time and peak memory
     - 3.5 minutes, 1.4 GB (detailed route)

Its worst setup path runs from the read clock of the macro to the
``rdata`` port, with the port's output delay. The ``ram`` unit test drives
two arrays, 64 x 40 bits in flops and 128 x 64 bits on the macro, and the
routed netlist stands in for the second. A copy of the netlist with one
read data bit driven from its neighbour fails the same test with 10,113
errors.

The 8-point ``kb_fft`` stands for one butterfly stage with its twiddle. It
holds three butterfly stages and the twiddle stage after the second, with
the two non-trivial twiddles of W_8 on complex multipliers. It was made by
``make pnr PNR_BLOCKS=kb_fft NPTS=8`` with ``SYN_CORES`` = 2 and gives this
layout report:

.. list-table::
   :header-rows: 1

   * - Item
     - Result
   * - Nets routed
     - 16,053 of 16,053
   * - Router DRC violations
     - 0, after five iterations (3,758, 386, 168, 1, 0)
   * - Antenna violations
     - 0 nets, 0 pins
   * - Design area
     - 2,175 um^2
   * - Utilization
     - 41 %
   * - Setup and hold, slow corner
     - 841.3 ps and 40.7 ps
   * - Setup and hold, fast corner
     - 1,391.3 ps and 23.1 ps
   * - Routed netlist from X through reset in Icarus
     - 3 of 3 outputs known
   * - ``fft`` unit test on the routed netlist in Icarus
     - pass, 38 blocks bit-exact, 7 of them saturating
   * - Wall time and peak memory
     - 52 minutes, 5.2 GB (detailed route, 37 minutes)

Its worst setup path runs from the ``in_data`` port, with the port's input
delay, into the saturation flag of the first butterfly stage, as at
16 points. Its worst hold endpoint at the fast corner is ``fft_valid[1]``,
and the twiddle pass registers follow within 1 ps. The ``fft`` unit test
drives an 8-point forward engine beside its 64 and 128-point engines, and
the routed netlist stands in for that engine alone.

The ``cordic`` unit test drives a rotation and a vectoring instance, and
the routed netlist stands in for the rotation instance. Its figures equal
those of the RTL and of the synthesized netlist, which passed the same test
earlier.

``kb_dm_llr`` cannot be routed whole at the small build. At 4 lanes
(``make pnr PNR_BLOCKS=kb_dm_llr:LANES=4``) synthesis gives 95,650 cells,
among them 7,492 majority and 16,017 XNOR cells of the two multipliers of
each of the 16 dimensions (the level scale and the gain). That run was
stopped in its floorplan. Every lane of the block works on its own symbols
with the shared format, gain and level scale, so one lane
(``kb_dm_llr:LANES=1``) stands for the block as its replicated slice. It
synthesizes to 25,997 cells and 2,939 um^2, and the 32 lanes of the small
build therefore come to about 830,000 cells. The synthesized slice
(``1_2_yosys.v``) leaves reset from X with its output known and passes the
``dm_llr`` unit test with ``syn/netlist_unit.py`` as ``make pnr`` calls it,
on four of the 32 lanes beside the RTL on the rest, in 13 minutes at a
resident peak of 1.0 GB.

The slice was taken through global route by the flow's ``grt`` target with
the settings that ``make pnr PNR_BLOCKS=kb_dm_llr:LANES=1`` passes. It
placed 24,913 cells with 25,078 nets at 40 % utilization (2,913 um^2), and
global route met timing without overflow. The worst setup path starts at
the ``in_format`` port, with the port's input delay, and ends in the level
register ``llr_s2_t`` through the level scale multiplier, with 87.1 ps to
spare. The worst hold path runs from the same port into ``llr_s2_format``
at the slow corner. The netlist after global route, written as for
``kb_ctl``, leaves reset from X with its output known and passes the
``dm_llr`` unit test on four lanes, as the synthesized slice did, in 6
minutes. Its detailed route was not run (Router memory), and the 32-lane
block has neither a layout nor a synthesis figure.

Equalizer adaptation blocks
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The blocks of ``kb_ea`` are the rows of ``syn/layout_small.txt``. The
modules sized by the lane count are laid out at 8 symbols per clock, the
smallest build that ``kb_build.vh`` defines, with their products, bins,
squarers, taps and transforms as boxes. The boxed modules are laid out
alone. The blocks below were routed by these commands, each under a limit
of 3 GB, the last on the model-box flow and the others before it::

   make pnr PNR_BLOCKS=kb_ea_pow_sq:ERR_W=16,ERR_FRAC=11,POW_W=12,POW_FRAC=8 PNR_TESTS=kb_ea_pow_sq:ea_pow SYN_CORES=2
   make pnr PNR_BLOCKS=kb_ea_err:ERR_W=16,ERR_FRAC=11 SYN_CORES=2
   make pnr PNR_BLOCKS=kb_ea_center_tap SYN_CORES=2
   make pnr PNR_BLOCKS=kb_cmul:A_W=16,B_W=9,P_W=24,SHIFT=0 SYN_CORES=2

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Area
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Flow time (s)
     - Peak (GB)
     - Netlist checks
   * - ``kb_ea_pow_sq:ERR_W=16,ERR_FRAC=11,POW_W=12,POW_FRAC=8``
     - 1,238
     - 150
     - 628.0
     - 89.2
     - 1,293.2
     - 109.2
     - 399
     - 1.3
     - reset from X passes, the ``ea_pow`` unit test on the netlist stopped
       at the one-hour limit of ``syn/netlist_unit.py`` (fails)
   * - ``kb_ea_err:ERR_W=16,ERR_FRAC=11``
     - 4,690
     - 588
     - 624.0
     - 19.8
     - 1,279.6
     - 33.6
     - 936
     - 2.0
     - reset from X passes
   * - ``kb_ea_center_tap``
     - 4,062
     - 476
     - 376.2
     - 136.0
     - 1,161.5
     - 129.3
     - 952
     - 1.9
     - reset from X passes
   * - ``kb_cmul:A_W=16,B_W=9,P_W=24,SHIFT=0``
     - 4,214
     - 534
     - 774.2
     - 56.3
     - 1,338.8
     - 49.4
     - 677
     - 1.9
     - reset from X passes, no unit test on the netlist

Every net of the four blocks is routed, with no router DRC and no antenna
violation, and the slacks are taken on the extracted parasitics. In the
``ea_pow`` test the 64 squarers of the 32-symbol instance all run the
netlist in Icarus, and the test did not end within the hour.

The other blocks of the unit have no layout. The layout of
``kb_ea_coef_bin`` (18,398 cells at synthesis) was queued and had not
started when the round ended. The rest
were not queued, because the machine was fully booked. ``kb_ea_pmd`` (59,197
cells) is past what one layout run can route and has no split yet. A block
with boxes needs the models of its boxed blocks. Those of ``kb_ea_etx`` and
``kb_ea_cons`` at 8 symbols per clock are the 16-point and 32-point
transforms (``kb_fft:NPTS=16,W=16,INVERSE=0`` and
``kb_fft:NPTS=32,W=16,INVERSE=0``).

The blocks of ``kb_cpr`` and ``kb_dm`` in ``syn/layout_small.txt`` lay out
every module of the two units once, at the small build or at one lane. The
own-logic blocks of ``kb_cpr`` and ``kb_dm`` hold the leaf modules (score
pairs and cells, window slots, winners, coefficient pick, delay lines,
products, decision taps, unwraps, anchor CORDICs and slip buffer, and the
noise estimate, LLR lanes and merge slices) as boxes, so the search, score,
window, derotator, anchor, LLR and packer wrappers are laid out inside them.
Every boxed module has a block of its own, with no boxes, at the sizes that
its instances have. ``kb_cpr_score:LANES=1`` and ``kb_cpr_anchor`` hold one
box each, and are boxed by no other block. ``kb_dm_llr:LANES=1`` runs the
``dm_llr`` unit test on four slices of its routed lane, as before. No block
of the two units had started its layout when the round ended, because the
machine's queue ran the large-build synthesis first. The 32-lane
``kb_cpr_coef`` (its 128-lane entry has 648,058 cells) is not expected to
route within the memory of one layout run.

Input conditioner and timing recovery blocks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The blocks of ``kb_ic`` and ``kb_tr`` are the rows of ``syn/layout_small.txt``.
A block that holds the arithmetic of every sample or bin is laid out with
that arithmetic as boxes and at fewer symbols per clock, and each boxed
module has a row at the sizes of its instances there. ``kb_ic`` is laid out
at 8 symbols per clock with its deskew, DC and polarization modules as
boxes. ``kb_tr`` and ``kb_tr_slope`` need 16 symbols per clock, because the
running slope sum has no partial sum below that. At that size
``kb_tr_farrow`` holds 12,288 flip-flops of input words and taps, and every
lane of ``kb_tr_slope`` is a full-width ``kb_tr_slope_lane``, which
synthesizes to 59,588 cells. The rows of ``kb_tr`` and ``kb_tr_slope`` at 16
symbols therefore have no box rows to draw on, and ``kb_tr_farrow``, the
detector and the slope parts are laid out on their own at 4 and 8 symbols
per clock, 8 bins and 14-bit block sums.

The routed blocks below were run by
``make pnr PNR_BLOCKS=kb_tr_loop PNR_TESTS=kb_tr_loop:tr_loop`` and
``make pnr PNR_BLOCKS=kb_ic_dc PNR_TESTS=kb_ic_dc:ic_cond``, with
``SYN_CORES=2``. Both meet every check of the layout report and leave
reset from X with every output known.

.. list-table::
   :header-rows: 1

   * - Block
     - Nets
     - Area
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Detailed route
     - All steps
   * - ``kb_tr_loop``, S = 32
     - 7,599
     - 889 (41 %)
     - 213.2
     - 17.3
     - 1,098.8
     - 37.9
     - 21 min, 2.8 GB
     - 29 min
   * - ``kb_ic_dc``, S = 32
     - 12,554
     - 1,791 (45 %)
     - 615.8
     - 31.2
     - 1,289.7
     - 26.2
     - 28 min, 4.3 GB
     - 39 min

Neither block has a unit test that runs on its netlist, and the table gives
none. ``tr_loop`` does not compile in Icarus 13, and ``tr_noise`` reads
the loop's internal integrator. Every ``ic`` test drives ``kb_ic``, whose
deskew history is X in Icarus until the first valid word. That X reaches
the DC accumulator, and ``ic_cond`` on the ``kb_ic_dc`` netlist failed on
X output words. Both runs therefore ended in a failed ``make pnr``.

Note that ``syn/reset_x.py`` checks every output, data outputs included. The
deskew history of ``kb_ic_deskew``, the input words of ``kb_tr_farrow`` and
the held copy of ``kb_tr_slope_bank`` load only with valid data, so those
blocks are expected to fail the check on their data outputs with the
inputs held at zero.

The other blocks of the table have not been run. Their runs were queued
with the former registered boxes and cancelled when the model boxes
replaced them.

Router memory
~~~~~~~~~~~~~

The detailed router's memory grows with the net count. The routed blocks
took 2.8 GB for the 7,720 nets of ``kb_cmul``, 5.2 GB for the 16,053 nets
of the 8-point ``kb_fft`` and 4.8 GB for the 14,929 nets of ``kb_cordic``
with two threads each, 0.32 to 0.36 MB per net. ``kb_cordic`` took 5.4 GB
with four threads. ``kb_ctl`` and ``kb_fr_fine`` each have about
30,000 nets and so are expected to need 10 to 11 GB, past the 8 GB that one layout run may
take on the shared machine. The one-lane slice of ``kb_dm_llr`` has 25,078
nets and so is expected to need 8 to 9 GB. A fixed
``malloc`` threshold (``MALLOC_MMAP_THRESHOLD_``) did not lower the growth.
Both runs of ``kb_ctl`` held 3.5 GB at 10 % of the first iteration.

The detailed routes of this round ended as below. Where the machine as a
whole ran short of memory, its guard stopped the largest process, which
was the router.

.. list-table::
   :header-rows: 1

   * - Block
     - Nets
     - End
     - Resident peak
   * - ``kb_ctl``
     - 30,288
     - stopped by the machine's guard at 20 % of the first iteration
     - 7.2 GB
   * - ``kb_ctl``, with ``MALLOC_MMAP_THRESHOLD_`` set
     - 30,288
     - stopped by the machine's guard at 10 % of the first iteration
     - 5.5 GB
   * - ``kb_fr_fine``
     - 30,568
     - out of memory at the 8 GB limit, at 90 % of the first iteration
     - 7.8 GB
   * - ``kb_cordic``
     - 14,929
     - stopped by the machine's guard in the third iteration
     - 4.8 GB
   * - ``kb_cordic``
     - 14,929
     - stopped by the machine's guard in the second iteration
     - 4.6 GB
   * - ``kb_cordic``
     - 14,929
     - routed, 0 violations after five iterations, in 15 minutes
     - 4.8 GB
   * - ``kb_ctl``, 12.5 GB limit
     - 30,285
     - routed, 0 violations after four iterations (6,399 after the
       first), in 34 minutes
     - 9.5 GB

``kb_ctl`` confirms the estimate. ``kb_fr_fine`` and the slice of
``kb_dm_llr`` need a layout run of about 10 to 12 GB as well, and were not
run again at that limit.

Large build synthesis
---------------------

Every run below was made by ``make synth`` at the large build
(``SYMS_PER_CLK`` = 128), one ``SYNTH_UNITS`` entry at a time. Cells and
area are from the Yosys statistics. Slacks are in picoseconds from
``syn/slack.tcl`` at stage ``1_synth``, with ideal clocks and no wire load,
on data pins only. The run time is the wall time of synthesis on a machine
shared with other builds. A unit that stopped at the memory limit is run
again by its submodules at full size, starting with the reduction trees,
because their depth grows with the lane count. A path that starts at an
input port carries the port's 781.2 ps of input delay.

Technology mapping uses the flow's speed script, except in the runs marked
area, which were made with ``ABC_AREA=1``. The speed script was stopped by hand on ``kb_ea_pow``
after 27 minutes in technology mapping, with 724,000 gates still being
optimized, so the later runs use the area script to finish in the time
left. The area script maps once and then sizes gates, without the speed
script's five rounds of delay-driven restructuring, so its setup slack can
be lower than the speed script would give.

Table runs
~~~~~~~~~~

The rows of ``kb_ctl`` and ``kb_rx`` were run through the table by
``make synth SYN_MEMORY_KB=3000000 SYN_JOBS=1``, the limits being what the
shared machine could grant at the time. No unit entry was in the table.

.. list-table::
   :header-rows: 1

   * - Entry
     - Cells
     - Area
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Time (s)
     - Peak
     - Result
   * - ``kb_ctl``
     - 38,470
     - 5,418.7
     - 219.3
     - 67.2
     - 737.8
     - 30.8
     - 204
     - 0.4
     - Met. Worst path from ``paddr[3]`` to ``pslverr``, crossing bounds
       met by 2,448.2 ps (slow) and 2,535.7 ps (fast), model written
   * - ``kb_rx``, every unit boxed
     -
     -
     -
     -
     -
     -
     -
     -
     - Not run. Stopped before synthesis, because ``kb_ic`` to ``kb_dm``
       have no entry and so no model

The raw setup slack of ``kb_ctl`` with the reset launches included is
-8,814.6 ps at the slow corner.

Current runs
~~~~~~~~~~~~

The runs below were made on the current tree by these commands::

   make synth SYNTH_UNITS="kb_ea_sing kb_ea_pmd kb_ctl_scan kb_ctl_seq" SYN_MEMORY_KB=7000000
   SLACK_PREFIXES="loop_coh loop_lock_count lock" make synth SYNTH_UNITS=kb_tr_loop:DET_W=33 SYN_MEMORY_KB=7000000
   make synth SYNTH_UNITS="kb_ea_dd:SYMS_PER_CLK=128,ERR_W=16,ERR_FRAC=11,AW=7,RETURN=50" SYN_MEMORY_KB=7000000
   make synth SYNTH_UNITS="kb_fft_butterfly:NPTS=256,W=16,STAGE=0" ABC_AREA=1 SYN_MEMORY_KB=7000000
   make synth SYNTH_UNITS=kb_fr_nco SYN_MEMORY_KB=7000000

The butterfly run uses the area script, as its earlier runs did, and the
others the speed script. Input is the worst slack of a path from an input
port, Output the latest arrival at an output port, and Peak the largest
resident set of synthesis in GB. In each run the raw setup slack, with
reset launches included, equals the data figure. Every run meets 2,604 ps
at both corners.

.. list-table::
   :header-rows: 1

   * - ``make synth`` entry
     - Cells
     - Area
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Input
     - Output
     - Time (s)
     - Peak
     - Worst path
   * - ``kb_ea_sing``
     - 43,354
     - 5,125.6
     - 537.0
     - 67.2
     - 1,437.2
     - 30.8
     - 1,010.7
     - 89.1
     - 267
     - 0.4
     - ``yy_im`` to ``ea_sing_det_re``
   * - ``kb_ea_pmd``
     - 59,197
     - 7,804.3
     - 756.3
     - 70.1
     - 1,638.8
     - 31.1
     - 1,436.4
     - 103.7
     - 179
     - 0.4
     - ``ea_pmd_count`` to ``ea_pmd_root``
   * - ``kb_ctl_scan``
     - 7,072
     - 925.7
     - 456.4
     - 67.2
     - 875.1
     - 30.8
     - 456.4
     - 1,124.0
     - 32
     - 0.3
     - ``tr_tone`` port to ``sum_q``
   * - ``kb_ctl_seq``
     - 8,876
     - 1,162.8
     - 326.0
     - 67.2
     - 1,010.8
     - 30.8
     - 326.0
     - 845.7
     - 41
     - 0.3
     - ``cfg_cd_settle`` port to ``tone_floor_q``
   * - ``kb_tr_loop:DET_W=33``
     - 6,006
     - 714.7
     - 473.2
     - 79.4
     - 1,176.5
     - 37.2
     - 473.2
     - 108.2
     - 46
     - 0.3
     - ``det_re`` port to ``loop_mag``
   * - ``kb_ea_dd``, large build parameters
     - 37,263
     - 30,966.3
     - 559.0
     - 65.0
     - 812.5
     - 5.8
     - 559.0
     - 1,263.8
     - 109
     - 0.4
     - ``dd_x`` port to ``out_x``
   * - ``kb_fft_butterfly:NPTS=256,W=16,STAGE=0``
     - 130,665
     - 15,007.0
     - 1,219.7
     - 141.8
     - 1,530.6
     - 135.9
     - 1,219.7
     - 98.0
     - 374
     - 2.5
     - ``in_data`` port to ``out_data``
   * - ``kb_fr_nco``
     - 40,510
     - 6,395.6
     - 772.2
     - 75.0
     - 1,322.7
     - 37.2
     - 772.2
     - 268.8
     - 546
     - 0.4
     - ``freq`` port to ``nco_low_s1``

``kb_fr_nco`` is the parallel oscillator of ``kb_fr``, which did not finish
as a whole. Its worst path starts at the ``freq`` port with the full input
delay and ends in the small multiples of the frequency word. ``kb_fr_est``
is still untimed at the large build, and so are the lane derotators of
``kb_fr`` itself, a phasor and two complex products per lane.

``kb_ctl_seq`` holds ``kb_ctl_scan``, and ``kb_tr_loop`` gets the widths
that ``kb_tr`` gives it at either build. The worst paths of both sequencer
runs end in a 37-bit tone sum and start at a port, with the port's full
input delay. The ``kb_ea_dd`` entry gives every parameter that
``kb_ea`` sets at the large build (``RETURN`` = 50), and the butterfly is the
first stage of the 256-point error transform.

The paths below were named for timing. Their worst endpoints were found by
running the timing step of ``make synth`` again on the same netlist with
``SLACK_PREFIXES`` set to the register names. The ``kb_ea_sing`` figures are
the worst endpoints of its own run. Every other path of these modules,
among them the band filter of ``kb_ea_pmd`` and the loss term of
``kb_ctl_scan``, has at least the worst slack of its run.

.. list-table::
   :header-rows: 1

   * - Run
     - Path
     - Endpoint
     - Start
     - Setup WC
   * - ``kb_ea_sing``
     - Determinant of one bin, four products and a sum
     - ``ea_sing_det_re``, ``ea_sing_det_im``
     - tap registers
     - 537.0, 569.6
   * - ``kb_ea_sing``
     - Half the squared norm of one bin, eight squares and a sum
     - ``ea_sing_norm``
     - tap registers
     - 561.1
   * - ``kb_ea_pmd``
     - Restoring divider, a 62-bit compare and subtract
     - ``ea_pmd_rem``
     - ``ea_pmd_divisor``
     - 1,031.4
   * - ``kb_ea_pmd``
     - Quotient bit of the divider
     - ``ea_pmd_quotient``
     - ``ea_pmd_divisor``
     - 1,075.6
   * - ``kb_ea_pmd``
     - Signed quotient into its operand
     - ``ea_pmd_op``
     - ``ea_pmd_quotient``
     - 1,901.6
   * - ``kb_ea_pmd``
     - Square root, a 14-bit square and compare
     - ``ea_pmd_root``
     - ``ea_pmd_count``
     - 756.3
   * - ``kb_ea_pmd``
     - Variance sum
     - ``ea_pmd_var_acc``
     - ``ea_pmd_var_acc``
     - 1,005.7
   * - ``kb_ctl_scan``
     - Leading-one search over the 37-bit sum
     - ``fit_lead_q``
     - ``fit_sum_q``
     - 1,758.9
   * - ``kb_ctl_scan``
     - Leading-one search and normalizing shift
     - ``fit_mant_q``
     - ``fit_sum_q``
     - 1,559.0
   * - ``kb_ctl_scan``
     - Logarithm of the sum
     - ``fit_log_q``
     - ``fit_mant_q``
     - 959.2
   * - ``kb_ctl_scan``
     - Serial divider of the fit, remainder and quotient
     - ``fit_rem_q``, ``fit_quot_q``
     - ``fit_s1_q``, ``fit_rem_q``
     - 1,200.2, 1,404.5
   * - ``kb_ctl_seq``
     - 37-bit tone sums
     - ``tone_sum_q``, ``tone_floor_q``
     - ``cfg_cd_settle`` port
     - 372.2, 326.0
   * - ``kb_ctl_seq``
     - 37-bit tone compare of the sign trial
     - ``pos_found_q``, ``cd_neg_q``
     - ``cfg_cd_settle`` and ``cfg_pilot_k`` ports
     - 1,345.9, 772.4
   * - ``kb_ctl_seq``
     - Margin of the sign trial
     - ``tone_margin_q``
     - ``tone_sum_q``
     - 1,003.0
   * - ``kb_ctl_seq``
     - Serial divider of the fit, within the sequencer
     - ``u_scan.fit_rem_q``
     - ``cfg_pilot_k`` port
     - 533.7
   * - ``kb_tr_loop:DET_W=33``
     - 47-bit coherence mean of the lock rule
     - ``loop_coh``
     - ``det_re`` port
     - 628.1
   * - ``kb_tr_loop:DET_W=33``
     - Coherence compare into the lock
     - ``loop_lock_count``, ``lock``
     - ``cfg_tone_min`` port
     - 827.6, 900.0
   * - ``kb_fr_nco``
     - Phase accumulator, S times the frequency word per clock
     - ``nco_acc``
     - ``nco_acc``
     - 1,349.8
   * - ``kb_fr_nco``
     - Lane offsets from three multiples of the frequency word
     - ``nco_offset_s2``
     - ``nco_low_s1``
     - 1,291.7
   * - ``kb_fr_nco``
     - Lane phases, accumulator plus lane offset
     - ``lane_phase``
     - ``nco_acc``
     - 1,308.0
   * - ``kb_ea_dd``
     - Address counters of the store
     - ``g_group[0].ea_dd_raddr``, ``g_group[0].ea_dd_waddr``
     - the same registers
     - 2,067.8, 2,075.0
   * - ``kb_ea_dd``
     - Read and write address pins of the last group, nine macros
     - ``raddr_in`` and ``waddr_in`` of ``g_group[11]``
     - ``g_group[11]`` counters
     - 2,140.8, 2,140.8
   * - ``kb_ea_dd`` and ``kb_fft_butterfly``
     - DD error, from the store read through the subtraction into the first
       butterfly
     - butterfly ``out_data``
     - ``kb_ea_dd`` outputs
     - 737.1, less one multiplexer

The DD error path has no register between ``kb_ea_dd`` and the first
butterfly of ``kb_ea_etx``, so it is timed across the two runs. Its slack is
the input slack of the butterfly, plus the 781.2 ps of input delay, less the
latest output arrival of ``kb_ea_dd`` (1,219.7 + 781.2 - 1,263.8). The error
multiplexer of ``kb_ea`` between the blind and the DD error is one gate
level that is in neither run. The output arrival is the worst over every
start, so the figure is pessimistic where that path starts at the ``dd_x``
or ``dd_y`` port with its full input delay.

Before its store was split, ``kb_ea_dd`` missed the clock by 7,195.4 ps at
the slow corner (-5,973.1 ps at the fast corner) with the same command, on
the net of its single write counter. The flop of bit 0 drove 103 loads
(3,218 ps), and one ``INVx1`` then carried the bit to the write address of
all 97 register file macros (6,485 ps). With a pair of address counters per
group of eight or nine macros, the counters and the macro address pins have
more than 2,000 ps of slack, and the worst path of the run is the port to
port path through the error subtraction. The counters add 161 flops and
2,650 cells, the store keeps its 97 macros, and the words are written and
read on the same clocks as before, so the DD loop kept its length at
the small build (``dd_loop``). The address nets still carry up to nine
macro loads each without buffers, and a placement to time them buffered has
not been run. An earlier placement of ``kb_ea_dd`` at the large build
stopped at pin placement at 40 % utilization, because its 20,492 ports do
not fit the die perimeter. A second attempt at 12 % utilization
(``CORE_UTILIZATION=12``) was stopped after 31 minutes in global placement.

Phase search and demapper entries
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The rows of ``kb_cpr`` and ``kb_dm`` in ``syn/synth_large.txt`` cover every
instance of the two units at the large build. Where a flat module did not fit
one run, its replicated body is a module of its own, which the parent entry
holds as a box and which has an entry of its own.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
     - Instances at the large build
   * - ``kb_cpr_search``
     - Scores, window sums and winners of one polarization
     - 2 in ``kb_cpr``
   * - ``kb_cpr_score_lane``
     - The 32 slot scores of one symbol, built from the diagonal and axis
       slots, 15 ``kb_cpr_score_pair`` (the four products of one test angle
       and its two slots) and 32 ``kb_cpr_score_cell`` (rounding, distance
       and square of one slot)
     - 128 in each ``kb_cpr_score``
   * - ``kb_cpr_window_slot``
     - Prefix and window sums of one slot over every lane
     - 32 in each ``kb_cpr_window``
   * - ``kb_cpr_coef``
     - Pick of the winning cosine, sine and phase for every lane
     - 1 in ``kb_cpr``
   * - ``kb_cpr_delay``
     - Front delay line of one lane, 87 bits held while ``fr_valid`` is low
     - 128 in ``kb_cpr``
   * - ``kb_dm_llr_lane``
     - LLRs of one symbol, with its own format and gain registers
     - 128 in ``kb_dm_llr``
   * - ``kb_dm_pack_merge``
     - Shift by the fill level, held word and output word for one LLR of
       every unit
     - 4 in ``kb_dm_pack``

Every port, register and value of the parents is unchanged, clock for
clock. The unit tests ``cpr_bps``, ``cpr_slip``, ``cpr_window``, ``dm_llr``
and ``dm_pack`` pass on the split of the search lanes, window slots, LLR
lanes and coefficient pick. The split packer matched the packer before the
split in a random simulation of 32 lanes over 20,000 clocks (9,686 output
words). The unit tests of the split packer and of the delay lines were
queued and had not run when the round ended.

The runs below were made by these commands, on a machine whose eight cores
were all busy::

   make synth SYNTH_UNITS="kb_cpr_winner:SUM_W=16 kb_cpr_dd:SYM_W=12,PH_W=16 kb_cmul:A_W=12,B_W=12,P_W=12,SHIFT=10 kb_cpr_unwrap:LANES=128,LOG2_LANES=7,POS_W=16,ANGLE_W=6" SYN_MEMORY_KB=3800000
   make synth SYNTH_UNITS="kb_cpr_score_lane:SYM_W=12,BPS_C_W=9,ROT_W=10,SCORE_W=11 kb_cpr_window_slot:LANES=128,LOG2_LANES=7,SCORE_W=11,SUM_W=16,SHIFT_BITS=4" SYN_MEMORY_KB=4800000
   make synth SYNTH_UNITS="kb_cpr_search:LANES=128,LOG2_LANES=7,SYM_W=12,BPS_C_W=9,ROT_W=10,SCORE_W=11,SUM_W=16,WIN_W=6" BLACK_BOX_MODULES="kb_cpr_score_lane kb_cpr_window_slot kb_cpr_winner" SYN_MEMORY_KB=5800000
   make synth SYNTH_UNITS="kb_cpr_coef:LANES=128,OUT_C_W=12,PH_W=16 kb_cordic:W=14,PW=16,VECTORING=1" SYN_MEMORY_KB=4800000
   make synth SYNTH_UNITS=kb_dm BLACK_BOX_MODULES="kb_dm_llr_lane kb_dm_pack" SYN_MEMORY_KB=4800000
   make synth SYNTH_UNITS="kb_dm_llr_lane:SYM_W=12,LLR_W=8,GAIN_W=16,KINV_W=14 kb_dm_pack:LANES=128,LLR_W=8" SYN_MEMORY_KB=3800000

They were made before the timing models (Boxes and timing models), so
the ``kb_cpr_search`` and ``kb_dm`` runs hold registered boxes, and a path
across a box boundary there is timed by neither side. Time is the wall time
of synthesis and Peak its resident peak in GB.

.. list-table::
   :header-rows: 1

   * - ``make synth`` entry
     - Cells
     - Area
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Time (s)
     - Peak
     - Worst path
   * - ``kb_cpr_search`` (128 lanes), boxes of the lanes, slots and winners
     - 29
     - 2.7
     - 1,542.7
     - 73.8
     - 1,693.9
     - 36.7
     - 1,540
     - 2.4
     - ``win`` port to the amount box input of a slot, 1,013.3 ps arrival
   * - ``kb_cpr_score_lane``
     - 68,639
     - 7,962.0
     - 606.0
     - 97.7
     - 1,235.4
     - 48.5
     - 413
     - 0.5
     - ``sym`` port through the rounding into a pair product register
   * - ``kb_cpr_window_slot`` (128 lanes)
     - 146,054
     - 19,990.1
     - 714.4
     - 99.0
     - 1,292.0
     - 48.5
     - 536
     - 0.8
     - ``score`` port through three prefix levels into their register
   * - ``kb_cpr_winner:SUM_W=16``
     - 4,459
     - 483.0
     - 962.5
     - 101.9
     - 1,407.2
     - 49.6
     - 42
     - 0.3
     - ``active`` port into a first-level register
   * - ``kb_cpr_coef`` (128 lanes)
     - 648,058
     - 63,678.7
     - 842.2
     - 96.2
     - 1,351.4
     - 47.4
     - 1,449
     - 2.1
     - ``slot_x`` port through the 32-way pick into ``coef_x``
   * - ``kb_cpr_unwrap`` (128 lanes)
     - 24,583
     - 2,818.4
     - 367.7
     - 79.1
     - 1,126.2
     - 36.9
     - 207
     - 0.6
     - ``angles`` port to ``quadrant``
   * - ``kb_cpr_dd:SYM_W=12,PH_W=16``
     - 8,674
     - 1,047.8
     - 1,237.2
     - 67.2
     - 1,546.5
     - 30.8
     - 69
     - 0.3
     - phasor output into the put-back product
   * - ``kb_cmul:A_W=12,B_W=12,P_W=12,SHIFT=10``
     - 4,558
     - 546.9
     - 560.3
     - 137.8
     - 1,225.1
     - 65.9
     - 55
     - 0.3
     - ``b_im`` port into a partial product register
   * - ``kb_cordic:W=14,PW=16,VECTORING=1``
     - 11,583
     - 1,419.5
     - 1,152.0
     - 67.2
     - 1,632.8
     - 30.8
     - 102
     - 0.3
     - between two micro-rotation registers
   * - ``kb_dm``, boxes ``kb_dm_llr_lane`` and ``kb_dm_pack``
     - 78,405
     - 11,407.9
     - 1,050.7
     - 66.9
     - 1,676.8
     - 28.3
     - 1,025
     - 0.9
     - inside ``kb_dm_snr``, a pilot square into ``snr_s2_sq_im``
   * - ``kb_dm_llr_lane``
     - 26,280
     - 2,974.9
     - 245.8
     - 81.3
     - 1,071.4
     - 39.8
     - 206
     - 0.4
     - ``gain`` port through the gain product into ``llr_s3_u``

Every run above meets setup and hold at both corners. In the ``kb_dm`` run
the latest arrival at a box input from a register is 211.6 ps, at the format
input of an LLR lane. In the ``kb_cpr_search`` run it is the window length
from the port, 1,013.3 ps with the port's input delay. The lanes of
``kb_cpr_score_lane`` and ``kb_dm_llr_lane`` take the test angles, format and
gain straight from ports, so the buffer trees that carry them to every lane
are timed in the parent runs only up to the box input registers.

Two entries did not finish before their split, and the split entries had not
run when the round ended:

.. list-table::
   :header-rows: 1

   * - ``make synth`` entry
     - Time (s)
     - Peak
     - Result
   * - ``kb_cpr``, boxes ``kb_cpr_search``, ``kb_cpr_coef``, ``kb_cmul``,
       ``kb_cpr_dd`` and ``kb_cordic``
     - 1,800
     - 5.3
     - Not finished. Time limit reached in technology mapping of the own
       logic, which still held the front delay lines (167,040 flops) and the
       unwrap. The lines are now ``kb_cpr_delay`` boxes and the unwrap a box
   * - ``kb_dm_pack:LANES=128,LLR_W=8``, whole
     - 1,800
     -
     - Not finished. Time limit reached in synthesis (the earlier run on a
       lighter load took 1,059 s). The shift and merge are now four
       ``kb_dm_pack_merge`` boxes

The rows of both units were queued as two table runs with the timing
models, and had not started when the round ended::

   make synth BUILD=build/tab_cpr SYNTH_TABLE=<the kb_cpr, kb_cmul and kb_cordic rows> SYN_JOBS=1 SYN_MEMORY_KB=5800000
   make synth BUILD=build/tab_dm SYNTH_TABLE=<the kb_dm rows> SYN_JOBS=1 SYN_MEMORY_KB=6800000

Bottom-up runs
^^^^^^^^^^^^^^^

A unit that does not fit one run is timed by its distinct submodules, each at
the parameters that the unit gives it at the large build. A slice that is
replicated across lanes or bins (a complex product, a Lagrange interpolator)
is run once. The runs below were made on the current tree by these commands,
two at a time under a memory limit of 5.5 GB each::

   make synth SYNTH_UNITS="kb_fs_track:SYMS_PER_CLK=128,LANE_W=7 kb_fs_frame" SYN_MEMORY_KB=5500000
   make synth SYNTH_UNITS="kb_cmul:A_W=13,B_W=14,P_W=18,SHIFT=5 kb_ic_lagrange:MU_W=8" SYN_MEMORY_KB=5500000
   make synth SYNTH_UNITS="kb_cmul:A_W=16,B_W=16,P_W=21,SHIFT=12 kb_cmul:A_W=16,B_W=16,P_W=16,SHIFT=14" SYN_MEMORY_KB=5500000
   make synth SYNTH_UNITS="kb_cpr_winner:SUM_W=16 kb_cpr_unwrap:LANES=128,LOG2_LANES=7,POS_W=16,ANGLE_W=6" SYN_MEMORY_KB=5500000
   make synth SYNTH_UNITS="kb_ea_err:ERR_W=16,ERR_FRAC=11 kb_cd_coef" SYN_MEMORY_KB=5500000
   make synth SYNTH_UNITS="kb_cpr_angles:ANGLE_W=6,BPS_C_W=9,OUT_C_W=12,PH_W=16 kb_cpr_dd:SYM_W=12,PH_W=16 kb_cpr_turn:SYM_W=12" SYN_MEMORY_KB=5500000
   make synth SYNTH_UNITS="kb_fr_phasor kb_cmul:A_W=12,B_W=14,P_W=12,SHIFT=12 kb_fr_recip kb_fs_lfsr:TAP=13,NBITS=256,NPAIRS=8 kb_cmul:A_W=16,B_W=16,P_W=16,SHIFT=15" SYN_MEMORY_KB=5500000 SYN_TIMEOUT=40m

Every run uses the speed script. Input is the worst slack of a path from an
input port, Output the latest arrival at an output port, and Peak the
largest resident set of synthesis in GB. In each run the raw setup slack
equals the data figure.

.. list-table::
   :header-rows: 1

   * - ``make synth`` entry
     - Cells
     - Area
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Input
     - Output
     - Time (s)
     - Peak
     - Worst path
   * - ``kb_fs_track:SYMS_PER_CLK=128,LANE_W=7``
     - 3,792
     - 528.0
     - 1,246.3
     - 87.2
     - 1,544.9
     - 40.9
     - 1,246.3
     - 286.4
     - 59
     - 0.3
     - ``corr_metric`` port to ``track_metric``
   * - ``kb_fs_frame``
     - 28,744
     - 3,107.3
     - 558.5
     - 110.1
     - 1,211.9
     - 52.8
     - 558.5
     - 269.9
     - 307
     - 0.4
     - ``in_pos`` port to ``frame_lfsr_x``
   * - ``kb_cmul:A_W=13,B_W=14,P_W=18,SHIFT=5``
     - 6,028
     - 725.1
     - 796.3
     - 104.5
     - 1,327.9
     - 51.9
     - 796.3
     - 98.0
     - 99
     - 0.3
     - ``b_re`` port to ``cmul_s1_ir``
   * - ``kb_cmul:A_W=16,B_W=16,P_W=21,SHIFT=12``
     - 7,865
     - 951.5
     - 570.7
     - 108.0
     - 1,225.7
     - 53.3
     - 570.7
     - 98.0
     - 73
     - 0.3
     - ``a_re`` port to ``cmul_s1_rr``
   * - ``kb_cmul:A_W=16,B_W=16,P_W=16,SHIFT=14``
     - 7,881
     - 950.1
     - 536.2
     - 151.8
     - 1,208.4
     - 71.5
     - 536.2
     - 98.0
     - 62
     - 0.3
     - ``b_im`` port to ``cmul_s1_ii``
   * - ``kb_ic_lagrange:MU_W=8``
     - 899
     - 121.3
     - 1,240.0
     - 73.8
     - 1,544.0
     - 36.7
     - 1,240.0
     - 125.8
     - 41
     - 0.3
     - ``mu`` port to ``lag_s1_square``
   * - ``kb_cpr_winner:SUM_W=16``
     - 4,459
     - 483.0
     - 962.5
     - 101.9
     - 1,407.2
     - 49.6
     - 962.5
     - 99.4
     - 21
     - 0.3
     - ``active`` port to ``g_first[7].sum_q``
   * - ``kb_cpr_unwrap:LANES=128,LOG2_LANES=7,POS_W=16,ANGLE_W=6``
     - 24,583
     - 2,818.4
     - 367.7
     - 79.1
     - 1,126.2
     - 36.9
     - 367.7
     - 135.9
     - 166
     - 0.6
     - ``angles`` port to ``quadrant``
   * - ``kb_ea_err:ERR_W=16,ERR_FRAC=11``
     - 4,690
     - 578.8
     - 662.1
     - 73.8
     - 1,272.4
     - 36.7
     - 662.1
     - 98.0
     - 41
     - 0.3
     - ``sym`` port to ``ea_err_sq_im_s1``
   * - ``kb_cd_coef``
     - 124,332
     - 20,428.1
     - 758.6
     - 67.2
     - 1,541.0
     - 30.8
     - 1,236.8
     - 102.2
     - 586
     - 3.0
     - ``u_rot.g_iter[19].g_reg.x_q`` to ``u_rot.cordic_mul_x``
   * - ``kb_cpr_angles:ANGLE_W=6,BPS_C_W=9,OUT_C_W=12,PH_W=16``
     - 4,409
     - 401.3
     - 697.9
     - 308.5
     - 875.0
     - 285.5
     - 697.9
     - 1,124.9
     - 38
     - 0.5
     - ``angles`` port to ``bps_cos`` port
   * - ``kb_cpr_dd:SYM_W=12,PH_W=16``
     - 9,929
     - 1,208.7
     - 1,268.0
     - 67.2
     - 1,612.8
     - 30.8
     - 1,386.4
     - 98.0
     - 61
     - 0.3
     - ``u_cordic.g_iter[3].g_reg.y_q`` to ``u_cordic.g_iter[5].g_reg.y_q``
   * - ``kb_cpr_turn:SYM_W=12``
     - 226
     - 22.5
     - 711.0
     - 285.1
     - 886.8
     - 272.7
     - 711.0
     - 1,111.8
     - 20
     - 0.3
     - ``value`` port to ``turned`` port
   * - ``kb_fr_phasor``
     - 3,726
     - 444.3
     - 1,203.5
     - 75.0
     - 1,527.6
     - 37.2
     - 1,203.5
     - 98.0
     - 29
     - 0.3
     - ``phase`` port to ``phasor_step_s1``
   * - ``kb_cmul:A_W=12,B_W=14,P_W=12,SHIFT=12``
     - 5,171
     - 624.0
     - 764.0
     - 110.8
     - 1,314.7
     - 54.8
     - 764.0
     - 98.0
     - 31
     - 0.3
     - ``a_im`` port to ``cmul_s1_ir``
   * - ``kb_fr_recip``
     - 395
     - 53.9
     - 1,443.9
     - 79.6
     - 1,645.3
     - 37.3
     - 1,443.9
     - 103.7
     - 13
     - 0.3
     - ``start`` port to ``recip``
   * - ``kb_fs_lfsr:TAP=13,NBITS=256,NPAIRS=8``
     - 516
     - 63.0
     - 525.0
     - 277.6
     - 793.7
     - 269.4
     - 525.0
     - 1,297.8
     - 15
     - 0.3
     - ``state`` port to ``state_after`` port
   * - ``kb_cmul:A_W=16,B_W=16,P_W=16,SHIFT=15``
     - 7,799
     - 945.3
     - 593.8
     - 139.8
     - 1,238.9
     - 66.9
     - 593.8
     - 98.0
     - 42
     - 0.3
     - ``a_re`` port to ``cmul_s1_ri``


The three ``kb_cmul`` runs are the replicated complex products of the large
build: the 256 lag products of ``kb_fr_est``, the 2,048 butterfly products of
``kb_eq_bfly`` and the 1,024 dispersion products of ``kb_cd_mult``.
``kb_ic_lagrange`` is the interpolator of every lane of ``kb_ic_deskew``,
and ``kb_ea_err`` the error of one lane and polarization of ``kb_ea``. Every
worst path of these runs starts at an input port with the full input delay,
so the register to register paths inside them have more slack. The
exceptions are ``kb_cd_coef``, whose worst path is the gain product after
the last micro-rotation of its ``kb_cordic``, and ``kb_cpr_dd``, whose worst
path runs between two micro-rotation registers. ``kb_cpr_angles`` and
``kb_cpr_turn`` have no register, and their worst paths run from port to
port with the input delay and the output delay both counted.

``kb_fr_phasor`` and the ``kb_cmul`` of 12 by 14 bits with a shift of 12
make up the lane derotator ``kb_fr_derotate``. Each of the 128 lanes of
``kb_fr`` holds one phasor and two such products, with the sign turn of the
phasor for an inverted polarization between them. The ``kb_cmul`` of 16 by 16 bits with a shift of 15 is the general
product of ``kb_fft_twiddle`` at every transform size. Its factors are
constants there, so the run with the factors on ports is pessimistic.
``kb_fs_lfsr`` has no register, as in ``kb_fs_frame``, whose run already
times it between the frame state registers. ``kb_fr_recip`` is the serial
divider that forms the reciprocal of the lag.

Registered boundaries
~~~~~~~~~~~~~~~~~~~~~

A submodule boundary is registered when the port meets a flop with no logic
between. The figures come from the runs above. An output arrival close to
the clock-to-output delay of a flop (98 ps) shows a registered output, and
the port to register time is 2,604 ps less the input delay and the input
slack.

.. list-table::
   :header-rows: 1

   * - Submodule
     - Inputs
     - Outputs
     - Port to register (ps)
   * - ``kb_cmul``, every size above
     - not registered, the partial products follow the ports
     - registered
     - 1,026.5, 1,252.1 and 1,286.6, then 1,058.8 (derotator) and 1,229.0
       (twiddle)
   * - ``kb_fr_phasor``
     - not registered
     - registered (98.0 ps)
     - 619.3
   * - ``kb_fr_recip``
     - not registered
     - registered (103.7 ps)
     - 378.9
   * - ``kb_ic_lagrange``
     - not registered
     - registered (125.8 ps)
     - 582.8
   * - ``kb_ea_err``
     - not registered
     - registered
     - 1,160.7
   * - ``kb_cpr_winner``
     - not registered
     - registered (99.4 ps)
     - 860.3
   * - ``kb_cpr_unwrap``
     - not registered
     - registered (135.9 ps)
     - 1,455.1
   * - ``kb_fs_track``
     - not registered
     - logic after the flops (286.4 ps)
     - 576.5
   * - ``kb_fs_frame``
     - not registered
     - logic after the flops (269.9 ps)
     - 1,264.3
   * - ``kb_cd_coef``
     - not registered
     - registered (102.2 ps)
     - 586.0
   * - ``kb_cpr_dd``
     - not registered
     - registered
     - 436.4
   * - ``kb_cpr_angles``, ``kb_cpr_turn``, ``kb_fs_lfsr``
     - not registered
     - not registered, 343.7 ps, 330.6 ps and 516.6 ps of logic from port
       to port
     - none

No input boundary of these submodules is registered, so a path from the
logic of the parent into any of them is a path across the boundary, and so
is every path through ``kb_cpr_angles`` or ``kb_cpr_turn``. It
meets the clock when the latest arrival at the boundary in the parent run
plus the port to register time above stays within 2,604 ps, as for the DD
error path. For ``kb_fr_est`` the
lane multiplexer must therefore deliver the partner at the ``kb_cmul``
inputs within 2,604 - 1,026.5 = 1,577.5 ps less the setup time. The own
logic run of ``kb_fr_est`` measures that arrival (Own logic with black
boxes).

Own logic with black boxes
~~~~~~~~~~~~~~~~~~~~~~~~~~

The stock flow black-boxes a module named in ``SYNTH_BLACKBOXES``. Yosys
then keeps every black-box instance with its parameter list, and the
Verilog reader of OpenSTA stops on that list (``STA-0171``, syntax error)
while the flow loads the netlist. The attempt was::

   make synth SYNTH_UNITS=kb_fr_est SYNTH_BLACKBOXES=kb_cmul ABC_AREA=1 SYN_MEMORY_KB=5500000

It synthesized the own logic of ``kb_fr_est`` (the delay line, the lane
multiplexer, the lane and group sums, the accumulator and the angle
``kb_cordic``) to 277,326 cells and 31,090.5 um^2 around the 256
black-box products, in 593 s at a peak of 3.2 GB, and stopped in the flow's
netlist read. The same command with the speed script was stopped by hand
after 17 minutes in technology mapping.

``make synth`` therefore takes its own list, ``BLACK_BOX_MODULES``, and
leaves ``SYNTH_BLACKBOXES`` empty. The runs of this section were made
before the timing models (Boxes and timing models), when
``syn/black_box.tcl`` replaced each clocked instance of a listed module by a
registered box with the same ports. A path into such a box ended at a box
input register, and a path out of it started at one, so the paths across
the boundary were timed by neither run. Box in below is the latest arrival
at a box input register, and a path across the boundary meets the clock
when that arrival plus the port to register time of the boxed module from
its own run stays within 2,604 ps. Because the box registers counted as
endpoints and start points, the setup slacks of these runs include the
paths into and out of the boxes with no logic inside them.

The own logic runs below were made by these commands, each under a limit
of 5.5 GB::

   make synth SYNTH_UNITS=kb_fr_est BLACK_BOX_MODULES=kb_cmul ABC_AREA=1 SYN_MEMORY_KB=5500000 SYN_TIMEOUT=40m
   make synth SYNTH_UNITS="kb_fft_twiddle:NPTS=512,W=16,TW_W=16,STAGE=1 kb_eq_ifft kb_cd_mult" BLACK_BOX_MODULES="kb_cmul kb_fft" SYN_MEMORY_KB=5500000 SYN_TIMEOUT=40m

The ``kb_fr_est`` run uses the area script and the others the speed
script. The columns are those of the bottom-up runs, and Box in is the
latest arrival at a box input register.

.. list-table::
   :header-rows: 1

   * - ``make synth`` entry
     - Cells
     - Area
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Input
     - Output
     - Box in
     - Time (s)
     - Peak
     - Worst path
   * - ``kb_fr_est``, area
     - 277,214
     - 31,104.0
     - 867.2
     - 67.2
     - 1,370.4
     - 30.8
     - 867.2
     - 92.9
     - 1,728.1
     - 408
     - 3.2
     - ``in_y`` port to the ``b_im`` box input of ``g_lane[13].u_prod_y``
   * - ``kb_fft_twiddle:NPTS=512,W=16,TW_W=16,STAGE=1``
     - 8,616
     - 3,097.5
     - 1,359.8
     - 73.8
     - 1,613.8
     - 36.7
     - 1,418.3
     - 463.0
     - 781.2
     - 174
     - 0.6
     - ``sat`` box output of ``g_point[145].u_cmul`` to ``out_sat`` port

In ``kb_fr_est`` the latest arrival at a product input is 1,728.1 ps. That
path starts at the ``in_y`` port with its 781.2 ps of input delay, takes the
partner from the current word through the nine levels of the lane
multiplexer and the clear of a lane without partner, and ends after the
negation of the partner's imaginary part at ``b_im`` of ``g_lane[13].u_prod_y``.
Added to the 1,026.5 ps from port to register of that ``kb_cmul``, it comes
to 2,754.6 ps, 150.6 ps past the clock, with the port's input delay
counted. In ``kb_fr`` the ``in_x`` and ``in_y`` ports of ``kb_fr_est`` are
driven straight from the registers ``fr_z_x`` and ``fr_z_y``. With the
clock-to-output delay of a registered port (98.0 ps) in place of the input
delay, the path comes to 1,728.1 - 781.2 + 98.0 + 1,026.5 = 2,071.4 ps and
meets the clock with 532.6 ps to spare. The cell count is close to that of
the earlier black-box synthesis (277,326 cells), and every path inside the
own logic, among them the group sums, meets the clock with at least
867.2 ps.

In the twiddle stage every product takes its input straight from the
``in_data`` port, so the box inputs arrive with the input delay alone, and
the stage adds no logic ahead of its products. Its worst path is the
saturation flag, an or over the flags of the 380 products and the trivial
twiddles, into the ``out_sat`` port.

A run that keeps the hierarchy instead (``SYNTH_HIERARCHICAL=1``), so that
the products are mapped once and timed together with the multiplexer, was
started with the area script and reached the time limit of 30 minutes in
the coarse synthesis, before technology mapping::

   make synth SYNTH_UNITS=kb_fr_est SYNTH_HIERARCHICAL=1 ABC_AREA=1 SYN_MEMORY_KB=5500000

Rewritten modules
~~~~~~~~~~~~~~~~~

The structures that stopped the earlier runs of ``kb_fs_rot``,
``kb_cpr_window``, ``kb_dm_pack``, ``kb_ea_pow`` and ``kb_fs_corr`` were
rewritten with the same latency and the same outputs, as the table of
proposed fixes below gives. ``kb_dm_llr``, ``kb_ea_coef``, ``kb_ea_cons``
and ``kb_cpr_score`` were rewritten as well, so that their elaboration at
the large build grows with the lane count and not faster. The unit tests
of every changed module pass, and so do the stand-alone tests
``fs_rot``, ``dm_pack_large`` and ``cpr_window`` at 128 lanes. The proofs
against the former versions (``make equiv``) are listed in the verification
chapter.

The runs below were made on the rewritten modules and on submodules not run
before, by these commands, each under a limit of 5.5 GB unless given::

   make synth SYNTH_UNITS="kb_fs_rot:LANES=128,ELEM_W=24,SHIFT_W=9" SYN_MEMORY_KB=5500000 SYN_TIMEOUT=30m
   make synth SYNTH_UNITS=kb_ea_pow SYNTH_HIERARCHICAL=1 SYN_MEMORY_KB=10500000 SYN_TIMEOUT=40m
   make synth SYNTH_UNITS="kb_fs_corr_chunk:POSITIONS=32,CORR_LEN=32,D_W=10,METRIC_W=27 kb_fs_corr_lane:SYM_W=12,D_W=10,D_SHIFT=12" SYN_MEMORY_KB=5500000
   make synth SYNTH_UNITS="kb_cpr_derotate:LANES=1" SYN_MEMORY_KB=5500000
   make synth SYNTH_UNITS="kb_cpr_score:LANES=1 kb_cmul:A_W=16,B_W=9,P_W=24,SHIFT=0" ABC_AREA=1 SYN_MEMORY_KB=5500000
   make synth SYNTH_UNITS="kb_cpr_dd:SYM_W=12,PH_W=16 kb_ea_center" SYN_MEMORY_KB=5500000
   make synth SYNTH_UNITS="kb_dm_pack:LANES=128,LLR_W=8 kb_dm_llr:LANES=1,SYM_W=12,LLR_W=8,GAIN_W=16,KINV_W=14" SYN_MEMORY_KB=5000000 SYN_TIMEOUT=20m
   make synth SYNTH_UNITS="kb_cd_block kb_eq_fold" SYN_MEMORY_KB=5000000 SYN_TIMEOUT=25m
   make synth SYNTH_UNITS=kb_tr BLACK_BOX_MODULES="kb_tr_detector kb_tr_farrow kb_tr_loop kb_cmul" SYN_MEMORY_KB=5000000 SYN_TIMEOUT=25m

The columns are those of the bottom-up runs. ``kb_ea_pow`` keeps its
hierarchy, and its cells and area are the totals over the hierarchy, of
which the adder tree holds 37,184 cells (6,431.2 um^2) and each of the 256
squarers about 1,390 cells. That run was made before the sum of the two
squares of each symbol moved from the squarer into the tree, which leaves
the worst path, through the rounding and the squarer, as it was.

.. list-table::
   :header-rows: 1

   * - ``make synth`` entry
     - Cells
     - Area
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Input
     - Output
     - Time (s)
     - Peak
     - Worst path
   * - ``kb_fs_rot:LANES=128,ELEM_W=24,SHIFT_W=9``
     - 117,724
     - 14,469.6
     - 1,047.6
     - 96.2
     - 1,448.1
     - 47.4
     - 1,047.6
     - 103.1
     - 333
     - 0.6
     - ``in_delay`` port to ``out_data``
   * - ``kb_ea_pow``, hierarchy kept
     - 393,891
     - 50,944.6
     - 848.5
     - 67.2
     - 1,360.3
     - 30.8
     - 848.5
     - 89.1
     - 1,751
     - 1.9
     - ``in_x`` port to ``ea_pow_sq_im_s1`` of the first squarer
   * - ``kb_fs_corr_chunk:POSITIONS=32,CORR_LEN=32,D_W=10,METRIC_W=27``
     - 226,287
     - 29,476.0
     - 519.8
     - 73.8
     - 1,204.2
     - 36.7
     - 519.8
     - 98.0
     - 786
     - 1.5
     - ``in_window`` port to ``corr_group_s3``
   * - ``kb_fs_corr_lane:SYM_W=12,D_W=10,D_SHIFT=12``
     - 6,828
     - 816.7
     - 667.4
     - 102.4
     - 1,270.1
     - 50.3
     - 667.4
     - 98.0
     - 31
     - 0.3
     - ``in_old`` port to the partial product register of its ``kb_cmul``
   * - ``kb_cpr_derotate:LANES=1``
     - 13,185
     - 1,601.7
     - 639.5
     - 67.2
     - 1,253.3
     - 30.8
     - 639.5
     - 98.0
     - 74
     - 0.3
     - ``coef`` port to the partial product register of the lane's
       ``kb_cmul``
   * - ``kb_cpr_score:LANES=1``, area
     - 88,964
     - 9,647.2
     - 791.7
     - 97.8
     - 1,319.0
     - 48.2
     - 791.7
     - 100.4
     - 84
     - 1.5
     - ``sym`` port to ``score_s2_ac``
   * - ``kb_cmul:A_W=16,B_W=9,P_W=24,SHIFT=0``, area
     - 7,570
     - 851.6
     - 1,035.0
     - 105.9
     - 1,440.5
     - 51.9
     - 1,035.0
     - 98.0
     - 15
     - 0.3
     - ``a_im`` port to ``cmul_s1_ii``
   * - ``kb_cpr_dd:SYM_W=12,PH_W=16``
     - 8,674
     - 1,047.8
     - 1,237.2
     - 67.2
     - 1,546.5
     - 30.8
     - 1,238.8
     - 98.0
     - 38
     - 0.3
     - ``out_re`` of its ``kb_fr_phasor`` to the partial product register
       of the put-back ``kb_cmul``
   * - ``kb_ea_center``
     - 130,536
     - 15,358.6
     - 14.0
     - 67.2
     - 957.4
     - 30.8
     - 14.0
     - 788.9
     - 469
     - 0.6
     - ``taps_near`` port to ``ea_center_tap_energy``
   * - ``kb_dm_pack:LANES=128,LLR_W=8``
     - 517,530
     - 70,559.4
     - 336.9
     - 67.2
     - 1,110.2
     - 30.8
     - 336.9
     - 99.2
     - 1,059
     - 1.9
     - ``in_payload`` port to ``pack_dense_64``
   * - ``kb_dm_llr:LANES=1,SYM_W=12,LLR_W=8,GAIN_W=16,KINV_W=14``
     - 26,280
     - 2,974.9
     - 245.8
     - 81.3
     - 1,071.4
     - 39.8
     - 245.8
     - 98.0
     - 99
     - 0.4
     - ``gain`` port to ``llr_s3_u``
   * - ``kb_cd_block``
     - 60,080
     - 8,393.4
     - 916.7
     - 81.7
     - 983.0
     - 37.5
     - 916.7
     - 906.1
     - 32
     - 0.5
     - ``tr_valid`` port to ``blk_valid``

``kb_cpr_dd`` now puts the carrier phase back on its decisions with a
phasor and one complex product, and this row replaces the bottom-up row,
which was measured with the CORDIC. The path from the phasor into the
product meets the clock with 1,237.2 ps. One lane of ``kb_cpr_derotate``
holds a ``kb_cpr_dd``, and there its phasor, product and slicer registers
have at least 1,279.3, 1,317.2 and 1,494.4 ps. The ``kb_cmul`` at 16 by 9
bits is the product of one lane of ``kb_ea_grad``, without the negation of
``x_im`` ahead of it and the or of the 2,048 saturation flags after it.

``kb_dm_pack`` now meets the clock at 128 lanes. Its worst path starts at
the ``in_payload`` port with the full input delay, takes the saturating
prefix of the pilot and training lanes and the pick of each payload symbol,
and ends in the first-stage register of the compacted LLRs. The netlist
names that register ``pack_dense_64``, because the 64QAM layout is the same
bits as ``pack_p1_llr``. One lane of
``kb_dm_llr`` stands for the 128 lanes, which share no logic but the format
and gain registers and their fan-out. Its worst path runs from the ``gain``
port, with the full input delay, through the product of the gain into the
scaled distance.

The worst path of ``kb_ea_center`` meets the clock by 14.0 ps only with
the full input delay of its ``taps_near`` port counted. In ``kb_ea`` that
port is driven from a register of ``kb_ea_cons``, which leaves
781.2 - 98.0 = 683.2 ps more. The one-lane runs of ``kb_cpr_score`` and
``kb_cpr_derotate`` do not hold the buffer trees by which the test angles
and the phase reach all 128 lanes, so those nets are untimed at full
fan-out. The same holds for the format and gain of ``kb_dm_llr``.

These runs of the round did not finish:

.. list-table::
   :header-rows: 1

   * - ``make synth`` entry
     - Time (s)
     - Peak
     - Result
   * - ``kb_fs_corr:SYMS_PER_CLK=128,LANE_W=7``, hierarchy kept, 10.5 GB
     - 222
     - 9.8
     - Memory limit reached in the generic technology mapping, which holds
       every module of the hierarchy at once
   * - ``kb_cpr_score:LANES=8``, speed script
     - 1,800
     -
     - Time limit of 30 minutes reached in the cell mapper
   * - ``kb_fs_inv:SYMS_PER_CLK=128,DELAY_W=9``
     - about 630
     -
     - Stopped by hand in the cell mapper at the end of the round
   * - ``kb_eq_fold``
     - 1,500
     -
     - Time limit of 25 minutes reached in synthesis
   * - ``kb_tr``, boxes ``kb_tr_detector``, ``kb_tr_farrow``,
       ``kb_tr_loop`` and ``kb_cmul``
     - 200
     - 0.8
     - Synthesized, not timed. The own logic of ``kb_tr`` is a single
       ``OR3x1`` cell, and the rest of its 144,206 cells are the box
       registers. The first timing update had not ended after 8 minutes
       and was stopped at the end of the round. The module has 57,461 port
       bits.

Runs that did not finish
~~~~~~~~~~~~~~~~~~~~~~~~

These entries ran under a limit of 5.5 GB, by these commands and by the
second command of Own logic with black boxes. The ``kb_fs_rot``,
``kb_fs_inv``, ``kb_dm_llr`` and ``kb_dm_pack`` rows were made before the
rewrites above::

   make synth SYNTH_UNITS="kb_ic_deskew kb_tr_farrow" SYN_MEMORY_KB=5500000 SYN_TIMEOUT=20m
   make synth SYNTH_UNITS="kb_tr_detector kb_dm_llr:LANES=128 kb_fs_rot:LANES=128,ELEM_W=24,SHIFT_W=9" SYN_MEMORY_KB=5500000 SYN_TIMEOUT=20m
   make synth SYNTH_UNITS="kb_dm_pack:LANES=128,LLR_W=8 kb_fs_inv:SYMS_PER_CLK=128,DELAY_W=9" SYN_MEMORY_KB=5500000
   make synth SYNTH_UNITS=kb_ic_deskew SYNTH_HIERARCHICAL=1 SYN_MEMORY_KB=5500000 SYN_TIMEOUT=20m

The time limit ends a run before ``time`` can record the peak of the
mapper, so no peak is given for those runs.

The second attempt on ``kb_ic_deskew`` keeps the hierarchy, so that the
flow could map each Lagrange interpolator on its own. It stopped in the same
step and at the same peak as the flat run. The slang frontend elaborates
every instance as a module of its own (``kb_cmul$kb_fft_twiddle.g_point[5].g_multiply.u_cmul``
in the twiddle run, for example), so no module is mapped once for all its
instances, and the generic technology mapping holds every module in memory
at once.

.. list-table::
   :header-rows: 1

   * - ``make synth`` entry
     - Time (s)
     - Peak
     - Result
   * - ``kb_ic_deskew``
     - 410
     - 4.9
     - Memory limit reached in the generic technology mapping
   * - ``kb_ic_deskew``, ``SYNTH_HIERARCHICAL=1``
     - 218
     - 4.9
     - Memory limit reached in the generic technology mapping, as in the
       flat run
   * - ``kb_cd_mult``, own logic with ``kb_cmul`` as boxes
     - 403
     - 1.0
     - Synthesized to 314 cells and 34.2 um^2 around its 1,024 boxes, but
       not timed. The first timing update ran for 15 minutes without a
       result and was stopped by hand. The module has 81,925 port bits,
       more than the earlier ``kb_ea_sing``, whose first timing update also
       stalled with 65,536
   * - ``kb_eq_ifft``, own logic with ``kb_fft`` as a box
     - 16
     - 0.4
     - Stopped in elaboration. The box of the 256-point ``kb_fft`` repeated
       its 8,202 input bits once per output bit, a vector of 67,207,188
       bits, past the frontend's limit of 16,777,216. ``syn/black_box.tcl``
       now repeats them only as often as the outputs need, and the run was
       queued again without getting a synthesis slot
   * - ``kb_tr_detector``
     - 199
     - 5.0
     - Memory limit reached in the generic technology mapping
   * - ``kb_tr_farrow``
     - 783
     - 5.0
     - Memory limit reached in the generic technology mapping
   * - ``kb_dm_llr:LANES=128``
     - 571
     - 4.3
     - Killed during elaboration when the machine ran short of memory
   * - ``kb_fs_rot:LANES=128,ELEM_W=24,SHIFT_W=9``
     - 1,200
     -
     - Time limit of 20 minutes reached in the cell mapper
   * - ``kb_fs_inv:SYMS_PER_CLK=128,DELAY_W=9``
     - 421
     -
     - Stopped by hand in the cell mapper, because it holds two
       ``kb_fs_rot``
   * - ``kb_dm_pack:LANES=128,LLR_W=8``
     - 1,800
     -
     - Time limit of 30 minutes reached in the cell mapper

Before their rewrite, ``kb_fs_rot`` and ``kb_dm_pack`` held the same
structure that stopped ``kb_fr_est``, a shift of a whole delay line by a
32-bit amount that is a lane count times the element width (``rot_buffer >> rot_amount`` over 27,648
bits, and ``pack_wide << (pack_fill * UNIT_W)`` over 24,576 bits).
``kb_dm_pack`` also ranked its payload lanes in a chain of 128 adders
(``pack_rank``) within one clock.

Frame synchronizer and frequency recovery
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The entries of ``kb_fs`` and ``kb_fr`` in ``syn/synth_large.txt`` cover
every instance of the two units at the large build. An instance is either
inside an entry or a box of its parent with an entry of its own, at the
parameters that the parent gives it. ``kb_fs_track``, ``kb_fs_frame``,
``kb_fs_lfsr`` and the two ``kb_fs_rot`` of the output rotation are inside
``kb_fs``, and ``kb_fr_recip`` is inside ``kb_fr``. The runs were made on
the current tree by these commands, each under a limit of 6.8 GB or less::

   make synth SYNTH_UNITS=kb_fs BLACK_BOX_MODULES="kb_fs_corr kb_fs_inv" SYN_MEMORY_KB=6800000 SYN_TIMEOUT=30m
   make synth SYNTH_UNITS="kb_fs_corr:SYMS_PER_CLK=128,CORR_LEN=32,TAG_WORD_W=12,LANE_W=7,METRIC_W=27" BLACK_BOX_MODULES="kb_fs_corr_chunk kb_fs_corr_lane" SYN_MEMORY_KB=5000000 SYN_TIMEOUT=30m
   make synth SYNTH_UNITS="kb_fs_corr_chunk:POSITIONS=32,CORR_LEN=32,D_W=10,METRIC_W=27 kb_fs_corr_lane:SYM_W=12,D_W=10,D_SHIFT=12" SYN_MEMORY_KB=3800000 SYN_TIMEOUT=30m
   make synth SYNTH_UNITS="kb_fs_inv:SYMS_PER_CLK=128,DELAY_W=9" BLACK_BOX_MODULES=kb_fs_rot SYN_MEMORY_KB=3994304 SYN_TIMEOUT=30m
   make synth SYNTH_UNITS="kb_fs_rot:LANES=128,ELEM_W=24,SHIFT_W=9" SYN_MEMORY_KB=3994304 SYN_TIMEOUT=30m
   make synth SYNTH_UNITS=kb_fr BLACK_BOX_MODULES="kb_fr_est kb_fr_fine kb_fr_nco kb_fr_derotate" SYN_MEMORY_KB=5000000 SYN_TIMEOUT=30m
   make synth SYNTH_UNITS="kb_fr_est:SYMS_PER_CLK=128,Z_W=13,ANGLE_W=24" BLACK_BOX_MODULES=kb_cmul SYN_MEMORY_KB=5042880 SYN_TIMEOUT=30m
   make synth SYNTH_UNITS="kb_fr_phasor kb_cmul:A_W=12,B_W=14,P_W=12,SHIFT=12 kb_cmul:A_W=13,B_W=14,P_W=18,SHIFT=5 kb_fr_nco" SYN_MEMORY_KB=3800000 SYN_TIMEOUT=30m
   make synth SYNTH_UNITS="kb_fr_fine:SYMS_PER_CLK=128,Z_W=13,ERR_W=24" SYN_MEMORY_KB=6800000 SYN_TIMEOUT=30m
   make synth SYNTH_UNITS="kb_fr_derotate:SYM_W=12,PHASOR_W=14,PHASOR_FRAC=12" SYN_MEMORY_KB=3800000 SYN_TIMEOUT=30m

These runs were made with the registered boxes of Own logic with black
boxes, before the timing models. Every run uses the speed script and meets
2,604 ps at both corners. The columns are those of the bottom-up runs, and
Box in is the latest arrival at a box input register on a path from a
register of the entry.

.. list-table::
   :header-rows: 1

   * - ``make synth`` entry
     - Cells
     - Area
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Input
     - Output
     - Box in
     - Time (s)
     - Peak
     - Worst path
   * - ``kb_fs``, boxes ``kb_fs_corr`` and ``kb_fs_inv``
     - 324,279
     - 45,823.5
     - 548.8
     - 67.2
     - 1,218.0
     - 30.8
     - 548.8
     - 269.9
     - 734.8
     - 1,377
     - 1.3
     - ``cfg_train_words`` port to ``out_ref_x`` of ``u_frame``
   * - ``kb_fs_corr``, large build parameters, boxes ``kb_fs_corr_chunk`` and ``kb_fs_corr_lane``
     - 197,391
     - 30,352.7
     - 748.8
     - 67.2
     - 1,304.5
     - 30.8
     - 748.8
     - 98.0
     - 103.3
     - 1,077
     - 1.5
     - ``cfg_fs_thresh`` port to ``corr_thr_s7``
   * - ``kb_fs_corr_chunk:POSITIONS=32,CORR_LEN=32,D_W=10,METRIC_W=27``
     - 226,287
     - 29,476.0
     - 519.8
     - 73.8
     - 1,204.2
     - 36.7
     - 519.8
     - 98.0
     -
     - 1,515
     - 1.4
     - ``in_window`` port to ``corr_group_s3``
   * - ``kb_fs_corr_lane:SYM_W=12,D_W=10,D_SHIFT=12``
     - 6,828
     - 816.7
     - 667.4
     - 102.4
     - 1,270.1
     - 50.3
     - 667.4
     - 98.0
     -
     - 74
     - 0.3
     - ``in_old`` port to the partial product register of its ``kb_cmul``
   * - ``kb_fs_inv:SYMS_PER_CLK=128,DELAY_W=9``, box ``kb_fs_rot``
     - 25,583
     - 2,485.5
     - 1,421.9
     - 73.8
     - 1,630.8
     - 36.7
     - 1,421.9
     - 98.0
     - 99.3
     - 155
     - 0.5
     - ``cpr_dd_x`` port to the ``in_data`` box input of ``u_rot_x``
   * - ``kb_fs_rot:LANES=128,ELEM_W=24,SHIFT_W=9``
     - 117,724
     - 14,469.6
     - 1,047.6
     - 96.2
     - 1,448.1
     - 47.4
     - 1,047.6
     - 103.1
     -
     - 560
     - 0.6
     - ``in_delay`` port to ``out_data``
   * - ``kb_fr``, boxes ``kb_fr_est``, ``kb_fr_fine``, ``kb_fr_nco`` and ``kb_fr_derotate``
     - 157,159
     - 37,097.2
     - 1,255.8
     - 67.2
     - 1,663.1
     - 30.8
     - 1,484.8
     - 136.5
     - 549.7
     - 619
     - 1.0
     - ``recip`` of ``u_recip`` to ``fr_long_step``
   * - ``kb_fr_est:SYMS_PER_CLK=128,Z_W=13,ANGLE_W=24``, box ``kb_cmul``
     - 270,409
     - 31,272.5
     - 503.1
     - 67.2
     - 1,190.5
     - 30.8
     - 503.1
     - 102.7
     -
     - 1,338
     - 1.2
     - ``neg_y`` port to ``est_word_im_s4``
   * - ``kb_cmul:A_W=13,B_W=14,P_W=18,SHIFT=5``
     - 6,028
     - 725.1
     - 796.3
     - 104.5
     - 1,327.9
     - 51.9
     - 796.3
     - 98.0
     -
     - 54
     - 0.3
     - ``b_re`` port to ``cmul_s1_ir``
   * - ``kb_fr_fine:SYMS_PER_CLK=128,Z_W=13,ERR_W=24``
     - 100,736
     - 12,265.4
     - 344.6
     - 67.2
     - 1,125.3
     - 30.8
     - 344.6
     - 123.7
     -
     - 656
     - 0.5
     - ``neg_y`` port to ``err_im``
   * - ``kb_fr_nco``
     - 40,510
     - 6,395.6
     - 772.2
     - 75.0
     - 1,322.7
     - 37.2
     - 772.2
     - 268.8
     -
     - 195
     - 0.4
     - ``freq`` port to ``nco_low_s1``
   * - ``kb_fr_derotate:SYM_W=12,PHASOR_W=14,PHASOR_FRAC=12``
     - 14,456
     - 1,722.8
     - 429.0
     - 75.0
     - 1,153.9
     - 37.2
     - 429.0
     - 98.0
     -
     - 136
     - 0.3
     - ``neg_x`` port to the partial product register of ``u_rot_x``

A path across a box boundary meets the clock when its Box in arrival plus
the port to register time of the boxed module stays within 2,604 ps. That
time is 2,604 ps less the input delay and the input slack of the module's
own run, which bounds every port of the module. The sums are:

.. list-table::
   :header-rows: 1

   * - Boundary
     - Box in
     - Port to register
     - Sum
   * - ``kb_fs`` into ``kb_fs_corr``
     - 734.8
     - 1,074.0
     - 1,808.8
   * - ``kb_fs`` into ``kb_fs_inv``, then into ``kb_fs_rot``
     - 734.8
     - 400.9 and 775.2
     - 1,910.9
   * - ``kb_fs_inv`` into ``kb_fs_rot``
     - 99.3
     - 775.2
     - 874.5
   * - ``kb_fs_corr`` into ``kb_fs_corr_chunk``
     - 103.3
     - 1,303.0
     - 1,406.3
   * - ``kb_fs_corr`` into ``kb_fs_corr_lane``
     - 103.3
     - 1,155.4
     - 1,258.7
   * - ``kb_fr`` into ``kb_fr_derotate``
     - 549.7
     - 1,393.8
     - 1,943.5
   * - ``kb_fr`` into ``kb_fr_fine``
     - 549.7
     - 1,478.2
     - 2,027.9
   * - ``kb_fr`` into ``kb_fr_est``
     - 549.7
     - 1,319.7
     - 1,869.4
   * - ``kb_fr`` into ``kb_fr_nco``
     - 549.7
     - 1,050.6
     - 1,600.3

A box input driven from a port of the entry passes no logic of the entry,
so the boxed module's own run times that path with the full input delay.
These are the data inputs of the ``kb_fs_corr_lane`` boxes and the
threshold of the two ``kb_fs_corr`` boxes. The latest arrival at a box
input from a port of ``kb_fr``, 913.0 ps from ``seq_fr_en`` to the clear of
``kb_fr_est``, comes to at most 2,064.5 ps with the 1,151.5 ps that
``kb_fr_est`` allows from any port.

``kb_fs_inv`` as a whole, with its two ``kb_fs_rot``, reached the time
limit of 30 minutes in technology mapping (1,801 s, ``make synth
SYNTH_UNITS="kb_fs_inv:SYMS_PER_CLK=128,DELAY_W=9" SYN_MEMORY_KB=5042880``),
so its rotations are boxes and ``kb_fs_rot`` has an entry of its own. The
runs of ``kb_fr_phasor`` and of the 12 by 14 bit ``kb_cmul`` in the command
of ``kb_fr_nco`` repeat their rows of Bottom-up runs. Both modules are
inside ``kb_fr_derotate``.

In ``kb_fr_est`` the imaginary parts enter the delay line negated and one
bit wider, and the partner reaches the products without a negation after
the lane multiplexer. Before that change the same command met the clock of
the entry by 671.3 ps, but the latest box input arrival from a register was
1,629.6 ps, from the partner offset ``est_amount`` through the nine
multiplexer levels and the negation into ``b_im`` of ``g_lane[1].u_prod_x``.
With the 1,026.5 ps of ``kb_cmul`` that path came to 2,656.1 ps, 52.1 ps
past the clock. After it, the entry meets its own clock by 503.1 ps, and
its run prints no Box in figure from a register, because the worst path
into every box input of the products starts at the ``in_x`` port. That
arrival is 1,656.8 ps with the full input delay. In ``kb_fr`` the port is
driven from the register ``fr_z_x``, which brings the path to
1,656.8 - 781.2 + 98.0 + 1,026.5 = 2,000.1 ps. The register path from
``est_amount`` is timed through the ``kb_cmul`` model by the table run
below.

Input conditioner and timing recovery
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``kb_ic`` and ``kb_tr`` are synthesized as the entries of
``syn/synth_large.txt``. Each unit runs as its own logic with its children
as boxes. The arithmetic that a child repeats for every sample, bin or lane
is a module of its own, which the child holds as boxes and which is run
once at the parameters of its instances:

- ``kb_ic_fir4``, the four weighted taps of a group of samples of
  ``kb_ic_deskew`` and of ``kb_tr_farrow``, one sixteenth of the lane in
  each instance
- ``kb_ic_pol_sample``, the AGC gain, Gram-Schmidt correction and power
  terms of one sample of ``kb_ic_pol``
- ``kb_tr_slope_bank``, the 8-block sums and held copy of one tone pair
- ``kb_tr_slope_lane``, the determinant and neighbour product of one bin of
  a group

The detector holds its complex products and its tone sums as boxes, and
``kb_ic_pol`` its power sums. Every register stays on its clock, so the
ports and the latency of each module are unchanged, and the ``ic`` and
``tr`` unit tests pass.

The runs below were made one entry at a time before the tables were run by
``make synth``, with ``SYN_MEMORY_KB`` at 3,900,000 (6,800,000 for the
detector and ``kb_ic_pol``). ``kb_ic_pol`` and the detector were run with
the former boxes of ``syn/black_box.tcl``, which registered every port bit
of the child, so their figures are of the own logic between registers. The
commands were::

   make synth SYNTH_UNITS="kb_ic_dc:SYMS_PER_CLK=128,DSK_W=13,DC_W=14 kb_ic_sum:COUNT=256,IN_W=24,OUT_W=32 kb_cmul:A_W=16,B_W=17,P_W=24,SHIFT=12 kb_cmul:A_W=18,B_W=18,P_W=32,SHIFT=4 kb_tr_loop:SYMS_PER_CLK=128,DET_W=33,ERR_W=16,MU_WIDTH=16,SYNTH_WIDTH=24"
   make synth SYNTH_UNITS="kb_ic_fir4:TAP_W=8,OUT_W=13,ROUND_SHIFT=10 kb_ic_fir4:TAP_W=12,OUT_W=12,ROUND_SHIFT=14 kb_ic_pol_sample:DC_W=14,GAIN_W=18,AGC_W=16,AGC_SHIFT=8,GS_W=18,OUT_W=12,I_SHIFT=3,Q_SHIFT=18 kb_tr_slope_lane:SUM_W=27,DET_W=28,DET_SHIFT=6,OUT_W=32,NB_SHIFT=24"
   make synth SYNTH_UNITS="kb_tr_slope_lane:SUM_W=27,DET_W=28,DET_SHIFT=6,OUT_W=32,NB_SHIFT=24" SYN_CORES=1
   make synth SYNTH_UNITS="kb_ic_fir4:COUNT=16,TAP_W=8,OUT_W=13,ROUND_SHIFT=10 kb_ic_fir4:COUNT=16,TAP_W=12,OUT_W=12,ROUND_SHIFT=14" SYN_CORES=1
   make synth SYNTH_UNITS="kb_ic_pol:SYMS_PER_CLK=128,DC_W=14,OUT_W=12" BLACK_BOX_MODULES="kb_ic_pol_sample kb_ic_sum"
   make synth SYNTH_UNITS="kb_tr_detector:SYMS_PER_CLK=128,BIN_W=16,DET_W=33,ERR_W=16,PROD_W=24" BLACK_BOX_MODULES="kb_cmul kb_ic_sum"

The columns are those of the bottom-up runs, without the input and output
columns. The second command also ran ``kb_ic_fir4`` at one sample, before
it took a group, and those two rows are left out.

.. list-table::
   :header-rows: 1

   * - ``make synth`` entry
     - Cells
     - Area
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Time (s)
     - Peak
     - Worst path
   * - ``kb_ic_dc``
     - 37,456
     - 6,113.9
     - 572.3
     - 67.2
     - 1,228.4
     - 30.8
     - 204
     - 0.4
     - ``shift`` port to ``dc_acc``
   * - ``kb_ic_sum``, 256 inputs of 24 bits
     - 34,335
     - 4,860.1
     - 551.1
     - 112.8
     - 1,222.7
     - 55.1
     - 222
     - 0.4
     - ``din`` port to a first-level sum
   * - ``kb_cmul``, 16 x 17 bits, shift 12
     - 8,087
     - 984.9
     - 420.2
     - 107.8
     - 1,155.3
     - 53.1
     - 76
     - 0.3
     - ``a_re`` port to ``cmul_s1_rr``
   * - ``kb_cmul``, 18 x 18 bits, shift 4
     - 9,426
     - 1,147.9
     - 534.9
     - 161.2
     - 1,211.0
     - 79.4
     - 101
     - 0.3
     - ``b_re`` port to ``cmul_s1_ir``
   * - ``kb_tr_loop``
     - 6,993
     - 832.5
     - 317.7
     - 79.4
     - 1,104.1
     - 37.3
     - 79
     - 0.3
     - ``cfg_acq_en`` port to ``farrow_mu``
   * - ``kb_ic_fir4``, 16 samples of 8-bit taps
     - 57,740
     - 7,054.7
     - 506.8
     - 132.9
     - 1,185.3
     - 64.6
     - 358
     - 0.4
     - ``taps`` port to ``fir_prod_1``
   * - ``kb_ic_fir4``, 16 samples of 12-bit taps
     - 84,712
     - 10,414.9
     - 415.0
     - 131.7
     - 1,151.7
     - 64.1
     - 578
     - 0.5
     - ``taps`` port to ``fir_prod_2``
   * - ``kb_ic_pol_sample``
     - 10,273
     - 1,234.3
     - 500.0
     - 75.0
     - 1,191.6
     - 37.2
     - 113
     - 0.3
     - ``gain`` port to the AGC register ``pol_s1_i``
   * - ``kb_tr_slope_lane``, first version
     - 58,001
     - 7,105.9
     - -132.2
     - 115.5
     - 890.4
     - 55.7
     - 470
     - 0.4
     - ``prev_re`` port to ``rr_q`` (missed)
   * - ``kb_tr_slope_lane``
     - 59,588
     - 7,265.0
     - 89.7
     - 102.2
     - 997.4
     - 46.6
     - 536
     - 0.4
     - ``cross_ir_q`` to the ``det_next_im`` port
   * - ``kb_ic_pol``, registered boxes
     - 7,904
     - 952.5
     - 334.6
     - 67.2
     - 1,117.2
     - 30.8
     - 451
     - 0.8
     - ``gs_shift`` port to ``pol_k_acc``

The first version of ``kb_tr_slope_lane`` took the lower neighbour's
determinant at a port, so the 28 x 28 product started with the full input
delay and missed by 132.2 ps. Its saturation flags also reached the output
1,926.1 ps after the clock, past the output delay. Each lane now registers
its lower neighbour from the value that the neighbour's own register takes
(the first lane from the last determinant of the group before), and adds
the rounding half in the same sum as the products. The values are the same
on every clock. The lane then meets the clock by 89.7 ps, on the
determinant that leaves for the next lane's register with the output delay
counted, and its held inputs reach the products with 149.1 ps to spare.

The worst path of ``kb_ic_pol`` runs from the ``gs_shift`` port, with its
input delay, through the shift of the correlation step into the loop state
``pol_k_acc``. The latest arrival at a box input was 1,038.1 ps, from
``pol_k_acc`` into the ``k`` input of the first sample.

``kb_tr_detector`` with the former boxes synthesized in 1,481 s, to 21,287
cells (2,595.8 um^2) of its own logic beside 1,026 product boxes and 8 sum
boxes, but its timing did not finish. The first timing update did not
return within the 30 minutes of the run, nor within the 25 minutes of a
second run that only loaded the design and asked for the worst slack. Most
of that synthesis time went to mapping the boxes one module at a time.

The whole table of the two units, children first, was queued with the
model boxes by
``make synth SYNTH_TABLE=<the kb_ic, kb_tr and kb_cmul lines> SYN_JOBS=2
SYN_MEMORY_KB=6800000`` and had not started when the round ended. The
entries of ``kb_ic``, ``kb_tr``, ``kb_ic_deskew``, ``kb_tr_farrow``,
``kb_tr_slope`` and ``kb_tr_slope_bank`` have no figure yet.

Coverage of the large build
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table lists, per unit, what has a timed figure at the large build in
this chapter and what was not run. An entry marked "no synthesis slot" was
queued for the machine's shared synthesis slots and had not started when
the round ended.

.. list-table::
   :header-rows: 1

   * - Unit
     - Timed
     - Not finished
     - Not run
   * - ``kb_ctl``
     - whole unit, ``kb_ctl_seq``, ``kb_ctl_scan``
     -
     -
   * - ``kb_ic``
     - ``kb_ic_dc``, ``kb_ic_sum`` (256 inputs), ``kb_ic_fir4`` (16
       samples), ``kb_ic_pol_sample``, ``kb_ic_pol`` own logic (registered
       boxes)
     -
     - ``kb_ic_deskew`` own logic, own logic of the unit (queued)
   * - ``kb_tr``
     - ``kb_tr_loop``, both ``kb_cmul`` of the detector, ``kb_ic_sum`` (the
       tone sums), ``kb_ic_fir4`` (16 samples of 12 bits),
       ``kb_tr_slope_lane``
     - ``kb_tr_detector`` own logic (registered boxes, timing stalled)
     - ``kb_tr_farrow`` and ``kb_tr_slope`` own logic,
       ``kb_tr_slope_bank``, own logic of the unit (queued)
   * - ``kb_cd``
     - ``kb_cd_coef``, ``kb_cd_block``, ``kb_cmul`` of ``kb_cd_mult``
     - ``kb_cd_mult`` own logic (timing stalled)
     - own logic (no synthesis slot), whole unit
   * - ``kb_fft`` (512 points)
     - the twiddle stage after the second butterfly (own logic and its
       ``kb_cmul``), whose 380 products are the most of the four twiddle
       stages
     -
     - the butterfly stages at 512 points (no synthesis slot; the first
       butterfly at 256 points is timed)
   * - ``kb_eq``
     - ``kb_cmul`` of ``kb_eq_bfly``
     - ``kb_eq_ifft`` own logic, ``kb_eq_fold`` (time limit)
     - own logic (no synthesis slot), whole unit
   * - ``kb_ea``
     - ``kb_ea_sing``, ``kb_ea_pmd``, ``kb_ea_dd``, ``kb_ea_err``,
       ``kb_ea_center``, ``kb_ea_coef_bin``, ``kb_ea_pow_sq``, the
       ``kb_cmul`` of one ``kb_ea_grad`` lane (Equalizer adaptation)
     - ``kb_ea_xdly`` (timing at the time limit)
     - own logic, ``kb_ea_coef``, ``kb_ea_grad``, ``kb_ea_cons``,
       ``kb_ea_etx`` and ``kb_ea_pow`` with their boxes (no synthesis slot)
   * - ``kb_fs``
     - own logic with ``kb_fs_track``, ``kb_fs_frame``, ``kb_fs_lfsr`` and
       two ``kb_fs_rot``, ``kb_fs_corr`` own logic, ``kb_fs_corr_chunk``,
       ``kb_fs_corr_lane``, ``kb_fs_inv`` own logic,
       ``kb_fs_rot``
     - ``kb_fs_inv`` whole (time limit), whole unit
     -
   * - ``kb_fr``
     - own logic with ``kb_fr_recip``, ``kb_fr_est`` own logic,
       ``kb_fr_fine``, ``kb_fr_nco``, ``kb_fr_derotate``, ``kb_cmul`` of
       ``kb_fr_est``
     - whole unit
     -
   * - ``kb_cpr``
     - ``kb_cpr_search`` with its lanes, slots and winners as boxes,
       ``kb_cpr_score_lane``, ``kb_cpr_window_slot``, ``kb_cpr_winner``,
       ``kb_cpr_coef``, ``kb_cpr_unwrap``, ``kb_cpr_dd``, the ``kb_cmul``
       of the derotator and the ``kb_cordic`` of the anchor
     - own logic with the front delay lines inside (time limit)
     - own logic with its present boxes, which holds ``kb_cpr_anchor``,
       ``kb_cpr_slip_buf``, ``kb_cpr_angles``, ``kb_cpr_turn`` and the rest
       of ``kb_cpr_derotate``, and ``kb_cpr_delay`` (no synthesis slot)
   * - ``kb_dm``
     - own logic with ``kb_dm_snr``, its lanes and packer as boxes,
       ``kb_dm_llr_lane``, and ``kb_dm_pack`` whole at 128 lanes in the
       earlier round (Rewritten modules)
     - ``kb_dm_pack`` whole at 128 lanes in this round (time limit)
     - ``kb_dm_pack`` with its merge slices as boxes, ``kb_dm_pack_merge``
       (no synthesis slot)

No run has a negative slack, and no register stage was added, so no loop
latency changed.

Equalizer adaptation
~~~~~~~~~~~~~~~~~~~~

``kb_ea`` is taken through the large build as the entries of
``syn/synth_large.txt``. The unit itself is timed as its own logic with
every submodule boxed, and each submodule is an entry at the parameters
that ``kb_ea`` gives it. ``kb_ea_grad``, ``kb_ea_coef``, ``kb_ea_pow``,
``kb_ea_etx`` and ``kb_ea_cons`` box their products, bins, squarers and
transforms in turn. ``kb_ea_center``, ``kb_ea_sing``, ``kb_ea_pmd``,
``kb_ea_dd``, ``kb_ea_xdly`` and ``kb_ea_err`` are synthesized whole.

Three modules were split so that the large build and the small-build
layouts can hold them. None of the splits moves a register across a clock
or changes a value at a port.

.. list-table::
   :header-rows: 1

   * - Module
     - New submodule
     - Reason
   * - ``kb_ea_coef``
     - ``kb_ea_coef_bin``, the four sets of W and V of one bin with their
       update, the mirror of a reseed and the clip flag
     - The 4,096 tap words of the large build, each with its own shifts,
       adds and clips, formed one flat module of several million cells
   * - ``kb_ea_center``
     - ``kb_ea_center_tap``, the energy of one tap and its register
     - The 64 squares of the 32 taps take about 129,000 cells
   * - ``kb_ea_sing``
     - ``kb_ea_sing_det`` and ``kb_ea_sing_norm``, the determinant and
       the half squared norm of the selected bin with their registers
     - The 16 products of the second stage take most of the 43,000 cells

The bins share one module with no parameter that differs between them. The
seed of a bin comes in on a port, and each word is stored as the xor of its
value and its seed, so that the register resets to zero and the word to its
seed. The clip flag of each bin is registered inside the bin, and
``kb_ea_coef`` drives ``sat`` from the or of those registers. The first run
of the bin, with the flag left unregistered, missed setup by 497.4 ps on the
path from the ``shift_nu`` port through the update to the flag port, where
both port delays applied. The unit tests of the changed modules (``ea_rate``,
``ea_split``, ``ea_cons``, ``ea_center``, ``ea_sing``) pass.

The entries below were run by these commands, under a limit of 6.8 GB and
30 minutes each::

   make synth SYNTH_UNITS="kb_ea_dd:SYMS_PER_CLK=128,ERR_W=16,ERR_FRAC=11,AW=7,RETURN=40 kb_ea_err:ERR_W=16,ERR_FRAC=11 kb_ea_pow_sq:ERR_W=16,ERR_FRAC=11,POW_W=12,POW_FRAC=8 kb_cmul:A_W=16,B_W=9,P_W=24,SHIFT=0 kb_ea_sing kb_ea_pmd kb_ea_xdly:SYMS_PER_CLK=128,XD_W=8,XD_SHIFT=6,AW=7 kb_ea_center" SYN_MEMORY_KB=6800000
   make synth SYNTH_UNITS="kb_ea_coef_bin:GRAD_W=24" SYN_MEMORY_KB=3000000

The columns are those of the bottom-up runs. Every figure was taken on the
current tree, and every entry in the table meets 2,604 ps at both corners.

.. list-table::
   :header-rows: 1

   * - ``make synth`` entry
     - Cells
     - Area
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Input
     - Output
     - Time (s)
     - Peak
     - Worst path
   * - ``kb_ea_dd:SYMS_PER_CLK=128,ERR_W=16,ERR_FRAC=11,AW=7,RETURN=40``
     - 37,263
     - 30,966.3
     - 559.0
     - 65.0
     - 812.5
     - 5.8
     - 559.0
     - 1,263.8
     - 126
     - 0.4
     - ``dd_x`` port to ``out_x``
   * - ``kb_ea_err:ERR_W=16,ERR_FRAC=11``
     - 4,690
     - 578.8
     - 662.1
     - 73.8
     - 1,272.4
     - 36.7
     - 662.1
     - 98.0
     - 43
     - 0.3
     - ``sym`` port to ``ea_err_sq_im_s1``
   * - ``kb_ea_pow_sq:ERR_W=16,ERR_FRAC=11,POW_W=12,POW_FRAC=8``
     - 1,238
     - 144.7
     - 778.8
     - 156.9
     - 1,321.7
     - 143.1
     - 778.8
     - 98.0
     - 21
     - 0.3
     - ``in_err`` port to ``out_sq``
   * - ``kb_cmul:A_W=16,B_W=9,P_W=24,SHIFT=0``
     - 4,214
     - 520.1
     - 879.0
     - 111.3
     - 1,371.2
     - 54.5
     - 879.0
     - 98.0
     - 40
     - 0.3
     - ``b_im`` port to ``cmul_s1_ri``
   * - ``kb_ea_sing``
     - 43,320
     - 5,110.3
     - 368.1
     - 67.2
     - 1,413.5
     - 30.8
     - 966.1
     - 89.1
     - 315
     - 0.4
     - tap register ``xy_re`` to ``u_det.det_im``
   * - ``kb_ea_pmd``
     - 59,197
     - 7,804.3
     - 756.3
     - 70.1
     - 1,638.8
     - 31.1
     - 1,436.4
     - 103.7
     - 269
     - 0.4
     - ``ea_pmd_count`` to ``ea_pmd_root``
   * - ``kb_ea_center``
     - 128,949
     - 14,985.9
     - 51.4
     - 67.2
     - 981.1
     - 30.8
     - 51.4
     - 787.4
     - 1,053
     - 0.6
     - ``taps_near`` port to ``g_tap[16].u_tap.energy``
   * - ``kb_ea_coef_bin:GRAD_W=24``
     - 18,398
     - 2,073.5
     - 132.3
     - 79.2
     - 994.1
     - 37.2
     - 132.3
     - 875.5
     - 134
     - 0.3
     - ``shift_mu`` port to ``ea_coef_w_seed_xor``

``kb_ea_center`` meets the clock by 51.4 ps on the path from its
``taps_near`` port, with the full input delay, through the square of one tap.
In ``kb_ea`` that port is driven from a register of ``kb_ea_cons``.
``kb_ea_xdly`` synthesized to 65,767 cells and 77,552.2 um^2, of which 256
``fakeregfile_128x64`` macros take 70,400 um^2, in 737 s at a peak of
1.3 GB. Its timing run reached the limit of 30 minutes without a figure.
Timing time grows with the ports and macros of an entry far faster than
with its cells. ``kb_ea_sing`` and ``kb_ea_pmd``, with about 1,000 ports,
were timed in 21 s, and ``kb_ea_dd``, with 20,492 ports and 97 macros, in
231 s. ``kb_ea_xdly`` has 49,163 ports and 256 macros.

A timing run of the ``kb_ea_xdly`` netlist was repeated by hand in
OpenROAD with one thread. With only the clock defined, the first timing
update took 7.7 s, and the slack of one port took 12 ms, so the loop of
``syn/slack.tcl`` over the input ports would take about 400 s for its
32,778 inputs. With ``syn/constraint.sdc``, which adds the input and output
delays of every port, the first timing update had not ended after 15
minutes. The time of that update grows about as the square of the port
count, so an entry with many ports does not finish its timing within the
limit, whatever its cell count. A fix belongs in the SDC or in the slack
script, and none has been made.

The entries below had not run when the round ended. Their ports make it
likely that their timing stops at the limit as ``kb_ea_xdly`` did, until
the port delays are timed faster. The leaf entries above hold no box, so
their figures stand under the timing models that boxes now use.

.. list-table::
   :header-rows: 1

   * - ``make synth`` entry
     - Boxes
     - Ports
   * - ``kb_ea``
     - every submodule
     - about 111,000
   * - ``kb_ea_coef:SYMS_PER_CLK=128,GRAD_W=24,GRAD_ALIGN=6,GEN_W=4,SEED_HOLD=63``
     - ``kb_ea_coef_bin``
     - about 197,000
   * - ``kb_ea_grad:SYMS_PER_CLK=128,ERR_W=16,XD_W=8,GRAD_W=24``
     - ``kb_cmul``
     - about 131,000
   * - ``kb_ea_cons:SYMS_PER_CLK=128,GEN_W=4``
     - ``kb_fft``
     - about 34,000
   * - ``kb_ea_etx:SYMS_PER_CLK=128,ERR_W=16,TAG_AW=7``
     - ``kb_fft``
     - about 24,600
   * - ``kb_ea_pow:SYMS_PER_CLK=128,ERR_W=16,ERR_FRAC=11``
     - ``kb_ea_pow_sq``
     - about 8,200

The kb_ea rows of ``syn/synth_large.txt`` were queued as one table run,
children first, with ``SYNTH_TABLE`` set to a file of those rows alone and
``SYN_JOBS=1``. Without models of the two transforms, ``kb_ea_etx`` and
``kb_ea_cons`` stop before synthesis in such a run, and ``kb_ea`` with them.

The two transforms are boxed at the parameters that ``kb_ea`` gives them
(``kb_fft:NPTS=256,W=16,INVERSE=0`` twice in ``kb_ea_etx`` and
``kb_fft:NPTS=512,W=16,INVERSE=0`` in ``kb_ea_cons``), and their own entries
are those of the transform engine.

Earlier runs
~~~~~~~~~~~~

The runs below predate the current tree. Only ``kb_ea_sing`` has been run
again, in the table above, and where an entry appears twice below, the later
row is the later run.

.. list-table::
   :header-rows: 1

   * - ``make synth`` entry
     - Build
     - Mapping
     - Cells
     - Area
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Time (s)
     - Result
   * - ``kb_ctl``
     - S = 128
     - speed
     - 26,955
     - 3,985.4
     - 271.9
     - 67.2
     - 755.7
     - 30.8
     - 57
     - Met. The raw setup slack is -6,066.1 on ``core_rst_n``. The crossing
       bounds are met with at least 2,448.2 ps (slow) and 2,535.7 ps (fast)
   * - ``kb_dm``
     - S = 128
     - speed
     -
     -
     -
     -
     -
     -
     - 378
     - Not finished. Killed by the operating system during elaboration, when the machine ran out of memory at 7.4 GB
   * - ``kb_ic``
     - S = 128
     - speed
     -
     -
     -
     -
     -
     -
     - 545
     - Not finished. Memory limit reached in technology mapping, at 8.8 GB
   * - ``kb_tr``
     - S = 128
     - speed
     -
     -
     -
     -
     -
     -
     - 564
     - Not finished. Memory limit reached in technology mapping, at 9.0 GB
   * - ``kb_fs``
     - S = 128
     - speed
     -
     -
     -
     -
     -
     -
     - 612
     - Not finished. Memory limit reached in technology mapping, at 9.2 GB
   * - ``kb_fr``
     - S = 128
     - speed
     -
     -
     -
     -
     -
     -
     - 133
     - Not finished. The flow refused two inferred memories over 4,096 bits (``fr_nco_x_pipe`` and ``fr_nco_y_pipe``)
   * - ``kb_ic_dc``
     - S = 128
     - speed
     - 37,456
     - 6,113.9
     - 572.3
     - 67.2
     - 1,228.4
     - 30.8
     - 171
     - Met
   * - ``kb_ic_pol``
     - S = 128
     - speed
     -
     -
     -
     -
     -
     -
     - 198
     - Not finished. Killed by the operating system when the machine ran out of memory, at 8.1 GB
   * - ``kb_cpr_window:LANES=128,LOG2_LANES=7``
     - S = 128
     - speed
     -
     -
     -
     -
     -
     -
     - 30
     - Not finished. Elaboration stopped at the frontend's loop unrolling limit of 4,000
   * - ``kb_ea_pow``
     - S = 128
     - speed
     -
     -
     -
     -
     -
     -
     - 1,620
     - Not finished. Stopped by hand in technology mapping
   * - ``kb_ic_sum:COUNT=256,IN_W=24,OUT_W=32``
     - S = 128
     - area
     - 78,775
     - 8,629.3
     - 1,349.0
     - 108.8
     - 1,595.1
     - 54.2
     - 69
     - Met
   * - ``kb_fr_est``
     - S = 128
     - area
     -
     -
     -
     -
     -
     -
     - 2,400
     - Not finished. Time limit reached in technology mapping
   * - ``kb_ea_sing``
     - S = 128
     - area
     - 39,242
     - 4,675.3
     -
     -
     -
     -
     - 78
     - Synthesized, timing not finished. The first timing update ran for 7 minutes without a result and was stopped by hand
   * - ``kb_fr_fine``
     - S = 128
     - area
     - 129,851
     - 14,623.5
     - 725.0
     - 67.2
     - 1,291.8
     - 30.8
     - 191
     - Met
   * - ``kb_cpr_window:LANES=128,LOG2_LANES=7``
     - S = 128
     - area
     -
     -
     -
     -
     -
     -
     - 958
     - Not finished. Memory limit reached in technology mapping, at 7.4 GB
   * - ``kb_ea_pow``
     - S = 128
     - area
     -
     -
     -
     -
     -
     -
     - 739
     - Not finished. The mapper stopped on signal 11 at the memory limit, at 8.0 GB
   * - ``kb_dm_snr:LANES=128``
     - S = 128
     - speed
     - 66,469
     - 7,633.8
     - -3,048.5
     - 72.7
     - -509.2
     - 31.3
     - 492
     - Failed. 34 endpoints miss setup at the slow corner
   * - ``kb_fr``
     - S = 128
     - area
     -
     -
     -
     -
     -
     -
     - 416
     - Not finished. Memory limit reached in technology mapping, at 7.2 GB,
       after the flow's memory check had passed
   * - ``kb_fs_corr:SYMS_PER_CLK=128,LANE_W=7``
     - S = 128
     - area
     -
     -
     -
     -
     -
     -
     - 182
     - Not finished. Memory limit reached in technology mapping, at 6.7 GB
   * - ``kb_ea_sing``
     - S = 128
     - area
     - 39,242
     - 4,675.3
     -
     -
     -
     -
     - 103
     - Synthesized, timing not finished. The timing run reached its limit of
       15 minutes in the first timing update
   * - ``kb_dm_snr:LANES=128``
     - S = 128
     - speed
     - 64,022
     - 7,915.8
     - 949.4
     - 67.2
     - 1,412.7
     - 30.8
     - 326
     - Met, with the pilot counts and the noise sum in register trees


The worst data path of each run that met timing is listed below.

.. list-table::
   :header-rows: 1

   * - Run
     - Start point
     - End point
     - Logic between
     - Setup WC
   * - ``kb_ctl``
     - ``paddr[2]`` input port
     - ``pslverr`` output port
     - Address decode and field range checks of the APB completer, 7
       buffers and 14 gates
     - 271.9
   * - ``kb_ic_dc``
     - ``shift`` input port
     - ``dc_acc``
     - Arithmetic shift of the block sum by ``shift``, accumulator add and saturation
     - 572.3
   * - ``kb_fr_fine``
     - ``neg_y`` input port
     - ``err_im``
     - Sign turn of the inverted polarization and the four-level sum over
       16 pilot products
     - 725.0
   * - ``kb_ic_sum`` (256 inputs)
     - ``din`` input port
     - ``g_level[0].g_group[61].sum_q``
     - One four-input add of the first tree level
     - 1,349.0
   * - ``kb_dm_snr:LANES=128``
     - ``in_tag`` input port
     - ``snr_s1_ref``
     - Pick of the first pilot among 16 lanes, a priority chain of 16
       and-or gates
     - 949.4

In ``kb_ctl`` the raw setup slack is -6,066.1 ps, on the path from the
reset synchronizer ``u_core_rst`` through one unbuffered net of the whole
core domain to the ``core_rst_n`` port. The flow buffers that net during
placement, which is why the data figure leaves it out. The slacks of the
paths that start at a port include its input delay (781.2 ps on ``clk``,
900 ps on ``pclk``). The worst ``clk`` path of ``kb_ctl`` has 412.1 ps,
into the tone sum of the sequencer (``u_seq.tone_sum_q``).

``kb_ctl`` was run on the present tree, with the crossing bounds and
``pclk`` at 3,000 ps. The runs of
``kb_ic`` and ``kb_ic_pol`` predate the change of ``kb_ic_pol`` that keeps
more fraction bits in the conditioner loop registers.

Two earlier runs of ``kb_ea_sing`` synthesized 39,242 cells but stalled in
their first timing update. The module then took all 65,536 bits of the
equalizer taps as ports and read 1,024 of them. It now takes the 32 taps of
its eight bins alone, and registers the square of the threshold and its
product with the norm sum before the compare. Its current run finishes in
the time given above.

The reduction trees of ``kb_ic`` (the power sums of ``kb_ic_pol``) and of
``kb_tr`` (the tone sums of ``kb_tr_detector``) are both instances of
``kb_ic_sum`` with 256 inputs of 24 bits and a 32-bit sum. The
``kb_ic_sum`` run above therefore stands for both, and they were not run
again.

Failing data paths
------------------

The first run of ``kb_dm_snr`` is the only one with negative setup slack.
Its 34 failing endpoints fell on the three paths below, which were then
split by register stages in the RTL.

.. list-table::
   :header-rows: 1

   * - Path
     - Setup WC
     - Change
   * - ``in_x`` input port to ``pilot_errs``
     - -3,048.5
     - The four error bits of every pilot lane are registered and counted
       in a binary tree with a register after levels 3, 6 and 9
   * - ``in_valid`` input port to ``pilot_bits``
     - -2,720.8
     - The registered pilot flags are counted in a tree with the same three
       register stages, after levels 3, 5 and 7
   * - ``snr_s1_sym`` to ``snr_s2_sum``
     - -1,961.2
     - The two squares of every pilot are registered, then the clipped
       squared error, then the 16 errors are added in a tree with a
       register after the second and the fourth level

The second run (``make synth SYNTH_UNITS=kb_dm_snr:LANES=128``) meets
timing with a worst setup slack of 949.4 ps, on the pilot pick given in the
worst path table, which the change did not touch. The pilot counts and the
noise sum each gain three clocks of latency, as the demapper chapter gives.
The clock on which a new ``dm_snr`` value reaches the LLR gain does not
move. With the restart of the noise estimate added (a shift that follows the
pilot count, and a variable shift in the update), the same command gives
61,858 cells and the same worst setup slack of 949.4 ps on the pilot pick. With
the series that takes the equalizer gain out of the noise and the three
level scales added, it gives 68,107 cells and again 949.4 ps on the pilot
pick, so the new multipliers have more slack than that.

Unfinished runs
---------------

The runs that did not finish contained the structures below. ``kb_cpr_window``,
``kb_fr`` and ``kb_fs_corr`` stopped in the generic technology mapping of
Yosys, and ``kb_ea_pow`` in the cell mapper, so the limit is set by the
size of the flat netlist of one module. A fix listed here keeps the latency
of its module.

.. list-table::
   :header-rows: 1

   * - Unit
     - Structure
     - Proposed fix
   * - ``kb_cpr``
     - ``kb_cpr_window`` at 128 lanes shifts the 81,920-bit extended window
       twice by a 32-bit amount (``win_rshift`` and ``win_lshift``), although
       the clamped amounts (``win_right_amount`` and ``win_left_amount``) have
       4 bits. The lane prefix adds another 28,672 adders of 16 bits, seven
       levels over all 4,096 lane and angle cells. Technology mapping of the
       shifts reached the memory limit.
     - Fixed. Each end of the window is picked by four levels of 512-bit
       word multiplexers on its 4-bit amount, and the lane loops are
       generate loops. The module at 128 lanes now elaborates without a
       latch in 237 s at 2.46 GB, but has not been synthesized.
   * - ``kb_ea``
     - ``kb_ea_pow`` squares 512 error components of 12 bits in one flat
       module before its adder tree. The mapper holds the whole netlist at
       once and ran out of memory.
     - Fixed. The rounding and squaring of each symbol are in
       ``kb_ea_pow_sq``, whose squarer adds each cross product once at
       double weight, and the tree is in ``kb_ea_pow_tree``. The module
       meets the clock with its hierarchy kept (Rewritten modules).
   * - ``kb_fs``
     - ``kb_fs_corr`` at 128 lanes holds 1,794 multipliers and 26,496 adders
       in one flat module, among them the group sums and the squares of the
       256 correlator positions. ``kb_fs`` contains two instances.
     - Done. Each block of positions is a ``kb_fs_corr_chunk`` and each
       lane a ``kb_fs_corr_lane``, and both meet the clock alone. The whole
       module with its hierarchy kept still reached the memory limit at
       10.5 GB, because the generic technology mapping of Yosys holds every
       module at once. Squaring the 1,024 metrics and 512 powers with the
       squarer of ``kb_ea_pow``, or synthesizing the chunk as a block of its
       own, is the next step.
   * - ``kb_fr``
     - ``kb_fr_est`` shifted its 20,352-bit delay line by a 32-bit amount
       (``est_shifted``), of which only the lowest 6,784 bits are used.
     - Fixed. The partner of every lane is selected by nine levels of lane
       multiplexers, one per bit of a registered 9-bit element offset, and
       only the elements that the remaining steps can still reach are kept
       at each level. The unit keeps its latency, and ``fr_acq`` passes.
       The own logic meets the clock (Own logic with black boxes).
   * - ``kb_fs``
     - ``kb_fs_rot`` (two instances in ``kb_fs_inv``) shifts its 27,648-bit
       buffer by a 32-bit amount (``rot_amount``).
     - Fixed. A log shifter in element units, one level per bit of the
       start position, keeps at each level only the elements that the
       remaining levels can reach. The module meets the clock at 128 lanes
       (Rewritten modules).
   * - ``kb_dm``
     - ``kb_dm_pack`` shifts 24,576 bits by ``pack_fill * UNIT_W`` and ranks
       its payload lanes in a chain of 128 adders in one clock.
     - Fixed in the RTL. The ranks come from a prefix tree that saturates
       at S/16 + 1, and the new units are shifted with one level per bit of
       ``pack_fill``. Not yet synthesized at 128 lanes.
   * - ``kb_fr``
     - ``fr_nco_x_pipe`` and ``fr_nco_y_pipe`` were inferred as memories
       over 4,096 bits and refused by the flow.
     - Fixed. Both pipelines are flat vectors now, and the ``kb_fr`` run
       passes the flow's memory check.

Blocks not run
--------------

.. list-table::
   :header-rows: 1

   * - Block
     - Reason
   * - ``kb_fft`` at 64 points
     - Synthesis did not finish. Technology mapping ran for over 30 minutes
       on a shared machine, and the operating system ended it when memory ran
       out. The 16-point run stands in for it, because the 64-point engine
       has the same butterfly and twiddle stages. At 49,368 cells for 16
       points, the 64-point engine is also well past 40,000 cells.
   * - ``kb_rx`` at both builds
     - Far past 40,000 cells, and at the large build far past what one
       synthesis can hold within its memory limit.
   * - ``kb_cd``, ``kb_eq``, ``kb_ea`` and ``kb_cpr`` whole, at the large
       build
     - Not run. The first three each contain 512-point transforms, and the
       64-point transform alone did not finish. ``kb_ic``, ``kb_tr`` and
       ``kb_fs``, which are smaller, reached the memory limit.
   * - Layouts of ``kb_fr_fine`` and the one-lane slice of ``kb_dm_llr``
     - Not routed. The detailed route of a block of 25,000 to 31,000 nets
       needs more than the 8 GB of one layout run (Router memory).
   * - Own logic of ``kb_ic``, ``kb_cd`` and ``kb_eq``, the
       second butterfly stage at 512 points, the own logic of ``kb_eq_ifft``
       after its fix, and ``kb_tr_detector`` and ``kb_tr_farrow`` under
       10.5 GB
     - Queued for the two synthesis slots that the machine shares between
       builds, and not started when the round ended. The commands are
       listed below.
   * - Layouts of ``kb_ic``, ``kb_tr``, ``kb_cd``, ``kb_eq``, ``kb_ea``,
       ``kb_cpr`` and ``kb_dm``
     - Not run yet. Their layouts at the small build, and the Icarus run of
       the routed netlist from X, are still to be done. Of ``kb_dm`` only
       ``kb_dm_llr`` was started.
   * - Layouts of the ``kb_fs`` and ``kb_fr`` blocks of
       ``syn/layout_small.txt``
     - Queued on the shared machine and not started when the round ended.
       A block with boxes needs the layouts of its children first (Boxes
       and timing models).

The runs that did not start are these. ``kb_cd_block``, ``kb_eq_fold``
and the own logic of ``kb_tr`` were run later, in Rewritten modules::

   make synth SYNTH_UNITS="kb_fr kb_tr kb_ic kb_cd kb_eq" BLACK_BOX_MODULES="kb_cmul kb_fr_est kb_fr_fine kb_fr_nco kb_fr_phasor kb_fr_recip kb_tr_detector kb_tr_farrow kb_tr_loop kb_ic_dc kb_ic_deskew kb_ic_pol kb_cd_block kb_cd_coef kb_cd_mult kb_fft kb_eq_bfly kb_eq_fold kb_eq_ifft" SYN_MEMORY_KB=5500000 SYN_TIMEOUT=40m
   make synth SYNTH_UNITS="kb_cd_block kb_eq_fold" SYN_MEMORY_KB=5500000 SYN_TIMEOUT=40m
   make synth SYNTH_UNITS="kb_fft_butterfly:NPTS=512,W=16,STAGE=1" ABC_AREA=1 SYN_MEMORY_KB=5500000 SYN_TIMEOUT=40m
   make synth SYNTH_UNITS=kb_eq_ifft BLACK_BOX_MODULES=kb_fft SYN_MEMORY_KB=5500000 SYN_TIMEOUT=30m
   make synth SYNTH_UNITS="kb_tr_detector kb_tr_farrow" SYN_MEMORY_KB=10500000 SYN_TIMEOUT=30m

The second butterfly stage of 512 points is chosen because it has the
full width and the folded -j of the odd stages. The own logic of ``kb_fr``
was run later (Frame synchronizer and frequency recovery).
