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
   * - ``kb_ea`` ``u_dd.u_ram`` (equalizer output and block number delay)
     - 128
     - 1,543
     - 6,151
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
     - 10,000 ps (100 MHz), asynchronous to ``clk``
   * - Input and output delay on core ports
     - 781.2 ps maximum, 130.2 ps minimum, relative to ``clk``
   * - Input and output delay on APB ports and ``irq``
     - 3,000 ps maximum, 500 ps minimum, relative to ``pclk``
   * - Slow corner
     - WC, ASAP7 SS libraries
   * - Fast corner
     - BC, ASAP7 FF libraries

Setup and hold are both checked at both corners. The only timing exception
is the asynchronous clock group between ``clk`` and ``pclk``, because the
two domains meet only in the synchronizers and handshake crossings of the
common library. The reset ports are not excluded. ``rst_n`` and ``presetn``
carry the same port delays as the data ports of their domain, so recovery
and removal are checked at every flop that they reach. Before placement the
reset nets are not yet buffered, so ``syn/slack.tcl`` turns the recovery and
removal checks off before placement and judges the netlist on its data pins
only.

Running the flow
----------------

``FLOW_HOME`` must point at the flow directory of the OpenROAD flow
scripts.

.. list-table::
   :header-rows: 1

   * - Target
     - Action
   * - ``make synth``
     - Synthesizes each unit in ``SYNTH_UNITS`` (every unit of ``kb_rx`` by
       default) at the large build and reports the worst slack at both
       corners after synthesis, with data pins only
   * - ``make pnr``
     - Takes each block in ``PNR_BLOCKS`` (``kb_ctl`` and ``kb_cordic`` by
       default) through detailed route at the small build, then reports the
       worst slack at both corners on the extracted layout

Each flow run uses ``SYN_CORES`` threads (2 by default).

One block can be run by hand, for example::

   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk DESIGN=kb_fft NPTS=64 NUM_CORES=4 floorplan

``syn/slack.tcl`` runs through the flow's ``run`` target and takes the stage
to report in ``STAGE`` (``6_final`` by default). It prints the worst setup
and hold slack at each corner and the worst endpoints. It fails when any
slack is negative, or, on a finished layout, when the router left a DRC
violation.

Results
-------

Slacks are in picoseconds, cell counts and areas are from synthesis, and
areas are in square micrometres. Setup is the worst over all path groups,
including recovery, and hold includes removal. The floorplan figures are
taken with ideal clocks and no wire load. The global route figures use
propagated clocks and parasitics estimated from placement. The detailed
route of ``kb_ctl`` and ``kb_cordic`` was started on a heavily loaded
machine and stopped in its first iteration, with 906 to 1,955 violations
still open, so neither block has a signed-off layout yet.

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
     - 16,401
     - 2,534
     - floorplan
     - 560.2
     - 65.5
     - 1,230.2
     - 24.3
     - no
     - not run
   * - ``kb_ctl``
     - S = 32
     - 16,401
     - 2,534
     - global route
     - 1,110.0
     - 0.6
     - 1,446.0
     - 19.9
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
560 ps to spare. The worst path in ``kb_cmul`` runs from the ``a_re`` port
through the partial products into the product register. In ``kb_cordic``
it is a pair of micro-rotations within one stage. In ``kb_ctl`` it is the
reset synchronizer output ``core_rst_n``, which drives 744 flops and the
output port. Straight after synthesis, before the flow buffers that net,
``kb_ctl`` shows -1,725 ps setup and -2,130 ps recovery on it. Its worst
data path (``u_seq.step_timer_q``) has 1,050 ps of slack. In ``kb_fft`` the
worst path runs from ``in_data`` through the first butterfly stage into its
saturation flag. After clock tree synthesis the hold margin of both routed
blocks is small at the slow corner (0.6 ps in ``kb_ctl`` and 1.0 ps in
``kb_cordic``), and it must be checked again on the extracted layout.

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
     - Far past 40,000 cells. The RAM wrapper still instantiates its
       behavioural model, so arrays over 4,096 bits are not yet mapped to
       the platform macros and the flow would refuse them.
   * - ``kb_ic``, ``kb_tr``, ``kb_cd``, ``kb_eq``, ``kb_ea``, ``kb_fs``,
       ``kb_fr``, ``kb_cpr``, ``kb_dm``
     - Not run yet. Their own runs, and the Icarus run of the routed
       netlist from X, are still to be done.
