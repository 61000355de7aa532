Bushbaby layout
===============

Both blocks are laid out with the OpenROAD flow scripts on IHP SG13G2 at 80 MHz. The flow takes ``syn/constraint.sdc`` unchanged for the L1D, for the home node and for every unit laid out alone. It sets a 12.5 ns clock on ``clk_i`` and the port delays of the table below, relative to that clock. Its one timing exception is the release of ``rst_ni`` at the top of a block, described below. ``make pnr`` runs the flow from floorplan to its final report, which extracts the parasitics of the routed wires with OpenRCX and times the design on them, and then checks the flow's reports. The configuration is in ``syn/config.mk``, the power grid in ``syn/pdn.tcl``, and the macro placements of the L1D, of the home node and of its snoop filter laid out alone in ``syn/macro_place.tcl``, ``syn/macro_place_home.tcl`` and ``syn/macro_place_dir.tcl``.

Port budget
-----------

.. list-table::
   :header-rows: 1
   :widths: 36 12 52

   * - Delay
     - Value
     - What it assumes of the partner
   * - input delay, maximum
     - 3.75 ns
     - Every input is launched by a flop of the partner and arrives within 3.75 ns of the edge.
   * - input delay, minimum
     - 0.5 ns
     - No input changes sooner than 0.5 ns after the edge.
   * - output delay, maximum
     - 3.75 ns
     - The partner needs every output 3.75 ns before the next edge.
   * - output delay, minimum
     - −0.5 ns
     - The partner's minimum input delay counts on every output holding until 0.5 ns after the edge.
   * - input delay, maximum, on the cache-port and I/O-port inputs of ``bb_home`` (``l1d_home_*``, ``io_home_*``)
     - 8.75 ns
     - A reset of the partner while the home runs can change these inputs as late as the clock period less the partner's maximum output delay.
   * - output delay, maximum, on the cache-port and I/O-port outputs of ``bb_home`` (``home_l1d_*``, ``home_io_*``)
     - 8.75 ns
     - The L1D takes these outputs as inputs with the input delay of 3.75 ns.

The minimum delays split the hold budget of a link between its two ends. The minimum output delay of one block checks the half that the other block assumes at its inputs, so a hold miss on a link between the L1D and the home fails the sign-off of the block that drives it. The maximum delays split the cycle the same way: 8.75 ns for the L1D's side and 3.75 ns for the home's side of a link from the L1D, and 3.75 ns and 8.75 ns for a link from the home. The budget leaves nothing for wires between the blocks or for the output clamp of a powered-off L1D, so an integrator places the two ends of a link close together and times that path at the top level.

A block that is reset while its link partner keeps running must have ``rst_ni`` asserted synchronously to ``clk_i`` (*Bushbaby-L1D interface specification*, Reset). The L1D ANDs each control output with ``rst_ni`` through the reset synchronizer's ``rst_out_no``, so the assertion reaches these outputs through two gates, an ordinary path from an input to an output that every step of the flow times and repairs against the 3.75 ns input delay and the 3.75 ns output delay. The flops behind the gates, and the rest of the block, are cleared by the buffer tree of the synchronized reset, which reaches about 4,300 flops, but the gates hold the outputs low until that reset is released. The final report gives the worst slack of the paths from ``rst_ni`` to the outputs of the L1D separately, and ``make pnr`` checks it. The home needs no such gates, because every cache and the I/O agent are reset with it. For the home and for a unit laid out alone the figure reads n/a. The SDC tests the top with ``current_design``, which OpenSTA answers in every step of the flow and in a session of your own, and gives the 8.75 ns delays only when the top is ``bb_home``.

At the top of a block the SDC declares the rise of ``rst_ni`` a false path. That edge reaches only the flops of the reset synchronizer, which exist to resolve it, and the output gates, whose other input is still low then. The release of every other flop comes from the last stage of the synchronizer and is timed by the recovery and removal checks. Without the exception the hold repair meets the removal check of the synchronizer with about 5 ns of delay cells in ``rst_ni``, which the assertion then passes too. A unit laid out alone keeps the release checks on its ``rst_ni``, because in the block that reset comes from the synchronizer.

Note that OpenSTA leaves the clear and preset arcs of the flops out of its timing graph unless ``sta_preset_clear_arcs_enabled`` is set, and the flow leaves it off. The paths from ``rst_ni`` through the clears are therefore not timed, and with the gates they need not be.

Running the flow
----------------

``make synth`` synthesizes the L1D and the home node side by side, each with ``SYN_CORES`` threads (2 unless you set it), and reads the cell count and area of each. ``make pnr`` lays out these designs, side by side, to the final report and checks each:

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Design
     - Threads
     - Why it is laid out this way
   * - ``bb_l1d``
     - half of ``JOBS``
     - The L1D is laid out whole, so that its top logic (the four clock gates with their enables, and the twelve output gates) is laid out and its reset paths to the outputs are timed.
   * - ``bb_home_engine``, ``bb_home_table``, ``bb_home_dir``, ``bb_home_mem``, ``bb_home_evict``, ``bb_home_regs``, ``bb_home_cache_port``, ``bb_home_io_port``
     - one each, as many at a time as the other half of ``JOBS``
     - The home node is past 40,000 cells (382,655 cells after synthesis on commit 0ea66b9, and its request table and engine have grown since), so it is laid out unit by unit. Its top holds only these units and the wires between them. The four cache ports are one module, laid out once, and its reset synchronizer is the module that the L1D lays out.

Each line of a design's output is prefixed with its name, the result of each design is written to ``build/syn/<design>.pnr_result``, and ``make pnr`` fails when any design fails or gives no result. ``SYN_TOP=<design>`` runs ``make synth`` or ``make pnr`` on one design with ``SYN_CORES`` threads, for example ``make pnr SYN_TOP=bb_lsu SYN_CORES=4``, which lays out one unit of the L1D alone. Each port of a unit laid out alone gets the SDC's input and output delays, as a port of a block does, and the cache and I/O ports of the home keep the 8.75 ns of their link ports.

You can stop the flow after global routing and read its congestion report before you start the detailed routing. Call the flow's own ``grt`` target with the arguments that ``syn/synth.mk`` passes to it, then run ``make pnr SYN_TOP=<design>``, which goes on from the last finished step.

Floorplan of the L1D
--------------------

The die is 3200 × 2600 µm and the core lies 20 µm inside it, where the power ring goes. The fourteen SRAM macros are placed by ``syn/macro_place.tcl``, so the macro placer of the flow leaves them alone. Every macro has its signal pins on Metal2 along one long edge, and the placement turns that edge toward the logic. No pin edge faces another macro or the die edge.

.. list-table::
   :header-rows: 1
   :widths: 34 36 30

   * - Macros
     - Place
     - Orientation
   * - tags 0 to 3
     - two pairs, back to back, at the centre of the die
     - tags 0 and 1 MX (pins up), tags 2 and 3 R0 (pins down)
   * - duplicate tag 0, data banks 0 and 1, duplicate tag 1
     - a row along the top edge, 50 µm inside the die, centred
     - R0 (pins down)
   * - duplicate tag 2, data banks 2 and 3, duplicate tag 3
     - a row along the bottom edge, 50 µm inside the die, centred
     - MX (pins up)
   * - fill buffer halves 0 and 1
     - a pair, back to back, at the middle of the left edge
     - half 0 MX (pins up), half 1 R0 (pins down)

The tags are at the centre because their read data decides the hit in the same cycle, and the hit goes to the load response, the bank enables and addresses and the MSHR entries. With the tags spread along the edges, the timing repair after the clock tree left a worst setup slack of −1.04 ns on these paths (see the results below). The macros in a row and in a pair are 60 µm and 10 µm apart. A placement blockage 20 µm wide keeps standard cells off the edges of every macro.

The pins of the block are placed by the flow on the left and right edges only. The parts of these edges beside the macro rows and beside the fill buffers are excluded, so no pin is walled in by a macro.

The synthesized logic fills about 27% of the free core area. The block is placed at a target density of 0.35, against 0.60 for the units, so the logic spreads over the die and the router has room near the macro pins. In the first floorplan, at a density of 0.45, the logic gathered in the middle of the die at 40 to 47% and left the areas in front of the macro pins nearly empty.

Floorplans of the home units
----------------------------

The snoop filter laid out alone has a die of 1560 × 1780 µm. ``syn/macro_place_dir.tcl`` puts its eight macros in four rows of two, each row 50 µm inside the left and right die edges. Ways 0 and 1 at the top face ways 2 and 3 across a channel, with their pin edges toward it, and ways 4 and 5 face ways 6 and 7 the same way at the bottom. The pins of the unit go on the left and right edges beside the two channels. A placement blockage 20 µm wide keeps standard cells off the edges of every macro. It is made of four strips, because the flow's macro placer counts a blockage over a macro as lost area twice and then finds no room for the cells. With the macros placed by the flow, they were stacked pin edge to back, and global routing could not reach the walled pins.

Every other unit without a floorplan of its own in ``syn/config.mk`` gets a square core that its synthesized cells fill to a third, 20 µm inside the die.

Electrical repair and clock tree
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Setting
     - Value
     - Reason
   * - ``SLEW_MARGIN``, ``CAP_MARGIN``
     - 20 (%)
     - The repair runs on estimated parasitics, and the routed wires come out longer. The macro inputs allow 0.60 ns of slew at the slow corner and 0.38 ns at the fast corner, less than the standard cells.
   * - ``CTS_CLUSTER_SIZE``
     - 8
     - A leaf buffer of the clock tree drives at most 8 sinks, the maximum fanout of the standard-cell Liberty. The default of the flow gave leaf buffers up to 23 sinks.
   * - ``HOLD_SLACK_MARGIN``
     - 0.3 ns for the L1D and the snoop filter, 0.2 ns for the other home units
     - Hold is repaired on estimated parasitics, which differ from the routed ones most on the short paths that decide hold. On the extracted wires the clock can reach a flop 0.2 ns sooner than estimated, which an output driven straight from a flop loses against its minimum output delay. At 0.3 ns the hold repair of the eviction queues, the registers, the cache port and the I/O port needs more buffers than the repair may insert (RSZ-0060), because nearly every one of their flops is fed from an input.

Note that ``-macro_clustering_size 1`` in ``CTS_ARGS``, tried to give every macro a clock leaf buffer of its own, crashed the clock tree step on this block (signal 11 in TritonCTS), so the clock tree keeps the flow's macro clustering.

Checks of make pnr
------------------

``syn/check_reports.tcl`` reads the flow's own files after the final report. It fails when a file is missing, when a figure is missing or is not a plain number (``nan`` or ``inf`` fails), and when a figure is out of bounds.

.. list-table::
   :header-rows: 1
   :widths: 35 45 20

   * - Figure
     - Read from
     - Bound
   * - router DRC violations
     - the violation entries of ``5_route_drc.rpt`` and the last ``detailedroute__route__drc_errors`` of ``5_2_route.json``
     - 0 in both
   * - unrouted nets
     - the flow's routed check in ``5_2_route.log``, which stops the flow with "Design has unrouted nets" and is otherwise followed by the design area line
     - 0
   * - extraction of the routed wires
     - the coupling capacitance step of OpenRCX (RCX-0439) in ``6_report.log``, and no fallback to global-routing estimates
     - present
   * - worst setup and hold slack, slow and fast corner, on the extracted parasitics
     - ``6_finish_corner_slack.rpt``
     - at least 0 ns each
   * - worst setup and hold slack from ``rst_ni`` through the output gates to the outputs of the L1D, slow and fast corner, on the extracted parasitics
     - ``6_finish_corner_slack.rpt``, with the worst paths in ``6_finish_reset_paths.rpt``
     - at least 0 ns each for ``bb_l1d``, n/a for any other top
   * - max-slew and max-capacitance violations after routing
     - ``finish__timing__drv__max_slew`` and ``finish__timing__drv__max_cap`` in ``6_report.json``
     - 0 each
   * - max-fanout violations after routing, cells after the last timing repair
     - ``6_report.json``, ``5_1_grt.json``
     - reported

The router runs again after each antenna repair and writes its metrics again, so the last entry of a metric is taken. The flow's metrics give the worst slack over both corners only, so ``syn/corner_slack.tcl`` is hooked into the final report (``POST_FINAL_REPORT_TCL``) and writes the worst setup and hold slack of each corner. A corner with no timed path gives a slack of about 10\ :sup:`30` and fails. An L1D with no timed path from ``rst_ni`` to an output gives ``none`` for the reset paths and fails too.

``make synth`` reads the cell count and area of each design, macros included, from ``synth_stat.txt``. The flow's timing right after synthesis is not read, because the reset net of about 4,000 loads is still unbuffered there and dominates it.

Results
-------

The figures below were measured with the SDC, the configuration and the checks described above. Each design was laid out with ``make pnr SYN_TOP=<design>`` as plain ``make pnr`` calls it, in a copy of the repository, side by side on one 8-core machine that also ran other layouts and the tests, so the times are long. The slacks after routing are those of the final report, on the parasitics extracted from the routed wires. The slacks at the end of global routing and after the clock tree are those of the flow's own reports, on its estimated parasitics, the worst of both corners. No run of plain ``make pnr`` as a whole has finished on the current design, so the table gives the last step that each design reached.

.. list-table::
   :header-rows: 1
   :widths: 18 22 30 30

   * - Design
     - Furthest step reached, RTL
     - Worst setup slack, ns
     - Other figures and result
   * - ``bb_l1d``
     - detailed routing, not finished: 42,981 violations after the third of up to 64 routing passes, with 4 threads; the current RTL
     - −0.230 at the end of global routing, 35 endpoints; −0.45 after the clock tree
     - hold +0.281 ns, no max-slew or max-capacitance violation and 18 max-fanout violations at the end of global routing, 123,230 cells; no overflow in global routing; 162,440 cells after synthesis
   * - ``bb_home_table``
     - the clock tree and its timing repair, not finished; the current RTL
     - −1.48 during the timing repair after the clock tree (1,043 endpoints); −3.48 after placement, before any timing repair, at the slow corner
     - not routed; the RTL before the current one gave −10.52 ns after placement and −5.76 ns after the clock tree
   * - ``bb_home_engine``
     - placement; the current RTL
     - −2.40 after placement, before any timing repair, at the slow corner
     - not routed; the RTL before the current one gave −4.63 ns after placement and −2.54 ns (4,641 endpoints) at the end of global routing
   * - ``bb_home_dir``
     - detailed routing, not finished: 16,190 violations after the second routing pass, mostly Metal2 shorts and spacing at the macro pins; the current RTL
     - −0.097 at the end of global routing, 2 endpoints
     - hold +0.277 ns, 6 max-slew and 1 max-capacitance violations at the end of global routing; no overflow in global routing
   * - ``bb_home_mem``
     - global routing, not finished; the current RTL
     - +0.30 after the clock tree, no failing endpoint
     - not routed
   * - ``bb_home_evict``
     - final report; the current RTL
     - 1.520 / 3.596 (slow / fast corner)
     - hold 0.323 / 0.016 ns, no router DRC violation, unrouted net, max-slew or max-capacitance violation; passed
   * - ``bb_home_regs``
     - final report; the current RTL
     - 4.497 / 7.137 (slow / fast corner)
     - hold 0.299 / 0.147 ns, no router DRC violation, unrouted net, max-slew or max-capacitance violation; passed
   * - ``bb_home_cache_port``
     - final report; the current RTL
     - 1.111 / 2.746 (slow / fast corner)
     - hold 0.344 / 0.014 ns, no router DRC violation, unrouted net, max-slew or max-capacitance violation; passed
   * - ``bb_home_io_port``
     - final report; the current RTL
     - 0.949 / 2.661 (slow / fast corner)
     - hold 0.258 / 0.051 ns, no router DRC violation, unrouted net, max-slew or max-capacitance violation; passed

The L1D's worst paths after the clock tree end at the SRSP register of the fabric port, at the enable of the MSHR file's clock gate, and at the pipeline's idle flag for the power controller. The clock tree reaches the flops 2.1 to 5.5 ns after the edge, and the clock gates about 1.9 ns after it, so a gate's enable loses about 3 ns of the cycle, and every input needs delay cells to meet its 0.5 ns minimum delay. The last routed run of the whole L1D, on commit 0ea66b9, whose L1D RTL later commits leave unchanged, and with a hold margin of 0.2 ns, ended global routing at −0.077 ns and missed on the extracted wires by −0.912 / +4.584 ns setup and −0.470 / −0.198 ns hold (slow / fast corner), with 5 max-slew and 1 max-capacitance violations, while its reset paths to the outputs met the specification with +3.961 / +4.584 ns setup and +0.581 / +0.235 ns hold. The estimated parasitics that every repair step uses therefore gave up about 0.85 ns of setup and 0.65 ns of hold to the extracted ones, and no repair runs after detailed routing.

The request table's worst paths after placement now run from ``admit`` to the dependency rows and to the admission register, and from a port reset through the ACK-wait allocation. The engine's worst path runs from the slot of an R beat to the DAT flit at the cache-port output, where the wires from the eight slots' line buffers to the output pins take most of the time after the pick.

Units of the L1D laid out alone
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Plain ``make pnr`` no longer lays out the L1D's units alone. ``make pnr SYN_TOP=<unit>`` last laid them out on the RTL of commit 86c542c, whose units later commits leave unchanged, with the current port budget and a hold margin of 0.2 ns. ``bb_fabric_port``, ``bb_power_ctrl``, ``bb_victim_buffer`` and ``bb_lsu`` passed every check. ``bb_snoop_ctrl`` failed on 2 max-slew violations (address pins of two duplicate-tag macros, 0.66 ns against 0.60 ns) and 1 max-capacitance violation with every slack positive, and ``bb_mshr_file`` routed without a violation but missed setup by 0.462 ns at the slow corner, from the DAT input to the data pins of the fill buffer. ``bb_arrays`` cannot meet the SDC alone, because its path from a data bank's read data (7.4 ns after the clock at the slow corner) to the snoop beat output has only 8.75 ns before the output delay.

Home node laid out whole
~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr SYN_TOP=bb_home`` lays out the whole home on a die of 3800 × 3800 µm, with ``syn/macro_place_home.tcl`` putting four snoop-filter macros in a row along the top edge with their pins down and four along the bottom edge with their pins up. It was last run to its clock tree on the RTL of commit 0ea66b9, before the current request table and engine. The clock tree there had a latency of 3.13 to 3.63 ns, and the port budget counts from the edge at the ``clk_i`` pin, so the hold repair padded every input with about 3 ns of delay cells, the worst cache-port or I/O-port input missed its 8.75 ns input delay by 2.56 ns, and 552 of the 729 link output bits missed by up to 1.82 ns against the 3.75 ns that the L1D allows. The link ports do not meet this budget at the top of the home until its clock tree is shorter.
