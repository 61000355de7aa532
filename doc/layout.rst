Bushbaby-L1D layout
===================

Bushbaby-L1D is laid out with the OpenROAD flow scripts on IHP SG13G2 at 80 MHz. The flow takes ``syn/constraint.sdc`` unchanged for the L1D, for the home node and for every unit laid out alone. It sets a 12.5 ns clock on ``clk_i`` and the port delays of the table below, relative to that clock. Its one timing exception is the release of ``rst_ni`` at the top of a block, described below. ``make pnr`` runs the flow from floorplan to its final report, which extracts the parasitics of the routed wires with OpenRCX and times the design on them, and then checks the flow's reports. The configuration is in ``syn/config.mk``, the power grid in ``syn/pdn.tcl`` and the macro placement of the block in ``syn/macro_place.tcl``.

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

``make synth`` and ``make pnr`` run the flow in ``build/syn`` with ``SYN_CORES`` threads (3 unless you set it). On a machine of your own, give the flow every core, for example ``make pnr SYN_CORES=8``. ``SYN_TOP=<unit>`` lays out one unit alone with the same configuration and SDC, for example ``make pnr SYN_TOP=bb_lsu``. Each port of a unit then gets the SDC's input and output delays, as a port of the block does.

You can stop the flow after global routing and read its congestion report before you start the detailed routing, which took 55 minutes on the whole block with 6 threads. Call the flow's own ``grt`` target with the arguments that ``syn/synth.mk`` passes to it, then run ``make pnr``, which goes on from the last finished step.

Floorplan of the block
----------------------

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
     - 0.2 ns
     - Hold is repaired on estimated parasitics, which differ from the routed ones most on the short paths that decide hold.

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

``make synth`` reads the cell count and area, macros included, from ``synth_stat.txt``. The flow's timing right after synthesis is not read, because the reset net of about 4,000 loads is still unbuffered there and dominates it.

Results with the current port budget
------------------------------------

These figures were measured with the SDC and the checks described above, on the RTL of commit 0ea66b9, which later commits leave unchanged. The whole L1D was laid out by ``make pnr`` with 4 threads to global routing and 6 threads from there, on the floorplan of ``syn/config.mk``. The figures of the flow come from its reports of each step, which give the worst of both corners. The others come from ``openroad`` run by hand on ``4_cts.odb`` and ``5_1_grt.odb`` with the SDC of the flow, both corners and parasitics estimated from the placement.

.. list-table::
   :header-rows: 1
   :widths: 46 30 24

   * - Figure
     - Result
     - Make target and stage
   * - cells and area after synthesis, macros included
     - 162,440 cells, 3.68 mm²
     - ``make pnr``, synthesis step
   * - worst setup slack and total negative slack after the clock tree and its timing repair, worst of both corners
     - −0.45 ns, −51.5 ns, at the SRSP register of the fabric port (read data of a data bank)
     - ``make pnr``, ``4_cts_final.rpt``
   * - hold buffers inserted by the repair after the clock tree, and the hold slack it left
     - 187, −0.345 ns at the fast corner from ``home_l1d_dat_i[71]`` to an acknowledge flag of the victim buffer (RSZ-0064)
     - ``make pnr``, clock tree step
   * - overflow of the global routing
     - none
     - ``make pnr``, global routing step
   * - worst setup slack, total negative slack and failing endpoints at the end of global routing, worst of both corners
     - −0.077 ns, −0.161 ns, 6
     - ``make pnr``, ``5_1_grt.json``
   * - worst hold slack at the end of global routing, worst of both corners
     - +0.19 ns
     - ``make pnr``, ``5_1_grt.json``
   * - max-slew, max-capacitance and max-fanout violations, cells, at the end of global routing
     - 0, 0 and 20, 110,333 cells
     - ``make pnr``, ``5_1_grt.json``
   * - worst setup slack after global routing, slow / fast corner, and failing endpoints at the slow corner
     - −0.654 / +4.563 ns, 5, at the enable of the MSHR file's clock gate, then the enables of tags 1 and 2
     - ``make pnr`` to global routing, then ``openroad``
   * - worst hold slack after global routing, slow / fast corner
     - +0.185 / +0.113 ns
     - ``make pnr`` to global routing, then ``openroad``
   * - worst setup slack from ``rst_ni`` through the output gates, slow / fast corner, after the clock tree and after global routing
     - +3.946 / +4.563 ns at ``l1d_home_srsp_valid_o``, 12 outputs timed
     - ``make pnr`` to the clock tree and to global routing, then ``openroad``
   * - worst hold slack of the same paths, slow / fast corner, which is also the worst hold slack at any output
     - +0.582 / +0.244 ns at ``l1d_irq_o``
     - ``make pnr`` to the clock tree and to global routing, then ``openroad``
   * - router DRC violations, unrouted nets, antenna violations after detailed routing
     - 0, 0, 0 (eleven routing passes, 55 minutes with 6 threads, 1,049 diodes)
     - ``make pnr``, ``5_2_route.json``
   * - cells and wire length after routing
     - 111,382 cells, 8.98 m
     - ``make pnr``, final report
   * - worst setup slack, slow / fast corner, on the extracted parasitics, and failing endpoints at the slow corner
     - −0.912 / +4.584 ns, 425
     - ``make pnr``, final report
   * - worst hold slack, slow / fast corner, on the extracted parasitics, and failing endpoints
     - −0.470 / −0.198 ns, 294 / 220
     - ``make pnr``, final report
   * - worst setup and hold slack from ``rst_ni`` through the output gates, slow / fast corner, on the extracted parasitics
     - +3.961 / +4.584 ns and +0.581 / +0.235 ns
     - ``make pnr``, final report
   * - max-slew, max-capacitance and max-fanout violations after routing
     - 5, 1 and 105
     - ``make pnr``, final report
   * - result of ``make pnr``
     - failed on the setup and hold slacks and the max-slew and max-capacitance violations (5 failures), every other check passed
     - ``make pnr``

The reset path to ``l1d_home_srsp_valid_o`` takes 1.05 ns after the input delay of 3.75 ns at the slow corner: the input buffer, the gate of ``rst_out_no``, one buffer of its net of eight loads, the output gate and the output buffer. An earlier layout of the RTL of commit 9bb2919, whose output flops were cleared through the synchronized reset and whose SDC had no exception on the release of ``rst_ni``, missed by 8.24 ns after global routing, because the path passed 5 ns of delay cells in front of the synchronizer and twelve buffers of the reset net.

The block is routed without a DRC violation, but it misses setup and hold on the extracted wires. The worst setup paths start at ``core_l1d_req_valid_i`` and end at the enables of the tags. The hold repair had padded them with ten delay cells (6.5 ns at the slow corner), because the clock tree delays the tags by about 4.2 ns while the input may change 0.5 ns after the edge, and the input's setup then has to carry these cells. The worst hold paths run from flops on the MSHR file's gated clock, which the routed tree reaches 2.56 ns after the edge, to flops of the arrays reached at 3.84 ns. The skew of the routed clock tree is 2.96 ns, and no repair runs after detailed routing, so the hold slack of +0.19 ns at the end of global routing became −0.47 ns. The max-slew violations are two pins of one net at 3.14 ns against 2.51 ns, the enable of the store buffer's clock gate and its driver, and an address pin of tag 2 (0.75 ns against 0.60 ns), and the max-capacitance violation is one buffer at 0.31 pF against 0.30 pF.

The slacks of the flow at the end of global routing are those of its own parasitics from the global routes, while the hand-run figures use the placement estimate, and the two differ most on the clock-gate enable of the MSHR file. Both show the same few endpoints failing by less than 0.7 ns, and the worst paths after the clock tree are the known ones from the macros' read data. The hold repair after the clock tree could not meet its margin on some link inputs, because the clock tree delays the flops by about 3.3 ns at the fast corner while the inputs may change 0.5 ns after the edge, so every such path needs about 3 ns of delay cells. The repair after global routing closed it.

Units laid out alone
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 12 18 18 18 18

   * - Unit
     - Cells after synthesis / after the flow
     - Router DRC violations, unrouted nets, max-slew and max-capacitance violations
     - Worst setup slack, slow / fast corner, ns
     - Worst hold slack, slow / fast corner, ns
     - Result of ``make pnr``
   * - ``bb_fabric_port``
     - 1,495 / 3,187
     - 0 each
     - 3.082 / 4.221
     - 0.284 / 0.131
     - passed
   * - ``bb_power_ctrl``
     - 3,270 / 3,308
     - 0 each
     - 5.254 / 7.408
     - 0.211 / 0.176
     - passed
   * - ``bb_victim_buffer``
     - 8,542 / 12,065
     - 0 each
     - 1.181 / 3.494
     - 0.324 / 0.004
     - passed
   * - ``bb_snoop_ctrl``
     - 836 / 2,208
     - 0, 0, 2 max-slew and 1 max-capacitance
     - 0.267 / 3.561
     - 0.227 / 0.119
     - failed on the max-slew and max-capacitance violations
   * - ``bb_lsu``
     - 15,976 / 19,110
     - 0 each
     - 0.158 / 3.086
     - 0.242 / 0.067
     - passed
   * - ``bb_mshr_file``
     - 40,587 / 41,327
     - 0 each
     - −0.462 / 2.944
     - 0.110 / 0.152
     - failed on the setup slack of the slow corner

The two max-slew violations of ``bb_snoop_ctrl`` are on address pin ``A_ADDR[1]`` of two duplicate-tag macros, which one buffer drives (0.66 and 0.65 ns against the macro's 0.60 ns). After global routing the estimate was 0.47 ns, inside the repair's target, and the routed wire came out with about 40% more capacitance. The max-capacitance violation is on the read data pin ``A_DOUT[13]`` of tag 2 (0.065 pF against 0.064 pF), which drives one buffer about 320 µm away and which the repair cannot resize. The hold slack of ``bb_victim_buffer`` at the fast corner is that of an output driven straight from a flop, which the extracted clock reaches 0.22 ns earlier than the estimate of global routing did.

The runs of the first four units used ``SYN_CORES=1`` and took 12 to 37 minutes each, and those of ``bb_lsu`` and ``bb_mshr_file`` used ``SYN_CORES=4``. They ran on the RTL of commit 86c542c, whose units later commits leave unchanged. The RTL of ``bb_fabric_port`` is also unchanged since commit 9bb2919, whose layout gave the same figures. Every reset-path figure of a unit reads n/a, as described above. The worst hold slack of ``bb_fabric_port`` is that of an output, which the minimum output delay of −0.5 ns makes the repair meet with delay cells.

The worst setup path of ``bb_mshr_file`` runs from the DAT input to the data pins of the fill buffer. In the block the DAT input of the L1D reaches the fill buffer through the fabric port without a register, so this path is one of the block too. Not run with the current port budget: ``bb_arrays`` alone, which did not meet the SDC alone before, and the routing of the home.

Results of the whole block
--------------------------

The whole block was laid out on the design of release 1.0 (commit ea8194e, whose RTL is that of commit 75b253d), from the netlist of ``make synth`` (165,417 cells, 3.68 mm², macros included). The flow ran with 8 threads on an 8-core machine shared with other jobs. The first floorplan differed from the one described above: its die was 3640 × 2800 µm, its rows held, from left to right, a duplicate tag, a tag, two data banks, a tag and a duplicate tag, and its density was 0.45. The flow's own ``grt`` target ran it to global routing, and it was stopped in the timing repair of that step. The second floorplan is the one of ``syn/config.mk``. It ran to global routing the same way, and ``make pnr SYN_CORES=8 FLOW_VARIANT=attempt2`` then went on from there. The slacks are the worst of both corners, on estimated parasitics. These runs used the earlier minimum output delay of 0.5 ns, which no output can fail, so their hold slacks leave out the hold of the outputs, and the reset paths to the outputs were not timed.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - First floorplan
     - Second floorplan
   * - worst setup slack after placement, before the timing repair
     - −1.98 ns, from a tag's read data
     - −2.30 ns, from the core request input
   * - worst setup slack after the clock tree and its timing repair
     - −1.04 ns, 1,342 endpoints, from the tags
     - +0.04 ns, no endpoint
   * - worst hold slack after the clock tree and its timing repair
     - +0.20 ns
     - +0.20 ns
   * - max-slew, max-capacitance and max-fanout violations after the clock tree
     - 9, 1 and 1
     - 9, 2 and 1
   * - overflow of the global routing
     - none, after 7 extra iterations
     - none, after 7 extra iterations
   * - use of the routing resources, Metal2 / Metal3 / Metal4 / Metal5, and wire length
     - 18.4 / 28.0 / 0.9 / 2.4%, 10.32 m
     - 23.8 / 36.4 / 1.8 / 3.7%, 10.62 m
   * - violations found by the electrical repair after global routing
     - 48 max-slew, 36 max-capacitance
     - 99 max-slew, 45 max-capacitance, all repaired with 164 buffers
   * - worst setup slack at the end of global routing
     - not reached, stopped in the timing repair (1,504 endpoints)
     - −0.46 ns, 4 endpoints, total −0.65 ns (−0.18 ns right after the timing repair, before the last incremental routing)
   * - worst hold slack at the end of global routing
     - not reached
     - +0.09 ns
   * - max-slew, max-capacitance and max-fanout violations at the end of global routing
     - not reached
     - 2, 1 and 26
   * - cells after the last timing repair
     - not reached
     - 110,603
   * - detailed routing, extraction and final report
     - not run
     - stopped in the first routing pass, with the release's design

The earlier run of ``make pnr`` on the 2600 × 2400 µm die, with the macros placed by the flow and a density of 0.60, was stopped in global routing after 110 minutes and 56 iterations to remove overflow. Both new floorplans route globally without overflow, and Metal4 and Metal5 stay almost free.

In the first floorplan the four tags sat at the ends of the two rows, up to about 3 mm apart, and the timing repair could not close the paths from their read data. In the second floorplan the worst paths run from the core request input on the right edge through the access pipeline to the bank enables and to the pipeline's idle flag for the power controller. The worst path at the end of global routing runs from the read data of a tag to the S2 register of the pipeline. Its tag is clocked 0.28 ns later than the register, because the clock tree delays the macro clocks by a chain of buffers to match the latency of the gated register clocks, which the tree gives about 4 ns.

The violations left at the end of global routing are small. The slew at ``A_BM[48]`` of data bank 1 and at ``A_MEN`` of duplicate tag 0 is at most 0.01 ns over the 0.60 ns of the macro, and the load on ``B_DOUT[12]`` of fill buffer half 0 is 0.08 pF against 0.064 pF. The electrical repair of that step left none, so they came from the timing repair and the incremental routing that follow it. The max-fanout violations are on buffers of the timing repair with up to 15 loads, and on the root buffer of the snoop controller's gated clock, which drives 16 loads. The write-mask slew of the earlier run (57 pins, 0.80 ns) and its 857 max-fanout violations on clock leaf buffers are gone.

A trial on the second floorplan with ``SETUP_SLACK_MARGIN=0.1`` and a second electrical repair after the timing repair of global routing (run as a ``POST_GLOBAL_ROUTE_TCL`` hook, which also wrote the route guides again) ended global routing with a worst setup slack of −0.48 ns on 2 endpoints and hold +0.09 ns. The second repair removed the max-capacitance violation and the max-fanout violations of data nets, but the same two max-slew violations stayed, so neither setting is in ``syn/config.mk``.

Layout unit by unit
-------------------

For release 1.0, the block was laid out one unit at a time with ``make pnr SYN_TOP=<unit>``, each unit with its floorplan of ``syn/config.mk`` (sized so that its synthesized cells fill about a third of the core) and the SDC of the block. The slacks are those of the final report, on the parasitics extracted from the routed wires. The runs shared a loaded 8-core machine with ``SYN_CORES=2``, so the times are long. They were made before the electrical repair settings above and before the report reader checked max slew and max capacitance. Every run of this section, the repeat of ``bb_fabric_port`` below included, used the earlier minimum output delay of 0.5 ns and did not time the reset paths to the outputs.

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 20 16 16 12

   * - Unit
     - Die, µm
     - Cells after timing repair
     - Router DRC violations, unrouted nets
     - Worst setup slack, slow / fast corner, ns
     - Worst hold slack, slow / fast corner, ns
     - Time, min
   * - ``bb_fabric_port``
     - 340 × 340
     - 2,575
     - 0, 0
     - 3.427 / 4.364
     - 0.375 / 0.205
     - 39
   * - ``bb_power_ctrl``
     - 440 × 440
     - 3,041
     - 0, 0
     - 5.539 / 7.502
     - 0.201 / 0.197
     - 62
   * - ``bb_victim_buffer``
     - 860 × 860
     - 11,558
     - 0, 0
     - 1.277 / 3.533
     - 0.368 / 0.198
     - 123, of them 86 of detailed routing
   * - ``bb_snoop_ctrl``
     - 1000 × 500
     - 1,901
     - 0, 0
     - 0.232 / 3.952
     - 0.258 / 0.202
     - 28
   * - ``bb_lsu``
     - 900 × 900
     - 18,724
     - not finished: 14,264 violations after the second of up to 64 routing passes, when detailed routing had run for 2 hours 20 minutes
     - +0.024 after global routing, worst of both corners
     - 0.203 after global routing, worst of both corners
     - 48, then over 140 of detailed routing
   * - ``bb_mshr_file``
     - 1500 × 1500
     - 39,285
     - not finished: 46,575 violations after the first routing pass, when detailed routing had run for 1 hour 45 minutes
     - −0.070 after global routing, worst of both corners
     - 0.205 after global routing, worst of both corners
     - 77, then over 105 of detailed routing
   * - ``bb_arrays``
     - 1940 × 1440
     - 27,402
     - not routed, stopped in the first routing pass
     - −2.284 after global routing, worst of both corners
     - −0.062 after global routing, worst of both corners
     - 77 of placement and global routing, 29 of detailed routing

``bb_fabric_port``, ``bb_power_ctrl`` and ``bb_victim_buffer`` passed every check of ``make pnr`` of that time and reported no max-slew or max-capacitance violation. ``bb_snoop_ctrl`` passed them too, but its final report listed 2 max-slew violations (address pins of two duplicate tag macros, 0.61 ns against 0.60 ns) and 7 max-capacitance violations, which the reader now fails. It was not laid out again with the new settings. ``bb_fabric_port`` was laid out again with them (``make pnr SYN_TOP=bb_fabric_port SYN_CORES=2``, 17 minutes) and passed every check of the current reader: worst setup slack 3.403 / 4.354 ns, worst hold slack 0.316 / 0.203 ns (slow / fast corner), 2,640 cells after timing repair, and no max-slew, max-capacitance or max-fanout violation.

The worst path of ``bb_mshr_file`` after global routing is the combinational path from the DAT input to the load response, which the SDC gives 5 ns as a unit (3.75 ns at each port), although in the block it ends at the response register of the pipeline. ``bb_arrays`` cannot meet the SDC on its own. Its worst setup path runs from a data bank's read data to the snoop beat output. The macro's clock-to-output time is 7.4 ns at the slow corner, and the output delay of 3.75 ns leaves 8.75 ns for the whole path, but in the block this path ends at the fabric port's SRSP register in the same cycle, with no output delay to subtract. Its hold miss is at a bank's read enable, which the SDC's minimum input delay of 0.5 ns reaches sooner than a flop of the pipeline would. Its detailed routing was stopped to give the other units the machine.

Home node
---------

The same flow takes the home node. ``make synth SYN_TOP=bb_home`` synthesizes the home node with ``rtl/bb_home.f`` and its eight ``RM_IHPSG13_2P_512x32_c2_bm_bist`` macros, and ``make pnr SYN_TOP=bb_home`` lays it out on a die of 3800 × 3800 µm. ``syn/macro_place_home.tcl`` puts four macros in a row along the top edge with their pins down and four along the bottom edge with their pins up, so the block's pins go on the left and right edges. The synthesized logic fills about 35% of the free core at a placement density of 0.35.

The figures below were measured with the current port budget on the RTL of the home as it stands (commit 0ea66b9, whose home files differ from the run's only in a comment). ``make synth SYN_TOP=bb_home SYN_CORES=2`` synthesized it in 23 minutes, and the flow's own ``floorplan``, ``place`` and ``cts`` targets, called with the arguments of ``syn/synth.mk`` and 2 threads, took 2, 28 and 27 minutes. The home has not been routed. The slacks come from ``openroad`` run by hand on ``3_place.odb`` and ``4_cts.odb`` with the SDC of the flow and parasitics estimated from the placement, and match the flow's own reports to within 1%.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Figure
     - After placement (ideal clock)
     - After the clock tree and its repair
   * - cells and area after synthesis, macros included
     - 382,655 cells, 6.17 mm², 28,921 flip-flops (206,610 of the cells are buffers of ABC, which the floorplan removes)
     -
   * - cells and area in the flow
     - 253,289, 5.38 mm²
     - 276,326, 5.95 mm²
   * - worst setup slack, total negative slack and failing endpoints, slow corner
     - −10.32 ns, −24,568 ns, 10,961
     - −6.14 ns, −21,364 ns, 11,827
   * - worst hold slack and failing endpoints, fast corner
     - −0.353 ns, 632, every one an output
     - −0.011 ns, 1
   * - worst setup slack from a cache-port or I/O-port input (input delay 8.75 ns)
     - −3.22 ns
     - −2.56 ns, from ``io_home_link_up_i`` to the IORSP register of the I/O port, through two hold delay cells of 2.67 ns
   * - worst setup slack at an output, and failing outputs
     - +1.60 ns
     - −1.82 ns, 552 of 729 bits, every one a cache-port or I/O-port output with its output delay of 8.75 ns
   * - timing checks that start at ``rst_ni``
     - none
     - none

The worst paths after the clock tree are in the request table (−6.14 ns, 56 cells from one dependency row to another), the engine (−3.04 ns), the I/O port (−2.56 ns) and the cache ports (−2.55 ns). The request table's admission was already the worst path of an earlier placement: the candidate check of 52 entries, the round-robin pick over them, the mux of the picked line and its compare with the 16 queued evictions and 24 ACK-wait entries. It must be split over two cycles before the home can meet 80 MHz.

The clock tree of the home has a latency of 3.13 to 3.63 ns, and the port budget counts from the edge at the ``clk_i`` pin. The hold repair therefore pads every input path with about 3 ns of delay cells (11,476 hold buffers), which then count against the setup of the link inputs, and every output reaches its pin about 3.4 ns later than before the clock tree, which the 3.75 ns that the L1D allows for the home's link outputs cannot take. The L1D has the same latency, so a budget that counted from the partner's clock at its flops would give back these 3.4 ns on both sides. Such a budget is not in the SDC.
