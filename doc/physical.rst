Physical design
===============

The receiver is built on ASAP7 with the stock OpenROAD flow. One flow
configuration (``syn/config.mk``) and one constraint file
(``syn/constraint.sdc``) serve every run. The whole receiver is far past
40,000 cells at either build, so it is never run in one piece. ``make synth``
synthesizes and times the large build (``SYMS_PER_CLK`` = 128) bottom up, one
level of hierarchy at a time, and ``make pnr`` lays out every unit at the
small build or at a reduced size, block by block. Results, logs, timing
models and reports go to ``build/syn`` and are never committed.

The variable ``DESIGN`` names the top module of a run. Its size is given by
``PARAMS``, a list of parameter settings, or else by the block's defaults:
``SYMS`` for ``kb_rx`` and the units, ``NPTS`` for ``kb_fft`` and
``VECTORING`` for ``kb_cordic``, with ``kb_cmul`` at 16 by 16 bits and a
shift of 15. The frontend is slang (``SYNTH_HDL_FRONTEND = slang``,
``SYNTH_ARGS = -noabc``). The frontend's loop unrolling limit is raised to
100,000, because the large build unrolls loops over 4,096 lane and angle
cells and more. Placement runs at 40 % core utilization and a density of
0.55 unless a block sets its own.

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
     - Macros, small build
     - Macros, large build
   * - ``kb_ea`` ``u_xdly.u_ram`` (spectrum delay)
     - 128
     - 4,096
     - 16,384
     - 64 x ``fakeregfile_128x64``
     - 256 x ``fakeregfile_128x64``
   * - ``kb_ea`` ``u_dd.g_group[*].u_ram`` (equalizer output and block
       number delay)
     - 128
     - 1,543, in 3 groups
     - 6,151, in 12 groups
     - 25 x ``fakeregfile_128x64``
     - 97 x ``fakeregfile_128x64``
   * - ``kb_cpr`` ``u_slip_buf.u_ram`` (slip buffer)
     - 128 (small), 32 (large)
     - 1,742
     - 6,924
     - 28 x ``fakeregfile_128x64``
     - 151 x ``fakeregfile_32x46``

The DD store of ``kb_ea_dd`` is split into groups of 512 bits, eight macro
columns each, and the last group also takes the remainder of the word. Every
group has its own write and read address counters. Both count every clock
from reset, the read counter starting ``RETURN`` - 1 words behind the write
counter, so every copy holds the same address on every clock and the store
behaves as one array. The split keeps the fan-out of each address net to
eight or nine macros, which are reached without buffers before placement.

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

Each port delay takes 30 % of its clock period as the maximum and 5 % as
the minimum. The APB ports are recognized by name (``presetn``, ``psel``,
``penable``, ``pwrite``, ``paddr``, ``pwdata``, ``pstrb``, ``pprot``,
``pready``, ``prdata``, ``pslverr`` and ``irq``), and ``pclk`` is created
only in a block that has that port (``kb_ctl`` and ``kb_rx``).

The ``pclk`` period is set by the combinational paths of ``kb_ctl`` from its
APB inputs to its outputs. The longest runs from ``paddr`` through the
address decode and the field range checks to ``pslverr``, between the two
port delays of 900 ps. On the routed ``kb_ctl`` that path meets 3,000 ps
with 26.7 ps to spare at the slow corner (Results), so a faster ``pclk``
would need a register in the APB completer.

Setup and hold are both checked at both corners. The reset ports are not
excluded. ``rst_n`` and ``presetn`` carry the same port delays as the data
ports of their domain, so recovery and removal are checked at every flop
that they reach. Before placement the reset nets are not yet buffered, so
``syn/slack.tcl`` turns the recovery and removal checks off before placement
and judges the netlist on its data pins only. For the same reason it leaves
out, before placement, the paths launched at ``rst_n``, ``presetn``, a reset
synchronizer output (``rst_n_out`` of ``kb_rst_sync``) or a reset output of
a box. Such a path reaches its whole domain through one net of a thousand
loads or more, which the flow buffers only during placement. The worst
setup slack with these paths included is printed beside the data figure as
the raw slack, and it does not fail the run.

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
launch is settled at least one period before it is loaded. Each
synchronizer input, the crossing resets included, gets a full period of its
clock to settle in the same way. OpenSTA lets ``set_clock_groups`` override
every other exception, so no clock group is set.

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
has ``pclk``, a wrapper that has no register on its capturing clock stops
the run with an error in the SDC, so a renamed or missing crossing cannot
leave its paths without a bound.

The four handshake crossings share one crossing reset (``presetn`` and the
core reset), so Yosys merges their crossing reset synchronizers into one
pair per clock, and those endpoints are counted under ``u_ctrl_cdc``.

In the ``kb_rx`` entry ``kb_ctl`` is a box, and every wrapper lies inside
its timing model. The bounds are then checked by the ``kb_ctl`` entry. A
box with a pin on each clock lets the SDC pass over the wrappers that it
holds, and ``syn/slack.tcl`` names the box in place of the crossing
figures. A path between the two clocks outside such a box still fails the
run.

``syn/slack.tcl`` prints, at each corner, the worst bound slack and the
number of bounded endpoints of every wrapper and capturing clock. It fails
when a bound is missed, when any path between the two clocks lacks a bound
or ends outside a wrapper, and when any such path still has a hold check.
A block without ``pclk`` prints that it has no crossings. The synthesis and
layout reports fail when this section is missing from the timing log.

Running the flow
----------------

``FLOW_HOME`` must point at the flow directory of the OpenROAD flow
scripts. Each flow run uses ``SYN_CORES`` threads (2 by default).

.. list-table::
   :header-rows: 1

   * - Target
     - Action
   * - ``make synth``
     - Synthesizes every entry of ``syn/synth_large.txt`` at the large build,
       children before their parents, times each at both corners with data
       pins only, writes the timing model of every entry that another entry
       boxes, and prints one line per entry
   * - ``make pnr``
     - Takes every block of ``syn/layout_small.txt`` at the small build
       through detailed route, times it at both corners on the extracted
       layout, runs the routed netlist from X through reset and through its
       unit test in Icarus, and prints the layout report

Entry tables
~~~~~~~~~~~~

Each line of ``syn/synth_large.txt`` names an entry and the modules that it
holds as boxes, for example::

   kb_rx kb_ic kb_tr kb_cd kb_eq kb_ea kb_fs kb_fr kb_cpr kb_dm kb_ctl
   kb_fs_corr:SYMS_PER_CLK=128,CORR_LEN=32,TAG_WORD_W=12,LANE_W=7,METRIC_W=27 kb_fs_corr_chunk kb_fs_corr_lane

An entry is a module name, which may be followed by a colon and parameter
settings separated by commas. A module without settings gets
``SYMS_PER_CLK`` = ``SYNTH_SYMS`` (128), or the block defaults above. Every
boxed module must have an entry of its own at the parameters that its
instances carry, so the large build is synthesized one level of hierarchy
at a time up to ``kb_rx``, which holds every unit as a box. A module that a
parent repeats for every lane, bin or sample is an entry of its own and is
synthesized once. This matters because the slang frontend elaborates every
instance as a module of its own, so without boxes no module is mapped once
for all its instances and the generic technology mapping holds every module
in memory at once.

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

A unit past what one layout run can route is laid out as its own logic with
its submodules as boxes, each box a block of its own, and where that is not
enough at a reduced lane count. Every module of the design is laid out in
at least one block. The unit blocks are taken at these sizes.

.. list-table::
   :header-rows: 1

   * - Unit
     - Unit block
     - Reason for the size
   * - ``kb_ctl``
     - Small build, whole
     - None needed
   * - ``kb_ic``, ``kb_cd``, ``kb_eq``, ``kb_ea``
     - 8 symbols per clock
     - The smallest build that ``kb_build.vh`` defines, to keep the own
       logic around the boxes within one layout run
   * - ``kb_tr``, ``kb_fr``
     - 16 symbols per clock
     - The running slope sum of ``kb_tr_slope`` has no partial sum below 16
       symbols. At this size the data delay of ``kb_fr`` holds half the
       flops of the small build and ``kb_fr_fine`` has one pilot slot
   * - ``kb_fs``
     - Small build
     - ``kb_fs`` does not elaborate below 32 symbols per clock, because the
       correlator window of two words must hold 32 training products
   * - ``kb_cpr``, ``kb_dm``
     - Small build
     - The per-lane logic is boxed, and the lane blocks run at one lane
       (``kb_cpr_score``, ``kb_cpr_derotate``, ``kb_dm_llr``)

The boxed children of a unit block must be laid out at the parameters that
the unit block gives them, because a box is matched to its model by its
parameters. Some are also laid out at a second size that a unit
test drives (``kb_fr_nco`` at 32 symbols per clock for ``fr_nco``).
The delay line and partner select of ``kb_fr_est`` keep 128 symbols of
history at any lane count, so the ``kb_fr`` block does not shrink in
proportion to its lane count.

Boxes and timing models
~~~~~~~~~~~~~~~~~~~~~~~

A boxed module is left unelaborated by the frontend, and every instance of
it is kept as a cell of the Liberty timing model that its own entry wrote.
The entry of a module that another entry boxes writes, after its timing
run, one model per corner with ``write_timing_model`` and an abstract with
``write_abstract_lef``, under a cell name made of the module name and its
sizes (``kb_cmul_A_W16_B_W16_P_W16_SHIFT15``). Clock source latency is
zeroed before the models are written, because the model would carry it into
the parent. ``make synth`` writes the models at the synthesized stage, and
``make pnr`` at the extracted layout, where the abstract blocks every layer
that the block uses. The parent reads the model of each corner, so a path
from the parent's logic through the child's input logic to the child's
first register is timed by STA in the parent run, as is every path out of
the child and every path through it.

``make synth`` takes its own list of boxes, ``BLACK_BOX_MODULES``, and
leaves the flow's ``SYNTH_BLACKBOXES`` empty. With the flow's list Yosys
keeps every black-box instance with its parameter list, and the Verilog
reader of OpenSTA stops on that list (``STA-0171``) while the flow loads
the netlist. ``syn/black_box.tcl`` instead retypes every instance to the
model cell of the entry whose parameter settings it carries, and removes
its parameters.

``syn/black_box.tcl`` fails the run when no model or more than one matches
an instance, when a port differs in width from the model, when a model
input is left open, and when the entry contains none of the modules that
it boxes. With the table, the synthesis report also fails an entry that
does not contain every module it lists. The check tells two parameter sets
of one module apart only by the settings that their entries name and by
the ports, so two entries of one module must differ in a named setting,
and a setting that an entry leaves at its default is not compared.

The models are kept in ``build/syn/models/synth`` and
``build/syn/models/pnr``. A model becomes visible to the parents only once
its LEF and both libraries are written. A run of either table clears the
models of its target before it starts. The results of an entry go under
the name of the module and its sizes, with the suffix ``_own`` when it
holds boxes.

In a layout a box is a macro with the abstract of its routed block, and in
both Icarus runs it is the routed netlist of its own block, renamed to its
model cell.

Power grid
~~~~~~~~~~

The power grid is ``syn/pdn.tcl``, the platform's grid of M1 and M2 rails
and M5 and M6 stripes with two changes for boxes. A block that another
block holds as a box stops at M5 and brings its power out on its M5
stripes, and the parent's M6 stripes drop onto them over the box. The
register file macros keep their M4 pins and the platform's M4 to M5
connection. A block with a box inside therefore cannot itself be a box,
and ``syn/pdn.tcl`` stops such a run with an error.

Runs and limits
~~~~~~~~~~~~~~~

Both targets write a makefile into ``build/syn/runs`` with one rule per
entry, in which an entry depends on every entry of the modules that it
boxes, and run it with ``SYN_JOBS`` or ``PNR_JOBS`` entries at a time (2
for both). The flow's own makefile runs serially within an entry, because
its steps write more files than their rules name.

Every synthesis and every timing run is held under a virtual memory limit
of ``SYN_MEMORY_KB`` (8,000,000 kB) and is stopped after ``SYN_TIMEOUT``
(30 minutes), because the machine is shared with other builds. A layout run
is held under ``PNR_MEMORY_KB`` (8,000,000 kB) or the figure in its flow
settings (13,000,000 kB for ``kb_ctl``). The detailed router has taken
0.29 to 0.37 MB of resident memory per net on the routed blocks of several
thousand nets (Results), and this sets the limit of a block. An entry that
fails is recorded and the others go on. A table entry whose box has no
model stops before synthesis with that reason, and an ad hoc entry fails in
``syn/black_box.tcl``.

Ad hoc entries run the same way. ``SYNTH_UNITS`` and ``PNR_BLOCKS`` take
entries in place of the tables, and ``BLACK_BOX_MODULES`` the modules that
every one of them boxes, except its own module. The boxes take the models
of this run and those left in ``build/syn/models`` by earlier runs, for
example::

   make synth SYNTH_UNITS="kb_cmul:A_W=16,B_W=16,P_W=16,SHIFT=15 kb_fft_twiddle:NPTS=16" BLACK_BOX_MODULES=kb_cmul
   make pnr PNR_BLOCKS=kb_ram_1r1w:AW=7,DW=64 CORE_UTILIZATION=15

``SYNTH_TABLE`` and ``LAYOUT_TABLE`` name another table, for example one
that holds a subtree of the large build. The synthesis report of such a
table lists ``kb_rx`` as missing, and the layout report lists the units and
modules that it leaves out. ``PNR_TESTS`` names the unit test of an ad hoc block
(``kb_ctl:regmap``), and an ad hoc block that is also a line of the layout
table takes the flow settings of that line, its memory limit included. An
ad hoc block that no other block of the run boxes gets the full power grid.

A block whose lanes are independent can be routed as a slice of one lane.
``PNR_SLICES`` names such a block with its lane parameter and a copy count
(``kb_dm_llr:LANES:4``). An instance of the unit test with more lanes then
takes that many copies of the routed slice on its lowest lanes and the RTL
on the remaining lanes. A port is cut per copy when its width doubles with
the lane parameter, and passed whole to every copy when its width does not
change. Any other port fails the script. The copies are limited, because
Icarus 13 cannot compile a netlist copy on every lane of the 32-lane block
within the memory of one run.

One block can be run by hand, for example::

   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk DESIGN=kb_fft NPTS=64 NUM_CORES=4 floorplan

Timing report
~~~~~~~~~~~~~

``syn/slack.tcl`` runs through the flow's ``run`` target and takes the stage
to report in ``STAGE`` (``1_synth`` for ``make synth``, ``6_final`` for
``make pnr``). It reads the extracted parasitics where they exist, estimates
them from placement at the later stages otherwise, and propagates the clocks
from clock tree synthesis on. It prints the worst setup and hold slack at
each corner, the start and end of the worst path, the crossing section and
the worst endpoints. With ``SLACK_PREFIXES`` set to a list of instance name
prefixes it prints the worst endpoint under each prefix. On a finished
layout it states whether the parasitics were extracted and counts the nets
with two or more pins that have no routed wire. It fails when any slack is
negative, when a net is left unrouted, and when the router left a DRC
violation.

The report has no search per input or output port, because OpenSTA stalls
on it for tens of minutes in entries with many ports. A path that starts at
an input port carries the full input delay of the port, so the worst path
of a leaf entry often starts at a port, and the paths between its registers
have more slack.

Checks of the routed netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``syn/reset_x.py`` builds a testbench around the routed netlist
(``6_final.v``) and runs it in Icarus with the ASAP7 cell models
(``*RVT*.v`` and ``empty.v`` from
``$FLOW_HOME/platforms/asap7/verilog/stdcell``), the macro models and the
netlists of the boxes. Every flop starts at X. The data inputs are held at
zero, ``rst_n`` and ``presetn`` are asserted for 8 periods of the slower
clock and released, and after 16 more periods every output port must be 0
or 1. Any output with an X or Z bit fails the check. The read data of
``kb_ram_1r1w`` is left out, because it returns the array contents, which
no reset clears. ``kb_cmul`` has no reset, so its outputs are checked once
the pipeline has filled with the zero inputs.

A data output whose register has no reset, or loads only with valid data,
stays X with the inputs held at zero and fails the check. The deskew
history of ``kb_ic_deskew``, the input words of ``kb_tr_farrow``, the held
copy of ``kb_tr_slope_bank`` and the output of ``kb_cpr_winner`` are of
this kind.

``syn/netlist_unit.py`` then runs the unit test of the block in Icarus, with
the routed netlist in place of the RTL. The netlist has no parameters, so
the script puts a module of the RTL name in front of it, with the RTL ports
and parameters. An instance whose parameters equal those of the layout runs
the netlist, and any other instance runs the RTL under a new name.
Checkers are left out, because they are bound to signals inside the module.
The test passes when it prints a pass and no failure, its check script
passes, and at least one instance ran the netlist. The run is stopped after
one hour.

A unit test can run on a netlist only where it reaches the block through
its ports and compiles in Icarus 13. The ``ctl`` test reads signals inside
``kb_ctl``, so the routed ``kb_ctl`` runs ``regmap``, which checks the reset
value and write mask of every shadowed register against the C header. The
``cmul`` and ``tr_loop`` testbenches do not compile in Icarus 13, and every
``ic`` test drives ``kb_ic``, whose deskew history is X in Icarus until the
first valid word.

Reports and failures
~~~~~~~~~~~~~~~~~~~~

``syn/synth_report.py`` reads each entry's statistics and timing log and
prints one line per entry, which is also written to
``build/syn/runs/summary.txt``. An entry with boxes counts each box as one
cell with the area of its model, and its line ends with the model and
instance count of every box. The peak memory is the largest resident set of
any process of the synthesis, as measured by ``time``. The worst crossing
bound slack at each corner has a column of its own. ``make synth`` fails
when any of these holds:

- an entry did not finish, with the reason (time limit, memory limit, a
  refused memory over 4,096 bits, a flow error or a missing model)
- an entry's report lacks the cell count, the area, one of the four slacks,
  the worst path, the crossing section or the list of its boxes, or its
  timing run reached the time limit
- any setup, hold or crossing bound slack is negative
- a crossing path has no bound, still has a hold check, or ends outside a
  wrapper
- the table has no entry of ``kb_rx``
- an entry does not box every module that its line lists

After the layouts, ``make pnr`` runs the layout report
(``syn/synth_report.py --layout``). For each block it reads the router log
and its DRC report, the antenna check and the design area from the flow,
the slacks, net count and crossing bounds from ``syn/slack.tcl``, the wall
time and peak resident memory of the detailed route and of all flow steps
together from the flow's step logs, and the results of the two Icarus runs,
and writes ``build/syn/runs/layout.txt``. ``make pnr`` fails when any of
these holds:

- a section is missing, a line cannot be parsed, or the slacks are not from
  extracted parasitics
- the DRC count of the router log differs from its report
- a net is unrouted, or a DRC or antenna violation is left
- any slack at either corner is negative, or a crossing path lacks its
  bound or ends outside a wrapper
- the routed netlist fails the reset check from X or its unit test
- a line of the table does not have five columns
- a unit instance of ``kb_rx`` (``u_ic`` to ``u_ctl``) has no block of its
  unit
- a module of ``rtl/kb_rx.f`` is synthesized in no block, a box not
  counting

The register file models and ``kb_ram_1r1w_model`` are left out of the last
check, because the flow replaces them, and so is ``kb_rx``, which holds no
register and no logic, only the connections between its units. Its
unit-to-unit paths are timed at the large build by the ``kb_rx`` entry of
``make synth``.

Results
-------

Slacks are in picoseconds and areas in square micrometres. Setup is the
worst over all path groups, recovery included after placement, and hold
includes removal. Synthesis figures are taken at stage ``1_synth`` with
ideal clocks and no wire load, on data pins only. Layout figures are taken
on the extracted parasitics with propagated clocks. Time is wall time on a
machine shared with other builds, and Peak is the largest resident set in
GB.

Table runs
~~~~~~~~~~

The runs of whole tables on the present RTL and flow are listed here. The
per-entry figures of table runs go in the two tables after it, one row per
line of ``build/syn/runs/summary.txt`` and ``build/syn/runs/layout.txt``.
The rows marked as not yet recorded are the place for the figures of the
next plain ``make synth`` and ``make pnr``.

.. list-table::
   :header-rows: 1

   * - Command
     - Result
   * - ``make synth SYN_JOBS=5``
     - Fails. 52 of the 82 entries finished with every slack met.
       ``kb_ic_pol`` (own logic) and ``kb_tr_slope_bank`` finished with a
       negative slack. ``kb_ea_center``, ``kb_fs_corr_chunk`` and the own
       logic of ``kb_fr_est`` stopped at the 30-minute limit of synthesis.
       The timing runs of ``kb_ea_xdly``, ``kb_ea_coef``, ``kb_ea_grad``,
       ``kb_tr_slope``, ``kb_cpr_coef`` and ``kb_dm_pack_merge`` stopped at
       the time limit. ``kb_ic_deskew``, ``kb_tr_farrow``,
       ``kb_tr_detector`` and the three ``kb_fft`` transforms failed in
       synthesis. Every parent of a failed entry, up to ``kb_rx``, stopped
       for lack of its boxes' models. The run was made beside other builds
       on a machine loaded at about twice its cores, and its per-entry
       figures were not recorded.
   * - ``make synth SYN_MEMORY_KB=3000000 SYN_JOBS=1``, with a table of the
       ``kb_ctl`` and ``kb_rx`` rows alone
     - ``kb_ctl`` met (next table). ``kb_rx`` stopped before synthesis,
       because the table held no unit entry and so no unit model

.. csv-table:: Entries of ``make synth`` on the present tree
   :header: "Entry", "Cells", "Area", "Setup WC", "Hold WC", "Setup BC", "Hold BC", "Time (s)", "Peak", "Result"

   "``kb_ctl``, table of the ``kb_ctl`` and ``kb_rx`` rows", "38,470", "5,418.7", "219.3", "67.2", "737.8", "30.8", "204", "0.4", "met, worst path ``paddr[3]`` to ``pslverr``, crossing bounds met by 2,448.2 (WC) and 2,535.7 (BC), raw setup WC -8,814.6, model written"
   "Other entries", "", "", "", "", "", "", "", "", "not yet recorded"

.. csv-table:: Blocks of ``make pnr`` on the present tree
   :header: "Block", "Nets routed", "DRC", "Antenna", "Area (util.)", "Setup WC", "Hold WC", "Setup BC", "Hold BC", "Route", "Reset from X", "Unit test"

   "Every block", "", "", "", "", "", "", "", "", "", "", "not yet recorded"

Timing runs that stop
~~~~~~~~~~~~~~~~~~~~~

The time of an entry's timing run grows with its ports and macros far faster
than with its cells. ``kb_ea_xdly`` has 49,163 ports and 256 macros. Its
netlist was timed by hand in OpenROAD with one thread. With only the clock
defined the first timing update took 7.7 s, and with ``syn/constraint.sdc``,
which adds the delays of every port, it had not ended after 15 minutes. The
entries with tens of thousands of ports are therefore the ones whose timing
run reaches the limit, whatever their cell count. No fix has been made.

Earlier flow on unchanged RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures below were measured with ad hoc commands of an earlier flow, on
modules whose RTL has not changed since. They are the only figures of these
blocks and entries, and a table run of the present flow replaces them.

Every layout below was made as an ad hoc block, so none was laid out as a
box with its grid stopped at M5. ``kb_cmul`` at 16 by 9 bits was run on
the flow with timing-model boxes, the others before it. Each block has every net
routed, no router DRC violation and no antenna violation.

.. csv-table:: Layout runs
   :header: "Run", "Command"
   :widths: 8 92

   "L1", "``make pnr PNR_BLOCKS=kb_ctl SYN_CORES=2`` under a 13 GB limit, resumed once from global route after the machine's out-of-memory handler ended the first detailed route"
   "L2", "``make pnr PNR_BLOCKS=kb_cordic SYN_CORES=2``"
   "L3", "``make pnr PNR_BLOCKS=kb_cmul SYN_CORES=2``"
   "L4", "``make pnr PNR_BLOCKS=kb_ram_1r1w:AW=7,DW=64 CORE_UTILIZATION=15 SYN_CORES=2``"
   "L5", "``make pnr PNR_BLOCKS=kb_ea_pow_sq:ERR_W=16,ERR_FRAC=11,POW_W=12,POW_FRAC=8 PNR_TESTS=kb_ea_pow_sq:ea_pow SYN_CORES=2`` under a 3 GB limit"
   "L6", "``make pnr PNR_BLOCKS=kb_ea_err:ERR_W=16,ERR_FRAC=11 SYN_CORES=2`` under a 3 GB limit"
   "L7", "``make pnr PNR_BLOCKS=kb_ea_center_tap SYN_CORES=2`` under a 3 GB limit"
   "L8", "``make pnr PNR_BLOCKS=kb_cmul:A_W=16,B_W=9,P_W=24,SHIFT=0 SYN_CORES=2`` under a 3 GB limit"
   "L9", "``make pnr PNR_BLOCKS=kb_tr_loop PNR_TESTS=kb_tr_loop:tr_loop SYN_CORES=2``"
   "L10", "``make pnr PNR_BLOCKS=kb_ic_dc PNR_TESTS=kb_ic_dc:ic_cond SYN_CORES=2``"

.. csv-table:: Layouts at the small build
   :header: "Block", "Run", "Nets", "Area (util.)", "Setup WC", "Hold WC", "Setup BC", "Hold BC", "Time, peak", "Reset from X", "Unit test on the netlist"

   "``kb_ctl``", "L1", "42,664", "5,830 (44 %)", "26.7", "39.7", "647.4", "14.2", "route 59 min, 12.5 GB", "57 of 57 outputs known", "``regmap`` pass"
   "``kb_cordic``, rotation", "L2", "14,929", "1,873 (40 %)", "862.9", "44.2", "1,529.4", "30.5", "route 15 min, 4.8 GB", "4 of 4 known", "``cordic`` pass, 19,984 rotations, largest error 1.189 LSB"
   "``kb_cmul`` 16 x 16, shift 15", "L3", "7,720", "956 (41 %)", "452.4", "111.1", "1,208.9", "58.4", "route 18 min, 2.8 GB", "3 of 3 known", "none"
   "``kb_ram_1r1w`` 128 x 64", "L4", "356", "307 (17 %)", "1,500.7", "58.8", "1,548.4", "65.8", "route 3.5 min, 1.4 GB", "no output checked", "``ram`` pass, 20,000 reads"
   "``kb_ea_pow_sq``", "L5", "", "150", "628.0", "89.2", "1,293.2", "109.2", "flow 399 s, 1.3 GB", "pass", "``ea_pow`` stopped at the one-hour limit (fails)"
   "``kb_ea_err``", "L6", "", "588", "624.0", "19.8", "1,279.6", "33.6", "flow 936 s, 2.0 GB", "pass", "none"
   "``kb_ea_center_tap``", "L7", "", "476", "376.2", "136.0", "1,161.5", "129.3", "flow 952 s, 1.9 GB", "pass", "none"
   "``kb_cmul`` 16 x 9, shift 0", "L8", "", "534", "774.2", "56.3", "1,338.8", "49.4", "flow 677 s, 1.9 GB", "pass", "none"
   "``kb_tr_loop``, S = 32", "L9", "7,599", "889 (41 %)", "213.2", "17.3", "1,098.8", "37.9", "route 21 min, 2.8 GB, flow 29 min", "pass", "``tr_loop`` does not compile in Icarus 13 (fails)"
   "``kb_ic_dc``, S = 32", "L10", "12,554", "1,791 (45 %)", "615.8", "31.2", "1,289.7", "26.2", "route 28 min, 4.3 GB, flow 39 min", "pass", "``ic_cond`` X on the output words (fails)"

``kb_ctl`` synthesized to 37,934 cells in run L1. Its worst setup path runs
from ``paddr[2]`` through the field range checks to ``pslverr``. Every
crossing bound is met with at least 1,605.9 ps at the slow corner and
1,646.3 ps at the fast corner, both on the crossing reset of ``u_ctrl_cdc``
into ``clk``. In ``kb_cordic`` the worst setup path runs from the last
micro-rotation register into the gain product, in ``kb_cmul`` from the
``b_im`` port into the partial product register, and in ``kb_ram_1r1w``
from the read clock of the macro to the ``rdata`` port. The utilization of
``kb_ram_1r1w`` is lowered on the command line, because the die that 40 %
gives is 26.5 um on a side and the macro is 33.6 um tall. In the ``ea_pow``
test the 64 squarers of the 32-symbol instance all run the netlist, which
does not end within the hour.

The leaf entries below were synthesized at the large build by ``make synth``
with ``SYNTH_UNITS``. A leaf entry holds no box, so the timing-model boxes
do not change its figures.

.. csv-table:: Synthesis runs
   :header: "Run", "Command"
   :widths: 8 92

   "S1", "``make synth SYNTH_UNITS=""kb_ea_dd:SYMS_PER_CLK=128,ERR_W=16,ERR_FRAC=11,AW=7,RETURN=40 kb_ea_err:ERR_W=16,ERR_FRAC=11 kb_ea_pow_sq:ERR_W=16,ERR_FRAC=11,POW_W=12,POW_FRAC=8 kb_cmul:A_W=16,B_W=9,P_W=24,SHIFT=0 kb_ea_sing kb_ea_pmd kb_ea_xdly:SYMS_PER_CLK=128,XD_W=8,XD_SHIFT=6,AW=7 kb_ea_center"" SYN_MEMORY_KB=6800000``"
   "S2", "``make synth SYNTH_UNITS=""kb_ea_coef_bin:GRAD_W=24"" SYN_MEMORY_KB=3000000``"
   "S3", "``make synth SYNTH_UNITS=""kb_fs_corr_chunk:POSITIONS=32,CORR_LEN=32,D_W=10,METRIC_W=27 kb_fs_corr_lane:SYM_W=12,D_W=10,D_SHIFT=12"" SYN_MEMORY_KB=3800000 SYN_TIMEOUT=30m``"
   "S4", "``make synth SYNTH_UNITS=""kb_fs_rot:LANES=128,ELEM_W=24,SHIFT_W=9"" SYN_MEMORY_KB=3994304 SYN_TIMEOUT=30m``"
   "S5", "``make synth SYNTH_UNITS=""kb_fr_phasor kb_cmul:A_W=12,B_W=14,P_W=12,SHIFT=12 kb_cmul:A_W=13,B_W=14,P_W=18,SHIFT=5 kb_fr_nco"" SYN_MEMORY_KB=3800000 SYN_TIMEOUT=30m``"
   "S6", "``make synth SYNTH_UNITS=""kb_fr_derotate:SYM_W=12,PHASOR_W=14,PHASOR_FRAC=12"" SYN_MEMORY_KB=3800000 SYN_TIMEOUT=30m``"
   "S7", "``make synth SYNTH_UNITS=""kb_cpr_winner:SUM_W=16 kb_cpr_dd:SYM_W=12,PH_W=16 kb_cmul:A_W=12,B_W=12,P_W=12,SHIFT=10 kb_cpr_unwrap:LANES=128,LOG2_LANES=7,POS_W=16,ANGLE_W=6"" SYN_MEMORY_KB=3800000``"
   "S8", "``make synth SYNTH_UNITS=""kb_cpr_score_lane:SYM_W=12,BPS_C_W=9,ROT_W=10,SCORE_W=11 kb_cpr_window_slot:LANES=128,LOG2_LANES=7,SCORE_W=11,SUM_W=16,SHIFT_BITS=4"" SYN_MEMORY_KB=4800000``"
   "S9", "``make synth SYNTH_UNITS=""kb_cpr_coef:LANES=128,OUT_C_W=12,PH_W=16 kb_cordic:W=14,PW=16,VECTORING=1"" SYN_MEMORY_KB=4800000``"
   "S10", "``make synth SYNTH_UNITS=""kb_dm_llr_lane:SYM_W=12,LLR_W=8,GAIN_W=16,KINV_W=14 kb_dm_pack:LANES=128,LLR_W=8"" SYN_MEMORY_KB=3800000``"
   "S11", "``make synth SYNTH_UNITS=""kb_ic_dc:SYMS_PER_CLK=128,DSK_W=13,DC_W=14 kb_ic_sum:COUNT=256,IN_W=24,OUT_W=32 kb_cmul:A_W=16,B_W=17,P_W=24,SHIFT=12 kb_cmul:A_W=18,B_W=18,P_W=32,SHIFT=4 kb_tr_loop:SYMS_PER_CLK=128,DET_W=33,ERR_W=16,MU_WIDTH=16,SYNTH_WIDTH=24"" SYN_MEMORY_KB=3900000``"
   "S12", "``make synth SYNTH_UNITS=""kb_tr_slope_lane:SUM_W=27,DET_W=28,DET_SHIFT=6,OUT_W=32,NB_SHIFT=24"" SYN_CORES=1 SYN_MEMORY_KB=3900000``"
   "S13", "``make synth SYNTH_UNITS=""kb_ic_fir4:COUNT=16,TAP_W=8,OUT_W=13,ROUND_SHIFT=10 kb_ic_fir4:COUNT=16,TAP_W=12,OUT_W=12,ROUND_SHIFT=14"" SYN_CORES=1 SYN_MEMORY_KB=3900000``"
   "S14", "``make synth SYNTH_UNITS=""kb_ea_err:ERR_W=16,ERR_FRAC=11 kb_cd_coef"" SYN_MEMORY_KB=5500000``"
   "S15", "``make synth SYNTH_UNITS=""kb_cmul:A_W=16,B_W=16,P_W=21,SHIFT=12 kb_cmul:A_W=16,B_W=16,P_W=16,SHIFT=14"" SYN_MEMORY_KB=5500000``"
   "S16", "``make synth SYNTH_UNITS=""kb_fr_phasor kb_cmul:A_W=12,B_W=14,P_W=12,SHIFT=12 kb_fr_recip kb_fs_lfsr:TAP=13,NBITS=256,NPAIRS=8 kb_cmul:A_W=16,B_W=16,P_W=16,SHIFT=15"" SYN_MEMORY_KB=5500000 SYN_TIMEOUT=40m``"

Only the rows of entries of ``syn/synth_large.txt`` are given. Every row
meets 2,604 ps at both corners.

.. csv-table:: Leaf entries of the large build
   :header: "Entry", "Run", "Cells", "Area", "Setup WC", "Hold WC", "Setup BC", "Hold BC", "Time (s)", "Peak", "Worst path"

   "``kb_ea_err:ERR_W=16,ERR_FRAC=11``", "S1", "4,690", "578.8", "662.1", "73.8", "1,272.4", "36.7", "43", "0.3", "``sym`` port to ``ea_err_sq_im_s1``"
   "``kb_ea_dd:...,RETURN=40``", "S1", "37,263", "30,966.3", "559.0", "65.0", "812.5", "5.8", "126", "0.4", "``dd_x`` port to ``out_x``"
   "``kb_cmul:A_W=16,B_W=9,P_W=24,SHIFT=0``", "S1", "4,214", "520.1", "879.0", "111.3", "1,371.2", "54.5", "40", "0.3", "``b_im`` port to ``cmul_s1_ri``"
   "``kb_ea_coef_bin:GRAD_W=24``", "S2", "18,398", "2,073.5", "132.3", "79.2", "994.1", "37.2", "134", "0.3", "``shift_mu`` port to ``ea_coef_w_seed_xor``"
   "``kb_ea_center``", "S1", "128,949", "14,985.9", "51.4", "67.2", "981.1", "30.8", "1,053", "0.6", "``taps_near`` port to ``g_tap[16].u_tap.energy``"
   "``kb_ea_pmd``", "S1", "59,197", "7,804.3", "756.3", "70.1", "1,638.8", "31.1", "269", "0.4", "``ea_pmd_count`` to ``ea_pmd_root``"
   "``kb_ea_sing``", "S1", "43,320", "5,110.3", "368.1", "67.2", "1,413.5", "30.8", "315", "0.4", "tap register ``xy_re`` to ``u_det.det_im``"
   "``kb_ea_pow_sq:...``", "S1", "1,238", "144.7", "778.8", "156.9", "1,321.7", "143.1", "21", "0.3", "``in_err`` port to ``out_sq``"
   "``kb_fs_corr_chunk:POSITIONS=32,...``", "S3", "226,287", "29,476.0", "519.8", "73.8", "1,204.2", "36.7", "1,515", "1.4", "``in_window`` port to ``corr_group_s3``"
   "``kb_fs_corr_lane:...``", "S3", "6,828", "816.7", "667.4", "102.4", "1,270.1", "50.3", "74", "0.3", "``in_old`` port to the partial product register of its ``kb_cmul``"
   "``kb_fs_rot:LANES=128,...``", "S4", "117,724", "14,469.6", "1,047.6", "96.2", "1,448.1", "47.4", "560", "0.6", "``in_delay`` port to ``out_data``"
   "``kb_cmul:A_W=13,B_W=14,P_W=18,SHIFT=5``", "S5", "6,028", "725.1", "796.3", "104.5", "1,327.9", "51.9", "54", "0.3", "``b_re`` port to ``cmul_s1_ir``"
   "``kb_fr_nco``", "S5", "40,510", "6,395.6", "772.2", "75.0", "1,322.7", "37.2", "195", "0.4", "``freq`` port to ``nco_low_s1``"
   "``kb_fr_derotate:...``", "S6", "14,456", "1,722.8", "429.0", "75.0", "1,153.9", "37.2", "136", "0.3", "``neg_x`` port to the partial product register of ``u_rot_x``"
   "``kb_cpr_score_lane:...``", "S8", "68,639", "7,962.0", "606.0", "97.7", "1,235.4", "48.5", "413", "0.5", "``sym`` port through the rounding into a pair product register"
   "``kb_cpr_window_slot:LANES=128,...``", "S8", "146,054", "19,990.1", "714.4", "99.0", "1,292.0", "48.5", "536", "0.8", "``score`` port through three prefix levels into their register"
   "``kb_cpr_winner:SUM_W=16``", "S7", "4,459", "483.0", "962.5", "101.9", "1,407.2", "49.6", "42", "0.3", "``active`` port into a first-level register"
   "``kb_cpr_dd:SYM_W=12,PH_W=16``", "S7", "8,674", "1,047.8", "1,237.2", "67.2", "1,546.5", "30.8", "69", "0.3", "phasor output into the put-back product"
   "``kb_cmul:A_W=12,B_W=12,P_W=12,SHIFT=10``", "S7", "4,558", "546.9", "560.3", "137.8", "1,225.1", "65.9", "55", "0.3", "``b_im`` port into a partial product register"
   "``kb_cpr_coef:LANES=128,...``", "S9", "648,058", "63,678.7", "842.2", "96.2", "1,351.4", "47.4", "1,449", "2.1", "``slot_x`` port through the 32-way pick into ``coef_x``"
   "``kb_cpr_unwrap:LANES=128,...``", "S7", "24,583", "2,818.4", "367.7", "79.1", "1,126.2", "36.9", "207", "0.6", "``angles`` port to ``quadrant``"
   "``kb_cordic:W=14,PW=16,VECTORING=1``", "S9", "11,583", "1,419.5", "1,152.0", "67.2", "1,632.8", "30.8", "102", "0.3", "between two micro-rotation registers"
   "``kb_dm_llr_lane:...``", "S10", "26,280", "2,974.9", "245.8", "81.3", "1,071.4", "39.8", "206", "0.4", "``gain`` port through the gain product into ``llr_s3_u``"
   "``kb_ic_dc:SYMS_PER_CLK=128,...``", "S11", "37,456", "6,113.9", "572.3", "67.2", "1,228.4", "30.8", "204", "0.4", "``shift`` port to ``dc_acc``"
   "``kb_ic_fir4:COUNT=16,TAP_W=8,...``", "S13", "57,740", "7,054.7", "506.8", "132.9", "1,185.3", "64.6", "358", "0.4", "``taps`` port to ``fir_prod_1``"
   "``kb_ic_sum:COUNT=256,IN_W=24,OUT_W=32``", "S11", "34,335", "4,860.1", "551.1", "112.8", "1,222.7", "55.1", "222", "0.4", "``din`` port to a first-level sum"
   "``kb_ic_fir4:COUNT=16,TAP_W=12,...``", "S13", "84,712", "10,414.9", "415.0", "131.7", "1,151.7", "64.1", "578", "0.5", "``taps`` port to ``fir_prod_2``"
   "``kb_cmul:A_W=16,B_W=17,P_W=24,SHIFT=12``", "S11", "8,087", "984.9", "420.2", "107.8", "1,155.3", "53.1", "76", "0.3", "``a_re`` port to ``cmul_s1_rr``"
   "``kb_cmul:A_W=18,B_W=18,P_W=32,SHIFT=4``", "S11", "9,426", "1,147.9", "534.9", "161.2", "1,211.0", "79.4", "101", "0.3", "``b_re`` port to ``cmul_s1_ir``"
   "``kb_tr_slope_lane:...``", "S12", "59,588", "7,265.0", "89.7", "102.2", "997.4", "46.6", "536", "0.4", "``cross_ir_q`` to the ``det_next_im`` port"
   "``kb_tr_loop:SYMS_PER_CLK=128,...``", "S11", "6,993", "832.5", "317.7", "79.4", "1,104.1", "37.3", "79", "0.3", "``cfg_acq_en`` port to ``farrow_mu``"
   "``kb_cd_coef``", "S14", "124,332", "20,428.1", "758.6", "67.2", "1,541.0", "30.8", "586", "3.0", "``u_rot.g_iter[19].g_reg.x_q`` to ``u_rot.cordic_mul_x``"
   "``kb_cmul:A_W=16,B_W=16,P_W=16,SHIFT=14``", "S15", "7,881", "950.1", "536.2", "151.8", "1,208.4", "71.5", "62", "0.3", "``b_im`` port to ``cmul_s1_ii``"
   "``kb_cmul:A_W=16,B_W=16,P_W=16,SHIFT=15``", "S16", "7,799", "945.3", "593.8", "139.8", "1,238.9", "66.9", "42", "0.3", "``a_re`` port to ``cmul_s1_ri``"

An ellipsis stands for the rest of the settings of that entry in
``syn/synth_large.txt``. The worst path of ``kb_ea_center`` meets the clock
by 51.4 ps only with the full input delay of its ``taps_near`` port counted.
In ``kb_ea`` that port is driven from a register of ``kb_ea_cons``. Each lane
of ``kb_tr_slope_lane`` registers its lower neighbour's determinant inside
the lane, and the lane meets the clock on the determinant that leaves for
the next lane, with the output delay counted.
``kb_ea_xdly`` synthesized in run S1 to 65,767 cells and 77,552.2 um^2, of
which its 256 macros take 70,400 um^2, in 737 s at a peak of 1.3 GB, and its
timing run reached the limit of 30 minutes without a figure.
